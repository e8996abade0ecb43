# =============================================================================
# m012.eqy : reset value of the last-step flag in frequency interpolation
# =============================================================================

[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/common --top zb_ce_freq_interp @GOLD@/rtl/common/zb_pkg.sv @GOLD@/rtl/chan_est/zb_ce_pkg.sv @GOLD@/rtl/common/zb_fifo.sv @GOLD@/rtl/chan_est/zb_ce_freq_interp.sv
prep -top zb_ce_freq_interp
async2sync

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/common --top zb_ce_freq_interp @GATE@/rtl/common/zb_pkg.sv @GATE@/rtl/chan_est/zb_ce_pkg.sv @GATE@/rtl/common/zb_fifo.sv @GATE@/rtl/chan_est/zb_ce_freq_interp.sv
prep -top zb_ce_freq_interp
async2sync

# The flag and the valid bit that gates it stay in one partition, so that
# the valid bit's own reset is seen where the flag is read.
[match *]
gold-nomatch read_last_q
gate-nomatch read_last_q
gold-nomatch read_valid_q
gate-nomatch read_valid_q

# One partition per signal rather than per bit keeps the run short. The
# FIFO memory and the window register are left split, because the first
# does not partition when merged and the second is slow as one piece.
[partition *]
merge /(?!u_words\.mem_q$|window_q$|[a-z0-9_]*_i$|rst_ni$).*/ \0

[strategy sat]
use sat
depth 4

# A partition that the SAT induction leaves open is retried here, so that a
# real difference ends with a counterexample.
[strategy sby]
use sby
depth 4
engine smtbmc
