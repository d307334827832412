// =============================================================================
// tests_hazards.cpp : stops meeting a result store, a draw or a record
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstring>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t RingEnabled   = 1u << 0;
constexpr uint32_t RingAborting  = 1u << 1;
constexpr uint32_t RingHalted    = 1u << 3;
constexpr int      StoreId       = 2;
constexpr int      RecordId      = 3;

// =============================================================================
// Ring helpers
// =============================================================================

size_t ring_writes(const Bench& bench, int ring, size_t from) {
  size_t count = 0;
  for (size_t i = from; i < bench.memory.write_log.size(); ++i)
    count += in_cpl_ring(bench, ring, bench.memory.write_log[i]);
  return count;
}

// Record writes that no job waits for, such as the one that halts a ring.
void claim_ring_writes(Bench& bench, int ring, size_t from) {
  for (size_t i = from; i < bench.memory.write_log.size(); ++i)
    if (in_cpl_ring(bench, ring, bench.memory.write_log[i])) bench.claimed_writes.insert(i);
}

// Software clears the phase bytes before a reset ring is enabled again.
void clear_phases(Bench& bench, int ring) {
  const lzp::RingState& state = bench.model.rings[ring];
  for (uint32_t entry = 0; entry < state.size(); ++entry) {
    uint64_t address = state.cpl_base + 16ull * entry + 3;
    bench.memory.set_byte(address, bench.memory.byte(address) & 0x7F);
  }
}

// A ring reset with the model following it: the ring's valid and loading
// slots are zeroized in the edge of the write, and the ring set up again.
void reset_ring(Bench& bench, int ring, int log2size) {
  std::vector<int> slots;
  for (int slot = 0; slot < lzp::NumSlots; ++slot) {
    const lzp::Slot& entry = bench.model.slots[slot];
    bool held = entry.state == lzp::SlotState::Valid || entry.state == lzp::SlotState::Loading;
    if (held && entry.owner == ring) {
      bench.model.zeroize(slot);
      slots.push_back(slot);
    }
  }
  bench.write(reg::ring(ring, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, ring);
  for (int slot : slots) bench.wait_slot_scrubbed(slot);
  clear_phases(bench, ring);
  bench.setup_ring(ring, log2size);
}

void expect_indices_zero(Bench& bench, int ring, const std::string& what) {
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(ring, offset), 0, what + ", ring index at offset " + hex(offset), 0xFFFF);
}

// After a failed step the engine is brought back to a known state, so that
// the next step is judged on its own: entropy and memory back to normal, the
// engine idle, and the ring reset with the model following.
void recover(Bench& bench, int ring, int log2size, size_t log_from) {
  bench.entropy.stopped = false;
  bench.entropy.stop_at = UINT64_MAX;
  bench.entropy.offer_cycle = UINT64_MAX;
  bench.memory.errors.clear();
  bench.memory.write_latency = 10;
  bench.memory.aw_stall = 0;
  bench.memory.w_stall = 0;
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusIdle) != 0; }, 200000,
                   "IDLE while recovering from a failed step");
  bench.pending.clear();
  reset_ring(bench, ring, log2size);
  claim_ring_writes(bench, ring, log_from);
  bench.model.entropy_used = bench.entropy.consumed;
}

// =============================================================================
// Zeroization during a result store
// =============================================================================

// Where the ZEROIZE write's edge falls against the job's result store.
enum class Moment { BeforeAw, AwBeforeW, BeatHeld, BeforeBeat, BeatPresented, BeatTaken, AfterLastBeat, BeforeB };

struct StorePoint {
  Moment moment;
  int value;  // cycles before the AW, or the beat

  std::string label() const {
    switch (moment) {
      case Moment::BeforeAw: return std::to_string(value) + (value == 1 ? " cycle" : " cycles") + " before the AW";
      case Moment::AwBeforeW: return "between the AW and the first W beat";
      case Moment::BeatHeld: return "while W beat " + std::to_string(value) + " is held after its first cycle";
      case Moment::BeforeBeat:
        return "between W beats " + std::to_string(value - 1) + " and " + std::to_string(value) + ", on no beat";
      case Moment::BeatPresented: return "as W beat " + std::to_string(value) + " is first presented";
      case Moment::BeatTaken: return "as stalled W beat " + std::to_string(value) + " is taken";
      case Moment::AfterLastBeat: return "just after the last W beat";
      case Moment::BeforeB: return "just before the B response";
    }
    return "";
  }
};

// The store of one job as the memory port saw it.
struct StoreTrace {
  std::vector<size_t> bursts;  // write log entries
  std::vector<size_t> beats;   // W beats
  uint64_t first_aw = UINT64_MAX;
  uint64_t last_response = 0;

  StoreTrace(const Bench& bench, size_t log_from, size_t beat_from) {
    const AxiMemory& memory = bench.memory;
    for (size_t i = log_from; i < memory.write_log.size(); ++i) {
      if (memory.write_log[i].id != StoreId) continue;
      bursts.push_back(i);
      first_aw = std::min(first_aw, memory.write_log[i].present_cycle);
      last_response = std::max(last_response, memory.write_log[i].response_cycle);
    }
    for (size_t i = beat_from; i < memory.write_beats.size(); ++i)
      if (memory.write_beats[i].id == StoreId) beats.push_back(i);
  }

  std::string text(const Bench& bench) const {
    std::string out = "AW";
    for (size_t index : bursts) {
      const WriteRecord& burst = bench.memory.write_log[index];
      out += " " + std::to_string(burst.present_cycle) + "/" + std::to_string(burst.accept_cycle);
    }
    out += ", W";
    for (size_t index : beats) {
      const WriteBeat& beat = bench.memory.write_beats[index];
      char text[48];
      std::snprintf(text, sizeof text, " %llu/%llu:%04x", static_cast<unsigned long long>(beat.present_cycle),
                    static_cast<unsigned long long>(beat.accept_cycle), beat.strobe);
      out += text;
    }
    return out + ", B " + std::to_string(last_response);
  }
};

// A sect163k1 ECDH or SIGN on ring 0 with its key in slot 20, stored at an
// odd address so that the store takes several beats. Each point zeroizes
// slot 20 at its moment and is followed on the ring by the same program on
// slot 21, which must end OK with the model's result.
class StoreSweep {
 public:
  static constexpr int Ring = 0;
  static constexpr int Target = 20;
  static constexpr int Other = 21;

  StoreSweep(Bench& bench, uint8_t opcode, uint32_t w_stall)
      : bench_(bench), curve_(lzp::Curve::named("sect163k1")), opcode_(opcode), w_stall_(w_stall) {
    boot_with_curve(bench_, curve_);
    bench_.memory.write_latency = 40;
    bench_.memory.w_stall = w_stall_;
    peer_ = subgroup_point(bench_, curve_);
    peer_address_ = place_point(bench_, curve_, peer_, false, 0);
    digest_ = random_digest(bench_, curve_);
    digest_address_ = place_scalar(bench_, curve_, digest_, false, 0);
    other_key_ = random_scalar(bench_, curve_.n);
    bench_.key_window(Ring, Other, other_key_, lzp::KeyMeta::ec(0));
    calibrate();
  }

  std::vector<StorePoint> points() const {
    std::vector<StorePoint> list;
    if (!w_stall_) list.push_back({Moment::BeforeAw, 40});
    list.push_back({Moment::BeforeAw, 1});
    list.push_back(w_stall_ ? StorePoint{Moment::BeatHeld, 0} : StorePoint{Moment::AwBeforeW, 0});
    for (int beat = 0; beat < beats_; ++beat) {
      if (beat && beat_gap_[beat]) list.push_back({Moment::BeforeBeat, beat});
      list.push_back({Moment::BeatPresented, beat});
      if (w_stall_) list.push_back({Moment::BeatTaken, beat});
    }
    list.push_back({Moment::AfterLastBeat, 0});
    list.push_back({Moment::BeforeB, 0});
    return list;
  }

  // each point is judged on its own, and a failed one is recovered from
  void sweep() {
    for (const StorePoint& point : points()) {
      size_t log_from = bench_.memory.write_log.size();
      try {
        run(point);
      } catch (const TestFailure& failure) {
        defer(name() + " zeroized " + point.label(), failure.message);
        std::printf("%s zeroized %s: FAILED, %s\n", name().c_str(), point.label().c_str(), failure.message.c_str());
        recover(bench_, Ring, 4, log_from);
        bench_.memory.write_latency = 40;
        bench_.memory.w_stall = w_stall_;
        bench_.key_window(Ring, Other, other_key_, lzp::KeyMeta::ec(0));
      }
    }
  }

  // The same program on slot 21 while slot 20 is zeroized during its store
  // changes nothing.
  void other_slot(const StorePoint& point) {
    std::string label = name() + " with slot 20 zeroized " + point.label();
    bench_.key_window(Ring, Target, random_scalar(bench_, curve_.n), lzp::KeyMeta::ec(0));
    uint64_t out = bench_.alloc(result_bytes(), misalign());
    size_t log_from = bench_.memory.write_log.size();
    size_t beat_from = bench_.memory.write_beats.size();
    bench_.submit(Ring, job(Other, out));
    uint64_t doorbell = bench_.last_write_edge();
    if (!wait_for(point, doorbell, beat_from, log_from))
      fail("harness: " + label + " could not be reached");
    bench_.model.zeroize(Target);
    bench_.write(reg::Zeroize, Target);
    JobResult result = bench_.wait_job(Ring, 40000);
    check(result, other_key_, out);
    bench_.wait_slot_scrubbed(Target);
    bench_.check_slot_registers(label);
    std::printf("%s: OK, %s\n", label.c_str(), StoreTrace(bench_, log_from, beat_from).text(bench_).c_str());
  }

 private:
  std::string name() const { return opcode_ == lzp::OpEcdh ? "ECDH" : "SIGN"; }
  int result_bytes() const { return opcode_ == lzp::OpEcdh ? curve_.field_bytes : 2 * curve_.scalar_bytes; }
  int misalign() const { return opcode_ == lzp::OpEcdh ? 13 : 7; }

  lzp::Descriptor job(int slot, uint64_t out) const {
    return opcode_ == lzp::OpEcdh ? ecdh(0, peer_address_, out, 0, slot) : sign(0, slot, digest_address_, out, 0);
  }

  // a job that ran to its end, against OpenSSL as well as the model
  void check(const JobResult& result, const Bn& key, uint64_t out) {
    if (opcode_ == lzp::OpEcdh) {
      check_ecdh(bench_, curve_, result, key, peer_, false, out, false);
      return;
    }
    int S = curve_.scalar_bytes;
    auto raw = bench_.memory.read(out, 2 * S);
    Bn r = Bn::from_bytes(raw.data(), S, false);
    Bn s = Bn::from_bytes(raw.data() + S, S, false);
    if (!openssl_verify(curve_, curve_.openssl_mul(key, curve_.generator()), digest_, r, s))
      fail("SIGN gave a signature that OpenSSL rejects");
  }

  // One job alone on the idle engine gives the time from the doorbell's edge
  // to the store's first AW, which is fixed for these programs, and the beats.
  void calibrate() {
    uint64_t out = bench_.alloc(result_bytes(), misalign());
    size_t log_from = bench_.memory.write_log.size();
    size_t beat_from = bench_.memory.write_beats.size();
    bench_.submit(Ring, job(Other, out));
    uint64_t doorbell = bench_.last_write_edge();
    JobResult result = bench_.wait_job(Ring, 40000);
    check(result, other_key_, out);
    StoreTrace trace(bench_, log_from, beat_from);
    if (trace.bursts.empty() || trace.beats.size() < 2)
      fail("harness: the calibration job stored fewer than two beats");
    aw_offset_ = trace.first_aw - doorbell;
    beats_ = static_cast<int>(trace.beats.size());
    for (int beat = 0; beat < beats_; ++beat) {
      const WriteBeat& current = bench_.memory.write_beats[trace.beats[beat]];
      beat_offset_.push_back(current.present_cycle - trace.first_aw);
      uint64_t previous = beat ? bench_.memory.write_beats[trace.beats[beat - 1]].accept_cycle : 0;
      beat_gap_.push_back(beat && current.present_cycle > previous + 1);
    }
    std::printf("%s store, W stall %u: first AW %llu cycles after the doorbell, %s\n", name().c_str(), w_stall_,
                static_cast<unsigned long long>(aw_offset_), trace.text(bench_).c_str());
  }

  // Steps until a register write issued next acts at the chosen moment.
  bool wait_for(const StorePoint& point, uint64_t doorbell, size_t beat_from, size_t log_from) {
    Dut* dut = bench_.dut.get();
    const AxiMemory& memory = bench_.memory;
    auto beats_in = [&] { return static_cast<int>(memory.write_beats.size() - beat_from); };
    const uint64_t limit = 100000;
    switch (point.moment) {
      case Moment::BeforeAw: {
        uint64_t target = doorbell + aw_offset_ - point.value;
        if (target < bench_.cycle()) return false;
        bench_.wait_until([&] { return bench_.cycle() >= target; }, limit, "cycle " + std::to_string(target));
        return true;
      }
      case Moment::AwBeforeW:
        bench_.wait_until(
            [&] { return (dut->axi_aw_valid && dut->axi_aw_id == StoreId) || dut->axi_w_valid || beats_in(); }, limit,
            "the store's AW");
        return !dut->axi_w_valid && !beats_in();
      case Moment::BeforeBeat: {
        // the cycle before the beat, taken from the first AW as the calibration saw it
        bench_.wait_until([&] { return dut->axi_aw_valid && dut->axi_aw_id == StoreId; }, limit, "the store's AW");
        uint64_t target = bench_.cycle() + beat_offset_[point.value] - 1;
        bench_.wait_until([&] { return bench_.cycle() >= target; }, limit, "cycle " + std::to_string(target));
        return true;
      }
      case Moment::BeatPresented:
      case Moment::BeatHeld: {
        uint32_t waited = point.moment == Moment::BeatHeld ? 1 : 0;
        bench_.wait_until([&] { return dut->axi_w_valid && beats_in() == point.value && memory.w_waited() == waited; },
                          limit, "W beat " + std::to_string(point.value));
        return true;
      }
      case Moment::BeatTaken:
        bench_.wait_until(
            [&] { return dut->axi_w_valid && beats_in() == point.value && memory.w_waited() == w_stall_; }, limit,
            "the handshake of W beat " + std::to_string(point.value));
        return true;
      case Moment::AfterLastBeat:
        bench_.wait_until([&] { return beats_in() >= beats_; }, limit, "the store's last W beat");
        return true;
      case Moment::BeforeB: {
        uint64_t due = 0;
        bench_.wait_until(
            [&] {
              if (beats_in() < beats_) return false;
              for (size_t i = log_from; i < memory.write_log.size(); ++i)
                if (memory.write_log[i].id == StoreId) due = std::max(due, memory.write_log[i].due_cycle);
              return due != 0;
            },
            limit, "the store's last W beat");
        if (due < bench_.cycle() + 1) return false;
        bench_.wait_until([&] { return bench_.cycle() + 1 >= due; }, limit, "the cycle before the B response");
        return true;
      }
    }
    return false;
  }

  // whether the zeroize edge fell where the point meant it to
  bool reached(const StorePoint& point, const StoreTrace& trace, uint64_t edge) const {
    const auto& beats = bench_.memory.write_beats;
    auto beat = [&](int index) -> const WriteBeat* {
      return index < static_cast<int>(trace.beats.size()) ? &beats[trace.beats[index]] : nullptr;
    };
    const WriteBeat* last = trace.beats.empty() ? nullptr : &beats[trace.beats.back()];
    switch (point.moment) {
      case Moment::BeforeAw: return edge < trace.first_aw;
      case Moment::AwBeforeW: return trace.first_aw <= edge && (!beat(0) || edge < beat(0)->present_cycle);
      case Moment::BeatPresented: return beat(point.value) && beat(point.value)->present_cycle == edge;
      case Moment::BeforeBeat:
        return beat(point.value) && beat(point.value - 1)->accept_cycle < edge &&
               edge < beat(point.value)->present_cycle;
      case Moment::BeatHeld:
        return beat(point.value) && beat(point.value)->present_cycle < edge && edge < beat(point.value)->accept_cycle;
      case Moment::BeatTaken:
        return beat(point.value) && beat(point.value)->accept_cycle == edge && beat(point.value)->present_cycle < edge;
      case Moment::AfterLastBeat:
      case Moment::BeforeB: return last && last->accept_cycle < edge && edge < trace.last_response;
    }
    return false;
  }

  void run(const StorePoint& point) {
    std::string label = name() + " zeroized " + point.label();
    Bn key = random_scalar(bench_, curve_.n);
    bench_.key_window(Ring, Target, key, lzp::KeyMeta::ec(0));
    uint64_t out = bench_.alloc(result_bytes(), misalign());
    size_t log_from = bench_.memory.write_log.size();
    size_t beat_from = bench_.memory.write_beats.size();
    bench_.submit(Ring, job(Target, out));
    uint64_t doorbell = bench_.last_write_edge();
    PendingJob& stopped = bench_.pending.back();
    auto predicted = stopped.expected.writes;
    stopped.expected.status_known = false;
    stopped.outputs.clear();

    // the zeroize, then the next job on the ring
    if (!wait_for(point, doorbell, beat_from, log_from)) {
      if (point.moment == Moment::AwBeforeW) {
        // the job is left to complete with its result
        std::printf("%s: not reached, the first W beat comes with the AW\n", label.c_str());
        stopped.expected.status_known = true;
        stopped.expected.writes = predicted;
        check(bench_.wait_job(Ring, 40000), key, out);
        return;
      }
      fail("harness: " + label + " could not be reached");
    }
    bench_.model.zeroize(Target);
    uint64_t planned = bench_.cycle();
    bench_.write(reg::Zeroize, Target);
    uint64_t edge = bench_.last_write_edge();
    if (edge != planned)
      fail("harness: the ZEROIZE write acted at cycle " + std::to_string(edge) + ", not " + std::to_string(planned));
    uint64_t next_out = bench_.alloc(result_bytes(), misalign());
    bench_.submit(Ring, job(Other, next_out));

    JobResult result = bench_.wait_job(Ring, 40000);
    StoreTrace trace(bench_, log_from, beat_from);
    std::string seen = "zeroize edge " + std::to_string(edge) + ", " + trace.text(bench_);
    if (!reached(point, trace, edge)) fail("harness: " + label + " missed, " + seen);

    // the record, the beats after the edge, and the bytes that landed
    std::vector<std::string> faults;
    if (result.record.status != lzp::StKeyZeroized)
      faults.push_back(std::string("record ") + lzp::status_name(result.record.status) + ", expected KEY_ZEROIZED");
    int held = 0;
    for (size_t index : trace.beats) {
      const WriteBeat& beat = bench_.memory.write_beats[index];
      if (beat.present_cycle > edge && beat.strobe)
        faults.push_back("W beat presented at cycle " + std::to_string(beat.present_cycle) + " carries WSTRB " +
                         hex(beat.strobe));
      held += beat.strobe && beat.accept_cycle >= edge;
    }
    if (held > 1) faults.push_back(std::to_string(held) + " beats with data taken at or after the zeroize edge");
    for (size_t index : trace.bursts)
      if (!bench_.memory.write_log[index].responded) faults.push_back("a store burst was left without its B response");
    int landed = 0;
    for (const auto& write : predicted)
      for (size_t i = 0; i < write.second.size(); ++i) {
        auto found = bench_.memory.engine_bytes().find(write.first + i);
        if (found == bench_.memory.engine_bytes().end()) continue;
        ++landed;
        if (found->second != write.second[i]) faults.push_back("result byte " + std::to_string(i) + " landed wrong");
      }
    std::string outcome = std::string(lzp::status_name(result.record.status)) + ", " + std::to_string(landed) +
                          " result bytes landed, " + seen;
    std::printf("%s: %s%s\n", label.c_str(), faults.empty() ? "" : "FAILED, ", outcome.c_str());
    for (const auto& fault : faults) defer(label + ": " + fault, outcome);

    // the slot ends empty, and the next job runs normally
    bench_.wait_slot_scrubbed(Target);
    bench_.check_slot_registers(label);
    JobResult next = bench_.wait_job(Ring, 40000);
    check(next, other_key_, next_out);
  }

  Bench& bench_;
  const lzp::Curve& curve_;
  uint8_t opcode_;
  uint32_t w_stall_;
  lzp::Point peer_;
  uint64_t peer_address_ = 0;
  Bn digest_;
  uint64_t digest_address_ = 0;
  Bn other_key_;
  uint64_t aw_offset_ = 0;
  int beats_ = 0;
  std::vector<uint64_t> beat_offset_;  // first cycle of each beat after the first AW
  std::vector<bool> beat_gap_;         // a cycle with no beat before this one
};

}  // namespace

LZP_TEST(key_zeroize_store_ecdh, 1531) {
  StoreSweep sweep(bench, lzp::OpEcdh, 0);
  sweep.sweep();
}

LZP_TEST(key_zeroize_store_ecdh_w_stall, 1532) {
  StoreSweep sweep(bench, lzp::OpEcdh, 3);
  sweep.sweep();
}

LZP_TEST(key_zeroize_store_sign, 1533) {
  StoreSweep sweep(bench, lzp::OpSign, 0);
  sweep.sweep();
}

LZP_TEST(key_zeroize_store_sign_w_stall, 1504) {
  StoreSweep sweep(bench, lzp::OpSign, 3);
  sweep.sweep();
}

// A zeroize of another slot of the ring while the job stores: at the first
// beat, at the handshake of a stalled second beat and after the last beat.
LZP_TEST(key_zeroize_other_slot_store, 1505) {
  StoreSweep sweep(bench, lzp::OpEcdh, 3);
  sweep.other_slot({Moment::BeatPresented, 0});
  sweep.other_slot({Moment::BeatTaken, 1});
  sweep.other_slot({Moment::AfterLastBeat, 0});
}

// =============================================================================
// Stops of a job waiting in a draw
// =============================================================================

namespace {

enum class Stop { Abort, RingReset, Zeroize, Halt };

const char* stop_name(Stop stop) {
  switch (stop) {
    case Stop::Abort: return "an abort";
    case Stop::RingReset: return "a ring reset";
    case Stop::Zeroize: return "a zeroize of its slot";
    case Stop::Halt: return "a halt";
  }
  return "";
}

// sect163k1 jobs of ring 2 that draw: KEYGEN into slot 25, SIGN,
// POINT_MUL with its scalar from slot 24, and cofactor ECDH on slot 24.
class DrawJobs {
 public:
  static constexpr int Ring = 2;
  static constexpr int KeySlot = 24;
  static constexpr int KeygenSlot = 25;

  explicit DrawJobs(Bench& bench) : bench_(bench), curve_(lzp::Curve::named("sect163k1")) {
    boot_with_curve(bench_, curve_);
    bench_.setup_ring(Ring);
    bench_.write(reg::EntTimeout, 0);
    point_ = subgroup_point(bench_, curve_);
    point_address_ = place_point(bench_, curve_, point_, false, 0);
    digest_ = random_digest(bench_, curve_);
    digest_address_ = place_scalar(bench_, curve_, digest_, false, 0);
  }

  static const char* name(uint8_t opcode) {
    switch (opcode) {
      case lzp::OpKeygen: return "KEYGEN";
      case lzp::OpSign: return "SIGN";
      case lzp::OpPointMul: return "POINT_MUL";
      default: return "ECDH";
    }
  }

  // the slot the job uses, and the one a zeroize stops it with
  static int slot(uint8_t opcode) { return opcode == lzp::OpKeygen ? KeygenSlot : KeySlot; }

  void key_ready() {
    const lzp::Slot& entry = bench_.model.slots[KeySlot];
    if (entry.state == lzp::SlotState::Scrubbing) bench_.wait_slot_scrubbed(KeySlot);
    if (entry.state != lzp::SlotState::Valid) {
      key_ = random_scalar(bench_, curve_.n);
      bench_.key_window(Ring, KeySlot, key_, lzp::KeyMeta::ec(0));
    }
    if (bench_.model.slots[KeygenSlot].state == lzp::SlotState::Scrubbing) bench_.wait_slot_scrubbed(KeygenSlot);
  }

  lzp::Descriptor make(uint8_t opcode, uint64_t out) const {
    switch (opcode) {
      case lzp::OpKeygen: return keygen(0, KeygenSlot, out, 0);
      case lzp::OpSign: return sign(0, KeySlot, digest_address_, out, 0);
      case lzp::OpPointMul: return point_mul(0, point_address_, 0, out, lzp::FlagKeyInSlot, KeySlot);
      default: return ecdh(0, point_address_, out, lzp::FlagCofactor, KeySlot);
    }
  }

  uint64_t alloc_out() { return bench_.alloc(2 * curve_.field_bytes, 5); }

  // The model has predicted the job's draws from the first word not taken,
  // and the bench has compared its outputs. OpenSSL checks them as well.
  void run_normally(uint8_t opcode) {
    key_ready();
    uint64_t out = alloc_out();
    JobResult result = bench_.run(Ring, make(opcode, out), 40000);
    switch (opcode) {
      case lzp::OpKeygen:
        check_point_mul(bench_, curve_, result, result.expected.key, curve_.generator(), out, false);
        break;
      case lzp::OpSign: {
        int S = curve_.scalar_bytes;
        auto raw = bench_.memory.read(out, 2 * S);
        if (!openssl_verify(curve_, curve_.openssl_mul(key_, curve_.generator()), digest_,
                            Bn::from_bytes(raw.data(), S, false), Bn::from_bytes(raw.data() + S, S, false)))
          fail("SIGN after the stop gave a signature that OpenSSL rejects");
        break;
      }
      case lzp::OpPointMul: check_point_mul(bench_, curve_, result, key_, point_, out, false); break;
      default: check_ecdh(bench_, curve_, result, key_, point_, true, out, false); break;
    }
  }

  // The job waits in a draw after taking the given words. The stop meets it,
  // with or without a word offered in the stop's edge.
  void stop_in_draw(uint8_t opcode, Stop stop, int words, bool offer) {
    std::string label = std::string(name(opcode)) + " waiting in a draw after " + std::to_string(words) +
                        (words == 1 ? " word" : " words") + ", stopped by " + stop_name(stop) +
                        (offer ? " with a word offered in its edge" : "");
    size_t log_from = bench_.memory.write_log.size();
    try {
      stop_once(opcode, stop, words, offer, label);
      run_normally(opcode);
      std::printf("%s: OK\n", label.c_str());
    } catch (const TestFailure& failure) {
      defer(label, failure.message);
      std::printf("%s: FAILED, %s\n", label.c_str(), failure.message.c_str());
      recover(bench_, Ring, 4, log_from);
    }
  }

  // An abort with ENT_TIMEOUT set ends the wait, before the timer would.
  void abort_before_timeout(uint8_t opcode, uint32_t timeout, uint32_t waited) {
    std::string label = std::string(name(opcode)) + " aborted after waiting " + std::to_string(waited) +
                        " cycles of ENT_TIMEOUT " + std::to_string(timeout);
    size_t log_from = bench_.memory.write_log.size();
    try {
      bench_.write(reg::EntTimeout, timeout);
      key_ready();
      bench_.entropy.stop_at = bench_.entropy.consumed + 2;
      lzp::Slot kept = bench_.model.slots[KeygenSlot];
      bench_.submit(Ring, make(opcode, alloc_out()));
      bench_.model.slots[KeygenSlot] = kept;
      expect_stopped(lzp::StAborted);
      bench_.wait_until([&] { return bench_.entropy.consumed >= bench_.entropy.stop_at && bench_.dut->ent_ready_o; },
                        20000, label + ": the job waiting in its draw");
      uint64_t wait_start = bench_.entropy.last_cycle + 1;
      bench_.wait_until([&] { return bench_.cycle() >= wait_start + waited; }, timeout, label);
      bench_.write(reg::ring(Ring, reg::RCtrl), reg::RingEnable | reg::RingAbort);
      uint64_t edge = bench_.last_write_edge();
      JobResult result = bench_.wait_job(Ring, 2 * timeout);
      const WriteRecord& record = bench_.memory.write_log[*bench_.claimed_writes.rbegin()];
      if (record.accept_cycle > edge + 200 || record.accept_cycle >= wait_start + timeout)
        fail(label + ": " + lzp::status_name(result.record.status) + " record issued at cycle " +
             std::to_string(record.accept_cycle) + ", abort edge " + std::to_string(edge) + ", timeout due at " +
             std::to_string(wait_start + timeout));
      finish_abort();
      bench_.entropy.stop_at = UINT64_MAX;
      bench_.model.entropy_used = bench_.entropy.consumed;
      run_normally(opcode);
      std::printf("%s: OK\n", label.c_str());
    } catch (const TestFailure& failure) {
      defer(label, failure.message);
      std::printf("%s: FAILED, %s\n", label.c_str(), failure.message.c_str());
      recover(bench_, Ring, 4, log_from);
    }
    bench_.write(reg::EntTimeout, 0);
  }

 private:
  void expect_stopped(uint8_t status) {
    lzp::Expected& expected = bench_.pending.back().expected;
    expected.status = status;
    expected.writes.clear();
    expected.entropy_words = -1;
    bench_.pending.back().outputs.clear();
  }

  // the abort ends with ENABLE and ABORTING clear and CONS at the snapshot
  void finish_abort() {
    bench_.wait_until([&] { return (ring_status(bench_, Ring) & (RingEnabled | RingAborting)) == 0; }, 5000,
                      "the abort to finish");
    bench_.expect_read(reg::ring(Ring, reg::Cons), bench_.model.rings[Ring].prod, "CONS after the abort", 0xFFFF);
    bench_.write(reg::ring(Ring, reg::RCtrl), reg::RingEnable);
  }

  void stop_once(uint8_t opcode, Stop stop, int words, bool offer, const std::string& label) {
    key_ready();
    lzp::RingState& ring = bench_.model.rings[Ring];
    size_t log_from = bench_.memory.write_log.size();
    bench_.entropy.stop_at = bench_.entropy.consumed + words;

    // a halt comes from the record of a job just before, answered late with DECERR
    if (stop == Stop::Halt) {
      uint64_t entry = ring.cpl_addr(ring.prod);
      bench_.memory.errors.push_back(ErrorRange{entry, entry + 16, lzp::RespDecErr, false, true});
      bench_.memory.write_latency = 1500;
      bench_.submit(Ring, cheap_job(0x4A17));
    }
    lzp::Slot kept = bench_.model.slots[KeygenSlot];
    bench_.submit(Ring, make(opcode, alloc_out()));
    bench_.model.slots[KeygenSlot] = kept;  // a KEYGEN stopped in its draw writes no key
    expect_stopped(stop == Stop::Abort ? lzp::StAborted : lzp::StKeyZeroized);
    if (stop == Stop::RingReset || stop == Stop::Halt) bench_.pending.clear();

    bench_.wait_until([&] { return bench_.entropy.consumed >= bench_.entropy.stop_at && bench_.dut->ent_ready_o; },
                      20000, label + ": the job waiting in its draw");
    bench_.step(20);
    if (!bench_.dut->ent_ready_o) fail(label + ": ent_ready_o fell with no word offered");
    uint64_t taken = bench_.entropy.consumed;

    // the stop and its edge
    uint64_t edge = bench_.cycle();
    if (stop == Stop::Halt) {
      size_t record = SIZE_MAX;
      bench_.wait_until(
          [&] {
            for (size_t i = log_from; i < bench_.memory.write_log.size(); ++i)
              if (in_cpl_ring(bench_, Ring, bench_.memory.write_log[i]) && bench_.memory.write_log[i].due_cycle) {
                record = i;
                return true;
              }
            return false;
          },
          5000, "the record write that will halt the ring");
      edge = bench_.memory.write_log[record].due_cycle;
      if (edge <= bench_.cycle()) fail("harness: the job reached its draw after the halting response");
      if (offer) bench_.entropy.offer_cycle = edge;
      bench_.wait_until([&] { return bench_.memory.write_log[record].responded; }, 5000, "the halting response");
      uint64_t response = bench_.memory.write_log[record].response_cycle;
      if (response != edge)
        fail("harness: the halting response came at cycle " + std::to_string(response) + ", not " +
             std::to_string(edge));
      bench_.wait_until([&] { return (ring_status(bench_, Ring) & RingHalted) != 0; }, 200, "HALTED");
    } else {
      if (offer) bench_.entropy.offer_cycle = edge;
      if (stop == Stop::Abort) {
        bench_.write(reg::ring(Ring, reg::RCtrl), reg::RingEnable | reg::RingAbort);
      } else if (stop == Stop::Zeroize) {
        bench_.model.zeroize(slot(opcode));
        bench_.write(reg::Zeroize, slot(opcode));
      } else {
        for (int index : {KeySlot, KeygenSlot}) {
          const lzp::Slot& entry = bench_.model.slots[index];
          if (entry.state == lzp::SlotState::Valid && entry.owner == Ring) bench_.model.zeroize(index);
        }
        bench_.write(reg::ring(Ring, reg::RCtrl), reg::RingReset);
      }
      if (bench_.last_write_edge() != edge)
        fail("harness: the stop acted at cycle " + std::to_string(bench_.last_write_edge()) + ", not " +
             std::to_string(edge));
    }

    // the draw ends at once, as the stop gives
    auto words_after = [&] {
      return ", " + std::to_string(bench_.entropy.consumed - taken) + " words taken from the stop edge at cycle " +
             std::to_string(edge) + " on";
    };
    try {
      ended(opcode, stop, label, log_from);
    } catch (const TestFailure& failure) {
      fail(failure.message + words_after());
    }
    if (bench_.dut->ent_ready_o) fail(label + ": ent_ready_o still high after the stop");
    // a word taken in the stop's edge is dropped, and none is taken after it
    uint64_t after = bench_.entropy.consumed - taken;
    if (after > 1 || (after == 1 && bench_.entropy.last_cycle != edge))
      fail(label + words_after() + ", the last at cycle " + std::to_string(bench_.entropy.last_cycle));

    // entropy back, starting with the first word not taken
    bench_.entropy.stop_at = UINT64_MAX;
    bench_.entropy.offer_cycle = UINT64_MAX;
    bench_.model.entropy_used = bench_.entropy.consumed;
  }

  void ended(uint8_t opcode, Stop stop, const std::string& label, size_t log_from) {
    switch (stop) {
      case Stop::Abort:
        bench_.wait_job(Ring, 2000);
        finish_abort();
        break;
      case Stop::Zeroize:
        bench_.wait_job(Ring, 2000);
        bench_.wait_slot_scrubbed(slot(opcode));
        bench_.check_slot_registers(label);
        break;
      case Stop::RingReset:
        wait_ring_reset(bench_, Ring);
        expect_indices_zero(bench_, Ring, label);
        if (ring_writes(bench_, Ring, log_from)) fail(label + ": a record was written for the stopped job");
        for (int index : {KeySlot, KeygenSlot})
          if (bench_.model.slots[index].state == lzp::SlotState::Scrubbing) bench_.wait_slot_scrubbed(index);
        clear_phases(bench_, Ring);
        bench_.setup_ring(Ring);
        break;
      case Stop::Halt:
        bench_.wait_until([&] { return (bench_.read(reg::Status) & reg::StatusIdle) != 0; }, 2000,
                          "IDLE after the halt");
        if (ring_writes(bench_, Ring, log_from) != 1) fail(label + ": a record was written for the stopped job");
        claim_ring_writes(bench_, Ring, log_from);
        bench_.memory.errors.clear();
        bench_.memory.write_latency = 10;
        reset_ring(bench_, Ring, 4);
        break;
    }
  }

  Bench& bench_;
  const lzp::Curve& curve_;
  lzp::Point point_;
  uint64_t point_address_ = 0;
  Bn digest_;
  uint64_t digest_address_ = 0;
  Bn key_;
};

// Words each program takes before the wait, which falls inside the key or
// nonce draw of KEYGEN and SIGN and inside the field draw of the others.
struct DrawStep {
  uint8_t opcode;
  int words;
};

const DrawStep draw_steps[] = {{lzp::OpKeygen, 40}, {lzp::OpSign, 1}, {lzp::OpPointMul, 1}, {lzp::OpEcdh, 2}};

void stop_every_draw(Bench& bench, Stop stop) {
  DrawJobs jobs(bench);
  for (bool offer : {false, true})
    for (const DrawStep& step : draw_steps) jobs.stop_in_draw(step.opcode, stop, step.words + offer, offer);
}

}  // namespace

LZP_TEST(entropy_stop_abort, 1506) { stop_every_draw(bench, Stop::Abort); }

LZP_TEST(entropy_stop_ring_reset, 1507) { stop_every_draw(bench, Stop::RingReset); }

LZP_TEST(entropy_stop_zeroize, 1508) { stop_every_draw(bench, Stop::Zeroize); }

LZP_TEST(entropy_stop_halt, 1509) { stop_every_draw(bench, Stop::Halt); }

LZP_TEST(entropy_abort_before_timeout, 1510) {
  DrawJobs jobs(bench);
  jobs.abort_before_timeout(lzp::OpKeygen, 4000, 1000);
  jobs.abort_before_timeout(lzp::OpPointMul, 4000, 3700);
}

// =============================================================================
// Record write in flight at a ring reset
// =============================================================================

// A ring reset while the ring's record write waits for AWREADY, for WREADY
// and for its B response. The write completes and its record can land, but
// CPL_PROD reads 0 after the reset, and the ring works once enabled again.
LZP_TEST(ring_reset_record_in_flight, 1534) {
  const int ring = 3;
  boot(bench);
  bench.setup_ring(ring, 2);
  const struct {
    const char* what;
    uint32_t aw_stall;
    uint32_t w_stall;
    uint32_t latency;
  } holds[] = {{"waiting for AWREADY", 300, 0, 10},
               {"waiting for WREADY", 0, 300, 10},
               {"waiting for its B response", 0, 0, 300}};

  for (const auto& hold : holds) {
    std::string label = std::string("ring reset with the record write ") + hold.what;
    for (int i = 0; i < 2; ++i) bench.run(ring, cheap_job(i));
    lzp::RingState& state = bench.model.rings[ring];
    uint16_t index = state.prod;
    uint16_t counted = state.cpl_prod;
    size_t log_from = bench.memory.write_log.size();
    bench.memory.aw_stall = hold.aw_stall;
    bench.memory.w_stall = hold.w_stall;
    bench.memory.write_latency = hold.latency;
    bench.submit(ring, cheap_job(2));
    bench.pending.clear();

    // the reset meets the record write at its hold
    Dut* dut = bench.dut.get();
    auto record = [&]() -> const WriteRecord* {
      for (size_t i = log_from; i < bench.memory.write_log.size(); ++i)
        if (bench.memory.write_log[i].id == RecordId) return &bench.memory.write_log[i];
      return nullptr;
    };
    bench.wait_until(
        [&] {
          if (hold.aw_stall) return dut->axi_aw_valid && dut->axi_aw_id == RecordId && bench.memory.aw_waited() > 0;
          if (hold.w_stall) return record() && dut->axi_w_valid && bench.memory.w_waited() > 0;
          return record() && record()->due_cycle && !record()->responded;
        },
        5000, label + ": the record write at its hold");
    bench.write(reg::ring(ring, reg::RCtrl), reg::RingReset);
    bench.expect_read(reg::ring(ring, reg::RCtrl), reg::RingReset, label + ": RESET", reg::RingReset);
    bench.expect_read(reg::ring(ring, reg::CplProd), counted, label + ": CPL_PROD while resetting", 0xFFFF);
    wait_ring_reset(bench, ring);
    uint64_t reset_seen = bench.cycle();

    // the write completed, and its record is whole where it landed
    if (!record() || !record()->responded || record()->response_cycle >= reset_seen)
      fail(label + ": the record write did not complete before the reset ended");
    auto landed = lzp::CompletionRecord::decode(bench.memory.read(state.cpl_addr(index), 16).data());
    bool phase = ((index >> state.log2size) & 1) == 0;
    if (landed.index != index || landed.status != lzp::StBadOpcode || landed.phase != phase || landed.cycles != 0 ||
        landed.spare != 0 || landed.upper != 0)
      fail(label + ": the landed record is index " + std::to_string(landed.index) + " status " +
           lzp::status_name(landed.status) + ", expected index " + std::to_string(index) + " BAD_OPCODE");
    claim_ring_writes(bench, ring, log_from);
    expect_indices_zero(bench, ring, label);
    bench.expect_read(reg::ring(ring, reg::RStatus), 0, label + ": ring STATUS after the reset");
    bench.expect_read(reg::IrqCause, 0, label + ": IRQ_CAUSE after the reset", 1u << ring);

    // enabled again, the ring counts from 0
    bench.memory.aw_stall = 0;
    bench.memory.w_stall = 0;
    bench.memory.write_latency = 10;
    clear_phases(bench, ring);
    bench.setup_ring(ring, 2);
    auto first = bench.run(ring, cheap_job(3));
    if (first.record.index != 0 || !first.record.phase) fail(label + ": first record after the reset");
    bench.expect_read(reg::ring(ring, reg::CplProd), 1, label + ": CPL_PROD after the first job", 0xFFFF);
    reset_ring(bench, ring, 2);
  }
}

// =============================================================================
// Secure-port load of a slot in use
// =============================================================================

namespace {

constexpr int FetchId   = 0;
constexpr int OperandId = 1;

// How the load to the running job's slot ends.
enum class LoadEnd { EarlyLast, Overrun, Zeroize, Complete };

// Where the edge that ends the load falls in the job.
enum class LoadEdge { MainLoop, StoreBeat };

// A sect163k1 ECDH of ring 5 on slot 40, with the next ECDH of the ring, on
// slot 41, fetched behind it. The job has read its key once the engine
// prefetches in the job's quiet window, which begins with the main loop, and
// only then does ring 5 start a secure-port load to slot 40.
class LoadInUse {
 public:
  static constexpr int Ring = 5;
  static constexpr int Target = 40;
  static constexpr int Other = 41;

  explicit LoadInUse(Bench& bench) : bench_(bench), curve_(lzp::Curve::named("sect163k1")) {
    boot_with_curve(bench_, curve_);
    bench_.setup_ring(Ring);
    peer_ = subgroup_point(bench_, curve_);
    peer_address_ = place_point(bench_, curve_, peer_, false, 0);
    other_key_ = random_scalar(bench_, curve_.n);
    bench_.key_window(Ring, Other, other_key_, lzp::KeyMeta::ec(0));
  }

  // each edge is judged on its own, and a failed one is recovered from
  void run(LoadEnd end) {
    for (LoadEdge edge : {LoadEdge::MainLoop, LoadEdge::StoreBeat}) {
      std::string label = end_name(end) + ", " + edge_name(edge);
      size_t log_from = bench_.memory.write_log.size();
      try {
        once(end, edge, label);
      } catch (const TestFailure& failure) {
        defer(label, failure.message);
        std::printf("%s: FAILED, %s\n", label.c_str(), failure.message.c_str());
        restore(log_from);
      }
    }
  }

 private:
  static std::string end_name(LoadEnd end) {
    switch (end) {
      case LoadEnd::EarlyLast: return "load ended by last on its fifth beat";
      case LoadEnd::Overrun: return "load of 12 beats without last on the ninth";
      case LoadEnd::Zeroize: return "load met by a ZEROIZE write after 4 beats";
      case LoadEnd::Complete: return "complete load";
    }
    return "";
  }

  static std::string edge_name(LoadEdge edge) {
    return edge == LoadEdge::MainLoop ? "edge in the main loop" : "edge as the store's first W beat is presented";
  }

  // beat that ends the load, and beats sent before the edge
  static int ending_beat(LoadEnd end) { return end == LoadEnd::EarlyLast ? 4 : lzp::KeyBeats - 1; }
  static int lead_beats(LoadEnd end) { return end == LoadEnd::Zeroize ? 4 : ending_beat(end); }

  KeyLoad make_load(LoadEnd end, const Bn& key) const {
    KeyLoad load{};
    load.slot = Target;
    load.ring = Ring;
    auto bytes = key.bytes(72, false);
    for (int beat = 0; beat < lzp::KeyBeats; ++beat) std::memcpy(&load.beats[beat], &bytes[8 * beat], 8);
    load.count = end == LoadEnd::Overrun ? 12 : ending_beat(end) + 1;
    load.last_beat = load.count - 1;
    return load;
  }

  size_t reads_since(size_t from, int id) const {
    size_t count = 0;
    for (size_t i = from; i < bench_.memory.read_log.size(); ++i) count += bench_.memory.read_log[i].id == id;
    return count;
  }

  void once(LoadEnd end, LoadEdge edge_at, const std::string& label) {
    bool aborts = end != LoadEnd::Complete;
    std::vector<std::string> faults;
    if (bench_.model.slots[Target].state == lzp::SlotState::Scrubbing) bench_.wait_slot_scrubbed(Target);

    // the job on the old key
    Bn old_key = random_scalar(bench_, curve_.n);
    bench_.key_window(Ring, Target, old_key, lzp::KeyMeta::ec(0));
    uint64_t out = bench_.alloc(curve_.field_bytes, 13);
    size_t log_from = bench_.memory.write_log.size();
    size_t beat_from = bench_.memory.write_beats.size();
    size_t read_from = bench_.memory.read_log.size();
    bench_.submit(Ring, ecdh(0, peer_address_, out, 0, Target));
    auto predicted = bench_.pending.back().expected.writes;
    if (aborts) {
      PendingJob& stopped = bench_.pending.back();
      stopped.expected.status_known = false;
      stopped.expected.entropy_words = -1;
      stopped.outputs.clear();
    }

    // the next job, prefetched once the first is in its main loop
    bench_.wait_until([&] { return reads_since(read_from, OperandId) > 0; }, 5000, label + ": the job's operand load");
    uint64_t next_out = bench_.alloc(curve_.field_bytes, 13);
    size_t fetch_from = bench_.memory.read_log.size();
    bench_.submit(Ring, ecdh(0, peer_address_, next_out, 0, Other));
    bench_.wait_until([&] { return reads_since(fetch_from, FetchId) > 0; }, 20000,
                      label + ": the prefetch in the job's quiet window");
    if (bench_.memory.write_beats.size() != beat_from)
      fail("harness: " + label + ", the store began before the prefetch");

    // the load's first beats make the slot loading
    Bn new_key = random_scalar(bench_, curve_.n);
    bench_.secrets.push_back(new_key);
    KeyLoad load = make_load(end, new_key);
    uint64_t responses = bench_.skey.unexpected_responses;
    bench_.skey.gap_chance = 0;
    bench_.skey.held = false;
    bench_.skey.start(load);
    bench_.wait_until([&] { return bench_.skey.beats_sent() >= lead_beats(end); }, 2000, label + ": the load's beats");
    bench_.skey.held = true;
    lzp::Slot old_slot = bench_.model.slots[Target];
    bench_.model.slots[Target].state = lzp::SlotState::Loading;
    try {
      bench_.check_slot_registers(label + ", slot loading");
    } catch (const TestFailure& failure) {
      faults.push_back(failure.message);
    }
    bench_.model.slots[Target] = old_slot;

    // the edge that ends the load, or zeroizes it
    Dut* dut = bench_.dut.get();
    auto first_beat = [&] {
      return dut->axi_w_valid && bench_.memory.write_beats.size() == beat_from && bench_.memory.w_waited() == 0;
    };
    if (edge_at == LoadEdge::StoreBeat) bench_.wait_until(first_beat, 20000, label + ": the store's first W beat");
    uint64_t planned = bench_.cycle();
    uint64_t edge = 0;
    if (end == LoadEnd::Zeroize) {
      bench_.model.zeroize(Target);
      bench_.write(reg::Zeroize, Target);
      edge = bench_.last_write_edge();
      bench_.skey.held = false;
    } else {
      bench_.skey.held = false;
      bench_.wait_until([&] { return bench_.skey.beats_sent() > ending_beat(end); }, 2000, label + ": the ending beat");
      edge = bench_.skey.last().taken_cycles[ending_beat(end)];
    }
    if (edge_at == LoadEdge::StoreBeat && edge != planned)
      fail("harness: " + label + ", the edge fell at cycle " + std::to_string(edge) + ", not " +
           std::to_string(planned));

    // the response, once the source has sent its last beat
    bench_.wait_until([&] { return !bench_.skey.busy(); }, 2000, label + ": the load's response");
    const KeyLoad& done = bench_.skey.last();
    uint64_t ending = done.taken_cycles.size() > static_cast<size_t>(ending_beat(end))
                          ? done.taken_cycles[ending_beat(end)]
                          : 0;
    int expected = aborts ? lzp::SkeyAborted : lzp::SkeyOk;
    if (done.status != expected)
      faults.push_back("load response " + std::to_string(done.status) + ", expected " + std::to_string(expected));
    if (done.taken_cycles.size() != static_cast<size_t>(load.count))
      faults.push_back(std::to_string(done.taken_cycles.size()) + " of " + std::to_string(load.count) + " beats taken");
    if (aborts && done.response_cycle != ending + 1)
      faults.push_back("load answered at cycle " + std::to_string(done.response_cycle) + ", ending beat taken at " +
                       std::to_string(ending));
    if (!aborts && done.response_cycle <= ending)
      faults.push_back("load answered at cycle " + std::to_string(done.response_cycle) + ", before its slot write");
    for (size_t beat = lzp::KeyBeats; beat < done.taken_cycles.size(); ++beat)
      if (done.taken_cycles[beat] != done.taken_cycles[beat - 1] + 1)
        faults.push_back("trailing beat " + std::to_string(beat) + " waited for skey_ready_o");
    if (bench_.skey.unexpected_responses != responses) faults.push_back("the load was answered twice");
    if (aborts && end != LoadEnd::Zeroize) bench_.model.zeroize(Target);
    if (!aborts) {
      lzp::Slot& slot = bench_.model.slots[Target];
      slot.state = lzp::SlotState::Valid;
      slot.owner = Ring;
      slot.key = new_key;
    }

    // the job's record and store
    JobResult result = bench_.wait_job(Ring, 40000);
    StoreTrace trace(bench_, log_from, beat_from);
    std::string seen = "edge " + std::to_string(edge) + ", response " + std::to_string(done.response_cycle) + ", " +
                       trace.text(bench_);
    if (!aborts) {
      check_ecdh(bench_, curve_, result, old_key, peer_, false, out, false);
    } else {
      if (result.record.status != lzp::StKeyZeroized)
        faults.push_back(std::string("record ") + lzp::status_name(result.record.status) + ", expected KEY_ZEROIZED");
      int held = 0;
      for (size_t index : trace.beats) {
        const WriteBeat& beat = bench_.memory.write_beats[index];
        if (beat.present_cycle > edge && (beat.strobe || !beat.zero_data))
          faults.push_back("W beat presented at cycle " + std::to_string(beat.present_cycle) + " carries WSTRB " +
                           hex(beat.strobe) + (beat.zero_data ? "" : " and data"));
        held += beat.strobe && beat.accept_cycle >= edge;
      }
      if (held > 1) faults.push_back(std::to_string(held) + " beats with data taken at or after the edge");
      for (size_t index : trace.bursts)
        if (!bench_.memory.write_log[index].responded)
          faults.push_back("a store burst was left without its B response");
    }
    int landed = 0;
    for (const auto& write : predicted)
      for (size_t i = 0; i < write.second.size(); ++i) {
        auto found = bench_.memory.engine_bytes().find(write.first + i);
        if (found == bench_.memory.engine_bytes().end()) continue;
        ++landed;
        if (found->second != write.second[i]) faults.push_back("result byte " + std::to_string(i) + " landed wrong");
      }
    if (aborts && edge_at == LoadEdge::MainLoop && landed)
      faults.push_back(std::to_string(landed) + " result bytes landed after a zeroize in the main loop");
    std::string outcome = std::string("load ") + std::to_string(done.status) + ", record " +
                          lzp::status_name(result.record.status) + ", " + std::to_string(landed) +
                          " result bytes landed, " + seen;
    std::printf("%s: %s%s\n", label.c_str(), faults.empty() ? "" : "FAILED, ", outcome.c_str());
    if (!faults.empty()) {
      std::string text = faults.front();
      for (size_t i = 1; i < faults.size(); ++i) text += ", " + faults[i];
      defer(label + ": " + text, outcome);
    }

    // the next job on the ring, then the slot
    JobResult next = bench_.wait_job(Ring, 40000);
    check_ecdh(bench_, curve_, next, other_key_, peer_, false, next_out, false);
    if (aborts) {
      bench_.wait_slot_scrubbed(Target);
      bench_.check_slot_registers(label + ", slot after the scrub");
    } else {
      bench_.check_slot_registers(label + ", slot after the load");
      uint64_t again = bench_.alloc(curve_.field_bytes, 13);
      JobResult second = bench_.run(Ring, ecdh(0, peer_address_, again, 0, Target), 40000);
      check_ecdh(bench_, curve_, second, new_key, peer_, false, again, false);
    }
  }

  // The source is let finish, or dropped if the engine never answers it, and
  // the ring is reset with its slots.
  void restore(size_t log_from) {
    bench_.skey.held = false;
    for (int cycle = 0; cycle < 2000 && bench_.skey.busy(); ++cycle) bench_.step();
    if (bench_.skey.busy()) bench_.skey.reset();
    recover(bench_, Ring, 4, log_from);
    bench_.key_window(Ring, Other, other_key_, lzp::KeyMeta::ec(0));
  }

  Bench& bench_;
  const lzp::Curve& curve_;
  lzp::Point peer_;
  uint64_t peer_address_ = 0;
  Bn other_key_;
};

}  // namespace

LZP_TEST(key_load_in_use_early_last, 1535) {
  LoadInUse cases(bench);
  cases.run(LoadEnd::EarlyLast);
}

LZP_TEST(key_load_in_use_overrun, 1536) {
  LoadInUse cases(bench);
  cases.run(LoadEnd::Overrun);
}

LZP_TEST(key_load_in_use_zeroize, 1514) {
  LoadInUse cases(bench);
  cases.run(LoadEnd::Zeroize);
}

LZP_TEST(key_load_in_use_complete, 1515) {
  LoadInUse cases(bench);
  cases.run(LoadEnd::Complete);
}

}  // namespace tb
