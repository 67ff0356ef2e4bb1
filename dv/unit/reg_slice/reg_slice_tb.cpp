// Register slice unit test

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>

#include "Vbza_reg_slice.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kWidth = WIDTH;
constexpr int kWords = (kWidth + 31) / 32;
constexpr int kDepth = 2;

using Word = std::array<uint32_t, kWords>;

// Traffic phases as percentages of input valid and output ready
struct Phase {
  const char* name;
  int in_percent;
  int out_percent;
};

constexpr int kPhaseCycles = 700;
constexpr Phase kPhases[] = {
    {"input heavy", 90, 30},   {"output heavy", 30, 90}, {"balanced", 60, 60},
    {"full rate", 100, 100},   {"stalling", 100, 50},    {"sparse", 15, 15},
};
constexpr int kFullRate = 3;

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_reg_slice>(context_.get());
    report_.test = "reg_slice";
    report_.seed = seed;
  }

  int run(uint64_t cycles) {
    report_.note("width %d, %llu cycles", kWidth, (unsigned long long)cycles);
    reset(4);
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n % 5000 == 4999 && n + 100 < cycles) {
        report_.note("reset in mid-traffic with %zu words held", model_.size());
        reset(1 + rng_() % 3);
      }
      phase_ = int((n / kPhaseCycles) % (sizeof(kPhases) / sizeof(kPhases[0])));
      step();
      if (n % 10000 == 0) report_.note("%ld words checked", given_);
    }

    // Drain the stage
    draining_ = true;
    for (int n = 0; n < 8; n++) step();
    if (!model_.empty()) report_.fail("%zu words not drained", model_.size());

    report_.note("%ld words taken, %ld given, %ld taken in the first cycle after reset", taken_,
                 given_, first_takes_);
    report_.note("full rate: %ld cycles, %ld words taken, %ld given", full_cycles_, full_taken_,
                 full_given_);
    if (full_taken_ != full_cycles_ || full_given_ != full_cycles_)
      report_.fail("full rate lost %ld input and %ld output cycles", full_cycles_ - full_taken_,
                   full_cycles_ - full_given_);
    if (full_cycles_ < 1000) report_.fail("too few full-rate cycles");
    if (given_ < 10000) report_.fail("too little traffic");
    if (first_takes_ != resets_) report_.fail("%ld of %ld words offered right after reset taken at once", first_takes_, resets_);
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_reg_slice> dut_;
  bza::Reporter report_;
  std::deque<Word> model_;  // words taken and not yet given, oldest first
  Word offer_ = {};
  bool offering_ = false;
  bool out_ready_ = false;
  bool draining_ = false;
  int phase_ = 0;
  int since_reset_ = 0;  // cycles since rst_n rose
  bool full_before_ = false;
  long taken_ = 0;
  long given_ = 0;
  long first_takes_ = 0;
  long resets_ = 0;
  long full_cycles_ = 0;
  long full_taken_ = 0;
  long full_given_ = 0;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  Word random_word() {
    Word word;
    for (auto& part : word) part = uint32_t(rng_());
    if (kWidth % 32) word[kWords - 1] &= (1u << (kWidth % 32)) - 1;
    return word;
  }

  void set_input(const Word& word) {
#if WIDTH > 64
    for (int i = 0; i < kWords; i++) dut_->in_data[i] = word[i];
#elif WIDTH > 32
    dut_->in_data = uint64_t(word[0]) | (uint64_t(word[1]) << 32);
#else
    dut_->in_data = word[0];
#endif
  }

  Word output() const {
    Word word;
#if WIDTH > 64
    for (int i = 0; i < kWords; i++) word[i] = dut_->out_data[i];
#elif WIDTH > 32
    word[0] = uint32_t(dut_->out_data);
    word[1] = uint32_t(uint64_t(dut_->out_data) >> 32);
#else
    word[0] = dut_->out_data;
#endif
    return word;
  }

  static void print(char* text, const Word& word) {
    for (int i = kWords - 1; i >= 0; i--) text += snprintf(text, 9, "%08x", word[i]);
  }

  void drive_random() {
    // Keep an offer or drop it, because an upstream arbiter may change its mind
    if (!offering_ || chance(30)) offer_ = random_word();
    offering_ = chance(kPhases[phase_].in_percent);
    dut_->in_valid = offering_;
    set_input(offer_);
    out_ready_ = chance(kPhases[phase_].out_percent);
    dut_->out_ready = out_ready_;
  }

  // Assert reset with a falling edge, so the asynchronous reset fires even
  // from a random power-up state, and keep offering words through it
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      drive_random();
      dut_->eval();
      if (dut_->out_valid || dut_->in_ready) report_.fail("valid or ready high in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    model_.clear();
    resets_++;
    since_reset_ = 0;
    full_before_ = false;
  }

  void step() {
    // Offer one word from the first cycle after reset until it is taken
    if (draining_) {
      offering_ = false;
      dut_->in_valid = 0;
      out_ready_ = true;
      dut_->out_ready = 1;
    } else if (since_reset_ <= 1) {
      if (since_reset_ == 0) offer_ = random_word();
      offering_ = true;
      dut_->in_valid = 1;
      set_input(offer_);
      out_ready_ = chance(kPhases[phase_].out_percent);
      dut_->out_ready = out_ready_;
    } else {
      drive_random();
    }
    dut_->eval();

    // Check the outputs against the reference queue
    // The ready is low in the first cycle after reset, then low only with
    // both entries full.
    bool expect_ready = since_reset_ > 0 && model_.size() < kDepth;
    if (dut_->in_ready != expect_ready)
      report_.fail("in_ready %d with %zu words held, %d cycles after reset", dut_->in_ready,
                   model_.size(), since_reset_);
    if (dut_->out_valid != !model_.empty())
      report_.fail("out_valid %d with %zu words held", dut_->out_valid, model_.size());
    if (dut_->out_valid && !model_.empty() && output() != model_.front()) {
      char seen[8 * kWords + 1], expected[8 * kWords + 1];
      print(seen, output());
      print(expected, model_.front());
      report_.fail("out_data %s, expected %s", seen, expected);
    }

    // Move the reference queue
    bool give = dut_->out_valid && out_ready_;
    bool take = offering_ && dut_->in_ready;
    if (give && !model_.empty()) model_.pop_front();
    if (take) model_.push_back(offer_);
    taken_ += take;
    given_ += give;
    if (take && since_reset_ == 1) first_takes_++;

    // Count full-rate cycles after the first one of a phase
    bool full_now = !draining_ && phase_ == kFullRate;
    if (full_now && full_before_ && since_reset_ > 1) {
      full_cycles_++;
      full_taken_ += take;
      full_given_ += give;
    }
    full_before_ = full_now;

    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
    since_reset_++;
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
  printf("reg_slice width %d seed %llu: %s\n", kWidth, (unsigned long long)seed,
         status ? "FAILED" : "passed");
  return status;
}
