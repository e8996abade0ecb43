==================
Input Conditioning
==================

1 Design
========

Input conditioning (``zb_input_cond``) turns the down-converter samples into
the time-domain stream (TD) at the elementary rate. An eight-tap Farrow
resampler converts the input rate to the elementary rate, and
an NCO derotator then removes the carrier offset. Both are steered by the
tracking loops through load strobes. Every TD sample carries a 32-bit index
that counts TD samples from 0 after the datapath reset.

The resampler only decimates. The ratio is at least 1.0 (input samples per
output sample), so each input strobe gives at most one TD sample and TD
samples are never closer than input strobes, which are at least 5 clocks
apart. The unit has no backpressure and no stall.

The unit is one module with a fixed-latency pipeline. The derotation uses
the shared rotation CORDIC (``zb_cordic_rot``).

2 Ports
=======

The ports are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - 64 MHz clock
   * - ``rst_ni``
     - in
     - logic
     - Datapath reset, active low, asynchronous
   * - ``in_valid_i``
     - in
     - logic
     - Input strobe, at least 5 clocks between strobes
   * - ``in_sample_i``
     - in
     - ``zb_in_sample_t``
     - 2x12-bit signed sample
   * - ``ratio_i``
     - in
     - ``[31:0]``
     - Resampler ratio, unsigned Q4.28, input samples per output sample
   * - ``ratio_load_i``
     - in
     - logic
     - Takes ``ratio_i``
   * - ``nco_freq_i``
     - in
     - signed ``[31:0]``
     - NCO frequency word, cycles per TD sample times 2^32
   * - ``nco_load_i``
     - in
     - logic
     - Takes ``nco_freq_i``
   * - ``td_valid_o``
     - out
     - logic
     - TD strobe
   * - ``td_o``
     - out
     - ``zb_td_t``
     - 2x14-bit signed sample and its index

``rst_ni`` is the datapath reset. It returns every register of the unit to
its reset value, so the TD index restarts at 0 and the first TD sample after
a reset is made from the first input strobe after it.

3 Resampler
===========

3.1 Output Timing
-----------------

The resampler keeps a timing accumulator ``t``, unsigned Q4.28, and an
eight-sample tap line. Both are reset to zero, and the ratio register ``R``
is reset to 1.0 (``0x1000_0000``). At every input strobe the new sample
enters the tap line and the accumulator is tested:

- If ``t < 1.0`` (bits 31:28 are zero), a TD sample is decided at position
  ``n - 2 + mu`` for the n-th strobe, with ``mu = t[27:12]`` (unsigned
  Q0.16, truncated), and ``t`` becomes ``t + R - 1.0``.
- Otherwise no sample is decided and ``t`` becomes ``t - 1.0``.

A sample decided at strobe ``n`` is made at strobe ``n + 2``, when the tap
line holds ``x(-3) .. x(4)`` = ``in(n-5) .. in(n+2)``, so that ``x(0)`` is
``in(n-2)``. The first strobe after reset decides a sample at ``mu = 0``
from taps that are still zero. With ``R = 1.0`` the resampler passes every
input through with a delay of two input samples.

3.2 Interpolation
-----------------

The interpolator is an eight-tap Farrow structure with cubic polynomials in
``mu``. Its coefficients were fitted by least squares to a fractional delay
over the band ``|f| < 0.38`` of the input rate, with the weights held to
``x(0)`` at ``mu = 0`` and to ``x(1)`` at ``mu = 1``. The band covers every
active carrier for resampler ratios from 1.1 up, so the interpolation error
stays below -34 dB on every carrier and does not grow near the band centre.
A four-tap cubic Lagrange interpolator would leave images of the band edges
near the centre carrier, about -24 dB at a ratio of 1.4 and -13 dB at the
band edges at a ratio of 1.12. At ratios of 2 and more it would be more
accurate than this one, but the error there is far below the noise of any
usable channel. The figures below were computed with the float form of the
model over random QPSK carriers at 1K.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Ratio
     - Error over the band
     - Worst 71-carrier group
   * - 1.12
     - -41.1 dB
     - -34.7 dB
   * - 1.4
     - -42.9 dB
     - -39.9 dB
   * - 1.8
     - -44.1 dB
     - -39.5 dB
   * - 2.8
     - -44.6 dB
     - -42.5 dB

The coefficients ``C[p][t]`` of ``mu^p`` for tap ``x(t - 3)`` are signed
integers in Q16, listed in the table below. Every column of rows 1 to 3
sums to the change of the weight from ``mu = 0`` to ``mu = 1``, so the
weights at ``mu = 1`` are exactly a delay of one sample.

.. list-table::
   :header-rows: 1
   :widths: 12 11 11 11 11 11 11 11 11

   * - p
     - t = 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - 0
     - 0
     - 0
     - 0
     - 65536
     - 0
     - 0
     - 0
     - 0
   * - 1
     - -7449
     - 21775
     - -59607
     - -2429
     - 66527
     - -30933
     - 15296
     - -6011
   * - 2
     - 8888
     - -28254
     - 88280
     - -125223
     - 61126
     - 2260
     - -8817
     - 4572
   * - 3
     - -1439
     - 6479
     - -28673
     - 62116
     - -62117
     - 28673
     - -6479
     - 1439

The weights are evaluated per tap by Horner's rule, with ``rnd(v, s)``
meaning ``(v + 2^(s-1)) >>> s``::

   a2(t) = C[2][t] + rnd(C[3][t] mu, 16)       19 bits
   a1(t) = C[1][t] + rnd(a2(t) mu, 16)         19 bits
   h(t)  = C[0][t] + rnd(a1(t) mu, 16)         20 bits, Q16

Each component is then interpolated alone with the same weights, from
12-bit signed taps::

   y = sat14(rnd(h(0) x(-3) + .. + h(7) x(4), 14))

so ``y`` is the interpolated value times 4. ``sat14`` clamps to
-8192 .. 8191. No intermediate value can overflow its width.

3.3 Hardware Sharing
--------------------

One multiplier per tap, 20 by 17 bits, serves five products per strobe,
so the unit has eight multipliers. In the first two clocks after a strobe
they weight the I and then the Q taps of the sample made at that strobe.
In the next three clocks they run Horner's rule for the sample that the
next strobe makes, whose ``mu`` is already known. Strobes are at least five
clocks apart, so the steps of two strobes never overlap.

4 Derotator
===========

4.1 Phase
---------

A 32-bit phase register ``P`` and a frequency register ``F`` are reset to
zero. At every input strobe that makes a TD sample, ``P`` becomes
``P + F`` (modulo 2^32) and the new value is the phase of that sample, so
the k-th TD sample (from 0) gets ``P(k) = F(0) + .. + F(k)``, where ``F(j)``
is the frequency register at the strobe of sample ``j``. The sample is
multiplied by ``exp(-j 2 pi P(k) / 2^32)``.

4.2 Rotation
------------

The rotation uses ``zb_cordic_rot`` with ``Width = 16`` and ``Iter = 14``.
Its input is ``(4 y_re, 4 y_im)`` (the resampler output shifted left by two
bits) and its angle is ``-P(k)[31:16]`` modulo 2^16, in units of 2^-16 turn.
The TD components are ``sat14(rnd(out, 2))`` of the CORDIC outputs.

The CORDIC arithmetic is as follows, with ``W = 16``, four guard bits,
internal values of ``W + 7`` bits and angles in units of 2^-16 turn:

1. Fold: the input is shifted left by the four guard bits. When bits 15 and
   14 of the angle differ, it is negated and 2^15 is added to the angle.
2. For ``i = 0 .. 13``: when the angle is not negative (bit 15 clear),
   ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)`` and ``atan(i)`` is
   subtracted from the angle, otherwise ``x' = x + (y >>> i)``,
   ``y' = y - (x >>> i)`` and ``atan(i)`` is added.
3. Gain: each component becomes ``sat16((v * 19898 + 2^18) >>> 19)``.

The angle table ``atan(i)`` for ``i = 0 .. 13`` is 8192, 4836, 2555, 1297,
651, 326, 163, 81, 41, 20, 10, 5, 3, 1. The P1 detector uses the same module
and rules at other widths, in which 16 is replaced by the width.

5 Loads
=======

A load strobe writes its register at the next clock edge. A load takes
effect at the first input strobe that comes on a later clock than the load,
and a strobe in the same clock as the load still uses the old value. A new
frequency word changes the phase step of the next TD sample, as given in
section 4.1. A new ratio changes the interval from the next TD sample to the
one after it, because it is added to ``t`` when that sample is made. The
ratio must be at least 1.0 when it is loaded (asserted).

At acquisition pilot tracking loads the NCO with the fractional offset of
the P1 that starts it, in the clock after that P1 result, so the new word
takes effect inside the first symbol after the P1 (Interface Specification,
section 9.1).

While the receiver tracks, pilot tracking loads the loop outputs only in the
clock after a slot boundary of the window timer (Pilot Tracking, section 6).
The boundary sample has then already left this unit, so a loop update takes
effect a fixed number of samples (the latency of section 6 plus the timer's
own pipeline) into the guard interval of the next symbol, and never inside
an FFT window that has started.

6 Latency and Assertions
========================

A TD sample leaves on ``td_valid_o`` 23 clocks after the input strobe that
made it, which is two strobes after the one that decided it. ``td_o`` holds its value until the next strobe. The module asserts
the following:

- input strobes are at least 5 clocks apart,
- ``td_valid_o`` strobes are at least 5 clocks apart,
- a loaded ratio is at least 1.0,
- ``td_valid_o`` is never unknown.
