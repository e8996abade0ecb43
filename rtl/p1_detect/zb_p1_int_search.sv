// =============================================================================
// zb_p1_int_search.sv : P1 integer carrier offset search
// =============================================================================

module zb_p1_int_search
  import zb_pkg::*;
#(
    localparam int Log2N = 10,
    localparam int SmpW  = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // fill the carrier window ahead of the bins
    input  logic                    prepare_i,
    input  logic                    start_i,
    input  logic                    flush_i,
    input  logic        [      5:0] range_i,
    // carrier distribution stream
    output logic                    cds_start_o,
    output logic        [Log2N-1:0] cds_first_o,
    output logic                    cds_pop_o,
    input  logic                    cds_valid_i,
    input  logic                    cds_bit_i,
    // bin reads
    output logic                    rd_valid_o,
    output logic        [Log2N-1:0] rd_bin_o,
    input  logic                    rd_valid_i,
    input  logic signed [ SmpW-1:0] rd_re_i,
    input  logic signed [ SmpW-1:0] rd_im_i,
    // result
    output logic                    done_o,
    output logic signed [      7:0] shift_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int MaxShift = P1SearchMax;
  localparam int Shifts = 2 * MaxShift + 1;
  localparam int ShiftIdxW = $clog2(Shifts);
  localparam int CenterBin = 426;
  localparam int PowerW = 24;
  localparam int AccW = 34;
  localparam int SquareW = 2 * SmpW + 1;
  localparam int BinCountW = Log2N + 1;
  // first carrier of the window at bin 0
  localparam int WindowFirst = CenterBin - MaxShift;
  localparam int FillW = $clog2(Shifts + 1);

  typedef enum logic [2:0] {
    SEARCH_IDLE,
    SEARCH_FILL,
    SEARCH_READY,
    SEARCH_STREAM,
    SEARCH_PICK,
    SEARCH_DONE
  } search_state_e;

  search_state_e state_q;
  logic [BinCountW-1:0] issued_q;
  logic [BinCountW-1:0] returned_q;

  // ===========================================================================
  // Bin stream
  // ===========================================================================
  assign rd_valid_o = (state_q == SEARCH_STREAM) && !issued_q[Log2N];
  assign rd_bin_o   = issued_q[Log2N-1:0];

  // ===========================================================================
  // Carrier window
  // ===========================================================================
  // At bin f the window holds carriers f + 394 to f + 458, the ones that the
  // 65 shifts read, and it moves up by one carrier per returned power.
  logic [Shifts-1:0] window_q;
  logic [FillW-1:0] fill_q;
  logic fill_pop;
  logic [Shifts-1:0] taps;
  logic [Shifts-1:0] taps_q;
  logic [PowerW-1:0] power_q;
  logic power_valid_q;
  logic [SquareW-1:0] square;

  for (genvar j = 0; j < Shifts; j++) begin : g_tap
    // shift s = j - 32 reads carrier f + 426 - s of bin f
    assign taps[j] = window_q[Shifts-1-j];
  end

  assign fill_pop    = (state_q == SEARCH_FILL) && cds_valid_i;
  assign cds_start_o = prepare_i;
  assign cds_first_o = Log2N'(WindowFirst);
  assign cds_pop_o   = fill_pop || rd_valid_i;

  assign square = SquareW'(rd_re_i * rd_re_i) + SquareW'(rd_im_i * rd_im_i);

  always_ff @(posedge clk_i) begin
    if (fill_pop || rd_valid_i) begin
      window_q <= {cds_bit_i, window_q[Shifts-1:1]};
    end
    if (rd_valid_i) begin
      taps_q  <= taps;
      power_q <= PowerW'((square + SquareW'(1 << 7)) >> 8);
    end
  end

  // ===========================================================================
  // Shift accumulators
  // ===========================================================================
  logic [AccW-1:0] acc_q[Shifts];

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Shifts; j++) begin
      if (start_i) begin
        acc_q[j] <= '0;
      end else if (power_valid_q && taps_q[j]) begin
        acc_q[j] <= acc_q[j] + AccW'(power_q);
      end
    end
  end

  // ===========================================================================
  // Best shift in range
  // ===========================================================================
  logic [5:0] range;
  logic [ShiftIdxW-1:0] pick_q;
  logic [ShiftIdxW-1:0] pick_last;
  logic [ShiftIdxW-1:0] best_q;
  logic [AccW-1:0] best_acc_q;
  logic first_q;

  assign range     = (range_i > 6'(MaxShift)) ? 6'(MaxShift) : range_i;
  assign pick_last = ShiftIdxW'(MaxShift) + ShiftIdxW'(range);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SEARCH_IDLE;
      issued_q      <= '0;
      returned_q    <= '0;
      power_valid_q <= 1'b0;
      pick_q        <= '0;
      best_q        <= '0;
      best_acc_q    <= '0;
      first_q       <= 1'b0;
      fill_q        <= '0;
    end else begin
      power_valid_q <= rd_valid_i;
      case (state_q)
        SEARCH_IDLE: begin
          if (prepare_i) begin
            state_q <= SEARCH_FILL;
            fill_q  <= '0;
          end
        end
        SEARCH_FILL: begin
          if (fill_pop) begin
            fill_q <= fill_q + 1'b1;
            if (fill_q == FillW'(Shifts - 1)) begin
              state_q <= SEARCH_READY;
            end
          end
        end
        SEARCH_READY: begin
          if (start_i) begin
            state_q    <= SEARCH_STREAM;
            issued_q   <= '0;
            returned_q <= '0;
          end
        end
        SEARCH_STREAM: begin
          if (rd_valid_o) begin
            issued_q <= issued_q + 1'b1;
          end
          if (rd_valid_i) begin
            returned_q <= returned_q + 1'b1;
          end
          // wait one more clock for the last power to be added
          if (returned_q[Log2N] && !power_valid_q) begin
            state_q <= SEARCH_PICK;
            pick_q  <= ShiftIdxW'(MaxShift) - ShiftIdxW'(range);
            first_q <= 1'b1;
          end
        end
        SEARCH_PICK: begin
          first_q <= 1'b0;
          if (first_q || acc_q[pick_q] > best_acc_q) begin
            best_q     <= pick_q;
            best_acc_q <= acc_q[pick_q];
          end
          pick_q <= pick_q + 1'b1;
          if (pick_q == pick_last) begin
            state_q <= SEARCH_DONE;
          end
        end
        default: begin
          state_q <= SEARCH_IDLE;
        end
      endcase
      if (flush_i) begin
        state_q <= SEARCH_IDLE;
      end
    end
  end

  assign done_o  = (state_q == SEARCH_DONE);
  assign shift_o = 8'(best_q) - 8'(MaxShift);

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(start_when_ready, start_i |-> state_q == SEARCH_READY)
  `ZB_ASSERT(carrier_ahead_of_bins, rd_valid_i |-> cds_valid_i)
  `ZB_ASSERT(returns_follow_issues, rd_valid_i |-> returned_q < issued_q)
  `ZB_ASSERT_KNOWN(done_known, done_o)

endmodule
