// =============================================================================
// bignum.h : value wrapper around OpenSSL BIGNUM
// =============================================================================

#pragma once

#include <openssl/bn.h>

#include <cstdint>
#include <string>
#include <vector>

class Bn {
 public:
  Bn() : value_(BN_new()) {}
  explicit Bn(uint64_t word) : value_(BN_new()) { BN_set_word(value_, static_cast<BN_ULONG>(word)); }
  explicit Bn(const BIGNUM* other) : value_(BN_dup(other)) {}
  Bn(const Bn& other) : value_(BN_dup(other.value_)) {}
  Bn(Bn&& other) noexcept : value_(other.value_) { other.value_ = nullptr; }
  ~Bn() { BN_free(value_); }

  Bn& operator=(const Bn& other) {
    if (this != &other) BN_copy(value_, other.value_);
    return *this;
  }
  Bn& operator=(Bn&& other) noexcept {
    std::swap(value_, other.value_);
    return *this;
  }

  BIGNUM* get() { return value_; }
  const BIGNUM* get() const { return value_; }

  int bits() const { return BN_num_bits(value_); }
  bool is_zero() const { return BN_is_zero(value_); }
  bool bit(int index) const { return BN_is_bit_set(value_, index); }
  bool operator==(const Bn& other) const { return BN_cmp(value_, other.value_) == 0; }
  bool operator!=(const Bn& other) const { return !(*this == other); }
  bool operator<(const Bn& other) const { return BN_cmp(value_, other.value_) < 0; }

  std::string hex() const {
    char* text = BN_bn2hex(value_);
    std::string result(text);
    OPENSSL_free(text);
    return result;
  }

  // fixed-width byte strings, either byte order
  std::vector<uint8_t> bytes(size_t length, bool big_endian) const {
    std::vector<uint8_t> out(length, 0);
    if (big_endian)
      BN_bn2binpad(value_, out.data(), static_cast<int>(length));
    else
      BN_bn2lebinpad(value_, out.data(), static_cast<int>(length));
    return out;
  }

  static Bn from_bytes(const uint8_t* data, size_t length, bool big_endian) {
    Bn result;
    if (big_endian)
      BN_bin2bn(data, static_cast<int>(length), result.value_);
    else
      BN_lebin2bn(data, static_cast<int>(length), result.value_);
    return result;
  }

  static Bn from_hex(const char* text) {
    Bn result;
    BN_hex2bn(&result.value_, text);
    return result;
  }

 private:
  BIGNUM* value_;
};
