// =============================================================================
// zb_p1_history.sv : P1 sample history and part A read-back
// =============================================================================

module zb_p1_history
  import zb_pkg::*;
#(
    localparam int RW = 12,
    localparam int AuxW = 16,
    localparam int AuxLog2 = 10,
    localparam int FirstW = 11
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                td_valid_i,
    input  zb_td_t                              td_i,
    // correlator side, one clock after each strobe
    output logic                                r_valid_o,
    output logic        [  SidxW-1:0]           r_idx_o,
    output logic signed [     RW-1:0]           r_re_o,
    output logic signed [     RW-1:0]           r_im_o,
    output logic signed [     RW-1:0]           lag_re_o,
    output logic signed [     RW-1:0]           lag_im_o,
    // part A read-back
    input  logic                                load_start_i,
    input  logic                                load_flush_i,
    input  logic        [ FirstW-1:0]           load_first_i,
    input  logic signed [ PhaseW-1:0]           load_frac_i,
    output logic                                load_valid_o,
    output logic        [AuxLog2-1:0]           load_pos_o,
    output logic signed [        1:0][AuxW-1:0] load_re_o,
    output logic signed [        1:0][AuxW-1:0] load_im_o,
    output logic                                load_busy_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int Depth = 1024;
  localparam int AddrW = $clog2(Depth);
  localparam int SampleW = 2 * RW;
  localparam int WordW = 2 * SampleW;
  localparam int Lag = 1024;
  localparam int PartLen = 1 << AuxLog2;
  localparam int PairCount = PartLen / 2;
  localparam int FillW = $clog2(Lag + 1);
  localparam int RotIter = 14;
  localparam int RotLatency = RotIter + 2;
  localparam int PhaseAccW = 32;
  // the read-back must end before the writer comes back to its first word
  localparam int WriterMargin = 16;

  typedef struct packed {
    logic signed [RW-1:0] im;
    logic signed [RW-1:0] re;
  } sample_t;

  // ===========================================================================
  // Input rounding
  // ===========================================================================
  function automatic logic signed [RW-1:0] to_history(input logic signed [TdW-1:0] value);
    logic signed [TdW:0] sum;
    sum = ((TdW + 1)'(value) + (TdW + 1)'(2)) >>> 2;
    if (sum > (TdW + 1)'((1 <<< (RW - 1)) - 1)) begin
      return RW'((1 <<< (RW - 1)) - 1);
    end
    return sum[RW-1:0];
  endfunction

  sample_t current;
  sample_t even_q;
  logic [FillW-1:0] fill_q;
  logic wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [AddrW-1:0] wr_word;
  logic [WordW-1:0] wr_data;

  assign current.re = to_history(td_i.re);
  assign current.im = to_history(td_i.im);
  assign wr_word    = td_i.idx[AddrW:1];
  assign wr_en      = td_valid_i && td_i.idx[0];
  assign wr_addr    = wr_word;
  assign wr_data    = {current, even_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      even_q <= '0;
      fill_q <= '0;
    end else if (td_valid_i) begin
      if (!td_i.idx[0]) begin
        even_q <= current;
      end
      if (fill_q != FillW'(Lag)) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Read port: correlator on strobe clocks, read-back otherwise
  // ===========================================================================
  logic rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [WordW-1:0] rd_data;
  logic [AddrW-1:0] lag_addr;
  logic load_rd;
  logic [AddrW-1:0] load_addr_q;

  assign lag_addr = wr_word - AddrW'(Lag / 2);
  assign rd_en    = td_valid_i || load_rd;
  assign rd_addr  = td_valid_i ? lag_addr : load_addr_q;

  zb_ram_2p #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // ===========================================================================
  // Correlator samples
  // ===========================================================================
  logic r_valid_q;
  logic lag_odd_q;
  logic lag_live_q;
  sample_t r_q;
  logic [SidxW-1:0] r_idx_q;
  sample_t lag_sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q  <= 1'b0;
      lag_odd_q  <= 1'b0;
      lag_live_q <= 1'b0;
      r_q        <= '0;
      r_idx_q    <= '0;
    end else begin
      r_valid_q <= td_valid_i;
      if (td_valid_i) begin
        lag_odd_q  <= td_i.idx[0];
        lag_live_q <= (fill_q == FillW'(Lag));
        r_q        <= current;
        r_idx_q    <= td_i.idx;
      end
    end
  end

  assign lag_sample = lag_odd_q ? rd_data[WordW-1-:SampleW] : rd_data[SampleW-1:0];
  assign r_valid_o  = r_valid_q;
  assign r_idx_o    = r_idx_q;
  assign r_re_o     = r_q.re;
  assign r_im_o     = r_q.im;
  assign lag_re_o   = lag_live_q ? lag_sample.re : '0;
  assign lag_im_o   = lag_live_q ? lag_sample.im : '0;

  // ===========================================================================
  // Part A read-back
  // ===========================================================================
  // An odd first index spans one extra word, and each pair then takes the
  // upper sample of the previous word and the lower sample of the current.
  localparam int WordCountW = $clog2(PairCount + 2);

  logic load_active_q;
  logic load_odd_q;
  logic [WordCountW-1:0] words_left_q;
  logic word_valid_q;
  logic word_first_q;
  sample_t prev_hi_q;
  logic pair_valid;
  sample_t pair_lo;
  sample_t pair_hi;

  assign load_rd = load_active_q && !td_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      load_odd_q    <= 1'b0;
      load_addr_q   <= '0;
      words_left_q  <= '0;
      word_valid_q  <= 1'b0;
      word_first_q  <= 1'b0;
    end else begin
      word_valid_q <= load_rd;
      if (load_start_i) begin
        load_active_q <= 1'b1;
        load_odd_q    <= load_first_i[0];
        load_addr_q   <= load_first_i[AddrW:1];
        words_left_q  <= WordCountW'(PairCount) + WordCountW'(load_first_i[0]);
        word_first_q  <= 1'b1;
      end else begin
        if (load_rd) begin
          load_addr_q  <= load_addr_q + 1'b1;
          words_left_q <= words_left_q - 1'b1;
          if (words_left_q == WordCountW'(1)) begin
            load_active_q <= 1'b0;
          end
        end
        if (word_valid_q) begin
          word_first_q <= 1'b0;
        end
        if (load_flush_i) begin
          load_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_q) begin
      prev_hi_q <= rd_data[WordW-1-:SampleW];
    end
  end

  assign pair_valid = word_valid_q && !(load_odd_q && word_first_q);
  assign pair_lo    = load_odd_q ? prev_hi_q : rd_data[SampleW-1:0];
  assign pair_hi    = load_odd_q ? rd_data[SampleW-1:0] : rd_data[WordW-1-:SampleW];

  // ===========================================================================
  // Derotation by the fractional offset
  // ===========================================================================
  logic [PhaseAccW-1:0] step;
  logic [PhaseAccW-1:0] phase_q;
  logic [AuxLog2-1:0] pos_q;
  logic [RotLatency-1:0][AuxLog2-1:0] pos_pipe_q;
  logic [1:0] rot_valid;
  logic [1:0][PhaseW-1:0] rot_phase;
  logic [1:0][AuxW-1:0] rot_in_re;
  logic [1:0][AuxW-1:0] rot_in_im;
  logic [PhaseAccW-1:0] phase_next;
  logic [RotLatency-1:0] pos_valid_pipe_q;

  assign step         = PhaseAccW'(load_frac_i) <<< 6;
  assign phase_next   = phase_q + step;
  assign rot_phase[0] = -phase_q[PhaseAccW-1-:PhaseW];
  assign rot_phase[1] = -phase_next[PhaseAccW-1-:PhaseW];
  assign rot_in_re[0] = AuxW'(pair_lo.re) <<< 3;
  assign rot_in_im[0] = AuxW'(pair_lo.im) <<< 3;
  assign rot_in_re[1] = AuxW'(pair_hi.re) <<< 3;
  assign rot_in_im[1] = AuxW'(pair_hi.im) <<< 3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      pos_q   <= '0;
    end else if (load_start_i) begin
      phase_q <= '0;
      pos_q   <= '0;
    end else if (pair_valid) begin
      phase_q <= phase_next + step;
      pos_q   <= pos_q + AuxLog2'(2);
    end
  end

  always_ff @(posedge clk_i) begin
    pos_pipe_q <= {pos_pipe_q[RotLatency-2:0], pos_q};
  end

  for (genvar h = 0; h < 2; h++) begin : g_rot
    zb_cordic_rot #(
        .Width(AuxW),
        .Iter (RotIter)
    ) u_rot (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pair_valid),
        .in_re_i    (rot_in_re[h]),
        .in_im_i    (rot_in_im[h]),
        .in_phase_i (rot_phase[h]),
        .out_valid_o(rot_valid[h]),
        .out_re_o   (load_re_o[h]),
        .out_im_o   (load_im_o[h])
    );
  end

  assign load_valid_o = rot_valid[0];
  assign load_pos_o   = pos_pipe_q[RotLatency-1];
  assign load_busy_o  = load_active_q || word_valid_q || (|pos_valid_pipe_q) || rot_valid[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_valid_pipe_q <= '0;
    end else begin
      pos_valid_pipe_q <= {pos_valid_pipe_q[RotLatency-2:0], pair_valid};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(td_strobe_gap, td_valid_i |=> !td_valid_i [* 4])
  `ZB_ASSERT(readback_ahead_of_writer,
             load_rd |-> ((wr_word - load_addr_q) < AddrW'(Depth - WriterMargin)))
  `ZB_ASSERT(rot_pair_in_step, rot_valid[0] == rot_valid[1])
  `ZB_ASSERT_KNOWN(r_valid_known, r_valid_o)

endmodule
