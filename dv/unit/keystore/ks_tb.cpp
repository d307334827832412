// =============================================================================
// ks_tb.cpp : keystore testbench
// =============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "Vks_tb_top.h"
#include "lzp_harness.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 64;
constexpr int kBeats = 9;
constexpr int kStatusOk = 0;
constexpr int kStatusRefused = 1;
constexpr int kStatusAborted = 2;
constexpr int kOpRead = 0;
constexpr int kOpWrite = 1;
constexpr int kFlagError = 3;
constexpr int kOpSpan = 2;
constexpr int kOpSpanWrite = 3;
constexpr int kFlagZero = 0;
constexpr int kKindEc = 0;
constexpr int kKindRsaCrt = 1;
constexpr int kKindRsaPriv = 2;
constexpr int kKindFfdh = 3;
constexpr int kKindCont = 4;

// lzp_key_meta_t: kind [13:11], binding [10:5], span [4:0]
constexpr uint32_t meta(int kind, int binding, int span = 0) {
  return (uint32_t(kind) << 11) | (uint32_t(binding) << 5) | uint32_t(span);
}

using Key = std::array<uint64_t, kBeats>;
using Word = std::array<uint64_t, 4>;

Key random_key(std::mt19937_64 &rng) {
  Key k;
  for (auto &w : k) w = rng();
  return k;
}

template <typename W>
void put(W &port, const Key &k) {
  for (int i = 0; i < kBeats; i++) {
    port[2 * i] = static_cast<uint32_t>(k[i]);
    port[2 * i + 1] = static_cast<uint32_t>(k[i] >> 32);
  }
}

template <typename W>
Key get(const W &port) {
  Key k;
  for (int i = 0; i < kBeats; i++)
    k[i] = uint64_t(port[2 * i]) | (uint64_t(port[2 * i + 1]) << 32);
  return k;
}

bool is_zero(const Key &k) {
  for (auto w : k)
    if (w) return false;
  return true;
}

// span S of a list of slot keys, as 256-bit words with zero above 576L
std::vector<Word> span_words(const std::vector<Key> &keys) {
  std::vector<uint64_t> lanes;
  for (const Key &k : keys) lanes.insert(lanes.end(), k.begin(), k.end());
  std::vector<Word> words((lanes.size() + 3) / 4, Word{});
  for (size_t i = 0; i < lanes.size(); i++) words[i / 4][i % 4] = lanes[i];
  return words;
}

template <typename W>
void put_word(W &port, const Word &w) {
  for (int i = 0; i < 4; i++) {
    port[2 * i] = static_cast<uint32_t>(w[i]);
    port[2 * i + 1] = static_cast<uint32_t>(w[i] >> 32);
  }
}

template <typename W>
Word get_word(const W &port) {
  Word w;
  for (int i = 0; i < 4; i++) w[i] = uint64_t(port[2 * i]) | (uint64_t(port[2 * i + 1]) << 32);
  return w;
}

struct SpanRsp {
  bool got = false;
  bool error = true;
  bool zero_flag = false;
  int len = 0;
  int rsp_cycle = -1;
  std::vector<Word> words;
  int lasts = 0;
  bool last_on_final = false;
  size_t taken = 0;
};

struct JobRsp {
  bool error;
  bool secret;
  bool wen;
  Key data;
};

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------

struct Bench {
  Vks_tb_top *dut;
  lzp_tb::Clock<Vks_tb_top> clock;
  int errors = 0;

  // events seen on the last clock edge
  std::vector<int> skey_rsps;
  int lost_pulses = 0;
  std::vector<uint64_t> lost_cycles;
  int hkey_dones = 0;
  bool hkey_last_ok = false;

  // metadata of the next writes and the curve byte of the next job
  uint32_t host_meta = 0;
  uint32_t load_meta = 0;
  int job_curve = 0;

  bool backpressure = false;
  std::mt19937_64 stall_rng{7};

  explicit Bench(Vks_tb_top *d) : dut(d), clock(d) {}

  void fail(const char *what) {
    if (errors < 20) std::printf("  cycle %llu: %s\n", (unsigned long long)clock.cycle(), what);
    errors++;
  }

  void clear_inputs() {
    dut->hkey_valid_i = 0;
    dut->skey_valid_i = 0;
    dut->zero_valid_i = 0;
    dut->ring_reset_i = 0;
    dut->fault_zero_i = 0;
    dut->req_valid_i = 0;
    dut->rsp_ready_i = 0;
    dut->hkey_meta_i = host_meta;
    dut->skey_meta_i = load_meta;
    dut->job_curve_i = job_curve;
    dut->job_span_len_i = 0;
    dut->req_imm_i = 0;
    dut->req_b_i = 0;
    dut->span_flush_i = 0;
    dut->span_rd_ready_i = 0;
    dut->span_wr_valid_i = 0;
    dut->span_wr_last_i = 0;
  }

  void reset() {
    clear_inputs();
    dut->job_active_i = 0;
    clock.reset(1);
  }

  void eval() { clock.eval(); }

  // clock edge, outputs sampled before it
  void tick() {
    clock.tick();
    if (dut->skey_rsp_valid_o) skey_rsps.push_back(dut->skey_rsp_status_o);
    if (dut->job_slot_lost_o) {
      lost_pulses++;
      lost_cycles.push_back(clock.cycle());
    }
    if (dut->hkey_done_o) {
      hkey_dones++;
      hkey_last_ok = dut->hkey_ok_o;
    }
  }

  void idle(int n) {
    for (int i = 0; i < n; i++) tick();
  }

  void wait_scrub_done() {
    lzp_tb::wait_until(*this, [&] { return dut->scrub_done_o != 0; }, 500);
    lzp_tb::wait_until(*this, [&] { return dut->slot_scrub_o == 0; }, 500);
  }

  bool valid(int slot) { return (dut->slot_valid_o >> slot) & 1; }
  bool scrubbing(int slot) { return (dut->slot_scrub_o >> slot) & 1; }
  int owner(int slot) { return (dut->slot_owner_o[slot / 8] >> (4 * (slot % 8))) & 0xf; }

  // returns hkey_ok
  bool host_commit(int slot, int ring, const Key &k) {
    dut->hkey_slot_i = slot;
    dut->hkey_ring_i = ring;
    dut->hkey_meta_i = host_meta;
    put(dut->hkey_data_i, k);
    int before = hkey_dones;
    if (lzp_tb::send(*this, dut->hkey_valid_i, dut->hkey_ready_o, 199) < 0) fail("host commit never accepted");
    if (lzp_tb::wait_until(*this, [&] { return hkey_dones != before; }, 4) < 0) fail("no hkey_done");
    return hkey_last_ok;
  }

  // sends one beat, returns the cycles waited for ready
  int skey_beat(int slot, int ring, uint64_t data, bool last) {
    dut->skey_slot_i = slot;
    dut->skey_ring_i = ring;
    dut->skey_meta_i = load_meta;
    dut->skey_data_i = data;
    dut->skey_last_i = last;
    int waited = lzp_tb::send(*this, dut->skey_valid_i, dut->skey_ready_o, 499);
    if (waited < 0) fail("secure beat never accepted");
    return waited;
  }

  int skey_response() {
    if (lzp_tb::wait_until(*this, [&] { return !skey_rsps.empty(); }, 20) < 0) {
      fail("no secure port response");
      return -1;
    }
    int s = skey_rsps.front();
    skey_rsps.erase(skey_rsps.begin());
    return s;
  }

  // beats = number of beats, last_at = beat index carrying last
  int secure_load(int slot, int ring, const Key &k, int beats = kBeats, int last_at = kBeats - 1) {
    for (int b = 0; b < beats; b++) skey_beat(slot, ring, b < kBeats ? k[b] : 0, b == last_at);
    return skey_response();
  }

  JobRsp job(int op, int ring, int slot, const Key &a = Key{}) {
    dut->job_active_i = 1;
    dut->job_ring_i = ring;
    dut->job_slot_i = slot;
    dut->job_curve_i = job_curve;
    dut->req_op_i = op;
    dut->req_dst_i = 17;
    put(dut->req_a_i, a);
    if (lzp_tb::send(*this, dut->req_valid_i, dut->req_ready_o, 199) < 0) fail("job request never accepted");
    JobRsp r{true, false, false, {}};
    // the response is held back for a random number of cycles
    int hold = backpressure ? int(stall_rng() % 4) : 0;
    dut->rsp_ready_i = hold == 0;
    int n = 0;
    for (; n < 20; n++) {
      eval();
      if (dut->rsp_valid_o && !dut->rsp_ready_i) {
        tick();
        if (--hold <= 0) dut->rsp_ready_i = 1;
        continue;
      }
      if (dut->rsp_valid_o) {
        r.error = (dut->rsp_flags_o >> kFlagError) & 1;
        r.secret = dut->rsp_secret_o;
        r.wen = dut->rsp_wen_o;
        r.data = get(dut->rsp_data_o);
        if (dut->rsp_dst_o != 17) fail("rsp dst does not echo req dst");
        tick();
        break;
      }
      tick();
    }
    if (n == 20) fail("no job response");
    dut->rsp_ready_i = 0;
    return r;
  }

  // One KS_SPAN or KS_SPANW with its stream. The read side takes words with
  // random stalls when backpressure is set, the write side offers words with
  // random gaps. The hook runs before every edge with the cycle count.
  SpanRsp span(int op, int ring, int slot, int kind, int len, int binding, bool check_binding,
               const std::vector<Word> &send_words = {},
               const std::function<void(int)> &hook = {}, int limit = 600) {
    dut->job_active_i = 1;
    dut->job_ring_i = ring;
    dut->job_slot_i = slot;
    dut->req_op_i = op;
    dut->req_dst_i = 17;
    dut->req_imm_i = kind;
    dut->req_b_i = (len & 31) | ((binding & 63) << 5) | (check_binding ? 1u << 11 : 0u);
    if (lzp_tb::send(*this, dut->req_valid_i, dut->req_ready_o, 199) < 0) fail("span request never accepted");
    dut->req_b_i = 0;
    SpanRsp r;
    bool done_stream = false;
    int n = 0;
    for (; n < limit; n++) {
      dut->rsp_ready_i = 1;
      if (!r.got || !done_stream) {
        dut->span_rd_ready_i = !backpressure || (stall_rng() % 3 != 0);
        bool offer = r.taken < send_words.size() && (!backpressure || stall_rng() % 3 != 0);
        dut->span_wr_valid_i = offer;
        if (offer) {
          put_word(dut->span_wr_data_i, send_words[r.taken]);
          dut->span_wr_last_i = r.taken + 1 == send_words.size();
        }
      }
      if (hook) hook(n);
      eval();
      if (dut->rsp_valid_o) {
        if (r.got) fail("second span response");
        r.got = true;
        r.error = (dut->rsp_flags_o >> kFlagError) & 1;
        r.zero_flag = (dut->rsp_flags_o >> kFlagZero) & 1;
        r.len = dut->rsp_data_o[0] & 31;
        r.rsp_cycle = n;
        if (dut->rsp_dst_o != 17) fail("span rsp dst does not echo req dst");
        if (dut->rsp_wen_o || dut->rsp_secret_o) fail("span rsp writes a register");
      }
      if (dut->span_rd_valid_o && dut->span_rd_ready_i) {
        r.words.push_back(get_word(dut->span_rd_data_o));
        if (dut->span_rd_last_o) {
          r.lasts++;
          done_stream = true;
        }
      }
      if (dut->span_wr_valid_i && dut->span_wr_ready_o) {
        r.taken++;
        if (r.taken == send_words.size()) done_stream = true;
      }
      tick();
      if (r.got && (done_stream || (op == kOpSpan && r.error) || (op == kOpSpanWrite && send_words.empty()))) break;
    }
    r.last_on_final = r.lasts == 1;
    dut->rsp_ready_i = 0;
    dut->span_rd_ready_i = 0;
    dut->span_wr_valid_i = 0;
    dut->span_wr_last_i = 0;
    // the stream must be over: no word left, the unit free again
    for (int i = 0; i < 3; i++) {
      if (hook) hook(n + 1 + i);
      eval();
      if (dut->span_rd_valid_o && op == kOpSpan && !r.error) fail("span word after last");
      tick();
    }
    if (!r.got) fail("no span response");
    return r;
  }

  void zeroize(int slot) {
    dut->zero_valid_i = 1;
    dut->zero_slot_i = slot;
    tick();
    dut->zero_valid_i = 0;
  }

  void ring_reset(int ring) {
    dut->ring_reset_i = 1u << ring;
    tick();
    dut->ring_reset_i = 0;
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  auto *dut = new Vks_tb_top;
  Bench b(dut);
  std::mt19937_64 rng(0x5eed0002);
  lzp_tb::Tally tally;

  auto run = [&](const char *name, const std::function<bool()> &body) {
    tally.run(name, 58, b.errors, body);
  };

  b.reset();

  // ===========================================================================
  // Reset and scrub
  // ===========================================================================

  run("key-window commit right after reset is refused", [&] {
    bool ready_in_reset_scrub = false;
    Key k = random_key(rng);
    bool ok = b.host_commit(63, 1, k);
    dut->eval();
    ready_in_reset_scrub = dut->skey_ready_o;
    bool ok2 = b.host_commit(63, 1, k);
    b.wait_scrub_done();
    return !ok && !ok2 && !ready_in_reset_scrub && !b.valid(63) && dut->scrub_done_o;
  });

  run("secure port not ready until scrub done", [&] {
    b.reset();
    // the first beat is offered from the first cycle and held until taken
    int waited = b.skey_beat(3, 0, 0x1234, false);
    bool done_at_accept = dut->scrub_done_o;
    for (int i = 1; i < kBeats; i++) b.skey_beat(3, 0, i, i == kBeats - 1);
    int st = b.skey_response();
    b.wait_scrub_done();
    // 64 slots, one RAM write each
    return waited >= 64 && waited < 70 && done_at_accept && st == kStatusOk;
  });

  run("only the loaded slot valid after reset scrub", [&] {
    return dut->slot_valid_o == (1ull << 3) && dut->slot_scrub_o == 0;
  });

  // ===========================================================================
  // Normal writes and reads
  // ===========================================================================

  Key k5 = random_key(rng);

  run("host commit then job read", [&] {
    bool ok = b.host_commit(5, 2, k5);
    JobRsp r = b.job(kOpRead, 2, 5);
    return ok && b.valid(5) && b.owner(5) == 2 && !r.error && r.secret && r.wen && r.data == k5;
  });

  run("secure load then job read", [&] {
    Key k = random_key(rng);
    int st = b.secure_load(9, 4, k);
    JobRsp r = b.job(kOpRead, 4, 9);
    return st == kStatusOk && b.valid(9) && b.owner(9) == 4 && !r.error && r.data == k;
  });

  run("keygen write then job read", [&] {
    Key k = random_key(rng);
    JobRsp w = b.job(kOpWrite, 6, 11, k);
    JobRsp r = b.job(kOpRead, 6, 11);
    return !w.error && !w.wen && b.valid(11) && b.owner(11) == 6 && !r.error && r.data == k;
  });

  run("job read of an empty slot gets an error and zero", [&] {
    JobRsp r = b.job(kOpRead, 2, 40);
    return r.error && is_zero(r.data);
  });

  // ===========================================================================
  // Ownership
  // ===========================================================================

  run("refused foreign-ring writes leave the slot intact", [&] {
    bool host_ok = b.host_commit(5, 3, random_key(rng));
    int st = b.secure_load(5, 3, random_key(rng));
    JobRsp w = b.job(kOpWrite, 3, 5, random_key(rng));
    JobRsp r = b.job(kOpRead, 2, 5);
    return !host_ok && st == kStatusRefused && w.error && b.valid(5) && b.owner(5) == 2 &&
           !r.error && r.data == k5;
  });

  run("job read of a foreign slot gets an error and zero", [&] {
    JobRsp r = b.job(kOpRead, 7, 5);
    return r.error && is_zero(r.data);
  });

  run("owner may overwrite its own slot", [&] {
    k5 = random_key(rng);
    bool ok = b.host_commit(5, 2, k5);
    JobRsp r = b.job(kOpRead, 2, 5);
    return ok && !r.error && r.data == k5;
  });

  // ===========================================================================
  // Races
  // ===========================================================================

  run("zeroize then secure load to the same slot waits, loads", [&] {
    Key old_key = random_key(rng);
    Key new_key = random_key(rng);
    if (b.secure_load(20, 1, old_key) != kStatusOk) return false;
    // hold the RAM with job reads so the scrub is delayed
    dut->zero_valid_i = 1;
    dut->zero_slot_i = 20;
    b.tick();
    dut->zero_valid_i = 0;
    bool scrub_seen = b.scrubbing(20) && !b.valid(20);
    int waited = b.skey_beat(20, 1, new_key[0], false);
    for (int i = 1; i < kBeats; i++) b.skey_beat(20, 1, new_key[i], i == kBeats - 1);
    int st = b.skey_response();
    JobRsp r = b.job(kOpRead, 1, 20);
    return scrub_seen && waited >= 1 && st == kStatusOk && !r.error && r.data == new_key;
  });

  run("job read during a secure load gets an error, no mixed data", [&] {
    Key old_key = random_key(rng);
    Key new_key = random_key(rng);
    if (b.secure_load(30, 8, old_key) != kStatusOk) return false;
    bool all_ok = true;
    for (int i = 0; i < kBeats; i++) {
      b.skey_beat(30, 8, new_key[i], i == kBeats - 1);
      if (i < kBeats - 1) {
        bool loading = !b.valid(30) && !b.scrubbing(30);
        JobRsp r = b.job(kOpRead, 8, 30);
        all_ok &= loading && r.error && is_zero(r.data);
      }
    }
    int st = b.skey_response();
    JobRsp r = b.job(kOpRead, 8, 30);
    return all_ok && st == kStatusOk && !r.error && r.data == new_key;
  });

  run("job read on the last beat returns old error or new key", [&] {
    Key new_key = random_key(rng);
    for (int i = 0; i < kBeats - 1; i++) b.skey_beat(30, 8, new_key[i], false);
    // last beat and a job read in the same cycle, the read wins the RAM
    dut->skey_valid_i = 1;
    dut->skey_slot_i = 30;
    dut->skey_ring_i = 8;
    dut->skey_data_i = new_key[kBeats - 1];
    dut->skey_last_i = 1;
    dut->eval();
    bool fire = dut->skey_ready_o;
    b.tick();
    dut->skey_valid_i = 0;
    JobRsp r = b.job(kOpRead, 8, 30);
    int st = b.skey_response();
    JobRsp r2 = b.job(kOpRead, 8, 30);
    bool first_ok = (r.error && is_zero(r.data)) || (!r.error && r.data == new_key);
    return fire && first_ok && st == kStatusOk && !r2.error && r2.data == new_key;
  });

  run("zeroize while a job holds the slot pulses job_slot_lost", [&] {
    Key k = random_key(rng);
    b.host_commit(33, 5, k);
    dut->job_active_i = 1;
    dut->job_ring_i = 5;
    dut->job_slot_i = 33;
    b.idle(2);
    int before = b.lost_pulses;
    b.zeroize(33);
    b.idle(2);
    int after_cmd = b.lost_pulses - before;
    JobRsp r = b.job(kOpRead, 5, 33);
    b.idle(4);
    return after_cmd == 1 && r.error && is_zero(r.data) && !b.valid(33);
  });

  run("fault zeroize of the job's slot pulses job_slot_lost", [&] {
    Key k = random_key(rng);
    b.host_commit(34, 5, k);
    dut->job_active_i = 1;
    dut->job_ring_i = 5;
    dut->job_slot_i = 34;
    int before = b.lost_pulses;
    dut->fault_zero_i = 1;
    b.tick();
    dut->fault_zero_i = 0;
    b.idle(3);
    return b.lost_pulses - before == 1 && !b.valid(34);
  });

  run("fault zeroize leaves another ring's slot", [&] {
    Key k = random_key(rng);
    b.host_commit(36, 6, k);
    dut->job_active_i = 1;
    dut->job_ring_i = 5;
    dut->job_slot_i = 36;
    int before = b.lost_pulses;
    dut->fault_zero_i = 1;
    b.tick();
    dut->fault_zero_i = 0;
    b.idle(3);
    bool kept = b.lost_pulses == before && b.valid(36) && !b.scrubbing(36) && b.owner(36) == 6;
    dut->job_ring_i = 6;
    JobRsp r = b.job(kOpRead, 6, 36);
    b.idle(2);
    return kept && !r.error && r.data == k;
  });

  run("zeroize between read accept and data returns error", [&] {
    Key k = random_key(rng);
    b.host_commit(35, 5, k);
    dut->job_active_i = 1;
    dut->job_ring_i = 5;
    dut->job_slot_i = 35;
    dut->req_valid_i = 1;
    dut->req_op_i = kOpRead;
    dut->req_dst_i = 17;
    dut->eval();
    bool fire = dut->req_ready_o;
    b.tick();
    dut->req_valid_i = 0;
    dut->zero_valid_i = 1;
    dut->zero_slot_i = 35;
    b.tick();
    dut->zero_valid_i = 0;
    dut->rsp_ready_i = 1;
    dut->eval();
    bool ok = fire && dut->rsp_valid_o && ((dut->rsp_flags_o >> kFlagError) & 1) &&
              is_zero(get(dut->rsp_data_o));
    b.tick();
    dut->rsp_ready_i = 0;
    return ok;
  });

  run("ring reset zeroizes exactly that ring's slots", [&] {
    for (int s = 0; s < kSlots; s++) b.zeroize(s);
    b.wait_scrub_done();
    std::vector<Key> keys(kSlots);
    for (int s = 0; s < kSlots; s++) {
      keys[s] = random_key(rng);
      if (!b.host_commit(s, s % 5, keys[s])) return false;
    }
    b.ring_reset(3);
    bool ok = true;
    for (int s = 0; s < kSlots; s++) {
      bool hit = (s % 5 == 3);
      ok &= b.valid(s) == !hit && b.scrubbing(s) == hit;
    }
    b.wait_scrub_done();
    for (int s = 0; s < kSlots; s++) {
      JobRsp r = b.job(kOpRead, s % 5, s);
      if (s % 5 == 3) {
        ok &= r.error && is_zero(r.data) && !b.valid(s);
      } else {
        ok &= !r.error && r.data == keys[s] && b.owner(s) == s % 5;
      }
    }
    return ok;
  });

  // The job is stopped by the reset, so a key it writes in that edge must not
  // outlive the reset as a valid key of the ring.
  run("keygen write in the edge of its ring's reset is refused", [&] {
    b.zeroize(44);
    b.wait_scrub_done();
    Key k = random_key(rng);
    dut->job_active_i = 1;
    dut->job_ring_i = 7;
    dut->job_slot_i = 44;
    dut->req_valid_i = 1;
    dut->req_op_i = kOpWrite;
    dut->req_dst_i = 17;
    put(dut->req_a_i, k);
    dut->ring_reset_i = 1u << 7;
    dut->eval();
    bool fire = dut->req_ready_o;
    b.tick();
    dut->req_valid_i = 0;
    dut->ring_reset_i = 0;
    dut->rsp_ready_i = 1;
    lzp_tb::wait_until(b, [&] { return dut->rsp_valid_o != 0; }, 4);
    bool refused = dut->rsp_valid_o && ((dut->rsp_flags_o >> kFlagError) & 1);
    b.tick();
    dut->rsp_ready_i = 0;
    b.idle(2);
    bool gone = !b.valid(44);
    b.wait_scrub_done();
    JobRsp r = b.job(kOpRead, 7, 44);
    return fire && refused && gone && !b.valid(44) && r.error && is_zero(r.data);
  });

  run("ring reset during a load aborts it", [&] {
    b.zeroize(40);
    b.wait_scrub_done();
    Key k = random_key(rng);
    for (int i = 0; i < 4; i++) b.skey_beat(40, 9, k[i], false);
    b.ring_reset(9);
    bool scrub_now = b.scrubbing(40);
    for (int i = 4; i < kBeats; i++) b.skey_beat(40, 9, k[i], i == kBeats - 1);
    int st = b.skey_response();
    b.wait_scrub_done();
    JobRsp r = b.job(kOpRead, 9, 40);
    return scrub_now && st == kStatusAborted && !b.valid(40) && r.error;
  });

  // ===========================================================================
  // Incomplete loads
  // ===========================================================================

  run("last too early aborts and scrubs the slot", [&] {
    b.zeroize(41);
    b.wait_scrub_done();
    int st = b.secure_load(41, 2, random_key(rng), 5, 4);
    bool scrub_after = b.scrubbing(41) || !b.valid(41);
    b.wait_scrub_done();
    return st == kStatusAborted && scrub_after && !b.valid(41);
  });

  run("last on the first beat aborts", [&] {
    int st = b.secure_load(42, 2, random_key(rng), 1, 0);
    b.wait_scrub_done();
    return st == kStatusAborted && !b.valid(42);
  });

  run("last too late aborts with one response", [&] {
    int st = b.secure_load(43, 2, random_key(rng), 11, 10);
    b.idle(5);
    bool single = b.skey_rsps.empty();
    b.wait_scrub_done();
    return st == kStatusAborted && single && !b.valid(43);
  });

  // The response comes in the cycle after the ninth beat, before the source
  // sends its tenth, and the beats up to last are taken without a wait.
  auto overrun = [&](int slot, int ring, int extra, int &status, bool &early, bool &waited) {
    Key k = random_key(rng);
    for (int i = 0; i < kBeats; i++) b.skey_beat(slot, ring, k[i], false);
    early = !b.skey_rsps.empty();
    status = early ? b.skey_rsps.front() : -1;
    b.skey_rsps.clear();
    waited = false;
    for (int i = 0; i < extra; i++) waited |= b.skey_beat(slot, ring, rng(), i == extra - 1) != 0;
  };

  run("ninth beat without last answers at once and drops the rest", [&] {
    Key owned = random_key(rng);
    Key other = random_key(rng);
    b.zeroize(45);
    b.zeroize(46);
    b.wait_scrub_done();
    if (b.secure_load(45, 2, owned) != kStatusOk) return false;

    // refused overrun by another ring leaves the slot alone
    int st_refused = -1;
    bool early_refused = false;
    bool waited_refused = false;
    overrun(45, 3, 4, st_refused, early_refused, waited_refused);
    b.idle(3);
    bool quiet_refused = b.skey_rsps.empty();
    bool kept = b.valid(45) && b.owner(45) == 2;

    // accepted overrun zeroizes the slot at the ninth beat
    int st_aborted = -1;
    bool early_aborted = false;
    bool waited_aborted = false;
    Key k = random_key(rng);
    for (int i = 0; i < kBeats; i++) b.skey_beat(45, 2, k[i], false);
    early_aborted = !b.skey_rsps.empty();
    st_aborted = early_aborted ? b.skey_rsps.front() : -1;
    b.skey_rsps.clear();
    bool zeroized = !b.valid(45) && b.scrubbing(45);

    // a host commit goes on while the source drains
    bool host_ok = b.host_commit(46, 5, other);
    for (int i = 0; i < 3; i++) waited_aborted |= b.skey_beat(45, 2, rng(), i == 2) != 0;
    b.idle(3);
    bool quiet_aborted = b.skey_rsps.empty();

    // the next beat starts a new load
    b.wait_scrub_done();
    int st_next = b.secure_load(46, 5, random_key(rng));
    JobRsp r = b.job(kOpRead, 2, 45);
    return st_refused == kStatusRefused && early_refused && !waited_refused && quiet_refused && kept &&
           st_aborted == kStatusAborted && early_aborted && zeroized && host_ok && !waited_aborted &&
           quiet_aborted && st_next == kStatusOk && r.error && is_zero(r.data);
  });

  run("aborted load of an owned slot loses the old key", [&] {
    Key k = random_key(rng);
    b.zeroize(44);
    b.wait_scrub_done();
    if (b.secure_load(44, 2, k) != kStatusOk) return false;
    int st = b.secure_load(44, 2, random_key(rng), 3, 2);
    b.wait_scrub_done();
    JobRsp r = b.job(kOpRead, 2, 44);
    return st == kStatusAborted && r.error && is_zero(r.data);
  });

  // ===========================================================================
  // Loads that end without their key, with a job holding the slot
  // ===========================================================================

  // A job of the slot's ring reads the old key before the load's first beat
  // and is still running when the load ends. The lost flag must rise in the
  // edge of the zeroization and at no other edge.
  constexpr int kHeldSlot = 24;
  constexpr int kHeldRing = 3;

  auto hold_job = [&](int slot) {
    dut->job_active_i = 0;
    b.zeroize(slot);
    b.wait_scrub_done();
    Key old_key = random_key(rng);
    bool ok = b.host_commit(slot, kHeldRing, old_key);
    JobRsp r = b.job(kOpRead, kHeldRing, slot);
    b.lost_cycles.clear();
    b.skey_rsps.clear();
    return ok && !r.error && r.data == old_key;
  };

  // lost once in the given edge, ABORTED, and the job's next read refused
  auto lost_at = [&](int slot, uint64_t edge, int status) {
    bool once = b.lost_cycles.size() == 1 && b.lost_cycles[0] == edge;
    JobRsp r = b.job(kOpRead, kHeldRing, slot);
    b.wait_scrub_done();
    dut->job_active_i = 0;
    return once && status == kStatusAborted && r.error && is_zero(r.data) && !b.valid(slot);
  };

  auto beats = [&](int slot, int ring, const Key &k, int from, int to, int last_at) {
    for (int i = from; i < to; i++) b.skey_beat(slot, ring, i < kBeats ? k[i] : 0, i == last_at);
  };

  run("job lost when a load ends with last before the ninth", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    beats(kHeldSlot, kHeldRing, k, 0, 3, -1);
    bool quiet = b.lost_cycles.empty();
    beats(kHeldSlot, kHeldRing, k, 3, 4, 3);
    uint64_t edge = b.clock.cycle();
    bool scrub = b.scrubbing(kHeldSlot);
    int st = b.skey_response();
    return quiet && scrub && lost_at(kHeldSlot, edge, st);
  });

  run("job lost when a load ends with last on its first beat", [&] {
    if (!hold_job(kHeldSlot)) return false;
    beats(kHeldSlot, kHeldRing, random_key(rng), 0, 1, 0);
    uint64_t edge = b.clock.cycle();
    bool scrub = b.scrubbing(kHeldSlot);
    int st = b.skey_response();
    return scrub && lost_at(kHeldSlot, edge, st);
  });

  run("job lost when the ninth beat comes without last", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    beats(kHeldSlot, kHeldRing, k, 0, 8, -1);
    bool quiet = b.lost_cycles.empty();
    beats(kHeldSlot, kHeldRing, k, 8, 9, -1);
    uint64_t edge = b.clock.cycle();
    bool scrub = b.scrubbing(kHeldSlot);
    // the dropped beats up to last must not pulse again
    beats(kHeldSlot, kHeldRing, k, 9, 12, 11);
    int st = b.skey_response();
    b.idle(3);
    bool single = b.skey_rsps.empty();
    return quiet && scrub && single && lost_at(kHeldSlot, edge, st);
  });

  run("job lost when a zeroize reaches the load", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    beats(kHeldSlot, kHeldRing, k, 0, 3, -1);
    bool quiet = b.lost_cycles.empty();
    b.zeroize(kHeldSlot);
    uint64_t edge = b.clock.cycle();
    beats(kHeldSlot, kHeldRing, k, 3, kBeats, kBeats - 1);
    int st = b.skey_response();
    return quiet && lost_at(kHeldSlot, edge, st);
  });

  run("job lost when a ring reset reaches the load", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    beats(kHeldSlot, kHeldRing, k, 0, 3, -1);
    bool quiet = b.lost_cycles.empty();
    b.ring_reset(kHeldRing);
    uint64_t edge = b.clock.cycle();
    beats(kHeldSlot, kHeldRing, k, 3, kBeats, kBeats - 1);
    int st = b.skey_response();
    return quiet && lost_at(kHeldSlot, edge, st);
  });

  run("job lost when a zeroize meets the slot write of a load", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    beats(kHeldSlot, kHeldRing, k, 0, kBeats, kBeats - 1);
    bool quiet = b.lost_cycles.empty();
    // the slot write is due in this cycle, after the ninth beat
    b.zeroize(kHeldSlot);
    uint64_t edge = b.clock.cycle();
    int st = b.skey_response();
    return quiet && lost_at(kHeldSlot, edge, st);
  });

  run("job not lost when a load of its slot completes", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    int st = b.secure_load(kHeldSlot, kHeldRing, k);
    b.idle(3);
    bool quiet = b.lost_cycles.empty();
    JobRsp r = b.job(kOpRead, kHeldRing, kHeldSlot);
    dut->job_active_i = 0;
    return st == kStatusOk && quiet && !r.error && r.data == k && b.valid(kHeldSlot);
  });

  // ===========================================================================
  // First beat in the edge of a zeroization
  // ===========================================================================

  auto first_beat_inputs = [&](int slot, int ring, uint64_t data, bool last) {
    dut->skey_valid_i = 1;
    dut->skey_slot_i = slot;
    dut->skey_ring_i = ring;
    dut->skey_data_i = data;
    dut->skey_last_i = last;
  };

  run("secure port ready ignores zeroize and ring reset", [&] {
    if (!hold_job(kHeldSlot)) return false;
    first_beat_inputs(kHeldSlot, kHeldRing, 0, false);
    dut->eval();
    bool ready_alone = dut->skey_ready_o;
    dut->zero_valid_i = 1;
    dut->zero_slot_i = kHeldSlot;
    dut->eval();
    bool ready_zeroize = dut->skey_ready_o;
    dut->zero_valid_i = 0;
    dut->ring_reset_i = 1u << kHeldRing;
    dut->eval();
    bool ready_reset = dut->skey_ready_o;
    b.clear_inputs();
    dut->eval();
    dut->job_active_i = 0;
    return ready_alone && ready_zeroize && ready_reset && b.lost_cycles.empty() && b.valid(kHeldSlot);
  });

  run("zeroize in the first beat's edge aborts the load", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    first_beat_inputs(kHeldSlot, kHeldRing, k[0], false);
    dut->zero_valid_i = 1;
    dut->zero_slot_i = kHeldSlot;
    dut->eval();
    bool taken = dut->skey_ready_o;
    b.tick();
    dut->skey_valid_i = 0;
    dut->zero_valid_i = 0;
    uint64_t edge = b.clock.cycle();
    bool scrub = b.scrubbing(kHeldSlot);
    beats(kHeldSlot, kHeldRing, k, 1, kBeats, kBeats - 1);
    int st = b.skey_response();
    bool lost = lost_at(kHeldSlot, edge, st);
    // the slot takes a new load once its scrub is done
    Key next = random_key(rng);
    int st_next = b.secure_load(kHeldSlot, kHeldRing, next);
    JobRsp r = b.job(kOpRead, kHeldRing, kHeldSlot);
    dut->job_active_i = 0;
    return taken && scrub && lost && st_next == kStatusOk && !r.error && r.data == next;
  });

  run("ring reset in the first beat's edge aborts the load", [&] {
    // an empty slot that a job of the ring names, as a keygen destination does
    constexpr int kEmptySlot = 25;
    dut->job_active_i = 0;
    b.zeroize(kEmptySlot);
    b.wait_scrub_done();
    dut->job_active_i = 1;
    dut->job_ring_i = kHeldRing;
    dut->job_slot_i = kEmptySlot;
    b.lost_cycles.clear();
    b.skey_rsps.clear();
    Key k = random_key(rng);
    first_beat_inputs(kEmptySlot, kHeldRing, k[0], false);
    dut->ring_reset_i = 1u << kHeldRing;
    dut->eval();
    bool taken = dut->skey_ready_o;
    b.tick();
    dut->skey_valid_i = 0;
    dut->ring_reset_i = 0;
    uint64_t edge = b.clock.cycle();
    bool scrub = b.scrubbing(kEmptySlot);
    beats(kEmptySlot, kHeldRing, k, 1, kBeats, kBeats - 1);
    int st = b.skey_response();
    return taken && scrub && lost_at(kEmptySlot, edge, st);
  });

  run("zeroize in a refused first beat's edge: refused", [&] {
    if (!hold_job(kHeldSlot)) return false;
    Key k = random_key(rng);
    first_beat_inputs(kHeldSlot, kHeldRing + 1, k[0], false);
    dut->zero_valid_i = 1;
    dut->zero_slot_i = kHeldSlot;
    dut->eval();
    bool taken = dut->skey_ready_o;
    b.tick();
    dut->skey_valid_i = 0;
    dut->zero_valid_i = 0;
    uint64_t edge = b.clock.cycle();
    beats(kHeldSlot, kHeldRing + 1, k, 1, kBeats, kBeats - 1);
    int st = b.skey_response();
    bool once = b.lost_cycles.size() == 1 && b.lost_cycles[0] == edge;
    b.wait_scrub_done();
    dut->job_active_i = 0;
    return taken && once && st == kStatusRefused && !b.valid(kHeldSlot);
  });

  // ===========================================================================
  // Priority and states
  // ===========================================================================

  run("job read has priority over a host commit", [&] {
    Key k = random_key(rng);
    b.host_commit(50, 1, k);
    dut->job_active_i = 1;
    dut->job_ring_i = 1;
    dut->job_slot_i = 50;
    dut->req_valid_i = 1;
    dut->req_op_i = kOpRead;
    dut->hkey_valid_i = 1;
    dut->hkey_slot_i = 51;
    dut->hkey_ring_i = 1;
    dut->eval();
    bool job_first = dut->req_ready_o && !dut->hkey_ready_o;
    b.tick();
    dut->req_valid_i = 0;
    dut->eval();
    bool host_next = dut->hkey_ready_o;
    b.tick();
    dut->hkey_valid_i = 0;
    dut->rsp_ready_i = 1;
    b.idle(3);
    dut->rsp_ready_i = 0;
    return job_first && host_next;
  });

  run("first beat and host commit to one slot: commit refused", [&] {
    b.zeroize(53);
    b.wait_scrub_done();
    Key k = random_key(rng);
    dut->skey_valid_i = 1;
    dut->skey_slot_i = 53;
    dut->skey_ring_i = 2;
    dut->skey_data_i = k[0];
    dut->skey_last_i = 0;
    dut->hkey_valid_i = 1;
    dut->hkey_slot_i = 53;
    dut->hkey_ring_i = 2;
    put(dut->hkey_data_i, random_key(rng));
    dut->eval();
    bool both = dut->skey_ready_o && dut->hkey_ready_o;
    b.hkey_last_ok = true;
    int dones = b.hkey_dones;
    b.tick();
    dut->skey_valid_i = 0;
    dut->hkey_valid_i = 0;
    b.tick();
    bool host_refused = b.hkey_dones == dones + 1 && !b.hkey_last_ok;
    for (int i = 1; i < kBeats; i++) b.skey_beat(53, 2, k[i], i == kBeats - 1);
    int st = b.skey_response();
    JobRsp r = b.job(kOpRead, 2, 53);
    return both && host_refused && st == kStatusOk && r.data == k;
  });

  run("first beat and keygen write to one slot: keygen refused", [&] {
    b.zeroize(54);
    b.wait_scrub_done();
    Key k = random_key(rng);
    dut->skey_valid_i = 1;
    dut->skey_slot_i = 54;
    dut->skey_ring_i = 2;
    dut->skey_data_i = k[0];
    dut->skey_last_i = 0;
    dut->job_active_i = 1;
    dut->job_ring_i = 2;
    dut->job_slot_i = 54;
    dut->req_valid_i = 1;
    dut->req_op_i = kOpWrite;
    dut->req_dst_i = 17;
    put(dut->req_a_i, random_key(rng));
    dut->eval();
    bool both = dut->skey_ready_o && dut->req_ready_o;
    b.tick();
    dut->skey_valid_i = 0;
    dut->req_valid_i = 0;
    dut->rsp_ready_i = 1;
    b.tick();
    dut->eval();
    bool keygen_refused = dut->rsp_valid_o && ((dut->rsp_flags_o >> kFlagError) & 1);
    b.tick();
    dut->rsp_ready_i = 0;
    for (int i = 1; i < kBeats; i++) b.skey_beat(54, 2, k[i], i == kBeats - 1);
    int st = b.skey_response();
    JobRsp r = b.job(kOpRead, 2, 54);
    return both && keygen_refused && st == kStatusOk && r.data == k;
  });

  run("host commit and keygen to a scrubbing slot are refused", [&] {
    b.host_commit(52, 1, random_key(rng));
    // keep the RAM busy so the slot stays scrubbing
    dut->zero_valid_i = 1;
    dut->zero_slot_i = 52;
    dut->hkey_valid_i = 1;
    dut->hkey_slot_i = 52;
    dut->hkey_ring_i = 1;
    b.tick();
    dut->zero_valid_i = 0;
    dut->hkey_valid_i = 0;
    b.tick();
    bool host_refused = !dut->hkey_ok_o;
    b.wait_scrub_done();
    return host_refused && !b.valid(52);
  });

  // ===========================================================================
  // Metadata and the EC read rule
  // ===========================================================================

  auto fresh = [&](std::initializer_list<int> slots) {
    dut->job_active_i = 0;
    for (int s : slots) b.zeroize(s);
    b.wait_scrub_done();
  };

  auto bound = [&](int entry) { return ((dut->entry_bound_o >> entry) & 1) != 0; };

  run("each writer's metadata binds the EC key to its entry", [&] {
    fresh({12, 13, 14});
    Key kh = random_key(rng);
    Key ks = random_key(rng);
    Key kg = random_key(rng);
    b.host_meta = meta(kKindEc, 5);
    bool host_ok = b.host_commit(12, 1, kh);
    b.load_meta = meta(kKindEc, 7);
    int st = b.secure_load(13, 1, ks);
    b.job_curve = 9;
    JobRsp w = b.job(kOpWrite, 1, 14, kg);
    b.host_meta = 0;
    b.load_meta = 0;
    bool ok = host_ok && st == kStatusOk && !w.error;
    ok &= bound(5) && bound(7) && bound(9);
    for (int curve : {5, 7, 9, 0}) {
      b.job_curve = curve;
      for (int slot : {12, 13, 14}) {
        JobRsp r = b.job(kOpRead, 1, slot);
        bool match = (slot == 12 && curve == 5) || (slot == 13 && curve == 7) ||
                     (slot == 14 && curve == 9);
        const Key &want = slot == 12 ? kh : slot == 13 ? ks : kg;
        if (match) {
          ok &= !r.error && r.data == want;
        } else {
          ok &= r.error && is_zero(r.data);
        }
      }
    }
    b.job_curve = 0;
    return ok;
  });

  run("EC reads refuse every other kind", [&] {
    fresh({15});
    bool ok = true;
    for (int kind : {1, 2, kKindFfdh, kKindCont}) {
      b.host_meta = meta(kind, 0, 4);
      ok &= b.host_commit(15, 2, random_key(rng));
      JobRsp r = b.job(kOpRead, 2, 15);
      ok &= r.error && is_zero(r.data);
    }
    b.host_meta = meta(kKindEc, 0);
    Key k = random_key(rng);
    ok &= b.host_commit(15, 2, k);
    JobRsp r = b.job(kOpRead, 2, 15);
    b.host_meta = 0;
    return ok && !r.error && r.data == k;
  });

  run("kinds 5 to 7 are refused and change nothing", [&] {
    fresh({16, 17});
    Key k16 = random_key(rng);
    Key k17 = random_key(rng);
    b.host_meta = meta(kKindEc, 3);
    b.load_meta = meta(kKindEc, 4);
    bool setup = b.host_commit(16, 2, k16) && b.secure_load(17, 2, k17) == kStatusOk;
    bool ok = setup;
    for (int kind = 5; kind < 8; kind++) {
      b.host_meta = meta(kind, 3);
      ok &= !b.host_commit(16, 2, random_key(rng));
      ok &= !b.host_commit(18, 2, random_key(rng));
      b.load_meta = meta(kind, 4);
      ok &= b.secure_load(17, 2, random_key(rng)) == kStatusRefused;
      ok &= b.secure_load(18, 2, random_key(rng)) == kStatusRefused;
    }
    b.host_meta = 0;
    b.load_meta = 0;
    ok &= !b.valid(18) && !b.scrubbing(18) && bound(3) && bound(4);
    b.job_curve = 3;
    JobRsp r16 = b.job(kOpRead, 2, 16);
    b.job_curve = 4;
    JobRsp r17 = b.job(kOpRead, 2, 17);
    b.job_curve = 0;
    return ok && !r16.error && r16.data == k16 && !r17.error && r17.data == k17;
  });

  run("EC refusal answers in the cycle of a foreign-slot refusal", [&] {
    fresh({19});
    b.host_meta = meta(kKindEc, 6);
    b.host_commit(19, 4, random_key(rng));
    b.host_meta = 0;
    bool ok = true;
    // a foreign ring, a wrong binding and the right binding, in that order
    const int rings[] = {5, 4, 4};
    const int curves[] = {6, 2, 6};
    for (int i = 0; i < 3; i++) {
      dut->job_active_i = 1;
      dut->job_ring_i = rings[i];
      dut->job_slot_i = 19;
      dut->job_curve_i = curves[i];
      dut->req_valid_i = 1;
      dut->req_op_i = kOpRead;
      dut->eval();
      ok &= dut->req_ready_o;
      b.tick();
      dut->req_valid_i = 0;
      int latency = 1;
      for (; latency < 10; latency++) {
        dut->eval();
        if (dut->rsp_valid_o) break;
        b.tick();
      }
      bool error = (dut->rsp_flags_o >> kFlagError) & 1;
      ok &= latency == 2 && error == (i < 2);
      dut->rsp_ready_i = 1;
      b.tick();
      dut->rsp_ready_i = 0;
    }
    dut->job_curve_i = 0;
    return ok;
  });

  run("bound vector follows writes, loads, zeroization and resets", [&] {
    // entries 10 to 15 are free of the earlier cases' keys
    constexpr uint32_t kHigh = 0xfc00u;
    fresh({20, 21, 22, 23});
    bool ok = (dut->entry_bound_o & kHigh) == 0;
    b.host_meta = meta(kKindEc, 10);
    ok &= b.host_commit(20, 3, random_key(rng)) && bound(10);
    // binding above the curve entries binds nothing
    b.host_meta = meta(kKindEc, 40);
    ok &= b.host_commit(21, 3, random_key(rng));
    ok &= (dut->entry_bound_o & kHigh) == (1u << 10);
    // a loading slot does not bind, and its load's metadata binds at the end
    b.load_meta = meta(kKindEc, 11);
    Key k = random_key(rng);
    for (int i = 0; i < kBeats - 1; i++) b.skey_beat(21, 3, k[i], false);
    ok &= !bound(11);
    b.skey_beat(21, 3, k[kBeats - 1], true);
    ok &= b.skey_response() == kStatusOk && bound(11);
    // an overwrite by another kind unbinds
    b.host_meta = meta(kKindFfdh, 10, 4);
    ok &= b.host_commit(20, 3, random_key(rng)) && !bound(10);
    // zeroization and ring resets unbind
    b.host_meta = meta(kKindEc, 12);
    ok &= b.host_commit(22, 6, random_key(rng)) && bound(12);
    b.host_meta = meta(kKindEc, 13);
    ok &= b.host_commit(23, 3, random_key(rng)) && bound(13);
    b.zeroize(22);
    ok &= !bound(12);
    b.ring_reset(3);
    ok &= (dut->entry_bound_o & kHigh) == 0;
    // an aborted load over a bound slot unbinds it at the first beat
    b.wait_scrub_done();
    b.host_meta = meta(kKindEc, 14);
    ok &= b.host_commit(22, 6, random_key(rng)) && bound(14);
    b.load_meta = meta(kKindEc, 14);
    b.skey_beat(22, 6, 1, false);
    ok &= !bound(14);
    b.skey_beat(22, 6, 2, true);
    ok &= b.skey_response() == kStatusAborted && !bound(14);
    b.host_meta = 0;
    b.load_meta = 0;
    b.wait_scrub_done();
    return ok;
  });

  run("keygen write binds the job's entry, overwrite rebinds", [&] {
    fresh({26});
    b.job_curve = 2;
    JobRsp w1 = b.job(kOpWrite, 7, 26, random_key(rng));
    bool first = !w1.error && bound(2);
    b.job_curve = 15;
    Key k = random_key(rng);
    JobRsp w2 = b.job(kOpWrite, 7, 26, k);
    bool second = !w2.error && !bound(2) && bound(15);
    JobRsp r = b.job(kOpRead, 7, 26);
    b.job_curve = 2;
    JobRsp r_old = b.job(kOpRead, 7, 26);
    b.job_curve = 0;
    dut->job_active_i = 0;
    return first && second && !r.error && r.data == k && r_old.error;
  });

  // ===========================================================================
  // Spans
  // ===========================================================================

  // Writes a span through the key window: the head with its kind, binding
  // and L, every other slot as CONT bound to the head.
  auto write_span = [&](int head, int ring, int kind, int binding, int len) {
    std::vector<Key> keys;
    bool ok = true;
    for (int i = 0; i < len; i++) {
      keys.push_back(random_key(rng));
      b.host_meta = i == 0 ? meta(kind, binding, len) : meta(kKindCont, head);
      ok &= b.host_commit(head + i, ring, keys.back());
    }
    b.host_meta = 0;
    if (!ok) b.fail("span setup refused");
    return keys;
  };

  auto clear_slots = [&](int from, int to) {
    dut->job_active_i = 0;
    for (int s = from; s < to; s++) b.zeroize(s);
    b.wait_scrub_done();
  };

  auto valid_bits = [&]() { return uint64_t(dut->slot_valid_o); };

  run("KS_SPAN answers L and streams the span", [&] {
    clear_slots(28, 40);
    auto keys = write_span(30, 3, kKindFfdh, 2, 4);
    b.backpressure = true;
    SpanRsp r = b.span(kOpSpan, 3, 30, kKindFfdh, 4, 2, true);
    b.backpressure = false;
    auto want = span_words(keys);
    return r.got && !r.error && r.len == 4 && r.words == want && r.last_on_final;
  });

  run("KS_SPAN with L 0 takes the head's span field", [&] {
    clear_slots(28, 40);
    auto keys = write_span(33, 3, kKindRsaPriv, 0, 5);
    SpanRsp r = b.span(kOpSpan, 3, 33, kKindRsaPriv, 0, 0, false);
    return !r.error && r.len == 5 && r.words == span_words(keys) && r.last_on_final;
  });

  run("KS_SPAN streams one word a cycle without backpressure", [&] {
    clear_slots(28, 40);
    write_span(28, 3, kKindRsaCrt, 0, 8);
    int first = -1, last = -1, count = 0;
    dut->job_active_i = 1;
    dut->job_ring_i = 3;
    dut->job_slot_i = 28;
    dut->req_op_i = kOpSpan;
    dut->req_imm_i = kKindRsaCrt;
    dut->req_b_i = 8;
    lzp_tb::send(b, dut->req_valid_i, dut->req_ready_o, 20);
    dut->span_rd_ready_i = 1;
    dut->rsp_ready_i = 1;
    for (int n = 0; n < 100 && last < 0; n++) {
      b.eval();
      if (dut->span_rd_valid_o) {
        if (first < 0) first = n;
        count++;
        if (dut->span_rd_last_o) last = n;
      }
      b.tick();
    }
    b.clear_inputs();
    std::printf("  18 words from cycle %d to %d\n", first, last);
    return count == 18 && last - first <= 20;
  });

  run("KS_SPAN refuses spans that break the rules", [&] {
    clear_slots(20, 64);
    bool ok = true;
    auto refused = [&](int slot, int kind, int len, int binding, bool check, const char *what,
                       int ring = 3) {
      uint64_t before = valid_bits();
      SpanRsp r = b.span(kOpSpan, ring, slot, kind, len, binding, check);
      bool good = r.got && r.error && r.zero_flag && r.words.empty() && valid_bits() == before;
      if (!good) std::printf("  not refused: %s\n", what);
      ok &= good;
    };
    write_span(40, 3, kKindFfdh, 2, 4);
    refused(41, kKindFfdh, 4, 2, true, "start one slot late");
    refused(39, kKindFfdh, 4, 2, true, "start one slot early");
    refused(40, kKindRsaCrt, 4, 2, true, "wrong kind");
    refused(40, kKindFfdh, 4, 1, true, "wrong binding");
    refused(40, kKindFfdh, 3, 2, true, "wrong L");
    refused(40, kKindFfdh, 5, 2, true, "L past the span");
    ok &= !b.span(kOpSpan, 3, 40, kKindFfdh, 4, 1, false).error;
    refused(40, kKindFfdh, 4, 2, true, "another ring's job", 4);
    // another ring's continuation
    b.zeroize(42);
    b.wait_scrub_done();
    b.host_meta = meta(kKindCont, 40);
    b.host_commit(42, 5, random_key(rng));
    b.host_meta = 0;
    refused(40, kKindFfdh, 4, 2, true, "continuation of another ring");
    // half loaded: a continuation missing
    b.zeroize(42);
    b.wait_scrub_done();
    refused(40, kKindFfdh, 4, 2, true, "continuation empty");
    // continuation of another head, or of another kind
    b.host_meta = meta(kKindCont, 41);
    b.host_commit(42, 3, random_key(rng));
    refused(40, kKindFfdh, 4, 2, true, "continuation bound to another head");
    b.host_meta = meta(kKindEc, 40);
    b.host_commit(42, 3, random_key(rng));
    refused(40, kKindFfdh, 4, 2, true, "continuation of kind EC");
    b.host_meta = meta(kKindCont, 40);
    b.host_commit(42, 3, random_key(rng));
    b.host_meta = 0;
    ok &= !b.span(kOpSpan, 3, 40, kKindFfdh, 4, 2, true).error;
    // past slot 63
    write_span(61, 3, kKindFfdh, 2, 3);
    ok &= !b.span(kOpSpan, 3, 61, kKindFfdh, 3, 2, true).error;
    b.host_meta = meta(kKindFfdh, 2, 4);
    b.host_commit(61, 3, random_key(rng));
    b.host_meta = 0;
    refused(61, kKindFfdh, 4, 2, true, "span past slot 63");
    refused(61, kKindFfdh, 0, 2, true, "head span past slot 63");
    // head span field zero
    b.host_meta = meta(kKindRsaPriv, 0, 0);
    b.host_commit(61, 3, random_key(rng));
    b.host_meta = 0;
    refused(61, kKindRsaPriv, 0, 0, false, "head span field 0");
    // a continuation loading
    Key k = random_key(rng);
    for (int i = 0; i < 3; i++) b.skey_beat(43, 3, k[i], false);
    refused(40, kKindFfdh, 4, 2, true, "continuation loading");
    for (int i = 3; i < kBeats; i++) b.skey_beat(43, 3, k[i], i == kBeats - 1);
    ok &= b.skey_response() == kStatusOk;
    // a continuation scrubbing behind a long scrub of lower slots
    b.host_meta = meta(kKindCont, 40);
    b.host_commit(43, 3, random_key(rng));
    b.host_meta = 0;
    ok &= !b.span(kOpSpan, 3, 40, kKindFfdh, 4, 2, true).error;
    dut->job_active_i = 0;
    for (int s = 0; s < 20; s++) b.zeroize(s);
    b.zeroize(43);
    ok &= b.scrubbing(43);
    refused(40, kKindFfdh, 4, 2, true, "continuation scrubbing");
    ok &= b.scrubbing(43) || !b.valid(43);
    b.wait_scrub_done();
    return ok;
  });

  run("KS_SPAN of a continuation zeroized before its read reads zero", [&] {
    clear_slots(20, 40);
    auto keys = write_span(20, 3, kKindRsaCrt, 0, 6);
    b.lost_cycles.clear();
    dut->job_span_len_i = 0;
    SpanRsp r = b.span(kOpSpan, 3, 20, kKindRsaCrt, 6, 0, false, {}, [&](int n) {
      // hold the stream so slot 4 of the span is read late
      if (n < 12) dut->span_rd_ready_i = 0;
      if (n == 5) {
        dut->zero_valid_i = 1;
        dut->zero_slot_i = 24;
      } else {
        dut->zero_valid_i = 0;
      }
    });
    dut->job_active_i = 0;
    keys[4] = Key{};
    b.wait_scrub_done();
    return !r.error && r.words == span_words(keys) && r.last_on_final && b.lost_cycles.size() == 1;
  });

  run("long flush drops a span stream", [&] {
    clear_slots(20, 40);
    auto keys = write_span(20, 3, kKindRsaCrt, 0, 3);
    int taken = 0;
    SpanRsp r = b.span(kOpSpan, 3, 20, kKindRsaCrt, 3, 0, false, {}, [&](int n) {
      dut->span_flush_i = (n == 6);
      if (n >= 6) dut->span_rd_ready_i = 0;
      taken = n;
    }, 12);
    dut->span_flush_i = 0;
    b.idle(2);
    b.eval();
    bool quiet = !dut->span_rd_valid_o && dut->req_ready_o;
    SpanRsp again = b.span(kOpSpan, 3, 20, kKindRsaCrt, 3, 0, false);
    dut->job_active_i = 0;
    return !r.error && r.lasts == 0 && r.words.size() < 7 && quiet && taken >= 6 && !again.error &&
           again.words == span_words(keys) && again.last_on_final;
  });

  run("KS_SPANW packs the stream into a span that KS_SPAN reads back", [&] {
    clear_slots(20, 64);
    std::vector<Key> keys(3);
    for (auto &k : keys) k = random_key(rng);
    auto words = span_words(keys);
    // the stream's last word carries a lane above 576L, which is dropped
    words.back()[3] = 0x123456789abcdef0ull;
    b.backpressure = true;
    SpanRsp w = b.span(kOpSpanWrite, 6, 44, kKindFfdh, 3, 4, false, words);
    b.backpressure = false;
    bool written = !w.error && w.taken == words.size() && b.valid(44) && b.valid(45) && b.valid(46) &&
                   !b.valid(47) && b.owner(44) == 6 && b.owner(46) == 6;
    SpanRsp r = b.span(kOpSpan, 6, 44, kKindFfdh, 3, 4, true);
    b.job_curve = 4;
    JobRsp ec = b.job(kOpRead, 6, 44);
    b.job_curve = 0;
    dut->job_active_i = 0;
    return written && !r.error && r.words == span_words(keys) && ec.error;
  });

  run("KS_SPANW pads a short stream with zero and drops a long one's tail", [&] {
    clear_slots(20, 64);
    std::vector<Key> keys(3);
    for (auto &k : keys) k = random_key(rng);
    auto words = span_words(keys);
    // four words fill slot 0 and seven lanes of slot 1
    std::vector<Word> short_words(words.begin(), words.begin() + 4);
    SpanRsp w1 = b.span(kOpSpanWrite, 6, 20, kKindFfdh, 3, 0, false, short_words);
    std::vector<Key> padded(3, Key{});
    padded[0] = keys[0];
    for (int i = 0; i < 7; i++) padded[1][i] = keys[1][i];
    SpanRsp r1 = b.span(kOpSpan, 6, 20, kKindFfdh, 3, 0, false);
    // two words more than the span holds
    auto long_words = words;
    long_words.push_back(Word{1, 2, 3, 4});
    long_words.push_back(Word{5, 6, 7, 8});
    SpanRsp w2 = b.span(kOpSpanWrite, 6, 20, kKindFfdh, 3, 0, false, long_words);
    SpanRsp r2 = b.span(kOpSpan, 6, 20, kKindFfdh, 3, 0, false);
    b.eval();
    bool free_after = dut->req_ready_o && !dut->span_wr_ready_o;
    dut->job_active_i = 0;
    return !w1.error && w1.taken == 4 && r1.words == span_words(padded) && !w2.error &&
           w2.taken == long_words.size() && r2.words == span_words(keys) && free_after;
  });

  run("KS_SPANW answers after its last slot is written", [&] {
    clear_slots(20, 64);
    std::vector<Key> keys(2);
    for (auto &k : keys) k = random_key(rng);
    auto words = span_words(keys);
    int answered = -1;
    bool valid_before_answer = true;
    SpanRsp w = b.span(kOpSpanWrite, 6, 50, kKindFfdh, 2, 0, false, words, [&](int) {
      b.eval();
      if (dut->rsp_valid_o && answered < 0) {
        answered = 1;
        valid_before_answer = b.valid(50) && b.valid(51);
      }
    });
    dut->job_active_i = 0;
    return !w.error && answered == 1 && valid_before_answer;
  });

  run("KS_SPANW refuses an unwritable span and drains its stream", [&] {
    clear_slots(20, 64);
    bool ok = true;
    std::vector<Key> keys(4);
    for (auto &k : keys) k = random_key(rng);
    auto words = span_words(keys);
    auto refused = [&](int slot, int len, const char *what) {
      uint64_t before = valid_bits();
      SpanRsp w = b.span(kOpSpanWrite, 6, slot, kKindFfdh, len, 1, false,
                         std::vector<Word>(words.begin(), words.begin() + (9 * len + 3) / 4));
      bool good = w.got && w.error && w.taken == size_t((9 * len + 3) / 4) && valid_bits() == before;
      if (!good) std::printf("  not refused: %s\n", what);
      ok &= good;
    };
    b.host_meta = meta(kKindEc, 0);
    b.host_commit(46, 7, random_key(rng));
    b.host_meta = 0;
    refused(43, 4, "slot of another ring");
    refused(62, 4, "span past slot 63");
    refused(20, 0, "L of 0");
    ok &= !b.span(kOpSpanWrite, 6, 42, kKindFfdh, 4, 1, false, words).error;
    // own slots may be overwritten, a loading or scrubbing one may not
    ok &= !b.span(kOpSpanWrite, 6, 42, kKindFfdh, 4, 1, false, words).error;
    Key k = random_key(rng);
    for (int i = 0; i < 3; i++) b.skey_beat(56, 6, k[i], false);
    refused(54, 4, "slot loading");
    for (int i = 3; i < kBeats; i++) b.skey_beat(56, 6, k[i], i == kBeats - 1);
    ok &= b.skey_response() == kStatusOk;
    dut->job_active_i = 0;
    for (int s = 0; s < 20; s++) b.zeroize(s);
    b.zeroize(57);
    refused(54, 4, "slot scrubbing");
    b.wait_scrub_done();
    return ok;
  });

  run("KS_SPANW skips a slot zeroized during the write", [&] {
    clear_slots(20, 64);
    std::vector<Key> keys(4);
    for (auto &k : keys) k = random_key(rng);
    auto words = span_words(keys);
    b.lost_cycles.clear();
    dut->job_span_len_i = 4;
    SpanRsp w = b.span(kOpSpanWrite, 6, 30, kKindFfdh, 4, 1, false, words, [&](int n) {
      // hold the stream after the first slot, zeroize slot 2 of the span
      if (n >= 4 && n < 12) dut->span_wr_valid_i = 0;
      dut->zero_valid_i = (n == 8);
      dut->zero_slot_i = 32;
    });
    dut->zero_valid_i = 0;
    b.wait_scrub_done();
    bool kept = b.valid(30) && b.valid(31) && !b.valid(32) && b.valid(33);
    SpanRsp r = b.span(kOpSpan, 6, 30, kKindFfdh, 4, 1, true);
    dut->job_active_i = 0;
    dut->job_span_len_i = 0;
    return !w.error && kept && b.lost_cycles.size() == 1 && r.error;
  });

  run("secure load of a slot being span-written waits for the write", [&] {
    clear_slots(20, 64);
    std::vector<Key> keys(2);
    for (auto &k : keys) k = random_key(rng);
    auto words = span_words(keys);
    bool waited = false;
    int first_taken = -1;
    Key k = random_key(rng);
    // The first beat is offered from the third cycle and held until it is
    // taken, which must be after the write.
    SpanRsp w = b.span(kOpSpanWrite, 6, 36, kKindFfdh, 2, 1, false, words, [&](int n) {
      if (n < 8) dut->span_wr_valid_i = 0;
      dut->skey_valid_i = n >= 2 && first_taken < 0;
      dut->skey_slot_i = 37;
      dut->skey_ring_i = 6;
      dut->skey_meta_i = meta(kKindEc, 1);
      dut->skey_data_i = k[0];
      dut->skey_last_i = 0;
      b.eval();
      if (n > 2 && n < 8 && !dut->skey_ready_o) waited = true;
      if (n > 2 && n < 8 && dut->skey_ready_o) waited = false;
      if (dut->skey_valid_i && dut->skey_ready_o) first_taken = n;
    });
    dut->skey_valid_i = 0;
    if (first_taken < 0) b.skey_beat(37, 6, k[0], false);
    dut->skey_meta_i = 0;
    for (int i = 1; i < kBeats; i++) b.skey_beat(37, 6, k[i], i == kBeats - 1);
    int st = b.skey_response();
    b.job_curve = 1;
    JobRsp r = b.job(kOpRead, 6, 37);
    b.job_curve = 0;
    dut->job_active_i = 0;
    if (w.error || !waited || st != kStatusOk || r.error)
      std::printf("  write error %d, waited %d, load status %d, read error %d\n", w.error, waited, st,
                  r.error);
    return !w.error && waited && st == kStatusOk && !r.error && r.data == k;
  });

  run("secure load of a slot being span-read waits for the reads", [&] {
    clear_slots(20, 64);
    auto keys = write_span(24, 6, kKindRsaCrt, 0, 3);
    int first_taken = -1;
    bool waited = false;
    Key k = random_key(rng);
    SpanRsp r = b.span(kOpSpan, 6, 24, kKindRsaCrt, 3, 0, false, {}, [&](int n) {
      if (n < 10) dut->span_rd_ready_i = 0;
      dut->skey_valid_i = n >= 2 && first_taken < 0;
      dut->skey_slot_i = 26;
      dut->skey_ring_i = 6;
      dut->skey_meta_i = meta(kKindCont, 24);
      dut->skey_data_i = k[0];
      dut->skey_last_i = 0;
      b.eval();
      if (n > 2 && n < 10) waited |= !dut->skey_ready_o;
      if (n > 2 && n < 10 && dut->skey_ready_o) waited = false;
      if (dut->skey_valid_i && dut->skey_ready_o) first_taken = n;
    });
    dut->skey_valid_i = 0;
    if (first_taken < 0) b.skey_beat(26, 6, k[0], false);
    dut->skey_meta_i = 0;
    for (int i = 1; i < kBeats; i++) b.skey_beat(26, 6, k[i], i == kBeats - 1);
    int st = b.skey_response();
    keys[2] = k;
    SpanRsp again = b.span(kOpSpan, 6, 24, kKindRsaCrt, 3, 0, false);
    dut->job_active_i = 0;
    return !r.error && r.words.size() == 7 && waited && first_taken > 10 && st == kStatusOk &&
           !again.error && again.words == span_words(keys);
  });

  run("the job's span window covers slot loss and fault zeroization", [&] {
    clear_slots(20, 64);
    for (int s = 50; s < 54; s++) b.host_commit(s, s == 52 ? 9 : 4, random_key(rng));
    dut->job_active_i = 1;
    dut->job_ring_i = 4;
    dut->job_slot_i = 50;
    dut->job_span_len_i = 3;
    b.idle(2);
    b.lost_cycles.clear();
    b.zeroize(53);
    b.idle(2);
    bool outside = b.lost_cycles.empty();
    b.zeroize(51);
    b.idle(2);
    bool inside = b.lost_cycles.size() == 1;
    b.wait_scrub_done();
    b.host_commit(51, 4, random_key(rng));
    b.lost_cycles.clear();
    dut->fault_zero_i = 1;
    b.tick();
    dut->fault_zero_i = 0;
    b.idle(2);
    bool fault = !b.valid(50) && !b.valid(51) && b.valid(52) && b.owner(52) == 9 &&
                 b.lost_cycles.size() == 1;
    dut->job_span_len_i = 0;
    dut->job_active_i = 0;
    b.wait_scrub_done();
    return outside && inside && fault;
  });

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  run("random traffic keeps keys isolated", [&] {
    b.backpressure = true;
    b.wait_scrub_done();
    std::vector<Key> shadow(kSlots);
    std::vector<int> shadow_owner(kSlots, -1);
    for (int s = 0; s < kSlots; s++) {
      if (b.valid(s)) b.zeroize(s);
    }
    b.wait_scrub_done();
    int reads_ok = 0;
    bool ok = true;
    for (int i = 0; i < 3000 && ok; i++) {
      int slot = rng() % 8;
      int ring = rng() % 3;
      int kind = rng() % 10;
      Key k = random_key(rng);
      if (kind < 2) {
        if (b.host_commit(slot, ring, k)) {
          ok &= shadow_owner[slot] < 0 || shadow_owner[slot] == ring;
          shadow[slot] = k;
          shadow_owner[slot] = ring;
        } else {
          ok &= !(shadow_owner[slot] == ring || (shadow_owner[slot] < 0 && !b.scrubbing(slot)));
        }
      } else if (kind < 4) {
        int st = b.secure_load(slot, ring, k);
        if (st == kStatusOk) {
          ok &= shadow_owner[slot] < 0 || shadow_owner[slot] == ring;
          shadow[slot] = k;
          shadow_owner[slot] = ring;
        } else {
          ok &= st == kStatusRefused && shadow_owner[slot] >= 0 && shadow_owner[slot] != ring;
        }
      } else if (kind < 5) {
        JobRsp w = b.job(kOpWrite, ring, slot, k);
        if (!w.error) {
          ok &= shadow_owner[slot] < 0 || shadow_owner[slot] == ring;
          shadow[slot] = k;
          shadow_owner[slot] = ring;
        }
      } else if (kind < 6) {
        b.zeroize(slot);
        shadow_owner[slot] = -1;
      } else {
        JobRsp r = b.job(kOpRead, ring, slot);
        if (!r.error) {
          ok &= shadow_owner[slot] == ring && r.data == shadow[slot];
          reads_ok++;
        } else {
          ok &= is_zero(r.data) && shadow_owner[slot] != ring;
        }
      }
      for (int s = 0; s < 8; s++) ok &= b.valid(s) == (shadow_owner[s] >= 0);
    }
    b.backpressure = false;
    return ok && reads_ok > 100;
  });

  run("KS_READ and KS_WRITE respond 2 cycles after accept", [&] {
    Key k = random_key(rng);
    b.zeroize(60);
    b.wait_scrub_done();
    bool ok = true;
    for (int op : {kOpWrite, kOpRead, kOpRead}) {
      dut->job_active_i = 1;
      dut->job_ring_i = 4;
      dut->job_slot_i = 60;
      dut->req_valid_i = 1;
      dut->req_op_i = op;
      put(dut->req_a_i, k);
      dut->eval();
      ok &= dut->req_ready_o;
      b.tick();
      dut->req_valid_i = 0;
      int latency = 1;
      for (; latency < 10; latency++) {
        dut->eval();
        if (dut->rsp_valid_o) break;
        b.tick();
      }
      std::printf("  op %d: rsp_valid %d cycles after accept\n", op, latency);
      ok &= latency == 2;
      dut->rsp_ready_i = 1;
      b.tick();
      dut->rsp_ready_i = 0;
    }
    return ok;
  });

  run("no assertion failed", [&] { return !Verilated::gotError(); });

  dut->final();
  delete dut;
  return tally.finish("keystore");
}
