// =============================================================================
// tests_status.cpp : records of jobs refused by the admission checks
// =============================================================================

#include <string>

#include "helpers.h"
#include "tests.h"

namespace tb {

namespace {

void expect_refused(Bench& bench, int ring, const lzp::Descriptor& desc, int status, const std::string& what) {
  auto result = bench.run(ring, desc);
  if (result.record.status != status)
    fail(what + ": status " + lzp::status_name(result.record.status) + ", expected " + lzp::status_name(status));
  if (result.record.cycles != 0)
    fail(what + ": record cycle count " + std::to_string(result.record.cycles) + ", expected 0");
}

}  // namespace

// BAD_OPCODE, LENGTH_ERROR, BAD_CURVE and a CURVE_LOAD without permission execute nothing,
// so their records carry a cycle count of 0, between jobs that do run.
LZP_TEST(status_refused_cycles, 210) {
  const lzp::Curve& curve = lzp::Curve::named("sect163k1");
  boot_with_curve(bench, curve);
  lzp::Descriptor load;
  load.opcode = lzp::OpCurveLoad;
  load.curve = 4;
  load.in[0] = place_bytes(bench, lzp::curve25519_block(), 0);
  bench.run(0, load, 400000);

  lzp::Point point = subgroup_point(bench, curve);
  uint64_t in = place_point(bench, curve, point, false, 0);
  uint64_t scalar = place_scalar(bench, curve, random_scalar(bench, curve.n), false, 0);
  uint64_t out = bench.alloc(2 * curve.field_bytes);

  // opcodes outside 0x01 to 0x0E
  for (int opcode : {0x00, 0x0F, 0x10, 0xFF}) {
    lzp::Descriptor desc = point_mul(0, in, scalar, out, 0);
    desc.opcode = static_cast<uint8_t>(opcode);
    expect_refused(bench, 0, desc, lzp::StBadOpcode, "opcode " + std::to_string(opcode));
  }

  // opcodes of the key programs, which this revision does not run
  for (int opcode = 0x0B; opcode <= 0x0E; ++opcode) {
    lzp::Descriptor desc = point_mul(0, in, scalar, out, 0);
    desc.opcode = static_cast<uint8_t>(opcode);
    expect_refused(bench, 0, desc, lzp::StBadOpcode, "reserved opcode " + std::to_string(opcode));
  }

  // long-integer opcodes with the zero lengths of an elliptic-curve descriptor
  for (int opcode : {lzp::OpModexpPub, lzp::OpModexp}) {
    lzp::Descriptor desc = point_mul(0, in, scalar, out, 0);
    desc.opcode = static_cast<uint8_t>(opcode);
    expect_refused(bench, 0, desc, lzp::StLengthError, "opcode " + std::to_string(opcode) + " with zero lengths");
  }

  // entry out of range, empty, or of the wrong field type
  for (int entry : {16, 3, 4}) {
    expect_refused(bench, 0, point_mul(entry, in, scalar, out, 0), lzp::StBadCurve,
                   "POINT_MUL on entry " + std::to_string(entry));
  }
  lzp::Descriptor exchange;
  exchange.opcode = lzp::OpX25519;
  exchange.curve = 0;
  exchange.in[0] = in;
  exchange.in[1] = scalar;
  exchange.out[0] = out;
  expect_refused(bench, 0, exchange, lzp::StBadCurve, "X25519 on a binary entry");

  // a job that runs still counts its cycles
  auto result = bench.run(0, point_mul(0, in, scalar, out, 0));
  if (result.record.status != lzp::StOk || result.record.cycles == 0)
    fail("POINT_MUL after the refused jobs: status " + std::string(lzp::status_name(result.record.status)) +
         ", count " + std::to_string(result.record.cycles));

  // CURVE_LOAD from a ring outside CURVE_PERM
  bench.setup_ring(3);
  lzp::Descriptor denied = load;
  denied.curve = 5;
  expect_refused(bench, 3, denied, lzp::StCurveError, "CURVE_LOAD without permission");
}

}  // namespace tb
