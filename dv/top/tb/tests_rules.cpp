// =============================================================================
// tests_rules.cpp : interface rules checked at the ports
// =============================================================================

#include <algorithm>
#include <cstring>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t RingEnabled   = 1u << 0;
constexpr uint32_t RingAborting  = 1u << 1;
constexpr uint32_t RingResetting = 1u << 2;
constexpr uint32_t RingHalted    = 1u << 3;

void wait_ring_idle(Bench& bench, int ring, uint32_t bits, const std::string& what) {
  bench.wait_until([&] { return (ring_status(bench, ring) & bits) == 0; }, 20000, what);
}

// Record writes that no job waits for, such as the one that halts a ring.
void claim_ring_writes(Bench& bench, int ring, size_t from) {
  for (size_t i = from; i < bench.memory.write_log.size(); ++i)
    if (in_cpl_ring(bench, ring, bench.memory.write_log[i])) bench.claimed_writes.insert(i);
}

size_t ring_writes(const Bench& bench, int ring, size_t from) {
  size_t count = 0;
  for (size_t i = from; i < bench.memory.write_log.size(); ++i)
    count += in_cpl_ring(bench, ring, bench.memory.write_log[i]);
  return count;
}

void wait_ring_write(Bench& bench, int ring, size_t from) {
  bench.wait_until([&] { return ring_writes(bench, ring, from) > 0; }, 5000,
                   "completion write of ring " + std::to_string(ring));
}

// a transfer of the given AxID logged at or after index from
template <typename Log>
bool logged(const Log& log, size_t from, int id) {
  for (size_t i = from; i < log.size(); ++i)
    if (log[i].id == id) return true;
  return false;
}

void wait_operand_load(Bench& bench, size_t from) {
  bench.wait_until([&] { return logged(bench.memory.read_log, from, 1); }, 5000, "operand load");
}

// The ring reset cleared the indices, so the model's copy starts over too.
void restart_model_ring(Bench& bench, int ring) {
  lzp::RingState& state = bench.model.rings[ring];
  state.prod = 0;
  state.cons = 0;
  state.cpl_prod = 0;
  state.cpl_cons = 0;
}

JobResult run_expecting(Bench& bench, int ring, const lzp::Descriptor& desc, int status, const std::string& rule) {
  bench.submit(ring, desc);
  int predicted = bench.pending.back().expected.status;
  if (predicted != status)
    fail("harness: model predicts " + std::string(lzp::status_name(predicted)) + " for " + rule + ", the rule gives " +
         lzp::status_name(status));
  return bench.wait_job(ring, 200000);
}

// The model reads memory as it is, so a job that a bus error or a stop ends
// early is given its status here. It has passed no input check, so it makes
// no draw and writes nothing.
void expect_stopped(Bench& bench, int status, uint64_t entropy_before) {
  lzp::Expected& expected = bench.pending.back().expected;
  expected.status = static_cast<uint8_t>(status);
  expected.writes.clear();
  expected.entropy_words = 0;
  bench.model.entropy_used = entropy_before;
}

void submit_stopped(Bench& bench, int ring, const lzp::Descriptor& desc, int status) {
  uint64_t before = bench.model.entropy_used;
  bench.submit(ring, desc);
  expect_stopped(bench, status, before);
}

// An operand that starts the given number of bytes below a 4 KiB boundary.
uint64_t place_across_page(Bench& bench, const std::vector<uint8_t>& bytes, int below) {
  uint64_t region = bench.alloc(8192);
  uint64_t address = ((region >> 12) + 1) * 4096 - static_cast<uint64_t>(below);
  bench.memory.write(address, bytes);
  return address;
}

void wait_in_order(Bench& bench, const std::vector<int>& order) {
  uint64_t previous = 0;
  for (size_t i = 0; i < order.size(); ++i) {
    auto result = bench.wait_job(order[i], 20000);
    if (result.completion_cycle <= previous)
      fail("grant " + std::to_string(i) + " was expected for ring " + std::to_string(order[i]) +
           ", but its record came before the previous grant's");
    previous = result.completion_cycle;
  }
}

void quiesce(Bench& bench) {
  bench.write(reg::Ctrl, 1);
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusQuiesced) != 0; }, 5000, "QUIESCED");
}

// A point multiplication on sect163k1 in entry 0, with its operands placed.
struct PointJob {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  lzp::Point point;
  Bn scalar;
  uint64_t in = 0;
  uint64_t scalar_address = 0;
  uint64_t out = 0;

  explicit PointJob(Bench& bench) {
    boot_with_curve(bench, curve);
    point = subgroup_point(bench, curve);
    scalar = random_scalar(bench, curve.n);
    in = place_point(bench, curve, point, false, 0);
    scalar_address = place_scalar(bench, curve, scalar, false, 0);
    out = bench.alloc(2 * curve.field_bytes);
  }

  void fail_point_load(Bench& bench, int response) const {
    bench.memory.errors.push_back(ErrorRange{in, in + 2 * curve.field_bytes, response, true, false});
  }

  // the job reads slot 5 and waits on its point load when ZEROIZE comes
  void zeroize_while_loading(Bench& bench) const {
    bench.memory.read_latency = 600;
    bench.key_window(0, 5, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
    size_t reads = bench.memory.read_log.size();
    submit_stopped(bench, 0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 5), lzp::StKeyZeroized);
    wait_operand_load(bench, reads);
    bench.model.zeroize(5);
    bench.write(reg::Zeroize, 5);
  }

  void run_clean(Bench& bench) const {
    bench.memory.errors.clear();
    bench.memory.read_latency = 10;
    auto result = bench.run(0, point_mul(0, in, scalar_address, out, 0));
    check_point_mul(bench, curve, result, scalar, point, out, false);
  }
};

}  // namespace

// =============================================================================
// Status precedence
// =============================================================================

namespace {

void abort_and_enable(Bench& bench, int ring) {
  bench.write(reg::ring(ring, reg::RCtrl), reg::RingAbort);
  bench.wait_job(ring, 20000);
  wait_ring_idle(bench, ring, RingEnabled | RingAborting, "abort of ring " + std::to_string(ring) + " to finish");
  bench.write(reg::ring(ring, reg::RCtrl), reg::RingEnable);
}

}  // namespace

// Opcode, then curve, then slot byte, and for CURVE_LOAD the entry byte
// before the permission. A load refused for permission loads nothing.
LZP_TEST(status_order_admission, 1401) {
  PointJob job(bench);
  bench.setup_ring(2);
  lzp::Descriptor desc = point_mul(16, job.in, job.scalar_address, job.out, lzp::FlagKeyInSlot, 99);
  desc.opcode = 0x00;
  run_expecting(bench, 0, desc, lzp::StBadOpcode, "opcode 0 on entry 16 with slot 99");
  desc.opcode = lzp::OpPointMul;
  run_expecting(bench, 0, desc, lzp::StBadCurve, "entry 16 with slot 99");
  desc.curve = 5;
  run_expecting(bench, 0, desc, lzp::StBadCurve, "an empty entry with slot 99");

  uint64_t block = place_bytes(bench, job.curve.parameter_block(), 0);
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 16;
  load.in[0] = block;
  run_expecting(bench, 2, load, lzp::StBadCurve, "CURVE_LOAD of entry 16 from a ring without CURVE_PERM");
  load.curve = 3;
  bench.memory.errors.push_back(ErrorRange{block, block + 448, lzp::RespSlvErr, true, false});
  size_t reads = bench.memory.read_log.size();
  run_expecting(bench, 2, load, lzp::StCurveError, "CURVE_LOAD without CURVE_PERM and a failing block");
  for (size_t i = reads; i < bench.memory.read_log.size(); ++i)
    if (bench.memory.read_log[i].id == 1) fail("a CURVE_LOAD refused for permission loaded an operand");
  job.run_clean(bench);
}

// A slot byte above 63 fails at check 3, before a failing operand load.
LZP_TEST(status_order_slot_byte, 1421) {
  PointJob job(bench);
  uint64_t digest = place_scalar(bench, job.curve, random_digest(bench, job.curve), false, 0);
  job.fail_point_load(bench, lzp::RespSlvErr);
  bench.memory.errors.push_back(ErrorRange{digest, digest + 8, lzp::RespDecErr, true, false});
  const struct {
    lzp::Descriptor desc;
    const char* rule;
  } cases[] = {{ecdh(0, job.in, job.out, 0, 64), "ECDH with slot 64 and a failing load"},
               {point_mul(0, job.in, 0, job.out, lzp::FlagKeyInSlot, 200), "POINT_MUL from slot 200 with a failing load"},
               {sign(0, 64, digest, job.out, 0), "SIGN with slot 64 and a failing load"}};

  // each case is judged on its own, so a failing one does not hide the next
  for (const auto& item : cases) {
    try {
      run_expecting(bench, 0, item.desc, lzp::StKeyError, item.rule);
    } catch (const TestFailure& failure) {
      defer(item.rule, failure.message);
      lzp::RingState& state = bench.model.rings[0];
      state.cpl_cons = state.cpl_prod;
      bench.write(reg::ring(0, reg::CplCons), state.cpl_cons);
    }
  }
  job.run_clean(bench);
}

// The operand loads come before the key read and the range checks.
LZP_TEST(status_order_loads_first, 1422) {
  PointJob job(bench);
  bench.key_window(2, 9, random_scalar(bench, job.curve.n), lzp::KeyMeta::ec(0));
  bench.key_window(0, 11, Bn(), lzp::KeyMeta::ec(0));
  uint64_t order = place_scalar(bench, job.curve, job.curve.n, false, 0);
  uint64_t digest = place_scalar(bench, job.curve, random_digest(bench, job.curve), false, 0);
  job.fail_point_load(bench, lzp::RespSlvErr);
  bench.memory.errors.push_back(ErrorRange{digest, digest + 8, lzp::RespDecErr, true, false});
  const lzp::Descriptor loads_first[] = {
      ecdh(0, job.in, job.out, 0, 7),                                 // empty slot
      ecdh(0, job.in, job.out, 0, 9),                                 // another ring's slot
      point_mul(0, job.in, 0, job.out, lzp::FlagKeyInSlot, 9),        // another ring's slot
      point_mul(0, job.in, order, job.out, 0),                        // scalar n
      sign(0, 11, digest, job.out, 0),                                // slot key 0
  };
  for (const auto& desc : loads_first) {
    submit_stopped(bench, 0, desc, lzp::StBusError);
    bench.wait_job(0, 50000);
  }
  job.run_clean(bench);
}

// An abort before a failing load responds gives ABORTED.
LZP_TEST(status_stop_abort_bus_error, 1402) {
  PointJob job(bench);
  bench.memory.read_latency = 600;
  job.fail_point_load(bench, lzp::RespSlvErr);
  size_t reads = bench.memory.read_log.size();
  submit_stopped(bench, 0, point_mul(0, job.in, job.scalar_address, job.out, 0), lzp::StAborted);
  wait_operand_load(bench, reads);
  abort_and_enable(bench, 0);
  job.run_clean(bench);
}

// ZEROIZE and then ABORT while the job's load is outstanding give KEY_ZEROIZED.
LZP_TEST(status_stop_zeroize_abort, 1423) {
  PointJob job(bench);
  job.zeroize_while_loading(bench);
  abort_and_enable(bench, 0);
  bench.wait_slot_scrubbed(5);
  job.run_clean(bench);
}

// ZEROIZE before a failing load responds gives KEY_ZEROIZED.
LZP_TEST(status_stop_zeroize_bus_error, 1424) {
  PointJob job(bench);
  job.fail_point_load(bench, lzp::RespDecErr);
  job.zeroize_while_loading(bench);
  bench.wait_job(0, 20000);
  bench.wait_slot_scrubbed(5);
  job.run_clean(bench);
}

// =============================================================================
// Descriptor fields
// =============================================================================

// Flags, slot bytes, reserved bytes and addresses that the opcode does not
// use change nothing, and the unused addresses are never read or written.
LZP_TEST(desc_ignored_fields, 1403) {
  PointJob job(bench);
  const lzp::Curve& curve = job.curve;
  int F = curve.field_bytes;
  uint64_t in = job.in;
  uint64_t unused = bench.alloc(256);
  size_t reads = bench.memory.read_log.size();
  auto fill_unused = [&](lzp::Descriptor& desc, int first_input) {
    for (int i = first_input; i < 4; ++i) desc.in[i] = unused + 48 * i;
    desc.out[1] = unused + 200;
    desc.reserved = {0xDE, 0xAD, 0xBE, 0xEF};
    desc.tag = ~0ull;
  };

  // POINT_MUL: COFACTOR, the upper flags and the slot byte are ignored
  lzp::Descriptor multiply = point_mul(0, in, job.scalar_address, job.out, lzp::FlagCofactor | 0xF0, 0xFF);
  fill_unused(multiply, 2);
  auto result = run_expecting(bench, 0, multiply, lzp::StOk, "POINT_MUL with ignored fields");
  check_point_mul(bench, curve, result, job.scalar, job.point, job.out, false);

  // VALIDATE: KEY_IN_SLOT, COFACTOR and the slot byte are ignored
  lzp::Descriptor validate;
  validate.opcode = lzp::OpValidate;
  validate.flags = lzp::FlagKeyInSlot | lzp::FlagCofactor | 0xF0;
  validate.key_slot = 0xFF;
  validate.in[0] = in;
  fill_unused(validate, 1);
  validate.out[0] = unused + 160;
  run_expecting(bench, 0, validate, lzp::StOk, "VALIDATE with ignored fields");

  // KEYGEN and ECDH: KEY_IN_SLOT and COFACTOR of KEYGEN, KEY_IN_SLOT of ECDH
  uint64_t public_key = bench.alloc(2 * F);
  lzp::Descriptor make = keygen(0, 12, public_key, lzp::FlagKeyInSlot | lzp::FlagCofactor | 0xF0);
  fill_unused(make, 0);
  auto made = run_expecting(bench, 0, make, lzp::StOk, "KEYGEN with ignored fields");
  uint64_t secret = bench.alloc(F);
  lzp::Descriptor exchange = ecdh(0, in, secret, lzp::FlagKeyInSlot | 0xF0, 12);
  fill_unused(exchange, 1);
  result = run_expecting(bench, 0, exchange, lzp::StOk, "ECDH with ignored fields");
  check_ecdh(bench, curve, result, made.expected.key, job.point, false, secret, false);

  for (size_t i = reads; i < bench.memory.read_log.size(); ++i) {
    const ReadRecord& read = bench.memory.read_log[i];
    if (read.begin < unused + 256 && unused < read.end) fail("a job read an address its opcode does not use, " + hex(read.begin));
  }
}

// =============================================================================
// Register access
// =============================================================================

LZP_TEST(reg_access_rules, 1404) {
  boot(bench);
  bench.setup_ring(2);
  bench.setup_ring(4);
  bench.setup_ring(7, 4, 0, false);
  bench.run(2, cheap_job(0));
  bench.run(4, cheap_job(1));
  bench.step(4);
  const uint32_t both = (1u << 2) | (1u << 4);
  bench.expect_read(reg::IrqCause, both, "IRQ_CAUSE after a completion on rings 2 and 4");

  // W1C: zeros and unnamed bits change nothing, a one clears only its bit
  bench.write(reg::IrqCause, 0xFFFF0000);
  bench.expect_read(reg::IrqCause, both, "IRQ_CAUSE after writing its unnamed bits");
  bench.write(reg::IrqCause, 0);
  bench.expect_read(reg::IrqCause, both, "IRQ_CAUSE after writing zero");
  bench.write(reg::IrqCause, (1u << 2) | (1u << 7));
  bench.expect_read(reg::IrqCause, 1u << 4, "IRQ_CAUSE after clearing bits 2 and 7");

  // irq_o follows IRQ_ENABLE
  if (bench.dut->irq_o) fail("irq_o high with IRQ_ENABLE clear");
  bench.write(reg::IrqEnable, 1u << 4);
  bench.step();
  if (!bench.dut->irq_o) fail("irq_o low after IRQ_ENABLE was set for a pending cause");
  bench.write(reg::IrqEnable, 1u << 2);
  bench.step();
  if (bench.dut->irq_o) fail("irq_o high after the pending cause's enable was cleared");
  bench.write(reg::IrqCause, 1u << 4);

  // unnamed bits read zero and ignore writes
  const struct {
    uint32_t address;
    uint32_t written;
    uint32_t read;
    uint32_t restored;
  } fields[] = {{reg::Ctrl, 0xFFFFFFFE, 0, 0},
                {reg::ring(4, reg::RCtrl), 0xFFFFFF08u | reg::RingEnable | (5u << 4), reg::RingEnable | (5u << 4),
                 reg::RingEnable},
                {reg::ring(7, reg::Size), 0xFFFFFFF5, 5, 4},
                {reg::ring(7, reg::Prod), 0xABCD0003, 3, 0},
                {reg::ring(7, reg::CplCons), 0x12340000, 0, 0},
                {reg::ring(4, reg::CoalCnt), 0xFFFFFF00, 0, 0}};
  for (const auto& field : fields) {
    bench.write(field.address, field.written);
    bench.expect_read(field.address, field.read, "register written with unnamed bits set");
    bench.write(field.address, field.restored);
  }

  // write-only registers read zero after a write
  bench.key_window(3, 40, Bn(0x0123456789ABCDEFull), lzp::KeyMeta::ec(0));
  bench.expect_read(reg::KeyCmd, 0, "KEY_CMD after a commit");
  bench.model.zeroize(40);
  bench.write(reg::Zeroize, 40);
  bench.expect_read(reg::Zeroize, 0, "ZEROIZE after a write");
  bench.wait_slot_scrubbed(40);
  bench.check_slot_registers("slot 40 zeroized");
}

// =============================================================================
// Ring control
// =============================================================================

// The CTRL, base and index writes that an abort or a ring reset ignores, and
// the settings a ring reset keeps.
LZP_TEST(ring_ctrl_abort_reset_rules, 1405) {
  bench.auto_consume = false;
  boot(bench);
  bench.setup_ring(3, 1);
  lzp::RingState& state = bench.model.rings[3];
  bench.run(3, cheap_job(0));
  bench.run(3, cheap_job(1));
  bench.write(reg::ring(3, reg::RCtrl), 0);
  bench.submit(3, cheap_job(2));
  bench.pending.back().expected.status = lzp::StAborted;

  // the ENABLE bit of a write that sets ABORT is ignored, WEIGHT is written
  bench.write(reg::ring(3, reg::RCtrl), reg::RingAbort | reg::RingEnable | (2u << 4));
  bench.expect_read(reg::ring(3, reg::RCtrl), reg::RingAbort | (2u << 4), "CTRL of a write with ABORT and ENABLE",
                    0xF7);
  bench.expect_read(reg::ring(3, reg::RStatus), RingAborting, "STATUS of a disabled ring aborting", 0xF);

  // while aborting: ENABLE is ignored, WEIGHT is written, bases and SIZE are kept
  bench.write(reg::ring(3, reg::RCtrl), reg::RingEnable | (6u << 4));
  bench.expect_read(reg::ring(3, reg::RCtrl), reg::RingAbort | (6u << 4), "CTRL written while aborting", 0xF7);
  const struct {
    uint32_t offset;
    uint32_t value;
    uint32_t kept;
  } settings[] = {{reg::DescLo, 0x00ABC000, static_cast<uint32_t>(state.desc_base)},
                  {reg::DescHi, 0x77, static_cast<uint32_t>(state.desc_base >> 32)},
                  {reg::CplLo, 0x00DEF000, static_cast<uint32_t>(state.cpl_base)},
                  {reg::CplHi, 0x66, static_cast<uint32_t>(state.cpl_base >> 32)},
                  {reg::Size, 3, 1}};
  for (const auto& setting : settings) bench.write(reg::ring(3, setting.offset), setting.value);
  for (const auto& setting : settings)
    bench.expect_read(reg::ring(3, setting.offset), setting.kept, "base or SIZE written while aborting");
  bench.step(500);
  if (!(ring_status(bench, 3) & RingAborting)) fail("abort ended with no free completion entry");

  // a consumed record lets the flush end
  state.cpl_cons = 2;
  bench.write(reg::ring(3, reg::CplCons), 2);
  bench.wait_job(3, 5000);
  wait_ring_idle(bench, 3, RingEnabled | RingAborting, "abort of ring 3 to finish");
  bench.expect_read(reg::ring(3, reg::Cons), 3, "CONS after the flush", 0xFFFF);

  // a ring reset held by a late completion response
  bench.write(reg::ring(3, reg::CoalCnt), 5);
  bench.write(reg::ring(3, reg::CoalTmo), 1234);
  state.cpl_cons = 3;
  bench.write(reg::ring(3, reg::CplCons), 3);
  bench.write(reg::ring(3, reg::RCtrl), reg::RingEnable | (6u << 4));
  bench.memory.write_latency = 400;
  size_t writes = bench.memory.write_log.size();
  bench.submit(3, cheap_job(3));
  bench.pending.clear();
  wait_ring_write(bench, 3, writes);
  bench.write(reg::ring(3, reg::RCtrl), reg::RingReset | reg::RingAbort | (9u << 4));
  bench.expect_read(reg::ring(3, reg::RCtrl), reg::RingReset | reg::RingEnable | (9u << 4),
                    "CTRL of a write with RESET and ABORT set and ENABLE clear", 0xF7);

  // while resetting: ENABLE, ABORT, bases, SIZE, PROD and CPL_CONS are ignored
  bench.write(reg::ring(3, reg::RCtrl), 11u << 4);
  bench.write(reg::ring(3, reg::RCtrl), reg::RingAbort | reg::RingEnable | (11u << 4));
  for (const auto& setting : settings) bench.write(reg::ring(3, setting.offset), setting.value);
  bench.write(reg::ring(3, reg::Prod), 9);
  bench.write(reg::ring(3, reg::CplCons), 9);
  bench.expect_read(reg::ring(3, reg::RStatus), RingEnabled | RingResetting, "STATUS while resetting", 0xF);
  bench.expect_read(reg::ring(3, reg::RCtrl), reg::RingReset | reg::RingEnable | (11u << 4),
                    "CTRL written while resetting", 0xF7);
  bench.expect_read(reg::ring(3, reg::Prod), 4, "PROD written while resetting", 0xFFFF);
  bench.expect_read(reg::ring(3, reg::CplCons), 3, "CPL_CONS written while resetting", 0xFFFF);
  for (const auto& setting : settings)
    bench.expect_read(reg::ring(3, setting.offset), setting.kept, "base or SIZE written while resetting");

  // the reset keeps the bases, SIZE, WEIGHT and coalescing settings
  wait_ring_reset(bench, 3);
  claim_ring_writes(bench, 3, writes);
  bench.memory.write_latency = 10;
  for (const auto& setting : settings)
    bench.expect_read(reg::ring(3, setting.offset), setting.kept, "base or SIZE after the ring reset");
  bench.expect_read(reg::ring(3, reg::RCtrl), 11u << 4, "CTRL after the ring reset");
  bench.expect_read(reg::ring(3, reg::CoalCnt), 5, "COAL_CNT after the ring reset");
  bench.expect_read(reg::ring(3, reg::CoalTmo), 1234, "COAL_TMO after the ring reset");
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons, reg::RStatus})
    bench.expect_read(reg::ring(3, offset), 0, "index or STATUS after the ring reset");

  // the ring starts over at index 0
  restart_model_ring(bench, 3);
  bench.write(reg::ring(3, reg::RCtrl), reg::RingEnable);
  bench.run(3, cheap_job(4));
}

// CTRL and IRQ_ERR of a halted ring, and its running and held jobs.
LZP_TEST(ring_halt_rules, 1406) {
  PointJob job(bench);
  uint64_t out = job.out;
  bench.setup_ring(6);
  bench.write(reg::IrqErrEn, 1u << 6);
  const lzp::RingState& state = bench.model.rings[6];

  // the first record fails while a point multiplication and a cheap job follow
  size_t writes = bench.memory.write_log.size();
  bench.memory.errors.push_back(ErrorRange{state.cpl_base, state.cpl_base + 16, lzp::RespSlvErr, false, true});
  bench.submit(6, cheap_job(0));
  bench.submit(6, point_mul(0, job.in, job.scalar_address, out, 0));
  bench.submit(6, cheap_job(2));
  bench.pending.clear();
  bench.wait_until([&] { return (ring_status(bench, 6) & RingHalted) != 0; }, 5000, "ring 6 HALTED");
  bench.memory.errors.clear();
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusIdle) != 0; }, 20000, "IDLE after the halt");
  bench.step(200);
  if (ring_writes(bench, 6, writes) != 1) fail("a halted ring wrote a record for its running or held job");
  for (size_t i = writes; i < bench.memory.write_log.size(); ++i) {
    const WriteRecord& write = bench.memory.write_log[i];
    if (write.begin < out + 2 * job.curve.field_bytes && out < write.end) fail("the job stopped by the halt stored its result");
  }
  claim_ring_writes(bench, 6, writes);
  bench.model.entropy_used = bench.entropy.consumed;

  // an abort is ignored, ENABLE can be cleared but not set, WEIGHT is written
  bench.write(reg::ring(6, reg::RCtrl), reg::RingAbort);
  bench.expect_read(reg::ring(6, reg::RStatus), RingEnabled | RingHalted, "STATUS after an abort of a halted ring", 0xF);
  bench.write(reg::ring(6, reg::RCtrl), 3u << 4);
  bench.expect_read(reg::ring(6, reg::RCtrl), 3u << 4, "CTRL after clearing ENABLE of a halted ring");
  bench.write(reg::ring(6, reg::RCtrl), reg::RingEnable | (4u << 4));
  bench.expect_read(reg::ring(6, reg::RCtrl), 4u << 4, "CTRL after setting ENABLE of a halted ring");
  bench.expect_read(reg::ring(6, reg::RStatus), RingHalted | (lzp::RespSlvErr << 8), "STATUS of the halted ring",
                    0xFF0F);

  // IRQ_ERR_EN gates irq_o, and IRQ_ERR is cleared by a one while the ring
  // stays halted
  if (!bench.dut->irq_o) fail("irq_o low with an enabled ring error");
  bench.write(reg::IrqErrEn, 0);
  bench.step();
  if (bench.dut->irq_o) fail("irq_o high with the ring error's enable clear");
  bench.write(reg::IrqErrEn, 1u << 6);
  bench.step();
  if (!bench.dut->irq_o) fail("irq_o low after the ring error's enable was set again");
  bench.write(reg::IrqErr, 0);
  bench.expect_read(reg::IrqErr, 1u << 6, "IRQ_ERR after writing zero");
  bench.write(reg::IrqErr, 1u << 6);
  bench.expect_read(reg::IrqErr, 0, "IRQ_ERR after writing one");
  bench.step();
  if (bench.dut->irq_o) fail("irq_o high after IRQ_ERR was cleared");
  bench.expect_read(reg::ring(6, reg::RStatus), RingHalted, "STATUS after IRQ_ERR was cleared", RingHalted);

  // other rings go on, and a ring reset recovers the ring with its WEIGHT
  bench.run(0, cheap_job(3));
  bench.write(reg::ring(6, reg::RCtrl), reg::RingReset | (4u << 4));
  wait_ring_reset(bench, 6);
  bench.expect_read(reg::ring(6, reg::RCtrl), 4u << 4, "CTRL after the ring reset");
  bench.expect_read(reg::ring(6, reg::RStatus), 0, "STATUS after the ring reset");
  restart_model_ring(bench, 6);
  bench.write(reg::ring(6, reg::RCtrl), reg::RingEnable);
  bench.run(6, cheap_job(4));
}

// A flush record that gets DECERR halts the ring and ends its abort.
LZP_TEST(ring_halt_during_abort, 1430) {
  boot(bench);
  bench.setup_ring(6, 4, 0, false);
  const lzp::RingState& state = bench.model.rings[6];
  for (int job = 0; job < 3; ++job) bench.submit(6, cheap_job(job));
  bench.pending.clear();
  size_t writes = bench.memory.write_log.size();
  bench.memory.errors.push_back(ErrorRange{state.cpl_base, state.cpl_base + 16, lzp::RespDecErr, false, true});
  bench.write(reg::ring(6, reg::RCtrl), reg::RingAbort);
  bench.wait_until([&] { return (ring_status(bench, 6) & RingHalted) != 0; }, 5000, "ring 6 HALTED");
  bench.memory.errors.clear();
  bench.expect_read(reg::ring(6, reg::RStatus), RingHalted | (lzp::RespDecErr << 8), "STATUS after the flush record failed",
                    0xFF0F);
  bench.expect_read(reg::IrqErr, 1u << 6, "IRQ_ERR after the flush record failed");
  bench.step(1000);
  size_t records = ring_writes(bench, 6, writes);
  if (records != 1)
    defer("flush went on after its record write halted the ring",
          std::to_string(records) + " records written, the failing one expected alone");
  bench.expect_read_deferred(reg::ring(6, reg::CplProd), 0, "CPL_PROD moved after the failed flush record", 0xFFFF);
  claim_ring_writes(bench, 6, writes);

  // a ring reset recovers the ring
  bench.write(reg::ring(6, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 6);
  bench.expect_read(reg::IrqErr, 0, "IRQ_ERR after the ring reset");
  restart_model_ring(bench, 6);
  bench.write(reg::ring(6, reg::RCtrl), reg::RingEnable);
  bench.run(6, cheap_job(3));
}

// =============================================================================
// Interrupts
// =============================================================================

LZP_TEST(ring_reset_clears_interrupts, 1407) {
  boot(bench);
  bench.setup_ring(4);
  bench.setup_ring(5);
  bench.write(reg::IrqEnable, (1u << 4) | (1u << 5));
  bench.run(5, cheap_job(0));
  bench.run(4, cheap_job(1));

  // ring 4 with a cause set, one unsignalled completion and its timer running
  bench.write(reg::ring(4, reg::CoalCnt), 3);
  bench.write(reg::ring(4, reg::CoalTmo), 600);
  bench.run(4, cheap_job(2));
  bench.expect_read(reg::ring(4, reg::RStatus), 1u << 16, "unsignalled completions of ring 4", 0xFFFF0000);
  bench.expect_read(reg::IrqCause, (1u << 4) | (1u << 5), "IRQ_CAUSE before the ring reset");

  bench.write(reg::ring(4, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 4);
  bench.expect_read(reg::IrqCause, 1u << 5, "IRQ_CAUSE after the ring reset");
  bench.expect_read(reg::ring(4, reg::RStatus), 0, "ring 4 STATUS after the ring reset");
  bench.step(900);
  bench.expect_read(reg::IrqCause, 1u << 5, "IRQ_CAUSE after the old timer would have fired");
  if (!bench.dut->irq_o) fail("irq_o low with ring 5's cause pending");
  bench.expect_read(reg::ring(4, reg::CoalCnt), 3, "COAL_CNT after the ring reset");
  bench.expect_read(reg::ring(4, reg::CoalTmo), 600, "COAL_TMO after the ring reset");

  // the ring counts afresh
  restart_model_ring(bench, 4);
  bench.write(reg::ring(4, reg::RCtrl), reg::RingEnable);
  bench.run(4, cheap_job(3));
  bench.expect_read(reg::ring(4, reg::RStatus), 1u << 16, "unsignalled completions after the reset", 0xFFFF0000);
  bench.write(reg::IrqCause, 1u << 5);
  bench.step();
  if (bench.dut->irq_o) fail("irq_o high with no cause pending");
}

LZP_TEST(ring_coalescing_timeout_change, 1408) {
  boot(bench);
  bench.setup_ring(2);
  bench.write(reg::IrqEnable, 1u << 2);
  bench.write(reg::ring(2, reg::CoalCnt), 8);

  // COAL_TMO = 0 never fires, but the timer runs
  auto result = bench.run(2, cheap_job(0));
  uint64_t handshake = result.completion_cycle;
  bench.wait_until([&] { return bench.cycle() >= handshake + 700; }, 2000, "delay");
  bench.expect_read(reg::IrqCause, 0, "IRQ_CAUSE with COAL_TMO 0");
  bench.expect_read(reg::ring(2, reg::RStatus), 1u << 16, "unsignalled completions", 0xFFFF0000);

  // a limit above the timer fires at its count from the handshake
  bench.write(reg::ring(2, reg::CoalTmo), 1000);
  bench.wait_until([&] { return bench.cycle() >= handshake + 990; }, 2000, "delay");
  bench.expect_read(reg::IrqCause, 0, "IRQ_CAUSE before the 1000th edge");
  bench.wait_until([&] { return bench.cycle() >= handshake + 1010; }, 2000, "delay");
  bench.expect_read(reg::IrqCause, 1u << 2, "IRQ_CAUSE after the 1000th edge");
  bench.expect_read(reg::ring(2, reg::RStatus), 0, "unsignalled completions after the timeout", 0xFFFF0000);
  bench.write(reg::IrqCause, 1u << 2);

  // a limit below the running timer fires at the next edge
  bench.write(reg::ring(2, reg::CoalTmo), 0);
  result = bench.run(2, cheap_job(1));
  handshake = result.completion_cycle;
  bench.wait_until([&] { return bench.cycle() >= handshake + 500; }, 2000, "delay");
  bench.expect_read(reg::IrqCause, 0, "IRQ_CAUSE with COAL_TMO 0");
  bench.write(reg::ring(2, reg::CoalTmo), 200);
  bench.expect_read(reg::IrqCause, 1u << 2, "IRQ_CAUSE after COAL_TMO was set below the running timer");
  bench.expect_read(reg::ring(2, reg::RStatus), 0, "unsignalled completions after the late limit", 0xFFFF0000);
}

// A W1C write of IRQ_CAUSE placed one edge before, at and one edge after the
// timeout sets the cause. Both delays to irq_o are measured first, because a
// register write and the timer each reach irq_o one cycle after they act.
LZP_TEST(irq_cause_set_clear_same_edge, 1409) {
  bench.axil.max_delay = 0;
  boot(bench);
  bench.setup_ring(2);
  bench.write(reg::ring(2, reg::CoalCnt), 8);
  bench.write(reg::ring(2, reg::CoalTmo), 300);
  auto write_now = [&](uint32_t address, uint32_t data) {
    AxilAccess access;
    access.write = true;
    access.address = address;
    access.data = data;
    bench.axil.start(access);
  };

  // delay from offering a write to irq_o
  auto result = bench.run(2, cheap_job(0));
  bench.wait_until([&] { return bench.cycle() >= result.completion_cycle + 320; }, 1000, "delay");
  uint64_t offered = bench.cycle();
  write_now(reg::IrqEnable, 1u << 2);
  bench.wait_until([&] { return bench.dut->irq_o != 0; }, 100, "irq_o after IRQ_ENABLE was set");
  uint64_t write_delay = bench.cycle() - offered;
  bench.wait_until([&] { return !bench.axil.busy(); }, 100, "IRQ_ENABLE write");
  bench.write(reg::IrqCause, 1u << 2);

  // delay from the record's B handshake to irq_o
  result = bench.run(2, cheap_job(1));
  bench.wait_until([&] { return bench.dut->irq_o != 0; }, 1000, "irq_o after the timeout");
  uint64_t timer_delay = bench.cycle() - result.completion_cycle;
  bench.write(reg::IrqCause, 1u << 2);

  for (int offset : {-1, 0, 1}) {
    result = bench.run(2, cheap_job(2 + offset));
    uint64_t target = result.completion_cycle + timer_delay - write_delay + offset;
    if (bench.cycle() > target) fail("harness: no time left to place the clear");
    bench.step(target - bench.cycle());
    write_now(reg::IrqCause, 1u << 2);
    bench.wait_until([&] { return !bench.axil.busy(); }, 100, "IRQ_CAUSE write");
    bench.step(4);
    bool set = (bench.read(reg::IrqCause) >> 2) & 1;
    if (set != (offset <= 0))
      fail("W1C of IRQ_CAUSE " + std::to_string(offset) + " edges from the timeout left the cause " +
           (set ? "set" : "clear"));
    if (set != (bench.dut->irq_o != 0)) fail("irq_o does not follow IRQ_CAUSE");
    if (set) bench.write(reg::IrqCause, 1u << 2);
  }
}

// =============================================================================
// Arbitration and quiesce
// =============================================================================

LZP_TEST(ring_wrr_first_grant_weight15, 1410) {
  boot(bench);

  // after rst_ni the first grant goes to ring 15
  quiesce(bench);
  for (int ring : {2, 9, 15}) bench.setup_ring(ring);
  for (int ring : {9, 2, 15})
    for (int job = 0; job < 2; ++job) bench.submit(ring, cheap_job(0x100 * ring + job));
  bench.write(reg::Ctrl, 0);
  wait_in_order(bench, {15, 2, 9, 15, 2, 9});

  // weight 15 gives sixteen grants in a row
  quiesce(bench);
  bench.setup_ring(4, 5, 15);
  bench.setup_ring(6, 5, 0);
  for (int job = 0; job < 18; ++job) bench.submit(4, cheap_job(0x400 + job));
  for (int job = 0; job < 2; ++job) bench.submit(6, cheap_job(0x600 + job));
  bench.write(reg::Ctrl, 0);
  std::vector<int> order(16, 4);
  for (int ring : {6, 4, 4, 6}) order.push_back(ring);
  wait_in_order(bench, order);
}

// The streak count of the last granted ring is kept while that ring has
// nothing to fetch, so it resumes its streak when it is eligible again.
LZP_TEST(ring_wrr_streak_kept, 1433) {
  boot(bench);
  quiesce(bench);
  bench.setup_ring(3, 4, 2);
  bench.setup_ring(5);
  bench.submit(3, cheap_job(0x300));
  bench.write(reg::Ctrl, 0);
  bench.wait_job(3, 20000);

  quiesce(bench);
  for (int job = 1; job < 4; ++job) bench.submit(3, cheap_job(0x300 + job));
  for (int job = 0; job < 2; ++job) bench.submit(5, cheap_job(0x500 + job));
  bench.write(reg::Ctrl, 0);
  wait_in_order(bench, {3, 3, 5, 3, 5});
}

LZP_TEST(ring_quiesce_rules, 1411) {
  PointJob job(bench);
  bench.setup_ring(3, 4, 0, false);

  // QUIESCED waits for an outstanding record write
  bench.memory.write_latency = 500;
  size_t writes = bench.memory.write_log.size();
  bench.submit(0, cheap_job(0));
  wait_ring_write(bench, 0, writes);
  bench.write(reg::Ctrl, 1);
  uint32_t status = bench.read(reg::Status);
  if (status & (reg::StatusIdle | reg::StatusQuiesced))
    fail("STATUS " + hex(status) + " with a record write outstanding, IDLE and QUIESCED expected clear");
  bench.wait_job(0, 2000);
  bench.memory.write_latency = 10;
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusQuiesced) != 0; }, 200, "QUIESCED");

  // an abort under QUIESCE holds its flush until QUIESCE clears
  writes = bench.memory.write_log.size();
  for (int job = 0; job < 2; ++job) {
    bench.submit(3, cheap_job(0x300 + job));
    bench.pending.back().expected.status = lzp::StAborted;
  }
  bench.write(reg::ring(3, reg::RCtrl), reg::RingAbort);
  bench.step(1500);
  if (ring_writes(bench, 3, writes)) fail("flush record written under QUIESCE");
  bench.expect_read(reg::ring(3, reg::RStatus), RingAborting, "ring 3 STATUS while the flush waits", 0xF);
  bench.write(reg::Ctrl, 0);
  bench.wait_job(3, 5000);
  bench.wait_job(3, 5000);
  wait_ring_idle(bench, 3, RingAborting, "abort of ring 3 to finish");
  bench.expect_read(reg::ring(3, reg::Cons), 2, "CONS after the flush", 0xFFFF);

  // a ring reset runs to its end under QUIESCE
  quiesce(bench);
  bench.write(reg::ring(3, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 3);
  bench.expect_read(reg::ring(3, reg::Cons), 0, "CONS after a ring reset under QUIESCE", 0xFFFF);
  restart_model_ring(bench, 3);
  bench.write(reg::Ctrl, 0);

  // a held job still starts under QUIESCE
  writes = bench.memory.write_log.size();
  bench.submit(0, point_mul(0, job.in, job.scalar_address, job.out, 0));
  uint64_t held = bench.model.rings[0].desc_addr(bench.model.rings[0].prod);
  bench.submit(0, cheap_job(1));
  bench.wait_until(
      [&] {
        for (const auto& read : bench.memory.read_log)
          if (read.id == 0 && read.begin == held) return true;
        return false;
      },
      20000, "fetch of the second descriptor");
  bench.step(30);
  bench.write(reg::Ctrl, 1);
  if (ring_writes(bench, 0, writes)) fail("the first job ended before QUIESCE was set, case not exercised");
  bench.wait_job(0, 20000);
  bench.wait_job(0, 20000);
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusQuiesced) != 0; }, 200, "QUIESCED");
  bench.write(reg::Ctrl, 0);
}

// =============================================================================
// Curve table
// =============================================================================

// A permitted load that ends with BUS_ERROR, ABORTED or a ring reset leaves
// its entry invalid.
LZP_TEST(curve_load_entry_rules, 1412) {
  PointJob job(bench);
  const lzp::Curve& curve = job.curve;
  bench.load_curve(0, 1, curve);
  bench.setup_ring(1);
  bench.write(reg::CurvePerm, 0x3);
  bench.model.curve_perm = 0x3;
  uint64_t block = place_bytes(bench, curve.parameter_block(), 0);
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 1;
  load.in[0] = block;
  auto check_invalid = [&](int entry, const std::string& what) {
    bench.model.curves[entry].valid = false;
    bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID after " + what, 0xFFFF);
    run_expecting(bench, 0, point_mul(entry, job.in, job.scalar_address, job.out, 0), lzp::StBadCurve,
                  "a job on the entry after " + what);
  };

  // BUS_ERROR partway through the block
  bench.memory.errors.push_back(ErrorRange{block + 200, block + 216, lzp::RespSlvErr, true, false});
  submit_stopped(bench, 0, load, lzp::StBusError);
  bench.wait_job(0, 100000);
  bench.memory.errors.clear();
  check_invalid(1, "a load with a bus error");

  // ABORTED while the load runs
  bench.load_curve(0, 1, curve);
  size_t reads = bench.memory.read_log.size();
  submit_stopped(bench, 0, load, lzp::StAborted);
  wait_operand_load(bench, reads);
  bench.step(1000);
  bench.write(reg::ring(0, reg::RCtrl), reg::RingAbort);
  auto result = bench.wait_job(0, 20000);
  if (result.record.cycles < 1000) fail("the load ended before the abort, case not exercised");
  wait_ring_idle(bench, 0, RingEnabled | RingAborting, "abort of ring 0 to finish");
  bench.write(reg::ring(0, reg::RCtrl), reg::RingEnable);
  check_invalid(1, "an aborted load");

  // a ring reset while ring 1 loads entry 2
  bench.load_curve(1, 2, curve);
  load.curve = 2;
  reads = bench.memory.read_log.size();
  size_t writes = bench.memory.write_log.size();
  bench.submit(1, load);
  bench.pending.clear();
  wait_operand_load(bench, reads);
  bench.step(1000);
  if (ring_writes(bench, 1, writes)) fail("the load ended before the ring reset, case not exercised");
  bench.write(reg::ring(1, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 1);
  restart_model_ring(bench, 1);
  check_invalid(2, "a load stopped by a ring reset");
  if (ring_writes(bench, 1, writes)) fail("record written for a load stopped by a ring reset");
}

// A job whose descriptor is fetched while a CURVE_LOAD of its entry runs
// starts after the load and uses the new entry.
LZP_TEST(curve_load_prefetched_job, 1413) {
  const lzp::Curve& first = lzp::Curve::named("sect163k1");
  const lzp::Curve& second = lzp::Curve::named("sect283k1");
  boot_with_curve(bench, first, 1);
  lzp::Point point = subgroup_point(bench, second);
  Bn scalar = random_scalar(bench, second.n);
  uint64_t in = place_point(bench, second, point, false, 0);
  uint64_t scalar_address = place_scalar(bench, second, scalar, false, 0);
  uint64_t out = bench.alloc(2 * second.field_bytes);

  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 1;
  load.in[0] = place_bytes(bench, second.parameter_block(), 0);
  bench.submit(0, load);
  uint64_t job_address = bench.model.rings[0].desc_addr(bench.model.rings[0].prod);
  bench.submit(0, point_mul(1, in, scalar_address, out, 0));
  auto loaded = bench.wait_job(0, 200000);
  auto result = bench.wait_job(0, 200000);
  check_point_mul(bench, second, result, scalar, point, out, false);

  bool fetched_during_load = false;
  for (const auto& read : bench.memory.read_log)
    if (read.id == 0 && read.begin == job_address && read.accept_cycle + 100 < loaded.completion_cycle)
      fetched_during_load = true;
  if (!fetched_during_load) fail("the POINT_MUL descriptor was not fetched while the CURVE_LOAD ran, case not exercised");
}

// =============================================================================
// Key slots
// =============================================================================

LZP_TEST(key_window_rules, 1414) {
  PointJob job(bench);
  bench.setup_ring(2);
  bench.key_window(1, 20, random_scalar(bench, job.curve.n), lzp::KeyMeta::ec(0));

  // a refused commit clears the window as well
  bench.key_window(2, 20, random_scalar(bench, job.curve.n), lzp::KeyMeta::ec(0));
  bench.write(reg::KeyData, 7);
  bench.model.key_commit(2, 21, Bn(7), lzp::KeyMeta::ec(0), true);
  if (bench.write(reg::KeyCmd, (2u << 8) | 21u) != lzp::RespOkay) fail("commit of a one-word key refused");
  bench.check_slot_registers("after a refused and an accepted commit");
  auto result = bench.run(2, point_mul(0, job.in, 0, job.out, lzp::FlagKeyInSlot, 21));
  check_point_mul(bench, job.curve, result, Bn(7), job.point, job.out, false);

  // KEY_CMD and ZEROIZE take only their named fields
  bench.write(reg::KeyData, 9);
  bench.model.key_commit(2, 22, Bn(9), lzp::KeyMeta{lzp::KindEc, 0, 0}, true);
  if (bench.write(reg::KeyCmd, 0xE0C080C0u | (2u << 8) | 22u) != lzp::RespOkay)
    fail("KEY_CMD for slot 22 with unnamed bits set refused");
  bench.check_slot_registers("after KEY_CMD with unnamed bits set");
  result = bench.run(2, point_mul(0, job.in, 0, job.out, lzp::FlagKeyInSlot, 22));
  check_point_mul(bench, job.curve, result, Bn(9), job.point, job.out, false);

  // kind 7 in the meta field is refused and changes nothing
  bench.write(reg::KeyData, 11);
  if (bench.model.key_commit(2, 22, Bn(11), lzp::KeyMeta{7, 0, 0}, true)) fail("harness: model took kind 7");
  if (bench.write(reg::KeyCmd, 0xFFFFF0C0u | (2u << 8) | 22u) != lzp::RespSlvErr)
    fail("KEY_CMD for slot 22 with kind 7 accepted");
  bench.check_slot_registers("after KEY_CMD with kind 7");
  bench.model.zeroize(22);
  bench.write(reg::Zeroize, 0xFFFFFFC0u | 22u);
  bench.wait_slot_scrubbed(22);
  bench.check_slot_registers("after ZEROIZE with unnamed bits set");
}

// REFUSED and ABORTED are answered in the cycle after the ending beat, and
// OK one cycle later, with no job holding the key store.
LZP_TEST(key_secure_response_timing, 1431) {
  boot(bench);
  bench.key_window(1, 24, Bn(0x1234567890ABCDEFull), lzp::KeyMeta::ec(0));
  auto check_delay = [&](int expected, const std::string& what) {
    const KeyLoad& load = bench.skey.last();
    if (load.response_cycle != load.last_taken_cycle + static_cast<uint64_t>(expected))
      fail(what + " answered " + std::to_string(load.response_cycle - load.last_taken_cycle) +
           " cycles after its ending beat, expected " + std::to_string(expected));
  };

  bench.secure_load(2, 24, Bn(0x1111222233334444ull), lzp::KeyMeta::ec(0));
  check_delay(1, "a REFUSED load");
  Bn key(0x5555666677778888ull);
  bench.secure_load(2, 25, key, lzp::KeyMeta::ec(0));
  check_delay(2, "an OK load");

  KeyLoad early{};
  early.slot = 26;
  early.ring = 2;
  early.count = 4;
  early.last_beat = 3;
  bench.skey.start(early);
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "response to a load ended early");
  if (bench.skey.last().status != lzp::SkeyAborted) fail("a load with last on its fourth beat was not ABORTED");
  check_delay(1, "an ABORTED load");
  bench.model.zeroize(26);
  bench.wait_slot_scrubbed(26);
  bench.check_slot_registers("after the three loads");
}

// KEYGEN's slot write under the ownership rule, and loads after it.
LZP_TEST(keygen_slot_write_rules, 1415) {
  PointJob job(bench);
  const lzp::Curve& curve = job.curve;
  uint64_t out = job.out;
  bench.setup_ring(1);
  Bn foreign = random_scalar(bench, curve.n);
  bench.key_window(1, 30, foreign, lzp::KeyMeta::ec(0));

  // refused for another ring's slot, which keeps its key
  run_expecting(bench, 0, keygen(0, 30, out, 0), lzp::StKeyError, "KEYGEN into another ring's slot");
  bench.check_slot_registers("after a refused KEYGEN");
  auto result = bench.run(1, point_mul(0, job.in, 0, out, lzp::FlagKeyInSlot, 30));
  check_point_mul(bench, curve, result, foreign, job.point, out, false);

  // accepted into an empty slot, which then refuses ring 1 by either path
  run_expecting(bench, 0, keygen(0, 31, out, 0), lzp::StOk, "KEYGEN into an empty slot");
  bench.check_slot_registers("after KEYGEN into slot 31");
  bench.secure_load(1, 31, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  bench.key_window(1, 31, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  bench.secure_load(0, 31, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("after loads of slot 31");

  // refused for a slot that a paused secure-port load holds
  Bn loaded = random_scalar(bench, curve.n);
  auto bytes = loaded.bytes(72, false);
  KeyLoad load{};
  load.slot = 32;
  load.ring = 0;
  for (int beat = 0; beat < lzp::KeyBeats; ++beat) std::memcpy(&load.beats[beat], &bytes[8 * beat], 8);
  bench.skey.start(load);
  bench.wait_until([&] { return bench.skey.beats_sent() > 0; }, 5000, "first secure-port beat");
  bench.skey.gap_chance = 100;
  bench.model.slots[32].state = lzp::SlotState::Loading;
  bench.model.slots[32].owner = 0;
  run_expecting(bench, 0, keygen(0, 32, out, 0), lzp::StKeyError, "KEYGEN into a loading slot");
  if (!bench.skey.busy() || bench.skey.beats_sent() >= lzp::KeyBeats) fail("secure load ended early, case not exercised");
  bench.skey.gap_chance = 0;
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "secure load response");
  if (bench.skey.last().status != lzp::SkeyOk) fail("secure load of slot 32 not OK after the refused KEYGEN");
  bench.model.slots[32].state = lzp::SlotState::Valid;
  bench.model.slots[32].key = loaded;
  bench.secrets.push_back(loaded);
  bench.check_slot_registers("after the secure load of slot 32");
}

// =============================================================================
// ECDSA digest
// =============================================================================

// An S-byte e with bits at or above bits(n) is masked to bits(n) bits and
// then reduced once by n, in SIGN and in VERIFY.
LZP_TEST(ecdsa_digest_masking, 1434) {
  PointJob job(bench);
  const lzp::Curve& curve = job.curve;
  int S = curve.scalar_bytes;
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, 8, key, lzp::KeyMeta::ec(0));
  uint64_t key_address = place_point(bench, curve, curve.mul(key, curve.generator()), false, 0);
  if (8 * S == curve.n.bits()) fail("harness: the curve has no bits above bits(n) in its S bytes");

  Bn ones;
  BN_set_bit(ones.get(), 8 * S);
  BN_sub_word(ones.get(), 1);
  Bn high = random_bytes_scalar(bench, S);
  BN_set_bit(high.get(), 8 * S - 1);
  Bn below_order = curve.n;
  BN_sub_word(below_order.get(), 1);
  BN_set_bit(below_order.get(), 8 * S - 2);
  for (const Bn& digest : {ones, high, below_order, curve.n}) {
    Bn reduced = digest;
    BN_mask_bits(reduced.get(), curve.n.bits());
    if (!(reduced < curve.n)) BN_sub(reduced.get(), reduced.get(), curve.n.get());

    uint64_t digest_address = place_scalar(bench, curve, digest, false, 1);
    uint64_t signature = bench.alloc(2 * S, 3);
    run_expecting(bench, 0, sign(0, 8, digest_address, signature, 0), lzp::StOk, "SIGN of a wide e");
    auto bytes = bench.memory.read(signature, 2 * S);
    Bn r = Bn::from_bytes(bytes.data(), S, false);
    Bn s_value = Bn::from_bytes(bytes.data() + S, S, false);
    if (!openssl_verify(curve, curve.mul(key, curve.generator()), reduced, r, s_value))
      fail("OpenSSL rejects the signature of e = " + bytes_hex(digest.bytes(S, true)) + " taken as its reduced value");
    run_expecting(bench, 0, verify(0, key_address, digest_address, signature, 0), lzp::StOk, "VERIFY of a wide e");
  }
}

// =============================================================================
// Memory port
// =============================================================================

// Operands and results across 4 KiB boundaries, in both byte orders.
LZP_TEST(dma_page_crossing, 1416) {
  const lzp::Curve* curves[] = {&lzp::Curve::named("sect163k1"), &lzp::Curve::named("sect283k1")};
  boot_with_curve(bench, *curves[0]);
  bench.load_curve(0, 1, *curves[1]);

  for (int entry = 0; entry < 2; ++entry) {
    const lzp::Curve& curve = *curves[entry];
    int F = curve.field_bytes;
    int S = curve.scalar_bytes;
    for (bool big : {false, true}) {
      uint8_t flags = big ? lzp::FlagInBig | lzp::FlagOutBig : 0;
      lzp::Point point = subgroup_point(bench, curve);
      Bn scalar = random_scalar(bench, curve.n);
      uint64_t in = place_across_page(bench, point_bytes(curve, point, big), F + 3);
      uint64_t scalar_address = place_across_page(bench, scalar.bytes(S, big), S / 2);
      uint64_t out = place_across_page(bench, std::vector<uint8_t>(2 * F, 0xEE), 5);
      auto result = bench.run(0, point_mul(entry, in, scalar_address, out, flags));
      check_point_mul(bench, curve, result, scalar, point, out, big);

      int slot = 40 + 2 * entry + big;
      Bn key = random_scalar(bench, curve.n);
      bench.key_window(0, slot, key, lzp::KeyMeta::ec(entry));
      out = place_across_page(bench, std::vector<uint8_t>(F, 0xEE), F - 1);
      result = bench.run(0, ecdh(entry, in, out, flags, slot));
      check_ecdh(bench, curve, result, key, point, false, out, big);

      // SIGN with s across the boundary, then VERIFY of it with Q across one
      uint64_t digest = place_across_page(bench, random_digest(bench, curve).bytes(S, big), 7);
      uint64_t signature = place_across_page(bench, std::vector<uint8_t>(2 * S, 0xEE), S - 2);
      run_expecting(bench, 0, sign(entry, slot, digest, signature, flags), lzp::StOk, "SIGN across pages");
      lzp::Point public_key = curve.mul(key, curve.generator());
      uint64_t key_address = place_across_page(bench, point_bytes(curve, public_key, big), F);
      run_expecting(bench, 0, verify(entry, key_address, digest, signature, flags), lzp::StOk,
                    "VERIFY across pages");
    }
  }
}

// X25519 operands in big-endian order and at odd addresses.
LZP_TEST(x25519_byte_order, 1417) {
  boot(bench);
  bench.setup_ring(0);
  load_curve25519(bench, 0, 1);

  auto random_string = [&] {
    std::vector<uint8_t> bytes(32);
    for (auto& byte : bytes) byte = static_cast<uint8_t>(bench.random.next());
    return bytes;
  };
  auto in_order = [](std::vector<uint8_t> bytes, bool big) {
    if (big) std::reverse(bytes.begin(), bytes.end());
    return bytes;
  };
  const uint8_t flag_sets[] = {lzp::FlagInBig, lzp::FlagOutBig, lzp::FlagInBig | lzp::FlagOutBig,
                               lzp::FlagKeyInSlot | lzp::FlagInBig | lzp::FlagOutBig};
  for (int i = 0; i < 4; ++i) {
    uint8_t flags = flag_sets[i];
    bool in_big = flags & lzp::FlagInBig;
    bool out_big = flags & lzp::FlagOutBig;
    auto scalar = random_string();
    auto u = random_string();
    uint64_t u_address = place_bytes(bench, in_order(u, in_big), 3 + i);
    uint64_t scalar_address = 0;
    if (flags & lzp::FlagKeyInSlot)
      bench.key_window(0, 50, Bn::from_bytes(scalar.data(), 32, false), lzp::KeyMeta::ec(1));
    else
      scalar_address = place_bytes(bench, in_order(scalar, in_big), 13 - i);
    uint64_t out = bench.alloc(32, 1 + 2 * i);
    run_expecting(bench, 0, x25519(1, u_address, scalar_address, out, flags, 50), lzp::StOk,
                  "X25519 with flags " + hex(flags));
    auto expected = in_order(lzp::x25519_reference(scalar, u), out_big);
    if (bench.memory.read(out, 32) != expected)
      fail("X25519 with flags " + hex(flags) + " stored " + bytes_hex(bench.memory.read(out, 32)) + ", RFC 7748 gives " +
           bytes_hex(expected));
  }
}

// EXOKAY on every read and write is taken as OKAY.
LZP_TEST(bus_exokay, 1418) {
  bench.memory.errors.push_back(ErrorRange{0, ~0ull, lzp::RespExOkay, true, true});
  PointJob job(bench);
  auto result = bench.run(0, point_mul(0, job.in, job.scalar_address, job.out, 0));
  check_point_mul(bench, job.curve, result, job.scalar, job.point, job.out, false);
  bench.key_window(0, 3, job.scalar, lzp::KeyMeta::ec(0));
  uint64_t secret = bench.alloc(job.curve.field_bytes, 9);
  result = bench.run(0, ecdh(0, job.in, secret, lzp::FlagCofactor, 3));
  check_ecdh(bench, job.curve, result, job.scalar, job.point, true, secret, false);
  bench.expect_read(reg::ring(0, reg::RStatus), RingEnabled, "ring STATUS after EXOKAY records", 0xF);
  bench.expect_read(reg::ring(0, reg::CplProd), 3, "CPL_PROD after EXOKAY records", 0xFFFF);
}

// =============================================================================
// Entropy
// =============================================================================

// ENT_TIMEOUT = 0 waits without limit.
LZP_TEST(entropy_timeout_zero, 1420) {
  PointJob job(bench);
  bench.write(reg::EntTimeout, 0);
  bench.entropy.stopped = true;
  bench.submit(0, point_mul(0, job.in, job.scalar_address, job.out, 0));
  bench.step(6000);
  const lzp::RingState& ring = bench.model.rings[0];
  if ((bench.read(reg::ring(0, reg::CplProd)) & 0xFFFF) != ring.cpl_prod) {
    auto record = lzp::CompletionRecord::decode(bench.memory.read(ring.cpl_addr(ring.cpl_prod), 16).data());
    fail("a draw with ENT_TIMEOUT 0 and no entropy ended its job with " + std::string(lzp::status_name(record.status)) +
         " after " + std::to_string(record.cycles) + " cycles");
  }
  bench.entropy.stopped = false;
  auto result = bench.wait_job(0);
  check_point_mul(bench, job.curve, result, job.scalar, job.point, job.out, false);
}

// The timer clears with every word, so short stalls add up to no timeout.
LZP_TEST(entropy_timeout_per_word, 1425) {
  PointJob job(bench);
  bench.write(reg::EntTimeout, 30);
  bench.entropy.stall_chance = 60;
  uint64_t public_key = bench.alloc(2 * job.curve.field_bytes);
  uint64_t consumed = bench.entropy.consumed;
  run_expecting(bench, 0, keygen(0, 12, public_key, 0), lzp::StOk, "KEYGEN with stalls shorter than ENT_TIMEOUT");
  if (bench.entropy.consumed - consumed < 50) fail("KEYGEN took too few words to exercise the timer");
  bench.entropy.stall_chance = 0;
}

// =============================================================================
// Completion records
// =============================================================================

// A descriptor fetch that fails while the previous job runs gives its
// DESC_ERROR record after that job's record.
LZP_TEST(desc_error_ring_order, 1426) {
  PointJob job(bench);
  const lzp::RingState& state = bench.model.rings[0];
  uint64_t failing = state.desc_addr(static_cast<uint16_t>(state.prod + 1));
  bench.memory.errors.push_back(ErrorRange{failing, failing + 64, lzp::RespSlvErr, true, false});
  bench.submit(0, point_mul(0, job.in, job.scalar_address, job.out, 0));
  bench.submit(0, cheap_job(1));
  bench.pending.back().expected.status = lzp::StDescError;
  bench.submit(0, cheap_job(2));

  std::vector<JobResult> results;
  for (int i = 0; i < 3; ++i) results.push_back(bench.wait_job(0, 50000));
  bench.memory.errors.clear();
  for (int i = 1; i < 3; ++i)
    if (results[i].completion_cycle <= results[i - 1].completion_cycle)
      fail("record of index " + std::to_string(results[i].record.index) + " came before that of index " +
           std::to_string(results[i - 1].record.index));
  bool fetched_early = false;
  for (const auto& read : bench.memory.read_log)
    if (read.id == 0 && read.begin == failing && read.accept_cycle + 100 < results[0].completion_cycle)
      fetched_early = true;
  if (!fetched_early) fail("the failing descriptor was not fetched while the first job ran, case not exercised");
}

// A doorbell rung once the running job has issued its first result store,
// which ends its quiet window, is fetched only after the job's last store
// response.
LZP_TEST(prefetch_outside_quiet_window, 1432) {
  PointJob job(bench);
  bench.setup_ring(1);
  bench.memory.write_latency = 400;
  size_t writes = bench.memory.write_log.size();
  bench.submit(0, point_mul(0, job.in, job.scalar_address, job.out, 0));
  bench.wait_until([&] { return logged(bench.memory.write_log, writes, 2); }, 50000, "first result store");
  bench.submit(1, cheap_job(1));
  bench.wait_job(0, 50000);
  bench.wait_job(1, 50000);
  bench.memory.write_latency = 10;

  uint64_t last_store = 0;
  for (size_t i = writes; i < bench.memory.write_log.size(); ++i)
    if (bench.memory.write_log[i].id == 2) last_store = std::max(last_store, bench.memory.write_log[i].response_cycle);
  uint64_t fetch = bench.model.rings[1].desc_addr(0);
  for (const auto& read : bench.memory.read_log)
    if (read.id == 0 && read.begin == fetch && read.accept_cycle <= last_store)
      fail("descriptor fetched at cycle " + std::to_string(read.accept_cycle) +
           " while the running job's stores were outstanding until cycle " + std::to_string(last_store));
}

// Every result store has its response before the job's record is issued.
LZP_TEST(record_after_result_stores, 1427) {
  PointJob job(bench);
  bench.memory.write_latency = 300;
  bench.key_window(0, 6, job.scalar, lzp::KeyMeta::ec(0));
  uint64_t secret = bench.alloc(job.curve.field_bytes, 3);
  uint64_t public_key = bench.alloc(2 * job.curve.field_bytes, 5);
  const lzp::Descriptor jobs[] = {point_mul(0, job.in, job.scalar_address, job.out, 0),
                                  ecdh(0, job.in, secret, 0, 6), keygen(0, 7, public_key, 0)};
  for (const auto& desc : jobs) {
    size_t writes = bench.memory.write_log.size();
    auto result = run_expecting(bench, 0, desc, lzp::StOk, "a job with slow store responses");
    uint64_t record_issue = UINT64_MAX;
    for (size_t i = writes; i < bench.memory.write_log.size(); ++i)
      if (in_cpl_ring(bench, 0, bench.memory.write_log[i]))
        record_issue = std::min(record_issue, bench.memory.write_log[i].accept_cycle);
    int stores = 0;
    for (size_t i = writes; i < bench.memory.write_log.size(); ++i) {
      const WriteRecord& write = bench.memory.write_log[i];
      if (write.id != 2) continue;
      ++stores;
      if (!write.responded || write.response_cycle >= record_issue)
        fail("record of opcode " + std::to_string(desc.opcode) + " issued at cycle " + std::to_string(record_issue) +
             " before the response of its store at " + hex(write.begin));
    }
    if (!stores) fail("no result store seen for opcode " + std::to_string(desc.opcode));
  }
}

// Software consumes a record by its phase while CPL_PROD still lags, so
// CPL_CONS runs ahead of CPL_PROD, and the ring goes on.
LZP_TEST(cpl_cons_ahead_of_cpl_prod, 1428) {
  bench.auto_consume = false;
  boot(bench);
  bench.setup_ring(2, 1);
  lzp::RingState& state = bench.model.rings[2];
  bench.memory.write_latency = 400;
  bench.submit(2, cheap_job(0));
  bench.wait_until([&] { return (bench.memory.read(state.cpl_addr(0), 16)[3] & 0x80) != 0; }, 5000,
                   "record of index 0 in memory");
  bench.expect_read(reg::ring(2, reg::CplProd), 0, "CPL_PROD before the record's B response", 0xFFFF);
  state.cpl_cons = 1;
  bench.write(reg::ring(2, reg::CplCons), 1);
  bench.expect_read(reg::ring(2, reg::CplCons), 1, "CPL_CONS written ahead of CPL_PROD", 0xFFFF);
  bench.wait_job(2, 5000);
  bench.memory.write_latency = 10;

  for (int i = 1; i < 6; ++i) {
    bench.submit(2, cheap_job(i));
    bench.wait_job(2, 5000);
    state.cpl_cons = static_cast<uint16_t>(i + 1);
    bench.write(reg::ring(2, reg::CplCons), state.cpl_cons);
  }
  bench.expect_read(reg::ring(2, reg::CplProd), 6, "CPL_PROD after six records", 0xFFFF);
}

// The 16-bit indices wrap, with entries and phases following them. The run
// of 65,576 jobs is split into parts, one case each. A part passes the
// indices before its own by abort flushes of one ring's worth, whose records
// need no fetch and are checked as ABORTED, and then runs its own jobs.
static void index_wrap_part(Bench& bench, int first, int count) {
  const int ring = 1;
  const int log2size = 12;
  boot(bench);
  bench.setup_ring(ring, log2size, 0, first == 0);

  // flush up to the first job
  bench.auto_consume = false;
  lzp::RingState& state = bench.model.rings[ring];
  for (int done = 0; done < first;) {
    int batch = std::min(1 << log2size, first - done);
    for (int i = 0; i < batch; ++i) bench.submit(ring, cheap_job(done + i), false);
    bench.doorbell(ring);
    for (auto& job : bench.pending) job.expected.status = lzp::StAborted;
    bench.write(reg::ring(ring, reg::RCtrl), reg::RingAbort);
    for (int i = 0; i < batch; ++i) bench.wait_job(ring, 20000);
    state.cpl_cons = state.cpl_prod;
    bench.write(reg::ring(ring, reg::CplCons), state.cpl_cons);
    bench.wait_until([&] { return (ring_status(bench, ring) & 3) == 0; }, 5000, "flush to finish");
    done += batch;
  }
  if (first > 0) {
    for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
      bench.expect_read(reg::ring(ring, offset), first & 0xFFFF, "index after the flushes", 0xFFFF);
    bench.write(reg::ring(ring, reg::RCtrl), reg::RingEnable);
  }
  bench.auto_consume = true;

  // jobs of the part
  for (int done = 0; done < count;) {
    int batch = std::min(2048, count - done);
    for (int i = 0; i < batch; ++i) bench.submit(ring, cheap_job(first + done + i));
    for (int i = 0; i < batch; ++i) bench.wait_job(ring, 20000);
    done += batch;
  }
  int end = first + count;
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(ring, offset), end & 0xFFFF, end > 0xFFFF ? "index after the wrap" : "index", 0xFFFF);
}

// A flushed index costs about 14 cycles and a job about 58, so the parts
// shrink to take about 1.6 million cycles each.
LZP_LONG_TEST(ring_index_wrap_1, 1429) { index_wrap_part(bench, 0, 28672); }
LZP_LONG_TEST(ring_index_wrap_2, 1435) { index_wrap_part(bench, 28672, 20480); }
LZP_LONG_TEST(ring_index_wrap_3, 1436) { index_wrap_part(bench, 49152, 16424); }

}  // namespace tb
