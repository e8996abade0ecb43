===========================
Equalizer and Demapper
===========================

1 Design
========

The equalizer and demapper (``zb_eq_demap``) takes one data cell per beat
from the channel estimator, removes the symbol's common phase, equalizes the
cell with its channel estimate and turns it into max-log soft bits weighted
by channel state. In MISO symbols of the Large build the cells are
combined in pairs by modified Alamouti before the same scaling and
demapping (section 10). Every cell leaves as one or more beats on the output
stream, in the order the cells arrived. A per-frame segment table gives each
cell its constellation and whether it leaves as soft bits or as an equalized
cell. The unit also measures the error power of every symbol, which feeds the
noise variance of the next symbol and the per-symbol MER of the frame
controller.

The unit is an equalizer pipeline, a cell FIFO, a demapper pipeline and an
output FIFO. Neither pipeline stalls, and the equalizer pipeline takes one
cell every four clocks (section 8). A cell is accepted only when a slot is
reserved for it in the cell FIFO, and the demapper issues a beat only when a
slot is reserved for it in the output FIFO, so backpressure from ``m_axis``
reaches the cell stream without any stage holding data.

The submodules are listed below in data order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``zb_eq_seg_walk``
     - Frame cell index, segment walk, constellation and output form per cell
   * - ``zb_eq_derot``
     - Removal of the symbol's common phase
   * - ``zb_eq_mmse``
     - MMSE point, unbiased point, CSI, hard decision, Alamouti combining of
       MISO pairs
   * - ``zb_eq_err_power``
     - Error and signal power per symbol, noise variance for the next symbol
   * - ``zb_eq_qdelay``
     - Cyclic Q-delay realignment of rotated cells within each FEC block
   * - ``zb_eq_rot_search``
     - 16-candidate max-log search for rotated cells, with its output FIFO
   * - ``zb_eq_demapper``
     - One bit pair per clock, max-log LLRs for unrotated cells
   * - ``zb_eq_reserve_fifo``
     - Cell FIFO and output FIFO, with slots reserved ahead of the push
   * - ``zb_recip``
     - Reciprocal from a seed table and one Newton step, one instance for the
       MMSE stage and the noise update

2 Ports
=======

The ports are listed in the table below. The cell stream and the output
stream are valid/ready interfaces. The output stream is the unit side of
``m_axis``, which the top passes through its output register stage.

.. list-table::
   :header-rows: 1
   :widths: 20 8 22 50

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
     - Fields used: ``hold_noise``, ``noise_var``, ``cell_form``,
       ``l1pre_cells``, ``bank[b].n_seg``, ``bank[b].seg``
   * - ``cell_valid_i``, ``cell_ready_o``, ``cell_i``
     - in, out, in
     - ``zb_cell_beat_t``
     - Cell stream, one data cell or one marker per beat
   * - ``out_valid_o``, ``out_ready_i``
     - out, in
     - logic
     - Output stream handshake
   * - ``out_data_o``
     - out
     - ``zb_out_data_t``
     - Bit-pair LLRs or one equalized cell (section 7)
   * - ``out_user_o``
     - out
     - ``zb_out_user_t``
     - Cell tags (section 7)
   * - ``out_last_o``
     - out
     - logic
     - Last beat of a symbol
   * - ``err_valid_o``, ``err_o``
     - out
     - ``zb_err_t``
     - Error power of one symbol, one-cycle strobe (section 5)

``cell_ready_o`` and ``out_valid_o`` are low while ``rst_ni`` is low. The
``h2`` fields of the cell beat are used only for MISO symbols in the Large
build.

3 Constellations
================

3.1 Gray Mapping
----------------

A cell of a square QAM carries ``2k`` bits ``b0 .. b(2k-1)`` in the order
in which they leave the unit. The even bits ``b0, b2, ..`` select the I
level and the odd bits ``b1, b3, ..`` select the Q level. Within one
dimension the ``k`` bits ``c0 .. c(k-1)`` (``c(j)`` is ``b(2j)`` for I and
``b(2j+1)`` for Q) select an odd integer level ``a`` from ``-(2^k - 1)`` to
``2^k - 1``. The mapping is defined by the fold sequence of a level::

   g0   = a
   g(j) = |g(j-1)| - 2^(k-j)        for j = 1 .. k-1
   c(j) = 0 when g(j) > 0, 1 when g(j) < 0

For every level ``|g(k-1)| = 1``, so the level follows from its bits by
running the folds backwards: start with ``m = 1``, for ``j = k-1`` down to
``1`` set ``m = (1 - 2 c(j)) m + 2^(k-j)``, and finish with
``a = (1 - 2 c0) m``.

The table below gives the resulting levels for one dimension of 16QAM and
64QAM, with the bits written ``c0 c1 ..``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 10 10

   * - Levels
     - -7
     - -5
     - -3
     - -1
     - +1
     - +3
     - +5
     - +7
   * - 16QAM
     -
     -
     - 10
     - 11
     - 01
     - 00
     -
     -
   * - 64QAM
     - 100
     - 101
     - 111
     - 110
     - 010
     - 011
     - 001
     - 000

BPSK uses one bit ``b0`` on I only, with level ``a = 1 - 2 b0`` and a Q level
of zero.

3.2 Normalization
-----------------

A transmitted cell is ``x = (aI + j aQ) / sqrt(E)``, which gives unit mean
power. The constants that the datapath uses for each constellation are
listed in the table below. ``sqrt(E)`` is held as an unsigned value with 12
fractional bits, ``1/E`` with 20 fractional bits and the level step
``1/sqrt(E)`` with 16 fractional bits, each rounded to nearest.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 10 14 14 14 16

   * - Constellation
     - k
     - Beats
     - E
     - sqrt(E) x 2^12
     - 2^20 / E
     - 2^16 / sqrt(E)
     - ``zb_const_e``
   * - BPSK
     - 1 (I)
     - 1
     - 1
     - 4096
     - 1048576
     - 65536
     - ``CONST_BPSK``
   * - QPSK
     - 1
     - 1
     - 2
     - 5793
     - 524288
     - 46341
     - ``CONST_QPSK``
   * - 16QAM
     - 2
     - 2
     - 10
     - 12953
     - 104858
     - 20724
     - ``CONST_16QAM``
   * - 64QAM
     - 3
     - 3
     - 42
     - 26545
     - 24966
     - 10112
     - ``CONST_64QAM``
   * - 256QAM
     - 4
     - 4
     - 170
     - 53405
     - 6168
     - 5026
     - ``CONST_256QAM``

3.3 Rotated Constellations
--------------------------

A rotated point is the Gray point of section 3.1 rotated by the angle of its
constellation, ``x = (aI + j aQ) exp(j theta) / sqrt(E)``. The angles are the
team's own values and are listed in the table below together with the
constants that the datapath holds. ``C``, ``S``, ``Sec`` and ``T`` are
``cos theta``, ``sin theta``, ``1/cos theta`` and ``tan theta``, each with 16
fractional bits and rounded to nearest.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - Constellation
     - theta (degrees)
     - C
     - S
     - Sec
     - T
   * - QPSK
     - 29.0
     - 57319
     - 31772
     - 74931
     - 36327
   * - 16QAM
     - 16.8
     - 62739
     - 18942
     - 68458
     - 19786
   * - 64QAM
     - 8.6
     - 64799
     - 9800
     - 66281
     - 9911
   * - 256QAM
     - 3.6
     - 65407
     - 4115
     - 65666
     - 4123

The transmitter delays the Q part cyclically by one cell within each FEC
block, so the I part of cell ``i`` of a block and the Q part of cell ``i+1``
belong to the same point, and the last cell of the block pairs with the Q
part of the first. BPSK is never rotated.

3.4 Bit Pairs on the Output
---------------------------

A cell leaves as ``k`` beats, one per bit pair. Beat ``p`` (``p = 0 .. k-1``,
given in ``tuser.pair``) carries ``b(2p)`` in ``llr_i`` and ``b(2p+1)`` in
``llr_q``, so the first beat of a cell holds the two sign bits. A 256QAM cell
gives four beats and a QPSK cell one. A BPSK cell gives one beat with
``llr_q`` at zero.

4 Arithmetic
============

Rounding is half up (add ``2^(s-1)``, then shift right arithmetically by
``s``) and saturation is to the full two's complement range of the stated
width, unless a step says otherwise.

4.1 Derotation
--------------

The cell ``r`` (2x16 bits) is rotated by ``-phase``, where ``phase`` is
``cell_i.phase`` in units of ``2^-16`` turn. The rotation is exact in its
quarter turns and uses two 128-entry tables for the rest:

1. The top two phase bits remove whole quarter turns exactly. One quarter
   turn maps ``(re, im)`` to ``(im, -re)``.
2. ``C1 = Tc[phase[13:7]]``, ``S1 = Ts[phase[13:7]]``,
   ``C2 = Fc[phase[6:0]]``, ``S2 = Fs[phase[6:0]]``, with
   ``Tc[i] = round(2^19 cos(2 pi i / 512))``, ``Ts[i] = round(2^19 sin(2 pi i / 512))``,
   ``Fc[i] = round(2^19 cos(2 pi i / 65536))`` and
   ``Fs[i] = round(2^19 sin(2 pi i / 65536))``.
3. ``c = round((C1 C2 - S1 S2) / 2^19)`` and
   ``s = round((S1 C2 + C1 S2) / 2^19)``.
4. ``r' = round((re c + im s) / 2^15) + j round((im c - re s) / 2^15)``.

``r'`` has 21 bits per component with 4 fractional bits and never
saturates. The channel estimate ``H`` is used as received, because the
channel estimator derotates the pilots by their own symbol phase.

The channel estimate must have the scale of the cell: a transmitted point
``x`` of section 3.2 arrives as ``r = H x + n`` with ``r`` and ``H`` in the
same units (cell LSBs per unit amplitude). The noise variance ``s2`` is
``E|n|^2`` in cell LSBs squared.

4.2 Reciprocal
--------------

``zb_recip`` takes an unsigned 32-bit ``v`` and returns an 18-bit mantissa
``rm`` and a 5-bit exponent ``re`` with ``1/v = rm 2^-18 2^-re``. An input of
zero is treated as one. The steps are:

1. ``re = 31 - lzc(v)`` and ``vn = v << lzc(v)``, so that ``vn[31]`` is set.
2. The seed ``s = T[vn[30:23]]`` comes from a 256-entry table with
   ``T[i] = round(2^21 / (513 + 2i))``, the reciprocal of the centre of the
   interval with 12 fractional bits.
3. ``m = vn[31:12]`` (1.19), ``t = m s`` (1.31, exact),
   ``d = 2^32 - t`` (exact) and ``q = s d`` (1.43, exact).
4. ``rm = round(q / 2^25)``, clamped to ``2^18 - 1``.

The relative error of ``rm 2^-18 2^-re`` is below ``2^-17``. The latency is 4
clocks and one value is accepted every clock.

4.3 MMSE and Unbiased Points
----------------------------

The equalizer forms ``P = conj(H) r'`` exactly (38-bit components, 4
fractional bits) and ``A = |H|^2`` exactly (unsigned 32 bits), with ``H``
taken from the ``h1`` fields. A cell of a MISO pair takes ``P`` and ``A``
from section 10.2 instead, and everything below is the same for it. Two
reciprocals are taken per cell, ``1/(A + s2) = rmD 2^-18 2^-reD`` (the sum
saturated to 32 bits) and ``1/A = rmA 2^-18 2^-reA``.

The MMSE point ``y = P / (A + s2)`` is ``round(P rmD / 2^(reD + 10))``,
saturated to 16 bits, with 12 fractional bits (1.0 is 4096). It is the cell
sent in equalized-cell form and the point measured by the error power.

A cell marked ``csi_default`` (section 5) takes its reciprocal from ``A``
alone, so its point is the zero-forcing point ``P / A``. The register value
of ``s2`` does not follow the signal level, and at a low input level it would
shrink the point by several percent. The CSI of such a cell is still formed
from ``s2`` as in section 4.4. Cells taken once a measured ``s2`` exists, or
while ``cfg.hold_noise`` is set, use ``A + s2``.

The demapper works on the unbiased point ``z = P / A`` rather than ``y``,
because the max-log metric with CSI weighting assumes that the received
point is centred on the transmitted one, and the MMSE point is shrunk by
``A/(A + s2)``. The unbiased point is put directly on the level grid of
section 3.1 as ``u = z sqrt(E)``:

1. ``K = round(rmA sqrt(E) / 2^14)``, unsigned 20 bits, using the sqrt(E)
   constant of section 3.2.
2. ``u = round(P K / 2^(reA + 6))``, saturated to 22 bits with 14
   fractional bits (range +-128).

The hard decision in each dimension is the nearest odd integer to ``u``,
``a = 2 floor(u/2) + 1``, clamped to ``+-(2^k - 1)``. The Q decision of BPSK
is zero.

4.4 CSI
-------

The noise reciprocal ``1/s2 = nm 2^-18 2^-ne`` is taken once per symbol
(section 5). The channel state ``CSI = A/s2`` is held as
``round(A nm / 2^(ne + 8))``, unsigned, 26 bits with 10 fractional bits,
saturated. ``tuser.csi`` carries ``round(CSI / 2^6)``, unsigned 16 bits with
4 fractional bits (1.0 is 16), saturated at 65535.

4.5 Max-Log LLRs
----------------

The LLR of a bit is ``L = ln(P(b = 0) / P(b = 1))`` under the max-log
approximation, so a positive LLR means that bit 0 is more likely. For square
Gray QAM the metric splits into one PAM metric per dimension, and each bit
has the closed form below, which equals the exhaustive max-log search over
the constellation::

   L(c(j)) = sign(g(j)) (CSI / E) ((|g(j)| + 1)^2 - e^2)
   e = | |g(k-1)| - 1 |

where ``g(j)`` are the folds of section 3.1 applied to ``u`` instead of a
level. ``|g(j)|`` is the distance from ``u`` to the nearest decision boundary
of bit ``j``, so ``|g(j)| + 1`` is the distance to the nearest level with the
other bit value, and ``e`` is the distance to the nearest level.

The fixed-point steps are:

1. ``w = round(CSI_int (2^20/E) / 2^16)``, unsigned 30 bits with 14
   fractional bits, saturated.
2. The folds are exact on the 22-bit ``u``.
   ``D = round(((|g(j)| + 1)^2 - e^2) / 2^18)`` is taken on the 14-bit
   fractions, giving an unsigned 25-bit value with 10 fractional bits.
3. ``|L| = round(w D / 2^20)``, saturated to 32767. A magnitude that
   rounds to zero while ``w D`` is at least ``2^18`` (1/64 nat) is set to 1.
   ``|L|`` is then given the sign of ``g(j)`` (``g(j) = 0`` counts as
   positive).

The raised magnitude in step 3 keeps the sign of every LLR from 1/64 nat
up. Rounding alone leaves an LLR just below 1/32 nat at zero, which counts
as a sign error against a reference just above 1/32 nat, and at 22 dB SNR
this happened on about one 256QAM cell in a thousand, through the rounding
of the reference input alone. The raised value adds at most 3/64 nat to the
magnitude error.

The LLR is therefore a 16-bit signed value in units of ``1/16`` nat, in the
symmetric range ``+-32767``, and ``L(-u) = -L(u)``.

4.6 Rotated Pairs
-----------------

The Q-delay stage takes the cells of a block in order and forms one pair
per cell. The pair of cell ``i`` holds ``uI = u_re`` and ``wI = w`` of cell
``i`` with ``uQ = u_im`` and ``wQ = w`` of cell ``i+1``, and the pair of the
last cell takes the Q part of the first cell. It keeps the tags, ``y`` and
``eos`` of cell ``i``. The stage holds the pending cell and the Q part, ``w``
and CSI of the first cell of the open block.

A block is cut when the cell that follows its pending cell opens a new
block, is not rotated, or is a marker. The pending cell then leaves with
``uQ = 0``, ``wQ = 0`` and a Q-part CSI of zero, and every beat of it has
``tuser.erased`` set. Cells of the block before the pending one have
already left with their partners.

``tuser.csi`` of a rotated cell is the smaller of the two ``tuser.csi``
values of section 4.4 (zero for a cut cell).

4.7 Reduced Search
------------------

The search takes one pair and evaluates 16 candidates ``(aI, aQ)``. For
QPSK and 16QAM the candidates are every point of the constellation, so the
search is exhaustive (each QPSK point is evaluated four times). For 64QAM and
256QAM the candidates come from the component with the larger weight, which
is I when ``wI >= wQ`` and Q otherwise. Every level ``o`` of the other axis
is taken, and the level of the dominant axis is estimated from the dominant
component alone, so the set stays valid when the other component is erased
or in a deep fade:

1. ``b = round(uD Sec / 2^16)`` with ``uD`` the dominant component, 24 bits
   with 14 fractional bits.
2. ``t = b + round(o T / 4)`` when I dominates and ``t = b - round(o T / 4)``
   when Q dominates, so ``t`` estimates the dominant level given ``o``.
3. For 256QAM the dominant level is ``2 floor(t/2) + 1`` clamped to
   ``+-15``, which gives 16 candidates.
4. For 64QAM the two nearest levels are taken. The lower one is
   ``2 floor((t - 1)/2) + 1`` clamped to ``-7 .. 5`` and the other is two
   above it, which gives 8 x 2 candidates.

Each candidate is evaluated as follows:

1. ``xI = round((C aI - S aQ) / 4)`` and ``xQ = round((S aI + C aQ) / 4)``,
   with 14 fractional bits.
2. ``dI = uI - xI`` and ``dQ = uQ - xQ``, 23 bits with 14 fractional bits.
3. ``DI = round(dI^2 / 2^18)`` and ``DQ = round(dQ^2 / 2^18)``, unsigned 25
   bits with 10 fractional bits. They cannot saturate inside the range of
   ``u``.
4. ``M = wI DI + wQ DQ`` exactly, unsigned 56 bits with 24 fractional bits.

The labels of a candidate come from its levels by the folds of section 3.1,
``b(2j)`` from ``aI`` and ``b(2j+1)`` from ``aQ``. For each bit, ``M0`` and
``M1`` are the smallest metrics among the candidates whose bit is 0 and 1.
A bit value that no candidate carries takes the largest metric of the 16,
so that a far hypothesis outside the set gives a finite LLR. Only the
dominant axis of 64QAM and 256QAM can lack a value. Finally
``|L| = round(|M1 - M0| / 2^20)``, saturated to 32767, and ``L`` is
negative when ``M0 > M1``. The LLR has the units and range of section 4.5.

4.8 Equalized-Cell Form
-----------------------

In equalized-cell form a cell leaves as one beat with ``llr_i = Re(y)`` and
``llr_q = Im(y)`` (section 4.3, 1.0 is 4096), ``tuser.pair = 0`` and
``tuser.cell_form = 1``.

5 Noise Variance and Error Power
================================

Every cell whose constellation is BPSK to 256QAM is a decided cell, whatever
its output form, except a cell of a rotated entry (section 6), a cell of a
MISO symbol in the Large build (section 10), an erased half pair and a cell
with ``H = 0``. A cell of a rotated entry is left out of the error power in
either output form, because the cyclic Q-delay places the I part of one
point and the Q part of another in one received cell, and a MISO cell
because its received value holds both cells of its pair, so the noise term
below does not apply to it. A cell with ``H = 0`` (both parts zero)
carries no channel estimate, which is how the Channel Estimator marks every cell of a symbol with a missing grid point
(section 5.5.1 of its document). Its hard point is meaningless and its noise
term would be the whole received power, so it is not counted. A MISO symbol therefore reports
zero sums and leaves ``s2`` unchanged, and the cells of a MISO frame use
the last measured ``s2`` or ``cfg.noise_var`` by the rules below. For each decided cell the unit forms the hard point
``xh = (aI + j aQ) c``, with ``c`` the level step of section 3.2 (16
fractional bits), and the three terms in the table below.

.. list-table::
   :header-rows: 1
   :widths: 15 45 40

   * - Term
     - Value
     - Units
   * - err
     - ``round(|16 y - xh|^2 / 2^16)``
     - ``2^-16`` of unit power
   * - sig
     - ``round(|xh|^2 / 2^16)``
     - ``2^-16`` of unit power
   * - noise
     - ``round(|r' - round(H xh / 2^12)|^2 / 2^8)``
     - cell LSBs squared

The sums over a symbol are reported on ``err_o`` with a one-cycle
``err_valid_o`` strobe when the symbol closes, either at its ``eos`` cell or
at a marker that closes it (section 7.3). ``err`` and ``sig`` saturate at
``2^32 - 1``. ``cells`` counts the decided cells, and ``sym_idx`` and
``frame_idx`` come from the symbol's descriptor. A symbol with no decided
cell reports zero sums.

The noise variance ``s2`` is updated after reset, each time a symbol
closes and at every marker, and it stays fixed while the cells of a symbol
pass. It is chosen as listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - ``s2``
   * - ``cfg.hold_noise`` set
     - ``cfg.noise_var``
   * - no symbol with a decided cell closed since reset or since the
       latest marker
     - ``cfg.noise_var``
   * - otherwise
     - ``round(N rm / 2^(18 + re))`` saturated to 32 bits, where ``N`` is the
       noise sum and ``1/cells = rm 2^-18 2^-re`` (section 4.2) of the
       latest closed symbol that had a decided cell

A marker (section 7.3) returns ``s2`` to the state after reset. It comes
when a frame ends early, for example at a loss of lock, and the latest
error power may then have been measured on symbols that held only noise,
while the cells after the marker can belong to a new acquisition. A symbol
that the marker closes still reports its sums on ``err_o``, but they are
not used for ``s2``.

The first symbol after reset or after a marker therefore uses
``cfg.noise_var``, which holds the reset value of NOISE_VAR (167,772, the
variance at 20 dB SNR of a unit-power cell with ``|H|`` of 4,096) until the
host writes it. While ``cfg.noise_var`` is the source, a new value written
between symbols is also taken as soon as no symbol is open, no cell is
presented and no cell is between the input register and the MMSE output, so
that the value at the first cell of a symbol is the one used. A value of
zero is treated as one by the reciprocal, so CSI then saturates.

A cell is marked ``csi_default`` when it is accepted while
``cfg.hold_noise`` is clear and no measured ``s2`` has been formed since
reset or since the latest marker (the second row of the table above). A
measured ``s2`` is formed when a symbol with at least one decided cell
closes while ``cfg.hold_noise`` is clear, so the cells of the next symbol
are no longer marked. The mark is clear for every cell accepted while
``cfg.hold_noise`` is set and for a closing beat. A rotated cell is marked
when the cell itself or the cell that gives its Q part is marked, and a cut
cell takes its own mark. Every beat of a marked cell has
``tuser.csi_default`` set. After a symbol closes or a marker is taken, the
unit takes no further cell until the new ``s2`` and its reciprocal are
ready, which costs 26 clocks, or 31 when ``s2`` is measured. The noise
update uses the reciprocal of the MMSE stage, which is free at that time
because no cell is in the equalizer pipeline.

The hard point comes from the constellation of the cell's segment, so the
frame-cell index of section 6 must be right for the noise sum to hold noise
only. A QPSK cell decided as BPSK, for example, adds about 0.59 ``|H|^2`` of
constellation error, which at 20 dB SNR makes ``s2`` about 30 times too
large.

6 Cell Segments
===============

Every cell has an index in its frame. The first cell of a symbol has index
``desc.cell_base`` and each following cell of the symbol adds one. A
segment pointer walks the sorted table ``cfg.bank[desc.bank].seg[0 ..
n_seg-1]`` (a count above 16 is taken as 16). The pointer starts at entry 0
whenever the frame index, the bank or ``bank_valid`` differs from the
previous cell, when the cell index falls below the current entry's
``start``, after every marker and after reset. It moves to the next entry
while the next entry's ``start`` is at most the cell index. Each move takes
one clock in which no cell is accepted, so no search is needed. The segment rules are listed below in order of
priority.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Constellation and form
   * - ``desc.bank_valid`` clear, P2 symbol, index below ``cfg.l1pre_cells``
     - BPSK
   * - ``desc.bank_valid`` clear, any other cell
     - Equalized-cell form, not decided
   * - ``n_seg`` zero, or index below ``seg[0].start``
     - Equalized-cell form, not decided
   * - otherwise
     - ``seg[i].cons`` of the current entry (codes above ``CONST_CELL``
       count as ``CONST_CELL``)

``cfg.cell_form`` sends every cell in equalized-cell form without changing
its constellation, so the error power still decides the cell on that
constellation unless it belongs to a rotated entry.

An entry is a rotated entry when it has ``rotated`` set, its constellation
is QPSK to 256QAM and its ``fec_cells`` is not zero. An entry with
``rotated`` set and ``fec_cells`` of zero is demapped unrotated. A cell of a
rotated entry is rotated when it leaves as soft bits. In equalized-cell form
it leaves without the Q-delay realignment. In either form it is never a
decided cell (section 5). Rotated cells are grouped into FEC blocks as
follows:

* A rotated cell continues the open block when it follows the previous
  cell directly, that is, with the next cell index, in the same table entry,
  with the same frame index, bank and ``bank_valid`` and with no marker in
  between. Any other rotated cell opens a new block.
* Blocks lie at multiples of ``fec_cells`` from the entry's ``start``. A
  cell that opens a block after a following cell is at position zero. A
  cell that opens a block without following the previous cell (the first
  cell after a restart of the walk, an entry change or a jump in the index)
  is at position ``(index - start) mod fec_cells``.
* The position in the block counts up by one per cell. A cell is the last
  of its block at position ``fec_cells - 1``, when the next table entry
  starts at the following cell index, or when it is the ``eos`` cell of a
  symbol whose descriptor has ``last`` set.

A segment whose length is not a multiple of ``fec_cells`` therefore ends
with a short block, closed either by the next entry or by the last cell of
the frame. The Q-delay of a short block is cyclic within its own cells as
for a full block (section 4.6): its last cell takes the Q part of its first
cell, and a block of one cell takes its own Q part. No cell of a short block
is cut or erased. Only a marker, a following cell that is not rotated, or a
change of frame, bank or entry without a block end cuts a block.

A block opened at a position above zero is a joined block, which happens
when a frame is delivered from a symbol inside a rotated segment (a commit
in the parameters-needed state, or the first symbol after acquisition). Its
cells pair as usual with the cells that follow them, but the first cell of
the block was never delivered, so the last cell of a joined block takes a Q
part of zero, a ``wQ`` of zero and a Q-part CSI of zero, and every beat of
it has ``tuser.erased`` set, as for a cut cell. No other cell of the frame
is affected.

The position of a cell whose offset ``index - start`` is ``fec_cells`` or
more is found by a bit-serial remainder, one bit of the 22-bit offset per
clock, during which the cell is not accepted. That costs at most 27 clocks
once for each joined block, and nothing for a walk that starts at an
entry's ``start``.

7 Output Stream
===============

7.1 Beats
---------

Beats leave in cell order and, within a cell, in bit-pair order. ``tlast`` is
set on the last beat of the cell that carries ``eos``, or on a closing beat.
The unit does not read ``desc.deliver``, because the channel estimator sends
only the symbols that are delivered.

7.2 User Field
--------------

The ``zb_out_user_t`` fields are set as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``csi``
     - Section 4.4, zero on a closing beat
   * - ``car``, ``sym_idx``, ``frame_idx``, ``slot``
     - From the cell and its descriptor
   * - ``pair``
     - Bit-pair position, zero in equalized-cell form
   * - ``cell_form``
     - Set when ``tdata`` holds an equalized cell
   * - ``erased``
     - Set on a closing beat, on every beat of a cut rotated cell, on every
       beat of the last cell of a joined block (section 6) and on every beat
       of an erased half pair (section 10.1)
   * - ``csi_default``
     - Set on every beat of a marked cell (section 5), clear on a closing beat
   * - ``aborted``, ``rsvd``
     - Zero (``aborted`` is set by the top's output stage)

7.3 Markers
-----------

A marker beat (``MARK_EOF`` or ``MARK_DROP``) ends the open symbol and any
open FEC block. The pending cell of an open block leaves first, cut as in
section 4.6. If a symbol has started (a cell with ``sos`` was taken and no
cell with ``eos`` followed), the unit then sends one closing beat after that
symbol's last cell: ``tdata`` zero, ``csi`` zero, ``erased`` set, the tags
of the last cell, and ``tlast``. The symbol's error power is reported at the
same point. A marker with no open symbol leaves no closing beat. Both
markers restart the segment walk and return the noise variance to
``cfg.noise_var`` (section 5).

Because a block can span symbols, the last cell of a symbol can wait for
the first cell of the next symbol, and so can its ``tlast`` beat. A stream
that ends inside a block without a marker leaves the pending cell and the
symbol's ``tlast`` waiting.

8 Flow Control and Latency
==========================

The equalizer pipeline works in windows of four clocks. A cell or a closing
marker is accepted only in the last clock of a window, so at most one cell
enters every four clocks. Each stage holds one cell for a whole window, and
its multipliers form a different product in each of the four clocks, so one
multiplier serves up to four products. The arithmetic of section 4 is
unchanged by this sharing.

A cell or a closing marker is accepted only when one of the cell FIFO slots
(9 in the Large build, 8 in the Small build) is free of reservations, the segment pointer has settled and no noise update
is pending. The first cell of a symbol is also held until the segment
pointer has rested on its entry for one clock and its block position is
known (section 6). A slot is reserved when the cell is accepted and freed when the
demapper has issued the cell's last beat. The demapper issues a beat only when
one of the 8 output FIFO slots is free of reservations, and it issues one beat
per clock while the output is ready. Within a symbol, cells of up to four
beats are therefore taken at one per 4 clocks when the output is always ready,
which meets the one cell per 4 clocks of the cell stream for every
constellation.

In a MISO symbol the first cell of a pair waits in the MMSE stage for its
partner. Once the second cell has its products, the two cells leave the
combiner in consecutive windows, first cell first. A marker that ends an
open pair also leaves one window after the erased half pair. To keep one
cell per window after the combiner, the window that follows the acceptance
of a second cell, or of a marker that ends an open pair, accepts only the
first cell of a new pair (a cell of a MISO symbol at an even position that
is not ``eos``). Any other beat waits one window. This costs at most one
window per symbol, so a MISO symbol is still taken at one cell per 4 clocks.
The first cell of a pair holds its cell FIFO slot one window longer than a
SISO cell, which the ninth slot of the Large build covers.

Rotated pairs leave the Q-delay stage in order. The search takes one pair
every 4 clocks and evaluates four candidates per clock, in a pipeline of 9
clocks from the take to its output FIFO of 4 entries. A pair is taken only
when an entry of that FIFO is free of reservations. The first cell of a block
forms no pair and its last cell forms two, so the search keeps up with one
cell per 4 clocks on average and the cell FIFO absorbs the difference. An
unrotated cell passes the search only when no rotated pair is in it, which
keeps the cell order.

The first beat of an unrotated cell is presented on the output 31 clocks
after the cell is accepted, when the unit is otherwise idle. In a MISO pair
the first beat of the first cell is presented 31 clocks after the second
cell is accepted, and the first beat of the second cell 4 clocks later. The first beat
of a rotated cell is presented 45 clocks after the first cell of its block
is accepted, with the second cell following 4 clocks after the first.

9 Accuracy
==========

The accuracy figures below hold against a floating-point evaluation of the
same definitions on the same input cell, channel estimate and phase, with
``s2`` as in section 5. For the LLR the reference is the exhaustive max-log
search over all points of the constellation, and every bit meets::

   |L - Lref| <= |Lref| / 64 + CSI / 64 + 1/8 nat

where both values are in nats and ``Lref`` is saturated to the LLR range as
in section 4.5. The bound holds while ``|u| < 128`` in both dimensions and
``|H|`` is at least 256 cell LSBs. The remaining figures are listed in the
table below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Bound
   * - LLR sign
     - Agrees on at least 99.9% of cells while CSI is below 4096 (every bit
       of the cell agrees, and a zero LLR agrees only with ``|Lref| < 1/32``
       nat). Where the magnitude bound holds, a sign can differ only if
       ``|Lref|`` is within the bound.
   * - Equalized cell ``y``, per component
     - ``2^-12 + 2^-16 |yref| + 0.25 / |H|``, outside saturation
   * - ``tuser.csi``
     - 1 LSB plus ``2^-12`` of the value with ``cfg.hold_noise`` set, and
       plus ``2^-9`` of the value when ``s2`` is measured
   * - ``err_o.sig``
     - ``2^-9`` of the value plus one unit per decided cell
   * - ``err_o.err``
     - 2% of the value plus one unit per decided cell
   * - ``err_o.cells``, tags, beat order, ``tlast``
     - Exact

With an ideal channel and ``s2`` of one, ``yref`` is the transmitted point
to within ``1/|H|`` per component, so the equalized-cell bound above applies
to the transmitted point as well.

For a cell of a MISO pair the reference forms ``P`` and ``A`` of section
10.2 in floating point from the same ``r'``, ``H1`` and ``H2``, with
``z = P/A`` and ``CSI = A/s2``, and the figures above apply unchanged, with
``|H|`` read as ``sqrt(A)``. An erased half pair is exact (every LLR and
``y`` zero, ``tuser.csi`` zero).

For a rotated cell the reference is the exhaustive max-log search over all
points of the rotated constellation, with the metric
``CSI_I (zI - Re x)^2 + CSI_Q (zQ - Im x)^2``, where ``zI`` and ``CSI_I``
belong to the cell and ``zQ`` and ``CSI_Q`` to its partner (zero for a cut
cell). The figures for rotated cells are listed in the table below. A bit
counts for the sign only where ``|Lref|`` exceeds 1 nat, because ``w`` has a
resolution of ``2^-14`` and a component far outside the constellation can
move the metric by up to about 0.6 nat through that rounding alone.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Bound
   * - LLR sign
     - Agrees on at least 99.9% of cells (every counted bit of the cell
       agrees), and on at least 99.9% of the cells in which one component's
       CSI is below 1% of the other's
   * - LLR magnitude, both reference winners among the candidates
     - ``|L - Lref| <= |Lref| / 64 + (CSI_I + CSI_Q) / 64 + 1/8`` nat, where
       the winners are the best points with the bit at 0 and at 1
   * - LLR magnitude, a winner outside the candidates
     - Not bounded. The counter hypothesis then comes from a subset or from
       the largest candidate metric, so only the sign is specified
   * - ``tuser.csi``
     - As for unrotated cells, against the smaller of the two CSI values

10 MISO
=======

10.1 Pairs
----------

Modified-Alamouti combining applies in the Large build to every cell of a
symbol whose descriptor has ``miso`` set, which covers P2, data and
frame-closing symbols. The descriptor is the same on every cell of a
symbol. In the Small build ``desc.miso`` is ignored and every cell is
equalized as in section 4.3 with ``H1``.

The cells of a MISO symbol are numbered ``n = 0, 1, ..`` in arrival order
from its ``sos`` cell, which is carrier order. Cells ``2m`` and ``2m+1``
form pair ``m``, whatever their segments, constellations or output forms.
The transmitter groups send a pair as listed below, with ``x0`` and ``x1``
the points of cells ``2m`` and ``2m+1``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cell
     - Group 1
     - Group 2
   * - ``2m``
     - ``x0``
     - ``-conj(x1)``
   * - ``2m+1``
     - ``x1``
     - ``conj(x0)``
   * - ``2m`` with ``eos`` (unpaired last cell)
     - ``x0``
     - ``x0``

The received cells are therefore
``r0 = H1_0 x0 - H2_0 conj(x1) + n0`` and
``r1 = H1_1 x1 + H2_1 conj(x0) + n1``, where ``H1_k`` and ``H2_k`` are the
``h1`` and ``h2`` fields of the beat of cell ``k`` of the pair, in the units
of section 4.1.

A symbol with an odd number of cells ends with an unpaired cell, which both
groups send unchanged, so it arrives as ``(H1 + H2) x0``. It is equalized as
a SISO cell (section 4.3) with ``H = H1 + H2``, each component of the sum
saturated to 16 bits.

A marker that arrives after the first cell of a pair and before the second
ends the pair. The first cell then leaves as an erased half pair. It is
processed with ``P = 0`` and ``A = 0``, so ``y``, ``u``, ``w`` and CSI are
zero, its LLRs are zero, it is not a decided cell, and every beat of it has
``tuser.erased`` set. In a rotated segment it enters the Q-delay as any
cell, so the cell that takes its Q part gets ``uQ = 0`` and ``wQ = 0``. The
marker itself then acts as in section 7.3. A cell with ``sos`` never
arrives while a pair is open, because the ``eos`` cell always closes or
completes the last pair.

10.2 Combining
--------------

For pair ``m`` with the derotated cells ``r0'`` and ``r1'`` of section 4.1,
the products and gains are::

   P0 = conj(H1_0) r0' + H2_1 conj(r1')
   P1 = conj(H1_1) r1' - H2_0 conj(r0')
   A0 = |H1_0|^2 + |H2_1|^2
   A1 = |H1_1|^2 + |H2_0|^2

Written out per component, with ``a = H1_0``, ``b = H2_0``, ``c = H1_1``
and ``d = H2_1``::

   Re P0 = a.re r0'.re + a.im r0'.im + d.re r1'.re + d.im r1'.im
   Im P0 = a.re r0'.im - a.im r0'.re + d.im r1'.re - d.re r1'.im
   Re P1 = c.re r1'.re + c.im r1'.im - b.re r0'.re - b.im r0'.im
   Im P1 = c.re r1'.im - c.im r1'.re - b.im r0'.re + b.re r0'.im

Every product is exact (16 by 21 bits, 4 fractional bits), and the sums are
exact before saturation. Each component of ``P0`` and ``P1`` is saturated
to 38 bits with 4 fractional bits, the width of ``P`` in section 4.3, and
``A0`` and ``A1`` are saturated to 32 bits unsigned (``2^32 - 1``). There is
no rounding in this step. Cell ``k`` of the pair then follows sections 4.3
to 4.8 with ``P = Pk`` and ``A = Ak``, so ``y = Pk/(Ak + s2)``,
``z = Pk/Ak`` and ``CSI = Ak/s2`` per cell, each with the constellation of
its own segment.

When the channel is the same on both cells of the pair, ``Pk`` is
``Ak xk`` plus noise of variance ``Ak s2``, so ``y`` is the MMSE estimate
and ``Ak/s2`` its channel state. Each gain pairs the cell's own ``H1`` with
the partner's ``H2`` instead of averaging the channel over the pair. A
channel that changes within the pair leaves the term
``(H2_1 conj(H1_1) - conj(H1_0) H2_0) conj(x1)`` in ``P0`` (and its mirror
in ``P1``), which the demapper treats as noise. A deep fade of one group
leaves the other group's gain, so neither cell of the pair is lost.

10.3 Hardware Sharing
---------------------

Each cell forms four products in its first MMSE window: ``conj(H1) r'`` and
``H2 conj(r')`` on the two multipliers of the SISO datapath, two real
products a step, and ``|H1|^2`` and ``|H2|^2`` on one 16-bit squarer, one
square a step. A cell of a pair squares ``H2`` first, so that the partner
gain ``A0`` is ready for the CSI product in the last step. The register that
holds the first cell of a pair, the register that holds the second cell for
one window and the squarer exist only in the Large build. The Small build
keeps the squares on the two multipliers.
