// =============================================================================
// modexp.h : reference model of the long-integer programs MODEXP_PUB, MODEXP
// =============================================================================

// Written from the interface specification, section Long-Integer Programs
// (section 12), alone. The arithmetic is GMP's mpz_powm, so that the tests'
// own check with OpenSSL's BN_mod_exp is independent of it.

#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "model.h"

namespace lzp {

constexpr int LongModBitsMin = 256;
constexpr int LongModBitsMax = 4096;
constexpr int LongScrubCycles = 256;  // part of every long job's count (section 12.9)
constexpr int LongStopCycles = 2500;  // a stopped job is done within this (section 12.9)

// The descriptor fields a long-integer job reads (section 12.1).
struct LongJob {
  uint8_t opcode = OpModexp;
  bool in_big = false;
  bool out_big = false;
  bool prime = false;  // PRIME as MODEXP uses it, clear for MODEXP_PUB
  int mod_bits = 0;
  int exp_bits = 0;
  uint64_t base = 0;      // in0
  uint64_t modulus = 0;   // in1
  uint64_t exponent = 0;  // in2
  uint64_t out = 0;       // out0

  static LongJob from(const Descriptor& desc);
  int lm() const { return (mod_bits + 7) / 8; }
  int le() const { return (exp_bits + 7) / 8; }
  bool lengths_ok() const;
  std::string describe() const;
};

// Encodes mod_bits and exp_bits into descriptor bytes 4 to 7.
void set_long_lengths(Descriptor& desc, int mod_bits, int exp_bits);

// One operand's bursts as [begin, end) of whole 16-byte beats: from the
// 16-byte aligned address below the operand to the end of its last beat,
// split in two at a 4 KiB boundary (section 12.2).
std::vector<std::pair<uint64_t, uint64_t>> long_bursts(uint64_t address, size_t length);

// The bytes of a store burst that carry result bytes (WSTRB set).
std::pair<uint64_t, uint64_t> store_bytes(const std::pair<uint64_t, uint64_t>& burst, uint64_t address,
                                          size_t length);

// The exponent of the program: e, or e + r*(m - 1) for MODEXP with PRIME set.
Bn long_exponent(const LongJob& job, const Bn& m, const Bn& e, uint64_t r);

// b^E mod m with GMP.
Bn gmp_powm(const Bn& b, const Bn& E, const Bn& m);

// Next prime at or above start, with GMP (deterministic for one start).
Bn gmp_next_prime(const Bn& start);

// The first input check of section 12.4, steps 4 to 6, that fails, or 0.
int long_input_check(const LongJob& job, const Bn& b, const Bn& m, const Bn& e, std::string& reason);

// The class of jobs that the cycle rules of section 12.11 give one record
// count: MODEXP by lengths and PRIME, MODEXP_PUB by lengths and the bit length
// and set bits of e, a job refused at step 4 to 6 by lengths and the check.
// Every class also names the operand addresses modulo 16 and which operands
// cross a 4 KiB boundary (see the questions in dv/top/README.rst).
std::string long_count_class(const LongJob& job, uint8_t status, int check, const Bn& e);

}  // namespace lzp
