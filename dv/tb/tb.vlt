// =============================================================================
// tb.vlt : Verilator waivers of the top-level testbench
// =============================================================================

`verilator_config

// =============================================================================
// BLKSEQ
// =============================================================================
// The BFM drives its pins on the falling edge with blocking assignments, away
// from the sampling edge, and sets its reset flag at once so that a transfer
// started in the same time step sees it.
lint_off -rule BLKSEQ -file "*dv/tb/zb_apb_bfm.sv"

// Monitors count accepted beats with a blocking increment on the sampling
// edge. Tasks that wait for a count read it after that edge, and the DUT never
// reads it.
lint_off -rule BLKSEQ -file "*dv/tb/zb_sink_bfm.sv"
lint_off -rule BLKSEQ -file "*dv/tb/zb_tb_scoreboard.sv"
lint_off -rule BLKSEQ -file "*dv/tb/zb_tb_reset.sv"

// The host follows accepted P2 symbols with blocking updates on the sampling
// edge. Only its script tasks read them, after that edge.
lint_off -rule BLKSEQ -file "*dv/tb/zb_host.sv"

// The window monitor counts input samples and writes its log with blocking
// updates on the sampling edge. The DUT never reads them.
lint_off -rule BLKSEQ -file "*dv/tb/zb_tb_win_monitor.sv"

// =============================================================================
// UNUSEDSIGNAL
// =============================================================================
// Write data has no read value, so the read data output of a write is dropped.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_apb_bfm.sv" -match "*'rdata'*"

// Only the tags that a check compares are read from a tuser word.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_tb_reset.sv" -match "*'user'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_tb_reset.sv" -match "*'held_user'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_tb_scoreboard.sv" -match "*'user'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_tb_protocol.sv" -match "*'m_user'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_host.sv" -match "*'out_user'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_tb_top.sv" -match "*'user'*"

// Only the descriptor fields that the window check reads are logged.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_tb_win_monitor.sv" -match "*'desc'*"

// A handler parses its whole line again, so the command word it already
// matched is read into a variable that is never used.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/zb_host.sv" -match "*'command'*"
