===
FFT
===

1 Design
========

The FFT unit (``zb_fft``) turns each window of the time-domain stream into
the active carriers of one symbol. It is a memory-based transform for every
size from 1K to the build maximum (32K in Large, 16K in Small). Each pass is
a radix-4 decimation-in-frequency pass, and an odd log2 N adds one radix-2
pass at the end. One radix-4 butterfly completes per clock. Block floating
point keeps one exponent per pass, and the unload scales every symbol of one
FFT size to the same fixed output scale.

The sample memory is two sets of four single-port banks with a bit mask. The
sets are used ping-pong: while one set collects the next window, the other
computes and then unloads the previous one. A word holds two complex samples.
During compute a set alternates a read cycle, which fetches four words
holding two whole butterflies, with a write cycle, which stores the results
of two butterflies in place.

The submodules are listed below in data order.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``zb_fft``
     - Set states, compute order, output order of symbols and markers,
       bank multiplexers
   * - ``zb_fft_collect``
     - Window commands, set claim, sample writes, overflow and drop mode
   * - ``zb_fft_compute``
     - Pass and butterfly sequencing, bank crossbar, block exponent
   * - ``zb_fft_addr``
     - Sample and twiddle indices of one butterfly
   * - ``zb_fft_twiddle``
     - Twiddle factor from an index, octant fold around the constant table
       ``zb_fft_twiddle_rom``
   * - ``zb_fft_bfly``
     - Pipelined radix-4 butterfly with radix-2 mode, twiddle multiply,
       rounding
   * - ``zb_fft_unload``
     - Carrier order reads, output scaling, saturation, phase ramp, FIFO
   * - ``zb_fft_pkg``
     - Widths, set states, output order entries, bank mapping

``zb_fft_addr``, ``zb_fft_twiddle`` and ``zb_fft_bfly`` know nothing of the
bank layout and can be used by any transform of up to 2^15 points (section 9).

2 Ports
=======

The ports of ``zb_fft`` are listed in the table below. ``rst_ni`` is the
datapath reset.

.. list-table::
   :header-rows: 1
   :widths: 20 8 20 52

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
   * - ``td_valid_i``, ``td_i``
     - in
     - ``zb_td_t``
     - Time-domain stream, strobes at least 5 clocks apart
   * - ``win_valid_i``, ``win_i``
     - in
     - ``zb_win_cmd_t``
     - Window command, one cycle per symbol
   * - ``hold_i``
     - in
     - logic
     - Collected windows wait before compute while high
   * - ``drop_i``
     - in
     - logic
     - One-cycle pulse, discards every window not yet computing
   * - ``eof_i``
     - in
     - logic
     - One-cycle pulse, queues an end-of-frame marker
   * - ``fd_valid_o``, ``fd_ready_i``, ``fd_o``
     - out, in, out
     - ``zb_fd_beat_t``
     - Carrier stream
   * - ``overflow_o``
     - out
     - logic
     - One-cycle pulse when a window finds no free set
   * - ``sat_o``
     - out
     - logic
     - One-cycle pulse per saturated output carrier

3 Operation
===========

3.1 Collection
--------------

A window command is held until the time-domain sample whose index equals
``win.start`` arrives. At that sample a free set is claimed, and the window
samples ``win.start`` to ``win.start + N - 1`` are written into it, one
sample per strobe with the bit mask. The symbol is accepted at the claim.
When the last sample is written the set is full and joins the compute queue.

At most one command can wait for its start sample. A command may arrive while
the previous window is still being collected, but it must arrive before its
own start sample, and windows never overlap. Both are asserted.

Every command carries ``desc.deliver`` = 1, which is asserted. A command
whose start sample has already passed is lost, and it is handled as an
overflow of that window.

3.2 Compute
-----------

The compute engine takes full sets in the order they were claimed. A full
set waits while ``hold_i`` is high. Once started, a compute runs to the end
whatever ``hold_i`` does. Compute and unload use different sets, so the next
symbol can be computed while the previous one unloads.

3.3 Unload
----------

Symbols and markers leave in the order they were accepted. A symbol leaves
as K beats, one per active carrier, with ``car`` from 0 to K-1, ``sos`` on
the first beat and ``eos`` on the last. K is ``zb_pkg::fft_carriers(size,
desc.ext)``. Every beat carries the descriptor and the move (``move``, D of
4.7) of its window command. The set is freed when its last word has been read. The stream obeys valid/ready
and a presented beat is held until it is accepted.

3.4 Markers, hold and drop
--------------------------

Markers are single beats with ``mark`` set, ``sos`` and ``eos`` set, ``car``
and the sample at zero. They are queued with the symbols and leave in that
order. The rules are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - Action
   * - Window start, no free set
     - ``overflow_o`` pulses. The window is dropped, and so is every later
       command until one with ``desc.sym_idx`` = 0 and ``desc.slot`` =
       ``SLOT_P2``, which is handled normally. One ``MARK_DROP`` beat is
       queued after the symbols already accepted. It carries the descriptor
       of the first dropped command.
   * - ``eof_i``
     - One ``MARK_EOF`` beat is queued after the symbols already accepted.
       It carries the descriptor of the last accepted command, or zero if
       there was none. If a claim or an overflow happens in the same cycle,
       that symbol or marker goes first.
   * - ``drop_i``
     - The waiting command, the set being collected and every full set
       are discarded and their symbols never leave. Sets already computing
       or unloading are not affected. A command arriving in the same cycle
       is kept.
   * - Lost command (start passed)
     - As for a window start with no free set, with the descriptor of the
       lost command.

A set is free when it holds no symbol. The free-set test is made at the
window start sample, not when the command arrives, so a set that finishes
its unload between the two can still be claimed.

4 Datapath Arithmetic
=====================

The rules in this section define the output bit for bit. The notation is:
L = log2 N = 10 + ``fft_size``, P4 = floor(L/2) radix-4 passes, one radix-2
pass when L is odd, and P = ceil(L/2) passes in all. ``sat16(v)`` clamps to
-32768..32767. Every rounding of the passes and of the output scaling is
round half to even:

  rnd(v, s) = (v + 2^(s-1) - 1 + ((v >> s) mod 2)) >> s   for s > 0,
  rnd(v, 0) = v,

with an arithmetic shift. Round half up is not used because the later passes
would collect its bias into the carriers next to DC.

4.1 Input scaling
-----------------

Window sample n (n = 0..N-1, the sample with index ``win.start + n``) is
stored at position n as ``re = td.re * 4`` and ``im = td.im * 4``, two
16-bit components. The 14-bit sample sits at the top of the 16-bit word.

4.2 Pass structure
------------------

Pass p (p = 0..P4-1) is radix-4 with quarter span Q = 2^q, q = L - 2 - 2p.
Its N/4 butterflies are numbered b = 0..N/4-1. Butterfly b has g = b >> q and
j = b mod Q, reads and writes the positions

  i_m = (g << (q + 2)) + m * Q + j,   m = 0..3

and uses the twiddle exponents e_k = k * j * 4^p (k = 1..3), in units of
2π/N. When L is even the last radix-4 pass has q = 0, so j = 0 and every
twiddle is 1. The radix-2 pass (odd L only) has N/2 butterflies on the
positions 2c and 2c+1 (c = 0..N/2-1) and no twiddle. Every pass is in
place.

After the last pass, bin f (0..N-1) sits at position pos(f). Write f in
digits as f = k_0 + 4 k_1 + ... + 4^(P4-1) k_(P4-1) + 4^P4 k_r, where k_r
(0 or 1) exists only for odd L. Then

  pos(f) = sum over p of k_p * 2^(L-2-2p), plus k_r.

4.3 Butterfly
-------------

A radix-4 butterfly takes x_0..x_3 (16-bit components) and forms

.. code-block:: text

   a0 = x0 + x2      a1 = x0 - x2      a2 = x1 + x3      a3 = x1 - x3
   y0 = a0 + a2      y2 = a0 - a2
   y1 = (a1.re + a3.im) + j (a1.im - a3.re)      # a1 - j a3
   y3 = (a1.re - a3.im) + j (a1.im + a3.re)      # a1 + j a3

with no loss (18-bit components). y_k for k = 1..3 is multiplied by the
twiddle W_k = (w.re, w.im) (section 4.4) exactly:

.. code-block:: text

   z.re = y.re * w.re - y.im * w.im
   z.im = y.re * w.im + y.im * w.re

and the pass output is ``sat16(rnd(z, 15 + s))`` per component, where s is
the pass shift (section 4.5). Output 0 is ``sat16(rnd(y0 * 32768, 15 + s))``,
which equals ``rnd(y0, s)``. Output k is written back to position i_k.

A radix-2 butterfly forms ``sat16(rnd(x0 + x1, s))`` at position 2c and
``sat16(rnd(x0 - x1, s))`` at position 2c+1. The shift rule of section 4.5
keeps every result in range, so ``sat16`` never clips in ``zb_fft``.

4.4 Twiddles
------------

A twiddle is W = exp(-j 2π e / N), held as two 17-bit signed components at a
scale of 32768. It is read from one constant table of 4097 entries for the
angle step 2π/32768:

  C[a] = floor(32768 cos(2π a / 32768) + 0.5)
  S[a] = floor(32768 sin(2π a / 32768) + 0.5),   a = 0..4096.

C[0] is 32768. For an N-point exponent e, the table index is t = e * 2^(15-L)
(15 bits). With octant o = t >> 12 and r = t mod 4096, the entry used is
a = r when o is even and a = 4096 - r when o is odd, and the components are
given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Octant o
     - w.re
     - w.im
   * - 0
     - C[a]
     - -S[a]
   * - 1
     - S[a]
     - -C[a]
   * - 2
     - -S[a]
     - -C[a]
   * - 3
     - -C[a]
     - -S[a]
   * - 4
     - -C[a]
     - S[a]
   * - 5
     - -S[a]
     - C[a]
   * - 6
     - S[a]
     - C[a]
   * - 7
     - C[a]
     - S[a]

The table is the same in both builds, so a size gives the same twiddles in
Large and Small.

4.5 Block floating point
------------------------

Before pass p the engine knows M, the bitwise OR over every component c of
the block (all N samples, both components) of ``(c XOR (c >> 15)) mod
2^15``. Before pass 0 the block is the stored window, and before later passes
it is the output of the previous pass, as stored. B is the bit length of M
(0 when M = 0, 15 at most). The pass shift is

  s = max(0, B - 12) for a radix-4 pass,
  s = max(0, B - 14) for the radix-2 pass.

The block exponent is E = the sum of s over all passes (0 to 24). Stored
output value X at pos(f) then stands for 4 * DFT(td)[f] / 2^E, apart from
rounding.

4.6 Output scaling and saturation
---------------------------------

Active carrier ``car`` (0..K-1) is bin f = (car - H) mod N, with
H = (K - 1) / 2. Its stored value X = x[pos(f)] is scaled by the shift
r = E - 2 - ceil(L/2):

  out = sat16(rnd(X, -r))   for r < 0,
  out = sat16(X * 2^r)      for r >= 0.

The fixed scale is therefore out = DFT(td)[f] / 2^ceil(L/2). For even L this
is the unitary DFT, and odd sizes sit 3 dB lower. A carrier counts as
saturated when either component clips, and ``sat_o`` then pulses once for it.

4.7 Phase ramp
--------------

When ``win.move`` (D) is not zero, each scaled carrier is rotated by the
phase

  φ = ((car - H) * D * 2^(16-L)) mod 2^16   (16 bits per turn),

that is by exp(+j 2π (car - H) D / N), with ``zb_cordic_rot`` (Width 16,
Iter 14, rotation by +phase, gain removed, round half up, saturation to 16
bits). Saturation inside the rotator is not counted. When D is zero the
scaled carrier leaves unrotated.

5 Memory Organisation
=====================

Each set holds N_max samples in four banks of N_max/8 words of 64 bits
(4096 words in Large, 2048 in Small). Position i is in word w = i >> 1,
half i mod 2 (half 0 in bits 31:0, half 1 in bits 63:32, each with re in the
upper 16 bits). The bank of a word is the XOR of the 2-bit groups of u, where
u = w for odd L and u = 2w for even L. The bank address is w >> 2.

Every pass reads its four words from four different banks. A step of a pass
reads the words w_m (m = 0..3) that differ only in bits d+1 and d of w, where
d = max(L - 3 - 2p, 0) for the radix-4 passes and d = 0 for the radix-2 pass.
The two butterflies of a step are the half-0 and half-1 samples of the four
words, except where d = 0 with q = 0 (the last pass of an even L and the
radix-2 pass), where the words w_0, w_1 hold one butterfly (or two radix-2
butterflies) and w_2, w_3 the other.

6 Unload Order and Rate
=======================

The unload reads exactly one word per carrier, in carrier order. Reads are
issued only while the output FIFO (16 beats) has room for every read in
flight, so backpressure on ``fd_ready_i`` never loses a beat. One beat can
leave per clock. Between two symbols the unload waits until its pipeline is
empty, because the descriptor register is shared by the whole pipeline.

7 Latency and Budgets
=====================

The figures below are in clocks and are checked by assertions or measured by
the unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Figure
   * - Collection, N samples at 5 clocks
     - 5N (5,120 at 1K, 163,840 at 32K)
   * - Compute, one pass
     - N/4 + 8
   * - Compute, whole transform
     - P (N/4 + 8) + 1 (1,321 at 1K, 65,601 at 32K)
   * - Compute start after the last window sample
     - 2, when the engine is idle and ``hold_i`` is low
   * - First beat after the unload takes a symbol
     - 7, or 23 with a phase ramp
   * - Unload rate with ``fd_ready_i`` high
     - One carrier per clock, or 16 carriers per 20 clocks with a phase ramp

A set must be free at the next window start. For 32K at the shortest guard
the unload therefore has about 99,500 clocks, and for 1K at an 8-sample
guard about 3,800 clocks.

8 Assertions
============

The unit carries the concurrent assertions listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Property
   * - ``fft_fd_hold``
     - A presented carrier beat stays unchanged until it is accepted
   * - ``fft_one_collect``, ``fft_one_compute``, ``fft_one_unload``
     - At most one set collects, one computes and one unloads
   * - ``fft_claim_free``, ``fft_start_full``, ``fft_compute_owner``,
       ``fft_collect_owner``
     - A set is claimed only when free, computed only when full, and
       written only by its owner
   * - ``collect_delivered``
     - Every window command has ``desc.deliver`` = 1
   * - ``collect_one_waiting``, ``collect_start_ahead``, ``collect_no_overlap``
     - One command waits at a time, it arrives before its start sample, and
       windows do not overlap. In drop mode a waiting command can be
       replaced.
   * - ``fft_job_room``, ``fft_queue_room``
     - The output order and compute order queues never overflow
   * - ``fft_compute_budget``
     - A transform takes at most P (N/4 + 8) + 1 clocks
   * - ``compute_banks_distinct``, ``compute_read_write_apart``
     - The four words of a read lie in four banks, and reads and writes
       never share a cycle
   * - ``fft_no_clip``
     - No butterfly output clips
   * - ``unload_fifo_room``, ``unload_credit_range``, ``unload_bin_in_band``
     - No beat is pushed into a full FIFO, and every carrier lies within
       N/2 of DC

9 Reusable Modules
==================

9.1 Butterfly (zb_fft_bfly)
---------------------------

The butterfly implements section 4.3 with a latency of 4 clocks and accepts
one butterfly per clock. Its ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``in_valid_i``
     - in
     - logic
     - Butterfly input valid
   * - ``radix2_i``
     - in
     - logic
     - Two radix-2 butterflies, (x0, x1) and (x2, x3), twiddles ignored
   * - ``shift_i``
     - in
     - logic [1:0]
     - Pass shift s
   * - ``x_re_i[4]``, ``x_im_i[4]``
     - in
     - signed [15:0]
     - Inputs x0..x3
   * - ``tw_re_i[3]``, ``tw_im_i[3]``
     - in
     - signed [16:0]
     - Twiddles W_1..W_3, same cycle as the inputs
   * - ``out_valid_o``
     - out
     - logic
     - Output valid, 4 clocks after the input
   * - ``y_re_o[4]``, ``y_im_o[4]``
     - out
     - signed [15:0]
     - Outputs for positions i_0..i_3 (radix-2: sum and difference of each
       pair)
   * - ``sat_o``
     - out
     - logic
     - A component was clipped, with ``out_valid_o``

9.2 Address generator (zb_fft_addr)
-----------------------------------

The address generator implements the index formulas of section 4.2 with a
registered output (latency 1). The parameter ``Log2Max`` (at most 15) sets
the widths and the twiddle index unit 2π/2^Log2Max. In the radix-2 pass,
butterfly number b stands for the two radix-2 butterflies on positions 4b to
4b+3, so every pass has N/4 butterfly numbers. Its ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 26 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``in_valid_i``
     - in
     - logic
     - Request valid
   * - ``log2n_i``
     - in
     - logic [3:0]
     - L, from 4 to Log2Max
   * - ``pass_i``
     - in
     - logic [2:0]
     - Pass p, 0 to P-1
   * - ``bfly_i``
     - in
     - logic [Log2Max-3:0]
     - Butterfly b, 0 to N/4-1
   * - ``out_valid_o``
     - out
     - logic
     - Output valid
   * - ``idx_o[4]``
     - out
     - logic [Log2Max-1:0]
     - Sample positions i_0..i_3
   * - ``tw_idx_o[3]``
     - out
     - logic [Log2Max-1:0]
     - Twiddle indices e_k * 2^(Log2Max-L), k = 1..3, zero in the radix-2
       pass
   * - ``radix2_o``
     - out
     - logic
     - The pass is the radix-2 pass

9.3 Twiddle table (zb_fft_twiddle)
----------------------------------

The twiddle module returns W for a table index with a latency of 2 clocks
and accepts one index per clock. The parameter ``Log2Max`` (at most 15) sets
the index width. Index t of a ``Log2Max`` table reads the 32K table at
t * 2^(15-Log2Max), so the values follow section 4.4 for every parameter
value. The constant table is ``zb_fft_twiddle_rom``, which is generated by
``gen_twiddle.py`` in the same folder. Its ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 8 26 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``idx_i``
     - in
     - logic [Log2Max-1:0]
     - Angle index, 2π/2^Log2Max per step
   * - ``tw_re_o``, ``tw_im_o``
     - out
     - signed [16:0]
     - W = exp(-j 2π idx / 2^Log2Max) at a scale of 32768

10 Verification
===============

The unit testbench (``dv/fft``) is a module-based SystemVerilog bench run
with Verilator. A Python script writes the time-domain samples, window
commands and control events of each case, and the bench drives them at one
sample per 5 clocks with the sink ready on a random fraction of clocks. Every
accepted beat is logged and checked afterwards as follows:

* Every symbol is compared bit for bit with the bit-true model
  ``zb_model.fft``, which is written from this document.
* Every symbol is also compared with ``numpy.fft``. The RMS error over the
  active carriers must stay within 1 + sqrt(P) 2^-9 times the reference RMS,
  and every carrier within six times that, with 2 LSB added for a phase
  ramp. Each pass keeps at least 12 significant bits in its largest
  component, so the rounding noise of one pass stays below 2^-10 of the
  output RMS for white input, and the bound leaves a factor of two.
* Symbols and markers must leave in the expected order, with the
  descriptor, ``car``, ``sos`` and ``eos`` of section 3.
* The ``overflow_o`` and ``sat_o`` pulse counts must equal the expected
  overflows and the saturated carriers of the model.
* Every transform must finish within P (N/4 + 8) + 16 clocks.

The cases are listed below. Each runs in the Large build and, with the
largest size limited to 16K, in the Small build.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Content
   * - ``sizes``
     - One window of every size, extended carriers at 8K and above,
       input levels from 300 to 2,500 RMS, phase ramps of 37, -211 and 1,000
       samples, and a full-scale tone that saturates one carrier
   * - ``b2b``
     - Fourteen 1K symbols at the 8-sample guard, sink ready 70%
   * - ``b2b_max``
     - Three symbols of the largest size at the 1/128 guard, sink ready 70%
   * - ``hold_drop``
     - A held window released by ``hold_i``, a held window dropped with an
       end-of-frame marker, a window dropped while it is collected, and an
       end-of-frame marker with no window pending
   * - ``overflow``
     - Sink stalled over two 1K symbols, overflow, drop marker, and resume
       at the next frame, then a command whose start has passed, which is
       lost and drops its frame
   * - ``reset``
     - Datapath reset in the middle of an unload, and a window command in
       the first cycle after the reset
   * - ``random``
     - Twenty-four windows of random size (1K to 4K), guard, level and phase
       ramp, commands that arrive while the previous window is collected,
       random ``hold_i`` pulses and changes of the sink ready rate

A second bench (``zb_fft_parts_tb``) sweeps ``zb_fft_twiddle`` over every
index and ``zb_fft_addr`` over every butterfly of every pass at 1K, as the
aux transform uses them, and compares them with the model twiddles and the
index rules of section 4.2. It also drives ``zb_fft_bfly`` with one
butterfly a clock: eleven directed butterflies whose radix-4 and radix-2
results land exactly on +32767 and -32768 or one step beyond, then 512
random butterflies over the whole input, twiddle and shift range. Every
output and the saturation flag are compared with the butterfly rules of
section 4.3.

Every case passes in both builds, and the sweep passes. The measured compute times and unload
times are listed below (unload from the first to the last beat of a symbol,
sink ready 70%).

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Size
     - Compute (clocks)
     - Unload at the largest carrier count (clocks)
   * - 1K
     - 1,321
     - about 1,220
   * - 16K
     - 28,729
     - about 19,950
   * - 32K
     - 65,601
     - about 39,800

The set ownership and the unload order are proved by ``make formal``
(section 9 of the verification plan), and the FFT rows of the mutant table
run against ``make test-fft``. No coverage is measured on the unit
benches.
