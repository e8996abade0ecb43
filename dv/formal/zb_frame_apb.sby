[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -DSYNTHESIS zb_pkg.sv zb_frame_regs_pkg.sv zb_frame_apb.sv zb_frame_apb_formal.sv --top zb_frame_apb_formal
prep -top zb_frame_apb_formal
memory_map
opt -fast

[files]
../../rtl/common/zb_pkg.sv
../../rtl/common/zb_assert.svh
../../rtl/frame_ctrl/zb_frame_regs_pkg.sv
../../rtl/frame_ctrl/zb_frame_apb.sv
zb_frame_apb_formal.sv
