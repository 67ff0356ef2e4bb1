// Sequencer unit test

#include <algorithm>
#include <climits>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vbza_rr_seq_unit.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kJobs = 16;
constexpr int kPages = 4;
constexpr int kSteps = 16;
constexpr int kHistEntries = 256;
constexpr int kDies = 4;

enum Status { kRetryOk = 0, kSoftOk = 1, kUncorrectable = 2, kReadFail = 3 };
const char* const kStatusNames[] = {"RETRY_OK", "SOFT_OK", "UNCORRECTABLE", "READ_FAIL"};

// Register values that a request copies
struct Params {
  int retry_steps = 16;
  int retry_max = 15;
  int soft_reads = 7;
  int hard_mag = 8;
  int offset = 1;
  int hard_iter = 10;
  int soft_iter = 20;
  int delta[kPages][3];
  int llr[kPages][8];
};

struct EndRecord {
  int status = 0;
  int reads = 0;
  int step = 0;
  int iter = 0;
};

struct Job {
  enum Phase { kFree, kIssue, kRead, kDecode, kEnded, kWaitFree };
  Phase phase = kFree;
  uint16_t host_tag = 0;
  uint64_t addr = 0;
  int page = 0;
  int hist_index = 0;
  bool no_soft = false;
  bool no_hist = false;
  int soft_reads = 0;
  int delta[3] = {0, 0, 0};
  uint64_t llr_row = 0;
  int hard_mag = 0;
  int offset = 0;
  int hard_iter = 0;
  int soft_iter = 0;
  std::vector<int> steps;
  int hard_issued = 0;
  bool soft = false;
  int soft_issued = 0;
  int set_size = 0;
  int set_answered = 0;
  bool set_fail = false;
  int cur_step = 0;
  int best = 0;
  int best_synd = INT_MAX;
  int last_iter = 0;
  int reads = 0;
  uint64_t eligible = 0;
  uint64_t end_due_cycle = 0;
  EndRecord expect;
};

struct Answer {
  uint64_t due;
  int job;
};

struct SetEvent {
  int job;
  bool fail;
};

int shift_of(int read, const int delta[3]) {
  if (read == 0) return 0;
  int index = (read - 1) / 2;
  return (read % 2 == 1) ? delta[index] : -delta[index];
}

uint32_t shift_word(uint32_t word, int shift) {
  uint32_t out = 0;
  for (int lane = 0; lane < 4; lane++) {
    int value = int8_t(word >> (8 * lane)) + shift;
    value = std::min(127, std::max(-128, value));
    out |= uint32_t(uint8_t(value)) << (8 * lane);
  }
  return out;
}

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_rr_seq_unit>(context_.get());
    report_.test = "rr_seq";
    report_.seed = seed;

    // Give the asynchronous reset an edge to act on
    dut_->rst_n = 1;
    dut_->clk = 1;
    dut_->eval();
    for (int page = 0; page < kPages; page++) {
      for (int step = 0; step < kSteps; step++) {
        uint32_t word = 0;
        int value = step == 0 ? 0 : (step % 2 ? -4 * ((step + 1) / 2) : 4 * (step / 2));
        for (int lane = 0; lane < 4; lane++) word |= uint32_t(uint8_t(value)) << (8 * lane);
        table_[page][step].push_back({0, word});
      }
      for (int k = 0; k < 3; k++) params_.delta[page][k] = 4 * (k + 1);
      const int llr[8] = {12, 7, 4, 1, -1, -4, -7, -12};
      for (int n = 0; n < 8; n++) params_.llr[page][n] = llr[n];
    }
  }

  int run(uint64_t cycles) {
    report_.note("%llu cycles", (unsigned long long)cycles);
    reset(3);
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n % 20000 == 10000 && n + 2000 < cycles) {
        report_.note("reset in mid-traffic with %d jobs in use", jobs_in_use());
        reset(1 + rng_() % 3);
      }
      if (n % 20000 == 0) stir_mode();
      step();
      if (n % 50000 == 0) report_.note("%ld requests, %ld commands, %ld ends", requests_, commands_, ends_total());
    }

    // Drain every job
    draining_ = true;
    report_.note("draining %d jobs", jobs_in_use());
    for (int n = 0; n < 200000 && (jobs_in_use() != 0 || pending_take_) && !report_.stopped(); n++) step();
    if (jobs_in_use() != 0) report_.fail("%d jobs still in use after the drain", jobs_in_use());

    summary();
#if VM_COVERAGE
    context_->coveragep()->write();
#endif
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_rr_seq_unit> dut_;
  bza::Reporter report_;
  uint64_t cycle_ = 0;
  bool draining_ = false;
  bool first_request_ = false;
  bool first_offered_ = false;

  // Traffic mode
  int request_percent_ = 50;
  int ready_percent_ = 75;
  int fail_per_mille_ = 20;
  int hard_ok_percent_ = 20;
  int soft_ok_percent_ = 50;
  int synd_range_ = 4;
  int latency_max_ = 60;
  int decode_max_ = 40;
  bool quiet_csr_ = false;

  // Register and table models
  Params params_;
  bool enable_ = true;
  int enable_off_ = 0;
  int fl_delay_ = 0;
  bool fl_seen_ = false;
  std::vector<std::pair<uint64_t, uint32_t>> table_[kPages][kSteps];
  int hist_[kHistEntries] = {};

  // Jobs and the flash, sense, decoder and output stand-ins
  Job jobs_[kJobs];
  bool req_valid_ = false;
  int req_die_ = 0;
  int req_page_ = 0;
  int req_flags_ = 0;
  uint16_t req_tag_ = 0;
  uint64_t req_addr_ = 0;
  bool pending_take_ = false;
  bool taken_hit_ = false;
  Job taken_;
  std::vector<Answer> answers_;
  std::deque<SetEvent> sets_;
  std::deque<std::pair<int, uint64_t>> dq_due_;
  std::deque<int> decode_queue_;
  int decoding_ = -1;
  uint64_t decode_done_ = 0;
  std::deque<int> success_order_;
  std::deque<std::pair<int, int>> hist_due_;
  std::deque<std::pair<int, uint64_t>> free_queue_;

  // Statistics
  long requests_ = 0;
  long commands_ = 0;
  long soft_commands_ = 0;
  long saturated_ = 0;
  long hist_hits_ = 0;
  long hist_updates_ = 0;
  long ends_[4] = {0, 0, 0, 0};
  long no_read_ends_ = 0;
  long table_races_ = 0;
  long resets_ = 0;
  long verdict_ties_ = 0;
  long max_in_use_ = 0;
  long first_takes_ = 0;

  long ends_total() const { return ends_[0] + ends_[1] + ends_[2] + ends_[3]; }

  int jobs_in_use() const {
    int count = 0;
    for (const Job& job : jobs_) count += job.phase != Job::kFree;
    return count;
  }

  int rand_int(int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); }
  bool chance(int per_mille) { return int(rng_() % 1000) < per_mille; }

  // Change the traffic mode
  void stir_mode() {
    request_percent_ = rand_int(5, 100);
    ready_percent_ = rand_int(20, 100);
    fail_per_mille_ = rand_int(0, 60);
    hard_ok_percent_ = rand_int(0, 40);
    soft_ok_percent_ = rand_int(10, 90);
    synd_range_ = rand_int(0, 8);
    latency_max_ = rand_int(1, 120);
    decode_max_ = rand_int(0, 60);
    quiet_csr_ = chance(300);
    report_.note("mode: requests %d%%, command ready %d%%, read failures %d/1000, hard ok %d%%, soft ok %d%%",
                 request_percent_, ready_percent_, fail_per_mille_, hard_ok_percent_, soft_ok_percent_);
  }

  uint32_t table_now(int page, int step) const { return table_[page][step].back().second; }

  // Values an entry held from cycle `from` up to now
  std::vector<uint32_t> table_since(int page, int step, uint64_t from) const {
    std::vector<uint32_t> values;
    const auto& log = table_[page][step];
    for (size_t i = 0; i < log.size(); i++) {
      bool last = i + 1 == log.size();
      if (last || log[i + 1].first > from) values.push_back(log[i].second);
    }
    return values;
  }

  void reset(int cycles) {
    resets_++;
    for (Job& job : jobs_) job = Job();
    answers_.clear();
    sets_.clear();
    dq_due_.clear();
    decode_queue_.clear();
    decoding_ = -1;
    success_order_.clear();
    hist_due_.clear();
    free_queue_.clear();
    pending_take_ = false;
    req_valid_ = false;
    std::fill(std::begin(hist_), std::end(hist_), 0);
    fl_seen_ = false;
    fl_delay_ = chance(500) ? 0 : rand_int(1, 30);
    first_request_ = fl_delay_ == 0;
    dut_->rst_n = 0;
    dut_->fl_seen = 0;
    dut_->cmd_ready = 0;
    clear_pulses();
    dut_->eval();
    for (int n = 0; n < cycles; n++) {
      drive_csr();
      dut_->clk = 0;
      dut_->eval();
      if (dut_->req_ready || dut_->cmd_valid || dut_->seq_issue_valid || dut_->seq_dq_valid ||
          dut_->seq_hist_valid || dut_->seq_end_valid || dut_->job_start_valid || dut_->job_ev_request ||
          dut_->job_in_use_count != 0)
        report_.fail("valid, ready or event high in reset");
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
    }
    dut_->rst_n = 1;
  }

  void clear_pulses() {
    dut_->req_valid = 0;
    dut_->sns_set_valid = 0;
    dut_->dec_verdict_valid = 0;
    dut_->out_free_valid = 0;
    dut_->csr_hist_write = 0;
    dut_->csr_hist_clear = 0;
  }

  static void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
    for (int bit = 0; bit < width; bit++) {
      int at = lsb + bit;
      uint32_t mask = 1u << (at % 32);
      if ((value >> bit) & 1) {
        words[at / 32] |= mask;
      } else {
        words[at / 32] &= ~mask;
      }
    }
  }

  uint64_t llr_row(int page) const {
    uint64_t row = 0;
    for (int n = 0; n < 8; n++) row |= uint64_t(params_.llr[page][n] & 0x1f) << (5 * n);
    return row;
  }

  void drive_csr() {
    dut_->csr_enable = enable_;
    dut_->csr_retry_steps = params_.retry_steps;
    dut_->csr_retry_max = params_.retry_max;
    dut_->csr_soft_reads = params_.soft_reads;
    dut_->csr_hard_mag = params_.hard_mag;
    dut_->csr_offset = params_.offset;
    dut_->csr_hard_iter = params_.hard_iter;
    dut_->csr_soft_iter = params_.soft_iter;
    uint32_t deltas[3] = {0, 0, 0};
    uint32_t llr[5] = {0, 0, 0, 0, 0};
    for (int page = 0; page < kPages; page++) {
      for (int k = 0; k < 3; k++) put_bits(deltas, 21 * page + 7 * k, 7, params_.delta[page][k]);
      put_bits(llr, 40 * page, 40, llr_row(page));
    }
    for (int w = 0; w < 3; w++) dut_->csr_deltas[w] = deltas[w];
    for (int w = 0; w < 5; w++) dut_->csr_llr[w] = llr[w];
  }

  // Firmware writes
  void firmware() {
    if (chance(20)) {
      int page = rand_int(0, kPages - 1);
      int step = rand_int(0, kSteps - 1);
      uint32_t word = 0;
      for (int lane = 0; lane < 4; lane++) {
        int value = chance(200) ? (chance(500) ? 127 : -128) : rand_int(-128, 127);
        word |= uint32_t(uint8_t(value)) << (8 * lane);
      }
      table_[page][step].push_back({cycle_, word});
    }
    if (!quiet_csr_ && chance(5)) {
      switch (rand_int(0, 7)) {
        case 0: params_.retry_steps = chance(50) ? 1 : rand_int(2, 16); break;
        case 1: params_.retry_max = chance(50) ? 0 : rand_int(1, 15); break;
        case 2: params_.soft_reads = std::vector<int>{0, 3, 5, 7}[rand_int(0, 3)]; break;
        case 3:
          for (int k = 0; k < 3; k++) params_.delta[rand_int(0, 3)][k] = rand_int(0, 127);
          break;
        case 4:
          for (int n = 0; n < 8; n++) params_.llr[rand_int(0, 3)][n] = rand_int(-15, 15);
          break;
        case 5: params_.hard_mag = rand_int(1, 15); params_.offset = rand_int(0, 3); break;
        case 6: params_.hard_iter = rand_int(1, 31); params_.soft_iter = rand_int(1, 31); break;
        default:
          if (enable_off_ == 0 && chance(100)) enable_off_ = rand_int(10, 300);
          break;
      }
    }
    if (enable_off_ > 0) enable_off_--;
    enable_ = enable_off_ == 0;

    // History access
    int index = chance(900) ? rand_int(0, 4 * kDies - 1) : rand_int(0, kHistEntries - 1);
    dut_->csr_hist_index = index;
    dut_->csr_hist_write = chance(15);
    dut_->csr_hist_wdata = rand_int(0, 15);
    dut_->csr_hist_clear = chance(1);
  }

  void drive() {
    clear_pulses();
    firmware();
    drive_csr();
    if (fl_delay_ > 0) {
      fl_delay_--;
    } else {
      fl_seen_ = true;
    }
    dut_->fl_seen = fl_seen_;

    // Request source
    // Half of the resets end with the flash idle and a request waiting, so
    // the first cycle after reset takes it.
    bool first = first_request_;
    first_request_ = false;
    if (!req_valid_ && !draining_ && (first || int(rng_() % 100) < request_percent_)) {
      req_valid_ = true;
      req_die_ = rand_int(0, kDies - 1);
      req_page_ = rand_int(0, kPages - 1);
      req_flags_ = chance(150) ? rand_int(1, 3) : 0;
      req_tag_ = uint16_t(rng_());
      req_addr_ = rng_() & ((uint64_t(1) << 48) - 1);
    }
    if (first && req_valid_ && enable_) first_offered_ = true;
    dut_->req_valid = req_valid_;
    dut_->req_die = req_die_;
    dut_->req_page = req_page_;
    dut_->req_flags = req_flags_;
    dut_->req_host_tag = req_tag_;
    dut_->req_addr = req_addr_;

    dut_->cmd_ready = int(rng_() % 100) < ready_percent_;

    // Sense set completions
    if (!sets_.empty() && chance(700)) {
      dut_->sns_set_valid = 1;
      dut_->sns_set_job = sets_.front().job;
      dut_->sns_set_fail = sets_.front().fail;
    }

    // Decoder
    if (decoding_ < 0 && !decode_queue_.empty()) {
      decoding_ = decode_queue_.front();
      decode_queue_.pop_front();
      decode_done_ = cycle_ + rand_int(0, decode_max_);
    }
    if (decoding_ >= 0) {
      dut_->ld_param_job = decoding_;
    } else {
      dut_->ld_param_job = rand_int(0, kJobs - 1);
    }
    if (decoding_ >= 0 && cycle_ >= decode_done_) {
      const Job& job = jobs_[decoding_];
      bool success = int(rng_() % 100) < (job.soft ? soft_ok_percent_ : hard_ok_percent_);
      int limit = job.soft ? job.soft_iter : job.hard_iter;
      dut_->dec_verdict_valid = 1;
      dut_->dec_verdict_job = decoding_;
      dut_->dec_verdict_success = success;
      dut_->dec_verdict_iter = success ? rand_int(1, limit) : limit;
      dut_->dec_verdict_synd = success ? 0 : (chance(30) ? rand_int(0, 1024) : rand_int(0, synd_range_));
    }

    // Output unit
    if (!free_queue_.empty() && cycle_ >= free_queue_.front().second) {
      dut_->out_free_valid = 1;
      dut_->out_free_job = free_queue_.front().first;
      dut_->out_tag_job = free_queue_.front().first;
    } else {
      dut_->out_tag_job = rand_int(0, kJobs - 1);
    }
  }

  // One clock cycle
  void step() {
    report_.cycle = cycle_;
    drive();
    dut_->clk = 0;
    dut_->eval();
    dut_->csr_tbl_offsets = table_now(dut_->seq_tbl_page, dut_->seq_tbl_step);
    dut_->eval();
    check_and_update();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }

  void check_and_update() {
    Vbza_rr_seq_unit& d = *dut_;

    // Intake
    int free_jobs = 0;
    for (const Job& job : jobs_) free_jobs += job.phase == Job::kFree;
    if (pending_take_) free_jobs--;
    int in_use = kJobs - free_jobs;
    max_in_use_ = std::max<long>(max_in_use_, in_use);
    bool ready_due = free_jobs > 0 && enable_ && fl_seen_;
    if (d.req_ready != ready_due)
      report_.fail("request ready %d, expected %d (%d jobs free, enable %d, flash seen %d)", d.req_ready,
                   ready_due, free_jobs, enable_, fl_seen_);
    if (d.job_in_use_count != in_use) report_.fail("in-use count %d, expected %d", d.job_in_use_count, in_use);
    bool take = d.req_valid && d.req_ready;
    if (d.job_ev_request != pending_take_ || d.job_ev_hist_hit != (pending_take_ && taken_hit_))
      report_.fail("request event %d and history hit %d, expected %d and %d", d.job_ev_request, d.job_ev_hist_hit,
                   pending_take_, pending_take_ && taken_hit_);

    // Start of the job taken in the last cycle
    if (d.job_start_valid != pending_take_) report_.fail("job start %d, expected %d", d.job_start_valid, pending_take_);
    if (d.job_start_valid && pending_take_) start_job(d.job_start_id);
    pending_take_ = false;

    if (first_offered_) {
      first_offered_ = false;
      if (!take) report_.fail("request in the first cycle after reset not taken");
      first_takes_++;
    }
    if (take) take_request();

    // Firmware reads of the history
    if (d.hist_cpu_rdata != hist_[d.csr_hist_index])
      report_.fail("history entry %d reads %d, expected %d", d.csr_hist_index, d.hist_cpu_rdata,
                   hist_[d.csr_hist_index]);

    // Parameters of the job being decoded and the host tag port
    check_ports();

    // Commands
    bool handshake = d.cmd_valid && d.cmd_ready;
    if (d.seq_issue_valid != handshake) report_.fail("issue pulse %d with handshake %d", d.seq_issue_valid, handshake);
    if (d.cmd_valid && !fl_seen_) report_.fail("command offered before the flash was seen idle");
    if (handshake) take_command();

    // Flash answers
    for (size_t i = 0; i < answers_.size();) {
      if (answers_[i].due <= cycle_) {
        answer(answers_[i].job);
        answers_[i] = answers_.back();
        answers_.pop_back();
      } else {
        i++;
      }
    }

    // Set completions given this cycle
    if (d.sns_set_valid) {
      SetEvent event = sets_.front();
      sets_.pop_front();
      Job& job = jobs_[event.job];
      if (event.fail) {
        due_end(event.job, kReadFail, job.best);
      } else {
        job.phase = Job::kDecode;
        dq_due_.push_back({event.job, cycle_});
      }
    }

    // Decode queue
    if (d.seq_dq_valid) {
      if (dq_due_.empty() || dq_due_.front().first != d.seq_dq_job) {
        report_.fail("job %d queued for decoding unexpectedly", d.seq_dq_job);
      } else {
        dq_due_.pop_front();
        if (d.seq_dq_soft != jobs_[d.seq_dq_job].soft)
          report_.fail("job %d queued with soft %d", d.seq_dq_job, d.seq_dq_soft);
        decode_queue_.push_back(d.seq_dq_job);
      }
    }

    // Verdict given this cycle
    if (d.dec_verdict_valid) {
      take_verdict(d.dec_verdict_job, d.dec_verdict_success, d.dec_verdict_iter, d.dec_verdict_synd);
      decoding_ = -1;
    }

    // History update
    bool cpu_write = d.csr_hist_write;
    if (d.seq_hist_valid) {
      if (hist_due_.empty()) {
        report_.fail("history update of entry %d with none due", d.seq_hist_index);
      } else {
        auto due = hist_due_.front();
        hist_due_.pop_front();
        if (d.seq_hist_index != due.first || d.seq_hist_step != due.second)
          report_.fail("history update of entry %d step %d, expected entry %d step %d", d.seq_hist_index,
                       d.seq_hist_step, due.first, due.second);
        hist_updates_++;
      }
    }

    // End records
    if (d.seq_end_valid) take_end();
    for (int index = 0; index < kJobs; index++) {
      const Job& job = jobs_[index];
      if (job.phase == Job::kEnded && cycle_ > job.end_due_cycle + 40)
        report_.fail("job %d end record overdue since cycle %llu", index, (unsigned long long)job.end_due_cycle);
    }
    if (!dq_due_.empty() && cycle_ > dq_due_.front().second + 8)
      report_.fail("job %d not queued for decoding since cycle %llu", dq_due_.front().first,
                   (unsigned long long)dq_due_.front().second);

    // Free a job whose result left
    if (d.out_free_valid) {
      int index = d.out_free_job;
      free_queue_.pop_front();
      if (jobs_[index].phase != Job::kWaitFree) report_.fail("job %d freed before its end", index);
      jobs_[index] = Job();
    }

    // History table at the clock edge
    if (d.csr_hist_clear) {
      std::fill(std::begin(hist_), std::end(hist_), 0);
    } else {
      if (d.seq_hist_valid && !(cpu_write && d.csr_hist_index == d.seq_hist_index))
        hist_[d.seq_hist_index] = d.seq_hist_step;
      if (cpu_write) hist_[d.csr_hist_index] = d.csr_hist_wdata;
    }
  }

  void take_request() {
    requests_++;
    req_valid_ = false;
    Job job;
    job.host_tag = req_tag_;
    job.addr = req_addr_;
    job.page = req_page_;
    job.hist_index = 4 * req_die_ + req_page_;
    job.no_soft = req_flags_ & 1;
    job.no_hist = req_flags_ & 2;
    job.soft_reads = job.no_soft ? 0 : params_.soft_reads;
    for (int k = 0; k < 3; k++) job.delta[k] = params_.delta[req_page_][k];
    job.llr_row = llr_row(req_page_);
    job.hard_mag = params_.hard_mag;
    job.offset = params_.offset;
    job.hard_iter = params_.hard_iter;
    job.soft_iter = params_.soft_iter;

    // The walk: the history step first when usable, then steps 1 up
    int entry = hist_[job.hist_index];
    bool usable = entry != 0 && entry < params_.retry_steps;
    std::vector<int> order;
    if (usable) order.push_back(entry);
    for (int step = 1; step < params_.retry_steps; step++) {
      if (!(usable && step == entry)) order.push_back(step);
    }
    for (int n = 0; n < params_.retry_max && n < int(order.size()); n++) job.steps.push_back(order[n]);

    taken_hit_ = usable && params_.retry_max >= 1;
    hist_hits_ += taken_hit_;
    taken_ = job;
    pending_take_ = true;
  }

  void start_job(int index) {
    Job& job = jobs_[index];
    if (job.phase != Job::kFree) {
      report_.fail("job %d started while in use", index);
      return;
    }
    job = taken_;
    job.eligible = cycle_;
    if (!job.steps.empty()) {
      job.phase = Job::kIssue;
    } else if (job.soft_reads > 0) {
      job.soft = true;
      job.phase = Job::kIssue;
    } else {
      no_read_ends_++;
      due_end(index, kUncorrectable, 0);
    }
  }

  void check_ports() {
    Vbza_rr_seq_unit& d = *dut_;
    if (decoding_ >= 0) {
      const Job& job = jobs_[decoding_];
      if (d.job_ld_llr_row != job.llr_row || d.job_ld_hard_mag != job.hard_mag || d.job_ld_offset != job.offset ||
          d.job_ld_hard_iter != job.hard_iter || d.job_ld_soft_iter != job.soft_iter)
        report_.fail("decode parameters of job %d differ from its request", decoding_);
    }
    const Job& out = jobs_[d.out_tag_job];
    if (out.phase != Job::kFree && d.job_out_host_tag != out.host_tag)
      report_.fail("host tag of job %d is %04x, expected %04x", d.out_tag_job, d.job_out_host_tag, out.host_tag);
  }

  void take_command() {
    Vbza_rr_seq_unit& d = *dut_;
    commands_++;
    int index = d.cmd_tag >> 3;
    int read = d.cmd_tag & 7;
    Job& job = jobs_[index];
    if (d.seq_issue_tag != d.cmd_tag) report_.fail("issue tag %02x, command tag %02x", d.seq_issue_tag, d.cmd_tag);
    if (job.phase != Job::kIssue) {
      report_.fail("command %02x for job %d, which has none to issue (phase %d)", d.cmd_tag, index, job.phase);
      return;
    }
    if (d.cmd_addr != job.addr || d.cmd_page != job.page)
      report_.fail("command of job %d carries address %012llx page %d", index, (unsigned long long)d.cmd_addr,
                   d.cmd_page);
    uint32_t offsets = d.cmd_offsets;
    job.reads++;
    if (!job.soft) {
      int step = job.steps[job.hard_issued];
      if (read != 0 || d.seq_issue_soft || !d.seq_issue_first || d.seq_issue_set_reads != 1)
        report_.fail("hard command of job %d with read %d soft %d first %d set %d", index, read, d.seq_issue_soft,
                     d.seq_issue_first, d.seq_issue_set_reads);
      auto values = table_since(job.page, step, job.eligible);
      if (std::find(values.begin(), values.end(), offsets) == values.end())
        report_.fail("job %d read %d at step %d has offsets %08x, expected %08x", index, job.hard_issued, step,
                     offsets, table_now(job.page, step));
      if (values.size() > 1) table_races_++;
      job.cur_step = step;
      job.hard_issued++;
      job.set_size = 1;
      job.set_answered = 0;
      job.set_fail = false;
      job.phase = Job::kRead;
    } else {
      soft_commands_++;
      if (read != job.soft_issued || !d.seq_issue_soft || d.seq_issue_first != (read == 0) ||
          d.seq_issue_set_reads != job.soft_reads)
        report_.fail("soft command of job %d with read %d (expected %d) soft %d first %d set %d", index, read,
                     job.soft_issued, d.seq_issue_soft, d.seq_issue_first, d.seq_issue_set_reads);
      int shift = shift_of(job.soft_issued, job.delta);
      bool found = false;
      for (uint32_t value : table_since(job.page, job.best, job.eligible)) {
        if (shift_word(value, shift) == offsets) found = true;
        for (int lane = 0; lane < 4; lane++) {
          int sum = int8_t(value >> (8 * lane)) + shift;
          if (sum > 127 || sum < -128) {
            saturated_++;
            break;
          }
        }
      }
      if (!found)
        report_.fail("job %d soft read %d at step %d has offsets %08x, expected %08x", index, job.soft_issued,
                     job.best, offsets, shift_word(table_now(job.page, job.best), shift));
      if (job.soft_issued == 0) {
        job.set_size = job.soft_reads;
        job.set_answered = 0;
        job.set_fail = false;
      }
      job.soft_issued++;
      if (job.soft_issued == job.soft_reads) job.phase = Job::kRead;
    }
    answers_.push_back({cycle_ + 1 + rand_int(0, latency_max_), index});
  }

  void answer(int index) {
    Job& job = jobs_[index];
    job.set_answered++;
    if (chance(fail_per_mille_)) job.set_fail = true;
    if (job.set_answered == job.set_size) {
      if (job.phase != Job::kRead) report_.fail("set of job %d answered before it was issued", index);
      sets_.push_back({index, job.set_fail});
    }
  }

  void take_verdict(int index, bool success, int iter, int synd) {
    Job& job = jobs_[index];
    if (job.phase != Job::kDecode) {
      report_.fail("verdict for job %d, which is not decoding", index);
      return;
    }
    job.last_iter = iter;
    if (success) {
      int step = job.soft ? job.best : job.cur_step;
      if (!job.no_hist) hist_due_.push_back({job.hist_index, step});
      success_order_.push_back(index);
      due_end(index, job.soft ? kSoftOk : kRetryOk, step);
      return;
    }
    if (job.soft) {
      due_end(index, kUncorrectable, job.best);
      return;
    }
    if (synd == job.best_synd) verdict_ties_++;
    if (synd < job.best_synd) {
      job.best_synd = synd;
      job.best = job.cur_step;
    }
    job.eligible = cycle_;
    if (job.hard_issued < int(job.steps.size())) {
      job.phase = Job::kIssue;
    } else if (job.soft_reads > 0) {
      job.soft = true;
      job.phase = Job::kIssue;
    } else {
      due_end(index, kUncorrectable, job.best);
    }
  }

  void due_end(int index, int status, int step) {
    Job& job = jobs_[index];
    job.phase = Job::kEnded;
    job.end_due_cycle = cycle_;
    job.expect.status = status;
    job.expect.step = step;
    job.expect.reads = job.reads;
    job.expect.iter = job.last_iter;
  }

  void take_end() {
    Vbza_rr_seq_unit& d = *dut_;
    int index = d.seq_end_job;
    Job& job = jobs_[index];
    if (job.phase != Job::kEnded) {
      report_.fail("end record of job %d, which has not ended (phase %d)", index, job.phase);
      return;
    }
    const EndRecord& e = job.expect;
    if (d.seq_end_status != e.status || d.seq_end_reads != e.reads || d.seq_end_step != e.step ||
        d.seq_end_iter != e.iter)
      report_.fail("job %d ended %s reads %d step %d iterations %d, expected %s reads %d step %d iterations %d",
                   index, kStatusNames[d.seq_end_status], d.seq_end_reads, d.seq_end_step, d.seq_end_iter,
                   kStatusNames[e.status], e.reads, e.step, e.iter);
    if (e.status == kRetryOk || e.status == kSoftOk) {
      if (success_order_.empty() || success_order_.front() != index)
        report_.fail("success of job %d out of verdict order", index);
      if (!success_order_.empty()) success_order_.pop_front();
    }
    ends_[e.status]++;
    job.phase = Job::kWaitFree;
    free_queue_.push_back({index, cycle_ + 1 + rand_int(0, 30)});
  }

  void summary() {
    report_.note("%ld requests, %ld commands (%ld soft, %ld with a saturated lane), %ld history hits, %ld history "
                 "updates, %ld resets, up to %ld jobs in use",
                 requests_, commands_, soft_commands_, saturated_, hist_hits_, hist_updates_, resets_, max_in_use_);
    report_.note("ends: %ld RETRY_OK, %ld SOFT_OK, %ld UNCORRECTABLE (%ld without a read), %ld READ_FAIL", ends_[0],
                 ends_[1], ends_[2], no_read_ends_, ends_[3]);
    report_.note("%ld commands read while their table entry changed, %ld syndrome ties, %ld requests taken in the "
                 "first cycle after reset",
                 table_races_, verdict_ties_, first_takes_);

    // The run must reach the cases it is meant to check
    if (requests_ < 500) report_.fail("too few requests: %ld", requests_);
    for (int status = 0; status < 4; status++)
      if (ends_[status] < 20) report_.fail("too few %s ends: %ld", kStatusNames[status], ends_[status]);
    if (hist_hits_ < 20) report_.fail("too few history hits: %ld", hist_hits_);
    if (saturated_ < 20) report_.fail("too few saturated soft offsets: %ld", saturated_);
    if (no_read_ends_ < 5) report_.fail("too few jobs without a read: %ld", no_read_ends_);
    if (verdict_ties_ < 20) report_.fail("too few syndrome ties: %ld", verdict_ties_);
    if (max_in_use_ < kJobs) report_.fail("the job table never filled");
    if (first_takes_ < 1) report_.fail("no request in the first cycle after reset");
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = argc > 1 ? strtoull(argv[1], nullptr, 0) : 1;
  uint64_t cycles = argc > 2 ? strtoull(argv[2], nullptr, 0) : 200000;
  Bench bench(seed, argc, argv);
  int status = bench.run(cycles);
  printf("rr_seq: seed %llu %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
