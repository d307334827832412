// =============================================================================
// lzp_seq_rom_curve.sv : CURVE_LOAD microcode
// =============================================================================

module lzp_seq_rom_curve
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
      // CURVE_LOAD: header and values
      // -----------------------------------------------------------------------
      // The entry is invalidated before the first load, so that a bus error or
      // an abort before the header write leaves it invalid as well.
      ClEntry + 0: data_o = ct(CT_ABORT, None, None, CV_P, 0);
      ClEntry + 1: data_o = al(AL_CONST, CTX_BIN, ROne, None, None, 1, 0);

      // every load ahead of the header check, so a bus error comes first
      ClEntry + 2:  data_o = load(RW0, 3, 0, 0);
      ClEntry + 3:  data_o = load(RW1, 2, 0, 0);
      ClEntry + 4:  data_o = load(RA, 2, 1, 0);
      ClEntry + 5:  data_o = load(RB, 2, 2, 0);
      ClEntry + 6:  data_o = load(RPx, 2, 3, 0);
      ClEntry + 7:  data_o = load(RPy, 2, 4, 0);
      ClEntry + 8:  data_o = load(RN, 2, 5, 0);
      ClEntry + 9:  data_o = ct(CT_HEADER, None, RW0, CV_P, MFl);
      ClEntry + 10: data_o = jt(CdError, ClFail);

      // n odd and above one
      ClEntry + 11: data_o = al(AL_BIT, CTX_BIN, RW10, RN, None, 0, MFl);
      ClEntry + 12: data_o = jt(CdZero, ClFail);
      ClEntry + 13: data_o = al(AL_CMP, CTX_BIN, None, ROne, RN, 0, MFl);
      ClEntry + 14: data_o = jf(CdLess, ClFail);

      // h*n, shifted back to check that it fits
      ClEntry + 15: data_o = al(AL_MOV, CTX_BIN, RHn, RN, None, 0, 0);
      ClEntry + 16: data_o = loop(LcLogH, ClEntry + 17, 0);
      ClEntry + 17: data_o = al(AL_SHL, CTX_BIN, RHn, RHn, None, 1, MLend);
      ClEntry + 18: data_o = al(AL_MOV, CTX_BIN, RW10, RHn, None, 0, 0);
      ClEntry + 19: data_o = loop(LcLogH, ClEntry + 20, 0);
      ClEntry + 20: data_o = al(AL_SHR, CTX_BIN, RW10, RW10, None, 1, MLend);
      ClEntry + 21: data_o = al(AL_CMP, CTX_BIN, None, RW10, RN, 0, MFl);
      ClEntry + 22: data_o = jf(CdEqual, ClFail);

      // values into the staging entry
      ClEntry + 23: data_o = ct(CT_WRITE, None, RN, CV_N, MFl);
      ClEntry + 24: data_o = jt(CdError, ClFail);
      ClEntry + 25: data_o = ct(CT_WRITE, None, RHn, CV_HN, MFl);
      ClEntry + 26: data_o = jt(CdError, ClFail);
      ClEntry + 27: data_o = ct(CT_WRITE, None, RA, CV_A, 0);
      ClEntry + 28: data_o = ct(CT_WRITE, None, RB, CV_B, 0);
      ClEntry + 29: data_o = ct(CT_WRITE, None, RPx, CV_GX, 0);
      ClEntry + 30: data_o = ct(CT_WRITE, None, RPy, CV_GY, 0);

      // Montgomery constants mod n
      ClEntry + 31: data_o = al(AL_SETMOD, CTX_N, None, RN, None, 0, 0);
      ClEntry + 32: data_o = gp(GP_SETMOD, CTX_N, None, RN, None);
      ClEntry + 33: data_o = al(AL_MOV, CTX_N, RW2, ROne, None, 0, 0);
      ClEntry + 34: data_o = loop(LcNWords64, ClConst + 0, 0);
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
      ClBinary + 26:  data_o = g2(G2_SETC, None, RPx, None, 0);
      ClBinary + 27:  data_o = g2(G2_SETC, None, RSqb, None, MC1);
      ClBinary + 28:  data_o = sload(RN, 0);
      ClBinary + 29:  data_o = al(AL_MOV, CTX_BIN, RXe, ROne, None, 0, 0);
      ClBinary + 30:  data_o = al(AL_MOV, CTX_BIN, RZe, RZero, None, 0, 0);
      ClBinary + 31:  data_o = al(AL_MOV, CTX_BIN, RXo, RPx, None, 0, 0);
      ClBinary + 32:  data_o = al(AL_MOV, CTX_BIN, RZo, ROne, None, 0, 0);
      ClBinary + 33:  data_o = jt(CdAlways, Ladder);
      ClAfterLad + 0: data_o = al(AL_MOV, CTX_BIN, RW5, RZe, None, 0, MSwA | MFl);
      ClAfterLad + 1: data_o = jf(CdZero, ClFail);
      ClAfterLad + 2: data_o = jt(CdAlways, ClCommit);

      // -----------------------------------------------------------------------
      // CURVE_LOAD: prime and Montgomery fields
      // -----------------------------------------------------------------------

      // p odd and above three, written first for its derived constants
      ClPrime + 0: data_o = al(AL_BIT, CTX_BIN, RW10, RW1, None, 0, MFl);
      ClPrime + 1: data_o = jt(CdZero, ClFail);
      ClPrime + 2: data_o = al(AL_CONST, CTX_BIN, RW10, None, None, 3, 0);
      ClPrime + 3: data_o = al(AL_CMP, CTX_BIN, None, RW10, RW1, 0, MFl);
      ClPrime + 4: data_o = jf(CdLess, ClFail);
      ClPrime + 5: data_o = ct(CT_WRITE, None, RW1, CV_P, MFl);
      ClPrime + 6: data_o = jt(CdError, ClFail);

      // a and Gx below p, b and Gy only on a Weierstrass curve
      ClPrime + 7:  data_o = al(AL_CMP, CTX_BIN, None, RA, RW1, 0, MFl);
      ClPrime + 8:  data_o = jf(CdLess, ClFail);
      ClPrime + 9:  data_o = al(AL_CMP, CTX_BIN, None, RPx, RW1, 0, MFl);
      ClPrime + 10: data_o = jf(CdLess, ClFail);
      ClPrime + 11: data_o = jt(CdMont, ClPrime + 16);
      ClPrime + 12: data_o = al(AL_CMP, CTX_BIN, None, RB, RW1, 0, MFl);
      ClPrime + 13: data_o = jf(CdLess, ClFail);
      ClPrime + 14: data_o = al(AL_CMP, CTX_BIN, None, RPy, RW1, 0, MFl);
      ClPrime + 15: data_o = jf(CdLess, ClFail);

      // Montgomery constants mod p
      ClPrime + 16: data_o = al(AL_SETMOD, CTX_P, None, RW1, None, 0, 0);
      ClPrime + 17: data_o = gp(GP_SETMOD, CTX_P, None, RW1, None);
      ClPrime + 18: data_o = al(AL_MOV, CTX_P, RW2, ROne, None, 0, 0);
      ClPrime + 19: data_o = loop(LcPWords64, ClPrime + 20, 0);
      ClPrime + 20: data_o = al(AL_ADD, CTX_P, RW2, RW2, RW2, 0, MLend);
      ClPrime + 21: data_o = ct(CT_WRITE, None, RW2, CV_ONEP, 0);
      ClPrime + 22: data_o = al(AL_MOV, CTX_P, RW4, RW2, None, 0, 0);
      ClPrime + 23: data_o = loop(LcPWords64, ClPrime + 24, 0);
      ClPrime + 24: data_o = al(AL_ADD, CTX_P, RW2, RW2, RW2, 0, MLend);
      ClPrime + 25: data_o = ct(CT_WRITE, None, RW2, CV_R2P, 0);
      ClPrime + 26: data_o = gp(GP_MUL, CTX_P, RW3, RW2, ROne);
      ClPrime + 27: data_o = al(AL_CMP, CTX_P, None, RW3, RW4, 0, MFl);
      ClPrime + 28: data_o = jf(CdEqual, ClFail);

      // x and a in Montgomery form, R mod p kept in RW4
      ClPrime + 29: data_o = gp(GP_MUL, CTX_P, RTt, RPx, RW2);
      ClPrime + 30: data_o = gp(GP_MUL, CTX_P, RA, RA, RW2);
      ClPrime + 31: data_o = jf(CdMont, ClWeier);

      // Montgomery: A^2 != 4
      ClMont + 0: data_o = gp(GP_MUL, CTX_P, RW9, RA, RA);
      ClMont + 1: data_o = ap(AL_ADD, RW10, RW4, RW4, 0);
      ClMont + 2: data_o = ap(AL_ADD, RW10, RW10, RW10, 0);
      ClMont + 3: data_o = al(AL_CMP, CTX_P, None, RW9, RW10, 0, MFl);
      ClMont + 4: data_o = jt(CdEqual, ClFail);
      ClMont + 5: data_o = jt(CdAlways, ClCommit);

      // -----------------------------------------------------------------------
      // CURVE_LOAD: commit or discard
      // -----------------------------------------------------------------------
      ClCommit + 0: data_o = ct(CT_COMMIT, None, None, CV_P, MFl);
      ClCommit + 1: data_o = jt(CdError, ClFail);
      ClCommit + 2: data_o = fin(ST_OK);
      ClFail + 0:   data_o = ct(CT_ABORT, None, None, CV_P, 0);
      ClFail + 1:   data_o = fin(ST_CURVE_ERROR);

      // -----------------------------------------------------------------------
      // CURVE_LOAD: prime Weierstrass curve
      // -----------------------------------------------------------------------

      // 4a^3 + 27b^2 != 0, in Montgomery form
      ClWeier + 0:  data_o = gp(GP_MUL, CTX_P, RB, RB, RW2);
      ClWeier + 1:  data_o = gp(GP_MUL, CTX_P, RW6, RPy, RW2);
      ClWeier + 2:  data_o = gp(GP_MUL, CTX_P, RW9, RA, RA);
      ClWeier + 3:  data_o = gp(GP_MUL, CTX_P, RW8, RB, RB);
      ClWeier + 4:  data_o = gp(GP_MUL, CTX_P, RW9, RW9, RA);
      ClWeier + 5:  data_o = ap(AL_ADD, RW3, RW8, RW8, 0);
      ClWeier + 6:  data_o = ap(AL_ADD, RW3, RW3, RW8, 0);
      ClWeier + 7:  data_o = ap(AL_ADD, RW8, RW3, RW3, 0);
      ClWeier + 8:  data_o = ap(AL_ADD, RW8, RW8, RW3, 0);
      ClWeier + 9:  data_o = ap(AL_ADD, RW3, RW8, RW8, 0);
      ClWeier + 10: data_o = ap(AL_ADD, RW3, RW3, RW8, 0);
      ClWeier + 11: data_o = ap(AL_ADD, RW9, RW9, RW9, 0);
      ClWeier + 12: data_o = ap(AL_ADD, RW9, RW9, RW9, 0);
      ClWeier + 13: data_o = ap(AL_ADD, RW9, RW9, RW3, MFl);
      ClWeier + 14: data_o = jt(CdZero, ClFail);

      // G on y^2 = x^3 + ax + b
      ClWeier + 15: data_o = gp(GP_MUL, CTX_P, RW7, RTt, RTt);
      ClWeier + 16: data_o = gp(GP_MUL, CTX_P, RW6, RW6, RW6);
      ClWeier + 17: data_o = gp(GP_MUL, CTX_P, RW9, RA, RTt);
      ClWeier + 18: data_o = gp(GP_MUL, CTX_P, RW7, RW7, RTt);
      ClWeier + 19: data_o = ap(AL_ADD, RW9, RW9, RB, 0);
      ClWeier + 20: data_o = ap(AL_ADD, RW7, RW7, RW9, 0);
      ClWeier + 21: data_o = al(AL_CMP, CTX_P, None, RW7, RW6, 0, MFl);
      ClWeier + 22: data_o = jf(CdEqual, ClFail);

      // n*G = O on the XZ ladder from (O, G), public scalar
      ClWeier + 23:  data_o = ap(AL_ADD, RW10, RB, RB, 0);
      ClWeier + 24:  data_o = ap(AL_ADD, RW10, RW10, RW10, 0);
      ClWeier + 25:  data_o = sload(RN, 0);
      ClWeier + 26:  data_o = al(AL_MOV, CTX_P, RXe, RW4, None, 0, 0);
      ClWeier + 27:  data_o = al(AL_MOV, CTX_P, RZe, RZero, None, 0, 0);
      ClWeier + 28:  data_o = al(AL_MOV, CTX_P, RXo, RTt, None, 0, 0);
      ClWeier + 29:  data_o = al(AL_MOV, CTX_P, RZo, RW4, None, 0, 0);
      ClWeier + 30:  data_o = jt(CdAlways, PpLadder);
      ClAfterPp + 0: data_o = al(AL_MOV, CTX_P, RW0, RZe, None, 0, MSwA | MFl);
      ClAfterPp + 1: data_o = jf(CdZero, ClFail);
      ClAfterPp + 2: data_o = jt(CdAlways, ClCommit);

      default: hit_o = 1'b0;
    endcase
  end

endmodule
