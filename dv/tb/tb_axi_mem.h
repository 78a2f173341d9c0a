// ============================================================================
// tb_axi_mem.h : AXI4 slave memory model with protocol checks
// ============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "tb_util.h"

namespace tb {

// ============================================================================
// Sparse byte memory
// ============================================================================

class SparseMemory {
 public:
  static constexpr uint64_t PAGE_BYTES = 4096;

  uint8_t  read8(uint64_t address) const;
  void     write8(uint64_t address, uint8_t value);
  uint32_t read32(uint64_t address) const;
  void     write32(uint64_t address, uint32_t value);
  void     fill32(uint64_t address, uint64_t bytes, uint32_t value);
  void     clear() { pages_.clear(); }

  // Bytes never written read as a hash of the address when set
  void set_pattern(bool pattern) { pattern_ = pattern; }

 private:
  using Page = std::vector<uint8_t>;
  Page*       page(uint64_t address);
  const Page* find(uint64_t address) const;
  uint8_t     background(uint64_t address) const;

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
  bool                                                pattern_ = false;
};

// ============================================================================
// Pins and configuration
// ============================================================================

struct AxiPins {
  bool     awvalid = false;
  uint32_t awid    = 0;
  uint64_t awaddr  = 0;
  uint32_t awlen   = 0;
  uint32_t awsize  = 0;
  uint32_t awburst = 0;
  bool     wvalid  = false;
  uint32_t wdata[8] = {};
  uint32_t wstrb   = 0;
  bool     wlast   = false;
  bool     bready  = false;
  bool     arvalid = false;
  uint32_t arid    = 0;
  uint64_t araddr  = 0;
  uint32_t arlen   = 0;
  uint32_t arsize  = 0;
  uint32_t arburst = 0;
  bool     rready  = false;

  bool     awready = false;
  bool     wready  = false;
  bool     arready = false;
  bool     bvalid  = false;
  uint32_t bid     = 0;
  uint32_t bresp   = 0;
  bool     rvalid  = false;
  uint32_t rid     = 0;
  uint32_t rresp   = 0;
  bool     rlast   = false;
  uint32_t rdata[8] = {};
};

struct AxiConfig {
  int      bus_bytes         = 32;
  double   aw_ready          = 1.0;
  double   w_ready           = 1.0;
  double   ar_ready          = 1.0;
  int      read_latency_min  = 1;
  int      read_latency_max  = 1;
  uint32_t slow_read_ids     = 0xF;  // other IDs read back in one clock
  int      write_latency_min = 1;
  int      write_latency_max = 1;
  double   r_gap             = 0.0;
  double   b_gap             = 0.0;
  bool     interleave        = false;
  int      max_reads         = 64;
  int      max_writes        = 32;
  uint32_t read_ids          = 0x7;
  uint32_t write_ids         = 0x5;
  // The list manager's header refills read whole beats whose other
  // headers may be in flight; the bytes it uses are checked through the
  // decoded lists instead
  uint32_t shared_beat_ids   = 0x1;
};

struct AxiStats {
  uint64_t reads          = 0;
  uint64_t writes         = 0;
  uint64_t read_beats     = 0;
  uint64_t write_beats    = 0;
  uint64_t writeback_beats = 0;
  int      max_reads_out  = 0;
  int      max_writes_out = 0;
  uint64_t reads_by_id[16]      = {};
  uint64_t writes_by_id[16]     = {};
  int      max_reads_by_id[16]  = {};
  int      max_writes_by_id[16] = {};
  uint64_t last_progress  = 0;
  uint64_t errors_read    = 0;
  uint64_t errors_write   = 0;
};

// ============================================================================
// Slave model
// ============================================================================

class AxiMemory {
 public:
  using ResponseHook = std::function<uint32_t(bool write, uint32_t id, uint64_t address,
                                              uint32_t len)>;
  using ByteCheck    = std::function<void(uint32_t id, uint64_t address)>;

  AxiMemory(Random& random, const AxiConfig& config) : random_(random), config_(config) {}

  void clock(AxiPins& pins, uint64_t now, bool active);
  void prime(AxiPins& pins);
  void reset();

  SparseMemory&    memory() { return memory_; }
  AxiConfig&       config() { return config_; }
  const AxiStats&  stats() const { return stats_; }
  int              reads_outstanding() const { return reads_out_; }
  int              writes_outstanding() const { return static_cast<int>(writes_.size()); }
  int              writes_outstanding(uint32_t id) const {
    auto queue = writes_by_id_.find(id);
    return queue == writes_by_id_.end() ? 0 : static_cast<int>(queue->second.size());
  }
  int              reads_outstanding(uint32_t id) const {
    auto queue = reads_.find(id);
    return queue == reads_.end() ? 0 : static_cast<int>(queue->second.size());
  }

  // Byte ranges of write bursts answered with an error, so never written
  struct Range {
    uint64_t address;
    uint64_t bytes;
  };

  ResponseHook response_hook;
  ByteCheck    write_check;

  // AWREADY and WREADY stay low while this returns true
  std::function<bool(uint64_t now)> write_hold;
  std::vector<Range>                failed_writes;
  bool         trace = false;

 private:
  struct ReadBurst {
    uint32_t             id;
    uint64_t             address;
    uint32_t             len;
    uint32_t             resp;
    uint64_t             due;
    uint32_t             sent;
    std::vector<uint8_t> data;
  };

  struct Watch {
    uint64_t low;
    uint64_t high;
    uint64_t read_serial;
  };

  struct WriteBurst {
    uint64_t              serial;
    uint32_t              id;
    uint64_t              address;
    uint32_t              len;
    uint32_t              resp;
    uint32_t              received = 0;
    bool                  complete = false;
    uint64_t              due      = 0;
    std::vector<uint64_t> bytes;
    std::vector<Watch>    watches;
  };

  void check_address(const char* channel, uint32_t id, uint64_t address, uint32_t len,
                     uint32_t size, uint32_t burst, uint32_t allowed_ids);
  void accept_read(const AxiPins& pins, uint64_t now);
  void accept_write_address(const AxiPins& pins);
  void accept_write_data(const AxiPins& pins, uint64_t now);
  void finish_read_beat();
  void finish_response(uint64_t now);
  void count_outstanding(bool read_issued, bool write_issued);
  void drive_read(AxiPins& pins, uint64_t now);
  void drive_response(AxiPins& pins, uint64_t now);
  int  latency(int low, int high) { return static_cast<int>(random_.range(low, high)); }

  Random&      random_;
  AxiConfig    config_;
  SparseMemory memory_;
  AxiStats     stats_;

  std::map<uint32_t, std::deque<ReadBurst>> reads_;
  int                                       reads_out_ = 0;
  bool                                      read_locked_ = false;
  uint32_t                                  read_current_ = 0;
  uint64_t                                  read_serial_ = 0;

  std::deque<std::shared_ptr<WriteBurst>>                     write_data_order_;
  std::map<uint32_t, std::deque<std::shared_ptr<WriteBurst>>> writes_by_id_;
  std::map<uint64_t, std::shared_ptr<WriteBurst>>             writes_;
  std::unordered_map<uint64_t, uint64_t>                      pending_bytes_;
  uint64_t                                                    write_serial_ = 0;

  bool    ready_low_seen_ = false;
  bool    first_clock_    = false;
  bool    last_aw_stall_ = false;
  bool    last_w_stall_  = false;
  bool    last_ar_stall_ = false;
  AxiPins last_;
};

}  // namespace tb
