// =============================================================================
// modexp.h : reference model of MODEXP_PUB and MODEXP
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "model.h"

namespace lzp {

constexpr int LongModBitsMin  = 256;
constexpr int LongModBitsMax  = 4096;
constexpr int LongScrubCycles = 256;   // in every long job's count
constexpr int LongStopCycles  = 2500;  // stop edge to job done

// =============================================================================
// Descriptor
// =============================================================================

struct LongJob {
  uint8_t opcode    = OpModexp;
  bool in_big       = false;
  bool out_big      = false;
  bool prime        = false;  // clear for MODEXP_PUB
  int mod_bits      = 0;
  int exp_bits      = 0;
  uint64_t base     = 0;  // in0
  uint64_t modulus  = 0;  // in1
  uint64_t exponent = 0;  // in2
  uint64_t out      = 0;  // out0

  static LongJob from(const Descriptor& descriptor);
  int lm() const { return (mod_bits + 7) / 8; }
  int le() const { return (exp_bits + 7) / 8; }
  bool lengths_ok() const;
  std::string describe() const;
};

// bytes 4 to 7
void set_long_lengths(Descriptor& descriptor, int mod_bits, int exp_bits);

// =============================================================================
// Transfers
// =============================================================================

// whole 16-byte beats as [begin, end), split at 4 KiB
std::vector<std::pair<uint64_t, uint64_t>> long_bursts(uint64_t address, size_t length);

// strobed bytes of one store burst
std::pair<uint64_t, uint64_t> store_bytes(const std::pair<uint64_t, uint64_t>& burst, uint64_t address, size_t length);

// =============================================================================
// Arithmetic and checks
// =============================================================================

// e, or e + r*(m - 1) with PRIME
Bn long_exponent(const LongJob& job, const Bn& m, const Bn& e, uint64_t r);

// The model computes with GMP, so that the cases' own check with OpenSSL's
// BN_mod_exp does not share its arithmetic.
Bn gmp_powm(const Bn& b, const Bn& E, const Bn& m);
Bn gmp_next_prime(const Bn& start);

// first failed input check (4, 5 or 6), or 0
int long_input_check(const LongJob& job, const Bn& b, const Bn& m, const Bn& e, std::string& reason);

// Jobs of one class must take one record count. Every class also names the
// operand offsets modulo 16 and the operands that cross 4 KiB, because the
// rule leaves open whether a split burst may change the count.
std::string long_count_class(const LongJob& job, uint8_t status, int check, const Bn& e);

}  // namespace lzp
