// =============================================================================
// longkey.cpp : reference model of RSA and FFDH key objects
// =============================================================================

#include "longkey.h"

#include <openssl/bn.h>
#include <openssl/core_names.h>
#include <openssl/evp.h>

#include <algorithm>
#include <array>
#include <cstdio>
#include <memory>
#include <stdexcept>

#include "modexp.h"

namespace lzp {

namespace {

int ceil_div(int a, int b) { return (a + b - 1) / b; }

int get16(const std::vector<uint8_t>& bytes, int offset) { return bytes[offset] | bytes[offset + 1] << 8; }

Bn field(const std::vector<uint8_t>& bytes, size_t offset, size_t length) {
  return Bn::from_bytes(bytes.data() + offset, length, false);
}

void put(std::vector<uint8_t>& bytes, size_t offset, const Bn& value, size_t length) {
  auto part = value.bytes(length, false);
  std::copy(part.begin(), part.end(), bytes.begin() + offset);
}

Bn sub_word(const Bn& a, uint64_t b) {
  Bn result = a;
  BN_sub_word(result.get(), static_cast<BN_ULONG>(b));
  return result;
}

// a + r*m
Bn add_multiple(const Bn& a, uint64_t r, const Bn& m) {
  Bn product = m;
  BN_mul_word(product.get(), static_cast<BN_ULONG>(r));
  Bn result;
  BN_add(result.get(), a.get(), product.get());
  return result;
}

Bn group_prime(const char* name) {
  std::unique_ptr<EVP_PKEY_CTX, decltype(&EVP_PKEY_CTX_free)> context(EVP_PKEY_CTX_new_from_name(nullptr, "DH", nullptr),
                                                                       EVP_PKEY_CTX_free);
  EVP_PKEY* parameters = nullptr;
  OSSL_PARAM request[] = {OSSL_PARAM_construct_utf8_string(OSSL_PKEY_PARAM_GROUP_NAME, const_cast<char*>(name), 0),
                          OSSL_PARAM_construct_end()};
  BIGNUM* p = nullptr;
  if (!context || EVP_PKEY_paramgen_init(context.get()) <= 0 || EVP_PKEY_CTX_set_params(context.get(), request) <= 0 ||
      EVP_PKEY_paramgen(context.get(), &parameters) <= 0 ||
      EVP_PKEY_get_bn_param(parameters, OSSL_PKEY_PARAM_FFC_P, &p) <= 0)
    throw std::runtime_error(std::string("OpenSSL has no group ") + name);
  Bn value(p);
  BN_free(p);
  EVP_PKEY_free(parameters);
  return value;
}

}  // namespace

// =============================================================================
// Named groups
// =============================================================================

const FfdhGroup& ffdh_group(int index) {
  static const std::vector<FfdhGroup> groups = [] {
    static const char* const names[NumFfdhGroups] = {"ffdhe2048", "ffdhe3072", "ffdhe4096",
                                                     "modp_2048", "modp_3072", "modp_4096"};
    std::vector<FfdhGroup> table;
    for (const char* name : names) {
      FfdhGroup group;
      group.name = name;
      group.p = group_prime(name);
      group.bits = group.p.bits();
      group.q = sub_word(group.p, 1);
      BN_rshift1(group.q.get(), group.q.get());
      table.push_back(group);
    }

    // the RFC 3526 primes by their second route
    Bn modp[3];
    BN_get_rfc3526_prime_2048(modp[0].get());
    BN_get_rfc3526_prime_3072(modp[1].get());
    BN_get_rfc3526_prime_4096(modp[2].get());
    for (int i = 0; i < 3; ++i)
      if (table[3 + i].p != modp[i]) throw std::runtime_error("OpenSSL's two routes to " + table[3 + i].name + " differ");
    return table;
  }();
  return groups.at(static_cast<size_t>(index));
}

// =============================================================================
// RSA key objects
// =============================================================================

std::string RsaKey::describe() const {
  char text[96];
  std::snprintf(text, sizeof text, "RSA n %d bits (p %d, q %d), e %d bits", n_bits(), p_bits(), q_bits(), e.bits());
  return text;
}

int rsa_priv_words(int n_bits) { return ceil_div(n_bits, 64); }
int rsa_priv_span(int n_bits) { return 1 + ceil_div(2 * rsa_priv_words(n_bits), 9); }
int rsa_crt_words(int p_bits, int q_bits) { return ceil_div(std::max(p_bits, q_bits), 64); }
int rsa_crt_span(int p_bits, int q_bits) { return 1 + ceil_div(5 * rsa_crt_words(p_bits, q_bits), 9); }
int rsa_priv_bytes(int n_bits) { return ceil_div(n_bits, 8); }
int rsa_crt_bytes(int p_bits, int q_bits) { return ceil_div(p_bits + q_bits, 8); }

KeyImage key_image(const std::vector<uint8_t>& bits, int span, const KeyMeta& head, int key_slot) {
  KeyImage image;
  image.bytes = bits;
  image.bytes.resize(static_cast<size_t>(SlotBytes) * span, 0);
  for (int i = 0; i < span; ++i) {
    image.slots.push_back(field(image.bytes, static_cast<size_t>(SlotBytes) * i, SlotBytes));
    image.meta.push_back(i == 0 ? head : KeyMeta::cont(key_slot));
  }
  return image;
}

RsaHeader rsa_header(const RsaKey& key, bool crt) {
  RsaHeader header;
  header.a_bits = crt ? key.p_bits() : key.n_bits();
  header.b_bits = crt ? key.q_bits() : 0;
  header.e_bits = key.e.bits();
  header.e = key.e;
  return header;
}

std::vector<uint8_t> rsa_header_bytes(const RsaHeader& header) {
  std::vector<uint8_t> bytes(SlotBytes, 0);
  for (int i = 0; i < 2; ++i) {
    bytes[i] = static_cast<uint8_t>(header.a_bits >> (8 * i));
    bytes[2 + i] = static_cast<uint8_t>(header.b_bits >> (8 * i));
    bytes[4 + i] = static_cast<uint8_t>(header.e_bits >> (8 * i));
  }
  put(bytes, 8, header.e, 32);
  return bytes;
}

std::vector<uint8_t> rsa_bits(const RsaKey& key, bool crt) {
  int words = crt ? rsa_crt_words(key.p_bits(), key.q_bits()) : rsa_priv_words(key.n_bits());
  int span = crt ? rsa_crt_span(key.p_bits(), key.q_bits()) : rsa_priv_span(key.n_bits());
  std::vector<uint8_t> bytes = rsa_header_bytes(rsa_header(key, crt));
  bytes.resize(static_cast<size_t>(SlotBytes) * span, 0);
  std::vector<const Bn*> parts;
  if (crt)
    parts = {&key.p, &key.q, &key.dp, &key.dq, &key.qinv};
  else
    parts = {&key.n, &key.d};
  for (size_t c = 0; c < parts.size(); ++c) put(bytes, SlotBytes + 8ull * words * c, *parts[c], 8ull * words);
  return bytes;
}

KeyImage rsa_image(const RsaKey& key, bool crt, int key_slot) {
  int span = crt ? rsa_crt_span(key.p_bits(), key.q_bits()) : rsa_priv_span(key.n_bits());
  return key_image(rsa_bits(key, crt), span, KeyMeta::head(crt ? KindRsaCrt : KindRsaPriv, 0, span), key_slot);
}

KeyImage ffdh_image(const Bn& x, int group, int key_slot) {
  const FfdhGroup& named = ffdh_group(group);
  return key_image(x.bytes(8ull * named.words(), false), named.span(), KeyMeta::head(KindFfdh, group, named.span()),
                   key_slot);
}

// =============================================================================
// Programs
// =============================================================================

Bn rsa_priv_model(const RsaKey& key, const Bn& b, uint64_t r) {
  Bn ed;
  BN_CTX* context = BN_CTX_new();
  BN_mul(ed.get(), key.e.get(), key.d.get(), context);
  BN_CTX_free(context);
  Bn blinded = add_multiple(key.d, r, sub_word(ed, 1));
  return gmp_powm(b, blinded, key.n);
}

Bn rsa_crt_model(const RsaKey& key, const Bn& c, uint64_t r1, uint64_t r2) {
  Bn dp = add_multiple(key.dp, r1, sub_word(key.p, 1));
  Bn dq = add_multiple(key.dq, r2, sub_word(key.q, 1));
  Bn m1 = gmp_powm(c, dp, key.p);
  Bn m2 = gmp_powm(c, dq, key.q);
  BN_CTX* context = BN_CTX_new();
  Bn difference, h, m;
  BN_sub(difference.get(), m1.get(), m2.get());
  BN_nnmod(difference.get(), difference.get(), key.p.get(), context);
  BN_mod_mul(h.get(), difference.get(), key.qinv.get(), key.p.get(), context);
  BN_mul(m.get(), key.q.get(), h.get(), context);
  BN_add(m.get(), m.get(), m2.get());
  BN_CTX_free(context);
  return m;
}

Bn ffdh_secret(const FfdhGroup& group, const std::vector<uint64_t>& words) {
  std::vector<uint8_t> bytes(8 * words.size(), 0);
  for (size_t i = 0; i < words.size(); ++i)
    for (int j = 0; j < 8; ++j) bytes[8 * i + j] = static_cast<uint8_t>(words[i] >> (8 * j));
  Bn c = Bn::from_bytes(bytes.data(), bytes.size(), false);
  BN_mask_bits(c.get(), 64 * static_cast<int>(words.size()) - 1);
  BN_CTX* context = BN_CTX_new();
  Bn x;
  BN_nnmod(x.get(), c.get(), sub_word(group.q, 1).get(), context);
  BN_CTX_free(context);
  BN_add_word(x.get(), 1);
  return x;
}

Bn ffdh_power(const FfdhGroup& group, const Bn& base, const Bn& x, uint64_t r) {
  return gmp_powm(base, add_multiple(x, r, sub_word(group.p, 1)), group.p);
}

std::pair<int, int> long_key_window(const Model& model, const Descriptor& desc) {
  bool in_slot = desc.opcode == OpFfdhKeygen || (desc.flags & FlagKeyInSlot);
  if (!in_slot || desc.key_slot >= NumSlots) return {desc.key_slot, 0};
  if (desc.opcode == OpFfdhKeygen)
    return {desc.key_slot, desc.curve < NumFfdhGroups ? ffdh_group(desc.curve).span() : 1};
  int span = model.slots[desc.key_slot].meta.span;
  return {desc.key_slot, std::max(1, std::min(span, NumSlots - desc.key_slot))};
}

// =============================================================================
// The four programs
// =============================================================================

Expected Model::long_key(int ring, const Descriptor& desc, const MemoryReader& read) {
  Expected expected;
  expected.entropy_words = 0;
  const uint8_t opcode = desc.opcode;
  const bool rsa = opcode == OpRsaPriv || opcode == OpRsaCrt;
  const bool crt = opcode == OpRsaCrt;
  const bool in_big = desc.flags & FlagInBig;
  const bool out_big = desc.flags & FlagOutBig;
  const bool in_slot = opcode == OpFfdhKeygen || (desc.flags & FlagKeyInSlot);
  const int first = desc.key_slot;
  static const char* const names[] = {"RSA_PRIV", "RSA_CRT", "FFDH_KEYGEN", "FFDH"};
  const std::string name = names[opcode - OpRsaPriv];
  expected.note = name + (in_slot ? " key at slot " + std::to_string(first) : std::string(" key from memory"));

  auto refuse = [&](uint8_t status, const std::string& reason, bool admission) {
    expected.status = status;
    expected.note += "; " + reason;
    if (admission) expected.cycles = 0;
    return expected;
  };
  auto load_refused = [&](uint64_t address, int length) {
    for (const auto& burst : long_bursts(address, static_cast<size_t>(length))) {
      int response = bus_response ? bus_response(burst.first, burst.second, false) : RespOkay;
      if (response >= RespSlvErr) return true;
    }
    return false;
  };
  std::string where;
  auto place = [&](const char* what, uint64_t address, int length) {
    where += std::string(" ") + what + "+" + std::to_string(address % 16) +
             (long_bursts(address, static_cast<size_t>(length)).size() > 1 ? "x" : "");
  };

  // 2: group byte
  const FfdhGroup* group = nullptr;
  if (!rsa) {
    if (desc.curve >= NumFfdhGroups) return refuse(StBadCurve, "group byte above 5", true);
    group = &ffdh_group(desc.curve);
  }

  // 3: key slot byte
  if (in_slot && first >= NumSlots) return refuse(StKeyError, "key slot byte names no slot", true);
  if (opcode == OpFfdhKeygen && first + group->span() > NumSlots)
    return refuse(StKeyError, "destination span past the last slot", true);

  // 4: span rules and span read
  std::vector<uint8_t> bits;
  int span = 0;
  if (in_slot && opcode != OpFfdhKeygen) {
    const int kind = opcode == OpRsaPriv ? KindRsaPriv : crt ? KindRsaCrt : KindFfdh;
    const Slot& head = slots[first];
    if (head.state != SlotState::Valid || head.owner != ring) return refuse(StKeyError, "head slot not readable", false);
    if (head.meta.kind != kind) return refuse(StKeyError, "head slot of another kind", false);
    span = head.meta.span;
    if (first + span > NumSlots) return refuse(StKeyError, "span past the last slot", false);
    for (int i = 1; i < span; ++i) {
      const Slot& slot = slots[first + i];
      if (slot.state != SlotState::Valid || slot.owner != ring || slot.meta.kind != KindCont ||
          slot.meta.binding != first)
        return refuse(StKeyError, "span slot " + std::to_string(first + i) + " not a readable continuation", false);
    }
    for (int i = 0; i < span; ++i) {
      auto part = slots[first + i].key.bytes(SlotBytes, false);
      bits.insert(bits.end(), part.begin(), part.end());
    }
  }

  // 4: RSA header, image
  RsaHeader header;
  int words = 0;
  int length = 0;  // Ln or Lp
  if (rsa) {
    if (!in_slot) {
      if (load_refused(desc.in[1], SlotBytes)) return refuse(StBusError, "key header load (in1) refused", false);
      bits = read(desc.in[1], SlotBytes);
    }
    header.a_bits = get16(bits, 0);
    header.b_bits = get16(bits, 2);
    header.e_bits = get16(bits, 4);
    header.e = field(bits, 8, 32);
    char text[96];
    std::snprintf(text, sizeof text, ", header %d/%d bits, e %d bits", header.a_bits, header.b_bits, header.e_bits);
    expected.note += text;
    if (crt) {
      if (header.a_bits < RsaPrimeBitsMin || header.a_bits > RsaPrimeBitsMax || header.b_bits < RsaPrimeBitsMin ||
          header.b_bits > RsaPrimeBitsMax)
        return refuse(StKeyError, "prime lengths outside 128 to 2048", false);
    } else if (header.a_bits < RsaPrivBitsMin || header.a_bits > RsaPrivBitsMax || header.b_bits != 0) {
      return refuse(StKeyError, "modulus length outside 256 to 4096, or bits(q) not 0", false);
    }
    if (header.e_bits < RsaExpBitsMin || header.e_bits > RsaExpBitsMax || !BN_is_odd(header.e.get()) ||
        header.e.bits() != header.e_bits)
      return refuse(StKeyError, "public exponent outside its header limits", false);
    words = crt ? rsa_crt_words(header.a_bits, header.b_bits) : rsa_priv_words(header.a_bits);
    int expected_span = crt ? rsa_crt_span(header.a_bits, header.b_bits) : rsa_priv_span(header.a_bits);
    length = crt ? rsa_crt_bytes(header.a_bits, header.b_bits) : rsa_priv_bytes(header.a_bits);
    if (in_slot && span != expected_span)
      return refuse(StKeyError, "span field " + std::to_string(span) + ", formula " + std::to_string(expected_span),
                    false);
    if (!in_slot) {
      span = expected_span;
      int total = SlotBytes * span;
      for (int offset = 0; offset < total; offset += KeyImagePart) {
        int part = std::min(KeyImagePart, total - offset);
        place("key", desc.in[1] + offset, part);
        if (load_refused(desc.in[1] + offset, part))
          return refuse(StBusError, "key image load at +" + std::to_string(offset) + " refused", false);
      }
      bits = read(desc.in[1], static_cast<size_t>(total));
    }
  } else {
    length = group->bytes();
    if (in_slot && opcode == OpFfdh && span != group->span())
      return refuse(StKeyError, "span field " + std::to_string(span) + ", group's " + std::to_string(group->span()),
                    false);
  }

  // 5: operand loads
  Bn input, x;
  if (opcode != OpFfdhKeygen) {
    place("in0", desc.in[0], length);
    if (load_refused(desc.in[0], length)) return refuse(StBusError, "operand load (in0) refused", false);
    auto raw = read(desc.in[0], static_cast<size_t>(length));
    input = Bn::from_bytes(raw.data(), raw.size(), in_big);
  }
  if (opcode == OpFfdh && !in_slot) {
    place("x", desc.in[1], length);
    if (load_refused(desc.in[1], length)) return refuse(StBusError, "x load (in1) refused", false);
    auto raw = read(desc.in[1], static_cast<size_t>(length));
    x = Bn::from_bytes(raw.data(), raw.size(), in_big);
  }

  // 6: key components
  RsaKey key;
  if (rsa) {
    auto component = [&](int c) { return field(bits, SlotBytes + 8ull * words * c, 8ull * words); };
    key.e = header.e;
    if (crt) {
      key.p = component(0);
      key.q = component(1);
      key.dp = component(2);
      key.dq = component(3);
      key.qinv = component(4);
      if (!BN_is_odd(key.p.get()) || key.p.bits() != header.a_bits)
        return refuse(StKeyError, "p even or not of bits(p)", false);
      if (!BN_is_odd(key.q.get()) || key.q.bits() != header.b_bits)
        return refuse(StKeyError, "q even or not of bits(q)", false);
      if (!(key.dp < key.p)) return refuse(StKeyError, "dp not below p", false);
      if (!(key.dq < key.q)) return refuse(StKeyError, "dq not below q", false);
      if (!(key.qinv < key.p)) return refuse(StKeyError, "qinv not below p", false);
      BN_CTX* context = BN_CTX_new();
      BN_mul(key.n.get(), key.p.get(), key.q.get(), context);
      BN_CTX_free(context);
    } else {
      key.n = component(0);
      key.d = component(1);
      if (!BN_is_odd(key.n.get()) || key.n.bits() != header.a_bits)
        return refuse(StKeyError, "n even or not of bits(n)", false);
      if (key.d.is_zero() || !(key.d < key.n)) return refuse(StKeyError, "d outside [1, n - 1]", false);
    }
  } else if (opcode == OpFfdh) {
    if (in_slot) x = field(bits, 0, 8ull * group->words());
    if (x.is_zero() || !(x < group->q)) return refuse(StKeyError, "x outside [1, q - 1]", false);
    if (in_slot && slots[first].meta.binding != desc.curve)
      return refuse(StKeyError, "key bound to group " + std::to_string(slots[first].meta.binding), false);
  }

  // 7: inputs
  if (rsa && !(input < key.n)) return refuse(StOperandInvalid, crt ? "c not below n" : "b not below n", false);
  if (opcode == OpFfdh) {
    Bn p_minus_one = sub_word(group->p, 1);
    if (BN_cmp(input.get(), BN_value_one()) <= 0 || !(input < p_minus_one))
      return refuse(StOperandInvalid, "peer y outside (1, p - 1)", false);
    if ((desc.flags & FlagFullCheck) && !BN_is_one(gmp_powm(input, group->q, group->p).get()))
      return refuse(StOperandInvalid, "peer y outside the subgroup of order q", false);
  }

  // 8: draws
  std::vector<uint64_t> draw;
  int count = opcode == OpRsaCrt ? 2 : 1;
  if (opcode == OpFfdhKeygen) count += group->words() + 1;
  for (int i = 0; i < count; ++i) draw.push_back(entropy.word(entropy_used++));
  expected.entropy_words = count;
  expected.blinded = true;
  expected.blinding = draw.back();

  // 8: computation and release check
  Bn result;
  bool released = false;
  if (opcode == OpRsaPriv) {
    result = rsa_priv_model(key, input, draw[0]);
    released = gmp_powm(result, key.e, key.n) == input;
  } else if (opcode == OpRsaCrt) {
    result = rsa_crt_model(key, input, draw[0], draw[1]);
    released = gmp_powm(result, key.e, key.n) == input;
  } else {
    Bn base = input;
    if (opcode == OpFfdhKeygen) {
      x = ffdh_secret(*group, std::vector<uint64_t>(draw.begin(), draw.end() - 1));
      expected.key = x;
      base = Bn(2);
    }
    result = ffdh_power(*group, base, x, draw.back());
    released = BN_cmp(result.get(), BN_value_one()) > 0 && result < sub_word(group->p, 1);
  }
  expected.result = Point::at(result, Bn());
  if (!released) {
    int window = opcode == OpFfdhKeygen ? group->span() : in_slot ? span : 0;
    for (int i = 0; i < window; ++i) fault_zeroize(ring, first + i);
    return refuse(StFault, "release check failed", false);
  }

  // 8: span write of FFDH_KEYGEN
  if (opcode == OpFfdhKeygen) {
    for (int i = 0; i < group->span(); ++i)
      if (!slot_writable(ring, first + i))
        return refuse(StKeyError, "destination slot " + std::to_string(first + i) + " not writable", false);
    KeyImage image = ffdh_image(x, desc.curve, first);
    for (int i = 0; i < image.span(); ++i) {
      Slot& slot = slots[first + i];
      slot.state = SlotState::Valid;
      slot.owner = ring;
      slot.key = image.slots[i];
      slot.meta = image.meta[i];
    }
  }

  // 8: store
  place("out0", desc.out[0], length);
  expected.write_ranges.emplace_back(desc.out[0], desc.out[0] + length);
  for (const auto& burst : long_bursts(desc.out[0], static_cast<size_t>(length))) {
    auto bytes = store_bytes(burst, desc.out[0], static_cast<size_t>(length));
    int response = bus_response ? bus_response(bytes.first, bytes.second, true) : RespOkay;
    if (response >= RespSlvErr) return refuse(StBusError, "result store refused", false);
  }
  expected.status = StOk;
  expected.writes.emplace_back(desc.out[0], result.bytes(static_cast<size_t>(length), out_big));

  // one record count for every key and input of these lengths and this placement
  char text[160];
  if (rsa)
    std::snprintf(text, sizeof text, "%s %d/%d bits e %s%s", name.c_str(), header.a_bits, header.b_bits,
                  header.e.hex().c_str(), in_slot ? " slot" : " memory");
  else
    std::snprintf(text, sizeof text, "%s group %d%s%s", name.c_str(), desc.curve, in_slot ? " slot" : " memory",
                  (desc.flags & FlagFullCheck) && opcode == OpFfdh ? " FULL_CHECK" : "");
  expected.count_class = text + where;
  return expected;
}

}  // namespace lzp
