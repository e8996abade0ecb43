// =============================================================================
// zb_ce_cell_store.sv : four-slot cell store, ring records, interlock
// =============================================================================

module zb_ce_cell_store
  import zb_pkg::*;
  import zb_ce_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // ring allocation
    input  logic                              alloc_i,
    input  logic                              alloc_marker_i,
    input  zb_mark_e                          alloc_mark_i,
    input  zb_sym_desc_t                      alloc_desc_i,
    input  logic signed      [     MoveW-1:0] alloc_move_i,
    output logic                              alloc_ok_o,
    input  logic                              complete_i,
    output zb_ce_entry_idx_t                  wr_count_o,
    // writer port
    input  logic                              wr_req_i,
    input  logic             [     WordW-1:0] wr_word_i,
    input  logic             [StoreWordW-1:0] wr_data_i,
    output logic                              wr_gnt_o,
    // read ports, highest priority first
    input  logic                              diff_req_i,
    input  zb_ce_slot_t                       diff_slot_i,
    input  logic             [     WordW-1:0] diff_word_i,
    output logic                              diff_gnt_o,
    output logic                              diff_rvalid_o,
    input  logic                              ti_req_i,
    input  zb_ce_slot_t                       ti_slot_i,
    input  logic             [     WordW-1:0] ti_word_i,
    output logic                              ti_gnt_o,
    output logic                              ti_rvalid_o,
    input  logic                              walk_req_i,
    input  zb_ce_slot_t                       walk_slot_i,
    input  logic             [     WordW-1:0] walk_word_i,
    output logic                              walk_gnt_o,
    output logic                              walk_rvalid_o,
    output logic             [StoreWordW-1:0] rdata_o,
    // common phase
    input  logic                              cpe_valid_i,
    input  zb_cpe_t                           cpe_i,
    // reader position
    input  zb_ce_entry_idx_t                  rd_entry_i,
    input  logic                              rd_started_i,
    input  logic             [       WordW:0] rd_pos_i,
    // ring records
    output zb_ce_entry_t     [     Slots-1:0] entry_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Ring bookkeeping
  // ===========================================================================
  zb_ce_entry_idx_t wr_count_q;
  zb_ce_entry_idx_t wr_entry;
  zb_ce_entry_idx_t alloc_ahead;
  zb_ce_entry_idx_t write_ahead;
  zb_ce_entry_t [Slots-1:0] entry_q;
  zb_ce_slot_t wr_slot;
  logic alloc;

  assign alloc_ahead = wr_count_q - rd_entry_i;
  assign wr_entry = wr_count_q - 1'b1;
  assign write_ahead = wr_entry - rd_entry_i;
  assign wr_slot = wr_entry[1:0];
  assign alloc_ok_o = (alloc_ahead < EntryW'(Slots)) ||
      ((alloc_ahead == EntryW'(Slots)) && rd_started_i);
  assign alloc = alloc_i && alloc_ok_o;
  assign wr_count_o = wr_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_count_q <= '0;
    end else if (alloc) begin
      wr_count_q <= wr_count_q + 1'b1;
    end
  end

  // records
  for (genvar s = 0; s < Slots; s++) begin : g_entry
    logic cpe_hit;

    assign cpe_hit = cpe_valid_i && !entry_q[s].marker && (entry_q[s].desc.seq == cpe_i.seq);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[s] <= '0;
      end else if (alloc && (wr_count_q[1:0] == 2'(s))) begin
        entry_q[s].marker      <= alloc_marker_i;
        entry_q[s].mark        <= alloc_mark_i;
        entry_q[s].complete    <= alloc_marker_i;
        entry_q[s].phase_valid <= 1'b0;
        entry_q[s].phase       <= '0;
        entry_q[s].desc        <= alloc_desc_i;
        entry_q[s].move        <= alloc_move_i;
      end else begin
        if (complete_i && (wr_slot == 2'(s))) begin
          entry_q[s].complete <= 1'b1;
        end
        if (cpe_hit) begin
          entry_q[s].phase_valid <= 1'b1;
          entry_q[s].phase       <= cpe_i.phase;
        end
      end
    end
  end

  assign entry_o = entry_q;

  // ===========================================================================
  // Access schedule
  // ===========================================================================
  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_DIFF = 2'd1,
    OWNER_TI   = 2'd2,
    OWNER_WALK = 2'd3
  } owner_e;

  logic write_turn_q;
  logic wr_clear;
  owner_e owner;
  owner_e owner_q;
  zb_ce_slot_t rd_slot;
  logic [WordW-1:0] rd_word;
  logic ram_en;
  logic ram_we;
  logic [StoreAddrW-1:0] ram_addr;
  logic [StoreAddrW-1:0] slot_base_wr;
  logic [StoreAddrW-1:0] slot_base_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q <= 1'b0;
      owner_q      <= OWNER_NONE;
    end else begin
      write_turn_q <= !write_turn_q;
      owner_q      <= owner;
    end
  end

  // The writer may only pass the carrier walk of the reader when it
  // shares a slot with the reader's current entry.
  assign wr_clear = (write_ahead != EntryW'(Slots)) ||
      (rd_started_i && ({1'b0, wr_word_i} < rd_pos_i));
  assign wr_gnt_o = write_turn_q && wr_req_i && wr_clear;

  always_comb begin
    owner   = OWNER_NONE;
    rd_slot = walk_slot_i;
    rd_word = walk_word_i;
    if (!write_turn_q) begin
      if (diff_req_i) begin
        owner   = OWNER_DIFF;
        rd_slot = diff_slot_i;
        rd_word = diff_word_i;
      end else if (ti_req_i) begin
        owner   = OWNER_TI;
        rd_slot = ti_slot_i;
        rd_word = ti_word_i;
      end else if (walk_req_i) begin
        owner = OWNER_WALK;
      end
    end
  end

  assign diff_gnt_o = (owner == OWNER_DIFF);
  assign ti_gnt_o = (owner == OWNER_TI);
  assign walk_gnt_o = (owner == OWNER_WALK);
  assign diff_rvalid_o = (owner_q == OWNER_DIFF);
  assign ti_rvalid_o = (owner_q == OWNER_TI);
  assign walk_rvalid_o = (owner_q == OWNER_WALK);

  assign slot_base_wr = StoreAddrW'(wr_slot) * StoreAddrW'(SlotWords);
  assign slot_base_rd = StoreAddrW'(rd_slot) * StoreAddrW'(SlotWords);
  assign ram_we = wr_gnt_o;
  assign ram_en = wr_gnt_o || (owner != OWNER_NONE);
  assign ram_addr = ram_we ? slot_base_wr + StoreAddrW'(wr_word_i) :
      slot_base_rd + StoreAddrW'(rd_word);

  zb_ram_sp #(
      .Depth(StoreWords),
      .Width(StoreWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wmask_i({StoreWordW{1'b1}}),
      .wdata_i(wr_data_i),
      .rdata_o(rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `ZB_ASSERT(cs_ring_not_over, alloc_ahead <= EntryW'(Slots + 1))
  `ZB_ASSERT(cs_write_after_alloc, wr_req_i |-> alloc_ahead != '0)
  `ZB_ASSERT(cs_diff_follows_write, $past(wr_gnt_o) && diff_req_i |-> diff_gnt_o)
  `ZB_ASSERT(cs_complete_once, complete_i |-> !entry_q[wr_slot].complete)
  `ZB_ASSERT_NEVER(cs_one_owner, wr_gnt_o && (owner != OWNER_NONE))
  `ZB_COVER(cs_interlock_wait, write_turn_q && wr_req_i && !wr_clear)

endmodule
