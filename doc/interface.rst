===================================
Zabrze-OFDM Interface Specification
===================================

1 Design
========

Zabrze-OFDM is an OFDM inner receiver for second-generation terrestrial
frames. It takes complex baseband samples from the down-converter on an
AXI4-Stream slave, finds each frame by its P1 symbol, tracks timing and
carrier, transforms and equalizes every P2, data and frame-closing symbol, and
delivers soft bits with channel state on an AXI4-Stream master. The host
configures it over APB4, loads its pilot and P1 tables, and writes the frame
parameters that it reads from L1 signalling into a parameter bank.

Two builds are made from one source. The Large build supports FFT sizes up to
32K, MISO and extended carriers. The Small build supports up to 16K, SISO and
normal carriers only. Register ID tells them apart.

2 Ports
=======

The ports of zb_ofdm_top are listed below. Every port is synchronous to clk_i.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - clk_i
     - in
     - 1
     - Clock, 64 MHz
   * - rst_ni
     - in
     - 1
     - Asynchronous reset, active low
   * - s_axis_tvalid_i
     - in
     - 1
     - Input sample strobe
   * - s_axis_tready_o
     - out
     - 1
     - High while the datapath is out of reset
   * - s_axis_tdata_i
     - in
     - 24
     - Sample, I in bits 11:0 and Q in bits 23:12, signed
   * - m_axis_tvalid_o
     - out
     - 1
     - Output beat valid
   * - m_axis_tready_i
     - in
     - 1
     - Output beat accepted
   * - m_axis_tdata_o
     - out
     - 32
     - I-bit LLR in bits 15:0 and Q-bit LLR in bits 31:16, or an equalized cell
   * - m_axis_tuser_o
     - out
     - 64
     - Beat tags (section 5)
   * - m_axis_tlast_o
     - out
     - 1
     - Last beat of a symbol
   * - psel_i, penable_i, pwrite_i
     - in
     - 1
     - APB4 control
   * - paddr_i
     - in
     - 20
     - APB4 byte address
   * - pwdata_i
     - in
     - 32
     - APB4 write data
   * - pstrb_i
     - in
     - 4
     - APB4 byte strobes
   * - pprot_i
     - in
     - 3
     - APB4 protection, ignored
   * - pready_o
     - out
     - 1
     - APB4 ready
   * - prdata_o
     - out
     - 32
     - APB4 read data
   * - pslverr_o
     - out
     - 1
     - APB4 error (section 6.1)
   * - irq_o
     - out
     - 1
     - Interrupt, active high, level (section 6.4)

3 Clock and Reset
=================

3.1 Reset
---------

The block has one clock. rst_ni asserts asynchronously and is released through
a two-stage synchronizer. While the synchronized reset is low, s_axis_tready_o,
m_axis_tvalid_o and pready_o are low and irq_o is low. Every register, counter,
bank and interrupt bit then takes its reset value (section 6.2). The tables
hold no defined content after reset and must be loaded before CTRL.RUN is set.
The datapath reset follows through a synchronizer of its own, so
s_axis_tready_o rises two clocks after the register file leaves reset.

An APB transfer that is presented while the reset is in effect is held with
pready_o low and completes with one wait state after the release. A transfer
whose setup phase falls in the first cycle after the release completes without
wait states, like every later transfer.

3.2 Soft Reset
--------------

Writing CTRL.SOFT_RST = 1 resets every datapath unit and the frame state
machine at once and holds them until the bit is cleared. The datapath leaves
reset two clocks after the clearing write.
STATUS.SOFT_RST is 1 while the datapath reset is in effect. During a soft reset
the following hold.

* APB keeps working. Registers, counters, interrupt bits, both parameter banks
  and all tables keep their contents.
* s_axis_tready_o is low. Samples strobed while it is low are lost.
* A beat already presented on m_axis stays until it is accepted. If a symbol
  was open (beats were sent without tlast), one terminating beat follows it
  with tlast = 1, tuser.aborted = 1, tdata = 0, CSI = 0, csi_default = 0 and
  the other tags of the symbol it closes. No further beat of the old traffic is sent.
* P1 results, error-power reports, FFT events, the status of window
  control and pilot tracking and the events of the frame state machine are
  ignored from the clock after the write, so P1_LAST, the MER registers,
  WIN_TIMING, WIN_METRIC, WIN_PATHS and TRACK_STAT are not updated and no
  event is counted from them. Only the lock edge is still seen.
* STATUS.SHADOW_BUSY is 0, because no descriptor is in flight.

After the bit is cleared, the state machine starts in IDLE and enters SEARCH
in the next cycle if CTRL.RUN is 1.

4 Sample Input
==============

s_axis carries one complex sample per transfer at the down-converter rate.
The front end cannot be held, so s_axis_tready_o is only a status and
s_axis_tvalid_i is a strobe. Two strobes must be at least 5 clocks apart.
RATIO sets the nominal number of input samples per elementary sample as
unsigned Q4.28, between 1.001 and 8.0, and NCO_FREQ adds a host carrier offset
in cycles per sample times 2^32.

Both registers reach the datapath when CTRL.RUN rises, in the first clock
after the datapath reset, and, while the receiver runs, at the next slot
boundary after a write. A host therefore writes them before it sets
CTRL.RUN, and no soft reset is needed. A rise of CTRL.RUN keeps the offset
corrections that earlier P1s added to the NCO.

5 Cell Output
=============

m_axis carries one bit pair per beat, in carrier order within a symbol and in
symbol order within a frame. Every data cell leaves exactly once under any
backpressure. A BPSK cell gives one beat with the Q LLR at 0. A QPSK, 16QAM,
64QAM or 256QAM cell gives one, two, three or four beats, numbered by
tuser.pair from 0. A cell of a segment in equalized-cell form, and every cell
while CTRL.CELL_FORM is 1, gives one beat whose tdata holds the equalized cell
(I in bits 15:0, Q in bits 31:16). tlast marks the last beat of each delivered
symbol. The fields of tuser are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Description
   * - 15:0
     - csi
     - Channel state of the cell, unsigned
   * - 30:16
     - car
     - Active carrier index of the cell
   * - 42:31
     - sym_idx
     - Symbol index in the frame, the first P2 symbol is 0
   * - 50:43
     - frame_idx
     - Frame index, counting frames started since the datapath reset, modulo 256
   * - 53:51
     - slot
     - Symbol type (1 P2, 2 data, 3 frame-closing)
   * - 55:54
     - pair
     - Bit-pair position within the cell
   * - 56
     - cell_form
     - tdata holds an equalized cell
   * - 57
     - erased
     - One component of a rotated cell was missing and was demapped at zero CSI
   * - 58
     - aborted
     - Terminating beat after a soft reset
   * - 59
     - csi_default
     - The CSI of the cell was computed from NOISE_VAR because no symbol has
       been measured since the datapath reset or since a frame last ended
       early
   * - 63:60
     - reserved
     - 0

The equalizer takes the noise variance that divides the CSI from NOISE_VAR
until it has measured one symbol with decided cells (equalizer and demapper
datapath, section 5). It returns to NOISE_VAR whenever a frame ends early
(loss of lock, a new acquisition or an input overflow), because the symbols
before that point may have held noise only. csi_default is 1 on every beat
of a cell taken while CTRL.HOLD_NOISE is 0 and no symbol has been measured
since the datapath reset or since a frame last ended early.
It is 0 while CTRL.HOLD_NOISE is 1, once a measured variance is in use, and on
closing and terminating beats. A rotated cell carries the flag when either of
its two components carries it. The reset value of NOISE_VAR is the noise
variance at 20 dB SNR of a unit-power cell whose channel magnitude is 4,096
LSBs (1.0 of the equalized point): 4096^2 / 100 = 167,772, rounded down.

A symbol that ends early (frame ended at a mode change, or rest of the frame
dropped after an input overflow) is closed with tlast on its last delivered
beat. Cells of the symbols dropped after an overflow never appear.

The latency of a symbol runs from the last input sample of its window to its
last beat on m_axis. While the sink is ready at least 70 percent of the time,
it is at most Dy + 2 symbol periods, with Dy the pilot period of the bank in
use, and no input overflow occurs at 5 clocks per input strobe.

6 Register Map
==============

6.1 Access
----------

Registers are 32 bits wide and sit at word addresses in the window with
PADDR[19:16] = 0. PADDR[1:0] is ignored. Every transfer completes with no
wait state, except a transfer held across a reset (section 3.1). Register
writes honour PSTRB byte by byte, and bits that a register does not define
read as 0 and ignore writes. The access types are given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RO
     - Read-only. A write gets PSLVERR and has no effect.
   * - RW
     - Read and write.
   * - W1C
     - Reads the sticky bits. Writing 1 to a bit clears it.
   * - WO
     - Write-only command. A read returns 0 without error.

A transfer that ends with PSLVERR has no effect, returns PRDATA = 0, sets
IRQ_STATUS.APB_ERR and counts in CNT_APB_ERR. The table below lists every
case that gives PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Condition
   * - Read or write
     - PADDR[19:16] above 10, or a register offset that the map does not list.
   * - Read
     - Any table window (tables are write-only).
   * - Write
     - A RO register.
   * - Write to a table window
     - PSTRB other than 0xF, or a word index at or above the table size.
   * - Write to tables 1 to 4
     - CTRL.RUN is 1.
   * - Write to BANK_* or SEG_* registers, to BANK_COMMIT or to tables 5 to 10
     - STATUS.SHADOW_BUSY is 1 (section 6.6).

6.2 Register Summary
--------------------

The registers are listed below with their byte offsets. Reset values are those
after rst_ni. A soft reset changes no register.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 16 44

   * - Offset
     - Name
     - Type
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x5A4201F1 (Large), 0x5A4201E0 (Small)
     - Identification and build
   * - 0x004
     - CTRL
     - RW
     - 0x00000000
     - Run, soft reset, holds, cell form
   * - 0x008
     - STATUS
     - RO
     - 0x00000000
     - Lock, state, banks, current mode
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0x00000000
     - Sticky event bits
   * - 0x010
     - IRQ_MASK
     - RW
     - 0x00000000
     - Interrupt enables
   * - 0x014
     - CNT_CLEAR
     - WO
     - 0x00000000
     - Bit 0 = 1 clears every counter
   * - 0x018
     - BANK_STATUS
     - RO
     - 0x00000000
     - Committed bank and last commit outcome
   * - 0x020
     - P1_THRESH
     - RW
     - 0x80007333
     - P1 detection and decode thresholds
   * - 0x024
     - P1_RANGE
     - RW
     - 0x00000008
     - Integer offset search range
   * - 0x028
     - P1_LAST0
     - RO
     - 0x00000000
     - Last P1 result: S1, S2, integer offset, metric
   * - 0x02C
     - P1_LAST1
     - RO
     - 0x00000000
     - Last P1 result: fractional offset, ok, valid
   * - 0x030
     - P1_LAST2
     - RO
     - 0x00000000
     - Last P1 result: end sample index
   * - 0x040
     - RATIO
     - RW
     - 0x10041893
     - Resampler nominal ratio, unsigned Q4.28
   * - 0x044
     - NCO_FREQ
     - RW
     - 0x00000000
     - Host carrier offset, signed NCO frequency word
   * - 0x048
     - NOISE_VAR
     - RW
     - 0x00028F5C
     - Noise variance used while CTRL.HOLD_NOISE is 1, and after a
       datapath reset until a symbol has been measured
   * - 0x04C
     - L1PRE
     - RW
     - 0x00000730
     - BPSK cells at the start of P2 while no bank matches
   * - 0x050
     - ACQ
     - RW
     - 0x00000304
     - Missing-P1 tolerance (bits 7:0 have no effect)
   * - 0x054
     - WIN_ADVANCE
     - RW
     - 0x000000FF
     - FFT window advance into the guard on an anchored grid, samples
   * - 0x058
     - DP_CFG
     - RW
     - 0x08000008
     - Delay-profile interval and path threshold
   * - 0x05C
     - LOSS_CFG
     - RW
     - 0x24000002
     - Signal-loss symbol count and normalised guard-metric threshold
   * - 0x060
     - WIN_TIMING
     - RO
     - 0x00000000
     - Fine timing and fractional offset from window control
   * - 0x064
     - WIN_METRIC
     - RO
     - 0x00000000
     - Guard correlation metric from window control
   * - 0x068
     - WIN_PATHS
     - RO
     - 0x00000000
     - First and last path of the delay profile
   * - 0x06C
     - TRACK_STAT
     - RO
     - 0x00000000
     - Residual integer carrier offset from pilot tracking
   * - 0x080 to 0x0B8
     - CNT_*
     - RO
     - 0x00000000
     - Event counters (section 6.5)
   * - 0x0C0
     - MER_LAST
     - RO
     - 0x00000000
     - Newest MER
   * - 0x0C4
     - MER_PTR
     - RO
     - 0x00000000
     - Next history entry to be written
   * - 0x100 to 0x13C
     - MER_HIST0 to 15
     - RO
     - 0x00000000
     - MER history
   * - 0x200 to 0x21C
     - BANK_*
     - RW
     - 0x00000000
     - Shadow bank frame parameters
   * - 0x220
     - BANK_COMMIT
     - WO
     - 0x00000000
     - Bit 0 = 1 commits the shadow bank
   * - 0x280 to 0x2FC
     - SEG_START0 to SEG_FORM15
     - RW
     - 0x00000000
     - Shadow bank cell segments, 8 bytes per segment

6.3 Control and Status
----------------------

ID holds the fields below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Description
   * - 31:16
     - MAGIC
     - 0x5A42
   * - 15:8
     - VERSION
     - 0x01
   * - 7:4
     - FFTMAX
     - log2 of the largest FFT size (15 Large, 14 Small)
   * - 0
     - LARGE
     - 1 in the Large build, 0 in the Small build

CTRL holds the fields below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Description
   * - 0
     - RUN
     - 1 starts the frame search. Clearing it stops the symbol timer, ends an
       open frame and returns the state machine to IDLE.
   * - 1
     - SOFT_RST
     - 1 holds every datapath unit and the frame state machine in reset.
       The register file and the tables keep their contents.
   * - 2
     - HOLD_LOOPS
     - 1 freezes the carrier and timing loop filters.
   * - 3
     - HOLD_NOISE
     - 1 makes the equalizer use NOISE_VAR instead of its own estimate.
   * - 4
     - HOLD_WINDOW
     - 1 freezes the FFT window position after the guard is found.
   * - 5
     - CELL_FORM
     - 1 delivers every cell in equalized-cell form (section 5).

STATUS holds the fields below. FFT, GUARD and MISO describe the frame being
sequenced and are valid from GUARD (FFT, MISO) or TRACK (GUARD) on.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Description
   * - 0
     - LOCK
     - Receiver locked (section 9.5).
   * - 2:1
     - STATE
     - 0 IDLE, 1 SEARCH, 2 GUARD, 3 TRACK.
   * - 3
     - PARAM_NEEDED
     - In TRACK with no committed bank matching the frame.
   * - 4
     - SOFT_RST
     - The datapath reset is in effect.
   * - 5
     - ACTIVE_BANK
     - Bank used by the frame being sequenced.
   * - 6
     - ACTIVE_VALID
     - ACTIVE_BANK is in use (0 in the parameters-needed state).
   * - 7
     - SHADOW_BANK
     - Bank that the BANK_* and SEG_* registers and tables 5 to 10 address.
   * - 8
     - SHADOW_BUSY
     - The shadow bank is still in use, so writes to it get PSLVERR.
   * - 9
     - FEF
     - A FEF interval is in progress (section 9.4).
   * - 14:12
     - FFT
     - FFT size code of the current frame.
   * - 18:16
     - GUARD
     - Guard code of the current frame.
   * - 19
     - MISO
     - The current frame is MISO.
   * - 31:24
     - FRAME
     - Frame index of the last symbol descriptor issued.

6.4 Interrupts
--------------

IRQ_STATUS and IRQ_MASK share the bit layout below. A bit of IRQ_STATUS is set
by its event and stays set until software writes 1 to it. An event in the same
cycle as the clear of its bit leaves the bit set. The output irq_o is high
while any bit is set in both registers. It is registered, so it rises in the
same cycle as the status bit and follows a write to IRQ_MASK one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Event
   * - 0
     - OVERFLOW
     - The FFT reported an input overflow.
   * - 1
     - P1_LOW
     - A P1 decode fell below its threshold.
   * - 2
     - P1_MISS
     - An expected P1 was not found.
   * - 3
     - GUARD_FAIL
     - The guard search ended without a guard.
   * - 4
     - UNSUPPORTED
     - A T2 P1 signalled a mode that the build does not support.
   * - 5
     - SAT
     - The FFT reported saturation.
   * - 6
     - COMMIT_REJECT
     - A commit was rejected.
   * - 7
     - PARAM_NEEDED
     - A frame started with no matching committed bank.
   * - 8
     - APB_ERR
     - A transfer ended with PSLVERR.
   * - 9
     - LOCK_GAINED
     - STATUS.LOCK rose.
   * - 10
     - LOCK_LOST
     - STATUS.LOCK fell.
   * - 11
     - COMMIT_DONE
     - A commit was accepted.
   * - 12
     - LOSS
     - Window control reported a loss of the signal (section 9.5).
   * - 13
     - INT_SLIP
     - Pilot tracking reported a residual integer carrier offset.


6.5 Counters and Results
------------------------

Every counter is 32 bits, counts one per event cycle and saturates at
0xFFFFFFFF. Writing 1 to CNT_CLEAR bit 0 clears all of them, and a clear wins
over an event in the same cycle. The counters are listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 28 60

   * - Offset
     - Name
     - Counts
   * - 0x080
     - CNT_OVERFLOW
     - Cycles with overflow_i from the FFT
   * - 0x084
     - CNT_P1_LOW
     - P1 results with ok = 0
   * - 0x088
     - CNT_P1_MISS
     - Expected P1s not found
   * - 0x08C
     - CNT_GUARD_FAIL
     - Guard searches that failed
   * - 0x090
     - CNT_UNSUPPORTED
     - T2 P1s with a mode outside the build
   * - 0x094
     - CNT_SAT
     - Cycles with sat_i from the FFT
   * - 0x098
     - CNT_COMMIT_REJECT
     - Rejected commits
   * - 0x09C
     - CNT_PARAM_NEEDED
     - Frames started with no matching bank
   * - 0x0A0
     - CNT_APB_ERR
     - Transfers ended with PSLVERR
   * - 0x0A4
     - CNT_FRAMES
     - Frames started in TRACK
   * - 0x0A8
     - CNT_LOSS
     - Loss reports from window control
   * - 0x0AC
     - CNT_INT_SLIP
     - Residual integer offsets reported by pilot tracking
   * - 0x0B0
     - CNT_FEF
     - FEF P1s accepted in TRACK
   * - 0x0B4
     - CNT_PROFILES
     - Delay profiles that placed the window
   * - 0x0B8
     - CNT_PROFILE_ABORT
     - Delay-profile jobs aborted by a P1

P1_LAST0 to P1_LAST2 capture every P1 result, whether or not it passed its
thresholds, so after a detection that failed its decode they show that
detection. FRAC is the angle that the P1 detector measured over 1,024 samples
on samples that the NCO had already corrected, so it is the residual of the
carrier offset at the time of that P1 and not the total offset, and 0xFFFF is
-1. In TRACK it is the residual of the carrier loop. A P1 on a clean single
path then reads within 128 LSB of 0. The bound covers the detector's own
timing error, because a decision a few samples off the P1 end moves some
products of the correlation windows onto the samples next to the P1. Under a 0
dB echo inside the guard FRAC reads within 1,000 LSB for an echo delay of up
to 256 samples and within 4,000 LSB for a longer one, except for a delay
within one sample of 1,024 (the lag of the P1 correlator), where FRAC follows
the phase of the echo and can take any value. The same bounds hold in SEARCH
once the offset is cancelled, by NCO_FREQ or by the P1 of an earlier
acquisition. The total correction is NCO_FREQ plus the corrections applied
since the datapath reset (section 9.1). The fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 12 18 54

   * - Register
     - Bits
     - Field
     - Description
   * - P1_LAST0
     - 2:0
     - S1
     - Decoded S1 value
   * - P1_LAST0
     - 7:4
     - S2
     - Decoded S2 value
   * - P1_LAST0
     - 15:8
     - INT
     - Integer carrier offset, signed, P1 carriers
   * - P1_LAST0
     - 31:16
     - METRIC
     - Decode metric
   * - P1_LAST1
     - 15:0
     - FRAC
     - Fractional offset angle, signed, 16 bits per turn
   * - P1_LAST1
     - 16
     - OK
     - Both decodes passed their thresholds
   * - P1_LAST1
     - 31
     - VALID
     - A result has been captured since reset
   * - P1_LAST2
     - 31:0
     - END
     - Sample index of the first sample after P1

P1_THRESH holds the correlator threshold in bits 15:0 and the S1/S2 decode
threshold in bits 31:16, both unsigned Q0.16. P1_RANGE bits 5:0 set the integer
offset search to plus and minus that many P1 carriers. A written value above 32
is stored as 32. ACQ bits 7:0 are kept for software compatibility and have
no effect, because the guard search always reads the symbols that its rule
sets for the mode. ACQ bits 11:8 give the number of consecutive missing P1s
that are tolerated (section 9.3).

WIN_ADVANCE bits 7:0 move the FFT window of every P2, data and frame-closing
symbol of an anchored grid into its guard before the delay profile places
it. With G the guard length, the window starts at slot start + G -
min(WIN_ADVANCE, G/2, 128), rounded down. A grid from a guard search does not
use WIN_ADVANCE: its windows are placed in the middle of the ISI-free zone
measured from the cyclic prefixes of the placement symbols after the guard
decision, within a quarter of the zone width under one path, a 0 dB echo or
an echo 10 dB down at carrier offsets up to 0.4 carrier and under one path
or a 0 dB echo at sampling offsets up to 50 ppm
(window control datapath section 5.3 gives the limits). No window is sent
before that placement, so the first delivered symbol of an acquisition lies
K or K + 1 symbols after first_sym, where K is the number of placement
symbols (2 or 3 symbols where K = 2, and 8 or 9 where K = 8). A constant
advance only adds a phase slope across the carriers, which the channel
estimate absorbs. The value is taken when the symbol timer starts. The grid
after a timed FEF interval does not use WIN_ADVANCE either, because it keeps
the window position of the grid before the FEF (section 9.4), unless window
control has to start it without the placement. The delay profile then moves
the window as the window control datapath section specifies.

DP_CFG and LOSS_CFG hold settings of window control, which reads them for
every symbol. The delay-profile and loss rules that use them are given in the
window control datapath section. The fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 12 52

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - DP_CFG
     - 7:0
     - INTERVAL
     - 8
     - Symbols between the starts of two delay-profile jobs
   * - DP_CFG
     - 31:16
     - THRESH
     - 0x0800
     - Level against the strongest path, unsigned Q0.16, below which a path
       is not taken into the profile
   * - LOSS_CFG
     - 7:0
     - SYMS
     - 2
     - Consecutive symbols with a weak guard metric before a loss is reported
   * - LOSS_CFG
     - 31:16
     - THRESH
     - 0x2400
     - Correlation of the last eight tracked prefixes in noise standard
       deviations, unsigned Q4.12, below which a symbol counts as weak
       (window control datapath section 10.4). The reset value serves
       every guard

WIN_TIMING, WIN_METRIC and WIN_PATHS show the status that window control
presents. They are copied in every clock while the datapath is out of reset,
so a read returns the value presented two clocks before its access phase.
TRACK_STAT is loaded at every residual-offset report of pilot tracking (the
event of IRQ_STATUS.INT_SLIP). All four keep their value through a soft reset
and read 0 after rst_ni until the first update. Their fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 10 12 64

   * - Register
     - Bits
     - Field
     - Description
   * - WIN_TIMING
     - 15:0
     - FINE
     - Guard correlation peak against the window, signed, samples
   * - WIN_TIMING
     - 31:16
     - FRAC
     - Cyclic-prefix correlation phase, signed, 16 bits per turn
   * - WIN_METRIC
     - 15:0
     - GUARD
     - Guard correlation metric, unsigned Q0.16
   * - WIN_PATHS
     - 15:0
     - FIRST
     - Earliest path of the delay profile against the grid, signed, samples
   * - WIN_PATHS
     - 31:16
     - LAST
     - Latest path of the delay profile against the grid, signed, samples
   * - TRACK_STAT
     - 7:0
     - INT_OFF
     - Residual integer carrier offset of the last report, signed, data
       carriers

The equalizer reports signal power S and error power E once per symbol, over
its decided cells (equalizer and demapper datapath, section 5), and the MER of
the symbol is stored as unsigned Q8.8 dB. A cell of a rotated entry is never a
decided cell, in either output form. MER_LAST and each history
entry have the layout below. The entry at MER_PTR is written and MER_PTR then
advances by one, wrapping after 15, so MER_LAST equals the entry just before
MER_PTR.

.. list-table::
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Description
   * - 15:0
     - MER
     - 10 log10(S/E) in dB, unsigned Q8.8
   * - 27:16
     - SYM
     - Symbol index of the measured symbol
   * - 31:28
     - FRAME
     - Bits 3:0 of its frame index

The MER is computed without a divider, and the model must follow these steps
exactly.

1. For x > 0, let p be the position of the leading one of x (0 to 31), and i
   the 7 bits that follow it, taken as (x << (31 - p)) bits 30:24.
   L(x) = 4096 p + T[i], where T[i] = round(4096 log2(1 + i/128)) for
   i = 0 to 127.
2. If S = 0, the MER is 0. Otherwise, if E = 0, the MER is 0xFFFF.
3. Otherwise d = L(S) - L(E). If d is 0 or less, the MER is 0, else
   MER = (197283 d + 2^19) >> 20, saturated at 0xFFFF.

6.6 Parameter Banks
-------------------

The frame parameters live in two banks. Software writes the shadow bank
through BANK_* and SEG_* and tables 5 to 10, and then writes BANK_COMMIT. A
commit is checked in the cycle of its write. An accepted commit makes the
shadow bank the committed bank, flips STATUS.SHADOW_BANK to the other bank and
sets COMMIT_DONE. A rejected commit leaves both banks as they were, sets
BANK_STATUS.REJECTED with its reason and raises COMMIT_REJECT. The BANK_* and
SEG_* registers always show the shadow bank, so after an accepted commit they
show the other bank with the contents it had when it was last written.

The shadow bank is busy while the frame being sequenced uses it
(STATUS.ACTIVE_VALID and ACTIVE_BANK equal to SHADOW_BANK), and for 8 slot
ticks of the window timer after the last tick whose symbol used it. While it
is busy, every write to it gets PSLVERR. The ticks stop while the receiver
searches, so after a lock loss the bank becomes free when the receiver tracks
again or when a soft reset is applied.

While no committed bank matches the frame (STATUS.PARAM_NEEDED), every
descriptor names the shadow bank with bank_valid at 0, so the P2 symbols are
processed with the P2 pilot amplitude (BANK_BOOST1.P2), the TI weight and
tables 5 to 9 of the shadow bank. The pilot geometry and the segments of the
shadow bank are not used, and the default segments of section 9.2 apply. The
bank index is taken when the descriptor is generated, so a commit made while
such a symbol is in the datapath leaves it on the bank that has just become
the committed bank, with the same contents. These symbols do not make the
shadow bank busy, so software can go on writing it for the commit. A write
that changes a value read by the P2 symbols takes effect from a symbol that
is not defined. Software must therefore write the boosts and tables 5 to 9 of
the shadow bank before the first P1 and keep them unchanged until the commit
(section 9.6). Without them the P2 cells are scaled by a pilot amplitude of
zero and are not usable.

The shadow bank registers hold the fields below.

.. list-table::
   :header-rows: 1
   :widths: 16 10 16 58

   * - Register
     - Bits
     - Field
     - Description
   * - BANK_MODE
     - 2:0
     - FFT
     - FFT size code (0 1K, 1 2K, 2 4K, 3 8K, 4 16K, 5 32K)
   * - BANK_MODE
     - 6:4
     - GUARD
     - Guard code (0 1/128, 1 1/32, 2 1/16, 3 19/256, 4 1/8, 5 19/128, 6 1/4)
   * - BANK_MODE
     - 8
     - MISO
     - Two transmitter groups
   * - BANK_MODE
     - 9
     - EXT
     - Extended carriers
   * - BANK_MODE
     - 13:12
     - DX
     - Scattered pilot spacing (0 3, 1 6, 2 12, 3 24)
   * - BANK_MODE
     - 17:16
     - DY
     - Scattered pilot period (0 2, 1 4, 2 16)
   * - BANK_MODE
     - 20
     - FC
     - A frame-closing symbol ends the frame
   * - BANK_MODE
     - 28:24
     - NSEG
     - Number of cell segments used (1 to 16)
   * - BANK_LEN
     - 11:0
     - LDATA
     - Data symbols per frame
   * - BANK_LEN
     - 23:16
     - NP2
     - P2 symbols per frame
   * - BANK_CELLS0
     - 15:0
     - P2
     - Data cells per P2 symbol
   * - BANK_CELLS0
     - 31:16
     - DATA
     - Data cells per data symbol
   * - BANK_CELLS1
     - 15:0
     - FC
     - Data cells per frame-closing symbol
   * - BANK_FEF_LEN
     - 23:0
     - LEN
     - FEF length in samples
   * - BANK_FEF_INT
     - 7:0
     - INT
     - T2 frames between FEFs, 0 for none
   * - BANK_BOOST0
     - 15:0
     - SP
     - Scattered and edge pilot amplitude, unsigned Q2.14
   * - BANK_BOOST0
     - 31:16
     - CP
     - Continual pilot amplitude, unsigned Q2.14, at least 4/3 (21,845).
       Weaker continual pilots can make the integer carrier check declare
       slips that are not there.
   * - BANK_BOOST1
     - 15:0
     - P2
     - P2 pilot amplitude, unsigned Q2.14
   * - BANK_BOOST1
     - 31:16
     - TI
     - Recursive time-interpolation weight for Dy 16, Q0.16
   * - SEG_STARTn
     - 21:0
     - START
     - First frame cell of segment n
   * - SEG_FORMn
     - 2:0
     - CONS
     - Constellation (0 BPSK, 1 QPSK, 2 16QAM, 3 64QAM, 4 256QAM, 5 cell form)
   * - SEG_FORMn
     - 4
     - ROT
     - Rotated constellation
   * - SEG_FORMn
     - 31:16
     - FEC
     - FEC block length in cells

A commit is rejected with the first reason of the table below that applies.
The allowed pilot geometries are (Dx, Dy) = (3, 4), (6, 2), (6, 4), (12, 2),
(12, 4), (24, 2), (24, 4) and (6, 16).

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Name
     - Condition
   * - 1
     - FFT
     - FFT code above 5, or 32K in the Small build
   * - 2
     - GUARD
     - Guard code 7
   * - 3
     - MISO
     - MISO in the Small build
   * - 4
     - EXT
     - EXT set in the Small build or with an FFT size below 8K
   * - 5
     - PILOTS
     - Dx and Dy not an allowed geometry, or DY code 3
   * - 6
     - N_P2
     - NP2 not the P2 count of the FFT size (section 8)
   * - 7
     - CELLS
     - P2 or DATA cell count 0, or FC count 0 with FC set
   * - 8
     - SEG_NUM
     - NSEG 0 or above 16
   * - 9
     - SEG_FORM
     - SEG_START0 not 0, starts of the used segments not strictly rising, or a
       constellation code above 5

BANK_STATUS holds the fields below.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Bits
     - Field
     - Description
   * - 0
     - COMMITTED
     - A bank has been committed since reset
   * - 1
     - COMMITTED_IDX
     - Index of the committed bank
   * - 2
     - REJECTED
     - The last commit was rejected
   * - 7:4
     - REASON
     - Reject code of the last commit, 0 when accepted
   * - 10:8
     - FFT
     - FFT code of the committed bank
   * - 14:12
     - GUARD
     - Guard code of the committed bank
   * - 15
     - MISO
     - MISO flag of the committed bank

7 Table Windows
===============

Tables are written one 32-bit word per APB write at
PADDR = (table id << 16) + 4 x word. They are write-only, and a write must have
PSTRB = 0xF. Every accepted word is broadcast to the units as a one-cycle
strobe in the cycle after the APB access, carrying the table id, the bank, the
word index and the data. Tables 1 to 4 have one bank and are written only while
CTRL.RUN is 0. Tables 5 to 10 have two banks, and a write always goes to the
shadow bank (STATUS.SHADOW_BANK). The windows are listed below, with the
number of words that each accepts.

.. list-table::
   :header-rows: 1
   :widths: 6 16 12 66

   * - Id
     - Table
     - Words
     - Layout
   * - 1
     - P1_CDS
     - 27
     - Bit k mod 32 of word k/32 is 1 when P1 carrier k (0 to 852) is active
   * - 2
     - P1_MSS
     - 12
     - Bit i mod 32 of word i/32 is the scrambling bit of the i-th active P1
       carrier
   * - 3
     - P1_S1
     - 16
     - Pattern p (0 to 7), bit j (0 to 63) in word 2p + j/32, bit j mod 32
   * - 4
     - P1_S2
     - 128
     - Pattern p (0 to 15), bit j (0 to 255) in word 8p + j/32, bit j mod 32
   * - 5
     - CAR_REF
     - 871 (Large), 427 (Small)
     - Bit k mod 32 of word k/32 is the reference bit of active carrier k
   * - 6
     - SYM_REF
     - 128
     - Bit l mod 32 of word l/32 is the reference bit of symbol l (l below 4096)
   * - 7
     - CP_POS
     - 1024
     - Word i is {bit 31 valid, bits 14:0 carrier}, rising carriers, and the
       first word without valid ends the list
   * - 8
     - RES_POS
     - 512
     - Same layout as CP_POS
   * - 9
     - FI_TAPS
     - 256
     - Word 8p + t is tap t of interpolation phase p, {im 31:16, re 15:0},
       signed Q1.14. The taps of grid spacing Dx (3 for the P2 phases) must
       pass the path delays from G/2 - h to G/2 + h samples after the start
       of the window, with ``h = min(9G/16 + 2, 7N / (16 Dx))`` and G the
       guard of the mode (see below the table)
   * - 10
     - MISO_REF
     - 871 (Large), 427 (Small)
     - Reserved for the second group's pilot signs, accepted and broadcast

A window in the ISI-free zone sees every path of the channel between 0 and G
samples after its start, and a window placed by a delay profile keeps them
between G/16 and G - G/16 (window control datapath, section 7.6). The FI_TAPS
band holds that span with a margin of G/16 + 2 samples for the side lobes of
the profile and for windows at the edge of the zone, but it never exceeds
seven eighths of the grid period N/Dx. Eight taps flatten a band of three
quarters of N/Dx to about -26 dB and one of seven eighths only to about
-12 dB at its edges, so paths near the edges of a wide band are interpolated
worst. At guard 1/4 with Dx 3, 1/8 with Dx 6, 1/16 with Dx 12 and 1/32 with
Dx 24 the band is about 85 percent of N/Dx, and the cap shortens its
margins for guards of 64 samples or less. At guard 19/128 with Dx 6 and 19/256 with Dx 12 the band is
capped and slightly narrower than the guard. In the pairings that the pilot patterns leave out, where the guard
exceeds seven eighths of N/Dx, paths near the edges of the zone lie outside
the band. The windows of an anchored grid start up to
``min(WIN_ADVANCE, G/2, 128)`` samples early until the first delay profile
(window control datapath, section 6.3), and a path more than G minus that
advance after the earliest one then lies past both the band and the zone.

Software must wait 5,000 clocks after clearing CTRL.RUN before writing tables 1
to 4, because a P1 decode that started before the clear can still read them.

8 Frame Structure
=================

8.1 Symbols
-----------

The receiver expects the frame below. No conformance with any standard is
claimed, and every sequence comes from the tables.

1. P1 of 2,048 samples at the elementary rate, ordered C, A, B. A is the
   1,024-sample inverse transform of the 1K P1 symbol. C is A[482..1023]
   (542 samples) and B is A[0..481] (482 samples), each multiplied by
   exp(+j 2 pi n / 1024), where n is the position within the whole P1 (0 to
   2047). C takes positions 0 to 541, A 542 to 1565 and B 1566 to 2047.
2. N_P2 P2 symbols, set by the FFT size as in the table below.
3. L_data data symbols, then one frame-closing symbol when the bank sets FC.

Every symbol after P1 is a cyclic prefix of G samples followed by N samples.
The P2 count per FFT size is given below.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 10 10 10

   * - FFT size
     - 1K
     - 2K
     - 4K
     - 8K
     - 16K
     - 32K
   * - N_P2
     - 16
     - 8
     - 4
     - 2
     - 1
     - 1

8.2 P1 Signalling
-----------------

P1 carriers k = 0 to 852 sit at FFT bin (k - 426) mod 1024, and the 384
carriers whose P1_CDS bit is set are active. The 384-bit sequence
S1 (64 bits), S2 (256 bits), S1 (64 bits) is taken from the tables with the
signalled values as pattern indices, XORed bit by bit with P1_MSS and
modulated differentially over the active carriers in rising k, with
c_0 = 1 - 2 b_0 and c_i = c_(i-1) (1 - 2 b_i). The P1 A part has the same power
per sample as a data symbol. The S1 and S2 values have the meanings below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Value
     - Meaning
   * - S1 = 0
     - T2, SISO
   * - S1 = 1
     - T2, MISO
   * - S1 = 2
     - Future-extension frame (not T2)
   * - S1 = 3 to 7
     - Not T2
   * - S2 bits 3:1
     - FFT size and guard group: 0 2K, 1 8K (1/32, 1/16, 1/8, 1/4), 2 4K,
       3 1K, 4 16K, 5 32K (1/32, 1/16, 1/8), 6 8K and 7 32K (1/128, 19/256,
       19/128). Codes 0, 2, 3 and 4 allow every guard.
   * - S2 bit 0
     - Mixed frames, ignored

8.3 Pilots
----------

Every pilot is real and BPSK. Its value is A (1 - 2 (car_ref[k] XOR
sym_ref[l])), where A is the amplitude from the bank as unsigned Q2.14. Pilots
sit at the carriers below.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Symbol
     - Pilot carriers
     - Amplitude
   * - Data symbol l
     - Scattered at k mod (Dx Dy) = Dx (l mod Dy), edge at k = 0 and k = K - 1
     - BOOST0.SP
   * - Data symbol l
     - Continual at the CP_POS carriers that are not scattered in that symbol
     - BOOST0.CP
   * - P2 symbol
     - k mod 3 = 0 and k = K - 1
     - BOOST1.P2
   * - Frame-closing
     - k mod Dx = 0 and k = K - 1
     - BOOST0.SP

Reserved carriers (RES_POS) carry 0 in data symbols. Every other carrier is a
data cell, Gray-mapped square QAM with unit mean power.

9 Frame Sequencing
==================

9.1 States
----------

The frame state machine has the states below. STATUS.STATE shows it.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - State
     - Behaviour
   * - IDLE
     - CTRL.RUN is 0. Nothing is searched or sequenced.
   * - SEARCH
     - The P1 detector correlates continuously. A P1 result with both
       decodes above threshold, a T2 S1 and a mode that the build supports
       starts acquisition and moves to GUARD, and its fractional offset is
       added to the NCO.
   * - GUARD
     - Window control tests the guard lengths that S2 allows on the symbols
       that follow the P1. When a guard is found the integer carrier
       offset of the P1 is applied and the state moves to TRACK. Otherwise it
       returns to SEARCH and GUARD_FAIL is raised.
   * - TRACK
     - Symbols are sequenced frame after frame and every expected P1 is
       checked.

Clearing CTRL.RUN returns the state machine to IDLE from any state, ends an
open frame and stops the symbol timer. P1 results in SEARCH are handled as
below. In every state a P1 result that failed a threshold counts in CNT_P1_LOW
and is otherwise ignored. In every state a P1 result that passed both
thresholds with S1 = 0 or 1 and a mode that the build does not support (FFT
32K or MISO in the Small build) raises UNSUPPORTED and counts in
CNT_UNSUPPORTED. Such a result never starts acquisition, confirms a frame or
keeps a trial grid. The Large build supports every mode.

The fractional offset of the P1 that starts acquisition from SEARCH is the
only one that changes the NCO. It is added in the clock of the P1 result,
which leaves a fixed time after the last peak decision of the P1 (P1 Detector,
section 4.1). The new word takes effect from the input strobe that makes the
TD sample END + 897 (P1_LAST2) at 5 clocks per TD sample, and from an earlier
sample at a higher RATIO, so the correction always lands inside the first
symbol after the P1. The guard search and the placement read no sample of that
symbol. No correction is made between the first sample of a P1 and its result,
so every peak decision of the P1 is measured on samples that carry the same
corrections, and FRAC of the P1 that starts acquisition is the correction
added. Results that fail a threshold, carry an S1 of 2 to 7 or a mode that the
build does not support, and every P1 in GUARD and TRACK, leave the NCO
unchanged.

The guard search compares the symbols up to first_sym after the P1 (window
control datapath, section 5), which is 7 at 32K, 7 or 8 at 8K and 11 to 13 at
the other sizes. A frame must hold at least that many symbols after its P1 to be
acquired, because a P1 inside the compared symbols breaks their period. A
signal with shorter frames gives GUARD_FAIL or a wrong grid, and no lock.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - P1 result in SEARCH
     - Outcome
   * - Thresholds passed, S1 = 0 or 1, mode supported
     - Acquisition starts from this P1
   * - Thresholds passed, S1 = 0 or 1, 32K or MISO in the Small build
     - Ignored, UNSUPPORTED raised and counted
   * - Thresholds passed, S1 = 2 to 7
     - Ignored
   * - A threshold failed
     - Ignored, P1_LOW raised and counted

9.2 Symbol Plan
---------------

In TRACK, the symbols of each frame are sequenced as N_P2 P2 symbols, L_data
data symbols and a frame-closing symbol when the bank sets FC, followed by a
P1 slot of 2,048 samples, and then the next frame. After acquisition the plan
starts at the first symbol index that window control can still window, so the
first P2 symbols of the acquisition frame can be missing. Frame indices count
from 0 after the datapath reset and advance at every frame start.

A committed bank matches a frame when its FFT size, guard and MISO flag equal
those of the frame. A frame takes the committed bank when it starts, if it
matches. While no committed bank matches (STATUS.PARAM_NEEDED), the P2 symbols
are delivered with the default segments (L1PRE cells of BPSK, then equalized
cells), data symbols are sequenced without end and not delivered, the P1
detector searches continuously, and the next T2 P1 of the same mode
re-anchors the grid and starts the next frame (section 9.3). Once a frame
length has been learned (section 9.3), the data symbols end at that length
and a P1 slot follows, as with a bank. PARAM_NEEDED is raised and counted at
every frame start without a match. A commit that matches the current frame
and is accepted in that state takes effect from the next symbol whose
descriptor has not been generated, with index l, when any of the
conditions below holds. Otherwise it takes effect at the next frame start.

* l is below N_P2, so the new interpolation run starts on a P2 symbol and is
  seeded by it.
* The bank is SISO without extended carriers, the P2 symbols of the frame
  have been sequenced since its start or its grid, and l is below
  N_P2 + L_data of the bank, plus one with FC. The first symbol of the bank
  then directly follows the last P2 symbol in the channel estimator, so the
  run goes on from their seed for every Dy (channel estimator datapath,
  section 5.4).
* The DY of the bank is 2 or 4 (Dy = 2 or 4) and l + Dy is at most
  N_P2 + L_data of the bank, plus one with FC. Every symbol of the new run
  then has the Dy - 1 later symbols that time interpolation reads in the same
  frame.

A MISO or extended-carrier commit whose first symbol would be a data symbol
near the end of the frame, or any such data symbol with Dy = 16, therefore
waits for the next frame, because an unseeded run there would deliver cells
with part of the pilot grid missing. The same holds for a SISO commit in a
frame whose P2 symbols were not sequenced, such as an acquisition frame with
first_sym at or above N_P2. A commit whose l is at or
beyond the frame length of the bank always waits for the next frame start.

Every descriptor carries cell_base, the frame-cell index of the first data
cell of its symbol. Frame cells are counted from 0 at the first data cell of
the first P2 symbol, through the P2 symbols, the data symbols and the
frame-closing symbol, and the equalizer starts its segment count there. For
symbol index l, with C_P2 and C_DATA the P2 and DATA cell counts of BANK_CELLS0
in the bank that the descriptor names::

   cell_base = min(l, N_P2) * C_P2 + max(l - N_P2, 0) * C_DATA

The value depends only on l and the bank, so it is also exact for the first
symbol sequenced after a guard search, which can be a later P2 symbol, and
from the symbol where a commit takes effect in the parameters-needed state. While no bank matches, C_DATA is taken as 0 and
C_P2 as the number of P2 data cells with normal carriers, given in the table
below, so the default L1-pre segment can span several P2 symbols.

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 10 10 10 10

   * - FFT size
     - 1K
     - 2K
     - 4K
     - 8K
     - 16K
     - 32K
   * - P2 data cells without a bank
     - 568
     - 1,136
     - 2,272
     - 4,544
     - 9,088
     - 18,176

9.3 P1 Checks in TRACK
----------------------

With a matching bank, the P1 detector is armed from the start of the last
symbol of a frame. The P1 is predicted to end 2,048 samples after the start of
the P1 slot. A detected P1 is in the window when its end lies within G + 32
samples of that point, where G is the guard length. The P1 end is that of
the earliest path (P1 detector document, section 4.3), and an echo inside
the guard can move it by up to G against a grid that follows a later path.
The other 32 samples cover the
timing error of the detector itself, for which the P1 detector document gives
no figure. Off the flat part of the peak the correlation falls by two products
per sample, while the noise on the difference grows only with the square root
of the offset, so at 0 dB SNR the error stays within about 16 samples. The
bound of 32 doubles that. An accepted P1 never moves the symbol grid, which
stays where the timer of window control carries it.

The compute of the symbols after the P1 slot is held until the P1 is
resolved. The search stays open until G + 368 samples after the predicted
end, which is the window and the 336 samples that a peak decision can follow
the P1 end (up to 256 samples from that end to the best sample under an
echo and 80 samples of hold). A peak decided with its P1 end in the window
is awaited for 5,000 clocks from its decision (the decode deadline), so a
P1 that ends late on an echo path within the window is decided and
confirmed. The P1 is missing when
the search has closed and no decode of a peak in the window is awaited,
because no such peak was decided, its result has come, or its deadline has
passed. The hold then ends. A P1 that is never detected is therefore missing
G + 368 samples after the predicted end, and the longest hold, for a P1 at
the far edge of the window, ends about G + 1,396 samples after the predicted
end at 5 clocks per sample. At 1K and the 8-sample guard that is before the
second slot after the P1 slot ends, so the FFT never holds more symbols than
its two sets. The close is counted in TD samples, so while the input stops
no P1 is found missing. The outcomes are listed below. A mode is the S2 FFT
and guard code together with SISO or MISO.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - P1 result in TRACK
     - Outcome
   * - T2, in the window, same mode
     - Confirmed. The frame goes on and the missing-P1 count is cleared.
   * - T2, in the window, new mode
     - The frame ends (end-of-frame to the FFT, symbols collected after the
       P1 dropped), lock is lost and acquisition restarts from this P1.
   * - T2, outside the window, with a matching bank
     - As for a new mode.
   * - T2, same mode, in the parameters-needed state or in an open FEF
       interval without a matching bank
     - Trial grid from the peak, confirmed by the decode (see below). Lock
       is kept.
   * - T2, same mode, in an open FEF interval with a matching bank
     - Re-time. The grid restarts from this P1 through the guard search,
       and lock is kept.
   * - T2, new mode, in the parameters-needed state or in an open FEF
       interval
     - As for a new mode.
   * - T2, mode not supported by the build
     - Ignored, UNSUPPORTED raised.
   * - FEF (S1 = 2), in the window
     - FEF interval (section 9.4).
   * - FEF outside the window, or S1 = 3 to 7
     - Ignored.
   * - No valid P1 when the search has closed and no decode is awaited
     - Missing. The hold is released, so the symbols after the P1 slot are
       computed and delivered in the previous mode with the previous bank.
       P1_MISS is raised and counted, and the frame sequence goes on as
       predicted (flywheel). After ACQ.MISS_MAX consecutive missing P1s, the
       next one is also raised and counted, drops lock and returns to
       SEARCH.

In the parameters-needed state a peak decision of the P1 detector starts a
trial grid, before the decode, because the decode comes too late for the first
P2 symbol. A peak starts a trial after the tick of the second data symbol of
the current frame (symbol index n_P2 + 1 or later), so a peak during the P2
symbols of a frame never touches them, and at any time in an open FEF interval
without a matching bank (section 9.4). The trial ends the open frame
(fft_drop and fft_eof), stops the timer and restarts it at the trial P1 end,
with the guard and carrier offset of the frame. No guard search is run and no
integer offset is applied. The P1 of the trial starts 2,048 samples before the
P1 end given with the peak. When that start lies within G + 32 samples of a
slot boundary b of the grid in use (the last tick or one of the two slot
boundaries before it), the trial P1 end is b + 2,048, so the trial keeps the
grid. Otherwise it is the P1 end given with the peak. In an open FEF interval
no grid is in use, so the trial P1 end is always the P1 end given with the
peak. The trial grid has no placement offset, and its advance A is
min(WIN_ADVANCE, G/2, 128).

The FFT receives every TD sample 256 samples after window control (window
control datapath, section 6.5), and a peak is decided about 75 samples after
its P1 end on one path, and at most about 75 samples plus the echo delay
after it under an echo inside the guard. With A at most 128 the window of
P2 symbol 0 of a trial (trial P1 end + G - A) is therefore still ahead of
the FFT at the anchor, at every guard and wherever the P1 lies. A trial snapped to a boundary b can anchor up to G + 32 samples
after b + 2,048, and the cap of 128 on A keeps that window at least 26
samples ahead even then. The trial grid starts at P2 symbol 0. Window control starts
it at P2 symbol 1 only when that window start lies 4 samples or less after
the last sample that the FFT has received at the anchor. The trial counts as
a frame start, fft_hold stays high until the trial is resolved, and lock does
not rise from a symbol of a trial. At 1K and the 8-sample guard the hold ends
at most about 1,070 samples after the trial P1 end, so P2 symbol 0 is
computed and unloaded before P2 symbol 2 needs its set (about 2,070 samples
after that end), as long as the sink keeps up with the unload.

A peak decided while a trial waits for its decode replaces the candidate. The
P1 detector decides a second peak during a decode only when it is stronger
than the first, and then abandons the first decode. When the trial P1 end of
the new peak, found as above, equals that of the trial, the trial and its
symbols are kept, and only the 5,000-clock deadline restarts, together with
the P1 end that the result must carry. Otherwise the trial restarts at the
new trial P1 end with the same frame index, and the deadline restarts with
it. A result whose end index is not the P1 end given with the last trial
peak is ignored. The trial is resolved as listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Decode of the trial P1
     - Outcome
   * - T2, same mode, supported
     - Confirmed. The trial grid becomes the grid, the hold is released and
       the frame goes on.
   * - T2, new mode, supported
     - As for a new mode. The trial frame had no computed symbol, so no
       end-of-frame marker is sent.
   * - FEF (S1 = 2)
     - The trial frame ends (fft_drop) and an open FEF interval starts
       (section 9.4).
   * - Below threshold, S1 = 3 to 7, or a mode not supported by the build
     - Failed. The grid in use before the peak resumes, as below.
   * - No result within 5,000 clocks of the last trial peak
     - Failed, as above.

After a failed trial the symbols collected on the trial grid are discarded
(fft_drop), the hold is released and the timer is re-anchored (anchor_valid)
at the first slot boundary of the previous grid that lies at least 1,280
samples after the P1 end given with the last trial peak. The resumed slot
carries the symbol index and frame index that the previous grid would have
given it, and no frame start,
PARAM_NEEDED event or integer offset follows. The receiver stays in the
parameters-needed state with lock kept and searches continuously. The frame
was closed by the trial, so a commit takes effect at the next frame start and
not within the resumed frame. For the same reason a commit made while a trial
waits for its decode takes effect at the next frame start. A trial started in
an open FEF interval has no grid to resume. When it fails, its symbols are
discarded (fft_drop), the hold is released, the timer stays stopped and the
interval stays open.

The frame length is learned at a trial. The P1 of the trial starts 2,048
samples before the P1 end given with the peak. When the last slot boundary of
the grid in use before the peak, or the boundary one or two slot lengths
before it, lies within G + 32 samples of that start, the symbol index of that
slot is taken as the frame length L, provided L is above N_P2 and the trial
grid starts at P2 symbol 1. A trial that is confirmed sets the learned length
to L. A trial that windows P2 symbol 0 itself, and a trial moved to a
stronger peak, learn no length. While a length is learned and no
bank matches, every frame is sequenced as N_P2 P2 symbols and L - N_P2 data
symbols that are not delivered, followed by a P1 slot. The grid is carried
across the P1 slot, so P2 symbol 0 of the next frame is windowed at every
guard length, and each P1 slot is a frame start (PARAM_NEEDED is raised and
counted at each). The P1 is checked in its window as in the first table of
this section, with two differences: a peak starts no trial, and a T2 P1 of
the same mode outside the window re-times the grid through the guard search
with lock kept. A missing P1 keeps the learned length. A trial peak, a
re-time, a restart of acquisition, a FEF P1, a loss, a return to SEARCH or
IDLE and a soft reset clear it.

In the streams measured for the reset value of P1_THRESH, no P2 or data
symbol of any FFT size and guard crosses the correlator threshold (P1
Detector, section 3.4), so a cyclic prefix starts no trial and no decode,
and CNT_P1_LOW stays unchanged through the P2 and data symbols. A
prefix that does cross a lower threshold costs no P1, because the stronger P1
peak replaces it, and no P2 symbol, because a trial is never started during
the P2 symbols of a frame.

A P1 result that arrives in the same cycle as the decision that its P1 is
missing is taken as found. A P1 decoded after the deadline, with its end in
the window and the same mode, confirms the frame and clears the count of
consecutive missing P1s. It has already been counted in CNT_P1_MISS.

9.4 FEF Intervals
-----------------

A FEF P1 (S1 = 2) accepted in the window of section 9.3 starts a FEF
interval. The symbols collected after the P1 are dropped (fft_drop), no
cells are made, lock is kept, STATUS.FEF is set and CNT_FEF counts the P1.
The frame index taken at the P1 slot passes to the T2 frame that follows the
FEF, so the FEF costs no frame index, frame start or PARAM_NEEDED event. The
interval runs in one of the two ways below, chosen by BANK_FEF_LEN of the
bank in use.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - BANK_FEF_LEN
     - Interval
   * - 4,096 or more (timed)
     - The next T2 P1 is expected to start BANK_FEF_LEN samples after the
       start of the FEF P1, which is the start of its P1 slot. The timer is
       re-anchored (anchor_valid with anchor_keep) at the predicted end of
       that P1, so the first slot after it is P2 symbol 0 of the next frame.
       The P1 detector searches through the interval. The expected P1 is
       checked as in section 9.3, with the window of G + 32 samples around
       its predicted end, the compute hold, the close of the search and the
       decode deadline.
   * - Below 4,096 (open)
     - The symbol timer stops and the receiver searches until the next T2
       P1, which re-times the grid through the guard search (section 9.3).

The grid after a timed interval continues the grid before it, over the
same channel, so anchor_keep tells window control to keep the window
position. The FFT windows of the next frame, from P2 symbol 0, start at the
offset from their slot boundaries of the placement in force at the anchor,
until a delay profile of the new frame moves them: the advance into the
guard and the placement from the delay profile are kept, and WIN_ADVANCE is
not applied again. The phase reference is taken anew at P2 symbol 0, as at
every frame start, so in SISO that window has no move, and in MISO the
reference lies on the earliest path measured before the FEF until the first
delay profile of the new frame, which takes it again at the next P2 symbol
(window control datapath, sections 6.4 and 7.6).

No timing correction is made across the FEF, so the grid drifts against the
signal by the residual sampling-rate error of the timing loop times the FEF
length. The kept windows stay in the ISI-free zone only while that drift
stays within the margin of the placement, the distance from the window to
the nearer edge of the zone (window control datapath, section 7.6). Where a
short FEF at a guard of 3,209 samples or more resolves its P1 too late for
the kept window of P2 symbol 0, window control starts the grid without the
placement instead, as after a trial, so P2 symbol 0 is still windowed. Every
other grid start clears the placement: a restart of acquisition, a re-time
after an open interval, a trial and the grid resumed after a failed
trial.

Without a matching bank the FEF length is not known, and every FEF interval
is open. It starts at a FEF P1 in the window of a learned frame length, or
at a trial whose P1 decodes as a FEF (section 9.3). The symbol timer stays
stopped, so no window is placed over the FEF content and no loss is judged
there. The next T2 P1 of the same mode starts a trial at its own P1 end, so
the T2 frame after the FEF is windowed from P2 symbol 0 at every guard,
whatever the FEF length. A FEF P1 found by a trial is not counted in
CNT_FEF. Its trial has already counted a frame start and a PARAM_NEEDED
event, and the frame index that it took passes to the T2 frame after the
FEF. A trial that fails inside the interval gives its frame index back in
the same way.

STATUS.FEF falls when the P1 after a timed interval is resolved (confirmed,
missing or a restart), when a T2 P1 ends an open interval, and at every
return to SEARCH or IDLE. In an open interval without a matching bank it
falls at the peak that starts a trial and rises again when that trial
fails or decodes a FEF P1. In a timed interval a FEF P1 in the window starts
the next interval, and a T2 P1 outside the window ends the frame and
restarts acquisition as for a new mode.

With a matching bank whose BANK_FEF_INT is not 0, the T2 frames since the
last FEF P1 are counted. A confirmed or missing T2 P1 counts one, and a
re-time after an open interval starts the count at one. From the first FEF
P1 found on, the P1 slot that follows BANK_FEF_INT T2 frames expects a FEF.
With BANK_FEF_INT at 1 every T2 frame is followed by a FEF, so every P1
slot after a T2 frame expects one from the start. When no P1 is resolved in
a slot that expects a FEF, the P1 is counted missing (P1_MISS and
CNT_P1_MISS), and the FEF interval starts as for a FEF P1 found in the
window, timed or open by BANK_FEF_LEN. CNT_FEF does not count it. The
symbols collected after the slot are dropped, so a FEF interval is never
transformed as T2 symbols and never flywheeled. A T2 P1 confirmed where a
FEF is expected leaves the schedule unknown until the next FEF P1. A FEF P1
found by a trial also restarts the count.

The lower bound of 4,096 samples places the T2 P1 after the FEF at least
2,048 samples after the end of the FEF P1, which is later than the decode of
a FEF P1 found near its predicted end (5,000 clocks, at most 1,000
samples).

9.5 Lock and Loss
-----------------

STATUS.LOCK rises when window control accepts the first delivered symbol after
a guard detection that followed a valid T2 P1. It falls on a return to SEARCH
or IDLE, at a restart of acquisition from a new mode or from a P1 outside the
window, and at a soft reset. It is kept through a re-time and a FEF interval.
Noise and FEF P1s never start acquisition, so they never raise lock.
LOCK_GAINED and LOCK_LOST follow its edges.

Window control reports a loss when the guard metric of LOSS_CFG.SYMS
consecutive symbols stays below LOSS_CFG.THRESH (window control datapath).
Every loss report sets LOSS and counts in CNT_LOSS. In TRACK outside a FEF
interval it also ends the open frame (end-of-frame to the FFT, symbols
collected and not computed dropped), stops the symbol timer, drops lock and
returns the state machine to SEARCH, as after ACQ.MISS_MAX missing P1s but
without P1_MISS. In IDLE, SEARCH and GUARD, and during a FEF interval, the
report has no further effect.

Pilot tracking reports a residual integer carrier offset that it has found
in the data symbols. Every report sets INT_SLIP, counts in CNT_INT_SLIP and
loads its offset into TRACK_STAT. The state machine takes no action on it.

9.6 Host Procedure
------------------

A cold start runs as follows.

1. With CTRL.RUN at 0, software writes tables 1 to 4, RATIO, NCO_FREQ,
   L1PRE and the acquisition registers.
2. It writes the shadow bank with the pilot amplitudes, the TI weight and
   tables 5 to 9 that the expected signal uses. It does not commit.
3. It sets CTRL.RUN. The receiver acquires and delivers the P2 symbols of each
   frame with the default segments, decoded with the values of step 2.
4. It reads L1 from a complete P2, writes the remaining BANK_* and SEG_*
   fields of the shadow bank for the signalled mode, and commits. A matching
   commit takes effect within the current frame (section 9.2).
5. After the commit the shadow bank is the other bank. To keep P2 usable after
   a later mode change, software writes step 2 into the new shadow bank as
   well.

9.7 Frame Controller Signals
----------------------------

The frame controller exchanges the signals below with window control, the P1
detector, pilot tracking and the FFT. Every pulse lasts one clock.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Meaning
   * - search_en
     - The P1 detector may report P1s. High in SEARCH, in the
       parameters-needed state, in a FEF interval, while a trial waits for its
       decode, and from the last symbol of a frame until its P1 is resolved.
   * - frac_en
     - Pilot tracking adds the fractional offset of the P1 result in the
       same clock to the NCO. High only in the clock of the P1 result that
       starts acquisition from SEARCH (section 9.1).
   * - acq_start, acq_p1
     - Window control drops every queued descriptor, starts the guard search
       from the P1 in acq_p1 and answers with one guard result.
   * - anchor_valid, anchor_end, anchor_fft, anchor_guard
     - Trial grid or resumed grid (section 9.3), or the grid after a timed
       FEF interval (section 9.4). Sent with timer_stop. Window
       control restarts the timer at anchor_end with the given FFT size and guard,
       and answers in the next clock with one guard result that is found,
       carries the guard, grid_start equal to anchor_end and first_sym 0 or 1.
       The state machine waits for it in GUARD.
   * - anchor_keep
     - Read with anchor_valid. High only for the anchor after a timed FEF
       interval, whose grid continues the running one, so window control
       keeps the advance and the placement of the delay profile (section
       9.4). Low for a trial and for the grid resumed after a failed trial.
   * - timer_stop
     - Window control drops every queued descriptor and stops the symbol timer.
   * - plan_valid, plan_ready, plan
     - One descriptor per slot, valid/ready. Window control takes no
       descriptor in a cycle where acq_start or timer_stop is high. An offered
       descriptor stays, unchanged, until it is accepted, or until the cycle
       after acq_start or timer_stop, when it is withdrawn. It is never
       withdrawn in the cycle of the decision that leads to the pulse,
       because window control could still take it there. A descriptor with
       deliver = 0 only moves the timer and gets no FFT window. seq counts
       accepted descriptors with deliver = 1 from 0 after the datapath reset,
       without gaps.
   * - tick
     - Window control reports the start of every slot, P1 slots included, with
       the sample index of its first sample and its descriptor.
   * - int_valid, int_off
     - Integer carrier offset of the P1 that started the last guard search, in
       P1 carriers, to be added to the NCO at the next symbol boundary. Sent
       at every found result of a guard search, and never for an anchor.
   * - fft_hold
     - The FFT computes no symbol collected after a P1 slot while it is high.
       It rises at the tick of the first slot after a P1 slot, or after a
       timed FEF interval, and falls when the P1 is resolved or found
       missing (section 9.3). During a trial it is high from the anchor until
       the trial is resolved.
   * - fft_drop
     - The FFT discards the symbols it has collected but not computed.
       The drop comes one clock after the acq_start or timer_stop pulse of
       its decision. Window control takes no descriptor in the clock of that
       pulse, so no window command reaches the FFT in the clock of a drop.
       fft_hold is high from the decision to the drop.
   * - fft_eof
     - The frame has ended early. An end-of-frame marker follows the last
       computed symbol.
   * - win_stat (in)
     - Status of window control: the pulses lost, profile_done and
       profile_abort (CNT_LOSS, CNT_PROFILES, CNT_PROFILE_ABORT) and the
       levels shown in WIN_TIMING, WIN_METRIC and WIN_PATHS.
   * - track_stat (in)
     - Status of pilot tracking: the pulse int_slip with its offset int_off
       (CNT_INT_SLIP, TRACK_STAT).

10 Concurrent Requests
======================

The table below gives the outcome wherever two requests can meet on one
register, table or resource.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB write to tables 5 to 10 while units read tables
     - Order is free. Units read only the bank named by the symbol being
       processed, and writes reach only the shadow bank, which is refused
       while busy (section 6.6).
   * - APB write to tables 1 to 4 while the P1 detector runs
     - Refused with PSLVERR while CTRL.RUN is 1 (section 7 gives the wait
       after the clear).
   * - Commit and a frame start in the same cycle
     - The frame start sees the bank state from before the commit. The commit
       then acts as a commit made during that frame.
   * - Commit and a P1 result
     - A frame takes its bank when its first symbol descriptor is generated,
       which is at the guard result or right after the P1 slot descriptor of
       the previous frame, ahead of the P1 itself. A commit accepted later
       applies from the next frame, or at once in the parameters-needed state.
   * - Shadow bank write and its use by the datapath
     - Refused with PSLVERR while the shadow bank is busy. A write while P2
       symbols without a matching bank read the shadow bank is accepted and
       takes effect from a symbol that is not defined (section 6.6).
   * - P1 peak and a commit in the parameters-needed state
     - The peak wins. The trial frame takes the committed bank if it matches.
       Otherwise, and for a commit made while the trial waits for its decode,
       the bank takes effect at the next frame start that matches it.
   * - Soft reset and a presented m_axis beat
     - The beat stays until accepted, then one terminating beat with tlast and
       aborted closes the open symbol (section 3.2).
   * - Soft reset and an APB transfer
     - The transfer completes normally, and the registers keep their contents.
   * - Interrupt event and its W1C clear in the same cycle
     - The bit stays set.
   * - Counter event and CNT_CLEAR in the same cycle
     - The counter is cleared.
   * - P1 result and its missing-P1 decision in the same cycle
     - The P1 is taken as found.
   * - Guard result or P1 result and CTRL.RUN cleared in the same cycle
     - The state machine goes to IDLE.
   * - Loss report and a P1 result in the same cycle, in TRACK
     - The loss is taken and the state machine returns to SEARCH. The P1
       result only counts where section 9.1 says so (P1_LOW, UNSUPPORTED).
   * - Loss report and CTRL.RUN cleared in the same cycle
     - The state machine goes to IDLE, and the loss is counted.
   * - Loss report and a missing-P1 decision in the same cycle
     - The loss is taken. The missing P1 is not counted.
   * - FEF P1 result and a commit in the same cycle
     - The FEF interval keeps the bank of the frame in use. The commit acts
       as a commit made during that frame.
   * - Delay-profile job and a P1
     - The auxiliary transform is lent to window control only between P1s.
       No job starts within the window where a P1 is expected, and a P1
       detected during a job aborts the job. The window stays where the last
       completed profile placed it.
   * - Input overflow and the frame sequence
     - The FFT drops the rest of the frame, and the plan and the P1 check go
       on, so delivery resumes with the next frame.
