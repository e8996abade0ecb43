# =============================================================================
# m080.eqy : positive limit of the time interpolation blend
# =============================================================================

# The pilot store, the grid FIFO and the rotator are the same in both
# designs, so they are read as black boxes whose ports are compared.
[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/common --top zb_ce_time_interp --blackboxed-module zb_ram_2p --blackboxed-module zb_fifo --blackboxed-module zb_cordic_rot @GOLD@/rtl/common/zb_pkg.sv @GOLD@/rtl/chan_est/zb_ce_pkg.sv @GOLD@/rtl/common/zb_fifo.sv @GOLD@/rtl/common/zb_ram_2p.sv @GOLD@/rtl/common/zb_cordic_rot.sv @GOLD@/rtl/chan_est/zb_ce_time_interp.sv
prep -top zb_ce_time_interp
async2sync

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/common --top zb_ce_time_interp --blackboxed-module zb_ram_2p --blackboxed-module zb_fifo --blackboxed-module zb_cordic_rot @GATE@/rtl/common/zb_pkg.sv @GATE@/rtl/chan_est/zb_ce_pkg.sv @GATE@/rtl/common/zb_fifo.sv @GATE@/rtl/common/zb_ram_2p.sv @GATE@/rtl/common/zb_cordic_rot.sv @GATE@/rtl/chan_est/zb_ce_time_interp.sv
prep -top zb_ce_time_interp
async2sync

# The blend step, its base, its weight and its mode stay with the blend, so
# that the step is always the product of the weight that the mode allows.
[match *]
gold-nomatch mix
gate-nomatch mix
gold-nomatch weight
gate-nomatch weight
gold-nomatch mix_q
gate-nomatch mix_q
gold-nomatch past_q
gate-nomatch past_q
gold-nomatch mix_re_q
gate-nomatch mix_re_q
gold-nomatch mix_im_q
gate-nomatch mix_im_q

# one partition per signal rather than per bit
[partition *]
merge /(?![a-z0-9_]*_i$|rst_ni$|u_[a-z_]*$).*/ \0

[strategy sat]
use sat
depth 4

# The blend bound goes through a multiplier, which bitwuzla settles and the
# SAT induction does not.
[strategy blend]
use sby
pin zb_ce_time_interp.result_q
depth 2
engine smtbmc bitwuzla
