// =============================================================================
// model.cpp : transaction-level reference model of the engine
// =============================================================================

#include "model.h"

#include <openssl/bn.h>

#include <algorithm>

namespace lzp {

namespace {

uint64_t get_le(const uint8_t* bytes, int count) {
  uint64_t value = 0;
  for (int i = count - 1; i >= 0; --i) value = (value << 8) | bytes[i];
  return value;
}

void put_le(uint8_t* bytes, uint64_t value, int count) {
  for (int i = 0; i < count; ++i) bytes[i] = static_cast<uint8_t>(value >> (8 * i));
}

int leading_ones(const Bn& value) {
  int count = 0;
  for (int i = value.bits() - 1; i >= 0 && value.bit(i); --i) ++count;
  return count;
}

Bn candidate(const EntropyStream& stream, uint64_t& index, int bits) {
  int words = (bits + 63) / 64;
  std::vector<uint8_t> raw(words * 8);
  for (int w = 0; w < words; ++w) put_le(&raw[w * 8], stream.word(index++), 8);
  Bn value = Bn::from_bytes(raw.data(), raw.size(), false);
  BN_mask_bits(value.get(), bits);
  return value;
}

// e masked to bits(n) bits, then n subtracted once if e >= n
Bn reduce_digest(const Bn& digest, const Bn& n) {
  Bn value = digest;
  if (value.bits() > n.bits()) BN_mask_bits(value.get(), n.bits());
  if (!(value < n)) BN_sub(value.get(), value.get(), n.get());
  return value;
}

}  // namespace

const char* status_name(int status) {
  static const char* names[] = {"OK",           "VERIFY_FAIL",  "DESC_ERROR",    "BUS_ERROR",
                                "BAD_OPCODE",   "BAD_CURVE",    "KEY_ERROR",     "POINT_INVALID",
                                "POINT_INFINITY", "FAULT",      "CURVE_ERROR",   "ENTROPY_ERROR",
                                "ABORTED",      "KEY_ZEROIZED", "SCALAR_RANGE", "OPERAND_INVALID",
                                "LENGTH_ERROR"};
  if (status >= 0 && status < 17) return names[status];
  return "UNKNOWN";
}

// =============================================================================
// Memory images
// =============================================================================

std::vector<uint8_t> Descriptor::encode() const {
  std::vector<uint8_t> bytes(64, 0);
  bytes[0] = opcode;
  bytes[1] = curve;
  bytes[2] = flags;
  bytes[3] = key_slot;
  for (int i = 0; i < 4; ++i) bytes[4 + i] = reserved[i];
  for (int i = 0; i < 4; ++i) put_le(&bytes[8 + 8 * i], in[i], 8);
  put_le(&bytes[40], out[0], 8);
  put_le(&bytes[48], out[1], 8);
  put_le(&bytes[56], tag, 8);
  return bytes;
}

CompletionRecord CompletionRecord::decode(const uint8_t* bytes) {
  CompletionRecord record;
  record.index  = static_cast<uint16_t>(get_le(bytes, 2));
  record.status = bytes[2];
  record.phase  = (bytes[3] & 0x80) != 0;
  record.spare  = bytes[3] & 0x7F;
  record.cycles = static_cast<uint32_t>(get_le(bytes + 4, 4));
  record.upper  = get_le(bytes + 8, 8);
  return record;
}

uint64_t EntropyStream::word(uint64_t index) const {
  for (const auto& forced : forced_)
    if (forced.first == index) return forced.second;
  uint64_t z = seed_ + (index + 1) * 0x9E3779B97F4A7C15ull;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

// =============================================================================
// Registers and state
// =============================================================================

Model::Model(uint64_t entropy_seed) : entropy(entropy_seed) { reset(); }

void Model::reset() {
  curve_perm = 0x0001;
  for (auto& slot : slots) slot = Slot();
  for (auto& entry : curves) entry = CurveEntry();
  for (auto& ring : rings) ring = RingState();
}

bool Model::reset_value(uint32_t address, uint32_t& value) const {
  value = 0;
  switch (address) {
    case 0x000: value = 0x4C5A504B; return true;
    case 0x004: value = long_path ? VersionLongValue : 0x00010000; return true;
    case 0x008: return true;
    case 0x00C: value = 0x00000001; return true;
    case 0x010: return true;
    case 0x014: return true;
    case 0x018: return true;
    case 0x01C: return true;
    case 0x020: value = 0x0001; return true;
    case 0x024: value = 0x00100000; return true;
    case 0x028: return true;
    case 0x02C: return true;
    case 0x030: return true;
    case 0x034: return true;
    case 0x038: value = 0xFFFFFFFF; return true;
    case 0x03C: value = 0xFFFFFFFF; return true;
    case 0x060: return true;
    default: break;
  }
  if (address >= 0x040 && address < 0x060) return true;
  if (address >= 0x100 && address < 0x148) return true;
  if (address >= 0x400 && address < 0x800) {
    uint32_t offset = address & 0x3F;
    // STATUS and CTRL may report ring activity, everything else resets to zero
    if (offset == 0x10) value = 1;
    return offset <= 0x30;
  }
  return false;
}

uint64_t Model::slot_valid_mask() const {
  uint64_t mask = 0;
  for (int i = 0; i < NumSlots; ++i)
    if (slots[i].state == SlotState::Valid) mask |= 1ull << i;
  return mask;
}

uint64_t Model::slot_scrub_mask() const {
  uint64_t mask = 0;
  for (int i = 0; i < NumSlots; ++i)
    if (slots[i].state == SlotState::Scrubbing) mask |= 1ull << i;
  return mask;
}

uint32_t Model::slot_owner_word(int word) const {
  uint32_t value = 0;
  for (int j = 0; j < 8; ++j) {
    const Slot& slot = slots[8 * word + j];
    if (slot.state == SlotState::Valid || slot.state == SlotState::Loading)
      value |= static_cast<uint32_t>(slot.owner & 0xF) << (4 * j);
  }
  return value;
}

uint16_t Model::curve_valid_mask() const {
  uint16_t mask = 0;
  for (int i = 0; i < NumCurves; ++i)
    if (curves[i].valid) mask |= 1u << i;
  return mask;
}

bool Model::slot_writable(int ring, int slot) const {
  const Slot& entry = slots[slot];
  if (entry.state == SlotState::Empty) return true;
  return entry.state == SlotState::Valid && entry.owner == ring;
}

bool Model::slot_readable(int ring, int slot) const {
  return slots[slot].state == SlotState::Valid && slots[slot].owner == ring;
}

// an elliptic-curve job reads only an EC key bound to its own entry
bool Model::ec_key_readable(int ring, int slot, int entry) const {
  return slot_readable(ring, slot) && slots[slot].meta.kind == KindEc && slots[slot].meta.binding == entry;
}

bool Model::entry_bound(int entry) const {
  for (const auto& slot : slots)
    if (slot.state == SlotState::Valid && slot.meta.kind == KindEc && slot.meta.binding == entry) return true;
  return false;
}

// metadata is stored as written, only a kind that does not exist is refused
bool Model::key_commit(int ring, int slot, const Bn& key, const KeyMeta& meta, bool scrub_done) {
  if (!scrub_done || !slot_writable(ring, slot) || meta.kind >= NumKeyKinds) return false;
  slots[slot].state = SlotState::Valid;
  slots[slot].owner = ring;
  slots[slot].key   = key;
  slots[slot].meta  = meta;
  return true;
}

SkeyStatus Model::secure_load(int ring, int slot, const Bn& key, const KeyMeta& meta) {
  if (!slot_writable(ring, slot) || meta.kind >= NumKeyKinds) return SkeyRefused;
  slots[slot].state = SlotState::Valid;
  slots[slot].owner = ring;
  slots[slot].key   = key;
  slots[slot].meta  = meta;
  return SkeyOk;
}

// A load without last on its ninth beat ends there, and an accepted one
// zeroizes its slot.
SkeyStatus Model::secure_load_overrun(int ring, int slot) {
  if (!slot_writable(ring, slot)) return SkeyRefused;
  zeroize(slot);
  return SkeyAborted;
}

void Model::zeroize(int slot) {
  slots[slot].state = SlotState::Scrubbing;
  slots[slot].key   = Bn();
  slots[slot].meta  = KeyMeta{};
}

bool doorbell_accepted(int log2size, uint16_t prod, uint16_t cons, uint16_t value) {
  uint16_t waiting = static_cast<uint16_t>(prod - cons);
  uint16_t ahead = static_cast<uint16_t>(value - cons);
  return ahead >= waiting && ahead <= (1u << log2size);
}

// A FAULT zeroizes the job's slot only where the job's ring could write it.
bool Model::fault_zeroize(int ring, int slot) {
  if (slot >= NumSlots || !slot_writable(ring, slot)) return false;
  zeroize(slot);
  return true;
}

void Model::scrub_finished(int slot) {
  if (slots[slot].state == SlotState::Scrubbing) slots[slot].state = SlotState::Empty;
}

// =============================================================================
// Jobs
// =============================================================================

CompletionRecord Model::complete(int ring, uint16_t index, uint8_t status) {
  RingState& state = rings[ring];
  CompletionRecord record;
  record.index  = index;
  record.status = status;
  record.phase  = ((state.cpl_prod >> state.log2size) & 1) == 0;
  ++state.cpl_prod;
  return record;
}

// One RN_FIELD draw, including redraws, starting at entropy_used.
int Model::field_draw_words(const Curve& curve) {
  uint64_t index = entropy_used;
  if (curve.field == FieldType::Binary) {
    for (;;) {
      Bn value = candidate(entropy, index, curve.m);
      if (!value.is_zero()) break;
    }
  } else {
    int ones = leading_ones(curve.p);
    int count = (33 + ones - 1) / ones;
    for (bool accepted = false; !accepted;) {
      for (int i = 0; i < count; ++i) {
        Bn value = candidate(entropy, index, curve.field_bits);
        if (!value.is_zero() && value < curve.p) accepted = true;
      }
    }
  }
  return static_cast<int>(index - entropy_used);
}

// RN_DRAW: sets of K candidates until one lies in [1, n-1], the first of a set kept.
Bn Model::draw_scalar(const Curve& curve) {
  int ones = leading_ones(curve.n);
  int count = (33 + ones - 1) / ones;
  uint64_t index = entropy_used;
  for (;;) {
    Bn kept;
    bool accepted = false;
    for (int i = 0; i < count; ++i) {
      Bn value = candidate(entropy, index, curve.n.bits());
      if (!accepted && !value.is_zero() && value < curve.n) {
        kept = value;
        accepted = true;
      }
    }
    if (accepted) {
      entropy_used = index;
      return kept;
    }
  }
}

Expected Model::execute(int ring, const Descriptor& desc, const MemoryReader& read) {
  Expected expected;
  rings[ring].cons++;

  if (long_path && (desc.opcode == OpModexpPub || desc.opcode == OpModexp)) return modexp(ring, desc, read);
  if (long_path && desc.opcode >= OpRsaPriv && desc.opcode <= OpFfdh &&
      ((key_programs >> (desc.opcode - OpRsaPriv)) & 1))
    return long_key(ring, desc, read);

  switch (desc.opcode) {
    case OpCurveLoad:
    case OpValidate:
    case OpEcdh:
    case OpPointMul:
    case OpKeygen:
    case OpSign:
    case OpVerify:
      break;
    case OpX25519:
      break;
    default:
      expected.status = StBadOpcode;
      expected.entropy_words = 0;
      expected.cycles = 0;
      return expected;
  }

  if (desc.opcode == OpCurveLoad) return curve_load(ring, desc, read);

  bool montgomery = desc.curve < NumCurves && curves[desc.curve].valid &&
                    curves[desc.curve].curve->field == FieldType::Montgomery;
  if (desc.curve >= NumCurves || !curves[desc.curve].valid || montgomery != (desc.opcode == OpX25519)) {
    expected.status = StBadCurve;
    expected.entropy_words = 0;
    expected.cycles = 0;
    return expected;
  }

  // a slot byte that names no slot of the build is refused before any load
  bool names_slot = desc.opcode == OpKeygen || desc.opcode == OpEcdh || desc.opcode == OpSign ||
                    ((desc.opcode == OpPointMul || desc.opcode == OpX25519) && (desc.flags & FlagKeyInSlot));
  if (names_slot && desc.key_slot >= NumSlots) {
    expected.status = StKeyError;
    expected.note = "key slot byte names no slot";
    expected.entropy_words = 0;
    expected.cycles = 0;
    return expected;
  }

  if (desc.opcode == OpX25519) return x25519(ring, desc, read);

  if (desc.opcode == OpValidate) return validate(desc, read);
  if (desc.opcode == OpKeygen) return keygen(ring, desc);
  if (desc.opcode == OpSign) return sign(ring, desc, read);
  if (desc.opcode == OpVerify) return verify(desc, read);
  if (desc.opcode == OpPointMul) return point_mul(ring, desc, read);
  return ecdh(ring, desc, read);
}

Expected Model::curve_load(int ring, const Descriptor& desc, const MemoryReader& read) {
  Expected expected;
  expected.entropy_words = 0;
  if (desc.curve >= NumCurves) {
    expected.status = StBadCurve;
    expected.cycles = 0;
    return expected;
  }
  if (!((curve_perm >> ring) & 1)) {
    expected.status = StCurveError;
    expected.note = "ring lacks CURVE_PERM";
    expected.cycles = 0;
    return expected;
  }
  if (entry_bound(desc.curve)) {
    expected.status = StCurveError;
    expected.note = "a valid EC key is bound to the entry";
    expected.cycles = 0;
    return expected;
  }
  // a permitted load writes into the entry, so a failed check leaves it invalid
  curves[desc.curve].valid = false;
  std::string reason;
  auto curve = curve_from_block(read(desc.in[0], 16 + 6 * 72), reason);
  if (!curve) {
    expected.status = StCurveError;
    expected.note = reason;
    return expected;
  }
  curves[desc.curve].valid = true;
  curves[desc.curve].curve = curve;
  return expected;
}

uint8_t Model::curve_load_commit(int entry) {
  if (!entry_bound(entry)) return StOk;
  curves[entry].valid = false;
  return StCurveError;
}

Expected Model::validate(const Descriptor& desc, const MemoryReader& read) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  expected.entropy_words = 0;
  bool big = desc.flags & FlagInBig;
  auto raw = read(desc.in[0], 2 * curve.field_bytes);
  Point point = Point::at(Bn::from_bytes(raw.data(), curve.field_bytes, big),
                          Bn::from_bytes(raw.data() + curve.field_bytes, curve.field_bytes, big));
  bool valid = curve.on_curve(point);
  if (valid && curve.cofactor > 1) valid = curve.mul(curve.n, point).infinity;
  expected.status = valid ? StOk : StPointInvalid;
  return expected;
}

Expected Model::point_mul(int ring, const Descriptor& desc, const MemoryReader& read) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  bool in_big  = desc.flags & FlagInBig;
  bool out_big = desc.flags & FlagOutBig;
  int F = curve.field_bytes;
  int S = curve.scalar_bytes;

  // input errors end the job before any draw
  expected.entropy_words = 0;
  Bn scalar;
  if (desc.flags & FlagKeyInSlot) {
    if (desc.key_slot >= NumSlots || !ec_key_readable(ring, desc.key_slot, desc.curve) || !(slots[desc.key_slot].key < curve.n)) {
      expected.status = StKeyError;
      return expected;
    }
    scalar = slots[desc.key_slot].key;
  } else {
    auto raw = read(desc.in[1], S);
    scalar = Bn::from_bytes(raw.data(), S, in_big);
    if (!(scalar < curve.n)) {
      expected.status = StScalarRange;
      return expected;
    }
  }

  auto raw = read(desc.in[0], 2 * F);
  Point point = Point::at(Bn::from_bytes(raw.data(), F, in_big),
                          Bn::from_bytes(raw.data() + F, F, in_big));
  if (!curve.on_curve(point) || (curve.field == FieldType::Binary && point.x.is_zero()) ||
      curve.mul(Bn(curve.cofactor), point).infinity) {
    expected.status = StPointInvalid;
    return expected;
  }

  // blinding word, then one projective randomization
  entropy_used += 1;
  int field_words = field_draw_words(curve);
  entropy_used += field_words;
  expected.entropy_words = 1 + field_words;

  Point result = curve.mul(scalar, point);
  expected.result = result;
  if (result.infinity) {
    expected.status = StPointInfinity;
    return expected;
  }
  auto x = result.x.bytes(F, out_big);
  auto y = result.y.bytes(F, out_big);
  x.insert(x.end(), y.begin(), y.end());
  expected.writes.emplace_back(desc.out[0], x);
  expected.write_ranges.emplace_back(desc.out[0], desc.out[0] + 2 * F);
  return expected;
}

Expected Model::ecdh(int ring, const Descriptor& desc, const MemoryReader& read) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  bool in_big  = desc.flags & FlagInBig;
  bool out_big = desc.flags & FlagOutBig;
  bool cofactor_mode = desc.flags & FlagCofactor;
  int F = curve.field_bytes;

  expected.entropy_words = 0;
  if (desc.key_slot >= NumSlots || !ec_key_readable(ring, desc.key_slot, desc.curve) || !(slots[desc.key_slot].key < curve.n)) {
    expected.status = StKeyError;
    return expected;
  }
  Bn key = slots[desc.key_slot].key;

  auto raw = read(desc.in[0], 2 * F);
  Point peer = Point::at(Bn::from_bytes(raw.data(), F, in_big),
                         Bn::from_bytes(raw.data() + F, F, in_big));
  if (!curve.on_curve(peer) || (curve.field == FieldType::Binary && peer.x.is_zero())) {
    expected.status = StPointInvalid;
    return expected;
  }
  if (!cofactor_mode && !curve.mul(curve.n, peer).infinity) {
    expected.status = StPointInvalid;
    expected.note = "peer outside the subgroup";
    return expected;
  }

  // the plain-mode subgroup check draws nothing
  entropy_used += 1;
  int field_words = field_draw_words(curve);
  entropy_used += field_words;
  expected.entropy_words = 1 + field_words;

  Bn scalar = key;
  if (cofactor_mode) BN_mul_word(scalar.get(), static_cast<BN_ULONG>(curve.cofactor));
  Point result = curve.mul(scalar, peer);
  expected.result = result;
  if (result.infinity) {
    expected.status = StPointInfinity;
    return expected;
  }
  expected.writes.emplace_back(desc.out[0], result.x.bytes(F, out_big));
  expected.write_ranges.emplace_back(desc.out[0], desc.out[0] + F);
  return expected;
}

Expected Model::keygen(int ring, const Descriptor& desc) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  bool out_big = desc.flags & FlagOutBig;
  int F = curve.field_bytes;
  if (desc.key_slot >= NumSlots) {
    expected.status = StKeyError;
    expected.entropy_words = 0;
    return expected;
  }

  uint64_t start = entropy_used;
  Bn key = draw_scalar(curve);
  entropy_used += 1;
  entropy_used += field_draw_words(curve);
  expected.entropy_words = static_cast<int>(entropy_used - start);

  // the slot write comes after the draws and the ladder
  Point result = curve.mul(key, curve.generator());
  expected.result = result;
  expected.key = key;
  if (!slot_writable(ring, desc.key_slot)) {
    expected.status = StKeyError;
    return expected;
  }
  slots[desc.key_slot].state = SlotState::Valid;
  slots[desc.key_slot].owner = ring;
  slots[desc.key_slot].key = key;
  slots[desc.key_slot].meta = KeyMeta::ec(desc.curve);
  auto x = result.x.bytes(F, out_big);
  auto y = result.y.bytes(F, out_big);
  x.insert(x.end(), y.begin(), y.end());
  expected.writes.emplace_back(desc.out[0], x);
  expected.write_ranges.emplace_back(desc.out[0], desc.out[0] + 2 * F);
  return expected;
}

Expected Model::sign(int ring, const Descriptor& desc, const MemoryReader& read) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  bool in_big  = desc.flags & FlagInBig;
  bool out_big = desc.flags & FlagOutBig;
  int S = curve.scalar_bytes;
  expected.entropy_words = 0;
  if (desc.key_slot >= NumSlots || !ec_key_readable(ring, desc.key_slot, desc.curve) || slots[desc.key_slot].key.is_zero() ||
      !(slots[desc.key_slot].key < curve.n)) {
    expected.status = StKeyError;
    return expected;
  }
  Bn key = slots[desc.key_slot].key;
  auto raw = read(desc.in[0], S);
  Bn digest = reduce_digest(Bn::from_bytes(raw.data(), S, in_big), curve.n);

  // a new nonce, with its blinding and randomization, whenever r or s is zero
  BN_CTX* context = BN_CTX_new();
  uint64_t start = entropy_used;
  Bn r, s;
  for (;;) {
    Bn nonce = draw_scalar(curve);
    entropy_used += 1;
    entropy_used += field_draw_words(curve);
    Point point = curve.mul(nonce, curve.generator());
    BN_nnmod(r.get(), point.x.get(), curve.n.get(), context);
    if (r.is_zero()) continue;
    Bn sum, inverse;
    BN_mod_mul(sum.get(), r.get(), key.get(), curve.n.get(), context);
    BN_mod_add(sum.get(), sum.get(), digest.get(), curve.n.get(), context);
    BN_mod_inverse(inverse.get(), nonce.get(), curve.n.get(), context);
    BN_mod_mul(s.get(), inverse.get(), sum.get(), curve.n.get(), context);
    if (!s.is_zero()) {
      expected.key = nonce;
      break;
    }
  }
  BN_CTX_free(context);
  expected.entropy_words = static_cast<int>(entropy_used - start);

  auto bytes = r.bytes(S, out_big);
  auto s_bytes = s.bytes(S, out_big);
  bytes.insert(bytes.end(), s_bytes.begin(), s_bytes.end());
  expected.writes.emplace_back(desc.out[0], bytes);
  expected.write_ranges.emplace_back(desc.out[0], desc.out[0] + 2 * S);
  expected.result = Point::at(r, s);
  return expected;
}

Expected Model::verify(const Descriptor& desc, const MemoryReader& read) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  expected.entropy_words = 0;
  bool in_big = desc.flags & FlagInBig;
  int F = curve.field_bytes;
  int S = curve.scalar_bytes;

  auto raw = read(desc.in[0], 2 * F);
  Point key = Point::at(Bn::from_bytes(raw.data(), F, in_big), Bn::from_bytes(raw.data() + F, F, in_big));
  if (!curve.on_curve(key) || (curve.cofactor > 1 && !curve.mul(curve.n, key).infinity)) {
    expected.status = StPointInvalid;
    return expected;
  }
  raw = read(desc.in[1], S);
  Bn digest = reduce_digest(Bn::from_bytes(raw.data(), S, in_big), curve.n);
  raw = read(desc.in[2], 2 * S);
  Bn r = Bn::from_bytes(raw.data(), S, in_big);
  Bn s = Bn::from_bytes(raw.data() + S, S, in_big);
  if (r.is_zero() || s.is_zero() || !(r < curve.n) || !(s < curve.n)) {
    expected.status = StVerifyFail;
    return expected;
  }

  BN_CTX* context = BN_CTX_new();
  Bn w, u1, u2;
  BN_mod_inverse(w.get(), s.get(), curve.n.get(), context);
  BN_mod_mul(u1.get(), digest.get(), w.get(), curve.n.get(), context);
  BN_mod_mul(u2.get(), r.get(), w.get(), curve.n.get(), context);
  Point sum = curve.add(curve.mul(u1, curve.generator()), curve.mul(u2, key));
  Bn x;
  if (!sum.infinity) BN_nnmod(x.get(), sum.x.get(), curve.n.get(), context);
  BN_CTX_free(context);
  expected.status = !sum.infinity && x == r ? StOk : StVerifyFail;
  return expected;
}

Expected Model::x25519(int ring, const Descriptor& desc, const MemoryReader& read) {
  const Curve& curve = *curves[desc.curve].curve;
  Expected expected;
  std::vector<uint8_t> scalar;
  bool in_big  = desc.flags & FlagInBig;
  bool out_big = desc.flags & FlagOutBig;
  expected.entropy_words = 0;
  if (desc.flags & FlagKeyInSlot) {
    if (desc.key_slot >= NumSlots || !ec_key_readable(ring, desc.key_slot, desc.curve)) {
      expected.status = StKeyError;
      return expected;
    }
    scalar = slots[desc.key_slot].key.bytes(32, false);
  } else {
    scalar = read(desc.in[1], 32);
    if (in_big) std::reverse(scalar.begin(), scalar.end());
  }
  auto u = read(desc.in[0], 32);
  if (in_big) std::reverse(u.begin(), u.end());

  // no blinding, one projective randomization
  int field_words = field_draw_words(curve);
  entropy_used += field_words;
  expected.entropy_words = field_words;

  auto result = x25519_reference(scalar, u);
  if (std::all_of(result.begin(), result.end(), [](uint8_t byte) { return byte == 0; })) {
    expected.status = StPointInvalid;
    expected.note = "all-zero X25519 output";
    return expected;
  }
  if (out_big) std::reverse(result.begin(), result.end());
  expected.writes.emplace_back(desc.out[0], result);
  expected.write_ranges.emplace_back(desc.out[0], desc.out[0] + 32);
  return expected;
}

std::vector<uint8_t> x25519_reference(const std::vector<uint8_t>& scalar_bytes, const std::vector<uint8_t>& u_bytes) {
  BN_CTX* context = BN_CTX_new();
  Bn p;
  BN_set_bit(p.get(), 255);
  BN_sub_word(p.get(), 19);
  auto k = scalar_bytes;
  k[0] &= 248;
  k[31] &= 127;
  k[31] |= 64;
  auto u = u_bytes;
  u[31] &= 127;
  Bn scalar = Bn::from_bytes(k.data(), 32, false);
  Bn x1 = Bn::from_bytes(u.data(), 32, false);
  BN_nnmod(x1.get(), x1.get(), p.get(), context);

  auto add = [&](const Bn& a, const Bn& b) { Bn r; BN_mod_add(r.get(), a.get(), b.get(), p.get(), context); return r; };
  auto sub = [&](const Bn& a, const Bn& b) { Bn r; BN_mod_sub(r.get(), a.get(), b.get(), p.get(), context); return r; };
  auto mul = [&](const Bn& a, const Bn& b) { Bn r; BN_mod_mul(r.get(), a.get(), b.get(), p.get(), context); return r; };

  // RFC 7748 section 5 ladder
  Bn x2(1), z2, x3 = x1, z3(1), a24(121665);
  bool swap = false;
  for (int t = 254; t >= 0; --t) {
    bool bit = scalar.bit(t);
    if (swap != bit) {
      std::swap(x2, x3);
      std::swap(z2, z3);
    }
    swap = bit;
    Bn A = add(x2, z2), AA = mul(A, A), B = sub(x2, z2), BB = mul(B, B), E = sub(AA, BB);
    Bn C = add(x3, z3), D = sub(x3, z3), DA = mul(D, A), CB = mul(C, B);
    x3 = mul(add(DA, CB), add(DA, CB));
    z3 = mul(x1, mul(sub(DA, CB), sub(DA, CB)));
    x2 = mul(AA, BB);
    z2 = mul(E, add(AA, mul(a24, E)));
  }
  if (swap) {
    std::swap(x2, x3);
    std::swap(z2, z3);
  }
  Bn inverse, result;
  BN_mod_inverse(inverse.get(), z2.get(), p.get(), context);
  if (z2.is_zero()) inverse = Bn();
  result = mul(x2, inverse);
  BN_CTX_free(context);
  return result.bytes(32, false);
}

// Curve25519 in Montgomery form: p = 2^255 - 19, A = 486662, B = 1, u(G) = 9.
std::vector<uint8_t> curve25519_block() {
  std::vector<uint8_t> block(16 + 6 * 72, 0);
  block[0] = static_cast<uint8_t>(FieldType::Montgomery);
  block[1] = 8;
  Bn p;
  BN_set_bit(p.get(), 255);
  BN_sub_word(p.get(), 19);
  Bn n;
  BN_set_bit(n.get(), 252);
  Bn low = Bn::from_hex("14DEF9DEA2F79CD65812631A5CF5D3ED");
  BN_add(n.get(), n.get(), low.get());
  Bn gy = Bn::from_hex("20AE19A1B8A086B4E01EDD2C7748D14C923D4D7E6D7C61B229E9C5A27ECED3D9");
  const Bn values[6] = {p, Bn(486662), Bn(1), Bn(9), gy, n};
  for (int i = 0; i < 6; ++i) {
    auto bytes = values[i].bytes(72, false);
    std::copy(bytes.begin(), bytes.end(), block.begin() + 16 + 72 * i);
  }
  return block;
}

// =============================================================================
// Curve parameter block
// =============================================================================

std::shared_ptr<Curve> curve_from_block(const std::vector<uint8_t>& block, std::string& reason) {
  auto curve = std::make_shared<Curve>();
  const uint8_t* header = block.data();
  int field = header[0];
  curve->cofactor = header[1];
  curve->m  = static_cast<int>(get_le(header + 2, 2));
  curve->k1 = static_cast<int>(get_le(header + 4, 2));
  curve->k2 = static_cast<int>(get_le(header + 6, 2));
  curve->k3 = static_cast<int>(get_le(header + 8, 2));
  for (int i = 10; i < 16; ++i)
    if (header[i]) {
      reason = "header spare bytes nonzero";
      return nullptr;
    }
  if (field > 2) {
    reason = "field type";
    return nullptr;
  }
  curve->field = static_cast<FieldType>(field);
  int h = curve->cofactor;
  if (h != 1 && h != 2 && h != 4 && h != 8) {
    reason = "cofactor";
    return nullptr;
  }

  Bn* values[6] = {&curve->p, &curve->a, &curve->b, &curve->gx, &curve->gy, &curve->n};
  for (int i = 0; i < 6; ++i) *values[i] = Bn::from_bytes(block.data() + 16 + 72 * i, 72, false);

  if (curve->field == FieldType::Binary) {
    int m = curve->m;
    bool trinomial = curve->k2 == 0 && curve->k3 == 0 && curve->k1 >= 1 && curve->k1 < m;
    bool pentanomial = curve->k3 >= 1 && curve->k3 < curve->k2 && curve->k2 < curve->k1 && curve->k1 < m;
    if (m < 113 || m > 571 || !(trinomial || pentanomial)) {
      reason = "reduction polynomial";
      return nullptr;
    }
    if ((m - 1 + (m - curve->k1) - 1) / (m - curve->k1) > 15) {
      reason = "fold count above 15";
      return nullptr;
    }
    Bn poly;
    BN_set_bit(poly.get(), m);
    BN_set_bit(poly.get(), curve->k1);
    if (pentanomial) {
      BN_set_bit(poly.get(), curve->k2);
      BN_set_bit(poly.get(), curve->k3);
    }
    BN_set_bit(poly.get(), 0);
    curve->p = poly;
    curve->field_bits = m;
    if (curve->b.is_zero()) {
      reason = "b is zero";
      return nullptr;
    }
  } else {
    curve->field_bits = curve->p.bits();
    if (curve->field_bits > 576 || !BN_is_odd(curve->p.get()) || curve->p < Bn(5)) {
      reason = "prime";
      return nullptr;
    }
  }
  curve->field_bytes  = (curve->field_bits + 7) / 8;
  curve->scalar_bytes = (curve->n.bits() + 7) / 8;

  bool montgomery = curve->field == FieldType::Montgomery;
  if (!curve->in_field(curve->a) || !curve->in_field(curve->gx) ||
      (!montgomery && (!curve->in_field(curve->b) || !curve->in_field(curve->gy)))) {
    reason = "parameter range";
    return nullptr;
  }
  if (curve->field == FieldType::Prime) {
    Bn a3 = curve->mul(curve->sqr(curve->a), curve->a);
    Bn b2 = curve->sqr(curve->b);
    if (curve->add(curve->mul(Bn(4), a3), curve->mul(Bn(27), b2)).is_zero()) {
      reason = "singular curve";
      return nullptr;
    }
  }
  if (montgomery && curve->sqr(curve->a) == Bn(4)) {
    reason = "singular Montgomery curve";
    return nullptr;
  }
  Bn order = curve->n;
  BN_mul_word(order.get(), static_cast<BN_ULONG>(h));
  if (!BN_is_odd(curve->n.get()) || curve->n < Bn(3) || order.bits() > 576) {
    reason = "group order";
    return nullptr;
  }
  if (montgomery) return curve;

  Point base = curve->generator();
  if (!curve->on_curve(base)) {
    reason = "G not on the curve";
    return nullptr;
  }
  if (!curve->mul(curve->n, base).infinity) {
    reason = "n*G is not the point at infinity";
    return nullptr;
  }
  return curve;
}

}  // namespace lzp
