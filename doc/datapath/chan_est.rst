======================================
Zabrze-OFDM Channel Estimator Datapath
======================================

1 Design
========

The channel estimator (``zb_chan_est``) takes the carrier stream from the FFT,
classifies every active carrier, stores the symbol in a four-slot cell store
and delivers the data cells of each symbol, in carrier order, together with
an estimate of the channel at that carrier. The estimate is formed in three
steps: least-squares (LS) values at the pilots, linear or recursive time
interpolation on the Dx grid, and an 8-tap programmable frequency
interpolator between grid carriers.

The unit is split into a writer side and a reader side around the cell store.
The writer classifies and quantizes carriers, writes them into the slot of
their symbol and forms the differential phase sums. The reader walks the
stored symbols strictly in order, interpolates in time at the grid carriers
with the help of the pilot store, interpolates in frequency and emits the
cells. Values from different symbols are combined only after each one has been
derotated by the common phase of its own symbol.

The modules are listed in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Function
   * - ``zb_chan_est``
     - Unit top, table write decode and ring bookkeeping
   * - ``zb_car_class``
     - Carrier classifier and pilot reference bit (common module)
   * - ``zb_ce_writer``
     - Quantization, pilot sign removal and slot writes
   * - ``zb_ce_diff_sum``
     - Differential phase sums against the previous slot
   * - ``zb_ce_cell_store``
     - Cell store RAM, access schedule, slot records and interlock
   * - ``zb_ce_reader_ctrl``
     - Reader entry order, start rule, runs and marker hand-off
   * - ``zb_recip``
     - Reciprocal of the pilot amplitude (common module)
   * - ``zb_ce_time_interp``
     - LS, derotation, pilot store and time interpolation
   * - ``zb_ce_taps``
     - Tap table and its delay-centred copy
   * - ``zb_ce_freq_interp``
     - Carrier walk and interpolation window
   * - ``zb_ce_cell_out``
     - Cell stream framing, markers and output FIFO
   * - ``zb_ce_pkg``
     - Types and geometry helpers of the unit

2 Ports
=======

The unit ports are given in the table below. Stream beat types are those of
``zb_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 25 45

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``cfg_i``
     - in
     - ``zb_cfg_t``
     - Bank fields ``boost_sp``, ``boost_p2`` and ``ti_weight`` are read
   * - ``tbl_wr_valid_i``, ``tbl_wr_i``
     - in
     - ``zb_tbl_wr_t``
     - Table write bus (tables 5 to 9 are kept, and 10 in the Large build)
   * - ``fd_valid_i``, ``fd_ready_o``, ``fd_i``
     - in/out
     - ``zb_fd_beat_t``
     - Carrier stream, one active carrier or one marker per beat, with the
       window move of its symbol (``move``)
   * - ``tag_valid_o``, ``tag_o``
     - out
     - ``zb_car_tag_t``
     - Class of each taken carrier for pilot tracking (3.3)
   * - ``diff_valid_o``, ``diff_o``
     - out
     - ``zb_diff_t``
     - Differential phase sum, one pulse per qualifying symbol
   * - ``cpe_valid_i``, ``cpe_i``
     - in
     - ``zb_cpe_t``
     - Common phase of a symbol, keyed by ``seq``
   * - ``cell_valid_o``, ``cell_ready_i``, ``cell_o``
     - out/in
     - ``zb_cell_beat_t``
     - Cell stream, one data cell or one marker per beat

3 Carrier Classification
========================

3.1 Rules
---------

Every active carrier ``k`` (0 to K-1, K from ``fft_carriers``) of a symbol is
given one class from the symbol type, the symbol index ``l`` (``sym_idx``) and
the geometry of its descriptor. The first rule that matches decides, in the
order given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Symbol
     - Class
     - Condition
   * - P2
     - ``CAR_P2``
     - k mod 3 = 0, or k = K-1
   * - P2
     - ``CAR_DATA``
     - every other carrier
   * - Data
     - ``CAR_SCAT``
     - k mod (Dx Dy) = Dx (l mod Dy)
   * - Data
     - ``CAR_EDGE``
     - k = 0 or k = K-1
   * - Data
     - ``CAR_CONT``
     - k is in the continual pilot table ``TBL_CP_POS``
   * - Data
     - ``CAR_RES``
     - k is in the reserved carrier table ``TBL_RES_POS``
   * - Data
     - ``CAR_DATA``
     - every other carrier
   * - Frame-closing
     - ``CAR_SCAT``
     - k mod Dx = 0
   * - Frame-closing
     - ``CAR_EDGE``
     - k = K-1
   * - Frame-closing
     - ``CAR_DATA``
     - every other carrier

Reserved and continual positions apply to data symbols only. ``CAR_SCAT``,
``CAR_EDGE`` and ``CAR_P2`` are called estimation pilots below. Their
amplitude A is ``boost_p2`` in P2 symbols and ``boost_sp`` otherwise, taken
from the bank ``desc.bank``. The pilot reference bit of carrier k in symbol l
is ``ref = TBL_CAR_REF[k] xor TBL_SYM_REF[l]``, and the transmitted pilot is
A (1 - 2 ref).

3.2 Table Walk
--------------

The continual and reserved tables are sorted lists. The classifier keeps one
pointer per list that advances with the carrier index, so each carrier costs
one comparison. An entry whose carrier is passed without being equal is
skipped. The list ends at the first word without its valid bit or after 1,024
(continual) and 512 (reserved) entries. The first entry of each list and bank
is captured from the table write bus, so the walk needs no RAM read at the
start of a symbol.

The classifier accepts one carrier per clock and gives the class and reference
bit one clock later. It expects the carriers of a symbol in ascending order,
starting at 0 on the beat with ``sos``, and this is asserted.

3.3 Carrier Tag
---------------

The classifier is the only one in the design, and pilot tracking takes its
continual pilots from it. For every non-marker beat taken on the carrier
stream, ``tag_valid_o`` is high in the next clock with ``tag_o``:

* ``cont`` is 1 when the symbol is a data symbol and the carrier matches an
  entry of the continual pilot walk of 3.2. This holds also where the
  carrier is classed ``CAR_SCAT`` or ``CAR_EDGE``, because the continual
  pilot sum of pilot tracking runs over the whole list.
* ``sym_ref`` is ``TBL_SYM_REF[l]`` of the symbol's bank.

The tag is not held by ``fd_ready_o``, so pilot tracking must tap the stream
with the same handshake.

4 Writer
========

4.1 Quantization
----------------

A carrier-stream component y (16 bits) is reduced to the 12-bit stored value

  q = clamp((y + 8) >>> 4, -2047, 2047)

The range is symmetric so that the code -2048 is free to mark carriers that
hold no useful value. Estimation pilots are stored with their reference sign
removed (q is negated when ``ref`` = 1). Continual pilots and reserved
carriers are stored as re = -2048, im = 0. Data carriers are stored as q.
No value is derotated before it is stored.

4.2 Cell Store Word
-------------------

The cell store holds four slots of ``KMax`` carriers, two carriers per 48-bit
word. Slot s starts at word s W, with W = ceil(KMax / 2) (13,921 in Large and
6,817 in Small). Carrier k of a slot is in word k >> 1. The word layout is
given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Field
   * - 11:0
     - re of the even carrier 2j
   * - 23:12
     - im of the even carrier 2j
   * - 35:24
     - re of the odd carrier 2j+1
   * - 47:36
     - im of the odd carrier 2j+1

The upper half of the last word is not written when K is odd.

4.3 Slot Ring
-------------

Symbols and marker beats each take the next entry of a ring of four, in the
order they arrive. Entry n uses slot n mod 4. A marker entry writes no
carrier. Each entry keeps a record of its descriptor, the ``move`` of its
first beat, its marker kind, whether all its carriers are written, and its
common phase with a valid flag.
A ``cpe_i`` event sets the phase of every symbol entry whose ``desc.seq``
equals ``cpe_i.seq``. Events that match no entry are ignored.

4.4 Differential Phase Sum
--------------------------

Symbols are chained by ``desc.seq`` in the same way as in pilot tracking.
Symbol s is chained when an earlier symbol has been written since reset and
the latest one, p, has ``p.seq`` = ``s.seq`` - 1 modulo 256. Marker entries
between them do not break the chain. A sum is sent for every chained symbol,
except a data symbol whose previous symbol is a data symbol of the same bank,
because that pair has continual pilots. The sum is taken against the slot of
p when p is fewer than four ring entries back and both symbols have the same
FFT size and carrier set. Otherwise the sum is zero. It runs over every
carrier that is an estimation pilot in both s and p (each classified by its
own descriptor), using the stored values c of s and v of p:

  re = sat32((sum(c.re v.re + c.im v.im) + 8) >>> 4)

  im = sat32((sum(c.im v.re - c.re v.im) + 8) >>> 4)

  norm = usat32((sum(max(a(t), 32)) + 8) >> 4)

  total = usat32((sum over b of a(B(b)) + 8) >> 4)

where t is the exact product term of one carrier, with the components of
the two lines above, and ``a(t) = max(|t.re|, |t.im|) + (min(|t.re|,
|t.im|) >> 1)``. The floor of 32 is the product of two stored values of
about 6 LSB, the level at which the terms of pilot tracking reach their own
floor. B(b) is the exact sum of the terms t of the carriers from 512 b to
512 b + 511, the band of the continual pilot groups of pilot tracking, and a
band without a shared pilot adds nothing. Pilot tracking judges from the
total and the norm whether the sum is coherent (Pilot Tracking, section
6.5). A sampling drift turns the terms across the band by about 0.83 t
turns for a drift of t samples per symbol, so a sum over the whole band
loses its magnitude under drift, while the carriers of one band turn
against each other by at most 512 t / N turns. The sums are accumulated
exactly and saturated once to the full 32-bit range, signed for re and im
and unsigned for the norm and the total. Shared pilots lie at least three
carriers apart, so a word of the cell store holds at most one, and one set of
products serves each word.
``diff_valid_o`` pulses once with ``diff_o.seq`` = ``s.seq`` a few clocks
after the last carrier of s is written, in symbol order and before the first
carrier of the next symbol is written.

5 Reader
========

5.1 Order and Start Rule
------------------------

The reader takes ring entries strictly in order. A marker entry is sent on
the cell stream after every cell of the entries before it and ends the
current interpolation run (5.4). A symbol entry m with index l starts when
its own carriers are all written and its phase is known, and, for a data
symbol with Dy of 2 or 4, when every entry that may give a future occurrence
is decided. Entries m+1 to m+Dy-1 are examined in order. The walk stops at
once if entry m has ``desc.last``. Entry m+j is then one of the following:

* usable data, when it is a data symbol of the same run with index l+j. It
  must be complete with a known phase. The walk stops after it if it has
  ``desc.last``.
* usable frame-closing, when it is a frame-closing symbol of the same run. It
  must be complete with a known phase, and the walk stops after it.
* a stop, when it is a marker or a symbol of another run. It need not be
  complete.

An entry that has not yet been allocated keeps the reader waiting. The
reader therefore waits for the phase of every symbol it uses.

5.2 Reciprocal of the Amplitude
-------------------------------

At the start of each symbol the reciprocal of its pilot amplitude A (unsigned
Q2.14, 3.1) is taken from the shared reciprocal ``zb_recip`` (Equalizer and
Demapper, section 4.2):

  (rm, re) = zb_recip(max(A, 8192))

so that 1/A = rm 2^-18 2^-re. Amplitudes below 8,192 are taken as 8,192, so
the valid range is 0.5 to just under 4.0 and re is 13, 14 or 15.

5.3 LS and Derotation
---------------------

The LS value of a stored pilot q (sign already removed) is

  L = sat16((q rm + 2^(re-1)) >>> re)

applied to the real and imaginary parts of q alike, which equals
16 q 16384 / A in carrier-stream units. The product q rm is exact. In this
formula re is the exponent of 5.2, not a component.

L is then derotated by the common phase phi of the symbol it was stored with,
using the rotation CORDIC with angle (65536 - phi) mod 65536. The CORDIC works
on integers and its steps are exact:

1. Quadrant fold. If bits 15 and 14 of the angle z differ, x = -16 re,
   y = -16 im and z = z + 32768 modulo 65536. Otherwise x = 16 re,
   y = 16 im. The factor 16 gives four guard bits.
2. Fourteen steps i = 0 to 13. If bit 15 of z is 0, x' = x - (y >>> i),
   y' = y + (x >>> i) and z' = z - a_i, else x' = x + (y >>> i),
   y' = y - (x >>> i) and z' = z + a_i, with z modulo 65536 and a_i from the
   list 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1.
3. Gain. re = sat16((x 19898 + 2^18) >>> 19), and im likewise from y.

The derotated value is called O for a pilot of the symbol itself and F for a
pilot of a later symbol. With an ideal channel of unit gain, O equals the
carrier-stream value of a unit-amplitude cell (the fixed scale of the FFT for
the size), and so does every estimate H derived from it.

5.4 Runs and the Pilot Store
----------------------------

The pilot store holds one entry per carrier k that is a multiple of 3, at
address k / 3, with a derotated value P (2x16 bits) and the index t of the
symbol it came from. Dx-grid carrier g (carrier k = g Dx) uses the entry at
g Dx / 3, so the entries of every Dx lie on one layout. Only the reader
writes the store. A run is a sequence of symbols read with the same frame
index, bank, FFT size, carrier set, Dx and Dy and no marker between them. A
run starts after reset, after a marker, and at a symbol that differs from the
previous one in any of these fields, with the exception below. Let r be the
index of the first symbol of the run. A P2 symbol writes every grid carrier
of its Dx, so once a P2 symbol of the run has been read the run is seeded.

A SISO data symbol with ``bank_valid`` = 1 continues the run of the symbol
read before it when that symbol is a P2 symbol with ``bank_valid`` = 0 of the
same frame index, bank, FFT size and carrier set, with no marker between
them. The run then takes the Dx and Dy of the data symbol and stays seeded.
This is the first symbol of a commit made in the parameters-needed state
(Interface Specification, section 9.2). The P2 symbols of that state carry
Dx = 3 and have written every entry, so the grid of any Dx is seeded,
including the recursive average of Dy = 16. A MISO data symbol always starts
a new run there, because the seed of 10.3 depends on the Dx of the data
symbols.

For a data symbol l the store entry of carrier g is usable when the run is
seeded, or when r + ((g - r) mod Dy) < l, which means a pilot of this run has
already been written there. Nothing else about the stored tag is assumed.

5.5 Time Interpolation
----------------------

Time interpolation yields one value T(g) per grid point. The grid spacing S
is 3 for P2 symbols and Dx otherwise, and there are G = floor((K-1)/S) + 1
grid points. Carrier g S is a pilot of the symbol itself in P2 and
frame-closing symbols always, and in a data symbol when g - l is a multiple
of Dy, when g = 0, or when g S = K-1.

P2 and frame-closing symbols use their own pilots, so T(g) = O. A P2 symbol
also writes (O, l) into the store entry k / 3 for each k = g S that is a
multiple of Dx. A frame-closing symbol writes nothing.

For a data symbol with Dy of 2 or 4, a grid point that is a pilot gives
T(g) = O and writes (O, l) into the store. At any other grid point the future
occurrence comes from entry m+j with j = (g - l) mod Dy, if that entry is
usable data, or else from a usable frame-closing entry found at or before
j (5.1). Its index is f. With the past entry (P, t) the result is given in
the table below, where D = f - t and d = l - t.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Past usable
     - Future found
     - T(g)
   * - yes
     - yes
     - P + ((F - P) w + 8192) >>> 14 saturated to 16 bits, if 1 <= d < D <= 4;
       P otherwise
   * - yes
     - no
     - P
   * - no
     - yes
     - F
   * - no
     - no
     - 0 (5.5.1)

The weight w is round-half-up of 16384 d / D, as given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - D
     - d = 1
     - d = 2
     - d = 3
   * - 2
     - 8192
     -
     -
   * - 3
     - 5461
     - 10923
     -
   * - 4
     - 4096
     - 8192
     - 12288

For Dy = 16 each grid carrier keeps a first-order recursive average with the
weight u = ``ti_weight`` (unsigned Q0.16) of the bank. At a pilot,
T(g) = P + ((O - P) u + 32768) >>> 16 saturated to 16 bits when the past is
usable, and T(g) = O otherwise, and (T(g), l) is written into the store. At
any other grid point T(g) = P when the past is usable, and 0 otherwise
(5.5.1).

All differences, products and sums are exact, re and im are treated alike,
and saturation is to the full 16-bit range.

5.5.1 Grid Points Without an Occurrence
'''''''''''''''''''''''''''''''''''''''

A grid point of a data symbol that is not a pilot of the symbol, with no
usable past and no future occurrence, is called missing, and keeps
T(g) = 0. Only the first symbols of an unseeded run can have one, for
example a data symbol left alone at the end of a frame by a commit on that
symbol or by a timer that starts there. The pilots of the symbol itself lie
Dx Dy carriers apart, which no tap set of the bank is designed for, and the
phase slope of the window advance alone turns the channel by up to about a
quarter turn per grid step, so no value taken from neighbouring pilots is a
valid estimate. Every cell of a symbol with a missing point therefore leaves
with H = 0 (H1 = H2 = 0 in MISO), which the equalizer turns into zero CSI, so
its soft bits carry no information. Nothing else of the symbol changes, and
its own pilots are written into the store as usual.

A symbol has a missing point when its run is not seeded and, with
a = l - r, some j from 1 to Dy - 1 - a has no future occurrence at offset j
(5.1). For Dy = 16 this holds whenever a < 15.

5.6 Frequency Interpolation
---------------------------

Each data cell at carrier k gets H from the eight grid values around it. With
c = floor(k / S) and p = k mod S, the window is v_i = T(clamp(c - 3 + i, 0,
G-1)) for i = 0 to 7, and

  H = sat16((sum over i of a_i v_i + 8192) >>> 14)

as a complex product and sum, where a_i is tap i of interpolation phase p' of
``TBL_FI_TAPS`` (bank ``desc.bank``, word 8 p' + i, signed Q1.14, with re
in bits 15:0 and im in bits 31:16). The phase index p' is p for data and
frame-closing symbols and 24 + p for P2 symbols, so the table holds 27
phases. A phase 0 tap set of 1.0 at i = 3 reproduces the grid values. In a
SISO symbol with a nonzero move the taps a_i are those of 5.8.

5.7 Cell Stream
---------------

Only ``CAR_DATA`` carriers leave, in ascending k, one per beat. The cell and
its channel estimate are in the same units, so that a transmitted point x of
unit mean power arrives as r = H x + n. The cell is in carrier-stream LSBs. H
is formed from the LS values of 5.3, which are already divided by the pilot
amplitude, so it is in carrier-stream LSBs per unit amplitude. With an ideal
channel of unit gain, the magnitude of H is the carrier-stream magnitude of
a unit-amplitude cell. The fields are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``re``, ``im``
     - Stored value q << 4, not derotated
   * - ``h1_re``, ``h1_im``
     - H of 5.6 (H1 of 10.2 in MISO symbols), in the common phase reference,
       or 0 in a symbol with a missing grid point (5.5.1)
   * - ``h2_re``, ``h2_im``
     - 0 (H2 of 10.2 in MISO symbols)
   * - ``phase``
     - Common phase of the cell's own symbol
   * - ``car``
     - Active carrier index k
   * - ``sos``, ``eos``
     - First and last data cell of the symbol
   * - ``mark``
     - ``MARK_NONE``
   * - ``desc``
     - Descriptor of the symbol, as received on the carrier stream
       (``cell_base`` included)

The equalizer derotates the cell by ``phase`` and divides by H. A marker
beat carries the marker kind and the descriptor of its carrier-stream beat,
with ``sos`` and ``eos`` set and every other field zero.

5.8 Delay Centring
------------------

A window move of D samples (``move``, window control document, section 7.6)
is undone by the FFT with the ramp exp(+j 2 pi k D / N), so the carriers of
the whole frame stay in the phase reference of its first window and time
interpolation can combine them. The paths then lie D samples earlier than in
the window that was placed, which holds every path of a channel within the
guard between 0 and G samples after its start, and from the first delay
profile on between G/16 and G - G/16 where the spread allows (window control
document, sections 5.3 and 7.6). The taps must pass that band of delays
(interface specification, section 7, FI_TAPS). When the reference
window was far from the paths, as before the first profile of a frame, they
can lie outside the delay band of the taps, and the grid aliases them into
it. The interpolator therefore sees the channel of the placed window. Before
frequency interpolation every grid value at carrier k is multiplied by
exp(-j 2 pi k D / N), and after it every H by exp(+j 2 pi k D / N). The
values kept in the pilot store and the cell store, and the grid values sent
to window control, are never rotated.

Both ramps are carried by the taps, because at output carrier k = c S + p
the two rotations of the value at window position i leave only the offset
o = p - (i - 3) S. With the ramp step

  u = (D << (16 - log2 N)) mod 65536   (16 bits per turn),

the tap used for phase p and position i is the tap a_i of 5.6 rotated with
the CORDIC steps 1 to 3 of 5.3 by the angle

  z = (o u) mod 65536,

where S and p are those of the phase index, 3 and p' - 24 for p' of 24 to 26
and Dx and p' otherwise. The taps are rotated as stored (Q1.14, re and im of
16 bits) and saturated to 16 bits. At the band edges, where the window is
clamped, the result is therefore that of the rotated taps and not of a ramp
on the clamped values. MISO symbols, whose phase reference window control
keeps at the earliest path, and symbols with D = 0 use the taps of 5.6
unchanged, so u is taken as 0 for them.

The rotated taps are kept in a copy of one bank, tagged with the bank, u
and Dx they were made for. Before a symbol with u not 0 starts, a copy with
another tag is made anew from the table: phases 0 to Dx - 1 and 24 to 26,
eight taps each, one tap per clock through the derotation CORDIC of time
interpolation, which is idle between symbols. A write to the tap table
invalidates the copy.

6 Scheduling and Interlock
==========================

The cell store is one single-port RAM whose cycles alternate between writing
and reading. Every write cycle serves the writer, which stores one word per
two carriers, so the writer can take one carrier per clock. Read cycles are
given, in order of priority, to the differential sum (one read of the
previous slot per word that holds a shared pilot, two for a MISO pilot after
a P2 symbol that takes the recombined value of 10.4), to time interpolation
(one read per grid point, of the own slot or of the future slot) and to the
carrier walk (one read per word of the own slot). The carrier walk sustains
one data cell per four clocks.

A symbol starts in the reader five clocks after its start rule holds, once
the reciprocal is ready. Time interpolation delivers a grid value 20 clocks
after its read is granted, and the frequency interpolator delivers a cell eight
clocks after its four tap cycles begin. A symbol that needs a new copy of
the taps (5.8) starts after about 250 further clocks, once per move and
bank. In MISO the sums of 10.2 are
rearranged as one product per grid value of the nine in the window, each
value times the sum of the two taps that use it. H1 adds these products and
H2 adds them with alternating signs, so the Large build needs a third complex
multiplier and no second filter. The last cell of a symbol is held
until the carrier walk ends, so that it can carry ``eos``. The first cell of
a symbol therefore leaves about 40 clocks after the symbol starts.

The writer allocates ring entry n only after the reader has started entry
n-4. While the reader is still on entry n-4, the writer may write word a of
that slot only when the carrier walk has already read word a. The carrier
walk is the slowest reader of the slot, because time interpolation reads only
grid words ahead of it and readers of earlier entries have finished. The
differential sum reads slot n-1, which is not written again before entry n+3.

7 Memories
==========

Every memory sits behind the RAM wrappers, and none is read before it has
been written in the current run or table load. The memories are listed in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 28 12 30 15 15

   * - Memory
     - Wrapper
     - Organisation
     - Large
     - Small
   * - Cell store
     - ``zb_ram_sp``
     - 4 slots, 48-bit words
     - 2.67 Mbit
     - 1.31 Mbit
   * - Pilot store
     - ``zb_ram_2p``
     - one 44-bit word per carrier k = 3 m
     - 408 Kbit
     - 200 Kbit
   * - Carrier reference bits
     - ``zb_ram_2p``
     - 2 banks, 32-bit words
     - 64 Kbit
     - 32 Kbit
   * - Symbol reference bits
     - ``zb_ram_2p``
     - 2 banks x 128 words x 32 bits
     - 8 Kbit
     - 8 Kbit
   * - Continual pilot positions
     - ``zb_ram_2p``
     - 2 banks x 1,024 x 16 bits
     - 32 Kbit
     - 32 Kbit
   * - Reserved carrier positions
     - ``zb_ram_2p``
     - 2 banks x 512 x 16 bits
     - 16 Kbit
     - 16 Kbit
   * - Interpolation taps
     - ``zb_ram_2p``
     - even and odd taps, 2 x 256 x 32 bits
     - 16 Kbit
     - 16 Kbit
   * - Centred tap copy
     - ``zb_ram_2p``
     - 256 x 64 bits, an even and an odd tap per word, half used
     - 8 Kbit
     - 8 Kbit

``TBL_MISO_REF`` has no memory. The Large build keeps its edge bits of 10.1
in 20 flops, which a reset leaves as written, like the first list entries.

8 Reset
=======

``fd_ready_o`` is low while ``rst_ni`` is low and in the first clock after it
rises, so a beat offered then waits. ``cell_valid_o`` and ``diff_valid_o`` are
low in reset. A reset empties the ring, the input and output FIFOs and every
interpolation run, so the next symbol read starts a new run. The tables
(including the first entry of each position list) keep their contents, and
no RAM content is relied on, because a store entry is used only when the
run rules of 5.4 say it was written.

9 Special Cases
===============

Frames end at a symbol with ``desc.last`` or at a marker, and in both cases no
future occurrence is taken past that point. Without a frame-closing symbol
the last Dy-1 data symbols of a frame keep the latest past occurrence. A
symbol of a new frame, a bank change or a geometry change starts a new run,
and an unseeded run uses a past value only where its own pilots have already
been written. The first data symbol of a commit in the parameters-needed
state is the exception of 5.4. A symbol with a grid point that has neither
occurrence leaves its cells without a channel (5.5.1). The reader of a data symbol with Dy of 2 or 4
waits until the later symbols of 5.1 arrive, so the last symbol of a stream
must carry ``desc.last`` or be followed by a marker.

The first symbol after the unit has been idle shares the read cycles with a
writer that may run at one carrier per clock and read the previous slot for
the differential sum, so it can take up to about 6.3 clocks per data cell.
Once the ring is full the writer is held by the interlock to the pace of the
reader and the rate is one data cell per four clocks.

10 MISO
=======

10.1 Second-Group Pilot Signs
-----------------------------

In a MISO symbol (``desc.miso`` = 1) the second transmitter group sends
every pilot with its reference sign of 3.1 multiplied by (-1)^b, where the
sign bit b of carrier k depends on the class of the carrier in that symbol,
as given in the table below. The first group sends the pilots of 3.1
unchanged.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Sign bit b
   * - ``CAR_P2``
     - floor(k / 3) mod 2
   * - ``CAR_SCAT``
     - floor(k / Dx) mod 2, in data and frame-closing symbols
   * - ``CAR_EDGE``, ``CAR_CONT``
     - Bit k of ``TBL_MISO_REF`` of bank ``desc.bank`` (bit k mod 32 of word
       k / 32)

The two rules differ for Dx of 6 or more. At carrier 6m, for example, the P2
bit is 0 and the scattered bit is m mod 2.

Every Dx-grid carrier must keep one sign in all data symbols, because time
interpolation combines its pilots across symbols. The table must therefore
hold bit 0 = 0 and bit K-1 = ((K-1) / Dx) mod 2 for the carrier set and Dx
of the bank, and bit k = (k / Dx) mod 2 for a continual pilot at a multiple
of Dx. The unit reads only the bits of carriers 0 and K-1, which it captures
from the table write bus for every carrier set and both banks. Continual
pilots keep their sign from symbol to symbol, so the continual pilot sums of
pilot tracking need no other bit.

With these rules every grid value of a MISO symbol is, before noise,

  T(g) = H1(g S) + (-1)^g H2(g S)

for P2 (S = 3), data and frame-closing symbols (S = Dx) alike, and the sign
removal of 4.1, the LS of 5.3 and time interpolation of 5.5 stay as in SISO.

10.2 Separation in Frequency Interpolation
------------------------------------------

In a MISO symbol frequency interpolation first forms, for h = 0 to G-2, the
sum and the signed difference of neighbouring grid values

  X(h) = T(h) + T(h+1)

  Y(h) = (-1)^h (T(h) - T(h+1))

as exact 17-bit values, re and im alike. X(h) is twice H1 and Y(h) twice H2,
both at carrier (h + 1/2) S. The window of 5.6 is then taken on this
half-step grid, with the same c and p,

  w_i = X(clamp(c - 4 + i, 0, G-2)),  y_i = Y(clamp(c - 4 + i, 0, G-2))

for i = 0 to 7, so that carrier k lies between w_3 and w_4 at p / S + 1/2 of
a grid step past w_3. Both are filtered with the taps a_i of 5.6 (same phase
index p'), and the extra factor two is removed in the final shift:

  H1 = sat16((sum over i of a_i w_i + 2^14) >>> 15)

  H2 = sat16((sum over i of a_i y_i + 2^14) >>> 15)

Products and sums are exact. The tap table of a MISO bank must be designed
for the half-step window. A phase 0 tap set with a_3 = a_4 = 8192 gives
H1 = (T(c-1) + 2 T(c) + T(c+1)) / 4, rounded as above.

10.3 Seed from P2
-----------------

A MISO P2 symbol writes the pilot store entry m for each P2 grid point m
whose carrier k = 3 m is a multiple of Dx (grid carrier j = k / Dx), as in
5.5, but with the value that carrier has in a data symbol. H1 and H2 are separated on the P2
grid with the three-point sums (O(m-1) + 2 O(m) + O(m+1)) / 4 and
(-1)^m (2 O(m) - O(m-1) - O(m+1)) / 4, and recombined with the data-symbol
sign (-1)^j of the grid carrier. When (-1)^m equals (-1)^j the recombination
is O(m) itself. Otherwise it reduces to the mean of the two neighbouring P2
pilots, which is what the unit computes:

  value = (O(m-1) + O(m+1) + 1) >>> 1

for re and im alike, exact before the shift, so no saturation is needed. At
the last grid point m = G-1 the missing O(G) is replaced by O(G-2), which
gives value = O(G-2). The point m = 0 always has equal signs. The tag of the
entry is the index l of the P2 symbol. For Dx = 3 the signs always agree,
and for Dx of 6 or more they disagree exactly at odd j. The data symbols and
the Dy = 16 average then use the store as in 5.5.

10.4 Differential Phase Sum
---------------------------

When symbol s is a MISO symbol, the sum of 4.4 runs over the same carriers,
those that are estimation pilots in both s and p, each classified with its
own descriptor. The two symbols see the same channel at a shared pilot only
where its sign bit b of 10.1 is the same in both. Where the bits differ, the
value of the P2 symbol of the pair at that carrier is replaced by its
recombined value, as given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Previous p, symbol s
     - Shared pilot with different sign bits
   * - P2, P2
     - Never occurs
   * - P2, data or frame-closing
     - v is replaced by the recombined value v' of p
   * - Data or frame-closing, P2
     - c is replaced by the recombined value c' of s
   * - Data, frame-closing
     - Never occurs, because both follow the scattered rule and the edge
       bits of 10.1
   * - Any other pair (a bank or frame change without P2)
     - Left out of the sum

The recombined value is the P2 reference of 10.3, formed from the stored
values of the P2 symbol of the pair. At a shared carrier k with different
bits, the P2 grid point m = k / 3 has the sign (-1)^m and the other symbol
the opposite one, so the separation and recombination of 10.3 reduce to the
mean of the two neighbouring P2 pilots. After a P2 symbol

  v'.re = (v(k-3).re + v(k+3).re + 1) >>> 1

and v'.im likewise, and before a P2 symbol c' is formed in the same way from
c(k-3) and c(k+3). The sum is exact before the shift, so no saturation is
needed. At k = K-1 the missing value at K+2 is replaced by the one at K-4,
which gives v' = v(K-4) (c' = c(K-4)). Carrier 0 always has equal bits. The
product term of the carrier then uses v' (or c') in the formula of 4.4, and
it is accumulated with the other terms before the single rounding.

For Dx of 6 or more every Dx-grid carrier of a P2 symbol has b = 0, while the
data and frame-closing bit is j mod 2 for grid carrier j. The carriers at odd
j therefore take the recombined value, and those at even j and carrier 0 do
not. The edge pilot at K-1 takes it when (K-1) / Dx is odd (1K with Dx 12,
2K with Dx 24). For Dx = 3 the bits always agree. With Dx of 6 or more,
Dy = 2 and an odd number of P2 symbols, the first data symbol has all its
scattered pilots at odd j, so every one of them takes v' and only the edge
pilots can keep v. The same holds for a P2 symbol that follows a data
symbol with its pilots at odd j, where every scattered pilot takes c'.

After a P2 symbol each carrier that takes v' costs two reads of the previous
slot instead of one, and the writer holds its next word write until both
are granted. Before a P2 symbol the writer keeps c(k-3) and forms c' when
the P2 pilot at k+3 passes, and reads the previous slot at k when the word
that holds k+3 is written. That word holds no other shared pilot, because
K-1 and every Dx-grid carrier are multiples of 6 for Dx of 6 or more.

10.5 Cell Stream and Build
--------------------------

In a MISO symbol ``h1_re`` and ``h1_im`` carry H1 and ``h2_re`` and
``h2_im`` carry H2 of 10.2, for P2, data and frame-closing cells alike,
except in a data symbol with a missing grid point (5.5.1). Every
other field is as in 5.7. In SISO symbols the unit is unchanged and H2 is 0.
The Small build has no MISO logic, treats every symbol as SISO and always
gives H2 = 0. The frame controller rejects a MISO bank in that build.

11 Unit Test
============

The unit testbench drives carrier-stream symbols through a known two-path
channel that turns slowly from symbol to symbol, with a random common phase
per symbol. Common phase events are sent after each symbol has passed, and
after its differential sum for symbols that need one. The carrier stream is
offered with random gaps and the cell stream is taken with random
backpressure. Every cell (carrier, stored value, H1, H2, phase, sos, eos,
the whole descriptor and markers) and every differential sum is compared bit
for bit with a reference written from this document, and every data cell
must leave once, in order. Each symbol carries its own nonzero
``cell_base``. Every carrier tag (3.3) is compared with one made by the
testbench from the tables it loads. In the MISO cases the second group sees
its own two-path channel, its pilots carry the signs of 10.1, its data cells
are independent of the first group's, and the bits of ``TBL_MISO_REF`` that
10.1 leaves free are random. The MISO tap tables are linear on the half-step
window of 10.2. The cases are listed in the table below, with their results
at the time of writing.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Case
     - Content
     - Result
   * - ``dy4_1k``
     - 1K, Dx 3, Dy 4, 4 P2 and 12 data symbols
     - 11,302 cells, 4 sums, pass
   * - ``dy2_fc_1k``
     - 1K, Dx 6, Dy 2, 16 P2, 8 data and a frame-closing symbol
     - 15,830 cells, 17 sums, pass
   * - ``dy16_marker_1k``
     - 1K, Dx 12, Dy 16, a frame cut by ``MARK_EOF``, then a frame on bank 1
       with Dx 3, Dy 4
     - 16,609 cells, 5 sums, pass
   * - ``unseeded_1k``
     - ``MARK_DROP``, then data symbols without P2 (Dx 3, Dy 4, bank 1),
       then a frame of Dy 16 data symbols on bank 0
     - 23,024 cells, 1 sum, pass
   * - ``dy2_2k``
     - 2K, Dx 6, Dy 2, 8 P2 and 4 data symbols
     - 15,120 cells, 8 sums, pass
   * - ``dy4_4k_fc``
     - 4K, Dx 12, Dy 4, 4 P2, 5 data and a frame-closing symbol
     - 28,310 cells, 5 sums, pass
   * - ``dy4_8k``
     - 8K, Dx 6, Dy 4, 2 P2, 6 data and a frame-closing symbol
     - 52,574 cells, 3 sums, pass
   * - ``dy4_16k_ext``
     - 16K extended, Dx 24, Dy 4, 1 P2, 5 data and a frame-closing symbol
     - 89,074 cells, 2 sums, pass
   * - ``dy2_32k_ext``
     - 32K extended, Dx 24, Dy 2, 1 P2 and 4 data symbols
     - 123,726 cells, 1 sum, pass
   * - ``amplitude_1k``
     - 1K, pilot amplitudes at both ends of the reciprocal range and below
       its floor, two frames on two banks
     - 14,492 cells, 8 sums, pass
   * - ``miso_dx3_1k``
     - 1K MISO, Dx 3, Dy 4, 4 P2, 10 data and a frame-closing symbol
     - 10,377 cells, 5 sums, pass
   * - ``miso_dx6_1k``
     - 1K MISO, Dx 6, Dy 2, two frames of 3 P2 symbols, so that every
       scattered pilot of the first data symbol's sum takes the recombined
       P2 value (10.4)
     - 14,688 cells, 8 sums, pass
   * - ``miso_dx12_2k``
     - 2K MISO, Dx 12, Dy 4, 2 P2, 9 data and a frame-closing symbol
     - 18,316 cells, 3 sums, pass
   * - ``miso_dy16_1k``
     - 1K MISO, Dx 6, Dy 16, 2 P2, 18 data and a frame-closing symbol
     - 16,469 cells, 3 sums, pass
   * - ``miso_dx6_p2_1k``
     - 1K MISO, Dx 6, Dy 2, a frame of 1 P2 and 5 data symbols, then a frame
       of 1 P2, 4 data and a frame-closing symbol
     - 8,625 cells, 4 sums, pass
   * - ``miso_dx12_p2_1k``
     - 1K MISO, Dx 12, Dy 2, three frames of 1 P2 symbol (3 data symbols,
       then only a frame-closing symbol, then 2 data and a frame-closing
       symbol), so that the last carrier also takes the recombined value
     - 7,205 cells, 6 sums, pass
   * - ``commit_1k``
     - 1K, three frames that start with P2 symbols of the parameters-needed
       state (Dx 3, Dy 2, ``bank_valid`` = 0) and continue with committed
       symbols: Dx 6 with Dy 16, Dx 6 with Dy 4, and MISO Dx 6 with Dy 2
     - 24,417 cells, 11 sums, pass
   * - ``miso_siso_1k``
     - 1K MISO frame (Dx 12, Dy 4) on bank 0, then a SISO frame (Dx 3, Dy 4)
       on bank 1
     - 12,449 cells, 6 sums, pass
   * - ``centre_1k``
     - 1K guard 1/4, Dx 3, Dy 4, paths at -100 and 30 samples from the phase
       reference, moves of 180 and then 150 samples in mid-frame, then a
       MISO frame (Dx 6, Dy 2) with a move of 37
     - 19,053 cells, 8 sums, pass
   * - ``centre_2k_dx6``
     - 2K guard 1/8, Dx 6, Dy 2, paths at 250 and 380, moves of -120 from
       the first P2 and -180 from data symbol 5
     - 17,269 cells, 3 sums, pass
   * - ``centre_4k_dx12``
     - 4K guard 1/16, Dx 12, Dy 4, equal paths at -230.4 and 0, a move of
       243 from data symbol 6
     - 33,430 cells, 3 sums, pass
   * - ``lone_1k``
     - Symbols with missing grid points (5.5.1), whose cells leave with
       H = 0: a MISO commit on the last data symbol of a frame (Dx 6, Dy 2),
       a SISO Dy 2 and a SISO Dy 4 data symbol alone after markers, then a
       whole frame
     - 8,255 cells, 7 sums, pass
   * - ``drift_32k``
     - 32K, Dx 3, Dy 4, two frames of 2 P2, 2 data and a frame-closing
       symbol under a sampling offset of 50 ppm at guard 1/4, with the first
       data symbol of the second frame replaced by noise
     - 205,504 cells, 7 sums, pass

Further runs take ``dy4_1k`` and ``dy4_8k`` with the source and sink always
ready, where every symbol after the first must take no more than 4.00 clocks
per data cell (measured 4.00), ``dy2_fc_1k`` with the sink ready 15% of the
time, and ``dy4_1k`` and ``dy16_marker_1k`` with a reset in mid-traffic
followed by the whole case again without reloading the tables. A further run
of ``dy4_1k`` resets the unit after the tables are loaded and before the first
cell leaves, so every continual pilot and reserved carrier must still be
recognized from the tables written before the reset. ``miso_dx12_2k`` runs
with the source and sink always ready (measured 3.99 clocks per data cell)
and ``miso_dx6_1k`` with a reset in mid-traffic. ``miso_dx6_p2_1k`` runs
with the source and sink always ready, so that the writer meets the two
reads of every recombined pilot at one carrier per clock. The cases ``dy4_1k``,
``dy4_8k``, ``dy16_marker_1k``, ``centre_2k_dx6`` and ``centre_4k_dx12`` also
pass in the Small build, which is not part of the make target. Table writes during traffic are not covered by the
unit test, and the MISO expected values come from a MISO layer in the case
writer on top of the SISO model. In the ``centre`` cases the banks load taps
designed for the delay band of the guard, and the case writer also compares
H of the moved SISO symbols with the channel. It fails unless the error power
of the centred estimate is 25 dB below the channel power and 10 dB below that
of the same symbols estimated without the ramp (measured -30.9, -34.1 and -26.1 dB against
1.5, -1.2 and 0.1 dB). In ``drift_32k`` the case writer also judges every
sum by the test of Pilot Tracking, section 6.5, and fails unless the sums of
two signal symbols pass it and the sum with the noise symbol does not. The
totals of the six signal sums read 0.998 to 0.999 of their norms and the
sum with noise 0.146, against 0.15 to 0.18 and 0.02 for the magnitude of
the sum over the whole band.
