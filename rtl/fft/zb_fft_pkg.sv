// =============================================================================
// zb_fft_pkg.sv : FFT widths, set states, jobs and bank mapping
// =============================================================================

package zb_fft_pkg;

  import zb_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int SmpW = 16;  // stored component
  localparam int TwW = 17;  // twiddle component, 1.0 = 32768
  localparam int TwFracW = 15;
  localparam int Banks = 4;
  localparam int Sets = 2;
  localparam int WordW = 4 * SmpW;  // two complex samples
  localparam int WordAW = FftLog2Max - 1;  // word index inside a set
  localparam int BankAW = FftLog2Max - 3;  // word address inside a bank
  localparam int BankDepth = FftNMax / 8;
  localparam int Log2W = 4;
  localparam int PassW = 3;
  localparam int ShiftW = 2;
  localparam int ExpW = 5;
  localparam int MagW = SmpW - 1;  // block magnitude OR
  localparam int JobDepth = 4;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef enum logic [2:0] {
    SET_FREE    = 3'd0,
    SET_COLLECT = 3'd1,
    SET_FULL    = 3'd2,
    SET_COMPUTE = 3'd3,
    SET_DONE    = 3'd4,
    SET_UNLOAD  = 3'd5
  } zb_fft_set_e;

  typedef struct packed {
    logic signed [SmpW-1:0] re;
    logic signed [SmpW-1:0] im;
  } zb_fft_smp_t;

  typedef struct packed {
    logic              en;
    logic              we;
    logic [BankAW-1:0] addr;
    logic [WordW-1:0]  wmask;
    logic [WordW-1:0]  wdata;
  } zb_fft_ram_req_t;

  // output order entry, a symbol held in a set or a marker
  typedef struct packed {
    zb_mark_e                mark;
    logic                    set;
    logic signed [MoveW-1:0] move;
    zb_sym_desc_t            desc;
  } zb_fft_job_t;

  // ===========================================================================
  // Bank mapping
  // ===========================================================================
  // The bank is the XOR of the 2-bit groups of the word index, aligned to the
  // radix-4 digits of the sample position. Even sizes shift the word index by
  // one so that the groups line up with those digits.
  function automatic logic [1:0] bank_of(logic [WordAW-1:0] word, logic odd_log2);
    logic [2*((WordAW+2)/2)-1:0] aligned;
    logic [1:0] bank;
    aligned = '0;
    if (odd_log2) begin
      aligned[WordAW-1:0] = word;
    end else begin
      aligned[WordAW:0] = {word, 1'b0};
    end
    bank = '0;
    for (int g = 0; g < (WordAW + 2) / 2; g++) begin
      bank ^= aligned[2*g+:2];
    end
    return bank;
  endfunction

  function automatic logic [BankAW-1:0] bank_addr(logic [WordAW-1:0] word);
    return BankAW'(word >> 2);
  endfunction

  // magnitude bits of one component for the block exponent
  function automatic logic [MagW-1:0] mag_bits(logic signed [SmpW-1:0] value);
    return MagW'(value ^ (value >>> (SmpW - 1)));
  endfunction

endpackage
