// =============================================================================
// tests_model.cpp : reference model against OpenSSL, no engine involved
// =============================================================================

#include "helpers.h"
#include "tests.h"

namespace tb {

LZP_TEST(model_selfcheck, 901) {
  for (const char* name : {"sect163k1", "sect283k1", "secp256r1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);

    // parameter block read back by the model's curve load
    std::string reason;
    auto loaded = lzp::curve_from_block(curve.parameter_block(), reason);
    if (!loaded) fail(curve.name + ": model refuses its own parameter block: " + reason);
    if (loaded->p != curve.p || loaded->n != curve.n || loaded->field_bytes != curve.field_bytes ||
        loaded->scalar_bytes != curve.scalar_bytes)
      fail(curve.name + ": parameter block does not round-trip");

    // model arithmetic against EC_POINT_mul
    Bn n_minus_1 = curve.n;
    BN_sub_word(n_minus_1.get(), 1);
    for (int i = 0; i < 12; ++i) {
      lzp::Point point = i % 2 ? subgroup_point(bench, curve) : group_point(bench, curve);
      Bn scalar = i < 4 ? (i == 0 ? Bn() : i == 1 ? Bn(1) : i == 2 ? n_minus_1 : curve.n)
                        : random_bytes_scalar(bench, curve.scalar_bytes);
      if (!curve.openssl_on_curve(point)) fail(curve.name + ": generated point is off the curve");
      if (!(curve.mul(scalar, point) == curve.openssl_mul(scalar, point)))
        fail(curve.name + ": model k*P differs from OpenSSL for k=" + scalar.hex());
    }

    // small-order points and the x = 0 point
    if (curve.cofactor == 1) continue;
    lzp::Point order2 = small_order_point(curve, 2, 3);
    if (!order2.x.is_zero()) fail(curve.name + ": order-2 point has x != 0");
    if (curve.cofactor >= 4) {
      lzp::Point order4 = small_order_point(curve, 4, 5);
      if (!curve.mul(Bn(4), order4).infinity || curve.mul(Bn(2), order4).infinity)
        fail(curve.name + ": order-4 point is wrong");
    }
  }

  // X25519 block and ladder
  std::string reason;
  auto montgomery = lzp::curve_from_block(lzp::curve25519_block(), reason);
  if (!montgomery || montgomery->field_bytes != 32) fail("model refuses the X25519 block: " + reason);
  {
    const lzp::Curve& m = *montgomery;
    Bn x(9);
    Bn right = m.add(m.add(m.mul(m.sqr(x), x), m.mul(m.a, m.sqr(x))), x);
    if (m.sqr(m.gy) != right) fail("X25519 block: base point not on the curve");
    // RFC 7748 section 5.2, first test vector
    auto scalar = Bn::from_hex("C49A44BA44226A50185AFCC10A4C1462DD5E46824B15163B9D7C52F06BE346A5").bytes(32, false);
    auto u = Bn::from_hex("4C1CABD0A603A9103B35B326EC2466727C5FB124A4C19435DB3030586768DBE6").bytes(32, false);
    auto expected = Bn::from_hex("5285A2775507B454F7711C4903CFEC324F088DF24DEA948E90C6E99D3755DAC3").bytes(32, false);
    if (lzp::x25519_reference(scalar, u) != expected) fail("model X25519 misses the RFC 7748 vector");
  }

  // model predictions for jobs, memory served by the bench without the engine
  const lzp::Curve& curve = lzp::Curve::named("sect283k1");
  lzp::Model& model = bench.model;
  model.rings[0].log2size = 4;
  uint64_t block = place_bytes(bench, curve.parameter_block(), 0);
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 2;
  load.in[0] = block;
  auto reader = [&](uint64_t address, size_t length) { return bench.memory.read(address, length); };
  if (model.execute(0, load, reader).status != lzp::StOk) fail("model refuses the sect283k1 load");
  if (model.execute(1, load, reader).status != lzp::StCurveError) fail("model lets ring 1 load a curve");
  if (model.curve_valid_mask() != 0x0004) fail("model curve mask");

  lzp::Point order4 = small_order_point(curve, 4, 9);
  uint64_t scalar = place_scalar(bench, curve, Bn(7), false, 0);
  uint64_t in = place_point(bench, curve, order4, false, 1);
  if (model.execute(0, point_mul(2, in, scalar, 0x1000, 0), reader).status != lzp::StPointInvalid)
    fail("model accepts an order-4 point");

  lzp::Point point = subgroup_point(bench, curve);
  in = place_point(bench, curve, point, true, 3);
  scalar = place_scalar(bench, curve, Bn(7), true, 0);
  uint64_t before = model.entropy_used;
  auto expected = model.execute(0, point_mul(2, in, scalar, 0x1000, lzp::FlagInBig), reader);
  if (expected.status != lzp::StOk || expected.entropy_words != 1 + 5 ||
      model.entropy_used != before + expected.entropy_words)
    fail("model POINT_MUL prediction on sect283k1");

  // secure-port and window ownership rules
  if (model.secure_load(3, 9, Bn(5), lzp::KeyMeta::ec(0)) != lzp::SkeyOk || model.secure_load(4, 9, Bn(6), lzp::KeyMeta::ec(0)) != lzp::SkeyRefused ||
      model.key_commit(4, 9, Bn(6), lzp::KeyMeta::ec(0), true) || !model.key_commit(3, 9, Bn(8), lzp::KeyMeta::ec(0), true) ||
      model.key_commit(3, 10, Bn(8), lzp::KeyMeta::ec(0), false))
    fail("model slot ownership rules");
  if (model.slot_owner_word(1) != 0x30 || model.slot_valid_mask() != (1ull << 9)) fail("model slot registers");
}

}  // namespace tb
