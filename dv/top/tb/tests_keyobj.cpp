// =============================================================================
// tests_keyobj.cpp : slot metadata, key binding and curve loads
// =============================================================================

#include <cstring>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int EntryA     = 0;
constexpr int EntryB     = 1;
constexpr int EmptySlot  = 63;
constexpr int MontA      = 2;
constexpr int MontB      = 3;

// sect163k1 in entries A and B, so that a key below n suits both and only
// its binding decides whether a job may use it
struct TwoEntries {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  lzp::Point point;
  uint64_t in = 0;
  uint64_t digest = 0;
  uint64_t out = 0;

  explicit TwoEntries(Bench& bench) {
    boot_with_curve(bench, curve, EntryA);
    bench.load_curve(0, EntryB, curve);
    point = subgroup_point(bench, curve);
    in = place_point(bench, curve, point, false, 0);
    digest = place_scalar(bench, curve, random_digest(bench, curve), false, 0);
    out = bench.alloc(2 * curve.field_bytes);
  }
};

JobResult run_predicted(Bench& bench, int ring, const lzp::Descriptor& desc, int status, const std::string& what) {
  bench.submit(ring, desc);
  int predicted = bench.pending.back().expected.status;
  if (predicted != status)
    fail("harness: model predicts " + std::string(lzp::status_name(predicted)) + " for " + what + ", the rule gives " +
         lzp::status_name(status));
  return bench.wait_job(ring, 400000);
}

// The refusal of check 5 is made in the same place and cycle as that of an
// empty slot, so the same job on EmptySlot, run just after it, gives the
// count to match. A first empty-slot run goes before both, because the first
// job of a program after jobs of another one was seen to take a few cycles
// more to reach check 5.
void expect_check5_refusal(Bench& bench, int ring, lzp::Descriptor desc, const std::string& what) {
  if (bench.model.slots[EmptySlot].state != lzp::SlotState::Empty) fail("harness: slot 63 is not empty");
  int slot = desc.key_slot;
  desc.key_slot = EmptySlot;
  auto first = run_predicted(bench, ring, desc, lzp::StKeyError, what + " on an empty slot");
  if (first.record.cycles == 0) fail(what + " on an empty slot refused with a zero count, before its operand loads");

  desc.key_slot = static_cast<uint8_t>(slot);
  auto result = run_predicted(bench, ring, desc, lzp::StKeyError, what);
  desc.key_slot = EmptySlot;
  auto empty = run_predicted(bench, ring, desc, lzp::StKeyError, what + " on an empty slot, again");
  if (result.record.cycles != empty.record.cycles)
    fail(what + " refused after " + std::to_string(result.record.cycles) + " cycles, the empty-slot refusal after " +
         std::to_string(empty.record.cycles));
  if (result.entropy_words != 0) fail(what + " drew entropy before its refusal");
  bench.check_slot_registers("after " + what);
}

void zeroize_slot(Bench& bench, int slot) {
  bench.model.zeroize(slot);
  bench.write(reg::Zeroize, static_cast<uint32_t>(slot));
  bench.wait_slot_scrubbed(slot);
}

lzp::Descriptor curve_load(Bench& bench, int entry, const lzp::Curve& curve) {
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = static_cast<uint8_t>(entry);
  load.in[0] = place_bytes(bench, curve.parameter_block(), 0);
  return load;
}

}  // namespace

// =============================================================================
// Kinds that do not exist
// =============================================================================

LZP_TEST(keyobj_cmd_bad_kind, 1601) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, 10, key, lzp::KeyMeta::ec(EntryA));

  for (int kind = 5; kind <= 7; ++kind) {
    std::string what = "KEY_CMD of kind " + std::to_string(kind);
    // owned slot and empty slot alike, key_window expects SLVERR from the model
    bench.key_window(0, 10, random_scalar(bench, curve.n), lzp::KeyMeta::head(kind, EntryA, 0));
    bench.key_window(0, 11, random_scalar(bench, curve.n), lzp::KeyMeta::head(kind, EntryA, 1));
    bench.check_slot_registers("after " + what);

    auto result = run_predicted(bench, 0, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 10), lzp::StOk,
                                "POINT_MUL after " + what);
    check_point_mul(bench, curve, result, key, setup.point, setup.out, false);
    run_predicted(bench, 0, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 11), lzp::StKeyError,
                  "POINT_MUL from the slot that " + what + " left empty");
  }

  // the refused commit cleared the window as well
  bench.write(reg::KeyData, 3);
  if (!bench.model.key_commit(0, 11, Bn(3), lzp::KeyMeta::ec(EntryA), true)) fail("harness: model refused slot 11");
  if (bench.write(reg::KeyCmd, 11u) != lzp::RespOkay) fail("KEY_CMD after the refused kinds not OKAY");
  auto result = run_predicted(bench, 0, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 11), lzp::StOk,
                              "POINT_MUL from a one-word key");
  check_point_mul(bench, curve, result, Bn(3), setup.point, setup.out, false);
}

LZP_TEST(keyobj_secure_bad_kind, 1602) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  bench.setup_ring(4);
  Bn key = random_scalar(bench, curve.n);
  bench.secure_load(4, 20, key, lzp::KeyMeta::ec(EntryB));

  for (int kind = 5; kind <= 7; ++kind) {
    std::string what = "secure load of kind " + std::to_string(kind);
    bench.skey.gap_chance = 20 * (kind - 4);
    bench.secure_load(4, 20, random_scalar(bench, curve.n), lzp::KeyMeta::head(kind, EntryB, 0));
    bench.secure_load(4, 21, random_scalar(bench, curve.n), lzp::KeyMeta::head(kind, EntryB, 3));
    bench.check_slot_registers("after " + what);

    auto result = run_predicted(bench, 4, ecdh(EntryB, setup.in, setup.out, 0, 20), lzp::StOk, "ECDH after " + what);
    check_ecdh(bench, curve, result, key, setup.point, false, setup.out, false);
    run_predicted(bench, 4, ecdh(EntryB, setup.in, setup.out, 0, 21), lzp::StKeyError,
                  "ECDH from the slot that " + what + " left empty");
  }
}

// =============================================================================
// Binding and kind of an EC key
// =============================================================================

LZP_TEST(keyobj_binding_mismatch, 1603) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  load_curve25519(bench, 0, MontA);
  load_curve25519(bench, 0, MontB);
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(0, 12, key, lzp::KeyMeta::ec(EntryA));
  std::vector<uint8_t> u(32, 0);
  u[0] = 9;
  uint64_t u_address = place_bytes(bench, u, 0);
  std::vector<uint8_t> scalar(32);
  for (auto& byte : scalar) byte = static_cast<uint8_t>(bench.random.next());
  bench.key_window(0, 13, Bn::from_bytes(scalar.data(), 32, false), lzp::KeyMeta::ec(MontA));

  // bound to A, used on B
  expect_check5_refusal(bench, 0, ecdh(EntryB, setup.in, setup.out, 0, 12), "ECDH on B with a key bound to A");
  expect_check5_refusal(bench, 0, sign(EntryB, 12, setup.digest, setup.out, 0), "SIGN on B with a key bound to A");
  expect_check5_refusal(bench, 0, point_mul(EntryB, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 12),
                        "POINT_MUL on B with a key bound to A");
  expect_check5_refusal(bench, 0, x25519(MontB, u_address, 0, setup.out, lzp::FlagKeyInSlot, 13),
                        "X25519 on B with a key bound to A");

  // a binding with bits [5:4] set names no entry, so 16 + A is not A
  bench.key_window(0, 14, key, lzp::KeyMeta::ec(16 + EntryA));
  expect_check5_refusal(bench, 0, ecdh(EntryA, setup.in, setup.out, 0, 14), "ECDH on A with binding 16 + A");
  bench.key_window(0, 14, key, lzp::KeyMeta::ec(48 + MontA));
  expect_check5_refusal(bench, 0, x25519(MontA, u_address, 0, setup.out, lzp::FlagKeyInSlot, 14),
                        "X25519 on A with binding 48 + A");

  // the refused keys were not zeroized and serve their own entries
  auto result = run_predicted(bench, 0, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 12), lzp::StOk,
                              "POINT_MUL on A after the refusals");
  check_point_mul(bench, curve, result, key, setup.point, setup.out, false);
  result = run_predicted(bench, 0, x25519(MontA, u_address, 0, setup.out, lzp::FlagKeyInSlot, 13), lzp::StOk,
                         "X25519 on A after the refusals");
  if (bench.memory.read(setup.out, 32) != lzp::x25519_reference(scalar, u))
    fail("X25519 on A differs from the reference ladder");
}

LZP_TEST(keyobj_kind_mismatch, 1604) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  Bn key = random_scalar(bench, curve.n);
  struct Case {
    int kind;
    const char* name;
    int span;
  } cases[] = {{lzp::KindRsaCrt, "RSA_CRT", 2}, {lzp::KindRsaPriv, "RSA_PRIV", 2},
               {lzp::KindFfdh, "FFDH", 4},      {lzp::KindCont, "CONT", 0}};
  for (const auto& entry : cases) {
    std::string what = std::string("slot of kind ") + entry.name;
    bench.key_window(0, 15, key, lzp::KeyMeta::head(entry.kind, EntryA, entry.span));
    expect_check5_refusal(bench, 0, ecdh(EntryA, setup.in, setup.out, 0, 15), "ECDH from a " + what);
    expect_check5_refusal(bench, 0, sign(EntryA, 15, setup.digest, setup.out, 0), "SIGN from a " + what);
    expect_check5_refusal(bench, 0, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 15),
                          "POINT_MUL from a " + what);
  }

  // the owner rewrites the slot as an EC key, and the same key now serves
  bench.key_window(0, 15, key, lzp::KeyMeta::ec(EntryA));
  auto result = run_predicted(bench, 0, ecdh(EntryA, setup.in, setup.out, 0, 15), lzp::StOk, "ECDH from an EC slot");
  check_ecdh(bench, curve, result, key, setup.point, false, setup.out, false);
}

// =============================================================================
// KEYGEN
// =============================================================================

LZP_TEST(keyobj_keygen_binding, 1605) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  int F = curve.field_bytes;
  int S = curve.scalar_bytes;
  Bn digest = random_digest(bench, curve);
  uint64_t digest_address = place_scalar(bench, curve, digest, false, 0);

  // slot 16 first holds a key bound to B, which KEYGEN on A replaces
  bench.key_window(0, 16, random_scalar(bench, curve.n), lzp::KeyMeta::ec(EntryB));
  uint64_t public_out = bench.alloc(2 * F);
  auto made = run_predicted(bench, 0, keygen(EntryA, 16, public_out, 0), lzp::StOk, "KEYGEN on A");
  auto raw = bench.memory.read(public_out, 2 * F);
  lzp::Point public_key = lzp::Point::at(Bn::from_bytes(raw.data(), F, false), Bn::from_bytes(raw.data() + F, F, false));
  if (!(public_key == curve.openssl_mul(made.expected.key, curve.generator())))
    fail("KEYGEN public key differs from OpenSSL's d*G");

  uint64_t signature_out = bench.alloc(2 * S);
  run_predicted(bench, 0, sign(EntryA, 16, digest_address, signature_out, 0), lzp::StOk, "SIGN on A with the KEYGEN key");
  raw = bench.memory.read(signature_out, 2 * S);
  if (!openssl_verify(curve, public_key, digest, Bn::from_bytes(raw.data(), S, false),
                      Bn::from_bytes(raw.data() + S, S, false)))
    fail("OpenSSL rejects the signature made with the KEYGEN key");

  expect_check5_refusal(bench, 0, sign(EntryB, 16, digest_address, signature_out, 0), "SIGN on B with a KEYGEN key of A");
  expect_check5_refusal(bench, 0, ecdh(EntryB, setup.in, setup.out, 0, 16), "ECDH on B with a KEYGEN key of A");
  auto refused = run_predicted(bench, 0, curve_load(bench, EntryA, curve), lzp::StCurveError,
                               "CURVE_LOAD of A over a KEYGEN key of A");
  if (refused.record.cycles != 0) fail("CURVE_LOAD blocked by a KEYGEN key has a nonzero count");

  // KEYGEN on B rebinds the slot
  run_predicted(bench, 0, keygen(EntryB, 16, public_out, 0), lzp::StOk, "KEYGEN on B");
  expect_check5_refusal(bench, 0, sign(EntryA, 16, digest_address, signature_out, 0), "SIGN on A with a KEYGEN key of B");
  run_predicted(bench, 0, sign(EntryB, 16, digest_address, signature_out, 0), lzp::StOk, "SIGN on B with its KEYGEN key");
  run_predicted(bench, 0, curve_load(bench, EntryB, curve), lzp::StCurveError, "CURVE_LOAD of B over a KEYGEN key of B");
  run_predicted(bench, 0, curve_load(bench, EntryA, curve), lzp::StOk, "CURVE_LOAD of A after the KEYGEN on B");
}

// =============================================================================
// CURVE_LOAD against bound slots
// =============================================================================

LZP_TEST(keyobj_curve_load_bound, 1606) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  const lzp::Curve& other = lzp::Curve::named("sect283k1");
  bench.setup_ring(1);
  Bn key = random_scalar(bench, curve.n);
  bench.key_window(1, 17, key, lzp::KeyMeta::ec(EntryA));

  // another ring's key bound to A blocks ring 0's load, which leaves A as it was
  auto refused = run_predicted(bench, 0, curve_load(bench, EntryA, other), lzp::StCurveError,
                               "CURVE_LOAD of A with a valid key bound to A");
  if (refused.record.cycles != 0) fail("blocked CURVE_LOAD has a count of " + std::to_string(refused.record.cycles));
  bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID after the blocked load", 0xFFFF);
  auto result = run_predicted(bench, 1, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 17), lzp::StOk,
                              "POINT_MUL on A after the blocked load");
  check_point_mul(bench, curve, result, key, setup.point, setup.out, false);

  // an invalid entry stays invalid
  bench.key_window(2, 18, key, lzp::KeyMeta::ec(5));
  refused = run_predicted(bench, 0, curve_load(bench, 5, other), lzp::StCurveError,
                          "CURVE_LOAD of invalid entry 5 with a valid key bound to 5");
  if (refused.record.cycles != 0) fail("blocked CURVE_LOAD of entry 5 has a nonzero count");
  bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID after the blocked load of 5", 0xFFFF);

  // other kinds bound to the entry's number never block
  bench.key_window(0, 19, key, lzp::KeyMeta::head(lzp::KindFfdh, 6, 4));
  bench.key_window(0, 20, key, lzp::KeyMeta::head(lzp::KindRsaPriv, 6, 2));
  bench.key_window(0, 21, key, lzp::KeyMeta::cont(6));
  bench.key_window(0, 22, key, lzp::KeyMeta::ec(16 + 6));
  bench.load_curve(0, 6, other);

  // a curve byte that names no entry is refused before any slot is looked at
  run_predicted(bench, 0, curve_load(bench, 16 + 6, other), lzp::StBadCurve, "CURVE_LOAD of curve byte 22");

  // an owner's overwrite moves the block with the binding
  bench.key_window(1, 23, key, lzp::KeyMeta::ec(7));
  run_predicted(bench, 0, curve_load(bench, 7, other), lzp::StCurveError, "CURVE_LOAD of 7 with a key bound to 7");
  bench.key_window(1, 23, key, lzp::KeyMeta::head(lzp::KindRsaPriv, 7, 2));
  bench.load_curve(0, 7, other);
  bench.key_window(1, 23, key, lzp::KeyMeta::ec(8));
  bench.load_curve(0, 7, curve);
  run_predicted(bench, 0, curve_load(bench, 8, other), lzp::StCurveError, "CURVE_LOAD of 8 after the rebinding to 8");

  // zeroize and ring reset clear the metadata, and the loads go through
  zeroize_slot(bench, 17);
  bench.load_curve(0, EntryA, other);
  lzp::Point point = subgroup_point(bench, other);
  Bn scalar = random_scalar(bench, other.n);
  uint64_t in = place_point(bench, other, point, false, 0);
  uint64_t out = bench.alloc(2 * other.field_bytes);
  result = run_predicted(bench, 0, point_mul(EntryA, in, place_scalar(bench, other, scalar, false, 0), out, 0),
                         lzp::StOk, "POINT_MUL on the new entry A");
  check_point_mul(bench, other, result, scalar, point, out, false);

  bench.write(reg::ring(2, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 2);
  bench.model.zeroize(18);
  bench.wait_slot_scrubbed(18);
  bench.check_slot_registers("after the reset of ring 2");
  bench.load_curve(0, 5, other);
}

// A slot bound to the entry that becomes valid while the load runs ends the
// load with CURVE_ERROR at its commit, and the entry is left invalid.
LZP_TEST(keyobj_commit_during_curve_load, 1607) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  bench.setup_ring(3);

  auto load_with = [&](const std::function<void()>& write, bool blocks, const std::string& what) {
    size_t reads = bench.memory.read_log.size();
    bench.submit(0, curve_load(bench, EntryA, curve));
    if (bench.pending.back().expected.status != lzp::StOk) fail("harness: model refuses the load " + what);
    bench.wait_until(
        [&] {
          for (size_t i = reads; i < bench.memory.read_log.size(); ++i)
            if (bench.memory.read_log[i].id == 1) return true;
          return false;
        },
        5000, "parameter block read " + what);
    bench.step(1500);
    write();
    uint64_t written = bench.cycle();
    lzp::Expected& expected = bench.pending.back().expected;
    expected.status = bench.model.curve_load_commit(EntryA);
    if ((expected.status == lzp::StCurveError) != blocks)
      fail("harness: model gives " + std::string(lzp::status_name(expected.status)) + " at the commit of the load " +
           what);
    if (blocks) expected.note = "a key bound to the entry became valid during the load";
    auto result = bench.wait_job(0, 400000);
    if (result.completion_cycle <= written) fail("the load ended before the key was written " + what + ", case not exercised");
    bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID after the load " + what, 0xFFFF);
    return result;
  };

  // a key bound to B does not disturb a load of A
  Bn key = random_scalar(bench, curve.n);
  load_with([&] { bench.key_window(3, 30, key, lzp::KeyMeta::ec(EntryB)); }, false, "with a key bound to B");

  // refused commits bound to A change nothing
  bench.key_window(0, 33, key, lzp::KeyMeta::ec(EntryB));
  load_with([&] { bench.key_window(3, 33, key, lzp::KeyMeta::ec(EntryA)); }, false,
            "with a commit bound to A into another ring's slot");
  load_with([&] { bench.key_window(3, 34, key, lzp::KeyMeta::head(5, EntryA, 0)); }, false,
            "with a commit of kind 5 bound to A");

  // the owner rebinds slot 30 from B to A, and the slot is bound to A at the commit
  load_with([&] { bench.key_window(3, 30, key, lzp::KeyMeta::ec(EntryA)); }, true, "with slot 30 rebound to A");
  zeroize_slot(bench, 30);
  bench.load_curve(0, EntryA, curve);
  bench.key_window(3, 30, key, lzp::KeyMeta::ec(EntryB));

  // a key-window commit bound to A
  load_with([&] { bench.key_window(3, 31, key, lzp::KeyMeta::ec(EntryA)); }, true, "with a commit bound to A");
  run_predicted(bench, 3, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 31), lzp::StBadCurve,
                "POINT_MUL on A after the failed load");
  run_predicted(bench, 0, curve_load(bench, EntryA, curve), lzp::StCurveError, "CURVE_LOAD of A with slot 31 bound");
  zeroize_slot(bench, 31);
  bench.load_curve(0, EntryA, curve);

  // a secure-port load bound to A
  load_with([&] { bench.secure_load(3, 32, key, lzp::KeyMeta::ec(EntryA)); }, true, "with a secure load bound to A");
  zeroize_slot(bench, 32);
  bench.load_curve(0, EntryA, curve);
  auto result = run_predicted(bench, 3, ecdh(EntryB, setup.in, setup.out, 0, 30), lzp::StOk,
                              "ECDH on B after the loads of A");
  check_ecdh(bench, curve, result, key, setup.point, false, setup.out, false);
}

// A slot that is loading blocks no CURVE_LOAD, also when it held a key bound
// to the entry before the load's first beat. A secure-port load that ends
// early leaves the curve load OK, and one that completes during it makes the
// curve load end with CURVE_ERROR.
LZP_TEST(keyobj_loading_slot_curve_load, 1609) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  Bn key = random_scalar(bench, curve.n);
  auto bytes = key.bytes(72, false);

  struct Case {
    bool held;
    bool completes;
    const char* what;
  } cases[] = {{false, false, "into an empty slot, ended early"},
               {true, false, "over a key bound to A, ended early"},
               {true, true, "over a key bound to A, completed"}};
  for (const auto& entry : cases) {
    std::string what = entry.what;
    if (entry.held) bench.key_window(0, 50, key, lzp::KeyMeta::ec(EntryA));
    KeyLoad slow{};
    slow.slot = 50;
    slow.ring = 0;
    slow.meta = lzp::KeyMeta::ec(EntryA);
    if (!entry.completes) {
      slow.count = 4;
      slow.last_beat = 3;
    }
    for (int beat = 0; beat < lzp::KeyBeats; ++beat) std::memcpy(&slow.beats[beat], &bytes[8 * beat], 8);
    bench.skey.gap_chance = 99;
    bench.skey.start(slow);
    bench.wait_until([&] { return bench.skey.beats_sent() > 0; }, 5000, "first beat of the secure load " + what);
    bench.model.slots[50] = lzp::Slot{lzp::SlotState::Loading, 0, Bn(), lzp::KeyMeta{}};

    size_t reads = bench.memory.read_log.size();
    bench.submit(0, curve_load(bench, EntryA, curve));
    if (bench.pending.back().expected.status != lzp::StOk) fail("harness: model refuses the load " + what);
    bench.wait_until(
        [&] {
          for (size_t i = reads; i < bench.memory.read_log.size(); ++i)
            if (bench.memory.read_log[i].id == 1) return true;
          return false;
        },
        5000, "parameter block read with a secure load " + what);
    if (!bench.skey.busy()) fail("the secure load " + what + " ended before the block was read, case not exercised");

    bench.wait_until([&] { return !bench.skey.busy(); }, 20000, "end of the secure load " + what);
    int status = entry.completes ? lzp::SkeyOk : lzp::SkeyAborted;
    if (bench.skey.last().status != status)
      fail("the secure load " + what + " answered " + std::to_string(bench.skey.last().status) + ", expected " +
           std::to_string(status));
    if (entry.completes) {
      bench.model.slots[50] = lzp::Slot{lzp::SlotState::Valid, 0, key, slow.meta};
      bench.secrets.push_back(key);
    } else {
      bench.model.zeroize(50);
    }
    lzp::Expected& expected = bench.pending.back().expected;
    expected.status = bench.model.curve_load_commit(EntryA);
    if ((expected.status == lzp::StCurveError) != entry.completes)
      fail("harness: model gives " + std::string(lzp::status_name(expected.status)) + " at the commit of the load " +
           what);
    auto result = bench.wait_job(0, 400000);
    if (result.completion_cycle <= bench.skey.last().response_cycle)
      fail("the curve load ended before the secure load " + what + ", case not exercised");
    bench.expect_read(reg::CurveValid, bench.model.curve_valid_mask(), "CURVE_VALID after the load " + what, 0xFFFF);
    if (!entry.completes) bench.wait_slot_scrubbed(50);
    bench.check_slot_registers("after the secure load " + what);
  }
  bench.skey.gap_chance = 0;
}

// =============================================================================
// Metadata cleared with the key
// =============================================================================

LZP_TEST(keyobj_meta_cleared, 1608) {
  TwoEntries setup(bench);
  const lzp::Curve& curve = setup.curve;
  bench.setup_ring(5);
  Bn key = random_scalar(bench, curve.n);

  // zeroize, then the same key again bound to B
  bench.key_window(5, 40, key, lzp::KeyMeta::ec(EntryA));
  zeroize_slot(bench, 40);
  bench.key_window(5, 40, key, lzp::KeyMeta::ec(EntryB));
  expect_check5_refusal(bench, 5, point_mul(EntryA, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 40),
                        "POINT_MUL on A after the key was rebound to B");
  auto result = run_predicted(bench, 5, point_mul(EntryB, setup.in, 0, setup.out, lzp::FlagKeyInSlot, 40), lzp::StOk,
                              "POINT_MUL on B after the rebinding");
  check_point_mul(bench, curve, result, key, setup.point, setup.out, false);

  // an owner's overwrite replaces the metadata without a zeroize
  bench.key_window(5, 40, key, lzp::KeyMeta::head(lzp::KindRsaPriv, EntryB, 2));
  expect_check5_refusal(bench, 5, ecdh(EntryB, setup.in, setup.out, 0, 40), "ECDH after an overwrite as RSA_PRIV");

  // a ring reset, then a KEY_CMD with zero metadata, which is EC bound to entry 0
  bench.write(reg::ring(5, reg::RCtrl), reg::RingReset);
  wait_ring_reset(bench, 5);
  bench.model.zeroize(40);
  bench.wait_slot_scrubbed(40);
  bench.setup_ring(5);
  auto bytes = key.bytes(72, false);
  for (int word = 0; word < lzp::KeyWords; ++word) {
    uint32_t value = 0;
    std::memcpy(&value, &bytes[4 * word], 4);
    bench.write(reg::KeyData + 4 * word, value);
  }
  if (!bench.model.key_commit(5, 40, key, lzp::KeyMeta{}, true)) fail("harness: model refused slot 40");
  if (bench.write(reg::KeyCmd, 5u << 8 | 40u) != lzp::RespOkay) fail("KEY_CMD with zero metadata not OKAY");
  expect_check5_refusal(bench, 5, ecdh(EntryB, setup.in, setup.out, 0, 40), "ECDH on B with zero metadata");
  result = run_predicted(bench, 5, ecdh(EntryA, setup.in, setup.out, 0, 40), lzp::StOk, "ECDH on A with zero metadata");
  check_ecdh(bench, curve, result, key, setup.point, false, setup.out, false);

  // a secure-port load that ends early zeroizes the slot with its binding
  bench.key_window(5, 41, key, lzp::KeyMeta::ec(EntryB));
  run_predicted(bench, 0, curve_load(bench, EntryB, curve), lzp::StCurveError, "CURVE_LOAD of B with slot 41 bound");
  KeyLoad early{};
  early.slot = 41;
  early.ring = 5;
  early.meta = lzp::KeyMeta::ec(EntryB);
  early.count = 4;
  early.last_beat = 3;
  bench.skey.start(early);
  bench.wait_until([&] { return !bench.skey.busy(); }, 5000, "response to a load ended early");
  if (bench.skey.last().status != lzp::SkeyAborted) fail("a load with last on its fourth beat was not ABORTED");
  bench.model.zeroize(41);
  bench.wait_slot_scrubbed(41);
  bench.check_slot_registers("after the aborted load of slot 41");
  bench.load_curve(0, EntryB, curve);
}

}  // namespace tb
