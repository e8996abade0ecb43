// =============================================================================
// zb_fft_unload.sv : carrier order reads, output scale, phase ramp
// =============================================================================

module zb_fft_unload
  import zb_pkg::*;
  import zb_fft_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // next symbol or marker in output order
    input  logic                        job_valid_i,
    input  zb_mark_e                    job_mark_i,
    input  logic signed     [MoveW-1:0] job_move_i,
    input  zb_sym_desc_t                job_desc_i,
    input  logic            [ ExpW-1:0] job_exp_i,
    output logic                        job_pop_o,
    // banks of the unloading set
    output zb_fft_ram_req_t             ram_req_o  [Banks],
    input  logic            [WordW-1:0] ram_rdata_i[Banks],
    output logic                        done_o,
    // carrier stream
    output logic                        fd_valid_o,
    input  logic                        fd_ready_i,
    output zb_fd_beat_t                 fd_o,
    output logic                        sat_o
);

  `include "zb_assert.svh"

  localparam int FifoDepth = 16;
  localparam int CreditW = $clog2(FifoDepth + 1);
  localparam int ScaleW = 6;
  localparam int WideW = SmpW + 18;
  localparam int CordicIter = 14;
  localparam int OutMax = (1 << (FdW - 1)) - 1;

  typedef enum logic [1:0] {
    UNL_IDLE  = 2'd0,
    UNL_SETUP = 2'd1,
    UNL_RUN   = 2'd2,
    UNL_MARK  = 2'd3
  } zb_fft_unl_e;

  typedef struct packed {
    logic signed [FdW-1:0] re;
    logic signed [FdW-1:0] im;
    logic [CarW-1:0]       car;
    logic                  sos;
    logic                  eos;
    zb_mark_e              mark;
  } zb_fft_out_t;

  localparam int OutW = $bits(zb_fft_out_t);

  typedef struct packed {
    logic [CarW-1:0] car;
    logic            sos;
    logic            eos;
    zb_mark_e        mark;
  } zb_fft_tag_t;

  // item travelling down the read and scale pipeline
  typedef struct packed {
    logic [1:0]        bank;
    logic [BankAW-1:0] addr;
    logic              half;
    logic [CarW-1:0]   car;
    logic              sos;
    logic              eos;
    zb_mark_e          mark;
    logic [PhaseW-1:0] phase;
  } zb_fft_item_t;

  zb_fft_unl_e state_q;
  zb_sym_desc_t desc_q;
  zb_mark_e mark_q;
  logic signed [MoveW-1:0] move_q;
  logic [Log2W-1:0] log2n_q;
  logic [CarW-1:0] last_car_q;
  logic [CarW-1:0] half_q;
  logic [ExpW-1:0] exp_q;
  logic signed [ScaleW-1:0] scale_q;
  logic ramp_q;
  logic [PhaseW-1:0] phase_q;
  logic [PhaseW-1:0] step_q;
  logic [PhaseW-1:0] move_phase;
  logic [CarW-1:0] car_q;
  logic [CreditW-1:0] inflight_q;

  logic pop;
  logic credit;
  logic issue;
  logic issue_mark;
  logic [CarW-1:0] offset;
  logic [FftLog2Max-1:0] bin;
  logic [FftLog2Max-1:0] position;
  logic [WordAW-1:0] word;
  zb_fft_item_t item_d;

  logic [3:1] valid_q;
  zb_fft_item_t item_q[3:1];
  zb_fft_smp_t sample_q;
  logic signed [FdW-1:0] scaled_re;
  logic signed [FdW-1:0] scaled_im;
  logic clip_re;
  logic clip_im;
  logic out_valid_q;
  zb_fft_out_t out_q;
  logic sat_q;

  logic cordic_valid;
  logic signed [FdW-1:0] cordic_re;
  logic signed [FdW-1:0] cordic_im;
  zb_fft_tag_t cordic_tag_q[CordicIter+3];
  logic [PhaseW-1:0] ramp_phase_q;
  logic push;
  zb_fft_out_t push_data;
  logic fifo_ready;
  logic [CreditW-1:0] fifo_count;
  zb_fft_out_t fifo_data;

  // bin f sits at the digit-reversed position, the radix-2 digit last
  function automatic logic [FftLog2Max-1:0] digit_reverse(logic [FftLog2Max-1:0] value,
                                                          logic [Log2W-1:0] log2n);
    logic [FftLog2Max-1:0] result;
    result = '0;
    for (int l = FftLog2Min; l <= FftLog2Max; l++) begin
      if (log2n == Log2W'(l)) begin
        for (int p = 0; p < l / 2; p++) begin
          result[l-1-2*p-:2] = value[2*p+:2];
        end
        if (l % 2 == 1) begin
          result[0] = value[l-1];
        end
      end
    end
    return result;
  endfunction

  // round half to even on a right shift, clip on a left shift
  function automatic logic [FdW:0] scale(logic signed [SmpW-1:0] value,
                                         logic signed [ScaleW-1:0] shift);
    logic signed [WideW-1:0] wide;
    logic [4:0] amount;
    logic signed [WideW-1:0] bias;
    if (shift < 0) begin
      amount = 5'(-shift);
      wide   = WideW'(value);
      bias   = (WideW'(1) <<< (amount - 5'd1)) - WideW'(1) + ((wide >>> amount) & WideW'(1));
      wide   = (wide + bias) >>> amount;
    end else begin
      wide = WideW'(value) <<< shift;
    end
    if (wide > WideW'(OutMax)) begin
      return {1'b1, FdW'(OutMax)};
    end else if (wide < -WideW'(OutMax + 1)) begin
      return {1'b1, FdW'(-(OutMax + 1))};
    end
    return {1'b0, wide[FdW-1:0]};
  endfunction

  // ===========================================================================
  // Job control
  // ===========================================================================
  // A job is taken only with the pipeline and FIFO empty, because every beat
  // in them takes its descriptor from the one register.
  assign pop = (state_q == UNL_IDLE) && job_valid_i && (inflight_q == '0) && (fifo_count == '0);
  assign move_phase = $unsigned(move_q);
  assign credit = (inflight_q + fifo_count) < CreditW'(FifoDepth);
  assign issue = credit && (state_q == UNL_RUN || state_q == UNL_MARK);
  assign issue_mark = (state_q == UNL_MARK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= UNL_IDLE;
      car_q   <= '0;
    end else begin
      case (state_q)
        UNL_IDLE: begin
          if (pop) begin
            state_q <= UNL_SETUP;
          end
        end
        UNL_SETUP: begin
          state_q <= (mark_q != MARK_NONE) ? UNL_MARK : UNL_RUN;
          car_q   <= '0;
        end
        UNL_RUN: begin
          if (issue) begin
            car_q <= car_q + CarW'(1);
            if (car_q == last_car_q) begin
              state_q <= UNL_IDLE;
            end
          end
        end
        default: begin
          if (issue) begin
            state_q <= UNL_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q     <= MARK_NONE;
      log2n_q    <= Log2W'(FftLog2Min);
      last_car_q <= '0;
      half_q     <= '0;
      ramp_q     <= 1'b0;
    end else if (pop) begin
      mark_q     <= job_mark_i;
      log2n_q    <= Log2W'(fft_log2(job_desc_i.fft_size));
      last_car_q <= CarW'(fft_carriers(job_desc_i.fft_size, job_desc_i.ext) - 1'b1);
      half_q     <= CarW'((fft_carriers(job_desc_i.fft_size, job_desc_i.ext) - 1'b1) >> 1);
    end else if (state_q == UNL_SETUP) begin
      ramp_q <= (move_q != '0) && (mark_q == MARK_NONE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      desc_q <= job_desc_i;
      move_q <= job_move_i;
      exp_q  <= job_exp_i;
    end
    if (state_q == UNL_SETUP) begin
      scale_q <= ScaleW'(exp_q) - ScaleW'(2) - ScaleW'(log2n_q >> 1) - ScaleW'(log2n_q[0]);
      step_q  <= move_phase << (Log2W'(PhaseW) - log2n_q);
      phase_q <= (PhaseW'(0) - PhaseW'(half_q) * move_phase) << (Log2W'(PhaseW) - log2n_q);
    end else if (issue) begin
      phase_q <= phase_q + step_q;
    end
  end

  // ===========================================================================
  // Issue: bin, position and bank of the carrier
  // ===========================================================================
  assign offset = car_q - half_q;
  assign bin = offset[FftLog2Max-1:0] & ~(FftLog2Max'('1) << log2n_q);
  assign position = digit_reverse(bin, log2n_q);
  assign word = WordAW'(position >> 1);

  always_comb begin
    item_d.bank  = bank_of(word, log2n_q[0]);
    item_d.addr  = bank_addr(word);
    item_d.half  = position[0];
    item_d.car   = issue_mark ? '0 : car_q;
    item_d.sos   = issue_mark || (car_q == '0);
    item_d.eos   = issue_mark || (car_q == last_car_q);
    item_d.mark  = issue_mark ? mark_q : MARK_NONE;
    item_d.phase = phase_q;
  end

  // ===========================================================================
  // Read and scale pipeline
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      out_valid_q <= 1'b0;
    end else begin
      valid_q     <= {valid_q[2:1], issue};
      out_valid_q <= valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    item_q[1] <= item_d;
    item_q[2] <= item_q[1];
    item_q[3] <= item_q[2];
  end

  always_comb begin
    for (int k = 0; k < Banks; k++) begin
      ram_req_o[k].en    = valid_q[1] && (item_q[1].mark == MARK_NONE) && (item_q[1].bank == 2'(k));
      ram_req_o[k].we    = 1'b0;
      ram_req_o[k].addr  = item_q[1].addr;
      ram_req_o[k].wmask = '0;
      ram_req_o[k].wdata = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_q[2].mark != MARK_NONE) begin
      sample_q <= '0;
    end else begin
      sample_q <= ram_rdata_i[item_q[2].bank][item_q[2].half*(WordW/2)+:(WordW/2)];
    end
  end

  assign {clip_re, scaled_re} = scale(sample_q.re, scale_q);
  assign {clip_im, scaled_im} = scale(sample_q.im, scale_q);

  always_ff @(posedge clk_i) begin
    out_q.re   <= scaled_re;
    out_q.im   <= scaled_im;
    out_q.car  <= item_q[3].car;
    out_q.sos  <= item_q[3].sos;
    out_q.eos  <= item_q[3].eos;
    out_q.mark <= item_q[3].mark;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= valid_q[3] && (clip_re || clip_im);
    end
  end

  // ===========================================================================
  // Phase ramp
  // ===========================================================================
  zb_cordic_rot #(
      .Width(FdW),
      .Iter (CordicIter)
  ) u_ramp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid_q && ramp_q),
      .in_re_i    (out_q.re),
      .in_im_i    (out_q.im),
      .in_phase_i (ramp_phase_q),
      .out_valid_o(cordic_valid),
      .out_re_o   (cordic_re),
      .out_im_o   (cordic_im)
  );

  always_ff @(posedge clk_i) begin
    ramp_phase_q <= item_q[3].phase;
    cordic_tag_q[0] <= {item_q[3].car, item_q[3].sos, item_q[3].eos, item_q[3].mark};
    for (int d = 1; d < CordicIter + 3; d++) begin
      cordic_tag_q[d] <= cordic_tag_q[d-1];
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================
  assign push = cordic_valid || (out_valid_q && !ramp_q);

  always_comb begin
    push_data = out_q;
    if (cordic_valid) begin
      push_data.re   = cordic_re;
      push_data.im   = cordic_im;
      push_data.car  = cordic_tag_q[CordicIter+2].car;
      push_data.sos  = cordic_tag_q[CordicIter+2].sos;
      push_data.eos  = cordic_tag_q[CordicIter+2].eos;
      push_data.mark = cordic_tag_q[CordicIter+2].mark;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CreditW'(issue) - CreditW'(push);
    end
  end

  zb_fifo #(
      .Width(OutW),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_ready),
      .in_data_i  (push_data),
      .out_valid_o(fd_valid_o),
      .out_ready_i(fd_ready_i),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  always_comb begin
    fd_o      = '0;
    fd_o.re   = fifo_data.re;
    fd_o.im   = fifo_data.im;
    fd_o.car  = fifo_data.car;
    fd_o.sos  = fifo_data.sos;
    fd_o.eos  = fifo_data.eos;
    fd_o.mark = fifo_data.mark;
    fd_o.move = move_q;
    fd_o.desc = desc_q;
  end

  assign job_pop_o = pop;
  assign done_o = valid_q[2] && item_q[2].eos && (item_q[2].mark == MARK_NONE);
  assign sat_o = sat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic signed [CarW:0] band_half;
  logic signed [CarW:0] signed_offset;
  logic in_band;

  assign band_half = (CarW + 1)'(1) << (log2n_q - Log2W'(1));
  assign signed_offset = {offset[CarW-1], offset};
  assign in_band = (signed_offset >= -band_half) && (signed_offset < band_half);

  `ZB_ASSERT(unload_fifo_room, push |-> fifo_ready)
  `ZB_ASSERT(unload_one_path, !(cordic_valid && out_valid_q && !ramp_q))
  `ZB_ASSERT(unload_bin_in_band, issue && !issue_mark |-> in_band)
  `ZB_ASSERT(unload_credit_range, inflight_q + fifo_count <= CreditW'(FifoDepth))

endmodule
