// LDPC decoder unit test

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "Vbza_rr_ldpc.h"
#include "Vbza_rr_ldpc___024root.h"
#include "ldpc_ref.h"
#include "rr_code_table.h"
#include "verilated.h"

namespace {

using bza::rr::Bits;
using bza::rr::DecodeResult;
using bza::rr::Llrs;

constexpr int kBeats = 72;
constexpr int kUserBeats = 64;
constexpr int kBeatBits = 128;
constexpr int kJobs = 16;
constexpr int kIterTarget = 480;
constexpr int kGapTarget = 64;
constexpr int kTimeout = 40000;

// Test modes
enum class Mode { kHard, kSoft, kClean, kHeavy, kMixed };

// The code the decoder was built with, from the table beside its include
const bza::rr::Code& test_code() {
  static bza::rr::Code code;
  static bool built = false;
  if (!built) {
    code.z = RR_CODE_Z;
    code.columns = RR_CODE_COLS;
    code.info_columns = RR_CODE_INFO_COLS;
    code.layers.assign(RR_CODE_LAYERS, {});
    for (const rr_code_entry& row : rr_code_table) {
      code.layers.at(row.layer).push_back(bza::rr::Entry{row.column, row.shift});
    }
    built = true;
  }
  return code;
}

struct Job {
  int id = 0;
  Bits word;
  Llrs llrs;
  int offset = 1;
  int limit = 10;
  DecodeResult expect;
};

// A stored word: its limit, OFFSET, HARD_MAG, information bits and the bits
// flipped in the read
struct StoredCase {
  int limit = 1;
  int offset = 0;
  int mag = 1;
  std::string info_hex;
  std::vector<int> errors;
};

bool read_cases(const std::string& path, std::vector<StoredCase>& cases) {
  std::ifstream in(path);
  if (!in) return false;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    StoredCase c;
    std::string errors;
    fields >> c.limit >> c.offset >> c.mag >> c.info_hex >> errors;
    std::istringstream list(errors);
    std::string item;
    while (std::getline(list, item, ',')) c.errors.push_back(std::stoi(item));
    cases.push_back(c);
  }
  return !cases.empty();
}

struct OutBank {
  int bank = 0;
  int job = 0;
  int next_read = 0;
  int received = 0;
  uint64_t from = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, Mode mode, int decodes, bool resets, bool hazards, std::vector<StoredCase> cases, int argc,
        char** argv)
      : seed_(seed),
        mode_(mode),
        decodes_(decodes),
        resets_(resets),
        hazards_(hazards),
        cases_(std::move(cases)),
        rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vbza_rr_ldpc>(context_.get());

    // Give the asynchronous reset an edge to act on
    top_->rst_n = 1;
    top_->clk = 0;
    top_->eval();
  }

  int run();

 private:
  // Stimulus
  Job make_job(int id);
  void drive_idle();
  void reset(int cycles);
  void tick();

  // Loader and output models
  void loader_step();
  void output_step();
  void check_verdict();
  void check_read();

  void fail(const char* what, int job) {
    if (errors_ < 20) {
      printf("FAIL cycle %llu job %d: %s\n", (unsigned long long)cycle_, job, what);
    }
    errors_++;
  }

  uint64_t seed_;
  Mode mode_;
  int decodes_;
  bool resets_;
  bool hazards_;
  std::vector<StoredCase> cases_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_rr_ldpc> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;

  // Jobs by start tag
  std::vector<Job> jobs_ = std::vector<Job>(kJobs);
  int next_id_ = 0;
  int finished_ = 0;
  int successes_ = 0;
  int miscorrected_ = 0;
  int dropped_ = 0;

  // Loader
  enum class Load { kIdle, kClaim, kWrite, kStart };
  Load load_ = Load::kIdle;
  int load_bank_ = 0;
  int load_beat_ = 0;
  int load_job_ = 0;

  // Output
  std::deque<OutBank> out_;
  std::deque<int> read_beats_;
  bool release_due_ = false;
  int release_bank_ = 0;

  // Measurements
  uint64_t start_cycle_ = 0;
  bool started_ = false;
  bool next_queued_ = false;
  uint64_t last_read_[33] = {};
  uint64_t verdict_read_ = 0;
  bool gap_open_ = false;
  int last_iter_ = 0;
  uint64_t iter_start_ = 0;
  int max_iter_cycles_ = 0;
  uint64_t iter_cycles_total_ = 0;
  int iter_count_ = 0;
  int max_gap_ = 0;
  int gaps_ = 0;
  int max_decode_iters_ = 0;
  uint64_t hazard_stalls_ = 0;
  uint64_t other_stalls_ = 0;
};

// Draw a codeword and its channel values
Job Bench::make_job(int id) {
  const bza::rr::Code& code = test_code();
  Job job;
  job.id = id;
  Bits info(code.user_bits());
  for (auto& b : info) b = rng_() & 1;

  // Replay a stored word
  if (!cases_.empty()) {
    const StoredCase& c = cases_[id % cases_.size()];
    for (size_t k = 0; k < info.size(); k++) {
      int digit = std::stoi(c.info_hex.substr(k / 4, 1), nullptr, 16);
      info[k] = (digit >> (k % 4)) & 1;
    }
    job.word = bza::rr::encode(code, info);
    Bits sensed = job.word;
    for (int j : c.errors) sensed.at(j) ^= 1;
    job.llrs = bza::rr::hard_llrs(sensed, c.mag);
    job.offset = c.offset;
    job.limit = c.limit;
    job.expect = bza::rr::decode(code, job.llrs, job.offset, job.limit);
    if (job.expect.success || job.expect.syndrome_weight != 0) {
      fail("the stored word no longer ends with bits flipped and no unsatisfied check", id);
    }
    return job;
  }

  job.word = bza::rr::encode(code, info);
  if (job.word.empty()) {
    fail("the reference encoder refused a word", id);
    job.word.assign(code.bits(), 0);
  }

  Mode mode = mode_;
  if (mode == Mode::kMixed) {
    mode = static_cast<Mode>(rng_() % 4);
  }
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  job.offset = (rng_() % 4 == 0) ? (int)(rng_() % 4) : 1;
  switch (mode) {
    case Mode::kHard:
    case Mode::kClean:
    case Mode::kHeavy: {
      double ber = mode == Mode::kClean ? 0.0 : mode == Mode::kHeavy ? 0.02 + 0.02 * uniform(rng_)
                                                                      : 0.002 + 0.006 * uniform(rng_);
      Bits sensed = job.word;
      for (auto& b : sensed) {
        if (uniform(rng_) < ber) b ^= 1;
      }
      int mag = (rng_() % 4 == 0) ? 1 + (int)(rng_() % 15) : 8;
      job.llrs = bza::rr::hard_llrs(sensed, mag);
      job.limit = mode == Mode::kHeavy ? 1 + (int)(rng_() % 12) : 10;
      break;
    }
    default: {
      // Sense seven reads around the center and map the counts
      std::normal_distribution<double> noise(0.0, 0.34 + 0.08 * uniform(rng_));
      const double step = 0.25;
      std::vector<uint8_t> counts(job.word.size());
      for (size_t j = 0; j < job.word.size(); j++) {
        double v = (job.word[j] ? -1.0 : 1.0) + noise(rng_);
        int n = 0;
        for (int r = -3; r <= 3; r++) {
          if (v < r * step) n++;
        }
        counts[j] = (uint8_t)n;
      }
      bza::rr::LlrRow row = {12, 7, 4, 1, -1, -4, -7, -12};
      if (rng_() % 3 == 0) {
        int a = 8 + (int)(rng_() % 8);
        int b = 3 + (int)(rng_() % 5);
        row = {(int8_t)a, (int8_t)b, 2, 0, 0, -2, (int8_t)-b, (int8_t)-a};
      }
      job.llrs = bza::rr::soft_llrs(counts, row);
      job.limit = 20;
      break;
    }
  }
  if (mode_ == Mode::kMixed && rng_() % 4 == 0) {
    job.limit = 1 + (int)(rng_() % 31);
  }
  job.expect = bza::rr::decode(code, job.llrs, job.offset, job.limit);
  return job;
}

void Bench::drive_idle() {
  top_->ld_claim_valid = 0;
  top_->ld_wr_valid = 0;
  top_->ld_start_valid = 0;
  top_->out_rd_valid = 0;
  top_->out_release_valid = 0;
}

void Bench::tick() {
  top_->clk = 0;
  context_->timeInc(1);
  top_->eval();
  top_->clk = 1;
  context_->timeInc(1);
  top_->eval();
  cycle_++;
}

void Bench::reset(int cycles) {
  drive_idle();

  // Give the asynchronous reset a falling edge before the first clock
  top_->rst_n = 0;
  top_->eval();
  for (int i = 0; i < cycles; i++) tick();
  top_->rst_n = 1;
  load_ = Load::kIdle;
  out_.clear();
  read_beats_.clear();
  release_due_ = false;
  started_ = false;
  next_queued_ = false;
  gap_open_ = false;
}

// Loader: claim a free bank, write its 72 beats, then start it
void Bench::loader_step() {
  top_->ld_claim_valid = 0;
  top_->ld_wr_valid = 0;
  switch (load_) {
    case Load::kIdle: {
      if (next_id_ >= decodes_) break;
      uint32_t free = top_->dec_bank_free;
      if (free == 0) break;
      load_bank_ = (free & 1) ? 0 : 1;
      if (free == 3 && (rng_() & 1)) load_bank_ = 1;
      load_job_ = next_id_ % kJobs;
      jobs_[load_job_] = make_job(next_id_);
      next_id_++;
      top_->ld_claim_valid = 1;
      top_->ld_claim_bank = load_bank_;
      load_ = Load::kWrite;
      load_beat_ = 0;
      break;
    }
    case Load::kWrite: {
      if (rng_() % 16 == 0) break;
      const Job& job = jobs_[load_job_];
      top_->ld_wr_valid = 1;
      top_->ld_wr_bank = load_bank_;
      top_->ld_wr_beat = load_beat_;
      for (int w = 0; w < 32; w++) {
        uint32_t word = 0;
        for (int k = 0; k < 4; k++) {
          int bit = load_beat_ * kBeatBits + w * 4 + k;
          word |= (uint32_t)(uint8_t)job.llrs[bit] << (8 * k);
        }
        top_->ld_wr_llr[w] = word;
      }
      for (int w = 0; w < 4; w++) {
        uint32_t word = 0;
        for (int k = 0; k < 32; k++) {
          if (job.llrs[load_beat_ * kBeatBits + w * 32 + k] < 0) word |= 1u << k;
        }
        top_->ld_wr_hard[w] = word;
      }
      if (++load_beat_ == kBeats) load_ = Load::kStart;
      break;
    }
    case Load::kStart:
      break;
    default:
      break;
  }
  if (load_ == Load::kStart && !top_->ld_wr_valid) {
    const Job& job = jobs_[load_job_];
    top_->ld_start_valid = 1;
    top_->ld_start_bank = load_bank_;
    top_->ld_start_job = load_job_;
    top_->ld_start_soft = 0;
    top_->ld_start_offset = job.offset;
    top_->ld_start_iter_limit = job.limit;
  } else {
    top_->ld_start_valid = 0;
  }
}

// Output: read the 64 user beats of a successful bank, then release it
void Bench::output_step() {
  top_->out_rd_valid = 0;
  top_->out_release_valid = 0;
  if (release_due_) {
    top_->out_release_valid = 1;
    top_->out_release_bank = release_bank_;
    release_due_ = false;
    out_.pop_front();
    return;
  }
  if (out_.empty()) return;
  OutBank& head = out_.front();
  if (cycle_ >= head.from && head.next_read < kUserBeats && rng_() % 4 != 0) {
    top_->out_rd_valid = 1;
    top_->out_rd_bank = head.bank;
    top_->out_rd_beat = head.next_read;
    read_beats_.push_back(head.next_read);
    head.next_read++;
  }
}

void Bench::check_read() {
  if (!top_->dec_rd_valid) return;
  if (out_.empty() || read_beats_.empty()) {
    fail("read data with no read outstanding", -1);
    return;
  }
  OutBank& head = out_.front();
  const Job& job = jobs_[head.job];
  int beat = read_beats_.front();
  read_beats_.pop_front();
  bool bits_ok = true;
  bool chan_ok = true;
  for (int k = 0; k < kBeatBits; k++) {
    int bit = beat * kBeatBits + k;
    int hard = (top_->dec_rd_hard[k / 32] >> (k % 32)) & 1;
    int chan = (top_->dec_rd_chan[k / 32] >> (k % 32)) & 1;
    if (hard != job.expect.bits[bit]) bits_ok = false;
    if (chan != (job.llrs[bit] < 0 ? 1 : 0)) chan_ok = false;
  }
  if (!bits_ok) fail("decoded bits differ from the reference decoder", job.id);
  if (!chan_ok) fail("channel hard decisions differ", job.id);
  if (++head.received == kUserBeats) {
    release_due_ = true;
    release_bank_ = head.bank;
  }
}

void Bench::check_verdict() {
  if (!top_->dec_verdict_valid) return;
  int tag = top_->dec_verdict_job;
  const Job& job = jobs_[tag];
  const DecodeResult& e = job.expect;
  bool success = top_->dec_verdict_success;
  int iters = top_->dec_verdict_iter;
  int synd = top_->dec_verdict_synd;
  if (success != e.success || iters != e.iterations || synd != e.syndrome_weight) {
    char text[160];
    snprintf(text, sizeof text, "verdict success %d iterations %d syndrome %d, reference %d %d %d", success,
             iters, synd, e.success, e.iterations, e.syndrome_weight);
    fail(text, job.id);
  }
  finished_++;
  max_decode_iters_ = std::max(max_decode_iters_, iters);
  if (success) {
    successes_++;
    if (e.bits != job.word) miscorrected_++;
    out_.push_back(OutBank{(int)top_->dec_verdict_bank, tag, 0, 0, cycle_ + 1});
  }

  // Open the gap to the next decode's first read
  verdict_read_ = last_read_[std::min(iters, 32)];
  gap_open_ = true;
  started_ = false;
}

int Bench::run() {
  reset(4);
  auto* root = top_->rootp;
  uint64_t idle_since = cycle_;
  int reset_at = resets_ ? 2 + (int)(rng_() % 5) : -1;

  while (finished_ + dropped_ < decodes_) {
    // Drive this cycle's requests
    loader_step();
    output_step();
    top_->clk = 0;
    top_->eval();

    // Note handshakes before the edge
    bool start = top_->ld_start_valid && top_->dec_start_ready;
    if (top_->ld_start_valid && gap_open_) next_queued_ = true;
    bool read = root->bza_rr_ldpc__DOT__post_rd_en;
    int p1_iter = root->bza_rr_ldpc__DOT__u_sched__DOT__p1_iter;

    // Count the cycles in which phase 1 could not issue
    if (root->bza_rr_ldpc__DOT__u_sched__DOT__run && !root->bza_rr_ldpc__DOT__u_sched__DOT__stopping && !read &&
        p1_iter <= (int)root->bza_rr_ldpc__DOT__u_sched__DOT__run_limit) {
      int col = (root->bza_rr_ldpc__DOT__u_sched__DOT__c1_entry >> 8) & 0xff;
      if ((root->bza_rr_ldpc__DOT__u_sched__DOT__pending[col / 32] >> (col % 32)) & 1) {
        hazard_stalls_++;
      } else {
        other_stalls_++;
      }
    }
    tick();

    // Measure iterations and gaps
    if (start) {
      load_ = Load::kIdle;
      start_cycle_ = cycle_;
      started_ = true;
      last_iter_ = 1;
      iter_start_ = cycle_;
      std::fill(std::begin(last_read_), std::end(last_read_), 0);
    }
    if (read && started_) {
      last_read_[std::min(p1_iter, 32)] = cycle_;
      if (gap_open_) {
        int gap = (int)(cycle_ - verdict_read_) - 1;
        if (next_queued_) {
          max_gap_ = std::max(max_gap_, gap);
          gaps_++;
        }
        gap_open_ = false;
        next_queued_ = false;
      }
      if (p1_iter != last_iter_) {
        int cycles = (int)(cycle_ - iter_start_);
        max_iter_cycles_ = std::max(max_iter_cycles_, cycles);
        iter_cycles_total_ += cycles;
        iter_count_++;
        iter_start_ = cycle_;
        last_iter_ = p1_iter;
      }
    }

    check_verdict();
    check_read();
    if (top_->dec_verdict_valid || start) idle_since = cycle_;
    if (cycle_ - idle_since > (uint64_t)kTimeout) {
      fail("no verdict within the time-out", -1);
      break;
    }

    // Reset in the middle of a decode
    if (reset_at >= 0 && finished_ >= reset_at && started_ && cycle_ - start_cycle_ == 100) {
      int lost = next_id_ - finished_ - dropped_;
      printf("rr_ldpc: reset at cycle %llu with %d decodes in flight\n", (unsigned long long)cycle_, lost);
      dropped_ += lost;
      reset(2 + (int)(rng_() % 3));
      reset_at = finished_ + 5 + (int)(rng_() % 10);
    }
    if (finished_ > 0 && finished_ % 50 == 0 && top_->dec_verdict_valid) {
      printf("rr_ldpc: %d decodes, %d errors\n", finished_, errors_);
    }
  }
  for (int i = 0; i < 8; i++) {
    output_step();
    tick();
    check_read();
  }

  double mean_iter = iter_count_ ? (double)iter_cycles_total_ / iter_count_ : 0.0;
  printf("rr_ldpc: %d decodes (%d succeeded, %d miscorrected by the code, %d dropped by resets)\n",
         finished_, successes_, miscorrected_, dropped_);
  printf("rr_ldpc: iteration cycles mean %.1f max %d (target %d), decode gap max %d over %d queued pairs "
         "(target %d)\n",
         mean_iter, max_iter_cycles_, kIterTarget, max_gap_, gaps_, kGapTarget);
  printf("rr_ldpc: phase-1 stalls: %llu on pending columns, %llu on buffers and state\n",
         (unsigned long long)hazard_stalls_, (unsigned long long)other_stalls_);
  if (hazards_) {
    if (hazard_stalls_ == 0) fail("the hazard code never stalled a read", -1);
  } else {
    if (max_iter_cycles_ > kIterTarget) fail("an iteration took more than the target", -1);
    if (max_gap_ > kGapTarget) fail("a decode gap was longer than the target", -1);
  }
  if (finished_ == 0) fail("no decode finished", -1);
  if (mode_ != Mode::kHeavy && mode_ != Mode::kClean && iter_count_ == 0) fail("no iteration was measured", -1);
#if VM_COVERAGE
  // Write the coverage where the run script asks
  std::string coverage = context_->commandArgsPlusMatch("coverage_file=");
  context_->coveragep()->write(coverage.empty() ? "coverage.dat" : coverage.substr(15).c_str());
#endif
  return errors_ ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int decodes = 100;
  Mode mode = Mode::kMixed;
  std::string name = "mixed";
  bool resets = false;
  bool hazards = false;
  std::vector<StoredCase> cases;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg[0] == '+') continue;
    if (arg == "hard" || arg == "soft" || arg == "clean" || arg == "heavy" || arg == "mixed") {
      name = arg;
      mode = arg == "hard" ? Mode::kHard : arg == "soft" ? Mode::kSoft : arg == "clean" ? Mode::kClean
                           : arg == "heavy" ? Mode::kHeavy : Mode::kMixed;
      continue;
    }
    if (arg == "reset") {
      resets = true;
      continue;
    }
    if (arg == "hazard") {
      hazards = true;
      continue;
    }
    if (arg.rfind("cases=", 0) == 0) {
      if (!read_cases(arg.substr(6), cases)) {
        printf("rr_ldpc: cannot read the stored words in %s\n", arg.substr(6).c_str());
        return 1;
      }
      name = "stored";
      continue;
    }
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      decodes = atoi(argv[i]);
    }
  }
  Bench bench(seed, mode, decodes, resets, hazards, std::move(cases), argc, argv);
  int status = bench.run();
  printf("rr_ldpc %s%s%s seed %llu: %s\n", name.c_str(), resets ? " reset" : "", hazards ? " hazard" : "",
         (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
