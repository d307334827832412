// =============================================================================
// ladder.h : prime co-Z and XZ ladder steps on small fields
// =============================================================================

#pragma once

#include <cstdint>
#include <functional>
#include <string>

namespace lzp::small {

using Scalar = unsigned __int128;

// y^2 = x^3 + ax + b over GF(p), p below 2^31, h = 1
struct Curve {
  std::string name;
  uint64_t p = 0;
  uint64_t a = 0;
  uint64_t b = 0;
  uint64_t gx = 0;
  uint64_t gy = 0;
  uint64_t n = 0;
};

struct Affine {
  bool infinity = true;
  uint64_t x = 0;
  uint64_t y = 0;
};

// ---------------------------------------------------------------------------
// Field and affine reference
// ---------------------------------------------------------------------------

uint64_t add(const Curve& curve, uint64_t left, uint64_t right);
uint64_t sub(const Curve& curve, uint64_t left, uint64_t right);
uint64_t mul(const Curve& curve, uint64_t left, uint64_t right);
uint64_t inv(const Curve& curve, uint64_t value);

bool on_curve(const Curve& curve, const Affine& point);
Affine affine_add(const Curve& curve, const Affine& left, const Affine& right);
Affine double_and_add(const Curve& curve, uint64_t scalar, const Affine& point);
Affine generator(const Curve& curve);

// ---------------------------------------------------------------------------
// Ladder state
// ---------------------------------------------------------------------------

// X and Y hold Q = jG and R = -(j + 1)G. Y_O of a step is formed after the
// first two products of the next step, so its sum waits in pending_yrq.
struct CozState {
  uint64_t x_even = 0;
  uint64_t x_odd = 0;
  uint64_t y_even = 0;
  uint64_t y_odd = 0;
  uint64_t slope = 0;
  uint64_t scale = 0;
  uint64_t pending_yrq = 0;
  bool pending = false;
};

struct XzState {
  uint64_t x_even = 0;
  uint64_t z_even = 0;
  uint64_t x_odd = 0;
  uint64_t z_odd = 0;
};

// kP in (x1, z1), (k + 1)P in (x2, z2)
struct LadderResult {
  uint64_t x1 = 0;
  uint64_t z1 = 0;
  uint64_t x2 = 0;
  uint64_t z2 = 0;
};

CozState coz_start(const Curve& curve, uint64_t field_draw);
void coz_step(const Curve& curve, CozState& state, bool swap);
uint64_t coz_twelve_xg(const Curve& curve, const CozState& state);
XzState coz_handover(const Curve& curve, const CozState& state);
void xz_step(const Curve& curve, XzState& state, bool swap);

// ---------------------------------------------------------------------------
// Program
// ---------------------------------------------------------------------------

int bit_length(uint64_t value);
int ladder_length(const Curve& curve);
uint64_t lowering_term(const Curve& curve, int length);
Scalar blinded_scalar(const Curve& curve, uint64_t k, uint64_t blinding_word, int length);

// called after every co-Z step with the step number (from 1) and its bit
using CozObserver = std::function<void(int step, bool bit, const CozState& state)>;

LadderResult prime_ladder(const Curve& curve, Scalar scalar, int length, int coz_steps,
                          uint64_t field_draw, const CozObserver& observer);
Affine recover_y(const Curve& curve, const LadderResult& result);

}  // namespace lzp::small
