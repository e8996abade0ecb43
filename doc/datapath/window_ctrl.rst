==============
Window Control
==============

1 Design
========

Window control (``zb_window_ctrl``) finds the guard interval after a decoded
P1 and then runs the symbol timer that places every FFT window. It watches
the time-domain (TD) stream and never holds it. Every position is a TD sample
index (``td.idx``), and all index arithmetic is modulo 2^32.

Acquisition starts on ``acq_start_i``. The guard correlator compares
samples with the samples one FFT length later, in windows placed on the
symbol grid that each guard length allowed by S2 predicts. At 16K and 32K a
sampling offset moves the copy of a prefix by up to two samples from that
partner, so a lag trial on the symbol before the search first picks the
partner lag. A guard is chosen
by the symbol period, not by the amount of correlation, because an echo
inside the guard lengthens the correlated part of every prefix but leaves
the period unchanged. The result is reported on ``guard_valid_o``, and the
timer starts at the first symbol that begins after the decision. Two more
prefixes of the chosen grid then locate the span in which every path
repeats its own prefix, and the first window is placed in its middle, so
the window lies in the ISI-free zone from the first delivered symbol. At every
slot boundary it takes one descriptor of the symbol plan from the frame
controller, reports the boundary on ``tick_valid_o`` and, for a symbol that
is delivered, sends the FFT a window command.

Once symbols are processed, the unit measures the delay profile of the
channel from the time-interpolated pilot grid of the channel estimator,
transformed by the aux transform that it borrows from the P1 detector between
P1 symbols. From the earliest and latest paths it places the window inside
the ISI-free zone, where every path sees only its own symbol, and signals each
move to the FFT so that pilots from both sides of a move still interpolate
(section 7).

The submodules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``zb_guard_corr``
     - Search parameters, sample offsets, guard result
   * - ``zb_guard_cand``
     - Candidate and placement windows, symbol grids, placement bins
   * - ``zb_guard_track_win``
     - Tracking windows and their bins
   * - ``zb_guard_pipe``
     - Segment buffer as one FIFO, correlation terms
   * - ``zb_guard_metric``
     - Window sums, balance angles, guard decision and prefix mean
   * - ``zb_guard_place``
     - Quiet span of the placement bins and the first window advance
   * - ``zb_guard_track_eval``
     - Tracking peak, carrier phase and loss of signal
   * - ``zb_guard_cordic``
     - Vectoring CORDIC shared by the decision and the tracking
   * - ``zb_symbol_timer``
     - Slot boundaries, plan handshake, ticks and window commands
   * - ``zb_window_delay``
     - TD stream of the FFT, 256 samples late
   * - ``zb_delay_profile``
     - Profile jobs: tap selection, aux transform loading, bin powers,
       quality tests, reading of the paths and earliest peak
   * - ``zb_win_place``
     - Delays in samples, placement rule and window offsets

2 Ports
=======

The ports are listed in the table below. ``plan`` is a valid/ready
interface. ``guard_valid_o``, ``tick_valid_o`` and ``win_valid_o`` are
one-cycle strobes without backpressure, and their data ports hold their last
value between strobes.

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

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
     - Fields used: ``win_advance``, ``hold_window``, ``dp_interval``,
       ``dp_threshold``, ``bank[b].fef_len``, ``bank[b].l_data``,
       ``bank[b].fc_present``
   * - ``td_valid_i``, ``td_i``
     - in
     - ``zb_td_t``
     - TD stream, one sample per strobe, strobes at least 5 clocks apart
   * - ``acq_start_i``, ``acq_p1_i``
     - in
     - ``zb_p1_res_t``
     - Start of acquisition. Fields used: ``end_idx``, ``s2``
   * - ``timer_stop_i``
     - in
     - logic
     - Stops acquisition and timer and returns to idle
   * - ``anchor_valid_i``, ``anchor_end_i``
     - in
     - logic ``[31:0]``
     - Restart of the timer at a P1 end with a known guard (section 6.4)
   * - ``anchor_fft_i``, ``anchor_guard_i``
     - in
     - ``zb_fft_size_e``, ``zb_guard_e``
     - FFT size and guard of the anchored grid, read with ``anchor_valid_i``
   * - ``anchor_keep_i``
     - in
     - logic
     - The anchor continues the running grid and keeps its placement
       (section 6.4), read with ``anchor_valid_i``
   * - ``guard_valid_o``, ``guard_o``
     - out
     - ``zb_guard_res_t``
     - Result of the guard search (section 5) or of an anchor (section 6.4)
   * - ``plan_valid_i``, ``plan_ready_o``, ``plan_i``
     - in, out, in
     - ``zb_sym_desc_t``
     - Symbol plan, one descriptor per slot
   * - ``tick_valid_o``, ``tick_o``
     - out
     - ``zb_tick_t``
     - One strobe per slot boundary with a descriptor (section 6)
   * - ``win_valid_o``, ``win_o``
     - out
     - ``zb_win_cmd_t``
     - FFT window command (section 6)
   * - ``fft_td_valid_o``, ``fft_td_o``
     - out
     - ``zb_td_t``
     - TD stream of the FFT (section 6.5)
   * - ``dp_valid_i``, ``dp_i``
     - in
     - ``zb_dp_tap_t``
     - Time-interpolated grid values from the channel estimator (7.1)
   * - ``aux_o``
     - out
     - ``zb_aux_req_t``
     - Aux transform request, load, start and bin reads (7.3)
   * - ``aux_i``
     - in
     - ``zb_aux_rsp_t``
     - Grant, abort, done and bin read data of the aux transform (7.3)
   * - ``settled_i``
     - in
     - logic
     - Timing loop of pilot tracking settled (7.2)
   * - ``stat_o``
     - out
     - ``zb_win_stat_t``
     - Profile status (7.8). The other fields are driven 0 by this section

``plan_ready_o`` is high for one cycle at each slot boundary and low at all
other times, including reset and any cycle with ``timer_stop_i`` or
``acq_start_i``.

3 Candidate Windows
===================

3.1 Mode of a Search
--------------------

The S2 value of ``acq_p1_i`` selects the FFT length N = 2^``fft_log2``
(``zb_pkg::s2_fft(s2[3:1])``) and the candidate set, which holds guard ``g``
where bit ``g`` of ``zb_pkg::s2_guard_mask(s2[3:1])`` is set. Candidate
lengths ``G(g) = zb_pkg::guard_len(size, g)`` grow with ``g``, ``Gmax`` is
the length of the longest candidate and ``P(g) = N + G(g)`` is the symbol
period that a candidate predicts. E is ``acq_p1_i.end_idx`` and every offset
below is a TD index minus E.

The search reads the reference symbol 2 and the C compared symbols
3 to 2 + C of every candidate's own grid. C is 7 when the candidate set
holds all seven guards (S2 codes 0, 2, 3 and 4) and 3 otherwise. Symbol 0 is
never read, so a burst over the first prefix has no effect. Symbol 1 is
read only by the lag trial of section 4.7.

3.2 Windows
-----------

In symbol k the window of candidate g covers the offsets
``m = k P(g) - G(g) + j s`` for ``j >= 0`` and ``m < k P(g) + G(g)``. The
offsets below ``k P(g)`` form the pre half, which lies before the prefix
that the candidate predicts, and the others form the main half, which is
that prefix. The stride s is the smallest of 1, 2, 4, 8 and 16 for which the
sum of ``2 G(g)`` over all candidates is at most ``s D``, where D is the
segment buffer depth (4096 in the Large build, 2048 in the Small build). s
divides every ``G(g)``, so all windows lie on one grid of offsets.

The table below lists the largest strides.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Mode
     - s, Large
     - s, Small
   * - 4K, all guards
     - 2
     - 4
   * - 8K, S2 code 1
     - 2
     - 4
   * - 16K, all guards
     - 8
     - 16
   * - 32K, S2 code 5 or 7
     - 4
     - not supported

3.3 Segment Buffer
------------------

The segment buffer is a single-port RAM of D words of 28 bits, each holding
one TD sample (``re`` in bits 13:0, ``im`` in bits 27:14). It is used as one
FIFO. A sample whose offset lies in the window of any candidate is written
once, and it is read back when its partner, the sample ``N + lag`` later,
arrives (section 4.7).
The write of a sample is issued three clocks after its strobe and the read
that it triggers one clock later, both from registers, so one port serves
both. The read data is registered before the products are formed. At most
``2 G(g) / s`` samples of each candidate wait in the FIFO, so the stride
rule keeps it from overflowing.

The lag trial of section 4.7 writes every sample on the grid of offsets from
``N + Gmin`` to ``N + 2 Gmax``, where Gmin is the length of the shortest
candidate, and these samples leave the FIFO before the first search window
sample is read. The placement windows of section 5.2 pass through the same
FIFO. With the trial and every lag, the FIFO holds at most 3,776 samples at
32K, 2,048 at 16K in the Large build and 1,024 at 16K in the Small build. Every
candidate writes them, because the choice is made only after their first
samples are stored, and their number at any time stays within the bound
above.

The search counts the TD samples strobed in the clock of ``acq_start_i`` or
later. If the first of them has an offset of 2N or more, the windows of
symbol 2 may have begun, and the search ends at once with ``found = 0``
(a late search). A P1 decode ends about 1,000 samples after E, so this
happens only after a stall of the frame controller.

4 Guard Decision
================

A 0 dB echo of delay T stretches the correlated span of every prefix from
G to G + T, and a longer candidate then sees as much correlation in its own
window as the transmitted guard, so no metric of one symbol can tell them
apart. The symbol period does not change with the echo. The decision
therefore compares where the correlation lies inside each candidate's
window in the reference symbol and in the compared symbols. On the grid of
the transmitted guard every symbol shows the same profile, whatever the
echo and whatever error the P1 end carries. On the grid of any other
candidate the profile moves by ``k (G - G(g))`` in symbol k, which changes
the balance between the pre and main halves.

4.1 Correlation
---------------

For every window offset m, when sample ``E + N + lag + m`` arrives (its
value is b), the stored sample at offset m (its value is a) is read, and the
products below are formed exactly. The partner lag is the result of the lag
trial (section 4.7) in the search and placement windows, and 0 in the
tracking windows.

- ``c = a * conj(b)``, so ``c.re = a.re b.re + a.im b.im`` and
  ``c.im = a.im b.re - a.re b.im`` (29 bits signed),
- ``e = a.re^2 + a.im^2 + b.re^2 + b.im^2`` (29 bits unsigned).

4.2 Window Sums
---------------

Each term is added to the sums of every candidate whose window holds its
offset. Per candidate g the unit keeps the complex sums below and the
energy sum ``F(g)``, which is the sum of e over the main halves of the
compared symbols. All sums are exact (44 bits) and cannot overflow.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Sum
     - Terms of c
   * - ``Rp(g)``
     - Pre half of symbol 2
   * - ``Rm(g)``
     - Main half of symbol 2
   * - ``Qp(g)``
     - Pre halves of symbols 3 to 2 + C
   * - ``Qm(g)``
     - Main halves of symbols 3 to 2 + C

4.3 Balance and Share Angles
----------------------------

After the last term of the search (the last main-half term of the longest
candidate in symbol 2 + C), the candidates are processed in order of
length. ``|X|`` denotes the ``out_mag`` result of the vectoring CORDIC of
section 4.5 on the complex sum X, and ``ang(x, y)`` the ``out_phase`` result
on the input ``(x, y)``, read as a signed 16-bit value. Both use Width 46
and Iter 12. For each candidate:

- ``Ar(g) = ang(|Rp(g)|, |Rm(g)|)`` and ``Aq(g) = ang(|Qp(g)|, |Qm(g)|)``,
  both between about 0 and 16384 (a quarter turn),
- ``d(g) = |Aq(g) - Ar(g)|``, the balance distance,
- ``S(g) = ang(F(g), |Qm(g)|)``, the share angle. With the CORDIC gain of
  1.647, ``tan S(g)`` is 0.823 times the mean correlation coefficient
  ``2 |Qm(g)| / F(g)`` of the compared main halves, so S(g) runs from 0 for
  noise to about 7,185 for a prefix without noise or echo.

4.4 Decision
------------

Smax is the largest S(g) over the candidates of the mode. A candidate passes
when both tests below hold:

- the gate ``S(g) > 2862``, a mean coefficient above 0.342, which holds when
  the candidate's grid still meets a prefix in the compared symbols,
- the share test ``16 S(g) >= 13 Smax``.

The share test removes a wrong candidate whose grid meets the transmitted
prefix in only one or a few of the compared symbols. In the others its main
halves hold data, so with j of C symbols it collects about j / C of the
correlation that the transmitted grid collects from the same channel. With
few terms the data can lift such a candidate over the gate, and its balance
distance is then random and can beat the transmitted guard (1/128 against a
transmitted 19/128 at 2K in the Small build, with 8 terms a symbol). The
transmitted grid meets a prefix in every symbol, so its share is the largest
or close to it (section 4.6).

A candidate that passes replaces the best so far if there is none yet or if
its ``d(g)`` is strictly smaller, so a tie keeps the shorter guard. The
guard is found if any candidate passes.

The unit measures each candidate in 36 clocks, six CORDIC operations for the
balance angles and a seventh for S(g), and stores S(g) and d(g) in the
candidate's reference pre-half sum, which is not read again. A pick pass of
one clock per candidate then applies the tests. With seven candidates the
result follows the last term by 260 clocks. The margin that section 5 leaves
before the first slot is 64 samples less the partner lag, at least 62
samples or 310 clocks.

4.5 Vectoring CORDIC
--------------------

``zb_cordic_vec`` with parameters W (Width) and I (Iter) works on two's
complement values of W + 2 bits. With input ``(x_in, y_in)``:

1. If ``x_in < 0`` then ``x0 = -x_in``, ``y0 = -y_in``, ``z0 = 32768``.
   Otherwise ``x0 = x_in``, ``y0 = y_in``, ``z0 = 0``.
2. For ``i = 0 .. I-1``: if ``y(i) > 0`` then
   ``x(i+1) = x(i) + (y(i) >>> i)``, ``y(i+1) = y(i) - (x(i) >>> i)`` and
   ``z(i+1) = z(i) + T[i]``. Otherwise
   ``x(i+1) = x(i) - (y(i) >>> i)``, ``y(i+1) = y(i) + (x(i) >>> i)`` and
   ``z(i+1) = z(i) - T[i]``. The z values wrap modulo 2^16.
3. ``out_mag`` is bits W:0 of ``x(I)`` read as unsigned, and ``out_phase``
   is ``z(I)``.

The table T holds 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5,
3, 1, 1, 0 (units of 2^-16 turn). The latency is I + 1 clocks.

Window control computes the same steps in ``zb_guard_metric`` on one
register set, with three micro-rotations a clock, because the decision and
the tracking measurement need only one result at a time. The input is folded
as it is registered, each later clock applies three micro-rotations, and the
result is valid I / 3 + 1 clocks after the input (5 clocks with I = 12). The next input may be given in the
clock in which the result is valid, never earlier.

4.6 Performance
---------------

The share test was measured with the model on 13,915 searches, before the
lag trial of section 4.7 was added, and has not been measured again since. They cover
every S2 group of 1K to 16K at the strides of both builds and 16K and 32K at
the Large stride, every guard of each group, pilot patterns Dx 3, 6 and 12
with Dy 2 and 4, and four channels: one path, an echo of 0.45 at 10 samples
(31 dB SNR), and a 0 dB echo at 10, 50 and 90 percent of the guard (25 dB).
The P1 end lies between 3 samples before the first path and 3 samples after
the last. The table below gives the largest ratio ``S(g) / S(t)`` of a wrong
candidate g to the transmitted guard t, against the limit 13/16 = 0.8125.

.. list-table::
   :header-rows: 1
   :widths: 50 14 18

   * - Wrong candidate
     - C
     - Largest ratio
   * - Meets a prefix in one compared symbol or none
     - 7
     - 0.65
   * - Meets a prefix in one compared symbol or none
     - 3
     - 0.58
   * - Meets prefixes in several, not all, compared symbols
     - 3 and 7
     - 1.09

The transmitted guard passed the share test in every search where it passed
the gate, with S(t) at least 0.92 Smax. The candidates of the last row are
near guards under a 0 dB echo, and the balance distance decides between them
and the transmitted guard. One search chose a wrong guard (2K, 19/256 taken
as 1/16, 0 dB echo at 90 percent with the P1 end on the echo). In 43
searches, all of guard 1/128 at 1K and 2K under a 0 dB echo, the
transmitted guard missed the gate and no guard was found.

``make test-window`` includes three cases with the echo of 0.45 at 10
samples on Dx 6, Dy 2 frames (2K guards 19/128 and 1/32, 4K guard 19/128).
In the first, with the P1 end one sample early, 1/128 meets the prefix in
one compared symbol and has ``S = 3213`` against 7111 for 19/128 in the
Small build, so it passes the gate but not the share test.

``make test-window-sweep`` sends every guard of the 1K, 8K and 32K S2
groups from the model transmitter through a 0 dB echo at 10, 50 and 90
percent of the guard, with white noise at 25 dB SNR, and checks the guard
found against the transmitted one. All 60 cases find the transmitted guard
in the Large build with the lag trial of section 4.7. The sweep was not run
on the Small build.

``make test-window`` runs seven of the cases in the Large build and the six
without 32K in the Small build. The windows of 1/16 and 19/256 drift apart
by only 12 samples per symbol at 1K, which is why the modes with all seven
guards compare seven symbols.

Under a sampling offset, the model gives the share angles below for one
path at 35 to 37 dB SNR. Without the lag trial, the transmitted guard at
32K reads S = 1,463 to 2,245, below the gate.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Mode
     - Offset
     - Lag
     - S of the transmitted guard
   * - 32K, guard 1/128
     - +50 ppm
     - -2
     - 6,319
   * - 32K, guard 1/128
     - -50 ppm
     - +2
     - 6,133
   * - 32K, guard 1/32
     - +50 ppm
     - -2
     - 6,369
   * - 32K, guard 1/32
     - -50 ppm
     - +2
     - 6,287
   * - 32K, guard 1/128
     - 0
     - 0
     - 7,183
   * - 16K, guard 1/4
     - +50 ppm
     - -1
     - 6,991
   * - 16K, guard 1/128
     - -50 ppm
     - +1
     - 6,807

Every wrong candidate of these searches reads S = 1,779 or less. The unit
test of window control finds the guard, bit-true with the model, at 32K
guard 1/128 under +50 ppm and guard 1/32 under -50 ppm, and at 16K guard
1/4 under +50 ppm.

4.7 Partner Lag
---------------

A sampling offset r moves the copy of every prefix by ``-N r`` samples from
its partner, 1.64 samples at 32K and 50 ppm. The carriers fill about 0.83 of
the sample rate, so a lag error of x samples keeps about
``sin(0.83 pi x) / (0.83 pi x)`` of the correlation, 0.21 at 1.64 samples
and 0.74 at half a sample. The search therefore pairs every sample with the
sample ``N + lag`` later, with the lag chosen by a trial before the
reference symbol.

The trial tries the lags -L to L with ``L = N / 16384``, which is 1 at 16K,
2 at 32K and 0 at the other sizes, where no trial is made and the lag is 0.
A residual of at most half a sample then covers sampling offsets up to
``(L + 0.5) / N``, 76 ppm at 32K and 92 ppm at 16K, and 61 ppm at 8K
without a trial.

The trial window of candidate g is the main half of its symbol 1, the
offsets ``N + G(g) + j s`` below ``N + 2 G(g)``, and the trial window of the
transmitted guard is a prefix. Each sample of a trial window (value a) is
read when the sample ``N + L`` later arrives, and in step j (0 to 2L, one
step a clock) it is multiplied as in section 4.1 with the sample j before
that one, so step j tries the lag ``L - j``. The product c of step j is shifted right
arithmetically by ``w = log2 N - t(g') - log2 s``, where g' is the shortest
candidate whose trial window holds the offset and t is 7, 5, 4, 4, 3, 3
and 2 for guards 1/128 to 1/4, so that ``2**w`` is the largest power of two
not above ``G(g') / s``. Every window then weighs about the same, and the
few terms of a short prefix are not lost in the data of the longer windows.
The exact sums ``T(j)`` of the shifted c.re and c.im stay below 2**31.

After the last trial term, the last sample of the longest candidate's trial
window, the sums are read in order of j and each is measured as
``max(h, h - (h >> 3) + (l >> 1))`` of the larger h and the smaller l of
``|T(j).re|`` and ``|T(j).im|``. The first j with the largest measure is
taken, and the lag is ``L - j``. The pick takes ``2 L + 3`` clocks, and the
first read of symbol 2 follows at least ``N / 2`` samples later. The trial
sums are held in the compared pre-half sums of guards 0 to 2L, which are
cleared as they are read.

A search whose first sample has an offset of N or more may have missed
trial samples, so it makes no trial and keeps the lag 0. Noise gives a
random lag and still fails the gate. Every candidate uses the same lag, so
the share test compares the candidates as without an offset.

5 Guard Result and Placement
============================

5.1 Result
----------

The result is sent once per search on ``guard_valid_o``, with the fields
below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``found``
     - 1 if a candidate passed its gate, 0 otherwise or for a late search
   * - ``guard``
     - The chosen candidate, 0 when ``found = 0``
   * - ``grid_start``
     - E, the start of symbol 0 (the first P2 symbol)
   * - ``first_sym``
     - The smallest k of at least 2 with ``k P(g) >= (3 + C)(N + Gmax) + 64``
       for the chosen guard g, 0 when ``found = 0``

The last term of the search has the partner offset
``(3 + C)(N + Gmax) - s + lag``, so the first slot of the timer starts at
least ``64 - lag`` samples after it and the decision is known by then. This offset plus 64 is
the freeze offset Fz. With ``found = 0`` the unit returns to idle. The
search assumes that the frame holds at least ``first_sym`` symbols after its
P1 (7 at 32K, 7 or 8 at 8K and 11 to 13 at the other sizes), because a P1 inside the
compared symbols breaks the period.

5.2 Placement Windows
---------------------

Two equal paths make the P1 correlation flat between them, and some echoes
put its peak on a shoulder outside them, so the P1 end E, although taken at
the earliest path, can still lie off it, and no fixed advance from it keeps
the window inside the ISI-free zone. The first windows of a
searched grid are therefore placed from the prefixes themselves.

With the chosen guard G, its period P = N + G and the search stride s, the
placement windows are those of the K symbols from kp, where kp is the
smallest k with ``(k + 1) P - 2 G >= Fz``. K is 2 where ``G >= 32 s`` and 8
otherwise, so that a bin below holds at least 4 terms. The windows cover the
offsets ``k P - G + j s`` below ``k P + G``, as the search windows do, and
their partners arrive after the decision. Every candidate continues its own
windows at its own kp with its own K, and only the terms of the chosen guard
are used.

The window position ``pos = j s`` of a term goes to bin
``i = floor(2**b pos / G)``, with b = 4 where ``16 s <= G`` and b = 3
otherwise, so there are ``2**(b+1)`` bins of G / 2**b samples over the
window. Each term adds

  m = max(0, Ms e - 2 (c.re Sn.re + c.im Sn.im)) >> 8   (30 bits unsigned)

to its bin. Sn is ``Qm(g)`` of the chosen guard g (section 4.2), shifted
right arithmetically, one bit a clock, until both parts lie in -128 to 127,
and Ms is
``max(h, h - (h >> 3) + (l >> 1))`` of the larger and the smaller of
``|Sn.re|`` and ``|Sn.im|``, which lies between 0.97 and 1.008 times
``|Sn|``. Both are ready at most 40 clocks after the guard result, before
the first placement term, which follows the freeze offset. The term
is ``|Sn| |a - b e**(-j phi)|**2 / 256`` to within that factor, with phi
the angle of Sn, so b is turned back by the carrier phase that the search
measured. Where every path repeats its prefix, m holds noise alone whatever
the carrier offset, while ``|a - b|**2`` would rise to twice the level of
the loud bins at half a carrier. The bins hold exact sums ``D(i)`` of m over
the K windows (40 bits), in the window sums of section 4.2: bin i in sum
``(i / 2) mod 4`` of guard ``i / 8``, in the real part for an even i and in
the imaginary part for an odd i. A term is added four clocks after it
arrives, and each bin is loaded by its first term in the first window.

5.3 Quiet Span and Advance
--------------------------

A path of delay d repeats its prefix over ``[d, d + G)`` from the start of
the prefix of the earliest path. Where every path repeats its prefix, a and
b differ by noise alone, and elsewhere m holds the power of at least one
path. The quiet span of low bins is therefore the ISI-free zone of window
starts, measured on the grid, whatever the P1 end and the path powers.

A sampling offset of r moves b by N r samples against a, less the partner
lag of the lag trial at 16K and 32K (section 4.1), so the zone bins rise to
a share of the loud bins that grows with that slip. Under 50 ppm the slip is
at most about 0.4 samples at every size, and the share is a few percent at
4K and 16K and about a fifth at 8K and 32K. Each bin sums few terms, so the
zone bins then scatter about that floor by up to half of it. The run level L below therefore holds twice the lowest bin.
Its share of the range is kept small, a sixty-fourth, because a bin where
only a weak echo fails to repeat its prefix lies a little above the zone. An
echo 10 dB down raises such a bin to about a twentieth of the loud bins, and
its few terms can bring it down to a third of that.

After the last placement term is added to its bin:

1. ``Dlo`` and ``Dhi`` are the smallest and the largest ``D(i)``, imin is
   the smallest i with ``D(i) = Dlo``, and
   ``L = 2 Dlo + ((Dhi - Dlo) >> 6)`` (41 bits).
2. The run is the longest span of consecutive bins that holds imin and in
   which every ``D(i)`` is below L. With ``H = Dlo + ((Dhi - Dlo) >> 1)``,
   each bin of the run and the one bin on each side of it (where it exists)
   weighs ``q(i) = max(0, H - D(i))``, and every other bin weighs 0. ``Q0``
   is the sum of q(i) and ``Q1`` the sum of ``i q(i)``, both exact.
3. ``u = floor(16 (2 Q1 + Q0) / Q0)`` by a restoring division of 10 steps,
   the weighted centre in half bins with 4 fraction bits.
4. ``x = (u G + 2**(b+4)) >> (b + 5)``, the centre in samples from the start
   of the window, rounded.
5. The advance is ``A = min(2 G - x, G - 1)``. With ``Q0 = 0`` it is
   ``G >> 1``.
6. With ihi the last bin of the run, ``De = D(ihi + 1)`` and
   ``Dn = D(ihi + 2)`` (Dhi when ihi + 2 is past the last bin), the part
   of bin ihi + 1 below Dn is ``f = min(31, floor(32 (Dn - De) / (Dn - Dlo)))``
   by a restoring division of 5 steps, and f is 0 when ``Dn <= De`` or
   ``Dn <= Dlo``.
7. ``y = ((32 (ihi + 1) + f) G + 2**(b+4)) >> (b + 5)``, the end of the
   run in samples from the start of the window, and the zone advance is
   ``Az = min(2 G - y, G - 1)``. A run that ends at the last bin gives
   ``Az = 0``, and ``Q0 = 0`` gives ``Az = G >> 1``.

The window of a slot then starts x samples after ``B - G``, in the middle of
the zone. The resolution is a sixteenth of a bin, which is below one sample
only at guards of 16 samples or less. Outside the zone a bin of a path
region holds as few as 4 terms, whose sum can fall well below its mean, so
only the run around the lowest bin is taken.

The window start lies within a quarter of the zone width of the middle of
the zone, or within half a bin (G/32 or G/16) of it where the zone is
narrower than two bins, at carrier offsets up to 0.4 carrier, for the
channels of the table below. The unit test of window control
(``make test-window``) holds the placement to the quarter of the zone width
on the cases of the table, in both builds.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Channel
     - Cases
   * - One path, every FFT size, sampling offsets up to 50 ppm
     - 8K guard 1/4 at +50 and -50 ppm, 16K guard 1/4 and 4K guard 1/32 at
       +50 ppm, 32K guard 1/32 at -50 ppm
   * - 0 dB echo anywhere inside the guard, with or without a sampling
       offset of 50 ppm
     - 2K guard 1/4 with the echo at 461 samples and carrier offsets of
       -0.27 and 0.37 carrier, 8K guard 1/4 with the echo at 1,843 samples
       at +50 ppm
   * - Echo 10 dB down anywhere inside the guard
     - 2K guard 1/4 with the echo at 461 samples, without a carrier offset
       and at 0.37 carrier

A path weaker than about a sixtieth of the strongest, noise at low SNR, or
a path less than twice the drift floor above it under a sampling offset
still leaves bins beside the zone below L, and moves the centre towards
them. A 10 dB echo at 461 samples at 2K guard 1/4 puts the window start
about 7 samples from the middle of the 51-sample zone, and an echo 7 dB
down at the same delay at 10 dB SNR about 20 samples from it, still inside
the zone.

The end of the zone, y samples after ``B - G``, is the start of the useful
part of the earliest path, and Az is the advance of a window that starts
there (7.6). Past that point only the earliest paths are heard, so bin
ihi + 1 rises above Dlo in proportion to the part of it that lies past the
point, up to about the level of the next bin.

A and Az are sent to the timer at most 200 clocks after the last placement
term. The timer sends no window before then, and the first windowed boundary
is the first one at an offset of at least ``R = (kp + K) P - s + 64`` from E.
That is symbol ``kp + K + 1``, with kp equal to ``first_sym - 1`` or
``first_sym``, so it lies K or K + 1 symbols after ``first_sym`` (2 or 3
where K = 2, and 8 or 9 where K = 8). The unit stays busy until the last
placement term and starts no tracking window before.

6 Symbol Timer
==============

6.1 Slot Boundaries
-------------------

With the guard found, the first boundary is
``B = E + first_sym (N + G)``. A boundary
is reached when a TD sample arrives with ``(idx - B)`` at 0 or more, read as
a signed 32-bit value, so a boundary that is already passed is taken at the
next sample. ``plan_ready_o`` is high in the clock after that sample. If
``plan_valid_i`` is high in that clock, the descriptor d is taken and the
next boundary is ``B + L(d)``, with L from the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``d.slot``
     - Slot length L(d) in samples
   * - ``SLOT_P1``
     - 2048
   * - ``SLOT_FEF``
     - ``cfg_i.bank[d.bank].fef_len`` (must be 1 or more)
   * - ``SLOT_P2``, ``SLOT_DATA``, ``SLOT_FC``
     - ``2^fft_log2(d.fft_size) + guard_len(d.fft_size, d.guard)``

If no descriptor is offered, the next boundary is ``B + N + G`` with N and G
of the acquisition, no tick or window is sent, and a sticky missed-plan flag
is set. A missed plan is an error of the frame controller, and an assertion
reports it.

6.2 Ticks and Windows
---------------------

The tick and the window command leave one clock after the descriptor is
taken (two clocks after the boundary sample). The tick carries
``start = B`` and the descriptor. A window command is sent when ``d.slot`` is
``SLOT_P2``, ``SLOT_DATA`` or ``SLOT_FC``, ``d.deliver`` is set and the
advance of the grid is known (at once on an anchored grid, from section 5.3
on a searched grid), with the fields below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``start``
     - ``B + G - A - Dt``, with ``G = guard_len(d.fft_size, d.guard)``, the
       advance A of section 6.3 and the placement offset Dt of section 7.6
   * - ``move``
     - ``Dt - Dr``, the offset from the phase reference of section 7.6
   * - ``desc``
     - d with ``seq`` replaced by the window count

The window count starts at 0 after reset, is stamped into every window, and
then advances by one, wrapping at 256. The tick carries the same ``seq`` as
the window of its slot, and a tick without a window carries the count of the
next window. The count is not cleared by ``acq_start_i`` or
``timer_stop_i``. A slot with ``d.deliver`` set that gets no window because
the advance is not yet known leaves no cells. Window start is always at
least one sample after the boundary (A + Dt is at most G - 1), so the
command reaches the FFT before its start sample, which arrives at least 5
clocks after the boundary sample.

6.3 Window Advance
------------------

The window is placed A samples into the guard rather than at its end. On a
grid from a guard search, A comes from the placement of section 5.3 and is
kept until the next start. On an anchored grid, A is
``min(cfg_i.win_advance, G >> 1, 128)``, taken when the timer starts, except
after an anchor that keeps the grid, which keeps the A of the grid it
continues (section 6.4).

Inside the guard the window sees a cyclic shift of the symbol, which the FFT
turns into the phase slope ``-2 pi k A / N`` across carriers. The slope is
the same in every symbol, so the channel estimate absorbs it.

6.4 Anchor
----------

An anchor restarts the timer at a P1 end E given by the frame controller,
with the FFT size and guard of the frame, and runs no guard search. It
arrives together with ``timer_stop_i``, which clears the old grid in the
same cycle. With ``G`` and ``A`` of section 6.3 for the anchored mode and
``I`` the index of the last sample that the FFT has received before the
anchor (section 6.5), the first symbol is chosen as below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Condition, as a signed 32-bit difference
     - ``first_sym``
     - First boundary B
   * - ``E + G - A - I > 4``
     - 0
     - E
   * - otherwise
     - 1
     - ``E + N + G``

The margin of 4 samples covers the few clocks between the anchor and the
first window command. Boundary 0 normally lies in the past, and it is taken
at the next sample as in section 6.1. In the clock after the anchor the unit
sends one guard result with ``found = 1``, the given guard,
``grid_start = E`` and ``first_sym`` from the table, and starts the timer
from B with the miss length ``N + G``. A stop or an ``acq_start_i`` in that
clock cancels both.

An anchor with ``anchor_keep_i`` high continues the grid that it stops. The
frame controller raises it only for the anchor after a timed FEF interval
(interface specification, section 9.4). That P1 end is the predicted end of
the FEF P1 plus the FEF length, so it lies on the old grid, and the channel
is the one that the delay profile measured before the FEF. Such an anchor
keeps the values below from the timer that it stops, and with them the
position of every window against its slot boundary.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Value
     - Kept from the stopped grid
   * - Advance A
     - The advance of section 6.3 in force, from section 5.3 or from the
       anchored rule, in place of ``min(cfg_i.win_advance, G >> 1, 128)``
   * - Zone advance Az
     - The value of section 5.3, or 4 on an anchored grid
   * - Placement
     - Dt, Dr, Ep and ``placed`` of section 7.6

The first-symbol test of the table then uses the kept values, with A + Dt in
place of A (``E + G - A - Dt - I > 4``, E being the P1 end of the anchor).
When the kept window of symbol 0 passes the test, the grid starts at symbol
0 with the kept values. When it fails, the anchor keeps nothing and starts
as an anchor with ``anchor_keep_i`` low, which windows symbol 0 (6.5), so
P2 symbol 0 of the frame after a timed FEF is always windowed. The anchor
must carry the FFT size and guard of the grid that it continues.

The kept window can only fail after a FEF that is short against the guard.
The anchor comes when the FEF P1 is resolved, at most G + 1,396 samples
after its predicted end (interface specification, section 9.3), and E lies
BANK_FEF_LEN samples after that end, so the test holds whenever
``A + Dt < BANK_FEF_LEN - 1144``. With A + Dt at most G - 1 and BANK_FEF_LEN
at least 4,096, it can fail only for guards of 2,953 samples or more (16K
guard 1/4, 32K guards 1/8, 19/128 and 1/4). The frame after such a FEF is
then windowed as after a trial until its first job.

Every start other than a kept anchor clears the values of the table, so A
is the anchored or the searched advance and the placement state is 0:

- a guard search (``acq_start_i``), which covers a new acquisition and a
  re-time after an open FEF interval,
- an anchor with ``anchor_keep_i`` low, which covers a trial grid from a
  detected P1 peak and the grid resumed after a failed trial,
- a stop alone.

A trial grid is taken from a detected P1 peak in the parameters-needed state
or in an open FEF interval, where the position of the grid is not known in
advance, so a placement measured on an earlier grid is not carried onto it.
The grid resumed after a failed trial follows a trial, which has already
cleared the placement.

6.5 FFT Sample Delay
--------------------

The FFT takes its TD stream from ``fft_td_o`` rather than from the input
conditioning, delayed by D = 256 samples. Sample k leaves three clocks after
the strobe of sample k + D with its own index, so window starts keep their
meaning. Nothing leaves during the first D strobes after the datapath reset.
A P1 peak is decided about 75 samples after its P1 end on one path, and at
most about 75 samples plus the echo delay after it under an echo inside the
guard, because the P1 end is that of the earliest path. The window of
symbol 0 after an anchor (``E + G - A``, at least ``E + 4``) therefore lies
ahead of the FFT by more than the margin of section 6.4, at every guard and
wherever the P1 lies. A trial snapped to an old boundary (interface specification,
section 9.3) gives an E up to G + 32 samples before its own P1 end, and the
cap of 128 on A keeps the window at least 26 samples ahead even then. First
symbol 1 is therefore only taken by an anchor whose P1 end lies more than
about 250 samples in the past.

The samples sit in a single-port RAM of 128 words, two samples to a word.
The old sample of a position is read in the clock after the strobe and the
new one written into its half of the word in the next clock, under the bit
mask. The delay adds D samples to the latency from the input to every
output beat.

7 Delay Profile and Placement
=============================

7.1 Grid Values
---------------

The channel estimator passes every time-interpolated value of its Dx grid to
window control on ``dp_valid_i`` and ``dp_i``, in grid order, one value per
strobe, as its frequency interpolator takes it. The fields of ``dp_i`` are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``re``, ``im``
     - Grid value h(g), 16 bits signed each, derotated by the common phase of
       its symbol
   * - ``first``
     - 1 for the first value of a symbol (g = 0)
   * - ``grid_last``
     - Index Kg of the last grid value of the symbol
   * - ``spacing_log2``
     - sl, where the grid spacing is s = 3 * 2^sl carriers (sl = 0 for P2
       symbols, log2(Dx / 3) otherwise)
   * - ``desc``
     - Descriptor of the symbol, as stamped by the window command

Value g belongs to active carrier ``g * s``. A symbol gives Kg + 1 values.

7.2 Job Start
-------------

A profile job covers the grid values of one symbol. It starts at the
``first`` strobe of a symbol when all of the conditions below hold, and
otherwise the symbol is not profiled:

1. the timer runs and ``cfg_i.hold_window`` is 0,
2. no job is running,
3. the job is due: no job has completed since the timer started, or
   ``(desc.seq - S) mod 256 >= cfg_i.dp_interval``, where S is the ``seq`` of
   the symbol of the last completed job,
4. ``desc.slot`` is ``SLOT_P2``, or it is ``SLOT_DATA`` or ``SLOT_FC`` with
   ``desc.bank_valid`` set and ``settled_i`` high,
5. the last descriptor taken by the timer, t, has the same ``frame_idx`` as
   ``desc``, its slot is ``SLOT_P2``, ``SLOT_DATA`` or ``SLOT_FC``, and it
   leaves at least 2 symbols (``DpLeadSyms``) before the end of its frame,
   that is ``F - 1 - t.sym_idx >= 2``. With ``t.bank_valid`` set, F is
   ``n_p2 + l_data + fc_present`` of bank ``t.bank`` (``n_p2`` is 16, 8, 4,
   2, 1 and 1 for 1K to 32K). Without it, F is ``n_p2`` when t is a P2 slot
   and 0 otherwise,
6. the symbol was windowed at or after the last move of the phase
   reference: ``(desc.seq - R) mod 256 < 128``, where R is the window count
   of the window that moved it (7.6), or of the first window after the timer
   start,
7. the aux transform is granted in the clock after that strobe (7.3).

Condition 5 is the no-job zone around an expected P1. The next P1 of a frame
with a matching bank starts no earlier than two whole symbols after the
boundary of t, and a job lasts less than two symbols of every mode unless the
channel estimator is held by backpressure or the job waits for the tracking
windows after a timer start (7.7). Without a matching bank the
P1 position is not known, and only P2 symbols that are followed by at least
two more P2 symbols start a job. A symbol that is not profiled leaves the job
due, so the next symbol that meets the conditions is tried.

The grid of a data or frame-closing symbol is interpolated in time over
pilots of up to Dy - 1 symbols before and after it. While the sampling
offset is not yet corrected, every symbol arrives later than the one before,
and the interpolated grid shows a replica of each path at a multiple of
N / (Dx Dy) samples from it, which the placement would take for a second
path. Such a symbol therefore starts a job only while pilot tracking reports
the timing loop settled (``settled_i``, driven by ``timing_settled_o`` of
pilot tracking). The quality tests of 7.5 do not replace this rule, because
replicas within one guard of their path form a profile that passes both. A P2 grid holds only the pilots of its own symbol and starts
a job at any time, so a receiver whose timing loop has not settled still
places its window once per frame.

7.3 Aux Transform Loan
----------------------

The aux transform belongs to the P1 detector, which lends it on request. The
request ``aux_o.req`` is raised in the clock after the ``first`` strobe of a
job and held until the job ends. The detector grants it (``aux_i.gnt`` high
in the same clock) only while no P1 decode runs and no peak decision is made
in that clock, and then keeps the grant until the request falls. A job whose
first request is not granted ends at once. While granted, the aux load, start and bin
read inputs of ``zb_p1_aux`` are driven from ``aux_o``.

A peak decision of the P1 detector while the aux transform is lent aborts the
job: in that clock ``aux_i.abort`` is high, the grant falls, the aux transform
is flushed and window control drops the job without a placement. The decode
of the new peak then waits 32 clocks, as after an abandoned decode, before
it loads part A, so no butterfly of the job writes into its data. A timer
stop or start, and a window command with ``sym_idx = 0`` (7.6), also end a
running job without a placement, because the job's delays would then be
measured from another phase reference.

7.4 Transform Input
-------------------

The decimation m depends on the guard of the profiled symbol and on sl, so
that the delay span of the profile, N / (s * 2^m) samples, is at least four
guards where the grid allows it:

  m = max(0, m0 - sl),   m0 = 3 for guard 1/128, 1 for 1/32, 0 otherwise.

Where the grid does not allow it, the span is shorter. With the guard a
fraction g of N, the span is ``1 / (g s 2^m)`` guards, whatever N, and the
table below gives the pairings of grid and guard whose span is less than
the 2 C of section 7.5 (C the cap, 2 G + G/8 + 8 samples at most). A MISO
grid takes m of at least 1, so it has half the span of a SISO grid of the
same spacing.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Span
     - SISO grid (s = 3 for P2 and Dx 3)
     - MISO grid
   * - 4/3 G
     - s = 3 at 1/4, Dx 6 at 1/8, Dx 12 at 1/16, Dx 24 at 1/32
     - s = 3 at 1/8, Dx 6 at 1/16, Dx 12 at 1/32
   * - 1.12 G
     - Dx 6 at 19/128, Dx 12 at 19/256
     - s = 3 at 19/128, Dx 6 at 19/256
   * - below G
     - Dx 6 at 1/4, Dx 12 at 1/8 and more, Dx 24 at 1/16 and more
     - s = 3 at 1/4, Dx 6 at 1/8 and more, Dx 12 at 1/16 and more,
       Dx 24 at 1/32 and more

On a span of 4/3 G a channel within the guard can fit more than one
reading, and section 7.5 chooses among them. On a span of 1.12 G the cap
is seven eighths of the span, below the guard, and on a span below G a
spread beyond the span folds onto itself (7.9). The pairings of the table
that the pilot patterns of the standard leave out can still be loaded.

In a MISO symbol m is at least 1. Its grid values hold H1 + (-1)^g H2
(channel estimator document, section 10.1), so the second transmitter would
appear half the delay axis away from its paths, while the even values hold
H1 + H2 and show the paths of both.

With M = 2^m, the job takes the grid values with g mod M = 0 and g < 1024 M,
so it loads L = min(1024, (Kg >> m) + 1) values. Value j (j = 0 .. L-1) is
h(j M), and it is loaded conjugated into aux position j:

  a(j) = ( h(jM).re , sat16(-h(jM).im) )   for j < L,
  a(j) = 0                                 for L <= j < 1024.

Positions are written in pairs (2i, 2i+1) as the values arrive, and after
value L-1 the remaining pairs up to 1023 are written with zeros, one pair per
clock. Then the aux transform runs as in the P1 detector document, section 6,
and gives the bins Y(b), b = 0..1023, in natural order. No window is applied.

A path of delay d samples (measured from the phase reference of the profiled
symbol, 7.6) appears at bin ``b = d * 1024 * s * M / N`` modulo 1024. One bin
is ``2^e / 3`` samples with

  e = log2 N - 10 - sl - m,

where N is the FFT length of the profiled symbol. The exponent e lies between
-4 (a 1K MISO symbol with Dx 24) and 5 (a 32K P2 symbol).

7.5 Bin Power and Paths
-----------------------

The job reads the bins three times, once more where it weighs two readings
and once more in a MISO symbol. The
first pass reads b = 0..1023 and forms

  P(b) = Y(b).re^2 + Y(b).im^2   (32 bits unsigned, exact),

Pmax, the largest P(b), and the exact sum S of all P(b) (42 bits).

A profile places the window only when it passes two quality tests. The
first is that its strongest bin stands out of the mean bin power by the
quality factor Q:

  Pmax * 1024 >= Q * S,   Q = 16 for L >= 128, Q = 12 for L < 128,

with L the number of loaded values (7.4). A single path gives Pmax * 1024 / S
close to L, and K equal paths about L / K. Grid values of noise alone give
about 7 at L = 1024 and 4 at L = 18. With a floating-point transform and
20,000 trials of complex Gaussian noise per length, the ratio reached 16 at
L = 1024 and 285 once in 10,000 and never at 143 or less, and reached 12 at
L = 72 six times and at L = 36 once in 10,000. The second test is that the
hits fit a reading within one guard (see below). A job that fails either
test, or has Pmax = 0, ends without a placement and leaves the job due
(7.2).

The delay axis holds every path only modulo its length. Where it is shorter
than about two guards, a channel of spread d within the guard also fits the
reading of spread ``axis - d`` that moves some of its paths by the axis, and
the profile alone cannot tell the two apart. The reading is therefore chosen
by the mean delay of the paths as the tracking windows of section 10
measure it, which is not aliased. A path of delay d from the slot boundary
adds a step of its power over the offsets ``d + G/2`` to ``d + 3G/2`` of a
tracking window, so the power-weighted centre of the bins lies G after the
power-weighted mean delay of the paths.

At every published tracking window (10.1), with the bins R(i) of section
10.2 (36 bits signed per component), the unit forms the exact sums below.
The widths hold every value.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Value
     - Bits
     - Form
   * - ``Ar = sum R(i).re``, ``Ai = sum R(i).im`` (i = 0..15)
     - 40
     - signed
   * - ``Br = sum (2i + 1) R(i).re``, ``Bi = sum (2i + 1) R(i).im``
     - 45
     - signed
   * - ``w0 = |Ar| + |Ai|``
     - 41
     - unsigned
   * - ``w1 = sr * Br + si * Bi``, with ``sr = -1`` if ``Ar < 0``, else 1,
       and ``si = -1`` if ``Ai < 0``, else 1
     - 46
     - signed
   * - ``W0 = W0 - (W0 >> 4) + w0``
     - 45
     - unsigned
   * - ``W1 = W1 - (W1 >>> 4) + w1``
     - 50
     - signed

Every path correlates with the carrier phase of the window, so the signs
project each bin onto that phase, and bins that hold noise alone add nothing
on average. W0, W1 and the count n of windows published since they were
cleared (saturating at 16) are cleared at a guard search start and at a
timer stop, except a stop that comes with an anchor with ``anchor_keep_i``
high, which continues the same grid (6.4). A window voided before it is
published adds nothing. In the clocks after each published window the
prefix mean is formed from the sums and the guard G of that window:

  k  = floor(16 * W1 / W0), 511 when 16 * W1 >= 512 * W0, 0 when W1 <= 0 or W0 = 0,
  dm = ((k * G) >> 8) - G    (samples, signed),

by a restoring division of 9 steps. dm is the power-weighted mean delay of
the paths from the slot boundary, with a resolution of G / 256. A path more
than G/2 from the boundary lies partly outside the window, which pulls its
part of dm towards the boundary. The weighing pass below therefore compares
dm with the mean that each reading would give under the same clipping.

The second pass starts once n is 16, or at once where the cap C below is
less than 512 bins. The axis then holds more than twice the cap, so only one
reading can fit, and dm is taken as 0 (the slot boundary) while n is below
16. Elsewhere the first job after a clear can wait for the sixteenth
published window with its bins kept in the aux transform. The pass reads
the bins in scan order from a reference bin br: scan position q = 0..1023
reads bin ``(br + q) mod 1024``, where

  r  = dm + A + Dr,
  br = (3 * r * 64) >>> (e + 6)        (floor, signed),

with the advance A of section 6.3 and the phase reference Dr of section 7.6
in force. r is the prefix mean as the profile shows it (7.4). The bin at
scan position q is a hit when

  P(b) * 2^16 >= cfg_i.dp_threshold * Pmax   (48 bits unsigned).

The strongest bin is always a hit. The delay axis is circular, so a set of
hits has one reading for each gap between neighbouring hits: the paths fill
the arc that the gap leaves. A gap inside the scan, between a hit qa and the
next hit qb, leaves the arc from ``qb - 1024`` to qa. The gap from the last
hit q1 round to the first hit q0 leaves the arc from q0 to q1. The spread
of a reading is the length of its arc, and the cap C limits the spread of a
channel that has an ISI-free zone, with the widening of the side lobes:

  C = min(896, (51 * G + 192) >> (e + 4))   (bins),

that is G + G/16 + 4 samples, and never more than seven eighths of the
axis. A reading fits when its spread is at most C.

The second pass forms, over the hits, T0 (the sum of P) and

  V = sum over q = 0..1023 of U(q)   (52 bits unsigned, exact),

where U(q) is the sum of P over the hits at scan positions up to q. Each
fitting reading gets the value

  c = 1024 * Ua - V,

with Ua = U(qa) for a gap inside the scan and Ua = T0 for the gap from q1
to q0, so that c / T0 is the power-weighted mean of its hits in bins from
the reference. The mean is taken modulo the axis: when ``c >= 512 * T0`` it
is lowered by ``1024 * T0`` and the arc is moved by -1024, and when
``c < -512 * T0`` it is raised by ``1024 * T0`` and the arc is moved by
+1024. The third pass reads the bins again in the same order and ranks the
fitting readings by ``|c|``, the first in scan order on equal values, with
the gap from q1 to q0 last. The first of them is taken unless the weighing
pass below prefers the second, its runner-up, and the arc of the reading
taken, after the move, runs from xf to xl. When no reading
fits, the job ends without a placement, as for a profile below the quality
factor.

The prefix mean dm is that of the paths as the tracking window clips them
(see below), so where the cap C is at least 512 bins and a runner-up exists,
a weighing pass weighs the two readings by the mean that the tracking windows
would give for each. It reads the bins again in scan order. Each hit at
scan position q is placed in the arc of each reading k (0 for the reading
taken, 1 for the runner-up) at ``p = q + 1024 j``, with j the one integer
that puts p in the arc. With the values below, fixed for the job,

  b0 = (3 * (A + Dr) * 64) >>> (e + 6)   (the slot boundary in bins),
  d0 = br - b0,
  H  = (3 * G * 64) >> (e + 7)           (half the guard in bins),
  sh = max(0, bit length of Pmax - 8),

the hit adds ``w = P >> sh`` (8 bits) and, with ``y = p + d0``,

  cover = max(0, 2H - max(0, y - H) - max(0, -H - y)),
  z = 2p                    for -H <= y <= H,
  z = y + H - 2 d0          for y > H,
  z = y - H - 2 d0          for y < -H,

to the sums ``D(k) = sum w * cover`` (31 bits) and ``N(k) = sum w * cover *
z`` (47 bits signed). cover is the part of the tracking window that the
prefix of the path covers, and z is twice the distance in bins of its
clipped centre from the prefix mean, so ``N(k) / 2 D(k)`` is the clipped
mean of reading k against dm. The runner-up is taken instead when
``D(1) > 0`` and either ``D(0) = 0`` or ``|N(1)| * D(0) < |N(0)| * D(1)``.
The products are formed a bit of D a clock after the pass.

The true reading has the clipped mean that the prefix measures, and a
reading that moves paths holding a share f of the power by the axis has an
unclipped mean f times the axis away. Under a 0 dB echo at 461 samples at
2K guard 1/4 with Dx 3
(axis 683 samples) the two readings lie 341 samples apart, and under a
pre-echo 6 dB down 3,686 samples early at 16K guard 1/4 (axis 5,461) they
lie 1,092 samples apart. A path 10 dB down at 218 samples on the 341-sample
axis of 1K guard 1/4 moves the mean by 31 samples. Where the axis holds
more than twice the cap, only one reading fits, and the prefix mean sets
only its position within the axis. Half of that axis is more than a guard,
so the slot boundary stands in for the prefix mean there until it is
formed. The choice depends neither on where the
P1 end lies among the paths nor on the placement in force. Hits spread round
the whole axis fit no reading. Noise above ``dp_threshold`` gives such hits,
and so does a grid interpolated in part from displaced pilots, as around a
carrier slip until pilot tracking removes it, which passes the quality
factor. A profile of noise or of displaced pilots therefore never moves the
window. A channel whose spread exceeds the cap has no ISI-free zone, and its
window stays where it is. The path delays, in samples from the phase
reference, are

  pf = cv(br + xf),   pl = cv(br + xl),
  cv(v) = (v * 21846 * 2^(e+6) + 2^21) >>> 22   (exact, signed).

A 1K P2 profile (L = 285, s = 3, m = 0) has bins of a third of a sample, and
the first side lobes of a path, at -13 dB, lie about 1.7 samples from it.
With ``dp_threshold`` below that level the side lobes widen the measured
spread by about 2 samples on each side, which keeps the placement symmetric
and adds a margin of that size.

The MISO phase reference must lie on the earliest path itself (7.6), so a
MISO job reads the bins once more, in scan order from ``xf``. It finds
the first hit at or above ``Pmax / 8`` (within 9 dB of the strongest, above
the -13 dB side lobes) and climbs from it while P does not fall. The last
bin of the climb is the peak xp of the earliest path, and

  pe = cv(br + xp).

In a SISO job xp is xf and pe is pf. An earliest path more than 9 dB below
the strongest does not set the reference and is seen before it.

7.6 Placement
-------------

The timer keeps four values, all reset to 0 when it starts, except at an
anchor that keeps the grid (6.4):

- Dt, the placement offset. The window starts A + Dt samples before the end
  of the guard of its slot, so a larger Dt moves the window earlier.
- Dr, the phase reference of the frame, on the same scale as Dt.
- Ep, the earliest path against the grid, set to ``pe - Dr`` at every
  completed job (pe of 7.5). It does not depend on Dr, because pe is
  measured from the reference in force when the profiled symbol was
  windowed.
- ``placed``, set at every completed job.

Dr is taken anew at every window command whose descriptor has
``sym_idx = 0`` (the first P2 of a frame), before the command is formed. In a
SISO frame (``desc.miso = 0``) Dr is set to Dt, so that command carries
``move = 0``. In a MISO frame Dr is set by the rule below, where G is the
guard of the last profiled symbol:

  Dr = Dt - A + Az                  while ``placed`` is 0,
  Dr = clamp(-Ep, Dt - G, Dt + G)   once it is set,
  Dr = Dt                           while ``cfg_i.hold_window`` is 1.

The earliest profiled path then lies at the start of the reference window.
Before any profile the end of the quiet span (5.3) takes its place, and on
an anchored grid, where Az is 4, a path at the P1 end appears 4 samples
after the start. A path delay d in the reference window is a phase slope of
``2 pi k d / N`` across the carriers. The MISO sums and differences of the
channel estimator (channel estimator document, section 10.2) need that
slope to be small between neighbouring pilots, and a window in the middle
of the guard would give a slope of about G/2 samples. Ep comes from the peak of the earliest
path rather than from pf, because the side lobes of 7.5 put pf about
2 samples before the path. In the float model of ``miso_dx12_1k`` (Dx 12)
that lead cost 2.7 dB of MER.
The clamp keeps ``|move|`` within one guard when a profile is wrong.
While the window is held, every window carries ``move = 0``.

The first window command of a timer run also takes Dr by this rule,
whatever its slot. Otherwise a MISO acquisition frame whose first profile
ends after its last P2 would keep the reference at the window until the
next frame. Such a frame keeps the reference of the quiet span for all its
symbols. In a SISO run whose placement was cleared, Dt and Dr are both 0
there, so the rule changes nothing.

In a MISO symbol the first completed job after every timer start, an anchor
that keeps the grid included, also marks the phase reference for a move. A,
Az, Dt and Ep are not cleared by that mark. Dr is then taken by the MISO
rule at the next window command of a P2 symbol, so the earliest path lies at
the reference from then on. P2 symbols take their pilots from their own
slot, so no time interpolation spans that move. A SISO frame keeps its
reference until the next frame, however far the first job moves the window.
The channel estimator centres the paths of a moved window in its
interpolation taps (channel estimator document, section 5.8), and a
reference taken in mid-frame would let the differential sum across it feed
the carrier loop a phase step of the whole move. Symbols windowed before a
move of the reference are not profiled afterwards (7.2), and a move ends a
running job (7.3), so pf and pl of every job are measured against a single
Dr.

After an anchor that keeps the grid, the first window of the run takes Dr by
the rule above, and it is that of P2 symbol 0 of the next frame (6.4). In a
SISO frame Dr is set to the kept Dt and the window carries ``move = 0``. In
a MISO frame the reference lies again on the earliest path Ep measured
before the FEF, and the first job of the new frame takes it again at the
next P2 symbol, on the paths as they lie after the FEF. The FEF ends the
frame, so no time interpolation, common phase or loop update combines a
symbol before it with one after it, and the next frame seeds its pilot store
from its own P2 symbols. The kept Dt therefore needs no phase ramp across
the FEF, and the channel estimator finds the paths at the same delays in its
interpolation taps as in the frame before the FEF. The first job of the new
frame is due at once (7.2) and reads its paths from the prefix mean of the
windows after the anchor (7.5), so a channel that changed across the FEF is
placed again from the first job on.

A window with ``move = Mv`` is rotated by the FFT (FFT document, section 4.7)
so that its carriers equal those of a window at offset Dr, which need not be
a window that the timer could place. The grid values of every symbol of a
frame therefore show the paths at the same delays, measured from the phase
reference, whatever moves were made. Channel estimation, common phase and the
tracking loops never combine symbols of two frames, so the reference can be
moved at each frame start.

A window is ISI-free when every path sees only its own symbol. With U the
index of the first useful sample of the symbol on a path of delay 0 and the
path delays tau (samples, 0 for the earliest possible), a window starting at
index w is ISI-free when ``U + max(tau) - G <= w <= U + min(tau)``.

When a job ends with pf and pl, the window of offset Mv = Dt - Dr sees the
paths at pf + Mv and pl + Mv. The window stays where it is if

  pf + Mv >= (G >> 4)   and   pl + Mv <= G - (G >> 4).

The margin of a sixteenth of the guard keeps the window off the edges of the
zone, where the spread of the resampler and the side lobes of 7.5 would let
a little of the next symbol in. A kept window is not moved back to the
middle, so its paths can lie anywhere from G/16 to G - G/16 samples after
its start. The band of the frequency-interpolation taps holds that span
wherever the guard is at most seven eighths of the grid period N/Dx
(interface specification, section 7, FI_TAPS).

Otherwise the window is moved to the middle of the ISI-free zone:

  Mn = (G >> 1) - pm,
  pm = ((2 br + xf + xl) * 21846 * 2^(e+6) + 2^22) >>> 23,
  Dt = clamp(Dr + Mn, -(G >> 1) - A, min(G - A - 1, Dt' + G)),

where pm is the mean of the two path delays of 7.5, rounded once from the
bins, and Dt' is the offset before the job. Halving the sum of pf and pl
would add the rounding of both, which at guard 1/128 with paths most of a
guard apart moves the window out of a zone narrower than a sample. The lower limit keeps the window
start within half a guard after the end of the guard, whatever the advance.
The zone lies at most G/2 samples after the end of the guard whenever the
grid boundary lies within half a guard of the start of the guard on the
earliest path, so a job can then reach the middle of every zone within the
guard. The upper limit keeps its
start after the boundary, and no job moves the window earlier by more than
a guard, so a window never starts before the previous one ends. A new Dt
applies to every window command formed at least one clock after the job
ends. A measured spread between G and the cap of 7.5 (side lobes included)
leaves no ISI-free zone, and the same rule centres the window on the paths.
A spread above G - 2 (G >> 4) moves the window to the same middle at every
job, which leaves it in place. While ``cfg_i.hold_window`` is 1 no job
starts and Dt keeps its value.

With A, Dt and Dr of one slot, the window starts at ``B + G - A - Dt`` and
carries ``move = Dt - Dr``. From the first job after a timer start on, a
window leaves the ISI-free zone only when the channel changes by more than
the margins of 7.5 and of the rule above between two jobs, or when the
spread exceeds the guard.

Across an anchor that keeps the grid, no job runs and the timing loop of
pilot tracking makes no update for the length of the FEF, so the grid
drifts against the signal by the residual sampling-rate error of the loop
times the FEF length. Neither the kept placement nor an anchored advance
corrects that drift. The windows of the next frame up to its first job
therefore stay in the ISI-free zone only while that drift, together with
any change of the channel, stays within the margin of the placement in
force at the anchor, which is the distance from the window to the nearer
edge of the zone. After a job the margin is at least ``G >> 4``, or half
the width of the zone where the spread exceeds ``G - (G >> 3)``. At 1K guard
1/8 under a 0 dB echo at 90 percent of the guard, the zone is 12.8 samples
wide and the margin 6.4 samples, so a residual error of 6 ppm leaves the zone
after a FEF of about 1.1 million samples. The first job of the new frame
places the window again.

7.7 Job Timing
--------------

The table below gives the clocks of a job after its last grid value. The
values arrive at the pace of the frequency interpolator, at most one per
clock and about one per 4 s clocks (the channel estimator document,
section 6), so loading the 285 values of a 1K P2 takes about 3,400 clocks.

.. list-table::
   :header-rows: 1
   :widths: 50 20

   * - Step
     - Clocks
   * - Zero fill of positions L to 1023
     - at most 512
   * - Transform, five passes of 256 butterflies and their drains
     - 1,325
   * - First bin pass
     - 1,027
   * - Hit threshold ``cfg_i.dp_threshold * Pmax``, one bit a clock
     - 17
   * - Second bin pass, sums of the hits
     - 1,027
   * - Third bin pass, choice of the reading
     - 1,032
   * - Weighing pass, where two readings can fit and a runner-up exists,
       and the products of its sums
     - 1,061
   * - Peak pass, MISO only
     - 1,027
   * - Arc, conversion of xf, xl, their sum and xp, and placement
     - 11

A job therefore ends at most about 4,970 clocks after its last value, or
6,030 with a weighing pass, and a MISO job about 7,060 clocks, 1,412
samples at 5 clocks per sample. At 1K guard 1/128, the shortest symbol, the
285 values of a P2 grid and a MISO job take about 1,900 samples of the
2,064 of two symbols, because the axis there holds one reading. The
shortest symbol with a weighing pass is that of 1K guard 1/32 with Dx 24,
where a MISO job takes about 2,100 samples of the 2,112 of two symbols.
Where two readings can fit the axis, the first jobs after a timer start can also wait
before the second pass for the sixteenth tracking window (7.5), and a job
whose symbol is held in the channel estimator by output backpressure can
run into the next P1. The abort rule of 7.3 then
frees the aux transform.

7.8 Status
----------

``stat_o`` carries the profile fields below. ``profile_done`` and
``profile_abort`` are one-clock pulses, and the path fields hold their last
value.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``profile_done``
     - Pulse when a job completes with a profile that meets the quality
       factor of 7.5, in the clock the new Dt is set
   * - ``profile_abort``
     - Pulse when a P1 peak decision aborts a job (7.3)
   * - ``path_first``
     - ``pf - A - Dr``, the earliest path against the end of the guard of the
       grid, samples, saturated to 16 bits
   * - ``path_last``
     - ``pl - A - Dr``, the latest path on the same scale

``lost``, ``fine_timing``, ``frac_off`` and ``guard_metric`` are driven 0
until the guard correlator provides them.

7.9 Limits of the Reading
-------------------------

The reading of 7.5 finds the true paths when three conditions hold, and
the placement is only as good as the reading.

1. The spread of the channel with its side lobes fits the cap C. On the
   spans of 1.12 G of the table of 7.4, a spread between the cap and the
   guard fits only alias readings, and one of them is taken. A 0 dB echo
   at 1,204 samples at 8K guard 19/128 with Dx 6 (span 1,365, cap 1,194)
   is read with a spread of about 160 samples.
2. The span holds the spread. On the spans below G of the table of 7.4, a
   spread above the span folds onto itself and no reading is true.
3. The prefix mean lies nearer the clipped mean of the true reading than
   of the other reading weighed with it. Where more than two readings fit,
   the two with the nearest unclipped means are weighed, so the true
   reading must be one of them. Under a 0 dB echo at 461 samples at 2K
   guard 1/4 with the boundary 149 samples before the first path (paths at
   +149 and +610), the prefix mean is about 216 samples, the clipped mean
   of the true reading also 216 and that of the alias 38. A path 10 dB down
   at 461 samples with the boundary on the first path gives a prefix mean
   of about 20 samples against a clipped mean of -20 for the alias. With
   noise-free tracking windows, the float model reads the true paths of
   0 dB and 10 dB echoes near the guard length at 1K and 2K guard 1/4 and
   2K guard 1/8, and of the channels of the model self-test, for every
   boundary from 160 samples before the first path to the last path.

8 Restart and Stop
==================

``acq_start_i`` aborts a running search or timer and starts a new search
with the new P1. ``timer_stop_i`` aborts either and returns the unit to idle.
An abort sends no guard result, tick or window. A strobe already in its
output register in the cycle of the abort still leaves. When both inputs are
high in one cycle, the stop wins. Both clear the advance and the placement
(6.4), except a stop that comes with an anchor with ``anchor_keep_i`` high.
Such a stop leaves them for the start in the next clock, which keeps them or
clears them by the first-symbol test of 6.4.

9 Assertions
============

The unit checks the properties below with concurrent assertions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Property
   * - ``td_spacing``
     - A TD strobe is followed by at least 4 clocks without one
   * - ``td_idx_step``
     - Consecutive TD samples have consecutive indices
   * - ``plan_hold``
     - An offered descriptor stays, unchanged, until it is taken, except that
       it may be withdrawn in the clock after one with ``timer_stop_i`` or
       ``acq_start_i``
   * - ``plan_missed``
     - No slot boundary finds the plan empty
   * - ``fef_len_nonzero``
     - A FEF slot has a length of 1 or more
   * - ``anchor_with_stop``
     - An anchor arrives together with ``timer_stop_i``
   * - ``anchor_and_guard``
     - An anchor result and a search result never leave in one clock
   * - ``anchor_keep_running``
     - An anchor that keeps the grid stops a running timer of its own FFT
       size and guard
   * - ``anchor_lead_bound``
     - At an anchor, the first window start lies less than one symbol in the
       past, so one symbol of delay always suffices
   * - ``buf_port_clash``
     - The buffer never sees a write and a read in one clock
   * - ``fifo_overrun``
     - A window write never reaches the oldest unread sample
   * - ``term_during_decision``
     - No term arrives while the candidates are being decided
   * - ``cordic_in_step``
     - Every CORDIC result that the decision reads is valid in its clock
   * - ``cordic_feed_busy``
     - The CORDIC never takes an input while a result is pending
   * - ``decide_after_freeze``
     - The decision is known before the sample at offset
       ``(3 + C)(N + Gmax) + 64``
   * - ``win_after_boundary``
     - A window starts at least one sample after its slot boundary
   * - ``advance_in_guard``
     - The advance of a window is less than its guard
   * - ``place_without_run``
     - A placed advance reaches the timer only while it runs
   * - ``place_before_choice``
     - No placement term is formed before the decision
   * - ``place_sym_wrap``
     - The symbol count of the chosen candidate never wraps
   * - ``mismatch_negative``
     - The term ``e - 2 c.re`` is never negative
   * - ``place_restart_busy``
     - A placement never starts while the last one is evaluated
   * - ``place_range_order``
     - The smallest placement bin never exceeds the largest
   * - ``place_edge_order``
     - The two bins above the quiet run are never below the smallest bin
   * - ``place_term_busy``
     - No placement term arrives while the bins are evaluated
   * - ``place_read_clash``
     - The placement, the decision and the tracking never read the sums in
       one clock
   * - ``place_outside_search``
     - A placed advance leaves only for a search that found a guard
   * - ``dp_one_symbol``
     - No ``first`` strobe arrives while a job loads its values
   * - ``dp_grant_held``
     - The grant stays from the load to the end of a job unless recalled
   * - ``dp_load_pairs_even``
     - Every aux load writes an even position and the one after it
   * - ``dp_strongest_hits``
     - Every completed job has at least one hit
   * - ``dp_arc_ordered``
     - The arc of a reading never starts after it ends
   * - ``dp_weigh_two``
     - A weighing pass runs only with a reading taken and a runner-up
   * - ``dp_peak_found``
     - Every completed MISO job found the peak of its earliest path
   * - ``dp_peak_in_arc``
     - The peak of the earliest path never lies after the arc
   * - ``dp_abort_only_lent``
     - A recall reaches window control only while a job holds the transform
   * - ``place_arc_ordered``
     - The earliest path of an arc never lies after its latest path
   * - ``place_peak_in_arc``
     - The peak of the earliest path lies inside the arc
   * - ``place_one_result``
     - No result arrives while the previous one is converted
   * - ``place_limits_ordered``
     - The placement limits ``-(G >> 1) - A`` and ``G - A - 1`` are ordered
   * - ``profile_done_and_abort``
     - A job never completes and aborts in one clock


10 Tracking and Loss
====================

10.1 Measurement Windows
------------------------

Once the timer runs, the guard correlator keeps measuring the cyclic prefix
of every symbol against the grid that places the windows. The segment
buffer, the products of section 4.1, the window sums of section 4.2 and the
CORDIC of section 4.5 are idle after the guard decision, so the measurement
uses them again. The fields it
produces leave on ``stat_o`` (section 10.5).

A tick whose descriptor has ``slot`` ``SLOT_P2``, ``SLOT_DATA`` or
``SLOT_FC`` arms the measurement of the next symbol. With N and
``G = guard_len(fft_size, guard)`` of the tick descriptor and ``B`` the
tick's ``start``, the next boundary is ``B' = B + N + G`` and the window
starts at ``W = B' - (G >> 1)``. The window holds the offsets
``o = 0, s, 2s, ...`` below ``2G``. For each of them the sample with index
``W + o`` (value a) is stored, and the term of section 4.1 is formed when
the sample ``W + o + N`` (value b) arrives. The stride s is the smallest of
1, 2, 4, 8 and 16 with ``4 G <= s D``, with D of section 3.2, so two
windows fit the buffer while one is read and the next one written.

The table below lists some strides.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Mode
     - s, Large
     - s, Small
   * - 1K to 4K, every guard
     - 1
     - 1 or 2
   * - 32K, guard 1/128
     - 1
     - not supported
   * - 32K, guard 1/4
     - 8
     - not supported
   * - 16K, guard 1/4
     - 4
     - 8

Consecutive arms form a run. An arm continues the run when its ``B``
equals the ``B'`` of the previous arm and its FFT size and guard equal those
of the previous arm. Any other arm first voids every window still in
progress and starts a new run. A window is published only if the tick at
its own boundary ``B'`` armed the next window, that is, if the slot that
follows is a symbol of the same mode. A window before a P1 or FEF slot is
therefore never published. ``acq_start_i`` and ``timer_stop_i`` void every
window in progress, and so does an anchor, which comes with
``timer_stop_i``.

After a P1 or FEF slot the first symbol tick starts a new run of the same
mode. The kept window before the slot is then still being read where half
a guard exceeds the slot (32K with a guard of 19/128 or 1/4 after a P1), so
it is read to its end and published before the FIFO is cleared for the new
run, and only the window over the slot itself is voided. The new run
writes nothing before its first window, which begins more than N after the
tick.

10.2 Bins
---------

Each term (c, e) of section 4.1 at offset o goes to bin ``i = floor(8 o / G)``
(0 to 15). The bins keep exact sums ``R(i)`` of c (complex, 36 bits per
component) and ``E(i)`` of e (36 bits unsigned), cleared when the window
begins. Every bin receives at least one and at most D / 32 terms, because
``8 s <= G`` and ``4 G <= s D`` in every mode.

The bins are held in the window sums of section 4.2. Bin i keeps ``R(i)`` in
sum i mod 4 of guard i / 4, and ``E(i)`` in sum (i / 2) mod 4 of guard
4 + i / 8, in the real part for an even i and in the imaginary part for an
odd i. Each bin is loaded by its first term, so values left by a guard
search or an earlier window have no effect.

10.3 Peak, Fine Timing and Carrier Phase
----------------------------------------

After the last term of the window (offset ``2G - s``), the nine moving sums
below are formed exactly for ``j = 0 .. 8``:

- ``M(j) = R(j) + R(j+1) + ... + R(j+7)`` (complex, 39 bits per component),
- ``F(j) = E(j) + E(j+1) + ... + E(j+7)`` (39 bits unsigned).

``m(j)`` and ``p(j)`` are the ``out_mag`` and ``out_phase`` results of the
CORDIC of section 4.5 (Width 46, Iter 12) on ``M(j)``. The peak
``j*`` is the smallest j with the largest ``m(j)``. The results are:

- ``fine_timing = ((j* G) >> 3) - (G >> 1)``, signed, in samples. It is 0
  when the prefix starts exactly at ``B'`` and positive when it starts later.
  Its resolution is ``G / 8`` and its range is ``-G/2`` to ``+G/2``, so a
  prefix further away reads as the end of the range.
- ``frac_off = -p(j*)`` modulo 2^16, read as signed 16 bits. A carrier
  offset of f carriers (``|f| < 0.5``) turns b by ``2 pi f`` against a, so
  ``frac_off`` is close to ``f 2^16``.
- ``guard_metric``, the normalized correlation ``2 |M| / F`` at the peak in
  Q0.16, computed as below with ``m = m(j*)`` and
  ``d = (F(j*) * 843) >> 10``. The factor 843/1024 is half the CORDIC gain.
  d is formed exactly in 10 clocks, one bit of 843 a clock.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - ``guard_metric``
   * - ``d = 0``
     - 0
   * - ``m >= d``
     - 65535
   * - otherwise
     - ``floor(m 2^16 / d)``, by a restoring divider of 16 steps

Under a 0 dB echo of delay T the moving sum is nearly flat over T, so
``fine_timing`` reports the first of several equal peaks and
``guard_metric`` falls towards ``(2G - T) / 2G``. Fine timing is a status
value for the host and for loss detection. It never moves the window, which
is placed from the delay profile.

The fields change together in one clock, at most 380 clocks after the term
at offset ``2G - s`` is formed, and hold their values until the next
published window.

10.4 Loss of Signal
-------------------

The loss test sums one moving sum of the window and of up to seven
published windows before it, coherently, so the common phase of the
prefixes adds up while that of noise does not. Each window adds its moving
sum ``M(c)`` and ``F(c)`` at its loss position c. The unit keeps a coherent
recursive average ``A(j)`` of the moving sums ``M(j)`` of section 10.3 at
each of the nine positions, 32 bits signed per component. With ``a(j)`` the
``out_mag`` of the CORDIC of section 4.5 on ``A(j)`` as it stands before
the window, and amax the largest ``a(j)``:

- the floor is ``L = amax - (amax >> 2)``,
- c is the smallest j with the largest ``m(j)`` among the positions with
  ``a(j) >= L``,
- then ``A(j) = A(j) - (A(j) >>> 3) + (M(j) >>> 10)`` for ``j = 0 .. 8``,
  per component, with arithmetic shifts.

Reset, ``acq_start_i`` and a loss set every ``A(j)`` to 0, so the first
window after them takes its peak ``j*``. A window voided before its last
term leaves the averages unchanged. An abort during the evaluation of a
window voids it after the averages of the positions already evaluated have
taken its moving sums. The position of the largest average always reaches
L, so every window has a loss position. The unit forms every ``a(j)`` in a
first pass for amax, and each again just before ``m(j)`` for the test
against L, so the averages need no magnitude registers.

Under a 0 dB echo the moving sums are nearly flat over the echo delay, and
at 1K with guard 1/128 their magnitudes come close to those of the prefix
even at positions where a and b do not repeat each other and the terms are
products of the signal with itself. A sum picked there takes its phase from
that self-noise and cancels the sums of the other windows. The moving sums of a position that holds the prefix keep its
phase from window to window, so their average grows to about eight times
one sum, while at a position without the prefix the average of sums with
random phases stays near twice one sum. The floor therefore keeps the
choice on the positions that hold the prefix, which share one phase, and
the choice can move between them from window to window without harm. It
still lets a window take the stronger of two prefix peaks, such as those of
a direct path and an echo late in the guard.

With w the number of windows in the sum and ``n = G / s`` the terms of one
moving sum:

- ``mw = 2 |sum M(c)| / sum F(c)`` in Q0.16, formed as ``guard_metric`` is,
  with the CORDIC on the sum and the same restoring divider,
- the window is weak when ``mw**2 * w * n < (cfg_i.loss_threshold**2) << 8``,
  with the three products formed exactly by one shift-and-add adder, a bit
  a clock, in the 46 clocks after the divider.

The test reads ``cfg_i.loss_threshold`` as Q4.12. ``mw * sqrt(w n)`` is the
correlation in standard deviations of noise alone. The score of one window
is a maximum over the positions that reach the floor, while a sum of
windows adds their chosen moving sums with random phases and is no
maximum, so its spread is wider than that of one window. Sums of
consecutive windows share all but one window, so their passes on noise
come in runs. The table below gives the spread on noise alone at 1K with
guard 1/128, over 10,000 windows
(``dv/window/gen_track_vectors.py --noise-spread``).

.. list-table::
   :header-rows: 1
   :widths: 16 16 20 24 24

   * - Windows w
     - Median
     - 99th percentile
     - At or above 2.25
     - Three in a row at or above 2.25
   * - 1
     - 1.08
     - 2.02
     - 0.1 %
     - 0.00 %
   * - 2
     - 1.04
     - 2.26
     - 1.1 %
     - 0.00 %
   * - 4
     - 1.02
     - 2.41
     - 2.0 %
     - 0.11 %
   * - 8
     - 1.01
     - 2.51
     - 2.5 %
     - 0.81 %

At 1K with guard 1/128 (8 terms), the hardest case, one window reaches at
most ``sqrt(8)`` (2.83), so eight windows are summed. Under a 0 dB echo at
half the guard at 34 dB, sampled 50 ppm fast so that the prefix drifts from
3 to 5 samples late, the sum of eight stayed at 3.01 or more on every
window of signal in the seven echo draws of the unit test (10.7), where the
peaks ``j*`` of the windows gave sums down to 0.97. The reset value 0x2400
(2.25) lies between that and the median of noise, and two weak windows in
a row are needed.

A counter of weak symbols counts the weak published windows. A window that
is not weak clears it. When the count reaches ``cfg_i.loss_syms``, ``lost``
is high for one clock, in the clock in which the fields of that window
change, and the counter, the sums and the averages restart. A sum of fewer
than eight windows never counts as weak here, so neither a new acquisition
nor the windows after a loss can report a loss before eight windows are
measured. A ``cfg_i.loss_syms`` of 0 turns the detection off. Reset and
``acq_start_i`` clear the counter and the sums, and voided windows leave
both unchanged. After the signal ends, the sum holds windows of signal for
seven more windows, so a loss is reported at most ``7 + cfg_i.loss_syms``
windows after the last window of signal once the windows of noise are weak.
The frame controller decides what a loss does to the frame state.

10.5 Status Fields
------------------

The fields of ``zb_win_stat_t`` written by the guard correlator are listed
below. The other fields come from the delay profile.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``lost``
     - One-clock pulse of section 10.4
   * - ``fine_timing``
     - Section 10.3, samples, signed 16 bits
   * - ``frac_off``
     - Section 10.3, 2^-16 carrier, signed 16 bits
   * - ``guard_metric``
     - Section 10.3, Q0.16

The four fields reset to 0.

10.6 Assertions
---------------

The tracking measurement adds the properties below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Property
   * - ``track_fifo_overrun``
     - A tracking write never reaches the oldest unread sample
   * - ``track_run_depth``
     - No more than three windows of a run are in progress
   * - ``track_drain_write``
     - No tracking window is written while the window before a P1 or FEF
       slot is read to its end
   * - ``track_drain_arm_mode``
     - No new run starts while that window is read
   * - ``track_busy_term``
     - No tracking term arrives while the previous window is evaluated
   * - ``track_during_search``
     - No tracking term is formed while a guard search runs
   * - ``track_feed_clash``
     - The tracking evaluation and the guard decision never feed the CORDIC
       in one clock
   * - ``lost_known``
     - ``lost`` is never unknown

10.7 Unit Test
--------------

``make test-guard-track`` (part of ``make test-window``) drives the guard
correlator alone with ticks that the testbench places. The stimulus and the
expected fields come from ``dv/window/gen_track_vectors.py``, which computes
every window of section 10 with NumPy and the model CORDIC, and which also
checks each measured signal window against the timing error and carrier
offset the case was built with. It also checks that no loss falls on a
window of signal and that a loss follows the end of the signal within
``7 + loss_syms`` windows. The cases are listed below, at 25 dB SNR
unless a case says otherwise. Every field of every published window must equal the expected
value, the number of published windows and of losses must match, and no
other window may be published.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Case
     - Stimulus
     - Result
   * - 1K, guard 1/16
     - Ticks 5 samples early, 0.13 carriers, a P1 slot after the fourth
       symbol, then ten symbols of noise alone (``loss_syms`` 2,
       ``loss_threshold`` 0x2400, the reset values)
     - 16 windows, none at the P1 slot, metrics 0.91 to 0.99 with signal and
       0.11 to 0.31 with noise, one loss
   * - 1K, guard 1/128
     - Ticks 2 samples late, -0.21 carriers
     - 5 windows, fine timing -2 or 0
   * - 1K, guard 1/16, ideal
     - No noise, ticks on the grid, no carrier offset, ten symbols, then ten
       of noise alone
     - 19 windows, metric 65535 in eight of the first nine (63050 in the
       fifth), one loss. The first windows and their loss sums saturate
       together, so both divisions end in one clock
   * - 8K, guard 1/4
     - Ticks 300 samples early, -0.31 carriers (stride 2, Small 4)
     - 4 windows, fine timing 256, carrier phase within 0.001 carrier
   * - 32K, guard 1/4, Large only
     - Ticks 700 samples late, 0.42 carriers (stride 8)
     - 3 windows, fine timing -1024
   * - 32K, guards 1/4 and 19/128, Large only
     - A P1 slot after the second symbol
     - The kept window before the P1 slot is published after the first tick
       behind it (3 and 2 windows)
   * - 1K, guard 1/16, reset
     - Datapath reset 300 samples into the third symbol, while a window is
       read, with a sample in the first clock after it, then noise alone
     - Fields 0 in reset, the open windows voided, a new
       run from the next tick, losses counted from the reset
   * - 1K, guard 1/32, abort
     - ``abort_i`` (the stop of window control) inside the last term span of a
       window, during fourteen symbols of noise alone
     - That window voided, the weak count and the loss sums kept across the
       abort, one loss (none in Small)
   * - 1K, guard 1/128, noise
     - Ticks 2 samples late, 0.18 carriers, four symbols, then twelve of
       noise alone
     - 15 windows, one loss
   * - 1K, guard 1/128, echo
     - A 0 dB echo at 7 samples, 34 dB, ticks 1 sample late, 0.11 carriers,
       fourteen symbols, then twelve of noise alone
     - 25 windows, one loss
   * - 4K, guard 1/4, noise
     - Ticks 20 samples early, -0.09 carriers, three symbols, then eleven of
       noise alone (stride 1, Small 2)
     - 13 windows, one loss
   * - 1K, guard 1/128, echo and 50 ppm
     - A 0 dB echo at 4 samples in six phases (20 to 335 degrees), 34 dB,
       sampled 50 ppm fast, ticks 3 samples early, 0.07 carriers, forty
       symbols, then twelve of noise alone
     - 51 windows each, no loss on a window of signal, one loss after it
   * - 1K, guard 1/128, echo at -2.92 rad and 50 ppm
     - As the row above with the echo at -2.92 rad and -0.038 carriers
     - 51 windows, no loss on a window of signal, one loss after it

All cases pass in both builds. The tracking measurement was not checked
against a delay profile, and no top-level case checks its fields. Printed
once from the top level, ``awgn_1k`` gave fine timing 0 and metrics of
0.93 to 0.99 in all 80 symbol windows, and ``two_path_1k`` gave fine timing
from 0 to +64 (the end of the range, in 35 of 80 windows) and metrics of
0.60 to 0.82, because the echo lengthens the correlated span. The two
windows after the end of the stimulus read noise in both cases.

11 Verification
===============

``make test-window`` runs ``tb_win_place`` in addition to the guard and timer
bench. It drives ``zb_delay_profile`` and ``zb_win_place`` with the
``zb_p1_aux`` transform lent as by the P1 detector, and compares the path
fields, the placement offset and the MISO phase reference that a frame start
would take after each job with an independent calculation of section 7 in
``dv/window/gen_place_vectors.py``, which uses the bit-true transform of the
model. The bench drives the prefix mean of 7.5 as the power-weighted mean
delay of each case's paths. The 43 jobs cover 1K to 32K, P2 and data grids with Dx 3 to 12, guards
1/128 to 1/4, echoes inside and outside the ISI-free zone, the readings of
7.5, the clamp of Dt, kept windows on later jobs, an all-zero profile, two
profiles of noise alone, a spread beyond the guard and a grid whose every
fourth value is noise, as after a carrier slip. The last four end without a
placement. Among them are a path 10 dB down at
218 samples on the 341-sample axis of 1K guard 1/4, read after the path at
the reference, and a single path beside the reference followed by a 10 dB
echo inside the guard at 8K 19/128 Dx 6, 16K 19/256 Dx 12 and 32K 19/128
Dx 6, where the axis is shorter than 5/4 of the guard. Six jobs have an
axis shorter than two guards: 2K guard 1/4 under a 0 dB echo at 461
samples and 16K guard 1/4 under a pre-echo 6 dB down 3,686 samples early,
each with the grid on a path, read again after the placement, and with
the grid 6 or 20 samples beside the path, where a reading through the grid
takes the alias (paths -217 to 7 and -27 to 1,755 samples). A MISO Dx 12 profile
at 1K guard 1/32 puts the reference on the earliest path, 2 samples after
pf. Two 1K guard 1/4 grids of ten equal paths, cut to 128 and to
127 values, stand out of the mean bin power by about 14, so the quality
factor of 7.5 places nothing at exactly 128 values and places the window at
127. After a MISO frame start has put the reference on the earliest path
of a 1K guard 1/8 profile, the next job keeps the window, because its move
Dt - Dr holds the paths inside the zone. The bench also checks the start rules of section 7.2 (interval,
frame end, other frame, held window, refused grant) and the abort of a job
by a P1 peak during the load and during the transform, and by a frame start.
A frame start in the first clock and a timer start in the last clock of
the conversion of 7.7 end the job without a placement, and the next job
places the window as without them.
A restart with ``keep_i`` after the placement of the 1K guard 1/4 profile
``q90_late`` leaves Dt, ``placed`` and the path fields unchanged, a MISO
frame start then takes the reference of the generator, and a plain restart
clears them. A job whose prefix mean is not yet valid keeps the aux
transform without a result for 20,000 clocks and places the window as the
generator does once the mean is valid. All jobs and rules pass in the Large
and the Small build.

``tb_window_ctrl`` runs the same ``q90_late`` profile through the whole unit,
with the aux transform lent, on a 1K guard 1/4 grid anchored with
``win_advance`` 255 (A = 128). The samples of the anchored grids carry the
channel of ``q90_late`` (paths at -57 and +173 samples from the P1 end) in
random symbols with their prefixes, so the job reads against the prefix
mean that the unit measures (33 samples in the Large build, against 58
unclipped). The generator's Dt of -58 samples moves no window of that run,
because P2 symbols 0 to 2 are windowed before the job and the later slots
are not delivered. The bench then checks P2 symbols 0 to
2 of the grids that follow, against the lead A + Dt and the move computed
from the generator's values:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Next grid
     - Lead A + Dt, samples
     - Move
   * - Anchor with ``anchor_keep_i``, SISO
     - 70
     - 0
   * - Anchor with ``anchor_keep_i``, MISO descriptors
     - 70
     - 11 (Dt less the MISO reference of -69)
   * - Anchor without ``anchor_keep_i`` (a trial)
     - 128
     - 0

A second anchored grid is then placed by the same profile and left running
into the first guard case, whose acquisition must clear the placement, so
its windows are checked as those of any search. A design that keeps nothing
across the kept anchor, or that never clears, fails these checks.

The table below gives the top-level runs of the reading rule, the quality
tests and the MISO reference, each with ``make tb-run-<case>`` in the Large
build (``acq_8k_gi19`` and ``acq_16k_dx12`` are rows of
``make test-acq-sweep``, run alone).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Result
   * - ``weak_echo_alias_1k``
     - The path 10 dB down at 218 samples is read after the first path, and
       the window of frame 1 symbol 7 is placed at -19.6 samples against a
       target of -19.0. With the first reading after four windows instead
       of sixteen, the first job of frame 0 took the alias and moved the
       window to -189.5 samples
   * - ``int_slip_1k``
     - The profile of data symbol 17 of frame 1, interpolated in part from
       displaced pilots, fits no reading, and no window moves
   * - ``signal_loss_1k``, ``signal_loss_1k_gi128``
     - No window moves in the span of noise
   * - ``acq_8k_gi19``, ``acq_16k_dx12``
     - A single path on an axis of 1,365 samples at guard 1,216 keeps every
       window at -255 samples, inside the zone. Both cases still miss their
       MER on the P2 cells of frame 1
   * - ``miso_dx12_1k``
     - The reference lies on the earliest path from the first profile on.
       MER 22.96 dB against 21.45 dB with the reference at pf, and the float
       model gives 23.97 dB against 21.23 dB

``tb_window_ctrl`` also compares, in every searched case, the window of each
slot with the advance and the first windowed boundary of section 5.3, as
``dv/window/gen_window_vectors.py`` computes them from the same samples, so
the placement bins, the quiet run and the division are checked bit for bit.

The top-level cases ``guard_echo_1k_*`` send a 1K frame pair with every guard
through a 0 dB echo at 10, 50 and 90 percent of the guard at 25 dB SNR, and
the window check of every delivered symbol has no allowance before the first
delay profile. The table below gives, for each case, the start of the first
delivered window against the useful part of the earliest path, the ISI-free
zone, and the MER against the float model, which places every window in the
middle of the zone, all measured by the top-level bench run of each case
(``dv/tb/run_case.sh``, as ``make tb-run-<case>`` runs it) in the Large build.
The cases at guards 1/16 to 1/4 were run before the reset value of
LOSS_CFG.THRESH was lowered to 0x2400, and none of them reported a loss. At
guard 1/128 the acquisition frame is too short for the eight placement
windows, and the first delivered symbol is P2 symbol 0 of the next frame.

.. list-table::
   :header-rows: 1
   :widths: 30 16 18 18 18

   * - Case
     - First window, samples
     - Zone, samples
     - MER, dB
     - Float model, dB
   * - ``guard_echo_1k_1_128_p10``
     - -4.2
     - -7.2 to 0
     - 24.47
     - 24.73
   * - ``guard_echo_1k_1_128_p50``
     - -2.2
     - -4.0 to 0
     - 24.50
     - 24.91
   * - ``guard_echo_1k_1_128_p90``
     - -0.5
     - -0.8 to 0
     - 22.30
     - 24.82
   * - ``guard_echo_1k_1_32_p10``
     - -15.2
     - -28.8 to 0
     - 24.54
     - 24.59
   * - ``guard_echo_1k_1_32_p50``
     - -9.4
     - -16.0 to 0
     - 24.73
     - 25.02
   * - ``guard_echo_1k_1_32_p90``
     - -2.8
     - -3.2 to 0
     - 24.46
     - 24.97
   * - ``guard_echo_1k_1_16_p10``
     - -30.2
     - -57.6 to 0
     - 23.97
     - 24.18
   * - ``guard_echo_1k_1_16_p50``
     - -16.8
     - -32.0 to 0
     - 24.59
     - 24.78
   * - ``guard_echo_1k_1_16_p90``
     - -4.5
     - -6.4 to 0
     - 24.53
     - 24.66
   * - ``guard_echo_1k_19_256_p10``
     - -36.4
     - -68.4 to 0
     - 24.31
     - 24.62
   * - ``guard_echo_1k_19_256_p50``
     - -21.4
     - -38.0 to 0
     - 24.33
     - 24.62
   * - ``guard_echo_1k_19_256_p90``
     - -4.4
     - -7.6 to 0
     - 24.32
     - 24.47
   * - ``guard_echo_1k_1_8_p10``
     - -60.3
     - -115.2 to 0
     - 24.21
     - 24.39
   * - ``guard_echo_1k_1_8_p50``
     - -34.3
     - -64.0 to 0
     - 23.55
     - 23.77
   * - ``guard_echo_1k_1_8_p90``
     - -7.6
     - -12.8 to 0
     - 24.19
     - 24.36
   * - ``guard_echo_1k_19_128_p10``
     - -70.8
     - -136.8 to 0
     - 24.25
     - 24.37
   * - ``guard_echo_1k_19_128_p50``
     - -40.7
     - -76.0 to 0
     - 23.60
     - 23.99
   * - ``guard_echo_1k_19_128_p90``
     - -11.7
     - -15.2 to 0
     - 23.89
     - 24.10
   * - ``guard_echo_1k_1_4_p10``
     - -116.8
     - -230.4 to 0
     - 22.93
     - 23.07
   * - ``guard_echo_1k_1_4_p50``
     - -65.4
     - -128.0 to 0
     - 22.29
     - 22.46
   * - ``guard_echo_1k_1_4_p90``
     - -12.2
     - -25.6 to 0
     - 21.21
     - 21.58

Every delivered window of these cases lies in the zone. The first delivered
window lies within 4.1 samples of the middle of the zone
(``guard_echo_1k_19_128_p90``, a zone of 15.2 samples), and within 0.2
samples at guard 1/128. Two cases miss their MER
check for reasons outside the first placement. In ``guard_echo_1k_1_32_p90``
the first delivered symbol is equalized with the reset value of NOISE_VAR
(``tuser.csi_default``) and gives 20.7 dB against 24.8 dB, and the second
frame stays about 0.4 dB below the float model, as before the first
placement was built, so the MER misses its target by 0.01 dB. In
``guard_echo_1k_1_128_p90`` the first placed window starts at -0.5 samples,
inside the zone of 0.8 samples, and its first symbols give 24.2 to 24.7 dB,
but the first delay profile moves the window to +0.2 to +0.5 samples, just
past the zone, where the symbols give 18.5 to 24.8 dB.
