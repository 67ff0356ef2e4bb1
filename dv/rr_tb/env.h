// Read-recovery test environment

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../model/report.h"
#include "../rr_model/ldpc_ref.h"
#include "../rr_model/rr_ref_model.h"
#include "../rr_model/rr_regs.h"

class VerilatedContext;
class Vbza_rr_top;

namespace bza {
namespace rr {

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t uniform(uint32_t low, uint32_t high) {
    return high <= low ? low : low + (uint32_t)(engine_() % ((uint64_t)high - low + 1));
  }
  bool chance(double probability) { return probability > 0 && (engine_() % 1000000) < probability * 1000000; }
  double gaussian() { return normal_(engine_); }
  std::mt19937_64& engine() { return engine_; }

 private:
  std::mt19937_64 engine_;
  std::normal_distribution<double> normal_{0.0, 1.0};
};

// Model knobs
// Every knob is read when it is used, so a test can change it at any time.

struct CellKnobs {
  double mean = 16.0;             // distance of each state's mean from the read level, offset units
  double sigma = 5.5;             // standard deviation of a cell's threshold voltage
  double outer = 50.0;            // distance of the states that other pages' bits select
  bool independent = false;       // flip bits independently instead of the cell model
  double error_rate = 0.004;      // flip rate of the independent mode
};

struct FlashKnobs {
  uint32_t latency_min = 2000;    // cycles from a command to its first beat
  uint32_t latency_max = 20000;
  double cmd_backpressure = 0.1;  // chance that cmd_ready is low in a cycle
  double beat_gap = 0.1;          // chance that no beat is offered in a cycle
  bool interleave = true;         // beats of different bursts interleave
  double read_fail = 0;           // chance that a read answers one beat with FAIL
  double fail_long = 0;           // chance that a failed read sends more beats before its FAIL beat
  double short_burst = 0;         // chance that a burst ends early with rd_last
  double long_burst = 0;          // chance that a burst runs past 72 beats
  double runaway_burst = 0;       // chance that a burst runs past 72 beats and never sends rd_last
  double stray = 0;               // chance per cycle of a stray burst when no stray is pending
  bool stray_any_index = false;   // strays on every read index, not only on 7, which no job uses
  double stray_in_use = 0.5;      // chance that such a stray takes the job index of a job in use
  bool hold_idle_low = false;     // keep fl_idle low
  // Per-command overrides: a fault ('F' failed read, 'S' short burst, 'L'
  // long burst, 'X' long burst ending with FAIL, 'R' long burst without
  // rd_last, 0 none) and a latency (negative for a random one)
  std::function<char(const Command&)> fault;
  std::function<int64_t(const Command&)> latency;
};

struct HostKnobs {
  double req_gap = 0.3;           // chance that no request is offered in a cycle
  double dout_backpressure = 0.25;
  double res_backpressure = 0.25;
  bool hold_outputs = false;      // keep dout_ready and res_ready low
};

struct Knobs {
  CellKnobs cells;
  FlashKnobs flash;
  HostKnobs host;
  void set_backpressure(double probability);
  void set_fast();
};

// A codeword written to the NAND model
struct Codeword {
  uint64_t addr = 0;
  uint8_t die = 0;
  uint8_t page = 0;
  Bits data;
  std::vector<float> vt;
  double shift = 0;
};

struct PendingRequest {
  Request request;
  bool sent = false;
  uint64_t cycle = 0;
};

struct ApbOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  std::function<void(uint32_t rdata, bool slverr)> done;
};

// A burst the flash model owes
struct Burst {
  uint8_t tag = 0;
  uint64_t due = 0;
  std::vector<Beat> beats;
  bool fail_last = false;
  bool stray = false;
  bool no_last = false;  // a burst that runs on and stops without rd_last
  size_t sent = 0;
  bool before_reset = false;
};

// Port figures for the targets
struct Timeline {
  std::vector<uint64_t> decode_ends;        // cycles at which CNT_DECODES was seen to rise
  std::vector<uint64_t> decode_iterations;  // iterations of each decode seen
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  const char* plusarg(const char* name) const;
  uint64_t plusarg_number(const char* name, uint64_t fallback) const;

  // Cycle control
  bool ok() const;
  void step(uint64_t cycles = 1);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what);
  bool drain(uint64_t max_cycles = 4000000);
  void reset_block(uint32_t cycles);
  int finish();

  // NAND model
  Codeword& write_codeword(uint64_t addr, uint8_t die, uint8_t page);
  void set_shift(uint8_t die, uint32_t block, double shift);
  double shift_of(uint8_t die, uint64_t addr);
  const Codeword* codeword(uint64_t addr) const;
  Bits sense(const Codeword& word, uint32_t offsets);

  // Raw bit errors of every read, by the page's read level (kIndependentLevel
  // for reads of the independent mode)
  static constexpr int kIndependentLevel = 1000;
  struct SenseCount {
    uint64_t bits = 0;
    uint64_t errors = 0;
  };
  std::map<int, SenseCount> sense_counts;
  void count_errors(int level, const Codeword& word, const Bits& sensed);

  // Send a burst on a tag with no read outstanding
  void send_stray(uint8_t tag, int beats);
  size_t bursts_owed() const { return bursts_.size(); }

  // Requests
  uint16_t request(uint64_t addr, uint8_t die, uint8_t page, uint8_t flags = 0);
  size_t requests_open() const { return open_.size(); }
  bool all_answered() const { return queue_.empty() && open_.empty(); }
  bool queued(uint64_t addr) const {
    for (const PendingRequest& pending : queue_)
      if (pending.request.addr == addr) return true;
    return false;
  }
  bool request_done(uint16_t host_tag) const { return results_.count(host_tag) != 0; }
  const Result& result_of(uint16_t host_tag) const { return results_.at(host_tag); }

  // Firmware
  void apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strobe = 0xF,
                 std::function<void(uint32_t, bool)> done = nullptr);
  uint32_t apb_read(uint16_t addr, bool* slverr = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  bool apb_expect(uint16_t addr, uint32_t expected, uint32_t mask, const char* what);
  bool apb_busy() const { return !apb_queue_.empty() || apb_phase_ != 0; }
  std::vector<ErrlogEntry> drain_errlog();
  void check_counters(const char* when);
  void wait_fl_seen();

  // Measurement helpers
  void watch_decodes(bool on);
  const Timeline& timeline() const { return timeline_; }

  Rng rng;
  uint64_t seed;
  uint64_t cycle = 0;
  uint64_t cycle_limit = 200000000;
  uint64_t watchdog_limit = 400000;
  Knobs knobs;
  Reporter report;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbza_rr_top> top;
  RefModel model;

  // Port traffic seen, for the tests
  std::vector<std::pair<uint64_t, Command>> commands;
  std::vector<std::pair<uint64_t, Result>> results;
  std::map<uint16_t, uint64_t> last_data_cycle;
  std::map<uint16_t, uint64_t> request_cycle;   // by host tag, cycle the request was taken
  std::map<uint8_t, uint64_t> last_beat_cycle;  // by tag, last beat of each answered burst
  std::vector<DecodeRecord> decodes;
  uint64_t rd_stall_cycles = 0;                 // cycles with rd_valid high and rd_ready low
  std::array<uint64_t, 8> stray_beats_in_use{};  // by read index, stray beats on a job in use
  std::array<uint64_t, 8> stray_beats_free{};    // and on a free job
  uint64_t commands_held_for_strays = 0;        // cycles with cmd_ready held low behind a stray
  uint64_t rd_beats = 0;
  std::function<void()> on_cycle;               // called once per cycle after the models

  bool in_reset = false;
  bool fl_seen = false;

 private:
  void drive();
  void sample();
  void flash_cycle();
  void start_burst(uint8_t tag, uint32_t offsets, uint8_t page, uint64_t addr);
  void inject_stray();
  bool tag_busy(uint8_t tag) const;
  bool stray_pending(uint8_t tag) const;

  std::vector<std::string> plusargs_;
  std::map<uint64_t, Codeword> nand_;
  std::map<std::pair<int, uint32_t>, double> shifts_;

  // Request source and consumers
  std::deque<PendingRequest> queue_;
  std::map<uint16_t, Request> open_;
  std::map<uint16_t, Result> results_;
  uint16_t next_host_tag_ = 0x100;

  // Flash sequencer
  std::vector<Burst> bursts_;
  int offering_ = -1;
  std::set<uint8_t> flash_tags_;

  // APB
  std::deque<ApbOp> apb_queue_;
  int apb_phase_ = 0;

  // Output stability checks
  struct Held {
    bool valid = false;
    bool taken = false;
    std::vector<uint64_t> payload;
  } cmd_held_, dout_held_, res_held_;

  // Decode watcher
  bool watching_ = false;
  uint32_t watched_decodes_ = 0;
  uint32_t watched_iterations_ = 0;
  Timeline timeline_;

  uint64_t last_progress_ = 0;
  uint64_t released_at_ = ~0ull;
  uint64_t result_wait_ = 0;
  uint64_t cmd_idle_cycle_ = 0;
  bool table_full_seen_ = false;
};

using TestFunction = std::function<void(Env&)>;
std::map<std::string, TestFunction>& test_table();

struct TestRegistrar {
  TestRegistrar(const char* name, TestFunction function) { test_table()[name] = function; }
};

}  // namespace rr
}  // namespace bza
