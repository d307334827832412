// =============================================================================
// helpers_key.cpp : RSA and FFDH keys, spans and jobs
// =============================================================================

// RSA_check_key, the RSA private operation and DH_compute_key are the checks
// the cases want, deprecated or not.
#define OPENSSL_SUPPRESS_DEPRECATED

#include "helpers_key.h"

#include <openssl/bn.h>
#include <openssl/dh.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>
#include <openssl/rsa.h>

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

struct Context {
  BN_CTX* context = BN_CTX_new();
  ~Context() { BN_CTX_free(context); }
  operator BN_CTX*() const { return context; }
};

// a copy of the key in OpenSSL's own structure
RSA* openssl_rsa(const lzp::RsaKey& key) {
  RSA* rsa = RSA_new();
  RSA_set0_key(rsa, BN_dup(key.n.get()), BN_dup(key.e.get()), BN_dup(key.d.get()));
  RSA_set0_factors(rsa, BN_dup(key.p.get()), BN_dup(key.q.get()));
  RSA_set0_crt_params(rsa, BN_dup(key.dp.get()), BN_dup(key.dq.get()), BN_dup(key.qinv.get()));
  return rsa;
}

// d and the CRT parts of p, q and e
bool complete_key(lzp::RsaKey& key) {
  Context context;
  Bn p1 = minus(key.p, 1), q1 = minus(key.q, 1), gcd, lcm, product;
  BN_gcd(gcd.get(), p1.get(), q1.get(), context);
  BN_mul(product.get(), p1.get(), q1.get(), context);
  BN_div(lcm.get(), nullptr, product.get(), gcd.get(), context);
  BN_mul(key.n.get(), key.p.get(), key.q.get(), context);
  if (!BN_mod_inverse(key.d.get(), key.e.get(), lcm.get(), context)) return false;
  BN_mod(key.dp.get(), key.d.get(), p1.get(), context);
  BN_mod(key.dq.get(), key.d.get(), q1.get(), context);
  return BN_mod_inverse(key.qinv.get(), key.q.get(), key.p.get(), context) != nullptr;
}

void check_key(const lzp::RsaKey& key) {
  RSA* rsa = openssl_rsa(key);
  int verdict = RSA_check_key(rsa);
  RSA_free(rsa);
  if (verdict != 1) fail("harness: OpenSSL refuses the generated key (" + key.describe() + ")");
}

// a prime of exactly bits bits with gcd(e, prime - 1) = 1
Bn rsa_prime(Bench& bench, int bits, const Bn& e) {
  Context context;
  for (;;) {
    Bn prime = random_prime(bench, bits);
    if (BN_check_prime(prime.get(), context, nullptr) != 1) fail("harness: GMP and OpenSSL disagree on a prime");
    Bn gcd;
    BN_gcd(gcd.get(), minus(prime, 1).get(), e.get(), context);
    if (BN_is_one(gcd.get())) return prime;
  }
}

}  // namespace

// =============================================================================
// Keys
// =============================================================================

lzp::RsaKey rsa_key(Bench& bench, int p_bits, int q_bits, uint64_t e) {
  for (;;) {
    lzp::RsaKey key;
    key.e = Bn(e);
    key.p = rsa_prime(bench, p_bits, key.e);
    key.q = rsa_prime(bench, q_bits, key.e);
    if (key.p == key.q || !complete_key(key)) continue;
    check_key(key);
    note_rsa_secrets(bench, key);
    return key;
  }
}

lzp::RsaKey rsa_key(Bench& bench, int n_bits) { return rsa_key(bench, n_bits / 2, n_bits - n_bits / 2); }

lzp::RsaKey rsa_key_openssl(int n_bits, uint64_t e) {
  RSA* rsa = RSA_new();
  Bn exponent(e);
  if (!RSA_generate_key_ex(rsa, n_bits, exponent.get(), nullptr)) fail("harness: OpenSSL key generation failed");
  lzp::RsaKey key;
  key.n = Bn(RSA_get0_n(rsa));
  key.e = Bn(RSA_get0_e(rsa));
  key.d = Bn(RSA_get0_d(rsa));
  key.p = Bn(RSA_get0_p(rsa));
  key.q = Bn(RSA_get0_q(rsa));
  key.dp = Bn(RSA_get0_dmp1(rsa));
  key.dq = Bn(RSA_get0_dmq1(rsa));
  key.qinv = Bn(RSA_get0_iqmp(rsa));
  RSA_free(rsa);
  return key;
}

lzp::RsaKey rsa_key_inconsistent(Bench& bench, const lzp::RsaKey& key) {
  lzp::RsaKey bad = key;
  Context context;
  // one more than the right exponent, below its modulus, so every component
  // check passes and only the release check can catch it
  BN_add_word(bad.d.get(), 1);
  BN_mod(bad.d.get(), bad.d.get(), bad.n.get(), context);
  BN_add_word(bad.dp.get(), 1);
  BN_mod(bad.dp.get(), bad.dp.get(), key.p.get(), context);
  BN_add_word(bad.dq.get(), 1);
  BN_mod(bad.dq.get(), bad.dq.get(), key.q.get(), context);
  note_rsa_secrets(bench, bad);
  return bad;
}

void note_rsa_secrets(Bench& bench, const lzp::RsaKey& key) {
  for (const Bn* part : {&key.d, &key.p, &key.q, &key.dp, &key.dq})
    if (!part->is_zero()) bench.secrets.push_back(*part);
}

// =============================================================================
// Independent results
// =============================================================================

Bn openssl_rsa_private(const lzp::RsaKey& key, const Bn& c) {
  Bn plain = openssl_mod_exp(c, key.d, key.n);
  RSA* rsa = openssl_rsa(key);
  int length = RSA_size(rsa);
  auto in = c.bytes(static_cast<size_t>(length), true);
  std::vector<uint8_t> out(static_cast<size_t>(length), 0);
  int written = RSA_private_decrypt(length, in.data(), out.data(), rsa, RSA_NO_PADDING);
  RSA_free(rsa);
  if (written != length) fail("harness: OpenSSL's RSA private operation refused c (" + key.describe() + ")");
  Bn crt = Bn::from_bytes(out.data(), out.size(), true);
  if (crt != plain) fail("harness: OpenSSL's CRT result differs from BN_mod_exp with d");
  return crt;
}

Bn openssl_dh(int group, const Bn& x, const Bn& y) {
  static const int nids[lzp::NumFfdhGroups] = {NID_ffdhe2048, NID_ffdhe3072, NID_ffdhe4096,
                                               NID_modp_2048, NID_modp_3072, NID_modp_4096};
  const lzp::FfdhGroup& named = lzp::ffdh_group(group);
  DH* dh = DH_new_by_nid(nids[group]);
  if (!dh) fail("harness: OpenSSL has no DH group " + named.name);
  if (Bn(DH_get0_p(dh)) != named.p) fail("harness: OpenSSL's two routes to " + named.name + " differ");
  Bn public_key = openssl_mod_exp(Bn(2), x, named.p);
  DH_set0_key(dh, BN_dup(public_key.get()), BN_dup(x.get()));
  std::vector<uint8_t> secret(static_cast<size_t>(DH_size(dh)), 0);
  int length = DH_compute_key(secret.data(), y.get(), dh);
  DH_free(dh);
  Bn plain = openssl_mod_exp(y, x, named.p);
  if (length <= 0) return plain;
  Bn derived = Bn::from_bytes(secret.data(), static_cast<size_t>(length), true);
  if (derived != plain) fail("harness: DH_compute_key differs from BN_mod_exp");
  return derived;
}

// =============================================================================
// Spans
// =============================================================================

void load_span(Bench& bench, int ring, int first, const lzp::KeyImage& image, KeyRoute route) {
  for (int i = 0; i < image.span(); ++i) {
    bool port = route == KeyRoute::SecurePort || (route == KeyRoute::Mixed && i % 2 == 1);
    int slot = first + i;
    if (port) {
      if (bench.secure_load(ring, slot, image.slots[i], image.meta[i]) != lzp::SkeyOk)
        fail("secure-port load of span slot " + std::to_string(slot) + " refused");
    } else if (bench.key_window(ring, slot, image.slots[i], image.meta[i]) != lzp::RespOkay) {
      fail("KEY_CMD of span slot " + std::to_string(slot) + " refused");
    }
  }
}

uint64_t place_key_image(Bench& bench, const lzp::KeyImage& image, int misalign) {
  return place_bytes(bench, image.bytes, misalign);
}

// =============================================================================
// Descriptors
// =============================================================================

namespace {

lzp::Descriptor long_key_job(uint8_t opcode, int curve, uint64_t in0, uint64_t in1, uint64_t out, uint8_t flags,
                             int slot) {
  lzp::Descriptor desc;
  desc.opcode = opcode;
  desc.curve = static_cast<uint8_t>(curve);
  desc.flags = flags;
  desc.key_slot = static_cast<uint8_t>(slot);
  desc.in[0] = in0;
  desc.in[1] = in1;
  desc.out[0] = out;
  return desc;
}

}  // namespace

lzp::Descriptor rsa_priv(uint64_t input, uint64_t key, uint64_t out, uint8_t flags, int slot) {
  return long_key_job(lzp::OpRsaPriv, 0, input, key, out, flags, slot);
}

lzp::Descriptor rsa_crt(uint64_t input, uint64_t key, uint64_t out, uint8_t flags, int slot) {
  return long_key_job(lzp::OpRsaCrt, 0, input, key, out, flags, slot);
}

lzp::Descriptor ffdh_keygen(int group, int slot, uint64_t out, uint8_t flags) {
  return long_key_job(lzp::OpFfdhKeygen, group, 0, 0, out, flags, slot);
}

lzp::Descriptor ffdh(int group, uint64_t peer, uint64_t x, uint64_t out, uint8_t flags, int slot) {
  return long_key_job(lzp::OpFfdh, group, peer, x, out, flags, slot);
}

// =============================================================================
// RSA jobs
// =============================================================================

namespace {

uint64_t modexp_limit(int mod_bits, bool blinded, int exp_bits) {
  mod_bits = std::max(mod_bits, lzp::LongModBitsMin);
  LongRequest request = long_request(blinded ? lzp::OpModexp : lzp::OpModexpPub, blinded ? lzp::FlagPrime : 0,
                                     mod_bits, std::min(exp_bits, mod_bits), Bn(), Bn(), Bn(), "");
  return long_wait_limit(request);
}

}  // namespace

uint64_t rsa_wait_limit(const lzp::RsaKey& key, bool crt) {
  int n_bits = crt ? key.p_bits() + key.q_bits() : key.n_bits();
  uint64_t release = modexp_limit(n_bits, false, key.e.bits());
  if (!crt) return 2 * modexp_limit(n_bits, true, n_bits) + release;
  int prime_bits = 64 * lzp::rsa_crt_words(key.p_bits(), key.q_bits());
  return 2 * modexp_limit(prime_bits, true, prime_bits) + modexp_limit(n_bits, false, n_bits) + release;
}

uint64_t ffdh_wait_limit(int group) {
  int bits = lzp::ffdh_group(group).bits;
  return modexp_limit(bits, true, bits) + 2 * modexp_limit(bits, false, bits);
}

RsaRun run_rsa(Bench& bench, const RsaRequest& request) {
  RsaRun run;
  const lzp::RsaKey& key = request.key;
  bool crt = request.crt;
  int length = crt ? lzp::rsa_crt_bytes(key.p_bits(), key.q_bits()) : lzp::rsa_priv_bytes(key.n_bits());
  bool in_big = request.flags & lzp::FlagInBig;
  bool out_big = request.flags & lzp::FlagOutBig;
  std::string what = request.what.empty() ? key.describe() : request.what;

  // key
  uint64_t image_address = 0;
  uint8_t flags = request.flags & static_cast<uint8_t>(~lzp::FlagKeyInSlot);
  if (request.in_slot) {
    flags |= lzp::FlagKeyInSlot;
    if (request.load_key) load_span(bench, request.ring, request.slot, lzp::rsa_image(key, crt, request.slot),
                                    request.route);
  } else {
    image_address = place_key_image(bench, lzp::rsa_image(key, crt, request.slot), request.offsets[1]);
  }

  // operands
  auto input_bytes = request.input.bytes(static_cast<size_t>(length), in_big);
  uint64_t input = request.input_address;
  if (input)
    bench.memory.write(input, input_bytes);
  else
    input = place_bytes(bench, input_bytes, request.offsets[0]);
  run.out = request.out_address ? request.out_address : bench.alloc(static_cast<size_t>(length), request.offsets[2]);
  bench.memory.write(run.out, std::vector<uint8_t>(static_cast<size_t>(length), 0xEE));
  run.descriptor = crt ? rsa_crt(input, image_address, run.out, flags, request.slot)
                       : rsa_priv(input, image_address, run.out, flags, request.slot);

  uint64_t limit = rsa_wait_limit(key, crt);
  long_watchdog(bench, limit);
  bench.submit(request.ring, run.descriptor);
  uint64_t blinding = bench.pending.back().expected.blinding;
  run.result = bench.wait_job(request.ring, limit);
  const lzp::Expected& expected = run.result.expected;
  const lzp::CompletionRecord& record = run.result.record;
  if (bench.verbose)
    std::printf("  %-56s %-16s record %9u port %9llu\n", what.substr(0, 56).c_str(), lzp::status_name(record.status),
                record.cycles, static_cast<unsigned long long>(run.result.port_cycles()));

  // OpenSSL's result for a consistent key
  if (record.status == lzp::StOk) {
    Bn reference = openssl_rsa_private(key, request.input);
    if (expected.result.x != reference)
      fail(what + ": model result differs from OpenSSL's (blinding " + hex(blinding) + ")");
    auto seen = bench.memory.read(run.out, static_cast<size_t>(length));
    if (seen != reference.bytes(static_cast<size_t>(length), out_big))
      fail(what + ": stored result differs from OpenSSL's");
    if (run.result.entropy_words != static_cast<uint64_t>(crt ? 2 : 1))
      fail(what + ": " + std::to_string(run.result.entropy_words) + " entropy words taken, expected " +
           std::to_string(crt ? 2 : 1));
    count_book_check(bench, expected.count_class, record.cycles, "'" + what + "'");
  }
  return run;
}

}  // namespace tb
