// =============================================================================
// tests_header.cpp : software register header against the harness
// =============================================================================

#include "lzp_regs.h"

#include "helpers.h"
#include "tests.h"

namespace tb {

// The harness constants are read from the interface specification, so any
// difference from the header is reported here.
LZP_TEST(sw_header_matches, 903) {
  std::string mismatches;
  auto same = [&](const char* name, uint64_t header, uint64_t harness) {
    if (header != harness) mismatches += std::string(mismatches.empty() ? "" : ", ") + name + " " + hex(header) +
                                         " in the header, " + hex(harness) + " in the specification";
  };

  // registers
  same("ID", LZP_REG_ID, reg::Id);
  same("VERSION", LZP_REG_VERSION, reg::Version);
  same("CTRL", LZP_REG_CTRL, reg::Ctrl);
  same("STATUS", LZP_REG_STATUS, reg::Status);
  same("IRQ_CAUSE", LZP_REG_IRQ_CAUSE, reg::IrqCause);
  same("IRQ_ERR", LZP_REG_IRQ_ERR, reg::IrqErr);
  same("IRQ_ENABLE", LZP_REG_IRQ_ENABLE, reg::IrqEnable);
  same("IRQ_ERR_EN", LZP_REG_IRQ_ERR_EN, reg::IrqErrEn);
  same("CURVE_PERM", LZP_REG_CURVE_PERM, reg::CurvePerm);
  same("ENT_TIMEOUT", LZP_REG_ENT_TIMEOUT, reg::EntTimeout);
  same("ZEROIZE", LZP_REG_ZEROIZE, reg::Zeroize);
  same("CURVE_VALID", LZP_REG_CURVE_VALID, reg::CurveValid);
  same("SLOT_VALID_LO", LZP_REG_SLOT_VALID_LO, reg::SlotValidLo);
  same("SLOT_VALID_HI", LZP_REG_SLOT_VALID_HI, reg::SlotValidHi);
  same("SLOT_SCRUB_LO", LZP_REG_SLOT_SCRUB_LO, reg::SlotScrubLo);
  same("SLOT_SCRUB_HI", LZP_REG_SLOT_SCRUB_HI, reg::SlotScrubHi);
  same("SLOT_OWNER7", LZP_REG_SLOT_OWNER_N(7), reg::SlotOwner + 28);
  same("KEY_CMD", LZP_REG_KEY_CMD, reg::KeyCmd);
  same("KEY_DATA17", LZP_REG_KEY_DATA_N(17), reg::KeyData + 4 * 17);
  same("KEY_CMD(5, 33)", LZP_KEY_CMD(5, 33), (5u << 8) | 33u);
  same("ring 9 STATUS", LZP_RING_REG(9, LZP_RING_STATUS), reg::ring(9, reg::RStatus));
  const std::pair<uint32_t, uint32_t> ring_offsets[] = {
      {LZP_RING_DESC_LO, reg::DescLo},   {LZP_RING_DESC_HI, reg::DescHi}, {LZP_RING_CPL_LO, reg::CplLo},
      {LZP_RING_CPL_HI, reg::CplHi},     {LZP_RING_SIZE, reg::Size},      {LZP_RING_PROD, reg::Prod},
      {LZP_RING_CONS, reg::Cons},        {LZP_RING_CPL_PROD, reg::CplProd}, {LZP_RING_CPL_CONS, reg::CplCons},
      {LZP_RING_CTRL, reg::RCtrl},       {LZP_RING_COAL_CNT, reg::CoalCnt}, {LZP_RING_COAL_TMO, reg::CoalTmo},
      {LZP_RING_STATUS, reg::RStatus}};
  for (const auto& offset : ring_offsets) same("ring offset", offset.first, offset.second);

  // fields and reset values
  uint32_t value = 0;
  same("ID value", LZP_ID_VALUE, (bench.model.reset_value(reg::Id, value), value));
  same("VERSION value", LZP_VERSION_VALUE, (bench.model.reset_value(reg::Version, value), value));
  same("STATUS reset", LZP_STATUS_RESET, (bench.model.reset_value(reg::Status, value), value));
  same("CURVE_PERM reset", LZP_CURVE_PERM_RESET, (bench.model.reset_value(reg::CurvePerm, value), value));
  same("ENT_TIMEOUT reset", LZP_ENT_TIMEOUT_RESET, (bench.model.reset_value(reg::EntTimeout, value), value));
  same("SLOT_SCRUB reset", LZP_SLOT_SCRUB_RESET, (bench.model.reset_value(reg::SlotScrubLo, value), value));
  same("SIZE reset", LZP_RING_SIZE_RESET, (bench.model.reset_value(reg::ring(0, reg::Size), value), value));
  same("STATUS bits", LZP_STATUS_IDLE | LZP_STATUS_SCRUB_DONE << 4 | LZP_STATUS_QUIESCED << 8,
       reg::StatusIdle | reg::StatusScrubDone << 4 | reg::StatusQuiesced << 8);
  same("ring CTRL bits", LZP_RING_CTRL_ENABLE | LZP_RING_CTRL_ABORT << 4 | LZP_RING_CTRL_RESET << 8,
       reg::RingEnable | reg::RingAbort << 4 | reg::RingReset << 8);
  same("ring CTRL weight shift", LZP_RING_CTRL_WEIGHT_SHIFT, 4);
  same("ring STATUS bits", LZP_RING_STATUS_ENABLED | LZP_RING_STATUS_ABORTING << 4 | LZP_RING_STATUS_RESETTING << 8 |
                               LZP_RING_STATUS_HALTED << 12,
       0x1 | 0x2 << 4 | 0x4 << 8 | 0x8 << 12);
  same("ring STATUS cause shift", LZP_RING_STATUS_CAUSE_SHIFT, 8);
  same("ring STATUS unsignalled shift", LZP_RING_STATUS_UNSIG_SHIFT, 16);

  // memory formats
  lzp::Descriptor desc;
  desc.opcode = 0x11;
  desc.curve = 0x22;
  desc.flags = 0x33;
  desc.key_slot = 0x44;
  desc.in = {0x55, 0x66, 0x77, 0x88};
  desc.out = {0x99, 0xAA};
  desc.tag = 0xBB;
  auto bytes = desc.encode();
  same("descriptor size", LZP_DESC_BYTES, bytes.size());
  same("descriptor opcode", bytes[LZP_DESC_OPCODE], 0x11);
  same("descriptor curve", bytes[LZP_DESC_CURVE], 0x22);
  same("descriptor flags", bytes[LZP_DESC_FLAGS], 0x33);
  same("descriptor key slot", bytes[LZP_DESC_KEY_SLOT], 0x44);
  same("descriptor in0", bytes[LZP_DESC_IN0], 0x55);
  same("descriptor in1", bytes[LZP_DESC_IN1], 0x66);
  same("descriptor in2", bytes[LZP_DESC_IN2], 0x77);
  same("descriptor in3", bytes[LZP_DESC_IN3], 0x88);
  same("descriptor out0", bytes[LZP_DESC_OUT0], 0x99);
  same("descriptor out1", bytes[LZP_DESC_OUT1], 0xAA);
  same("descriptor tag", bytes[LZP_DESC_TAG], 0xBB);
  same("flags", LZP_FLAG_COFACTOR | LZP_FLAG_IN_BIG << 4 | LZP_FLAG_OUT_BIG << 8 | LZP_FLAG_KEY_IN_SLOT << 12,
       lzp::FlagCofactor | lzp::FlagInBig << 4 | lzp::FlagOutBig << 8 | lzp::FlagKeyInSlot << 12);
  const std::pair<uint32_t, uint32_t> opcodes[] = {
      {LZP_OP_CURVE_LOAD, lzp::OpCurveLoad}, {LZP_OP_KEYGEN, lzp::OpKeygen}, {LZP_OP_VALIDATE, lzp::OpValidate},
      {LZP_OP_ECDH, lzp::OpEcdh},            {LZP_OP_SIGN, lzp::OpSign},     {LZP_OP_VERIFY, lzp::OpVerify},
      {LZP_OP_POINT_MUL, lzp::OpPointMul},   {LZP_OP_X25519, lzp::OpX25519}, {LZP_OP_MODEXP_PUB, lzp::OpModexpPub},
      {LZP_OP_MODEXP, lzp::OpModexp}};
  for (const auto& opcode : opcodes) same("opcode", opcode.first, opcode.second);
  const uint32_t statuses[] = {LZP_ST_OK,          LZP_ST_VERIFY_FAIL,  LZP_ST_DESC_ERROR,    LZP_ST_BUS_ERROR,
                               LZP_ST_BAD_OPCODE,  LZP_ST_BAD_CURVE,    LZP_ST_KEY_ERROR,     LZP_ST_POINT_INVALID,
                               LZP_ST_POINT_INFINITY, LZP_ST_FAULT,     LZP_ST_CURVE_ERROR,   LZP_ST_ENTROPY_ERROR,
                               LZP_ST_ABORTED,     LZP_ST_KEY_ZEROIZED, LZP_ST_SCALAR_RANGE, LZP_ST_OPERAND_INVALID,
                               LZP_ST_LENGTH_ERROR};
  for (uint32_t code = 0; code < 17; ++code) same(lzp::status_name(code), statuses[code], code);

  uint8_t record[16] = {0x34, 0x12, 0x07, 0x80, 0x78, 0x56, 0x34, 0x12};
  auto decoded = lzp::CompletionRecord::decode(record);
  same("record index", LZP_CPL_INDEX, 0);
  same("record status", record[LZP_CPL_STATUS], decoded.status);
  same("record phase", record[LZP_CPL_PHASE] & LZP_CPL_PHASE_BIT, decoded.phase ? 0x80 : 0);
  same("record cycles", LZP_CPL_CYCLES, 4);
  same("record zero", LZP_CPL_ZERO, 8);
  same("record size", LZP_CPL_BYTES, 16);
  same("phase of index 16 in a 16-entry ring", LZP_CPL_PHASE_OF(4u, 16u), 0);
  same("phase of index 15 in a 16-entry ring", LZP_CPL_PHASE_OF(4u, 15u), 1);

  auto block = lzp::Curve::named("sect163k1").parameter_block();
  same("curve block size", LZP_CURVE_BLOCK_BYTES, block.size());
  same("curve k1", block[LZP_CURVE_K1], 7);
  same("curve k2", block[LZP_CURVE_K2], 6);
  same("curve k3", block[LZP_CURVE_K3], 3);
  same("curve m", block[LZP_CURVE_M] | block[LZP_CURVE_M + 1] << 8, 163);
  same("curve cofactor", block[LZP_CURVE_COFACTOR], 2);
  same("curve n", LZP_CURVE_N, 16 + 72 * 5);
  same("secure port statuses", LZP_SKEY_OK | LZP_SKEY_REFUSED << 4 | LZP_SKEY_ABORTED << 8,
       lzp::SkeyOk | lzp::SkeyRefused << 4 | lzp::SkeyAborted << 8);
  same("AXI IDs", LZP_AXI_ID_DESC | LZP_AXI_ID_LOAD << 4 | LZP_AXI_ID_STORE << 8 | LZP_AXI_ID_CPL << 12,
       0x0 | 0x1 << 4 | 0x2 << 8 | 0x3 << 12);
  same("key words", LZP_KEY_WORDS, lzp::KeyWords);
  same("key beats", LZP_KEY_BEATS, lzp::KeyBeats);

  if (!mismatches.empty()) fail(mismatches);
}

}  // namespace tb
