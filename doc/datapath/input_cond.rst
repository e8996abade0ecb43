==================
Input Conditioning
==================

1 Design
========

Input conditioning (``zb_input_cond``) turns the down-converter samples into
the time-domain stream (TD) at the elementary rate. A cubic Lagrange
resampler in Farrow form converts the input rate to the elementary rate, and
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

The resampler keeps a timing accumulator ``t``, unsigned Q4.28, and a
four-sample tap line. Both are reset to zero, and the ratio register ``R``
is reset to 1.0 (``0x1000_0000``). At every input strobe the new sample enters
the tap line, so that the taps hold ``x(-1)``, ``x(0)``, ``x(1)``, ``x(2)``
= ``in(n-3)``, ``in(n-2)``, ``in(n-1)``, ``in(n)`` for the n-th strobe. The
accumulator is then tested:

- If ``t < 1.0`` (bits 31:28 are zero), a TD sample is made at position
  ``n - 2 + mu`` with ``mu = t[27:12]`` (unsigned Q0.16, truncated), and
  ``t`` becomes ``t + R - 1.0``.
- Otherwise no sample is made and ``t`` becomes ``t - 1.0``.

The first strobe after reset makes a sample at ``mu = 0`` from taps that
are still zero. With ``R = 1.0`` the resampler passes every input through
with a delay of two input samples.

3.2 Interpolation
-----------------

Each component is interpolated alone with the same ``mu``. The taps are
12-bit signed. The Farrow coefficients are formed exactly, at six times
their value::

   d3 = -x(-1) + 3 x(0) - 3 x(1) + x(2)        17 bits
   d2 = 3 x(-1) - 6 x(0) + 3 x(1)              17 bits
   d1 = -2 x(-1) - 3 x(0) + 6 x(1) - x(2)      17 bits

The polynomial is evaluated by Horner's rule, with ``rnd(v, s)`` meaning
``(v + 2^(s-1)) >>> s``::

   e2 = d2 + rnd(d3 * mu, 16)                  18 bits
   e1 = d1 + rnd(e2 * mu, 16)                  19 bits
   e0 = rnd(e1 * mu, 14)                       21 bits
   y  = sat14(4 x(0) + rnd(e0 * 10923, 16))

``e0`` is 24 times the interpolated offset from ``x(0)`` and 10923 stands
for 2^16/6, so ``y`` is the interpolated value times 4. ``sat14`` clamps to
-8192 .. 8191. No intermediate value can overflow its width.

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

While the receiver tracks, pilot tracking loads the loop outputs only in the
clock after a slot boundary of the window timer (Pilot Tracking, section 6).
The boundary sample has then already left this unit, so a loop update takes
effect a fixed number of samples (the latency of section 6 plus the timer's
own pipeline) into the guard interval of the next symbol, and never inside
an FFT window that has started.

6 Latency and Assertions
========================

A TD sample leaves on ``td_valid_o`` 23 clocks after the input strobe that
made it. ``td_o`` holds its value until the next strobe. The module asserts
the following:

- input strobes are at least 5 clocks apart,
- ``td_valid_o`` strobes are at least 5 clocks apart,
- a loaded ratio is at least 1.0,
- ``td_valid_o`` is never unknown.
