// ============================================================================
// tb_axi_mem.cpp : AXI4 slave memory model with protocol checks
// ============================================================================

#include "tb_axi_mem.h"

#include <algorithm>
#include <cstring>

namespace tb {

// ============================================================================
// Sparse byte memory
// ============================================================================

SparseMemory::Page* SparseMemory::page(uint64_t address) {
  uint64_t number = address / PAGE_BYTES;
  auto     found  = pages_.find(number);
  if (found != pages_.end()) return found->second.get();
  auto fresh = std::make_unique<Page>(PAGE_BYTES);
  for (uint64_t offset = 0; offset < PAGE_BYTES; offset++) {
    (*fresh)[offset] = background(number * PAGE_BYTES + offset);
  }
  Page* result   = fresh.get();
  pages_[number] = std::move(fresh);
  return result;
}

const SparseMemory::Page* SparseMemory::find(uint64_t address) const {
  auto found = pages_.find(address / PAGE_BYTES);
  return found == pages_.end() ? nullptr : found->second.get();
}

uint8_t SparseMemory::background(uint64_t address) const {
  if (!pattern_) return 0;
  uint64_t hash = address * 0x9E3779B97F4A7C15ull;
  return static_cast<uint8_t>((hash ^ (hash >> 29)) >> 24);
}

uint8_t SparseMemory::read8(uint64_t address) const {
  const Page* found = find(address);
  return found ? (*found)[address % PAGE_BYTES] : background(address);
}

void SparseMemory::write8(uint64_t address, uint8_t value) {
  (*page(address))[address % PAGE_BYTES] = value;
}

uint32_t SparseMemory::read32(uint64_t address) const {
  uint32_t value = 0;
  for (int byte = 0; byte < 4; byte++) {
    value |= static_cast<uint32_t>(read8(address + byte)) << (8 * byte);
  }
  return value;
}

void SparseMemory::write32(uint64_t address, uint32_t value) {
  for (int byte = 0; byte < 4; byte++) write8(address + byte, (value >> (8 * byte)) & 0xFF);
}

void SparseMemory::fill32(uint64_t address, uint64_t bytes, uint32_t value) {
  for (uint64_t offset = 0; offset < bytes; offset += 4) write32(address + offset, value);
}

// ============================================================================
// Address channel checks
// ============================================================================

void AxiMemory::check_address(const char* channel, uint32_t id, uint64_t address, uint32_t len,
                              uint32_t size, uint32_t burst, uint32_t allowed_ids) {
  uint32_t expected_size = 0;
  while ((1u << expected_size) < static_cast<uint32_t>(config_.bus_bytes)) expected_size++;

  if (id > 15 || !((allowed_ids >> id) & 1u)) {
    Log::error("axi", format("%s id %u is not used by the block", channel, id));
  }
  if (burst != 1) Log::error("axi", format("%s burst type %u is not INCR", channel, burst));
  if (size != expected_size) {
    Log::error("axi", format("%s size %u differs from the bus width (%u)", channel, size,
                             expected_size));
  }
  if (address % config_.bus_bytes) {
    Log::error("axi", format("%s address 0x%llx is not aligned to the bus", channel,
                             static_cast<unsigned long long>(address)));
  }
  if (len > 15) Log::error("axi", format("%s burst of %u beats exceeds 16", channel, len + 1));
  uint64_t last = address + static_cast<uint64_t>(len + 1) * config_.bus_bytes - 1;
  if ((address >> 12) != (last >> 12)) {
    Log::error("axi", format("%s burst 0x%llx len %u crosses a 4 KiB boundary", channel,
                             static_cast<unsigned long long>(address), len));
  }
  if (address >> 40) Log::error("axi", format("%s address above 40 bits", channel));
}

// ============================================================================
// Reads
// ============================================================================

void AxiMemory::accept_read(const AxiPins& pins, uint64_t now) {
  check_address("AR", pins.arid, pins.araddr, pins.arlen, pins.arsize, pins.arburst,
                config_.read_ids);

  uint32_t len   = pins.arlen & 0xF;
  uint64_t bytes = static_cast<uint64_t>(len + 1) * config_.bus_bytes;
  uint64_t low   = pins.araddr;
  uint64_t high  = pins.araddr + bytes;
  read_serial_++;

  // Reads must not overlap bytes of an outstanding write
  bool shared_beat = (config_.shared_beat_ids >> pins.arid) & 1u;
  for (uint64_t address = low; !shared_beat && address < high; address++) {
    auto hit = pending_bytes_.find(address);
    if (hit != pending_bytes_.end()) {
      Log::error("axi", format("AR id %u 0x%llx reads byte 0x%llx of an outstanding write",
                               pins.arid, static_cast<unsigned long long>(low),
                               static_cast<unsigned long long>(address)));
      break;
    }
  }
  for (auto& entry : writes_) {
    WriteBurst& write = *entry.second;
    if (write.complete || shared_beat) continue;
    uint64_t write_high = write.address + static_cast<uint64_t>(write.len + 1) * config_.bus_bytes;
    if (write.address < high && low < write_high) write.watches.push_back({low, high, read_serial_});
  }

  ReadBurst burst;
  burst.id      = pins.arid;
  burst.address = low;
  burst.len     = len;
  burst.resp    = response_hook ? response_hook(false, pins.arid, low, len) : 0;
  burst.due     = now + ((config_.slow_read_ids >> pins.arid) & 1u
                             ? latency(config_.read_latency_min, config_.read_latency_max)
                             : 1);
  burst.sent    = 0;
  burst.data.resize(bytes);
  for (uint64_t offset = 0; offset < bytes; offset++) burst.data[offset] = memory_.read8(low + offset);
  if (burst.resp) stats_.errors_read++;
  reads_[burst.id].push_back(std::move(burst));

  reads_out_++;
  stats_.reads++;
  stats_.reads_by_id[pins.arid & 15]++;
  if (trace) {
    Log::note("axi", format("AR id %u 0x%llx len %u", pins.arid,
                            static_cast<unsigned long long>(low), len));
  }
}

void AxiMemory::drive_read(AxiPins& pins, uint64_t now) {
  pins.rvalid = false;
  pins.rlast  = false;
  pins.rid    = 0;
  pins.rresp  = 0;
  if (config_.r_gap > 0 && random_.chance(config_.r_gap)) return;

  // Bursts of one ID stay in order, and other IDs interleave only when allowed
  ReadBurst* chosen = nullptr;
  if (read_locked_ && !config_.interleave) {
    auto& queue = reads_[read_current_];
    if (!queue.empty()) chosen = &queue.front();
  } else {
    std::vector<ReadBurst*> ready;
    for (auto& entry : reads_) {
      if (!entry.second.empty() && entry.second.front().due <= now) {
        ready.push_back(&entry.second.front());
      }
    }
    if (!ready.empty()) chosen = ready[random_.below(static_cast<uint32_t>(ready.size()))];
  }
  if (!chosen) return;

  pins.rvalid = true;
  pins.rid    = chosen->id;
  pins.rresp  = chosen->resp;
  pins.rlast  = chosen->sent == chosen->len;
  memset(pins.rdata, 0, sizeof pins.rdata);
  memcpy(pins.rdata, &chosen->data[static_cast<size_t>(chosen->sent) * config_.bus_bytes],
         config_.bus_bytes);
  read_locked_  = true;
  read_current_ = chosen->id;
}

void AxiMemory::finish_read_beat() {
  auto& queue = reads_[last_.rid];
  if (queue.empty()) return;
  ReadBurst& burst = queue.front();
  burst.sent++;
  stats_.read_beats++;
  if (burst.sent > burst.len) {
    queue.pop_front();
    reads_out_--;
    read_locked_ = false;
  }
}

// ============================================================================
// Writes
// ============================================================================

void AxiMemory::accept_write_address(const AxiPins& pins) {
  check_address("AW", pins.awid, pins.awaddr, pins.awlen, pins.awsize, pins.awburst,
                config_.write_ids);

  auto write     = std::make_shared<WriteBurst>();
  write->serial  = ++write_serial_;
  write->id      = pins.awid;
  write->address = pins.awaddr;
  write->len     = pins.awlen & 0xF;
  write->resp    = response_hook ? response_hook(true, pins.awid, pins.awaddr, write->len) : 0;
  if (write->resp) {
    stats_.errors_write++;
    failed_writes.push_back({write->address, static_cast<uint64_t>(write->len + 1) * config_.bus_bytes});
  }
  write_data_order_.push_back(write);
  writes_by_id_[write->id].push_back(write);
  writes_[write->serial] = write;

  stats_.writes++;
  stats_.writes_by_id[write->id & 15]++;
  if (trace) {
    Log::note("axi", format("AW id %u 0x%llx len %u", pins.awid,
                            static_cast<unsigned long long>(pins.awaddr), write->len));
  }
}

void AxiMemory::accept_write_data(const AxiPins& pins, uint64_t now) {
  if (write_data_order_.empty()) {
    Log::error("axi", "W beat before its write address");
    return;
  }
  WriteBurst& write = *write_data_order_.front();
  uint64_t    base  = write.address + static_cast<uint64_t>(write.received) * config_.bus_bytes;
  bool        last  = write.received == write.len;
  if (pins.wlast != last) {
    Log::error("axi", format("WLAST %d on beat %u of a %u-beat burst at 0x%llx", pins.wlast,
                             write.received, write.len + 1,
                             static_cast<unsigned long long>(write.address)));
  }

  const uint8_t* data = reinterpret_cast<const uint8_t*>(pins.wdata);
  for (int byte = 0; byte < config_.bus_bytes; byte++) {
    if (!((pins.wstrb >> byte) & 1u)) continue;
    uint64_t address = base + byte;

    auto hit = pending_bytes_.find(address);
    if (hit != pending_bytes_.end() && hit->second != write.serial) {
      Log::error("axi", format("two outstanding writes to byte 0x%llx",
                               static_cast<unsigned long long>(address)));
    }
    for (const Watch& watch : write.watches) {
      if (address >= watch.low && address < watch.high) {
        Log::error("axi", format("read of byte 0x%llx was issued with this write outstanding",
                                 static_cast<unsigned long long>(address)));
      }
    }
    pending_bytes_[address] = write.serial;
    write.bytes.push_back(address);
    if (write_check) write_check(write.id, address);
    if (write.resp == 0) memory_.write8(address, data[byte]);
  }

  stats_.write_beats++;
  if (write.id == 2) stats_.writeback_beats++;
  write.received++;
  if (trace) {
    Log::note("axi", format("W  0x%llx strb 0x%08x%s", static_cast<unsigned long long>(base),
                            pins.wstrb, pins.wlast ? " last" : ""));
  }
  if (last) {
    write.complete = true;
    write.watches.clear();
    write.due = now + latency(config_.write_latency_min, config_.write_latency_max);
    write_data_order_.pop_front();
  }
}

void AxiMemory::drive_response(AxiPins& pins, uint64_t now) {
  pins.bvalid = false;
  pins.bid    = 0;
  pins.bresp  = 0;
  if (config_.b_gap > 0 && random_.chance(config_.b_gap)) return;

  std::vector<WriteBurst*> ready;
  for (auto& entry : writes_by_id_) {
    if (entry.second.empty()) continue;
    WriteBurst* head = entry.second.front().get();
    if (head->complete && head->due <= now) ready.push_back(head);
  }
  if (ready.empty()) return;
  WriteBurst* chosen = ready[random_.below(static_cast<uint32_t>(ready.size()))];
  pins.bvalid        = true;
  pins.bid           = chosen->id;
  pins.bresp         = chosen->resp;
}

void AxiMemory::finish_response(uint64_t now) {
  (void)now;
  auto& queue = writes_by_id_[last_.bid];
  if (queue.empty()) return;
  auto write = queue.front();
  queue.pop_front();
  for (uint64_t address : write->bytes) {
    auto hit = pending_bytes_.find(address);
    if (hit != pending_bytes_.end() && hit->second == write->serial) pending_bytes_.erase(hit);
  }
  writes_.erase(write->serial);
}

// ============================================================================
// Outstanding limits
// ============================================================================

// A read is outstanding from AR to its last R beat, and a write from AW to
// B. A response and a new address in one clock leave the count unchanged, so
// the counts are taken after every handshake of the clock.
void AxiMemory::count_outstanding(bool read_issued, bool write_issued) {
  int writes = static_cast<int>(writes_.size());
  stats_.max_reads_out  = std::max(stats_.max_reads_out, reads_out_);
  stats_.max_writes_out = std::max(stats_.max_writes_out, writes);
  for (const auto& entry : reads_) {
    int& peak = stats_.max_reads_by_id[entry.first & 15];
    peak      = std::max(peak, static_cast<int>(entry.second.size()));
  }
  for (const auto& entry : writes_by_id_) {
    int& peak = stats_.max_writes_by_id[entry.first & 15];
    peak      = std::max(peak, static_cast<int>(entry.second.size()));
  }

  if (read_issued && reads_out_ > config_.max_reads) {
    Log::error("axi", format("%d reads outstanding, limit %d", reads_out_, config_.max_reads));
  }
  if (write_issued && writes > config_.max_writes) {
    Log::error("axi", format("%d writes outstanding, limit %d", writes, config_.max_writes));
  }
}

// ============================================================================
// Clock
// ============================================================================

void AxiMemory::clock(AxiPins& pins, uint64_t now, bool active) {
  if (!active) {
    last_aw_stall_ = last_w_stall_ = last_ar_stall_ = false;
    pins.awready = pins.wready = pins.arready = pins.bvalid = pins.rvalid = false;
    return;
  }

  // Valid and payload stay stable until accepted
  if (last_aw_stall_ && (!pins.awvalid || pins.awid != last_.awid || pins.awaddr != last_.awaddr ||
                         pins.awlen != last_.awlen || pins.awsize != last_.awsize ||
                         pins.awburst != last_.awburst)) {
    Log::error("axi", "AW changed or dropped before it was accepted");
  }
  if (last_w_stall_ && (!pins.wvalid || pins.wstrb != last_.wstrb || pins.wlast != last_.wlast ||
                        memcmp(pins.wdata, last_.wdata, config_.bus_bytes) != 0)) {
    Log::error("axi", "W changed or dropped before it was accepted");
  }
  if (last_ar_stall_ && (!pins.arvalid || pins.arid != last_.arid || pins.araddr != last_.araddr ||
                         pins.arlen != last_.arlen || pins.arsize != last_.arsize ||
                         pins.arburst != last_.arburst)) {
    Log::error("axi", "AR changed or dropped before it was accepted");
  }
  // Registered readies still show their reset value before the first edge
  // out of reset, and no response can be pending then, so that clock is exempt
  if (!first_clock_) {
    if (!pins.rready && !ready_low_seen_) Log::error("axi", "RREADY low out of reset");
    if (!pins.bready && !ready_low_seen_) Log::error("axi", "BREADY low out of reset");
    if (!pins.rready || !pins.bready) ready_low_seen_ = true;
  }
  first_clock_ = false;

  bool ar = pins.arvalid && pins.arready;
  bool aw = pins.awvalid && pins.awready;
  bool w  = pins.wvalid && pins.wready;
  bool r  = pins.rvalid && pins.rready;
  bool b  = pins.bvalid && pins.bready;
  last_   = pins;

  if (ar) accept_read(pins, now);
  if (aw) accept_write_address(pins);
  if (w) accept_write_data(pins, now);
  if (r) finish_read_beat();
  if (b) finish_response(now);
  if (ar || aw || w || r || b) stats_.last_progress = now;
  count_outstanding(ar, aw);

  last_aw_stall_ = pins.awvalid && !pins.awready;
  last_w_stall_  = pins.wvalid && !pins.wready;
  last_ar_stall_ = pins.arvalid && !pins.arready;

  pins.awready = random_.chance(config_.aw_ready);
  pins.wready  = random_.chance(config_.w_ready);
  pins.arready = random_.chance(config_.ar_ready);
  if (write_hold && write_hold(now + 1)) pins.awready = pins.wready = false;
  if (!(pins.rvalid && !pins.rready) || r) drive_read(pins, now);
  if (!(pins.bvalid && !pins.bready) || b) drive_response(pins, now);
}

// Ready for the first clock out of reset
void AxiMemory::prime(AxiPins& pins) {
  first_clock_ = true;
  pins.awready = random_.chance(config_.aw_ready);
  pins.wready  = random_.chance(config_.w_ready);
  pins.arready = random_.chance(config_.ar_ready);
}

void AxiMemory::reset() {
  reads_.clear();
  reads_out_   = 0;
  read_locked_ = false;
  write_data_order_.clear();
  writes_by_id_.clear();
  writes_.clear();
  pending_bytes_.clear();
  last_aw_stall_ = last_w_stall_ = last_ar_stall_ = false;
}

}  // namespace tb
