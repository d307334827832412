// =============================================================================
// modexp_tb.cpp : long-integer programs against GMP
// =============================================================================

#include <gmpxx.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vmodexp_tb_top.h"
#include "lzp_harness.h"
#include "verilated.h"

using lzp_tb::Clock;
using lzp_tb::Tally;

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kUnitRand = 4;
constexpr int kUnitDma  = 5;

constexpr int kDmLload  = 2;
constexpr int kDmLstore = 3;
constexpr int kRnLword  = 4;

constexpr int kFlagError = 1 << 3;

constexpr int kOpModexpPub = 0x09;
constexpr int kOpModexp    = 0x0A;

constexpr int kInBig  = 1 << 1;
constexpr int kOutBig = 1 << 2;
constexpr int kPrime  = 1 << 4;

constexpr int kOk             = 0x00;
constexpr int kBusError       = 0x03;
constexpr int kBadOpcode      = 0x04;
constexpr int kEntropyError   = 0x0B;
constexpr int kAborted        = 0x0C;
constexpr int kOperandInvalid = 0x0F;
constexpr int kLengthError    = 0x10;

constexpr int kLmMul   = 0;
constexpr int kLmPlain = 1;

constexpr int kBnWords   = 512;
constexpr int kRegion    = 8;
constexpr int kStopLimit = 2500;

// model of the memory port: cycles to the first word and between words
constexpr int kLoadLatency  = 24;
constexpr int kWordCycles   = 2;
constexpr int kStoreLatency = 20;

constexpr uint64_t kIn0  = 0x10000;
constexpr uint64_t kIn1  = 0x20000;
constexpr uint64_t kIn2  = 0x30000;
constexpr uint64_t kOut0 = 0x40000;

// =============================================================================
// Numbers
// =============================================================================

mpz_class random_bits(std::mt19937_64& rng, int bits) {
  mpz_class r = 0;
  for (int i = 0; i < bits; i += 64) r = (r << 64) | mpz_class(std::to_string(rng()));
  return r & ((mpz_class(1) << bits) - 1);
}

// odd modulus of exactly the given length
mpz_class random_modulus(std::mt19937_64& rng, int bits) {
  return random_bits(rng, bits) | 1 | (mpz_class(1) << (bits - 1));
}

mpz_class random_prime(std::mt19937_64& rng, int bits) {
  for (;;) {
    mpz_class p;
    mpz_class start = random_modulus(rng, bits);
    mpz_nextprime(p.get_mpz_t(), start.get_mpz_t());
    if (mpz_sizeinbase(p.get_mpz_t(), 2) == size_t(bits)) return p;
  }
}

std::vector<uint8_t> to_bytes(const mpz_class& value, int length, bool big) {
  std::vector<uint8_t> out(length, 0);
  mpz_class v = value;
  for (int i = 0; i < length; i++) {
    out[i] = uint8_t(mpz_class(v & 0xff).get_ui());
    v >>= 8;
  }
  if (big) std::reverse(out.begin(), out.end());
  return out;
}

mpz_class from_bytes(std::vector<uint8_t> bytes, bool big) {
  if (!big) std::reverse(bytes.begin(), bytes.end());
  mpz_class v = 0;
  for (uint8_t b : bytes) v = (v << 8) | b;
  return v;
}

mpz_class word_of(const mpz_class& value, int j) {
  return (value >> (256 * j)) & ((mpz_class(1) << 256) - 1);
}

template <std::size_t N>
void put(VlWide<N>& port, const mpz_class& value) {
  for (std::size_t i = 0; i < N; i++) {
    port[i] = uint32_t(mpz_class((value >> (32 * i)) & mpz_class(0xffffffffu)).get_ui());
  }
}

template <std::size_t N>
mpz_class get(const VlWide<N>& port) {
  mpz_class r = 0;
  for (int i = int(N) - 1; i >= 0; i--) r = (r << 32) | mpz_class(uint32_t(port[i]));
  return r;
}

// =============================================================================
// Job
// =============================================================================

struct Job {
  int       opcode = kOpModexp;
  int       flags = 0;
  int       mod_bits = 256;
  int       exp_bits = 256;
  mpz_class b, m, e;
  uint64_t  in0 = kIn0, in1 = kIn1, in2 = kIn2, out0 = kOut0;
  // byte lengths as loaded, which may differ from the lengths in the fields
  int       mod_bytes() const { return (mod_bits + 7) / 8; }
  int       exp_bytes() const { return (exp_bits + 7) / 8; }
};

// events to inject into one job
struct Faults {
  int      bus_error_load = -1;    // index of the load that fails
  bool     bus_error_store = false;
  bool     entropy_timeout = false;
  uint64_t abort_at = 0;           // cycles after the job is taken, 0 for none
  bool     abort_on_product = false;  // then at the next product that starts
};

struct Result {
  int       status = -1;
  uint64_t  cycles = 0;
  uint64_t  wall = 0;
  uint64_t  stop_to_done = 0;
  int       products = 0;
  int       plain = 0;
  int       loads = 0;
  int       stores = 0;
  int       draws = 0;
  bool      stored = false;
  mpz_class value;
  mpz_class r;
  bool      quiet_seen = false;
  bool      quiet_at_store = false;
  bool      timed_out = false;
};

// =============================================================================
// Bench
// =============================================================================

class Bench {
 public:
  explicit Bench(VerilatedContext* context, uint64_t seed)
      : top_(new Vmodexp_tb_top(context)), clock_(top_.get()), rng_(seed) {
    // inputs start random in the simulator
    top_->job_valid_i = 0;
    top_->done_ready_i = 1;
    top_->kill_i = 0;
    top_->dp_ready_i = (1 << kUnitDma) | (1 << kUnitRand);
    top_->rsp_valid_i = 0;
    top_->rsp_flags_i = 0;
    top_->bus_error_i = 0;
    top_->entropy_timeout_i = 0;
    top_->dma_idle_i = 1;
    top_->draw_cancel_i = 0;
    top_->bn_dma_valid_i = 0;
    top_->bn_dma_write_i = 0;
    clock_.reset_by([this] { tick(); }, 5, 80);
  }

  Vmodexp_tb_top* top() { return top_.get(); }
  std::mt19937_64& rng() { return rng_; }

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------

  void write_memory(uint64_t addr, const std::vector<uint8_t>& bytes) {
    for (size_t i = 0; i < bytes.size(); i++) memory_[addr + i] = bytes[i];
  }

  std::vector<uint8_t> read_memory(uint64_t addr, int length) {
    std::vector<uint8_t> out(length);
    for (int i = 0; i < length; i++) {
      auto it = memory_.find(addr + i);
      out[i] = it == memory_.end() ? 0 : it->second;
    }
    return out;
  }

  // ---------------------------------------------------------------------------
  // One job from descriptor to record
  // ---------------------------------------------------------------------------

  Result run(const Job& job, const Faults& faults = {}, uint64_t limit = 40000000) {
    job_ = job;
    faults_ = faults;
    result_ = Result();
    loads_seen_ = 0;
    bus_error_ = false;
    timeout_ = false;
    const int lm = job.mod_bytes();
    write_memory(job.in0, to_bytes(job.b, lm, job.flags & kInBig));
    write_memory(job.in1, to_bytes(job.m, lm, job.flags & kInBig));
    write_memory(job.in2, to_bytes(job.e, job.exp_bytes(), job.flags & kInBig));
    // a marker that a job which stores nothing leaves in place
    write_memory(job.out0, std::vector<uint8_t>(lm, 0xA5));

    std::vector<uint8_t> desc(64, 0);
    desc[0] = uint8_t(job.opcode);
    desc[1] = 0x0F;
    desc[2] = uint8_t(job.flags);
    desc[3] = 0x3F;
    desc[4] = uint8_t(job.mod_bits);
    desc[5] = uint8_t(job.mod_bits >> 8);
    desc[6] = uint8_t(job.exp_bits);
    desc[7] = uint8_t(job.exp_bits >> 8);
    const uint64_t pointers[6] = {job.in0, job.in1, job.in2, 0, job.out0, 0};
    for (int p = 0; p < 6; p++) {
      for (int i = 0; i < 8; i++) desc[8 + 8 * p + i] = uint8_t(pointers[p] >> (8 * i));
    }
    lzp_tb::put_bytes(top_->job_desc_i, desc.data(), desc.size());
    top_->job_ring_i = 3;
    top_->job_index_i = uint16_t(++index_);
    top_->job_valid_i = 1;
    while (true) {
      top_->eval();
      const bool fire = top_->job_ready_o;
      tick();
      if (fire) break;
    }
    top_->job_valid_i = 0;

    uint64_t start = now_;
    uint64_t stop_edge = 0;
    int products = 0;
    while (!top_->done_valid_o) {
      if (now_ - start > limit) {
        result_.timed_out = true;
        return result_;
      }
      const bool started = result_.products != products;
      products = result_.products;
      if (faults_.abort_at != 0 && stop_edge == 0 && now_ - start >= faults_.abort_at &&
          (started || !faults_.abort_on_product)) {
        top_->kill_i = 1 << 3;
        stop_edge = now_;
      }
      tick();
      if ((bus_error_ || timeout_) && stop_edge == 0) stop_edge = now_;
    }
    top_->kill_i = 0;
    result_.status = top_->done_status_o;
    result_.cycles = top_->done_cycles_o;
    result_.wall = now_ - start;
    result_.stop_to_done = stop_edge ? now_ - stop_edge : 0;
    tick();
    bus_error_ = false;
    timeout_ = false;
    top_->bus_error_i = 0;
    top_->entropy_timeout_i = 0;
    const std::vector<uint8_t> out = read_memory(job.out0, lm);
    result_.stored = !std::all_of(out.begin(), out.end(), [](uint8_t x) { return x == 0xA5; });
    result_.value = from_bytes(out, job.flags & kOutBig);
    return result_;
  }

  // ---------------------------------------------------------------------------
  // bnmem through the transfer port, between jobs
  // ---------------------------------------------------------------------------

  bool bnmem_clear() {
    bool clear = true;
    for (int addr = 0; addr < kBnWords; addr++) {
      mpz_class w;
      bool secret = true;
      if (!read_word(addr, w, secret) || w != 0 || secret) clear = false;
    }
    return clear;
  }

  void settle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

 private:
  // ---------------------------------------------------------------------------
  // Transfer port, as the DMA and the random unit drive it
  // ---------------------------------------------------------------------------

  bool read_word(int addr, mpz_class& word, bool& secret) {
    top_->bn_dma_valid_i = 1;
    top_->bn_dma_write_i = 0;
    top_->bn_dma_addr_i = addr;
    for (int i = 0; i < 1000; i++) {
      top_->eval();
      const bool fire = top_->bn_dma_ready_o;
      tick_raw();
      if (fire) {
        top_->bn_dma_valid_i = 0;
        top_->eval();
        word = get(top_->bn_dma_rsp_data_o);
        secret = top_->bn_dma_rsp_secret_o;
        return top_->bn_dma_rsp_valid_o;
      }
    }
    top_->bn_dma_valid_i = 0;
    return false;
  }

  // ---------------------------------------------------------------------------
  // Unit models, one step a cycle
  // ---------------------------------------------------------------------------

  struct Transfer {
    int                    op;
    int                    imm;
    int                    wait;
    size_t                 next = 0;
    std::vector<mpz_class> words;
    std::vector<mpz_class> read;
    bool                   error = false;
    bool                   reading = false;
  };

  void start_transfer(Transfer& t) {
    const int pointer = t.imm & 7;
    const int region = (t.imm >> 3) & 63;
    const bool exponent = (t.imm >> 9) & 1;
    const uint64_t bases[8] = {job_.in0, job_.in1, job_.in2, 0, job_.out0, 0, 0, 0};
    const int length = exponent ? job_.exp_bytes() : job_.mod_bytes();
    base_ = bases[pointer];
    region_ = region;
    length_ = length;
    if (t.op == kDmLload) {
      const mpz_class v = from_bytes(read_memory(base_, length), job_.flags & kInBig);
      for (int j = 0; j < (length + 31) / 32; j++) t.words.push_back(word_of(v, j));
      t.error = faults_.bus_error_load == loads_seen_;
      loads_seen_++;
      result_.loads++;
      t.wait = kLoadLatency;
    } else {
      t.words.resize((length + 31) / 32);
      t.error = faults_.bus_error_store;
      result_.stores++;
      result_.quiet_at_store = top_->quiet_o;
      t.wait = kStoreLatency;
    }
  }

  // drives the port before the edge, returns true when its word is taken
  void dma_drive() {
    top_->bn_dma_valid_i = 0;
    rsp_dma_ = false;
    if (transfers_.empty()) return;
    Transfer& t = transfers_.front();
    if (t.wait > 0) return;
    if (t.error) {
      rsp_dma_ = bus_error_;
      return;
    }
    if (t.next < t.words.size()) {
      top_->bn_dma_valid_i = 1;
      top_->bn_dma_write_i = t.op == kDmLload;
      top_->bn_dma_addr_i = region_ * kRegion + int(t.next);
      put(top_->bn_dma_data_i, t.words[t.next]);
    } else if (!t.reading) {
      rsp_dma_ = true;
    }
  }

  void tick() {
    top_->eval();

    // requests taken at this edge
    const bool dma_req = (top_->dp_valid_o >> kUnitDma) & (top_->dp_ready_i >> kUnitDma) & 1;
    const bool rand_req = (top_->dp_valid_o >> kUnitRand) & (top_->dp_ready_i >> kUnitRand) & 1;
    const int req_op = top_->req_op_o;
    const int req_imm = top_->req_imm_o;

    // responses and port handshakes at this edge
    dma_drive();
    rand_drive();
    uint32_t valid = 0;
    uint32_t flags = 0;
    if (rsp_dma_) {
      valid |= 1u << kUnitDma;
      if (transfers_.front().error) flags |= uint32_t(kFlagError) << (4 * kUnitDma);
    }
    if (rsp_rand_) {
      valid |= 1u << kUnitRand;
      if (draw_.error) flags |= uint32_t(kFlagError) << (4 * kUnitRand);
    }
    top_->rsp_valid_i = valid;
    top_->rsp_flags_i = flags;
    top_->dma_idle_i = transfers_.empty() && !dma_req;
    top_->eval();
    const bool port_fire = top_->bn_dma_valid_i && top_->bn_dma_ready_o;
    const bool dma_rsp_taken = rsp_dma_ && ((top_->rsp_ready_o >> kUnitDma) & 1);
    const bool rand_rsp_taken = rsp_rand_ && ((top_->rsp_ready_o >> kUnitRand) & 1);
    const bool lm_push = top_->lm_push_o;
    const int lm_op = top_->lm_op_o;
    const bool draw_stop = top_->draw_stop_o;
    const bool quiet = top_->quiet_o;
    const bool rand_port = draw_.active && draw_.wait == 0 && !draw_.written && !draw_.error
                        && !draw_.cancelled && transfers_.empty();

    tick_raw();

    // bookkeeping after the edge
    if (quiet) result_.quiet_seen = true;
    if (lm_push && lm_op == kLmMul) result_.products++;
    if (lm_push && lm_op == kLmPlain) result_.plain++;
    top_->draw_cancel_i = 0;

    if (!transfers_.empty()) {
      Transfer& t = transfers_.front();
      if (t.wait > 0) {
        t.wait--;
      } else if (t.error && !bus_error_) {
        bus_error_ = true;
        top_->bus_error_i = 1;
      } else if (port_fire && !rand_port) {
        if (t.op == kDmLstore) {
          t.reading = true;
        } else {
          t.next++;
          t.wait = kWordCycles - 1;
        }
      }
      if (t.op == kDmLstore && t.reading && top_->bn_dma_rsp_valid_o) {
        t.words[t.next] = get(top_->bn_dma_rsp_data_o);
        t.reading = false;
        t.next++;
        t.wait = kWordCycles - 1;
        if (t.next == t.words.size()) {
          mpz_class v = 0;
          for (int j = int(t.words.size()) - 1; j >= 0; j--) v = (v << 256) | t.words[j];
          write_memory(base_, to_bytes(v, length_, job_.flags & kOutBig));
        }
      }
      if (dma_rsp_taken) {
        transfers_.pop_front();
        if (!transfers_.empty()) start_transfer(transfers_.front());
      }
    }
    if (dma_req) {
      Transfer t;
      t.op = req_op;
      t.imm = req_imm;
      t.wait = 0;
      const bool first = transfers_.empty();
      transfers_.push_back(t);
      if (req_op != kDmLload && req_op != kDmLstore) unexpected_++;
      if (first) start_transfer(transfers_.front());
    }

    // entropy word
    if (draw_.active) {
      if (draw_.wait > 0) {
        draw_.wait--;
      } else if (faults_.entropy_timeout && !draw_.error) {
        draw_.error = true;
        timeout_ = true;
        top_->entropy_timeout_i = 1;
      } else if (rand_port && port_fire) {
        draw_.written = true;
      }
      if (draw_stop && !draw_.written && !draw_.error && !draw_.cancelled) {
        draw_.cancelled = true;
        top_->draw_cancel_i = 1;
        draw_.active = false;
      }
      if (rand_rsp_taken) draw_.active = false;
    }
    if (rand_req) {
      draw_ = Draw();
      draw_.active = true;
      draw_.region = req_imm & 63;
      draw_.wait = faults_.entropy_timeout ? 200 : 3;
      draw_.r = mpz_class(std::to_string(rng_()));
      if (rng_() % 8 == 0) draw_.r = 0;
      result_.r = draw_.r;
      result_.draws++;
      if (req_op != kRnLword) unexpected_++;
    }
    top_->dp_ready_i = (1 << kUnitDma) | (draw_.active ? 0 : (1 << kUnitRand));
  }

  void rand_drive() {
    rsp_rand_ = false;
    if (!draw_.active || draw_.cancelled) return;
    if (draw_.error || draw_.written) {
      rsp_rand_ = true;
      return;
    }
    if (draw_.wait == 0 && transfers_.empty()) {
      top_->bn_dma_valid_i = 1;
      top_->bn_dma_write_i = 1;
      top_->bn_dma_addr_i = draw_.region * kRegion;
      put(top_->bn_dma_data_i, draw_.r);
    }
  }

  void tick_raw() {
    clock_.tick();
    now_++;
  }

  struct Draw {
    bool      active = false;
    bool      written = false;
    bool      error = false;
    bool      cancelled = false;
    int       region = 0;
    int       wait = 0;
    mpz_class r;
  };

  std::unique_ptr<Vmodexp_tb_top> top_;
  Clock<Vmodexp_tb_top>           clock_;
  std::mt19937_64                 rng_;
  std::map<uint64_t, uint8_t>     memory_;
  std::deque<Transfer>            transfers_;
  Draw                            draw_;
  Job                             job_;
  Faults                          faults_;
  Result                          result_;
  uint64_t                        now_ = 0;
  uint64_t                        base_ = 0;
  int                             region_ = 0;
  int                             length_ = 0;
  int                             loads_seen_ = 0;
  int                             index_ = 0;
  bool                            rsp_dma_ = false;
  bool                            rsp_rand_ = false;
  bool                            bus_error_ = false;
  bool                            timeout_ = false;

 public:
  int unexpected_ = 0;
};

// =============================================================================
// Expected results
// =============================================================================

mpz_class expected(const Job& job, const mpz_class& r) {
  mpz_class exponent = job.e;
  if (job.opcode == kOpModexp && (job.flags & kPrime)) exponent = job.e + r * (job.m - 1);
  mpz_class out;
  mpz_powm(out.get_mpz_t(), job.b.get_mpz_t(), exponent.get_mpz_t(), job.m.get_mpz_t());
  return out;
}

int bit_length(const mpz_class& v) { return v == 0 ? 0 : int(mpz_sizeinbase(v.get_mpz_t(), 2)); }

int popcount(const mpz_class& v) { return int(mpz_popcount(v.get_mpz_t())); }

// Montgomery products the programs form
int planned_products(const Job& job) {
  if (job.opcode == kOpModexpPub) {
    return job.e == 0 ? 8 : bit_length(job.e) + popcount(job.e) + 6;
  }
  const int bits = (job.flags & kPrime) ? job.mod_bits + 64 : job.exp_bits;
  const int windows = (bits + 3) / 4;
  return 5 * windows + 17;
}

const char* name_of(int opcode) { return opcode == kOpModexpPub ? "MODEXP_PUB" : "MODEXP"; }

// =============================================================================
// Cases
// =============================================================================

struct Cases {
  Bench& bench;
  Tally& tally;

  std::mt19937_64& rng() { return bench.rng(); }

  Job random_job(int opcode, int mod_bits, int exp_bits, int flags, bool prime_modulus) {
    Job job;
    job.opcode = opcode;
    job.flags = flags;
    job.mod_bits = mod_bits;
    job.exp_bits = exp_bits;
    job.m = prime_modulus ? random_prime(rng(), mod_bits) : random_modulus(rng(), mod_bits);
    job.b = random_bits(rng(), mod_bits) % job.m;
    if (job.b == 0) job.b = 1;
    job.e = random_bits(rng(), exp_bits) | (mpz_class(1) << (exp_bits - 1));
    job.in0 = kIn0 + rng()() % 64;
    job.in1 = kIn1 + rng()() % 64;
    job.in2 = kIn2 + rng()() % 64;
    job.out0 = kOut0 + rng()() % 64;
    return job;
  }

  // full job against GMP, with the product count and the scrub
  Result compute(const Job& job, const std::string& what, bool print_count = false) {
    const Result res = bench.run(job);
    const mpz_class want = expected(job, res.r);
    const int draws = (job.opcode == kOpModexp && (job.flags & kPrime)) ? 1 : 0;
    // the multiplier's plain mode takes B of 32 words at most
    const int plain = draws * (job.mod_bits > 2048 ? 2 : 1);
    bool ok = !res.timed_out && res.status == kOk && res.value == want;
    ok = ok && res.products == planned_products(job) && res.plain == plain && res.draws == draws;
    ok = ok && res.loads == 3 && res.stores == 1 && res.quiet_seen && !res.quiet_at_store;
    const bool clear = bench.bnmem_clear();
    tally.record(ok && clear,
                 what + ": " + name_of(job.opcode) + " mod_bits " + std::to_string(job.mod_bits) +
                     " exp_bits " + std::to_string(job.exp_bits) + ((job.flags & kPrime) ? " PRIME" : "") +
                     ", status " + std::to_string(res.status) + ", products " +
                     std::to_string(res.products) + " of " + std::to_string(planned_products(job)) +
                     ", cycles " + std::to_string(res.cycles) + (clear ? "" : ", bnmem not clear") +
                     (res.value == want ? "" : ", wrong result"));
    if (print_count) {
      std::printf("CYCLES %s: %llu (%.1f us at 384 MHz)\n", what.c_str(),
                  (unsigned long long)res.cycles, double(res.cycles) / 384.0);
    }
    return res;
  }

  // job refused or failed before any product
  Result refused(const Job& job, int status, bool zero_count, const std::string& what) {
    const Result res = bench.run(job);
    bool ok = !res.timed_out && res.status == status && !res.stored && res.draws == 0 &&
              res.products == 0 && res.plain == 0;
    if (zero_count) ok = ok && res.cycles == 0 && res.loads == 0;
    tally.record(ok, what + ": status " + std::to_string(res.status) + ", cycles " +
                         std::to_string(res.cycles) + ", loads " + std::to_string(res.loads));
    return res;
  }

  // -----------------------------------------------------------------------------

  void results() {
    // MODEXP_PUB with e = 65537 and with random exponents
    for (int bits : {256, 1024, 2048}) {
      Job job = random_job(kOpModexpPub, bits, 17, 0, false);
      job.e = 65537;
      compute(job, "RSA-" + std::to_string(bits) + " public, e = 65537", bits == 2048);
    }
    for (int bits : {256, 1024}) {
      Job job = random_job(kOpModexpPub, bits, bits, kInBig | kOutBig, false);
      compute(job, "random exponent, big-endian");
    }

    // MODEXP without blinding, full exponents
    for (int bits : {256, 1024, 2048}) {
      Job job = random_job(kOpModexp, bits, bits, 0, false);
      compute(job, "MODEXP " + std::to_string(bits) + ", full exponent", bits == 2048);
    }

    // MODEXP with blinding, on a prime and on a composite modulus
    for (int bits : {256, 1024}) {
      Job job = random_job(kOpModexp, bits, bits - 1, kPrime, true);
      compute(job, "MODEXP " + std::to_string(bits) + " PRIME, prime m");
    }
    {
      Job job = random_job(kOpModexp, 512, 300, kPrime | kInBig, false);
      compute(job, "MODEXP 512 PRIME, composite m");
    }
  }

  void lengths() {
    // lengths that are not multiples of a word or a window
    const int pairs[][2] = {{257, 1}, {257, 257}, {1000, 3}, {1000, 999}, {320, 7}, {4095, 5}};
    for (auto& p : pairs) {
      Job job = random_job(kOpModexp, p[0], p[1], 0, false);
      compute(job, "odd lengths");
      Job pub = random_job(kOpModexpPub, p[0], p[1], kOutBig, false);
      compute(pub, "odd lengths");
    }
    {
      Job job = random_job(kOpModexp, 300, 64, kPrime, false);
      compute(job, "blinded, 300 bits");
    }
  }

  void edges() {
    // e = 0, e = 1, b = 0, b = 1, b = m - 1, top bit of e clear
    Job job = random_job(kOpModexpPub, 256, 40, 0, false);
    job.e = 0;
    compute(job, "MODEXP_PUB e = 0");
    job.opcode = kOpModexp;
    compute(job, "MODEXP e = 0");
    job.e = 1;
    compute(job, "MODEXP e = 1");
    job.opcode = kOpModexpPub;
    compute(job, "MODEXP_PUB e = 1");
    job.e = mpz_class(1) << 39;
    compute(job, "MODEXP_PUB e = 2^39");
    job.e = 12345;
    job.b = 0;
    compute(job, "MODEXP_PUB b = 0");
    job.opcode = kOpModexp;
    compute(job, "MODEXP b = 0");
    job.b = job.m - 1;
    compute(job, "MODEXP b = m - 1");
    job.b = 1;
    job.flags = kPrime;
    compute(job, "MODEXP PRIME b = 1");
    // the largest modulus of its length
    Job top = random_job(kOpModexp, 512, 512, 0, false);
    top.m = (mpz_class(1) << 512) - 1;
    top.b = top.m - 2;
    compute(top, "MODEXP m = 2^512 - 1");
  }

  void checks() {
    Job base = random_job(kOpModexp, 256, 200, 0, false);

    // descriptor checks, with nothing run
    for (int opcode : {0x00, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F, 0x10, 0xFF}) {
      Job job = base;
      job.opcode = opcode;
      refused(job, kBadOpcode, true, "opcode " + std::to_string(opcode));
    }
    const int bad_lengths[][2] = {{255, 1}, {4097, 1}, {0, 0}, {256, 0}, {256, 257}, {4096, 4097},
                                  {65535, 1}, {512, 65535}};
    for (auto& l : bad_lengths) {
      for (int opcode : {kOpModexpPub, kOpModexp}) {
        Job job = base;
        job.opcode = opcode;
        job.mod_bits = l[0];
        job.exp_bits = l[1];
        refused(job, kLengthError,
                true, std::string(name_of(opcode)) + " LENGTH_ERROR mod_bits " +
                          std::to_string(l[0]) + " exp_bits " + std::to_string(l[1]));
      }
    }

    // input checks, in the order of the specification
    struct Bad {
      const char* what;
      int         flags;
      int         change;
      int         check;
    };
    const Bad bad[] = {{"even m", 0, 0, 4},
                       {"m top bit clear", 0, 1, 4},
                       {"m above mod_bits", 0, 2, 4},
                       {"even m, PRIME", kPrime, 0, 4},
                       {"m top bit clear, PRIME", kPrime, 1, 4},
                       {"m above mod_bits, PRIME", kPrime, 2, 4},
                       {"b = m", 0, 3, 5},
                       {"b > m", 0, 4, 5},
                       {"b = m, PRIME", kPrime, 3, 5},
                       {"b = 0 with PRIME", kPrime, 5, 5},
                       {"e above exp_bits", 0, 6, 6},
                       {"e above exp_bits, PRIME", kPrime, 6, 6}};

    // Every failing part of one check must take the count of the check, so
    // the operands sit at fixed addresses.
    std::map<std::string, std::vector<std::pair<std::string, uint64_t>>> classes;
    for (const Bad& c : bad) {
      for (int opcode : {kOpModexpPub, kOpModexp}) {
        if (c.change == 5 && opcode == kOpModexpPub) continue;
        Job job = random_job(opcode, 260, 203, c.flags, false);
        job.in0 = kIn0 + 5;
        job.in1 = kIn1 + 9;
        job.in2 = kIn2 + 14;
        job.out0 = kOut0 + 3;
        switch (c.change) {
          case 0: job.m -= 1; break;
          case 1: job.m -= mpz_class(1) << 259; break;
          case 2: job.m += mpz_class(1) << 260; break;
          case 3: job.b = job.m; break;
          case 4: job.b = job.m + 5; break;
          case 5: job.b = 0; break;
          default: job.e += mpz_class(1) << 203; break;
        }
        // the loads cut the value to its byte length, so m above mod_bits
        // sits in the top byte
        const Result res =
            refused(job, kOperandInvalid, false, std::string(name_of(opcode)) + " " + c.what);
        const bool blinded = opcode == kOpModexp && (c.flags & kPrime);
        const std::string name = std::string(name_of(opcode)) + (blinded ? " PRIME" : "") +
                                 " check " + std::to_string(c.check);
        classes[name].emplace_back(c.what, res.cycles);
      }
    }
    for (const auto& [name, runs] : classes) {
      if (runs.size() < 2) continue;
      bool same = true;
      std::string list;
      for (const auto& [what, cycles] : runs) {
        same = same && cycles == runs.front().second;
        list += std::string(list.empty() ? "" : ", ") + what + " " + std::to_string(cycles);
      }
      tally.record(same, name + ", one count for every failing part: " + list);
    }
    {
      // a failed check takes the same time for any failing value
      Job a = random_job(kOpModexp, 260, 203, 0, false);
      a.b = a.m + 1;
      Job b2 = random_job(kOpModexp, 260, 203, 0, false);
      b2.b = b2.m;
      const Result ra = bench.run(a);
      const Result rb = bench.run(b2);
      tally.record(ra.status == kOperandInvalid && ra.cycles == rb.cycles,
                   "failed base check, equal counts " + std::to_string(ra.cycles) + " and " +
                       std::to_string(rb.cycles));
    }
    // MODEXP_PUB ignores PRIME, so b = 0 passes
    Job pub = random_job(kOpModexpPub, 256, 30, kPrime, false);
    pub.b = 0;
    compute(pub, "MODEXP_PUB b = 0 with PRIME");
  }

  void equal_counts() {
    for (int flags : {0, kPrime}) {
      uint64_t first = 0;
      bool same = true;
      int ok = 0;
      const int runs = 6;
      for (int i = 0; i < runs; i++) {
        Job job = random_job(kOpModexp, 512, 512, flags, false);
        if (i == 1) job.e = mpz_class(1) << 511;
        if (i == 2) job.e = (mpz_class(1) << 512) - 1;
        if (i == 3) job.b = 1;
        const Result res = bench.run(job);
        if (res.status == kOk && res.value == expected(job, res.r)) ok++;
        if (i == 0) first = res.cycles;
        same = same && res.cycles == first;
      }
      tally.record(same && ok == runs, std::string("MODEXP 512") + (flags ? " PRIME" : "") +
                                           ": equal counts over " + std::to_string(runs) +
                                           " inputs, " + std::to_string(first) + " cycles");
    }
    {
      // MODEXP_PUB: same e, other b and m
      uint64_t first = 0;
      bool same = true;
      Job job = random_job(kOpModexpPub, 1024, 17, 0, false);
      job.e = 65537;
      for (int i = 0; i < 3; i++) {
        Job other = random_job(kOpModexpPub, 1024, 17, 0, false);
        other.e = job.e;
        const Result res = bench.run(other);
        if (i == 0) first = res.cycles;
        same = same && res.cycles == first && res.status == kOk;
      }
      tally.record(same, "MODEXP_PUB 1024: count independent of b and m, " + std::to_string(first));
    }
  }

  void stops() {
    // abort in the middle of the windows
    {
      Job job = random_job(kOpModexp, 2048, 2048, 0, false);
      Faults f;
      f.abort_at = 300000;
      f.abort_on_product = true;
      const Result res = bench.run(job, f);
      const bool clear = bench.bnmem_clear();
      tally.record(res.status == kAborted && !res.stored && clear &&
                       res.stop_to_done <= uint64_t(kStopLimit),
                   "abort of MODEXP 2048: status " + std::to_string(res.status) +
                       ", stop to record " + std::to_string(res.stop_to_done) + " cycles");
    }
    for (uint64_t at : {uint64_t(5), uint64_t(60), uint64_t(700)}) {
      Job job = random_job(kOpModexp, 1024, 1024, kPrime, false);
      Faults f;
      f.abort_at = at;
      const Result res = bench.run(job, f);
      const bool clear = bench.bnmem_clear();
      tally.record(res.status == kAborted && !res.stored && clear &&
                       res.stop_to_done <= uint64_t(kStopLimit),
                   "abort at " + std::to_string(at) + ": status " + std::to_string(res.status) +
                       ", stop to record " + std::to_string(res.stop_to_done));
    }
    // load bus errors, and a store bus error
    for (int load = 0; load < 3; load++) {
      Job job = random_job(kOpModexpPub, 1024, 17, 0, false);
      job.e = 65537;
      Faults f;
      f.bus_error_load = load;
      const Result res = bench.run(job, f);
      const bool clear = bench.bnmem_clear();
      tally.record(res.status == kBusError && res.products == 0 && !res.stored && clear,
                   "bus error on load " + std::to_string(load) + ": status " +
                       std::to_string(res.status) + ", products " + std::to_string(res.products));
    }
    {
      Job job = random_job(kOpModexpPub, 1024, 17, 0, false);
      job.e = 65537;
      Faults f;
      f.bus_error_store = true;
      const Result res = bench.run(job, f);
      tally.record(res.status == kBusError && bench.bnmem_clear(),
                   "bus error on the store: status " + std::to_string(res.status));
    }
    // entropy timeout on the blinding word
    {
      Job job = random_job(kOpModexp, 1024, 1024, kPrime, false);
      Faults f;
      f.entropy_timeout = true;
      const Result res = bench.run(job, f);
      tally.record(res.status == kEntropyError && res.products == 0 && !res.stored &&
                       bench.bnmem_clear(),
                   "entropy timeout: status " + std::to_string(res.status));
    }
    // a job after the stops runs normally
    Job job = random_job(kOpModexp, 256, 256, kPrime, true);
    compute(job, "after the stops");
  }

  void largest() {
    Job blinded = random_job(kOpModexp, 2048, 2048, kPrime, true);
    compute(blinded, "MODEXP 2048 PRIME, prime m", true);
    Job pub = random_job(kOpModexpPub, 4096, 17, 0, false);
    pub.e = 65537;
    compute(pub, "RSA-4096 public, e = 65537", true);
    Job job = random_job(kOpModexp, 4096, 4096, kPrime, true);
    compute(job, "MODEXP 4096 PRIME", true);
    Job split = random_job(kOpModexp, 2100, 40, kPrime | kOutBig, false);
    compute(split, "MODEXP 2100 PRIME, composite m");

    // a stop just after a product at s = 64 has started
    Job stopped = random_job(kOpModexp, 4096, 4096, 0, false);
    Faults f;
    f.abort_at = 150000;
    f.abort_on_product = true;
    const Result res = bench.run(stopped, f);
    tally.record(res.status == kAborted && !res.stored && bench.bnmem_clear() &&
                     res.stop_to_done <= uint64_t(kStopLimit),
                 "abort of MODEXP 4096 after a product started: status " +
                     std::to_string(res.status) + ", stop to record " +
                     std::to_string(res.stop_to_done) + " cycles");
  }
};

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = lzp_tb::plusarg(context.get(), "seed", 11);
  Bench bench(context.get(), seed);
  Tally tally;
  Cases cases{bench, tally};

  tally.record(bench.bnmem_clear(), "bnmem reads zero after reset");
  if (lzp_tb::plusarg(context.get(), "large", 0) != 0) {
    cases.largest();
  } else {
    cases.checks();
    cases.edges();
    cases.lengths();
    cases.results();
    cases.equal_counts();
    cases.stops();
  }
  tally.record(bench.unexpected_ == 0, "only long transfers and blinding draws dispatched");

  bench.top()->final();
  return tally.finish("seq-modexp");
}
