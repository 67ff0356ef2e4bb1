// Collector test environment

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../model/report.h"

class VerilatedContext;
class Vbza_gc_top;

namespace bza {
namespace gc {

// Codes of the ports and registers
constexpr uint32_t kNone = 0xFFFFFFFFu;
constexpr int kShards = 4;
constexpr int kSuperblocks = 4096;

enum State : uint8_t { kAbsent = 0, kFree, kOpen, kSealed, kVictim, kErasing, kStuck, kBad };
enum Reason : uint8_t { kOverwritten = 0, kRetired, kRolledBack, kGcSource, kGcDropped };
enum FlashOp : uint8_t { kLoadP2l = 0, kCopy, kErase };
enum FlashStatus : uint8_t { kPass = 0, kReadFail, kProgramFail, kEraseFail };
enum RemapResult : uint8_t { kLanded = 0, kDropped, kError };
enum TableOp : uint8_t { kRead = 0, kSet, kWrite, kAdd };
constexpr uint16_t kTagLoadP2l = 0x100;
constexpr uint16_t kTagErase = 0x101;

enum ErrorCode : uint8_t {
  kCountLimit = 1,
  kReleaseState,
  kSealState,
  kFreeRefused,
  kWriteRefused,
  kFreeFifoFull,
  kUnknownFtag,
  kUnknownRtag,
  kRemapError,
  kCopyReadFail,
  kCopyRetry,
  kP2lFail,
  kAxiRead,
  kStuckError,
  kEraseFailError,
};

inline uint32_t sb_of(uint32_t ppa) { return ppa >> 20; }
inline uint32_t offset_of(uint32_t ppa) { return ppa & 0xFFFFFu; }
inline uint32_t make_ppa(uint32_t sb, uint32_t offset) { return (sb << 20) | (offset & 0xFFFFFu); }
inline int shard_of(uint32_t global_lpn) { return (global_lpn >> 5) & 3; }
inline uint32_t local_lpn(uint32_t global_lpn) { return ((global_lpn >> 7) << 5) | (global_lpn & 31); }
inline uint32_t global_lpn(int shard, uint32_t local) {
  return ((local >> 5) << 7) | ((uint32_t)shard << 5) | (local & 31);
}

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t uniform(uint32_t low, uint32_t high) {
    return high <= low ? low : low + (uint32_t)(engine_() % ((uint64_t)high - low + 1));
  }
  bool chance(double probability) { return probability > 0 && (engine_() % 1000000) < probability * 1000000; }

 private:
  std::mt19937_64 engine_;
};

// Transfers seen at the ports
// Every event carries the cycle of the clock edge that took it.

struct Release {
  uint32_t ppa = 0;
  uint8_t reason = 0;
  uint64_t seq = 0;
  uint64_t cycle = 0;
};

struct Seal {
  uint16_t sb = 0;
  uint32_t count = 0;
  uint64_t cycle = 0;
};

struct FlashCommand {
  uint8_t op = 0;
  uint16_t tag = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint64_t cycle = 0;
};

struct FlashCompletion {
  uint16_t tag = 0;
  uint8_t status = 0;
  uint64_t cycle = 0;
};

struct RemapRequest {
  uint8_t tag = 0;
  uint32_t lpn = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint64_t cycle = 0;
};

struct RemapAnswer {
  uint8_t tag = 0;
  uint8_t result = 0;
  uint64_t cycle = 0;
};

struct AxiRead {
  uint8_t id = 0;
  uint64_t addr = 0;
  uint8_t len = 0;
  uint64_t cycle = 0;
};

struct AxiBeat {
  uint8_t id = 0;
  uint8_t resp = 0;
  bool last = false;
  uint32_t words[4] = {0, 0, 0, 0};
  uint64_t cycle = 0;
};

struct ApbAccess {
  bool write = false;
  uint16_t addr = 0;
  uint32_t wdata = 0;
  uint8_t strobe = 0;
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t cycle = 0;
};

struct ErrlogEntry {
  uint32_t code = 0;
  uint32_t detail = 0;
};

struct TableResult {
  int32_t count = 0;
  uint8_t state = 0;
  bool refused = false;
  bool slverr = false;
};

// Port observer
// The environment calls every added observer once per transfer, after the
// rising edge that took it, in this order within a cycle: APB, releases by
// lane, seal, free, grant, bad page, flash command, flash completion, remap
// requests by lane, remap answers by lane, fence, AR, R, cycle_end. The
// reference model and scoreboards derive from it.
class Observer {
 public:
  virtual ~Observer() = default;
  virtual void apb_access(const ApbAccess&) {}
  virtual void release_taken(int /*shard*/, const Release&) {}
  virtual void seal_taken(const Seal&) {}
  virtual void free_offered(uint16_t /*sb*/, uint64_t /*cycle*/) {}
  virtual void free_taken(uint16_t /*sb*/, uint64_t /*cycle*/) {}
  virtual void grant_taken(uint32_t /*ppa*/, uint64_t /*cycle*/) {}
  virtual void bad_taken(uint32_t /*ppa*/, uint64_t /*cycle*/) {}
  virtual void flash_command(const FlashCommand&) {}
  virtual void flash_completion(const FlashCompletion&) {}
  virtual void remap_request(int /*shard*/, const RemapRequest&) {}
  virtual void remap_answer(int /*shard*/, const RemapAnswer&) {}
  virtual void fence_request(uint64_t /*cycle*/) {}
  virtual void fence_ack(uint64_t /*cycle*/) {}
  virtual void axi_read(const AxiRead&) {}
  virtual void axi_beat(const AxiBeat&) {}
  virtual void reset_changed(bool /*asserted*/, uint64_t /*cycle*/) {}
  virtual void power_fail_changed(bool /*low*/, uint64_t /*cycle*/) {}
  virtual void cycle_end(uint64_t /*cycle*/) {}
};

// Model knobs
// Every knob is read when it is used, so a test can change it at any time.

struct DramKnobs {
  uint32_t latency = 100;             // cycles from AR to the first beat
  uint32_t latency_spread = 0;        // extra random latency, 0 to this many cycles
  double ar_backpressure = 0.25;      // chance that arready is low in a cycle
  double r_backpressure = 0.25;       // chance that no beat is offered in a cycle
  bool interleave = true;             // beats of different IDs interleave
  double error_probability = 0;       // chance that a read answers SLVERR
  std::vector<std::pair<uint64_t, uint64_t>> error_ranges;  // [first, last] byte addresses that answer SLVERR
};

struct FlashKnobs {
  double cmd_backpressure = 0.25;     // chance that fcmd_ready is low in a cycle
  double cpl_gap = 0.25;              // chance that no completion is offered in a cycle
  uint32_t load_latency = 600;        // LOAD_P2L
  uint32_t copy_latency = 2000;       // COPY
  uint32_t copy_spread = 400;         // extra random COPY latency
  uint32_t erase_latency = 3000;      // ERASE
  double load_fail = 0;               // LOAD_P2L completes with READ_FAIL
  double copy_read_fail = 0;          // COPY completes with READ_FAIL
  double copy_program_fail = 0;       // COPY completes with PROGRAM_FAIL
  double copy_erase_status = 0;       // COPY completes with ERASE_FAIL (a program failure)
  double erase_fail = 0;              // ERASE completes with ERASE_FAIL
  bool in_order = false;              // complete in command order
  uint32_t hold_ops = 0;              // fcmd_ready low while a command of an op in this mask is offered
};

struct ShardKnobs {
  uint32_t lpns = 512;                // local LPNs in use, from 0
  uint32_t write_interval = 40;       // mean cycles between host commits, 0 stops the host
  uint32_t max_mus = 4;               // MUs per commit, 1 to this
  uint32_t durable_delay = 30;        // cycles from the grant to a durable COMMIT
  uint32_t apply_delay_max = 300;     // durable to applied, random up to this
  uint32_t checkpoint_interval = 3000;  // mean cycles between checkpoints, 0 stops them
  uint32_t head_write_delay = 50;     // checkpoint to the firmware HEAD_SEQ write, random up to this
  double retire_probability = 0.01;   // a host program fails and its PPA is released RETIRED
  double rollback_probability = 0.01;  // a command is rolled back and its PPAs released ROLLED_BACK
  uint32_t answer_delay_max = 200;    // remap request to its apply and answer, random up to this
  double release_first = 0.5;         // chance that a GC release goes before its answer
  uint32_t answer_release_skew = 20;  // cycles between a GC release and its answer, random up to this
  double rel_gap = 0.25;              // chance that a queued release is not offered in a cycle
  double req_backpressure = 0.25;     // chance that remap_req_ready is low in a cycle
  double rsp_gap = 0.25;              // chance that a ready answer is not offered in a cycle
  int force_result = -1;              // answer every remap DROPPED (1) or ERROR (2), -1 or 0 as the L2P decides
  bool hold_releases = false;         // offer no release
  bool hold_answers = false;          // offer no answer
};

struct AllocatorKnobs {
  uint32_t host_open = 2;             // host open superblocks
  uint32_t gc_reserve = 2;            // free superblocks the host never takes
  double early_seal = 0;              // chance that a host superblock is sealed before it is full
  double seal_gap = 0.25;             // chance that a ready seal is not offered in a cycle
  double grant_gap = 0.25;            // chance that grant_valid stays low in a cycle
  double free_backpressure = 0.25;    // chance that free_ready is low in a cycle
  bool take_free = true;              // open superblocks from the free output
};

struct FenceKnobs {
  uint32_t delay_min = 2;             // cycles from fence_req to fence_ack
  uint32_t delay_max = 100;
};

struct FirmwareKnobs {
  double bad_backpressure = 0.25;     // chance that bad_ready is low in a cycle
  bool write_heads = true;            // write HEAD_SEQ after each checkpoint
  uint32_t errlog_poll = 0;           // cycles between error log drains by the firmware model, 0 never
};

struct Knobs {
  DramKnobs dram;
  FlashKnobs flash;
  ShardKnobs shard[kShards];
  AllocatorKnobs allocator;
  FenceKnobs fence;
  FirmwareKnobs firmware;

  // Set every backpressure and gap to one value
  void set_backpressure(double probability);
  // Make every delay short, for quick tests
  void set_fast();
};

// Mount plan
// mount() waits for INIT_DONE, writes the configuration,
// declares the superblocks by table access and sets CTRL.ENABLE.
struct MountPlan {
  uint32_t sb_pages = 64;
  uint32_t superblocks = 64;          // superblocks in use, placed at random indices
  std::vector<uint16_t> indices;      // or these indices when not empty
  uint32_t gc_low = 6;
  uint32_t gc_high = 10;
  uint32_t victim_max_valid = 0x100000;
  uint32_t max_inflight = 256;
  uint32_t copy_retry = 3;
  uint32_t rescan_limit = 3;
  uint32_t settle = 1024;
  uint32_t debounce = 32;
  bool enable = true;
  bool host_traffic = true;           // start the host models after the mount
  uint32_t prefill_sealed = 0;        // superblocks filled and declared SEALED before the mount
  double prefill_valid = 0.5;         // share of their MUs still mapped
};

// Persistent state at a cut
// Each shard keeps its journal and its checkpoint; everything else is lost.
struct CutImage {
  uint64_t cycle = 0;
  struct Record {
    uint64_t seq = 0;
    uint8_t type = 0;                 // 0 COMMIT, 1 GC, 2 RELEASE
    std::vector<uint32_t> lpns;       // local LPNs of a COMMIT, one for GC
    std::vector<uint32_t> ppas;       // new PPAs of a COMMIT, {src, dst} for GC, released PPAs
    std::vector<uint64_t> versions;   // data version of each COMMIT MU
    uint8_t reason = 0;               // RELEASE records
    bool forced_drop = false;         // GC record dropped by a forced answer
    uint64_t cycle = 0;               // cycle the record was written
  };
  struct Shard {
    uint64_t head_seq = 0;
    std::vector<uint32_t> checkpoint;  // L2P at the head
    std::vector<uint64_t> versions;    // data version of each entry at the head
    std::vector<Record> journal;       // durable records from the head on
  };
  Shard shard[kShards];
  std::set<uint32_t> erased;           // superblocks with an ERASE issued before the cut
  std::map<uint32_t, uint64_t> erase_cycle;  // last ERASE issue cycle of each
};

// Result of a replay, per shard
struct ReplayResult {
  std::vector<uint32_t> l2p;
  std::vector<uint64_t> versions;
  std::vector<Release> releases;
};

namespace bench {
class Models;
}

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  Reporter report;
  Rng rng;
  uint64_t seed = 0;
  uint64_t cycle = 0;
  Knobs knobs;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbza_gc_top> top;
  std::string coverage_file;

  // Plusargs of the run (+name=value)
  const char* plusarg(const char* name) const;
  uint64_t plusarg_number(const char* name, uint64_t fallback) const;

  // Addresses chosen at construction
  uint64_t p2l_buf = 0;
  uint64_t l2p_base[kShards] = {0, 0, 0, 0};

  // Cycle control
  // run_until fails the test and returns false when pred is still false after
  // max_cycles. The watchdog fails the test when no port moves for
  // watchdog_limit cycles while the models have work.
  void step(uint64_t cycles = 1);
  bool run_until(const std::function<bool()>& pred, uint64_t max_cycles, const char* what);
  bool ok() const;
  void stop();
  uint64_t watchdog_limit = 50000;
  uint64_t cycle_limit = 5000000;

  // Reset of the collector alone, the shards keep running
  void assert_reset();
  void release_reset();
  bool in_reset() const;
  void reset_collector(uint32_t cycles = 8);

  // power_fail_n as driven to the collector
  void set_power_fail_n(bool level);
  bool power_fail_n() const;

  // APB4 master
  // The blocking calls step the clock until the access ends. apb_start
  // begins an access at the next edge and returns at once.
  uint32_t apb_read(uint16_t addr, bool* slverr = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  bool apb_expect(uint16_t addr, uint32_t expected, uint32_t mask = 0xFFFFFFFFu, const char* what = nullptr);
  uint64_t apb_read64(uint16_t lo_addr);
  void apb_write64(uint16_t lo_addr, uint64_t value);
  void apb_start(bool write, uint16_t addr, uint32_t data = 0, uint8_t strobe = 0xF);
  bool apb_busy() const;
  ApbAccess apb_last() const;

  // Table access through TBL_ARG, TBL_CMD and TBL_RESULT, waiting for BUSY low
  TableResult table_op(uint8_t op, uint16_t sb, uint8_t state = 0, int32_t arg = 0);

  // Firmware
  // mount runs the whole sequence and starts the models. The others are its
  // steps, for tests that need them separately.
  bool mount(const MountPlan& plan);
  bool wait_init_done(uint64_t max_cycles = 4000);
  void write_config(const MountPlan& plan);
  void declare_superblocks();         // FREE, OPEN and SEALED as the allocator model holds them
  void write_floors();                // each shard's next sequence number minus one
  void write_head_seqs();             // each shard's checkpointed head
  void rebuild_table();               // after a reset alone, under HOLD, from the models
  void set_enable(bool enable);
  std::vector<ErrlogEntry> drain_errlog();  // reads and pops every entry
  const MountPlan& plan() const;

  // Error log expectations
  // Entries seen by drain_errlog are matched here. An entry with no
  // expectation fails at finish unless its code is allowed.
  void expect_error(uint8_t code, uint32_t detail);
  void allow_error(uint8_t code);
  void allow_errors(bool any);

  // Observers
  void add_observer(Observer* observer);
  void remove_observer(Observer* observer);

  // Shard models
  uint32_t l2p(int shard, uint32_t local) const;
  uint64_t next_seq(int shard) const;
  uint64_t head_seq(int shard) const;
  uint64_t applied_seq(int shard) const;
  void checkpoint(int shard);         // checkpoint now, HEAD_SEQ written after head_write_delay
  void checkpoint_all();
  void inject_release(int shard, const Release& release);   // queued on the lane after the model's own
  void inject_answer(int shard, uint8_t tag, uint8_t result);  // an answer with no request behind it
  size_t remaps_pending(int shard) const;
  void set_host_traffic(bool on);

  // Allocator model
  void inject_seal(uint16_t sb, uint32_t count);
  const std::vector<uint32_t>& summary(uint16_t sb) const;
  uint8_t allocator_state(uint16_t sb) const;  // the table state the models expect
  int32_t expected_count(uint16_t sb) const;   // granted minus released, as the collector should hold it
  std::vector<uint16_t> superblocks() const;    // declared indices

  // Flash model
  void inject_completion(uint16_t tag, uint8_t status);
  void force_status(uint8_t op, uint8_t status, uint32_t times = 1);  // next completions of op
  bool flash_holds(uint32_t ppa, uint32_t global_lpn) const;  // the MU holds that LPN's current data
  size_t flash_outstanding() const;

  // Read fence
  void hold_fence(bool hold);

  // Cut and replay
  // cut() copies the persistent state without stopping the run. replay()
  // rebuilds one shard's L2P from an image as Bzura-AWC replay would, and
  // check_cut() replays every shard and reports each data corruption as
  // "FAIL data corruption seed=S cycle=C ...". It returns the number found.
  CutImage cut() const;
  ReplayResult replay(const CutImage& image, int shard) const;
  int check_cut(const CutImage& image);

  // End of test
  // drain stops the host, waits for every remap, copy and release to finish,
  // final_checks compares the table and the ledger, and finish prints
  // RESULT PASS or RESULT FAIL and returns the exit code.
  bool drain(uint64_t max_cycles = 200000);
  void final_checks();
  int finish();

  // Counters of the models, for progress reports
  struct Stats {
    uint64_t commits = 0, releases = 0, seals = 0, frees = 0, grants = 0, bad = 0;
    uint64_t copies = 0, remaps = 0, landed = 0, dropped = 0, errors = 0;
    uint64_t loads = 0, erases = 0, erase_fails = 0, fences = 0, ar = 0, beats = 0, checkpoints = 0;
  };
  const Stats& stats() const;
  void print_stats();

 private:
  friend class bench::Models;
  friend struct EnvSelfTest;
  friend struct RebuildBench;
  std::unique_ptr<bench::Models> models_;
  std::vector<std::string> plusargs_;
  uint64_t power_low_run_ = 0;
};

// Test registry
using TestFunction = void (*)(Env&);
const std::map<std::string, TestFunction>& test_table();
struct TestRegistrar {
  TestRegistrar(const char* name, TestFunction function);
};

}  // namespace gc
}  // namespace bza
