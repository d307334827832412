// =============================================================================
// tests_constant.cpp : equal cycle counts of secret-scalar programs
// =============================================================================

#include <openssl/evp.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

enum class Program { Keygen, Sign, PointMul, EcdhPlain, EcdhCofactor, X25519 };

const char* program_name(Program program) {
  switch (program) {
    case Program::Keygen:       return "KEYGEN";
    case Program::Sign:         return "SIGN";
    case Program::PointMul:     return "POINT_MUL";
    case Program::EcdhPlain:    return "ECDH plain";
    case Program::EcdhCofactor: return "ECDH cofactor";
    case Program::X25519:       return "X25519";
  }
  return "?";
}

int plusarg_int(Bench& bench, const char* name, int fallback) {
  std::string key = std::string(name) + "=";
  std::string match = bench.context->commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return std::atoi(match.c_str() + key.size() + 1);
}

constexpr int JobRing      = 1;
constexpr int OtherRing    = 2;
constexpr int JobSlot      = 6;
constexpr int OtherSlot    = 40;
constexpr int CurveEntry   = 2;
constexpr uint64_t JobWait = 4000000;

// One job of the program on ring 1. Odd jobs run with a key-window write to
// another ring's slot and a doorbell on that ring while they run.
JobResult run_one(Bench& bench, const lzp::Curve* curve, Program program, bool traffic) {
  uint64_t out = 0;
  lzp::Descriptor desc;
  Bn key;
  Bn digest;
  lzp::Point point;
  std::vector<uint8_t> scalar(32), u(32);

  switch (program) {
    case Program::Keygen:
      out = bench.alloc(2 * curve->field_bytes);
      desc = keygen(CurveEntry, JobSlot, out, 0);
      break;
    case Program::Sign:
      key = random_scalar(bench, curve->n);
      bench.key_window(JobRing, JobSlot, key, lzp::KeyMeta::ec(CurveEntry));
      digest = random_digest(bench, *curve);
      out = bench.alloc(2 * curve->scalar_bytes);
      desc = sign(CurveEntry, JobSlot, place_scalar(bench, *curve, digest, false, 0), out, 0);
      break;
    case Program::PointMul:
      key = random_scalar(bench, curve->n);
      point = subgroup_point(bench, *curve);
      out = bench.alloc(2 * curve->field_bytes);
      desc = point_mul(CurveEntry, place_point(bench, *curve, point, false, 0), place_scalar(bench, *curve, key, false, 0), out, 0);
      break;
    case Program::EcdhPlain:
    case Program::EcdhCofactor:
      key = random_scalar(bench, curve->n);
      bench.key_window(JobRing, JobSlot, key, lzp::KeyMeta::ec(CurveEntry));
      point = program == Program::EcdhCofactor ? group_point(bench, *curve) : subgroup_point(bench, *curve);
      out = bench.alloc(curve->field_bytes);
      desc = ecdh(CurveEntry, place_point(bench, *curve, point, false, 0), out, program == Program::EcdhCofactor ? lzp::FlagCofactor : 0, JobSlot);
      break;
    case Program::X25519:
      for (auto& byte : scalar) byte = static_cast<uint8_t>(bench.random.next());
      for (auto& byte : u) byte = static_cast<uint8_t>(bench.random.next());
      bench.key_window(JobRing, JobSlot, Bn::from_bytes(scalar.data(), 32, false), lzp::KeyMeta::ec(CurveEntry));
      out = bench.alloc(32);
      desc = x25519(CurveEntry, place_bytes(bench, u, 0), 0, out, lzp::FlagKeyInSlot, JobSlot);
      break;
  }

  bench.submit(JobRing, desc);
  if (traffic) {
    bench.key_window(OtherRing, OtherSlot, random_scalar(bench, Bn(1000003)), lzp::KeyMeta::ec(0));
    lzp::Descriptor other;
    other.opcode = 0x7E;
    bench.submit(OtherRing, other);
  }
  JobResult result = bench.wait_job(JobRing, JobWait);
  if (traffic) bench.wait_job(OtherRing, JobWait);

  // independent checks of the released values
  switch (program) {
    case Program::Keygen: {
      if (result.record.status != lzp::StOk) fail("KEYGEN did not complete with OK");
      int F = curve->field_bytes;
      auto raw = bench.memory.read(out, 2 * F);
      lzp::Point seen = lzp::Point::at(Bn::from_bytes(raw.data(), F, false), Bn::from_bytes(raw.data() + F, F, false));
      if (!(seen == curve->openssl_mul(result.expected.key, curve->generator())))
        fail("KEYGEN public key differs from OpenSSL's d*G");
      break;
    }
    case Program::Sign:
      if (result.record.status != lzp::StOk) fail("SIGN did not complete with OK");
      if (!openssl_verify(*curve, curve->openssl_mul(key, curve->generator()), digest, result.expected.result.x,
                          result.expected.result.y))
        fail("OpenSSL rejects the predicted signature");
      break;
    case Program::PointMul:
      check_point_mul(bench, *curve, result, key, point, out, false);
      break;
    case Program::EcdhPlain:
    case Program::EcdhCofactor:
      check_ecdh(bench, *curve, result, key, point, program == Program::EcdhCofactor, out, false);
      break;
    case Program::X25519:
      if (bench.memory.read(out, 32) != lzp::x25519_reference(scalar, u))
        fail("X25519 result differs from the reference ladder");
      break;
  }
  return result;
}

// The job count comes from +jobs (200 by default). The figure is the set of
// record counts of every job, over every process that ran a share of them.
void constant_jobs(Bench& bench, const char* curve_name, Program program) {
  int jobs = plusarg_int(bench, "jobs", 200);
  // Each job has its own wait, so the test's watchdog only has to cover them all.
  bench.cycle_limit = std::max<uint64_t>(bench.cycle_limit, uint64_t(jobs + 2) * JobWait);
  const lzp::Curve* curve = nullptr;
  std::shared_ptr<lzp::Curve> carried;

  boot(bench);
  bench.setup_ring(0);
  bench.setup_ring(JobRing, 4);
  bench.setup_ring(OtherRing, 4);
  if (program == Program::X25519) {
    lzp::Descriptor load;
    load.opcode = lzp::OpCurveLoad;
    load.curve = CurveEntry;
    load.in[0] = place_bytes(bench, lzp::curve25519_block(), 0);
    if (bench.run(0, load, 400000).record.status != lzp::StOk) fail("Curve25519 load refused");
  } else if (std::strcmp(curve_name, "x233_k159") == 0) {
    std::vector<uint8_t> block;
    carried = carried_x233_curve(bench, block);
    curve = carried.get();
    lzp::Descriptor load;
    load.opcode = lzp::OpCurveLoad;
    load.curve = CurveEntry;
    load.in[0] = place_bytes(bench, block, 0);
    if (bench.run(0, load, 1000000).record.status != lzp::StOk) fail("x233_k159 load refused");
  } else {
    curve = &lzp::Curve::named(curve_name);
    bench.load_curve(0, CurveEntry, *curve);
  }

  std::vector<uint64_t> record, port;
  for (int i = 0; i < jobs; ++i) {
    JobResult result = run_one(bench, curve, program, i % 2 == 1);
    if (result.record.status != lzp::StOk) fail(std::string(program_name(program)) + " job did not complete with OK");
    record.push_back(result.record.cycles);
    port.push_back(result.port_cycles());
  }

  auto record_range = std::minmax_element(record.begin(), record.end());
  auto port_range = std::minmax_element(port.begin(), port.end());
  std::printf("  constant %s %s: jobs %d record %llu..%llu port %llu..%llu\n", curve_name, program_name(program),
              jobs, static_cast<unsigned long long>(*record_range.first),
              static_cast<unsigned long long>(*record_range.second),
              static_cast<unsigned long long>(*port_range.first), static_cast<unsigned long long>(*port_range.second));
  if (*record_range.first != *record_range.second) fail("record cycle count varies between jobs");
  if (*port_range.first != *port_range.second) fail("port cycle count varies between jobs");
}

}  // namespace

#define LZP_CONST_TEST(name, seed, curve, program) \
  static Register register_##name(#name, seed, Group::Const, \
                                  [](Bench& bench) { constant_jobs(bench, curve, program); })

// =============================================================================
// Binary curves
// =============================================================================

LZP_CONST_TEST(const_sect163k1_keygen, 1101, "sect163k1", Program::Keygen);
LZP_CONST_TEST(const_sect163k1_sign, 1102, "sect163k1", Program::Sign);
LZP_CONST_TEST(const_sect163k1_pmul, 1103, "sect163k1", Program::PointMul);
LZP_CONST_TEST(const_sect163k1_ecdh, 1104, "sect163k1", Program::EcdhPlain);
LZP_CONST_TEST(const_sect163k1_ecdh_cofactor, 1105, "sect163k1", Program::EcdhCofactor);

LZP_CONST_TEST(const_sect283k1_keygen, 1111, "sect283k1", Program::Keygen);
LZP_CONST_TEST(const_sect283k1_sign, 1112, "sect283k1", Program::Sign);
LZP_CONST_TEST(const_sect283k1_pmul, 1113, "sect283k1", Program::PointMul);
LZP_CONST_TEST(const_sect283k1_ecdh, 1114, "sect283k1", Program::EcdhPlain);
LZP_CONST_TEST(const_sect283k1_ecdh_cofactor, 1115, "sect283k1", Program::EcdhCofactor);

LZP_CONST_TEST(const_sect571r1_keygen, 1121, "sect571r1", Program::Keygen);
LZP_CONST_TEST(const_sect571r1_sign, 1122, "sect571r1", Program::Sign);
LZP_CONST_TEST(const_sect571r1_pmul, 1123, "sect571r1", Program::PointMul);
LZP_CONST_TEST(const_sect571r1_ecdh, 1124, "sect571r1", Program::EcdhPlain);
LZP_CONST_TEST(const_sect571r1_ecdh_cofactor, 1125, "sect571r1", Program::EcdhCofactor);

LZP_CONST_TEST(const_x233_k159_keygen, 1181, "x233_k159", Program::Keygen);
LZP_CONST_TEST(const_x233_k159_sign, 1182, "x233_k159", Program::Sign);
LZP_CONST_TEST(const_x233_k159_pmul, 1183, "x233_k159", Program::PointMul);
LZP_CONST_TEST(const_x233_k159_ecdh, 1184, "x233_k159", Program::EcdhPlain);
LZP_CONST_TEST(const_x233_k159_ecdh_cofactor, 1185, "x233_k159", Program::EcdhCofactor);

// =============================================================================
// Prime and Montgomery curves
// =============================================================================

LZP_CONST_TEST(const_secp256r1_keygen, 1131, "secp256r1", Program::Keygen);
LZP_CONST_TEST(const_secp256r1_sign, 1132, "secp256r1", Program::Sign);
LZP_CONST_TEST(const_secp256r1_pmul, 1133, "secp256r1", Program::PointMul);
LZP_CONST_TEST(const_secp256r1_ecdh, 1134, "secp256r1", Program::EcdhPlain);

LZP_CONST_TEST(const_secp384r1_keygen, 1141, "secp384r1", Program::Keygen);
LZP_CONST_TEST(const_secp384r1_sign, 1142, "secp384r1", Program::Sign);
LZP_CONST_TEST(const_secp384r1_pmul, 1143, "secp384r1", Program::PointMul);
LZP_CONST_TEST(const_secp384r1_ecdh, 1144, "secp384r1", Program::EcdhPlain);

LZP_CONST_TEST(const_secp521r1_keygen, 1151, "secp521r1", Program::Keygen);
LZP_CONST_TEST(const_secp521r1_sign, 1152, "secp521r1", Program::Sign);
LZP_CONST_TEST(const_secp521r1_pmul, 1153, "secp521r1", Program::PointMul);
LZP_CONST_TEST(const_secp521r1_ecdh, 1154, "secp521r1", Program::EcdhPlain);

LZP_CONST_TEST(const_secp128r2_keygen, 1161, "secp128r2", Program::Keygen);
LZP_CONST_TEST(const_secp128r2_sign, 1162, "secp128r2", Program::Sign);
LZP_CONST_TEST(const_secp128r2_pmul, 1163, "secp128r2", Program::PointMul);
LZP_CONST_TEST(const_secp128r2_ecdh, 1164, "secp128r2", Program::EcdhPlain);
LZP_CONST_TEST(const_secp128r2_ecdh_cofactor, 1165, "secp128r2", Program::EcdhCofactor);

LZP_CONST_TEST(const_curve25519_x25519, 1171, "curve25519", Program::X25519);

}  // namespace tb
