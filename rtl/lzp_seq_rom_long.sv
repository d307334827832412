// =============================================================================
// lzp_seq_rom_long.sv : microcode of MODEXP_PUB and MODEXP
// =============================================================================

module lzp_seq_rom_long
  import lzp_pkg::*;
  import lzp_seq_pkg::*;
  import lzp_seq_rom_pkg::*;
(
  input  pc_t         addr_i,
  output lzp_uinstr_t data_o,
  output logic        hit_o
);

  always_comb begin
    data_o = '0;
    hit_o  = 1'b1;
    case (addr_i)

      // -----------------------------------------------------------------------
      // Loads and input checks
      // -----------------------------------------------------------------------
      LgEntry + 0: data_o = lload(PtIn0, RgB, 0);
      LgEntry + 1: data_o = lload(PtIn1, RgM, 0);
      LgEntry + 2: data_o = lload(PtIn2, RgE, 1);

      // Modulus odd, top bit set, nothing above it. Every check ends in one
      // branch on a combined flag, so a refused job leaves at the same cycle
      // whichever part of the check failed.
      LgEntry + 3: data_o = lg(BN_LRANGE, RgM, RgFree, RgFree, LxModBits, 0, MFl);
      LgEntry + 4: data_o = jf(CdRange, LgInvalid);

      // base below the modulus, and not zero when blinded
      LgEntry + 5: data_o = lx(BN_LCMP, RgB, RgM, None, MFl);
      LgEntry + 6: data_o = jf(CdBase, LgInvalid);

      // exponent below 2^exp_bits
      LgExponent + 0: data_o = lg(BN_LRANGE, RgE, RgFree, RgFree, LxExpBits, 0, MFl);
      LgExponent + 1: data_o = jf(CdEqual, LgInvalid);

      // -----------------------------------------------------------------------
      // Modulus context and blinded exponent
      // -----------------------------------------------------------------------
      LgExponent + 2: data_o = lx(BN_LMODLD, RgM, None, None, 0);
      LgExponent + 3: data_o = lg(BN_LSET, RgFree, RgFree, RgOne, LxImm, 0, 0);
      LgExponent + 4: data_o = jf(CdPrime, LgConst);

      LgExponent + 5: data_o = uop(U_RAND, RN_LWORD, CTX_BIN, None, None, None, RgRw, 0);
      LgExponent + 6: data_o = lx(BN_LSUB, RgM, RgOne, RgTmp, 0);
      LgExponent + 7: data_o = jf(CdWide, LgExponent + 14);

      // Above 2,048 bits r*(m - 1) is formed from the halves of m - 1, with
      // the context cut to 32 words for the plain products.
      LgExponent + 8:  data_o = lx(BN_LMODLD, RgM, None, None, MHalf);
      LgExponent + 9:  data_o = lg(BN_LPMUL, RgRw, RgTmp + 1, RgEb + 1, LxImm, 1, MHalf | MQuiet);
      LgExponent + 10: data_o = lg(BN_LPMUL, RgRw, RgTmp, RgSplit, LxImm, 1, MHalf);
      LgExponent + 11: data_o = lx(BN_LMODLD, RgM, None, None, 0);
      LgExponent + 12: data_o = lx(BN_LADD, RgEb, RgSplit, RgEb, MC1);
      LgExponent + 13: data_o = jt(CdAlways, LgExponent + 15);
      LgExponent + 14: data_o = lg(BN_LPMUL, RgRw, RgTmp, RgEb, LxImm, 1, MQuiet);

      // E = e + r*(m - 1). e is copied beside m - 1, whose word n is zero,
      // because the word above E's own area is the first word of EB.
      LgExponent + 15: data_o = lx(BN_LCOPY, RgE, None, RgTmp, 0);
      LgExponent + 16: data_o = lx(BN_LADD, RgEb, RgTmp, RgEb, MC1);

      // -----------------------------------------------------------------------
      // R mod m in T[0], R^2 mod m in RR, b*R mod m in T[1]
      // -----------------------------------------------------------------------
      LgConst + 0:  data_o = lg(BN_LSET, RgFree, RgFree, tw(0), LxModTop, 0, 0);
      LgConst + 1:  data_o = loop(LcDoublings, LgConst + 2, 0);
      LgConst + 2:  data_o = lx(BN_LDBL, tw(0), RgM, tw(0), MLend);
      LgConst + 3:  data_o = lx(BN_LCOPY, tw(0), None, RgRr, 0);
      LgConst + 4:  data_o = loop(LcModWords, LgConst + 5, 0);
      LgConst + 5:  data_o = lx(BN_LDBL, RgRr, RgM, RgRr, MLend);
      LgConst + 6:  data_o = lx(BN_LSQR, RgRr, None, RgRr, MQuiet);
      LgConst + 7:  data_o = lx(BN_LSQR, RgRr, None, RgRr, 0);
      LgConst + 8:  data_o = lx(BN_LSQR, RgRr, None, RgRr, 0);
      LgConst + 9:  data_o = lx(BN_LSQR, RgRr, None, RgRr, 0);
      LgConst + 10: data_o = lx(BN_LSQR, RgRr, None, RgRr, 0);
      LgConst + 11: data_o = lx(BN_LSQR, RgRr, None, RgRr, 0);
      LgConst + 12: data_o = lx(BN_LMUL, RgB, RgRr, tw(1), 0);
      LgConst + 13: data_o = jt(CdModexp, LgTable);

      // -----------------------------------------------------------------------
      // MODEXP_PUB: leading zero bits
      // -----------------------------------------------------------------------
      LgBinary + 0: data_o = lx(BN_LCOPY, tw(0), None, RgX, 0);
      LgBinary + 1: data_o = lg(BN_LCUR, RgE, tw(0), RgFree, LxExpTop, 0, MBit);
      LgBinary + 2: data_o = lx(BN_LBIT, None, None, None, MFl);
      LgBinary + 3: data_o = loop(LcExpBits1, LgBinary + 5, 0);
      LgBinary + 4: data_o = jt(CdZero, LgFound);
      LgBinary + 5: data_o = lx(BN_LBIT, None, None, None, MFl | MLend);
      LgBinary + 6: data_o = jt(CdZero, LgFound);
      LgBinary + 7: data_o = jt(CdAlways, LgConvert);

      // -----------------------------------------------------------------------
      // MODEXP_PUB: the bits below the top one
      // -----------------------------------------------------------------------
      LgFound + 0: data_o = lx(BN_LCOPY, tw(1), None, RgX, 0);
      LgFound + 1: data_o = loop(LcLeft, LgFound + 4, 0);
      LgFound + 2: data_o = lx(BN_LBIT, None, None, None, MFl);
      LgFound + 3: data_o = jt(CdZero, LgFound + 6);
      LgFound + 4: data_o = lx(BN_LSQR, RgX, None, RgX, MLend);
      LgFound + 5: data_o = jt(CdAlways, LgConvert);
      LgFound + 6: data_o = lx(BN_LSQR, RgX, None, RgX, 0);
      LgFound + 7: data_o = lx(BN_LMUL, RgX, tw(1), RgX, MLend);
      LgFound + 8: data_o = jt(CdAlways, LgConvert);

      // -----------------------------------------------------------------------
      // MODEXP: table and fixed windows
      // -----------------------------------------------------------------------
      LgTable + 0:  data_o = lx(BN_LMUL, tw(1), tw(1), tw(2), 0);
      LgTable + 1:  data_o = lx(BN_LMUL, tw(2), tw(1), tw(3), 0);
      LgTable + 2:  data_o = lx(BN_LMUL, tw(3), tw(1), tw(4), 0);
      LgTable + 3:  data_o = lx(BN_LMUL, tw(4), tw(1), tw(5), 0);
      LgTable + 4:  data_o = lx(BN_LMUL, tw(5), tw(1), tw(6), 0);
      LgTable + 5:  data_o = lx(BN_LMUL, tw(6), tw(1), tw(7), 0);
      LgTable + 6:  data_o = lx(BN_LMUL, tw(7), tw(1), tw(8), 0);
      LgTable + 7:  data_o = lx(BN_LMUL, tw(8), tw(1), tw(9), 0);
      LgTable + 8:  data_o = lx(BN_LMUL, tw(9), tw(1), tw(10), 0);
      LgTable + 9:  data_o = lx(BN_LMUL, tw(10), tw(1), tw(11), 0);
      LgTable + 10: data_o = lx(BN_LMUL, tw(11), tw(1), tw(12), 0);
      LgTable + 11: data_o = lx(BN_LMUL, tw(12), tw(1), tw(13), 0);
      LgTable + 12: data_o = lx(BN_LMUL, tw(13), tw(1), tw(14), 0);
      LgTable + 13: data_o = lx(BN_LMUL, tw(14), tw(1), tw(15), 0);
      LgTable + 14: data_o = jf(CdPrime, LgTable + 17);
      LgTable + 15: data_o = lg(BN_LCUR, RgEb, RgTable, RgFree, LxWindowTop, 0, 0);
      LgTable + 16: data_o = jt(CdAlways, LgWindows);
      LgTable + 17: data_o = lg(BN_LCUR, RgE, RgTable, RgFree, LxWindowTop, 0, 0);

      LgWindows + 0: data_o = lx(BN_LWSEL, None, None, RgX, 0);
      LgWindows + 1: data_o = loop(LcWindows1, LgWindows + 6, 0);
      LgWindows + 2: data_o = lx(BN_LSQR, RgX, None, RgX, 0);
      LgWindows + 3: data_o = lx(BN_LSQR, RgX, None, RgX, 0);
      LgWindows + 4: data_o = lx(BN_LSQR, RgX, None, RgX, 0);
      LgWindows + 5: data_o = lx(BN_LSQR, RgX, None, RgX, 0);
      LgWindows + 6: data_o = lx(BN_LMULW, RgX, None, RgX, MLend);

      // -----------------------------------------------------------------------
      // Out of Montgomery form and store
      // -----------------------------------------------------------------------
      LgConvert + 0: data_o = lx(BN_LMUL, RgX, RgOne, RgX, 0);
      LgConvert + 1: data_o = lstore(PtOut0, RgX);
      LgConvert + 2: data_o = fin(ST_OK);

      LgInvalid + 0: data_o = fin(ST_OPERAND_INVALID);

      default: hit_o = 1'b0;
    endcase
  end

endmodule
