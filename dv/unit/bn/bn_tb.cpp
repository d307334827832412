// =============================================================================
// bn_tb.cpp : long-integer unit against GMP
// =============================================================================

#include <gmpxx.h>
#include <openssl/bn.h>
#include <openssl/core_names.h>
#include <openssl/evp.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbn_tb_top.h"
#include "lzp_harness.h"
#include "verilated.h"

using lzp_tb::Clock;
using lzp_tb::Tally;

namespace {

// =============================================================================
// Constants
// =============================================================================

enum Op {
  LCOPY = 0, LSET, LZERO, LRANGE, LCMP, LADD, LSUB, LCSUB, LDBL,
  LCUR, LWSEL, LBIT, LMODLD, LMUL, LSQR, LMULW, LPMUL, LKEY, LKOUT,
  LGRP = 21, LREL
};

enum LmOp { LM_MUL = 0, LM_PLAIN, LM_CONTEXT, LM_MODULUS };

constexpr int kFlagZero   = 1 << 0;
constexpr int kFlagBorrow = 1 << 1;
constexpr int kFlagEqual  = 1 << 2;
constexpr int kFlagError  = 1 << 3;
constexpr int kFlagOdd    = 1 << 0;
constexpr int kFlagTop    = 1 << 1;
constexpr int kFlagFits   = 1 << 2;
constexpr int kRegion     = 8;
constexpr int kLimit      = 20000;

// =============================================================================
// Words
// =============================================================================

mpz_class word_of(const mpz_class& value, int j) {
  mpz_class w = value >> (256 * j);
  mpz_class mask = (mpz_class(1) << 256) - 1;
  return w & mask;
}

template <std::size_t N>
void put(VlWide<N>& port, const mpz_class& value) {
  for (std::size_t i = 0; i < N; i++) {
    mpz_class part = (value >> (32 * i)) & mpz_class(0xffffffffu);
    port[i] = uint32_t(part.get_ui());
  }
}

template <std::size_t N>
mpz_class get(const VlWide<N>& port) {
  mpz_class r = 0;
  for (int i = int(N) - 1; i >= 0; i--) r = (r << 32) | mpz_class(uint32_t(port[i]));
  return r;
}

mpz_class random_bits(std::mt19937_64& rng, int bits) {
  mpz_class r = 0;
  for (int i = 0; i < bits; i += 64) r = (r << 64) | mpz_class(std::to_string(rng()));
  return r & ((mpz_class(1) << bits) - 1);
}

mpz_class u64(uint64_t value) { return mpz_class(std::to_string(value)); }

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* pattern, ...) {
  char text[256];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

// =============================================================================
// Model of the multiplier's long mode
// =============================================================================

// Row choice of the model. The multiplier itself takes a starting product
// first and then the oldest. The others stress the feed: rows that fetch go
// first, or any row at random.
enum class Policy { kReal, kFetchFirst, kRandom };

struct Fetch {
  uint64_t due;
  int      lane;
  bool     a;
  int      index;
};

struct Row {
  bool reduce;
  int  chunk;
  bool fetch_a;
};

struct Lane {
  bool      busy = false;
  int       id = 0;
  int       ctx = 0;
  bool      plain = false;
  bool      secret = false;
  int       words = 4;
  int       chunks = 1;
  int       window = 0;
  int       step = 0;
  bool      rows_done = false;
  bool      queued = false;
  uint64_t  order = 0;
  uint64_t  start_at = 0;
  uint64_t  quotient_at = 0;
  uint64_t  final_at = 0;
  mpz_class a[64];
  mpz_class b[16];
  bool      b_seen[16] = {};
  std::vector<mpz_class> out;
};

class MulModel {
 public:
  int       words[2] = {4, 4};
  uint64_t  n0inv[2] = {0, 0};
  mpz_class chunks[2][16];
  int       modulus_chunks[2] = {0, 0};
  int       errors = 0;
  int       b_mismatches = 0;
  int       contexts_taken = 0;
  int       products_taken = 0;
  int       products_done = 0;
  int       max_busy = 0;
  Policy    policy = Policy::kReal;
  uint64_t  seed = 1;

  // the long mode's ready for the offered command
  bool ready_for(int op, int ctx) const {
    const Lane& low = lanes_[2 * ctx];
    const Lane& high = lanes_[2 * ctx + 1];
    switch (op) {
      case LM_MUL: return !(low.busy && low.plain) && !(low.busy && high.busy);
      default: return !low.busy && !high.busy;
    }
  }

  void accept(int op, int ctx, int id, int w, int chunk, bool secret, const mpz_class& data,
              uint64_t now) {
    if (op == LM_CONTEXT) {
      words[ctx] = w;
      n0inv[ctx] = uint64_t(mpz_class(data & mpz_class("18446744073709551615")).get_ui());
      modulus_chunks[ctx] = 0;
      for (auto& c : chunks[ctx]) c = 0;
      contexts_taken++;
      return;
    }
    if (op == LM_MODULUS) {
      chunks[ctx][chunk] = data;
      modulus_chunks[ctx]++;
      return;
    }
    Lane& low = lanes_[2 * ctx];
    Lane& lane = (op == LM_MUL && low.busy) ? lanes_[2 * ctx + 1] : low;
    lane = Lane();
    lane.busy = true;
    lane.id = id;
    lane.ctx = ctx;
    lane.plain = op == LM_PLAIN;
    lane.secret = secret;
    lane.words = words[ctx];
    lane.chunks = (words[ctx] + 3) / 4;
    lane.step = 0;
    lane.order = order_++;
    lane.start_at = now + 2;
    products_taken++;
  }

  // fetches and result of the cycle to come
  void drive(Vbn_tb_top* top, uint64_t now) {
    top->lm_fetch_a_i = 0;
    top->lm_fetch_b_i = 0;
    top->lm_rsp_valid_i = 0;
    int busy = 0;
    for (const Lane& l : lanes_) busy += l.busy;
    max_busy = std::max(max_busy, busy);

    const int pick = choose(now);
    if (pick >= 0) {
      Lane& l = lanes_[pick];
      const Row r = row_of(l);
      if (!r.reduce) {
        top->lm_fetch_b_i = 1;
        top->lm_fetch_id_i = l.id;
        top->lm_fetch_b_chunk_i = r.chunk;
        fetches_.push_back({now + 2, pick, false, r.chunk});
        if (r.fetch_a) {
          top->lm_fetch_a_i = 1;
          top->lm_fetch_a_word_i = l.window;
          fetches_.push_back({now + 2, pick, true, l.window});
          if (!l.plain) l.quotient_at = now + 5;
        }
      }
      advance(l);
    }

    // one final pass at a time, its chunks without gaps
    if (final_lane_ < 0) {
      for (int k = 0; k < 4; k++) {
        Lane& l = lanes_[k];
        if (l.busy && l.queued && now >= l.final_at
            && (final_lane_ < 0 || l.order < lanes_[final_lane_].order)) {
          final_lane_ = k;
        }
      }
      final_chunk_ = 0;
    }
    if (final_lane_ >= 0) {
      Lane& l = lanes_[final_lane_];
      top->lm_rsp_valid_i = 1;
      top->lm_rsp_id_i = l.id;
      top->lm_rsp_chunk_i = final_chunk_;
      top->lm_rsp_last_i = final_chunk_ == int(l.out.size()) - 1;
      top->lm_rsp_secret_i = l.secret;
      put(top->lm_rsp_data_i, l.out[final_chunk_]);
      if (++final_chunk_ == int(l.out.size())) {
        l.busy = false;
        final_lane_ = -1;
        products_done++;
      }
    }
  }

  // feed data of the cycle, before its edge
  void sample(Vbn_tb_top* top, uint64_t now) {
    while (!fetches_.empty() && fetches_.front().due == now) {
      const Fetch f = fetches_.front();
      fetches_.pop_front();
      Lane& l = lanes_[f.lane];
      if (f.a) {
        l.a[f.index] = u64(top->lm_feed_a_o);
        l.secret = l.secret || top->lm_feed_a_secret_o;
      } else {
        const mpz_class b = get(top->lm_feed_b_o);
        if (l.b_seen[f.index] && l.b[f.index] != b) b_mismatches++;
        l.b[f.index] = b;
        l.b_seen[f.index] = true;
        l.secret = l.secret || top->lm_feed_b_secret_o;
      }
    }
    for (int k = 0; k < 4; k++) {
      Lane& l = lanes_[k];
      if (l.busy && l.rows_done && !l.queued && !pending(k)) {
        finish(l);
        l.queued = true;
        l.final_at = now + 10 + (l.plain ? 0 : l.chunks);
      }
    }
  }

  bool idle() const {
    for (const Lane& l : lanes_) {
      if (l.busy) return false;
    }
    return true;
  }

 private:
  Row row_of(const Lane& l) const {
    if (l.plain) return {false, l.step, l.step == 0 && l.window < l.words};
    if (l.window == 0) return {false, l.step, l.step == 0};
    if (l.window == l.words) return {true, l.step, false};
    const bool reduce = (l.step % 2) == 0;
    return {reduce, l.step / 2, !reduce && l.step == 1};
  }

  bool eligible(const Lane& l, uint64_t now) const {
    if (!l.busy || l.rows_done || now < l.start_at) return false;
    const Row r = row_of(l);
    return !(r.reduce && r.chunk == 0 && l.window > 0 && now < l.quotient_at);
  }

  int choose(uint64_t now) {
    int pick = -1;
    std::vector<int> candidates;
    for (int k = 0; k < 4; k++) {
      if (eligible(lanes_[k], now)) candidates.push_back(k);
    }
    if (candidates.empty()) return -1;
    if (policy == Policy::kRandom) {
      seed = seed * 6364136223846793005ull + 1442695040888963407ull;
      return candidates[(seed >> 33) % candidates.size()];
    }
    auto better = [&](int x, int y) {
      const Lane& p = lanes_[x];
      const Lane& q = lanes_[y];
      if (policy == Policy::kReal) {
        const bool ps = p.window == 0, qs = q.window == 0;
        if (ps != qs) return ps;
      } else {
        const bool pf = !row_of(p).reduce, qf = !row_of(q).reduce;
        if (pf != qf) return pf;
      }
      return p.order < q.order;
    };
    for (int k : candidates) {
      if (pick < 0 || better(k, pick)) pick = k;
    }
    return pick;
  }

  void advance(Lane& l) {
    const int per_window = l.plain ? l.chunks
                         : (l.window == 0 || l.window == l.words) ? l.chunks
                                                                  : 2 * l.chunks;
    const int last_window = l.plain ? 4 * l.chunks - 1 : l.words;
    if (++l.step == per_window) {
      l.step = 0;
      if (++l.window > last_window) l.rows_done = true;
    }
  }

  bool pending(int lane) const {
    for (const Fetch& f : fetches_) {
      if (f.lane == lane) return true;
    }
    return false;
  }

  void finish(Lane& l) {
    const int s = l.words;
    const int n = l.chunks;
    mpz_class a = 0, b = 0, m = 0;
    const int a_words = l.plain ? 4 * n : s;
    for (int i = a_words - 1; i >= 0; i--) a = (a << 64) | (i < s ? l.a[i] : mpz_class(0));
    for (int c = n - 1; c >= 0; c--) b = (b << 256) | l.b[c];
    for (int c = n - 1; c >= 0; c--) m = (m << 256) | chunks[l.ctx][c];
    const mpz_class mask = (mpz_class(1) << (64 * s)) - 1;
    b &= mask;
    m &= mask;
    l.out.clear();
    if (l.plain) {
      const mpz_class p = a * b;
      for (int c = 0; c < 2 * n; c++) l.out.push_back(word_of(p, c));
      return;
    }
    mpz_class r = mpz_class(1) << (64 * s);
    mpz_class rinv;
    mpz_class result = 0;
    if (mpz_invert(rinv.get_mpz_t(), r.get_mpz_t(), m.get_mpz_t()) != 0) {
      result = (a * b % m) * rinv % m;
    } else {
      errors++;
    }
    for (int c = 0; c < n; c++) l.out.push_back(word_of(result, c));
  }

  Lane                lanes_[4];
  std::deque<Fetch>   fetches_;
  uint64_t            order_ = 0;
  int                 final_lane_ = -1;
  int                 final_chunk_ = 0;
};

// =============================================================================
// Bench
// =============================================================================

struct Response {
  int      op;
  int      flags;
  uint64_t at;
};

// 256-bit word of a key stream
struct KeyWord {
  mpz_class data;
  bool      last;
  uint64_t  at;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : top_(new Vbn_tb_top(context)), clock_(top_.get(), context) {}

  Vbn_tb_top* top() { return top_.get(); }
  MulModel& mul() { return mul_; }

  void reset() {
    top_->req_valid_i = 0;
    top_->dma_valid_i = 0;
    top_->span_valid_i = 0;
    top_->flush_i = 0;
    top_->scrub_i = 0;
    top_->lm_ready_i = 0;
    clock_.reset_by([&] { step(); }, 4, 2);
    responses_.clear();
  }

  // one cycle with the models on both sides
  void step() {
    drive_streams();
    mul_.drive(top_.get(), now_);
    top_->lm_ready_i = 0;
    top_->eval();
    const bool ready = !hold_ready_ && mul_.ready_for(top_->lm_op_o, top_->lm_ctx_o);
    top_->lm_ready_i = ready;
    top_->eval();
    mul_.sample(top_.get(), now_);
    lm_fired_ = top_->lm_valid_o && ready;
    if (lm_fired_) {
      mul_.accept(top_->lm_op_o, top_->lm_ctx_o, top_->lm_id_o, top_->lm_words_o,
                  top_->lm_chunk_o, top_->lm_secret_o, get(top_->lm_data_o), now_);
    }
    if (top_->rsp_valid_o) responses_.push_back({top_->rsp_op_o, top_->rsp_flags_o, now_});
    if (top_->dma_rsp_valid_o) {
      dma_data_ = get(top_->dma_rsp_data_o);
      dma_secret_ = top_->dma_rsp_secret_o;
    }
    if (top_->span_rsp_valid_o) span_responses_++;
    req_fired_ = top_->req_valid_i && top_->req_ready_o;
    dma_fired_ = top_->dma_valid_i && top_->dma_ready_o;
    started_ = top_->start_o;
    sample_streams();
    clock_.tick();
    now_++;
  }

  void steps(int count) {
    for (int i = 0; i < count; i++) step();
  }

  // the multiplier refuses every command while held
  void hold_multiplier(bool hold) { hold_ready_ = hold; }

  // ---------------------------------------------------------------------------
  // Key streams
  // ---------------------------------------------------------------------------

  // Words offered on the stream from the key store. A word once offered is
  // held until it is taken. Between words the source rests for a cycle at the
  // given percentage, and not at all while held.
  void key_source(const std::vector<KeyWord>& words, int gap_percent) {
    for (const KeyWord& w : words) ks_queue_.push_back(w);
    ks_gap_percent_ = gap_percent;
  }
  void hold_source(bool hold) { ks_hold_ = hold; }
  int source_left() const { return int(ks_queue_.size()); }
  bool source_offering() const { return ks_offering_; }

  // the key store drops its side of a stream on a flush
  void drop_source() {
    ks_queue_.clear();
    ks_offering_ = false;
  }

  // The stream to the key store is refused in a cycle at the given percentage,
  // and in every cycle while held.
  void key_sink(int stall_percent) { kout_stall_percent_ = stall_percent; }
  void hold_sink(bool hold) { kout_hold_ = hold; }
  std::vector<KeyWord>& sunk() { return kout_words_; }

  // ---------------------------------------------------------------------------
  // Transfer port
  // ---------------------------------------------------------------------------

  bool write_word(int addr, const mpz_class& value, bool secret) {
    top_->dma_valid_i = 1;
    top_->dma_write_i = 1;
    top_->dma_addr_i = addr;
    top_->dma_secret_i = secret;
    put(top_->dma_data_i, value);
    for (int i = 0; i < kLimit; i++) {
      step();
      if (dma_fired_) {
        top_->dma_valid_i = 0;
        return true;
      }
    }
    top_->dma_valid_i = 0;
    return false;
  }

  bool read_word(int addr, mpz_class& value, bool& secret) {
    top_->dma_valid_i = 1;
    top_->dma_write_i = 0;
    top_->dma_addr_i = addr;
    for (int i = 0; i < kLimit; i++) {
      step();
      if (dma_fired_) {
        top_->dma_valid_i = 0;
        step();
        value = dma_data_;
        secret = dma_secret_;
        return true;
      }
    }
    top_->dma_valid_i = 0;
    return false;
  }

  void write_value(int addr, const mpz_class& value, int words, uint32_t secret_mask = 0) {
    for (int j = 0; j < words; j++) write_word(addr + j, word_of(value, j), (secret_mask >> j) & 1);
  }

  mpz_class read_value(int addr, int words, std::vector<bool>* tags = nullptr) {
    mpz_class r = 0;
    if (tags) tags->assign(words, false);
    for (int j = words - 1; j >= 0; j--) {
      mpz_class w;
      bool s = false;
      read_word(addr + j, w, s);
      r = (r << 256) | w;
      if (tags) (*tags)[j] = s;
    }
    return r;
  }

  mpz_class macro_word(int bank, int addr) {
    top_->peek_bank_i = bank;
    top_->peek_addr_i = addr;
    top_->eval();
    return get(top_->peek_data_o);
  }

  // One lookup, and the cycles to its response or -1. A second response
  // within four cycles counts as a failure.
  int span_lookup(int addr, int words, bool& secret) {
    top_->span_valid_i = 1;
    top_->span_addr_i = addr;
    top_->span_words_i = words;
    span_responses_ = 0;
    step();
    top_->span_valid_i = 0;
    int latency = -1;
    for (int wait = 1; wait <= 5; wait++) {
      top_->eval();
      if (top_->span_rsp_valid_o && latency < 0) {
        secret = top_->span_secret_o;
        latency = wait;
      }
      step();
    }
    return span_responses_ == 1 ? latency : -1;
  }

  bool span_secret(int addr, int words) {
    bool secret = true;
    return span_lookup(addr, words, secret) < 0 ? true : secret;
  }

  // ---------------------------------------------------------------------------
  // Instructions
  // ---------------------------------------------------------------------------

  struct Insn {
    int op = 0;
    int ctx = 0;
    int a = 0, b = 0, d = 0;
    int words = 1;
    int long_words = 4;
    int index = 0;
    bool bit_mode = false;
  };

  void offer(const Insn& in) {
    top_->req_valid_i = 1;
    top_->req_op_i = in.op;
    top_->req_ctx_i = in.ctx;
    top_->req_a_i = in.a;
    top_->req_b_i = in.b;
    top_->req_d_i = in.d;
    top_->req_words_i = in.words;
    top_->req_long_words_i = in.long_words;
    top_->req_index_i = in.index;
    top_->req_bit_mode_i = in.bit_mode;
  }

  bool issue(const Insn& in) {
    offer(in);
    for (int i = 0; i < kLimit; i++) {
      step();
      if (req_fired_) {
        top_->req_valid_i = 0;
        return true;
      }
    }
    top_->req_valid_i = 0;
    return false;
  }

  // next response, flags or -1 on a time-out
  int response(int op) {
    for (int i = 0; i < 200000 && responses_.empty(); i++) step();
    if (responses_.empty()) return -1;
    Response r = responses_.front();
    responses_.pop_front();
    last_response_at_ = r.at;
    if (r.op != op) return -2;
    return r.flags;
  }

  int run(const Insn& in) {
    if (!issue(in)) return -1;
    return response(in.op);
  }

  bool wait_idle() {
    for (int i = 0; i < 400000; i++) {
      top_->eval();
      if (top_->idle_o && mul_.idle()) return true;
      step();
    }
    return false;
  }

  int responses_left() const { return int(responses_.size()); }
  uint64_t last_response_at() const { return last_response_at_; }
  void drop_responses() { responses_.clear(); }
  bool started() const { return started_; }
  bool lm_fired() const { return lm_fired_; }
  bool req_fired() const { return req_fired_; }
  uint64_t now() const { return now_; }

 private:
  void drive_streams() {
    if (!ks_offering_ && !ks_queue_.empty() && !ks_hold_) {
      ks_offering_ = int(stream_rng_() % 100) >= ks_gap_percent_;
    }
    top_->ks_valid_i = ks_offering_;
    if (ks_offering_) {
      put(top_->ks_data_i, ks_queue_.front().data);
      top_->ks_last_i = ks_queue_.front().last;
    }
    top_->kout_ready_i = !kout_hold_ && int(stream_rng_() % 100) >= kout_stall_percent_;
  }

  void sample_streams() {
    top_->eval();
    if (top_->ks_valid_i && top_->ks_ready_o) {
      ks_queue_.pop_front();
      ks_offering_ = false;
    }
    if (top_->kout_valid_o && top_->kout_ready_i) {
      kout_words_.push_back({get(top_->kout_data_o), bool(top_->kout_last_o), now_});
    }
  }

  std::unique_ptr<Vbn_tb_top> top_;
  Clock<Vbn_tb_top>           clock_;
  MulModel                    mul_;
  std::deque<Response>        responses_;
  uint64_t                    now_ = 0;
  mpz_class                   dma_data_;
  bool                        dma_secret_ = false;
  bool                        req_fired_ = false;
  bool                        dma_fired_ = false;
  bool                        lm_fired_ = false;
  bool                        started_ = false;
  bool                        hold_ready_ = false;
  int                         span_responses_ = 0;
  uint64_t                    last_response_at_ = 0;
  std::deque<KeyWord>         ks_queue_;
  bool                        ks_offering_ = false;
  bool                        ks_hold_ = false;
  int                         ks_gap_percent_ = 0;
  bool                        kout_hold_ = false;
  int                         kout_stall_percent_ = 0;
  std::vector<KeyWord>        kout_words_;
  std::mt19937_64             stream_rng_{99};
};

}  // namespace

// =============================================================================
// Cases
// =============================================================================

namespace {

using Insn = Bench::Insn;

struct Placement {
  const char* name;
  int a, b, d;
};

// regions of the operands: banks apart, one bank, in place
const Placement kPlacements[] = {
    {"a0 b0 d0", 0, 4, 8},
    {"a0 b1 d1", 0, 36, 40},
    {"a1 b0 d0", 36, 4, 8},
    {"a0 b1 d0", 0, 36, 8},
    {"inplace", 12, 44, 12},
};

const int kLengths[] = {1, 2, 3, 4, 8, 12, 16, 17};

mpz_class edge_value(std::mt19937_64& rng, int kind, int bits) {
  const mpz_class ones = (mpz_class(1) << bits) - 1;
  switch (kind) {
    case 0: return 0;
    case 1: return ones;
    case 2: return mpz_class(1);
    case 3: return mpz_class(1) << (bits - 1);
    case 4: {
      // every 256-bit word all ones but the lowest bit of the low word
      return ones - 1;
    }
    default: return random_bits(rng, bits);
  }
}

struct Checker {
  Bench& bench;
  Tally& tally;
  std::mt19937_64& rng;

  bool tags_all(int addr, int words, bool expected) {
    std::vector<bool> tags;
    bench.read_value(addr, words, &tags);
    for (bool t : tags) {
      if (t != expected) return false;
    }
    return true;
  }

  // one two-operand stream against GMP
  void arith(int op, int n, const Placement& p, const mpz_class& a_in, const mpz_class& b_in,
             bool tag_a, bool tag_b, const char* what) {
    const int bits = 256 * n;
    const mpz_class modn = mpz_class(1) << bits;
    const int a = p.a * kRegion, b = p.b * kRegion, d = p.d * kRegion;
    mpz_class av = a_in, bv = b_in;
    bench.write_value(a, av, n, tag_a ? (1u << (rng() % n)) : 0);
    bench.write_value(b, bv, n, tag_b ? (1u << (rng() % n)) : 0);
    Insn in;
    in.op = op;
    in.a = p.a;
    in.b = p.b;
    in.d = p.d;
    in.words = n;
    const int flags = bench.run(in);
    mpz_class expected = 0;
    int expected_flags = 0;
    bool writes = true;
    bool secret = tag_a || tag_b;
    switch (op) {
      case LCOPY:
        expected = av;
        secret = tag_a;
        break;
      case LADD:
        expected = (av + bv) % modn;
        if (av + bv >= modn) expected_flags |= kFlagBorrow;
        break;
      case LSUB:
        expected = ((av - bv) % modn + modn) % modn;
        if (av < bv) expected_flags |= kFlagBorrow;
        if (av == bv) expected_flags |= kFlagEqual;
        break;
      case LCMP:
        writes = false;
        if (av < bv) expected_flags |= kFlagBorrow;
        if (av == bv) expected_flags |= kFlagEqual;
        if (av == 0) expected_flags |= kFlagZero;
        break;
      case LZERO:
        writes = false;
        if (av == 0) expected_flags |= kFlagZero;
        break;
      case LCSUB:
        expected = av >= bv ? av - bv : av;
        if (av < bv) expected_flags |= kFlagBorrow;
        break;
      case LDBL:
        expected = (2 * av) % bv;
        if (2 * av < bv) expected_flags |= kFlagBorrow;
        break;
      default:
        break;
    }
    bool ok = flags == expected_flags;
    if (writes) {
      const mpz_class got = bench.read_value(d, n);
      ok = ok && got == expected && tags_all(d, n, secret);
    }
    tally.check(ok, "op %d n %d %s %s: flags %d expected %d", op, n, p.name, what, flags,
                expected_flags);
    // clear the tags for the next case
    bench.write_value(a, 0, n);
    bench.write_value(b, 0, n);
    if (writes) bench.write_value(d, 0, n);
  }
};

// a*b*R^-1 mod m at s words, with both operands cut to s words as the
// multiplier takes them
mpz_class montgomery(const mpz_class& a, const mpz_class& b, const mpz_class& m, int s) {
  const mpz_class mask = (mpz_class(1) << (64 * s)) - 1;
  const mpz_class r = mpz_class(1) << (64 * s);
  mpz_class rinv;
  mpz_invert(rinv.get_mpz_t(), r.get_mpz_t(), m.get_mpz_t());
  return (a & mask) * (b & mask) % m * rinv % m;
}

// a plain product as the feed and the multiplier form it: A is read in whole
// words of 256 bits up to its length, and both operands are cut to s words
mpz_class plain_product(const mpz_class& a, int a_words, const mpz_class& b, int s) {
  const mpz_class mask = (mpz_class(1) << (64 * s)) - 1;
  const int feed_bits = 256 * ((a_words + 3) / 4);
  const mpz_class fed = a & ((mpz_class(1) << feed_bits) - 1);
  return (fed & mask) * (b & mask);
}

mpz_class odd_modulus(std::mt19937_64& rng, int s) {
  const int bits = 64 * s;
  return random_bits(rng, bits) | 1 | (mpz_class(1) << (bits - 1));
}

// loads context ctx with m of s words from region
bool load_context(Bench& bench, int ctx, int region, const mpz_class& m, int s) {
  const int n = (s + 3) / 4;
  bench.write_value(region * kRegion, m, n);
  Insn ld;
  ld.op = LMODLD;
  ld.ctx = ctx;
  ld.a = region;
  ld.words = n;
  ld.long_words = s;
  return bench.run(ld) == 0 && bench.wait_idle() && bench.mul().words[ctx] == s;
}

// Shadow of the regions that the product stream uses, one value of up to
// eight words each, updated in issue order.
struct Stream {
  Bench& bench;
  std::mt19937_64& rng;
  mpz_class values[64];
  mpz_class m[2];
  int s[2] = {16, 12};

  void fill(const std::vector<int>& regions) {
    for (int r : regions) {
      values[r] = random_bits(rng, 256 * kRegion);
      bench.write_value(r * kRegion, values[r], kRegion);
    }
  }

  // issues one product and updates the shadow as in-order execution would
  bool issue(int op, int ctx, int a, int b, int d, int index = 0) {
    const int n = (s[ctx] + 3) / 4;
    Insn in{op, ctx, a, b, d, n, s[ctx], index};
    mpz_class result;
    if (op == LPMUL) {
      result = plain_product(values[a], index, values[b], s[ctx]);
    } else {
      result = montgomery(values[a], op == LSQR ? values[a] : values[b], m[ctx], s[ctx]);
    }
    const int words = op == LPMUL ? 2 * n : n;
    const mpz_class keep = values[d] >> (256 * words) << (256 * words);
    values[d] = keep | result;
    return bench.issue(in);
  }

  int wrong(const std::vector<int>& regions) {
    int count = 0;
    for (int r : regions) count += bench.read_value(r * kRegion, kRegion) != values[r];
    return count;
  }
};

// p of a named group from the linked OpenSSL, or 0 when it has none
mpz_class openssl_prime(const char* name) {
  mpz_class result = 0;
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_name(nullptr, "DH", nullptr);
  EVP_PKEY* params = nullptr;
  BIGNUM* p = nullptr;
  OSSL_PARAM group[] = {
      OSSL_PARAM_construct_utf8_string(OSSL_PKEY_PARAM_GROUP_NAME, const_cast<char*>(name), 0),
      OSSL_PARAM_construct_end()};
  if (ctx && EVP_PKEY_paramgen_init(ctx) > 0 && EVP_PKEY_CTX_set_params(ctx, group) > 0
      && EVP_PKEY_paramgen(ctx, &params) > 0
      && EVP_PKEY_get_bn_param(params, OSSL_PKEY_PARAM_FFC_P, &p) > 0) {
    char* hex = BN_bn2hex(p);
    result = mpz_class(hex, 16);
    OPENSSL_free(hex);
  }
  BN_free(p);
  EVP_PKEY_free(params);
  EVP_PKEY_CTX_free(ctx);
  return result;
}

// group constant of selector 0 p, 1 p-1, 2 q, 3 q-1, cut to words
mpz_class group_constant(const mpz_class& p, int select, int words) {
  const mpz_class q = (p - 1) / 2;
  const mpz_class values[] = {p, p - 1, q, q - 1};
  return values[select] & ((mpz_class(1) << (256 * words)) - 1);
}

std::vector<KeyWord> key_words(std::mt19937_64& rng, int count, bool last = true) {
  std::vector<KeyWord> words;
  for (int i = 0; i < count; i++) words.push_back({random_bits(rng, 256), false, 0});
  if (last && count > 0) words.back().last = true;
  return words;
}

mpz_class words_value(const std::vector<KeyWord>& words, int count) {
  mpz_class value = 0;
  for (int i = std::min(count, int(words.size())) - 1; i >= 0; i--) {
    value = (value << 256) | words[i].data;
  }
  return value;
}

const char* policy_name(Policy p) {
  switch (p) {
    case Policy::kReal: return "multiplier order";
    case Policy::kFetchFirst: return "fetching rows first";
    default: return "random rows";
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench bench(context.get());
  Tally tally(400);
  std::mt19937_64 rng(lzp_tb::plusarg(context.get(), "+seed", 2024));
  Checker check{bench, tally, rng};
  bench.reset();

  // reset reads zero
  {
    bool ok = true;
    for (int i = 0; i < 32; i++) {
      mpz_class w = 1;
      bool s = true;
      const int addr = int(rng() % 512);
      ok = ok && bench.read_word(addr, w, s) && w == 0 && !s;
    }
    tally.check(ok, "bnmem reads zero after reset");
  }

  // transfer port and tags
  {
    bool ok = true;
    std::vector<mpz_class> values(512);
    std::vector<bool> tags(512);
    for (int i = 0; i < 64; i++) {
      const int addr = int(rng() % 512);
      values[addr] = random_bits(rng, 256);
      tags[addr] = rng() & 1;
      bench.write_word(addr, values[addr], tags[addr]);
    }
    for (int addr = 0; addr < 512; addr++) {
      mpz_class w;
      bool s = false;
      bench.read_word(addr, w, s);
      ok = ok && w == values[addr] && s == tags[addr];
    }
    tally.check(ok, "transfer port words and tags");
    // Spans at the edges of regions, banks and bnmem, then at random. Every
    // lookup is answered once, two cycles after its request.
    std::vector<std::pair<int, int>> spans = {
        {0, 1},    {7, 1},   {8, 8},  {7, 2},    {504, 8}, {505, 7}, {481, 31}, {0, 31},
        {255, 2},  {250, 12}, {16, 16}, {17, 15}, {511, 1}, {100, 0}, {248, 8},  {249, 31}};
    for (int addr = 0; addr < 512; addr++) {
      if (tags[addr]) {
        spans.push_back({addr, 1});
        spans.push_back({addr - std::min(addr, 9), 9});
        spans.push_back({addr + 1, std::min(31, 511 - addr)});
      }
    }
    for (int i = 0; i < 200; i++) spans.push_back({int(rng() % 512), int(rng() % 32)});
    int wrong = 0, late = 0;
    for (auto& span : spans) {
      const int addr = span.first;
      const int words = std::min(span.second, 512 - addr);
      bool expected = false;
      for (int j = 0; j < words; j++) expected = expected || tags[addr + j];
      bool secret = !expected;
      late += bench.span_lookup(addr, words, secret) != 2;
      wrong += secret != expected;
    }
    tally.check(wrong == 0 && late == 0,
                "span tag lookup over %zu spans: %d wrong, %d not answered once after two cycles",
                spans.size(), wrong, late);

    // lookups in consecutive cycles are answered in consecutive cycles
    {
      int tagged = 0;
      while (!tags[tagged]) tagged++;
      int clear = 0;
      while (tags[clear]) clear++;
      Vbn_tb_top* top = bench.top();
      top->span_valid_i = 1;
      top->span_addr_i = tagged;
      top->span_words_i = 1;
      bench.step();
      top->span_addr_i = clear;
      bench.step();
      top->span_valid_i = 0;
      top->eval();
      bool ok = top->span_rsp_valid_o && top->span_secret_o;
      bench.step();
      top->eval();
      ok = ok && top->span_rsp_valid_o && !top->span_secret_o;
      bench.step();
      top->eval();
      ok = ok && !top->span_rsp_valid_o;
      tally.check(ok, "span lookups in consecutive cycles");
    }

    // every word written and half of them tagged before the scrub
    for (int addr = 0; addr < 512; addr++) {
      bench.write_word(addr, random_bits(rng, 256) | 1, addr & 1);
    }

    // scrub
    bench.top()->scrub_i = 1;
    bench.step();
    bench.top()->scrub_i = 0;
    int cycles = 0;
    for (; cycles < 1000; cycles++) {
      bench.top()->eval();
      if (!bench.top()->scrub_busy_o) break;
      bench.step();
    }
    bool clean = cycles < 1000 && !bench.span_secret(0, 31);
    for (int addr = 0; addr < 512; addr++) {
      mpz_class w = 1;
      bool s = true;
      bench.read_word(addr, w, s);
      clean = clean && w == 0 && !s;
    }
    for (int addr = 0; addr < 512; addr += 31) clean = clean && !bench.span_secret(addr, 31);
    tally.check(clean, "scrub clears every word and tag in %d cycles", cycles);

    bool wiped = true;
    for (int bank = 0; bank < 2; bank++) {
      for (int addr = 0; addr < 256; addr++) wiped = wiped && bench.macro_word(bank, addr) == 0;
    }
    tally.check(wiped, "scrub writes zero to every macro word");
  }

  // streams against GMP at every length and placement
  for (int n : kLengths) {
    const int bits = 256 * n;
    for (const Placement& p : kPlacements) {
      for (int kind = 0; kind < 7; kind++) {
        const mpz_class x = edge_value(rng, kind, bits);
        const mpz_class y = edge_value(rng, (kind + 1 + int(rng() % 6)) % 7, bits);
        const bool ta = (kind % 3) == 1;
        const bool tb = (kind % 3) == 2;
        for (int op : {LCOPY, LADD, LSUB, LCMP, LZERO}) {
          check.arith(op, n, p, x, y, ta, tb, "edge/random");
        }
        check.arith(LCMP, n, p, x, x, ta, tb, "equal");
        check.arith(LCMP, n, p, 0, y, ta, tb, "zero a");
        check.arith(LSUB, n, p, x, x, ta, tb, "equal");
        // carry through every word
        check.arith(LADD, n, p, (mpz_class(1) << bits) - 1, 1, ta, tb, "carry chain");
        check.arith(LSUB, n, p, 0, 1, ta, tb, "borrow chain");
        // conditional subtract and doubling with an odd modulus of full length
        mpz_class m = random_bits(rng, bits) | 1 | (mpz_class(1) << (bits - 1));
        if (kind == 1) m = (mpz_class(1) << bits) - 1;
        const mpz_class below = random_bits(rng, bits) % m;
        check.arith(LCSUB, n, p, below, m, ta, tb, "a < m");
        check.arith(LCSUB, n, p, below + m >= (mpz_class(1) << bits) ? m : below + m, m, ta, tb,
                    "a >= m");
        check.arith(LDBL, n, p, below, m, ta, tb, "2a mod m");
        check.arith(LDBL, n, p, m - 1, m, ta, tb, "2(m-1) mod m");
      }
    }

    // LSET and LRANGE
    for (int t = 0; t < 6; t++) {
      const int k = int(rng() % bits);
      Insn in;
      in.op = LSET;
      in.d = 20;
      in.words = n;
      in.index = k;
      const int flags = bench.run(in);
      const mpz_class got = bench.read_value(20 * kRegion, n);
      tally.check(flags == 0 && got == (mpz_class(1) << k) && check.tags_all(160, n, false),
                  "LSET n %d k %d", n, k);

      const int kr = 1 + int(rng() % bits);
      mpz_class v = random_bits(rng, kr);
      if (t & 1) v |= mpz_class(1) << (kr - 1);
      if (t == 2 && kr < bits) v |= mpz_class(1) << kr;
      bench.write_value(24 * kRegion, v, n);
      Insn r;
      r.op = LRANGE;
      r.a = 24;
      r.words = n;
      r.index = kr;
      const int rflags = bench.run(r);
      int expected = 0;
      if (mpz_tstbit(v.get_mpz_t(), 0)) expected |= kFlagOdd;
      if (mpz_tstbit(v.get_mpz_t(), kr - 1)) expected |= kFlagTop;
      if (v < (mpz_class(1) << kr)) expected |= kFlagFits;
      tally.check(rflags == expected, "LRANGE n %d k %d: flags %d expected %d", n, kr, rflags,
                  expected);
    }
  }

  // back-to-back instructions through the queue, dependent and not
  for (int trial = 0; trial < 20; trial++) {
    const int n = 1 + int(rng() % 17);
    const int bits = 256 * n;
    const mpz_class modn = mpz_class(1) << bits;
    const mpz_class x = random_bits(rng, bits), y = random_bits(rng, bits);
    bench.write_value(0, x, n);
    bench.write_value(32 * kRegion, y, n);
    Insn add{LADD, 0, 0, 32, 4, n};
    Insn sub{LSUB, 0, 4, 32, 36, n};
    Insn copy{LCOPY, 0, 36, 0, 8, n};
    Insn cmp{LCMP, 0, 8, 36, 0, n};
    Insn zero{LZERO, 0, 8, 0, 0, n};
    bool ok = bench.issue(add) && bench.issue(sub) && bench.issue(copy) && bench.issue(cmp)
           && bench.issue(zero);
    ok = ok && bench.response(LADD) >= 0 && bench.response(LSUB) >= 0
      && bench.response(LCOPY) >= 0;
    const int cmp_flags = bench.response(LCMP);
    const int zero_flags = bench.response(LZERO);
    const mpz_class sum = (x + y) % modn;
    const mpz_class diff = ((sum - y) % modn + modn) % modn;
    ok = ok && bench.read_value(8 * kRegion, n) == diff && diff == x;
    const int zero_flag = x == 0 ? kFlagZero : 0;
    ok = ok && cmp_flags == (kFlagEqual | zero_flag) && zero_flags == zero_flag;
    tally.check(ok, "back-to-back chain n %d", n);
  }

  // DMA traffic against a stream in the same banks
  {
    const int n = 16;
    const mpz_class x = random_bits(rng, 4096), y = random_bits(rng, 4096);
    bench.write_value(0, x, n);
    bench.write_value(32 * kRegion, y, n);
    Insn add{LADD, 0, 0, 32, 4, n};
    bool ok = bench.issue(add);
    std::vector<mpz_class> side(8);
    for (int i = 0; i < 8; i++) {
      side[i] = random_bits(rng, 256);
      ok = ok && bench.write_word(30 * kRegion + i, side[i], false);
    }
    ok = ok && bench.response(LADD) >= 0;
    ok = ok && bench.read_value(4 * kRegion, n) == (x + y) % (mpz_class(1) << 4096);
    for (int i = 0; i < 8; i++) ok = ok && bench.read_value(30 * kRegion + i, 1) == side[i];
    tally.check(ok, "transfers beside a stream");
  }

  // exponent cursor, bit mode
  for (int trial = 0; trial < 4; trial++) {
    const int exp_bits = 1 + int(rng() % 4096);
    const int n = (exp_bits + 255) / 256;
    const mpz_class e = random_bits(rng, exp_bits);
    bench.write_value(4 * kRegion, e, n);
    Insn cur;
    cur.op = LCUR;
    cur.a = 4;
    cur.b = 32;
    cur.index = exp_bits - 1;
    cur.bit_mode = true;
    bool ok = bench.run(cur) == 0;
    for (int i = exp_bits - 1; i >= 0 && ok; i--) {
      Insn bit;
      bit.op = LBIT;
      bit.words = n;
      const int flags = bench.run(bit);
      ok = flags == (mpz_tstbit(e.get_mpz_t(), i) ? 1 : 0);
    }
    tally.check(ok, "cursor bits of a %d-bit exponent", exp_bits);
  }
  {
    // a tagged exponent word ends the read with a fault and no bit
    bench.write_value(4 * kRegion, ~mpz_class(0) & ((mpz_class(1) << 512) - 1), 2, 0x2);
    Insn cur;
    cur.op = LCUR;
    cur.a = 4;
    cur.index = 511;
    cur.bit_mode = true;
    bench.run(cur);
    Insn bit;
    bit.op = LBIT;
    bit.words = 2;
    const int flags = bench.run(bit);
    tally.check(flags == kFlagError, "tagged exponent bit faults (flags %d)", flags);
    bench.write_value(4 * kRegion, 0, 2);
  }

  // window select from the table
  for (int trial = 0; trial < 3; trial++) {
    const int n = 1 + int(rng() % 8);
    std::vector<mpz_class> table(16);
    const int tagged = int(rng() % 16);
    for (int w = 0; w < 16; w++) {
      table[w] = random_bits(rng, 256 * n);
      bench.write_value((32 + 2 * w) * kRegion, table[w], n, w == tagged ? 1 : 0);
    }
    const int exp_bits = 4 * (1 + int(rng() % 64));
    const mpz_class e = random_bits(rng, exp_bits);
    bench.write_value(4 * kRegion, e, (exp_bits + 255) / 256);
    Insn cur;
    cur.op = LCUR;
    cur.a = 4;
    cur.b = 32;
    cur.index = exp_bits - 4;
    bool ok = bench.run(cur) == 0;
    for (int pos = exp_bits - 4; pos >= 0 && ok; pos -= 4) {
      const int w = int(mpz_class((e >> pos) & 15).get_ui());
      Insn sel;
      sel.op = LWSEL;
      sel.d = 14;
      sel.words = n;
      ok = bench.run(sel) == 0;
      ok = ok && bench.read_value(14 * kRegion, n) == table[w];
      ok = ok && check.tags_all(14 * kRegion, n, w == tagged);
    }
    tally.check(ok, "window select of %d windows, n %d", exp_bits / 4, n);
    for (int w = 0; w < 16; w++) bench.write_value((32 + 2 * w) * kRegion, 0, n);
  }

  // products through the feed
  for (int s : {4, 5, 8, 16, 31, 32, 64}) {
    const int n = (s + 3) / 4;
    const int bits = 64 * s;
    const mpz_class m = random_bits(rng, bits) | 1 | (mpz_class(1) << (bits - 1));
    const mpz_class a = random_bits(rng, bits) % m, b = random_bits(rng, bits) % m;
    const mpz_class r = mpz_class(1) << bits;
    mpz_class rinv;
    mpz_invert(rinv.get_mpz_t(), r.get_mpz_t(), m.get_mpz_t());
    bench.write_value(0, m, n);
    bench.write_value(2 * kRegion, a, n);
    bench.write_value(36 * kRegion, b, n, 1);
    Insn ld;
    ld.op = LMODLD;
    ld.a = 0;
    ld.words = n;
    ld.long_words = s;
    bool ok = bench.run(ld) == 0;
    mpz_class two64 = mpz_class(1) << 64;
    mpz_class minv;
    mpz_class m64 = m % two64;
    mpz_invert(minv.get_mpz_t(), m64.get_mpz_t(), two64.get_mpz_t());
    const mpz_class n0 = (two64 - minv) % two64;
    ok = ok && bench.wait_idle();
    ok = ok && mpz_class(std::to_string(bench.mul().n0inv[0])) == n0
      && bench.mul().words[0] == s && bench.mul().modulus_chunks[0] == n;
    tally.check(ok, "LMODLD s %d", s);

    Insn mul{LMUL, 0, 2, 36, 14, n, s};
    ok = bench.run(mul) == 0 && bench.wait_idle();
    ok = ok && bench.read_value(14 * kRegion, n) == a * b * rinv % m
      && check.tags_all(14 * kRegion, n, true);
    tally.check(ok, "LMUL s %d, tagged B", s);

    // squaring reads A and B from one bank, then a dependent product
    Insn sqr{LSQR, 0, 2, 0, 16, n, s};
    Insn mul2{LMUL, 0, 16, 2, 18, n, s};
    ok = bench.issue(sqr) && bench.issue(mul2) && bench.response(LSQR) == 0
      && bench.response(LMUL) == 0 && bench.wait_idle();
    const mpz_class sq = a * a * rinv % m;
    ok = ok && bench.read_value(16 * kRegion, n) == sq
      && bench.read_value(18 * kRegion, n) == sq * a * rinv % m
      && check.tags_all(16 * kRegion, n, false);
    tally.check(ok, "LSQR then dependent LMUL s %d", s);
    bench.write_value(36 * kRegion, 0, n);
  }

  // window select and window product from a partly tagged exponent
  {
    const int s = 8;
    const int n = 2;
    const int bits = 64 * s;
    const mpz_class m = random_bits(rng, bits) | 1 | (mpz_class(1) << (bits - 1));
    const mpz_class r = mpz_class(1) << bits;
    mpz_class rinv;
    mpz_invert(rinv.get_mpz_t(), r.get_mpz_t(), m.get_mpz_t());
    const mpz_class a = random_bits(rng, bits) % m;
    std::vector<mpz_class> table(16);
    for (int w = 0; w < 16; w++) {
      table[w] = random_bits(rng, bits) % m;
      bench.write_value((32 + 2 * w) * kRegion, table[w], n);
    }
    bench.write_value(0, m, n);
    bench.write_value(2 * kRegion, a, n);

    // word 1 of the exponent is tagged
    const int exp_bits = 512;
    const mpz_class e = random_bits(rng, exp_bits);
    bench.write_value(4 * kRegion, e, 2, 0x2);

    Insn ld;
    ld.op = LMODLD;
    ld.words = n;
    ld.long_words = s;
    bool ok = bench.run(ld) == 0 && bench.wait_idle();
    tally.check(ok, "LMODLD s %d before the window products", s);

    Insn cur;
    cur.op = LCUR;
    cur.a = 4;
    cur.b = 32;
    cur.index = exp_bits - 4;
    for (int op : {LWSEL, LMULW}) {
      ok = bench.run(cur) == 0;
      int wrong = 0;
      for (int pos = exp_bits - 4; pos >= 0 && ok; pos -= 4) {
        const int w = int(mpz_class((e >> pos) & 15).get_ui());
        Insn step{op, 0, 2, 0, 14, n, s};
        ok = bench.run(step) == 0 && bench.wait_idle();
        const mpz_class expected = op == LWSEL ? table[w] : a * table[w] * rinv % m;
        if (bench.read_value(14 * kRegion, n) != expected
            || !check.tags_all(14 * kRegion, n, pos >= 256)) {
          wrong++;
        }
      }
      tally.check(ok && wrong == 0, "%s over %d windows, tag from exponent word 1: %d wrong",
                  op == LWSEL ? "LWSEL" : "LMULW", exp_bits / 4, wrong);
    }
    bench.write_value(4 * kRegion, 0, 2);
  }

  // ===========================================================================
  // Flush
  // ===========================================================================

  // Context 0 at s = 8, an exponent in E, a table at regions 32 to 63 and
  // known values in the destinations, so that a dropped instruction shows.
  {
    const int s = 8;
    const int n = 2;
    const mpz_class m = odd_modulus(rng, s);
    const mpz_class e = random_bits(rng, 512);
    std::vector<mpz_class> table(16);
    for (int w = 0; w < 16; w++) {
      table[w] = random_bits(rng, 64 * s) % m;
      bench.write_value((32 + 2 * w) * kRegion, table[w], n);
    }
    const mpz_class a = random_bits(rng, 64 * s) % m;
    const mpz_class b = random_bits(rng, 64 * s) % m;
    bench.write_value(2 * kRegion, a, n);
    bench.write_value(3 * kRegion, b, n);
    bench.write_value(4 * kRegion, e, 2);
    bool ok = load_context(bench, 0, 0, m, s);
    tally.check(ok, "flush cases: context 0 at s %d", s);

    const mpz_class marker = random_bits(rng, 512);
    auto mark = [&](int region) { bench.write_value(region * kRegion, marker, n); };
    auto marked = [&](int region) { return bench.read_value(region * kRegion, n) == marker; };
    auto cursor = [&](int top, bool bits) {
      Insn cur;
      cur.op = LCUR;
      cur.a = 4;
      cur.b = 32;
      cur.index = top;
      cur.bit_mode = bits;
      return bench.run(cur) == 0;
    };
    auto bit_at = [&](int i) { return mpz_tstbit(e.get_mpz_t(), i) ? 1 : 0; };
    auto window_at = [&](int pos) { return int(mpz_class((e >> pos) & 15).get_ui()); };

    Insn copy{LCOPY, 0, 2, 0, 10, n};
    Insn follow{LCOPY, 0, 3, 0, 11, n};
    Insn cur{LCUR, 0, 4, 32, 0, n, s, 100, true};
    Insn bit{LBIT, 0, 0, 0, 0, n};
    Insn sel{LWSEL, 0, 0, 0, 10, n};
    Insn mulw{LMULW, 0, 2, 0, 10, n, s};
    Insn modld{LMODLD, 0, 0, 0, 0, n, s};
    Insn mul{LMUL, 0, 2, 3, 10, n, s};
    Insn sqr{LSQR, 0, 2, 0, 10, n, s};
    Insn pmul{LPMUL, 0, 2, 3, 10, n, s, 4};

    // Flushes in the cycle in which x would start, for one cycle or held. x
    // and an instruction pushed in the flush cycle are dropped: neither
    // answers, and the unit and the multiplier model end idle.
    auto flush_at_start = [&](const Insn& x, int held) {
      mark(10);
      mark(11);
      bench.wait_idle();
      bench.drop_responses();
      const int contexts = bench.mul().contexts_taken;
      const int products = bench.mul().products_taken;
      bool ok = bench.issue(x);
      bench.top()->eval();
      ok = ok && bench.top()->start_o;
      bench.top()->flush_i = 1;
      bench.offer(follow);
      bench.step();
      ok = ok && bench.req_fired() && !bench.started();
      bench.top()->req_valid_i = 0;
      bench.steps(held - 1);
      bench.top()->flush_i = 0;
      bench.steps(100);
      ok = ok && bench.wait_idle() && bench.responses_left() == 0 && marked(10) && marked(11);
      ok = ok && bench.mul().contexts_taken == contexts && bench.mul().products_taken == products;
      return ok;
    };

    const struct {
      const char* name;
      Insn insn;
    } classes[] = {{"stream", copy}, {"LCUR", cur},   {"LBIT", bit},   {"LWSEL", sel},
                   {"LMULW", mulw},  {"LMODLD", modld}, {"LMUL", mul}, {"LSQR", sqr},
                   {"LPMUL", pmul}};
    for (int held : {1, 12}) {
      for (const auto& c : classes) {
        const bool bits = c.insn.op == LBIT || c.insn.op == LCUR;
        bool ok = cursor(bits ? 300 : 508, bits);
        ok = ok && flush_at_start(c.insn, held);
        // the cursor neither moved nor stepped
        if (bits) {
          ok = ok && bench.run(bit) == bit_at(300) && bench.run(bit) == bit_at(299);
        } else {
          ok = ok && bench.run(sel) == 0 && bench.read_value(10 * kRegion, n) == table[window_at(508)];
        }
        // the unit runs on after the flush
        ok = ok && bench.run(follow) == 0 && bench.read_value(11 * kRegion, n) == b;
        tally.check(ok, "flush in the start cycle of %s, %s: dropped", c.name,
                    held == 1 ? "one cycle" : "held");
      }
    }

    // A flush in the cycle after the start finishes the instruction and drops
    // the one behind it.
    auto flush_after_start = [&](const Insn& x, int held, int& flags) {
      mark(11);
      bench.wait_idle();
      bench.drop_responses();
      bool ok = bench.issue(x);
      bench.offer(follow);
      bench.step();
      ok = ok && bench.started() && bench.req_fired();
      bench.top()->req_valid_i = 0;
      bench.top()->flush_i = 1;
      bench.steps(held);
      bench.top()->flush_i = 0;
      ok = ok && bench.wait_idle();
      flags = bench.response(x.op);
      ok = ok && flags >= 0 && bench.responses_left() == 0 && marked(11);
      return ok;
    };
    {
      int flags = -1;
      bool ok = flush_after_start(copy, 1, flags) && bench.read_value(10 * kRegion, n) == a;
      tally.check(ok, "flush after the start of a stream: finishes");

      ok = cursor(300, true) && flush_after_start(bit, 12, flags) && flags == bit_at(300)
        && bench.run(bit) == bit_at(299);
      tally.check(ok, "flush after the start of LBIT: finishes");

      ok = cursor(508, false) && flush_after_start(mulw, 12, flags)
        && bench.read_value(10 * kRegion, n) == montgomery(a, table[window_at(508)], m, s)
        && bench.run(sel) == 0 && bench.read_value(10 * kRegion, n) == table[window_at(504)];
      tally.check(ok, "flush after the start of LMULW: finishes");

      const int contexts = bench.mul().contexts_taken;
      ok = flush_after_start(modld, 200, flags) && bench.mul().contexts_taken == contexts + 1
        && bench.mul().modulus_chunks[0] == n;
      tally.check(ok, "flush after the start of LMODLD: finishes");

      // the cycle after the start is the one in which the feed takes it
      ok = flush_after_start(mul, 12, flags)
        && bench.read_value(10 * kRegion, n) == montgomery(a, b, m, s);
      tally.check(ok, "flush as the feed takes a product: finishes");
    }

    // The multiplier takes a product in the flush cycle: the product finishes
    // and the instruction queued behind it is dropped.
    for (int held : {1, 12}) {
      mark(11);
      bench.wait_idle();
      bench.drop_responses();
      bench.hold_multiplier(true);
      const int products = bench.mul().products_taken;
      Insn reader{LCOPY, 0, 10, 0, 11, n};
      bool ok = bench.issue(mul) && bench.issue(reader);
      for (int i = 0; i < 20; i++) bench.step();
      bench.top()->eval();
      ok = ok && bench.top()->lm_valid_o && bench.mul().products_taken == products;
      bench.hold_multiplier(false);
      bench.top()->flush_i = 1;
      bench.step();
      ok = ok && bench.lm_fired() && bench.mul().products_taken == products + 1;
      bench.steps(held - 1);
      bench.top()->flush_i = 0;
      ok = ok && bench.wait_idle() && bench.response(LMUL) == 0 && bench.responses_left() == 0;
      ok = ok && bench.read_value(10 * kRegion, n) == montgomery(a, b, m, s) && marked(11);
      tally.check(ok, "flush as the multiplier takes a product, %s: finishes",
                  held == 1 ? "one cycle" : "held");
    }

    // a product still waiting for the multiplier when the flush ends
    {
      bench.wait_idle();
      bench.drop_responses();
      bench.hold_multiplier(true);
      bool ok = bench.issue(sqr);
      bench.steps(10);
      bench.top()->flush_i = 1;
      bench.steps(12);
      bench.top()->flush_i = 0;
      bench.steps(5);
      bench.hold_multiplier(false);
      ok = ok && bench.wait_idle() && bench.response(LSQR) == 0 && bench.responses_left() == 0
        && bench.read_value(10 * kRegion, n) == montgomery(a, a, m, s);
      tally.check(ok, "flush while a product waits for the multiplier: finishes");
    }
    for (int w = 0; w < 16; w++) bench.write_value((32 + 2 * w) * kRegion, 0, n);
  }

  // ===========================================================================
  // Operand fetches of A and B from one bank
  // ===========================================================================

  // A plain product fetches a chunk of B in every cycle of its rows. With A
  // in B's bank no cycle is left for the words of A beyond the two that the
  // feed used to hold, so they are all read before the product starts.
  for (const Policy policy : {Policy::kReal, Policy::kRandom}) {
    bench.mul().policy = policy;
    for (int s : {16, 32}) {
      const int n = (s + 3) / 4;
      const mpz_class m = odd_modulus(rng, s);
      bool ok = load_context(bench, 0, 0, m, s);
      for (int a_words : {s, s - 3, 9}) {
        const mpz_class a = random_bits(rng, 64 * s);
        const mpz_class b = random_bits(rng, 64 * s);
        bench.write_value(8 * kRegion, a, n);
        bench.write_value(10 * kRegion, b, n);
        Insn pmul{LPMUL, 0, 8, 10, 12, n, s, a_words};
        ok = ok && bench.run(pmul) == 0 && bench.wait_idle();
        const bool right = bench.read_value(12 * kRegion, 2 * n) == plain_product(a, a_words, b, s);
        tally.check(ok && right,
                    "plain product at s %d, A of %d words in B's bank, %s: correct", s, a_words,
                    policy_name(policy));
      }
    }
  }

  // Montgomery products of both contexts interleaved, every A and B in bank 0
  // and every result in bank 1, so the prefetches of A compete with the chunks
  // of B of all four products.
  for (const Policy policy : {Policy::kReal, Policy::kFetchFirst, Policy::kRandom}) {
    bench.mul().policy = policy;
    Stream stream{bench, rng};
    stream.m[0] = odd_modulus(rng, stream.s[0]);
    stream.m[1] = odd_modulus(rng, stream.s[1]);
    bool ok = load_context(bench, 0, 0, stream.m[0], stream.s[0])
           && load_context(bench, 1, 1, stream.m[1], stream.s[1]);
    const std::vector<int> regions = {4, 6, 8, 10, 12, 14, 16, 18, 40, 44, 48, 52};
    stream.fill(regions);
    bench.mul().max_busy = 0;
    for (int round = 0; round < 3; round++) {
      ok = ok && stream.issue(LMUL, 0, 4, 6, 40) && stream.issue(LMUL, 1, 8, 10, 44)
        && stream.issue(LSQR, 0, 12, 0, 48) && stream.issue(LMUL, 1, 16, 18, 52);
      ok = ok && bench.wait_idle() && bench.responses_left() == 4;
      bench.drop_responses();
      for (int r : {40, 44, 48, 52}) {
        // results feed the next round from bank 0
        const int back = r == 40 ? 4 : r == 44 ? 8 : r == 48 ? 12 : 16;
        Insn copy{LCOPY, 0, r, 0, back, kRegion};
        ok = ok && bench.run(copy) == 0;
        stream.values[back] = stream.values[r];
      }
    }
    const int wrong = stream.wrong(regions);
    tally.record(ok && wrong == 0 && bench.mul().max_busy == 4,
                 format("four products in flight in two contexts, A and B in one bank, %s: "
                        "%d regions wrong, %d lanes busy at most",
                        policy_name(policy), wrong, bench.mul().max_busy));
  }

  // Random product streams on random regions. Products of the two contexts
  // overlap wherever their regions and banks allow.
  for (const Policy policy : {Policy::kReal, Policy::kFetchFirst, Policy::kRandom}) {
    bench.mul().policy = policy;
    Stream stream{bench, rng};
    stream.m[0] = odd_modulus(rng, stream.s[0]);
    stream.m[1] = odd_modulus(rng, stream.s[1]);
    bool ok = load_context(bench, 0, 0, stream.m[0], stream.s[0])
           && load_context(bench, 1, 1, stream.m[1], stream.s[1]);
    std::vector<int> regions;
    for (int r = 2; r < 64; r++) regions.push_back(r);
    stream.fill(regions);
    bench.mul().max_busy = 0;
    const int before = bench.mul().products_done;
    for (int i = 0; i < 80 && ok; i++) {
      const int ctx = int(rng() % 2);
      const int pick = int(rng() % 10);
      const int op = pick < 6 ? LMUL : pick < 9 ? LSQR : LPMUL;
      const int a = regions[rng() % regions.size()];
      const int b = regions[rng() % regions.size()];
      const int d = regions[rng() % regions.size()];
      ok = stream.issue(op, op == LPMUL ? 0 : ctx, a, b, d, 1 + int(rng() % stream.s[0]));
    }
    ok = ok && bench.wait_idle() && bench.responses_left() == 80;
    bench.drop_responses();
    const int wrong = stream.wrong(regions);
    tally.record(ok && wrong == 0 && bench.mul().products_done == before + 80,
                 format("random stream of 80 products, %s: %d regions wrong, %d lanes busy at "
                        "most",
                        policy_name(policy), wrong, bench.mul().max_busy));
  }
  bench.mul().policy = Policy::kReal;

  // ===========================================================================
  // Key words, group constants and tag release
  // ===========================================================================

  // Marker words in the regions that the key cases use, so that a word
  // written out of its span shows.
  const mpz_class marker = random_bits(rng, 256 * 32);
  auto mark = [&](int region, int words) { bench.write_value(region * kRegion, marker, words); };
  auto marked = [&](int region, int first, int words) {
    const int addr = region * kRegion + first;
    const mpz_class expected = (marker >> (256 * first)) & ((mpz_class(1) << (256 * words)) - 1);
    return bench.read_value(addr, words) == expected && check.tags_all(addr, words, false);
  };

  // group words against the primes of the linked OpenSSL
  {
    const struct {
      const char* name;
      int words;
    } groups[] = {{"ffdhe2048", 8}, {"ffdhe3072", 12}, {"ffdhe4096", 16},
                  {"modp_2048", 8}, {"modp_3072", 12}, {"modp_4096", 16}};
    for (int g = 0; g < 6; g++) {
      const mpz_class p = openssl_prime(groups[g].name);
      const bool have = p != 0 && mpz_sizeinbase(p.get_mpz_t(), 2) == size_t(64 * 4 * groups[g].words);
      tally.check(have, "OpenSSL gives p of %s", groups[g].name);
      for (int select = 0; select < 4; select++) {
        // lengths of the group, shorter, longer, and a span across the banks
        const int n = groups[g].words;
        const struct {
          int region, words;
        } spans[] = {{40, n}, {40, 3}, {40, std::min(31, n + 5)}, {30, n}};
        for (const auto& span : spans) {
          bench.write_value(span.region * kRegion, marker, span.words + 1, 0xffffffffu);
          Insn in;
          in.op = LGRP;
          in.a = g;
          in.b = select;
          in.d = span.region;
          in.words = span.words;
          const int flags = bench.run(in);
          const mpz_class got = bench.read_value(span.region * kRegion, span.words);
          const bool ok = have && flags == 0 && got == group_constant(p, select, span.words)
                       && check.tags_all(span.region * kRegion, span.words, false)
                       && check.tags_all(span.region * kRegion + span.words, 1, true);
          tally.check(ok, "LGRP %s selector %d, %d words at region %d: equal and untagged",
                      groups[g].name, select, span.words, span.region);
        }
      }
    }
  }

  // LKEY with streams longer, shorter and equal to its length, with gaps
  for (int gap : {0, 40}) {
    const struct {
      const char* name;
      int stream, words, region;
    } cases[] = {{"equal", 16, 16, 40}, {"longer", 18, 16, 40}, {"much longer", 45, 9, 12},
                 {"shorter", 13, 16, 40}, {"one word", 1, 1, 20}, {"one of twelve", 1, 12, 28},
                 {"equal, across the banks", 12, 12, 30}, {"longest", 31, 31, 4}};
    for (const auto& c : cases) {
      mark(c.region, std::min(32, c.words + 1));
      bench.wait_idle();
      bench.drop_responses();
      const std::vector<KeyWord> words = key_words(rng, c.stream);
      bench.key_source(words, gap);
      Insn in;
      in.op = LKEY;
      in.d = c.region;
      in.words = c.words;
      const int flags = bench.run(in);
      const int addr = c.region * kRegion;
      const bool ok = flags == 0 && bench.source_left() == 0
                   && bench.read_value(addr, c.words) == words_value(words, c.words)
                   && check.tags_all(addr, c.words, true)
                   && (c.words == 31 || marked(c.region, c.words, 1));
      tally.check(ok, "LKEY %s (%d stream words, %d written) at region %d, %s: written tagged",
                  c.name, c.stream, c.words, c.region, gap ? "source with gaps" : "no gaps");
    }
  }

  // LKOUT of tagged and public words with the key store refusing words
  for (int stall : {0, 50, 90}) {
    for (int words : {1, 8, 16, 18, 31}) {
      const int region = words == 31 ? 2 : 28;
      const mpz_class value = random_bits(rng, 256 * words);
      bench.write_value(region * kRegion, value, words, uint32_t(rng()));
      bench.wait_idle();
      bench.drop_responses();
      bench.sunk().clear();
      bench.key_sink(stall);
      Insn in;
      in.op = LKOUT;
      in.a = region;
      in.words = words;
      const int flags = bench.run(in);
      const std::vector<KeyWord>& out = bench.sunk();
      bool lasts = !out.empty() && out.back().last;
      for (size_t i = 0; i + 1 < out.size(); i++) lasts = lasts && !out[i].last;
      const bool ok = flags == 0 && int(out.size()) == words && words_value(out, words) == value
                   && lasts && bench.last_response_at() > out.back().at;
      tally.check(ok, "LKOUT of %d words from region %d, sink refusing %d%%: %zu words sent", words,
                  region, stall, out.size());
    }
  }
  bench.key_sink(0);

  // LREL clears the tags of its span only and keeps the words
  for (const auto& span : {std::pair<int, int>{40, 16}, {30, 12}, {10, 1}, {2, 31}}) {
    const int addr = span.first * kRegion;
    const mpz_class value = random_bits(rng, 256 * 32);
    bench.write_value(addr, value, std::min(32, span.second + 1), 0xffffffffu);
    Insn in;
    in.op = LREL;
    in.d = span.first;
    in.words = span.second;
    const bool ok = bench.run(in) == 0
                 && bench.read_value(addr, span.second)
                        == (value & ((mpz_class(1) << (256 * span.second)) - 1))
                 && check.tags_all(addr, span.second, false)
                 && (span.second == 31 || check.tags_all(addr + span.second, 1, true));
    tally.check(ok, "LREL of %d words at region %d: tags clear, words kept", span.second,
                span.first);
  }

  // The tags of a key follow it through a copy until LREL.
  {
    const std::vector<KeyWord> words = key_words(rng, 4);
    bench.key_source(words, 0);
    Insn key{LKEY, 0, 0, 0, 44, 4};
    Insn copy{LCOPY, 0, 44, 0, 46, 4};
    Insn rel{LREL, 0, 0, 0, 46, 4};
    bool ok = bench.run(key) == 0 && bench.run(copy) == 0 && check.tags_all(46 * kRegion, 4, true);
    ok = ok && bench.run(rel) == 0 && check.tags_all(46 * kRegion, 4, false)
      && check.tags_all(44 * kRegion, 4, true)
      && bench.read_value(46 * kRegion, 4) == words_value(words, 4);
    tally.check(ok, "LKEY tags, LCOPY keeps them, LREL clears only its span");
  }

  // Key words beside a product in flight, which takes both banks for its
  // fetches and result.
  {
    const int s = 16;
    const int n = 4;
    const mpz_class m = odd_modulus(rng, s);
    bool ok = load_context(bench, 0, 0, m, s);
    const mpz_class a = random_bits(rng, 64 * s) % m;
    const mpz_class b = random_bits(rng, 64 * s) % m;
    bench.write_value(2 * kRegion, a, n);
    bench.write_value(34 * kRegion, b, n);
    const std::vector<KeyWord> words = key_words(rng, 16);
    bench.key_source(words, 0);
    ok = ok && bench.issue({LMUL, 0, 2, 34, 36, n, s}) && bench.issue({LKEY, 0, 0, 0, 40, 16})
      && bench.issue({LGRP, 0, 5, 2, 8, 16});
    ok = ok && bench.wait_idle() && bench.response(LMUL) == 0 && bench.response(LKEY) == 0
      && bench.response(LGRP) == 0;
    ok = ok && bench.read_value(36 * kRegion, n) == montgomery(a, b, m, s)
      && bench.read_value(40 * kRegion, 16) == words_value(words, 16)
      && bench.read_value(8 * kRegion, 16) == group_constant(openssl_prime("modp_4096"), 2, 16);
    tally.check(ok, "LKEY and LGRP beside a product in flight: all three correct");
  }

  // Random key operations and copies issued back to back, against a shadow of
  // every word and tag of bnmem, with gaps on both key streams.
  {
    const char* names[] = {"ffdhe2048", "ffdhe3072", "ffdhe4096", "modp_2048", "modp_3072",
                           "modp_4096"};
    mpz_class primes[6];
    for (int g = 0; g < 6; g++) primes[g] = openssl_prime(names[g]);
    std::vector<mpz_class> value(512);
    std::vector<bool> tag(512);
    for (int w = 0; w < 512; w++) {
      value[w] = random_bits(rng, 256);
      tag[w] = rng() & 1;
      bench.write_word(w, value[w], tag[w]);
    }
    bench.wait_idle();
    bench.drop_responses();
    bench.sunk().clear();
    bench.key_sink(30);
    std::vector<mpz_class> expected_out;
    std::vector<int> ops;
    bool ok = true;
    for (int i = 0; i < 120 && ok; i++) {
      const int pick = int(rng() % 5);
      const int n = 1 + int(rng() % 31);
      const int region = int(rng() % ((512 - n) / kRegion + 1));
      const int base = region * kRegion;
      Insn in;
      in.words = n;
      in.d = region;
      switch (pick) {
        case 0: {
          const int g = int(rng() % 6), select = int(rng() % 4);
          in.op = LGRP;
          in.a = g;
          in.b = select;
          const mpz_class c = group_constant(primes[g], select, n);
          for (int j = 0; j < n; j++) {
            value[base + j] = word_of(c, j);
            tag[base + j] = false;
          }
          break;
        }
        case 1: {
          const int length = 1 + int(rng() % 40);
          const std::vector<KeyWord> words = key_words(rng, length);
          bench.key_source(words, 30);
          in.op = LKEY;
          for (int j = 0; j < n; j++) {
            value[base + j] = j < length ? words[j].data : mpz_class(0);
            tag[base + j] = true;
          }
          break;
        }
        case 2:
          in.op = LKOUT;
          in.a = region;
          in.d = 20;
          for (int j = 0; j < n; j++) expected_out.push_back(value[base + j]);
          break;
        case 3:
          in.op = LREL;
          for (int j = 0; j < n; j++) tag[base + j] = false;
          break;
        default: {
          // a copy to a span that does not meet its source
          const int to = int(rng() % ((512 - n) / kRegion + 1));
          if (std::abs(to - region) * kRegion < n) {
            in.op = LREL;
            for (int j = 0; j < n; j++) tag[base + j] = false;
            break;
          }
          in.op = LCOPY;
          in.a = region;
          in.d = to;
          bool secret = false;
          for (int j = 0; j < n; j++) secret = secret || tag[base + j];
          for (int j = 0; j < n; j++) {
            value[to * kRegion + j] = value[base + j];
            tag[to * kRegion + j] = secret;
          }
          break;
        }
      }
      ops.push_back(in.op);
      ok = bench.issue(in);
    }
    ok = ok && bench.wait_idle();
    for (int op : ops) ok = ok && bench.response(op) == 0;
    int wrong_words = 0, wrong_tags = 0;
    for (int w = 0; w < 512; w++) {
      mpz_class got;
      bool secret = false;
      bench.read_word(w, got, secret);
      wrong_words += got != value[w];
      wrong_tags += secret != tag[w];
    }
    const std::vector<KeyWord>& out = bench.sunk();
    int wrong_out = int(out.size()) != int(expected_out.size());
    for (size_t j = 0; j < std::min(out.size(), expected_out.size()); j++) {
      wrong_out += out[j].data != expected_out[j];
    }
    tally.check(ok && wrong_words == 0 && wrong_tags == 0 && wrong_out == 0
                && bench.source_left() == 0,
                "120 random key operations and copies: %d words, %d tags and %d sent words wrong",
                wrong_words, wrong_tags, wrong_out);
    bench.key_sink(0);
  }

  // A key operation waits for a product whose result meets its span beyond
  // the three regions that the other operations check, and never for its
  // group and selector fields.
  {
    const int s = 16;
    const int n = 4;
    const mpz_class m = odd_modulus(rng, s);
    bool ok = load_context(bench, 0, 0, m, s);
    const mpz_class a = random_bits(rng, 64 * s) % m;
    const mpz_class b = random_bits(rng, 64 * s) % m;
    bench.write_value(12 * kRegion, a, n);
    bench.write_value(14 * kRegion, b, n);
    bench.wait_idle();
    bench.drop_responses();
    bench.hold_multiplier(true);
    const std::vector<KeyWord> words = key_words(rng, 31);
    bench.key_source(words, 0);
    ok = ok && bench.issue({LMUL, 0, 12, 14, 43, n, s}) && bench.issue({LKEY, 0, 0, 0, 40, 31});
    bench.steps(100);
    ok = ok && bench.source_left() == 31 && bench.response(LMUL) == 0 && bench.responses_left() == 0;
    bench.hold_multiplier(false);
    ok = ok && bench.wait_idle() && bench.response(LKEY) == 0
      && bench.read_value(40 * kRegion, 31) == words_value(words, 31);
    tally.check(ok, "LKEY of 31 words waits for a product writing its words 24 to 27");

    bench.hold_multiplier(true);
    ok = bench.issue({LMUL, 0, 12, 14, 2, n, s}) && bench.issue({LGRP, 0, 2, 3, 40, 16});
    for (int i = 0; i < 200 && bench.responses_left() < 2; i++) bench.step();
    bench.top()->eval();
    ok = ok && bench.response(LMUL) == 0 && bench.response(LGRP) == 0 && bench.top()->lm_valid_o;
    bench.hold_multiplier(false);
    ok = ok && bench.wait_idle()
      && bench.read_value(2 * kRegion, n) == montgomery(a, b, m, s)
      && bench.read_value(40 * kRegion, 16) == group_constant(openssl_prime("ffdhe4096"), 3, 16);
    tally.check(ok, "LGRP of group 2 runs beside a held product writing region 2");
  }

  // A flush drops a key stream in progress: neither side moves a word while
  // it is high, nothing answers, and the unit runs on.
  for (int held : {1, 6}) {
    // LKEY whose source stops after five words
    mark(40, 16);
    bench.wait_idle();
    bench.drop_responses();
    std::vector<KeyWord> words = key_words(rng, 16);
    bench.key_source(std::vector<KeyWord>(words.begin(), words.begin() + 5), 0);
    bool ok = bench.issue({LKEY, 0, 0, 0, 40, 16});
    bench.steps(30);
    ok = ok && bench.source_left() == 0 && bench.responses_left() == 0;
    bench.key_source({words[5]}, 0);
    bench.top()->flush_i = 1;
    bench.top()->eval();
    ok = ok && !bench.top()->ks_ready_o;
    bench.step();
    bench.drop_source();
    bench.steps(held - 1);
    bench.top()->flush_i = 0;
    ok = ok && bench.wait_idle() && bench.responses_left() == 0;
    ok = ok && bench.read_value(40 * kRegion, 5) == words_value(words, 5) && marked(40, 5, 11);
    // the next key is taken whole
    words = key_words(rng, 16);
    bench.key_source(words, 20);
    ok = ok && bench.run({LKEY, 0, 0, 0, 40, 16}) == 0
      && bench.read_value(40 * kRegion, 16) == words_value(words, 16);
    tally.check(ok, "flush of LKEY after 5 of 16 words, %s: dropped, the next LKEY whole",
                held == 1 ? "one cycle" : "held");

    // LKOUT whose sink stops after three words
    const mpz_class value = random_bits(rng, 256 * 12);
    bench.write_value(20 * kRegion, value, 12);
    bench.wait_idle();
    bench.drop_responses();
    bench.sunk().clear();
    ok = bench.issue({LKOUT, 0, 20, 0, 0, 12});
    for (int i = 0; i < 200 && bench.sunk().size() < 3; i++) bench.step();
    bench.hold_sink(true);
    bench.steps(20);
    bench.top()->eval();
    ok = ok && bench.sunk().size() == 3 && bench.top()->kout_valid_o;
    bench.top()->flush_i = 1;
    bench.top()->eval();
    ok = ok && !bench.top()->kout_valid_o;
    bench.hold_sink(false);
    bench.steps(held);
    bench.top()->flush_i = 0;
    ok = ok && bench.wait_idle() && bench.responses_left() == 0 && bench.sunk().size() == 3;
    bench.sunk().clear();
    ok = ok && bench.run({LKOUT, 0, 20, 0, 0, 12}) == 0 && bench.sunk().size() == 12
      && words_value(bench.sunk(), 12) == value;
    tally.check(ok, "flush of LKOUT after 3 of 12 words, %s: dropped, the next LKOUT whole",
                held == 1 ? "one cycle" : "held");
  }

  // LGRP and LREL in progress finish under a flush, as the streams of
  // lzp_bn_exec do.
  {
    bench.wait_idle();
    bench.drop_responses();
    const mpz_class p = openssl_prime("ffdhe3072");
    bool ok = bench.issue({LGRP, 0, 1, 1, 40, 12});
    bench.step();
    ok = ok && bench.started();
    bench.top()->flush_i = 1;
    bench.steps(4);
    bench.top()->flush_i = 0;
    ok = ok && bench.wait_idle() && bench.response(LGRP) == 0
      && bench.read_value(40 * kRegion, 12) == group_constant(p, 1, 12);
    tally.check(ok, "flush after the start of LGRP: finishes");
  }

  tally.check(bench.mul().b_mismatches == 0, "every chunk of B fed alike in every row (%d differ)",
              bench.mul().b_mismatches);
  tally.check(bench.mul().errors == 0, "multiplier model saw invertible moduli");
  tally.check(!context->gotError(), "no assertion failed");

  bench.top()->final();
  return tally.finish("bn");
}
