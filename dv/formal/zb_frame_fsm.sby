[tasks]
legal

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
legal: read_slang --no-implicit-memories -DSYNTHESIS zb_pkg.sv zb_frame_regs_pkg.sv zb_frame_p1_check.sv zb_frame_grid.sv zb_frame_plan.sv zb_frame_fsm.sv zb_frame_fsm_formal.sv --top zb_frame_fsm_formal
prep -top zb_frame_fsm_formal
memory_map
opt -fast

[files]
../../rtl/common/zb_pkg.sv
../../rtl/common/zb_assert.svh
../../rtl/frame_ctrl/zb_frame_regs_pkg.sv
../../rtl/frame_ctrl/zb_frame_p1_check.sv
../../rtl/frame_ctrl/zb_frame_grid.sv
../../rtl/frame_ctrl/zb_frame_plan.sv
../../rtl/frame_ctrl/zb_frame_fsm.sv
zb_frame_fsm_formal.sv
