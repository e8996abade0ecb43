# =============================================================================
# m069.eqy : delay profile reference ready flag against the original
# =============================================================================

[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/common --top zb_delay_profile @GOLD@/rtl/common/zb_pkg.sv @GOLD@/rtl/window_ctrl/zb_delay_profile.sv
prep -top zb_delay_profile
async2sync

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/common --top zb_delay_profile @GATE@/rtl/common/zb_pkg.sv @GATE@/rtl/window_ctrl/zb_delay_profile.sv
prep -top zb_delay_profile
async2sync

# The flag is read only while the limit ready bit is set, and the limit state
# writes the flag on the clock before. Both registers stay in one partition.
[match *]
gold-nomatch ref_ready_q
gate-nomatch ref_ready_q
gold-nomatch limit_ready_q
gate-nomatch limit_ready_q

[strategy sat]
use sat
depth 2

# induction alone cannot see that the flags agree whenever the bit is set
[strategy pdr]
use sby
engine abc pdr
