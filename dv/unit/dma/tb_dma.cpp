// =============================================================================
// tb_dma.cpp : lzp_dma unit testbench
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vlzp_dma_tb.h"
#include "axi_memory.h"
#include "lzp_harness.h"
#include "verilated.h"

using lzp_tb::get_bytes;
using lzp_tb::put_bytes;

// ============================================================================
// Sequencer requests and expectations
// ============================================================================

enum { OpLoad = 0, OpStore = 1, OpLongLoad = 2, OpLongStore = 3 };
enum { IdDesc = 0, IdLoad = 1, IdStore = 2, IdCpl = 3 };
enum { FlagZero = 0, FlagError = 3 };

struct JobRequest {
  unsigned op = OpLoad;
  unsigned dst = 0;
  unsigned kind = 0;
  unsigned element = 0;
  unsigned pointer = 0;
  bool big = false;
  bool secret = false;
  uint64_t ptr = 0;
  unsigned field_bytes = 32;
  unsigned scalar_bytes = 32;
  uint8_t value[72] = {};
  unsigned region = 0;
  bool exp_len = false;
  unsigned mod_bits = 0;
  unsigned exp_bits = 0;
  // long transfer lengths set by the sequencer, and tagged key loads
  bool seq_len = false;
  unsigned xfer_bytes = 0;
  unsigned xfer_offset = 0;
  bool le = false;
  bool key = false;
  bool other_flag = false;  // the byte-order flag of the other direction
};

static bool is_long(const JobRequest &r) { return r.op == OpLongLoad || r.op == OpLongStore; }
static bool is_store(const JobRequest &r) { return r.op == OpStore || r.op == OpLongStore; }

// ============================================================================
// bnmem transfer port
// ============================================================================

typedef std::array<uint8_t, 32> Word;

struct BnWrite {
  unsigned addr;
  Word data;
  bool secret;
};

// The port grants at random, and a read answers in the cycle after its grant
// with the word and tag as they were when it was granted.
struct BnMemory {
  Word words[512];
  bool tags[512];
  unsigned grant_pct = 100;
  bool ready = false;
  bool rsp_valid = false;
  bool rsp_secret = false;
  Word rsp_data{};
  std::map<unsigned, unsigned> reads;  // reads of each word by the store in progress

  void fill(std::mt19937_64 &rng) {
    for (unsigned a = 0; a < 512; a++) {
      for (auto &byte : words[a]) byte = uint8_t(rng());
      tags[a] = false;
    }
  }
};

struct JobExpect {
  unsigned dst;
  bool wen;
  bool error;
  uint8_t data[72];
};

struct FetchRequest {
  unsigned ring;
  uint64_t addr;
};

struct CplRequest {
  unsigned ring;
  uint64_t addr;
  uint8_t record[16];
};

struct Burst {
  unsigned id;
  uint64_t addr;
  unsigned len;
  int lookup = -1;  // tag lookup that must answer first, for a long store
};

// tag lookup of one long store
struct SpanExpect {
  unsigned addr;
  unsigned words;
};

// bursts of one transfer, split where it would cross a 4 KiB boundary
static std::vector<Burst> bursts_of(unsigned id, uint64_t addr, unsigned len) {
  unsigned used = len ? len : 1;
  uint64_t first = addr & ~15ull;
  unsigned beats = unsigned((addr + used - first + 15) / 16);
  unsigned in_page = unsigned(((first | 0xFFF) + 1 - first) / 16);
  if (beats > in_page)
    return {Burst{id, first, in_page - 1}, Burst{id, (first | 0xFFF) + 1, beats - in_page - 1}};
  return {Burst{id, first, beats - 1}};
}

struct AwSeen {
  unsigned id;
  uint64_t addr;
  unsigned len;
  unsigned beat;
};

struct WSeen {
  uint8_t data[16];
  unsigned strb;
  bool last;
  bool after;  // first presented while the results were withdrawn
  bool taken_after;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vlzp_dma_tb> top;
  lzp_tb::Clock<Vlzp_dma_tb> clock;
  std::mt19937_64 rng;
  AxiMemory mem;
  std::map<uint64_t, uint8_t> shadow;  // expected contents of written bytes
  std::vector<std::string> failures;

  std::deque<JobRequest> job_queue;
  std::deque<JobExpect> job_expect;
  std::deque<FetchRequest> fetch_queue;
  std::deque<FetchRequest> fetch_expect;
  std::deque<CplRequest> cpl_queue;
  std::deque<CplRequest> cpl_expect;
  unsigned req_valid_pct = 100;
  unsigned rsp_ready_pct = 100;
  unsigned fetch_valid_pct = 100;
  unsigned cpl_valid_pct = 100;
  bool job_active = true;
  unsigned job_ring = 0;
  bool req_valid = false;
  bool fetch_valid = false;
  bool cpl_valid = false;
  bool rsp_ready = false;
  unsigned refused_pulses = 0;
  unsigned bus_error_seen = 0;
  std::vector<unsigned> ring_busy_seen;
  std::vector<unsigned> ar_ids;

  // Withdrawn results. The condition is tested at every edge with the
  // values of the cycle before it, and withdraw_i rises after that edge.
  bool withdraw = false;
  std::function<bool()> withdraw_when;
  bool track_beats = false;
  std::map<uint64_t, uint8_t> pending;  // store bytes whose beat is not yet sent
  std::deque<AwSeen> aw_seen;
  std::deque<WSeen> w_seen;
  bool w_open = false;
  WSeen w_now{};
  unsigned w_fired = 0;
  unsigned store_beats = 0;
  unsigned store_bursts = 0;
  unsigned blank_beats = 0;
  unsigned held_over = 0;
  unsigned record_beats = 0;
  unsigned expect_store_beats = 0;
  unsigned expect_store_bursts = 0;

  // W beat number stall_beat is held for stall_left cycles of presentation
  unsigned stall_beat = ~0u;
  unsigned stall_left = 0;

  // long transfers
  BnMemory bn;
  Word bn_image[512];               // expected bnmem contents
  std::deque<BnWrite> bn_expect;    // expected bnmem writes, in order
  bool check_bursts = false;
  std::deque<Burst> ar_expect;
  std::deque<Burst> aw_expect;
  std::map<uint64_t, bool> strobe_expect;  // bytes a store beat must strobe
  std::set<uint64_t> long_beats;           // beat addresses of long stores
  bool idle_watch = false;
  unsigned bn_writes = 0;
  unsigned bn_reads = 0;
  unsigned key_words = 0;                // words written by key loads
  std::map<unsigned, bool> tag_pending;  // tag of a word that a load has still to write

  // Tag lookups answer after span_latency cycles, or after 1 or 2 at random
  // when it is 0, with the tags as they were in the cycle of the request.
  // The secret input carries noise while no answer is due. Both draw from a
  // generator of their own, which leaves the other stimulus as it was.
  std::mt19937_64 span_rng;
  unsigned span_latency = 0;
  std::deque<SpanExpect> span_expect;
  bool span_pending = false;
  uint64_t span_due = 0;
  bool span_due_secret = false;
  SpanExpect span_held{};
  bool span_rsp_valid = false;
  bool span_rsp_secret = false;
  unsigned lookups = 0;
  unsigned lookups_answered = 0;
  unsigned long_stores = 0;
  std::set<unsigned> tag_on_answer;  // words tagged in the cycle the next lookup answers

  // words of the long store in progress, each to be read once unless refused
  bool store_open = false;
  SpanExpect store_area{};
  bool store_refused = false;

  // write limit and the cycles of the AW and B handshakes
  unsigned write_limit = 0;
  std::vector<uint64_t> aw_cycles;
  std::vector<uint64_t> b_cycles;
  unsigned writes_before_b = 0;  // peak of outstanding writes before the first response

  // the plusargs reach the context before the model takes its initial values
  Bench(int argc, char **argv, uint64_t seed)
      : ctx(with_args(argc, argv)),
        top(new Vlzp_dma_tb(ctx.get())),
        clock(top.get()),
        rng(seed),
        span_rng(seed ^ 0x5350414Eull) {
    mem.rng = &rng;
    ring_busy_seen.assign(16, 0);
    top->eval();
    write_limit = top->write_limit_o;
  }

  static VerilatedContext *with_args(int argc, char **argv) {
    VerilatedContext *context = new VerilatedContext;
    context->commandArgs(argc, argv);
    return context;
  }

  void fail(const std::string &msg) {
    if (failures.size() < 20) failures.push_back(msg);
  }

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  void reset() {
    mem.reset();
    job_queue.clear();
    job_expect.clear();
    fetch_queue.clear();
    fetch_expect.clear();
    cpl_queue.clear();
    cpl_expect.clear();
    req_valid = fetch_valid = cpl_valid = false;
    apply_inputs();
    clock.reset(4);
  }

  // --------------------------------------------------------------------------
  // Input drive
  // --------------------------------------------------------------------------

  void apply_inputs() {
    top->ar_ready_i = mem.ar_ready;
    top->aw_ready_i = mem.aw_ready;
    top->w_ready_i = mem.w_ready;
    top->r_valid_i = mem.r_valid;
    top->r_id_i = mem.r_id;
    put_bytes(top->r_data_i, mem.r_data, 16);
    top->r_resp_i = mem.r_resp;
    top->r_last_i = mem.r_last;
    top->b_valid_i = mem.b_valid;
    top->b_id_i = mem.b_id;
    top->b_resp_i = mem.b_resp;

    top->job_active_i = job_active;
    top->job_ring_i = job_ring;
    top->withdraw_i = withdraw;
    top->req_valid_i = req_valid;
    if (!job_queue.empty()) {
      const JobRequest &r = job_queue.front();
      top->req_op_i = r.op;
      top->req_dst_i = r.dst;
      top->req_imm_i = is_long(r) ? (r.seq_len << 11) | (r.key << 10) | (r.exp_len << 9) |
                                        (r.region << 3) | r.pointer
                                  : (r.kind << 7) | (r.element << 3) | r.pointer;
      top->req_b_i = (r.le << 22) | ((r.xfer_offset & 0xFFF) << 10) | (r.xfer_bytes & 0x3FF);
      top->desc_lengths_i = (r.exp_bits << 16) | r.mod_bits;
      top->req_a_secret_i = r.secret;
      put_bytes(top->req_a_i, r.value, 72);
      top->ptr0_i = top->ptr1_i = top->ptr2_i = top->ptr3_i = 0;
      top->ptr4_i = top->ptr5_i = 0;
      uint64_t *ptrs[6] = {&top->ptr0_i, &top->ptr1_i, &top->ptr2_i,
                           &top->ptr3_i, &top->ptr4_i, &top->ptr5_i};
      *ptrs[r.pointer] = r.ptr;
      top->desc_flags_i = (r.big ? (is_store(r) ? 0x4 : 0x2) : 0) |
                          (r.other_flag ? (is_store(r) ? 0x2 : 0x4) : 0);
      top->field_bytes_i = r.field_bytes;
      top->scalar_bytes_i = r.scalar_bytes;
    }
    top->rsp_ready_i = rsp_ready;

    top->bn_ready_i = bn.ready;
    top->bn_rsp_valid_i = bn.rsp_valid;
    top->bn_rsp_secret_i = bn.rsp_secret;
    put_bytes(top->bn_rsp_data_i, bn.rsp_data.data(), 32);
    top->span_rsp_valid_i = span_rsp_valid;
    top->span_secret_i = span_rsp_secret;

    top->fetch_valid_i = fetch_valid;
    if (!fetch_queue.empty()) {
      top->fetch_ring_i = fetch_queue.front().ring;
      top->fetch_addr_i = fetch_queue.front().addr;
    }
    top->cplw_valid_i = cpl_valid;
    if (!cpl_queue.empty()) {
      top->cplw_ring_i = cpl_queue.front().ring;
      top->cplw_addr_i = cpl_queue.front().addr;
      put_bytes(top->cplw_record_i, cpl_queue.front().record, 16);
    }
  }

  bool chance(unsigned pct) { return rng() % 100 < pct; }

  // --------------------------------------------------------------------------
  // One clock cycle
  // --------------------------------------------------------------------------

  void step() {
    mem.now = clock.cycle();
    mem.drive();
    if (w_fired == stall_beat && stall_left > 0) mem.w_ready = false;
    if (!req_valid && !job_queue.empty() && chance(req_valid_pct)) req_valid = true;
    if (!fetch_valid && !fetch_queue.empty() && chance(fetch_valid_pct)) fetch_valid = true;
    if (!cpl_valid && !cpl_queue.empty() && chance(cpl_valid_pct)) cpl_valid = true;
    rsp_ready = chance(rsp_ready_pct);
    bn.ready = bn.grant_pct >= 100 || chance(bn.grant_pct);
    span_rsp_valid = span_pending && clock.cycle() == span_due;
    span_rsp_secret = span_rsp_valid ? span_due_secret : (span_rng() & 1) != 0;
    apply_inputs();
    clock.eval();
    sample();
    clock.tick();
  }

  void sample() {
    bool raise = !withdraw && withdraw_when && withdraw_when();

    // AXI channels
    if (top->ar_valid_o && top->ar_ready_i) {
      mem.on_ar(top->ar_id_o, top->ar_addr_o, top->ar_len_o, top->ar_size_o, top->ar_burst_o,
                top->ar_cache_o, top->ar_prot_o);
      ar_ids.push_back(top->ar_id_o);
      if (mem.reads_open > 8) fail("more than 8 reads in flight");
      if (check_bursts && top->ar_id_o == IdLoad)
        expect_burst(ar_expect, "AR", top->ar_id_o, top->ar_addr_o, top->ar_len_o);
    }
    if (top->r_valid_i && top->r_ready_o) mem.on_r_fire();
    if (top->aw_valid_o && top->aw_ready_i) {
      mem.on_aw(top->aw_id_o, top->aw_addr_o, top->aw_len_o, top->aw_size_o, top->aw_burst_o,
                top->aw_cache_o, top->aw_prot_o);
      aw_seen.push_back(AwSeen{top->aw_id_o, top->aw_addr_o, top->aw_len_o, 0});
      aw_cycles.push_back(clock.cycle());
      if (top->aw_id_o == IdStore) store_bursts++;
      if (check_bursts && top->aw_id_o == IdStore) {
        Burst e = expect_burst(aw_expect, "AW", top->aw_id_o, top->aw_addr_o, top->aw_len_o);
        if (e.lookup >= 0 && lookups_answered <= unsigned(e.lookup)) {
          char buf[120];
          snprintf(buf, sizeof buf, "long store burst at 0x%llx on AW before its tag lookup answered",
                   (unsigned long long)top->aw_addr_o);
          fail(buf);
        }
      }
    }
    watch_w();
    if (top->w_valid_o && top->w_ready_i) {
      uint8_t data[16];
      get_bytes(top->w_data_o, data, 16);
      mem.on_w(data, top->w_strb_o, top->w_last_o);
    }
    pair_beats();
    if (top->b_valid_i && top->b_ready_o) {
      mem.on_b_fire();
      b_cycles.push_back(clock.cycle());
    }
    if (b_cycles.empty() && mem.writes_open > writes_before_b) writes_before_b = mem.writes_open;
    if (mem.writes_open > write_limit) {
      char buf[80];
      snprintf(buf, sizeof buf, "more than %u writes outstanding", write_limit);
      fail(buf);
    }
    if (mem.cpl_open > 1) fail("more than one completion write outstanding");

    // sequencer port
    if (top->req_valid_i && top->req_ready_o) {
      accept_job(job_queue.front());
      job_queue.pop_front();
      req_valid = false;
    }
    if (top->rsp_valid_o && top->rsp_ready_i) check_rsp();
    sample_span();
    sample_bn();
    if (idle_watch && top->job_idle_o && !(top->req_valid_i && top->req_ready_o) &&
        (!job_expect.empty() || mem.reads_open != 0 || mem.writes_open != 0)) {
      char buf[120];
      snprintf(buf, sizeof buf, "job_idle_o high at cycle %llu with %zu responses, %u reads, %u writes due",
               (unsigned long long)clock.cycle(), job_expect.size(), mem.reads_open, mem.writes_open);
      fail(buf);
    }
    if (top->store_refused_o) refused_pulses++;
    if (top->bus_error_o) bus_error_seen++;
    for (unsigned r = 0; r < 16; r++)
      if (top->ring_busy_o >> r & 1) ring_busy_seen[r]++;

    // descriptor fetch port
    if (top->fetch_valid_i && top->fetch_ready_o) {
      fetch_expect.push_back(fetch_queue.front());
      fetch_queue.pop_front();
      fetch_valid = false;
    }
    if (top->fetch_rsp_valid_o) check_fetch();

    // completion writes
    if (top->cplw_valid_i && top->cplw_ready_o) {
      const CplRequest &c = cpl_queue.front();
      if (mem.resp_of(c.addr) == 0)
        for (int i = 0; i < 16; i++) shadow[(c.addr & ~15ull) + i] = c.record[i];
      cpl_expect.push_back(c);
      cpl_queue.pop_front();
      cpl_valid = false;
    }
    if (top->cplw_rsp_valid_o) check_cpl();

    for (auto &e : mem.errors) fail("AXI: " + e);
    mem.errors.clear();

    if (raise) withdraw = true;
  }

  Burst expect_burst(std::deque<Burst> &q, const char *ch, unsigned id, uint64_t addr,
                     unsigned len) {
    char buf[160];
    if (q.empty()) {
      snprintf(buf, sizeof buf, "%s burst at 0x%llx with none expected", ch,
               (unsigned long long)addr);
      fail(buf);
      return Burst{id, addr, len, -1};
    }
    Burst e = q.front();
    q.pop_front();
    if (e.id != id || e.addr != addr || e.len != len) {
      snprintf(buf, sizeof buf, "%s burst ID %u at 0x%llx len %u, expected ID %u at 0x%llx len %u",
               ch, id, (unsigned long long)addr, len, e.id, (unsigned long long)e.addr, e.len);
      fail(buf);
    }
    return e;
  }

  // --------------------------------------------------------------------------
  // bnmem tag lookup
  // --------------------------------------------------------------------------

  // One lookup per long store, after the loads ahead of it have written
  // bnmem, with the area held until the answer.
  void sample_span() {
    char buf[160];
    if (top->span_rsp_valid_i) {
      span_pending = false;
      lookups_answered++;
      for (unsigned a : tag_on_answer) bn.tags[a] = true;
      tag_on_answer.clear();
    }
    if (!top->span_valid_o) {
      if (span_pending && (top->span_addr_o != span_held.addr || top->span_words_o != span_held.words))
        fail("lookup area changed before the answer");
      return;
    }
    lookups++;
    if (span_pending) fail("second tag lookup before the answer");
    if (!bn_expect.empty()) fail("tag lookup before the loads ahead of the store wrote bnmem");
    SpanExpect got{unsigned(top->span_addr_o), unsigned(top->span_words_o)};
    if (span_expect.empty()) {
      fail("tag lookup with no long store waiting");
    } else {
      SpanExpect e = span_expect.front();
      span_expect.pop_front();
      if (e.addr != got.addr || e.words != got.words) {
        snprintf(buf, sizeof buf, "tag lookup of %u words from %u, expected %u from %u", got.words,
                 got.addr, e.words, e.addr);
        fail(buf);
      }
    }
    bool secret = false;
    for (unsigned j = 0; j < got.words; j++) secret = secret || bn.tags[(got.addr + j) & 511];
    unsigned latency = span_latency ? span_latency : 1 + unsigned(span_rng() % 2);
    span_pending = true;
    span_due = clock.cycle() + latency;
    span_due_secret = secret;
    span_held = got;
  }

  // The store before the next one read each word of its area once, or none
  // when it was refused.
  void close_store_reads() {
    if (!store_open) return;
    store_open = false;
    for (auto &kv : bn.reads) {
      bool inside = !store_refused && ((kv.first - store_area.addr) & 511) < store_area.words;
      if (!inside || kv.second != 1) {
        char buf[120];
        snprintf(buf, sizeof buf, "long store read bnmem word %u %u times", kv.first, kv.second);
        fail(buf);
        break;
      }
    }
    if (!store_refused && bn.reads.size() != store_area.words) {
      char buf[120];
      snprintf(buf, sizeof buf, "long store read %zu of the %u words of its area", bn.reads.size(),
               store_area.words);
      fail(buf);
    }
    bn.reads.clear();
  }

  // --------------------------------------------------------------------------
  // bnmem transfer port
  // --------------------------------------------------------------------------

  void sample_bn() {
    bool answer = false;
    if (top->bn_valid_o && top->bn_ready_i) {
      unsigned addr = top->bn_addr_o;
      if (top->bn_write_o) {
        Word data;
        get_bytes(top->bn_data_o, data.data(), 32);
        bn_writes++;
        if (bn_expect.empty()) {
          fail("bnmem write with none expected");
        } else {
          BnWrite e = bn_expect.front();
          bn_expect.pop_front();
          char buf[120];
          if (e.addr != addr) {
            snprintf(buf, sizeof buf, "bnmem write to word %u, expected word %u", addr, e.addr);
            fail(buf);
          } else if (e.data != data) {
            snprintf(buf, sizeof buf, "bnmem word %u written with wrong data", addr);
            fail(buf);
          } else if (e.secret != bool(top->bn_secret_o)) {
            snprintf(buf, sizeof buf, "bnmem word %u written with tag %u, expected %u", addr,
                     unsigned(top->bn_secret_o), unsigned(e.secret));
            fail(buf);
          }
        }
        bn.words[addr] = data;
        bn.tags[addr] = top->bn_secret_o;
        bool more = false;
        for (const BnWrite &w : bn_expect) more = more || w.addr == addr;
        if (!more) tag_pending.erase(addr);
      } else {
        bn_reads++;
        answer = true;
        bn.rsp_data = bn.words[addr];
        bn.rsp_secret = bn.tags[addr];
        ++bn.reads[addr];
      }
    }
    bn.rsp_valid = answer;
  }

  void check_bn() {
    if (!bn_expect.empty()) fail("bnmem writes expected but never made");
    for (unsigned a = 0; a < 512; a++)
      if (bn.words[a] != bn_image[a]) {
        char buf[80];
        snprintf(buf, sizeof buf, "bnmem word %u differs from the reference", a);
        fail(buf);
        break;
      }
  }

  void fill_bn() {
    bn.fill(rng);
    for (unsigned a = 0; a < 512; a++) bn_image[a] = bn.words[a];
  }

  // --------------------------------------------------------------------------
  // W beats against their bursts
  // --------------------------------------------------------------------------

  // A presented beat may not change or drop before WREADY.
  void watch_w() {
    if (top->w_valid_o && w_fired == stall_beat && stall_left > 0) stall_left--;
    if (!top->w_valid_o) {
      if (w_open) fail("W beat dropped before WREADY");
      w_open = false;
      return;
    }
    WSeen now{};
    get_bytes(top->w_data_o, now.data, 16);
    now.strb = top->w_strb_o;
    now.last = top->w_last_o;
    if (w_open) {
      if (memcmp(now.data, w_now.data, 16) != 0 || now.strb != w_now.strb ||
          now.last != w_now.last)
        fail("W beat changed before WREADY");
    } else {
      now.after = withdraw;
      w_now = now;
      w_open = true;
    }
    if (top->w_ready_i) {
      w_now.taken_after = withdraw;
      w_seen.push_back(w_now);
      w_open = false;
      w_fired++;
    }
  }

  void pair_beats() {
    while (!w_seen.empty() && !aw_seen.empty()) {
      AwSeen &a = aw_seen.front();
      on_beat(a.id, a.addr + 16ull * a.beat, w_seen.front());
      w_seen.pop_front();
      if (++a.beat > a.len) aw_seen.pop_front();
    }
  }

  // Every store beat presented after the withdrawal carries no strobes and
  // no data. A record beat is always whole.
  void on_beat(unsigned id, uint64_t addr, const WSeen &w) {
    if (id == IdCpl) {
      record_beats++;
      if (w.strb != 0xFFFF) fail("completion record beat without every strobe");
      return;
    }
    store_beats++;
    bool zero = true;
    for (int i = 0; i < 16; i++) zero = zero && w.data[i] == 0;
    if (check_bursts) check_strobes(addr, w);
    if (w.after) {
      blank_beats++;
      if (w.strb != 0 || !zero) {
        char buf[120];
        snprintf(buf, sizeof buf, "store beat at 0x%llx presented after the withdrawal carries data",
                 (unsigned long long)addr);
        fail(buf);
      }
    } else if (w.taken_after) {
      held_over++;
    }
    if (!track_beats) return;
    for (uint64_t a = addr; a < addr + 16; a++) {
      auto it = pending.find(a);
      if (it == pending.end()) continue;
      if (!w.after) shadow[a] = it->second;
      pending.erase(it);
    }
  }

  // Strobes cover the result bytes and no others. A byte of a long store
  // without its strobe carries zero data.
  void check_strobes(uint64_t addr, const WSeen &w) {
    for (unsigned i = 0; i < 16; i++) {
      auto it = strobe_expect.find(addr + i);
      bool expect = it != strobe_expect.end() && !w.after;
      if (it != strobe_expect.end()) strobe_expect.erase(it);
      bool strobe = w.strb >> i & 1;
      char buf[120];
      if (strobe != expect) {
        snprintf(buf, sizeof buf, "WSTRB of byte 0x%llx is %u, expected %u",
                 (unsigned long long)(addr + i), unsigned(strobe), unsigned(expect));
        fail(buf);
      } else if (!strobe && w.data[i] != 0 && long_beats.count(addr)) {
        snprintf(buf, sizeof buf, "byte 0x%llx without its strobe carries data",
                 (unsigned long long)(addr + i));
        fail(buf);
      }
    }
  }

  // --------------------------------------------------------------------------
  // Reference behaviour of one request
  // --------------------------------------------------------------------------

  // the tag a word holds once the loads accepted so far have written it
  bool tag_of(unsigned addr) const {
    auto it = tag_pending.find(addr);
    return it != tag_pending.end() ? it->second : bn.tags[addr];
  }

  static unsigned long_length(const JobRequest &r) {
    unsigned bits = r.exp_len ? r.exp_bits : r.mod_bits;
    unsigned bytes = r.seq_len ? (r.xfer_bytes & 0x3FF) : (bits + 7) / 8;
    return bytes > 512 ? 512 : bytes == 0 ? 1 : bytes;
  }

  // A part set by the sequencer starts at its offset from the pointer, and
  // le makes it little-endian whatever the descriptor says.
  static uint64_t long_address(const JobRequest &r) {
    return r.ptr + (r.seq_len ? (r.xfer_offset & 0xFFF) : 0);
  }

  static bool long_big(const JobRequest &r) { return r.big && !(r.seq_len && r.le); }

  // A load writes every word of its area, in the order its bytes arrive.
  // A key load tags every word it writes.
  void accept_long_load(const JobRequest &r, JobExpect &e) {
    unsigned len = long_length(r);
    unsigned top_word = (len - 1) / 32;
    uint64_t ptr = long_address(r);
    bool big = long_big(r);
    std::vector<Word> words(top_word + 1, Word{});
    for (unsigned i = 0; i < len; i++)
      words[i / 32][i % 32] = mem.read(big ? ptr + len - 1 - i : ptr + i);
    for (unsigned m = 0; m <= top_word; m++) {
      unsigned index = big ? top_word - m : m;
      unsigned addr = (r.region * 8 + index) & 511;
      bn_expect.push_back(BnWrite{addr, words[index], r.key});
      bn_image[addr] = words[index];
      tag_pending[addr] = r.key;
      if (r.key) key_words++;
    }
    e.wen = false;
    e.error = span_error(ptr, len);
    if (check_bursts)
      for (const Burst &b : bursts_of(IdLoad, ptr, len)) ar_expect.push_back(b);
  }

  // The store reads bnmem after the loads before it, whose words the image
  // already holds. A word tagged only after the tag lookup leaves as zero
  // bytes.
  void accept_long_store(const JobRequest &r, JobExpect &e) {
    unsigned len = long_length(r);
    unsigned top_word = (len - 1) / 32;
    uint64_t ptr = long_address(r);
    bool big = long_big(r);
    bool tagged = false;
    for (unsigned j = 0; j <= top_word; j++) tagged = tagged || tag_of((r.region * 8 + j) & 511);
    close_store_reads();
    store_open = true;
    store_area = SpanExpect{(r.region * 8) & 511, top_word + 1};
    store_refused = tagged;
    span_expect.push_back(store_area);
    int lookup = int(long_stores++);
    e.wen = false;
    e.error = tagged;
    if (tagged) return;
    std::map<uint64_t, uint8_t> &bytes = track_beats ? pending : shadow;
    for (unsigned i = 0; i < len; i++) {
      unsigned addr = (r.region * 8 + i / 32) & 511;
      bool late = tag_on_answer.count(addr) != 0;
      uint64_t at = big ? ptr + len - 1 - i : ptr + i;
      if (mem.resp_of(at) == 0) bytes[at] = late ? 0 : bn_image[addr][i % 32];
      if (check_bursts) strobe_expect[at] = true;
      long_beats.insert(at & ~15ull);
    }
    std::vector<Burst> bursts = bursts_of(IdStore, ptr, len);
    for (Burst &b : bursts) {
      b.lookup = lookup;
      expect_store_beats += b.len + 1;
      if (check_bursts) aw_expect.push_back(b);
    }
    expect_store_bursts += unsigned(bursts.size());
  }

  static unsigned length_of(const JobRequest &r) {
    switch (r.kind) {
      case 0: return r.field_bytes > 72 ? 72 : r.field_bytes;
      case 1: return r.scalar_bytes > 72 ? 72 : r.scalar_bytes;
      case 2: return 72;
      default: return 16;
    }
  }

  static uint64_t address_of(const JobRequest &r) {
    unsigned len = length_of(r);
    switch (r.kind) {
      case 0:
      case 1: return r.ptr + uint64_t(r.element) * len;
      case 2: return r.ptr + 16 + 72ull * r.element;
      default: return r.ptr;
    }
  }

  bool span_error(uint64_t addr, unsigned len) {
    unsigned used = len ? len : 1;
    for (uint64_t a = addr & ~15ull; a < addr + used; a += 16)
      if (mem.resp_of(a)) return true;
    return false;
  }

  void accept_job(const JobRequest &r) {
    JobExpect e{};
    e.dst = r.dst;
    unsigned len = length_of(r);
    uint64_t addr = address_of(r);
    bool big = r.big && r.kind < 2;
    if (r.op == OpLongLoad) {
      accept_long_load(r, e);
    } else if (r.op == OpLongStore) {
      accept_long_store(r, e);
    } else if (r.op == OpLoad) {
      e.wen = true;
      e.error = span_error(addr, len);
      if (check_bursts)
        for (const Burst &b : bursts_of(IdLoad, addr, len)) ar_expect.push_back(b);
      for (unsigned i = 0; i < len; i++) {
        uint8_t b = mem.read(addr + i);
        e.data[big ? len - 1 - i : i] = b;
      }
    } else {
      e.wen = false;
      e.error = r.secret;
      std::map<uint64_t, uint8_t> &bytes = track_beats ? pending : shadow;
      if (!r.secret)
        for (unsigned i = 0; i < len; i++)
          if (mem.resp_of(addr + i) == 0) bytes[addr + i] = r.value[big ? len - 1 - i : i];
      if (!r.secret && check_bursts) {
        for (const Burst &b : bursts_of(IdStore, addr, len)) aw_expect.push_back(b);
        for (unsigned i = 0; i < len; i++) strobe_expect[addr + i] = true;
      }
      if (!r.secret) {
        uint64_t first = addr >> 4, last = (addr + (len ? len : 1) - 1) >> 4;
        expect_store_beats += unsigned(last - first + 1);
        expect_store_bursts += ((addr >> 12) != ((addr + (len ? len : 1) - 1) >> 12)) ? 2 : 1;
      }
    }
    job_expect.push_back(e);
  }

  void check_rsp() {
    if (job_expect.empty()) {
      fail("response with none expected");
      return;
    }
    JobExpect e = job_expect.front();
    job_expect.pop_front();
    uint8_t data[72];
    get_bytes(top->rsp_data_o, data, 72);
    bool error = top->rsp_flags_o >> FlagError & 1;
    if (top->rsp_dst_o != e.dst) fail("response dst mismatch");
    if (bool(top->rsp_wen_o) != e.wen) fail("response wen mismatch");
    if (top->rsp_secret_o) fail("response tagged secret");
    if (error != e.error) fail("response error flag mismatch");
    if (e.wen && !e.error && memcmp(data, e.data, 72) != 0) {
      char buf[160];
      snprintf(buf, sizeof buf, "load data mismatch at cycle %llu (dst %u)",
               (unsigned long long)clock.cycle(), e.dst);
      fail(buf);
    }
    if (e.wen && !e.error) {
      bool zero = true;
      for (int i = 0; i < 72; i++) zero = zero && data[i] == 0;
      if (bool(top->rsp_flags_o >> FlagZero & 1) != zero) fail("zero flag mismatch");
    }
  }

  void check_fetch() {
    if (fetch_expect.empty()) {
      fail("descriptor with none expected");
      return;
    }
    FetchRequest f = fetch_expect.front();
    fetch_expect.pop_front();
    bool error = span_error(f.addr & ~63ull, 64);
    if (bool(top->fetch_rsp_error_o) != error) fail("descriptor error flag mismatch");
    if (!error) {
      uint8_t d[64];
      get_bytes(top->fetch_rsp_desc_o, d, 64);
      for (int i = 0; i < 64; i++)
        if (d[i] != mem.read((f.addr & ~63ull) + i)) {
          fail("descriptor data mismatch");
          break;
        }
    }
  }

  void check_cpl() {
    if (cpl_expect.empty()) {
      fail("completion response with none expected");
      return;
    }
    CplRequest c = cpl_expect.front();
    cpl_expect.pop_front();
    if (top->cplw_rsp_ring_o != c.ring) fail("completion response ring mismatch");
    if (bool(top->cplw_rsp_error_o) != bool(mem.resp_of(c.addr))) fail("completion error mismatch");
  }

  // --------------------------------------------------------------------------
  // Run until every queue drains
  // --------------------------------------------------------------------------

  bool drained() {
    return job_queue.empty() && job_expect.empty() && fetch_queue.empty() &&
           fetch_expect.empty() && cpl_queue.empty() && cpl_expect.empty() && mem.idle() &&
           top->job_idle_o && top->ring_busy_o == 0 && !req_valid && !fetch_valid && !cpl_valid;
  }

  bool run(uint64_t limit = 200000) {
    uint64_t start = clock.cycle();
    int quiet = 0;
    while (clock.cycle() - start < limit) {
      step();
      quiet = drained() ? quiet + 1 : 0;
      if (quiet > 4) return true;
    }
    fail("watchdog expired, traffic did not drain");
    return false;
  }

  void check_shadow() {
    for (auto &kv : shadow)
      if (mem.read(kv.first) != kv.second) {
        char buf[120];
        snprintf(buf, sizeof buf, "memory mismatch at 0x%llx", (unsigned long long)kv.first);
        fail(buf);
        break;
      }
  }

  // writes must touch only the bytes the test expects
  void check_untouched() {
    for (auto &kv : mem.bytes)
      if (!shadow.count(kv.first)) {
        char buf[120];
        snprintf(buf, sizeof buf, "unexpected write at 0x%llx", (unsigned long long)kv.first);
        fail(buf);
        break;
      }
  }
};

// ============================================================================
// Test cases
// ============================================================================

static const unsigned Sizes[] = {21, 36, 66, 72};

static void random_value(Bench &b, JobRequest &r) {
  for (int i = 0; i < 72; i++) r.value[i] = uint8_t(b.rng());
}

static JobRequest field_request(Bench &b, unsigned op, uint64_t addr, unsigned size, bool big) {
  JobRequest r;
  r.op = op;
  r.dst = unsigned(b.rng() % 32);
  r.kind = 0;
  r.pointer = unsigned(b.rng() % 6);
  r.ptr = addr;
  r.field_bytes = size;
  r.big = big;
  random_value(b, r);
  return r;
}

static void settle_random(Bench &b, unsigned pct) {
  b.mem.set.ar_ready_pct = pct;
  b.mem.set.aw_ready_pct = pct;
  b.mem.set.w_ready_pct = pct;
  b.mem.set.r_valid_pct = pct;
  b.mem.set.b_valid_pct = pct;
  b.req_valid_pct = pct;
  b.rsp_ready_pct = pct;
  b.fetch_valid_pct = pct;
  b.cpl_valid_pct = pct;
}

static void test_load_alignment(Bench &b) {
  settle_random(b, 70);
  b.mem.set.max_latency = 20;
  uint64_t base = 0x10000;
  for (unsigned size : Sizes)
    for (unsigned offset = 0; offset < 16; offset++)
      for (int big = 0; big < 2; big++) {
        b.job_queue.push_back(field_request(b, OpLoad, base + offset, size, big));
        base += 0x100;
      }
  b.run();
}

static void test_store_alignment(Bench &b) {
  settle_random(b, 70);
  b.mem.set.max_latency = 20;
  uint64_t base = 0x40000;
  for (unsigned size : Sizes)
    for (unsigned offset = 0; offset < 16; offset++)
      for (int big = 0; big < 2; big++) {
        b.job_queue.push_back(field_request(b, OpStore, base + offset, size, big));
        base += 0x100;
      }
  b.run();
  b.check_shadow();
  b.check_untouched();
}

static void test_kinds(Bench &b) {
  settle_random(b, 80);
  for (unsigned kind = 0; kind < 4; kind++)
    for (unsigned element = 0; element < 6; element++)
      for (unsigned op = 0; op < 2; op++) {
        JobRequest r;
        r.op = op;
        r.kind = kind;
        r.element = element;
        r.pointer = (element + kind) % 6;
        r.dst = element + 8 * kind;
        r.field_bytes = 66;
        r.scalar_bytes = 33;
        r.big = (element & 1) != 0;
        r.ptr = (op ? 0x90000 : 0x80000) + 0x800 * (kind * 6 + element) + element * 3;
        random_value(b, r);
        b.job_queue.push_back(r);
      }
  b.run();
  b.check_shadow();
  b.check_untouched();
}

static void test_page_cross(Bench &b) {
  settle_random(b, 60);
  b.mem.set.max_latency = 30;
  for (unsigned k = 1; k <= 72; k++) {
    unsigned size = Sizes[k % 4];
    uint64_t page = 0x100000 + 0x2000ull * k;
    b.job_queue.push_back(field_request(b, OpLoad, page - k, size, k & 1));
    b.job_queue.push_back(field_request(b, OpStore, page + 0x1000 - k, size, k & 2));
  }
  b.run();
  b.check_shadow();
  b.check_untouched();
  unsigned split = 0;
  for (auto &a : b.mem.ar_log) split += (a.addr & 0xFFF) == 0;
  if (split == 0) b.fail("no burst started at a page boundary");
}

static void add_fetches(Bench &b, unsigned count, uint64_t base) {
  for (unsigned i = 0; i < count; i++)
    b.fetch_queue.push_back(FetchRequest{unsigned(b.rng() % 16), base + 64ull * (b.rng() % 512)});
}

static void add_completions(Bench &b, unsigned count, uint64_t base) {
  for (unsigned i = 0; i < count; i++) {
    CplRequest c;
    c.ring = unsigned(b.rng() % 16);
    c.addr = base + 16ull * i;
    for (int k = 0; k < 16; k++) c.record[k] = uint8_t(b.rng());
    b.cpl_queue.push_back(c);
  }
}

static void test_mixed(Bench &b) {
  settle_random(b, 50);
  b.mem.set.max_latency = 60;
  b.mem.set.interleave = true;
  for (unsigned i = 0; i < 300; i++) {
    unsigned op = b.rng() % 3 == 0 ? OpStore : OpLoad;
    uint64_t addr = (op ? 0x800000 : 0x400000) + 0x200ull * i + b.rng() % 0x100;
    if (i % 17 == 0) addr = (addr | 0xFFF) - b.rng() % 40;
    b.job_queue.push_back(field_request(b, op, addr, 1 + b.rng() % 72, b.rng() & 1));
  }
  add_fetches(b, 80, 0x200000);
  add_completions(b, 80, 0x300000);
  b.run(400000);
  b.check_shadow();
  b.check_untouched();
  if (b.mem.reads_max < 4) b.fail("fewer than 4 reads were ever in flight");
}

static void test_read_limit(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 200;
  b.mem.set.max_latency = 200;
  for (unsigned k = 0; k < 12; k++)
    b.job_queue.push_back(field_request(b, OpLoad, 0x500000 + 0x1000ull * (k + 1) - 8, 72, false));
  add_fetches(b, 6, 0x600000);
  b.run();
  if (b.mem.reads_max != 8) {
    char buf[80];
    snprintf(buf, sizeof buf, "peak reads in flight %u, expected 8", b.mem.reads_max);
    b.fail(buf);
  }
}

// Loads inside one page are one burst each, so the load queue alone must
// hold eight of them to fill the port.
static void test_read_limit_whole(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 200;
  b.mem.set.max_latency = 200;
  for (unsigned k = 0; k < 12; k++)
    b.job_queue.push_back(field_request(b, OpLoad, 0x540010 + 0x100ull * k + k, 66, k & 1));
  b.run();
  unsigned split = 0;
  for (auto &a : b.mem.ar_log) split += (a.addr & 0xFFF) == 0;
  if (split != 0) b.fail("a load inside one page was split");
  if (b.mem.reads_max != 8) {
    char buf[80];
    snprintf(buf, sizeof buf, "peak reads in flight %u, expected 8", b.mem.reads_max);
    b.fail(buf);
  }
}

// The writes reach the configured limit, which is the specification's 4,
// before the first response, and the write after the limit starts only once
// a response has freed its room. With no backpressure it starts within gap
// cycles of that response.
static void check_write_limit(Bench &b, unsigned gap) {
  char buf[120];
  b.check_shadow();
  b.check_untouched();
  if (b.write_limit != 4) {
    snprintf(buf, sizeof buf, "configured write limit %u, the specification's is 4", b.write_limit);
    b.fail(buf);
  }
  if (b.mem.writes_max != b.write_limit || b.writes_before_b != b.write_limit) {
    snprintf(buf, sizeof buf, "peak writes outstanding %u, %u before the first response, expected %u",
             b.mem.writes_max, b.writes_before_b, b.write_limit);
    b.fail(buf);
  }
  if (b.aw_cycles.size() <= b.write_limit || b.b_cycles.empty()) {
    b.fail("too few writes to pass the limit");
    return;
  }
  uint64_t next = b.aw_cycles[b.write_limit];
  auto freed = std::lower_bound(b.b_cycles.begin(), b.b_cycles.end(), next);
  if (next <= b.b_cycles.front()) {
    snprintf(buf, sizeof buf, "write %u on AW at cycle %llu before any response", b.write_limit + 1,
             (unsigned long long)next);
    b.fail(buf);
  } else if (next - *(freed - 1) > gap) {
    snprintf(buf, sizeof buf, "write %u on AW %llu cycles after the response that made room",
             b.write_limit + 1, (unsigned long long)(next - *(freed - 1)));
    b.fail(buf);
  }
}

// Stores that cross a 4 KiB boundary take two bursts each.
static void test_write_limit(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 150;
  b.mem.set.max_latency = 150;
  for (unsigned k = 0; k < 10; k++)
    b.job_queue.push_back(field_request(b, OpStore, 0xB00000 + 0x1000ull * (k + 1) - 8, 72, false));
  add_completions(b, 6, 0xB80000);
  b.run();
  check_write_limit(b, 8);
}

// Stores inside one page take one burst each, so four stores fill the limit
// and the fifth waits.
static void test_write_limit_whole(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 150;
  b.mem.set.max_latency = 150;
  for (unsigned k = 0; k < 8; k++)
    b.job_queue.push_back(field_request(b, OpStore, 0xB40010 + 0x100ull * k + k, 66, k & 1));
  b.run();
  check_write_limit(b, 4);
}

// A record still due, a store that crosses a boundary and the store after it
// are all four outstanding, as the specification's example of the bound has
// them. A fifth write waits.
static void test_write_limit_mixed(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 150;
  b.mem.set.max_latency = 150;
  add_completions(b, 2, 0xBC0000);
  for (unsigned i = 0; i < 12; i++) b.step();
  b.job_queue.push_back(field_request(b, OpStore, 0xBD1000 - 40, 72, false));
  b.job_queue.push_back(field_request(b, OpStore, 0xBD1100, 36, true));
  b.run();
  check_write_limit(b, 4);
}

static void test_priority(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 5;
  b.mem.set.max_latency = 5;
  b.ar_ids.clear();
  b.fetch_queue.push_back(FetchRequest{3, 0x700000});
  for (unsigned k = 0; k < 3; k++)
    b.job_queue.push_back(field_request(b, OpLoad, 0x710000 + 0x100 * k, 72, false));
  b.run();
  if (b.ar_ids.size() != 4 || b.ar_ids[0] != IdLoad || b.ar_ids[3] != IdDesc)
    b.fail("descriptor fetch was not ordered behind the job loads");
}

static void test_errors(Bench &b) {
  settle_random(b, 60);
  b.mem.set.max_latency = 30;
  b.mem.error_pages[0xA00000 >> 12] = 2;
  b.mem.error_pages[0xA02000 >> 12] = 3;
  b.mem.error_pages[0xB00000 >> 12] = 2;
  b.mem.error_pages[0xC00000 >> 12] = 3;
  b.mem.error_pages[0xD00000 >> 12] = 2;
  for (unsigned i = 0; i < 40; i++) {
    uint64_t bad = (i & 1 ? 0xA00000 : 0xA02000) + 0x40 * i + i % 16;
    uint64_t good = 0xA10000 + 0x100 * i + i % 16;
    b.job_queue.push_back(field_request(b, OpLoad, i % 3 ? bad : good, Sizes[i % 4], i & 2));
  }
  for (unsigned i = 0; i < 20; i++)
    b.job_queue.push_back(field_request(b, OpStore, 0xA01000 - 8 + (i % 2) * 0x40, 36, false));
  // a load that starts in a good page and ends in a failing one
  b.job_queue.push_back(field_request(b, OpLoad, 0xA01FF0, 72, false));
  for (unsigned i = 0; i < 10; i++) {
    b.fetch_queue.push_back(FetchRequest{i, 0xB00000 + 64ull * i});
    b.fetch_queue.push_back(FetchRequest{i, 0xB10000 + 64ull * i});
  }
  for (unsigned i = 0; i < 10; i++) {
    CplRequest c;
    c.ring = i;
    c.addr = (i & 1 ? 0xD00000 : 0xD10000) + 16ull * i;
    for (int k = 0; k < 16; k++) c.record[k] = uint8_t(b.rng());
    b.cpl_queue.push_back(c);
  }
  b.bus_error_seen = 0;
  b.run();
  b.check_shadow();
  b.check_untouched();
  if (!b.top->bus_error_o) b.fail("bus error not held after failing job traffic");

  // the next job clears it
  b.job_active = false;
  b.step();
  b.job_active = true;
  b.step();
  b.step();
  if (b.top->bus_error_o) b.fail("bus error not cleared at the next job");
  b.mem.error_pages.clear();
}

static void test_store_error(Bench &b) {
  settle_random(b, 100);
  b.mem.error_pages[0xE00000 >> 12] = 3;
  b.job_queue.push_back(field_request(b, OpStore, 0xE00010, 72, false));
  b.run();
  if (!b.top->bus_error_o) b.fail("DECERR on a store did not set the bus error");
  b.mem.error_pages.clear();

  // a following job with job_active_i held high also clears it
  b.job_ring = 1;
  b.step();
  b.step();
  if (b.top->bus_error_o) b.fail("bus error not cleared when the job changed");
  b.job_ring = 0;
}

static void test_refused(Bench &b) {
  settle_random(b, 100);
  b.refused_pulses = 0;
  unsigned aw_before = b.mem.aw_count;
  JobRequest r = field_request(b, OpStore, 0xF00000, 72, false);
  r.secret = true;
  b.job_queue.push_back(r);
  b.job_queue.push_back(field_request(b, OpLoad, 0xF10000, 72, false));
  b.run();
  if (b.refused_pulses != 1) b.fail("store_refused_o did not pulse exactly once");
  if (b.mem.aw_count != aw_before) b.fail("a refused store reached the bus");
  b.check_untouched();
}

static void test_ring_busy(Bench &b) {
  settle_random(b, 100);
  b.mem.set.min_latency = 40;
  b.mem.set.max_latency = 40;
  b.ring_busy_seen.assign(16, 0);
  b.fetch_queue.push_back(FetchRequest{5, 0x1000000});
  add_completions(b, 1, 0x1100000);
  b.cpl_queue.back().ring = 9;
  b.job_ring = 3;
  b.job_queue.push_back(field_request(b, OpLoad, 0x1200000, 72, false));
  b.run();
  b.job_ring = 0;
  for (unsigned r = 0; r < 16; r++) {
    bool expect = r == 5 || r == 9 || r == 3;
    if ((b.ring_busy_seen[r] >= 40) != expect) {
      char buf[80];
      snprintf(buf, sizeof buf, "ring_busy_o[%u] seen for %u cycles", r, b.ring_busy_seen[r]);
      b.fail(buf);
    }
  }
}

// ----------------------------------------------------------------------------
// Withdrawn results
// ----------------------------------------------------------------------------

// A 72-byte store at this address takes 5 beats, 3 before the page boundary
// and 2 after it.
static const uint64_t CrossStore = 0x1300000 + 0x1000 - 40;

static void settle_withdraw(Bench &b) {
  settle_random(b, 100);
  b.track_beats = true;
  b.mem.set.min_latency = 12;
  b.mem.set.max_latency = 12;
}

// Bursts, beats and responses are as without a withdrawal, and memory holds
// the bytes of the beats presented before it and no others.
static void check_withdrawn(Bench &b, unsigned blank, unsigned held, bool raised = true) {
  b.check_shadow();
  b.check_untouched();
  if (!b.pending.empty()) b.fail("store bytes whose beat was never sent");
  if (!b.aw_seen.empty() || !b.w_seen.empty()) b.fail("W beats do not fill their bursts");
  char buf[160];
  if (b.store_beats != b.expect_store_beats || b.store_bursts != b.expect_store_bursts) {
    snprintf(buf, sizeof buf, "store traffic of %u bursts and %u beats, expected %u and %u",
             b.store_bursts, b.store_beats, b.expect_store_bursts, b.expect_store_beats);
    b.fail(buf);
  }
  if (b.blank_beats != blank || b.held_over != held) {
    snprintf(buf, sizeof buf, "%u blank beats and %u held over the edge, expected %u and %u",
             b.blank_beats, b.held_over, blank, held);
    b.fail(buf);
  }
  if (b.withdraw != raised) b.fail("the withdrawal was not raised as the case intends");
}

static void test_withdraw_with_request(Bench &b) {
  settle_withdraw(b);
  b.withdraw_when = [&b] {
    return b.top->req_valid_i && b.top->req_ready_o && b.job_queue.front().op == OpStore;
  };
  b.job_queue.push_back(field_request(b, OpStore, CrossStore, 72, false));
  b.run();
  check_withdrawn(b, 5, 0);
}

static void test_withdraw_first_beat_taken(Bench &b) {
  settle_withdraw(b);
  b.withdraw_when = [&b] { return b.top->w_valid_o && b.top->w_ready_i && b.w_fired == 0; };
  b.job_queue.push_back(field_request(b, OpStore, CrossStore, 72, true));
  b.run();
  check_withdrawn(b, 4, 0);
}

static void test_withdraw_first_beat_held(Bench &b) {
  settle_withdraw(b);
  b.stall_beat = 0;
  b.stall_left = 4;
  b.withdraw_when = [&b] { return b.top->w_valid_o && !b.w_open && b.w_fired == 0; };
  b.job_queue.push_back(field_request(b, OpStore, 0x1310004, 72, false));
  b.run();
  check_withdrawn(b, 4, 1);
}

// the fourth beat opens the second burst of the store
static void test_withdraw_backpressured_beat(Bench &b) {
  settle_withdraw(b);
  b.stall_beat = 3;
  b.stall_left = 5;
  b.withdraw_when = [&b] { return b.top->w_valid_o && b.w_fired == 3 && b.stall_left == 2; };
  b.job_queue.push_back(field_request(b, OpStore, CrossStore, 72, false));
  b.run();
  check_withdrawn(b, 1, 1);
}

static void test_withdraw_after_last_beat(Bench &b) {
  settle_withdraw(b);
  b.mem.set.min_latency = 30;
  b.mem.set.max_latency = 30;
  b.withdraw_when = [&b] {
    return b.w_fired == 5 && b.mem.writes_open > 0;
  };
  b.job_queue.push_back(field_request(b, OpStore, CrossStore, 72, false));
  b.run();
  check_withdrawn(b, 0, 0);
}

// Records are never withdrawn, also when they share the bus with withdrawn
// stores under backpressure.
static void test_withdraw_records(Bench &b) {
  settle_withdraw(b);
  settle_random(b, 60);
  b.mem.set.max_latency = 20;
  b.withdraw = true;
  for (unsigned k = 0; k < 12; k++)
    b.job_queue.push_back(field_request(b, OpStore, 0x1400000 + 0x100 * k + k, 21 + 4 * k, k & 1));
  add_completions(b, 12, 0x1480000);
  b.run();
  check_withdrawn(b, b.expect_store_beats, 0);
  if (b.record_beats != 12) b.fail("a completion record beat is missing");
}

// A withdrawn job ends with its last beat held blank, and the stores of the
// next job on the same ring and then on another ring land whole.
static void test_withdraw_next_job(Bench &b) {
  settle_withdraw(b);
  b.withdraw = true;
  b.stall_beat = 4;
  b.stall_left = 3;
  b.job_queue.push_back(field_request(b, OpStore, 0x1500008, 72, false));
  b.run();
  check_withdrawn(b, 5, 0);

  b.withdraw = false;
  b.job_active = false;
  b.step();
  b.job_active = true;
  b.job_queue.push_back(field_request(b, OpStore, 0x1510008, 72, false));
  b.run();
  b.job_ring = 5;
  b.job_queue.push_back(field_request(b, OpStore, CrossStore + 0x20000, 72, true));
  b.run();
  b.job_ring = 0;
  check_withdrawn(b, 5, 0, false);
}

// Jobs of random stores and records, each withdrawn at a random cycle or not
// at all, under random backpressure. A third of the withdrawn jobs wait from
// that cycle for a W beat that is presented and not taken, so that every
// seed reaches a beat held over the withdrawal.
static void test_withdraw_random(Bench &b) {
  settle_withdraw(b);
  b.mem.set.min_latency = 1;
  b.mem.set.max_latency = 25;
  unsigned landed = 0;
  for (unsigned job = 0; job < 80; job++) {
    settle_random(b, 40 + unsigned(b.rng() % 61));
    b.job_active = true;
    uint64_t base = 0x2000000 + 0x4000ull * job;
    unsigned stores = 1 + unsigned(b.rng() % 3);
    for (unsigned k = 0; k < stores; k++) {
      uint64_t addr = base + 0x200ull * k + b.rng() % 0x100;
      if (b.rng() % 3 == 0) addr = base + 0x1000 * (k + 1) - 1 - b.rng() % 71;
      b.job_queue.push_back(field_request(b, OpStore, addr, 1 + unsigned(b.rng() % 72),
                                          b.rng() & 1));
    }
    add_completions(b, unsigned(b.rng() % 3), base + 0x3800);
    uint64_t at = b.clock.cycle() + b.rng() % 60;
    bool never = b.rng() % 4 == 0;
    bool held = !never && b.rng() % 3 == 0;
    b.withdraw_when = [&b, at, never, held] {
      bool stalled = b.top->w_valid_o && !b.top->w_ready_i;
      return !never && b.clock.cycle() >= at && (!held || stalled);
    };
    unsigned blank_before = b.blank_beats, beats_before = b.store_beats;
    b.run();
    landed += (b.store_beats - beats_before) - (b.blank_beats - blank_before);
    b.withdraw = false;
    b.job_active = false;
    b.step();
  }
  b.job_active = true;
  b.check_shadow();
  b.check_untouched();
  if (!b.pending.empty()) b.fail("store bytes whose beat was never sent");
  if (b.store_beats != b.expect_store_beats || b.store_bursts != b.expect_store_bursts)
    b.fail("store bursts or beats differ from the stores issued");
  if (b.blank_beats == 0 || b.held_over == 0 || landed == 0) {
    char buf[120];
    snprintf(buf, sizeof buf, "the jobs did not reach blank, held and landed beats (%u, %u and %u)",
             b.blank_beats, b.held_over, landed);
    b.fail(buf);
  }
}

// ----------------------------------------------------------------------------
// Long transfers
// ----------------------------------------------------------------------------

// Byte lengths of long operands, with the one-byte exponent and odd counts
static const unsigned LongSizes[] = {1, 2, 17, 31, 32, 33, 63, 64, 65, 97, 255, 256, 257, 383, 511, 512};

// A long request whose length field gives the bytes asked for. The other
// length field holds a value that must not be used.
static JobRequest long_request(Bench &b, unsigned op, uint64_t addr, unsigned bytes, bool big) {
  JobRequest r;
  r.op = op;
  r.dst = unsigned(b.rng() % 32);
  r.pointer = unsigned(b.rng() % 6);
  r.ptr = addr;
  r.big = big;
  r.region = unsigned(b.rng() % 63);
  r.exp_len = bytes < 32 || b.rng() % 4 == 0;
  unsigned bits = 8 * bytes - unsigned(b.rng() % 8);
  unsigned other = 8 * (1 + unsigned(b.rng() % 600));
  r.mod_bits = r.exp_len ? other : bits;
  r.exp_bits = r.exp_len ? bits : other;
  return r;
}

static void settle_long(Bench &b, unsigned pct, unsigned grant_pct) {
  settle_random(b, pct);
  b.bn.grant_pct = grant_pct;
  b.check_bursts = true;
  b.fill_bn();
}

static void check_long(Bench &b) {
  b.check_bn();
  b.check_shadow();
  b.check_untouched();
  b.close_store_reads();
  if (!b.ar_expect.empty()) b.fail("AR bursts expected but never issued");
  if (!b.aw_expect.empty()) b.fail("AW bursts expected but never issued");
  if (!b.strobe_expect.empty()) b.fail("result bytes never strobed");
  if (!b.span_expect.empty() || b.span_pending) b.fail("a long store without its tag lookup");
  if (b.lookups != b.long_stores || b.lookups_answered != b.lookups) {
    char buf[120];
    snprintf(buf, sizeof buf, "%u tag lookups and %u answers for %u long stores", b.lookups,
             b.lookups_answered, b.long_stores);
    b.fail(buf);
  }
}

// one transfer of every length at every offset, in both byte orders
static void long_alignment(Bench &b, unsigned op, uint64_t base, uint64_t limit) {
  settle_long(b, 70, 70);
  b.mem.set.max_latency = 20;
  for (unsigned size : LongSizes)
    for (unsigned offset = 0; offset < 16; offset++)
      for (int big = 0; big < 2; big++) {
        b.job_queue.push_back(long_request(b, op, base + offset, size, big));
        base += 0x400;
      }
  b.run(limit);
  check_long(b);
}

static void test_long_load_alignment(Bench &b) { long_alignment(b, OpLongLoad, 0x3000000, 400000); }

static void test_long_store_alignment(Bench &b) {
  long_alignment(b, OpLongStore, 0x3400000, 600000);
}

// Every operand crosses a 4 KiB boundary, at each beat of its span in turn.
static void test_long_page_cross(Bench &b) {
  settle_long(b, 60, 80);
  b.mem.set.max_latency = 30;
  unsigned split = 0;
  for (unsigned k = 1; k <= 48; k++) {
    unsigned size = LongSizes[4 + k % 12];
    uint64_t page = 0x3800000 + 0x4000ull * k;
    unsigned before = 1 + unsigned((k * 37) % (size > 1 ? size - 1 : 1));
    b.job_queue.push_back(long_request(b, OpLongLoad, page - before, size, k & 1));
    b.job_queue.push_back(long_request(b, OpLongStore, page + 0x2000 - before, size, k & 2));
  }
  b.run(400000);
  check_long(b);
  for (auto &a : b.mem.ar_log) split += (a.addr & 0xFFF) == 0;
  for (auto &a : b.mem.aw_log) split += (a.addr & 0xFFF) == 0;
  if (split != 96) {
    char buf[80];
    snprintf(buf, sizeof buf, "%u bursts started at a page boundary, expected 96", split);
    b.fail(buf);
  }
}

// Long and short transfers, descriptor fetches and records share the port,
// and the responses keep request order.
static void test_long_mixed(Bench &b) {
  settle_long(b, 50, 50);
  b.mem.set.max_latency = 60;
  b.mem.set.interleave = true;
  for (unsigned i = 0; i < 120; i++) {
    uint64_t addr = 0x4000000 + 0x2000ull * i + b.rng() % 0x100;
    if (i % 7 == 0) addr = (addr | 0xFFF) - b.rng() % 200;
    switch (b.rng() % 4) {
      case 0:
        b.job_queue.push_back(long_request(b, OpLongLoad, addr, 1 + b.rng() % 512, b.rng() & 1));
        break;
      case 1:
        b.job_queue.push_back(long_request(b, OpLongStore, addr, 1 + b.rng() % 512, b.rng() & 1));
        break;
      case 2:
        b.job_queue.push_back(field_request(b, OpLoad, addr, 1 + b.rng() % 72, b.rng() & 1));
        break;
      default:
        b.job_queue.push_back(field_request(b, OpStore, addr, 1 + b.rng() % 72, b.rng() & 1));
        break;
    }
  }
  add_fetches(b, 40, 0x200000);
  add_completions(b, 40, 0x300000);
  b.run(600000);
  check_long(b);
}

// Three loads of 512 bytes, each across a boundary, fill the read limit.
static void test_long_read_limit(Bench &b) {
  settle_long(b, 100, 100);
  b.mem.set.min_latency = 200;
  b.mem.set.max_latency = 200;
  for (unsigned k = 0; k < 4; k++)
    b.job_queue.push_back(long_request(b, OpLongLoad, 0x4800000 + 0x1000ull * (k + 1) - 100 - k,
                                       512, k & 1));
  b.run();
  check_long(b);
  if (b.mem.reads_max != 8) {
    char buf[80];
    snprintf(buf, sizeof buf, "peak reads in flight %u, expected 8", b.mem.reads_max);
    b.fail(buf);
  }
}

// The bank port grants rarely, so beats wait for their words.
static void test_long_bank_stall(Bench &b) {
  settle_long(b, 100, 15);
  for (unsigned k = 0; k < 24; k++) {
    uint64_t addr = 0x4900000 + 0x400ull * k + k % 16;
    unsigned op = k % 3 == 2 ? OpLongStore : OpLongLoad;
    b.job_queue.push_back(long_request(b, op, addr, 200 + 13 * k, k & 1));
  }
  b.run();
  check_long(b);
}

// Pages 1 and 3 of the four at base answer SLVERR and DECERR, and the
// transfers start in every page, most of them running into the next.
static void long_bus_error(Bench &b, unsigned op, uint64_t base, unsigned count) {
  settle_long(b, 70, 70);
  b.mem.set.max_latency = 30;
  b.mem.error_pages[(base >> 12) + 1] = 2;
  b.mem.error_pages[(base >> 12) + 3] = 3;
  for (unsigned k = 0; k < count; k++) {
    uint64_t addr = base + 0x1000ull * (k % 4) + 0xF80 + 7 * k;
    b.job_queue.push_back(long_request(b, op, addr, 100 + 37 * k, k & 1));
  }
  b.run();
  check_long(b);
  if (!b.top->bus_error_o) b.fail("bus error not held after a failing long transfer");
  b.mem.error_pages.clear();
}

static void test_long_load_error(Bench &b) { long_bus_error(b, OpLongLoad, 0x5000000, 12); }

static void test_long_store_error(Bench &b) { long_bus_error(b, OpLongStore, 0x5100000, 4); }

// A tag on any word of the area refuses the store with nothing sent. A tag
// on the word above the area does not.
static void test_long_store_tagged(Bench &b) {
  settle_long(b, 80, 60);
  unsigned refused = 0;
  for (unsigned k = 0; k < 16; k++) {
    JobRequest r = long_request(b, OpLongStore, 0x5200000 + 0x400ull * k + k, 1 + 32 * k, k & 1);
    r.region = 4 * k % 62;
    unsigned top_word = (Bench::long_length(r) - 1) / 32;
    unsigned word = k % 3 == 2 ? top_word + 1 : unsigned(b.rng() % (top_word + 1));
    b.bn.tags[r.region * 8 + word] = true;
    refused += word <= top_word;
    b.job_queue.push_back(r);
  }
  b.refused_pulses = 0;
  b.run();
  check_long(b);
  if (b.refused_pulses != refused) {
    char buf[80];
    snprintf(buf, sizeof buf, "%u refused pulses, expected %u", b.refused_pulses, refused);
    b.fail(buf);
  }
}

// A word tagged after the lookup has answered, before its read, goes out as
// zero bytes, and the store is not refused.
static void test_long_tag_after_lookup(Bench &b) {
  settle_long(b, 100, 100);
  b.refused_pulses = 0;
  for (unsigned k = 0; k < 4; k++) {
    JobRequest r = long_request(b, OpLongStore, 0x5300005 + 0x1000ull * k, 200 + 40 * k, k & 1);
    r.region = 10 + 4 * k;
    b.tag_on_answer.insert(r.region * 8 + 1 + k);
    b.job_queue.push_back(r);
    b.run();
  }
  check_long(b);
  if (b.refused_pulses != 0) b.fail("a store refused for a tag set after its lookup");
}

// Stores at each lookup latency, some after a load of their own region, some
// with a tagged word in the area and some with one just above it. The
// contract gives 1 or 2 cycles, and 4 shows that the unit waits for the
// answer rather than counting.
static void test_long_store_lookup(Bench &b) {
  settle_long(b, 100, 100);
  b.mem.set.min_latency = 20;
  b.mem.set.max_latency = 20;
  unsigned refused = 0;
  uint64_t base = 0x5380000;
  unsigned first_region = 0;
  for (unsigned latency : {1u, 2u, 4u}) {
    b.span_latency = latency;
    for (unsigned k = 0; k < 6; k++) {
      // three regions apart, so that no tag above an area falls in another
      unsigned region = first_region + 3 * k;
      JobRequest store = long_request(b, OpLongStore, base + 0x800 + k, 33 + 95 * k, k & 1);
      store.region = region;
      unsigned top_word = (Bench::long_length(store) - 1) / 32;
      if (k % 3 == 0) {
        JobRequest load = long_request(b, OpLongLoad, base + 3 * k, 512, k & 2);
        load.region = region;
        b.job_queue.push_back(load);
      } else {
        unsigned word = k % 3 == 1 ? unsigned(b.rng() % (top_word + 1)) : top_word + 1;
        b.bn.tags[(region * 8 + word) & 511] = true;
        refused += k % 3 == 1;
      }
      b.job_queue.push_back(store);
      base += 0x2000;
    }
    first_region += 18;
  }
  b.refused_pulses = 0;
  b.run();
  check_long(b);
  if (b.refused_pulses != refused) {
    char buf[80];
    snprintf(buf, sizeof buf, "%u refused pulses, expected %u", b.refused_pulses, refused);
    b.fail(buf);
  }
}

// Long stores withdrawn at random cycles send blank beats and keep their
// bursts.
static void test_long_withdraw(Bench &b) {
  settle_long(b, 70, 70);
  b.track_beats = true;
  b.mem.set.min_latency = 1;
  b.mem.set.max_latency = 25;
  for (unsigned job = 0; job < 30; job++) {
    b.job_active = true;
    uint64_t addr = 0x5400000 + 0x2000ull * job + (job % 3 == 0 ? 0xF00 : 0) + job % 16;
    b.job_queue.push_back(long_request(b, OpLongStore, addr, 1 + unsigned(b.rng() % 512), job & 1));
    uint64_t at = b.clock.cycle() + 10 + b.rng() % 40;
    b.withdraw_when = [&b, at] { return b.clock.cycle() >= at; };
    b.run();
    b.withdraw = false;
    b.job_active = false;
    b.step();
  }
  b.job_active = true;
  check_long(b);
  if (!b.pending.empty()) b.fail("store bytes whose beat was never sent");
  if (b.store_beats != b.expect_store_beats || b.store_bursts != b.expect_store_bursts)
    b.fail("store bursts or beats differ from the stores issued");
  if (b.blank_beats == 0) b.fail("no long store beat was withdrawn");
}

// A store from the region that a load before it fills reads the loaded
// words, also while the load waits on a slow memory.
static void test_long_store_after_load(Bench &b) {
  settle_long(b, 100, 100);
  b.mem.set.min_latency = 80;
  b.mem.set.max_latency = 80;
  for (unsigned k = 0; k < 4; k++) {
    JobRequest load = long_request(b, OpLongLoad, 0x5A00000 + 0x1000ull * k + 3 * k, 512, k & 1);
    JobRequest store = long_request(b, OpLongStore, 0x5A08000 + 0x1000ull * k + 5 * k, 512, k & 2);
    load.region = store.region = 20 + 2 * k;
    b.job_queue.push_back(load);
    b.job_queue.push_back(store);
  }
  b.run();
  check_long(b);
}

// A stopped job takes no response for a while, as during an abort. Every
// transfer still runs to its end, and the unit reports idle only after it.
static void test_long_abort(Bench &b) {
  settle_long(b, 80, 80);
  b.idle_watch = true;
  b.mem.set.max_latency = 40;
  for (unsigned job = 0; job < 6; job++) {
    uint64_t base = 0x5800000 + 0x4000ull * job;
    b.job_queue.push_back(long_request(b, OpLongLoad, base + job, 512, job & 1));
    b.job_queue.push_back(long_request(b, OpLongLoad, base + 0xFF0, 256, job & 2));
    b.job_queue.push_back(long_request(b, OpLongLoad, base + 0x1400, 3, false));
    b.job_queue.push_back(long_request(b, OpLongStore, base + 0x2FF9, 384 + job, job & 1));
    for (unsigned i = 0; i < 20 + 15 * job; i++) b.step();
    b.rsp_ready_pct = 0;
    for (unsigned i = 0; i < 300; i++) b.step();
    b.rsp_ready_pct = 80;
    b.run();
    b.job_active = false;
    b.step();
    b.job_active = true;
  }
  check_long(b);
}

// ----------------------------------------------------------------------------
// Long transfers with lengths from the sequencer
// ----------------------------------------------------------------------------

// A long request whose bytes, offset and byte order come from the sequencer.
// The descriptor's length fields and the other direction's byte-order flag
// hold values that must not be used.
static JobRequest seq_request(Bench &b, unsigned op, uint64_t ptr, unsigned offset, unsigned bytes,
                              bool big, bool le) {
  JobRequest r = long_request(b, op, ptr, 1 + unsigned(b.rng() % 512), big);
  r.seq_len = true;
  r.xfer_bytes = bytes;
  r.xfer_offset = offset;
  r.le = le;
  r.other_flag = (b.rng() & 1) != 0;
  return r;
}

// Every length from 1 to 512 bytes, at a random offset from the pointer and
// with the part's first byte at each place of its beat in turn.
static void seq_lengths(Bench &b, unsigned op, uint64_t base) {
  settle_long(b, 70, 70);
  b.mem.set.max_latency = 20;
  for (unsigned bytes = 1; bytes <= 512; bytes++) {
    unsigned offset = unsigned(b.rng() % 0x1000);
    uint64_t ptr = base + ((bytes - offset) & 15);
    b.job_queue.push_back(seq_request(b, op, ptr, offset, bytes, b.rng() & 1, b.rng() & 1));
    base += 0x2000;
  }
  b.run(1000000);
  check_long(b);
}

static void test_seq_load_lengths(Bench &b) { seq_lengths(b, OpLongLoad, 0x6000000); }

static void test_seq_store_lengths(Bench &b) { seq_lengths(b, OpLongStore, 0x7000000); }

// le forces little-endian order whatever IN_BIG or OUT_BIG say, and with le
// clear the flag of the transfer's own direction decides.
static void test_seq_byte_order(Bench &b) {
  settle_long(b, 80, 80);
  b.mem.set.max_latency = 20;
  uint64_t base = 0x8000000;
  static const unsigned Bytes[] = {1, 31, 32, 33, 100, 257, 511, 512};
  for (unsigned bytes : Bytes)
    for (unsigned place : {0u, 1u, 7u, 15u})
      for (unsigned order = 0; order < 4; order++)
        for (unsigned op : {OpLongLoad, OpLongStore}) {
          unsigned offset = 16 * unsigned(b.rng() % 200);
          b.job_queue.push_back(
              seq_request(b, op, base + place, offset, bytes, order & 1, (order & 2) != 0));
          base += 0x2000;
        }
  b.run(600000);
  check_long(b);
}

// The part crosses a 4 KiB boundary that the pointer alone does not reach,
// at each beat of its span in turn. A part that starts on the boundary is
// one burst, which the expected bursts check.
static void test_seq_page_cross(Bench &b) {
  settle_long(b, 60, 80);
  b.mem.set.max_latency = 30;
  for (unsigned k = 1; k <= 48; k++) {
    unsigned size = LongSizes[4 + k % 12];
    uint64_t page = 0x9000000 + 0x4000ull * k;
    unsigned before = k % 8 == 0 ? 0 : 1 + unsigned((k * 37) % (size > 1 ? size - 1 : 1));
    unsigned offset = 0x100 + unsigned(b.rng() % 0xE00);
    b.job_queue.push_back(seq_request(b, OpLongLoad, page - before - offset, offset, size, k & 1,
                                      k % 3 == 0));
    b.job_queue.push_back(seq_request(b, OpLongStore, page + 0x2000 - before - offset, offset,
                                      size, k & 2, k % 5 == 0));
  }
  b.run(400000);
  check_long(b);
  unsigned split = 0;
  for (auto &a : b.mem.ar_log) split += (a.addr & 0xFFF) == 0;
  for (auto &a : b.mem.aw_log) split += (a.addr & 0xFFF) == 0;
  if (split != 96) {
    char buf[80];
    snprintf(buf, sizeof buf, "%u bursts started at a page boundary, expected 96", split);
    b.fail(buf);
  }
}

// Key loads tag every word they write, with lengths from the sequencer or the
// descriptor, and a store from a tagged area is refused. A plain load of the
// same area clears the tags again, and the key bit of a store is ignored.
static void test_key_loads(Bench &b) {
  settle_long(b, 70, 70);
  b.mem.set.max_latency = 30;
  unsigned refused = 0;
  uint64_t base = 0xA000000;
  for (unsigned k = 0; k < 24; k++) {
    unsigned region = 8 * (k % 6);
    unsigned bytes = 1 + unsigned(b.rng() % 512);
    JobRequest load = k % 3 == 0 ? long_request(b, OpLongLoad, base + k, bytes, k & 1)
                                 : seq_request(b, OpLongLoad, base + k, unsigned(b.rng() % 0x800),
                                               bytes, k & 1, k & 2);
    load.region = region;
    load.key = k % 4 != 3;
    JobRequest store = seq_request(b, OpLongStore, base + 0x1000 + k, 0, 1 + unsigned(b.rng() % 32),
                                   k & 1, false);
    store.region = region;
    store.key = true;
    refused += load.key;
    b.job_queue.push_back(load);
    b.job_queue.push_back(store);
    base += 0x4000;
  }
  b.refused_pulses = 0;
  b.run(400000);
  check_long(b);
  if (b.refused_pulses != refused) {
    char buf[80];
    snprintf(buf, sizeof buf, "%u refused pulses, expected %u", b.refused_pulses, refused);
    b.fail(buf);
  }
  if (b.key_words == 0) b.fail("no word written by a key load");
}

// A key image of 72*L bytes, little-endian, read in parts of at most 512
// bytes at offsets 0, 512 and 1024 into consecutive areas, lands in bnmem as
// one little-endian string with every word tagged. IN_BIG is set and must
// be ignored.
static void test_key_image_parts(Bench &b) {
  settle_long(b, 70, 70);
  b.mem.set.max_latency = 40;
  uint64_t base = 0xB000000;
  unsigned first_region = 0;
  for (unsigned slots : {1u, 4u, 10u, 19u}) {
    unsigned total = 72 * slots;
    uint64_t ptr = base + unsigned(b.rng() % 0x1000);
    for (unsigned offset = 0; offset < total; offset += 512) {
      unsigned bytes = std::min(512u, total - offset);
      JobRequest r = seq_request(b, OpLongLoad, ptr, offset, bytes, true, true);
      r.pointer = 1;
      r.key = true;
      r.region = first_region + 2 * (offset / 512);
      b.job_queue.push_back(r);
    }
    b.run();
    for (unsigned j = 0; j < total; j++) {
      unsigned word = first_region * 8 + j / 32;
      if (b.bn.words[word][j % 32] != b.mem.read(ptr + j) || !b.bn.tags[word]) {
        char buf[120];
        snprintf(buf, sizeof buf, "image of %u slots: byte %u wrong or untagged in bnmem", slots, j);
        b.fail(buf);
        break;
      }
    }
    first_region += 6;
    base += 0x10000;
  }
  check_long(b);
}

// ============================================================================
// Main
// ============================================================================

int main(int argc, char **argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);

  struct Case {
    const char *name;
    void (*run)(Bench &);
  };
  const Case cases[] = {
      {"load_alignment", test_load_alignment},
      {"store_alignment", test_store_alignment},
      {"operand_kinds", test_kinds},
      {"page_cross", test_page_cross},
      {"mixed_traffic", test_mixed},
      {"read_limit", test_read_limit},
      {"read_limit_whole", test_read_limit_whole},
      {"write_limit", test_write_limit},
      {"write_limit_whole", test_write_limit_whole},
      {"write_limit_mixed", test_write_limit_mixed},
      {"job_priority", test_priority},
      {"error_drain", test_errors},
      {"store_error", test_store_error},
      {"secret_store_refused", test_refused},
      {"ring_busy", test_ring_busy},
      {"withdraw_with_request", test_withdraw_with_request},
      {"withdraw_first_beat_taken", test_withdraw_first_beat_taken},
      {"withdraw_first_beat_held", test_withdraw_first_beat_held},
      {"withdraw_backpressured_beat", test_withdraw_backpressured_beat},
      {"withdraw_after_last_beat", test_withdraw_after_last_beat},
      {"withdraw_records", test_withdraw_records},
      {"withdraw_next_job", test_withdraw_next_job},
      {"withdraw_random", test_withdraw_random},
      {"long_load_alignment", test_long_load_alignment},
      {"long_store_alignment", test_long_store_alignment},
      {"long_page_cross", test_long_page_cross},
      {"long_mixed", test_long_mixed},
      {"long_read_limit", test_long_read_limit},
      {"long_bank_stall", test_long_bank_stall},
      {"long_load_error", test_long_load_error},
      {"long_store_error", test_long_store_error},
      {"long_store_tagged", test_long_store_tagged},
      {"long_tag_after_lookup", test_long_tag_after_lookup},
      {"long_store_lookup", test_long_store_lookup},
      {"long_store_after_load", test_long_store_after_load},
      {"long_withdraw", test_long_withdraw},
      {"long_abort", test_long_abort},
      {"seq_load_lengths", test_seq_load_lengths},
      {"seq_store_lengths", test_seq_store_lengths},
      {"seq_byte_order", test_seq_byte_order},
      {"seq_page_cross", test_seq_page_cross},
      {"key_loads", test_key_loads},
      {"key_image_parts", test_key_image_parts},
  };

  lzp_tb::Tally tally;
  for (const Case &c : cases) {
    Bench b(argc, argv, seed);
    b.reset();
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
  return tally.finish("dma");
}
