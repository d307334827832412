// =============================================================================
// helpers.cpp : operand placement and independent result checks
// =============================================================================

#define OPENSSL_SUPPRESS_DEPRECATED

#include "helpers.h"

#include <openssl/ec.h>
#include <openssl/ecdh.h>
#include <openssl/err.h>

namespace tb {

// =============================================================================
// Setup
// =============================================================================

void boot(Bench& bench) {
  bench.reset();
  bench.wait_scrub_done();
}

void boot_with_curve(Bench& bench, const lzp::Curve& curve, int entry) {
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, entry, curve);
}

// =============================================================================
// Operands
// =============================================================================

uint64_t place_bytes(Bench& bench, const std::vector<uint8_t>& bytes, int misalign) {
  uint64_t address = bench.alloc(bytes.size(), misalign);
  bench.memory.write(address, bytes);
  return address;
}

uint64_t place_point(Bench& bench, const lzp::Curve& curve, const lzp::Point& point, bool big, int misalign) {
  auto x = point.x.bytes(curve.field_bytes, big);
  auto y = point.y.bytes(curve.field_bytes, big);
  x.insert(x.end(), y.begin(), y.end());
  return place_bytes(bench, x, misalign);
}

uint64_t place_scalar(Bench& bench, const lzp::Curve& curve, const Bn& scalar, bool big, int misalign) {
  return place_bytes(bench, scalar.bytes(curve.scalar_bytes, big), misalign);
}

Bn random_bytes_scalar(Bench& bench, int bytes) {
  std::vector<uint8_t> raw(bytes);
  for (auto& byte : raw) byte = static_cast<uint8_t>(bench.random.next());
  return Bn::from_bytes(raw.data(), raw.size(), true);
}

Bn random_scalar(Bench& bench, const Bn& limit) {
  for (;;) {
    Bn value = random_bytes_scalar(bench, (limit.bits() + 7) / 8);
    BN_mask_bits(value.get(), limit.bits());
    if (!value.is_zero() && value < limit) return value;
  }
}

lzp::Point subgroup_point(Bench& bench, const lzp::Curve& curve) {
  for (;;) {
    lzp::Point point = curve.mul(Bn(curve.cofactor), curve.random_point(bench.random.state()));
    if (!point.infinity) return point;
  }
}

lzp::Point group_point(Bench& bench, const lzp::Curve& curve) {
  for (;;) {
    lzp::Point point = curve.random_point(bench.random.state());
    if (!curve.mul(Bn(curve.cofactor), point).infinity) return point;
  }
}

lzp::Point small_order_point(const lzp::Curve& curve, int order, uint64_t seed) {
  uint64_t state = seed;
  for (int tries = 0; tries < 1000; ++tries) {
    lzp::Point point = curve.mul(curve.n, curve.random_point(state));
    if (point.infinity) continue;
    lzp::Point multiple = point;
    int found = 1;
    while (!multiple.infinity && found <= 8) {
      multiple = curve.add(multiple, point);
      ++found;
    }
    if (found == order) return point;
  }
  fail("no point of order " + std::to_string(order) + " found on " + curve.name);
}

lzp::Descriptor point_mul(int entry, uint64_t point, uint64_t scalar, uint64_t out, uint8_t flags, int slot) {
  lzp::Descriptor desc;
  desc.opcode = lzp::OpPointMul;
  desc.curve = static_cast<uint8_t>(entry);
  desc.flags = flags;
  desc.key_slot = static_cast<uint8_t>(slot);
  desc.in[0] = point;
  desc.in[1] = scalar;
  desc.out[0] = out;
  desc.tag = 0x5A5A000000000000ull | out;
  return desc;
}

lzp::Descriptor ecdh(int entry, uint64_t peer, uint64_t out, uint8_t flags, int slot) {
  lzp::Descriptor desc;
  desc.opcode = lzp::OpEcdh;
  desc.curve = static_cast<uint8_t>(entry);
  desc.flags = flags;
  desc.key_slot = static_cast<uint8_t>(slot);
  desc.in[0] = peer;
  desc.out[0] = out;
  return desc;
}

// =============================================================================
// Independent checks
// =============================================================================

void check_point_mul(Bench& bench, const lzp::Curve& curve, const JobResult& result, const Bn& scalar,
                     const lzp::Point& point, uint64_t out, bool out_big) {
  lzp::Point reference = curve.openssl_mul(scalar, point);
  bool computed = result.expected.status == lzp::StOk || result.expected.status == lzp::StPointInfinity;
  if (computed && !(reference == result.expected.result))
    fail("model and OpenSSL disagree on k*P for " + curve.name + " k=" + scalar.hex());
  if (result.record.status != lzp::StOk) return;
  int F = curve.field_bytes;
  auto raw = bench.memory.read(out, 2 * F);
  lzp::Point seen = lzp::Point::at(Bn::from_bytes(raw.data(), F, out_big), Bn::from_bytes(raw.data() + F, F, out_big));
  if (!(seen == reference)) fail("POINT_MUL result differs from OpenSSL for k=" + scalar.hex());
  if (!curve.openssl_on_curve(seen)) fail("released point is not on " + curve.name);
}

void check_ecdh(Bench& bench, const lzp::Curve& curve, const JobResult& result, const Bn& key,
                const lzp::Point& peer, bool cofactor, uint64_t out, bool out_big) {
  int F = curve.field_bytes;
  EC_KEY* own = EC_KEY_new();
  EC_KEY_set_group(own, curve.group);
  EC_KEY_set_private_key(own, key.get());
  if (cofactor) EC_KEY_set_flags(own, EC_FLAG_COFACTOR_ECDH);
  EC_POINT* public_point = EC_POINT_new(curve.group);
  EC_POINT_set_affine_coordinates(curve.group, public_point, peer.x.get(), peer.y.get(), nullptr);
  std::vector<uint8_t> secret(F);
  int length = ECDH_compute_key(secret.data(), secret.size(), public_point, own, nullptr);
  EC_POINT_free(public_point);
  EC_KEY_free(own);
  ERR_clear_error();

  if (length != F) {
    if (result.expected.status == lzp::StOk) fail("OpenSSL refused an ECDH that the model accepts");
    return;
  }
  if (result.expected.status == lzp::StOk && result.expected.result.x.bytes(F, true) != secret)
    fail("model and OpenSSL disagree on the ECDH secret");
  if (result.record.status != lzp::StOk) return;
  auto seen = bench.memory.read(out, F);
  auto expected = Bn::from_bytes(secret.data(), F, true).bytes(F, out_big);
  if (seen != expected) fail("ECDH secret differs from OpenSSL: " + bytes_hex(seen) + " vs " + bytes_hex(expected));
}

}  // namespace tb
