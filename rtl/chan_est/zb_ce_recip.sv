// =============================================================================
// zb_ce_recip.sv : pilot amplitude reciprocal, seed and Newton steps
// =============================================================================

module zb_ce_recip
  import zb_ce_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [      15:0] amp_i,
    output logic              done_o,
    output logic [RecipW-1:0] recip_o,
    output logic [       1:0] shift_o
);

  `include "zb_assert.svh"

  localparam int SeedBits = 6;
  localparam int Seeds = 1 << SeedBits;
  localparam int Steps = 2;
  localparam int ProdW = 34;
  localparam logic [15:0] AmpMin = 16'd8192;

  // ===========================================================================
  // Seed table
  // ===========================================================================
  typedef logic [RecipW-1:0] seed_table_t[Seeds];

  function automatic seed_table_t make_seeds();
    seed_table_t table_value;
    for (int i = 0; i < Seeds; i++) begin
      table_value[i] = RecipW'((64'd1 << 32) / 64'(32768 + 512 * i + 256));
    end
    return table_value;
  endfunction

  localparam seed_table_t SeedTable = make_seeds();

  // ===========================================================================
  // Normalize and iterate
  // ===========================================================================
  typedef enum logic [1:0] {
    RC_IDLE   = 2'd0,
    RC_ERROR  = 2'd1,
    RC_UPDATE = 2'd2,
    RC_DONE   = 2'd3
  } rc_state_e;

  rc_state_e state_q;
  logic [15:0] amp;
  logic [15:0] mant_q;
  logic [15:0] mant;
  logic [1:0] shift_q;
  logic [1:0] shift;
  logic [RecipW-1:0] recip_q;
  logic [ProdW-1:0] error_q;
  logic [ProdW-1:0] error;
  logic [ProdW+RecipW-1:0] update;
  logic [0:0] step_q;

  assign amp = (amp_i < AmpMin) ? AmpMin : amp_i;

  always_comb begin
    if (amp[15]) begin
      shift = 2'd0;
    end else if (amp[14]) begin
      shift = 2'd1;
    end else begin
      shift = 2'd2;
    end
  end

  assign mant   = amp << shift;
  assign error  = (ProdW'(1) << 33) - ProdW'(mant_q) * ProdW'(recip_q);
  assign update = (ProdW + RecipW)'(recip_q) * (ProdW + RecipW)'(error_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RC_IDLE;
      mant_q  <= '0;
      shift_q <= '0;
      recip_q <= '0;
      error_q <= '0;
      step_q  <= '0;
    end else begin
      case (state_q)
        RC_IDLE: begin
          if (start_i) begin
            mant_q  <= mant;
            shift_q <= shift;
            recip_q <= SeedTable[mant[14:15-SeedBits]];
            step_q  <= '0;
            state_q <= RC_ERROR;
          end
        end
        RC_ERROR: begin
          error_q <= error;
          state_q <= RC_UPDATE;
        end
        RC_UPDATE: begin
          recip_q <= RecipW'(update >> 32);
          step_q  <= step_q + 1'b1;
          state_q <= (32'(step_q) == Steps - 1) ? RC_DONE : RC_ERROR;
        end
        default: begin
          state_q <= RC_IDLE;
        end
      endcase
    end
  end

  assign done_o  = (state_q == RC_DONE);
  assign recip_o = recip_q;
  assign shift_o = shift_q;

  `ZB_ASSERT(recip_start_idle, start_i |-> state_q == RC_IDLE)
  `ZB_ASSERT(recip_error_positive, state_q == RC_UPDATE |-> !error_q[ProdW-1])

endmodule
