// Collector mover unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbza_gc_move.h"
#include "report.h"
#include "verilated.h"

#ifndef INFLIGHT
#define INFLIGHT 256
#endif

namespace {

constexpr int kShards = 4;
constexpr int kTags = 256;
constexpr int kRateTarget = 16;

// Codes from the interface specification
constexpr int kOpAdd = 3;
constexpr int kOpRetire = 4;
constexpr int kPass = 0;
constexpr int kReadFail = 1;
constexpr int kProgramFail = 2;
constexpr int kEraseFail = 3;
constexpr int kLanded = 0;
constexpr int kDropped = 1;
constexpr int kError = 2;
constexpr int kErrUnknownFtag = 7;
constexpr int kErrUnknownRtag = 8;
constexpr int kErrRemapError = 9;
constexpr int kErrCopyReadFail = 10;
constexpr int kErrCopyRetry = 11;

uint32_t sb_of(uint32_t ppa) { return ppa >> 20; }

// Entry states as the specification defines them, with the COPY held in
// the flash port between the mover's handover and the fcmd transfer
enum class State { kFree, kWaitDest, kCopyHeld, kCopying, kRemapPending, kRemapping };

struct Mu {
  uint32_t src = 0;
  uint32_t lpn = 0;
  int shard = 0;
  int slot = 0;
};

struct Entry {
  State state = State::kFree;
  Mu mu;
  uint32_t dst = 0;
  int fails = 0;
  int pins = 0;
};

using ErrorKey = std::pair<int, uint32_t>;

struct Completion {
  uint64_t due = 0;
  int tag = 0;
  int status = 0;
  bool bogus = false;
  int pinned = -1;
};

struct PortCopy {
  int tag = 0;
  uint64_t taken = 0;
};

struct Answer {
  uint64_t due = 0;
  int tag = 0;
  int result = 0;
  bool bogus = false;
  int pinned = -1;
};

// Traffic settings of one segment
struct Knobs {
  int mu_percent = 60;
  int grant_percent = 70;
  int copy_ready_percent = 80;
  int copy_send_percent = 80;
  int remap_ready_percent = 70;
  int table_ready_percent = 70;
  int table_delay_max = 12;
  int cpl_min = 5;
  int cpl_max = 300;
  int answer_max = 200;
  int read_fail_percent = 3;
  int program_fail_percent = 6;
  int erase_fail_percent = 1;
  int error_percent = 8;
  int dropped_percent = 20;
  int bogus_percent = 2;
  int max_inflight = INFLIGHT;
  int copy_retry = 3;
  int shard_bias = -1;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_gc_move>(context_.get());
    report_.test = "gc_move";
    report_.seed = seed;

    // Give the asynchronous reset an edge to act on
    dut_->rst_n = 1;
    dut_->clk = 1;
    dut_->eval();
  }

  int run_traffic(uint64_t cycles) {
    report_.note("INFLIGHT=%d, %llu cycles of random traffic", INFLIGHT,
                 (unsigned long long)cycles);
    reset(3);
    int segment = 0;
    while (now_ < cycles && !report_.stopped()) {
      randomize_knobs(segment++);
      uint64_t length = 2000 + rng_() % 8000;
      int ending = int(rng_() % 100);
      traffic(length);
      // End the fourth and fifth segments with a freeze and a reset if the
      // draw has given none yet
      if (segment == 4 && freezes_ == 0) ending = 0;
      if (segment == 5 && resets_ == 1 + freezes_) ending = 12;
      if (ending < 12) {
        freeze_then_reset();
      } else if (ending < 24) {
        reset_in_traffic();
      } else {
        drain();
      }
    }
    drain();
    report_.note("%llu MUs, %llu copies, %llu landed, %llu dropped, %llu remap errors, %llu "
                 "read fails, %llu program fails, %llu retries exhausted",
                 ull(stats_.mus), ull(stats_.copies), ull(stats_.landed), ull(stats_.dropped),
                 ull(stats_.errors), ull(stats_.read_fails), ull(stats_.program_fails),
                 ull(stats_.exhausted));
    report_.note("%llu unknown flash tags, %llu unknown GC tags, %d resets, %d freezes, %d "
                 "drains, peak in use %d",
                 ull(stats_.unknown_ftags), ull(stats_.unknown_rtags), resets_, freezes_,
                 drains_, peak_in_use_);
    if (stats_.exhausted == 0 || stats_.unknown_ftags == 0 || stats_.unknown_rtags == 0 ||
        stats_.errors == 0 || stats_.read_fails == 0 || freezes_ == 0 || resets_ == 0)
      report_.fail("traffic missed a case");
    if (peak_in_use_ != INFLIGHT) report_.fail("the table never filled");
    return report_.failed() ? 1 : 0;
  }

  int run_rate(uint64_t cycles) {
    report_.note("INFLIGHT=%d, rate with 2,000-cycle copies and answers within 200 cycles",
                 INFLIGHT);
    reset(3);
    rate_mode_ = true;
    knobs_ = Knobs();
    knobs_.mu_percent = 100;
    knobs_.grant_percent = 100;
    knobs_.copy_ready_percent = 100;
    knobs_.copy_send_percent = 100;
    knobs_.remap_ready_percent = 100;
    knobs_.table_ready_percent = 100;
    knobs_.cpl_min = 2000;
    knobs_.cpl_max = 2000;
    knobs_.answer_max = 200;
    knobs_.read_fail_percent = 0;
    knobs_.program_fail_percent = 0;
    knobs_.erase_fail_percent = 0;
    knobs_.error_percent = 0;
    knobs_.dropped_percent = 0;
    knobs_.bogus_percent = 0;
    apply_settings();
    uint64_t warm = 6000;
    traffic(warm);
    uint64_t landed_before = stats_.landed;
    uint64_t start = now_;
    traffic(cycles);
    uint64_t moved = stats_.landed - landed_before;
    double per_mu = moved ? double(now_ - start) / double(moved) : 1e9;
    report_.note("rate: %llu MUs moved in %llu cycles, %.2f cycles per MU (target %d or better)",
                 ull(moved), ull(now_ - start), per_mu, kRateTarget);
    if (per_mu > kRateTarget) report_.fail("move rate %.2f cycles per MU misses the target", per_mu);
    drain();
    return report_.failed() ? 1 : 0;
  }

  int run_strays() {
    report_.note("INFLIGHT=%d, directed stray completions and answers", INFLIGHT);
    int scenarios = 0;
    for (bool in_port : {false, true}) {
      for (int hold = 0; hold <= 6; hold += 6) {
        if (in_port && hold == 0) continue;
        for (int offset = -3; offset <= 3 && !report_.stopped(); offset++) {
          stray_completion(offset, hold, in_port);
          scenarios++;
        }
      }
    }
    int completion_strays = scenarios;
    for (int offset = -3; offset <= 6 && !report_.stopped(); offset++) {
      stray_answer(offset);
      scenarios++;
    }
    report_.note("%d scenarios: %llu unknown flash tags, %llu unknown GC tags, %llu landed",
                 scenarios, ull(stats_.unknown_ftags), ull(stats_.unknown_rtags),
                 ull(stats_.landed));
    if (stats_.unknown_ftags != uint64_t(completion_strays) ||
        stats_.unknown_rtags != uint64_t(scenarios - completion_strays))
      report_.fail("not every stray was offered");
    if (stats_.landed != uint64_t(scenarios)) report_.fail("not every MU landed");
    return report_.failed() ? 1 : 0;
  }

 private:
  // Settings of the directed runs: one MU, no failures and no random strays
  void quiet_knobs() {
    knobs_ = Knobs();
    knobs_.mu_percent = 0;
    knobs_.grant_percent = 100;
    knobs_.copy_ready_percent = 100;
    knobs_.copy_send_percent = 100;
    knobs_.remap_ready_percent = 100;
    knobs_.table_ready_percent = 100;
    knobs_.cpl_min = 20;
    knobs_.cpl_max = 20;
    knobs_.answer_max = 5;
    knobs_.read_fail_percent = 0;
    knobs_.program_fail_percent = 0;
    knobs_.erase_fail_percent = 0;
    knobs_.error_percent = 0;
    knobs_.dropped_percent = 0;
    knobs_.bogus_percent = 0;
    apply_settings();
  }

  // Offer one MU for shard 1 after a reset, so that it gets entry 0
  void start_one_mu() {
    grant_valid_ = false;
    mu_valid_ = false;
    reset(3);
    next_mu();
    mu_.shard = 1;
    mu_valid_ = true;
    for (int i = 0; i < 2 * INFLIGHT + 20 && mu_valid_ && !report_.stopped(); i++) step(false);
    if (mu_valid_) report_.fail("MU not taken");
  }

  // A PASS completion with tag 0 arrives around the grant of entry 0, before
  // its COPY passes fcmd. The COPY is held either at the mover's output or
  // in the flash port's command slice.
  void stray_completion(int offset, int hold, bool in_port) {
    quiet_knobs();
    knobs_.grant_percent = 0;
    start_one_mu();
    uint64_t grant_at = now_ + 4;
    uint64_t stray_at = now_ + uint64_t(4 + offset);
    uint64_t hold_until = std::max(grant_at + uint64_t(hold), stray_at + 1);
    if (in_port) {
      send_hold_until_ = hold_until;
    } else {
      copy_hold_until_ = hold_until;
    }
    report_.note("stray completion %d cycles from the grant, COPY held %d cycles %s", offset,
                 hold, in_port ? "in the flash port" : "at the mover");
    for (int i = 0; i < 40 && !report_.stopped(); i++) {
      if (now_ == grant_at) knobs_.grant_percent = 100;
      if (now_ == stray_at) {
        if (cpl_shown_ || entries_[0].state == State::kCopying) report_.fail("stray not offered");
        cpl_ = Completion{now_, 0, kPass, true, -1};
        cpl_shown_ = true;
      }
      step(false);
    }
    drain();
  }

  // A LANDED answer with tag 0 arrives on lane 1 around the completion of
  // entry 0, and the remap request waits until the stray is taken
  void stray_answer(int offset) {
    quiet_knobs();
    knobs_.remap_ready_percent = 0;
    start_one_mu();
    for (int i = 0; i < 40 && entries_[0].state != State::kCopying && !report_.stopped(); i++)
      step(false);
    if (entries_[0].state != State::kCopying) report_.fail("COPY of entry 0 not taken");
    uint64_t stray_at = now_ + uint64_t(knobs_.cpl_max - 1 + offset);
    report_.note("stray answer %d cycles from the completion", offset);
    bool offered = false;
    for (int i = 0; i < 60 && !report_.stopped(); i++) {
      if (now_ == stray_at) {
        if (answer_shown_[1]) report_.fail("stray not offered");
        answer_[1] = Answer{now_, 0, kLanded, true, -1};
        answer_shown_[1] = true;
        offered = true;
      }
      if (offered && !answer_shown_[1]) knobs_.remap_ready_percent = 100;
      step(false);
    }
    drain();
  }

  struct Stats {
    uint64_t mus = 0, copies = 0, landed = 0, dropped = 0, errors = 0, read_fails = 0;
    uint64_t program_fails = 0, exhausted = 0, unknown_ftags = 0, unknown_rtags = 0;
  };

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_gc_move> dut_;
  bza::Reporter report_;
  Knobs knobs_;
  Stats stats_;
  uint64_t now_ = 0;
  bool frozen_ = false;
  bool bogus_on_ = true;
  bool rate_mode_ = false;
  int resets_ = 0;
  int freezes_ = 0;
  int drains_ = 0;
  int peak_in_use_ = 0;

  // Settings as driven
  int max_inflight_ = INFLIGHT;
  int copy_retry_ = 3;

  // Model of the in-flight entries
  Entry entries_[kTags];
  std::map<uint32_t, Mu> waiting_mus_;
  std::deque<uint32_t> grants_taken_;
  std::map<uint32_t, int> destinations_;
  std::multimap<std::pair<int, uint32_t>, uint32_t> tables_due_;
  std::map<ErrorKey, int> errors_due_;
  std::multimap<ErrorKey, int> pins_due_;
  int frees_due_[2] = {0, 0};
  int landed_due_[2] = {0, 0};
  int allocs_ = 0;
  int frees_ = 0;
  uint64_t model_dropped_ = 0, dut_dropped_ = 0, model_errors_ = 0, dut_errors_ = 0;
  uint64_t model_prog_ = 0, dut_prog_ = 0, model_read_ = 0, dut_read_ = 0;

  // Scanner, grant, flash, shard and table models
  bool mu_valid_ = false;
  Mu mu_;
  uint64_t mu_serial_ = 0;
  bool grant_valid_ = false;
  uint32_t grant_ppa_ = 0;
  uint64_t grant_serial_ = 0;
  std::vector<Completion> completions_;
  bool cpl_shown_ = false;
  Completion cpl_;
  std::vector<Answer> answers_[kShards];
  bool answer_shown_[kShards] = {};
  Answer answer_[kShards];
  bool table_busy_ = false;
  uint64_t table_due_ = 0;
  uint64_t copy_hold_until_ = 0;
  uint64_t send_hold_until_ = 0;
  std::deque<PortCopy> port_;

  static unsigned long long ull(uint64_t value) { return (unsigned long long)value; }
  bool chance(int percent) { return int(rng_() % 100) < percent; }
  int range(int low, int high) { return low + int(rng_() % uint64_t(high - low + 1)); }

  void randomize_knobs(int segment) {
    knobs_ = Knobs();
    knobs_.mu_percent = range(5, 100);
    knobs_.grant_percent = range(20, 100);
    knobs_.copy_ready_percent = range(30, 100);
    knobs_.copy_send_percent = range(30, 100);
    knobs_.remap_ready_percent = range(20, 100);
    knobs_.table_ready_percent = range(20, 100);
    knobs_.table_delay_max = range(2, 30);
    knobs_.cpl_min = range(1, 50);
    knobs_.cpl_max = chance(20) ? 2000 : range(knobs_.cpl_min, 400);
    knobs_.answer_max = range(1, 200);
    knobs_.read_fail_percent = range(0, 8);
    knobs_.program_fail_percent = chance(30) ? range(20, 60) : range(0, 10);
    knobs_.erase_fail_percent = range(0, 3);
    knobs_.error_percent = range(0, 15);
    knobs_.dropped_percent = range(0, 30);
    knobs_.bogus_percent = range(0, 5);
    knobs_.shard_bias = chance(30) ? range(0, kShards - 1) : -1;
    knobs_.max_inflight = chance(50) ? INFLIGHT : range(1, INFLIGHT);
    knobs_.copy_retry = range(0, 4);
    // Fill the table in the first segment
    if (segment == 0) {
      knobs_.max_inflight = INFLIGHT;
      knobs_.copy_retry = 3;
      knobs_.mu_percent = 100;
      knobs_.grant_percent = 100;
      knobs_.cpl_min = 1500;
      knobs_.cpl_max = 2000;
    }
    apply_settings();
    report_.note("segment %d: %d%% MUs, %d%% grants, copies %d-%d cycles, answers within %d, "
                 "%d%%/%d%%/%d%% read/program/erase fails, MAX_INFLIGHT %d, COPY_RETRY %d",
                 segment, knobs_.mu_percent, knobs_.grant_percent, knobs_.cpl_min, knobs_.cpl_max,
                 knobs_.answer_max, knobs_.read_fail_percent, knobs_.program_fail_percent,
                 knobs_.erase_fail_percent, knobs_.max_inflight, knobs_.copy_retry);
  }

  // MAX_INFLIGHT may change at any time, COPY_RETRY only while no failure
  // waits in the mover, because the mover reads it when it acts.
  void apply_settings() {
    max_inflight_ = knobs_.max_inflight;
    copy_retry_ = knobs_.copy_retry;
  }

  // Clock and reset
  void tick() {
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    now_++;
    report_.cycle = now_;
  }

  void clear_model() {
    for (auto& entry : entries_) entry = Entry();
    waiting_mus_.clear();
    grants_taken_.clear();
    for (auto& [dst, holder] : destinations_) {
      if (holder >= 0) holder = -2;
    }
    tables_due_.clear();
    errors_due_.clear();
    pins_due_.clear();
    frees_due_[0] = frees_due_[1] = 0;
    landed_due_[0] = landed_due_[1] = 0;
    allocs_ = frees_ = 0;
    table_busy_ = false;
    model_dropped_ = dut_dropped_ = model_errors_ = dut_errors_ = 0;
    model_prog_ = dut_prog_ = model_read_ = dut_read_ = 0;
  }

  void reset(int length) {
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < length; i++) {
      drive_idle();
      dut_->eval();
      if (dut_->mv_sc_ready || dut_->grant_ready || dut_->mv_fl_valid || dut_->mv_fl_cpl_ready ||
          dut_->remap_req_valid || dut_->remap_rsp_ready || dut_->mv_tb_valid ||
          dut_->mv_alloc_valid || dut_->mv_free_valid || dut_->mv_err_valid)
        report_.fail("mover valid or ready high in reset");
      tick();
    }
    dut_->rst_n = 1;
    frozen_ = false;
    port_.clear();
    clear_model();
    resets_++;
  }

  void drive_idle() {
    dut_->cr_frozen = 0;
    dut_->cr_max_inflight = max_inflight_;
    dut_->cr_copy_retry = copy_retry_;
    dut_->sc_mv_valid = mu_valid_;
    dut_->grant_valid = grant_valid_;
    dut_->fl_mv_ready = 1;
    dut_->fl_mv_sent_valid = 0;
    dut_->fl_mv_sent_tag = 0;
    dut_->fl_mv_cpl_valid = 0;
    dut_->remap_req_ready = 0xF;
    dut_->remap_rsp_valid = 0;
    dut_->tb_mv_ready = 1;
    dut_->tb_mv_rsp_valid = 0;
  }

  // Sources
  void next_mu() {
    uint64_t n = mu_serial_++;
    mu_.src = uint32_t(((0x100 + n % 61) << 20) | ((n / 61) & 0xFFFFF));
    mu_.lpn = uint32_t(rng_());
    mu_.shard = knobs_.shard_bias >= 0 && chance(70) ? knobs_.shard_bias : range(0, kShards - 1);
    mu_.slot = range(0, 1);
  }

  void next_grant() {
    uint64_t n = grant_serial_++;
    grant_ppa_ = uint32_t(((0x800 + n % 13) << 20) | ((n / 13) & 0xFFFFF));
  }

  // Pick a tag that the mover must not know, and hold the entry that has it
  // so that its own event comes after the stray. The COPY or request that
  // would make the stray the entry's own is held in drive() until the stray
  // is taken.
  int bogus_tag(bool completion, int lane, int* pinned) {
    *pinned = -1;
    if (INFLIGHT < kTags && chance(40)) return range(INFLIGHT, kTags - 1);
    for (int attempt = 0; attempt < 8; attempt++) {
      int tag = range(0, INFLIGHT - 1);
      Entry& entry = entries_[tag];
      bool fits = completion ? entry.state != State::kCopying
                             : entry.state != State::kRemapping || entry.mu.shard != lane;
      if (cpl_shown_ && !cpl_.bogus && cpl_.tag == tag) fits = false;
      int shard = entry.mu.shard;
      if (answer_shown_[shard] && !answer_[shard].bogus && answer_[shard].tag == tag) fits = false;
      if (fits) {
        entry.pins++;
        *pinned = tag;
        return tag;
      }
    }
    return -1;
  }

  void drive(bool scanner_on) {
    dut_->cr_frozen = frozen_;
    dut_->cr_max_inflight = max_inflight_;
    dut_->cr_copy_retry = copy_retry_;

    // Scanner
    if (!mu_valid_ && scanner_on && chance(knobs_.mu_percent)) {
      next_mu();
      mu_valid_ = true;
    }
    dut_->sc_mv_valid = mu_valid_;
    dut_->sc_mv_src = mu_.src;
    dut_->sc_mv_lpn = mu_.lpn;
    dut_->sc_mv_shard = mu_.shard;
    dut_->sc_mv_slot = mu_.slot;

    // Grants
    if (!grant_valid_ && chance(knobs_.grant_percent)) {
      next_grant();
      grant_valid_ = true;
    }
    dut_->grant_valid = grant_valid_;
    dut_->grant_ppa = grant_ppa_;

    // Flash port: a command slice of two ahead of fcmd
    dut_->fl_mv_ready = chance(knobs_.copy_ready_percent) && now_ >= copy_hold_until_ &&
                        port_.size() < 2;

    // Flash sequencer
    if (!cpl_shown_) {
      int best = -1;
      for (int i = 0; i < int(completions_.size()); i++) {
        const Completion& c = completions_[i];
        if (c.due > now_ || (!c.bogus && entries_[c.tag].pins > 0)) continue;
        if (best < 0 || c.due < completions_[best].due) best = i;
      }
      if (best >= 0) {
        cpl_ = completions_[best];
        completions_.erase(completions_.begin() + best);
        cpl_shown_ = true;
      } else if (bogus_on_ && !frozen_ && chance(knobs_.bogus_percent)) {
        int pinned;
        int tag = bogus_tag(true, 0, &pinned);
        if (tag >= 0) {
          cpl_ = Completion{now_, tag, range(0, 3), true, pinned};
          cpl_shown_ = true;
        }
      }
    }
    if (cpl_shown_ && cpl_.bogus && dut_->mv_fl_valid && int(dut_->mv_fl_tag) == cpl_.tag)
      dut_->fl_mv_ready = 0;
    bool send = !port_.empty() && port_.front().taken < now_ && now_ >= send_hold_until_ &&
                chance(knobs_.copy_send_percent);
    if (send && cpl_shown_ && cpl_.bogus && port_.front().tag == cpl_.tag) send = false;
    dut_->fl_mv_sent_valid = send;
    dut_->fl_mv_sent_tag = port_.empty() ? 0 : port_.front().tag;
    dut_->fl_mv_cpl_valid = cpl_shown_;
    dut_->fl_mv_cpl_tag = cpl_.tag;
    dut_->fl_mv_cpl_status = cpl_.status;

    // Shards
    uint32_t rsp_valid = 0, rsp_tag = 0, rsp_result = 0, req_ready = 0;
    for (int lane = 0; lane < kShards; lane++) {
      if (!answer_shown_[lane]) {
        auto& list = answers_[lane];
        int best = -1;
        for (int i = 0; i < int(list.size()); i++) {
          if (list[i].due > now_ || entries_[list[i].tag].pins > 0) continue;
          if (best < 0 || list[i].due < list[best].due) best = i;
        }
        if (best >= 0) {
          answer_[lane] = list[best];
          list.erase(list.begin() + best);
          answer_shown_[lane] = true;
        } else if (bogus_on_ && !frozen_ && chance(knobs_.bogus_percent)) {
          int pinned;
          int tag = bogus_tag(false, lane, &pinned);
          if (tag >= 0) {
            answer_[lane] = Answer{now_, tag, range(0, 3), true, pinned};
            answer_shown_[lane] = true;
          }
        }
      }
      if (answer_shown_[lane]) rsp_valid |= 1u << lane;
      rsp_tag |= uint32_t(answer_[lane].tag & 0xFF) << (8 * lane);
      rsp_result |= uint32_t(answer_[lane].result & 3) << (2 * lane);
      bool stray_named = answer_shown_[lane] && answer_[lane].bogus &&
                         ((dut_->remap_req_valid >> lane) & 1) &&
                         int((dut_->remap_req_tag >> (8 * lane)) & 0xFF) == answer_[lane].tag;
      if (chance(knobs_.remap_ready_percent) && !stray_named) req_ready |= 1u << lane;
    }
    dut_->remap_rsp_valid = rsp_valid;
    dut_->remap_rsp_tag = rsp_tag;
    dut_->remap_rsp_result = rsp_result;
    dut_->remap_req_ready = req_ready;

    // Table
    dut_->tb_mv_ready = chance(knobs_.table_ready_percent);
    dut_->tb_mv_rsp_valid = 0;
    dut_->tb_mv_rsp_ok = 1;
    dut_->tb_mv_rsp_state = uint32_t(rng_() % 8);
    dut_->tb_mv_rsp_count = uint32_t(rng_()) & 0x3FFFFF;
    if (table_busy_ && table_due_ == now_) {
      dut_->tb_mv_rsp_valid = 1;
      table_busy_ = false;
    }
  }

  // Expectations
  void expect_error(int code, uint32_t info, int pinned = -1) {
    errors_due_[{code, info}]++;
    if (pinned >= 0) pins_due_.insert({{code, info}, pinned});
  }

  void expect_table(int op, uint32_t dst) {
    uint32_t arg = op == kOpRetire ? dst : 0xFFFFFFFFu;
    tables_due_.insert({{op, arg}, dst});
  }

  void destination_leaves(uint32_t dst, const char* how) {
    auto it = destinations_.find(dst);
    if (it == destinations_.end() || it->second < 0) {
      report_.fail("destination %08x left (%s) but was not held", dst, how);
      return;
    }
    it->second = -1;
  }

  void free_entry(Entry& entry) {
    entry.state = State::kFree;
    frees_due_[entry.mu.slot]++;
  }

  // Check one cycle of outputs against the model
  void check(bool strict) {
    int tag;

    // Allocation
    bool mu_take = dut_->sc_mv_valid && dut_->mv_sc_ready;
    if (dut_->mv_sc_ready && (frozen_ || allocs_ - frees_ >= max_inflight_))
      report_.fail("MU ready with %d in use, limit %d, frozen %d", allocs_ - frees_,
                   max_inflight_, frozen_);
    if (dut_->mv_alloc_valid != mu_take || (mu_take && dut_->mv_alloc_slot != unsigned(mu_.slot)))
      report_.fail("allocation event does not match the MU taken");
    if (int(dut_->mv_in_use) != allocs_ - frees_)
      report_.fail("mv_in_use %d, expected %d", int(dut_->mv_in_use), allocs_ - frees_);
    if (mu_take) {
      waiting_mus_[mu_.src] = mu_;
      allocs_++;
      stats_.mus++;
      mu_valid_ = false;
      peak_in_use_ = std::max(peak_in_use_, allocs_ - frees_);
    }

    // Grants and COPY
    bool grant_take = dut_->grant_valid && dut_->grant_ready;
    if (dut_->grant_ready && frozen_) report_.fail("grant ready while frozen");
    bool sent = dut_->fl_mv_sent_valid;
    if (dut_->mv_evt_copy != sent) report_.fail("copy event without a COPY passing fcmd");
    if (sent) {
      tag = port_.front().tag;
      port_.pop_front();
      Entry& entry = entries_[tag];
      if (strict && entry.state != State::kCopyHeld) {
        report_.fail("model: COPY tag %d sent from state %d", tag, int(entry.state));
      } else if (strict) {
        entry.state = State::kCopying;
        stats_.copies++;
        int status = kPass;
        int roll = int(rng_() % 100);
        if (roll < knobs_.read_fail_percent) {
          status = kReadFail;
        } else if (roll < knobs_.read_fail_percent + knobs_.program_fail_percent) {
          status = kProgramFail;
        } else if (roll < knobs_.read_fail_percent + knobs_.program_fail_percent +
                              knobs_.erase_fail_percent) {
          status = kEraseFail;
        }
        completions_.push_back(
            Completion{now_ + uint64_t(range(knobs_.cpl_min, knobs_.cpl_max)), tag, status, false});
      }
    }
    if (dut_->mv_fl_valid && dut_->fl_mv_ready) {
      tag = dut_->mv_fl_tag;
      uint32_t src = dut_->mv_fl_src, dst = dut_->mv_fl_dst;
      if (grants_taken_.empty() || grants_taken_.front() != dst) {
        report_.fail("COPY tag %d with destination %08x that is not the next grant", tag, dst);
      } else {
        grants_taken_.pop_front();
      }
      port_.push_back(PortCopy{tag & (kTags - 1), now_});
      if (tag >= INFLIGHT) {
        report_.fail("COPY with tag %d", tag);
      } else if (strict) {
        Entry& entry = entries_[tag];
        if (entry.state == State::kFree) {
          auto it = waiting_mus_.find(src);
          if (it == waiting_mus_.end()) {
            report_.fail("COPY tag %d source %08x is no MU waiting", tag, src);
          } else {
            entry.mu = it->second;
            entry.fails = 0;
            waiting_mus_.erase(it);
          }
        } else if (entry.state != State::kWaitDest || entry.mu.src != src) {
          report_.fail("COPY tag %d source %08x, entry in state %d with source %08x", tag, src,
                       int(entry.state), entry.mu.src);
        }
        entry.state = State::kCopyHeld;
        entry.dst = dst;
        destinations_[dst] = tag;
      }
    }
    if (grant_take) {
      grants_taken_.push_back(grant_ppa_);
      grant_valid_ = false;
      if (grants_taken_.size() > 1) report_.fail("grant taken while a COPY waits");
    }

    // Completions
    if (dut_->fl_mv_cpl_valid && dut_->mv_fl_cpl_ready) {
      cpl_shown_ = false;
      if (!strict) {
        if (cpl_.pinned >= 0) entries_[cpl_.pinned].pins = 0;
      } else if (cpl_.bogus) {
        expect_error(kErrUnknownFtag, uint32_t(cpl_.tag), cpl_.pinned);
        stats_.unknown_ftags++;
      } else {
        Entry& entry = entries_[cpl_.tag];
        if (entry.state != State::kCopying) report_.fail("model: completion of a tag not copying");
        if (cpl_.status == kPass) {
          entry.state = State::kRemapPending;
        } else if (cpl_.status == kReadFail) {
          expect_error(kErrCopyReadFail, entry.mu.src);
          expect_table(kOpAdd, entry.dst);
          free_entry(entry);
          model_read_++;
          stats_.read_fails++;
        } else {
          expect_table(kOpRetire, entry.dst);
          model_prog_++;
          stats_.program_fails++;
          if (entry.fails < copy_retry_) {
            entry.fails++;
            entry.state = State::kWaitDest;
          } else {
            expect_error(kErrCopyRetry, entry.mu.src);
            free_entry(entry);
            stats_.exhausted++;
          }
        }
      }
    }

    // Remap requests
    for (int lane = 0; lane < kShards; lane++) {
      bool valid = (dut_->remap_req_valid >> lane) & 1;
      bool ready = (dut_->remap_req_ready >> lane) & 1;
      if (!valid || !ready) continue;
      tag = int((dut_->remap_req_tag >> (8 * lane)) & 0xFF);
      uint32_t lpn = dut_->remap_req_lpn[lane];
      uint32_t src = dut_->remap_req_src_ppa[lane];
      uint32_t dst = dut_->remap_req_dst_ppa[lane];
      if (!strict) continue;
      Entry& entry = entries_[tag];
      if (tag >= INFLIGHT || entry.state != State::kRemapPending || entry.mu.shard != lane) {
        report_.fail("remap request tag %d on lane %d not due", tag, lane);
        continue;
      }
      if (lpn != entry.mu.lpn || src != entry.mu.src || dst != entry.dst)
        report_.fail("remap request tag %d: lpn %08x src %08x dst %08x, expected %08x %08x %08x",
                     tag, lpn, src, dst, entry.mu.lpn, entry.mu.src, entry.dst);
      entry.state = State::kRemapping;
      int roll = int(rng_() % 100);
      int result = kLanded;
      if (roll < knobs_.error_percent) {
        result = chance(75) ? kError : 3;
      } else if (roll < knobs_.error_percent + knobs_.dropped_percent) {
        result = kDropped;
      }
      answers_[lane].push_back(
          Answer{now_ + uint64_t(range(1, knobs_.answer_max)), tag, result, false});
    }

    // Remap answers
    for (int lane = 0; lane < kShards; lane++) {
      bool taken = ((dut_->remap_rsp_valid & dut_->remap_rsp_ready) >> lane) & 1;
      if (!taken) continue;
      answer_shown_[lane] = false;
      Answer& answer = answer_[lane];
      if (!strict) {
        if (answer.pinned >= 0) entries_[answer.pinned].pins = 0;
        continue;
      }
      if (answer.bogus) {
        expect_error(kErrUnknownRtag, uint32_t((lane << 8) | answer.tag), answer.pinned);
        stats_.unknown_rtags++;
        continue;
      }
      Entry& entry = entries_[answer.tag];
      if (entry.state != State::kRemapping) report_.fail("model: answer of a tag not remapping");
      if (answer.result == kLanded) {
        destination_leaves(entry.dst, "mapped");
        landed_due_[entry.mu.slot]++;
        stats_.landed++;
      } else if (answer.result == kDropped) {
        destination_leaves(entry.dst, "released by the shard");
        model_dropped_++;
        stats_.dropped++;
      } else {
        expect_error(kErrRemapError, entry.mu.src);
        expect_table(kOpAdd, entry.dst);
        model_errors_++;
        stats_.errors++;
      }
      free_entry(entry);
    }

    // Table requests
    if (dut_->mv_tb_valid && table_busy_) report_.fail("table request with one outstanding");
    if (dut_->mv_tb_valid && dut_->tb_mv_ready) {
      int op = dut_->mv_tb_op;
      uint32_t sb = dut_->mv_tb_sb, arg = dut_->mv_tb_arg;
      table_busy_ = true;
      table_due_ = now_ + uint64_t(range(2, knobs_.table_delay_max));
      if (strict) {
        auto match = tables_due_.end();
        auto span = tables_due_.equal_range({op, arg});
        for (auto it = span.first; it != span.second; ++it) {
          if (sb_of(it->second) == sb) {
            match = it;
            break;
          }
        }
        if (match == tables_due_.end()) {
          report_.fail("table request op %d sb %03x arg %08x not expected", op, sb, arg);
        } else {
          destination_leaves(match->second, op == kOpRetire ? "retired" : "released");
          tables_due_.erase(match);
        }
      }
    }

    // Errors
    if (dut_->mv_err_valid && strict) {
      ErrorKey key{int(dut_->mv_err_code), dut_->mv_err_info};
      auto it = errors_due_.find(key);
      if (it == errors_due_.end()) {
        report_.fail("error code %d info %08x not expected", int(dut_->mv_err_code),
                     dut_->mv_err_info);
      } else {
        if (--it->second == 0) errors_due_.erase(it);
        auto pin = pins_due_.find(key);
        if (pin != pins_due_.end()) {
          entries_[pin->second].pins--;
          pins_due_.erase(pin);
        }
      }
    }

    // Victim and counter events
    if (dut_->mv_free_valid) {
      frees_++;
      if (strict && frees_due_[dut_->mv_free_slot]-- <= 0)
        report_.fail("free event for slot %d with no entry due", dut_->mv_free_slot);
    }
    if (dut_->mv_landed_valid != dut_->mv_evt_landed) report_.fail("LANDED events differ");
    if (dut_->mv_landed_valid && strict && landed_due_[dut_->mv_landed_slot]-- <= 0)
      report_.fail("LANDED event for slot %d with none due", dut_->mv_landed_slot);
    dut_dropped_ += dut_->mv_evt_dropped;
    dut_errors_ += dut_->mv_evt_remap_error;
    dut_prog_ += dut_->mv_evt_program_fail;
    dut_read_ += dut_->mv_evt_read_fail;
  }

  void step(bool scanner_on) {
    drive(scanner_on);
    dut_->eval();
    check(true);
    tick();
  }

  void traffic(uint64_t length) {
    bogus_on_ = true;
    for (uint64_t i = 0; i < length && !report_.stopped(); i++) {
      // Lower MAX_INFLIGHT at times, as firmware may
      if (!rate_mode_ && chance(1) && chance(5)) {
        max_inflight_ = chance(50) ? knobs_.max_inflight : range(1, INFLIGHT);
      }
      step(true);
      if (rate_mode_ && now_ % 10000 == 0)
        report_.note("%d in use, %llu copies, %llu landed", int(dut_->mv_in_use),
                     ull(stats_.copies), ull(stats_.landed));
    }
  }

  bool settled() {
    if (allocs_ != frees_ || !waiting_mus_.empty() || !tables_due_.empty() ||
        !errors_due_.empty() || mu_valid_ || cpl_shown_ || !completions_.empty() || table_busy_)
      return false;
    for (int lane = 0; lane < kShards; lane++) {
      if (answer_shown_[lane] || !answers_[lane].empty()) return false;
    }
    return dut_->mv_in_use == 0 && !dut_->mv_tb_valid && !dut_->mv_fl_valid && port_.empty();
  }

  // Stop the scanner and let every entry finish, then compare the totals
  void drain() {
    bogus_on_ = false;
    uint64_t begin = now_;
    int quiet = 0;
    while (quiet < 40 && !report_.stopped()) {
      if (now_ - begin > 40000) {
        report_.fail("mover did not drain: %d in use, %zu table requests and %zu errors due",
                     int(dut_->mv_in_use), tables_due_.size(), errors_due_.size());
        break;
      }
      drive(false);
      dut_->eval();
      check(true);
      tick();
      quiet = settled() ? quiet + 1 : 0;
    }
    drains_++;
    if (frees_due_[0] || frees_due_[1] || landed_due_[0] || landed_due_[1])
      report_.fail("free or LANDED events missing: %d %d %d %d", frees_due_[0], frees_due_[1],
                   landed_due_[0], landed_due_[1]);
    if (dut_dropped_ != model_dropped_ || dut_errors_ != model_errors_ ||
        dut_prog_ != model_prog_ || dut_read_ != model_read_)
      report_.fail("counter events %llu/%llu/%llu/%llu, expected %llu/%llu/%llu/%llu",
                   ull(dut_dropped_), ull(dut_errors_), ull(dut_prog_), ull(dut_read_),
                   ull(model_dropped_), ull(model_errors_), ull(model_prog_), ull(model_read_));
    for (auto& [dst, holder] : destinations_) {
      if (holder >= 0) report_.fail("destination %08x never left", dst);
    }
    destinations_.clear();
    for (auto& entry : entries_) {
      if (entry.pins) report_.fail("entry still held by a bogus tag");
      entry.pins = 0;
    }
    report_.note("drained in %llu cycles, %llu MUs so far", ull(now_ - begin), ull(stats_.mus));

    // New settings take effect with nothing in flight
    apply_settings();
  }

  // Keep some events across the reset and offer them in its first cycle
  void reset_in_traffic() {
    report_.note("reset with %d entries in use", allocs_ - frees_);
    std::vector<Completion> stale_cpl;
    std::vector<Answer> stale_answer[kShards];
    if (!completions_.empty()) stale_cpl.push_back(completions_.front());
    for (int lane = 0; lane < kShards; lane++) {
      if (!answers_[lane].empty() && chance(70))
        stale_answer[lane].push_back(answers_[lane].front());
    }
    completions_.clear();
    cpl_shown_ = false;
    for (int lane = 0; lane < kShards; lane++) {
      answers_[lane].clear();
      answer_shown_[lane] = false;
    }
    reset(range(1, 4));
    for (auto& c : stale_cpl) {
      c.bogus = true;
      c.due = now_;
      cpl_ = c;
      cpl_shown_ = true;
    }
    for (int lane = 0; lane < kShards; lane++) {
      for (auto& a : stale_answer[lane]) {
        a.bogus = true;
        a.due = now_;
        answer_[lane] = a;
        answer_shown_[lane] = true;
      }
    }

    // First cycle after the reset
    drive(true);
    dut_->eval();
    if (dut_->mv_sc_ready) report_.fail("MU ready in the first cycle after reset");
    if (cpl_shown_ && !dut_->mv_fl_cpl_ready) report_.fail("completion refused after reset");
    if ((dut_->remap_rsp_valid & ~dut_->remap_rsp_ready) & 0xF)
      report_.fail("answer refused after reset");
    check(true);
    tick();
  }

  // Freeze, check that nothing new starts, then reset as at a power cut
  void freeze_then_reset() {
    report_.note("freeze with %d entries in use", allocs_ - frees_);

    // Stall the shards first, so that the freeze meets requests already shown
    int ready_percent = knobs_.remap_ready_percent;
    knobs_.remap_ready_percent = 0;
    for (int i = 0; i < 30 && !report_.stopped(); i++) step(true);
    knobs_.remap_ready_percent = ready_percent;
    frozen_ = true;
    freezes_++;
    bogus_on_ = false;
    int length = range(20, 400);
    int cpl_wait = 0;
    int answer_wait[kShards] = {};
    for (int i = 0; i < length && !report_.stopped(); i++) {
      drive(true);
      dut_->eval();
      if (i >= 2 && (dut_->mv_free_valid || dut_->mv_alloc_valid || dut_->mv_landed_valid ||
                     dut_->mv_err_valid || dut_->mv_evt_landed ||
                     dut_->mv_evt_dropped || dut_->mv_evt_remap_error ||
                     dut_->mv_evt_program_fail || dut_->mv_evt_read_fail))
        report_.fail("event after the freeze");
      // Every source is served within five events, so nothing waits long
      cpl_wait = cpl_shown_ && !dut_->mv_fl_cpl_ready ? cpl_wait + 1 : 0;
      if (cpl_wait > 12) report_.fail("completion not taken while frozen");
      for (int lane = 0; lane < kShards; lane++) {
        bool held = ((dut_->remap_rsp_valid & ~dut_->remap_rsp_ready) >> lane) & 1;
        answer_wait[lane] = held ? answer_wait[lane] + 1 : 0;
        if (answer_wait[lane] > 12) report_.fail("answer on lane %d not taken while frozen", lane);
      }
      check(false);
      tick();
    }
    completions_.clear();
    cpl_shown_ = false;
    for (int lane = 0; lane < kShards; lane++) {
      answers_[lane].clear();
      answer_shown_[lane] = false;
    }
    reset(range(1, 4));
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  bool rate = false;
  bool strays = false;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (std::string(argv[i]) == "rate") {
      rate = true;
      continue;
    }
    if (std::string(argv[i]) == "strays") {
      strays = true;
      continue;
    }
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      cycles = strtoull(argv[i], nullptr, 0);
    }
  }
  Bench bench(seed, argc, argv);
  int status = rate     ? bench.run_rate(cycles)
               : strays ? bench.run_strays()
                        : bench.run_traffic(cycles);
  const char* mode = rate ? " rate" : strays ? " strays" : "";
  printf("gc_move%s INFLIGHT=%d seed %llu: %s\n", mode, INFLIGHT,
         (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
