// =============================================================================
// zb_p1_aux.sv : four-bank 1K aux transform and bin reads
// =============================================================================

module zb_p1_aux
  import zb_pkg::*;
  import zb_fft_pkg::SmpW;
  import zb_fft_pkg::TwW;
  import zb_fft_pkg::ShiftW;
  import zb_fft_pkg::Log2W;
  import zb_fft_pkg::PassW;
#(
    localparam int Log2N = 10
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // part A, two positions per beat
    input  logic                              clr_i,
    // abandon the transform, butterflies in flight still drain
    input  logic                              flush_i,
    input  logic                              load_valid_i,
    input  logic        [Log2N-1:0]           load_pos_i,
    input  logic signed [      1:0][SmpW-1:0] load_re_i,
    input  logic signed [      1:0][SmpW-1:0] load_im_i,
    // transform
    input  logic                              start_i,
    output logic                              done_o,
    output logic                              busy_o,
    // bin reads, natural order index, two clocks of latency
    input  logic                              rd_valid_i,
    input  logic        [Log2N-1:0]           rd_bin_i,
    output logic                              rd_valid_o,
    output logic signed [ SmpW-1:0]           rd_re_o,
    output logic signed [ SmpW-1:0]           rd_im_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int Banks = 4;
  localparam int BankSelW = 2;
  localparam int Depth = (1 << Log2N) / Banks;
  localparam int BankAW = $clog2(Depth);
  localparam int WordW = 2 * SmpW;
  localparam int Passes = Log2N / 2;
  localparam int BflyCount = (1 << Log2N) / 4;
  localparam int BflyW = Log2N - 2;
  localparam int BflyLatency = 4;
  // issue to write-back: address 1, bank read 1, crossbar 1, butterfly 4
  localparam int WriteStep = 3 + BflyLatency;
  localparam int Drain = WriteStep + 1;
  localparam int DrainW = $clog2(Drain + 1);
  localparam int MagW = SmpW - 1;
  localparam int MagLenW = $clog2(MagW + 1);
  localparam int BfpKeep = 12;

  typedef logic [Log2N-1:0] pos_t;

  function automatic logic [BankSelW-1:0] bank_of(input pos_t pos);
    logic [BankSelW-1:0] bank;
    bank = '0;
    for (int d = 0; d < Log2N / 2; d++) begin
      bank = bank ^ pos[2*d+:2];
    end
    return bank;
  endfunction

  // bin f sits at the base-4 digit reversal of f
  function automatic pos_t pos_of_bin(input pos_t bin);
    pos_t pos;
    for (int d = 0; d < Log2N / 2; d++) begin
      pos[Log2N-2-2*d+:2] = bin[2*d+:2];
    end
    return pos;
  endfunction

  function automatic logic [MagW-1:0] magnitude_bits(input logic signed [SmpW-1:0] value);
    return MagW'(value ^ {SmpW{value[SmpW-1]}});
  endfunction

  function automatic logic [ShiftW-1:0] pass_shift(input logic [MagW-1:0] block_or);
    logic [MagLenW-1:0] length;
    length = '0;
    for (int b = 0; b < MagW; b++) begin
      if (block_or[b]) begin
        length = MagLenW'(b + 1);
      end
    end
    return (length > MagLenW'(BfpKeep)) ? ShiftW'(length - MagLenW'(BfpKeep)) : '0;
  endfunction

  // ===========================================================================
  // Transform sequencing
  // ===========================================================================
  typedef enum logic [1:0] {
    AUX_IDLE,
    AUX_ISSUE,
    AUX_DRAIN
  } aux_state_e;

  aux_state_e state_q;
  logic [PassW-1:0] pass_q;
  logic [BflyW-1:0] bfly_q;
  logic [DrainW-1:0] drain_q;
  logic issue;
  logic last_pass;
  logic done_q;

  assign issue     = (state_q == AUX_ISSUE);
  assign last_pass = (pass_q == PassW'(Passes - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AUX_IDLE;
      pass_q  <= '0;
      bfly_q  <= '0;
      drain_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        AUX_IDLE: begin
          if (start_i) begin
            state_q <= AUX_ISSUE;
            pass_q  <= '0;
            bfly_q  <= '0;
          end
        end
        AUX_ISSUE: begin
          bfly_q <= bfly_q + 1'b1;
          if (bfly_q == BflyW'(BflyCount - 1)) begin
            state_q <= AUX_DRAIN;
            drain_q <= DrainW'(Drain);
          end
        end
        default: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == DrainW'(1)) begin
            if (last_pass) begin
              state_q <= AUX_IDLE;
              done_q  <= 1'b1;
            end else begin
              state_q <= AUX_ISSUE;
              pass_q  <= pass_q + 1'b1;
            end
          end
        end
      endcase
      if (flush_i) begin
        state_q <= AUX_IDLE;
        done_q  <= 1'b0;
      end
    end
  end

  assign done_o = done_q;
  assign busy_o = (state_q != AUX_IDLE);

  // ===========================================================================
  // Butterfly addresses and twiddles
  // ===========================================================================
  logic addr_valid;
  logic [Log2N-1:0] idx[4];
  logic [Log2N-1:0] tw_idx[3];
  logic radix2;

  zb_fft_addr #(
      .Log2Max(Log2N)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .log2n_i    (Log2W'(Log2N)),
      .pass_i     (pass_q),
      .bfly_i     (bfly_q),
      .out_valid_o(addr_valid),
      .idx_o      (idx),
      .tw_idx_o   (tw_idx),
      .radix2_o   (radix2)
  );

  logic signed [TwW-1:0] tw_re[3];
  logic signed [TwW-1:0] tw_im[3];

  for (genvar k = 0; k < 3; k++) begin : g_twiddle
    zb_fft_twiddle #(
        .Log2Max(Log2N)
    ) u_twiddle (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .idx_i  (tw_idx[k]),
        .tw_re_o(tw_re[k]),
        .tw_im_o(tw_im[k])
    );
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  logic [Banks-1:0] bank_rd_en;
  logic [Banks-1:0][BankAW-1:0] bank_rd_addr;
  logic [Banks-1:0][WordW-1:0] bank_rd_data;
  logic [Banks-1:0] bank_wr_en;
  logic [Banks-1:0][BankAW-1:0] bank_wr_addr;
  logic [Banks-1:0][WordW-1:0] bank_wr_data;

  for (genvar k = 0; k < Banks; k++) begin : g_bank
    zb_ram_2p #(
        .Depth(Depth),
        .Width(WordW)
    ) u_bank (
        .clk_i    (clk_i),
        .wr_en_i  (bank_wr_en[k]),
        .wr_addr_i(bank_wr_addr[k]),
        .wr_data_i(bank_wr_data[k]),
        .rd_en_i  (bank_rd_en[k]),
        .rd_addr_i(bank_rd_addr[k]),
        .rd_data_o(bank_rd_data[k])
    );
  end

  // ===========================================================================
  // Read side: butterfly inputs or one bin
  // ===========================================================================
  logic [3:0][BankSelW-1:0] rd_bank;
  logic [3:0][BankSelW-1:0] rd_bank_q;
  logic bfly_rd_q;
  pos_t bin_pos;
  logic [BankSelW-1:0] bin_bank_q;
  logic bin_rd_q;

  assign bin_pos = pos_of_bin(rd_bin_i);

  always_comb begin
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    for (int m = 0; m < 4; m++) begin
      rd_bank[m] = bank_of(idx[m]);
    end
    if (addr_valid) begin
      for (int m = 0; m < 4; m++) begin
        bank_rd_en[rd_bank[m]]   = 1'b1;
        bank_rd_addr[rd_bank[m]] = BankAW'(idx[m] >> 2);
      end
    end else if (rd_valid_i) begin
      bank_rd_en[bank_of(bin_pos)]   = 1'b1;
      bank_rd_addr[bank_of(bin_pos)] = BankAW'(bin_pos >> 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bfly_rd_q <= 1'b0;
      bin_rd_q  <= 1'b0;
    end else begin
      bfly_rd_q <= addr_valid;
      bin_rd_q  <= rd_valid_i && !addr_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_bank_q  <= rd_bank;
    bin_bank_q <= bank_of(bin_pos);
  end

  // crossbar into butterfly order
  logic bfly_in_valid_q;
  logic signed [SmpW-1:0] x_re_q[4];
  logic signed [SmpW-1:0] x_im_q[4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bfly_in_valid_q <= 1'b0;
    end else begin
      bfly_in_valid_q <= bfly_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < 4; m++) begin
      x_re_q[m] <= $signed(bank_rd_data[rd_bank_q[m]][WordW-1-:SmpW]);
      x_im_q[m] <= $signed(bank_rd_data[rd_bank_q[m]][SmpW-1:0]);
    end
  end

  // bin read result
  logic rd_valid_q;
  logic signed [SmpW-1:0] rd_re_q;
  logic signed [SmpW-1:0] rd_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= bin_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bin_rd_q) begin
      rd_re_q <= $signed(bank_rd_data[bin_bank_q][WordW-1-:SmpW]);
      rd_im_q <= $signed(bank_rd_data[bin_bank_q][SmpW-1:0]);
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_re_o    = rd_re_q;
  assign rd_im_o    = rd_im_q;

  // ===========================================================================
  // Butterfly
  // ===========================================================================
  logic [ShiftW-1:0] shift_q;
  logic bfly_valid;
  logic signed [SmpW-1:0] y_re[4];
  logic signed [SmpW-1:0] y_im[4];
  logic bfly_sat;

  zb_fft_bfly u_bfly (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bfly_in_valid_q),
      .radix2_i   (1'b0),
      .shift_i    (shift_q),
      .x_re_i     (x_re_q),
      .x_im_i     (x_im_q),
      .tw_re_i    (tw_re),
      .tw_im_i    (tw_im),
      .out_valid_o(bfly_valid),
      .y_re_o     (y_re),
      .y_im_o     (y_im),
      .sat_o      (bfly_sat)
  );

  // write positions follow the butterfly through its pipeline
  localparam int PosDelay = WriteStep - 1;
  pos_t pos_pipe_q[PosDelay][4];

  always_ff @(posedge clk_i) begin
    pos_pipe_q[0] <= idx;
    for (int s = 1; s < PosDelay; s++) begin
      pos_pipe_q[s] <= pos_pipe_q[s-1];
    end
  end

  // ===========================================================================
  // Write side: part A or butterfly results
  // ===========================================================================
  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    if (bfly_valid) begin
      for (int m = 0; m < 4; m++) begin
        bank_wr_en[bank_of(pos_pipe_q[PosDelay-1][m])]   = 1'b1;
        bank_wr_addr[bank_of(pos_pipe_q[PosDelay-1][m])] = BankAW'(pos_pipe_q[PosDelay-1][m] >> 2);
        bank_wr_data[bank_of(pos_pipe_q[PosDelay-1][m])] = {y_re[m], y_im[m]};
      end
    end else if (load_valid_i) begin
      for (int h = 0; h < 2; h++) begin
        bank_wr_en[bank_of(load_pos_i+pos_t'(h))]   = 1'b1;
        bank_wr_addr[bank_of(load_pos_i+pos_t'(h))] = BankAW'((load_pos_i + pos_t'(h)) >> 2);
        bank_wr_data[bank_of(load_pos_i+pos_t'(h))] = {load_re_i[h], load_im_i[h]};
      end
    end
  end

  // ===========================================================================
  // Block floating point
  // ===========================================================================
  logic [MagW-1:0] block_or_q;
  logic [MagW-1:0] write_or;

  always_comb begin
    write_or = '0;
    if (bfly_valid) begin
      for (int m = 0; m < 4; m++) begin
        write_or = write_or | magnitude_bits(y_re[m]) | magnitude_bits(y_im[m]);
      end
    end else if (load_valid_i) begin
      for (int h = 0; h < 2; h++) begin
        write_or = write_or | magnitude_bits(load_re_i[h]) | magnitude_bits(load_im_i[h]);
      end
    end
  end

  // The OR of a pass is complete when the drain ends, and becomes the shift
  // of the next pass before its first butterfly reaches the butterfly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_or_q <= '0;
      shift_q    <= '0;
    end else if (clr_i) begin
      block_or_q <= '0;
    end else if ((state_q == AUX_IDLE && start_i) ||
                 (state_q == AUX_DRAIN && drain_q == DrainW'(1))) begin
      shift_q    <= pass_shift(block_or_q | write_or);
      block_or_q <= '0;
    end else begin
      block_or_q <= block_or_q | write_or;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(no_load_while_running, load_valid_i |-> state_q == AUX_IDLE && !bfly_valid)
  `ZB_ASSERT(no_bin_read_while_running, rd_valid_i |-> state_q == AUX_IDLE && !addr_valid)
  `ZB_ASSERT(load_pos_even, load_valid_i |-> !load_pos_i[0])
  `ZB_ASSERT(radix4_only, addr_valid |-> !radix2)
  `ZB_ASSERT(bfly_never_clips, bfly_valid |-> !bfly_sat)
`ifndef SYNTHESIS
  logic flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b0;
    end else if (flush_i) begin
      flushed_q <= 1'b1;
    end else if (start_i) begin
      flushed_q <= 1'b0;
    end
  end

  `ZB_ASSERT(bfly_write_in_drain, bfly_valid |-> state_q != AUX_IDLE || done_q || flushed_q)
`endif
  `ZB_ASSERT_KNOWN(done_known, done_o)

endmodule
