// =============================================================================
// cover.h : events the bench reports to the cover points
// =============================================================================

#pragma once

namespace tb {

// Numbers match the tb_event_i cover points of lzp_tb_top.sv, in the same order.
namespace cover {

// opcode by field type of its entry
constexpr int CurveLoadBinary     = 0;
constexpr int CurveLoadPrime      = 1;
constexpr int CurveLoadMontgomery = 2;
constexpr int OpcodeByField       = 3;   // KEYGEN binary, KEYGEN prime, ... POINT_MUL prime
constexpr int X25519Montgomery    = 15;

// completion status, 0x00 to 0x0E, see status_event
constexpr int Status = 16;

// rings
constexpr int CplRingFull         = 31;
constexpr int CoalesceCount       = 32;
constexpr int CoalesceTimeout     = 33;
constexpr int AbortIdle           = 34;
constexpr int AbortQueued         = 35;
constexpr int AbortFetch          = 36;
constexpr int AbortLoad           = 37;
constexpr int AbortStore          = 38;
constexpr int AbortFlushWait      = 39;
constexpr int ResetIdle           = 40;
constexpr int ResetFetch          = 41;
constexpr int ResetLoad           = 42;
constexpr int ResetStore          = 43;
constexpr int ResetRecord         = 44;
constexpr int ResetDuringAbort    = 45;
constexpr int Quiesce             = 46;
constexpr int DoorbellDuringAbort = 47;
constexpr int DoorbellDuringReset = 48;

// operand transfers: 49 + 8 * store + 4 * misaligned + 2 * big-endian + long
constexpr int Dma = 49;

// secure port and slot races
constexpr int SkeyWaitScrub       = 65;
constexpr int ZeroizeDuringLoad   = 66;
constexpr int RingResetDuringLoad = 67;
constexpr int CommitDuringLoad    = 68;
constexpr int ZeroizeDuringJob    = 69;

// scalar and point edges
constexpr int ScalarZero          = 70;
constexpr int ScalarOne           = 71;
constexpr int ScalarOrderMinusOne = 72;
constexpr int ScalarNotBelowOrder = 73;
constexpr int KeyZero             = 74;
constexpr int KeyNotBelowOrder    = 75;
constexpr int PointOffCurve       = 76;
constexpr int PointAllZero        = 77;
constexpr int PointBinaryXZero    = 78;
constexpr int PointOutOfRange     = 79;
constexpr int PointOutsideGroup   = 80;

// long-integer statuses 0x0F and 0x10, and programs past their length check
constexpr int StatusLong          = 81;
constexpr int ModexpPub           = 83;
constexpr int Modexp              = 84;
constexpr int ModexpPrime         = 85;
constexpr int OpcodeReserved      = 86;   // 0x0B to 0x0E, refused with BAD_OPCODE

constexpr int Count = 87;

// cover event of a completion status, or -1 for a code the specification leaves unused
constexpr int status_event(int status) {
  if (status >= 0 && status <= 0x0E) return Status + status;
  if (status == 0x0F || status == 0x10) return StatusLong + status - 0x0F;
  return -1;
}

}  // namespace cover

}  // namespace tb
