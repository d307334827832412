// =============================================================================
// tests_arith.cpp : arithmetic corner cases, curve checks and cycle figures
// =============================================================================

#define OPENSSL_SUPPRESS_DEPRECATED

#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/err.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

// =============================================================================
// Integers modulo n
// =============================================================================

BN_CTX* bn_context() {
  static BN_CTX* shared = BN_CTX_new();
  return shared;
}

Bn mod_add(const Bn& left, const Bn& right, const Bn& n) {
  Bn result;
  BN_mod_add(result.get(), left.get(), right.get(), n.get(), bn_context());
  return result;
}

Bn mod_sub(const Bn& left, const Bn& right, const Bn& n) {
  Bn result;
  BN_mod_sub(result.get(), left.get(), right.get(), n.get(), bn_context());
  return result;
}

Bn mod_mul(const Bn& left, const Bn& right, const Bn& n) {
  Bn result;
  BN_mod_mul(result.get(), left.get(), right.get(), n.get(), bn_context());
  return result;
}

Bn mod_inv(const Bn& value, const Bn& n) {
  Bn result;
  if (!BN_mod_inverse(result.get(), value.get(), n.get(), bn_context())) fail("harness: no inverse mod n");
  return result;
}

Bn minus(const Bn& n, uint64_t value) {
  Bn result = n;
  BN_sub_word(result.get(), static_cast<BN_ULONG>(value));
  return result;
}

Bn plus(const Bn& n, uint64_t value) {
  Bn result = n;
  BN_add_word(result.get(), static_cast<BN_ULONG>(value));
  return result;
}

// byte string written as in RFC 7748, first byte first
std::vector<uint8_t> byte_string(const char* text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; text[i] && text[i + 1]; i += 2) {
    char pair[3] = {text[i], text[i + 1], 0};
    bytes.push_back(static_cast<uint8_t>(std::strtoul(pair, nullptr, 16)));
  }
  return bytes;
}

// =============================================================================
// Descriptors and deferred job checks
// =============================================================================

lzp::Descriptor keygen_job(int entry, int slot, uint64_t out) { return keygen(entry, slot, out, 0); }

lzp::Descriptor sign_job(int entry, int slot, uint64_t digest, uint64_t out) {
  return sign(entry, slot, digest, out, 0);
}

lzp::Descriptor verify_job(int entry, uint64_t key, uint64_t digest, uint64_t signature) {
  return verify(entry, key, digest, signature, 0);
}

lzp::Descriptor validate_job(int entry, uint64_t point) {
  lzp::Descriptor desc;
  desc.opcode = lzp::OpValidate;
  desc.curve = static_cast<uint8_t>(entry);
  desc.in[0] = point;
  return desc;
}

lzp::Descriptor x25519_job(int entry, uint64_t u, uint64_t scalar, uint64_t out, int slot = -1) {
  return slot >= 0 ? x25519(entry, u, scalar, out, lzp::FlagKeyInSlot, slot) : x25519(entry, u, scalar, out, 0);
}

lzp::Descriptor load_job(int entry, uint64_t block) {
  lzp::Descriptor desc;
  desc.opcode = lzp::OpCurveLoad;
  desc.curve = static_cast<uint8_t>(entry);
  desc.in[0] = block;
  return desc;
}

bool is_stop(const TestFailure& failure) {
  for (const char* prefix : {"timeout", "watchdog", "simulation stopped"})
    if (failure.message.rfind(prefix, 0) == 0) return true;
  return false;
}

// Waits for the job and keeps a mismatch as a deferred failure under its
// label, so that every corner of a list is reported. The record is consumed
// and the entropy count taken from the source, because the check that failed
// skipped both. A hang still ends the test.
bool wait_noted(Bench& bench, int ring, const std::string& label, JobResult* out = nullptr,
                uint64_t limit = 3000000) {
  try {
    JobResult result = bench.wait_job(ring, limit);
    if (out) *out = result;
    return true;
  } catch (const TestFailure& failure) {
    if (is_stop(failure)) throw;
    defer(label, failure.message);
    lzp::RingState& state = bench.model.rings[ring];
    state.cpl_cons = state.cpl_prod;
    bench.write(reg::ring(ring, reg::CplCons), state.cpl_cons);
    if (bench.pending.empty()) bench.model.entropy_used = bench.entropy.consumed;
    return false;
  }
}

bool run_noted(Bench& bench, int ring, const lzp::Descriptor& desc, const std::string& label,
               JobResult* out = nullptr, uint64_t limit = 3000000) {
  bench.submit(ring, desc);
  return wait_noted(bench, ring, label, out, limit);
}

// a check on a job's output, kept like a status mismatch
void note(bool good, const std::string& label, const std::string& details) {
  if (!good) defer(label, details);
}

// =============================================================================
// ECDSA against OpenSSL
// =============================================================================

// OpenSSL takes the leftmost bits(n) bits of the digest, so e goes in shifted
// up by the spare bits of its S bytes.
int openssl_verdict(const lzp::Curve& curve, const lzp::Point& key, const Bn& digest, const Bn& r, const Bn& s) {
  int S = curve.scalar_bytes;
  Bn shifted;
  BN_lshift(shifted.get(), digest.get(), 8 * S - curve.n.bits());
  auto bytes = shifted.bytes(S, true);

  EC_KEY* public_key = EC_KEY_new();
  EC_KEY_set_group(public_key, curve.group);
  EC_POINT* point = EC_POINT_new(curve.group);
  EC_POINT_set_affine_coordinates(curve.group, point, key.x.get(), key.y.get(), bn_context());
  EC_KEY_set_public_key(public_key, point);
  ECDSA_SIG* signature = ECDSA_SIG_new();
  ECDSA_SIG_set0(signature, BN_dup(r.get()), BN_dup(s.get()));
  int valid = ECDSA_do_verify(bytes.data(), S, signature, public_key);
  ECDSA_SIG_free(signature);
  EC_POINT_free(point);
  EC_KEY_free(public_key);
  ERR_clear_error();
  return valid;
}

std::vector<uint8_t> signature_bytes(const lzp::Curve& curve, const Bn& r, const Bn& s) {
  auto bytes = r.bytes(curve.scalar_bytes, false);
  auto s_bytes = s.bytes(curve.scalar_bytes, false);
  bytes.insert(bytes.end(), s_bytes.begin(), s_bytes.end());
  return bytes;
}

// =============================================================================
// Joint multiplication corners
// =============================================================================

// With Q = c*G every point of u1*G + u2*Q is a multiple of G, so the running
// sum of each usual evaluation order can be followed as an integer mod n and
// every addition that meets its addend (a doubling) or its negative (O) can
// be named.
class JointTrace {
 public:
  JointTrace(const Bn& n, const Bn& c) : n_(n), c_(c) {}

  std::set<std::string> events;

  void run(const Bn& u1, const Bn& u2) {
    msb_first(u1, u2);
    window2(u1, u2);
    wnaf(u1, u2);
    jsf(u1, u2);
    note("separate", u1, mod_mul(u2, c_, n_));
  }

 private:
  Bn multiple(long d1, long d2) const {
    Bn first = scaled(Bn(1), d1);
    return mod_add(first, scaled(c_, d2), n_);
  }

  Bn scaled(const Bn& value, long factor) const {
    Bn magnitude(static_cast<uint64_t>(factor < 0 ? -factor : factor));
    Bn product = mod_mul(value, magnitude, n_);
    return factor < 0 ? mod_sub(Bn(), product, n_) : product;
  }

  Bn twice(const Bn& value) const { return mod_add(value, value, n_); }

  void note(const std::string& form, const Bn& sum, const Bn& addend) {
    if (addend.is_zero()) {
      events.insert(form + " adds O");
      return;
    }
    if (sum.is_zero()) return;
    if (sum == addend) events.insert(form + " equal");
    if (mod_add(sum, addend, n_).is_zero()) events.insert(form + " negative");
  }

  void msb_first(const Bn& u1, const Bn& u2) {
    note("msb", Bn(1), c_);
    Bn sum;
    for (int i = std::max(u1.bits(), u2.bits()) - 1; i >= 0; --i) {
      sum = twice(sum);
      int d1 = u1.bit(i), d2 = u2.bit(i);
      if (!d1 && !d2) continue;
      Bn addend = multiple(d1, d2);
      note("msb", sum, addend);
      sum = mod_add(sum, addend, n_);
    }
  }

  void window2(const Bn& u1, const Bn& u2) {
    Bn sum;
    int top = (std::max(u1.bits(), u2.bits()) + 1) / 2;
    for (int i = top - 1; i >= 0; --i) {
      sum = twice(twice(sum));
      int d1 = u1.bit(2 * i) + 2 * u1.bit(2 * i + 1);
      int d2 = u2.bit(2 * i) + 2 * u2.bit(2 * i + 1);
      if (!d1 && !d2) continue;
      Bn addend = multiple(d1, d2);
      note("window2", sum, addend);
      sum = mod_add(sum, addend, n_);
    }
  }

  // width-4 NAF digits, least significant first
  static std::vector<int> naf(const Bn& scalar) {
    std::vector<int> digits;
    Bn k = scalar;
    while (!k.is_zero()) {
      int digit = 0;
      if (BN_is_odd(k.get())) {
        digit = static_cast<int>(BN_mod_word(k.get(), 16));
        if (digit >= 8) digit -= 16;
        if (digit > 0)
          BN_sub_word(k.get(), static_cast<BN_ULONG>(digit));
        else
          BN_add_word(k.get(), static_cast<BN_ULONG>(-digit));
      }
      digits.push_back(digit);
      BN_rshift1(k.get(), k.get());
    }
    return digits;
  }

  void wnaf(const Bn& u1, const Bn& u2) {
    auto d1 = naf(u1), d2 = naf(u2);
    check_digits(d1, u1, "NAF");
    check_digits(d2, u2, "NAF");
    Bn sum;
    for (int i = static_cast<int>(std::max(d1.size(), d2.size())) - 1; i >= 0; --i) {
      sum = twice(sum);
      int a = i < static_cast<int>(d1.size()) ? d1[i] : 0;
      int b = i < static_cast<int>(d2.size()) ? d2[i] : 0;
      if (a) {
        Bn addend = multiple(a, 0);
        note("wnaf4", sum, addend);
        sum = mod_add(sum, addend, n_);
      }
      if (b) {
        Bn addend = multiple(0, b);
        note("wnaf4", sum, addend);
        sum = mod_add(sum, addend, n_);
      }
    }
  }

  // joint sparse form (Solinas), digits in {-1, 0, 1}
  void jsf(const Bn& u1, const Bn& u2) {
    note("jsf", Bn(1), c_);
    note("jsf", Bn(1), mod_sub(Bn(), c_, n_));
    Bn k[2] = {u1, u2};
    int carry[2] = {0, 0};
    std::vector<int> digits[2];
    while (!k[0].is_zero() || !k[1].is_zero() || carry[0] || carry[1]) {
      int low[2], digit[2];
      for (int i = 0; i < 2; ++i) low[i] = static_cast<int>((BN_mod_word(k[i].get(), 8) + carry[i]) % 8);
      for (int i = 0; i < 2; ++i) {
        if (low[i] % 2 == 0) {
          digit[i] = 0;
          continue;
        }
        digit[i] = low[i] % 4 == 1 ? 1 : -1;
        if ((low[i] == 3 || low[i] == 5) && low[1 - i] % 4 == 2) digit[i] = -digit[i];
      }
      for (int i = 0; i < 2; ++i) {
        if (2 * carry[i] == 1 + digit[i]) carry[i] = 1 - carry[i];
        BN_rshift1(k[i].get(), k[i].get());
        digits[i].push_back(digit[i]);
      }
    }
    check_digits(digits[0], u1, "JSF");
    check_digits(digits[1], u2, "JSF");
    Bn sum;
    for (int i = static_cast<int>(digits[0].size()) - 1; i >= 0; --i) {
      sum = twice(sum);
      if (!digits[0][i] && !digits[1][i]) continue;
      Bn addend = multiple(digits[0][i], digits[1][i]);
      note("jsf", sum, addend);
      sum = mod_add(sum, addend, n_);
    }
  }

  static void check_digits(const std::vector<int>& digits, const Bn& scalar, const char* form) {
    Bn value, term;
    for (int i = static_cast<int>(digits.size()) - 1; i >= 0; --i) {
      BN_lshift1(value.get(), value.get());
      if (digits[i] > 0) BN_add_word(value.get(), static_cast<BN_ULONG>(digits[i]));
      if (digits[i] < 0) BN_sub_word(value.get(), static_cast<BN_ULONG>(-digits[i]));
    }
    if (value != scalar) fail(std::string("harness: ") + form + " digits do not add up to " + scalar.hex());
  }

  const Bn& n_;
  Bn c_;
};

struct VerifyCase {
  std::string label;
  Bn c;   // Q = c*G
  Bn u1;
  Bn u2;
  bool wrong_r = false;
  bool digest_is_n = false;
  std::string family;  // empty for the named corners
};

// Every evaluation order must meet its addend and its negative at least once.
const char* const RequiredEvents[] = {"msb equal",    "msb negative",    "window2 equal", "window2 negative",
                                      "wnaf4 equal",  "wnaf4 negative",  "jsf equal",     "jsf negative",
                                      "separate equal", "separate negative"};

std::vector<VerifyCase> verify_cases(Bench& bench, const lzp::Curve& curve) {
  const Bn& n = curve.n;
  std::vector<VerifyCase> cases;
  auto add = [&](const std::string& label, const Bn& c, const Bn& u1, const Bn& u2) {
    VerifyCase item;
    item.label = label;
    item.c = c;
    item.u1 = u1;
    item.u2 = u2;
    cases.push_back(item);
    return &cases.back();
  };

  // named corners
  Bn u1 = random_scalar(bench, n), u2 = random_scalar(bench, n);
  add("Q = G", Bn(1), u1, u2);
  add("Q = -G", minus(n, 1), random_scalar(bench, n), random_scalar(bench, n));
  Bn same = random_scalar(bench, n);
  add("Q = G, u1 = u2", Bn(1), same, same);
  add("Q = -G, u1 = u2, sum O", minus(n, 1), same, same);
  add("Q = G, wrong r", Bn(1), u1, u2)->wrong_r = true;
  add("u1 = 0", random_scalar(bench, n), Bn(), random_scalar(bench, n));
  add("u1 = 0, e = n", random_scalar(bench, n), Bn(), random_scalar(bench, n))->digest_is_n = true;
  for (uint64_t small : {1, 2, 3}) add("u2 = " + std::to_string(small), random_scalar(bench, n), random_scalar(bench, n), Bn(small));
  Bn free1 = random_scalar(bench, n), free2 = random_scalar(bench, n);
  add("Q = -(u1/u2)G, sum O", mod_sub(Bn(), mod_mul(free1, mod_inv(free2, n), n), n), free1, free2);
  add("u1*G = u2*Q", Bn(2), mod_mul(Bn(2), free2, n), free2);

  // Pool for the evaluation orders. Q = -G or -2G with u1 = u2 + d or
  // 2*u2 + d keeps the running sum small for the whole length of the scalar.
  std::vector<VerifyCase> pool;
  Bn half = n;
  BN_rshift1(half.get(), half.get());
  for (uint64_t delta : {1, 2, 3, 5}) {
    Bn base = random_scalar(bench, half);
    VerifyCase item;
    item.c = minus(n, 1);
    item.u2 = base;
    item.u1 = plus(base, delta);
    item.label = "Q = -G, u1 = u2 + " + std::to_string(delta);
    item.family = "long";
    pool.push_back(item);
    base = random_scalar(bench, half);
    BN_rshift1(base.get(), base.get());
    item.c = minus(n, 2);
    item.u2 = base;
    Bn doubled = base;
    BN_lshift1(doubled.get(), doubled.get());
    item.u1 = plus(doubled, delta);
    item.label = "Q = -2G, u1 = 2*u2 + " + std::to_string(delta);
    pool.push_back(item);
  }
  for (uint64_t c : {1, 2, 3, 0x100 - 1, 0x100 - 2, 0x100 - 3}) {
    Bn multiplier = c < 0x80 ? Bn(c) : minus(n, 0x100 - c);
    std::string name = c < 0x80 ? std::to_string(c) : "-" + std::to_string(0x100 - c);
    for (uint64_t a = 0; a < 8; ++a)
      for (uint64_t b = 1; b < 8; ++b) {
        VerifyCase item;
        item.c = multiplier;
        item.u1 = Bn(a);
        item.u2 = Bn(b);
        item.label = "Q = " + name + "G, u1 = " + std::to_string(a) + ", u2 = " + std::to_string(b);
        item.family = c < 0x80 ? "small c" : "small -c";
        pool.push_back(item);
      }
  }

  // Greedy cover of every event in each family of the pool, so that long
  // scalars, small positive c and small negative c each meet them.
  std::set<std::string> covered, events;
  std::vector<std::set<std::string>> pool_events;
  for (const auto& item : pool) {
    JointTrace trace(n, item.c);
    trace.run(item.u1, item.u2);
    pool_events.emplace_back();
    for (const auto& event : trace.events) pool_events.back().insert(event + " [" + item.family + "]");
  }
  for (;;) {
    size_t best = pool.size();
    size_t best_gain = 0;
    for (size_t i = 0; i < pool.size(); ++i) {
      size_t gain = 0;
      for (const auto& event : pool_events[i]) gain += !covered.count(event);
      if (gain > best_gain) {
        best = i;
        best_gain = gain;
      }
    }
    if (best == pool.size()) break;
    covered.insert(pool_events[best].begin(), pool_events[best].end());
    cases.push_back(pool[best]);
  }
  for (const auto& item : cases) {
    JointTrace trace(n, item.c);
    trace.run(item.u1, item.u2);
    events.insert(trace.events.begin(), trace.events.end());
  }
  for (const char* event : RequiredEvents)
    if (!events.count(event)) fail(std::string("harness: no VERIFY case gives the event ") + event);
  std::string list;
  for (const auto& event : events) list += (list.empty() ? "" : ", ") + event;
  std::printf("  %s: %zu VERIFY cases, events %s\n", curve.name.c_str(), cases.size(), list.c_str());
  return cases;
}

// A signature for chosen u1, u2 and Q = c*G: R = u1*G + u2*Q, r = x(R) mod n,
// s = r/u2 and e = u1*s, so that the verifier's e/s and r/s are u1 and u2.
enum CornerSet { CornersAll, CornersNamed, CornersOrders };

void verify_corners(Bench& bench, const char* name, CornerSet set) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve);
  const Bn& n = curve.n;

  for (const auto& item : verify_cases(bench, curve)) {
    if ((set == CornersNamed && !item.family.empty()) || (set == CornersOrders && item.family.empty())) continue;
    lzp::Point key = curve.mul(item.c, curve.generator());
    lzp::Point sum = curve.mul(mod_add(item.u1, mod_mul(item.u2, item.c, n), n), curve.generator());
    Bn r;
    if (sum.infinity)
      r = random_scalar(bench, n);
    else
      BN_nnmod(r.get(), sum.x.get(), n.get(), bn_context());
    if (item.wrong_r) r = mod_add(r, Bn(1), n);
    if (r.is_zero()) fail("harness: r = 0 for " + item.label);
    Bn s = mod_mul(r, mod_inv(item.u2, n), n);
    Bn digest = mod_mul(item.u1, s, n);
    if (item.digest_is_n) digest = n;

    int verdict = openssl_verdict(curve, key, digest, r, s);
    uint8_t expected = verdict == 1 ? lzp::StOk : lzp::StVerifyFail;
    if (sum.infinity && verdict == 1) fail("harness: OpenSSL accepts a sum of O for " + item.label);

    uint64_t key_address = place_point(bench, curve, key, false, 0);
    uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);
    uint64_t signature_address = place_bytes(bench, signature_bytes(curve, r, s), 0);
    bench.submit(0, verify_job(0, key_address, digest_address, signature_address));
    const lzp::Expected& predicted = bench.pending.back().expected;
    if (predicted.status != expected)
      fail(std::string("harness: model predicts ") + lzp::status_name(predicted.status) + ", OpenSSL " +
           lzp::status_name(expected) + " for " + item.label);
    wait_noted(bench, 0, curve.name + " VERIFY " + item.label);
  }
}

// =============================================================================
// Scalar ranges
// =============================================================================

// Scalars 0, 1, 2, 3, n-1, n and n+1. On a curve with h = 4 the blinded
// scalar k + r*4n has the prefix r*n two steps before the end when k < 4, so
// the ladder of a subgroup point passes through O there whatever the blinding
// word is. With k = n-1 the ladder's second point ends at n*P = O.
enum EdgeParts { EdgeMemory = 1, EdgeSlot = 2, EdgeEcdh = 4, EdgeSign = 8 };

void scalar_edges(Bench& bench, const char* name, int parts, const std::set<int>& picks) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  bench.cycle_limit = 40000000;
  boot_with_curve(bench, curve);
  const Bn& n = curve.n;
  int F = curve.field_bytes;
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  const Bn scalars[] = {Bn(), Bn(1), Bn(2), Bn(3), minus(n, 1), n, plus(n, 1)};
  const char* names[] = {"0", "1", "2", "3", "n-1", "n", "n+1"};
  std::string prefix = curve.name + " ";

  if (parts & EdgeMemory) {
    for (int i = 0; i < 7; ++i) {
      if (!picks.count(i)) continue;
      uint64_t scalar = place_scalar(bench, curve, scalars[i], false, 0);
      uint64_t out = bench.alloc(2 * F);
      JobResult result;
      std::string label = prefix + "POINT_MUL k = " + names[i];
      if (run_noted(bench, 0, point_mul(0, in, scalar, out, 0), label, &result) && scalars[i] < n)
        check_point_mul(bench, curve, result, scalars[i], point, out, false);
    }
    // a point outside the subgroup
    if (curve.cofactor > 1) {
      lzp::Point full = group_point(bench, curve);
      while (curve.mul(n, full).infinity) full = group_point(bench, curve);
      uint64_t full_in = place_point(bench, curve, full, false, 0);
      for (int i : {1, 4}) {
        if (!picks.count(i)) continue;
        uint64_t scalar = place_scalar(bench, curve, scalars[i], false, 0);
        uint64_t out = bench.alloc(2 * F);
        JobResult result;
        std::string label = prefix + "POINT_MUL outside the subgroup k = " + names[i];
        if (run_noted(bench, 0, point_mul(0, full_in, scalar, out, 0), label, &result))
          check_point_mul(bench, curve, result, scalars[i], full, out, false);
      }
    }
  }

  if (parts & EdgeSlot) {
    for (int i : {0, 1, 2, 4, 5, 6}) {
      if (!picks.count(i)) continue;
      bench.key_window(0, 6, scalars[i], lzp::KeyMeta::ec(0));
      uint64_t out = bench.alloc(2 * F);
      JobResult result;
      std::string label = prefix + "POINT_MUL slot k = " + names[i];
      if (run_noted(bench, 0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 6), label, &result) && scalars[i] < n)
        check_point_mul(bench, curve, result, scalars[i], point, out, false);
    }
  }

  if (parts & EdgeEcdh) {
    std::vector<bool> modes = {false};
    if (curve.cofactor > 1) modes.push_back(true);
    for (bool cofactor : modes) {
      lzp::Point peer = cofactor ? group_point(bench, curve) : point;
      uint64_t peer_in = place_point(bench, curve, peer, false, 0);
      for (int i : {0, 1, 4, 5, 6}) {
        if (!picks.count(i)) continue;
        bench.key_window(0, 7, scalars[i], lzp::KeyMeta::ec(0));
        uint64_t out = bench.alloc(F);
        JobResult result;
        std::string label = prefix + (cofactor ? "cofactor" : "plain") + " ECDH d = " + names[i];
        if (run_noted(bench, 0, ecdh(0, peer_in, out, cofactor ? lzp::FlagCofactor : 0, 7), label, &result))
          check_ecdh(bench, curve, result, scalars[i], peer, cofactor, out, false);
      }
    }
  }

  if (parts & EdgeSign) {
    Bn digest = random_digest(bench, curve);
    uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);
    for (int i : {0, 1, 2, 4, 5, 6}) {
      if (!picks.count(i)) continue;
      bench.key_window(0, 8, scalars[i], lzp::KeyMeta::ec(0));
      uint64_t out = bench.alloc(2 * curve.scalar_bytes);
      JobResult result;
      std::string label = prefix + "SIGN d = " + names[i];
      if (!run_noted(bench, 0, sign_job(0, 8, digest_address, out), label, &result)) continue;
      if (result.record.status != lzp::StOk) continue;
      lzp::Point key = curve.mul(scalars[i], curve.generator());
      auto raw = bench.memory.read(out, 2 * curve.scalar_bytes);
      Bn r = Bn::from_bytes(raw.data(), curve.scalar_bytes, false);
      Bn s = Bn::from_bytes(raw.data() + curve.scalar_bytes, curve.scalar_bytes, false);
      note(openssl_verdict(curve, key, digest, r, s) == 1, label + " signature", "OpenSSL rejects the signature");
    }
  }
}

// =============================================================================
// Curve loads
// =============================================================================

constexpr size_t HeaderBytes = 16;
constexpr size_t ValueBytes  = 72;
enum BlockValue { ValueP = 0, ValueA, ValueB, ValueGx, ValueGy, ValueN };

Bn block_value(const std::vector<uint8_t>& block, int index) {
  return Bn::from_bytes(block.data() + HeaderBytes + ValueBytes * index, ValueBytes, false);
}

std::vector<uint8_t> with_value(std::vector<uint8_t> block, int index, const Bn& value) {
  auto bytes = value.bytes(ValueBytes, false);
  std::copy(bytes.begin(), bytes.end(), block.begin() + HeaderBytes + ValueBytes * index);
  return block;
}

std::vector<uint8_t> prime_block(const Bn& p, const Bn& a, const Bn& b, const Bn& gx, const Bn& gy, const Bn& n,
                                 int cofactor) {
  std::vector<uint8_t> block(HeaderBytes + 6 * ValueBytes, 0);
  block[0] = static_cast<uint8_t>(lzp::FieldType::Prime);
  block[1] = static_cast<uint8_t>(cofactor);
  const Bn* values[6] = {&p, &a, &b, &gx, &gy, &n};
  for (int i = 0; i < 6; ++i) block = with_value(block, i, *values[i]);
  return block;
}

// Loads a good block into the entry, then the refused one, which must leave
// the entry invalid (the Commit Rule) so that a job naming it gets BAD_CURVE.
void expect_refused(Bench& bench, int entry, const std::vector<uint8_t>& good, const std::vector<uint8_t>& bad,
                    const std::string& label, const lzp::Descriptor& probe) {
  bench.submit(0, load_job(entry, place_bytes(bench, good, 0)));
  if (bench.pending.back().expected.status != lzp::StOk) fail("harness: model refuses the good block before " + label);
  wait_noted(bench, 0, label + ", good load before it");

  bench.submit(0, load_job(entry, place_bytes(bench, bad, 0)));
  const lzp::Expected& expected = bench.pending.back().expected;
  if (expected.status != lzp::StCurveError) fail("harness: model accepts the block for " + label);
  std::printf("  %-44s model: %s\n", label.c_str(), expected.note.c_str());
  wait_noted(bench, 0, label, nullptr, 1000000);
  uint32_t valid = bench.read(reg::CurveValid) & 0xFFFF;
  note(valid == bench.model.curve_valid_mask(), label + ", CURVE_VALID",
       "read " + hex(valid) + ", expected " + hex(bench.model.curve_valid_mask()));
  run_noted(bench, 0, probe, label + ", job on the entry");
}

std::vector<uint8_t> with_header(std::vector<uint8_t> block, size_t offset, uint8_t value) {
  block[offset] = value;
  return block;
}

// Order of a point of a small curve, found by adding it to itself.
Bn small_order(const lzp::Curve& curve, const lzp::Point& point, uint64_t limit) {
  lzp::Point multiple = point;
  for (uint64_t count = 1; count <= limit; ++count) {
    if (multiple.infinity) return Bn(count);
    multiple = curve.add(multiple, point);
  }
  fail("harness: point order above " + std::to_string(limit));
}

// =============================================================================
// X25519
// =============================================================================

bool openssl_x25519(const std::vector<uint8_t>& scalar, const std::vector<uint8_t>& u, std::vector<uint8_t>& secret) {
  EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, scalar.data(), 32);
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), 32);
  EVP_PKEY_CTX* derive = EVP_PKEY_CTX_new(own, nullptr);
  secret.assign(32, 0);
  size_t length = secret.size();
  bool derived = EVP_PKEY_derive_init(derive) == 1 && EVP_PKEY_derive_set_peer(derive, peer) == 1 &&
                 EVP_PKEY_derive(derive, secret.data(), &length) == 1;
  EVP_PKEY_CTX_free(derive);
  EVP_PKEY_free(peer);
  EVP_PKEY_free(own);
  ERR_clear_error();
  return derived;
}

void boot_x25519(Bench& bench, int entry) {
  boot(bench);
  bench.setup_ring(0);
  bench.submit(0, load_job(entry, place_bytes(bench, lzp::curve25519_block(), 0)));
  bench.wait_job(0, 1000000);
}

Bn field_prime_25519() {
  Bn p;
  BN_set_bit(p.get(), 255);
  BN_sub_word(p.get(), 19);
  return p;
}

// One X25519 job, its result checked against the expected bytes when given.
void x25519_case(Bench& bench, int entry, const std::vector<uint8_t>& scalar, const std::vector<uint8_t>& u,
                 const std::string& label, const std::vector<uint8_t>& expected, int slot = -1) {
  uint64_t u_address = place_bytes(bench, u, 3);
  uint64_t scalar_address = 0;
  if (slot >= 0)
    bench.key_window(0, slot, Bn::from_bytes(scalar.data(), 32, false), lzp::KeyMeta::ec(entry));
  else
    scalar_address = place_bytes(bench, scalar, 5);
  uint64_t out = bench.alloc(32, 1);
  bench.submit(0, x25519_job(entry, u_address, scalar_address, out, slot));
  const lzp::Expected& predicted = bench.pending.back().expected;
  if (!expected.empty()) {
    if (predicted.status != lzp::StOk || predicted.writes.empty() || predicted.writes[0].second != expected)
      fail("harness: model misses the expected value for " + label);
  }
  JobResult result;
  if (!wait_noted(bench, 0, "X25519 " + label, &result)) return;
  if (!expected.empty())
    note(bench.memory.read(out, 32) == expected, "X25519 " + label + " value",
         bytes_hex(bench.memory.read(out, 32)) + " instead of " + bytes_hex(expected));
}

// =============================================================================
// Cycle figures
// =============================================================================

void print_figure(const lzp::Curve& curve, const char* program, const JobResult& result) {
  std::printf("  %s %s: %llu cycles at the ports, %u in the record\n", curve.name.c_str(), program,
              static_cast<unsigned long long>(result.port_cycles()), result.record.cycles);
}

void keygen_figure(Bench& bench, const lzp::Curve& curve) {
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  bench.step(50);
  auto result = bench.run(0, keygen_job(0, 20, out), 3000000);
  print_figure(curve, "KEYGEN", result);
  auto raw = bench.memory.read(out, 2 * curve.field_bytes);
  int F = curve.field_bytes;
  lzp::Point seen = lzp::Point::at(Bn::from_bytes(raw.data(), F, false), Bn::from_bytes(raw.data() + F, F, false));
  if (!(seen == curve.openssl_mul(result.expected.key, curve.generator())))
    fail("KEYGEN public key differs from OpenSSL's d*G");
}

void ecdh_figure(Bench& bench, const lzp::Curve& curve) {
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, 21, key, lzp::KeyMeta::ec(0));
  lzp::Point peer = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, peer, false, 0);
  uint64_t out = bench.alloc(curve.field_bytes);
  bench.step(50);
  auto result = bench.run(0, ecdh(0, in, out, 0, 21), 3000000);
  print_figure(curve, "ECDH", result);
  check_ecdh(bench, curve, result, key, peer, false, out, false);
}

void sign_verify_figure(Bench& bench, const lzp::Curve& curve, bool sign, bool verify) {
  Bn key = random_scalar(bench, curve.n);
  lzp::Point public_key = curve.mul(key, curve.generator());
  Bn digest = random_digest(bench, curve);
  uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);
  Bn r, s;
  if (sign) {
    bench.key_window(0, 22, key, lzp::KeyMeta::ec(0));
    uint64_t out = bench.alloc(2 * curve.scalar_bytes);
    bench.step(50);
    auto result = bench.run(0, sign_job(0, 22, digest_address, out), 3000000);
    print_figure(curve, "SIGN", result);
    r = result.expected.result.x;
    s = result.expected.result.y;
    if (openssl_verdict(curve, public_key, digest, r, s) != 1) fail("OpenSSL rejects the model's signature");
  } else {
    // a signature made by the model's own arithmetic
    Bn nonce = random_scalar(bench, curve.n);
    BN_nnmod(r.get(), curve.mul(nonce, curve.generator()).x.get(), curve.n.get(), bn_context());
    s = mod_mul(mod_inv(nonce, curve.n), mod_add(digest, mod_mul(r, key, curve.n), curve.n), curve.n);
    if (openssl_verdict(curve, public_key, digest, r, s) != 1) fail("harness: OpenSSL rejects the test signature");
  }
  if (!verify) return;
  uint64_t key_address = place_point(bench, curve, public_key, false, 0);
  uint64_t signature_address = place_bytes(bench, signature_bytes(curve, r, s), 0);
  bench.step(50);
  auto result = bench.run(0, verify_job(0, key_address, digest_address, signature_address), 3000000);
  print_figure(curve, "VERIFY", result);
  if (result.record.status != lzp::StOk) fail("VERIFY rejects a good signature");
}


// -----------------------------------------------------------------------------
// Reads in flight
// -----------------------------------------------------------------------------

// Places bytes so that a 4 KiB boundary falls before_page bytes into them, or
// at their start for 4096.
uint64_t place_across(Bench& bench, const std::vector<uint8_t>& bytes, int before_page) {
  uint64_t region = bench.alloc(bytes.size() + 8192);
  uint64_t address = ((region + 4095) & ~4095ull) + 4096 - static_cast<uint64_t>(before_page);
  bench.memory.write(address, bytes);
  return address;
}

size_t curve_load_peak(Bench& bench, const lzp::Curve& curve, uint32_t latency, int before_page) {
  auto block = curve.parameter_block();
  lzp::Descriptor desc;
  desc.opcode = lzp::OpCurveLoad;
  desc.curve = 1;
  desc.in[0] = place_across(bench, block, before_page);
  bench.step(50);
  bench.memory.read_latency = latency;
  bench.memory.reads_peak = 0;
  auto result = bench.run(0, desc, 1500000);
  bench.memory.read_latency = 10;
  if (result.record.status != lzp::StOk) fail("CURVE_LOAD of " + curve.name + " failed");
  return bench.memory.reads_peak;
}

size_t verify_peak(Bench& bench, const lzp::Curve& curve, uint32_t latency, bool across) {
  Bn key = random_scalar(bench, curve.n);
  lzp::Point public_key = curve.mul(key, curve.generator());
  Bn digest = random_digest(bench, curve);
  Bn nonce = random_scalar(bench, curve.n);
  Bn r, s;
  BN_nnmod(r.get(), curve.mul(nonce, curve.generator()).x.get(), curve.n.get(), bn_context());
  s = mod_mul(mod_inv(nonce, curve.n), mod_add(digest, mod_mul(r, key, curve.n), curve.n), curve.n);
  auto key_bytes = point_bytes(curve, public_key, false);
  auto digest_bytes = digest.bytes(curve.scalar_bytes, false);
  auto signature = signature_bytes(curve, r, s);
  int before_page = across ? 4 : 4096;
  uint64_t key_address = place_across(bench, key_bytes, before_page);
  uint64_t digest_address = place_across(bench, digest_bytes, before_page);
  uint64_t signature_address = place_across(bench, signature, before_page);
  bench.step(50);
  bench.memory.read_latency = latency;
  bench.memory.reads_peak = 0;
  auto result = bench.run(0, verify_job(0, key_address, digest_address, signature_address), 3000000);
  bench.memory.read_latency = 10;
  if (result.record.status != lzp::StOk) fail("VERIFY rejects a good signature");
  return bench.memory.reads_peak;
}

void expect_peak(const char* what, uint32_t latency, size_t peak, size_t expected) {
  std::printf("  %s at read latency %u: %zu reads in flight\n", what, latency, peak);
  if (peak != expected)
    fail(std::string(what) + " at read latency " + std::to_string(latency) + ": " + std::to_string(peak) +
         " reads in flight, " + std::to_string(expected) + " expected");
}

}  // namespace

// =============================================================================
// VERIFY corners
// =============================================================================

LZP_TEST(verify_corners_sect163k1, 1001) { verify_corners(bench, "sect163k1", CornersAll); }
LZP_LONG_TEST(verify_corners_sect283k1, 1002) { verify_corners(bench, "sect283k1", CornersAll); }
LZP_LONG_TEST(verify_corners_secp256r1, 1003) { verify_corners(bench, "secp256r1", CornersNamed); }
LZP_LONG_TEST(verify_orders_secp256r1, 1006) { verify_corners(bench, "secp256r1", CornersOrders); }

// Public keys that the input checks refuse before any comparison: points of
// order 2 and 4 and outside the subgroup on sect283k1, the all-zero encoding
// of O, and x not below p.
LZP_TEST(verify_key_checks, 1004) {
  const lzp::Curve& k283 = lzp::Curve::named("sect283k1");
  const lzp::Curve& p256 = lzp::Curve::named("secp256r1");
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 0, k283);
  bench.load_curve(0, 1, p256);

  auto attempt = [&](int entry, const lzp::Curve& curve, const lzp::Point& key, const std::string& label) {
    Bn digest = random_digest(bench, curve);
    Bn r = random_scalar(bench, curve.n), s = random_scalar(bench, curve.n);
    uint64_t key_address = place_point(bench, curve, key, false, 0);
    uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);
    bench.submit(0, verify_job(entry, key_address, digest_address, place_bytes(bench, signature_bytes(curve, r, s), 0)));
    if (bench.pending.back().expected.status != lzp::StPointInvalid)
      fail("harness: model does not refuse the key for " + label);
    wait_noted(bench, 0, label);
  };

  attempt(0, k283, small_order_point(k283, 2, 21), "sect283k1 key of order 2");
  attempt(0, k283, small_order_point(k283, 4, 23), "sect283k1 key of order 4");
  lzp::Point outside = group_point(bench, k283);
  while (k283.mul(k283.n, outside).infinity) outside = group_point(bench, k283);
  attempt(0, k283, outside, "sect283k1 key outside the subgroup");
  attempt(0, k283, lzp::Point::at(Bn(), Bn()), "sect283k1 all-zero key");
  attempt(1, p256, lzp::Point::at(Bn(), Bn()), "P-256 all-zero key");
  lzp::Point wide = lzp::Point::at(p256.p, p256.gy);
  attempt(1, p256, wide, "P-256 key with x = p");
}

// r and s outside [1, n-1] fail after the key checks, and a bad key with a bad
// r still gives POINT_INVALID.
LZP_TEST(verify_rs_range, 1005) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  const Bn& n = curve.n;
  Bn key = random_scalar(bench, n);
  lzp::Point public_key = curve.mul(key, curve.generator());
  Bn digest = random_digest(bench, curve);
  Bn nonce = random_scalar(bench, n), r, s;
  BN_nnmod(r.get(), curve.mul(nonce, curve.generator()).x.get(), n.get(), bn_context());
  s = mod_mul(mod_inv(nonce, n), mod_add(digest, mod_mul(r, key, n), n), n);
  if (openssl_verdict(curve, public_key, digest, r, s) != 1) fail("harness: OpenSSL rejects the test signature");
  uint64_t key_address = place_point(bench, curve, public_key, false, 0);
  uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);

  Bn r_above, s_above;
  BN_add(r_above.get(), n.get(), r.get());
  BN_add(s_above.get(), n.get(), s.get());
  struct Pair {
    const char* label;
    Bn r;
    Bn s;
  } pairs[] = {{"r = 0", Bn(), s},         {"s = 0", r, Bn()},         {"r = n", n, s},
               {"s = n", r, n},            {"r = n + r", r_above, s},  {"s = n + s", r, s_above},
               {"good signature", r, s}};
  for (const auto& pair : pairs) {
    if (pair.r.bits() > 8 * curve.scalar_bytes || pair.s.bits() > 8 * curve.scalar_bytes)
      fail(std::string("harness: ") + pair.label + " does not fit in S bytes");
    int verdict = openssl_verdict(curve, public_key, digest, pair.r, pair.s);
    bench.submit(0, verify_job(0, key_address, digest_address, place_bytes(bench, signature_bytes(curve, pair.r, pair.s), 0)));
    uint8_t expected = verdict == 1 ? lzp::StOk : lzp::StVerifyFail;
    if (bench.pending.back().expected.status != expected)
      fail(std::string("harness: model and OpenSSL disagree for ") + pair.label);
    wait_noted(bench, 0, std::string("VERIFY ") + pair.label);
  }

  // the key check comes first
  lzp::Point off = public_key;
  off.y = curve.add(off.y, Bn(1));
  bench.submit(0, verify_job(0, place_point(bench, curve, off, false, 0), digest_address,
                             place_bytes(bench, signature_bytes(curve, Bn(), s), 0)));
  if (bench.pending.back().expected.status != lzp::StPointInvalid) fail("harness: model misses the bad key");
  wait_noted(bench, 0, "VERIFY key off the curve with r = 0");
}

// =============================================================================
// Scalar ranges
// =============================================================================

LZP_TEST(scalar_edges_secp128r2, 1011) {
  scalar_edges(bench, "secp128r2", EdgeMemory | EdgeSlot | EdgeEcdh | EdgeSign, {0, 1, 2, 3, 4, 5, 6});
}
LZP_LONG_TEST(scalar_edges_secp256r1, 1012) {
  scalar_edges(bench, "secp256r1", EdgeMemory | EdgeSlot | EdgeEcdh | EdgeSign, {0, 1, 2, 4, 5, 6});
}
LZP_LONG_TEST(scalar_edges_secp521r1_memory, 1013) { scalar_edges(bench, "secp521r1", EdgeMemory, {0, 1, 4, 5, 6}); }
LZP_LONG_TEST(scalar_edges_secp521r1_slot, 1014) { scalar_edges(bench, "secp521r1", EdgeSlot, {0, 1, 4, 5, 6}); }
LZP_LONG_TEST(scalar_edges_secp521r1_ecdh, 1015) { scalar_edges(bench, "secp521r1", EdgeEcdh, {0, 1, 4, 5}); }
LZP_LONG_TEST(scalar_edges_secp521r1_sign, 1017) { scalar_edges(bench, "secp521r1", EdgeSign, {0, 1, 4, 5}); }

// A key or scalar out of range is found before the input point checks, so it
// gives its own status even with a bad point.
LZP_TEST(scalar_check_order, 1016) {
  for (const char* name : {"secp128r2", "sect163k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    int F = curve.field_bytes;
    lzp::Point off = subgroup_point(bench, curve);
    off.y = curve.add(off.y, Bn(1));
    lzp::Point outside = group_point(bench, curve);
    while (curve.mul(curve.n, outside).infinity) outside = group_point(bench, curve);
    uint64_t off_in = place_point(bench, curve, off, false, 0);
    uint64_t outside_in = place_point(bench, curve, outside, false, 0);
    uint64_t out = bench.alloc(2 * F);
    bench.key_window(0, 6, curve.n, lzp::KeyMeta::ec(0));
    std::string prefix = curve.name + " ";

    run_noted(bench, 0, point_mul(0, off_in, place_scalar(bench, curve, curve.n, false, 0), out, 0),
              prefix + "POINT_MUL k = n, point off the curve");
    run_noted(bench, 0, point_mul(0, off_in, 0, out, lzp::FlagKeyInSlot, 6),
              prefix + "POINT_MUL slot k = n, point off the curve");
    run_noted(bench, 0, ecdh(0, off_in, out, 0, 6), prefix + "ECDH d = n, peer off the curve");
    run_noted(bench, 0, ecdh(0, outside_in, out, 0, 6), prefix + "plain ECDH d = n, peer outside the subgroup");
  }
}

// =============================================================================
// Curve loads
// =============================================================================

// Format, range and order checks of a prime curve, each refused block loaded
// over a good secp128r2 entry.
LZP_TEST(curve_load_prime_checks, 1021) {
  const lzp::Curve& curve = lzp::Curve::named("secp128r2");
  boot(bench);
  bench.setup_ring(0);
  auto good = curve.parameter_block();
  lzp::Descriptor probe = validate_job(2, place_point(bench, curve, curve.generator(), false, 0));
  const Bn& p = curve.p;
  Bn wide_order;
  BN_set_bit(wide_order.get(), 575);
  BN_add_word(wide_order.get(), 1);
  auto above_p = [&](const Bn& value) {
    Bn sum;
    BN_add(sum.get(), value.get(), p.get());
    return sum;
  };

  struct Refused {
    const char* label;
    std::vector<uint8_t> block;
  } cases[] = {
      {"prime: header byte 12 nonzero", with_header(good, 12, 1)},
      {"prime: field type 3", with_header(good, 0, 3)},
      {"prime: h = 0", with_header(good, 1, 0)},
      {"prime: h = 3", with_header(good, 1, 3)},
      {"prime: h = 16", with_header(good, 1, 16)},
      {"prime: p even", with_value(good, ValueP, plus(p, 1))},
      {"prime: p = 3", with_value(good, ValueP, Bn(3))},
      {"prime: a not below p", with_value(good, ValueA, above_p(curve.a))},
      {"prime: b not below p", with_value(good, ValueB, above_p(curve.b))},
      {"prime: Gx not below p", with_value(good, ValueGx, above_p(curve.gx))},
      {"prime: Gy not below p", with_value(good, ValueGy, above_p(curve.gy))},
      {"prime: n even", with_value(good, ValueN, plus(curve.n, 1))},
      {"prime: n = 1", with_value(good, ValueN, Bn(1))},
      {"prime: bits(h*n) = 578", with_value(good, ValueN, wide_order)},
      {"prime: G off the curve", with_value(good, ValueGy, mod_add(curve.gy, Bn(1), p))},
  };
  for (const auto& item : cases) expect_refused(bench, 2, good, item.block, item.label, probe);
}

// Singular curves whose base point has order n in the group of nonsingular
// points, so that only 4a^3 + 27b^2 != 0 refuses them: the cusp y^2 = x^3
// over the P-256 prime, where (t^2, t^3) has order p, and the node
// y^2 = (x - 1)^2 (x + 2) over GF(10007).
LZP_TEST(curve_load_prime_singular, 1022) {
  const lzp::Curve& good_curve = lzp::Curve::named("secp128r2");
  const lzp::Curve& p256 = lzp::Curve::named("secp256r1");
  boot(bench);
  bench.setup_ring(0);
  auto good = good_curve.parameter_block();
  lzp::Descriptor probe = validate_job(2, place_point(bench, good_curve, good_curve.generator(), false, 0));

  lzp::Curve cusp;
  cusp.field = lzp::FieldType::Prime;
  cusp.p = p256.p;
  cusp.field_bits = cusp.p.bits();
  lzp::Point base = lzp::Point::at(Bn(4), Bn(8));
  if (!cusp.on_curve(base) || !cusp.mul(cusp.p, base).infinity) fail("harness: (4, 8) is not of order p on the cusp");
  expect_refused(bench, 2, good, prime_block(cusp.p, Bn(), Bn(), base.x, base.y, cusp.p, 1),
                 "singular: cusp over the P-256 prime", probe);

  lzp::Curve node;
  node.field = lzp::FieldType::Prime;
  node.p = Bn(10007);
  node.a = Bn(10007 - 3);
  node.b = Bn(2);
  node.field_bits = node.p.bits();
  base = lzp::Point::at(Bn(2), Bn(2));
  if (!node.on_curve(base)) fail("harness: (2, 2) is not on the node");
  Bn order = small_order(node, base, 20016);
  while (!BN_is_odd(order.get())) {
    base = node.dbl(base);
    BN_rshift1(order.get(), order.get());
  }
  if (order < Bn(3)) fail("harness: no point of odd order on the node");
  std::printf("  node over GF(10007): base (%s, %s) of order %s\n", base.x.hex().c_str(), base.y.hex().c_str(),
              order.hex().c_str());
  expect_refused(bench, 2, good, prime_block(node.p, node.a, node.b, base.x, base.y, order, 1),
                 "singular: node over GF(10007)", probe);
}

// n*G != O with an odd n, the last check of a prime curve.
LZP_TEST(curve_load_prime_order, 1023) {
  const lzp::Curve& small = lzp::Curve::named("secp128r2");
  const lzp::Curve& p256 = lzp::Curve::named("secp256r1");
  boot(bench);
  bench.setup_ring(0);
  auto good = small.parameter_block();
  lzp::Descriptor probe = validate_job(2, place_point(bench, small, small.generator(), false, 0));
  expect_refused(bench, 2, good, with_value(good, ValueN, plus(small.n, 2)), "order: secp128r2 with n + 2", probe);
  auto large = p256.parameter_block();
  expect_refused(bench, 2, good, with_value(large, ValueN, plus(p256.n, 2)), "order: P-256 with n + 2", probe);
  expect_refused(bench, 2, good, with_value(large, ValueN, minus(p256.n, 2)), "order: P-256 with n - 2", probe);
}

LZP_TEST(curve_load_montgomery_checks, 1024) {
  boot(bench);
  bench.setup_ring(0);
  auto good = lzp::curve25519_block();
  std::vector<uint8_t> nine(32, 0), scalar(32, 0x55);
  nine[0] = 9;
  lzp::Descriptor probe = x25519_job(4, place_bytes(bench, nine, 0), place_bytes(bench, scalar, 0), bench.alloc(32));
  Bn p = block_value(good, ValueP), n = block_value(good, ValueN);
  Bn wide_order;
  BN_set_bit(wide_order.get(), 575);
  BN_add_word(wide_order.get(), 1);

  struct Refused {
    const char* label;
    std::vector<uint8_t> block;
  } cases[] = {
      {"Montgomery: header byte 10 nonzero", with_header(good, 10, 1)},
      {"Montgomery: h = 3", with_header(good, 1, 3)},
      {"Montgomery: p even", with_value(good, ValueP, plus(p, 1))},
      {"Montgomery: p = 3", with_value(good, ValueP, Bn(3))},
      {"Montgomery: A not below p", with_value(good, ValueA, plus(p, 486662))},
      {"Montgomery: u not below p", with_value(good, ValueGx, plus(p, 9))},
      {"Montgomery: n even", with_value(good, ValueN, plus(n, 1))},
      {"Montgomery: n = 1", with_value(good, ValueN, Bn(1))},
      {"Montgomery: bits(h*n) = 579", with_value(good, ValueN, wide_order)},
  };
  for (const auto& item : cases) expect_refused(bench, 4, good, item.block, item.label, probe);
}

LZP_TEST(curve_load_montgomery_a_squared, 1025) {
  boot(bench);
  bench.setup_ring(0);
  auto good = lzp::curve25519_block();
  std::vector<uint8_t> nine(32, 0), scalar(32, 0x55);
  nine[0] = 9;
  lzp::Descriptor probe = x25519_job(4, place_bytes(bench, nine, 0), place_bytes(bench, scalar, 0), bench.alloc(32));
  Bn p = block_value(good, ValueP);
  expect_refused(bench, 4, good, with_value(good, ValueA, Bn(2)), "Montgomery: A = 2", probe);
  expect_refused(bench, 4, good, with_value(good, ValueA, minus(p, 2)), "Montgomery: A = p - 2", probe);
}

LZP_TEST(curve_load_pass, 1026) {
  const lzp::Curve& p384 = lzp::Curve::named("secp384r1");
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 3, p384);
  bench.submit(0, load_job(4, place_bytes(bench, lzp::curve25519_block(), 0)));
  if (bench.pending.back().expected.status != lzp::StOk) fail("harness: model refuses the Curve25519 block");
  bench.wait_job(0, 1000000);
  bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID after both loads", 0xFFFF);
  bench.run(0, validate_job(3, place_point(bench, p384, p384.generator(), false, 0)));
}

LZP_LONG_TEST(curve_load_secp521r1, 1027) {
  const lzp::Curve& p521 = lzp::Curve::named("secp521r1");
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 11, p521);
  bench.run(0, validate_job(11, place_point(bench, p521, p521.generator(), false, 0)));
}

// =============================================================================
// X25519
// =============================================================================

// RFC 7748, section 5.2 (both vectors and one iteration) and section 6.1.
LZP_TEST(x25519_rfc7748, 1031) {
  boot_x25519(bench, 4);
  struct Vector {
    const char* label;
    const char* scalar;
    const char* u;
    const char* result;
    int slot;
  } vectors[] = {
      {"section 5.2, first vector", "a546e36bf0527c9d3b16154b82465edd62144c0ac1fc5a18506a2244ba449ac4",
       "e6db6867583030db3594c1a424b15f7c726624ec26b3353b10a903a6d0ab1c4c",
       "c3da55379de9c6908e94ea4df28d084f32eccf03491c71f754b4075577a28552", -1},
      {"section 5.2, second vector", "4b66e9d4d1b4673c5ad22691957d6af5c11b6421e0ea01d42ca4169e7918ba0d",
       "e5210f12786811d3f4b7959d0538ae2c31dbe7106fc03c3efc4cd549c715a493",
       "95cbde9476e8907d7aade45cb4b873f88b595a68799fa152e6f8f7647aac7957", -1},
      {"section 5.2, one iteration", "0900000000000000000000000000000000000000000000000000000000000000",
       "0900000000000000000000000000000000000000000000000000000000000000",
       "422c8e7a6227d7bca1350b3e2bb7279f7897b87bb6854b783c60e80311ae3079", -1},
      {"section 6.1, Alice's public key", "77076d0a7318a57d3c16c17251b26645df4c2f87ebc0992ab177fba51db92c2a",
       "0900000000000000000000000000000000000000000000000000000000000000",
       "8520f0098930a754748b7ddcb43ef75a0dbf3a0d26381af4eba4a98eaa9b4e6a", -1},
      {"section 6.1, Bob's public key", "5dab087e624a8a4b79e17f8b83800ee66f3bb1292618b6fd1c2f8b27ff88e0eb",
       "0900000000000000000000000000000000000000000000000000000000000000",
       "de9edb7d7b7dc1b4d35b61c2ece435373f8343c85b78674dadfc7e146f882b4f", 12},
      {"section 6.1, Alice's secret", "77076d0a7318a57d3c16c17251b26645df4c2f87ebc0992ab177fba51db92c2a",
       "de9edb7d7b7dc1b4d35b61c2ece435373f8343c85b78674dadfc7e146f882b4f",
       "4a5d9d5ba4ce2de1728e3bf480350f25e07e21c947d19e3376f09b3c1e161742", 13},
      {"section 6.1, Bob's secret", "5dab087e624a8a4b79e17f8b83800ee66f3bb1292618b6fd1c2f8b27ff88e0eb",
       "8520f0098930a754748b7ddcb43ef75a0dbf3a0d26381af4eba4a98eaa9b4e6a",
       "4a5d9d5ba4ce2de1728e3bf480350f25e07e21c947d19e3376f09b3c1e161742", -1},
  };
  for (const auto& vector : vectors) {
    auto scalar = byte_string(vector.scalar), u = byte_string(vector.u), expected = byte_string(vector.result);
    std::vector<uint8_t> secret;
    if (!openssl_x25519(scalar, u, secret) || secret != expected)
      fail(std::string("harness: OpenSSL disagrees with the typed vector, ") + vector.label);
    x25519_case(bench, 4, scalar, u, vector.label, expected, vector.slot);
  }
}

// Every u of small order on Curve25519 and its twist (0, 1, p - 1 and the two
// points of order 8), their aliases at and above p, bit 255 set, and u at or
// above p that reduce to ordinary points.
LZP_LONG_TEST(x25519_u_range, 1032) {
  boot_x25519(bench, 4);
  const Bn p = field_prime_25519();
  auto le = [](const Bn& value) { return value.bytes(32, false); };
  auto top = [](std::vector<uint8_t> bytes) {
    bytes[31] |= 0x80;
    return bytes;
  };
  auto scalar = byte_string("a8abababababababababababababababababababababababababababababab6b");
  const auto order8_a = byte_string("e0eb7a7c3b41b8ae1656e3faf19fc46ada098deb9c32b1fd866205165f49b800");
  const auto order8_b = byte_string("5f9c95bca3508c24b1d0b1559c83ef5b04445cc4581c8e86d8224eddd09f1157");

  struct Input {
    std::string label;
    std::vector<uint8_t> u;
  };
  std::vector<Input> low = {
      {"u = 0", le(Bn())},           {"u = 1", le(Bn(1))},
      {"u = p - 1", le(minus(p, 1))}, {"u of order 8, first", order8_a},
      {"u of order 8, second", order8_b}, {"u = p", le(p)},
      {"u = p + 1", le(plus(p, 1))},  {"u = 0 with bit 255", top(le(Bn()))},
      {"u = 1 with bit 255", top(le(Bn(1)))}, {"u = p with bit 255", top(le(p))},
      {"u of order 8 with bit 255", top(order8_a)},
  };
  for (const auto& input : low) {
    std::vector<uint8_t> secret;
    if (openssl_x25519(scalar, input.u, secret)) fail("harness: OpenSSL derives a secret from " + input.label);
    uint64_t u_address = place_bytes(bench, input.u, 0);
    uint64_t scalar_address = place_bytes(bench, scalar, 0);
    bench.submit(0, x25519_job(4, u_address, scalar_address, bench.alloc(32)));
    if (bench.pending.back().expected.status != lzp::StPointInvalid)
      fail("harness: model gives a nonzero result for " + input.label);
    wait_noted(bench, 0, "X25519 " + input.label);
  }

  // a twist point below p, and inputs that reduce to 2, 9 and 18
  Bn twist(2);
  for (;; BN_add_word(twist.get(), 1)) {
    Bn value, square;
    BN_mod_sqr(square.get(), twist.get(), p.get(), bn_context());
    BN_mod_mul(value.get(), square.get(), plus(twist, 486662).get(), p.get(), bn_context());
    BN_mod_add(value.get(), value.get(), twist.get(), p.get(), bn_context());
    if (BN_kronecker(value.get(), p.get(), bn_context()) == -1) break;
  }
  Bn all_ones;
  BN_set_bit(all_ones.get(), 256);
  BN_sub_word(all_ones.get(), 1);
  std::vector<Input> reduced = {
      {"twist point u = " + std::to_string(BN_get_word(twist.get())), le(twist)},
      {"u = p + 2", le(plus(p, 2))},
      {"u = p + 9", le(plus(p, 9))},
      {"u = 2^255 - 1", le(plus(p, 18))},
      {"u = 2^256 - 1", all_ones.bytes(32, false)},
  };
  for (const auto& input : reduced) {
    std::vector<uint8_t> secret;
    if (!openssl_x25519(scalar, input.u, secret)) fail("harness: OpenSSL refuses " + input.label);
    if (secret != lzp::x25519_reference(scalar, input.u)) fail("harness: model and OpenSSL disagree for " + input.label);
    x25519_case(bench, 4, scalar, input.u, input.label, secret);
  }
}

// =============================================================================
// Binary curve over x^233 + x^159 + 1
// =============================================================================

LZP_TEST(curve_x233_k159_point_mul, 1041) {
  std::vector<uint8_t> block;
  std::shared_ptr<lzp::Curve> image = carried_x233_curve(bench, block);
  lzp::Curve& curve = *image;
  const Bn& n = curve.n;

  boot(bench);
  bench.setup_ring(0);
  bench.submit(0, load_job(5, place_bytes(bench, block, 0)));
  if (bench.pending.back().expected.status != lzp::StOk) fail("harness: model refuses the x233 block");
  bench.wait_job(0, 1000000);
  int F = curve.field_bytes;

  for (int i = 0; i < 5; ++i) {
    bool big = i % 2;
    lzp::Point point = i == 4 ? group_point(bench, curve) : subgroup_point(bench, curve);
    Bn scalar = i == 0 ? minus(n, 1) : random_scalar(bench, n);
    uint8_t flags = big ? lzp::FlagInBig | lzp::FlagOutBig : 0;
    uint64_t in = place_point(bench, curve, point, big, i);
    uint64_t scalar_address = 0;
    if (i == 3) {
      bench.key_window(0, 9, scalar, lzp::KeyMeta::ec(5));
      flags |= lzp::FlagKeyInSlot;
    } else {
      scalar_address = place_scalar(bench, curve, scalar, big, 2 * i);
    }
    uint64_t out = bench.alloc(2 * F, 3);
    JobResult result;
    if (run_noted(bench, 0, point_mul(5, in, scalar_address, out, flags, 9), "x233 POINT_MUL " + std::to_string(i),
                  &result))
      check_point_mul(bench, curve, result, scalar, point, out, big);
  }

  Bn key = random_scalar(bench, n);
  bench.key_window(0, 10, key, lzp::KeyMeta::ec(5));
  lzp::Point peer = group_point(bench, curve);
  uint64_t out = bench.alloc(F);
  JobResult result;
  if (run_noted(bench, 0, ecdh(5, place_point(bench, curve, peer, false, 0), out, lzp::FlagCofactor, 10),
                "x233 cofactor ECDH", &result))
    check_ecdh(bench, curve, result, key, peer, true, out, false);
}

// =============================================================================
// Cycle figures
// =============================================================================

LZP_TEST(cycles_verify_binary, 1051) {
  for (const char* name : {"sect163k1", "sect283k1", "sect571r1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    sign_verify_figure(bench, curve, false, true);
  }
}

LZP_TEST(cycles_ecdh_keygen_secp256r1, 1052) {
  const lzp::Curve& curve = lzp::Curve::named("secp256r1");
  boot_with_curve(bench, curve);
  ecdh_figure(bench, curve);
  keygen_figure(bench, curve);
}

LZP_LONG_TEST(cycles_secp384r1, 1053) {
  const lzp::Curve& curve = lzp::Curve::named("secp384r1");
  bench.cycle_limit = 20000000;
  boot_with_curve(bench, curve);
  sign_verify_figure(bench, curve, true, true);
  ecdh_figure(bench, curve);
  keygen_figure(bench, curve);
}

LZP_LONG_TEST(cycles_verify_secp521r1, 1054) {
  const lzp::Curve& curve = lzp::Curve::named("secp521r1");
  bench.cycle_limit = 20000000;
  boot_with_curve(bench, curve);
  sign_verify_figure(bench, curve, false, true);
}

// The engine fills the 8 reads of the memory port with the loads of one
// program only when some of them cross a 4 KiB boundary and so take two
// bursts. The lowest read latencies that give 8 are checked with the one below.
LZP_TEST(reads_in_flight, 1522) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  expect_peak("CURVE_LOAD inside one page", 200, curve_load_peak(bench, curve, 200, 4096), 7);
  expect_peak("CURVE_LOAD with p across a page", 5, curve_load_peak(bench, curve, 5, 20), 7);
  expect_peak("CURVE_LOAD with p across a page", 6, curve_load_peak(bench, curve, 6, 20), 8);
  expect_peak("CURVE_LOAD with p across a page", 200, curve_load_peak(bench, curve, 200, 20), 8);
  expect_peak("VERIFY inside pages", 200, verify_peak(bench, curve, 200, false), 5);
  expect_peak("VERIFY with Qx, e and r across pages", 6, verify_peak(bench, curve, 6, true), 7);
  expect_peak("VERIFY with Qx, e and r across pages", 7, verify_peak(bench, curve, 7, true), 8);
  expect_peak("VERIFY with Qx, e and r across pages", 200, verify_peak(bench, curve, 200, true), 8);
}

LZP_LONG_TEST(cycles_ecdh_keygen_secp521r1, 1055) {
  const lzp::Curve& curve = lzp::Curve::named("secp521r1");
  bench.cycle_limit = 20000000;
  boot_with_curve(bench, curve);
  ecdh_figure(bench, curve);
  keygen_figure(bench, curve);
}

}  // namespace tb
