// =============================================================================
// zb_eq_qdelay.sv : cyclic Q-delay realignment of rotated cells
// =============================================================================

module zb_eq_qdelay
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // cell FIFO head
    input  logic        head_valid_i,
    input  zb_eq_cell_t head_i,
    output logic        head_pop_o,
    // realigned cells in order
    output logic        out_valid_o,
    output zb_eq_pair_t out_o,
    input  logic        out_take_i
);

  `include "zb_assert.svh"

  typedef enum logic [2:0] {
    ACT_NONE,
    ACT_PAIR,   // pending I with the head Q
    ACT_WRAP,   // last I of the block with the first Q
    ACT_FLUSH,  // pending I with the Q part erased
    ACT_OPEN,   // first cell of a block, no output
    ACT_PASS,   // unrotated cell or closing beat
    ACT_DROP    // marker that closes no symbol
  } action_e;

  typedef struct packed {
    logic signed [UW-1:0] u_im;
    logic [WW-1:0]        w;
    logic [CsiW-1:0]      csi;
    logic                 csi_default;
  } q_part_t;

  logic        pend_valid_q;
  zb_eq_cell_t pend_q;
  q_part_t     first_q;
  logic        first_lost_q;
  logic        wrap_q;
  action_e     action;
  q_part_t     head_q_part;
  logic        fire;

  assign head_q_part = '{
          u_im: head_i.u_im,
          w: head_i.w,
          csi: head_i.csi,
          csi_default: head_i.tag.csi_default
      };

  // ===========================================================================
  // Action
  // ===========================================================================
  always_comb begin
    action = ACT_NONE;
    if (wrap_q) begin
      action = ACT_WRAP;
    end else if (head_valid_i) begin
      if (head_i.tag.rotated && !head_i.tag.block_first) begin
        action = ACT_PAIR;
      end else if (pend_valid_q) begin
        action = ACT_FLUSH;
      end else if (head_i.tag.rotated) begin
        action = ACT_OPEN;
      end else if (head_i.tag.close && !head_i.tag.eos) begin
        action = ACT_DROP;
      end else begin
        action = ACT_PASS;
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================
  always_comb begin
    out_o                           = '0;
    out_o.equalized                 = pend_q;
    out_o.equalized.u_im            = head_i.u_im;
    out_o.w_q                       = head_i.w;
    out_o.csi_q                     = head_i.csi;
    out_o.equalized.tag.csi_default = pend_q.tag.csi_default || head_i.tag.csi_default;
    case (action)
      ACT_WRAP: begin
        out_o.equalized.u_im            = first_q.u_im;
        out_o.w_q                       = first_q.w;
        out_o.csi_q                     = first_q.csi;
        out_o.equalized.tag.csi_default = pend_q.tag.csi_default || first_q.csi_default;
        // the first cell of a joined block was never delivered
        if (first_lost_q) begin
          out_o.equalized.u_im            = '0;
          out_o.w_q                       = '0;
          out_o.csi_q                     = '0;
          out_o.erased                    = 1'b1;
          out_o.equalized.tag.csi_default = pend_q.tag.csi_default;
        end
      end
      ACT_FLUSH: begin
        out_o.equalized.u_im            = '0;
        out_o.w_q                       = '0;
        out_o.csi_q                     = '0;
        out_o.erased                    = 1'b1;
        out_o.equalized.tag.csi_default = pend_q.tag.csi_default;
      end
      ACT_PASS: begin
        out_o.equalized = head_i;
        out_o.w_q = head_i.w;
        out_o.csi_q = head_i.csi;
      end
      default: ;
    endcase
  end

  assign out_valid_o = action inside {ACT_PAIR, ACT_WRAP, ACT_FLUSH, ACT_PASS};
  assign fire = out_valid_o && out_take_i;
  assign head_pop_o = (fire && (action inside {ACT_PAIR, ACT_PASS}))
                    || (action inside {ACT_OPEN, ACT_DROP});

  // ===========================================================================
  // Pending cell and first Q part
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      wrap_q       <= 1'b0;
    end else begin
      case (action)
        ACT_OPEN: begin
          pend_valid_q <= 1'b1;
          wrap_q       <= head_i.tag.block_last;
        end
        ACT_PAIR: begin
          if (fire) begin
            wrap_q <= head_i.tag.block_last;
          end
        end
        ACT_WRAP, ACT_FLUSH: begin
          if (fire) begin
            pend_valid_q <= 1'b0;
            wrap_q       <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (action == ACT_OPEN) begin
      pend_q       <= head_i;
      first_q      <= head_q_part;
      first_lost_q <= head_i.tag.block_joined;
    end else if (action == ACT_PAIR && fire) begin
      pend_q <= head_i;
    end
  end

  `ZB_ASSERT_NEVER(qdelay_pair_without_pending, action == ACT_PAIR && !pend_valid_q)
  `ZB_ASSERT_NEVER(qdelay_wrap_without_pending, wrap_q && !pend_valid_q)
  `ZB_ASSERT_HOLD(qdelay_out_hold, out_valid_o, out_take_i, out_o)
  `ZB_ASSERT_KNOWN(qdelay_valid_known, out_valid_o)
  `ZB_COVER(qdelay_flush, fire && action == ACT_FLUSH)
  `ZB_COVER(qdelay_wrap, fire && action == ACT_WRAP)

endmodule
