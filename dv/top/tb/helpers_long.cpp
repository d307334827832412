// =============================================================================
// helpers_long.cpp : long-integer operands, jobs and checks
// =============================================================================

#include "helpers_long.h"

#include <openssl/bn.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>

namespace tb {

namespace {

int clamp_length(int length) { return std::max(1, std::min(length, 512)); }

std::string job_name(const LongSubmitted& job) {
  return job.request.what.empty() ? lzp::LongJob::from(job.descriptor).describe() : job.request.what;
}

bool overlaps(uint64_t begin, uint64_t end, const std::pair<uint64_t, uint64_t>& range) {
  return begin < range.second && range.first < end;
}

std::string range_text(uint64_t begin, uint64_t end) { return "[" + hex(begin) + ", " + hex(end) + ")"; }

std::pair<uint64_t, uint64_t> write_burst(const WriteRecord& write) {
  return {write.aw_address, write.aw_address + 16ull * (write.aw_len + 1)};
}

// load and store bursts
struct Shapes {
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, 3> loads;
  std::vector<std::pair<uint64_t, uint64_t>> store;
};

Shapes shapes_of(const LongSubmitted& job) {
  Shapes shapes;
  int lm = clamp_length(job.request.lm());
  int le = clamp_length(job.request.le());
  shapes.loads[0] = lzp::long_bursts(job.address[0], lm);
  shapes.loads[1] = lzp::long_bursts(job.address[1], lm);
  shapes.loads[2] = lzp::long_bursts(job.address[2], le);
  shapes.store = lzp::long_bursts(job.address[3], lm);
  return shapes;
}

}  // namespace

// =============================================================================
// Setup and operands
// =============================================================================

void long_path_on(Bench& bench) {
  bench.model.long_path = true;
  bench.memory.max_job_beats = 33;
}

Bn random_bits(Bench& bench, int bits) {
  if (bits <= 0) return Bn();
  Bn value = random_bytes_scalar(bench, (bits + 7) / 8);
  BN_mask_bits(value.get(), bits);
  return value;
}

Bn random_modulus(Bench& bench, int bits) {
  Bn value = random_bits(bench, bits);
  BN_set_bit(value.get(), bits - 1);
  BN_set_bit(value.get(), 0);
  return value;
}

Bn random_prime(Bench& bench, int bits) {
  for (;;) {
    Bn start = random_modulus(bench, bits);
    BN_set_bit(start.get(), bits - 2);  // leaves room for the next prime
    Bn prime = lzp::gmp_next_prime(start);
    if (prime.bits() == bits) return prime;
  }
}

Bn random_below(Bench& bench, const Bn& limit, bool nonzero) {
  for (;;) {
    Bn value = random_bits(bench, limit.bits());
    if (value < limit && !(nonzero && value.is_zero())) return value;
  }
}

Bn random_exponent(Bench& bench, int bits, bool top_bit) {
  Bn value = random_bits(bench, bits);
  if (top_bit) BN_set_bit(value.get(), bits - 1);
  return value;
}

Bn power_of_two(int bit) {
  Bn value;
  BN_set_bit(value.get(), bit);
  return value;
}

Bn word(uint64_t value) { return Bn(value); }

Bn minus(const Bn& a, uint64_t b) {
  Bn value = a;
  BN_sub_word(value.get(), static_cast<BN_ULONG>(b));
  return value;
}

Bn plus(const Bn& a, uint64_t b) {
  Bn value = a;
  BN_add_word(value.get(), static_cast<BN_ULONG>(b));
  return value;
}

Bn openssl_mod_exp(const Bn& b, const Bn& E, const Bn& m) {
  BN_CTX* context = BN_CTX_new();
  Bn result;
  if (!BN_mod_exp(result.get(), b.get(), E.get(), m.get(), context)) fail("harness: BN_mod_exp failed");
  BN_CTX_free(context);
  return result;
}

int long_plusarg(Bench& bench, const char* name, int fallback) {
  std::string key = std::string(name) + "=";
  std::string match = bench.context->commandArgsPlusMatch(key.c_str());
  if (match.empty()) return fallback;
  return std::atoi(match.c_str() + key.size() + 1);
}

LongRequest long_request(uint8_t opcode, uint8_t flags, int mod_bits, int exp_bits, const Bn& b, const Bn& m,
                         const Bn& e, const std::string& what) {
  return LongRequest{opcode, flags, mod_bits, exp_bits, b, m, e, {}, false, what};
}

// =============================================================================
// Jobs
// =============================================================================

uint64_t long_wait_limit(const LongRequest& request) {
  int mod_bits = std::max(request.mod_bits, lzp::LongModBitsMin);
  mod_bits = std::min(mod_bits, lzp::LongModBitsMax);
  int exp_bits = std::max(1, std::min(request.exp_bits, mod_bits));
  uint64_t s = (mod_bits + 63) / 64;
  uint64_t n = (s + 3) / 4;
  uint64_t product = std::max<uint64_t>(2 * n, 8) * s + 25;
  uint64_t products;
  if (request.opcode == lzp::OpModexpPub) {
    products = 2ull * exp_bits + 8;
  } else {
    bool prime = request.flags & lzp::FlagPrime;
    uint64_t k = prime ? mod_bits + 64 : exp_bits;
    products = 5 * ((k + 3) / 4) + 18;
  }
  uint64_t doublings = (64 * s - mod_bits + 1 + s) * (2 * n + 6);
  return 4 * (products * product + doublings + 20ull * exp_bits) + 200000;
}

void long_watchdog(Bench& bench, uint64_t limit) {
  bench.cycle_limit = std::max<uint64_t>(bench.cycle_limit, bench.cycle() + limit + 200000);
}

LongSubmitted place_long(Bench& bench, const LongRequest& request, const DescriptorEdit& edit) {
  LongSubmitted job;
  job.request = request;
  bool in_big = request.flags & lzp::FlagInBig;
  int lengths[4] = {clamp_length(request.lm()), clamp_length(request.lm()), clamp_length(request.le()),
                    clamp_length(request.lm())};
  const Bn* values[3] = {&request.b, &request.m, &request.e};
  for (int k = 0; k < 4; ++k) {
    std::vector<uint8_t> bytes(lengths[k], 0xEE);
    if (k < 3) {
      if ((values[k]->bits() + 7) / 8 > lengths[k])
        fail("harness: operand " + std::to_string(k) + " of '" + request.what + "' does not fit in " +
             std::to_string(lengths[k]) + " bytes");
      bytes = values[k]->bytes(lengths[k], in_big);
    }
    const Place& place = request.place[k];
    if (place.across) {
      uint64_t region = bench.alloc(8192 + lengths[k]);
      job.address[k] = ((region >> 12) + 1) * 4096 - static_cast<uint64_t>(place.below);
    } else {
      job.address[k] = bench.alloc(lengths[k], place.offset);
    }
    bench.memory.write(job.address[k], bytes);
  }

  job.descriptor.opcode = request.opcode;
  job.descriptor.flags = request.flags;
  lzp::set_long_lengths(job.descriptor, request.mod_bits, request.exp_bits);
  for (int k = 0; k < 3; ++k) job.descriptor.in[k] = job.address[k];
  job.descriptor.out[0] = job.address[3];
  if (edit) edit(job.descriptor);
  job.reads_from = bench.memory.read_log.size();
  job.writes_from = bench.memory.write_log.size();
  job.beats_from = bench.memory.write_beats.size();
  return job;
}

LongSubmitted submit_long(Bench& bench, int ring, const LongRequest& request, const DescriptorEdit& edit) {
  LongSubmitted job = place_long(bench, request, edit);
  job.reads_from = bench.memory.read_log.size();
  job.writes_from = bench.memory.write_log.size();
  job.beats_from = bench.memory.write_beats.size();
  bench.submit(ring, job.descriptor);
  lzp::Expected& expected = bench.pending.back().expected;
  if (!request.what.empty()) expected.note = request.what + ": " + expected.note;
  return job;
}

JobResult run_long(Bench& bench, int ring, const LongRequest& request, const DescriptorEdit& edit) {
  uint64_t limit = long_wait_limit(request);
  long_watchdog(bench, limit);
  LongSubmitted job = submit_long(bench, ring, request, edit);
  JobResult result = bench.wait_job(ring, limit);
  check_long(bench, job, result);
  return result;
}

// =============================================================================
// Checks
// =============================================================================

void count_book_check(Bench& bench, const std::string& count_class, uint32_t cycles, const std::string& where) {
  static std::map<std::string, std::pair<uint32_t, std::string>> book;
  std::string key = count_class + ", read latency " + std::to_string(bench.memory.read_latency) + " write latency " +
                    std::to_string(bench.memory.write_latency);
  auto found = book.find(key);
  if (found == book.end()) {
    book[key] = {cycles, where};
    return;
  }
  if (found->second.first != cycles)
    fail("count rule of section 12.9: " + where + " took " + std::to_string(cycles) + " cycles, but " +
         found->second.second + " of the same class took " + std::to_string(found->second.first) + " (class: " + key +
         ")");
}

void check_long(Bench& bench, const LongSubmitted& job, const JobResult& result) {
  const lzp::Expected& expected = result.expected;
  const lzp::CompletionRecord& record = result.record;
  const LongRequest& request = job.request;
  lzp::LongJob long_job = lzp::LongJob::from(job.descriptor);
  std::string where = "'" + job_name(job) + "'";
  uint8_t status = record.status;
  if (bench.verbose)
    std::printf("  long job %-60s %-16s record %9u port %9llu\n", job_name(job).substr(0, 60).c_str(),
                lzp::status_name(status), record.cycles, static_cast<unsigned long long>(result.port_cycles()));

  // scrub in the count
  bool executed = status != lzp::StBadOpcode && status != lzp::StLengthError && status != lzp::StDescError &&
                  !(status == lzp::StAborted && record.cycles == 0);
  if (executed && record.cycles < static_cast<uint32_t>(lzp::LongScrubCycles))
    fail(where + " ended " + lzp::status_name(status) + " after " + std::to_string(record.cycles) +
         " cycles, below the 256 cycles of the scrub that every long job's count includes");

  // result against OpenSSL
  if (status == lzp::StOk) {
    Bn exponent = lzp::long_exponent(long_job, request.m, request.e, expected.blinding);
    Bn reference = openssl_mod_exp(request.b, exponent, request.m);
    if (!(reference == expected.result.x)) fail("harness: model (GMP) and OpenSSL disagree on " + where);
    if (long_job.prime && request.m_prime && !(openssl_mod_exp(request.b, request.e, request.m) == reference))
      fail("harness: b^(e + r(m-1)) differs from b^e for a prime m in " + where);
    auto raw = bench.memory.read(job.address[3], request.lm());
    Bn seen = Bn::from_bytes(raw.data(), raw.size(), long_job.out_big);
    if (!(seen == reference)) fail(where + ": result differs from OpenSSL's BN_mod_exp");
  }

  // load bursts and order
  Shapes shapes = shapes_of(job);
  bool load_error = false;
  for (const auto& operand : shapes.loads)
    for (const auto& burst : operand)
      if (bench.memory.response_for(burst.first, burst.second, false) >= lzp::RespSlvErr) load_error = true;
  bool refused_early = status == lzp::StBadOpcode || status == lzp::StLengthError || status == lzp::StDescError;
  bool complete_loads = status == lzp::StOk || status == lzp::StOperandInvalid || status == lzp::StEntropyError ||
                        (status == lzp::StBusError && !load_error);
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, 3> seen_loads;
  int last_operand = 0;
  for (size_t i = job.reads_from; i < bench.memory.read_log.size(); ++i) {
    const ReadRecord& read = bench.memory.read_log[i];
    if (read.id != 1) continue;
    int operand = -1;
    for (int k = 0; k < 3 && operand < 0; ++k)
      for (const auto& burst : shapes.loads[k])
        if (overlaps(read.begin, read.end, burst)) operand = k;
    if (operand < 0) {
      if (job.alone && !refused_early)
        fail(where + ": operand load " + range_text(read.begin, read.end) + " outside b, m and e");
      continue;
    }
    if (refused_early)
      fail(where + " ended " + lzp::status_name(status) + " but loaded " + range_text(read.begin, read.end) +
           " (checks 1 and 2 read the descriptor only)");
    if (operand < last_operand)
      fail(where + ": a load of " + "bme"[operand] + std::string(" after a load of ") + "bme"[last_operand] +
           " (loads go in the order in0, in1, in2)");
    last_operand = operand;
    seen_loads[operand].emplace_back(read.begin, read.end);
  }
  for (int k = 0; k < 3 && !refused_early; ++k) {
    auto seen = seen_loads[k];
    auto want = shapes.loads[k];
    std::sort(seen.begin(), seen.end());
    std::string what = std::string(1, "bme"[k]);
    for (const auto& burst : seen)
      if (std::find(want.begin(), want.end(), burst) == want.end())
        fail(where + ": load of " + what + " as " + range_text(burst.first, burst.second) + ", expected bursts " +
             range_text(want.front().first, want.front().second) +
             (want.size() > 1 ? " and " + range_text(want.back().first, want.back().second) : ""));
    if (std::adjacent_find(seen.begin(), seen.end()) != seen.end()) fail(where + ": " + what + " loaded twice");
    if (complete_loads && seen.size() != want.size())
      fail(where + ": " + std::to_string(seen.size()) + " load bursts of " + what + ", expected " +
           std::to_string(want.size()));
  }

  // store bursts and strobes
  std::vector<size_t> stores;
  for (size_t i = job.writes_from; i < bench.memory.write_log.size(); ++i) {
    const WriteRecord& write = bench.memory.write_log[i];
    if (write.id != 2) continue;
    bool ours = false;
    for (const auto& burst : shapes.store) ours |= overlaps(write_burst(write).first, write_burst(write).second, burst);
    if (ours || job.alone) stores.push_back(i);
  }
  bool may_store = status == lzp::StOk || (status == lzp::StBusError && !load_error);
  if (!may_store && !stores.empty())
    fail(where + " ended " + lzp::status_name(status) + " but issued a result store at " +
         hex(bench.memory.write_log[stores.front()].aw_address));
  std::vector<std::pair<uint64_t, uint64_t>> seen_stores;
  for (size_t i : stores) {
    const WriteRecord& write = bench.memory.write_log[i];
    std::pair<uint64_t, uint64_t> burst = write_burst(write);
    if (std::find(shapes.store.begin(), shapes.store.end(), burst) == shapes.store.end())
      fail(
          where + ": result store burst " + range_text(burst.first, burst.second) + ", expected " +
          range_text(shapes.store.front().first, shapes.store.front().second) +
          (shapes.store.size() > 1 ? " and " + range_text(shapes.store.back().first, shapes.store.back().second) : ""));
    auto bytes = lzp::store_bytes(burst, job.address[3], request.lm());
    if (status == lzp::StOk && (write.begin != bytes.first || write.end != bytes.second))
      fail(where + ": result store " + range_text(burst.first, burst.second) + " strobes " +
           range_text(write.begin, write.end) + ", expected " + range_text(bytes.first, bytes.second));
    seen_stores.push_back(burst);
  }
  std::sort(seen_stores.begin(), seen_stores.end());
  if (std::adjacent_find(seen_stores.begin(), seen_stores.end()) != seen_stores.end())
    fail(where + ": a result store burst issued twice");
  if (status == lzp::StOk && seen_stores.size() != shapes.store.size())
    fail(where + ": " + std::to_string(seen_stores.size()) + " result store bursts, expected " +
         std::to_string(shapes.store.size()));

  // W beat strobes
  if (status == lzp::StOk && job.alone) {
    std::vector<const WriteBeat*> beats;
    for (size_t i = job.beats_from; i < bench.memory.write_beats.size(); ++i)
      if (bench.memory.write_beats[i].id == 2) beats.push_back(&bench.memory.write_beats[i]);
    size_t next = 0;
    for (size_t i : stores) {
      const WriteRecord& write = bench.memory.write_log[i];
      auto bytes = lzp::store_bytes(write_burst(write), job.address[3], request.lm());
      for (int beat = 0; beat <= write.aw_len; ++beat, ++next) {
        if (next >= beats.size()) fail(where + ": fewer W beats than the store's AWLEN gives");
        uint16_t strobe = result_strobe(write.aw_address + 16ull * beat, bytes);
        if (beats[next]->strobe != strobe)
          fail(where + ": W beat " + std::to_string(beat) + " of the store at " + hex(write.aw_address) +
               " has WSTRB " + hex(beats[next]->strobe) + ", expected " + hex(strobe));
      }
    }
  }

  // count class
  if (!expected.count_class.empty() && status == expected.status)
    count_book_check(bench, expected.count_class, record.cycles, where);
}

uint16_t result_strobe(uint64_t beat_address, const std::pair<uint64_t, uint64_t>& bytes) {
  uint16_t strobe = 0;
  for (int lane = 0; lane < 16; ++lane)
    if (beat_address + lane >= bytes.first && beat_address + lane < bytes.second)
      strobe |= static_cast<uint16_t>(1u << lane);
  return strobe;
}

void check_partial_result(const Bench& bench, const LongRequest& request, uint64_t out, uint64_t blinding) {
  lzp::LongJob shape;
  shape.prime = request.opcode == lzp::OpModexp && (request.flags & lzp::FlagPrime);
  Bn value = openssl_mod_exp(request.b, lzp::long_exponent(shape, request.m, request.e, blinding), request.m);
  auto want = value.bytes(request.lm(), request.flags & lzp::FlagOutBig);
  auto seen = bench.memory.read(out, request.lm());
  for (int i = 0; i < request.lm(); ++i)
    if (seen[i] != 0xEE && seen[i] != want[i])
      fail("'" + request.what + "': result byte " + std::to_string(i) + " is " + hex(seen[i]) +
           ", neither its old value 0xee nor the result byte " + hex(want[i]));
}

// =============================================================================
// Bus errors on one beat or one burst
// =============================================================================

void check_drained(const Bench& bench, const LongSubmitted& job, const WriteRecord& record) {
  std::string where = "'" + job_name(job) + "'";
  std::string presented = " when the record write was presented in cycle " + std::to_string(record.present_cycle);
  for (size_t i = job.reads_from; i < bench.memory.read_log.size(); ++i) {
    const ReadRecord& read = bench.memory.read_log[i];
    if (!is_load_of(job, read)) continue;
    if (read.last_cycle == 0 || read.last_cycle >= record.present_cycle)
      fail(where + ": load " + range_text(read.begin, read.end) +
           (read.last_cycle ? " took its last R beat in cycle " + std::to_string(read.last_cycle)
                            : " had not taken its last R beat") +
           presented + " (every transaction of the job responds before its record)");
  }
  Shapes shapes = shapes_of(job);
  for (size_t i = job.writes_from; i < bench.memory.write_log.size(); ++i) {
    const WriteRecord& write = bench.memory.write_log[i];
    if (write.id != 2) continue;
    bool ours = job.alone;
    for (const auto& burst : shapes.store) ours |= overlaps(write_burst(write).first, write_burst(write).second, burst);
    if (!ours) continue;
    if (!write.responded || write.response_cycle >= record.present_cycle)
      fail(where + ": result store at " + hex(write.aw_address) +
           (write.responded ? " got its B response in cycle " + std::to_string(write.response_cycle)
                            : " had no B response") +
           presented + " (every transaction of the job responds before its record)");
  }
}

int check_stopped_store(const Bench& bench, const LongSubmitted& job) {
  std::string where = "'" + job_name(job) + "'";
  std::vector<const WriteRecord*> stores;
  uint64_t error_cycle = UINT64_MAX;
  for (size_t i = job.writes_from; i < bench.memory.write_log.size(); ++i) {
    const WriteRecord& write = bench.memory.write_log[i];
    if (write.id != 2) continue;
    stores.push_back(&write);
    if (write.responded && write.response >= lzp::RespSlvErr) error_cycle = std::min(error_cycle, write.response_cycle);
  }
  std::vector<const WriteBeat*> beats;
  for (size_t i = job.beats_from; i < bench.memory.write_beats.size(); ++i) {
    const WriteBeat& beat = bench.memory.write_beats[i];
    if (beat.id == 2) beats.push_back(&beat);
    if (beat.id < 0) fail(where + ": a W beat in cycle " + std::to_string(beat.accept_cycle) + " with no AW for it");
  }

  size_t next = 0;
  int late = 0;
  for (const WriteRecord* write : stores) {
    auto bytes = lzp::store_bytes(write_burst(*write), job.address[3], job.request.lm());
    for (int beat = 0; beat <= write->aw_len; ++beat, ++next) {
      if (next >= beats.size()) fail(where + ": fewer W beats than the stores' AWLEN give");
      uint64_t address = write->aw_address + 16ull * beat;
      uint16_t allowed = bytes.first < bytes.second ? result_strobe(address, bytes) : 0;
      uint16_t strobe = beats[next]->strobe;
      bool after = beats[next]->present_cycle > error_cycle;
      late += after;
      if (strobe & ~allowed)
        fail(where + ": W beat at " + hex(address) + " has WSTRB " + hex(strobe) + ", outside the result strobes " +
             hex(allowed) + (after ? " after" : " before") + " the store error");
      if (!after && strobe != allowed)
        fail(where + ": W beat at " + hex(address) + ", presented before the store error, has WSTRB " + hex(strobe) +
             ", expected " + hex(allowed));
    }
  }
  if (next != beats.size())
    fail(where + ": " + std::to_string(beats.size()) + " W beats of ID 2, the stores' AWLEN give " +
         std::to_string(next));
  return late;
}

// =============================================================================
// Stops and entropy
// =============================================================================

bool is_load_of(const LongSubmitted& job, const ReadRecord& read) {
  if (read.id != 1) return false;
  for (const auto& operand : shapes_of(job).loads)
    for (const auto& burst : operand)
      if (overlaps(read.begin, read.end, burst)) return true;
  return false;
}

bool loads_issued(const Bench& bench, const LongSubmitted& job) {
  Shapes shapes = shapes_of(job);
  size_t wanted = 0, seen = 0;
  for (const auto& operand : shapes.loads) {
    wanted += operand.size();
    for (const auto& burst : operand)
      for (size_t i = job.reads_from; i < bench.memory.read_log.size(); ++i) {
        const ReadRecord& read = bench.memory.read_log[i];
        if (read.id == 1 && read.begin == burst.first && read.end == burst.second) {
          ++seen;
          break;
        }
      }
  }
  return seen == wanted;
}

bool nothing_stored(const Bench& bench, const LongSubmitted& job) {
  Shapes shapes = shapes_of(job);
  for (size_t i = job.writes_from; i < bench.memory.write_log.size(); ++i) {
    const WriteRecord& write = bench.memory.write_log[i];
    if (write.id != 2) continue;
    for (const auto& burst : shapes.store)
      if (overlaps(write_burst(write).first, write_burst(write).second, burst)) return false;
  }
  return true;
}

void wait_into_products(Bench& bench, const LongSubmitted& job, uint64_t cycles, const std::string& what) {
  bench.wait_until([&] { return loads_issued(bench, job); }, 20000,
                   "the operand loads of " + job_name(job) + " (" + what + ")");
  for (uint64_t waited = 0; waited < cycles; waited += 100) {
    bench.step(100);
    if (!nothing_stored(bench, job))
      fail("harness: " + job_name(job) + " reached its result store within " + std::to_string(waited + 100) +
           " cycles of its loads, before " + what);
  }
}

void expect_stop(lzp::Expected& expected, uint8_t status) {
  expected.status = status;
  expected.writes.clear();
  expected.entropy_words = -1;
  expected.count_class.clear();
}

void force_entropy_word(Bench& bench, uint64_t index, uint64_t value) {
  if (index < bench.entropy.consumed || (index == bench.entropy.consumed && bench.entropy.offering()))
    fail("harness: entropy word " + std::to_string(index) + " forced after the source offered it");
  bench.entropy.stream().force(index, value);
  bench.model.entropy.force(index, value);
}

}  // namespace tb
