// =============================================================================
// lzp_seq_rom.sv : microcode programs and entry table
// =============================================================================

module lzp_seq_rom
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
(
  input  pc_t         addr_i,
  output lzp_uinstr_t data_o,

  input  lzp_opcode_e opcode_i,
  input  lzp_field_e  field_i,
  output pc_t         entry_o,
  output logic        entry_valid_o
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam int None = -1;

  localparam int RZero = 0;   // never written, zero after the scrub
  localparam int ROne  = 1;
  localparam int RXe   = 2;   // ladder pairs, even and odd
  localparam int RXo   = 3;
  localparam int RZe   = 4;
  localparam int RZo   = 5;
  localparam int RT1   = 6;
  localparam int RT2   = 7;
  localparam int RS1   = 8;
  localparam int RS2   = 9;
  localparam int RTt   = 10;
  localparam int RRet  = 11;  // 1 while the subgroup ladder runs
  localparam int RPx   = 12;
  localparam int RPy   = 13;
  localparam int RA    = 14;
  localparam int RB    = 15;
  localparam int RSqb  = 16;
  localparam int RN    = 17;
  localparam int RHn   = 18;
  localparam int RK    = 19;
  localparam int RW0   = 20;
  localparam int RW1   = 21;
  localparam int RW2   = 22;
  localparam int RW3   = 23;
  localparam int RW4   = 24;
  localparam int RW5   = 25;
  localparam int RW6   = 26;
  localparam int RW7   = 27;
  localparam int RW8   = 28;
  localparam int RW9   = 29;
  localparam int RW10  = 30;

  // ===========================================================================
  // Modifiers
  // ===========================================================================

  localparam int MSwA   = 1;
  localparam int MSwB   = 2;
  localparam int MXab   = 4;
  localparam int MAcc   = 8;
  localparam int MFl    = 16;
  localparam int MLend  = 32;
  localparam int MSbit  = 64;
  localparam int MFsel  = 128;
  localparam int MQuiet = 256;
  localparam int MC1    = 512;

  // ===========================================================================
  // Program labels
  // ===========================================================================

  localparam pc_t ClEntry     = 10'd0;
  localparam pc_t ClConst     = ClEntry + 10'd34;
  localparam pc_t ClBinary    = 10'd64;
  localparam pc_t ClAfterLad  = ClBinary + 10'd34;
  localparam pc_t ClPrime     = 10'd112;
  localparam pc_t ClMont      = ClPrime + 10'd37;
  localparam pc_t ClCommit    = 10'd176;
  localparam pc_t ClFail      = ClCommit + 10'd2;
  localparam pc_t Ladder      = 10'd192;
  localparam pc_t PmEntry     = 10'd224;
  localparam pc_t PmSubgroup  = PmEntry + 10'd37;
  localparam pc_t PmMember    = PmEntry + 10'd46;
  localparam pc_t PmKey       = PmEntry + 10'd49;
  localparam pc_t PmSlotKey   = PmEntry + 10'd56;
  localparam pc_t PmBlind     = PmEntry + 10'd64;
  localparam pc_t PmField     = PmEntry + 10'd65;
  localparam pc_t PmRecover   = 10'd304;
  localparam pc_t PmOk        = PmRecover + 10'd36;
  localparam pc_t PmFault     = PmRecover + 10'd37;
  localparam pc_t PmInfinity  = PmRecover + 10'd40;
  localparam pc_t PmInvalid   = PmRecover + 10'd41;
  localparam pc_t PmKeyError  = PmRecover + 10'd42;
  localparam pc_t PmRange     = PmRecover + 10'd43;

  // ===========================================================================
  // Instruction builders
  // ===========================================================================

  // Builders take plain integers so the listing stays short, and every
  // argument is truncated to its field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lzp_uinstr_t uop(lzp_unit_e unit, logic [UnitOpWidth-1:0] op, lzp_ctx_e ctx,
                                      int dst, int ra, int rb, int imm, int mods);
    lzp_uinstr_t u;
    u       = '0;
    u.cls   = UC_UNIT;
    u.unit  = unit;
    u.op    = op;
    u.ctx   = ctx;
    u.wr    = (dst != None);
    u.dst   = (dst != None) ? reg_addr_t'(dst) : '0;
    u.ra_en = (ra != None);
    u.ra    = (ra != None) ? reg_addr_t'(ra) : '0;
    u.rb_en = (rb != None);
    u.rb    = (rb != None) ? reg_addr_t'(rb) : '0;
    u.imm   = ImmWidth'(imm);
    u.ra_sw = (mods & MSwA) != 0;
    u.rb_sw = (mods & MSwB) != 0;
    u.xab   = (mods & MXab) != 0;
    u.acc   = (mods & MAcc) != 0;
    u.fl    = (mods & MFl) != 0;
    u.lend  = (mods & MLend) != 0;
    u.sbit  = (mods & MSbit) != 0;
    u.fsel  = (mods & MFsel) != 0;
    u.quiet = (mods & MQuiet) != 0;
    u.csel  = ((mods & MC1) != 0) ? 2'd1 : 2'd0;
    return u;
  endfunction

  function automatic lzp_uinstr_t g2(logic [UnitOpWidth-1:0] op, int dst, int ra, int rb, int mods);
    return uop(U_GF2MUL, op, CTX_BIN, dst, ra, rb, 0, mods);
  endfunction

  function automatic lzp_uinstr_t al(logic [UnitOpWidth-1:0] op, lzp_ctx_e ctx, int dst, int ra,
                                     int rb, int imm, int mods);
    return uop(U_ALU, op, ctx, dst, ra, rb, imm, mods);
  endfunction

  function automatic lzp_uinstr_t gp(logic [UnitOpWidth-1:0] op, lzp_ctx_e ctx, int dst, int ra,
                                     int rb);
    return uop(U_GFPMUL, op, ctx, dst, ra, rb, 0, 0);
  endfunction

  function automatic int dmi(int kind, int element, int pointer);
    return (kind << 7) | (element << 3) | pointer;
  endfunction

  function automatic lzp_uinstr_t load(int dst, int kind, int element, int pointer);
    return uop(U_DMA, DM_LOAD, CTX_BIN, dst, None, None, dmi(kind, element, pointer), 0);
  endfunction

  function automatic lzp_uinstr_t store(int ra, int kind, int element, int pointer);
    return uop(U_DMA, DM_STORE, CTX_BIN, None, ra, None, dmi(kind, element, pointer), 0);
  endfunction

  function automatic lzp_uinstr_t ct(logic [UnitOpWidth-1:0] op, int dst, int ra,
                                     lzp_curve_value_e index, int mods);
    return uop(U_CTAB, op, CTX_BIN, dst, ra, None, int'(index), mods);
  endfunction

  function automatic lzp_uinstr_t jmp(logic [CondWidth-1:0] cond, logic neg, pc_t target);
    lzp_uinstr_t u;
    u      = '0;
    u.cls  = UC_JUMP;
    u.cond = cond;
    u.neg  = neg;
    u.imm  = ImmWidth'(target);
    return u;
  endfunction

  function automatic lzp_uinstr_t jt(logic [CondWidth-1:0] cond, pc_t target);
    return jmp(cond, 1'b0, target);
  endfunction

  function automatic lzp_uinstr_t jf(logic [CondWidth-1:0] cond, pc_t target);
    return jmp(cond, 1'b1, target);
  endfunction

  function automatic lzp_uinstr_t loop(logic [CondWidth-1:0] source, pc_t last, int mods);
    lzp_uinstr_t u;
    u       = '0;
    u.cls   = UC_LOOP;
    u.cond  = source;
    u.imm   = ImmWidth'(last);
    u.quiet = (mods & MQuiet) != 0;
    return u;
  endfunction

  function automatic lzp_uinstr_t fin(lzp_status_e status);
    lzp_uinstr_t u;
    u     = '0;
    u.cls = UC_END;
    u.imm = ImmWidth'(status);
    return u;
  endfunction

  function automatic lzp_uinstr_t sload(int ra, int sel);
    lzp_uinstr_t u;
    u       = '0;
    u.cls   = UC_SLOAD;
    u.ra_en = 1'b1;
    u.ra    = reg_addr_t'(ra);
    u.csel  = 2'(sel);
    return u;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Entry table
  // ===========================================================================

  always_comb begin
    entry_o       = ClEntry;
    entry_valid_o = 1'b0;
    case (opcode_i)
      OP_CURVE_LOAD: begin
        entry_o       = ClEntry;
        entry_valid_o = 1'b1;
      end
      OP_ECDH, OP_POINT_MUL, OP_VALIDATE: begin
        entry_o       = PmEntry;
        entry_valid_o = (field_i == FIELD_BINARY);
      end
      default: ;
    endcase
  end

  // ===========================================================================
  // Programs
  // ===========================================================================

  always_comb begin
    data_o = fin(ST_BAD_OPCODE);
    case (addr_i)

      // -----------------------------------------------------------------------
      // CURVE_LOAD: header and values
      // -----------------------------------------------------------------------
      ClEntry + 0:  data_o = al(AL_CONST, CTX_BIN, ROne, None, None, 1, 0);
      ClEntry + 1:  data_o = load(RW0, 3, 0, 0);
      ClEntry + 2:  data_o = ct(CT_HEADER, None, RW0, CV_P, MFl);
      ClEntry + 3:  data_o = jt(CdError, ClFail);
      ClEntry + 4:  data_o = load(RW1, 2, 0, 0);
      ClEntry + 5:  data_o = load(RA, 2, 1, 0);
      ClEntry + 6:  data_o = load(RB, 2, 2, 0);
      ClEntry + 7:  data_o = load(RPx, 2, 3, 0);
      ClEntry + 8:  data_o = load(RPy, 2, 4, 0);
      ClEntry + 9:  data_o = load(RN, 2, 5, 0);

      // n odd and above one
      ClEntry + 10: data_o = al(AL_BIT, CTX_BIN, RW10, RN, None, 0, MFl);
      ClEntry + 11: data_o = jt(CdZero, ClFail);
      ClEntry + 12: data_o = al(AL_CMP, CTX_BIN, None, ROne, RN, 0, MFl);
      ClEntry + 13: data_o = jf(CdLess, ClFail);

      // h*n, shifted back to check that it fits
      ClEntry + 14: data_o = al(AL_MOV, CTX_BIN, RHn, RN, None, 0, 0);
      ClEntry + 15: data_o = loop(LcLogH, ClEntry + 16, 0);
      ClEntry + 16: data_o = al(AL_SHL, CTX_BIN, RHn, RHn, None, 1, MLend);
      ClEntry + 17: data_o = al(AL_MOV, CTX_BIN, RW10, RHn, None, 0, 0);
      ClEntry + 18: data_o = loop(LcLogH, ClEntry + 19, 0);
      ClEntry + 19: data_o = al(AL_SHR, CTX_BIN, RW10, RW10, None, 1, MLend);
      ClEntry + 20: data_o = al(AL_CMP, CTX_BIN, None, RW10, RN, 0, MFl);
      ClEntry + 21: data_o = jf(CdEqual, ClFail);

      // values into the staging entry
      ClEntry + 22: data_o = ct(CT_WRITE, None, RN, CV_N, MFl);
      ClEntry + 23: data_o = jt(CdError, ClFail);
      ClEntry + 24: data_o = ct(CT_WRITE, None, RHn, CV_HN, MFl);
      ClEntry + 25: data_o = jt(CdError, ClFail);
      ClEntry + 26: data_o = ct(CT_WRITE, None, RA, CV_A, 0);
      ClEntry + 27: data_o = ct(CT_WRITE, None, RB, CV_B, 0);
      ClEntry + 28: data_o = ct(CT_WRITE, None, RPx, CV_GX, 0);
      ClEntry + 29: data_o = ct(CT_WRITE, None, RPy, CV_GY, 0);

      // Montgomery constants mod n
      ClEntry + 30: data_o = al(AL_SETMOD, CTX_N, None, RN, None, 0, 0);
      ClEntry + 31: data_o = gp(GP_SETMOD, CTX_N, None, RN, None);
      ClEntry + 32: data_o = al(AL_MOV, CTX_N, RW2, ROne, None, 0, 0);
      ClEntry + 33: data_o = loop(LcNWords64, ClConst + 0, 0);
      ClConst + 0:  data_o = al(AL_ADD, CTX_N, RW2, RW2, RW2, 0, MLend);
      ClConst + 1:  data_o = ct(CT_WRITE, None, RW2, CV_ONEN, 0);
      ClConst + 2:  data_o = al(AL_MOV, CTX_N, RW4, RW2, None, 0, 0);
      ClConst + 3:  data_o = loop(LcNWords64, ClConst + 4, 0);
      ClConst + 4:  data_o = al(AL_ADD, CTX_N, RW2, RW2, RW2, 0, MLend);
      ClConst + 5:  data_o = ct(CT_WRITE, None, RW2, CV_R2N, 0);
      ClConst + 6:  data_o = gp(GP_MUL, CTX_N, RW3, RW2, ROne);
      ClConst + 7:  data_o = al(AL_CMP, CTX_N, None, RW3, RW4, 0, MFl);
      ClConst + 8:  data_o = jf(CdEqual, ClFail);
      ClConst + 9:  data_o = jf(CdBinary, ClPrime);
      ClConst + 10: data_o = jt(CdAlways, ClBinary);

      // -----------------------------------------------------------------------
      // CURVE_LOAD: binary field
      // -----------------------------------------------------------------------

      // 2^m kept in the entry, then a, b, Gx, Gy below it
      ClBinary + 0:  data_o = al(AL_MOV, CTX_BIN, RW9, ROne, None, 0, 0);
      ClBinary + 1:  data_o = loop(LcM, ClBinary + 2, 0);
      ClBinary + 2:  data_o = al(AL_SHL, CTX_BIN, RW9, RW9, None, 1, MLend);
      ClBinary + 3:  data_o = ct(CT_WRITE, None, RW9, CV_AUX0, 0);
      ClBinary + 4:  data_o = al(AL_CMP, CTX_BIN, None, RA, RW9, 0, MFl);
      ClBinary + 5:  data_o = jf(CdLess, ClFail);
      ClBinary + 6:  data_o = al(AL_CMP, CTX_BIN, None, RB, RW9, 0, MFl);
      ClBinary + 7:  data_o = jf(CdLess, ClFail);
      ClBinary + 8:  data_o = al(AL_CMP, CTX_BIN, None, RPx, RW9, 0, MFl);
      ClBinary + 9:  data_o = jf(CdLess, ClFail);
      ClBinary + 10: data_o = al(AL_CMP, CTX_BIN, None, RPy, RW9, 0, MFl);
      ClBinary + 11: data_o = jf(CdLess, ClFail);
      ClBinary + 12: data_o = al(AL_MOV, CTX_BIN, RW5, RB, None, 0, MFl);
      ClBinary + 13: data_o = jt(CdZero, ClFail);

      // sqrt(b) = b^(2^(m-1))
      ClBinary + 14: data_o = al(AL_MOV, CTX_BIN, RSqb, RB, None, 0, 0);
      ClBinary + 15: data_o = loop(LcM1, ClBinary + 16, 0);
      ClBinary + 16: data_o = g2(G2_SQR, RSqb, RSqb, None, MLend);
      ClBinary + 17: data_o = ct(CT_WRITE, None, RSqb, CV_SQRTB, 0);

      // G on y^2 + xy = x^3 + ax^2 + b
      ClBinary + 18: data_o = al(AL_XOR, CTX_BIN, RW5, RPx, RA, 0, 0);
      ClBinary + 19: data_o = g2(G2_SQR, RW6, RPx, None, 0);
      ClBinary + 20: data_o = g2(G2_SQR, RW7, RPy, None, 0);
      ClBinary + 21: data_o = g2(G2_MUL, None, RW5, RW6, MAcc);
      ClBinary + 22: data_o = g2(G2_MUL, RW8, RPx, RPy, 0);
      ClBinary + 23: data_o = al(AL_XOR, CTX_BIN, RW8, RW8, RW7, 0, 0);
      ClBinary + 24: data_o = al(AL_XOR, CTX_BIN, RW8, RW8, RB, 0, MFl);
      ClBinary + 25: data_o = jf(CdZero, ClFail);

      // n*G = O on the ladder, public scalar
      ClBinary + 26: data_o = g2(G2_SETC, None, RPx, None, 0);
      ClBinary + 27: data_o = g2(G2_SETC, None, RSqb, None, MC1);
      ClBinary + 28: data_o = sload(RN, 0);
      ClBinary + 29: data_o = al(AL_MOV, CTX_BIN, RXe, ROne, None, 0, 0);
      ClBinary + 30: data_o = al(AL_MOV, CTX_BIN, RZe, RZero, None, 0, 0);
      ClBinary + 31: data_o = al(AL_MOV, CTX_BIN, RXo, RPx, None, 0, 0);
      ClBinary + 32: data_o = al(AL_MOV, CTX_BIN, RZo, ROne, None, 0, 0);
      ClBinary + 33: data_o = jt(CdAlways, Ladder);
      ClAfterLad + 0: data_o = al(AL_MOV, CTX_BIN, RW5, RZe, None, 0, MSwA | MFl);
      ClAfterLad + 1: data_o = jf(CdZero, ClFail);
      ClAfterLad + 2: data_o = jt(CdAlways, ClCommit);

      // -----------------------------------------------------------------------
      // CURVE_LOAD: prime and Montgomery fields
      // -----------------------------------------------------------------------

      // p odd and above three, written first for its derived constants
      ClPrime + 0:  data_o = al(AL_BIT, CTX_BIN, RW10, RW1, None, 0, MFl);
      ClPrime + 1:  data_o = jt(CdZero, ClFail);
      ClPrime + 2:  data_o = al(AL_CONST, CTX_BIN, RW10, None, None, 3, 0);
      ClPrime + 3:  data_o = al(AL_CMP, CTX_BIN, None, RW10, RW1, 0, MFl);
      ClPrime + 4:  data_o = jf(CdLess, ClFail);
      ClPrime + 5:  data_o = ct(CT_WRITE, None, RW1, CV_P, MFl);
      ClPrime + 6:  data_o = jt(CdError, ClFail);

      // a, b, Gx, Gy below p
      ClPrime + 7:  data_o = al(AL_CMP, CTX_BIN, None, RA, RW1, 0, MFl);
      ClPrime + 8:  data_o = jf(CdLess, ClFail);
      ClPrime + 9:  data_o = al(AL_CMP, CTX_BIN, None, RB, RW1, 0, MFl);
      ClPrime + 10: data_o = jf(CdLess, ClFail);
      ClPrime + 11: data_o = al(AL_CMP, CTX_BIN, None, RPx, RW1, 0, MFl);
      ClPrime + 12: data_o = jf(CdLess, ClFail);
      ClPrime + 13: data_o = al(AL_CMP, CTX_BIN, None, RPy, RW1, 0, MFl);
      ClPrime + 14: data_o = jf(CdLess, ClFail);

      // Montgomery constants mod p
      ClPrime + 15: data_o = al(AL_SETMOD, CTX_P, None, RW1, None, 0, 0);
      ClPrime + 16: data_o = gp(GP_SETMOD, CTX_P, None, RW1, None);
      ClPrime + 17: data_o = al(AL_MOV, CTX_P, RW2, ROne, None, 0, 0);
      ClPrime + 18: data_o = loop(LcPWords64, ClPrime + 19, 0);
      ClPrime + 19: data_o = al(AL_ADD, CTX_P, RW2, RW2, RW2, 0, MLend);
      ClPrime + 20: data_o = ct(CT_WRITE, None, RW2, CV_ONEP, 0);
      ClPrime + 21: data_o = al(AL_MOV, CTX_P, RW4, RW2, None, 0, 0);
      ClPrime + 22: data_o = loop(LcPWords64, ClPrime + 23, 0);
      ClPrime + 23: data_o = al(AL_ADD, CTX_P, RW2, RW2, RW2, 0, MLend);
      ClPrime + 24: data_o = ct(CT_WRITE, None, RW2, CV_R2P, 0);
      ClPrime + 25: data_o = gp(GP_MUL, CTX_P, RW3, RW2, ROne);
      ClPrime + 26: data_o = al(AL_CMP, CTX_P, None, RW3, RW4, 0, MFl);
      ClPrime + 27: data_o = jf(CdEqual, ClFail);

      // G on the curve, in Montgomery form
      ClPrime + 28: data_o = gp(GP_MUL, CTX_P, RW5, RPx, RW2);
      ClPrime + 29: data_o = gp(GP_MUL, CTX_P, RW6, RPy, RW2);
      ClPrime + 30: data_o = gp(GP_MUL, CTX_P, RW7, RA, RW2);
      ClPrime + 31: data_o = gp(GP_MUL, CTX_P, RW8, RB, RW2);
      ClPrime + 32: data_o = gp(GP_MUL, CTX_P, RW9, RW5, RW5);
      ClPrime + 33: data_o = gp(GP_MUL, CTX_P, RW10, RW9, RW5);
      ClPrime + 34: data_o = gp(GP_MUL, CTX_P, RW6, RW6, RW6);
      ClPrime + 35: data_o = jt(CdMont, ClMont);
      ClPrime + 36: data_o = jt(CdAlways, ClMont + 8);

      // Montgomery: B*y^2 = x^3 + A*x^2 + x
      ClMont + 0:  data_o = gp(GP_MUL, CTX_P, RW6, RW6, RW8);
      ClMont + 1:  data_o = gp(GP_MUL, CTX_P, RW9, RW9, RW7);
      ClMont + 2:  data_o = al(AL_ADD, CTX_P, RW10, RW10, RW9, 0, 0);
      ClMont + 3:  data_o = al(AL_ADD, CTX_P, RW10, RW10, RW5, 0, 0);
      ClMont + 4:  data_o = al(AL_CMP, CTX_P, None, RW10, RW6, 0, MFl);
      ClMont + 5:  data_o = jf(CdEqual, ClFail);
      ClMont + 6:  data_o = jt(CdAlways, ClCommit);

      // Weierstrass: y^2 = x^3 + a*x + b
      ClMont + 8:  data_o = gp(GP_MUL, CTX_P, RW9, RW7, RW5);
      ClMont + 9:  data_o = al(AL_ADD, CTX_P, RW10, RW10, RW9, 0, 0);
      ClMont + 10: data_o = al(AL_ADD, CTX_P, RW10, RW10, RW8, 0, 0);
      ClMont + 11: data_o = al(AL_CMP, CTX_P, None, RW10, RW6, 0, MFl);
      ClMont + 12: data_o = jf(CdEqual, ClFail);
      ClMont + 13: data_o = jt(CdAlways, ClCommit);

      // -----------------------------------------------------------------------
      // CURVE_LOAD: commit or discard
      // -----------------------------------------------------------------------
      ClCommit + 0: data_o = ct(CT_COMMIT, None, None, CV_P, 0);
      ClCommit + 1: data_o = fin(ST_OK);
      ClFail + 0:   data_o = ct(CT_ABORT, None, None, CV_P, 0);
      ClFail + 1:   data_o = fin(ST_CURVE_ERROR);

      // -----------------------------------------------------------------------
      // Binary ladder, 12-cycle step
      // -----------------------------------------------------------------------
      Ladder + 0:  data_o = g2(G2_SQR, RS2, RZe, None, MSwA);
      Ladder + 1:  data_o = loop(LcLadder, Ladder + 11, MQuiet);
      Ladder + 2:  data_o = g2(G2_MUL, RT2, RXo, RZe, 0);
      Ladder + 3:  data_o = g2(G2_MUL, RT1, RXe, RZo, 0);
      Ladder + 4:  data_o = g2(G2_SQR, RS1, RXe, None, MSwA);
      Ladder + 5:  data_o = g2(G2_MUL, RZe, RS1, RS2, 0);
      Ladder + 6:  data_o = g2(G2_MULCX, RTt, RS2, RS1, MC1);
      Ladder + 7:  data_o = g2(G2_SQR, RZo, RT1, RT2, MXab);
      Ladder + 8:  data_o = g2(G2_MUL, None, RT1, RT2, MAcc);
      Ladder + 9:  data_o = g2(G2_MULC, RXo, RZo, None, MSbit);
      Ladder + 10: data_o = g2(G2_SQR, RS2, RZe, None, MSwA);
      Ladder + 11: data_o = g2(G2_SQR, RXe, RTt, None, MLend);
      Ladder + 12: data_o = jt(CdLoad, ClAfterLad);
      Ladder + 13: data_o = al(AL_MOV, CTX_BIN, RW10, RRet, None, 0, MFl);
      Ladder + 14: data_o = jf(CdZero, PmMember);
      Ladder + 15: data_o = jt(CdAlways, PmRecover);

      // -----------------------------------------------------------------------
      // ECDH and POINT_MUL, binary: input point
      // -----------------------------------------------------------------------
      PmEntry + 0:  data_o = al(AL_CONST, CTX_BIN, ROne, None, None, 1, 0);
      PmEntry + 1:  data_o = load(RPx, 0, 0, 0);
      PmEntry + 2:  data_o = load(RPy, 0, 1, 0);
      PmEntry + 3:  data_o = ct(CT_READ, RA, None, CV_A, 0);
      PmEntry + 4:  data_o = ct(CT_READ, RB, None, CV_B, 0);
      PmEntry + 5:  data_o = ct(CT_READ, RSqb, None, CV_SQRTB, 0);
      PmEntry + 6:  data_o = ct(CT_READ, RN, None, CV_N, 0);
      PmEntry + 7:  data_o = ct(CT_READ, RHn, None, CV_HN, 0);

      // x and y below 2^m
      PmEntry + 8:  data_o = ct(CT_READ, RW0, None, CV_AUX0, 0);
      PmEntry + 9:  data_o = al(AL_CMP, CTX_BIN, None, RPx, RW0, 0, MFl);
      PmEntry + 10: data_o = jf(CdLess, PmInvalid);
      PmEntry + 11: data_o = al(AL_CMP, CTX_BIN, None, RPy, RW0, 0, MFl);
      PmEntry + 12: data_o = jf(CdLess, PmInvalid);

      // x != 0
      PmEntry + 13: data_o = al(AL_MOV, CTX_BIN, RW0, RPx, None, 0, MFl);
      PmEntry + 14: data_o = jt(CdZero, PmInvalid);

      // on the curve
      PmEntry + 15: data_o = al(AL_XOR, CTX_BIN, RW2, RPx, RA, 0, 0);
      PmEntry + 16: data_o = g2(G2_SQR, RW3, RPx, None, 0);
      PmEntry + 17: data_o = g2(G2_SQR, RW4, RPy, None, 0);
      PmEntry + 18: data_o = g2(G2_MUL, None, RW2, RW3, MAcc);
      PmEntry + 19: data_o = g2(G2_MUL, RW5, RPx, RPy, 0);
      PmEntry + 20: data_o = al(AL_XOR, CTX_BIN, RW5, RW5, RW4, 0, 0);
      PmEntry + 21: data_o = al(AL_XOR, CTX_BIN, RW5, RW5, RB, 0, MFl);
      PmEntry + 22: data_o = jf(CdZero, PmInvalid);

      // ladder constants
      PmEntry + 23: data_o = g2(G2_SETC, None, RPx, None, 0);
      PmEntry + 24: data_o = g2(G2_SETC, None, RSqb, None, MC1);

      // POINT_MUL: h*P != O by log2(h) x-only doublings
      PmEntry + 25: data_o = jf(CdPointMul, PmSubgroup);
      PmEntry + 26: data_o = al(AL_MOV, CTX_BIN, RW6, RPx, None, 0, 0);
      PmEntry + 27: data_o = al(AL_MOV, CTX_BIN, RW7, ROne, None, 0, 0);
      PmEntry + 28: data_o = loop(LcLogH, PmEntry + 33, 0);
      PmEntry + 29: data_o = g2(G2_SQR, RW8, RW6, None, 0);
      PmEntry + 30: data_o = g2(G2_SQR, RW9, RW7, None, 0);
      PmEntry + 31: data_o = g2(G2_MUL, RW7, RW8, RW9, 0);
      PmEntry + 32: data_o = g2(G2_MULCX, RW10, RW9, RW8, MC1);
      PmEntry + 33: data_o = g2(G2_SQR, RW6, RW10, None, MLend);
      PmEntry + 34: data_o = al(AL_MOV, CTX_BIN, RW7, RW7, None, 0, MFl);
      PmEntry + 35: data_o = jt(CdZero, PmInvalid);
      PmEntry + 36: data_o = jt(CdAlways, PmKey);

      // VALIDATE and plain ECDH with h > 1: n*P = O on the ladder, public scalar
      PmSubgroup + 0: data_o = jt(CdH1, PmMember + 2);
      PmSubgroup + 1: data_o = jt(CdCofactor, PmKey);
      PmSubgroup + 2: data_o = sload(RN, 0);
      PmSubgroup + 3: data_o = al(AL_CONST, CTX_BIN, RRet, None, None, 1, 0);
      PmSubgroup + 4: data_o = al(AL_MOV, CTX_BIN, RXe, ROne, None, 0, 0);
      PmSubgroup + 5: data_o = al(AL_MOV, CTX_BIN, RZe, RZero, None, 0, 0);
      PmSubgroup + 6: data_o = al(AL_MOV, CTX_BIN, RXo, RPx, None, 0, 0);
      PmSubgroup + 7: data_o = al(AL_MOV, CTX_BIN, RZo, ROne, None, 0, 0);
      PmSubgroup + 8: data_o = jt(CdAlways, Ladder);
      PmMember + 0:   data_o = al(AL_MOV, CTX_BIN, RW0, RZe, None, 0, MSwA | MFl);
      PmMember + 1:   data_o = jf(CdZero, PmInvalid);
      PmMember + 2:   data_o = jt(CdValidate, PmOk);

      // -----------------------------------------------------------------------
      // ECDH and POINT_MUL, binary: scalar
      // -----------------------------------------------------------------------
      PmKey + 0: data_o = al(AL_CONST, CTX_BIN, RRet, None, None, 0, 0);
      PmKey + 1: data_o = jf(CdPointMul, PmSlotKey);
      PmKey + 2: data_o = jt(CdKeySlot, PmSlotKey);
      PmKey + 3: data_o = load(RK, 1, 0, 1);
      PmKey + 4: data_o = al(AL_CMP, CTX_BIN, None, RK, RN, 0, MFl);
      PmKey + 5: data_o = jf(CdLess, PmRange);
      PmKey + 6: data_o = jt(CdAlways, PmBlind);

      PmSlotKey + 0: data_o = uop(U_KEYS, KS_READ, CTX_BIN, RK, None, None, 0, MFl);
      PmSlotKey + 1: data_o = jt(CdError, PmKeyError);
      PmSlotKey + 2: data_o = al(AL_CMP, CTX_BIN, None, RK, RN, 0, MFl);
      PmSlotKey + 3: data_o = jf(CdLess, PmKeyError);
      PmSlotKey + 4: data_o = jt(CdPointMul, PmBlind);
      PmSlotKey + 5: data_o = jf(CdCofactor, PmBlind);
      PmSlotKey + 6: data_o = loop(LcLogH, PmSlotKey + 7, 0);
      PmSlotKey + 7: data_o = al(AL_SHL, CTX_BIN, RK, RK, None, 1, MLend);

      // blinding word, then one field element per ladder
      PmBlind + 0: data_o = uop(U_RAND, RN_BLIND, CTX_BIN, None, RK, RHn, 0, 0);
      PmField + 0: data_o = uop(U_RAND, RN_FIELD, CTX_BIN, RW0, None, None, 0, MFl);
      PmField + 1: data_o = jt(CdError, PmField);
      PmField + 2: data_o = al(AL_MOV, CTX_BIN, RXe, ROne, None, 0, 0);
      PmField + 3: data_o = al(AL_MOV, CTX_BIN, RZe, RZero, None, 0, 0);
      PmField + 4: data_o = al(AL_MOV, CTX_BIN, RZo, RW0, None, 0, 0);
      PmField + 5: data_o = g2(G2_MULC, RXo, RW0, None, 0);
      PmField + 6: data_o = jt(CdAlways, Ladder);

      // -----------------------------------------------------------------------
      // ECDH and POINT_MUL, binary: y-recovery and release
      // -----------------------------------------------------------------------

      // logical pair after a final zero step
      PmRecover + 0:  data_o = al(AL_MOV, CTX_BIN, RW0, RXe, None, 0, MSwA);
      PmRecover + 1:  data_o = al(AL_MOV, CTX_BIN, RW1, RZe, None, 0, MSwA | MFl);
      PmRecover + 2:  data_o = al(AL_MOV, CTX_BIN, RW2, RXo, None, 0, MSwA);
      PmRecover + 3:  data_o = al(AL_MOV, CTX_BIN, RW3, RZo, None, 0, MSwA);
      PmRecover + 4:  data_o = jt(CdZero, PmInfinity);

      // x*Z0, x*Z1, Z0*Z1 and the inverse of x*Z0*Z1
      PmRecover + 5:  data_o = g2(G2_MULC, RW4, RW1, None, 0);
      PmRecover + 6:  data_o = g2(G2_MULC, RW5, RW3, None, 0);
      PmRecover + 7:  data_o = g2(G2_MUL, RW6, RW1, RW3, 0);
      PmRecover + 8:  data_o = g2(G2_MULC, RW7, RW6, None, 0);
      PmRecover + 9:  data_o = uop(U_INV, IV_INV, CTX_BIN, RW8, RW7, None, 0, MFl);

      // (X0 + xZ0)(X1 + xZ1) + (x^2 + y)Z0Z1
      PmRecover + 10: data_o = al(AL_XOR, CTX_BIN, RW4, RW0, RW4, 0, 0);
      PmRecover + 11: data_o = al(AL_XOR, CTX_BIN, RW9, RW2, RW5, 0, 0);
      PmRecover + 12: data_o = g2(G2_SQR, RW10, RPx, None, 0);
      PmRecover + 13: data_o = al(AL_XOR, CTX_BIN, RW10, RW10, RPy, 0, 0);
      PmRecover + 14: data_o = g2(G2_MUL, None, RW4, RW9, MAcc);
      PmRecover + 15: data_o = g2(G2_MUL, RW6, RW10, RW6, 0);

      // x_k = X0*xZ1/(xZ0Z1), y_k = (x + x_k)*N/(xZ0Z1) + y
      PmRecover + 16: data_o = g2(G2_MUL, RW4, RW0, RW5, 0);
      PmRecover + 17: data_o = g2(G2_MUL, RW4, RW4, RW8, 0);
      PmRecover + 18: data_o = al(AL_XOR, CTX_BIN, RW9, RPx, RW4, 0, 0);
      PmRecover + 19: data_o = g2(G2_MUL, RW9, RW9, RW6, 0);
      PmRecover + 20: data_o = g2(G2_MUL, RW9, RW9, RW8, 0);
      PmRecover + 21: data_o = al(AL_XOR, CTX_BIN, RW9, RW9, RPy, 0, 0);

      // Z1 = 0 leaves (0, y), corrected to -P = (x, x + y) without a branch
      PmRecover + 22: data_o = al(AL_SEL, CTX_BIN, RW10, RZero, RPx, 0, MFsel);
      PmRecover + 23: data_o = al(AL_XOR, CTX_BIN, RW4, RW4, RW10, 0, 0);
      PmRecover + 24: data_o = al(AL_XOR, CTX_BIN, RW9, RW9, RW10, 0, 0);

      // release check on the curve
      PmRecover + 25: data_o = al(AL_XOR, CTX_BIN, RW0, RW4, RA, 0, 0);
      PmRecover + 26: data_o = g2(G2_SQR, RW1, RW4, None, 0);
      PmRecover + 27: data_o = g2(G2_SQR, RW2, RW9, None, 0);
      PmRecover + 28: data_o = g2(G2_MUL, None, RW0, RW1, MAcc);
      PmRecover + 29: data_o = g2(G2_MUL, RW3, RW4, RW9, 0);
      PmRecover + 30: data_o = al(AL_XOR, CTX_BIN, RW3, RW3, RW2, 0, 0);
      PmRecover + 31: data_o = al(AL_XOR, CTX_BIN, RW3, RW3, RB, 0, MFl);
      PmRecover + 32: data_o = jf(CdZero, PmFault);

      // results
      PmRecover + 33: data_o = store(RW4, 0, 0, 4);
      PmRecover + 34: data_o = jf(CdPointMul, PmOk);
      PmRecover + 35: data_o = store(RW9, 0, 1, 4);
      PmOk + 0:       data_o = fin(ST_OK);
      PmFault + 0:    data_o = al(AL_CONST, CTX_BIN, RW4, None, None, 0, 0);
      PmFault + 1:    data_o = al(AL_CONST, CTX_BIN, RW9, None, None, 0, 0);
      PmFault + 2:    data_o = fin(ST_FAULT);
      PmInfinity + 0: data_o = fin(ST_POINT_INFINITY);
      PmInvalid + 0:  data_o = fin(ST_POINT_INVALID);
      PmKeyError + 0: data_o = fin(ST_KEY_ERROR);
      PmRange + 0:    data_o = fin(ST_SCALAR_RANGE);

      default: ;
    endcase
  end

endmodule
