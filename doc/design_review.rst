==============================
Zabrze-OFDM Design Review Table
==============================

1 Scope
=======

The architecture was reviewed before unit design by reviewers who had no part
in it and who received only the requirements and the plan. A second reading
of the plan added the cases R2-1 to R2-6. Every case below was worked through
the plan step by step and held for the plan as it then stood. The fix column
gives the rule that the specification now contains, and the last column names
the test or run that must cover it. Where that test does not run yet, the
status says so.

2 Findings
==========

The table lists each failing case, its severity, the fix and the covering
test with its present status.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - DR-1
     - Cold start at 32K with one P2 symbol. The guard is known only one
       symbol after the P2 window opened, so frame 1 gives no L1 and a commit
       that waits for the next P1 delays data to frame 3.
     - High
     - SISO or MISO comes from S1. With no matching committed bank, P1 and P2
       are delivered and data symbols are not. A matching commit in that
       state takes effect at the next symbol boundary of the current frame,
       and time interpolation restarts there.
     - Top-level case ``cold_start_1k`` (commit after a received P2) runs
       and fails, listed as a known issue. ``p1_to_llr_1k_ideal`` commits
       before the first P1 and passes. The two-frame measurement is not
       written yet.
   * - DR-2
     - Cold start at 8K with reset-default parameters. The P1 of frame 2 is
       predicted from the wrong L_data, missed, and frame 2's P2 is windowed
       as data.
     - High
     - In the parameters-needed state data symbols are sequenced open-ended,
       the P1 detector searches continuously, and the next valid P1 ends the
       frame. The windowed P1 check is used only with a matching bank.
     - ``cold_start_stale_defaults``. Not written yet.
   * - DR-3
     - 32K, guard 256, a 0 dB echo at 230 samples. Re-timing from every P1
       moves P2 and the first data symbols outside the ISI-free zone.
     - High
     - In TRACK the symbol grid is carried across P1 by the window timer and
       the detected P1 end only selects the boundary. From the first window
       placed by a delay profile, the window never leaves the ISI-free zone.
     - ``sfn_echo_32k`` with the ISI-free-zone checker. Not written yet.
   * - DR-4
     - PP7 (Dy 4). Readers of the last data symbols run after the next frame's
       P2 and first data symbol are written and lose the occurrences they
       interpolate between. At 1K, P2 n+2 overwrites P2 n's pilots.
     - High
     - Time interpolation runs on the reader side. The pilot store holds one
       past occurrence per grid carrier, written only by the reader. The
       future occurrence is read from the later symbol's slot.
     - ``fc_backpressure_1k`` (frame-closing symbol at 40 percent sink
       ready, bit-true) passes, and the channel estimator bench covers the
       frame-closing symbol and markers. ``doppler_frame_end`` and
       ``p2_16_sink_stall_1k`` are not written yet.
   * - DR-5
     - An 8K bank stays in use when the next P1 signals 32K, so 100 symbols
       are sequenced with the wrong geometry and delivered as valid.
     - High
     - Each bank records FFT size, guard group and SISO or MISO and takes
       effect only at a P1 whose mode matches. A valid T2 P1 found before the
       predicted frame end ends the frame.
     - ``test-frame`` covers a mode change and bank matching at the unit.
       ``fft_size_change_stale_bank`` at the top is not written yet.
   * - DR-6
     - 16K rotated 64QAM, a sink stall drops the rest of the frame. The last
       cell of the last kept symbol waits for a Q component that never comes.
     - High
     - End-of-frame and drop markers travel in band. Pending cells of an open
       block are demapped with the missing component at zero CSI, flagged as
       erased, and the symbol is closed with tlast.
     - ``test-eq_demap`` covers a marker inside an open rotated block
       (erased flag, zero CSI). ``rotated_sink_stall`` at the top is not
       written yet.
   * - DR-7
     - MISO with Dx 6. The P2 seed gives H1+H2 where the data pilots give
       H1-H2, and the P2-to-data phase step is off by 45 degrees.
     - High
     - H1 and H2 are separated on the P2 grid and recombined with each grid
       carrier's data-symbol sign. The phase step uses carriers whose sign
       agrees in both symbols (see R2-5).
     - ``miso_dx6_dx12``. Not built yet.
   * - DR-8
     - Soft reset while a beat waits on a stalled sink, and an APB write in
       the first cycle after rst_ni rises.
     - Medium
     - A presented beat stays until accepted and one terminating beat with
       tlast and the aborted flag closes the symbol. PREADY and both stream
       ports are gated by the synchronized reset.
     - ``hard_reset`` and ``soft_reset`` of the top-level testbench on both
       builds (sink stalled, first-cycle access). Pass.
   * - DR-9
     - 1K with an 8-sample guard. A single-port transform and search take
       7,500 to 12,700 clocks, longer than one symbol, and part A can be
       overwritten while the decode waits.
     - Medium
     - Four-bank aux transform at one radix-4 butterfly per clock, decode
       within 5,000 clocks of the P1 end, post-P1 symbols computed only after
       the decode confirms the mode (see R2-6), and no delay-profile job near
       an expected P1.
     - Decode latency measured by ``test-p1`` (at most 4,372 clocks).
       ``fft_size_change_1k_gi128`` and ``p1_during_profile_job`` are not
       written yet.
   * - DR-10
     - 10 MHz with the down-converter at exactly 1/T and a receiver 50 ppm
       slow. Outputs land 2 to 3 clocks apart.
     - Medium
     - Nominal ratio at least 1.001, tracking at most 500 ppm, so the
       resampler never interpolates. The spacing is asserted.
     - Spacing assertion in input conditioning, in every test.
       ``ratio_min_1k`` (ratio 1.001, no tracking) passes. The largest
       tracking excursion waits for the timing loop.
   * - DR-11
     - P2 carries L1-pre in BPSK, then L1-post in another constellation, then
       data. One P2 constellation per bank delays L1-post by a frame.
     - Medium
     - A per-frame segment table of up to 16 entries walked by a running cell
       counter, with defaults before any commit.
     - ``p2_segments_1k`` (BPSK L1-pre, 16QAM L1-post, data segment, a data
       symbol across two segments, bit-true) passes.
   * - R2-1
     - 32K, guard 2,048, two equal paths 1,843 samples apart. Noise makes the
       late path's P1 peak win, and the detected end is 1,843 samples late,
       outside the half-guard acceptance, so acquisition restarts.
     - High
     - A detected P1 end is accepted within one guard plus the P1 detector's
       stated timing error of the timer's boundary, and the timer's boundary
       is kept. Acquisition restarts only outside that range.
     - Acceptance within G + 32 samples is built and covered by the state
       machine section of ``test-frame``. ``p1_late_path_32k`` and
       ``p1_jitter_gi8`` at the top are not written yet.
   * - R2-2
     - 32K, Dx 12, equal paths 1,843 samples apart. Locked to the late path,
       the grid sees delays of -1,843 and 0, which fixed taps for 0 to 2,048
       alias to +888, and the unload ramp keeps that reference.
     - High
     - Before frequency interpolation the grid values are rotated by a ramp
       that centres the measured delay profile in the taps' passband, and the
       ramp is removed from the interpolated channel. Stored references are
       unchanged.
     - ``sfn_late_lock_dx12``. Not built yet. The rule is stated in the
       channel estimator datapath section (rules for later functions).
   * - R2-3
     - Cold start at 32K with a commit during frame 2. The bank starts at data
       symbol 5 while the cell counter still stands at the end of P2, so the
       segment and rotated-block boundaries are four symbols late.
     - High
     - Every descriptor carries the frame-cell index of its first data cell,
       computed from the bank's cells per symbol, and the demapper loads its
       counter from it. Rotated partners from before the start are erased.
     - Descriptor ``cell_base`` is built. ``test-frame`` checks it in every
       plan and ``test-eq_demap`` (case ``frame_1k``) loads the counter from
       it. ``mid_frame_commit_segments`` at the top is not written yet, and
       the erasure of rotated partners from before the start is not built.
   * - R2-4
     - 32K, one P2, a FEF after every frame, no bank. GUARD consumes P2, the
       next P1 falls off the grid because the FEF length is unknown, and P2
       is never received.
     - High
     - In the parameters-needed state a valid T2 P1 of unchanged mode
       re-anchors the symbol grid, keeping guard and carrier offset, so its
       first P2 is processed.
     - The re-anchor is built and covered by the anchor sections of
       ``test-frame`` and ``test-window``. FEF sequencing is not built, so
       ``cold_start_fef_every_frame`` is not written yet.
   * - R2-5
     - MISO, Dx 6, Dy 2, one P2. Every pilot shared by P2 and data symbol 1
       has opposite second-group signs, so the sign-agreement rule leaves the
       phase sum empty.
     - High
     - H1 and H2 are separated on the P2 grid and recombined with the data
       symbol's pilot signs, and that recombined P2 reference enters the
       differential sum at every shared pilot.
     - ``miso_dx6_dy2_phase``. Not built yet (MISO).
   * - R2-6
     - TRACK with a matching bank, an impulse burst destroys one P1. The FFT
       waits for a decode that never comes, both sets fill, and the frame is
       lost to an input overflow although the sink was ready.
     - Medium
     - If no valid P1 has been decoded by the decode deadline (5,000 clocks
       after the predicted P1 end), the FFT is released with the previous
       mode and bank, and a missing P1 is counted.
     - The release at the deadline is built and covered by the state machine
       section of ``test-frame``. ``p1_lost_burst`` at the top is not written
       yet.
