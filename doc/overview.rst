=====================
Zabrze-OFDM Overview
=====================

1 Design
========

Zabrze-OFDM is the inner receiver of a second-generation terrestrial
broadcast demodulator. It takes complex baseband samples from the digital
down-converter, finds each frame by its P1 symbol, holds timing and carrier,
transforms every P2, data and frame-closing symbol, estimates the channel from
the pilots and delivers max-log soft bits with per-cell channel state to the
deinterleaver. The block runs on one 64 MHz clock and is configured over
APB4. Pilot positions, reference sequences, boosts and the P1 signature
tables are loaded as tables, so the block claims no conformance to any
standard and is tested with the team's own tables.

The time-domain part (input conditioning, P1 detector, window control and the
FFT collection) never stalls, because the down-converter cannot be held. The
frequency-domain part, from the FFT unload to the output port, is
flow-controlled from the output sink.

.. code-block:: text

   s_axis --> input_cond --+--> p1_detect ------------------> frame_ctrl <--> APB
   (2x12)    Farrow, NCO   +--> window_ctrl (guard, timer) --|  registers, tables,
                 ^         +--> fft (collect) <-- windows ---+  FSM, MER, irq
                 |              | carriers, valid/ready
                 +-- steering - pilot_track <-- phase sums --+
                                |                            |
                                v                            |
                            chan_est (LS, cell store, TI, FI)
                                |
                                v
                            eq_demap (MMSE, CSI, LLR) --> m_axis

2 Units
=======

The block has eight units, each a folder of modules under ``rtl/`` with one
top module.

.. list-table::
   :header-rows: 1

   * - Unit
     - Top module
     - Function
   * - Input conditioning
     - ``zb_input_cond``
     - Cubic Farrow resampler to the elementary rate, NCO derotator
   * - P1 detector
     - ``zb_p1_detect``
     - C-A-B delay correlator, 1K aux transform, integer offset, S1 and S2
   * - Window control
     - ``zb_window_ctrl``
     - Guard detection, symbol timer, FFT window commands
   * - FFT
     - ``zb_fft``
     - Memory-based radix-4 FFT from 1K to 32K, block floating point
   * - Pilot tracking
     - ``zb_pilot_track``
     - Common phase per symbol, NCO and resampler steering
   * - Channel estimator
     - ``zb_chan_est``
     - Carrier classes, LS, cell store, time and frequency interpolation
   * - Equalizer and demapper
     - ``zb_eq_demap``
     - MMSE, CSI, max-log LLRs, cell segments, output stream
   * - Frame controller
     - ``zb_frame_ctrl``
     - APB registers, tables, frame state machine, MER, interrupt

3 Builds
========

Two builds are made from one source tree. The Small build is selected by the
``ZB_SMALL`` define in ``rtl/zb_small.f``.

.. list-table::
   :header-rows: 1

   * - Build
     - Largest FFT
     - MISO
     - Extended carriers
     - Active carriers per symbol
   * - Large (``rtl/zb_large.f``)
     - 32K
     - Yes
     - Yes
     - 27,841
   * - Small (``rtl/zb_small.f``)
     - 16K
     - No
     - No
     - 13,633
