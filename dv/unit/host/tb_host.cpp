// =============================================================================
// tb_host.cpp : lzp_host unit testbench
// =============================================================================

#include <cstdarg>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vlzp_host_tb.h"
#include "lzp_harness.h"
#include "verilated.h"

using lzp_tb::get_bytes;
using lzp_tb::put_bytes;

// ============================================================================
// Register map
// ============================================================================

enum : uint32_t {
  RegId = 0x000,
  RegVersion = 0x004,
  RegCtrl = 0x008,
  RegStatus = 0x00C,
  RegIrqCause = 0x010,
  RegIrqErr = 0x014,
  RegIrqEnable = 0x018,
  RegIrqErrEn = 0x01C,
  RegCurvePerm = 0x020,
  RegEntTimeout = 0x024,
  RegZeroize = 0x028,
  RegCurveValid = 0x02C,
  RegSlotValidLo = 0x030,
  RegSlotValidHi = 0x034,
  RegSlotScrubLo = 0x038,
  RegSlotScrubHi = 0x03C,
  RegSlotOwner = 0x040,
  RegKeyCmd = 0x060,
  RegKeyData = 0x100,
};

enum : uint32_t {
  RingDescLo = 0x00,
  RingDescHi = 0x04,
  RingCplLo = 0x08,
  RingCplHi = 0x0C,
  RingSize = 0x10,
  RingProd = 0x14,
  RingCons = 0x18,
  RingCplProd = 0x1C,
  RingCplCons = 0x20,
  RingCtrl = 0x24,
  RingCoalCnt = 0x28,
  RingCoalTmo = 0x2C,
  RingStatus = 0x30,
};

static uint32_t ring_reg(unsigned ring, uint32_t offset) { return 0x400 + 0x40 * ring + offset; }

enum { StDescError = 2, StAborted = 0x0C };

// ============================================================================
// Bench
// ============================================================================

struct FetchLog {
  unsigned ring;
  uint64_t addr;
  uint64_t cycle;
  bool quiet;
  bool running;
};

struct JobLog {
  unsigned ring;
  unsigned index;
  uint64_t tag;
};

struct CplLog {
  unsigned ring;
  uint64_t addr;
  unsigned index;
  unsigned status;
  unsigned phase;
  uint32_t cycles;
  uint64_t cycle;
};

struct Pending {
  unsigned ring;
  uint64_t addr;
  uint64_t ready_at;
  bool error;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vlzp_host_tb> top;
  lzp_tb::Clock<Vlzp_host_tb> clock;
  std::mt19937_64 rng;
  std::vector<std::string> failures;

  // memory behind the DMA ports
  std::map<uint64_t, uint8_t> mem;
  std::set<uint64_t> desc_errors;
  std::set<uint64_t> cpl_errors;
  unsigned fetch_latency = 12;
  unsigned cpl_latency = 12;
  unsigned ready_pct = 100;
  std::deque<Pending> fetch_pending;
  std::deque<Pending> cpl_pending;

  // sequencer model
  bool running = false;
  uint64_t kill_at = 0;
  std::vector<unsigned> ring_resets;
  bool done_pending = false;
  unsigned job_length = 30;
  unsigned quiet_from = 10;
  unsigned quiet_to = 20;
  uint64_t job_start = 0;
  JobLog current{};
  uint8_t done_status = 0;
  std::map<uint64_t, uint8_t> status_of_tag;

  // keystore model
  bool scrub_done = true;
  bool key_ok = true;
  int key_done_in = -1;
  std::vector<uint8_t> key_data;
  unsigned key_slot = 0, key_ring = 0, key_commits = 0, key_meta = 0;
  std::vector<unsigned> zero_slots;

  // logs
  std::vector<FetchLog> fetches;
  std::vector<JobLog> jobs;
  std::vector<CplLog> cpls;
  std::vector<uint64_t> irq_rise;
  std::vector<uint64_t> cpl_rsp_cycles;
  bool irq_prev = false;
  unsigned max_inside = 0;
  unsigned dones = 0;

  // register port
  bool aw_valid = false, w_valid = false, ar_valid = false;
  uint32_t aw_addr = 0, w_data = 0, ar_addr = 0;
  bool b_seen = false, r_seen = false;
  unsigned b_resp = 0;
  uint32_t r_data = 0;
  uint64_t aw_taken = 0, w_taken = 0;

  // the plusargs reach the context before the model takes its initial values
  Bench(int argc, char **argv)
      : ctx(with_args(argc, argv)),
        top(new Vlzp_host_tb(ctx.get())),
        clock(top.get()),
        rng(lzp_tb::plusarg(ctx.get(), "seed", 1)) {}

  static VerilatedContext *with_args(int argc, char **argv) {
    VerilatedContext *context = new VerilatedContext;
    context->commandArgs(argc, argv);
    return context;
  }

  void fail(const std::string &msg) {
    if (failures.size() < 20) failures.push_back(msg);
  }

  void expect(bool ok, const char *fmt, ...) __attribute__((format(printf, 3, 4))) {
    if (ok) return;
    char buf[256];
    va_list ap;
    va_start(ap, fmt);
    vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    fail(buf);
  }

  bool chance(unsigned pct) { return rng() % 100 < pct; }

  // --------------------------------------------------------------------------
  // Clocking
  // --------------------------------------------------------------------------

  void drive() {
    const uint64_t cycle = clock.cycle();
    top->aw_valid_i = aw_valid;
    top->w_valid_i = w_valid;
    top->aw_addr_i = aw_addr;
    top->w_data_i = w_data;
    top->b_ready_i = 1;
    top->ar_valid_i = ar_valid;
    top->ar_addr_i = ar_addr;
    top->r_ready_i = 1;

    top->fetch_ready_i = chance(ready_pct);
    top->cplw_ready_i = chance(ready_pct);
    top->fetch_rsp_valid_i = 0;
    if (!fetch_pending.empty() && fetch_pending.front().ready_at <= cycle) {
      const Pending &p = fetch_pending.front();
      uint8_t d[64];
      for (int i = 0; i < 64; i++) d[i] = mem.count(p.addr + i) ? mem[p.addr + i] : 0;
      put_bytes(top->fetch_rsp_desc_i, d, 64);
      top->fetch_rsp_error_i = p.error;
      top->fetch_rsp_valid_i = 1;
    }
    top->cplw_rsp_valid_i = 0;
    if (!cpl_pending.empty() && cpl_pending.front().ready_at <= cycle) {
      top->cplw_rsp_valid_i = 1;
      top->cplw_rsp_ring_i = cpl_pending.front().ring;
      top->cplw_rsp_error_i = cpl_pending.front().error;
    }
    top->dma_ring_busy_i = 0;
    for (auto &p : fetch_pending) top->dma_ring_busy_i |= 1u << p.ring;
    for (auto &p : cpl_pending) top->dma_ring_busy_i |= 1u << p.ring;

    top->job_ready_i = !running && !done_pending;
    top->engine_idle_i = !running && !done_pending;
    uint64_t t = cycle - job_start;
    top->quiet_i = running && t >= quiet_from && t < quiet_to;
    top->done_valid_i = done_pending;
    top->done_ring_i = current.ring;
    top->done_index_i = current.index;
    top->done_status_i = done_status;
    top->done_cycles_i = job_length;

    top->hkey_ready_i = 1;
    top->hkey_done_i = key_done_in == 0;
    top->hkey_ok_i = key_ok;
    top->scrub_done_i = scrub_done;
  }

  void sample() {
    const uint64_t cycle = clock.cycle();
    if (top->aw_valid_i && top->aw_ready_o) {
      aw_valid = false;
      aw_taken = cycle;
    }
    if (top->w_valid_i && top->w_ready_o) {
      w_valid = false;
      w_taken = cycle;
    }
    if (top->b_valid_o && top->b_ready_i) {
      b_seen = true;
      b_resp = top->b_resp_o;
    }
    if (top->ar_valid_i && top->ar_ready_o) ar_valid = false;
    if (top->r_valid_o && top->r_ready_i) {
      r_seen = true;
      r_data = top->r_data_o;
    }

    if (top->fetch_valid_o && top->fetch_ready_i) {
      uint64_t addr = top->fetch_addr_o;
      fetches.push_back(FetchLog{top->fetch_ring_o, addr, cycle, bool(top->quiet_i), running});
      fetch_pending.push_back(
          Pending{top->fetch_ring_o, addr, cycle + fetch_latency, desc_errors.count(addr) > 0});
    }
    if (top->fetch_rsp_valid_i) fetch_pending.pop_front();

    if (top->cplw_valid_o && top->cplw_ready_i) {
      uint8_t rec[16];
      get_bytes(top->cplw_record_o, rec, 16);
      uint64_t addr = top->cplw_addr_o;
      bool error = cpl_errors.count(addr) > 0;
      if (!error)
        for (int i = 0; i < 16; i++) mem[addr + i] = rec[i];
      CplLog c;
      c.ring = top->cplw_ring_o;
      c.addr = addr;
      c.index = rec[0] | rec[1] << 8;
      c.status = rec[2];
      c.phase = rec[3] >> 7;
      c.cycles = rec[4] | rec[5] << 8 | rec[6] << 16 | uint32_t(rec[7]) << 24;
      c.cycle = cycle;
      cpls.push_back(c);
      cpl_pending.push_back(Pending{c.ring, addr, cycle + cpl_latency, error});
    }
    if (top->cplw_rsp_valid_i) {
      cpl_rsp_cycles.push_back(cycle);
      cpl_pending.pop_front();
    }

    if (top->job_valid_o && top->job_ready_i) {
      uint8_t d[64];
      get_bytes(top->job_desc_o, d, 64);
      uint64_t tag = 0;
      for (int i = 0; i < 8; i++) tag |= uint64_t(d[56 + i]) << (8 * i);
      current = JobLog{top->job_ring_o, top->job_index_o, tag};
      if (tag != tag_of(current.ring, current.index))
        fail("job descriptor does not belong to its ring and index");
      jobs.push_back(current);
      done_status = status_of_tag.count(tag) ? status_of_tag[tag] : 0;
      running = true;
      job_start = cycle + 1;
    }
    // a killed job stops a few cycles later, as at an instruction boundary
    if (running && (top->kill_o >> current.ring & 1) && kill_at == 0) kill_at = cycle + 4;
    if (running && (cycle + 1 - job_start >= job_length || (kill_at && cycle >= kill_at))) {
      if (kill_at) done_status = StAborted;
      running = false;
      done_pending = true;
      kill_at = 0;
    } else if (top->done_valid_i && top->done_ready_o) {
      done_pending = false;
      dones++;
    }

    if (top->hkey_valid_o && top->hkey_ready_i) {
      key_data.assign(72, 0);
      get_bytes(top->hkey_data_o, key_data.data(), 72);
      key_slot = top->hkey_slot_o;
      key_ring = top->hkey_ring_o;
      key_meta = top->hkey_meta_o;
      key_commits++;
      key_done_in = 2;
    } else if (key_done_in >= 0) {
      key_done_in--;
    }
    if (top->zero_valid_o) zero_slots.push_back(top->zero_slot_o);
    for (unsigned r = 0; r < 16; r++)
      if (top->ring_reset_o >> r & 1) ring_resets.push_back(r);

    bool irq = top->irq_o;
    if (irq && !irq_prev) irq_rise.push_back(cycle);
    irq_prev = irq;

    // fetched and not yet reported done by the sequencer
    unsigned inside = unsigned(fetches.size()) - dones;
    if (inside > max_inside) max_inside = inside;
  }

  void step() {
    drive();
    clock.eval();
    sample();
    clock.tick();
  }

  void steps(unsigned n) {
    for (unsigned i = 0; i < n; i++) step();
  }

  // clock of the shared waits, with the ports driven and sampled every cycle
  void eval() { clock.eval(); }
  void tick() { step(); }

  void reset() {
    drive();
    clock.reset(4);
  }

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------

  unsigned write(uint32_t addr, uint32_t data) {
    aw_valid = true;
    w_valid = true;
    aw_addr = addr;
    w_data = data;
    b_seen = false;
    if (lzp_tb::wait_until(*this, [&] { return b_seen; }, 1000) < 0) fail("register write got no response");
    return b_resp;
  }

  // cycle in which the last write was taken, the cycle before its edge
  uint64_t write_cycle() const { return aw_taken > w_taken ? aw_taken : w_taken; }

  // AW and W presented apart, the later one after gap cycles
  unsigned write_apart(uint32_t addr, uint32_t data, bool w_first, unsigned gap) {
    aw_addr = addr;
    w_data = data;
    b_seen = false;
    (w_first ? w_valid : aw_valid) = true;
    steps(gap);
    (w_first ? aw_valid : w_valid) = true;
    if (lzp_tb::wait_until(*this, [&] { return b_seen; }, 1000) < 0) fail("register write got no response");
    return b_resp;
  }

  uint32_t read(uint32_t addr) {
    ar_valid = true;
    ar_addr = addr;
    r_seen = false;
    if (lzp_tb::wait_until(*this, [&] { return r_seen; }, 1000) < 0) fail("register read got no response");
    return r_data;
  }

  // --------------------------------------------------------------------------
  // Rings in memory
  // --------------------------------------------------------------------------

  static uint64_t desc_base(unsigned ring) { return 0x100000ull + 0x40000ull * ring; }
  static uint64_t cpl_base(unsigned ring) { return 0x800000ull + 0x10000ull * ring + 0x30; }
  static uint64_t tag_of(unsigned ring, unsigned index) { return 0x7A6000000000ull | ring << 16 | index; }

  void setup_ring(unsigned ring, unsigned size_log2, unsigned weight, bool enable = true) {
    write(ring_reg(ring, RingDescLo), uint32_t(desc_base(ring)));
    write(ring_reg(ring, RingDescHi), uint32_t(desc_base(ring) >> 32));
    write(ring_reg(ring, RingCplLo), uint32_t(cpl_base(ring)));
    write(ring_reg(ring, RingCplHi), uint32_t(cpl_base(ring) >> 32));
    write(ring_reg(ring, RingSize), size_log2);
    write(ring_reg(ring, RingCtrl), (weight << 4) | (enable ? 1 : 0));
    sizes[ring] = size_log2;
  }

  void put_descriptor(unsigned ring, unsigned index) {
    uint64_t addr = desc_base(ring) + 64ull * (index & ((1u << sizes[ring]) - 1));
    for (int i = 0; i < 64; i++) mem[addr + i] = uint8_t(i);
    uint64_t tag = tag_of(ring, index);
    for (int i = 0; i < 8; i++) mem[addr + 56 + i] = uint8_t(tag >> (8 * i));
  }

  void post(unsigned ring, unsigned count) {
    for (unsigned k = 0; k < count; k++) put_descriptor(ring, prod[ring] + k);
    prod[ring] += count;
    expect(write(ring_reg(ring, RingProd), prod[ring]) == 0, "ring %u doorbell %u refused", ring, prod[ring]);
  }

  // the condition is asked limit times at the most
  bool wait_for(const std::function<bool()> &cond, int limit = 100000) {
    if (lzp_tb::wait_until(*this, cond, limit - 1) >= 0) return true;
    fail("watchdog expired");
    return false;
  }

  // idle for several cycles in a row, so a doorbell just written is seen
  bool wait_idle(int limit = 200000) {
    unsigned quiet = 0;
    return wait_for([&] {
      bool idle = !running && !done_pending && fetch_pending.empty() && cpl_pending.empty() &&
                  !top->fetch_valid_o && !top->cplw_valid_o && !top->job_valid_o;
      quiet = idle ? quiet + 1 : 0;
      return quiet >= 8;
    }, limit);
  }

  // completion records of one ring must be in order, at the right place, with the right phase
  void check_cpls(unsigned ring, unsigned first, unsigned count) {
    unsigned seen = 0;
    unsigned size = sizes[ring];
    for (auto &c : cpls) {
      if (c.ring != ring) continue;
      unsigned index = first + seen;
      if (seen >= count) {
        fail("extra completion record");
        break;
      }
      expect(c.index == (index & 0xFFFF), "ring %u record %u has index %u", ring, index, c.index);
      expect(c.addr == cpl_base(ring) + 16ull * (index & ((1u << size) - 1)),
             "ring %u record %u at wrong address", ring, index);
      expect(c.phase == (((index >> size) & 1) ^ 1), "ring %u record %u phase %u", ring, index, c.phase);
      seen++;
    }
    expect(seen == count, "ring %u: %u completion records, expected %u", ring, seen, count);
  }

  unsigned sizes[16] = {};
  unsigned prod[16] = {};
};

// ============================================================================
// Test cases
// ============================================================================

static void test_reset_values(Bench &b) {
  b.scrub_done = false;
  b.steps(2);
  b.expect(b.read(RegId) == 0x4C5A504B, "ID");
  b.expect(b.read(RegVersion) == 0x00010100, "VERSION");
  b.expect(b.read(RegCtrl) == 0, "CTRL reset");
  b.expect(b.read(RegStatus) == 0x1, "STATUS reset 0x%x", b.read(RegStatus));
  b.expect(b.read(RegIrqCause) == 0 && b.read(RegIrqErr) == 0, "IRQ reset");
  b.expect(b.read(RegCurvePerm) == 1, "CURVE_PERM reset");
  b.expect(b.read(RegEntTimeout) == 0x00100000, "ENT_TIMEOUT reset");
  b.expect(b.top->ent_timeout_o == 0x00100000 && b.top->curve_perm_o == 1, "reset outputs");
  b.expect(b.read(0x3FC) == 0 && b.read(0x068) == 0, "unknown offsets read 0");
  for (unsigned r = 0; r < 16; r += 5) {
    b.expect(b.read(ring_reg(r, RingSize)) == 1, "ring %u SIZE reset", r);
    for (uint32_t off = 0; off <= 0x3C; off += 4)
      if (off != RingSize) b.expect(b.read(ring_reg(r, off)) == 0, "ring %u offset 0x%x reset", r, off);
  }

  // read and write
  b.write(RegIrqEnable, 0xFFFFA5A5);
  b.expect(b.read(RegIrqEnable) == 0xA5A5, "IRQ_ENABLE width");
  b.write(RegEntTimeout, 1234);
  b.expect(b.top->ent_timeout_o == 1234, "ENT_TIMEOUT output");
  b.write(RegCurvePerm, 0x8001);
  b.expect(b.top->curve_perm_o == 0x8001, "CURVE_PERM output");
  b.write(ring_reg(7, RingDescLo), 0x12345678);
  b.write(ring_reg(7, RingCplLo), 0x1234567F);
  b.write(ring_reg(7, RingSize), 12);
  b.write(ring_reg(7, RingSize), 15);
  b.write(ring_reg(7, RingSize), 0);
  b.write(ring_reg(7, RingCoalTmo), 0xDEADBEEF);
  b.write(ring_reg(7, RingCtrl), 0xF1);
  b.expect(b.read(ring_reg(7, RingDescLo)) == 0x12345640, "DESC_LO alignment");
  b.expect(b.read(ring_reg(7, RingCplLo)) == 0x12345670, "CPL_LO alignment");
  b.expect(b.read(ring_reg(7, RingSize)) == 12, "SIZE outside 1..12 not ignored");
  b.expect(b.read(ring_reg(7, RingCoalTmo)) == 0xDEADBEEF, "COAL_TMO");
  b.expect(b.read(ring_reg(7, RingCtrl)) == 0xF1, "CTRL read 0x%x", b.read(ring_reg(7, RingCtrl)));
  b.write(ring_reg(7, RingDescLo), 0);
  b.write(ring_reg(7, RingSize), 3);
  b.expect(b.read(ring_reg(7, RingDescLo)) == 0x12345640, "DESC_LO written while enabled");
  b.expect(b.read(ring_reg(7, RingSize)) == 12, "SIZE written while enabled");
  b.expect((b.read(ring_reg(7, RingStatus)) & 1) == 1, "STATUS.ENABLED");
  b.write(ring_reg(7, RingCons), 5);
  b.write(ring_reg(7, RingCplProd), 5);
  b.expect(b.read(ring_reg(7, RingCons)) == 0 && b.read(ring_reg(7, RingCplProd)) == 0, "RO indices");

  // status inputs
  b.top->slot_valid_i = 0x0123456789ABCDEFull;
  b.top->slot_scrub_i = 0xFEDCBA9876543210ull;
  for (int i = 0; i < 8; i++) b.top->slot_owner_i[i] = 0x76543210u + i;
  b.top->curve_valid_i = 0x1234;
  b.expect(b.read(RegSlotValidLo) == 0x89ABCDEF && b.read(RegSlotValidHi) == 0x01234567, "SLOT_VALID");
  b.expect(b.read(RegSlotScrubLo) == 0x76543210 && b.read(RegSlotScrubHi) == 0xFEDCBA98, "SLOT_SCRUB");
  b.expect(b.read(RegSlotOwner + 8) == 0x76543212, "SLOT_OWNER word 2");
  b.expect(b.read(RegCurveValid) == 0x1234, "CURVE_VALID");
  b.expect(b.read(RegStatus) == 0x1, "STATUS before scrub done");
  b.scrub_done = true;
  b.expect(b.read(RegStatus) == 0x3, "STATUS after scrub done");

  // zeroize command
  b.write(RegZeroize, 42);
  b.steps(2);
  b.expect(b.zero_slots.size() == 1 && b.zero_slots[0] == 42, "ZEROIZE pulse");
}

static void test_first_cycle(Bench &b) {
  // valid during reset and in the first cycle after it
  b.aw_valid = true;
  b.w_valid = true;
  b.aw_addr = RegIrqEnable;
  b.w_data = 0x3;
  b.ar_valid = true;
  b.ar_addr = RegId;
  b.drive();
  b.top->rst_ni = 0;
  b.top->clk_i = 0;
  b.clock.eval();
  b.expect(!b.top->aw_ready_o && !b.top->w_ready_o && !b.top->ar_ready_o, "ready during reset");
  b.clock.tick();
  b.expect(!b.top->aw_ready_o && !b.top->ar_ready_o, "ready during reset");
  b.top->rst_ni = 1;
  b.drive();
  b.clock.eval();
  b.expect(b.top->aw_ready_o && b.top->w_ready_o, "write not accepted in the first cycle");
  b.expect(b.top->ar_ready_o, "read not accepted in the first cycle");
  b.b_seen = b.r_seen = false;
  b.step();
  lzp_tb::wait_until(b, [&] { return b.b_seen && b.r_seen; }, 4);
  b.expect(b.r_seen && b.r_data == 0x4C5A504B, "first-cycle read data");
  b.expect(b.b_seen && b.b_resp == 0, "first-cycle write response");
  b.expect(b.read(RegIrqEnable) == 3, "first-cycle write lost");
}

static void test_write_channels(Bench &b) {
  b.write_apart(RegIrqEnable, 0x1234, false, 3);
  b.expect(b.read(RegIrqEnable) == 0x1234, "AW before W");
  b.write_apart(RegIrqErrEn, 0x4321, true, 5);
  b.expect(b.read(RegIrqErrEn) == 0x4321, "W before AW");
  b.expect(b.write_apart(RegKeyData, 1, true, 2) == 0, "W before AW response");

  // a read taken at the edge of a write returns the old value
  b.aw_valid = b.w_valid = b.ar_valid = true;
  b.aw_addr = b.ar_addr = RegCurvePerm;
  b.w_data = 0x00F0;
  b.r_seen = b.b_seen = false;
  lzp_tb::wait_until(b, [&] { return b.r_seen && b.b_seen; }, 10);
  b.expect(b.r_seen && b.r_data == 0x0001, "read at the write edge returned 0x%x", b.r_data);
  b.expect(b.read(RegCurvePerm) == 0x00F0, "write at the read edge lost");
}

static void test_one_ring(Bench &b) {
  b.setup_ring(0, 2, 0);
  b.write(RegIrqEnable, 1);
  b.post(0, 1);
  b.wait_idle();
  b.expect(b.fetches.size() == 1 && b.fetches[0].addr == Bench::desc_base(0), "fetch address");
  b.expect(b.jobs.size() == 1 && b.jobs[0].tag == Bench::tag_of(0, 0), "job descriptor");
  b.expect(b.cpls.size() == 1 && b.cpls[0].cycles == b.job_length, "record cycle count");
  b.expect(b.cpls.size() == 1 && b.cpls[0].status == 0, "record status");
  b.steps(3);
  b.expect(b.read(ring_reg(0, RingCplProd)) == 1, "CPL_PROD after response");
  b.expect(b.read(ring_reg(0, RingCons)) == 1, "CONS after fetch");
  b.expect(b.read(RegIrqCause) == 1, "IRQ_CAUSE");
  b.expect(b.top->irq_o, "irq_o");
  b.expect(b.cpl_rsp_cycles.size() == 1 && b.irq_rise.size() == 1 &&
               b.irq_rise[0] == b.cpl_rsp_cycles[0] + 2,
           "irq_o two cycles after the write response");
  b.write(RegIrqCause, 1);
  b.steps(2);
  b.expect(!b.top->irq_o && b.read(RegIrqCause) == 0, "IRQ_CAUSE W1C");

  // two passes around a ring of four, software consuming as it goes
  for (unsigned k = 0; k < 9; k++) {
    b.post(0, 1);
    b.wait_idle();
    b.write(ring_reg(0, RingCplCons), k + 1);
  }
  b.check_cpls(0, 0, 10);
  b.expect(b.read(ring_reg(0, RingCplProd)) == 10, "CPL_PROD after ten jobs");
  b.expect(b.read(RegStatus) == 0x3, "STATUS idle");
}

static void test_completion_full(Bench &b) {
  b.setup_ring(2, 1, 0);
  b.post(2, 2);
  b.wait_idle();
  b.post(2, 2);
  b.wait_idle();
  b.steps(20);
  b.expect(b.jobs.size() == 2, "%zu jobs ran with a full completion ring", b.jobs.size());
  b.write(ring_reg(2, RingCplCons), 1);
  b.wait_idle();
  b.steps(20);
  b.expect(b.jobs.size() == 3, "%zu jobs after one entry was freed", b.jobs.size());
  b.write(ring_reg(2, RingCplCons), 3);
  b.wait_idle();
  b.post(2, 1);
  b.wait_idle();
  b.steps(20);
  b.expect(b.jobs.size() == 5, "%zu jobs after all freed", b.jobs.size());
  b.check_cpls(2, 0, 5);
}

// reference of the ring selection rule
static std::vector<unsigned> wrr_reference(std::vector<unsigned> remaining,
                                           const std::vector<unsigned> &weight) {
  std::vector<unsigned> order;
  unsigned last = 15, streak = 0;
  auto any = [&] {
    for (unsigned x : remaining)
      if (x) return true;
    return false;
  };
  while (any()) {
    unsigned g = last;
    if (remaining[last] && streak < weight[last] + 1) {
      streak++;
    } else {
      for (unsigned i = 1; i <= 16; i++) {
        unsigned r = (last + i) % 16;
        if (remaining[r]) {
          g = r;
          break;
        }
      }
      streak = 1;
    }
    last = g;
    remaining[g]--;
    order.push_back(g);
  }
  return order;
}

static void test_wrr(Bench &b) {
  std::vector<unsigned> weight(16, 0), count(16, 0);
  unsigned rings[] = {0, 3, 4, 9, 15};
  unsigned w[] = {2, 0, 3, 1, 15};
  unsigned n[] = {10, 7, 12, 3, 20};
  b.write(RegCtrl, 1);
  for (int i = 0; i < 5; i++) {
    b.setup_ring(rings[i], 6, w[i]);
    weight[rings[i]] = w[i];
    count[rings[i]] = n[i];
    b.post(rings[i], n[i]);
  }
  b.write(RegCtrl, 0);
  b.job_length = 20;
  b.quiet_from = 2;
  b.quiet_to = 18;
  b.wait_idle();
  std::vector<unsigned> expect = wrr_reference(count, weight);
  std::vector<unsigned> got;
  for (auto &f : b.fetches) got.push_back(f.ring);
  b.expect(got == expect, "fetch order differs from the weighted round-robin rule");
  if (got != expect) {
    std::string s = "got";
    for (unsigned g : got) s += " " + std::to_string(g);
    b.fail(s);
  }
  for (int i = 0; i < 5; i++) b.check_cpls(rings[i], 0, n[i]);
}

static void test_wrr_late(Bench &b) {
  // ring 5 keeps the grant only while eligible; ring 1 joins mid-stream
  b.setup_ring(5, 4, 3);
  b.setup_ring(1, 4, 0);
  b.post(5, 2);
  b.wait_idle();
  b.post(5, 3);
  b.post(1, 2);
  b.wait_idle();
  std::vector<unsigned> got;
  for (auto &f : b.fetches) got.push_back(f.ring);
  // grants: 5,5 (streak 2), then 5,5 keep (streak 4 = weight+1), then 1, then 5, then 1
  std::vector<unsigned> expect = {5, 5, 5, 5, 1, 5, 1};
  b.expect(got == expect, "late join order");
  if (got != expect) {
    std::string s = "got";
    for (unsigned g : got) s += " " + std::to_string(g);
    b.fail(s);
  }
}

static void test_prefetch(Bench &b) {
  b.job_length = 300;
  b.quiet_from = 100;
  b.quiet_to = 200;
  b.fetch_latency = 5;
  b.setup_ring(6, 3, 2);
  b.post(6, 4);
  b.wait_idle();
  b.expect(b.jobs.size() == 4, "four jobs ran");
  for (auto &f : b.fetches)
    b.expect(!f.running || f.quiet, "fetch at cycle %llu while running outside the quiet window",
             (unsigned long long)f.cycle);
  unsigned prefetched = 0;
  for (auto &f : b.fetches) prefetched += f.running;
  b.expect(prefetched == 3, "%u prefetches, expected 3", prefetched);
  b.expect(b.max_inside <= 2, "more than two jobs inside");
  b.check_cpls(6, 0, 4);
}

static void test_coalesce_count(Bench &b) {
  b.setup_ring(3, 4, 0);
  b.write(ring_reg(3, RingCoalCnt), 3);
  b.write(RegIrqEnable, 1 << 3);
  for (unsigned k = 0; k < 7; k++) {
    b.post(3, 1);
    b.wait_idle();
    b.steps(3);
    unsigned cause = b.read(RegIrqCause) >> 3 & 1;
    unsigned unsignalled = b.read(ring_reg(3, RingStatus)) >> 16;
    bool fire = (k + 1) % 3 == 0;
    b.expect(cause == fire, "completion %u: cause %u", k + 1, cause);
    b.expect(unsignalled == (fire ? 0 : (k + 1) % 3), "completion %u: unsignalled %u", k + 1, unsignalled);
    if (cause) b.write(RegIrqCause, 1 << 3);
  }
  b.expect(b.irq_rise.size() == 2, "irq_o rose %zu times", b.irq_rise.size());
}

// COAL_CNT written below a running U fires at the next edge, with no
// further completion.
static void test_coalesce_lowered(Bench &b) {
  b.setup_ring(3, 4, 0);
  b.write(ring_reg(3, RingCoalCnt), 5);
  b.write(RegIrqEnable, 1 << 3);
  b.post(3, 3);
  b.wait_idle();
  b.steps(3);
  b.expect((b.read(ring_reg(3, RingStatus)) >> 16) == 3, "three unsignalled completions");
  b.expect(b.read(RegIrqCause) == 0, "IRQ_CAUSE below COAL_CNT");
  b.write(ring_reg(3, RingCoalCnt), 2);
  uint64_t written = b.write_cycle();
  b.expect(b.read(RegIrqCause) == 1u << 3, "COAL_CNT below U did not fire");
  // fired at the edge after the write's edge, irq_o one edge later
  b.expect(b.irq_rise.size() == 1 && b.irq_rise[0] == written + 3, "irq_o %lld cycles after the COAL_CNT write",
           b.irq_rise.empty() ? -1LL : (long long)(b.irq_rise[0] - written));
  b.expect((b.read(ring_reg(3, RingStatus)) >> 16) == 0, "U not cleared by the lowered COAL_CNT");
  b.expect(b.cpl_rsp_cycles.size() == 3, "completion during the check");
}

static void test_coalesce_timeout(Bench &b) {
  const unsigned tmo = 50;
  b.setup_ring(8, 4, 0);
  b.write(ring_reg(8, RingCoalCnt), 100);
  b.write(ring_reg(8, RingCoalTmo), tmo);
  b.write(RegIrqEnable, 1 << 8);
  b.post(8, 1);
  b.wait_for([&] { return b.irq_rise.size() == 1; }, 5000);
  b.expect(b.cpl_rsp_cycles.size() == 1, "one completion");
  if (b.cpl_rsp_cycles.size() == 1 && b.irq_rise.size() == 1)
    b.expect(b.irq_rise[0] == b.cpl_rsp_cycles[0] + tmo + 2, "timeout irq after %llu cycles",
             (unsigned long long)(b.irq_rise[0] - b.cpl_rsp_cycles[0]));
  b.expect((b.read(ring_reg(8, RingStatus)) >> 16) == 0, "count cleared by the timeout");

  // a second completion within the window does not restart the timer
  b.write(RegIrqCause, 1 << 8);
  b.job_length = 10;
  b.post(8, 2);
  b.wait_for([&] { return b.irq_rise.size() == 2; }, 5000);
  if (b.cpl_rsp_cycles.size() == 3 && b.irq_rise.size() == 2)
    b.expect(b.irq_rise[1] == b.cpl_rsp_cycles[1] + tmo + 2, "timer runs from the oldest completion");
}

static void test_desc_error(Bench &b) {
  b.setup_ring(4, 2, 0);
  b.desc_errors.insert(Bench::desc_base(4) + 64);
  b.post(4, 3);
  b.wait_idle();
  b.expect(b.jobs.size() == 2, "failed descriptor was dispatched");
  b.check_cpls(4, 0, 3);
  b.expect(b.cpls.size() == 3 && b.cpls[1].status == StDescError && b.cpls[1].cycles == 0,
           "DESC_ERROR record");
  b.expect(b.cpls.size() == 3 && b.cpls[2].status == 0, "ring continues after DESC_ERROR");
}

// PROD stays or moves forward and at most 2^SIZE descriptors wait
static void test_doorbell_rule(Bench &b) {
  b.setup_ring(6, 2, 0, false);
  b.post(6, 3);
  struct Write {
    uint32_t value;
    unsigned response;
  };
  for (Write w : {Write{2, 2}, Write{3, 0}, Write{0xFFFF, 2}, Write{5, 2}, Write{0x10003, 0}, Write{4, 0}}) {
    uint32_t before = b.read(ring_reg(6, RingProd));
    unsigned response = b.write(ring_reg(6, RingProd), w.value);
    b.expect(response == w.response, "PROD %u write from %u answered %u", w.value, before, response);
    uint32_t after = b.read(ring_reg(6, RingProd));
    b.expect(after == (w.response == 0 ? (w.value & 0xFFFF) : before), "PROD %u after writing %u", after, w.value);
  }
  b.prod[6] = 4;
  b.put_descriptor(6, 3);
  b.write(ring_reg(6, RingCtrl), 1);
  b.wait_idle();
  b.check_cpls(6, 0, 4);
  b.expect(b.read(ring_reg(6, RingCons)) == 4, "CONS after the posted descriptors");
  b.expect(b.write(ring_reg(6, RingProd), 3) == 2, "PROD behind CONS taken");
  b.expect(b.write(ring_reg(6, RingProd), 9) == 2, "PROD past the free entries taken");
  b.steps(20);
  b.expect(b.read(ring_reg(6, RingCons)) == 4 && b.fetches.size() == 4, "fetch past the posted descriptors");
}

static void test_cpl_error(Bench &b) {
  b.setup_ring(1, 2, 0);
  b.setup_ring(2, 2, 0);
  b.write(RegIrqErrEn, 1 << 1);
  b.cpl_errors.insert(Bench::cpl_base(1) + 16);
  b.post(1, 4);
  b.post(2, 4);
  b.wait_idle();
  b.steps(4);
  uint32_t status = b.read(ring_reg(1, RingStatus));
  b.expect((status >> 3 & 1) == 1, "ring 1 not halted");
  b.expect((status >> 8 & 0xFF) == 2, "halt cause 0x%x", status >> 8 & 0xFF);
  b.expect(b.read(RegIrqErr) == 2, "IRQ_ERR");
  b.expect(b.top->irq_o, "irq_o from IRQ_ERR");
  b.expect(b.read(ring_reg(1, RingCplProd)) == 1, "CPL_PROD of the halted ring moved");
  b.expect(b.read(ring_reg(2, RingCplProd)) == 4, "other ring blocked");
  unsigned ring1_fetches = 0;
  for (auto &f : b.fetches) ring1_fetches += f.ring == 1;
  b.expect(ring1_fetches <= 3, "halted ring kept fetching");
  b.write(RegIrqErr, 2);
  b.steps(2);
  b.expect(!b.top->irq_o, "IRQ_ERR W1C");
}

static void test_key_window(Bench &b) {
  b.scrub_done = false;
  b.write(RegKeyData, 0x11111111);
  b.expect(b.write(RegKeyCmd, 0x305) == 2, "commit before scrub done not refused");
  b.expect(b.key_commits == 0, "commit reached the keystore before scrub done");
  b.scrub_done = true;
  for (unsigned i = 0; i < 18; i++) b.write(RegKeyData + 4 * i, 0xA0000000u + i);
  b.expect(b.read(RegKeyData) == 0 && b.read(RegKeyData + 0x44) == 0, "KEY_DATA reads 0");
  b.expect(b.write(RegKeyCmd, 0x311) == 0, "accepted commit not OKAY");
  b.expect(b.key_commits == 1 && b.key_slot == 0x11 && b.key_ring == 3, "commit slot and ring");
  bool data_ok = b.key_data.size() == 72;
  for (unsigned i = 0; i < 18 && data_ok; i++) {
    uint32_t word = b.key_data[4 * i] | b.key_data[4 * i + 1] << 8 | b.key_data[4 * i + 2] << 16 |
                    uint32_t(b.key_data[4 * i + 3]) << 24;
    data_ok = word == 0xA0000000u + i;
  }
  b.expect(data_ok, "key data words");
  b.key_ok = false;
  b.expect(b.write(RegKeyCmd, 0x011) == 2, "refused commit not SLVERR");
  bool zero = true;
  for (uint8_t x : b.key_data) zero = zero && x == 0;
  b.expect(zero, "KEY_DATA not cleared after a commit");
}

// KEY_CMD carries kind [14:12], binding [21:16] and span [28:24], sent to the
// keystore as lzp_key_meta_t (kind [13:11], binding [10:5], span [4:0])
static void test_key_metadata(Bench &b) {
  b.scrub_done = true;
  b.write(RegKeyData, 0x5A5A5A5Au);
  uint32_t cmd = 0x07u | (3u << 8) | (3u << 12) | (0x2Au << 16) | (0x11u << 24);
  b.expect(b.write(RegKeyCmd, cmd) == 0, "commit with metadata not OKAY");
  b.expect(b.key_commits == 1 && b.key_slot == 7 && b.key_ring == 3, "commit slot and ring");
  b.expect(b.key_meta == ((3u << 11) | (0x2Au << 5) | 0x11u), "commit metadata");
  b.write(RegKeyData, 0x12345678u);
  b.expect(b.write(RegKeyCmd, 0x0Au | (2u << 8) | (4u << 12) | (7u << 16)) == 0, "CONT commit not OKAY");
  b.expect(b.key_commits == 2 && b.key_meta == ((4u << 11) | (7u << 5)), "CONT metadata");
  for (uint32_t kind = 5; kind < 8; kind++) {
    b.write(RegKeyData + 4, 0xFFFFFFFFu);
    b.expect(b.write(RegKeyCmd, 0x07u | (3u << 8) | (kind << 12)) == 2, "kind 5 to 7 not SLVERR");
  }
  b.expect(b.key_commits == 2, "a commit of kind 5 to 7 reached the keystore");
  b.expect(b.write(RegKeyCmd, 0x07u | (3u << 8)) == 0, "commit after refusals not OKAY");
  bool zero = b.key_commits == 3 && b.key_meta == 0 && b.key_data.size() == 72;
  for (uint8_t x : b.key_data) zero = zero && x == 0;
  b.expect(zero, "window not cleared by a refused kind, or metadata not zero");
}

// key window word i as committed
static uint32_t key_word(const Bench &b, unsigned i) {
  if (b.key_data.size() != 72) return 0xFFFFFFFF;
  return b.key_data[4 * i] | b.key_data[4 * i + 1] << 8 | b.key_data[4 * i + 2] << 16 |
         uint32_t(b.key_data[4 * i + 3]) << 24;
}

static void test_key_write_during_commit(Bench &b) {
  b.scrub_done = true;
  for (unsigned i = 0; i < 18; i++) b.write(RegKeyData + 4 * i, 0xB0000000u + i);

  // KEY_CMD right behind the last word, then a KEY_DATA write presented
  // before the commit has its response
  b.aw_addr = RegKeyCmd;
  b.w_data = 0x312;
  b.aw_valid = true;
  b.w_valid = true;
  b.b_seen = false;
  lzp_tb::wait_until(b, [&] { return !b.aw_valid && !b.w_valid; }, 100);
  b.aw_addr = RegKeyData;
  b.w_data = 0xC0DE0001u;
  b.aw_valid = true;
  b.w_valid = true;
  unsigned held = 0;
  for (int i = 0; i < 1000 && !b.b_seen; i++) {
    b.step();
    held++;
    b.expect(b.aw_valid && b.w_valid, "KEY_DATA write taken while a commit was open");
  }
  b.expect(b.b_seen && b.b_resp == 0, "commit not OKAY");
  b.expect(held >= 3, "commit answered before the keystore finished");
  bool data_ok = b.key_commits == 1;
  for (unsigned i = 0; i < 18; i++) data_ok = data_ok && key_word(b, i) == 0xB0000000u + i;
  b.expect(data_ok, "commit lost a word written before KEY_CMD or took a later one");

  // the held write lands in the cleared window, for the next commit
  b.b_seen = false;
  lzp_tb::wait_until(b, [&] { return b.b_seen; }, 1000);
  b.expect(b.b_seen && b.b_resp == 0, "KEY_DATA write after the commit not OKAY");
  b.expect(b.write(RegKeyCmd, 0x313) == 0, "second commit not OKAY");
  data_ok = b.key_commits == 2 && key_word(b, 0) == 0xC0DE0001u;
  for (unsigned i = 1; i < 18; i++) data_ok = data_ok && key_word(b, i) == 0;
  b.expect(data_ok, "word written during a commit not in the next commit alone");
}

static void test_quiesce(Bench &b) {
  b.job_length = 100;
  b.quiet_from = 10;
  b.quiet_to = 90;
  b.setup_ring(10, 3, 0);
  b.post(10, 6);
  b.wait_for([&] { return b.jobs.size() == 2; });
  b.write(RegCtrl, 1);
  size_t fetched = b.fetches.size();
  b.wait_idle();
  b.steps(10);
  b.expect(b.fetches.size() == fetched, "fetch after quiesce");
  b.expect(b.read(RegStatus) == 0x7, "STATUS.QUIESCED 0x%x", b.read(RegStatus));
  b.expect(b.cpls.size() == fetched, "fetched jobs did not complete under quiesce");
  b.write(RegCtrl, 0);
  b.wait_idle();
  b.steps(10);
  b.expect(b.jobs.size() == 6, "jobs after quiesce released");
  b.check_cpls(10, 0, 6);
}

static void test_stress(Bench &b) {
  const unsigned rings[] = {0, 2, 5, 7, 11, 15};
  unsigned posted[16] = {}, consumed[16] = {};
  b.ready_pct = 60;
  b.fetch_latency = 7;
  b.cpl_latency = 9;
  for (unsigned r : rings) {
    b.setup_ring(r, 1 + unsigned(b.rng() % 3), unsigned(b.rng() % 4));
    b.write(ring_reg(r, RingCoalCnt), unsigned(b.rng() % 4));
  }
  for (unsigned round = 0; round < 60; round++) {
    unsigned r = rings[b.rng() % 6];
    unsigned size = 1u << b.sizes[r];
    unsigned room = size - (posted[r] - consumed[r]);
    unsigned n = room ? 1 + unsigned(b.rng() % room) : 0;
    if (n) {
      b.post(r, n);
      posted[r] += n;
    }
    b.job_length = 5 + unsigned(b.rng() % 40);
    b.quiet_from = unsigned(b.rng() % 5);
    b.quiet_to = b.job_length - unsigned(b.rng() % 5);
    b.steps(unsigned(b.rng() % 80));
    // software takes what has been written
    for (unsigned q : rings) {
      uint32_t cpl_prod = b.read(ring_reg(q, RingCplProd));
      if (cpl_prod != consumed[q] && b.chance(70)) {
        consumed[q] = cpl_prod;
        b.write(ring_reg(q, RingCplCons), cpl_prod);
      }
    }
  }
  for (int pass = 0; pass < 20; pass++) {
    b.wait_idle();
    for (unsigned q : rings) {
      uint32_t cpl_prod = b.read(ring_reg(q, RingCplProd));
      consumed[q] = cpl_prod;
      b.write(ring_reg(q, RingCplCons), cpl_prod);
    }
  }
  b.wait_idle();
  for (unsigned r : rings) {
    b.check_cpls(r, 0, posted[r]);
    b.expect(b.read(ring_reg(r, RingCplProd)) == posted[r], "ring %u CPL_PROD", r);
  }
  b.expect(b.max_inside <= 2, "more than two jobs inside");
}

// records of one ring with their statuses, in the order written
static std::vector<std::pair<unsigned, unsigned>> records_of(Bench &b, unsigned ring) {
  std::vector<std::pair<unsigned, unsigned>> out;
  for (auto &c : b.cpls)
    if (c.ring == ring) out.push_back({c.index, c.status});
  return out;
}

static void test_abort_full_ring(Bench &b) {
  b.setup_ring(4, 1, 0);
  b.setup_ring(7, 3, 0);
  b.post(4, 2);
  b.wait_idle();
  b.post(4, 2);
  b.post(7, 3);
  b.expect(b.write(ring_reg(4, RingCtrl), 0x3) == 0, "abort write");
  b.expect(b.read(ring_reg(4, RingCtrl)) == 0x3, "CTRL.ABORT while the flush waits");
  b.expect(b.read(ring_reg(4, RingStatus)) == 0x3, "STATUS.ABORTING");
  b.expect(b.write(ring_reg(4, RingProd), 5) == 2, "doorbell past the free entries not refused");
  b.expect(b.read(ring_reg(4, RingProd)) == 4, "refused doorbell moved PROD");
  b.wait_idle();
  b.steps(20);
  b.expect(b.read(ring_reg(4, RingCons)) == 2, "flush wrote into a full completion ring");
  b.expect(records_of(b, 7).size() == 3, "other ring held up by the flush");
  b.write(ring_reg(4, RingCplCons), 1);
  b.wait_idle();
  b.steps(10);
  b.expect(b.read(ring_reg(4, RingCons)) == 3, "CONS after one free entry");

  // a doorbell during the abort, into the entry that CONS has passed
  b.post(4, 1);
  b.write(ring_reg(4, RingCplCons), 3);
  b.wait_idle();
  b.steps(10);
  auto rec = records_of(b, 4);
  b.expect(rec.size() == 4 && rec[2].second == StAborted && rec[3].second == StAborted,
           "flushed records not ABORTED");
  b.expect(b.cpls.size() >= 2 && b.cpls.back().cycles == 0, "flushed record cycle count");
  b.expect((b.read(ring_reg(4, RingCtrl)) & 0x3) == 0, "abort did not end with ENABLE clear");
  b.expect(b.read(ring_reg(4, RingCons)) == 4 && b.read(ring_reg(4, RingCplProd)) == 4,
           "abort end indices");
  b.expect(b.read(ring_reg(4, RingProd)) == 5, "doorbell during the abort lost");
  b.check_cpls(4, 0, 4);

  // the doorbell rung during the flush runs after ENABLE is set again
  b.write(ring_reg(4, RingCtrl), 0x1);
  b.wait_idle();
  b.check_cpls(4, 0, 5);
  rec = records_of(b, 4);
  b.expect(rec.size() == 5 && rec[4].second == 0, "job after the abort");
}

static void test_abort_running(Bench &b) {
  b.job_length = 400;
  b.quiet_from = 50;
  b.quiet_to = 350;
  b.setup_ring(3, 3, 3);
  b.post(3, 5);
  b.wait_for([&] { return b.running && b.fetches.size() == 2 && b.fetch_pending.empty(); });
  b.steps(5);
  b.write(ring_reg(3, RingCtrl), 0x32);
  b.expect((b.top->kill_o >> 3 & 1) == 1, "kill_o not raised by the abort");
  b.wait_idle();
  b.steps(10);
  b.expect(b.jobs.size() == 1, "%zu jobs ran, the held one must be discarded", b.jobs.size());
  auto rec = records_of(b, 3);
  bool all_aborted = rec.size() == 5;
  for (auto &r : rec) all_aborted = all_aborted && r.second == StAborted;
  b.expect(all_aborted, "records of the aborted ring");
  b.check_cpls(3, 0, 5);
  b.expect(b.cpls.size() == 5 && b.cpls[0].cycles == b.job_length && b.cpls[1].cycles == 0,
           "running job keeps its count, flushed ones 0");
  b.expect(b.read(ring_reg(3, RingCons)) == 5 && (b.read(ring_reg(3, RingCtrl)) & 0x7) == 0,
           "abort end state");
  b.expect(!(b.top->kill_o >> 3 & 1), "kill_o held after the abort");
}

// The flush must wait while a descriptor fetch of the ring is outstanding.
static void test_abort_fetch_in_flight(Bench &b) {
  b.fetch_latency = 60;
  b.setup_ring(2, 2, 0);
  b.post(2, 3);
  b.wait_for([&] { return !b.fetch_pending.empty(); });
  b.write(ring_reg(2, RingCtrl), 0x3);
  size_t before = records_of(b, 2).size();
  b.wait_for([&] { return b.fetch_pending.empty(); });
  b.expect(records_of(b, 2).size() == before,
           "flush record written while the ring's descriptor fetch was outstanding");
  b.wait_idle();
  b.steps(10);
  auto rec = records_of(b, 2);
  bool all_aborted = rec.size() == 3;
  for (auto &r : rec) all_aborted = all_aborted && r.second == StAborted;
  b.expect(all_aborted, "records of the ring aborted during a fetch");
  b.check_cpls(2, 0, 3);
}

static void test_abort_quiesce(Bench &b) {
  b.setup_ring(9, 2, 0);
  b.write(RegCtrl, 1);
  b.post(9, 3);
  b.write(ring_reg(9, RingCtrl), 0x2);
  b.steps(50);
  b.expect(b.cpls.empty(), "flush record written under QUIESCE");
  b.write(RegCtrl, 0);
  b.wait_idle();
  b.steps(10);
  b.check_cpls(9, 0, 3);
  b.expect(b.jobs.empty(), "a job ran on an aborted ring");
  b.expect((b.read(ring_reg(9, RingCtrl)) & 0x2) == 0, "abort did not end");
}

// A flush record whose response is slow is outstanding when QUIESCE is set.
// The flush must hold its next record until QUIESCE clears, and the block
// must report IDLE and QUIESCED while the flush waits.
static void test_quiesce_flush_wait(Bench &b) {
  b.cpl_latency = 300;
  b.setup_ring(3, 2, 0, false);
  b.post(3, 3);
  b.write(ring_reg(3, RingCtrl), 0x2);
  b.wait_for([&] { return b.cpls.size() == 1; }, 2000);
  b.write(RegCtrl, 1);
  b.expect(b.read(RegStatus) == 0x2, "STATUS 0x%x with a flush record outstanding", b.read(RegStatus));
  b.wait_for([&] { return b.cpl_rsp_cycles.size() == 1; }, 2000);
  b.steps(1000);
  b.expect(b.cpls.size() == 1, "%zu flush records written under QUIESCE", b.cpls.size());
  b.expect(b.read(RegStatus) == 0x7, "STATUS 0x%x while the flush waits", b.read(RegStatus));
  b.expect((b.read(ring_reg(3, RingStatus)) & 0x2) == 0x2, "abort ended with records left");
  b.expect(b.read(ring_reg(3, RingCplProd)) == 1, "CPL_PROD while the flush waits");

  b.cpl_latency = 10;
  b.write(RegCtrl, 0);
  b.wait_idle();
  b.steps(10);
  b.check_cpls(3, 0, 3);
  auto rec = records_of(b, 3);
  bool all_aborted = rec.size() == 3;
  for (auto &r : rec) all_aborted = all_aborted && r.second == StAborted;
  b.expect(all_aborted, "flushed records not ABORTED");
  b.expect((b.read(ring_reg(3, RingCtrl)) & 0x3) == 0 && b.read(ring_reg(3, RingCons)) == 3,
           "abort end after QUIESCE cleared");
}

// QUIESCE toggles at every phase of a running flush. No flush record may
// reach the writer from the edge of the write that sets QUIESCE up to the
// edge of the write that clears it.
static void test_quiesce_flush_edges(Bench &b) {
  const unsigned total = 48;
  b.cpl_latency = 5;
  b.setup_ring(11, 6, 0, false);
  b.post(11, total);
  b.write(ring_reg(11, RingCtrl), 0x2);
  std::vector<std::pair<uint64_t, uint64_t>> held;
  for (unsigned round = 0; b.cpls.size() < total && round < 200; round++) {
    b.steps(round % 13);
    b.write(RegCtrl, 1);
    uint64_t set = b.write_cycle();
    b.steps(20);
    b.write(RegCtrl, 0);
    held.push_back({set + 1, b.write_cycle() + 1});
  }
  b.wait_idle();
  b.check_cpls(11, 0, total);
  for (auto &c : b.cpls)
    for (auto &window : held)
      b.expect(c.cycle < window.first || c.cycle > window.second,
               "flush record %u reached the writer at cycle %llu, QUIESCE held from %llu to %llu", c.index,
               (unsigned long long)c.cycle, (unsigned long long)window.first,
               (unsigned long long)window.second);
  b.expect((b.read(ring_reg(11, RingCtrl)) & 0x3) == 0, "abort did not end");
}

static void test_ring_reset(Bench &b) {
  b.job_length = 300;
  b.quiet_from = 20;
  b.quiet_to = 280;
  b.cpl_latency = 60;
  b.fetch_latency = 40;
  b.setup_ring(5, 2, 1);
  b.setup_ring(6, 2, 0);
  b.write(ring_reg(5, RingCoalCnt), 10);
  b.write(RegIrqEnable, 1 << 5);
  b.post(5, 3);
  // first job completes, second runs, third is being fetched
  b.wait_for([&] { return b.cpls.size() == 1; });
  b.wait_for([&] { return b.running && !b.fetch_pending.empty(); });
  size_t cpls_before = b.cpls.size();
  b.write(ring_reg(5, RingCtrl), 0x4);
  b.expect(b.ring_resets.size() == 1 && b.ring_resets[0] == 5, "slots of the ring not zeroized");
  b.expect((b.read(ring_reg(5, RingCtrl)) & 0x4) == 0x4, "CTRL.RESET while draining");
  b.write(ring_reg(5, RingProd), 9);
  b.post(6, 2);
  b.wait_idle();
  b.steps(10);
  b.expect(records_of(b, 5).size() == cpls_before, "a record was written for a reset ring");
  b.expect(b.read(ring_reg(5, RingCtrl)) == 0x0, "CTRL after reset 0x%x", b.read(ring_reg(5, RingCtrl)));
  for (uint32_t off : {RingProd, RingCons, RingCplProd, RingCplCons})
    b.expect(b.read(ring_reg(5, off)) == 0, "index 0x%x not cleared by the reset", off);
  b.expect(b.read(ring_reg(5, RingStatus)) == 0, "STATUS after reset");
  b.expect(b.read(ring_reg(5, RingSize)) == 2 && b.read(ring_reg(5, RingDescLo)) != 0,
           "ring geometry lost");
  b.expect(b.read(ring_reg(5, RingCoalCnt)) == 10, "COAL_CNT lost");
  b.check_cpls(6, 0, 2);

  // the ring runs again from index 0
  b.job_length = 20;
  b.cpls.clear();
  b.prod[5] = 0;
  b.write(ring_reg(5, RingCtrl), 0x1);
  b.post(5, 2);
  b.wait_idle();
  b.check_cpls(5, 0, 2);
}

static void test_reset_late_response(Bench &b) {
  b.job_length = 10;
  b.cpl_latency = 80;
  b.setup_ring(2, 2, 0);
  b.post(2, 1);
  b.wait_for([&] { return !b.cpl_pending.empty(); });
  b.write(ring_reg(2, RingCtrl), 0x4);
  b.steps(5);
  b.expect((b.read(ring_reg(2, RingStatus)) & 0x4) == 0x4, "reset ended with a record write in flight");
  b.expect(b.read(ring_reg(2, RingCplProd)) == 0, "CPL_PROD moved during the reset");
  b.wait_idle();
  b.steps(5);
  b.expect(b.read(ring_reg(2, RingCplProd)) == 0, "late response moved CPL_PROD");
  b.expect((b.read(ring_reg(2, RingStatus)) & 0x4) == 0, "reset did not end");
}

static void test_halt_and_reset(Bench &b) {
  b.job_length = 200;
  b.quiet_from = 10;
  b.quiet_to = 190;
  b.setup_ring(1, 2, 0);
  b.write(RegIrqErrEn, 1 << 1);
  b.cpl_errors.insert(Bench::cpl_base(1));
  b.post(1, 4);
  b.wait_for([&] { return (b.read(RegIrqErr) & 2) != 0; });
  b.expect((b.top->kill_o >> 1 & 1) == 1, "kill_o for a halted ring");
  b.write(ring_reg(1, RingCtrl), 0x3);
  b.expect(b.read(ring_reg(1, RingCtrl)) == 0x1, "abort accepted while halted");
  b.write(ring_reg(1, RingCtrl), 0x0);
  b.write(ring_reg(1, RingCtrl), 0x1);
  b.expect(b.read(ring_reg(1, RingCtrl)) == 0x0, "ENABLE set while halted");
  b.wait_idle();
  b.steps(10);
  b.expect(records_of(b, 1).size() == 1, "records written after the halt");
  b.expect(b.jobs.size() <= 2, "halted ring kept running jobs");
  b.write(ring_reg(1, RingCtrl), 0x4);
  b.wait_idle();
  b.steps(5);
  b.expect(b.read(ring_reg(1, RingStatus)) == 0, "ring reset did not clear the halt");
  b.expect(b.read(RegIrqErr) == 0 && !b.top->irq_o, "IRQ_ERR not cleared by the reset");
}

// The first flush record fails while the writer would take the next ones.
static void test_halt_during_abort(Bench &b) {
  b.cpl_latency = 30;
  b.setup_ring(8, 2, 0, false);
  b.write(RegIrqErrEn, 1 << 8);
  b.cpl_errors.insert(Bench::cpl_base(8));
  b.post(8, 3);
  b.write(ring_reg(8, RingCtrl), 0x2);
  b.wait_idle();
  b.steps(20);
  b.expect(records_of(b, 8).size() == 1, "%zu records written, the failing one expected alone",
           records_of(b, 8).size());
  uint32_t status = b.read(ring_reg(8, RingStatus));
  b.expect((status & 0xFF0F) == 0x0208, "STATUS 0x%x after the failed flush record", status);
  b.expect(b.read(ring_reg(8, RingCplProd)) == 0, "CPL_PROD moved for the failed record");
  b.expect(b.read(RegIrqErr) == 1u << 8, "IRQ_ERR after the failed flush record");
  b.expect(b.jobs.empty(), "a job ran on the aborted ring");

  // a ring reset recovers the ring at index 0
  b.write(ring_reg(8, RingCtrl), 0x4);
  b.wait_idle();
  b.expect(b.read(ring_reg(8, RingStatus)) == 0, "STATUS after the ring reset");
  b.cpl_errors.clear();
  b.cpls.clear();
  b.prod[8] = 0;
  b.write(ring_reg(8, RingCtrl), 0x1);
  b.post(8, 2);
  b.wait_idle();
  b.check_cpls(8, 0, 2);
}

static void test_abort_reset_meet(Bench &b) {
  b.setup_ring(12, 2, 0);
  b.write(RegCtrl, 1);
  b.post(12, 2);
  b.write(ring_reg(12, RingCtrl), 0x6);
  b.expect((b.read(ring_reg(12, RingStatus)) & 0x6) == 0x4 || b.read(ring_reg(12, RingProd)) == 0,
           "both bits must start the reset only");
  b.wait_idle();
  b.post(12, 2);
  b.write(ring_reg(12, RingCtrl), 0x2);
  b.expect((b.read(ring_reg(12, RingStatus)) & 0x2) == 0x2, "abort did not start");
  b.write(ring_reg(12, RingCtrl), 0x4);
  b.expect((b.read(ring_reg(12, RingStatus)) & 0x2) == 0, "reset did not end the abort");
  b.write(RegCtrl, 0);
  b.wait_idle();
  b.steps(5);
  b.expect(b.cpls.empty(), "records written for a ring reset during its abort");
  b.expect(b.read(ring_reg(12, RingStatus)) == 0, "ring state after reset");
}

// Random doorbells, aborts, ring resets, enables, record write errors and
// consumption on four rings. Every record must carry the next index of its
// ring since the ring's last reset, and everything must drain at the end.
static void test_control_stress(Bench &b) {
  const unsigned rings[] = {0, 5, 10, 15};
  unsigned next[16] = {};
  size_t seen = 0;
  b.ready_pct = 70;
  b.fetch_latency = 9;
  b.cpl_latency = 11;
  for (unsigned r : rings) b.setup_ring(r, 2, unsigned(b.rng() % 3));

  auto check_new_records = [&] {
    for (; seen < b.cpls.size(); seen++) {
      const CplLog &c = b.cpls[seen];
      b.expect(c.index == (next[c.ring] & 0xFFFF), "ring %u record %u, expected %u", c.ring,
               c.index, next[c.ring]);
      next[c.ring] = c.index + 1;
    }
  };

  for (unsigned round = 0; round < 150; round++) {
    unsigned r = rings[b.rng() % 4];
    unsigned action = unsigned(b.rng() % 100);
    b.job_length = 5 + unsigned(b.rng() % 60);
    b.quiet_from = 2;
    b.quiet_to = b.job_length - 2;
    if (action < 45) {
      uint32_t cons = b.read(ring_reg(r, RingCons));
      uint32_t room = 4 - ((b.prod[r] - cons) & 0xFFFF);
      if (room && room <= 4) b.post(r, 1 + unsigned(b.rng() % room));
    } else if (action < 55) {
      b.write(ring_reg(r, RingCtrl), 0x2);
    } else if (action < 62) {
      b.write(ring_reg(r, RingCtrl), 0x4);
      // the reset may take a while, software waits for it
      b.wait_for([&] { return (b.read(ring_reg(r, RingCtrl)) & 0x4) == 0; }, 20000);
      check_new_records();
      next[r] = 0;
      b.prod[r] = 0;
      b.cpl_errors.erase(Bench::cpl_base(r) + 16 * (b.rng() % 4));
    } else if (action < 80) {
      b.write(ring_reg(r, RingCtrl), 0x1);
    } else if (action < 83) {
      b.cpl_errors.insert(Bench::cpl_base(r) + 16 * (b.rng() % 4));
    } else {
      b.steps(unsigned(b.rng() % 100));
    }
    check_new_records();
    for (unsigned q : rings) {
      if (b.read(ring_reg(q, RingStatus)) & 0x4) continue;
      uint32_t cpl_prod = b.read(ring_reg(q, RingCplProd));
      if (b.chance(60)) b.write(ring_reg(q, RingCplCons), cpl_prod);
    }
  }

  // drain: reset every ring and wait for the block to empty
  b.cpl_errors.clear();
  for (unsigned r : rings) b.write(ring_reg(r, RingCtrl), 0x4);
  for (unsigned r : rings)
    b.wait_for([&] { return (b.read(ring_reg(r, RingCtrl)) & 0x4) == 0; }, 20000);
  b.wait_idle();
  check_new_records();
  b.expect((b.read(RegStatus) & 1) == 1, "block not idle after the drain");
  b.expect(b.top->kill_o == 0, "kill_o left set");
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  struct Case {
    const char *name;
    void (*run)(Bench &);
    bool reset;
  };
  const Case cases[] = {
      {"reset_values", test_reset_values, true},
      {"first_cycle_access", test_first_cycle, false},
      {"write_channels", test_write_channels, true},
      {"one_ring", test_one_ring, true},
      {"completion_full", test_completion_full, true},
      {"wrr_order", test_wrr, true},
      {"wrr_late_join", test_wrr_late, true},
      {"prefetch_rule", test_prefetch, true},
      {"coalesce_count", test_coalesce_count, true},
      {"coalesce_lowered", test_coalesce_lowered, true},
      {"coalesce_timeout", test_coalesce_timeout, true},
      {"desc_error", test_desc_error, true},
      {"cpl_write_error", test_cpl_error, true},
      {"doorbell_rule", test_doorbell_rule, true},
      {"key_window", test_key_window, true},
      {"key_write_during_commit", test_key_write_during_commit, true},
      {"key_metadata", test_key_metadata, true},
      {"quiesce", test_quiesce, true},
      {"random_stress", test_stress, true},
      {"abort_full_cpl_ring", test_abort_full_ring, true},
      {"abort_running_job", test_abort_running, true},
      {"abort_under_quiesce", test_abort_quiesce, true},
      {"quiesce_flush_wait", test_quiesce_flush_wait, true},
      {"quiesce_flush_edges", test_quiesce_flush_edges, true},
      {"abort_fetch_in_flight", test_abort_fetch_in_flight, true},
      {"ring_reset", test_ring_reset, true},
      {"ring_reset_late_cpl_response", test_reset_late_response, true},
      {"halt_then_ring_reset", test_halt_and_reset, true},
      {"halt_during_abort", test_halt_during_abort, true},
      {"abort_reset_meet", test_abort_reset_meet, true},
      {"control_stress", test_control_stress, true},
  };

  lzp_tb::Tally tally;
  for (const Case &c : cases) {
    Bench b(argc, argv);
    if (c.reset) b.reset();
    c.run(b);
    if (b.failures.empty()) {
      tally.pass();
      printf("PASS %s (%llu cycles)\n", c.name, (unsigned long long)b.clock.cycle());
    } else {
      tally.fail();
      printf("FAIL %s\n", c.name);
      for (auto &f : b.failures) printf("  %s\n", f.c_str());
    }
    b.top->final();
  }
  return tally.finish("host");
}
