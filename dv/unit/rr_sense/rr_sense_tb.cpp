// Sense buffer and loader unit test

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrr_sense_bench.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kJobs = 16;
constexpr int kReadsPerJob = 8;
constexpr int kTags = kJobs * kReadsPerJob;
constexpr int kBeats = 72;
constexpr int kBits = 128;

// Codes from the interface specification
constexpr int kErrStray = 1;
constexpr int kErrLength = 2;
constexpr int kPass = 0;
constexpr int kFail = 1;

// Intake targets from the interface specification
constexpr int kWindow = 16;
constexpr int kWindowTarget = 7;

// Reset LLR row: +12, +7, +4, +1, -1, -4, -7, -12
constexpr int kResetLlr[8] = {12, 7, 4, 1, -1, -4, -7, -12};

using Beat = std::array<uint64_t, 2>;

int bit_of(const Beat& beat, int bit) { return int((beat[bit / 64] >> (bit % 64)) & 1); }

enum class Ending { kGood, kFail, kShort, kLong, kLongLast };

// One burst as the flash sends it
struct Burst {
  uint64_t id = 0;
  int tag = 0;
  Ending ending = Ending::kGood;
  int length = kBeats;
  bool last_at_end = true;
  int status = kPass;
  bool stray = false;
  std::vector<Beat> data;
  int sent = 0;
  uint64_t start = 0;
};

struct Offered {
  uint64_t burst = 0;
  int tag = 0;
  Beat data{};
  bool last = false;
  int status = 0;
};

struct TagModel {
  bool outstanding = false;
  bool draining = false;
  int beats = 0;
};

enum class JobState { kIdle, kIssuing, kWaitSet, kWaitQueue, kQueued };

struct Job {
  JobState state = JobState::kIdle;
  bool soft = false;
  int reads = 1;
  int issued = 0;
  int answered = 0;
  bool failed = false;
  std::vector<std::vector<Beat>> data;
  std::vector<bool> good;
  uint64_t llr_row = 0;
  int llr[8] = {};
  int hard_mag = 8;
  int offset = 1;
  int hard_iter = 10;
  int soft_iter = 20;
  bool set_due = false;
  bool set_fail_due = false;
  uint64_t set_deadline = 0;
  uint64_t queue_at = 0;
  int strays_active = 0;
  uint64_t quiet_until = 0;
};

struct LogEntry {
  int code = 0;
  uint32_t detail = 0;
};

enum class Pick { kRandom, kSequential, kSameBank };

struct Knobs {
  int issue_percent = 50;
  int soft_percent = 50;
  int fail_percent = 3;
  int short_percent = 2;
  int long_percent = 2;
  int stray_percent = 1;
  int offer_percent = 80;
  int latency_max = 200;
  int start_ready_percent = 80;
  int decode_min = 20;
  int decode_max = 400;
  int queue_delay_max = 20;
  Pick pick = Pick::kRandom;
  bool requeue = false;
  bool first_reads_only = false;
  bool eager_idle = false;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vrr_sense_bench>(context_.get());
    report_.test = "rr_sense";
    report_.seed = seed;
    dut_->rst_n = 1;
    dut_->clk = 1;
    dut_->eval();
  }

  // Random traffic in segments, each ended by a drain or a reset
  int run_traffic(uint64_t cycles) {
    report_.note("%llu cycles of random traffic", ull(cycles));
    power_on();
    int segment = 0;
    while (now_ < cycles && !report_.stopped()) {
      randomize_knobs(segment++);
      run(2000 + rng_() % 6000);
      int ending = range(0, 99);
      if (ending < 15) {
        reset_in_traffic(true);
      } else if (ending < 25) {
        reset_in_traffic(false);
      } else {
        drain();
      }
    }
    drain();
    finish_checks();
    report_.note("%llu beats, %llu reads, %llu sets complete, %llu failed, %llu loads checked, "
                 "%llu rows checked",
                 ull(stats_.beats), ull(stats_.reads), ull(stats_.sets), ull(stats_.failed_sets),
                 ull(stats_.loads), ull(stats_.rows));
    report_.note("%llu stray beats, %llu reset bursts, %llu logs, %llu drained reads, %d resets",
                 ull(dut_strays_), ull(dut_reset_bursts_), ull(stats_.logs),
                 ull(stats_.drained), resets_);
    if (stats_.loads == 0 || stats_.failed_sets == 0 || dut_strays_ == 0 ||
        dut_reset_bursts_ == 0 || stats_.drained == 0 || stats_.soft_loads == 0 ||
        stats_.hard_loads == 0 || resets_ == 0)
      report_.fail("traffic missed a case");
    return result();
  }

  // Intake rates against the specification's targets
  int run_rate() {
    power_on();
    drain();

    // One burst at a time, hard and soft
    knobs_ = Knobs();
    knobs_.pick = Pick::kSequential;
    knobs_.offer_percent = 100;
    knobs_.fail_percent = knobs_.short_percent = knobs_.long_percent = 0;
    knobs_.stray_percent = 0;
    knobs_.latency_max = 0;
    knobs_.issue_percent = 0;
    for (int soft = 0; soft < 2; soft++) {
      start_set(0, soft != 0, soft ? 7 : 1);
      taken_ = first_take_ = last_take_ = 0;
      while (jobs_[0].state != JobState::kWaitQueue && !report_.stopped()) step();
      uint64_t first = first_take_, last = last_take_, beats = taken_;
      double rate = double(beats) / double(last - first + 1);
      report_.note("single burst, %s: %llu beats in %llu cycles, %.3f beats per cycle "
                   "(target 1)",
                   soft ? "soft set of 7" : "hard read", ull(beats), ull(last - first + 1), rate);
      if (beats != uint64_t(kBeats * jobs_[0].reads) || last - first + 1 != beats)
        report_.fail("single burst took %llu cycles for %llu beats", ull(last - first + 1),
                     ull(beats));
      drain();
    }

    // Soft sets aimed at one bank while the loader reads
    measure_window("same-bank read-modify-writes", Pick::kSameBank);
    measure_window("random interleaving", Pick::kRandom);
    finish_checks();
    return result();
  }

  // A drained read released by fl_idle while its last beat waits behind a
  // stalled write, followed by a beat of its tag that must count as a stray
  int run_fence() {
    power_on();
    drain();
    knobs_ = Knobs();
    knobs_.offer_percent = 100;
    knobs_.fail_percent = knobs_.short_percent = knobs_.long_percent = 0;
    knobs_.stray_percent = 0;
    knobs_.latency_max = 0;
    knobs_.issue_percent = 0;
    knobs_.eager_idle = true;
    const int tag0 = 0 * kReadsPerJob, tag1 = 1 * kReadsPerJob;
    auto add = [&](int tag, int beats) { script_.insert(script_.end(), beats, tag); };
    add(tag0, kBeats);
    add(tag1, kBeats);
    add(tag1 + 2, kBeats);
    add(tag0 + 1, kBeats - 1);
    add(tag1 + 1, kBeats - 1);
    add(tag0 + 2, kBeats);
    add(tag0 + 1, 1);
    add(tag1 + 1, 1);
    add(tag0 + 2, 1);
    start_set(0, true, 3);
    start_set(1, true, 3);
    while (jobs_[0].issued < 3 || jobs_[1].issued < 3) step(false);

    // Make read 2 of job 0 a burst of 73 beats without rd_last
    for (auto& burst : bursts_) {
      if (burst.tag != tag0 + 2) continue;
      burst.ending = Ending::kLong;
      burst.length = kBeats + 1;
      burst.last_at_end = false;
      burst.data.push_back(random_beat());
    }
    jobs_[0].good[2] = false;
    uint64_t limit = now_ + 2000;
    while (!script_.empty() && now_ < limit) step();
    if (!script_.empty()) report_.fail("scripted beats not sent");

    // Send one more beat of the released tag, with rd_last
    Burst late = make_burst(tag0 + 2, Ending::kGood, true);
    late.length = 1;
    late.data.resize(1);
    late.start = now_;
    jobs_[0].strays_active++;
    bursts_.push_back(late);
    script_.push_back(tag0 + 2);
    run(20);
    report_.note("drained read: %llu drained, %llu strays counted, %llu logs", ull(stats_.drained),
                 ull(dut_strays_), ull(stats_.logs));
    if (stats_.drained != 1) report_.fail("the drained read was not released");
    drain();
    finish_checks();
    return result();
  }

 private:
  struct Stats {
    uint64_t beats = 0, reads = 0, sets = 0, failed_sets = 0, loads = 0, rows = 0, logs = 0;
    uint64_t drained = 0, soft_loads = 0, hard_loads = 0;
  };

  enum class Owner { kFree, kLoad, kDecode };

  struct Bank {
    Owner owner = Owner::kFree;
    std::vector<std::array<int, kBits>> llr = std::vector<std::array<int, kBits>>(kBeats);
    std::vector<std::array<int, kBits>> hard = std::vector<std::array<int, kBits>>(kBeats);
    std::vector<bool> written = std::vector<bool>(kBeats);
    uint64_t free_at = 0;
  };

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrr_sense_bench> dut_;
  bza::Reporter report_;
  Knobs knobs_;
  Stats stats_;
  uint64_t now_ = 0;
  int resets_ = 0;
  bool in_reset_ = false;

  // Sequencer, job table and flash models
  Job jobs_[kJobs];
  TagModel tags_[kTags];
  std::vector<Burst> bursts_;
  uint64_t next_burst_ = 1;
  bool offering_ = false;
  Offered offered_;
  uint64_t sequential_burst_ = 0;
  uint64_t issue_quiet_until_ = 0;
  bool fl_idle_ = false;
  std::deque<int> script_;
  std::deque<std::pair<int, int>> param_writes_;

  // Expected events
  std::deque<LogEntry> logs_due_;
  uint64_t strays_due_ = 0, reset_bursts_due_ = 0;
  uint64_t dut_strays_ = 0, dut_reset_bursts_ = 0;

  // Loader and decoder models
  std::deque<int> queue_order_;
  std::deque<std::pair<int, int>> rows_due_[2];
  Bank banks_[2];
  bool decoding_ = false;
  std::deque<bool> window_;
  bool measuring_ = false;
  uint64_t taken_ = 0, first_take_ = 0, last_take_ = 0;

  static unsigned long long ull(uint64_t value) { return (unsigned long long)value; }
  bool chance(int percent) { return int(rng_() % 100) < percent; }
  int range(int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); }
  Beat random_beat() { return Beat{rng_(), rng_()}; }

  int result() {
    if (context_->gotError()) report_.fail("an assertion failed");
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    return report_.failed() ? 1 : 0;
  }

  void randomize_knobs(int segment) {
    knobs_ = Knobs();
    knobs_.issue_percent = range(5, 100);
    knobs_.soft_percent = range(0, 100);
    knobs_.fail_percent = range(0, 6);
    knobs_.short_percent = range(0, 4);
    knobs_.long_percent = range(0, 4);
    knobs_.stray_percent = range(0, 3);
    knobs_.offer_percent = chance(30) ? 100 : range(20, 100);
    knobs_.latency_max = chance(30) ? 5 : range(10, 600);
    knobs_.start_ready_percent = range(20, 100);
    knobs_.decode_min = range(2, 100);
    knobs_.decode_max = knobs_.decode_min + range(0, 500);
    knobs_.queue_delay_max = range(0, 40);
    knobs_.eager_idle = chance(30);
    int pick = range(0, 9);
    knobs_.pick = pick < 6 ? Pick::kRandom : pick < 8 ? Pick::kSameBank : Pick::kSequential;
    report_.note("segment %d: issue %d%%, soft %d%%, fail %d%%, short %d%%, long %d%%, stray "
                 "%d%%, offer %d%%, pick %d",
                 segment, knobs_.issue_percent, knobs_.soft_percent, knobs_.fail_percent,
                 knobs_.short_percent, knobs_.long_percent, knobs_.stray_percent,
                 knobs_.offer_percent, int(knobs_.pick));
  }

  // Clocking
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    now_++;
    report_.cycle = now_;
    if (context_->gotError() && !report_.stopped()) report_.fail("an assertion failed");
  }

  void power_on() {
    // Bursts of reads issued before the reset arrive first, and fl_idle
    // stays low until they are done
    for (int count = range(2, 5); count > 0; count--) {
      Burst burst = make_burst(range(0, kTags - 1), Ending::kGood, false);
      if (chance(40)) {
        burst.length = range(1, 80);
        burst.last_at_end = chance(60);
      }
      bursts_.push_back(burst);
    }
    reset_in_traffic(false);
  }

  // Reset under traffic
  // A quiet reset lets the beats already taken finish first, so their logs and
  // counts are still checked; a sudden one drops them unchecked.
  void reset_in_traffic(bool quiet) {
    if (quiet) {
      uint64_t until = now_ + 12;
      while (now_ < until) step(false);
      if (!logs_due_.empty()) report_.fail("%zu logs never came before the reset", logs_due_.size());
      if (strays_due_ != dut_strays_ || reset_bursts_due_ != dut_reset_bursts_)
        report_.fail("stray or reset burst count differs before the reset");
    }
    resets_++;
    in_reset_ = true;
    dut_->rst_n = 0;
    clear_inputs();
    dut_->eval();
    int hold = range(1, 4);
    for (int cycle = 0; cycle < hold; cycle++) {
      step();
    }
    for (auto& job : jobs_) job = Job();
    for (auto& tag : tags_) tag = TagModel();
    for (auto& bank : banks_) bank = Bank();
    for (auto& rows : rows_due_) rows.clear();
    queue_order_.clear();
    logs_due_.clear();
    param_writes_.clear();
    decoding_ = false;
    strays_due_ = dut_strays_;
    reset_bursts_due_ = dut_reset_bursts_;
    for (auto& burst : bursts_) burst.stray = false;

    // Keep a beat waiting through the reset, so one is taken in the first
    // cycle after it
    if (bursts_.empty() || chance(50)) {
      Burst burst = make_burst(range(0, kTags - 1), Ending::kGood, false);
      burst.length = range(1, 20);
      bursts_.push_back(burst);
    }
    for (auto& burst : bursts_) burst.start = 0;
    in_reset_ = false;
    dut_->rst_n = 1;
    int saved = knobs_.offer_percent;
    knobs_.offer_percent = 100;
    step();
    knobs_.offer_percent = saved;
  }

  void clear_inputs() {
    dut_->seq_issue_valid = 0;
    dut_->seq_dq_valid = 0;
    dut_->param_write = 0;
  }

  Burst make_burst(int tag, Ending ending, bool stray) {
    Burst burst;
    burst.id = next_burst_++;
    burst.tag = tag;
    burst.ending = ending;
    burst.stray = stray;
    burst.start = now_ + 1 + (knobs_.latency_max ? rng_() % knobs_.latency_max : 0);
    switch (ending) {
      case Ending::kGood:
        burst.length = kBeats;
        break;
      case Ending::kFail:
        burst.length = chance(70) ? 1 : range(1, kBeats);
        burst.status = kFail;
        break;
      case Ending::kShort:
        burst.length = range(1, kBeats - 1);
        break;
      case Ending::kLong:
        burst.length = kBeats + range(0, 4);
        burst.last_at_end = false;
        break;
      case Ending::kLongLast:
        burst.length = kBeats + range(1, 5);
        burst.status = range(0, 1);
        break;
    }
    for (int beat = 0; beat < burst.length; beat++) burst.data.push_back(random_beat());
    return burst;
  }

  // Start a set of reads for a job
  void start_set(int job_index, bool soft, int reads) {
    Job& job = jobs_[job_index];
    job = Job();
    job.state = JobState::kIssuing;
    job.soft = soft;
    job.reads = reads;
    job.data.assign(reads, std::vector<Beat>());
    job.good.assign(reads, false);
    bool reset_row = chance(30);
    job.llr_row = 0;
    for (int count = 0; count < 8; count++) {
      job.llr[count] = reset_row ? kResetLlr[count] : range(-15, 15);
      job.llr_row |= uint64_t(job.llr[count] & 31) << (5 * count);
    }
    job.hard_mag = range(1, 15);
    job.offset = range(0, 3);
    job.hard_iter = range(1, 31);
    job.soft_iter = range(1, 31);
    param_writes_.push_back({job_index, 0});
  }

  // Issue one command of a job's set
  void issue(int job_index) {
    Job& job = jobs_[job_index];
    int read = job.issued++;
    int tag = job_index * kReadsPerJob + read;
    dut_->seq_issue_valid = 1;
    dut_->seq_issue_tag = tag;
    dut_->seq_issue_soft = job.soft;
    dut_->seq_issue_first = read == 0;
    dut_->seq_issue_set_reads = job.reads;
    tags_[tag] = TagModel();
    tags_[tag].outstanding = true;
    int pick = range(0, 99);
    Ending ending = Ending::kGood;
    if (pick < knobs_.fail_percent) {
      ending = Ending::kFail;
    } else if (pick < knobs_.fail_percent + knobs_.short_percent) {
      ending = Ending::kShort;
    } else if (pick < knobs_.fail_percent + knobs_.short_percent + knobs_.long_percent) {
      ending = chance(50) ? Ending::kLong : Ending::kLongLast;
    }
    Burst burst = make_burst(tag, ending, false);
    job.data[read] = burst.data;
    job.data[read].resize(kBeats);
    job.good[read] = ending == Ending::kGood;
    bursts_.push_back(burst);
    stats_.reads++;
    if (job.issued == job.reads) job.state = JobState::kWaitSet;
  }

  // Choose the sequencer's command for this cycle
  void drive_sequencer() {
    dut_->seq_issue_valid = 0;
    dut_->param_write = 0;
    if (in_reset_ || !dut_->sns_fl_seen || now_ < issue_quiet_until_) return;
    bool draining = false;
    for (auto& tag : tags_) draining = draining || tag.draining;
    if (draining) return;
    if (!param_writes_.empty()) {
      int job_index = param_writes_.front().first;
      param_writes_.pop_front();
      const Job& job = jobs_[job_index];
      dut_->param_write = 1;
      dut_->param_job = job_index;
      dut_->param_llr_row = job.llr_row;
      dut_->param_hard_mag = job.hard_mag;
      dut_->param_offset = job.offset;
      dut_->param_hard_iter = job.hard_iter;
      dut_->param_soft_iter = job.soft_iter;
    }

    // Finish a set being issued before starting another
    std::vector<int> issuing, idle;
    for (int job = 0; job < kJobs; job++) {
      if (jobs_[job].state == JobState::kIssuing &&
          (!knobs_.first_reads_only || jobs_[job].issued == 0))
        issuing.push_back(job);
      if (jobs_[job].state == JobState::kIdle && jobs_[job].strays_active == 0 &&
          now_ >= jobs_[job].quiet_until)
        idle.push_back(job);
    }
    if (!issuing.empty() && chance(70)) {
      issue(issuing[rng_() % issuing.size()]);
    } else if (!idle.empty() && chance(knobs_.issue_percent)) {
      int job = idle[rng_() % idle.size()];
      bool soft = chance(knobs_.soft_percent);
      int reads = soft ? 3 + 2 * range(0, 2) : 1;
      start_set(job, soft, reads);
      issue(job);
    }
  }

  // Offer the next beat, holding it until it is taken
  // fl_idle is high once nothing is owed, or with eager_idle already in the
  // cycle the last owed beat is offered
  void drive_flash() {
    bool held = false;
    for (auto& burst : bursts_) held = held || !burst.stray;
    fl_idle_ = !held && !offering_ && !in_reset_;

    if (!offering_ && !in_reset_ && chance(knobs_.stray_percent) && dut_->sns_fl_seen &&
        now_ >= issue_quiet_until_) {
      add_stray();
    }
    if (!offering_ && chance(knobs_.offer_percent)) {
      int chosen = choose_burst();
      if (chosen >= 0) {
        Burst& burst = bursts_[chosen];
        offering_ = true;
        offered_.burst = burst.id;
        offered_.tag = burst.tag;
        offered_.data = burst.data[burst.sent];
        offered_.last = burst.sent == burst.length - 1 && burst.last_at_end;
        offered_.status = offered_.last ? burst.status : range(0, 1);
        if (knobs_.pick == Pick::kSequential) sequential_burst_ = burst.id;
      }
    }
    if (knobs_.eager_idle && !in_reset_) {
      bool owed = false;
      for (auto& burst : bursts_) {
        int left = burst.length - burst.sent;
        if (offering_ && burst.id == offered_.burst) left--;
        owed = owed || (!burst.stray && left > 0);
      }
      // rd_ready depends only on the queue's state, so it is known before
      // the edge and the offered beat is sure to be taken
      fl_idle_ = !owed && (!offering_ || dut_->rd_ready);
    }
    dut_->fl_idle = fl_idle_;
    dut_->rd_valid = offering_;
    dut_->rd_tag = offered_.tag;
    for (int word = 0; word < 4; word++)
      dut_->rd_data[word] = uint32_t(offered_.data[word / 2] >> (32 * (word % 2)));
    dut_->rd_last = offered_.last;
    dut_->rd_status = offered_.status;
  }

  int choose_burst() {
    std::vector<int> ready;
    for (int index = 0; index < int(bursts_.size()); index++) {
      if (bursts_[index].start <= now_) ready.push_back(index);
    }
    if (ready.empty()) return -1;
    if (!script_.empty()) {
      for (int index : ready) {
        if (bursts_[index].tag == script_.front()) {
          script_.pop_front();
          return index;
        }
      }
      return -1;
    }
    if (knobs_.pick == Pick::kSequential) {
      for (int index : ready) {
        if (bursts_[index].id == sequential_burst_) return index;
      }
      return ready.front();
    }
    if (knobs_.pick == Pick::kSameBank) {
      // Prefer a beat for bank 0 that adds to a row the set has written
      std::vector<int> best, good;
      for (int index : ready) {
        const Burst& burst = bursts_[index];
        if (burst.sent % 4 != 0) continue;
        good.push_back(index);
        int job = burst.tag / kReadsPerJob;
        if (burst.tag % kReadsPerJob != 0 && jobs_[job].soft) best.push_back(index);
      }
      if (!best.empty()) return best[rng_() % best.size()];
      if (!good.empty()) return good[rng_() % good.size()];
    }
    return ready[rng_() % ready.size()];
  }

  // Send beats of a tag with no read outstanding
  void add_stray() {
    std::vector<int> candidates;
    for (int tag = 0; tag < kTags; tag++) {
      const Job& job = jobs_[tag / kReadsPerJob];
      bool idle = job.state == JobState::kIdle;
      bool beyond = job.state != JobState::kIdle && tag % kReadsPerJob >= job.reads;
      if ((idle || beyond) && !tags_[tag].outstanding) candidates.push_back(tag);
    }
    if (candidates.empty()) return;
    int tag = candidates[rng_() % candidates.size()];
    Burst burst = make_burst(tag, Ending::kGood, true);
    burst.length = range(1, 80);
    burst.last_at_end = chance(70);
    burst.data.resize(burst.length);
    for (auto& beat : burst.data) beat = random_beat();
    burst.start = now_;
    jobs_[tag / kReadsPerJob].strays_active++;
    bursts_.push_back(burst);
  }

  // fl_idle ends every drained read
  void release_drains() {
    for (int tag = 0; tag < kTags; tag++) {
      if (tags_[tag].draining) {
        stats_.drained++;
        answer(tag, false);
        issue_quiet_until_ = now_ + 8;
      }
    }
  }

  // Model a beat taken by the design
  void take_beat() {
    auto found = std::find_if(bursts_.begin(), bursts_.end(),
                              [&](const Burst& burst) { return burst.id == offered_.burst; });
    if (found == bursts_.end()) {
      report_.fail("offered beat lost its burst");
      return;
    }
    Burst& burst = *found;
    burst.sent++;
    stats_.beats++;
    if (burst.sent == burst.length) {
      if (burst.stray) {
        Job& job = jobs_[burst.tag / kReadsPerJob];
        job.strays_active--;
        job.quiet_until = now_ + 16;
      }
      bursts_.erase(found);
    }
    offering_ = false;

    int tag = offered_.tag;
    int job_index = tag / kReadsPerJob;
    TagModel& model = tags_[tag];
    if (!dut_->sns_fl_seen) {
      if (offered_.last) reset_bursts_due_++;
      return;
    }
    if (!model.outstanding) {
      strays_due_++;
      if (offered_.last) logs_due_.push_back({kErrStray, uint32_t(tag)});
      return;
    }
    if (model.draining) {
      if (offered_.last) answer(tag, false);
      return;
    }
    if (offered_.last && offered_.status == kFail) {
      answer(tag, true);
    } else if (offered_.last && model.beats != kBeats - 1) {
      logs_due_.push_back({kErrLength, uint32_t(tag | ((model.beats + 1) << 8))});
      answer(tag, true);
    } else if (!offered_.last && model.beats == kBeats - 1) {
      logs_due_.push_back({kErrLength, uint32_t(tag | (kBeats << 8))});
      jobs_[job_index].failed = true;
      model.draining = true;
    } else {
      model.beats++;
      if (offered_.last) answer(tag, false);
    }
  }

  void answer(int tag, bool failed) {
    TagModel& model = tags_[tag];
    Job& job = jobs_[tag / kReadsPerJob];
    model.outstanding = false;
    model.draining = false;
    job.failed = job.failed || failed;
    job.answered++;
    if (job.answered == job.reads) {
      if (job.state != JobState::kWaitSet) report_.fail("set of tag %d answered while issuing", tag);
      job.set_due = true;
      job.set_fail_due = job.failed;
      job.set_deadline = now_ + 200;
    }
  }

  // Decoder side
  void drive_decoder() {
    uint8_t free_bits = 0;
    for (int bank = 0; bank < 2; bank++) {
      Bank& state = banks_[bank];
      if (state.owner == Owner::kDecode && now_ >= state.free_at) {
        state.owner = Owner::kFree;
        decoding_ = false;
      }
      if (state.owner == Owner::kFree) free_bits |= 1 << bank;
    }
    dut_->dec_bank_free = in_reset_ ? 0 : free_bits;
    dut_->dec_start_ready = !in_reset_ && !decoding_ && chance(knobs_.start_ready_percent);

    // Queue jobs whose sets are complete
    dut_->seq_dq_valid = 0;
    if (in_reset_) return;
    std::vector<int> waiting;
    for (int job = 0; job < kJobs; job++) {
      if (jobs_[job].state == JobState::kWaitQueue && now_ >= jobs_[job].queue_at)
        waiting.push_back(job);
    }
    if (!waiting.empty()) {
      int job = waiting[rng_() % waiting.size()];
      dut_->seq_dq_valid = 1;
      dut_->seq_dq_job = job;
      dut_->seq_dq_soft = jobs_[job].soft;
      jobs_[job].state = JobState::kQueued;
      queue_order_.push_back(job);
    }
  }

  // Expected LLR of one bit, from the set's reads
  void expected_bit(const Job& job, int beat, int bit, int& count, int& llr) {
    count = 0;
    for (int read = 0; read < job.reads; read++) count += bit_of(job.data[read][beat], bit);
    llr = job.soft ? job.llr[count] : (count ? -job.hard_mag : job.hard_mag);
  }

  // Compare the design's outputs before the clock edge
  void observe() {
    if (in_reset_) return;
    if (dut_->sns_ev_stray_beat) dut_strays_++;
    if (dut_->sns_ev_reset_burst) dut_reset_bursts_++;
    if (dut_->sns_log_valid) {
      stats_.logs++;
      if (logs_due_.empty()) {
        report_.fail("unexpected log code %d detail 0x%x", int(dut_->sns_log_code),
                     dut_->sns_log_detail);
      } else {
        LogEntry due = logs_due_.front();
        logs_due_.pop_front();
        if (due.code != int(dut_->sns_log_code) || due.detail != dut_->sns_log_detail)
          report_.fail("log code %d detail 0x%x, expected code %d detail 0x%x",
                       int(dut_->sns_log_code), dut_->sns_log_detail, due.code, due.detail);
      }
    }

    // Set reports
    if (dut_->sns_set_valid) {
      int job_index = dut_->sns_set_job;
      Job& job = jobs_[job_index];
      if (!job.set_due) {
        report_.fail("set of job %d reported early or twice", job_index);
      } else {
        if (bool(dut_->sns_set_fail) != job.set_fail_due)
          report_.fail("set of job %d reported fail=%d, expected %d", job_index,
                       int(dut_->sns_set_fail), int(job.set_fail_due));
        job.set_due = false;
        stats_.sets++;
        if (job.set_fail_due) {
          stats_.failed_sets++;
          job.state = JobState::kIdle;
          job.quiet_until = now_ + 4;
        } else {
          job.state = JobState::kWaitQueue;
          job.queue_at = now_ + 1 + rng_() % (knobs_.queue_delay_max + 1);
        }
      }
    }
    for (int job = 0; job < kJobs; job++) {
      if (jobs_[job].set_due && now_ > jobs_[job].set_deadline) {
        report_.fail("set of job %d not reported", job);
        jobs_[job].set_due = false;
      }
    }

    // Rows returned to the loader
    if (dut_->row_take) {
      rows_due_[0].push_back({int(dut_->row_take_job), int(dut_->row_take_index)});
    }
    if (dut_->sns_row_data_valid) {
      if (rows_due_[1].empty()) {
        report_.fail("row returned without a request");
      } else {
        auto [job_index, row] = rows_due_[1].front();
        rows_due_[1].pop_front();
        const Job& job = jobs_[job_index];
        for (int bit = 0; bit < kBits; bit++) {
          int count, llr;
          expected_bit(job, row, bit, count, llr);
          int got = int((dut_->sns_row_data[(3 * bit) / 32] >> ((3 * bit) % 32)) & 7);
          if ((3 * bit) % 32 > 29) {
            got = int((((uint64_t(dut_->sns_row_data[(3 * bit) / 32 + 1]) << 32) |
                        dut_->sns_row_data[(3 * bit) / 32]) >>
                       ((3 * bit) % 32)) &
                      7);
          }
          if (got != count) {
            report_.fail("job %d row %d bit %d count %d, expected %d", job_index, row, bit, got,
                         count);
            break;
          }
        }
        stats_.rows++;
      }
    }

    // Bank claims and beats
    if (dut_->ld_claim_valid) {
      Bank& bank = banks_[dut_->ld_claim_bank];
      if (bank.owner != Owner::kFree) report_.fail("claim of a busy bank");
      bank.owner = Owner::kLoad;
      std::fill(bank.written.begin(), bank.written.end(), false);
    }
    if (dut_->ld_wr_valid) {
      Bank& bank = banks_[dut_->ld_wr_bank];
      int beat = dut_->ld_wr_beat;
      if (bank.owner != Owner::kLoad || beat >= kBeats) {
        report_.fail("beat %d written to a bank the loader does not own", beat);
      } else {
        bank.written[beat] = true;
        for (int bit = 0; bit < kBits; bit++) {
          bank.llr[beat][bit] = int8_t((dut_->ld_wr_llr[bit / 4] >> (8 * (bit % 4))) & 0xff);
          bank.hard[beat][bit] = int((dut_->ld_wr_hard[bit / 32] >> (bit % 32)) & 1);
        }
      }
    }
    if (dut_->ld_start_valid && dut_->dec_start_ready) check_start();
  }

  void check_start() {
    int bank_index = dut_->ld_start_bank;
    Bank& bank = banks_[bank_index];
    int job_index = dut_->ld_start_job;
    if (queue_order_.empty() || queue_order_.front() != job_index) {
      report_.fail("start of job %d out of queue order", job_index);
    } else {
      queue_order_.pop_front();
    }
    const Job& job = jobs_[job_index];
    if (job.state != JobState::kQueued) report_.fail("start of job %d, not queued", job_index);
    if (bank.owner != Owner::kLoad) report_.fail("start of bank %d not loaded", bank_index);
    if (bool(dut_->ld_start_soft) != job.soft) report_.fail("start with the wrong kind");
    if (int(dut_->ld_start_offset) != job.offset) report_.fail("start with the wrong OFFSET");
    int limit = job.soft ? job.soft_iter : job.hard_iter;
    if (int(dut_->ld_start_iter_limit) != limit)
      report_.fail("start with iteration limit %d, expected %d", int(dut_->ld_start_iter_limit),
                   limit);
    int errors = 0;
    for (int beat = 0; beat < kBeats && errors < 3; beat++) {
      if (!bank.written[beat]) {
        report_.fail("beat %d of job %d never written", beat, job_index);
        errors++;
        continue;
      }
      for (int bit = 0; bit < kBits; bit++) {
        int count, llr;
        expected_bit(job, beat, bit, count, llr);
        if (bank.llr[beat][bit] != llr || bank.hard[beat][bit] != (llr < 0 ? 1 : 0)) {
          report_.fail("job %d beat %d bit %d LLR %d hard %d, expected %d from count %d",
                       job_index, beat, bit, bank.llr[beat][bit], bank.hard[beat][bit], llr,
                       count);
          errors++;
          break;
        }
      }
    }
    stats_.loads++;
    if (job.soft) {
      stats_.soft_loads++;
    } else {
      stats_.hard_loads++;
    }
    bank.owner = Owner::kDecode;
    bank.free_at = now_ + range(knobs_.decode_min, knobs_.decode_max);
    decoding_ = true;
    Job& done = jobs_[job_index];
    if (knobs_.requeue) {
      done.state = JobState::kWaitQueue;
      done.queue_at = now_ + 1;
    } else {
      done.state = JobState::kIdle;
      done.quiet_until = now_ + 2;
    }
  }

  // One cycle of the whole bench
  void step(bool offer = true) {
    drive_sequencer();
    drive_decoder();
    int saved = knobs_.offer_percent;
    if (!offer) knobs_.offer_percent = 0;
    drive_flash();
    knobs_.offer_percent = saved;
    dut_->clk = 0;
    dut_->eval();
    observe();
    bool take = dut_->rd_valid && dut_->rd_ready;
    if (measuring_) window_.push_back(take);
    if (take) {
      if (!taken_) first_take_ = now_;
      last_take_ = now_;
      taken_++;
      take_beat();
    }
    if (fl_idle_) release_drains();
    rows_due_[1].insert(rows_due_[1].end(), rows_due_[0].begin(), rows_due_[0].end());
    rows_due_[0].clear();
    tick();
  }

  void run(uint64_t cycles) {
    uint64_t until = now_ + cycles;
    while (now_ < until && !report_.stopped()) step();
  }

  // Let every read, set and load finish
  void drain() {
    int saved_issue = knobs_.issue_percent;
    knobs_.issue_percent = 0;
    knobs_.stray_percent = 0;
    knobs_.offer_percent = std::max(knobs_.offer_percent, 50);
    knobs_.start_ready_percent = std::max(knobs_.start_ready_percent, 50);
    knobs_.decode_max = std::min(knobs_.decode_max, 200);
    knobs_.decode_min = std::min(knobs_.decode_min, knobs_.decode_max);
    uint64_t limit = now_ + 100000;
    while (!report_.stopped()) {
      bool busy = !bursts_.empty() || offering_ || decoding_;
      for (auto& job : jobs_) busy = busy || job.state != JobState::kIdle;
      if (!busy) break;
      if (now_ > limit) {
        report_.fail("bench did not drain");
        break;
      }
      step();
    }
    run(300);
    knobs_.issue_percent = saved_issue;
    if (!logs_due_.empty()) report_.fail("%zu logs never came", logs_due_.size());
    logs_due_.clear();
    if (strays_due_ != dut_strays_)
      report_.fail("%llu stray beats counted, expected %llu", ull(dut_strays_), ull(strays_due_));
    if (reset_bursts_due_ != dut_reset_bursts_)
      report_.fail("%llu reset bursts counted, expected %llu", ull(dut_reset_bursts_),
                   ull(reset_bursts_due_));
  }

  void finish_checks() {
    for (int job = 0; job < kJobs; job++) {
      if (jobs_[job].set_due) report_.fail("set of job %d still due at the end", job);
    }
  }

  // Saturate the input with soft sets while the loader reads, and report the
  // fewest beats taken in any 16-cycle window
  void measure_window(const char* name, Pick pick) {
    knobs_ = Knobs();
    knobs_.pick = Pick::kSequential;
    knobs_.offer_percent = 100;
    knobs_.fail_percent = knobs_.short_percent = knobs_.long_percent = 0;
    knobs_.stray_percent = 0;
    knobs_.latency_max = 0;
    knobs_.issue_percent = 0;
    knobs_.start_ready_percent = 100;
    knobs_.decode_min = knobs_.decode_max = 2;
    knobs_.queue_delay_max = 0;
    knobs_.requeue = true;

    // Two loaded jobs keep the loader busy
    for (int job = 0; job < 2; job++) {
      start_set(job, true, 7);
      while (jobs_[job].state != JobState::kWaitQueue && !report_.stopped()) step();
    }

    // Fill the rows of the other jobs with their first reads, then send the
    // later reads of every set together
    knobs_.first_reads_only = true;
    for (int job = 2; job < kJobs; job++) start_set(job, true, 7);
    while (!report_.stopped()) {
      bool left = !bursts_.empty() || offering_;
      for (int job = 2; job < kJobs; job++) left = left || jobs_[job].issued == 0;
      if (!left) break;
      step();
    }
    knobs_.first_reads_only = false;
    knobs_.pick = pick;
    while (!report_.stopped()) {
      bool left = false;
      for (int job = 2; job < kJobs; job++) left = left || jobs_[job].issued < 7;
      if (!left) break;
      step(false);
    }
    window_.clear();
    measuring_ = true;
    uint64_t rows_before = stats_.rows;
    uint64_t start = now_;
    int lowest = kWindow;
    uint64_t taken = 0;
    while (!report_.stopped()) {
      size_t backlog = 0;
      for (auto& burst : bursts_) backlog += burst.length - burst.sent;
      if (backlog < 64) break;
      step();
      if (window_.size() > kWindow) window_.pop_front();
      if (window_.size() == kWindow) {
        int count = int(std::count(window_.begin(), window_.end(), true));
        lowest = std::min(lowest, count);
      }
      taken += window_.back();
    }
    measuring_ = false;
    uint64_t cycles = now_ - start;
    report_.note("%s: %llu beats in %llu cycles (%.3f per cycle), fewest in 16 cycles %d "
                 "(target %d), loader read %llu rows",
                 name, ull(taken), ull(cycles), double(taken) / double(cycles), lowest,
                 kWindowTarget, ull(stats_.rows - rows_before));
    if (lowest < kWindowTarget) report_.fail("%s: %d beats in 16 cycles", name, lowest);
    if (stats_.rows == rows_before) report_.fail("%s: the loader read nothing", name);
    knobs_.requeue = false;
    for (auto& job : jobs_) {
      if (job.state == JobState::kWaitQueue) job.state = JobState::kIdle;
    }
    drain();
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  bool rate = false;
  bool fence = false;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (std::string(argv[i]) == "rate") {
      rate = true;
      continue;
    }
    if (std::string(argv[i]) == "fence") {
      fence = true;
      continue;
    }
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      cycles = strtoull(argv[i], nullptr, 0);
    }
  }
  Bench bench(seed, argc, argv);
  int status = rate ? bench.run_rate() : fence ? bench.run_fence() : bench.run_traffic(cycles);
  printf("rr_sense%s seed %llu: %s\n", rate ? " rate" : fence ? " fence" : "",
         (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
