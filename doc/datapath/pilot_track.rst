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
sum is also formed over bands of 512 carriers, and the phase steps between
adjacent bands give the turn that a sampling offset adds across the band from
one symbol to the next. It drives the timing loop. Both loops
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

The group sums G(g) of section 6.5 are formed in the same way from the terms
of the CPs whose carrier index lies from 512 g to 512 g + 511.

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
least the floor that corresponds to 4 at the scale of 4.2, 32 bits unsigned.
In ``total`` it holds the sum of the amplitudes a() of its group sums (6.5)
at the same scale, 32 bits unsigned (Channel Estimator, section 4.4). The
unit keeps the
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

For an adjacent symbol (6.3) of kind CP, each group sum G(g) is scaled to
10 bits signed by an arithmetic right shift of both components by
max(0, p - 8), where p is the position of the highest set bit of
``|G.re| | |G.im|``. With V(g) the scaled sums, the step sum is::

   P = sum over g of V(g) conj(V(g - 1))      groups g - 1 and g both hold CPs

It is exact in 32 bits. Two groups with an empty group between them give no
term. P enters the CORDIC two clocks after S, and with ``a(P)`` its
``out_phase`` result and n = log2 N, the slope is::

   e = a(P) << (n - 9)      signed 22 bits, 2^-16 sample per symbol

A sampling offset that makes each symbol arrive t samples later than the
previous one turns carrier k by -k t / N turns per symbol, so a(P) is close
to -t d / N turns, where d is the mean distance between the CPs of adjacent
groups (512 carriers, less where the last group is partial). e is then close
to -t 2^16 d / 512. a(P) wraps only at a drift of N / 1024 samples per
symbol, about 780 ppm at guard 1/4, beyond the clamp of the timing loop
(6.3), so the loop has no false slope. No slope is formed when P is 0 or for
other kinds of symbol.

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
       R = clamp(R - ((p + 2^(n+2)) >>> (n+3)), -m, m),
       with m = ``cfg_i.ratio >> 11``

The NCO step that cancels a phase step delta per symbol of Ns samples is
delta 2^16 / Ns, so the carrier loop corrects about a quarter of the
measured error per symbol. The timing step that cancels a slope e is about
r e 2^-n / (1 + G/N) with groups 512 carriers apart, so the timing loop
corrects about (1 + G/N) / 8 of the drift per symbol, less where the groups
lie closer (about 0.83 of it for the 1K list of the tests). The clamp keeps
the ratio within about 490 ppm of the host value, so the resampler never
interpolates while the host ratio is at least 1.001. The slope does not wrap
within the clamp (5.4), so the loop pulls in any offset inside it whose sums
pass the gate of section 6.5.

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
symbols, so their mean M is kept in units of 1/8 of a slope. The first slope after reset sets M = 8 e, and every later one
updates it to::

   M = M + ((8 e - M) >>> 3)

``timing_settled_o`` is high once 8 slopes have been taken since reset and
-20480 <= M <= 20480, a mean slope within 2560 (about 0.04 samples of drift
per symbol). Slopes measured while ``cfg_i.hold_loops``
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
sum of the symbol after it incoherent.

A sampling drift of t samples per symbol also turns carrier k by -k t / N
turns (5.4), so it spreads the terms of a sum over about 0.83 t turns,
some 1.7 turns at 32K guard 1/4 and 50 ppm. Every sum is therefore judged
over groups of carriers, a differential sum by the total that the channel
estimator forms in the same way (Channel Estimator, section 4.4). Group g holds the terms (4.2) of the CPs whose
carrier index lies from 512 g to 512 g + 511, and its sum G(g) is formed as
S is, exact in 32 bits. The group total T adds up the amplitudes of the
group sums, 32 bits unsigned::

   T = sum over g of a(G(g))      a() of 4.2

A group is 512 carriers wide in every mode, so the number of groups grows
with N (2 at 1K, 54 at 32K) and the carriers of one group turn against each
other by at most 512 t / N turns, about 0.03 turn at 50 ppm and guard 1/4 in
every mode. The sum is coherent when the test of the table below holds,
with ``m`` of 5.1.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Sum
     - Coherent when
   * - Kind CP
     - ``T >= Q - (Q >> 3)``
   * - Kind differential
     - ``diff_i.total >= diff_i.norm - (diff_i.norm >> 3)``

The amplitude a() is a norm, so T never exceeds Q, and terms at one angle
give T = Q exactly. The same holds for the total and the norm of a
differential sum, except where the floor of the norm lifts small terms.

On noise alone each group sum reads about one over the root of its CP count
against its norm. The table below gives, for the CP lists of the tests
(about one CP in 67 carriers), the share of sums of noise alone that pass
the test, over 100,000 sums up to 4K and 20,000 from 8K, and the largest
sampling offset at guard 1/4, in steps of 10 ppm, at which pilots of one
amplitude still pass.

.. list-table::
   :header-rows: 1
   :widths: 12 12 12 18 20 26

   * - FFT
     - CPs
     - Groups
     - CPs per group
     - Noise passes
     - Offset passes, guard 1/4
   * - 1K
     - 13
     - 2
     - 5 to 8
     - 0.011 %
     - 480 ppm
   * - 2K
     - 26
     - 4
     - 2 to 9
     - none
     - 450 ppm
   * - 4K
     - 51
     - 7
     - 5 to 8
     - none
     - 460 ppm
   * - 8K
     - 102
     - 14
     - 2 to 8
     - none
     - 450 ppm
   * - 16K
     - 204
     - 27
     - 5 to 9
     - none
     - 440 ppm
   * - 32K
     - 409
     - 54
     - 1 to 9
     - none
     - 440 ppm

A shorter guard allows a larger offset in proportion, so the gate passes a
signal up to about the clamp of the timing loop (6.3) in every mode.

Inside a fade both symbols of a sum can hold noise whose products round to
0 or a few LSB, and a sum of one such term would read 1. The floor of 4 on
each term keeps such a sum well below the bar, also with the bias of up to
14 LSB that the CORDIC gives a differential sum on small inputs. The same
floor stops the loops on a clean signal whose CPs lie below about 80
LSB at the FFT output (about 30 dB below a CP of 2,686 LSB, the level of a
-14 dBFS input), where a term would round to less than 3.

The record of a symbol is the clock 6 clocks after its ``eos`` beat, for
every kind of symbol. Every symbol that passes the tap with an ``eos`` beat
has one, whether or not it is adjacent. The gate of an update is set when
any of the following holds:

- The sum of the symbol is not coherent.
- The integer check holds a slip at the newest decision or at the update
  (section 7.4): its last checked symbol had a winner other than 0, a step
  is pending, or its symbols are muted.
- The integer check held a slip at the decision before the newest one, so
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
is dropped when the decision of the next symbol restores a checkpoint.

A slip in the middle of a symbol moves its pilots for part of it, so its
integer check can still read winner 0 and its sum can still pass the coherence
test, while its phase step and slope are already wrong. The next symbol is
the first to read the slip, and its decision comes after its record and
before its own errors. The restore at that decision removes the update of the part-slipped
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
data cells. The check pairs each data symbol with the symbol before it and
forms differential sums over the CP list, in which the beats at each CP
position and at one and two carriers to either side are multiplied by the
conjugate of stored beats of the previous symbol. At the shift where the
pilots sit, the pilot terms add with the common phase step whatever the
channel gain at each CP, while data terms add with random phases. An offset
that has lasted since the previous symbol shows as a coherent sum against
the same shift of the previous symbol, and a slip between the two symbols as
a coherent sum against the CP positions of the previous symbol. Each sum is
formed per band of 512 carriers and judged by the magnitudes of its band
sums, so the drift of a sampling offset across the band cannot cancel it.
The check corrects the NCO when a shift other than 0 wins in two adjacent
symbols.

Because the decision rests on the phase agreement of the terms and not on
the power at each position, the nulls of a channel whose echoes lie inside
the guard cannot make a shift other than 0 win while the pilots stay on their
list positions.

7.2 Shift Sums
--------------

Let beat ``k`` be the ``k``-th beat of a symbol (from 0) and ``k_j`` the
j-th beat whose tag has ``cont`` set (CP j). The carrier stream holds every
active carrier in ascending order, so beat positions are carrier indices.
The check works on every beat with its 4 LSBs dropped (``re >>> 4`` and
``im >>> 4``, 12 bits signed). A symbol is paired when the symbol that passed the tap before it
ended with an ``eos`` beat, had at least one ``cont`` tag, uses the same
``bank`` and has a ``seq`` one less (modulo 256).

The store keeps, for every CP j of the latest symbol, the quadrant of the
beats ``k_j - 2`` to ``k_j + 2`` in one word of 10 bits (1,024 words). The
quadrant of a beat Y is the pair of sign bits ``(Y.re < 0, Y.im < 0)``, and
a position outside the symbol stores an arbitrary pair that is never used.
Word j is read when the tag of CP j arrives and written when beat
``k_j + 2`` has been taken. The words of CPs on the last two beats of a
symbol are written in the two clocks after its ``eos`` beat. A CP list must
hold at least three entries, so that no word is read in the clock in which
it is written.

The term of a beat X against a stored quadrant ``(qr, qi)``, with
``u = 1 - 2 qr`` and ``v = 1 - 2 qi``, is exact in 14 bits signed::

   t.re = u X.re + v X.im
   t.im = u X.im - v X.re

It is X times the conjugate of the corner ``u + j v``. For a paired symbol,
X the beats of the symbol and Y those of the previous symbol, the sums below
are formed for every CP j, with s from -2 to +2 and ``k = k_j + s`` inside
the symbol:

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Sum
     - Term added for CP j
     - Shift
   * - S
     - ``t(X[k_j], quadrant of Y[k_j])``
     - 0 (the CP sum)
   * - D(s)
     - ``t(X[k], quadrant of Y[k])``
     - s other than 0, an offset held in both symbols
   * - E(s)
     - ``t(X[k], quadrant of Y[k_j])``
     - s other than 0, a slip between the two symbols
   * - L(s)
     - ``a(X[k])`` with a() of 4.2
     - level of shift s, s from -2 to +2

S, D(s) and E(s) are each formed per band. Band b holds the terms of the
CPs whose carrier index ``k_j`` lies from 512 b to 512 b + 511, the groups of
section 6.5, whatever the shift s of the term, and its band sum ``z_b`` is
exact in 24 bits signed per component. The magnitude of a sum z is the sum of
the magnitudes of its band sums, exact in 24 bits unsigned::

   m(v) = max(|v.re|, |v.im|) + (min(|v.re|, |v.im|) >> 1)
   M(z) = sum over b of m(z_b)

L(s) is exact in 22 bits unsigned. All sums start from 0 in every symbol,
and a position before the first beat or after the ``eos`` beat adds nothing.
A CP may be a neighbour of another CP, and a beat then enters the sums of
both. The pilot sign product of section 4.3 is common to every term and the
decision uses magnitudes only, so no sum is negated.

A sampling drift of t samples per symbol turns the terms of carrier k by
-k t / N turns (5.4), which spreads the terms of one sum over about 1.7
turns at 32K guard 1/4 and 50 ppm. Within a band they turn against each
other by at most 512 t / N turns, about 0.03 turn at 50 ppm and guard 1/4
in every mode, so a sum of pilots keeps its level at any FFT size up to
about the clamp of the timing loop. The band magnitudes add without the
phase of each band, so the check needs no slope.

7.3 Decision
------------

A paired symbol with at least one ``cont`` tag is checked unless it is muted
(7.4). One comparator reads the sums in the order S, E(-1), D(-1), E(+1),
D(+1), E(-2), D(-2), E(+2), D(+2), one per clock. Of the eight shift sums
the first is kept, and a later one replaces it when its magnitude is
strictly larger. With w the shift of the sum kept and M its magnitude M(z),
w stands when all of the following hold, and otherwise w is 0:

- the sum is coherent, ``M >= L(w)`` with ``L(w) != 0``,
- the level passes the floor, ``L(w) >= P >> 1``,
- the CP sum does not hold the pilots in place. It holds them when
  ``M(S) >= L(0)``, ``L(0) != 0`` and ``4 M(S) >= M``.

P is L(0) of the newest checked symbol whose slope (5.4) came from a
coherent sum (6.5) while the check held no slip (6.5), and 0 after reset.

A term has the amplitude of X times the square root of 2, so a sum of terms
at one angle reads 1.26 to 1.58 times its level. The quadrant of a stored
beat lies up to 45 degrees from its angle, which lowers a pilot sum to about
0.9 of that when the channel phase differs from CP to CP. At the worst, with
the pilot angles split across a quadrant boundary, it reads 0.89 to 1.12 of
its level. A band of J data terms at random phases reads about 1.2 times
the square root of 1/J of its level, so a sum of data reads about 0.4 of its
level with eight CPs in a band and about 0.6 with four. The CP sum of a
symbol whose pilots sit on their positions therefore reads as coherent in
nearly every symbol under any channel, and a shift sum of data passes its
own test rarely. The factor of four lets a moved symbol win when
neighbouring CPs give its CP sum a few coherent terms at a low level.

The floor keeps symbols of noise from declaring a slip. Inside a fade every
sum of a symbol holds noise alone, and a symbol that has really slipped
keeps its pilot level at the shifted positions, about P. The reference is
not taken while a slip is held, because neighbouring CPs can make the CP sum
of a moved symbol coherent at a low level.

A slip is declared when a checked symbol with ``w != 0`` is adjacent (6.3)
to the previous symbol, and that symbol was checked with the same w. The
check then starts again, so a third symbol with the same w needs a fourth
one. A symbol that is not checked, or not adjacent, starts the history
afresh. A slip between symbols n - 1 and n wins at n through E(w) and at
n + 1 through D(w), so it is declared at the second symbol that holds the
moved pilots. An offset present from the first paired symbol on is declared
at the second checked symbol.

On a slip ``stat_o.int_slip`` is high for one clock, 15 clocks after the
``eos`` beat of the second symbol, and ``stat_o.int_off`` takes w (data
carriers, signed 8 bits) in the same clock and holds it. Both reset to 0.
The decision of a symbol falls after its record (6.5) and before its loop
update.

The model of the check was run on 7,500 runs of 1K symbols, each with 8,
14 or 25 CPs at random positions, pilots at 4/3, QPSK or 64QAM data and 15,
25 or 35 dB SNR. The channel holds a 0 dB echo at 0 to 256 samples and, in
half of the runs, a third path of up to 0 dB in the same span. Each run holds
ten unmoved symbols and then two symbols moved by +1, -1, +2 or -2 carriers.
The results are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Result
     - Count
   * - Unmoved pairs with w other than 0
     - 0 of 67,500
   * - Slips declared on unmoved symbols
     - 0
   * - Moved symbols with the right w
     - 14,303 of 15,000
   * - Slips declared at the second moved symbol
     - 6,857 of 7,500

The misses grow as the bands thin out, because the CP sum of a moved
symbol, a sum of data, then reaches its level often enough to hold the
pilots in place. The table below gives the moved symbols with the right w
by the number of CPs, against the same runs with every sum formed over the
whole band, which find no winner at 32K under a drift of 50 ppm.

.. list-table::
   :header-rows: 1
   :widths: 20 20 30 30

   * - CPs
     - CPs per band
     - Band sums
     - Whole-band sums
   * - 8
     - about 4
     - 4,358 of 5,000
     - 4,791 of 5,000
   * - 14
     - about 7
     - 4,945 of 5,000
     - 4,984 of 5,000
   * - 25
     - about 12
     - 5,000 of 5,000
     - 5,000 of 5,000

The same runs at 8K with 88 CPs (150 runs at each of 0 and +50 ppm) and at
32K with 250 CPs (40 runs at each of 0, +50 and -50 ppm), with 64QAM at 25
dB, guard 1/4 and a 0 dB echo anywhere in the guard, gave no winner other
than 0 on an unmoved pair, and every slip was declared at the second moved
symbol. With the whole-band sums, none of the 80 moved symbols at 32K and
+50 ppm found its w.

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
slot starts after the tick that applies the step. The first of them is
paired with a symbol whose pilots are still moved, so its sums compare
moved pilots with unmoved ones and pass their tests as rarely as sums of
data. Whether a symbol is muted is decided at its decision. A symbol cut
short by a marker has no ``eos`` beat and no decision, the next symbol is
not paired, and its ``sos`` beat starts new sums.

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
   * - ``group_order``
     - The CPs of a symbol reach the group sums in ascending groups
   * - ``slope_feed_clash``
     - No sum enters the CORDIC while the step sum of a CP symbol is fed
   * - ``hold_moves_carrier``
     - C does not change in the clock after ``cfg_i.hold_loops`` is 1
   * - ``retract_after_record``
     - The decision of a symbol of the integer check follows its record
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
   * - ``store_same_word``
     - The shift store is never read and written at one word in one clock
   * - ``flush_clash``
     - The words of the last CPs of a symbol never meet another store write
   * - ``fold_overrun``
     - A band fold of the integer check is never replaced before it is added
   * - ``fold_crossing``
     - No band fold is made while folds of an ended symbol are pending
   * - ``fold_read_early``
     - The decision never reads a total whose band fold is pending
   * - ``fold_during_decision``
     - No symbol makes a band fold while the decision of the one before runs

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
every sum it builds by the group test of section 6.5 in integers, as the
unit forms it, and sends the norm and the total of each differential sum.
It keeps the two checkpoints of section 6.5 and restores them from the
symbols that the test moves by whole carriers. The results of
``make test-window`` are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Result
   * - Loops held, 150 ppm, carrier word offset 20,000
     - Turn over the group distance -4,237 against -4,237 from the rule
       and -4,253 from the offset, which reads as 149.4 ppm (limit 3
       percent)
   * - Loops released, carrier word offset 60,000, -300 ppm
     - Carrier residual 60,000, 51,088 after 3 symbols, 496 after 47.
       Ratio residual -80,845, -23,559 after 11 symbols, -408 after 47
       (limits 2 percent)
   * - Carrier word offset 30,000 and 200 ppm, 13 symbols with four that
       are not adjacent
     - No update from the four, words unchanged at the next tick, every
       adjacent symbol updated, slopes within the tolerance
   * - Carrier word offset 45,000 and -150 ppm, the CPs of four symbols
       replaced by noise 48 dB below them, whose products round to a few
       LSB
     - The four and the symbol after them are incoherent and make no
       update. The words stay at 0xF330 and 0x100FB1BC from the tick before
       the first to the tick after the fifth
   * - The same offsets, the CPs of one symbol replaced by noise 6 dB above
       them
     - It and the symbol after it make no update, and the words stay at
       0xADC0 and 0x100F8FBA
   * - The same offsets, every carrier of eight symbols replaced by noise
       48 dB below the pilots
     - The eight and the symbol after them make no update, none has a
       winner other than 0, and the words stay at 0xA9E0 and 0x100F7F3F
   * - Carrier word offset 41,000 and +80 ppm, a P2 symbol of noise 26 dB
       below the pilots between P2 symbols, judged on differential sums
     - It and the P2 symbol after it make no update, and the words stay at
       0xD0D0 and 0x100F7971
   * - Carrier word offset 45,000 and -150 ppm, a symbol whose pilots turn by
       0.2 turn and 0.3 samples on their positions, then two symbols moved
       by one carrier
     - The first symbol moves the word from 0xC1F0 to 0x42360 and the ratio
       from 0x100F6E33 to 0x100F8C9C. The words at the tick after the first
       moved symbol equal those before it, one slip of +1 is declared, and
       the next tick raises the word by exactly 2^22
   * - The same offsets after the slip, the CPs of four symbols replaced by
       noise 52 dB below the pilots, so that nearly every product of two
       noise symbols rounds to 0
     - The four and the symbol after them make no update, and the words stay
       at 0x40BC20 and 0x100F6673
   * - Loops held again, carrier offset 90,000
     - Word and ratio unchanged

The drift part sends data symbols of guard 1/4 at 16K (13,633 carriers)
and 32K (27,265 carriers) with one CP in each stratum of 66 carriers and
random pilot signs. Their CPs turn by a carrier residual of word 20,000 and
by the drift of a sampling offset across the band, and both follow the words
loaded at each tick. Four runs of 14 symbols are made with the loops held,
at +50 and -50 ppm in each size, in which the CPs of symbols 6 and 7 are
replaced by noise 48 dB below the pilots and those of symbol 10 by noise 6
dB above them. The test judges every sum by the group test in integers, and
the unit must report the same judgement, a gate open exactly on the sums of
two signal symbols, and a turn a(P) within 8 units of the rule of 5.4 on
those sums. Six runs of 40 symbols follow with the loops released, at 16K
guard 1/4 and +50 ppm, at 32K guard 1/4 and +50 and +150 ppm, at 32K guard
1/128 and -50 and +400 ppm, and at 1K guard 1/4 and -400 ppm. Each must
bring the ratio residual within 5 percent of its start. The results are
given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Run
     - Result
   * - 16K and 32K, +50 and -50 ppm, loops held
     - In each run the gate opens on the 8 sums of two signal symbols of 13,
       and the noise symbols and the symbol after each run of them are
       gated. The slopes read -66,464 and +66,592 at 16K and -132,416 and
       +133,440 at 32K, against -67,109 and -134,218 for the drift
   * - 16K guard 1/4, +50 ppm, loops released
     - The gate opens on 39 sums of 39, and the ratio residual falls from
       13,474 to 21
   * - 32K guard 1/4, +50 and +150 ppm, loops released
     - The gate opens on 39 sums of 39, and the ratio residual falls from
       13,474 to 28 and from 40,423 to 75
   * - 32K guard 1/128, -50 and +400 ppm, loops released
     - The gate opens on 39 sums of 39, and the ratio residual falls from
       -13,474 to -91 and from 107,794 to 689
   * - 1K guard 1/4, -400 ppm, loops released
     - The gate opens on 39 sums of 39, and the ratio residual falls from
       -107,794 to -864

With the halves test of the CP sum in place of the group test, the gate
opens on none of the sums of the held runs.

The integer part sends runs of data symbols built by
``dv/window/gen_int_vectors.py``, 652 symbols in all, each run with its own
CP list, pilots at 4/3 and 16QAM data. The winner other than 0 and the slip
of every symbol, the offset of each slip and the movement of the integer
term of the NCO word are compared with the NumPy model of section 7. The
first run (1K) has a flat channel at 25 dB and 14 CPs, among them the first
and last two carriers. It slips by +1 and, after the correction, by -1, both
declared at the second moved symbol and removed at the next tick. Two
symbols still moved after each slip are muted. A slip of -2 follows with
``cfg_i.hold_loops`` set, which is declared twice and leaves the word alone,
and a pair of shifted symbols with a gap in ``sym_idx`` must not slip. The
next 41 runs (1K, 14 CPs) have a 0 dB echo at 188 samples with a new echo
phase at 35 dB, eight unmoved symbols and then a slip of +1, -1, +2 or -2 in
turn, which must be declared at the second moved symbol and removed. Two
flat 1K runs place the last one or two CPs alone in the upper band, so that
the band changes on the last beat or the one before, and slip by +1 and
-1. Two 32K runs of guard 1/4 follow, with one CP in each stratum of 66
carriers (413 CPs) and the drift of +50 ppm (flat channel, 25 dB, slip of
+1) and of -50 ppm (0 dB echo at 4,096 samples, 35 dB, slip of -1). The
generator fails if the model declares a slip on an unmoved symbol or misses
one of the slips or declares it later than the second moved symbol where
the run requires it. On the power sums that the check used before, the
same vectors gave winners on unmoved symbols under the echo and slips that
the model does not declare. With the sums formed over the whole band, the
RTL found no winner on the moved symbols of either 32K run and declared
neither slip.

The last part was also run once by hand against the RTL without the
adjacency rule, and it failed at each of the three chained symbols that are
not adjacent. With the coherence term taken out of the gate by hand, the
fade part failed at the tick after the first noise symbol and at every
later one, and with the floor of 4.2 taken out the faint fade failed at
the tick after its second noise symbol, whose sum of noise against noise
held one nonzero term in a group and read as coherent. With the floor of
7.3 tied to 0 by hand, the loop part failed 154 checks, among them every
tick of the fade on every carrier.
