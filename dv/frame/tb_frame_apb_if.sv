// =============================================================================
// tb_frame_apb_if.sv : APB4 signals between testbench and DUT
// =============================================================================

interface tb_frame_apb_if (
    input logic clk
);
  import zb_pkg::*;

  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [         3:0] pstrb;
  logic [         2:0] pprot;
  logic                pready;
  logic [ApbDataW-1:0] prdata;
  logic                pslverr;
endinterface
