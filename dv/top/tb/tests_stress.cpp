// =============================================================================
// tests_stress.cpp : random stress of the engine's three invariants
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <unordered_map>
#include <unordered_set>

#include "helpers.h"
#include "helpers_long.h"
#include "model/modexp.h"
#include "tests.h"

namespace tb {

namespace {

constexpr uint64_t Open = UINT64_MAX;
constexpr int MaxStates = 4;

using lzp::SlotState;

bool names_slot(const lzp::Descriptor& desc) {
  return desc.opcode == lzp::OpKeygen || desc.opcode == lzp::OpEcdh || desc.opcode == lzp::OpSign ||
         ((desc.opcode == lzp::OpPointMul || desc.opcode == lzp::OpX25519) && (desc.flags & lzp::FlagKeyInSlot));
}

std::string spec(const char* section) {
  return std::string(" (Lanzhou-PKA Interface Specification, section ") + section + ")";
}

bool in_window(const std::vector<uint64_t>& edges, uint64_t from, uint64_t to) {
  return std::any_of(edges.begin(), edges.end(), [&](uint64_t edge) { return edge >= from && edge <= to; });
}

// =============================================================================
// Key slots
// =============================================================================

// Keys a slot may hold. A KEYGEN that stopped after its slot write leaves a
// key that is known only as the draw from some entropy word in a range.
struct KeySet {
  std::vector<Bn> keys;
  int entry = -1;
  uint64_t first = 0;
  uint64_t last = 0;
  bool ranged() const { return entry >= 0; }
};

struct SlotVersion {
  SlotState state = SlotState::Empty;
  int owner = 0;
  KeySet keys;
  lzp::KeyMeta meta;
  uint64_t start = 0;
  uint64_t end = Open;
  int writer = -1;   // KEYGEN job that may write it and has not ended
  int loader = -1;   // secure-port load that may have started it
};

// Versions of one slot with the edges between which each may have been
// current. Versions overlap where the order of events is free.
class SlotHistory {
 public:
  std::vector<SlotVersion> versions{SlotVersion{}};
  std::vector<uint64_t> zeroized;

  std::vector<SlotVersion> during(uint64_t from, uint64_t to, int skip_writer = -1) const {
    std::vector<SlotVersion> found;
    for (const auto& version : versions)
      if (version.start <= to && version.end >= from && (skip_writer < 0 || version.writer != skip_writer))
        found.push_back(version);
    return found;
  }

  // A KEYGEN that has not ended may still write after this change, so its
  // version stays open.
  void replace(uint64_t from, uint64_t to, SlotVersion version) {
    for (auto& old : versions)
      if (old.end == Open && old.writer < 0) old.end = to;
    version.start = from;
    version.end = Open;
    versions.push_back(version);
  }

  void add(SlotVersion version) { versions.push_back(version); }

  void zeroize(uint64_t edge) {
    zeroized.push_back(edge);
    SlotVersion scrubbing;
    scrubbing.state = SlotState::Scrubbing;
    replace(edge, edge, scrubbing);
    SlotVersion empty;
    empty.start = edge;
    add(empty);
  }

  void scrub_seen(uint64_t edge) {
    for (auto& version : versions)
      if (version.end == Open && version.state == SlotState::Scrubbing) version.end = edge;
  }

  bool scrubbing() const {
    return std::any_of(versions.begin(), versions.end(), [](const SlotVersion& version) {
      return version.end == Open && version.state == SlotState::Scrubbing;
    });
  }

  void erase_writer(int job) {
    versions.erase(std::remove_if(versions.begin(), versions.end(),
                                  [&](const SlotVersion& version) { return version.writer == job; }),
                   versions.end());
  }

  void erase_loader(int load) {
    versions.erase(std::remove_if(versions.begin(), versions.end(),
                                  [&](const SlotVersion& version) { return version.loader == load; }),
                   versions.end());
  }

  SlotVersion* writer(int job) {
    for (auto& version : versions)
      if (version.writer == job) return &version;
    return nullptr;
  }
};

bool writable(const SlotVersion& version, int ring) {
  return version.state == SlotState::Empty || (version.state == SlotState::Valid && version.owner == ring);
}

bool readable(const SlotVersion& version, int ring) {
  return version.state == SlotState::Valid && version.owner == ring;
}

bool ec_readable(const SlotVersion& version, int ring, int entry) {
  return readable(version, ring) && version.meta.kind == lzp::KindEc && version.meta.binding == entry;
}

// =============================================================================
// Interrupt coalescing
// =============================================================================

// IRQ_CAUSE, U and the coalescing timer of every ring, advanced edge by edge.
// A record handshake in the edge where the timer fires has two readings, so a
// ring holds up to MaxStates candidate states. A ring under reset is unknown
// until software sees the reset finished.
class IrqModel {
 public:
  struct State {
    uint32_t unsignalled = 0;
    uint64_t since = 0;
    bool cause = false;
    bool operator==(const State& other) const {
      return unsignalled == other.unsignalled && (unsignalled == 0 || since == other.since) && cause == other.cause;
    }
  };
  struct Ring {
    std::vector<State> states{State{}};
    bool known = true;
    uint32_t count = 0;
    uint32_t timeout = 0;
    uint16_t cpl_prod = 0;
    bool counting = true;
  };

  std::array<Ring, lzp::NumRings> rings;
  uint16_t enable = 0;

  void advance(uint64_t edge, int record_ring, uint16_t clear) {
    for (int r = 0; r < lzp::NumRings; ++r) {
      Ring& ring = rings[r];
      bool count = record_ring == r && ring.counting;
      if (count) ++ring.cpl_prod;
      if (!ring.known) continue;
      uint32_t limit = std::max<uint32_t>(ring.count, 1);
      bool cleared = (clear >> r) & 1;
      std::vector<State> next;
      // a set and a clear in one edge leave the cause set
      auto keep = [&](State state, bool set) {
        if (set) state.cause = true;
        else if (cleared) state.cause = false;
        if (std::find(next.begin(), next.end(), state) == next.end()) next.push_back(state);
      };
      for (State state : ring.states) {
        bool fire = state.unsignalled > 0 && ring.timeout != 0 && edge - state.since >= ring.timeout;
        if (!count) {
          if (fire) state.unsignalled = 0;
          keep(state, fire);
        } else if (!fire) {
          if (state.unsignalled == 0) state.since = edge;
          bool set = ++state.unsignalled >= limit;
          if (set) state.unsignalled = 0;
          keep(state, set);
        } else {
          State timer_first = state;
          timer_first.unsignalled = limit <= 1 ? 0 : 1;
          timer_first.since = edge;
          keep(timer_first, true);
          State count_first = state;
          count_first.unsignalled = 0;
          keep(count_first, true);
        }
      }
      ring.states = next;
      if (ring.states.size() > MaxStates) ring.known = false;
    }
  }

  // cause of a ring: 0, 1, or -1 when unknown
  int cause(int r) const {
    const Ring& ring = rings[r];
    if (!ring.known) return -1;
    bool first = ring.states.front().cause;
    for (const State& state : ring.states)
      if (state.cause != first) return -1;
    return first;
  }

  int unsignalled(int r) const {
    const Ring& ring = rings[r];
    if (!ring.known) return -1;
    uint32_t first = ring.states.front().unsignalled;
    for (const State& state : ring.states)
      if (state.unsignalled != first) return -1;
    return static_cast<int>(first);
  }

  // irq_o one edge after these registers: 0, 1, or -1 when unknown
  int line() const {
    bool unknown = false;
    for (int r = 0; r < lzp::NumRings; ++r) {
      if (!((enable >> r) & 1)) continue;
      int value = cause(r);
      if (value == 1) return 1;
      if (value < 0) unknown = true;
    }
    return unknown ? -1 : 0;
  }

  void reset_started(int r) {
    rings[r].known = false;
    rings[r].counting = false;
  }

  void reset_seen(int r) { rings[r] = Ring{}; }
};

// =============================================================================
// Jobs and rings
// =============================================================================

enum class Kind {
  PointMul,
  PointMulSlot,
  Ecdh,
  Keygen,
  Sign,
  Verify,
  Validate,
  BadOpcode,
  BadLength,
  BadCurve,
  BadSlot,
  CurveLoad,
  ModexpPub,
  Modexp,
  ModexpPrime
};

constexpr int KindCount = static_cast<int>(Kind::ModexpPrime) + 1;

const char* kind_name(Kind kind) {
  static const char* names[] = {"POINT_MUL",  "POINT_MUL slot", "ECDH",       "KEYGEN",     "SIGN",
                                "VERIFY",     "VALIDATE",       "bad opcode", "bad length", "bad curve",
                                "bad slot",   "CURVE_LOAD",     "MODEXP_PUB", "MODEXP",     "MODEXP PRIME"};
  return names[static_cast<int>(kind)];
}

// Events aimed at a long job, a random time after its first operand load.
enum class LongStop { None, Abort, Reset, Zeroize, Quiesce, Outage };
constexpr int LongStopCount = static_cast<int>(LongStop::Outage) + 1;
const char* stop_name(LongStop stop) {
  static const char* names[] = {"none", "abort", "ring reset", "zeroize", "QUIESCE", "entropy outage"};
  return names[static_cast<int>(stop)];
}

// Cycles of a long job that passes its checks, from the planned product
// counts and the lone-product time of the architecture's budgets, with about
// 2,000 cycles for the loads, the constants, the store and the scrub.
uint64_t long_estimate(const lzp::LongJob& job, const Bn& exponent) {
  uint64_t s = (job.mod_bits + 63) / 64;
  uint64_t n = (s + 3) / 4;
  uint64_t product = std::max<uint64_t>(2 * n, 8) * s + 25;
  uint64_t products;
  if (job.opcode == lzp::OpModexpPub) {
    products = 2ull * exponent.bits() + 8;
  } else {
    uint64_t bits = job.prime ? job.mod_bits + 64 : job.exp_bits;
    products = 5 * ((bits + 3) / 4) + 18;
  }
  return products * product + 2000;
}

struct Job {
  int id = 0;
  int ring = 0;
  int epoch = 0;
  uint16_t index = 0;
  Kind kind = Kind::BadOpcode;
  lzp::Descriptor desc;
  int entry = -1;
  int slot = -1;
  uint64_t doorbell = 0;
  uint64_t entropy_first = 0;
  std::vector<std::pair<uint64_t, uint64_t>> outputs;
  int abort = -1;
  bool recorded = false;
  bool dropped = false;
  uint8_t status = 0xFF;
  uint32_t cycles = 0;
  uint64_t record_issue = 0;
  lzp::Point point;
  Bn digest;
  std::vector<uint64_t> stores;  // first cycle of each W beat with bytes enabled

  // long-integer jobs
  bool is_long = false;
  bool lengths_ok = false;
  Bn base, modulus, exponent;
  bool modulus_prime = false;
  std::array<uint64_t, 4> operand{};  // b, m, e, out0
  std::array<int, 4> length{};
  bool load_error = false;
  bool store_error = false;
  uint64_t estimate = 0;
  LongStop stop = LongStop::None;
  uint64_t stop_delay = 0;
  uint64_t loads_seen = 0;     // edge of the first load, 0 before it
  uint64_t loads_entropy = 0;  // words taken before it
  int last_operand = 0;
  std::set<uint64_t> loaded;        // burst starts
  std::set<uint64_t> store_bursts;  // burst starts
};

// Bytes of a long job's operand, rounded out to whole beats.
struct LongArea {
  uint64_t end;
  int job;
  int operand;
};

struct RingState {
  int id = 0;
  int log2size = 4;
  int max_log2size = 4;
  int weight = 0;
  int coal_count = 0;
  uint32_t coal_timeout = 0;
  int lag = 0;
  uint64_t desc_base = 0;
  uint64_t cpl_base = 0;

  bool enable = false;
  uint64_t enable_edge = 0;
  uint16_t prod = 0;
  uint16_t landed = 0;
  uint16_t cpl_cons = 0;
  int epoch = 0;
  std::map<uint16_t, int> jobs;
  std::vector<int> staged;

  bool aborting = false;
  uint16_t snapshot = 0;
  uint64_t abort_edge = 0;
  int abort = -1;
  bool abort_flushed = false;
  uint64_t enable_at = 0;

  bool resetting = false;
  uint64_t reset_edge = 0;

  int window_slot = 0;
  int secure_slot = 0;
  int keygen_slot = 0;
  bool window_reload = true;
  bool secure_reload = true;

  uint32_t size() const { return 1u << log2size; }
  uint16_t waiting() const { return static_cast<uint16_t>(prod - landed); }
};

struct SecureLoad {
  int id = -1;
  int ring = 0;
  int slot = 0;
  Bn key;
  lzp::KeyMeta meta;
  uint64_t start = 0;
  uint64_t first_beat = Open;
  bool active = false;
};

struct ReadSnapshot {
  uint64_t edge = 0;
  std::array<int, lzp::NumRings> cause{};
  std::array<int, lzp::NumRings> unsignalled{};
  std::array<int, lzp::NumRings> cpl_prod{};
  std::array<uint16_t, lzp::NumRings> landed{};
  std::array<uint16_t, lzp::NumRings> cpl_cons{};
};

struct Settings {
  int descriptors;
  int prime_jobs;
  int p256_jobs;
  uint64_t budget;
  int long_percent;      // chance of a long-integer job while long_budget lasts
  int long_bits;         // largest mod_bits
  uint64_t long_budget;  // estimated cycles of all long jobs
};

struct Beat {
  uint64_t cycle;
  std::array<uint8_t, 16> data;
};

// =============================================================================
// Scenario
// =============================================================================

class Stress {
 public:
  Stress(Bench& bench_in, const Settings& settings_in) : bench(bench_in), settings(settings_in), shadow(0) {
    ring_slot.fill(-1);
  }
  ~Stress() { bench.monitor = nullptr; }
  void run();

 private:
  // setup and driver
  void setup();
  void configure(RingState& ring);
  void tick();
  void service();
  void drain();
  bool due(uint64_t mean);
  RingState& any_ring() { return rings[bench.random.below(static_cast<uint32_t>(rings.size()))]; }

  void post(RingState& ring);
  void consume(RingState& ring, bool all);
  void abort(RingState& ring);
  void ring_reset(RingState& ring);
  void reset_done(RingState& ring);
  void zeroize();
  void zeroize_slot(int slot);
  void toggle_quiesce();
  void interrupts();
  void bus_settings();
  void entropy_settings();
  void rotate_keys();
  void toggle_enable(RingState& ring);
  void bad_doorbell(RingState& ring);
  void change_timeout(RingState& ring);
  void check_registers();
  void check_slot_registers(const std::string& what);
  void commit_window(RingState& ring);
  void start_secure_load(RingState& ring);
  void finish_secure_load();
  void final_checks();

  // descriptors
  Job make_job(RingState& ring);
  bool make_long_job(RingState& ring, Job& job);
  void bad_length_job(Job& job);
  void register_long(const Job& job);
  int pick_entry();
  const lzp::Curve& curve_of(int entry) const { return *named[entry]; }
  lzp::Point input_point(const lzp::Curve& curve, bool for_validate, bool cofactor_mode);
  Bn new_key();
  lzp::KeyMeta new_meta();
  int foreign_slot(const RingState& ring, bool keygen);

  // monitor and checker
  void monitor();
  void register_edge(uint64_t edge, uint32_t address, uint32_t data);
  void posted(RingState& ring, uint64_t edge, uint32_t value);
  void abort_started(RingState& ring, uint64_t edge);
  void reset_started(RingState& ring, uint64_t edge);
  void record_landed(size_t log_index);
  int admission(const Job& job) const;
  void check_job(Job& job, const lzp::CompletionRecord& record, uint64_t issue);
  void keygen_ended(Job& job, const lzp::CompletionRecord& record);
  void check_result(Job& job, const std::vector<SlotVersion>& versions, const lzp::Expected& plain);
  void check_long_job(Job& job, const lzp::CompletionRecord& record);
  void check_long_result(Job& job);
  lzp::Expected long_expected(const Job& job, uint64_t word);
  LongArea* long_area_at(uint64_t address);
  void long_load(uint64_t address, int beats, uint64_t edge);
  void long_store(uint64_t address, int beats);
  void long_stops();
  bool match_point_mul(Job& job, const KeySet& keys, const std::vector<uint8_t>& seen);
  Bn draw(int entry, uint64_t index);
  void fetch_started(uint64_t address, uint64_t cycle);
  void stored(uint64_t rise, uint16_t strobe);
  RingState* ring_at(uint64_t address, bool completion);
  std::string where(const Job& job) const;
  void scan_for_keys();

  Bench& bench;
  Settings settings;
  lzp::Model shadow;
  std::vector<RingState> rings;
  std::array<int, lzp::NumRings> ring_slot{};
  std::vector<Job> jobs;
  std::array<SlotHistory, lzp::NumSlots> slots;
  std::vector<int> used_slots;
  IrqModel irq;
  int entries[3] = {-1, -1, -1};
  std::array<const lzp::Curve*, lzp::NumCurves> named{};
  int prime_left = 0;
  int p256_left = 0;
  int posted_count = 0;

  // register port
  bool lite_aw = false;
  bool lite_w = false;
  uint32_t lite_address = 0;
  uint32_t lite_data = 0;
  uint64_t last_write_edge = 0;
  ReadSnapshot last_read;
  std::array<int, 2> line_history{{0, 0}};

  // memory port
  bool ar_pending = false;
  bool aw_pending = false;
  uint64_t aw_rise = 0;
  std::deque<uint64_t> record_addresses;
  struct Burst {
    int id;
    uint64_t address;
    int beats;
  };
  std::deque<Burst> write_bursts;
  int write_beat = 0;
  std::deque<std::pair<uint64_t, uint16_t>> pending_strobes;
  bool w_pending = false;
  uint64_t w_rise = 0;
  std::map<uint64_t, int> output_owner;
  std::map<size_t, std::pair<uint64_t, uint16_t>> record_issue;  // log index: rise cycle, CPL_CONS
  std::map<size_t, bool> record_quiesced;
  size_t record_cursor = 0;
  std::vector<Beat> write_beats;
  std::vector<Beat> read_beats;
  std::vector<std::pair<uint64_t, uint32_t>> register_reads;

  // global state
  bool quiesce = false;
  uint64_t quiesce_edge = 0;
  uint64_t quiesce_until = 0;
  uint32_t entropy_timeout = 0;
  uint64_t starved = 0;
  uint64_t starved_run = 0;
  std::vector<uint64_t> timeout_edges;
  int strict_timeouts = 0;
  uint64_t outage_until = 0;
  SecureLoad load;
  int loads = 0;
  uint64_t last_tick = 0;
  std::map<std::pair<int, uint64_t>, Bn> draws;
  std::vector<Bn> secrets;
  std::vector<KeySet> ranged_keys;
  std::set<int> zeroize_pending;
  std::map<uint64_t, LongArea> long_areas;
  std::vector<int> long_watch;
  uint64_t long_spent = 0;

  // tallies
  std::map<int, int> statuses;
  std::map<std::pair<int, int>, int> kind_statuses;
  int aborts = 0;
  int resets = 0;
  int zeroizes = 0;
  int quiesces = 0;
  int irq_checks = 0;
  int line_checks = 0;
  int load_results[3] = {0, 0, 0};
  int commits = 0;
  int keys_recovered = 0;
  int long_jobs = 0;
  uint64_t long_cycles = 0;
  int long_results = 0;
  int long_bus_errors = 0;
  int long_invalid = 0;
  std::array<int, LongStopCount> long_stop_counts{};
};

// =============================================================================
// Setup
// =============================================================================

void Stress::setup() {
  boot(bench);
  irq = IrqModel();
  bench.monitor = [this] { monitor(); };

  // curves on ring 0, which keeps CURVE_PERM
  bench.setup_ring(0);
  std::vector<int> free_entries;
  for (int entry = 0; entry < lzp::NumCurves; ++entry) free_entries.push_back(entry);
  for (int i = 0; i < 3; ++i) {
    size_t pick = bench.random.below(static_cast<uint32_t>(free_entries.size()));
    entries[i] = free_entries[pick];
    free_entries.erase(free_entries.begin() + pick);
  }
  const char* names[3] = {"sect163k1", "secp128r2", "secp256r1"};
  for (int i = 0; i < (settings.p256_jobs > 0 ? 3 : 2); ++i) {
    named[entries[i]] = &lzp::Curve::named(names[i]);
    bench.load_curve(0, entries[i], *named[entries[i]]);
  }
  // Long operands above 512 bits take more than six beats. The memory then
  // allows 33, and the monitor holds every other load and store to six.
  if (settings.long_bits > 512) bench.memory.max_job_beats = 33;
  shadow = bench.model;
  prime_left = settings.prime_jobs;
  p256_left = settings.p256_jobs;

  // entropy timeout well above the short stalls
  entropy_timeout = 600 + bench.random.below(1800);
  bench.write(reg::EntTimeout, entropy_timeout);

  // four to eight rings with three slots each
  std::vector<int> numbers;
  for (int r = 1; r < lzp::NumRings; ++r) numbers.push_back(r);
  int count = 4 + static_cast<int>(bench.random.below(5));
  std::vector<int> free_slots;
  for (int s = 0; s < lzp::NumSlots; ++s) free_slots.push_back(s);
  auto take = [&](std::vector<int>& from) {
    size_t pick = bench.random.below(static_cast<uint32_t>(from.size()));
    int value = from[pick];
    from.erase(from.begin() + pick);
    return value;
  };
  for (int i = 0; i < count; ++i) {
    RingState ring;
    ring.id = take(numbers);
    ring.window_slot = take(free_slots);
    ring.secure_slot = take(free_slots);
    ring.keygen_slot = take(free_slots);
    for (int slot : {ring.window_slot, ring.secure_slot, ring.keygen_slot}) used_slots.push_back(slot);
    ring_slot[ring.id] = static_cast<int>(rings.size());
    rings.push_back(ring);
  }
  for (int i = 0; i < 2; ++i) used_slots.push_back(take(free_slots));
  for (auto& ring : rings) configure(ring);

  bench.write(reg::IrqEnable, bench.random.below(0x10000));
  bench.write(reg::IrqCause, 0xFFFF);
  for (auto& ring : rings) {
    commit_window(ring);
    ring.window_reload = false;
  }
  std::printf("stress: rings");
  for (const auto& ring : rings)
    std::printf(" %d(size %d weight %d count %d timeout %u lag %d)", ring.id, 1 << ring.log2size, ring.weight,
                ring.coal_count, ring.coal_timeout, ring.lag);
  std::printf(", entries %d %d %d, ENT_TIMEOUT %u\n", entries[0], entries[1], entries[2], entropy_timeout);
}

// Bases, SIZE and coalescing of a disabled ring at zero indices, then ENABLE.
void Stress::configure(RingState& ring) {
  ring.log2size = 1 + static_cast<int>(bench.random.below(4));
  ring.weight = static_cast<int>(bench.random.below(16));
  ring.coal_count = bench.random.percent(40) ? 0 : static_cast<int>(1 + bench.random.below(6));
  ring.coal_timeout = bench.random.percent(30) ? 0 : 50 + bench.random.below(4000);
  ring.lag = static_cast<int>(bench.random.below(ring.size() + 1));
  int keep = std::max(ring.max_log2size, ring.log2size);
  bench.setup_ring(ring.id, ring.log2size, ring.weight, false);
  lzp::RingState& model = bench.model.rings[ring.id];
  ring.desc_base = model.desc_base;
  ring.cpl_base = model.cpl_base;
  ring.max_log2size = keep;
  model.log2size = keep;
  bench.memory.allowed_writes.emplace_back(ring.cpl_base, ring.cpl_base + (16ull << keep));

  // software clears the phase bytes before it enables the ring
  for (uint32_t entry = 0; entry < (1u << keep); ++entry) {
    uint64_t address = ring.cpl_base + 16ull * entry + 3;
    bench.memory.set_byte(address, bench.memory.byte(address) & 0x7F);
  }
  bench.write(reg::ring(ring.id, reg::CoalCnt), static_cast<uint32_t>(ring.coal_count));
  bench.write(reg::ring(ring.id, reg::CoalTmo), ring.coal_timeout);
  bench.write(reg::ring(ring.id, reg::RCtrl), reg::RingEnable | static_cast<uint32_t>(ring.weight) << 4);
}

// =============================================================================
// Driver
// =============================================================================

bool Stress::due(uint64_t mean) {
  uint64_t elapsed = bench.cycle() - last_tick;
  return bench.random.below(static_cast<uint32_t>(mean)) < elapsed;
}

void Stress::run() {
  setup();
  last_tick = bench.cycle();
  while (posted_count < settings.descriptors && bench.cycle() < settings.budget) tick();
  drain();
  final_checks();
}

void Stress::tick() {
  service();
  if (due(700)) post(any_ring());
  if (due(500)) consume(any_ring(), false);
  if (due(4000)) check_registers();
  if (due(110000)) abort(any_ring());
  if (due(200000)) ring_reset(any_ring());
  if (due(30000)) zeroize();
  if (due(90000)) toggle_quiesce();
  if (due(6000)) interrupts();
  if (due(25000)) bus_settings();
  if (due(20000)) entropy_settings();
  if (due(35000)) rotate_keys();
  if (due(80000)) toggle_enable(any_ring());
  if (due(150000)) bad_doorbell(any_ring());
  if (due(40000)) change_timeout(any_ring());
  if (due(60000)) check_slot_registers("random check");
  long_stops();
  last_tick = bench.cycle();
  bench.step(20 + bench.random.below(150));
}

// Chores that keep the scenario going: ends of outages and QUIESCE, finished
// aborts and resets, key reloads and the secure port's responses.
void Stress::service() {
  uint64_t now = bench.cycle();
  if (outage_until && now >= outage_until) {
    bench.entropy.stopped = false;
    outage_until = 0;
  }
  if (quiesce && now >= quiesce_until) toggle_quiesce();
  if (load.active && !bench.skey.busy()) finish_secure_load();
  for (int slot : zeroize_pending) zeroize_slot(slot);
  zeroize_pending.clear();

  for (auto& ring : rings) {
    if (ring.aborting && bench.random.percent(30)) {
      uint32_t status = bench.read(reg::ring(ring.id, reg::RStatus));
      if (!(status & 2) && ring.aborting) {
        // the flush reached the snapshot
        if (ring.landed != ring.snapshot)
          fail("ring " + std::to_string(ring.id) + " left ABORTING with " + std::to_string(ring.landed) +
               " records, snapshot " + std::to_string(ring.snapshot) + spec("8.8"));
        bench.expect_read(reg::ring(ring.id, reg::Cons), ring.snapshot, "CONS at the end of an abort", 0xFFFF);
        bench.expect_read(reg::ring(ring.id, reg::RCtrl), 0, "ENABLE after an abort", reg::RingEnable);
        ring.aborting = false;
        ring.enable = false;
        ring.enable_edge = bench.cycle();
        ring.enable_at = bench.cycle() + 500 + bench.random.below(20000);
      }
    }
    if (ring.resetting && bench.random.percent(30)) {
      if (!(bench.read(reg::ring(ring.id, reg::RCtrl)) & reg::RingReset)) reset_done(ring);
    }
    if (!ring.aborting && !ring.resetting && !ring.enable && ring.enable_at && now >= ring.enable_at) {
      bench.write(reg::ring(ring.id, reg::RCtrl), reg::RingEnable | static_cast<uint32_t>(ring.weight) << 4);
      ring.enable_at = 0;
    }
    for (int slot : {ring.window_slot, ring.secure_slot, ring.keygen_slot}) {
      if (!slots[slot].scrubbing() || !bench.random.percent(40)) continue;
      uint32_t scrub = bench.read(slot < 32 ? reg::SlotScrubLo : reg::SlotScrubHi);
      if (!((scrub >> (slot % 32)) & 1)) slots[slot].scrub_seen(last_read.edge);
    }
    if (ring.resetting) continue;
    if (ring.window_reload && !slots[ring.window_slot].scrubbing()) {
      ring.window_reload = false;
      commit_window(ring);
    }
    if (ring.secure_reload && !load.active && !slots[ring.secure_slot].scrubbing()) {
      ring.secure_reload = false;
      start_secure_load(ring);
    }
  }
}

void Stress::drain() {
  if (quiesce) toggle_quiesce();
  bench.entropy.stopped = false;
  outage_until = 0;
  uint64_t start = bench.cycle();
  auto outstanding = [&] {
    return std::any_of(jobs.begin(), jobs.end(), [](const Job& job) { return !job.recorded && !job.dropped; });
  };
  while (outstanding() || std::any_of(rings.begin(), rings.end(), [](const RingState& ring) {
           return ring.aborting || ring.resetting || !ring.enable;
         })) {
    if (bench.cycle() - start > 1500000) {
      std::string text;
      for (const auto& job : jobs)
        if (!job.recorded && !job.dropped && text.size() < 600) text += " " + where(job);
      for (const auto& ring : rings)
        text += " [ring " + std::to_string(ring.id) + (ring.aborting ? " aborting" : "") +
                (ring.resetting ? " resetting" : "") + (ring.enable ? "" : " disabled") + "]";
      fail("drain did not finish, waiting:" + text);
    }
    service();
    long_stops();
    for (auto& ring : rings) {
      if (!ring.aborting && !ring.resetting && !ring.enable && !ring.enable_at) ring.enable_at = bench.cycle();
      if (ring.cpl_cons != ring.landed && !ring.resetting) consume(ring, true);
    }
    if (bench.random.percent(10)) check_registers();
    bench.step(100 + bench.random.below(200));
  }
}

void Stress::post(RingState& ring) {
  // a doorbell during a reset is left out, because the reset can end at any time
  if (posted_count >= settings.descriptors || ring.resetting) return;
  uint32_t free = ring.size() - ring.waiting();
  if (free == 0) return;
  int count = 1 + static_cast<int>(bench.random.below(std::min<uint32_t>(free, 4)));
  count = std::min(count, settings.descriptors - posted_count);
  for (int i = 0; i < count; ++i) {
    Job job = make_job(ring);
    job.id = static_cast<int>(jobs.size());
    job.ring = ring.id;
    uint16_t index = static_cast<uint16_t>(ring.prod + i);
    bench.memory.write(ring.desc_base + 64ull * (index % ring.size()), job.desc.encode());
    for (const auto& range : job.outputs) {
      bench.memory.allowed_writes.push_back(range);
      output_owner[range.first] = job.id;
    }
    ring.staged.push_back(job.id);
    jobs.push_back(job);
    if (job.is_long) register_long(jobs.back());
  }
  int response = bench.write(reg::ring(ring.id, reg::Prod), static_cast<uint16_t>(ring.prod + count));
  if (response != lzp::RespOkay)
    fail("doorbell of ring " + std::to_string(ring.id) + " to " + std::to_string(ring.prod) + " refused" +
         spec("8.1"));
  if (ring.aborting) bench.cover(cover::DoorbellDuringAbort);
}

void Stress::consume(RingState& ring, bool all) {
  if (ring.resetting || ring.cpl_cons == ring.landed) return;
  uint16_t unconsumed = static_cast<uint16_t>(ring.landed - ring.cpl_cons);
  uint16_t keep = all ? 0 : static_cast<uint16_t>(bench.random.below(static_cast<uint32_t>(ring.lag) + 1));
  if (!all && ring.waiting() >= ring.size() && bench.random.percent(50)) keep = 0;
  if (keep >= unconsumed) return;
  uint16_t target = static_cast<uint16_t>(ring.landed - keep);
  if (bench.write(reg::ring(ring.id, reg::CplCons), target) != lzp::RespOkay) fail("CPL_CONS write refused");
}

// A ring that the bench still sees aborting or resetting gets no new abort or
// reset, because the engine may have ended the first one already.
void Stress::abort(RingState& ring) {
  if (ring.resetting || ring.aborting) return;
  bench.write(reg::ring(ring.id, reg::RCtrl),
              reg::RingAbort | (ring.enable ? reg::RingEnable : 0) | static_cast<uint32_t>(ring.weight) << 4);
}

void Stress::ring_reset(RingState& ring) {
  if (ring.resetting) return;
  uint32_t value = reg::RingReset | static_cast<uint32_t>(ring.weight) << 4;
  if (bench.random.percent(30)) value |= reg::RingAbort | reg::RingEnable;
  if (load.active && load.ring == ring.id) bench.cover(cover::RingResetDuringLoad);
  if (ring.aborting) bench.cover(cover::ResetDuringAbort);
  bench.write(reg::ring(ring.id, reg::RCtrl), value);
}

// The indices, STATUS and the ring's cause bit after a reset, then the ring
// is set up afresh.
void Stress::reset_done(RingState& ring) {
  uint64_t seen = bench.cycle();
  std::string name = "ring " + std::to_string(ring.id);
  for (uint32_t offset : {reg::Prod, reg::Cons, reg::CplProd, reg::CplCons})
    bench.expect_read(reg::ring(ring.id, offset), 0, name + " index after a ring reset" + spec("8.9"), 0xFFFF);
  bench.expect_read(reg::ring(ring.id, reg::RStatus), 0, name + " STATUS after a ring reset" + spec("8.9"));
  uint32_t cause = bench.read(reg::IrqCause);
  if ((cause >> ring.id) & 1)
    fail("IRQ_CAUSE bit " + std::to_string(ring.id) + " set after its ring reset" + spec("8.9"));

  // jobs without a record are gone, and a KEYGEN among them may have written its slot
  for (auto& entry : ring.jobs) {
    Job& job = jobs[entry.second];
    if (job.recorded) continue;
    job.dropped = true;
    statuses[-1]++;
    if (job.kind != Kind::Keygen || job.slot < 0) continue;
    SlotVersion* version = slots[job.slot].writer(job.id);
    if (version) {
      version->keys.last = bench.entropy.consumed;
      version->writer = -1;
      ranged_keys.push_back(version->keys);
      SlotVersion late = *version;
      late.start = ring.reset_edge;
      late.end = Open;
      slots[job.slot].add(late);
    }
    zeroize_pending.insert(job.slot);
  }
  ring.jobs.clear();
  ring.staged.clear();
  ring.prod = 0;
  ring.landed = 0;
  ring.cpl_cons = 0;
  ring.epoch++;
  ring.resetting = false;
  ring.aborting = false;
  ring.enable = false;
  ring.enable_edge = seen;
  ring.enable_at = 0;
  irq.reset_seen(ring.id);
  configure(ring);
  ring.window_reload = true;
  ring.secure_reload = true;
  zeroize_pending.insert(ring.keygen_slot);
}

void Stress::zeroize() {
  // mostly a slot that a waiting job names
  int slot = used_slots[bench.random.below(static_cast<uint32_t>(used_slots.size()))];
  std::vector<int> in_use;
  for (const auto& job : jobs)
    if (!job.recorded && !job.dropped && job.slot >= 0) in_use.push_back(job.slot);
  if (!in_use.empty() && bench.random.percent(75))
    slot = in_use[bench.random.below(static_cast<uint32_t>(in_use.size()))];
  if (load.active && load.slot == slot) bench.cover(cover::ZeroizeDuringLoad);
  zeroize_slot(slot);
}

void Stress::zeroize_slot(int slot) {
  bench.write(reg::Zeroize, static_cast<uint32_t>(slot));
  for (auto& ring : rings) {
    if (slot == ring.window_slot) ring.window_reload = true;
    if (slot == ring.secure_slot) ring.secure_reload = true;
  }
}

void Stress::toggle_quiesce() {
  bool set = !quiesce;
  bench.write(reg::Ctrl, set ? 1 : 0);
  if (set) quiesce_until = bench.cycle() + 1000 + bench.random.below(12000);
}

void Stress::interrupts() {
  switch (bench.random.below(3)) {
    case 0: bench.write(reg::IrqEnable, bench.random.below(0x10000)); break;
    case 1: bench.write(reg::IrqCause, bench.random.below(0x10000)); break;
    default: {
      uint32_t value = bench.read(reg::IrqCause);
      ++irq_checks;
      for (int r = 0; r < lzp::NumRings; ++r) {
        int expected = last_read.cause[r];
        if (expected >= 0 && static_cast<int>((value >> r) & 1) != expected)
          fail("IRQ_CAUSE bit " + std::to_string(r) + " read " + std::to_string((value >> r) & 1) + ", expected " +
               std::to_string(expected) + " at edge " + std::to_string(last_read.edge) +
               spec("8.6"));
      }
      if (value >> 16) fail("IRQ_CAUSE bits above 15 set");
    }
  }
}

void Stress::bus_settings() {
  AxiMemory& memory = bench.memory;
  memory.read_latency = 1 + bench.random.below(bench.random.percent(20) ? 200 : 40);
  memory.write_latency = 1 + bench.random.below(bench.random.percent(20) ? 200 : 40);
  memory.ready_chance = 35 + bench.random.below(66);
  memory.valid_chance = 35 + bench.random.below(66);
  memory.reorder = bench.random.percent(50);
  memory.interleave = bench.random.percent(50);
  bench.axil.max_delay = bench.random.below(5);
  bench.axil.ready_chance = 50 + bench.random.below(51);
}

void Stress::entropy_settings() {
  bench.entropy.stall_chance = bench.random.below(70);
  if (outage_until || bench.random.percent(40)) return;
  // an outage shorter or longer than ENT_TIMEOUT
  uint64_t length = bench.random.percent(50) ? entropy_timeout / 3 : entropy_timeout * 2 + bench.random.below(2000);
  bench.entropy.stopped = true;
  outage_until = bench.cycle() + length;
}

void Stress::rotate_keys() {
  RingState& ring = any_ring();
  if (ring.resetting) return;
  if (bench.random.percent(50)) {
    if (!slots[ring.window_slot].scrubbing()) commit_window(ring);
  } else if (!load.active && !slots[ring.secure_slot].scrubbing()) {
    start_secure_load(ring);
  }
}

void Stress::toggle_enable(RingState& ring) {
  if (ring.aborting || ring.resetting || !ring.enable) return;
  bench.write(reg::ring(ring.id, reg::RCtrl), static_cast<uint32_t>(ring.weight) << 4);
  ring.enable_at = bench.cycle() + 200 + bench.random.below(8000);
}

// A PROD behind its value is always refused, whatever CONS is.
void Stress::bad_doorbell(RingState& ring) {
  if (ring.resetting) return;
  int response = bench.write(reg::ring(ring.id, reg::Prod), static_cast<uint16_t>(ring.prod - 1));
  if (response != lzp::RespSlvErr)
    fail("PROD write behind PROD on ring " + std::to_string(ring.id) + " not refused" + spec("8.1"));
}

void Stress::change_timeout(RingState& ring) {
  if (ring.resetting) return;
  ring.coal_timeout = bench.random.percent(20) ? 0 : 20 + bench.random.below(3000);
  bench.write(reg::ring(ring.id, reg::CoalTmo), ring.coal_timeout);
}

// =============================================================================
// Key slots
// =============================================================================

Bn Stress::new_key() {
  // below the order of one curve, so that some keys suit both
  const lzp::Curve& curve = curve_of(entries[bench.random.percent(50) ? 0 : 1]);
  if (bench.random.percent(3)) return Bn();
  return random_scalar(bench, curve.n);
}

// mostly the entry that most jobs name, now and then one that no job can use
lzp::KeyMeta Stress::new_meta() {
  uint32_t pick = bench.random.below(100);
  if (pick < 80) return lzp::KeyMeta::ec(entries[0]);
  if (pick < 90) return lzp::KeyMeta::ec(entries[1]);
  if (pick < 94) return lzp::KeyMeta::ec(entries[2]);
  if (pick < 97) return lzp::KeyMeta::ec(static_cast<int>(bench.random.below(64)));
  return lzp::KeyMeta::head(1 + static_cast<int>(bench.random.below(4)), entries[0],
                            static_cast<int>(bench.random.below(32)));
}

void Stress::commit_window(RingState& ring) {
  int slot = ring.window_slot;
  Bn key = new_key();
  lzp::KeyMeta meta = new_meta();
  auto bytes = key.bytes(72, false);
  for (int word = 0; word < lzp::KeyWords; ++word) {
    uint32_t value = 0;
    std::memcpy(&value, &bytes[4 * word], 4);
    if (bench.write(reg::KeyData + 4 * word, value) != lzp::RespOkay) fail("KEY_DATA write refused");
  }
  if (load.active) bench.cover(cover::CommitDuringLoad);
  int response = bench.write(reg::KeyCmd, meta.key_cmd_bits() | static_cast<uint32_t>(ring.id) << 8 |
                                              static_cast<uint32_t>(slot));
  uint64_t from = last_write_edge;
  uint64_t to = bench.cycle();
  ++commits;

  bool accept = false;
  bool refuse = false;
  for (const auto& version : slots[slot].during(from, to)) (writable(version, ring.id) ? accept : refuse) = true;
  bool accepted = response == lzp::RespOkay;
  if (bench.verbose)
    std::printf("  %8llu key commit of slot %d for ring %d %s, edge %llu\n", static_cast<unsigned long long>(to), slot,
                ring.id, accepted ? "accepted" : "refused", static_cast<unsigned long long>(from));
  if ((accepted && !accept) || (!accepted && !refuse))
    fail("KEY_CMD of slot " + std::to_string(slot) + " for ring " + std::to_string(ring.id) + " answered " +
         std::to_string(response) + " against the ownership rule" + spec("9.3"));
  if (!accepted) {
    ring.window_reload = true;
    zeroize_pending.insert(slot);
    return;
  }
  SlotVersion version;
  version.state = SlotState::Valid;
  version.owner = ring.id;
  version.keys.keys.push_back(key);
  version.meta = meta;
  slots[slot].replace(from, to, version);
  secrets.push_back(key);
}

void Stress::start_secure_load(RingState& ring) {
  load = SecureLoad{};
  load.id = loads++;
  load.ring = ring.id;
  load.slot = bench.random.percent(8) ? foreign_slot(ring, false) : ring.secure_slot;
  load.key = new_key();
  load.meta = new_meta();
  load.start = bench.cycle();
  load.active = true;
  KeyLoad beats{};
  beats.slot = load.slot;
  beats.ring = load.ring;
  beats.meta = load.meta;
  auto bytes = load.key.bytes(72, false);
  for (int beat = 0; beat < lzp::KeyBeats; ++beat) std::memcpy(&beats.beats[beat], &bytes[8 * beat], 8);
  bench.skey.gap_chance = bench.random.below(60);
  bench.skey.start(beats);
  SlotVersion loading;
  loading.state = SlotState::Loading;
  loading.owner = ring.id;
  loading.start = load.start;
  loading.loader = load.id;
  slots[load.slot].add(loading);

  // now and then a zeroize of the slot a few beats in
  if (!bench.random.percent(15)) return;
  int taken = 1 + static_cast<int>(bench.random.below(4));
  bench.wait_until([&] { return bench.skey.beats_sent() >= taken || !bench.skey.busy(); }, 5000,
                   "secure-port beats before a zeroize");
  if (!bench.skey.busy()) return;
  bench.cover(cover::ZeroizeDuringLoad);
  zeroize_slot(load.slot);
}

// The status is judged against the slot at the first beat, and a zeroize or
// a reset of the load's ring after that beat aborts an accepted load.
void Stress::finish_secure_load() {
  load.active = false;
  const KeyLoad& result = bench.skey.last();
  uint64_t end = result.response_cycle;
  SlotHistory& history = slots[load.slot];
  if (load.first_beat == Open) fail("secure-port load answered before its first beat was taken");

  bool accept = false;
  bool refuse = false;
  for (const auto& version : history.during(load.first_beat, load.first_beat))
    if (version.loader != load.id)
      (writable(version, load.ring) || version.state == SlotState::Scrubbing ? accept : refuse) = true;
  std::vector<uint64_t> stops = history.zeroized;
  const RingState& ring = rings[ring_slot[load.ring]];
  if (ring.reset_edge) stops.push_back(ring.reset_edge);
  bool hit_after = in_window(stops, load.first_beat + 1, end);
  bool hit_at = in_window(stops, load.first_beat, load.first_beat);

  int status = result.status;
  if (bench.verbose)
    std::printf("  %8llu secure load of slot %d for ring %d answered %d, first beat %llu\n",
                static_cast<unsigned long long>(end), load.slot, load.ring, status,
                static_cast<unsigned long long>(load.first_beat));
  bool allowed = (status == lzp::SkeyRefused && refuse) ||
                 (status == lzp::SkeyOk && accept && !hit_after) ||
                 (status == lzp::SkeyAborted && accept && (hit_after || hit_at));
  if (!allowed)
    fail("secure-port load of slot " + std::to_string(load.slot) + " for ring " + std::to_string(load.ring) +
         " answered " + std::to_string(status) + " (first beat at " + std::to_string(load.first_beat) +
         ", response at " + std::to_string(end) + ", stop " + (hit_after ? "after" : hit_at ? "at" : "not at") +
         " the first beat)" + spec("9.5"));
  if (status >= 0 && status < 3) load_results[status]++;

  if (status == lzp::SkeyOk) {
    SlotVersion version;
    version.state = SlotState::Valid;
    version.owner = load.ring;
    version.keys.keys.push_back(load.key);
    version.meta = load.meta;
    history.replace(load.first_beat, end, version);
    secrets.push_back(load.key);
  } else if (status == lzp::SkeyRefused) {
    history.erase_loader(load.id);
  }
  // the ring's own slot is loaded again, and freed first if another ring took it
  RingState& owner = rings[ring_slot[load.ring]];
  if (status != lzp::SkeyOk || load.slot != owner.secure_slot) owner.secure_reload = true;
  if (status == lzp::SkeyRefused && load.slot == owner.secure_slot) zeroize_pending.insert(load.slot);
  for (auto& other : rings)
    if (other.id != load.ring && status == lzp::SkeyOk &&
        (load.slot == other.window_slot || load.slot == other.secure_slot)) {
      zeroize_pending.insert(load.slot);
      (load.slot == other.window_slot ? other.window_reload : other.secure_reload) = true;
    }
}

int Stress::foreign_slot(const RingState& ring, bool keygen) {
  for (int tries = 0; tries < 8; ++tries) {
    const RingState& other = any_ring();
    if (other.id == ring.id) continue;
    if (keygen) return other.keygen_slot;
    switch (bench.random.below(3)) {
      case 0: return other.window_slot;
      case 1: return other.secure_slot;
      default: return other.keygen_slot;
    }
  }
  return used_slots.back();
}

// =============================================================================
// Descriptors
// =============================================================================

int Stress::pick_entry() {
  if (p256_left > 0 && bench.random.percent(3)) {
    --p256_left;
    return entries[2];
  }
  if (prime_left > 0 && bench.random.percent(12)) {
    --prime_left;
    return entries[1];
  }
  return entries[0];
}

lzp::Point Stress::input_point(const lzp::Curve& curve, bool for_validate, bool cofactor_mode) {
  uint32_t pick = bench.random.below(100);
  if (pick < 8) {
    lzp::Point point = subgroup_point(bench, curve);
    point.y = curve.add(point.y, Bn(1));
    return point;
  }
  if (pick < 11) return lzp::Point::at(Bn(), Bn());
  if (pick < 14 && curve.field == lzp::FieldType::Binary) return lzp::Point::at(Bn(), curve.sqrt(curve.b));
  if (pick < 17) {
    // x just above the field, still within F bytes
    lzp::Point point = subgroup_point(bench, curve);
    if (curve.field == lzp::FieldType::Binary)
      BN_set_bit(point.x.get(), curve.m);
    else
      BN_add(point.x.get(), curve.p.get(), Bn(bench.random.below(1u << 20)).get());
    return point;
  }
  if (pick < 30 && (for_validate || cofactor_mode || curve.cofactor > 1)) return group_point(bench, curve);
  return subgroup_point(bench, curve);
}

// Lengths of a long-integer job just outside one limit, or anywhere. A pair
// that happens to be valid gets exp_bits 0.
void random_bad_lengths(Bench& bench, lzp::Descriptor& desc) {
  int span = lzp::LongModBitsMax - lzp::LongModBitsMin + 1;
  int mod_bits = lzp::LongModBitsMin + static_cast<int>(bench.random.below(span));
  int exp_bits = 1 + static_cast<int>(bench.random.below(mod_bits));
  switch (bench.random.below(5)) {
    case 0: mod_bits = lzp::LongModBitsMin - 1; break;
    case 1: mod_bits = lzp::LongModBitsMax + 1; break;
    case 2: exp_bits = 0; break;
    case 3: exp_bits = mod_bits + 1; break;
    default:
      mod_bits = static_cast<int>(bench.random.below(0x10000));
      exp_bits = static_cast<int>(bench.random.below(0x10000));
      break;
  }
  lzp::set_long_lengths(desc, mod_bits, exp_bits);
  if (lzp::LongJob::from(desc).lengths_ok()) lzp::set_long_lengths(desc, mod_bits, 0);
}

Job Stress::make_job(RingState& ring) {
  Job job;
  lzp::Descriptor& desc = job.desc;
  auto misalign = [&] { return static_cast<int>(bench.random.below(16)); };
  bool in_big = bench.random.percent(40);
  bool out_big = bench.random.percent(40);
  desc.flags = static_cast<uint8_t>((in_big ? lzp::FlagInBig : 0) | (out_big ? lzp::FlagOutBig : 0));
  desc.tag = bench.random.next();
  if (long_spent < settings.long_budget && bench.random.percent(settings.long_percent) && make_long_job(ring, job))
    return job;

  uint32_t pick = bench.random.below(100);
  Kind kind = pick < 17   ? Kind::PointMul
              : pick < 26 ? Kind::PointMulSlot
              : pick < 38 ? Kind::Ecdh
              : pick < 46 ? Kind::Keygen
              : pick < 56 ? Kind::Sign
              : pick < 63 ? Kind::Verify
              : pick < 70 ? Kind::Validate
              : pick < 75 ? Kind::BadOpcode
              : pick < 78 ? Kind::BadLength
              : pick < 86 ? Kind::BadCurve
              : pick < 94 ? Kind::BadSlot
                          : Kind::CurveLoad;
  job.kind = kind;
  int own[] = {ring.window_slot, ring.secure_slot, ring.keygen_slot};
  auto own_or_foreign = [&] {
    uint32_t choice = bench.random.below(100);
    if (choice < 80) return own[bench.random.below(3)];
    if (choice < 95) return foreign_slot(ring, false);
    return used_slots[used_slots.size() - 1 - bench.random.below(2)];
  };

  switch (kind) {
    case Kind::BadOpcode: {
      desc.opcode = bench.random.percent(20)   ? 0x00
                    : bench.random.percent(25) ? static_cast<uint8_t>(0x0B + bench.random.below(4))
                                               : static_cast<uint8_t>(0x0B + bench.random.below(0xF5));
      desc.curve = static_cast<uint8_t>(entries[0]);
      // lengths a long-integer job would take, which the opcode check comes before
      if (bench.random.percent(50)) {
        int span = lzp::LongModBitsMax - lzp::LongModBitsMin + 1;
        int mod_bits = lzp::LongModBitsMin + static_cast<int>(bench.random.below(span));
        lzp::set_long_lengths(desc, mod_bits, 1 + static_cast<int>(bench.random.below(mod_bits)));
      }
      return job;
    }
    case Kind::BadLength:
      desc.opcode = bench.random.percent(50) ? lzp::OpModexpPub : lzp::OpModexp;
      desc.curve = static_cast<uint8_t>(bench.random.below(256));
      desc.key_slot = static_cast<uint8_t>(bench.random.below(256));
      if (bench.random.percent(50)) desc.flags |= lzp::FlagPrime;
      random_bad_lengths(bench, desc);
      bad_length_job(job);
      return job;
    case Kind::CurveLoad:
      desc.opcode = lzp::OpCurveLoad;
      desc.curve = static_cast<uint8_t>(bench.random.below(16));
      desc.in[0] = bench.alloc(16);
      return job;
    case Kind::BadCurve: {
      desc.opcode = static_cast<uint8_t>(lzp::OpKeygen + bench.random.below(6));
      uint32_t choice = bench.random.below(3);
      if (choice == 0) {
        desc.curve = static_cast<uint8_t>(16 + bench.random.below(240));
      } else if (choice == 1) {
        int entry = static_cast<int>(bench.random.below(16));
        while (shadow.curves[entry].valid) entry = (entry + 1) % 16;
        desc.curve = static_cast<uint8_t>(entry);
      } else {
        desc.opcode = lzp::OpX25519;
        desc.curve = static_cast<uint8_t>(entries[0]);
      }
      desc.key_slot = static_cast<uint8_t>(own[0]);
      return job;
    }
    case Kind::BadSlot: {
      static const uint8_t opcodes[] = {lzp::OpKeygen, lzp::OpEcdh, lzp::OpSign, lzp::OpPointMul};
      desc.opcode = opcodes[bench.random.below(4)];
      if (desc.opcode == lzp::OpPointMul) desc.flags |= lzp::FlagKeyInSlot;
      desc.curve = static_cast<uint8_t>(entries[0]);
      desc.key_slot = static_cast<uint8_t>(64 + bench.random.below(192));
      return job;
    }
    default: break;
  }

  job.entry = pick_entry();
  desc.curve = static_cast<uint8_t>(job.entry);
  const lzp::Curve& curve = curve_of(job.entry);
  int F = curve.field_bytes;
  int S = curve.scalar_bytes;
  auto output = [&](int bytes) {
    uint64_t address = bench.alloc(bytes, misalign());
    job.outputs.emplace_back(address, address + bytes);
    return address;
  };

  switch (kind) {
    case Kind::PointMul:
    case Kind::PointMulSlot: {
      desc.opcode = lzp::OpPointMul;
      job.point = input_point(curve, false, false);
      desc.in[0] = place_point(bench, curve, job.point, in_big, misalign());
      if (kind == Kind::PointMulSlot) {
        desc.flags |= lzp::FlagKeyInSlot;
        desc.key_slot = static_cast<uint8_t>(own_or_foreign());
      } else {
        uint32_t choice = bench.random.below(100);
        Bn scalar = random_scalar(bench, curve.n);
        if (choice < 4) scalar = Bn();
        else if (choice < 8) scalar = Bn(1);
        else if (choice < 12) BN_sub(scalar.get(), curve.n.get(), BN_value_one());
        else if (choice < 17) BN_add(scalar.get(), curve.n.get(), Bn(bench.random.below(1000)).get());
        desc.in[1] = place_bytes(bench, scalar.bytes(S, in_big), misalign());
      }
      desc.out[0] = output(2 * F);
      break;
    }
    case Kind::Ecdh: {
      desc.opcode = lzp::OpEcdh;
      bool cofactor_mode = bench.random.percent(50);
      if (cofactor_mode) desc.flags |= lzp::FlagCofactor;
      job.point = input_point(curve, false, cofactor_mode);
      desc.in[0] = place_point(bench, curve, job.point, in_big, misalign());
      desc.key_slot = static_cast<uint8_t>(own_or_foreign());
      desc.out[0] = output(F);
      break;
    }
    case Kind::Keygen:
      desc.opcode = lzp::OpKeygen;
      desc.key_slot = static_cast<uint8_t>(bench.random.percent(85) ? ring.keygen_slot : foreign_slot(ring, true));
      desc.out[0] = output(2 * F);
      break;
    case Kind::Sign: {
      desc.opcode = lzp::OpSign;
      desc.key_slot = static_cast<uint8_t>(own_or_foreign());
      job.digest = bench.random.percent(80) ? random_digest(bench, curve) : random_bytes_scalar(bench, S);
      desc.in[0] = place_bytes(bench, job.digest.bytes(S, in_big), misalign());
      desc.out[0] = output(2 * S);
      break;
    }
    case Kind::Verify: {
      desc.opcode = lzp::OpVerify;
      Bn key = random_scalar(bench, curve.n);
      lzp::Point public_key = curve.openssl_mul(key, curve.generator());
      Bn nonce = random_scalar(bench, curve.n);
      Bn digest = random_digest(bench, curve);
      BN_CTX* context = BN_CTX_new();
      Bn r, s, inverse, sum;
      BN_nnmod(r.get(), curve.openssl_mul(nonce, curve.generator()).x.get(), curve.n.get(), context);
      BN_mod_mul(sum.get(), r.get(), key.get(), curve.n.get(), context);
      BN_mod_add(sum.get(), sum.get(), digest.get(), curve.n.get(), context);
      BN_mod_inverse(inverse.get(), nonce.get(), curve.n.get(), context);
      BN_mod_mul(s.get(), inverse.get(), sum.get(), curve.n.get(), context);
      BN_CTX_free(context);
      uint32_t choice = bench.random.below(100);
      if (choice < 15) BN_add_word(s.get(), 1);
      else if (choice < 20) r = Bn();
      else if (choice < 25) BN_add(s.get(), s.get(), curve.n.get());
      else if (choice < 32) public_key.y = curve.add(public_key.y, Bn(1));
      else if (choice < 37 && curve.cofactor > 1) public_key = group_point(bench, curve);
      else if (choice < 42) BN_add_word(digest.get(), 1);
      job.point = public_key;
      job.digest = digest;
      desc.in[0] = place_point(bench, curve, public_key, in_big, misalign());
      desc.in[1] = place_bytes(bench, digest.bytes(S, in_big), misalign());
      auto signature = r.bytes(S, in_big);
      auto s_bytes = s.bytes(S, in_big);
      signature.insert(signature.end(), s_bytes.begin(), s_bytes.end());
      desc.in[2] = place_bytes(bench, signature, misalign());
      break;
    }
    case Kind::Validate:
      desc.opcode = lzp::OpValidate;
      job.point = input_point(curve, true, false);
      desc.in[0] = place_point(bench, curve, job.point, in_big, misalign());
      break;
    default: break;
  }
  return job;
}

// =============================================================================
// Long-integer jobs
// =============================================================================

// MODEXP_PUB, MODEXP and MODEXP with PRIME on values placed at random offsets,
// across 4 KiB now and then, in random byte orders. Some get an input that
// fails a check, a bus error on one operand, or a stop once their loads are
// seen. The estimated cycles of the jobs are held to the case's budget.
bool Stress::make_long_job(RingState& ring, Job& job) {
  lzp::Descriptor& desc = job.desc;
  uint32_t pick = bench.random.below(100);
  Kind kind = pick < 45 ? Kind::ModexpPub : pick < 80 ? Kind::Modexp : Kind::ModexpPrime;
  uint8_t opcode = kind == Kind::ModexpPub ? lzp::OpModexpPub : lzp::OpModexp;
  bool prime = kind == Kind::ModexpPrime;

  // lengths, mostly short because PRIME and full exponents cost mod_bits
  // products, and a third of them on a byte or word edge
  static const int edges[] = {256, 257, 263, 319, 320, 321, 384, 448, 511, 512, 513, 767, 1023, 1024};
  int top = bench.random.percent(prime ? 15 : 30) ? settings.long_bits : std::min(settings.long_bits, 320);
  int span = top - lzp::LongModBitsMin + 1;
  int mod_bits = lzp::LongModBitsMin + static_cast<int>(bench.random.below(static_cast<uint32_t>(span)));
  if (bench.random.percent(33)) {
    int edge = edges[bench.random.below(sizeof edges / sizeof edges[0])];
    if (edge <= top) mod_bits = edge;
  }
  auto up_to = [&](int limit) { return 1 + static_cast<int>(bench.random.below(static_cast<uint32_t>(limit))); };
  int exp_bits = up_to(mod_bits);
  Bn exponent;
  uint32_t choice = bench.random.below(100);
  if (kind == Kind::ModexpPub) {
    // the cost follows the bit length of e, which mostly stays short
    if (choice < 35 && exp_bits >= 17) exponent = word(65537);
    else if (choice < 45) exponent = word(bench.random.below(2));
    else if (choice < 85) exponent = random_exponent(bench, std::min(exp_bits, up_to(64)), bench.random.percent(50));
    else exponent = random_exponent(bench, exp_bits, true);
  } else {
    if (kind == Kind::Modexp) exp_bits = choice < 60 ? up_to(std::min(mod_bits, 96)) : choice < 90 ? exp_bits : mod_bits;
    exponent = random_exponent(bench, exp_bits, bench.random.percent(70));
  }

  job.modulus_prime = bench.random.percent(prime ? 75 : 10);
  Bn modulus = job.modulus_prime ? random_prime(bench, mod_bits) : random_modulus(bench, mod_bits);
  choice = bench.random.below(100);
  Bn base = choice < 4    ? Bn()
            : choice < 8  ? word(1)
            : choice < 12 ? minus(modulus, 1)
                          : random_below(bench, modulus, false);

  // one input that fails a check, each value still within its bytes
  switch (bench.random.percent(8) ? bench.random.below(6) : 6) {
    case 0: BN_clear_bit(modulus.get(), 0); break;
    case 1: modulus = random_modulus(bench, mod_bits - 1); break;
    case 2:
      if (mod_bits % 8) modulus = random_modulus(bench, mod_bits + 1);
      else base = modulus;
      break;
    case 3: base = modulus; break;
    case 4: base = prime ? Bn() : modulus; break;
    case 5:
      if (exp_bits % 8 == 0) --exp_bits;
      exponent = random_bits(bench, exp_bits);
      BN_set_bit(exponent.get(), exp_bits);
      break;
    default: break;
  }

  lzp::Descriptor lengths;
  lengths.opcode = opcode;
  lengths.flags = prime ? lzp::FlagPrime : 0;
  lzp::set_long_lengths(lengths, mod_bits, exp_bits);
  lzp::LongJob shape = lzp::LongJob::from(lengths);
  std::string reason;
  bool invalid = lzp::long_input_check(shape, base, modulus, exponent, reason) != 0;
  uint64_t estimate = invalid ? 2500 : long_estimate(shape, exponent);
  if (long_spent + estimate > settings.long_budget) return false;
  long_spent += estimate;

  // flags: byte orders, PRIME, and now and then the ignored bits
  uint8_t flags = static_cast<uint8_t>(desc.flags | (prime ? lzp::FlagPrime : 0));
  if (bench.random.percent(20)) flags |= static_cast<uint8_t>(bench.random.below(256) & 0xE9);
  if (kind == Kind::ModexpPub && bench.random.percent(20)) flags |= lzp::FlagPrime;

  LongRequest request = long_request(opcode, flags, mod_bits, exp_bits, base, modulus, exponent, "");
  int lm = request.lm();
  int le = request.le();
  std::array<int, 4> length = {lm, lm, le, lm};
  for (int k = 0; k < 4; ++k)
    request.place[k] = length[k] > 1 && bench.random.percent(15)
                           ? Place::across_page(up_to(length[k] - 1))
                           : Place::at(static_cast<int>(bench.random.below(64)));
  int own[] = {ring.window_slot, ring.secure_slot, ring.keygen_slot};
  uint8_t key_slot = static_cast<uint8_t>(bench.random.percent(60) ? own[bench.random.below(3)]
                                                                   : bench.random.below(256));
  uint64_t tag = desc.tag;
  LongSubmitted placed = place_long(bench, request, [&](lzp::Descriptor& edit) {
    edit.curve = static_cast<uint8_t>(bench.random.below(256));
    edit.key_slot = key_slot;
    edit.tag = tag;
    if (bench.random.percent(20)) {
      edit.in[3] = bench.random.next();
      edit.out[1] = bench.random.next();
    }
  });

  job.kind = kind;
  job.is_long = true;
  job.lengths_ok = true;
  job.desc = placed.descriptor;
  job.base = base;
  job.modulus = modulus;
  job.exponent = exponent;
  job.operand = placed.address;
  job.length = length;
  job.estimate = estimate;
  job.outputs.emplace_back(job.operand[3], job.operand[3] + lm);
  ++long_jobs;
  if (invalid) ++long_invalid;

  // SLVERR or DECERR on one operand, whole or on one part of a split burst
  if (bench.random.percent(15)) {
    int target = static_cast<int>(bench.random.below(4));
    uint64_t begin = job.operand[target];
    uint64_t end = begin + static_cast<uint64_t>(length[target]);
    auto bursts = lzp::long_bursts(begin, length[target]);
    if (bursts.size() == 2 && bench.random.percent(60)) {
      if (bench.random.percent(50)) end = bursts[1].first;
      else begin = bursts[1].first;
    }
    int response = bench.random.percent(50) ? lzp::RespSlvErr : lzp::RespDecErr;
    bench.memory.errors.push_back(ErrorRange{begin, end, response, target < 3, target == 3});
    (target < 3 ? job.load_error : job.store_error) = true;
    ++long_bus_errors;
  }

  // a stop some time into the job
  if (!invalid && bench.random.percent(40)) {
    static const LongStop stops[] = {LongStop::Abort,   LongStop::Abort,   LongStop::Reset, LongStop::Zeroize,
                                     LongStop::Quiesce, LongStop::Outage, LongStop::Outage};
    job.stop = stops[bench.random.below(sizeof stops / sizeof stops[0])];
    if (job.stop == LongStop::Outage && !prime) job.stop = LongStop::Zeroize;
    // the plan runs long, so the stop is placed in its first half
    job.stop_delay = job.stop == LongStop::Outage ? 0 : bench.random.below(static_cast<uint32_t>(estimate / 2));
  }
  return true;
}

// A long descriptor refused at its length check, with operand areas that no
// transfer may touch.
void Stress::bad_length_job(Job& job) {
  job.is_long = true;
  job.lengths_ok = false;
  for (int k = 0; k < 4; ++k) {
    job.length[k] = 64;
    job.operand[k] = bench.alloc(64, static_cast<int>(bench.random.below(16)));
  }
  for (int k = 0; k < 3; ++k) job.desc.in[k] = job.operand[k];
  job.desc.out[0] = job.operand[3];
}

void Stress::register_long(const Job& job) {
  for (int k = 0; k < 4; ++k) {
    uint64_t begin = job.operand[k] & ~15ull;
    uint64_t end = (job.operand[k] + static_cast<uint64_t>(job.length[k]) + 15) & ~15ull;
    long_areas[begin] = LongArea{end, job.id, k};
  }
  if (job.stop != LongStop::None) long_watch.push_back(job.id);
}

// The stops planned for long jobs whose loads have been seen.
void Stress::long_stops() {
  uint64_t now = bench.cycle();
  for (size_t i = 0; i < long_watch.size();) {
    Job& job = jobs[long_watch[i]];
    bool waiting = !job.recorded && !job.dropped;
    if (waiting && (!job.loads_seen || now < job.loads_seen + job.stop_delay)) {
      ++i;
      continue;
    }
    long_watch.erase(long_watch.begin() + static_cast<long>(i));
    if (!waiting) continue;
    RingState& ring = rings[ring_slot[job.ring]];
    switch (job.stop) {
      case LongStop::Abort: abort(ring); break;
      case LongStop::Reset: ring_reset(ring); break;
      case LongStop::Zeroize:
        // the key_slot byte of a long job names no slot that it reads
        zeroize_slot(job.desc.key_slot < lzp::NumSlots
                         ? job.desc.key_slot
                         : used_slots[bench.random.below(static_cast<uint32_t>(used_slots.size()))]);
        break;
      case LongStop::Quiesce:
        if (!quiesce) toggle_quiesce();
        break;
      case LongStop::Outage:
        if (outage_until) break;
        bench.entropy.stopped = true;
        outage_until = now + (bench.random.percent(50) ? entropy_timeout / 3
                                                       : entropy_timeout * 2 + bench.random.below(2000));
        break;
      default: break;
    }
    ++long_stop_counts[static_cast<int>(job.stop)];
  }
}

LongArea* Stress::long_area_at(uint64_t address) {
  auto found = long_areas.upper_bound(address);
  if (found == long_areas.begin()) return nullptr;
  --found;
  return address < found->second.end ? &found->second : nullptr;
}

// Each load of a long operand is one of its bursts, in the order b, m, e,
// the lower part of a split operand first, and each burst once.
void Stress::long_load(uint64_t address, int beats, uint64_t edge) {
  LongArea* area = long_area_at(address);
  if (!area) {
    if (beats > 6)
      fail("operand load of " + std::to_string(beats) + " beats at " + hex(address) +
           ", which holds no long-integer operand" + spec("2.4"));
    return;
  }
  Job& job = jobs[area->job];
  int k = area->operand;
  std::string what = where(job) + ": load of " + std::to_string(beats) + " beats at " + hex(address);
  if (!job.lengths_ok) fail(what + ", although the job fails its length check" + spec("12.4"));
  if (k == 3) fail(what + ", inside its result area");
  auto bursts = lzp::long_bursts(job.operand[k], job.length[k]);
  size_t index = 0;
  while (index < bursts.size() && bursts[index].first != address) ++index;
  std::string name(1, "bme"[k]);
  if (index == bursts.size() || bursts[index].second != address + 16ull * beats)
    fail(what + ", which is not a burst of " + name + spec("12.2"));
  if (k < job.last_operand)
    fail(what + " of " + name + " after a load of " + "bme"[job.last_operand] + spec("12.2"));
  if (index == 1 && !job.loaded.count(bursts[0].first))
    fail(what + ", the upper part of " + name + " before its lower part" + spec("12.2"));
  if (!job.loaded.insert(address).second) fail(what + ", a second load of that burst");
  job.last_operand = k;
  if (!job.loads_seen) {
    job.loads_seen = edge;
    job.loads_entropy = bench.entropy.consumed;
  }
}

void Stress::long_store(uint64_t address, int beats) {
  LongArea* area = long_area_at(address);
  if (!area) {
    if (beats > 6)
      fail("result store of " + std::to_string(beats) + " beats at " + hex(address) +
           ", which holds no long-integer result" + spec("2.4"));
    return;
  }
  Job& job = jobs[area->job];
  std::string what = where(job) + ": store of " + std::to_string(beats) + " beats at " + hex(address);
  if (!job.lengths_ok) fail(what + ", although the job fails its length check" + spec("12.4"));
  if (area->operand != 3) fail(what + ", into an input");
  auto bursts = lzp::long_bursts(job.operand[3], job.length[3]);
  size_t index = 0;
  while (index < bursts.size() && bursts[index].first != address) ++index;
  if (index == bursts.size() || bursts[index].second != address + 16ull * beats)
    fail(what + ", which is not a burst of the result" + spec("12.2"));
  if (index == 1 && !job.store_bursts.count(bursts[0].first))
    fail(what + ", the upper part of the result before its lower part" + spec("12.2"));
  if (!job.store_bursts.insert(address).second) fail(what + ", a second store of that burst");
}

// =============================================================================
// Monitor
// =============================================================================

RingState* Stress::ring_at(uint64_t address, bool completion) {
  for (auto& ring : rings) {
    uint64_t base = completion ? ring.cpl_base : ring.desc_base;
    uint64_t span = (completion ? 16ull : 64ull) << ring.max_log2size;
    if (address >= base && address < base + span) return &ring;
  }
  return nullptr;
}

void Stress::monitor() {
  Dut* dut = bench.dut.get();
  uint64_t edge = bench.cycle();

  // irq_o holds the registers of two edges back
  int expected_line = line_history[0];
  if (expected_line >= 0 && static_cast<int>(dut->irq_o) != expected_line)
    fail("irq_o is " + std::to_string(dut->irq_o) + ", expected " + std::to_string(expected_line) +
         " from IRQ_CAUSE and IRQ_ENABLE one edge earlier" + spec("2.7"));
  if (expected_line >= 0) ++line_checks;

  // register port
  uint16_t clear = 0;
  int record_ring = -1;
  if (dut->axil_ar_valid && dut->axil_ar_ready) {
    last_read.edge = edge;
    for (int r = 0; r < lzp::NumRings; ++r) {
      last_read.cause[r] = irq.cause(r);
      last_read.unsignalled[r] = irq.unsignalled(r);
      last_read.cpl_prod[r] = irq.rings[r].counting ? irq.rings[r].cpl_prod : -1;
    }
    for (const auto& ring : rings) {
      last_read.landed[ring.id] = ring.landed;
      last_read.cpl_cons[ring.id] = ring.cpl_cons;
    }
  }
  if (dut->axil_r_valid && dut->axil_r_ready) register_reads.emplace_back(edge, dut->axil_r_data);
  if (dut->axil_aw_valid && dut->axil_aw_ready) {
    lite_aw = true;
    lite_address = dut->axil_aw_addr & ~3u;
  }
  if (dut->axil_w_valid && dut->axil_w_ready) {
    lite_w = true;
    lite_data = dut->axil_w_data;
  }
  bool register_write = lite_aw && lite_w;
  if (register_write) {
    lite_aw = false;
    lite_w = false;
    last_write_edge = edge;
    if (lite_address == reg::IrqCause) clear = static_cast<uint16_t>(lite_data);
  }

  // memory port: fetches, record writes, beats
  if (dut->axi_ar_valid && !ar_pending && dut->axi_ar_id == 0) fetch_started(dut->axi_ar_addr, edge);
  if (dut->axi_ar_valid && dut->axi_ar_ready && dut->axi_ar_id == 1)
    long_load(dut->axi_ar_addr, dut->axi_ar_len + 1, edge);
  ar_pending = dut->axi_ar_valid && !dut->axi_ar_ready;
  if (dut->axi_aw_valid && !aw_pending) aw_rise = edge;
  if (dut->axi_aw_valid && dut->axi_aw_ready) {
    write_bursts.push_back(Burst{dut->axi_aw_id, dut->axi_aw_addr, dut->axi_aw_len + 1});
    if (dut->axi_aw_id == 2) long_store(dut->axi_aw_addr, dut->axi_aw_len + 1);
    if (dut->axi_aw_id == 3) {
      size_t index = bench.memory.write_log.size();
      RingState* ring = ring_at(dut->axi_aw_addr, true);
      record_issue[index] = {aw_rise, ring ? ring->cpl_cons : 0};
      record_quiesced[index] = quiesce && aw_rise >= quiesce_edge + 2;
      record_addresses.push_back(dut->axi_aw_addr);
    }
    aw_pending = false;
  } else {
    aw_pending = dut->axi_aw_valid;
  }
  if (dut->axi_w_valid && !w_pending) w_rise = edge;
  w_pending = dut->axi_w_valid && !dut->axi_w_ready;
  if (dut->axi_w_valid && dut->axi_w_ready) {
    Beat beat{edge, {}};
    for (int word = 0; word < 4; ++word)
      for (int i = 0; i < 4; ++i) beat.data[4 * word + i] = static_cast<uint8_t>(dut->axi_w_data[word] >> (8 * i));
    write_beats.push_back(beat);
    // W beats follow the AW order, and AW can come after its first beat, so
    // a beat waits behind any beat that still waits for its AW
    pending_strobes.emplace_back(w_rise, dut->axi_w_strb);
  }
  while (!pending_strobes.empty() && !write_bursts.empty()) {
    stored(pending_strobes.front().first, pending_strobes.front().second);
    pending_strobes.pop_front();
  }
  if (dut->axi_r_valid && dut->axi_r_ready) {
    Beat beat{edge, {}};
    for (int word = 0; word < 4; ++word)
      for (int i = 0; i < 4; ++i) beat.data[4 * word + i] = static_cast<uint8_t>(dut->axi_r_data[word] >> (8 * i));
    read_beats.push_back(beat);
  }
  if (dut->axi_b_valid && dut->axi_b_ready && dut->axi_b_id == 3) {
    if (record_addresses.empty()) fail("record write response without a record write");
    uint64_t address = record_addresses.front();
    record_addresses.pop_front();
    if (bench.verbose)
      std::printf("  %8llu record response %s\n", static_cast<unsigned long long>(edge), hex(address).c_str());
    if (dut->axi_b_resp == lzp::RespOkay) {
      if (address >= bench.model.rings[0].cpl_base && address < bench.model.rings[0].cpl_base + 256)
        record_ring = 0;
      else if (RingState* ring = ring_at(address, true))
        record_ring = ring->id;
    }
  }

  // entropy starvation, as the timer counts it and as an unbroken run
  if (dut->ent_ready_o && dut->ent_valid_i) {
    starved = 0;
    starved_run = 0;
  } else if (dut->ent_ready_o) {
    if (++starved == entropy_timeout) timeout_edges.push_back(edge);
    if (++starved_run == entropy_timeout) ++strict_timeouts;
  } else {
    starved_run = 0;
  }

  // secure port first beat
  if (load.active && load.first_beat == Open && dut->skey_valid_i && dut->skey_ready_o) load.first_beat = edge;

  // interrupts at this edge, then the register write
  irq.advance(edge, record_ring, clear);
  if (register_write) register_edge(edge, lite_address, lite_data);
  line_history[0] = line_history[1];
  line_history[1] = irq.line();

  // records that landed in the last edge
  const auto& log = bench.memory.write_log;
  while (record_cursor < log.size()) {
    const WriteRecord& write = log[record_cursor];
    if (write.id != 3) {
      ++record_cursor;
      continue;
    }
    if (write.end <= write.begin) break;
    record_landed(record_cursor);
    ++record_cursor;
  }
}

void Stress::register_edge(uint64_t edge, uint32_t address, uint32_t data) {
  if (address == reg::IrqEnable) irq.enable = static_cast<uint16_t>(data);
  uint32_t ring_offset = address >= reg::RingBase ? (address - reg::RingBase) % reg::RingStride : 0;
  bool traced = address == reg::Ctrl || address == reg::Zeroize ||
                (address >= reg::RingBase && (ring_offset == reg::RCtrl || ring_offset == reg::Prod));
  if (bench.verbose && traced)
    std::printf("  %8llu write %03x %08x\n", static_cast<unsigned long long>(edge), address, data);
  if (address == reg::Ctrl) {
    bool set = data & 1;
    if (set && !quiesce) {
      quiesce_edge = edge;
      ++quiesces;
      bench.cover(cover::Quiesce);
    }
    quiesce = set;
  }
  if (address == reg::Zeroize) {
    int slot = static_cast<int>(data & 63);
    slots[slot].zeroize(edge);
    ++zeroizes;
    for (const auto& job : jobs)
      if (!job.recorded && !job.dropped && job.slot == slot && job.doorbell) bench.cover(cover::ZeroizeDuringJob);
  }
  if (address < reg::RingBase || address >= reg::ring(lzp::NumRings, 0)) return;
  int id = static_cast<int>((address - reg::RingBase) / reg::RingStride);
  uint32_t offset = (address - reg::RingBase) % reg::RingStride;
  IrqModel::Ring& irq_ring = irq.rings[id];
  if (offset == reg::CoalCnt) irq_ring.count = data & 0xFF;
  if (offset == reg::CoalTmo) irq_ring.timeout = data;
  if (ring_slot[id] < 0) return;
  RingState& ring = rings[ring_slot[id]];

  switch (offset) {
    case reg::Prod: posted(ring, edge, data & 0xFFFF); break;
    case reg::CplCons:
      if (!ring.resetting) ring.cpl_cons = static_cast<uint16_t>(data);
      break;
    case reg::RCtrl:
      ring.weight = static_cast<int>((data >> 4) & 0xF);
      if (data & reg::RingReset) {
        if (!ring.resetting) reset_started(ring, edge);
      } else if (data & reg::RingAbort) {
        if (!ring.aborting && !ring.resetting) abort_started(ring, edge);
      } else if (!ring.aborting && !ring.resetting) {
        bool enable = data & reg::RingEnable;
        if (ring.enable && !enable) ring.enable_edge = edge;
        ring.enable = enable;
      }
      break;
    default: break;
  }
}

// The doorbell rule, for the values this driver writes: forward within the
// free entries is taken, behind PROD is refused, and a ring reset ignores it.
void Stress::posted(RingState& ring, uint64_t edge, uint32_t value) {
  uint16_t ahead = static_cast<uint16_t>(value - ring.prod);
  bool accepted = !ring.resetting && ahead <= ring.size() &&
                  static_cast<uint16_t>(value - ring.landed) <= ring.size();
  if (!accepted || ahead == 0) {
    for (int id : ring.staged) jobs[id].dropped = true;
    ring.staged.clear();
    return;
  }
  for (size_t i = 0; i < ring.staged.size(); ++i) {
    Job& job = jobs[ring.staged[i]];
    job.index = static_cast<uint16_t>(ring.prod + i);
    job.epoch = ring.epoch;
    job.doorbell = edge;
    job.entropy_first = bench.entropy.consumed;
    if (names_slot(job.desc) && job.desc.key_slot < lzp::NumSlots) job.slot = job.desc.key_slot;
    ring.jobs[job.index] = job.id;
    ++posted_count;

    // a KEYGEN may write its slot at any time until its record
    if (job.kind == Kind::Keygen && job.slot >= 0) {
      SlotVersion version;
      version.state = SlotState::Valid;
      version.owner = ring.id;
      version.keys.entry = job.entry;
      version.meta = lzp::KeyMeta::ec(job.entry);
      version.keys.first = job.entropy_first;
      version.keys.last = Open;
      version.start = edge;
      version.writer = job.id;
      slots[job.slot].add(version);
    }
  }
  ring.prod = static_cast<uint16_t>(value);
  ring.staged.clear();
}

void Stress::abort_started(RingState& ring, uint64_t edge) {
  ring.aborting = true;
  ring.snapshot = ring.prod;
  ring.abort_edge = edge;
  ring.abort = aborts++;
  ring.abort_flushed = false;
  bool busy = false;
  for (auto& entry : ring.jobs) {
    Job& job = jobs[entry.second];
    if (!job.recorded) {
      job.abort = ring.abort;
      busy = true;
    }
  }
  bench.cover(busy ? cover::AbortQueued : cover::AbortIdle);
}

void Stress::reset_started(RingState& ring, uint64_t edge) {
  ring.resetting = true;
  ring.aborting = false;
  ring.reset_edge = edge;
  ++resets;
  irq.reset_started(ring.id);

  // every slot the ring owns, valid or loading, is zeroized in this edge
  for (int slot = 0; slot < lzp::NumSlots; ++slot) {
    SlotHistory& history = slots[slot];
    bool owned = false;
    for (auto& version : history.versions)
      if (version.end == Open && version.owner == ring.id &&
          (version.state == SlotState::Valid || version.state == SlotState::Loading)) {
        owned = true;
        version.end = edge;
      }
    if (!owned) continue;
    history.zeroized.push_back(edge);
    SlotVersion scrubbing;
    scrubbing.state = SlotState::Scrubbing;
    scrubbing.start = edge;
    history.add(scrubbing);
    SlotVersion empty;
    empty.start = edge;
    history.add(empty);
  }
  ring.window_reload = true;
  ring.secure_reload = true;
}

void Stress::stored(uint64_t rise, uint16_t strobe) {
  Burst& burst = write_bursts.front();
  uint64_t address = (burst.address & ~15ull) + 16ull * write_beat;
  LongArea* area = burst.id == 2 ? long_area_at(address) : nullptr;
  if (area && area->operand == 3) {
    const Job& job = jobs[area->job];
    uint64_t first = burst.address & ~15ull;
    auto bytes = lzp::store_bytes({first, first + 16ull * burst.beats}, job.operand[3], job.length[3]);
    uint16_t want = result_strobe(address, bytes);
    if (strobe != want)
      fail(where(job) + ": W beat at " + hex(address) + " with WSTRB " + hex(strobe) + ", expected " + hex(want) +
           spec("12.2"));
  }
  if (burst.id == 2 && strobe) {
    auto found = output_owner.upper_bound(address + 15);
    if (found != output_owner.begin()) {
      Job& job = jobs[(--found)->second];
      for (const auto& range : job.outputs)
        if (address < range.second && range.first < address + 16) {
          job.stores.push_back(rise);
          break;
        }
    }
  }
  if (++write_beat == burst.beats) {
    write_beat = 0;
    write_bursts.pop_front();
  }
}

// A fetch starts only for a posted entry of an eligible ring, and never a
// cycle after QUIESCE, an abort, a reset or a disable has taken effect.
void Stress::fetch_started(uint64_t address, uint64_t cycle) {
  RingState* found = ring_at(address, false);
  if (!found) {
    const lzp::RingState& zero = bench.model.rings[0];
    if (address >= zero.desc_base && address < zero.desc_base + 64ull * zero.size()) return;
    fail("descriptor fetch at " + hex(address) + " outside every ring");
  }
  RingState& ring = *found;
  std::string what = "descriptor fetch of ring " + std::to_string(ring.id) + " at cycle " + std::to_string(cycle);
  if (bench.verbose) std::printf("  %8llu fetch %s\n", static_cast<unsigned long long>(cycle), hex(address).c_str());
  if (quiesce && cycle >= quiesce_edge + 2) fail(what + " under QUIESCE" + spec("8.11"));
  if (ring.resetting && cycle >= ring.reset_edge + 2) fail(what + " while the ring resets" + spec("8.2"));
  if (ring.aborting && cycle >= ring.abort_edge + 2) fail(what + " while the ring aborts" + spec("8.2"));
  if (!ring.enable && cycle >= ring.enable_edge + 2) fail(what + " with ENABLE clear" + spec("8.2"));
  if (ring.resetting || ring.aborting || !ring.enable) return;
  uint32_t entry = static_cast<uint32_t>((address - ring.desc_base) / 64);
  bool posted_entry = false;
  for (uint16_t i = ring.landed; i != ring.prod; ++i)
    if (i % ring.size() == entry) {
      posted_entry = true;
      if (static_cast<uint16_t>(i - ring.cpl_cons) >= ring.size())
        fail(what + " for index " + std::to_string(i) + " with no free completion entry, CPL_CONS " +
             std::to_string(ring.cpl_cons) + spec("8.2"));
    }
  if (!posted_entry)
    fail(what + " of entry " + std::to_string(entry) + ", which holds no posted descriptor" + spec("8.1"));
}

// =============================================================================
// Checker
// =============================================================================

std::string Stress::where(const Job& job) const {
  std::string text = "ring " + std::to_string(job.ring) + " index " + std::to_string(job.index) + " (" +
                     kind_name(job.kind) + ", opcode " + std::to_string(job.desc.opcode) + ", doorbell at " +
                     std::to_string(job.doorbell);
  if (job.is_long && job.lengths_ok) text += ", " + lzp::LongJob::from(job.desc).describe();
  return text + ")";
}

Bn Stress::draw(int entry, uint64_t index) {
  auto key = std::make_pair(entry, index);
  auto found = draws.find(key);
  if (found != draws.end()) return found->second;
  shadow.entropy_used = index;
  Bn value = shadow.draw_scalar(curve_of(entry));
  draws.emplace(key, value);
  return value;
}

void Stress::record_landed(size_t log_index) {
  const WriteRecord& write = bench.memory.write_log[log_index];
  const lzp::RingState& zero = bench.model.rings[0];
  if (write.begin >= zero.cpl_base && write.begin < zero.cpl_base + 16ull * zero.size()) return;
  RingState* found = ring_at(write.begin, true);
  if (!found) fail("record write at " + hex(write.begin) + " outside every completion ring");
  RingState& ring = *found;
  bench.claimed_writes.insert(log_index);
  auto issue = record_issue[log_index];
  auto record = lzp::CompletionRecord::decode(bench.memory.read(write.begin, 16).data());
  std::string what = "record of ring " + std::to_string(ring.id) + " index " + std::to_string(record.index) +
                     " issued at cycle " + std::to_string(issue.first);

  if (ring.resetting && issue.first >= ring.reset_edge + 2)
    fail(what + " after the ring reset at " + std::to_string(ring.reset_edge) + spec("8.9"));
  if (write.end - write.begin != 16 || (write.begin - ring.cpl_base) % 16)
    fail(what + " is not one aligned 16-byte beat");
  uint32_t entry = static_cast<uint32_t>((write.begin - ring.cpl_base) / 16);
  if (record.index != ring.landed)
    fail(what + ": expected index " + std::to_string(ring.landed) + " next in ring order" + spec("5.2"));
  if (entry != record.index % ring.size()) fail(what + " written to entry " + std::to_string(entry));
  if (record.phase != !((record.index >> ring.log2size) & 1)) fail(what + ": phase bit wrong" + spec("5.2"));
  if (record.spare || record.upper) fail(what + ": reserved bytes not zero" + spec("5.2"));
  if (static_cast<uint16_t>(record.index - issue.second) >= ring.size())
    fail(what + " into an entry that software has not consumed, CPL_CONS " + std::to_string(issue.second) +
         spec("8.1"));
  // deferred, so that the scenario goes on to the other checks
  if (record_quiesced[log_index] && record.status == lzp::StAborted && record.cycles == 0)
    defer("flush record issued under QUIESCE" + spec("8.11"),
          what + ", QUIESCE set at cycle " + std::to_string(quiesce_edge) + ", abort at cycle " +
              std::to_string(ring.abort_edge) + " with snapshot " + std::to_string(ring.snapshot));

  auto job_entry = ring.jobs.find(record.index);
  if (job_entry == ring.jobs.end()) fail(what + " for an index that was never posted");
  Job& job = jobs[job_entry->second];
  if (bench.verbose)
    std::printf("  %8llu record ring %d index %u %s cycles %u issued %llu, %s\n",
                static_cast<unsigned long long>(bench.cycle()), ring.id, record.index, lzp::status_name(record.status),
                record.cycles, static_cast<unsigned long long>(issue.first), where(job).c_str());
  if (job.recorded) fail(what + " for an index that already completed");
  ++ring.landed;
  job.recorded = true;
  job.status = record.status;
  job.cycles = record.cycles;
  job.record_issue = issue.first;
  statuses[record.status]++;
  kind_statuses[{static_cast<int>(job.kind), record.status}]++;
  if (cover::status_event(record.status) >= 0) bench.cover(cover::status_event(record.status));
  if (job.is_long && job.lengths_ok)
    bench.cover(job.kind == Kind::ModexpPub ? cover::ModexpPub
                : job.kind == Kind::Modexp  ? cover::Modexp
                                            : cover::ModexpPrime);
  if (job.kind == Kind::BadOpcode && job.desc.opcode >= 0x0B && job.desc.opcode <= 0x0E)
    bench.cover(cover::OpcodeReserved);
  check_job(job, record, write.accept_cycle);
}

// Checks 1 to 3 of the order of checks, or 1 and 2 of the long-integer
// order, which execute nothing.
int Stress::admission(const Job& job) const {
  const lzp::Descriptor& desc = job.desc;
  if (desc.opcode == lzp::OpModexpPub || desc.opcode == lzp::OpModexp)
    return lzp::LongJob::from(desc).lengths_ok() ? -1 : lzp::StLengthError;
  if (desc.opcode == 0 || desc.opcode > lzp::OpX25519) return lzp::StBadOpcode;
  if (desc.opcode == lzp::OpCurveLoad) {
    if (desc.curve >= lzp::NumCurves) return lzp::StBadCurve;
    return ((shadow.curve_perm >> job.ring) & 1) ? -1 : lzp::StCurveError;
  }
  if (desc.curve >= lzp::NumCurves || !shadow.curves[desc.curve].valid) return lzp::StBadCurve;
  bool montgomery = shadow.curves[desc.curve].curve->field == lzp::FieldType::Montgomery;
  if (montgomery != (desc.opcode == lzp::OpX25519)) return lzp::StBadCurve;
  if (names_slot(desc) && desc.key_slot >= lzp::NumSlots) return lzp::StKeyError;
  return -1;
}

// A KEYGEN that ended OK, ABORTED after it started, or KEY_ZEROIZED may have
// written its slot. One that did not end OK leaves a key known only as a draw
// from some entropy word, so its slot is zeroized.
void Stress::keygen_ended(Job& job, const lzp::CompletionRecord& record) {
  bool wrote = record.status == lzp::StOk || record.status == lzp::StKeyZeroized ||
               (record.status == lzp::StAborted && record.cycles > 0);
  if (!wrote) {
    slots[job.slot].erase_writer(job.id);
    return;
  }
  SlotVersion* version = slots[job.slot].writer(job.id);
  if (!version) return;
  version->keys.last = bench.entropy.consumed;
  if (record.status == lzp::StOk) return;
  version->writer = -1;
  ranged_keys.push_back(version->keys);
  zeroize_pending.insert(job.slot);
}

// Statuses the specification allows for this job, given every slot state
// that may have been current while it waited and ran, then its results.
void Stress::check_job(Job& job, const lzp::CompletionRecord& record, uint64_t issue) {
  RingState& ring = rings[ring_slot[job.ring]];
  uint64_t now = bench.cycle();
  auto reader = [this](uint64_t address, size_t length) { return bench.memory.read(address, length); };
  std::string what = where(job);
  uint8_t status = record.status;
  if (job.kind == Kind::Keygen && job.slot >= 0) keygen_ended(job, record);
  if (record.cycles > issue - job.doorbell)
    fail(what + ": cycle count " + std::to_string(record.cycles) + " above the " +
         std::to_string(issue - job.doorbell) + " cycles from doorbell to record");
  if (job.is_long) {
    long_cycles += record.cycles;
    check_long_job(job, record);
  }

  // abort window: own statuses first, then ABORTED, flush records with no count
  if (job.abort >= 0 && job.abort == ring.abort) {
    if (status == lzp::StAborted) {
      if (ring.abort_flushed && record.cycles != 0)
        fail(what + ": ABORTED with " + std::to_string(record.cycles) +
             " cycles after an earlier ABORTED record of the same abort" + spec("8.8"));
      ring.abort_flushed = true;
      return;
    }
    if (ring.abort_flushed)
      fail(what + ": " + lzp::status_name(status) + " after an ABORTED record of the same abort" + spec("8.8"));
  } else if (status == lzp::StAborted) {
    fail(what + ": ABORTED without an abort of its ring" + spec("5.4"));
  }

  int refused = admission(job);
  if (refused >= 0) {
    if (status != refused)
      fail(what + ": " + lzp::status_name(status) + ", expected " + lzp::status_name(refused) +
           " from the order of checks" + spec(refused == lzp::StLengthError ? "12.4" : "5.5"));
    if (record.cycles != 0)
      fail(what + ": refused job with cycle count " + std::to_string(record.cycles) + spec("5.2"));
    return;
  }
  if (record.cycles == 0)
    fail(what + ": " + lzp::status_name(status) + " with a zero cycle count" + spec("5.2"));

  lzp::Model& model = shadow;
  std::set<uint8_t> allowed;
  std::vector<SlotVersion> versions;
  lzp::Expected plain;
  bool draws_possible = false;
  if (job.slot >= 0) {
    versions = slots[job.slot].during(job.doorbell, now, job.kind == Kind::Keygen ? job.id : -1);
    for (const auto& version : versions) {
      if (job.kind == Kind::Keygen) {
        allowed.insert(writable(version, job.ring) ? lzp::StOk : lzp::StKeyError);
        draws_possible = true;
        continue;
      }
      if (!ec_readable(version, job.ring, job.entry)) {
        allowed.insert(lzp::StKeyError);
        continue;
      }
      std::vector<Bn> keys = version.keys.keys;
      if (version.keys.ranged()) {
        allowed.insert(lzp::StKeyError);
        keys.push_back(Bn(1));
      }
      for (const Bn& key : keys) {
        if (job.kind == Kind::Sign) {
          bool usable = !key.is_zero() && key < curve_of(job.entry).n;
          allowed.insert(usable ? lzp::StOk : lzp::StKeyError);
          draws_possible |= usable;
          continue;
        }
        model.slots[job.slot] = lzp::Slot{SlotState::Valid, job.ring, key, version.meta};
        lzp::Expected expected = model.execute(job.ring, job.desc, reader);
        allowed.insert(expected.status);
        draws_possible |= expected.entropy_words > 0;
      }
    }
    if (in_window(slots[job.slot].zeroized, job.doorbell, now)) allowed.insert(lzp::StKeyZeroized);
  } else {
    plain = model.execute(job.ring, job.desc, reader);
    allowed.insert(plain.status);
    draws_possible = plain.entropy_words > 0;
  }
  if (draws_possible && in_window(timeout_edges, job.doorbell, now)) allowed.insert(lzp::StEntropyError);

  if (!allowed.count(status)) {
    std::string names;
    for (uint8_t value : allowed) names += std::string(names.empty() ? "" : ", ") + lzp::status_name(value);
    fail(what + ": " + lzp::status_name(status) + ", allowed " + names);
  }
  if (status == lzp::StKeyZeroized) {
    // beats first presented after the zeroization carry no strobe
    uint64_t zeroized = 0;
    for (uint64_t edge : slots[job.slot].zeroized)
      if (edge >= job.doorbell && edge <= now) zeroized = std::max(zeroized, edge);
    for (uint64_t rise : job.stores)
      if (rise > zeroized)
        fail(what + ": result beat with WSTRB set first presented at cycle " + std::to_string(rise) +
             ", after the zeroization at " + std::to_string(zeroized) + spec("9.7"));
  }
  if (status == lzp::StOk && job.is_long) check_long_result(job);
  else if (status == lzp::StOk) check_result(job, versions, plain);
}

// OK results against the model and OpenSSL. Results that depend on drawn
// words are matched against the draw from every entropy word the job could
// have started at.
void Stress::check_result(Job& job, const std::vector<SlotVersion>& versions, const lzp::Expected& plain) {
  const lzp::Curve& curve = curve_of(job.entry);
  bool out_big = job.desc.flags & lzp::FlagOutBig;
  int F = curve.field_bytes;
  int S = curve.scalar_bytes;
  uint64_t last = bench.entropy.consumed;
  std::string what = where(job);

  switch (job.kind) {
    case Kind::PointMul:
    case Kind::PointMulSlot:
    case Kind::Ecdh: {
      bool ecdh = job.kind == Kind::Ecdh;
      auto seen = bench.memory.read(job.desc.out[0], ecdh ? F : 2 * F);
      if (!ecdh) {
        lzp::Point point =
            lzp::Point::at(Bn::from_bytes(seen.data(), F, out_big), Bn::from_bytes(seen.data() + F, F, out_big));
        if (!curve.openssl_on_curve(point)) fail(what + ": released point is not on " + curve.name);
      }
      if (job.kind == Kind::PointMul) {
        if (plain.writes.empty() || seen != plain.writes[0].second)
          fail(what + ": result " + bytes_hex(seen) + " differs from the model");
        bool in_big = job.desc.flags & lzp::FlagInBig;
        Bn scalar = Bn::from_bytes(bench.memory.read(job.desc.in[1], S).data(), S, in_big);
        if (!(curve.openssl_mul(scalar, job.point) == plain.result)) fail(what + ": model and OpenSSL disagree");
        return;
      }
      for (const auto& version : versions) {
        if (!ec_readable(version, job.ring, job.entry)) continue;
        if (match_point_mul(job, version.keys, seen)) return;
      }
      fail(what + ": result " + bytes_hex(seen) + " is k*P for no key the slot may have held");
    }
    case Kind::Keygen: {
      auto seen = bench.memory.read(job.desc.out[0], 2 * F);
      lzp::Point point =
          lzp::Point::at(Bn::from_bytes(seen.data(), F, out_big), Bn::from_bytes(seen.data() + F, F, out_big));
      if (!curve.openssl_on_curve(point)) fail(what + ": released public key is not on " + curve.name);
      for (uint64_t index = job.entropy_first; index < last; ++index) {
        Bn key = draw(job.entry, index);
        if (!(curve.openssl_mul(key, curve.generator()) == point)) continue;
        SlotVersion* version = slots[job.slot].writer(job.id);
        if (!version) fail(what + ": KEYGEN slot version lost");
        version->keys = KeySet{};
        version->keys.keys.push_back(key);
        version->writer = -1;
        for (auto& other : slots[job.slot].versions)
          if (&other != version && other.end == Open && other.writer < 0) other.end = bench.cycle();
        version->end = Open;
        secrets.push_back(key);
        ++keys_recovered;
        return;
      }
      fail(what + ": public key is d*G for no key drawn from entropy words " + std::to_string(job.entropy_first) +
           " to " + std::to_string(last) + spec("7.2"));
    }
    case Kind::Sign: {
      auto seen = bench.memory.read(job.desc.out[0], 2 * S);
      Bn r = Bn::from_bytes(seen.data(), S, out_big);
      Bn s = Bn::from_bytes(seen.data() + S, S, out_big);
      if (r.is_zero() || s.is_zero() || !(r < curve.n) || !(s < curve.n)) fail(what + ": r or s outside [1, n-1]");
      Bn digest = job.digest;
      BN_mask_bits(digest.get(), curve.n.bits());
      if (!(digest < curve.n)) BN_sub(digest.get(), digest.get(), curve.n.get());
      BN_CTX* context = BN_CTX_new();
      for (uint64_t index = job.entropy_first; index < last; ++index) {
        Bn nonce = draw(job.entry, index);
        Bn x;
        BN_nnmod(x.get(), curve.openssl_mul(nonce, curve.generator()).x.get(), curve.n.get(), context);
        if (x != r) continue;
        // the key that gives s with this nonce
        Bn key, product, inverse;
        BN_mod_mul(product.get(), s.get(), nonce.get(), curve.n.get(), context);
        BN_mod_sub(product.get(), product.get(), digest.get(), curve.n.get(), context);
        BN_mod_inverse(inverse.get(), r.get(), curve.n.get(), context);
        BN_mod_mul(key.get(), product.get(), inverse.get(), curve.n.get(), context);
        BN_CTX_free(context);
        bool held = false;
        for (const auto& version : versions) {
          if (!ec_readable(version, job.ring, job.entry)) continue;
          for (const Bn& candidate : version.keys.keys) held |= candidate == key;
          if (version.keys.ranged())
            for (uint64_t at = version.keys.first; at <= std::min(version.keys.last, last) && !held; ++at)
              held |= draw(version.keys.entry, at) == key;
        }
        if (!held) fail(what + ": signature made with a key the slot never held");
        if (!openssl_verify(curve, curve.openssl_mul(key, curve.generator()), digest, r, s))
          fail(what + ": OpenSSL rejects the signature");
        return;
      }
      BN_CTX_free(context);
      fail(what + ": r is x(k*G) mod n for no nonce drawn from entropy words " + std::to_string(job.entropy_first) +
           " to " + std::to_string(last) + spec("7.2"));
    }
    case Kind::Verify: {
      bool in_big = job.desc.flags & lzp::FlagInBig;
      auto raw = bench.memory.read(job.desc.in[2], 2 * S);
      Bn r = Bn::from_bytes(raw.data(), S, in_big);
      Bn s = Bn::from_bytes(raw.data() + S, S, in_big);
      if (!openssl_verify(curve, job.point, job.digest, r, s)) fail(what + ": VERIFY accepted what OpenSSL rejects");
      return;
    }
    default: return;
  }
}

bool Stress::match_point_mul(Job& job, const KeySet& keys, const std::vector<uint8_t>& seen) {
  const lzp::Curve& curve = curve_of(job.entry);
  bool ecdh = job.kind == Kind::Ecdh;
  bool out_big = job.desc.flags & lzp::FlagOutBig;
  int F = curve.field_bytes;
  auto expected_bytes = [&](const Bn& key) {
    Bn scalar = key;
    if (ecdh && (job.desc.flags & lzp::FlagCofactor)) BN_mul_word(scalar.get(), static_cast<BN_ULONG>(curve.cofactor));
    lzp::Point result = curve.openssl_mul(scalar, job.point);
    if (result.infinity) return std::vector<uint8_t>();
    if (ecdh) return result.x.bytes(F, out_big);
    return point_bytes(curve, result, out_big);
  };
  for (const Bn& key : keys.keys)
    if (expected_bytes(key) == seen) {
      // the model agrees for the key that matched, which was bound to the job's entry
      auto reader = [this](uint64_t address, size_t length) { return bench.memory.read(address, length); };
      shadow.slots[job.desc.key_slot] = lzp::Slot{SlotState::Valid, job.ring, key, lzp::KeyMeta::ec(job.entry)};
      auto expected = shadow.execute(job.ring, job.desc, reader);
      if (expected.writes.empty() || expected.writes[0].second != seen)
        fail(where(job) + ": OpenSSL and the model disagree");
      return true;
    }
  if (keys.ranged())
    for (uint64_t at = keys.first; at <= std::min(keys.last, bench.entropy.consumed); ++at)
      if (expected_bytes(draw(keys.entry, at)) == seen) return true;
  return false;
}

// The model's result of a long job with the blinding word at an entropy index.
lzp::Expected Stress::long_expected(const Job& job, uint64_t word) {
  auto reader = [this](uint64_t address, size_t length) { return bench.memory.read(address, length); };
  shadow.entropy_used = word;
  return shadow.execute(job.ring, job.desc, reader);
}

// Loads, stores and the scrub of a long job, whatever its status. A job that
// was stopped or hit by a store error may leave part of its result.
void Stress::check_long_job(Job& job, const lzp::CompletionRecord& record) {
  uint8_t status = record.status;
  std::string what = where(job) + " ended " + lzp::status_name(status);
  bool flushed = status == lzp::StAborted && record.cycles == 0;
  if (!job.lengths_ok || flushed) {
    if (job.loads_seen || !job.store_bursts.empty())
      fail(what + " with a count of " + std::to_string(record.cycles) + " but moved an operand" + spec("12.4"));
    return;
  }
  if (record.cycles < static_cast<uint32_t>(lzp::LongScrubCycles))
    fail(what + " after " + std::to_string(record.cycles) + " cycles, below the " +
         std::to_string(lzp::LongScrubCycles) + " cycles of its scrub" + spec("12.9"));

  size_t loads = 0;
  for (int k = 0; k < 3; ++k) loads += lzp::long_bursts(job.operand[k], job.length[k]).size();
  size_t stores = lzp::long_bursts(job.operand[3], job.length[3]).size();
  bool all_loads = status == lzp::StOk || status == lzp::StOperandInvalid || status == lzp::StEntropyError ||
                   (status == lzp::StBusError && !job.load_error);
  if (all_loads && job.loaded.size() != loads)
    fail(what + " after " + std::to_string(job.loaded.size()) + " of its " + std::to_string(loads) +
         " load bursts" + spec("12.4"));
  bool may_store = status == lzp::StOk || status == lzp::StAborted || (status == lzp::StBusError && job.store_error);
  if (!may_store && !job.store_bursts.empty()) fail(what + " but stored its result" + spec("12.3"));
  if (status == lzp::StOk && job.store_bursts.size() != stores)
    fail(what + " after " + std::to_string(job.store_bursts.size()) + " of its " + std::to_string(stores) +
         " store bursts" + spec("12.2"));
  if (status == lzp::StOk || job.store_bursts.empty()) return;

  // every byte of a cut-off store is the result byte or the 0xEE it held
  lzp::LongJob shape = lzp::LongJob::from(job.desc);
  uint64_t blinding = shape.prime ? shadow.entropy.word(job.loads_entropy) : 0;
  Bn value = lzp::gmp_powm(job.base, lzp::long_exponent(shape, job.modulus, job.exponent, blinding), job.modulus);
  auto want = value.bytes(static_cast<size_t>(job.length[3]), shape.out_big);
  auto seen = bench.memory.read(job.operand[3], static_cast<size_t>(job.length[3]));
  for (size_t i = 0; i < seen.size(); ++i)
    if (seen[i] != 0xEE && seen[i] != want[i])
      fail(what + ": result byte " + std::to_string(i) + " is " + hex(seen[i]) +
           ", neither its old value 0xee nor the result byte " + hex(want[i]) + spec("12.3"));
}

// An OK result against the model (GMP) with the first word taken after the
// job's loads as r, then against OpenSSL.
void Stress::check_long_result(Job& job) {
  std::string what = where(job);
  if (!job.loads_seen) fail(what + ": OK without a load of its operands");
  auto seen = bench.memory.read(job.operand[3], static_cast<size_t>(job.length[3]));
  lzp::Expected expected = long_expected(job, job.loads_entropy);
  if (expected.status != lzp::StOk || expected.writes.empty())
    fail("harness: the model gives " + std::string(lzp::status_name(expected.status)) + " for " + what);
  if (expected.writes[0].second != seen) {
    std::string other;
    if (expected.blinded)
      for (uint64_t index = job.entropy_first; index <= bench.entropy.consumed && other.empty(); ++index) {
        if (index == job.loads_entropy) continue;
        lzp::Expected candidate = long_expected(job, index);
        if (!candidate.writes.empty() && candidate.writes[0].second == seen)
          other = ", but equals the result with entropy word " + std::to_string(index);
      }
    fail(what + ": result differs from the model" +
         (expected.blinded ? " with entropy word " + std::to_string(job.loads_entropy) + " as r" + other +
                                 spec("12.6")
                           : spec("12.2")));
  }
  lzp::LongJob shape = lzp::LongJob::from(job.desc);
  Bn value = Bn::from_bytes(seen.data(), seen.size(), shape.out_big);
  Bn exponent = lzp::long_exponent(shape, job.modulus, job.exponent, expected.blinding);
  if (!(openssl_mod_exp(job.base, exponent, job.modulus) == value))
    fail("harness: the model and OpenSSL's BN_mod_exp disagree on " + what);
  if (shape.prime && job.modulus_prime && !(openssl_mod_exp(job.base, job.exponent, job.modulus) == value))
    fail(what + ": result differs from b^e mod m for a prime m" + spec("12.2"));
  ++long_results;
}

// =============================================================================
// Register checks
// =============================================================================

void Stress::check_registers() {
  interrupts();
  RingState& ring = any_ring();
  std::string name = "ring " + std::to_string(ring.id);

  uint32_t status = bench.read(reg::ring(ring.id, reg::RStatus));
  ReadSnapshot at = last_read;
  if (status & 8) fail(name + " HALTED with no record write error");
  if (!ring.resetting && (status & 4)) fail(name + " RESETTING with no reset");
  if (!ring.aborting && !ring.resetting && (status & 2)) fail(name + " ABORTING with no abort");
  if (!ring.aborting && !ring.resetting && static_cast<bool>(status & 1) != ring.enable)
    fail(name + " STATUS.ENABLED differs from CTRL.ENABLE");
  int unsignalled = at.unsignalled[ring.id];
  if (unsignalled >= 0 && static_cast<int>(status >> 16) != unsignalled)
    fail(name + " unsignalled completions " + std::to_string(status >> 16) + ", expected " +
         std::to_string(unsignalled) + " at edge " + std::to_string(at.edge) + spec("8.6"));

  if (!ring.resetting) {
    uint32_t cpl_prod = bench.read(reg::ring(ring.id, reg::CplProd));
    at = last_read;
    if (at.cpl_prod[ring.id] >= 0 && static_cast<int>(cpl_prod) != at.cpl_prod[ring.id])
      fail(name + " CPL_PROD " + std::to_string(cpl_prod) + ", expected " + std::to_string(at.cpl_prod[ring.id]) +
           " records answered OKAY" + spec("8.5"));
    bench.expect_read(reg::ring(ring.id, reg::Prod), ring.prod, name + " PROD", 0xFFFF);
    uint16_t cons = static_cast<uint16_t>(bench.read(reg::ring(ring.id, reg::Cons)));
    at = last_read;
    if (!ring.resetting) {
      if (static_cast<uint16_t>(cons - at.landed[ring.id]) > static_cast<uint16_t>(ring.prod - at.landed[ring.id]))
        fail(name + " CONS " + std::to_string(cons) + " outside the records landed and PROD");
      if (static_cast<uint16_t>(cons - at.cpl_cons[ring.id]) > ring.size())
        fail(name + " CONS " + std::to_string(cons) + " more than SIZE entries past CPL_CONS" + spec("8.2"));
    }
  }

  uint32_t global = bench.read(reg::Status);
  bool quiesced = global & reg::StatusQuiesced;
  if (!(global & reg::StatusScrubDone)) fail("SCRUB_DONE clear");
  if (quiesced != (quiesce && (global & reg::StatusIdle)))
    fail("STATUS.QUIESCED " + std::to_string(quiesced) + " with QUIESCE " + std::to_string(quiesce) + " and IDLE " +
         std::to_string((global & reg::StatusIdle) != 0) + spec("4.2"));
  if (quiesced && bench.memory.outstanding())
    fail("STATUS.QUIESCED with " + std::to_string(bench.memory.outstanding()) + " memory transactions outstanding");
}

void Stress::check_slot_registers(const std::string& what) {
  uint32_t valid[2];
  uint64_t valid_edge[2];
  for (int half = 0; half < 2; ++half) {
    valid[half] = bench.read(half ? reg::SlotValidHi : reg::SlotValidLo);
    valid_edge[half] = last_read.edge;
  }
  for (int word = 0; word < 8; ++word) {
    uint32_t owners = bench.read(reg::SlotOwner + 4 * word);
    uint64_t owner_edge = last_read.edge;
    for (int j = 0; j < 8; ++j) {
      int slot = 8 * word + j;
      bool is_valid = (valid[slot / 32] >> (slot % 32)) & 1;
      int owner = static_cast<int>((owners >> (4 * j)) & 0xF);
      bool valid_fits = false;
      bool owner_fits = false;
      for (const auto& version : slots[slot].during(valid_edge[slot / 32], valid_edge[slot / 32]))
        valid_fits |= (version.state == SlotState::Valid) == is_valid;
      for (const auto& version : slots[slot].during(owner_edge, owner_edge)) {
        bool shown = version.state == SlotState::Valid || version.state == SlotState::Loading;
        owner_fits |= (shown ? version.owner : 0) == owner;
      }
      if (!valid_fits || !owner_fits) {
        static const char* states[] = {"empty", "loading", "valid", "scrubbing"};
        std::string history;
        for (const auto& version : slots[slot].versions)
          history += std::string(" ") + states[static_cast<int>(version.state)] + " of ring " +
                     std::to_string(version.owner) + " from " + std::to_string(version.start) + " to " +
                     (version.end == Open ? std::string("now") : std::to_string(version.end)) + ",";
        fail(what + ": slot " + std::to_string(slot) + " reads valid " + std::to_string(is_valid) + " owner " +
             std::to_string(owner) + " at cycle " + std::to_string(valid_edge[slot / 32]) +
             ", which no state of the slot gives (states:" + history + ")" + spec("9.1"));
      }
    }
  }
}

// =============================================================================
// End of the scenario
// =============================================================================

void Stress::final_checks() {
  bench.wait_until([&] { return bench.memory.outstanding() == 0; }, 20000, "memory port to drain");
  bench.step(50);
  for (auto& ring : rings) {
    std::string name = "ring " + std::to_string(ring.id) + " at the end";
    bench.expect_read(reg::ring(ring.id, reg::Prod), ring.prod, name + ": PROD", 0xFFFF);
    bench.expect_read(reg::ring(ring.id, reg::Cons), ring.prod, name + ": CONS", 0xFFFF);
    bench.expect_read(reg::ring(ring.id, reg::CplProd), ring.landed, name + ": CPL_PROD", 0xFFFF);
    bench.expect_read(reg::ring(ring.id, reg::CplCons), ring.cpl_cons, name + ": CPL_CONS", 0xFFFF);
    uint32_t status = bench.read(reg::ring(ring.id, reg::RStatus));
    if ((status & 0xF) != 1) fail(name + ": STATUS " + hex(status));
  }
  check_registers();
  if (!(bench.read(reg::Status) & reg::StatusIdle)) fail("engine not IDLE at the end");
  check_slot_registers("end of the scenario");

  // result stores: only into outputs of jobs that may write, before their records
  std::map<uint64_t, int> owners;
  for (const auto& job : jobs)
    for (const auto& range : job.outputs) owners[range.first] = job.id;
  for (const auto& write : bench.memory.write_log) {
    if (write.id != 2 || write.end <= write.begin) continue;
    auto found = owners.upper_bound(write.begin);
    if (found == owners.begin()) fail("result store at " + hex(write.begin) + " into no job's output");
    const Job& job = jobs[(--found)->second];
    bool inside = false;
    for (const auto& range : job.outputs) inside |= write.begin >= range.first && write.end <= range.second;
    if (!inside) fail("result store at " + hex(write.begin) + " outside the outputs of " + where(job));
    if (job.dropped) continue;
    bool stopped_store = job.status == lzp::StBusError && job.store_error;
    if (job.status != lzp::StOk && job.status != lzp::StAborted && job.status != lzp::StKeyZeroized && !stopped_store)
      fail(where(job) + ": result stored although the job ended " + lzp::status_name(job.status) + spec("5.4"));
    if (!write.responded || write.response_cycle >= job.record_issue)
      fail(where(job) + ": record issued at cycle " + std::to_string(job.record_issue) +
           " before the response of its result store" + spec("8.5"));
  }

  // every strict starvation ends a job with ENTROPY_ERROR or a stop
  int ended = statuses[lzp::StEntropyError] + statuses[lzp::StKeyZeroized] + statuses[lzp::StAborted] + statuses[-1];
  if (strict_timeouts > ended)
    fail(std::to_string(strict_timeouts) + " waits of ENT_TIMEOUT cycles but only " + std::to_string(ended) +
         " jobs ended by ENTROPY_ERROR or a stop" + spec("7.2"));

  scan_for_keys();

  std::printf("stress: %d descriptors, %d aborts, %d ring resets, %d zeroizes, %d quiesces, %d key commits, "
              "secure loads ok %d refused %d aborted %d, %d keygen keys recovered, %d IRQ_CAUSE reads, "
              "%d irq_o cycles compared, %d ENT_TIMEOUT waits\n",
              posted_count, aborts, resets, zeroizes, quiesces, commits, load_results[0], load_results[1],
              load_results[2], keys_recovered, irq_checks, line_checks, static_cast<int>(timeout_edges.size()));
  std::printf("stress: statuses");
  for (const auto& entry : statuses)
    std::printf(" %s %d", entry.first < 0 ? "dropped" : lzp::status_name(entry.first), entry.second);
  std::printf("\n");
  std::printf("stress: %d long jobs, about %llu cycles planned and %llu counted, %d results checked, %d with an "
              "invalid input, %d with a bus error, stops",
              long_jobs, static_cast<unsigned long long>(long_spent), static_cast<unsigned long long>(long_cycles),
              long_results, long_invalid, long_bus_errors);
  for (int stop = 1; stop < LongStopCount; ++stop)
    std::printf(" %s %d", stop_name(static_cast<LongStop>(stop)), long_stop_counts[stop]);
  std::printf("\n");
  for (int kind = 0; kind < KindCount; ++kind) {
    std::printf("stress: %-14s", kind_name(static_cast<Kind>(kind)));
    for (const auto& entry : kind_statuses)
      if (entry.first.first == kind) std::printf(" %s %d", lzp::status_name(entry.first.second), entry.second);
    std::printf("\n");
  }
  bench.monitor = nullptr;
  for (const Bn& key : secrets) bench.secrets.push_back(key);
}

// Every key a slot held, both byte orders, in every write and read beat of the
// memory port and every register read. Runs of eight bytes are matched in
// beats, and whole 32-bit key words in register reads.
void Stress::scan_for_keys() {
  std::vector<Bn> keys = secrets;
  for (const auto& range : ranged_keys)
    for (uint64_t at = range.first; at <= std::min(range.last, bench.entropy.consumed); ++at)
      keys.push_back(draw(range.entry, at));

  std::unordered_map<uint64_t, size_t> windows;
  std::unordered_set<uint32_t> words;
  for (size_t k = 0; k < keys.size(); ++k) {
    const Bn& key = keys[k];
    if (key.bits() < 64) continue;
    int length = (key.bits() + 7) / 8;
    for (bool big : {false, true}) {
      auto bytes = key.bytes(length, big);
      for (int offset = 0; offset + 8 <= length; ++offset) {
        std::set<uint8_t> distinct(bytes.begin() + offset, bytes.begin() + offset + 8);
        if (distinct.size() < 4) continue;
        uint64_t window;
        std::memcpy(&window, &bytes[offset], 8);
        windows[window] = k;
      }
    }
    auto little = key.bytes(72, false);
    for (int word = 0; word + 4 <= length; word += 4) {
      uint32_t value;
      std::memcpy(&value, &little[word], 4);
      std::set<uint8_t> distinct(little.begin() + word, little.begin() + word + 4);
      if (distinct.size() < 3 || value < 0x10000) continue;
      words.insert(value);
      words.insert(__builtin_bswap32(value));
    }
  }

  auto scan = [&](const std::vector<Beat>& beats, const char* channel) {
    std::array<uint8_t, 32> pair{};
    for (size_t i = 0; i < beats.size(); ++i) {
      std::copy(pair.begin() + 16, pair.end(), pair.begin());
      std::copy(beats[i].data.begin(), beats[i].data.end(), pair.begin() + 16);
      for (int offset = i ? 9 : 16; offset + 8 <= 32; ++offset) {
        uint64_t window;
        std::memcpy(&window, &pair[offset], 8);
        auto found = windows.find(window);
        if (found != windows.end())
          fail(std::string("bytes of a slot key on the memory port's ") + channel + " channel at cycle " +
               std::to_string(beats[i].cycle) + spec("9.1"));
      }
    }
  };
  scan(write_beats, "W");
  scan(read_beats, "R");
  for (const auto& read : register_reads)
    if (words.count(read.second))
      fail("a 32-bit word of a slot key read on the register port at cycle " + std::to_string(read.first) +
           spec("9.1"));
  std::printf("stress: %zu keys scanned in %zu W beats, %zu R beats and %zu register reads\n", keys.size(),
              write_beats.size(), read_beats.size(), register_reads.size());
}

}  // namespace

// =============================================================================
// Cases
// =============================================================================

// Long jobs of 256 to 512 bits, planned at about 400,000 cycles. Aborts and
// refusals leave about a third of that in the counts.
LZP_TEST(stress_short_1, 1501) { Stress(bench, Settings{420, 8, 0, 1100000, 8, 512, 400000}).run(); }
LZP_TEST(stress_short_2, 1502) { Stress(bench, Settings{420, 8, 0, 1100000, 8, 512, 400000}).run(); }
LZP_TEST(stress_short_3, 1503) { Stress(bench, Settings{420, 8, 0, 1100000, 8, 512, 400000}).run(); }

// Reduction of the flush record that stress_long_1 saw issued under QUIESCE.
// The first flush record's response is held 300 cycles and QUIESCE is set
// meanwhile, so the flush must wait with two records left.
LZP_TEST(stress_quiesce_flush_wait, 1521) {
  boot(bench);
  bench.setup_ring(3, 2, 0, false);
  for (int i = 0; i < 3; ++i) {
    bench.submit(3, cheap_job(i));
    bench.pending.back().expected.status = lzp::StAborted;
  }
  bench.memory.write_latency = 300;
  size_t writes = bench.memory.write_log.size();
  bench.write(reg::ring(3, reg::RCtrl), reg::RingAbort);
  bench.wait_until([&] { return bench.memory.write_log.size() > writes; }, 2000, "first flush record");
  bench.write(reg::Ctrl, 1);
  uint64_t quiesced = bench.last_write_response_cycle();
  bench.step(1000);
  for (size_t i = writes + 1; i < bench.memory.write_log.size(); ++i)
    if (bench.memory.write_log[i].id == 3)
      fail("flush record issued at cycle " + std::to_string(bench.memory.write_log[i].accept_cycle) +
           " under QUIESCE, whose write was answered at cycle " + std::to_string(quiesced) +
           ", after the first flush record's response at cycle " +
           std::to_string(bench.memory.write_log[writes].response_cycle) + spec("8.11"));

  // the flush goes on once QUIESCE clears
  bench.write(reg::Ctrl, 0);
  bench.memory.write_latency = 10;
  for (int i = 0; i < 3; ++i) bench.wait_job(3, 5000);
  bench.wait_until([&] { return (ring_status(bench, 3) & 2) == 0; }, 5000, "abort to finish");
  bench.expect_read(reg::ring(3, reg::Cons), 3, "CONS after the abort", 0xFFFF);
}

LZP_LONG_TEST(stress_long_1, 1511) {
  bench.cycle_limit = 12000000;
  Stress(bench, Settings{1500, 30, 0, 6000000, 5, 1024, 1000000}).run();
}
LZP_LONG_TEST(stress_long_2, 1512) {
  bench.cycle_limit = 12000000;
  Stress(bench, Settings{1500, 30, 4, 6000000, 5, 1024, 1000000}).run();
}
LZP_LONG_TEST(stress_long_3, 1513) {
  bench.cycle_limit = 12000000;
  Stress(bench, Settings{1500, 30, 0, 6000000, 5, 1024, 1000000}).run();
}

}  // namespace tb
