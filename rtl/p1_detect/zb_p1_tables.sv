// =============================================================================
// zb_p1_tables.sv : P1 tables from the table write bus
// =============================================================================

module zb_p1_tables
  import zb_pkg::*;
#(
    localparam int CdsBits = 1024,
    localparam int MssBits = 384,
    localparam int S1Count = 8,
    localparam int S1Bits  = 64,
    localparam int S2Count = 16,
    localparam int S2Bits  = 256
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 tbl_wr_valid_i,
    input  zb_tbl_wr_t                           tbl_wr_i,
    output logic       [CdsBits-1:0]             cds_o,
    output logic       [MssBits-1:0]             mss_o,
    output logic       [S1Count-1:0][S1Bits-1:0] s1_o,
    output logic       [S2Count-1:0][S2Bits-1:0] s2_o
);

  `include "zb_assert.svh"

  localparam int WordW = 32;
  localparam int MssWords = MssBits / WordW;
  localparam int S1Words = S1Count * S1Bits / WordW;
  localparam int S2Words = S2Count * S2Bits / WordW;
  // carriers above 852 do not exist and read as inactive
  localparam int CdsUsed = 853;

  // The tables are data, not control state, and must survive the datapath
  // reset, so their flops have no reset.
  logic [CdsUsed-1:0] cds_q;
  logic [MssBits-1:0] mss_q;
  logic [S1Words*WordW-1:0] s1_q;
  logic [S2Words*WordW-1:0] s2_q;

  always_ff @(posedge clk_i) begin
    if (tbl_wr_valid_i) begin
      case (tbl_wr_i.tbl)
        TBL_P1_CDS: begin
          for (int b = 0; b < WordW; b++) begin
            if (int'(tbl_wr_i.addr) * WordW + b < CdsUsed) begin
              cds_q[int'(tbl_wr_i.addr)*WordW+b] <= tbl_wr_i.data[b];
            end
          end
        end
        TBL_P1_MSS: begin
          if (tbl_wr_i.addr < TblAddrW'(MssWords)) begin
            mss_q[tbl_wr_i.addr*WordW+:WordW] <= tbl_wr_i.data;
          end
        end
        TBL_P1_S1: begin
          if (tbl_wr_i.addr < TblAddrW'(S1Words)) begin
            s1_q[tbl_wr_i.addr*WordW+:WordW] <= tbl_wr_i.data;
          end
        end
        TBL_P1_S2: begin
          if (tbl_wr_i.addr < TblAddrW'(S2Words)) begin
            s2_q[tbl_wr_i.addr*WordW+:WordW] <= tbl_wr_i.data;
          end
        end
        default: ;
      endcase
    end
  end

  assign cds_o = {{(CdsBits - CdsUsed) {1'b0}}, cds_q};
  assign mss_o = mss_q;
  assign s1_o  = s1_q;
  assign s2_o  = s2_q;

  // the P1 tables have one bank
  logic unused_bank;
  assign unused_bank = tbl_wr_i.bank;

  `ZB_ASSERT_KNOWN(tbl_wr_valid_known, tbl_wr_valid_i)

endmodule
