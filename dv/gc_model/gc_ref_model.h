// Collector reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "../gc_tb/env.h"
#include "../gc_tb/gc_regs.h"
#include "../model/report.h"

namespace bza {
namespace gc {

constexpr int kEntries = 256;

// Updates that meet another source's update of one superblock within this
// many cycles may be applied in either order
constexpr uint64_t kRaceWindow = 64;

// IRQ_STATUS bit numbers
enum IrqBit { kBitErrlog = 0, kBitOverflow, kBitStuck, kBitEraseFail, kBitPowerFail, kBitTableDone, kBitRecountDone, kIrqBits };

constexpr int kCounterCount = (reg::kCntGlitches - reg::kCntReleases) / 4 + 1;
constexpr int counter_index(uint16_t addr) { return (addr - reg::kCntReleases) / 4; }

const char* state_name(uint32_t state);
const char* error_name(uint32_t code);
const char* counter_name(int index);
int32_t sign_extend22(uint32_t value);

struct Entry {
  uint32_t state = kAbsent;
  int64_t count = 0;
};

// What the destination PPAs of the collector went through
enum class Dest { kHeld, kCopying, kProgrammed, kRequested, kMapped, kDropPending, kDropped, kRetired, kInternal, kLeaked };

struct InFlight {
  bool used = false;
  uint32_t src = 0;
  uint32_t dst = kNone;
  uint32_t shard = 0;
  uint32_t lpn = 0;
  uint32_t fails = 0;
  uint32_t victim = 0;
  enum Stage { kCopying, kPassed, kRequested, kReissue } stage = kCopying;
};

// One pass of the scanner over a summary, for a victim or a recount
struct Scan {
  uint32_t sb = 0;
  bool recount = false;
  bool loading = false;
  bool loaded = false;
  bool failed = false;
  bool ended = false;
  uint32_t pages = 0;
  uint32_t bursts_done = 0;
  uint32_t l2p_expected = 0;
  uint32_t l2p_done = 0;
  uint32_t valid = 0;
  int reads_out = 0;
  uint64_t stop_cycle = 0;
  std::vector<uint32_t> summary;
  std::set<uint32_t> burst_seen;
  // Entries waiting for their L2P read, in arrival order, as {shard and local LPN, offset}
  std::map<uint64_t, std::pair<uint64_t, uint32_t>> pending;
  uint64_t arrivals = 0;
  // Valid MUs not yet copied, by source PPA, with their shard and local LPN
  std::map<uint32_t, std::pair<uint32_t, uint32_t>> found;
  uint64_t end_cycle = 0;
};

struct Victim {
  uint32_t sb = 0;
  int scans = 0;
  Scan scan;
  int entries = 0;
  int64_t balance = 0;
  bool ready = false;
  uint64_t ready_cycle = 0;
  bool waited_for_room = false;
  std::array<uint64_t, kShards> snapshot{};
  bool left = false;
  bool erased = false;
  bool stuck = false;
  bool stuck_allowed = false;
  bool dropped = false;
  bool finishable = false;
  uint64_t finishable_cycle = 0;
  bool gone() const { return erased || stuck || dropped; }
};

struct ErrorExpect {
  uint32_t code = 0;
  std::vector<uint32_t> details;
  uint32_t sb = kNone;
  uint64_t cycle = 0;
  bool required = true;
  bool matched = false;
};

// Output valids as they stand after a clock edge, for the next one
struct OutputLevels {
  bool arvalid = false;
  bool fcmd_valid = false;
  uint32_t remap_req_valid = 0;
  bool fence_req = false;
  bool free_valid = false;
};

// Transfers of the output streams at one edge
struct OutputTransfers {
  bool ar = false;
  bool fcmd = false;
  uint32_t remap_req = 0;
  bool fence_ack = false;
  bool free = false;
};

class GcModel : public Observer {
 public:
  explicit GcModel(Reporter& report);

  // Port events from the environment
  void apb_access(const ApbAccess& access) override;
  void release_taken(int shard, const Release& release) override;
  void seal_taken(const Seal& seal) override;
  void free_offered(uint16_t sb, uint64_t cycle) override;
  void free_taken(uint16_t sb, uint64_t cycle) override;
  void grant_taken(uint32_t ppa, uint64_t cycle) override;
  void bad_taken(uint32_t ppa, uint64_t cycle) override;
  void flash_command(const FlashCommand& command) override;
  void flash_completion(const FlashCompletion& completion) override;
  void remap_request(int shard, const RemapRequest& request) override;
  void remap_answer(int shard, const RemapAnswer& answer) override;
  void fence_request(uint64_t cycle) override;
  void fence_ack(uint64_t cycle) override;
  void axi_read(const AxiRead& read) override;
  void axi_beat(const AxiBeat& beat) override;
  void reset_changed(bool asserted, uint64_t cycle) override;
  void power_fail_changed(bool low, uint64_t cycle) override;
  void cycle_end(uint64_t cycle) override;

  // Output valids after each edge, for the freeze and fence rules
  std::function<OutputLevels()> sample_levels;

  // Cycle of the port events that follow
  void at(uint64_t cycle);
  uint64_t now() const { return now_; }

  // Reset and power
  void reset();
  void outputs(const OutputLevels& levels, const OutputTransfers& taken);
  bool frozen() const { return frozen_; }

  // Port transfers
  void release(int lane, uint32_t ppa, uint32_t reason, uint64_t seq);
  void seal(uint32_t sb, uint32_t count);
  void free_offer(uint32_t sb);
  void grant(uint32_t ppa);
  void bad(uint32_t ppa);
  void flash_cmd(uint32_t op, uint32_t tag, uint32_t src, uint32_t dst);
  void flash_cpl(uint32_t tag, uint32_t status);
  void remap_req(int lane, uint32_t tag, uint32_t lpn, uint32_t src, uint32_t dst);
  void remap_rsp(int lane, uint32_t tag, uint32_t result);
  void fence_rise();
  void fence_taken();
  void axi_ar(uint32_t id, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst, uint32_t lock,
              uint32_t cache, uint32_t prot);
  void axi_r(uint32_t id, const uint32_t data[4], uint32_t resp, bool last);
  void apb_write(uint16_t addr, uint32_t data, uint32_t strobe, bool slverr);
  void apb_read(uint16_t addr, uint32_t data, bool slverr);

  // Error log entries as software pops them, and the log read empty
  void errlog_entry(uint32_t code, uint32_t detail);
  void errlog_drained(bool overflow);

  // Print every port event the model takes
  bool trace = false;

  // End-of-test checks
  void check_idle_ledger();

  // Queries for tests
  const Entry& entry(uint32_t sb) const { return table_[sb]; }
  uint32_t free_count() const;
  uint32_t reg_value(uint16_t addr) const;
  bool floors_ok() const { return floors_written_ == 0xF; }
  size_t inflight() const;
  const std::vector<uint32_t>& erased() const { return erased_; }

  // Performance figures seen at the ports
  uint64_t erase_after_ack_max = 0;

 private:
  struct History {
    uint64_t cycle;
    uint32_t state;
    int64_t count;
    bool other_source;
  };
  struct RegFile {
    std::map<uint16_t, uint32_t> value;
    std::map<uint16_t, uint32_t> holding;
    std::map<uint16_t, uint32_t> staged;
  };

  // AXI reads by ID, a summary burst or an L2P read
  struct ReadSlot {
    bool busy = false;
    bool summary = false;
    bool scan_valid = false;
    Scan* scan = nullptr;
    uint32_t burst = 0;
    uint32_t beats = 0;
    uint64_t addr = 0;
    uint64_t key = 0;
    uint32_t shard = 0;
    uint32_t word = 0;
    uint32_t offset = 0;
  };

  // Table
  void update(uint32_t sb, uint32_t new_state, int64_t delta, bool other_source, const char* why);
  void set_state(uint32_t sb, uint32_t state, const char* why);
  void mark_other(uint32_t sb);
  bool racy(uint32_t sb) const;
  void check_count_limit(uint32_t sb);
  void push_free(uint32_t sb);
  void update_collecting();
  void check_window(uint32_t sb, uint32_t state, int64_t count, uint64_t from, const char* what);
  bool sealed_throughout(uint32_t sb, uint64_t from, int64_t* count) const;

  // Errors, interrupts and counters
  void expect_error(uint32_t code, uint32_t detail, uint32_t sb, bool required);
  void expect_error_any(uint32_t code, const std::vector<uint32_t>& details, uint32_t sb, bool required);
  void irq_event(int bit, bool certain);
  void retire_stuck(uint32_t sb);
  void count_event(uint16_t addr);
  bool counter_range(int index, uint64_t* low, uint64_t* high) const;

  // Collection
  void claim(uint32_t sb);
  void start_load(uint32_t sb);
  Scan new_scan(uint32_t sb, bool recount);
  Victim* victim_of(uint32_t sb);
  size_t active_victims() const;
  size_t waiting_victims() const;
  bool victim_stuck_allowed(uint32_t sb) const;
  void drop_finished();
  void evaluate(Victim& victim);
  size_t finished_others(const Victim& victim) const;
  void evaluate_all();
  Scan* active_load_scan();
  Scan* reading_scan();
  void load_done(uint32_t status);
  void summary_beat(Scan& scan, const ReadSlot& read, const uint32_t data[4], uint32_t resp);
  void l2p_answer(Scan& scan, const ReadSlot& read, uint32_t word, uint32_t resp);
  void scan_finish_check(Scan& scan);
  void scan_ended(Scan& scan);

  // Mover and erase
  void copy_command(uint32_t tag, uint32_t src, uint32_t dst);
  void copy_done(uint32_t tag, uint32_t status);
  void free_entry(int tag);
  bool terminal(Dest how) const;
  void leave_dest(uint32_t ppa, Dest how, const char* why);
  void erase_command(uint32_t sb);
  void erase_done(uint32_t status);

  // Registers
  void reset_registers();
  uint32_t field_mask(uint16_t addr) const;
  bool readable(uint16_t addr) const;
  bool writable(uint16_t addr) const;
  bool is_pair(uint16_t addr) const;
  uint64_t l2p_base(int shard) const;
  uint64_t p2l_buf() const;
  uint64_t head_in_effect(int shard, uint64_t cycle) const;
  void table_command(uint32_t data, bool slverr);
  void check_status(uint32_t data);
  void check_irq_status(uint32_t data);
  void check_table_result(uint32_t data);
  void check_recount_result(uint32_t data);

  Reporter& report_;
  uint64_t now_ = 0;
  uint64_t reset_cycle_ = 0;

  // Table and free FIFO
  std::vector<Entry> table_;
  std::vector<std::vector<History>> history_;
  std::vector<uint64_t> last_other_;
  std::vector<bool> other_seen_;
  std::map<uint32_t, uint64_t> rose_;
  std::deque<uint32_t> free_fifo_;
  std::vector<uint64_t> pushed_cycle_;
  std::vector<bool> pushed_by_firmware_;
  bool firmware_update_ = false;
  uint64_t pass_floor_ = UINT64_MAX;
  uint32_t free_count_ = 0;
  uint64_t last_free_change_ = 0;
  bool collecting_ = false;
  bool collecting_seen_ = false;
  bool force_seen_ = false;
  uint64_t hold_cycle_ = 0;

  // Sequence numbers
  std::array<uint64_t, kShards> running_max_{};
  std::array<uint64_t, kShards> running_max_before_{};
  std::array<uint64_t, kShards> running_max_cycle_{};
  std::array<uint64_t, kShards> head_seq_{};
  std::array<uint64_t, kShards> head_before_{};
  std::array<uint64_t, kShards> head_cycle_{};
  std::array<uint64_t, kShards> floor_{};
  uint32_t floors_written_ = 0;
  uint64_t floors_cycle_ = 0;

  // Victims and recount
  std::deque<Victim> victims_;
  uint64_t last_victim_change_ = 0;
  Scan recount_scan_;
  bool recount_pending_ = false;
  bool recount_running_ = false;
  bool recount_done_ = false;
  uint32_t recount_sb_ = 0;
  uint64_t recount_end_cycle_ = 0;
  uint32_t recount_value_ = 0;
  bool recount_failed_ = false;

  // Flash and mover
  bool load_out_ = false;
  uint32_t load_sb_ = 0;
  bool erase_out_ = false;
  uint32_t erase_sb_ = 0;
  std::array<InFlight, kEntries> entries_{};
  std::map<uint32_t, Dest> ledger_;
  std::set<uint32_t> held_;
  std::array<std::deque<uint32_t>, kShards> bad_lane_;
  std::deque<uint32_t> bad_copy_;
  std::array<ReadSlot, 16> axi_{};

  // Fence
  bool fence_up_ = false;
  uint64_t fence_rise_cycle_ = 0;
  bool fence_acked_ = false;
  uint64_t fence_ack_cycle_ = 0;
  uint64_t command_rise_cycle_ = 0;
  uint64_t command_stalls_ = 0;
  uint64_t command_rise_stalls_ = 0;
  uint64_t fence_ack_stalls_ = 0;
  std::array<uint64_t, kShards> head_at_rise_{};
  bool floors_at_rise_ = false;
  uint64_t read_rise_cycle_ = 0;
  std::array<uint64_t, 3> unknown_answers_{};

  // Power
  bool frozen_ = false;
  uint64_t take_cycle_ = 0;
  OutputLevels last_outputs_;
  bool outputs_seen_ = false;
  OutputTransfers taken_;
  uint64_t low_start_ = 0;
  bool low_ = false;
  bool in_reset_ = false;
  bool offer_pending_ = false;
  uint32_t offer_sb_ = 0;
  uint32_t errlog_code_ = 0;
  uint32_t errlog_detail_ = 0;
  bool errlog_head_read_ = false;
  bool overflow_seen_ = false;

  // Registers and firmware operations
  RegFile regs_;
  bool table_busy_ = false;
  uint64_t table_cycle_ = 0;
  uint32_t table_sb_ = 0;
  bool table_refused_ = false;
  std::array<std::vector<uint64_t>, kCounterCount> counter_events_;
  uint64_t clear_cycle_ = 0;

  // Error log and interrupts
  std::vector<ErrorExpect> errors_;
  size_t log_open_ = 0;
  std::array<uint64_t, kIrqBits> irq_certain_{};
  std::array<uint64_t, kIrqBits> irq_possible_{};
  std::array<bool, kIrqBits> irq_has_certain_{};
  std::array<bool, kIrqBits> irq_has_possible_{};
  std::array<uint64_t, kIrqBits> irq_clear_{};

  // Results kept for tests
  std::vector<uint32_t> erased_;
  std::vector<uint64_t> claim_loads_;
};

}  // namespace gc
}  // namespace bza
