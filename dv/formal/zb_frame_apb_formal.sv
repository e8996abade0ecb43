// =============================================================================
// zb_frame_apb_formal.sv : PREADY and PSLVERR harness of zb_frame_apb
// =============================================================================

module zb_frame_apb_formal
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [ApbDataW-1:0] pwdata_i,
    input logic [         3:0] pstrb_i,
    // every read-back word of the register file
    input logic [        31:0] readback_i,
    input logic                shadow_busy_i
);

  logic                  pready;
  logic [ApbDataW-1:0]   prdata;
  logic                  pslverr;
  zb_cfg_t               cfg;
  logic                  soft_rst;
  logic [  NumIrq-1:0]   irq_mask;
  logic                  irq_clear;
  logic [  NumIrq-1:0]   irq_clear_bits;
  logic                  cnt_clear;
  logic                  commit;
  logic                  bank_wr;
  logic [RegAddrW-1:0]   bank_addr;
  logic [        31:0]   bank_wdata;
  logic [        31:0]   bank_wmask;
  logic                  tbl_req;
  zb_tbl_e               tbl_id;
  logic [TblAddrW-1:0]   tbl_word;
  logic [        31:0]   tbl_data;
  logic                  apb_err;
  logic [        31:0]   p1_last    [           3];
  logic [        31:0]   cnt        [      NumCnt];
  logic [        31:0]   mer_hist   [MerHistDepth];
  logic [        31:0]   stat       [     NumStat];

  always_comb begin
    for (int i = 0; i < 3; i++) p1_last[i] = readback_i;
    for (int i = 0; i < NumCnt; i++) cnt[i] = readback_i;
    for (int i = 0; i < MerHistDepth; i++) mer_hist[i] = readback_i;
    for (int i = 0; i < NumStat; i++) stat[i] = readback_i;
  end

  zb_frame_apb u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .status_i        (readback_i),
      .bank_status_i   (readback_i),
      .irq_status_i    (readback_i),
      .p1_last_i       (p1_last),
      .cnt_i           (cnt),
      .mer_last_i      (readback_i),
      .mer_ptr_i       (readback_i),
      .mer_hist_i      (mer_hist),
      .bank_rdata_i    (readback_i),
      .stat_i          (stat),
      .shadow_busy_i   (shadow_busy_i),
      .cfg_o           (cfg),
      .soft_rst_o      (soft_rst),
      .irq_mask_o      (irq_mask),
      .irq_clear_o     (irq_clear),
      .irq_clear_bits_o(irq_clear_bits),
      .cnt_clear_o     (cnt_clear),
      .commit_o        (commit),
      .bank_wr_o       (bank_wr),
      .bank_addr_o     (bank_addr),
      .bank_wdata_o    (bank_wdata),
      .bank_wmask_o    (bank_wmask),
      .tbl_req_o       (tbl_req),
      .tbl_id_o        (tbl_id),
      .tbl_word_o      (tbl_word),
      .tbl_data_o      (tbl_data),
      .apb_err_o       (apb_err)
  );

  // ===========================================================================
  // Reset at the start
  // ===========================================================================
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // ===========================================================================
  // Requester
  // ===========================================================================
  // The requester follows APB4: an access phase comes only after a setup
  // phase or a wait state, and the transfer signals hold until PREADY.
  logic                setup;
  logic                access;
  logic                waiting;
  logic                held_q;
  logic                setup_q;
  logic                waiting_q;
  logic [ApbAddrW-1:0] paddr_q;
  logic                pwrite_q;
  logic [ApbDataW-1:0] pwdata_q;
  logic [         3:0] pstrb_q;

  assign setup   = psel_i && !penable_i;
  assign access  = psel_i && penable_i;
  assign waiting = access && !pready;

  always_ff @(posedge clk_i) begin
    held_q   <= setup || waiting;
    paddr_q  <= paddr_i;
    pwrite_q <= pwrite_i;
    pwdata_q <= pwdata_i;
    pstrb_q  <= pstrb_i;
  end

  always_comb begin
    if (!start_q) begin
      assume (!access || held_q);
      assume (!held_q || access);
      assume (!held_q || (paddr_i == paddr_q && pwrite_i == pwrite_q && pstrb_i == pstrb_q &&
                          (!pwrite_i || pwdata_i == pwdata_q)));
    end
  end

  // setup phase and wait state seen out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q   <= 1'b0;
      waiting_q <= 1'b0;
    end else begin
      setup_q   <= setup;
      waiting_q <= waiting;
    end
  end

  // ===========================================================================
  // PREADY
  // ===========================================================================
  a_ready_in_reset :
  assert property (@(posedge clk_i) rst_ni || !pready);
  a_ready_no_wait :
  assert property (@(posedge clk_i) !rst_ni || !(access && setup_q) || pready);
  a_ready_one_wait :
  assert property (@(posedge clk_i) !rst_ni || !(access && waiting_q) || pready);

  // ===========================================================================
  // PSLVERR outcome
  // ===========================================================================
  logic    done;
  logic    error_q;
  zb_cfg_t cfg_q;
  logic    soft_rst_q;
  logic [NumIrq-1:0] irq_mask_q;

  assign done = access && pready;

  always_ff @(posedge clk_i) begin
    error_q    <= pslverr;
    cfg_q      <= cfg;
    soft_rst_q <= soft_rst;
    irq_mask_q <= irq_mask;
  end

  a_error_in_access :
  assert property (@(posedge clk_i) !rst_ni || !pslverr || done);
  a_error_no_command :
  assert property (@(posedge clk_i) !rst_ni || !pslverr ||
                   !(commit || bank_wr || tbl_req || irq_clear || cnt_clear));
  a_error_no_write :
  assert property (@(posedge clk_i) !rst_ni || start_q || !error_q ||
                   (cfg == cfg_q && soft_rst == soft_rst_q && irq_mask == irq_mask_q));
  a_error_read_zero :
  assert property (@(posedge clk_i) !rst_ni || !(pslverr && !pwrite_i) || prdata == '0);
  a_error_counted :
  assert property (@(posedge clk_i) !rst_ni || apb_err == pslverr);

  // ===========================================================================
  // PSLVERR cases
  // ===========================================================================
  logic [           3:0] window;
  logic [          15:0] offset;
  logic [  RegAddrW-1:0] reg_offset;
  logic                  in_regs;
  logic                  table_window;
  logic                  p1_table;
  logic                  read_only;
  logic                  shadow_reg;

  assign window       = paddr_i[ApbAddrW-1:16];
  assign offset       = {paddr_i[15:2], 2'b00};
  assign reg_offset   = offset[RegAddrW-1:0];
  assign in_regs      = (window == '0) && (offset[15:RegAddrW] == '0);
  assign table_window = (window >= 4'd1) && (window <= 4'd10);
  assign p1_table     = (window >= 4'd1) && (window <= 4'd4);

  assign read_only = in_regs && (reg_offset == RegId || reg_offset == RegStatus ||
      reg_offset == RegBankStatus || reg_offset == RegP1Last0 || reg_offset == RegP1Last1 ||
      reg_offset == RegP1Last2 || reg_offset == RegWinTiming || reg_offset == RegWinMetric ||
      reg_offset == RegWinPaths || reg_offset == RegTrackStat || reg_offset == RegMerLast ||
      reg_offset == RegMerPtr ||
      (reg_offset >= RegCntBase && reg_offset < RegCntBase + RegAddrW'(4 * NumCnt)) ||
      (reg_offset >= RegMerHist && reg_offset < RegMerHist + RegAddrW'(4 * MerHistDepth)));

  assign shadow_reg = in_regs && ((reg_offset >= RegBankMode && reg_offset <= RegBankCommit) ||
      (reg_offset >= RegSegBase && reg_offset < RegSegBase + RegAddrW'(8 * SegMax)));

  a_unmapped_window :
  assert property (@(posedge clk_i) !rst_ni || !(done && window > 4'd10) || pslverr);
  a_table_read :
  assert property (@(posedge clk_i) !rst_ni || !(done && table_window && !pwrite_i) || pslverr);
  a_read_only_write :
  assert property (@(posedge clk_i) !rst_ni || !(done && read_only && pwrite_i) || pslverr);
  a_table_strobe :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(done && table_window && pwrite_i && pstrb_i != 4'hF) || pslverr);
  a_table_range :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(done && table_window && {1'b0, paddr_i[TblAddrW+1:2]} >=
                     tbl_words(zb_tbl_e'(window))) || pslverr);
  a_p1_table_in_run :
  assert property (@(posedge clk_i) !rst_ni || !(done && p1_table && pwrite_i && cfg.run) ||
                   pslverr);
  a_shadow_busy :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(done && pwrite_i && shadow_busy_i && (shadow_reg ||
                     (table_window && !p1_table))) || pslverr);

  // mapped read-write and write-only registers never refuse
  a_ctrl_no_error :
  assert property (@(posedge clk_i) !rst_ni || !(done && in_regs && reg_offset == RegCtrl) ||
                   !pslverr);
  a_write_only_read :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(done && in_regs && !pwrite_i &&
                     (reg_offset == RegCntClear || reg_offset == RegBankCommit)) ||
                   (!pslverr && prdata == '0));

endmodule
