// Read-recovery reference model

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <list>
#include <map>
#include <string>
#include <vector>

#include "../model/report.h"
#include "ldpc_ref.h"
#include "rr_regs.h"

namespace bza {
namespace rr {

constexpr int kJobs = 16;
constexpr int kPages = 4;
constexpr int kSteps = 16;
constexpr int kHistEntries = 256;
constexpr int kErrlogDepth = 16;

// One 128-bit beat, bit b of the beat in word b / 64
struct Beat {
  uint64_t word[2] = {0, 0};
  bool operator==(const Beat& other) const { return word[0] == other.word[0] && word[1] == other.word[1]; }
  bool operator!=(const Beat& other) const { return !(*this == other); }
};

Bits bits_of(const std::vector<Beat>& beats);
std::vector<Beat> beats_of(const Bits& bits, int first_bit, int count);

struct Request {
  uint16_t host_tag = 0;
  uint64_t addr = 0;
  uint8_t die = 0;
  uint8_t page = 0;
  uint8_t flags = 0;
};

struct Command {
  uint8_t tag = 0;
  uint64_t addr = 0;
  uint8_t page = 0;
  uint32_t offsets = 0;
};

struct Result {
  uint16_t host_tag = 0;
  uint8_t status = 0;
  uint8_t reads = 0;
  uint8_t step = 0;
  uint8_t iterations = 0;
  uint16_t corrected = 0;
};

struct ErrlogEntry {
  uint32_t code = 0;
  uint32_t detail = 0;
};

// Parameters a job copies when its request is taken
struct JobParams {
  LlrRow llr = {};
  int delta[3] = {0, 0, 0};
  int hard_mag = 0;
  int offset = 0;
  int hard_iter = 0;
  int soft_iter = 0;
  int soft_reads = 0;
  int retry_max = 0;
  int retry_steps = 0;
};

// Register mirror with the specification's write rules
struct Registers {
  bool enable = true;
  int retry_steps = 16;
  int retry_max = 15;
  int soft_reads = 7;
  int hard_mag = 8;
  int offset = 1;
  int hard_iter = 10;
  int soft_iter = 20;
  int hist_addr = 0;
  uint32_t irq_enable = 0;
  uint32_t delta[kPages] = {};
  uint32_t llr_lo[kPages] = {};
  uint32_t llr_hi[kPages] = {};
  uint32_t retry[kPages][kSteps] = {};

  void reset();
  static uint32_t retry_reset(int step);
  JobParams copy(int page) const;
};

// A decode the model predicts
struct DecodeRecord {
  int job = 0;
  uint16_t host_tag = 0;
  bool soft = false;
  int step = 0;
  bool success = false;
  int iterations = 0;
  int syndrome_weight = 0;
  int corrected = 0;
  uint64_t input_cycle = 0;  // cycle of the last beat of its input
};

class RefModel {
 public:
  explicit RefModel(Reporter& report);

  // Port events, in cycle order; within a cycle requests come first
  void reset(uint64_t cycle);
  void fl_idle(bool level, uint64_t cycle);
  void request_taken(const Request& request, uint64_t cycle);
  void command_taken(const Command& command, uint64_t cycle);
  void beat_taken(uint8_t tag, const Beat& data, bool last, bool status, uint64_t cycle);
  void data_taken(uint16_t host_tag, const Beat& data, bool last, uint64_t cycle);
  void result_taken(const Result& result, uint64_t cycle);
  void apb_write(uint16_t addr, uint32_t data, uint8_t strobe, bool slverr, uint64_t cycle);
  void apb_read(uint16_t addr, uint32_t data, bool slverr, uint64_t cycle);
  void errlog_popped(const ErrlogEntry& entry, uint64_t cycle);

  // Checks at a quiet point: no job in use and nothing owed
  bool quiet(uint64_t cycle) const;
  void check_end(uint64_t cycle);

  // The data written at a NAND address, for the corruption check
  std::function<const Bits*(uint64_t addr)> written;
  std::function<void(const DecodeRecord&)> on_decode;

  // Cover points the port events reached
  std::map<std::string, uint64_t> covers;
  void cover(const char* name) { covers[name]++; }

  const Registers& regs() const { return regs_; }
  int active_jobs() const;
  bool job_in_use(int slot) const { return jobs_[slot].active; }
  bool any_job_unplaced() const { return !unbound_.empty() || !no_read_jobs_.empty(); }
  bool fl_seen() const { return fl_seen_; }
  uint64_t drain_started() const;
  bool waiting_for_first_read(uint64_t addr) const;
  uint64_t requests() const { return requests_; }
  uint64_t results() const { return results_; }
  uint64_t decodes() const { return counters_[6]; }
  const std::map<int, int>& status_counts() const { return status_counts_; }
  int history(int entry) const { return history_[entry]; }
  uint32_t counter(uint16_t addr) const;
  int errlog_pending() const;
  bool errlog_may_have_dropped() const { return errlog_uncertain_; }

 private:
  enum Phase { kHard, kSoft, kEnded };

  struct Pending {
    Request request;
    JobParams params;
    int hist = 0;
    std::vector<int> hist_options;  // entry values the copy may have seen
    uint64_t cycle = 0;
    bool hit = false;
  };

  struct Job {
    bool active = false;
    Pending start;
    std::vector<int> steps;
    size_t next_step = 0;
    int reads = 0;
    int step = 0;
    int best_step = 0;
    int best_weight = 1 << 30;
    int last_iterations = 0;
    Phase phase = kHard;
    bool outstanding = false;
    int soft_issued = 0;
    int soft_answered = 0;
    bool failed = false;
    std::vector<Bits> soft_sensed;
    Result expected;
    Bits decoded;
    int data_beats = 0;
    // Bounds of the cycle in which the job ended, as the ports show it
    uint64_t end_first = 0;
    uint64_t end_last = ~0ull;
  };

  // A read the flash owes, by tag
  struct Read {
    int beats = 0;
    bool draining = false;
    uint64_t drain_cycle = 0;
    std::vector<Beat> data;
  };

  struct Expected {
    ErrlogEntry entry;
    uint64_t cycle = 0;
    bool optional = false;
    uint32_t mask = 0xFFFFFFFFu;
  };

  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  static bool llr_rule(uint32_t lo, uint32_t hi, int soft_reads);
  bool offsets_match(const Job& job, int step, int shift, uint32_t offsets) const;
  uint32_t shifted(uint32_t base, int shift) const;
  void begin_hard(Job& job);
  void next_read(Job& job, uint64_t cycle);
  void answered(int slot, const Read& read, bool ok, uint64_t cycle);
  void end_job(Job& job, uint8_t status, uint64_t cycle);
  void check_result_order(const Job& job);
  void history_update(int entry, const Job& job, uint64_t cycle);
  void log(uint32_t code, uint32_t detail, uint64_t cycle, bool optional = false, uint32_t mask = 0xFFFFFFFFu);
  bool interchangeable(const Pending& a, const Pending& b) const;
  std::vector<Job*> ended_with_host(uint16_t host_tag);
  uint32_t register_read(uint16_t addr, bool* slverr, bool* decided, uint64_t cycle) const;

  Reporter& report_;
  Registers regs_;
  std::array<std::vector<std::pair<uint64_t, uint32_t>>, kPages * kSteps> retry_changes_;
  std::array<int, kHistEntries> history_{};
  std::array<uint64_t, kHistEntries> history_cycle_{};
  std::array<std::vector<int>, kHistEntries> history_pending_;  // updates between verdict and result
  std::array<std::vector<int>, kHistEntries> history_either_;   // values a raced entry may hold
  std::array<uint64_t, kHistEntries> history_firmware_cycle_{};
  std::deque<Pending> unbound_;
  std::list<Job> no_read_jobs_;
  std::array<Job, kJobs> jobs_;
  std::map<int, Read> reads_;
  bool fl_seen_ = false;
  bool fl_idle_ = false;
  uint64_t reset_cycle_ = 0;
  uint64_t last_event_ = 0;

  // Data stream
  int data_job_ = -1;
  Job* data_owner_ = nullptr;

  // Counters in register order from 0x100
  std::array<uint64_t, 12> counters_{};
  std::map<int, int> status_counts_;
  uint64_t requests_ = 0;
  uint64_t results_ = 0;

  // Interrupt and error log
  uint32_t irq_status_ = 0;
  std::deque<Expected> errlog_;
  int errlog_held_ = 0;
  bool errlog_overflow_ = false;
  bool errlog_uncertain_ = false;
};

}  // namespace rr
}  // namespace bza
