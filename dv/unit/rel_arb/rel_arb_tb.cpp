// Release arbiter unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vbza_rel_arb.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kSources = 3;
constexpr int kApply = 0;
constexpr int kJournal = 1;
constexpr int kReplay = 2;

struct Release {
  uint32_t ppa = 0;
  uint32_t reason = 0;
  uint64_t seq = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_rel_arb>(context_.get());
    report_.test = "rel_arb";
    report_.seed = seed;
  }

  int run(uint64_t cycles) {
    reset(4);
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n % 6000 == 5999) {
        report_.note("reset in mid-traffic");
        reset(1 + rng_() % 3);
      }
      step();
      if (n % 5000 == 0) report_.note("%d releases checked", released_);
    }
    stop_ = true;
    for (int n = 0; n < 200; n++) step();
    for (int s = 0; s < kSources; s++)
      if (!expect_[s].empty() || !offer_[s].empty()) report_.fail("source %d not drained", s);
    report_.note("%d releases checked", released_);
    if (released_ < 5000) report_.fail("too little traffic");
    for (int s = 0; s < kSources; s++)
      if (held_cycles_[s] == 0) report_.fail("source %d never held a release", s);
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_rel_arb> dut_;
  bza::Reporter report_;
  std::deque<Release> offer_[kSources];
  std::deque<Release> expect_[kSources];
  bool stop_ = false;
  bool out_ready_ = false;
  int last_source_ = -1;
  int released_ = 0;
  uint64_t held_cycles_[kSources] = {};
  uint32_t serial_ = 0;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->ap_rel_valid = 0;
    dut_->jw_rel_valid = 0;
    dut_->rp_rel_valid = 0;
    dut_->rel_ready = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->rel_valid || dut_->ra_ap_rel_ready || dut_->ra_jw_rel_ready || dut_->ra_rp_rel_ready)
        report_.fail("valid or ready high in reset");
      if (dut_->ra_ap_rel_held || dut_->ra_jw_rel_held || dut_->ra_rp_rel_held)
        report_.fail("held flag high in reset");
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
    last_source_ = -1;
  }

  void drive() {
    for (int s = 0; s < kSources; s++) {
      // Replay offers only now and then, so it still finds the other sources idle
      int percent = (s == kReplay) ? 10 : 45;
      if (!stop_ && offer_[s].empty() && chance(percent)) {
        Release r;
        // The source is coded in the top PPA bits so the output can be matched
        r.ppa = (uint32_t(s) << 30) | (serial_++ & 0x3FFFFFFF);
        r.reason = uint32_t(rng_() % 5);
        r.seq = rng_();
        offer_[s].push_back(r);
      }
    }
    bool ap = !offer_[kApply].empty();
    bool jw = !offer_[kJournal].empty();
    bool rp = !offer_[kReplay].empty();
    dut_->ap_rel_valid = ap;
    if (ap) {
      dut_->ap_rel_ppa = offer_[kApply].front().ppa;
      dut_->ap_rel_reason = offer_[kApply].front().reason;
      dut_->ap_rel_seq = offer_[kApply].front().seq;
    }
    dut_->jw_rel_valid = jw;
    if (jw) {
      dut_->jw_rel_ppa = offer_[kJournal].front().ppa;
      dut_->jw_rel_reason = offer_[kJournal].front().reason;
      dut_->jw_rel_seq = offer_[kJournal].front().seq;
    }
    dut_->rp_rel_valid = rp;
    if (rp) {
      dut_->rp_rel_ppa = offer_[kReplay].front().ppa;
      dut_->rp_rel_reason = offer_[kReplay].front().reason;
      dut_->rp_rel_seq = offer_[kReplay].front().seq;
    }
    // Hold the port back for long stretches too, so the output stage fills
    out_ready_ = (report_.cycle / 500) % 4 == 3 ? chance(5) : chance(70);
    dut_->rel_ready = out_ready_;
  }

  void sample() {
    uint8_t valid[kSources] = {dut_->ap_rel_valid, dut_->jw_rel_valid, dut_->rp_rel_valid};
    uint8_t ready[kSources] = {dut_->ra_ap_rel_ready, dut_->ra_jw_rel_ready, dut_->ra_rp_rel_ready};
    uint8_t held[kSources] = {dut_->ra_ap_rel_held, dut_->ra_jw_rel_held, dut_->ra_rp_rel_held};

    // Check that a source is held exactly while a release it handed over waits
    for (int s = 0; s < kSources; s++) {
      if (bool(held[s]) != !expect_[s].empty())
        report_.fail("source %d held flag %d with %zu releases waiting", s, held[s], expect_[s].size());
      if (held[s]) held_cycles_[s]++;
    }

    int taken = -1;
    for (int s = 0; s < kSources; s++) {
      if (valid[s] && ready[s]) {
        if (taken >= 0) report_.fail("both sources taken in one cycle");
        taken = s;
      }
    }
    if (taken >= 0) {
      // Round robin between apply and journal, replay only when both are idle
      if (taken == kReplay) {
        if (valid[kApply] || valid[kJournal]) report_.fail("replay taken while another source waited");
      } else {
        if (last_source_ >= 0 && valid[1 - last_source_] && taken == last_source_)
          report_.fail("source %d taken twice while the other waited", taken);
        last_source_ = taken;
      }
      expect_[taken].push_back(offer_[taken].front());
      offer_[taken].pop_front();
    }
    if (dut_->rel_valid && out_ready_) {
      int source = int(dut_->rel_ppa >> 30);
      if (expect_[source].empty()) {
        report_.fail("unexpected release of PPA %08x", dut_->rel_ppa);
      } else {
        Release r = expect_[source].front();
        expect_[source].pop_front();
        if (dut_->rel_ppa != r.ppa || dut_->rel_reason != r.reason || dut_->rel_seq != r.seq)
          report_.fail("release %08x reason %d differs from %08x reason %d", dut_->rel_ppa,
                       dut_->rel_reason, r.ppa, r.reason);
        released_++;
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
  uint64_t cycles = 20000;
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
  printf("rel_arb seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
