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

// Inputs from the rest of the block in one cycle
struct World {
  bool summary_done = false;
  bool journal_idle = false;
  bool fatal = false;
  bool journal_stopped = false;
  bool apply_idle = false;
  bool apply_stopped = false;
  bool read_stopped = false;
  bool replay_busy = false;
  bool replay_quiesced = false;
  int reads = 0;
  int writes = 0;
};

// Reference power input stage: two-flop synchronizer, then a low run that
// reaches the debounce count is taken and a shorter run is a glitch. After the
// take, quiesce ends on replay's own quiesce if replay was walking, on a
// durable summary with the apply engine idle otherwise, or after a fatal error
// once the journal writer, apply engine and reader have stopped and the memory
// port has drained.
struct Model {
  int stage1 = 1;
  int stage2 = 1;
  int run = 0;
  bool taken = false;
  bool glitch = false;
  bool replay_mode = false;
  bool done = false;

  void reset() { *this = Model(); }

  void clock(int pin, int debounce, const World& w) {
    glitch = false;
    if (taken) {
      bool replay_end = replay_mode && w.replay_quiesced;
      bool journal_end = !replay_mode && !w.replay_busy && w.summary_done && w.journal_idle && w.apply_idle;
      bool fatal_end = !replay_mode && w.journal_stopped && w.apply_stopped && w.read_stopped && w.reads == 0 &&
                       w.writes == 0;
      if (replay_end || journal_end || fatal_end) done = true;
    }
    if (!taken) {
      if (!stage2) {
        run++;
        if (run >= debounce) {
          taken = true;
          replay_mode = w.replay_busy;
        }
      } else {
        glitch = run > 0;
        run = 0;
      }
    }
    stage2 = stage1;
    stage1 = pin;
  }
};

// How the rest of the block ends its quiesce in one episode
enum class Ending { kJournal, kNeverOpened, kReplay, kJournalFatal, kApplyFatal, kCount };

const char* const kEndingName[] = {"journal", "never opened", "replay", "fatal, journal last", "fatal, any order"};

struct Environment {
  Ending ending = Ending::kJournal;
  int summary_at = 0;   // cycles after the take
  int idle_at = 0;
  int fatal_at = 0;     // negative: before the take
  int drained_at = 0;
  World world;

  // Drive one cycle; since is the number of cycles since the take, or -1
  World step(std::mt19937_64& rng, int since) {
    World& w = world;
    bool after = since >= 0;
    w.journal_idle = after && since >= summary_at ? true : (rng() % 4 != 0);
    w.apply_idle = after && since >= idle_at ? true : (rng() % 3 == 0);
    w.reads = int(rng() % 17);
    w.writes = int(rng() % 17);
    switch (ending) {
      case Ending::kJournal:
        w.summary_done = after && since >= summary_at;
        break;
      case Ending::kNeverOpened:
        w.summary_done = after;
        w.apply_idle = true;
        break;
      case Ending::kReplay:
        // The journal writer calls a journal that was never opened done at
        // once, which must not end a replay quiesce
        w.summary_done = after;
        w.apply_idle = true;
        w.journal_idle = true;
        w.replay_quiesced = after && since >= summary_at;
        w.replay_busy = !w.replay_quiesced;
        break;
      case Ending::kJournalFatal:
      case Ending::kApplyFatal: {
        // Each unit stops some cycles after the fatal error, and the
        // journal writer last in the first variant
        w.fatal = w.fatal || since >= fatal_at || (fatal_at < 0 && rng() % 64 == 0);
        bool journal_last = ending == Ending::kJournalFatal;
        if (w.fatal) {
          w.apply_stopped = w.apply_stopped || rng() % 8 == 0;
          w.read_stopped = w.read_stopped || rng() % 8 == 0;
          bool others = w.apply_stopped && w.read_stopped;
          w.journal_stopped = w.journal_stopped || ((others || !journal_last) && rng() % 8 == 0);
        }
        w.summary_done = false;
        if (after && since >= drained_at) {
          w.reads = 0;
          w.writes = 0;
        } else if (rng() % 2) {
          w.reads = 1 + int(rng() % 16);
        } else {
          w.writes = 1 + int(rng() % 16);
        }
        break;
      }
      default:
        break;
    }
    return w;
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
    report_.note("%d glitches, %d power fails and %d quiesces checked", glitches_, taken_, quiesced_);
    for (int k = 0; k < int(Ending::kCount); k++) {
      report_.note("%d quiesces ended by %s", ending_count_[k], kEndingName[k]);
      if (ending_count_[k] < 3) report_.fail("too few quiesces ended by %s", kEndingName[k]);
    }
    if (glitches_ < 100 || taken_ < 20) report_.fail("too few glitches or power fails");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_pwr_ctl> dut_;
  bza::Reporter report_;
  Model model_;
  Environment env_;
  World world_;
  int since_take_ = -1;
  int glitches_ = 0;
  int taken_ = 0;
  int quiesced_ = 0;
  int next_ending_ = 0;
  int ending_count_[int(Ending::kCount)] = {};

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset(int debounce) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->power_fail_n = 1;
    dut_->cr_debounce = debounce;
    drive(World());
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
    since_take_ = -1;
  }

  void drive(const World& w) {
    dut_->jw_summary_done = w.summary_done;
    dut_->jw_idle = w.journal_idle;
    dut_->jw_stopped = w.journal_stopped;
    dut_->ap_idle = w.apply_idle;
    dut_->ap_stopped = w.apply_stopped;
    dut_->rd_stopped = w.read_stopped;
    dut_->rp_busy = w.replay_busy;
    dut_->rp_quiesced = w.replay_quiesced;
    dut_->ax_rd_outstanding = w.reads;
    dut_->ax_wr_outstanding = w.writes;
  }

  void pick_environment() {
    env_ = Environment();
    // Take the endings in turn so that each is reached often enough
    env_.ending = Ending(next_ending_++ % int(Ending::kCount));
    env_.summary_at = 1 + int(rng_() % 2500);
    env_.idle_at = int(rng_() % 2500);
    env_.fatal_at = int(rng_() % 1000) - 300;
    env_.drained_at = int(rng_() % 2000);
    if (env_.ending == Ending::kReplay) env_.world.replay_busy = true;
  }

  void cycle(int pin, int debounce) {
    dut_->power_fail_n = pin;
    world_ = env_.step(rng_, since_take_);
    drive(world_);
    dut_->eval();
    if (dut_->pw_taken != model_.taken) report_.fail("taken %d expected %d", dut_->pw_taken, model_.taken);
    if (dut_->pw_freeze != model_.taken) report_.fail("freeze differs from taken");
    if (dut_->pw_cnt_glitch != model_.glitch)
      report_.fail("glitch pulse %d expected %d", dut_->pw_cnt_glitch, model_.glitch);
    if (dut_->quiesce_done != model_.done)
      report_.fail("quiesce_done %d expected %d (%s)", dut_->quiesce_done, model_.done,
                   kEndingName[int(env_.ending)]);
    if (model_.glitch) glitches_++;
    model_.clock(pin, debounce, world_);
    if (since_take_ >= 0) since_take_++;
    if (model_.taken && since_take_ < 0) since_take_ = 0;
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  void episode(int debounce) {
    pick_environment();
    reset(debounce);
    report_.note("debounce %d, quiesce ended by %s", debounce, kEndingName[int(env_.ending)]);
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

    // Let the quiesce finish, with power_fail_n bouncing as the rails fall
    for (int i = 0; i < 3000 && model_.taken && !model_.done; i++) cycle(int(rng_() % 2), debounce);
    if (model_.taken) {
      if (!model_.done) report_.fail("environment never ended the quiesce");
      quiesced_++;
      ending_count_[int(env_.ending)]++;
    }
    for (int i = 0; i < 5; i++) cycle(1, debounce);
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
