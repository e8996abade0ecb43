// =============================================================================
// zb_fifo_formal.sv : order and fill harness of zb_fifo
// =============================================================================

module zb_fifo_formal #(
    parameter  int Depth  = 4,
    localparam int Width  = 4,
    localparam int PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int CountW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             clr_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    // marks the pushed word whose way out is followed
    input logic             track_i
);

  logic              in_ready;
  logic              out_valid;
  logic [ Width-1:0] out_data;
  logic [CountW-1:0] count;

  zb_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clr_i      (clr_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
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
  // Reference
  // ===========================================================================
  logic              push;
  logic              pop;
  logic [CountW-1:0] ref_count_q;
  logic              tracking_q;
  logic [ Width-1:0] track_data_q;
  logic [CountW-1:0] track_pos_q;

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      tracking_q  <= 1'b0;
      track_pos_q <= '0;
    end else if (clr_i) begin
      ref_count_q <= '0;
      tracking_q  <= 1'b0;
    end else begin
      ref_count_q <= ref_count_q + CountW'(push) - CountW'(pop);
      if (tracking_q && pop) begin
        if (track_pos_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          track_pos_q <= track_pos_q - 1'b1;
        end
      end else if (!tracking_q && push && track_i) begin
        tracking_q  <= 1'b1;
        track_pos_q <= ref_count_q - CountW'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!tracking_q && push && track_i) begin
      track_data_q <= in_data_i;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_range :
  assert property (@(posedge clk_i) !rst_ni || ref_count_q <= CountW'(Depth));
  a_count :
  assert property (@(posedge clk_i) !rst_ni || count == ref_count_q);
  a_no_overflow :
  assert property (@(posedge clk_i) !rst_ni || in_ready == (ref_count_q != CountW'(Depth)));
  a_no_underflow :
  assert property (@(posedge clk_i) !rst_ni || out_valid == (ref_count_q != '0));
  a_track_inside :
  assert property (@(posedge clk_i) !rst_ni || !tracking_q || track_pos_q < ref_count_q);
  a_order :
  assert property (@(posedge clk_i) !rst_ni || !(tracking_q && track_pos_q == '0 && out_valid) ||
                   out_data == track_data_q);

  // ===========================================================================
  // Invariants of the storage
  // ===========================================================================
  // The write pointer leads the read pointer by the fill, and the followed
  // word sits at its position behind the read pointer. Both make the
  // induction step close.
  logic [PtrW:0] gap_sum;
  logic [PtrW:0] track_sum;
  logic [PtrW-1:0] wr_expect;
  logic [PtrW-1:0] track_addr;

  assign gap_sum    = (PtrW + 1)'(u_fifo.rd_ptr_q) + (PtrW + 1)'(ref_count_q);
  assign wr_expect  = (gap_sum >= (PtrW + 1)'(Depth)) ? PtrW'(gap_sum - (PtrW + 1)'(Depth)) :
      PtrW'(gap_sum);
  assign track_sum  = (PtrW + 1)'(u_fifo.rd_ptr_q) + (PtrW + 1)'(track_pos_q);
  assign track_addr = (track_sum >= (PtrW + 1)'(Depth)) ? PtrW'(track_sum - (PtrW + 1)'(Depth)) :
      PtrW'(track_sum);

  a_rd_range :
  assert property (@(posedge clk_i) !rst_ni || u_fifo.rd_ptr_q <= PtrW'(Depth - 1));
  a_wr_gap :
  assert property (@(posedge clk_i) !rst_ni || u_fifo.wr_ptr_q == wr_expect);
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    a_track_stored :
    assert property (@(posedge clk_i) !rst_ni || !tracking_q || track_addr != PtrW'(e) ||
                     u_fifo.mem_q[e] == track_data_q);
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  c_full :
  cover property (@(posedge clk_i) rst_ni && ref_count_q == CountW'(Depth) && pop && push);

endmodule
