// =============================================================================
// helpers_key.h : RSA and FFDH keys, spans and jobs
// =============================================================================

#pragma once

#include <string>
#include <vector>

#include "helpers_long.h"
#include "model/longkey.h"

namespace tb {

// =============================================================================
// Keys
// =============================================================================

// Primes of exactly p_bits and q_bits bits from the case's seed, found with
// GMP and confirmed by OpenSSL, d = e^-1 mod lcm(p - 1, q - 1) and the CRT
// parts by OpenSSL. RSA_check_key must accept the key.
lzp::RsaKey rsa_key(Bench& bench, int p_bits, int q_bits, uint64_t e = 65537);
lzp::RsaKey rsa_key(Bench& bench, int n_bits);  // p and q of n_bits / 2

// a key from OpenSSL's own key generation, not reproducible from the seed
lzp::RsaKey rsa_key_openssl(int n_bits, uint64_t e = 65537);

// the key with d, dp and dq replaced by values that pass the component checks
// but not the release check
lzp::RsaKey rsa_key_inconsistent(Bench& bench, const lzp::RsaKey& key);

// the private components, for the leak check
void note_rsa_secrets(Bench& bench, const lzp::RsaKey& key);

// =============================================================================
// Independent results
// =============================================================================

// c^d mod n by OpenSSL's RSA private operation without padding, which it
// computes with the CRT parts, cross-checked against BN_mod_exp
Bn openssl_rsa_private(const lzp::RsaKey& key, const Bn& c);

// y^x mod p of a named group by DH_compute_key, or by BN_mod_exp for a peer
// that OpenSSL's public-key check refuses (outside the subgroup)
Bn openssl_dh(int group, const Bn& x, const Bn& y);

// =============================================================================
// Spans
// =============================================================================

enum class KeyRoute { Window, SecurePort, Mixed };  // Mixed alternates slot by slot

// Writes every slot of the image at first.. with its metadata, each accepted.
void load_span(Bench& bench, int ring, int first, const lzp::KeyImage& image, KeyRoute route);

// The 72L-byte image at a fresh address with the given offset.
uint64_t place_key_image(Bench& bench, const lzp::KeyImage& image, int misalign);

// =============================================================================
// Descriptors
// =============================================================================

// key at key_slot when KEY_IN_SLOT is in flags, else the image at key
lzp::Descriptor rsa_priv(uint64_t input, uint64_t key, uint64_t out, uint8_t flags, int slot);
lzp::Descriptor rsa_crt(uint64_t input, uint64_t key, uint64_t out, uint8_t flags, int slot);
lzp::Descriptor ffdh_keygen(int group, int slot, uint64_t out, uint8_t flags);
lzp::Descriptor ffdh(int group, uint64_t peer, uint64_t x, uint64_t out, uint8_t flags, int slot);

// =============================================================================
// RSA jobs
// =============================================================================

struct RsaRequest {
  lzp::RsaKey key;
  bool crt = true;
  bool in_slot = true;
  KeyRoute route = KeyRoute::Window;
  int ring = 0;
  int slot = 8;
  uint8_t flags = 0;  // IN_BIG, OUT_BIG; KEY_IN_SLOT follows in_slot
  Bn input;
  std::array<int, 3> offsets{};  // input, key image, out0
  uint64_t input_address = 0;    // fixed places, when not zero
  uint64_t out_address = 0;
  bool load_key = true;          // load the span or place the image first
  std::string what;
};

struct RsaRun {
  JobResult result;
  lzp::Descriptor descriptor;
  uint64_t out = 0;
};

// Sets up the key, runs the job and checks status, result (model and
// OpenSSL), draws and count class. The key stays loaded.
RsaRun run_rsa(Bench& bench, const RsaRequest& request);

// planned cycles of one job, for watchdogs only
uint64_t rsa_wait_limit(const lzp::RsaKey& key, bool crt);
uint64_t ffdh_wait_limit(int group);

}  // namespace tb
