==============
Window Control
==============

1 Design
========

Window control (``zb_window_ctrl``) finds the guard interval after a decoded
P1 and then runs the symbol timer that places every FFT window. It watches
the time-domain (TD) stream and never holds it. Every position is a TD sample
index (``td.idx``), and all index arithmetic is modulo 2^32.

Acquisition starts on ``acq_start_i``. The guard correlator compares the
samples that follow the P1 end with the samples one FFT length later. The
cyclic prefix of the first symbol starts at the P1 end whatever the guard is,
so the correlation is high from the P1 end up to the true guard length and
low after it. The profile of the correlation is summed up to each guard
length that the S2 field allows, and the guard with the best metric is
reported on ``guard_valid_o``. If the first symbol gives no guard, later
symbols are tried with one prefix window per candidate. The timer then starts at the first symbol that
begins after the decision. At every slot boundary it takes one descriptor of
the symbol plan from the frame controller, reports the boundary on
``tick_valid_o`` and, for a symbol that is delivered, sends the FFT a window
command.

The submodules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``zb_guard_corr``
     - Segment buffer, candidate windows, correlation terms, search rounds
   * - ``zb_guard_metric``
     - Window sums, metric and decision of each symbol tried
   * - ``zb_symbol_timer``
     - Slot boundaries, plan handshake, ticks and window commands
   * - ``zb_cordic_vec``
     - Magnitude of the profile sums (shared module)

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
     - Fields used: ``guard_syms``, ``win_advance``, ``bank[b].fef_len``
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

``plan_ready_o`` is high for one cycle at each slot boundary and low at all
other times, including reset and any cycle with ``timer_stop_i`` or
``acq_start_i``.

3 Segment Buffer
================

The segment buffer is a single-port RAM of D words of 28 bits, each holding
one TD sample (``re`` in bits 13:0, ``im`` in bits 27:14). D is 4096 in the
Large build and 2048 in the Small build.

3.1 Mode of a Search
--------------------

The S2 value of ``acq_p1_i`` selects the FFT length N = 2^``fft_log2``
(``zb_pkg::s2_fft(s2[3:1])``) and the candidate set, which holds guard ``g``
where bit ``g`` of ``zb_pkg::s2_guard_mask(s2[3:1])`` is set. Candidate
lengths ``G(g) = zb_pkg::guard_len(size, g)`` grow with ``g``. ``Gmax`` is the
length of the longest candidate. The stride s is the smallest of the values
below that fits.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stride s
     - Condition
   * - 1
     - Gmax <= D
   * - 2
     - D < Gmax <= 3D/2
   * - 4
     - Gmax > 3D/2

The stride is 2 only for 32K with the guard group of S2 code 7 in the Large
build, and 4 only for 16K with all guards in the Small build. Every candidate
length is a multiple of its stride.

3.2 Writing
-----------

While no search is running, every TD sample ``i`` is written at address
``i mod D``, so the buffer always holds the last D samples. This matters
because the P1 decode ends up to about 1,000 samples after the P1 end E.

During a search, sample ``i`` has the offset ``m = i - E``. Samples keep
their circular address until the first sample, strobed in the clock of
``acq_start_i`` or later, whose offset is a non-negative multiple of s (A
denotes that offset). From offset A on only
offsets that are multiples of s are written, at consecutive addresses, and
writing stops at offset Gmax. The address of offset m in the search is then:

- ``(E + m) mod D`` for ``m < A``,
- ``(E + A + (m - A) / s) mod D`` for ``m >= A``.

The search is late, and ends at once with ``found = 0``, in any of the cases
below. In each of them a sample that the profile needs has been overwritten
or has passed before the search could read it.

- A >= N.
- A < Gmax and A + (Gmax - A) / s > D.
- A >= Gmax and A > D.

The later symbols of section 4.5 use the buffer as a FIFO. Their window
samples are written at consecutive addresses in order of arrival and read
back in the same order when their partners arrive. A sample is written in the
clock after its strobe and its partner is read one clock later, so one port
serves both.

4 Guard Profile
===============

4.1 Correlation
---------------

The profile uses the offsets ``m = 0, s, 2s, ..`` below Gmax. When sample
``E + N + m`` arrives (its value is b), the stored sample at offset m (its
value is a) is read, and the products below are formed exactly:

- ``c = a * conj(b)``, so ``c.re = a.re b.re + a.im b.im`` and
  ``c.im = a.im b.re - a.re b.im`` (29 bits signed),
- ``e = a.re^2 + a.im^2 + b.re^2 + b.im^2`` (29 bits unsigned).

The running sums ``Gamma`` (41 bits signed per component) and ``Phi`` (41
bits unsigned) add c and e for every profile offset. They are exact and
cannot overflow, because there are at most 4096 terms.

4.2 Metric of a Candidate
-------------------------

When the sums include every profile offset below ``G(g)`` of a candidate
(after the term at ``m = G(g) - s``), the candidate takes the snapshot
``Gamma(g)``, ``Phi(g)``. Its magnitude ``M(g)`` is the ``out_mag`` result
of ``zb_cordic_vec`` with Width 41 and Iter 12 on ``Gamma(g)`` (section 4.4),
which carries the CORDIC gain of about 1.6468. The metric is::

   L(g) = M(g) - ((13 * Phi(g)) >> 5)

The shift is a plain arithmetic right shift with no rounding. The constant
13/32 is the gain 1.6468 times 1/4, which makes L the log-likelihood metric of
a cyclic prefix with a correlation coefficient of 1/2 (with ``Phi`` holding
twice the mean energy). In the prefix L grows and after it L falls.

4.3 Decision
------------

The candidates are compared in order of length. A candidate replaces the best
so far only if its L is strictly greater, so a tie keeps the shorter guard.
The guard is found if ``L(best) + (Phi(best) >> 3) > 0`` (signed, 44 bits).
This accepts a mean correlation coefficient down to about 0.34 over the
prefix. A 0 dB echo delayed by most of the guard leaves only the end of the
prefix fully correlated and the rest at half, which gives about 0.55. The
decision is taken after the snapshot of the longest candidate.

4.4 Vectoring CORDIC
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

4.5 Later Symbols
-----------------

If the first symbol gives no guard, further symbols are tried, up to
``cfg_i.guard_syms`` symbols in all (ACQ bits 7:0, 0 counts as 1 and values
above 3 as 3). The symbols tried are 0, 2 and 3. Symbol 1 is skipped because
its prefix starts before the decision on symbol 0 is known.

In symbol k each candidate has its own window, the offsets
``m = k (N + G(g)) + j s'`` for ``j >= 0`` and ``m < k (N + G(g)) + G(g)``.
The later stride s' is the smallest of 1, 2, 4 and 8 for which the sum of
all candidate lengths is at most ``s' D``. The terms c and e of section 4.1
are summed over each window alone, the metric L(g) and the decision of
section 4.3 are formed from the sums of that symbol alone, and nothing is
carried from one symbol to the next. An impulse burst over one prefix
therefore cannot outweigh a clean symbol after it.

5 Guard Result
==============

The result is sent once per search on ``guard_valid_o``, with the fields
below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``found``
     - 1 if the guard was found, 0 if it was not or the search was late
   * - ``guard``
     - Best candidate of the last symbol tried, 0 when the search was late
   * - ``grid_start``
     - E, the start of symbol 0 (the first P2 symbol)
   * - ``first_sym``
     - k + 2 for a guard found in symbol k (2, 4 or 5), 0 otherwise

Symbol k after P1 starts at ``E + k (N + G)``. The windows of symbol k are
read until offset ``(k + 1)(N + Gmax)``, which is the start of symbol k + 1
for the longest guard, so the timer starts at symbol k + 2. With
``found = 0`` the unit returns to idle.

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
``SLOT_P2``, ``SLOT_DATA`` or ``SLOT_FC`` and ``d.deliver`` is set, with the
fields below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``start``
     - ``B + G - A``, with ``G = guard_len(d.fft_size, d.guard)`` and the
       advance ``A = min(cfg_i.win_advance, G >> 1)``
   * - ``move``
     - 0
   * - ``desc``
     - d with ``seq`` replaced by the window count

The window count starts at 0 after reset, is stamped into every window, and
then advances by one, wrapping at 256. The tick carries the same ``seq`` as
the window of its slot, and a tick without a window carries the count of the
next window. The count is not cleared by ``acq_start_i`` or
``timer_stop_i``. Window start is always at least ``G >> 1`` samples (4 at
the shortest guard) after the boundary, so the command reaches the FFT before
its start sample.

6.3 Window Advance
------------------

The window is placed ``A`` samples into the guard rather than at its end. A
P1 end detected a fraction of a sample late would otherwise move every
window of the frame onto the first samples of the next symbol, and at 1K
that costs more than 1 dB of MER in white noise. Inside the guard the window
sees a cyclic shift of the symbol, which the FFT turns into the phase slope
``-2 pi k A / N`` across carriers. The slope is the same in every symbol of
a frame, so the channel estimate absorbs it and no ``move`` is signalled.
The limit of half a guard keeps the advance clear of echoes that use the
first part of the guard. ``cfg_i.win_advance`` is read for each window, so
a change takes effect at the next window command.

6.4 Anchor
----------

An anchor restarts the timer at a P1 end E given by the frame controller,
with the FFT size and guard of the frame, and runs no guard search. It
arrives together with ``timer_stop_i``, which clears the old grid in the
same cycle. With ``G`` and ``A`` of section 6.2 for the anchored mode and
``I`` the index of the last TD sample received before the anchor, the first
symbol is chosen as below.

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

7 Restart and Stop
==================

``acq_start_i`` aborts a running search or timer and starts a new search
with the new P1. ``timer_stop_i`` aborts either and returns the unit to idle.
An abort sends no guard result, tick or window. A strobe already in its
output register in the cycle of the abort still leaves. When both inputs are
high in one cycle, the stop wins.

8 Assertions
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
   * - ``anchor_lead_bound``
     - At an anchor, the first window start lies less than one symbol in the
       past, so one symbol of delay always suffices
   * - ``buf_port_clash``
     - The buffer never sees a write and a read in one clock
   * - ``fifo_overrun``
     - A later-symbol write never reaches the oldest unread sample
   * - ``term_on_closed_window``
     - No term is added to a window that has closed and waits for its metric
   * - ``round_overlap``
     - The last window of a symbol never closes while the previous decision
       is still being scanned
