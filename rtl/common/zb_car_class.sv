// =============================================================================
// zb_car_class.sv : carrier class and pilot reference bit
// =============================================================================

module zb_car_class
  import zb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tbl_wr_valid_i,
    input  zb_tbl_wr_t               tbl_wr_i,
    input  logic                     in_valid_i,
    input  logic          [CarW-1:0] in_car_i,
    input  logic                     in_sos_i,
    input  zb_sym_desc_t             in_desc_i,
    output logic                     out_valid_o,
    output zb_car_class_e            out_class_o,
    output logic                     out_ref_o,
    output logic                     out_miso_o,
    output zb_car_tag_t              out_tag_o
);

  `include "zb_assert.svh"

  // ===========================================================================
  // Table geometry
  // ===========================================================================
  localparam int CpEntries = 1024;
  localparam int ResEntries = 512;
  localparam int CpIdxW = $clog2(CpEntries);
  localparam int ResIdxW = $clog2(ResEntries);
  localparam int CarRefWords = 1 << $clog2((KMax + 31) / 32);
  localparam int CarRefWordW = $clog2(CarRefWords);
  localparam int SymRefWords = 128;
  localparam int SymRefWordW = $clog2(SymRefWords);
  localparam int PosW = CarW + 1;
  localparam int ModW = 9;

  typedef struct packed {
    logic            valid;
    logic [CarW-1:0] car;
  } pos_entry_t;

  // ===========================================================================
  // Table writes
  // ===========================================================================
  logic tbl_wr;
  logic cp_wr;
  logic res_wr;
  logic car_ref_wr;
  logic sym_ref_wr;
  pos_entry_t tbl_entry;
  pos_entry_t cp_first_q[2];
  pos_entry_t res_first_q[2];

  assign tbl_wr = tbl_wr_valid_i;
  assign tbl_entry = '{valid: tbl_wr_i.data[31], car: tbl_wr_i.data[CarW-1:0]};
  assign cp_wr = tbl_wr && (tbl_wr_i.tbl == TBL_CP_POS) && (tbl_wr_i.addr < TblAddrW'(CpEntries));
  assign res_wr = tbl_wr && (tbl_wr_i.tbl == TBL_RES_POS) &&
      (tbl_wr_i.addr < TblAddrW'(ResEntries));
  assign car_ref_wr = tbl_wr && (tbl_wr_i.tbl == TBL_CAR_REF) &&
      (tbl_wr_i.addr < TblAddrW'(CarRefWords));
  assign sym_ref_wr = tbl_wr && (tbl_wr_i.tbl == TBL_SYM_REF) &&
      (tbl_wr_i.addr < TblAddrW'(SymRefWords));

  // The first entry of each list is kept in flops so that the walk can
  // compare carrier 0 without waiting for a RAM read. These flops are table
  // contents, not control state, so a datapath reset leaves them as written.
  always_ff @(posedge clk_i) begin
    if (cp_wr && (tbl_wr_i.addr == '0)) begin
      cp_first_q[tbl_wr_i.bank] <= tbl_entry;
    end
    if (res_wr && (tbl_wr_i.addr == '0)) begin
      res_first_q[tbl_wr_i.bank] <= tbl_entry;
    end
  end

  // ===========================================================================
  // Symbol context
  // ===========================================================================
  zb_sym_desc_t desc_q;
  // verilator lint_off UNUSEDSIGNAL
  zb_sym_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic [CarW-1:0] last_car;
  logic [ModW-1:0] dx;
  logic [ModW-1:0] scat_period;
  logic [ModW-1:0] scat_offset;
  logic [3:0] dy_mask;

  assign desc = in_sos_i ? in_desc_i : desc_q;

  always_comb begin
    case (desc.dx)
      DX_3:    dx = ModW'(3);
      DX_6:    dx = ModW'(6);
      DX_12:   dx = ModW'(12);
      default: dx = ModW'(24);
    endcase
    case (desc.dy)
      DY_2:    dy_mask = 4'd1;
      DY_4:    dy_mask = 4'd3;
      default: dy_mask = 4'd15;
    endcase
    case (desc.dy)
      DY_2:    scat_period = dx << 1;
      DY_4:    scat_period = dx << 2;
      default: scat_period = dx << 4;
    endcase
    scat_offset = dx * ModW'(desc.sym_idx[3:0] & dy_mask);
  end

  assign last_car = CarW'(fft_carriers(desc.fft_size, desc.ext) - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (in_valid_i && in_sos_i) begin
      desc_q <= in_desc_i;
    end
  end

  // ===========================================================================
  // Carrier counters
  // ===========================================================================
  logic [1:0] mod3_q;
  logic [1:0] mod3;
  logic [ModW-1:0] mod_dx_q;
  logic [ModW-1:0] mod_dx;
  logic [ModW-1:0] mod_scat_q;
  logic [ModW-1:0] mod_scat;
  logic odd3_q;
  logic odd3;
  logic odd_dx_q;
  logic odd_dx;

  assign mod3 = in_sos_i ? '0 : mod3_q;
  assign mod_dx = in_sos_i ? '0 : mod_dx_q;
  assign mod_scat = in_sos_i ? '0 : mod_scat_q;
  assign odd3 = in_sos_i ? 1'b0 : odd3_q;
  assign odd_dx = in_sos_i ? 1'b0 : odd_dx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mod3_q     <= '0;
      mod_dx_q   <= '0;
      mod_scat_q <= '0;
      odd3_q     <= 1'b0;
      odd_dx_q   <= 1'b0;
    end else if (in_valid_i) begin
      mod3_q     <= (mod3 == 2'd2) ? '0 : mod3 + 2'd1;
      mod_dx_q   <= (mod_dx == dx - 1'b1) ? '0 : mod_dx + 1'b1;
      mod_scat_q <= (mod_scat == scat_period - 1'b1) ? '0 : mod_scat + 1'b1;
      odd3_q     <= odd3 ^ (mod3 == 2'd2);
      odd_dx_q   <= odd_dx ^ (mod_dx == dx - 1'b1);
    end
  end

  // ===========================================================================
  // Continual pilot walk
  // ===========================================================================
  logic cp_rd;
  logic [CpIdxW:0] cp_rd_addr;
  logic [PosW-1:0] cp_rdata;
  logic [CpIdxW-1:0] cp_idx_q;
  logic [CpIdxW-1:0] cp_idx;
  pos_entry_t cp_head_q;
  pos_entry_t cp_head;
  logic cp_from_ram_q;
  logic cp_end_q;
  logic cp_end;
  logic cp_live;
  logic cp_hit;
  logic cp_adv;

  always_comb begin
    if (in_sos_i) begin
      cp_head = cp_first_q[in_desc_i.bank];
      cp_idx  = '0;
      cp_end  = 1'b0;
    end else begin
      cp_head = cp_from_ram_q ? pos_entry_t'(cp_rdata) : cp_head_q;
      cp_idx  = cp_idx_q;
      cp_end  = cp_end_q;
    end
  end

  assign cp_live = cp_head.valid && !cp_end;
  assign cp_hit = in_valid_i && cp_live && (in_car_i == cp_head.car);
  assign cp_adv = in_valid_i && cp_live && (in_car_i >= cp_head.car);
  assign cp_rd = cp_adv && (cp_idx != CpIdxW'(CpEntries - 1));
  assign cp_rd_addr = {desc.bank, cp_idx + 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cp_head_q     <= '0;
      cp_idx_q      <= '0;
      cp_from_ram_q <= 1'b0;
      cp_end_q      <= 1'b1;
    end else if (in_valid_i) begin
      if (cp_adv) begin
        cp_idx_q      <= cp_idx + 1'b1;
        cp_from_ram_q <= 1'b1;
        cp_end_q      <= !cp_rd;
      end else begin
        cp_head_q     <= cp_head;
        cp_idx_q      <= cp_idx;
        cp_from_ram_q <= 1'b0;
        cp_end_q      <= cp_end;
      end
    end
  end

  zb_ram_2p #(
      .Depth(2 * CpEntries),
      .Width(PosW)
  ) u_cp_ram (
      .clk_i    (clk_i),
      .wr_en_i  (cp_wr),
      .wr_addr_i({tbl_wr_i.bank, tbl_wr_i.addr[CpIdxW-1:0]}),
      .wr_data_i(tbl_entry),
      .rd_en_i  (cp_rd),
      .rd_addr_i(cp_rd_addr),
      .rd_data_o(cp_rdata)
  );

  // ===========================================================================
  // Reserved carrier walk
  // ===========================================================================
  logic res_rd;
  logic [ResIdxW:0] res_rd_addr;
  logic [PosW-1:0] res_rdata;
  logic [ResIdxW-1:0] res_idx_q;
  logic [ResIdxW-1:0] res_idx;
  pos_entry_t res_head_q;
  pos_entry_t res_head;
  logic res_from_ram_q;
  logic res_end_q;
  logic res_end;
  logic res_live;
  logic res_hit;
  logic res_adv;

  always_comb begin
    if (in_sos_i) begin
      res_head = res_first_q[in_desc_i.bank];
      res_idx  = '0;
      res_end  = 1'b0;
    end else begin
      res_head = res_from_ram_q ? pos_entry_t'(res_rdata) : res_head_q;
      res_idx  = res_idx_q;
      res_end  = res_end_q;
    end
  end

  assign res_live = res_head.valid && !res_end;
  assign res_hit = in_valid_i && res_live && (in_car_i == res_head.car);
  assign res_adv = in_valid_i && res_live && (in_car_i >= res_head.car);
  assign res_rd = res_adv && (res_idx != ResIdxW'(ResEntries - 1));
  assign res_rd_addr = {desc.bank, res_idx + 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_head_q     <= '0;
      res_idx_q      <= '0;
      res_from_ram_q <= 1'b0;
      res_end_q      <= 1'b1;
    end else if (in_valid_i) begin
      if (res_adv) begin
        res_idx_q      <= res_idx + 1'b1;
        res_from_ram_q <= 1'b1;
        res_end_q      <= !res_rd;
      end else begin
        res_head_q     <= res_head;
        res_idx_q      <= res_idx;
        res_from_ram_q <= 1'b0;
        res_end_q      <= res_end;
      end
    end
  end

  zb_ram_2p #(
      .Depth(2 * ResEntries),
      .Width(PosW)
  ) u_res_ram (
      .clk_i    (clk_i),
      .wr_en_i  (res_wr),
      .wr_addr_i({tbl_wr_i.bank, tbl_wr_i.addr[ResIdxW-1:0]}),
      .wr_data_i(tbl_entry),
      .rd_en_i  (res_rd),
      .rd_addr_i(res_rd_addr),
      .rd_data_o(res_rdata)
  );

  // ===========================================================================
  // Reference bits
  // ===========================================================================
  logic [31:0] car_ref_rdata;
  logic [31:0] sym_ref_rdata;
  logic sym_rd;

  assign sym_rd = in_valid_i && in_sos_i;

  zb_ram_2p #(
      .Depth(2 * CarRefWords),
      .Width(32)
  ) u_car_ref_ram (
      .clk_i    (clk_i),
      .wr_en_i  (car_ref_wr),
      .wr_addr_i({tbl_wr_i.bank, tbl_wr_i.addr[CarRefWordW-1:0]}),
      .wr_data_i(tbl_wr_i.data),
      .rd_en_i  (in_valid_i),
      .rd_addr_i({desc.bank, CarRefWordW'(in_car_i[CarW-1:5])}),
      .rd_data_o(car_ref_rdata)
  );

  zb_ram_2p #(
      .Depth(2 * SymRefWords),
      .Width(32)
  ) u_sym_ref_ram (
      .clk_i    (clk_i),
      .wr_en_i  (sym_ref_wr),
      .wr_addr_i({tbl_wr_i.bank, tbl_wr_i.addr[SymRefWordW-1:0]}),
      .wr_data_i(tbl_wr_i.data),
      .rd_en_i  (sym_rd),
      .rd_addr_i({in_desc_i.bank, in_desc_i.sym_idx[SymW-1:5]}),
      .rd_data_o(sym_ref_rdata)
  );

  // ===========================================================================
  // Second-group pilot sign
  // ===========================================================================
  logic miso_bit;
  logic edge_bit;

  if (BuildLarge) begin : g_miso
    localparam int CarSets = 9;

    // last carrier K-1 of each carrier set, indexed as car_set() below
    localparam int unsigned LastCar[CarSets] = '{
        852,
        1704,
        3408,
        6816,
        6912,
        13632,
        13920,
        27264,
        27840
    };

    logic edge_first_q[2];
    logic [CarSets-1:0] edge_last_q[2];
    logic miso_wr;
    logic [CarSets-1:0] edge_last;
    logic [3:0] set_index;

    function automatic int unsigned car_set(zb_fft_size_e size, logic ext);
      case (size)
        FFT_1K:  return 0;
        FFT_2K:  return 1;
        FFT_4K:  return 2;
        FFT_8K:  return ext ? 4 : 3;
        FFT_16K: return ext ? 6 : 5;
        default: return ext ? 8 : 7;
      endcase
    endfunction

    assign miso_wr = tbl_wr && (tbl_wr_i.tbl == TBL_MISO_REF);

    // Only the bits of the two edge carriers are kept, taken from the write
    // bus like the first list entries. They are table contents, not reset.
    always_ff @(posedge clk_i) begin
      if (miso_wr && (tbl_wr_i.addr == '0)) begin
        edge_first_q[tbl_wr_i.bank] <= tbl_wr_i.data[0];
      end
      for (int i = 0; i < CarSets; i++) begin
        if (miso_wr && (32'(tbl_wr_i.addr) == LastCar[i] / 32)) begin
          edge_last_q[tbl_wr_i.bank][i] <= tbl_wr_i.data[LastCar[i]%32];
        end
      end
    end

    assign edge_last = edge_last_q[desc.bank];
    assign set_index = 4'(car_set(desc.fft_size, desc.ext));
    assign edge_bit  = (in_car_i == '0) ? edge_first_q[desc.bank] : edge_last[set_index];
  end else begin : g_siso
    assign edge_bit = 1'b0;
  end

  // ===========================================================================
  // Class decision
  // ===========================================================================
  zb_car_class_e car_class;
  zb_car_class_e class_q;
  logic valid_q;
  logic first_q;
  logic [4:0] car_bit_q;
  logic [4:0] sym_bit_q;
  logic sym_ref_q;
  logic sym_ref;
  logic edge_car;
  logic cont_q;
  logic miso_q;

  assign edge_car = (in_car_i == '0) || (in_car_i == last_car);

  always_comb begin
    car_class = CAR_DATA;
    miso_bit  = 1'b0;
    case (desc.slot)
      SLOT_P2: begin
        if ((mod3 == '0) || (in_car_i == last_car)) begin
          car_class = CAR_P2;
          miso_bit  = odd3;
        end
      end
      SLOT_FC: begin
        if (mod_dx == '0) begin
          car_class = CAR_SCAT;
          miso_bit  = odd_dx;
        end else if (in_car_i == last_car) begin
          car_class = CAR_EDGE;
          miso_bit  = edge_bit;
        end
      end
      default: begin
        if (mod_scat == scat_offset) begin
          car_class = CAR_SCAT;
          miso_bit  = odd_dx;
        end else if (edge_car) begin
          car_class = CAR_EDGE;
          miso_bit  = edge_bit;
        end else if (cp_hit) begin
          car_class = CAR_CONT;
        end else if (res_hit) begin
          car_class = CAR_RES;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      first_q   <= 1'b0;
      class_q   <= CAR_DATA;
      cont_q    <= 1'b0;
      miso_q    <= 1'b0;
      car_bit_q <= '0;
      sym_bit_q <= '0;
      sym_ref_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
      if (in_valid_i) begin
        first_q   <= in_sos_i;
        class_q   <= car_class;
        cont_q    <= cp_hit && (desc.slot == SLOT_DATA);
        miso_q    <= BuildLarge && miso_bit;
        car_bit_q <= in_car_i[4:0];
        if (in_sos_i) begin
          sym_bit_q <= in_desc_i.sym_idx[4:0];
        end
      end
      if (valid_q) begin
        sym_ref_q <= sym_ref;
      end
    end
  end

  assign sym_ref = first_q ? sym_ref_rdata[sym_bit_q] : sym_ref_q;

  assign out_valid_o = valid_q;
  assign out_class_o = class_q;
  assign out_ref_o = car_ref_rdata[car_bit_q] ^ sym_ref;
  assign out_miso_o = miso_q;
  assign out_tag_o.cont = cont_q;
  assign out_tag_o.sym_ref = sym_ref;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [CarW-1:0] next_car_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_car_q <= '0;
    end else if (in_valid_i) begin
      next_car_q <= in_car_i + 1'b1;
    end
  end

  `ZB_ASSERT(car_class_sos_at_zero, in_valid_i && in_sos_i |-> in_car_i == '0)
  `ZB_ASSERT(car_class_zero_has_sos, in_valid_i && (in_car_i == '0) |-> in_sos_i)
  `ZB_ASSERT(car_class_ascending, in_valid_i && !in_sos_i |-> in_car_i == next_car_q)
  `ZB_ASSERT(car_class_in_range, in_valid_i |-> in_car_i <= last_car)
  `ZB_ASSERT_KNOWN(car_class_valid_known, out_valid_o)

endmodule
