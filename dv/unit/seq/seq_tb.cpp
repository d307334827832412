// =============================================================================
// seq_tb.cpp : sequencer programs against OpenSSL, with unit models
// =============================================================================

#define OPENSSL_SUPPRESS_DEPRECATED
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/err.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vseq_tb_top.h"
#include "lzp_harness.h"
#include "seq_models.h"
#include "verilated.h"

// =============================================================================
// Constants
// =============================================================================

enum Opcode { kCurveLoad = 1, kKeygen, kValidate, kEcdh, kSign, kVerify, kPointMul, kX25519 };

enum Status {
  kOk = 0, kVerifyFail, kDescError, kBusError, kBadOpcode, kBadCurve, kKeyError,
  kPointInvalid, kPointInfinity, kFault, kCurveError, kEntropyError, kAborted,
  kKeyZeroized, kScalarRange
};

static const char* status_name(int s) {
  static const char* n[] = {"OK", "VERIFY_FAIL", "DESC_ERROR", "BUS_ERROR", "BAD_OPCODE",
                            "BAD_CURVE", "KEY_ERROR", "POINT_INVALID", "POINT_INFINITY",
                            "FAULT", "CURVE_ERROR", "ENTROPY_ERROR", "ABORTED",
                            "KEY_ZEROIZED", "SCALAR_RANGE"};
  return s >= 0 && s < 15 ? n[s] : "?";
}

static const uint64_t kCurveBlock = 0x10000;
static const uint64_t kIn0 = 0x20000;
static const uint64_t kIn1 = 0x21000;
static const uint64_t kIn2 = 0x21100;
static const uint64_t kOut0 = 0x30000;
static uint64_t kMaxCycles = 1000000;

#ifdef SEQ_RTL
static const bool kRtl = true;
#else
static const bool kRtl = false;
#endif
#ifdef SEQ_RTL_CTAB
static const bool kRtlCtab = true;
#else
static const bool kRtlCtab = false;
#endif

// units replaced by RTL in the SEQ_RTL and SEQ_RTL_CTAB builds
static bool is_rtl(int k) {
  if (k == kCtab) return kRtlCtab;
  return kRtl && (k == kGf2 || k == kGfp || k == kAlu || k == kInv || k == kRand || k == kKeys);
}

static lzp_tb::Tally tally;

static void check(bool ok, const std::string& what) { tally.record(ok, what); }

// =============================================================================
// Harness
// =============================================================================

struct JobResult {
  int status = -1;
  uint32_t cycles = 0;
  std::vector<std::string> trace;
  std::vector<uint64_t> mulcx_at;
  std::vector<uint64_t> gfp_at;
  bool fault_zero = false;
  bool quiet_seen = false;
  bool open_seen = false;
  int words_after_event = 0;  // entropy words taken from the injected event on
};

class Harness {
 public:
  explicit Harness(const char* name) : top_(new Vseq_tb_top), clock_(top_), name_(name) {
    units_[kGf2] = make_gf2mul(env_);
    units_[kGfp] = make_gfpmul(env_);
    units_[kAlu] = make_alu(env_);
    units_[kInv] = make_inv(env_);
    units_[kRand] = make_rand(env_);
    units_[kDma] = make_dma(env_, &dma_idle_, &bus_error_, &refused_);
    units_[kKeys] = make_keys(env_);
    units_[kCtab] = make_ctab(env_);
    top_->curve_perm_i = 0x0001;
    top_->done_ready_i = 1;
    top_->job_valid_i = 0;
    top_->hkey_valid_i = 0;
    top_->hkey_meta_i = 0;
    clock_.reset_by([&] { step(); }, 4, 40);
    for (int i = 0; i < 2000 && !top_->ks_scrub_done_o; i++) step();
    if (debug_) printf("keystore scrub done %d at cycle %llu\n", top_->ks_scrub_done_o, (unsigned long long)env_.cycle);
  }

  // key into a slot, by the host window when the keystore is RTL
  // The key is an EC key bound to the curve entry of the jobs that read it.
  bool host_key(int slot, int ring, const Bn& d, int entry) {
    if (!is_rtl(kKeys)) {
      env_.slots[slot].valid = true;
      env_.slots[slot].owner = ring;
      env_.slots[slot].data = d;
      return true;
    }
    uint32_t w[18];
    bn_to_words(d, w, 18);
    for (int i = 0; i < 18; i++) top_->hkey_data_i[i] = w[i];
    top_->hkey_slot_i = slot;
    top_->hkey_ring_i = ring;
    top_->hkey_meta_i = static_cast<uint32_t>(entry & 63) << 5;
    lzp_tb::send(*this, top_->hkey_valid_i, top_->hkey_ready_o, 1000);
    if (debug_) printf("key window: slot %d state %d\n", slot, top_->dbg_slot_state_o);
    bool done = lzp_tb::wait_for(*this, top_->hkey_done_o, 1000) >= 0;
    bool ok = done && top_->hkey_ok_o;
    step();
    return ok;
  }

  ~Harness() {
    top_->final();
    delete top_;
  }

  Env& env() { return env_; }

  // one cycle for the harness's handshakes, with the models around its edge
  void eval() { clock_.eval(); }
  void tick() { step(); }

  // closing line of the run, then the exit code
  int finish() const { return tally.finish(name_); }

  // curve-table entries, from the model or from the RTL's arrays
  bool entry_valid(int entry) {
    if (!is_rtl(kCtab)) return env_.entries[entry].valid;
    return (top_->ct_valid_o >> entry) & 1;
  }
  Bn entry_value(int entry, int index) {
    if (!is_rtl(kCtab)) return env_.entries[entry].val[index];
    top_->ct_peek_addr_i = entry * 16 + index;
    top_->eval();
    return words_to_bn(top_->ct_peek_data_o.data(), 18);
  }
  int entry_ladder_len(int entry) {
    if (!is_rtl(kCtab)) return env_.entries[entry].ladder_len;
    top_->ct_peek_addr_i = entry * 16;
    top_->eval();
    return top_->ct_ladder_len_o;
  }

  // words for the next draws; a word already held on the entropy port must
  // stay there, so it stands in for the first forced word
  void force_words(const std::vector<uint64_t>& words) {
    for (size_t i = have_word_ ? 1 : 0; i < words.size(); i++) env_.forced_words.push_back(words[i]);
  }
  bool port_holds_word() const { return have_word_; }
  void set_perm(uint16_t p) { top_->curve_perm_i = p; }
  void set_watchdog(uint64_t cycles) { max_cycles_ = cycles; }

  enum Inject { kNone, kKill, kSlotLost, kRefused, kTimeout };

  // a word offered at the port in the cycle of the injected event, also
  // while the source is starved
  void offer_with_event(bool on) { offer_with_event_ = on; }

  JobResult run(const Desc& d, int kill_after = -1, Inject what = kKill) {
    JobResult res;
    env_.job = d;
    uint8_t b[64] = {0};
    b[0] = d.opcode;
    b[1] = d.curve;
    b[2] = d.flags;
    b[3] = d.key_slot;
    for (int p = 0; p < 6; p++)
      for (int i = 0; i < 8; i++) b[8 + 8 * p + i] = (d.ptr[p] >> (8 * i)) & 0xff;
    for (int w = 0; w < 16; w++)
      top_->job_desc_i[w] = b[4 * w] | (b[4 * w + 1] << 8) | (b[4 * w + 2] << 16) |
                            ((uint32_t)b[4 * w + 3] << 24);
    top_->job_ring_i = d.ring;
    top_->job_index_i = d.index;
    top_->job_valid_i = 1;
    result_ = &res;
    started_ = false;
    finished_ = false;
    kill_after_ = kill_after;
    inject_ = what;
    uint64_t limit = env_.cycle + max_cycles_;
    while (!finished_ && env_.cycle < limit) step();
    // a job that outlives the cycle watchdog ends the run, so that one hang
    // does not hold every later case for the same number of cycles
    if (!finished_) {
      printf("watchdog: job opcode %d did not finish in %llu cycles\n", d.opcode,
             (unsigned long long)max_cycles_);
      tally.fail();
      exit(finish());
    }
    top_->job_valid_i = 0;
    result_ = nullptr;
    for (int i = 0; i < 4; i++) step();
    return res;
  }

 private:
  uint64_t max_cycles_ = kMaxCycles;

  void drive() {
    uint8_t valid = 0, ready = 0, wen = 0, secret = 0;
    uint64_t dst = 0;
    uint32_t flags = 0;
    for (int k = 0; k < kNumUnits; k++) {
      if (units_[k]->ready()) ready |= 1 << k;
      const Rsp* r = units_[k]->rsp();
      uint32_t w[18] = {0};
      if (r) {
        valid |= 1 << k;
        if (r->wen) wen |= 1 << k;
        if (r->secret) secret |= 1 << k;
        dst |= (uint64_t)(r->dst & 31) << (5 * k);
        flags |= (uint32_t)(r->flags & 15) << (4 * k);
        bn_to_words(r->data, w, 18);
      }
      for (int i = 0; i < 18; i++) top_->rsp_data_i[18 * k + i] = w[i];
    }
    top_->dp_ready_i = ready;
    top_->rsp_valid_i = valid;
    top_->rsp_wen_i = wen;
    top_->rsp_secret_i = secret;
    top_->rsp_dst_i = dst;
    top_->rsp_flags_i = flags;

    const Rsp* rr = units_[kRand]->rsp();
    bool sv = rr && rr->scalar && rr->ready_at == env_.cycle;
    top_->scalar_valid_i = sv;
    top_->scalar_sel_i = sv ? rr->scalar_sel : 0;
    uint32_t sw[20] = {0};
    if (sv) bn_to_words(rr->scalar_value, sw, 20);
    for (int i = 0; i < 20; i++) top_->scalar_value_i[i] = sw[i];

    const CurveParams& c = env_.curve();
    top_->cv_valid_i = c.valid;
    top_->cv_field_i = c.field;
    top_->cv_m_i = c.m;
    top_->cv_k1_i = c.k1;
    top_->cv_k2_i = c.k2;
    top_->cv_k3_i = c.k3;
    top_->cv_pentanomial_i = c.penta;
    top_->cv_folds_i = c.folds;
    top_->cv_p_bits_i = c.p_bits;
    top_->cv_n_bits_i = c.n_bits;
    top_->cv_p_words_i = c.p_words;
    top_->cv_n_words_i = c.n_words;
    top_->cv_cofactor_i = c.cofactor;
    top_->cv_p_n0inv_i = c.p_n0inv;
    top_->cv_n_n0inv_i = c.n_n0inv;
    top_->cv_candidates_i = c.candidates;
    top_->cv_field_candidates_i = c.field_candidates;
    top_->cv_ladder_len_i = c.ladder_len;
    top_->cv_ladder_i = c.ladder;
    top_->cv_field_bytes_i = c.field_bytes;
    top_->cv_scalar_bytes_i = c.scalar_bytes;

    int chunks = c.m <= 192 ? 1 : c.m <= 384 ? 2 : 3;
    env_.lat_g2_mul = 4 + chunks * chunks;
    env_.lat_g2_sqr = 2;
    top_->lat_g2_mul_i = env_.lat_g2_mul;
    top_->lat_g2_sqr_i = env_.lat_g2_sqr;
    top_->lat_gp_p_i = env_.lat_gp(1);
    top_->lat_gp_n_i = env_.lat_gp(2);

    // a word once presented stays until taken, even when the source stops
    bool event_cycle = result_ && started_ && kill_after_ >= 0 &&
                       env_.cycle == start_cycle_ + (uint64_t)kill_after_;
    if (is_rtl(kRand) && !have_word_ && (!env_.starve || (event_cycle && offer_with_event_))) {
      word_ = env_.next_word();
      have_word_ = true;
    }
    top_->rand_waiting_i = !is_rtl(kRand) && units_[kRand]->waiting();
    top_->ent_valid_i = have_word_;
    top_->ent_timeout_i = env_.ent_timeout;
    top_->ent_data_i = word_;
    top_->corrupt_arm_i = kRtl && result_ && started_ && env_.corrupt_after != ~0ull &&
                          env_.cycle == start_cycle_ + env_.corrupt_after;

    top_->dma_idle_i = dma_idle_;
    top_->bus_error_i = bus_error_;
    top_->store_refused_i = refused_;
    top_->slot_lost_i = 0;
    top_->entropy_timeout_i = !is_rtl(kRand) && env_.cycle == env_.timeout_at;
    top_->kill_i = 0;
    if (event_cycle) {
      if (inject_ == kKill) top_->kill_i = 1u << env_.job.ring;
      if (inject_ == kSlotLost) top_->slot_lost_i = 1;
      if (inject_ == kRefused) top_->store_refused_i = 1;
      if (inject_ == kTimeout) top_->entropy_timeout_i = 1;
    }
  }

  void step() {
    drive();
    clock_.eval();

    uint8_t valid = top_->dp_valid_o;
    uint8_t grant = top_->rsp_ready_o;
    Req q;
    q.op = top_->req_op_o;
    q.ctx = top_->req_ctx_o;
    q.dst = top_->req_dst_o;
    q.acc = top_->req_acc_o;
    q.csel = top_->req_csel_o;
    q.swap = top_->req_swap_o;
    q.imm = top_->req_imm_o;
    q.a_secret = top_->req_a_secret_o;
    q.b_secret = top_->req_b_secret_o;
    q.a = words_to_bn(top_->req_a_o.data(), 18);
    q.b = words_to_bn(top_->req_b_o.data(), 18);
    bool accepted = top_->job_valid_i && top_->job_ready_o;
    bool done = top_->done_valid_o && top_->done_ready_i;
    bool ready[kNumUnits];
    for (int k = 0; k < kNumUnits; k++) ready[k] = (top_->dp_ready_o >> k) & 1;
    bool ent_taken = top_->ent_ready_o;
    bool word_taken = ent_taken && have_word_;
    bool draw_cancel = top_->draw_stop_o && top_->rand_waiting_i;

    if (result_ && started_ && debug_) {
      printf("%6llu pc %3d fl %x dv %02x", (unsigned long long)(env_.cycle - start_cycle_),
             top_->dbg_pc_o, top_->dbg_flags_o, valid);
      if (valid) printf(" op %d dst %d a %s b %s", q.op, q.dst, q.a.hex().c_str(), q.b.hex().c_str());
      if (top_->rf_wr_en_o) printf(" W r%d", top_->rf_wr_addr_o);
      printf("\n");
    }
    if (result_ && started_) {
      uint64_t t = env_.cycle - start_cycle_;
      for (int k = 0; k < kNumUnits; k++) {
        if ((valid >> k & 1) && (ready[k] || k == kAlu)) {
          char s[64];
          snprintf(s, sizeof s, "%llu d%d.%d", (unsigned long long)t, k, q.op);
          result_->trace.push_back(s);
          if (k == kGf2 && q.op == 4) result_->mulcx_at.push_back(t);
          if (k == kGfp && q.op == 0) result_->gfp_at.push_back(t);
        }
      }
      if (top_->rf_wr_en_o) {
        char s[64];
        snprintf(s, sizeof s, "%llu w%d", (unsigned long long)t, top_->rf_wr_addr_o);
        result_->trace.push_back(s);
      }
      if (top_->fault_zero_o) result_->fault_zero = true;
      if (top_->quiet_o) result_->quiet_seen = true;
      if (top_->load_open_o) result_->open_seen = true;
      if (word_taken && kill_after_ >= 0 && t >= (uint64_t)kill_after_) result_->words_after_event++;
    }
    if (done && result_ && started_) {
      result_->status = top_->done_status_o;
      result_->cycles = top_->done_cycles_o;
      finished_ = true;
    }

    clock_.tick();

    if (draw_cancel) units_[kRand]->cancel();
    for (int k = 0; k < kNumUnits; k++) {
      if (is_rtl(k)) continue;
      if ((valid >> k & 1) && (ready[k] || k == kAlu)) units_[k]->accept(q);
      if (grant >> k & 1) units_[k]->pop();
    }
    if (ent_taken) have_word_ = false;
    if (kRtl && top_->corrupt_arm_i) env_.corrupt_after = ~0ull;
    if (accepted && result_) {
      started_ = true;
      start_cycle_ = env_.cycle;
      env_.job_start = env_.cycle;
      top_->job_valid_i = 0;
      if (env_.job.opcode == kCurveLoad) env_.staging = CurveParams();
      bus_error_ = false;
    }
    env_.cycle++;
    for (int k = 0; k < kNumUnits; k++) units_[k]->tick();
    env_.job_active = top_->job_active_o;
    env_.job_load = top_->job_load_o;
    // the curve-table model drops the entry of an opened load as the RTL does
    if (!is_rtl(kCtab) && top_->load_open_o && env_.job.curve < 16) env_.entries[env_.job.curve].valid = false;
    if (is_rtl(kCtab)) {
      env_.use_live = true;
      env_.live.field_bytes = top_->ct_field_bytes_o;
      env_.live.scalar_bytes = top_->ct_scalar_bytes_o;
    }
  }

  Vseq_tb_top* top_;
  lzp_tb::Clock<Vseq_tb_top> clock_;
  const char* name_;
  Env env_;
  std::unique_ptr<Unit> units_[kNumUnits];
  bool dma_idle_ = true;
  bool bus_error_ = false;
  bool refused_ = false;
  JobResult* result_ = nullptr;
  bool started_ = false;
  bool finished_ = false;
  uint64_t start_cycle_ = 0;
  int kill_after_ = -1;
  Inject inject_ = kNone;
  uint64_t word_ = 0;
  bool have_word_ = false;
  bool offer_with_event_ = false;
  bool debug_ = getenv("SEQ_DEBUG") != nullptr;
};

// =============================================================================
// OpenSSL reference curves
// =============================================================================

struct RefCurve {
  const char* name;
  EC_GROUP* g;
  Bn poly, a, b, gx, gy, n, h;
  int m, k1, k2, k3;
};

static BN_CTX* ctx() {
  static BN_CTX* c = BN_CTX_new();
  return c;
}

static RefCurve ref_curve(int nid, const char* name) {
  RefCurve r;
  r.name = name;
  r.g = EC_GROUP_new_by_curve_name(nid);
  EC_GROUP_get_curve(r.g, r.poly.get(), r.a.get(), r.b.get(), ctx());
  EC_POINT_get_affine_coordinates(r.g, EC_GROUP_get0_generator(r.g), r.gx.get(), r.gy.get(),
                                  ctx());
  EC_GROUP_get_order(r.g, r.n.get(), ctx());
  EC_GROUP_get_cofactor(r.g, r.h.get(), ctx());
  int arr[6] = {0, 0, 0, 0, 0, 0};
  BN_GF2m_poly2arr(r.poly.get(), arr, 6);
  bool penta = arr[2] != 0;
  r.m = arr[0];
  r.k1 = arr[1];
  r.k2 = penta ? arr[2] : 0;
  r.k3 = penta ? arr[3] : 0;
  return r;
}

static void put_le(Env& env, uint64_t addr, const Bn& v, int len) {
  std::vector<uint8_t> b(len);
  bn_to_le(v, b.data(), len);
  for (int i = 0; i < len; i++) env.mem[addr + i] = b[i];
}

static Bn get_le(Env& env, uint64_t addr, int len) {
  std::vector<uint8_t> b(len);
  for (int i = 0; i < len; i++) b[i] = env.mem.count(addr + i) ? env.mem[addr + i] : 0;
  return le_to_bn(b.data(), len);
}

static void write_block(Env& env, uint64_t base, const RefCurve& c, const Bn* override_b = nullptr,
                        const Bn* override_gy = nullptr) {
  uint8_t h[16] = {0};
  h[0] = 0;
  h[1] = (uint8_t)BN_get_word(c.h.get());
  h[2] = c.m & 0xff;
  h[3] = c.m >> 8;
  h[4] = c.k1 & 0xff;
  h[5] = c.k1 >> 8;
  h[6] = c.k2 & 0xff;
  h[7] = c.k2 >> 8;
  h[8] = c.k3 & 0xff;
  h[9] = c.k3 >> 8;
  for (int i = 0; i < 16; i++) env.mem[base + i] = h[i];
  const Bn* vals[6] = {&c.poly, &c.a, override_b ? override_b : &c.b, &c.gx,
                       override_gy ? override_gy : &c.gy, &c.n};
  for (int i = 0; i < 6; i++) put_le(env, base + 16 + 72 * i, *vals[i], 72);
}

static Bn rand_below(const Bn& n, uint64_t seed) {
  Bn r;
  srand((unsigned)seed);
  do {
    BN_rand_range(r.get(), n.get());
  } while (r.zero());
  return r;
}

// k*P by OpenSSL, false for the point at infinity
static bool ec_mul(EC_GROUP* g, const Bn& k, const Bn& px, const Bn& py, Bn* qx, Bn* qy) {
  EC_POINT* p = EC_POINT_new(g);
  EC_POINT* q = EC_POINT_new(g);
  EC_POINT_set_affine_coordinates(g, p, px.get(), py.get(), ctx());
  EC_POINT_mul(g, q, nullptr, p, k.get(), ctx());
  bool inf = EC_POINT_is_at_infinity(g, q);
  if (!inf) EC_POINT_get_affine_coordinates(g, q, qx->get(), qy->get(), ctx());
  EC_POINT_free(p);
  EC_POINT_free(q);
  return !inf;
}

static void point_of(const RefCurve& c, const Bn& t, Bn* x, Bn* y) {
  ec_mul(c.g, t, c.gx, c.gy, x, y);
}

static int mode_interval(const std::vector<uint64_t>& at) {
  std::map<uint64_t, int> hist;
  for (size_t i = 1; i < at.size(); i++) hist[at[i] - at[i - 1]]++;
  int best = 0, count = 0;
  for (auto& kv : hist)
    if (kv.second > count) {
      count = kv.second;
      best = (int)kv.first;
    }
  return best;
}

// =============================================================================
// Test steps
// =============================================================================

// Jobs of one kind repeated with other keys or scalars. Every one must give
// the right result and follow the dispatch and write trace of the first.
struct Repeats {
  int count = 0;
  bool ok = true;
  bool same = true;
  bool same_cycles = true;
  std::vector<std::string> trace;
  uint32_t cycles = 0;

  // true for the first job, whose figures the caller prints
  bool add(bool passed, const JobResult& r) {
    ok &= passed;
    if (count++ == 0) {
      trace = r.trace;
      cycles = r.cycles;
      return true;
    }
    same &= r.trace == trace;
    same_cycles &= r.cycles == cycles;
    return false;
  }
};

static Desc desc(int opcode, int curve, int ring = 0, int flags = 0, int slot = 0) {
  static int index = 0;
  Desc d;
  d.opcode = opcode;
  d.curve = curve;
  d.ring = ring;
  d.flags = flags;
  d.key_slot = slot;
  d.index = index++;
  d.ptr[0] = kIn0;
  d.ptr[1] = kIn1;
  d.ptr[4] = kOut0;
  return d;
}

static JobResult curve_load(Harness& h, int entry, int ring = 0) {
  Desc d = desc(kCurveLoad, entry, ring);
  d.ptr[0] = kCurveBlock;
  return h.run(d);
}

// points of f-byte coordinates at in0 and out0
static void put_point(Harness& h, int f, const Bn& x, const Bn& y) {
  put_le(h.env(), kIn0, x, f);
  put_le(h.env(), kIn0 + f, y, f);
}

static bool out_is(Harness& h, int f, const Bn& qx, const Bn& qy) {
  return get_le(h.env(), kOut0, f) == qx && get_le(h.env(), kOut0 + f, f) == qy;
}

static void load_point(Harness& h, const RefCurve& c, const Bn& x, const Bn& y) {
  put_point(h, (c.m + 7) / 8, x, y);
}

static void clear_out(Harness& h, int len) {
  for (int i = 0; i < len; i++) h.env().mem[kOut0 + i] = 0xa5;
}

static JobResult point_mul(Harness& h, const RefCurve& c, int entry, const Bn& k, const Bn& px,
                           const Bn& py) {
  int s = (c.n.bits() + 7) / 8;
  load_point(h, c, px, py);
  put_le(h.env(), kIn1, k, s);
  clear_out(h, 2 * ((c.m + 7) / 8));
  return h.run(desc(kPointMul, entry));
}

static bool out_point(Harness& h, const RefCurve& c, const Bn& qx, const Bn& qy) {
  return out_is(h, (c.m + 7) / 8, qx, qy);
}

static void set_slot(Harness& h, int slot, int ring, const Bn& d, int entry) {
  if (!h.host_key(slot, ring, d, entry)) printf("  key window commit to slot %d refused\n", slot);
}

static JobResult ecdh(Harness& h, const RefCurve& c, int entry, int slot, bool cofactor,
                      const Bn& qx, const Bn& qy) {
  load_point(h, c, qx, qy);
  clear_out(h, 2 * ((c.m + 7) / 8));
  return h.run(desc(kEcdh, entry, 0, cofactor ? 1 : 0, slot));
}

struct PrimeRef {
  std::string name;
  EC_GROUP* g;
  Bn p, n, gx, gy;
  int f, s;
  bool coz;  // h*n prime to 6
};

static void prime_point(Harness& h, const PrimeRef& c, const Bn& x, const Bn& y) {
  put_point(h, c.f, x, y);
}

static bool out_point(Harness& h, const PrimeRef& c, const Bn& qx, const Bn& qy) {
  return out_is(h, c.f, qx, qy);
}

static JobResult point_mul(Harness& h, const PrimeRef& c, int entry, const Bn& k, const Bn& px,
                           const Bn& py) {
  prime_point(h, c, px, py);
  put_le(h.env(), kIn1, k, c.s);
  clear_out(h, 2 * c.f);
  return h.run(desc(kPointMul, entry));
}

// k = 1, 0 and n on P, which every field's ladder must handle alike
template <class Curve>
static void small_and_order_scalars(Harness& h, const Curve& c, int entry, const Bn& px,
                                    const Bn& py) {
  std::string n = c.name;
  JobResult r = point_mul(h, c, entry, Bn(1), px, py);
  check(r.status == kOk && out_point(h, c, px, py), n + " POINT_MUL k = 1 gives P");
  r = point_mul(h, c, entry, Bn(0), px, py);
  check(r.status == kPointInfinity, n + " POINT_MUL k = 0 gives POINT_INFINITY, got " +
                                        std::string(status_name(r.status)));
  r = point_mul(h, c, entry, c.n, px, py);
  check(r.status == kScalarRange, n + " POINT_MUL k = n gives SCALAR_RANGE, got " +
                                      std::string(status_name(r.status)));
}

static void test_curve(Harness& h, const RefCurve& c, int entry, bool report_step) {
  std::string n = c.name;
  int f = (c.m + 7) / 8;
  Env& env = h.env();

  // curve load
  write_block(env, kCurveBlock, c);
  JobResult r = curve_load(h, entry);
  check(r.status == kOk, n + " CURVE_LOAD status " + status_name(r.status) + ", " +
                             std::to_string(r.cycles) + " cycles");
  Bn hn, sq, r2, one;
  BN_mul(hn.get(), c.n.get(), c.h.get(), ctx());
  BN_GF2m_mod_sqr(sq.get(), h.entry_value(entry, 9).get(), c.poly.get(), ctx());
  int words = (c.n.bits() + 63) / 64;
  BN_set_word(one.get(), 1);
  BN_lshift(one.get(), one.get(), 64 * words);
  BN_mod(one.get(), one.get(), c.n.get(), ctx());
  BN_mod_sqr(r2.get(), one.get(), c.n.get(), ctx());
  check(h.entry_valid(entry) && h.entry_value(entry, 6) == hn && sq == c.b &&
            h.entry_value(entry, 11) == one && h.entry_value(entry, 8) == r2 &&
            h.entry_ladder_len(entry) == hn.bits() + 64,
        n + " entry constants h*n, sqrt(b), R mod n, R^2 mod n, ladder length");

  // point multiplication, several scalars, one trace
  Bn px, py;
  point_of(c, rand_below(c.n, 7), &px, &py);
  Repeats muls;
  for (int i = 0; i < 4; i++) {
    Bn k = rand_below(c.n, 100 + i);
    Bn qx, qy;
    ec_mul(c.g, k, px, py, &qx, &qy);
    r = point_mul(h, c, entry, k, px, py);
    bool ok = r.status == kOk && out_point(h, c, qx, qy);
    if (!ok) printf("  scalar %d: status %s\n", i, status_name(r.status));
    if (muls.add(ok, r)) {
      printf("  %s POINT_MUL: %u cycles from job accept to done, ladder step period %d cycles\n",
             c.name, r.cycles, mode_interval(r.mulcx_at));
      if (report_step) {
        check(mode_interval(r.mulcx_at) <= 13,
              n + " ladder step period " + std::to_string(mode_interval(r.mulcx_at)) +
                  " cycles (limit 13, aim 12)");
        check(r.cycles <= 4000, n + " POINT_MUL " + std::to_string(r.cycles) +
                                    " sequencer cycles (target 4,000 at the ports)");
      }
      check(r.quiet_seen, n + " quiet window raised during the ladder");
    }
  }
  check(muls.ok, n + " POINT_MUL matches OpenSSL for 4 random scalars");
  check(muls.same && muls.same_cycles,
        n + " POINT_MUL dispatch and write trace identical for 4 scalars");

  // special scalars
  Bn nm1, qx, qy;
  BN_sub(nm1.get(), c.n.get(), BN_value_one());
  ec_mul(c.g, nm1, px, py, &qx, &qy);
  r = point_mul(h, c, entry, nm1, px, py);
  check(r.status == kOk && out_point(h, c, qx, qy), n + " POINT_MUL k = n-1 gives -P");
  small_and_order_scalars(h, c, entry, px, py);

  // invalid inputs
  Bn bad_y = bn_xor(py, Bn(1));
  r = point_mul(h, c, entry, Bn(5), px, bad_y);
  check(r.status == kPointInvalid, n + " POINT_MUL point off the curve gives POINT_INVALID");
  Bn big;
  BN_set_bit(big.get(), c.m);
  r = point_mul(h, c, entry, Bn(5), bn_xor(px, big), py);
  check(r.status == kPointInvalid, n + " POINT_MUL x >= 2^m gives POINT_INVALID");
  Bn sqb = h.entry_value(entry, 9);
  r = point_mul(h, c, entry, Bn(5), Bn(0), sqb);
  check(r.status == kPointInvalid, n + " POINT_MUL x = 0 gives POINT_INVALID");

  // VALIDATE
  load_point(h, c, px, py);
  r = h.run(desc(kValidate, entry));
  check(r.status == kOk, n + " VALIDATE of a subgroup point gives OK, got " +
                             std::string(status_name(r.status)));
  load_point(h, c, px, bad_y);
  r = h.run(desc(kValidate, entry, 0, 1));
  check(r.status == kPointInvalid, n + " VALIDATE of a point off the curve gives POINT_INVALID");
  Bn tx, ty;
  {
    EC_POINT* p = EC_POINT_new(c.g);
    EC_POINT* t = EC_POINT_new(c.g);
    EC_POINT_set_affine_coordinates(c.g, p, px.get(), py.get(), ctx());
    EC_POINT_set_affine_coordinates(c.g, t, Bn(0).get(), sqb.get(), ctx());
    EC_POINT_add(c.g, p, p, t, ctx());
    EC_POINT_get_affine_coordinates(c.g, p, tx.get(), ty.get(), ctx());
    load_point(h, c, tx, ty);
    r = h.run(desc(kValidate, entry));
    check(r.status == kPointInvalid,
          n + " VALIDATE of P plus the 2-torsion point gives POINT_INVALID, got " +
              std::string(status_name(r.status)));
    EC_POINT_free(p);
    EC_POINT_free(t);
  }

  // ECDH, plain and cofactor
  Bn qpx, qpy;
  point_of(c, rand_below(c.n, 55), &qpx, &qpy);
  for (int cof = 0; cof < 2; cof++) {
    Repeats keys;
    for (int i = 0; i < 3; i++) {
      Bn d = rand_below(c.n, 200 + 10 * cof + i), k = d, sx, sy;
      if (cof) BN_mul(k.get(), d.get(), c.h.get(), ctx());
      ec_mul(c.g, k, qpx, qpy, &sx, &sy);
      set_slot(h, 3, 0, d, entry);
      r = ecdh(h, c, entry, 3, cof, qpx, qpy);
      bool one_ok = r.status == kOk && get_le(env, kOut0, f) == sx;
      if (!one_ok) printf("  ecdh %d/%d: status %s\n", cof, i, status_name(r.status));
      if (keys.add(one_ok, r))
        printf("  %s ECDH %s: %u cycles\n", c.name, cof ? "cofactor" : "plain", r.cycles);
    }
    std::string mode = cof ? "cofactor" : "plain";
    check(keys.ok, n + " ECDH " + mode + " matches OpenSSL for 3 keys");
    check(keys.same, n + " ECDH " + mode + " trace identical for 3 keys");
  }

  // peer point outside the subgroup
  {
    Bn d = rand_below(c.n, 400), k, sx2, sy2;
    BN_mul(k.get(), d.get(), c.h.get(), ctx());
    ec_mul(c.g, k, tx, ty, &sx2, &sy2);
    set_slot(h, 3, 0, d, entry);
    r = ecdh(h, c, entry, 3, false, tx, ty);
    check(r.status == kPointInvalid, n + " plain ECDH with a peer outside the subgroup gives POINT_INVALID");
    r = ecdh(h, c, entry, 3, true, tx, ty);
    check(r.status == kOk && get_le(env, kOut0, f) == sx2,
          n + " cofactor ECDH with a peer outside the subgroup matches OpenSSL");
  }

  // key errors
  set_slot(h, 4, 2, Bn(7), entry);
  r = ecdh(h, c, entry, 4, false, qpx, qpy);
  check(r.status == kKeyError, n + " ECDH with a slot of another ring gives KEY_ERROR");
  set_slot(h, 5, 0, c.n, entry);
  r = ecdh(h, c, entry, 5, false, qpx, qpy);
  check(r.status == kKeyError, n + " ECDH with key >= n gives KEY_ERROR");

  // scalar and key ranges come before the point checks and the subgroup ladder
  r = point_mul(h, c, entry, c.n, px, bad_y);
  check(r.status == kScalarRange, n + " POINT_MUL k = n with a point off the curve gives SCALAR_RANGE, got " +
                                      std::string(status_name(r.status)));
  set_slot(h, 6, 0, c.n, entry);
  load_point(h, c, px, bad_y);
  r = h.run(desc(kPointMul, entry, 0, 8, 6));
  check(r.status == kKeyError, n + " POINT_MUL slot k = n with a point off the curve gives KEY_ERROR, got " +
                                   std::string(status_name(r.status)));
  r = ecdh(h, c, entry, 5, false, qpx, bn_xor(qpy, Bn(1)));
  check(r.status == kKeyError, n + " ECDH d = n with a peer off the curve gives KEY_ERROR, got " +
                                   std::string(status_name(r.status)));
  r = ecdh(h, c, entry, 5, false, tx, ty);
  check(r.status == kKeyError && r.cycles < 500,
        n + " plain ECDH d = n with a peer outside the subgroup gives KEY_ERROR before the ladder, got " +
            std::string(status_name(r.status)) + " after " + std::to_string(r.cycles) + " cycles");

  // early-end events on ECDH, which uses a key slot
  Bn d0 = rand_below(c.n, 300), k0 = d0, sx, sy;
  set_slot(h, 3, 0, d0, entry);
  BN_mul(k0.get(), d0.get(), c.h.get(), ctx());
  ec_mul(c.g, k0, qpx, qpy, &sx, &sy);
  JobResult base = ecdh(h, c, entry, 3, true, qpx, qpy);
  load_point(h, c, qpx, qpy);
  r = h.run(desc(kEcdh, entry, 0, 1, 3), 1500, Harness::kSlotLost);
  check(r.status == kKeyZeroized, n + " slot zeroized in the ladder gives KEY_ZEROIZED, got " +
                                      std::string(status_name(r.status)));
  set_slot(h, 3, 0, d0, entry);
  r = h.run(desc(kEcdh, entry, 0, 1, 3), 2, Harness::kSlotLost);
  check(r.status == kKeyZeroized, n + " slot zeroized before the key read gives KEY_ZEROIZED, got " +
                                      std::string(status_name(r.status)));
  set_slot(h, 3, 0, d0, entry);
  r = h.run(desc(kEcdh, entry, 0, 1, 3), 1500, Harness::kRefused);
  check(r.status == kFault && r.fault_zero,
        n + " refused store gives FAULT with the slot zeroized, got " +
            std::string(status_name(r.status)));
  set_slot(h, 3, 0, d0, entry);
  r = h.run(desc(kEcdh, entry, 0, 1, 3), 1500, Harness::kTimeout);
  check(r.status == kEntropyError, n + " entropy timeout gives ENTROPY_ERROR, got " +
                                       std::string(status_name(r.status)));
  set_slot(h, 3, 0, d0, entry);
  env.corrupt_after = base.cycles - 100;
  clear_out(h, f);
  r = h.run(desc(kEcdh, entry, 0, 1, 3));
  env.corrupt_after = ~0ull;
  bool zero_out = true;
  for (int i = 0; i < f; i++) zero_out &= env.mem[kOut0 + i] == 0xa5;
  check(r.status == kFault && r.fault_zero && zero_out,
        n + " failed release check gives FAULT, no output and the slot zeroized, got " +
            std::string(status_name(r.status)));
  set_slot(h, 3, 0, d0, entry);
  env.mem_error[kIn0 & ~0xfffull] = true;
  r = h.run(desc(kEcdh, entry, 0, 1, 3));
  env.mem_error.clear();
  check(r.status == kBusError, n + " load error gives BUS_ERROR, got " +
                                   std::string(status_name(r.status)));

  // entropy source stops, then recovers
  env.starve = true;
  env.ent_timeout = 400;
  set_slot(h, 3, 0, d0, entry);
  r = ecdh(h, c, entry, 3, true, qpx, qpy);
  env.starve = false;
  env.ent_timeout = 0x100000;
  check(r.status == kEntropyError, n + " starved entropy source gives ENTROPY_ERROR, got " +
                                       std::string(status_name(r.status)));
  int timed_out = (int)r.cycles;
  r = ecdh(h, c, entry, 3, true, qpx, qpy);
  check(r.status == kOk && get_le(env, kOut0, f) == sx,
        n + " ECDH after an entropy timeout matches OpenSSL");

  // An abort or a zeroize ends a draw that waits for entropy at once, takes
  // no word, also one offered in the edge of the stop, and gives the stop's
  // status. The starved job above timed out after timed_out cycles, so a
  // stop 300 cycles earlier lands in the wait, and the job must end long
  // before the 400-cycle timeout would.
  struct DrawStop {
    Harness::Inject what;
    int status;
    const char* name;
  };
  const int stop_at = timed_out - 300;
  h.offer_with_event(true);
  for (int timeout : {400, 0}) {
    for (const DrawStop& s : {DrawStop{Harness::kKill, kAborted, "abort"},
                              DrawStop{Harness::kSlotLost, kKeyZeroized, "zeroize"}}) {
      env.starve = true;
      env.ent_timeout = timeout;
      set_slot(h, 3, 0, d0, entry);
      load_point(h, c, qpx, qpy);
      clear_out(h, 2 * f);
      r = h.run(desc(kEcdh, entry, 0, 1, 3), stop_at, s.what);
      env.starve = false;
      env.ent_timeout = 0x100000;
      bool untouched = true;
      for (int i = 0; i < 2 * f; i++) untouched &= env.mem[kOut0 + i] == 0xa5;
      bool held = !is_rtl(kRand) || h.port_holds_word();
      std::string setting = "ENT_TIMEOUT " + std::to_string(timeout);
      check(r.status == s.status && (int)r.cycles < stop_at + 100 && r.words_after_event == 0 && held &&
                untouched,
            n + " " + s.name + " of a starved draw with " + setting + " ends the job at once with " +
                status_name(s.status) + " and leaves the word of its edge, got " + status_name(r.status) +
                " after " + std::to_string((int)r.cycles - stop_at) + " cycles, " +
                std::to_string(r.words_after_event) + " words taken" + (held ? "" : ", word gone"));
      set_slot(h, 3, 0, d0, entry);
      r = ecdh(h, c, entry, 3, true, qpx, qpy);
      check(r.status == kOk && get_le(env, kOut0, f) == sx,
            n + " ECDH after the " + s.name + " of a starved draw with " + setting +
                " matches OpenSSL");
    }
  }
  h.offer_with_event(false);

  // a zero field candidate is redrawn
  set_slot(h, 3, 0, d0, entry);
  std::vector<uint64_t> forced(1 + (c.m + 63) / 64, 0);
  forced[0] = 0x1234;
  h.force_words(forced);
  r = ecdh(h, c, entry, 3, true, qpx, qpy);
  check(r.status == kOk && get_le(env, kOut0, f) == sx && r.cycles > base.cycles,
        n + " zero RN_FIELD candidate is redrawn and the result still matches");

  // abort in the ladder
  Desc d = desc(kPointMul, entry);
  put_le(env, kIn1, Bn(12345), (c.n.bits() + 7) / 8);
  load_point(h, c, px, py);
  r = h.run(d, 1000);
  check(r.status == kAborted, n + " ring abort in the ladder gives ABORTED, got " +
                                  std::string(status_name(r.status)));

  // a scalar from memory reads no slot, so a zeroize of the slot named in the
  // descriptor does not stop the job, and a refused store zeroizes nothing
  Desc memory_scalar = desc(kPointMul, entry, 0, 0, 6);
  put_le(env, kIn1, Bn(12345), (c.n.bits() + 7) / 8);
  load_point(h, c, px, py);
  r = h.run(memory_scalar, 1000, Harness::kSlotLost);
  check(r.status == kOk, n + " slot zeroize during POINT_MUL with a memory scalar leaves it OK, got " +
                             std::string(status_name(r.status)));
  memory_scalar = desc(kPointMul, entry, 0, 0, 6);
  r = h.run(memory_scalar, 1000, Harness::kRefused);
  check(r.status == kFault && !r.fault_zero,
        n + " refused store of POINT_MUL with a memory scalar gives FAULT and zeroizes no slot, got " +
            std::string(status_name(r.status)));
}

// =============================================================================
// KEYGEN
// =============================================================================

// Q from KEYGEN into slots 10 to 12 against d*G, with d read back by
// POINT_MUL from the slot. Returns the cycles of the first KEYGEN.
template <class Curve>
static uint32_t keygen_slots(Harness& h, const Curve& c, int f, int entry) {
  std::string n = c.name;
  Env& env = h.env();
  Repeats keys;
  for (int i = 0; i < 3; i++) {
    int slot = 10 + i;
    clear_out(h, 2 * f);
    JobResult r = h.run(desc(kKeygen, entry, 0, 0, slot));
    Bn qx = get_le(env, kOut0, f), qy = get_le(env, kOut0 + f, f);
    bool one = r.status == kOk;
    EC_POINT* q = EC_POINT_new(c.g);
    one = one && EC_POINT_set_affine_coordinates(c.g, q, qx.get(), qy.get(), ctx()) == 1 &&
          EC_POINT_is_on_curve(c.g, q, ctx()) == 1;
    EC_POINT_free(q);
    if (!is_rtl(kKeys)) {
      Bn d = env.slots[slot].data, ex, ey;
      one = one && !d.zero() && d < c.n && ec_mul(c.g, d, c.gx, c.gy, &ex, &ey) && ex == qx &&
            ey == qy;
    }
    put_point(h, f, c.gx, c.gy);
    clear_out(h, 2 * f);
    JobResult p = h.run(desc(kPointMul, entry, 0, 8, slot));
    one = one && p.status == kOk && out_is(h, f, qx, qy);
    if (!one) printf("  keygen %d: status %s, readback %s\n", i, status_name(r.status),
                     status_name(p.status));
    if (keys.add(one, r)) printf("  %s KEYGEN: %u cycles\n", n.c_str(), r.cycles);
  }
  check(keys.ok, n + " KEYGEN Q = d*G by OpenSSL and by POINT_MUL from the slot, 3 keys");
  check(keys.same, n + " KEYGEN dispatch and write trace identical for 3 keys");
  return keys.cycles;
}

static void test_keygen(Harness& h, const RefCurve& c, int entry) {
  std::string n = c.name;
  Env& env = h.env();
  int f = (c.m + 7) / 8;
  uint32_t cycles0 = keygen_slots(h, c, f, entry);

  // FAULT over an old key of the ring: the destination slot is zeroized
  env.corrupt_after = cycles0 - 100;
  clear_out(h, 2 * f);
  JobResult r = h.run(desc(kKeygen, entry, 0, 0, 10));
  env.corrupt_after = ~0ull;
  bool no_q = true;
  for (int i = 0; i < 2 * f; i++) no_q &= env.mem[kOut0 + i] == 0xa5;
  check(r.status == kFault && r.fault_zero && no_q,
        n + " KEYGEN with a failed release check gives FAULT, stores nothing and zeroizes its slot, got " +
            std::string(status_name(r.status)));
  set_slot(h, 10, 0, Bn(7), entry);
  r = h.run(desc(kKeygen, entry, 0, 0, 10), 1000, Harness::kRefused);
  check(r.status == kFault && r.fault_zero,
        n + " KEYGEN with a refused store gives FAULT and zeroizes its slot, got " +
            std::string(status_name(r.status)));

  // slot of another ring
  set_slot(h, 20, 2, Bn(7), entry);
  clear_out(h, 2 * f);
  r = h.run(desc(kKeygen, entry, 0, 0, 20));
  bool untouched = true;
  for (int i = 0; i < 2 * f; i++) untouched &= env.mem[kOut0 + i] == 0xa5;
  check(r.status == kKeyError && untouched,
        n + " KEYGEN into a slot of another ring gives KEY_ERROR and stores nothing, got " +
            std::string(status_name(r.status)));
}

// =============================================================================
// Prime and Montgomery curve loads
// =============================================================================

struct PrimeCurve {
  const char* name;
  int field, h;
  Bn p, a, b, gx, gy, n;
};

static void write_prime_block(Env& env, uint64_t base, const PrimeCurve& c, bool bad_gy) {
  for (int i = 0; i < 16; i++) env.mem[base + i] = 0;
  env.mem[base + 0] = c.field;
  env.mem[base + 1] = c.h;
  Bn gy = bad_gy ? bn_xor(c.gy, Bn(4)) : c.gy;
  const Bn* vals[6] = {&c.p, &c.a, &c.b, &c.gx, &gy, &c.n};
  for (int i = 0; i < 6; i++) put_le(env, base + 16 + 72 * i, *vals[i], 72);
}

static Bn mont_r(const Bn& m, bool squared) {
  Bn r(1);
  BN_lshift(r.get(), r.get(), 64 * ((m.bits() + 63) / 64));
  BN_mod(r.get(), r.get(), m.get(), ctx());
  if (squared) BN_mod_sqr(r.get(), r.get(), m.get(), ctx());
  return r;
}

static void test_prime_load(Harness& h, const PrimeCurve& c, int entry) {
  Env& env = h.env();
  std::string n = c.name;
  write_prime_block(env, kCurveBlock, c, false);
  JobResult r = curve_load(h, entry);
  check(r.status == kOk, n + " CURVE_LOAD status " + status_name(r.status) + ", " +
                             std::to_string(r.cycles) + " cycles");
  Bn hn(c.n);
  BN_mul_word(hn.get(), c.h);
  check(h.entry_valid(entry) && h.entry_value(entry, 6) == hn &&
            h.entry_value(entry, 10) == mont_r(c.p, false) &&
            h.entry_value(entry, 7) == mont_r(c.p, true) &&
            h.entry_value(entry, 11) == mont_r(c.n, false) &&
            h.entry_value(entry, 8) == mont_r(c.n, true),
        n + " entry constants h*n, R and R^2 mod p and mod n");
  write_prime_block(env, kCurveBlock, c, true);
  r = curve_load(h, entry + 1);
  if (c.field == 2) {
    check(r.status == kOk && h.entry_valid(entry + 1),
          n + " CURVE_LOAD ignores Gy of a Montgomery curve, got " + status_name(r.status));
  } else {
    check(r.status == kCurveError && !h.entry_valid(entry + 1),
          n + " CURVE_LOAD with G off the curve gives CURVE_ERROR");
  }
}

// Weierstrass curve of an OpenSSL group, with the cofactor of the block header
static PrimeCurve prime_of(EC_GROUP* g, const char* name, int h) {
  PrimeCurve c;
  c.name = name;
  c.field = 1;
  c.h = h;
  EC_GROUP_get_curve(g, c.p.get(), c.a.get(), c.b.get(), ctx());
  EC_POINT_get_affine_coordinates(g, EC_GROUP_get0_generator(g), c.gx.get(), c.gy.get(), ctx());
  EC_GROUP_get_order(g, c.n.get(), ctx());
  return c;
}

static PrimeCurve named_prime(int nid, const char* name, int h) {
  EC_GROUP* g = EC_GROUP_new_by_curve_name(nid);
  PrimeCurve c = prime_of(g, name, h);
  EC_GROUP_free(g);
  return c;
}

// a refused block leaves its entry invalid, even one that held a valid curve
static void expect_refused(Harness& h, const PrimeCurve& c, int entry, const std::string& what,
                           uint32_t max_cycles = 0) {
  write_prime_block(h.env(), kCurveBlock, c, false);
  JobResult r = curve_load(h, entry);
  bool fast = max_cycles == 0 || r.cycles <= max_cycles;
  check(r.status == kCurveError && !h.entry_valid(entry) && fast,
        "CURVE_LOAD " + what + " gives CURVE_ERROR and an invalid entry, got " +
            status_name(r.status) + " after " + std::to_string(r.cycles) + " cycles");
}

// Prime loads that must be refused. The limit on the cycle count shows that
// a singular curve is caught before the ladder.
static void test_prime_refusals(Harness& h, const PrimeCurve& p256) {
  Bn two(2), three(3);
  PrimeCurve c = p256;

  // y^2 = x^3 - 3x + 2 = (x - 1)^2 (x + 2), with G = (2, 2) on it
  BN_sub(c.a.get(), p256.p.get(), three.get());
  c.b = Bn(2);
  c.gx = Bn(2);
  c.gy = Bn(2);
  expect_refused(h, c, 8, "of a singular P-256 curve, 4a^3 + 27b^2 = 0", 20000);

  // y^2 = x^3, with G = (1, 1)
  c.a = Bn(0);
  c.b = Bn(0);
  c.gx = Bn(1);
  c.gy = Bn(1);
  expect_refused(h, c, 8, "of the cusp y^2 = x^3", 20000);

  // a wrong order, odd and of the same length
  c = p256;
  BN_add_word(c.n.get(), 2);
  expect_refused(h, c, 8, "of P-256 with n + 2 as the order");
  c = p256;
  BN_sub_word(c.n.get(), 2);
  expect_refused(h, c, 9, "of P-256 with n - 2 as the order");

  // b and Gy range checks stay on a Weierstrass curve
  c = p256;
  c.b = p256.p;
  expect_refused(h, c, 9, "of P-256 with b = p", 20000);
}

// G on the curve but outside the subgroup of order n, so n*G != O
static void test_subgroup_refusal(Harness& h, const PrimeCurve& c, EC_GROUP* g) {
  PrimeCurve bad = c;
  EC_POINT* p = EC_POINT_new(g);
  EC_POINT* q = EC_POINT_new(g);
  bool found = false;
  for (uint64_t x = 2; x < 200 && !found; x++) {
    if (EC_POINT_set_compressed_coordinates(g, p, Bn(x).get(), 0, ctx()) != 1) continue;
    EC_POINT_mul(g, q, nullptr, p, c.n.get(), ctx());
    if (EC_POINT_is_at_infinity(g, q)) continue;
    EC_POINT_get_affine_coordinates(g, p, bad.gx.get(), bad.gy.get(), ctx());
    found = true;
  }
  EC_POINT_free(p);
  EC_POINT_free(q);
  check(found, c.name + std::string(" point outside the subgroup found"));
  if (found) expect_refused(h, bad, 15, std::string("of ") + c.name + " with G outside the subgroup");
}

// Montgomery loads: A^2 = 4 is refused, b and Gy are ignored
static void test_mont_refusals(Harness& h, const PrimeCurve& c25519) {
  PrimeCurve c = c25519;
  c.a = Bn(2);
  expect_refused(h, c, 11, "of a Montgomery curve with A = 2", 20000);
  BN_sub(c.a.get(), c25519.p.get(), Bn(2).get());
  expect_refused(h, c, 11, "of a Montgomery curve with A = p - 2", 20000);
  c = c25519;
  c.a = c25519.p;
  expect_refused(h, c, 11, "of a Montgomery curve with A = p", 20000);

  c = c25519;
  c.b = Bn(0);
  c.gy = Bn(0);
  write_prime_block(h.env(), kCurveBlock, c, false);
  JobResult r = curve_load(h, 11);
  check(r.status == kOk && h.entry_valid(11),
        "curve25519 CURVE_LOAD with b = 0 and Gy = 0 gives OK, got " +
            std::string(status_name(r.status)));
  c.b = c25519.p;
  BN_lshift(c.gy.get(), c25519.p.get(), 2);
  write_prime_block(h.env(), kCurveBlock, c, false);
  r = curve_load(h, 11);
  check(r.status == kOk && h.entry_valid(11),
        "curve25519 CURVE_LOAD with b and Gy above p gives OK, got " +
            std::string(status_name(r.status)));
}

// =============================================================================
// Prime Weierstrass programs
// =============================================================================

static void test_prime_ops(Harness& h, const PrimeRef& c, int entry) {
  std::string n = c.name;
  Env& env = h.env();
  Bn px, py, qx, qy;
  ec_mul(c.g, rand_below(c.n, 607), c.gx, c.gy, &px, &py);

  // POINT_MUL, several scalars, one trace
  Repeats muls;
  for (int i = 0; i < 3; i++) {
    Bn k = rand_below(c.n, 610 + i);
    ec_mul(c.g, k, px, py, &qx, &qy);
    JobResult r = point_mul(h, c, entry, k, px, py);
    bool one = r.status == kOk && out_point(h, c, qx, qy);
    if (!one) printf("  scalar %d: status %s\n", i, status_name(r.status));
    if (muls.add(one, r)) {
      // 11 products a co-Z step and 20 an XZ step, so the period is the
      // commonest spacing of every 11th or 20th product
      size_t stride = c.coz ? 11 : 20;
      std::vector<uint64_t> steps;
      for (size_t j = 0; j < r.gfp_at.size(); j += stride) steps.push_back(r.gfp_at[j]);
      printf("  %s POINT_MUL: %u cycles, ladder step period %d cycles\n", c.name.c_str(), r.cycles,
             mode_interval(steps));
    }
  }
  check(muls.ok, n + " POINT_MUL matches OpenSSL for 3 random scalars");
  check(muls.same, n + " POINT_MUL dispatch and write trace identical for 3 scalars");

  // special scalars
  Bn nm1;
  BN_sub(nm1.get(), c.n.get(), BN_value_one());
  ec_mul(c.g, nm1, px, py, &qx, &qy);
  JobResult r = point_mul(h, c, entry, nm1, px, py);
  check(r.status == kOk && out_point(h, c, qx, qy), n + " POINT_MUL k = n-1 gives -P, got " +
                                                        std::string(status_name(r.status)));
  small_and_order_scalars(h, c, entry, px, py);

  // invalid inputs
  r = point_mul(h, c, entry, Bn(5), px, bn_xor(py, Bn(1)));
  check(r.status == kPointInvalid, n + " POINT_MUL point off the curve gives POINT_INVALID");
  Bn xp;
  BN_add(xp.get(), px.get(), c.p.get());
  r = point_mul(h, c, entry, Bn(5), xp, py);
  check(r.status == kPointInvalid, n + " POINT_MUL x >= p gives POINT_INVALID");

  // VALIDATE
  prime_point(h, c, px, py);
  r = h.run(desc(kValidate, entry));
  check(r.status == kOk, n + " VALIDATE of a curve point gives OK, got " +
                             std::string(status_name(r.status)));
  prime_point(h, c, Bn(0), Bn(0));
  r = h.run(desc(kValidate, entry));
  check(r.status == kPointInvalid, n + " VALIDATE of the all-zero encoding gives POINT_INVALID");
  prime_point(h, c, px, bn_xor(py, Bn(2)));
  r = h.run(desc(kValidate, entry));
  check(r.status == kPointInvalid, n + " VALIDATE of a point off the curve gives POINT_INVALID");

  // ECDH
  Repeats keys;
  for (int i = 0; i < 3; i++) {
    Bn d = rand_below(c.n, 620 + i), sx, sy;
    ec_mul(c.g, d, px, py, &sx, &sy);
    set_slot(h, 3, 0, d, entry);
    prime_point(h, c, px, py);
    clear_out(h, 2 * c.f);
    r = h.run(desc(kEcdh, entry, 0, 0, 3));
    bool one = r.status == kOk && get_le(env, kOut0, c.f) == sx;
    if (!one) printf("  ecdh %d: status %s\n", i, status_name(r.status));
    if (keys.add(one, r)) printf("  %s ECDH: %u cycles\n", c.name.c_str(), r.cycles);
  }
  check(keys.ok, n + " ECDH matches OpenSSL for 3 keys");
  check(keys.same, n + " ECDH trace identical for 3 keys");
  set_slot(h, 5, 0, c.n, entry);
  prime_point(h, c, px, py);
  r = h.run(desc(kEcdh, entry, 0, 0, 5));
  check(r.status == kKeyError, n + " ECDH with key >= n gives KEY_ERROR");

  // scalar and key ranges come before the point checks
  r = point_mul(h, c, entry, c.n, px, bn_xor(py, Bn(1)));
  check(r.status == kScalarRange, n + " POINT_MUL k = n with a point off the curve gives SCALAR_RANGE, got " +
                                      std::string(status_name(r.status)));
  prime_point(h, c, px, bn_xor(py, Bn(1)));
  r = h.run(desc(kPointMul, entry, 0, 8, 5));
  check(r.status == kKeyError, n + " POINT_MUL slot k = n with a point off the curve gives KEY_ERROR, got " +
                                   std::string(status_name(r.status)));
  prime_point(h, c, xp, py);
  r = h.run(desc(kEcdh, entry, 0, 0, 5));
  check(r.status == kKeyError, n + " ECDH d = n with x >= p gives KEY_ERROR, got " +
                                   std::string(status_name(r.status)));

  // a corrupted product in the ladder, model build only: the RTL hook hits lzp_gf2mul
  if (!kRtl) {
    Bn d = rand_below(c.n, 630);
    set_slot(h, 3, 0, d, entry);
    prime_point(h, c, px, py);
    clear_out(h, 2 * c.f);
    env.corrupt_after = 20000;
    r = h.run(desc(kEcdh, entry, 0, 0, 3));
    env.corrupt_after = ~0ull;
    bool untouched = true;
    for (int i = 0; i < c.f; i++) untouched &= env.mem[kOut0 + i] == 0xa5;
    check(r.status == kFault && r.fault_zero && untouched,
          n + " ECDH with a corrupted ladder product gives FAULT, no output and the slot " +
              "zeroized, got " +
              std::string(status_name(r.status)));
  }

  // KEYGEN, read back by POINT_MUL from the slot
  uint32_t kcycles = keygen_slots(h, c, c.f, entry);

  // FAULT over an old key of the ring, model build only as above
  if (!kRtl) {
    env.corrupt_after = kcycles / 2;
    clear_out(h, 2 * c.f);
    r = h.run(desc(kKeygen, entry, 0, 0, 10));
    env.corrupt_after = ~0ull;
    bool untouched = true;
    for (int i = 0; i < 2 * c.f; i++) untouched &= env.mem[kOut0 + i] == 0xa5;
    check(r.status == kFault && r.fault_zero && untouched,
          n + " KEYGEN with a corrupted ladder product gives FAULT, no output and its slot zeroized, got " +
              std::string(status_name(r.status)));
  }
}

static bool sig_verifies(EC_GROUP* g, const Bn& n, const Bn& d, const Bn& e, const Bn& r,
                         const Bn& s);

// words that make a key or nonce draw return k: k, then rejected zeros
static std::vector<uint64_t> draw_words(const Bn& n, const Bn& k) {
  std::vector<uint64_t> out;
  int bits = n.bits(), words = (bits + 63) / 64, ones = 0;
  while (ones < bits && BN_is_bit_set(n.get(), bits - 1 - ones)) ones++;
  int candidates = (33 + ones - 1) / ones;
  for (int c = 0; c < candidates; c++)
    for (int w = 0; w < words; w++) {
      uint64_t v = 0;
      for (int b = 0; b < 64 && c == 0; b++)
        if (BN_is_bit_set(k.get(), 64 * w + b)) v |= 1ull << b;
      out.push_back(v);
    }
  return out;
}

// Makes the next job take `words` first. With lzp_rand as RTL the entropy
// port already holds a word, so a sect163k1 KEYGEN on entry 0 takes it and
// the 102 words behind it (33 key candidates of three words, the blinding
// word and one field candidate) before the queued words come up.
static void force_next(Harness& h, const std::vector<uint64_t>& words) {
  Env& env = h.env();
  env.forced_words.clear();
  std::vector<uint64_t> all(99, 1);
  all.push_back(0);
  all.insert(all.end(), 3, 1);
  all.insert(all.end(), words.begin(), words.end());
  h.force_words(all);
  JobResult r = h.run(desc(kKeygen, 0, 0, 0, 26));
  if (r.status != kOk || env.forced_words.size() + (h.port_holds_word() ? 1 : 0) != words.size())
    printf("  entropy alignment: KEYGEN %s, %zu words left\n", status_name(r.status),
           env.forced_words.size());
}

// Groups of the edge cases, each one part of the run
enum EdgeGroup { kEdgeMemory = 1, kEdgeSlot = 2, kEdgeDraw = 4, kEdgeAll = 7 };

// Scalars next to 0, n/2 and n with blinding words 0, 1 and 2^64 - 1, where the
// co-Z ladder's last steps pass through O or through points with equal x.
static void test_prime_edges(Harness& h, const PrimeRef& c, int entry, bool full,
                             int groups = kEdgeAll) {
  std::string n = c.name;
  Env& env = h.env();
  Bn px, py, qx, qy;
  ec_mul(c.g, rand_below(c.n, 640), c.gx, c.gy, &px, &py);
  Bn half, nm1, nm2, half1;
  BN_sub(nm1.get(), c.n.get(), BN_value_one());
  BN_sub(nm2.get(), nm1.get(), BN_value_one());
  BN_rshift1(half.get(), c.n.get());
  BN_add(half1.get(), half.get(), BN_value_one());
  std::vector<Bn> scalars = {Bn(0), Bn(1), Bn(2), nm2, nm1};
  if (full) {
    scalars.push_back(Bn(3));
    scalars.push_back(half);
    scalars.push_back(half1);
  }
  const uint64_t blinds[3] = {0, 1, ~0ull};

  // POINT_MUL from memory, one trace for every result that is not O
  bool ok = true, same = true;
  std::vector<std::string> trace0;
  if (groups & kEdgeMemory) {
    for (const Bn& k : scalars)
      for (uint64_t r : blinds) {
        force_next(h, {r});
        JobResult res = point_mul(h, c, entry, k, px, py);
        bool inf = !ec_mul(c.g, k, px, py, &qx, &qy);
        bool one = inf ? res.status == kPointInfinity : res.status == kOk && out_point(h, c, qx, qy);
        if (!one)
          printf("  POINT_MUL k = %s, r = %llx: status %s\n", k.hex().c_str(),
                 (unsigned long long)r, status_name(res.status));
        ok &= one;
        if (!inf && trace0.empty()) trace0 = res.trace;
        if (!inf) same &= res.trace == trace0;
      }
    check(ok, n + " POINT_MUL with scalars 0, 1, 2, n-2, n-1" + (full ? ", 3, (n-1)/2, (n+1)/2" : "") +
                  " and blinding words 0, 1, 2^64-1 matches OpenSSL");
    check(same, n + " POINT_MUL dispatch and write trace identical for those scalars and words");
  }

  // ECDH and POINT_MUL with the scalar in a slot
  if (groups & kEdgeSlot) {
    ok = true;
    for (const Bn& k : {Bn(0), Bn(1), Bn(2), nm1})
      for (uint64_t r : {0ull, ~0ull}) {
        set_slot(h, 3, 0, k, entry);
        force_next(h, {r});
        prime_point(h, c, px, py);
        clear_out(h, 2 * c.f);
        JobResult res = h.run(desc(kEcdh, entry, 0, 0, 3));
        bool inf = !ec_mul(c.g, k, px, py, &qx, &qy);
        bool one = inf ? res.status == kPointInfinity
                       : res.status == kOk && get_le(env, kOut0, c.f) == qx;
        force_next(h, {r});
        prime_point(h, c, px, py);
        clear_out(h, 2 * c.f);
        JobResult pm = h.run(desc(kPointMul, entry, 0, 8, 3));
        one &= inf ? pm.status == kPointInfinity : pm.status == kOk && out_point(h, c, qx, qy);
        if (!one)
          printf("  slot k = %s, r = %llx: ECDH %s, POINT_MUL %s\n", k.hex().c_str(),
                 (unsigned long long)r, status_name(res.status), status_name(pm.status));
        ok &= one;
      }
    check(ok, n + " ECDH and POINT_MUL with slot keys 0, 1, 2, n-1 and blinding words 0, 2^64-1 " +
                  "match OpenSSL");

    // n and n + 1 end before any draw
    Bn np1;
    BN_add(np1.get(), c.n.get(), BN_value_one());
    ok = true;
    for (const Bn& k : {c.n, np1}) {
      env.forced_words.clear();
      JobResult res = point_mul(h, c, entry, k, px, py);
      set_slot(h, 3, 0, k, entry);
      prime_point(h, c, px, py);
      JobResult dh = h.run(desc(kEcdh, entry, 0, 0, 3));
      JobResult pm = h.run(desc(kPointMul, entry, 0, 8, 3));
      set_slot(h, 25, 0, k, entry);
      JobResult sg = h.run(desc(kSign, entry, 0, 0, 25));
      bool one = res.status == kScalarRange && dh.status == kKeyError && pm.status == kKeyError &&
                 sg.status == kKeyError;
      if (!one)
        printf("  k = %s: POINT_MUL %s, ECDH %s, slot POINT_MUL %s, SIGN %s\n", k.hex().c_str(),
               status_name(res.status), status_name(dh.status), status_name(pm.status),
               status_name(sg.status));
      ok &= one;
    }
    check(ok, n + " scalars n and n+1 give SCALAR_RANGE from memory and KEY_ERROR from a slot " +
                  "for ECDH, POINT_MUL and SIGN");
  }

  // KEYGEN and SIGN with the key or nonce drawn as 1, 2 or n-1
  if (!(groups & kEdgeDraw)) return;
  ok = true;
  for (const Bn& k : {Bn(1), Bn(2), nm1})
    for (uint64_t r : {0ull, ~0ull}) {
      std::vector<uint64_t> words = draw_words(c.n, k);
      words.push_back(r);
      force_next(h, words);
      clear_out(h, 2 * c.f);
      JobResult res = h.run(desc(kKeygen, entry, 0, 0, 21));
      ec_mul(c.g, k, c.gx, c.gy, &qx, &qy);
      bool one = res.status == kOk && out_point(h, c, qx, qy);

      Bn d = rand_below(c.n, 650), e = rand_below(c.n, 651);
      set_slot(h, 25, 0, d, entry);
      put_le(env, kIn0, e, c.s);
      force_next(h, words);
      clear_out(h, 2 * c.s);
      JobResult sg = h.run(desc(kSign, entry, 0, 0, 25));
      Bn sr = get_le(env, kOut0, c.s), ss = get_le(env, kOut0 + c.s, c.s);
      Bn rexp;
      BN_nnmod(rexp.get(), qx.get(), c.n.get(), ctx());
      one &= sg.status == kOk && sr == rexp && sig_verifies(c.g, c.n, d, e, sr, ss);
      if (!one)
        printf("  drawn %s, r = %llx: KEYGEN %s, SIGN %s\n", k.hex().c_str(),
               (unsigned long long)r, status_name(res.status), status_name(sg.status));
      ok &= one;
    }
  env.forced_words.clear();
  check(ok, n + " KEYGEN keys and SIGN nonces 1, 2, n-1 with blinding words 0, 2^64-1 give " +
                "d*G and k*G");

  // a point with x = 0 takes the XZ ladder
  EC_POINT* z = EC_POINT_new(c.g);
  if (EC_POINT_set_compressed_coordinates(c.g, z, Bn(0).get(), 0, ctx()) == 1) {
    Bn zx, zy;
    EC_POINT_get_affine_coordinates(c.g, z, zx.get(), zy.get(), ctx());
    Bn k = rand_below(c.n, 660);
    ec_mul(c.g, k, zx, zy, &qx, &qy);
    JobResult res = point_mul(h, c, entry, k, zx, zy);
    check(res.status == kOk && out_point(h, c, qx, qy),
          n + " POINT_MUL of a point with x = 0 matches OpenSSL");
  } else {
    printf("  %s has no point with x = 0\n", n.c_str());
  }
  ERR_clear_error();
  EC_POINT_free(z);
}

// points outside the subgroup on a prime curve with h > 1
static void test_prime_cofactor(Harness& h, const PrimeRef& c, int entry) {
  std::string n = c.name;
  Env& env = h.env();
  Bn tx, ty;
  EC_POINT* t = EC_POINT_new(c.g);
  for (uint64_t seed = 640;; seed++) {
    Bn x = rand_below(c.p, seed);
    if (!EC_POINT_set_compressed_coordinates(c.g, t, x.get(), 0, ctx())) continue;
    EC_POINT* q = EC_POINT_new(c.g);
    EC_POINT_mul(c.g, q, nullptr, t, c.n.get(), ctx());
    bool outside = !EC_POINT_is_at_infinity(c.g, q);
    EC_POINT_free(q);
    if (outside) break;
  }
  EC_POINT_get_affine_coordinates(c.g, t, tx.get(), ty.get(), ctx());
  EC_POINT_free(t);

  prime_point(h, c, tx, ty);
  JobResult r = h.run(desc(kValidate, entry));
  check(r.status == kPointInvalid, n + " VALIDATE of a point outside the subgroup gives " +
                                       "POINT_INVALID, got " + std::string(status_name(r.status)));

  Bn d = rand_below(c.n, 650), k, sx, sy;
  BN_copy(k.get(), d.get());
  BN_mul_word(k.get(), 4);
  set_slot(h, 3, 0, d, entry);
  prime_point(h, c, tx, ty);
  r = h.run(desc(kEcdh, entry, 0, 0, 3));
  check(r.status == kPointInvalid,
        n + " plain ECDH with a peer outside the subgroup gives POINT_INVALID");
  bool finite = ec_mul(c.g, k, tx, ty, &sx, &sy);
  prime_point(h, c, tx, ty);
  clear_out(h, 2 * c.f);
  r = h.run(desc(kEcdh, entry, 0, 1, 3));
  check(finite && r.status == kOk && get_le(env, kOut0, c.f) == sx,
        n + " cofactor ECDH with a peer outside the subgroup matches OpenSSL, got " +
            std::string(status_name(r.status)));

  // POINT_MUL refuses a point of order dividing h
  Bn hx, hy, hn(c.n);
  bool small = ec_mul(c.g, hn, tx, ty, &hx, &hy);
  r = point_mul(h, c, entry, Bn(3), hx, hy);
  check(small && r.status == kPointInvalid,
        n + " POINT_MUL with a point of order dividing h gives POINT_INVALID, got " +
            std::string(status_name(r.status)));
  r = point_mul(h, c, entry, Bn(3), tx, ty);
  Bn ex, ey;
  ec_mul(c.g, Bn(3), tx, ty, &ex, &ey);
  check(r.status == kOk && out_point(h, c, ex, ey),
        n + " POINT_MUL of a point outside the subgroup matches OpenSSL");
}

// =============================================================================
// SIGN
// =============================================================================

// key of d with Q = d*G, and Q's coordinates when asked for
static EC_KEY* key_of(EC_GROUP* g, const Bn& d, Bn* qx = nullptr, Bn* qy = nullptr) {
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, g);
  EC_KEY_set_private_key(key, d.get());
  EC_POINT* q = EC_POINT_new(g);
  EC_POINT_mul(g, q, d.get(), nullptr, nullptr, ctx());
  EC_KEY_set_public_key(key, q);
  if (qx != nullptr) EC_POINT_get_affine_coordinates(g, q, qx->get(), qy->get(), ctx());
  EC_POINT_free(q);
  return key;
}

// OpenSSL keeps the leftmost bits(n) bits of the digest, so e is shifted up
static std::vector<uint8_t> digest_of(const Bn& n, const Bn& e) {
  int len = (n.bits() + 7) / 8;
  Bn shifted;
  BN_lshift(shifted.get(), e.get(), 8 * len - n.bits());
  std::vector<uint8_t> dg(len);
  BN_bn2binpad(shifted.get(), dg.data(), len);
  return dg;
}

// signature read from out0, checked by ECDSA_do_verify under Q = d*G
static bool sig_verifies(EC_GROUP* g, const Bn& n, const Bn& d, const Bn& e, const Bn& r,
                         const Bn& s) {
  EC_KEY* key = key_of(g, d);
  std::vector<uint8_t> dg = digest_of(n, e);
  ECDSA_SIG* sig = ECDSA_SIG_new();
  ECDSA_SIG_set0(sig, BN_dup(r.get()), BN_dup(s.get()));
  int ok = ECDSA_do_verify(dg.data(), (int)dg.size(), sig, key);
  ECDSA_SIG_free(sig);
  EC_KEY_free(key);
  return ok == 1;
}

static void test_sign(Harness& h, const std::string& name, EC_GROUP* g, int entry) {
  Env& env = h.env();
  Bn n;
  EC_GROUP_get_order(g, n.get(), ctx());
  int len = (n.bits() + 7) / 8;
  Repeats signs;
  for (int i = 0; i < 3; i++) {
    Bn d = rand_below(n, 700 + i), e = rand_below(n, 710 + i), ein(e), top;
    // bits above bits(n) in the S-byte input are masked off
    if (8 * len > n.bits()) {
      BN_set_word(top.get(), 0x5a >> (8 - (8 * len - n.bits())));
      BN_lshift(top.get(), top.get(), n.bits());
      BN_add(ein.get(), ein.get(), top.get());
    }
    set_slot(h, 3, 0, d, entry);
    put_le(env, kIn0, ein, len);
    clear_out(h, 2 * len);
    JobResult r = h.run(desc(kSign, entry, 0, 0, 3));
    Bn sr = get_le(env, kOut0, len), ss = get_le(env, kOut0 + len, len);
    bool one = r.status == kOk && !sr.zero() && sr < n && !ss.zero() && ss < n &&
               sig_verifies(g, n, d, e, sr, ss);
    if (!one) printf("  sign %d: status %s\n", i, status_name(r.status));
    if (signs.add(one, r)) printf("  %s SIGN: %u cycles\n", name.c_str(), r.cycles);
  }
  check(signs.ok, name + " SIGN accepted by ECDSA_do_verify for 3 keys");
  check(signs.same, name + " SIGN dispatch and write trace identical for 3 keys and nonces");

  // e = n is reduced to 0
  {
    Bn d = rand_below(n, 720);
    set_slot(h, 3, 0, d, entry);
    put_le(env, kIn0, n, len);
    JobResult r = h.run(desc(kSign, entry, 0, 0, 3));
    Bn sr = get_le(env, kOut0, len), ss = get_le(env, kOut0 + len, len);
    check(r.status == kOk && sig_verifies(g, n, d, Bn(0), sr, ss),
          name + " SIGN with e = n signs e = 0");
  }

  set_slot(h, 4, 0, Bn(0), entry);
  JobResult r = h.run(desc(kSign, entry, 0, 0, 4));
  check(r.status == kKeyError, name + " SIGN with slot key 0 gives KEY_ERROR, got " +
                                   std::string(status_name(r.status)));
  set_slot(h, 4, 0, n, entry);
  r = h.run(desc(kSign, entry, 0, 0, 4));
  check(r.status == kKeyError, name + " SIGN with slot key n gives KEY_ERROR");
  set_slot(h, 4, 2, Bn(9), entry);
  r = h.run(desc(kSign, entry, 0, 0, 4));
  check(r.status == kKeyError, name + " SIGN with a slot of another ring gives KEY_ERROR");
}

// =============================================================================
// VERIFY
// =============================================================================

// Q = d*G with OpenSSL's signature (r, s) of e under d
struct Signed {
  Bn qx, qy, r, s;
};

static Signed openssl_sign(EC_GROUP* g, const Bn& n, const Bn& d, const Bn& e) {
  Signed v;
  EC_KEY* key = key_of(g, d, &v.qx, &v.qy);
  std::vector<uint8_t> dg = digest_of(n, e);
  ECDSA_SIG* sig = ECDSA_do_sign(dg.data(), (int)dg.size(), key);
  const BIGNUM *pr, *ps;
  ECDSA_SIG_get0(sig, &pr, &ps);
  BN_copy(v.r.get(), pr);
  BN_copy(v.s.get(), ps);
  ECDSA_SIG_free(sig);
  EC_KEY_free(key);
  return v;
}

// Q at in0, e at in1, r and s at in2
static void put_verify(Env& env, int f, int len, const Signed& v, const Bn& e) {
  put_le(env, kIn0, v.qx, f);
  put_le(env, kIn0 + f, v.qy, f);
  put_le(env, kIn1, e, len);
  put_le(env, kIn2, v.r, len);
  put_le(env, kIn2 + len, v.s, len);
}

static Desc verify_desc(int entry) {
  Desc d = desc(kVerify, entry);
  d.ptr[2] = kIn2;
  return d;
}

static void test_verify(Harness& h, const std::string& name, EC_GROUP* g, int entry, int f) {
  Env& env = h.env();
  Bn n;
  EC_GROUP_get_order(g, n.get(), ctx());
  int len = (n.bits() + 7) / 8;
  bool ok = true;
  Signed v;
  Bn e;
  for (int i = 0; i < 3; i++) {
    Bn d = rand_below(n, 800 + i);
    e = rand_below(n, 810 + i);
    BN_set_bit(e.get(), n.bits() - 2);
    v = openssl_sign(g, n, d, e);
    put_verify(env, f, len, v, e);
    JobResult r = h.run(verify_desc(entry));
    if (r.status != kOk) printf("  verify %d: status %s\n", i, status_name(r.status));
    ok &= r.status == kOk;
    if (i == 0) printf("  %s VERIFY: %u cycles\n", name.c_str(), r.cycles);
  }
  check(ok, name + " VERIFY accepts 3 OpenSSL signatures");

  // rejections, on the last signature
  Desc dv = verify_desc(entry);
  Bn bad;
  BN_add(bad.get(), v.s.get(), BN_value_one());
  put_le(env, kIn2 + len, bad, len);
  JobResult r = h.run(dv);
  check(r.status == kVerifyFail, name + " VERIFY with s + 1 gives VERIFY_FAIL, got " +
                                     std::string(status_name(r.status)));
  put_le(env, kIn2 + len, n, len);
  r = h.run(dv);
  check(r.status == kVerifyFail, name + " VERIFY with s = n gives VERIFY_FAIL");
  put_le(env, kIn2 + len, v.s, len);
  put_le(env, kIn2, Bn(0), len);
  r = h.run(dv);
  check(r.status == kVerifyFail, name + " VERIFY with r = 0 gives VERIFY_FAIL");
  put_le(env, kIn2, v.r, len);
  put_le(env, kIn1, bn_xor(e, Bn(1)), len);
  r = h.run(dv);
  check(r.status == kVerifyFail, name + " VERIFY with another e gives VERIFY_FAIL");
  put_le(env, kIn1, e, len);
  put_le(env, kIn0 + f, bn_xor(v.qy, Bn(1)), f);
  r = h.run(dv);
  check(r.status == kPointInvalid, name + " VERIFY with Q off the curve gives POINT_INVALID");
  put_le(env, kIn0 + f, v.qy, f);
  r = h.run(dv);
  check(r.status == kOk, name + " VERIFY accepts the restored signature");

  // Q = G and e = r give u1 = u2, so both ladders end on the same point
  {
    Bn k = rand_below(n, 830), rx, ry, rr, s2, kinv, gx, gy;
    EC_POINT* pt = EC_POINT_new(g);
    EC_POINT_mul(g, pt, k.get(), nullptr, nullptr, ctx());
    EC_POINT_get_affine_coordinates(g, pt, rx.get(), ry.get(), ctx());
    EC_POINT_get_affine_coordinates(g, EC_GROUP_get0_generator(g), gx.get(), gy.get(), ctx());
    EC_POINT_free(pt);
    BN_nnmod(rr.get(), rx.get(), n.get(), ctx());
    BN_mod_add(s2.get(), rr.get(), rr.get(), n.get(), ctx());
    BN_mod_inverse(kinv.get(), k.get(), n.get(), ctx());
    BN_mod_mul(s2.get(), s2.get(), kinv.get(), n.get(), ctx());
    bool accepted = sig_verifies(g, n, Bn(1), rr, rr, s2);
    put_verify(env, f, len, Signed{gx, gy, rr, s2}, rr);
    r = h.run(dv);
    check(accepted && r.status == kOk,
          name + " VERIFY with u1*G = u2*Q (the doubling case) accepts a valid signature, got " +
              std::string(status_name(r.status)));
  }

  // e = n reduces to 0, so u1 = 0 and only u2*Q is computed
  {
    Bn d = rand_below(n, 840);
    put_verify(env, f, len, openssl_sign(g, n, d, Bn(0)), n);
    r = h.run(dv);
    check(r.status == kOk, name + " VERIFY with e = n (u1 = 0) accepts OpenSSL's signature of " +
                               "e = 0, got " + std::string(status_name(r.status)));
  }
}

// VERIFY of chosen u1, u2 and Q = d*G: R = u1*G + u2*Q, r = x(R) mod n,
// s = r/u2 and e = u1*s give a valid signature, and a sum of O fails with any r
struct VerifyCase {
  const char* what;
  Bn d, u1, u2;
};

static void test_verify_special(Harness& h, const std::string& name, EC_GROUP* g, int entry,
                                int f) {
  Env& env = h.env();
  Bn n, nm1, nm2;
  EC_GROUP_get_order(g, n.get(), ctx());
  BN_sub(nm1.get(), n.get(), BN_value_one());
  BN_sub(nm2.get(), nm1.get(), BN_value_one());
  int len = (n.bits() + 7) / 8;
  Bn a = rand_below(n, 850), b = rand_below(n, 851), d = rand_below(n, 852);
  Bn neg_a, minus_da;
  BN_sub(neg_a.get(), n.get(), a.get());
  BN_mod_mul(minus_da.get(), d.get(), b.get(), n.get(), ctx());
  BN_mod_sub(minus_da.get(), n.get(), minus_da.get(), n.get(), ctx());
  std::vector<VerifyCase> cases = {
      {"Q = G", Bn(1), a, b},
      {"Q = -G", nm1, a, b},
      {"Q = G and u1 = n - u2, a sum of O", Bn(1), neg_a, a},
      {"Q = -G and u1 = u2, a sum of O", nm1, a, a},
      {"u1 = 0 (e = 0)", d, Bn(0), b},
      {"u1 = -d*u2, a sum of O", d, minus_da, b},
      {"Q = 2G, u1 = 2, u2 = 1: the accumulator equals the added Q", Bn(2), Bn(2), Bn(1)},
      {"Q = -2G, u1 = 5, u2 = 2: the accumulator meets -Q, O mid-way", nm2, Bn(5), Bn(2)},
      {"Q = G, u1 = 1, u2 = 1: G + Q is a doubling", Bn(1), Bn(1), Bn(1)},
      {"u1 = 1, u2 = 1", d, Bn(1), Bn(1)},
  };
  for (const VerifyCase& c : cases) {
    EC_POINT* q = EC_POINT_new(g);
    EC_POINT* sum = EC_POINT_new(g);
    EC_POINT_mul(g, q, c.d.get(), nullptr, nullptr, ctx());
    EC_POINT_mul(g, sum, c.u1.get(), q, c.u2.get(), ctx());
    bool infinity = EC_POINT_is_at_infinity(g, sum);
    Bn qx, qy, rx, ry, r, s, e, inv;
    EC_POINT_get_affine_coordinates(g, q, qx.get(), qy.get(), ctx());
    if (infinity) {
      r = rand_below(n, 860);
    } else {
      EC_POINT_get_affine_coordinates(g, sum, rx.get(), ry.get(), ctx());
      BN_nnmod(r.get(), rx.get(), n.get(), ctx());
    }
    EC_POINT_free(q);
    EC_POINT_free(sum);
    BN_mod_inverse(inv.get(), c.u2.get(), n.get(), ctx());
    BN_mod_mul(s.get(), r.get(), inv.get(), n.get(), ctx());
    BN_mod_mul(e.get(), c.u1.get(), s.get(), n.get(), ctx());
    put_verify(env, f, len, Signed{qx, qy, r, s}, e);
    Desc dv = verify_desc(entry);
    JobResult res = h.run(dv);
    int want = infinity ? kVerifyFail : kOk;
    check(res.status == want, name + " VERIFY with " + c.what + " gives " + status_name(want) +
                                  ", got " + status_name(res.status));
    if (!infinity) {
      // the same with r one higher fails
      Bn r1;
      BN_add(r1.get(), r.get(), BN_value_one());
      if (r1 < n) {
        BN_mod_mul(s.get(), r1.get(), inv.get(), n.get(), ctx());
        BN_mod_mul(e.get(), c.u1.get(), s.get(), n.get(), ctx());
        put_verify(env, f, len, Signed{qx, qy, r1, s}, e);
        res = h.run(dv);
        check(res.status == kVerifyFail, name + " VERIFY with " + c.what +
                                             " and r + 1 gives VERIFY_FAIL, got " +
                                             status_name(res.status));
      }
    }
  }
}

// one valid OpenSSL signature and the same with r changed, for the cycle count
static void measure_verify(Harness& h, const std::string& name, EC_GROUP* g, int entry, int f) {
  Env& env = h.env();
  Bn n;
  EC_GROUP_get_order(g, n.get(), ctx());
  int len = (n.bits() + 7) / 8;
  Bn d = rand_below(n, 870), e = rand_below(n, 871);
  Signed v = openssl_sign(g, n, d, e);
  put_verify(env, f, len, v, e);
  Desc dv = verify_desc(entry);
  JobResult r = h.run(dv);
  printf("  %s VERIFY: %u cycles\n", name.c_str(), r.cycles);
  check(r.status == kOk, name + " VERIFY accepts an OpenSSL signature, got " +
                             status_name(r.status));
  put_le(env, kIn2, bn_xor(v.r, Bn(2)), len);
  r = h.run(dv);
  check(r.status == kVerifyFail, name + " VERIFY with r changed gives VERIFY_FAIL, got " +
                                     status_name(r.status));
}

// =============================================================================
// X25519
// =============================================================================

// OpenSSL's X25519 of raw little-endian strings, false for an all-zero result
static bool x25519_ref(const uint8_t* k, const uint8_t* u, uint8_t* out) {
  EVP_PKEY* priv = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, k, 32);
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u, 32);
  EVP_PKEY_CTX* c = EVP_PKEY_CTX_new(priv, nullptr);
  size_t len = 32;
  bool ok = EVP_PKEY_derive_init(c) == 1 && EVP_PKEY_derive_set_peer(c, peer) == 1 &&
            EVP_PKEY_derive(c, out, &len) == 1;
  EVP_PKEY_CTX_free(c);
  EVP_PKEY_free(peer);
  EVP_PKEY_free(priv);
  return ok;
}

static void test_x25519(Harness& h, int entry) {
  Env& env = h.env();
  auto put = [&](uint64_t a, const uint8_t* b) {
    for (int i = 0; i < 32; i++) env.mem[a + i] = b[i];
  };
  auto same_out = [&](const uint8_t* b) {
    bool eq = true;
    for (int i = 0; i < 32; i++) eq &= env.mem[kOut0 + i] == b[i];
    return eq;
  };
  srand(900);
  Repeats jobs;
  uint8_t k[32], u[32], ref[32];
  for (int i = 0; i < 3; i++) {
    for (int j = 0; j < 32; j++) k[j] = rand() & 0xff, u[j] = rand() & 0xff;
    bool valid = x25519_ref(k, u, ref);
    put(kIn0, u);
    put(kIn1, k);
    clear_out(h, 32);
    JobResult r = h.run(desc(kX25519, entry));
    bool one = valid && r.status == kOk && same_out(ref);
    if (!one) printf("  x25519 %d: status %s\n", i, status_name(r.status));
    if (jobs.add(one, r)) printf("  curve25519 X25519: %u cycles\n", r.cycles);
  }
  check(jobs.ok, "X25519 matches OpenSSL for 3 random scalars and u with bit 255 set or clear");
  check(jobs.same, "X25519 dispatch and write trace identical for 3 scalars");

  // scalar from a key slot
  {
    Bn two256(1);
    BN_lshift(two256.get(), two256.get(), 256);
    Bn d = rand_below(two256, 901);
    uint8_t kb[32];
    bn_to_le(d, kb, 32);
    for (int j = 0; j < 32; j++) u[j] = rand() & 0xff;
    x25519_ref(kb, u, ref);
    set_slot(h, 7, 0, d, entry);
    put(kIn0, u);
    clear_out(h, 32);
    JobResult r = h.run(desc(kX25519, entry, 0, 8, 7));
    check(r.status == kOk && same_out(ref), "X25519 with the scalar in a key slot matches OpenSSL");
  }

  // a corrupted product in the ladder fails the relation check, model build only
  if (!kRtl) {
    put(kIn0, u);
    put(kIn1, k);
    clear_out(h, 32);
    env.corrupt_after = 10000;
    JobResult r = h.run(desc(kX25519, entry));
    env.corrupt_after = ~0ull;
    check(r.status == kFault && env.mem[kOut0] == 0xa5,
          "X25519 with a corrupted ladder product gives FAULT and no output, got " +
              std::string(status_name(r.status)));
  }

  // u = 0 and u = p give an all-zero result
  uint8_t zero[32] = {0};
  put(kIn0, zero);
  JobResult r = h.run(desc(kX25519, entry));
  check(r.status == kPointInvalid, "X25519 with u = 0 gives POINT_INVALID, got " +
                                       std::string(status_name(r.status)));
  Bn p = Bn::from_hex("7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFED");
  put_le(env, kIn0, p, 32);
  r = h.run(desc(kX25519, entry));
  check(r.status == kPointInvalid, "X25519 with u = p gives POINT_INVALID");
}

// =============================================================================
// Parts
// =============================================================================

// Binary curve of a part run alone, loaded without the checks of test_curve
static void load_binary(Harness& h, const RefCurve& c, int entry) {
  write_block(h.env(), kCurveBlock, c);
  JobResult r = curve_load(h, entry);
  check(r.status == kOk, std::string(c.name) + " CURVE_LOAD of the part, got " +
                             status_name(r.status));
}

static void load_prime(Harness& h, const PrimeCurve& c, int entry) {
  write_prime_block(h.env(), kCurveBlock, c, false);
  JobResult r = curve_load(h, entry);
  check(r.status == kOk, std::string(c.name) + " CURVE_LOAD of the part, got " +
                             status_name(r.status));
}

// One part of the run. The parts run in the order of main in one process,
// or one part alone with +part=NAME, which first loads the curves that the
// earlier parts leave in the table.
struct Part {
  const char* name;
  std::function<void(bool alone)> body;
};

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);

  // +verify runs the curve loads and the VERIFY cases only, +verify_curves
  // measures VERIFY on sect571r1, P-384 and P-521 only
  const bool only_verify = Verilated::commandArgsPlusMatch("verify")[0] != '\0';
  // +long_fields runs only the P-384 and P-521 cases of the model build
  const bool long_fields = Verilated::commandArgsPlusMatch("long_fields")[0] != '\0';
  // +part=NAME runs one part, +list_parts prints their names
  const std::string part_arg = Verilated::commandArgsPlusMatch("part=");
  const std::string part = part_arg.empty() ? "" : part_arg.substr(6);
  const bool list_parts = Verilated::commandArgsPlusMatch("list_parts")[0] != '\0';

  RefCurve k163 = ref_curve(NID_sect163k1, "sect163k1");
  RefCurve k283 = ref_curve(NID_sect283k1, "sect283k1");
  EC_GROUP* g256 = EC_GROUP_new_by_curve_name(NID_X9_62_prime256v1);
  PrimeCurve p256 = prime_of(g256, "P-256", 1);
  PrimeRef r256{"P-256", g256, p256.p, p256.n, p256.gx, p256.gy, 32, 32, true};
  // a prime curve with h = 4 for the cofactor paths
  EC_GROUP* g128 = EC_GROUP_new_by_curve_name(NID_secp128r2);
  PrimeCurve k128 = prime_of(g128, "secp128r2", 4);
  PrimeRef r128{"secp128r2", g128, k128.p, k128.n, k128.gx, k128.gy, 16, 16, false};
  PrimeCurve c25519;
  c25519.name = "curve25519";
  c25519.field = 2;
  c25519.h = 8;
  c25519.p = Bn::from_hex("7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFED");
  c25519.a = Bn(486662);
  c25519.b = Bn(1);
  c25519.gx = Bn(9);
  c25519.gy = Bn::from_hex("20AE19A1B8A086B4E01EDD2C7748D14C923D4D7E6D7C61B229E9C5A27ECED3D9");
  c25519.n = Bn::from_hex("1000000000000000000000000000000014DEF9DEA2F79CD65812631A5CF5D3ED");

  std::vector<Part> parts;
  Harness* current = nullptr;
  auto harness = [&]() -> Harness& { return *current; };

  // ---------------------------------------------------------------------------
  // Binary curves
  // ---------------------------------------------------------------------------

  parts.push_back({"binary-ops", [&](bool) {
    Harness& h = harness();
    if (only_verify) {
      write_block(h.env(), kCurveBlock, k163);
      curve_load(h, 0);
      write_block(h.env(), kCurveBlock, k283);
      curve_load(h, 1);
      return;
    }
    test_curve(h, k163, 0, true);
    test_curve(h, k283, 1, false);
  }});

  parts.push_back({"binary-keys", [&](bool alone) {
    Harness& h = harness();
    if (only_verify) return;
    if (alone) {
      load_binary(h, k163, 0);
      load_binary(h, k283, 1);
    }
    test_keygen(h, k163, 0);
    test_keygen(h, k283, 1);
    test_sign(h, "sect163k1", k163.g, 0);
    test_sign(h, "sect283k1", k283.g, 1);
  }});

  parts.push_back({"verify-163", [&](bool alone) {
    Harness& h = harness();
    if (alone) load_binary(h, k163, 0);
    test_verify(h, "sect163k1", k163.g, 0, (k163.m + 7) / 8);
    test_verify_special(h, "sect163k1", k163.g, 0, (k163.m + 7) / 8);
  }});

  parts.push_back({"verify-283", [&](bool alone) {
    Harness& h = harness();
    if (alone) load_binary(h, k283, 1);
    test_verify(h, "sect283k1", k283.g, 1, (k283.m + 7) / 8);
    test_verify_special(h, "sect283k1", k283.g, 1, (k283.m + 7) / 8);
  }});

  parts.push_back({"binary-rules", [&](bool alone) {
    Harness& h = harness();
    Env& env = h.env();
    if (only_verify) return;
    if (alone) load_binary(h, k283, 1);

    // order-4 point on sect283k1 (x = 1, y = 0)
    {
      JobResult r = point_mul(h, k283, 1, Bn(3), Bn(1), Bn(0));
      check(r.status == kPointInvalid, "sect283k1 POINT_MUL with an order-4 point gives POINT_INVALID");
      r = h.run(desc(kValidate, 1));
      check(r.status == kPointInvalid, "sect283k1 VALIDATE of an order-4 point gives POINT_INVALID");
    }

    // a kill before the first instruction of a permitted load leaves its entry
    // invalid, and a load refused for permission leaves it valid
    {
      write_block(env, kCurveBlock, k163);
      bool all = true;
      for (int at = 1; at <= 5; at++) {
        JobResult loaded = curve_load(h, 4);
        Desc d = desc(kCurveLoad, 4);
        d.ptr[0] = kCurveBlock;
        JobResult r = h.run(d, at);
        bool one = loaded.status == kOk && r.status == kAborted && r.open_seen && !h.entry_valid(4);
        if (!one) printf("  kill %d cycles after acceptance: %s, entry %s\n", at, status_name(r.status),
                         h.entry_valid(4) ? "valid" : "invalid");
        all &= one;
      }
      check(all, "CURVE_LOAD killed 1 to 5 cycles after acceptance gives ABORTED and leaves the entry invalid");
      JobResult loaded = curve_load(h, 4);
      Desc d = desc(kCurveLoad, 4, 1);
      d.ptr[0] = kCurveBlock;
      JobResult r = h.run(d, 1);
      check(loaded.status == kOk && !r.open_seen && h.entry_valid(4),
            "CURVE_LOAD without permission killed after acceptance leaves a valid entry valid, got " +
                std::string(status_name(r.status)));
    }

    // curve-load refusals leave entries alone
    {
      write_block(env, kCurveBlock, k163);
      h.set_perm(0x0001);
      Desc d = desc(kCurveLoad, 2, 1);
      d.ptr[0] = kCurveBlock;
      JobResult r = h.run(d);
      check(r.status == kCurveError && !h.entry_valid(2),
            "CURVE_LOAD from a ring without permission gives CURVE_ERROR");

      Bn bad_gy = bn_xor(k163.gy, Bn(2));
      write_block(env, kCurveBlock, k163, nullptr, &bad_gy);
      r = curve_load(h, 0);
      check(r.status == kCurveError && !h.entry_valid(0),
            "CURVE_LOAD with G off the curve gives CURVE_ERROR and leaves the entry invalid");
      write_block(env, kCurveBlock, k163);
      curve_load(h, 0);

      Bn big_b(k163.b);
      BN_set_bit(big_b.get(), 170);
      write_block(env, kCurveBlock, k163, &big_b);
      r = curve_load(h, 3);
      check(r.status == kCurveError && !h.entry_valid(3),
            "CURVE_LOAD with b >= 2^m gives CURVE_ERROR");

      write_block(env, kCurveBlock, k163);
      env.mem[kCurveBlock + 1] = 3;
      r = curve_load(h, 3);
      check(r.status == kCurveError, "CURVE_LOAD with cofactor 3 gives CURVE_ERROR");
    }
  }});

  // ---------------------------------------------------------------------------
  // Prime and Montgomery curves
  // ---------------------------------------------------------------------------

  // The edge cases align the entropy words with a KEYGEN on entry 0, so a
  // part with edge cases run alone loads sect163k1 there too.
  parts.push_back({"p256-ops", [&](bool) {
    Harness& h = harness();
    test_prime_load(h, p256, 8);
    if (!only_verify) test_prime_ops(h, r256, 8);
  }});

  // one part for each group of the edge cases
  const std::pair<const char*, int> p256_edges[3] = {
      {"p256-edges", kEdgeMemory}, {"p256-edges-slots", kEdgeSlot}, {"p256-edges-draws", kEdgeDraw}};
  for (const auto& edges : p256_edges) {
    parts.push_back({edges.first, [&, edges](bool alone) {
      Harness& h = harness();
      if (only_verify) return;
      if (alone) {
        load_binary(h, k163, 0);
        load_prime(h, p256, 8);
      }
      test_prime_edges(h, r256, 8, true, edges.second);
    }});
  }

  parts.push_back({"p256-sign", [&](bool alone) {
    Harness& h = harness();
    if (only_verify) return;
    if (alone) load_prime(h, p256, 8);
    test_sign(h, r256.name, g256, 8);
  }});

  parts.push_back({"p256-verify", [&](bool alone) {
    Harness& h = harness();
    if (alone) load_prime(h, p256, 8);
    test_verify(h, r256.name, g256, 8, r256.f);
  }});

  parts.push_back({"p256-verify-special", [&](bool alone) {
    Harness& h = harness();
    if (alone) load_prime(h, p256, 8);
    test_verify_special(h, r256.name, g256, 8, r256.f);
  }});

  parts.push_back({"secp128r2-ops", [&](bool) {
    Harness& h = harness();
    test_prime_load(h, k128, 12);
    test_subgroup_refusal(h, k128, g128);
    if (!only_verify) {
      test_prime_ops(h, r128, 12);
      test_prime_cofactor(h, r128, 12);
    }
  }});

  parts.push_back({"secp128r2-edges", [&](bool alone) {
    Harness& h = harness();
    if (only_verify) return;
    if (alone) {
      load_binary(h, k163, 0);
      load_prime(h, k128, 12);
    }
    test_prime_edges(h, r128, 12, true, kEdgeMemory | kEdgeSlot);
  }});

  parts.push_back({"secp128r2-draws", [&](bool alone) {
    Harness& h = harness();
    if (only_verify) return;
    if (alone) {
      load_binary(h, k163, 0);
      load_prime(h, k128, 12);
    }
    test_prime_edges(h, r128, 12, true, kEdgeDraw);
    test_sign(h, r128.name, g128, 12);
  }});

  parts.push_back({"secp128r2-verify", [&](bool alone) {
    Harness& h = harness();
    if (alone) load_prime(h, k128, 12);
    test_verify(h, r128.name, g128, 12, r128.f);
    test_verify_special(h, r128.name, g128, 12, r128.f);
  }});

  parts.push_back({"x25519", [&](bool) {
    Harness& h = harness();
    if (only_verify) return;
    test_prime_load(h, c25519, 10);
    test_x25519(h, 10);
    test_mont_refusals(h, c25519);
  }});

  parts.push_back({"prime-loads", [&](bool) {
    Harness& h = harness();
    Env& env = h.env();
    if (only_verify) return;
    test_prime_refusals(h, p256);
    test_prime_load(h, p256, 8);

    // the longer fields, loads only, here in the RTL build and in the
    // +long_fields run of the model build
    if (kRtl) {
      h.set_watchdog(1500000);
      test_prime_load(h, named_prime(NID_secp384r1, "P-384", 1), 13);
      test_prime_load(h, named_prime(NID_secp521r1, "P-521", 1), 13);
      h.set_watchdog(kMaxCycles);
    }

    // A bus error on the values wins over a bad header, and a bus error on
    // the header still invalidates the entry. The error model works on 4 KB
    // pages, so the first block ends its header at a page end.
    {
      const uint64_t split = kCurveBlock + 0x1000 - 16;
      write_prime_block(env, split, p256, false);
      env.mem[split] = 3;
      env.mem_error[kCurveBlock + 0x1000] = true;
      Desc d = desc(kCurveLoad, 8);
      d.ptr[0] = split;
      JobResult r = h.run(d);
      env.mem_error.clear();
      check(r.status == kBusError && !h.entry_valid(8),
            "CURVE_LOAD with a bad header and a bus error on the values gives BUS_ERROR and an "
            "invalid entry, got " + std::string(status_name(r.status)));

      write_prime_block(env, kCurveBlock, p256, false);
      env.mem_error[kCurveBlock] = true;
      JobResult r2 = curve_load(h, 13);
      env.mem_error.clear();
      check(r2.status == kBusError && !h.entry_valid(13),
            "CURVE_LOAD with a bus error on the header gives BUS_ERROR and leaves a valid entry "
            "invalid, got " + std::string(status_name(r2.status)));
    }
  }});

  // ---------------------------------------------------------------------------
  // Responses and admission
  // ---------------------------------------------------------------------------

  // variable-latency responses with random extra delay
  parts.push_back({"jitter", [&](bool alone) {
    Harness& h = harness();
    Env& env = h.env();
    if (only_verify) return;
    if (alone) load_binary(h, k163, 0);
    env.jitter = 9;
    bool ok = true;
    Bn px, py, qx, qy, sx, sy;
    point_of(k163, rand_below(k163.n, 501), &px, &py);
    for (int i = 0; i < 3; i++) {
      Bn k = rand_below(k163.n, 510 + i);
      ec_mul(k163.g, k, px, py, &qx, &qy);
      JobResult r = point_mul(h, k163, 0, k, px, py);
      ok &= r.status == kOk && out_point(h, k163, qx, qy);
      Bn d = rand_below(k163.n, 520 + i);
      ec_mul(k163.g, d, px, py, &sx, &sy);
      set_slot(h, 6, 0, d, 0);
      r = ecdh(h, k163, 0, 6, false, px, py);
      ok &= r.status == kOk && get_le(env, kOut0, (k163.m + 7) / 8) == sx;
    }
    env.jitter = 0;
    check(ok, "sect163k1 POINT_MUL and ECDH match OpenSSL with jittered unit responses");
  }});

  parts.push_back({"admission", [&](bool) {
    Harness& h = harness();
    if (only_verify) return;
    JobResult r = h.run(desc(0x33, 0));
    check(r.status == kBadOpcode, "unknown opcode gives BAD_OPCODE");
    r = h.run(desc(kPointMul, 7));
    check(r.status == kBadCurve, "POINT_MUL on an empty entry gives BAD_CURVE");
    r = h.run(desc(kPointMul, 40));
    check(r.status == kBadCurve, "curve index beyond the table gives BAD_CURVE");
  }});

  // ---------------------------------------------------------------------------
  // P-384 and P-521, model build only (+long_fields)
  // ---------------------------------------------------------------------------

  std::vector<Part> long_parts;

  long_parts.push_back({"long-loads", [&](bool) {
    Harness& h = harness();
    h.set_watchdog(1500000);
    test_prime_load(h, named_prime(NID_secp384r1, "P-384", 1), 13);
    test_prime_load(h, named_prime(NID_secp521r1, "P-521", 1), 13);
    h.set_watchdog(kMaxCycles);
  }});

  // P-521 on the co-Z ladder at nine words, model build only: with the units
  // as RTL its cases take longer than the rest of the test together
  EC_GROUP* g521 = EC_GROUP_new_by_curve_name(NID_secp521r1);
  PrimeCurve p521 = prime_of(g521, "P-521", 1);
  PrimeRef r521{"P-521", g521, p521.p, p521.n, p521.gx, p521.gy, 66, 66, true};

  long_parts.push_back({"p521-edges", [&](bool) {
    Harness& h = harness();
    test_prime_load(h, p521, 14);
    test_prime_edges(h, r521, 14, false, kEdgeMemory);
  }});

  const std::pair<const char*, int> p521_edges[2] = {{"p521-edges-slots", kEdgeSlot},
                                                     {"p521-edges-draws", kEdgeDraw}};
  for (const auto& edges : p521_edges) {
    long_parts.push_back({edges.first, [&, edges](bool alone) {
      Harness& h = harness();
      if (alone) load_prime(h, p521, 14);
      test_prime_edges(h, r521, 14, false, edges.second);
    }});
  }

  long_parts.push_back({"p521-sign", [&](bool alone) {
    Harness& h = harness();
    if (alone) load_prime(h, p521, 14);
    test_sign(h, "P-521", g521, 14);
  }});

  const std::vector<Part>& run_parts = long_fields ? long_parts : parts;
  if (list_parts) {
    for (const Part& p : run_parts) printf("%s\n", p.name);
    return 0;
  }
  const Part* only = nullptr;
  for (const Part& p : run_parts)
    if (part == p.name) only = &p;
  if (!part.empty() && !only) {
    printf("FAIL: no part named %s\n", part.c_str());
    return 1;
  }

  std::string name = long_fields ? "seq-long" : kRtlCtab ? "seq-ctab" : kRtl ? "seq-rtl" : "seq";
  if (only) name += "-" + part;
  Harness h(name.c_str());
  current = &h;
  Env& env = h.env();

  if (Verilated::commandArgsPlusMatch("verify_curves")[0] != '\0') {
    kMaxCycles = 4000000;
    h.set_watchdog(kMaxCycles);
    RefCurve b571 = ref_curve(NID_sect571r1, "sect571r1");
    write_block(env, kCurveBlock, b571);
    check(curve_load(h, 2).status == kOk, "sect571r1 CURVE_LOAD");
    measure_verify(h, "sect571r1", b571.g, 2, (b571.m + 7) / 8);
    const int nids[2] = {NID_secp384r1, NID_secp521r1};
    const char* names[2] = {"P-384", "P-521"};
    for (int i = 0; i < 2; i++) {
      EC_GROUP* g = EC_GROUP_new_by_curve_name(nids[i]);
      PrimeCurve pc = prime_of(g, names[i], 1);
      test_prime_load(h, pc, 4 + 2 * i);
      measure_verify(h, names[i], g, 4 + 2 * i, (pc.p.bits() + 7) / 8);
      EC_GROUP_free(g);
    }
    return h.finish();
  }

  // the entropy alignment of the edge cases runs a KEYGEN on entry 0
  if (long_fields) {
    write_block(env, kCurveBlock, k163);
    curve_load(h, 0);
  }

  for (const Part& p : run_parts)
    if (!only || only == &p) p.body(only != nullptr);
  EC_GROUP_free(g256);
  EC_GROUP_free(g128);
  EC_GROUP_free(g521);
  return h.finish();
}
