// =============================================================================
// zb_tb_scoreboard.sv : output order, tlast and bit-true checks
// =============================================================================

module zb_tb_scoreboard
  import zb_pkg::*;
#(
    parameter int unsigned ErrorsShown = 10
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                tvalid_i,
    input logic                tready_i,
    input logic [  2*LlrW-1:0] tdata_i,
    input logic [OutUserW-1:0] tuser_i,
    input logic                tlast_i
);

  // ===========================================================================
  // State
  // ===========================================================================
  int unsigned            errors;
  int unsigned            beats;
  int unsigned            cells;
  int unsigned            symbols;
  int unsigned            aborted_beats;
  int unsigned            closing_beats;
  int unsigned            erased_cells;
  int unsigned            mismatches;
  int unsigned            aborts_allowed;  // terminating beats a soft reset may add
  bit                     open_end_ok;     // a rotated block may hold the last symbol open
  bit                     left_open;

  bit                     sym_open;
  logic        [FrmW-1:0] cur_frame;
  logic        [SymW-1:0] cur_sym;
  logic        [CarW-1:0] cur_car;
  logic        [     1:0] cur_pair;
  logic                   cur_erased;
  zb_slot_e               cur_slot;
  bit                     have_last;
  logic        [FrmW-1:0] last_frame;
  logic        [SymW-1:0] last_sym;

  int                     expect_fd;
  string                  expect_path;
  int unsigned            expect_line;
  bit                     expect_done;

  initial begin
    errors         = 0;
    beats          = 0;
    cells          = 0;
    symbols        = 0;
    aborted_beats  = 0;
    closing_beats  = 0;
    erased_cells   = 0;
    mismatches     = 0;
    open_end_ok    = 1'b0;
    left_open      = 1'b0;
    aborts_allowed = 0;
    sym_open       = 1'b0;
    have_last      = 1'b0;
    expect_fd      = 0;
    expect_line    = 0;
    expect_done    = 1'b0;
  end

  function automatic void fail(input string msg);
    errors++;
    if (errors <= ErrorsShown) $display("[%0t] scoreboard: %s", $time, msg);
  endfunction

  // ===========================================================================
  // Control from the test
  // ===========================================================================
  function automatic void open_expect(input string path);
    expect_path = path;
    expect_fd   = $fopen(path, "r");
    if (expect_fd == 0) fail($sformatf("cannot open %s", path));
  endfunction

  // a reset closes the old traffic, so the order checks start over
  function automatic void restart();
    sym_open       = 1'b0;
    have_last      = 1'b0;
    aborts_allowed = 0;
  endfunction

  // A stream that ends inside a rotated block leaves its last cell and tlast
  // waiting for a partner that never comes, so the case may allow it.
  function automatic void allow_open_end(input bit allowed);
    open_end_ok = allowed;
  endfunction

  // one terminating beat with the abort flag may follow a soft reset
  function automatic void allow_abort();
    aborts_allowed++;
  endfunction

  // ===========================================================================
  // Bit-true comparison
  // ===========================================================================
  function automatic void compare(input logic [2*LlrW-1:0] data, input logic [OutUserW-1:0] user,
                                  input logic last);
    string        line;
    logic  [63:0] exp_data;
    logic  [63:0] exp_user;
    logic  [31:0] exp_last;
    int           code;
    string        seen;
    string        wanted;

    if (expect_fd == 0) return;
    do begin
      code = $fgets(line, expect_fd);
      if (code != 0) expect_line++;
    end while (code != 0 && line.len() <= 1);

    if (code == 0) begin
      if (!expect_done) fail($sformatf("beat %0d: more beats than expected", beats));
      expect_done = 1'b1;
      mismatches++;
      return;
    end

    code = $sscanf(line, "%h %h %h", exp_data, exp_user, exp_last);
    if (code != 3 || exp_last > 1 || (exp_data >> (2 * LlrW)) != 0) begin
      fail($sformatf("%s:%0d: unparsed line", expect_path, expect_line));
      mismatches++;
      return;
    end

    seen = $sformatf("%08h %016h %0d", data, user, last);
    wanted = $sformatf("%08h %016h %0d", exp_data[2*LlrW-1:0], exp_user[OutUserW-1:0], exp_last[0]);
    if (seen != wanted) begin
      mismatches++;
      fail($sformatf("beat %0d: seen %s, expected %s", beats, seen, wanted));
    end
  endfunction

  // expected beats that never came
  function automatic int unsigned missing_beats();
    string       line;
    int unsigned count;
    count = 0;
    if (expect_fd == 0) return 0;
    forever begin
      if ($fgets(line, expect_fd) == 0) break;
      if (line.len() > 1) count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Order of cells, symbols and tlast
  // ===========================================================================
  function automatic string where(input logic [FrmW-1:0] frame, input logic [SymW-1:0] sym);
    return $sformatf("frame %0d symbol %0d", frame, sym);
  endfunction

  function automatic void open_symbol(input zb_out_user_t user);
    sym_open  = 1'b1;
    cur_frame = user.frame_idx;
    cur_sym   = user.sym_idx;
    cur_slot  = user.slot;
    cur_car    = user.car;
    cur_pair   = user.pair;
    cur_erased = user.erased;
    cells++;
    if (user.erased) erased_cells++;
  endfunction

  function automatic void check_order(input zb_out_user_t user, input logic [2*LlrW-1:0] data,
                                      input logic last);
    string here;
    here = where(user.frame_idx, user.sym_idx);

    // first beat of a symbol
    if (!sym_open) begin
      if (have_last && user.frame_idx == last_frame && user.sym_idx <= last_sym)
        fail($sformatf("%s follows symbol %0d", here, last_sym));
      if (user.pair != 0) fail($sformatf("%s: first beat has bit pair %0d", here, user.pair));
      open_symbol(user);

      // symbol changed without tlast
    end else if (user.frame_idx != cur_frame || user.sym_idx != cur_sym) begin
      fail({where(cur_frame, cur_sym), " ended without tlast"});
      open_symbol(user);

      // next beat of the same cell, a closing beat or the next cell
    end else begin
      if (user.car == cur_car && user.erased && last && user.pair <= cur_pair) begin
        closing_beats++;
        if (data != '0 || user.csi != '0)
          fail($sformatf("%s carrier %0d: closing beat with data or CSI", here, user.car));
      end else if (user.car == cur_car) begin
        if (user.pair != cur_pair + 2'd1)
          fail($sformatf(
               "%s carrier %0d: bit pair %0d after %0d", here, user.car, user.pair, cur_pair));
        if (user.erased != cur_erased)
          fail($sformatf("%s carrier %0d: erased flag changes inside the cell", here, user.car));
      end else if (user.car > cur_car) begin
        if (user.pair != 0)
          fail($sformatf("%s carrier %0d: first beat has bit pair %0d", here, user.car, user.pair));
        cells++;
        cur_erased = user.erased;
        if (user.erased) erased_cells++;
      end else begin
        fail($sformatf("%s: carrier %0d after carrier %0d", here, user.car, cur_car));
      end
      if (user.slot != cur_slot) fail({here, ": slot changed inside the symbol"});
      cur_car  = user.car;
      cur_pair = user.pair;
    end

    if (last) begin
      sym_open   = 1'b0;
      have_last  = 1'b1;
      last_frame = cur_frame;
      last_sym   = cur_sym;
      symbols++;
    end
  endfunction

  function automatic void check_abort(input logic last);
    aborted_beats++;
    if (aborts_allowed == 0) fail("beat with the abort flag outside a soft reset");
    else aborts_allowed--;
    if (!last) fail("beat with the abort flag has no tlast");
    sym_open = 1'b0;
  endfunction

  // ===========================================================================
  // Every accepted beat
  // ===========================================================================
  always @(posedge clk_i) begin
    zb_out_user_t user;
    if (rst_ni && tvalid_i === 1'b1 && tready_i === 1'b1) begin
      user = zb_out_user_t'(tuser_i);
      if ($isunknown({tdata_i, tuser_i, tlast_i}))
        fail($sformatf("beat %0d has unknown bits", beats));
      compare(tdata_i, tuser_i, tlast_i);
      if (user.aborted) check_abort(tlast_i);
      else check_order(user, tdata_i, tlast_i);
      beats++;
    end
  end

  // ===========================================================================
  // End of test
  // ===========================================================================
  function automatic void final_check();
    int unsigned missing;
    if (sym_open && open_end_ok) begin
      left_open = 1'b1;
      $display("scoreboard: %s left open at the end, its last cell waiting for a rotated partner",
               where(cur_frame, cur_sym));
    end else if (sym_open) begin
      fail({where(cur_frame, cur_sym), " still open at the end"});
    end
    missing = missing_beats();
    if (missing != 0) begin
      mismatches += missing;
      fail($sformatf("%0d expected beats not seen", missing));
    end
    if (expect_fd != 0) $fclose(expect_fd);
    expect_fd = 0;
  endfunction

endmodule
