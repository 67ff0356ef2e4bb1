// Valid-count table unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_gc_table.h"
#include "Vbza_gc_table___024root.h"
#include "report.h"
#include "verilated.h"

#ifndef SBS
#define SBS 4096
#endif

namespace {

// Codes from the interface specification
enum State { kAbsent, kFree, kOpen, kSealed, kVictim, kErasing, kStuck, kBad };
enum Op { kRead, kSet, kWrite, kAdd, kRetire };
enum Reason { kOverwritten, kRetired, kRolledBack, kGcSource, kGcDropped };
enum Error { kCountLimit = 1, kReleaseState = 2, kSealState = 3, kFreeRefused = 4 };

constexpr int kShards = 4;
constexpr int kClients = 4;
constexpr int kSources = kShards + 1 + kClients;
constexpr int kSealSource = kShards;
constexpr int kRelDepth = 8;
constexpr int kBadDepth = 16;
constexpr int kRows = SBS / 4;
constexpr int kCountBits = 22;
constexpr int kSweepLimit = 1100;
constexpr int kResponseLimit = 8;
constexpr int kOutputLimit = 40;
constexpr int kWaitLimit = 120;
constexpr int kFreeCountLag = 6;
const char* kClientNames[kClients] = {"se", "mv", "er", "cr"};

int32_t wrap_count(int64_t value) {
  uint32_t bits = uint32_t(value) & ((1u << kCountBits) - 1);
  if (bits & (1u << (kCountBits - 1))) return int32_t(bits) - (1 << kCountBits);
  return int32_t(bits);
}

struct Entry {
  int state = kAbsent;
  int32_t count = 0;
};

struct Release {
  uint32_t ppa = 0;
  int reason = 0;
};

struct Seal {
  uint32_t sb = 0;
  uint32_t count = 0;
};

struct Request {
  int op = 0;
  uint32_t sb = 0;
  int state = 0;
  uint32_t expect = 0;
  uint32_t arg = 0;
};

struct Response {
  uint64_t chosen = 0;
  bool ok = false;
  int state = 0;
  int32_t count = 0;
};

struct Logged {
  uint64_t chosen = 0;
  int code = 0;
  uint32_t info = 0;
};

struct Push {
  uint64_t chosen = 0;
  uint32_t sb = 0;
};

struct RowRead {
  uint64_t due = 0;
  int row = 0;
  Entry lanes[4];
};

struct Client {
  bool offering = false;
  bool waiting = false;
  int gap = 0;
  uint64_t since = 0;
  Request request;
  std::deque<Response> expect;
};

// Reference model of the table entries
// The model applies each update when the table chooses it, so the model holds
// every update chosen so far.
class TableModel {
 public:
  std::vector<Entry> entries = std::vector<Entry>(SBS);
  int free_count = 0;

  void clear() {
    for (auto& entry : entries) entry = Entry();
    free_count = 0;
  }

  static bool limit_broken(const Entry& entry) {
    if (entry.state == kOpen) return entry.count > 0;
    if (entry.state == kSealed || entry.state == kVictim || entry.state == kErasing)
      return entry.count < 0;
    return false;
  }

  // Apply one update and list what it must produce
  void apply(int kind, const Request& request, uint32_t ppa, uint32_t seal_count, bool* ok,
             int* old_state, int32_t* new_count, std::vector<std::pair<int, uint32_t>>* errors,
             bool* pushed) {
    uint32_t sb = request.sb;
    Entry& entry = entries[sb % SBS];
    Entry before = entry;
    bool changed = true;
    *ok = true;
    if (kind == 0) {
      if (before.state == kFree || before.state == kAbsent || before.state == kBad)
        errors->push_back({kReleaseState, ppa});
      entry.count = wrap_count(int64_t(before.count) - 1);
    } else if (kind == 1) {
      if (before.state == kOpen)
        entry.state = kSealed;
      else
        errors->push_back({kSealState, sb});
      entry.count = wrap_count(int64_t(before.count) + seal_count);
    } else {
      int32_t change = wrap_count(request.arg);
      switch (request.op) {
        case kRead:
          changed = false;
          break;
        case kSet:
        case kWrite:
          if (!((request.expect >> before.state) & 1)) {
            *ok = false;
            changed = false;
          } else if (request.state == kFree && (before.state == kFree || before.state == kOpen)) {
            *ok = false;
            changed = false;
            errors->push_back({kFreeRefused, sb});
          } else {
            entry.state = request.state;
            entry.count =
                request.op == kWrite ? change : wrap_count(int64_t(before.count) + change);
          }
          break;
        case kAdd:
          entry.count = wrap_count(int64_t(before.count) + change);
          break;
        case kRetire:
          entry.count = wrap_count(int64_t(before.count) - 1);
          break;
        default:
          // Codes above RETIRE change nothing and are answered as refused
          *ok = false;
          changed = false;
          break;
      }
    }
    if (changed && limit_broken(entry)) errors->push_back({kCountLimit, sb});
    *pushed = entry.state == kFree && before.state != kFree;
    if (*pushed) free_count++;
    if (before.state == kFree && entry.state != kFree) free_count--;
    *old_state = before.state;
    *new_count = entry.count;
  }
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_gc_table>(context_.get());
    report_.test = "gc_table";
    report_.seed = seed;
    uint32_t hot_rows[2] = {uint32_t(rng_() % (SBS / 4)), uint32_t(rng_() % (SBS / 4))};
    for (int i = 0; i < 8; i++) hot_.push_back(hot_rows[i / 4] * 4 + i % 4);
    for (int i = 0; i < 64; i++) warm_.push_back(uint32_t(rng_() % SBS));
  }

  int run(uint64_t cycles) {
    reset(3);
    uint64_t next_reset = 15000 + rng_() % 10000;
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n == next_reset) {
        report_.note("reset in mid-traffic");
        reset(1 + rng_() % 4);
        next_reset = n + 15000 + rng_() % 10000;
      }
      if (n % 4000 == 0) pick_phase();
      step();
      if (n % 10000 == 0)
        report_.note("%llu updates, %llu row reads, %llu responses, %llu errors checked",
                     (unsigned long long)updates_, (unsigned long long)rows_checked_,
                     (unsigned long long)responses_, (unsigned long long)errors_checked_);
    }

    // Drain the outstanding work
    stop_ = true;
    hold_ = false;
    bad_ready_percent_ = 100;
    for (int n = 0; n < 400; n++) step();
    finish();
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_gc_table> dut_;
  bza::Reporter report_;
  TableModel model_;
  std::vector<uint32_t> hot_;
  std::vector<uint32_t> warm_;

  // Stimulus state
  bool stop_ = false;
  bool hold_ = false;
  int hold_left_ = 0;
  int release_percent_ = 50;
  int retire_percent_ = 2;
  int client_percent_ = 30;
  int read_percent_ = 30;
  int bad_ready_percent_ = 80;
  bool pass_mode_ = false;
  int pass_row_ = 0;
  std::deque<Release> rel_offer_[kShards];
  std::deque<Release> rel_fifo_[kShards];
  std::deque<Seal> seal_offer_;
  bool seal_held_ = false;
  Seal seal_reg_;
  Client clients_[kClients];
  bool rd_offering_ = false;
  int rd_row_ = 0;
  bool rd_refused_ = false;
  bool bad_ready_ = false;
  bool init_done_ = false;

  // Expected outputs
  std::deque<uint32_t> bad_fifo_;
  std::deque<Logged> errors_;
  std::deque<Push> pushes_;
  std::deque<RowRead> rows_;
  std::deque<int> free_history_;
  uint64_t rel_taken_[kShards] = {};
  uint64_t rel_events_[kShards] = {};
  uint64_t seals_taken_ = 0;
  uint64_t seal_events_ = 0;
  uint64_t rel_wait_[kShards] = {};
  uint64_t seal_wait_ = 0;

  // Figures
  uint64_t updates_ = 0;
  uint64_t rows_checked_ = 0;
  uint64_t responses_ = 0;
  uint64_t errors_checked_ = 0;
  uint64_t back_to_back_ = 0;
  uint64_t same_row_ = 0;
  uint64_t bad_checked_ = 0;
  uint64_t pushes_checked_ = 0;
  uint64_t retire_stalls_ = 0;
  uint64_t resets_ = 0;
  uint32_t last_sb_ = 0xFFFFFFFF;
  uint64_t last_choice_ = 0;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // Choose a superblock, mostly from a small set so that updates collide
  uint32_t pick_sb() {
    int draw = int(rng_() % 100);
    if (draw < 35) return hot_[rng_() % hot_.size()];
    if (draw < 80) return warm_[rng_() % warm_.size()];
    return uint32_t(rng_() % 4096);
  }

  uint32_t make_ppa(uint32_t sb) { return (sb << 20) | uint32_t(rng_() & 0xFFFFF); }

  void pick_phase() {
    release_percent_ = int(rng_() % 90) + 5;
    client_percent_ = int(rng_() % 60) + 5;
    read_percent_ = int(rng_() % 80);
    pass_mode_ = chance(40);
    int style = int(rng_() % 4);
    if (style == 0) {
      retire_percent_ = 30;
      bad_ready_percent_ = 5;
    } else if (style == 1) {
      retire_percent_ = 1;
      bad_ready_percent_ = 100;
    } else {
      retire_percent_ = 3;
      bad_ready_percent_ = 50 + int(rng_() % 50);
    }
  }

  Request random_request() {
    Request request;
    int draw = int(rng_() % 100);
    if (draw < 15) {
      request.op = kRead;
    } else if (draw < 45) {
      request.op = kSet;
    } else if (draw < 65) {
      request.op = kWrite;
    } else if (draw < 85) {
      request.op = kAdd;
    } else if (draw < 97) {
      request.op = kRetire;
    } else {
      request.op = 5 + int(rng_() % 3);
    }
    request.sb = pick_sb();
    request.state = chance(25) ? kFree : int(rng_() % 8);
    int mask_style = int(rng_() % 3);
    request.expect = mask_style == 0 ? 0xFF : mask_style == 1 ? uint32_t(1u << (rng_() % 8))
                                                               : uint32_t(rng_() & 0xFF);
    if (request.op == kRetire) {
      request.arg = make_ppa(request.sb);
    } else if (request.op == kWrite) {
      request.arg = chance(50) ? uint32_t(rng_() % 200) : uint32_t(rng_());
    } else {
      int32_t change = int32_t(rng_() % 41) - 20;
      request.arg = chance(90) ? uint32_t(change) : uint32_t(rng_());
    }
    return request;
  }

  // Assert reset with a falling edge, so it fires even from a random power-up
  // state
  void reset(int cycles) {
    resets_++;
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      // Offer traffic in reset, which must not be taken
      dut_->rel_valid = rng_() & 0xF;
      dut_->seal_valid = rng_() & 1;
      dut_->se_tb_valid = rng_() & 1;
      dut_->mv_tb_valid = rng_() & 1;
      dut_->er_tb_valid = rng_() & 1;
      dut_->cr_tb_valid = rng_() & 1;
      dut_->se_rd_valid = rng_() & 1;
      dut_->bad_ready = rng_() & 1;
      dut_->eval();
      if (dut_->rel_ready || dut_->seal_ready || dut_->tb_se_ready || dut_->tb_mv_ready ||
          dut_->tb_er_ready || dut_->tb_cr_ready || dut_->tb_se_rd_ready || dut_->tb_init_done ||
          dut_->bad_valid || dut_->tb_err_valid || dut_->tb_free_push_valid ||
          dut_->tb_se_rd_data_valid || dut_->tb_free_count != 0)
        report_.fail("input ready or output valid in reset");
      dut_->clk = 1;
      context_->timeInc(1);
      dut_->eval();
      dut_->clk = 0;
      context_->timeInc(1);
      dut_->eval();
      report_.cycle++;
    }
    dut_->rst_n = 1;
    dut_->eval();

    // Forget everything in flight
    for (int s = 0; s < kShards; s++) {
      rel_offer_[s].clear();
      rel_fifo_[s].clear();
      rel_taken_[s] = rel_events_[s] = 0;
      rel_wait_[s] = 0;
    }
    seal_offer_.clear();
    seal_held_ = false;
    seals_taken_ = seal_events_ = 0;
    seal_wait_ = 0;
    for (auto& client : clients_) client = Client();
    rd_offering_ = false;
    rd_refused_ = false;
    bad_fifo_.clear();
    errors_.clear();
    pushes_.clear();
    rows_.clear();
    free_history_.clear();
    model_.clear();
    last_sb_ = 0xFFFFFFFF;
    hold_ = false;
    hold_left_ = 0;

    // Offer on every input through the sweep, so the first cycle after it
    // takes an access
    for (int s = 0; s < kShards; s++) rel_offer_[s].push_back({make_ppa(pick_sb()), kOverwritten});
    seal_offer_.push_back({pick_sb(), 1});
    for (auto& client : clients_) {
      client.offering = true;
      client.request = random_request();
    }
    rd_offering_ = true;
    rd_row_ = int(rng_() % kRows);

    // Sweep
    int sweep = 0;
    for (;;) {
      drive();
      dut_->eval();
      if (dut_->tb_init_done) {
        break;
      }
      if (dut_->rel_ready || dut_->seal_ready || dut_->tb_se_ready || dut_->tb_mv_ready ||
          dut_->tb_er_ready || dut_->tb_cr_ready || dut_->tb_se_rd_ready)
        report_.fail("input ready before the sweep ended");
      tick();
      if (++sweep > kSweepLimit) {
        report_.fail("sweep did not end within %d cycles", kSweepLimit);
        break;
      }
    }
    if (resets_ == 1) report_.note("sweep took %d cycles", sweep);

  }

  void tick() {
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  // Offer new traffic and hold what was not taken
  void drive() {
    if (hold_left_ > 0) {
      hold_left_--;
    } else if (!stop_ && chance(1) && chance(20)) {
      hold_ = !hold_;
      hold_left_ = int(rng_() % 300);
    }
    dut_->cr_hold = hold_;

    for (int s = 0; s < kShards; s++) {
      if (!stop_ && rel_offer_[s].empty() && chance(release_percent_)) {
        Release release;
        release.ppa = make_ppa(pick_sb());
        release.reason = chance(retire_percent_) ? kRetired : int(rng_() % 5);
        if (release.reason == kRetired && !chance(retire_percent_)) release.reason = kOverwritten;
        rel_offer_[s].push_back(release);
      }
    }
    uint32_t rel_valid = 0;
    for (int s = 0; s < kShards; s++) {
      if (!rel_offer_[s].empty()) {
        rel_valid |= 1u << s;
        dut_->rel_ppa[s] = rel_offer_[s].front().ppa;
      } else {
        dut_->rel_ppa[s] = uint32_t(rng_());
      }
    }
    dut_->rel_valid = rel_valid;
    uint32_t reasons = 0;
    for (int s = 0; s < kShards; s++)
      reasons |= uint32_t(rel_offer_[s].empty() ? rng_() % 8 : rel_offer_[s].front().reason)
                 << (3 * s);
    dut_->rel_reason = reasons;

    if (!stop_ && seal_offer_.empty() && chance(release_percent_ / 4)) {
      Seal seal;
      seal.sb = pick_sb();
      seal.count = chance(80) ? uint32_t(rng_() % 64) : uint32_t(rng_() & 0x1FFFFF);
      seal_offer_.push_back(seal);
    }
    dut_->seal_valid = !seal_offer_.empty();
    dut_->seal_sb = seal_offer_.empty() ? 0 : seal_offer_.front().sb;
    dut_->seal_count = seal_offer_.empty() ? 0 : seal_offer_.front().count;

    for (int c = 0; c < kClients; c++) {
      Client& client = clients_[c];
      if (!client.offering && !client.waiting) {
        if (client.gap > 0) {
          client.gap--;
        } else if (!stop_ && chance(client_percent_)) {
          client.offering = true;
          client.request = random_request();
        }
      }
    }
    drive_client(0, dut_->se_tb_valid, dut_->se_tb_op, dut_->se_tb_sb, dut_->se_tb_state,
                 dut_->se_tb_expect, dut_->se_tb_arg);
    drive_client(1, dut_->mv_tb_valid, dut_->mv_tb_op, dut_->mv_tb_sb, dut_->mv_tb_state,
                 dut_->mv_tb_expect, dut_->mv_tb_arg);
    drive_client(2, dut_->er_tb_valid, dut_->er_tb_op, dut_->er_tb_sb, dut_->er_tb_state,
                 dut_->er_tb_expect, dut_->er_tb_arg);
    drive_client(3, dut_->cr_tb_valid, dut_->cr_tb_op, dut_->cr_tb_sb, dut_->cr_tb_state,
                 dut_->cr_tb_expect, dut_->cr_tb_arg);

    if (!rd_offering_ && !stop_) {
      if (pass_mode_) {
        rd_offering_ = true;
        rd_row_ = pass_row_;
        pass_row_ = (pass_row_ + 1) % kRows;
      } else if (chance(read_percent_)) {
        rd_offering_ = true;
        rd_row_ = int(chance(50) ? hot_[rng_() % hot_.size()] / 4 : rng_() % kRows);
      }
    }
    dut_->se_rd_valid = rd_offering_;
    dut_->se_rd_row = rd_offering_ ? rd_row_ : int(rng_() % kRows);

    bad_ready_ = chance(bad_ready_percent_);
    dut_->bad_ready = bad_ready_;
  }

  template <typename V, typename O, typename S, typename T, typename E, typename A>
  void drive_client(int c, V& valid, O& op, S& sb, T& state, E& expect, A& arg) {
    const Client& client = clients_[c];
    valid = client.offering;
    const Request& request = client.request;
    op = client.offering ? request.op : int(rng_() % 8);
    sb = client.offering ? request.sb : uint32_t(rng_() % 4096);
    state = client.offering ? request.state : int(rng_() % 8);
    expect = client.offering ? request.expect : uint32_t(rng_() & 0xFF);
    arg = client.offering ? request.arg : uint32_t(rng_());
  }

  void step() {
    drive();
    dut_->eval();
    check_outputs();
    check_choice();
    take_inputs();
    tick();
  }

  // Check the registered outputs of this cycle
  void check_outputs() {
    uint64_t now = report_.cycle;

    // Client responses
    const uint8_t rsp_valid[kClients] = {dut_->tb_se_rsp_valid, dut_->tb_mv_rsp_valid,
                                         dut_->tb_er_rsp_valid, dut_->tb_cr_rsp_valid};
    const uint8_t rsp_ok[kClients] = {dut_->tb_se_rsp_ok, dut_->tb_mv_rsp_ok,
                                      dut_->tb_er_rsp_ok, dut_->tb_cr_rsp_ok};
    const uint8_t rsp_state[kClients] = {dut_->tb_se_rsp_state, dut_->tb_mv_rsp_state,
                                         dut_->tb_er_rsp_state, dut_->tb_cr_rsp_state};
    const uint32_t rsp_count[kClients] = {dut_->tb_se_rsp_count, dut_->tb_mv_rsp_count,
                                          dut_->tb_er_rsp_count, dut_->tb_cr_rsp_count};
    for (int c = 0; c < kClients; c++) {
      Client& client = clients_[c];
      if (rsp_valid[c]) {
        if (client.expect.empty()) {
          report_.fail("%s: response with no request outstanding", kClientNames[c]);
          continue;
        }
        Response want = client.expect.front();
        client.expect.pop_front();
        client.waiting = false;
        client.gap = int(rng_() % 4);
        responses_++;
        if (now < want.chosen + 2)
          report_.fail("%s: response %llu cycles after the take", kClientNames[c],
                       (unsigned long long)(now - want.chosen));
        int32_t count = wrap_count(rsp_count[c]);
        if (rsp_ok[c] != want.ok || rsp_state[c] != want.state || count != want.count)
          report_.fail("%s: response ok %d state %d count %d, model ok %d state %d count %d",
                       kClientNames[c], rsp_ok[c], rsp_state[c], count, want.ok, want.state,
                       want.count);
      } else if (!client.expect.empty() && now > client.expect.front().chosen + kResponseLimit) {
        report_.fail("%s: no response %d cycles after the take", kClientNames[c],
                     kResponseLimit);
        client.expect.pop_front();
        client.waiting = false;
      }
    }

    // Errors in update order
    if (dut_->tb_err_valid) {
      if (errors_.empty()) {
        report_.fail("error code %d detail %08x not expected", dut_->tb_err_code,
                     dut_->tb_err_info);
      } else {
        Logged want = errors_.front();
        errors_.pop_front();
        errors_checked_++;
        if (dut_->tb_err_code != want.code || dut_->tb_err_info != want.info)
          report_.fail("error code %d detail %08x, model code %d detail %08x", dut_->tb_err_code,
                       dut_->tb_err_info, want.code, want.info);
      }
    } else if (!errors_.empty() && now > errors_.front().chosen + kOutputLimit) {
      report_.fail("error code %d detail %08x not logged", errors_.front().code,
                   errors_.front().info);
      errors_.pop_front();
    }

    // Free pushes
    if (dut_->tb_free_push_valid) {
      if (pushes_.empty()) {
        report_.fail("free push of %d not expected", dut_->tb_free_push_sb);
      } else {
        if (dut_->tb_free_push_sb != pushes_.front().sb)
          report_.fail("free push of %d, model %d", dut_->tb_free_push_sb, pushes_.front().sb);
        pushes_.pop_front();
        pushes_checked_++;
      }
    } else if (!pushes_.empty() && now > pushes_.front().chosen + kResponseLimit) {
      report_.fail("free push of %d missing", pushes_.front().sb);
      pushes_.pop_front();
    }

    // Bad-page output
    if (dut_->bad_valid != !bad_fifo_.empty()) {
      report_.fail("bad_valid %d with %zu PPAs retired", dut_->bad_valid, bad_fifo_.size());
    } else if (dut_->bad_valid) {
      if (dut_->bad_ppa != bad_fifo_.front())
        report_.fail("bad PPA %08x, model %08x", dut_->bad_ppa, bad_fifo_.front());
      if (bad_ready_) {
        bad_fifo_.pop_front();
        bad_checked_++;
      }
    }

    // Row reads
    if (!rows_.empty() && rows_.front().due == now) {
      RowRead want = rows_.front();
      rows_.pop_front();
      if (!dut_->tb_se_rd_data_valid) {
        report_.fail("row %d not returned two cycles after its grant", want.row);
      } else {
        rows_checked_++;
        for (int lane = 0; lane < 4; lane++) {
          uint32_t bits = 0;
          for (int bit = 0; bit < 25; bit++) {
            int at = 25 * lane + bit;
            bits |= ((dut_->tb_se_rd_data[at / 32] >> (at % 32)) & 1u) << bit;
          }
          int state = int(bits >> 22);
          int32_t count = wrap_count(bits & 0x3FFFFF);
          if (state != want.lanes[lane].state || count != want.lanes[lane].count)
            report_.fail("row %d lane %d state %d count %d, model state %d count %d", want.row,
                         lane, state, count, want.lanes[lane].state, want.lanes[lane].count);
        }
      }
    } else if (dut_->tb_se_rd_data_valid) {
      report_.fail("row data with no read granted two cycles before");
    }

    // Free count, which may trail the model by a few cycles
    free_history_.push_back(model_.free_count);
    if (int(free_history_.size()) > kFreeCountLag) free_history_.pop_front();
    bool seen = false;
    bool settled = true;
    for (int value : free_history_) {
      seen |= value == int(dut_->tb_free_count);
      settled &= value == free_history_.back();
    }
    if (!seen || (settled && int(free_history_.size()) == kFreeCountLag &&
                  int(dut_->tb_free_count) != model_.free_count))
      report_.fail("free count %d, model %d", dut_->tb_free_count, model_.free_count);

    // Events, which may trail the takes by one cycle
    for (int s = 0; s < kShards; s++) {
      if ((dut_->tb_evt_release >> s) & 1) rel_events_[s]++;
      if (rel_events_[s] > rel_taken_[s] || rel_events_[s] + 1 < rel_taken_[s])
        report_.fail("lane %d: %llu release events for %llu releases taken", s,
                     (unsigned long long)rel_events_[s], (unsigned long long)rel_taken_[s]);
    }
    if (dut_->tb_evt_seal) seal_events_++;
    if (seal_events_ > seals_taken_ || seal_events_ + 1 < seals_taken_)
      report_.fail("%llu seal events for %llu seals taken", (unsigned long long)seal_events_,
                   (unsigned long long)seals_taken_);
  }

  // Check the readies and apply the chosen update to the model
  void check_choice() {
    uint64_t now = report_.cycle;
    uint32_t grant = dut_->rootp->bza_gc_table__DOT__grant;
    bool bad_full = bad_fifo_.size() >= kBadDepth;
    const uint8_t client_valid[kClients] = {dut_->se_tb_valid, dut_->mv_tb_valid,
                                            dut_->er_tb_valid, dut_->cr_tb_valid};
    const uint8_t client_ready[kClients] = {dut_->tb_se_ready, dut_->tb_mv_ready,
                                            dut_->tb_er_ready, dut_->tb_cr_ready};

    if (!dut_->tb_init_done) report_.fail("tb_init_done fell outside reset");
    if (grant & (grant - 1)) report_.fail("two updates chosen at once: %03x", grant);
    if (grant && rd_refused_) report_.fail("update chosen after a refused row read");
    if (dut_->tb_se_rd_ready != (grant == 0))
      report_.fail("row read ready %d with updates chosen %03x", dut_->tb_se_rd_ready, grant);

    // Input readies
    for (int s = 0; s < kShards; s++) {
      bool want = rel_fifo_[s].size() < kRelDepth && !hold_;
      if (((dut_->rel_ready >> s) & 1) != want)
        report_.fail("lane %d: rel_ready %d with %zu held, hold %d", s,
                     (dut_->rel_ready >> s) & 1, rel_fifo_[s].size(), hold_);
    }
    if (dut_->seal_ready != (!seal_held_ && !hold_))
      report_.fail("seal_ready %d with the register %s, hold %d", dut_->seal_ready,
                   seal_held_ ? "full" : "empty", hold_);
    for (int c = 0; c < kClients; c++) {
      bool granted = (grant >> (kSealSource + 1 + c)) & 1;
      if (client_ready[c] != granted || (granted && !client_valid[c]))
        report_.fail("%s: ready %d, valid %d, chosen %d", kClientNames[c], client_ready[c],
                     client_valid[c], granted);
    }

    // Every waiting source is chosen within a bound
    for (int s = 0; s < kShards; s++) {
      bool blocked = !rel_fifo_[s].empty() && rel_fifo_[s].front().reason == kRetired && bad_full;
      rel_wait_[s] = (rel_fifo_[s].empty() || blocked) ? 0 : rel_wait_[s] + 1;
      if (blocked) retire_stalls_++;
      if (rel_wait_[s] > kWaitLimit) report_.fail("lane %d head not chosen", s);
    }
    seal_wait_ = seal_held_ ? seal_wait_ + 1 : 0;
    if (seal_wait_ > kWaitLimit) report_.fail("held seal not chosen");
    for (int c = 0; c < kClients; c++) {
      Client& client = clients_[c];
      bool blocked = client.request.op == kRetire && bad_full;
      client.since = (!client.offering || blocked) ? 0 : client.since + 1;
      if (client.since > kWaitLimit)
        report_.fail("%s: request not taken within %d cycles", kClientNames[c], kWaitLimit);
    }

    // Apply the chosen update
    if (grant) {
      int source = __builtin_ctz(grant);
      int kind = source < kShards ? 0 : source == kSealSource ? 1 : 2;
      Request request;
      uint32_t ppa = 0;
      uint32_t seal_count = 0;
      int client = -1;
      if (kind == 0) {
        if (rel_fifo_[source].empty()) {
          report_.fail("lane %d chosen with nothing held", source);
          return;
        }
        Release release = rel_fifo_[source].front();
        rel_fifo_[source].pop_front();
        rel_wait_[source] = 0;
        ppa = release.ppa;
        request.sb = ppa >> 20;
        if (release.reason == kRetired) {
          if (bad_full) report_.fail("lane %d RETIRED release chosen with the FIFO full", source);
          bad_fifo_.push_back(ppa);
        }
      } else if (kind == 1) {
        if (!seal_held_) {
          report_.fail("seal chosen with nothing held");
          return;
        }
        seal_held_ = false;
        request.sb = seal_reg_.sb;
        seal_count = seal_reg_.count;
      } else {
        client = source - kSealSource - 1;
        Client& port = clients_[client];
        if (!port.offering) {
          report_.fail("%s: chosen with no request", kClientNames[client]);
          return;
        }
        request = port.request;
        port.offering = false;
        port.waiting = true;
        if (request.op == kRetire) {
          if (bad_full) report_.fail("%s: RETIRE chosen with the FIFO full", kClientNames[client]);
          bad_fifo_.push_back(request.arg);
        }
      }

      bool ok = false;
      int old_state = 0;
      int32_t new_count = 0;
      bool pushed = false;
      std::vector<std::pair<int, uint32_t>> errors;
      model_.apply(kind, request, ppa, seal_count, &ok, &old_state, &new_count, &errors, &pushed);
      for (auto& error : errors) errors_.push_back({now, error.first, error.second});
      if (pushed) pushes_.push_back({now, request.sb});
      if (client >= 0) clients_[client].expect.push_back({now, ok, old_state, new_count});
      updates_++;
      uint32_t index = request.sb % SBS;
      if (last_choice_ + 1 == now && last_sb_ != 0xFFFFFFFF) {
        if (last_sb_ == index) back_to_back_++;
        if (last_sb_ / 4 == index / 4) same_row_++;
      }
      last_sb_ = index;
      last_choice_ = now;
    }

    // Row read
    bool rd_grant = dut_->se_rd_valid && dut_->tb_se_rd_ready;
    rd_refused_ = dut_->se_rd_valid && !dut_->tb_se_rd_ready;
    if (rd_grant) {
      RowRead read;
      read.due = now + 2;
      read.row = rd_row_;
      for (int lane = 0; lane < 4; lane++) read.lanes[lane] = model_.entries[rd_row_ * 4 + lane];
      rows_.push_back(read);
      rd_offering_ = false;
    }
  }

  // Record the transfers at the inputs
  void take_inputs() {
    for (int s = 0; s < kShards; s++) {
      if (((dut_->rel_valid & dut_->rel_ready) >> s) & 1) {
        rel_fifo_[s].push_back(rel_offer_[s].front());
        rel_offer_[s].pop_front();
        rel_taken_[s]++;
      }
    }
    if (dut_->seal_valid && dut_->seal_ready) {
      seal_held_ = true;
      seal_reg_ = seal_offer_.front();
      seal_offer_.pop_front();
      seals_taken_++;
    }
  }

  void finish() {
    for (int s = 0; s < kShards; s++)
      if (!rel_offer_[s].empty() || !rel_fifo_[s].empty())
        report_.fail("lane %d not drained", s);
    if (seal_held_ || !seal_offer_.empty()) report_.fail("seal not drained");
    for (int c = 0; c < kClients; c++)
      if (clients_[c].offering || clients_[c].waiting)
        report_.fail("%s: request not answered", kClientNames[c]);
    if (!errors_.empty()) report_.fail("%zu errors not logged", errors_.size());
    if (!pushes_.empty()) report_.fail("%zu free pushes missing", pushes_.size());
    if (!bad_fifo_.empty()) report_.fail("%zu bad PPAs not given", bad_fifo_.size());
    report_.note("%llu updates, %llu row reads, %llu responses, %llu errors, %llu free pushes, "
                 "%llu bad PPAs checked",
                 (unsigned long long)updates_, (unsigned long long)rows_checked_,
                 (unsigned long long)responses_, (unsigned long long)errors_checked_,
                 (unsigned long long)pushes_checked_, (unsigned long long)bad_checked_);
    report_.note("%llu back-to-back updates of one entry, %llu of one row, %llu RETIRED stall "
                 "cycles, %llu resets",
                 (unsigned long long)back_to_back_, (unsigned long long)same_row_,
                 (unsigned long long)retire_stalls_, (unsigned long long)resets_);

    // Require the cases the test exists for
    if (updates_ < 20000) report_.fail("too few updates");
    if (back_to_back_ < 100) report_.fail("too few back-to-back updates of one entry");
    if (same_row_ < back_to_back_ + 100) report_.fail("too few back-to-back updates of one row");
    if (rows_checked_ < 2000) report_.fail("too few row reads");
    if (pushes_checked_ < 50) report_.fail("too few free pushes");
    if (bad_checked_ < 50) report_.fail("too few bad PPAs");
    if (retire_stalls_ == 0) report_.fail("no RETIRED release waited for the bad-page FIFO");
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 100000;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      cycles = strtoull(argv[i], nullptr, 0);
    }
  }
  Bench bench(seed, argc, argv);
  int status = bench.run(cycles);
  printf("gc_table seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
