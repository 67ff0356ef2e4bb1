// Completion arbiter unit test

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vbza_cpl_arb.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kSources = 3;
constexpr int kIntake = 0;
constexpr int kReader = 1;
constexpr int kJournal = 2;
constexpr uint32_t kOpWrite = 0;
constexpr uint32_t kOpRead = 1;

struct Beat {
  uint32_t tag = 0;
  uint32_t opcode = 0;
  uint32_t status = 0;
  std::array<uint32_t, 4> ppas = {};
  uint32_t mask = 0;
  bool last = true;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_cpl_arb>(context_.get());
    report_.test = "cpl_arb";
    report_.seed = seed;
  }

  int run(uint64_t cycles) {
    reset(4);
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n % 7000 == 6999) {
        report_.note("reset in mid-traffic");
        reset(1 + rng_() % 3);
      }
      step();
      if (n % 5000 == 0) report_.note("%d beats checked", beats_out_);
    }
    stop_ = true;
    for (int n = 0; n < 500; n++) step();
    for (int s = 0; s < kSources; s++)
      if (!expect_[s].empty() || !offer_[s].empty()) report_.fail("source %d not drained", s);
    report_.note("%d beats and %d reader runs checked", beats_out_, runs_);
    if (beats_out_ < 5000) report_.fail("too little traffic");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_cpl_arb> dut_;
  bza::Reporter report_;
  std::deque<Beat> offer_[kSources];   // beats the source still has to hand over
  std::deque<Beat> expect_[kSources];  // beats taken, not yet seen at the output
  bool stop_ = false;
  bool out_ready_ = false;
  bool in_run_ = false;
  int run_source_ = -1;
  int last_source_ = -1;
  int beats_out_ = 0;
  int runs_ = 0;
  uint32_t next_tag_[kSources] = {0x0000, 0x4000, 0x8000};

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->in_cpl_valid = 0;
    dut_->rd_cpl_valid = 0;
    dut_->jw_cpl_valid = 0;
    dut_->cpl_ready = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->cpl_valid || dut_->ca_in_cpl_ready || dut_->ca_rd_cpl_ready || dut_->ca_jw_cpl_ready)
        report_.fail("valid or ready high in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    for (int s = 0; s < kSources; s++) {
      offer_[s].clear();
      expect_[s].clear();
    }
    in_run_ = false;
    run_source_ = -1;
    last_source_ = -1;
  }

  void refill() {
    if (stop_) return;
    if (offer_[kIntake].empty() && chance(30)) {
      Beat b;
      b.tag = next_tag_[kIntake]++ & 0x3FFF;
      b.opcode = rng_() & 1;
      b.status = 1;
      offer_[kIntake].push_back(b);
    }
    if (offer_[kJournal].empty() && chance(30)) {
      Beat b;
      b.tag = 0x8000 | (next_tag_[kJournal]++ & 0x7FFF);
      b.opcode = kOpWrite;
      b.status = rng_() % 4;
      offer_[kJournal].push_back(b);
    }
    if (offer_[kReader].empty() && chance(30)) {
      int beats = 1 + int(rng_() % 8);
      uint32_t tag = 0x4000 | (next_tag_[kReader]++ & 0x3FFF);
      for (int i = 0; i < beats; i++) {
        Beat b;
        b.tag = tag;
        b.opcode = kOpRead;
        b.status = (rng_() % 5 == 0) ? 2 : 0;
        for (auto& p : b.ppas) p = uint32_t(rng_());
        b.mask = rng_() & 0xF;
        b.last = (i == beats - 1);
        offer_[kReader].push_back(b);
      }
    }
  }

  void drive() {
    refill();
    // A reader may pause between the beats of a run
    bool v[kSources];
    for (int s = 0; s < kSources; s++) v[s] = !offer_[s].empty() && chance(85);
    dut_->in_cpl_valid = v[kIntake];
    if (v[kIntake]) {
      const Beat& b = offer_[kIntake].front();
      dut_->in_cpl_tag = b.tag;
      dut_->in_cpl_opcode = b.opcode;
      dut_->in_cpl_status = b.status;
    }
    dut_->jw_cpl_valid = v[kJournal];
    if (v[kJournal]) {
      const Beat& b = offer_[kJournal].front();
      dut_->jw_cpl_tag = b.tag;
      dut_->jw_cpl_status = b.status;
    }
    dut_->rd_cpl_valid = v[kReader];
    if (v[kReader]) {
      const Beat& b = offer_[kReader].front();
      dut_->rd_cpl_tag = b.tag;
      dut_->rd_cpl_status = b.status;
      for (int k = 0; k < 4; k++) dut_->rd_cpl_ppas[k] = b.ppas[k];
      dut_->rd_cpl_mask = b.mask;
      dut_->rd_cpl_last = b.last;
    }
    out_ready_ = chance(70);
    dut_->cpl_ready = out_ready_;
  }

  void sample() {
    uint8_t valid[kSources] = {dut_->in_cpl_valid, dut_->rd_cpl_valid, dut_->jw_cpl_valid};
    uint8_t ready[kSources] = {dut_->ca_in_cpl_ready, dut_->ca_rd_cpl_ready, dut_->ca_jw_cpl_ready};
    int taken = -1;
    for (int s = 0; s < kSources; s++) {
      if (valid[s] && ready[s]) {
        if (taken >= 0) report_.fail("sources %d and %d taken in one cycle", taken, s);
        taken = s;
      }
    }
    if (taken >= 0) {
      Beat b = offer_[taken].front();
      offer_[taken].pop_front();
      expect_[taken].push_back(b);
      bool run_start = !(taken == kReader && in_run_);
      if (run_start) {
        // Round robin: the run goes to the first valid source after the last run's source
        if (last_source_ >= 0) {
          int expect = -1;
          for (int k = 1; k <= kSources && expect < 0; k++) {
            int s = (last_source_ + k) % kSources;
            if (valid[s]) expect = s;
          }
          if (taken != expect) report_.fail("source %d granted, round robin gives %d", taken, expect);
        }
        last_source_ = taken;
        if (taken == kReader) runs_++;
      }
      if (taken == kReader) in_run_ = !b.last;
    } else if (in_run_) {
      for (int s = 0; s < kSources; s++)
        if (s != kReader && valid[s] && ready[s]) report_.fail("reader run interrupted");
    }

    if (dut_->cpl_valid && out_ready_) {
      int source = (dut_->cpl_tag & 0x8000) ? kJournal : (dut_->cpl_tag & 0x4000) ? kReader : kIntake;
      if (run_source_ == kReader && source != kReader) report_.fail("reader run split at the output");
      if (expect_[source].empty()) {
        report_.fail("unexpected beat with tag %04x", dut_->cpl_tag);
      } else {
        Beat b = expect_[source].front();
        expect_[source].pop_front();
        bool ppas_ok = true;
        for (int k = 0; k < 4; k++) ppas_ok &= (dut_->cpl_ppas[k] == b.ppas[k]);
        if (dut_->cpl_tag != b.tag || dut_->cpl_opcode != b.opcode || dut_->cpl_status != b.status ||
            !ppas_ok || dut_->cpl_mask != b.mask || dut_->cpl_last != b.last)
          report_.fail("beat of source %d tag %04x differs: opcode %d status %d mask %x last %d", source,
                       b.tag, dut_->cpl_opcode, dut_->cpl_status, dut_->cpl_mask, dut_->cpl_last);
        run_source_ = (source == kReader && !b.last) ? kReader : -1;
        beats_out_++;
      }
    }
  }

  void step() {
    drive();
    dut_->eval();
    sample();
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 30000;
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
  printf("cpl_arb seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
