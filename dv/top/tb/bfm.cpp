// =============================================================================
// bfm.cpp : bus-functional models of the engine's ports
// =============================================================================

#include "bfm.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace tb {

namespace {

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

void fail(const std::string& message) { throw TestFailure{message}; }

namespace {
std::vector<std::string> deferred_messages;
std::set<std::string> deferred_kinds;
}  // namespace

void defer(const std::string& kind, const std::string& details) {
  if (deferred_kinds.insert(kind).second) deferred_messages.push_back(kind + " (" + details + ")");
}

const std::vector<std::string>& deferred() { return deferred_messages; }

// =============================================================================
// AXI4-Lite host
// =============================================================================

void AxilHost::start(const AxilAccess& access) {
  AxilAccess& slot = access.write ? write_ : read_;
  slot = access;
  slot.aw_delay = max_delay ? random_.below(max_delay + 1) : 0;
  slot.w_delay  = access.write && max_delay ? random_.below(max_delay + 1) : 0;
  (access.write ? write_active_ : read_active_) = true;
}

// For reads aw_delay and aw_done stand for the AR channel.
void AxilHost::drive(Dut* dut) {
  b_ready_ = write_active_ && random_.percent(ready_chance);
  r_ready_ = read_active_ && random_.percent(ready_chance);

  dut->axil_aw_valid = write_active_ && !write_.aw_done && write_.aw_delay == 0;
  dut->axil_aw_addr  = write_.address;
  dut->axil_aw_prot  = 0;
  dut->axil_w_valid  = write_active_ && !write_.w_done && write_.w_delay == 0;
  dut->axil_w_data   = write_.data;
  dut->axil_w_strb   = write_.strobe;
  dut->axil_b_ready  = b_ready_;
  dut->axil_ar_valid = read_active_ && !read_.aw_done && read_.aw_delay == 0;
  dut->axil_ar_addr  = read_.address;
  dut->axil_ar_prot  = 0;
  dut->axil_r_ready  = r_ready_;
}

void AxilHost::sample(Dut* dut, uint64_t cycle) {
  aw_fire_ = dut->axil_aw_valid && dut->axil_aw_ready;
  w_fire_  = dut->axil_w_valid && dut->axil_w_ready;
  ar_fire_ = dut->axil_ar_valid && dut->axil_ar_ready;
  b_fire_  = dut->axil_b_valid && dut->axil_b_ready;
  r_fire_  = dut->axil_r_valid && dut->axil_r_ready;

  bool write_issued = write_active_ && write_.aw_done && write_.w_done;
  bool read_issued  = read_active_ && read_.aw_done;
  if (dut->axil_b_valid && !write_issued)
    fail("AXI-Lite B valid without an accepted write, cycle " + std::to_string(cycle));
  if (dut->axil_r_valid && !read_issued)
    fail("AXI-Lite R valid without an accepted read, cycle " + std::to_string(cycle));

  if (aw_fire_) write_.aw_cycle = cycle;
  if (w_fire_) write_.w_cycle = cycle;
  if (ar_fire_) read_.aw_cycle = cycle;
  if (b_fire_) {
    write_.response = dut->axil_b_resp;
    write_.response_cycle = cycle;
  }
  if (r_fire_) {
    read_.response = dut->axil_r_resp;
    read_.read_data = dut->axil_r_data;
    read_.response_cycle = cycle;
  }
}

void AxilHost::commit() {
  if (aw_fire_) write_.aw_done = true;
  if (w_fire_) write_.w_done = true;
  if (ar_fire_) read_.aw_done = true;
  for (AxilAccess* slot : {&write_, &read_}) {
    if (slot->aw_delay) --slot->aw_delay;
    if (slot->w_delay) --slot->w_delay;
  }
  if (b_fire_ && write_active_) {
    write_.done = true;
    write_active_ = false;
    last_ = write_;
  }
  if (r_fire_ && read_active_) {
    read_.done = true;
    read_active_ = false;
    last_ = read_;
  }
}

// =============================================================================
// AXI4 memory
// =============================================================================

uint8_t AxiMemory::byte(uint64_t address) const {
  auto page = pages_.find(address >> 12);
  return page == pages_.end() ? 0 : page->second[address & 0xFFF];
}

void AxiMemory::set_byte(uint64_t address, uint8_t value) {
  auto& page = pages_[address >> 12];
  page[address & 0xFFF] = value;
}

std::vector<uint8_t> AxiMemory::read(uint64_t address, size_t length) const {
  std::vector<uint8_t> data(length);
  for (size_t i = 0; i < length; ++i) data[i] = byte(address + i);
  return data;
}

void AxiMemory::write(uint64_t address, const std::vector<uint8_t>& data) {
  for (size_t i = 0; i < data.size(); ++i) set_byte(address + i, data[i]);
}

uint64_t AxiMemory::outstanding() const {
  return pending_aw_.size() + reads_.size() + responses_.size();
}

int AxiMemory::outstanding_id(int id) const {
  int count = 0;
  for (const auto* queue : {&pending_aw_, &reads_, &responses_})
    count += static_cast<int>(std::count_if(queue->begin(), queue->end(), [&](const Burst& burst) { return burst.id == id; }));
  return count;
}

void AxiMemory::reset() {
  pending_aw_.clear();
  pending_w_data_.clear();
  pending_w_strobe_.clear();
  pending_w_last_.clear();
  pending_w_beat_.clear();
  reads_.clear();
  responses_.clear();
  read_current_ = -1;
  write_current_ = -1;
  r_valid_ = false;
  b_valid_ = false;
  r_error_ = -1;
  aw_presented_ = 0;
  w_presented_ = 0;
  for (auto& record : write_log) record.responded = true;
}

int AxiMemory::error_for(uint64_t begin, uint64_t end, bool is_write) const {
  for (const auto& range : errors) {
    if (is_write ? !range.writes : !range.reads) continue;
    if (begin < range.end && range.begin < end) return range.response;
  }
  return lzp::RespOkay;
}

int AxiMemory::beat_error_for(uint64_t begin, uint64_t end, bool is_write) const {
  for (size_t i = 0; i < beat_errors.size(); ++i) {
    const BeatError& error = beat_errors[i];
    if (error.write != is_write || error.address < begin || error.address >= end) continue;
    uint64_t beats = (end - (begin & ~15ull) + 15) / 16;
    if (!is_write && error.beat >= 0 && static_cast<uint64_t>(error.beat) >= beats) continue;
    return static_cast<int>(i);
  }
  return -1;
}

int AxiMemory::response_for(uint64_t begin, uint64_t end, bool is_write) const {
  int response = error_for(begin, end, is_write);
  if (response >= lzp::RespSlvErr) return response;
  int error = beat_error_for(begin, end, is_write);
  return error >= 0 ? beat_errors[error].response : response;
}

int AxiMemory::read_response(const Burst& burst, int* error) const {
  *error = -1;
  if (burst.response >= lzp::RespSlvErr || beat_errors.empty()) return burst.response;
  uint64_t bytes = 1ull << burst.size;
  uint64_t beat_begin = beat_address(burst, burst.beat) & ~(bytes - 1);
  uint64_t burst_end = (beat_address(burst, burst.length) & ~(bytes - 1)) + bytes;
  for (size_t i = 0; i < beat_errors.size(); ++i) {
    const BeatError& candidate = beat_errors[i];
    if (candidate.write) continue;
    bool hit = candidate.beat < 0
                   ? candidate.address >= beat_begin && candidate.address < beat_begin + bytes
                   : candidate.beat == burst.beat && candidate.address >= burst.address && candidate.address < burst_end;
    if (hit) {
      *error = static_cast<int>(i);
      return candidate.response;
    }
  }
  return burst.response;
}

uint64_t AxiMemory::beat_address(const Burst& burst, int beat) const {
  uint64_t bytes = 1ull << burst.size;
  if (burst.burst == 0 || beat == 0) return burst.address;
  return (burst.address & ~(bytes - 1)) + beat * bytes;
}

void AxiMemory::check_burst(const Burst& burst, const char* channel) const {
  std::string where = std::string(channel) + " at " + hex(burst.address);
  if (burst.size > 4) fail(where + ": size wider than the bus");
  if (burst.burst != 0 && burst.burst != 1) fail(where + ": WRAP or reserved burst type");
  if (burst.burst == 1) {
    uint64_t last = beat_address(burst, burst.length) + (1ull << burst.size) - 1;
    if ((burst.address >> 12) != (last >> 12)) fail(where + ": burst crosses a 4 KiB boundary");
  }
}

// Transfer shapes and limits per AxID class of the memory port.
void AxiMemory::check_traffic_class(const Burst& burst, bool is_write) const {
  std::string where = std::string(is_write ? "AW" : "AR") + " ID " + std::to_string(burst.id) + " at " +
                      hex(burst.address) + " len " + std::to_string(burst.length) + " size " +
                      std::to_string(burst.size) + " cache " + std::to_string(burst.cache) + " prot " +
                      std::to_string(burst.prot);
  if (burst.size != 4 || burst.burst != 1) defer("memory port: not an INCR burst of 16-byte beats", where);
  if (burst.cache != 2 || burst.prot != 0) defer("memory port: AxCACHE or AxPROT not as specified", where);
  auto count = [](const std::deque<Burst>& queue, int id) {
    return std::count_if(queue.begin(), queue.end(), [&](const Burst& item) { return id < 0 || item.id == id; });
  };
  if (!is_write) {
    if (burst.id == 0) {
      if (burst.length != 3 || burst.address % 64) defer("memory port: descriptor fetch not 4 aligned beats", where);
      if (count(reads_, 0)) defer("memory port: second descriptor fetch outstanding", where);
    } else if (burst.id == 1) {
      if (burst.length + 1 > static_cast<int>(max_job_beats) || burst.address % 16)
        defer("memory port: operand load shape", where);
    } else {
      defer("memory port: read with an unused ID", where);
    }
    // a read that ends in this cycle no longer counts
    bool read_ends = r_fire_ && read_current_ >= 0 && reads_[read_current_].beat == reads_[read_current_].length;
    if (count(reads_, -1) - (read_ends ? 1 : 0) >= 8) defer("memory port: more than 8 reads outstanding", where);
    return;
  }
  if (burst.id == 2) {
    if (burst.length + 1 > static_cast<int>(max_job_beats))
      defer("memory port: result store longer than " + std::to_string(max_job_beats) + " beats", where);
  } else if (burst.id == 3) {
    if (burst.length != 0 || burst.address % 16) defer("memory port: completion record not one aligned beat", where);
    if (count(pending_aw_, 3) + count(responses_, 3) >= 1) defer("memory port: second completion write outstanding", where);
  } else {
    defer("memory port: write with an unused ID", where);
  }
  if (count(pending_aw_, -1) + count(responses_, -1) - (b_fire_ ? 1 : 0) >= 4)
    defer("memory port: more than 4 writes outstanding", where);
}

int AxiMemory::pick(std::deque<Burst>& queue, uint64_t cycle) {
  // the oldest burst of each ID is eligible, and with reordering any of them
  constexpr int Ids = 16;  // four ID bits on the memory port
  uint32_t seen = 0;
  std::array<int, Ids> eligible;
  uint32_t count = 0;
  for (size_t i = 0; i < queue.size(); ++i) {
    uint32_t bit = 1u << queue[i].id;
    if (seen & bit) continue;
    seen |= bit;
    if (queue[i].due <= cycle) eligible[count++] = static_cast<int>(i);
    if (!reorder) break;
  }
  if (!count) return -1;
  return eligible[random_.below(count)];
}

void AxiMemory::drive(Dut* dut) {
  aw_ready_ = random_.percent(ready_chance) && aw_presented_ >= aw_stall;
  w_ready_  = random_.percent(ready_chance) && w_presented_ >= w_stall;
  ar_ready_ = random_.percent(ready_chance);
  dut->axi_aw_ready = aw_ready_;
  dut->axi_w_ready  = w_ready_;
  dut->axi_ar_ready = ar_ready_;

  // read data
  if (!r_valid_) {
    if (read_current_ < 0) read_current_ = pick(reads_, now_);
    r_valid_ = read_current_ >= 0 && random_.percent(valid_chance);
  }
  dut->axi_r_valid = r_valid_;
  r_error_ = -1;
  if (read_current_ >= 0) {
    const Burst& burst = reads_[read_current_];
    r_response_ = read_response(burst, &r_error_);
    uint64_t base = beat_address(burst, burst.beat) & ~15ull;
    for (int word = 0; word < 4; ++word) {
      uint32_t value = 0;
      if (r_response_ < lzp::RespSlvErr)
        for (int i = 0; i < 4; ++i) value |= static_cast<uint32_t>(byte(base + 4 * word + i)) << (8 * i);
      dut->axi_r_data[word] = value;
    }
    dut->axi_r_id   = burst.id;
    dut->axi_r_resp = r_response_;
    dut->axi_r_last = burst.beat == burst.length;
  } else {
    for (int word = 0; word < 4; ++word) dut->axi_r_data[word] = 0;
    dut->axi_r_id = 0;
    dut->axi_r_resp = 0;
    dut->axi_r_last = 0;
  }

  // write responses
  if (!b_valid_) {
    if (write_current_ < 0) write_current_ = pick(responses_, now_);
    b_valid_ = write_current_ >= 0 && random_.percent(valid_chance);
  }
  dut->axi_b_valid = b_valid_;
  dut->axi_b_id    = write_current_ >= 0 ? responses_[write_current_].id : 0;
  dut->axi_b_resp  = write_current_ >= 0 ? responses_[write_current_].response : 0;
}

void AxiMemory::sample(Dut* dut, uint64_t cycle) {
  aw_fire_ = dut->axi_aw_valid && aw_ready_;
  w_fire_  = dut->axi_w_valid && w_ready_;
  ar_fire_ = dut->axi_ar_valid && ar_ready_;
  r_fire_  = r_valid_ && dut->axi_r_ready;
  b_fire_  = b_valid_ && dut->axi_b_ready;
  aw_valid_seen_ = dut->axi_aw_valid;
  w_valid_seen_ = dut->axi_w_valid;
  if (aw_valid_seen_ && aw_presented_ == 0) aw_present_cycle_ = cycle;
  if (w_valid_seen_ && w_presented_ == 0) w_present_cycle_ = cycle;

  if (aw_fire_) {
    aw_sampled_ = Burst{};
    aw_sampled_.id = dut->axi_aw_id;
    aw_sampled_.address = dut->axi_aw_addr;
    aw_sampled_.length = dut->axi_aw_len;
    aw_sampled_.size = dut->axi_aw_size;
    aw_sampled_.burst = dut->axi_aw_burst;
    aw_sampled_.cache = dut->axi_aw_cache;
    aw_sampled_.prot = dut->axi_aw_prot;
  }
  if (ar_fire_) {
    ar_sampled_ = Burst{};
    ar_sampled_.id = dut->axi_ar_id;
    ar_sampled_.address = dut->axi_ar_addr;
    ar_sampled_.length = dut->axi_ar_len;
    ar_sampled_.size = dut->axi_ar_size;
    ar_sampled_.burst = dut->axi_ar_burst;
    ar_sampled_.cache = dut->axi_ar_cache;
    ar_sampled_.prot = dut->axi_ar_prot;
  }
  if (w_fire_) {
    for (int word = 0; word < 4; ++word)
      for (int i = 0; i < 4; ++i) w_data_[4 * word + i] = static_cast<uint8_t>(dut->axi_w_data[word] >> (8 * i));
    w_strobe_ = dut->axi_w_strb;
    w_last_ = dut->axi_w_last;
  }
}

void AxiMemory::finish_write(uint64_t cycle) {
  while (!pending_aw_.empty()) {
    Burst& burst = pending_aw_.front();
    size_t beats = burst.length + 1;
    if (pending_w_data_.size() < beats) return;

    uint64_t low = UINT64_MAX;
    uint64_t high = 0;
    for (size_t beat = 0; beat < beats; ++beat) {
      uint64_t address = beat_address(burst, static_cast<int>(beat));
      uint64_t base = address & ~15ull;
      uint64_t bytes = 1ull << burst.size;
      uint64_t first_lane = address & 15;
      uint64_t last_lane = ((address & ~(bytes - 1)) & 15) + bytes - 1;
      uint16_t strobe = pending_w_strobe_[beat];
      bool last = pending_w_last_[beat];
      if (strict_classes && burst.id == 3 && strobe != 0xFFFF)
        defer("memory port: completion record write without every strobe", hex(address));
      if (last != (beat + 1 == beats))
        fail("AXI W last does not match AW len at " + hex(burst.address));
      for (int lane = 0; lane < 16; ++lane) {
        if (!((strobe >> lane) & 1)) continue;
        if (lane < static_cast<int>(first_lane) || lane > static_cast<int>(last_lane))
          fail("AXI W strobe outside the transfer's byte lanes at " + hex(address));
        low = std::min(low, base + lane);
        high = std::max(high, base + lane + 1);
      }
    }

    int response = low <= high ? error_for(low, high, true) : lzp::RespOkay;
    burst.beat_error = -1;
    if (response < lzp::RespSlvErr && !beat_errors.empty()) {
      uint64_t bytes = 1ull << burst.size;
      uint64_t span_end = (beat_address(burst, burst.length) & ~(bytes - 1)) + bytes;
      burst.beat_error = beat_error_for(burst.address, span_end, true);
      if (burst.beat_error >= 0) response = beat_errors[burst.beat_error].response;
    }
    if (check_writes && low < high) {
      bool inside = false;
      for (const auto& range : allowed_writes)
        if (low >= range.first && high <= range.second) inside = true;
      if (!inside) fail("engine wrote outside every expected region: " + hex(low) + ".." + hex(high));
    }
    for (size_t beat = 0; beat < beats; ++beat) {
      uint64_t base = beat_address(burst, static_cast<int>(beat)) & ~15ull;
      uint16_t strobe = pending_w_strobe_[beat];
      for (int lane = 0; lane < 16 && response < lzp::RespSlvErr; ++lane)
        if ((strobe >> lane) & 1) {
          set_byte(base + lane, pending_w_data_[beat][lane]);
          engine_bytes_[base + lane] = pending_w_data_[beat][lane];
        }
    }
    for (size_t beat = 0; beat < beats; ++beat) {
      write_beats[pending_w_beat_.front()].id = burst.id;
      pending_w_data_.pop_front();
      pending_w_strobe_.pop_front();
      pending_w_last_.pop_front();
      pending_w_beat_.pop_front();
    }

    WriteRecord& record = write_log[burst.log_index];
    record.begin = low <= high ? low : burst.address;
    record.end = low <= high ? high : burst.address;
    record.response = response;
    burst.response = response;
    burst.due = cycle + write_latency;
    record.due_cycle = std::max(burst.due, cycle + 1);
    responses_.push_back(burst);
    pending_aw_.pop_front();
  }
}

void AxiMemory::commit(uint64_t cycle) {
  if (aw_fire_) {
    check_burst(aw_sampled_, "AW");
    if (strict_classes) check_traffic_class(aw_sampled_, true);
    aw_sampled_.log_index = write_log.size();
    write_log.push_back(WriteRecord{aw_sampled_.address, aw_sampled_.address, aw_sampled_.id, 0,
                                    cycle, 0, false});
    write_log.back().present_cycle = aw_present_cycle_;
    write_log.back().aw_address = aw_sampled_.address;
    write_log.back().aw_len = aw_sampled_.length;
    pending_aw_.push_back(aw_sampled_);
    writes_peak = std::max(writes_peak, pending_aw_.size() + responses_.size());
  }
  if (w_fire_) {
    pending_w_data_.push_back(w_data_);
    pending_w_strobe_.push_back(w_strobe_);
    pending_w_last_.push_back(w_last_);
    pending_w_beat_.push_back(write_beats.size());
    bool zero_data = std::all_of(w_data_.begin(), w_data_.end(), [](uint8_t byte) { return byte == 0; });
    write_beats.push_back(WriteBeat{w_present_cycle_, cycle, w_strobe_, w_last_, -1, zero_data});
  }
  aw_presented_ = aw_fire_ || !aw_valid_seen_ ? 0 : aw_presented_ + 1;
  w_presented_ = w_fire_ || !w_valid_seen_ ? 0 : w_presented_ + 1;
  finish_write(cycle);

  if (ar_fire_) {
    check_burst(ar_sampled_, "AR");
    if (strict_classes) check_traffic_class(ar_sampled_, false);
    uint64_t end = beat_address(ar_sampled_, ar_sampled_.length) + (1ull << ar_sampled_.size);
    ar_sampled_.response = error_for(ar_sampled_.address, end, false);
    ar_sampled_.due = cycle + read_latency;
    ar_sampled_.log_index = read_log.size();
    read_log.push_back(ReadRecord{ar_sampled_.address, end, ar_sampled_.id, cycle});
    reads_.push_back(ar_sampled_);
    reads_peak = std::max(reads_peak, reads_.size());
  }
  if (r_fire_) {
    Burst& burst = reads_[read_current_];
    if (r_error_ >= 0) ++beat_errors[r_error_].given;
    ReadRecord* record = nullptr;
    if (burst.log_index < read_log.size() && read_log[burst.log_index].begin == burst.address &&
        read_log[burst.log_index].id == burst.id)
      record = &read_log[burst.log_index];
    if (record) record->response = std::max(record->response, r_response_);
    if (++burst.beat > burst.length) {
      if (record) record->last_cycle = cycle;
      reads_.erase(reads_.begin() + read_current_);
      read_current_ = -1;
    } else if (interleave) {
      // the burst stays at the head of its ID, so same-ID order holds
      read_current_ = -1;
    }
    r_valid_ = false;
  }
  if (b_fire_) {
    Burst& burst = responses_[write_current_];
    WriteRecord& record = write_log[burst.log_index];
    if (burst.beat_error >= 0 && static_cast<size_t>(burst.beat_error) < beat_errors.size())
      ++beat_errors[burst.beat_error].given;
    record.responded = true;
    record.response_cycle = cycle;
    responses_.erase(responses_.begin() + write_current_);
    write_current_ = -1;
    b_valid_ = false;
  }
  now_ = cycle + 1;
}

// =============================================================================
// Entropy source
// =============================================================================

void EntropySource::drive(Dut* dut, uint64_t cycle) {
  // a word on offer stays until taken, even once the source has stopped
  if (!valid_) valid_ = !stopped && consumed < stop_at && !random_.percent(stall_chance);
  if (cycle == offer_cycle) valid_ = true;
  dut->ent_valid_i = valid_;
  dut->ent_data_i  = stream_.word(consumed);
}

void EntropySource::sample(Dut* dut, uint64_t cycle) {
  fire_ = valid_ && dut->ent_ready_o;
  if (fire_) last_cycle = cycle;
}

void EntropySource::commit() {
  if (fire_) {
    ++consumed;
    valid_ = false;
  }
}

// =============================================================================
// Secure key port
// =============================================================================

void SecureKeyPort::start(const KeyLoad& load) {
  load_ = load;
  load_.status = -1;
  active_ = true;
  responded_ = false;
  beat_ = 0;
  valid_ = false;
}

void SecureKeyPort::drive(Dut* dut) {
  bool sending = active_ && beat_ < load_.count;
  if (!sending)
    valid_ = false;
  else if (!valid_)
    valid_ = !held && !random_.percent(gap_chance);
  dut->skey_valid_i = valid_;
  dut->skey_slot_i  = load_.slot;
  dut->skey_ring_i  = load_.ring;
  // Beats after the first carry the inverted metadata, which the port must
  // ignore.
  uint32_t flip = beat_ > 0 ? ~0u : 0u;
  dut->skey_kind_i    = (load_.meta.kind ^ flip) & 0x7;
  dut->skey_binding_i = (load_.meta.binding ^ flip) & 0x3F;
  dut->skey_span_i    = (load_.meta.span ^ flip) & 0x1F;
  // beats past the ninth carry a filler pattern
  dut->skey_data_i  = !sending ? 0 : beat_ < lzp::KeyBeats ? load_.beats[beat_] : 0x5A5A5A5A5A5A5A5Aull;
  dut->skey_last_i  = beat_ == load_.last_beat;
}

void SecureKeyPort::sample(Dut* dut, uint64_t cycle) {
  fire_ = valid_ && dut->skey_ready_o;
  if (fire_) {
    load_.last_taken_cycle = cycle;
    load_.taken_cycles.push_back(cycle);
  }
  response_ = dut->skey_rsp_valid_o;
  if (response_) {
    if (!active_ || responded_) {
      ++unexpected_responses;
    } else {
      load_.status = dut->skey_rsp_status_o;
      load_.response_cycle = cycle;
    }
  }
}

void SecureKeyPort::commit() {
  if (fire_) {
    ++beat_;
    valid_ = false;
  }
  // The source goes on to its beat with last after an early response, as a
  // load longer than one slot is answered at its ninth beat.
  if (response_ && active_) responded_ = true;
  if (responded_ && (beat_ > load_.last_beat || beat_ >= load_.count)) active_ = false;
}

}  // namespace tb
