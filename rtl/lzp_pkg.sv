// =============================================================================
// lzp_pkg.sv : shared types and build constants
// =============================================================================

package lzp_pkg;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned NumRings;
    int unsigned NumSlots;
    int unsigned NumCurves;
    int unsigned NumRegs;
    int unsigned OperandWidth;
    int unsigned WordWidth;
    int unsigned Gf2ChunkWidth;
    int unsigned AxiDataWidth;
    int unsigned AxiAddrWidth;
    int unsigned AxiIdWidth;
    int unsigned MaxReadsInFlight;
    int unsigned MaxWritesInFlight;
    int unsigned ScalarWidth;
    int unsigned BnWords;
    int unsigned BnWordWidth;
    int unsigned BnRegionWords;
    int unsigned LongMaxBits;
    int unsigned LongContexts;
    int unsigned BnQueueDepth;
  } lzp_cfg_t;

  localparam lzp_cfg_t LzpCfg = '{
      NumRings: 16,
      NumSlots: 64,
      NumCurves: 16,
      NumRegs: 32,
      OperandWidth: 576,
      WordWidth: 64,
      Gf2ChunkWidth: 192,
      AxiDataWidth: 128,
      AxiAddrWidth: 64,
      AxiIdWidth: 4,
      MaxReadsInFlight: 8,
      MaxWritesInFlight: 4,
      ScalarWidth: 640,
      BnWords: 512,
      BnWordWidth: 256,
      BnRegionWords: 8,
      LongMaxBits: 4096,
      LongContexts: 2,
      BnQueueDepth: 4
  };

  // ===========================================================================
  // Named widths
  // ===========================================================================

  localparam int unsigned OperandWidth = 576;
  localparam int unsigned OperandWords = 9;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned ScalarWidth = 640;
  localparam int unsigned RegAddrWidth = 5;
  localparam int unsigned RingWidth = 4;
  localparam int unsigned SlotWidth = 6;
  localparam int unsigned CurveWidth = 4;
  localparam int unsigned DegreeWidth = 10;
  localparam int unsigned BitLenWidth = 10;
  localparam int unsigned IndexWidth = 16;
  localparam int unsigned CycleWidth = 32;
  localparam int unsigned UnitOpWidth = 5;
  localparam int unsigned ImmWidth = 12;
  localparam int unsigned FlagWidth = 4;
  localparam int unsigned StatusWidth = 8;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned CplBytes = 16;
  localparam int unsigned LatencyWidth = 8;

  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned AxilAddrWidth = 12;

  typedef logic [OperandWidth-1:0] operand_t;
  typedef logic [ScalarWidth-1:0] scalar_t;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [RingWidth-1:0] ring_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CurveWidth-1:0] curve_idx_t;
  typedef logic [IndexWidth-1:0] ring_index_t;
  typedef logic [CycleWidth-1:0] cycles_t;

  // ===========================================================================
  // Job opcodes, flags and completion status
  // ===========================================================================

  typedef enum logic [7:0] {
    OP_CURVE_LOAD  = 8'h01,
    OP_KEYGEN      = 8'h02,
    OP_VALIDATE    = 8'h03,
    OP_ECDH        = 8'h04,
    OP_SIGN        = 8'h05,
    OP_VERIFY      = 8'h06,
    OP_POINT_MUL   = 8'h07,
    OP_X25519      = 8'h08,
    OP_MODEXP_PUB  = 8'h09,
    OP_MODEXP      = 8'h0A,
    OP_RSA_PRIV    = 8'h0B,
    OP_RSA_CRT     = 8'h0C,
    OP_FFDH_KEYGEN = 8'h0D,
    OP_FFDH        = 8'h0E
  } lzp_opcode_e;

  // descriptor flag bits
  localparam int unsigned FlagCofactor = 0;
  localparam int unsigned FlagInBig = 1;
  localparam int unsigned FlagOutBig = 2;
  localparam int unsigned FlagKeyInSlot = 3;
  localparam int unsigned FlagPrime = 4;
  localparam int unsigned FlagFullCheck = 5;

  typedef enum logic [StatusWidth-1:0] {
    ST_OK              = 8'h00,
    ST_VERIFY_FAIL     = 8'h01,
    ST_DESC_ERROR      = 8'h02,
    ST_BUS_ERROR       = 8'h03,
    ST_BAD_OPCODE      = 8'h04,
    ST_BAD_CURVE       = 8'h05,
    ST_KEY_ERROR       = 8'h06,
    ST_POINT_INVALID   = 8'h07,
    ST_POINT_INFINITY  = 8'h08,
    ST_FAULT           = 8'h09,
    ST_CURVE_ERROR     = 8'h0A,
    ST_ENTROPY_ERROR   = 8'h0B,
    ST_ABORTED         = 8'h0C,
    ST_KEY_ZEROIZED    = 8'h0D,
    ST_SCALAR_RANGE    = 8'h0E,
    ST_OPERAND_INVALID = 8'h0F,
    ST_LENGTH_ERROR    = 8'h10
  } lzp_status_e;

  // ===========================================================================
  // Descriptor and completion record
  // ===========================================================================

  // 64-byte descriptor as fetched, little-endian byte order in memory
  typedef struct packed {
    logic [63:0] tag;
    logic [63:0] out1;
    logic [63:0] out0;
    logic [63:0] in3;
    logic [63:0] in2;
    logic [63:0] in1;
    logic [63:0] in0;
    logic [31:0] reserved;
    logic [7:0]  key_slot;
    logic [7:0]  flags;
    logic [7:0]  curve;
    logic [7:0]  opcode;
  } lzp_desc_t;

  typedef struct packed {
    logic [63:0] reserved;
    cycles_t     cycles;
    logic        phase;
    logic [6:0]  reserved_flags;
    lzp_status_e status;
    ring_index_t index;
  } lzp_cpl_t;

  // job handed from the host unit to the sequencer
  typedef struct packed {
    ring_t       ring;
    ring_index_t index;
    lzp_desc_t   desc;
  } lzp_job_t;

  // job result handed back from the sequencer
  typedef struct packed {
    ring_t       ring;
    ring_index_t index;
    lzp_status_e status;
    cycles_t     cycles;
  } lzp_done_t;

  // ===========================================================================
  // Curve parameters
  // ===========================================================================

  typedef enum logic [1:0] {
    FIELD_BINARY = 2'd0,
    FIELD_PRIME  = 2'd1,
    FIELD_MONT   = 2'd2
  } lzp_field_e;

  typedef enum logic [0:0] {
    LADDER_COZ = 1'b0,
    LADDER_XZ  = 1'b1
  } lzp_ladder_e;

  // small parameters of one curve entry, broadcast to the datapath
  typedef struct packed {
    logic                   valid;
    lzp_field_e             field;
    logic [DegreeWidth-1:0] m;
    logic [DegreeWidth-1:0] k1;
    logic [DegreeWidth-1:0] k2;
    logic [DegreeWidth-1:0] k3;
    logic                   pentanomial;
    logic [3:0]             folds;
    logic [BitLenWidth-1:0] p_bits;
    logic [BitLenWidth-1:0] n_bits;
    logic [3:0]             p_words;
    logic [3:0]             n_words;
    logic [WordWidth-1:0]   p_n0inv;
    logic [WordWidth-1:0]   n_n0inv;
    logic [3:0]             cofactor;
    lzp_ladder_e            ladder;
    logic [BitLenWidth-1:0] ladder_len;
    logic [5:0]             candidates;
    logic [5:0]             field_candidates;
    logic [7:0]             field_bytes;
    logic [7:0]             scalar_bytes;
  } lzp_curve_t;

  // indices of the wide values of a curve entry
  typedef enum logic [3:0] {
    CV_P     = 4'd0,
    CV_A     = 4'd1,
    CV_B     = 4'd2,
    CV_GX    = 4'd3,
    CV_GY    = 4'd4,
    CV_N     = 4'd5,
    CV_HN    = 4'd6,
    CV_R2P   = 4'd7,
    CV_R2N   = 4'd8,
    CV_SQRTB = 4'd9,
    CV_ONEP  = 4'd10,
    CV_ONEN  = 4'd11,
    CV_AUX0  = 4'd12,
    CV_AUX1  = 4'd13,
    CV_AUX2  = 4'd14,
    CV_AUX3  = 4'd15
  } lzp_curve_value_e;

  // ===========================================================================
  // Datapath dispatch
  // ===========================================================================

  typedef enum logic [1:0] {
    CTX_BIN = 2'd0,
    CTX_P   = 2'd1,
    CTX_N   = 2'd2
  } lzp_ctx_e;

  // datapath units, index of the sequencer's dispatch and response vectors
  typedef enum logic [3:0] {
    U_GF2MUL = 4'd0,
    U_GFPMUL = 4'd1,
    U_ALU    = 4'd2,
    U_INV    = 4'd3,
    U_RAND   = 4'd4,
    U_DMA    = 4'd5,
    U_KEYS   = 4'd6,
    U_CTAB   = 4'd7
  } lzp_unit_e;

  localparam int unsigned NumUnits = 8;

  // operation sent by the sequencer to one unit, operands already read
  typedef struct packed {
    logic [UnitOpWidth-1:0] op;
    lzp_ctx_e               ctx;
    reg_addr_t              dst;
    logic                   acc;
    logic [1:0]             csel;
    logic                   swap;
    logic [ImmWidth-1:0]    imm;
    logic                   a_secret;
    logic                   b_secret;
    operand_t               a;
    operand_t               b;
  } lzp_dp_req_t;

  // result returned by a unit to the register-file write port
  typedef struct packed {
    reg_addr_t            dst;
    logic                 wen;
    logic                 secret;
    logic [FlagWidth-1:0] flags;
    operand_t             data;
  } lzp_dp_rsp_t;

  // wide result of the blinding step, written to a scalar register
  typedef struct packed {
    logic    sel;
    scalar_t value;
  } lzp_scalar_rsp_t;

  // response flags
  localparam int unsigned FlagZero = 0;
  localparam int unsigned FlagLess = 1;
  localparam int unsigned FlagEqual = 2;
  localparam int unsigned FlagError = 3;

  // ===========================================================================
  // Unit operations
  // ===========================================================================

  // lzp_gf2mul
  localparam logic [UnitOpWidth-1:0] G2_MUL = 5'd0;
  localparam logic [UnitOpWidth-1:0] G2_MULC = 5'd1;
  localparam logic [UnitOpWidth-1:0] G2_SQR = 5'd2;
  localparam logic [UnitOpWidth-1:0] G2_SETC = 5'd3;
  localparam logic [UnitOpWidth-1:0] G2_MULCX = 5'd4;
  localparam logic [UnitOpWidth-1:0] G2_SQR2 = 5'd5;

  // lzp_gfpmul
  localparam logic [UnitOpWidth-1:0] GP_MUL = 5'd0;
  localparam logic [UnitOpWidth-1:0] GP_SETMOD = 5'd1;

  // lzp_alu
  localparam logic [UnitOpWidth-1:0] AL_ADD = 5'd0;
  localparam logic [UnitOpWidth-1:0] AL_SUB = 5'd1;
  localparam logic [UnitOpWidth-1:0] AL_CMP = 5'd2;
  localparam logic [UnitOpWidth-1:0] AL_XOR = 5'd3;
  localparam logic [UnitOpWidth-1:0] AL_SEL = 5'd4;
  localparam logic [UnitOpWidth-1:0] AL_MOV = 5'd5;
  localparam logic [UnitOpWidth-1:0] AL_SHR = 5'd6;
  localparam logic [UnitOpWidth-1:0] AL_SHL = 5'd7;
  localparam logic [UnitOpWidth-1:0] AL_BITLEN = 5'd8;
  localparam logic [UnitOpWidth-1:0] AL_CONST = 5'd9;
  localparam logic [UnitOpWidth-1:0] AL_RED = 5'd10;
  localparam logic [UnitOpWidth-1:0] AL_SETMOD = 5'd11;
  localparam logic [UnitOpWidth-1:0] AL_BIT = 5'd12;
  localparam logic [UnitOpWidth-1:0] AL_ADDI = 5'd13;
  localparam logic [UnitOpWidth-1:0] AL_AND = 5'd14;

  // lzp_inv
  localparam logic [UnitOpWidth-1:0] IV_INV = 5'd0;
  localparam logic [UnitOpWidth-1:0] IV_SETMOD = 5'd1;

  // lzp_rand
  localparam logic [UnitOpWidth-1:0] RN_DRAW = 5'd0;
  localparam logic [UnitOpWidth-1:0] RN_FIELD = 5'd1;
  localparam logic [UnitOpWidth-1:0] RN_BLIND = 5'd2;
  localparam logic [UnitOpWidth-1:0] RN_WORD = 5'd3;
  localparam logic [UnitOpWidth-1:0] RN_LWORD = 5'd4;
  localparam logic [UnitOpWidth-1:0] RN_LBITS = 5'd5;

  // lzp_dma
  localparam logic [UnitOpWidth-1:0] DM_LOAD = 5'd0;
  localparam logic [UnitOpWidth-1:0] DM_STORE = 5'd1;
  localparam logic [UnitOpWidth-1:0] DM_LLOAD = 5'd2;
  localparam logic [UnitOpWidth-1:0] DM_LSTORE = 5'd3;

  // Long transfers name a pointer, a bnmem region and a length in imm, and
  // the byte order comes from IN_BIG or OUT_BIG as for short operands.
  localparam int unsigned DmLongPointerLsb = 0;
  localparam int unsigned DmLongRegionLsb = 3;
  localparam int unsigned DmLongExpLen = 9;
  localparam int unsigned DmLongKeyLsb = 10;
  localparam int unsigned DmLongSeqLenLsb = 11;

  // length of a transfer set by the sequencer, in the low bits of the b operand
  typedef struct packed {
    logic        le;
    logic [11:0] offset;
    logic [9:0]  bytes;
  } lzp_xfer_len_t;

  // RN_LWORD draws one entropy word into word 0 of the region in imm
  localparam int unsigned RnLongRegionLsb = 0;
  // RN_LBITS takes its word count in b[7:0] and drops bit 63 of its last word
  // when this bit of b is set
  localparam int unsigned RnDropTopBit = 8;

  // lzp_keystore
  localparam logic [UnitOpWidth-1:0] KS_READ = 5'd0;
  localparam logic [UnitOpWidth-1:0] KS_WRITE = 5'd1;
  localparam logic [UnitOpWidth-1:0] KS_SPAN = 5'd2;
  localparam logic [UnitOpWidth-1:0] KS_SPANW = 5'd3;

  // KS_SPAN names the expected head kind, KS_SPANW the span length and binding
  localparam int unsigned KsKindLsb = 0;
  localparam int unsigned KsSpanLsb = 0;
  localparam int unsigned KsBindingLsb = 5;

  // lzp_curvetab
  localparam logic [UnitOpWidth-1:0] CT_READ = 5'd0;
  localparam logic [UnitOpWidth-1:0] CT_WRITE = 5'd1;
  localparam logic [UnitOpWidth-1:0] CT_HEADER = 5'd2;
  localparam logic [UnitOpWidth-1:0] CT_COMMIT = 5'd3;
  localparam logic [UnitOpWidth-1:0] CT_ABORT = 5'd4;

  // fixed ALU latency, issue to use
  localparam int unsigned AluLatency = 3;

  // ===========================================================================
  // Long mode of lzp_gfpmul
  // ===========================================================================

  localparam int unsigned LongMaxWords = 64;
  localparam int unsigned LongChunkWidth = 256;
  localparam int unsigned LongWordsWidth = 7;
  localparam int unsigned LongWordIdWidth = 6;
  localparam int unsigned LongChunkIdWidth = 4;
  localparam int unsigned LongIdWidth = 2;

  // cycles from a fetch on the response port to its data on the request port
  localparam int unsigned LongFeedLatency = 2;

  typedef enum logic [1:0] {
    LM_MUL     = 2'd0,
    LM_PLAIN   = 2'd1,
    LM_CONTEXT = 2'd2,
    LM_MODULUS = 2'd3
  } lzp_lm_op_e;

  // command, qualified by its valid, and the operand feed, which is not
  typedef struct packed {
    lzp_lm_op_e                  op;
    logic                        ctx;
    logic [LongIdWidth-1:0]      id;
    logic [LongWordsWidth-1:0]   words;
    logic [LongChunkIdWidth-1:0] chunk;
    logic                        secret;
    logic [LongChunkWidth-1:0]   data;
    logic [WordWidth-1:0]        feed_a;
    logic                        feed_a_secret;
    logic [LongChunkWidth-1:0]   feed_b;
    logic                        feed_b_secret;
  } lzp_lm_req_t;

  // operand fetches, and the result chunk qualified by the response valid
  typedef struct packed {
    logic                        fetch_a;
    logic                        fetch_b;
    logic [LongIdWidth-1:0]      fetch_id;
    logic                        fetch_ctx;
    logic [LongWordIdWidth-1:0]  fetch_a_word;
    logic [LongChunkIdWidth-1:0] fetch_b_chunk;
    logic [LongIdWidth-1:0]      id;
    logic                        ctx;
    logic [LongChunkIdWidth-1:0] chunk;
    logic                        last;
    logic                        secret;
    logic [LongChunkWidth-1:0]   data;
  } lzp_lm_rsp_t;

  // ===========================================================================
  // Long-integer unit
  // ===========================================================================

  localparam int unsigned BnWordWidth = 256;
  localparam int unsigned BnAddrWidth = 9;
  localparam int unsigned BnBankAddrWidth = 8;
  localparam int unsigned BnRegionWidth = 6;
  localparam int unsigned BnLenWidth = 5;
  localparam int unsigned BnBitWidth = 13;

  typedef logic [BnWordWidth-1:0] bn_word_t;
  typedef logic [BnAddrWidth-1:0] bn_addr_t;
  typedef logic [BnRegionWidth-1:0] bn_region_t;
  typedef logic [BnLenWidth-1:0] bn_len_t;
  typedef logic [BnBitWidth-1:0] bn_bit_t;

  typedef enum logic [4:0] {
    BN_LCOPY  = 5'd0,
    BN_LSET   = 5'd1,
    BN_LZERO  = 5'd2,
    BN_LRANGE = 5'd3,
    BN_LCMP   = 5'd4,
    BN_LADD   = 5'd5,
    BN_LSUB   = 5'd6,
    BN_LCSUB  = 5'd7,
    BN_LDBL   = 5'd8,
    BN_LCUR   = 5'd9,
    BN_LWSEL  = 5'd10,
    BN_LBIT   = 5'd11,
    BN_LMODLD = 5'd12,
    BN_LMUL   = 5'd13,
    BN_LSQR   = 5'd14,
    BN_LMULW  = 5'd15,
    BN_LPMUL  = 5'd16,
    BN_LKEY   = 5'd17,
    BN_LKOUT  = 5'd18,
    BN_LEXTR  = 5'd19,
    BN_LHEAD  = 5'd20,
    BN_LGRP   = 5'd21,
    BN_LREL   = 5'd22
  } lzp_bn_op_e;

  // long instruction with its lengths resolved by the sequencer
  typedef struct packed {
    lzp_bn_op_e                op;
    logic                      ctx;
    bn_region_t                a;
    bn_region_t                b;
    bn_region_t                d;
    bn_len_t                   words;
    logic [LongWordsWidth-1:0] long_words;
    bn_bit_t                   index;
    logic                      bit_mode;
  } lzp_bn_req_t;

  // flags of one finished long instruction
  typedef struct packed {
    logic [WordWidth-1:0] value;
    lzp_bn_op_e           op;
    logic [FlagWidth-1:0] flags;
  } lzp_bn_rsp_t;

  // word streams of lzp_bn_exec
  typedef enum logic [3:0] {
    BS_COPY  = 4'd0,
    BS_SET   = 4'd1,
    BS_ZERO  = 4'd2,
    BS_RANGE = 4'd3,
    BS_CMP   = 4'd4,
    BS_ADD   = 4'd5,
    BS_SUB   = 4'd6,
    BS_CSUB  = 4'd7,
    BS_DBL   = 4'd8,
    BS_READ  = 4'd9,
    BS_MOD   = 4'd10
  } lzp_bn_stream_e;

  typedef struct packed {
    lzp_bn_stream_e kind;
    bn_len_t        words;
    bn_addr_t       a;
    bn_addr_t       b;
    bn_addr_t       d;
    bn_bit_t        index;
    logic           secret;
  } lzp_bn_stream_t;

  // flags of the long operations (FlagError marks a fault)
  localparam int unsigned BnFlagZero = 0;
  localparam int unsigned BnFlagBorrow = 1;
  localparam int unsigned BnFlagEqual = 2;
  localparam int unsigned BnFlagOdd = 0;
  localparam int unsigned BnFlagTop = 1;
  localparam int unsigned BnFlagFits = 2;
  localparam int unsigned BnFlagBit = 0;

  // lengths of a long job in the reserved field, descriptor bytes 4 to 7
  localparam int unsigned DescModBitsLsb = 0;
  localparam int unsigned DescExpBitsLsb = 16;

  // whole-word port of the transfers
  typedef struct packed {
    logic     write;
    bn_addr_t addr;
    logic     secret;
    bn_word_t data;
  } lzp_bn_dma_req_t;

  typedef struct packed {
    logic     secret;
    bn_word_t data;
  } lzp_bn_dma_rsp_t;

  // tag lookup of a word span, answered by a response valid
  typedef struct packed {
    bn_addr_t addr;
    bn_len_t  words;
  } lzp_bn_span_req_t;

  // ===========================================================================
  // AXI4 manager (128-bit data, 64-bit address)
  // ===========================================================================

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
  } lzp_axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } lzp_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } lzp_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } lzp_axi_r_t;

  typedef struct packed {
    lzp_axi_ax_t aw;
    logic        aw_valid;
    lzp_axi_w_t  w;
    logic        w_valid;
    logic        b_ready;
    lzp_axi_ax_t ar;
    logic        ar_valid;
    logic        r_ready;
  } lzp_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    lzp_axi_b_t b;
    logic       b_valid;
    logic       ar_ready;
    lzp_axi_r_t r;
    logic       r_valid;
  } lzp_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // ===========================================================================
  // AXI4-Lite subordinate (32-bit data)
  // ===========================================================================

  typedef struct packed {
    logic [AxilAddrWidth-1:0]   aw_addr;
    logic [2:0]                 aw_prot;
    logic                       aw_valid;
    logic [AxilDataWidth-1:0]   w_data;
    logic [AxilDataWidth/8-1:0] w_strb;
    logic                       w_valid;
    logic                       b_ready;
    logic [AxilAddrWidth-1:0]   ar_addr;
    logic [2:0]                 ar_prot;
    logic                       ar_valid;
    logic                       r_ready;
  } lzp_axil_req_t;

  typedef struct packed {
    logic                     aw_ready;
    logic                     w_ready;
    logic [1:0]               b_resp;
    logic                     b_valid;
    logic                     ar_ready;
    logic [AxilDataWidth-1:0] r_data;
    logic [1:0]               r_resp;
    logic                     r_valid;
  } lzp_axil_rsp_t;

  // ===========================================================================
  // Internal DMA client ports
  // ===========================================================================

  typedef struct packed {
    ring_t                   ring;
    logic [AxiAddrWidth-1:0] addr;
  } lzp_fetch_req_t;

  typedef struct packed {
    logic      error;
    lzp_desc_t desc;
  } lzp_fetch_rsp_t;

  typedef struct packed {
    ring_t                   ring;
    logic [AxiAddrWidth-1:0] addr;
    lzp_cpl_t                record;
  } lzp_cplw_req_t;

  typedef struct packed {
    ring_t      ring;
    logic       error;
    logic [1:0] resp;
  } lzp_cplw_rsp_t;

  // ===========================================================================
  // Key slots
  // ===========================================================================

  localparam int unsigned KeyBeats = OperandWidth / WordWidth;

  // kind of the key object a slot holds
  typedef enum logic [2:0] {
    KIND_EC       = 3'd0,
    KIND_RSA_CRT  = 3'd1,
    KIND_RSA_PRIV = 3'd2,
    KIND_FFDH     = 3'd3,
    KIND_CONT     = 3'd4
  } lzp_key_kind_e;

  localparam int unsigned KeySpanWidth = 5;
  localparam int unsigned BindingWidth = 6;
  localparam int unsigned NumFfdhGroups = 6;

  typedef logic [KeySpanWidth-1:0] span_len_t;

  // metadata beside each slot: curve entry, group or head slot, and span length
  typedef struct packed {
    lzp_key_kind_e           kind;
    logic [BindingWidth-1:0] binding;
    span_len_t               span;
  } lzp_key_meta_t;

  // KEY_CMD fields
  localparam int unsigned KeyCmdKindLsb = 12;
  localparam int unsigned KeyCmdBindingLsb = 16;
  localparam int unsigned KeyCmdSpanLsb = 24;

  // 256-bit word of a span on its way between the key store and bnmem
  typedef struct packed {
    bn_word_t data;
    logic     last;
  } lzp_ks_word_t;

  typedef struct packed {
    lzp_key_meta_t        meta;
    slot_t                slot;
    ring_t                ring;
    logic [WordWidth-1:0] data;
    logic                 last;
  } lzp_skey_req_t;

  typedef enum logic [1:0] {
    SKEY_OK      = 2'd0,
    SKEY_REFUSED = 2'd1,
    SKEY_ABORTED = 2'd2
  } lzp_skey_status_e;

  // ===========================================================================
  // Register map (byte offsets on the AXI4-Lite port)
  // ===========================================================================

  localparam logic [AxilAddrWidth-1:0] RegId = 12'h000;
  localparam logic [AxilAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [AxilAddrWidth-1:0] RegStatus = 12'h00C;
  localparam logic [AxilAddrWidth-1:0] RegIrqCause = 12'h010;
  localparam logic [AxilAddrWidth-1:0] RegIrqErr = 12'h014;
  localparam logic [AxilAddrWidth-1:0] RegIrqEnable = 12'h018;
  localparam logic [AxilAddrWidth-1:0] RegIrqErrEn = 12'h01C;
  localparam logic [AxilAddrWidth-1:0] RegCurvePerm = 12'h020;
  localparam logic [AxilAddrWidth-1:0] RegEntTimeout = 12'h024;
  localparam logic [AxilAddrWidth-1:0] RegZeroize = 12'h028;
  localparam logic [AxilAddrWidth-1:0] RegCurveValid = 12'h02C;
  localparam logic [AxilAddrWidth-1:0] RegSlotValidLo = 12'h030;
  localparam logic [AxilAddrWidth-1:0] RegSlotValidHi = 12'h034;
  localparam logic [AxilAddrWidth-1:0] RegSlotScrubLo = 12'h038;
  localparam logic [AxilAddrWidth-1:0] RegSlotScrubHi = 12'h03C;
  localparam logic [AxilAddrWidth-1:0] RegSlotOwner = 12'h040;
  localparam logic [AxilAddrWidth-1:0] RegKeyCmd = 12'h060;
  localparam logic [AxilAddrWidth-1:0] RegKeyData = 12'h100;
  localparam logic [AxilAddrWidth-1:0] RegRingBase = 12'h400;
  localparam int unsigned RingStride = 'h40;

  localparam logic [5:0] RingDescLo = 6'h00;
  localparam logic [5:0] RingDescHi = 6'h04;
  localparam logic [5:0] RingCplLo = 6'h08;
  localparam logic [5:0] RingCplHi = 6'h0C;
  localparam logic [5:0] RingSize = 6'h10;
  localparam logic [5:0] RingProd = 6'h14;
  localparam logic [5:0] RingCons = 6'h18;
  localparam logic [5:0] RingCplProd = 6'h1C;
  localparam logic [5:0] RingCplCons = 6'h20;
  localparam logic [5:0] RingCtrl = 6'h24;
  localparam logic [5:0] RingCoalCnt = 6'h28;
  localparam logic [5:0] RingCoalTmo = 6'h2C;
  localparam logic [5:0] RingStatus = 6'h30;

  localparam logic [31:0] IdValue = 32'h4C5A_504B;
  localparam logic [31:0] VersionValue = 32'h0001_0100;

endpackage
