// =============================================================================
// seq_models.cpp : unit models with the datapath contract latencies
// =============================================================================

#include "seq_models.h"

#include <cstring>

static BN_CTX* bn_ctx() {
  static BN_CTX* c = BN_CTX_new();
  return c;
}

// =============================================================================
// Big-number helpers
// =============================================================================

Bn bn_xor(const Bn& a, const Bn& b) {
  int n = std::max(BN_num_bytes(a.get()), BN_num_bytes(b.get())) + 1;
  std::vector<uint8_t> x(n), y(n);
  BN_bn2lebinpad(a.get(), x.data(), n);
  BN_bn2lebinpad(b.get(), y.data(), n);
  for (int i = 0; i < n; i++) x[i] ^= y[i];
  return le_to_bn(x.data(), n);
}

Bn bn_and(const Bn& a, const Bn& b) {
  int n = std::max(BN_num_bytes(a.get()), BN_num_bytes(b.get())) + 1;
  std::vector<uint8_t> x(n), y(n);
  BN_bn2lebinpad(a.get(), x.data(), n);
  BN_bn2lebinpad(b.get(), y.data(), n);
  for (int i = 0; i < n; i++) x[i] &= y[i];
  return le_to_bn(x.data(), n);
}

Bn bn_mask(const Bn& a, int bits) {
  Bn r(a);
  if (r.bits() > bits) BN_mask_bits(r.get(), bits);
  return r;
}

void bn_to_le(const Bn& v, uint8_t* out, int len) {
  Bn m = bn_mask(v, len * 8);
  BN_bn2lebinpad(m.get(), out, len);
}

Bn le_to_bn(const uint8_t* in, int len) {
  Bn r;
  BN_lebin2bn(in, len, r.get());
  return r;
}

void bn_to_words(const Bn& v, uint32_t* w, int words) {
  std::vector<uint8_t> b(words * 4);
  bn_to_le(v, b.data(), words * 4);
  for (int i = 0; i < words; i++) {
    w[i] = b[4 * i] | (b[4 * i + 1] << 8) | (b[4 * i + 2] << 16) | ((uint32_t)b[4 * i + 3] << 24);
  }
}

Bn words_to_bn(const uint32_t* w, int words) {
  std::vector<uint8_t> b(words * 4);
  for (int i = 0; i < words; i++) {
    for (int k = 0; k < 4; k++) b[4 * i + k] = (w[i] >> (8 * k)) & 0xff;
  }
  return le_to_bn(b.data(), words * 4);
}

static Bn shl(const Bn& a, int n) {
  Bn r;
  BN_lshift(r.get(), a.get(), n);
  return bn_mask(r, 576);
}

static Bn shr(const Bn& a, int n) {
  Bn r;
  BN_rshift(r.get(), a.get(), n);
  return r;
}

// =============================================================================
// Environment
// =============================================================================

uint64_t Env::next_word() {
  if (!forced_words.empty()) {
    uint64_t w = forced_words.front();
    forced_words.pop_front();
    return w;
  }
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static int product_cycles(int s) { return 2 * s * ((s + 3) / 4); }

int Env::lat_gp(int ctx) const {
  const CurveParams& c = curve();
  int s = ctx == 2 ? c.n_words : c.p_words;
  if (s < 1) s = 1;
  return product_cycles(s) + 4;
}

void FixedUnit::schedule(int lat, const Rsp& r) { due_[env_.cycle + lat] = r; }

// =============================================================================
// gf2mul
// =============================================================================

class Gf2Model : public FixedUnit {
 public:
  using FixedUnit::FixedUnit;
  bool ready() const override { return env_.cycle >= busy_until_; }
  void accept(const Req& q) override {
    const CurveParams& c = env_.curve();
    int arr[6] = {c.m, c.k1, 0, 0, 0, -1};
    if (c.penta) {
      arr[2] = c.k2;
      arr[3] = c.k3;
      arr[4] = 0;
    } else {
      arr[2] = 0;
      arr[3] = -1;
    }
    Rsp r;
    r.dst = q.dst;
    r.wen = true;
    Bn v;
    bool mul = false;
    switch (q.op) {
      case 0:
        BN_GF2m_mod_mul_arr(v.get(), q.a.get(), q.b.get(), arr, bn_ctx());
        mul = true;
        break;
      case 1:
        BN_GF2m_mod_mul_arr(v.get(), q.a.get(), cst_[q.csel].get(), arr, bn_ctx());
        mul = true;
        break;
      case 4:
        BN_GF2m_mod_mul_arr(v.get(), q.a.get(), cst_[q.csel].get(), arr, bn_ctx());
        v = bn_xor(v, q.b);
        mul = true;
        break;
      case 2:
        BN_GF2m_mod_sqr_arr(v.get(), q.a.get(), arr, bn_ctx());
        break;
      case 5:
        BN_GF2m_mod_sqr_arr(v.get(), q.a.get(), arr, bn_ctx());
        BN_GF2m_mod_sqr_arr(v.get(), v.get(), arr, bn_ctx());
        break;
      case 3:
        cst_[q.csel] = q.a;
        r.wen = false;
        break;
      default:
        r.wen = false;
        break;
    }
    if (mul && !q.acc && env_.corrupt_after != ~0ull &&
        env_.cycle >= env_.job_start + env_.corrupt_after) {
      v = bn_xor(v, Bn(1));
      env_.corrupt_after = ~0ull;
    }
    if (mul) {
      if (q.acc) {
        acc_ = bn_xor(acc_, v);
        r.wen = false;
      } else {
        v = bn_xor(v, acc_);
        acc_ = Bn(0);
      }
    }
    r.data = v;
    r.flags = v.zero() ? kFlagZero : 0;
    bool sqr = q.op == 2 || q.op == 5;
    int chunks = c.m <= 192 ? 1 : c.m <= 384 ? 2 : 3;
    int lat = sqr ? env_.lat_g2_sqr : env_.lat_g2_mul;
    if (mul) busy_until_ = env_.cycle + chunks * chunks;
    schedule(lat, r);
  }
  void reset() override {
    FixedUnit::reset();
    acc_ = Bn(0);
    busy_until_ = 0;
  }

 private:
  Bn cst_[4];
  Bn acc_;
  uint64_t busy_until_ = 0;
};

std::unique_ptr<Unit> make_gf2mul(Env& env) { return std::make_unique<Gf2Model>(env); }

// =============================================================================
// gfpmul
// =============================================================================

class GfpModel : public FixedUnit {
 public:
  using FixedUnit::FixedUnit;
  bool ready() const override { return env_.cycle >= busy_until_; }
  void accept(const Req& q) override {
    const CurveParams& c = env_.curve();
    int k = q.ctx == 2 ? 1 : 0;
    Rsp r;
    r.dst = q.dst;
    if (q.op == 1) {
      mod_[k] = q.a;
      words_[k] = q.ctx == 2 ? c.n_words : c.p_words;
      r.wen = false;
    } else {
      Bn rinv, t, rr(1);
      BN_lshift(rr.get(), rr.get(), 64 * words_[k]);
      BN_mod_inverse(rinv.get(), rr.get(), mod_[k].get(), bn_ctx());
      BN_mod_mul(t.get(), q.a.get(), q.b.get(), mod_[k].get(), bn_ctx());
      BN_mod_mul(r.data.get(), t.get(), rinv.get(), mod_[k].get(), bn_ctx());
      r.wen = true;
      if (env_.corrupt_after != ~0ull && env_.cycle >= env_.job_start + env_.corrupt_after) {
        r.data = bn_xor(r.data, Bn(1));
        env_.corrupt_after = ~0ull;
      }
    }
    r.flags = r.data.zero() ? kFlagZero : 0;
    int s = std::max(1, words_[k]);
    busy_until_ = env_.cycle + product_cycles(s);
    schedule(env_.lat_gp(q.ctx), r);
  }

 private:
  Bn mod_[2];
  int words_[2] = {1, 1};
  uint64_t busy_until_ = 0;
};

std::unique_ptr<Unit> make_gfpmul(Env& env) { return std::make_unique<GfpModel>(env); }

// =============================================================================
// alu
// =============================================================================

class AluModel : public FixedUnit {
 public:
  using FixedUnit::FixedUnit;
  bool ready() const override { return true; }
  void accept(const Req& q) override {
    Rsp r;
    r.dst = q.dst;
    r.wen = true;
    int k = q.ctx == 2 ? 1 : 0;
    const Bn& m = mod_[k];
    Bn v;
    switch (q.op) {
      case 0:
        if (q.ctx == 0) v = bn_xor(q.a, q.b);
        else BN_mod_add(v.get(), q.a.get(), q.b.get(), m.get(), bn_ctx());
        break;
      case 1:
        if (q.ctx == 0) v = bn_xor(q.a, q.b);
        else BN_mod_sub(v.get(), q.a.get(), q.b.get(), m.get(), bn_ctx());
        break;
      case 2:
        r.wen = false;
        r.flags = (q.a < q.b ? kFlagLess : 0) | (q.a == q.b ? kFlagEqual : 0) |
                  (q.a.zero() ? kFlagZero : 0);
        break;
      case 3: v = bn_xor(q.a, q.b); break;
      case 4:
        v = q.swap ? q.b : q.a;
        r.secret = q.a_secret || q.b_secret;
        break;
      case 5:
        v = q.a;
        r.secret = q.a_secret;
        break;
      case 6: v = shr(q.a, q.imm & 0x3ff); break;
      case 7: v = shl(q.a, q.imm & 0x3ff); break;
      case 8: v = Bn(q.a.bits()); break;
      case 9: v = Bn(q.imm); break;
      case 10:
        v = q.a;
        if (!(q.a < m)) BN_sub(v.get(), q.a.get(), m.get());
        break;
      case 11:
        mod_[k] = q.a;
        r.wen = false;
        break;
      case 12: v = Bn(q.a.bit(q.imm & 0x3ff) ? 1 : 0); break;
      case 13:
        BN_add(v.get(), q.a.get(), Bn(q.imm).get());
        v = bn_mask(v, 576);
        break;
      case 14: v = bn_and(q.a, q.b); break;
      default: r.wen = false; break;
    }
    if (q.op != 2) r.flags = v.zero() ? kFlagZero : 0;
    r.data = v;
    schedule(3, r);
  }

 private:
  Bn mod_[2];
};

std::unique_ptr<Unit> make_alu(Env& env) { return std::make_unique<AluModel>(env); }

// =============================================================================
// inv
// =============================================================================

class InvModel : public VarUnit {
 public:
  using VarUnit::VarUnit;
  bool ready() const override { return q_.empty(); }
  void accept(const Req& q) override {
    const CurveParams& c = env_.curve();
    Rsp r;
    r.dst = q.dst;
    r.wen = true;
    int lat = 4;
    if (q.op == 1) {
      mod_[q.ctx == 2 ? 1 : 0] = q.a;
      r.wen = false;
    } else if (q.ctx == 0) {
      int arr[6] = {c.m, c.k1, 0, 0, 0, -1};
      if (c.penta) {
        arr[2] = c.k2;
        arr[3] = c.k3;
      } else {
        arr[3] = -1;
      }
      if (q.a.zero()) r.flags = kFlagZero;
      else BN_GF2m_mod_inv_arr(r.data.get(), q.a.get(), arr, bn_ctx());
      lat = 2 * c.m + 4;
    } else {
      const Bn& m = mod_[q.ctx == 2 ? 1 : 0];
      if (q.a.zero()) r.flags = kFlagZero;
      else BN_mod_inverse(r.data.get(), q.a.get(), m.get(), bn_ctx());
      int d = m.bits();
      lat = 3 * ((49 * d + 57) / 17) + 4;
    }
    r.ready_at = env_.cycle + lat;
    q_.push_back(r);
  }

 private:
  Bn mod_[2];
};

std::unique_ptr<Unit> make_inv(Env& env) { return std::make_unique<InvModel>(env); }

// =============================================================================
// rand
// =============================================================================

class RandModel : public VarUnit {
 public:
  using VarUnit::VarUnit;
  bool ready() const override { return q_.empty(); }
  void accept(const Req& q) override {
    const CurveParams& c = env_.curve();
    Rsp r;
    r.dst = q.dst;
    int words = 0;
    if (q.op == 2) {
      Bn w(env_.next_word()), t;
      words = 1;
      BN_mul(t.get(), w.get(), q.b.get(), bn_ctx());
      BN_add(t.get(), t.get(), q.a.get());
      r.scalar = true;
      r.scalar_sel = q.csel & 1;
      r.scalar_value = t;
      r.wen = false;
    } else if (q.op == 1 || q.op == 0) {
      bool field = q.op == 1;
      int b = field ? (c.field == 0 ? c.m : c.p_bits) : c.n_bits;
      int k = field ? (c.field == 0 ? 1 : std::max(1, c.field_candidates)) : std::max(1, c.candidates);
      bool found = false;
      Bn keep;
      for (int i = 0; i < k; i++) {
        Bn cand;
        std::vector<uint64_t> ws;
        for (int w = 0; w < (b + 63) / 64; w++) ws.push_back(env_.next_word());
        words += (int)ws.size();
        std::vector<uint8_t> bytes(ws.size() * 8);
        for (size_t w = 0; w < ws.size(); w++)
          for (int y = 0; y < 8; y++) bytes[8 * w + y] = (ws[w] >> (8 * y)) & 0xff;
        cand = bn_mask(le_to_bn(bytes.data(), (int)bytes.size()), b);
        bool ok = !cand.zero();
        if (!(field && c.field == 0)) {
          Bn lim = field ? c.val[0] : c.val[5];
          ok = ok && cand < lim;
        }
        if (ok && !found) {
          keep = cand;
          found = true;
        }
      }
      r.wen = true;
      r.data = keep;
      r.flags = found ? 0 : kFlagError;
      r.secret = !field;
    } else {
      r.wen = true;
      r.data = Bn(env_.next_word());
      words = 1;
    }
    r.ready_at = env_.cycle + 2 + words + env_.extra();
    if (env_.starve) {
      r.ready_at = env_.ent_timeout == 0 ? ~0ull : env_.cycle + env_.ent_timeout;
      r.flags = kFlagError;
      r.scalar = false;
      r.data = Bn(0);
      env_.timeout_at = r.ready_at;
    }
    q_.push_back(r);
  }

  // The model takes its words at once, so a draw counts as waiting until its
  // response is due.
  bool waiting() const override { return !q_.empty() && q_.front().ready_at > env_.cycle; }

  void cancel() override {
    if (q_.empty()) return;
    if (env_.timeout_at == q_.front().ready_at) env_.timeout_at = ~0ull;
    q_.pop_front();
  }
};

std::unique_ptr<Unit> make_rand(Env& env) { return std::make_unique<RandModel>(env); }

// =============================================================================
// dma
// =============================================================================

class DmaModel : public VarUnit {
 public:
  DmaModel(Env& env, bool* idle, bool* bus_error, bool* refused)
      : VarUnit(env), idle_(idle), bus_error_(bus_error), refused_(refused) {}
  // as deep as the order queue of lzp_dma, MaxReadsInFlight entries
  bool ready() const override { return q_.size() < 8; }
  void accept(const Req& q) override {
    const CurveParams& c = env_.curve();
    int kind = (q.imm >> 7) & 3, el = (q.imm >> 3) & 15, ptr = q.imm & 7;
    uint64_t base = ptr < 6 ? env_.job.ptr[ptr] : 0;
    uint64_t addr = 0;
    int len = 0;
    bool big = false;
    switch (kind) {
      case 0:
        len = c.field_bytes;
        addr = base + (uint64_t)el * len;
        break;
      case 1:
        len = c.scalar_bytes;
        addr = base + (uint64_t)el * len;
        break;
      case 2:
        len = 72;
        addr = base + 16 + 72 * (uint64_t)el;
        break;
      default:
        len = 16;
        addr = base;
        break;
    }
    if (kind <= 1) big = (env_.job.flags >> (q.op == 0 ? 1 : 2)) & 1;
    Rsp r;
    r.dst = q.dst;
    bool err = false;
    for (int i = 0; i < len; i++) err |= env_.mem_error.count((addr + i) & ~0xfffull) > 0;
    if (q.op == 0) {
      std::vector<uint8_t> b(len);
      for (int i = 0; i < len; i++) {
        auto it = env_.mem.find(addr + i);
        b[big ? len - 1 - i : i] = it == env_.mem.end() ? 0 : it->second;
      }
      r.wen = true;
      r.data = err ? Bn(0) : le_to_bn(b.data(), len);
      r.flags = err ? kFlagError : 0;
      if (err) *bus_error_ = true;
      r.ready_at = env_.cycle + 12 + (len + 15) / 16 + env_.extra();
    } else {
      r.wen = false;
      if (q.a_secret) {
        r.flags = kFlagError;
        refused_pulse_ = true;
      } else {
        std::vector<uint8_t> b(len);
        bn_to_le(q.a, b.data(), len);
        for (int i = 0; i < len; i++) env_.mem[addr + i] = b[big ? len - 1 - i : i];
        stores_.push_back(env_.cycle + 14 + (len + 15) / 16);
        if (err) error_at_.push_back(stores_.back());
      }
      r.ready_at = env_.cycle + 2 + (len + 15) / 16 + env_.extra();
    }
    q_.push_back(r);
  }
  void tick() override {
    *refused_ = refused_pulse_;
    refused_pulse_ = false;
    while (!stores_.empty() && stores_.front() <= env_.cycle) stores_.pop_front();
    for (auto it = error_at_.begin(); it != error_at_.end();) {
      if (*it <= env_.cycle) {
        *bus_error_ = true;
        it = error_at_.erase(it);
      } else {
        ++it;
      }
    }
    *idle_ = q_.empty() && stores_.empty();
  }
  void reset() override {
    VarUnit::reset();
    stores_.clear();
    error_at_.clear();
    *bus_error_ = false;
  }

 private:
  bool* idle_;
  bool* bus_error_;
  bool* refused_;
  bool refused_pulse_ = false;
  std::deque<uint64_t> stores_;
  std::vector<uint64_t> error_at_;
};

std::unique_ptr<Unit> make_dma(Env& env, bool* idle, bool* bus_error, bool* refused) {
  return std::make_unique<DmaModel>(env, idle, bus_error, refused);
}

// =============================================================================
// keystore
// =============================================================================

class KeysModel : public VarUnit {
 public:
  using VarUnit::VarUnit;
  bool ready() const override { return q_.size() < 2; }
  void accept(const Req& q) override {
    Env::Slot& s = env_.slots[env_.job.key_slot & 63];
    Rsp r;
    r.dst = q.dst;
    if (q.op == 0) {
      bool ok = s.valid && s.owner == env_.job.ring;
      r.wen = true;
      r.secret = true;
      r.data = ok ? s.data : Bn(0);
      r.flags = ok ? 0 : kFlagError;
    } else {
      bool ok = !s.valid || s.owner == env_.job.ring;
      if (ok) {
        s.valid = true;
        s.owner = env_.job.ring;
        s.data = q.a;
      }
      r.wen = false;
      r.flags = ok ? 0 : kFlagError;
    }
    r.ready_at = env_.cycle + 2 + env_.extra();
    q_.push_back(r);
  }
};

std::unique_ptr<Unit> make_keys(Env& env) { return std::make_unique<KeysModel>(env); }

// =============================================================================
// curvetab
// =============================================================================

static int words_of(int bits) { return (bits + 63) / 64; }

static uint64_t n0inv(const Bn& m) {
  Bn r(1), inv, t;
  BN_lshift(r.get(), r.get(), 64);
  if (!BN_mod_inverse(inv.get(), m.get(), r.get(), bn_ctx())) return 0;
  BN_sub(t.get(), r.get(), inv.get());
  return BN_get_word(t.get());
}

static int leading_ones(const Bn& v) {
  int t = 0;
  for (int i = v.bits() - 1; i >= 0 && v.bit(i); i--) t++;
  return t;
}

class CtabModel : public VarUnit {
 public:
  using VarUnit::VarUnit;
  bool ready() const override { return q_.empty(); }
  void accept(const Req& q) override {
    CurveParams& st = env_.staging;
    Rsp r;
    r.dst = q.dst;
    int lat = 2;
    // every staging operation but the commit leaves the target entry invalid
    if (q.op != 0 && q.op != 3 && env_.job.curve < 16) env_.entries[env_.job.curve].valid = false;
    switch (q.op) {
      case 0: {
        const CurveParams& c = env_.curve();
        r.wen = true;
        r.data = c.val[q.imm & 15];
        break;
      }
      case 1: {
        int idx = q.imm & 15;
        st.val[idx] = q.a;
        if (idx == 0) {
          st.p_bits = q.a.bits();
          st.p_words = words_of(st.p_bits);
          if (st.field != 0) st.field_bytes = (st.p_bits + 7) / 8;
          st.field_candidates = (33 + leading_ones(q.a) - 1) / std::max(1, leading_ones(q.a));
          st.p_n0inv = n0inv(q.a);
          lat = 70;
        } else if (idx == 5) {
          st.n_bits = q.a.bits();
          st.n_words = words_of(st.n_bits);
          st.scalar_bytes = (st.n_bits + 7) / 8;
          st.candidates = (33 + leading_ones(q.a) - 1) / std::max(1, leading_ones(q.a));
          st.n_n0inv = n0inv(q.a);
          lat = 70;
        } else if (idx == 6) {
          st.ladder_len = q.a.bits() + 64;
          st.ladder = (BN_is_odd(q.a.get()) && BN_mod_word(q.a.get(), 3) != 0) ? 0 : 1;
        }
        break;
      }
      case 2: {
        uint8_t h[16];
        bn_to_le(q.a, h, 16);
        int field = h[0], cof = h[1];
        int m = h[2] | (h[3] << 8), k1 = h[4] | (h[5] << 8), k2 = h[6] | (h[7] << 8),
            k3 = h[8] | (h[9] << 8);
        bool ok = field <= 2 && (cof == 1 || cof == 2 || cof == 4 || cof == 8);
        if (ok && field == 0) {
          bool penta = k2 != 0 || k3 != 0;
          ok = m >= 113 && m <= 571 && k1 > 0 && k1 < m;
          if (penta) ok = ok && k3 > 0 && k3 < k2 && k2 < k1;
          st.penta = penta;
        }
        st.field = field;
        st.cofactor = cof;
        st.m = m;
        st.k1 = k1;
        st.k2 = k2;
        st.k3 = k3;
        if (field == 0) st.field_bytes = (m + 7) / 8;
        st.folds = 2;
        r.wen = false;
        r.flags = ok ? 0 : kFlagError;
        break;
      }
      case 3: {
        st.valid = true;
        if (env_.job.curve < 16) env_.entries[env_.job.curve] = st;
        r.wen = false;
        break;
      }
      default:
        st = CurveParams();
        r.wen = false;
        break;
    }
    r.ready_at = env_.cycle + lat;
    q_.push_back(r);
  }
};

std::unique_ptr<Unit> make_ctab(Env& env) { return std::make_unique<CtabModel>(env); }
