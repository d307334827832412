// =============================================================================
// bfm.h : bus-functional models of the engine's ports
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vlzp_tb_top.h"
#include "model/model.h"

namespace tb {

// =============================================================================
// Common
// =============================================================================

class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next() {
    state_ += 0x9E3779B97F4A7C15ull;
    uint64_t z = state_;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  uint32_t below(uint32_t bound) { return bound ? static_cast<uint32_t>(next() % bound) : 0; }
  bool percent(uint32_t chance) { return below(100) < chance; }
  uint64_t& state() { return state_; }

 private:
  uint64_t state_;
};

struct TestFailure {
  std::string message;
};

[[noreturn]] void fail(const std::string& message);

// A deferred failure lets the test run on, and fails it at the end. Each kind
// is kept once, with its first details.
void defer(const std::string& kind, const std::string& details);
const std::vector<std::string>& deferred();

using Dut = Vlzp_tb_top;

// =============================================================================
// AXI4-Lite host
// =============================================================================

struct AxilAccess {
  bool     write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t  strobe = 0xF;
  uint32_t aw_delay = 0;
  uint32_t w_delay = 0;
  bool     aw_done = false;
  bool     w_done = false;
  bool     done = false;
  uint32_t read_data = 0;
  int      response = -1;
  uint64_t response_cycle = 0;
  uint64_t aw_cycle = 0;  // handshakes, AR for a read
  uint64_t w_cycle = 0;
  // a write acts at the edge that takes the later of AW and W
  uint64_t edge_cycle() const { return aw_cycle > w_cycle ? aw_cycle : w_cycle; }
};

class AxilHost {
 public:
  explicit AxilHost(uint64_t seed) : random_(seed) {}

  // one write and one read may be in flight together
  void start(const AxilAccess& access);
  bool busy() const { return write_active_ || read_active_; }
  const AxilAccess& last() const { return last_; }
  const AxilAccess& last_write() const { return write_; }
  const AxilAccess& last_read() const { return read_; }
  void reset() {
    write_active_ = false;
    read_active_ = false;
  }

  void drive(Dut* dut);
  void sample(Dut* dut, uint64_t cycle);
  void commit();

  uint32_t max_delay = 0;
  uint32_t ready_chance = 100;

 private:
  Random random_;
  AxilAccess write_;
  AxilAccess read_;
  AxilAccess last_;
  bool write_active_ = false;
  bool read_active_ = false;
  bool b_ready_ = false;
  bool r_ready_ = false;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
};

// =============================================================================
// AXI4 memory
// =============================================================================

struct ErrorRange {
  uint64_t begin;
  uint64_t end;
  int response;
  bool reads;
  bool writes;
};

// One beat of a read burst, or the B response of one write burst, answered
// with an error while the rest of the traffic is OKAY. A read beat is the one
// whose 16 bytes hold address, or with beat >= 0 the beat of that index in
// the burst that holds address. A write burst is the one whose AWADDR and
// AWLEN span holds address. The error ranges above take precedence.
struct BeatError {
  uint64_t address;
  int response;
  bool write = false;
  int beat = -1;
  uint64_t given = 0;  // R beats or B responses handed over with the error
};

struct WriteRecord {
  uint64_t begin;
  uint64_t end;
  int id;
  int response;
  uint64_t accept_cycle;
  uint64_t response_cycle;
  bool responded;
  uint64_t present_cycle = 0;  // first cycle AW was valid
  uint64_t due_cycle = 0;      // first cycle B can be offered, once every beat is in
  uint64_t aw_address = 0;     // AWADDR and AWLEN as issued
  int aw_len = 0;
};

// One W beat, from the first cycle it was valid to its handshake.
struct WriteBeat {
  uint64_t present_cycle;
  uint64_t accept_cycle;
  uint16_t strobe;
  bool last;
  int id = -1;  // known once its burst's AW is in
  bool zero_data = false;
};

struct ReadRecord {
  uint64_t begin;
  uint64_t end;
  int id;
  uint64_t accept_cycle;
  uint64_t last_cycle = 0;  // handshake of the last R beat, 0 while outstanding
  int response = 0;         // worst RRESP of its beats
};

class AxiMemory {
 public:
  explicit AxiMemory(uint64_t seed) : random_(seed) {}

  // contents
  uint8_t byte(uint64_t address) const;
  void set_byte(uint64_t address, uint8_t value);
  std::vector<uint8_t> read(uint64_t address, size_t length) const;
  void write(uint64_t address, const std::vector<uint8_t>& data);
  const std::map<uint64_t, uint8_t>& engine_bytes() const { return engine_bytes_; }
  // the worst response the error ranges and beat errors give a burst [begin, end)
  int response_for(uint64_t begin, uint64_t end, bool is_write) const;

  // settings
  uint32_t read_latency = 10;
  uint32_t write_latency = 10;
  uint32_t ready_chance = 100;  // percent of cycles each ready is high
  uint32_t aw_stall = 0;        // cycles each AW waits for AWREADY
  uint32_t w_stall = 0;         // cycles each W beat waits for WREADY
  uint32_t valid_chance = 100;  // percent of cycles a due R or B beat is offered
  bool reorder = false;         // responses of different IDs out of order
  bool interleave = false;      // read beats of different IDs interleaved
  bool strict_classes = true;   // AxID classes, shapes and outstanding limits
  uint32_t max_job_beats = 6;   // longest operand load or result store, 33 for long-integer jobs
  std::vector<ErrorRange> errors;
  std::vector<BeatError> beat_errors;
  std::vector<std::pair<uint64_t, uint64_t>> allowed_writes;
  bool check_writes = false;

  // logs
  std::vector<WriteRecord> write_log;
  std::vector<ReadRecord> read_log;
  std::vector<WriteBeat> write_beats;
  uint32_t aw_waited() const { return aw_presented_; }  // cycles the AW on offer has waited
  uint32_t w_waited() const { return w_presented_; }    // cycles the W beat on offer has waited
  size_t reads_peak = 0;   // most reads outstanding since the test last cleared it
  size_t writes_peak = 0;  // the same for writes
  uint64_t outstanding() const;
  int outstanding_id(int id) const;
  void clear_logs() {
    write_log.clear();
    read_log.clear();
  }

  void reset();
  void drive(Dut* dut);
  void sample(Dut* dut, uint64_t cycle);
  void commit(uint64_t cycle);

 private:
  struct Burst {
    int id;
    uint64_t address;
    int length;
    int size;
    int burst;
    int cache = 0;
    int prot = 0;
    uint64_t due;
    int beat = 0;
    int response = 0;
    size_t log_index = 0;
    int beat_error = -1;  // write burst answered by that beat error
  };

  int error_for(uint64_t begin, uint64_t end, bool is_write) const;
  int beat_error_for(uint64_t begin, uint64_t end, bool is_write) const;  // index, or -1
  int read_response(const Burst& burst, int* error) const;
  void check_burst(const Burst& burst, const char* channel) const;
  void check_traffic_class(const Burst& burst, bool is_write) const;
  uint64_t beat_address(const Burst& burst, int beat) const;
  int pick(std::deque<Burst>& queue, uint64_t cycle);
  void finish_write(uint64_t cycle);

  Random random_;
  std::unordered_map<uint64_t, std::array<uint8_t, 4096>> pages_;
  std::map<uint64_t, uint8_t> engine_bytes_;  // every byte the engine wrote, last value

  std::deque<Burst> pending_aw_;
  std::deque<std::array<uint8_t, 16>> pending_w_data_;
  std::deque<uint16_t> pending_w_strobe_;
  std::deque<bool> pending_w_last_;
  std::deque<size_t> pending_w_beat_;
  std::deque<Burst> reads_;
  std::deque<Burst> responses_;
  int read_current_ = -1;
  int write_current_ = -1;
  uint64_t now_ = 0;

  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool ar_ready_ = false;
  bool r_valid_ = false;
  bool b_valid_ = false;
  int r_response_ = 0;
  int r_error_ = -1;  // beat error of the R beat on offer

  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  bool b_fire_ = false;
  Burst aw_sampled_{};
  Burst ar_sampled_{};
  std::array<uint8_t, 16> w_data_{};
  uint16_t w_strobe_ = 0;
  bool w_last_ = false;

  // presentation of the AW and W on offer
  bool aw_valid_seen_ = false;
  bool w_valid_seen_ = false;
  uint32_t aw_presented_ = 0;
  uint32_t w_presented_ = 0;
  uint64_t aw_present_cycle_ = 0;
  uint64_t w_present_cycle_ = 0;
};

// =============================================================================
// Entropy source
// =============================================================================

class EntropySource {
 public:
  EntropySource(uint64_t stream_seed, uint64_t stall_seed) : stream_(stream_seed), random_(stall_seed) {}

  void drive(Dut* dut, uint64_t cycle);
  void sample(Dut* dut, uint64_t cycle);
  void commit();
  lzp::EntropyStream& stream() { return stream_; }
  bool offering() const { return valid_; }

  uint32_t stall_chance = 0;            // percent of cycles with valid low
  bool stopped = false;                 // source withholds every word
  uint64_t stop_at = UINT64_MAX;        // no word offered once this many are taken
  uint64_t offer_cycle = UINT64_MAX;    // a word offered in this cycle whatever the above
  uint64_t consumed = 0;
  uint64_t last_cycle = 0;

 private:
  lzp::EntropyStream stream_;
  Random random_;
  bool valid_ = false;
  bool fire_ = false;
};

// =============================================================================
// Secure key port
// =============================================================================

struct KeyLoad {
  int slot;
  int ring;
  lzp::KeyMeta meta = lzp::KeyMeta::ec(0);  // on the first beat, inverted on later ones
  std::array<uint64_t, lzp::KeyBeats> beats;
  int count = lzp::KeyBeats;            // beats sent
  int last_beat = lzp::KeyBeats - 1;    // beat carrying last, none when >= count
  int status = -1;
  uint64_t response_cycle = 0;
  uint64_t last_taken_cycle = 0;  // latest beat taken
  std::vector<uint64_t> taken_cycles;
};

class SecureKeyPort {
 public:
  explicit SecureKeyPort(uint64_t seed) : random_(seed) {}

  void start(const KeyLoad& load);
  bool busy() const { return active_; }
  int beats_sent() const { return beat_; }
  const KeyLoad& last() const { return load_; }
  void reset() {
    active_ = false;
    responded_ = false;
    held = false;
    beat_ = 0;
  }

  void drive(Dut* dut);
  void sample(Dut* dut, uint64_t cycle);
  void commit();

  uint32_t gap_chance = 0;
  bool held = false;  // no further beat offered while set
  uint64_t unexpected_responses = 0;

 private:
  Random random_;
  KeyLoad load_{};
  bool active_ = false;
  bool responded_ = false;
  int beat_ = 0;
  bool valid_ = false;
  bool fire_ = false;
  bool response_ = false;
};

}  // namespace tb
