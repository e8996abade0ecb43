==============
Pilot Tracking
==============

1 Design
========

Pilot tracking (``zb_pilot_track``) measures the common phase of every
symbol that leaves the FFT, estimates the sampling offset from the phase
slope across the continual pilots, and steers the NCO and the resampler of
input conditioning through a carrier loop and a timing loop. It taps the carrier stream, counting a beat only when
``fd_valid_i`` and ``fd_ready_i`` are both high, and it never stalls the
stream. A beat can arrive in every clock.

The common phase of symbol n is the phase of the previous symbol plus the
angle of a differential sum ``sum X_n[k] conj(X_{n-1}[k])``. When both symbols
are data symbols of one bank, the unit forms the sum itself over the
continual pilots (CPs), with the previous symbol's CP values held in a store.
For a P2 or frame-closing symbol, and for the first data symbol after a P2,
the channel estimator forms the sum over the pilot positions that both
symbols share and sends it on ``diff_valid_i``. The result is published on
``cpe_valid_o`` once the symbol has passed.

The phase step of each symbol drives the carrier loop. For the slope, the CP
sum is also formed over the upper half of the carriers, and the angle between
the upper and the lower half is the phase that a sampling offset adds across
the band from one symbol to the next. It drives the timing loop. Both loops
are integrators whose outputs reach input conditioning only at slot
boundaries of the window timer, and ``cfg_i.hold_loops`` freezes both. Only
a symbol that directly follows the previous one on air updates the loops
(section 6.3), and only when its own sum is coherent (section 6.5).

The submodules are listed below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``zb_cp_sum``
     - CP count, CP store, differential sum
   * - ``zb_cpe_phase``
     - Angle of the sums, phase accumulation, phase history
   * - ``zb_track_loops``
     - Carrier and timing loop filters
   * - ``zb_loop_steer``
     - NCO frequency word and resampler ratio
   * - ``zb_cordic_vec``
     - Angle of a sum (shared module)

2 Ports
=======

The ports are listed in the table below. All strobes are one clock long and
have no backpressure. Data ports hold their last value between strobes.

.. list-table::
   :header-rows: 1
   :widths: 24 8 22 46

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
     - Fields used: ``nco_freq``, ``ratio``, ``hold_loops``, ``run``
   * - ``fd_valid_i``, ``fd_ready_i``, ``fd_i``
     - in
     - ``zb_fd_beat_t``
     - Carrier stream tap
   * - ``tag_valid_i``, ``tag_i``
     - in
     - ``zb_car_tag_t``
     - Class of each tapped carrier, one clock after its beat
   * - ``diff_valid_i``, ``diff_i``
     - in
     - ``zb_diff_t``
     - Differential sum of a symbol without CPs, keyed by ``seq``
   * - ``cpe_valid_o``, ``cpe_o``
     - out
     - ``zb_cpe_t``
     - Common phase of one symbol
   * - ``frac_valid_i``, ``frac_i``
     - in
     - 16 bits signed
     - Fractional offset of a P1 result
   * - ``frac_en_i``
     - in
     - logic
     - The P1 result in this clock starts acquisition, so ``frac_valid_i``
       counts
   * - ``int_valid_i``, ``int_off_i``
     - in
     - 8 bits signed
     - Integer offset in P1 carriers
   * - ``acq_start_i``
     - in
     - logic
     - Start of an acquisition, one clock (section 6.5)
   * - ``tick_valid_i``, ``tick_i``
     - in
     - ``zb_tick_t``
     - Slot boundaries of the window timer
   * - ``ratio_o``, ``ratio_load_o``
     - out
     - unsigned Q4.28
     - Resampler ratio and its load strobe
   * - ``nco_freq_o``, ``nco_load_o``
     - out
     - 32 bits signed
     - NCO frequency word and its load strobe
   * - ``stat_o``
     - out
     - ``zb_track_stat_t``
     - Integer carrier slip (section 7)
   * - ``timing_settled_o``
     - out
     - logic
     - Mean slope small, timing loop settled (6.4)

3 Carrier Class
===============

The unit keeps no table. The carrier classifier of the channel estimator
(Channel Estimator, section 3) is the only one in the design, and it sends a
tag for every non-marker beat taken on the carrier stream, one clock after
the beat. The fields of ``zb_car_tag_t`` are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``cont``
     - The carrier is on the continual pilot list ``TBL_CP_POS`` of the
       symbol's bank, and the symbol is ``SLOT_DATA``
   * - ``sym_ref``
     - Reference bit of the symbol, ``TBL_SYM_REF`` bit ``sym_idx`` of the
       symbol's bank

A second classifier at the FFT output was not chosen, because it needs a
register stage of the whole carrier-stream beat in front of both units. The
tag costs two wires and leaves the CP position list (2 x 1,024 x 16 bits) and
the symbol reference bits (2 x 128 x 32 bits) in the channel estimator alone.
4 Continual Pilot Sum
=====================

4.1 Symbols and Their Kind
--------------------------

Marker beats (``mark`` not ``MARK_NONE``) are ignored. A symbol begins with
its ``sos`` beat, whose descriptor gives ``seq``, ``slot``, ``sym_idx`` and
``bank``, and ends with its ``eos`` beat. The symbol is chained if a symbol
has passed the tap since reset and its ``seq`` is one more (modulo 256) than
the ``seq`` of that previous symbol. Each symbol has one of three kinds,
decided at its ``sos`` beat:

- first: the symbol is not chained,
- CP: the symbol is chained, both it and the previous symbol are
  ``SLOT_DATA``, and both use the same bank,
- differential: every other chained symbol.

4.2 CP Walk and Store
---------------------

The j-th beat of a symbol (j from 0) whose tag has ``cont`` set is CP j,
which is entry j of the CP list when the list ascends. Its value is written to
entry j of the CP store (1024 words of ``{im, re}``, 2 x 16 bits), whatever
the kind of the symbol. A CP of a symbol of kind CP also reads entry j as it
was left by the previous symbol (value Y) and adds the term below to the sum
S, with X the value of the current beat::

   P.re = X.re Y.re + X.im Y.im        (33 bits signed, exact)
   P.im = X.im Y.re - X.re Y.im
   S   += (P + 2^10) >>> 11            (each component)

The store is split into two banks by the parity of j, because a CP is read
in the clock in which it is taken and written one clock later. A CP with an
even index taken on the last beat of a symbol, followed in the next clock by
a CP on carrier 0 of the next symbol, would meet in one bank, and the tables
must not be set up that way. The read data is registered before the
products are formed.

S has 32 bits per component and starts from 0 in every symbol. It cannot
overflow, because a term lies within plus and minus 2^20 and there are at
most 1024 terms.

The norm Q of the sum (32 bits unsigned, from 0 in every symbol) adds the
amplitude of each term t added to S, but at least 4::

   a(t) = max(|t.re|, |t.im|) + (min(|t.re|, |t.im|) >> 1)
   Q   += max(a(t), 4)

The floor keeps a sum of noise terms that round to a few LSB from reading
as coherent (section 6.5).

The upper sum U is formed in the same way from the terms of the CPs whose
carrier is at least h = K >> 1, with K from ``fft_carriers`` of the
descriptor's FFT size and carrier set. The lower sum is L = S - U, exact in
32 bits.

4.3 Pilot Sign
--------------

Pilots of data symbol l carry the sign of ``car_ref[k] XOR sym_ref[l]``, so
the CP products of two symbols share the sign of
``sym_ref[l_n] XOR sym_ref[l_(n-1)]``. Each reference bit is the ``sym_ref``
tag field of the symbol's ``sos`` beat. If the two bits differ, S is negated
(both components), and so are U and L. The channel estimator must remove the
pilot signs from its own sums in the same way.

5 Common Phase
==============

5.1 Angle of a Sum
------------------

The angle ``delta`` of a sum (S for kind CP, ``diff_i`` for kind differential)
is 0 if both components are zero. Otherwise it is the ``out_phase`` result of
``zb_cordic_vec`` with Width 32 and Iter 14, whose arithmetic is given in
Window Control, section 4.5. The result is in units of 2^-16 turn. The
magnitude ``m`` of a sum is the ``out_mag`` result of the same run, about
1.6468 times the magnitude of the sum.

5.2 Differential Sums
---------------------

A ``diff_i`` must hold ``sum X_n[k] conj(X_(n-1)[k])`` with the pilot signs
removed, in two 32-bit signed components at any scale, and in ``norm`` the
sum of the amplitudes ``a(t)`` (4.2) of its terms at the same scale, each at
least the floor that corresponds to 4 at the scale of 4.2, 32 bits unsigned
(Channel Estimator, section 4.4). The unit keeps the
latest ``diff_i`` that has arrived. A symbol of kind differential waits after
its ``eos`` beat until the kept sum has its ``seq``, which may already be the
case, and then uses it. A kept sum whose ``seq`` differs from the waiting
symbol is replaced by the next one that arrives. The channel estimator must
send a sum for every symbol of kind differential, and must send it before
the ``eos`` beat of the next symbol.

5.3 Accumulation and Publishing
-------------------------------

The phase of symbol n is::

   phi(n) = 0                              kind first
   phi(n) = phi(n-1) + delta(n) mod 2^16   kind CP or differential

The unit publishes ``cpe_o.phase = phi(n)`` with ``cpe_o.seq`` equal to the
symbol's ``seq`` on ``cpe_valid_o``. Symbols are published in the order in
which they pass the tap. Latencies are counted in clocks from the clock in
which the ``eos`` beat is taken (or ``diff_valid_i`` is high) to the clock in
which ``cpe_valid_o`` is high, and are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Kind
     - Latency
   * - First, CP
     - 22 after the ``eos`` beat
   * - Differential
     - 23 after the ``eos`` beat or 17 after the matching ``diff_valid_i``,
       whichever is later

The last 32 published phases are kept in a history addressed by ``seq mod
32``.

5.4 Slope
---------

For an adjacent symbol (6.3) of kind CP whose sums U and L are both
nonzero, U enters the CORDIC one clock after S and L one clock after U. With
``a(U)`` and ``a(L)`` their ``out_phase`` results, the slope is::

   e = a(U) - a(L)      mod 2^16, signed 16 bits, 2^-16 turn

A sampling offset that makes each symbol arrive t samples later than the
previous one turns carrier k by -k t / N turns per symbol, so e is close to
-t D / N turns, where D is the distance between the mean carriers of the two
halves of the CP list (about K / 2). No slope is formed for other symbols.

6 NCO and Resampler Steering
============================

6.1 NCO
-------

The NCO frequency word is::

   nco_freq_o = cfg_i.nco_freq + F + I + C      (modulo 2^32)

F is the fractional correction. A ``frac_valid_i`` strobe with
``frac_en_i`` high adds the sign-extended ``frac_i << 6`` to F at once. The
P1 detector gives one strobe with every P1 result, and the frame controller
raises ``frac_en_i`` only with the result that starts acquisition from
SEARCH (Interface Specification, section 9.1). No correction is therefore
made inside a P1 that a later result measures, and the P1 detector measures
every counted fraction on samples that carry all earlier corrections, so it
is a residual on top of them.

I is the integer correction. ``int_valid_i`` keeps ``int_off_i`` pending (a
later value replaces one still pending), and the first ``tick_valid_i`` in a
later clock adds the sign-extended ``int_off << 22`` to I. A slip of the
integer check (section 7.4) is added to I in the same way. C is the carrier
loop output (6.3). F, I and C are cleared only by reset, and a rise of
``cfg_i.run`` keeps them.

The word is loaded, with a one-clock ``nco_load_o`` strobe in the clock after
the event and ``nco_freq_o`` changing with it, on the events below:

- the first clock after reset,
- a clock where ``cfg_i.run`` is 1 and was 0 in the clock before,
- ``frac_valid_i`` with ``frac_en_i`` high,
- ``tick_valid_i`` with an integer offset or a slip pending,
- ``tick_valid_i`` when ``cfg_i.nco_freq`` differs from the value used in
  the last load,
- ``tick_valid_i`` when C differs from the value used in the last load.

Outside these events ``nco_freq_o`` does not follow ``cfg_i.nco_freq``, so
the host sets it before it sets ``cfg_i.run``. The run edge is taken from a
register of ``cfg_i.run`` that resets to 0, so a datapath reset released
with ``cfg_i.run`` at 1 gives the edge in its first clock, together with the
reset load. A change of C therefore reaches the NCO only at a slot boundary.

6.2 Resampler
-------------

``ratio_o`` is loaded with ``cfg_i.ratio + R`` (modulo 2^32), where R is
the timing loop output (6.3), with a one-clock ``ratio_load_o`` strobe, in
the clock after each of the events below:

- the first clock after reset,
- a rise of ``cfg_i.run``, as for the NCO,
- ``tick_valid_i`` where ``cfg_i.ratio + R`` differs from ``ratio_o``.

6.3 Loop Filters
----------------

Both loops are integrators that reset to 0. Only adjacent symbols update
them. A symbol is adjacent when it is chained (4.1) and its descriptor has
the same ``frame_idx`` as the descriptor of the previous symbol and a
``sym_idx`` exactly one more (modulo 2^12). Both updates of a symbol are
made in one clock, once its errors and the judgement of its sum (6.5) are
formed and before the next sum enters the CORDIC, and none is made while
``cfg_i.hold_loops`` is 1 or the gate of section 6.5 is set. While ``cfg_i.hold_loops`` is 1 the outputs
keep their values, and otherwise they change only by updates and by the
restores of section 6.5. The errors and the updates are given in
the table below, where n = log2 N of the measured symbol (10 for 1K to 15
for 32K) and r = ``cfg_i.ratio[31:16]``.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Loop
     - Error
     - Update
   * - Carrier
     - delta of 5.1, for every adjacent symbol of kind CP or differential
       whose sum is nonzero
     - C = C + (((delta << 5) + 2^(n-10)) >>> (n-9)), with delta
       sign-extended to 32 bits, modulo 2^32
   * - Timing
     - e of 5.4, for every adjacent symbol of kind CP
     - p = e r (exact, signed) and
       R = clamp(R - ((p + 2^(n+1)) >>> (n+2)), -m, m),
       with m = ``cfg_i.ratio >> 11``

The NCO step that cancels a phase step delta per symbol of Ns samples is
delta 2^16 / Ns, so the carrier loop corrects about a quarter of the
measured error per symbol. The timing step that cancels a slope e is about
2.4 r e 2^-n / (1 + G/N) with the CPs spread over the band, so the timing
loop corrects about a tenth per symbol. The clamp keeps the ratio within
about 490 ppm of the host value, so the resampler never interpolates while
the host ratio is at least 1.001.

A positive delta means the carrier turns forward from symbol to symbol and
raises the NCO word, with the sign convention of the P1 fraction. A negative
slope means that symbols arrive later and later, so the resampler takes more
input samples per output sample.

The gains assume one symbol period between the two symbols. Because ``seq``
counts only symbols that were given an FFT window, a chained symbol can lie
many slots after the previous one. Examples are the first P2 of a frame
after the last P2 of the frame before, when the data symbols in between are
not delivered in the parameters-needed state, and any symbol after a dropped
one. Its phase step then spans many symbol periods and would kick the NCO.
Such a symbol still has its common phase formed and published as in section
5, but it makes no loop update, so the NCO word and the ratio loaded at the
following slot boundaries are those that the loops already held.

6.4 Timing Settled
------------------

``timing_settled_o`` reports that the sampling drift left by the timing loop
is small. It uses the slopes e of section 5.4, which are noisy for single
symbols (about 800 rms at 1K and 25 dB), so their mean M is kept in units of
1/8 of a slope. The first slope after reset sets M = 8 e, and every later one
updates it to::

   M = M + ((8 e - M) >>> 3)

``timing_settled_o`` is high once 8 slopes have been taken since reset and
-8192 <= M <= 8192, a mean slope within 1024 (about 0.016 turn, or about
0.04 samples of drift per symbol). Slopes measured while ``cfg_i.hold_loops``
is 1 count as well, because the output reports the drift of the symbols and
not the state of the loop. Window control uses the output to decide when a
time-interpolated grid can give a delay profile. At the limit the drift turns
the band edge by about 0.4 rad over 4 symbols, and the interpolation replica
of a path stays about 30 dB below it.

While the integer check holds a slip, and for the symbol after it (the slip
terms of section 6.5), slopes are not taken into M and ``timing_settled_o``
is low. The pilots of a slipped symbol sit off their positions, so its grid
shows no path, and a delay profile of it would move the window.

6.5 Loop Gate and Retraction
----------------------------

A symbol that holds noise, or whose pilots have slipped, gives errors that
steer both loops away, and the symbols after a recovery then start from a
wrong carrier and ratio. The loops therefore make no update from a symbol
whose own sum is not coherent, and none while the integer check holds a
slip, in the same way as for a symbol that is not adjacent. The common
phase and the integer check are unaffected.

When both symbols of a sum see the same channel, every term carries the
same phase step, so the magnitude of the sum is close to its norm (4.2, 5.2)
whatever the channel, a static echo included. When either symbol holds
noise, or its pilots sit off their positions, the terms take random angles
and the magnitude falls to about the square root of the number of terms
times their mean amplitude, whatever the power of that symbol against the
symbols around it. A faded symbol therefore makes both its own sum and the
sum of the symbol after it incoherent. The sum is coherent when the test of
the table below holds, with ``m`` of 5.1.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Sum
     - Coherent when
   * - Kind CP, U and L both nonzero
     - ``m(U) + m(L) >= Q + (Q >> 2)``
   * - Kind CP, U or L zero
     - ``m(S) >= Q + (Q >> 2)``
   * - Kind differential
     - ``m(diff_i) >= diff_i.norm + (diff_i.norm >> 2)``

The tests read a magnitude against the norm at 1.25 / 1.6468, about 0.76.
The amplitude a(t) lies between 1 and 1.118 times the magnitude of a term,
so a sum of terms at one angle reads 0.89 to 1. The halves of a CP sum are
judged apart because a sampling drift turns the carriers by a slope across
the band, of which a half sees only half. A drift of 50 ppm at 8K turns the
last CP by about 0.4 turn per symbol against the first, which the whole sum
of 14 CPs would read as about 0.64 and the halves read as about 0.85. The
table below gives the test on noise alone against pilots of one amplitude,
over 100,000 symbols, and the largest drift tried that still passes
(``dv/window/gen_track_vectors.py --coherence-spread``).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - CPs
     - Noise passes
     - Drift passes, of 0.2, 0.42 and 0.6 turn
   * - 8
     - 2.1 %
     - 0.42
   * - 14
     - 0.03 %
     - 0.42
   * - 20
     - 0.001 %
     - 0.6
   * - 30
     - none
     - 0.6

The drift that the halves accept limits the sampling offset that the loops
pull in. With the last CP turned by at most about 0.6 turn against the
first, and the CPs spread over 0.83 N, a symbol of N + G samples allows
about 0.7 / (N + G) of offset: 70 ppm at 8K guard 1/4, 35 ppm at 16K guard
1/4 and 22 ppm at 32K guard 1/128. Beyond it every symbol is gated and the
loops hold their values.

Inside a fade both symbols of a sum can hold noise whose products round to
0 or a few LSB, and a sum of one such term would read 1. The floor of 4 on
each term keeps such a sum well below the bar for 8 CPs or more, also with
the bias of up to 14 LSB that the CORDIC gives on small inputs. The
same floor stops the loops on a clean signal whose CPs lie below about 80
LSB at the FFT output (about 30 dB below a CP of 2,686 LSB, the level of a
-14 dBFS input), where a term would round to less than 3.

The record of a symbol is the clock 6 clocks after its ``eos`` beat, for
every kind of symbol. Every symbol that passes the tap with an ``eos`` beat
has one, whether or not it is adjacent. The gate of an update is set when
any of the following holds:

- The sum of the symbol is not coherent.
- The integer check holds a slip at the newest record or at the update
  (section 7.4): its last checked symbol had a winner other than 0, a step
  is pending, or its symbols are muted.
- The integer check held a slip at the record before the newest one, so
  the symbol after the last slipped one, whose sum pairs it with that
  symbol, is also gated.

The judgement is formed from the same sum as the errors it gates, so no
update of a faded symbol reaches the loops and nothing needs to be removed
later. Only the decision of the integer check can come after the update it
concerns, and for it the loops keep two checkpoints of C and R, numbered 1
and 2 from the newest. Reset sets C, R and both checkpoints to 0. At each
record checkpoint 2 takes checkpoint 1, and checkpoint 1 takes C and R as
they are in the clock of the record, before an update in that clock. In
the clock of ``acq_start_i`` both checkpoints take the current C and R and
no restore is made.

A decision of the integer check on a checked symbol Y with a winner other
than 0 (section 7.3) restores checkpoint 2 in the clock after the decision,
which removes every update made since the record of the symbol before Y.
A restore sets C, R and checkpoint 1 to the values of checkpoint 2, so a
later restore cannot bring a removed update back. An update in the clock of
a restore is dropped. R is limited to plus or minus m after a restore as
after an update (6.3). Nothing is removed while ``cfg_i.hold_loops`` is 1,
and the checkpoints then take the held values. The restored values reach
the NCO and the resampler at the next tick, as any change of C and R does
(6.1, 6.2). The decision that restores also sets the gate, because the
integer check then holds a slip, so a late update of a differential symbol
is dropped when the decision made at the record of the next symbol restores
a checkpoint.

A slip in the middle of a symbol moves its pilots for part of it, so its
integer check still reads winner 0 and its sum can still pass the coherence
test, while its phase step and slope are already wrong. The next symbol is the first to read the
slip, and its decision comes in the clock of its record, before its own
errors. The restore at that decision removes the update of the part-slipped
symbol. Until then the update steers the NCO and the resampler from the
tick after it to the tick after the decision, which is one slot without
sink backpressure and can be longer where backpressure delays the ``eos``
beat of the next symbol. The restore is made at the first winner other than
0 and not at the declared slip, because the update would otherwise steer
the NCO for one more symbol period, and a winner that is not confirmed
costs only one update. The second symbol of a slipped pair finds the update
already removed.

7 Integer Carrier Check
=======================

7.1 Design
----------

A carrier offset of a whole data carrier, left over from a P1 integer search
on a carrier boundary or from a large drift, moves every pilot by one or more
carriers. The common phase cannot see it, because the CP sum then compares
data cells. The check compares the amplitude at the CP positions of each
data symbol with the amplitude one and two carriers to either side, where the
boosted CPs land after such a slip, and corrects the NCO when a shift other
than 0 wins in two adjacent symbols.

7.2 Amplitude Sums
------------------

For every tapped beat the amplitude below is formed once (17 bits unsigned,
``|-32768| = 32768``), and its power ``p = (a a) >> 8`` (26 bits unsigned)
is shared by the five sums:

``a = max(|re|, |im|) + (min(|re|, |im|) >> 1)``

Powers are summed rather than amplitudes because a CP can have a boosted
scattered pilot (4/3 against the CP's 3/2) two carriers away, which a slip
of that size moves onto the CP position. With 13 to 15 CPs in a 1K symbol
and 64QAM data, amplitude sums then miss a slip in one to four symbols of
a hundred at the 1.25 margin of section 7.3, and power sums widen the
ratio of the CP to such a pilot from 1.13 to 1.27.

Let beat ``k`` be the ``k``-th beat of a symbol (from 0). For every beat
``k`` whose tag has ``cont`` set, and for ``s = -2 .. 2``, the power of
beat ``k + s`` of the same symbol is added to ``A(s)``. A position before
the first beat or after the ``eos`` beat of the symbol adds nothing. The
carrier stream holds every active carrier in ascending order, so beat
positions are carrier indices. The five sums are exact in 36 bits unsigned
and start from 0 in every symbol. A CP may be a neighbour of another CP, and
its power then enters both sums.

7.3 Decision
------------

A symbol with at least one ``cont`` tag is checked unless it is muted
(7.4). Its decision w is found by one comparator in five steps, in the
order ``s = 0, -1, +1, -2, +2``. w starts at 0, and a later shift replaces
w when its sum is strictly larger than ``A(w)``. A winner other than 0 must
then also pass the margin ``A(w) > A(0) + (A(0) >> 2)`` and the floor
``A(w) >= P >> 1``, otherwise w is 0. P is ``A(0)`` of the newest checked
symbol whose slope (5.4) came from a coherent sum (6.5), and 0 after reset.

The floor keeps symbols of noise from declaring a slip. Inside a fade the
five sums of a symbol hold noise alone and compare only with each other,
so the margin alone passed a winner other than 0 in many noise symbols,
and two in a row with the same winner stepped the NCO by whole carriers.
A symbol that has really slipped keeps its pilot power at the shifted
positions, about P.

A slip is declared when a checked symbol with ``w != 0`` is adjacent (6.3)
to the previous symbol, and that symbol was checked with the same w. The
check then starts again, so a third symbol with the same w needs a fourth
one. A symbol that is not checked, or not adjacent, starts the history
afresh.

On a slip ``stat_o.int_slip`` is high for one clock, at most 16 clocks after
the ``eos`` beat of the second symbol, and ``stat_o.int_off`` takes w (data
carriers, signed 8 bits) in the same clock and holds it. Both reset to 0.

7.4 Correction and Muting
-------------------------

With n = log2 N of the second symbol, the word step ``w << (32 - n)``
(sign-extended, modulo 2^32) becomes pending in the clock of the pulse, and
the first ``tick_valid_i`` in a later clock adds it to I (6.1) and loads the
NCO. A positive w means the pilots appear w carriers above their list
positions, and the step raises the NCO word, which removes the offset.

From the pulse on, every symbol is muted until the step has been applied and
a symbol arrives whose ``seq`` minus the ``seq`` of the descriptor of the
applying tick, read as signed 8 bits, is 0 or more. That symbol and all
later ones are derotated with the corrected word, because the window of a
slot starts after the tick that applies the step. Whether a symbol is muted
is decided in the clock after its ``eos`` beat. A symbol cut short by a
marker has no ``eos`` beat and no decision, and the next ``sos`` beat
starts new sums.

While ``cfg_i.hold_loops`` is 1, a slip is still declared and reported, but
no step becomes pending and nothing is muted, so the NCO word stays bit-true
with the host value in the tests that hold the loops.

8 Assertions
============

The unit checks the properties below with concurrent assertions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Name
     - Property
   * - ``fd_hold``
     - A carrier beat that is offered and not taken stays unchanged
   * - ``tag_aligned``
     - A tag arrives in the clock after each tapped beat, and only then
   * - ``wait_overrun``
     - No symbol ends while an earlier one still waits for its sum
   * - ``cp_store_port0``, ``cp_store_port1``
     - The CP store never sees a read and a write to one bank in one clock
   * - ``slope_feed_clash``
     - No sum enters the CORDIC while the halves of a CP sum are fed
   * - ``hold_moves_carrier``
     - C does not change in the clock after ``cfg_i.hold_loops`` is 1
   * - ``retract_at_record``
     - A decision with a winner other than 0 falls in the clock of a record
   * - ``update_after_restore``
     - No loop update is made after a restore until the next record
   * - ``cordic_overlap``
     - A sum never enters the CORDIC while the previous one is still in it
   * - ``slip_pending_muted``
     - No slip is declared while a step is pending
   * - ``tag_aligned_check``
     - The integer check sees a tag in the clock after each tapped beat
   * - ``eos_during_decision``
     - No symbol ends while the decision of the previous one runs
   * - ``slip_at_tick``
     - A slip step is added to the NCO word only in the clock of a tick

9 Unit Test
===========

The testbench (``make test-window``) drives one 1K case of P2, data and
frame-closing symbols with a marker and a faded symbol, and compares every
published phase with the model. It drives random acquisition offsets, ticks,
host words and run edges against a reference of section 6.1 and 6.2, and
resets the unit in traffic. The carrier class tags are made by the testbench
from the tables it loads.

A further part builds 1K data symbols (guard 32) whose continual
pilots turn by a carrier residual and a sampling drift that follow the NCO
word and ratio loaded at each tick. Every loaded word and ratio is compared
with a reference of 6.3 driven by the errors the unit reports, and each
slope with the rule of 5.4 computed in real numbers (within 4 units). The
reference decides from the descriptors it sends whether a symbol is
adjacent, and any error reported for a symbol that is not adjacent fails.
With the loops released and new offsets applied, the last part sends
symbols after a gap in ``sym_idx``, after a change of ``frame_idx`` with
the next ``sym_idx``, after a gap in ``seq``, and a P2 chained to the P2 of
the next frame, each followed by adjacent data or P2 symbols. The carrier
and sampling offsets advance over the missing slots. A symbol that is not
adjacent must report no error, and the word and ratio at the next tick must
equal those at its own tick. Each adjacent symbol must report its phase step
and, for kind CP, its slope within the 5.4 tolerance. The reference judges
every sum it builds by the table of section 6.5 in real numbers, with the
CORDIC magnitude taken as its gain times the magnitude, and a sum within 1
percent of the bar fails the test. It sends the norm of each differential
sum, keeps the two checkpoints of section 6.5 and restores them from the
symbols that the test moves by whole carriers. The results of
``make test-window`` are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Result
   * - Loops held, 150 ppm, carrier word offset 20,000
     - Slope -4,110 against -4,110 from the rule and -4,109 from the
       offset, which reads as 150.0 ppm (limit 3 percent)
   * - Loops released, carrier word offset 60,000, -300 ppm
     - Carrier residual 60,000, 51,248 after 3 symbols, 592 after 47.
       Ratio residual -80,845, -24,712 after 11 symbols, -519 after 47
       (limits 2 percent)
   * - Carrier word offset 30,000 and 200 ppm, 13 symbols with four that
       are not adjacent
     - No update from the four, words unchanged at the next tick, every
       adjacent symbol updated, slopes within the tolerance
   * - Carrier word offset 45,000 and -150 ppm, the CPs of four symbols
       replaced by noise 48 dB below them, whose products round to a few
       LSB
     - The four and the symbol after them are incoherent and make no
       update. The words stay at 0xF670 and 0x100FADAA from the tick before
       the first to the tick after the fifth
   * - The same offsets, the CPs of one symbol replaced by noise 6 dB above
       them
     - It and the symbol after it make no update, and the words stay at
       0xAFE0 and 0x100F8E32
   * - The same offsets, every carrier of eight symbols replaced by noise
       48 dB below the pilots
     - The eight and the symbol after them make no update, none has a
       winner other than 0, and the words stay at 0xAB00 and 0x100F7EBF
   * - Carrier word offset 41,000 and +80 ppm, a P2 symbol of noise 26 dB
       below the pilots between P2 symbols, judged on differential sums
     - It and the P2 symbol after it make no update, and the words stay at
       0xD150 and 0x100F792F
   * - Carrier word offset 45,000 and -150 ppm, a symbol whose pilots turn by
       0.2 turn and 0.3 samples on their positions, then two symbols moved
       by one carrier
     - The first symbol moves the word from 0xC1F0 to 0x42360 and the ratio
       from 0x100F6E30 to 0x100F8B83. The words at the tick after the first
       moved symbol equal those before it, one slip of +1 is declared, and
       the next tick raises the word by exactly 2^22
   * - Loops held again, carrier offset 90,000
     - Word and ratio unchanged

The integer part sends 22 1K data symbols with 14 CPs at 1.5 times the
data amplitude, built by ``dv/window/gen_track_vectors.py``, where the
whole symbol is moved by 0, +1, -1 or -2 carriers. The five sums of every
symbol, each slip and its offset are compared with the NumPy model of
section 7, and so is the movement of the integer term of the NCO word. The
model moves two symbols after the first slip by one carrier, as the FFT
still holds them, and these symbols are muted. A slip of -2 is declared
with ``cfg_i.hold_loops`` set and must leave the word alone, and a pair of
shifted symbols with a gap in ``sym_idx`` must not slip. The last five
symbols put a scattered pilot at 4/3 two carriers above every CP and then
slip by -2, so that the pilot lands on the CP position. With amplitude sums
that pilot stays within the margin of the CP and the slip is missed, and
with the power sums of section 7.2 it is declared at the second slipped
symbol. The run declares the five slips of the model, and the integer term
takes the three applied steps of +1, +1 and -2 times 2^22, as the model
gives.

The last part was also run once by hand against the RTL without the
adjacency rule, and it failed at each of the three chained symbols that are
not adjacent. With the coherence term taken out of the gate by hand, the
fade part failed at the tick after the first noise symbol and at every
later one, and with the floor of 4.2 taken out it failed at the third
noise symbol, whose sum of noise against noise read as coherent. With the
floor of 7.3 tied to 0 by hand, the fade on every carrier failed, because a
noise symbol took a winner other than 0 and restored a checkpoint.
