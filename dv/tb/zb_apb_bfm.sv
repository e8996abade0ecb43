// =============================================================================
// zb_apb_bfm.sv : APB4 requester with access tasks
// =============================================================================

module zb_apb_bfm
  import zb_pkg::*;
#(
    parameter int unsigned MaxWait     = 1024,
    parameter int unsigned ErrorsShown = 10
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [ApbAddrW-1:0] paddr_o,
    output logic [ApbDataW-1:0] pwdata_o,
    output logic [         3:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic                pready_i,
    input  logic [ApbDataW-1:0] prdata_i,
    input  logic                pslverr_i
);

  // ===========================================================================
  // State
  // ===========================================================================
  int unsigned errors;
  int unsigned accesses;
  int unsigned last_waits;  // wait states of the last access
  bit          last_aborted;  // last access cut short by a hard reset
  int          owner;  // requester holding the bus, -1 when free
  bit          first_after_reset;

  initial begin
    psel_o       = 1'b0;
    penable_o    = 1'b0;
    pwrite_o     = 1'b0;
    paddr_o      = '0;
    pwdata_o     = '0;
    pstrb_o      = '0;
    pprot_o      = '0;
    errors       = 0;
    accesses     = 0;
    last_waits   = 0;
    last_aborted = 1'b0;
    owner        = -1;
  end

  always @(posedge clk_i or negedge rst_ni) if (!rst_ni) first_after_reset = 1'b1;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] apb: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Bus ownership
  // ===========================================================================
  task automatic lock(input int id);
    while (owner != -1 && owner != id) @(posedge clk_i);
    owner = id;
  endtask

  task automatic unlock(input int id);
    if (owner == id) owner = -1;
  endtask

  // ===========================================================================
  // One transfer
  // ===========================================================================
  // Pins change on the falling edge and are sampled on the rising edge. A task
  // entered just after a rising edge puts its setup phase on the next one, and
  // the bus returns to idle only when no access follows, so accesses of one
  // owner run back to back.
  bit in_access;

  initial in_access = 1'b0;

  always @(negedge clk_i) begin
    if (!in_access) begin
      psel_o    = 1'b0;
      penable_o = 1'b0;
      pwrite_o  = 1'b0;
      pstrb_o   = '0;
    end
  end

  task automatic transfer(input logic write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, input logic [3:0] strobe,
                          output logic [ApbDataW-1:0] rdata, output logic err);
    int unsigned waits;

    // setup phase
    in_access = 1'b1;
    @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : '0;
    pstrb_o   = write ? strobe : 4'h0;
    pprot_o   = '0;
    @(posedge clk_i);

    // access phase
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    last_aborted = 1'b0;
    forever begin
      @(posedge clk_i);
      if (!rst_ni) begin
        last_aborted = 1'b1;
        break;
      end
      if (pready_i === 1'b1) break;
      waits++;
      if (waits >= MaxWait) begin
        fail($sformatf("PREADY low for %0d cycles at address %05h", waits, addr));
        break;
      end
    end

    rdata      = prdata_i;
    err        = pslverr_i;
    last_waits = waits;
    accesses++;
    in_access = 1'b0;

    // only the first access after rst_ni releases may wait
    if (!last_aborted) begin
      if (waits != 0 && !first_after_reset)
        fail($sformatf("access to %05h took %0d wait states", addr, waits));
      if (err === 1'b1 && !write && rdata !== '0)
        fail($sformatf("read %05h with PSLVERR returned %08h, not zero", addr, rdata));
      first_after_reset = 1'b0;
    end
  endtask

  // ===========================================================================
  // Checked accesses
  // ===========================================================================
  task automatic write_strobe(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                              input logic [3:0] strobe, input bit expect_error);
    logic [ApbDataW-1:0] rdata;
    logic                err;
    transfer(1'b1, addr, data, strobe, rdata, err);
    if (!last_aborted && err !== expect_error)
      fail($sformatf("write %05h = %08h: PSLVERR %b, expected %b", addr, data, err, expect_error));
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    write_strobe(addr, data, 4'hf, 1'b0);
  endtask

  task automatic write_error(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    write_strobe(addr, data, 4'hf, 1'b1);
  endtask

  task automatic read_value(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    logic err;
    transfer(1'b0, addr, '0, 4'h0, data, err);
    if (!last_aborted && err !== 1'b0) fail($sformatf("read %05h: unexpected PSLVERR", addr));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] expected,
                      input logic [ApbDataW-1:0] mask);
    logic [ApbDataW-1:0] data;
    read_value(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("read %05h = %08h, expected %08h", addr, data & mask, expected & mask));
  endtask

  task automatic read_error(input logic [ApbAddrW-1:0] addr);
    logic [ApbDataW-1:0] data;
    logic                err;
    transfer(1'b0, addr, '0, 4'h0, data, err);
    if (!last_aborted && err !== 1'b1) fail($sformatf("read %05h: PSLVERR expected", addr));
    else if (!last_aborted && data !== '0)
      fail($sformatf("read %05h: PRDATA %08h with PSLVERR, expected 0", addr, data));
  endtask

endmodule
