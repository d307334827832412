// =============================================================================
// tests_resets.cpp : rst_ni in mid-traffic and the first cycle after it
// =============================================================================

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t IdValue = 0x4C5A504B;
constexpr int ProbeSlot = 40;
constexpr int ProbeRing = 3;
// The probe key is bound to an entry that no case here loads, because a key
// bound to entry 0 would refuse the CURVE_LOAD that follows the probe.
constexpr int ProbeEntry = 15;

// =============================================================================
// Reset and the first cycle after it
// =============================================================================

// rst_ni is asserted at once, held for some cycles and released with a
// register read, a doorbell, a secure-port load and ready memory channels
// all offered in the first cycle after reset ends.
void reset_and_probe(Bench& bench, const std::string& moment) {
  size_t reads_before = bench.memory.read_log.size();
  size_t writes_before = bench.memory.write_log.size();
  uint64_t responses_before = bench.skey.unexpected_responses;

  bench.assert_reset();
  bench.step(10);

  // offered while rst_ni is still low, taken from the first edge after it
  bench.axil.max_delay = 0;
  bench.axil.ready_chance = 100;
  bench.memory.ready_chance = 100;
  bench.memory.read_latency = 1;
  bench.memory.write_latency = 1;
  bench.skey.gap_chance = 0;
  AxilAccess read;
  read.address = reg::Id;
  AxilAccess doorbell;
  doorbell.write = true;
  doorbell.address = reg::ring(0, reg::Prod);
  doorbell.data = 1;
  bench.axil.start(read);
  bench.axil.start(doorbell);
  Bn key(0x0F1E2D3C4B5A6978ull);
  KeyLoad load{};
  load.slot = ProbeSlot;
  load.ring = ProbeRing;
  load.meta = lzp::KeyMeta::ec(ProbeEntry);
  load.beats[0] = 0x0F1E2D3C4B5A6978ull;
  bench.skey.start(load);
  bench.release_reset();
  uint64_t offered = bench.cycle();

  bench.wait_until([&] { return !bench.axil.busy(); }, 100, moment + ": register accesses in the first cycle");
  if (bench.axil.last_read().response_cycle != offered + 1 || bench.axil.last_write().response_cycle != offered + 1)
    fail(moment + ": read or doorbell offered in the first cycle after reset not taken in that cycle");
  if (bench.axil.last_read().read_data != IdValue) fail(moment + ": ID read in the first cycle wrong");
  if (bench.axil.last_write().response != lzp::RespOkay) fail(moment + ": first-cycle doorbell not OKAY");

  // a key-window commit before SCRUB_DONE is refused
  bench.key_window(ProbeRing, ProbeSlot + 1, Bn(0x1122334455667788ull), lzp::KeyMeta::ec(ProbeEntry));
  uint32_t status = bench.read(reg::Status);
  if (status & reg::StatusScrubDone) fail(moment + ": SCRUB_DONE set before the refused commit could be checked");

  // the secure port takes no beat before SCRUB_DONE
  for (;;) {
    int beats = bench.skey.beats_sent();
    status = bench.read(reg::Status);
    if (status & reg::StatusScrubDone) break;
    if (beats > 0) fail(moment + ": secure port took a beat while SCRUB_DONE read zero");
    if (bench.cycle() - bench.release_cycle() > 256) fail(moment + ": SCRUB_DONE not set within 256 cycles");
  }
  bench.scrub_done = true;
  bench.model.secure_load(ProbeRing, ProbeSlot, key, load.meta);
  bench.wait_until([&] { return !bench.skey.busy(); }, 2000, moment + ": secure load after the scrub");
  if (bench.skey.last().status != lzp::SkeyOk) fail(moment + ": secure load offered at reset not OK after the scrub");
  bench.secrets.push_back(key);

  // nothing survives the reset
  bench.expect_read(reg::CurveValid, 0, moment + ": CURVE_VALID after reset", 0xFFFF);
  bench.check_slot_registers(moment + ": slots after reset");
  bench.expect_read(reg::ring(0, reg::Prod), 1, moment + ": PROD written in the first cycle", 0xFFFF);
  for (uint32_t offset : {reg::Cons, reg::CplProd, reg::CplCons, reg::RCtrl})
    bench.expect_read(reg::ring(0, offset), 0, moment + ": ring 0 register after reset");
  bench.step(200);
  if (bench.memory.read_log.size() != reads_before || bench.memory.write_log.size() != writes_before)
    fail(moment + ": memory port used after reset with no ring enabled");
  if (bench.skey.unexpected_responses != responses_before)
    fail(moment + ": secure port answered a load abandoned by reset");

  // software takes the doorbell back, and the block works again
  bench.write(reg::ring(0, reg::Prod), 0);
  bench.memory.read_latency = 10;
  bench.memory.write_latency = 10;
  bench.setup_ring(0);
  bench.run(0, cheap_job(0x77));
}

// sect163k1 with a key in slot 1, and a point multiplication ready to run
struct LadderSetup {
  const lzp::Curve* curve;
  lzp::Point point;
  Bn key;
  uint64_t in;
  uint64_t out;
};

LadderSetup ladder_setup(Bench& bench) {
  LadderSetup setup;
  setup.curve = &lzp::Curve::named("sect163k1");
  boot_with_curve(bench, *setup.curve);
  setup.key = random_scalar(bench, setup.curve->n);
  bench.key_window(0, 1, setup.key, lzp::KeyMeta::ec(0));
  setup.point = subgroup_point(bench, *setup.curve);
  setup.in = place_point(bench, *setup.curve, setup.point, false, 0);
  setup.out = bench.alloc(2 * setup.curve->field_bytes);
  return setup;
}

// the abandoned job's result after reset, from a fresh curve load and key
void ladder_after_reset(Bench& bench, const LadderSetup& setup) {
  bench.load_curve(0, 0, *setup.curve);
  Bn key = random_scalar(bench, setup.curve->n);
  bench.key_window(0, 1, key, lzp::KeyMeta::ec(0));
  uint64_t out = bench.alloc(2 * setup.curve->field_bytes);
  auto result = bench.run(0, point_mul(0, setup.in, 0, out, lzp::FlagKeyInSlot, 1));
  check_point_mul(bench, *setup.curve, result, key, setup.point, out, false);
}

}  // namespace

// =============================================================================
// Cases
// =============================================================================

LZP_TEST(reset_during_ladder, 1071) {
  LadderSetup setup = ladder_setup(bench);
  bench.submit(0, point_mul(0, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 1));
  bench.step(1500);
  if (bench.entropy.consumed == bench.pending.back().entropy_before)
    fail("the job has drawn nothing after 1500 cycles, so the ladder is not running");
  if (bench.memory.write_log.size() != bench.pending.back().write_log_start)
    fail("the job wrote before the reset, so the ladder had ended");
  reset_and_probe(bench, "reset during a ladder");
  ladder_after_reset(bench, setup);
}

LZP_TEST(reset_during_write_burst, 1072) {
  LadderSetup setup = ladder_setup(bench);
  bench.memory.ready_chance = 20;
  bench.submit(0, point_mul(0, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 1));

  // a result-store beat taken without last leaves the burst open
  bool open = false;
  for (uint64_t waited = 0; !open; ++waited) {
    if (waited > 40000) fail("no multi-beat result store seen");
    bool offered = bench.dut->axi_w_valid && !bench.dut->axi_w_last;
    bench.step();
    open = offered && bench.dut->axi_w_ready;
  }
  reset_and_probe(bench, "reset in an open write burst");
  ladder_after_reset(bench, setup);
}

LZP_TEST(reset_during_fetch, 1073) {
  boot(bench);
  bench.setup_ring(0);
  bench.memory.read_latency = 400;
  size_t reads = bench.memory.read_log.size();
  bench.submit(0, cheap_job(1));
  bench.wait_until([&] { return bench.memory.read_log.size() > reads; }, 2000, "descriptor fetch");
  if (bench.memory.read_log.back().id != 0) fail("first read after the doorbell is not a descriptor fetch");
  bench.step(20);
  reset_and_probe(bench, "reset during a descriptor fetch");
}

LZP_TEST(reset_during_secure_load, 1074) {
  boot(bench);
  bench.skey.gap_chance = 60;
  KeyLoad load{};
  load.slot = 7;
  load.ring = 2;
  for (int beat = 0; beat < lzp::KeyBeats; ++beat) load.beats[beat] = 0xA5A5000000000000ull + beat;
  bench.skey.start(load);
  bench.wait_until([&] { return bench.skey.beats_sent() >= 4; }, 2000, "four beats of a secure-port load");
  reset_and_probe(bench, "reset during a secure-port load");
  bench.check_slot_registers("after the abandoned load");
}

}  // namespace tb
