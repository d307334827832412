// =============================================================================
// model.h : transaction-level reference model of the engine
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "curve.h"

namespace lzp {

// =============================================================================
// Interface constants
// =============================================================================

constexpr int NumRings  = 16;
constexpr int NumSlots  = 64;
constexpr int NumCurves = 16;
constexpr int KeyBits   = 576;
constexpr int KeyWords  = KeyBits / 32;
constexpr int KeyBeats  = KeyBits / 64;

enum Opcode : uint8_t {
  OpCurveLoad = 0x01,
  OpKeygen    = 0x02,
  OpValidate  = 0x03,
  OpEcdh      = 0x04,
  OpSign      = 0x05,
  OpVerify    = 0x06,
  OpPointMul  = 0x07,
  OpX25519    = 0x08,
  // long-integer programs (section 12)
  OpModexpPub = 0x09,
  OpModexp    = 0x0A,
  // key-object programs of the second long-integer stage
  OpRsaPriv    = 0x0B,
  OpRsaCrt     = 0x0C,
  OpFfdhKeygen = 0x0D,
  OpFfdh       = 0x0E,
};

enum Status : uint8_t {
  StOk            = 0x00,
  StVerifyFail    = 0x01,
  StDescError     = 0x02,
  StBusError      = 0x03,
  StBadOpcode     = 0x04,
  StBadCurve      = 0x05,
  StKeyError      = 0x06,
  StPointInvalid  = 0x07,
  StPointInfinity = 0x08,
  StFault         = 0x09,
  StCurveError    = 0x0A,
  StEntropyError  = 0x0B,
  StAborted       = 0x0C,
  StKeyZeroized   = 0x0D,
  StScalarRange   = 0x0E,
  // long-integer status codes (section 12.3)
  StOperandInvalid = 0x0F,
  StLengthError    = 0x10,
};

const char* status_name(int status);

// descriptor flags
constexpr uint8_t FlagCofactor  = 1u << 0;
constexpr uint8_t FlagInBig     = 1u << 1;
constexpr uint8_t FlagOutBig    = 1u << 2;
constexpr uint8_t FlagKeyInSlot = 1u << 3;
constexpr uint8_t FlagPrime     = 1u << 4;  // long-integer opcodes only
constexpr uint8_t FlagFullCheck = 1u << 5;  // FFDH only

// VERSION of a build with the first long-integer stage (section 12)
constexpr uint32_t VersionLongValue = 0x00010100;

// secure key port responses
enum SkeyStatus : uint8_t { SkeyOk = 0, SkeyRefused = 1, SkeyAborted = 2 };

// AXI responses
constexpr int RespOkay   = 0;
constexpr int RespExOkay = 1;
constexpr int RespSlvErr = 2;
constexpr int RespDecErr = 3;

// =============================================================================
// Memory images
// =============================================================================

struct Descriptor {
  uint8_t opcode   = 0;
  uint8_t curve    = 0;
  uint8_t flags    = 0;
  uint8_t key_slot = 0;
  std::array<uint8_t, 4> reserved{};
  std::array<uint64_t, 4> in{};
  std::array<uint64_t, 2> out{};
  uint64_t tag = 0;

  std::vector<uint8_t> encode() const;
};

struct CompletionRecord {
  uint16_t index  = 0;
  uint8_t  status = 0;
  bool     phase  = false;
  uint8_t  spare  = 0;  // byte 3 bits [6:0]
  uint32_t cycles = 0;
  uint64_t upper  = 0;

  static CompletionRecord decode(const uint8_t* bytes);
};

// Pure function of (seed, index), so the model and the source agree on every word.
class EntropyStream {
 public:
  explicit EntropyStream(uint64_t seed = 1) : seed_(seed) {}
  uint64_t word(uint64_t index) const;
  // a chosen word at one index, set on the source's and the model's stream alike
  void force(uint64_t index, uint64_t value) { forced_.emplace_back(index, value); }

 private:
  uint64_t seed_;
  std::vector<std::pair<uint64_t, uint64_t>> forced_;
};

// =============================================================================
// Model state
// =============================================================================

enum class SlotState { Empty, Loading, Valid, Scrubbing };

// slot metadata kinds (section 9)
enum KeyKind : int { KindEc = 0, KindRsaCrt = 1, KindRsaPriv = 2, KindFfdh = 3, KindCont = 4 };
constexpr int NumKeyKinds = 5;

// kind, binding and span written with a key
struct KeyMeta {
  int kind = KindEc;
  int binding = 0;
  int span = 0;

  static KeyMeta ec(int entry) { return KeyMeta{KindEc, entry, 1}; }
  static KeyMeta cont(int head) { return KeyMeta{KindCont, head, 0}; }
  static KeyMeta head(int kind, int binding, int span) { return KeyMeta{kind, binding, span}; }

  // KEY_CMD bits [14:12], [21:16] and [28:24]
  uint32_t key_cmd_bits() const {
    return (static_cast<uint32_t>(kind & 0x7) << 12) | (static_cast<uint32_t>(binding & 0x3F) << 16) |
           (static_cast<uint32_t>(span & 0x1F) << 24);
  }
  bool operator==(const KeyMeta& other) const {
    return kind == other.kind && binding == other.binding && span == other.span;
  }
};

struct Slot {
  SlotState state = SlotState::Empty;
  int owner = 0;
  Bn key;
  KeyMeta meta{};
};

struct CurveEntry {
  bool valid = false;
  std::shared_ptr<Curve> curve;
};

struct RingState {
  uint64_t desc_base = 0;
  uint64_t cpl_base  = 0;
  int      log2size  = 0;
  uint16_t prod      = 0;
  uint16_t cons      = 0;
  uint16_t cpl_prod  = 0;
  uint16_t cpl_cons  = 0;
  bool     enabled   = false;
  int      weight    = 0;

  uint32_t size() const { return 1u << log2size; }
  uint64_t desc_addr(uint16_t index) const { return desc_base + 64ull * (index % size()); }
  uint64_t cpl_addr(uint16_t index) const { return cpl_base + 16ull * (index % size()); }
};

struct Expected {
  uint8_t status = StOk;
  bool status_known = true;
  std::vector<std::pair<uint64_t, std::vector<uint8_t>>> writes;
  std::vector<std::pair<uint64_t, uint64_t>> write_ranges;  // [begin, end)
  int entropy_words = -1;                                   // -1: not predicted
  int64_t cycles = -1;                                      // record count, -1: not predicted
  Point result;
  Bn key;  // secret the job draws (KEYGEN key, SIGN nonce)
  std::string note;
  // long-integer jobs: jobs of one class must have one record count (section
  // 12.11), and the blinding word the model took
  std::string count_class;
  bool blinded = false;
  uint64_t blinding = 0;
};

using MemoryReader = std::function<std::vector<uint8_t>(uint64_t address, size_t length)>;

class Model {
 public:
  explicit Model(uint64_t entropy_seed);

  void reset();

  // registers
  bool reset_value(uint32_t address, uint32_t& value) const;
  uint64_t slot_valid_mask() const;
  uint64_t slot_scrub_mask() const;
  uint32_t slot_owner_word(int word) const;
  uint16_t curve_valid_mask() const;

  // keys
  bool key_commit(int ring, int slot, const Bn& key, const KeyMeta& meta, bool scrub_done);
  SkeyStatus secure_load(int ring, int slot, const Bn& key, const KeyMeta& meta);
  SkeyStatus secure_load_overrun(int ring, int slot);
  void zeroize(int slot);
  bool fault_zeroize(int ring, int slot);
  void scrub_finished(int slot);

  // jobs
  Expected execute(int ring, const Descriptor& desc, const MemoryReader& read);
  // The status of a CURVE_LOAD of the entry that passed its checks, at its
  // commit. A slot bound to the entry that became valid while the load ran
  // refuses the commit and leaves the entry invalid.
  uint8_t curve_load_commit(int entry);
  CompletionRecord complete(int ring, uint16_t index, uint8_t status);

  // RN_DRAW from entropy_used onwards, advancing it
  Bn draw_scalar(const Curve& curve);

  // long-integer stage of the build, on in every case
  bool long_path = true;
  // key programs built, one bit per opcode from RSA_PRIV (0x0B) to FFDH
  // (0x0E); the others end with BAD_OPCODE
  uint8_t key_programs = 0;
  // the memory's response to a burst [begin, end), for the long programs'
  // BUS_ERROR, which comes before their input checks
  std::function<int(uint64_t begin, uint64_t end, bool write)> bus_response;

  uint16_t curve_perm = 0x0001;
  std::array<Slot, NumSlots> slots;
  std::array<CurveEntry, NumCurves> curves;
  std::array<RingState, NumRings> rings;
  EntropyStream entropy;
  uint64_t entropy_used = 0;

 private:
  bool slot_readable(int ring, int slot) const;
  bool ec_key_readable(int ring, int slot, int entry) const;
  bool entry_bound(int entry) const;
  bool slot_writable(int ring, int slot) const;
  int field_draw_words(const Curve& curve);
  Expected keygen(int ring, const Descriptor& desc);
  Expected sign(int ring, const Descriptor& desc, const MemoryReader& read);
  Expected verify(const Descriptor& desc, const MemoryReader& read);
  Expected x25519(int ring, const Descriptor& desc, const MemoryReader& read);
  Expected curve_load(int ring, const Descriptor& desc, const MemoryReader& read);
  Expected point_mul(int ring, const Descriptor& desc, const MemoryReader& read);
  Expected ecdh(int ring, const Descriptor& desc, const MemoryReader& read);
  Expected validate(const Descriptor& desc, const MemoryReader& read);
  Expected modexp(int ring, const Descriptor& desc, const MemoryReader& read);    // modexp.cpp
  Expected long_key(int ring, const Descriptor& desc, const MemoryReader& read);  // longkey.cpp
};

// Doorbell rule: PROD stays or moves forward and at most 2^SIZE descriptors
// wait, with PROD and CONS as read in the cycle of the write.
bool doorbell_accepted(int log2size, uint16_t prod, uint16_t cons, uint16_t value);

// RFC 7748 scalar multiplication on u, scalar clamped, both 32 bytes little-endian
std::vector<uint8_t> x25519_reference(const std::vector<uint8_t>& scalar, const std::vector<uint8_t>& u);

// X25519 parameter block (field type Montgomery)
std::vector<uint8_t> curve25519_block();

// curve entry built from a CURVE_LOAD parameter block, nullptr if malformed
std::shared_ptr<Curve> curve_from_block(const std::vector<uint8_t>& block, std::string& reason);

}  // namespace lzp
