// =============================================================================
// tests_rsa.cpp : cases of RSA_PRIV and RSA_CRT
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <map>

#include "helpers_key.h"
#include "tests.h"

namespace tb {

namespace {

using lzp::FlagInBig;
using lzp::FlagKeyInSlot;
using lzp::FlagOutBig;

constexpr int Ring = 0;
constexpr int Slot = 8;

void rsa_boot(Bench& bench) {
  long_path_on(bench);
  bench.model.key_programs = 0x0F;
  boot(bench);
  bench.setup_ring(Ring);
}

std::string shape(const lzp::RsaKey& key, bool crt) {
  return std::string(crt ? "RSA_CRT " : "RSA_PRIV ") + std::to_string(key.n_bits()) + " (p " +
         std::to_string(key.p_bits()) + ", q " + std::to_string(key.q_bits()) + ")";
}

RsaRequest request_for(Bench& bench, const lzp::RsaKey& key, bool crt, bool in_slot, const std::string& what) {
  RsaRequest request;
  request.key = key;
  request.crt = crt;
  request.in_slot = in_slot;
  request.ring = Ring;
  request.slot = Slot;
  request.input = random_below(bench, key.n, false);
  request.what = shape(key, crt) + (in_slot ? " from a span" : " from memory") + (what.empty() ? "" : ", " + what);
  return request;
}

void expect_ok(const RsaRun& run, const std::string& what) {
  if (run.result.record.status != lzp::StOk)
    fail(what + ": " + lzp::status_name(run.result.record.status) + " where OK was expected");
}

// Key from a span loaded by each route, then from memory, with the byte-order
// flags and operand offsets varied.
void rsa_pair(Bench& bench, const lzp::RsaKey& key, bool crt) {
  static const KeyRoute routes[] = {KeyRoute::Window, KeyRoute::SecurePort, KeyRoute::Mixed};
  static const uint8_t orders[] = {0, FlagInBig | FlagOutBig, FlagInBig, FlagOutBig};
  int job = 0;
  for (bool in_slot : {true, false}) {
    RsaRequest request = request_for(bench, key, crt, in_slot, "");
    request.route = routes[bench.random.below(3)];
    request.flags = orders[bench.random.below(4)];
    request.offsets = {static_cast<int>(bench.random.below(16)), static_cast<int>(bench.random.below(16)),
                       static_cast<int>(bench.random.below(16))};
    request.what += " flags " + std::to_string(request.flags) + " job " + std::to_string(job++);
    expect_ok(run_rsa(bench, request), request.what);
  }
}

// the slots of a span after a FAULT: zeroized where the ring may write
void expect_span_zeroized(Bench& bench, int first, int span, const std::string& what) {
  for (int i = 0; i < span; ++i)
    if (bench.model.slots[first + i].state != lzp::SlotState::Scrubbing)
      fail("harness: model left span slot " + std::to_string(first + i) + " of '" + what + "' unzeroized");
  bench.check_slot_registers(what + ", after the FAULT");
  for (int i = 0; i < span; ++i) bench.wait_slot_scrubbed(first + i);
  bench.check_slot_registers(what + ", after the scrub");
}

void expect_untouched(Bench& bench, uint64_t out, int length, const std::string& what) {
  auto seen = bench.memory.read(out, static_cast<size_t>(length));
  if (std::any_of(seen.begin(), seen.end(), [](uint8_t byte) { return byte != 0xEE; }))
    fail(what + ": result area written");
}

// FAULT from a key whose d (or dp and dq) is off by one: nothing stored, the
// span zeroized, and from memory nothing zeroized.
void rsa_inconsistent(Bench& bench, int bits, bool crt) {
  rsa_boot(bench);
  lzp::RsaKey bad = rsa_key_inconsistent(bench, rsa_key(bench, bits));
  int length = crt ? lzp::rsa_crt_bytes(bad.p_bits(), bad.q_bits()) : lzp::rsa_priv_bytes(bad.n_bits());
  int span = lzp::rsa_image(bad, crt, Slot).span();
  for (bool in_slot : {true, false}) {
    RsaRequest request = request_for(bench, bad, crt, in_slot, "inconsistent d");
    // a helper slot of the ring beside the span, which the FAULT leaves alone
    bench.key_window(Ring, Slot + span, random_bits(bench, 200), lzp::KeyMeta::ec(0));
    RsaRun run = run_rsa(bench, request);
    if (run.result.record.status != lzp::StFault)
      fail(request.what + ": " + lzp::status_name(run.result.record.status) + " where FAULT was expected");
    expect_untouched(bench, run.out, length, request.what);
    if (in_slot) expect_span_zeroized(bench, Slot, span, request.what);
    bench.check_slot_registers(request.what);
    if (bench.model.slots[Slot + span].state != lzp::SlotState::Valid)
      fail("harness: the model zeroized a slot outside the span");
  }
}

// KEY_ERROR for a header or component outside its limits, from a span and
// from memory, and OPERAND_INVALID for an input not below n.
struct BadKey {
  const char* what;
  bool crt;
  uint8_t status;
  std::function<void(std::vector<uint8_t>& bits, int& span)> edit;
};

void put16(std::vector<uint8_t>& bits, int offset, int value) {
  bits[offset] = static_cast<uint8_t>(value);
  bits[offset + 1] = static_cast<uint8_t>(value >> 8);
}

// component c of an image in K words, replaced
void put_component(std::vector<uint8_t>& bits, int words, int c, const Bn& value) {
  auto part = value.bytes(8ull * words, false);
  std::copy(part.begin(), part.end(), bits.begin() + lzp::SlotBytes + 8ll * words * c);
}

}  // namespace

// =============================================================================
// Short cases
// =============================================================================

LZP_TEST(rsa_crt_1024, 4101) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 1024), true);
}

LZP_TEST(rsa_priv_512, 4102) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 512), false);
}

// c = 0, 1, n - 1 and a multiple of p, on RSA-1024 CRT and RSA-512 private
LZP_TEST(rsa_corner_values, 4103) {
  rsa_boot(bench);
  for (bool crt : {true, false}) {
    lzp::RsaKey key = rsa_key(bench, crt ? 1024 : 512);
    Bn multiple;
    BN_CTX* context = BN_CTX_new();
    BN_mul(multiple.get(), key.p.get(), random_below(bench, key.q, true).get(), context);
    BN_CTX_free(context);
    const std::pair<Bn, const char*> values[] = {
        {word(0), "c = 0"}, {word(1), "c = 1"}, {minus(key.n, 1), "c = n - 1"}, {multiple, "c = k*p"}};
    bool first = true;
    for (const auto& value : values) {
      RsaRequest request = request_for(bench, key, crt, true, value.second);
      request.input = value.first;
      request.load_key = first;
      first = false;
      expect_ok(run_rsa(bench, request), request.what);
    }
    RsaRequest request = request_for(bench, key, crt, false, "c = n - 1");
    request.input = minus(key.n, 1);
    expect_ok(run_rsa(bench, request), request.what);
  }
}

// p longer than q and q longer than p, from a span and from memory
LZP_TEST(rsa_crt_unequal_primes, 4104) {
  rsa_boot(bench);
  for (auto lengths : {std::make_pair(640, 384), std::make_pair(384, 640), std::make_pair(576, 520)}) {
    lzp::RsaKey key = rsa_key(bench, lengths.first, lengths.second);
    for (bool in_slot : {true, false}) {
      RsaRequest request = request_for(bench, key, true, in_slot, "unequal primes");
      request.flags = in_slot ? 0 : FlagOutBig;
      expect_ok(run_rsa(bench, request), request.what);
    }
  }
}

LZP_TEST(rsa_crt_inconsistent_key, 4105) { rsa_inconsistent(bench, 1024, true); }
LZP_TEST(rsa_priv_inconsistent_key, 4106) { rsa_inconsistent(bench, 512, false); }

LZP_TEST(rsa_bad_key, 4107) {
  rsa_boot(bench);
  lzp::RsaKey crt_key = rsa_key(bench, 512);
  lzp::RsaKey priv_key = rsa_key(bench, 512);
  int crt_words = lzp::rsa_crt_words(crt_key.p_bits(), crt_key.q_bits());
  int priv_words = lzp::rsa_priv_words(priv_key.n_bits());
  const BadKey cases[] = {
      {"bits(n) 255", false, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 0, 255); }},
      {"bits(n) 4097", false, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 0, 4097); }},
      {"bits(q) not 0 for RSA_PRIV", false, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 2, 1); }},
      {"bits(p) 127", true, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 0, 127); }},
      {"bits(q) 2049", true, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 2, 2049); }},
      {"e even", true, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { b[8] &= 0xFE; }},
      {"bits(e) 1", false, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) {
         put16(b, 4, 1);
         std::fill(b.begin() + 8, b.begin() + 40, 0);
         b[8] = 1;
       }},
      {"bits(e) 257", false, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 4, 257); }},
      {"bits(e) above e's length", true, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 4, 18); }},
      {"bits(n) above n's length", false, lzp::StKeyError, [](std::vector<uint8_t>& b, int&) { put16(b, 0, 520); }},
      {"span field one short", true, lzp::StKeyError, [](std::vector<uint8_t>&, int& span) { --span; }},
      {"span field one long", false, lzp::StKeyError, [](std::vector<uint8_t>&, int& span) { ++span; }},
      {"n even", false, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, priv_words, 0, minus(priv_key.n, 1)); }},
      {"d = n", false, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, priv_words, 1, priv_key.n); }},
      {"d = 0", false, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, priv_words, 1, word(0)); }},
      {"p's top bit low", true, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, crt_words, 0, minus(power_of_two(crt_key.p_bits() - 1), 1)); }},
      {"q even", true, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, crt_words, 1, minus(crt_key.q, 1)); }},
      {"dp = p", true, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, crt_words, 2, crt_key.p); }},
      {"dq = q", true, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, crt_words, 3, crt_key.q); }},
      {"qinv = p", true, lzp::StKeyError,
       [&](std::vector<uint8_t>& b, int&) { put_component(b, crt_words, 4, crt_key.p); }},
  };
  int index = 0;
  for (const BadKey& bad : cases) {
    const lzp::RsaKey& key = bad.crt ? crt_key : priv_key;
    for (bool in_slot : {true, false}) {
      // the span field only exists in a span
      if (!in_slot && std::string(bad.what).rfind("span field", 0) == 0) continue;
      std::vector<uint8_t> bits = lzp::rsa_bits(key, bad.crt);
      int span = lzp::rsa_image(key, bad.crt, Slot).span();
      bad.edit(bits, span);
      lzp::KeyImage image =
          lzp::key_image(bits, span, lzp::KeyMeta::head(bad.crt ? lzp::KindRsaCrt : lzp::KindRsaPriv, 0, span), Slot);
      int length = bad.crt ? lzp::rsa_crt_bytes(key.p_bits(), key.q_bits()) : lzp::rsa_priv_bytes(key.n_bits());
      uint64_t input = place_bytes(bench, random_below(bench, key.n, false).bytes(length, false), index % 16);
      uint64_t out = bench.alloc(static_cast<size_t>(length), 0);
      bench.memory.write(out, std::vector<uint8_t>(static_cast<size_t>(length), 0xEE));
      uint64_t key_address = 0;
      if (in_slot) {
        load_span(bench, Ring, Slot, image, KeyRoute::Window);
      } else {
        key_address = place_key_image(bench, image, index % 7);
      }
      uint8_t flags = in_slot ? FlagKeyInSlot : 0;
      lzp::Descriptor desc = bad.crt ? rsa_crt(input, key_address, out, flags, Slot)
                                     : rsa_priv(input, key_address, out, flags, Slot);
      std::string what = std::string(bad.crt ? "RSA_CRT" : "RSA_PRIV") + " with " + bad.what +
                         (in_slot ? " from a span" : " from memory");
      bench.submit(Ring, desc);
      uint8_t predicted = bench.pending.back().expected.status;
      if (predicted != bad.status)
        fail("harness: the model predicts " + std::string(lzp::status_name(predicted)) + " for " + what);
      JobResult result = bench.wait_job(Ring, 400000);
      if (result.entropy_words != 0) fail(what + ": entropy drawn");
      expect_untouched(bench, out, length, what);
      ++index;
    }
  }

  // input not below n (OPERAND_INVALID), after the key checks
  for (bool crt : {true, false}) {
    const lzp::RsaKey& key = crt ? crt_key : priv_key;
    RsaRequest request = request_for(bench, key, crt, true, "input = n");
    request.input = key.n;
    RsaRun run = run_rsa(bench, request);
    if (run.result.record.status != lzp::StOperandInvalid)
      fail(request.what + ": " + lzp::status_name(run.result.record.status) + " where OPERAND_INVALID was expected");
  }
}

// Key image loads of RSA_CRT 4,096 from memory: the header alone, then the
// image in parts of 512 bytes at offsets 0, 512 and 1024, each split at 4 KiB
// on its own, then c. The components fail their check (p even), so no
// product is formed. Then an error in each load gives BUS_ERROR, and a
// header outside its limits stops the loads after the header.
LZP_TEST(rsa_key_image_loads, 4108) {
  rsa_boot(bench);
  lzp::RsaHeader header;
  header.a_bits = 2048;
  header.b_bits = 2048;
  header.e = word(65537);
  header.e_bits = 17;
  const int span = lzp::rsa_crt_span(2048, 2048);
  const int total = lzp::SlotBytes * span;
  std::vector<uint8_t> bits = lzp::rsa_header_bytes(header);
  bits.resize(static_cast<size_t>(total), 0);
  for (size_t i = lzp::SlotBytes; i < bits.size(); ++i) bits[i] = static_cast<uint8_t>(bench.random.next());
  bits[lzp::SlotBytes] &= 0xFE;  // p even

  // the part at 512 straddles a page boundary
  uint64_t region = bench.alloc(8192 + total);
  uint64_t image = ((region >> 12) + 1) * 4096 - 600 + 4096;
  bench.memory.write(image, bits);
  const int length = lzp::rsa_crt_bytes(2048, 2048);
  uint64_t input = place_bytes(bench, random_bits(bench, 4000).bytes(length, false), 5);
  uint64_t out = bench.alloc(length, 0);
  bench.memory.write(out, std::vector<uint8_t>(length, 0xEE));

  std::vector<std::pair<uint64_t, uint64_t>> expected_reads = lzp::long_bursts(image, lzp::SlotBytes);
  for (int offset = 0; offset < total; offset += lzp::KeyImagePart)
    for (const auto& burst : lzp::long_bursts(image + offset, std::min(lzp::KeyImagePart, total - offset)))
      expected_reads.push_back(burst);
  for (const auto& burst : lzp::long_bursts(input, length)) expected_reads.push_back(burst);

  auto job_reads = [&](size_t from) {
    std::vector<std::pair<uint64_t, uint64_t>> reads;
    for (size_t i = from; i < bench.memory.read_log.size(); ++i) {
      const ReadRecord& read = bench.memory.read_log[i];
      bool ours = (read.begin < image + total + 16 && image < read.end + 16) ||
                  (read.begin < input + length + 16 && input < read.end + 16);
      if (ours) reads.emplace_back(read.begin, read.end);
    }
    return reads;
  };
  auto bursts_text = [](const std::vector<std::pair<uint64_t, uint64_t>>& bursts) {
    std::string text;
    for (const auto& burst : bursts) text += " [" + hex(burst.first) + ", " + hex(burst.second) + ")";
    return text;
  };
  auto run = [&](const std::string& what, uint8_t status) {
    lzp::Descriptor desc = rsa_crt(input, image, out, 0, Slot);
    size_t from = bench.memory.read_log.size();
    bench.submit(Ring, desc);
    uint8_t predicted = bench.pending.back().expected.status;
    if (predicted != status)
      fail("harness: the model predicts " + std::string(lzp::status_name(predicted)) + " for " + what);
    JobResult result = bench.wait_job(Ring, 400000);
    expect_untouched(bench, out, length, what);
    if (result.entropy_words != 0) fail(what + ": entropy drawn");
    return job_reads(from);
  };

  auto reads = run("RSA_CRT 4096 image with p even", lzp::StKeyError);
  if (reads != expected_reads)
    fail("key image loads:" + bursts_text(reads) + ", expected" + bursts_text(expected_reads));

  const struct {
    const char* what;
    uint64_t address;
  } errors[] = {{"header", image + 40},
                {"part at 512", image + 700},
                {"part at 1024", image + 1300},
                {"c (in0)", input + length - 1}};
  for (const auto& error : errors)
    for (int response : {lzp::RespSlvErr, lzp::RespDecErr}) {
      bench.memory.errors.push_back(ErrorRange{error.address, error.address + 1, response, true, false});
      run(std::string("error in the ") + error.what, lzp::StBusError);
      bench.memory.errors.clear();
    }

  // a header outside its limits: no load after the header
  bits[2] = 0x01;  // bits(q) 2049
  bits[3] = 0x08;
  bench.memory.write(image, bits);
  reads = run("RSA_CRT header with bits(q) 2049", lzp::StKeyError);
  auto header_reads = lzp::long_bursts(image, lzp::SlotBytes);
  if (reads != header_reads)
    fail("loads after a refused header:" + bursts_text(reads) + ", expected" + bursts_text(header_reads));
}

// =============================================================================
// Long cases
// =============================================================================

LZP_LONG_KEY_TEST(rsa_crt_2048, 4111) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 2048), true);
}

LZP_LONG_KEY_TEST(rsa_crt_3072, 4112) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 3072), true);
}

LZP_LONG_KEY_TEST(rsa_crt_4096, 4113) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 4096), true);
}

LZP_LONG_KEY_TEST(rsa_priv_2048, 4114) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 2048), false);
}

LZP_LONG_KEY_TEST(rsa_priv_4096, 4115) {
  rsa_boot(bench);
  rsa_pair(bench, rsa_key(bench, 4096), false);
}

// keys from OpenSSL's own generator, so not reproducible from the seed; a
// failure prints the modulus
LZP_LONG_KEY_TEST(rsa_openssl_keys_2048, 4116) {
  rsa_boot(bench);
  for (bool crt : {true, false}) {
    lzp::RsaKey key = rsa_key_openssl(2048);
    note_rsa_secrets(bench, key);
    try {
      rsa_pair(bench, key, crt);
    } catch (const TestFailure& failure) {
      fail(failure.message + " (n = " + key.n.hex() + ", e = " + key.e.hex() + ")");
    }
  }
}

// p of 1,152 bits and q of 896, then the reverse, at 2,048 bits
LZP_LONG_KEY_TEST(rsa_crt_unequal_2048, 4117) {
  rsa_boot(bench);
  for (auto lengths : {std::make_pair(1152, 896), std::make_pair(896, 1152)}) {
    lzp::RsaKey key = rsa_key(bench, lengths.first, lengths.second);
    for (bool in_slot : {true, false}) {
      RsaRequest request = request_for(bench, key, true, in_slot, "unequal primes");
      request.flags = FlagInBig;
      expect_ok(run_rsa(bench, request), request.what);
    }
  }
}

LZP_LONG_KEY_TEST(rsa_crt_inconsistent_2048, 4118) { rsa_inconsistent(bench, 2048, true); }

// =============================================================================
// Equal counts at 2,048 bits
// =============================================================================

namespace {

// +jobs jobs, each with a new key and input, key from a span of one
// placement and every operand at one offset
void constant_rsa(Bench& bench, bool crt) {
  int jobs = long_plusarg(bench, "jobs", 200);
  rsa_boot(bench);
  std::vector<uint64_t> record, port;
  uint64_t input = 0, out = 0;
  for (int i = 0; i < jobs; ++i) {
    lzp::RsaKey key = rsa_key(bench, 2048);
    // one e for every job, as e enters the count
    RsaRequest request = request_for(bench, key, crt, true, "job " + std::to_string(i));
    if (i == 0) {
      input = bench.alloc(256, 3);
      out = bench.alloc(256, 9);
    }
    request.input_address = input;
    request.out_address = out;
    RsaRun run = run_rsa(bench, request);
    expect_ok(run, request.what);
    record.push_back(run.result.record.cycles);
    port.push_back(run.result.port_cycles());
  }
  auto record_range = std::minmax_element(record.begin(), record.end());
  auto port_range = std::minmax_element(port.begin(), port.end());
  std::printf("  constant %s: jobs %d record %llu..%llu port %llu..%llu\n", crt ? "rsa_crt_2048" : "rsa_priv_2048",
              jobs, static_cast<unsigned long long>(*record_range.first),
              static_cast<unsigned long long>(*record_range.second), static_cast<unsigned long long>(*port_range.first),
              static_cast<unsigned long long>(*port_range.second));
  if (*record_range.first != *record_range.second) fail("record cycle count varies between jobs");
  if (*port_range.first != *port_range.second) fail("port cycle count varies between jobs");
}

}  // namespace

static Register register_const_rsa_crt_2048("const_rsa_crt_2048", 4121, Group::LongKeyConst,
                                            [](Bench& bench) { constant_rsa(bench, true); });
static Register register_const_rsa_priv_2048("const_rsa_priv_2048", 4122, Group::LongKeyConst,
                                             [](Bench& bench) { constant_rsa(bench, false); });

}  // namespace tb

// =============================================================================
// Model self-check, against OpenSSL and the RFC primes, without the engine
// =============================================================================

namespace tb {

namespace {

struct Memory {
  std::map<uint64_t, uint8_t> bytes;
  void write(uint64_t address, const std::vector<uint8_t>& data) {
    for (size_t i = 0; i < data.size(); ++i) bytes[address + i] = data[i];
  }
  std::vector<uint8_t> read(uint64_t address, size_t length) const {
    std::vector<uint8_t> data(length, 0);
    for (size_t i = 0; i < length; ++i) {
      auto found = bytes.find(address + i);
      if (found != bytes.end()) data[i] = found->second;
    }
    return data;
  }
};

uint64_t top_word(const Bn& value, int from_top) {
  auto bytes = value.bytes(static_cast<size_t>((value.bits() + 7) / 8), true);
  uint64_t word = 0;
  for (int i = 0; i < 8; ++i) word = word << 8 | bytes[8 * from_top + i];
  return word;
}

}  // namespace

LZP_TEST(key_model_selfcheck, 4109) {
  // named groups: the RFC 7919 and RFC 3526 primes open with 64 ones and
  // these words, and end with 64 ones
  static const uint64_t second_words[] = {0xADF85458A2BB4A9Aull, 0xADF85458A2BB4A9Aull, 0xADF85458A2BB4A9Aull,
                                          0xC90FDAA22168C234ull, 0xC90FDAA22168C234ull, 0xC90FDAA22168C234ull};
  static const int lengths[] = {2048, 3072, 4096, 2048, 3072, 4096};
  BN_CTX* context = BN_CTX_new();
  for (int g = 0; g < lzp::NumFfdhGroups; ++g) {
    const lzp::FfdhGroup& group = lzp::ffdh_group(g);
    if (group.bits != lengths[g] || top_word(group.p, 0) != ~0ull || top_word(group.p, 1) != second_words[g])
      fail("self-check: group " + std::to_string(g) + " (" + group.name + ") is not the RFC prime");
    Bn low;
    BN_copy(low.get(), group.p.get());
    BN_mask_bits(low.get(), 64);
    if (BN_get_word(low.get()) != ~0ull) fail("self-check: group " + group.name + " does not end with 64 ones");
    // primality of q at 2,048 bits only, as the longer tests take seconds each
    if (group.bits == 2048 && BN_check_prime(group.q.get(), context, nullptr) != 1)
      fail("self-check: q of " + group.name + " not prime");
    if (group.span() != group.bits / 512) fail("self-check: span of " + group.name);
  }
  BN_CTX_free(context);

  // spans and lengths of section A4's examples
  if (lzp::rsa_crt_span(1024, 1024) != 10 || lzp::rsa_crt_span(2048, 2048) != 19 ||
      lzp::rsa_crt_words(1024, 1024) != 16 || lzp::rsa_crt_words(2048, 2048) != 32)
    fail("self-check: RSA_CRT span formula");

  // RSA results of the model against OpenSSL's, unblinded and blinded
  for (auto lengths : {std::make_pair(256, 256), std::make_pair(512, 512), std::make_pair(320, 192),
                       std::make_pair(200, 312)}) {
    lzp::RsaKey key = rsa_key(bench, lengths.first, lengths.second);
    Bn multiple;
    BN_CTX* product = BN_CTX_new();
    BN_mul(multiple.get(), key.q.get(), random_below(bench, key.p, true).get(), product);
    BN_CTX_free(product);
    for (const Bn& c : {word(0), word(1), minus(key.n, 1), multiple, random_below(bench, key.n, false)})
      for (uint64_t r : {uint64_t(0), uint64_t(1), bench.random.next(), ~uint64_t(0)}) {
        Bn reference = openssl_rsa_private(key, c);
        if (lzp::rsa_priv_model(key, c, r) != reference) fail("self-check: RSA_PRIV model, " + key.describe());
        if (lzp::rsa_crt_model(key, c, r, bench.random.next()) != reference)
          fail("self-check: RSA_CRT model, " + key.describe());
      }
  }

  // whole jobs on a model of its own
  lzp::Model model(77);
  model.key_programs = 0x0F;
  Memory memory;
  auto reader = [&](uint64_t address, size_t length) { return memory.read(address, length); };
  const int ring = 3, slot = 20;
  for (bool crt : {true, false}) {
    lzp::RsaKey key = rsa_key(bench, 384, crt ? 260 : 384);
    lzp::KeyImage image = lzp::rsa_image(key, crt, slot);
    for (int i = 0; i < image.span(); ++i)
      if (!model.key_commit(ring, slot + i, image.slots[i], image.meta[i], true)) fail("self-check: span commit");
    memory.write(0x2000, image.bytes);
    int length = crt ? lzp::rsa_crt_bytes(key.p_bits(), key.q_bits()) : lzp::rsa_priv_bytes(key.n_bits());
    Bn c = random_below(bench, key.n, false);
    memory.write(0x1003, c.bytes(static_cast<size_t>(length), true));
    for (bool in_slot : {true, false}) {
      lzp::Descriptor desc = crt ? rsa_crt(0x1003, 0x2000, 0x4000, FlagInBig | (in_slot ? FlagKeyInSlot : 0), slot)
                                 : rsa_priv(0x1003, 0x2000, 0x4000, FlagInBig | (in_slot ? FlagKeyInSlot : 0), slot);
      uint64_t before = model.entropy_used;
      lzp::Expected expected = model.execute(ring, desc, reader);
      if (expected.status != lzp::StOk || expected.writes.size() != 1 ||
          expected.writes[0].second != openssl_rsa_private(key, c).bytes(static_cast<size_t>(length), false) ||
          model.entropy_used - before != (crt ? 2u : 1u))
        fail("self-check: model job " + key.describe() + (in_slot ? " from a span" : " from memory") + ": " +
             lzp::status_name(expected.status) + " [" + expected.note + "]");
      // another ring's job sees no span
      if (in_slot && model.execute(ring + 1, desc, reader).status != lzp::StKeyError)
        fail("self-check: another ring's job read the span");
    }
    // the FAULT of an inconsistent key zeroizes the span
    lzp::KeyImage bad = lzp::rsa_image(rsa_key_inconsistent(bench, key), crt, slot);
    for (int i = 0; i < bad.span(); ++i) model.key_commit(ring, slot + i, bad.slots[i], bad.meta[i], true);
    lzp::Descriptor desc = crt ? rsa_crt(0x1003, 0, 0x4000, FlagInBig | FlagKeyInSlot, slot)
                               : rsa_priv(0x1003, 0, 0x4000, FlagInBig | FlagKeyInSlot, slot);
    if (model.execute(ring, desc, reader).status != lzp::StFault) fail("self-check: inconsistent key not FAULT");
    for (int i = 0; i < bad.span(); ++i) {
      if (model.slots[slot + i].state != lzp::SlotState::Scrubbing) fail("self-check: FAULT left a span slot");
      model.scrub_finished(slot + i);
    }
  }

  // FFDH_KEYGEN then FFDH with the key in the span and from memory
  for (int g : {0, 3}) {
    const lzp::FfdhGroup& group = lzp::ffdh_group(g);
    lzp::Descriptor keygen = ffdh_keygen(g, slot, 0x8000, 0);
    lzp::Expected made = model.execute(ring, keygen, reader);
    if (made.status != lzp::StOk || made.writes.size() != 1 || made.entropy_words != group.words() + 2)
      fail("self-check: FFDH_KEYGEN on " + group.name + ": " + lzp::status_name(made.status) + " [" + made.note + "]");
    Bn y = openssl_mod_exp(Bn(2), made.key, group.p);
    if (made.writes[0].second != y.bytes(static_cast<size_t>(group.bytes()), false))
      fail("self-check: FFDH_KEYGEN public value on " + group.name);
    for (int i = 0; i < group.span(); ++i) {
      lzp::KeyMeta meta = i ? lzp::KeyMeta::cont(slot) : lzp::KeyMeta::head(lzp::KindFfdh, g, group.span());
      if (!(model.slots[slot + i].meta == meta) || model.slots[slot + i].owner != ring)
        fail("self-check: FFDH_KEYGEN metadata of slot " + std::to_string(slot + i));
    }
    Bn peer_x = random_below(bench, group.q, true);
    Bn peer = openssl_mod_exp(Bn(2), peer_x, group.p);
    memory.write(0x9000, peer.bytes(static_cast<size_t>(group.bytes()), false));
    memory.write(0x9800, peer.bytes(static_cast<size_t>(group.bytes()), true));
    memory.write(0xA000, made.key.bytes(static_cast<size_t>(group.bytes()), true));
    for (bool in_slot : {true, false}) {
      lzp::Descriptor exchange = ffdh(g, in_slot ? 0x9000 : 0x9800, 0xA000, 0xB000,
                                      (in_slot ? FlagKeyInSlot : FlagInBig) | lzp::FlagFullCheck, slot);
      lzp::Expected shared = model.execute(ring, exchange, reader);
      if (shared.status != lzp::StOk ||
          shared.writes[0].second != openssl_dh(g, made.key, peer).bytes(static_cast<size_t>(group.bytes()), false))
        fail("self-check: FFDH on " + group.name + ": " + lzp::status_name(shared.status) + " [" + shared.note + "]");
    }
    // a key of another group
    lzp::Descriptor other = ffdh(g + 1, 0x9000, 0, 0xB000, FlagKeyInSlot, slot);
    if (model.execute(ring, other, reader).status != lzp::StKeyError) fail("self-check: FFDH read a key of another group");
  }

  // EC keys bound to their entry block a CURVE_LOAD of that entry only
  model.curve_perm = 0xFFFF;
  model.key_commit(ring, 60, word(12345), lzp::KeyMeta::ec(5), true);
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 5;
  lzp::Expected refused = model.execute(ring, load, reader);
  if (refused.status != lzp::StCurveError || refused.cycles != 0) fail("self-check: CURVE_LOAD over a bound entry");
  load.curve = 6;
  if (model.execute(ring, load, reader).cycles == 0) fail("self-check: CURVE_LOAD of an unbound entry refused early");
  if (model.key_commit(ring, 61, word(1), lzp::KeyMeta::head(5, 0, 0), true) ||
      model.secure_load(ring, 61, word(1), lzp::KeyMeta::head(7, 0, 0)) != lzp::SkeyRefused)
    fail("self-check: a key of kind 5 or 7 accepted");
}

}  // namespace tb
