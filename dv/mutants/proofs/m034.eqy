# =============================================================================
# m034.eqy : MER stage 4 zero flag reset value proof
# =============================================================================

# The log2 tables are mapped to logic because the x-propagation model of the
# proof takes no memory cell.
[gold]
read_slang -DSYNTHESIS -I @GOLD@/rtl/common --top zb_frame_mer @GOLD@/rtl/common/zb_pkg.sv @GOLD@/rtl/frame_ctrl/zb_frame_regs_pkg.sv @GOLD@/rtl/frame_ctrl/zb_frame_log2_table.sv @GOLD@/rtl/frame_ctrl/zb_frame_mer.sv
prep -top zb_frame_mer
memory_map
async2sync

[gate]
read_slang -DSYNTHESIS -I @GATE@/rtl/common --top zb_frame_mer @GATE@/rtl/common/zb_pkg.sv @GATE@/rtl/frame_ctrl/zb_frame_regs_pkg.sv @GATE@/rtl/frame_ctrl/zb_frame_log2_table.sv @GATE@/rtl/frame_ctrl/zb_frame_mer.sv
prep -top zb_frame_mer
memory_map
async2sync

# flag and its valid bit stay inside one partition
[match *]
gold-nomatch err_zero4_q
gate-nomatch err_zero4_q
gold-nomatch valid4_q
gate-nomatch valid4_q

# Each wide vector is proved as one partition rather than bit by bit, which
# keeps the run near one minute.
[collect *]
group entry
group rounded
group hist_q
group mer_hist_o
group mer_last_o
group mer_ptr_o
group sig_frac3
group err_frac3
group u_sig_table.*
group u_err_table.*
group tag*_q

[strategy sby]
use sby
depth 4
engine smtbmc
