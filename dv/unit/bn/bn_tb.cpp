// =============================================================================
// bn_tb.cpp : long-integer unit against GMP
// =============================================================================

#include <gmpxx.h>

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
  LCUR, LWSEL, LBIT, LMODLD, LMUL, LSQR, LMULW, LPMUL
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

// =============================================================================
// Model of the multiplier's long mode
// =============================================================================

struct Fetch {
  uint64_t due;
  bool     a;
  int      index;
};

struct Product {
  int  id;
  int  ctx;
  bool plain;
  bool secret;
};

class MulModel {
 public:
  int       words[2] = {4, 4};
  uint64_t  n0inv[2] = {0, 0};
  mpz_class modulus[2];
  mpz_class chunks[2][16];
  int       modulus_chunks[2] = {0, 0};
  bool      feed_secret = false;
  int       errors = 0;

  void accept(int op, int ctx, int id, int w, int chunk, bool secret, const mpz_class& data) {
    if (op == LM_CONTEXT) {
      words[ctx] = w;
      n0inv[ctx] = uint64_t(mpz_class(data & mpz_class("18446744073709551615")).get_ui());
      modulus_chunks[ctx] = 0;
      for (auto& c : chunks[ctx]) c = 0;
    } else if (op == LM_MODULUS) {
      chunks[ctx][chunk] = data;
      modulus_chunks[ctx]++;
    } else {
      queue_.push_back({id, ctx, op == LM_PLAIN, secret});
    }
  }

  // inputs of the cycle to come
  void drive(Vbn_tb_top* top, uint64_t now) {
    top->lm_fetch_a_i = 0;
    top->lm_fetch_b_i = 0;
    top->lm_rsp_valid_i = 0;
    if (!busy_ && !queue_.empty()) start(now);
    if (busy_ && row_ < int(rows_.size())) {
      const Row& r = rows_[row_];
      if (r.b >= 0) {
        top->lm_fetch_b_i = 1;
        top->lm_fetch_id_i = job_.id;
        top->lm_fetch_b_chunk_i = r.b;
        fetches_.push_back({now + 2, false, r.b});
        if (r.a >= 0) {
          top->lm_fetch_a_i = 1;
          top->lm_fetch_a_word_i = r.a;
          fetches_.push_back({now + 2, true, r.a});
        }
      }
      row_++;
    } else if (busy_ && fetches_.empty() && out_ < int(out_chunks_.size())) {
      top->lm_rsp_valid_i = 1;
      top->lm_rsp_id_i = job_.id;
      top->lm_rsp_chunk_i = out_;
      top->lm_rsp_last_i = out_ == int(out_chunks_.size()) - 1;
      top->lm_rsp_secret_i = secret_;
      put(top->lm_rsp_data_i, out_chunks_[out_]);
      out_++;
      if (out_ == int(out_chunks_.size())) busy_ = false;
    }
  }

  // outputs of the cycle, before its edge
  void sample(Vbn_tb_top* top, uint64_t now) {
    while (!fetches_.empty() && fetches_.front().due == now) {
      const Fetch f = fetches_.front();
      fetches_.pop_front();
      if (f.a) {
        a_[f.index] = mpz_class(std::to_string(top->lm_feed_a_o));
        secret_ = secret_ || top->lm_feed_a_secret_o;
      } else {
        b_[f.index] = get(top->lm_feed_b_o);
        secret_ = secret_ || top->lm_feed_b_secret_o;
      }
    }
    if (busy_ && row_ == int(rows_.size()) && fetches_.empty() && out_chunks_.empty()) finish();
  }

  bool idle() const { return !busy_ && queue_.empty(); }

 private:
  struct Row {
    int b;
    int a;
  };

  void start(uint64_t) {
    job_ = queue_.front();
    queue_.pop_front();
    busy_ = true;
    secret_ = job_.secret;
    rows_.clear();
    row_ = 0;
    out_ = 0;
    out_chunks_.clear();
    const int s = words[job_.ctx];
    const int n = (s + 3) / 4;
    for (int i = 0; i < s; i++) {
      for (int c = 0; c < n; c++) {
        rows_.push_back({c, c == 0 ? i : -1});
        rows_.push_back({-1, -1});
      }
    }
    for (auto& v : a_) v = 0;
    for (auto& v : b_) v = 0;
  }

  void finish() {
    const int s = words[job_.ctx];
    const int n = (s + 3) / 4;
    mpz_class a = 0, b = 0, m = 0;
    for (int i = s - 1; i >= 0; i--) a = (a << 64) | a_[i];
    for (int c = n - 1; c >= 0; c--) b = (b << 256) | b_[c];
    for (int c = n - 1; c >= 0; c--) m = (m << 256) | chunks[job_.ctx][c];
    const mpz_class mask = (mpz_class(1) << (64 * s)) - 1;
    b &= mask;
    m &= mask;
    mpz_class r = mpz_class(1) << (64 * s);
    mpz_class rinv;
    mpz_class result = 0;
    if (mpz_invert(rinv.get_mpz_t(), r.get_mpz_t(), m.get_mpz_t()) != 0) {
      result = (a * b % m) * rinv % m;
    } else {
      errors++;
    }
    for (int c = 0; c < n; c++) out_chunks_.push_back(word_of(result, c));
  }

  std::deque<Product> queue_;
  std::deque<Fetch>   fetches_;
  std::vector<Row>    rows_;
  std::vector<mpz_class> out_chunks_;
  Product   job_ = {};
  bool      busy_ = false;
  bool      secret_ = false;
  int       row_ = 0;
  int       out_ = 0;
  mpz_class a_[64];
  mpz_class b_[16];
};

// =============================================================================
// Bench
// =============================================================================

struct Response {
  int op;
  int flags;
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
    top_->lm_ready_i = 1;
    clock_.reset_by([&] { step(); }, 4, 2);
    responses_.clear();
    // outputs before the first edge in reset are not yet defined
    error_seen_ = false;
  }

  // one cycle with the models on both sides
  void step() {
    mul_.drive(top_.get(), now_);
    top_->eval();
    mul_.sample(top_.get(), now_);
    if (top_->lm_valid_o && top_->lm_ready_i) {
      mul_.accept(top_->lm_op_o, top_->lm_ctx_o, top_->lm_id_o, top_->lm_words_o,
                  top_->lm_chunk_o, top_->lm_secret_o, get(top_->lm_data_o));
    }
    if (top_->rsp_valid_o) responses_.push_back({top_->rsp_op_o, top_->rsp_flags_o});
    if (top_->dma_rsp_valid_o) {
      dma_data_ = get(top_->dma_rsp_data_o);
      dma_secret_ = top_->dma_rsp_secret_o;
    }
    if (top_->error_o) error_seen_ = true;
    req_fired_ = top_->req_valid_i && top_->req_ready_o;
    dma_fired_ = top_->dma_valid_i && top_->dma_ready_o;
    clock_.tick();
    now_++;
  }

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

  // one lookup, answered by the response valid within four cycles
  bool span_secret(int addr, int words) {
    top_->span_valid_i = 1;
    top_->span_addr_i = addr;
    top_->span_words_i = words;
    step();
    top_->span_valid_i = 0;
    for (int wait = 0; wait < 4; wait++) {
      top_->eval();
      if (top_->span_rsp_valid_o) {
        const bool secret = top_->span_secret_o;
        step();
        return secret;
      }
      step();
    }
    return true;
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

  bool issue(const Insn& in) {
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

  bool error_seen() const { return error_seen_; }
  uint64_t now() const { return now_; }

 private:
  std::unique_ptr<Vbn_tb_top> top_;
  Clock<Vbn_tb_top>           clock_;
  MulModel                    mul_;
  std::deque<Response>        responses_;
  uint64_t                    now_ = 0;
  mpz_class                   dma_data_;
  bool                        dma_secret_ = false;
  bool                        req_fired_ = false;
  bool                        dma_fired_ = false;
  bool                        error_seen_ = false;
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
    bool span_ok = true;
    for (int i = 0; i < 64; i++) {
      const int addr = int(rng() % 480);
      const int words = 1 + int(rng() % 24);
      bool expected = false;
      for (int j = 0; j < words; j++) expected = expected || tags[addr + j];
      span_ok = span_ok && bench.span_secret(addr, words) == expected;
    }
    tally.check(span_ok, "span tag query");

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

  tally.check(!bench.error_seen(), "no product operand lost its bank");
  tally.check(bench.mul().errors == 0, "multiplier model saw invertible moduli");

  bench.top()->final();
  return tally.finish("bn");
}
