// =============================================================================
// ct_tb.cpp : curve table testbench
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <random>
#include <vector>

#include "Vct_tb_top.h"
#include "lzp_harness.h"
#include "verilated.h"

namespace {

constexpr int kBytes = 72;
constexpr int kFlagError = 3;
constexpr int kOpRead = 0;
constexpr int kOpWrite = 1;
constexpr int kOpHeader = 2;
constexpr int kOpCommit = 3;
constexpr int kOpAbort = 4;
constexpr int kCvP = 0;
constexpr int kCvN = 5;
constexpr int kCvHn = 6;
constexpr int kLadderCoz = 0;
constexpr int kLadderXz = 1;

using Bytes = std::array<uint8_t, kBytes>;

Bytes from_bn(const BIGNUM *bn) {
  Bytes b{};
  BN_bn2lebinpad(bn, b.data(), kBytes);
  return b;
}

Bytes random_bytes(std::mt19937_64 &rng) {
  Bytes b;
  for (auto &x : b) x = rng();
  return b;
}

template <typename W>
void put(W &port, const Bytes &b) {
  for (int i = 0; i < kBytes / 4; i++)
    port[i] = b[4 * i] | (b[4 * i + 1] << 8) | (b[4 * i + 2] << 16) | (uint32_t(b[4 * i + 3]) << 24);
}

template <typename W>
Bytes get(const W &port) {
  Bytes b;
  for (int i = 0; i < kBytes / 4; i++)
    for (int j = 0; j < 4; j++) b[4 * i + j] = port[i] >> (8 * j);
  return b;
}

struct Header {
  int field, cofactor, m, k1, k2, k3;
  uint8_t extra = 0;  // written into byte 12, must be zero
};

Bytes header_bytes(const Header &h) {
  Bytes b{};
  b[0] = h.field;
  b[1] = h.cofactor;
  b[2] = h.m;
  b[3] = h.m >> 8;
  b[4] = h.k1;
  b[5] = h.k1 >> 8;
  b[6] = h.k2;
  b[7] = h.k2 >> 8;
  b[8] = h.k3;
  b[9] = h.k3 >> 8;
  b[12] = h.extra;
  return b;
}

// ---------------------------------------------------------------------------
// Reference values
// ---------------------------------------------------------------------------

int leading_ones(const BIGNUM *v) {
  int bits = BN_num_bits(v);
  int t = 0;
  while (t < bits && BN_is_bit_set(v, bits - 1 - t)) t++;
  return t;
}

int candidates(const BIGNUM *v) {
  int t = leading_ones(v);
  if (t == 0) return 0;
  return t >= 33 ? 1 : (33 + t - 1) / t;
}

uint64_t n0inv(const BIGNUM *v, BN_CTX *ctx) {
  BIGNUM *r = BN_new(), *low = BN_new(), *inv = BN_new();
  BN_one(r);
  BN_lshift(r, r, 64);
  BN_nnmod(low, v, r, ctx);
  BN_mod_inverse(inv, low, r, ctx);
  BN_sub(inv, r, inv);
  uint64_t out = 0;
  uint8_t buf[8];
  BN_bn2lebinpad(inv, buf, 8);
  for (int i = 7; i >= 0; i--) out = (out << 8) | buf[i];
  BN_free(r);
  BN_free(low);
  BN_free(inv);
  return out;
}

bool folds_of(const Header &h, int *folds) {
  int f = (h.m - 1 + (h.m - h.k1) - 1) / (h.m - h.k1);
  *folds = f;
  return f <= 15;
}

bool header_good(const Header &h, int *folds) {
  *folds = 0;
  if (h.field > 2 || h.extra) return false;
  if (h.cofactor != 1 && h.cofactor != 2 && h.cofactor != 4 && h.cofactor != 8) return false;
  if (h.field != 0) return true;
  if (h.m < 113 || h.m > 571) return false;
  bool penta = h.k2 || h.k3;
  bool poly = penta ? (h.m > h.k1 && h.k1 > h.k2 && h.k2 > h.k3 && h.k3 >= 1)
                    : (h.m > h.k1 && h.k1 >= 1);
  if (!poly) return false;
  return folds_of(h, folds);
}

struct Rsp {
  bool error;
  bool wen;
  Bytes data;
  int latency;
};

// ---------------------------------------------------------------------------
// Driver
// ---------------------------------------------------------------------------

struct Bench {
  Vct_tb_top *dut;
  lzp_tb::Clock<Vct_tb_top> clock;
  int errors = 0;

  explicit Bench(Vct_tb_top *d) : dut(d), clock(d) {}

  void fail(const char *what) {
    if (errors < 20) std::printf("  cycle %llu: %s\n", (unsigned long long)clock.cycle(), what);
    errors++;
  }

  void reset() {
    dut->req_valid_i = 0;
    dut->rsp_ready_i = 0;
    dut->job_active_i = 0;
    dut->job_load_i = 0;
    dut->load_open_i = 0;
    dut->job_curve_i = 0;
    dut->entry_bound_i = 0;
    clock.reset(1);
  }

  void start_job(int curve, bool load) {
    dut->job_active_i = 0;
    dut->job_load_i = 0;
    clock.tick();
    dut->job_active_i = 1;
    dut->job_load_i = load;
    dut->job_curve_i = curve;
    clock.tick();
  }

  Rsp op(int opcode, int imm = 0, const Bytes &a = Bytes{}) {
    dut->req_op_i = opcode;
    dut->req_dst_i = 9;
    dut->req_imm_i = imm;
    put(dut->req_a_i, a);
    if (lzp_tb::send(clock, dut->req_valid_i, dut->req_ready_o, 100) < 0) fail("request never accepted");
    Rsp r{true, false, {}, 0};
    int waited = lzp_tb::wait_for(clock, dut->rsp_valid_o, 199);
    if (waited < 0) {
      fail("no response");
      return r;
    }
    r.latency = waited + 1;
    r.error = (dut->rsp_flags_o >> kFlagError) & 1;
    r.wen = dut->rsp_wen_o;
    r.data = get(dut->rsp_data_o);
    if (dut->rsp_dst_o != 9) fail("rsp dst does not echo req dst");
    // hold one cycle without ready, then take it
    clock.tick();
    clock.eval();
    if (!dut->rsp_valid_o) fail("rsp dropped without ready");
    dut->rsp_ready_i = 1;
    clock.tick();
    dut->rsp_ready_i = 0;
    return r;
  }
};

struct Curve {
  const char *name;
  Header header;
  BIGNUM *p = nullptr;
  BIGNUM *n = nullptr;
  BIGNUM *hn = nullptr;
};

Curve make_curve(const char *name, int nid, Header h, BN_CTX *ctx) {
  Curve c{name, h};
  EC_GROUP *g = EC_GROUP_new_by_curve_name(nid);
  c.p = BN_new();
  c.n = BN_new();
  c.hn = BN_new();
  BIGNUM *a = BN_new(), *b = BN_new(), *cof = BN_new();
  EC_GROUP_get_curve(g, c.p, a, b, ctx);
  EC_GROUP_get_order(g, c.n, ctx);
  EC_GROUP_get_cofactor(g, cof, ctx);
  c.header.cofactor = BN_get_word(cof);
  BN_mul(c.hn, c.n, cof, ctx);
  BN_free(a);
  BN_free(b);
  BN_free(cof);
  EC_GROUP_free(g);
  return c;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  auto *dut = new Vct_tb_top;
  Bench b(dut);
  BN_CTX *ctx = BN_CTX_new();
  std::mt19937_64 rng(0x5eed0003);
  lzp_tb::Tally tally;

  auto run = [&](const char *name, const std::function<bool()> &body) {
    tally.run(name, 56, b.errors, body);
  };

  b.reset();

  std::vector<Curve> curves = {
    make_curve("P-256", NID_X9_62_prime256v1, {1, 1, 0, 0, 0, 0}, ctx),
    make_curve("P-384", NID_secp384r1, {1, 1, 0, 0, 0, 0}, ctx),
    make_curve("P-521", NID_secp521r1, {1, 1, 0, 0, 0, 0}, ctx),
    make_curve("secp128r2", NID_secp128r2, {1, 4, 0, 0, 0, 0}, ctx),
    make_curve("secp256k1", NID_secp256k1, {1, 1, 0, 0, 0, 0}, ctx),
    make_curve("sect163k1", NID_sect163k1, {0, 2, 163, 7, 6, 3}, ctx),
    make_curve("sect233k1", NID_sect233k1, {0, 4, 233, 74, 0, 0}, ctx),
    make_curve("sect283k1", NID_sect283k1, {0, 4, 283, 12, 7, 5}, ctx),
    make_curve("sect409k1", NID_sect409k1, {0, 4, 409, 87, 0, 0}, ctx),
    make_curve("sect571k1", NID_sect571k1, {0, 4, 571, 10, 5, 2}, ctx),
  };

  // ===========================================================================
  // Header checks
  // ===========================================================================

  run("header range checks and folds", [&] {
    std::vector<Header> cases = {
      {0, 2, 163, 7, 6, 3}, {0, 4, 233, 74, 0, 0}, {1, 1, 0, 0, 0, 0}, {2, 8, 0, 0, 0, 0},
      {3, 1, 0, 0, 0, 0},   {0, 3, 163, 7, 6, 3},  {1, 0, 0, 0, 0, 0},  {1, 16, 0, 0, 0, 0},
      {0, 1, 112, 9, 0, 0}, {0, 1, 113, 9, 0, 0},  {0, 1, 571, 10, 5, 2}, {0, 1, 572, 10, 5, 2},
      {0, 1, 163, 163, 0, 0}, {0, 1, 163, 0, 0, 0}, {0, 1, 163, 162, 0, 0}, {0, 1, 163, 7, 6, 0},
      {0, 1, 163, 7, 7, 3}, {0, 1, 163, 6, 7, 3},  {0, 1, 163, 7, 0, 3},  {0, 1, 200, 187, 0, 0},
      {0, 1, 200, 186, 0, 0}, {0, 1, 571, 300, 0, 0}, {1, 1, 0, 0, 0, 0, 1}, {0, 1, 1023, 9, 0, 0},
    };
    b.start_job(2, true);
    bool ok = true;
    for (const auto &h : cases) {
      int folds;
      bool good = header_good(h, &folds);
      Rsp r = b.op(kOpHeader, 0, header_bytes(h));
      bool this_ok = r.error == !good && !r.wen;
      if (good) {
        this_ok &= dut->cv_valid_o && dut->cv_field_o == h.field && dut->cv_cofactor_o == h.cofactor;
        if (h.field == 0) {
          this_ok &= dut->cv_m_o == h.m && dut->cv_k1_o == h.k1 && dut->cv_k2_o == h.k2 &&
                     dut->cv_k3_o == h.k3 && dut->cv_penta_o == (h.k2 || h.k3) &&
                     dut->cv_folds_o == folds && dut->cv_field_bytes_o == (h.m + 7) / 8 &&
                     dut->cv_p_words_o == (h.m + 63) / 64 && dut->cv_field_candidates_o == 1;
        }
      } else {
        this_ok &= !dut->cv_valid_o;
      }
      if (!this_ok)
        std::printf("  header %d %d %d %d %d %d: error %d expected %d\n", h.field, h.cofactor,
                    h.m, h.k1, h.k2, h.k3, r.error, !good);
      ok &= this_ok;
    }
    b.op(kOpAbort);
    return ok;
  });

  // ===========================================================================
  // Derived constants
  // ===========================================================================

  run("n0inv, lengths and candidates of named curves", [&] {
    bool ok = true;
    for (auto &c : curves) {
      b.start_job(1, true);
      b.op(kOpHeader, 0, header_bytes(c.header));
      bool prime = c.header.field != 0;
      Rsp rp = b.op(kOpWrite, kCvP, from_bn(c.p));
      Rsp rn = b.op(kOpWrite, kCvN, from_bn(c.n));
      Rsp rh = b.op(kOpWrite, kCvHn, from_bn(c.hn));
      bool this_ok = !rp.error && !rn.error && !rh.error;
      int nb = BN_num_bits(c.n), hb = BN_num_bits(c.hn);
      this_ok &= dut->cv_n_bits_o == nb && dut->cv_n_words_o == (nb + 63) / 64 &&
                 dut->cv_scalar_bytes_o == (nb + 7) / 8 &&
                 dut->cv_candidates_o == candidates(c.n) && dut->cv_n_n0inv_o == n0inv(c.n, ctx) &&
                 dut->cv_ladder_len_o == hb + 64;
      bool coz = BN_is_odd(c.hn) && BN_mod_word(c.hn, 3) != 0;
      this_ok &= dut->cv_ladder_o == (coz ? kLadderCoz : kLadderXz);
      if (prime) {
        int pb = BN_num_bits(c.p);
        this_ok &= dut->cv_p_bits_o == pb && dut->cv_p_words_o == (pb + 63) / 64 &&
                   dut->cv_field_bytes_o == (pb + 7) / 8 &&
                   dut->cv_field_candidates_o == candidates(c.p) &&
                   dut->cv_p_n0inv_o == n0inv(c.p, ctx);
      } else {
        int m = c.header.m;
        this_ok &= dut->cv_p_bits_o == m && dut->cv_field_bytes_o == (m + 7) / 8;
      }
      Rsp rc = b.op(kOpCommit);
      this_ok &= !rc.error;
      if (!this_ok) std::printf("  %s: derived values differ\n", c.name);
      ok &= this_ok;
    }
    return ok;
  });

  run("random odd values against the reference", [&] {
    bool ok = true;
    b.start_job(4, true);
    b.op(kOpHeader, 0, header_bytes({1, 1, 0, 0, 0, 0}));
    BIGNUM *v = BN_new();
    for (int i = 0; i < 60; i++) {
      Bytes raw = random_bytes(rng);
      int bits = 2 + rng() % 575;
      // a run of leading ones of random length, crossing word edges
      int ones = 1 + rng() % 200;
      BN_lebin2bn(raw.data(), kBytes, v);
      BN_mask_bits(v, bits);
      for (int k = 0; k < ones && k < bits; k++) BN_set_bit(v, bits - 1 - k);
      BN_set_bit(v, 0);
      Rsp r = b.op(kOpWrite, i & 1 ? kCvN : kCvP, from_bn(v));
      int vb = BN_num_bits(v);
      bool this_ok = !r.error;
      if (i & 1) {
        this_ok &= dut->cv_n_bits_o == vb && dut->cv_candidates_o == candidates(v) &&
                   dut->cv_n_n0inv_o == n0inv(v, ctx);
      } else {
        this_ok &= dut->cv_p_bits_o == vb && dut->cv_field_candidates_o == candidates(v) &&
                   dut->cv_p_n0inv_o == n0inv(v, ctx);
      }
      if (!this_ok) std::printf("  value %d (%d bits, %d ones) differs\n", i, vb, leading_ones(v));
      ok &= this_ok;
    }
    for (int i = 0; i < 40; i++) {
      Bytes raw = random_bytes(rng);
      BN_lebin2bn(raw.data(), kBytes, v);
      BN_mask_bits(v, 1 + rng() % 576);
      if (i % 3 == 0) BN_mul_word(v, 3);
      BN_mask_bits(v, 576);
      Rsp r = b.op(kOpWrite, kCvHn, from_bn(v));
      bool coz = BN_is_odd(v) && BN_mod_word(v, 3) != 0;
      bool this_ok = !r.error && dut->cv_ladder_len_o == BN_num_bits(v) + 64 &&
                     dut->cv_ladder_o == (coz ? kLadderCoz : kLadderXz);
      if (!this_ok) std::printf("  h*n value %d differs\n", i);
      ok &= this_ok;
    }
    BN_free(v);
    b.op(kOpAbort);
    return ok;
  });

  run("even modulus is an error", [&] {
    b.start_job(4, true);
    b.op(kOpHeader, 0, header_bytes({1, 1, 0, 0, 0, 0}));
    Bytes v = from_bn(curves[0].p);
    v[0] &= 0xfe;
    Rsp rp = b.op(kOpWrite, kCvP, v);
    Rsp rn = b.op(kOpWrite, kCvN, v);
    b.op(kOpAbort);
    return rp.error && rn.error;
  });

  // ===========================================================================
  // Entries, commit and abort
  // ===========================================================================

  run("entries hold their own values and parameters", [&] {
    std::vector<std::vector<Bytes>> values(16, std::vector<Bytes>(16));
    for (int e = 0; e < 16; e++) {
      const Curve &c = curves[e % curves.size()];
      b.start_job(e, true);
      b.op(kOpHeader, 0, header_bytes(c.header));
      for (int v = 0; v < 16; v++) {
        if (v == kCvP) values[e][v] = from_bn(c.p);
        else if (v == kCvN) values[e][v] = from_bn(c.n);
        else if (v == kCvHn) values[e][v] = from_bn(c.hn);
        else values[e][v] = random_bytes(rng);
        b.op(kOpWrite, v, values[e][v]);
      }
      if (b.op(kOpCommit).error) return false;
    }
    bool ok = dut->valid_o == 0xffff;
    for (int i = 0; i < 200; i++) {
      int e = rng() % 16, v = rng() % 16;
      b.start_job(e, false);
      const Curve &c = curves[e % curves.size()];
      Rsp r = b.op(kOpRead, v);
      ok &= !r.error && r.wen && r.data == values[e][v];
      ok &= dut->cv_valid_o && dut->cv_n_bits_o == BN_num_bits(c.n) &&
            dut->cv_field_o == c.header.field;
    }
    return ok;
  });

  run("commit without a good header is refused", [&] {
    b.start_job(7, true);
    b.op(kOpHeader, 0, header_bytes({0, 1, 100, 9, 0, 0}));
    b.op(kOpWrite, kCvN, from_bn(curves[0].n));
    b.op(kOpWrite, kCvHn, from_bn(curves[0].n));
    Rsp r = b.op(kOpCommit);
    return r.error && !((dut->valid_o >> 7) & 1);
  });

  run("commit without n or h*n is refused", [&] {
    b.start_job(8, true);
    b.op(kOpHeader, 0, header_bytes(curves[5].header));
    b.op(kOpWrite, kCvN, from_bn(curves[5].n));
    Rsp r = b.op(kOpCommit);
    return r.error && !((dut->valid_o >> 8) & 1);
  });

  run("abort leaves the entry invalid", [&] {
    b.start_job(9, true);
    bool was_valid = (dut->valid_o >> 9) & 1;
    b.op(kOpHeader, 0, header_bytes(curves[0].header));
    bool invalid_in_load = !((dut->valid_o >> 9) & 1);
    Rsp r = b.op(kOpAbort);
    b.start_job(9, false);
    Rsp rd = b.op(kOpRead, 3);
    return was_valid && invalid_in_load && !r.error && !((dut->valid_o >> 9) & 1) &&
           !dut->cv_valid_o && rd.error;
  });

  run("abort alone invalidates a valid entry", [&] {
    b.start_job(11, true);
    b.op(kOpHeader, 0, header_bytes(curves[0].header));
    b.op(kOpWrite, kCvP, from_bn(curves[0].p));
    b.op(kOpWrite, kCvN, from_bn(curves[0].n));
    b.op(kOpWrite, kCvHn, from_bn(curves[0].hn));
    bool committed = !b.op(kOpCommit).error && ((dut->valid_o >> 11) & 1);
    b.start_job(11, true);
    Rsp r = b.op(kOpAbort);
    bool invalid = !((dut->valid_o >> 11) & 1);
    b.start_job(11, false);
    Rsp rd = b.op(kOpRead, 3);
    return committed && !r.error && invalid && !dut->cv_valid_o && rd.error;
  });

  // A slot bound to the entry that becomes valid during the load fails the
  // commit, and a bound slot of another entry does not.
  run("commit of an entry bound during the load is refused", [&] {
    auto load = [&](int e) {
      b.start_job(e, true);
      b.op(kOpHeader, 0, header_bytes(curves[0].header));
      b.op(kOpWrite, kCvP, from_bn(curves[0].p));
      b.op(kOpWrite, kCvN, from_bn(curves[0].n));
      b.op(kOpWrite, kCvHn, from_bn(curves[0].hn));
    };
    load(12);
    dut->entry_bound_i = 1u << 12;
    Rsp bound = b.op(kOpCommit);
    bool left_invalid = !((dut->valid_o >> 12) & 1);
    dut->entry_bound_i = 0;
    b.start_job(12, false);
    bool reads_invalid = !dut->cv_valid_o && b.op(kOpRead, kCvP).error;
    load(12);
    dut->entry_bound_i = 1u << 3;
    Rsp other = b.op(kOpCommit);
    bool valid_after = (dut->valid_o >> 12) & 1;
    dut->entry_bound_i = 0;
    return bound.error && left_invalid && reads_invalid && !other.error && valid_after;
  });

  // The curve-load program starts with an abort, so the abort must clear what
  // the same load staged before it.
  run("abort clears the values staged before it in the same load", [&] {
    b.start_job(13, true);
    b.op(kOpHeader, 0, header_bytes(curves[0].header));
    b.op(kOpWrite, kCvP, from_bn(curves[0].p));
    b.op(kOpWrite, kCvN, from_bn(curves[0].n));
    b.op(kOpWrite, kCvHn, from_bn(curves[0].hn));
    Rsp r = b.op(kOpAbort);
    b.op(kOpHeader, 0, header_bytes(curves[0].header));
    b.op(kOpWrite, kCvP, from_bn(curves[0].p));
    b.op(kOpWrite, kCvHn, from_bn(curves[0].hn));
    Rsp c = b.op(kOpCommit);
    return !r.error && c.error && !((dut->valid_o >> 13) & 1);
  });

  run("opened load drops a valid entry before any request", [&] {
    b.start_job(12, true);
    b.op(kOpHeader, 0, header_bytes(curves[0].header));
    b.op(kOpWrite, kCvP, from_bn(curves[0].p));
    b.op(kOpWrite, kCvN, from_bn(curves[0].n));
    b.op(kOpWrite, kCvHn, from_bn(curves[0].hn));
    bool committed = !b.op(kOpCommit).error && ((dut->valid_o >> 12) & 1);
    b.start_job(12, true);
    bool kept = (dut->valid_o >> 12) & 1;
    dut->load_open_i = 1;
    b.clock.tick();
    dut->load_open_i = 0;
    b.clock.tick();
    bool dropped = !((dut->valid_o >> 12) & 1);
    b.start_job(12, false);
    Rsp rd = b.op(kOpRead, 3);
    return committed && kept && dropped && !dut->cv_valid_o && rd.error && (dut->valid_o & 1);
  });

  run("staging ops outside a curve load are refused", [&] {
    b.start_job(0, false);
    Rsp rv = b.op(kOpRead, 3);
    Rsp w = b.op(kOpWrite, 3, random_bytes(rng));
    Rsp h = b.op(kOpHeader, 0, header_bytes(curves[0].header));
    Rsp c = b.op(kOpCommit);
    Rsp rv2 = b.op(kOpRead, 3);
    return w.error && h.error && c.error && (dut->valid_o & 1) && rv2.data == rv.data;
  });

  run("fixed latencies", [&] {
    b.start_job(10, true);
    Rsp h = b.op(kOpHeader, 0, header_bytes(curves[0].header));
    Rsp wa = b.op(kOpWrite, 1, random_bytes(rng));
    Rsp wp = b.op(kOpWrite, kCvP, from_bn(curves[0].p));
    Rsp wn = b.op(kOpWrite, kCvN, from_bn(curves[0].n));
    Rsp wh = b.op(kOpWrite, kCvHn, from_bn(curves[0].hn));
    Rsp rd = b.op(kOpRead, 1);
    Rsp c = b.op(kOpCommit);
    std::printf("  latency: HEADER %d, WRITE %d, WRITE P/N %d/%d, WRITE HN %d, READ %d, COMMIT %d\n",
                h.latency, wa.latency, wp.latency, wn.latency, wh.latency, rd.latency, c.latency);
    return h.latency == 2 && wa.latency == 2 && wp.latency == 66 && wn.latency == 66 &&
           wh.latency == 11 && rd.latency == 2 && c.latency == 2;
  });

  run("no assertion failed", [&] { return !Verilated::gotError(); });

  dut->final();
  delete dut;
  for (auto &c : curves) {
    BN_free(c.p);
    BN_free(c.n);
    BN_free(c.hn);
  }
  BN_CTX_free(ctx);
  return tally.finish("curvetab");
}
