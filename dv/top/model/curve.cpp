// =============================================================================
// curve.cpp : curve parameters and reference point arithmetic
// =============================================================================

#include "curve.h"

#include <openssl/err.h>
#include <openssl/obj_mac.h>

#include <map>
#include <memory>
#include <stdexcept>

namespace lzp {

namespace {

BN_CTX* context() {
  static BN_CTX* shared = BN_CTX_new();
  return shared;
}

uint64_t next_random(uint64_t& state) {
  state += 0x9E3779B97F4A7C15ull;
  uint64_t z = state;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

Bn random_bits(uint64_t& state, int bits) {
  std::vector<uint8_t> raw((bits + 7) / 8);
  for (auto& byte : raw) byte = static_cast<uint8_t>(next_random(state));
  Bn value = Bn::from_bytes(raw.data(), raw.size(), true);
  BN_mask_bits(value.get(), bits);
  return value;
}

}  // namespace

// =============================================================================
// Parameters
// =============================================================================

const Curve& Curve::named(const std::string& name) {
  static std::map<std::string, std::unique_ptr<Curve>> table;
  auto found = table.find(name);
  if (found != table.end()) return *found->second;

  static const std::map<std::string, int> nids = {
      {"sect163k1", NID_sect163k1}, {"sect233k1", NID_sect233k1},
      {"sect283k1", NID_sect283k1}, {"sect571r1", NID_sect571r1},
      {"secp256r1", NID_X9_62_prime256v1}, {"secp384r1", NID_secp384r1},
      {"secp521r1", NID_secp521r1}, {"secp128r2", NID_secp128r2}};
  auto nid = nids.find(name);
  if (nid == nids.end()) throw std::runtime_error("unknown curve " + name);

  auto curve = std::make_unique<Curve>();
  curve->load(name, nid->second);
  return *table.emplace(name, std::move(curve)).first->second;
}

void Curve::load(const std::string& curve_name, int curve_nid) {
  name = curve_name;
  nid = curve_nid;
  group = EC_GROUP_new_by_curve_name(nid);
  if (!group) throw std::runtime_error("OpenSSL has no curve " + name);

  EC_GROUP_get_curve(group, p.get(), a.get(), b.get(), context());
  n = Bn(EC_GROUP_get0_order(group));
  cofactor = static_cast<int>(BN_get_word(EC_GROUP_get0_cofactor(group)));
  const EC_POINT* base = EC_GROUP_get0_generator(group);
  EC_POINT_get_affine_coordinates(group, base, gx.get(), gy.get(), context());

  if (EC_GROUP_get_field_type(group) == NID_X9_62_characteristic_two_field) {
    field = FieldType::Binary;
    int terms[8] = {0};
    int count = BN_GF2m_poly2arr(p.get(), terms, 8);
    m = terms[0];
    // middle terms from the highest down, k2 = k3 = 0 for a trinomial
    k1 = terms[1];
    if (count == 6) {  // terms plus the -1 terminator
      k2 = terms[2];
      k3 = terms[3];
    }
    field_bits = m;
  } else {
    field = FieldType::Prime;
    field_bits = p.bits();
  }
  field_bytes = (field_bits + 7) / 8;
  scalar_bytes = (n.bits() + 7) / 8;
}

std::vector<uint8_t> Curve::parameter_block() const {
  constexpr size_t HeaderBytes = 16;
  constexpr size_t ValueBytes  = 72;
  std::vector<uint8_t> block(HeaderBytes + 6 * ValueBytes, 0);

  auto put16 = [&](size_t offset, int value) {
    block[offset]     = static_cast<uint8_t>(value);
    block[offset + 1] = static_cast<uint8_t>(value >> 8);
  };
  block[0] = static_cast<uint8_t>(field);
  block[1] = static_cast<uint8_t>(cofactor);
  put16(2, m);
  put16(4, k1);
  put16(6, k2);
  put16(8, k3);

  // p is ignored for binary curves and is written as zero there
  const Bn zero;
  const Bn* values[6] = {field == FieldType::Binary ? &zero : &p, &a, &b, &gx, &gy, &n};
  for (int i = 0; i < 6; ++i) {
    auto bytes = values[i]->bytes(ValueBytes, false);
    std::copy(bytes.begin(), bytes.end(), block.begin() + HeaderBytes + i * ValueBytes);
  }
  return block;
}

// =============================================================================
// Field
// =============================================================================

bool Curve::in_field(const Bn& value) const {
  if (field == FieldType::Binary) return value.bits() <= m;
  return value < p;
}

Bn Curve::add(const Bn& left, const Bn& right) const {
  Bn result;
  if (field == FieldType::Binary)
    BN_GF2m_add(result.get(), left.get(), right.get());
  else
    BN_mod_add(result.get(), left.get(), right.get(), p.get(), context());
  return result;
}

Bn Curve::sub(const Bn& left, const Bn& right) const {
  Bn result;
  if (field == FieldType::Binary)
    BN_GF2m_add(result.get(), left.get(), right.get());
  else
    BN_mod_sub(result.get(), left.get(), right.get(), p.get(), context());
  return result;
}

Bn Curve::mul(const Bn& left, const Bn& right) const {
  Bn result;
  if (field == FieldType::Binary)
    BN_GF2m_mod_mul(result.get(), left.get(), right.get(), p.get(), context());
  else
    BN_mod_mul(result.get(), left.get(), right.get(), p.get(), context());
  return result;
}

Bn Curve::sqr(const Bn& value) const {
  Bn result;
  if (field == FieldType::Binary)
    BN_GF2m_mod_sqr(result.get(), value.get(), p.get(), context());
  else
    BN_mod_sqr(result.get(), value.get(), p.get(), context());
  return result;
}

Bn Curve::inv(const Bn& value) const {
  Bn result;
  if (field == FieldType::Binary)
    BN_GF2m_mod_inv(result.get(), value.get(), p.get(), context());
  else
    BN_mod_inverse(result.get(), value.get(), p.get(), context());
  return result;
}

Bn Curve::sqrt(const Bn& value) const {
  Bn result;
  if (field == FieldType::Binary)
    BN_GF2m_mod_sqrt(result.get(), value.get(), p.get(), context());
  else
    BN_mod_sqrt(result.get(), value.get(), p.get(), context());
  return result;
}

// =============================================================================
// Group
// =============================================================================

bool Curve::on_curve(const Point& point) const {
  if (point.infinity) return false;
  if (!in_field(point.x) || !in_field(point.y)) return false;
  const Bn& x = point.x;
  const Bn& y = point.y;
  if (field == FieldType::Binary) {
    Bn left  = add(sqr(y), mul(x, y));
    Bn x2    = sqr(x);
    Bn right = add(add(mul(x2, x), mul(a, x2)), b);
    return left == right;
  }
  Bn right = add(add(mul(sqr(x), x), mul(a, x)), b);
  return sqr(y) == right;
}

Point Curve::negate(const Point& point) const {
  if (point.infinity) return point;
  if (field == FieldType::Binary) return Point::at(point.x, add(point.x, point.y));
  return Point::at(point.x, sub(Bn(), point.y));
}

Point Curve::dbl(const Point& point) const {
  if (point.infinity) return point;
  const Bn& x = point.x;
  const Bn& y = point.y;
  if (field == FieldType::Binary) {
    if (x.is_zero()) return Point();
    Bn lambda = add(x, mul(y, inv(x)));
    Bn x3     = add(add(sqr(lambda), lambda), a);
    Bn y3     = add(sqr(x), mul(add(lambda, Bn(1)), x3));
    return Point::at(x3, y3);
  }
  if (y.is_zero()) return Point();
  Bn three_x2 = mul(Bn(3), sqr(x));
  Bn lambda   = mul(add(three_x2, a), inv(add(y, y)));
  Bn x3       = sub(sqr(lambda), add(x, x));
  Bn y3       = sub(mul(lambda, sub(x, x3)), y);
  return Point::at(x3, y3);
}

Point Curve::add(const Point& left, const Point& right) const {
  if (left.infinity) return right;
  if (right.infinity) return left;
  if (left.x == right.x) {
    if (left.y == right.y) return dbl(left);
    return Point();
  }
  Bn lambda = mul(sub(right.y, left.y), inv(sub(right.x, left.x)));
  if (field == FieldType::Binary) {
    Bn x3 = add(add(add(sqr(lambda), lambda), add(left.x, right.x)), a);
    Bn y3 = add(add(mul(lambda, add(left.x, x3)), x3), left.y);
    return Point::at(x3, y3);
  }
  Bn x3 = sub(sqr(lambda), add(left.x, right.x));
  Bn y3 = sub(mul(lambda, sub(left.x, x3)), left.y);
  return Point::at(x3, y3);
}

Point Curve::mul(const Bn& scalar, const Point& point) const {
  Point result;
  for (int i = scalar.bits() - 1; i >= 0; --i) {
    result = dbl(result);
    if (scalar.bit(i)) result = add(result, point);
  }
  return result;
}

Point Curve::random_point(uint64_t& state) const {
  for (;;) {
    Bn x = field == FieldType::Binary ? random_bits(state, m) : random_bits(state, field_bits);
    if (!in_field(x) || x.is_zero()) continue;
    if (field == FieldType::Binary) {
      // y = x*z with z^2 + z = x + a + b/x^2
      Bn beta = add(add(x, a), mul(b, inv(sqr(x))));
      Bn z;
      if (!BN_GF2m_mod_solve_quad(z.get(), beta.get(), p.get(), context())) {
        ERR_clear_error();
        continue;
      }
      Point point = Point::at(x, mul(x, z));
      if (next_random(state) & 1) point = negate(point);
      if (on_curve(point)) return point;
      continue;
    }
    Bn rhs = add(add(mul(sqr(x), x), mul(a, x)), b);
    Bn y;
    if (!BN_mod_sqrt(y.get(), rhs.get(), p.get(), context())) {
      ERR_clear_error();
      continue;
    }
    Point point = Point::at(x, y);
    if (on_curve(point)) return point;
  }
}

Point Curve::openssl_mul(const Bn& scalar, const Point& point) const {
  EC_POINT* input  = EC_POINT_new(group);
  EC_POINT* output = EC_POINT_new(group);
  Point result;
  if (EC_POINT_set_affine_coordinates(group, input, point.x.get(), point.y.get(), context()) &&
      EC_POINT_mul(group, output, nullptr, input, scalar.get(), context()) &&
      !EC_POINT_is_at_infinity(group, output)) {
    result.infinity = false;
    EC_POINT_get_affine_coordinates(group, output, result.x.get(), result.y.get(), context());
  }
  EC_POINT_free(input);
  EC_POINT_free(output);
  return result;
}

bool Curve::openssl_on_curve(const Point& point) const {
  EC_POINT* input = EC_POINT_new(group);
  bool valid = EC_POINT_set_affine_coordinates(group, input, point.x.get(), point.y.get(),
                                               context()) &&
               EC_POINT_is_on_curve(group, input, context()) == 1;
  EC_POINT_free(input);
  return valid;
}

}  // namespace lzp
