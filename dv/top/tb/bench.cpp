// =============================================================================
// bench.cpp : clocking, register access and job helpers
// =============================================================================

#include "bench.h"
#include "model/modexp.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace tb {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string bytes_hex(const std::vector<uint8_t>& bytes) {
  std::string text;
  char pair[4];
  for (uint8_t byte : bytes) {
    std::snprintf(pair, sizeof pair, "%02x", byte);
    text += pair;
  }
  return text;
}

namespace {

constexpr uint64_t DescArea = 0x0000000410000000ull;
constexpr uint64_t CplArea  = 0x0000000420000000ull;

uint64_t entropy_seed(uint64_t seed) { return seed * 0x100 + 0x5EED; }

}  // namespace

// =============================================================================
// Clocking
// =============================================================================

Bench::Bench(VerilatedContext* context_in, uint64_t seed)
    : context(context_in),
      dut(new Dut(context_in)),
      random(seed),
      axil(seed ^ 0x1111),
      memory(seed ^ 0x2222),
      entropy(entropy_seed(seed), seed ^ 0x3333),
      skey(seed ^ 0x4444),
      model(entropy_seed(seed)) {
  model.bus_response = [this](uint64_t begin, uint64_t end, bool write) { return memory.response_for(begin, end, write); };
  // Start with reset released and then drop it, so that the falling edge
  // applies the asynchronous reset to every flop before the first clock.
  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->fault_arm_i = 0;
  dut->tb_event_valid_i = 0;
  dut->eval();
  dut->rst_ni = 0;
  dut->eval();
}

Bench::~Bench() { dut->final(); }

void Bench::check_quiet_in_reset() {
  struct Check {
    const char* name;
    bool value;
  } checks[] = {
      {"axil_aw_ready", dut->axil_aw_ready != 0}, {"axil_w_ready", dut->axil_w_ready != 0},
      {"axil_ar_ready", dut->axil_ar_ready != 0}, {"axil_b_valid", dut->axil_b_valid != 0},
      {"axil_r_valid", dut->axil_r_valid != 0},   {"axi_aw_valid", dut->axi_aw_valid != 0},
      {"axi_w_valid", dut->axi_w_valid != 0},     {"axi_ar_valid", dut->axi_ar_valid != 0},
      {"axi_b_ready", check_ready_in_reset && dut->axi_b_ready != 0},
      {"axi_r_ready", check_ready_in_reset && dut->axi_r_ready != 0},
      {"ent_ready_o", dut->ent_ready_o != 0},     {"skey_ready_o", dut->skey_ready_o != 0},
      {"skey_rsp_valid_o", dut->skey_rsp_valid_o != 0}, {"irq_o", dut->irq_o != 0}};
  for (const auto& check : checks)
    if (check.value) fail(std::string(check.name) + " asserted during reset, cycle " + std::to_string(cycle_));
}

void Bench::step(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) {
    bool in_reset = !dut->rst_ni;
    axil.drive(dut.get());
    memory.drive(dut.get());
    entropy.drive(dut.get(), cycle_);
    skey.drive(dut.get());
    dut->tb_event_valid_i = !cover_queue_.empty();
    if (!cover_queue_.empty()) {
      dut->tb_event_i = static_cast<uint8_t>(cover_queue_.front());
      cover_queue_.pop_front();
    }
    if (in_reset) {
      dut->axi_aw_ready = 0;
      dut->axi_w_ready = 0;
      dut->axi_ar_ready = 0;
      dut->axi_r_valid = 0;
      dut->axi_b_valid = 0;
    }

    dut->clk_i = 0;
    dut->eval();
    if (in_reset) check_quiet_in_reset();
    if (!skey.busy() || skey.beats_sent() > 0) {
      skey_waited_ = false;
    } else if (!in_reset && dut->skey_valid_i && !dut->skey_ready_o && !skey_waited_) {
      const lzp::Slot& slot = model.slots[skey.last().slot % lzp::NumSlots];
      if (!scrub_done || slot.state == lzp::SlotState::Scrubbing) cover(cover::SkeyWaitScrub);
      skey_waited_ = true;
    }
    if (!in_reset) {
      axil.sample(dut.get(), cycle_);
      memory.sample(dut.get(), cycle_);
      entropy.sample(dut.get(), cycle_);
      skey.sample(dut.get(), cycle_);
      if (monitor) monitor();
    }

    dut->clk_i = 1;
    dut->eval();
    context->timeInc(1);
    if (!in_reset) {
      axil.commit();
      memory.commit(cycle_);
      entropy.commit();
      skey.commit();
    }
    ++cycle_;

    if (context->gotError() || context->gotFinish())
      fail("simulation stopped by an assertion or $finish at cycle " + std::to_string(cycle_));
    if (cycle_ > cycle_limit) fail("watchdog: test ran past " + std::to_string(cycle_limit) + " cycles");
  }
}

void Bench::wait_until(const std::function<bool()>& condition, uint64_t limit, const std::string& what) {
  for (uint64_t waited = 0; !condition(); ++waited) {
    if (waited >= limit) fail("timeout after " + std::to_string(limit) + " cycles: " + what);
    step();
  }
}

void Bench::assert_reset() {
  dut->rst_ni = 0;
  dut->eval();
  axil.reset();
  memory.reset();
  skey.reset();
  model.reset();
  model.entropy_used = entropy.consumed;
  scrub_done = false;
  pending.clear();
  entropy_predictable_ = true;
}

void Bench::release_reset() {
  dut->rst_ni = 1;
  release_cycle_ = cycle_;
}

void Bench::reset(uint64_t cycles) {
  assert_reset();
  step(cycles);
  release_reset();
  step();
}

// =============================================================================
// Register port
// =============================================================================

uint32_t Bench::read(uint32_t address, int* response) {
  AxilAccess access;
  access.write = false;
  access.address = address;
  axil.start(access);
  wait_until([&] { return !axil.busy(); }, 2000, "AXI-Lite read of " + hex(address));
  if (response)
    *response = axil.last_read().response;
  else if (axil.last_read().response != lzp::RespOkay)
    fail("AXI-Lite read of " + hex(address) + " answered " + std::to_string(axil.last_read().response));
  return axil.last_read().read_data;
}

int Bench::write(uint32_t address, uint32_t data, uint8_t strobe) {
  cover_register_write(address & ~3u, data);
  AxilAccess access;
  access.write = true;
  access.address = address;
  access.data = data;
  access.strobe = strobe;
  axil.start(access);
  wait_until([&] { return !axil.busy(); }, 2000, "AXI-Lite write of " + hex(address));
  return axil.last_write().response;
}

void Bench::expect_read(uint32_t address, uint32_t expected, const std::string& what, uint32_t mask) {
  uint32_t value = read(address);
  if ((value & mask) != (expected & mask))
    fail(what + " at " + hex(address) + ": read " + hex(value) + ", expected " + hex(expected) +
         " (mask " + hex(mask) + ")");
}

void Bench::expect_read_deferred(uint32_t address, uint32_t expected, const std::string& what, uint32_t mask) {
  uint32_t value = read(address);
  if ((value & mask) != (expected & mask))
    defer(what, "read " + hex(value) + " at " + hex(address) + ", expected " + hex(expected));
}

// =============================================================================
// Keys and curves
// =============================================================================

void Bench::wait_scrub_done(uint64_t limit) {
  for (;;) {
    uint64_t issued = cycle_;
    if (read(reg::Status) & reg::StatusScrubDone) break;
    if (issued - release_cycle_ > limit)
      fail("SCRUB_DONE not set " + std::to_string(issued - release_cycle_) + " cycles after reset");
    step(4);
  }
  scrub_done = true;
}

int Bench::key_window(int ring, int slot, const Bn& key, const lzp::KeyMeta& meta) {
  auto bytes = key.bytes(72, false);
  for (int word = 0; word < lzp::KeyWords; ++word) {
    uint32_t value = 0;
    std::memcpy(&value, &bytes[4 * word], 4);
    if (write(reg::KeyData + 4 * word, value) != lzp::RespOkay) fail("KEY_DATA write refused");
  }
  bool accepted = model.key_commit(ring, slot, key, meta, scrub_done);
  int response = write(reg::KeyCmd, meta.key_cmd_bits() | (static_cast<uint32_t>(ring) << 8) |
                                        static_cast<uint32_t>(slot));
  int expected = accepted ? lzp::RespOkay : lzp::RespSlvErr;
  if (response != expected)
    fail("KEY_CMD ring " + std::to_string(ring) + " slot " + std::to_string(slot) + ": response " +
         std::to_string(response) + ", expected " + std::to_string(expected));
  if (accepted) secrets.push_back(key);
  return response;
}

int Bench::secure_load(int ring, int slot, const Bn& key, const lzp::KeyMeta& meta, uint64_t limit) {
  auto bytes = key.bytes(72, false);
  KeyLoad load{};
  load.slot = slot;
  load.ring = ring;
  load.meta = meta;
  for (int beat = 0; beat < lzp::KeyBeats; ++beat) std::memcpy(&load.beats[beat], &bytes[8 * beat], 8);
  lzp::SkeyStatus expected = model.secure_load(ring, slot, key, meta);
  skey.start(load);
  wait_until([&] { return !skey.busy(); }, limit,
             "secure key port response for slot " + std::to_string(slot));
  int status = skey.last().status;
  if (status != expected)
    fail("secure load ring " + std::to_string(ring) + " slot " + std::to_string(slot) + ": status " +
         std::to_string(status) + ", expected " + std::to_string(expected));
  if (status == lzp::SkeyOk) secrets.push_back(key);
  return status;
}

void Bench::check_slot_registers(const std::string& what) {
  uint64_t valid = read(reg::SlotValidLo) | static_cast<uint64_t>(read(reg::SlotValidHi)) << 32;
  if (valid != model.slot_valid_mask())
    fail(what + ": SLOT_VALID " + hex(valid) + ", expected " + hex(model.slot_valid_mask()));
  for (int word = 0; word < 8; ++word) {
    uint32_t owner = read(reg::SlotOwner + 4 * word);
    if (owner != model.slot_owner_word(word))
      fail(what + ": SLOT_OWNER word " + std::to_string(word) + " " + hex(owner) + ", expected " +
           hex(model.slot_owner_word(word)));
  }
}

void Bench::wait_slot_scrubbed(int slot, uint64_t limit) {
  uint32_t address = slot < 32 ? reg::SlotScrubLo : reg::SlotScrubHi;
  uint64_t start = cycle_;
  while ((read(address) >> (slot % 32)) & 1) {
    if (cycle_ - start > limit) fail("slot " + std::to_string(slot) + " still scrubbing");
    step(8);
  }
  model.scrub_finished(slot);
}

// =============================================================================
// Rings and jobs
// =============================================================================

void Bench::setup_ring(int ring, int log2size, int weight, bool enable) {
  lzp::RingState& state = model.rings[ring];
  state = lzp::RingState();
  state.desc_base = DescArea + 0x10000ull * ring;
  state.cpl_base = CplArea + 0x10000ull * ring;
  state.log2size = log2size;
  state.weight = weight;
  state.enabled = enable;

  write(reg::ring(ring, reg::DescLo), static_cast<uint32_t>(state.desc_base));
  write(reg::ring(ring, reg::DescHi), static_cast<uint32_t>(state.desc_base >> 32));
  write(reg::ring(ring, reg::CplLo), static_cast<uint32_t>(state.cpl_base));
  write(reg::ring(ring, reg::CplHi), static_cast<uint32_t>(state.cpl_base >> 32));
  write(reg::ring(ring, reg::Size), static_cast<uint32_t>(log2size));
  expect_read(reg::ring(ring, reg::DescLo), static_cast<uint32_t>(state.desc_base), "DESC_LO");
  expect_read(reg::ring(ring, reg::DescHi), static_cast<uint32_t>(state.desc_base >> 32), "DESC_HI");
  expect_read(reg::ring(ring, reg::CplLo), static_cast<uint32_t>(state.cpl_base), "CPL_LO");
  expect_read(reg::ring(ring, reg::CplHi), static_cast<uint32_t>(state.cpl_base >> 32), "CPL_HI");
  expect_read(reg::ring(ring, reg::Size), static_cast<uint32_t>(log2size), "SIZE", 0xF);
  write(reg::ring(ring, reg::RCtrl), (enable ? reg::RingEnable : 0) | static_cast<uint32_t>(weight) << 4);

  memory.allowed_writes.emplace_back(state.cpl_base, state.cpl_base + 16ull * state.size());
  memory.check_writes = true;
}

uint64_t Bench::alloc(size_t bytes, int misalign) {
  arena_ = (arena_ + 63) & ~63ull;
  uint64_t address = arena_ + static_cast<uint64_t>(misalign);
  arena_ = address + bytes + 64;
  return address;
}

void Bench::submit(int ring, const lzp::Descriptor& desc, bool ring_doorbell) {
  lzp::RingState& state = model.rings[ring];
  PendingJob job;
  job.ring = ring;
  job.index = state.prod;
  job.desc = desc;
  memory.write(state.desc_addr(job.index), desc.encode());

  auto reader = [this](uint64_t address, size_t length) { return memory.read(address, length); };
  if (static_cast<uint16_t>(state.prod - state.cpl_cons) >= state.size()) cover(cover::CplRingFull);
  cover_submit(ring, desc, job);
  job.expected = model.execute(ring, desc, reader);
  for (const auto& range : job.expected.write_ranges) memory.allowed_writes.push_back(range);
  job.outputs = job.expected.write_ranges;

  job.entropy_before = entropy.consumed;
  job.write_log_start = memory.write_log.size();
  ++state.prod;
  if (ring_doorbell) {
    if (write(reg::ring(ring, reg::Prod), state.prod) != lzp::RespOkay) fail("doorbell write refused");
    job.doorbell_cycle = axil.last_write().response_cycle;
  }
  pending.push_back(job);
}

// one PROD write for every descriptor submitted since the last one
void Bench::doorbell(int ring) {
  if (write(reg::ring(ring, reg::Prod), model.rings[ring].prod) != lzp::RespOkay) fail("doorbell write refused");
  for (auto& job : pending)
    if (job.ring == ring && !job.doorbell_cycle) job.doorbell_cycle = axil.last_write().response_cycle;
}

JobResult Bench::wait_job(int ring, uint64_t limit) {
  auto found = std::find_if(pending.begin(), pending.end(), [&](const PendingJob& job) { return job.ring == ring; });
  if (found == pending.end()) fail("no pending job on ring " + std::to_string(ring));
  PendingJob job = *found;
  pending.erase(found);

  const lzp::RingState& state = model.rings[ring];
  uint64_t record_address = state.cpl_addr(state.cpl_prod);
  // An earlier record of the ring can sit in the same entry, so the search
  // starts after the ring's last claimed record as well as after the doorbell.
  size_t record_log = 0;
  size_t first = std::max(job.write_log_start, ring_log_floor_[ring]);
  wait_until(
      [&] {
        for (size_t i = first; i < memory.write_log.size(); ++i) {
          const WriteRecord& write = memory.write_log[i];
          if (write.responded && write.begin <= record_address && record_address < write.end) {
            record_log = i;
            return true;
          }
        }
        return false;
      },
      limit,
      "completion of ring " + std::to_string(ring) + " index " + std::to_string(job.index) + " (" +
          lzp::status_name(job.expected.status) + " expected)");

  claimed_writes.insert(record_log);
  ring_log_floor_[ring] = record_log + 1;
  JobResult result;
  result.record = lzp::CompletionRecord::decode(memory.read(record_address, 16).data());
  result.expected = job.expected;
  result.doorbell_cycle = job.doorbell_cycle;
  result.completion_cycle = memory.write_log[record_log].response_cycle;
  result.entropy_words = entropy.consumed - job.entropy_before;
  check_job(job, result);
  if (verbose)
    std::printf("  ring %2d index %5u %-14s record %7u port %7llu entropy %llu\n", ring, job.index,
                lzp::status_name(result.record.status), result.record.cycles,
                static_cast<unsigned long long>(result.port_cycles()),
                static_cast<unsigned long long>(result.entropy_words));

  // software consumes the record
  if (auto_consume) {
    lzp::RingState& consumed = model.rings[ring];
    consumed.cpl_cons = consumed.cpl_prod;
    if (write(reg::ring(ring, reg::CplCons), consumed.cpl_cons) != lzp::RespOkay) fail("CPL_CONS write refused");
  }
  return result;
}

void Bench::check_job(const PendingJob& job, JobResult& result) {
  const lzp::Expected& expected = job.expected;
  const lzp::CompletionRecord& record = result.record;
  std::string where = "ring " + std::to_string(job.ring) + " index " + std::to_string(job.index);

  uint8_t status = expected.status_known ? expected.status : record.status;
  lzp::CompletionRecord predicted = model.complete(job.ring, job.index, status);

  if (cover::status_event(record.status) >= 0) cover(cover::status_event(record.status));
  if (job.cover_opcode >= 0) cover(job.cover_opcode);
  if (record.status == lzp::StOk)
    for (int event : job.cover_transfers) cover(event);

  if (record.status != status)
    fail(where + ": status " + lzp::status_name(record.status) + " (" + std::to_string(record.status) +
         "), expected " + lzp::status_name(status) + (expected.note.empty() ? "" : " [" + expected.note + "]"));
  if (record.index != predicted.index)
    fail(where + ": record index " + std::to_string(record.index) + ", expected " + std::to_string(predicted.index));
  if (record.phase != predicted.phase) fail(where + ": record phase bit wrong");
  if (record.spare != 0 || record.upper != 0) fail(where + ": record reserved bits not zero");
  // jobs that never reach the sequencer may carry a zero count
  bool executed = status != lzp::StDescError && status != lzp::StAborted;
  // the model predicts the count of a job that the admission checks refuse
  bool refused = status == lzp::StBadOpcode || status == lzp::StBadCurve || status == lzp::StCurveError ||
                 status == lzp::StKeyError || status == lzp::StLengthError;
  bool predicted_count = refused && expected.cycles >= 0;
  if (predicted_count && record.cycles != expected.cycles)
    fail(where + ": record cycle count " + std::to_string(record.cycles) + ", expected " +
         std::to_string(expected.cycles));
  if ((executed && !predicted_count && record.cycles == 0) || record.cycles > result.port_cycles())
    fail(where + ": record cycle count " + std::to_string(record.cycles) + " outside (0, " +
         std::to_string(result.port_cycles()) + "]");

  for (const auto& write : expected.status_known ? expected.writes : decltype(expected.writes)()) {
    auto seen = memory.read(write.first, write.second.size());
    if (seen != write.second && write.second.size() > 160) {
      // a long-integer result, told by its first differing byte
      size_t first = 0, count = 0;
      for (size_t i = 0; i < seen.size(); ++i)
        if (seen[i] != write.second[i]) {
          if (!count) first = i;
          ++count;
        }
      size_t from = first >= 8 ? first - 8 : 0;
      size_t to = std::min(seen.size(), first + 8);
      std::vector<uint8_t> seen_part(seen.begin() + from, seen.begin() + to);
      std::vector<uint8_t> expected_part(write.second.begin() + from, write.second.begin() + to);
      fail(where + ": result of " + std::to_string(seen.size()) + " bytes at " + hex(write.first) + " differs in " +
           std::to_string(count) + " bytes, first at byte " + std::to_string(first) + ": bytes " +
           std::to_string(from) + " to " + std::to_string(to - 1) + " are " + bytes_hex(seen_part) + ", expected " +
           bytes_hex(expected_part) + (expected.note.empty() ? "" : " [" + expected.note + "]"));
    }
    if (seen != write.second)
      fail(where + ": result at " + hex(write.first) + " is " + bytes_hex(seen) + ", expected " +
           bytes_hex(write.second));
  }

  // a job that fails writes no result, except where the failure is the write
  if (record.status != lzp::StOk && record.status != lzp::StBusError && record.status != lzp::StFault)
    for (size_t i = job.write_log_start; i < memory.write_log.size(); ++i)
      for (const auto& range : job.outputs)
        if (memory.write_log[i].begin < range.second && range.first < memory.write_log[i].end)
          fail(where + ": result written although the job ended " + lzp::status_name(record.status));

  // entropy words, compared in total whenever the engine has drained
  if (expected.entropy_words < 0) entropy_predictable_ = false;
  if (pending.empty()) {
    if (entropy_predictable_ && check_entropy_count && model.entropy_used != entropy.consumed)
      fail(where + ": engine has taken " + std::to_string(entropy.consumed) + " entropy words, model expects " +
           std::to_string(model.entropy_used) + " (this job " + std::to_string(result.entropy_words) +
           ", expected " + std::to_string(expected.entropy_words) + ")");
    model.entropy_used = entropy.consumed;
    entropy_predictable_ = true;
  }
}

JobResult Bench::run(int ring, const lzp::Descriptor& desc, uint64_t limit) {
  submit(ring, desc);
  return wait_job(ring, limit);
}

void Bench::load_curve(int ring, int entry, const lzp::Curve& curve, int expected_status) {
  auto block = curve.parameter_block();
  uint64_t address = alloc(block.size());
  memory.write(address, block);
  lzp::Descriptor desc;
  desc.opcode = lzp::OpCurveLoad;
  desc.curve = static_cast<uint8_t>(entry);
  desc.in[0] = address;
  submit(ring, desc);
  if (pending.back().expected.status != expected_status)
    fail("model predicts " + std::string(lzp::status_name(pending.back().expected.status)) +
         " for the curve load of " + curve.name + ", test expects " + lzp::status_name(expected_status));
  wait_job(ring, 1500000);
  expect_read(reg::CurveValid, model.curve_valid_mask(), "CURVE_VALID after loading " + curve.name, 0xFFFF);
}

// =============================================================================
// Cover events
// =============================================================================

void Bench::drain_cover() {
  while (!cover_queue_.empty()) step();
  step();
}

// Aborts and ring resets are classed by the transfers outstanding on the
// memory port when the CTRL write is issued, as the bench sees them.
void Bench::cover_register_write(uint32_t address, uint32_t data) {
  auto job_of_ring = [&](int ring) {
    return std::any_of(pending.begin(), pending.end(), [&](const PendingJob& job) { return job.ring == ring; });
  };
  if (address == reg::Ctrl && (data & 1)) cover(cover::Quiesce);
  if (address == reg::KeyCmd && skey.busy()) cover(cover::CommitDuringLoad);
  if (address == reg::Zeroize) {
    int slot = static_cast<int>(data & 63);
    if (skey.busy() && skey.last().slot == slot) cover(cover::ZeroizeDuringLoad);
    for (const auto& job : pending) {
      uint8_t opcode = job.desc.opcode;
      bool uses_slot = opcode == lzp::OpKeygen || opcode == lzp::OpEcdh || opcode == lzp::OpSign ||
                       ((opcode == lzp::OpPointMul || opcode == lzp::OpX25519) && (job.desc.flags & lzp::FlagKeyInSlot));
      if (uses_slot && job.desc.key_slot == slot) cover(cover::ZeroizeDuringJob);
    }
  }
  if (address < reg::RingBase || address >= reg::ring(lzp::NumRings, 0)) return;
  if ((address - reg::RingBase) % reg::RingStride != reg::RCtrl) return;
  int ring = static_cast<int>((address - reg::RingBase) / reg::RingStride);
  bool busy = job_of_ring(ring);
  const lzp::RingState& state = model.rings[ring];
  if (data & reg::RingReset) {
    if (skey.busy() && skey.last().ring == ring) cover(cover::RingResetDuringLoad);
    if (!busy && !memory.outstanding()) cover(cover::ResetIdle);
    if (memory.outstanding_id(0)) cover(cover::ResetFetch);
    if (busy && memory.outstanding_id(1)) cover(cover::ResetLoad);
    if (busy && memory.outstanding_id(2)) cover(cover::ResetStore);
    if (memory.outstanding_id(3)) cover(cover::ResetRecord);
  } else if (data & reg::RingAbort) {
    if (!busy) cover(cover::AbortIdle);
    if (busy && memory.outstanding_id(0)) cover(cover::AbortFetch);
    if (busy && memory.outstanding_id(1)) cover(cover::AbortLoad);
    if (busy && memory.outstanding_id(2)) cover(cover::AbortStore);
    if (busy && static_cast<uint16_t>(state.prod - state.cpl_cons) > state.size()) cover(cover::AbortFlushWait);
    if (busy && !memory.outstanding()) cover(cover::AbortQueued);
  }
}

// Opcode by field type, operand transfers by alignment, byte order and
// length, and the scalar and point edges of the job's inputs.
void Bench::cover_submit(int ring, const lzp::Descriptor& desc, PendingJob& job) {
  uint8_t opcode = desc.opcode;
  if (opcode == lzp::OpModexpPub || opcode == lzp::OpModexp) {
    lzp::LongJob long_job = lzp::LongJob::from(desc);
    if (long_job.lengths_ok())
      job.cover_opcode = opcode == lzp::OpModexpPub ? cover::ModexpPub
                         : long_job.prime           ? cover::ModexpPrime
                                                    : cover::Modexp;
    return;
  }
  if (opcode >= 0x0B && opcode <= 0x0E) {
    job.cover_opcode = cover::OpcodeReserved;
    return;
  }
  if (opcode == lzp::OpCurveLoad) {
    std::string reason;
    auto loaded = lzp::curve_from_block(memory.read(desc.in[0], 16 + 6 * 72), reason);
    if (loaded) job.cover_opcode = cover::CurveLoadBinary + static_cast<int>(loaded->field);
    return;
  }
  if (desc.curve >= lzp::NumCurves || !model.curves[desc.curve].valid) return;
  const lzp::Curve& curve = *model.curves[desc.curve].curve;
  bool montgomery = curve.field == lzp::FieldType::Montgomery;
  if (opcode == lzp::OpX25519 && montgomery) {
    job.cover_opcode = cover::X25519Montgomery;
  } else if (opcode >= lzp::OpKeygen && opcode <= lzp::OpPointMul && !montgomery) {
    job.cover_opcode = cover::OpcodeByField + 2 * (opcode - lzp::OpKeygen) + (curve.field == lzp::FieldType::Prime);
  } else {
    return;
  }

  int F = montgomery ? 32 : curve.field_bytes;
  int S = montgomery ? 32 : curve.scalar_bytes;
  bool in_big = desc.flags & lzp::FlagInBig;
  bool out_big = desc.flags & lzp::FlagOutBig;
  bool in_slot = desc.flags & lzp::FlagKeyInSlot;
  auto transfer = [&](bool store, uint64_t address, int bytes) {
    bool big = store ? out_big : in_big;
    job.cover_transfers.push_back(cover::Dma + 8 * store + 4 * (address % 16 != 0) + 2 * big + (bytes > 32));
  };
  switch (opcode) {
    case lzp::OpKeygen: transfer(true, desc.out[0], F); break;
    case lzp::OpValidate: transfer(false, desc.in[0], F); break;
    case lzp::OpEcdh: transfer(false, desc.in[0], F); transfer(true, desc.out[0], F); break;
    case lzp::OpSign: transfer(false, desc.in[0], S); transfer(true, desc.out[0], S); break;
    case lzp::OpVerify:
      transfer(false, desc.in[0], F);
      transfer(false, desc.in[1], S);
      transfer(false, desc.in[2], S);
      break;
    case lzp::OpPointMul:
    case lzp::OpX25519:
      transfer(false, desc.in[0], F);
      if (!in_slot) transfer(false, desc.in[1], S);
      transfer(true, desc.out[0], F);
      break;
    default: break;
  }
  if (montgomery) return;

  // scalar from memory or key from a slot
  auto scalar_edges = [&](const Bn& scalar, bool from_slot) {
    Bn order_minus_one;
    BN_sub(order_minus_one.get(), curve.n.get(), BN_value_one());
    if (scalar.is_zero()) cover(from_slot ? cover::KeyZero : cover::ScalarZero);
    if (!from_slot && scalar == Bn(1)) cover(cover::ScalarOne);
    if (!from_slot && scalar == order_minus_one) cover(cover::ScalarOrderMinusOne);
    if (!(scalar < curve.n)) cover(from_slot ? cover::KeyNotBelowOrder : cover::ScalarNotBelowOrder);
  };
  bool slot_key = opcode == lzp::OpEcdh || opcode == lzp::OpSign || (opcode == lzp::OpPointMul && in_slot);
  if (slot_key && desc.key_slot < lzp::NumSlots && model.slots[desc.key_slot].state == lzp::SlotState::Valid &&
      model.slots[desc.key_slot].owner == ring)
    scalar_edges(model.slots[desc.key_slot].key, true);
  if (opcode == lzp::OpPointMul && !in_slot) {
    auto bytes = memory.read(desc.in[1], S);
    scalar_edges(Bn::from_bytes(bytes.data(), S, in_big), false);
  }

  // input point
  if (opcode == lzp::OpValidate || opcode == lzp::OpEcdh || opcode == lzp::OpVerify || opcode == lzp::OpPointMul) {
    auto raw = memory.read(desc.in[0], 2 * F);
    Bn x = Bn::from_bytes(raw.data(), F, in_big);
    Bn y = Bn::from_bytes(raw.data() + F, F, in_big);
    lzp::Point point = lzp::Point::at(x, y);
    if (x.is_zero() && y.is_zero()) {
      cover(cover::PointAllZero);
    } else if (!curve.in_field(x) || !curve.in_field(y)) {
      cover(cover::PointOutOfRange);
    } else if (!curve.on_curve(point)) {
      cover(cover::PointOffCurve);
    } else {
      if (curve.field == lzp::FieldType::Binary && x.is_zero()) cover(cover::PointBinaryXZero);
      if (curve.cofactor > 1 && !curve.mul(curve.n, point).infinity) cover(cover::PointOutsideGroup);
    }
  }
}

// Every write into a completion ring must be the record of a job the test
// waited for, so a record written twice or for no job fails.
void Bench::check_completions_claimed() {
  if (!check_completion_writes) return;
  for (size_t i = 0; i < memory.write_log.size(); ++i) {
    if (claimed_writes.count(i)) continue;
    for (int ring = 0; ring < lzp::NumRings; ++ring) {
      const lzp::RingState& state = model.rings[ring];
      uint64_t end = state.cpl_base + 16ull * state.size();
      if (state.log2size && memory.write_log[i].begin < end && state.cpl_base < memory.write_log[i].end)
        fail("completion ring " + std::to_string(ring) + " written at " + hex(memory.write_log[i].begin) +
             " with no job waiting for that record");
    }
  }
}

void Bench::check_no_leak() {
  // runs of consecutive bytes written by the engine, operands placed by the
  // harness excluded
  std::vector<std::vector<uint8_t>> runs;
  uint64_t next = UINT64_MAX;
  for (const auto& entry : memory.engine_bytes()) {
    if (entry.first != next) runs.emplace_back();
    runs.back().push_back(entry.second);
    next = entry.first + 1;
  }
  for (const Bn& secret : secrets) {
    if (secret.bits() < 64) continue;
    int length = (secret.bits() + 7) / 8;
    for (bool big : {false, true}) {
      auto pattern = secret.bytes(length, big);
      for (const auto& run : runs)
        if (std::search(run.begin(), run.end(), pattern.begin(), pattern.end()) != run.end())
          fail("key-slot contents found in memory written by the engine");
    }
  }
}

}  // namespace tb
