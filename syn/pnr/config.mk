# =============================================================================
# config.mk : OpenROAD flow set-up of one unit for SG13G2
# =============================================================================

ZB_ROOT  := $(abspath $(dir $(DESIGN_CONFIG))/../..)
ZB_UNIT  ?= fft
ZB_BUILD ?= large
ZB_SRAM  := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = zb_$(ZB_UNIT)
export DESIGN_NICKNAME = $(ZB_UNIT)_$(ZB_BUILD)

ZB_FLIST := $(shell cat $(ZB_ROOT)/rtl/zb_$(ZB_BUILD).f)

export VERILOG_FILES = $(addprefix $(ZB_ROOT)/,$(filter-out +%,$(ZB_FLIST))) \
                       $(ZB_ROOT)/rtl/common/zb_sram_macro_1p.sv \
                       $(ZB_ROOT)/rtl/common/zb_sram_macro_2p.sv \
                       $(ZB_ROOT)/rtl/common/zb_sram_tile_sp.sv \
                       $(ZB_ROOT)/rtl/common/zb_sram_tile_2p.sv
export VERILOG_INCLUDE_DIRS = $(ZB_ROOT)/rtl/common
export VERILOG_DEFINES      = -D ZB_SG13G2_MACROS \
                              $(patsubst +define+%,-D %,$(filter +define+%,$(ZB_FLIST)))
export SDC_FILE             = $(ZB_ROOT)/syn/zb_ofdm.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# The FFT twiddle table is a constant case table of 8192 x 32 bits, used by
# the FFT and by the aux transform of the P1 detector. Yosys infers it as a
# ROM, which the memory check counts like a RAM, so the limit is raised to
# its size for these two units only. It is mapped to gates.
ifneq ($(filter fft p1_detect,$(ZB_UNIT)),)
export SYNTH_MEMORY_MAX_BITS = 262144
endif

# -----------------------------------------------------------------------------
# Corners and SRAM macros
# -----------------------------------------------------------------------------
export CORNERS = slow fast

ZB_MACROS := RM_IHPSG13_1P_2048x64_c2_bm_bist \
             RM_IHPSG13_1P_1024x64_c2_bm_bist \
             RM_IHPSG13_1P_512x64_c2_bm_bist \
             RM_IHPSG13_1P_256x64_c2_bm_bist \
             RM_IHPSG13_1P_64x64_c2_bm_bist \
             RM_IHPSG13_2P_1024x32_c2_bm_bist \
             RM_IHPSG13_2P_512x32_c2_bm_bist \
             RM_IHPSG13_2P_256x32_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(ZB_MACROS),$(ZB_SRAM)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(ZB_MACROS),$(ZB_SRAM)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(ZB_MACROS),$(ZB_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(ZB_MACROS),$(ZB_SRAM)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(ZB_MACROS),$(ZB_SRAM)/lib/$(m)_fast_1p32V_m55C.lib)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# Units with SRAM macros get a fixed die sized for their macros. The others
# are sized from their cell area. The core sits 20 um inside the die for the
# power ring.
ZB_DIE_chan_est_large     := 0 0 6020 5480
ZB_CORE_chan_est_large    := 20 20 6000 5460
ZB_ROWS_chan_est_large    := 9
ZB_DIE_chan_est_small     := 0 0 4330 4220
ZB_CORE_chan_est_small    := 20 20 4310 4200
ZB_ROWS_chan_est_small    := 7
ZB_DIE_p1_detect_large    := 0 0 3040 3040
ZB_CORE_p1_detect_large   := 20 20 3020 3020
ZB_ROWS_p1_detect_large   := 3
ZB_DIE_window_ctrl_large  := 0 0 2240 2240
ZB_CORE_window_ctrl_large := 20 20 2220 2220
ZB_ROWS_window_ctrl_large := 2
ZB_DIE_window_ctrl_small  := 0 0 2240 2240
ZB_CORE_window_ctrl_small := 20 20 2220 2220
ZB_ROWS_window_ctrl_small := 2
ZB_DIE_pilot_track_large  := 0 0 1740 1540
ZB_CORE_pilot_track_large := 20 20 1720 1520
ZB_ROWS_pilot_track_large := 2
ZB_DIE_fft_large          := 0 0 6680 2060
ZB_CORE_fft_large         := 20 20 6660 2040
ZB_ROWS_fft_large         := 2
ZB_DIE_fft_small          := 0 0 3380 2000
ZB_CORE_fft_small         := 20 20 3360 1980
ZB_ROWS_fft_small         := 2

ZB_DIE := $(ZB_DIE_$(ZB_UNIT)_$(ZB_BUILD))
ifneq ($(ZB_DIE),)
export DIE_AREA  = $(ZB_DIE)
export CORE_AREA = $(ZB_CORE_$(ZB_UNIT)_$(ZB_BUILD))
export ZB_MACRO_ROWS = $(ZB_ROWS_$(ZB_UNIT)_$(ZB_BUILD))

# The top and bottom edges lie behind the macro rows, so the pins go on the
# left and right edges.
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
else
export CORE_UTILIZATION = 40
export CORE_MARGIN      = 20
endif

# The mapped netlist still has unbuffered high-fanout nets (the FFT twiddle
# table decode), which the floorplan timing repair cannot fix by sizing and
# spends most of an hour on. The synthesis buffers are removed instead, and
# the nets are buffered in placement before the first timing repair.
export REMOVE_ABC_BUFFERS = 1

export PDN_TCL             = $(ZB_ROOT)/syn/pnr/pdn.tcl
export POST_PDN_TCL        = $(ZB_ROOT)/syn/pnr/pdn_check.tcl
export MACRO_PLACEMENT_TCL = $(ZB_ROOT)/syn/pnr/macros.tcl
export MACRO_PLACE_HALO    = 20 20
export PLACE_DENSITY       = 0.60

# The macros block Metal1 to Metal4, so only Metal5 crosses them, and it runs
# horizontally. TopMetal1 is opened to signals so that vertical nets can cross
# a row of macros between its power stripes.
export MAX_ROUTING_LAYER = TopMetal1

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN  = 0.2
export SETUP_SLACK_MARGIN = 0.0
