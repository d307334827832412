// =============================================================================
// helpers_long.h : long-integer operands, jobs and checks
// =============================================================================

#pragma once

#include <array>
#include <string>

#include "helpers.h"
#include "model/modexp.h"

namespace tb {

// =============================================================================
// Setup and operands
// =============================================================================

// Every long-integer case calls this before it boots, because the model
// refuses the long opcodes and the memory takes 6-beat bursts by default.
void long_path_on(Bench& bench);
int long_plusarg(Bench& bench, const char* name, int fallback);

// operand values
Bn random_bits(Bench& bench, int bits);     // below 2^bits
Bn random_modulus(Bench& bench, int bits);  // odd, top bit set
Bn random_prime(Bench& bench, int bits);    // top bit set
Bn random_below(Bench& bench, const Bn& limit, bool nonzero);
Bn random_exponent(Bench& bench, int bits, bool top_bit);
Bn power_of_two(int bit);
Bn word(uint64_t value);  // Bn(0) is ambiguous for a literal
Bn minus(const Bn& a, uint64_t b);
Bn plus(const Bn& a, uint64_t b);
Bn openssl_mod_exp(const Bn& b, const Bn& E, const Bn& m);

// operand placement
struct Place {
  int offset  = 0;      // from a 64-byte aligned address
  bool across = false;  // placed against a 4 KiB boundary
  int below   = 0;      // bytes before that boundary, negative after it
  static Place at(int offset) { return Place{offset, false, 0}; }
  static Place across_page(int below) { return Place{0, true, below}; }
  static Place page_start(int offset) { return Place{0, true, -offset}; }
};

// =============================================================================
// Jobs
// =============================================================================

struct LongRequest {
  uint8_t opcode = lzp::OpModexp;
  uint8_t flags  = 0;
  int mod_bits   = 0;
  int exp_bits   = 0;
  Bn b, m, e;
  std::array<Place, 4> place{};  // b, m, e, out0
  bool m_prime = false;          // the result must also equal b^e mod m
  std::string what;              // stimulus, for failure messages

  int lm() const { return (mod_bits + 7) / 8; }
  int le() const { return (exp_bits + 7) / 8; }
};

LongRequest long_request(uint8_t opcode, uint8_t flags, int mod_bits, int exp_bits, const Bn& b, const Bn& m,
                         const Bn& e, const std::string& what);

struct LongSubmitted {
  LongRequest request;
  lzp::Descriptor descriptor;
  std::array<uint64_t, 4> address{};  // b, m, e, out0
  size_t reads_from  = 0;
  size_t writes_from = 0;
  size_t beats_from  = 0;
  bool alone         = true;  // no other job's traffic meanwhile
};

using DescriptorEdit = std::function<void(lzp::Descriptor&)>;

// The edit runs after the operands are placed, so it sees their addresses.
// The result area is filled with 0xEE.
LongSubmitted place_long(Bench& bench, const LongRequest& request, const DescriptorEdit& edit = nullptr);
LongSubmitted submit_long(Bench& bench, int ring, const LongRequest& request, const DescriptorEdit& edit = nullptr);
JobResult run_long(Bench& bench, int ring, const LongRequest& request, const DescriptorEdit& edit = nullptr);

// The limit is four times the planned product count at the lone-product
// time, plus 200,000 cycles. It only guards against a hang.
uint64_t long_wait_limit(const LongRequest& request);
void long_watchdog(Bench& bench, uint64_t limit);

// =============================================================================
// Checks
// =============================================================================

void check_long(Bench& bench, const LongSubmitted& job, const JobResult& result);

// A second job of one class with another record count fails the case.
void count_book_check(Bench& bench, const std::string& count_class, uint32_t cycles, const std::string& where);

uint16_t result_strobe(uint64_t beat_address, const std::pair<uint64_t, uint64_t>& bytes);

// every byte of out0 either 0xEE or the result byte
void check_partial_result(const Bench& bench, const LongRequest& request, uint64_t out, uint64_t blinding);

// =============================================================================
// Bus errors on one beat or one burst
// =============================================================================

// Every load and store of the job has its last R beat or its B response
// before the record write is first presented.
void check_drained(const Bench& bench, const LongSubmitted& job, const WriteRecord& record);

// W beats of a job that a store error stopped. A beat presented up to the
// first error response carries the result strobes of its beat, and a later
// one no strobe outside them. Returns the count of the later beats.
int check_stopped_store(const Bench& bench, const LongSubmitted& job);

// =============================================================================
// Stops and entropy
// =============================================================================

bool is_load_of(const LongSubmitted& job, const ReadRecord& read);
bool loads_issued(const Bench& bench, const LongSubmitted& job);
bool nothing_stored(const Bench& bench, const LongSubmitted& job);
void wait_into_products(Bench& bench, const LongSubmitted& job, uint64_t cycles, const std::string& what);

// no result, no count class, entropy words not predicted
void expect_stop(lzp::Expected& expected, uint8_t status);

// A word on offer must not change until it is taken, so a case forces its
// words at its start, before the source offers any of them.
void force_entropy_word(Bench& bench, uint64_t index, uint64_t value);

}  // namespace tb
