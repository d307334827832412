// =============================================================================
// lzp_seq_pkg.sv : microinstruction format of the sequencer
// =============================================================================

package lzp_seq_pkg;

  import lzp_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned PcWidth = 11;
  localparam int unsigned CountWidth = 13;
  localparam int unsigned ResDepth = 128;
  localparam int unsigned VarDepth = 8;
  localparam int unsigned CondWidth = 5;

  typedef logic [PcWidth-1:0] pc_t;
  typedef logic [CountWidth-1:0] count_t;

  // ===========================================================================
  // Instruction classes
  // ===========================================================================

  typedef enum logic [2:0] {
    UC_UNIT  = 3'd0,
    UC_JUMP  = 3'd1,
    UC_LOOP  = 3'd2,
    UC_END   = 3'd3,
    UC_SLOAD = 3'd4,
    UC_LONG  = 3'd5
  } lzp_uclass_e;

  // branch conditions, tested by UC_JUMP
  localparam logic [CondWidth-1:0] CdAlways = 5'd0;
  localparam logic [CondWidth-1:0] CdZero = 5'd1;
  localparam logic [CondWidth-1:0] CdLess = 5'd2;
  localparam logic [CondWidth-1:0] CdEqual = 5'd3;
  localparam logic [CondWidth-1:0] CdError = 5'd4;
  localparam logic [CondWidth-1:0] CdCofactor = 5'd5;
  localparam logic [CondWidth-1:0] CdKeySlot = 5'd6;
  localparam logic [CondWidth-1:0] CdH1 = 5'd7;
  localparam logic [CondWidth-1:0] CdBinary = 5'd8;
  localparam logic [CondWidth-1:0] CdMont = 5'd9;
  localparam logic [CondWidth-1:0] CdPointMul = 5'd10;
  localparam logic [CondWidth-1:0] CdLoad = 5'd11;
  localparam logic [CondWidth-1:0] CdValidate = 5'd12;
  localparam logic [CondWidth-1:0] CdScalar0 = 5'd13;
  localparam logic [CondWidth-1:0] CdScalar1 = 5'd14;
  localparam logic [CondWidth-1:0] CdCoz = 5'd15;
  localparam logic [CondWidth-1:0] CdPrime = 5'd16;
  localparam logic [CondWidth-1:0] CdModexp = 5'd17;
  localparam logic [CondWidth-1:0] CdWide = 5'd18;
  // every flag of a long range check (odd, top bit, fits)
  localparam logic [CondWidth-1:0] CdRange = 5'd19;
  // b < m, and b not zero under PRIME, from one long compare
  localparam logic [CondWidth-1:0] CdBase = 5'd20;

  // loop count sources, selected by UC_LOOP in the same field
  localparam logic [CondWidth-1:0] LcImm = 5'd0;
  localparam logic [CondWidth-1:0] LcLadder = 5'd1;
  localparam logic [CondWidth-1:0] LcM = 5'd2;
  localparam logic [CondWidth-1:0] LcM1 = 5'd3;
  localparam logic [CondWidth-1:0] LcLogH = 5'd4;
  localparam logic [CondWidth-1:0] LcPWords64 = 5'd5;
  localparam logic [CondWidth-1:0] LcNWords64 = 5'd6;
  localparam logic [CondWidth-1:0] LcCoz = 5'd7;
  localparam logic [CondWidth-1:0] LcCozTail = 5'd8;
  // the running loop's remaining count less one, for a loop that takes over
  // from the one it leaves (VERIFY's leading-zero and main loops)
  localparam logic [CondWidth-1:0] LcRest = 5'd9;
  localparam logic [CondWidth-1:0] LcWindows1 = 5'd10;
  localparam logic [CondWidth-1:0] LcExpBits1 = 5'd11;
  localparam logic [CondWidth-1:0] LcDoublings = 5'd12;
  localparam logic [CondWidth-1:0] LcModWords = 5'd13;
  // the running loop's remaining count, for a loop entered from a jump out
  // of the one before it (MODEXP_PUB's leading-zero and main loops)
  localparam logic [CondWidth-1:0] LcLeft = 5'd14;

  // bit index of a long instruction, selected by UC_LONG in the same field
  localparam logic [CondWidth-1:0] LxImm = 5'd0;
  localparam logic [CondWidth-1:0] LxModBits = 5'd1;
  localparam logic [CondWidth-1:0] LxModTop = 5'd2;
  localparam logic [CondWidth-1:0] LxExpBits = 5'd3;
  localparam logic [CondWidth-1:0] LxExpTop = 5'd4;
  localparam logic [CondWidth-1:0] LxWindowTop = 5'd5;

  // steps of the co-Z ladder's tail, run on the XZ ladder
  localparam int unsigned CozTail = 67;

  // ===========================================================================
  // Microinstruction
  // ===========================================================================

  typedef struct packed {
    lzp_uclass_e            cls;
    lzp_unit_e              unit;
    logic [UnitOpWidth-1:0] op;
    lzp_ctx_e               ctx;
    reg_addr_t              dst;
    logic                   wr;
    reg_addr_t              ra;
    logic                   ra_en;
    logic                   ra_sw;
    reg_addr_t              rb;
    logic                   rb_en;
    logic                   rb_sw;
    logic                   xab;
    logic                   acc;
    logic [1:0]             csel;
    logic [ImmWidth-1:0]    imm;
    logic                   fl;
    logic [CondWidth-1:0]   cond;
    logic                   neg;
    logic                   lend;
    logic                   sbit;
    logic                   fsel;
    logic                   quiet;
    bn_region_t             la;
    bn_region_t             lb;
    bn_region_t             ld;
    logic                   lbit;
  } lzp_uinstr_t;

  // ===========================================================================
  // Lengths of a long context
  // ===========================================================================

  localparam int unsigned WindowCountWidth = 11;
  localparam int unsigned DoublingWidth = 7;

  typedef struct packed {
    bn_bit_t                     mod_bits;
    logic [LongWordsWidth-1:0]   mod_words;
    bn_len_t                     words;
    bn_bit_t                     exp_bits;
    logic [WindowCountWidth-1:0] windows;
    logic [DoublingWidth-1:0]    doublings;
  } lzp_long_len_t;

  // ===========================================================================
  // Write-slot reservation
  // ===========================================================================

  typedef enum logic [1:0] {
    FX_GF2MUL = 2'd0,
    FX_GFPMUL = 2'd1,
    FX_ALU    = 2'd2
  } lzp_fixed_e;

  typedef struct packed {
    logic       inflight;
    logic       port;
    logic       wr;
    logic       fl;
    lzp_fixed_e unit;
    reg_addr_t  dst;
  } lzp_res_t;

endpackage
