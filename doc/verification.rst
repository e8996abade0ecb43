=============================
Zabrze-OFDM Verification Plan
=============================

1 Testbench
===========

The top-level testbench is a module-based SystemVerilog bench around
``zb_ofdm_top``. Bus-functional models stand in for the digital
down-converter, the deinterleaver and the host, a scoreboard checks the order
of the output stream, and concurrent assertions check the three port
protocols. Stimulus and expected results come from the Python model as case
files, so the bench holds no knowledge of the frame. It runs in Verilator with
timing, assertions on and a random initial state.

The modules of the bench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Function
   * - ``zb_tb_top``
     - Clock, power-on reset, case configuration, design and models, cycle
       watchdog, end-of-test report
   * - ``zb_apb_bfm``
     - APB4 requester with write, read and expect-error tasks
   * - ``zb_src_bfm``
     - Down-converter model, plays ``input.hex`` on ``s_axis``
   * - ``zb_sink_bfm``
     - Deinterleaver model, random ``m_axis`` backpressure, writes ``out.hex``
   * - ``zb_host``
     - Plays the host script ``host.txt`` on the APB requester
   * - ``zb_tb_scoreboard``
     - Cell, symbol and ``tlast`` order, bit-true comparison
   * - ``zb_tb_protocol``
     - Concurrent assertions and cover points on APB, ``s_axis`` and ``m_axis``
   * - ``zb_tb_reset``
     - Hard and soft reset tests under traffic (section 4)
   * - ``zb_tb_apb_test``
     - APB error outcomes and register access rules (section 4)

The clock runs at 64 MHz. ``rst_ni`` starts high and falls 1 ns into the run,
so every asynchronous reset sees a falling edge from any initial state. It is
released on a falling clock edge after 10 cycles. The host script starts in
the first cycle after the release and the input samples 16 cycles later.

1.1 Case Files
--------------

Each case is defined by a YAML file in ``dv/tests/cases``. The model's case
generator (``python3 -m zb_model.cases``) turns it into a case directory,
which the bench reads through ``+case_dir``. The files of a case directory
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - File
     - Written by
     - Content
   * - ``input.hex``
     - Model
     - One input sample per line, 6 hex digits of ``s_axis`` tdata (Q in
       bits 23:12, I in bits 11:0)
   * - ``host.txt``
     - Model
     - Host script, one command per line (table below)
   * - ``case.cfg``
     - Model
     - ``key = value`` lines (table below)
   * - ``expect.hex``
     - Model
     - Bit-true cases only. One line per ``m_axis`` beat:
       ``<tdata 8 hex> <tuser 16 hex> <tlast 0/1>``
   * - ``out.hex``
     - Bench
     - Every accepted ``m_axis`` beat, in the format of ``expect.hex``
   * - ``symbols.txt``
     - Bench
     - One line per accepted beat with tlast: clock, input samples accepted,
       frame index and symbol index, for the latency check

The keys of ``case.cfg`` are listed below. Every key must be present, and an
unknown key, a missing key or an unparsed line fails the case before the
simulation starts.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Key
     - Meaning
   * - ``spacing``
     - Clocks between input strobes, at least 5
   * - ``spacing_max``
     - Longest gap between input strobes, at least ``spacing``
   * - ``ready_pct``
     - Probability in percent that the sink is ready in a cycle
   * - ``seed``
     - Seed of the sink's ready pattern and of the random initial state
   * - ``mode``
     - ``bittrue`` (compared with ``expect.hex`` in the bench) or ``metric``
       (compared by the model's checker after the run)
   * - ``max_cycles``
     - Cycle watchdog. Reaching it fails the case.
   * - ``tail_cycles``
     - Cycles run after the last input sample and the last host command

The host commands are listed below. A line starting with ``#`` is a comment.
An unknown command or an unparsed line is an error.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Command
     - Action
   * - ``W <addr> <data>``
     - APB write, PSLVERR is an error
   * - ``WE <addr> <data>``
     - APB write, PSLVERR is expected
   * - ``R <addr> <data> <mask>``
     - APB read, compared with ``data`` under ``mask``
   * - ``RLOG <addr> <label>``
     - APB read, printed to the log with the label and the input sample
       count, for a check made after the run
   * - ``RV <addr>``
     - APB read, written with the input sample count to ``reads.txt`` beside
       the script, for a check made after the run
   * - ``IRQ <level>``
     - ``irq_o`` must be at ``level`` now
   * - ``WAITCLK <n>``
     - Wait ``n`` clocks
   * - ``WAITSMP <n>``
     - Wait until ``n`` input samples have been accepted
   * - ``WAITIRQ``
     - Wait until ``irq_o`` is high
   * - ``WAITP2 <n>``
     - Wait until P2 symbols 0 to ``n`` - 1 of one frame have left on
       ``m_axis``, as a host that reads L1 from a complete P2 does
   * - ``WAITDATA <p1> <len> <frames>``
     - Print the input sample count at the first accepted data beat and its
       delay in frames of ``len`` samples after sample ``p1`` (the first
       P1). No data beat by ``frames`` frames after ``p1`` is an error.
   * - ``WAITOUT <slot> <sym>``
     - Wait for the last beat of the next symbol of slot type ``slot`` and
       index ``sym``, in any frame
   * - ``P2CLEAR``
     - Forget the P2 symbols seen so far, so that ``WAITP2`` waits for a new
       complete P2
   * - ``STALL <n>``
     - Hold the sink not ready for ``n`` clocks, then give back its ready
       pattern

2 Bus-Functional Models
=======================

2.1 APB Requester
-----------------

The requester drives its pins on the falling clock edge and samples PREADY,
PRDATA and PSLVERR on the rising edge. A task entered just after a rising
edge puts its setup phase on the next rising edge, and consecutive accesses
of one caller run back to back with no idle cycle, so an access can be placed
in an exact cycle. Callers take the bus with ``lock`` and give it back with
``unlock``, which keeps a reset test from cutting a host access in half.

The tasks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Task
     - Behaviour
   * - ``write(addr, data)``
     - Write, PSLVERR is an error
   * - ``write_error(addr, data)``
     - Write, a missing PSLVERR is an error
   * - ``write_strobe(addr, data, strobe, error)``
     - Write with the given PSTRB, PSLVERR must equal ``error``
   * - ``read(addr, expected, mask)``
     - Read and compare under mask, PSLVERR is an error
   * - ``read_value(addr, data)``
     - Read and return the data, PSLVERR is an error
   * - ``read_error(addr)``
     - Read, a missing PSLVERR is an error
   * - ``transfer(write, addr, wdata, strobe, rdata, err)``
     - One unchecked transfer

Every access is also checked against the access rules of the register map.
Only the first access after ``rst_ni`` releases may have wait states, and a
read that ends with PSLVERR must return PRDATA = 0. An access that waits
1,024 cycles is an error.

2.2 Source
----------

The source plays ``input.hex`` with one strobe every ``spacing`` clocks.
When ``spacing_max`` is larger, each gap is drawn evenly from ``spacing`` to
``spacing_max`` clocks by a generator seeded from ``seed``.
Outside a reset window a strobe must meet ``s_axis_tready`` high, because the
front end cannot be held, and a strobe that does not is counted as a lost
sample and fails the case. Inside a reset window the sample stays presented
until it is accepted, as AXI4-Stream requires. A reset window covers the time
``rst_ni`` is low, a soft reset (from the completed write of
``CTRL.SOFT_RST`` until 8 cycles after the write that clears it) and the
first-cycle transfers of the reset tests. The source counts accepted samples
for ``WAITSMP``.

2.3 Sink
--------

The sink is ready in a cycle with probability ``ready_pct`` percent, drawn
from a xorshift32 generator seeded with the case seed, so a seed gives the
same pattern on every run. It writes every accepted beat to ``out.hex`` and
checks the AXI4-Stream rule that a presented beat stays, unchanged, until it
is accepted. A reset test can hold it not ready.

3 Checks
========

3.1 Port Assertions
-------------------

The concurrent assertions of ``zb_tb_protocol`` are listed below. Every
assertion except the first is disabled while ``rst_ni`` is low. The first
starts at the third clock edge, because simulation applies an asynchronous
reset on its falling edge, and a synchronizer that starts at 0 from a random
initial state resets the flops behind it only at the first clock edge. A
failure is counted and the run continues, so one run reports every kind of
failure.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Assertion
     - Property
   * - ``a_reset_idle``
     - While ``rst_ni`` is low, PREADY, ``s_axis_tready``, ``m_axis_tvalid``
       and ``irq_o`` are low (from the third clock edge of the run)
   * - ``a_apb_enable_sel``
     - PENABLE only with PSEL
   * - ``a_apb_setup``
     - A setup phase is followed by an access phase with stable address,
       direction, data, strobes and protection
   * - ``a_apb_wait``
     - A wait state keeps the access phase and its signals stable
   * - ``a_apb_ready_known``, ``a_apb_error_known``, ``a_apb_rdata_known``
     - PREADY is known in an access phase, PSLVERR and read data are known
       when it ends
   * - ``a_irq_known``
     - ``irq_o`` is known
   * - ``a_s_known``
     - ``s_axis_tready`` is known
   * - ``a_s_no_loss``
     - Outside a reset window no strobe meets ``s_axis_tready`` low
   * - ``a_s_hold``
     - A held input sample stays unchanged until accepted
   * - ``a_m_valid_known``, ``a_m_payload_known``
     - ``m_axis_tvalid`` is known, and the payload is known while it is high
   * - ``a_m_hold``
     - A presented output beat stays, unchanged, until accepted

Assertions inside the design stop the simulation at their first failure. The
run then has no result line and counts as failed.

3.2 Output Order
----------------

The scoreboard checks every accepted beat against the ordering rules below.
A beat with the abort flag is checked only as a terminating beat.

1. Within a symbol (one frame index and symbol index) the carrier index rises
   from cell to cell, so a cell that leaves twice or out of order is found.
2. The beats of one cell carry bit-pair positions 0, 1, 2 and so on, and a
   new cell starts at position 0. A closing beat (erased flag and ``tlast``)
   may repeat the tags of the last cell.
3. The slot type is constant within a symbol.
4. Within a frame the symbol index rises from symbol to symbol.
5. ``tlast`` is set exactly on the last beat of each symbol, so a change of
   symbol without ``tlast`` and a symbol left open at the end are errors.
6. A beat with the abort flag must have ``tlast``, and at most one may follow
   each soft reset. Any other beat with the abort flag is an error.

A reset restarts these checks, because the next frame and symbol indices are
not related to the old ones.

The order checks do not prove that every data cell left. In bit-true cases
the comparison with ``expect.hex`` does, and in metric cases the model's
checker compares the cell count of every symbol with the model.

3.3 Comparison with the Model
-----------------------------

In a bit-true case the scoreboard compares each beat with the next line of
``expect.hex`` in ``tdata``, ``tuser`` and ``tlast``. Extra beats and
expected beats that never came are errors. In a metric case the bench writes
``out.hex`` and ``python3 -m zb_model.check <case-dir>`` compares MER, LLR
sign agreement, cell order and cell count against the model after the run.

The floating-point model that gives the reference MER places every window
of a frame in the middle of the ISI-free zone, to the nearest sample, as
computed from the true path delays of the case (both transmitter groups in
MISO). It does so from the first symbol on and never moves the window. It
ignores WIN_ADVANCE, so ISI from a badly placed window counts against the
design and never against the reference. A case can still fix the offset
with ``float_window_offset``. In a MISO frame every window is then rotated
to the phase reference of the Window Control document, section 7.6, which
starts at the earliest path of the delay profile of the first P2 symbol of
the frame.

The front end of the model resamples the input of the case at the positions
of the Input Conditioning document, section 3.1, so it samples the signal at
the phase of the design. Whole samples are dropped at the start to keep its
index within half a sample of the transmitter's. At the transmitter's own
sample instants the band-limited signal would carry no tail of the
neighbouring symbol, which a window only 4 samples from either end of a
guard of 8 samples picks up at any other phase (up to 1.6 dB of MER per
symbol at 38 dB SNR).

Unless a case holds them, the carrier and timing loops of the model steer
that front end with the errors and gains of the Pilot Tracking document,
section 6.3. Their gate and the removal of updates follow section 6.5 and
Window Control section 10.4, with each symbol's own prefix as its tracking
window and no window for the first symbol of a frame. The model has no
integer carrier check. Because its windows never move, a sampling offset
shifts them against the signal until the timing loop has converged, which
lowers the reference MER of such a case.

3.4 End of Test
---------------

A normal case ends ``tail_cycles`` after the last input sample and the last
host command. A reset test ends after its quiet period and the APB test after
its last check. The bench then prints a summary with the sample, beat, cell
and symbol counts and the errors of every model, and one line
``TB RESULT: PASS <case>`` or ``TB RESULT: FAIL <case> (<reason>)``. A failed
run exits non-zero. Reaching ``max_cycles`` fails the case with the reason
``watchdog``.

4 Directed Tests of the Bench
=============================

Three tests are driven by the bench itself and need no expected file. They
run on an existing case, the base case (``awgn_1k`` unless ``TB_BASE_CASE``
names another), and are selected with ``+test=hard_reset``, ``+test=soft_reset`` or
``+test=apb_errors``. Each reset test plays the base case, waits until
``+reset_beats`` output beats (100 by default) have been accepted, stops the
host script and takes the APB bus.

4.1 Hard Reset
--------------

The steps of the hard reset test are listed below.

1. ``rst_ni`` falls on a falling clock edge with input samples flowing. The
   source keeps a sample that is in flight presented.
2. After 8 cycles ``rst_ni`` rises on a falling edge. In the first cycle
   after it rises, an APB read of ID is in its setup phase and an input
   sample is presented.
3. ``s_axis_tready`` must be low in that first cycle, and PREADY must be low
   in the first access cycle, because a synchronizer of two or more stages
   cannot have released by then. The read must then complete within 32
   cycles with the ID reset value, and the sample must be accepted within 32
   cycles.
4. CTRL, STATUS, RATIO, P1_THRESH, IRQ_MASK and BANK_STATUS must read their
   reset values, although the host wrote RATIO and committed a bank before
   the reset.
5. For 20,000 cycles (``+reset_quiet``) no output beat may appear, because
   the register file is back at reset and nothing runs.

4.2 Soft Reset
--------------

The steps of the soft reset test are listed below.

1. The sink is held not ready until a beat is presented.
2. CTRL is read and written back with ``SOFT_RST`` set. STATUS must show
   ``SOFT_RST`` within 16 reads.
3. For 256 cycles ``s_axis_tready`` must stay low and the presented beat
   must stay unchanged. CTRL must read back with its other fields kept,
   RATIO and BANK_STATUS must read as before the soft reset, and ID must read
   correctly.
4. The sink is released. The first accepted beat must be the presented one.
   At most one more beat may follow. It must carry ``tlast``, the abort flag,
   zero ``tdata`` and zero CSI, and the frame and symbol index of the
   presented beat. If the presented beat had no ``tlast``, that terminating
   beat is required, because the symbol is open.
5. CTRL is written with ``SOFT_RST`` clear. In the next cycle an APB read of
   ID is in its setup phase and an input sample is presented. Both must
   complete within 32 cycles, and STATUS must clear ``SOFT_RST`` within 16
   reads.
6. The input stays paused, so for 20,000 cycles no further beat may appear.

4.3 APB Errors
--------------

The APB test runs without input and without the host script. It enables only
the APB_ERR interrupt and then makes the transfers below, each of which must
end with PSLVERR.

1. Writes to ID, STATUS, BANK_STATUS and CNT_APB_ERR (read-only).
2. A read and a write of offset 0x038 and a read of offset 0x3FC (not in the
   map).
3. A read of table id 11 and a write of table id 15.
4. A read of the TBL_P1_CDS window, a write to it with PSTRB 0x3, and writes
   one word past the end of TBL_P1_CDS and TBL_P1_MSS.
5. Writes to TBL_P1_CDS and TBL_P1_S2 while CTRL.RUN is 1.

``irq_o`` must be low before the first error and high two cycles after it.
ID must read unchanged. The test then checks the access rules that do not
give an error: a write with PSTRB 0x2 changes only byte 1 of NCO_FREQ and a
write with PSTRB 0 changes nothing, undefined CTRL bits read as 0, a
P1_RANGE above 32 reads as 32, the write-only CNT_CLEAR and BANK_COMMIT read
as 0 and STATUS reads as before the failed write. Finally CNT_APB_ERR must
equal the number of failed transfers, IRQ_STATUS.APB_ERR must be set and
clear on a write of 1 together with ``irq_o``, and CNT_CLEAR must clear the
counter.

5 Test List
===========

The cases that exist are listed below with what each one covers. The
directed tests of the bench run on the base case named by ``TB_BASE_CASE``.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Case
     - Mode
     - Covers
   * - ``p1_to_llr_1k_ideal``
     - Bit-true
     - 1K end to end on an ideal channel with loops and noise held, soft
       bits in BPSK, QPSK and 16QAM segments
   * - ``p2_segments_1k``
     - Bit-true
     - P2 and data cell segments of different constellations on an ideal
       channel (DR-11)
   * - ``cfo_boundary_1k_ideal``
     - Bit-true
     - Carrier offset on a half-carrier boundary, ideal channel
   * - ``advance_clamp_1k``
     - Bit-true
     - Shortest guard with a window advance above half a guard
   * - ``fc_backpressure_1k``
     - Bit-true
     - Frame-closing symbols under sink backpressure
   * - ``awgn_1k``
     - Metric
     - 1K at 20 dB SNR in equalized-cell form, MER against the floating-
       point model
   * - ``backpressure_1k``
     - Metric
     - 1K soft bits with the sink ready half the time, order under
       backpressure
   * - ``cfo_boundary_1k``
     - Metric
     - Carrier offset on a half-carrier boundary with noise
   * - ``guard_quarter_1k``
     - Metric
     - 1K soft bits at the longest guard
   * - ``ratio_min_1k``
     - Metric
     - Lowest resampler ratio, equalized-cell MER (DR-10)
   * - ``load_on_run_1k``
     - Metric
     - Front-end registers loaded by the rise of CTRL.RUN
   * - ``random_init_1k``
     - Metric
     - Soft bits from a random initial state
   * - ``search_mid_frame_1k``
     - Metric
     - Search started among data symbols
   * - ``cold_start_1k``
     - Metric
     - 1K cold start with the bank committed after a received P2 (DR-1 at
       1K)
   * - ``two_path_1k``
     - Metric
     - 1K with a 0 dB echo inside the guard (CR-3)
   * - ``guard_echo_1k_<guard>_p10``, ``_p50``, ``_p90``
     - Metric
     - 21 cases, 1K with a 0 dB echo at 10, 50 and 90 percent of each guard
       of the S2 group at 25 dB SNR. The guard found must be the one sent and
       every data symbol must be delivered (CR-3), and the MER is compared
       with the floating-point model (CR-12)
   * - ``guard_echo_2k_19_128_small``
     - Metric
     - Small build, 2K, guard 19/128 with a path of 0.45 at 10 samples, 31 dB
       SNR and strobes 5 to 9 clocks apart. The search runs at stride 2, and
       candidate 1/128 meets the transmitted prefix in one compared symbol
       and, for this seed, passes its gate. STATUS.GUARD must read 19/128
       after acquisition and at the end, and the MER is compared with the
       floating-point model
   * - ``guard_mild_echo_2k_1_4_small``, ``_2k_1_8_small``,
       ``_4k_1_8_small``, ``_4k_19_128_small``
     - Metric
     - Small build, 2K and 4K, with guards whose compared symbols candidate
       1/128 can meet in a prefix, a path 10 dB down inside the guard, 28 dB
       SNR and strobes 5 to 9 clocks apart. The seeds of the 2K cases and
       of the 4K 19/128 case give candidate 1/128 a passed gate and the
       smallest balance distance. The guard found must be the one sent and the MER
       is compared with the floating-point model
   * - ``p1_false_peaks_1k``, ``p1_false_peaks_32k``
     - Metric
     - Several frames in the parameters-needed state with the longest guard
       of the size. No frame starts on a data prefix and every P2 is
       delivered (CR-4)
   * - ``fef_only_1k``
     - Metric
     - A FEF P1 and a noise-filled FEF interval with no T2 frame never raise
       lock and give no beat (CR-4)
   * - ``csi_after_reset_1k``
     - Metric
     - Cold start with no host write to NOISE_VAR. The first symbol carries
       csi_default and later symbols are within 1 dB of the model's CSI
       (CR-5)
   * - ``cold_start_stale_defaults``
     - Metric
     - Reset-default frame parameters that differ from the frame on air
       (DR-2)
   * - ``fft_size_change_stale_bank``
     - Metric
     - 1K to 2K with the 1K bank committed. No cell of the wrong mode, the
       parameters-needed state, data after a new commit (DR-5)
   * - ``fft_size_change_1k_gi128``
     - Metric
     - 2K to 1K at the shortest guard (DR-9)
   * - ``p1_lost_burst``
     - Metric
     - An impulse burst hides one P1 in TRACK. The FFT is released when the
       P1 search closes and the missing P1 is counted (R2-6)
   * - ``p2_16_sink_stall_1k``
     - Metric
     - 1K with 16 P2 symbols under sink stalls just shorter than a symbol
       (DR-4)
   * - ``mid_frame_commit_segments``
     - Metric
     - A commit in the parameters-needed state in mid-frame, segment
       boundaries counted from the descriptor's frame-cell index (R2-3)
   * - ``llr_quality_1k``, ``eqcell_quality_1k``
     - Metric
     - Use case 3. Every constellation, rotated and not, at 22 dB SNR. LLR
       signs against an exhaustive floating-point max-log demapper run on
       the block's own equalized cells, and the magnitude bound of the
       equalizer datapath section
   * - ``sink_stall_1k``, ``rotated_sink_stall``
     - Metric
     - A sink stall of about ten symbols. One overflow counted, the rest of
       the frame absent, every accepted cell once and intact, an open
       rotated block closed with its cut cell erased (DR-6)
   * - ``throughput_32k``
     - Metric
     - Use case 4. 32K, guard 1/128, ratio 1.001, strobes 5 clocks apart,
       256QAM, sink ready 70 percent. No overflow, and the latency from the
       last input sample of a symbol to its last beat within Dy + 2 symbol
       periods
   * - ``noise_only``
     - Metric
     - Noise alone never raises lock and gives no beat
   * - ``hard_reset_large``, ``hard_reset_small``
     - Bench
     - Hard reset in mid-traffic, APB access and input transfer in the first
       cycle after the reset, on each build
   * - ``soft_reset_large``, ``soft_reset_small``
     - Bench
     - Soft reset with the sink stalled on a presented beat, terminating beat,
       APB access and input transfer in the first cycle after the reset, on
       each build
   * - ``apb_errors_large``, ``apb_errors_small``
     - Bench
     - Every PSLVERR case that can be provoked without traffic, with its
       counter, sticky bit and interrupt, byte strobes and register field
       rules
   * - ``reg_map_large``, ``reg_map_small``
     - Bench
     - Every register of the C header at its address against its reset
       define, writable bits against the field masks, read-only writes
       refused without effect, every unmapped offset refused
   * - ``bank_commit_large``, ``bank_commit_small``
     - Bench
     - Each commit reject reason with its flag, counter, sticky bit and
       interrupt, both banks kept, the first reason winning, shadow bank flip
   * - ``reg_update_large``, ``reg_update_small``
     - Bench
     - Delay-profile, loss and tracking status registers, their counters and
       interrupt bits
   * - ``regs_track_1k_ideal``
     - Bit-true
     - Shadow bank in use refusing BANK, SEG, commit and table writes (DR-5),
       MER last value and the 16-entry history against the model
   * - ``fef_between_frames_1k``, ``fef_open_between_frames_1k``
     - Metric
     - Timed and open FEF intervals between T2 frames, lock held, no cells,
       STATUS.FEF and CNT_FEF, no frame index for a FEF. The frame index of
       the delivered cells of each T2 frame, CNT_FRAMES in the last frame,
       and the counters and STATUS after the run, when the FEF P1 that
       BANK_FEF_INT makes due after the last frame is missing and has
       started a FEF interval counted as missing
   * - ``fef_p1_lost_burst_1k``
     - Metric
     - Timed FEF intervals with BANK_FEF_INT 1, and an impulse burst over
       the second FEF P1 (R2-4). The due FEF P1 is counted missing and starts
       its interval, no cell comes from it, lock is held and the T2 frame
       after it is whole with the next frame index
   * - ``fef_echo_1k_<guard>_p90``, ``fef_echo_cells_1k_<guard>_p90``
     - Metric
     - Eight cases, 1K at guards 1/8, 1/16, 19/256 (Dx 6) and 19/128 with a
       0 dB echo at 90 percent of the guard and 35 dB SNR. The frames are T2,
       T2, FEF, T2, FEF, T2, and the bank committed before CTRL.RUN times
       the FEF intervals (BANK_FEF_LEN 5,048 to 8,548, BANK_FEF_INT 1). The
       first window after each FEF must keep the lead of the last window
       before it, and every window must lie in the ISI-free zone. In the
       soft-bit cases the LLR signs of the P2 symbols of frame 1 and of each
       frame after a FEF must agree with the floating-point model on 99.9
       percent of the cells of each frame, with the BPSK L1 cells reported
       apart. In the equalized-cell cases each of those P2 symbols must come
       within 1 dB of the model and the run within 0.5 dB
   * - ``cold_start_fef_every_frame``
     - Metric
     - 16K cold start with one P2 and a timed FEF after every frame, no bank
       at the start (R2-4). The trial on the FEF P1 ends the frame, the T2
       P1 after the FEF starts a trial grid, its P2 is delivered whole, the
       host commits and data follows in that frame, and the next frame is
       delivered whole
   * - ``cold_start_fef_1k_gi128``, ``_gi128_near``, ``_gi32``,
       ``_gi16``, ``_gi16_far``
     - Metric
     - 1K cold start with no bank at the start and a FEF P1 and noise after
       each of four T2 frames, at guards 1/128, 1/32 and 1/16. The FEF
       lengths put the T2 P1 after the first FEF inside (``_gi16``,
       ``_gi128_near``) or outside G + 32 samples of a slot boundary of the
       acquired grid. The host commits with BANK_FEF_INT 1 in frame 1 after
       its P2 symbols. Every P2 symbol of frame 1 must be delivered, the
       cells after the commit must match the floating-point model, frames 2
       and 3 must be whole and no loss may be reported
   * - ``miso_dx6_dy2_phase``
     - Metric
     - 16K MISO, Dx 6, Dy 2, one P2 symbol (R2-5). H1 + H2 is zero at both
       edge carriers and the receiver phase turns by 90 degrees at data
       symbol 1, so the phase step from the P2 needs the recombined P2
       reference. MER of every symbol against the float model
   * - ``p1_late_path_1k``
     - Metric
     - 1K, guard 1/8. A second path at 100 samples rises from 10 dB below to
       6 dB above the first at a P1, so the detected P1 ends lie 100 samples
       late, past half a guard (R2-1). Grid kept, lock held, every frame
       whole, P1 ends logged against the grid
   * - ``p1_late_path_32k``
     - Metric
     - 32K, guard 1/16 (2,048 samples). Paths 1,843 samples apart swap
       their levels (0 and -10 dB) at the P1 of frame 1, so every later P1
       ends 1,843 samples late, within the G + 32 window (R2-1). With
       ACQ.MISS_MAX at 1 each P1 must still give a result, the grid and lock
       must hold and frames 1 and 2 must be whole
   * - ``p1_jitter_gi8``
     - Metric
     - 1K, guard 1/128 (8 samples), every P1 after the first at 0 dB SNR, so
       the detected ends scatter past half a guard (R2-1). Grid kept, lock
       held, no missing P1, every frame whole
   * - ``p1_echo_1k_gi4_188``
     - Metric
     - 1K, guard 1/4, a 0 dB echo at 188 samples and 4.49 rad over 12
       frames. Every P1 of TRACK decoded at the reset thresholds, with
       CNT_P1_LOW and CNT_P1_MISS 0 from their clear after the acquisition
       P1, lock held and every frame delivered with its own index. P1
       metric, end and CNT_P1_LOW are logged per frame
   * - ``p1_echo_2k_gi4_461_small``
     - Metric, Small
     - 2K, guard 1/4, a 0 dB echo at 461 samples (90 percent of the guard).
       The first P1 starts acquisition, so transmitted frame 0 is delivered
       with index 0, and no P1 fails its decode or is missed
   * - ``weak_echo_alias_1k``
     - Metric
     - 1K, guard 1/4, a path 10 dB down at 218 samples. The delay profile
       spans 341 samples and the P1 end lies on the first path, so the
       window placement must still read the weak path as late
   * - ``small_unsupported_p1s``
     - Metric, Small
     - A 32K and a MISO P1 ignored and counted as unsupported, then 1K SISO
       frames delivered
   * - ``miso_dx3_1k``, ``miso_dx6_1k``, ``miso_dx12_1k``
     - Metric
     - MISO with H2 different from H1 and time-varying, Dx 3, 6 and 12,
       modified-Alamouti pairs, MER and LLR signs against the float model
       (DR-7)
   * - ``rotated_fade_1k``, ``rotated_fade_cells_1k``
     - Metric
     - A 0 dB antiphase echo nulls every eighth carrier. Points with one
       component's CSI below 1 percent of the other's agree with max-log on
       the block's own cells
   * - ``rotated_short_block_1k``, ``rotated_short_block_cells_1k``
     - Metric
     - Rotated segments ending in short blocks, closed by the next entry and
       by the frame end (DR-11). In the equalized-cell run at ratio 1.4, the
       error power of the 33 carriers around the band centre within 1 dB of
       the rest of the band, in the design and in the float model (R3-14)
   * - ``rotated_open_end_1k``
     - Metric
     - A stream that ends inside a rotated P2 block
   * - ``rotated_stall_16k``, ``rotated_stall_cells_16k``
     - Metric
     - 16K rotated 64QAM with a stall of 300,000 clocks: one overflow, the
       cut cell erased, accepted cells against max-log on their own cells
       (DR-6)
   * - ``sfn_echo_32k``
     - Metric
     - Use case 1, short: 256QAM, 32K, guard 1/128, 25 dB SNR, 0 dB echo at
       90 percent of the guard (DR-3)
   * - ``track_ramp_8k``
     - Metric
     - Use case 1, short: 8K with a carrier-offset ramp and 50 ppm sampling
       offset over about 20 symbols, no cell slip
   * - ``track_echo_1k_gi128``
     - Metric
     - 1K, guard 1/128, Dx 24, 34 dB, a 0 dB echo at half the guard, 50 ppm
       and a carrier ramp from 0.05 to 0.10 carriers over seven frames. No
       lock lost or loss reported, every symbol after the acquisition frame
       delivered, the P1s of frames 2 to 6 within 256 LSB of FRAC, and the
       MER from frame 1 within 0.5 dB of the float model
   * - ``track_echo_2k_gi128_p90``
     - Metric
     - The same checks at 2K, guard 1/128, 25 dB, a 0 dB echo at 90 percent
       of the guard, 50 ppm and a ramp from 0.05 to 0.15 carriers over six
       frames
   * - ``cold_acq_1k_gi128``, ``cold_acq_1k_dx12``, ``cold_acq_2k_rot``
     - Metric
     - Use case 2, short: cold acquisition with the host committing after
       the first whole P2, first data within two frames (DR-1)
   * - ``cfo_p1_integer_1k``, ``cfo_data_integer_2k``,
       ``cfo_data_half_2k``, ``cfo_both_integer_2k``
     - Metric
     - Carrier offset on an integer-carrier boundary and at a half carrier,
       for P1 carriers and for data carriers
   * - ``doppler_frame_end``, ``doppler_frame_end_fc``
     - Metric
     - Time-varying channel across frame ends without and with a
       frame-closing symbol (DR-4)
   * - ``ratio_min_track_max``
     - Metric
     - Resampler ratio 1.001 with a -480 ppm sampling offset, spacing
       assertion on (DR-10)
   * - ``p1_during_profile_job``
     - Metric
     - A P1 while the channel estimator is held at a frame end, during a
       delay-profile job (DR-9)
   * - ``signal_loss_1k``, ``signal_loss_1k_gi128``
     - Metric
     - The signal of a locked 1K stream replaced by noise for 14 symbols at
       guard 1/16 and 1/128, with LOSS_CFG at its reset value (R3-17).
       LOSS, LOCK_LOST, CNT_LOSS and ``irq_o`` through the LOSS mask, no
       missing P1, the frame cut after LOSS_CFG.SYMS weak symbols, no window
       move between the last symbol with signal and the loss (R3-5), lock
       again from the next P1, every symbol of that frame within 1 dB of the
       float model (R3-16) and the MER of the frame after it
   * - ``track_status_1k``
     - Metric
     - WIN_TIMING, WIN_METRIC and WIN_PATHS read while locked on a 1K echo
       channel and compared with the grid placed on the transmitter timeline
       and the path delays. TRACK_STAT, CNT_INT_SLIP and CNT_LOSS stay 0
   * - ``int_slip_1k``
     - Metric
     - A host step of NCO_FREQ by one data carrier while tracking. Slip of
       -1 in TRACK_STAT, CNT_INT_SLIP, INT_SLIP and ``irq_o`` through its
       mask, lock kept, the first eight symbols of the next frame within
       1 dB of the float model (R3-16), and the MER two frames later
   * - ``sfn_late_lock_dx12``
     - Metric
     - 4K, Dx 12, guard 1/16, two equal paths 0.9 of the guard apart with
       the grid set on the late one, so the early path aliases in the Dx 12
       profile and interpolation (R2-2, fix not built)
   * - ``window_move_mid_frame_1k``
     - Metric
     - 1K, guard 1/8. The single path steps from delay 0 to 64 at data
       symbol 20 of frame 1, so a delay profile must move the window by half
       a guard in mid-frame. Every symbol after the move, to the end of the
       frame, within 0.5 dB of the float model and within 1 dB of the float
       model's level before the step (R3-2)
   * - ``llr_dx12_1k``, ``eqcell_dx12_1k``, ``llr_dx24_2k``,
       ``eqcell_dx24_2k``
     - Metric
     - Use case 3 at Dx 12 (1K, guard 1/16, Dy 2) and Dx 24 (2K, guard
       1/32, Dy 4) with QPSK to 256QAM, rotated and not, under a -6 dB
       echo. LLR signs on at least 0.999 of the cells against the exhaustive
       max-log demapper on the block's own equalized cells and against the
       float receiver, and the MER of the equalized-cell runs against the
       float model (R3-13)
   * - ``rotated_join_1k``
     - Metric
     - A commit in the parameters-needed state that takes effect inside a
       rotated 16QAM segment. Blocks count from the frame cell index: every
       delivered cell paired with the next cell of its block, judged
       against the float receiver's points paired that way and paired from
       the first delivered cell, and the cell whose partner was never
       delivered erased with zero CSI (R3-15)
   * - ``noise_after_p1_1k_gi4``, ``noise_after_p1_1k_gi128``
     - Metric
     - T2 P1s of a matching mode, each followed by noise alone, at guard
       1/4 and 1/128 with LOSS_CFG and the acquisition registers at reset.
       No lock and no lock event, no beat, one guard failure per P1 (R3-17)
   * - ``fef_p1_lost_1k``
     - Metric
     - Timed FEF intervals after every frame (BANK_FEF_LEN and BANK_FEF_INT),
       the P1 of the first FEF hidden by an impulse burst. No cell from the
       interval, lock held, the miss counted once, the next T2 frame whole
       with its frame index, the second FEF taken from its P1 (R3-10)
   * - ``lone_dy2_symbol_8k``
     - Metric
     - 8K, Dx 6, Dy 2, the timer of the acquisition frame starting at its
       last data symbol, which is delivered alone without a P2 seed or a
       frame-closing symbol. Its MER within 0.5 dB of the float model
       (R3-11), then two whole frames
   * - ``weak_echo_axis_8k``, ``weak_echo_axis_16k``
     - Metric
     - A single path and a second path 10 dB down at 0.8 of the guard, at
       8K guard 19/128 Dx 6 and 16K guard 19/256 Dx 12, where the profile
       axis of a data symbol is shorter than 5/4 of the guard. Window in the
       ISI-free zone from the first symbol and MER from frame 1 (R3-4)
   * - ``int_slip_m2_1k``
     - Metric
     - As ``int_slip_1k`` with a step of two data carriers, so the integer
       check must decide -2 in two adjacent symbols (R3-18)
   * - ``miso_8k``
     - Metric
     - 8K MISO, Dx 6, Dy 4, with the noise variance not held. MER and LLR
       signs against the float model, and MER_LAST after the run within
       1.5 dB of the float model's MER of the last frame (R3-19)
   * - ``miso_window_move_1k``
     - Metric
     - 1K MISO, guard 1/8, both groups' paths 64 samples later from data
       symbol 20 of frame 1, so the window moves by half a guard in
       mid-frame. MER of every symbol after the move to the frame end within
       0.5 dB of the float model and within 1 dB of its level before the
       step, and MER_LAST after the run within 1.5 dB of the float model's
       MER of the last frame (R3-19)
   * - ``rotated_join_walk_1k``, ``_phase2``, ``_phase3``
     - Metric
     - 1K, guard 1/128, Dx 12, 40 dB, bank committed before CTRL.RUN. The
       acquisition frame starts at data symbol 5, whose first cell lies
       1,049 cells into a rotated 256QAM entry of ``fec_cells`` 58 that the
       segment walk reaches by three moves. The joined block's last cell
       erased with zero CSI, every later block paired within itself and LLR
       signs against the float receiver, at three leads that place the
       first cell at different points of the four-clock acceptance window
   * - ``cellform_rotated_1k``
     - Metric
     - CTRL.CELL_FORM over a rotated QPSK entry that holds every data cell,
       35 dB. Equalized points within 0.5 dB of the float model, CSI per
       symbol within 1 dB of the float model's measured on the decided
       cells, and the MER history within 1 dB of the float model for P2
       symbols and 0 for the data symbols, which have no decided cell
   * - ``signal_loss_frac_1k_gi16``, ``signal_loss_frac_1k_gi128``
     - Metric
     - 1K, Dx 12, 38 dB, frame 2 replaced by noise at the signal power. The
       P1 that brings lock back reads a FRAC within 64 LSB, and every
       symbol delivered from the next two frames lies within 1 dB of the
       float model
   * - ``int_slip_in_symbol_1k``, ``int_slip_in_symbol_late_1k``
     - Metric
     - 1K, guard 1/4, Dx 3, Dy 4, 256QAM data, 38 dB. The channel carrier
       steps by +1 data carrier 544 and 832 samples after the first guard
       sample of frame 1 symbol 18, so the integer check reads that symbol
       at shift 0 and the next two at +1. Slip of +1 in TRACK_STAT,
       CNT_INT_SLIP, INT_SLIP and ``irq_o``, lock kept, LLR signs of frames
       2 and 3 on at least 0.999 of the cells against the float model fed
       without the step, and the P1s of frames 2 and 3 within 64 LSB of
       FRAC
   * - ``miso_dx24_1k``, ``miso_dx24_1k_gi128``
     - Metric
     - 1K MISO with Dx 24 and Dy 4 at guard 1/32 and 1/128, groups 2
       samples apart, 38 dB, four frames. MER of every symbol with
       equalized cells within 1 dB of the float model, the acquisition
       frame included, and LLR signs on at least 0.9999 of the cells
   * - ``p1_decode_1k_gi4_188``
     - Metric
     - 1K, guard 1/4, Dx 3, Dy 4, a 0 dB echo 188 samples late, 35 dB, 12
       frames. Every P1_LAST read decoded with the sent S1 and S2 at a
       metric of at least 0.5, CNT_P1_LOW and CNT_P1_MISS 0, and lock from
       the first P1 (CNT_FRAMES equal to the frames sent)
   * - ``p1_decode_2k_gi4_461_*`` (six draws, two on the Small build)
     - Metric
     - 2K, guard 1/4, a 0 dB echo at 461 samples in several phases, with
       and without a carrier offset of up to 0.4 carriers, on P1 carrier
       maps in runs and gaps of 1 to 6 carriers (``tables.p1_map``), with
       the checks of ``p1_decode_1k_gi4_188`` and every window in the zone
   * - ``p1_decode_8k_gi4_1000``, ``p1_decode_8k_gi4_1843``,
       ``p1_decode_1k_gi8_100``
     - Metric
     - A 0 dB echo at 1,000 and 1,843 samples at 8K guard 1/4 and at 100
       samples at 1K guard 1/8, with carrier offsets, on run-and-gap P1
       maps, with the checks of ``p1_decode_2k_gi4_461_*``
   * - ``p1_frac_echo_2k_gi4_461``, ``p1_frac_echo_2k_gi4_461_neg_small``
     - Metric
     - 2K, guard 1/4, a 0 dB echo at 461 samples, carrier offset +0.35 and
       -0.353 carriers, NCO_FREQ 0. FRAC of the first P1 of TRACK within
       4,000 LSB (Interface section 6.5), and every symbol of the first
       frame after acquisition within 0.5 percent of the cells and 1 dB of
       MER of the same symbol in frames 2 and 3 (``first_frame``)
   * - ``int_echo_1k_gi4_188_*`` (five draws)
     - Metric
     - 1K, guard 1/4, a 0 dB echo at 188 samples, carrier offset -0.272
       carriers, on the team continual pilot table and on four tables drawn
       by its rule (``tables.cp_draw``) where the powers of the earlier
       check meet a false slip. CNT_INT_SLIP and INT_SLIP 0, lock kept, and
       LLR signs on at least 0.99 of the cells against the float model
   * - ``loss_echo_1k_gi128_d1`` to ``_d6``
     - Metric
     - 1K, guard 1/128, Dx 24, a 0 dB echo 4 samples late in six phases, 34
       dB, +50 ppm and a carrier ramp. No LOSS or LOCK_LOST, CNT_LOSS 0,
       every symbol delivered and MER within 0.5 dB of the float model
   * - ``loss_draw_1k_gi128_m292_s1``, ``_s2``, ``_s4``
     - Metric
     - The channel of ``loss_echo_1k_gi128_d1`` with the carrier ramping
       from -0.038 carriers and the echo at -2.92 rad, three noise seeds,
       with its checks
   * - ``drift_32k_gi32_p50``
     - Metric
     - 32K, guard 1/32, Dx 12, L_data 12, one path at 37 dB, +50 ppm and a
       carrier ramp over four frames. Lock from the first P1 (a data symbol
       of frame 0, STATUS in TRACK and CNT_GUARD_FAIL 0 at frame 1 symbol
       0), every symbol of frames 1 to 3 delivered, and the ratio over
       frames 2 and 3 within 10 ppm of the offset (``ratio_pull``). The
       timing loop takes about 30 symbols to settle from 50 ppm, so the
       cells are checked in frame 3: every equalized symbol at 27 dB or
       more (``mer_floor``) and MER and LLR signs against the float model
   * - ``window_echo_2k_1_4_d1`` to ``_d4``, ``window_echo_small_2k_1_4_d1``
       to ``_d4``
     - Metric
     - 2K, guard 1/4, a 0 dB echo at 461 samples in four phases, both
       builds. Every window in the zone from the first, the first window of
       every searched grid within a quarter of the zone width of its middle
       (``searched_middle``), MER and LLR signs from frame 1
   * - ``window_weak_small_2k_1_4_d1`` to ``_d3``
     - Metric
     - Small, 2K, guard 1/4, the echo at 461 samples 10 dB down, five
       frames of readings, with the checks of ``window_echo_2k_1_4_d1``
   * - ``window_weak_small_2k_1_8_d1``, ``_d2``,
       ``window_weak_small_8k_1_4_d1``, ``_d2``
     - Metric
     - Small, the echo 10 dB down at 90 percent of the guard at 2K guard
       1/8 and 8K guard 1/4, with the checks of
       ``window_weak_small_2k_1_4_d1``
   * - ``wzone_2k_1_4_461_p556_c229``, ``wzone_1k_1_4_214``,
       ``wzone_small_2k_1_8_230_dy2``
     - Metric
     - A 0 dB echo near the guard length at RATIO 1.12 on run-and-gap P1
       maps: 2K guard 1/4 at 461 samples, 5.56 rad and +0.229 carriers,
       1K guard 1/4 at 214 samples, and Small 2K guard 1/8 with Dx 6 and Dy
       2 at 230 samples. The map and seed of each give a P1 end that leads
       or lags the earliest path. Every window in the zone from the first,
       the first window of every searched grid within a quarter of the zone
       width of its middle, LLR signs from frame 1
   * - ``wzone_weak_small_2k_1_4_461_p245``
     - Metric
     - Small, 2K, guard 1/4, the echo at 461 samples 10 dB down, six frames
       with at least 8 delay profiles that placed the window
       (``profiles``), with the checks of ``wzone_1k_1_4_214``
   * - ``p1_echo_top_small_2k_432``, ``p1_echo_top_2k_461_c229``
     - Metric
     - 2K, guard 1/4, a 0 dB echo at 432 samples and phase pi on the Small
       build over eight frames, and at 461 samples, 5.56 rad and +0.229
       carriers on the Large build over four. P1_LAST0 to P1_LAST2,
       CNT_P1_LOW and CNT_P1_MISS read after every P1 and never cleared.
       Every P1 decoded, both counters 0 at every read, and every P1 end
       within 16 samples of the P1 end of the earliest path
       (``p1_path_end``, Interface section 9.3), with the checks of
       ``p1_decode_2k_gi4_461_*``
   * - ``track_gate_2k_p50``, ``track_gate_8k_p50``
     - Metric
     - 2K and 8K, guard 1/4, +50 ppm, with the checks of the long
       ``track_gate_16k_*`` cases
   * - ``<case>_small``
     - As the case
     - Fourteen Large cases run again on the Small build (``TB_ALSO_SMALL``
       in ``dv/tb/tb.mk``)

The long runs below sit outside ``make test`` (``dv/tb/long.mk``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Runs
   * - ``make test-sfn-echo-long``
     - ``sfn_echo_32k_frames``: use case 1 over several 32K frames
   * - ``make test-track-200``
     - ``track_ramp_8k_200``: 200 symbols at 8K with the ramp and 50 ppm
   * - ``make test-sfn-late-32k``
     - ``sfn_late_lock_32k``: 32K, Dx 12, guard 1/16, locked on the later
       of two equal paths 1,843 samples apart, window in the zone from the
       first symbol and MER of frame 1 (R3-3)
   * - ``make test-profile-axis-32k``
     - ``weak_echo_axis_32k``: 32K, guard 19/128, Dx 6, a path 10 dB down at
       0.8 of the guard (R3-4)
   * - ``make test-track-edge-32k``
     - ``track_window_before_p1_32k``: 32K, guard 19/128. WIN_TIMING and
       WIN_METRIC read before and after the last tracking window before the
       P1s of frames 1 and 2 must differ, so that window is published
       (R3-18)
   * - ``make test-drift-32k``
     - ``drift_32k_gi32_m50``, ``drift_32k_gi128_p50`` and ``_m50``: the
       checks of ``drift_32k_gi32_p50`` at -50 ppm and at guard 1/128 with
       Dx 24
   * - ``make test-loss-draw``
     - ``loss_draw_1k_gi128_m292_s3`` and ``_s5`` to ``_s8`` (five more
       noise seeds of the echo at -2.92 rad) and ``loss_draw_1k_gi128_p01`` to ``_p12``
       (the echo every 30 degrees from -165 degrees, one seed each), with
       the checks of ``loss_echo_1k_gi128_d1``
   * - ``make test-acq-sweep``
     - Use case 2: cold acquisition over FFT size, guard, pilot geometry,
       constellation and ratio, with the share of cases within two frames
       and every miss printed
   * - ``make tb-run-<case>``
     - Long draws of the cases above: ``p1_decode_2k_gi4_461_draw01`` to
       ``_draw12``, ``int_echo_1k_gi4_188_*`` (17 draws of echo phase and
       continual pilot table), ``track_gate_16k_p50``, ``_m50`` and
       ``track_gate_small_16k_p50``, ``_m50`` (16K, guard 1/4, +-50 ppm over
       four frames: the resampler ratio fitted from the slot ticks within
       10 ppm of the offset (``ratio_pull``), MER against the sent points
       (``mer_floor``) and LLR signs of frames 2 and 3),
       ``track_gate_32k_p50``, ``_m50``, ``track_gate_32k_gi128_p50`` and
       ``_m50`` (the same at 32K guard 1/4 and 1/128),
       ``p1_decode_32k_gi128_230`` (use case 1's echo on the P1), and
       ``window_ppm_8k_1_4_p50``, ``_p50_d2`` and ``_m50`` (8K, guard 1/4,
       256QAM, +-50 ppm and a ramp over 200 symbols, with
       ``searched_middle`` and the cell checks)
   * - ``make test-wzone-long``
     - Draws of the ``wzone_*`` cases over echo phase, carrier offset and P1
       map, and ``wzone_weak_small_2k_1_4_461_*`` over eight more phases of
       the echo 10 dB down
   * - ``make test-long``
     - All of the above
   * - ``make p1-frac-echo``
     - FRAC of P1_LAST under a 0 dB echo (Interface section 6.5). The P1
       bench sweeps the echo delay from 1 to 8,192 samples in four or eight
       phases, with the data and P2 symbols of every FFT size around each
       P1, and prints the largest FRAC per delay range against its bound.
       The long cases ``frac_echo_1k_gi4``, ``frac_echo_2k_gi4`` and
       ``frac_echo_8k_gi4`` read P1_LAST1 in TRACK against the same bounds.
       The target fails when a run does not complete, a bound is exceeded
       or a TRACK case fails

Every top-level case also runs the ISI-free-zone check
(``zb_model.check_window``). A monitor logs every window command and slot
tick, the check places each delivered window on the transmitter timeline
from the documented latencies, and fails the case when a window leaves the
zone (one sample of tolerance) or a move differs from the placement rule of
the window control section. The rule holds from the first delivered symbol,
with no allowance for windows before the first placement (R3-1). The zone of
a symbol is formed from the paths on air during it and the symbols next to
it, so a path that starts or changes its gain during the run counts only
from then on. The windows from such a change to the next move of the window,
at most to the end of the next frame, are reported apart, because only the
next delay profile can follow the change (Window Control, section 7.6).

When the bank is committed before CTRL.RUN with a timed FEF length, the
anchor after each FEF interval continues the grid before it (Window Control,
section 6.4). The first window after the FEF is then not taken as a timer
start, so any change of lead there must follow the placement rule, and a
case that sets ``fef_keeps_window`` requires the lead to be kept exactly.

6 Cover Points
==============

The cover points of the block are listed below, each with the case or check
that reaches it. A point is reached when a case that covers it passes. The
``m_axis`` and APB points also exist as cover properties in
``zb_tb_protocol``.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Group
     - Points
     - Covered by
   * - FFT size
     - 1K, 2K, 4K, 8K, 16K, 32K (32K only in Large)
     - 1K cases today, a cold acquisition sweep for the others
   * - Guard
     - 1/128, 1/32, 1/16, 19/256, 1/8, 19/128, 1/4, and 8 samples
     - 1/128 (8 samples), 1/8 and 1/4 today, the sweep for the others
   * - Pilot geometry
     - (Dx, Dy) of (3, 4), (6, 2), (6, 4), (12, 2), (12, 4), (24, 2),
       (24, 4), (6, 16)
     - (3, 4) today, the sweep for the others
   * - Constellation
     - BPSK, QPSK, 16QAM, 64QAM, 256QAM, equalized-cell form
     - All today (``p2_segments_1k``), more in the sweep
   * - Rotated constellation
     - Each QAM order, one component erased by a deep fade
     - ``rotated_sink_stall`` and a fade case
   * - MISO and extended carriers
     - MISO at Dx 3, 6 and 12, extended carriers at 8K, 16K and 32K
     - ``miso_dx6_dx12`` and the sweep (Large only)
   * - Bandwidth
     - 1.7, 5, 6, 7, 8 and 10 MHz (resampler ratio)
     - The sweep
   * - FEF
     - FEF interval without lock gain, FEF after every frame
     - ``cold_start_fef_every_frame``
   * - Mode change
     - FFT size change between frames, unsupported mode in Small
     - ``fft_size_change_stale_bank``, ``fft_size_change_1k_gi128``
   * - Overflow
     - Sink stall longer than a symbol, overflow flagged, later cells intact
     - ``rotated_sink_stall``, ``p2_16_sink_stall_1k``
   * - Reset in mid-traffic
     - Hard reset, soft reset with a presented beat, first-cycle APB access
       and input transfer after each
     - ``hard_reset_large``, ``soft_reset_large`` and the Small runs
   * - APB error outcomes
     - Unmapped address, write to RO, table read, table write with partial
       PSTRB or word out of range, P1 table write with RUN set, shadow bank
       write while busy, each giving PSLVERR and no effect
     - ``apb_errors_large``, ``apb_errors_small`` (all but the shadow bank
       write while busy, which needs a tracking case)
   * - Output stream
     - Backpressure, ``tlast``, closing beat, aborted beat, erased beat
     - Cover properties in every case
   * - Noise only
     - No lock from noise alone
     - ``noise_only``
   * - Design review
     - Every finding of the design review table
     - Section 5

7 Running
=========

The make targets below build the bench and run the cases. Each build is made
with Verilator (``--binary --timing --assert -Wall``, ``--x-initial unique``,
``--x-assign unique``, ``-CFLAGS -O2``) with warnings fatal, and the bench
waivers are in ``dv/tb/tb.vlt``, each with its reason. Each run passes
``+verilator+rand+reset+2`` and the case seed. Make runs as many jobs as
``nproc`` reports unless ``JOBS`` is given.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Action
   * - ``build-tb-large``
     - Builds the bench on the Large file list into ``build/tb_large``
   * - ``build-tb-small``
     - Builds the bench on the Small file list into ``build/tb_small``
   * - ``tb-run-<name>``
     - Generates one case (when its YAML or the model changed), runs it with
       ``dv/tb/run_case.sh``, runs the metric checker for a metric case, and
       prints one line with the result and the run time
   * - ``tb-sim-<name>``
     - Simulation of a soft-bit run whose checks in ``tb-run-<name>`` wait
       for its equalized-cell companion run
   * - ``test-top``
     - Every case and the three directed tests of the bench on both builds,
       in parallel, then ``N passed, M failed``. It fails if any run failed.

A case whose YAML contains ``build: small`` runs on the Small build. A case
that cannot be generated, a simulation that crashes or exceeds
``TB_TIMEOUT`` seconds (1,800 by default) and a run with no result line all
fail. The metric and window checks of a case run whenever the simulation left
an output file, also after a failed simulation, and every failed check is
reported.

The variables ``TB_FILELIST_large`` and ``TB_FILELIST_small`` select other
file lists than ``rtl/zb_large.f`` and ``rtl/zb_small.f``, and
``TB_BASE_CASE`` selects the base case of the directed tests.

The plusargs of the bench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Plusarg
     - Meaning
   * - ``+case_dir=<dir>``
     - Case directory (required)
   * - ``+out=<file>``
     - Output beat file, ``<dir>/out.hex`` by default
   * - ``+test=<name>``
     - ``case`` (default), ``hard_reset``, ``soft_reset`` or ``apb_errors``
   * - ``+reset_beats=<n>``
     - Output beats before the reset, 100 by default
   * - ``+reset_quiet=<n>``
     - Cycles checked for old traffic after the reset, 20,000 by default
   * - ``+host_trace``
     - Prints every host command with its time

A single case is run by hand as follows::

   make build-tb-large
   PYTHONPATH=dv/model python3 -m zb_model.cases dv/tests/cases/awgn_1k.yaml build/cases/awgn_1k
   build/tb_large/Vzb_tb_top +case_dir=build/cases/awgn_1k +verilator+rand+reset+2

7.1 Known Failures
------------------

``dv/tb/known_failing.txt`` lists the failed checks that are expected of a
run, one check per line, as given in the table below. A run is printed as
``KNOWN`` and does not set the exit code only when each of its failed checks
matches a line of its own and is within that line's figure. A failed check
that is not listed, or is beyond its figure, fails the run. A listed run that
passes is printed as passing with a note that its entries are to be removed,
and ``test-top`` counts such runs. A listed check that passes while another
check of the run fails is named on the run's line.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Field
     - Content
   * - Run
     - Name of the case or bench run
   * - Check
     - Source (``sim``, ``metric`` or ``window``), a colon, and the start of
       the failed clause up to its figure, with every space written as an
       underscore (``metric:MER``, ``metric:recovery:_frame_2_symbol_0_MER``).
       A clause without a figure is given whole
   * - Figure
     - ``>=`` or ``<=`` and the worst value accepted, as printed after the
       check, or ``-`` for a clause given whole
   * - Reason
     - Cause of the failure, the rest of the line

The figures are those measured on the current tree. The simulations are
deterministic for a given seed, so a figure is listed as measured, and any
change of the failure is seen.

8 Status
========

The bench builds on both file lists and runs every case and directed test
listed in section 5. The latest ``make test`` of the tree as it stands gave
204 top-level runs, of which 169 passed and 35 failed on their listed checks
at their listed figures (``dv/tb/known_failing.txt``), 14 of them after
their entries were added from that run. In the bit-true cases every beat
matched ``expect.hex``. The failures group as listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Runs
     - Cause
   * - ``cfo_both_integer_2k``, ``cfo_data_half_2k``,
       ``cfo_data_integer_2k``
     - Regressions since the first windows are placed from the prefix
       difference, which a residual carrier offset disturbs (R3-1)
   * - ``track_ramp_8k``, ``window_move_mid_frame_1k``, ``p1_late_path_32k``
     - Regressions on an earlier merged tree, causes not isolated
   * - ``sfn_echo_32k``
     - The 32K echo case misses its MER after the first-window placement
   * - ``llr_dx12_1k``, ``llr_dx24_2k``, ``cold_acq_2k_rot``
     - LLR signs agree with max-log on the block's own cells, but not with
       the float receiver (R3-13)
   * - ``int_slip_1k``, ``int_slip_m2_1k``
     - P2 symbol 0 of the frame after a removed slip takes the noise
       variance of a symbol equalized from slipped pilots (R3-16)
   * - ``p1_jitter_gi8``, ``miso_8k``, ``signal_loss_1k_gi128``,
       ``lone_dy2_symbol_8k``
     - Symbols whose grid points have no pilot occurrence leave with a zero
       channel (Channel Estimator, section 5.5.1), and the checks still
       count their cells or their MER
   * - ``miso_window_move_1k``, ``miso_8k``
     - MISO cells give no MER, and a mid-frame move costs both receivers
       about 14 dB (R3-19)
   * - ``p1_false_peaks_32k``
     - Frames shorter than the guard search (CR-17)
   * - ``fef_echo_1k_19_256_p90``, ``fef_echo_cells_1k_19_256_p90``
     - Three windows of frame 0 outside the zone at guard 19/256 before
       the first placement (R5-3, R6-13)
   * - ``profile_alias_2k_1_4_p90`` (three phases),
       ``profile_alias_16k_1_4_pre``
     - True paths read and every window in the zone after the first
       profile, but LLR signs of 0.98554 to 0.99746 against the float
       receiver and one 16K symbol 6.3 dB low before any move, causes not
       found (R6-2)
   * - ``p1_echo_1k_gi4_188``
     - One P1 of TRACK under a 0 dB echo at 188 samples still fails its
       decode (R6-3)
   * - ``p1_frac_echo_2k_gi4_461``
     - P2 symbol 0 of the first frame after acquisition is equalized with
       the reset NOISE_VAR
   * - ``window_weak_small_8k_1_4_d1``, ``window_weak_small_2k_1_8_d2``
     - A reading moves the window out of the zone under a 10 dB echo at
       8K, and a first window lies off the middle at 2K guard 1/8
   * - ``fef_echo_1k_19_256_p90``, ``int_echo_1k_gi4_188_p529``,
       ``profile_alias_16k_1_4_pre``, ``profile_alias_2k_1_4_p90_phase2``,
       ``p1_frac_echo_2k_gi4_461``
     - Regressions of the P1 end, slope and window changes, causes not
       analysed
   * - ``miso_dx3_1k``, ``window_move_mid_frame_1k``,
       ``miso_window_move_1k``, ``cold_acq_2k_rot``,
       ``fef_echo_1k_19_128_p90``
     - Small regressions since the P1 fraction reaches the NCO only at the
       acquisition result, and since the first move comes a frame earlier

``make test-sfn-echo-long`` and ``make test-track-200`` were run on the
window control branch before the last merges (section R3-7 of the design
review table). ``make test-acq-sweep`` was last run before the equalizer
fix of CR-48 and stopped after 15 of 23 cases.

9 Formal Proofs
===============

The properties that simulation reaches least easily are proved with
SymbiYosys on small harnesses in ``dv/formal``. Each harness instantiates one
module, reads the RTL with ``read_slang`` and holds the module in reset in
the first clock only, so every later input, resets included, is free. The
RTL is read with ``SYNTHESIS`` defined, which leaves out its concurrent
assertions, and every property is a clocked assertion of one expression or
an immediate assertion. The engine is ``smtbmc`` with Yices, and every task
runs in prove mode (k-induction). Where the induction step needs more than
the stated properties, the harness adds invariants of the module's own
registers, and these are proved in the same run.

``make formal`` runs every harness in its own folder under ``build/formal``,
prints one line per task and fails on any result other than a pass: a
counterexample, an induction that does not close (UNKNOWN), an error and a
run longer than ``FORMAL_TIMEOUT`` (300 seconds) all fail it.

9.1 Harnesses
-------------

The harnesses, what each leaves free or assumes, and the induction length
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 44 16

   * - Task
     - Module
     - Environment
     - Induction length
   * - ``zb_fifo_depth2``, ``_depth3``, ``_depth4``
     - ``zb_fifo``
     - 4-bit words, depths 2, 3 and 4. One pushed word, chosen freely, is
       followed to its pop
     - 8
   * - ``zb_out_stage``
     - ``zb_out_stage``
     - Every input free, soft reset included
     - 6
   * - ``zb_frame_apb``
     - ``zb_frame_apb``
     - The requester follows APB4: an access phase only after a setup phase
       or a wait state, transfer signals held until PREADY. Every read-back
       input carries one free word
     - 4
   * - ``zb_fft_owner``, ``zb_fft_unload``
     - ``zb_fft`` with ``zb_fft_collect``
     - The compute engine, the unload engine and the RAMs are left out, and
       their outputs are free within these rules: the compute is busy from
       the clock after its start until the clock in which it pulses done, the
       unload takes a job only while no set is being unloaded and ends each
       set with done, and neither drives a bank outside those spans. Window
       control meets the input assertions of ``zb_fft_collect`` (sample
       indices count up by one, every command has ``desc.deliver`` = 1, a
       command comes before its start sample, a window starts only after the
       one in collection ends)
     - 12
   * - ``zb_frame_fsm_legal``
     - ``zb_frame_fsm``
     - Every input free
     - 8

9.2 Properties
--------------

The properties of each harness are listed below with their result on the
tree as it stands.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Task
     - Properties
     - Result
   * - ``zb_fifo_depth*``
     - The fill equals the pushed words less the popped ones and never
       exceeds the depth, ``in_ready`` is low exactly when full (no
       overflow), ``out_valid`` is high exactly when not empty (no
       underflow), and the followed word leaves at its turn with its data
       (order)
     - Proved
   * - ``zb_out_stage``
     - A presented beat stays, unchanged, until taken. No beat is taken in
       soft reset, a new beat after the first clock of a soft reset is a
       terminating beat (``tlast`` and abort), and no beat follows a last
       beat taken in soft reset
     - Proved
   * - ``zb_frame_apb``
     - PREADY is low in reset, high in the access phase after a setup phase
       out of reset, and high after one wait state. PSLVERR comes only in a
       completing access phase, gives no command and changes no register,
       reads 0 and is counted. Each row of the PSLVERR table of the
       interface specification gives PSLVERR, a CTRL access never does, and
       a read of a write-only register returns 0 without error
     - Proved
   * - ``zb_fft_owner``
     - While the compute runs, its set is in compute and is neither written
       by the collection nor read by the unload. The collection writes only
       a set in collection, the unload reads only a set in unload, and at
       most one set is in collection and one in compute
     - Proved
   * - ``zb_fft_unload``
     - A set in unload always has its unload running, so at most one set is
       in unload, and the pop of a marker job leaves every computed set
       waiting for its own job
     - Proved
   * - ``zb_frame_fsm_legal``
     - A clear of CTRL.RUN returns the state to IDLE in the next clock.
       Lock and a FEF interval exist only in GUARD or TRACK, the
       parameters-needed state only in TRACK, a descriptor is
       offered only in TRACK or in the clock of its flush, a delivered
       descriptor is never a P1 slot, an anchor comes with a timer stop in
       GUARD, SEARCH always searches, and the fraction steers the NCO only in
       SEARCH. The FFT hold is high only in GUARD or TRACK, in the clock of a
       flush and in the clock after it, which covers a clear of CTRL.RUN in
       TRACK, where the hold stays up for the drop that follows the timer
       stop
     - Proved

9.3 Open Proofs
---------------

No task is open.

The FFT task ``zb_fft_unload`` first ended with a counterexample in which a
marker job, which carries set 0, moved a computed set 0 to unload with no
unload running, so the output stopped. A set now moves to unload only on
the pop of its own data job (design review CR-47).

9.4 Concurrent Twins
--------------------

Every proved property is also a concurrent assertion in the RTL, checked in
every simulation. The twins are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Concurrent assertion
   * - FIFO fill and order
     - ``zb_fifo``: ``fifo_count_range``, ``fifo_no_overrun``,
       ``fifo_ptr_gap`` (the write pointer leads the read pointer by the
       fill, the invariant on which the order proof rests). The order itself
       needs a reference queue, so in simulation it is checked by the
       scoreboards of the benches
   * - Output stage
     - ``zb_out_stage``: ``out_stage_hold``, ``out_stage_take_in_reset``.
       ``zb_ofdm_top``: ``top_m_hold``, ``top_m_soft_term_only``,
       ``top_m_valid_after_term``
   * - APB
     - ``zb_frame_apb``: ``apb_error_without_access``,
       ``apb_ready_after_setup``, ``apb_one_wait``, ``apb_error_command``,
       ``apb_error_no_write``, ``apb_error_read_zero``,
       ``apb_table_read_error``, ``apb_read_only_error``,
       ``apb_table_strobe_error``, ``apb_p1_table_run_error``,
       ``apb_shadow_busy_error``. ``zb_ofdm_top``: ``top_pready_in_reset``
   * - FFT sets
     - ``zb_fft``: ``fft_compute_owner``, ``fft_collect_owner``,
       ``fft_compute_not_collected``, ``fft_unload_owner``,
       ``fft_one_collect``, ``fft_one_compute``, ``fft_one_unload``,
       ``fft_marker_keeps_set``
   * - Frame states
     - ``zb_frame_fsm``: ``lock_only_in_frame``, ``plan_only_in_track``,
       ``plan_deliver_not_p1``, ``acq_and_stop``, ``anchor_with_stop``,
       ``hold_in_frame``. ``zb_frame_ctrl``, on the ports of the state
       machine: ``fsm_stop_to_idle``, ``fsm_param_needed_in_track``,
       ``fsm_fef_in_frame``, ``fsm_search_in_search``,
       ``fsm_frac_in_search``

10 Coverage
===========

``make coverage`` builds the top-level bench on the Large file list with
Verilator's ``--coverage-line`` and ``--coverage-user`` into
``build/cov/build``, runs the selected cases and the six bench tests on the
base case, each in a folder of its own under ``build/cov/runs`` with a copy
of the case inputs, merges the coverage files with ``verilator_coverage``
and prints the report of ``dv/tb/coverage_report.py``. ``COV_SET=short``
selects the representative subset ``COV_SHORT`` of ``dv/tb/coverage.mk``,
and ``COV_CASES`` names any other list. A run that fails in the bench writes
no coverage file and is listed by the report.

Verilator gives a line point to each block of statements in a procedural
block and a branch point to each arm of an ``if`` or ``case``. Continuous
assignments carry no point, so the line figures count procedural code only.
Lines of a constant table (``zb_fft_twiddle_rom``,
``zb_frame_log2_table``) are left out of the unit figures, because each of
them is one table entry, and are printed apart. The figures of a unit count
a line as hit when any instance hit it.

10.1 Covergroups
----------------

The covergroups sit in ``zb_tb_coverage``, which the bench instantiates.
They sample port-level signals of the units and the frame controller's own
wiring by hierarchical reference, and the bench's view of ``m_axis``.
``get_coverage()`` reads 0 in Verilator, so the report counts the bins from
the coverage file. The groups are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Group
     - Sampled
     - Bins
   * - ``cg_mode``
     - Every window command of a delivered symbol
     - FFT size, guard and their cross (42), SISO and MISO
   * - ``cg_pilots``
     - Every such command with a matching bank
     - Dx, Dy and their cross (12), normal and extended carriers
   * - ``cg_cons``
     - Every cell entering the demapper
     - Constellation (BPSK to 256QAM and equalized-cell form) crossed with
       rotation
   * - ``cg_fef``
     - Every FEF event of the frame controller
     - Open (timer stop only) and timed (anchor in the next clock)
   * - ``cg_p1``
     - Every P1 result and every missing P1
     - Found, missing, late (end more than half a guard after the end
       predicted by the last P1 slot), false (decode below threshold)
   * - ``cg_flow``
     - End of every ``m_axis`` stall, every input overflow
     - Stall below 10,000 clocks, stall of at least 10,000 clocks, overflow
   * - ``cg_soft_reset``
     - Rise of the soft reset
     - Frame state IDLE, SEARCH, GUARD, TRACK
   * - ``cg_commit``
     - Every commit write
     - Frame state IDLE, SEARCH, GUARD, TRACK
   * - ``cg_table``
     - Every accepted table write
     - Table (the four P1 tables as one bin) crossed with CTRL.RUN

10.2 Results
------------

The figures below come from ``make coverage`` on the short set, run with
three jobs on the tree before the last merge of the equalizer and window
control changes. 41 runs gave coverage files: the 38 cases of ``COV_SHORT``
less ``p1_false_peaks_32k`` and ``signal_loss_1k``, which fail in the bench
and write none (both are in the known-failing list), and less
``fef_p1_lost_1k``, which was not run, and the six bench tests. The coverage bench was built before the assertion twins of section
9.4 were added, which changes no line or branch point. Line and branch
coverage per unit are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Lines
     - Branches
   * - ``chan_est``
     - 409 of 432 (94.7 %)
     - 274 of 286 (95.8 %)
   * - ``common``
     - 112 of 124 (90.3 %)
     - 115 of 120 (95.8 %)
   * - ``eq_demap``
     - 673 of 680 (99.0 %)
     - 283 of 298 (95.0 %)
   * - ``fft``
     - 332 of 340 (97.6 %)
     - 190 of 194 (97.9 %)
   * - ``frame_ctrl``
     - 585 of 597 (98.0 %)
     - 215 of 236 (91.1 %)
   * - ``input_cond``
     - 71 of 73 (97.3 %)
     - 24 of 26 (92.3 %)
   * - ``p1_detect``
     - 291 of 297 (98.0 %)
     - 302 of 306 (98.7 %)
   * - ``pilot_track``
     - 147 of 151 (97.4 %)
     - 189 of 192 (98.4 %)
   * - ``top``
     - 25 of 25 (100 %)
     - 12 of 12 (100 %)
   * - ``window_ctrl``
     - 398 of 426 (93.4 %)
     - 311 of 330 (94.2 %)
   * - All units
     - 3,043 of 3,145 (96.8 %)
     - 1,915 of 2,000 (95.8 %)

Of the constant tables, 2,111 of the 4,102 twiddle entries and 133 of the
134 log2 entries were read. 90 of the 138 covergroup bins were hit.

10.3 Bins Not Hit
-----------------

The bins that no run of section 10.2 hit are listed below with the reason.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bins
     - Reason
   * - ``cg_mode``: 32K, and 32K crossed with every guard
     - The 32K case of the short set fails in the bench and writes no
       coverage file. ``sfn_echo_32k`` and ``throughput_32k`` were not run
       with coverage. 32K with guard 1/4 is not a mode of the specification
       (S2 groups 5 and 7)
   * - ``cg_mode``: 16K with every guard but 1/128
     - The only 16K case run with coverage is at guard 1/128
   * - ``cg_mode``: 1K with 19/128, 2K with 1/128, 1/16, 19/256 and 1/4,
       4K with every guard but 1/16, 8K with every guard but 1/32
     - No case of the short set has these modes. ``guard_echo_1k_19_128_*``
       reaches 1K with 19/128 and the acquisition sweep reaches more, neither
       run with coverage
   * - ``cg_pilots``: Dy 16, Dx 3 with Dy 2, Dx 24 with Dy 2
     - Dy 16 is reached only by the acquisition sweep, not run with
       coverage. No case has Dx 3 or 24 with Dy 2
   * - ``cg_pilots``: Dx 3, 12 and 24 with Dy 16
     - Not a pilot geometry of the specification, refused at commit
   * - ``cg_pilots``: extended carriers
     - No top-level case uses extended carriers (a case is needed)
   * - ``cg_cons``: BPSK and equalized-cell form rotated
     - Rotation applies to QPSK to 256QAM only
   * - ``cg_soft_reset``: SEARCH, GUARD, TRACK
     - The build of section 10.2 sampled the state in the clock the soft
       reset took effect, which is always IDLE. The state of the clock
       before is now sampled, and has not been run. ``soft_reset_large``
       resets in TRACK, and no case resets in SEARCH or GUARD
   * - ``cg_commit``: SEARCH, GUARD
     - Hosts commit before CTRL.RUN or in the parameters-needed state of
       TRACK. No case commits during acquisition
   * - ``cg_table``: P1 tables while running
     - Refused with PSLVERR, so never an accepted write (``apb_errors``
       checks the refusal)
   * - ``cg_table``: MISO_REF while running
     - No case loads the second-group signs after CTRL.RUN

11 Mutants
==========

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of ``rtl/``, ``dv/``, ``sw/`` and the Makefile and runs the row's unit
target there. A failing target kills the mutant. A build error, a line that
no longer matches and a run past the time limit are reported as such and
never count as a kill. ``MUTANT_IDS`` selects rows by id (for example
``MUTANT_IDS=70-81``). A row finds its line by its number, or by its text
where that text occurs once in the file. Runs of blanks compare as one, so
a line that the formatter only realigned keeps its row, and a row whose
text occurs more than once must carry the exact line number.

A surviving row listed in ``dv/mutants/proofs.tsv`` is then checked by eqy.
Its config reads the unmutated sources as gold and the mutated copy as
gate, and the row counts as proved only when eqy proves every partition
equivalent within 900 s. The registers whose reset value or update differs
are kept out of the match points, so they are proved together with the
logic that reads them. Asynchronous resets are modelled as synchronous
(``async2sync``), and the proof shows that every gate output equals the
gold output wherever the gold output is defined, which is from its first
reset on. A row can also be waived with a written argument in
``dv/mutants/waivers.tsv`` (at most two rows), or listed with the test it
still needs in ``dv/mutants/known_survivors.tsv``. Both lists excuse a
survivor only, never a build error, a lost line or a time-out.

``dv/mutants/draw_mutants.py --total 50`` brings the table to 50 rows shared
among the eight units in proportion to their size, counted in lines of
logic without comments, blank lines and constant tables. Rows already in
the table whose line still applies count towards their unit's share, and
half of each share is control logic. The lines of each unit and kind are
drawn with ``shuf`` from a seeded random source, and each line gets the
first operator of the fixed list that applies to it. A row leaves the table
only when it does not build, and a later draw only adds rows.

11.1 Rows That Left and Came Back
---------------------------------

Fifteen rows left the table on earlier trees, twelve of them because the
runner no longer found their line and three because they did not build.
None of them had been shown to survive. The twelve came back as rows 70 to
81, each with its old fault on the line that does the same job on the tree
as it stands, and they are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 14 56 8

   * - Old row
     - Unit
     - Line and why it was lost
     - New row
   * - 3
     - ``frame_ctrl``
     - Reset of the APB ready register. The line moved and its text is not
       unique
     - 70
   * - 6
     - ``fft``
     - Claim of a free collect set. The speculative window path changed the
       line, and its removal restored the old text
     - 71
   * - 7
     - ``eq_demap``
     - Slot of the output beat. Only the column alignment changed
     - 72
   * - 10
     - ``window_ctrl``
     - Reset of the sample register block of the guard correlator. The line
       moved and its text is not unique
     - 73
   * - 13
     - ``frame_ctrl``
     - FFT drop set by a FEF. The drop lines of each action became one drop
       expression that is registered in ``fft_drop_q``, so the new row
       forces that register to 0 and removes every drop cause, not the FEF
       one alone
     - 74
   * - 23
     - ``chan_est``
     - Sum of the tap products of frequency interpolation, now a sum of
       three registered products (the first addition is made a subtraction)
     - 75
   * - 28
     - ``frame_ctrl``
     - Clear of the FEF flag at an acquisition or retime. The line moved and
       its text is not unique
     - 76
   * - 36
     - ``window_ctrl``
     - Lead of the anchored window. The anchor path was registered, and
       ``anchor_gap_q`` now takes the difference
     - 77
   * - 41
     - ``window_ctrl``
     - Imaginary part of the conjugate product, moved to ``zb_guard_pipe``
       when the guard correlator was split
     - 78
   * - 44
     - ``window_ctrl``
     - End of the peak-bin search, moved to ``zb_guard_track_eval`` when the
       guard correlator was split
     - 79
   * - 55
     - ``chan_est``
     - Positive limit of the time interpolation blend. The line moved when
       the channel estimator was split and its text is not unique
     - 80
   * - 63
     - ``window_ctrl``
     - Second-pass read address of the delay profile, which now serves the
       choice state as well
     - 81

Rows 17 (``eq_demap``, rounding width of the LLR product), 35
(``chan_est``, width of the linear weight) and the first row 43
(``frame_ctrl``, S2 mode field) were applied again on the tree as it
stands, and each still stops the build on Verilator width warnings, so they
stay out. The id 43 was given later to an input conditioning row, so it
names two faults in the history of the table.

Each row that left was followed by a draw for its unit's share: row 31 for
row 28, row 32 for row 17, rows 33 to 37 for row 7 and grown shares, rows
38 to 41 for rows 3, 13 and 23, rows 42 and 43 (a new seed) for row 6, rows
61 and 62 for row 55, rows 63 to 65 for rows 41 and 44, rows 66 and 67 for
row 36 and rows 68 and 69 for row 63. Rows 43 to 60 were drawn (seed
``zabrze-50``) to bring every unit to its share of 50. The returned rows
are kept beside these draws, so several units now hold more rows than
their share.

Three rows were rewritten on a changed line before this table was checked
again: row 1 when its state test became the ``track`` signal (the same
dropped negation of ``active_valid``), row 25 when the decode deadline
comparison moved from ``miss_due`` in ``zb_frame_fsm`` to ``anchor_due_o``
in ``zb_frame_p1_check``, and row 36 when ``td_idx_q`` was renamed
``fft_idx_q``. Rows 11, 29 and 33 moved to ``zb_frame_plan.sv`` with their
text unchanged. Every other row only followed its line, and every line
number in the table is that of the tree as it stands.

11.2 Shares
-----------

The shares on the tree as it stands are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 12 16 32

   * - Unit
     - Lines of logic
     - Share
     - Rows
     - Control, data
   * - ``input_cond``
     - 286
     - 1
     - 1
     - 0, 1
   * - ``p1_detect``
     - 2,200
     - 6
     - 8
     - 5, 3
   * - ``window_ctrl``
     - 3,798
     - 11
     - 16
     - 9, 7
   * - ``fft``
     - 1,576
     - 4
     - 6
     - 3, 3
   * - ``pilot_track``
     - 1,510
     - 4
     - 4
     - 2, 2
   * - ``chan_est``
     - 2,956
     - 8
     - 11
     - 5, 6
   * - ``eq_demap``
     - 2,901
     - 8
     - 10
     - 6, 4
   * - ``frame_ctrl``
     - 2,770
     - 8
     - 11
     - 7, 4

The table holds 67 rows, 37 of them in control logic.

11.3 Results
------------

A clean-clone ``bash .ci/run`` on the tree as it stands ran all 67 rows in
``make mutants``: 63 killed and 4 proved equivalent by eqy (rows 12, 34,
69 and 80), with none waived, none listed as a known survivor and none
undecided. The mutant part took about 45 minutes on eight cores. The twelve
returned rows (70 to 81) are all decided: rows 70 to 79 and 81 are killed
by tests that existed before, and row 80 is proved.

The rows that survived on the tree before and how each is now decided are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Row
     - Unit
     - Decided by
   * - 12
     - ``chan_est``
     - Proved by ``m012.eqy`` on ``zb_ce_freq_interp``, SAT induction of
       depth 4, about 2 minutes alone. ``read_last_q`` is read only ANDed
       with ``read_valid_q``, which resets to 0. The config fails on the
       reset value of ``op_last_q`` and on a changed step compare
   * - 34
     - ``frame_ctrl``
     - Proved by ``m034.eqy`` on ``zb_frame_mer``, induction of depth 4,
       under one minute alone. ``err_zero4_q`` is read only while
       ``valid4_q`` is high. The config fails on the reset values of
       ``valid4_q`` and ``valid5_q``
   * - 45
     - ``window_ctrl``
     - Killed by the placement jobs ``count_128`` and ``count_127``: ten equal
       paths cut to exactly the quality count of 128 values place nothing,
       and at 127 values the window is placed
   * - 46
     - ``window_ctrl``
     - Killed by ``run_conv_stop``: a frame start alone and a timer start
       alone during the sample conversion each end the job without a
       placement
   * - 50
     - ``fft``
     - Killed by the butterfly checks of ``zb_fft_parts_tb``: a rounded
       result of exactly +32767 is not a clip
   * - 64
     - ``window_ctrl``
     - Killed by the guard tracking case ``1k_16_ideal``, whose first windows
       and loss sums saturate together, so the loss step and the publish
       step end in one clock
   * - 65
     - ``window_ctrl``
     - Killed by ``miso_ref_moved``: after a MISO frame start has set the
       reference, the move of the next job is Dt - Dr
   * - 69
     - ``window_ctrl``
     - Proved by ``m069.eqy`` on ``zb_delay_profile``, induction of depth 2
       and PDR (unbounded) on the partitions that hold the flag, under one
       minute alone. The ready flag is read only in the limit state after a
       clock that loads it from ``prefix_valid_i``. The config fails when
       the limit state loads a constant instead
   * - 80
     - ``chan_est``
     - Proved by ``m080.eqy`` on ``zb_ce_time_interp``, bitwuzla induction
       of depth 2 on the blend partition and SAT induction of depth 4 on
       the rest, about 160 s alone. Every blend weight is below one, so the
       blend never reaches its positive limit. The config fails with the
       fault on the LS limit

No row is waived and none is listed as a known survivor.

12 Gate-Level Checks
====================

The synthesized netlists are simulated with the standard-cell models of the
PDK (``sg13g2_stdcell.v`` and its UDPs) and the SRAM macro models
(``sg13g2_sram/verilog``, functional form with ``FUNCTIONAL`` defined), read
where the PDK installs them. ``make -C syn gate`` runs the checks below and
fails when any of them does not pass. The benches are in ``dv/gate/`` and the
make rules in ``syn/gate.mk``.

12.1 Reset From X
-----------------

``zb_gate_xcheck_tb`` runs one netlist in Icarus Verilog. No register or SRAM
word has an initial value, so every state bit starts at X. The clock runs at
64 MHz, every reset input falls 1 ns into the run and is released on a falling
edge 8 cycles later, and every other input is held at 0. From 8 cycles after
the release the bench checks for 64 cycles that every one-bit output and every
status output is 0 or 1. Where the netlist has an APB port it then reads
STATUS and checks that PREADY rises within 64 wait states and that PRDATA and
PSLVERR are known. The ports, the idle values and the list of checked outputs
are written from the netlist header by ``zb_gate_ports.awk``, which gathers
the one-bit ports of a split Yosys bus back into a vector.

The check runs on the flat top of each build (``build/synth/<build>/flat/
netlist.v``, made by the flat synthesis when it is missing or older than the
RTL) and on the final netlist of every unit layout
(``build/pnr/<unit>_<build>/results/ihp-sg13g2/<unit>_<build>/base/6_final.v``)
that exists. ``GATE_LAYOUTS`` can name the layouts that must be there, and a
named layout without its final netlist fails. A compile error, a run past
``GATE_TIMEOUT`` seconds (900 by default) and a run without a result line
also fail. On the flat top the checked outputs are ``s_axis_tready_o``,
``m_axis_tvalid_o``, ``m_axis_tlast_o``, ``pready_o``, ``pslverr_o`` and
``irq_o``.

12.2 Top-Level Case on the Netlist
----------------------------------

The bench of section 1 is built in Verilator around the flat netlist of a
build, with the case ``p1_to_llr_1k_ideal`` (``GATE_CASE``), the shortest
bit-true case with an ideal channel that delivers cells (246,567 input
samples, 1,802,685 cycles at most). ``zb_gate_top.sv`` places the renamed
netlist behind the RTL ports of ``zb_ofdm_top``. The netlist keeps no
internal names, so the window monitor is given constant zeros and the cover
points are left out (``zb_gate_coverage.sv``), and the window check of the
case is not run. The run passes when the bench prints its pass line, which
needs every output beat equal to the model's. The ``$recrem`` checks of the
flop models are ignored by Verilator, which would leave every flop held in
reset, so ``zb_gate_recrem.sv`` binds the reset pin of each flop model to its
delayed reset.

The bench does not compile in Icarus, whose parser rejects the default
clocking block of ``zb_tb_protocol`` and a task argument list of
``zb_tb_reset``.

12.3 Results
------------

The results below were measured with ``make -C syn gate`` on the flat
netlists made before the last change to the guard CORDIC and lag pick of
window control, on a shared machine. The top-level case on the netlist was
not run to the end, and no unit layout had a final netlist. Compile and run times are wall-clock seconds.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Check
     - Result
     - Figures
   * - Flat Small, reset from X
     - Pass
     - 599,946 cells, 6 outputs known over 64 cycles and STATUS read,
       compile 98 s (5.9 GB), run 59 s (2.2 GB)
   * - Flat Large, reset from X
     - Pass
     - 627,737 cells, 6 outputs known over 64 cycles and STATUS read,
       compile 67 s (6.1 GB), run 75 s (2.3 GB)
