// =============================================================================
// bench.h : clocking, register access and job helpers
// =============================================================================

#pragma once

#include <array>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "verilated.h"
#include "bfm.h"
#include "cover.h"
#include "model/model.h"

namespace tb {

// =============================================================================
// Register map
// =============================================================================

namespace reg {
constexpr uint32_t Id          = 0x000;
constexpr uint32_t Version     = 0x004;
constexpr uint32_t Ctrl        = 0x008;
constexpr uint32_t Status      = 0x00C;
constexpr uint32_t IrqCause    = 0x010;
constexpr uint32_t IrqErr      = 0x014;
constexpr uint32_t IrqEnable   = 0x018;
constexpr uint32_t IrqErrEn    = 0x01C;
constexpr uint32_t CurvePerm   = 0x020;
constexpr uint32_t EntTimeout  = 0x024;
constexpr uint32_t Zeroize     = 0x028;
constexpr uint32_t CurveValid  = 0x02C;
constexpr uint32_t SlotValidLo = 0x030;
constexpr uint32_t SlotValidHi = 0x034;
constexpr uint32_t SlotScrubLo = 0x038;
constexpr uint32_t SlotScrubHi = 0x03C;
constexpr uint32_t SlotOwner   = 0x040;
constexpr uint32_t KeyCmd      = 0x060;
constexpr uint32_t KeyData     = 0x100;
constexpr uint32_t RingBase    = 0x400;
constexpr uint32_t RingStride  = 0x40;

constexpr uint32_t DescLo  = 0x00;
constexpr uint32_t DescHi  = 0x04;
constexpr uint32_t CplLo   = 0x08;
constexpr uint32_t CplHi   = 0x0C;
constexpr uint32_t Size    = 0x10;
constexpr uint32_t Prod    = 0x14;
constexpr uint32_t Cons    = 0x18;
constexpr uint32_t CplProd = 0x1C;
constexpr uint32_t CplCons = 0x20;
constexpr uint32_t RCtrl   = 0x24;
constexpr uint32_t CoalCnt = 0x28;
constexpr uint32_t CoalTmo = 0x2C;
constexpr uint32_t RStatus = 0x30;

constexpr uint32_t StatusIdle      = 1u << 0;
constexpr uint32_t StatusScrubDone = 1u << 1;
constexpr uint32_t StatusQuiesced  = 1u << 2;

constexpr uint32_t RingEnable = 1u << 0;
constexpr uint32_t RingAbort  = 1u << 1;
constexpr uint32_t RingReset  = 1u << 2;

constexpr uint32_t ring(int index, uint32_t offset) { return RingBase + RingStride * index + offset; }
}  // namespace reg

// =============================================================================
// Bench
// =============================================================================

struct JobResult {
  lzp::CompletionRecord record;
  lzp::Expected expected;
  uint64_t doorbell_cycle = 0;
  uint64_t completion_cycle = 0;
  uint64_t entropy_words = 0;
  uint64_t port_cycles() const { return completion_cycle - doorbell_cycle; }
};

struct PendingJob {
  int ring;
  uint16_t index;
  lzp::Descriptor desc;
  lzp::Expected expected;
  uint64_t doorbell_cycle = 0;
  uint64_t entropy_before;
  size_t write_log_start;
  std::vector<std::pair<uint64_t, uint64_t>> outputs;
  int cover_opcode = -1;
  std::vector<int> cover_transfers;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed);
  ~Bench();

  // clocking
  void step(uint64_t count = 1);
  void wait_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what);
  void reset(uint64_t cycles = 8);
  void assert_reset() ;
  void release_reset();
  uint64_t cycle() const { return cycle_; }
  uint64_t release_cycle() const { return release_cycle_; }

  // register port
  uint32_t read(uint32_t address, int* response = nullptr);
  int write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);
  uint64_t last_write_response_cycle() const { return axil.last().response_cycle; }
  uint64_t last_write_edge() const { return axil.last_write().edge_cycle(); }
  void expect_read(uint32_t address, uint32_t expected, const std::string& what, uint32_t mask = ~0u);
  void expect_read_deferred(uint32_t address, uint32_t expected, const std::string& what, uint32_t mask = ~0u);

  // boot, keys and curves
  void wait_scrub_done(uint64_t limit = 256);
  int key_window(int ring, int slot, const Bn& key, const lzp::KeyMeta& meta);
  int secure_load(int ring, int slot, const Bn& key, const lzp::KeyMeta& meta, uint64_t limit = 20000);
  void check_slot_registers(const std::string& what);
  void wait_slot_scrubbed(int slot, uint64_t limit = 20000);

  // rings and jobs
  void setup_ring(int ring, int log2size = 4, int weight = 0, bool enable = true);
  uint64_t alloc(size_t bytes, int misalign = 0);
  void submit(int ring, const lzp::Descriptor& desc, bool ring_doorbell = true);
  void doorbell(int ring);
  JobResult wait_job(int ring, uint64_t limit = 200000);
  JobResult run(int ring, const lzp::Descriptor& desc, uint64_t limit = 200000);
  void load_curve(int ring, int entry, const lzp::Curve& curve, int expected_status = lzp::StOk);
  void check_no_leak();
  void check_completions_claimed();

  // job checks
  void check_job(const PendingJob& job, JobResult& result);

  // cover events, driven one per cycle into the wrapper
  void cover(int event) { cover_queue_.push_back(event); }
  void drain_cover();

  // called every cycle out of reset, after the BFMs sample and before the
  // rising edge, so that it sees the handshakes of that edge
  std::function<void()> monitor;

  VerilatedContext* context;
  std::unique_ptr<Dut> dut;
  Random random;
  AxilHost axil;
  AxiMemory memory;
  EntropySource entropy;
  SecureKeyPort skey;
  lzp::Model model;

  uint64_t cycle_limit = 4000000;
  bool scrub_done = false;
  bool check_entropy_count = true;
  bool auto_consume = true;
  bool check_ready_in_reset = true;  // manager-side B and R ready
  bool check_completion_writes = true;
  std::set<size_t> claimed_writes;
  bool verbose = false;
  std::vector<Bn> secrets;
  std::vector<PendingJob> pending;

 private:
  void check_quiet_in_reset();
  void cover_register_write(uint32_t address, uint32_t data);
  void cover_submit(int ring, const lzp::Descriptor& desc, PendingJob& job);

  uint64_t cycle_ = 0;
  uint64_t release_cycle_ = 0;
  std::array<size_t, lzp::NumRings> ring_log_floor_{};
  bool entropy_predictable_ = true;
  uint64_t arena_ = 0x0000000430000000ull;
  std::deque<int> cover_queue_;
  bool skey_waited_ = false;
};

std::string hex(uint64_t value);
std::string bytes_hex(const std::vector<uint8_t>& bytes);

}  // namespace tb
