// Victim selector unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_gc_select.h"
#include "report.h"
#include "verilated.h"

#ifndef SBS
#define SBS 4096
#endif

namespace {

enum State { kAbsent, kFree, kOpen, kSealed, kVictim, kErasing, kStuck, kBad };

constexpr int kRows = SBS / 4;
constexpr uint64_t kPassLimit = 2100;
constexpr int kClaimLatency = 3;

struct Entry {
  int state = kAbsent;
  int32_t count = 0;
};

struct RowData {
  uint64_t due = 0;
  Entry lanes[4];
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_gc_select>(context_.get());
    report_.test = "gc_select";
    report_.seed = seed;
  }

  int run(uint64_t cycles) {
    reset();
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n % 20000 == 19999) {
        report_.note("reset in mid-traffic");
        reset();
      }
      if (n % 5000 == 0) settings_due_ = true;
      if (settings_due_ && !dut_->se_busy && !dut_->se_victim_valid) {
        settings_due_ = false;
        update_percent_ = chance(25) ? 100 : int(rng_() % 60);
        enable_ = chance(75);
        victim_max_ = chance(80) ? 0x100000 : uint32_t(rng_() % 600);
        report_.note("%llu passes, %llu claims, %llu refused, %llu victims, longest pass %llu",
                     (unsigned long long)passes_, (unsigned long long)claims_,
                     (unsigned long long)refused_, (unsigned long long)victims_,
                     (unsigned long long)longest_pass_);
      }
      step();
    }
    report_.note("%llu passes, %llu claims, %llu refused, %llu victims, %llu forced, longest "
                 "pass %llu cycles",
                 (unsigned long long)passes_, (unsigned long long)claims_,
                 (unsigned long long)refused_, (unsigned long long)victims_,
                 (unsigned long long)forced_passes_, (unsigned long long)longest_pass_);
    if (passes_ < 20) report_.fail("too few passes");
    if (victims_ < 10) report_.fail("too few victims");
    if (refused_ < 2) report_.fail("too few refused claims");
    if (forced_passes_ < 1) report_.fail("no forced pass seen");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_gc_select> dut_;
  bza::Reporter report_;
  std::vector<Entry> table_ = std::vector<Entry>(SBS);
  std::vector<Entry> at_start_ = std::vector<Entry>(SBS);
  std::deque<RowData> rows_;
  std::deque<std::pair<uint64_t, bool>> answers_;
  bool refused_last_ = false;
  bool enable_ = true;
  bool frozen_ = false;
  uint32_t victim_max_ = 0x100000;
  int update_percent_ = 50;
  int free_count_ = 0;
  uint64_t pass_began_ = 0;
  bool in_pass_ = false;
  bool force_only_ = false;
  uint64_t passes_ = 0;
  uint64_t claims_ = 0;
  uint64_t refused_ = 0;
  uint64_t victims_ = 0;
  uint64_t forced_passes_ = 0;
  uint64_t longest_pass_ = 0;
  bool expect_next_pass_ = false;
  bool settings_due_ = true;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  void fill_table() {
    for (auto& entry : table_) {
      entry.state = chance(40) ? kSealed : int(rng_() % 8);
      entry.count = chance(90) ? int32_t(rng_() % 2000) : int32_t(rng_() % 50) - 10;
    }
  }

  void reset() {
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->tb_init_done = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) {
      dut_->tb_se_rd_ready = 1;
      dut_->tb_se_ready = 1;
      dut_->eval();
      if (dut_->se_rd_valid || dut_->se_tb_valid || dut_->se_victim_valid || dut_->se_busy)
        report_.fail("selector active in reset");
      tick();
    }
    dut_->rst_n = 1;
    rows_.clear();
    answers_.clear();
    refused_last_ = false;
    in_pass_ = false;
    force_only_ = false;
    expect_next_pass_ = false;
    fill_table();

    // Hold the sweep for a while, with nothing asked of the table
    for (int i = 0; i < 20; i++) {
      drive(false);
      dut_->eval();
      if (dut_->se_rd_valid || dut_->se_tb_valid) report_.fail("selector active before the sweep");
      tick();
    }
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

  void drive(bool init_done) {
    dut_->tb_init_done = init_done;
    dut_->cr_enable = enable_;
    dut_->cr_gc_low = 16;
    dut_->cr_gc_high = 32;
    dut_->cr_victim_max = victim_max_;
    if (chance(5)) free_count_ = std::max(0, std::min(60, free_count_ + int(rng_() % 7) - 3));
    dut_->tb_free_count = free_count_;
    if (chance(1) && chance(5)) frozen_ = !frozen_;
    dut_->cr_frozen = frozen_;
    dut_->cr_force = init_done && chance(1) && chance(10);
    dut_->er_victim_ready = chance(30);
    dut_->tb_se_ready = chance(60);

    // Emulate the table's read port: an update takes the cycle unless the
    // selector was refused in the cycle before
    bool update = !refused_last_ && chance(update_percent_);
    dut_->tb_se_rd_ready = init_done && !update;

    // Return rows and claim answers
    dut_->tb_se_rd_data_valid = 0;
    for (int word = 0; word < 4; word++) dut_->tb_se_rd_data[word] = uint32_t(rng_());
    if (!rows_.empty() && rows_.front().due == report_.cycle) {
      dut_->tb_se_rd_data_valid = 1;
      for (int word = 0; word < 4; word++) dut_->tb_se_rd_data[word] = 0;
      for (int lane = 0; lane < 4; lane++) {
        uint32_t bits = (uint32_t(rows_.front().lanes[lane].state) << 22) |
                        (uint32_t(rows_.front().lanes[lane].count) & 0x3FFFFF);
        for (int bit = 0; bit < 25; bit++) {
          int at = 25 * lane + bit;
          if ((bits >> bit) & 1) dut_->tb_se_rd_data[at / 32] |= 1u << (at % 32);
        }
      }
      rows_.pop_front();
    }
    dut_->tb_se_rsp_valid = 0;
    dut_->tb_se_rsp_ok = 0;
    if (!answers_.empty() && answers_.front().first == report_.cycle) {
      dut_->tb_se_rsp_valid = 1;
      dut_->tb_se_rsp_ok = answers_.front().second;
      answers_.pop_front();
    }

    // Counts of SEALED superblocks only fall
    for (int i = 0; i < 2; i++) {
      Entry& entry = table_[rng_() % SBS];
      if (entry.state == kSealed && chance(50)) entry.count--;
    }
  }

  void step() {
    drive(true);
    dut_->eval();
    uint64_t now = report_.cycle;

    if (dut_->se_evt_pass) {
      if (!in_pass_) report_.fail("pass ended without one running");
      passes_++;
      if (force_only_) forced_passes_++;
      uint64_t length = now - pass_began_;
      if (length > longest_pass_) longest_pass_ = length;
      if (update_percent_ >= 50 && length > kPassLimit)
        report_.fail("pass took %llu cycles", (unsigned long long)length);
      in_pass_ = false;
    }

    // Row reads
    bool take = dut_->se_rd_valid && dut_->tb_se_rd_ready;
    refused_last_ = dut_->se_rd_valid && !dut_->tb_se_rd_ready;
    if (take) {
      int row = dut_->se_rd_row;
      if (row == 0) {
        in_pass_ = true;
        pass_began_ = now;
        at_start_ = table_;
        force_only_ = !dut_->se_collecting;
      }
      RowData data;
      data.due = now + 2;
      for (int lane = 0; lane < 4; lane++) data.lanes[lane] = table_[row * 4 + lane];
      rows_.push_back(data);
    }
    if (expect_next_pass_ && !dut_->se_rd_valid)
      report_.fail("no pass started after the victim was taken");
    expect_next_pass_ = false;

    // Claims
    if (dut_->se_tb_valid && dut_->tb_se_ready) {
      uint32_t sb = dut_->se_tb_sb;
      claims_++;
      if (sb >= SBS) {
        report_.fail("claim of superblock %u", sb);
      } else {
        // The result is no higher than any entry that stayed SEALED
        for (int i = 0; i < SBS; i++) {
          if (at_start_[i].state == kSealed && table_[i].state == kSealed &&
              table_[sb].count > at_start_[i].count)
            report_.fail("claim of %u with count %d above %d of superblock %d", sb,
                         table_[sb].count, at_start_[i].count, i);
        }
        if (table_[sb].count > int32_t(victim_max_))
          report_.fail("claim of %u with count %d above the limit", sb, table_[sb].count);
        // Take some claims away before they land
        if (chance(15)) table_[sb].state = kStuck;
        bool ok = table_[sb].state == kSealed;
        if (ok) table_[sb].state = kVictim;
        if (!ok) refused_++;
        answers_.push_back({now + kClaimLatency, ok});
      }
    }

    // Victim handoff
    if (dut_->se_victim_valid && dut_->er_victim_ready) {
      victims_++;
      if (table_[dut_->se_victim_sb % SBS].state != kVictim)
        report_.fail("victim %u was not claimed", dut_->se_victim_sb);
      expect_next_pass_ = dut_->se_collecting && !frozen_;
    }
    tick();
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
  printf("gc_select seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
