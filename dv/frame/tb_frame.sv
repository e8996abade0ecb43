// =============================================================================
// tb_frame.sv : frame controller and register file unit testbench
// =============================================================================

module tb_frame;
  import zb_pkg::*;
  import zb_frame_regs_pkg::*;
  import tb_frame_pkg::*;

  // ===========================================================================
  // Clock, resets and DUT
  // ===========================================================================
  logic clk = 1'b0;
  always #5 clk = !clk;

  logic rst_async_n;
  logic rst_n;
  logic dp_rst_n;
  logic dp_rst_req_n;

  logic irq;

  zb_cfg_t cfg;
  logic tbl_wr_valid;
  zb_tbl_wr_t tbl_wr;
  logic soft_rst;
  logic search_en;
  logic frac_en;
  logic p1_valid;
  zb_p1_res_t p1;
  logic acq_start;
  zb_p1_res_t acq_p1;
  logic timer_stop;
  logic peak_valid;
  logic [SidxW-1:0] peak_end;
  logic anchor_valid;
  logic [SidxW-1:0] anchor_end;
  logic anchor_keep;
  zb_fft_size_e anchor_fft;
  zb_guard_e anchor_guard;
  logic guard_valid;
  zb_guard_res_t guard;
  logic plan_valid;
  logic plan_ready;
  logic plan_ready_bus;
  zb_sym_desc_t plan;
  logic tick_valid;
  zb_tick_t tick;
  logic int_valid;
  logic signed [7:0] int_off;
  logic fft_hold;
  logic fft_drop;
  logic fft_eof;
  logic overflow;
  logic sat;
  logic err_valid;
  zb_err_t err;
  zb_win_stat_t win_stat;
  zb_track_stat_t track_stat;

  // time-domain strobe, one sample every five clocks
  localparam int TdSpacing = 5;
  logic td_valid;
  int   td_phase = 0;

  always @(posedge clk) td_phase <= (td_phase == TdSpacing - 1) ? 0 : td_phase + 1;
  assign td_valid = (td_phase == 0);

  zb_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_async_n),
      .rst_no(rst_n)
  );

  assign dp_rst_req_n = rst_n && !soft_rst;

  zb_rst_sync u_dp_rst_sync (
      .clk_i (clk),
      .rst_ni(dp_rst_req_n),
      .rst_no(dp_rst_n)
  );

  zb_frame_ctrl u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .dp_rst_ni     (dp_rst_n),
      .psel_i        (apb_if.psel),
      .penable_i     (apb_if.penable),
      .pwrite_i      (apb_if.pwrite),
      .paddr_i       (apb_if.paddr),
      .pwdata_i      (apb_if.pwdata),
      .pstrb_i       (apb_if.pstrb),
      .pprot_i       (apb_if.pprot),
      .pready_o      (apb_if.pready),
      .prdata_o      (apb_if.prdata),
      .pslverr_o     (apb_if.pslverr),
      .irq_o         (irq),
      .cfg_o         (cfg),
      .tbl_wr_valid_o(tbl_wr_valid),
      .tbl_wr_o      (tbl_wr),
      .soft_rst_o    (soft_rst),
      .search_en_o   (search_en),
      .frac_en_o     (frac_en),
      .p1_valid_i    (p1_valid),
      .p1_i          (p1),
      .peak_valid_i  (peak_valid),
      .peak_end_i    (peak_end),
      .td_valid_i    (td_valid),
      .acq_start_o   (acq_start),
      .acq_p1_o      (acq_p1),
      .timer_stop_o  (timer_stop),
      .anchor_valid_o(anchor_valid),
      .anchor_end_o  (anchor_end),
      .anchor_keep_o (anchor_keep),
      .anchor_fft_o  (anchor_fft),
      .anchor_guard_o(anchor_guard),
      .guard_valid_i (guard_valid),
      .guard_i       (guard),
      .win_stat_i    (win_stat),
      .plan_valid_o  (plan_valid),
      .plan_ready_i  (plan_ready_bus),
      .plan_o        (plan),
      .tick_valid_i  (tick_valid),
      .tick_i        (tick),
      .int_valid_o   (int_valid),
      .int_off_o     (int_off),
      .track_stat_i  (track_stat),
      .fft_hold_o    (fft_hold),
      .fft_drop_o    (fft_drop),
      .fft_eof_o     (fft_eof),
      .overflow_i    (overflow),
      .sat_i         (sat),
      .err_valid_i   (err_valid),
      .err_i         (err)
  );

  // ===========================================================================
  // Checking and host
  // ===========================================================================
  tb_frame_apb_if apb_if (.clk(clk));
  tb_apb_host host;

  // figures from the interface specification
  localparam int DecodeDeadline = 5000;  // clocks from a peak decision in the window
  localparam int P1TimingErr = 32;  // samples beyond one guard
  localparam int PeakLatency = 336;  // samples from a P1 end to the close of its search

  function automatic void check(input bit cond, input string msg);
    tb_log::check(cond, msg);
  endfunction

  function automatic logic [ApbAddrW-1:0] reg_addr(input string name);
    return ApbAddrW'(tb_header::get(name));
  endfunction

  function automatic logic [ApbAddrW-1:0] tbl_addr(input int id, input int word);
    return ApbAddrW'((id << 16) | (word << 2));
  endfunction


  task automatic rd_status(output logic [31:0] status);
    host.rd(reg_addr("ZB_REG_STATUS"), status);
  endtask

  task automatic expect_state(input int state, input string what);
    logic [31:0] status;
    rd_status(status);
    check(tb_header::field(status, "ZB_STATUS_STATE") == 32'(state), $sformatf(
          "%s: state %0d, expected %0d", what, tb_header::field(status, "ZB_STATUS_STATE"), state));
  endtask

  task automatic expect_cnt(input string name, input int value);
    host.rd_chk(reg_addr({"ZB_REG_CNT_", name}), value, '1, {"counter ", name});
  endtask

  // ===========================================================================
  // Stimulus ports
  // ===========================================================================
  task automatic clocks(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic p1_send(input logic [2:0] s1, input logic [3:0] s2, input bit ok,
                         input logic [31:0] end_idx, input logic signed [7:0] offset = 0);
    @(negedge clk);
    p1_valid    = 1'b1;
    p1.s1       = s1;
    p1.s2       = s2;
    p1.ok       = ok;
    p1.end_idx  = end_idx;
    p1.int_off  = offset;
    p1.frac_off = 16'h0123;
    p1.metric   = 16'hABCD;
    @(negedge clk);
    p1_valid = 1'b0;
    clocks(4);
  endtask

  task automatic peak_send(input logic [31:0] end_idx);
    @(negedge clk);
    peak_valid = 1'b1;
    peak_end   = end_idx;
    @(negedge clk);
    peak_valid = 1'b0;
    clocks(4);
  endtask

  task automatic guard_send(input bit found, input zb_guard_e gi, input logic [31:0] grid,
                            input int first_sym);
    @(negedge clk);
    guard_valid      = 1'b1;
    guard.found      = found;
    guard.guard      = gi;
    guard.grid_start = grid;
    guard.first_sym  = SymW'(first_sym);
    @(negedge clk);
    guard_valid = 1'b0;
    clocks(4);
  endtask

  // ===========================================================================
  // Pulse monitors
  // ===========================================================================
  int n_acq = 0;
  int n_stop = 0;
  int n_drop = 0;
  int n_eof = 0;
  int n_int = 0;
  int n_anchor = 0;
  int n_frac = 0;
  int n_frac_stray = 0;
  logic [31:0] last_anchor_end;
  logic last_anchor_keep;
  zb_fft_size_e last_anchor_fft;
  zb_guard_e last_anchor_guard;
  logic signed [7:0] last_int_off;
  zb_p1_res_t last_acq_p1;
  zb_tbl_wr_t tbl_seen[$];

  always @(posedge clk) begin
    if (acq_start) begin
      n_acq++;
      last_acq_p1 = acq_p1;
    end
    if (timer_stop) n_stop++;
    if (anchor_valid) begin
      n_anchor++;
      last_anchor_end   = anchor_end;
      last_anchor_keep  = anchor_keep;
      last_anchor_fft   = anchor_fft;
      last_anchor_guard = anchor_guard;
    end
    if (fft_drop) n_drop++;
    if (fft_eof) n_eof++;
    if (int_valid) begin
      n_int++;
      last_int_off = int_off;
    end
    if (tbl_wr_valid) tbl_seen.push_back(tbl_wr);
    if (frac_en && p1_valid) n_frac++;
    if (frac_en && !p1_valid) n_frac_stray++;
  end

  // ===========================================================================
  // Window control model and plan checker
  // ===========================================================================
  // Bench copy of the banks, filled from what the bench programs
  typedef struct {
    zb_fft_size_e fft;
    zb_guard_e    gi;
    bit           miso;
    bit           ext;
    zb_dx_e       dx;
    zb_dy_e       dy;
    bit           fc;
    int           l_data;
    int           c_p2;
    int           c_data;
    int           fef_len;
  } bench_bank_t;

  bench_bank_t  b_bank                                                 [2];
  bit           b_committed = 1'b0;
  int           b_committed_idx = 0;
  int           b_shadow = 0;

  // plan model
  zb_sym_desc_t wq                                                     [$];
  bit           ready_enable = 1'b0;
  int           ready_pct = 70;
  int           ready_hold_sym = -1;
  bit           m_on = 1'b0;
  int           m_sym;
  int           m_frame;
  int           m_frame_next = 0;
  int           m_seq = 0;
  bit           m_active;
  bit           m_seed;  // P2 symbols planned since the frame start
  int           m_bank;
  zb_fft_size_e m_fft;
  zb_guard_e    m_gi;
  bit           m_miso;
  int           m_take_after = -1;
  int           m_learned = -1;  // frame length learned without a bank
  longint       m_samp;
  int           plan_count = 0;
  // without a matching bank a descriptor names the shadow bank
  bit           check_shadow = 1'b0;

  function automatic int n_p2_for(zb_fft_size_e size);
    case (size)
      FFT_1K:  return 16;
      FFT_2K:  return 8;
      FFT_4K:  return 4;
      FFT_8K:  return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int slot_samples(zb_sym_desc_t d);
    int n;
    int g;
    if (d.slot == SLOT_P1) return 2048;
    n = 1024 << int'(d.fft_size);
    case (d.guard)
      GI_1_128:  g = n / 128;
      GI_1_32:   g = n / 32;
      GI_1_16:   g = n / 16;
      GI_19_256: g = n * 19 / 256;
      GI_1_8:    g = n / 8;
      GI_19_128: g = n * 19 / 128;
      default:   g = n / 4;
    endcase
    return n + g;
  endfunction

  function automatic int guard_samples(zb_fft_size_e size, zb_guard_e gi);
    zb_sym_desc_t d;
    d = '0;
    d.slot = SLOT_DATA;
    d.fft_size = size;
    d.guard = gi;
    return slot_samples(d) - (1024 << int'(size));
  endfunction

  // P2 data cells with normal carriers, counted carrier by carrier
  function automatic int p2_cells_default(zb_fft_size_e size);
    int k_total;
    int count;
    case (size)
      FFT_1K:  k_total = 853;
      FFT_2K:  k_total = 1705;
      FFT_4K:  k_total = 3409;
      FFT_8K:  k_total = 6817;
      FFT_16K: k_total = 13633;
      default: k_total = 27265;
    endcase
    count = 0;
    for (int k = 0; k < k_total; k++) begin
      if (k % 3 != 0 && k != k_total - 1) count++;
    end
    return count;
  endfunction

  // frame cell index of the first data cell of symbol m_sym
  function automatic int model_cell_base();
    int n_p2;
    int base;
    n_p2 = n_p2_for(m_fft);
    base = 0;
    for (int s = 0; s < m_sym; s++) begin
      if (s < n_p2) base += m_active ? b_bank[m_bank].c_p2 : p2_cells_default(m_fft);
      else if (m_active) base += b_bank[m_bank].c_data;
    end
    return base;
  endfunction

  function automatic bit bank_matches(int idx);
    return b_committed && b_bank[idx].fft == m_fft && b_bank[idx].gi == m_gi &&
        b_bank[idx].miso == m_miso;
  endfunction

  function automatic int frame_len(int idx);
    return n_p2_for(m_fft) + b_bank[idx].l_data + int'(b_bank[idx].fc);
  endfunction

  // a mid-frame commit needs a P2 symbol ahead, a P2 seed for a SISO bank
  // without extended carriers, or Dy - 1 symbols after its first
  function automatic bit commit_in_frame(int idx);
    int dy;
    if (m_sym < n_p2_for(m_fft)) return 1'b1;
    if (m_seed && !b_bank[idx].miso && !b_bank[idx].ext && m_sym < frame_len(idx)) return 1'b1;
    if (b_bank[idx].dy == DY_16) return 1'b0;
    dy = (b_bank[idx].dy == DY_2) ? 2 : 4;
    return m_sym + dy <= frame_len(idx);
  endfunction

  task automatic model_start(input int first_sym);
    m_on = 1'b1;
    m_sym = first_sym;
    m_seed = 1'b0;
    m_frame = m_frame_next;
    m_frame_next++;
    m_active = bank_matches(b_committed_idx);
    m_bank   = b_committed_idx;
  endtask

  function automatic zb_sym_desc_t model_expect(output bit is_p1);
    zb_sym_desc_t e;
    int n_p2;
    e = '0;
    is_p1 = 1'b0;
    n_p2 = n_p2_for(m_fft);
    e.sym_idx = SymW'(m_sym);
    e.frame_idx = FrmW'(m_frame);
    e.fft_size = m_fft;
    e.guard = m_gi;
    e.miso = m_miso;
    e.bank = m_bank[0];
    e.bank_valid = m_active;
    e.seq = SeqW'(m_seq);
    e.cell_base = CellW'(model_cell_base());
    if (m_active) begin
      e.dx  = b_bank[m_bank].dx;
      e.dy  = b_bank[m_bank].dy;
      e.ext = b_bank[m_bank].ext;
    end
    if (m_sym < n_p2) begin
      e.slot = SLOT_P2;
      e.deliver = 1'b1;
    end else if (!m_active && !(m_learned > 0 && m_sym >= m_learned)) begin
      e.slot = SLOT_DATA;
    end else if (!m_active) begin
      e.slot = SLOT_P1;
      is_p1  = 1'b1;
    end else if (m_sym < n_p2 + b_bank[m_bank].l_data) begin
      e.slot = SLOT_DATA;
      e.deliver = 1'b1;
    end else if (b_bank[m_bank].fc && m_sym == n_p2 + b_bank[m_bank].l_data) begin
      e.slot = SLOT_FC;
      e.deliver = 1'b1;
    end else begin
      e.slot = SLOT_P1;
      is_p1  = 1'b1;
    end
    e.last = m_active && (m_sym + 1 == frame_len(m_bank));
    return e;
  endfunction

  task automatic model_accept(input zb_sym_desc_t d);
    zb_sym_desc_t e;
    bit is_p1;
    e = model_expect(is_p1);
    plan_count++;
    if (d.bank_valid != e.bank_valid || d.slot != e.slot || d.sym_idx != e.sym_idx ||
        d.frame_idx != e.frame_idx || d.fft_size != e.fft_size || d.guard != e.guard ||
        d.miso != e.miso || d.last != e.last || d.deliver != e.deliver || d.seq != e.seq ||
        d.cell_base != e.cell_base || (e.bank_valid && (d.bank != e.bank || d.dx != e.dx ||
        d.dy != e.dy || d.ext != e.ext)) ||
        (check_shadow && !e.bank_valid && d.bank != 1'(b_shadow))) begin
      tb_log::errors++;
      $display(
          "%t FAIL [%s] plan %0d: got slot %0d sym %0d frame %0d fft %0d gi %0d last %0d bank %0d/%0d deliver %0d seq %0d cells %0d",
          $time, tb_log::section, plan_count, d.slot, d.sym_idx, d.frame_idx, d.fft_size, d.guard,
          d.last, d.bank, d.bank_valid, d.deliver, d.seq, d.cell_base);
      $display(
          "%t      expected slot %0d sym %0d frame %0d fft %0d gi %0d last %0d bank %0d/%0d deliver %0d seq %0d cells %0d",
          $time, e.slot, e.sym_idx, e.frame_idx, e.fft_size, e.guard, e.last, e.bank, e.bank_valid,
          e.deliver, e.seq, e.cell_base);
    end
    if (e.deliver) m_seq++;
    if (e.slot == SLOT_P2) m_seed = 1'b1;
    if (is_p1) begin
      m_seed  = 1'b0;
      m_sym   = 0;
      m_frame = m_frame_next;
      m_frame_next++;
      m_active = bank_matches(b_committed_idx);
      m_bank   = b_committed_idx;
    end else if (m_sym < 4095) begin
      m_sym++;
    end
    if (m_take_after > 0) begin
      m_take_after--;
      if (m_take_after == 0) begin
        m_take_after = -1;
        if (!m_active && bank_matches(b_committed_idx) && commit_in_frame(b_committed_idx)) begin
          m_active = 1'b1;
          m_bank   = b_committed_idx;
        end
      end
    end
  endtask

  always @(negedge clk) begin
    plan_ready <= ready_enable && (wq.size() < 2) && ($urandom_range(0, 99) < ready_pct) &&
        !(m_on && m_sym == ready_hold_sym);
  end

  // like window control, no descriptor is taken in the cycle of a flush
  assign plan_ready_bus = plan_ready && !acq_start && !timer_stop;

  always @(posedge clk) begin
    if (acq_start || timer_stop) begin
      wq.delete();
    end else if (plan_valid && plan_ready_bus) begin
      wq.push_back(plan);
      if (m_on) model_accept(plan);
      else if (plan.deliver) m_seq++;
    end
  end

  // one slot boundary of the window timer
  task automatic tick_one(output zb_sym_desc_t d, output logic [31:0] start);
    int n;
    n = 0;
    while (wq.size() == 0 && n < 400) begin
      @(posedge clk);
      n++;
    end
    check(wq.size() != 0, "no descriptor for the next slot");
    if (wq.size() == 0) begin
      d = '0;
      start = '0;
      return;
    end
    d = wq.pop_front();
    start = 32'(m_samp);
    @(negedge clk);
    tick_valid = 1'b1;
    tick.start = start;
    tick.desc  = d;
    @(negedge clk);
    tick_valid = 1'b0;
    m_samp += longint'(slot_samples(d));
    clocks(3);
  endtask

  task automatic ticks_until_p1(output logic [31:0] p1_start, input int limit = 200);
    zb_sym_desc_t d;
    logic [31:0] start;
    p1_start = '0;
    for (int i = 0; i < limit; i++) begin
      tick_one(d, start);
      if (d.slot == SLOT_P1) begin
        p1_start = start;
        return;
      end
    end
    check(1'b0, "no P1 slot reached");
  endtask

  task automatic ticks(input int n);
    zb_sym_desc_t d;
    logic [31:0] start;
    repeat (n) tick_one(d, start);
  endtask

  // Called right after the tick of the first slot after a P1 slot with no
  // peak in the window. The hold must last until the search closes, G + 32
  // samples and the peak latency after the predicted end, and end there.
  task automatic wait_deadline(input bit check_hold);
    logic [31:0] miss_before;
    logic [31:0] miss_after;
    int close_clocks;
    close_clocks = (guard_samples(m_fft, m_gi) + P1TimingErr + PeakLatency) * TdSpacing;
    host.rd(reg_addr("ZB_REG_CNT_P1_MISS"), miss_before);
    if (check_hold) check(fft_hold, "FFT not held while the P1 is awaited");
    clocks(close_clocks - 60);
    if (check_hold) check(fft_hold, "FFT hold released before the search closed");
    host.rd_chk(reg_addr("ZB_REG_CNT_P1_MISS"), miss_before, '1,
                "P1 missing before the search closed");
    clocks(80);
    check(!fft_hold, "FFT still held after the search closed");
    host.rd(reg_addr("ZB_REG_CNT_P1_MISS"), miss_after);
    check(miss_after == miss_before + 1, "no missing P1 at the close of the search");
  endtask

  // ===========================================================================
  // Protocol assertions
  // ===========================================================================
  plan_hold_a :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
    plan_valid && !plan_ready_bus && !acq_start && !timer_stop |=> plan_valid && $stable(
      plan
  ))
  else $error("plan descriptor withdrawn or changed");

  pready_reset_a :
  assert property (@(posedge clk) !rst_n |-> !apb_if.pready)
  else $error("PREADY high in reset");

  apb_rdata_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_if.psel && apb_if.penable && apb_if.pready && !apb_if.pwrite |->
      !$isunknown(
      apb_if.prdata
  ) && !$isunknown(
      apb_if.pslverr
  ))
  else $error("read data unknown");

  tbl_strobe_a :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_valid |=> !tbl_wr_valid)
  else $error("table strobe longer than one cycle");

  // ===========================================================================
  // MER reference
  // ===========================================================================
  function automatic longint log_fixed(input longint unsigned x);
    int  p;
    int  index;
    real frac;
    p = 0;
    for (int i = 0; i < 32; i++) begin
      if (x[i]) p = i;
    end
    index = int'(((x << (31 - p)) >> 24) & 64'h7F);
    frac  = 4096.0 * $ln(1.0 + real'(index) / 128.0) / $ln(2.0);
    return longint'(4096 * p) + longint'($floor(frac + 0.5));
  endfunction

  function automatic int mer_reference(input longint unsigned s, input longint unsigned e);
    longint d;
    longint value;
    if (s == 0) return 0;
    if (e == 0) return 65535;
    d = log_fixed(s) - log_fixed(e);
    if (d <= 0) return 0;
    value = (197283 * d + (64'd1 << 19)) >>> 20;
    return (value > 65535) ? 65535 : int'(value);
  endfunction

  // ===========================================================================
  // Bank programming
  // ===========================================================================
  typedef struct {
    int fft;
    int gi;
    bit miso;
    bit ext;
    int dx;
    int dy;
    bit fc;
    int n_seg;
    int l_data;
    int n_p2;
    int c_p2;
    int c_data;
    int c_fc;
    int fef_len;
    int seg_start[16];
    int seg_cons[16];
  } bank_prog_t;

  function automatic bank_prog_t good_bank(input zb_fft_size_e size, input zb_guard_e gi,
                                           input int l_data, input bit fc);
    bank_prog_t b;
    b.fft = int'(size);
    b.gi = int'(gi);
    b.miso = 1'b0;
    b.ext = 1'b0;
    b.dx = int'(DX_12);
    b.dy = int'(DY_4);
    b.fc = fc;
    b.n_seg = 3;
    b.l_data = l_data;
    b.n_p2 = n_p2_for(size);
    b.c_p2 = 1000;
    b.c_data = 3000;
    b.c_fc = fc ? 2500 : 0;
    // below the timed-FEF minimum, so a FEF P1 opens an untimed interval
    b.fef_len = 'h0ABC;
    for (int i = 0; i < 16; i++) begin
      b.seg_start[i] = 0;
      b.seg_cons[i]  = 0;
    end
    b.seg_start[1] = 1840;
    b.seg_start[2] = 5000;
    b.seg_cons[1]  = 2;
    b.seg_cons[2]  = 4;
    return b;
  endfunction

  task automatic program_bank(input bank_prog_t b);
    logic [31:0] mode;
    mode = (b.fft << tb_header::get("ZB_MODE_FFT_SHIFT")) |
        (b.gi << tb_header::get("ZB_MODE_GUARD_SHIFT")) |
        (b.miso ? tb_header::get("ZB_MODE_MISO") : 0) |
        (b.ext ? tb_header::get("ZB_MODE_EXT") : 0) | (b.dx << tb_header::get("ZB_MODE_DX_SHIFT")) |
        (b.dy << tb_header::get("ZB_MODE_DY_SHIFT")) | (b.fc ? tb_header::get("ZB_MODE_FC") : 0) |
        (b.n_seg << tb_header::get("ZB_MODE_NSEG_SHIFT"));
    host.wr(reg_addr("ZB_REG_BANK_MODE"), mode);
    host.wr(reg_addr("ZB_REG_BANK_LEN"), (b.l_data << tb_header::get("ZB_LEN_LDATA_SHIFT"
            )) | (b.n_p2 << tb_header::get("ZB_LEN_NP2_SHIFT")));
    host.wr(reg_addr("ZB_REG_BANK_CELLS0"), (b.c_p2 << tb_header::get("ZB_CELLS0_P2_SHIFT"
            )) | (b.c_data << tb_header::get("ZB_CELLS0_DATA_SHIFT")));
    host.wr(reg_addr("ZB_REG_BANK_CELLS1"), b.c_fc << tb_header::get("ZB_CELLS1_FC_SHIFT"));
    host.wr(reg_addr("ZB_REG_BANK_FEF_LEN"), b.fef_len);
    host.wr(reg_addr("ZB_REG_BANK_FEF_INT"), 3);
    host.wr(reg_addr("ZB_REG_BANK_BOOST0"), 32'h5000_6000);
    host.wr(reg_addr("ZB_REG_BANK_BOOST1"), 32'h8000_7000);
    for (int i = 0; i < b.n_seg + 1 && i < 16; i++) begin
      host.wr(reg_addr("ZB_REG_SEG_START0") + ApbAddrW'(i * tb_header::get("ZB_SEG_STRIDE")),
              b.seg_start[i]);
      host.wr(reg_addr("ZB_REG_SEG_FORM0") + ApbAddrW'(i * tb_header::get("ZB_SEG_STRIDE")),
              (b.seg_cons[i] << tb_header::get("ZB_SEG_CONS_SHIFT")) | (100 << tb_header::get(
              "ZB_SEG_FEC_SHIFT")));
    end
  endtask

  // commit and check the outcome against the reason the bench expects
  task automatic commit_expect(input bank_prog_t b, input int reason);
    logic [31:0] status;
    logic [31:0] bank_status;
    int prior;
    prior = b_committed_idx;
    program_bank(b);
    host.wr(reg_addr("ZB_REG_BANK_COMMIT"), tb_header::get("ZB_BANK_COMMIT_GO"));
    host.rd(reg_addr("ZB_REG_BANK_STATUS"), bank_status);
    check(tb_header::field(bank_status, "ZB_BANK_REASON") == 32'(reason), $sformatf(
          "commit reason %0d, expected %0d", tb_header::field(bank_status, "ZB_BANK_REASON"), reason
          ));
    check(((bank_status & tb_header::get("ZB_BANK_REJECTED")) != 0) == (reason != 0),
          "commit rejected flag");
    if (reason == 0) begin
      b_bank[b_shadow].fft = zb_fft_size_e'(b.fft);
      b_bank[b_shadow].gi = zb_guard_e'(b.gi);
      b_bank[b_shadow].miso = b.miso;
      b_bank[b_shadow].ext = b.ext;
      b_bank[b_shadow].dx = zb_dx_e'(b.dx);
      b_bank[b_shadow].dy = zb_dy_e'(b.dy);
      b_bank[b_shadow].fc = b.fc;
      b_bank[b_shadow].l_data = b.l_data;
      b_bank[b_shadow].c_p2 = b.c_p2;
      b_bank[b_shadow].c_data = b.c_data;
      b_bank[b_shadow].fef_len = b.fef_len;
      b_committed = 1'b1;
      b_committed_idx = b_shadow;
      b_shadow = 1 - b_shadow;
      check((bank_status & tb_header::get("ZB_BANK_COMMITTED_IDX")) != 0 == (b_committed_idx == 1),
            "committed index");
      check(
          cfg.bank[b_committed_idx].l_data == SymW'(b.l_data) &&
            cfg.bank[b_committed_idx].fft_size == zb_fft_size_e'(b.fft) &&
            cfg.bank[b_committed_idx].c_data == 16'(b.c_data) &&
            cfg.bank[b_committed_idx].seg[1].start == CellW'(b.seg_start[1]) &&
            cfg.bank[b_committed_idx].seg[2].cons == zb_const_e'(b.seg_cons[2]) &&
            cfg.bank[b_committed_idx].boost_cp == 16'h5000 &&
            cfg.bank[b_committed_idx].ti_weight == 16'h8000 &&
            cfg.bank[b_committed_idx].fef_len == 24'(b.fef_len),
          "committed bank fields on cfg_o");
    end else begin
      check(b_committed_idx == prior, "reject kept the committed bank");
    end
    rd_status(status);
    check(((status & tb_header::get("ZB_STATUS_SHADOW_BANK")) != 0) == (b_shadow == 1),
          "shadow bank index");
  endtask


  // ===========================================================================
  // Register map against the header
  // ===========================================================================
  // Every register offset of the header is visited through APB: its reset
  // value, its access type from the interface specification and, for RW
  // registers, the bits that hold a written 1.
  bit map_seen[string];

  task automatic map_reg(input string name, input string kind, input logic [31:0] reset_value,
                         input logic [31:0] writable = '0);
    logic [ApbAddrW-1:0] addr;
    addr = reg_addr(name);
    map_seen[name] = 1'b1;
    host.rd_chk(addr, reset_value, '1, {name, " reset value"});
    case (kind)
      "RO": begin
        host.wr_err(addr, ~reset_value);
        host.rd_chk(addr, reset_value, '1, {name, " after a write to RO"});
      end
      "RO-APB_ERR": begin
        // the refused write is itself counted
        host.wr_err(addr, ~reset_value);
        host.rd_chk(addr, reset_value + 1, '1, {name, " after a write to RO"});
      end
      "RW": begin
        host.wr(addr, '1);
        host.rd_chk(addr, writable, '1, {name, " written with ones"});
        host.wr(addr, '0);
        host.rd_chk(addr, '0, '1, {name, " written with zeros"});
        host.wr(addr, reset_value);
        host.rd_chk(addr, reset_value, '1, {name, " restored"});
      end
      default: ;
    endcase
  endtask

  function automatic logic [31:0] hmask(input string names[$]);
    logic [31:0] mask;
    mask = '0;
    foreach (names[i]) mask |= tb_header::get(names[i]);
    return mask;
  endfunction

  task automatic test_header_map();
    tb_log::section = "register map";
    map_seen.delete();
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), '1);
    map_reg("ZB_REG_CNT_APB_ERR", "RO-APB_ERR", '0);
    map_reg("ZB_REG_ID", "RO", BuildLarge ? tb_header::get("ZB_ID_RESET_LARGE") : tb_header::get(
            "ZB_ID_RESET_SMALL"));
    map_reg("ZB_REG_CTRL", "RW-side-effects", tb_header::get("ZB_CTRL_RESET"));
    map_reg("ZB_REG_STATUS", "RO", '0);
    map_reg("ZB_REG_IRQ_STATUS", "W1C", tb_header::get("ZB_IRQ_APB_ERR"));
    map_reg("ZB_REG_IRQ_MASK", "RW", tb_header::get("ZB_IRQ_MASK_RESET"), tb_header::get(
            "ZB_IRQ_ALL"));
    map_reg("ZB_REG_CNT_CLEAR", "WO", '0);
    map_reg("ZB_REG_BANK_STATUS", "RO", '0);
    map_reg("ZB_REG_P1_THRESH", "RW", tb_header::get("ZB_P1_THRESH_RESET"), hmask(
            '{"ZB_P1_THRESH_P1_MASK", "ZB_P1_THRESH_S_MASK"}));
    // a range above the limit is stored as the limit
    map_reg("ZB_REG_P1_RANGE", "RW", tb_header::get("ZB_P1_RANGE_RESET"), tb_header::get(
            "ZB_P1_RANGE_MAX"));
    map_reg("ZB_REG_P1_LAST0", "RO", '0);
    map_reg("ZB_REG_P1_LAST1", "RO", '0);
    map_reg("ZB_REG_P1_LAST2", "RO", '0);
    map_reg("ZB_REG_RATIO", "RW", tb_header::get("ZB_RATIO_RESET"), '1);
    map_reg("ZB_REG_NCO_FREQ", "RW", tb_header::get("ZB_NCO_FREQ_RESET"), '1);
    map_reg("ZB_REG_NOISE_VAR", "RW", tb_header::get("ZB_NOISE_VAR_RESET"), '1);
    map_reg("ZB_REG_L1PRE", "RW", tb_header::get("ZB_L1PRE_RESET"), tb_header::get("ZB_L1PRE_MASK"
            ));
    map_reg("ZB_REG_ACQ", "RW", tb_header::get("ZB_ACQ_RESET"), hmask(
            '{"ZB_ACQ_GUARD_SYMS_MASK", "ZB_ACQ_MISS_MAX_MASK"}));
    map_reg("ZB_REG_WIN_ADVANCE", "RW", tb_header::get("ZB_WIN_ADVANCE_RESET"), tb_header::get(
            "ZB_WIN_ADVANCE_MASK"));
    map_reg("ZB_REG_DP_CFG", "RW", tb_header::get("ZB_DP_CFG_RESET"), hmask(
            '{"ZB_DP_CFG_INTERVAL_MASK", "ZB_DP_CFG_THRESH_MASK"}));
    map_reg("ZB_REG_LOSS_CFG", "RW", tb_header::get("ZB_LOSS_CFG_RESET"), hmask(
            '{"ZB_LOSS_CFG_SYMS_MASK", "ZB_LOSS_CFG_THRESH_MASK"}));
    map_reg("ZB_REG_WIN_TIMING", "RO", '0);
    map_reg("ZB_REG_WIN_METRIC", "RO", '0);
    map_reg("ZB_REG_WIN_PATHS", "RO", '0);
    map_reg("ZB_REG_TRACK_STAT", "RO", '0);
    map_reg("ZB_REG_CNT_OVERFLOW", "RO", '0);
    map_reg("ZB_REG_CNT_P1_LOW", "RO", '0);
    map_reg("ZB_REG_CNT_P1_MISS", "RO", '0);
    map_reg("ZB_REG_CNT_GUARD_FAIL", "RO", '0);
    map_reg("ZB_REG_CNT_UNSUPPORTED", "RO", '0);
    map_reg("ZB_REG_CNT_SAT", "RO", '0);
    map_reg("ZB_REG_CNT_COMMIT_REJECT", "RO", '0);
    map_reg("ZB_REG_CNT_PARAM_NEEDED", "RO", '0);
    map_reg("ZB_REG_CNT_FRAMES", "RO", '0);
    map_reg("ZB_REG_CNT_LOSS", "RO", '0);
    map_reg("ZB_REG_CNT_INT_SLIP", "RO", '0);
    map_reg("ZB_REG_CNT_FEF", "RO", '0);
    map_reg("ZB_REG_CNT_PROFILES", "RO", '0);
    map_reg("ZB_REG_CNT_PROFILE_ABORT", "RO", '0);
    map_reg("ZB_REG_MER_LAST", "RO", '0);
    map_reg("ZB_REG_MER_PTR", "RO", '0);
    map_reg("ZB_REG_MER_HIST0", "RO", '0);
    map_reg("ZB_REG_BANK_MODE", "RW", '0, hmask(
            '{
                "ZB_MODE_FFT_MASK",
                "ZB_MODE_GUARD_MASK",
                "ZB_MODE_MISO",
                "ZB_MODE_EXT",
                "ZB_MODE_DX_MASK",
                "ZB_MODE_DY_MASK",
                "ZB_MODE_FC",
                "ZB_MODE_NSEG_MASK"
            }
            ));
    map_reg("ZB_REG_BANK_LEN", "RW", '0, hmask('{"ZB_LEN_LDATA_MASK", "ZB_LEN_NP2_MASK"}));
    map_reg("ZB_REG_BANK_CELLS0", "RW", '0, hmask('{"ZB_CELLS0_P2_MASK", "ZB_CELLS0_DATA_MASK"}));
    map_reg("ZB_REG_BANK_CELLS1", "RW", '0, tb_header::get("ZB_CELLS1_FC_MASK"));
    map_reg("ZB_REG_BANK_FEF_LEN", "RW", '0, tb_header::get("ZB_FEF_LEN_MASK"));
    map_reg("ZB_REG_BANK_FEF_INT", "RW", '0, tb_header::get("ZB_FEF_INT_MASK"));
    map_reg("ZB_REG_BANK_BOOST0", "RW", '0, hmask('{"ZB_BOOST0_SP_MASK", "ZB_BOOST0_CP_MASK"}));
    map_reg("ZB_REG_BANK_BOOST1", "RW", '0, hmask('{"ZB_BOOST1_P2_MASK", "ZB_BOOST1_TI_MASK"}));
    map_reg("ZB_REG_BANK_COMMIT", "WO", '0);
    map_reg("ZB_REG_SEG_START0", "RW", '0, tb_header::get("ZB_SEG_START_MASK"));
    map_reg("ZB_REG_SEG_FORM0", "RW", '0, hmask(
            '{"ZB_SEG_CONS_MASK", "ZB_SEG_ROTATED", "ZB_SEG_FEC_MASK"}));

    // every register offset of the header was visited
    foreach (tb_header::value[key]) begin
      if (key.len() > 7 && key.substr(0, 6) == "ZB_REG_" && !map_seen.exists(key)) begin
        check(1'b0, {key, " of the header is not in the register map check"});
      end
    end

    // the last entries of each array and the words between the register groups
    host.rd_chk(reg_addr("ZB_REG_MER_HIST0") + ApbAddrW'(4 * (tb_header::get("ZB_MER_HIST_DEPTH"
                ) - 1)), 0);
    host.wr_err(reg_addr("ZB_REG_MER_HIST0") + ApbAddrW'(4 * (tb_header::get("ZB_MER_HIST_DEPTH"
                ) - 1)), 1);
    host.rd_err(reg_addr("ZB_REG_MER_HIST0") + ApbAddrW'(4 * tb_header::get("ZB_MER_HIST_DEPTH")));
    host.rd_err(reg_addr("ZB_REG_CNT_PROFILE_ABORT") + 4);
    host.rd_err(reg_addr("ZB_REG_TRACK_STAT") + 4);
    host.rd_err(reg_addr("ZB_REG_BANK_COMMIT") + 4);
    host.rd_chk(reg_addr("ZB_REG_SEG_FORM0") + ApbAddrW'(tb_header::get("ZB_SEG_STRIDE"
                ) * (tb_header::get("ZB_SEG_MAX") - 1)), 0);
    host.rd_err(reg_addr("ZB_REG_SEG_START0") + ApbAddrW'(tb_header::get("ZB_SEG_STRIDE"
                ) * tb_header::get("ZB_SEG_MAX")));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_header();
    tb_log::section = "header";
    tb_header::load(header_path);
    tb_header::check_all();
    $display("header: %0d defines compared", tb_header::value.size());
  endtask

  task automatic test_first_access();
    logic [31:0] data;
    bit slverr;
    int waits;
    tb_log::section = "first access";
    // a read whose setup phase starts in reset waits for the release
    rst_async_n = 1'b0;
    clocks(3);
    fork
      host.xfer(1'b0, reg_addr("ZB_REG_ID"), '0, 4'h0, data, slverr, waits);
      begin
        clocks(4);
        @(negedge clk);
        rst_async_n = 1'b1;
      end
    join
    check(!slverr, "first read after reset got PSLVERR");
    check(data == (BuildLarge ? tb_header::get("ZB_ID_RESET_LARGE") : tb_header::get(
          "ZB_ID_RESET_SMALL")), $sformatf("first read after reset returned 0x%08x", data));
    check(waits >= 3, $sformatf("first read waited only %0d cycles", waits));

    // a write in the first cycle after reset lands
    rst_async_n = 1'b0;
    clocks(3);
    fork
      host.xfer(1'b1, reg_addr("ZB_REG_NOISE_VAR"), 32'h0BAD_F00D, 4'hF, data, slverr, waits);
      begin
        @(negedge clk);
        rst_async_n = 1'b1;
      end
    join
    check(!slverr && waits > 0, "first write after reset");
    host.rd_chk(reg_addr("ZB_REG_NOISE_VAR"), 32'h0BAD_F00D, '1,
                "write in first cycle after reset");
    check(cfg.noise_var == 32'h0BAD_F00D, "noise variance on cfg_o");
    host.wr(reg_addr("ZB_REG_NOISE_VAR"), tb_header::get("ZB_NOISE_VAR_RESET"));
  endtask

  task automatic test_reset_values();
    tb_log::section = "reset values";
    host.rd_chk(reg_addr("ZB_REG_ID"), BuildLarge ? tb_header::get("ZB_ID_RESET_LARGE"
                ) : tb_header::get("ZB_ID_RESET_SMALL"));
    host.rd_chk(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RESET"));
    host.rd_chk(reg_addr("ZB_REG_STATUS"), 0);
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), 0);
    host.rd_chk(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_MASK_RESET"));
    host.rd_chk(reg_addr("ZB_REG_CNT_CLEAR"), 0);
    host.rd_chk(reg_addr("ZB_REG_BANK_STATUS"), 0);
    host.rd_chk(reg_addr("ZB_REG_P1_THRESH"), tb_header::get("ZB_P1_THRESH_RESET"));
    host.rd_chk(reg_addr("ZB_REG_P1_RANGE"), tb_header::get("ZB_P1_RANGE_RESET"));
    host.rd_chk(reg_addr("ZB_REG_P1_LAST0"), 0);
    host.rd_chk(reg_addr("ZB_REG_P1_LAST1"), 0);
    host.rd_chk(reg_addr("ZB_REG_P1_LAST2"), 0);
    host.rd_chk(reg_addr("ZB_REG_RATIO"), tb_header::get("ZB_RATIO_RESET"));
    host.rd_chk(reg_addr("ZB_REG_NCO_FREQ"), tb_header::get("ZB_NCO_FREQ_RESET"));
    host.rd_chk(reg_addr("ZB_REG_NOISE_VAR"), tb_header::get("ZB_NOISE_VAR_RESET"));
    host.rd_chk(reg_addr("ZB_REG_L1PRE"), tb_header::get("ZB_L1PRE_RESET"));
    host.rd_chk(reg_addr("ZB_REG_ACQ"), tb_header::get("ZB_ACQ_RESET"));
    host.rd_chk(reg_addr("ZB_REG_WIN_ADVANCE"), tb_header::get("ZB_WIN_ADVANCE_RESET"));
    host.rd_chk(reg_addr("ZB_REG_MER_LAST"), 0);
    host.rd_chk(reg_addr("ZB_REG_MER_PTR"), 0);
    host.rd_chk(reg_addr("ZB_REG_BANK_COMMIT"), 0);
    for (int i = 0; i < 10; i++) host.rd_chk(reg_addr("ZB_REG_CNT_OVERFLOW") + ApbAddrW'(4 * i), 0);
    for (int i = 0; i < 16; i++) host.rd_chk(reg_addr("ZB_REG_MER_HIST0") + ApbAddrW'(4 * i), 0);
    for (int i = 0; i < 8; i++) host.rd_chk(reg_addr("ZB_REG_BANK_MODE") + ApbAddrW'(4 * i), 0);
    for (int i = 0; i < 32; i++) host.rd_chk(reg_addr("ZB_REG_SEG_START0") + ApbAddrW'(4 * i), 0);
    check(cfg.ratio == tb_header::get("ZB_RATIO_RESET"
          ) && cfg.l1pre_cells == 16'd1840 && cfg.guard_syms == 8'd4 && cfg.p1_miss_max == 4'd3 &&
              cfg.p1_range == 6'd8 && cfg.p1_threshold == 16'h7333 && cfg.s_threshold == 16'h8000 &&
              cfg.win_advance == 8'd255 && !cfg.run,
          "cfg_o reset values");
    check(!search_en && !plan_valid && !irq && !soft_rst, "outputs after reset");
  endtask

  task automatic test_rw();
    tb_log::section = "read and write";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_HOLD_LOOPS") | tb_header::get(
            "ZB_CTRL_CELL_FORM") | 32'hFFFF_FFC0);
    host.rd_chk(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_HOLD_LOOPS") | tb_header::get(
                "ZB_CTRL_CELL_FORM"));
    check(cfg.hold_loops && cfg.cell_form && !cfg.hold_noise && !cfg.hold_window && !cfg.run,
          "CTRL fields on cfg_o");
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_HOLD_NOISE") | tb_header::get(
            "ZB_CTRL_HOLD_WINDOW"));
    check(cfg.hold_noise && cfg.hold_window && !cfg.hold_loops, "CTRL holds");
    host.wr(reg_addr("ZB_REG_CTRL"), 0);

    host.wr(reg_addr("ZB_REG_RATIO"), 32'h2000_0000);
    host.wr(reg_addr("ZB_REG_RATIO"), 32'h00AB_0000, 4'b0100);
    host.rd_chk(reg_addr("ZB_REG_RATIO"), 32'h20AB_0000, '1, "byte strobe");
    check(cfg.ratio == 32'h20AB_0000, "ratio on cfg_o");
    host.wr(reg_addr("ZB_REG_NCO_FREQ"), 32'hFFF0_0001);
    check(cfg.nco_freq == 32'hFFF0_0001, "NCO word on cfg_o");
    host.wr(reg_addr("ZB_REG_P1_THRESH"), 32'h1234_5678);
    check(cfg.p1_threshold == 16'h5678 && cfg.s_threshold == 16'h1234, "thresholds on cfg_o");
    host.rd_chk(reg_addr("ZB_REG_P1_THRESH"), 32'h1234_5678);
    host.wr(reg_addr("ZB_REG_P1_RANGE"), 40);
    host.rd_chk(reg_addr("ZB_REG_P1_RANGE"), 32, '1, "range clamp");
    host.wr(reg_addr("ZB_REG_P1_RANGE"), 17);
    check(cfg.p1_range == 6'd17, "range on cfg_o");
    host.wr(reg_addr("ZB_REG_L1PRE"), 32'hFFFF_1234);
    host.rd_chk(reg_addr("ZB_REG_L1PRE"), 32'h1234);
    host.wr(reg_addr("ZB_REG_ACQ"), 32'hFFFF_F50A);
    host.rd_chk(reg_addr("ZB_REG_ACQ"), 32'h50A);
    check(cfg.guard_syms == 8'h0A && cfg.p1_miss_max == 4'h5, "ACQ on cfg_o");
    host.wr(reg_addr("ZB_REG_WIN_ADVANCE"), 32'hFFFF_FF21);
    host.rd_chk(reg_addr("ZB_REG_WIN_ADVANCE"), 32'h21, '1, "window advance");
    check(cfg.win_advance == 8'h21, "window advance on cfg_o");
    host.wr(reg_addr("ZB_REG_WIN_ADVANCE"), tb_header::get("ZB_WIN_ADVANCE_RESET"));
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), 32'hFFFF_FFFF);
    host.rd_chk(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_ALL"));
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), 0);
    host.wr(reg_addr("ZB_REG_RATIO"), tb_header::get("ZB_RATIO_RESET"));
    host.wr(reg_addr("ZB_REG_P1_THRESH"), tb_header::get("ZB_P1_THRESH_RESET"));
  endtask

  task automatic test_errors();
    int prior;
    logic [31:0] id;
    tb_log::section = "PSLVERR";
    prior = host.errors_expected;
    host.rd(reg_addr("ZB_REG_ID"), id);
    host.rd_err(20'h00034);
    host.wr_err(20'h00070, 1);
    host.rd_err(20'h01004);
    host.wr_err(20'h0F000, 1);
    host.rd_err(20'hB0000);
    host.wr_err(20'hF0010, 1);
    host.rd_err(tbl_addr(5, 0));
    host.rd_err(tbl_addr(1, 0));
    host.wr_err(reg_addr("ZB_REG_ID"), 0);
    host.wr_err(reg_addr("ZB_REG_STATUS"), 32'hFFFF_FFFF);
    host.wr_err(reg_addr("ZB_REG_BANK_STATUS"), 1);
    host.wr_err(reg_addr("ZB_REG_P1_LAST0"), 1);
    host.wr_err(reg_addr("ZB_REG_P1_LAST1"), 1);
    host.wr_err(reg_addr("ZB_REG_P1_LAST2"), 1);
    host.wr_err(reg_addr("ZB_REG_CNT_FRAMES"), 1);
    host.wr_err(reg_addr("ZB_REG_MER_LAST"), 1);
    host.wr_err(reg_addr("ZB_REG_MER_PTR"), 1);
    host.wr_err(reg_addr("ZB_REG_MER_HIST0") + 20, 1);
    host.rd_chk(reg_addr("ZB_REG_ID"), id, '1, "ID after write attempt");
    host.rd_chk(reg_addr("ZB_REG_MER_PTR"), 0, '1, "MER_PTR after write attempt");

    // table words: partial strobe, past the end, P1 tables while running
    tbl_seen.delete();
    host.wr_err(tbl_addr(5, 0), 1, 4'b0111);
    host.wr_err(tbl_addr(1, tb_header::get("ZB_TBL_WORDS_P1_CDS")), 1);
    host.wr_err(tbl_addr(4, tb_header::get("ZB_TBL_WORDS_P1_S2")), 1);
    host.wr_err(tbl_addr(9, tb_header::get("ZB_TBL_WORDS_FI_TAPS")), 1);
    host.wr_err(tbl_addr(11, 0), 1);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    host.wr_err(tbl_addr(1, 0), 1);
    host.wr_err(tbl_addr(3, 5), 1);
    host.wr(tbl_addr(6, 2), 32'h600D);
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(2);
    check(tbl_seen.size() == 1, $sformatf("%0d table strobes, expected 1", tbl_seen.size()));

    expect_cnt("APB_ERR", host.errors_expected);
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_APB_ERR"), tb_header::get(
                "ZB_IRQ_APB_ERR"), "APB_ERR");
    check(host.errors_expected - prior == 25, "error case count");
  endtask

  task automatic test_tables();
    zb_tbl_wr_t w;
    int ids[10] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10};
    int words[10];
    tb_log::section = "tables";
    words = '{
        tb_header::get("ZB_TBL_WORDS_P1_CDS"),
        tb_header::get("ZB_TBL_WORDS_P1_MSS"),
        tb_header::get("ZB_TBL_WORDS_P1_S1"),
        tb_header::get("ZB_TBL_WORDS_P1_S2"),
        BuildLarge
        ?
        tb_header::get("ZB_TBL_WORDS_CAR_REF_LARGE")
        :
        tb_header::get
        (
            "ZB_TBL_WORDS_CAR_REF_SMALL"
        ),
        tb_header::get("ZB_TBL_WORDS_SYM_REF"),
        tb_header::get("ZB_TBL_WORDS_CP_POS"),
        tb_header::get("ZB_TBL_WORDS_RES_POS"),
        tb_header::get("ZB_TBL_WORDS_FI_TAPS"),
        BuildLarge
        ?
        tb_header::get("ZB_TBL_WORDS_MISO_REF_LARGE")
        :
        tb_header::get
        (
            "ZB_TBL_WORDS_MISO_REF_SMALL"
        )
    };
    tbl_seen.delete();
    foreach (ids[i]) begin
      host.wr(tbl_addr(ids[i], 0), 32'hA000_0000 | ids[i]);
      host.wr(tbl_addr(ids[i], words[i] - 1), 32'hB000_0000 | ids[i]);
    end
    clocks(2);
    check(tbl_seen.size() == 20, $sformatf("%0d strobes, expected 20", tbl_seen.size()));
    foreach (ids[i]) begin
      for (int k = 0; k < 2; k++) begin
        if (tbl_seen.size() == 0) break;
        w = tbl_seen.pop_front();
        check(
            w.tbl == zb_tbl_e'(ids[i]) && w.addr == TblAddrW'((k != 0) ? words[i] - 1 : 0) &&
              w.data == (((k != 0) ? 32'hB000_0000 : 32'hA000_0000) | ids[i]) &&
              w.bank == ((ids[i] <= 4) ? 1'b0 : 1'(b_shadow)),
            $sformatf(
            "strobe tbl %0d k %0d: tbl %0d addr %0d data %08x bank %0d",
            ids[i],
            k,
            w.tbl,
            w.addr,
            w.data,
            w.bank
            ));
      end
    end
  endtask

  task automatic test_commit();
    bank_prog_t b;
    tb_log::section = "commit";
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.dx = int'(DX_3);
    b.dy = int'(DY_2);
    commit_expect(b, int'(REJ_PILOTS));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.fft = 6;
    commit_expect(b, int'(REJ_FFT));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.gi = 7;
    commit_expect(b, int'(REJ_GUARD));
    b = good_bank(FFT_4K, GI_1_16, 10, 1'b0);
    b.ext = 1'b1;
    commit_expect(b, int'(REJ_EXT));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.dx = int'(DX_24);
    b.dy = int'(DY_16);
    commit_expect(b, int'(REJ_PILOTS));
    b.dx = int'(DX_6);
    b.dy = 3;
    commit_expect(b, int'(REJ_PILOTS));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.n_p2 = 2;
    commit_expect(b, int'(REJ_N_P2));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.c_data = 0;
    commit_expect(b, int'(REJ_CELLS));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b1);
    b.c_fc = 0;
    commit_expect(b, int'(REJ_CELLS));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.n_seg = 0;
    commit_expect(b, int'(REJ_SEG_NUM));
    b.n_seg = 17;
    commit_expect(b, int'(REJ_SEG_NUM));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.seg_start[0] = 5;
    commit_expect(b, int'(REJ_SEG_FORM));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.seg_start[2] = 1840;
    commit_expect(b, int'(REJ_SEG_FORM));
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.seg_cons[1] = 6;
    commit_expect(b, int'(REJ_SEG_FORM));
    // sixteen rising segments are the most a bank holds
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.n_seg = 16;
    for (int i = 0; i < 16; i++) begin
      b.seg_start[i] = 100 * i;
      b.seg_cons[i]  = i % 6;
    end
    commit_expect(b, 0);
    b.seg_start[15] = 1400;
    commit_expect(b, int'(REJ_SEG_FORM));
    // an unused segment may hold anything
    b = good_bank(FFT_2K, GI_1_16, 10, 1'b0);
    b.seg_cons[3] = 7;
    b.seg_start[3] = 3;
    b.dx = int'(DX_6);
    b.dy = int'(DY_16);
    if (BuildLarge) begin
      b.fft  = int'(FFT_32K);
      b.n_p2 = 1;
      b.miso = 1'b1;
      b.ext  = 1'b1;
      commit_expect(b, 0);
    end else begin
      b.fft  = int'(FFT_32K);
      b.n_p2 = 1;
      commit_expect(b, int'(REJ_FFT));
      b.fft  = int'(FFT_8K);
      b.n_p2 = 2;
      b.miso = 1'b1;
      commit_expect(b, int'(REJ_MISO));
      b.miso = 1'b0;
      b.ext  = 1'b1;
      commit_expect(b, int'(REJ_EXT));
      b.ext  = 1'b0;
      b.fft  = int'(FFT_2K);
      b.n_p2 = 8;
      commit_expect(b, 0);
    end
    // the shadow now shows the bank of the commit before, with its contents
    host.rd_chk(reg_addr("ZB_REG_BANK_LEN"), 32'h0008_000A, '1, "bank of the previous commit");
    expect_cnt("COMMIT_REJECT", BuildLarge ? 15 : 18);
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_COMMIT_REJECT"
                ) | tb_header::get("ZB_IRQ_COMMIT_DONE"), tb_header::get("ZB_IRQ_COMMIT_REJECT"
                ) | tb_header::get("ZB_IRQ_COMMIT_DONE"), "commit interrupts");
  endtask

  // one-cycle SAT event in the access phase of a transfer started alongside
  task automatic sat_on_access();
    @(negedge clk);
    @(negedge clk);
    sat = 1'b1;
    @(negedge clk);
    sat = 1'b0;
  endtask

  task automatic test_irq_counters();
    tb_log::section = "interrupts and counters";
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), 32'hFFFF_FFFF);
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), 0, '1, "after clear");
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_OVERFLOW"));
    check(!irq, "irq low with nothing pending");
    @(negedge clk);
    sat = 1'b1;
    @(negedge clk);
    sat = 1'b0;
    clocks(2);
    check(!irq, "masked SAT raised irq");
    repeat (3) begin
      @(negedge clk);
      overflow = 1'b1;
      @(negedge clk);
      overflow = 1'b0;
    end
    clocks(2);
    check(irq, "OVERFLOW did not raise irq");
    expect_cnt("OVERFLOW", 3);
    expect_cnt("SAT", 1);
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_OVERFLOW"));
    clocks(1);
    check(!irq, "irq stayed high after W1C");
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_SAT"), '1,
                "SAT still pending");

    // an event in the cycle of its W1C clear keeps the bit, a clear beats a count
    fork
      host.wr(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_SAT"));
      sat_on_access();
    join
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_SAT"), '1,
                "SAT cleared in the cycle of its event");
    expect_cnt("SAT", 2);
    fork
      host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
      sat_on_access();
    join
    for (int i = 0; i < 10; i++) host.rd_chk(reg_addr("ZB_REG_CNT_OVERFLOW") + ApbAddrW'(4 * i), 0);
    host.errors_expected = 0;
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), 0);
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), 32'hFFFF_FFFF);
  endtask

  task automatic test_mer();
    longint unsigned s_list[$];
    longint unsigned e_list[$];
    int expected[$];
    int count;
    tb_log::section = "MER";
    s_list = '{64'd1000000, 64'd0, 64'd5, 64'd1, 64'hFFFF_FFFF, 64'd300, 64'd12345678};
    e_list = '{64'd1000, 64'd7, 64'd0, 64'hFFFF_FFFF, 64'd1, 64'd300, 64'd23456789};
    for (int i = 0; i < 16; i++) begin
      s_list.push_back(64'({$urandom} >> $urandom_range(0, 24)));
      e_list.push_back(64'({$urandom} >> $urandom_range(0, 31)));
    end
    count = 0;
    foreach (s_list[i]) begin
      @(negedge clk);
      err_valid     = 1'b1;
      err.sig       = 32'(s_list[i]);
      err.err       = 32'(e_list[i]);
      err.sym_idx   = SymW'(i + 100);
      err.frame_idx = FrmW'(i + 16);
      err.cells     = 16'd3000;
      @(negedge clk);
      err_valid = 1'b0;
      expected.push_back(mer_reference(s_list[i], e_list[i]
                         ) | ((i + 100) << 16) | (((i + 16) & 15) << 28));
      clocks(8);
      host.rd_chk(reg_addr("ZB_REG_MER_LAST"), expected[i], '1, $sformatf(
                  "MER of S %0d E %0d", s_list[i], e_list[i]));
      count++;
    end
    host.rd_chk(reg_addr("ZB_REG_MER_PTR"), count % 16, '1, "history pointer");
    for (int k = 0; k < 16; k++) begin
      int index;
      index = count - 16 + k;
      host.rd_chk(reg_addr("ZB_REG_MER_HIST0") + ApbAddrW'(4 * (index % 16)), expected[index], '1,
                  $sformatf("history entry %0d", index % 16));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frame sequencing
  // ---------------------------------------------------------------------------
  localparam logic [3:0] S2_8K = 4'b0010;
  localparam logic [3:0] S2_2K = 4'b0000;
  localparam logic [3:0] S2_32K = 4'b1010;

  task automatic acquire(input logic [3:0] s2, input zb_fft_size_e size, input zb_guard_e gi,
                         input int first_sym, input bit retime = 1'b0, input bit miso = 1'b0);
    int acq_before;
    logic [31:0] grid;
    acq_before = n_acq;
    p1_send({2'b00, miso}, s2, 1'b1, 32'(m_samp), -8'sd3);
    check(n_acq == acq_before + 1, "T2 P1 did not start acquisition");
    check(last_acq_p1.s2 == s2 && last_acq_p1.int_off == -8'sd3 && last_acq_p1.ok,
          "acquisition P1 result");
    expect_state(int'(FS_GUARD), "after a T2 P1");
    m_fft  = size;
    m_gi   = gi;
    m_miso = miso;
    grid   = 32'(m_samp) + 32'd7;
    m_samp = longint'(grid);
    model_start(first_sym);
    guard_send(1'b1, gi, grid, first_sym);
    check(last_int_off == -8'sd3, "integer offset");
    expect_state(int'(FS_TRACK), "after the guard");
  endtask

  task automatic test_fsm();
    logic [31:0] status;
    logic [31:0] p1_start;
    int int_before;
    int stop_before;
    int eof_before;
    int drop_before;
    int acq_before;
    int frac_before;
    logic [31:0] last_end;
    bank_prog_t b;
    zb_sym_desc_t d;
    logic [31:0] start;
    int offset_p1;

    tb_log::section = "search";
    m_samp = 64'd100000;
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    expect_state(int'(FS_SEARCH), "run");
    check(search_en, "search_en low in SEARCH");
    for (int i = 0; i < 5; i++) p1_send(3'($urandom_range(0, 7)), 4'($urandom), 1'b0, $urandom);
    p1_send(3'd2, S2_8K, 1'b1, 32'd1000);
    p1_send(3'd3, S2_8K, 1'b1, 32'd2000);
    p1_send(3'd7, S2_8K, 1'b1, 32'd3000);
    check(n_acq == 0, "noise or FEF started acquisition");
    check(n_frac == 0, "P1 fraction taken from a result that started no acquisition");
    expect_state(int'(FS_SEARCH), "after noise and FEF");
    expect_cnt("P1_LOW", 5);
    host.rd_chk(reg_addr("ZB_REG_P1_LAST0"), 32'h0000_0027 | 32'hABCD_0000, '1, "last P1 result");
    host.rd_chk(reg_addr("ZB_REG_P1_LAST1"), 32'h8001_0123, '1, "last P1 flags");
    host.rd_chk(reg_addr("ZB_REG_P1_LAST2"), 3000, '1, "last P1 end");

    tb_log::section = "guard fail";
    stop_before = n_stop;
    p1_send(3'd0, S2_8K, 1'b1, 32'd4000);
    check(n_acq == 1, "T2 P1 did not start acquisition");
    check(n_frac == 1, "P1 fraction of the acquisition not taken once");
    rd_status(status);
    check(tb_header::field(status, "ZB_STATUS_FFT") == 32'(FFT_8K), "STATUS FFT");
    guard_send(1'b0, GI_1_32, 0, 0);
    expect_state(int'(FS_SEARCH), "after guard failure");
    check(n_stop == stop_before + 1, "timer_stop after guard failure");
    expect_cnt("GUARD_FAIL", 1);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) == 0, "lock without a symbol");

    if (!BuildLarge) begin
      tb_log::section = "unsupported";
      p1_send(3'd0, S2_32K, 1'b1, 32'd5000);
      p1_send(3'd1, S2_8K, 1'b1, 32'd6000);
      expect_state(int'(FS_SEARCH), "after unsupported P1s");
      expect_cnt("UNSUPPORTED", 2);
      check(n_acq == 1, "unsupported P1 started acquisition");
      check(n_frac == 1, "P1 fraction taken from an unsupported P1");
    end

    tb_log::section = "parameters needed";
    ready_enable = 1'b1;
    acquire(S2_8K, FFT_8K, GI_1_32, 1);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0, "parameters-needed state");
    expect_cnt("PARAM_NEEDED", 1);
    ticks(4);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0,
          "no lock after the first delivered symbol");
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_LOCK_GAINED"
                ) | tb_header::get("ZB_IRQ_PARAM_NEEDED"), tb_header::get("ZB_IRQ_LOCK_GAINED"
                ) | tb_header::get("ZB_IRQ_PARAM_NEEDED"), "lock and parameter interrupts");

    tb_log::section = "mid-frame commit";
    ready_enable = 1'b0;
    wait (plan_valid);
    clocks(2);
    b = good_bank(FFT_8K, GI_1_32, 12, 1'b1);
    m_take_after = 1;
    commit_expect(b, 0);
    ready_enable = 1'b1;
    ticks_until_p1(p1_start);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_ACTIVE_VALID")) != 0 && ((status & tb_header::get(
          "ZB_STATUS_ACTIVE_BANK")) != 0) == (b_committed_idx == 1),
          "active bank after the commit");

    tb_log::section = "P1 confirmed";
    eof_before = n_eof;
    acq_before = n_acq;
    tick_one(d, start);
    check(fft_hold, "FFT not held after the P1 slot");
    frac_before = n_frac;
    p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048 + 32'd5);
    check(!fft_hold, "FFT still held after the P1 decode");
    check(n_acq == acq_before && n_eof == eof_before, "confirmed P1 restarted acquisition");
    check(n_frac == frac_before, "P1 fraction taken in TRACK");
    expect_state(int'(FS_TRACK), "after a confirmed P1");

    tb_log::section = "shadow busy";
    b = good_bank(FFT_8K, GI_1_32, 4, 1'b1);
    commit_expect(b, 0);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_SHADOW_BUSY")) != 0, "shadow in use not flagged");
    host.wr_err(reg_addr("ZB_REG_BANK_MODE"), 0);
    host.wr_err(reg_addr("ZB_REG_SEG_FORM0") + 8, 0);
    host.wr_err(reg_addr("ZB_REG_BANK_COMMIT"), 1);
    host.wr_err(tbl_addr(7, 0), 1);
    host.wr_err(tbl_addr(2, 0), 1);
    ticks_until_p1(p1_start);
    tick_one(d, start);
    p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048 - 32'd3);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_SHADOW_BUSY")) != 0, "shadow free before the drain");
    ticks_until_p1(p1_start);
    tick_one(d, start);
    p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_SHADOW_BUSY")) == 0,
          "shadow still busy after the drain");
    host.wr(reg_addr("ZB_REG_BANK_FEF_INT"), 0);

    tb_log::section = "missing P1";
    host.wr(reg_addr("ZB_REG_ACQ"), 32'h104);
    ticks_until_p1(p1_start);
    tick_one(d, start);
    wait_deadline(1'b1);
    expect_cnt("P1_MISS", 1);
    expect_state(int'(FS_TRACK), "after one missing P1");

    tb_log::section = "FEF";
    ticks_until_p1(p1_start);
    stop_before = n_stop;
    drop_before = n_drop;
    tick_one(d, start);
    p1_send(3'd2, S2_8K, 1'b1, p1_start + 32'd2048);
    check(n_stop == stop_before + 1 && n_drop == drop_before + 1, "FEF stop and drop");
    clocks(10);
    check(!plan_valid && search_en, "plan or search during the FEF");
    check(!frac_en, "P1 fraction taken during the FEF");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "lock lost in the FEF");
    m_on = 1'b0;
    m_samp = m_samp + 64'd50000;
    // the frame index of the FEF slot passes to the re-timed frame
    m_frame_next = m_frame;
    acquire(S2_8K, FFT_8K, GI_1_32, 0, 1'b1);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0,
          "lock lost at the re-time after the FEF");

    tb_log::section = "flywheel limit";
    for (int f = 0; f < 2; f++) begin
      ticks_until_p1(p1_start);
      tick_one(d, start);
      wait_deadline(f == 0);
    end
    expect_cnt("P1_MISS", 3);
    expect_state(int'(FS_SEARCH), "after the missing-P1 limit");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) == 0, "lock held after the limit");
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_LOCK_LOST"), tb_header::get(
                "ZB_IRQ_LOCK_LOST"), "lock lost interrupt");

    tb_log::section = "P1 echo inside the guard";
    m_on = 1'b0;
    acquire(S2_8K, FFT_8K, GI_1_32, 0);
    for (int f = 0; f < 3; f++) begin
      ticks_until_p1(p1_start);
      eof_before  = n_eof;
      acq_before  = n_acq;
      stop_before = n_stop;
      tick_one(d, start);
      // a 0 dB echo at 90 percent of the guard, early, late and at the range edge
      offset_p1 = (f == 0) ? guard_samples(FFT_8K, GI_1_32) * 9 / 10 : (f == 1) ?
          -guard_samples(FFT_8K, GI_1_32) * 9 / 10 : guard_samples(FFT_8K, GI_1_32) + P1TimingErr;
      p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048 + 32'(offset_p1));
      check(n_acq == acq_before && n_eof == eof_before && n_stop == stop_before, $sformatf(
            "P1 %0d samples off the grid moved the timer", offset_p1));
      check(!fft_hold, "FFT held after an accepted P1");
      expect_state(int'(FS_TRACK), "after a P1 inside the range");
    end
    ticks_until_p1(p1_start);

    tb_log::section = "late P1 in the range";
    // the P1 ends at the far edge of the range and its result comes later
    // than the close of the search, so the hold waits for its decode
    begin
      int late;
      int close_clocks;
      logic [31:0] miss_before;
      late = guard_samples(FFT_8K, GI_1_32) + P1TimingErr - 2;
      close_clocks = (guard_samples(FFT_8K, GI_1_32) + P1TimingErr + PeakLatency) * TdSpacing;
      host.rd(reg_addr("ZB_REG_CNT_P1_MISS"), miss_before);
      acq_before  = n_acq;
      stop_before = n_stop;
      tick_one(d, start);
      clocks((late + 64) * TdSpacing);
      peak_send(p1_start + 32'd2048 + 32'(late));
      clocks(close_clocks + 200);
      check(fft_hold, "FFT released while the decode of a P1 in the window runs");
      p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048 + 32'(late));
      check(!fft_hold, "FFT held after the late P1 was decoded");
      check(n_acq == acq_before && n_stop == stop_before, "late P1 in the range moved the timer");
      expect_state(int'(FS_TRACK), "after a late P1 in the range");
      host.rd_chk(reg_addr("ZB_REG_CNT_P1_MISS"), miss_before, '1, "late P1 counted missing");

      // a peak in the window whose decode never reports releases the FFT at
      // its own deadline, counted from the peak decision
      ticks_until_p1(p1_start);
      tick_one(d, start);
      peak_send(p1_start + 32'd2048 + 32'd5);
      clocks(DecodeDeadline - 100);
      check(fft_hold, "FFT released before the deadline of a peak in the window");
      host.rd_chk(reg_addr("ZB_REG_CNT_P1_MISS"), miss_before, '1,
                  "P1 missing before the deadline of its peak");
      clocks(200);
      check(!fft_hold, "FFT still held after the deadline of its peak");
      host.rd_chk(reg_addr("ZB_REG_CNT_P1_MISS"), miss_before + 1, '1,
                  "no missing P1 at the deadline of its peak");
      expect_state(int'(FS_TRACK), "after a peak without a result");
    end
    ticks_until_p1(p1_start);

    tb_log::section = "P1 outside the window";
    eof_before = n_eof;
    drop_before = n_drop;
    tick_one(d, start);
    m_on = 1'b0;
    p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048 + 32'(guard_samples(FFT_8K, GI_1_32
            ) + P1TimingErr + 1));
    check(n_eof == eof_before + 1 && n_drop == drop_before + 1, "end of frame and drop");
    expect_state(int'(FS_GUARD), "after a P1 outside the window");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) == 0,
          "lock held after a P1 outside the window");
    m_samp = 64'(p1_start) + 64'd2048;
    model_start(0);
    guard_send(1'b1, GI_1_32, 32'(m_samp), 0);

    tb_log::section = "mode change";
    ticks_until_p1(p1_start);
    eof_before = n_eof;
    tick_one(d, start);
    m_on = 1'b0;
    p1_send(3'd0, S2_2K, 1'b1, p1_start + 32'd2048);
    check(n_eof == eof_before + 1, "no end of frame at a mode change");
    expect_state(int'(FS_GUARD), "after a new mode");
    rd_status(status);
    check(tb_header::field(status, "ZB_STATUS_FFT") == 32'(FFT_2K), "new FFT size");
    m_fft  = FFT_2K;
    m_gi   = GI_1_128;
    m_samp = 64'(p1_start) + 64'd2048;
    model_start(0);
    guard_send(1'b1, GI_1_128, 32'(m_samp), 0);
    ticks(12);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0, "2K frame with an 8K bank");

    tb_log::section = "re-time";
    stop_before = n_stop;
    eof_before = n_eof;
    m_on = 1'b0;
    acquire(S2_2K, FFT_2K, GI_1_128, 0, 1'b1);
    check(n_stop == stop_before && n_eof == eof_before + 1, "re-time stop and end of frame");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "re-time dropped the lock");
    ticks(10);

    if (BuildLarge) begin
      tb_log::section = "MISO";
      m_on = 1'b0;
      acquire(S2_2K, FFT_2K, GI_1_128, 2, 1'b0, 1'b1);
      rd_status(status);
      check((status & tb_header::get("ZB_STATUS_MISO")) != 0, "MISO not shown");
      ticks(10);
    end

    tb_log::section = "soft reset";
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_ALL"));
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN") | tb_header::get(
            "ZB_CTRL_SOFT_RST"));
    clocks(4);
    // frame and sequence counts restart with the datapath
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_SOFT_RST")) != 0, "soft reset not shown");
    check(tb_header::field(status, "ZB_STATUS_STATE") == 32'(FS_IDLE) && !plan_valid && !search_en,
          "state machine not reset");
    host.rd_chk(reg_addr("ZB_REG_ACQ"), 32'h104, '1, "registers kept in soft reset");
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_LOCK_LOST"), tb_header::get(
                "ZB_IRQ_LOCK_LOST"), "lock lost at the soft reset");
    host.rd_chk(reg_addr("ZB_REG_BANK_STATUS"), tb_header::get("ZB_BANK_COMMITTED"), tb_header::get(
                "ZB_BANK_COMMITTED"), "bank kept in soft reset");
    host.rd(reg_addr("ZB_REG_P1_LAST2"), last_end);
    p1_send(3'd0, S2_8K, 1'b1, last_end + 32'd99);
    host.rd_chk(reg_addr("ZB_REG_P1_LAST2"), last_end, '1, "P1 captured in soft reset");
    // a P1 in the first cycle after the datapath reset ends is taken
    acq_before = n_acq;
    fork
      host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
      begin
        @(posedge dp_rst_n);
        @(negedge clk);
        p1_valid   = 1'b1;
        p1.s1      = 3'd0;
        p1.s2      = S2_8K;
        p1.ok      = 1'b1;
        p1.end_idx = 32'd777;
        @(negedge clk);
        p1_valid = 1'b0;
      end
    join
    clocks(4);
    check(n_acq == acq_before + 1, "P1 in the first cycle after the soft reset was lost");
    expect_state(int'(FS_GUARD), "after the soft reset");
    guard_send(1'b0, GI_1_32, 0, 0);
    expect_state(int'(FS_SEARCH), "after the soft reset and a failed guard");

    tb_log::section = "stop";
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(2);
    expect_state(int'(FS_IDLE), "after run cleared");
    check(!search_en, "search with run cleared");
  endtask

  // A re-time while window control holds an offered descriptor. The
  // descriptor must stay unchanged up to the flush pulse and be gone after
  // it, and none may be taken in the flush cycle (plan_hold_a).
  task automatic test_flush_hold();
    int acq_before;
    int stop_before;
    tb_log::section = "flush with a descriptor offered";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    acquire(S2_2K, FFT_2K, GI_1_128, 0);
    for (int k = 0; k < 4; k++) begin
      ticks(2 + k);
      ready_enable = 1'b0;
      wait (plan_valid);
      clocks(k);
      check(plan_valid && !plan_ready_bus, "no descriptor offered before the P1");
      acq_before  = n_acq;
      stop_before = n_stop;
      m_on        = 1'b0;
      m_samp      = m_samp + 64'd3000;
      p1_send(3'd0, S2_2K, 1'b1, 32'(m_samp));
      check(n_acq == acq_before + 1 && n_stop == stop_before, "re-time not started");
      check(!plan_valid, "descriptor still offered after the flush");
      expect_state(int'(FS_GUARD), "after the re-time");
      m_samp = m_samp + 64'd7;
      model_start(2);
      guard_send(1'b1, GI_1_128, 32'(m_samp), 2);
      ready_enable = 1'b1;
    end
    ticks(4);
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // ===========================================================================
  // Anchor in the parameters-needed state
  // ===========================================================================
  // The grid restarts at the peak decision, and window control answers
  // through the guard result. Only the decode then decides whether the frame
  // goes on, is dropped or restarts acquisition.
  task automatic anchor_start(input logic [31:0] p1_end, input int first_sym, input bit eof,
                              input logic [31:0] grid_end = '0);
    int stop_before;
    int drop_before;
    int eof_before;
    int acq_before;
    int int_before;
    int anchor_before;
    logic [31:0] status;
    stop_before   = n_stop;
    drop_before   = n_drop;
    eof_before    = n_eof;
    acq_before    = n_acq;
    int_before    = n_int;
    anchor_before = n_anchor;
    m_on          = 1'b0;
    if (grid_end == '0) begin
      grid_end = p1_end;
    end
    peak_send(p1_end);
    check(n_anchor == anchor_before + 1, "no anchor at the P1 peak");
    check(last_anchor_end == grid_end && last_anchor_fft == m_fft && last_anchor_guard == m_gi,
          $sformatf("anchor end %0d, expected %0d, or FFT size or guard", last_anchor_end, grid_end
          ));
    check(!last_anchor_keep, "a trial anchor keeps the placement");
    check(n_stop == stop_before + 1 && n_drop == drop_before + 1 && n_acq == acq_before,
          "anchor stop and drop");
    check(n_eof == eof_before + int'(eof), "end of frame at the anchor");
    check(fft_hold, "FFT not held after the anchor");
    check(search_en, "P1 search disabled while the anchor decode is pending");
    expect_state(int'(FS_GUARD), "after the anchor");
    m_samp = longint'(grid_end);
    model_start(first_sym);
    guard_send(1'b1, m_gi, grid_end, first_sym);
    check(n_int == int_before, "integer offset applied again at the anchor");
    check(fft_hold, "FFT released before the anchor decode");
    expect_state(int'(FS_TRACK), "after the anchor result");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "lock lost at the anchor");
  endtask

  // After a failed trial the grid resumes at its first boundary at least
  // 1,280 samples past the trial peak, with the symbol and frame index it
  // would have had there.
  task automatic restore_expect(input logic [31:0] p1_end, input logic [31:0] grid_start,
                                input int grid_sym, input int grid_frame, input int frame_next,
                                input int grid_len);
    int anchor_before;
    int stop_before;
    int drop_before;
    int eof_before;
    int int_before;
    logic [31:0] resume;
    logic [31:0] status;
    int sym;
    anchor_before = n_anchor - 1;
    stop_before   = n_stop - 1;
    drop_before   = n_drop - 1;
    eof_before    = n_eof;
    int_before    = n_int;
    resume = grid_start;
    sym = grid_sym;
    while ($signed(
        resume - p1_end - 32'd1280
    ) < 0) begin
      resume += 32'(grid_len);
      sym++;
    end
    clocks(4);
    check(n_anchor == anchor_before + 1 && last_anchor_end == resume, $sformatf(
          "grid not resumed at %0d, anchor at %0d", resume, last_anchor_end));
    check(!last_anchor_keep, "the resumed grid keeps the placement");
    check(n_stop == stop_before + 1 && n_drop == drop_before + 1 && n_eof == eof_before,
          "failed trial not dropped");
    check(!fft_hold, "FFT held after the failed trial");
    check(search_en, "no P1 search after the failed trial");
    expect_state(int'(FS_GUARD), "at the resumed grid");
    m_samp = longint'(resume);
    m_on = 1'b1;
    m_sym = sym;
    m_seed = 1'b0;
    m_frame = grid_frame;
    m_frame_next = frame_next;
    guard_send(1'b1, m_gi, resume, 0);
    check(n_int == int_before, "integer offset applied at the resumed grid");
    expect_state(int'(FS_TRACK), "after the resumed grid");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "lock lost at the failed trial");
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0,
          "parameters-needed state left at the failed trial");
  endtask

  task automatic test_anchor();
    logic [31:0] status;
    logic [31:0] p1_end;
    logic [31:0] start;
    logic [31:0] grid_start;
    int grid_sym;
    int grid_frame;
    int grid_len;
    int frame_next;
    zb_sym_desc_t d;
    int stop_before;
    int drop_before;
    int eof_before;
    int acq_before;
    int anchor_before;
    logic [31:0] fefs;
    tb_log::section = "anchor";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    // a committed 8K bank leaves every 2K frame without parameters
    commit_expect(good_bank(FFT_8K, GI_1_32, 20, 1'b0), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    check_shadow = 1'b1;
    acquire(S2_2K, FFT_2K, GI_1_128, 2);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0, "2K frame without parameters");
    ticks(12);

    // a peak of a P1 of the same mode, confirmed by its decode
    p1_end = 32'(m_samp) + 32'd700;
    anchor_start(p1_end, 0, 1'b1);
    ticks(2);
    acq_before  = n_acq;
    stop_before = n_stop;
    p1_send(3'd0, S2_2K, 1'b1, p1_end);
    check(!fft_hold, "FFT held after the anchor decode");
    check(n_acq == acq_before && n_stop == stop_before, "confirmed anchor stopped the grid");
    expect_state(int'(FS_TRACK), "after the confirmed anchor");

    // a peak among the P2 symbols of the frame leaves the grid alone
    anchor_before = n_anchor;
    stop_before   = n_stop;
    peak_send(p1_end + 32'd1500);
    check(n_anchor == anchor_before && n_stop == stop_before, "trial started among the P2 symbols");
    ticks(10);

    // failed trials in several frames, each resuming the grid in use before its peak
    for (int f = 0; f < 3; f++) begin
      tick_one(d, start);
      grid_start = start;
      grid_sym   = int'(d.sym_idx);
      grid_frame = int'(d.frame_idx);
      frame_next = m_frame_next;
      grid_len   = slot_samples(d);
      p1_end     = start + 32'd300;
      anchor_start(p1_end, 1, f == 0);
      ticks(1);
      if (f == 1) begin
        // a stronger peak replaces the candidate, the first decode never reports
        anchor_before = n_anchor;
        p1_end = p1_end + 32'd400;
        peak_send(p1_end);
        check(n_anchor == anchor_before + 1 && last_anchor_end == p1_end,
              "trial not moved to the stronger peak");
        m_samp = longint'(p1_end);
        m_frame_next--;
        model_start(0);
        guard_send(1'b1, m_gi, p1_end, 0);
      end
      if (f == 2) begin
        clocks(DecodeDeadline + 100);
      end else begin
        p1_send(3'd0, S2_2K, 1'b0, p1_end);
      end
      restore_expect(p1_end, grid_start, grid_sym, grid_frame, frame_next, grid_len);
      ticks(3);
    end

    // A trial on a FEF P1 ends the frame. No grid runs through the FEF, and
    // a peak at any offset after it gives the grid at its own P1.
    tb_log::section = "FEF in the parameters-needed state";
    tick_one(d, start);
    p1_end = start + 32'd300;
    anchor_start(p1_end, 0, 1'b0);
    ticks(1);
    host.rd(reg_addr("ZB_REG_CNT_FEF"), fefs);
    stop_before   = n_stop;
    drop_before   = n_drop;
    eof_before    = n_eof;
    anchor_before = n_anchor;
    p1_send(3'd2, S2_2K, 1'b1, p1_end);
    clocks(4);
    m_on = 1'b0;
    m_frame_next--;
    check(
        n_stop == stop_before + 1 && n_drop == drop_before + 1 && n_eof == eof_before &&
          n_anchor == anchor_before,
        "FEF trial not ended, or a grid resumed after it");
    check(!fft_hold && search_en && !plan_valid, "hold, search or plan after the FEF trial");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) != 0 && (status & tb_header::get(
          "ZB_STATUS_LOCK")) != 0 && (status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) == 0,
          "FEF, lock or parameters-needed state after the FEF trial");
    expect_state(int'(FS_TRACK), "in the FEF");
    expect_cnt("FEF", int'(fefs));

    // a noise peak in the FEF fails its trial and leaves the interval open
    p1_end = p1_end + 32'd4321;
    anchor_start(p1_end, 0, 1'b0);
    ticks(1);
    stop_before   = n_stop;
    anchor_before = n_anchor;
    p1_send(3'd0, S2_2K, 1'b0, p1_end);
    clocks(4);
    m_on = 1'b0;
    m_frame_next--;
    check(n_stop == stop_before + 1 && n_anchor == anchor_before && !fft_hold && !plan_valid,
          "failed trial in the FEF resumed a grid");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) != 0, "FEF closed by a failed trial");

    // the T2 P1 after the FEF, off every boundary of the grid before it
    p1_end = p1_end + 32'd6613;
    anchor_start(p1_end, 0, 1'b0);
    ticks(1);
    stop_before = n_stop;
    p1_send(3'd0, S2_2K, 1'b1, p1_end);
    check(!fft_hold && n_stop == stop_before, "trial after the FEF not confirmed");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) == 0 && (status & tb_header::get(
          "ZB_STATUS_PARAM_NEEDED")) != 0, "FEF or parameters-needed state after the T2 P1");
    expect_cnt("FEF", int'(fefs));
    ticks(20);

    // a decode of another mode restarts acquisition from that P1
    tb_log::section = "anchor";
    p1_end = p1_end + 32'd50000;
    anchor_start(p1_end, 0, 1'b1);
    ticks(1);
    acq_before    = n_acq;
    eof_before    = n_eof;
    anchor_before = n_anchor;
    p1_send(3'd0, S2_8K, 1'b1, p1_end);
    check(n_acq == acq_before + 1 && n_eof == eof_before, "new mode after an anchor");
    expect_state(int'(FS_GUARD), "after a new mode at the anchor");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) == 0, "lock kept at a new mode");
    peak_send(p1_end + 32'd9000);
    check(n_anchor == anchor_before, "anchor during the guard search");

    check_shadow = 1'b0;
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // random frame lengths, P1 offsets, noise P1s and commits on a fixed seed
  task automatic test_random();
    logic [31:0] status;
    logic [31:0] p1_start;
    logic [31:0] start;
    zb_sym_desc_t d;
    bank_prog_t b;
    int range;
    int acq_before;
    int commits;
    int offset;
    tb_log::section = "random frames";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    host.wr(reg_addr("ZB_REG_ACQ"), 32'h304);
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    b = good_bank(FFT_8K, GI_1_32, $urandom_range(4, 8), 1'($urandom_range(0, 1)));
    commit_expect(b, 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    m_samp = m_samp + 64'd100000;
    ready_pct = 50;
    acquire(S2_8K, FFT_8K, GI_1_32, $urandom_range(0, 1));
    range = guard_samples(FFT_8K, GI_1_32) + P1TimingErr;
    acq_before = n_acq;
    commits = 0;
    for (int f = 0; f < 12; f++) begin
      ticks_until_p1(p1_start);
      tick_one(d, start);
      if ($urandom_range(0, 2) == 0) begin
        p1_send(3'($urandom_range(0, 7)), 4'($urandom), 1'b0, $urandom);
      end
      // both edges of the window first, then anywhere inside it
      offset = (f == 0) ? range : (f == 1) ? -range : $urandom_range(0, 2 * range) - range;
      p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048 + 32'(offset));
      rd_status(status);
      check((status & tb_header::get("ZB_STATUS_LOCK")) != 0 && tb_header::field(
            status, "ZB_STATUS_STATE") == 32'(FS_TRACK), $sformatf(
            "frame %0d: lock or state lost", f));
      if ((status & tb_header::get(
              "ZB_STATUS_SHADOW_BUSY"
          )) == 0 && $urandom_range(
              0, 1
          ) == 1) begin
        b = good_bank(FFT_8K, GI_1_32, $urandom_range(4, 9), 1'($urandom_range(0, 1)));
        commit_expect(b, 0);
        commits++;
      end
    end
    check(n_acq == acq_before, "acquisition restarted during random frames");
    check(commits > 1, $sformatf("only %0d commits in random frames", commits));
    expect_cnt("P1_MISS", 0);
    expect_cnt("FRAMES", 13);

    // a bank written for another guard leaves the next frame without parameters
    for (int f = 0; f < 4; f++) begin
      rd_status(status);
      if ((status & tb_header::get("ZB_STATUS_SHADOW_BUSY")) == 0) break;
      ticks_until_p1(p1_start);
      tick_one(d, start);
      p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048);
    end
    b = good_bank(FFT_8K, GI_1_16, 5, 1'b0);
    commit_expect(b, 0);
    ticks_until_p1(p1_start);
    tick_one(d, start);
    p1_send(3'd0, S2_8K, 1'b1, p1_start + 32'd2048);
    ticks(4);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0,
          "bank for another guard was taken");
    ready_pct = 70;
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
  endtask

  // ===========================================================================
  // Commit against the frame length
  // ===========================================================================
  // Window control ticks until the descriptor of symbol sym is offered, and
  // then holds it, so the next descriptor generated is sym + 1.
  task automatic hold_offer(input int sym);
    int waits;
    ready_hold_sym = sym;
    waits = 0;
    while (!(plan_valid && m_on && m_sym == sym) && waits < 20000) begin
      if (wq.size() != 0) ticks(1);
      else @(posedge clk);
      waits++;
    end
    check(plan_valid && m_sym == sym, $sformatf("symbol %0d never offered", sym));
  endtask

  task automatic test_commit_length();
    logic [31:0] status;
    logic [31:0] p1_start;
    logic [31:0] p1_end;
    logic [31:0] needed_before;
    zb_sym_desc_t d;
    logic [31:0] start;
    bank_prog_t b;
    int len;

    tb_log::section = "commit past the frame length";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    commit_expect(good_bank(FFT_8K, GI_1_32, 20, 1'b0), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    acquire(S2_2K, FFT_2K, GI_1_128, 0);

    // more data symbols than P2 symbols
    b   = good_bank(FFT_2K, GI_1_128, 20, 1'b0);
    len = n_p2_for(FFT_2K) + b.l_data;
    hold_offer(len);
    m_take_after = 1;
    commit_expect(b, 0);
    ready_hold_sym = -1;
    ticks(6);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0 && (status & tb_header::get(
          "ZB_STATUS_ACTIVE_VALID")) == 0, "commit taken past the frame length");

    // the next P1 of the same mode starts the frame on the bank
    host.rd(reg_addr("ZB_REG_CNT_PARAM_NEEDED"), needed_before);
    p1_end = 32'(m_samp) + 32'd700;
    anchor_start(p1_end, 0, 1'b1);
    ticks(1);
    p1_send(3'd0, S2_2K, 1'b1, p1_end);
    check(!fft_hold, "FFT held after the anchor decode");
    ticks(2);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) == 0 && (status & tb_header::get(
          "ZB_STATUS_ACTIVE_VALID")) != 0 && ((status & tb_header::get("ZB_STATUS_ACTIVE_BANK"
          )) != 0) == (b_committed_idx == 1), "bank not taken at the next P1");
    expect_cnt("PARAM_NEEDED", int'(needed_before));
    ticks_until_p1(p1_start);
    tick_one(d, start);
    p1_send(3'd0, S2_2K, 1'b1, p1_start + 32'd2048);
    expect_state(int'(FS_TRACK), "after the first frame on the bank");

    // A SISO commit without extended carriers is taken at any symbol of the
    // frame once its P2 symbols were planned, because its run goes on from the
    // P2 seed. Any other commit on a data symbol needs the Dy - 1 symbols after
    // it in the frame, otherwise it waits for the next frame start.
    for (int c = 0; c < 10; c++) begin
      bit taken;
      int first;
      int acq_first;
      logic [3:0] acq_s2;
      zb_fft_size_e acq_fft;
      zb_guard_e acq_gi;
      bit acq_miso;
      // MISO and extended carriers exist in the Large build only
      if (!BuildLarge && c >= 6 && c <= 8) continue;
      acq_first = 0;
      acq_s2 = S2_2K;
      acq_fft = FFT_2K;
      acq_gi = GI_1_128;
      acq_miso = 1'b0;
      case (c)
        0: begin
          tb_log::section = "late commit, last symbol with a whole run";
          b = good_bank(FFT_2K, GI_1_128, 12, 1'b0);
          first = n_p2_for(FFT_2K) + 12 - 4;
          taken = 1'b1;
        end
        1: begin
          tb_log::section = "late commit, SISO run cut by the frame end";
          b = good_bank(FFT_2K, GI_1_128, 12, 1'b0);
          first = n_p2_for(FFT_2K) + 12 - 3;
          taken = 1'b1;
        end
        2: begin
          tb_log::section = "late commit, SISO Dy 16 on a data symbol";
          b = good_bank(FFT_2K, GI_1_128, 40, 1'b1);
          b.dx = int'(DX_6);
          b.dy = int'(DY_16);
          first = n_p2_for(FFT_2K);
          taken = 1'b1;
        end
        3: begin
          tb_log::section = "late commit, SISO on the closing symbol";
          b = good_bank(FFT_2K, GI_1_128, 12, 1'b1);
          b.dx = int'(DX_6);
          b.dy = int'(DY_16);
          first = n_p2_for(FFT_2K) + 12;
          taken = 1'b1;
        end
        4: begin
          tb_log::section = "late commit, SISO at the frame length";
          b = good_bank(FFT_2K, GI_1_128, 12, 1'b0);
          first = n_p2_for(FFT_2K) + 12;
          taken = 1'b0;
        end
        5: begin
          tb_log::section = "late commit, SISO Dy 16 without P2 in the frame";
          b = good_bank(FFT_2K, GI_1_128, 40, 1'b1);
          b.dx = int'(DX_6);
          b.dy = int'(DY_16);
          acq_first = n_p2_for(FFT_2K) + 1;
          first = acq_first + 4;
          taken = 1'b0;
        end
        6: begin
          tb_log::section = "late commit, MISO last symbol with a whole run";
          b = good_bank(FFT_2K, GI_1_128, 12, 1'b0);
          b.miso = 1'b1;
          acq_miso = 1'b1;
          first = n_p2_for(FFT_2K) + 12 - 4;
          taken = 1'b1;
        end
        7: begin
          tb_log::section = "late commit, MISO run cut by the frame end";
          b = good_bank(FFT_2K, GI_1_128, 12, 1'b0);
          b.miso = 1'b1;
          acq_miso = 1'b1;
          first = n_p2_for(FFT_2K) + 12 - 3;
          taken = 1'b0;
        end
        8: begin
          tb_log::section = "late commit, extended carriers with Dy 16";
          b = good_bank(FFT_8K, GI_1_16, 12, 1'b0);
          b.ext = 1'b1;
          b.dx = int'(DX_6);
          b.dy = int'(DY_16);
          acq_s2 = S2_8K;
          acq_fft = FFT_8K;
          acq_gi = GI_1_16;
          acq_first = 1;
          first = acq_first + 4;
          taken = 1'b0;
        end
        default: begin
          tb_log::section = "late commit, Dy 16 on the last P2 symbol";
          b = good_bank(FFT_2K, GI_1_128, 40, 1'b1);
          b.dx = int'(DX_6);
          b.dy = int'(DY_16);
          first = n_p2_for(FFT_2K) - 1;
          taken = 1'b1;
        end
      endcase
      host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
      clocks(4);
      m_on = 1'b0;
      m_frame_next = 0;
      m_seq = 0;
      wq.delete();
      commit_expect(good_bank(FFT_8K, GI_1_32, 20, 1'b0), 0);
      host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
      clocks(4);
      m_samp = m_samp + 64'd100000;
      acquire(acq_s2, acq_fft, acq_gi, acq_first, 1'b0, acq_miso);
      hold_offer(first - 1);
      m_take_after = 1;
      commit_expect(b, 0);
      ready_hold_sym = -1;
      ticks(2);
      rd_status(status);
      check(((status & tb_header::get("ZB_STATUS_ACTIVE_VALID"
            )) != 0) == taken && ((status & tb_header::get("ZB_STATUS_PARAM_NEEDED"
            )) == 0) == taken, $sformatf(
            "commit from symbol %0d %s", first, taken ? "not taken" : "taken in the frame"));
      if (taken) begin
        ticks_until_p1(p1_start, 60);
        tick_one(d, start);
        p1_send({2'b00, acq_miso}, acq_s2, 1'b1, p1_start + 32'd2048);
        expect_state(int'(FS_TRACK), "after the frame on the bank");
      end
    end

    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // A stop while the resumed grid of a failed trial waits for its answer
  // must not leave the next acquisition taken as a resumed grid.
  task automatic test_restore_stop();
    logic [31:0] p1_end;
    logic [31:0] frames;
    int int_before;

    tb_log::section = "stop before a resumed grid";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    m_learned = -1;
    wq.delete();
    commit_expect(good_bank(FFT_8K, GI_1_32, 20, 1'b0), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    acquire(S2_2K, FFT_2K, GI_1_128, 2);
    ticks(12);
    p1_end = 32'(m_samp) + 32'd700;
    anchor_start(p1_end, 0, 1'b1);
    ticks(1);
    m_on = 1'b0;
    p1_send(3'd0, S2_2K, 1'b0, p1_end);
    expect_state(int'(FS_GUARD), "waiting for the resumed grid");
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    host.rd(reg_addr("ZB_REG_CNT_FRAMES"), frames);
    int_before = n_int;
    m_samp = m_samp + 64'd100000;
    acquire(S2_2K, FFT_2K, GI_1_128, 0);
    check(n_int == int_before + 1, "no integer offset after the stop");
    expect_cnt("FRAMES", int'(frames) + 1);
    ticks(4);
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // ===========================================================================
  // Frame length learned at a trial
  // ===========================================================================
  task automatic test_learned();
    logic [31:0] status;
    logic [31:0] p1_start;
    logic [31:0] p1_end;
    logic [31:0] start;
    logic [31:0] slot_p1;
    logic [31:0] needed;
    logic [31:0] frames;
    zb_sym_desc_t d;
    int len;
    int slot;
    int acq_before;
    int anchor_before;

    tb_log::section = "learned frame length";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    m_learned = -1;
    wq.delete();
    host.wr(reg_addr("ZB_REG_ACQ"), 32'h304);
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    // a committed 8K bank leaves every 2K frame without parameters
    commit_expect(good_bank(FFT_8K, GI_1_32, 20, 1'b0), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    check_shadow = 1'b1;
    acquire(S2_2K, FFT_2K, GI_1_128, 2);

    // 8 P2 and 10 data symbols, so each P1 starts at the slot of symbol 18.
    // A trial that windows P2 symbol 0 learns nothing, one that starts at
    // symbol 1 learns the length.
    len = n_p2_for(FFT_2K) + 10;
    for (int t = 0; t < 2; t++) begin
      slot_p1 = '0;
      do begin
        tick_one(d, start);
        if (int'(d.sym_idx) == len) slot_p1 = start;
      end while (int'(d.sym_idx) != len + 1);
      // the peak lies 3 samples off the slot, so the trial keeps the grid
      p1_end = slot_p1 + 32'd2048 + 32'd3;
      anchor_start(p1_end, t, 1'b1, slot_p1 + 32'd2048);
      slot   = 2048 + guard_samples(FFT_2K, GI_1_128);
      m_samp = longint'(slot_p1) + 64'd2048 + longint'(t * slot);
      ticks(1);
      if (t == 0) begin
        // a stronger peak on the same boundary keeps the trial, and the
        // result must then carry its end
        anchor_before = n_anchor;
        acq_before    = n_acq;
        peak_send(p1_end + 32'd5);
        check(n_anchor == anchor_before && n_acq == acq_before && fft_hold,
              "trial restarted by a stronger peak on its boundary");
        p1_send(3'd0, S2_2K, 1'b1, p1_end);
        check(fft_hold, "result of the replaced peak resolved the trial");
        p1_end = p1_end + 32'd5;
      end
      p1_send(3'd0, S2_2K, 1'b1, p1_end);
      check(!fft_hold, "FFT held after the trial decode");
    end
    p1_end = slot_p1 + 32'd2048;
    m_learned = len;

    // the next frame keeps the grid across a P1 slot at the learned length
    host.rd(reg_addr("ZB_REG_CNT_PARAM_NEEDED"), needed);
    host.rd(reg_addr("ZB_REG_CNT_FRAMES"), frames);
    ticks_until_p1(p1_start, len + 2);
    check(p1_start == p1_end + 32'(len * (2048 + guard_samples(FFT_2K, GI_1_128))), $sformatf(
          "learned P1 slot at %0d, expected %0d",
          p1_start,
          p1_end + 32'(len * (2048 + guard_samples(
              FFT_2K, GI_1_128
          )))
          ));
    expect_cnt("PARAM_NEEDED", int'(needed) + 1);
    expect_cnt("FRAMES", int'(frames) + 1);
    tick_one(d, start);
    check(d.slot == SLOT_P2 && d.sym_idx == 0, "P2 symbol 0 not sequenced after the learned slot");
    check(fft_hold, "FFT not held after the learned P1 slot");
    anchor_before = n_anchor;
    acq_before = n_acq;
    peak_send(p1_start + 32'd2048 - 32'd6);
    check(n_anchor == anchor_before, "trial started at the learned P1 slot");
    p1_send(3'd0, S2_2K, 1'b1, p1_start + 32'd2048 - 32'd6);
    check(!fft_hold && n_acq == acq_before, "P1 at the learned slot not confirmed");
    expect_state(int'(FS_TRACK), "after the P1 at the learned slot");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_PARAM_NEEDED")) != 0 && (status & tb_header::get(
          "ZB_STATUS_LOCK")) != 0, "state after the learned slot");

    tb_log::section = "learned length, P1 off the slot";
    ticks_until_p1(p1_start, len + 2);
    tick_one(d, start);
    m_on = 1'b0;
    m_learned = -1;
    acq_before = n_acq;
    p1_send(3'd0, S2_2K, 1'b1, p1_start + 32'd2048 + 32'(guard_samples(FFT_2K, GI_1_128
            ) + P1TimingErr + 1));
    check(n_acq == acq_before + 1, "P1 off the learned slot did not re-time");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "re-time dropped the lock");
    m_samp = 64'(p1_start) + 64'd2048 + 64'd100;
    model_start(0);
    guard_send(1'b1, GI_1_128, 32'(m_samp), 0);
    ticks(len + 4);

    check_shadow = 1'b0;
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // ===========================================================================
  // Window control and tracking status
  // ===========================================================================
  task automatic win_pulse(input bit lost, input bit done, input bit aborted);
    @(negedge clk);
    win_stat.lost          = lost;
    win_stat.profile_done  = done;
    win_stat.profile_abort = aborted;
    @(negedge clk);
    win_stat.lost          = 1'b0;
    win_stat.profile_done  = 1'b0;
    win_stat.profile_abort = 1'b0;
    clocks(2);
  endtask

  task automatic slip_pulse(input logic signed [7:0] offset);
    @(negedge clk);
    track_stat.int_slip = 1'b1;
    track_stat.int_off  = offset;
    @(negedge clk);
    track_stat.int_slip = 1'b0;
    track_stat.int_off  = 8'sd55;
    clocks(2);
  endtask

  task automatic test_status();
    logic [31:0] status;
    tb_log::section = "window and tracking settings";
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), '1);
    check(
        cfg.dp_interval == 8'd8 && cfg.dp_threshold == 16'h0800 && cfg.loss_syms == 8'd2 &&
              cfg.loss_threshold == 16'h2400,
        "delay-profile and loss settings after reset");
    host.wr(reg_addr("ZB_REG_DP_CFG"), 32'hABCD_1234);
    host.rd_chk(reg_addr("ZB_REG_DP_CFG"), 32'hABCD_0034, '1, "DP_CFG");
    check(cfg.dp_interval == 8'h34 && cfg.dp_threshold == 16'hABCD, "DP_CFG on cfg_o");
    host.wr(reg_addr("ZB_REG_DP_CFG"), 32'h0000_0011, 4'b0001);
    host.rd_chk(reg_addr("ZB_REG_DP_CFG"), 32'hABCD_0011, '1, "DP_CFG byte strobe");
    host.wr(reg_addr("ZB_REG_LOSS_CFG"), 32'h1357_FF02);
    host.rd_chk(reg_addr("ZB_REG_LOSS_CFG"), 32'h1357_0002, '1, "LOSS_CFG");
    check(cfg.loss_syms == 8'h02 && cfg.loss_threshold == 16'h1357, "LOSS_CFG on cfg_o");
    host.wr(reg_addr("ZB_REG_LOSS_CFG"), 32'h2468_0000, 4'b1100);
    check(cfg.loss_syms == 8'h02 && cfg.loss_threshold == 16'h2468, "LOSS_CFG byte strobes");
    host.wr(reg_addr("ZB_REG_DP_CFG"), tb_header::get("ZB_DP_CFG_RESET"));
    host.wr(reg_addr("ZB_REG_LOSS_CFG"), tb_header::get("ZB_LOSS_CFG_RESET"));

    tb_log::section = "window and tracking status";
    @(negedge clk);
    win_stat.fine_timing  = -16'sd5;
    win_stat.frac_off     = 16'sh1234;
    win_stat.guard_metric = 16'h4321;
    win_stat.path_first   = -16'sd12;
    win_stat.path_last    = 16'sd40;
    track_stat.int_off    = -8'sd2;
    clocks(2);
    host.rd_chk(reg_addr("ZB_REG_WIN_TIMING"), 32'h1234_FFFB, '1, "WIN_TIMING");
    host.rd_chk(reg_addr("ZB_REG_WIN_METRIC"), 32'h0000_4321, '1, "WIN_METRIC");
    host.rd_chk(reg_addr("ZB_REG_WIN_PATHS"), 32'h0028_FFF4, '1, "WIN_PATHS");
    host.rd_chk(reg_addr("ZB_REG_TRACK_STAT"), 0, '1, "TRACK_STAT without a slip report");
    host.wr_err(reg_addr("ZB_REG_WIN_TIMING"), 0);
    host.wr_err(reg_addr("ZB_REG_WIN_METRIC"), 0);
    host.wr_err(reg_addr("ZB_REG_WIN_PATHS"), 0);
    host.wr_err(reg_addr("ZB_REG_TRACK_STAT"), 0);
    host.rd_chk(reg_addr("ZB_REG_WIN_METRIC"), 32'h0000_4321, '1, "WIN_METRIC after a write");

    // slips and profiles are counted and flagged, the state machine stays idle
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_INT_SLIP"));
    slip_pulse(-8'sd2);
    slip_pulse(8'sd3);
    host.rd_chk(reg_addr("ZB_REG_TRACK_STAT"), 32'h0000_0003, '1, "TRACK_STAT after a slip");
    slip_pulse(-8'sd7);
    host.rd_chk(reg_addr("ZB_REG_TRACK_STAT"), 32'h0000_00F9, '1, "TRACK_STAT negative offset");
    expect_cnt("INT_SLIP", 3);
    check(irq, "INT_SLIP did not raise irq");
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_INT_SLIP"));
    clocks(1);
    check(!irq, "irq high after INT_SLIP was cleared");
    win_pulse(1'b0, 1'b1, 1'b0);
    win_pulse(1'b0, 1'b1, 1'b1);
    expect_cnt("PROFILES", 2);
    expect_cnt("PROFILE_ABORT", 1);
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_LOSS"));
    win_pulse(1'b1, 1'b0, 1'b0);
    expect_cnt("LOSS", 1);
    check(irq, "LOSS did not raise irq");
    expect_state(int'(FS_IDLE), "after a loss while stopped");
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_LOSS"), tb_header::get(
                "ZB_IRQ_LOSS") | tb_header::get("ZB_IRQ_INT_SLIP"), "LOSS sticky bit alone");

    // the copies hold through a soft reset and its reports are not counted
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    @(negedge clk);
    win_stat.guard_metric = 16'h0777;
    win_stat.path_last    = 16'sd99;
    slip_pulse(8'sd9);
    win_pulse(1'b1, 1'b1, 1'b1);
    host.rd_chk(reg_addr("ZB_REG_WIN_METRIC"), 32'h0000_4321, '1, "WIN_METRIC in soft reset");
    host.rd_chk(reg_addr("ZB_REG_TRACK_STAT"), 32'h0000_00F9, '1, "TRACK_STAT in soft reset");
    expect_cnt("INT_SLIP", 3);
    expect_cnt("LOSS", 1);
    expect_cnt("PROFILES", 2);
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    host.rd_chk(reg_addr("ZB_REG_WIN_PATHS"), 32'h0063_FFF4, '1, "WIN_PATHS after the soft reset");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) == 0, "FEF shown while stopped");
    win_stat   = '0;
    track_stat = '0;
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), 0);
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), '1);
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    host.errors_expected = 0;
  endtask

  // ===========================================================================
  // Loss reported by window control
  // ===========================================================================
  task automatic test_loss();
    logic [31:0] status;
    logic [31:0] p1_start;
    logic [31:0] start;
    zb_sym_desc_t d;
    int stop_before;
    int drop_before;
    int eof_before;
    int frac_before;

    tb_log::section = "loss in TRACK";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    host.wr(reg_addr("ZB_REG_ACQ"), 32'h304);
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), '1);
    commit_expect(good_bank(FFT_8K, GI_1_32, 6, 1'b0), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    acquire(S2_8K, FFT_8K, GI_1_32, 0);
    ticks(3);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "no lock before the loss");
    stop_before = n_stop;
    drop_before = n_drop;
    eof_before = n_eof;
    m_on = 1'b0;
    win_pulse(1'b1, 1'b0, 1'b0);
    expect_state(int'(FS_SEARCH), "after a loss in TRACK");
    check(n_stop == stop_before + 1 && n_drop == drop_before + 1 && n_eof == eof_before + 1,
          "loss did not end the frame and stop the timer");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) == 0, "lock kept after a loss");
    host.rd_chk(reg_addr("ZB_REG_IRQ_STATUS"), tb_header::get("ZB_IRQ_LOSS") | tb_header::get(
                "ZB_IRQ_LOCK_LOST"), tb_header::get("ZB_IRQ_LOSS") | tb_header::get(
                "ZB_IRQ_LOCK_LOST") | tb_header::get("ZB_IRQ_P1_MISS"), "loss interrupts");
    expect_cnt("LOSS", 1);
    expect_cnt("P1_MISS", 0);
    check(search_en, "no P1 search after a loss");

    tb_log::section = "loss outside TRACK";
    stop_before = n_stop;
    win_pulse(1'b1, 1'b0, 1'b0);
    expect_state(int'(FS_SEARCH), "after a loss in SEARCH");
    expect_cnt("LOSS", 2);
    frac_before = n_frac;
    p1_send(3'd0, S2_8K, 1'b1, 32'(m_samp));
    expect_state(int'(FS_GUARD), "after a T2 P1");
    check(n_frac == frac_before + 1, "P1 fraction after a loss not taken");
    win_pulse(1'b1, 1'b0, 1'b0);
    expect_state(int'(FS_GUARD), "after a loss in GUARD");
    check(n_stop == stop_before, "loss outside TRACK stopped the timer");
    expect_cnt("LOSS", 3);
    m_samp = m_samp + 64'd7;
    model_start(0);
    guard_send(1'b1, GI_1_32, 32'(m_samp), 0);
    ticks(2);

    tb_log::section = "loss in a FEF";
    ticks_until_p1(p1_start);
    tick_one(d, start);
    m_on = 1'b0;
    p1_send(3'd2, S2_8K, 1'b1, p1_start + 32'd2048);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) != 0, "FEF not shown");
    win_pulse(1'b1, 1'b0, 1'b0);
    expect_state(int'(FS_TRACK), "after a loss in a FEF");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_LOCK")) != 0, "lock lost by a loss in a FEF");
    expect_cnt("LOSS", 4);

    tb_log::section = "loss with a P1 result";
    m_samp = m_samp + 64'd40000;
    m_frame_next = m_frame;
    acquire(S2_8K, FFT_8K, GI_1_32, 0, 1'b1);
    ticks(2);
    m_on = 1'b0;
    // the P1 result is judged one clock after it arrives, together with the loss
    @(negedge clk);
    p1_valid   = 1'b1;
    p1.s1      = 3'd0;
    p1.s2      = S2_2K;
    p1.ok      = 1'b1;
    p1.end_idx = 32'(m_samp) + 32'd20000;
    @(negedge clk);
    p1_valid      = 1'b0;
    win_stat.lost = 1'b1;
    @(negedge clk);
    win_stat.lost = 1'b0;
    clocks(4);
    expect_state(int'(FS_SEARCH), "loss and a new-mode P1 in one cycle");
    expect_cnt("LOSS", 5);

    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // ===========================================================================
  // FEF intervals of the bank's length
  // ===========================================================================
  task automatic fef_start(input logic [31:0] p1_start, input int fef_len,
                           output logic [31:0] next_end);
    int stop_before;
    int drop_before;
    int eof_before;
    int int_before;
    int anchor_before;
    logic [31:0] status;
    logic [31:0] frames;
    logic [31:0] fefs;
    stop_before   = n_stop;
    drop_before   = n_drop;
    eof_before    = n_eof;
    int_before    = n_int;
    anchor_before = n_anchor;
    host.rd(reg_addr("ZB_REG_CNT_FRAMES"), frames);
    host.rd(reg_addr("ZB_REG_CNT_FEF"), fefs);
    m_on = 1'b0;
    p1_send(3'd2, S2_8K, 1'b1, p1_start + 32'd2048 + 32'd3);
    next_end = p1_start + 32'd2048 + 32'(fef_len);
    check(n_anchor == anchor_before + 1 && last_anchor_end == next_end, $sformatf(
          "FEF anchor at %0d, expected %0d", last_anchor_end, next_end));
    check(last_anchor_fft == m_fft && last_anchor_guard == m_gi, "FEF anchor mode");
    check(last_anchor_keep, "the FEF anchor does not keep the placement");
    check(n_stop == stop_before + 1 && n_drop == drop_before + 1 && n_eof == eof_before,
          "FEF stop, drop and end of frame");
    expect_state(int'(FS_GUARD), "at the FEF anchor");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) != 0 && (status & tb_header::get(
          "ZB_STATUS_LOCK")) != 0 && (status & tb_header::get("ZB_STATUS_ACTIVE_VALID")) != 0,
          "FEF, lock or bank");
    expect_cnt("FEF", int'(fefs) + 1);
    m_samp = longint'(next_end);
    m_frame_next--;
    model_start(0);
    guard_send(1'b1, m_gi, next_end, 0);
    check(n_int == int_before, "integer offset applied at the FEF anchor");
    expect_state(int'(FS_TRACK), "after the FEF anchor");
    check(search_en && !frac_en, "P1 search during the FEF");
    expect_cnt("FRAMES", int'(frames));
    expect_cnt("PARAM_NEEDED", 0);
  endtask

  task automatic test_fef();
    logic [31:0] status;
    logic [31:0] p1_start;
    logic [31:0] next_end;
    logic [31:0] start;
    zb_sym_desc_t d;
    bank_prog_t b;
    int acq_before;
    int fef_len;

    tb_log::section = "timed FEF";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    host.wr(reg_addr("ZB_REG_ACQ"), 32'h304);
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), '1);
    b = good_bank(FFT_8K, GI_1_32, 6, 1'b0);
    fef_len = 20000;
    b.fef_len = fef_len;
    commit_expect(b, 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;
    acquire(S2_8K, FFT_8K, GI_1_32, 0);
    ticks_until_p1(p1_start);
    tick_one(d, start);
    check(fft_hold, "FFT not held after the P1 slot");
    fef_start(p1_start, fef_len, next_end);

    // the T2 P1 at the end of the FEF confirms the frame that follows it
    tick_one(d, start);
    check(d.slot == SLOT_P2 && d.sym_idx == 0 && start == next_end,
          "first slot after the FEF is not P2 symbol 0 at the predicted P1 end");
    check(fft_hold, "FFT not held after the FEF");
    p1_send(3'd0, S2_8K, 1'b1, next_end - 32'd4);
    check(!fft_hold, "FFT held after the P1 that ends the FEF");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) == 0 && (status & tb_header::get(
          "ZB_STATUS_LOCK")) != 0, "FEF or lock after its P1");
    expect_state(int'(FS_TRACK), "after the FEF");
    expect_cnt("P1_MISS", 0);

    tb_log::section = "timed FEF, next P1 missing";
    ticks_until_p1(p1_start);
    tick_one(d, start);
    fef_start(p1_start, fef_len, next_end);
    tick_one(d, start);
    wait_deadline(1'b1);
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) == 0, "FEF kept after a missing P1");
    expect_state(int'(FS_TRACK), "after a missing P1 after the FEF");

    tb_log::section = "timed FEF, FEF after FEF";
    ticks_until_p1(p1_start);
    tick_one(d, start);
    fef_start(p1_start, fef_len, next_end);
    tick_one(d, start);
    // the second FEF P1 starts where the T2 P1 was expected
    fef_start(next_end - 32'd2048, fef_len, next_end);
    tick_one(d, start);
    p1_send(3'd0, S2_8K, 1'b1, next_end);
    expect_state(int'(FS_TRACK), "after two FEFs");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) == 0, "FEF kept after two FEFs");

    tb_log::section = "timed FEF, next P1 outside the window";
    ticks_until_p1(p1_start);
    tick_one(d, start);
    fef_start(p1_start, fef_len, next_end);
    tick_one(d, start);
    acq_before = n_acq;
    m_on = 1'b0;
    p1_send(3'd0, S2_8K, 1'b1, next_end + 32'(guard_samples(FFT_8K, GI_1_32) + P1TimingErr + 1));
    check(n_acq == acq_before + 1, "P1 outside the window after a FEF kept the grid");
    rd_status(status);
    check((status & tb_header::get("ZB_STATUS_FEF")) == 0 && (status & tb_header::get(
          "ZB_STATUS_LOCK")) == 0, "FEF or lock after a restart");
    guard_send(1'b0, GI_1_32, 0, 0);
    expect_state(int'(FS_SEARCH), "after the restart failed");

    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // ===========================================================================
  // Modes outside the build
  // ===========================================================================
  task automatic test_unsupported();
    logic [31:0] status;
    logic [31:0] p1_start;
    logic [31:0] start;
    zb_sym_desc_t d;
    int acq_before;
    int expected;

    tb_log::section = "unsupported modes";
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_SOFT_RST"));
    clocks(4);
    m_on = 1'b0;
    m_frame_next = 0;
    m_seq = 0;
    wq.delete();
    host.wr(reg_addr("ZB_REG_ACQ"), 32'h304);
    host.wr(reg_addr("ZB_REG_CNT_CLEAR"), tb_header::get("ZB_CNT_CLEAR_ALL"));
    host.wr(reg_addr("ZB_REG_IRQ_STATUS"), '1);
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_UNSUPPORTED"));
    commit_expect(good_bank(FFT_8K, GI_1_32, 6, 1'b0), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    clocks(4);
    m_samp = m_samp + 64'd100000;
    ready_enable = 1'b1;

    // SEARCH: a 32K P1 and a MISO P1
    acq_before = n_acq;
    p1_send(3'd0, S2_32K, 1'b1, 32'(m_samp));
    p1_send(3'd1, S2_8K, 1'b1, 32'(m_samp) + 32'd100);
    expected = BuildLarge ? 0 : 2;
    expect_cnt("UNSUPPORTED", expected);
    check(irq == !BuildLarge, "UNSUPPORTED interrupt");
    check(n_acq == acq_before + (BuildLarge ? 1 : 0), "acquisition from an unsupported P1");
    if (BuildLarge) begin
      // the MISO P1 came during the guard search of the 32K one
      guard_send(1'b0, GI_1_32, 0, 0);
    end
    expect_state(int'(FS_SEARCH), "after the P1s");

    // TRACK: an unsupported P1 in the window is no P1 at all
    acquire(S2_8K, FFT_8K, GI_1_32, 0);
    ticks_until_p1(p1_start);
    tick_one(d, start);
    p1_send(3'd1, S2_32K, 1'b1, p1_start + 32'd2048);
    if (!BuildLarge) begin
      expected++;
      expect_cnt("UNSUPPORTED", expected);
      check(fft_hold, "unsupported P1 released the FFT");
      wait_deadline(1'b0);
      expect_state(int'(FS_TRACK), "after an unsupported P1 in the window");
      // GUARD: counted in every state
      p1_send(3'd0, S2_8K, 1'b1, 32'(m_samp) + 32'd50000);
      expect_state(int'(FS_GUARD), "restart from a P1 outside the window");
      p1_send(3'd1, S2_2K, 1'b1, 32'(m_samp) + 32'd60000);
      expected++;
      expect_cnt("UNSUPPORTED", expected);
      guard_send(1'b0, GI_1_32, 0, 0);
    end else begin
      expect_state(int'(FS_GUARD), "MISO 32K P1 in the Large build");
      expect_cnt("UNSUPPORTED", 0);
      guard_send(1'b0, GI_1_32, 0, 0);
    end
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), 0);
    host.wr(reg_addr("ZB_REG_CTRL"), 0);
    clocks(4);
    wq.delete();
  endtask

  // every register returns to its reset value, whatever was in flight
  task automatic test_hard_reset();
    logic [31:0] data;
    bit slverr;
    int waits;
    tb_log::section = "hard reset in traffic";
    host.wr(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_ALL"));
    host.wr(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RUN"));
    m_on = 1'b0;
    acquire(S2_8K, FFT_8K, GI_1_32, 0);
    ticks(3);
    check(plan_valid || wq.size() != 0, "no traffic before the reset");
    fork
      host.xfer(1'b1, reg_addr("ZB_REG_L1PRE"), 32'h55, 4'hF, data, slverr, waits);
      begin
        @(negedge clk);
        rst_async_n = 1'b0;
        clocks(3);
        check(!plan_valid && !search_en && !irq && !tbl_wr_valid && !apb_if.pready,
              "outputs during the reset");
        @(negedge clk);
        rst_async_n = 1'b1;
      end
    join
    check(!slverr && waits > 0, "transfer across the reset");
    host.rd_chk(reg_addr("ZB_REG_L1PRE"), 32'h55, '1, "write completed after the reset");
    host.rd_chk(reg_addr("ZB_REG_CTRL"), tb_header::get("ZB_CTRL_RESET"));
    host.rd_chk(reg_addr("ZB_REG_IRQ_MASK"), tb_header::get("ZB_IRQ_MASK_RESET"));
    host.rd_chk(reg_addr("ZB_REG_BANK_STATUS"), 0);
    host.rd_chk(reg_addr("ZB_REG_STATUS"), 0);
    host.rd_chk(reg_addr("ZB_REG_BANK_MODE"), 0);
    host.rd_chk(reg_addr("ZB_REG_MER_PTR"), 0);
    host.rd_chk(reg_addr("ZB_REG_CNT_FRAMES"), 0);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  string header_path;

  initial begin
    host           = new(apb_if);
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = '0;
    apb_if.pwdata  = '0;
    apb_if.pstrb   = '0;
    apb_if.pprot   = '0;
    p1_valid       = 1'b0;
    p1             = '0;
    peak_valid     = 1'b0;
    peak_end       = '0;
    guard_valid    = 1'b0;
    guard          = '0;
    tick_valid     = 1'b0;
    tick           = '0;
    overflow       = 1'b0;
    sat            = 1'b0;
    err_valid      = 1'b0;
    err            = '0;
    win_stat       = '0;
    track_stat     = '0;
    rst_async_n    = 1'b0;
    if (!$value$plusargs("header=%s", header_path)) header_path = "sw/zb_ofdm_regs.h";

    test_header();
    test_first_access();
    test_reset_values();
    test_header_map();
    test_rw();
    test_errors();
    test_tables();
    test_commit();
    test_irq_counters();
    test_status();
    test_mer();
    test_fsm();
    test_flush_hold();
    test_anchor();
    test_random();
    test_commit_length();
    test_learned();
    test_restore_stop();
    test_loss();
    test_fef();
    test_unsupported();
    test_hard_reset();

    tb_log::section = "end";
    check(n_frac_stray == 0, "frac_en without a P1 result");
    $display("%s build: %0d plan descriptors checked", BuildLarge ? "Large" : "Small", plan_count);
    if (tb_log::errors == 0) begin
      $display("TB RESULT: PASS frame");
      $finish;
    end else begin
      $display("TB RESULT: FAIL frame (%0d errors)", tb_log::errors);
      $fatal(1, "frame unit test failed");
    end
  end

  initial begin
    #50ms;
    $display("TB RESULT: FAIL frame (watchdog)");
    $fatal(1, "watchdog");
  end

endmodule
