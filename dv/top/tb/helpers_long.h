// =============================================================================
// helpers_long.h : operands, jobs and checks of the long-integer programs
// =============================================================================

#pragma once

#include <array>
#include <string>

#include "helpers.h"
#include "model/modexp.h"

namespace tb {

// The model's first stage and the memory model's 33-beat bursts, for a
// build that has the long-integer programs (interface specification,
// section 12). Every long-integer case calls it before it boots.
void long_path_on(Bench& bench);

// operand values from the bench's own random stream
Bn random_bits(Bench& bench, int bits);                         // below 2^bits
Bn random_modulus(Bench& bench, int bits);                      // odd, exactly bits bits
Bn random_prime(Bench& bench, int bits);                        // prime, exactly bits bits
Bn random_below(Bench& bench, const Bn& limit, bool nonzero);   // below limit
Bn random_exponent(Bench& bench, int bits, bool top_bit);       // below 2^bits
Bn power_of_two(int bit);
Bn word(uint64_t value);  // a small integer, without Bn's ambiguity for a literal 0
Bn minus(const Bn& a, uint64_t b);
Bn plus(const Bn& a, uint64_t b);

// Where an operand goes: at an offset from a 64-byte aligned address, or
// `below` bytes before a 4 KiB boundary, so that its burst is split.
struct Place {
  int offset = 0;
  bool across = false;
  int below = 0;
  static Place at(int offset) { return Place{offset, false, 0}; }
  static Place across_page(int below) { return Place{0, true, below}; }
};

// One long-integer job as the test gives it.
struct LongSpec {
  uint8_t opcode = lzp::OpModexp;
  uint8_t flags = 0;
  int mod_bits = 0;
  int exp_bits = 0;
  Bn b, m, e;
  std::array<Place, 4> place{};  // b (in0), m (in1), e (in2), out0
  bool m_prime = false;          // m is prime: with PRIME the result is also b^e mod m
  std::string what;              // the stimulus in a few words, for failures

  int lm() const { return (mod_bits + 7) / 8; }
  int le() const { return (exp_bits + 7) / 8; }
};

LongSpec modexp_spec(uint8_t opcode, uint8_t flags, int mod_bits, int exp_bits, const Bn& b, const Bn& m,
                     const Bn& e, const std::string& what);

// A job submitted, with the log positions the checks start from.
struct LongSubmitted {
  LongSpec spec;
  lzp::Descriptor desc;
  std::array<uint64_t, 4> address{};  // b, m, e, out
  size_t reads_from = 0;
  size_t writes_from = 0;
  size_t beats_from = 0;
  bool alone = true;  // no other job's operand traffic meanwhile
};

// Places the operands (out0 filled with 0xEE) and builds the descriptor;
// `edit` may change its other fields (it sees the operand addresses).
LongSubmitted place_long(Bench& bench, const LongSpec& spec,
                         const std::function<void(lzp::Descriptor&)>& edit = nullptr);

// place_long, then the descriptor written and its doorbell rung
LongSubmitted submit_long(Bench& bench, int ring, const LongSpec& spec,
                          const std::function<void(lzp::Descriptor&)>& edit = nullptr);

// The checks of a completed job beyond the bench's own (status, index, phase,
// result bytes): the result against OpenSSL's BN_mod_exp, the load and store
// bursts, the scrub in the count and the count of the job's class.
void check_long(Bench& bench, const LongSubmitted& job, const JobResult& result);

// submit, wait and check, with a wait limit from the job's lengths
JobResult run_long(Bench& bench, int ring, const LongSpec& spec,
                   const std::function<void(lzp::Descriptor&)>& edit = nullptr);

// A wait limit for a job: four times the product count of the architecture's
// plan at the lone-product time, plus 200,000 cycles (a hang guard only).
uint64_t long_wait_limit(const LongSpec& spec);
// raises the bench's watchdog to cover a wait of `limit` from now
void long_watchdog(Bench& bench, uint64_t limit);

// The record count of each class of section 12.11 seen so far in the case.
// A second job of a class with another count fails the case.
void count_book_check(Bench& bench, const std::string& cls, uint32_t cycles, const std::string& where);

// the operand loads of a submitted job are all in the read log
bool loads_issued(const Bench& bench, const LongSubmitted& job);
// no result-store burst of the job so far
bool nothing_stored(const Bench& bench, const LongSubmitted& job);
// waits for the loads and then `cycles` more, with no store meanwhile
void wait_into_products(Bench& bench, const LongSubmitted& job, uint64_t cycles, const std::string& what);

// a job's prediction replaced by a stop (ABORTED, BUS_ERROR, ENTROPY_ERROR):
// no result, entropy words not predicted, no count class
void expect_stop(lzp::Expected& expected, uint8_t status);

// The entropy word of one index, on the source and in the model. A word on
// offer must stay as it is until taken, so a test forces its words before
// the source offers them, as a rule at its start.
void force_entropy_word(Bench& bench, uint64_t index, uint64_t value);

// OpenSSL's b^E mod m
Bn openssl_mod_exp(const Bn& b, const Bn& E, const Bn& m);

// integer parsing of a plusarg, as the constant-count cases do
int long_plusarg(Bench& bench, const char* name, int fallback);

}  // namespace tb
