// Bzura-RR CSR reference model

#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>

namespace rr_csr {

constexpr int kPages = 4;
constexpr int kSteps = 16;
constexpr int kCounts = 8;
constexpr int kCounters = 12;
constexpr int kLogDepth = 16;
constexpr int kHistEntries = 256;
constexpr uint32_t kIrqMask = 0xF;

// Counter slots in register order
enum Counter {
  kRequests,
  kReads,
  kRetryOk,
  kSoftOk,
  kUncorrectable,
  kReadFail,
  kDecodes,
  kIterations,
  kCorrected,
  kStrayBeats,
  kResetBursts,
  kHistoryHits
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

  bool fl_seen = false;
  uint32_t in_use = 0;
  bool ev_request = false;
  bool ev_hist_hit = false;
  bool ev_read = false;
  bool ev_decode = false;
  uint32_t iter = 0;
  bool ev_result = false;
  uint32_t result_status = 0;
  uint32_t corrected = 0;
  bool ev_stray = false;
  bool ev_reset_burst = false;

  bool sns_log = false;
  uint32_t sns_code = 0;
  uint32_t sns_detail = 0;
  bool out_log = false;
  uint32_t out_code = 0;
  uint32_t out_detail = 0;

  uint32_t tbl_page = 0;
  uint32_t tbl_step = 0;
  uint32_t hist_rdata = 0;
};

struct LogEntry {
  uint32_t code;
  uint32_t detail;
  uint64_t cycle;
};

// Outputs the block should drive in the current cycle
struct Outputs {
  bool pready;
  bool complete;
  uint32_t prdata;
  bool pslverr;
  uint32_t prdata_alt;
  bool prdata_has_alt;
  bool irq;
  bool enable;
  uint32_t retry_steps;
  uint32_t retry_max;
  uint32_t soft_reads;
  uint32_t hard_mag;
  uint32_t offset;
  uint32_t hard_iter;
  uint32_t soft_iter;
  uint32_t tbl_offsets;
  uint32_t hist_index;
  bool hist_write;
  uint32_t hist_wdata;
  bool hist_clear;
};

// Register response to a decoded transfer
struct Decode {
  bool readable = false;
  bool writable = false;
  bool refused = false;
  uint32_t value = 0;
  bool has_alternate = false;
  uint32_t alternate = 0;
};

class Model {
 public:
  bool ready;
  bool enable;
  uint32_t retry_steps;
  uint32_t retry_max;
  uint32_t soft_reads;
  uint32_t hard_mag;
  uint32_t offset;
  uint32_t hard_iter;
  uint32_t soft_iter;
  uint32_t hist_addr;
  uint32_t irq_enable;
  uint32_t irq_status;
  uint32_t delta[kPages][3];
  int llr[kPages][kCounts];
  uint32_t retry[kPages][kSteps];
  uint32_t counter[kCounters];
  uint32_t step_held[kCounters];
  bool counters_cleared;
  std::deque<LogEntry> log;
  bool overflow;

  // Response of the transfer decoded last
  uint32_t rdata;
  uint32_t rdata_alt;
  bool rdata_has_alt;
  bool slverr;
  bool write_ok;

  // Statistics
  uint64_t pushed_total = 0;
  uint64_t lost_total = 0;
  uint64_t refused_total = 0;
  uint64_t hist_clears = 0;

  Model() { reset(); }

  void reset();
  Decode decode(const Inputs& in) const;
  Outputs outputs(const Inputs& in) const;
  void clock(const Inputs& in, uint64_t cycle);

  // Take the second of two entries of one cycle as the oldest
  void swap_head();

  uint32_t deltas_bus(int page) const;
  uint64_t llr_bus(int page) const;
  uint32_t llr_word(int page, bool upper) const;
  uint32_t delta_word(int page) const;

  static uint32_t default_offset(int step);
  static int default_llr(int count);
  static bool llr_rule(const int* row, uint32_t reads);
};

uint32_t byte_mask(uint32_t strb);

}  // namespace rr_csr
