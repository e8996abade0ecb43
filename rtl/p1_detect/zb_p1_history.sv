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
  // One rotator takes both samples of a pair, so pairs wait in a short FIFO
  // and a word is read only when the FIFO has room for it.
  localparam int WordCountW = $clog2(PairCount + 2);
  localparam int PairFifoDepth = 2;
  localparam int PairFifoCountW = $clog2(PairFifoDepth + 1);

  logic load_active_q;
  logic load_odd_q;
  logic [WordCountW-1:0] words_left_q;
  logic word_valid_q;
  logic word_first_q;
  sample_t prev_hi_q;
  logic pair_valid;
  sample_t pair_lo;
  sample_t pair_hi;
  sample_t hi_q;
  logic hi_pending_q;
  logic pair_ready;
  logic pair_pop;
  logic pair_out_valid;
  sample_t [1:0] pair_out;
  logic [PairFifoCountW-1:0] pair_count;

  assign load_rd = load_active_q && !td_valid_i &&
      (pair_count + PairFifoCountW'(word_valid_q) < PairFifoCountW'(PairFifoDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_active_q <= 1'b0;
      load_odd_q    <= 1'b0;
      load_addr_q   <= '0;
      words_left_q  <= '0;
      word_valid_q  <= 1'b0;
      word_first_q  <= 1'b0;
      hi_pending_q  <= 1'b0;
    end else begin
      word_valid_q <= load_rd;
      hi_pending_q <= pair_pop;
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
    if (pair_pop) begin
      hi_q <= pair_out[1];
    end
  end

  assign pair_valid = word_valid_q && !(load_odd_q && word_first_q);
  assign pair_lo    = load_odd_q ? prev_hi_q : rd_data[SampleW-1:0];
  assign pair_hi    = load_odd_q ? rd_data[SampleW-1:0] : rd_data[WordW-1-:SampleW];
  assign pair_pop   = pair_out_valid && !hi_pending_q;

  zb_fifo #(
      .Width(WordW),
      .Depth(PairFifoDepth)
  ) u_pairs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (1'b0),
      .in_valid_i (pair_valid),
      .in_ready_o (pair_ready),
      .in_data_i  ({pair_hi, pair_lo}),
      .out_valid_o(pair_out_valid),
      .out_ready_i(pair_pop),
      .out_data_o (pair_out),
      .count_o    (pair_count)
  );

  // ===========================================================================
  // Derotation by the fractional offset, low sample first
  // ===========================================================================
  logic [PhaseAccW-1:0] step;
  logic [PhaseAccW-1:0] phase_q;
  logic rot_in_valid;
  sample_t rot_sample;
  logic [AuxW-1:0] rot_in_re;
  logic [AuxW-1:0] rot_in_im;
  logic [PhaseW-1:0] rot_phase;
  logic rot_valid;
  logic signed [AuxW-1:0] rot_re;
  logic signed [AuxW-1:0] rot_im;
  logic [RotLatency-1:0] rot_pipe_q;

  assign step         = PhaseAccW'(load_frac_i) <<< 6;
  assign rot_in_valid = pair_pop || hi_pending_q;
  assign rot_sample   = pair_pop ? pair_out[0] : hi_q;
  assign rot_in_re    = AuxW'(rot_sample.re) <<< 3;
  assign rot_in_im    = AuxW'(rot_sample.im) <<< 3;
  assign rot_phase    = -phase_q[PhaseAccW-1-:PhaseW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (load_start_i) begin
      phase_q <= '0;
    end else if (rot_in_valid) begin
      phase_q <= phase_q + step;
    end
  end

  zb_cordic_rot #(
      .Width(AuxW),
      .Iter (RotIter)
  ) u_rot (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rot_in_valid),
      .in_re_i    (rot_in_re),
      .in_im_i    (rot_in_im),
      .in_phase_i (rot_phase),
      .out_valid_o(rot_valid),
      .out_re_o   (rot_re),
      .out_im_o   (rot_im)
  );

  // ===========================================================================
  // Pairs to the aux transform
  // ===========================================================================
  logic out_second_q;
  logic signed [AuxW-1:0] out_lo_re_q;
  logic signed [AuxW-1:0] out_lo_im_q;
  logic [AuxLog2-1:0] out_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_second_q <= 1'b0;
      out_pos_q    <= '0;
      rot_pipe_q   <= '0;
    end else begin
      rot_pipe_q <= {rot_pipe_q[RotLatency-2:0], rot_in_valid};
      if (load_start_i) begin
        out_second_q <= 1'b0;
        out_pos_q    <= '0;
      end else if (rot_valid) begin
        out_second_q <= !out_second_q;
        if (out_second_q) begin
          out_pos_q <= out_pos_q + AuxLog2'(2);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rot_valid && !out_second_q) begin
      out_lo_re_q <= rot_re;
      out_lo_im_q <= rot_im;
    end
  end

  assign load_valid_o = rot_valid && out_second_q;
  assign load_pos_o = out_pos_q;
  assign load_busy_o  = load_active_q || word_valid_q || pair_out_valid || hi_pending_q ||
      (|rot_pipe_q) || rot_valid || out_second_q;

  assign load_re_o[0] = out_lo_re_q;
  assign load_im_o[0] = out_lo_im_q;
  assign load_re_o[1] = rot_re;
  assign load_im_o[1] = rot_im;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(td_strobe_gap, td_valid_i |=> !td_valid_i [* 4])
  `ZB_ASSERT(readback_ahead_of_writer,
             load_rd |-> ((wr_word - load_addr_q) < AddrW'(Depth - WriterMargin)))
  `ZB_ASSERT(pair_fifo_room, pair_valid |-> pair_ready)
  `ZB_ASSERT_KNOWN(r_valid_known, r_valid_o)

endmodule
