// =============================================================================
// zb_eq_demapper.sv : bit-pair serializer and max-log LLRs
// =============================================================================

module zb_eq_demapper
  import zb_pkg::*;
  import zb_eq_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // cell FIFO head
    input  logic        cell_valid_i,
    input  zb_eq_dem_t  cell_i,
    output logic        cell_pop_o,
    // output FIFO slot reservation
    input  logic        slot_free_i,
    output logic        slot_take_o,
    // beats, one per reserved slot
    output logic        beat_valid_o,
    output zb_eq_beat_t beat_o
);

  `include "zb_assert.svh"

  localparam int Stages = 4;
  localparam int GW = UW + 1;  // folds, 14 fractional bits
  localparam int MagW = UW;  // |g| + 1 and e, 14 fractional bits
  localparam int SquareW = 2 * MagW + 1;
  localparam int ProdFullW = WW + DW;
  localparam int DistShift = 2 * UFracW - DFracW;
  localparam int LlrShift = WFracW + DFracW - 4;
  localparam logic [MagW-1:0] One = MagW'(1 << UFracW);
  localparam logic [LlrW-2:0] LlrMax = {(LlrW - 1) {1'b1}};
  localparam int LlrKeepShift = LlrShift - 2;  // 1/64 nat

  typedef enum logic [1:0] {
    KIND_LLR   = 2'd0,
    KIND_CELL  = 2'd1,
    KIND_CLOSE = 2'd2
  } kind_e;

  // per-beat context that rides along the LLR pipeline
  typedef struct packed {
    kind_e                kind;
    logic                 bpsk;
    logic                 rot;
    logic                 erased;
    logic [LlrW-1:0]      rot_llr_re;
    logic [LlrW-1:0]      rot_llr_im;
    logic [PairW-1:0]     pair;
    logic                 last;
    logic signed [YW-1:0] y_re;
    logic signed [YW-1:0] y_im;
    logic [WW-1:0]        w;
    zb_eq_tag_t           tag;
    logic [CsiW-1:0]      csi;
  } ctx_t;

  typedef struct packed {
    logic [MagW-1:0] across;    // |g(j)| + 1, nearest level across the boundary
    logic [MagW-1:0] nearest;   // nearest level
    logic            negative;
  } dim_t;

  logic        [   Stages-1:0] valid_q;
  ctx_t                        ctx_q        [Stages];
  logic        [    PairW-1:0] pair_q;
  logic        [          2:0] bits;
  logic        [    PairW-1:0] beats_last;
  logic                        final_beat;
  logic                        issue;
  kind_e                       kind;
  dim_t                        dim_re;
  dim_t                        dim_im;
  dim_t                        dim_re_q;
  dim_t                        dim_im_q;
  logic        [       DW-1:0] dist_re_q;
  logic        [       DW-1:0] dist_im_q;
  logic                        negative_re_q[   2:3];
  logic                        negative_im_q[   2:3];
  logic        [ProdFullW-1:0] prod_re_q;
  logic        [ProdFullW-1:0] prod_im_q;
  logic signed [     LlrW-1:0] llr_re;
  logic signed [     LlrW-1:0] llr_im;
  logic signed [     LlrW-1:0] llr_re_q;
  logic signed [     LlrW-1:0] llr_im_q;
  zb_eq_cell_t                 head;
  logic                        csi_default;

  // ===========================================================================
  // Folds of one dimension
  // ===========================================================================
  function automatic dim_t fold(input logic signed [UW-1:0] u, input logic [2:0] width,
                                input logic [PairW-1:0] pair);
    logic signed [GW-1:0] g         [FoldMax];
    logic signed [GW-1:0] magnitude;
    logic signed [GW-1:0] chosen;
    logic signed [GW-1:0] last;
    dim_t                 result;
    g[0] = GW'(u);
    for (int j = 1; j < FoldMax; j++) begin
      magnitude = (g[j-1] < 0) ? -g[j-1] : g[j-1];
      if (j < int'(width)) begin
        g[j] = magnitude - (GW'(1 << UFracW) <<< (int'(width) - j));
      end else begin
        g[j] = g[j-1];
      end
    end
    chosen = g[pair];
    last = g[PairW'(width-1'b1)];
    result.negative = chosen < 0;
    result.across = MagW'((chosen < 0) ? -chosen : chosen) + One;
    magnitude = (last < 0) ? -last : last;
    result.nearest = (magnitude >= GW'(One)) ? MagW'(magnitude) - One : One - MagW'(magnitude);
    return result;
  endfunction

  // ===========================================================================
  // Serializer
  // ===========================================================================
  assign head = cell_i.equalized;

  always_comb begin
    if (head.tag.close) begin
      kind = KIND_CLOSE;
    end else if (head.tag.form) begin
      kind = KIND_CELL;
    end else begin
      kind = KIND_LLR;
    end
  end

  assign bits = dim_bits(head.tag.cons);
  assign beats_last = (kind == KIND_LLR) ? PairW'(bits - 1'b1) : '0;
  assign final_beat = (pair_q == beats_last);
  assign issue = cell_valid_i && slot_free_i;

  assign cell_pop_o = issue && final_beat;
  assign slot_take_o = issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q <= '0;
    end else if (issue) begin
      pair_q <= final_beat ? '0 : pair_q + 1'b1;
    end
  end

  // ===========================================================================
  // Stage 1: folds
  // ===========================================================================
  assign dim_re = fold(head.u_re, bits, pair_q);
  assign dim_im = fold(head.u_im, bits, pair_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_q[0] <= '{
        kind: kind,
        bpsk: head.tag.cons == CONST_BPSK,
        rot: cell_i.rot,
        erased: cell_i.erased,
        rot_llr_re: cell_i.llr[{pair_q, 1'b0}],
        rot_llr_im: cell_i.llr[{pair_q, 1'b1}],
        pair: pair_q,
        last: final_beat && (head.tag.eos || head.tag.close),
        y_re: head.y_re,
        y_im: head.y_im,
        w: head.w,
        tag: head.tag,
        csi: head.csi
    };
    dim_re_q <= dim_re;
    dim_im_q <= dim_im;
    for (int i = 1; i < Stages; i++) begin
      ctx_q[i] <= ctx_q[i-1];
    end
  end

  // ===========================================================================
  // Stage 2: distance difference
  // ===========================================================================
  function automatic logic [DW-1:0] distance(input logic [MagW-1:0] across,
                                             input logic [MagW-1:0] nearest);
    logic [SquareW-1:0] diff;
    // a^2 - b^2 as (a - b)(a + b), one product instead of two
    diff = SquareW'(across - nearest) * (SquareW'(across) + SquareW'(nearest));
    return DW'((diff + SquareW'(1 << (DistShift - 1))) >> DistShift);
  endfunction

  always_ff @(posedge clk_i) begin
    dist_re_q        <= distance(dim_re_q.across, dim_re_q.nearest);
    dist_im_q        <= distance(dim_im_q.across, dim_im_q.nearest);
    negative_re_q[2] <= dim_re_q.negative;
    negative_im_q[2] <= dim_im_q.negative;
  end

  // ===========================================================================
  // Stage 3: CSI weight
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    prod_re_q        <= weigh(ctx_q[1].w, dist_re_q);
    prod_im_q        <= weigh(ctx_q[1].w, dist_im_q);
    negative_re_q[3] <= negative_re_q[2];
    negative_im_q[3] <= negative_im_q[2];
  end

  // ===========================================================================
  // Stage 4: round, saturate, sign
  // ===========================================================================
  function automatic logic signed [LlrW-1:0] llr(input logic [ProdFullW-1:0] prod,
                                                 input logic negative);
    logic [ProdFullW:0] rounded;
    logic [LlrW-2:0]    magnitude;
    rounded   = ((ProdFullW + 1)'(prod) + ((ProdFullW + 1)'(1) << (LlrShift - 1))) >> LlrShift;
    magnitude = (rounded > (ProdFullW + 1)'(LlrMax)) ? LlrMax : rounded[LlrW-2:0];

    // A value from 1/64 to 1/32 nat leaves as one LSB rather than zero, so
    // its sign survives the rounding.
    if (rounded == '0 && prod[ProdFullW-1:LlrKeepShift] != '0) begin
      magnitude = (LlrW - 1)'(1);
    end
    return negative ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});
  endfunction

  assign llr_re = llr(prod_re_q, negative_re_q[3]);
  assign llr_im = ctx_q[2].bpsk ? '0 : llr(prod_im_q, negative_im_q[3]);

  always_ff @(posedge clk_i) begin
    llr_re_q <= ctx_q[2].rot ? ctx_q[2].rot_llr_re : llr_re;
    llr_im_q <= ctx_q[2].rot ? ctx_q[2].rot_llr_im : llr_im;
  end

  // ===========================================================================
  // Beat
  // ===========================================================================
  assign csi_default = ctx_q[Stages-1].tag.csi_default && (ctx_q[Stages-1].kind != KIND_CLOSE);

  always_comb begin
    beat_o.user.rsvd        = '0;
    beat_o.user.csi_default = csi_default;
    beat_o.user.aborted     = 1'b0;
    beat_o.user.erased      = (ctx_q[Stages-1].kind == KIND_CLOSE) || ctx_q[Stages-1].erased
                            || ctx_q[Stages-1].tag.erased;
    beat_o.user.cell_form   = (ctx_q[Stages-1].kind == KIND_CELL);
    beat_o.user.pair        = ctx_q[Stages-1].pair;
    beat_o.user.slot        = ctx_q[Stages-1].tag.slot;
    beat_o.user.frame_idx   = ctx_q[Stages-1].tag.frame_idx;
    beat_o.user.sym_idx     = ctx_q[Stages-1].tag.sym_idx;
    beat_o.user.car         = ctx_q[Stages-1].tag.car;
    beat_o.user.csi         = (ctx_q[Stages-1].kind == KIND_CLOSE) ? '0 : ctx_q[Stages-1].csi;
    beat_o.last             = ctx_q[Stages-1].last;
    case (ctx_q[Stages-1].kind)
      KIND_CELL: begin
        beat_o.data.llr_i = ctx_q[Stages-1].y_re;
        beat_o.data.llr_q = ctx_q[Stages-1].y_im;
      end
      KIND_CLOSE: begin
        beat_o.data = '0;
      end
      default: begin
        beat_o.data.llr_i = llr_re_q;
        beat_o.data.llr_q = llr_im_q;
      end
    endcase
  end

  assign beat_valid_o = valid_q[Stages-1];

  `ZB_ASSERT(demapper_across_covers_nearest, valid_q[0] |-> dim_re_q.across >= dim_re_q.nearest)
  `ZB_ASSERT(demapper_pair_range, cell_valid_i |-> pair_q <= beats_last)
  `ZB_ASSERT_KNOWN(demapper_valid_known, beat_valid_o)

endmodule
