// =============================================================================
// curve.h : curve parameters and reference point arithmetic
// =============================================================================

#pragma once

#include <openssl/ec.h>

#include <cstdint>
#include <string>
#include <vector>

#include "bignum.h"

namespace lzp {

enum class FieldType : uint8_t { Binary = 0, Prime = 1, Montgomery = 2 };

struct Point {
  bool infinity = true;
  Bn x;
  Bn y;

  static Point at(const Bn& x_value, const Bn& y_value) {
    Point point;
    point.infinity = false;
    point.x = x_value;
    point.y = y_value;
    return point;
  }
  bool operator==(const Point& other) const {
    if (infinity || other.infinity) return infinity == other.infinity;
    return x == other.x && y == other.y;
  }
};

// Named curve read from OpenSSL at run time. Arithmetic below is the model's
// own affine code over BN_GF2m or BN_mod, kept apart from EC_POINT_mul, which
// serves as the independent check.
class Curve {
 public:
  static const Curve& named(const std::string& name);

  std::string name;
  int nid = 0;
  FieldType field = FieldType::Binary;
  int m = 0;
  int k1 = 0;
  int k2 = 0;
  int k3 = 0;
  int cofactor = 1;
  Bn p;
  Bn a;
  Bn b;
  Bn gx;
  Bn gy;
  Bn n;
  int field_bits = 0;
  int field_bytes = 0;
  int scalar_bytes = 0;
  EC_GROUP* group = nullptr;

  // CURVE_LOAD parameter block, header then six 72-byte values
  std::vector<uint8_t> parameter_block() const;

  // field
  bool in_field(const Bn& value) const;
  Bn add(const Bn& left, const Bn& right) const;
  Bn sub(const Bn& left, const Bn& right) const;
  Bn mul(const Bn& left, const Bn& right) const;
  Bn sqr(const Bn& value) const;
  Bn inv(const Bn& value) const;
  Bn sqrt(const Bn& value) const;

  // group
  bool on_curve(const Point& point) const;
  Point negate(const Point& point) const;
  Point add(const Point& left, const Point& right) const;
  Point dbl(const Point& point) const;
  Point mul(const Bn& scalar, const Point& point) const;
  Point generator() const { return Point::at(gx, gy); }

  // random point of the full group, and the checks OpenSSL makes
  Point random_point(uint64_t& state) const;
  Point openssl_mul(const Bn& scalar, const Point& point) const;
  bool openssl_on_curve(const Point& point) const;

 private:
  void load(const std::string& curve_name, int curve_nid);
};

}  // namespace lzp
