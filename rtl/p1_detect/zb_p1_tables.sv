// =============================================================================
// zb_p1_tables.sv : P1 table RAM with serial readers
// =============================================================================

module zb_p1_tables
  import zb_pkg::*;
#(
    localparam int Log2N = 10,
    localparam int WordW = 32,
    localparam int PatternCount = 16,
    localparam int GroupW = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     tbl_wr_valid_i,
    input  zb_tbl_wr_t                               tbl_wr_i,
    // carrier distribution, one carrier per pop from cds_first_i on
    input  logic                                     cds_start_i,
    input  logic       [       Log2N-1:0]            cds_first_i,
    input  logic                                     cds_pop_i,
    output logic                                     cds_valid_o,
    output logic                                     cds_bit_o,
    // scrambling and pattern words of one group of 32 active carriers
    input  logic                                     group_start_i,
    input  logic                                     group_take_i,
    output logic                                     group_valid_o,
    output logic       [      GroupW-1:0]            group_idx_o,
    output logic       [       WordW-1:0]            group_mss_o,
    output logic       [PatternCount-1:0][WordW-1:0] group_pattern_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int Depth = 256;
  localparam int AddrW = $clog2(Depth);
  localparam int CdsWords = 27;
  localparam int MssWords = 12;
  localparam int S1Words = 16;
  localparam int S2Words = 128;
  localparam logic [AddrW-1:0] CdsBase = 8'd0;
  localparam logic [AddrW-1:0] MssBase = 8'd32;
  localparam logic [AddrW-1:0] S1Base = 8'd48;
  localparam logic [AddrW-1:0] S2Base = 8'd64;
  // carriers above 852 do not exist and read as inactive
  localparam int Carriers = 853;
  localparam int Groups = 12;
  localparam int BitW = $clog2(WordW);
  localparam int LeftW = BitW + 1;
  localparam int LoadW = 5;

  // ===========================================================================
  // Table writes
  // ===========================================================================
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;

  always_comb begin
    wr_en   = 1'b0;
    wr_addr = '0;
    if (tbl_wr_valid_i) begin
      case (tbl_wr_i.tbl)
        TBL_P1_CDS: begin
          wr_en   = tbl_wr_i.addr < TblAddrW'(CdsWords);
          wr_addr = CdsBase + AddrW'(tbl_wr_i.addr);
        end
        TBL_P1_MSS: begin
          wr_en   = tbl_wr_i.addr < TblAddrW'(MssWords);
          wr_addr = MssBase + AddrW'(tbl_wr_i.addr);
        end
        TBL_P1_S1: begin
          wr_en   = tbl_wr_i.addr < TblAddrW'(S1Words);
          wr_addr = S1Base + AddrW'(tbl_wr_i.addr);
        end
        TBL_P1_S2: begin
          wr_en   = tbl_wr_i.addr < TblAddrW'(S2Words);
          wr_addr = S2Base + AddrW'(tbl_wr_i.addr);
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // RAM, writes first, then the carrier stream, then the group loader
  // ===========================================================================
  logic             cds_req;
  logic [AddrW-1:0] cds_addr;
  logic             group_req;
  logic [AddrW-1:0] group_addr;
  logic             cds_issue;
  logic             group_issue;
  logic             ram_en;
  logic [AddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_rdata;

  assign cds_issue   = cds_req && !wr_en;
  assign group_issue = group_req && !wr_en && !cds_req;
  assign ram_en      = wr_en || cds_issue || group_issue;
  assign ram_addr    = wr_en ? wr_addr : cds_issue ? cds_addr : group_addr;

  // The tables are data, not control state, and survive the datapath reset.
  zb_ram_sp #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (wr_en),
      .addr_i (ram_addr),
      .wmask_i('1),
      .wdata_i(tbl_wr_i.data),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Carrier distribution stream
  // ===========================================================================
  logic [     WordW-1:0] cur_q;
  logic [     LeftW-1:0] cur_left_q;
  logic [     WordW-1:0] next_q;
  logic [     LeftW-1:0] next_left_q;
  logic                  next_valid_q;
  logic                  cds_wait_q;
  logic [Log2N-BitW-1:0] fetch_word_q;
  logic [      BitW-1:0] skip_q;
  logic                  first_q;
  logic [     Log2N-1:0] carrier_q;
  logic [     LeftW-1:0] left_after;
  logic                  pop;
  logic                  move;
  logic [      BitW-1:0] skip;

  assign pop        = cds_pop_i && (cur_left_q != '0);
  assign left_after = cur_left_q - LeftW'(pop);
  assign move       = (left_after == '0) && next_valid_q;
  assign skip       = first_q ? skip_q : '0;
  assign cds_req    = !next_valid_q && !cds_wait_q && !cds_start_i;
  assign cds_addr   = CdsBase + AddrW'(fetch_word_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_left_q   <= '0;
      next_left_q  <= '0;
      next_valid_q <= 1'b1;
      cds_wait_q   <= 1'b0;
      fetch_word_q <= '0;
      skip_q       <= '0;
      first_q      <= 1'b0;
      carrier_q    <= '0;
    end else if (cds_start_i) begin
      // a read in flight belongs to the previous stream and is not taken
      cur_left_q   <= '0;
      next_valid_q <= 1'b0;
      cds_wait_q   <= 1'b0;
      fetch_word_q <= cds_first_i[Log2N-1:BitW];
      skip_q       <= cds_first_i[BitW-1:0];
      first_q      <= 1'b1;
      carrier_q    <= cds_first_i;
    end else begin
      cds_wait_q <= cds_issue;
      if (cds_issue) begin
        fetch_word_q <= fetch_word_q + 1'b1;
      end
      if (pop) begin
        carrier_q <= carrier_q + 1'b1;
      end
      if (move) begin
        cur_left_q <= next_left_q;
      end else begin
        cur_left_q <= left_after;
      end
      if (cds_wait_q) begin
        next_left_q  <= LeftW'(WordW) - LeftW'(skip);
        next_valid_q <= 1'b1;
        first_q      <= 1'b0;
      end else if (move) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      cur_q <= next_q;
    end else if (pop) begin
      cur_q <= cur_q >> 1;
    end
    if (cds_wait_q) begin
      next_q <= ram_rdata >> skip;
    end
  end

  assign cds_valid_o = (cur_left_q != '0);
  assign cds_bit_o   = cur_q[0] && (carrier_q < Log2N'(Carriers));

  // ===========================================================================
  // Group loader
  // ===========================================================================
  // Group g covers active carriers 32g to 32g + 31. Its first word is the
  // scrambling word, then one word per pattern of the field it lies in.
  logic [GroupW-1:0] group_q;
  logic [ LoadW-1:0] load_q;
  logic              loading_q;
  logic              group_valid_q;
  logic              group_wait_q;
  logic [ LoadW-1:0] tag_q;
  logic              field_s1;
  logic [ LoadW-1:0] load_count;
  logic [       2:0] s2_word;
  logic [ WordW-1:0] mss_q;
  logic [ WordW-1:0] pattern_q     [PatternCount];

  assign field_s1   = (group_q < GroupW'(2)) || (group_q >= GroupW'(Groups - 2));
  assign load_count = field_s1 ? LoadW'(9) : LoadW'(17);
  assign s2_word    = group_q[2:0] - 3'd2;
  assign group_req  = loading_q && !group_start_i;

  always_comb begin
    if (load_q == '0) begin
      group_addr = MssBase + AddrW'(group_q);
    end else if (field_s1) begin
      group_addr = S1Base + AddrW'({load_q[3:0] - 4'd1, group_q[0]});
    end else begin
      group_addr = S2Base + AddrW'({load_q[3:0] - 4'd1, s2_word});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q       <= '0;
      load_q        <= '0;
      loading_q     <= 1'b0;
      group_valid_q <= 1'b0;
      group_wait_q  <= 1'b0;
      tag_q         <= '0;
    end else if (group_start_i) begin
      group_q       <= '0;
      load_q        <= '0;
      loading_q     <= 1'b1;
      group_valid_q <= 1'b0;
      group_wait_q  <= 1'b0;
    end else begin
      group_wait_q <= group_issue;
      tag_q        <= load_q;
      if (group_issue) begin
        load_q <= load_q + 1'b1;
        if (load_q == load_count - 1'b1) begin
          loading_q <= 1'b0;
        end
      end
      if (group_wait_q && !loading_q && tag_q == load_count - 1'b1) begin
        group_valid_q <= 1'b1;
      end
      if (group_take_i) begin
        group_valid_q <= 1'b0;
        if (group_q != GroupW'(Groups - 1)) begin
          group_q   <= group_q + 1'b1;
          load_q    <= '0;
          loading_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_wait_q) begin
      if (tag_q == '0) begin
        mss_q <= ram_rdata;
      end else begin
        pattern_q[tag_q[3:0]-4'd1] <= ram_rdata;
      end
    end
  end

  assign group_valid_o = group_valid_q;
  assign group_idx_o   = group_q;
  assign group_mss_o   = mss_q;
  for (genvar p = 0; p < PatternCount; p++) begin : g_pattern
    assign group_pattern_o[p] = pattern_q[p];
  end

  // the P1 tables have one bank
  logic unused_bank;
  assign unused_bank = tbl_wr_i.bank;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT_KNOWN(tbl_wr_valid_known, tbl_wr_valid_i)
  `ZB_ASSERT_NEVER(take_without_group, group_take_i && !group_valid_q)
  `ZB_ASSERT_NEVER(pop_without_carrier, cds_pop_i && !cds_valid_o)

endmodule
