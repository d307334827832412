// =============================================================================
// tests_rings2.cpp : abort and ring reset meeting, stale phase, dependencies
// =============================================================================

#include <cstdio>

#include "helpers.h"
#include "tests.h"

namespace tb {

// =============================================================================
// Abort and ring reset
// =============================================================================

// A ring reset ends an abort whose flush waits on a full completion ring,
// with a flush record write outstanding and a doorbell during the reset.
LZP_TEST(ring_reset_during_abort, 1201) {
  bench.auto_consume = false;
  bench.check_completion_writes = false;
  boot(bench);
  bench.setup_ring(0);
  bench.setup_ring(6, 1);
  bench.key_window(6, 30, Bn(0x6666555544443333ull), lzp::KeyMeta::ec(0));
  bench.run(6, cheap_job(0));
  bench.run(6, cheap_job(1));
  bench.submit(6, cheap_job(2));
  bench.submit(6, cheap_job(3));
  bench.pending.clear();

  // the flush waits for a free entry
  bench.write(reg::ring(6, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  bench.step(100);
  if (!(ring_status(bench, 6) & 2)) fail("ring 6 not aborting with its completion ring full");
  bench.model.rings[6].prod++;
  bench.memory.write(bench.model.rings[6].desc_addr(4), cheap_job(4).encode());
  bench.write(reg::ring(6, reg::Prod), bench.model.rings[6].prod);
  bench.cover(cover::DoorbellDuringAbort);

  // one entry freed, and the flush record's response held back
  bench.memory.write_latency = 400;
  size_t log_start = bench.memory.write_log.size();
  bench.write(reg::ring(6, reg::CplCons), 1);
  bench.wait_until(
      [&] {
        for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
          if (in_cpl_ring(bench, 6, bench.memory.write_log[i])) return true;
        return false;
      },
      2000, "flush record of index 2");

  // reset while aborting, then a doorbell while RESETTING
  if (!(ring_status(bench, 6) & 2)) fail("ring 6 no longer aborting before the reset");
  bench.model.zeroize(30);
  bench.write(reg::ring(6, reg::RCtrl), reg::RingReset);
  uint64_t reset_cycle = bench.last_write_response_cycle();
  bench.cover(cover::ResetDuringAbort);
  uint32_t status = ring_status(bench, 6);
  if (status & 2) fail("ABORTING still set after the RESET write, STATUS " + hex(status));
  bench.expect_read(reg::ring(6, reg::RCtrl), reg::RingReset, "RESET while the flush record is outstanding",
                    reg::RingReset);
  bench.expect_read(reg::ring(6, reg::CplProd), 2, "CPL_PROD held during RESETTING", 0xFFFF);
  bench.write(reg::ring(6, reg::Prod), 9);
  bench.cover(cover::DoorbellDuringReset);
  wait_ring_reset(bench, 6);
  bench.memory.write_latency = 10;

  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(6, offset), 0, "index after a reset that ended an abort", 0xFFFF);
  bench.expect_read(reg::ring(6, reg::RStatus), 0, "ring STATUS after the reset", 0xFFFF000F);
  bench.expect_read(reg::ring(6, reg::RCtrl), 0, "ring CTRL after the reset", 0x7);
  bench.wait_slot_scrubbed(30);
  bench.check_slot_registers("after the reset of an aborting ring");

  // no record issued after the reset, and the rings still work
  bench.step(1000);
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
    if (in_cpl_ring(bench, 6, bench.memory.write_log[i]) && bench.memory.write_log[i].accept_cycle > reset_cycle)
      fail("ring 6 record issued after the reset, at " + hex(bench.memory.write_log[i].begin));
  bench.run(0, cheap_job(0x40));
  bench.setup_ring(6, 1);
  auto result = bench.run(6, cheap_job(5));
  if (result.record.index != 0 || !result.record.phase) fail("first record after the reset");
}

// After a ring reset the phase restarts at 1. Software clears the phase
// bytes first, so that records from before the reset cannot look new, and
// the engine then writes exactly one record for the next job.
LZP_TEST(ring_reset_stale_phase, 1202) {
  bench.auto_consume = true;
  boot(bench);
  bench.setup_ring(9, 1);
  for (int i = 0; i < 3; ++i) bench.run(9, cheap_job(i));
  const lzp::RingState& ring = bench.model.rings[9];
  auto entry = [&](int index) { return lzp::CompletionRecord::decode(bench.memory.read(ring.cpl_base + 16 * index, 16).data()); };
  if (entry(0).phase || !entry(1).phase) fail("phases before the reset are not 0 at entry 0 and 1 at entry 1");

  bench.write(reg::ring(9, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 9);

  // software clears the phase bytes before enabling again
  for (int index = 0; index < 2; ++index) {
    uint64_t address = ring.cpl_base + 16 * index + 3;
    bench.memory.set_byte(address, bench.memory.byte(address) & 0x7F);
  }
  size_t log_start = bench.memory.write_log.size();
  bench.setup_ring(9, 1);
  bench.submit(9, cheap_job(7));
  bench.step(5);
  if (entry(0).phase || entry(1).phase) fail("completion entry marked new before the job completed");
  auto result = bench.wait_job(9, 20000);
  if (result.record.index != 0 || !result.record.phase) fail("first record after the reset not index 0 with phase 1");
  if (entry(1).phase) fail("entry 1 marked new although only one job ran");
  int records = 0;
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
    records += in_cpl_ring(bench, 9, bench.memory.write_log[i]);
  if (records != 1) fail(std::to_string(records) + " record writes for one job after the reset");
}

// Abort with a full completion ring while another ring runs ladders. Flush
// records go only into consumed entries, the other ring's results stay
// correct, and after re-enabling no descriptor is fetched without a free
// completion entry.
LZP_TEST(ring_abort_full_cpl_ring, 1203) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.auto_consume = false;
  bench.setup_ring(4, 1);
  bench.setup_ring(1);
  const lzp::RingState& ring = bench.model.rings[4];
  bench.run(4, cheap_job(0));
  bench.run(4, cheap_job(1));
  bench.submit(4, cheap_job(2));
  bench.submit(4, cheap_job(3));
  auto unconsumed = bench.memory.read(ring.cpl_base, 32);

  // ring 1 busy with two ladders
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  std::vector<Bn> scalars;
  std::vector<uint64_t> outs;
  for (int i = 0; i < 2; ++i) {
    scalars.push_back(random_scalar(bench, curve.n));
    outs.push_back(bench.alloc(2 * curve.field_bytes));
    bench.submit(1, point_mul(0, in, place_scalar(bench, curve, scalars.back(), false, 0), outs.back(), 0));
  }
  bench.step(300);

  // abort ring 4 and a second abort
  bench.write(reg::ring(4, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  bench.write(reg::ring(4, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  for (auto& job : bench.pending)
    if (job.ring == 4) job.expected.status = lzp::StAborted;

  // ring 1 completes while ring 4's flush waits, its records untouched
  for (int i = 0; i < 2; ++i) {
    auto result = bench.wait_job(1, 40000);
    check_point_mul(bench, curve, result, scalars[i], point, outs[i], false);
    bench.write(reg::ring(1, reg::CplCons), i + 1);
  }
  if (!(ring_status(bench, 4) & 2)) fail("ring 4 not aborting while its completion ring is full");
  if (bench.memory.read(ring.cpl_base, 32) != unconsumed) fail("flush overwrote an unconsumed record");

  // each consumed entry takes one flush record
  bench.write(reg::ring(4, reg::CplCons), 1);
  bench.wait_job(4, 20000);
  if (bench.memory.read(ring.cpl_base + 16, 16) != std::vector<uint8_t>(unconsumed.begin() + 16, unconsumed.end()))
    fail("flush overwrote the unconsumed record at entry 1");

  // a doorbell during the flush, into the entry that CONS has passed
  bench.submit(4, cheap_job(4));
  bench.cover(cover::DoorbellDuringAbort);
  bench.write(reg::ring(4, reg::CplCons), 2);
  bench.wait_job(4, 20000);
  bench.wait_until([&] { return (ring_status(bench, 4) & 3) == 0; }, 5000, "abort to finish");
  bench.expect_read(reg::ring(4, reg::Cons), 4, "CONS at the snapshot", 0xFFFF);

  // re-enabled with both records unconsumed, the doorbell rung during the
  // flush is not fetched until an entry is free
  size_t reads = bench.memory.read_log.size();
  bench.write(reg::ring(4, reg::RCtrl), reg::RingEnable);
  bench.step(2000);
  for (size_t i = reads; i < bench.memory.read_log.size(); ++i)
    if (bench.memory.read_log[i].begin >= ring.desc_base && bench.memory.read_log[i].begin < ring.desc_base + 128)
      fail("descriptor fetched with every completion entry unconsumed");
  bench.write(reg::ring(4, reg::CplCons), 4);
  bench.wait_job(4, 20000);
}

// Abort of a ring whose job has a result store outstanding. The job keeps
// OK if it had finished, or ends ABORTED, and either way its record follows
// the store's response. The queued descriptor's flush record comes after it.
LZP_TEST(ring_abort_store_pending, 1205) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.setup_ring(3);
  const lzp::RingState& ring = bench.model.rings[3];
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  bench.memory.write_latency = 600;
  size_t log_start = bench.memory.write_log.size();
  bench.submit(3, point_mul(0, in, scalar, out, 0));
  lzp::Expected predicted = bench.pending.back().expected;
  bench.pending.back().expected.status_known = false;
  bench.pending.back().outputs.clear();
  bench.submit(3, cheap_job(1));
  bench.pending.back().expected.status = lzp::StAborted;

  // abort once a store is accepted and its response held
  size_t store = 0;
  bench.wait_until(
      [&] {
        for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
          if (bench.memory.write_log[i].id == 2 && !bench.memory.write_log[i].responded) {
            store = i;
            return true;
          }
        return false;
      },
      40000, "a result store with its response outstanding");
  bench.write(reg::ring(3, reg::RCtrl), reg::RingEnable | reg::RingAbort);

  auto result = bench.wait_job(3, 20000);
  int status = result.record.status;
  if (status != lzp::StOk && status != lzp::StAborted)
    fail(std::string("job with a store outstanding at the abort ended ") + lzp::status_name(status));
  if (status == lzp::StOk)
    for (const auto& write : predicted.writes)
      if (bench.memory.read(write.first, write.second.size()) != write.second) fail("OK job's result wrong");
  std::printf("abort with a store outstanding: job ended %s\n", lzp::status_name(status));
  bench.wait_job(3, 20000);

  // record order against the store's response
  std::vector<size_t> records;
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
    if (in_cpl_ring(bench, 3, bench.memory.write_log[i])) records.push_back(i);
  if (records.size() != 2) fail(std::to_string(records.size()) + " records written for two descriptors");
  const WriteRecord& held = bench.memory.write_log[store];
  const WriteRecord& job_record = bench.memory.write_log[records[0]];
  if (job_record.begin != ring.cpl_addr(0)) fail("first record is not the running job's");
  if (!held.responded || job_record.accept_cycle <= held.response_cycle)
    fail("job record issued at cycle " + std::to_string(job_record.accept_cycle) +
         ", before its store's response at cycle " + std::to_string(held.response_cycle));
  bench.memory.write_latency = 10;
  bench.wait_until([&] { return (ring_status(bench, 3) & 3) == 0; }, 5000, "abort to finish");
  bench.expect_read(reg::ring(3, reg::Cons), 2, "CONS after the abort", 0xFFFF);
}

// Abort while the ring's descriptor fetch is outstanding, and again while
// its job has an operand load outstanding. The fetched descriptor is
// discarded and flushed with a zero cycle count, and the job stops with
// ABORTED and writes nothing.
LZP_TEST(ring_abort_in_flight, 1206) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.setup_ring(2);
  bench.memory.read_latency = 400;
  size_t reads = bench.memory.read_log.size();
  bench.submit(2, cheap_job(1));
  bench.pending.back().expected.status = lzp::StAborted;
  bench.wait_until([&] { return bench.memory.read_log.size() > reads; }, 2000, "descriptor fetch of ring 2");
  bench.write(reg::ring(2, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  auto result = bench.wait_job(2, 5000);
  if (result.record.cycles != 0) fail("discarded descriptor's record has a nonzero cycle count");
  bench.wait_until([&] { return (ring_status(bench, 2) & 3) == 0; }, 5000, "abort to finish");
  bench.expect_read(reg::ring(2, reg::Cons), 1, "CONS after the abort", 0xFFFF);

  // a job waiting for its operands
  bench.write(reg::ring(2, reg::RCtrl), reg::RingEnable);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  reads = bench.memory.read_log.size();
  bench.submit(2, point_mul(0, in, scalar, bench.alloc(2 * curve.field_bytes), 0));
  lzp::Expected& expected = bench.pending.back().expected;
  expected.status = lzp::StAborted;
  expected.writes.clear();
  expected.entropy_words = -1;
  bench.wait_until(
      [&] {
        for (size_t i = reads; i < bench.memory.read_log.size(); ++i)
          if (bench.memory.read_log[i].id == 1) return true;
        return false;
      },
      4000, "operand load of ring 2");
  bench.write(reg::ring(2, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  bench.wait_job(2, 20000);
  bench.wait_until([&] { return (ring_status(bench, 2) & 3) == 0; }, 5000, "second abort to finish");

  bench.memory.read_latency = 10;
  bench.write(reg::ring(2, reg::RCtrl), reg::RingEnable);
  bench.run(2, cheap_job(2));
}

// Ring reset while the running job has an operand load outstanding, and
// again while it has a result store outstanding. RESETTING lasts until the
// response, no record is written and the indices clear.
LZP_TEST(ring_reset_job_in_flight, 1207) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);

  for (bool store : {false, true}) {
    std::string what = store ? "a result store" : "an operand load";
    bench.setup_ring(5);
    bench.memory.read_latency = store ? 10 : 400;
    bench.memory.write_latency = store ? 600 : 10;
    size_t reads = bench.memory.read_log.size();
    size_t writes = bench.memory.write_log.size();
    bench.submit(5, point_mul(0, in, scalar, bench.alloc(2 * curve.field_bytes), 0));
    bench.wait_until(
        [&] {
          if (!store) {
            for (size_t i = reads; i < bench.memory.read_log.size(); ++i)
              if (bench.memory.read_log[i].id == 1) return true;
            return false;
          }
          for (size_t i = writes; i < bench.memory.write_log.size(); ++i)
            if (bench.memory.write_log[i].id == 2 && !bench.memory.write_log[i].responded) return true;
          return false;
        },
        40000, what + " of ring 5");
    bench.write(reg::ring(5, reg::RCtrl), reg::RingReset);
    bench.pending.clear();
    bench.expect_read(reg::ring(5, reg::RCtrl), reg::RingReset, "RESET with " + what + " outstanding", reg::RingReset);
    wait_ring_reset(bench, 5);
    bench.model.entropy_used = bench.entropy.consumed;
    bench.step(500);
    for (size_t i = writes; i < bench.memory.write_log.size(); ++i)
      if (in_cpl_ring(bench, 5, bench.memory.write_log[i])) fail("record written for a job stopped by a ring reset");
    for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
      bench.expect_read(reg::ring(5, offset), 0, "index after a reset with " + what + " outstanding", 0xFFFF);
  }

  // the ring works afterwards
  bench.memory.write_latency = 10;
  bench.setup_ring(5);
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  Bn key = random_scalar(bench, curve.n);
  auto result = bench.run(5, point_mul(0, in, place_scalar(bench, curve, key, false, 0), out, 0));
  check_point_mul(bench, curve, result, key, point, out, false);
}

// DECERR on a record write halts the ring, and a ring reset is the way out.
LZP_TEST(ring_halt_decerr_reset, 1208) {
  bench.check_completion_writes = false;
  boot(bench);
  bench.setup_ring(0);
  bench.setup_ring(3);
  bench.write(reg::IrqErrEn, 1u << 3);
  const lzp::RingState& ring = bench.model.rings[3];
  bench.memory.errors.push_back(
      ErrorRange{ring.cpl_base, ring.cpl_base + 16ull * ring.size(), lzp::RespDecErr, false, true});
  bench.submit(3, cheap_job(1));
  bench.pending.clear();
  bench.wait_until([&] { return (ring_status(bench, 3) & 8) != 0; }, 5000, "ring 3 STATUS.HALTED");
  bench.expect_read(reg::ring(3, reg::RStatus), (lzp::RespDecErr << 8) | 8, "halt cause", 0xFF08);
  bench.expect_read(reg::IrqErr, 1u << 3, "IRQ_ERR", 0xFFFF);
  bench.expect_read(reg::ring(3, reg::CplProd), 0, "CPL_PROD after a failed record write", 0xFFFF);
  bench.run(0, cheap_job(2));

  // the reset clears the halt, its cause and IRQ_ERR, and the ring runs again
  bench.memory.errors.clear();
  bench.write(reg::ring(3, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 3);
  bench.expect_read(reg::ring(3, reg::RStatus), 0, "ring STATUS after the reset", 0xFFFF0F0F);
  bench.expect_read(reg::IrqErr, 0, "IRQ_ERR after the reset", 0xFFFF);
  bench.setup_ring(3);
  auto result = bench.run(3, cheap_job(3));
  if (result.record.index != 0 || !result.record.phase) fail("first record after leaving the halt");
}

// =============================================================================
// Secure-port races
// =============================================================================

// A ring reset and a ZEROIZE write, each reaching a secure-port load after
// three beats. Both loads end ABORTED with the slot zeroized, and the slot
// takes a new load afterwards.
LZP_TEST(key_load_reset_and_zeroize, 1209) {
  boot(bench);
  bench.skey.gap_chance = 70;
  for (bool reset : {true, false}) {
    std::string what = reset ? "ring reset" : "zeroize";
    KeyLoad load{};
    load.slot = 33;
    load.ring = 4;
    for (int beat = 0; beat < lzp::KeyBeats; ++beat) load.beats[beat] = 0x3C3C000000000000ull + beat;
    bench.skey.start(load);
    bench.wait_until([&] { return bench.skey.beats_sent() >= 3; }, 2000, "three beats of a secure-port load");
    if (reset)
      bench.write(reg::ring(4, reg::RCtrl), reg::RingReset);
    else
      bench.write(reg::Zeroize, 33);
    bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "response to a load met by a " + what);
    if (bench.skey.last().status != lzp::SkeyAborted)
      fail("secure-port load met by a " + what + " answered " + std::to_string(bench.skey.last().status));
    if (reset) wait_ring_reset(bench, 4);
    bench.model.zeroize(33);
    bench.wait_slot_scrubbed(33);
    bench.check_slot_registers("after a load met by a " + what);
  }
  bench.skey.gap_chance = 0;
  bench.secure_load(5, 33, Bn(0x5151515151515151ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("after a new load of the slot");
}

// =============================================================================
// Dependent datapath operations
// =============================================================================

// Scalars whose ladders repeat one swap pattern, and operands loaded with no
// memory latency, so that dependent operations issue back to back from the
// first one after the loads. Every result is checked against OpenSSL.
LZP_TEST(dp_back_to_back_dependent, 1204) {
  const lzp::Curve& binary = lzp::Curve::named("sect163k1");
  const lzp::Curve& prime = lzp::Curve::named("secp256r1");
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 0, binary);
  bench.load_curve(0, 1, prime);
  bench.memory.read_latency = 0;
  bench.memory.write_latency = 0;

  auto ones = [](int bits) {
    Bn value;
    BN_set_bit(value.get(), bits);
    BN_sub_word(value.get(), 1);
    return value;
  };
  auto power = [](int bit) {
    Bn value;
    BN_set_bit(value.get(), bit);
    return value;
  };
  struct Job {
    int entry;
    const lzp::Curve* curve;
    Bn scalar;
  };
  std::vector<Job> jobs = {{0, &binary, Bn(1)},           {0, &binary, Bn(2)},
                           {0, &binary, Bn(3)},           {0, &binary, ones(162)},
                           {0, &binary, power(161)},      {1, &prime, ones(255)}};
  for (const auto& job : jobs) {
    lzp::Point point = subgroup_point(bench, *job.curve);
    uint64_t in = place_point(bench, *job.curve, point, false, 0);
    uint64_t scalar = place_scalar(bench, *job.curve, job.scalar, false, 0);
    uint64_t out = bench.alloc(2 * job.curve->field_bytes);
    auto result = bench.run(0, point_mul(job.entry, in, scalar, out, 0), 400000);
    check_point_mul(bench, *job.curve, result, job.scalar, point, out, false);
  }
}

}  // namespace tb
