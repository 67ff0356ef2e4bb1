// Collector CSR reference model

#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>

namespace gc_csr {

constexpr int kShards = 4;
constexpr int kUnitSources = 5;
constexpr int kSources = kUnitSources + 1;
constexpr int kCsrSource = kUnitSources;
constexpr int kQueueDepth = 2;
constexpr int kLogDepth = 16;
constexpr int kVisibleBound = 16;
constexpr int kCounters = 17;
constexpr uint32_t kIrqMask = 0x7F;

// Counter slots in register order
enum Counter {
  kReleases,
  kSeals,
  kPasses,
  kVictims,
  kValidMus,
  kCopies,
  kLanded,
  kDropped,
  kRemapErrors,
  kProgramFails,
  kReadFails,
  kRescans,
  kStuck,
  kErases,
  kEraseFails,
  kFreed,
  kGlitches
};

// Everything driven into the block in one cycle
struct Inputs {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
  bool power_fail_n = true;

  bool tb_ready = false;
  bool tb_rsp_valid = false;
  bool tb_rsp_ok = false;
  uint32_t tb_rsp_state = 0;
  uint32_t tb_rsp_count = 0;
  bool rc_ready = false;
  bool rc_done = false;
  bool rc_ok = false;
  uint32_t rc_count = 0;

  bool init_done = false;
  bool collecting = false;
  bool se_busy = false;
  bool sc_busy = false;
  bool er_idle = false;
  bool floors_ok = false;
  uint32_t wait_count = 0;
  uint32_t free_count = 0;
  uint32_t in_use = 0;
  uint32_t ax_outstanding = 0;
  uint64_t rel_seq_max[kShards] = {};

  bool err_valid[kUnitSources] = {};
  uint32_t err_code[kUnitSources] = {};
  uint32_t err_info[kUnitSources] = {};

  uint32_t release_lanes = 0;
  bool event[kCounters] = {};
};

struct LogEntry {
  uint32_t code;
  uint32_t info;
  uint64_t cause;
  int source;
};

// Register response to a setup phase
struct Decode {
  bool readable = false;
  bool writable = false;
  bool refused = false;
  uint32_t value = 0;
};

class Model {
 public:
  // Registers
  bool ready;
  bool enable;
  bool hold;
  uint32_t gc_low;
  uint32_t gc_high;
  uint32_t victim_max;
  uint32_t sb_pages;
  uint32_t max_inflight;
  uint32_t copy_retry;
  uint32_t rescan_limit;
  uint32_t settle;
  uint32_t debounce;
  uint32_t p2l_lo;
  uint32_t p2l_hi;
  uint32_t l2p_lo[kShards];
  uint32_t l2p_hi[kShards];
  uint32_t tbl_arg;
  uint32_t irq_enable;
  uint32_t irq_status;
  uint32_t head_lo[kShards];
  uint32_t head_hi[kShards];
  uint32_t head_stage[kShards];
  uint32_t head_hold[kShards];
  uint32_t floor_lo[kShards];
  uint32_t floor_hi[kShards];
  uint32_t floor_stage[kShards];
  uint32_t floor_hold[kShards];
  uint32_t max_hold[kShards];
  bool force_q;
  uint32_t floor_write_q;
  uint32_t counter[kCounters];

  // APB response registers
  bool write_ok;
  uint32_t rdata;
  bool slverr;

  // Error log
  std::deque<LogEntry> queue[kSources];
  std::deque<LogEntry> log;
  bool overflow;
  uint64_t pushed_total = 0;
  uint64_t lost_total = 0;
  uint64_t worst_latency = 0;
  uint64_t late_entries = 0;

  // Table access
  bool tbl_busy;
  bool tbl_pending;
  bool tbl_refused_write;
  uint32_t tbl_result;
  uint32_t req_op;
  uint32_t req_sb;
  uint32_t req_state;
  uint32_t req_arg;

  // Recount
  bool rc_busy;
  bool rc_pending;
  uint32_t rc_result;
  uint32_t rc_sb;

  // Power fail
  bool sync1;
  bool sync2;
  uint32_t low_count;
  bool taken;
  bool glitch_q;
  uint64_t takes = 0;

  Model() { reset(); }

  void reset();
  Decode decode(const Inputs& in) const;
  void clock(const Inputs& in, uint64_t cycle);

  bool irq() const { return (irq_status & irq_enable) != 0; }
  uint64_t p2l_buf() const { return (uint64_t(p2l_hi) << 32) | p2l_lo; }
  uint64_t l2p_base(int s) const { return (uint64_t(l2p_hi[s]) << 32) | l2p_lo[s]; }
  uint64_t head_seq(int s) const { return (uint64_t(head_hi[s]) << 32) | head_lo[s]; }
  uint64_t floor(int s) const { return (uint64_t(floor_hi[s]) << 32) | floor_lo[s]; }
  uint32_t status(const Inputs& in) const;
  uint32_t log_status() const { return uint32_t(log.size()) | (overflow ? 0x100u : 0u); }
};

uint32_t byte_mask(uint32_t strb);

}  // namespace gc_csr
