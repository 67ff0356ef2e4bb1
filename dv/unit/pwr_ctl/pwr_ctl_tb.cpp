// Power input stage unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vbza_pwr_ctl.h"
#include "report.h"
#include "verilated.h"

namespace {

// Reference power input stage: two-flop synchronizer, then a low run that
// reaches the debounce count is taken and a shorter run is a glitch
struct Model {
  int stage1 = 1;
  int stage2 = 1;
  int run = 0;
  bool taken = false;
  bool glitch = false;

  void reset() { *this = Model(); }

  void clock(int pin, int debounce) {
    glitch = false;
    if (!taken) {
      if (!stage2) {
        run++;
        if (run >= debounce) taken = true;
      } else {
        glitch = run > 0;
        run = 0;
      }
    }
    stage2 = stage1;
    stage1 = pin;
  }
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_pwr_ctl>(context_.get());
    report_.test = "pwr_ctl";
    report_.seed = seed;
  }

  int run(int episodes) {
    const int fixed[] = {1, 2, 32, 255};
    for (int e = 0; e < episodes && !report_.stopped(); e++) {
      int debounce = e < 4 ? fixed[e] : 1 + int(rng_() % 255);
      episode(debounce);
    }
    report_.note("%d glitches and %d power fails checked", glitches_, taken_);
    if (glitches_ < 100 || taken_ < 20) report_.fail("too few glitches or power fails");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_pwr_ctl> dut_;
  bza::Reporter report_;
  Model model_;
  int glitches_ = 0;
  int taken_ = 0;

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset(int debounce) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->power_fail_n = 1;
    dut_->cr_debounce = debounce;
    dut_->eval();
    for (int i = 0; i < 3; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->pw_taken || dut_->pw_freeze || dut_->pw_cnt_glitch || dut_->quiesce_done)
        report_.fail("power-loss outputs set in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    model_.reset();
  }

  void cycle(int pin, int debounce) {
    dut_->power_fail_n = pin;
    dut_->eval();
    if (dut_->pw_taken != model_.taken) report_.fail("taken %d expected %d", dut_->pw_taken, model_.taken);
    if (dut_->pw_freeze != model_.taken) report_.fail("freeze differs from taken");
    if (dut_->pw_cnt_glitch != model_.glitch)
      report_.fail("glitch pulse %d expected %d", dut_->pw_cnt_glitch, model_.glitch);
    if (dut_->quiesce_done) report_.fail("quiesce_done raised");
    if (model_.glitch) glitches_++;
    model_.clock(pin, debounce);
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  void episode(int debounce) {
    reset(debounce);
    report_.note("debounce %d", debounce);
    bool was_taken = false;
    // Lows just short of, at and past the debounce count, then more after the take
    for (int pulse = 0; pulse < 40; pulse++) {
      int length;
      switch (rng_() % 4) {
        case 0: length = 1; break;
        case 1: length = std::max(1, debounce - 1); break;
        case 2: length = 1 + int(rng_() % (debounce + 2)); break;
        default: length = (rng_() % 8 == 0) ? debounce + int(rng_() % 3) : 1 + int(rng_() % debounce); break;
      }
      for (int i = 0; i < length; i++) cycle(0, debounce);
      int gap = 1 + int(rng_() % 6);
      for (int i = 0; i < gap; i++) cycle(1, debounce);
      if (model_.taken && !was_taken) {
        was_taken = true;
        taken_++;
      }
    }
    for (int i = 0; i < 10; i++) cycle(1, debounce);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int episodes = 60;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      episodes = atoi(argv[i]);
    }
  }
  Bench bench(seed, argc, argv);
  int status = bench.run(episodes);
  printf("pwr_ctl seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
