// =============================================================================
// axi_memory.h : AXI4 memory model for the unit testbenches
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

struct AxiBurst {
  unsigned id;
  uint64_t addr;
  unsigned len;
  unsigned beat;
  uint64_t ready_at;
};

struct AxiWriteBeat {
  uint8_t data[16];
  uint16_t strb;
  bool last;
};

struct AxiB {
  unsigned id;
  unsigned resp;
  uint64_t ready_at;
};

struct AxiSettings {
  unsigned min_latency = 1;
  unsigned max_latency = 10;
  unsigned ar_ready_pct = 100;
  unsigned aw_ready_pct = 100;
  unsigned w_ready_pct = 100;
  unsigned r_valid_pct = 100;
  unsigned b_valid_pct = 100;
  bool interleave = false;
};

class AxiMemory {
 public:
  AxiSettings set;
  std::mt19937_64 *rng = nullptr;
  std::map<uint64_t, uint8_t> bytes;
  std::map<uint64_t, unsigned> error_pages;  // 4 KiB page -> resp
  std::vector<std::string> errors;
  uint64_t now = 0;
  unsigned reads_open = 0;
  unsigned reads_max = 0;
  unsigned writes_open = 0;
  unsigned writes_max = 0;
  unsigned cpl_open = 0;
  unsigned cpl_max = 0;
  unsigned ar_count = 0;
  unsigned aw_count = 0;
  std::vector<AxiBurst> ar_log;
  std::vector<AxiBurst> aw_log;

  // presented outputs
  bool r_valid = false;
  unsigned r_id = 0;
  uint8_t r_data[16];
  unsigned r_resp = 0;
  bool r_last = false;
  bool b_valid = false;
  unsigned b_id = 0;
  unsigned b_resp = 0;
  bool ar_ready = false;
  bool aw_ready = false;
  bool w_ready = false;

  static uint8_t pattern(uint64_t addr) {
    uint64_t x = addr * 0x9E3779B97F4A7C15ull;
    x ^= x >> 29;
    return uint8_t(x ^ (x >> 17));
  }

  uint8_t read(uint64_t addr) const {
    auto it = bytes.find(addr);
    return it == bytes.end() ? pattern(addr) : it->second;
  }

  void write(uint64_t addr, uint8_t value) { bytes[addr] = value; }

  unsigned resp_of(uint64_t addr) const {
    auto it = error_pages.find(addr >> 12);
    return it == error_pages.end() ? 0 : it->second;
  }

  bool chance(unsigned pct) { return (*rng)() % 100 < pct; }

  unsigned latency() {
    return set.min_latency + unsigned((*rng)() % (set.max_latency - set.min_latency + 1));
  }

  void reset() {
    for (auto &q : rq) q.clear();
    for (auto &q : bq) q.clear();
    awq.clear();
    wq.clear();
    r_valid = b_valid = false;
    reads_open = 0;
    aw_beat = 0;
  }

  bool idle() const {
    for (auto &q : rq)
      if (!q.empty()) return false;
    for (auto &q : bq)
      if (!q.empty()) return false;
    return awq.empty() && wq.empty() && !r_valid && !b_valid;
  }

  // called before the clock edge with the DUT's outputs settled
  void drive() {
    ar_ready = chance(set.ar_ready_pct);
    aw_ready = chance(set.aw_ready_pct);
    w_ready = chance(set.w_ready_pct);
    if (!r_valid) pick_r();
    if (!b_valid) pick_b();
  }

  void on_ar(unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned burst,
             unsigned cache, unsigned prot) {
    check_burst("AR", addr, len, size, burst);
    check_attributes("AR", id, cache, prot, 0, 1);
    AxiBurst b{id, addr, len, 0, now + latency()};
    rq[id & 15].push_back(b);
    ar_log.push_back(b);
    ar_count++;
    reads_open++;
    if (reads_open > reads_max) reads_max = reads_open;
  }

  void on_r_fire() {
    auto &q = rq[r_id];
    AxiBurst &b = q.front();
    b.beat++;
    if (b.beat > b.len) {
      q.pop_front();
      reads_open--;
    }
    r_valid = false;
  }

  void on_aw(unsigned id, uint64_t addr, unsigned len, unsigned size, unsigned burst,
             unsigned cache, unsigned prot) {
    check_burst("AW", addr, len, size, burst);
    check_attributes("AW", id, cache, prot, 2, 3);
    writes_open++;
    if (writes_open > writes_max) writes_max = writes_open;
    if (id == 3) {
      cpl_open++;
      if (cpl_open > cpl_max) cpl_max = cpl_open;
    }
    AxiBurst b{id, addr, len, 0, 0};
    awq.push_back(b);
    aw_log.push_back(b);
    aw_count++;
    apply_writes();
  }

  void on_w(const uint8_t *data, uint16_t strb, bool last) {
    AxiWriteBeat w;
    for (int i = 0; i < 16; i++) w.data[i] = data[i];
    w.strb = strb;
    w.last = last;
    wq.push_back(w);
    apply_writes();
  }

  void on_b_fire() {
    writes_open--;
    if (b_id == 3) cpl_open--;
    bq[b_id].pop_front();
    b_valid = false;
  }

 private:
  std::deque<AxiBurst> rq[16];
  std::deque<AxiB> bq[16];
  std::deque<AxiBurst> awq;
  std::deque<AxiWriteBeat> wq;
  unsigned aw_beat = 0;
  unsigned b_worst = 0;

  void check_burst(const char *ch, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    if (size != 4) errors.push_back(std::string(ch) + " size not 16 bytes");
    if (burst != 1) errors.push_back(std::string(ch) + " burst not INCR");
    if (addr & 15) errors.push_back(std::string(ch) + " address not beat aligned");
    if ((addr & 0xFFF) + 16ull * (len + 1) > 4096)
      errors.push_back(std::string(ch) + " burst crosses 4 KiB");
  }

  void check_attributes(const char *ch, unsigned id, unsigned cache, unsigned prot, unsigned lo,
                        unsigned hi) {
    if (cache != 2) errors.push_back(std::string(ch) + " cache not 4'b0010");
    if (prot != 0) errors.push_back(std::string(ch) + " prot not 3'b000");
    if (id < lo || id > hi) errors.push_back(std::string(ch) + " uses an ID outside its class");
  }

  void pick_r() {
    std::vector<unsigned> ready;
    for (unsigned id = 0; id < 16; id++)
      if (!rq[id].empty() && rq[id].front().ready_at <= now) ready.push_back(id);
    if (ready.empty() || !chance(set.r_valid_pct)) return;
    unsigned id = ready[(*rng)() % ready.size()];
    if (!set.interleave) {
      // finish a started burst before switching IDs
      for (unsigned k : ready)
        if (rq[k].front().beat != 0) id = k;
    }
    const AxiBurst &b = rq[id].front();
    uint64_t base = b.addr + 16ull * b.beat;
    r_valid = true;
    r_id = id;
    r_resp = resp_of(base);
    for (int i = 0; i < 16; i++) r_data[i] = read(base + i);
    r_last = (b.beat == b.len);
  }

  void pick_b() {
    std::vector<unsigned> ready;
    for (unsigned id = 0; id < 16; id++)
      if (!bq[id].empty() && bq[id].front().ready_at <= now) ready.push_back(id);
    if (ready.empty() || !chance(set.b_valid_pct)) return;
    unsigned id = ready[(*rng)() % ready.size()];
    b_valid = true;
    b_id = id;
    b_resp = bq[id].front().resp;
  }

  void apply_writes() {
    while (!awq.empty() && !wq.empty()) {
      AxiBurst &a = awq.front();
      AxiWriteBeat &w = wq.front();
      uint64_t base = a.addr + 16ull * aw_beat;
      unsigned resp = resp_of(base);
      if (resp == 0) {
        for (int i = 0; i < 16; i++)
          if (w.strb >> i & 1) write(base + i, w.data[i]);
      }
      if (resp > a.beat) a.beat = resp;  // beat field keeps the worst response
      bool last = (aw_beat == a.len);
      if (w.last != last) errors.push_back("W last does not match AW length");
      wq.pop_front();
      aw_beat++;
      if (last) {
        bq[a.id & 15].push_back(AxiB{a.id, a.beat, now + latency()});
        awq.pop_front();
        aw_beat = 0;
      }
    }
  }
};
