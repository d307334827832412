// =============================================================================
// tb_gfpmul_long.cpp : testbench of the long mode of lzp_gfpmul against GMP
// =============================================================================

#include <gmpxx.h>

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_gfpmul_long.h"
#include "lzp_harness.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kWordBits    = 64;
constexpr int kChunkWords  = 4;
constexpr int kMaxWords    = 64;
constexpr int kHalfWords   = 32;
constexpr int kFeedLatency = 2;
constexpr int kOpMul       = 0;
constexpr int kOpPlain     = 1;
constexpr int kOpContext   = 2;
constexpr int kOpModulus   = 3;
constexpr int kIds         = 4;
constexpr uint64_t kTimeout = 20000;

using Words = std::vector<uint64_t>;

int chunks_of(int words) { return (words + kChunkWords - 1) / kChunkWords; }

// C(s) of the specification
int occupancy_limit(int words) { return 2 * words * chunks_of(words); }

std::mt19937_64 g_rng;

// =============================================================================
// Big numbers
// =============================================================================

Words to_words(const mpz_class& value, int count) {
  Words words(count, 0);
  mpz_class rest = value;
  for (int i = 0; i < count; i++) {
    mpz_class low = rest & mpz_class("0xffffffffffffffff");
    words[i] = mpz_get_ui(low.get_mpz_t());
    rest >>= kWordBits;
  }
  return words;
}

mpz_class from_words(const Words& words) {
  mpz_class value = 0;
  for (int i = static_cast<int>(words.size()) - 1; i >= 0; i--) {
    value <<= kWordBits;
    value += mpz_class(static_cast<unsigned long>(words[i]));
  }
  return value;
}

mpz_class random_bits(int bits) {
  mpz_class value = 0;
  for (int i = 0; i < (bits + kWordBits - 1) / kWordBits; i++) {
    value <<= kWordBits;
    value += mpz_class(static_cast<unsigned long>(g_rng()));
  }
  mpz_class mask = (mpz_class(1) << bits) - 1;
  return value & mask;
}

mpz_class random_below(const mpz_class& limit) {
  mpz_class value = random_bits(static_cast<int>(mpz_sizeinbase(limit.get_mpz_t(), 2)) + 64);
  return value % limit;
}

// odd modulus of s words, its top word full when top_bit is set
mpz_class random_modulus(int words, bool top_bit) {
  int bits = kWordBits * words;
  if (!top_bit) bits -= static_cast<int>(g_rng() % (kWordBits - 1)) + 1;
  mpz_class value = random_bits(bits);
  value |= mpz_class(1) << (bits - 1);
  value |= 1;
  return value;
}

uint64_t n0inv(const mpz_class& modulus) {
  uint64_t m0 = to_words(modulus, 1)[0];
  uint64_t inv = m0;
  for (int i = 0; i < 6; i++) inv *= 2 - m0 * inv;
  return 0 - inv;
}

mpz_class montgomery(const mpz_class& a, const mpz_class& b, const mpz_class& modulus, int words) {
  mpz_class radix = mpz_class(1) << (kWordBits * words);
  mpz_class inverse;
  mpz_invert(inverse.get_mpz_t(), radix.get_mpz_t(), modulus.get_mpz_t());
  return (a * b % modulus) * inverse % modulus;
}

template <std::size_t N>
void put_words(VlWide<N>& port, const uint64_t* words, int count) {
  for (int i = 0; i < count; i++) {
    port[2 * i] = static_cast<uint32_t>(words[i]);
    port[2 * i + 1] = static_cast<uint32_t>(words[i] >> 32);
  }
}

template <std::size_t N>
Words get_words(const VlWide<N>& port, int count) {
  Words words(count);
  for (int i = 0; i < count; i++) {
    words[i] = (static_cast<uint64_t>(port[2 * i + 1]) << 32) | port[2 * i];
  }
  return words;
}

// =============================================================================
// Harness
// =============================================================================

struct Product {
  int ctx = 0;
  int id = 0;
  bool plain = false;
  int words = 0;
  Words a;
  Words b;
  bool a_secret = false;
  bool b_secret = false;
  bool secret = false;
  mpz_class expected;
  Words result;
  int chunks_seen = 0;
  uint64_t accepted = 0;
  uint64_t first_chunk = 0;
  uint64_t finished = 0;
  std::string what;
};

struct Context {
  int words = 4;
  mpz_class modulus = 0;
  bool secret = false;
};

struct Feed {
  uint64_t due;
  Words data;
  bool secret;
};

class Harness {
 public:
  Harness(VerilatedContext* context, lzp_tb::Tally& tally)
      : top_(new Vtb_gfpmul_long(context)), clock_(top_.get(), context), tally_(tally) {}
  ~Harness() { top_->final(); }

  int failed() const { return tally_.failed(); }
  uint64_t cycle() const { return clock_.cycle(); }
  size_t in_flight() const { return live_.size(); }
  const Context& context(int ctx) const { return contexts_[ctx]; }
  const std::vector<Product>& done() const { return done_; }
  void clear_done() { done_.clear(); }

  void check(bool ok, const std::string& what) {
    tally_.check(ok, "cycle %llu: %s", (unsigned long long)clock_.cycle(), what.c_str());
  }

  void reset() {
    live_.clear();
    feeds_a_.clear();
    feeds_b_.clear();
    top_->req_valid_i = 0;
    top_->scrub_i = 0;
    clock_.reset(4, 1, [&] { observe(); });
  }

  // one clock cycle with the feeds that are due
  void step() {
    drive_feeds();
    clock_.tick();
    observe();
    top_->req_valid_i = 0;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  // Raises the scrub for one cycle, waits until it has cleared the long mode
  // and returns the cycles it took.
  int scrub() {
    top_->scrub_i = 1;
    step();
    top_->scrub_i = 0;
    int cycles = 1;
    while (top_->scrub_busy_o && cycles < 40 * kTimeout) {
      step();
      ++cycles;
    }
    check(!top_->scrub_busy_o, "scrub never ended");
    check(top_->scrubbed_o, "scrub left a context, modulus or accumulator word set");
    return cycles;
  }

  void drain() {
    uint64_t start = cycle();
    while (!live_.empty() && cycle() - start < 40 * kTimeout) step();
    check(live_.empty(), "products never answered");
    live_.clear();
  }

  // Offers one command this cycle and returns true when it was taken.
  bool offer(int op, int ctx, int id, int words, int chunk, bool secret, const Words& data) {
    top_->req_valid_i = 1;
    top_->req_op_i = op;
    top_->req_ctx_i = ctx;
    top_->req_id_i = id;
    top_->req_words_i = words;
    top_->req_chunk_i = chunk;
    top_->req_secret_i = secret;
    put_words(top_->req_data_i, data.data(), kChunkWords);
    top_->eval();
    bool taken = top_->req_ready_o;
    step();
    return taken;
  }

  bool command(int op, int ctx, int id, int words, int chunk, bool secret, const Words& data) {
    uint64_t start = cycle();
    while (!offer(op, ctx, id, words, chunk, secret, data)) {
      if (cycle() - start > kTimeout) {
        check(false, "command never taken");
        return false;
      }
    }
    return true;
  }

  // context length, -m^-1 and the modulus chunks, with junk above the length
  void load_context(int ctx, const mpz_class& modulus, int words, bool secret,
                    int secret_chunk = -1) {
    Words n0(kChunkWords, 0);
    n0[0] = n0inv(modulus);
    for (int i = 1; i < kChunkWords; i++) n0[i] = g_rng();
    command(kOpContext, ctx, 0, words, 0, secret, n0);
    Words all = to_words(modulus, chunks_of(words) * kChunkWords);
    for (int w = words; w < static_cast<int>(all.size()); w++) all[w] = g_rng();
    for (int c = 0; c < chunks_of(words); c++) {
      Words chunk(all.begin() + c * kChunkWords, all.begin() + (c + 1) * kChunkWords);
      command(kOpModulus, ctx, 0, g_rng() & 0x7f, c, c == secret_chunk, chunk);
    }
    contexts_[ctx].words = words;
    contexts_[ctx].modulus = modulus;
    contexts_[ctx].secret = secret || (secret_chunk >= 0 && secret_chunk < chunks_of(words));
  }

  // Offers a product this cycle; true when it was taken.
  bool offer_product(int ctx, int id, bool plain, const mpz_class& a, const mpz_class& b,
                     bool cmd_secret, bool a_secret, bool b_secret, const std::string& what) {
    const Context& context = contexts_[ctx];
    int words = context.words;
    Product product;
    product.ctx = ctx;
    product.id = id;
    product.plain = plain;
    product.words = words;
    product.a = to_words(a, words);
    product.b = to_words(b, chunks_of(words) * kChunkWords);
    for (int w = words; w < static_cast<int>(product.b.size()); w++) product.b[w] = g_rng();
    product.a_secret = a_secret;
    product.b_secret = b_secret;
    product.secret = cmd_secret || a_secret || b_secret || context.secret;
    product.expected = plain ? mpz_class(a * b) : montgomery(a, b, context.modulus, words);
    product.what = what;
    product.accepted = cycle();
    Words junk(kChunkWords);
    for (auto& word : junk) word = g_rng();
    if (!offer(plain ? kOpPlain : kOpMul, ctx, id, g_rng() & 0x7f, g_rng() & 0xf, cmd_secret,
               junk)) {
      return false;
    }
    check(live_.count(key(ctx, id)) == 0, "product id reused while in flight");
    live_[key(ctx, id)] = product;
    return true;
  }

  void product(int ctx, int id, bool plain, const mpz_class& a, const mpz_class& b,
               const std::string& what, bool cmd_secret = false, bool a_secret = false,
               bool b_secret = false) {
    uint64_t start = cycle();
    while (!offer_product(ctx, id, plain, a, b, cmd_secret, a_secret, b_secret, what)) {
      if (cycle() - start > 4 * kTimeout) {
        check(false, "product never taken: " + what);
        return;
      }
    }
  }

  bool live(int ctx, int id) const { return live_.count(key(ctx, id)) != 0; }

 private:
  static int key(int ctx, int id) { return ctx * kIds + id; }

  void drive_feeds() {
    Words junk(kChunkWords);
    for (auto& word : junk) word = g_rng();
    top_->feed_a_i = junk[0];
    top_->feed_a_secret_i = g_rng() & 1;
    put_words(top_->feed_b_i, junk.data(), kChunkWords);
    top_->feed_b_secret_i = g_rng() & 1;
    if (!feeds_a_.empty() && feeds_a_.front().due == cycle()) {
      top_->feed_a_i = feeds_a_.front().data[0];
      top_->feed_a_secret_i = feeds_a_.front().secret;
      feeds_a_.pop_front();
    }
    if (!feeds_b_.empty() && feeds_b_.front().due == cycle()) {
      put_words(top_->feed_b_i, feeds_b_.front().data.data(), kChunkWords);
      top_->feed_b_secret_i = feeds_b_.front().secret;
      feeds_b_.pop_front();
    }
    check(feeds_a_.empty() || feeds_a_.front().due > cycle(), "A feed missed its cycle");
    check(feeds_b_.empty() || feeds_b_.front().due > cycle(), "B feed missed its cycle");
  }

  // The data of a fetch seen now is driven in the cycle FeedLatency later.
  void observe() {
    uint64_t due = cycle() + kFeedLatency;
    if (top_->fetch_a_o || top_->fetch_b_o) {
      auto found = live_.find(key(top_->fetch_ctx_o, top_->fetch_id_o));
      if (found == live_.end()) {
        check(false, "fetch for no product in flight");
      } else {
        Product& product = found->second;
        if (top_->fetch_a_o) {
          int word = top_->fetch_a_word_o;
          check(word < product.words, "A fetch past the length: " + product.what);
          feeds_a_.push_back({due, {word < product.words ? product.a[word] : 0}, product.a_secret});
        }
        if (top_->fetch_b_o) {
          int chunk = top_->fetch_b_chunk_o;
          check(chunk < chunks_of(product.words), "B fetch past the length: " + product.what);
          Words data(kChunkWords, 0);
          for (int k = 0; k < kChunkWords && chunk < chunks_of(product.words); k++) {
            data[k] = product.b[chunk * kChunkWords + k];
          }
          feeds_b_.push_back({due, data, product.b_secret});
        }
      }
    }

    if (top_->rsp_valid_o) {
      auto found = live_.find(key(top_->rsp_ctx_o, top_->rsp_id_o));
      if (found == live_.end()) {
        check(false, "result chunk for no product in flight");
        return;
      }
      Product& product = found->second;
      int chunk = top_->rsp_chunk_o;
      check(chunk == product.chunks_seen, "result chunks out of order: " + product.what);
      if (product.chunks_seen == 0) product.first_chunk = cycle();
      Words data = get_words(top_->rsp_data_o, kChunkWords);
      product.result.insert(product.result.end(), data.begin(), data.end());
      product.chunks_seen++;
      check(top_->rsp_secret_o == product.secret, "result tag: " + product.what);
      int chunks = chunks_of(product.words) * (product.plain ? 2 : 1);
      bool last = product.chunks_seen == chunks;
      check(top_->rsp_last_o == last, "last flag: " + product.what);
      if (top_->rsp_last_o || product.chunks_seen >= chunks) {
        mpz_class got = from_words(product.result);
        bool ok = got == product.expected;
        if (!ok && tally_.failed() < 8) {
          std::printf("  %s s %d ctx %d id %d\n  got      %s\n  expected %s\n",
                      product.what.c_str(), product.words, product.ctx, product.id,
                      got.get_str(16).c_str(), product.expected.get_str(16).c_str());
        }
        check(ok, "result: " + product.what);
        product.finished = cycle();
        done_.push_back(product);
        live_.erase(found);
      }
    }
  }

  std::unique_ptr<Vtb_gfpmul_long> top_;
  lzp_tb::Clock<Vtb_gfpmul_long> clock_;
  lzp_tb::Tally& tally_;
  Context contexts_[2];
  std::map<int, Product> live_;
  std::deque<Feed> feeds_a_;
  std::deque<Feed> feeds_b_;
  std::vector<Product> done_;
};

// =============================================================================
// Cases
// =============================================================================

// operands of one case: random, or the edge values 0, 1 and m - 1
mpz_class operand(const mpz_class& modulus, int pick) {
  switch (pick) {
    case 0: return 0;
    case 1: return 1;
    case 2: return modulus - 1;
    default: return random_below(modulus);
  }
}

// Every length in both contexts, products of the two contexts mixed.
void test_lengths(Harness& tb) {
  for (int words = 4; words <= kMaxWords; words++) {
    int before = tb.failed();
    bool two = words <= kHalfWords;
    mpz_class first = random_modulus(words, words % 2 == 0);
    tb.load_context(0, first, words, false);
    int other = two ? 4 + (words * 7) % (kHalfWords - 3) : 0;
    if (two) tb.load_context(1, random_modulus(other, words % 2 != 0), other, false);

    int id = 0;
    const int picks[][2] = {{3, 3}, {3, 3}, {0, 3}, {1, 3}, {2, 2}, {3, 1}, {2, 3}, {1, 1}};
    for (const auto& pick : picks) {
      tb.product(0, id % kIds, false, operand(first, pick[0]), operand(first, pick[1]),
                 "length " + std::to_string(words));
      id++;
      if (two) {
        const mpz_class& second = tb.context(1).modulus;
        tb.product(1, id % kIds, false, operand(second, pick[0]), operand(second, pick[1]),
                   "length " + std::to_string(other) + " beside " + std::to_string(words));
      }
    }
    tb.drain();
    std::printf("length %2d%s: %s\n", words,
                two ? (" with " + std::to_string(other)).c_str() : "",
                tb.failed() == before ? "ok" : "FAILED");
  }
}

// Plain products n = p * q of every length up to 32 words.
void test_plain(Harness& tb) {
  for (int words = 4; words <= kHalfWords; words++) {
    int before = tb.failed();
    int ctx = words % 2;
    tb.load_context(ctx, random_modulus(words, true), words, false);
    mpz_class top = (mpz_class(1) << (kWordBits * words)) - 1;
    tb.product(ctx, 0, true, top, top, "plain all ones");
    tb.product(ctx, 1, true, random_bits(kWordBits * words), random_bits(kWordBits * words),
               "plain random");
    tb.product(ctx, 2, true, 0, random_bits(kWordBits * words), "plain zero");
    tb.product(ctx, 3, false, random_below(tb.context(ctx).modulus),
               random_below(tb.context(ctx).modulus), "product after plain");
    tb.product(ctx, 0, true, 1, top, "plain one");
    tb.drain();
    std::printf("plain %2d: %s\n", words, tb.failed() == before ? "ok" : "FAILED");
  }
}

// The result tag follows the context, the command and each fed operand.
void test_tags(Harness& tb) {
  int before = tb.failed();
  const int lengths[] = {5, 16, 33};
  for (int words : lengths) {
    for (int source = 0; source < 6; source++) {
      mpz_class modulus = random_modulus(words, true);
      tb.load_context(0, modulus, words, source == 1, source == 2 ? chunks_of(words) - 1 : -1);
      for (int plain = 0; plain < (words <= kHalfWords ? 2 : 1); plain++) {
        tb.product(0, source % kIds, plain != 0, random_below(modulus), random_below(modulus),
                   "tag source " + std::to_string(source), source == 3, source == 4,
                   source == 5);
        tb.drain();
      }
    }
  }
  std::printf("tags from context, modulus chunk, command, A and B: %s\n",
              tb.failed() == before ? "ok" : "FAILED");
}

// Cycles per product between the last result of product ramp - 1 and the
// last one. Results leave in pairs when two products share the multiplier,
// so the count after the ramp is even.
double finish_period(Harness& tb, int count, int ramp) {
  const std::vector<Product>& done = tb.done();
  tb.check(static_cast<int>(done.size()) == count, "stream lost products");
  if (static_cast<int>(done.size()) != count) return 1e9;
  return static_cast<double>(done[count - 1].finished - done[ramp - 1].finished) / (count - ramp);
}

// Back-to-back products of one context, each accepted as soon as it can be.
double run_back_to_back(Harness& tb, int words, int count, int ramp) {
  mpz_class modulus = random_modulus(words, true);
  tb.load_context(0, modulus, words, false);
  tb.clear_done();
  for (int i = 0; i < count; i++) {
    tb.product(0, i % kIds, false, random_below(modulus), random_below(modulus), "back-to-back");
  }
  tb.drain();
  return finish_period(tb, count, ramp);
}

// Two contexts of s = 8, offered in turn, each product taken when it can be.
double run_interleaved(Harness& tb, int words, int count, int ramp) {
  mpz_class moduli[2] = {random_modulus(words, true), random_modulus(words, false)};
  tb.load_context(0, moduli[0], words, false);
  tb.load_context(1, moduli[1], words, false);
  tb.clear_done();
  int issued[2] = {0, 0};
  int turn = 0;
  uint64_t start = tb.cycle();
  while (issued[0] + issued[1] < count && tb.cycle() - start < 100 * kTimeout) {
    int ctx = turn;
    int id = issued[ctx] % kIds;
    if (tb.live(ctx, id)) {
      tb.step();
    } else if (tb.offer_product(ctx, id, false, random_below(moduli[ctx]),
                                random_below(moduli[ctx]), false, false, false, "interleaved")) {
      issued[ctx]++;
    }
    turn ^= 1;
  }
  tb.drain();
  return finish_period(tb, count, ramp);
}

// Squaring chains: each product waits for the result of the one before.
double run_dependent(Harness& tb, int words, int count) {
  mpz_class modulus = random_modulus(words, true);
  tb.load_context(0, modulus, words, false);
  mpz_class value = random_below(modulus);
  uint64_t first = 0;
  uint64_t to_first_chunk = 0;
  for (int i = 0; i < count; i++) {
    tb.clear_done();
    tb.product(0, i % kIds, false, value, value, "dependent");
    if (i == 0) first = tb.cycle();
    tb.drain();
    if (!tb.done().empty()) {
      value = tb.done().back().expected;
      to_first_chunk += tb.done().back().first_chunk - tb.done().back().accepted;
    }
  }
  std::printf("lone product s %d: first result chunk %.2f cycles after the accept\n", words,
              static_cast<double>(to_first_chunk) / count);
  return static_cast<double>(tb.cycle() - first) / count;
}

void test_throughput(Harness& tb, lzp_tb::Tally& tally) {
  const int lengths[] = {16, 32, 64};
  for (int words : lengths) {
    int before = tb.failed();
    int count = words == 64 ? 6 : 12;
    double period = run_back_to_back(tb, words, count, 2);
    int limit = occupancy_limit(words);
    char line[160];
    std::snprintf(line, sizeof line,
                  "back-to-back s %d: %.2f cycles per product, C(s) %d, results %s", words,
                  period, limit, tb.failed() == before ? "ok" : "FAILED");
    tally.record(period <= limit + 1e-9 && tb.failed() == before, line);
  }

  {
    int before = tb.failed();
    double period = run_interleaved(tb, 8, 40, 8);
    int limit = occupancy_limit(8);
    char line[160];
    std::snprintf(line, sizeof line,
                  "two contexts s 8 interleaved: %.2f cycles per product, C(s) %d, results %s",
                  period, limit, tb.failed() == before ? "ok" : "FAILED");
    tally.record(period <= limit + 1e-9 && tb.failed() == before, line);
  }

  // The testbench answers a result on the cycle after its last chunk, so the
  // figure includes the unit's drain and one cycle of the testbench.
  for (int words : lengths) {
    int before = tb.failed();
    double period = run_dependent(tb, words, words == 64 ? 3 : 6);
    int limit = occupancy_limit(words);
    std::printf("dependent s %d: %.2f cycles per product, C(s) %d, drain %.2f, results %s\n",
                words, period, limit, period - limit, tb.failed() == before ? "ok" : "FAILED");
  }
}

// A reset with products in flight leaves nothing behind.
void test_reset(Harness& tb) {
  mpz_class modulus = random_modulus(12, true);
  tb.load_context(0, modulus, 12, false);
  tb.product(0, 0, false, random_below(modulus), random_below(modulus), "cut by reset");
  tb.product(0, 1, false, random_below(modulus), random_below(modulus), "cut by reset");
  tb.idle(50);
  int before = tb.failed();
  tb.reset();
  tb.idle(300);
  tb.load_context(0, modulus, 12, false);
  for (int i = 0; i < 6; i++) {
    tb.product(0, i % kIds, false, random_below(modulus), random_below(modulus), "after reset");
  }
  tb.drain();
  std::printf("reset with products in flight: %s\n", tb.failed() == before ? "ok" : "FAILED");
}

// A scrub raised with products in flight waits for them, clears the long
// mode, and the next job loads its context again.
void test_scrub(Harness& tb) {
  int before = tb.failed();
  mpz_class modulus = random_modulus(64, true);
  tb.load_context(0, modulus, 64, true);
  tb.product(0, 0, false, random_below(modulus), random_below(modulus), "before scrub");
  tb.product(0, 1, false, random_below(modulus), random_below(modulus), "before scrub");
  tb.idle(20);
  int cycles = tb.scrub();
  tb.check(tb.in_flight() == 0, "scrub ended with products in flight");
  tb.drain();

  mpz_class second = random_modulus(12, true);
  tb.load_context(0, second, 12, false);
  for (int i = 0; i < 4; i++) {
    tb.product(0, i % kIds, false, random_below(second), random_below(second), "after scrub");
  }
  tb.drain();
  std::printf("scrub with products in flight: %d cycles, %s\n", cycles, tb.failed() == before ? "ok" : "FAILED");
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  g_rng.seed(0x4c5a51);

  lzp_tb::Tally tally;
  {
    Harness tb(context.get(), tally);
    // +cases=N runs the cases of the set bits of N, in the order below
    uint64_t cases = lzp_tb::plusarg(context.get(), "cases", 0x3f);
    tb.reset();
    if (cases & 0x01) test_tags(tb);
    if (cases & 0x02) test_plain(tb);
    if (cases & 0x04) test_throughput(tb, tally);
    if (cases & 0x08) test_lengths(tb);
    if (cases & 0x10) test_reset(tb);
    if (cases & 0x20) test_scrub(tb);
  }
  return tally.finish("gfpmul-long");
}
