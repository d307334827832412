// =============================================================================
// modexp.cpp : reference model of MODEXP_PUB and MODEXP
// =============================================================================

#include "modexp.h"

#include <gmp.h>
#include <openssl/bn.h>

#include <algorithm>
#include <cstdio>

namespace lzp {

namespace {

// BIGNUM and mpz_t conversion
void to_mpz(mpz_t out, const Bn& value) {
  int length = (value.bits() + 7) / 8;
  if (length == 0) {
    mpz_set_ui(out, 0);
    return;
  }
  auto bytes = value.bytes(static_cast<size_t>(length), true);
  mpz_import(out, bytes.size(), 1, 1, 1, 0, bytes.data());
}

Bn from_mpz(const mpz_t value) {
  size_t count = 0;
  size_t length = (mpz_sizeinbase(value, 2) + 7) / 8;
  std::vector<uint8_t> bytes(length ? length : 1, 0);
  mpz_export(bytes.data(), &count, 1, 1, 1, 0, value);
  return Bn::from_bytes(bytes.data(), count, true);
}

bool crosses(uint64_t address, size_t length) { return long_bursts(address, length).size() > 1; }

}  // namespace

// =============================================================================
// Descriptor
// =============================================================================

LongJob LongJob::from(const Descriptor& descriptor) {
  LongJob job;
  job.opcode = descriptor.opcode;
  job.in_big = descriptor.flags & FlagInBig;
  job.out_big = descriptor.flags & FlagOutBig;
  job.prime = descriptor.opcode == OpModexp && (descriptor.flags & FlagPrime);
  job.mod_bits = descriptor.reserved[0] | descriptor.reserved[1] << 8;
  job.exp_bits = descriptor.reserved[2] | descriptor.reserved[3] << 8;
  job.base = descriptor.in[0];
  job.modulus = descriptor.in[1];
  job.exponent = descriptor.in[2];
  job.out = descriptor.out[0];
  return job;
}

bool LongJob::lengths_ok() const {
  return mod_bits >= LongModBitsMin && mod_bits <= LongModBitsMax && exp_bits >= 1 && exp_bits <= mod_bits;
}

std::string LongJob::describe() const {
  char text[256];
  std::snprintf(text, sizeof text, "%s%s mod_bits %d exp_bits %d, in %s, out %s, b/m/e/out at +%d/+%d/+%d/+%d",
                opcode == OpModexpPub ? "MODEXP_PUB" : "MODEXP", prime ? " PRIME" : "", mod_bits, exp_bits,
                in_big ? "BE" : "LE", out_big ? "BE" : "LE", static_cast<int>(base % 16),
                static_cast<int>(modulus % 16), static_cast<int>(exponent % 16), static_cast<int>(out % 16));
  std::string result = text;
  if (lengths_ok()) {
    std::string crossing;
    if (crosses(base, lm())) crossing += " b";
    if (crosses(modulus, lm())) crossing += " m";
    if (crosses(exponent, le())) crossing += " e";
    if (crosses(out, lm())) crossing += " out";
    if (!crossing.empty()) result += ", across 4 KiB:" + crossing;
  }
  return result;
}

void set_long_lengths(Descriptor& descriptor, int mod_bits, int exp_bits) {
  descriptor.reserved[0] = static_cast<uint8_t>(mod_bits);
  descriptor.reserved[1] = static_cast<uint8_t>(mod_bits >> 8);
  descriptor.reserved[2] = static_cast<uint8_t>(exp_bits);
  descriptor.reserved[3] = static_cast<uint8_t>(exp_bits >> 8);
}

// =============================================================================
// Transfers
// =============================================================================

std::vector<std::pair<uint64_t, uint64_t>> long_bursts(uint64_t address, size_t length) {
  uint64_t begin = address & ~15ull;
  uint64_t end = (address + length + 15) & ~15ull;
  if ((begin >> 12) == ((end - 1) >> 12)) return {{begin, end}};
  uint64_t boundary = ((begin >> 12) + 1) << 12;
  return {{begin, boundary}, {boundary, end}};
}

std::pair<uint64_t, uint64_t> store_bytes(const std::pair<uint64_t, uint64_t>& burst, uint64_t address, size_t length) {
  return {std::max(burst.first, address), std::min(burst.second, address + length)};
}

// =============================================================================
// Arithmetic
// =============================================================================

Bn long_exponent(const LongJob& job, const Bn& m, const Bn& e, uint64_t r) {
  if (!job.prime) return e;
  Bn exponent, m_minus_one;
  BN_sub(m_minus_one.get(), m.get(), BN_value_one());
  BN_copy(exponent.get(), m_minus_one.get());
  BN_mul_word(exponent.get(), static_cast<BN_ULONG>(r));
  BN_add(exponent.get(), exponent.get(), e.get());
  return exponent;
}

Bn gmp_powm(const Bn& b, const Bn& E, const Bn& m) {
  mpz_t base, exponent, modulus, result;
  mpz_inits(base, exponent, modulus, result, nullptr);
  to_mpz(base, b);
  to_mpz(exponent, E);
  to_mpz(modulus, m);
  // mpz_powm gives 0^0 = 1 for every modulus above 1
  mpz_powm(result, base, exponent, modulus);
  Bn value = from_mpz(result);
  mpz_clears(base, exponent, modulus, result, nullptr);
  return value;
}

Bn gmp_next_prime(const Bn& start) {
  mpz_t value;
  mpz_init(value);
  to_mpz(value, start);
  if (mpz_probab_prime_p(value, 40) == 0) mpz_nextprime(value, value);
  Bn prime = from_mpz(value);
  mpz_clear(value);
  return prime;
}

// =============================================================================
// Checks and count classes
// =============================================================================

int long_input_check(const LongJob& job, const Bn& b, const Bn& m, const Bn& e, std::string& reason) {
  // modulus
  if (!BN_is_odd(m.get())) {
    reason = "modulus even";
    return 4;
  }
  if (m.bits() < job.mod_bits) {
    reason = "modulus top bit below bit mod_bits - 1";
    return 4;
  }
  if (m.bits() > job.mod_bits) {
    reason = "modulus not below 2^mod_bits";
    return 4;
  }
  // base
  if (!(b < m)) {
    reason = "base not below the modulus";
    return 5;
  }
  if (job.prime && b.is_zero()) {
    reason = "base zero with PRIME set";
    return 5;
  }
  // exponent
  if (e.bits() > job.exp_bits) {
    reason = "exponent not below 2^exp_bits";
    return 6;
  }
  return 0;
}

std::string long_count_class(const LongJob& job, uint8_t status, int check, const Bn& e) {
  char text[256];
  std::string where = " offsets " + std::to_string(job.base % 16) + "/" + std::to_string(job.modulus % 16) + "/" +
                      std::to_string(job.exponent % 16) + "/" + std::to_string(job.out % 16) + " crossing " +
                      std::to_string(crosses(job.base, job.lm())) + std::to_string(crosses(job.modulus, job.lm())) +
                      std::to_string(crosses(job.exponent, job.le())) + std::to_string(crosses(job.out, job.lm()));
  const char* name = job.opcode == OpModexpPub ? "MODEXP_PUB" : job.prime ? "MODEXP PRIME" : "MODEXP";
  if (status == StOperandInvalid) {
    std::snprintf(text, sizeof text, "%s mod_bits %d exp_bits %d refused at check %d", name, job.mod_bits, job.exp_bits,
                  check);
    return text + where;
  }
  if (status != StOk) return "";
  if (job.opcode == OpModexpPub) {
    int ones = 0;
    for (int i = 0; i < e.bits(); ++i) ones += e.bit(i);
    std::snprintf(text, sizeof text, "%s mod_bits %d exp_bits %d, e of %d bits with %d set", name, job.mod_bits,
                  job.exp_bits, e.bits(), ones);
    return text + where;
  }
  std::snprintf(text, sizeof text, "%s mod_bits %d exp_bits %d", name, job.mod_bits, job.exp_bits);
  return text + where;
}

// =============================================================================
// The programs
// =============================================================================

Expected Model::modexp(int ring, const Descriptor& descriptor, const MemoryReader& read) {
  (void)ring;
  Expected expected;
  LongJob job = LongJob::from(descriptor);
  expected.note = job.describe();
  expected.entropy_words = 0;

  // lengths
  if (!job.lengths_ok()) {
    expected.status = StLengthError;
    expected.cycles = 0;
    expected.note += "; lengths outside 256 <= mod_bits <= 4096, 1 <= exp_bits <= mod_bits";
    return expected;
  }

  // operand loads
  const struct {
    const char* name;
    uint64_t address;
    int length;
  } loads[] = {
      {"b (in0)", job.base, job.lm()}, {"m (in1)", job.modulus, job.lm()}, {"e (in2)", job.exponent, job.le()}};
  for (const auto& load : loads)
    for (const auto& burst : long_bursts(load.address, load.length)) {
      int response = bus_response ? bus_response(burst.first, burst.second, false) : RespOkay;
      if (response >= RespSlvErr) {
        expected.status = StBusError;
        expected.note +=
            std::string("; load of ") + load.name + " answered " + (response == RespSlvErr ? "SLVERR" : "DECERR");
        return expected;
      }
    }

  auto raw_b = read(job.base, job.lm());
  auto raw_m = read(job.modulus, job.lm());
  auto raw_e = read(job.exponent, job.le());
  Bn b = Bn::from_bytes(raw_b.data(), raw_b.size(), job.in_big);
  Bn m = Bn::from_bytes(raw_m.data(), raw_m.size(), job.in_big);
  Bn e = Bn::from_bytes(raw_e.data(), raw_e.size(), job.in_big);

  // input checks
  std::string reason;
  int check = long_input_check(job, b, m, e, reason);
  if (check) {
    expected.status = StOperandInvalid;
    expected.note += "; " + reason + " (check " + std::to_string(check) + ")";
    expected.count_class = long_count_class(job, expected.status, check, e);
    return expected;
  }

  // blinding draw
  uint64_t r = 0;
  if (job.prime) {
    r = entropy.word(entropy_used);
    entropy_used += 1;
    expected.entropy_words = 1;
    expected.blinded = true;
    expected.blinding = r;
  }
  Bn result = gmp_powm(b, long_exponent(job, m, e, r), m);
  expected.result = Point::at(result, Bn());

  // result store
  expected.write_ranges.emplace_back(job.out, job.out + job.lm());
  for (const auto& burst : long_bursts(job.out, job.lm())) {
    auto bytes = store_bytes(burst, job.out, job.lm());
    int response = bus_response ? bus_response(bytes.first, bytes.second, true) : RespOkay;
    if (response >= RespSlvErr) {
      expected.status = StBusError;
      expected.note += std::string("; result store answered ") + (response == RespSlvErr ? "SLVERR" : "DECERR");
      return expected;
    }
  }
  expected.status = StOk;
  expected.writes.emplace_back(job.out, result.bytes(job.lm(), job.out_big));
  expected.count_class = long_count_class(job, expected.status, 0, e);
  return expected;
}

}  // namespace lzp
