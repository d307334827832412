// =============================================================================
// longkey.h : reference model of RSA and FFDH key objects
// =============================================================================

#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "model.h"

namespace lzp {

constexpr int SlotBytes     = KeyBits / 8;
constexpr int NumFfdhGroups = 6;

// header limits
constexpr int RsaPrivBitsMin = 256;
constexpr int RsaPrivBitsMax = 4096;
constexpr int RsaPrimeBitsMin = 128;
constexpr int RsaPrimeBitsMax = 2048;
constexpr int RsaExpBitsMin   = 2;
constexpr int RsaExpBitsMax   = 256;

// bytes of one part of a key image load
constexpr int KeyImagePart = 512;

// =============================================================================
// Named groups
// =============================================================================

struct FfdhGroup {
  std::string name;
  Bn p;
  Bn q;  // (p - 1) / 2
  int bits = 0;

  int words() const { return bits / 64; }        // Kp
  int span() const { return (words() + 8) / 9; }  // L
  int bytes() const { return bits / 8; }          // Lp
};

// primes read from OpenSSL, g = 2 for every group
const FfdhGroup& ffdh_group(int index);

// =============================================================================
// RSA keys and key objects
// =============================================================================

struct RsaKey {
  Bn n, e, d, p, q, dp, dq, qinv;
  int n_bits() const { return n.bits(); }
  int p_bits() const { return p.bits(); }
  int q_bits() const { return q.bits(); }
  std::string describe() const;
};

// component words K and span L of the two layouts
int rsa_priv_words(int n_bits);
int rsa_priv_span(int n_bits);
int rsa_crt_words(int p_bits, int q_bits);
int rsa_crt_span(int p_bits, int q_bits);

// result lengths Ln
int rsa_priv_bytes(int n_bits);
int rsa_crt_bytes(int p_bits, int q_bits);

// The bit string S of a span as 72L bytes (byte j = S bits [8j+7:8j]), the
// value of each slot and the metadata of each slot.
struct KeyImage {
  std::vector<uint8_t> bytes;
  std::vector<Bn> slots;
  std::vector<KeyMeta> meta;
  int span() const { return static_cast<int>(slots.size()); }
};

// Slot values and metadata of S, padded with zero bytes to 72L bytes. The
// head gets the given metadata, every other slot {CONT, key_slot, 0}.
KeyImage key_image(const std::vector<uint8_t>& bits, int span, const KeyMeta& head, int key_slot);

// header fields, for images with a chosen fault
struct RsaHeader {
  int a_bits = 0;  // bits(n), or bits(p) for RSA_CRT
  int b_bits = 0;  // 0, or bits(q) for RSA_CRT
  int e_bits = 0;
  Bn e;
};
RsaHeader rsa_header(const RsaKey& key, bool crt);
std::vector<uint8_t> rsa_header_bytes(const RsaHeader& header);

// S of an RSA key object at the formula's L: header, then the components in
// K words each
std::vector<uint8_t> rsa_bits(const RsaKey& key, bool crt);
KeyImage rsa_image(const RsaKey& key, bool crt, int key_slot);

// S of an FFDH key: x in the low Kp words
KeyImage ffdh_image(const Bn& x, int group, int key_slot);

// =============================================================================
// Programs
// =============================================================================

// y = b^d' mod n, d' = d + r*(e*d - 1)
Bn rsa_priv_model(const RsaKey& key, const Bn& b, uint64_t r);
// m = m2 + q*h from the blinded halves
Bn rsa_crt_model(const RsaKey& key, const Bn& c, uint64_t r1, uint64_t r2);
// x = (c mod (q - 1)) + 1 from the W draw words
Bn ffdh_secret(const FfdhGroup& group, const std::vector<uint64_t>& words);
// g^(x + r*(p - 1)) or y^(x + r*(p - 1)) mod p
Bn ffdh_power(const FfdhGroup& group, const Bn& base, const Bn& x, uint64_t r);

// slots key_slot .. key_slot + span - 1 that a job watches (first, count),
// from the descriptor and the slots as the model holds them
std::pair<int, int> long_key_window(const Model& model, const Descriptor& desc);

}  // namespace lzp
