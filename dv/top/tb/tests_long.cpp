// =============================================================================
// tests_long.cpp : cases of MODEXP_PUB and MODEXP
// =============================================================================

#include "lzp_regs.h"

#include <algorithm>
#include <cstdio>
#include <tuple>

#include "helpers_long.h"
#include "tests.h"

namespace tb {

namespace {

using lzp::FlagInBig;
using lzp::FlagOutBig;
using lzp::FlagPrime;
using lzp::OpModexp;
using lzp::OpModexpPub;

constexpr uint8_t BothBig = FlagInBig | FlagOutBig;

void long_boot(Bench& bench) {
  long_path_on(bench);
  boot(bench);
  bench.setup_ring(0);
}

// job whose model status must match the rule
JobResult run_rule(Bench& bench, int ring, const LongRequest& request, uint8_t status,
                   const DescriptorEdit& edit = nullptr) {
  uint64_t limit = long_wait_limit(request);
  long_watchdog(bench, limit);
  LongSubmitted job = submit_long(bench, ring, request, edit);
  uint8_t predicted = bench.pending.back().expected.status;
  if (predicted != status)
    fail("harness: the model predicts " + std::string(lzp::status_name(predicted)) + " for '" + request.what +
         "', the rule gives " + lzp::status_name(status));
  JobResult result = bench.wait_job(ring, limit);
  check_long(bench, job, result);
  return result;
}

std::string bits_text(int mod_bits, int exp_bits) { return std::to_string(mod_bits) + "/" + std::to_string(exp_bits); }

// first record write of a ring
const WriteRecord* record_write(Bench& bench, int ring, size_t from) {
  for (size_t i = from; i < bench.memory.write_log.size(); ++i)
    if (bench.memory.write_log[i].id == 3 && in_cpl_ring(bench, ring, bench.memory.write_log[i]))
      return &bench.memory.write_log[i];
  return nullptr;
}

void erase_pending(Bench& bench, int ring) {
  bench.pending.erase(std::remove_if(bench.pending.begin(), bench.pending.end(),
                                     [&](const PendingJob& job) { return job.ring == ring; }),
                      bench.pending.end());
}

// probe job around stops
LongRequest probe_job(Bench& bench, const Bn& prime, const std::string& what) {
  LongRequest request = long_request(OpModexp, FlagPrime | FlagOutBig, 256, 256, random_below(bench, prime, true),
                                     prime, random_exponent(bench, 256, false), what);
  request.m_prime = true;
  request.place = {Place::at(4), Place::at(9), Place::at(0), Place::at(7)};
  return request;
}

// =============================================================================
// Results at each length
// =============================================================================

// MODEXP_PUB at one length
void pub_lengths(Bench& bench, int bits) {
  long_boot(bench);
  Bn m = random_modulus(bench, bits);
  LongRequest a = long_request(OpModexpPub, 0, bits, 17, random_below(bench, m, false), m, word(65537),
                               "MODEXP_PUB " + bits_text(bits, 17) + " e = 65537, LE, aligned");
  run_long(bench, 0, a);

  Bn m2 = random_modulus(bench, bits);
  LongRequest b =
      long_request(OpModexpPub, BothBig, bits, 64, random_below(bench, m2, false), m2, random_exponent(bench, 64, true),
                   "MODEXP_PUB " + bits_text(bits, 64) + " BE, odd offsets");
  b.place = {Place::at(3), Place::at(7), Place::at(13), Place::at(9)};
  run_long(bench, 0, b);

  int exp_bits = std::min(bits, 512);
  Bn m3 = random_modulus(bench, bits);
  LongRequest c = long_request(OpModexpPub, FlagOutBig, bits, exp_bits, random_below(bench, m3, false), m3,
                               random_exponent(bench, exp_bits - 3, true),
                               "MODEXP_PUB " + bits_text(bits, exp_bits) +
                                   " e of exp_bits - 3 bits, in LE, out BE, m "
                                   "and out across 4 KiB");
  c.place = {Place::at(15), Place::across_page(c.lm() / 2 + 1), Place::at(1), Place::across_page(5)};
  run_long(bench, 0, c);
}

// MODEXP at one length
void modexp_lengths(Bench& bench, int bits) {
  long_boot(bench);
  int exp_bits = bits <= 2048 ? bits : 1024;
  Bn m = random_modulus(bench, bits);
  LongRequest a = long_request(OpModexp, FlagInBig, bits, exp_bits, random_below(bench, m, false), m,
                               random_exponent(bench, exp_bits, false),
                               "MODEXP " + bits_text(bits, exp_bits) + " in BE, out LE, odd offsets");
  a.place = {Place::at(5), Place::at(11), Place::at(2), Place::at(14)};
  run_long(bench, 0, a);

  Bn prime = random_prime(bench, bits);
  LongRequest b =
      long_request(OpModexp, FlagPrime | FlagOutBig, bits, bits, random_below(bench, prime, true), prime,
                   random_exponent(bench, bits, true),
                   "MODEXP PRIME " + bits_text(bits, bits) + " prime m, in LE, out BE, b and e across 4 KiB");
  b.m_prime = true;
  b.place = {Place::across_page(b.lm() - 4), Place::at(1), Place::across_page(7), Place::at(6)};
  run_long(bench, 0, b);
}

}  // namespace

LZP_LONG_INT_TEST(modexp_pub_256, 3021) { pub_lengths(bench, 256); }
LZP_LONG_INT_TEST(modexp_pub_1024, 3022) { pub_lengths(bench, 1024); }
LZP_LONG_INT_TEST(modexp_pub_2048, 3023) { pub_lengths(bench, 2048); }
LZP_LONG_INT_TEST(modexp_pub_3072, 3024) { pub_lengths(bench, 3072); }
LZP_LONG_INT_TEST(modexp_pub_4096, 3025) { pub_lengths(bench, 4096); }
LZP_LONG_INT_TEST(modexp_256, 3031) { modexp_lengths(bench, 256); }
LZP_LONG_INT_TEST(modexp_1024, 3032) { modexp_lengths(bench, 1024); }
LZP_LONG_INT_TEST(modexp_2048, 3033) { modexp_lengths(bench, 2048); }
LZP_LONG_INT_TEST(modexp_3072, 3034) { modexp_lengths(bench, 3072); }
LZP_LONG_INT_TEST(modexp_4096, 3035) { modexp_lengths(bench, 4096); }

// longest job without PRIME
LZP_LONG_INT_TEST(modexp_4096_exp_full, 3036) {
  long_boot(bench);
  Bn m = random_modulus(bench, 4096);
  LongRequest request = long_request(OpModexp, BothBig, 4096, 4096, random_below(bench, m, false), m,
                                     random_exponent(bench, 4096, true), "MODEXP 4096/4096 BE, odd offsets");
  request.place = {Place::at(1), Place::at(15), Place::at(8), Place::at(3)};
  run_long(bench, 0, request);
}

// =============================================================================
// Version, opcodes, lengths and input checks
// =============================================================================

// header, refused opcodes, VERSION
LZP_LONG_INT_TEST(modexp_header_version, 3001) {
  std::string mismatches;
  auto same = [&](const char* name, uint64_t header, uint64_t harness) {
    if (header != harness)
      mismatches += std::string(mismatches.empty() ? "" : ", ") + name + " " + hex(header) + " in the header, " +
                    hex(harness) + " in the specification";
  };
  same("MODEXP_PUB", LZP_OP_MODEXP_PUB, lzp::OpModexpPub);
  same("MODEXP", LZP_OP_MODEXP, lzp::OpModexp);
  same("PRIME", LZP_FLAG_PRIME, lzp::FlagPrime);
  same("OPERAND_INVALID", LZP_ST_OPERAND_INVALID, lzp::StOperandInvalid);
  same("LENGTH_ERROR", LZP_ST_LENGTH_ERROR, lzp::StLengthError);
  same("VERSION with the first stage", LZP_VERSION_LONG_VALUE, lzp::VersionLongValue);
  same("mod_bits minimum", LZP_MOD_BITS_MIN, lzp::LongModBitsMin);
  same("mod_bits maximum", LZP_MOD_BITS_MAX, lzp::LongModBitsMax);
  same("longest operand", LZP_LONG_BYTES_MAX, 512);
  lzp::Descriptor descriptor;
  lzp::set_long_lengths(descriptor, 0x1234, 0x0ABC);
  auto bytes = descriptor.encode();
  same("mod_bits field", bytes[LZP_DESC_MOD_BITS] | bytes[LZP_DESC_MOD_BITS + 1] << 8, 0x1234);
  same("exp_bits field", bytes[LZP_DESC_EXP_BITS] | bytes[LZP_DESC_EXP_BITS + 1] << 8, 0x0ABC);
  if (!mismatches.empty()) fail(mismatches);

  long_boot(bench);
  Bn m = random_modulus(bench, 2048);
  for (int opcode : {0x00, 0x0F, 0x10, 0x11, 0x40, 0xFF}) {
    LongRequest request = long_request(static_cast<uint8_t>(opcode), FlagPrime, 2048, 17, word(2), m, word(65537),
                                       "opcode " + hex(opcode) + " with valid long operands");
    JobResult result = run_rule(bench, 0, request, lzp::StBadOpcode);
    if (result.record.cycles != 0) fail("opcode " + hex(opcode) + " refused with a nonzero count");
  }
  bench.expect_read(reg::Version, lzp::VersionLongValue, "VERSION of a build with the first long-integer stage");
}

// lengths outside the limits
LZP_LONG_INT_TEST(modexp_length_error, 3002) {
  long_boot(bench);
  const std::pair<int, int> bad[] = {{0, 0},       {255, 17},      {255, 255},   {1, 1},     {4097, 17},
                                     {8192, 1},    {65535, 65535}, {256, 0},     {256, 257}, {1024, 1025},
                                     {4096, 4097}, {4096, 0},      {2048, 65535}};
  for (uint8_t flags : {uint8_t(0), uint8_t(FlagPrime)})
    for (uint8_t opcode : {OpModexpPub, OpModexp})
      for (const auto& lengths : bad) {
        LongRequest request =
            long_request(opcode, flags, lengths.first, lengths.second, word(2), word(3), word(1),
                         std::string(opcode == OpModexp ? "MODEXP" : "MODEXP_PUB") + (flags ? " PRIME" : "") +
                             " lengths " + bits_text(lengths.first, lengths.second));
        JobResult result = run_rule(bench, 0, request, lzp::StLengthError);
        if (result.record.cycles != 0) fail("'" + request.what + "' refused with a nonzero count");
      }

  // length check before the loads
  LongRequest request = long_request(OpModexp, FlagPrime, 4096, 4097, word(2), word(3), word(1),
                                     "MODEXP PRIME lengths 4096/4097 with DECERR on b, m and e");
  run_rule(bench, 0, request, lzp::StLengthError, [&](lzp::Descriptor& descriptor) {
    for (int k = 0; k < 3; ++k)
      bench.memory.errors.push_back(
          ErrorRange{descriptor.in[k] & ~15ull, descriptor.in[k] + 600, lzp::RespDecErr, true, false});
  });
  bench.memory.errors.clear();

  // edges inside the limits
  Bn m256 = random_modulus(bench, 256);
  run_long(bench, 0,
           long_request(OpModexpPub, 0, 256, 256, random_below(bench, m256, false), m256, word(3),
                        "MODEXP_PUB 256/256 e = 3"));
  run_long(bench, 0,
           long_request(OpModexp, 0, 256, 1, random_below(bench, m256, false), m256, word(1), "MODEXP 256/1 e = 1"));
  Bn m4096 = random_modulus(bench, 4096);
  run_long(bench, 0,
           long_request(OpModexpPub, BothBig, 4096, 1, random_below(bench, m4096, false), m4096, word(1),
                        "MODEXP_PUB 4096/1 e = 1"));
  run_long(bench, 0,
           long_request(OpModexpPub, 0, 4096, 4096, random_below(bench, m4096, false), m4096, word(65537),
                        "MODEXP_PUB 4096/4096 e = 65537"));
}

// refused inputs
LZP_LONG_INT_TEST(modexp_operand_invalid, 3003) {
  long_boot(bench);
  Bn m = random_modulus(bench, 2048);
  Bn b = random_below(bench, m, true);
  Bn e = random_exponent(bench, 2048, false);
  Bn all_ones = minus(power_of_two(2048), 1);
  struct Program {
    uint8_t opcode;
    uint8_t flags;
    const char* name;
  } programs[] = {{OpModexpPub, 0, "MODEXP_PUB"}, {OpModexp, 0, "MODEXP"}, {OpModexp, FlagPrime, "MODEXP PRIME"}};
  for (const auto& program : programs) {
    auto job = [&](int mod_bits, int exp_bits, const Bn& b_value, const Bn& m_value, const Bn& e_value,
                   const std::string& what) {
      LongRequest request =
          long_request(program.opcode, program.flags | FlagInBig, mod_bits, exp_bits, b_value, m_value, e_value,
                       std::string(program.name) + " " + bits_text(mod_bits, exp_bits) + ", " + what);
      request.place = {Place::at(3), Place::at(8), Place::at(1), Place::at(12)};
      run_rule(bench, 0, request, lzp::StOperandInvalid);
    };
    // modulus
    job(2048, 2048, b, minus(m, 1), e, "m even");
    job(2048, 2048, b, random_modulus(bench, 2047), e, "m of 2,047 bits");
    job(2048, 2048, word(0), word(1), e, "m = 1");
    job(2047, 2047, b, m, word(5), "m of 2,048 bits under mod_bits 2,047");
    job(2047, 2047, b, random_modulus(bench, 2048), word(5), "another m of 2,048 bits under mod_bits 2,047");
    // base
    job(2048, 2048, m, m, e, "b = m");
    job(2048, 2048, plus(m, 1), m, e, "b = m + 1");
    job(2048, 2048, all_ones, m, e, "b = 2^2048 - 1");
    if (program.flags & FlagPrime) job(2048, 2048, word(0), m, e, "b = 0 with PRIME");
    // exponent
    job(2048, 2045, b, m, power_of_two(2045), "e = 2^2045 under exp_bits 2,045");
    job(2048, 2045, b, m, all_ones, "e = 2^2048 - 1 under exp_bits 2,045");
    job(2048, 17, b, m, word(0x20001), "e = 2^17 + 1 under exp_bits 17");
  }
}

// A job that fails several checks must take the count of the job that fails
// only the first of them, because a refused count depends on the check.
LZP_LONG_INT_TEST(modexp_check_order, 3004) {
  long_boot(bench);
  Bn m = random_modulus(bench, 1024);
  Bn b = random_below(bench, m, true);
  Bn e = random_exponent(bench, 1021, false);
  Bn long_e = plus(e, 0);
  BN_set_bit(long_e.get(), 1022);
  for (uint8_t flags : {uint8_t(0), uint8_t(FlagPrime)}) {
    std::string name = flags ? "MODEXP PRIME 1024/1021, " : "MODEXP 1024/1021, ";
    auto job = [&](const Bn& b_value, const Bn& m_value, const Bn& e_value, const std::string& what, uint8_t status,
                   const DescriptorEdit& edit = nullptr) {
      LongRequest request = long_request(OpModexp, flags, 1024, 1021, b_value, m_value, e_value, name + what);
      request.place = {Place::at(2), Place::across_page(60), Place::at(5), Place::at(11)};
      run_rule(bench, 0, request, status, edit);
      bench.memory.errors.clear();
    };
    job(b, minus(m, 1), e, "m even", lzp::StOperandInvalid);
    job(m, minus(m, 1), long_e, "m even, b above m, e too long (count of check 4)", lzp::StOperandInvalid);
    job(m, m, e, "b = m", lzp::StOperandInvalid);
    job(m, m, long_e, "b = m, e too long (count of check 5)", lzp::StOperandInvalid);
    job(b, m, long_e, "e too long", lzp::StOperandInvalid);
    if (flags) {
      job(word(0), m, e, "b = 0", lzp::StOperandInvalid);
      job(word(0), m, long_e, "b = 0, e too long (count of check 5)", lzp::StOperandInvalid);
    }
    job(m, minus(m, 1), long_e, "m even, b = m, e too long, SLVERR on e", lzp::StBusError,
        [&](lzp::Descriptor& descriptor) {
          bench.memory.errors.push_back(
              ErrorRange{descriptor.in[2], descriptor.in[2] + 1, lzp::RespSlvErr, true, false});
        });
    job(m, minus(m, 1), e, "m even, b = m, DECERR on the upper burst of m only", lzp::StBusError,
        [&](lzp::Descriptor& descriptor) {
          uint64_t boundary = ((descriptor.in[1] >> 12) + 1) << 12;
          bench.memory.errors.push_back(ErrorRange{boundary, boundary + 1, lzp::RespDecErr, true, false});
        });
  }
  // checks on the descriptor
  LongRequest request = long_request(OpModexp, 0, 1024, 1025, b, m, e, "MODEXP 1024/1025 with SLVERR on b");
  run_rule(bench, 0, request, lzp::StLengthError, [&](lzp::Descriptor& descriptor) {
    bench.memory.errors.push_back(ErrorRange{descriptor.in[0], descriptor.in[0] + 1, lzp::RespSlvErr, true, false});
  });
  bench.memory.errors.clear();
  request = long_request(0x0F, 0, 1024, 1025, b, minus(m, 1), e, "opcode 0x0F, lengths 1024/1025, m even");
  run_rule(bench, 0, request, lzp::StBadOpcode);
}

// =============================================================================
// Values and lengths at the edges
// =============================================================================

// corner bases and exponents
LZP_LONG_INT_TEST(modexp_corner_values, 3005) {
  long_boot(bench);
  const int bits = 256;
  Bn m = random_modulus(bench, bits);
  Bn prime = random_prime(bench, bits);
  struct Program {
    uint8_t opcode;
    uint8_t flags;
    const Bn* modulus;
    const char* name;
  } programs[] = {{OpModexpPub, 0, &m, "MODEXP_PUB"},
                  {OpModexp, FlagOutBig, &m, "MODEXP"},
                  {OpModexp, FlagPrime | FlagInBig, &prime, "MODEXP PRIME"}};
  for (const auto& program : programs) {
    const Bn& modulus = *program.modulus;
    Bn bases[] = {word(0), word(1), minus(modulus, 1), random_below(bench, modulus, true)};
    const char* base_names[] = {"b = 0", "b = 1", "b = m - 1", "b random"};
    struct Exponent {
      Bn value;
      int exp_bits;
      const char* name;
    } exponents[] = {{word(0), 1, "e = 0 of 1 bit"},
                     {word(0), bits, "e = 0 of 256 bits"},
                     {word(1), 1, "e = 1 of 1 bit"},
                     {word(1), bits, "e = 1 of 256 bits"},
                     {word(2), 2, "e = 2 of 2 bits"},
                     {minus(modulus, 1), bits, "e = m - 1"},
                     {random_exponent(bench, bits, false), bits, "e random"}};
    for (int i = 0; i < 4; ++i)
      for (const auto& exponent : exponents) {
        LongRequest request =
            long_request(program.opcode, program.flags, bits, exponent.exp_bits, bases[i], modulus, exponent.value,
                         std::string(program.name) + " 256, " + base_names[i] + ", " + exponent.name);
        request.m_prime = program.modulus == &prime;
        request.place = {Place::at(6), Place::at(1), Place::at(10), Place::at(3)};
        bool refused = (program.flags & FlagPrime) && i == 0;
        run_rule(bench, 0, request, refused ? lzp::StOperandInvalid : lzp::StOk);
      }
  }

  // MODEXP corners at 1,024 bits
  Bn m1024 = random_modulus(bench, 1024);
  Bn p1024 = random_prime(bench, 1024);
  for (uint8_t flags : {uint8_t(0), uint8_t(FlagPrime)}) {
    const Bn& modulus = flags ? p1024 : m1024;
    Bn bases[] = {word(0), word(1), minus(modulus, 1)};
    for (int i = flags ? 1 : 0; i < 3; ++i)
      for (int e : {0, 1}) {
        LongRequest request =
            long_request(OpModexp, flags, 1024, 1024, bases[i], modulus, word(static_cast<uint64_t>(e)),
                         std::string(flags ? "MODEXP PRIME" : "MODEXP") + " 1024/1024, b = " +
                             (i == 0   ? "0"
                              : i == 1 ? "1"
                                       : "m - 1") +
                             ", e = " + std::to_string(e));
        request.m_prime = flags != 0;
        run_rule(bench, 0, request, lzp::StOk);
      }
  }
}

// byte and word edges of mod_bits
LZP_LONG_INT_TEST(modexp_length_edges, 3006) {
  long_boot(bench);
  int round = 0;
  for (int bits : {256, 257, 319, 320, 321, 383, 1021, 1023, 2047, 2049, 3071, 4095, 4096}) {
    Bn m = random_modulus(bench, bits);
    uint8_t flags = (round & 1 ? FlagInBig : 0) | (round & 2 ? FlagOutBig : 0);
    int offset = (round * 5) % 16;
    ++round;
    LongRequest pub = long_request(OpModexpPub, flags, bits, 17, random_below(bench, m, false), m, word(65537),
                                   "MODEXP_PUB " + bits_text(bits, 17) + " e = 65537");
    pub.place = {Place::at(offset), Place::at((offset + 3) % 16), Place::at((offset + 7) % 16),
                 Place::at((offset + 11) % 16)};
    run_long(bench, 0, pub);
    LongRequest plain = long_request(OpModexp, flags, bits, 8, random_below(bench, m, false), m,
                                     random_exponent(bench, 8, false), "MODEXP " + bits_text(bits, 8));
    plain.place = pub.place;
    run_long(bench, 0, plain);
  }
  for (int bits : {257, 321, 1021}) {
    Bn prime = random_prime(bench, bits);
    LongRequest request = long_request(OpModexp, FlagPrime | BothBig, bits, 5, random_below(bench, prime, true), prime,
                                       random_exponent(bench, 5, false), "MODEXP PRIME " + bits_text(bits, 5));
    request.m_prime = true;
    run_long(bench, 0, request);
  }
}

// =============================================================================
// Bus errors
// =============================================================================

namespace {

// same lengths, fresh b and m
LongRequest fresh_twin(Bench& bench, const LongRequest& request, const std::string& what) {
  LongRequest twin = request;
  twin.m = request.m_prime ? random_prime(bench, request.mod_bits) : random_modulus(bench, request.mod_bits);
  twin.b = random_below(bench, twin.m, true);
  twin.what = what;
  return twin;
}

}  // namespace

// load errors
LZP_LONG_INT_TEST(modexp_bus_error_loads, 3007) {
  long_boot(bench);
  Bn m = random_modulus(bench, 1024);
  Bn prime = random_prime(bench, 256);
  LongRequest pub = long_request(OpModexpPub, FlagInBig, 1024, 17, random_below(bench, m, false), m, word(65537),
                                 "MODEXP_PUB 1024/17");
  pub.place = {Place::at(1), Place::at(2), Place::at(3), Place::at(4)};
  LongRequest secret = probe_job(bench, prime, "MODEXP PRIME 256/256");
  for (const LongRequest* base : {&pub, &secret}) {
    uint32_t ok_count = run_long(bench, 0, *base).record.cycles;
    for (int k = 0; k < 3; ++k)
      for (int response : {lzp::RespSlvErr, lzp::RespDecErr}) {
        LongRequest request = *base;
        request.what =
            base->what + ", " + (response == lzp::RespSlvErr ? "SLVERR" : "DECERR") + " on the load of " + "bme"[k];
        auto result = run_rule(bench, 0, request, lzp::StBusError, [&](lzp::Descriptor& descriptor) {
          bench.memory.errors.push_back(ErrorRange{descriptor.in[k], descriptor.in[k] + 1, response, true, false});
        });
        bench.memory.errors.clear();
        if (result.record.cycles >= ok_count)
          fail("'" + request.what + "' took " + std::to_string(result.record.cycles) +
               " cycles, not below the job's own count of " + std::to_string(ok_count) + " (no product is formed)");
      }
    // one half of a split load
    for (int k = 0; k < 3; ++k)
      for (bool upper : {false, true}) {
        LongRequest request = *base;
        int length = k == 2 ? request.le() : request.lm();
        if (length < 2) continue;
        request.place[k] = Place::across_page(length / 2);
        request.what =
            base->what + ", " + "bme"[k] + " across 4 KiB, SLVERR on its " + (upper ? "upper" : "lower") + " burst";
        run_rule(bench, 0, request, lzp::StBusError, [&](lzp::Descriptor& descriptor) {
          uint64_t boundary = ((descriptor.in[k] >> 12) + 1) << 12;
          uint64_t at = upper ? boundary : boundary - 1;
          bench.memory.errors.push_back(ErrorRange{at, at + 1, lzp::RespSlvErr, true, false});
        });
        bench.memory.errors.clear();
      }
    run_long(bench, 0, fresh_twin(bench, *base, base->what + " after the bus errors"));
  }
}

// store errors
LZP_LONG_INT_TEST(modexp_bus_error_store, 3008) {
  long_boot(bench);
  Bn m = random_modulus(bench, 1024);
  Bn prime = random_prime(bench, 256);
  LongRequest pub = long_request(OpModexpPub, FlagOutBig, 1024, 17, random_below(bench, m, false), m, word(65537),
                                 "MODEXP_PUB 1024/17");
  pub.place = {Place::at(1), Place::at(2), Place::at(3), Place::across_page(61)};
  LongRequest secret = probe_job(bench, prime, "MODEXP PRIME 256/256");
  secret.place[3] = Place::across_page(13);
  struct Case {
    int response;
    int part;  // 0 whole, 1 lower burst, 2 upper burst
  } cases[] = {{lzp::RespSlvErr, 0}, {lzp::RespDecErr, 0}, {lzp::RespSlvErr, 2}, {lzp::RespDecErr, 1}};
  for (const LongRequest* base : {&pub, &secret}) {
    run_long(bench, 0, *base);
    for (const auto& item : cases) {
      LongRequest request = fresh_twin(bench, *base, "");
      request.what = base->what + ", " + (item.response == lzp::RespSlvErr ? "SLVERR" : "DECERR") + " on the " +
                     (item.part == 0   ? "whole store"
                      : item.part == 1 ? "lower store burst"
                                       : "upper store burst");
      uint64_t out = 0;
      JobResult result = run_rule(bench, 0, request, lzp::StBusError, [&](lzp::Descriptor& descriptor) {
        out = descriptor.out[0];
        uint64_t boundary = ((out >> 12) + 1) << 12;
        uint64_t begin = item.part == 2 ? boundary : out;
        uint64_t end = item.part == 1 ? boundary : out + request.lm();
        bench.memory.errors.push_back(ErrorRange{begin, end, item.response, false, true});
      });
      bench.memory.errors.clear();
      check_partial_result(bench, request, out, result.expected.blinding);
      if ((request.flags & FlagPrime) && result.entropy_words != 1)
        fail("'" + request.what + "' took " + std::to_string(result.entropy_words) +
             " entropy words, expected the one blinding word drawn before the products");
    }
    run_long(bench, 0, fresh_twin(bench, *base, base->what + " after the store errors"));
  }
}

// Every operand starts 15 bytes into a 4 KiB page, which makes each load and
// the store one burst of 33 beats. The error covers the last beat only.
LZP_LONG_INT_TEST(modexp_bus_error_33_beats, 3026) {
  long_boot(bench);
  Bn m = random_modulus(bench, 4096);
  LongRequest pub = long_request(OpModexpPub, BothBig, 4096, 4096, random_below(bench, m, false), m, word(65537),
                                 "MODEXP_PUB 4096/4096 e = 65537, 33-beat bursts");
  pub.place = {Place::page_start(15), Place::page_start(15), Place::page_start(15), Place::page_start(15)};
  auto last_beat = [](uint64_t address) { return ((address + 511) & ~15ull); };
  uint32_t ok_count = run_long(bench, 0, pub).record.cycles;

  // loads
  for (int k = 0; k < 3; ++k) {
    int response = k == 1 ? lzp::RespDecErr : lzp::RespSlvErr;
    LongRequest request = pub;
    request.what =
        pub.what + ", " + (response == lzp::RespSlvErr ? "SLVERR" : "DECERR") + " on the last beat of " + "bme"[k];
    JobResult result = run_rule(bench, 0, request, lzp::StBusError, [&](lzp::Descriptor& descriptor) {
      auto bursts = lzp::long_bursts(descriptor.in[k], 512);
      if (bursts.size() != 1 || bursts.front().second - bursts.front().first != 33 * 16)
        fail("harness: the load of " + std::string(1, "bme"[k]) + " is not one burst of 33 beats");
      uint64_t beat = last_beat(descriptor.in[k]);
      bench.memory.errors.push_back(ErrorRange{beat, beat + 16, response, true, false});
    });
    bench.memory.errors.clear();
    if (result.record.cycles >= ok_count)
      fail("'" + request.what + "' took " + std::to_string(result.record.cycles) +
           " cycles, not below the job's own count of " + std::to_string(ok_count) + " (no product is formed)");
  }

  // store
  for (int response : {lzp::RespSlvErr, lzp::RespDecErr}) {
    LongRequest request = fresh_twin(bench, pub, "");
    request.what = pub.what + ", " + (response == lzp::RespSlvErr ? "SLVERR" : "DECERR") + " on the last store beat";
    uint64_t out = 0;
    JobResult result = run_rule(bench, 0, request, lzp::StBusError, [&](lzp::Descriptor& descriptor) {
      out = descriptor.out[0];
      bench.memory.errors.push_back(ErrorRange{last_beat(out), last_beat(out) + 16, response, false, true});
    });
    bench.memory.errors.clear();
    check_partial_result(bench, request, out, result.expected.blinding);
  }
  run_long(bench, 0, fresh_twin(bench, pub, pub.what + " after the bus errors"));
}

// =============================================================================
// Bus errors on one beat or one burst
// =============================================================================

namespace {

const char* response_name(int response) { return response == lzp::RespSlvErr ? "SLVERR" : "DECERR"; }

// b and m are 17-beat loads at these offsets
LongRequest pub_2048(Bench& bench, const Place& out) {
  Bn m = random_modulus(bench, 2048);
  LongRequest request = long_request(OpModexpPub, FlagInBig, 2048, 17, random_below(bench, m, false), m, word(65537),
                                     "MODEXP_PUB 2048/17 e = 65537");
  request.place = {Place::at(5), Place::at(9), Place::at(3), out};
  return request;
}

// One beat error placed from the descriptor. The job must end BUS_ERROR, take
// the error exactly once and drain before its record.
JobResult run_beat_error(Bench& bench, const LongRequest& request,
                         const std::function<BeatError(const lzp::Descriptor&)>& place_error, LongSubmitted& job) {
  uint64_t limit = long_wait_limit(request);
  long_watchdog(bench, limit);
  job = submit_long(bench, 0, request,
                    [&](lzp::Descriptor& descriptor) { bench.memory.beat_errors.push_back(place_error(descriptor)); });
  uint8_t predicted = bench.pending.back().expected.status;
  if (predicted != lzp::StBusError)
    fail("harness: the model predicts " + std::string(lzp::status_name(predicted)) + " for '" + request.what +
         "', the rule gives BUS_ERROR");
  JobResult result = bench.wait_job(0, limit);
  check_long(bench, job, result);

  const BeatError& error = bench.memory.beat_errors.front();
  if (error.given != 1)
    fail("'" + request.what + "': the memory gave its error " + std::to_string(error.given) +
         " times, expected once (the transfer was " + (error.given ? "repeated" : "never issued") + ")");
  const WriteRecord* record = record_write(bench, 0, job.writes_from);
  if (!record) fail("harness: no record write of ring 0 for '" + request.what + "'");
  check_drained(bench, job, *record);
  bench.memory.beat_errors.clear();
  std::printf("  %s: record %u, port %llu\n", request.what.c_str(), result.record.cycles,
              static_cast<unsigned long long>(result.port_cycles()));
  return result;
}

// middle beat of a 17-beat load
void load_beat_error(Bench& bench, int operand, int response, bool by_index) {
  long_boot(bench);
  LongRequest pub = pub_2048(bench, Place::at(7));
  uint32_t ok_count = run_long(bench, 0, pub).record.cycles;

  const int beat = 8;
  std::string name(1, "bme"[operand]);
  LongRequest request = fresh_twin(bench, pub, pub.what + ", " + response_name(response) + " on beat " +
                                                   std::to_string(beat) + " of the 17-beat load of " + name +
                                                   (by_index ? ", chosen by index" : ", chosen by address"));
  LongSubmitted job;
  JobResult result = run_beat_error(
      bench, request,
      [&](const lzp::Descriptor& descriptor) {
        auto bursts = lzp::long_bursts(descriptor.in[operand], request.lm());
        if (bursts.size() != 1 || bursts.front().second - bursts.front().first != 17 * 16)
          fail("harness: the load of " + name + " is not one burst of 17 beats");
        uint64_t first = bursts.front().first;
        return by_index ? BeatError{first, response, false, beat} : BeatError{first + 16ull * beat + 5, response};
      },
      job);

  if (result.record.cycles >= ok_count)
    fail("'" + request.what + "' took " + std::to_string(result.record.cycles) +
         " cycles, not below the job's own count of " + std::to_string(ok_count) + " (no product is formed)");
  for (size_t i = job.beats_from; i < bench.memory.write_beats.size(); ++i)
    if (bench.memory.write_beats[i].id != 3)
      fail("'" + request.what + "' sent a W beat of ID " + std::to_string(bench.memory.write_beats[i].id) +
           " in cycle " + std::to_string(bench.memory.write_beats[i].accept_cycle) + ", only its record may be written");
  run_long(bench, 0, fresh_twin(bench, pub, pub.what + " after the load error"));
}

// A 256-byte result is one burst, or two across 4 KiB, so the store has no
// middle burst. The error goes on the lower burst and then on the upper one.
// A short write latency and a wait of two cycles for WREADY on every beat
// make the error arrive while the upper burst's beats are still presented.
void store_burst_error(Bench& bench, int response) {
  long_boot(bench);
  const int below = 137;
  LongRequest pub = pub_2048(bench, Place::across_page(below));
  run_long(bench, 0, pub);

  for (bool upper : {false, true}) {
    LongRequest request =
        fresh_twin(bench, pub, pub.what + ", out0 across 4 KiB, " + response_name(response) + " on the B of its " +
                                   (upper ? "upper" : "lower") + " store burst");
    std::vector<std::pair<uint64_t, uint64_t>> bursts;
    uint64_t out = 0;
    LongSubmitted job;
    bench.memory.write_latency = 1;
    bench.memory.w_stall = 2;
    run_beat_error(
        bench, request,
        [&](const lzp::Descriptor& descriptor) {
          out = descriptor.out[0];
          bursts = lzp::long_bursts(out, request.lm());
          if (bursts.size() != 2) fail("harness: the store of '" + request.what + "' is not split in two");
          return BeatError{upper ? bursts[1].first + 16 : out + 16, response, true};
        },
        job);
    bench.memory.write_latency = 10;
    bench.memory.w_stall = 0;
    check_partial_result(bench, request, out, 0);
    int late = check_stopped_store(bench, job);

    // the lower burst goes first and its bytes stay
    const WriteRecord* lower = nullptr;
    for (size_t i = job.writes_from; i < bench.memory.write_log.size(); ++i)
      if (bench.memory.write_log[i].id == 2 && bench.memory.write_log[i].aw_address == bursts[0].first)
        lower = &bench.memory.write_log[i];
    bool upper_issued = false;
    for (size_t i = job.writes_from; i < bench.memory.write_log.size(); ++i)
      upper_issued |= bench.memory.write_log[i].id == 2 && bench.memory.write_log[i].aw_address == bursts[1].first;
    std::printf("  %s: lower burst %s, upper burst %s, %d W beats presented after the error\n", request.what.c_str(),
                lower ? "issued" : "not issued", upper_issued ? "issued" : "not issued", late);
    if (upper) {
      if (!lower) fail("'" + request.what + "': the lower store burst was not issued before the failing upper one");
      if (lower->response != lzp::RespOkay) fail("harness: the lower store burst got an error");
      Bn value = openssl_mod_exp(request.b, request.e, request.m);
      auto want = value.bytes(request.lm(), false);
      auto seen = bench.memory.read(out, below);
      if (!std::equal(seen.begin(), seen.end(), want.begin()))
        fail("'" + request.what + "': the bytes of the lower burst, stored before the error, are not the result");
    }
    run_long(bench, 0, fresh_twin(bench, pub, pub.what + " after the store error"));
  }
}

}  // namespace

LZP_LONG_INT_TEST(modexp_bus_error_beat_slverr, 3051) { load_beat_error(bench, 1, lzp::RespSlvErr, true); }
LZP_LONG_INT_TEST(modexp_bus_error_beat_decerr, 3052) { load_beat_error(bench, 0, lzp::RespDecErr, false); }
LZP_LONG_INT_TEST(modexp_bus_error_burst_slverr, 3053) { store_burst_error(bench, lzp::RespSlvErr); }
LZP_LONG_INT_TEST(modexp_bus_error_burst_decerr, 3054) { store_burst_error(bench, lzp::RespDecErr); }

// =============================================================================
// Stops during a long product
// =============================================================================

// The record write is allowed 64 cycles beyond the 2,500-cycle stop limit,
// because the delay of the record writer is not specified.
LZP_LONG_INT_TEST(modexp_abort_product, 3009) {
  long_boot(bench);
  bench.setup_ring(1);
  Bn prime = random_prime(bench, 256);
  run_long(bench, 1, probe_job(bench, prime, "probe MODEXP PRIME 256 before the abort"));

  Bn m = random_modulus(bench, 4096);
  LongRequest request = long_request(OpModexp, 0, 4096, 4096, random_below(bench, m, false), m,
                                     random_exponent(bench, 4096, true), "MODEXP 4096/4096 aborted in its products");
  long_watchdog(bench, 2000000);
  LongSubmitted running = submit_long(bench, 1, request);
  LongSubmitted queued = submit_long(bench, 1, probe_job(bench, prime, "probe queued behind the aborted job"));
  running.alone = false;
  queued.alone = false;
  wait_into_products(bench, running, 40000, "the abort");

  size_t writes = bench.memory.write_log.size();
  bench.write(reg::ring(1, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  uint64_t edge = bench.last_write_edge();
  for (auto& job : bench.pending) expect_stop(job.expected, lzp::StAborted);
  JobResult result = bench.wait_job(1, 100000);
  check_long(bench, running, result);
  const WriteRecord* record = record_write(bench, 1, writes);
  if (!record) fail("harness: no record write of ring 1 after the abort");
  std::printf("  abort: record write presented %llu cycles after the abort edge, count %u\n",
              static_cast<unsigned long long>(record->present_cycle - edge), result.record.cycles);
  if (result.record.cycles == 0) fail("the job stopped by the abort has a zero count");
  if (record->present_cycle > edge + lzp::LongStopCycles + 64)
    fail("the aborted job's record write came " + std::to_string(record->present_cycle - edge) +
         " cycles after the abort edge, above 2,500 cycles for the stop, drain and scrub (+64 for the record write)");
  JobResult flushed = bench.wait_job(1, 20000);
  if (flushed.record.cycles != 0) fail("the flushed descriptor's ABORTED record has a nonzero count");
  bench.wait_until([&] { return (ring_status(bench, 1) & 3) == 0; }, 20000, "the abort of ring 1 to finish");
  bench.expect_read(reg::ring(1, reg::Cons), 3, "CONS after the abort", 0xFFFF);

  bench.write(reg::ring(1, reg::RCtrl), reg::RingEnable);
  run_long(bench, 1, probe_job(bench, prime, "probe MODEXP PRIME 256 after the abort"));
}

// ring reset in a product
LZP_LONG_INT_TEST(modexp_ring_reset_product, 3010) {
  long_boot(bench);
  bench.setup_ring(1);
  bench.setup_ring(2);
  Bn prime = random_prime(bench, 256);
  run_long(bench, 2, probe_job(bench, prime, "probe MODEXP PRIME 256 on ring 2 before the reset"));

  Bn big_prime = random_prime(bench, 2048);
  LongRequest request = long_request(OpModexp, FlagPrime, 2048, 2048, random_below(bench, big_prime, true), big_prime,
                                     random_exponent(bench, 2048, false), "MODEXP PRIME 2048 stopped by a ring reset");
  long_watchdog(bench, 2000000);
  size_t writes = bench.memory.write_log.size();
  LongSubmitted running = submit_long(bench, 1, request);
  wait_into_products(bench, running, 20000, "the ring reset");
  LongSubmitted waiting =
      submit_long(bench, 2, probe_job(bench, prime, "probe on ring 2 waiting behind the reset job"));
  waiting.alone = false;

  bench.write(reg::ring(1, reg::RCtrl), reg::RingReset);
  erase_pending(bench, 1);
  wait_ring_reset(bench, 1);
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(1, offset), 0, "ring 1 index after the reset", 0xFFFF);
  JobResult result = bench.wait_job(2, 200000);
  check_long(bench, waiting, result);
  if (record_write(bench, 1, writes)) fail("a record was written for the job stopped by the ring reset");
  if (!nothing_stored(bench, running)) fail("the job stopped by the ring reset stored its result");

  bench.setup_ring(1);
  run_long(bench, 1, probe_job(bench, prime, "probe MODEXP PRIME 256 on ring 1 after its reset"));
}

// rst_ni in a product
LZP_LONG_INT_TEST(modexp_rst_ni_product, 3011) {
  long_boot(bench);
  Bn prime = random_prime(bench, 256);
  JobResult before = run_long(bench, 0, probe_job(bench, prime, "probe MODEXP PRIME 256 before rst_ni"));

  Bn m = random_modulus(bench, 3072);
  LongRequest request = long_request(OpModexpPub, 0, 3072, 3072, random_below(bench, m, false), m,
                                     random_exponent(bench, 3072, true), "MODEXP_PUB 3072 stopped by rst_ni");
  long_watchdog(bench, 2000000);
  LongSubmitted running = submit_long(bench, 0, request);
  wait_into_products(bench, running, 30000, "rst_ni");
  size_t writes = bench.memory.write_log.size();
  const lzp::RingState ring_before = bench.model.rings[0];

  bench.reset();
  bench.wait_scrub_done(256);
  bench.expect_read(reg::Version, lzp::VersionLongValue, "VERSION after rst_ni");
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons, reg::RCtrl})
    bench.expect_read(reg::ring(0, offset), 0, "ring 0 register after rst_ni");
  bench.step(500);
  for (size_t i = writes; i < bench.memory.write_log.size(); ++i) {
    const WriteRecord& write = bench.memory.write_log[i];
    if (write.begin < ring_before.cpl_base + 16ull * ring_before.size() && ring_before.cpl_base < write.end)
      fail("a record was written for the job stopped by rst_ni");
  }

  bench.setup_ring(0);
  JobResult after = run_long(bench, 0, probe_job(bench, prime, "probe MODEXP PRIME 256 after rst_ni"));
  if (after.port_cycles() != before.port_cycles())
    fail("the probe took " + std::to_string(after.port_cycles()) + " cycles at the ports after rst_ni, " +
         std::to_string(before.port_cycles()) + " before it");
}

// The ring is halted by a DECERR on the previous job's record. A write
// latency of 6,000 cycles delays that response until the long job computes.
LZP_LONG_INT_TEST(modexp_halt_product, 3012) {
  long_boot(bench);
  bench.setup_ring(3);
  Bn prime = random_prime(bench, 256);
  run_long(bench, 3, probe_job(bench, prime, "probe MODEXP PRIME 256 before the halt"));

  const lzp::RingState& state = bench.model.rings[3];
  uint64_t failing = state.cpl_addr(state.prod);
  bench.memory.errors.push_back(ErrorRange{failing, failing + 16, lzp::RespDecErr, false, true});
  bench.memory.write_latency = 6000;
  size_t writes = bench.memory.write_log.size();
  bench.submit(3, cheap_job(0x3012));
  Bn m = random_modulus(bench, 2048);
  LongRequest request = long_request(OpModexp, 0, 2048, 2048, random_below(bench, m, false), m,
                                     random_exponent(bench, 2048, false), "MODEXP 2048 stopped by a halt");
  long_watchdog(bench, 2000000);
  LongSubmitted running = submit_long(bench, 3, request);
  bench.pending.clear();

  bench.wait_until([&] { return (ring_status(bench, 3) & 8) != 0; }, 20000, "ring 3 HALTED");
  if (!loads_issued(bench, running)) fail("harness: the long job had not loaded its operands when the ring halted");
  bench.memory.errors.clear();
  bench.memory.write_latency = 10;
  bench.wait_until([&] { return (bench.read(reg::Status) & reg::StatusIdle) != 0; }, 20000,
                   "STATUS.IDLE after the halt stopped the long job");
  bench.step(300);
  int records = 0;
  for (size_t i = writes; i < bench.memory.write_log.size(); ++i)
    if (in_cpl_ring(bench, 3, bench.memory.write_log[i])) {
      ++records;
      bench.claimed_writes.insert(i);
    }
  if (records != 1) fail("ring 3 wrote " + std::to_string(records) + " records, only the failed one was expected");
  if (!nothing_stored(bench, running)) fail("the job stopped by the halt stored its result");
  bench.model.entropy_used = bench.entropy.consumed;

  bench.write(reg::ring(3, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 3);
  bench.setup_ring(3);
  run_long(bench, 3, probe_job(bench, prime, "probe MODEXP PRIME 256 after the halt and reset"));
}

// =============================================================================
// Entropy and blinding
// =============================================================================

// blinding draw and its stops
LZP_LONG_INT_TEST(modexp_entropy, 3013) {
  long_boot(bench);
  Bn prime = random_prime(bench, 256);
  bool ready_seen = false;
  bench.monitor = [&] { ready_seen |= bench.dut->ent_ready_o != 0; };

  // A stopped source still holds the word it offers until it is taken. The
  // first job takes that word, and the source then offers none.
  bench.write(reg::EntTimeout, 500);
  bench.entropy.stopped = true;
  run_long(bench, 0, probe_job(bench, prime, "MODEXP PRIME 256 taking the word on offer as the source stops"));
  uint64_t consumed = bench.entropy.consumed;
  LongRequest request = probe_job(bench, prime, "MODEXP PRIME 256 with the entropy source stopped, ENT_TIMEOUT 500");
  long_watchdog(bench, 400000);
  LongSubmitted starved = submit_long(bench, 0, request);
  expect_stop(bench.pending.back().expected, lzp::StEntropyError);
  JobResult result = bench.wait_job(0, 400000);
  check_long(bench, starved, result);
  if (result.record.cycles < 500 + lzp::LongScrubCycles)
    fail("ENTROPY_ERROR after " + std::to_string(result.record.cycles) +
         " cycles, below ENT_TIMEOUT (500) plus the scrub (256)");
  if (bench.entropy.consumed != consumed) fail("a word was taken from a stopped source");

  // jobs without a draw
  Bn m = random_modulus(bench, 256);
  ready_seen = false;
  run_rule(bench, 0,
           long_request(OpModexp, 0, 256, 256, word(7), m, random_exponent(bench, 256, false),
                        "MODEXP without PRIME, source stopped"),
           lzp::StOk);
  run_rule(
      bench, 0,
      long_request(OpModexpPub, FlagPrime, 256, 17, word(7), m, word(65537), "MODEXP_PUB with PRIME, source stopped"),
      lzp::StOk);
  run_rule(bench, 0,
           long_request(OpModexp, FlagPrime, 256, 256, word(0), prime, word(3), "MODEXP PRIME b = 0, source stopped"),
           lzp::StOperandInvalid);
  run_rule(bench, 0,
           long_request(OpModexp, FlagPrime, 256, 256, word(2), minus(prime, 1), word(3),
                        "MODEXP PRIME m even, source stopped"),
           lzp::StOperandInvalid);
  if (ready_seen) fail("ent_ready_o rose for a job that makes no draw");

  // ENT_TIMEOUT 0
  bench.write(reg::EntTimeout, 0);
  long_watchdog(bench, 400000);
  LongSubmitted waiting =
      submit_long(bench, 0, probe_job(bench, prime, "MODEXP PRIME 256, ENT_TIMEOUT 0, word after 20,000 cycles"));
  // The count rule holds only for words offered without wait.
  bench.pending.back().expected.count_class.clear();
  bench.step(20000);
  if (!bench.dut->ent_ready_o) fail("the blinding draw is not waiting after 20,000 cycles with the source stopped");
  if ((bench.read(reg::ring(0, reg::CplProd)) & 0xFFFF) != bench.model.rings[0].cpl_prod)
    fail("a job waiting for its blinding word with ENT_TIMEOUT 0 completed");
  bench.entropy.stopped = false;
  check_long(bench, waiting, bench.wait_job(0, 400000));

  // abort in the draw
  bench.entropy.stopped = true;
  run_long(bench, 0, probe_job(bench, prime, "MODEXP PRIME 256 taking the word on offer as the source stops"));
  LongSubmitted aborted = submit_long(bench, 0, probe_job(bench, prime, "MODEXP PRIME 256 aborted in its draw"));
  bench.wait_until([&] { return bench.dut->ent_ready_o != 0; }, 100000, "the blinding draw");
  consumed = bench.entropy.consumed;
  bench.write(reg::ring(0, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  expect_stop(bench.pending.back().expected, lzp::StAborted);
  bench.entropy.stopped = false;
  result = bench.wait_job(0, 20000);
  check_long(bench, aborted, result);
  if (bench.entropy.consumed != consumed) fail("a word was taken after the abort ended the draw");
  bench.wait_until([&] { return (ring_status(bench, 0) & 3) == 0; }, 20000, "the abort to finish");
  bench.write(reg::ring(0, reg::RCtrl), reg::RingEnable);
  bench.write(reg::EntTimeout, 0x00100000);
  bench.monitor = nullptr;
  run_long(bench, 0, probe_job(bench, prime, "MODEXP PRIME 256 after the stopped draws"));
}

// blinding words on three moduli
LZP_LONG_INT_TEST(modexp_blinding_words, 3014) {
  // job 5k + w takes word 5k + w
  const uint64_t words[] = {0, 1, 0x8000000000000000ull, ~0ull};
  for (uint64_t k = 0; k < 3; ++k)
    for (uint64_t w = 0; w < 4; ++w) force_entropy_word(bench, 5 * k + w, words[w]);
  long_boot(bench);
  const int bits = 512;
  Bn prime = random_prime(bench, bits);
  Bn product;
  for (;;) {
    BN_CTX* context = BN_CTX_new();
    BN_mul(product.get(), random_prime(bench, 256).get(), random_prime(bench, 256).get(), context);
    BN_CTX_free(context);
    if (product.bits() == bits) break;
  }
  Bn odd = random_modulus(bench, bits);
  struct Modulus {
    const Bn* value;
    bool prime;
    const char* name;
  } moduli[] = {{&prime, true, "prime m"}, {&product, false, "m = p*q"}, {&odd, false, "random odd m"}};
  bool differs = false;
  for (const auto& modulus : moduli)
    for (int word = 0; word < 5; ++word) {
      Bn e = random_exponent(bench, bits, false);
      LongRequest request = long_request(OpModexp, FlagPrime | FlagOutBig, bits, bits,
                                         random_below(bench, *modulus.value, true), *modulus.value, e,
                                         std::string("MODEXP PRIME 512, ") + modulus.name +
                                             ", r = " + (word < 4 ? hex(words[word]) : std::string("random")));
      request.m_prime = modulus.prime;
      request.place = {Place::at(9), Place::at(4), Place::at(12), Place::at(2)};
      JobResult result = run_rule(bench, 0, request, lzp::StOk);
      if (word < 4 && result.expected.blinding != words[word]) fail("harness: the forced word was not the model's r");
      if (!modulus.prime && result.expected.blinding != 0 &&
          !(openssl_mod_exp(request.b, e, request.m) == result.expected.result.x))
        differs = true;
    }
  if (!differs) fail("harness: no composite job had a result other than b^e, so r was not seen");
}

// =============================================================================
// Cycle rules
// =============================================================================

// one count per class at 512 bits
LZP_LONG_INT_TEST(modexp_count_rule, 3015) {
  // PRIME jobs take words 0 to 2
  force_entropy_word(bench, 1, 0);
  force_entropy_word(bench, 2, ~0ull);
  long_boot(bench);
  const int bits = 512;
  std::array<Place, 4> place = {Place::at(8), Place::at(3), Place::at(14), Place::at(0)};
  std::vector<uint64_t> ports;
  auto job = [&](uint8_t opcode, uint8_t flags, const Bn& b, const Bn& m, const Bn& e, int exp_bits,
                 const std::string& what, bool prime = false) {
    LongRequest request = long_request(opcode, flags, bits, exp_bits, b, m, e, what);
    request.place = place;
    request.m_prime = prime;
    return run_rule(bench, 0, request, lzp::StOk);
  };
  Bn ones = minus(power_of_two(bits), 1);
  for (int i = 0; i < 6; ++i) {
    Bn m = random_modulus(bench, bits);
    Bn b = i == 0 ? word(0) : i == 1 ? word(1) : i == 2 ? minus(m, 1) : random_below(bench, m, false);
    Bn e = i == 0 ? word(0) : i == 1 ? ones : i == 2 ? power_of_two(bits - 1) : random_exponent(bench, bits, false);
    ports.push_back(job(OpModexp, 0, b, m, e, bits, "MODEXP 512/512 value set " + std::to_string(i)).port_cycles());
  }
  for (uint64_t port : ports)
    if (port != ports.front())
      fail("MODEXP 512/512 took " + std::to_string(port) + " and " + std::to_string(ports.front()) +
           " cycles at the ports for different values");
  for (int i = 0; i < 3; ++i) {
    Bn prime = random_prime(bench, bits);
    job(OpModexp, FlagPrime, random_below(bench, prime, true), prime, random_exponent(bench, bits, i == 0), bits,
        "MODEXP PRIME 512/512 value set " + std::to_string(i), true);
  }
  // MODEXP_PUB exponents of one weight
  Bn e = random_exponent(bench, bits - 100, true);
  for (int i = 0; i < 3; ++i) {
    Bn shuffled;
    BN_set_bit(shuffled.get(), e.bits() - 1);
    std::vector<int> positions;
    for (int bit = 0; bit < e.bits() - 1; ++bit) positions.push_back(bit);
    for (size_t j = positions.size(); j > 1; --j)
      std::swap(positions[j - 1], positions[bench.random.below(static_cast<uint32_t>(j))]);
    int set = 0;
    for (int bit = 0; bit < e.bits() - 1; ++bit) set += e.bit(bit);
    for (int j = 0; j < set; ++j) BN_set_bit(shuffled.get(), positions[j]);
    Bn m = random_modulus(bench, bits);
    job(OpModexpPub, 0, random_below(bench, m, false), m, i == 0 ? e : shuffled, bits,
        "MODEXP_PUB 512/512, e of " + std::to_string(e.bits()) + " bits, weight fixed, set " + std::to_string(i));
  }
}

// =============================================================================
// Ignored fields and prefetch
// =============================================================================

// ignored descriptor fields
LZP_LONG_INT_TEST(modexp_ignored_fields, 3016) {
  long_boot(bench);
  Bn prime = random_prime(bench, 256);
  Bn key = random_bits(bench, 200);
  bench.key_window(0, 5, key, lzp::KeyMeta::ec(0));
  std::array<Place, 4> place = {Place::at(2), Place::at(13), Place::at(6), Place::at(10)};
  // MODEXP_PUB counts compare only for one exponent length and weight.
  Bn pub_exponent = random_exponent(bench, 256, false);
  auto request_of = [&](uint8_t opcode, uint8_t flags, const std::string& what) {
    Bn m = opcode == OpModexp && (flags & FlagPrime) ? prime : random_modulus(bench, 256);
    Bn e = opcode == OpModexpPub ? pub_exponent : random_exponent(bench, 256, false);
    LongRequest request = long_request(opcode, flags, 256, 256, random_below(bench, m, true), m, e, what);
    request.m_prime = m == prime;
    request.place = place;
    return request;
  };
  uint64_t out1 = place_bytes(bench, std::vector<uint8_t>(64, 0xA5), 0);
  auto noise = [&](lzp::Descriptor& descriptor) {
    descriptor.curve = 0xFF;
    descriptor.key_slot = 5;
    descriptor.in[3] = 0xDEADBEEF00000000ull;
    descriptor.out[1] = out1;
    descriptor.tag = 0x0123456789ABCDEFull;
  };
  for (uint8_t opcode : {OpModexpPub, OpModexp}) {
    std::string name = opcode == OpModexp ? "MODEXP" : "MODEXP_PUB";
    run_long(bench, 0, request_of(opcode, 0, name + " 256 clean"));
    run_long(bench, 0,
             request_of(opcode, lzp::FlagCofactor | lzp::FlagKeyInSlot | 0xE0,
                        name + " 256, flags 0, 3, 5 to 7, curve 0xFF, slot 5, in3, out1, tag"),
             noise);
    run_long(bench, 0, request_of(opcode, FlagPrime, name + (opcode == OpModexp ? " PRIME" : " with PRIME (ignored)")));
    run_long(bench, 0,
             request_of(opcode, FlagPrime | lzp::FlagKeyInSlot | 0xE0,
                        name + " 256, PRIME, flags 3, 5 to 7, curve 0xFF, slot 5"),
             noise);
  }
  if (bench.memory.read(out1, 64) != std::vector<uint8_t>(64, 0xA5)) fail("out1 was written");

  // zeroization of key_slot
  LongRequest request =
      request_of(OpModexp, FlagPrime | lzp::FlagKeyInSlot, "MODEXP PRIME 256 with its key_slot zeroized");
  LongSubmitted job = submit_long(bench, 0, request, noise);
  wait_into_products(bench, job, 3000, "the zeroization");
  bench.write(reg::Zeroize, 5);
  bench.model.zeroize(5);
  check_long(bench, job, bench.wait_job(0, long_wait_limit(request)));
  bench.wait_slot_scrubbed(5);
}

// prefetch in the quiet window
LZP_LONG_INT_TEST(modexp_prefetch_window, 3017) {
  long_boot(bench);
  bench.setup_ring(1);
  bench.memory.read_latency = 200;
  Bn prime = random_prime(bench, 512);
  for (uint8_t opcode : {OpModexp, OpModexpPub}) {
    std::string name = opcode == OpModexp ? "MODEXP PRIME 512" : "MODEXP_PUB 512";
    auto first_request = [&](const std::string& what) {
      LongRequest request = long_request(opcode, FlagPrime, 512, 512, random_below(bench, prime, true), prime,
                                         random_exponent(bench, 512, true), what);
      request.m_prime = true;
      return request;
    };
    auto second_request = [&](const std::string& what) {
      Bn m = random_modulus(bench, 512);
      return long_request(OpModexpPub, 0, 512, 17, random_below(bench, m, false), m, word(65537), what);
    };
    run_long(bench, 1, second_request("MODEXP_PUB 512/17 alone"));
    LongRequest first = first_request(name + " running");
    LongRequest second = second_request("MODEXP_PUB 512/17 queued behind " + name);
    long_watchdog(bench, 2 * long_wait_limit(first));
    LongSubmitted running = submit_long(bench, 1, first);
    const lzp::RingState& state = bench.model.rings[1];
    uint64_t second_descriptor = state.desc_addr(state.prod);
    LongSubmitted queued = submit_long(bench, 1, second);
    running.alone = false;
    queued.alone = false;
    JobResult ran = bench.wait_job(1, long_wait_limit(first));
    check_long(bench, running, ran);
    check_long(bench, queued, bench.wait_job(1, long_wait_limit(second)));

    // The queued job may load before the running job's record is seen, so
    // loads are told apart by address.
    uint64_t last_load = 0, fetch = 0, first_store = UINT64_MAX;
    for (size_t i = running.reads_from; i < bench.memory.read_log.size(); ++i) {
      const ReadRecord& read = bench.memory.read_log[i];
      if (read.id == 0 && read.begin == second_descriptor && !fetch) fetch = read.accept_cycle;
      if (is_load_of(running, read)) last_load = std::max(last_load, read.accept_cycle);
    }
    for (size_t i = running.writes_from; i < bench.memory.write_log.size(); ++i)
      if (bench.memory.write_log[i].id == 2) {
        first_store = bench.memory.write_log[i].accept_cycle;
        break;
      }
    if (!fetch) fail("harness: no fetch of the queued descriptor seen");
    std::printf("  %s: last load AR %llu, prefetch AR %llu, first store AW %llu\n", name.c_str(),
                static_cast<unsigned long long>(last_load), static_cast<unsigned long long>(fetch),
                static_cast<unsigned long long>(first_store));
    if (fetch <= last_load + bench.memory.read_latency)
      fail(name + ": the queued descriptor was fetched " +
           (fetch < last_load ? std::to_string(last_load - fetch) + " cycles before"
                              : std::to_string(fetch - last_load) + " cycles after") +
           " the last operand load's AR, before its data (the quiet window starts at the first product)");
    if (fetch >= first_store)
      fail(name + ": the queued descriptor was fetched only after the running job's result store");
  }
}

// Stalls move the count, and these jobs have no count class.
LZP_LONG_INT_TEST(modexp_backpressure, 3020) {
  long_boot(bench);
  bench.memory.ready_chance = 55;
  bench.memory.valid_chance = 60;
  bench.memory.reorder = true;
  bench.memory.interleave = true;
  bench.axil.max_delay = 4;
  bench.axil.ready_chance = 60;
  bench.entropy.stall_chance = 40;
  Bn m = random_modulus(bench, 1024);
  Bn prime = random_prime(bench, 512);
  LongRequest requests[] = {
      long_request(OpModexpPub, BothBig, 1024, 17, random_below(bench, m, false), m, word(65537),
                   "MODEXP_PUB 1024/17 BE under backpressure, b, m and out across 4 KiB"),
      long_request(OpModexp, FlagPrime | FlagOutBig, 512, 512, random_below(bench, prime, true), prime,
                   random_exponent(bench, 512, true), "MODEXP PRIME 512 under backpressure, e across 4 KiB"),
      long_request(OpModexp, FlagInBig, 4096, 16, random_below(bench, minus(power_of_two(4096), 1), false),
                   minus(power_of_two(4096), 1), random_exponent(bench, 16, true),
                   "MODEXP 4096/16, m = 2^4096 - 1, 33-beat loads under backpressure"),
  };
  requests[0].place = {Place::across_page(100), Place::across_page(7), Place::at(9), Place::across_page(120)};
  requests[1].m_prime = true;
  requests[1].place = {Place::at(13), Place::at(2), Place::across_page(33), Place::at(1)};
  requests[2].place = {Place::at(15), Place::at(15), Place::at(15), Place::at(15)};
  for (const auto& request : requests) {
    uint64_t limit = 3 * long_wait_limit(request);
    long_watchdog(bench, limit);
    LongSubmitted job = submit_long(bench, 0, request);
    bench.pending.back().expected.count_class.clear();
    check_long(bench, job, bench.wait_job(0, limit));
  }
}

// =============================================================================
// An elliptic-curve job after a long job
// =============================================================================

// sect163k1 POINT_MUL around long jobs
LZP_LONG_INT_TEST(modexp_then_point_mul, 3018) {
  long_path_on(bench);
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  constexpr uint64_t Figure = 3453;
  uint32_t record = 0;
  uint64_t port = 0;
  auto point_mul_job = [&](const std::string& after, bool idle) {
    lzp::Point point = subgroup_point(bench, curve);
    Bn scalar = random_scalar(bench, curve.n);
    uint64_t in = place_point(bench, curve, point, false, 0);
    uint64_t scalar_address = place_scalar(bench, curve, scalar, false, 0);
    uint64_t out = bench.alloc(2 * curve.field_bytes);
    if (idle) bench.step(50);
    auto result = bench.run(0, point_mul(0, in, scalar_address, out, 0));
    check_point_mul(bench, curve, result, scalar, point, out, false);
    std::printf("  sect163k1 POINT_MUL %s: record %u, port %llu\n", after.c_str(), result.record.cycles,
                static_cast<unsigned long long>(result.port_cycles()));
    if (!record) {
      record = result.record.cycles;
      port = result.port_cycles();
    }
    if (result.record.cycles != record)
      fail("sect163k1 POINT_MUL " + after + " has a record count of " + std::to_string(result.record.cycles) + ", " +
           std::to_string(record) + " before any long job");
    if (idle && result.port_cycles() != port)
      fail("sect163k1 POINT_MUL " + after + " took " + std::to_string(result.port_cycles()) + " cycles at the ports, " +
           std::to_string(port) + " before any long job");
    if (idle && result.port_cycles() > Figure)
      fail("sect163k1 POINT_MUL " + after + " took " + std::to_string(result.port_cycles()) +
           " cycles at the ports, above the README's 3,453");
  };
  point_mul_job("before any long job", true);
  point_mul_job("again before any long job", true);

  Bn prime = random_prime(bench, 1024);
  LongRequest request = long_request(OpModexp, FlagPrime, 1024, 1024, random_below(bench, prime, true), prime,
                                     random_exponent(bench, 1024, false), "MODEXP PRIME 1024 before a POINT_MUL");
  request.m_prime = true;
  run_long(bench, 0, request);
  point_mul_job("after MODEXP PRIME 1024", true);

  Bn m = random_modulus(bench, 2048);
  run_rule(bench, 0, long_request(OpModexp, 0, 2048, 2048, m, m, word(3), "MODEXP 2048 b = m (refused)"),
           lzp::StOperandInvalid);
  point_mul_job("after a refused MODEXP", true);

  // queued behind a long job
  LongRequest pub = long_request(OpModexpPub, 0, 2048, 17, random_below(bench, m, false), m, word(65537),
                                 "MODEXP_PUB 2048/17 with a POINT_MUL queued behind");
  long_watchdog(bench, long_wait_limit(pub));
  LongSubmitted running = submit_long(bench, 0, pub);
  running.alone = false;
  lzp::Point point = subgroup_point(bench, curve);
  Bn scalar = random_scalar(bench, curve.n);
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  bench.submit(0, point_mul(0, place_point(bench, curve, point, false, 0), place_scalar(bench, curve, scalar, false, 0),
                            out, 0));
  check_long(bench, running, bench.wait_job(0, long_wait_limit(pub)));
  auto queued = bench.wait_job(0);
  check_point_mul(bench, curve, queued, scalar, point, out, false);
  if (queued.record.cycles != record)
    fail("sect163k1 POINT_MUL queued behind MODEXP_PUB has a record count of " + std::to_string(queued.record.cycles) +
         ", " + std::to_string(record) + " before any long job");

  // after an abort
  LongRequest aborted = long_request(OpModexp, 0, 2048, 2048, random_below(bench, m, false), m,
                                     random_exponent(bench, 2048, false), "MODEXP 2048 aborted before a POINT_MUL");
  long_watchdog(bench, 1000000);
  LongSubmitted job = submit_long(bench, 0, aborted);
  wait_into_products(bench, job, 10000, "the abort");
  bench.write(reg::ring(0, reg::RCtrl), reg::RingEnable | reg::RingAbort);
  expect_stop(bench.pending.back().expected, lzp::StAborted);
  check_long(bench, job, bench.wait_job(0, 100000));
  bench.wait_until([&] { return (ring_status(bench, 0) & 3) == 0; }, 20000, "the abort to finish");
  bench.write(reg::ring(0, reg::RCtrl), reg::RingEnable);
  point_mul_job("after an aborted MODEXP", true);
}

// =============================================================================
// The model and the checks, without the engine
// =============================================================================

namespace {

// traffic of a correct engine
struct MadeUp {
  LongSubmitted job;
  JobResult result;
};

MadeUp made_up_job(Bench& bench, const LongRequest& request, uint32_t cycles, const DescriptorEdit& edit = nullptr) {
  MadeUp made;
  made.job = place_long(bench, request, edit);
  auto reader = [&](uint64_t address, size_t length) { return bench.memory.read(address, length); };
  made.result.expected = bench.model.execute(0, made.job.descriptor, reader);
  const lzp::Expected& expected = made.result.expected;
  made.result.record.status = expected.status;
  made.result.record.cycles = expected.cycles >= 0 ? static_cast<uint32_t>(expected.cycles) : cycles;
  made.result.doorbell_cycle = bench.cycle();
  made.result.completion_cycle = bench.cycle() + cycles + 100;
  if (expected.status == lzp::StLengthError || expected.status == lzp::StBadOpcode) return made;

  int lengths[3] = {request.lm(), request.lm(), request.le()};
  uint64_t now = bench.cycle();
  for (int k = 0; k < 3; ++k)
    for (const auto& burst : lzp::long_bursts(made.job.address[k], lengths[k]))
      bench.memory.read_log.push_back(ReadRecord{burst.first, burst.second, 1, ++now});
  if (expected.status != lzp::StOk) return made;
  bench.memory.write(expected.writes.front().first, expected.writes.front().second);
  for (const auto& burst : lzp::long_bursts(made.job.address[3], request.lm())) {
    auto bytes = lzp::store_bytes(burst, made.job.address[3], request.lm());
    WriteRecord write{bytes.first, bytes.second, 2, 0, ++now, now + 10, true};
    write.aw_address = burst.first;
    write.aw_len = static_cast<int>((burst.second - burst.first) / 16) - 1;
    bench.memory.write_log.push_back(write);
    for (int beat = 0; beat <= write.aw_len; ++beat) {
      uint16_t strobe = result_strobe(burst.first + 16ull * beat, bytes);
      bench.memory.write_beats.push_back(WriteBeat{now, now, strobe, beat == write.aw_len, 2, false});
    }
  }
  return made;
}

void expect_caught(const std::string& fault, const std::function<void()>& body) {
  try {
    body();
  } catch (const TestFailure& failure) {
    std::printf("  self-check: %s caught: %s\n", fault.c_str(), failure.message.substr(0, 150).c_str());
    return;
  }
  fail("self-check: the checks let through " + fault);
}

}  // namespace

// model and checks without the engine
LZP_LONG_INT_TEST(modexp_model_selfcheck, 3019) {
  long_path_on(bench);
  bench.model.bus_response = [&](uint64_t begin, uint64_t end, bool write) {
    return bench.memory.response_for(begin, end, write);
  };

  // burst shapes
  auto bursts = lzp::long_bursts(0x10000FFBull, 32);
  if (bursts.size() != 2 || bursts[0] != std::pair<uint64_t, uint64_t>(0x10000FF0ull, 0x10001000ull) ||
      bursts[1] != std::pair<uint64_t, uint64_t>(0x10001000ull, 0x10001020ull))
    fail("self-check: split of a 32-byte operand 5 bytes below a 4 KiB boundary");
  bursts = lzp::long_bursts(0x2000000Full, 512);
  if (bursts.size() != 1 || bursts[0].second - bursts[0].first != 33 * 16)
    fail("self-check: 512 bytes at offset 15 are not one burst of 33 beats");
  if (lzp::long_bursts(0x30000000ull, 512).front().second - 0x30000000ull != 32 * 16)
    fail("self-check: 512 aligned bytes are not 32 beats");

  // correct jobs
  int round = 0;
  for (int bits : {256, 257, 320, 1021, 2048, 3071, 4096}) {
    Bn m = random_modulus(bench, bits);
    Bn prime = bits <= 1024 ? random_prime(bench, bits) : m;
    for (uint8_t opcode : {OpModexpPub, OpModexp})
      for (uint8_t flags : {uint8_t(0), uint8_t(FlagPrime | FlagInBig), uint8_t(FlagOutBig)}) {
        bool prime_job = (flags & FlagPrime) && opcode == OpModexp;
        const Bn& modulus = prime_job ? prime : m;
        LongRequest request =
            long_request(opcode, flags, bits, bits, random_below(bench, modulus, true), modulus,
                         random_exponent(bench, bits, round % 2 == 0), "self-check " + bits_text(bits, bits));
        request.m_prime = prime_job && bits <= 1024;
        request.place = {Place::at(round % 16), Place::across_page(request.lm() / 3 + 1), Place::at((round * 7) % 16),
                         Place::across_page(11)};
        ++round;
        MadeUp made = made_up_job(bench, request, 100000 + bits);
        if (made.result.expected.status != lzp::StOk) fail("self-check: the model refused '" + request.what + "'");
        if (made.result.expected.entropy_words != (prime_job ? 1 : 0))
          fail("self-check: the model's draw count for '" + request.what + "'");
        check_long(bench, made.job, made.result);
      }
  }

  // corner values
  Bn m = random_modulus(bench, 256);
  for (const auto& item :
       {std::make_tuple(word(0), word(0), 1, lzp::StOk, 1), std::make_tuple(word(5), word(0), 256, lzp::StOk, 1),
        std::make_tuple(word(0), word(9), 4, lzp::StOk, 0)}) {
    LongRequest request =
        long_request(OpModexp, 0, 256, std::get<2>(item), std::get<0>(item), m, std::get<1>(item), "self-check corner");
    MadeUp made = made_up_job(bench, request, 5000);
    if (!(made.result.expected.result.x == word(static_cast<uint64_t>(std::get<4>(item)))))
      fail("self-check: corner value " + made.result.expected.result.x.hex());
    check_long(bench, made.job, made.result);
  }

  // statuses
  struct Rule {
    uint8_t opcode;
    uint8_t flags;
    int mod_bits, exp_bits;
    Bn b, m, e;
    uint8_t status;
    const char* what;
  };
  Bn m2 = random_modulus(bench, 512);
  Bn long_e = power_of_two(300);
  const Rule rules[] = {
      {OpModexp, 0, 255, 8, word(1), word(3), word(1), lzp::StLengthError, "mod_bits 255"},
      {OpModexp, 0, 4097, 8, word(1), m2, word(1), lzp::StLengthError, "mod_bits 4097"},
      {OpModexp, 0, 512, 0, word(1), m2, word(1), lzp::StLengthError, "exp_bits 0"},
      {OpModexp, 0, 512, 513, word(1), m2, word(1), lzp::StLengthError, "exp_bits above mod_bits"},
      {OpModexp, 0, 512, 512, word(1), minus(m2, 1), word(1), lzp::StOperandInvalid, "m even"},
      {OpModexp, 0, 512, 512, word(1), random_modulus(bench, 511), word(1), lzp::StOperandInvalid, "m short"},
      {OpModexp, 0, 511, 511, word(1), m2, word(1), lzp::StOperandInvalid, "m long"},
      {OpModexp, 0, 512, 512, m2, m2, word(1), lzp::StOperandInvalid, "b = m"},
      {OpModexp, FlagPrime, 512, 512, word(0), m2, word(1), lzp::StOperandInvalid, "b = 0 with PRIME"},
      {OpModexpPub, FlagPrime, 512, 512, word(0), m2, word(1), lzp::StOk, "b = 0 MODEXP_PUB with PRIME"},
      {OpModexp, 0, 512, 300, word(1), m2, long_e, lzp::StOperandInvalid, "e = 2^300 under exp_bits 300"},
      {OpModexp, 0, 512, 301, word(1), m2, long_e, lzp::StOk, "e = 2^300 under exp_bits 301"},
      {0x0F, 0, 512, 512, word(1), m2, word(1), lzp::StBadOpcode, "opcode 0x0F"},
  };
  for (const auto& rule : rules) {
    LongRequest request = long_request(rule.opcode, rule.flags, rule.mod_bits, rule.exp_bits, rule.b, rule.m, rule.e,
                                       std::string("self-check rule ") + rule.what);
    MadeUp made = made_up_job(bench, request, 3000);
    if (made.result.expected.status != rule.status)
      fail(std::string("self-check: the model gives ") + lzp::status_name(made.result.expected.status) + " for " +
           rule.what + ", the rule " + lzp::status_name(rule.status));
    check_long(bench, made.job, made.result);
  }
  LongRequest erring = long_request(OpModexp, 0, 512, 512, word(2), minus(m2, 1), word(3), "self-check load error");
  MadeUp made = made_up_job(bench, erring, 3000, [&](lzp::Descriptor& descriptor) {
    bench.memory.errors.push_back(ErrorRange{descriptor.in[2], descriptor.in[2] + 1, lzp::RespDecErr, true, false});
  });
  if (made.result.expected.status != lzp::StBusError) fail("self-check: a load error before an even m");
  bench.memory.errors.clear();

  // beat errors in the model's prediction
  Bn m4 = random_modulus(bench, 2048);
  struct Beat {
    int operand;  // 1 m, 3 out0
    int beat;
    uint8_t status;
    const char* what;
  } beats[] = {{1, 8, lzp::StBusError, "SLVERR on beat 8 of m"},
               {1, 17, lzp::StOk, "SLVERR on beat 17 of a 17-beat m"},
               {3, -1, lzp::StBusError, "SLVERR on the store"},
               {0, -2, lzp::StOk, "SLVERR on a write to b"}};
  for (const auto& item : beats) {
    LongRequest request = long_request(OpModexpPub, 0, 2048, 17, word(2), m4, word(65537),
                                       std::string("self-check beat error, ") + item.what);
    request.place = {Place::at(5), Place::at(9), Place::at(3), Place::at(7)};
    MadeUp beat_job = made_up_job(bench, request, 15000, [&](lzp::Descriptor& descriptor) {
      uint64_t address = item.operand == 3 ? descriptor.out[0] : descriptor.in[item.operand];
      bool write = item.beat < 0;
      bench.memory.beat_errors.push_back(
          BeatError{(address & ~15ull) + 16, lzp::RespSlvErr, write, write ? -1 : item.beat});
    });
    bench.memory.beat_errors.clear();
    if (beat_job.result.expected.status != item.status)
      fail(std::string("self-check: the model gives ") + lzp::status_name(beat_job.result.expected.status) + " for " +
           item.what);
  }

  // planted faults
  Bn m3 = random_modulus(bench, 1024);
  auto good = [&](uint8_t flags) {
    LongRequest request = long_request(OpModexp, flags, 1024, 64, random_below(bench, m3, false), m3,
                                       random_exponent(bench, 64, true), "self-check fault job");
    request.place = {Place::at(3), Place::across_page(40), Place::at(5), Place::across_page(21)};
    return made_up_job(bench, request, 77777);
  };
  {
    MadeUp job = good(0);  // first count of the class
    check_long(bench, job.job, job.result);
  }
  expect_caught("a wrong result byte", [&] {
    MadeUp job = good(FlagOutBig);
    bench.memory.set_byte(job.job.address[3] + 3, bench.memory.byte(job.job.address[3] + 3) ^ 0x10);
    check_long(bench, job.job, job.result);
  });
  expect_caught("loads in the order e, b, m", [&] {
    MadeUp job = good(0);
    auto& log = bench.memory.read_log;
    std::rotate(log.begin() + static_cast<long>(job.job.reads_from), log.end() - 1, log.end());
    check_long(bench, job.job, job.result);
  });
  expect_caught("a load of m from its own unaligned address", [&] {
    MadeUp job = good(0);
    bench.memory.read_log[job.job.reads_from + 1].begin = job.job.address[1];
    check_long(bench, job.job, job.result);
  });
  expect_caught("a missing half of a split load", [&] {
    MadeUp job = good(0);
    bench.memory.read_log.erase(bench.memory.read_log.begin() + static_cast<long>(job.job.reads_from) + 2);
    check_long(bench, job.job, job.result);
  });
  expect_caught("a store beat with every strobe", [&] {
    MadeUp job = good(0);
    bench.memory.write_beats[job.job.beats_from].strobe = 0xFFFF;
    check_long(bench, job.job, job.result);
  });
  expect_caught("a missing store burst", [&] {
    MadeUp job = good(0);
    bench.memory.write_log.pop_back();
    check_long(bench, job.job, job.result);
  });
  expect_caught("a count without the scrub", [&] {
    MadeUp job = good(0);
    job.result.record.cycles = 200;
    check_long(bench, job.job, job.result);
  });
  expect_caught("two counts of one class", [&] {
    MadeUp job = good(0);
    job.result.record.cycles = 77778;
    check_long(bench, job.job, job.result);
  });
  expect_caught("a store by a refused job", [&] {
    LongRequest request = long_request(OpModexp, 0, 1024, 64, m3, m3, word(3), "self-check refused job");
    MadeUp job = made_up_job(bench, request, 4000);
    WriteRecord write{job.job.address[3], job.job.address[3] + 16, 2, 0, 1, 2, true};
    write.aw_address = job.job.address[3] & ~15ull;
    bench.memory.write_log.push_back(write);
    check_long(bench, job.job, job.result);
  });
  expect_caught("a load by a job refused for its lengths", [&] {
    LongRequest request = long_request(OpModexp, 0, 1024, 1025, word(2), m3, word(3), "self-check length error");
    MadeUp job = made_up_job(bench, request, 0);
    bench.memory.read_log.push_back(ReadRecord{job.job.address[0] & ~15ull, (job.job.address[0] & ~15ull) + 16, 1, 9});
    check_long(bench, job.job, job.result);
  });

  // drain before the record
  {
    MadeUp job = good(0);
    uint64_t present = 0;
    for (size_t i = job.job.reads_from; i < bench.memory.read_log.size(); ++i) {
      bench.memory.read_log[i].last_cycle = bench.memory.read_log[i].accept_cycle + 20;
      present = std::max(present, bench.memory.read_log[i].last_cycle + 1);
    }
    for (size_t i = job.job.writes_from; i < bench.memory.write_log.size(); ++i)
      present = std::max(present, bench.memory.write_log[i].response_cycle + 1);
    WriteRecord record{};
    record.present_cycle = present;
    check_drained(bench, job.job, record);
    expect_caught("a record write presented in the cycle of a load's last R beat", [&] {
      bench.memory.read_log[job.job.reads_from + 1].last_cycle = present;
      check_drained(bench, job.job, record);
    });
    bench.memory.read_log[job.job.reads_from + 1].last_cycle = present - 1;
    expect_caught("a record write presented before a store's B response", [&] {
      bench.memory.write_log.back().response_cycle = present + 3;
      check_drained(bench, job.job, record);
    });
  }

  // W beats of a store stopped by an error on its lower burst
  {
    MadeUp job = good(0);
    WriteRecord& lower = bench.memory.write_log[job.job.writes_from];
    lower.response = lzp::RespSlvErr;
    size_t upper_beats = job.job.beats_from + lower.aw_len + 1;
    for (size_t i = upper_beats; i < bench.memory.write_beats.size(); ++i)
      bench.memory.write_beats[i].present_cycle = lower.response_cycle + 1;
    check_stopped_store(bench, job.job);
    uint16_t kept = bench.memory.write_beats[upper_beats].strobe;
    bench.memory.write_beats[upper_beats].strobe = 0;
    check_stopped_store(bench, job.job);
    bench.memory.write_beats[upper_beats].strobe = kept;
    kept = bench.memory.write_beats.back().strobe;
    expect_caught("a strobe outside the result after a store error", [&] {
      bench.memory.write_beats.back().strobe = 0xFFFF;
      check_stopped_store(bench, job.job);
    });
    bench.memory.write_beats.back().strobe = kept;
    expect_caught("a cleared strobe before the store error", [&] {
      bench.memory.write_beats[job.job.beats_from].strobe = 0;
      check_stopped_store(bench, job.job);
    });
  }
  bench.memory.read_log.clear();
  bench.memory.write_log.clear();
  bench.memory.write_beats.clear();
}

// =============================================================================
// Equal counts of MODEXP at 2,048 bits
// =============================================================================

namespace {

// +jobs jobs of random b, m and e
void constant_modexp(Bench& bench, bool prime) {
  int jobs = long_plusarg(bench, "jobs", 200);
  const int bits = 2048;
  long_path_on(bench);
  boot(bench);
  bench.setup_ring(1, 4);
  bench.setup_ring(2, 4);
  std::vector<uint64_t> record, port;
  for (int i = 0; i < jobs; ++i) {
    Bn m = random_modulus(bench, bits);
    LongRequest request =
        long_request(OpModexp, prime ? FlagPrime : 0, bits, bits, random_below(bench, m, prime), m,
                     random_exponent(bench, bits, false),
                     std::string(prime ? "MODEXP PRIME" : "MODEXP") + " 2048 job " + std::to_string(i));
    request.place = {Place::at(3), Place::at(5), Place::at(0), Place::at(9)};
    uint64_t limit = long_wait_limit(request);
    long_watchdog(bench, 2 * limit);
    LongSubmitted job = submit_long(bench, 1, request);
    bool traffic = i % 2 == 1;
    if (traffic) {
      bench.key_window(2, 40, random_scalar(bench, word(1000003)), lzp::KeyMeta::ec(0));
      bench.submit(2, cheap_job(static_cast<uint64_t>(i)));
    }
    JobResult result = bench.wait_job(1, limit);
    check_long(bench, job, result);
    if (traffic) bench.wait_job(2, limit);
    if (result.record.status != lzp::StOk) fail(request.what + " did not complete with OK");
    record.push_back(result.record.cycles);
    port.push_back(result.port_cycles());
  }
  auto record_range = std::minmax_element(record.begin(), record.end());
  auto port_range = std::minmax_element(port.begin(), port.end());
  std::printf("  constant modexp_2048 %s: jobs %d record %llu..%llu port %llu..%llu\n",
              prime ? "MODEXP PRIME" : "MODEXP", jobs, static_cast<unsigned long long>(*record_range.first),
              static_cast<unsigned long long>(*record_range.second), static_cast<unsigned long long>(*port_range.first),
              static_cast<unsigned long long>(*port_range.second));
  if (*record_range.first != *record_range.second) fail("record cycle count varies between jobs");
  if (*port_range.first != *port_range.second) fail("port cycle count varies between jobs");
}

}  // namespace

static Register register_const_modexp_2048("const_modexp_2048", 3041, Group::LongIntConst,
                                           [](Bench& bench) { constant_modexp(bench, false); });
static Register register_const_modexp_2048_prime("const_modexp_2048_prime", 3042, Group::LongIntConst,
                                                 [](Bench& bench) { constant_modexp(bench, true); });

}  // namespace tb
