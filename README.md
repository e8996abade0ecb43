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
  whole acceptance range of a late P1. Part A is read at a path end, found
  from the rising edge of an early part of the C-A correlation, and that
  early part also passes a P1 whose two paths cancel in the whole sum. The
  same path end is reported as the P1 end, so the grid start, the P1 window
  and the delay-profile reference all read it. Only
  the fraction of the P1 result that starts acquisition reaches the NCO, at
  that result. The P1 tables sit in a RAM.
- Guard detection by symbol period over the guards allowed by S2, which
  holds under a 0 dB echo anywhere inside the guard and passes only
  candidates whose share of the compared prefix energy is near the best.
  At 16K and 32K a lag trial on the symbol before the search first picks
  the partner lag of the prefix copy within N/16384 samples of N, so a
  sampling offset of 50 ppm leaves the correlation above the gate. Symbol timer carried
  across P1, FFT window commands. The first windows of a searched grid are
  placed from a prefix mismatch after the guard decision that the carrier
  phase of the search turns back, so a carrier offset and a sampling drift
  leave it in the middle of the span where every path repeats its own
  prefix, and no window is sent before that placement.
- Window placement from the delay profile: the interpolated pilot grid of the
  channel estimator goes through the P1 detector's aux transform, lent
  between P1s, and the window is moved into the middle of the ISI-free zone
  when the paths come near its edges. A P1 takes the transform back. Where
  the profile's delay axis is too short to tell a channel from its alias,
  the reading whose paths give the mean delay nearest the one that the
  cyclic-prefix correlation of the tracking windows measures is taken, and
  where the axis holds 512 bins or more the best two readings are weighed
  again by the mean that the tracking windows would give with their paths
  clipped. A job can move the window up to half a guard plus the advance
  before the grid boundary.
  Where the axis leaves room for one reading only, the slot boundary stands
  in for that mean, so the first reading waits for no tracking window, and
  a profile whose strongest path does not stand above the bin floor, or
  whose paths fit no reading, places nothing. Grids of data symbols are profiled
  only once pilot tracking reports the timing loop settled. In MISO frames
  the phase reference sits on the earliest profiled path, and in an
  acquisition frame on the end of the ISI-free zone measured from the
  prefixes. The grid anchored after a timed FEF interval keeps the advance
  and the placement, so the next frame is windowed from P2 symbol 0 where
  the frame before the FEF was, and in MISO its first profile takes the
  phase reference again. Every other new grid starts without a placement.
- Guard tracking of every symbol (fine timing, cyclic-prefix phase, guard
  metric) with loss of signal from a coherent sum of eight tracking windows,
  each adding its largest moving sum among the positions whose coherent
  running average of moving sums reaches 3/4 of the largest, normalised so that the reset threshold serves every
  guard.
- Memory-based FFT from 1K to 32K: two sets of four single-port banks used
  ping-pong, one radix-4 butterfly per clock, block floating point, unload in
  carrier order with a phase ramp for window moves.
- Common phase per symbol from continual pilots, and from differential sums
  over shared pilots for P2 and frame-closing symbols. Sampling offset from
  the phase steps between adjacent 512-carrier band sums of the continual
  pilots, which do not wrap within the resampler's tracking range, and
  carrier and timing loops that steer
  the NCO and the resampler at symbol boundaries, updated only from adjacent
  symbols whose own pilot sum or differential sum is coherent (the
  magnitudes of its sums over bands of 512 carriers against the sum of its
  term amplitudes, so a
  sampling drift passes and a symbol of noise at any power and the symbol
  after it are skipped), skipped while a carrier slip is held, and held by
  CTRL.HOLD_LOOPS. The first slipped symbol comes after the error of a
  part-slipped one, so it also removes that update. A residual integer
  carrier offset is found from coherent shift sums of the continual pilots
  against the previous symbol, formed per band of 512 carriers so that a
  sampling drift does not spread them, which the nulls of an echo inside
  the guard do not move, and corrected at a symbol boundary.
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
  symbol, or after an end-of-frame or drop marker, are flagged
  (tuser.csi_default).
- Frame state machine (SEARCH, GUARD, TRACK), parameter banks tied to the P1
  mode with commit validation, parameters-needed state with trial grids that
  only a decoded P1 keeps (the FFT takes its samples 256 samples late, so the
  first P2 window of a trial lies ahead of it), a FEF P1 that ends the
  frame in that state so the next T2 P1 is windowed on its own position, a
  SISO commit taken at the next symbol from the P2 seed, a learned frame
  length, timed and open FEF intervals on the schedule of BANK_FEF_INT,
  per-symbol MER with a 16-entry history, counters and maskable interrupts
  for the error table, loss and carrier slip, and status registers for the
  window and tracking measurements. The Small build ignores a 32K or MISO P1
  and flags it as unsupported.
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
| `dv/mutants/` | Mutant table, the eqy proofs of its equivalent rows, and the scripts that draw and run it |
| `dv/formal/` | SymbiYosys harnesses and task files |
| `syn/` | Synthesis and timing scripts |

## Running

The tools are Verilator 5.052, slang, Yosys with read_slang, GNU make and
Python 3 with NumPy, SciPy and PyYAML. `make mutants` also needs eqy with
SymbiYosys, Yices and Bitwuzla. The test command is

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
time and ends with the pass and fail counts. A run listed in
`dv/tb/known_failing.txt` is printed as known and not counted only when each
of its failed checks is listed for it and within its listed figure; any
other failure fails the run.

CI (`.ci/run`) installs the Python packages, runs `make lint test elab` and
then `make mutants`. Outside CI are the following targets, because each
would exceed the CI time aim on its own or does not pass yet:

| Target | What it runs |
| --- | --- |
| `make synth` | synthesis and timing of every unit of both builds and of the flat Large and Small tops, about an hour on eight cores (`make -C syn flat FLAT=large` runs one flat top) |
| `make pnr` | the OpenROAD flow on every unit (`DESIGN=<unit> PNR_BUILD=<build>` for one), then the gate-level checks (`syn/README.rst`) |
| `make formal` | SymbiYosys proofs of the FIFO, the output stage, the APB register file, the FFT set ownership and unload, and the frame state machine |
| `make coverage` | the top-level bench with line, branch and covergroup coverage; `COV_SET=short` runs the short set |
| `make test-window-sweep` | the 60-case guard sweep at 1K, 8K and 32K |
| `make p1-metric` | the P1 threshold measurement |
| `make p1-frac-echo` | P1_LAST FRAC under a 0 dB echo, a P1 bench sweep of echo delay and phase and three TRACK runs, about five minutes |
| `make test-sfn-echo-long`, `make test-track-200` | use case 1 |
| `make test-acq-sweep` | use case 2, 23 seeded modes |
| `make test-sfn-late-32k`, `make test-profile-axis-32k`, `make test-track-edge-32k` | 32K late lock, profile axis and tracking window cases |
| `make test-wzone-long`, `make test-drift-32k`, `make test-loss-draw` | further draws of the window zone and P1 end cases, the 32K cases at +-50 ppm, and the loss test under a 0 dB echo 4 samples late at 1K guard 1/128 |

## Measured results

The figures below name the make target that measured them. Rows that say
"earlier tree" were measured on a branch before the last merges and were not
run again on the tree as it stands.

| Item | Target | Measured | Make target |
| --- | --- | --- | --- |
| Lint, Verilator `-Wall` and slang, Large and Small | clean | clean | `make lint` |
| Latches, loops, undriven or multiply driven nets | none | none | `make elab` |
| FFT bit-true against the model, 1K to 32K, both builds | every carrier | every run | `make test-fft` |
| FFT compute, 32K | about 65,600 clocks | 65,601 clocks | `make test-fft` |
| P1 decode after the P1 end | at most 5,000 clocks | every result 4,102 clocks after its peak decision, at most 4,462 clocks after the P1 end | `make test-p1` |
| P1 peak decisions against the model | same position and count | 9 of 9 runs | `make test-p1` |
| P1_LAST FRAC under a 0 dB echo, on the P1 bench with the echo swept from 1 to 8,192 samples in four or eight phases amid the data and P2 symbols of every FFT size, 30 dB SNR (9,104 P1s), and read in TRACK (`frac_echo_1k_gi4` at 190 samples, `frac_echo_2k_gi4` at 230.4, `frac_echo_8k_gi4` at 1,843.2) | within 1,000 LSB up to 256 samples and 4,000 LSB beyond, none within one sample of 1,024 (Interface section 6.5) | bench 790 LSB up to 256 samples, 2,996 from 257 to 1,023 and 1,917 from 1,025 to 8,192, and up to 31,429 within one sample of 1,024; TRACK 223, 290 and 517 LSB | `make p1-frac-echo` |
| P1 detection and decode under a 0 dB echo, on the P1 bench with the echo swept from 2 to 8,192 samples in four to seventeen phases amid the data and P2 symbols of every FFT size, 35 dB SNR, reset thresholds, the team carrier map and three maps of runs and gaps of 1 to 6 carriers (1,326 P1s) | every P1 gives a result, every result decoded with the sent S1 and S2, one result per P1, its end within 16 samples of the earliest path | every P1 gives a result, but 16 results fail their decode threshold (414 to 528 samples, 864 to 2,048, 1,024 and one at 188), one of them with a wrong S1, 349 results repeat a P1 and 917 of 1,675 ends lie more than 16 samples off the earliest path, missed (known issue) | `make test-p1` |
| Highest P1 correlator metric of a data or P2 prefix, every size and guard | below the reset threshold 0.45 | 0.323 (1K, guard 1/4), earlier tree | `make p1-metric` |
| Guard found under a 0 dB echo at 10, 50 and 90 percent of every guard of the S2 group, 1K, 8K and 32K, 25 dB SNR | every case | 60 of 60 with the share test, before the last merges | `make test-window-sweep` |
| Channel estimator bit-true, 1K to 32K, Dy 2, 4 and 16, MISO at Dx 3, 6 and 12, delay centring | every cell, H1 and H2 | every run (32 runs, with delay centring at moves of -180 to +243 samples) | `make test-chan_est` |
| Demapper against the model, every constellation, rotated, joined and MISO pairs | every beat | 39 of 39 runs | `make test-eq_demap` |
| Delay-profile placement against an independent calculation, 1K to 32K, both builds | every job | 43 profiles, 145 checks, every one passing | `make test-window` |
| 0 dB echo at 90 percent of a quarter guard on a profile axis shorter than two guards, 2K Small (`profile_alias_2k_1_4_p90`, three phases), and a pre-echo 6 dB down 3,686 samples early at 16K guard 1/4 (`profile_alias_16k_1_4_pre`) | true paths read, every window in the ISI-free zone after the first profile, cells within the float model | true paths read and every window in the zone after the first profile in all four; LLR signs 0.98554 to 0.99746 against 0.999 and one 16K symbol 6.3 dB low, missed (known issues) | `make test` |
| Top level, bit-true cases (`p1_to_llr_1k_ideal`, `p2_segments_1k`, `advance_clamp_1k`, `cfo_boundary_1k_ideal`, `fc_backpressure_1k`) | every beat | every beat equal | `make test` |
| Top level, 1K AWGN 20 dB (`awgn_1k`), equalized MER | within 0.5 dB of the float model | 19.07 dB against 19.07 dB | `make test` |
| Use case 3, LLR signs against an exhaustive float max-log demapper on the block's own cells (`llr_quality_1k`) | at least 99.9 percent per constellation | 100 percent for every constellation, rotated and not | `make test` |
| Use case 3, LLR signs against the float receiver at Dx 12 and 24 (`llr_dx12_1k`, `llr_dx24_2k`) | at least 99.9 percent | 99.229 and 93.511 percent (known issues) | `make test` |
| Use case 4, 32K, guard 1/128, strobes 5 clocks apart, 256QAM, sink ready 70 percent (`throughput_32k`) | no overflow, latency at most Dy + 2 = 6 symbol periods | no overflow, latency 4.34 median, 4.41 worst | `make test` |
| Use case 2, cold acquisition over 23 seeded modes | 95 percent pass within two frames | 20 of 23 give their first data beat within two frames (`acq_1k_rot` 2.017, `acq_32k_gi128` 2.096 and `acq_32k_gi19` 2.505 frames miss), and 11 of the 23 miss their LLR sign check (0.842 to 0.9988), measured on the branch that removed the speculative FFT path (known issue) | `make test-acq-sweep` |
| Use case 1, 32K, guard 1/128, 256QAM, 25 dB, 0 dB echo at 90 percent of the guard (`sfn_echo_32k`, the CI case) | MER within 0.5 dB of the float model, every window ISI-free | 12.24 dB against 13.11 dB, missed (known issue) | `make test` |
| Use case 1, the same channel over 61 symbols (`sfn_echo_32k_frames`) | MER within 0.5 dB of the float model, every window ISI-free | 9.45 dB against 8.51 dB, 59 windows all ISI-free from the first delivered symbol, earlier tree (not run on this one) | `make test-sfn-echo-long` |
| Use case 1, 8K, carrier-offset ramp and 50 ppm over 214 symbols (`track_ramp_8k_200`) | no cell slip | no slip, 212 windows in the zone, MER 17.63 dB against 18.15 dB (0.02 dB short), earlier tree (window control branch) | `make test-track-200` |
| 0 dB echo at 10, 50 and 90 percent of every guard, 1K (`guard_echo_1k_*`) | MER within 0.5 dB of the float model, every window ISI-free from the first delivered symbol | 21 of 21 pass, every window in the zone from the first delivered symbol | `make test` |
| Tracking under a 0 dB echo at guard 1/128 with +50 ppm and a carrier ramp, 1K echo at 4 samples (`track_echo_1k_gi128`) and 2K at 90 percent of the guard (`track_echo_2k_gi128_p90`) | lock kept, every symbol delivered, every window ISI-free, P1 FRAC within 256 LSB | both pass, FRAC at most 76 and 86 LSB | `make test` |
| Carrier step of one carrier part-way through a data symbol in TRACK (`int_slip_in_symbol_1k`, `int_slip_in_symbol_late_1k`) | LLR signs of the next frames at least 99.9 percent, next P1s within 64 LSB | 99.982 and 99.993 percent, FRAC at most 5 LSB | `make test` |
| Fade of 4 or 5 symbol periods to the noise floor in TRACK, 1K guard 1/128 (`fade_1k_gi128_*`, five cases) | at most 8 cells per symbol off the float model where the estimate reads no faded pilot, next P1 within 64 LSB | at most 4 cells, FRAC -3 to +12 LSB | `make test` |
| Timed FEFs under a 0 dB echo at 90 percent of the guard, 1K (`fef_echo_1k_*`, `fef_echo_cells_1k_*`) | every window ISI-free, P2 cells after each FEF as before it | guards 1/8 and 1/16 pass, 19/128 and 19/256 fail on frames before the first FEF (known issues) | `make test` |
| 0 dB echo at 461 samples at 2K guard 1/4, four phases, both builds (`window_echo_2k_1_4_*`, `window_echo_small_2k_1_4_*`) | every window in the zone from the first, the first window of a searched grid within a quarter of the zone width of its middle | 8 of 8 pass | `make test` |
| 10 dB echo at 90 percent of the guard, Small, 2K guard 1/4 and 1/8, 8K guard 1/4 (`window_weak_small_*`) | as above, over five frames of readings | 6 of 7 pass; at 2K guard 1/8 one first window lies 10.8 samples off the middle (limit 6.5, known issue) | `make test` |
| Windows under a 0 dB echo near the guard length with the first P1 end early, 2K guard 1/4 at 461 samples, 1K guard 1/4 at 214, Small 2K guard 1/8 at 230, and a 10 dB echo at 461 samples at 2K guard 1/4 (`wzone_*`) | every window in the zone from the first, the first within a quarter of the zone width of its middle | every case fails on its first placement, and the 2K guard 1/8 case also on 6 windows before its first job (known issues) | `make test` |
| P1 ends under a 0 dB echo at 432 samples (Small) and 461 samples (Large) at 2K guard 1/4 (`p1_echo_top_*`) | every P1 decoded, none low or missing, every end within 16 samples of the earliest path | every P1 decoded with CNT_P1_LOW and CNT_P1_MISS at 0, but 3 and 4 ends lie off the earliest path, up to 468 samples (known issues) | `make test` |
| 32K, guard 1/32 and 1/128, one path, +50 and -50 ppm (`drift_32k_gi32_p50` in CI, the others by `make test-drift-32k`) | acquisition at the first P1, ratio within 10 ppm, every symbol of frame 3 at 27 dB and with the float model | `drift_32k_gi32_p50` passes; the long three passed on the branches of this tree before the merge | `make test` |
| Timing loop under +-50 ppm, 2K and 8K guard 1/4 (`track_gate_2k_p50`, `track_gate_8k_p50`) | ratio within 10 ppm of the offset, MER floor, LLR signs of the later frames | both pass | `make test` |
| Integer carrier check under a 0 dB echo at 188 samples at 1K guard 1/4, five continual pilot tables and phases (`int_echo_1k_gi4_188_*`) | no slip, LLR signs at least 0.99 | 5 of 5 pass, 4 of them declared false slips before the coherent shift sums | `make test` |
| Integer carrier check at 32K guard 1/4 under +50 ppm with a +1 slip and under -50 ppm and a 0 dB echo with a -1 slip, on the pilot tracking bench | both slips declared | both declared, bit-true with the model | `make test-window` |
| Loss test under a 0 dB echo 4 samples late at 1K guard 1/128, 34 dB, 50 ppm, six phases (`loss_echo_1k_gi128_*`) and three noise seeds at -2.92 rad (`loss_draw_1k_gi128_m292_*`) | no loss, every symbol delivered | 8 of 9 pass; in `_s4` no loss is raised, but the P1 of frame 4 is reported about 45 samples early, counted missing, and frame 4 is lost (known issue) | `make test` |
| P1 decode under a 0 dB echo at the top level (`p1_decode_1k_gi4_188`, `p1_decode_2k_gi4_461_*`, and `p1_decode_8k_gi4_1000`, `_1843`, `p1_decode_1k_gi8_100`) | every P1 decoded, lock from the first P1, every window in the zone | every case passes | `make test` |
| FRAC of the first P1 of TRACK after acquisition under a 0 dB echo at 461 samples and about 0.35 carriers (`p1_frac_echo_2k_gi4_461`, `_neg_small`) | within 4,000 LSB, the first frame as later ones | FRAC +99 and -230 LSB, P2 symbol 0 of frame 1 low in the Large case (known issue) | `make test` |
| Sink stall of about ten symbols (`sink_stall_1k`, `rotated_sink_stall`, `rotated_stall_16k`) | one overflow, every accepted cell once and intact | as targeted, the cut rotated cell erased | `make test` |
| Top level, cases and bench tests run, some cases also on the Small build | every run | 186 of 223 pass, 37 fail on exactly their listed checks and figures (`dv/tb/known_failing.txt`), on the merged tree before its known-failing list was brought up to date | `make test` |
| Proofs at small sizes | every task proved | 8 of 8 tasks: FIFO at depths 2, 3 and 4, output stage, APB register file, FFT set ownership and unload, frame states with the restored frame-hold property (k-induction at depth 8) | `make formal` |
| Line and branch coverage, top-level bench, short set of 35 cases and 6 bench tests | 90 percent | 96.8 percent of lines and 95.8 percent of branches, 90 of 138 covergroup bins, earlier tree | `make coverage COV_SET=short` |
| Timing at 64 MHz, flat tops, slow and fast corners | no negative setup slack | Large +0.025 ns slow and 7.767 ns fast (627,737 cells), Small -0.236 ns slow (599,946 cells), before the last window control change (known issue) | `make -C syn flat FLAT="small large"` |
| Soft reset paths through the clear arcs into hard-reset registers, flat tops | no negative setup or hold slack | setup -1.953 ns (Large) and -2.228 ns (Small) slow, at the event counters (known issue) | `make -C syn flat FLAT="small large"` |
| Timing at 64 MHz, units changed since | no negative setup slack | window control 1.067 ns slow, pilot tracking 2.20 ns, channel estimator 5.0 ns, P1 detector 0.239 ns, frame controller 3.587 ns (soft reset paths 0.270 ns, before its P1 fraction gate), equalizer 0.827 ns | `make synth` unit targets |
| Cells, Large | no unit above 80,000, the equalizer at most 60,000 | equalizer 151,290, P1 detector 121,698 and window control 108,940 miss; channel estimator 78,795, FFT 68,597, input conditioning 31,102, pilot tracking 47,725, frame controller 26,706 (before its P1 fraction gate) | `make synth` unit targets |
| SRAM in the RAM wrappers | about half in Small | 5,604,332 bits Large, 2,893,292 bits Small, before the tap copy of the channel estimator (one 256 x 64 two-port macro) | `make synth` |
| Layout, unit by unit | every net routed, no DRC violation, no negative slack | no unit routed: the equalizer and input conditioning reached detailed routing (setup -1.031 and +0.515 ns slow after global routing), the channel estimator was stopped in detailed routing, the P1 detector and the FFT failed in global routing (known issues) | `make pnr DESIGN=<unit> PNR_BUILD=large` |
| Mutants, 67 one-line faults over the eight units | every one killed, at most two waived | 63 killed, 4 proved equivalent by eqy (rows 12, 34, 69 and 80), none waived, no survivor | `make mutants` |
| `make lint test elab` in a clean clone, 8 cores, Python packages installed first | about ten minutes | about 27 minutes for lint, test and elab on an otherwise idle machine, then about 45 minutes for `make mutants` (missed, known issue) | `bash .ci/run` |

## Known issues

Each line is a failing test, a missed target, a weakness or a feature not
yet built. The failing top-level runs are listed with their reasons in
`dv/tb/known_failing.txt`. A mutant that still needs a test would be listed
in `dv/mutants/known_survivors.tsv`, which holds no row.

- `cfo_both_integer_2k`, `cfo_data_half_2k` and `cfo_data_integer_2k`
  (about 13 dB against 24 dB) passed before the first windows were placed
  from the prefix correlation and fail since. With the placement measure
  turned back by the carrier phase of the search, their first windows lie
  in the middle of the zone (-127.5 samples of -256 to 0) and the MER is
  unchanged, so the cause lies elsewhere and is not found.
- Regressions on an earlier merged tree, causes not isolated:
  `track_ramp_8k` (5.07 dB against 8.78 dB), `window_move_mid_frame_1k`
  (one symbol after the forced move 0.8 dB low) and `p1_late_path_32k` (no
  symbol of the acquisition frame delivered). `eqcell_dx12_1k` and
  `miso_dx3_1k` pass again since the float front end samples at the
  resampler phase of the design, with margins of 0.44 and 0.46 dB.
- Symbols whose grid points have no pilot occurrence leave with a zero
  channel, zero CSI and zero LLRs (Channel Estimator, section 5.5.1), and
  the checks still count them: as sign disagreements in `p1_jitter_gi8`
  (0.96537, frame 0 symbols 21 to 23 at guard 1/128, where the eight
  placement symbols put the first window) and `miso_8k` (0.78753), and as
  a 0 dB recovery symbol in `signal_loss_1k_gi128` (the recovered frame is
  acquired at data symbol 21 of 24).
- `sfn_late_lock_32k` (`make test-sfn-late-32k`) was not run again since the
  delay profile is read through the prefix mean; `sfn_late_lock_dx12`, which
  failed on the same aliased reading, now passes.
- Where more than two readings fit a short delay axis, only the two whose
  unclipped mean delays lie nearest the prefix mean of the tracking windows
  are weighed by their clipped means (Window Control, section 7.5). Spans
  of 1.12 guards and below the guard (section 7.4) cannot hold every
  spread that fits the guard.
- A job reaches the middle of the zone only while the grid boundary lies
  within half a guard of the guard start of the earliest path (Window
  Control, section 7.6). The P1 end leads of 19 to 43 samples seen under a
  0 dB echo exceed that at guards of 64 samples or less. The keep rule of
  section 7.6 does not know the bank's Dx, so at guard 19/128 with Dx 6 and
  19/256 with Dx 12 a kept path can lie slightly outside the FI_TAPS band
  of interface section 7. At 1K guard 1/32 with Dx 24 a MISO job with a
  weighing pass takes about 2,100 of the 2,112 samples of two symbols.
- Where two readings can fit the delay axis, a timer run still waits for
  sixteen tracking windows before its first reading, so at 16K the first
  placement of `profile_alias_16k_1_4_pre` falls in frame 3.
- `profile_alias_2k_1_4_p90` (three phases): with every window in the zone
  and the paths read right, 0.3 to 1.4 percent of LLR signs differ from the
  float receiver (0.98554 to 0.99746), and in the first phase frame 1 is
  windowed at -45.8 samples before the first placement. The same check at
  guard 1/8 gives 0.99845. `profile_alias_16k_1_4_pre`: frame 2 symbol 2,
  before any move, reads 20.18 dB against 26.51 dB, also on the earlier
  reading rule. Causes not found.
- MISO: the error power leaves MISO cells out (not built, the equalizer is
  over its budget), so MISO frames measure no noise variance or MER
  (`miso_8k`, `miso_window_move_1k`). MISO frames still take a new phase
  reference in mid-frame, and after a mid-frame move both receivers lose
  about 14 dB. At 1K with Dx 24 every frame is about 1 dB below the float
  model (`miso_dx24_1k` 17.29 against 18.20 dB, `miso_dx24_1k_gi128` 27.57
  against 28.65 dB), with every LLR sign right. The float model times its
  MISO reference ideally, while the design's is a whole number of samples,
  so a fractional window move is the likely mend. Carriers 841 to 852 of
  that geometry, past the last Dx 24 grid carrier, reach only 12 to 14 dB
  in both the design and the float model, because the half-step MISO grid
  ends at 828 and the taps hold one value over 24 carriers.
- `lone_dy2_symbol_8k`: the lone symbol is now flagged by a zero channel
  and zero CSI, as the channel estimator section states, but the case still
  checks its MER, and the next P2 symbol runs on the reset NOISE_VAR.
- `int_slip_1k`, `int_slip_m2_1k`: the first symbol of the frame after a
  removed slip inherits the noise variance of the last slipped symbol
  (17.85 dB against 23.91 dB). An end-of-frame or drop marker returns the
  noise variance to NOISE_VAR, but a slip sends none. Giving the symbols
  equalized from slipped pilots a zero channel is the likely mend.
- LLR signs against the float receiver miss 0.999 at Dx 12 and 24
  (`llr_dx12_1k` 0.98804, `llr_dx24_2k` 0.93435) and in
  `cold_acq_2k_rot` (0.99897), while the demapper agrees with exhaustive
  max-log on its own cells. Cause not found.
- `rotated_join_1k`: one cell of the joined block is paired with neither
  partner in the check.
- Use case 2: `make test-acq-sweep` gives 20 of 23 cases within two frames
  against 95 percent, and 11 of the 23 miss their LLR sign check (0.842 to
  0.9988), causes not analysed. A MISO or extended-carrier commit with Dy
  16, or close to the frame end, still waits for the next frame.
- `p1_false_peaks_32k`: a frame must hold first_sym symbols after its P1
  (7 at 32K, 7 or 8 at 8K and 11 to 13 at the other sizes) to be acquired,
  as the interface specification states.
- `make formal` passes on this tree but is not part of CI.
- After a timed FEF the windows keep the placement found before it, and
  the drift during the FEF is not corrected. They stay in the ISI-free
  zone only while the residual sampling error times the FEF length stays
  within the placement margin (6.4 samples at 1K guard 1/8 under a 0 dB
  echo at 90 percent of the guard, about 6 ppm over 100 ms), until the
  first delay-profile job of the new frame places the window again (design
  review R5-5). Where the kept window of P2 symbol 0 has already passed
  the FFT (guards of 3,209 samples or more with a short FEF), the frame is
  windowed without a placement until its first job (R5-12).
- The loop gate judges a symbol by the coherence of its own pilot sum. On
  noise alone a 1K symbol passes in about 0.011 percent of symbols (Pilot
  Tracking, section 6.5), so a fade lets an update through now and then.
- Window control maps to 108,940 cells against the target of 80,000, from
  the `make synth` unit target. The weighing of two readings adds about
  10,300 cells, the lag trial about 3,100 and the coherent loss averages
  about 1,600.
- `track_gate_32k_p50` (long) transmits guard 1/4, which no 32K S2 group
  holds, so its guard can never be found; the case, not the design, is
  wrong and was left as it is. `track_gate_32k_gi128_p50` (long) was run
  only on the lag-trial branch before the banded integer check joined it:
  acquired at the first P1 with the ratio within 10 ppm, but LLR signs
  0.445 and the MER floor missed. The `drift_32k_*` cases cover the same
  channels.
- The float receiver still takes its timing slope from the halves of the
  continual pilot sum, while Pilot Tracking section 6.3 now takes it from
  the steps between adjacent band sums, so float comparisons under a
  drift beyond about 1.2 samples per symbol are not meaningful.
- `track_gate_16k_m50` (long, Large) reads 30.47 dB against 32.21 dB on
  the Small build for the same input, because the Large build places the
  window near the middle of the zone, where the 8-tap interpolation taps
  of the case's table have their largest ripple (-33.8 dB at 2,048 samples
  against -37.8 dB at 1,203). The long `track_gate_16k_*` cases were run
  on the branches of this tree, not on the merged tree.
- `fef_echo_1k_19_256_p90` and `fef_echo_cells_1k_19_256_p90`: the
  windows of the acquisition frame at symbols 14 to 16, before the first
  placement, lie at -36.5 samples against the zone of -7.6 to 0.0, and 13
  P2 cells after the first FEF differ in sign from the float receiver
  (0.99857). `fef_echo_1k_19_128_p90` passed before and now fails on 11
  P2 cells of frame 1 (0.99879) with every window in the zone, since its
  first move comes at frame 0 symbol 17 instead of frame 1 symbol 8.
- Small regressions since only the acquisition fraction reaches the NCO,
  at its P1 result: `miso_dx3_1k` is 0.52 dB below the float model
  (0.46 dB before), and `window_move_mid_frame_1k`, `miso_window_move_1k`
  and `cold_acq_2k_rot` moved by 0.01 dB or 0.0001 of the LLR signs beyond
  their earlier figures. Causes not isolated further.
- Regressions of the P1 end, slope and window changes of this tree:
  `fef_echo_1k_19_256_p90` LLR signs 0.98895 over the run (the band-step
  slope alone gives it), `int_echo_1k_gi4_188_p529` 0.98954 after
  acquisition (the P1 end alone gives it), `profile_alias_16k_1_4_pre`
  25.56 dB against 26.54 dB and its frame 2 symbol 2 at 19.78 dB (the
  placement run level alone gives it),
  `profile_alias_2k_1_4_p90_phase2` 0.99635, and four symbols of frame 1
  of `p1_frac_echo_2k_gi4_461` below the later frames. Causes not
  analysed.
- The formal harness of the frame state machine proves that anchor_keep is
  raised only with an anchor, but not that it is raised only for the
  anchor of a timed FEF (that property failed induction at depth 8).
- At 1K guard 1/8 under a 0 dB echo at 90 percent of the guard, one seed
  of two tried (3811) had the guard search pick 1/128, in both the design
  and the float model, because the 1/128 candidate passes the share test
  on that channel. The timed-FEF cases use another seed.
- With the FFT sample delay every trial windows P2 symbol 0 itself, which
  clears the candidate of the learned frame length, so no frame length is
  learned in practice and a missing P1 without a bank is neither counted
  nor flywheeled (design review R4-11). A host load of NCO_FREQ or RATIO
  during an open FEF interval lands inside the window of P2 symbol 0 of the
  next trial (R4-12).
- Coverage was measured on the short set and before the last merges. No
  case uses extended carriers, and 48 of 138 covergroup bins are unhit
  (reasons in the verification plan, section 10.3).
- Layout: `make pnr` fails, because no unit has been routed to the end.
  It lays out every unit of the Large build and the five Small units whose
  netlist differs, from one config and SDC, and fails on any stage short of
  the final one, an unrouted net, a router DRC violation or a negative
  slack at either corner. The figures below come from runs of the unit
  target (`make pnr DESIGN=<unit> PNR_BUILD=large`) started before the last
  window control change; window control, pilot tracking, the frame
  controller, the output stage and every Small run were not started. The
  equalizer reached detailed routing with -1.031 ns setup slack at the slow
  corner after global routing (-0.460 ns after clock tree) and about 80,000
  open violations in the first router pass. Input conditioning reached
  detailed routing with +0.515 ns setup and about 18,700 open violations.
  The channel estimator (58 macros) was stopped in detailed routing with
  about 62,000 open violations. The P1 detector failed global routing on
  congestion (-1.598 ns setup slow after clock tree). The FFT (Large)
  passed global routing with the macros in facing rows, where the old
  regular array had failed on congestion, and then failed detailed
  placement of seven buffers that the incremental repair inserted.
- The gate-level checks that `make pnr` runs after the layouts: reset from X
  in Icarus passed on both flat netlists (before the last window control
  change), and the bit-true top-level case on a flat netlist in Verilator
  was not run to the end. No layout has a final netlist to check.
- `make synth` fails on the flat tops. Flat Large (main before the last
  window control change): setup +0.025 ns slow, soft reset paths -1.953 ns
  slow. Flat Small: setup -0.236 ns slow and soft reset paths -2.228 ns
  slow. Every one of these paths ends at the event counters of the frame
  controller (`cnt`), from the guard register of the top or through the
  clear of a datapath register. A fix that registers the counter events was
  made but not tested, so it is not in. The window control change that adds
  margin to the guard CORDIC (+3.94 ns in the unit run, against +1.07 ns)
  was not timed in a flat top. The synthesis report no longer accepts
  listed misses.
- The equalizer maps to 151,290 cells against its budget of 60,000 and the
  P1 detector to 121,698 against 80,000, after two attempts each. Pilot
  tracking grew from 38,509 to 47,725 cells with the band-step slope and
  the banded integer check.
- P1 under a 0 dB echo inside the guard: in the `echo_decode` sweep of
  `make test-p1` (1,326 P1s) every P1 gives a result, but 16 results fail
  their decode threshold: 6 between 414 and 528 samples, where the peak
  sits on a shoulder outside the paths, 5 second results from the later
  path's own P1 at 864 to 2,048 samples (the first result of each is good),
  4 at exactly 1,024 samples, the correlator lag (one, at 8K, with a wrong
  S1 at metric 0.264), and one at 188 samples at metric 0.498. Where a
  search is restarted on a stronger later peak, the reported P1 end lies on
  the later path, and under a constructive echo of 110 to 176 samples the
  edge comes up to 90 samples late, so in about a third of the sweep's P1s
  with echoes of 380 to 1,023 samples the end is not on the earliest path.
  The top-level `p1_decode_*` cases pass, and P1_LAST2 still moves by about
  the echo delay from frame to frame within G + 32. The sweep also checks
  that each P1 gives one result and that its end lies within 16 samples of
  the earliest path's P1 end (interface section 9.3): 349 results repeat a
  P1 (the later path's own P1, from 704 samples on), and 917 of 1,675 ends
  lie further off, from 276 samples early to 832 late. The half-level
  crossing of the early metric moves with the first path's share of power,
  so no fixed level on its 128 samples meets 16 samples both on a clean
  path and under a 0 dB echo. The top-level `p1_echo_top_*` cases and the
  first placements of the `wzone_*` cases fail from the same P1 ends.
- `p1_frac_echo_2k_gi4_461`: P2 symbol 0 of the first frame after
  acquisition reads 6.44 dB against 15.78 dB, because it is equalized with
  the reset NOISE_VAR. The delivered symbols of the acquisition frame have
  no pilot occurrence at Dy 4, so no error power is measured before it.
- Weak echo, Small build: in `window_weak_small_2k_1_8_d2` the first
  window lies 10.8 samples from the middle of the zone against the 6.5
  that Window Control section 5.3 allows, inside the zone.
- `window_ppm_8k_1_4_*` (long): with the windows in the middle of the zone
  a window a few hundred samples from the float model's costs about 0.13
  percent of the LLR signs against it.
- Findings of the seventh review, only in part mended (design review,
  section 8): a 7 dB echo at 10 dB SNR still moves the first window up to
  20.5 samples from the middle, inside the zone, and at 32K guard 1/128
  under +50 ppm the first advance lies 15 samples past the middle half of
  the zone (window bench zone case 09, listed in `dv/tb/known_failing.txt`)
  (R7-3); part A is still read between the paths under a 0 dB echo near
  470 samples (R7-4).
- Findings of the ninth review, not mended (design review, section 10):
  the lag trial of a 16K Small search at guard 1/128 sums only 8 terms of
  the transmitted guard and picks a wrong lag in about 13 percent of
  searches, so about 7 percent find no guard at 50 ppm (R9-1); the
  integer check bands also split 1K and 2K, where the drift does not need
  them (R9-3); the trial samples between trial windows are not defined
  (R9-4); a late 32K search makes no trial and fails at 50 ppm (R9-5).
- Findings of the eighth review, not mended (design review, section 9):
  a trial grid snapped under a 0 dB echo of about 250 samples at 2K guard
  1/8 can anchor after the window of P2 symbol 0 has reached the FFT,
  because the decision now comes up to 256 samples later against the
  reported P1 end than the margin of Interface 9.3 assumed (R8-1); a P1
  result can come up to 6,280 clocks after the reported P1 end under such
  an echo (R8-2); the gate closes every band sum beyond about 437 ppm at
  guard 1/4, short of the 490 ppm clamp (R8-3).
- The integer carrier check declares about 3 percent of true slips a
  symbol or more late. With its sums per band of 512 carriers it finds the
  right shift at 1K with 8 continual pilots (about four a band) for 4,358
  of 5,000 moved symbols, against 4,791 with sums over the whole band. A
  continual pilot list needs at least three entries.
- The loss test's running averages are left part-updated when a window's
  evaluation is aborted (Window Control, section 10.4), and no test covers
  that.
- `frac_echo_2k_gi4` and `frac_echo_8k_gi4`: under a 0 dB echo at 2K
  (230.4 samples) and 8K (1,843.2 samples) with Dx 3 and Dy 4 the MER is
  10 and 11 dB below the float model, with every window in the ISI-free
  zone and with or without a carrier offset. Cause not analysed.
- The bit-true chain model searches the guard at the Large stride, so the
  expected output of Small runs assumes the Large search. The Small guard
  cases compare by metric and are not affected.
- Eight frequency-interpolation taps cannot flatten a delay band near N/Dx:
  at 8K, guard 1/8 and Dx 6 (85 percent of N/Dx) the error reaches -14.7 dB
  at the band edge (`make model-selftest` prints it).
- Delay profiles of data symbols wait until the timing loop reports
  settled. At low SNR or under strong Doppler that may never happen, and
  the window is then placed once per frame from P2.
- Cells equalized before any measured noise variance, and after an
  end-of-frame or drop marker, are formed without the noise term and carry
  CSI from NOISE_VAR, flagged by `tuser.csi_default`.
- The P1 detector holds more RAM than the 80 Kbit of the plan, and the P1
  tables add a 256 x 32 RAM. `syn/README.rst` gives the inventory.
- The bench takes whole clocks between input strobes, so `throughput_32k`
  runs at 5 clocks per strobe, 12 percent faster than a 10 MHz channel at
  ratio 1.001.
- One hold bit (CTRL.HOLD_LOOPS) serves both loops.
- The Small-build runs of the 0.9-guard echo cases were not made.
- Window Control section 7.2 does not say whether a delay-profile job whose
  sample conversion is ended by a frame start counts as completed. The
  design counts it, so the next job waits DP_CFG.INTERVAL symbols, and no
  test depends on either reading.
- The CI run takes about 27 minutes for lint, test and elab in a clean
  clone on 8 cores (aim ten), and `make mutants` follows with about 45
  minutes for its 67 rows and four eqy proofs.
