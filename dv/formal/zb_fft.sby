[tasks]
owner
unload

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
owner: read_slang --no-implicit-memories -DSYNTHESIS --blackboxed-module zb_fft_compute --blackboxed-module zb_fft_unload --blackboxed-module zb_ram_sp zb_pkg.sv zb_fft_pkg.sv zb_ram_sp.sv zb_fifo.sv zb_cordic_rot.sv zb_fft_addr.sv zb_fft_twiddle.sv zb_fft_twiddle_rom.sv zb_fft_bfly.sv zb_fft_compute.sv zb_fft_unload.sv zb_fft_collect.sv zb_fft.sv zb_fft_formal.sv --top zb_fft_formal
unload: read_slang --no-implicit-memories -DSYNTHESIS -DZB_FORMAL_UNLOAD_RUNNING --blackboxed-module zb_fft_compute --blackboxed-module zb_fft_unload --blackboxed-module zb_ram_sp zb_pkg.sv zb_fft_pkg.sv zb_ram_sp.sv zb_fifo.sv zb_cordic_rot.sv zb_fft_addr.sv zb_fft_twiddle.sv zb_fft_twiddle_rom.sv zb_fft_bfly.sv zb_fft_compute.sv zb_fft_unload.sv zb_fft_collect.sv zb_fft.sv zb_fft_formal.sv --top zb_fft_formal
hierarchy -top zb_fft_formal
delete t:zb_fft_compute t:zb_fft_unload t:zb_ram_sp* t:$paramod*zb_ram_sp*
setundef -undriven -anyseq
prep -top zb_fft_formal
memory_map
opt -fast

[files]
../../rtl/common/zb_pkg.sv
../../rtl/common/zb_assert.svh
../../rtl/common/zb_ram_sp.sv
../../rtl/common/zb_fifo.sv
../../rtl/common/zb_cordic_rot.sv
../../rtl/fft/zb_fft_addr.sv
../../rtl/fft/zb_fft_twiddle.sv
../../rtl/fft/zb_fft_twiddle_rom.sv
../../rtl/fft/zb_fft_bfly.sv
../../rtl/fft/zb_fft_pkg.sv
../../rtl/fft/zb_fft_compute.sv
../../rtl/fft/zb_fft_unload.sv
../../rtl/fft/zb_fft_collect.sv
../../rtl/fft/zb_fft.sv
zb_fft_formal.sv
