// =============================================================================
// coz_ladder_check.cpp : co-Z ladder hand-over against double-and-add
// =============================================================================

#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "ladder.h"

using lzp::small::Affine;
using lzp::small::CozState;
using lzp::small::Curve;
using lzp::small::Scalar;

namespace {

constexpr int kXzTailSteps = 67;
constexpr uint64_t kSeed = 0x636f7a6c61646472ULL;

struct Tally {
  int passed = 0;
  int failed = 0;
};

void report(Tally& tally, bool ok, const std::string& name, const std::string& detail) {
  std::printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  if (ok)
    ++tally.passed;
  else
    ++tally.failed;
}

uint64_t splitmix(uint64_t& state) {
  uint64_t value = (state += 0x9e3779b97f4a7c15ULL);
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ULL;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebULL;
  return value ^ (value >> 31);
}

bool is_prime(uint64_t value) {
  if (value < 2) return false;
  for (uint64_t divisor = 2; divisor * divisor <= value; ++divisor)
    if (value % divisor == 0) return false;
  return true;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

bool read_curves(const std::string& path, std::vector<Curve>& curves) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Curve curve;
    if (!(fields >> curve.name >> curve.p >> curve.a >> curve.b >> curve.gx >> curve.gy >> curve.n)) return false;
    curves.push_back(curve);
  }
  return !curves.empty();
}

// A step fails when it starts from Q = R (2j + 1 = 0 mod n) or produces O
// (j = 0 or -1 mod n). A state with Q = R is handed over without harm.
bool exceptional(uint64_t start, uint64_t j, uint64_t n) {
  return (2 * start + 1) % n == 0 || j == 0 || j == n - 1;
}

// ---------------------------------------------------------------------------
// Curve checks
// ---------------------------------------------------------------------------

std::string curve_problem(const Curve& curve) {
  if (!is_prime(curve.p) || curve.p < 5 || curve.p >= (1ULL << 31)) return "p is not a prime below 2^31";
  if (!is_prime(curve.n) || curve.n % 2 == 0 || curve.n % 3 == 0) return "n is not a prime prime to 6";
  uint64_t a3 = lzp::small::mul(curve, lzp::small::mul(curve, curve.a, curve.a), curve.a);
  uint64_t b2 = lzp::small::mul(curve, curve.b, curve.b);
  if (lzp::small::add(curve, lzp::small::mul(curve, 4, a3), lzp::small::mul(curve, 27, b2)) == 0)
    return "singular curve";
  Affine base = lzp::small::generator(curve);
  if (curve.gx == 0) return "x_G = 0 runs the XZ ladder only";
  if (!lzp::small::on_curve(curve, base)) return "G is off the curve";
  if (!lzp::small::double_and_add(curve, curve.n, base).infinity) return "n*G != O";

  // h = 1, points counted by Euler's criterion
  uint64_t count = 1;
  for (uint64_t x = 0; x < curve.p; ++x) {
    Affine point;
    point.x = x;
    uint64_t right = lzp::small::add(
        curve, lzp::small::mul(curve, lzp::small::mul(curve, x, x), x),
        lzp::small::add(curve, lzp::small::mul(curve, curve.a, x), curve.b));
    if (right == 0) {
      count += 1;
      continue;
    }
    uint64_t power = 1;
    uint64_t base_value = right;
    for (uint64_t exponent = (curve.p - 1) / 2; exponent != 0; exponent >>= 1) {
      if (exponent & 1) power = lzp::small::mul(curve, power, base_value);
      base_value = lzp::small::mul(curve, base_value, base_value);
    }
    if (power == 1) count += 2;
  }
  if (count != curve.n) return "group order " + std::to_string(count) + " is not n";
  return "";
}

// ---------------------------------------------------------------------------
// Every scalar for one blinding word
// ---------------------------------------------------------------------------

struct Sweep {
  int wrong_results = 0;
  int exceptional_steps = 0;
  int bad_states = 0;
  std::string first;
};

void note(Sweep& sweep, const std::string& text) {
  if (sweep.first.empty()) sweep.first = text;
}

bool x_matches(const Curve& curve, uint64_t twelve_xg, uint64_t x_register, const Affine& expected) {
  if (expected.infinity) return false;
  uint64_t left = lzp::small::mul(curve, curve.gx, lzp::small::add(curve, twelve_xg, lzp::small::mul(curve, 12, x_register)));
  return left == lzp::small::mul(curve, expected.x, twelve_xg);
}

bool xz_matches(const Curve& curve, uint64_t x, uint64_t z, const Affine& expected) {
  if (expected.infinity) return z == 0;
  return z != 0 && x == lzp::small::mul(curve, expected.x, z);
}

Sweep sweep_scalars(const Curve& curve, uint64_t blinding_word, const std::vector<Affine>& multiples, uint64_t& draws) {
  const int length = lzp::small::ladder_length(curve);
  const int coz_steps = length - kXzTailSteps;
  Sweep sweep;

  for (uint64_t k = 0; k < curve.n; ++k) {
    Scalar scalar = lzp::small::blinded_scalar(curve, k, blinding_word, length);
    uint64_t field_draw = 1 + splitmix(draws) % (curve.p - 1);
    uint64_t j = 1;
    std::string where = "k=" + std::to_string(k);

    // co-Z state after every step: x values against jG and (j + 1)G
    auto observer = [&](int step, bool bit, const CozState& state) {
      uint64_t start = j;
      j = (2 * j + (bit ? 1 : 0)) % curve.n;
      if (exceptional(start, j, curve.n)) {
        ++sweep.exceptional_steps;
        note(sweep, where + ": exceptional co-Z state at step " + std::to_string(step));
        return;
      }
      uint64_t twelve_xg = lzp::small::coz_twelve_xg(curve, state);
      const uint64_t x_q = bit ? state.x_even : state.x_odd;
      const uint64_t x_r = bit ? state.x_odd : state.x_even;
      if (state.scale == 0 || twelve_xg == 0 || !x_matches(curve, twelve_xg, x_q, multiples[j]) ||
          !x_matches(curve, twelve_xg, x_r, multiples[j + 1])) {
        ++sweep.bad_states;
        note(sweep, where + ": co-Z state wrong after step " + std::to_string(step));
      }
    };

    lzp::small::LadderResult result =
        lzp::small::prime_ladder(curve, scalar, length, coz_steps, field_draw, observer);

    // kG and (k + 1)G, then the recovered point
    bool ok = xz_matches(curve, result.x1, result.z1, multiples[k]) &&
              xz_matches(curve, result.x2, result.z2, multiples[k + 1]);
    Affine point = lzp::small::recover_y(curve, result);
    const Affine& expected = multiples[k];
    if (point.infinity != expected.infinity ||
        (!point.infinity && (point.x != expected.x || point.y != expected.y)))
      ok = false;
    if (!ok) {
      ++sweep.wrong_results;
      note(sweep, where + ": ladder result differs from double-and-add");
    }
  }
  return sweep;
}

// ---------------------------------------------------------------------------
// First co-Z step count that can meet an exceptional case
// ---------------------------------------------------------------------------

// After t steps j = 2^t + (top t bits of s), and s runs over [0, n*2^64)
// for all k and r, so the prefix takes every value up to (n*2^64 - 1) >> (L - t).
struct Breakpoint {
  int steps = 0;
  uint64_t k = 0;
  uint64_t blinding_word = 0;
};

bool reach(const Curve& curve, int steps, uint64_t target, Breakpoint& witness) {
  const int length = lzp::small::ladder_length(curve);
  const Scalar power = static_cast<Scalar>(1) << steps;
  const Scalar last_prefix = ((static_cast<Scalar>(curve.n) << 64) - 1) >> (length - steps);
  uint64_t offset = static_cast<uint64_t>((curve.n - power % curve.n + target) % curve.n);
  if (offset > last_prefix) return false;

  Scalar scalar = static_cast<Scalar>(offset) << (length - steps);
  uint64_t lowered = static_cast<uint64_t>(scalar % curve.n);
  witness.blinding_word = static_cast<uint64_t>(scalar / curve.n);
  witness.k = (lowered + lzp::small::lowering_term(curve, length)) % curve.n;
  return true;
}

Breakpoint first_exception(const Curve& curve) {
  const int length = lzp::small::ladder_length(curve);
  Breakpoint earliest;
  for (int step = 1; step <= length; ++step) {
    earliest.steps = step;
    if (reach(curve, step, 0, earliest) || reach(curve, step, curve.n - 1, earliest)) return earliest;
    if (step > 1 && reach(curve, step - 1, (curve.n - 1) / 2, earliest)) return earliest;
  }
  earliest.steps = length + 1;
  return earliest;
}

}  // namespace

int main(int argc, char** argv) {
  Tally tally;
  std::vector<Curve> curves;
  if (argc != 2 || !read_curves(argv[1], curves)) {
    report(tally, false, "curves", std::string("cannot read ") + (argc == 2 ? argv[1] : "(no file given)"));
    std::printf("coz_ladder: %d passed, %d failed\n", tally.passed, tally.failed);
    return 1;
  }

  // blinding words: 0, 1, 2^64 - 1 and three from the seed
  uint64_t seed = kSeed;
  std::vector<uint64_t> blinding_words = {0, 1, ~0ULL};
  for (int index = 0; index < 3; ++index) blinding_words.push_back(splitmix(seed));

  for (const Curve& curve : curves) {
    std::string problem = curve_problem(curve);
    report(tally, problem.empty(), curve.name + " parameters", problem);
    if (!problem.empty()) continue;

    const int length = lzp::small::ladder_length(curve);
    const int coz_steps = length - kXzTailSteps;
    std::printf("INFO %s: p=%llu n=%llu bits(n)=%d L=%d co-Z steps=%d\n", curve.name.c_str(),
                static_cast<unsigned long long>(curve.p), static_cast<unsigned long long>(curve.n),
                lzp::small::bit_length(curve.n), length, coz_steps);

    // kG by double-and-add for k = 0 to n
    std::vector<Affine> multiples(curve.n + 1);
    for (uint64_t k = 0; k <= curve.n; ++k)
      multiples[k] = lzp::small::double_and_add(curve, k, lzp::small::generator(curve));

    uint64_t draws = seed ^ curve.n;
    for (uint64_t blinding_word : blinding_words) {
      Sweep sweep = sweep_scalars(curve, blinding_word, multiples, draws);
      bool ok = sweep.wrong_results == 0 && sweep.exceptional_steps == 0 && sweep.bad_states == 0;
      std::string detail = std::to_string(sweep.wrong_results) + " wrong results, " +
                           std::to_string(sweep.exceptional_steps) + " exceptional co-Z states, " +
                           std::to_string(sweep.bad_states) + " wrong co-Z states";
      if (!ok) detail += ", first " + sweep.first;
      report(tally, ok, curve.name + " r=" + hex(blinding_word) + " every k", detail);
    }

    // the argument holds when no co-Z step up to L - 67 is exceptional
    Breakpoint earliest = first_exception(curve);
    bool holds = earliest.steps > coz_steps;
    std::string detail = "first exceptional co-Z state after " + std::to_string(earliest.steps) + " steps (L - " +
                         std::to_string(length - earliest.steps) + "), k=" + std::to_string(earliest.k) +
                         " r=" + hex(earliest.blinding_word);
    if (earliest.steps > length) detail = "no exceptional co-Z state within L steps";
    report(tally, holds, curve.name + " co-Z bound", detail);

    // that k and r with the hand-over that late
    if (earliest.steps <= length) {
      Scalar scalar = lzp::small::blinded_scalar(curve, earliest.k, earliest.blinding_word, length);
      lzp::small::LadderResult result =
          lzp::small::prime_ladder(curve, scalar, length, earliest.steps, 1 + splitmix(draws) % (curve.p - 1), nullptr);
      bool right = xz_matches(curve, result.x1, result.z1, multiples[earliest.k]) &&
                   xz_matches(curve, result.x2, result.z2, multiples[earliest.k + 1]);
      std::printf("INFO %s: with the hand-over after %d co-Z steps, k=%llu r=%s gives %s result\n",
                  curve.name.c_str(), earliest.steps, static_cast<unsigned long long>(earliest.k),
                  hex(earliest.blinding_word).c_str(), right ? "the right" : "a wrong");
    }
  }

  std::printf("coz_ladder: %d passed, %d failed\n", tally.passed, tally.failed);
  return tally.failed == 0 ? 0 : 1;
}
