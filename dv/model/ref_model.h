// Transaction-level reference model

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "report.h"

namespace bza {

constexpr uint32_t kPpaNone = 0xFFFFFFFFu;
constexpr uint32_t kRingBeats = 16384;
constexpr uint32_t kSummaryReserve = 517;
constexpr uint32_t kChunkMus = 32;
constexpr uint32_t kMaxRecordBeats = 2 + 8 * 64 + 2 + 1;

enum CplStatus { kCplOk = 0, kCplInvalid = 1, kCplReadError = 2, kCplProgramFail = 3 };
enum RelReason { kRelOverwritten = 0, kRelRetired = 1, kRelRolledBack = 2, kRelGcSource = 3, kRelGcDropped = 4 };
enum GcResult { kGcLanded = 0, kGcDropped = 1, kGcError = 2 };
enum RecordType { kRecCommit = 1, kRecGc = 2, kRecRelease = 3 };

struct Beat {
  uint32_t w[4];
};

struct Desc {
  bool read = false;
  uint16_t tag = 0;
  uint32_t lpn = 0;
  uint32_t count = 0;
};

struct CplBeat {
  uint16_t tag;
  bool read;
  uint32_t status;
  uint32_t ppas[4];
  uint32_t mask;
  bool last;
};

struct Record {
  uint32_t offset = 0;
  std::vector<Beat> beats;
  uint64_t aw_cycle = 0;
  uint64_t durable_cycle = 0;
};

struct GcReq {
  uint8_t tag = 0;
  uint32_t lpn = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
};

enum class MuState { kNone, kProgramming, kPassed, kFailed };

enum class PpaState {
  kGranted,
  kProgramming,
  kProgrammed,
  kFailed,
  kGcHeld,
  kMapped,
  kReleasePending,
  kReleased
};

const char* ppa_state_name(PpaState state);

struct Command {
  uint64_t id = 0;
  Desc desc;
  bool valid = true;
  uint64_t accept_cycle = 0;
  uint32_t chunk = 0;
  uint32_t mask = 0;
  bool completed = false;
  uint64_t cpl_presented = UINT64_MAX;
  uint64_t cpl_cycle = 0;

  // Write progress
  std::vector<uint32_t> ppa;
  std::vector<MuState> mu;
  std::vector<uint16_t> ptag;
  uint32_t next_first = 0;
  uint32_t passed = 0;
  uint32_t fails = 0;
  uint32_t outstanding = 0;
  bool aborting = false;
  bool rollback_durable = false;
  bool committed = false;
  uint64_t seq = 0;
  uint32_t applies_left = 0;
  std::vector<uint32_t> all_ppas;

  // Event times seen at the ports
  uint64_t last_prog_cycle = 0;
  uint64_t jnl_aw_cycle = 0;
  uint64_t durable_cycle = 0;
  uint64_t l2p_aw_cycle = 0;
  uint64_t l2p_done_cycle = 0;

  // Read progress
  uint64_t read_lo = 0;
  uint32_t next_group = 0;
  bool read_error = false;
  uint32_t got[kChunkMus];
};

struct ExpectedRelease {
  uint32_t ppa;
  uint32_t reason;
  uint64_t seq;
};

struct GcEntry {
  GcReq req;
  bool error = false;
  bool decided = false;
  uint32_t result = 0;
  uint64_t accept_cycle = 0;
};

class RefModel {
 public:
  explicit RefModel(Reporter& report);

  // Configuration
  void start(uint64_t head_seq, uint32_t head_off, uint32_t retry_limit);
  void set_initial(uint32_t lpn, uint32_t ppa);
  uint32_t initial(uint32_t lpn) const;
  bool strict_release_order = true;

  // Port events
  void on_desc(const Desc& desc, uint64_t cycle);
  void on_grant(uint32_t ppa);
  void on_prog_req(uint32_t ppa, uint32_t lpn, uint16_t htag, uint32_t offset, uint16_t ptag, uint64_t cycle);
  void on_prog_cpl(uint16_t ptag, uint32_t ppa, bool fail, uint64_t cycle);
  void on_cpl_presented(uint16_t tag, uint64_t cycle);
  void on_cpl(const CplBeat& beat, uint64_t cycle);
  void on_release(uint32_t ppa, uint32_t reason, uint64_t seq);
  void on_gc_req(const GcReq& req, uint64_t cycle);
  void on_gc_rsp(uint8_t tag, uint32_t result);
  void on_record(const Record& record);
  void on_l2p_write(uint32_t lpn, uint32_t value, uint64_t aw_cycle, uint64_t cycle);
  void on_read_error_injected() { read_errors_allowed++; }

  // Journal start and replay
  // The GC port takes no request before INIT or a finished replay has started
  // the journal, and none while a replay runs. The testbench sees the end of a
  // replay only by polling STATUS, so a request taken while the replay counts
  // as running is judged once a poll has shown the replay still busy after it.
  void on_replay_start() { replaying_ = true; }
  void on_replay_running(uint64_t cycle);
  void on_replay_done();

  // Power failure
  // A host read accepted before the power failure either completes in full,
  // under the same rules as before it, or is never completed. A read ended at
  // the freeze sends no beat, so no read may stop part way.
  void on_power_fail(uint64_t cycle);
  bool power_failed() const { return power_fail_cycle_ != UINT64_MAX; }
  void check_reads_after_power_fail();
  size_t reads_completed_after_power_fail() const { return reads_after_power_fail_; }

  // State queries
  bool busy() const;
  bool drained() const;
  uint64_t next_seq() const { return next_seq_; }
  uint32_t tail_offset() const { return tail_off_; }
  uint32_t current(uint32_t lpn) const;
  const std::vector<std::unique_ptr<Command>>& commands() const { return commands_; }
  const Command* by_tag(uint16_t tag) const;
  size_t inflight() const { return by_tag_.size(); }
  size_t pending_releases() const { return releases_.size(); }
  uint32_t records() const { return records_; }
  uint64_t counter_writes = 0, counter_reads = 0, counter_invalid = 0, counter_commits = 0;
  uint64_t counter_gc_landed = 0, counter_gc_dropped = 0, counter_prog_fails = 0, counter_aborts = 0;
  uint64_t counter_retired = 0, counter_rolled_back = 0;
  bool tag_in_flight(uint16_t tag) const { return by_tag_.count(tag) != 0; }
  bool gc_tag_in_flight(uint8_t tag) const { return gc_.count(tag) != 0; }
  std::vector<uint32_t> mapped_lpns() const;
  void for_each_ppa(const std::function<void(uint32_t ppa, PpaState state)>& visit) const;
  const Command* ppa_owner(uint32_t ppa) const;

  std::string describe_inflight(size_t limit) const;

  // End-of-test checks
  void check_drained();
  void check_table(const std::function<uint32_t(uint32_t)>& read_entry);

 private:
  Command* find_tag(uint16_t tag);
  void apply_commit(const Record& record, uint64_t seq, uint32_t lpn, uint32_t count);
  void apply_gc(const Record& record, uint64_t seq);
  void apply_release(const Record& record, uint64_t seq, uint32_t aux, uint32_t flags);
  void expect_release(uint32_t ppa, uint32_t reason, uint64_t seq);
  uint32_t value_at(uint32_t lpn, uint64_t prefix) const;
  bool read_value_allowed(uint32_t lpn, uint32_t value, uint64_t prefix, uint64_t accept_cycle) const;
  uint32_t record_type(uint64_t seq) const;
  std::string describe_history(uint32_t lpn) const;
  void finish_read(Command& command, uint64_t cycle);
  bool overlaps(const Command& a, const Command& b) const;

  Reporter& report_;
  uint64_t head_seq_ = 0;
  uint64_t next_seq_ = 0;
  uint32_t tail_off_ = 0;
  uint32_t retry_limit_ = 3;
  uint32_t records_ = 0;
  int read_errors_allowed = 0;
  uint64_t completed_prefix_ = 0;
  uint64_t pending_applies_ = 0;
  uint64_t failed_held_ = 0;

  std::vector<std::unique_ptr<Command>> commands_;
  std::unordered_map<uint16_t, Command*> by_tag_;
  std::unordered_map<uint32_t, uint32_t> initial_;
  std::unordered_map<uint32_t, uint32_t> map_;
  std::unordered_map<uint32_t, std::vector<std::pair<uint64_t, uint32_t>>> history_;
  std::unordered_map<uint32_t, std::deque<std::pair<uint64_t, uint32_t>>> applies_;
  std::unordered_map<uint64_t, Command*> by_seq_;
  std::unordered_map<uint64_t, std::pair<uint32_t, uint64_t>> record_info_;
  std::unordered_map<uint64_t, uint64_t> applied_cycle_;
  std::unordered_map<uint64_t, uint32_t> apply_writes_left_;

  struct PpaEntry {
    PpaState state;
    Command* command;
    int mu;
  };
  std::unordered_map<uint32_t, PpaEntry> ledger_;
  std::unordered_map<uint16_t, uint32_t> prog_tags_;
  std::deque<ExpectedRelease> releases_;
  std::map<uint8_t, GcEntry> gc_;
  bool journal_started_ = false;
  bool replaying_ = false;
  uint64_t replay_running_until_ = 0;
  std::vector<std::pair<uint8_t, uint64_t>> taken_in_replay_;
  Command* open_read_ = nullptr;
  uint64_t power_fail_cycle_ = UINT64_MAX;
  size_t reads_after_power_fail_ = 0;
};

}  // namespace bza
