// =============================================================================
// ladder.cpp : prime co-Z and XZ ladder steps on small fields
// =============================================================================

#include "ladder.h"

namespace lzp::small {

// ---------------------------------------------------------------------------
// Field and affine reference
// ---------------------------------------------------------------------------

uint64_t add(const Curve& curve, uint64_t left, uint64_t right) { return (left + right) % curve.p; }

uint64_t sub(const Curve& curve, uint64_t left, uint64_t right) { return (left + curve.p - right) % curve.p; }

uint64_t mul(const Curve& curve, uint64_t left, uint64_t right) { return left * right % curve.p; }

uint64_t inv(const Curve& curve, uint64_t value) {
  uint64_t result = 1;
  uint64_t base = value % curve.p;
  for (uint64_t exponent = curve.p - 2; exponent != 0; exponent >>= 1) {
    if (exponent & 1) result = mul(curve, result, base);
    base = mul(curve, base, base);
  }
  return result;
}

bool on_curve(const Curve& curve, const Affine& point) {
  if (point.infinity) return true;
  uint64_t right = add(curve, mul(curve, mul(curve, point.x, point.x), point.x), mul(curve, curve.a, point.x));
  return mul(curve, point.y, point.y) == add(curve, right, curve.b);
}

Affine affine_add(const Curve& curve, const Affine& left, const Affine& right) {
  if (left.infinity) return right;
  if (right.infinity) return left;

  uint64_t slope;
  if (left.x == right.x) {
    if (add(curve, left.y, right.y) == 0) return Affine{};
    uint64_t numerator = add(curve, mul(curve, 3, mul(curve, left.x, left.x)), curve.a);
    slope = mul(curve, numerator, inv(curve, mul(curve, 2, left.y)));
  } else {
    slope = mul(curve, sub(curve, right.y, left.y), inv(curve, sub(curve, right.x, left.x)));
  }

  Affine sum;
  sum.infinity = false;
  sum.x = sub(curve, sub(curve, mul(curve, slope, slope), left.x), right.x);
  sum.y = sub(curve, mul(curve, slope, sub(curve, left.x, sum.x)), left.y);
  return sum;
}

Affine double_and_add(const Curve& curve, uint64_t scalar, const Affine& point) {
  Affine result;
  for (int index = bit_length(scalar) - 1; index >= 0; --index) {
    result = affine_add(curve, result, result);
    if ((scalar >> index) & 1) result = affine_add(curve, result, point);
  }
  return result;
}

Affine generator(const Curve& curve) {
  Affine point;
  point.infinity = false;
  point.x = curve.gx;
  point.y = curve.gy;
  return point;
}

// ---------------------------------------------------------------------------
// Co-Z ladder
// ---------------------------------------------------------------------------

// tangent at the base point, j = 1
CozState coz_start(const Curve& curve, uint64_t field_draw) {
  const uint64_t r = field_draw;
  const uint64_t r2 = mul(curve, r, r);
  const uint64_t r3 = mul(curve, r2, r);
  const uint64_t x = mul(curve, curve.gx, r);

  uint64_t cube = mul(curve, mul(curve, x, x), x);
  uint64_t linear = mul(curve, mul(curve, curve.a, x), r2);
  uint64_t y = mul(curve, 4, add(curve, add(curve, cube, linear), mul(curve, curve.b, r3)));
  uint64_t slope = add(curve, mul(curve, 3, mul(curve, x, x)), mul(curve, curve.a, r2));
  uint64_t y_squared = mul(curve, y, y);

  CozState state;
  state.slope = slope;
  state.x_even = sub(curve, mul(curve, slope, slope), mul(curve, 3, mul(curve, x, y)));
  state.x_odd = 0;
  state.y_even = add(curve, mul(curve, 2, mul(curve, slope, state.x_even)), y_squared);
  state.y_odd = y_squared;
  state.scale = mul(curve, state.x_even, state.x_even);
  return state;
}

void coz_step(const Curve& curve, CozState& state, bool swap) {
  const uint64_t x_swap = swap ? state.x_odd : state.x_even;
  const uint64_t x_other = swap ? state.x_even : state.x_odd;

  uint64_t a1 = mul(curve, x_swap, state.scale);
  uint64_t a2 = mul(curve, x_other, state.scale);

  // Y_O of the last step
  if (state.pending) {
    state.y_odd = add(curve, state.pending_yrq, state.y_even);
    state.pending = false;
  }

  const uint64_t y_swap = swap ? state.y_odd : state.y_even;
  const uint64_t y_other = swap ? state.y_even : state.y_odd;

  uint64_t a4 = mul(curve, y_other, y_other);
  uint64_t a3 = mul(curve, y_swap, y_other);
  uint64_t zb = mul(curve, a1, a4);
  state.x_even = mul(curve, a4, a3);
  uint64_t j = sub(curve, a2, a3);
  state.slope = sub(curve, add(curve, j, a2), a4);
  uint64_t za = mul(curve, a2, j);
  uint64_t j2 = mul(curve, j, j);
  state.x_odd = add(curve, za, zb);
  uint64_t d = sub(curve, state.x_odd, state.x_even);
  state.scale = mul(curve, d, d);
  uint64_t yrq = mul(curve, state.slope, d);
  uint64_t yq3 = sub(curve, d, j2);
  state.y_even = mul(curve, yq3, a4);

  state.pending_yrq = yrq;
  state.pending = true;
}

// 12 X_G = m^2 - 4(X_E + X_O)
uint64_t coz_twelve_xg(const Curve& curve, const CozState& state) {
  uint64_t sum = add(curve, state.x_even, state.x_odd);
  return sub(curve, mul(curve, state.slope, state.slope), mul(curve, 4, sum));
}

// X_O holds jG after a zero bit, so it goes to the even XZ pair
XzState coz_handover(const Curve& curve, const CozState& state) {
  const uint64_t twelve_xg = coz_twelve_xg(curve, state);

  XzState xz;
  xz.x_even = mul(curve, curve.gx, add(curve, twelve_xg, mul(curve, 12, state.x_odd)));
  xz.z_even = twelve_xg;
  xz.x_odd = mul(curve, curve.gx, add(curve, twelve_xg, mul(curve, 12, state.x_even)));
  xz.z_odd = twelve_xg;
  return xz;
}

// ---------------------------------------------------------------------------
// XZ ladder
// ---------------------------------------------------------------------------

void xz_step(const Curve& curve, XzState& state, bool swap) {
  const uint64_t x_swap = swap ? state.x_odd : state.x_even;
  const uint64_t z_swap = swap ? state.z_odd : state.z_even;
  const uint64_t four_b = mul(curve, 4, curve.b);

  uint64_t t1 = mul(curve, state.x_even, state.z_odd);
  uint64_t t4 = mul(curve, state.z_even, state.z_odd);
  uint64_t zz = mul(curve, z_swap, z_swap);
  uint64_t t2 = mul(curve, state.x_odd, state.z_even);
  uint64_t xx = mul(curve, x_swap, x_swap);
  uint64_t xz = mul(curve, x_swap, z_swap);
  uint64_t t3 = mul(curve, state.x_even, state.x_odd);
  uint64_t a_zz = mul(curve, curve.a, zz);
  uint64_t zz2 = mul(curve, zz, zz);
  uint64_t zs = mul(curve, sub(curve, t1, t2), sub(curve, t1, t2));
  uint64_t xz3 = mul(curve, xz, zz);
  uint64_t a_t4 = mul(curve, curve.a, t4);
  uint64_t t2_double = mul(curve, sub(curve, xx, a_zz), sub(curve, xx, a_zz));
  uint64_t t4s = mul(curve, t4, t4);
  uint64_t b_zz2 = mul(curve, curve.b, zz2);
  uint64_t b_xz3 = mul(curve, four_b, xz3);
  uint64_t zp = mul(curve, xz, add(curve, xx, a_zz));
  uint64_t x_zs = mul(curve, curve.gx, zs);
  uint64_t uw = mul(curve, add(curve, t1, t2), add(curve, t3, a_t4));
  uint64_t bt = mul(curve, four_b, t4s);

  // double to the even pair, sum to the odd pair
  state.x_even = sub(curve, t2_double, mul(curve, 2, b_xz3));
  state.z_even = mul(curve, 4, add(curve, zp, b_zz2));
  state.x_odd = sub(curve, add(curve, mul(curve, 2, uw), bt), x_zs);
  state.z_odd = zs;
}

// ---------------------------------------------------------------------------
// Program
// ---------------------------------------------------------------------------

int bit_length(uint64_t value) {
  int bits = 0;
  while (value >> bits) ++bits;
  return bits;
}

int ladder_length(const Curve& curve) { return bit_length(curve.n) + 64; }

// T = 2^L mod n by L modular doublings of 1
uint64_t lowering_term(const Curve& curve, int length) {
  uint64_t term = 1 % curve.n;
  for (int step = 0; step < length; ++step) {
    term = 2 * term;
    if (term >= curve.n) term -= curve.n;
  }
  return term;
}

// s = ((k - T) mod n) + r*n
Scalar blinded_scalar(const Curve& curve, uint64_t k, uint64_t blinding_word, int length) {
  uint64_t term = lowering_term(curve, length);
  uint64_t lowered = (k % curve.n + curve.n - term) % curve.n;
  return static_cast<Scalar>(lowered) + static_cast<Scalar>(blinding_word) * curve.n;
}

LadderResult prime_ladder(const Curve& curve, Scalar scalar, int length, int coz_steps,
                          uint64_t field_draw, const CozObserver& observer) {
  bool previous = false;
  int index = length - 1;

  // co-Z part
  CozState coz = coz_start(curve, field_draw);
  for (int step = 1; step <= coz_steps; ++step, --index) {
    bool bit = (scalar >> index) & 1;
    coz_step(curve, coz, bit != previous);
    previous = bit;
    if (observer) observer(step, bit, coz);
  }

  // XZ tail
  XzState xz = coz_handover(curve, coz);
  for (; index >= 0; --index) {
    bool bit = (scalar >> index) & 1;
    xz_step(curve, xz, bit != previous);
    previous = bit;
  }

  // a zero shifted in, so the swap bit is the last scalar bit
  LadderResult result;
  result.x1 = previous ? xz.x_odd : xz.x_even;
  result.z1 = previous ? xz.z_odd : xz.z_even;
  result.x2 = previous ? xz.x_even : xz.x_odd;
  result.z2 = previous ? xz.z_even : xz.z_odd;
  return result;
}

// Okeya-Sakurai, with kP = -P taken when Z2 = 0
Affine recover_y(const Curve& curve, const LadderResult& result) {
  if (result.z1 == 0) return Affine{};

  Affine point;
  point.infinity = false;
  if (result.z2 == 0) {
    point.x = curve.gx;
    point.y = sub(curve, 0, curve.gy);
    return point;
  }

  const uint64_t x = curve.gx;
  const uint64_t z1_squared = mul(curve, result.z1, result.z1);
  uint64_t term_b = mul(curve, mul(curve, mul(curve, 2, curve.b), z1_squared), result.z2);
  uint64_t left = add(curve, mul(curve, curve.a, result.z1), mul(curve, x, result.x1));
  uint64_t right = add(curve, mul(curve, x, result.z1), result.x1);
  uint64_t difference = sub(curve, mul(curve, x, result.z1), result.x1);
  uint64_t numerator = add(curve, term_b, mul(curve, result.z2, mul(curve, left, right)));
  numerator = sub(curve, numerator, mul(curve, result.x2, mul(curve, difference, difference)));

  uint64_t two_y = mul(curve, 2, curve.gy);
  uint64_t denominator = mul(curve, mul(curve, two_y, z1_squared), result.z2);
  uint64_t inverse = inv(curve, denominator);
  point.x = mul(curve, mul(curve, mul(curve, mul(curve, two_y, result.z1), result.z2), result.x1), inverse);
  point.y = mul(curve, numerator, inverse);
  return point;
}

}  // namespace lzp::small
