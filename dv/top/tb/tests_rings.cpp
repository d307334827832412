// =============================================================================
// tests_rings.cpp : ring arbitration, coalescing, abort, reset and quiesce
// =============================================================================

#include <algorithm>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

int ring_of_completion(const Bench& bench, const WriteRecord& write) {
  for (int ring = 0; ring < lzp::NumRings; ++ring) {
    const lzp::RingState& state = bench.model.rings[ring];
    if (state.log2size && write.begin >= state.cpl_base && write.begin < state.cpl_base + 16ull * state.size())
      return ring;
  }
  return -1;
}

}  // namespace

LZP_TEST(ring_wrr_order, 601) {
  boot(bench);
  bench.setup_ring(0);
  bench.run(0, cheap_job(0));

  const int rings[] = {1, 3, 5};
  const int weights[] = {1, 0, 2};
  const int jobs[] = {6, 5, 7};
  for (int i = 0; i < 3; ++i) bench.setup_ring(rings[i], 4, weights[i]);

  // hold dispatch while every doorbell is written
  bench.write(reg::Ctrl, 1);
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusQuiesced) != 0; }, 5000, "QUIESCED");
  size_t log_start = bench.memory.write_log.size();
  for (int i = 0; i < 3; ++i)
    for (int j = 0; j < jobs[i]; ++j) bench.submit(rings[i], cheap_job(0x100 * rings[i] + j));
  bench.write(reg::Ctrl, 0);

  // grant order of the weighted round-robin
  std::vector<int> expected;
  int remaining[3] = {jobs[0], jobs[1], jobs[2]};
  int last = 0;
  int streak = 0;
  int total = jobs[0] + jobs[1] + jobs[2];
  while (static_cast<int>(expected.size()) < total) {
    int chosen = -1;
    for (int i = 0; i < 3; ++i)
      if (rings[i] == last && remaining[i] && streak < weights[i] + 1) chosen = i;
    if (chosen < 0) {
      for (int offset = 1; offset <= lzp::NumRings && chosen < 0; ++offset) {
        int candidate = (last + offset) % lzp::NumRings;
        for (int i = 0; i < 3; ++i)
          if (rings[i] == candidate && remaining[i]) chosen = i;
      }
      streak = 0;
    }
    expected.push_back(rings[chosen]);
    --remaining[chosen];
    last = rings[chosen];
    ++streak;
  }

  for (int i = 0; i < total; ++i) {
    int ring = expected[i];
    bench.wait_job(ring, 20000);
  }
  std::vector<int> seen;
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i) {
    int ring = ring_of_completion(bench, bench.memory.write_log[i]);
    if (ring >= 0) seen.push_back(ring);
  }
  if (seen != expected) {
    std::string text = "completion order";
    for (int ring : seen) text += " " + std::to_string(ring);
    text += ", expected";
    for (int ring : expected) text += " " + std::to_string(ring);
    fail(text);
  }
}

LZP_TEST(ring_coalescing, 602) {
  boot(bench);
  bench.setup_ring(2);
  bench.write(reg::IrqEnable, 1u << 2);
  bench.write(reg::ring(2, reg::CoalCnt), 3);

  // count of three
  for (int i = 0; i < 2; ++i) bench.run(2, cheap_job(i));
  bench.step(20);
  bench.expect_read(reg::IrqCause, 0, "IRQ_CAUSE below the count", 0xFFFF);
  bench.expect_read(reg::ring(2, reg::RStatus), 2u << 16, "unsignalled completions", 0xFFFF0000);
  if (bench.dut->irq_o) fail("irq_o raised below the count");
  bench.run(2, cheap_job(2));
  bench.step(20);
  bench.expect_read(reg::IrqCause, 1u << 2, "IRQ_CAUSE at the count", 0xFFFF);
  bench.cover(cover::CoalesceCount);
  bench.expect_read(reg::ring(2, reg::RStatus), 0, "unsignalled completions cleared", 0xFFFF0000);
  if (!bench.dut->irq_o) fail("irq_o low with an enabled cause");
  bench.write(reg::IrqCause, 1u << 2);
  bench.step(4);
  bench.expect_read(reg::IrqCause, 0, "IRQ_CAUSE after W1C", 0xFFFF);
  if (bench.dut->irq_o) fail("irq_o high after the cause was cleared");

  // timeout of 400 cycles with a count that is not reached
  bench.write(reg::ring(2, reg::CoalCnt), 8);
  bench.write(reg::ring(2, reg::CoalTmo), 400);
  // cause set at the 400th edge after the record's B handshake
  auto result = bench.run(2, cheap_job(3));
  bench.wait_until([&] { return bench.cycle() >= result.completion_cycle + 394; }, 1000, "delay");
  bench.expect_read(reg::IrqCause, 0, "IRQ_CAUSE before the timeout", 0xFFFF);
  bench.wait_until([&] { return bench.cycle() >= result.completion_cycle + 402; }, 1000, "delay");
  bench.expect_read(reg::IrqCause, 1u << 2, "IRQ_CAUSE after the timeout", 0xFFFF);
  bench.cover(cover::CoalesceTimeout);
  bench.write(reg::IrqCause, 1u << 2);

  // count zero acts as one, and a disabled cause leaves irq_o low
  bench.write(reg::ring(2, reg::CoalTmo), 0);
  bench.write(reg::ring(2, reg::CoalCnt), 0);
  bench.write(reg::IrqEnable, 0);
  bench.run(2, cheap_job(4));
  bench.step(20);
  bench.expect_read(reg::IrqCause, 1u << 2, "IRQ_CAUSE with count zero", 0xFFFF);
  if (bench.dut->irq_o) fail("irq_o high with the cause disabled");
}

LZP_TEST(ring_cpl_full, 603) {
  bench.auto_consume = false;
  boot(bench);
  bench.setup_ring(0, 1);
  bench.run(0, cheap_job(0));
  bench.run(0, cheap_job(1));

  // no free completion entry, so the third descriptor must wait
  size_t log_start = bench.memory.write_log.size();
  size_t read_start = bench.memory.read_log.size();
  bench.submit(0, cheap_job(2));
  bench.step(3000);
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
    if (ring_of_completion(bench, bench.memory.write_log[i]) == 0) fail("completion written into a full ring");
  if (bench.memory.read_log.size() != read_start) fail("descriptor fetched without a free completion entry");
  bench.expect_read(reg::ring(0, reg::Cons), 2, "CONS with a full completion ring", 0xFFFF);

  // freeing one entry lets it complete, with the phase of the second pass
  bench.write(reg::ring(0, reg::CplCons), 1);
  auto result = bench.wait_job(0, 20000);
  if (result.record.phase) fail("second pass record has phase 1");
  bench.write(reg::ring(0, reg::CplCons), 3);
  bench.run(0, cheap_job(3));
}

LZP_TEST(ring_abort, 604) {
  bench.auto_consume = false;
  boot(bench);
  bench.setup_ring(0);
  bench.setup_ring(4, 1);
  bench.run(4, cheap_job(0));
  bench.run(4, cheap_job(1));
  bench.submit(4, cheap_job(2));
  bench.submit(4, cheap_job(3));
  size_t read_start = bench.memory.read_log.size();

  // abort with a full completion ring, snapshot at index 4
  bench.write(reg::ring(4, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  bench.step(50);
  uint32_t status = ring_status(bench, 4);
  if (!(status & 2)) fail("ring STATUS.ABORTING not set during the flush, STATUS " + hex(status));
  bench.expect_read(reg::ring(4, reg::RCtrl), reg::RingAbort, "CTRL.ABORT while running", reg::RingAbort);

  // ring 0 is still served during the flush
  bench.run(0, cheap_job(0x40));
  for (auto& job : bench.pending)
    if (job.ring == 4) job.expected.status = lzp::StAborted;

  bench.write(reg::ring(4, reg::CplCons), 1);
  bench.wait_job(4, 20000);

  // a doorbell during the flush, into the entry that CONS has passed, is not
  // flushed
  bench.submit(4, cheap_job(4));
  bench.write(reg::ring(4, reg::CplCons), 2);
  bench.wait_job(4, 20000);
  bench.wait_until([&] { return (ring_status(bench, 4) & 3) == 0; }, 5000, "abort to finish and disable the ring");
  bench.expect_read(reg::ring(4, reg::Cons), 4, "CONS at the snapshot", 0xFFFF);
  bench.expect_read(reg::ring(4, reg::RCtrl), 0, "CTRL.ABORT done", reg::RingAbort | reg::RingEnable);
  for (size_t i = read_start; i < bench.memory.read_log.size(); ++i) {
    const ReadRecord& read = bench.memory.read_log[i];
    const lzp::RingState& ring = bench.model.rings[4];
    if (read.begin >= ring.desc_base && read.begin < ring.desc_base + 64ull * ring.size())
      fail("flushed descriptor was fetched");
  }

  // re-enabled, the descriptor rung during the flush runs
  bench.write(reg::ring(4, reg::CplCons), 4);
  bench.write(reg::ring(4, reg::RCtrl), reg::RingEnable);
  bench.wait_job(4, 20000);
}

// Abort of a ring whose job is running, with two more of its descriptors
// queued and a job of another ring waiting.
LZP_TEST(ring_abort_running, 610) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.setup_ring(2);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  for (int i = 0; i < 3; ++i) bench.submit(2, point_mul(0, in, scalar, bench.alloc(2 * curve.field_bytes), 0));
  bench.submit(0, point_mul(0, in, scalar, bench.alloc(2 * curve.field_bytes), 0));
  bench.step(1000);

  bench.write(reg::ring(2, reg::RCtrl), reg::RingAbort);
  for (auto& job : bench.pending)
    if (job.ring == 2) {
      job.expected.status = lzp::StAborted;
      job.expected.writes.clear();
      job.expected.entropy_words = -1;
    }
  auto result = bench.wait_job(2, 20000);
  if (result.record.cycles == 0) fail("the running job's ABORTED record has a zero count");
  bench.wait_job(2, 20000);
  bench.wait_job(2, 20000);
  bench.wait_job(0, 20000);
  bench.wait_until([&] { return (ring_status(bench, 2) & 3) == 0; }, 5000, "abort to finish");
  bench.expect_read(reg::ring(2, reg::Cons), 3, "CONS after the abort", 0xFFFF);
}

LZP_TEST(ring_abort_idle, 611) {
  boot(bench);
  bench.setup_ring(7);
  bench.run(7, cheap_job(0));
  bench.write(reg::ring(7, reg::RCtrl), reg::RingAbort);
  bench.wait_until([&] { return (ring_status(bench, 7) & 3) == 0; }, 2000, "abort of an idle ring to finish");
  bench.expect_read(reg::ring(7, reg::Cons), 1, "CONS after an idle abort", 0xFFFF);
  bench.expect_read(reg::ring(7, reg::CplProd), 1, "CPL_PROD after an idle abort", 0xFFFF);
  bench.write(reg::ring(7, reg::RCtrl), reg::RingEnable);
  bench.run(7, cheap_job(1));
}

LZP_TEST(ring_disable_enable, 612) {
  boot(bench);
  bench.setup_ring(8);
  bench.run(8, cheap_job(0));
  bench.write(reg::ring(8, reg::RCtrl), 0);
  size_t reads = bench.memory.read_log.size();
  bench.submit(8, cheap_job(1));
  bench.submit(8, cheap_job(2));
  bench.step(1000);
  if (bench.memory.read_log.size() != reads) fail("disabled ring fetched a descriptor");
  bench.expect_read(reg::ring(8, reg::RStatus), 0, "STATUS.ENABLED of a disabled ring", 1);
  bench.write(reg::ring(8, reg::RCtrl), reg::RingEnable);
  bench.wait_job(8, 5000);
  bench.wait_job(8, 5000);
}

LZP_TEST(ring_reset, 605) {
  bench.auto_consume = false;
  boot(bench);
  bench.setup_ring(5, 1);
  bench.key_window(5, 20, Bn(0x1234567890ABCDEFull), lzp::KeyMeta::ec(0));
  bench.key_window(5, 21, Bn(0x2234567890ABCDEFull), lzp::KeyMeta::ec(0));
  bench.key_window(6, 22, Bn(0x3234567890ABCDEFull), lzp::KeyMeta::ec(0));
  bench.run(5, cheap_job(0));
  bench.run(5, cheap_job(1));
  bench.submit(5, cheap_job(2));
  bench.pending.clear();
  size_t log_start = bench.memory.write_log.size();

  bench.write(reg::ring(5, reg::RCtrl), reg::RingReset);
  bench.wait_until([&] { return (bench.read(reg::ring(5, reg::RCtrl)) & reg::RingReset) == 0; }, 5000,
                   "ring reset to finish");
  for (uint32_t offset : {reg::Cons, reg::CplProd})
    bench.expect_read(reg::ring(5, offset), 0, "engine index after ring reset", 0xFFFF);
  bench.expect_read(reg::ring(5, reg::RStatus), 0, "ring STATUS after ring reset", 0xFFFF000E);

  // the ring's own slots are zeroized, another ring's slot is kept
  bench.model.zeroize(20);
  bench.model.zeroize(21);
  bench.wait_slot_scrubbed(20);
  bench.wait_slot_scrubbed(21);
  bench.check_slot_registers("after ring reset");
  bench.step(1000);
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
    if (ring_of_completion(bench, bench.memory.write_log[i]) == 5) fail("completion written after ring reset");

  // software's indices are cleared as well
  for (uint32_t offset : {reg::Prod, reg::CplCons})
    bench.expect_read(reg::ring(5, offset), 0, "software index after ring reset", 0xFFFF);

  // the ring starts over
  bench.setup_ring(5, 1);
  auto result = bench.run(5, cheap_job(3));
  if (result.record.index != 0 || !result.record.phase) fail("first record after ring reset");
}

LZP_TEST(ring_cpl_write_error, 607) {
  bench.check_completion_writes = false;
  boot(bench);
  bench.setup_ring(0);
  bench.setup_ring(3);
  bench.write(reg::IrqErrEn, 1u << 3);

  // completion record write answered SLVERR halts ring 3 only
  const lzp::RingState& ring = bench.model.rings[3];
  bench.memory.errors.push_back(ErrorRange{ring.cpl_base, ring.cpl_base + 16, lzp::RespSlvErr, false, true});
  bench.submit(3, cheap_job(1));
  bench.pending.clear();
  bench.wait_until([&] { return (ring_status(bench, 3) & 8) != 0; }, 5000, "ring 3 STATUS.HALTED");
  bench.expect_read(reg::ring(3, reg::RStatus), (lzp::RespSlvErr << 8) | 8, "halt cause", 0xFF08);
  bench.expect_read(reg::IrqErr, 1u << 3, "IRQ_ERR", 0xFFFF);
  bench.step(4);
  if (!bench.dut->irq_o) fail("irq_o low with an enabled ring error");
  bench.expect_read(reg::ring(3, reg::CplProd), 0, "CPL_PROD after a failed record write", 0xFFFF);

  // further doorbells on the halted ring are not served, ring 0 is
  bench.memory.errors.clear();
  size_t log_start = bench.memory.write_log.size();
  bench.model.rings[3].prod++;
  bench.memory.write(ring.desc_addr(1), cheap_job(2).encode());
  bench.write(reg::ring(3, reg::Prod), bench.model.rings[3].prod);
  bench.run(0, cheap_job(3));
  bench.step(500);
  for (size_t i = log_start; i < bench.memory.write_log.size(); ++i)
    if (bench.memory.write_log[i].begin >= ring.cpl_base && bench.memory.write_log[i].begin < ring.cpl_base + 256)
      fail("halted ring wrote a completion");
}

// Ring reset meeting a completion write whose response is pending, then a
// descriptor fetch in flight. Late responses move no index and install nothing.
LZP_TEST(ring_reset_in_flight, 609) {
  bench.check_completion_writes = false;
  boot(bench);
  bench.setup_ring(5, 2);
  bench.setup_ring(0);
  const lzp::RingState& ring = bench.model.rings[5];

  // completion record written, its response held back
  bench.memory.write_latency = 300;
  bench.submit(5, cheap_job(1));
  bench.pending.clear();
  bench.wait_until(
      [&] {
        for (const auto& write : bench.memory.write_log)
          if (write.begin >= ring.cpl_base && write.begin < ring.cpl_base + 64) return true;
        return false;
      },
      2000, "completion write of ring 5");
  bench.write(reg::ring(5, reg::RCtrl), reg::RingReset);
  bench.expect_read(reg::ring(5, reg::RCtrl), reg::RingReset, "CTRL.RESET while a response is pending", reg::RingReset);
  bench.wait_until([&] { return (bench.read(reg::ring(5, reg::RCtrl)) & reg::RingReset) == 0; }, 2000,
                   "ring reset to finish");
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(5, offset), 0, "index after a reset with a late completion response", 0xFFFF);
  bench.expect_read(reg::ring(5, reg::RStatus), 0, "ring STATUS after the reset", 0xFFFF000F);
  bench.memory.write_latency = 10;

  // descriptor fetch in flight
  bench.setup_ring(5, 2);
  bench.memory.read_latency = 300;
  size_t reads = bench.memory.read_log.size();
  bench.submit(5, cheap_job(2));
  bench.pending.clear();
  bench.wait_until([&] { return bench.memory.read_log.size() > reads; }, 2000, "descriptor fetch of ring 5");
  size_t writes = bench.memory.write_log.size();
  bench.write(reg::ring(5, reg::RCtrl), reg::RingReset);
  bench.wait_until([&] { return (bench.read(reg::ring(5, reg::RCtrl)) & reg::RingReset) == 0; }, 2000,
                   "ring reset to finish");
  bench.memory.read_latency = 10;
  bench.step(500);
  for (size_t i = writes; i < bench.memory.write_log.size(); ++i)
    if (bench.memory.write_log[i].begin >= ring.cpl_base && bench.memory.write_log[i].begin < ring.cpl_base + 64)
      fail("the discarded descriptor completed");
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(5, offset), 0, "index after a reset with a fetch in flight", 0xFFFF);

  // both rings work afterwards
  bench.run(0, cheap_job(3));
  bench.setup_ring(5, 2);
  auto result = bench.run(5, cheap_job(4));
  if (result.record.index != 0 || !result.record.phase) fail("first record after the ring reset");
}

// A doorbell behind CONS, back over posted descriptors or past the free
// entries is refused with SLVERR and leaves PROD, so the ring never fetches
// an entry that was not posted.
LZP_TEST(ring_prod_rule, 613) {
  constexpr int Ring = 1;
  boot(bench);
  bench.setup_ring(Ring, 2, 0, false);
  lzp::RingState& state = bench.model.rings[Ring];

  auto doorbell = [&](uint16_t value, bool accepted, const std::string& what) {
    uint16_t prod = static_cast<uint16_t>(bench.read(reg::ring(Ring, reg::Prod)));
    uint16_t cons = static_cast<uint16_t>(bench.read(reg::ring(Ring, reg::Cons)));
    if (lzp::doorbell_accepted(state.log2size, prod, cons, value) != accepted)
      fail("harness: the model judges the doorbell " + what + " otherwise");
    int response = bench.write(reg::ring(Ring, reg::Prod), value);
    if (response != (accepted ? lzp::RespOkay : lzp::RespSlvErr))
      fail("doorbell " + what + " (PROD " + std::to_string(prod) + ", CONS " + std::to_string(cons) + ", write " +
           std::to_string(value) + ") got response " + std::to_string(response));
    bench.expect_read(reg::ring(Ring, reg::Prod), accepted ? value : prod, "PROD after the doorbell " + what);
  };
  auto enable = [&](bool on) {
    state.enabled = on;
    bench.write(reg::ring(Ring, reg::RCtrl), on ? reg::RingEnable : 0);
  };

  // two posted descriptors on a disabled ring of 4 entries
  for (int job = 0; job < 2; ++job) bench.submit(Ring, cheap_job(0x6130 + job));
  doorbell(1, false, "back over a posted descriptor");
  doorbell(0xFFFF, false, "behind CONS");
  doorbell(5, false, "past the free entries");
  doorbell(2, true, "of the same value");
  enable(true);
  for (int job = 0; job < 2; ++job) bench.wait_job(Ring);

  // CONS = PROD = 2
  doorbell(1, false, "behind CONS after the ring drained");
  doorbell(0x8002, false, "half the index space ahead");
  doorbell(7, false, "one past the free entries");

  // a full ring is accepted, one more is not
  enable(false);
  for (int job = 0; job < 4; ++job) bench.submit(Ring, cheap_job(0x6140 + job));
  doorbell(7, false, "one past a full ring");
  enable(true);
  for (int job = 0; job < 4; ++job) bench.wait_job(Ring);

  // nothing was fetched beyond the posted entries
  bench.step(200);
  bench.expect_read(reg::ring(Ring, reg::Cons), 6, "CONS after the posted descriptors");
  bench.expect_read(reg::ring(Ring, reg::CplProd), 6, "CPL_PROD after the posted descriptors");
  bench.expect_read(reg::Status, reg::StatusIdle | reg::StatusScrubDone, "STATUS after the posted descriptors");
}

LZP_TEST(ring_quiesce, 606) {
  boot(bench);
  bench.setup_ring(0);
  bench.write(reg::Ctrl, 1);
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusQuiesced) != 0; }, 5000, "QUIESCED");
  bench.expect_read(reg::Status, reg::StatusQuiesced | reg::StatusIdle, "STATUS while quiesced",
                    reg::StatusQuiesced | reg::StatusIdle);
  size_t read_start = bench.memory.read_log.size();
  bench.submit(0, cheap_job(0));
  bench.step(2000);
  if (bench.memory.read_log.size() != read_start) fail("descriptor fetched while quiesced");
  bench.write(reg::Ctrl, 0);
  bench.wait_job(0, 20000);
  bench.expect_read(reg::Status, reg::StatusIdle, "STATUS after quiesce ends", reg::StatusQuiesced | reg::StatusIdle);
}

}  // namespace tb
