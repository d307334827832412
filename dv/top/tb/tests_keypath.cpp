// =============================================================================
// tests_keypath.cpp : key window and secure port edge cases
// =============================================================================

#include <cstring>

#include "helpers.h"
#include "tests.h"

namespace tb {

// =============================================================================
// Key window
// =============================================================================

LZP_TEST(key_window_back_to_back, 121) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  bench.setup_ring(2);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  // KEY_CMD in the cycle after the last word's response
  bench.axil.max_delay = 0;
  Bn first = random_scalar(bench, curve.n);
  bench.key_window(2, 30, first, lzp::KeyMeta::ec(0));
  uint64_t commit_done = bench.last_write_response_cycle();

  // a word written straight after the commit's response goes to the next
  // commit alone
  uint32_t word = 0x0BADC0DEu;
  if (bench.write(reg::KeyData, word) != lzp::RespOkay) fail("KEY_DATA write after a commit not OKAY");
  if (bench.last_write_response_cycle() > commit_done + 4)
    fail("KEY_DATA write after a commit waited " + std::to_string(bench.last_write_response_cycle() - commit_done) +
         " cycles");
  Bn second(word);
  bool accepted = bench.model.key_commit(2, 31, second, lzp::KeyMeta::ec(0), true);
  if (!accepted) fail("harness: model refused the second commit");
  if (bench.write(reg::KeyCmd, 2u << 8 | 31u) != lzp::RespOkay) fail("second KEY_CMD not OKAY");
  bench.secrets.push_back(second);
  bench.check_slot_registers("two commits");

  auto result = bench.run(2, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 30));
  check_point_mul(bench, curve, result, first, point, out, false);
  result = bench.run(2, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 31));
  check_point_mul(bench, curve, result, second, point, out, false);
}

// =============================================================================
// Slot numbers
// =============================================================================

// The key slot byte is 8 bits and the build has 64 slots, so a byte above 63
// must end the job with KEY_ERROR and a count of 0, never reach the slot its
// low bits name.
LZP_TEST(key_slot_byte_range, 123) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar_value = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  uint64_t digest = place_scalar(bench, curve, random_digest(bench, curve), false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, 4, key, lzp::KeyMeta::ec(0));

  auto refused = [&](const lzp::Descriptor& desc, const std::string& what) {
    auto result = bench.run(0, desc);
    if (result.record.status != lzp::StKeyError || result.record.cycles != 0)
      fail(what + " ended " + lzp::status_name(result.record.status) + " after " +
           std::to_string(result.record.cycles) + " cycles, expected KEY_ERROR after 0");
  };
  for (int byte : {0x44, 0x84, 0xC4, 0xFF})
    refused(point_mul(0, in, 0, out, lzp::FlagKeyInSlot, byte), "POINT_MUL from slot byte " + hex(byte));
  refused(ecdh(0, in, out, 0, 0x44), "ECDH from slot byte 0x44");
  refused(sign(0, 0x44, digest, out, 0), "SIGN from slot byte 0x44");
  refused(keygen(0, 0x45, out, 0), "KEYGEN into slot byte 0x45");
  bench.check_slot_registers("after jobs naming slot bytes above 63");

  // the byte is not checked where the opcode uses no slot
  auto result = bench.run(0, point_mul(0, in, scalar_value, out, 0, 0xFF));
  if (result.record.status != lzp::StOk) fail("POINT_MUL from memory with slot byte 0xFF not OK");

  // slot 4 itself still serves its ring
  result = bench.run(0, point_mul(0, in, 0, out, lzp::FlagKeyInSlot, 4));
  check_point_mul(bench, curve, result, key, point, out, false);
}

// =============================================================================
// Secure key port
// =============================================================================

LZP_TEST(key_secure_port_overrun, 122) {
  boot(bench);
  bench.secure_load(4, 21, Bn(0x0123456789ABCDEFull), lzp::KeyMeta::ec(0));
  bench.key_window(5, 22, Bn(0x00FEDCBA98765432ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("slots 21 and 22 loaded");

  auto overrun = [&](int ring, int slot, int count) {
    KeyLoad load{};
    load.slot = slot;
    load.ring = ring;
    load.count = count;
    load.last_beat = count - 1;
    for (int beat = 0; beat < lzp::KeyBeats; ++beat) load.beats[beat] = 0x3333333333333333ull * (beat + 1);
    bench.skey.start(load);
    bench.wait_until([&] { return bench.skey.last().status >= 0; }, 5000,
                     "response to a secure load of " + std::to_string(count) + " beats");
    int sent = bench.skey.beats_sent();
    if (sent > lzp::KeyBeats + 1)
      fail("overrun of slot " + std::to_string(slot) + " answered after beat " + std::to_string(sent));
  };

  // another ring's overrun is refused at its ninth beat, and the slot is kept
  bench.skey.gap_chance = 0;
  overrun(6, 22, 14);
  int expected = bench.model.secure_load_overrun(6, 22);
  if (bench.skey.last().status != expected) fail("refused overrun: status " + std::to_string(bench.skey.last().status));
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "end of the refused overrun");
  bench.check_slot_registers("after a refused overrun");

  // the owner's overrun is aborted at its ninth beat, and a key-window commit
  // goes on while the source sends its remaining beats
  bench.skey.gap_chance = 90;
  overrun(4, 21, 14);
  expected = bench.model.secure_load_overrun(4, 21);
  if (bench.skey.last().status != expected) fail("aborted overrun: status " + std::to_string(bench.skey.last().status));
  if (!bench.skey.busy()) fail("harness: the source sent its last beat before the response");
  bench.key_window(5, 22, Bn(0x0011223344556677ull), lzp::KeyMeta::ec(0));
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "end of the aborted overrun");
  bench.wait_slot_scrubbed(21);
  bench.check_slot_registers("after an aborted overrun");
  if (bench.skey.unexpected_responses) fail("secure port answered an overrun twice");

  // the beat after the one with last starts a new load
  bench.skey.gap_chance = 0;
  bench.secure_load(4, 21, Bn(0x7654321076543210ull), lzp::KeyMeta::ec(0));
  bench.check_slot_registers("load after the overrun");
}

}  // namespace tb
