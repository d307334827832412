// =============================================================================
// rand_tb.cpp : entropy unit testbench
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <vector>

#include "Vrand_tb_top.h"
#include "lzp_harness.h"
#include "verilated.h"

namespace {

constexpr int kOperandBytes = 72;
constexpr int kScalarBytes = 80;
constexpr int kFlagError = 3;
constexpr int kOpDraw = 0;
constexpr int kOpField = 1;
constexpr int kOpBlind = 2;
constexpr int kOpWord = 3;
constexpr int kOpLongWord = 4;
constexpr int kOpLongBits = 5;
constexpr int kRegions = 64;
constexpr int kRegionWords = 8;
constexpr int kBnDataWords = 8;
constexpr int kFieldBinary = 0;
constexpr int kFieldPrime = 1;

// ---------------------------------------------------------------------------
// BIGNUM helpers
// ---------------------------------------------------------------------------

struct Bn {
  BIGNUM *v;
  Bn() : v(BN_new()) {}
  Bn(const Bn &o) : v(BN_dup(o.v)) {}
  Bn &operator=(const Bn &o) {
    BN_copy(v, o.v);
    return *this;
  }
  ~Bn() { BN_free(v); }
};

template <typename W>
void put(W &port, const BIGNUM *bn, int bytes) {
  std::vector<uint8_t> b(bytes);
  BN_bn2lebinpad(bn, b.data(), bytes);
  for (int i = 0; i < bytes / 4; i++)
    port[i] = b[4 * i] | (b[4 * i + 1] << 8) | (b[4 * i + 2] << 16) | (uint32_t(b[4 * i + 3]) << 24);
}

template <typename W>
Bn get(const W &port, int bytes) {
  std::vector<uint8_t> b(bytes);
  for (int i = 0; i < bytes / 4; i++)
    for (int j = 0; j < 4; j++) b[4 * i + j] = port[i] >> (8 * j);
  Bn r;
  BN_lebin2bn(b.data(), bytes, r.v);
  return r;
}

int candidates(const BIGNUM *v) {
  int bits = BN_num_bits(v);
  int t = 0;
  while (t < bits && BN_is_bit_set(v, bits - 1 - t)) t++;
  if (t == 0) return 0;
  return t >= 33 ? 1 : (33 + t - 1) / t;
}

// ---------------------------------------------------------------------------
// Reference model of the draw rules
// ---------------------------------------------------------------------------

struct Draw {
  bool found = false;
  Bn value;
  size_t words = 0;
};

// count candidates of bits bits from the stream, accepted by the range rule
// 1 <= c <= bound - 1, or by c != 0 when bound is null
Draw model_draw(const std::deque<uint64_t> &stream, int bits, int count, const BIGNUM *bound) {
  Draw d;
  int words = (bits + 63) / 64;
  for (int c = 0; c < count; c++) {
    Bn cand;
    for (int w = words - 1; w >= 0; w--) {
      BN_lshift(cand.v, cand.v, 64);
      BN_add_word(cand.v, 0);
      Bn word;
      uint64_t x = stream.at(d.words + w);
      uint8_t buf[8];
      for (int i = 0; i < 8; i++) buf[i] = x >> (8 * i);
      BN_lebin2bn(buf, 8, word.v);
      BN_add(cand.v, cand.v, word.v);
    }
    d.words += words;
    BN_mask_bits(cand.v, bits);
    bool ok = !BN_is_zero(cand.v) && (!bound || BN_cmp(cand.v, bound) < 0);
    if (ok && !d.found) {
      d.found = true;
      d.value = cand;
    }
  }
  if (!d.found) BN_zero(d.value.v);
  return d;
}

struct Curve {
  int field = kFieldPrime;
  int m = 0;
  Bn p;
  Bn n;
};

struct Rsp {
  bool error = true;
  bool wen = false;
  bool secret = false;
  bool timeout = false;
  Bn data;
  bool scalar_seen = false;
  int scalar_sel = 0;
  Bn scalar;
  int word_to_scalar = -1;
};

// one request on the bnmem port
struct BnWrite {
  int addr = 0;
  bool write = false;
  bool secret = false;
  std::array<uint32_t, kBnDataWords> data{};

  bool operator==(const BnWrite &o) const {
    return addr == o.addr && write == o.write && secret == o.secret && data == o.data;
  }
};

// the blinding word as bnmem holds it, r in bits [63:0] and zero above
BnWrite blinding_word(int region, uint64_t r) {
  BnWrite w;
  w.addr = region * kRegionWords;
  w.write = true;
  w.data[0] = uint32_t(r);
  w.data[1] = uint32_t(r >> 32);
  return w;
}

// The words of an RN_LBITS draw as bnmem holds them: word i of the draw at
// bits [64i+63:64i] of the area, four to a 256-bit word, zero above the
// last, every word tagged.
std::vector<BnWrite> long_words(int region, const std::vector<uint64_t> &drawn) {
  std::vector<BnWrite> out((drawn.size() + 3) / 4);
  for (size_t g = 0; g < out.size(); g++) {
    out[g].addr = int((region * kRegionWords + g) % 512);
    out[g].write = true;
    out[g].secret = true;
  }
  for (size_t i = 0; i < drawn.size(); i++) {
    out[i / 4].data[2 * (i % 4)] = uint32_t(drawn[i]);
    out[i / 4].data[2 * (i % 4) + 1] = uint32_t(drawn[i] >> 32);
  }
  return out;
}

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------

struct Bench {
  Vrand_tb_top *dut;
  lzp_tb::Clock<Vrand_tb_top> clock;
  std::mt19937_64 rng;
  std::deque<uint64_t> stream;
  size_t consumed = 0;
  int valid_percent = 70;
  uint64_t last_word_cycle = 0;
  int errors = 0;

  // bnmem port, with a generator of its own so that the other cases see the
  // same entropy stream and handshakes as before the port was driven
  std::mt19937_64 ready_rng;
  int ready_percent = 100;
  int imm = 0;
  std::vector<BnWrite> writes;
  bool bn_waiting = false;
  bool bn_cancel = false;
  BnWrite bn_offered;

  Bench(Vrand_tb_top *d, uint64_t seed) : dut(d), clock(d), rng(seed), ready_rng(seed + 1) {}

  void fail(const char *what) {
    if (errors < 20) std::printf("  cycle %llu: %s\n", (unsigned long long)clock.cycle(), what);
    errors++;
  }

  void reset() {
    dut->ent_valid_i = 0;
    dut->req_valid_i = 0;
    dut->rsp_ready_i = 0;
    dut->stop_i = 0;
    dut->timeout_i = 1000;
    dut->bn_ready_i = 1;
    dut->req_imm_i = 0;
    clock.reset(1, 0, [&] {
      if (dut->ent_ready_o) fail("entropy port ready in reset");
    });
  }

  void eval() { clock.eval(); }

  BnWrite bn_request() const {
    BnWrite w;
    w.addr = dut->bn_addr_o;
    w.write = dut->bn_write_o;
    w.secret = dut->bn_secret_o;
    for (int i = 0; i < kBnDataWords; i++) w.data[i] = dut->bn_data_o[i];
    return w;
  }

  // A request refused by bn_ready_i must be offered again unchanged, unless
  // a stop cancelled its draw in that edge, which drops it.
  void watch_bn() {
    BnWrite now = bn_request();
    if (bn_waiting && !(bn_cancel && !dut->bn_valid_o) && (!dut->bn_valid_o || !(now == bn_offered)))
      fail("bnmem request changed before it was taken");
    bn_waiting = dut->bn_valid_o && !dut->bn_ready_i;
    bn_cancel = dut->cancel_o;
    bn_offered = now;
    if (dut->bn_valid_o && dut->bn_ready_i) writes.push_back(now);
  }

  // the entropy source holds a word once offered, until it is taken
  void tick() {
    if (!dut->ent_valid_i && !stream.empty() && int(rng() % 100) < valid_percent) {
      dut->ent_valid_i = 1;
      dut->ent_data_i = stream.front();
    }
    dut->bn_ready_i = int(ready_rng() % 100) < ready_percent;
    clock.eval();
    watch_bn();
    bool taken = dut->ent_valid_i && dut->ent_ready_o;
    clock.tick();
    if (taken) {
      stream.pop_front();
      consumed++;
      last_word_cycle = clock.cycle();
      dut->ent_valid_i = 0;
    }
  }

  void set_curve(const Curve &c) {
    dut->cv_field_i = c.field;
    dut->cv_m_i = c.m;
    dut->cv_p_bits_i = c.field == kFieldBinary ? c.m : BN_num_bits(c.p.v);
    dut->cv_n_bits_i = BN_num_bits(c.n.v);
    dut->cv_candidates_i = candidates(c.n.v);
    dut->cv_field_candidates_i = c.field == kFieldBinary ? 1 : candidates(c.p.v);
  }

  void start(int op, const BIGNUM *a, const BIGNUM *b = nullptr, int csel = 0) {
    Bn zero;
    dut->req_op_i = op;
    dut->req_dst_i = 21;
    dut->req_csel_i = csel;
    dut->req_imm_i = imm;
    put(dut->req_a_i, a ? a : zero.v, kOperandBytes);
    put(dut->req_b_i, b ? b : zero.v, kOperandBytes);
    if (lzp_tb::send(*this, dut->req_valid_i, dut->req_ready_o, 100) < 0) fail("request never accepted");
  }

  Rsp request(int op, const BIGNUM *a, const BIGNUM *b = nullptr, int csel = 0) {
    start(op, a, b, csel);
    Rsp r;
    auto watch_scalar = [&] {
      if (!dut->scalar_valid_o) return;
      if (r.scalar_seen) fail("second scalar_valid pulse");
      r.scalar_seen = true;
      r.scalar_sel = dut->scalar_sel_o;
      r.scalar = get(dut->scalar_value_o, kScalarBytes);
      r.word_to_scalar = int(clock.cycle() - last_word_cycle) + 1;
    };
    if (lzp_tb::wait_for(*this, dut->rsp_valid_o, 200000, watch_scalar) < 0) {
      fail("no response");
      return r;
    }
    r.error = (dut->rsp_flags_o >> kFlagError) & 1;
    r.wen = dut->rsp_wen_o;
    r.secret = dut->rsp_secret_o;
    r.timeout = dut->timeout_o;
    r.data = get(dut->rsp_data_o, kOperandBytes);
    if (dut->rsp_dst_o != 21) fail("rsp dst does not echo req dst");
    dut->rsp_ready_i = rng() & 1;
    while (!dut->rsp_ready_i) {
      tick();
      dut->rsp_ready_i = rng() & 1;
    }
    tick();
    dut->rsp_ready_i = 0;
    return r;
  }

  // settings of the port models between cases
  void restore() {
    imm = 0;
    ready_percent = 100;
    valid_percent = 70;
    dut->stop_i = 0;
    dut->timeout_i = 1000;
  }

  // takes a response already on offer in one edge
  void take_response() {
    dut->rsp_ready_i = 1;
    tick();
    dut->rsp_ready_i = 0;
  }

  // takes the words left over by RN_WORD requests, so the stream is empty
  // and no word is on offer
  void drain() {
    while (!stream.empty()) request(kOpWord, nullptr);
  }

  void push_random(int n) {
    for (int i = 0; i < n; i++) stream.push_back(rng());
  }
};

Curve named_curve(int nid, BN_CTX *ctx) {
  Curve c;
  EC_GROUP *g = EC_GROUP_new_by_curve_name(nid);
  Bn a, b;
  EC_GROUP_get_curve(g, c.p.v, a.v, b.v, ctx);
  EC_GROUP_get_order(g, c.n.v, ctx);
  EC_GROUP_free(g);
  return c;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  auto *dut = new Vrand_tb_top;
  Bench b(dut, 0x5eed0004);
  BN_CTX *ctx = BN_CTX_new();
  lzp_tb::Tally tally;

  auto run = [&](const char *name, const std::function<bool()> &body) {
    tally.run(name, 52, b.errors, body);
  };

  b.reset();

  std::vector<Curve> curves = {
    named_curve(NID_X9_62_prime256v1, ctx), named_curve(NID_secp384r1, ctx),
    named_curve(NID_secp521r1, ctx),        named_curve(NID_secp256k1, ctx),
    named_curve(NID_secp128r2, ctx),        named_curve(NID_sect163k1, ctx),
    named_curve(NID_sect283k1, ctx),        named_curve(NID_sect571k1, ctx),
  };
  curves[5].field = kFieldBinary;
  curves[5].m = 163;
  curves[6].field = kFieldBinary;
  curves[6].m = 283;
  curves[7].field = kFieldBinary;
  curves[7].m = 571;

  // ===========================================================================
  // Draw order against the model
  // ===========================================================================

  auto check_draw = [&](int op, const Curve &c, const char *tag) {
    b.set_curve(c);
    bool binary_field = op == kOpField && c.field == kFieldBinary;
    const BIGNUM *bound = op == kOpDraw ? c.n.v : (binary_field ? nullptr : c.p.v);
    int bits = op == kOpDraw ? BN_num_bits(c.n.v) : (binary_field ? c.m : BN_num_bits(c.p.v));
    int count = binary_field ? 1 : candidates(bound);
    Draw d = model_draw(b.stream, bits, count, bound);
    size_t before = b.consumed;
    Rsp r = b.request(op, bound ? bound : c.n.v);
    bool ok = r.error == !d.found && BN_cmp(r.data.v, d.value.v) == 0 &&
              b.consumed - before == d.words && r.wen && r.secret == (op == kOpDraw);
    if (!ok)
      std::printf("  %s: error %d/%d words %zu/%zu bits %d count %d\n", tag, r.error, !d.found,
                  b.consumed - before, d.words, bits, count);
    return ok;
  };

  run("RN_DRAW order on named curves", [&] {
    bool ok = true;
    for (int i = 0; i < 5; i++) {
      for (auto &c : curves) {
        b.push_random(400);
        ok &= check_draw(kOpDraw, c, "draw");
        b.drain();
      }
    }
    return ok;
  });

  run("RN_FIELD order on prime and binary curves", [&] {
    bool ok = true;
    for (int i = 0; i < 5; i++) {
      for (auto &c : curves) {
        b.push_random(400);
        ok &= check_draw(kOpField, c, "field");
        b.drain();
      }
    }
    return ok;
  });

  run("every candidate drawn after an early accept", [&] {
    // P-256 n has 32 leading ones, so two candidates of four words
    Curve &c = curves[0];
    b.set_curve(c);
    for (int i = 0; i < 8; i++) b.stream.push_back(1);
    size_t before = b.consumed;
    Rsp r = b.request(kOpDraw, c.n.v);
    Bn expect;
    BN_set_word(expect.v, 1);
    BN_lshift(expect.v, expect.v, 64);
    BN_add_word(expect.v, 1);
    Bn t = expect;
    BN_lshift(expect.v, t.v, 128);
    BN_add(expect.v, expect.v, t.v);
    return !r.error && b.consumed - before == 8 && BN_cmp(r.data.v, expect.v) == 0;
  });

  // ===========================================================================
  // Acceptance edges
  // ===========================================================================

  auto push_value = [&](const BIGNUM *v, int words) {
    std::vector<uint8_t> buf(8 * words);
    BN_bn2lebinpad(v, buf.data(), 8 * words);
    for (int w = 0; w < words; w++) {
      uint64_t x = 0;
      for (int i = 7; i >= 0; i--) x = (x << 8) | buf[8 * w + i];
      b.stream.push_back(x);
    }
  };

  run("candidates 0, n and n-1 on P-256", [&] {
    // 32 leading ones in n, so two candidates
    Curve &c = curves[0];
    b.drain();
    b.set_curve(c);
    int k = candidates(c.n.v);
    Bn n1;
    BN_sub(n1.v, c.n.v, BN_value_one());
    Bn zero;
    bool ok = k == 2;
    push_value(zero.v, 4);
    push_value(n1.v, 4);
    Rsp r = b.request(kOpDraw, c.n.v);
    ok &= !r.error && BN_cmp(r.data.v, n1.v) == 0;
    push_value(c.n.v, 4);
    push_value(BN_value_one(), 4);
    r = b.request(kOpDraw, c.n.v);
    ok &= !r.error && BN_is_one(r.data.v);
    push_value(n1.v, 4);
    push_value(BN_value_one(), 4);
    r = b.request(kOpDraw, c.n.v);
    ok &= !r.error && BN_cmp(r.data.v, n1.v) == 0;
    return ok && b.stream.empty();
  });

  run("all candidates rejected gives an error and zero", [&] {
    b.drain();
    Curve &c = curves[0];
    b.set_curve(c);
    int k = candidates(c.n.v);
    Bn zero;
    for (int i = 0; i < k; i++) push_value(i & 1 ? zero.v : c.n.v, 4);
    Rsp r = b.request(kOpDraw, c.n.v);
    return r.error && BN_is_zero(r.data.v) && b.stream.empty();
  });

  run("masking to bits(n) before the range check", [&] {
    b.drain();
    // every bit above bits(n) set in the top word, value below n after masking
    Curve &c = curves[2];
    b.set_curve(c);
    int k = candidates(c.n.v);
    for (int i = 0; i < k; i++) {
      for (int w = 0; w < 8; w++) b.stream.push_back(0);
      b.stream.push_back(~uint64_t(0) << 9);
    }
    Rsp r = b.request(kOpDraw, c.n.v);
    return r.error && b.stream.empty();
  });

  run("binary RN_FIELD rejects zero", [&] {
    b.drain();
    Curve &c = curves[5];
    b.set_curve(c);
    for (int w = 0; w < 3; w++) b.stream.push_back(w == 2 ? ~uint64_t(0) << 35 : 0);
    Rsp r = b.request(kOpField, c.n.v);
    return r.error && b.stream.empty();
  });

  // ===========================================================================
  // Blinding and raw words
  // ===========================================================================

  run("RN_BLIND against BN arithmetic", [&] {
    b.drain();
    bool ok = true;
    int latency = -1;
    for (int i = 0; i < 30; i++) {
      Curve &c = curves[i % curves.size()];
      Bn k, hn, expect, r_bn;
      BN_rand_range(k.v, c.n.v);
      BN_copy(hn.v, c.n.v);
      if (i % 3 == 1) BN_mul_word(hn.v, 4);
      if (i == 5) BN_set_bit(k.v, 0);
      uint64_t r = i == 0 ? ~uint64_t(0) : (i == 1 ? 0 : b.rng());
      b.stream.push_back(r);
      BN_set_word(r_bn.v, r);
      BN_mul(expect.v, r_bn.v, hn.v, ctx);
      BN_add(expect.v, expect.v, k.v);
      Rsp rsp = b.request(kOpBlind, k.v, hn.v, i & 1);
      bool this_ok = rsp.scalar_seen && !rsp.error && !rsp.wen && rsp.scalar_sel == (i & 1) &&
                     BN_cmp(rsp.scalar.v, expect.v) == 0;
      if (latency < 0) latency = rsp.word_to_scalar;
      this_ok &= rsp.word_to_scalar == latency;
      if (!this_ok) std::printf("  blind %d differs\n", i);
      ok &= this_ok;
    }
    std::printf("  word accept cycle to scalar_valid: %d cycles\n", latency);
    return ok && latency == 85;
  });

  run("RN_BLIND at the 640-bit limit", [&] {
    b.drain();
    Bn k, hn, expect, r_bn;
    BN_set_bit(hn.v, 576);
    BN_sub_word(hn.v, 1);
    BN_sub(k.v, hn.v, BN_value_one());
    b.stream.push_back(~uint64_t(0));
    BN_set_word(r_bn.v, ~uint64_t(0));
    BN_mul(expect.v, r_bn.v, hn.v, ctx);
    BN_add(expect.v, expect.v, k.v);
    Rsp rsp = b.request(kOpBlind, k.v, hn.v, 0);
    return rsp.scalar_seen && BN_cmp(rsp.scalar.v, expect.v) == 0 && BN_num_bits(expect.v) == 640;
  });

  run("RN_WORD returns one raw word", [&] {
    b.drain();
    bool ok = true;
    for (int i = 0; i < 20; i++) {
      uint64_t w = b.rng();
      b.stream.push_back(w);
      Rsp r = b.request(kOpWord, nullptr);
      Bn expect;
      BN_set_word(expect.v, w);
      ok &= !r.error && r.wen && !r.secret && BN_cmp(r.data.v, expect.v) == 0;
    }
    return ok && b.stream.empty();
  });

  // ===========================================================================
  // Timeout
  // ===========================================================================

  run("timeout after exactly timeout_i idle cycles", [&] {
    b.set_curve(curves[0]);
    dut->timeout_i = 20;
    b.drain();
    uint64_t start = b.clock.cycle();
    b.dut->req_valid_i = 1;
    b.dut->req_op_i = kOpDraw;
    put(b.dut->req_a_i, curves[0].n.v, kOperandBytes);
    b.tick();
    b.dut->req_valid_i = 0;
    int high_at = -1;
    for (int i = 0; i < 40 && high_at < 0; i++) {
      dut->eval();
      if (dut->timeout_o) high_at = int(b.clock.cycle() - start);
      else b.tick();
    }
    dut->eval();
    bool rsp_error = dut->rsp_valid_o && ((dut->rsp_flags_o >> kFlagError) & 1);
    dut->rsp_ready_i = 1;
    b.tick();
    dut->rsp_ready_i = 0;
    b.tick();
    b.tick();
    dut->eval();
    bool stays = dut->timeout_o;
    // the next request clears it
    b.stream.push_back(5);
    Rsp r = b.request(kOpWord, nullptr);
    std::printf("  timeout_o high %d cycles after the accept edge\n", high_at);
    dut->timeout_i = 1000;
    return high_at == 21 && rsp_error && stays && !r.error && !r.timeout && !dut->timeout_o;
  });

  run("slow source below the timeout does not time out", [&] {
    b.drain();
    b.set_curve(curves[2]);
    dut->timeout_i = 40;
    b.valid_percent = 30;
    bool ok = true;
    for (int i = 0; i < 3; i++) {
      b.push_random(40);
      Draw d = model_draw(b.stream, BN_num_bits(curves[2].n.v), candidates(curves[2].n.v),
                          curves[2].n.v);
      Rsp r = b.request(kOpDraw, curves[2].n.v);
      ok &= !r.timeout && r.error == !d.found && BN_cmp(r.data.v, d.value.v) == 0;
      b.drain();
    }
    b.valid_percent = 70;
    dut->timeout_i = 1000;
    return ok;
  });

  run("timeout_i 0 waits without limit", [&] {
    b.set_curve(curves[0]);
    dut->timeout_i = 0;
    b.drain();
    b.dut->req_valid_i = 1;
    b.dut->req_op_i = kOpDraw;
    put(b.dut->req_a_i, curves[0].n.v, kOperandBytes);
    b.tick();
    b.dut->req_valid_i = 0;
    bool quiet = true;
    for (int i = 0; i < 5000; i++) {
      dut->eval();
      quiet &= !dut->timeout_o && !dut->rsp_valid_o;
      b.tick();
    }
    // the words arrive late and the draw completes
    b.push_random(64);
    Draw d = model_draw(b.stream, BN_num_bits(curves[0].n.v), candidates(curves[0].n.v), curves[0].n.v);
    bool done = false;
    for (int i = 0; i < 2000 && !done; i++) {
      dut->eval();
      done = dut->rsp_valid_o;
      if (!done) b.tick();
    }
    bool error = (dut->rsp_flags_o >> kFlagError) & 1;
    Bn data = get(dut->rsp_data_o, kOperandBytes);
    bool ok = quiet && done && !dut->timeout_o && error == !d.found && BN_cmp(data.v, d.value.v) == 0;
    dut->rsp_ready_i = 1;
    b.tick();
    dut->rsp_ready_i = 0;
    b.drain();
    dut->timeout_i = 1000;
    return ok;
  });

  // ===========================================================================
  // Stop of the job
  // ===========================================================================

  // Holds stop_i for the given cycles, as the sequencer does while it drains.
  // The unit must cancel in the first edge and then stay idle, with no
  // response, scalar or timeout and the port not ready.
  auto stop_for = [&](int cycles) {
    bool ok = true;
    dut->stop_i = 1;
    for (int i = 0; i < cycles; i++) {
      dut->eval();
      bool cancel = dut->cancel_o;
      ok &= cancel == (i == 0) && !dut->ent_ready_o && !dut->rsp_valid_o && !dut->scalar_valid_o &&
            !dut->timeout_o;
      if (i > 0) ok &= dut->req_ready_o;
      b.tick();
    }
    dut->stop_i = 0;
    dut->eval();
    ok &= dut->req_ready_o && !dut->rsp_valid_o && !dut->ent_ready_o && !dut->timeout_o;
    return ok;
  };

  // words are taken until the stream runs dry, so the draw then waits
  auto take_all = [&](size_t words) {
    size_t target = b.consumed + words;
    for (int i = 0; i < 10000 && b.consumed < target; i++) b.tick();
    for (int i = 0; i < 10; i++) b.tick();
    dut->eval();
    return b.consumed == target && dut->ent_ready_o && !dut->rsp_valid_o;
  };

  // The word and the stop arrive in one edge, and the stop is held for six
  // cycles. The word must stay on the port, untaken.
  auto stop_on_word = [&](uint64_t held) {
    b.stream.push_back(held);
    dut->ent_valid_i = 1;
    dut->ent_data_i = held;
    size_t before = b.consumed;
    bool ok = stop_for(6);
    return ok && b.consumed == before && dut->ent_valid_i && dut->ent_data_i == held;
  };

  run("a stop cancels a draw and leaves its edge's word", [&] {
    b.drain();
    Curve &c = curves[0];
    b.set_curve(c);
    dut->timeout_i = 0;
    b.start(kOpDraw, c.n.v);
    for (int i = 0; i < 50; i++) b.tick();
    dut->eval();
    bool ok = dut->ent_ready_o && !dut->rsp_valid_o;
    ok &= stop_on_word(0x0123456789abcdefull);
    // the next draw starts with the held word and no state of the cancelled one
    b.push_random(400);
    ok &= check_draw(kOpDraw, c, "draw after a stop");
    b.drain();
    dut->timeout_i = 1000;
    return ok;
  });

  run("a stop midway leaves no candidate state", [&] {
    b.drain();
    dut->timeout_i = 0;
    b.valid_percent = 100;
    bool ok = true;
    // sect163k1 n has 33 candidates of three words, stopped in the 14th.
    // P-521 has one candidate of nine words, stopped after five words of p
    // and after eight of n.
    struct Part {
      int op;
      int curve;
      size_t words;
    };
    for (const Part &part : {Part{kOpDraw, 5, 40}, Part{kOpField, 2, 5}, Part{kOpDraw, 2, 8}}) {
      Curve &c = curves[part.curve];
      b.set_curve(c);
      b.push_random(int(part.words));
      b.start(part.op, part.op == kOpDraw ? c.n.v : c.p.v);
      bool waited = take_all(part.words);
      ok &= waited && stop_for(4);
      if (!waited) std::printf("  op %d curve %d did not wait for a word\n", part.op, part.curve);
      b.push_random(400);
      ok &= check_draw(part.op, c, "draw after a partial one");
      ok &= check_draw(part.op, c, "second draw after a partial one");
      b.drain();
    }
    b.valid_percent = 70;
    dut->timeout_i = 1000;
    return ok;
  });

  run("a stop ends a waiting RN_BLIND with no scalar", [&] {
    b.drain();
    dut->timeout_i = 0;
    Curve &c = curves[0];
    Bn k, expect, r_bn;
    BN_rand_range(k.v, c.n.v);
    b.start(kOpBlind, k.v, c.n.v, 1);
    for (int i = 0; i < 20; i++) b.tick();
    bool ok = stop_for(3);
    // past the blinding latency, with no scalar or response
    for (int i = 0; i < 120; i++) {
      dut->eval();
      ok &= !dut->scalar_valid_o && !dut->rsp_valid_o && dut->req_ready_o;
      b.tick();
    }
    uint64_t r = b.rng();
    b.stream.push_back(r);
    BN_set_word(r_bn.v, r);
    BN_mul(expect.v, r_bn.v, c.n.v, ctx);
    BN_add(expect.v, expect.v, k.v);
    Rsp rsp = b.request(kOpBlind, k.v, c.n.v, 0);
    ok &= rsp.scalar_seen && rsp.scalar_sel == 0 && BN_cmp(rsp.scalar.v, expect.v) == 0;
    dut->timeout_i = 1000;
    return ok && b.stream.empty();
  });

  run("a stop before the timeout leaves no timeout", [&] {
    b.drain();
    b.set_curve(curves[0]);
    dut->timeout_i = 20;
    b.start(kOpDraw, curves[0].n.v);
    for (int i = 0; i < 15; i++) b.tick();
    dut->eval();
    bool ok = !dut->timeout_o && stop_for(1);
    for (int i = 0; i < 60; i++) {
      dut->eval();
      ok &= !dut->timeout_o && !dut->rsp_valid_o;
      b.tick();
    }
    // the timer restarts with the next draw
    b.push_random(8);
    Draw d = model_draw(b.stream, BN_num_bits(curves[0].n.v), candidates(curves[0].n.v), curves[0].n.v);
    Rsp r = b.request(kOpDraw, curves[0].n.v);
    ok &= !r.timeout && r.error == !d.found && BN_cmp(r.data.v, d.value.v) == 0;
    dut->timeout_i = 1000;
    return ok;
  });

  run("a stop after the blind word lets the scalar finish", [&] {
    b.drain();
    dut->timeout_i = 0;
    Curve &c = curves[3];
    Bn k, expect, r_bn;
    BN_rand_range(k.v, c.n.v);
    uint64_t r = b.rng();
    BN_set_word(r_bn.v, r);
    BN_mul(expect.v, r_bn.v, c.n.v, ctx);
    BN_add(expect.v, expect.v, k.v);
    b.start(kOpBlind, k.v, c.n.v, 1);
    b.stream.push_back(r);
    size_t target = b.consumed + 1;
    for (int i = 0; i < 1000 && b.consumed < target; i++) b.tick();
    bool ok = b.consumed == target;
    dut->stop_i = 1;
    bool scalar = false, cancelled = false;
    Bn value;
    int waited = lzp_tb::wait_for(b, dut->rsp_valid_o, 200, [&] {
      cancelled |= dut->cancel_o;
      if (dut->scalar_valid_o) {
        scalar = true;
        value = get(dut->scalar_value_o, kScalarBytes);
      }
    });
    ok &= waited >= 0 && scalar && !cancelled && BN_cmp(value.v, expect.v) == 0;
    dut->rsp_ready_i = 1;
    b.tick();
    dut->rsp_ready_i = 0;
    dut->stop_i = 0;
    dut->timeout_i = 1000;
    return ok;
  });

  // ===========================================================================
  // Blinding word of the long path
  // ===========================================================================

  run("no bnmem write by the other draws", [&] { return b.writes.empty(); });

  // Checks the response of an RN_LWORD that wrote r to the region, and that
  // its write was the only one since the given count.
  auto wrote = [&](const Rsp &r, size_t first, int region, uint64_t word) {
    bool ok = !r.error && !r.wen && !r.secret && BN_is_zero(r.data.v) && b.writes.size() == first + 1;
    if (ok) ok = b.writes.back() == blinding_word(region, word);
    if (!ok)
      std::printf("  region %d word %016llx: %zu writes, error %d wen %d\n", region, (unsigned long long)word,
                  b.writes.size() - first, r.error, r.wen);
    return ok;
  };

  // The RN_LWORD after a cancelled or timed-out one writes the given word and
  // clears the timeout. The settings of the case are restored.
  auto next_writes = [&](size_t first, int region, uint64_t word) {
    Rsp r = b.request(kOpLongWord, nullptr);
    bool ok = wrote(r, first, region, word) && !r.timeout && !dut->timeout_o;
    b.restore();
    return ok;
  };

  run("RN_LWORD writes r to word 0 of every region", [&] {
    b.drain();
    bool ok = true;
    for (int i = 0; i < 3 * kRegions; i++) {
      int region = i % kRegions;
      uint64_t word = i == 0 ? 0 : (i == 1 ? ~uint64_t(0) : b.rng());
      // the bits of imm above the region are left random in the last third
      b.imm = region | (i >= 2 * kRegions ? int(b.rng() % 64) << 6 : 0);
      b.ready_percent = i < kRegions ? 100 : 40;
      b.stream.push_back(word);
      size_t first = b.writes.size();
      size_t before = b.consumed;
      Rsp r = b.request(kOpLongWord, nullptr);
      ok &= wrote(r, first, region, word) && b.consumed == before + 1;
    }
    b.restore();
    return ok && b.stream.empty();
  });

  run("RN_LWORD keeps the draw order", [&] {
    // a word between two nonce draws, each predicted from the stream
    b.drain();
    Curve &c = curves[1];
    bool ok = true;
    for (int i = 0; i < 10; i++) {
      b.push_random(200);
      ok &= check_draw(kOpDraw, c, "draw before a blinding word");
      uint64_t word = b.stream.front();
      b.imm = 18;
      size_t first = b.writes.size();
      ok &= wrote(b.request(kOpLongWord, nullptr), first, 18, word);
      b.restore();
      ok &= check_draw(kOpDraw, c, "draw after a blinding word");
      b.drain();
    }
    return ok;
  });

  run("RN_LWORD holds its write until bn_ready_i", [&] {
    b.drain();
    // A short timeout, which the wait for bnmem must not start. The words are
    // offered at once, so the entropy wait itself stays below it.
    dut->timeout_i = 5;
    b.valid_percent = 100;
    b.ready_percent = 0;
    b.imm = 37;
    uint64_t word = b.rng();
    uint64_t next = b.rng();
    b.stream.push_back(word);
    b.stream.push_back(next);
    size_t first = b.writes.size();
    b.start(kOpLongWord, nullptr);
    bool ok = lzp_tb::wait_for(b, dut->bn_valid_o, 100) >= 0;
    size_t consumed = b.consumed;
    for (int i = 0; i < 40; i++) {
      dut->eval();
      ok &= dut->bn_valid_o && !dut->rsp_valid_o && !dut->req_ready_o && !dut->ent_ready_o &&
            !dut->cancel_o && !dut->timeout_o;
      b.tick();
    }
    ok &= b.consumed == consumed && b.writes.size() == first;
    // written in the first edge with bn_ready_i, answered in the next cycle
    b.ready_percent = 100;
    b.tick();
    dut->eval();
    ok &= !dut->bn_valid_o && dut->rsp_valid_o && b.writes.size() == first + 1 &&
          b.writes.back() == blinding_word(37, word);
    bool error = (dut->rsp_flags_o >> kFlagError) & 1;
    ok &= !error && !dut->rsp_wen_o && !dut->rsp_secret_o && !dut->timeout_o;
    b.take_response();
    // the word behind r was left for the next draw
    ok &= dut->ent_valid_i && dut->ent_data_i == next;
    b.drain();
    b.restore();
    return ok && b.consumed == consumed + 1;
  });

  // Starts a case that stops an RN_LWORD to the region, with no timeout and
  // the stream empty. Returns the count of writes before it.
  auto stop_case = [&](int region) {
    b.drain();
    dut->timeout_i = 0;
    b.imm = region;
    return b.writes.size();
  };

  run("a stop after r lets the RN_LWORD write finish", [&] {
    size_t first = stop_case(63);
    b.ready_percent = 0;
    uint64_t word = b.rng();
    b.stream.push_back(word);
    b.start(kOpLongWord, nullptr);
    bool ok = lzp_tb::wait_for(b, dut->bn_valid_o, 100) >= 0;
    dut->stop_i = 1;
    bool cancelled = false;
    for (int i = 0; i < 10; i++) {
      dut->eval();
      cancelled |= dut->cancel_o;
      b.tick();
    }
    b.ready_percent = 100;
    ok &= lzp_tb::wait_for(b, dut->rsp_valid_o, 10, [&] { cancelled |= dut->cancel_o; }) >= 0;
    bool error = (dut->rsp_flags_o >> kFlagError) & 1;
    ok &= !cancelled && !error && !dut->rsp_wen_o && b.writes.size() == first + 1 &&
          b.writes.back() == blinding_word(63, word);
    b.take_response();
    b.restore();
    return ok;
  });

  run("a stop with the request cancels RN_LWORD", [&] {
    // the stop is already high in the edge that takes the request
    size_t first = stop_case(9);
    uint64_t word = b.rng();
    b.stream.push_back(word);
    size_t before = b.consumed;
    dut->stop_i = 1;
    b.start(kOpLongWord, nullptr);
    bool ok = stop_for(5);
    for (int i = 0; i < 20; i++) {
      dut->eval();
      ok &= !dut->bn_valid_o && !dut->rsp_valid_o;
      b.tick();
    }
    ok &= b.consumed == before && b.writes.size() == first;
    // the next RN_LWORD takes the word the cancelled one left
    ok &= next_writes(first, 9, word);
    return ok && b.consumed == before + 1 && b.stream.empty();
  });

  run("a stop in the entropy wait cancels RN_LWORD", [&] {
    size_t first = stop_case(32);
    b.start(kOpLongWord, nullptr);
    for (int i = 0; i < 30; i++) b.tick();
    dut->eval();
    bool ok = dut->ent_ready_o && !dut->bn_valid_o && !dut->rsp_valid_o;
    uint64_t held = 0xfedcba9876543210ull;
    ok &= stop_on_word(held) && b.writes.size() == first;
    ok &= next_writes(first, 32, held);
    return ok && b.stream.empty();
  });

  run("RN_LWORD times out as the other draws", [&] {
    b.drain();
    dut->timeout_i = 20;
    b.imm = 18;
    size_t first = b.writes.size();
    b.start(kOpLongWord, nullptr);
    bool offered = false;
    int waited = lzp_tb::wait_for(b, dut->timeout_o, 40, [&] { offered |= dut->bn_valid_o; });
    std::printf("  timeout_o high %d cycles after the accept edge\n", waited + 1);
    dut->eval();
    bool error = (dut->rsp_flags_o >> kFlagError) & 1;
    Bn data = get(dut->rsp_data_o, kOperandBytes);
    bool ok = waited + 1 == 21 && dut->rsp_valid_o && error && !dut->rsp_wen_o && BN_is_zero(data.v);
    b.take_response();
    for (int i = 0; i < 20; i++) {
      dut->eval();
      offered |= dut->bn_valid_o;
      ok &= dut->timeout_o;
      b.tick();
    }
    ok &= !offered && b.writes.size() == first;
    // the next request clears it
    uint64_t word = b.rng();
    b.stream.push_back(word);
    return next_writes(first, 18, word) && ok;
  });

  // ===========================================================================
  // Long draws of key material
  // ===========================================================================

  // Starts an RN_LBITS of count words (the b operand) into the region.
  auto start_bits = [&](int region, int count) {
    Bn w;
    BN_set_word(w.v, count);
    b.imm = region;
    b.start(kOpLongBits, nullptr, w.v);
  };

  // Checks that the writes since first are the area's words for the drawn
  // words, in order.
  auto wrote_bits = [&](size_t first, int region, const std::vector<uint64_t> &drawn) {
    std::vector<BnWrite> expect = long_words(region, drawn);
    bool ok = b.writes.size() == first + expect.size();
    for (size_t g = 0; ok && g < expect.size(); g++) ok = b.writes[first + g] == expect[g];
    if (!ok)
      std::printf("  region %d, %zu words: %zu writes, %zu expected\n", region, drawn.size(),
                  b.writes.size() - first, expect.size());
    return ok;
  };

  run("RN_LBITS writes 1 to 65 words, tagged, zero above", [&] {
    b.drain();
    bool ok = true;
    for (int count = 1; count <= 65; count++) {
      int region = int(b.rng() % 62);
      b.ready_percent = count % 3 == 0 ? 30 : 100;
      b.valid_percent = count % 2 == 0 ? 100 : 60;
      std::vector<uint64_t> drawn;
      for (int i = 0; i < count; i++) drawn.push_back(i == 0 ? ~uint64_t(0) : b.rng());
      for (uint64_t x : drawn) b.stream.push_back(x);
      b.push_random(3);
      size_t first = b.writes.size();
      size_t before = b.consumed;
      Bn w;
      BN_set_word(w.v, count);
      b.imm = region;
      Rsp r = b.request(kOpLongBits, nullptr, w.v);
      ok &= !r.error && !r.wen && !r.secret && BN_is_zero(r.data.v) && !r.timeout;
      ok &= b.consumed == before + count && wrote_bits(first, region, drawn);
      b.drain();
    }
    b.restore();
    return ok;
  });

  run("RN_LBITS with b[8] set drops bit 63 of its last word only", [&] {
    b.drain();
    bool ok = true;
    for (int count : {1, 2, 4, 5, 33, 65}) {
      int region = int(b.rng() % 62);
      std::vector<uint64_t> drawn;
      for (int i = 0; i < count; i++) drawn.push_back(~uint64_t(0) ^ (b.rng() & 0xffff));
      for (uint64_t x : drawn) b.stream.push_back(x);
      b.push_random(2);
      size_t first = b.writes.size();
      Bn w;
      BN_set_word(w.v, 0x100 | count);
      b.imm = region;
      Rsp r = b.request(kOpLongBits, nullptr, w.v);
      drawn.back() &= ~(uint64_t(1) << 63);
      ok &= !r.error && !r.timeout && wrote_bits(first, region, drawn);
      b.drain();
    }
    b.restore();
    return ok;
  });

  run("RN_LBITS takes a word in every cycle", [&] {
    // 65 words offered without wait and bnmem always ready: no cycle is lost
    // to a group write
    b.drain();
    b.valid_percent = 100;
    b.push_random(65);
    start_bits(40, 65);
    size_t before = b.consumed;
    int waited = lzp_tb::wait_for(b, dut->rsp_valid_o, 200);
    bool ok = waited >= 0 && b.consumed == before + 65;
    std::printf("  65 words answered %d cycles after the accept edge\n", waited);
    ok &= waited <= 65 + 4;
    b.take_response();
    b.restore();
    return ok;
  });

  run("RN_LBITS waits for bnmem with no timeout", [&] {
    b.drain();
    dut->timeout_i = 5;
    b.valid_percent = 100;
    b.ready_percent = 0;
    std::vector<uint64_t> drawn;
    for (int i = 0; i < 10; i++) drawn.push_back(b.rng());
    for (uint64_t x : drawn) b.stream.push_back(x);
    size_t first = b.writes.size();
    size_t before = b.consumed;
    start_bits(20, 10);
    bool ok = true;
    for (int i = 0; i < 40; i++) {
      dut->eval();
      ok &= !dut->rsp_valid_o && !dut->timeout_o && !dut->cancel_o;
      b.tick();
    }
    // the first group waits, and the word that would end the second is held
    ok &= b.consumed == before + 7 && b.writes.size() == first && dut->bn_valid_o;
    b.ready_percent = 100;
    ok &= lzp_tb::wait_for(b, dut->rsp_valid_o, 40) >= 0;
    bool error = (dut->rsp_flags_o >> kFlagError) & 1;
    ok &= !error && !dut->timeout_o && b.consumed == before + 10 && wrote_bits(first, 20, drawn);
    b.take_response();
    b.restore();
    return ok;
  });

  run("a stop in RN_LBITS drops the waiting group", [&] {
    b.drain();
    dut->timeout_i = 0;
    b.valid_percent = 100;
    b.ready_percent = 0;
    b.push_random(6);
    size_t first = b.writes.size();
    size_t before = b.consumed;
    start_bits(3, 20);
    bool ok = lzp_tb::wait_for(b, dut->bn_valid_o, 20) >= 0;
    for (int i = 0; i < 10; i++) b.tick();
    ok &= b.consumed == before + 6;
    ok &= stop_for(5);
    for (int i = 0; i < 10; i++) {
      dut->eval();
      ok &= !dut->bn_valid_o;
      b.tick();
    }
    b.ready_percent = 100;
    ok &= b.writes.size() == first;
    // the next draw starts at word 0 of its own area
    std::vector<uint64_t> drawn = {b.rng(), b.rng(), b.rng()};
    for (uint64_t x : drawn) b.stream.push_back(x);
    Bn w;
    BN_set_word(w.v, 3);
    b.imm = 9;
    Rsp r = b.request(kOpLongBits, nullptr, w.v);
    ok &= !r.error && wrote_bits(first, 9, drawn);
    b.restore();
    return ok;
  });

  run("RN_LBITS answers a timeout after its group lands", [&] {
    b.drain();
    dut->timeout_i = 20;
    b.valid_percent = 100;
    b.ready_percent = 0;
    std::vector<uint64_t> drawn;
    for (int i = 0; i < 5; i++) drawn.push_back(b.rng());
    for (uint64_t x : drawn) b.stream.push_back(x);
    size_t first = b.writes.size();
    start_bits(50, 12);
    int waited = lzp_tb::wait_for(b, dut->timeout_o, 60);
    dut->eval();
    bool ok = waited >= 0 && !dut->rsp_valid_o && dut->bn_valid_o;
    b.ready_percent = 100;
    ok &= lzp_tb::wait_for(b, dut->rsp_valid_o, 10) >= 0;
    bool error = (dut->rsp_flags_o >> kFlagError) & 1;
    drawn.resize(4);
    ok &= error && !dut->rsp_wen_o && wrote_bits(first, 50, drawn);
    b.take_response();
    b.restore();
    // the next request clears the timeout
    std::vector<uint64_t> next = {b.rng()};
    b.stream.push_back(next[0]);
    Bn w;
    BN_set_word(w.v, 1);
    b.imm = 51;
    Rsp r = b.request(kOpLongBits, nullptr, w.v);
    ok &= !r.error && !r.timeout && wrote_bits(first + 1, 51, next);
    b.restore();
    return ok;
  });

  run("RN_LBITS refuses counts 0 and 66 with no draw", [&] {
    b.drain();
    b.push_random(2);
    bool ok = true;
    for (int count : {0, 66, 255}) {
      size_t first = b.writes.size();
      size_t before = b.consumed;
      Bn w;
      BN_set_word(w.v, count);
      b.imm = 5;
      Rsp r = b.request(kOpLongBits, nullptr, w.v);
      ok &= r.error && !r.wen && b.consumed == before && b.writes.size() == first;
    }
    b.drain();
    b.restore();
    return ok;
  });

  run("no assertion failed", [&] { return !Verilated::gotError(); });

  dut->final();
  delete dut;
  BN_CTX_free(ctx);
  return tally.finish("rand");
}
