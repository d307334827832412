// =============================================================================
// tests_ecdsa.cpp : key generation, signing and verification
// =============================================================================

#define OPENSSL_SUPPRESS_DEPRECATED

#include <cstdio>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

void keygen_flow(Bench& bench, const char* name) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve);
  int F = curve.field_bytes;

  for (int i = 0; i < 3; ++i) {
    bool out_big = i == 1;
    uint64_t out = bench.alloc(2 * F, 3 * i);
    auto result = bench.run(0, keygen(0, 20 + i, out, out_big ? lzp::FlagOutBig : 0));
    const Bn key = result.expected.key;
    bench.secrets.push_back(key);

    // the released key against OpenSSL's d*G for the predicted d
    auto raw = bench.memory.read(out, 2 * F);
    lzp::Point seen = lzp::Point::at(Bn::from_bytes(raw.data(), F, out_big), Bn::from_bytes(raw.data() + F, F, out_big));
    if (!(seen == curve.openssl_mul(key, curve.generator())))
      fail("KEYGEN public key differs from OpenSSL's d*G for the predicted key");
    bench.check_slot_registers("after KEYGEN");

    // the slot holds that key
    uint64_t base = place_point(bench, curve, curve.generator(), false, 0);
    uint64_t check = bench.alloc(2 * F);
    result = bench.run(0, point_mul(0, base, 0, check, lzp::FlagKeyInSlot, 20 + i));
    check_point_mul(bench, curve, result, key, curve.generator(), check, false);
  }

  // a slot owned by another ring is refused
  bench.key_window(5, 30, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  bench.run(0, keygen(0, 30, bench.alloc(2 * F), 0));
  bench.check_slot_registers("after refused KEYGEN");
}

void sign_verify_flow(Bench& bench, const char* name) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve);
  int S = curve.scalar_bytes;
  Bn key = random_scalar(bench, curve.n);
  lzp::Point public_key = curve.mul(key, curve.generator());
  bench.key_window(0, 9, key, lzp::KeyMeta::ec(0));

  for (int i = 0; i < 3; ++i) {
    bool big = i % 2;
    uint8_t flags = big ? lzp::FlagInBig | lzp::FlagOutBig : 0;
    Bn digest = random_digest(bench, curve);
    uint64_t digest_address = place_scalar(bench, curve, digest, big, i);
    uint64_t out = bench.alloc(2 * S, 5 + i);
    auto result = bench.run(0, sign(0, 9, digest_address, out, flags));
    if (!openssl_verify(curve, public_key, digest, result.expected.result.x, result.expected.result.y))
      fail("OpenSSL rejects the model's signature");

    // the engine's own signature passes VERIFY, a changed one fails
    uint64_t key_address = place_point(bench, curve, public_key, big, 2);
    auto signature = bench.memory.read(out, 2 * S);
    uint64_t signature_address = place_bytes(bench, signature, 1);
    result = bench.run(0, verify(0, key_address, digest_address, signature_address, flags));
    if (result.record.status != lzp::StOk) fail("VERIFY of the engine's own signature failed");
    signature[big ? 2 * S - 1 : S] ^= 1;
    signature_address = place_bytes(bench, signature, 0);
    bench.run(0, verify(0, key_address, digest_address, signature_address, flags));
  }

  // an off-curve public key
  lzp::Point off = public_key;
  off.y = curve.add(off.y, Bn(1));
  Bn digest = random_digest(bench, curve);
  uint64_t out = bench.alloc(2 * S);
  bench.run(0, sign(0, 9, place_scalar(bench, curve, digest, false, 0), out, 0));
  bench.run(0, verify(0, place_point(bench, curve, off, false, 0), place_scalar(bench, curve, digest, false, 0), out, 0));
}

}  // namespace

// Model predictions of KEYGEN, SIGN and VERIFY against OpenSSL, no engine involved.
LZP_TEST(model_ecdsa_selfcheck, 902) {
  auto reader = [&](uint64_t address, size_t length) { return bench.memory.read(address, length); };
  for (const char* name : {"sect163k1", "sect283k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    int S = curve.scalar_bytes;
    lzp::Model model(77);
    model.rings[0].log2size = 4;
    lzp::Descriptor load;
    load.opcode = lzp::OpCurveLoad;
    load.in[0] = place_bytes(bench, curve.parameter_block(), 0);
    if (model.execute(0, load, reader).status != lzp::StOk) fail("model refuses " + curve.name);

    // key generation puts d in the slot and releases d*G
    auto generated = model.execute(0, keygen(0, 5, 0x1000, 0), reader);
    const Bn key = generated.key;
    if (generated.status != lzp::StOk || !(generated.result == curve.openssl_mul(key, curve.generator())) ||
        model.slots[5].key != key || key.is_zero() || !(key < curve.n))
      fail(curve.name + ": model KEYGEN");

    // signatures verify with OpenSSL and with the model's VERIFY
    lzp::Point public_key = generated.result;
    for (int i = 0; i < 4; ++i) {
      Bn digest = random_digest(bench, curve);
      uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);
      auto signed_result = model.execute(0, sign(0, 5, digest_address, 0x2000, 0), reader);
      const Bn& r = signed_result.result.x;
      const Bn& s = signed_result.result.y;
      if (signed_result.status != lzp::StOk || !openssl_verify(curve, public_key, digest, r, s))
        fail(curve.name + ": model SIGN not accepted by OpenSSL");
      auto bytes = r.bytes(S, false);
      auto s_bytes = s.bytes(S, false);
      bytes.insert(bytes.end(), s_bytes.begin(), s_bytes.end());
      uint64_t signature = place_bytes(bench, bytes, 0);
      uint64_t key_address = place_point(bench, curve, public_key, false, 0);
      if (model.execute(0, verify(0, key_address, digest_address, signature, 0), reader).status != lzp::StOk)
        fail(curve.name + ": model VERIFY rejects a good signature");
      bytes[0] ^= 1;
      signature = place_bytes(bench, bytes, 0);
      if (model.execute(0, verify(0, key_address, digest_address, signature, 0), reader).status != lzp::StVerifyFail)
        fail(curve.name + ": model VERIFY accepts a changed signature");
    }
  }
}

LZP_TEST(keygen_sect163k1, 701) { keygen_flow(bench, "sect163k1"); }
LZP_TEST(keygen_sect283k1, 702) { keygen_flow(bench, "sect283k1"); }
LZP_TEST(sign_verify_sect163k1, 703) { sign_verify_flow(bench, "sect163k1"); }
LZP_TEST(sign_verify_sect283k1, 704) { sign_verify_flow(bench, "sect283k1"); }

// The key is chosen from the predicted first nonce so that its s is zero,
// which must make the engine draw a second nonce.
LZP_TEST(sign_zero_s_redraw, 705) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  Bn digest = random_digest(bench, curve);

  lzp::Model probe = bench.model;
  Bn nonce = probe.draw_scalar(curve);
  lzp::Point point = curve.mul(nonce, curve.generator());
  BN_CTX* context = BN_CTX_new();
  Bn r, inverse, key;
  BN_nnmod(r.get(), point.x.get(), curve.n.get(), context);
  BN_mod_inverse(inverse.get(), r.get(), curve.n.get(), context);
  BN_mod_mul(key.get(), digest.get(), inverse.get(), curve.n.get(), context);
  BN_sub(key.get(), curve.n.get(), key.get());
  BN_CTX_free(context);
  bench.key_window(0, 4, key, lzp::KeyMeta::ec(0));

  uint64_t out = bench.alloc(2 * curve.scalar_bytes);
  bench.submit(0, sign(0, 4, place_scalar(bench, curve, digest, false, 0), out, 0));
  const lzp::Expected& expected = bench.pending.back().expected;
  if (expected.key == nonce) fail("harness: model kept the nonce that gives s = 0");
  lzp::Point public_key = curve.mul(key, curve.generator());
  if (!openssl_verify(curve, public_key, digest, expected.result.x, expected.result.y))
    fail("OpenSSL rejects the model's signature made with the second nonce");
  bench.wait_job(0);
}

// SIGN with a fresh key in slot 2, checked by OpenSSL
struct SignRun {
  Bn key;
  Bn digest;
  uint64_t digest_address;
  uint64_t out;
  lzp::Point public_key;
  JobResult result;
};

static SignRun signed_digest(Bench& bench, const lzp::Curve& curve, const char* name) {
  SignRun run;
  run.key = random_scalar(bench, curve.n);
  bench.key_window(0, 2, run.key, lzp::KeyMeta::ec(0));
  run.digest = random_digest(bench, curve);
  run.digest_address = place_scalar(bench, curve, run.digest, false, 0);
  run.out = bench.alloc(2 * curve.scalar_bytes);
  bench.step(50);
  run.result = bench.run(0, sign(0, 2, run.digest_address, run.out, 0), 2000000);
  run.public_key = curve.mul(run.key, curve.generator());
  if (!openssl_verify(curve, run.public_key, run.digest, run.result.expected.result.x, run.result.expected.result.y))
    fail(std::string(name) + ": OpenSSL rejects the signature");
  return run;
}

// SIGN and VERIFY cycle targets on a prime curve, measured at the ports.
static void ecdsa_cycles(Bench& bench, const char* name, uint64_t sign_target, uint64_t verify_target) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve);
  SignRun run = signed_digest(bench, curve, name);
  auto result = run.result;
  std::printf("  %s SIGN: %llu cycles at the ports (target %llu)\n", name,
              static_cast<unsigned long long>(result.port_cycles()), static_cast<unsigned long long>(sign_target));
  if (result.port_cycles() > sign_target) fail(std::string(name) + " SIGN over its cycle target");
  if (!verify_target) return;

  uint64_t key_address = place_point(bench, curve, run.public_key, false, 0);
  bench.step(50);
  result = bench.run(0, verify(0, key_address, run.digest_address, run.out, 0), 2000000);
  std::printf("  %s VERIFY: %llu cycles at the ports (target %llu)\n", name,
              static_cast<unsigned long long>(result.port_cycles()), static_cast<unsigned long long>(verify_target));
  if (result.port_cycles() > verify_target) fail(std::string(name) + " VERIFY over its cycle target");
}

LZP_TEST(cycles_ecdsa_secp256r1, 707) { ecdsa_cycles(bench, "secp256r1", 70000, 90000); }
LZP_LONG_TEST(cycles_sign_secp521r1, 708) { ecdsa_cycles(bench, "secp521r1", 550000, 0); }

// SIGN, plain ECDH and KEYGEN cycles at the ports on a co-Z curve, printed
// for the measured figures and checked against OpenSSL.
static void prime_ops_cycles(Bench& bench, const char* name) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve);
  int F = curve.field_bytes;

  SignRun run = signed_digest(bench, curve, name);
  Bn key = run.key;
  auto result = run.result;
  uint64_t sign_cycles = result.port_cycles();

  lzp::Point peer = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, peer, false, 0);
  uint64_t shared = bench.alloc(F);
  bench.step(50);
  result = bench.run(0, ecdh(0, in, shared, 0, 2), 2000000);
  check_ecdh(bench, curve, result, key, peer, false, shared, false);
  uint64_t ecdh_cycles = result.port_cycles();

  uint64_t pair = bench.alloc(2 * F);
  bench.step(50);
  result = bench.run(0, keygen(0, 4, pair, 0), 2000000);
  auto raw = bench.memory.read(pair, 2 * F);
  lzp::Point seen = lzp::Point::at(Bn::from_bytes(raw.data(), F, false), Bn::from_bytes(raw.data() + F, F, false));
  if (!(seen == curve.openssl_mul(result.expected.key, curve.generator())))
    fail(std::string(name) + ": KEYGEN public key differs from OpenSSL's d*G");
  uint64_t keygen_cycles = result.port_cycles();

  std::printf("  %s cycles at the ports: SIGN %llu, ECDH %llu, KEYGEN %llu\n", name,
              static_cast<unsigned long long>(sign_cycles), static_cast<unsigned long long>(ecdh_cycles),
              static_cast<unsigned long long>(keygen_cycles));
}

LZP_LONG_TEST(cycles_prime_ops_secp256r1, 709) { prime_ops_cycles(bench, "secp256r1"); }
LZP_LONG_TEST(cycles_prime_ops_secp384r1, 711) { prime_ops_cycles(bench, "secp384r1"); }
LZP_LONG_TEST(cycles_prime_ops_secp521r1, 712) { prime_ops_cycles(bench, "secp521r1"); }

// Signatures made by OpenSSL, checked by the engine's VERIFY.
LZP_TEST(verify_openssl_signatures, 706) {
  for (const char* name : {"sect163k1", "sect283k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    int S = curve.scalar_bytes;
    EC_KEY* signer = EC_KEY_new();
    EC_KEY_set_group(signer, curve.group);
    EC_KEY_generate_key(signer);
    lzp::Point public_key;
    public_key.infinity = false;
    EC_POINT_get_affine_coordinates(curve.group, EC_KEY_get0_public_key(signer), public_key.x.get(),
                                    public_key.y.get(), nullptr);

    for (int i = 0; i < 3; ++i) {
      bool big = i == 1;
      uint8_t flags = big ? lzp::FlagInBig : 0;
      Bn digest = random_digest(bench, curve);
      Bn shifted;
      BN_lshift(shifted.get(), digest.get(), 8 * S - curve.n.bits());
      auto digest_bytes = shifted.bytes(S, true);
      ECDSA_SIG* signature = ECDSA_do_sign(digest_bytes.data(), S, signer);
      Bn r(ECDSA_SIG_get0_r(signature));
      Bn s(ECDSA_SIG_get0_s(signature));
      ECDSA_SIG_free(signature);

      auto bytes = r.bytes(S, big);
      auto s_bytes = s.bytes(S, big);
      bytes.insert(bytes.end(), s_bytes.begin(), s_bytes.end());
      uint64_t key_address = place_point(bench, curve, public_key, big, 3);
      uint64_t digest_address = place_scalar(bench, curve, digest, big, 1);
      auto result = bench.run(0, verify(0, key_address, digest_address, place_bytes(bench, bytes, 5), flags));
      if (result.record.status != lzp::StOk) fail("VERIFY rejects an OpenSSL signature");

      // the digest changed by one bit
      Bn other = digest;
      BN_is_bit_set(other.get(), 0) ? BN_clear_bit(other.get(), 0) : BN_set_bit(other.get(), 0);
      bench.run(0, verify(0, key_address, place_scalar(bench, curve, other, big, 0), place_bytes(bench, bytes, 0), flags));
    }
    EC_KEY_free(signer);
  }
}

// A public key of order 2 on sect163k1 lets a forger pick u1 so that u2 is
// even, u2*Q = O and u1*G + u2*Q = R. The input checks must refuse the key
// before the comparison can accept such a signature.
LZP_TEST(verify_small_order_key, 710) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  int S = curve.scalar_bytes;
  lzp::Point key = small_order_point(curve, 2, 19);
  Bn digest = random_digest(bench, curve);
  BN_CTX* context = BN_CTX_new();
  EC_POINT* point = EC_POINT_new(curve.group);
  int forged = 0;

  for (int attempt = 0; attempt < 16 && forged < 2; ++attempt) {
    Bn u1 = random_scalar(bench, curve.n);
    Bn x, y, r, s, u1_inverse, u2;
    EC_POINT_mul(curve.group, point, u1.get(), nullptr, nullptr, context);
    EC_POINT_get_affine_coordinates(curve.group, point, x.get(), y.get(), context);
    BN_nnmod(r.get(), x.get(), curve.n.get(), context);
    BN_mod_inverse(u1_inverse.get(), u1.get(), curve.n.get(), context);
    BN_mod_mul(s.get(), digest.get(), u1_inverse.get(), curve.n.get(), context);
    BN_mod_inverse(u2.get(), s.get(), curve.n.get(), context);
    BN_mod_mul(u2.get(), u2.get(), r.get(), curve.n.get(), context);
    if (BN_is_zero(r.get()) || BN_is_zero(s.get()) || BN_is_odd(u2.get())) continue;

    auto bytes = r.bytes(S, false);
    auto s_bytes = s.bytes(S, false);
    bytes.insert(bytes.end(), s_bytes.begin(), s_bytes.end());
    uint64_t key_address = place_point(bench, curve, key, false, 1);
    uint64_t digest_address = place_scalar(bench, curve, digest, false, 2);
    auto result = bench.run(0, verify(0, key_address, digest_address, place_bytes(bench, bytes, 3), 0));
    if (result.record.status != lzp::StPointInvalid) fail("VERIFY with an order-2 public key was not POINT_INVALID");
    ++forged;
  }
  EC_POINT_free(point);
  BN_CTX_free(context);
  if (forged == 0) fail("harness: no forgery with an even u2 was built");
}

}  // namespace tb
