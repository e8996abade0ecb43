// =============================================================================
// tb_p1_detect.sv : P1 detector unit testbench
// =============================================================================

module tb_p1_detect;

  import zb_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int ResetClocks = 5;
  localparam int TailClocks = 20000;
  localparam int MaxSamples = 1 << 20;

  logic                       clk;
  logic                       rst_n;
  zb_cfg_t                    cfg;
  logic                       tbl_wr_valid;
  zb_tbl_wr_t                 tbl_wr;
  logic                       in_valid;
  zb_in_sample_t              in_sample;
  logic          [RatioW-1:0] ratio;
  logic                       ratio_load;
  logic signed   [  NcoW-1:0] nco_freq;
  logic                       nco_load;
  logic                       cond_valid;
  zb_td_t                     cond_td;
  logic                       file_valid;
  zb_td_t                     file_td;
  logic                       use_cond;
  logic                       td_valid;
  zb_td_t                     td;
  logic                       search_en;
  logic                       frac_valid;
  logic                       peak_valid;
  logic          [ SidxW-1:0] peak_end;
  logic          [ SidxW-1:0] last_td_idx;
  logic signed   [PhaseW-1:0] frac;
  logic                       p1_valid;
  zb_p1_res_t                 p1;

  string                      dir;
  int                         results_fd;
  int                         td_fd;
  logic          [ SidxW-1:0] last_corr_idx;
  longint                     strobe_cycle  [MaxSamples];
  int                         sample_count;
  int                         spacing;
  int                         off_count;
  int                         reset_at;
  int                         off_first     [         $];
  int                         off_last      [         $];

  zb_input_cond u_cond (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_sample_i (in_sample),
      .ratio_i     (ratio),
      .ratio_load_i(ratio_load),
      .nco_freq_i  (nco_freq),
      .nco_load_i  (nco_load),
      .td_valid_o  (cond_valid),
      .td_o        (cond_td)
  );

  assign td_valid = use_cond ? cond_valid : file_valid;
  assign td       = use_cond ? cond_td : file_td;

  zb_aux_rsp_t aux_rsp;

  zb_p1_detect dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .tbl_wr_valid_i(tbl_wr_valid),
      .tbl_wr_i      (tbl_wr),
      .td_valid_i    (td_valid),
      .td_i          (td),
      .search_en_i   (search_en),
      .frac_valid_o  (frac_valid),
      .frac_o        (frac),
      .peak_valid_o  (peak_valid),
      .peak_end_o    (peak_end),
      .p1_valid_o    (p1_valid),
      .p1_o          (p1),
      .aux_req_i     ('0),
      .aux_rsp_o     (aux_rsp)
  );

  // nothing asks for the aux transform here, so it is never lent
  always @(posedge clk) begin
    if (rst_n && aux_rsp != '0) begin
      $error("aux transform lent without a request");
    end
  end

  // ===========================================================================
  // Clock and cycle count
  // ===========================================================================
  function automatic longint cycle();
    return longint'($time / (2 * HalfPeriod));
  endfunction

  initial begin
    clk = 1'b0;
    forever #HalfPeriod clk = !clk;
  end

  always_ff @(posedge clk) begin
    if (td_valid && td.idx < SidxW'(MaxSamples)) begin
      strobe_cycle[td.idx] <= cycle();
    end
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (rst_n && use_cond && cond_valid) begin
      int td_re;
      int td_im;
      td_re = int'($signed(cond_td.re));
      td_im = int'($signed(cond_td.im));
      $fdisplay(td_fd, "%0d %0d %0d %0d", cond_td.idx, td_re, td_im, cycle());
    end
    if (rst_n && frac_valid) begin
      $fdisplay(results_fd, "FRAC %0d %0d", cycle(), frac);
    end
    if (td_valid) begin
      last_td_idx <= td.idx;
    end
    if (rst_n && peak_valid) begin
      $fdisplay(results_fd, "PEAK %0d %0d %0d", cycle(), peak_end, last_td_idx);
    end
    if (rst_n && p1_valid) begin
      longint last_b;
      int int_off;
      int frac_off;
      int_off  = int'($signed(p1.int_off));
      frac_off = int'($signed(p1.frac_off));
      last_b   = (p1.end_idx >= 1 && p1.end_idx <= MaxSamples) ? strobe_cycle[p1.end_idx-1] : 0;
      $fdisplay(results_fd, "P1 %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle(), p1.end_idx,
                p1.s1, p1.s2, int_off, frac_off, p1.metric, p1.ok, cycle() - last_b,
                dut.corr_valid ? dut.corr_idx : last_corr_idx + 1);
    end
    // the first correlator sample that the search sees after the result
    if (dut.corr_valid) begin
      last_corr_idx <= dut.corr_idx;
    end
  end


  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic load_tables();
    int fd;
    logic [3:0] id;
    logic [TblAddrW-1:0] addr;
    logic [31:0] data;
    fd = $fopen({dir, "/tables.hex"}, "r");
    if (fd == 0) $fatal(1, "no tables.hex in %s", dir);
    while ($fscanf(
        fd, "%h %h %h", id, addr, data
    ) == 3) begin
      @(posedge clk);
      tbl_wr_valid <= 1'b1;
      tbl_wr.tbl   <= zb_tbl_e'(id);
      tbl_wr.bank  <= 1'b0;
      tbl_wr.addr  <= addr;
      tbl_wr.data  <= data;
    end
    @(posedge clk);
    tbl_wr_valid <= 1'b0;
    $fclose(fd);
  endtask

  function automatic logic search_allowed(int index);
    for (int k = 0; k < off_first.size(); k++) begin
      if (index >= off_first[k] && index <= off_last[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    int fd;
    int stim_fd;
    logic [MetricW-1:0] threshold;
    logic [MetricW-1:0] s_threshold;
    logic [5:0] range;
    int cond_mode;
    int load_count;
    int load_at[$];
    logic [RatioW-1:0] load_ratio[$];
    logic [NcoW-1:0] load_nco[$];
    logic [RatioW-1:0] ratio_word;
    logic [NcoW-1:0] nco_word;
    int word;
    int first;
    int last;
    int index;

    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "+dir=<case directory> is required");
    fd = $fopen({dir, "/config.txt"}, "r");
    if (fd == 0) $fatal(1, "no config.txt in %s", dir);
    void'($fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d",
        sample_count,
        spacing,
        threshold,
        s_threshold,
        range,
        cond_mode,
        reset_at,
        off_count,
        load_count
    ));
    for (int k = 0; k < off_count; k++) begin
      void'($fscanf(fd, "%d %d", first, last));
      off_first.push_back(first);
      off_last.push_back(last);
    end
    for (int k = 0; k < load_count; k++) begin
      void'($fscanf(fd, "%d %d %d", first, ratio_word, nco_word));
      load_at.push_back(first);
      load_ratio.push_back(ratio_word);
      load_nco.push_back(nco_word);
    end
    $fclose(fd);

    results_fd = $fopen({dir, "/results.txt"}, "w");
    td_fd = $fopen({dir, "/td.txt"}, "w");
    cfg = '0;
    cfg.p1_threshold = threshold;
    cfg.s_threshold = s_threshold;
    cfg.p1_range = range;
    use_cond = (cond_mode != 0);
    tbl_wr_valid = 1'b0;
    tbl_wr = '0;
    in_valid = 1'b0;
    in_sample = '0;
    ratio = '0;
    ratio_load = 1'b0;
    nco_freq = '0;
    nco_load = 1'b0;
    file_valid = 1'b0;
    file_td = '0;
    search_en = 1'b0;
    rst_n = 1'b0;
    repeat (ResetClocks) @(posedge clk);
    rst_n <= 1'b1;
    load_tables();

    stim_fd = $fopen({dir, "/stimulus.hex"}, "r");
    if (stim_fd == 0) $fatal(1, "no stimulus.hex in %s", dir);
    index = 0;
    for (int n = 0; n < sample_count; n++) begin
      void'($fscanf(stim_fd, "%h", word));
      // a reset in mid-traffic, with the next sample in the first clock after it
      if (n == reset_at) begin
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (ResetClocks) @(posedge clk);
        index = 0;
      end
      // steering loads take effect at the next input strobe
      if (use_cond && load_at.size() > 0 && load_at[0] == n) begin
        @(posedge clk);
        ratio      <= load_ratio.pop_front();
        nco_freq   <= load_nco.pop_front();
        ratio_load <= 1'b1;
        nco_load   <= 1'b1;
        void'(load_at.pop_front());
        @(posedge clk);
        ratio_load <= 1'b0;
        nco_load   <= 1'b0;
      end
      if (n != reset_at) @(posedge clk);
      rst_n     <= 1'b1;
      search_en <= search_allowed(n);
      if (use_cond) begin
        in_valid     <= 1'b1;
        in_sample.re <= InW'(word);
        in_sample.im <= InW'(word >> InW);
      end else begin
        file_valid  <= 1'b1;
        file_td.re  <= TdW'(word);
        file_td.im  <= TdW'(word >> TdW);
        file_td.idx <= SidxW'(index);
      end
      index++;
      @(posedge clk);
      in_valid   <= 1'b0;
      file_valid <= 1'b0;
      repeat (spacing - 2) @(posedge clk);
    end
    $fclose(stim_fd);
    repeat (TailClocks) @(posedge clk);
    $fclose(results_fd);
    $fclose(td_fd);
    $finish;
  end

endmodule
