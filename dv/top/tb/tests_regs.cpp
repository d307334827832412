// =============================================================================
// tests_regs.cpp : reset, registers and key slots
// =============================================================================

#include <cstring>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

void check_reset_values(Bench& bench) {
  static const uint32_t global[] = {reg::Id,         reg::Version,     reg::Ctrl,        reg::IrqCause,
                                    reg::IrqErr,     reg::IrqEnable,   reg::IrqErrEn,    reg::CurvePerm,
                                    reg::EntTimeout, reg::Zeroize,     reg::CurveValid,  reg::SlotValidLo,
                                    reg::SlotValidHi, reg::SlotScrubLo, reg::SlotScrubHi, reg::KeyCmd};
  // called after the scrub, so SLOT_SCRUB reads zero
  uint32_t expected = 0;
  for (uint32_t address : global) {
    if (!bench.model.reset_value(address, expected)) fail("harness: no reset value for " + hex(address));
    if (address == reg::SlotScrubLo || address == reg::SlotScrubHi) expected = 0;
    bench.expect_read(address, expected, "reset value");
  }
  for (uint32_t address = reg::KeyData; address < reg::KeyData + 4 * lzp::KeyWords; address += 4)
    bench.expect_read(address, 0, "KEY_DATA reads zero");
  for (int ring = 0; ring < lzp::NumRings; ++ring)
    for (uint32_t offset = 0; offset <= reg::RStatus; offset += 4)
      if (bench.model.reset_value(reg::ring(ring, offset), expected))
        bench.expect_read(reg::ring(ring, offset), expected, "ring " + std::to_string(ring) + " reset value");
  bench.expect_read(reg::Status, reg::StatusIdle | reg::StatusScrubDone, "STATUS after scrub");
}

}  // namespace

// =============================================================================
// Reset and registers
// =============================================================================

LZP_TEST(reg_reset_values, 101) {
  boot(bench);
  check_reset_values(bench);

  // read-only registers ignore writes
  for (uint32_t address : {reg::Id, reg::Version, reg::Status, reg::CurveValid, reg::SlotValidLo, reg::SlotOwner}) {
    uint32_t before = bench.read(address);
    if (bench.write(address, 0xFFFFFFFF) != lzp::RespOkay) fail("write to a read-only register not OKAY");
    bench.expect_read(address, before, "read-only register after a write");
  }

  // unknown offsets read zero and ignore writes
  for (uint32_t address : {0x064u, 0x0FCu, 0x148u, 0x3FCu, 0x434u, 0x438u, 0x7FCu, 0x800u, 0xFFCu}) {
    if (bench.write(address, 0xA5A5A5A5) != lzp::RespOkay) fail("write to unknown offset " + hex(address) + " not OKAY");
    bench.expect_read(address, 0, "unknown offset");
  }

  // read-write fields
  struct Field {
    uint32_t address;
    uint32_t mask;
  } fields[] = {{reg::IrqEnable, 0xFFFF},
                {reg::IrqErrEn, 0xFFFF},
                {reg::CurvePerm, 0xFFFF},
                {reg::EntTimeout, 0xFFFFFFFF},
                {reg::ring(7, reg::CoalCnt), 0xFF},
                {reg::ring(7, reg::CoalTmo), 0xFFFFFFFF},
                {reg::ring(9, reg::CplCons), 0xFFFF}};
  for (const auto& field : fields) {
    uint32_t before = bench.read(field.address);
    for (uint32_t pattern : {0x5A5A5A5Au, 0xA5A5A5A5u}) {
      bench.write(field.address, pattern);
      bench.expect_read(field.address, pattern & field.mask, "read-write field", field.mask);
    }
    bench.write(field.address, before);
  }

  // ring index registers read back what software wrote, engine indices stay put
  bench.setup_ring(3, 4, 0, false);
  bench.expect_read(reg::ring(3, reg::Cons), 0, "CONS of a disabled ring", 0xFFFF);
  bench.write(reg::ring(3, reg::Cons), 0x1234);
  bench.write(reg::ring(3, reg::CplProd), 0x1234);
  bench.expect_read(reg::ring(3, reg::Cons), 0, "CONS is read-only", 0xFFFF);
  bench.expect_read(reg::ring(3, reg::CplProd), 0, "CPL_PROD is read-only", 0xFFFF);

  // unsupported sizes are ignored, base bits below the alignment read zero
  for (uint32_t size : {0u, 13u, 15u}) {
    bench.write(reg::ring(3, reg::Size), size);
    bench.expect_read_deferred(reg::ring(3, reg::Size), 4, "unsupported SIZE value not ignored");
    bench.write(reg::ring(3, reg::Size), 4);
  }
  bench.write(reg::ring(3, reg::DescLo), 0x1234567F);
  bench.expect_read(reg::ring(3, reg::DescLo), 0x12345640, "DESC_LO alignment bits");
  bench.write(reg::ring(3, reg::CplLo), 0x1234567F);
  bench.expect_read(reg::ring(3, reg::CplLo), 0x12345670, "CPL_LO alignment bits");
  bench.write(reg::ring(3, reg::DescLo), static_cast<uint32_t>(bench.model.rings[3].desc_base));
  bench.write(reg::ring(3, reg::CplLo), static_cast<uint32_t>(bench.model.rings[3].cpl_base));

  // base and size writes are ignored while the ring is enabled
  bench.write(reg::ring(3, reg::RCtrl), reg::RingEnable);
  bench.write(reg::ring(3, reg::DescLo), 0x00ABC000);
  bench.write(reg::ring(3, reg::Size), 7);
  bench.expect_read(reg::ring(3, reg::DescLo), static_cast<uint32_t>(bench.model.rings[3].desc_base),
                    "DESC_LO written while enabled");
  bench.expect_read(reg::ring(3, reg::Size), 4, "SIZE written while enabled", 0xF);
  bench.expect_read(reg::ring(3, reg::RStatus), 1, "ring STATUS ENABLED", 0xF);
}

LZP_TEST(reset_ports_quiet, 106) {
  bench.check_ready_in_reset = true;
  boot(bench);
  bench.setup_ring(0);
  lzp::Descriptor desc;
  desc.opcode = 0x7E;
  bench.run(0, desc);
  bench.reset(20);
  bench.wait_scrub_done();
}

LZP_TEST(reg_first_cycle_access, 102) {
  bench.axil.max_delay = 0;

  // a read offered in the first cycle after reset ends is taken in that cycle
  bench.reset(5);
  uint64_t offered = bench.cycle();
  bench.expect_read(reg::Id, 0x4C5A504B, "ID read in the first cycle after reset");
  if (bench.axil.last_read().response_cycle != offered + 1)
    fail("first-cycle read answered at cycle " + std::to_string(bench.axil.last_read().response_cycle - offered) +
         " after it was offered, expected 1");

  // a write offered in the first cycle after reset ends
  bench.reset(5);
  offered = bench.cycle();
  if (bench.write(reg::IrqEnable, 0x0000BEEF) != lzp::RespOkay) fail("first-cycle write not OKAY");
  if (bench.axil.last_write().response_cycle != offered + 1)
    fail("first-cycle write answered " + std::to_string(bench.axil.last_write().response_cycle - offered) +
         " cycles after it was offered, expected 1");
  bench.expect_read(reg::IrqEnable, 0x0000BEEF, "IRQ_ENABLE written in the first cycle", 0xFFFF);

  // a read presented together with the release of reset
  bench.assert_reset();
  bench.step(5);
  AxilAccess access;
  access.address = reg::Id;
  bench.axil.start(access);
  bench.release_reset();
  offered = bench.cycle();
  bench.wait_until([&] { return !bench.axil.busy(); }, 100, "read presented at the release of reset");
  if (bench.axil.last_read().read_data != 0x4C5A504B || bench.axil.last_read().response_cycle != offered + 1)
    fail("read presented at the first rising edge with rst_ni high not taken at that edge");

  // a second register read at once, then the scrub completes
  bench.reset(5);
  bench.expect_read(reg::Version, lzp::VersionLongValue, "VERSION right after reset");
  bench.wait_scrub_done();
}

LZP_TEST(reg_read_write_same_edge, 105) {
  boot(bench);
  bench.write(reg::IrqEnable, 0x00FF);

  // a read and a write of one register taken at the same edge
  AxilAccess write;
  write.write = true;
  write.address = reg::IrqEnable;
  write.data = 0x1234;
  AxilAccess read;
  read.address = reg::IrqEnable;
  bench.axil.start(write);
  bench.axil.start(read);
  bench.wait_until([&] { return !bench.axil.busy(); }, 100, "read and write at the same edge");
  if (bench.axil.last_write().response_cycle != bench.axil.last_read().response_cycle)
    fail("read and write presented together were not taken at the same edge");
  if (bench.axil.last_read().read_data != 0x00FF)
    fail("read taken with a write returned " + hex(bench.axil.last_read().read_data) + ", expected the old 0xff");
  bench.expect_read(reg::IrqEnable, 0x1234, "IRQ_ENABLE after the write");

  // address bits [1:0] and the byte strobes are ignored
  bench.write(reg::IrqEnable + 2, 0xABCD, 0x1);
  bench.expect_read(reg::IrqEnable + 1, 0xABCD, "IRQ_ENABLE written with a low strobe and offset");
}

LZP_TEST(key_commit_before_scrub, 103) {
  bench.axil.max_delay = 0;
  bench.reset(5);

  // commit issued at once, long before the 64 slots can be scrubbed
  uint64_t release_cycle = bench.cycle();
  int response = bench.write(reg::KeyCmd, 63);
  uint32_t status = bench.read(reg::Status);
  if (status & reg::StatusScrubDone)
    fail("SCRUB_DONE already set " + std::to_string(bench.cycle() - release_cycle) +
         " cycles after reset, case not exercised");
  if (response != lzp::RespSlvErr) fail("key-window commit before SCRUB_DONE answered " + std::to_string(response));
  // the scrub clears SLOT_SCRUB bits in order from slot 0
  for (uint32_t address : {reg::SlotScrubLo, reg::SlotScrubHi}) {
    uint32_t scrubbed = ~bench.read(address);
    if (scrubbed & (scrubbed + 1))
      fail("SLOT_SCRUB word at " + hex(address) + " reads " + hex(~scrubbed) + " before SCRUB_DONE, not cleared from slot 0 up");
  }
  if (bench.read(reg::SlotScrubHi) != 0xFFFFFFFF && bench.read(reg::Status) == 0)
    fail("upper slots scrubbed within a few cycles of reset, case not exercised");

  // a secure-port load offered now must wait for the scrub
  KeyLoad load{};
  load.slot = 62;
  load.ring = 0;
  load.beats[0] = 0x1111222233334444ull;
  bench.skey.start(load);
  uint64_t last_not_done = bench.cycle();
  while (!(bench.read(reg::Status) & reg::StatusScrubDone)) {
    last_not_done = bench.axil.last_read().response_cycle;
    if (bench.cycle() - release_cycle > 300) fail("SCRUB_DONE not set within 256 cycles of reset");
    bench.step(4);
  }
  bench.scrub_done = true;
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "secure load after scrub");
  if (bench.skey.last().status != lzp::SkeyOk) fail("secure load after scrub refused");
  if (bench.skey.last().response_cycle <= last_not_done)
    fail("secure load answered while SCRUB_DONE still read zero");
  Bn key(0x1111222233334444ull);
  bench.model.secure_load(0, 62, key, lzp::KeyMeta::ec(0));

  // slot 63 stays empty, a commit now is accepted
  bench.check_slot_registers("after scrub");
  bench.key_window(5, 63, Bn(0x0123456789ABCDEFull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("after first commit");
}

LZP_TEST(reset_mid_traffic, 104) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.key_window(0, 1, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));

  // a point multiplication and a secure load in flight
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  bench.submit(0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 1));
  KeyLoad load{};
  load.slot = 9;
  load.ring = 2;
  bench.skey.gap_chance = 80;
  bench.skey.start(load);
  bench.step(600);

  // a register write whose response is held back by the host
  bench.axil.ready_chance = 0;
  AxilAccess held;
  held.write = true;
  held.address = reg::IrqEnable;
  held.data = 0xFFFF;
  bench.axil.start(held);
  bench.step(6);
  bench.axil.ready_chance = 100;
  uint64_t writes_before = bench.memory.write_log.size();

  bench.assert_reset();
  bench.step(12);
  bench.release_reset();
  bench.step();

  // nothing of the old job may surface after the reset
  bench.expect_read(reg::Id, 0x4C5A504B, "ID after reset in mid-traffic");
  bench.wait_scrub_done();
  check_reset_values(bench);
  bench.step(200);
  if (bench.memory.write_log.size() != writes_before) fail("engine wrote memory after reset with no job queued");
  if (bench.skey.unexpected_responses) fail("secure port answered a load abandoned by reset");

  // the block works again
  bench.setup_ring(0);
  bench.load_curve(0, 0, curve);
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, 1, key, lzp::KeyMeta::ec(0));
  auto result = bench.run(0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 1));
  check_point_mul(bench, curve, result, key, point, out, false);
}

// =============================================================================
// Keys
// =============================================================================

LZP_TEST(key_window_ownership, 110) {
  boot(bench);
  bench.key_window(1, 10, Bn(0x1000000000000001ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("ring 1 owns slot 10");

  // another ring is refused and changes nothing
  bench.key_window(2, 10, Bn(0x2000000000000002ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("after refused commit");

  // the owner may overwrite
  bench.key_window(1, 10, Bn(0x3000000000000003ull), lzp::KeyMeta::ec(0));
  bench.key_window(15, 0, Bn(0x4000000000000004ull), lzp::KeyMeta::ec(0));
  bench.key_window(7, 47, Bn(0x5000000000000005ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("three slots valid");

  // zeroize empties the slot, then any ring may take it
  bench.model.zeroize(10);
  bench.write(reg::Zeroize, 10);
  bench.wait_slot_scrubbed(10);
  bench.check_slot_registers("after zeroize");
  bench.key_window(2, 10, Bn(0x6000000000000006ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("ring 2 owns slot 10");

  // key data reads zero at every word
  for (int word = 0; word < lzp::KeyWords; ++word) bench.write(reg::KeyData + 4 * word, 0xFFFFFFFF);
  for (int word = 0; word < lzp::KeyWords; ++word) bench.expect_read(reg::KeyData + 4 * word, 0, "KEY_DATA");
}

LZP_TEST(key_secure_port, 111) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.skey.gap_chance = 30;
  Bn first = random_scalar(bench, curve.n);
  bench.secure_load(4, 20, first, lzp::KeyMeta::ec(0));
  bench.check_slot_registers("secure load to slot 20");

  // refused for another ring, by either path
  bench.secure_load(5, 20, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  bench.key_window(5, 20, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("after refused loads");

  // zeroize then an immediate load, which waits for the scrub
  bench.write(reg::Zeroize, 20);
  bench.model.zeroize(20);
  bench.model.scrub_finished(20);
  Bn second = random_scalar(bench, curve.n);
  bench.secure_load(5, 20, second, lzp::KeyMeta::ec(0));
  bench.check_slot_registers("slot 20 reloaded by ring 5");

  // the new key is the one a job uses
  bench.setup_ring(4);
  bench.setup_ring(5);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  auto result = bench.run(5, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 20));
  check_point_mul(bench, curve, result, second, point, out, false);
  bench.run(4, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 20));
}

LZP_TEST(key_secure_port_aborted, 113) {
  boot(bench);
  bench.skey.gap_chance = 20;
  bench.secure_load(3, 12, Bn(0x0123456789ABCDEFull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("slot 12 loaded");

  auto load = [&](int slot, int count, int last_beat) {
    KeyLoad partial{};
    partial.slot = slot;
    partial.ring = 3;
    partial.count = count;
    partial.last_beat = last_beat;
    for (int beat = 0; beat < lzp::KeyBeats; ++beat) partial.beats[beat] = 0x1111111111111111ull * (beat + 1);
    bench.skey.start(partial);
    bench.wait_until([&] { return !bench.skey.busy(); }, 5000,
                     "response to a secure load of " + std::to_string(count) + " beats, last on beat " +
                         std::to_string(last_beat));
    return bench.skey.last().status;
  };

  // last on the fourth beat: the load is aborted and the slot zeroized
  if (load(12, 4, 3) != lzp::SkeyAborted) fail("secure load ended early was not ABORTED");
  bench.model.zeroize(12);
  bench.wait_slot_scrubbed(12);
  bench.check_slot_registers("after an early last");

  // nine beats without last: the beats up to the one with last are dropped,
  // the load is aborted there, and the next beat starts a new load
  if (load(13, 11, 10) != lzp::SkeyAborted) fail("secure load without last on the ninth beat was not ABORTED");
  bench.model.zeroize(13);
  bench.wait_slot_scrubbed(13);
  bench.secure_load(3, 13, Bn(0x7654321076543210ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("after a complete load");
}

LZP_TEST(key_loading_slot, 114) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  Bn first = random_scalar(bench, curve.n);
  Bn second = random_scalar(bench, curve.n);
  bench.key_window(0, 8, first, lzp::KeyMeta::ec(0));
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  // a slow secure load keeps the slot loading
  KeyLoad load{};
  load.slot = 8;
  load.ring = 0;
  auto bytes = second.bytes(72, false);
  for (int beat = 0; beat < lzp::KeyBeats; ++beat) std::memcpy(&load.beats[beat], &bytes[8 * beat], 8);
  bench.skey.gap_chance = 99;
  bench.skey.start(load);
  bench.wait_until([&] { return bench.skey.beats_sent() > 0; }, 5000, "first secure-port beat");
  bench.model.slots[8].state = lzp::SlotState::Loading;
  bench.check_slot_registers("slot 8 loading");

  // a job reading it fails at once, a commit to it is refused
  bench.submit(0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 8));
  bench.pending.back().expected.status = lzp::StKeyError;
  bench.wait_job(0, 2000);
  bench.key_window(0, 8, first, lzp::KeyMeta::ec(0));
  if (!bench.skey.busy()) fail("secure load finished before the checks, case not exercised");

  bench.skey.gap_chance = 0;
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "secure load response");
  if (bench.skey.last().status != lzp::SkeyOk) fail("secure load to an owned slot not OK");
  bench.model.slots[8].state = lzp::SlotState::Valid;
  bench.model.slots[8].key = second;
  bench.model.slots[8].meta = load.meta;
  bench.secrets.push_back(second);
  auto result = bench.run(0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 8));
  check_point_mul(bench, curve, result, second, point, out, false);
}

LZP_TEST(key_job_ownership, 112) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.setup_ring(1);
  bench.setup_ring(2);
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(1, 10, key, lzp::KeyMeta::ec(0));
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  // foreign and empty slots give KEY_ERROR and write nothing
  bench.run(2, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 10));
  bench.run(1, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 11));
  bench.run(1, ecdh(0, in, out, 0, 33));

  // the owner's job uses the key
  auto result = bench.run(1, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 10));
  check_point_mul(bench, curve, result, key, point, out, false);

  // key data is cleared after each commit, so a one-word key is small
  bench.key_window(1, 11, key, lzp::KeyMeta::ec(0));
  bench.write(reg::KeyData, 5);
  bench.model.key_commit(1, 11, Bn(5), lzp::KeyMeta::ec(0), true);
  if (bench.write(reg::KeyCmd, (1u << 8) | 11u) != lzp::RespOkay) fail("commit of a one-word key refused");
  result = bench.run(1, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 11));
  check_point_mul(bench, curve, result, Bn(5), point, out, false);
}

}  // namespace tb
