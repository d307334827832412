// =============================================================================
// tests_faults.cpp : injected faults against the release check
// =============================================================================

#include <cstdio>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

// =============================================================================
// Injector
// =============================================================================

enum Target { RegFile = 0, Gf2mul = 1, Gfpmul = 2, Alu = 3 };

const char* target_name(int target) {
  static const char* names[] = {"register-file write", "binary multiplier result", "prime multiplier result",
                                "ALU result"};
  return names[target & 3];
}

constexpr uint32_t Never = 0xFFFFFFFFu;
constexpr int KeySlot = 12;
constexpr uint8_t Fill = 0xC3;

void arm(Bench& bench, int target, uint32_t index, int bit) {
  bench.dut->fault_target_i = static_cast<uint8_t>(target);
  bench.dut->fault_index_i = index;
  bench.dut->fault_bit_i = static_cast<uint16_t>(bit);
  bench.dut->fault_arm_i = 1;
}

// one edge with the injector disarmed clears its count
void disarm(Bench& bench) {
  bench.dut->fault_arm_i = 0;
  bench.step();
}

// =============================================================================
// Flow
// =============================================================================

struct FaultCase {
  const char* curve;  // nullptr for X25519
  uint8_t opcode;
  bool key_in_slot;   // POINT_MUL and X25519
  int target;
  int bit;
  int percent = 40;   // position of the first injection in the job's events
};

class FaultFlow {
 public:
  FaultFlow(Bench& bench, const FaultCase& setup) : bench_(bench), setup_(setup) {}

  void run() {
    boot(bench_);
    bench_.setup_ring(0);
    if (setup_.curve) {
      curve_ = &lzp::Curve::named(setup_.curve);
      bench_.load_curve(0, 0, *curve_);
    } else {
      lzp::Descriptor load;
      load.opcode = lzp::OpCurveLoad;
      load.in[0] = place_bytes(bench_, lzp::curve25519_block(), 0);
      if (bench_.run(0, load, 400000).record.status != lzp::StOk) fail("X25519 curve load refused");
    }
    uses_slot_ = setup_.opcode == lzp::OpEcdh || setup_.opcode == lzp::OpSign || setup_.opcode == lzp::OpKeygen ||
                 setup_.key_in_slot;

    // a clean job gives the number of events the job makes
    lzp::Descriptor desc = prepare();
    arm(bench_, setup_.target, Never, 0);
    bench_.run(0, desc);
    uint32_t total = bench_.dut->fault_count_o;
    disarm(bench_);
    if (total < 100) fail(std::string("only ") + std::to_string(total) + " events of the " + target_name(setup_.target) +
                          " counted in a whole job");

    // Injections in the main ladder. A corrupted value that never reaches
    // the result gives a correct OK, so the next event is tried, at most
    // four times.
    bool caught = false;
    for (int attempt = 0; attempt < 4 && !caught; ++attempt) {
      uint32_t index = static_cast<uint32_t>(uint64_t(total) * setup_.percent / 100) + 13 * attempt;
      caught = inject(index, total, setup_.bit + attempt);
    }
    if (!caught) fail("every injection left the result unchanged, so none tested the release check");

    // the next job of the ring runs normally
    desc = prepare();
    auto result = bench_.run(0, desc);
    if (result.record.status != lzp::StOk) fail("job after the FAULT ended " + std::string(lzp::status_name(result.record.status)));
  }

 private:
  int out_bytes() const {
    if (!curve_) return 32;
    if (setup_.opcode == lzp::OpEcdh) return curve_->field_bytes;
    if (setup_.opcode == lzp::OpSign) return 2 * curve_->scalar_bytes;
    return 2 * curve_->field_bytes;
  }

  Bn slot_key() {
    if (!curve_) {
      Bn key = random_bytes_scalar(bench_, 32);
      return key;
    }
    return random_scalar(bench_, curve_->n);
  }

  // operands, key and an output buffer filled with a known pattern
  lzp::Descriptor prepare() {
    if (uses_slot_) {
      const lzp::Slot& slot = bench_.model.slots[KeySlot];
      if (slot.state == lzp::SlotState::Scrubbing) bench_.wait_slot_scrubbed(KeySlot);
      bench_.key_window(0, KeySlot, slot_key(), lzp::KeyMeta::ec(0));
    }
    out_ = bench_.alloc(out_bytes(), 5);
    bench_.memory.write(out_, std::vector<uint8_t>(out_bytes(), Fill));

    lzp::Descriptor desc;
    desc.opcode = setup_.opcode;
    desc.curve = 0;
    desc.key_slot = KeySlot;
    desc.out[0] = out_;
    if (setup_.key_in_slot) desc.flags |= lzp::FlagKeyInSlot;
    switch (setup_.opcode) {
      case lzp::OpPointMul:
        desc.in[0] = place_point(bench_, *curve_, subgroup_point(bench_, *curve_), false, 3);
        if (!setup_.key_in_slot) desc.in[1] = place_scalar(bench_, *curve_, random_scalar(bench_, curve_->n), false, 7);
        break;
      case lzp::OpEcdh:
        desc.in[0] = place_point(bench_, *curve_, subgroup_point(bench_, *curve_), false, 0);
        break;
      case lzp::OpSign: {
        Bn digest = random_bytes_scalar(bench_, curve_->scalar_bytes);
        BN_mask_bits(digest.get(), curve_->n.bits());
        desc.in[0] = place_scalar(bench_, *curve_, digest, false, 1);
        break;
      }
      case lzp::OpX25519: {
        std::vector<uint8_t> u(32);
        for (auto& byte : u) byte = static_cast<uint8_t>(bench_.random.next());
        u[31] &= 0x7F;
        desc.in[0] = place_bytes(bench_, u, 2);
        if (!setup_.key_in_slot) desc.in[1] = place_bytes(bench_, slot_key().bytes(32, false), 9);
        break;
      }
      default:
        break;
    }
    return desc;
  }

  // One injection. True when the job ended with FAULT and every check passed,
  // false when the injection left the result correct.
  bool inject(uint32_t index, uint32_t total, int bit) {
    lzp::Descriptor desc = prepare();
    arm(bench_, setup_.target, index, bit);
    bench_.submit(0, desc);
    PendingJob& job = bench_.pending.back();
    lzp::Expected predicted = job.expected;
    job.expected.status_known = false;
    if (!predicted.key.is_zero()) bench_.secrets.push_back(predicted.key);
    auto result = bench_.wait_job(0);
    bool fired = bench_.dut->fault_done_o;
    int address = bench_.dut->fault_addr_o;
    disarm(bench_);
    if (!fired) fail("the injection at event " + std::to_string(index) + " never fired");

    std::string where = std::string(target_name(setup_.target)) + " " + std::to_string(index) + " of " +
                        std::to_string(total) + " (register " + std::to_string(address) + ", bit " +
                        std::to_string(bit) + ")";
    int status = result.record.status;
    if (status == lzp::StOk) {
      for (const auto& write : predicted.writes)
        if (bench_.memory.read(write.first, write.second.size()) != write.second)
          fail("OK with a wrong result after the injection at " + where);
      std::printf("fault: %s left the result correct\n", where.c_str());
      return false;
    }
    if (status != lzp::StFault)
      fail("injection at " + where + " ended " + lzp::status_name(status) + ", expected FAULT");
    std::printf("fault: %s gave FAULT after %u cycles\n", where.c_str(), result.record.cycles);

    // the output holds its old contents or zeros
    auto seen = bench_.memory.read(out_, out_bytes());
    for (size_t i = 0; i < seen.size(); ++i)
      if (seen[i] != Fill && seen[i] != 0)
        fail("output byte " + std::to_string(i) + " reads " + hex(seen[i]) + " after FAULT: " + bytes_hex(seen));
    for (const auto& entry : bench_.memory.engine_bytes())
      if (entry.first >= out_ && entry.first < out_ + out_bytes() && entry.second != 0)
        fail("engine wrote a nonzero output byte at " + hex(entry.first) + " in a job that ended FAULT");

    // The job's slot is zeroized. A slot left valid is reported at the end,
    // and zeroized here so that the rest of the case can run.
    if (uses_slot_) {
      bench_.model.zeroize(KeySlot);
      uint32_t valid = bench_.read(reg::SlotValidLo);
      if ((valid >> KeySlot) & 1) {
        defer("job's key slot still valid after FAULT", "slot " + std::to_string(KeySlot) + ", " +
                                                            lzp::status_name(status) + " of opcode " +
                                                            std::to_string(setup_.opcode));
        bench_.write(reg::Zeroize, KeySlot);
      }
      bench_.wait_slot_scrubbed(KeySlot);
    }
    bench_.check_slot_registers("after FAULT");

    // the zeroized slot lost its binding as well, so entry 0 can be loaded again
    if (uses_slot_) reload_entry();
    return true;
  }

  void reload_entry() {
    if (curve_) {
      bench_.load_curve(0, 0, *curve_);
      return;
    }
    lzp::Descriptor load;
    load.opcode = lzp::OpCurveLoad;
    load.in[0] = place_bytes(bench_, lzp::curve25519_block(), 0);
    bench_.submit(0, load);
    if (bench_.pending.back().expected.status != lzp::StOk) fail("harness: model refuses the X25519 reload after FAULT");
    bench_.wait_job(0, 400000);
  }

  Bench& bench_;
  FaultCase setup_;
  const lzp::Curve* curve_ = nullptr;
  bool uses_slot_ = false;
  uint64_t out_ = 0;
};

void fault_flow(Bench& bench, const FaultCase& setup) { FaultFlow(bench, setup).run(); }

// =============================================================================
// KEYGEN into another ring's slot
// =============================================================================

// Ring 0 runs KEYGEN naming a valid slot of ring 1. Without a fault the slot
// write is refused with KEY_ERROR. A fault ends the job with FAULT before the
// write, and the slot must stay valid and usable by ring 1.
void fault_keygen_foreign_slot(Bench& bench) {
  constexpr int Owner = 1;
  constexpr int Intruder = 0;
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot(bench);
  bench.setup_ring(Intruder);
  bench.setup_ring(Owner);
  bench.load_curve(Intruder, 0, curve);

  Bn owner_key = random_scalar(bench, curve.n);
  bench.key_window(Owner, KeySlot, owner_key, lzp::KeyMeta::ec(0));
  uint64_t out = bench.alloc(2 * curve.field_bytes, 5);

  // a clean KEYGEN gives the number of events and is refused at the write
  arm(bench, RegFile, Never, 0);
  auto clean = bench.run(Intruder, keygen(0, KeySlot, out, 0));
  uint32_t total = bench.dut->fault_count_o;
  disarm(bench);
  if (clean.record.status != lzp::StKeyError)
    fail("KEYGEN into another ring's slot ended " + std::string(lzp::status_name(clean.record.status)) +
         ", expected KEY_ERROR");
  if (total < 100) fail("only " + std::to_string(total) + " register-file events counted in a whole KEYGEN");

  bool caught = false;
  for (int attempt = 0; attempt < 4 && !caught; ++attempt) {
    uint32_t index = static_cast<uint32_t>(uint64_t(total) * 40 / 100) + 13 * attempt;
    arm(bench, RegFile, index, 3 + attempt);
    bench.submit(Intruder, keygen(0, KeySlot, out, 0));
    PendingJob& job = bench.pending.back();
    if (!job.expected.key.is_zero()) bench.secrets.push_back(job.expected.key);
    job.expected.status_known = false;
    auto result = bench.wait_job(Intruder);
    bool fired = bench.dut->fault_done_o;
    disarm(bench);
    if (!fired) fail("the injection at event " + std::to_string(index) + " never fired");
    int status = result.record.status;
    if (status == lzp::StKeyError) {
      std::printf("fault: register-file event %u left the result correct\n", index);
      continue;
    }
    if (status != lzp::StFault)
      fail("injection at event " + std::to_string(index) + " ended " + lzp::status_name(status) +
           ", expected FAULT");
    std::printf("fault: register-file event %u gave FAULT after %u cycles\n", index, result.record.cycles);
    caught = true;
  }
  if (!caught) fail("every injection left the result unchanged, so none tested the FAULT");

  // ring 1's slot is untouched
  if (bench.model.fault_zeroize(Intruder, KeySlot)) fail("model zeroized another ring's slot");
  uint32_t valid = bench.read(reg::SlotValidLo);
  uint32_t scrub = bench.read(reg::SlotScrubLo);
  if (!((valid >> KeySlot) & 1) || ((scrub >> KeySlot) & 1))
    fail("ring " + std::to_string(Owner) + "'s slot lost its key to a FAULT of ring " + std::to_string(Intruder));
  bench.check_slot_registers("after FAULT in another ring's KEYGEN");

  // ring 1 still uses its key
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t base = place_point(bench, curve, point, false, 3);
  uint64_t product = bench.alloc(2 * curve.field_bytes, 1);
  auto result = bench.run(Owner, point_mul(0, base, 0, product, lzp::FlagKeyInSlot, KeySlot));
  if (result.record.status != lzp::StOk)
    fail("ring " + std::to_string(Owner) + "'s job on its slot ended " + lzp::status_name(result.record.status));
  check_point_mul(bench, curve, result, owner_key, point, product, false);

  // and its binding, which still blocks a load of entry 0
  bench.load_curve(Intruder, 0, curve, lzp::StCurveError);
}

}  // namespace

// =============================================================================
// Cases
// =============================================================================

LZP_FAULT_TEST(fault_pmul_sect163k1, 1061) { fault_flow(bench, {"sect163k1", lzp::OpPointMul, true, RegFile, 5}); }

// Plain ECDH on a curve with h = 2 runs the order check of the peer point
// first, a ladder of its own, so the injection goes into the second ladder.
LZP_FAULT_TEST(fault_ecdh_sect163k1, 1062) { fault_flow(bench, {"sect163k1", lzp::OpEcdh, false, Gf2mul, 7, 75}); }
LZP_FAULT_TEST(fault_sign_sect163k1, 1063) { fault_flow(bench, {"sect163k1", lzp::OpSign, false, RegFile, 3}); }
LZP_FAULT_TEST(fault_keygen_sect163k1, 1064) { fault_flow(bench, {"sect163k1", lzp::OpKeygen, false, Gf2mul, 11}); }
LZP_FAULT_TEST(fault_keygen_foreign_slot, 1018) { fault_keygen_foreign_slot(bench); }

// The cases on P-256 and X25519 take about a million cycles together, so
// they run with the long cases and stay out of the coverage runs.
LZP_FAULT_LONG_TEST(fault_pmul_secp256r1, 1065) { fault_flow(bench, {"secp256r1", lzp::OpPointMul, false, Alu, 9}); }
LZP_FAULT_LONG_TEST(fault_ecdh_secp256r1, 1066) { fault_flow(bench, {"secp256r1", lzp::OpEcdh, false, Gfpmul, 4}); }
LZP_FAULT_LONG_TEST(fault_sign_secp256r1, 1007) { fault_flow(bench, {"secp256r1", lzp::OpSign, false, RegFile, 6}); }
LZP_FAULT_LONG_TEST(fault_keygen_secp256r1, 1008) { fault_flow(bench, {"secp256r1", lzp::OpKeygen, false, RegFile, 2}); }
LZP_FAULT_LONG_TEST(fault_x25519_slot, 1009) { fault_flow(bench, {nullptr, lzp::OpX25519, true, Gfpmul, 8}); }
LZP_FAULT_LONG_TEST(fault_x25519_memory, 1010) { fault_flow(bench, {nullptr, lzp::OpX25519, false, RegFile, 10}); }

}  // namespace tb
