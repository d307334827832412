// =============================================================================
// tests_inflight.cpp : reads and writes outstanding on the memory port
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint32_t kLongLatency   = 200;
constexpr uint32_t kNormalLatency = 10;
constexpr int      kMaxReads      = 8;
constexpr int      kMaxWrites     = 4;
constexpr uint64_t kPage          = 4096;

// ---------------------------------------------------------------------------
// Transfers outstanding, from the port handshakes
// ---------------------------------------------------------------------------

// Counts as lzp_tb_top.sv does: a read from its AR handshake to its last R
// beat, a write from its AW handshake to its B response. RREADY must be low
// in the cycle after the last beat of an operand load. A load burst that ends
// at a 4 KiB boundary is taken as the first half of a split load, which
// the port cannot tell from a load that ends there.
class InFlight {
 public:
  explicit InFlight(Bench& bench) : bench_(bench) { bench_.monitor = [this] { sample(); }; }
  ~InFlight() { bench_.monitor = nullptr; }

  void start_job() {
    job_reads = reads;
    job_writes = writes;
  }

  int reads = 0;
  int writes = 0;
  int job_reads = 0;
  int job_writes = 0;
  int peak_reads = 0;
  int peak_writes = 0;

 private:
  void sample() {
    Dut* dut = bench_.dut.get();
    if (load_ended_ && dut->axi_r_ready) fail("RREADY high in the cycle after the last beat of an operand load");

    bool read_end = dut->axi_r_valid && dut->axi_r_ready && dut->axi_r_last;
    if (dut->axi_ar_valid && dut->axi_ar_ready && dut->axi_ar_id == kLoadId)
      load_ends_.push_back(dut->axi_ar_addr + 16 * (dut->axi_ar_len + 1ull));
    load_ended_ = false;
    if (read_end && dut->axi_r_id == kLoadId) {
      if (load_ends_.empty()) fail("operand load data without its AR");
      load_ended_ = load_ends_.front() % kPage != 0;
      load_ends_.pop_front();
    }
    reads += (dut->axi_ar_valid && dut->axi_ar_ready) ? 1 : 0;
    reads -= read_end ? 1 : 0;
    writes += (dut->axi_aw_valid && dut->axi_aw_ready) ? 1 : 0;
    writes -= (dut->axi_b_valid && dut->axi_b_ready) ? 1 : 0;
    if (reads > kMaxReads) fail(std::to_string(reads) + " reads outstanding");
    if (writes > kMaxWrites) fail(std::to_string(writes) + " writes outstanding");
    if (reads < 0 || writes < 0) fail("a response without its request");

    job_reads = std::max(job_reads, reads);
    job_writes = std::max(job_writes, writes);
    peak_reads = std::max(peak_reads, reads);
    peak_writes = std::max(peak_writes, writes);
  }

  static constexpr int kLoadId = 1;
  Bench& bench_;
  bool load_ended_ = false;
  std::deque<uint64_t> load_ends_;
};

// ---------------------------------------------------------------------------
// Operand placement
// ---------------------------------------------------------------------------

// bytes placed so that a 4 KiB boundary falls offset bytes into them, or
// none when offset is negative
uint64_t place_with_boundary(Bench& bench, const std::vector<uint8_t>& bytes, int offset) {
  uint64_t region = bench.alloc(bytes.size() + 2 * kPage);
  uint64_t page = (region + kPage - 1) & ~(kPage - 1);
  uint64_t address = offset < 0 ? page + 64 : page + kPage - static_cast<uint64_t>(offset);
  bench.memory.write(address, bytes);
  return address;
}

struct Peak {
  int reads;
  int writes;
};

// one job alone on the port at the given read latency
Peak run_alone(Bench& bench, InFlight& watch, const std::string& what, const lzp::Descriptor& desc,
               uint32_t latency, int expected_status = lzp::StOk) {
  bench.step(50);
  bench.memory.read_latency = latency;
  watch.start_job();
  JobResult result = bench.run(0, desc, 1500000);
  bench.memory.read_latency = kNormalLatency;
  std::printf("%-48s latency %3u: %d reads, %d writes outstanding at most\n", what.c_str(), latency,
              watch.job_reads, watch.job_writes);
  if (result.record.status != expected_status)
    fail(what + ": status " + lzp::status_name(result.record.status) + ", " + lzp::status_name(expected_status) +
         " expected");
  return Peak{watch.job_reads, watch.job_writes};
}

void expect_reads(const std::string& what, uint32_t latency, const Peak& peak, int low, int high) {
  if (peak.reads < low || peak.reads > high)
    fail(what + " at read latency " + std::to_string(latency) + ": " + std::to_string(peak.reads) +
         " reads outstanding, expected " + std::to_string(low) +
         (high != low ? " to " + std::to_string(high) : std::string()));
}

// ---------------------------------------------------------------------------
// CURVE_LOAD
// ---------------------------------------------------------------------------

constexpr int kHeaderBytes = 16;
constexpr int kValueBytes  = 72;

lzp::Descriptor curve_load_job(Bench& bench, const lzp::Curve& curve, int entry, int boundary) {
  lzp::Descriptor desc;
  desc.opcode = lzp::OpCurveLoad;
  desc.curve = static_cast<uint8_t>(entry);
  desc.in[0] = place_with_boundary(bench, curve.parameter_block(), boundary);
  return desc;
}

// 7 reads inside one page, 8 with value `crossing` across a boundary
void curve_load_case(Bench& bench, const std::vector<const char*>& names, int crossing) {
  boot(bench);
  bench.setup_ring(0);
  InFlight watch(bench);
  int entry = 0;
  const int boundary = kHeaderBytes + crossing * kValueBytes + 8;
  for (const char* name : names) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    std::string what = curve.name + " CURVE_LOAD";
    Peak peak = run_alone(bench, watch, what + " in one page", curve_load_job(bench, curve, entry, -1), kLongLatency);
    expect_reads(what + " in one page", kLongLatency, peak, 7, 7);
    peak = run_alone(bench, watch, what + " across a page", curve_load_job(bench, curve, entry, boundary),
                     kLongLatency);
    expect_reads(what + " across a page", kLongLatency, peak, kMaxReads, kMaxReads);
    ++entry;
  }
}

// Lowest read latency that gives 8 reads, searched upwards from one below the
// specification's figure. Returns 0 when none up to the long latency does.
uint32_t lowest_latency(const std::function<Peak(uint32_t)>& run, uint32_t stated) {
  if (run(stated - 1).reads >= kMaxReads) return stated - 1;
  for (uint32_t latency = stated; latency <= stated + 16; ++latency)
    if (run(latency).reads >= kMaxReads) return latency;
  return run(kLongLatency).reads >= kMaxReads ? kLongLatency : 0;
}

// ---------------------------------------------------------------------------
// VERIFY
// ---------------------------------------------------------------------------

struct Signed {
  std::vector<uint8_t> key;
  std::vector<uint8_t> digest;
  std::vector<uint8_t> signature;
};

// a good signature from the engine's own SIGN, at the normal latency
Signed make_signature(Bench& bench, const lzp::Curve& curve, int entry, int slot) {
  int S = curve.scalar_bytes;
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, slot, key, lzp::KeyMeta::ec(entry));
  bench.secrets.push_back(key);
  Bn digest = random_digest(bench, curve);
  uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);
  uint64_t out = bench.alloc(2 * S);
  if (bench.run(0, sign(entry, slot, digest_address, out, 0)).record.status != lzp::StOk)
    fail(curve.name + " SIGN for the VERIFY case failed");

  Signed made;
  made.key = point_bytes(curve, curve.mul(key, curve.generator()), false);
  made.digest = bench.memory.read(digest_address, S);
  made.signature = bench.memory.read(out, 2 * S);
  return made;
}

// Q, e and r.s with a boundary the given bytes into each, none when negative
lzp::Descriptor verify_job(Bench& bench, int entry, const Signed& made, int key_boundary, int digest_boundary,
                           int signature_boundary) {
  uint64_t key = place_with_boundary(bench, made.key, key_boundary);
  uint64_t digest = place_with_boundary(bench, made.digest, digest_boundary);
  uint64_t signature = place_with_boundary(bench, made.signature, signature_boundary);
  return verify(entry, key, digest, signature, 0);
}

// 5 reads inside pages, 8 with Qx, e and r across boundaries
void verify_case(Bench& bench, const char* name) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 0, curve);
  InFlight watch(bench);
  std::string what = curve.name + " VERIFY";

  Signed made = make_signature(bench, curve, 0, 10);
  Peak peak = run_alone(bench, watch, what + " inside pages", verify_job(bench, 0, made, -1, -1, -1),
                        kLongLatency);
  expect_reads(what + " inside pages", kLongLatency, peak, 5, 5);
  int F = curve.field_bytes;
  int S = curve.scalar_bytes;
  peak = run_alone(bench, watch, what + " across pages", verify_job(bench, 0, made, F / 2, S - 3, 11),
                   kLongLatency);
  expect_reads(what + " across pages", kLongLatency, peak, kMaxReads, kMaxReads);

  // a tampered signature reads the same operands
  made.signature[0] ^= 1;
  peak = run_alone(bench, watch, what + " across pages, bad r", verify_job(bench, 0, made, F / 2, S - 3, 11),
                   kLongLatency, lzp::StVerifyFail);
  expect_reads(what + " across pages, bad r", kLongLatency, peak, kMaxReads, kMaxReads);
}

}  // namespace

// ---------------------------------------------------------------------------
// Cases
// ---------------------------------------------------------------------------

// b across a boundary on the prime curves, Gy on the binary ones
LZP_TEST(inflight_curve_load_prime, 2101) { curve_load_case(bench, {"secp128r2"}, 2); }

LZP_TEST(inflight_curve_load_binary, 2102) { curve_load_case(bench, {"sect283k1"}, 4); }

LZP_TEST(inflight_verify_prime, 2103) { verify_case(bench, "secp256r1"); }

LZP_TEST(inflight_verify_binary, 2104) { verify_case(bench, "sect283k1"); }

// Every other program alone at the long latency, with nothing across a
// boundary (at most three loads), then in queued pairs with every operand
// across a boundary, where only the limits apply.
LZP_TEST(inflight_other_programs, 2105) {
  const lzp::Curve& binary = lzp::Curve::named("sect163k1");
  const lzp::Curve& prime = lzp::Curve::named("secp128r2");
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 0, binary);
  bench.load_curve(0, 1, prime);
  load_curve25519(bench, 0, 2);
  InFlight watch(bench);
  bench.memory.write_latency = kLongLatency;

  for (int entry = 0; entry < 2; ++entry) {
    const lzp::Curve& curve = entry == 0 ? binary : prime;
    int F = curve.field_bytes;
    int S = curve.scalar_bytes;
    Bn key = random_scalar(bench, curve.n);
    bench.key_window(0, 20 + entry, key, lzp::KeyMeta::ec(entry));
    bench.secrets.push_back(key);
    auto point = point_bytes(curve, subgroup_point(bench, curve), false);
    auto scalar = random_scalar(bench, curve.n).bytes(S, false);

    for (bool across : {false, true}) {
      int point_boundary = across ? F + 5 : -1;
      int scalar_boundary = across ? 3 : -1;
      auto in = [&] { return place_with_boundary(bench, point, point_boundary); };
      auto k = [&] { return place_with_boundary(bench, scalar, scalar_boundary); };
      auto out = [&](int bytes) {
        return place_with_boundary(bench, std::vector<uint8_t>(bytes, 0), across ? bytes / 2 : -1);
      };
      lzp::Descriptor validate;
      validate.opcode = lzp::OpValidate;
      validate.curve = static_cast<uint8_t>(entry);
      validate.in[0] = in();
      std::vector<std::pair<std::string, lzp::Descriptor>> jobs = {
          {"POINT_MUL", point_mul(entry, in(), k(), out(2 * F), 0)},
          {"ECDH", ecdh(entry, in(), out(F), 0, 20 + entry)},
          {"KEYGEN", keygen(entry, 30 + entry, out(2 * F), 0)},
          {"SIGN", sign(entry, 20 + entry, k(), out(2 * S), 0)},
          {"VALIDATE", validate},
      };

      if (!across) {
        for (const auto& job : jobs) {
          Peak peak = run_alone(bench, watch, curve.name + " " + job.first, job.second, kLongLatency);
          expect_reads(curve.name + " " + job.first, kLongLatency, peak, 1, 3);
        }
        continue;
      }

      // pairs in the ring, so that a prefetch can overlap a job
      bench.memory.read_latency = kLongLatency;
      for (size_t index = 0; index < jobs.size(); index += 2) {
        watch.start_job();
        bench.submit(0, jobs[index].second);
        if (index + 1 < jobs.size()) bench.submit(0, jobs[index + 1].second);
        bench.wait_job(0, 1500000);
        if (index + 1 < jobs.size()) bench.wait_job(0, 1500000);
        std::string what = curve.name + " " + jobs[index].first;
        if (index + 1 < jobs.size()) what += " and " + jobs[index + 1].first;
        std::printf("%-48s across pages: %d reads, %d writes outstanding at most\n", what.c_str(), watch.job_reads,
                    watch.job_writes);
      }
      bench.memory.read_latency = kNormalLatency;
    }
  }

  std::vector<uint8_t> u(32, 0);
  u[0] = 9;
  uint64_t scalar_address = place_bytes(bench, random_bytes_scalar(bench, 32).bytes(32, false), 0);
  Peak peak = run_alone(bench, watch, "X25519", x25519(2, place_bytes(bench, u, 0), scalar_address, bench.alloc(32), 0),
                        kLongLatency);
  expect_reads("X25519", kLongLatency, peak, 1, 3);

  std::printf("peak over the case: %d reads, %d writes outstanding\n", watch.peak_reads, watch.peak_writes);
}

// Four writes: a point stored across a boundary (three bursts) while the
// record of the job before still waits for its B response. The writes wait
// 5,000 cycles, longer than the POINT_MUL that follows.
LZP_TEST(inflight_writes_max, 2106) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  InFlight watch(bench);
  int F = curve.field_bytes;
  bench.memory.write_latency = 5000;

  std::vector<std::pair<Bn, lzp::Point>> inputs;
  std::vector<uint64_t> outputs;
  for (int index = 0; index < 4; ++index) {
    lzp::Point point = subgroup_point(bench, curve);
    Bn scalar = random_scalar(bench, curve.n);
    uint64_t in = place_point(bench, curve, point, false, 0);
    uint64_t k = place_scalar(bench, curve, scalar, false, 0);
    uint64_t out = place_with_boundary(bench, std::vector<uint8_t>(2 * F, 0), F / 2 + 4 * index);
    bench.submit(0, point_mul(0, in, k, out, 0));
    inputs.push_back({scalar, point});
    outputs.push_back(out);
  }
  for (int index = 0; index < 4; ++index) {
    JobResult result = bench.wait_job(0, 1500000);
    check_point_mul(bench, curve, result, inputs[index].first, inputs[index].second, outputs[index], false);
  }
  std::printf("4 POINT_MUL at write latency 5000: %d writes, %d reads outstanding at most\n", watch.peak_writes,
              watch.peak_reads);
  if (watch.peak_writes != kMaxWrites)
    fail(std::to_string(watch.peak_writes) + " writes outstanding at most, " + std::to_string(kMaxWrites) +
         " expected");
}

// 8 reads from a read latency of 8 cycles for CURVE_LOAD with any one value
// across a boundary, for each value of the block in turn, with the boundary 4
// and 8 bytes into it.
LZP_LONG_TEST(inflight_curve_load_latency, 2107) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot(bench);
  bench.setup_ring(0);
  InFlight watch(bench);
  const uint32_t stated = 8;
  const char* names[] = {"p", "a", "b", "Gx", "Gy", "n"};
  std::string wrong;
  for (int value = 0; value < 6; ++value) {
    for (int into : {4, 8}) {
      int boundary = kHeaderBytes + value * kValueBytes + into;
      std::string what =
          curve.name + " CURVE_LOAD, " + names[value] + " across a page " + std::to_string(into) + " bytes in";
      uint32_t lowest = lowest_latency(
          [&](uint32_t latency) {
            return run_alone(bench, watch, what, curve_load_job(bench, curve, 1, boundary), latency);
          },
          stated);
      if (lowest == 0 || lowest > stated)
        wrong += (wrong.empty() ? "" : "; ") + what + ": lowest latency " + std::to_string(lowest);
    }
  }
  if (!wrong.empty()) fail(wrong + ", at most " + std::to_string(stated) + " expected (0: not even at 200)");
}

// 8 reads from a read latency of 8 cycles for VERIFY with Qx, e and r across
// boundaries, for three placements of the boundaries on two curves.
LZP_LONG_TEST(inflight_verify_latency, 2108) {
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 0, lzp::Curve::named("sect163k1"));
  bench.load_curve(0, 1, lzp::Curve::named("secp256r1"));
  InFlight watch(bench);
  const uint32_t stated = 8;
  std::string wrong;
  for (int entry = 0; entry < 2; ++entry) {
    const lzp::Curve& curve = lzp::Curve::named(entry == 0 ? "sect163k1" : "secp256r1");
    Signed made = make_signature(bench, curve, entry, 10 + entry);
    int F = curve.field_bytes;
    int S = curve.scalar_bytes;
    const int placements[][3] = {{4, 4, 4}, {F / 2, S - 3, 11}, {F - 1, 1, S - 1}};
    for (const auto& placement : placements) {
      std::string what = curve.name + " VERIFY, boundaries " + std::to_string(placement[0]) + ", " +
                         std::to_string(placement[1]) + ", " + std::to_string(placement[2]) + " bytes in";
      uint32_t lowest = lowest_latency(
          [&](uint32_t latency) {
            return run_alone(bench, watch, what, verify_job(bench, entry, made, placement[0], placement[1], placement[2]),
                             latency);
          },
          stated);
      if (lowest == 0 || lowest > stated) wrong += (wrong.empty() ? "" : "; ") + what + ": lowest latency " + std::to_string(lowest);
    }
  }
  if (!wrong.empty()) fail(wrong + ", at most " + std::to_string(stated) + " expected (0: not even at 200)");
}

}  // namespace tb
