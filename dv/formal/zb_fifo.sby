[tasks]
depth2
depth3
depth4

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
depth2: read_slang --no-implicit-memories -DSYNTHESIS -G Depth=2 zb_fifo.sv zb_fifo_formal.sv --top zb_fifo_formal
depth3: read_slang --no-implicit-memories -DSYNTHESIS -G Depth=3 zb_fifo.sv zb_fifo_formal.sv --top zb_fifo_formal
depth4: read_slang --no-implicit-memories -DSYNTHESIS -G Depth=4 zb_fifo.sv zb_fifo_formal.sv --top zb_fifo_formal
prep -top zb_fifo_formal
memory_map
opt -fast

[files]
../../rtl/common/zb_fifo.sv
../../rtl/common/zb_assert.svh
zb_fifo_formal.sv
