// =============================================================================
// zb_fft_compute.sv : pass sequencing, bank crossbar and block exponent
// =============================================================================

module zb_fft_compute
  import zb_pkg::*;
  import zb_fft_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic            [Log2W-1:0] log2n_i,
    input  logic            [ MagW-1:0] mag_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic            [ ExpW-1:0] exp_o,
    output zb_fft_ram_req_t             ram_req_o  [Banks],
    input  logic            [WordW-1:0] ram_rdata_i[Banks],
    output logic                        sat_o
);

  `include "zb_assert.svh"

  localparam int BflyW = FftLog2Max - 2;
  // The drain lets the last write of a pass land and its block magnitude
  // settle before the next pass reads.
  localparam int DrainCycles = 7;
  localparam int DrainW = 3;
  localparam int ReadToWrite = 7;
  localparam int Pipe = 7;
  localparam int InTap = 2;  // butterfly input, three cycles after issue
  localparam int OutTap = 6;  // butterfly output, seven cycles after issue
  localparam int LenW = $clog2(MagW + 1);

  typedef enum logic [1:0] {
    CMP_IDLE  = 2'd0,
    CMP_PASS  = 2'd1,
    CMP_RUN   = 2'd2,
    CMP_DRAIN = 2'd3
  } zb_fft_cmp_e;

  zb_fft_cmp_e state_q;
  logic [Log2W-1:0] log2n_q;
  logic [PassW-1:0] pass_q;
  logic [PassW-1:0] last_pass_q;
  logic [BflyW-1:0] bfly_q;
  logic [BflyW-1:0] last_bfly_q;
  logic [DrainW-1:0] drain_q;
  logic [MagW-1:0] start_mag_q;
  logic [MagW-1:0] mag_q;
  logic [ShiftW-1:0] shift_q;
  logic [ExpW-1:0] exp_q;
  logic radix2_q;
  logic packed_q;

  logic issue;
  logic pass_radix2;
  logic pass_packed;
  logic signed [Log2W+1:0] span_log2;
  logic [MagW-1:0] pass_mag;
  logic [LenW-1:0] mag_len;
  logic [ShiftW-1:0] pass_shift;

  logic [Pipe-1:0] valid_q;
  logic [Pipe-1:0] phase_q;

  logic addr_valid;
  logic [FftLog2Max-1:0] idx[4];
  logic [FftLog2Max-1:0] tw_idx[3];
  logic addr_radix2;
  logic read;
  logic [WordAW-1:0] word[4];
  logic [1:0] slot_bank[4];
  logic [BankAW-1:0] slot_addr[4];
  logic [1:0] read_bank_q[4];
  logic [1:0] write_bank_q[ReadToWrite][4];
  logic [BankAW-1:0] write_addr_q[ReadToWrite][4];
  logic [WordW-1:0] data_q[4];

  logic signed [TwW-1:0] tw_re[3];
  logic signed [TwW-1:0] tw_im[3];
  zb_fft_smp_t bfly_in[4];
  logic signed [SmpW-1:0] x_re[4];
  logic signed [SmpW-1:0] x_im[4];
  logic bfly_valid;
  logic signed [SmpW-1:0] y_re[4];
  logic signed [SmpW-1:0] y_im[4];
  zb_fft_smp_t result[4];
  zb_fft_smp_t first_q[4];
  logic [WordW-1:0] write_word[4];
  logic write;
  logic [MagW-1:0] out_mag;

  // ===========================================================================
  // Pass parameters
  // ===========================================================================
  assign span_log2 = (Log2W + 2)'(log2n_q) - (Log2W + 2)'(2) - (Log2W + 2)'({pass_q, 1'b0});
  assign pass_radix2 = log2n_q[0] && (pass_q == PassW'(log2n_q >> 1));
  assign pass_packed = (span_log2 <= 0);
  assign pass_mag = (pass_q == '0) ? start_mag_q : mag_q;

  always_comb begin
    mag_len = '0;
    for (int b = 0; b < MagW; b++) begin
      if (pass_mag[b]) begin
        mag_len = LenW'(b + 1);
      end
    end
  end

  // shifts keep every pass output inside 16 bits, radix-4 grows by up to
  // 4 * sqrt(2) and radix-2 by 2
  always_comb begin
    if (pass_radix2) begin
      pass_shift = (mag_len > LenW'(14)) ? ShiftW'(mag_len - LenW'(14)) : '0;
    end else begin
      pass_shift = (mag_len > LenW'(12)) ? ShiftW'(mag_len - LenW'(12)) : '0;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  assign issue = (state_q == CMP_RUN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CMP_IDLE;
      pass_q  <= '0;
      bfly_q  <= '0;
      drain_q <= '0;
      exp_q   <= '0;
      done_o  <= 1'b0;
    end else begin
      done_o <= 1'b0;
      case (state_q)
        CMP_IDLE: begin
          if (start_i) begin
            state_q <= CMP_PASS;
            pass_q  <= '0;
            exp_q   <= '0;
          end
        end
        CMP_PASS: begin
          state_q <= CMP_RUN;
          bfly_q  <= '0;
          exp_q   <= exp_q + ExpW'(pass_shift);
        end
        CMP_RUN: begin
          bfly_q <= bfly_q + BflyW'(1);
          if (bfly_q == last_bfly_q) begin
            state_q <= CMP_DRAIN;
            drain_q <= DrainW'(DrainCycles - 1);
          end
        end
        default: begin
          drain_q <= drain_q - DrainW'(1);
          if (drain_q == '0) begin
            if (pass_q == last_pass_q) begin
              state_q <= CMP_IDLE;
              done_o  <= 1'b1;
            end else begin
              state_q <= CMP_PASS;
              pass_q  <= pass_q + PassW'(1);
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log2n_q     <= Log2W'(FftLog2Min);
      last_pass_q <= '0;
      last_bfly_q <= '0;
      shift_q     <= '0;
      radix2_q    <= 1'b0;
      packed_q    <= 1'b0;
    end else if (state_q == CMP_IDLE && start_i) begin
      log2n_q     <= log2n_i;
      last_pass_q <= PassW'((log2n_i + Log2W'(1)) >> 1) - PassW'(1);
      last_bfly_q <= BflyW'((BflyW + 1)'(1) << (log2n_i - Log2W'(2))) - BflyW'(1);
    end else if (state_q == CMP_PASS) begin
      shift_q  <= pass_shift;
      radix2_q <= pass_radix2;
      packed_q <= pass_packed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CMP_IDLE && start_i) begin
      start_mag_q <= mag_i;
    end
  end

  // block magnitude of the pass output, cleared when the next pass starts
  always_ff @(posedge clk_i) begin
    if (state_q == CMP_PASS) begin
      mag_q <= '0;
    end else if (bfly_valid) begin
      mag_q <= mag_q | out_mag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      phase_q <= '0;
    end else begin
      valid_q <= {valid_q[Pipe-2:0], issue};
      phase_q <= {phase_q[Pipe-2:0], bfly_q[0]};
    end
  end

  // ===========================================================================
  // Addresses and twiddles
  // ===========================================================================
  zb_fft_addr #(
      .Log2Max(FftLog2Max)
  ) u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .log2n_i    (log2n_q),
      .pass_i     (pass_q),
      .bfly_i     (bfly_q),
      .out_valid_o(addr_valid),
      .idx_o      (idx),
      .tw_idx_o   (tw_idx),
      .radix2_o   (addr_radix2)
  );

  for (genvar k = 0; k < 3; k++) begin : g_twiddle
    zb_fft_twiddle #(
        .Log2Max(FftLog2Max)
    ) u_twiddle (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .idx_i  (tw_idx[k]),
        .tw_re_o(tw_re[k]),
        .tw_im_o(tw_im[k])
    );
  end

  // ===========================================================================
  // Read: four words of two butterflies, one per bank
  // ===========================================================================
  assign read = addr_valid && !phase_q[0];

  for (genvar m = 0; m < 4; m++) begin : g_word
    assign word[m] = packed_q ? {idx[0][FftLog2Max-1:3], 2'(m)} : WordAW'(idx[m] >> 1);
    assign slot_bank[m] = bank_of(word[m], log2n_q[0]);
    assign slot_addr[m] = bank_addr(word[m]);
  end

  always_ff @(posedge clk_i) begin
    read_bank_q <= slot_bank;
    write_bank_q[0] <= slot_bank;
    write_addr_q[0] <= slot_addr;
    for (int d = 1; d < ReadToWrite; d++) begin
      write_bank_q[d] <= write_bank_q[d-1];
      write_addr_q[d] <= write_addr_q[d-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[1] && !phase_q[1]) begin
      for (int m = 0; m < 4; m++) begin
        data_q[m] <= ram_rdata_i[read_bank_q[m]];
      end
    end
  end

  // ===========================================================================
  // Butterfly
  // ===========================================================================
  always_comb begin
    for (int m = 0; m < 4; m++) begin
      if (packed_q) begin
        bfly_in[m] = data_q[{phase_q[InTap], 1'(m>>1)}][(m%2)*(WordW/2)+:(WordW/2)];
      end else begin
        bfly_in[m] = data_q[m][phase_q[InTap]*(WordW/2)+:(WordW/2)];
      end
      x_re[m] = bfly_in[m].re;
      x_im[m] = bfly_in[m].im;
    end
  end

  zb_fft_bfly u_bfly (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[InTap]),
      .radix2_i   (radix2_q),
      .shift_i    (shift_q),
      .x_re_i     (x_re),
      .x_im_i     (x_im),
      .tw_re_i    (tw_re),
      .tw_im_i    (tw_im),
      .out_valid_o(bfly_valid),
      .y_re_o     (y_re),
      .y_im_o     (y_im),
      .sat_o      (sat_o)
  );

  always_comb begin
    out_mag = '0;
    for (int m = 0; m < 4; m++) begin
      result[m].re = y_re[m];
      result[m].im = y_im[m];
      out_mag |= mag_bits(y_re[m]) | mag_bits(y_im[m]);
    end
  end

  // ===========================================================================
  // Write back in place
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (bfly_valid && !phase_q[OutTap]) begin
      first_q <= result;
    end
  end

  assign write = bfly_valid && phase_q[OutTap];

  always_comb begin
    for (int m = 0; m < 4; m++) begin
      if (packed_q) begin
        write_word[m] = (m < 2) ? {first_q[2*m+1], first_q[2*m]} : {result[2*m-3], result[2*m-4]};
      end else begin
        write_word[m] = {result[m], first_q[m]};
      end
    end
  end

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      ram_req_o[k].en    = read || write;
      ram_req_o[k].we    = write;
      ram_req_o[k].addr  = '0;
      ram_req_o[k].wmask = '1;
      ram_req_o[k].wdata = '0;
      for (int m = 0; m < 4; m++) begin
        if (write && write_bank_q[ReadToWrite-1][m] == 2'(k)) begin
          ram_req_o[k].addr  = write_addr_q[ReadToWrite-1][m];
          ram_req_o[k].wdata = write_word[m];
        end else if (!write && slot_bank[m] == 2'(k)) begin
          ram_req_o[k].addr = slot_addr[m];
        end
      end
    end
  end

  assign busy_o = (state_q != CMP_IDLE);
  assign exp_o  = exp_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(compute_read_write_apart, !(read && write))
  `ZB_ASSERT(
      compute_banks_distinct,
      read |-> slot_bank[0] != slot_bank[1] && slot_bank[0] != slot_bank[2] && slot_bank[0] != slot_bank[3] && slot_bank[1] != slot_bank[2] && slot_bank[1] != slot_bank[3] && slot_bank[2] != slot_bank[3])
  `ZB_ASSERT(compute_radix2_agrees, addr_valid |-> addr_radix2 == radix2_q)
  `ZB_ASSERT(compute_no_clip, !sat_o)
  `ZB_ASSERT(compute_start_idle, start_i |-> state_q == CMP_IDLE)

endmodule
