===========
P1 Detector
===========

1 Design
========

The P1 detector (``zb_p1_detect``) finds the P1 symbol in the time-domain
stream (TD), measures its fractional carrier offset and end position, and
decodes its S1 and S2 fields. A delay correlator matched to the C-A-B
structure runs on every TD sample. When its normalised output crosses the
threshold, a peak search follows the correlation to its maximum and gives
the fractional offset. The P1 end is the end of the earliest path that the
correlation shows (section 4.3). Part A is read back from a 2K-sample
history at that end, derotated by the fractional offset and transformed by
a 1K aux transform. The integer carrier offset is found from the bin powers,
and S1 and S2 are decoded by DBPSK demodulation and correlation against the
loaded patterns.

The correlator and the peak search never stop. A peak stronger than the one
being decoded abandons that decode and starts a new one on the stronger peak,
whose part A is still in the history. The history keeps the samples as they
arrived, and no fractional correction reaches them before the result.

The submodules are listed below in data order.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Function
   * - ``zb_p1_history``
     - 2K-sample history, lag-1024 read for the correlator, part A read-back
       and derotation
   * - ``zb_p1_corr``
     - Products, moving sums, magnitude and phase, threshold test
   * - ``zb_p1_peak``
     - Peak search, fractional offset, P1 end
   * - ``zb_p1_aux``
     - Four-bank 1K transform with the FFT butterfly, address and twiddle
       modules, bin reads
   * - ``zb_p1_int_search``
     - Bin power stream, shift accumulators, best shift
   * - ``zb_p1_decode``
     - DBPSK demodulation, descrambling, S1 and S2 correlation, metrics
   * - ``zb_p1_tables``
     - P1 table RAM, carrier distribution stream and group word loader

2 Ports
=======

The ports are listed in the table below. ``rst_ni`` is the datapath reset.
A reset abandons a running search or decode without a result, and the
correlator then starts again with empty windows. The P1 tables are not
reset and keep their contents through it.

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
   * - ``cfg_i``
     - in
     - ``zb_cfg_t``
     - Fields used: ``p1_threshold``, ``s_threshold``, ``p1_range``
   * - ``tbl_wr_valid_i``, ``tbl_wr_i``
     - in
     - ``zb_tbl_wr_t``
     - Table write bus, tables 1 to 4
   * - ``td_valid_i``, ``td_i``
     - in
     - ``zb_td_t``
     - TD stream, strobes at least 5 clocks apart
   * - ``search_en_i``
     - in
     - logic
     - A new peak is searched only while high
   * - ``frac_valid_o``, ``frac_o``
     - out
     - signed ``[15:0]``
     - Fractional offset of the result, one-cycle strobe with ``p1_valid_o``
   * - ``peak_valid_o``, ``peak_end_o``
     - out
     - logic ``[31:0]``
     - P1 end index ``pa + 1`` (section 4.3), one-cycle strobe at the peak
       decision
   * - ``p1_valid_o``, ``p1_o``
     - out
     - ``zb_p1_res_t``
     - Decode result, one-cycle strobe, one per peak decision

3 Correlator
============

3.1 Notation
------------

``i`` is the TD index of a sample. ``rnd(v, s)`` is ``(v + 2^(s-1)) >>> s``.
``satN`` clamps to the N-bit signed range. Angles are in units of 2^-16
turn. ``rot(v, a)`` is ``zb_cordic_rot`` with ``Width = 16`` and
``Iter = 14`` (input conditioning document, section 4.2), rotating by ``+a``.
``vec(v)`` is ``zb_cordic_vec`` with ``Width = 27`` and ``Iter = 14``, whose
magnitude carries the CORDIC gain. It works as follows, with the angle table
of the rotation CORDIC:

1. Fold: when ``re < 0`` the input is negated and the angle starts at 2^15,
   otherwise at 0.
2. For ``i = 0 .. 13``: when ``y > 0``, ``x' = x + (y >>> i)``,
   ``y' = y - (x >>> i)`` and ``atan(i)`` is added to the angle, otherwise
   ``x' = x - (y >>> i)``, ``y' = y + (x >>> i)`` and ``atan(i)`` is
   subtracted.
3. The magnitude is the final ``x`` (28 bits) and the angle is taken modulo
   2^16.

A sample that would come from before the first TD sample after reset counts
as zero in every sum and product below.

3.2 Products and sums
---------------------

Each TD sample is reduced to 12 bits, ``r(i) = sat12(rnd(td(i), 2))`` per
component, and this value is stored in the history. The correlator forms::

   p(i)  = r(i) * conj(r(i-1024))                    25 bits
   ps(i) = sat16(rnd(p(i), 8))
   w(i)  = (r.re^2 + r.im^2 + 2^7) >> 8              unsigned 16 bits
   rho   = i[9:0] * 64
   q1(i) = rot(ps(i), +rho)
   q2(i) = rot(ps(i), -rho)

and four moving sums::

   Q1(i) = sum of q1(n) for n = i-1023 .. i-482      27 bits
   Q2(i) = sum of q2(n) for n = i-481 .. i           27 bits
   Qe(i) = sum of q1(n) for n = i-1023 .. i-896      27 bits
   E(i)  = sum of w(n)  for n = i-1023 .. i          unsigned 26 bits

``rho`` removes the 1/1024 frequency shift of C and B. For a P1 whose last
sample is ``pk``, ``Q1`` covers the C-A products and ``Q2`` the B-A products
at ``i = pk``, so both peak at the last sample of B. ``Qe`` holds the
first 128 products of the C-A window, so it rises to its full value over
the 128 samples that end at ``pk`` and stays there while the window holds
C-A products of that P1. ``E`` is the power of the 1024 later samples of
those products. The sums are kept exactly, by adding each new term and
subtracting the one that leaves the window.

3.3 Magnitude, phase and threshold
----------------------------------

``vec(Q1(i))`` gives ``m1`` and ``a1``, ``vec(Q2(i))`` gives ``m2`` and
``a2``, and the magnitude of ``vec(Qe(i))`` is the early metric ``e(i)``
(28 bits). The correlation metric and the scaled power are::

   c(i)  = m1 + m2                                   29 bits
   Eg(i) = (E(i) * 26981 + 2^13) >> 14

where 26981 stands for the CORDIC gain 1.64676 at 2^14. Sample ``i`` is
above the threshold when ``c(i)`` is not zero, at least 2,048 TD samples
have arrived since reset, counting sample ``i``, and one of the following
holds:

- ``c(i) * 2^16 >= p1_threshold * Eg(i)``,
- ``e(i) * 2^19 >= p1_threshold * Eg(i)`` and
  ``c(i) * 2^19 >= 7 * p1_threshold * Eg(i)``.

The second test covers a 0 dB echo of about 380 to 470 samples. There the
products of the second path cancel part of those of the first in both
windows, and ``c / Eg`` stays near 0.45 although each path alone carries
0.5, while the early part of the C-A window holds the first path alone.

``p1_threshold`` is the normalised correlation in Q0.16. A clean P1 gives
``c / Eg`` of 1.0 at its peak and noise alone about 0.04. The same P1 also
gives side lobes of up to about 0.2 some 700 samples before and after the
peak, where one window holds the other part's products at the wrong
rotation. P2 and data symbols give a metric of their own wherever their
samples repeat 1,024 samples apart, which happens over the guard of a 1K
symbol and, through the pilot pattern, at some longer symbols.

3.4 Threshold
-------------

The table below gives the measured metric for every FFT size and guard,
from ``make p1-metric``. The stream is two frames of the model's
transmitter with QPSK data and pilot pattern PP1 (Dx = 3, Dy = 4), at 1,100
RMS on the TD scale. The P1 column is the lower of the two peaks, clean and
with white noise at 3 dB SNR. The data column is the largest value at any
sample whose correlation window holds no P1 sample.

.. list-table::
   :header-rows: 1
   :widths: 12 12 19 19 19

   * - FFT
     - Guard
     - P1, clean
     - P1, 3 dB
     - P2 and data
   * - 1K
     - 1/128
     - 1.000
     - 0.647
     - 0.104
   * - 1K
     - 1/32
     - 1.000
     - 0.661
     - 0.124
   * - 1K
     - 1/16
     - 1.000
     - 0.661
     - 0.160
   * - 1K
     - 19/256
     - 1.000
     - 0.662
     - 0.166
   * - 1K
     - 1/8
     - 1.000
     - 0.653
     - 0.211
   * - 1K
     - 19/128
     - 1.000
     - 0.657
     - 0.232
   * - 1K
     - 1/4
     - 1.000
     - 0.654
     - 0.323
   * - 2K
     - 1/128
     - 1.000
     - 0.651
     - 0.104
   * - 2K
     - 1/32
     - 1.000
     - 0.667
     - 0.092
   * - 2K
     - 1/16
     - 1.000
     - 0.659
     - 0.135
   * - 2K
     - 19/256
     - 1.000
     - 0.651
     - 0.103
   * - 2K
     - 1/8
     - 1.000
     - 0.655
     - 0.114
   * - 2K
     - 19/128
     - 1.000
     - 0.656
     - 0.106
   * - 2K
     - 1/4
     - 1.000
     - 0.664
     - 0.113
   * - 4K
     - 1/128
     - 1.000
     - 0.662
     - 0.118
   * - 4K
     - 1/32
     - 1.000
     - 0.655
     - 0.120
   * - 4K
     - 1/16
     - 1.000
     - 0.645
     - 0.118
   * - 4K
     - 19/256
     - 1.000
     - 0.641
     - 0.118
   * - 4K
     - 1/8
     - 1.000
     - 0.665
     - 0.119
   * - 4K
     - 19/128
     - 1.000
     - 0.651
     - 0.118
   * - 4K
     - 1/4
     - 1.000
     - 0.658
     - 0.306
   * - 8K
     - 1/128
     - 1.000
     - 0.654
     - 0.114
   * - 8K
     - 1/32
     - 1.000
     - 0.634
     - 0.114
   * - 8K
     - 1/16
     - 1.000
     - 0.648
     - 0.114
   * - 8K
     - 19/256
     - 1.000
     - 0.665
     - 0.114
   * - 8K
     - 1/8
     - 1.000
     - 0.635
     - 0.311
   * - 8K
     - 19/128
     - 1.000
     - 0.671
     - 0.114
   * - 8K
     - 1/4
     - 1.000
     - 0.663
     - 0.114
   * - 16K
     - 1/128
     - 1.000
     - 0.675
     - 0.101
   * - 16K
     - 1/32
     - 1.000
     - 0.638
     - 0.101
   * - 16K
     - 1/16
     - 1.000
     - 0.647
     - 0.143
   * - 16K
     - 19/256
     - 1.000
     - 0.651
     - 0.101
   * - 16K
     - 1/8
     - 1.000
     - 0.662
     - 0.102
   * - 16K
     - 19/128
     - 1.000
     - 0.650
     - 0.102
   * - 16K
     - 1/4
     - 1.000
     - 0.644
     - 0.102
   * - 32K
     - 1/128
     - 1.000
     - 0.644
     - 0.110
   * - 32K
     - 1/32
     - 1.000
     - 0.663
     - 0.126
   * - 32K
     - 1/16
     - 1.000
     - 0.679
     - 0.110
   * - 32K
     - 19/256
     - 1.000
     - 0.665
     - 0.110
   * - 32K
     - 1/8
     - 1.000
     - 0.659
     - 0.110
   * - 32K
     - 19/128
     - 1.000
     - 0.652
     - 0.110
   * - 32K
     - 1/4
     - 1.000
     - 0.632
     - 0.110

The largest data-symbol metric is 0.323 (1K, guard 1/4) and the lowest P1
peak at 3 dB SNR is 0.632. The reset value of ``p1_threshold`` is 0.45
(``0x7333``), which keeps 0.127 above every data-symbol metric and the
P1 side lobes and 0.18 below a P1 at 3 dB SNR. The second test of section
3.3 needs ``c / Eg`` of 7/8 of the threshold, 0.394 at reset, still 0.07
above every data-symbol metric. A threshold at or below
0.33 lets 1K symbols with a quarter guard start decodes, and the peak
search then relies on the rule of section 4.1 to keep the P1.

The measurement holds the P1 at the power of the data. In MISO, where the
two groups' P1s cancel in part, the prefix of the symbol before the P1 can
cross the threshold and count a P1_LOW.

4 Peak Search and Fractional Offset
===================================

4.1 Search rule
---------------

The search is idle until a sample is above the threshold while
``search_en_i`` is high and the search is armed. That sample becomes the
best sample ``pk``. For every later sample ``i``, if ``c(i) > c(pk)`` then
``pk = i``, and otherwise a hold count is increased. The count restarts at
zero on every new best sample. When it reaches 64, the peak is decided.
Equal values keep the earlier sample. If ``search_en_i`` is low at a sample
during the search, the search is abandoned without a result.

Every decision opens a decode window of 4,102 clocks, counted from the
decision. The result of the decode leaves in the last clock of the window,
so its timing does not depend on the decode itself, on a restart or on a
loan of the aux transform. A sample whose TD strobe lies at most 4,102
clocks after the strobe of the sample that made the decision meets the
window. The decode itself ends at most about 4,040 clocks after the
decision, a restart and a loan flush included.

Let ``cd`` be ``c(pk)`` of the last decision. After a decision, a sample
above the threshold starts a new search only when its ``c`` exceeds ``cd``,
until a sample below the threshold has been seen. Inside the window the
same condition holds for every sample, so the falling edge and the side
lobes of the P1 under decode never disturb it. Outside the window, once a
sample below the threshold has been seen, any sample above the threshold
starts a search. A sample reaches the search 38 clocks after its TD
strobe.

A decision inside the window of the previous one abandons that decode,
which gives no result, even when it has already ended. The new decode
starts 32 clocks after the decision if a decode or a loan is still running,
once their pipelines have drained, and reads part A of the new peak. Its
part A is then at most about 1,860 samples old, inside the history. Only the last
decision of a run of decisions gives a result, and it gives it within the
bound of section 11 counted from its own P1 end. Its fraction leaves with
the result, so the fraction of an abandoned decision never reaches the
NCO.

4.2 Outputs of the decision
---------------------------

The fractional offset comes from the angles of the best sample. With
``phi = ((pk + 1) mod 1024) * 64``::

   a    = a1(pk) - phi                 mod 2^16
   b    = a2(pk) + phi                 mod 2^16
   d    = b - a                        as signed 16 bits
   frac = a + (d >>> 1)                mod 2^16, as signed 16 bits

``frac`` is the angle that the carrier offset turns over 1024 samples, so
the NCO word that corrects it is ``frac << 6`` sign-extended. Its range is
half a P1 carrier on either side. It is kept with the decode and leaves on
``frac_o``, with a ``frac_valid_o`` pulse, in the clock of the result.

``peak_valid_o`` pulses in the same clock with the P1 end ``peak_end_o =
pa + 1`` of section 4.3, the index of the first sample after B, so the
frame controller can restart the symbol grid before the decode ends. The
result of that decision carries the same value in ``end_idx``. On one path
the decision falls 70 samples after the P1 end in the unit test, because
the search holds the peak for 64 correlator outputs and the correlator
output lags its input by a few samples. Under an echo the best sample can
lie up to 256 samples after the P1 end, and the decision follows it by the
same 70 samples.

4.3 P1 End and Part A Alignment
-------------------------------

Under two equal paths less than about 480 samples apart, ``c`` is flat
between the two P1 ends, and near 380 to 470 samples it also has flat
shoulders some 50 to 100 samples outside them, where the products of the
second path cancel those of the first. The best sample ``pk`` can lie
anywhere on those spans. Part A read between the two paths fails the
decode, because the differential products of section 8 then turn against
each other for some carrier spacings, while part A read at either P1 end
decodes. The P1 end is therefore taken at a path end ``pa`` chosen from
the early metric and the angles of the best sample, and part A is read
there. The grid, the P1 window of the frame controller and the delay
profiles all follow that end.

The level of a value ``v`` is ``lvl(v) = 4 t + f``, where ``t`` is the
position of its leading one (0 for ``v`` of 0 or 1) and ``f`` the two bits
below it, about a quarter octave per step. Over the samples of a search,
from the sample that started it to the sample that decided it, both
included, ``L`` is the highest ``lvl(e(i))`` and ``s`` is the first sample
with ``lvl(e(s)) >= L - 4``, the first sample that reached about half the
highest early metric. A search that starts after a decision and before
any sample below the threshold (a stronger sample of section 4.1) lies on
the same P1, so its samples count from the first sample of the search
before it, and the samples between the two searches count as well. With
``d`` of section 4.2::

   lead = (pk - s - 48) mod 2048
   pa   = pk                 when lead <= 48
   pa   = pk                 when lead >= 2032 in a first search
   pa   = pk - lead          when 48 < lead <= 200
   pa   = pk - (d >>> 7)     otherwise

The rising edge of ``e`` ends at the P1 end of the earliest path whatever
the later paths add. On one path ``s`` falls 43 to 88 samples before
``pk`` in the unit test, because the 128 products of ``Qe`` differ in size
and their sum grows unevenly, so a lead of up to 48 is taken as none and
``pk`` itself is the P1 end. A longer lead of up to 200 samples places the
end at the edge. In a first search, one that starts while no decode window
is open and not from a held decision, an edge up to 16 samples after the
peak also means that the peak sits at the end of the first path. A later
search lies past the peak of the decode that it abandons, so it takes the
angle position instead. Otherwise ``pk`` lies on a shoulder or on a peak of
its own, and ``d`` places the P1 end that dominates the angles ``d / 128``
samples before ``pk + 1``. ``pa`` lies between 256 samples before and 255
samples after ``pk``. The fractional offset and the timing of the decision
are those of sections 4.1 and 4.2.

5 History and Part A
====================

The history is a two-port RAM of 1024 words of 48 bits. Word ``(i >> 1) mod
1024`` holds ``r(i)`` for even ``i`` in bits 23:0 and for odd ``i`` in bits
47:24, each with ``re`` in the low 12 bits. The pair is written when the odd
sample arrives. The correlator reads ``r(i-1024)`` in the clock of each TD
strobe, and the read-back of part A uses the clocks between strobes.

Part A is ``A(k) = r(pa - 1505 + k)`` for ``k = 0 .. 1023``, with ``pa`` of
section 4.3. It is read two samples per clock, starting at the decision,
and derotated by the fractional offset::

   F      = sign-extended frac * 64          32 bits
   ph(k)  = k * F                            mod 2^32
   a(k)   = rot(8 * A(k), -ph(k)[31:16])

``a(k)`` is 2x16 bits and is written to position ``k`` of the aux transform.
``pa`` lies at most 256 samples before ``pk``, so at the decision the
oldest sample of part A is at most about 1,850 samples old, inside the
2,048 that the history holds.

6 Aux Transform
===============

The aux transform is a 1024-point transform with the FFT unit's arithmetic
(FFT document, section 4, with its rounding and the rules of 4.2 to 4.5) at
L = 10: five radix-4 decimation-in-frequency passes, twiddles from the same
table, and the block floating point pass shift of section 4.5 computed over
the aux data. Before pass 0 the block is the 1024 loaded values ``a(k)``.
The block exponent is not used, because the search and the decode do not
depend on the scale. Bin ``f`` of the result, ``X(f)``, sits at position
``pos(f)`` of the FFT document, section 4.2.

The data sit in four two-port banks of 256 words of 32 bits (``re`` in bits
31:16). Position ``n`` is in bank ``n[9:8] ^ n[7:6] ^ n[5:4] ^ n[3:2] ^
n[1:0]`` at address ``n >> 2``. The four positions of every butterfly and
any two positions ``2m`` and ``2m+1`` fall in four and two different banks.
One butterfly is read and one written back per clock, and a pass starts
when the previous one has been written completely.

7 Integer Offset Search
=======================

The bins are read once in ascending order ``f = 0 .. 1023``, and their
powers are accumulated for all 65 shifts ``s = -32 .. 32`` in parallel::

   Pw(f) = (X.re^2 + X.im^2 + 2^7) >> 8            unsigned 24 bits
   C(s)  = sum over k = 0 .. 852 with CDS(k) = 1 of Pw((k - 426 + s) mod 1024)

``C(s)`` is 34 bits. With ``R = min(p1_range, 32)``, the integer offset is
the shift in ``-R .. R`` with the largest ``C(s)``, and equal values keep
the smaller shift. A positive shift means that the signal lies higher in
frequency, so the NCO word that corrects it is ``int_off << 22``. Because
part A has been derotated by ``frac``, the residual offset is close to a
whole number of carriers, even when the true offset lies on a half carrier
or a carrier boundary.

8 S1 and S2 Decode
==================

The active carriers are taken in ascending ``k`` at the found shift ``s``,
and the i-th of them (``i`` from 0) is ``X_i = X((k - 426 + s) mod 1024)``.
For ``i = 1 .. 383``::

   y_i = X_i.re * X_(i-1).re + X_i.im * X_(i-1).im     33 bits
   z_i = rnd(y_i, 8)                                   25 bits
   u_i = -z_i when MSS(i) = 1, otherwise z_i

Carrier 0 has no reference and is not used. Carriers 1 to 63 carry S1 bits
1 to 63, carriers 64 to 319 carry S2 bits 0 to 255, and carriers 320 to 383
carry S1 bits 0 to 63 again. Active carriers past 383 are ignored. For every
pattern ``p`` (8 for S1, 16 for S2) the decoder accumulates over the
carriers of its field::

   corr(p) = sum of u_i * (1 - 2 bit(p, j))            36 bits
   den     = sum of |u_i|                              36 bits

The decoded value is the pattern with the largest ``corr``, equal values
keeping the lower index. Its metric, for S1 and S2 alone, is::

   m = 0                                   when corr <= 0 or den = 0
   m = min(65535, floor(corr * 2^16 / den)) otherwise

The metric is 65535 when every used carrier agrees with the pattern. The
quotient comes from a shift-and-subtract sequence of 17 steps.

The differential decode needs the channel phase to change little from one
active carrier to the next. Under a 0 dB echo this holds only when part A
is aligned with one of the paths (section 4.3). For a carrier map whose
active carriers come in runs of 1 to 6 adjacent carriers, the
floating-point model (``make p1-echo-float``) gives a metric of 0.80 to
0.98 with part A at either P1 end and 0.12 to 0.53 with part A halfway
between them, for echoes of 188 to 461 samples at 35 dB SNR. A map of
isolated carriers loses S1 under the same echo.

9 Result
========

Each decision gives exactly one result, whatever ``search_en_i`` does during
the decode, unless the datapath is reset or a later decision (section 4.1)
abandons the decode before the result. The fields of ``p1_o`` are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``end_idx``
     - ``pa + 1``
   * - ``s1``
     - Decoded S1 pattern, 0 to 7
   * - ``s2``
     - Decoded S2 pattern, 0 to 15
   * - ``int_off``
     - Integer offset in P1 carriers, -32 to 32
   * - ``frac_off``
     - ``frac`` of section 4.2
   * - ``metric``
     - The smaller of the S1 and S2 metrics
   * - ``ok``
     - Both metrics at least ``s_threshold``

10 Tables
=========

The detector keeps its four tables in one single-port RAM of 256 words of
32 bits, with the layouts listed in the table below. Word address ``a`` of a
table write sets 32 bits at once, and a write beyond the table is ignored.
The bank bit of the bus is ignored. Carriers 853 to 1023 read as inactive
whatever word 26 of ``TBL_P1_CDS`` holds.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Table
     - Words
     - Content
   * - 1 ``TBL_P1_CDS``
     - 27
     - Bit ``k mod 32`` of word ``k / 32`` is ``CDS(k)``, ``k = 0 .. 852``
   * - 2 ``TBL_P1_MSS``
     - 12
     - Bit ``i mod 32`` of word ``i / 32`` is ``MSS(i)``, ``i = 0 .. 383``
   * - 3 ``TBL_P1_S1``
     - 16
     - Word ``2p + j / 32``, bit ``j mod 32`` is bit ``j`` of S1 pattern ``p``
   * - 4 ``TBL_P1_S2``
     - 128
     - Word ``8p + j / 32``, bit ``j mod 32`` is bit ``j`` of S2 pattern ``p``

The tables are read serially. The integer search reads ``CDS`` as a stream
of one carrier per bin into a 65-carrier window, which it fills from carrier
394 while the aux transform runs. The decode reads ``CDS`` as a stream from
carrier 0, and for each group of 32 active carriers one ``MSS`` word and one
word per pattern of the field that the group lies in (8 for S1, 16 for S2),
loaded while the previous group is demodulated. A table write takes the RAM
port before either reader, so the tables must not be written while a decode
runs, because a decode would then mix old and new contents.

11 Latency
==========

The figures below are in clocks at 5 clocks per TD sample, counted from the
TD strobe of the last sample of B of the latest path. Under an echo the
P1 end given lies up to 256 samples before that sample. The steps follow one another, and only
the peak decision depends on the sample rate.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Clocks
   * - Correlator pipeline, TD strobe to peak search
     - 38
   * - Peak decision, 64 samples of hold
     - 321
   * - Part A read-back, 512 words on 4 clocks of 5, and derotation
     - 658
   * - Aux transform, five passes of 265 clocks
     - 1,325
   * - Integer search, 1,024 bins and up to 65 shifts
     - 1,093
   * - S1 and S2 decode, first table words, 853 carriers, pattern choice and
       metrics
     - 895
   * - Decode ends after the last sample of B
     - 4,327 (4,359 after an abandoned decode)
   * - Result after the last sample of B, at the end of the decode window
     - 359 + 4,102 = 4,461, 5,000 allowed

At the input conditioning rate of 1.25 input samples per TD sample (6.25
clocks per TD sample) the decision comes 64 samples later in clocks, and the
result about 4,540 clocks after the last sample of B.

The module asserts that TD strobes are at least 5 clocks apart, that the
writer never comes within 16 words of the history word being read back,
that every result belongs to a decision and that ``p1_valid_o`` and
``frac_valid_o`` are never unknown.
