[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories -DSYNTHESIS zb_pkg.sv zb_out_stage.sv zb_out_stage_formal.sv --top zb_out_stage_formal
prep -top zb_out_stage_formal
memory_map
opt -fast

[files]
../../rtl/common/zb_pkg.sv
../../rtl/common/zb_assert.svh
../../rtl/top/zb_out_stage.sv
zb_out_stage_formal.sv
