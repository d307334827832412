// =============================================================================
// lzp_seq_rom_pkg.sv : microcode registers, labels and builders
// =============================================================================

package lzp_seq_rom_pkg;

  import lzp_pkg::*;
  import lzp_seq_pkg::*;

  // ===========================================================================
  // Registers
  // ===========================================================================

  localparam int None = -1;

  localparam int RZero = 0;  // never written, zero after the scrub
  localparam int ROne = 1;
  localparam int RXe = 2;  // ladder pairs, even and odd
  localparam int RXo = 3;
  localparam int RZe = 4;
  localparam int RZo = 5;
  localparam int RT1 = 6;
  localparam int RT2 = 7;
  localparam int RS1 = 8;
  localparam int RS2 = 9;
  localparam int RTt = 10;
  localparam int RMode = 11;  // program bits below
  localparam int RPx = 12;
  localparam int RPy = 13;
  localparam int RA = 14;
  localparam int RB = 15;
  localparam int RSqb = 16;
  localparam int RN = 17;
  localparam int RHn = 18;
  localparam int RK = 19;
  localparam int RW0 = 20;
  localparam int RW1 = 21;
  localparam int RW2 = 22;
  localparam int RW3 = 23;
  localparam int RW4 = 24;
  localparam int RW5 = 25;
  localparam int RW6 = 26;
  localparam int RW7 = 27;
  localparam int RW8 = 28;
  localparam int RW9 = 29;
  localparam int RW10 = 30;
  localparam int RD = 31;  // signing key

  // program bits in RMode, zero after the scrub
  localparam int MdSubgroup = 1;
  localparam int MdKeygen = 2;
  localparam int MdSign = 4;
  localparam int MdVerify = 8;

  // ===========================================================================
  // Modifiers
  // ===========================================================================

  localparam int MSwA = 1;
  localparam int MSwB = 2;
  localparam int MXab = 4;
  localparam int MAcc = 8;
  localparam int MFl = 16;
  localparam int MLend = 32;
  localparam int MSbit = 64;
  localparam int MFsel = 128;
  localparam int MQuiet = 256;
  localparam int MC1 = 512;
  localparam int MBit = 1024;
  localparam int MHalf = 2048;

  // ===========================================================================
  // bnmem regions of the long programs
  // ===========================================================================

  localparam int RgM = 0;
  localparam int RgB = 2;
  localparam int RgE = 4;
  localparam int RgEb = 6;
  // m - 1 and the copy of e sit in bank 1, in T[14]'s area before the table
  // is formed. The plain product reads its A word from bank 0, and with both
  // operands in one bank its first fetches can collide from s = 5.
  localparam int RgTmp = 60;
  localparam int RgRr = 12;
  localparam int RgX = 14;
  localparam int RgOne = 16;
  localparam int RgRw = 18;
  localparam int RgFree = 20;  // unused fields, so no false hazard is seen
  localparam int RgSplit = 24;
  localparam int RgTable = 32;

  // descriptor pointers of the transfers
  localparam int PtIn0 = 0;
  localparam int PtIn1 = 1;
  localparam int PtIn2 = 2;
  localparam int PtOut0 = 4;

  // ===========================================================================
  // Program labels
  // ===========================================================================

  localparam pc_t ClEntry = 11'd0;
  localparam pc_t ClConst = ClEntry + 11'd35;
  localparam pc_t ClBinary = 11'd64;
  localparam pc_t ClAfterLad = ClBinary + 11'd34;
  localparam pc_t ClPrime = 11'd112;
  localparam pc_t ClMont = ClPrime + 11'd32;
  localparam pc_t ClCommit = 11'd176;
  localparam pc_t ClFail = ClCommit + 11'd3;
  localparam pc_t Ladder = 11'd192;
  localparam pc_t PmEntry = 11'd224;
  localparam pc_t PmCurve = PmEntry + 11'd3;
  localparam pc_t PmKey = PmEntry + 11'd11;
  localparam pc_t PmSlotKey = PmEntry + 11'd17;
  localparam pc_t PmPoint = PmEntry + 11'd25;
  localparam pc_t PmCheck = PmEntry + 11'd26;
  localparam pc_t PmSubgroup = PmEntry + 11'd55;
  localparam pc_t PmMember = PmEntry + 11'd64;
  localparam pc_t PmCompute = PmEntry + 11'd69;
  localparam pc_t PmBlind = PmEntry + 11'd70;
  localparam pc_t PmField = PmEntry + 11'd72;
  localparam pc_t PmRecover = 11'd304;
  localparam pc_t PmStore = PmRecover + 11'd41;
  localparam pc_t PmOk = PmStore + 11'd5;
  localparam pc_t PmFault = PmOk + 11'd1;
  localparam pc_t PmInfinity = PmOk + 11'd4;
  localparam pc_t PmInvalid = PmOk + 11'd5;
  localparam pc_t PmKeyError = PmOk + 11'd6;
  localparam pc_t PmRange = PmOk + 11'd7;
  localparam pc_t KgEntry = 11'd360;
  localparam pc_t PpEntry = 11'd384;
  localparam pc_t PpRead = PpEntry + 11'd3;
  localparam pc_t PpCheck = PpEntry + 11'd16;
  localparam pc_t PpCurve = PpEntry + 11'd24;
  localparam pc_t PpSubgroup = PpEntry + 11'd42;
  localparam pc_t PpDouble = 11'd448;
  localparam pc_t PpField = PpDouble + 11'd22;
  localparam pc_t PpLadder = 11'd480;
  localparam pc_t PpExit = PpLadder + 11'd34;
  localparam pc_t PpRecover = 11'd528;
  localparam pc_t PkEntry = 11'd592;
  localparam pc_t SgEntry = 11'd624;
  localparam pc_t SpEntry = 11'd640;
  localparam pc_t SgKey = 11'd664;
  localparam pc_t SgDraw = SgKey + 11'd9;
  localparam pc_t SgFinish = 11'd680;
  localparam pc_t SgMask = SgFinish + 11'd15;
  localparam pc_t SgScalar = SgMask + 11'd40;
  localparam pc_t VfEntry = 11'd752;
  localparam pc_t VfRange = 11'd761;
  localparam pc_t VfInvert = VfRange + 11'd17;
  // VERIFY from the masked e on
  localparam pc_t VfMasked = 11'd784;
  localparam pc_t VfScalars = VfMasked + 11'd27;
  localparam pc_t VpFold = VfMasked + 11'd33;
  localparam pc_t VfFold = VfMasked + 11'd34;
  localparam pc_t VfSame = VfMasked + 11'd42;
  localparam pc_t VfOneScalar = VfMasked + 11'd43;
  localparam pc_t VbPre = VfMasked + 11'd46;
  localparam pc_t VpStart = 11'd1024;
  localparam pc_t VpLadder = VpStart + 11'd3;
  localparam pc_t VpLead = VpStart + 11'd4;
  localparam pc_t VpLeadEnd = VpStart + 11'd8;
  localparam pc_t VpFirst = VpStart + 11'd10;
  localparam pc_t VpFirstQ = VpStart + 11'd14;
  localparam pc_t VpFirstS = VpStart + 11'd17;
  localparam pc_t VpFirstZ = VpStart + 11'd19;
  localparam pc_t VpMain = VpStart + 11'd23;
  localparam pc_t VpDbl = VpStart + 11'd26;
  localparam pc_t VpDblEnd = VpStart + 11'd50;
  localparam pc_t VpPick = VpStart + 11'd52;
  localparam pc_t VpPickQ = VpStart + 11'd56;
  localparam pc_t VpPickS = VpStart + 11'd59;
  localparam pc_t VpAdd = VpStart + 11'd61;
  localparam pc_t VpSetP = VpStart + 11'd110;
  localparam pc_t VpHzero = VpStart + 11'd117;
  localparam pc_t VpFinal = VpStart + 11'd131;
  localparam pc_t VfBound = VpStart + 11'd135;
  localparam pc_t VfFirst = VpStart + 11'd141;
  localparam pc_t VpCand = VpStart + 11'd145;
  localparam pc_t VfNext = VpStart + 11'd148;
  localparam pc_t VbCand = VpStart + 11'd152;
  localparam pc_t VfOk = VpStart + 11'd155;
  localparam pc_t VfFail = VpStart + 11'd156;
  localparam pc_t VbStart = VpStart + 11'd157;
  localparam pc_t VbLadder = VpStart + 11'd159;
  localparam pc_t VbLead = VpStart + 11'd160;
  localparam pc_t VbLeadEnd = VpStart + 11'd164;
  localparam pc_t VbFirst = VpStart + 11'd166;
  localparam pc_t VbFirstQ = VpStart + 11'd170;
  localparam pc_t VbFirstS = VpStart + 11'd173;
  localparam pc_t VbFirstZ = VpStart + 11'd175;
  localparam pc_t VbMain = VpStart + 11'd184;
  localparam pc_t VbDbl = VpStart + 11'd187;
  localparam pc_t VbDblEnd = VpStart + 11'd201;
  localparam pc_t VbPick = VpStart + 11'd203;
  localparam pc_t VbPickQ = VpStart + 11'd207;
  localparam pc_t VbPickS = VpStart + 11'd210;
  localparam pc_t VbAdd = VpStart + 11'd212;
  localparam pc_t VbSetP = VpStart + 11'd249;
  localparam pc_t VbBzero = VpStart + 11'd261;
  localparam pc_t VbFinal = VpStart + 11'd275;
  localparam pc_t XgEntry = 11'd904;
  localparam pc_t XgScalar = XgEntry + 11'd13;
  localparam pc_t XgLadder = XgScalar + 11'd28;
  localparam pc_t XgFinish = XgLadder + 11'd19;
  localparam pc_t XgCheck = 11'd976;
  localparam pc_t ClWeier = 11'd1792;
  localparam pc_t ClAfterPp = ClWeier + 11'd31;
  localparam pc_t CzBlind = 11'd1408;
  localparam pc_t CzField = 11'd1424;
  localparam pc_t CzLadder = CzField + 11'd29;
  localparam pc_t CzConvert = CzLadder + 11'd19;
  localparam pc_t CzTail = CzConvert + 11'd16;
  localparam pc_t LgEntry = 11'd1536;
  localparam pc_t LgExponent = LgEntry + 11'd7;
  localparam pc_t LgConst = LgExponent + 11'd17;
  localparam pc_t LgBinary = LgConst + 11'd14;
  localparam pc_t LgFound = LgBinary + 11'd8;
  localparam pc_t LgTable = LgFound + 11'd9;
  localparam pc_t LgWindows = LgTable + 11'd18;
  localparam pc_t LgConvert = LgWindows + 11'd7;
  localparam pc_t LgInvalid = LgConvert + 11'd3;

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

  function automatic lzp_uinstr_t gpm(lzp_ctx_e ctx, int dst, int ra, int rb, int mods);
    return uop(U_GFPMUL, GP_MUL, ctx, dst, ra, rb, 0, mods);
  endfunction

  function automatic lzp_uinstr_t ap(logic [UnitOpWidth-1:0] op, int dst, int ra, int rb, int mods);
    return uop(U_ALU, op, CTX_P, dst, ra, rb, 0, mods);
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

  function automatic int tw(int window);
    return RgTable + 2 * window;
  endfunction

  // long instruction of context 0, index from a length or the immediate
  function automatic lzp_uinstr_t lg(lzp_bn_op_e op, int a, int b, int d,
                                     logic [CondWidth-1:0] index, int imm, int mods);
    lzp_uinstr_t u;
    u = '0;
    u.cls = UC_LONG;
    u.op = UnitOpWidth'(op);
    u.la = bn_region_t'(a);
    u.lb = bn_region_t'(b);
    u.ld = bn_region_t'(d);
    u.cond = index;
    u.imm = ImmWidth'(imm);
    u.fl = (mods & MFl) != 0;
    u.lend = (mods & MLend) != 0;
    u.quiet = (mods & MQuiet) != 0;
    u.csel = ((mods & MHalf) != 0) ? 2'd2 : ((mods & MC1) != 0) ? 2'd1 : 2'd0;
    u.lbit = (mods & MBit) != 0;
    return u;
  endfunction

  // long instruction whose unused regions name a free area
  function automatic lzp_uinstr_t lx(lzp_bn_op_e op, int a, int b, int d, int mods);
    return lg(
        op,
        (a == None) ? RgFree : a,
        (b == None) ? RgFree : b,
        (d == None) ? RgFree : d,
        LxImm,
        0,
        mods
    );
  endfunction

  function automatic lzp_uinstr_t lload(int pointer, int region, int exponent);
    return uop(
        U_DMA,
        DM_LLOAD,
        CTX_BIN,
        None,
        None,
        None,
        (exponent << DmLongExpLen) | (region << DmLongRegionLsb) | pointer,
        0
    );
  endfunction

  function automatic lzp_uinstr_t lstore(int pointer, int region);
    return
        uop(U_DMA, DM_LSTORE, CTX_BIN, None, None, None, (region << DmLongRegionLsb) | pointer, 0);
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

endpackage
