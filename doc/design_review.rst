===============================
Zabrze-OFDM Design Review Table
===============================

1 Scope
=======

The architecture was reviewed before unit design by reviewers who had no part
in it and who received only the requirements and the plan. A second reading
of the plan added the cases R2-1 to R2-6. Every case below was worked through
the plan step by step and held for the plan as it then stood. The fix column
gives the rule that the specification now contains, and the last column names
the test or run that must cover it. Where that test does not run yet, the
status says so. Section 3 holds the findings of the code review and of the
synthesis of the whole design.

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
     - ``cold_start_1k`` follows the host procedure, commits after the first
       complete P2, measures the first data beat 1.97 frames after the first
       P1 and passes. ``p1_to_llr_1k_ideal`` commits before the first P1 and
       passes. ``cold_acq_1k_gi128``, ``cold_acq_1k_dx12`` and
       ``cold_acq_2k_rot`` run in CI and the sweep over every mode runs
       outside it (``make test-acq-sweep``). Short guards miss (CR-14, known
       issue).
   * - DR-2
     - Cold start at 8K with reset-default parameters. The P1 of frame 2 is
       predicted from the wrong L_data, missed, and frame 2's P2 is windowed
       as data.
     - High
     - In the parameters-needed state data symbols are sequenced open-ended,
       the P1 detector searches continuously, and the next valid P1 ends the
       frame. The windowed P1 check is used only with a matching bank.
     - ``cold_start_stale_defaults``: the second P1 is found, frame 1's P2
       is delivered whole and data follows within two frames. Passes.
   * - DR-3
     - 32K, guard 256, a 0 dB echo at 230 samples. Re-timing from every P1
       moves P2 and the first data symbols outside the ISI-free zone.
     - High
     - In TRACK the symbol grid is carried across P1 by the window timer and
       the detected P1 end only selects the boundary. From the first window
       placed by a delay profile, the window never leaves the ISI-free zone.
     - Window placement from the delay profile is built, and the
       ISI-free-zone check runs in every top-level case. ``sfn_echo_32k``,
       the CI case of use case 1, misses the MER target on the tree as it
       stands, 12.24 dB against 13.11 dB from the float model (known issue,
       ``make test``). ``sfn_echo_32k_frames`` (``make
       test-sfn-echo-long``) gave 9.45 dB against 8.51 dB on an earlier tree
       and was not run on this one. Every one of the 21 1K ``guard_echo``
       cases passes.
   * - DR-4
     - PP7 (Dy 4). Readers of the last data symbols run after the next frame's
       P2 and first data symbol are written and lose the occurrences they
       interpolate between. At 1K, P2 n+2 overwrites P2 n's pilots.
     - High
     - Time interpolation runs on the reader side. The pilot store holds one
       past occurrence per grid carrier, written only by the reader. The
       future occurrence is read from the later symbol's slot.
     - ``fc_backpressure_1k`` (frame-closing symbol at 40 percent sink
       ready, bit-true) and ``p2_16_sink_stall_1k`` pass, and the channel
       estimator bench covers the frame-closing symbol and markers.
       ``doppler_frame_end`` and ``doppler_frame_end_fc`` pass.
   * - DR-5
     - An 8K bank stays in use when the next P1 signals 32K, so 100 symbols
       are sequenced with the wrong geometry and delivered as valid.
     - High
     - Each bank records FFT size, guard group and SISO or MISO and takes
       effect only at a P1 whose mode matches. A valid T2 P1 found before the
       predicted frame end ends the frame.
     - ``test-frame`` covers a mode change and bank matching at the unit.
       ``fft_size_change_stale_bank`` at the top delivers no cell of the
       wrong mode, resumes after the commit and passes. ``regs_track_1k_ideal``
       checks that the bank in use refuses writes, and
       ``small_unsupported_p1s`` that the Small build ignores 32K and MISO
       P1s.
   * - DR-6
     - 16K rotated 64QAM, a sink stall drops the rest of the frame. The last
       cell of the last kept symbol waits for a Q component that never comes.
     - High
     - End-of-frame and drop markers travel in band. Pending cells of an open
       block are demapped with the missing component at zero CSI, flagged as
       erased, and the symbol is closed with tlast.
     - ``test-eq_demap`` covers a marker inside an open rotated block
       (erased flag, zero CSI). ``rotated_sink_stall`` (1K, rotated 16QAM
       and QPSK) and ``rotated_stall_16k`` (16K rotated 64QAM, one overflow,
       the cut cell erased) pass at the top.
   * - DR-7
     - MISO with Dx 6. The P2 seed gives H1+H2 where the data pilots give
       H1-H2, and the P2-to-data phase step is off by 45 degrees.
     - High
     - H1 and H2 are separated on the P2 grid and recombined with each grid
       carrier's data-symbol sign. The phase step uses carriers whose sign
       agrees in both symbols (see R2-5).
     - Built. ``test-chan_est`` MISO cases at Dx 3, 6 and 12 pass against
       the model. ``miso_dx3_1k``, ``miso_dx6_1k`` and ``miso_dx12_1k`` at
       the top (H2 different from H1 and time-varying) pass with the MISO
       phase reference of CR-37. The phase step of R2-5 is built and
       ``miso_dx6_dy2_phase`` passes.
   * - DR-8
     - Soft reset while a beat waits on a stalled sink, and an APB write in
       the first cycle after rst_ni rises.
     - Medium
     - A presented beat stays until accepted and one terminating beat with
       tlast and the aborted flag closes the symbol. PREADY and both stream
       ports are gated by the synchronized reset.
     - ``hard_reset`` and ``soft_reset`` of the top-level testbench on both
       builds: the sink holds a presented beat, the first access after each
       reset is a write that must land, and ``s_axis`` must be ready within
       two cycles. Pass.
   * - DR-9
     - 1K with an 8-sample guard. A single-port transform and search take
       7,500 to 12,700 clocks, longer than one symbol, and part A can be
       overwritten while the decode waits.
     - Medium
     - Four-bank aux transform at one radix-4 butterfly per clock, decode
       within 5,000 clocks of the P1 end, post-P1 symbols computed only after
       the decode confirms the mode (see R2-6), and no delay-profile job near
       an expected P1.
     - Decode latency measured by ``test-p1`` (at most 4,358 clocks).
       Profile jobs start only with two symbols left in the frame, and a P1
       peak takes the aux transform back. ``tb_win_place`` covers the start
       rules and aborts during the load and the transform.
       ``p1_during_profile_job`` passes at the top.
       ``fft_size_change_1k_gi128`` fails (CR-14).
   * - DR-10
     - 10 MHz with the down-converter at exactly 1/T and a receiver 50 ppm
       slow. Outputs land 2 to 3 clocks apart.
     - Medium
     - Nominal ratio at least 1.001, tracking at most 500 ppm, so the
       resampler never interpolates. The spacing is asserted.
     - Spacing assertion in input conditioning, in every test.
       ``ratio_min_1k`` (ratio 1.001) and ``throughput_32k`` (ratio 1.001,
       strobes 5 clocks apart) pass. ``ratio_min_track_max`` (ratio 1.001,
       -480 ppm) fires no spacing assertion and keeps every window ISI-free,
       but its first profile reads a time-interpolation replica and moves
       the window to the clamp (known issue).
   * - DR-11
     - P2 carries L1-pre in BPSK, then L1-post in another constellation, then
       data. One P2 constellation per bank delays L1-post by a frame.
     - Medium
     - A per-frame segment table of up to 16 entries walked by a running cell
       counter, with defaults before any commit.
     - ``p2_segments_1k`` (BPSK L1-pre, 16QAM L1-post, data segment, a data
       symbol across two segments, bit-true) and ``rotated_short_block_1k``
       (rotated segments ending in short blocks) pass.
   * - R2-1
     - 32K, guard 2,048, two equal paths 1,843 samples apart. Noise makes the
       late path's P1 peak win, and the detected end is 1,843 samples late,
       outside the half-guard acceptance, so acquisition restarts.
     - High
     - A detected P1 end is accepted within one guard plus the P1 detector's
       stated timing error of the timer's boundary, and the timer's boundary
       is kept. Acquisition restarts only outside that range.
     - Acceptance within G + 32 samples is built and covered by the state
       machine section of ``test-frame``. ``p1_late_path_1k`` (path 100
       samples late at guard 128) passes at the top. ``p1_late_path_32k``
       passed once the search stayed open over the whole range (R3-9), and
       it and ``p1_jitter_gi8`` fail on the merged tree since the first-window
       placement (known issues).
   * - R2-2
     - 32K, Dx 12, equal paths 1,843 samples apart. Locked to the late path,
       the grid sees delays of -1,843 and 0, which fixed taps for 0 to 2,048
       alias to +888, and the unload ramp keeps that reference.
     - High
     - Before frequency interpolation the grid values are rotated by a ramp
       that centres the measured delay profile in the taps' passband, and the
       ramp is removed from the interpolated channel. Stored references are
       unchanged.
     - Built (channel estimator section 5.8, R3-3). ``test-chan_est`` cases
       ``centre_1k``, ``centre_2k_dx6`` and ``centre_4k_dx12`` are bit-true.
       ``sfn_late_lock_dx12`` and ``sfn_late_lock_32k`` still fail on a
       profile that reads the early path aliased (known issue).
   * - R2-3
     - Cold start at 32K with a commit during frame 2. The bank starts at data
       symbol 5 while the cell counter still stands at the end of P2, so the
       segment and rotated-block boundaries are four symbols late.
     - High
     - Every descriptor carries the frame-cell index of its first data cell,
       computed from the bank's cells per symbol, and the demapper loads its
       counter from it. Rotated partners from before the start are erased.
     - Descriptor ``cell_base`` is built. ``test-frame`` checks it in every
       plan, ``test-eq_demap`` (case ``frame_1k``) loads the counter from it
       and ``mid_frame_commit_segments`` passes at the top. Rotated partners
       from before the start are erased (R3-15, ``rotated_join_1k``).
   * - R2-4
     - 32K, one P2, a FEF after every frame, no bank. GUARD consumes P2, the
       next P1 falls off the grid because the FEF length is unknown, and P2
       is never received.
     - High
     - In the parameters-needed state a valid T2 P1 of unchanged mode
       re-anchors the symbol grid, keeping guard and carrier offset, so its
       first P2 is processed.
     - The re-anchor is built and covered by the anchor sections of
       ``test-frame`` and ``test-window``. FEF sequencing is built and
       ``fef_between_frames_1k`` covers timed FEF intervals with a bank.
       ``cold_start_fef_every_frame`` (16K, one P2) passes since R3-10, and
       the 1K cold starts with a FEF after every frame since R4-5.
   * - R2-5
     - MISO, Dx 6, Dy 2, one P2. Every pilot shared by P2 and data symbol 1
       has opposite second-group signs, so the sign-agreement rule leaves the
       phase sum empty.
     - High
     - H1 and H2 are separated on the P2 grid and recombined with the data
       symbol's pilot signs, and that recombined P2 reference enters the
       differential sum at every shared pilot.
     - Built in both directions (channel estimator section 10.4).
       ``test-chan_est`` cases ``miso_dx6_p2_1k`` and ``miso_dx12_p2_1k``
       match the model, and ``miso_dx6_dy2_phase`` (16K, one P2, H1 + H2 zero
       at both edges, a 90 degree phase step at data symbol 1) passes.
   * - R2-6
     - TRACK with a matching bank, an impulse burst destroys one P1. The FFT
       waits for a decode that never comes, both sets fill, and the frame is
       lost to an input overflow although the sink was ready.
     - Medium
     - If no valid P1 has been decoded by the decode deadline (5,000 clocks
       after the predicted P1 end), the FFT is released with the previous
       mode and bank, and a missing P1 is counted.
     - The release at the deadline is built and covered by the state machine
       section of ``test-frame``. ``p1_lost_burst`` passes at the top.

3 Code Review and Sign-off Findings
===================================

A reading of the RTL, the model and the tests against the requirements, and
the synthesis of the whole design, found the cases below. They are numbered
CR-1 onward and kept in the same form as the plan review. Where no fix has
been made yet, the fix column says so and the case is on the known-issues
list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - CR-1
     - ``make synth`` on the Large build counted 188,870 cells in the
       equalizer (budget 60,000, of which 103,974 in the rotated search) and
       146,319 in the P1 detector (budget 80,000, with 5,845 flops of P1
       tables), so neither unit can go through the layout flow on its own.
     - High
     - Equalizer: the four candidates of a step are ordered once, squares use
       half the partial products, products use radix-4 Booth rows, and the
       MMSE stage and the noise update share one reciprocal. P1 detector: the
       P1 tables sit in a RAM read serially and the integer search reads the
       carrier map through a sliding window. Both results are bit-identical.
       A second P1 attempt (one rotator, shared correlator multipliers, one
       divider) reached 102,252 cells but moved every peak decision by one
       sample (CR-19), so it was taken back. Both units still miss after two
       attempts (README known issues).
     - ``make synth`` unit table and submodule tables in ``syn/README.rst``.
       Missed, listed.
   * - CR-2
     - The flat Large top failed setup by 2.57 ns at the slow corner, on the
       guard segment buffer read of window control (CR-11). No path between
       units failed (worst 5.78 ns, channel estimator to equalizer).
     - High
     - The path is registered (CR-11). The next flat run failed by 0.23 ns
       on the channel estimator's tap RAM and pilot tracking's continual
       pilot store, each read into a multiply and accumulate in the same
       cycle. Both macro outputs are now registered.
     - ``make synth``. The channel estimator and pilot tracking unit runs
       pass with 4.88 and 5.56 ns. The flat top of the merged design was not
       run again (known issue).
   * - CR-3
     - ``two_path_1k``: 1K, guard 1/8, a 0 dB echo at 70 samples. The echo
       stretches the correlated span, guard detection picks 19/128 and no
       bank matches.
     - High
     - The guard is chosen by symbol period. Each candidate compares the
       balance of the correlation just before and on the prefix it predicts
       in a later run of symbols with that in the first one, so a wrong
       candidate drifts by its guard error per symbol whatever the echo.
     - ``test-window`` two-path subset, ``make test-window-sweep`` (60 cases
       at 1K, 8K and 32K, echoes at 10, 50 and 90 percent of every guard of
       the S2 group, 25 dB SNR), ``two_path_1k`` and the 21
       ``guard_echo_1k_*`` cases at the top. Guard found in every case.
   * - CR-4
     - Parameters-needed state, 1K, guard 1/4, P1 threshold at its reset
       value 0.25. A data prefix (0.32) re-anchors the grid and blinds the
       detector during its decode, so the real P1 and its P2 symbols are lost.
     - High
     - P1_THRESH resets to 0.45, chosen from measured prefix and P1 metrics
       at every size and guard (``make p1-metric``). The peak search never
       stops, a stronger peak during a decode restarts it, and in the
       parameters-needed state a peak only starts a trial grid that a passed
       decode keeps.
     - ``test-p1`` cases ``prefix1k`` and ``prefix32k``, the anchor section
       of ``test-frame``, ``p1_false_peaks_1k``, ``noise_only`` and
       ``fef_only_1k`` at the top. ``p1_false_peaks_32k`` fails (CR-17).
   * - CR-5
     - After a datapath reset with HOLD_NOISE 0 and NOISE_VAR never written,
       the first symbol ran on a noise variance of 0, so its CSI saturated
       and its LLRs were over-weighted with nothing to tell downstream.
     - Medium
     - NOISE_VAR resets to the variance of 20 dB SNR at the reference level,
       and tuser bit 59 (csi_default) marks every cell whose CSI comes from
       the register before any measured symbol.
     - ``test-eq_demap`` flag check, ``csi_after_reset_1k`` at the top.
   * - CR-6
     - Soft reset after the tables are loaded. Pilot tracking's own copy of
       the continual-pilot table lost its first entry, found no continual
       pilot and held the common phase, while the channel estimator's copy
       survived. The channel estimator's own reciprocal also differed from
       the shared one.
     - High
     - One carrier classifier in the channel estimator sends a tag with each
       carrier to pilot tracking. LS values use the shared reciprocal.
     - ``test-chan_est`` run ``dy4_1k +reset_at=2`` (every tag after a reset
       that follows the table load) and ``amplitude_1k``, ``soft_reset_*``
       at the top.
   * - CR-7
     - Pilot amplitude 23,170 with a stored pilot of -180. The channel
       estimator bench carried its own copy of the LS rule, so a change of
       the model alone would have left the bench passing the old RTL.
     - Medium
     - The channel estimator and equalizer benches take every expected value
       from the model's unit functions. Their scripts only build stimulus.
     - ``test-chan_est``, ``test-eq_demap``.
   * - CR-8
     - The top had no port assertions, so a beat changed or withdrawn under
       backpressure, a port active in reset, a beat after the terminating
       beat or PSLVERR outside the access phase failed only where the bench
       looked.
     - Medium
     - Nine port assertions from the house macros. Each was shown to fire on
       a fault planted in a copy.
     - Every run of ``test-top``.
   * - CR-9
     - ``cold_start_1k`` wrote no shadow bank before the first P1 and left the
       L1-pre default (1,840 cells) against the 600 BPSK cells sent.
     - Medium
     - The case follows the cold-start host procedure and commits after the
       first complete P2.
     - ``cold_start_1k``, which also measures the first data cell against two
       frames.
   * - CR-10
     - ``make -j4 lint test elab`` took about 16 minutes on 8 cores, with the
       top-level runs one after another and the frame bench compiled for
       about 500 s per build.
     - Medium
     - Jobs from ``nproc``, one make target per run, one build per
       testbench, the frame bench built at -O0.
     - ``bash .ci/run`` in a clean clone on 8 idle cores reaches the mutants
       after about 10.5 minutes.
   * - CR-11
     - Window control missed the slow corner by 1.30 ns (Large) and 1.07 ns
       (Small), because the guard segment buffer's output fed an accumulate
       in the same cycle.
     - Medium
     - RAM requests come from registers and the read data is registered
       before the products.
     - ``make synth``.
   * - CR-12
     - ``guard_echo_1k_1_16_p10``: a 0 dB echo at 6.4 samples. The window is
       placed a fixed advance from the detected P1 end, which lies anywhere
       between the two paths, so the window starts up to 20 samples past the
       first path and the next symbol leaks in (MER 13 to 19 dB where the
       same receiver with an ideal window reaches 24 dB).
     - High
     - The window is placed from the delay profile of the interpolated
       pilot grid, and until the first profile it sits in the middle of the
       guard (WIN_ADVANCE reset 255, limited to half the guard).
     - The 21 ``guard_echo_1k_*`` cases. 13 of the 14 at 10 and 50 percent
       pass; the seven at 90 percent miss on the acquisition frame (known
       issue).
   * - CR-13
     - The model's tap generator fitted the interpolation taps to the
       mirrored delay band (-70 to +6 samples at 1K 1/16), so the team's
       tables suited pre-echoes only.
     - High
     - Steering sign corrected.
     - Tap check of ``model-selftest`` (below -40 dB over the band).
   * - CR-14
     - ``fft_size_change_1k_gi128``: in the parameters-needed state at guards
       below about 75 samples, a re-anchor starts at P2 symbol 1, so no whole
       P2 is delivered and the host never commits.
     - High
     - Window control passes the FFT its sample stream 256 samples late
       (window control section 6.5), so the window of P2 symbol 0 after a
       re-anchor lies ahead of the FFT at every guard.
     - ``test-window``, ``test-frame``, and ``fft_size_change_1k_gi128``
       passes. ``make test-acq-sweep`` gives 20 of 23 within two frames
       (known issue).
   * - CR-15
     - ``fft_size_change_stale_bank``: a commit that takes effect with fewer
       than Dy-1 data symbols left in the frame starts an unseeded
       interpolation run, and its cells are delivered as valid.
     - Medium
     - A commit in the parameters-needed state takes effect only at a P2
       symbol, or with Dy 2 or 4 when the Dy-1 later symbols lie in the
       frame (interface section 9.2).
     - ``fft_size_change_stale_bank`` and the late-commit sections of
       ``test-frame``. Pass.
   * - CR-16
     - Cold start with reset-default parameters. The last P2 of one frame is
       chained to the first P2 of the next across undelivered slots, and the
       loops take a step of many symbol periods as one, so frame 1 P2 reaches
       only 9.9 to 18.6 dB MER.
     - High
     - The loops update only from a chained symbol whose descriptor has the
       previous symbol's frame index and the next symbol index.
     - Gap part of ``test-window`` (``tb_pilot_track``),
       ``cold_start_stale_defaults``.
   * - CR-17
     - ``p1_false_peaks_32k`` with four data symbols per frame. The guard
       search compares symbols up to first_sym (7 at 32K), so a frame shorter
       than that cannot be acquired.
     - Medium
     - The minimum frame length is stated (interface section 9.1). The
       search rule is unchanged.
     - ``p1_false_peaks_32k``. Known issue.
   * - CR-18
     - 8K, guard 1/8, Dx 6. The delay band is 85 percent of N/Dx, and eight
       interpolation taps leave an error of -14.7 dB at its edge.
     - Medium
     - Not fixed. A longer filter or narrower bands need an architecture
       change.
     - Printed by ``model-selftest``. Known issue.
   * - CR-19
     - A second fold of the P1 detector moved every peak decision by one
       sample, and ``test-p1`` still passed. The bit-true top-level case
       ``fc_backpressure_1k`` then differed from the model on 15,337 beats
       from the first delivered symbol on, and passed again without it.
     - Medium
     - The fold was taken back. ``test-p1`` does not yet compare the count
       and position of the decisions with the model.
     - ``fc_backpressure_1k``. The unit check is a known issue.
   * - CR-20
     - RUN cleared between a failed trial and its resumed-grid answer. A
       flag stayed set, so the next acquisition got no integer offset and no
       frame start.
     - Medium
     - The flag is cleared at every stop or loss.
     - ``test-frame`` section "stop before a resumed grid".
   * - CR-21
     - MISO: the second cell of a pair and a direct cell of the next window
       meet at the combiner in one clock.
     - High
     - After a pair's second cell, or a marker that ends a pair, only the
       first cell of a new pair is accepted.
     - ``test-eq_demap`` ``miso_marker``, assertion
       ``mmse_second_meets_cell``.
   * - CR-22
     - MISO: a drop marker arrives between the two cells of a pair.
     - High
     - The first cell leaves as an erased half pair with zero LLRs and CSI.
     - ``test-eq_demap`` ``miso_marker`` and ``miso_rotated``.
   * - CR-23
     - MISO symbol with an odd number of data cells.
     - Medium
     - The unpaired last cell is sent by both groups and equalized with
       H1 + H2, outside the error power.
     - ``test-eq_demap`` ``miso_pairs``.
   * - CR-24
     - MISO 256QAM back to back reached only 0.222 cells per clock.
     - Medium
     - A ninth cell FIFO slot in the Large build.
     - ``test-eq_demap`` ``miso_rate`` (0.250 cells per clock).
   * - CR-25
     - ``llr_quality_1k``: 256QAM signs agreed on 99.88 percent. Every
       disagreeing bit was an LLR rounded to zero where the exhaustive
       reference gave just over 1/32 nat.
     - Medium
     - A magnitude that rounds to zero while w D is at least 2^18 leaves as
       one.
     - ``llr_quality_1k`` (100 percent for every constellation),
       ``test-eq_demap`` ``sign_256qam``.
   * - CR-26
     - A rotated segment whose length is not a multiple of its FEC block
       cut and erased the last cell of the frame.
     - Medium
     - A cell is also the last of its block when it is the last cell of the
       last symbol of the frame, so a short last block closes cyclically.
     - ``test-eq_demap`` ``rot_short``, ``rotated_short_block_1k``.
   * - CR-27
     - A leftover whole-carrier offset moves every pilot, and the
       differential phase sum cannot see it.
     - High
     - Integer carrier check on the pilots of each data symbol, with a slip
       declared when the same shift wins in two adjacent symbols.
     - ``test-window`` (``tb_pilot_track``, integer part).
   * - CR-28
     - A slip correction applied while the FFT still holds uncorrected
       symbols would be declared again and doubled.
     - High
     - Symbols are ignored until the one stamped at the applying tick.
     - ``tb_pilot_track`` symbols 4 and 5.
   * - CR-29
     - A guard tracking window starts before the tick of its own symbol.
     - Medium
     - The window is armed one tick early and kept only if the next tick
       continues the run.
     - ``test-window`` (``tb_guard_track``).
   * - CR-30
     - 1K, guard 1/4, echo at 128 samples. Symbols before the first delay
       profile carried ISI with a 4-sample advance (MER 4.1 dB).
     - High
     - WIN_ADVANCE resets to 255, which the timer limits to half the guard,
       and to G/8 on an anchored grid.
     - ``guard_echo_1k_*_p50``.
   * - CR-31
     - Guard 1/32, 90 percent echo. The phase ramp kept the acquisition
       frame's paths outside the band of the interpolation taps (6.9 dB).
     - Medium
     - The phase reference moved at the next P2 after the first placement.
       That rule was removed for SISO frames (R3-2), because delay centring
       (R3-3) now keeps the paths inside the taps' band.
     - ``guard_echo_1k_1_32_p90``.
   * - CR-32
     - Side lobes widened a 0.9-guard echo beyond the guard, the wrong side
       of the delay axis was chosen and the window moved back and forth every
       eight symbols.
     - High
     - The reference side is kept up to half the axis or 1.25 guards.
     - ``guard_echo_1k_1_32_p90``, ``guard_echo_1k_1_128_p90``,
       ``tb_win_place``.
   * - CR-33
     - When the equalizer bench took its expected values from the model, the
       float reference lost the MISO pair of each cell and silently checked
       MISO cells as single-antenna cells.
     - Medium
     - The bench tags each cell with its pair role from the cell stream.
     - ``test-eq_demap`` MISO runs.
   * - CR-34
     - 8K, guard 1/4, cold acquisition. With three compared symbols a wrong
       1/32 candidate met a prefix in one of them and passed the mean gate,
       so no bank matched and no data was delivered.
     - High
     - With three compared symbols a candidate must also pass a reference
       gate of a sixteenth of the window energy.
     - ``make test-window-sweep``, ``acq_8k_gi4`` of ``make test-acq-sweep``.
   * - CR-35
     - Open FEF interval between T2 frames. The T2 P1 after it re-timed the
       grid and counted a new frame start, so each FEF took a frame index.
     - Medium
     - A re-time out of an open FEF restores the index and count saved at
       the FEF and raises no frame start.
     - ``fef_open_between_frames_1k``, ``test-frame``.
   * - CR-36
     - ``ratio_min_track_max``: the first delay profile, taken while the
       sampling drift is uncorrected, reads a time-interpolation replica of
       the single path as a second path and moves the window to the clamp.
     - Medium
     - The profile that moved the window came from data symbol 20, while
       about 200 ppm of drift was still uncorrected. A data or frame-closing
       grid now starts a profile job only while pilot tracking reports the
       timing loop settled (mean slope within 1,024 after at least eight
       slopes). P2 grids start jobs at any time.
     - ``ratio_min_track_max`` and ``track_ramp_8k_200`` pass, with the
       settle checks of ``tb_win_place`` and ``tb_pilot_track``.
   * - CR-37
     - MISO at 1K, guard 1/8, with the delay-profile placement. The phase
       reference is taken at the window, which sits near the middle of the
       guard, so the channel seen by the estimator has a slope of about G/2
       samples that the separation of neighbouring grid values cannot
       stand. The MISO grid also shows the second group's paths half the
       delay axis away, so placements jump between their limits. MER falls
       to 1.6 dB (Dx 3).
     - High
     - In a MISO frame the phase reference is put at the earliest path of
       the last delay profile, at the first P2 of a frame, at the next P2
       after the first profile and at the first window of a timer run. MISO
       grids are profiled on their even values. SISO keeps the reference at
       the window. A lead of a sixteenth of the guard before the path was
       measured 2.7 to 3.1 dB worse, so none is used.
     - ``miso_dx3_1k``, ``miso_dx6_1k``, ``miso_dx12_1k`` pass (23.9, 23.8
       and 21.8 dB, LLR signs 100 percent). ``tb_win_place`` and
       ``tb_window_ctrl`` cover the MISO reference moves.
   * - CR-38
     - MISO cases judged against the float model. The float receiver kept
       the window as its phase reference, a slope of about G/2, so the
       design's LLR signs were compared with another algorithm (99.5 to 99.9
       percent).
     - Medium
     - The float model takes the MISO reference of window control section
       7.6 from its own delay profile of each frame's first P2 symbol.
     - The three ``miso_dx*_1k`` cases, LLR signs 100 percent.
   * - CR-39
     - 1K, guard 1/4, a second path 10 dB down at 218 samples. The profile
       axis of the P2 grid spans 341 samples with its reference on the first
       path, so the weak path is read as a pre-echo at -123 and the window
       moves to -188.5, outside the ISI-free zone.
     - High
     - Fixed by the reading rule of R3-4.
     - ``weak_echo_alias_1k`` is placed at -19.5 against a target of -19.0.
   * - CR-40
     - A locked 1K stream whose signal is replaced by noise, and a symbol
       shifted by a whole carrier. The carrier and timing loops take their
       errors from the noise symbols before loss fires, and from the shifted
       symbols before the slip is removed, and keep them through
       re-acquisition. The first symbols after recovery are 8 to 10 dB low.
     - Medium
     - Loop updates are gated on the guard metric and on a held slip
       (R3-16).
     - ``signal_loss_1k`` and ``int_slip_1k`` pass on the frames after
       recovery and show the disturbed frames in their logs.
   * - CR-41
     - Noise in place of the signal. A delay profile taken on noise symbols
       moves the window before loss fires (to the edge of the zone at
       guard 64).
     - Low
     - Placement is gated on the profile quality (R3-5).
     - ``signal_loss_1k`` and ``signal_loss_1k_gi128`` show no window move
       on the noise, and the window check fails any such move.
   * - CR-42
     - 2K, Dx 6, Dy 16, cold start with the host committing after the first
       whole P2. P2 symbols of the parameters-needed state carry Dx 3, so the
       first committed data symbol started an unseeded Dy 16 average and the
       commit was held to the next frame (first valid data at 2.64 frames).
     - High
     - The pilot store is addressed by carrier over three for every Dx, and a
       SISO data symbol with a bank that directly follows such a P2 of the
       same frame, bank, size and carrier set continues the seeded run.
     - ``test-chan_est`` case ``commit_1k``. The frame controller takes a
       SISO commit without extended carriers at the next symbol once a P2
       symbol of the frame was sequenced and the symbol lies inside the
       frame length (late-commit sections of ``test-frame``).
       ``acq_2k_dy16`` and ``acq_16k_dy16`` of ``make test-acq-sweep`` give
       data within two frames.
   * - CR-43
     - Acquisition frame ending with a lone data symbol, Dy 2. An unseeded
       run takes zero where no occurrence exists, so that symbol is delivered
       with half its pilot grid at zero (-10.2 dB against 15.9 dB in a MISO
       run).
     - Medium
     - Such a symbol is flagged by a zero channel (R3-11).
     - ``lone_dy2_symbol_8k`` and ``test-chan_est`` case ``lone_1k``.
   * - CR-44
     - 1K, 0 dB echo at 0.9 of the guard, guards 1/32 to 1/4. With two equal
       paths the P1 correlation is flat between them and the peak search
       stops near the earliest path, so the windows placed half a guard
       before the guard end lie 16 to 79 samples before the ISI-free zone
       until the first profile lands, two or three delivered symbols later.
     - Medium
     - Replaced by the placement of the first windows from the prefix
       correlation after the guard decision (R3-1).
     - The six ``guard_echo_1k_*_p90`` cases from 1/32 to 1/4.
   * - CR-45
     - 8K, guard 19/128, the signal ends after frame 2. A profile of noise
       asks for the upper limit G - A - 1 while the window sits at -329, so
       one job moves the window 1,289 samples earlier, more than the guard,
       and the next window starts before the previous one ends
       (``collect_no_overlap`` in the FFT).
     - Medium
     - A job moves the window earlier by at most one guard: the upper limit
       of the placement is min(G - A - 1, Dt' + G) (window control section
       7.6).
     - ``test-window`` with the limit in the vector generator and the model.
       No top-level case in CI reaches the limit.
   * - CR-46
     - Single path with a profile axis N/(s M) shorter than 5/4 G (8K guard
       19/128 Dx 6, 16K 19/256 Dx 12, 32K 19/128 Dx 6). The arc rule of
       window control section 7.5 takes the arc of a guard's length whenever
       it is at most 5/4 G, which here is always, so one path reads as a
       spread over almost the whole axis and the window is placed about
       half an axis off (73.5 samples of ISI).
     - High
     - Fixed by the reading rule of R3-4.
     - ``weak_echo_axis_8k``, ``weak_echo_axis_16k`` and
       ``make test-profile-axis-32k``.
   * - CR-47
     - The proof of the FFT output order. A marker job (drop or end of frame)
       carries set 0, and its pop while set 0 waits computed moved that set to
       unload with no unload running, so the output stopped. It needs a sink
       slow enough that one set's unload outlasts the next symbol's collection
       and compute with a marker queued behind it.
     - High
     - A set moves to unload only on the pop of its own data job.
     - ``make formal`` task ``zb_fft_unload`` passes, and the assertion
       ``fft_marker_keeps_set`` runs in every simulation. No top-level case
       reaches the state.
   * - CR-48
     - Windows of the equalizer before any measured noise variance. The
       reset value of NOISE_VAR is absolute, so at -14 dBFS the MMSE scale
       shrank those cells by about 5.5 percent (cold acquisition P2 symbols
       2 to 6 dB below the float model), and cells of a symbol flagged with
       a zero channel entered the next symbol's noise variance.
     - Medium
     - A cell flagged ``csi_default`` is equalized without the noise term,
       with its CSI still from NOISE_VAR, in the design, the model and the
       float comparison. A cell with a zero channel is not a decided cell.
     - ``test-eq_demap`` cases ``default_zf`` and ``zero_h``.
       ``cold_acq_1k_gi128``, ``cold_acq_1k_dx12`` and
       ``guard_echo_1k_1_32_p90`` pass.

4 Third Review Findings
=======================

A third reading of the design against use cases 1 to 3 and the corner cases
of the requirements found the cases below. They are numbered R3-1 onward.
Every row names the top-level case or unit bench that covers it. A case that
still fails is on the known-issues list of the README and in
``dv/tb/known_failing.txt``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R3-1
     - 1K, 0 dB echo at 0.9 of the guard, guards 1/32 to 1/4. The windows of
       the acquisition frame were cut from the P1 end, which lies anywhere
       between the two paths, so two or three delivered symbols had ISI and
       the cases missed their MER by 2 to 12 dB.
     - High
     - After the guard decision the guard correlator keeps the chosen grid's
       prefix windows for two more symbols (eight where a bin holds one
       term), bins the prefix mismatch over the sum's start offset, and
       places the first window in the middle of the span of low bins. The
       timer sends no window before that placement. The middle-of-guard
       advance of searched grids was removed (window control sections 5 and
       6).
     - ``test-window`` checks the placement bit for bit. Every window of the
       21 ``guard_echo_1k_*`` cases lies in the ISI-free zone from the first
       delivered symbol, and the window check has no allowance before the
       first placement, and all 21 cases pass since a placed window is
       centred on the once-rounded mean of the path delays (window control
       section 7.6). The prefix difference is not invariant to the carrier
       offset left at the time of the placement, and ``cfo_both_integer_2k``,
       ``cfo_data_half_2k`` and ``cfo_data_integer_2k`` fail since this
       change (regressions, known issues). Open.
   * - R3-2
     - 1K, 0.9-guard echo, guards 19/128 and 1/4. After a first placement
       that moved the window by 62 or 92 samples, the following symbols were
       1 to 14 dB below the float model.
     - Medium
     - A SISO frame took a new phase reference at the next P2 after its first
       placement, and the differential phase sum across that pair saw the
       whole slope of the move and kicked the carrier loop. The reference now
       stays until the frame ends, the FFT ramp carries the move and the
       channel estimator centres the delay (R3-3).
     - ``window_move_mid_frame_1k`` forces a move of 64 samples in mid-frame
       and checks every later symbol within 0.5 dB of the float model. It
       passed on the channel estimator branch and misses by 0.3 dB on one
       symbol on the merged tree (known issue). MISO frames still take the mid-frame reference, and
       ``miso_window_move_1k`` shows a loss shared with the float model
       (known issue).
   * - R3-3
     - Grid locked on the later of two equal paths (R2-2). The far path lies
       outside the taps' band in the phase reference.
     - High
     - The tap table is rotated by the window move before frequency
       interpolation, which equals a ramp on the grid and its inverse on the
       interpolated channel. Stored values are unchanged and MISO is not
       centred (channel estimator section 5.8).
     - ``test-chan_est`` cases ``centre_1k``, ``centre_2k_dx6`` and
       ``centre_4k_dx12`` are bit-true for moves of -180 to +243 samples.
       ``sfn_late_lock_dx12`` and ``sfn_late_lock_32k``
       (``make test-sfn-late-32k``) still fail, because a Dx 12 profile reads
       the early path aliased (known issue).
   * - R3-4
     - A path 10 dB down at 218 samples read as a pre-echo on a 341-sample
       axis (CR-39), and a single path read as spanning the whole axis where
       the axis is shorter than 5/4 of the guard (CR-46).
     - High
     - One reading rule for the circular profile (window control section
       7.5). Every gap between hits gives a reading, capped at G + G/16 + 4
       samples and at most 7/8 of the axis. The reading through the
       reference whose first path lies nearest before it is taken, else the
       hits from first to last if they fit, else no placement.
     - ``tb_win_place`` jobs at 8K 19/128 Dx 6, 16K 19/256 Dx 12 and 32K
       19/128 Dx 6. At the top, ``weak_echo_alias_1k`` is placed at -19.5
       against -19.0, ``weak_echo_axis_8k`` and ``weak_echo_axis_16k`` are
       placed within 1.1 samples of the target and ``make
       test-profile-axis-32k`` passes.
   * - R3-5
     - A delay profile of noise moved the window before loss was reported
       (CR-41).
     - Low
     - A job places only if its strongest bin is at least 16 times the mean
       bin power (12 below 128 values) and its hits fit one reading.
     - ``signal_loss_1k`` and ``signal_loss_1k_gi128`` show no window move on
       the noise. ``noise_after_p1_1k_gi4`` and ``noise_after_p1_1k_gi128``
       pass.
   * - R3-6
     - ``int_slip_1k``: after a one-carrier step the window moved to the zone
       edge.
     - Medium
     - A profile of a grid interpolated partly from displaced pilots had hits
       over the whole axis, and the old rule centred the window on them. The
       fit test of R3-5 rejects it. The settled-loop hold stays, because
       replicas within a guard of their path pass both tests.
     - ``int_slip_1k`` keeps its windows at -63.8 to -60.1 against a target
       of -64.0. The case still fails its recovery check (R3-16).
   * - R3-7
     - Use case 1 on the merged design.
     - High
     - None needed beyond R3-1.
     - ``make test-sfn-echo-long``: 9.45 dB against 8.51 dB from the float
       model, 59 windows all ISI-free. ``make test-track-200``: no slip, 212
       windows in the zone, 17.63 dB against 18.15 dB (0.02 dB short).
       Both were run on window control before the last merges.
   * - R3-8
     - Use case 2 sweep: 23 of 23 cases reached data in two frames but 21
       failed their own checks.
     - High
     - The main cause lay in the equalizer (CR-48). No cause was found in the
       frame controller, and the sweep's cases need no commit that waits a
       frame.
     - ``make test-acq-sweep`` was run only before the equalizer fix and
       stopped after 15 of 23 cases: 13 reached data within two frames and 2
       passed every check. Not run since (known issue).
   * - R3-9
     - ``p1_late_path_32k``: the P1 search closed at the decode deadline, so
       a P1 ending 1,843 samples late was never decided (R2-1).
     - High
     - The search stays open until G + 112 samples after the predicted end,
       and the decode deadline counts 5,000 clocks from the peak decision. A
       missing P1 is declared once the search has closed and no decode is
       awaited.
     - ``test-frame`` late-P1 and peak-deadline sections,
       and ``p1_lost_burst`` (R2-6) pass. ``p1_late_path_32k`` passed on
       the frame controller branch and fails on the merged tree, where no
       symbol of its acquisition frame is delivered (known issue).
   * - R3-10
     - ``cold_start_fef_every_frame`` delivered no cell (R2-4), and an
       undecoded FEF P1 was flywheeled as T2 symbols.
     - High
     - A resumed grid counts as past its P2 symbols, so a T2 P1 before its
       first tick starts a trial. The FEF schedule follows BANK_FEF_INT, and
       a due FEF P1 that is missing starts the interval and is counted.
     - ``cold_start_fef_every_frame``, ``fef_p1_lost_burst_1k``,
       ``fef_between_frames_1k`` and ``fef_open_between_frames_1k`` pass.
   * - R3-11
     - An acquisition frame ending with a lone Dy 2 data symbol delivered it
       with half its grid at zero, unflagged (CR-43).
     - Medium
     - A symbol with a grid point that has neither a past nor a future pilot
       leaves every cell with a zero channel and zero CSI (channel estimator
       section 5.5.1).
     - ``test-chan_est`` case ``lone_1k`` is bit-true, and ``test-eq_demap``
       case ``zero_h`` checks that such cells stay out of the error power.
       ``lone_dy2_symbol_8k`` still checks the MER of the flagged symbol and
       fails (known issue).
   * - R3-12
     - A relabel of a speculative P2 window in the same clock as a drop was
       only asserted never to happen.
     - Medium
     - The speculative windows and their relabel are removed with the
       late FFT stream of CR-14, so every window command is delivered (FFT
       section 3.1).
     - Assertions ``collect_delivered``, ``drop_after_flush`` and
       ``flush_no_take`` run in every simulation.
   * - R3-13
     - ``cold_acq_1k_dx12``: LLR signs agreed with the float receiver on
       0.915 of the cells while the MER agreed.
     - High
     - The four-tap resampler left an interpolation error of -13 to -24 dB
       that differed between the receivers. An eight-tap least-squares
       Farrow replaces it in the RTL, the model and the float model.
     - ``cold_acq_1k_dx12`` 0.99921, ``llr_dx12_1k`` 0.99873 and
       ``llr_dx24_2k`` 0.983 still miss 0.999 (known issue).
   * - R3-14
     - Rotated 1K and 16K cases at ratio 1.4 lost about 7 dB near the band
       centre in both receivers.
     - Medium
     - The same resampler, whose band-edge images landed near the centre.
     - The band-centre check of ``rotated_short_block_cells_1k`` passes
       (+0.06 dB against the rest of the band).
   * - R3-15
     - A frame joined in a rotated segment paired cells with the wrong
       partner, unflagged.
     - High
     - Blocks are counted from the descriptor's frame cell index, and a
       partner before the first delivered cell is erased.
     - ``test-eq_demap`` case ``rot_join`` and the join check of
       ``rotated_join_1k`` pass.
   * - R3-16
     - The loops took errors from noise and slipped symbols (CR-40).
     - High
     - Loop updates skip a symbol with a weak guard metric and the two after
       it, and every symbol while a slip is held.
     - ``window-run-pt`` weak phase, ``signal_loss_1k`` recovery within
       0.13 dB. ``int_slip_1k`` and ``int_slip_m2_1k`` fail: the first symbol
       of the next frame inherits the noise variance of the last slipped
       symbol (known issue).
   * - R3-17
     - The LOSS_CFG reset value never detected noise at short guards.
     - Medium
     - The loss test sums eight tracking windows coherently and normalises by
       the square root of the number of terms, so one reset value serves
       every guard.
     - ``signal_loss_1k`` and ``signal_loss_1k_gi128`` detect the loss at the
       reset value, and both noise-after-P1 cases raise no lock.
   * - R3-18
     - At 32K with guards 19/128 and 1/4 the last tracking window before a
       P1 was discarded, and at 1K the integer check could miss a -2 shift.
     - Low
     - The kept window is read to its end before the tracking FIFO is
       cleared. The integer check sums pilot powers rather than amplitudes.
     - ``tb_guard_track`` cases ``32k_4_p1`` and ``32k_19_p1``,
       ``window-run-pt`` -2 case, ``int_slip_m2_1k`` reports and removes the
       shift. ``track_window_before_p1_32k`` (``make test-track-edge-32k``)
       was run only before the fix.
   * - R3-19
     - MISO at Dx 12 placed its phase reference about two samples before the
       earliest path, MISO cells gave no error power, and MISO ran at 1K only.
     - High
     - A MISO job takes the first hit within 9 dB of the strongest and climbs
       to its peak, in the design and the float model. The error power of
       MISO cells is not built, because the equalizer is over its cell
       budget.
     - ``miso_dx12_1k`` 22.96 dB against 23.97 dB, ``miso_8k`` and
       ``miso_window_move_1k`` fail (known issue).
   * - R3-20
     - ``test-p1`` did not compare peak decisions with the model.
     - Medium
     - Every P1 result leaves a fixed 4,102 clocks after its decision, and the
       bench compares the position and count of every decision.
     - ``test-p1``, 9 of 9 runs.

5 Fourth Review Findings
========================

A fourth reading of the design and its checks found the cases below. They are
numbered R4-1 onward and kept in the same form. A case that still fails is on
the known-issues list of the README and in ``dv/tb/known_failing.txt``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R4-1
     - 1K, a frame joined in a rotated 256QAM entry that the segment walk
       reaches by three moves, at position 48 of 58. The sos cell was taken
       in the first clock after the last move, with the remainder of an
       earlier walk, so the joined block was placed at position 0 and two
       cells of every later block took the wrong Q part.
     - High
     - The walk is settled only after the pointer has rested on the cell's
       entry for a clock, so the remainder decision is current whenever an
       sos cell can be taken, after any number of moves.
     - ``test-eq_demap`` case ``rot_join_walk`` (fails on the earlier RTL),
       ``rotated_join_walk_1k`` on both builds and at three acceptance
       phases, all pass.
   * - R4-2
     - CTRL.CELL_FORM = 1 over a rotated QPSK entry. Its cells were decided
       on the unrotated grid and counted in the error power, so CSI read 6 dB
       and every point was shrunk.
     - Medium
     - A cell of a rotated entry is never a decided cell, whatever its
       output form (Equalizer and Demapper, sections 5 and 6).
     - ``test-eq_demap`` case ``rot_cell_form``, ``cellform_rotated_1k``,
       both pass.
   * - R4-3
     - 1K, guard 1/16 or 1/128, 22 symbol periods of noise. The fixed loop
       gate never closed on noise at short guards, so the loops moved the
       carrier and the ratio, the re-acquiring P1 read FRAC up to 7,287, and
       the first symbol after recovery was equalized with the noise variance
       of the noise.
     - High
     - The loops are gated on the newest tracking window's prefix
       correlation against LOSS_CFG.THRESH in noise standard deviations,
       the measure of the loss test. An end-of-frame or drop marker returns
       the noise variance to NOISE_VAR. The gate measure was changed by
       R5-1.
     - ``signal_loss_frac_1k_gi16`` passes. ``signal_loss_frac_1k_gi128``
       passes its FRAC and recovery clauses and fails its MER clause on the
       1K guard 1/128 shortfall (known issue). ``tb_guard_track`` checks the
       gate bit, ``test-eq_demap`` case ``marker_noise``.
   * - R4-4
     - Small build, 2K, guard 19/128, an echo of 0.45 at 10 samples. The
       grid of 1/128 met one transmitted prefix of seven, the data of the
       other six lifted it over the gate, and its balance distance beat the
       right guard.
     - High
     - A candidate passes only when its share of the compared prefix energy
       is above the gate and at least 13/16 of the largest share (Window
       Control, sections 4.3 to 4.6).
     - ``test-window`` cases with the 0.45 echo, ``guard_echo_2k_19_128_small``
       and four ``guard_mild_echo`` cases on the Small build pass.
       ``make test-window-sweep`` found every guard (60 cases) before the
       last merges.
   * - R4-5
     - Cold start at 1K with a FEF after every frame and no bank. The T2 P1
       after a FEF of unknown length fell off the resumed grid, so P2 symbol
       0 was never windowed, or the trial snapped to a wrong boundary, or the
       windows over the FEF reported a loss.
     - High
     - The FFT takes its samples 256 samples after window control, so the
       first P2 window of a trial lies ahead of it (with the anchored advance
       held to 128 samples), and the speculative P2 windows are removed. In
       the parameters-needed state a
       FEF P1 ends the frame with the timer stopped, and the next T2 P1 is
       windowed on its own position (interface specification, sections 9.3
       and 9.4).
     - ``cold_start_fef_1k_gi32``, ``_gi16``, ``_gi16_far`` and
       ``_gi128_near`` pass. ``cold_start_fef_1k_gi128`` delivers every P2
       symbol and fails its MER clause on the 1K guard 1/128 shortfall
       (known issue).
   * - R4-6
     - MISO at 1K with Dx 24. Every profile has the bin exponent -4, which
       an assertion refused, and the acquisition frame kept its phase
       reference 1 to 2 samples after the earliest path, which left wrong
       signs past carrier 840.
     - High
     - The exponent lies between -4 and 5. The phase reference of an
       acquisition frame is taken at the end of the ISI-free zone measured
       from the prefixes, refined to a thirty-second of a bin (Window
       Control, sections 5.3 and 7.6).
     - ``test-window-place`` vectors at Dx 24, ``miso_dx24_1k`` and
       ``miso_dx24_1k_gi128``: LLR signs agree on every cell, and every
       frame is about 1 dB below the float model (known issue).
       ``miso_dx12_1k`` passes since the fix.
   * - R4-7
     - CTRL.RUN cleared in TRACK. The frame-hold property of the frame state
       machine had been dropped from its proof, so a hold left high outside
       a frame was unchecked.
     - Medium
     - The property allows the clock after a flush and is back in the proof
       harness and, as a twin, in the RTL assertions.
     - ``make formal-zb_frame_fsm``: the property proves by k-induction at
       depth 8. The relabel task still does not close (known issue).
   * - R4-8
     - A soft reset clears the datapath through clear arcs that timing did
       not follow, and about 75 hard-reset registers took data from the
       cleared flops.
     - Medium
     - The clear arcs are timed in a report of their own, and every report
       of a soft-reset datapath is blocked by the hard-reset copy of
       CTRL.SOFT_RST on a clocked path.
     - ``make -C syn flat FLAT=large`` gave -2.479 ns at the slow corner on
       those paths before the blocking was added; the flat top was not run
       after it (known issue).
   * - R4-9
     - A layout with negative slack and DRC errors, a synthesis with
       negative slack and a known-failing case with a new failure all
       passed their checks.
     - Medium
     - The report readers fail on DRC errors, negative setup or hold slack
       and a last stage short of the final one, unless the miss is listed in
       ``syn/expected_misses.txt`` within its figure. A known-failing entry
       names the check and the figure it expects.
     - The readers were tried on made-up report sets. Every listed run of
       ``make test`` matches its entries.
   * - R4-10
     - 8K, guard 1/16, WIN_ADVANCE at reset, a 0 dB echo at 0.9 of the
       guard, no bank. A trial whose peak lies on the late path snaps to the
       old boundary, so its anchor lies G + 19 samples after the P1 end it
       keeps, and with an advance of 255 the window of P2 symbol 0 starts
       18 samples behind the delayed FFT stream and is lost.
     - Medium
     - The advance of an anchored grid is at most 128 samples, which keeps
       that window at least 26 samples ahead for any snap within G + 32.
     - ``test-window`` anchor case at 8K guard 1/16, 531 samples late, with
       the reset advance.
   * - R4-11
     - 1K, guard 1/32, no bank. Every trial now windows P2 symbol 0 itself,
       which clears the candidate of the learned frame length, so no length
       is learned, and a later missing P1 is neither counted nor
       flywheeled.
     - Low
     - Not fixed. The learned frame length is listed as unreachable (known
       issue).
     - None yet.
   * - R4-12
     - A host write of NCO_FREQ or RATIO during an open FEF interval waits for
       the next tick. The first tick of a trial comes about 71 samples after
       its boundary, so the load lands inside the window of P2 symbol 0.
     - Low
     - Not fixed (known issue).
     - None yet.

6 Fifth Review Findings
=======================

The loop gate, the slip handling and the placement after a timed FEF were
changed again, and the changed specification was given to a reviewer who
had no part in it, with the requirements and the architecture. R5-1 to R5-4
are the cases that started the work, and R5-5 onward are the reviewer's
cases, each worked through the changed text.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R5-1
     - 1K, guard 1/128, a 0 dB echo at 4 samples, +50 ppm and a carrier
       ramp. A tracking window of 8 terms passes the loss threshold only
       above 2|M|/F = 0.8, so the gate closed on about half of the windows,
       the loops seldom updated, the window drifted out of the zone and
       lock fell on three of four seeds.
     - High
     - Where a window holds fewer than 64 terms, the gate judges the loss
       test's coherent sum of up to eight windows. Because a sum judges
       late, the loops keep checkpoints at the record of each of the last
       eight symbols, and a weak sum restores the oldest (Pilot Tracking,
       section 6.5, Window Control, section 10.4).
     - ``track_echo_1k_gi128`` and ``track_echo_2k_gi128_p90`` (fail on the
       earlier RTL), ``tb_guard_track`` sum case, ``tb_pilot_track`` restore
       cases, ``signal_loss_frac_1k_gi16`` and ``_gi128``, all pass.
   * - R5-2
     - 1K, guard 1/4, a carrier step of one data carrier part-way through a
       data symbol in TRACK. That symbol reads winner 0 at the integer
       check, so its phase step and slope updated both loops, and the next
       frame had up to 290 wrong LLR signs per symbol and a P1 at FRAC -967.
     - High
     - The first checked symbol with a winner other than 0 restores the
       checkpoint from before the update of the symbol before it.
     - ``int_slip_in_symbol_1k`` and ``int_slip_in_symbol_late_1k`` (fail
       on the earlier RTL), ``tb_pilot_track`` part-slip case, all pass.
   * - R5-3
     - 1K, guard 1/8, a 0 dB echo at 90 percent of the guard, timed FEFs.
       The anchor after each FEF cleared the placement, so P2 symbols 0 to
       2 of the next frame were windowed at the anchored advance outside the
       13-sample zone and left 8 to 21 wrong LLR signs each.
     - High
     - The anchor of a timed FEF carries ``anchor_keep``, and window control
       keeps the advance, the zone advance and the placement of the grid it
       continues (Window Control, section 6.4, interface specification,
       section 9.4).
     - ``fef_echo_1k_1_8_p90``, ``fef_echo_1k_1_16_p90``,
       ``fef_echo_cells_1k_*`` and the ``tb_window_ctrl`` kept-anchor case
       pass. ``fef_echo_1k_19_256_p90`` and ``fef_echo_1k_19_128_p90`` fail
       on windows and cells of the acquisition frame and of frame 1 before
       any FEF (known issues).
   * - R5-4
     - 1K, guard 1/4, a 0 dB echo at 190 samples. The P1 in TRACK read FRAC
       274 against the 256 LSB that the interface specification gave.
     - Low
     - The bound is now the measured one, per range of echo delay, with the
       delay of the P1 correlator lag excepted (interface specification,
       section 6.5).
     - ``make p1-frac-echo`` (outside CI), passes.
   * - R5-5
     - 1K, guard 1/8, a 0 dB echo at 90 percent of the guard, a timed FEF
       of about 1.1 million samples with a residual sampling error of
       6 ppm. The kept placement does not see the drift during the FEF, so
       the first P2 windows after it leave the 6.4-sample margin until the
       first profile of the new frame.
     - High
     - Not fixed. The condition under which the windows after a timed FEF
       stay in the zone is stated (Window Control, section 7.6). The fixed
       advance used before had the same drift.
     - None yet (known issue).
   * - R5-6
     - MISO 1K, Dx 12, a timed FEF. With the placement kept, the first job
       of the new frame did not mark a move of the phase reference, so a
       reference left early by drift stayed for the whole frame.
     - Medium
     - The first completed job after every timer start, kept anchors
       included, marks the reference.
     - ``tb_win_place`` kept-restart check (fails with the earlier
       condition), passes.
   * - R5-7
     - 8K, guard 1/4, then a P1 of 1K guard 1/128 under a 0 dB echo. The
       first sums after the restart are weak and restored checkpoints of
       the old acquisition. After reset the checkpoints had no stated value.
     - Medium
     - Reset clears every checkpoint with C and R. An acquisition start
       loads every checkpoint with the current C and R, so a restore never
       reaches past it.
     - ``tb_pilot_track`` acquisition-start case, passes.
   * - R5-8
     - 1K, guard 1/128, a fade or noise burst of three symbols. The faded
       windows add little to a sum of eight, so the gate stays open, and
       every faded symbol updates the loops from a random phase step.
     - Medium
     - The gate judges each symbol by the coherence of its own pilot sum
       against the norm of its terms, which noise lowers at any power, and
       the window judgement with its eight checkpoints is removed (Pilot
       Tracking, section 6.5).
     - ``tb_pilot_track`` fade, noise burst and P2 noise parts, passes.
   * - R5-9
     - 8K, guard 1/128 (64 terms), use case 1. A window judged alone
       restored eight updates of symbols that carried signal, although its
       judgement comes before the errors of its own symbol.
     - Medium
     - Only a weak sum of two or more windows (``guard_summed``) restores.
       A window judged alone only gates.
     - ``tb_pilot_track`` weak-window-alone case, passes.
   * - R5-10
     - Window Control 10.4 said that noise gives the same spread for every
       number of windows in a sum. A single window's score is a maximum
       over candidates and a sum's is not.
     - Low
     - The section gives the measured spread per number of windows.
     - ``gen_track_vectors.py --noise-spread`` (10,000 seeded windows).
   * - R5-11
     - A restore and the checkpoint of its own record met in one clock with
       no stated order. The record of a differential-kind symbol was not
       defined, and its late update could land after a restore meant to
       remove it.
     - Low
     - The checkpoint stored at a restoring record takes the restored
       value. The record is 6 clocks after the ``eos`` beat for every kind,
       and a restore keeps the gate set until the next record.
     - Assertion ``update_after_restore`` on in every top-level run.
   * - R5-12
     - 32K, guard 1/4, a placement with A + Dt of about 7,700 samples, a
       short timed FEF. The kept window of P2 symbol 0 had passed the FFT
       before the anchor, so P2 symbol 0 was skipped.
     - Low
     - When the kept window of P2 symbol 0 has passed, the anchor clears
       the placement and starts as a plain anchor, whose window is always
       ahead. That frame is then windowed as after a trial until its first
       job.
     - ``tb_window_ctrl`` late kept-anchor case, passes.
   * - R5-13
     - Window Control 6.4 used E for both the anchor P1 end and the
       earliest path, and interface section 9.4 named the last window
       before the FEF where the placement in force at the anchor applies.
     - Low
     - The earliest path is named Ep, and section 9.4 names the placement
       in force at the anchor.
     - Documents only.

7 Sixth Review Findings
=======================

The loop gate, the reading of the delay profile and the peak decision of the
P1 detector were changed again, and each changed specification was given to
a reviewer who had no part in it, with the requirements and the
architecture. R6-1 to R6-3 in the first table are the cases that started the
work. The loop gate of R5-1 and R5-8 is replaced by the coherence of each
symbol's own pilot sum, and of the eight checkpoints of R5-2 two are kept for
the slip restore. The reviewer's cases on the loop gate and the reading are
in the second table. The reviewer's cases on a changed peak decision (R6-14
to R6-19) are in the third table. That rule was not taken, because together
with the new reading it moved the windows of a 2K guard 1/4 echo case out of
the zone and it broke ``guard_echo_1k_1_128_p90``, so the P1 detector keeps
its rule of section 4.1 and its cases stay open.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R6-1
     - 1K, guard 1/128, Dx 24, 37 dB, the signal gone for 4 or 5 symbol
       periods in TRACK. The faded windows add almost no energy to the sum
       of eight, the gate stays open, and each faded symbol updates both
       loops, so later symbols lose up to 818 cells and the next P1 reads
       FRAC up to 218.
     - High
     - The loops update from a symbol only when its own pilot sum is
       coherent against the norm of its terms (Pilot Tracking, section
       6.5), so a symbol of noise and the symbol paired with it are gated
       at any power. The window judgement, its sum and the weak restore are
       removed.
     - ``fade_1k_gi128_*`` (five cases, fail on the earlier RTL), pass.
   * - R6-2
     - 2K, guard 1/4, Dx 3, a 0 dB echo at 461 samples, 35 dB. The delay
       axis of 683 samples also fits the alias of spread 222, the first
       profile took it through the reference at the P1 end, and every later
       window lay about 230 samples outside the zone. 16K, guard 1/4, a
       pre-echo 6 dB down 3,686 samples early read +1,779 on one seed.
     - High
     - Among the readings that fit the cap, the job takes the one whose
       power-weighted mean delay lies nearest the mean delay of the cyclic
       prefix, averaged over sixteen tracking windows (Window Control,
       sections 7.5 and 7.9). The prefix correlation is not aliased.
     - ``profile_alias_2k_1_4_p90`` (three phases) and
       ``profile_alias_16k_1_4_pre`` read the true paths with every window
       in the zone after the first profile, ``tb_win_place`` alias jobs,
       pass. Each case still misses one cell check (known issues).
   * - R6-3
     - 1K, guard 1/4, a 0 dB echo at 188 samples. The correlation is flat
       between the two P1 ends, the decision falls anywhere on that span,
       part A is read misaligned with both paths, and 8 of 12 P1s fail
       their decode threshold. Near 380 to 470 samples the frequency shift
       of C and B turns the second path's products by 2 pi D / 1024 against
       the first, which cancels them, and some P1s give no result.
     - High
     - Part mended. The peak decision and the reported P1 end keep the
       rule of section 4.1, part A is read at a path end found from the
       rising edge of an early part of the C-A sum, and that early part
       passes its own threshold test (P1 Detector, sections 4.3 and 3.3).
     - ``p1_echo_1k_gi4_188`` and ``p1_decode_1k_gi4_188`` pass. The
       ``echo_decode`` sweep of ``test-p1`` gives a result for every P1 and
       still fails 22 decodes (known issue).

The reviewer's cases on the loop gate and the reading are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R6-4
     - The issue's fade at -14 dBFS. Inside the fade the terms of a sum of
       noise round to 0 or 1 LSB, and a sum of one term always passed the
       coherence test, so 45 percent of noise sums passed.
     - High
     - Each term counts at least 4 in the norm of the continual pilot sum
       and at least 32 in the norm of the differential sum.
     - ``tb_pilot_track`` deep-fade part (fails with the floor removed),
       ``fade_1k_gi128_*``, pass.
   * - R6-5
     - 16K, guard 1/4, 40 to 50 ppm at acquisition. The drift turns the
       continual pilots by 0.43 turn inside each half of the sum, each half
       reads below the bar, and neither loop ever updates.
     - Medium
     - The gate judges the sums of the CPs over bands of 512 carriers
       against the sum of their term amplitudes (Pilot Tracking, section
       6.5), so the drift inside a band stays small at every size.
     - ``tb_pilot_track`` drift part (fails on the halves test) and the
       long ``track_gate_16k_*`` cases, where the ratio is pulled in.
   * - R6-6
     - The interface specification still said that LOSS_CFG.THRESH stops
       the loops.
     - Medium
     - The sentence is removed.
     - Documents only.
   * - R6-7
     - Pilot Tracking, section 9, described removed ports and restores.
     - Low
     - The section gives the coherence parts of the bench.
     - Documents only.
   * - R6-8
     - 1K, guard 1/128, a fade during which the integer check declared a
       slip of -1 on noise and +1 back on the signal after it.
     - High
     - A winner other than 0 needs at least half the continual pilot power
       of the last symbol whose sum was coherent (Pilot Tracking, section
       7.3).
     - ``fade_1k_gi128_s21_4p`` and ``_dy2_s21_4p``, pass.
   * - R6-9
     - The power floor of R6-8 is not cleared at an acquisition start. A
       signal that returns 4 dB weaker and one data carrier off never
       declares its slip.
     - Medium
     - Not mended.
     - No case (known issue).
   * - R6-10
     - 2K, guard 1/4, a 0 dB echo at 461 samples with the P1 end about 150
       samples before the first path, or a path 10 dB down at 461 samples
       with the P1 end on the main path. The tracking window spans -G/2 to
       3G/2 about the boundary and clips a path further than G/2 from it,
       which pulls the prefix mean towards the boundary and near the
       midpoint of the two readings. A model gave the alias in 4 of 100
       first readings for the weaker echo.
     - High
     - Not mended. Comparing the prefix mean with the clipped mean that
       each reading would give through the same window is the proposed
       mend. The wait for sixteen windows lowers the noise of the mean.
     - ``weak_echo_alias_1k`` (failed with a wait of four windows), passes.
       No case of the clipped echo (known issue).
   * - R6-11
     - 8K, guard 19/128, Dx 6 (axis 1.12 guards), a 0 dB echo at 0.99 of
       the guard. The cap of seven eighths of the axis lies below the
       guard, so only the alias fits.
     - Medium
     - Not mended. Window Control, section 7.4, lists the spans below 1.25
       guards and the largest spread each places.
     - No case (known issue).
   * - R6-12
     - 8K MISO, guard 1/4, a P2 profile (axis 0.67 of the guard), an echo
       at 0.9 of the guard. No reading holds the channel, and the window is
       placed about 580 samples before the zone.
     - High
     - Not mended. Section 7.4 lists these spans.
     - No case (known issue).
   * - R6-13
     - 32K, guard 1/8, one P2 and three data symbols, a FEF after every
       frame. The reading waits for tracking windows that a short frame
       does not publish, and the prefix sums were cleared at each anchor.
     - Medium
     - The prefix sums are kept across an anchor that continues the grid.
       After any other timer start the first reading still waits for
       sixteen windows.
     - No case of the kept sums. The later first placement is a known
       issue.
   * - R6-14
     - The widths of the prefix sums were not given.
     - Low
     - Section 7.5 gives them.
     - Documents only.

The reviewer's cases on the peak decision that was not taken are listed
below, so that a later change starts from them.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R6-15
     - 1K, a 0 dB echo at 188 or 218 samples. A bar that stays flat for 16
       samples after each new best sample lets the decision creep 54 to 109
       samples along the plateau.
     - High
     - Rule not taken.
     - Model of the reviewer only.
   * - R6-16
     - Echoes of 380 to 620 samples. A rising bar stops the search on the
       early hump of the cancelled correlation, 51 to 151 samples before
       the first P1 end, and the sweep failed 161 decodes against 40.
     - High
     - Rule not taken.
     - ``echo_decode`` sweep on that rule.
   * - R6-17
     - 2K, guard 1/4, an echo at 461 samples whose level moves by 1 dB. The
       decisions spread over about 580 samples against the TRACK window of
       G + 32 = 544, so lock is lost.
     - Medium
     - Rule not taken. Any rule that moves the P1 end must size the window
       of interface section 9.3 to its spread.
     - Model of the reviewer only.
   * - R6-18
     - A single path at 0 dB SNR. Deciding at the end of the top put the
       decision up to 46 samples late, outside the window at 1K guard
       1/128.
     - High
     - Rule not taken.
     - Model of the reviewer only.
   * - R6-19
     - The P1 end on the earlier of two paths 7.2 samples apart at 1K
       guard 1/128 put the ISI-free zone at the edge of the placement
       windows, and every window of ``guard_echo_1k_1_128_p90`` lay 2 to
       7 samples early.
     - High
     - Rule not taken.
     - ``guard_echo_1k_1_128_p90`` passes on the rule of section 4.1.

8 Seventh Review Findings
=========================

The loop gate, the integer carrier check, the first-window placement, the
reading of a short delay profile, the loss test and the P1 part A alignment
were changed, and the changed sections were given to a reviewer who had no
part in them, with the requirements and the architecture. The reviewer
worked the cases by hand and did not run the models. R7-1, R7-2 and R7-5
are mended and R7-3 and R7-4 in part, and what is left of each stands in
the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R7-1
     - 32K guard 1/4 at 50 ppm with a P1 that leaves +1 data carrier. The
       shift sums of the integer check run over the whole band, where the
       drift spreads their terms over about 1.7 turns, so no shift reaches
       the level of Pilot Tracking 7.3 and the offset is never declared.
       The CP sums then compare data cells and every loop update is gated.
     - High
     - The CP sum and the shift sums are formed per band of 512 carriers,
       and each is judged by the sum of its band magnitudes (Pilot
       Tracking, section 7.2).
     - ``tb_pilot_track`` runs at 32K guard 1/4 with +50 ppm and a +1 slip
       and with -50 ppm under a 0 dB echo and a -1 slip, both declared.
       Mended.
   * - R7-2
     - 32K guard 1/4 at 40 ppm (1.6 samples per symbol), loops released.
       The gate now passes the symbols, but the slope of the halves wraps
       beyond 1.2 samples per symbol, and the loop can settle where the
       wrapped error is zero, at about 2.4 samples per symbol.
     - Medium
     - The slope is taken from the products of adjacent band sums, which
       wrap only at N/1024 samples per symbol (Pilot Tracking, sections 6.3
       and 6.4).
     - ``tb_pilot_track`` released-loop runs at 32K guard 1/4 with +50 and
       +150 ppm (the false-slope case) and at 32K guard 1/128 with -50 and
       +400 ppm, each within 1 percent of the offset after 40 symbols.
   * - R7-3
     - 32K with one path at +50 ppm: b slips by 1.64 samples against a, the
       zone bins reach about 0.79 of the loud bins, the run level of Window
       Control 5.3 exceeds the largest bin, and the run covers every bin.
       2K guard 1/4 at 10 dB SNR with an echo 7 dB down at 461 samples: the
       doubled floor lets bins where only the echo fails to repeat join the
       run about half the time, moving the start by 16 samples or more
       against a half-zone of 25.
     - Medium
     - The run level is now twice the floor plus 1/64 of the range (Window
       Control, section 5.3), which brings the 7 dB echo at 10 dB SNR to 4.5
       to 20.5 samples from the middle. At 32K the placement now pairs the
       samples at the partner lag of the lag trial (Window Control, section
       4.7), which leaves up to half a sample of slip.
     - Window bench zone cases 07 and 08 (10 dB echo), and 09 and 10 (32K
       at +50 and -50 ppm), of which 09 still places 15 samples past the
       middle half of the zone (known issue).
   * - R7-4
     - Part A alignment of P1 Detector 4.3. On a clean single path the
       early metric crosses its level at 0.40 to 0.50 of its peak, so part
       A is read 16 to 29 samples early. Under a 0 dB echo at 470 samples
       with the peak 250 samples after the first path end, the lead exceeds
       the reach of the edge rule and the angle rule places part A about
       169 samples before the second path end, between the paths.
     - Medium
     - A lead of up to 48 samples now counts as none, so a single path
       reads part A at its own end (P1 Detector, section 4.3). The case at
       470 samples is not mended.
     - The ``echo_decode`` sweep fails 6 decodes between 414 and 528
       samples (known issue).
   * - R7-5
     - The FI_TAPS row asked for taps that pass delays of 0 to G, but the
       windows of an anchored grid start up to min(WIN_ADVANCE, G/2, 128)
       early before the first profile, which puts paths up to that much
       beyond G.
     - Low
     - The row now states the band as 0 to G + min(WIN_ADVANCE, G/2, 128).
     - Documents only.

9 Eighth Review Findings
========================

The reported P1 end, the placement run level, the timing slope from band
steps and the banded differential sums were changed, and the changed
sections were given to a reviewer who had no part in them, with the
requirements and the architecture. The reviewer worked the cases by hand
and did not run the models. None of the findings below is mended, and each
stands in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R8-1
     - 2K guard 1/8 (G = 256), WIN_ADVANCE capped at 128, a trial snapped
       to boundary b, the earliest path's P1 ending G + 32 samples after
       E = b + 2,048 and a 0 dB echo at 250 samples that puts the best
       sample on the later path. The decision comes about 320 samples
       after the reported end, at E + 608, while the window of symbol 0
       starts at E + 128 and reaches the FFT at E + 384, so the anchor
       arrives 224 samples late. The 26-sample margin of Interface 9.3 and
       Window Control 6.5 assumed a decision about 75 samples after the
       end.
     - High
     - Proposed: choose symbol 0 or symbol 1 of the trial from the
       decision's own index rather than from the reported end.
     - No case. A trial-snap case at 2K guard 1/8 with a 0 dB echo at 250
       samples and the P1 at G + 32 would show it.
   * - R8-2
     - The decode budget of at most 5,000 clocks after the P1 end is
       counted in P1 Detector section 9 from the end of B of the latest
       path, which can lie up to 256 samples after the reported end, so a
       result can come up to 6,280 clocks after the reported end.
     - Medium
     - Proposed: state the budget from the decision, or bound every user
       of the end-relative figure.
     - No case. The P1 bench with a 0 dB echo at 256 samples, measuring
       the result against the reported end, would show it.
   * - R8-3
     - 32K guard 1/4 at 470 ppm drifts 19.3 samples per symbol, so a band
       of 512 carriers turns by 0.30 turn and its sum keeps about 0.86 of
       its norm against the 0.875 of the gate. Every sum is gated and the
       offset is never pulled in, so the pull-in range at guard 1/4 is
       about 437 ppm, not the 490 ppm of the clamp.
     - Low
     - Proposed: state the pull-in limit, or judge groups of 256
       carriers.
     - No case. A released-loop bench run at +470 ppm would show it.

10 Ninth Review Findings
========================

The partner lag of the guard search, the weighing of two readings of a short
delay profile, the lower limit of a job move, the FI_TAPS band, the loss
floor from coherent averages and the banded integer check were changed, and
the changed sections were given to a reviewer who had no part in them, with
the requirements and the architecture. The reviewer worked the cases by
hand and ran one floating-point sketch of the lag trial outside the project.
R9-2 is mended in the documents, and the others stand in the known-issues
list of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run, status
   * - R9-1
     - 16K Small build (stride 16, all seven candidates), guard 1/128,
       +50 ppm, one path, 35 dB. The trial window of the transmitted guard
       holds only G/s = 8 terms, and the data windows and the terms at the
       wrong lags add noise of about a third of the true sum. In 200
       searches of the sketch the lag was wrong in 13.5 percent, and a lag
       of +1 leaves 1.8 samples of slip, below the gate of section 4.4, so
       about 7 percent of the searches find no guard on a clean channel.
     - High
     - Proposed: take the trial at its own stride ``min(s, G(g)/64)`` so
       that every trial window holds at least 64 terms, and state the
       trial statistics over at least 500 seeds at 16K and 32K guard
       1/128 in section 4.6.
     - No case. A Small 16K guard 1/128 case at +50 ppm over several seeds
       would show it.
   * - R9-2
     - Sections 4.1 and 5.3 disagreed on the lag of the placement terms
       (the trial lag, or exactly N), so a model written from the
       specification could not tell whether a zone shows at 32K under
       50 ppm.
     - Medium
     - The placement terms take the trial lag, as in the design, and
       section 5.3 now states the drift floor for the slip that the lag
       leaves.
     - Window bench zone cases 09 and 10 (32K at +50 and -50 ppm), of
       which 09 still places 15 samples past the middle half of the zone.
   * - R9-3
     - 1K, where the drift across the band is only 0.053 turn at 50 ppm,
       the 853 carriers are cut into two bands of about seven CPs, and a
       data sum then reads about 0.45 of its level instead of 0.32. The
       right shift is found for 14,303 of 15,000 moved symbols against
       14,785 with whole-band sums, and 4,358 of 5,000 with 8 CPs against
       4,791.
     - Medium
     - Proposed: bands of 2,048 carriers, one at 1K and 2K and 14 at 32K,
       with the partial last band merged into the one below.
     - Pilot Tracking section 7.3 model runs.
   * - R9-4
     - The trial samples are defined twice: section 3.3 writes every
       sample from N + Gmin to N + 2 Gmax, while the trial windows of
       section 4.7 leave gaps (N + 512 to N + 2,432 at 32K S2 code 7), in
       which the weight of a sample is undefined.
     - Low
     - Proposed: state that only offsets inside a trial window are written
       and summed.
     - Documents only, not mended.
   * - R9-5
     - 32K guard 1/128 at +50 ppm with a search whose first sample lies
       between N and N + Gmin after a stall of the frame controller. The
       search makes no trial, keeps lag 0 and fails the gate, and the late
       search rule of section 3.3 does not say so.
     - Low
     - Proposed: compare the first offset with N + Gmin, and state that the
       next P1 retries such a search.
     - No case.
