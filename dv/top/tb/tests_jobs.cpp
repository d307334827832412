// =============================================================================
// tests_jobs.cpp : curve loads, point multiplication, ECDH and bus errors
// =============================================================================

#include <openssl/evp.h>

#include <algorithm>
#include <cstdio>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

// =============================================================================
// Shared flows
// =============================================================================

void point_mul_random(Bench& bench, const char* name, int iterations) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve, 3);

  for (int i = 0; i < iterations; ++i) {
    bool in_big = bench.random.percent(50);
    bool out_big = bench.random.percent(50);
    bool in_slot = i % 2 == 1;
    lzp::Point point = i % 3 == 0 ? group_point(bench, curve) : subgroup_point(bench, curve);

    // every third scalar may reach n, which the range check refuses
    Bn scalar = random_scalar(bench, curve.n);
    if (i % 3 == 2) {
      scalar = random_bytes_scalar(bench, curve.scalar_bytes);
      BN_mask_bits(scalar.get(), curve.n.bits());
    }

    uint8_t flags = (in_big ? lzp::FlagInBig : 0) | (out_big ? lzp::FlagOutBig : 0);
    uint64_t in = place_point(bench, curve, point, in_big, static_cast<int>(bench.random.below(16)));
    uint64_t scalar_address = 0;
    if (in_slot) {
      bench.key_window(0, 12, scalar, lzp::KeyMeta::ec(3));
      flags |= lzp::FlagKeyInSlot;
    } else {
      scalar_address = place_scalar(bench, curve, scalar, in_big, static_cast<int>(bench.random.below(16)));
    }
    uint64_t out = bench.alloc(2 * curve.field_bytes, static_cast<int>(bench.random.below(16)));
    auto result = bench.run(0, point_mul(3, in, scalar_address, out, flags, 12));
    check_point_mul(bench, curve, result, scalar, point, out, out_big);
  }
}

void ecdh_random(Bench& bench, const char* name, bool cofactor, int iterations) {
  const lzp::Curve& curve = lzp::Curve::named(name);
  boot_with_curve(bench, curve, 1);

  for (int i = 0; i < iterations; ++i) {
    bool in_big = bench.random.percent(50);
    bool out_big = bench.random.percent(50);
    int slot = 30 + i;
    Bn key = random_scalar(bench, curve.n);
    if (i % 2)
      bench.secure_load(0, slot, key, lzp::KeyMeta::ec(1));
    else
      bench.key_window(0, slot, key, lzp::KeyMeta::ec(1));

    // plain mode gets subgroup points, cofactor mode any point of the group
    lzp::Point peer = cofactor ? group_point(bench, curve) : subgroup_point(bench, curve);
    uint8_t flags = (in_big ? lzp::FlagInBig : 0) | (out_big ? lzp::FlagOutBig : 0) |
                    (cofactor ? lzp::FlagCofactor : 0);
    uint64_t in = place_point(bench, curve, peer, in_big, static_cast<int>(bench.random.below(16)));
    uint64_t out = bench.alloc(curve.field_bytes, static_cast<int>(bench.random.below(16)));
    auto result = bench.run(0, ecdh(1, in, out, flags, slot));
    check_ecdh(bench, curve, result, key, peer, cofactor, out, out_big);
  }

  // plain mode refuses a peer outside the subgroup
  if (!cofactor && curve.cofactor > 1) {
    lzp::Point peer = small_order_point(curve, 2, 7);
    lzp::Point outside = curve.add(subgroup_point(bench, curve), peer);
    uint64_t in = place_point(bench, curve, outside, false, 0);
    uint64_t out = bench.alloc(curve.field_bytes);
    auto result = bench.run(0, ecdh(1, in, out, 0, 30));
    if (result.record.status != lzp::StPointInvalid) fail("plain ECDH accepted a point outside the subgroup");
  }
}

struct CycleStats {
  std::vector<uint64_t> port;
  std::vector<uint64_t> record;
};

void expect_constant(const CycleStats& stats, const std::string& what) {
  if (stats.port.empty()) fail(what + ": no jobs measured");
  auto port = std::minmax_element(stats.port.begin(), stats.port.end());
  auto record = std::minmax_element(stats.record.begin(), stats.record.end());
  std::printf("  %-36s jobs %3zu  port %llu..%llu  record %llu..%llu\n", what.c_str(), stats.port.size(),
              static_cast<unsigned long long>(*port.first), static_cast<unsigned long long>(*port.second),
              static_cast<unsigned long long>(*record.first), static_cast<unsigned long long>(*record.second));
  if (*record.first != *record.second) fail(what + ": record cycle count varies");
}

// Secret-scalar jobs isolated, then back to back with key writes to other slots meanwhile.
void constant_time(Bench& bench, int count) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.setup_ring(1, 8);
  int F = curve.field_bytes;

  CycleStats isolated_mul, isolated_ecdh;
  std::vector<std::pair<Bn, lzp::Point>> jobs;
  for (int i = 0; i < count; ++i) jobs.emplace_back(random_scalar(bench, curve.n), subgroup_point(bench, curve));

  for (int i = 0; i < count; ++i) {
    const auto& job = jobs[i];
    uint64_t in = place_point(bench, curve, job.second, false, 0);
    uint64_t scalar = place_scalar(bench, curve, job.first, false, 0);
    uint64_t out = bench.alloc(2 * F);
    auto result = bench.run(0, point_mul(0, in, scalar, out, 0));
    check_point_mul(bench, curve, result, job.first, job.second, out, false);
    isolated_mul.port.push_back(result.port_cycles());
    isolated_mul.record.push_back(result.record.cycles);

    bench.key_window(0, 2, job.first, lzp::KeyMeta::ec(0));
    out = bench.alloc(F);
    result = bench.run(0, ecdh(0, in, out, lzp::FlagCofactor, 2));
    check_ecdh(bench, curve, result, job.first, job.second, true, out, false);
    isolated_ecdh.port.push_back(result.port_cycles());
    isolated_ecdh.record.push_back(result.record.cycles);
  }
  expect_constant(isolated_mul, "POINT_MUL isolated");
  expect_constant(isolated_ecdh, "ECDH isolated");
  auto mul_port = std::minmax_element(isolated_mul.port.begin(), isolated_mul.port.end());
  if (*mul_port.first != *mul_port.second) fail("POINT_MUL port cycle count varies between isolated jobs");
  auto ecdh_port = std::minmax_element(isolated_ecdh.port.begin(), isolated_ecdh.port.end());
  if (*ecdh_port.first != *ecdh_port.second) fail("ECDH port cycle count varies between isolated jobs");

  // back to back on ring 1, POINT_MUL and ECDH alternating, in waves of 32
  // so that every ECDH has its own slot, with key writes to other slots and a
  // doorbell on another ring meanwhile
  bench.setup_ring(2);
  CycleStats batch_mul, batch_ecdh;
  constexpr int Wave = 32;
  for (int first = 0; first < count; first += Wave) {
    int last = std::min(count, first + Wave);
    std::vector<uint64_t> outs;
    for (int i = first; i < last; ++i) {
      const auto& job = jobs[i];
      uint64_t in = place_point(bench, curve, job.second, false, 0);
      int slot = 3 + (i - first) / 2;
      if (i % 2 == 0) {
        uint64_t scalar = place_scalar(bench, curve, job.first, false, 0);
        outs.push_back(bench.alloc(2 * F));
        bench.submit(1, point_mul(0, in, scalar, outs.back(), 0));
      } else {
        bench.key_window(1, slot, job.first, lzp::KeyMeta::ec(0));
        outs.push_back(bench.alloc(F));
        bench.submit(1, ecdh(0, in, outs.back(), lzp::FlagCofactor, slot));
      }
    }
    for (int i = 0; i < 4; ++i) bench.key_window(2, 40 + i, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
    lzp::Descriptor other;
    other.opcode = 0x7E;
    bench.submit(2, other);
    for (int i = first; i < last; ++i) {
      auto result = bench.wait_job(1, 100000);
      if (i % 2 == 0) {
        check_point_mul(bench, curve, result, jobs[i].first, jobs[i].second, outs[i - first], false);
        batch_mul.record.push_back(result.record.cycles);
        batch_mul.port.push_back(result.port_cycles());
      } else {
        check_ecdh(bench, curve, result, jobs[i].first, jobs[i].second, true, outs[i - first], false);
        batch_ecdh.record.push_back(result.record.cycles);
        batch_ecdh.port.push_back(result.port_cycles());
      }
    }
    bench.wait_job(2, 100000);
  }
  expect_constant(batch_mul, "POINT_MUL back to back");
  expect_constant(batch_ecdh, "ECDH back to back");
  if (batch_mul.record.front() != isolated_mul.record.front() ||
      batch_ecdh.record.front() != isolated_ecdh.record.front())
    fail("record cycle count differs between isolated and back-to-back jobs");
}

}  // namespace

// =============================================================================
// Curve table
// =============================================================================

LZP_TEST(curve_load_sect163k1, 201) {
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 0, lzp::Curve::named("sect163k1"));
  bench.load_curve(0, 9, lzp::Curve::named("sect163k1"));
}

LZP_TEST(curve_load_sect283k1, 202) {
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 5, lzp::Curve::named("sect283k1"));
  bench.load_curve(0, 15, lzp::Curve::named("sect283k1"));
}

LZP_TEST(curve_load_secp256r1, 206) {
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 2, lzp::Curve::named("secp256r1"));
}

LZP_TEST(curve_load_trinomial, 205) {
  boot(bench);
  bench.setup_ring(0);
  bench.load_curve(0, 7, lzp::Curve::named("sect233k1"));
}

// A prime near 2^576 whose group order h*n needs 577 bits is refused.
LZP_TEST(curve_load_order_577_bits, 208) {
  boot(bench);
  bench.setup_ring(0);
  std::vector<uint8_t> block(16 + 6 * 72, 0);
  block[0] = 1;
  block[1] = 2;
  Bn p, n;
  BN_set_bit(p.get(), 576);
  BN_sub_word(p.get(), 1);
  BN_set_bit(n.get(), 575);
  BN_add_word(n.get(), 1);
  const Bn values[6] = {p, Bn(1), Bn(1), Bn(1), Bn(1), n};
  for (int i = 0; i < 6; ++i) {
    auto bytes = values[i].bytes(72, false);
    std::copy(bytes.begin(), bytes.end(), block.begin() + 16 + 72 * i);
  }
  lzp::Descriptor desc;
  desc.opcode = lzp::OpCurveLoad;
  desc.curve = 6;
  desc.in[0] = place_bytes(bench, block, 0);
  auto result = bench.run(0, desc, 400000);
  if (result.record.status != lzp::StCurveError) fail("curve with a 577-bit group order accepted");
}

// secp128r2 has h = 4, so its prime-field programs take the complete ladder.
LZP_TEST(curve_secp128r2_all_ops, 209) {
  point_mul_random(bench, "secp128r2", 3);
  ecdh_random(bench, "secp128r2", false, 2);
  ecdh_random(bench, "secp128r2", true, 2);
}

LZP_TEST(curve_load_no_perm, 203) {
  const lzp::Curve& k163 = lzp::Curve::named("sect163k1");
  const lzp::Curve& k283 = lzp::Curve::named("sect283k1");
  boot(bench);
  bench.setup_ring(0);
  bench.setup_ring(3);

  // refused on an empty entry, then loaded by ring 0
  bench.load_curve(3, 2, k163, lzp::StCurveError);
  bench.load_curve(0, 2, k163);

  // a refused load leaves the loaded entry as it was
  bench.load_curve(3, 2, k283, lzp::StCurveError);
  Bn key = random_scalar(bench, k163.n);
  bench.key_window(3, 4, key, lzp::KeyMeta::ec(2));
  lzp::Point point = subgroup_point(bench, k163);
  uint64_t in = place_point(bench, k163, point, false, 0);
  uint64_t out = bench.alloc(2 * k163.field_bytes);
  auto result = bench.run(3, point_mul(2, in, 0, out, lzp::FlagKeyInSlot, 4));
  check_point_mul(bench, k163, result, key, point, out, false);

  // permission granted
  bench.write(reg::CurvePerm, (1u << 3) | 1u);
  bench.model.curve_perm = (1u << 3) | 1u;
  bench.load_curve(3, 4, k283);
}

LZP_TEST(curve_load_bad_params, 204) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot(bench);
  bench.setup_ring(0);

  auto submit_block = [&](std::vector<uint8_t> block, int entry) {
    lzp::Descriptor desc;
    desc.opcode = lzp::OpCurveLoad;
    desc.curve = static_cast<uint8_t>(entry);
    desc.in[0] = place_bytes(bench, block, 0);
    auto result = bench.run(0, desc, 400000);
    if (result.record.status != lzp::StCurveError) fail("bad parameter block accepted");
    bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID", 0xFFFF);
  };

  auto block = curve.parameter_block();
  auto bad_cofactor = block;
  bad_cofactor[1] = 3;
  submit_block(bad_cofactor, 1);
  auto bad_field = block;
  bad_field[0] = 3;
  submit_block(bad_field, 1);
  auto bad_base = block;
  bad_base[16 + 72 * 4] ^= 1;  // Gy
  submit_block(bad_base, 1);
  auto bad_order = block;
  bad_order[16 + 72 * 5] ^= 2;  // n
  submit_block(bad_order, 1);
}

LZP_TEST(desc_bad_fields, 207) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 4;
  load.in[0] = place_bytes(bench, lzp::curve25519_block(), 0);
  bench.run(0, load, 400000);

  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  uint64_t out = bench.alloc(64);

  // unknown and reserved opcodes, long-integer opcodes with zero lengths,
  // entries that are empty or out of range, the wrong field type
  for (uint8_t opcode : {0x00, 0x09, 0x0A, 0x0F, 0x10, 0x80, 0xFF}) {
    lzp::Descriptor desc = point_mul(0, in, scalar, out, 0);
    desc.opcode = opcode;
    bench.run(0, desc);
  }
  for (int entry : {3, 16, 200, 4}) bench.run(0, point_mul(entry, in, scalar, out, 0));
  lzp::Descriptor exchange;
  exchange.opcode = lzp::OpX25519;
  exchange.curve = 0;
  exchange.in[0] = in;
  exchange.in[1] = scalar;
  exchange.out[0] = out;
  bench.run(0, exchange);

  // the ring goes on
  auto result = bench.run(0, point_mul(0, in, scalar, out, 0));
  if (result.record.status != lzp::StOk) fail("POINT_MUL after rejected descriptors");
}

LZP_TEST(ring_prefetch_limit, 608) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  for (int i = 0; i < 5; ++i) bench.submit(0, point_mul(0, in, scalar, bench.alloc(2 * curve.field_bytes), 0));

  // at most one job running and one prefetched
  for (int done = 0; done < 5;) {
    uint32_t fetched = bench.read(reg::ring(0, reg::Cons)) & 0xFFFF;
    uint32_t completed = bench.read(reg::ring(0, reg::CplProd)) & 0xFFFF;
    if (fetched > completed + 2)
      fail(std::to_string(fetched - completed) + " descriptors fetched and not completed");
    if (completed > static_cast<uint32_t>(bench.model.rings[0].cpl_prod)) {
      bench.wait_job(0);
      ++done;
    }
    bench.step(50);
  }
}

// =============================================================================
// Point multiplication and ECDH
// =============================================================================

LZP_TEST(pmul_sect163k1_random, 301) { point_mul_random(bench, "sect163k1", 8); }
LZP_TEST(pmul_sect283k1_random, 302) { point_mul_random(bench, "sect283k1", 6); }
LZP_TEST(ecdh_sect163k1_plain, 303) { ecdh_random(bench, "sect163k1", false, 4); }
LZP_TEST(ecdh_sect163k1_cofactor, 304) { ecdh_random(bench, "sect163k1", true, 4); }
LZP_TEST(ecdh_sect283k1_plain, 305) { ecdh_random(bench, "sect283k1", false, 3); }
LZP_TEST(ecdh_sect283k1_cofactor, 306) { ecdh_random(bench, "sect283k1", true, 3); }

LZP_TEST(pmul_secp256r1_random, 311) { point_mul_random(bench, "secp256r1", 4); }
LZP_TEST(ecdh_secp256r1, 312) { ecdh_random(bench, "secp256r1", false, 3); }

LZP_TEST(x25519_random, 313) {
  boot(bench);
  bench.setup_ring(0);
  load_curve25519(bench, 0, 4);

  for (int i = 0; i < 4; ++i) {
    std::vector<uint8_t> scalar(32), u(32);
    for (auto& byte : scalar) byte = static_cast<uint8_t>(bench.random.next());
    for (auto& byte : u) byte = static_cast<uint8_t>(bench.random.next());
    if (i == 0) u.assign(32, 0), u[0] = 9;

    lzp::Descriptor desc;
    desc.opcode = lzp::OpX25519;
    desc.curve = 4;
    desc.in[0] = place_bytes(bench, u, i);
    desc.out[0] = bench.alloc(32, 3 * i);
    if (i % 2) {
      bench.key_window(0, 14, Bn::from_bytes(scalar.data(), 32, false), lzp::KeyMeta::ec(4));
      desc.flags = lzp::FlagKeyInSlot;
      desc.key_slot = 14;
    } else {
      desc.in[1] = place_bytes(bench, scalar, 5);
    }
    bench.run(0, desc);

    // OpenSSL's X25519 derive
    EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, scalar.data(), 32);
    EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), 32);
    EVP_PKEY_CTX* derive = EVP_PKEY_CTX_new(own, nullptr);
    std::vector<uint8_t> secret(32);
    size_t length = secret.size();
    bool derived = EVP_PKEY_derive_init(derive) == 1 && EVP_PKEY_derive_set_peer(derive, peer) == 1 &&
                   EVP_PKEY_derive(derive, secret.data(), &length) == 1;
    EVP_PKEY_CTX_free(derive);
    EVP_PKEY_free(peer);
    EVP_PKEY_free(own);
    if (!derived) fail("OpenSSL refused an X25519 derive the test expects to succeed");
    if (secret != lzp::x25519_reference(scalar, u)) fail("model and OpenSSL disagree on X25519");
    if (bench.memory.read(desc.out[0], 32) != secret) fail("X25519 result differs from OpenSSL");
  }

  // small-order u values give the all-zero result, which is refused
  for (uint8_t low : {0, 1}) {
    std::vector<uint8_t> u(32, 0);
    u[0] = low;
    lzp::Descriptor desc;
    desc.opcode = lzp::OpX25519;
    desc.curve = 4;
    desc.in[0] = place_bytes(bench, u, 0);
    desc.in[1] = place_bytes(bench, std::vector<uint8_t>(32, 0x5A), 0);
    desc.out[0] = bench.alloc(32);
    auto result = bench.run(0, desc);
    if (result.expected.status != lzp::StPointInvalid) fail("harness: model accepts a small-order u");
  }
}

LZP_TEST(pmul_scalar_edges, 307) {
  for (const char* name : {"sect163k1", "sect283k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    lzp::Point point = subgroup_point(bench, curve);
    lzp::Point full = group_point(bench, curve);
    while (curve.mul(curve.n, full).infinity) full = group_point(bench, curve);

    Bn n_minus_1 = curve.n;
    BN_sub_word(n_minus_1.get(), 1);
    Bn n_plus_1 = curve.n;
    BN_add_word(n_plus_1.get(), 1);
    const Bn scalars[] = {Bn(), Bn(1), Bn(2), n_minus_1, curve.n, n_plus_1};
    for (const lzp::Point& input : {point, full}) {
      uint64_t in = place_point(bench, curve, input, false, 0);
      for (const Bn& scalar : scalars) {
        uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
        uint64_t out = bench.alloc(2 * curve.field_bytes);
        auto result = bench.run(0, point_mul(0, in, scalar_address, out, 0));
        if (scalar < curve.n) check_point_mul(bench, curve, result, scalar, input, out, false);
      }
    }

    // the same values as slot keys, for POINT_MUL and ECDH
    uint64_t in = place_point(bench, curve, point, false, 0);
    for (const Bn& key : scalars) {
      bench.key_window(0, 6, key, lzp::KeyMeta::ec(0));
      uint64_t out = bench.alloc(2 * curve.field_bytes);
      auto result = bench.run(0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 6));
      if (key < curve.n) check_point_mul(bench, curve, result, key, point, out, false);
      result = bench.run(0, ecdh(0, in, out, 0, 6));
    }
  }
}

LZP_TEST(pmul_x_zero, 308) {
  for (const char* name : {"sect163k1", "sect283k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    lzp::Point zero_x = lzp::Point::at(Bn(), curve.sqrt(curve.b));
    if (!curve.on_curve(zero_x)) fail("harness: (0, sqrt(b)) not on " + curve.name);
    uint64_t in = place_point(bench, curve, zero_x, false, 0);
    uint64_t scalar = place_scalar(bench, curve, Bn(3), false, 0);
    uint64_t out = bench.alloc(2 * curve.field_bytes);
    bench.run(0, point_mul(0, in, scalar, out, 0));
    bench.key_window(0, 5, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
    bench.run(0, ecdh(0, in, out, lzp::FlagCofactor, 5));
    bench.run(0, ecdh(0, in, out, 0, 5));
  }
}

LZP_TEST(pmul_invalid_points, 309) {
  for (const char* name : {"sect163k1", "sect283k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    int F = curve.field_bytes;
    uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
    uint64_t out = bench.alloc(2 * F);
    lzp::Point good = subgroup_point(bench, curve);

    // off the curve
    lzp::Point off = good;
    off.y = curve.add(off.y, Bn(1));
    bench.run(0, point_mul(0, place_point(bench, curve, off, false, 0), scalar, out, 0));

    // coordinate wider than m
    if (curve.m % 8) {
      auto raw = good.x.bytes(F, false);
      raw[F - 1] |= static_cast<uint8_t>(0x80);
      auto y = good.y.bytes(F, false);
      raw.insert(raw.end(), y.begin(), y.end());
      bench.run(0, point_mul(0, place_bytes(bench, raw, 0), scalar, out, 0));
    }

    // small order: order 4 exists where h = 4
    if (curve.cofactor >= 4) {
      lzp::Point order4 = small_order_point(curve, 4, 11);
      auto result = bench.run(0, point_mul(0, place_point(bench, curve, order4, false, 0), scalar, out, 0));
      if (result.record.status != lzp::StPointInvalid) fail("order-4 point accepted by POINT_MUL");
      bench.key_window(0, 6, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
      bench.run(0, ecdh(0, place_point(bench, curve, order4, true, 3), out, lzp::FlagInBig | lzp::FlagCofactor, 6));
    }
  }
}

LZP_TEST(validate_points, 310) {
  for (const char* name : {"sect163k1", "sect283k1"}) {
    const lzp::Curve& curve = lzp::Curve::named(name);
    boot_with_curve(bench, curve);
    lzp::Point outside = group_point(bench, curve);
    while (curve.mul(curve.n, outside).infinity) outside = group_point(bench, curve);
    lzp::Point off = subgroup_point(bench, curve);
    off.x = curve.add(off.x, Bn(2));
    const lzp::Point points[] = {subgroup_point(bench, curve), curve.generator(), outside, off,
                                 small_order_point(curve, 2, 13)};
    for (const auto& point : points) {
      lzp::Descriptor desc;
      desc.opcode = lzp::OpValidate;
      desc.in[0] = place_point(bench, curve, point, true, 9);
      desc.flags = lzp::FlagInBig;
      bench.run(0, desc);
    }
  }
}

// =============================================================================
// Bus errors and backpressure
// =============================================================================

LZP_TEST(bus_desc_error, 401) {
  boot(bench);
  bench.setup_ring(0, 2);
  const lzp::RingState& ring = bench.model.rings[0];

  lzp::Descriptor bad;
  bad.opcode = 0x5F;
  for (int response : {lzp::RespSlvErr, lzp::RespDecErr}) {
    uint64_t address = ring.desc_addr(ring.prod);
    bench.memory.errors.push_back(ErrorRange{address, address + 64, response, true, false});
    bench.submit(0, bad);
    bench.pending.back().expected.status = lzp::StDescError;
    bench.wait_job(0, 20000);
    bench.memory.errors.clear();
  }

  // the ring goes on, across the wrap of a four-entry ring
  for (int i = 0; i < 5; ++i) bench.run(0, bad, 20000);
  bench.expect_read(reg::ring(0, reg::Cons), 7, "CONS after seven jobs", 0xFFFF);
  bench.expect_read(reg::ring(0, reg::CplProd), 7, "CPL_PROD after seven jobs", 0xFFFF);
}

LZP_TEST(bus_operand_error, 402) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  int F = curve.field_bytes;
  lzp::Point point = subgroup_point(bench, curve);
  Bn scalar = random_scalar(bench, curve.n);

  struct Case {
    int operand;
    int response;
  } cases[] = {{0, lzp::RespSlvErr}, {1, lzp::RespDecErr}, {0, lzp::RespDecErr}, {1, lzp::RespSlvErr}};
  for (const auto& item : cases) {
    uint64_t in = place_point(bench, curve, point, false, 5);
    uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 9);
    uint64_t out = bench.alloc(2 * F);
    uint64_t target = item.operand == 0 ? in : scalar_address;
    bench.memory.errors.push_back(ErrorRange{target, target + 8, item.response, true, false});
    bench.submit(0, point_mul(0, in, scalar_address, out, 0));
    lzp::Expected& expected = bench.pending.back().expected;
    expected.status = lzp::StBusError;
    expected.writes.clear();
    expected.entropy_words = -1;
    bench.wait_job(0, 50000);
    bench.memory.errors.clear();
  }

  // no hang, the next job is served
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
  uint64_t out = bench.alloc(2 * F);
  auto result = bench.run(0, point_mul(0, in, scalar_address, out, 0));
  check_point_mul(bench, curve, result, scalar, point, out, false);
}

LZP_TEST(bus_result_error, 403) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  int F = curve.field_bytes;
  lzp::Point point = subgroup_point(bench, curve);
  Bn scalar = random_scalar(bench, curve.n);
  bench.key_window(0, 8, scalar, lzp::KeyMeta::ec(0));

  for (int response : {lzp::RespSlvErr, lzp::RespDecErr}) {
    for (bool exchange : {false, true}) {
      uint64_t in = place_point(bench, curve, point, false, 0);
      uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
      uint64_t out = bench.alloc(2 * F, 7);
      bench.memory.errors.push_back(ErrorRange{out, out + 2 * F, response, false, true});
      if (exchange)
        bench.submit(0, ecdh(0, in, out, lzp::FlagCofactor, 8));
      else
        bench.submit(0, point_mul(0, in, scalar_address, out, 0));
      lzp::Expected& expected = bench.pending.back().expected;
      expected.status = lzp::StBusError;
      expected.writes.clear();
      expected.entropy_words = -1;
      bench.wait_job(0, 50000);
      bench.memory.errors.clear();
    }
  }

  // a completion written after a bus error keeps the ring going
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(F);
  auto result = bench.run(0, ecdh(0, in, out, lzp::FlagCofactor, 8));
  check_ecdh(bench, curve, result, scalar, point, true, out, false);
}

LZP_TEST(backpressure_all_channels, 404) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  bench.memory.ready_chance = 55;
  bench.memory.valid_chance = 60;
  bench.memory.reorder = true;
  bench.memory.interleave = true;
  bench.axil.max_delay = 4;
  bench.axil.ready_chance = 60;
  bench.entropy.stall_chance = 40;
  bench.skey.gap_chance = 50;
  boot_with_curve(bench, curve);
  bench.setup_ring(6);
  int F = curve.field_bytes;

  for (int i = 0; i < 4; ++i) {
    bench.memory.read_latency = 1 + bench.random.below(30);
    bench.memory.write_latency = 1 + bench.random.below(30);
    lzp::Point point = group_point(bench, curve);
    Bn scalar = random_scalar(bench, curve.n);
    bool big = i % 2;
    uint64_t in = place_point(bench, curve, point, big, 1 + i);
    uint64_t scalar_address = place_scalar(bench, curve, scalar, big, 15 - i);
    uint64_t out = bench.alloc(2 * F, 3 + i);
    uint8_t flags = big ? lzp::FlagInBig | lzp::FlagOutBig : 0;
    auto result = bench.run(6, point_mul(0, in, scalar_address, out, flags));
    check_point_mul(bench, curve, result, scalar, point, out, big);

    bench.secure_load(6, 50 + i, scalar, lzp::KeyMeta::ec(0));
    out = bench.alloc(F, 11);
    result = bench.run(6, ecdh(0, in, out, lzp::FlagCofactor | flags, 50 + i));
    check_ecdh(bench, curve, result, scalar, point, true, out, big);
  }
}

LZP_TEST(entropy_timeout, 405) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.write(reg::EntTimeout, 300);
  lzp::Point point = subgroup_point(bench, curve);
  Bn scalar = random_scalar(bench, curve.n);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  // a starved draw ends the job, nothing is written
  bench.entropy.stopped = true;
  bench.submit(0, point_mul(0, in, scalar_address, out, 0));
  lzp::Expected& expected = bench.pending.back().expected;
  expected.status = lzp::StEntropyError;
  expected.writes.clear();
  expected.write_ranges.clear();
  expected.entropy_words = -1;
  auto result = bench.wait_job(0, 20000);
  if (result.record.cycles < 300) fail("ENTROPY_ERROR before the programmed timeout");

  // the source back, the next job completes
  bench.entropy.stopped = false;
  result = bench.run(0, point_mul(0, in, scalar_address, out, 0));
  check_point_mul(bench, curve, result, scalar, point, out, false);
}

LZP_TEST(key_zeroize_in_use, 406) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  for (uint8_t opcode : {lzp::OpPointMul, lzp::OpEcdh}) {
    Bn key = random_scalar(bench, curve.n);
    bench.key_window(0, 17, key, lzp::KeyMeta::ec(0));
    lzp::Descriptor desc = opcode == lzp::OpPointMul ? point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 17)
                                                     : ecdh(0, in, out, lzp::FlagCofactor, 17);
    bench.submit(0, desc);
    lzp::Expected& expected = bench.pending.back().expected;
    expected.status = lzp::StKeyZeroized;
    expected.writes.clear();
    expected.write_ranges.clear();
    expected.entropy_words = -1;
    bench.step(1200);
    bench.write(reg::Zeroize, 17);
    bench.model.zeroize(17);
    bench.wait_job(0, 20000);
    bench.wait_slot_scrubbed(17);
    bench.check_slot_registers("slot zeroized in use");
  }
}

LZP_TEST(axi_port_rules, 407) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  bench.memory.strict_classes = true;
  bench.memory.read_latency = 40;
  bench.memory.write_latency = 40;
  boot_with_curve(bench, curve);
  bench.setup_ring(1);

  // every traffic class, with long latency so that transactions pile up
  lzp::Point point = group_point(bench, curve);
  Bn scalar = random_scalar(bench, curve.n);
  bench.key_window(0, 3, scalar, lzp::KeyMeta::ec(0));
  for (int i = 0; i < 3; ++i) {
    uint64_t in = place_point(bench, curve, point, i % 2, 5 * i);
    uint64_t scalar_address = place_scalar(bench, curve, scalar, i % 2, 3 * i);
    uint64_t out = bench.alloc(2 * curve.field_bytes, 7 * i);
    bench.submit(0, point_mul(0, in, scalar_address, out, i % 2 ? lzp::FlagInBig : 0));
    bench.submit(0, ecdh(0, in, bench.alloc(curve.field_bytes, i), lzp::FlagCofactor, 3));
    bench.submit(1, lzp::Descriptor{});
  }
  for (int i = 0; i < 3; ++i) bench.wait_job(1, 200000);
  for (int i = 0; i < 6; ++i) bench.wait_job(0, 200000);
}

// Jobs of every kind on three rings at once, with backpressure, so that jobs
// of different rings interleave their fetches, loads, stores and records.
LZP_TEST(random_mix, 408) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  bench.memory.ready_chance = 80;
  bench.memory.valid_chance = 80;
  bench.memory.reorder = true;
  bench.entropy.stall_chance = 20;
  boot_with_curve(bench, curve);
  const int rings[] = {1, 2, 3};
  for (int i = 0; i < 3; ++i) bench.setup_ring(rings[i], 4, i);
  for (int ring : rings) bench.key_window(ring, 40 + ring, random_scalar(bench, curve.n), lzp::KeyMeta::ec(0));
  int F = curve.field_bytes;

  struct Job {
    int ring;
    uint8_t opcode;
    Bn scalar;
    lzp::Point point;
    uint64_t out;
    uint8_t flags;
  };
  for (int burst = 0; burst < 4; ++burst) {
    std::vector<Job> jobs;
    int count = 3 + static_cast<int>(bench.random.below(4));
    for (int i = 0; i < count; ++i) {
      Job job;
      job.ring = rings[bench.random.below(3)];
      job.flags = bench.random.percent(50) ? lzp::FlagInBig | lzp::FlagOutBig : 0;
      bool big = job.flags & lzp::FlagInBig;
      job.point = bench.random.percent(50) ? group_point(bench, curve) : subgroup_point(bench, curve);
      uint64_t in = place_point(bench, curve, job.point, big, static_cast<int>(bench.random.below(16)));
      job.out = bench.alloc(2 * F, static_cast<int>(bench.random.below(16)));
      lzp::Descriptor desc;
      switch (bench.random.below(5)) {
        case 0:
          job.opcode = lzp::OpPointMul;
          job.scalar = random_scalar(bench, curve.n);
          desc = point_mul(0, in, place_scalar(bench, curve, job.scalar, big, 1), job.out, job.flags);
          break;
        case 1:
          job.opcode = lzp::OpPointMul;
          job.scalar = bench.model.slots[40 + job.ring].key;
          desc = point_mul(0, in, 0, job.out, job.flags | lzp::FlagKeyInSlot, 40 + job.ring);
          break;
        case 2:
          job.opcode = lzp::OpEcdh;
          job.scalar = bench.model.slots[40 + job.ring].key;
          job.flags |= lzp::FlagCofactor;
          desc = ecdh(0, in, job.out, job.flags, 40 + job.ring);
          break;
        case 3:
          job.opcode = lzp::OpValidate;
          desc.opcode = lzp::OpValidate;
          desc.flags = job.flags;
          desc.in[0] = in;
          break;
        default:
          job.opcode = 0x42;
          desc.opcode = 0x42;
          break;
      }
      bench.submit(job.ring, desc);
      jobs.push_back(job);
    }

    // records of one ring in ring order, rings in any order
    for (const auto& job : jobs) {
      auto result = bench.wait_job(job.ring, 100000);
      bool out_big = job.flags & lzp::FlagOutBig;
      if (job.opcode == lzp::OpPointMul)
        check_point_mul(bench, curve, result, job.scalar, job.point, job.out, out_big);
      if (job.opcode == lzp::OpEcdh) check_ecdh(bench, curve, result, job.scalar, job.point, true, job.out, out_big);
    }
  }
}

// =============================================================================
// Cycle targets
// =============================================================================

LZP_TEST(cycles_pmul_sect163k1, 501) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  constexpr uint64_t Target = 4000;
  for (int i = 0; i < 3; ++i) {
    lzp::Point point = subgroup_point(bench, curve);
    Bn scalar = random_scalar(bench, curve.n);
    uint64_t in = place_point(bench, curve, point, false, 0);
    uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
    uint64_t out = bench.alloc(2 * curve.field_bytes);
    bench.step(50);
    auto result = bench.run(0, point_mul(0, in, scalar_address, out, 0));
    check_point_mul(bench, curve, result, scalar, point, out, false);
    std::printf("  sect163k1 POINT_MUL: %llu cycles at the ports, %u in the record (target %llu)\n",
                static_cast<unsigned long long>(result.port_cycles()), result.record.cycles,
                static_cast<unsigned long long>(Target));
    if (result.port_cycles() > Target)
      fail("sect163k1 POINT_MUL took " + std::to_string(result.port_cycles()) + " cycles, target " +
           std::to_string(Target));
  }
}

LZP_TEST(cycles_pmul_sect571r1, 504) {
  const lzp::Curve& curve = lzp::Curve::named("sect571r1");
  boot_with_curve(bench, curve);
  constexpr uint64_t Target = 60000;
  lzp::Point point = subgroup_point(bench, curve);
  Bn scalar = random_scalar(bench, curve.n);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  bench.step(50);
  auto result = bench.run(0, point_mul(0, in, scalar_address, out, 0), 400000);
  check_point_mul(bench, curve, result, scalar, point, out, false);
  std::printf("  sect571r1 POINT_MUL: %llu cycles at the ports, %u in the record (target %llu)\n",
              static_cast<unsigned long long>(result.port_cycles()), result.record.cycles,
              static_cast<unsigned long long>(Target));
  if (result.port_cycles() > Target)
    fail("sect571r1 POINT_MUL took " + std::to_string(result.port_cycles()) + " cycles, target " +
         std::to_string(Target));
}

// Two POINT_MUL jobs whose x result crosses a 4 KiB boundary, at a write
// latency longer than a job, so that the second job's three store bursts
// meet the first job's completion record. Four writes is the engine's bound.
LZP_TEST(writes_in_flight, 1523) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  std::vector<Bn> scalars;
  std::vector<lzp::Point> points;
  std::vector<uint64_t> outs;
  bench.step(50);
  bench.memory.write_latency = 6000;
  bench.memory.writes_peak = 0;
  for (int i = 0; i < 2; ++i) {
    points.push_back(subgroup_point(bench, curve));
    scalars.push_back(random_scalar(bench, curve.n));
    uint64_t in = place_point(bench, curve, points.back(), false, 0);
    uint64_t scalar_address = place_scalar(bench, curve, scalars.back(), false, 0);
    uint64_t region = bench.alloc(2 * curve.field_bytes + 8192);
    outs.push_back(((region + 4095) & ~4095ull) + 4096 - 10);
    bench.submit(0, point_mul(0, in, scalar_address, outs.back(), 0));
  }
  for (int i = 0; i < 2; ++i) {
    auto result = bench.wait_job(0, 200000);
    check_point_mul(bench, curve, result, scalars[i], points[i], outs[i], false);
  }
  bench.memory.write_latency = 10;
  std::printf("  POINT_MUL pair at write latency 6000: %zu writes outstanding\n", bench.memory.writes_peak);
  if (bench.memory.writes_peak != 4)
    fail(std::to_string(bench.memory.writes_peak) + " writes outstanding, 4 expected");
}

LZP_TEST(cycles_constant_short, 502) { constant_time(bench, 8); }
LZP_LONG_TEST(cycles_constant_200, 503) { constant_time(bench, 200); }

}  // namespace tb
