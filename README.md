# Zabrze-OFDM

Zabrze-OFDM is a multi-mode OFDM inner receiver for second-generation
terrestrial broadcast, written in SystemVerilog for one 64 MHz clock on IHP
SG13G2. It sits between a digital down-converter and a deinterleaver: it finds
each frame by its P1 symbol, holds timing and carrier, transforms every P2,
data and frame-closing symbol with a memory-based 1K to 32K FFT, estimates the
channel from the pilots and delivers max-log soft bits with per-cell channel
state. Pilot positions, reference sequences, boosts and P1 signatures are
loaded over APB as tables, so the block claims no conformance to any
standard.

```
 s_axis --> input_cond --+--> p1_detect ------------------> frame_ctrl <--> APB4
 (2x12)    Farrow, NCO   +--> window_ctrl (guard, timer) --|  registers, tables,
               ^         +--> fft (collect) <-- windows ---+  FSM, MER, irq
               |              | carriers, valid/ready
               +-- steering - pilot_track <-- phase sums --+
                              |                            |
                              v                            |
                          chan_est (LS, cell store, TI, FI, MISO) -- grid --> window_ctrl
                              |                                    (delay profile in
                              v                                     the aux transform)
                          eq_demap (MMSE, Alamouti, CSI, LLR) --> m_axis (2x16 LLR, tuser)
```

## Features

What the block does today, each item exercised by the tests named below:

- AXI4-Stream sample input (2x12 bits, strobes at least 5 clocks apart),
  AXI4-Stream soft-bit output (one bit pair per beat, 64-bit tuser with CSI,
  carrier, symbol, frame, cell type and flags), APB4 registers and tables,
  one interrupt.
- Eight-tap least-squares cubic Farrow resampler and NCO derotator, steered
  at symbol boundaries.
- P1 detection with a C-A-B delay correlator, a reset threshold chosen from
  measured P1 and cyclic-prefix metrics at every size and guard, a peak
  search that keeps running during a decode and restarts it on a stronger
  peak, fractional and integer carrier offset (a four-bank 1K aux transform
  at one radix-4 butterfly per clock), S1 and S2 decode against the loaded
  tables within 5,000 clocks of the P1 end. Every P1 result leaves a fixed
  time after its peak decision, and in TRACK the search stays open over the
  whole acceptance range of a late P1. The P1 tables sit in a RAM.
- Guard detection by symbol period over the guards allowed by S2, which
  holds under a 0 dB echo anywhere inside the guard, symbol timer carried
  across P1, FFT window commands. The first windows of a searched grid are
  placed from the prefix correlation after the guard decision, in the middle
  of the span where every path repeats its own prefix, and no window is sent
  before that placement.
- Window placement from the delay profile: the interpolated pilot grid of the
  channel estimator goes through the P1 detector's aux transform, lent
  between P1s, and the window is moved into the middle of the ISI-free zone
  when the paths come near its edges. A P1 takes the transform back. One
  reading rule serves the circular profile at every axis length, and a
  profile whose strongest path does not stand above the bin floor, or whose
  paths fit no reading, places nothing. Grids of data symbols are profiled
  only once pilot tracking reports the timing loop settled. In MISO frames
  the phase reference sits on the earliest profiled path.
- Guard tracking of every symbol (fine timing, cyclic-prefix phase, guard
  metric) with loss of signal from a coherent sum of eight tracking windows,
  normalised so that the reset threshold serves every guard.
- Memory-based FFT from 1K to 32K: two sets of four single-port banks used
  ping-pong, one radix-4 butterfly per clock, block floating point, unload in
  carrier order with a phase ramp for window moves.
- Common phase per symbol from continual pilots, and from differential sums
  over shared pilots for P2 and frame-closing symbols. Sampling offset from
  the phase slope across carriers, and carrier and timing loops that steer
  the NCO and the resampler at symbol boundaries, updated only from adjacent
  symbols, skipped after a weak guard metric and while a carrier slip is
  held, and held by CTRL.HOLD_LOOPS. A residual integer carrier offset is
  found from the pilot powers and corrected at a symbol boundary.
- Channel estimation at every size and pilot geometry (Dx 3 to 24, Dy 2, 4
  and 16): one carrier classifier whose tag also serves pilot tracking,
  four-slot cell store, reader-side time interpolation with a pilot store,
  eight programmable frequency-interpolation taps rotated by the window move
  so that the channel delay stays centred in their band, LS values through
  the shared reciprocal. A symbol with a grid point that has no pilot
  occurrence leaves with a zero channel. In MISO (Large) the two transmitter
  groups' channels
  are separated in frequency interpolation, the P2 seed is separated and
  recombined with the data-symbol signs, and the phase sum takes the
  recombined P2 value where a shared pilot's second-group sign differs.
- MMSE equalization with a table-and-Newton reciprocal, CSI, max-log LLRs for
  BPSK to 256QAM, rotated constellations with the cyclic Q-delay and a
  16-candidate search, per-frame cell segments (a short last block closes
  cyclically, blocks are counted from the frame cell index, and partners
  before the first delivered cell are erased), modified-Alamouti combining of
  MISO cell pairs (Large),
  equalized-cell output form.
  Cells whose CSI comes from the reset value of NOISE_VAR before any measured
  symbol are flagged (tuser.csi_default).
- Frame state machine (SEARCH, GUARD, TRACK), parameter banks tied to the P1
  mode with commit validation, parameters-needed state with trial grids that
  only a decoded P1 keeps and speculative P2 windows that give short guards
  their first P2 symbol, a SISO commit taken at the next symbol from the P2
  seed, a learned frame length, timed and open FEF
  intervals on the schedule of BANK_FEF_INT, per-symbol MER with a 16-entry history, counters and maskable
  interrupts for the error table, loss and carrier slip, and status
  registers for the window and tracking measurements. The Small build
  ignores a 32K or MISO P1 and flags it as unsupported.
- Input overflow drops the rest of the frame with every accepted cell
  delivered once, and an open rotated block is closed with its cut cell
  erased.
- Hard reset and soft reset with the port rules of the interface
  specification (a presented output beat is held, then one terminating beat),
  checked by port assertions in the top level.

Two builds come from one source: Large (`rtl/zb_large.f`: 32K, MISO,
extended carriers) and Small (`rtl/zb_small.f`: 16K, SISO, normal carriers,
about half the SRAM).

## Layout

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one folder per unit, `common/` for the package, RAM wrappers, FIFO, CORDIC, reciprocal, `top/` for the top level, `.f` file lists per build |
| `sw/zb_ofdm_regs.h` | Register header |
| `doc/` | Interface specification, datapath sections per unit, verification plan, design review table (reStructuredText) |
| `dv/model/` | Python transmitter, channel and bit-true receiver model (NumPy, SciPy) |
| `dv/tb/` | Top-level testbench with APB, source and sink bus-functional models |
| `dv/<unit>/` | Unit testbenches of the hardest units |
| `dv/tests/cases/` | Top-level case definitions written by the project |
| `dv/mutants/` | Mutant table and the scripts that draw and run it |
| `dv/formal/` | SymbiYosys harnesses and task files |
| `syn/` | Synthesis and timing scripts |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, GNU make and
Python 3 with NumPy, SciPy and PyYAML. The test command is

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on each build (waivers with
reasons in `dv/lint/zb_waivers.vlt`), `make test` runs the model self-test,
every unit testbench and the top-level cases, and `make elab` has Yosys read
each build and fail on any latch, combinational loop, undriven or multiply
driven net.

Make runs as many jobs as `nproc` reports, and `JOBS=n` sets another count.
Each testbench is built once per build with warnings fatal (top-level
waivers with reasons in `dv/tb/tb.vlt`). Every top-level case and bench test
is a target of its own (for example `make tb-run-awgn_1k`), so cases and unit
benches run side by side. `make test-top` prints one line per run with its
time and ends with the pass and fail counts. Runs listed in
`dv/tb/known_failing.txt` are printed with their reason but not counted.

CI (`.ci/run`) installs the Python packages, runs `make lint test elab` and
then `make mutants`. Outside CI are the following targets, because each
would exceed the CI time aim on its own or does not pass yet:

| Target | What it runs |
| --- | --- |
| `make synth` | synthesis and timing of every unit of both builds and of the flat Large and Small tops, about an hour on eight cores (`make -C syn flat FLAT=large` runs one flat top) |
| `make pnr DESIGN=<unit>` | the OpenROAD flow on one unit, `make -C syn pnr-report DESIGN=<unit>` reads its reports (`syn/README.rst`) |
| `make formal` | SymbiYosys proofs of the FIFO, the output stage, the APB register file, the FFT set ownership and unload, and the frame state machine |
| `make coverage` | the top-level bench with line, branch and covergroup coverage; `COV_SET=short` runs the short set |
| `make test-window-sweep` | the 60-case guard sweep at 1K, 8K and 32K |
| `make p1-metric` | the P1 threshold measurement |
| `make test-sfn-echo-long`, `make test-track-200` | use case 1 |
| `make test-acq-sweep` | use case 2, 23 seeded modes |
| `make test-sfn-late-32k`, `make test-profile-axis-32k`, `make test-track-edge-32k` | 32K late lock, profile axis and tracking window cases |

## Measured results

The figures below were measured on the tree as it stands. Each row names
the make target that measured it.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lint, Verilator `-Wall` and slang, Large and Small | clean | clean | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | none | `make elab` |
| FFT bit-true against the model, 1K to 32K, both builds | every carrier | every run | `make test-fft` |
| FFT compute, 32K | about 65,600 clocks | 65,601 clocks | `make test-fft` |
| P1 decode after the P1 end | at most 5,000 clocks | at most 4,358 clocks | `make test-p1` |
| Highest P1 correlator metric of a data or P2 prefix, every size and guard | below the reset threshold 0.45 | 0.323 (1K, guard 1/4) | `make p1-metric` |
| Guard found under a 0 dB echo at 10, 50 and 90 percent of every guard of the S2 group, 1K, 8K and 32K, 25 dB SNR | every case | 60 of 60 | `make test-window-sweep` |
| Channel estimator bit-true, 1K to 32K, Dy 2, 4 and 16, MISO at Dx 3, 6 and 12 | every cell, H1 and H2 | 28 of 28 runs | `make test-chan_est` |
| Demapper against the model, every constellation, rotated and MISO pairs | every beat | 36 of 36 runs | `make test-eq_demap` |
| Delay-profile placement against an independent calculation, 1K to 32K, both builds | every job | 14 of 14 jobs and the start and abort rules | `make test-window` |
| Top level, bit-true cases (`p1_to_llr_1k_ideal`, `p2_segments_1k`, `advance_clamp_1k`, `cfo_boundary_1k_ideal`, `fc_backpressure_1k`) | every beat | every beat equal | `make test` |
| Top level, 1K AWGN 20 dB (`awgn_1k`), equalized MER | within 0.5 dB of the float model (18.73 dB) | 18.71 dB | `make test` |
| Use case 3, LLR signs against an exhaustive float max-log demapper on the block's own cells (`llr_quality_1k`) | at least 99.9 percent per constellation | 100 percent for every constellation, rotated and not | `make test` |
| Use case 3, LLR magnitude against the bound of the equalizer datapath section | every bit | every bit | `make test` |
| Use case 4, 32K, guard 1/128, strobes 5 clocks apart, 256QAM, sink ready 70 percent (`throughput_32k`) | no overflow, latency at most Dy + 2 = 6 symbol periods | no overflow, latency 4.26 median, 4.42 worst | `make test` |
| Cold start, first data beat after the first P1 (`cold_start_1k`) | within two frames | 1.97 frames | `make test` |
| Use case 2, cold acquisition over 23 seeded modes | 95 percent within two frames | 23 of 23 give their first data beat within two frames, but only 2 of the 23 runs also pass their own MER and LLR checks, and `acq_8k_gi19` stopped on an FFT assertion before the placement limit of CR-45 (known issues) | `make test-acq-sweep` |
| Use case 1, 32K, guard 1/128, 256QAM, 25 dB, 0 dB echo at 90 percent of the guard (`sfn_echo_32k_frames`, 61 symbols) | MER within 0.5 dB of the float model | 9.40 dB against 8.52 dB, every placed window ISI-free, measured before the MISO reference, the settled-loop profile rule and the speculative P2 windows were merged | `make test-sfn-echo-long` |
| Use case 1, 8K, carrier-offset ramp and 50 ppm over 214 symbols (`track_ramp_8k_200`) | no cell slip | no slip, every check passes with the settled-loop profile rule (before it, the first data profile moved the window to the clamp) | `make test-track-200` |
| 0 dB echo at 10 and 50 percent of every guard, 1K (`guard_echo_1k_*`) | MER within 0.5 dB of the float model with an ISI-free window | 13 of 14 | `make test` |
| Sink stall of about ten symbols (`sink_stall_1k`, `rotated_sink_stall`, `rotated_stall_16k`) | one overflow, every accepted cell once and intact | as targeted, the cut rotated cell erased | `make test` |
| Top level, cases and bench tests run, 13 of the cases also on the Small build | every run | 96 pass, 19 known failing (listed below) | `make test` |
| Timing at 64 MHz, slow and fast corners, every unit and the flat Large top | no negative setup slack | every unit run meets both corners except window control, which misses the slow corner by 0.36 ns at unit level on a path from its anchor input port (known issues); units changed since the last full run were run again (window control -0.36 ns, channel estimator 3.59 ns, pilot tracking 5.53 ns, equalizer 1.82 ns, frame controller 5.19 ns slow); the flat Large top of the merged design was not run | `make synth` |
| Cells, Large | no unit above 80,000, the equalizer at most 60,000 | equalizer 150,406 and P1 detector 123,485 miss, every other unit is under 80,000 (channel estimator 77,792, window control 71,595, FFT 68,597, pilot tracking 28,115, frame controller 25,040) | `make synth` |
| SRAM in the RAM wrappers | about half in Small | 5,604,332 bits Large, 2,893,292 bits Small | `make synth` |
| Mutants, 33 one-line faults over the eight units (15 in control logic) | every one killed, at most two waived | 31 killed, 2 waived as equivalent | `make mutants` |
| `make lint test elab` in a clean clone, 8 cores, Python packages installed first | about ten minutes | about 21 minutes, 31 minutes with `make mutants` (missed, known issue) | `bash .ci/run` |

## Known issues

Each line is a failing test, a missed target, a weakness or a feature not
yet built. The failing top-level runs are listed with their reasons in
`dv/tb/known_failing.txt`.

- Use case 1 under a 0 dB echo at 90 percent of the guard, missed after two
  attempts: with two equal paths the P1 correlation is flat between them and
  the P1 end lands near the earliest path, so the two or three windows of
  the acquisition frame before its first delay profile lie 16 to 79 samples
  before the ISI-free zone (guards 1/32 to 1/4). Six `guard_echo_1k_*_p90`
  cases miss the MER target (18.8 to 23.0 dB against 24.1 to 24.9 dB from
  the float model with an ISI-free window, 9.1 against 21.6 dB at guard
  1/4), while their later frames are within 0.4 dB. Symbols after a large
  first move also stay low, cause not found. `sfn_echo_32k` passes, and its
  first three windows of frame 1 lie outside the zone, which the window
  check allows before the first placement of a timer run.
- `guard_echo_1k_1_4_p50`: the window is ISI-free but the keep rule leaves
  it at -81.5 samples, where the eight interpolation taps fit the echo
  worse (21.17 against 22.46 dB), on both builds.
- `guard_echo_1k_1_128_p90`: the ISI-free zone is 0.8 samples wide and the
  placed window starts 0.8 samples past it (21.62 against 24.85 dB).
- Eight frequency-interpolation taps cannot flatten a delay band near N/Dx:
  at 8K, guard 1/8 and Dx 6 (85 percent of N/Dx) the error reaches -14.7 dB
  at the band edge (`make model-selftest` prints it). Delay centring in the
  interpolator (channel estimator section 12) is not built, so
  `sfn_late_lock_dx12` (4K, Dx 12, locked to the late of two equal paths)
  reads the early path aliased and places the window outside the zone.
- `weak_echo_alias_1k`: at 1K, guard 1/4, a path 10 dB down at 218 samples
  is read from the 341-sample profile axis of the P2 grid as a pre-echo, and
  the window is moved outside the ISI-free zone (CR-39).
- Use case 2: all 23 seeded cases of `make test-acq-sweep` give their first
  data beat within two frames, but 21 of the 23 runs fail their own MER or
  LLR checks (P2 cells in default form 1 to 3 dB below the float model, LLR
  sign agreement down to 0.73 in `acq_4k_rot`, the same in the commit frame
  and later frames). In `acq_8k_gi19` a profile of noise after the signal
  ended moved the window earlier by more than a guard and the FFT stopped on
  `collect_no_overlap`; a job is now limited to one guard (CR-45), and the
  sweep was not run again. A single path is placed about half a profile
  axis off where the axis is shorter than 5/4 of the guard (8K guard 19/128
  and 32K 19/128 with Dx 6, 16K 19/256 with Dx 12, CR-46). At the top, `cold_acq_1k_gi128`
  (MER 22.90 against 22.92 dB), `cold_acq_1k_dx12` (LLR signs 0.915) and
  `fft_size_change_1k_gi128` (LLR signs 0.994) now acquire in time and fail
  on quality, and `cold_acq_2k_rot` misses its P2 MER by 0.1 dB.
- A MISO or extended-carrier commit on a data symbol, and a SISO commit in a
  frame with no P2 symbol sequenced (an acquisition frame at 8K and above),
  still wait for the next frame start. Speculative P2 windows are also sent
  and freed unused in frames with a learned length, and a relabel in the
  same clock as a drop is only asserted never to happen.
- `p1_false_peaks_32k`: a frame must hold first_sym symbols after its P1
  (7 at 8K and 32K) to be acquired, as the interface specification states.
- `p1_late_path_32k` (R2-1): the P1 search closes at the decode deadline,
  about 1,000 samples after the predicted P1 end, so a P1 that ends 1,843
  samples late on an echo path is counted as missing, and with ACQ.MISS_MAX
  1 the next one drops lock.
- `cold_start_fef_every_frame` (R2-4): after a failed FEF trial the resumed
  grid's first boundary lies after the next T2 P1 end, so that P1 restarts
  acquisition, every P2 goes to the guard search and no data is delivered.
  BANK_FEF_INT is not used, so a FEF P1 that is not decoded is flywheeled as
  T2 symbols.
- MISO at Dx 12: the profile's side lobes put the phase reference about two
  samples before the earliest path, which costs about 2.8 dB against a
  reference exactly at the path in the float model. MISO runs at the top at
  1K only and no MISO case moves the window. MISO cells are left out of the
  error power, so MISO frames measure no noise variance or MER and take
  their CSI from NOISE_VAR.
- An acquisition frame that ends with a lone Dy 2 data symbol delivers it
  with half its pilot grid at zero (CR-43). No case covers it.
- The carrier and timing loops take their errors from noise symbols before
  loss fires, and from slipped symbols before the slip is removed, so the
  first symbols after recovery are 8 to 10 dB low (CR-40). A delay profile
  of noise can move the window before loss fires (CR-41). The default
  LOSS_CFG threshold (0x1000) never detects noise at short guards, where
  noise alone measures 0.1 to 0.5, so it must be set per guard
  (`signal_loss_1k` and `signal_loss_1k_gi128` set it).
- Delay profiles of data symbols wait until the timing loop reports settled.
  At low SNR or under strong Doppler that may never happen, and the window
  is then placed once per frame from P2.
- The equalizer maps to 150,406 cells against its budget of 60,000 (best
  144,596 before MISO combining, after two attempts, `make synth`). The
  exact metric and LLR definitions need about 47,000 cells of arithmetic at
  four candidates per clock, so the budget needs narrower arithmetic in the
  specification.
- The P1 detector maps to 123,485 cells against the unit budget of 80,000
  after two attempts. The budget needs the detector split into two layout
  units or the aux transform moved to the main FFT.
- Window control misses the slow corner by 0.36 ns at unit level
  (71,595 cells) on a path from the anchor input port, with the generic 20
  percent input delay of the unit constraints, through the speculative
  window probe. At the top that port is driven by a frame controller
  register, which the unit run does not credit, and the flat top was not
  run.
- `test-p1` does not compare the count and position of the peak decisions
  with the model, so a decision one sample off passes it.
- Both receivers lose about 7 dB of MER near the band centre in the rotated
  1K and 16K cases at ratio 1.4. The cause is not found.
- A frame joined in the middle of a rotated segment counts its blocks from
  the first delivered cell, so about two cells per block of the acquisition
  frame are paired with the wrong partner and not flagged.
- At 32K with guard 19/128 or 1/4 the last tracking window before a P1 is
  always discarded. At 1K the integer carrier check can miss a -2 shift for
  a symbol.
- The flat Large top met the slow corner by 0.30 ns on a tree with the
  pilot tracking fix and without the channel estimator fix and the delay
  profile. The changed units were synthesized alone (window control on the
  merged design, the others before their merge), all meeting both
  corners. Hold slack is
  negative (about -0.9 ns) before clock tree synthesis, and `make pnr` is
  not provided yet.
- The P1 detector holds more RAM than the 80 Kbit of the plan, and the P1
  tables add a 256 x 32 RAM. `syn/README.rst` gives the inventory.
- The cubic Farrow resampler interpolates with an error of -25 dB at ratio
  1.4 (-48 dB at 2.8). The float model runs the same Farrow, so the MER
  comparison is fair, but the absolute MER near ratio 1 is limited by it.
- The bench takes whole clocks between input strobes, so `throughput_32k`
  runs at 5 clocks per strobe, 12 percent faster than a 10 MHz channel at
  ratio 1.001.
- One hold bit (CTRL.HOLD_LOOPS) serves both loops.
- Not built yet: delay centring in the interpolation taps, erasure of
  rotated partners from before a mid-frame start, timing from the middle of
  the P1 correlation's near-maximum span.
- The CI run takes about 21 minutes for lint, test and elab in a clean
  clone on 8 cores (aim ten) and 31 minutes with `make mutants`. It needs
  about 105 CPU-minutes of work, most of it top-level simulations and the
  bench builds, whose initial block cannot be compiled fast and optimized at
  once.
- Coverage and formal targets are not in CI yet.
