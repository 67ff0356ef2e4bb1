// Behavioral models around the collector

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "env.h"

class Vbza_gc_top;

namespace bza {
namespace gc {
namespace bench {

// Life of a granted PPA
enum PpaState : uint8_t {
  kHostPending,   // granted to a host write, no durable record yet
  kMapped,        // an L2P entry holds it
  kRetiring,      // failed host program, RELEASE record pending
  kGcGranted,     // taken by the collector on the grant input
  kGcCopying,     // COPY outstanding
  kGcCopied,      // COPY passed, no remap yet
  kGcRemapping,   // remap request taken by the shard
  kReleaseQueued, // on a release lane, not taken yet
  kReleased,      // release taken, or subtracted inside the collector
  kLeaked,        // lost by a reset of the collector alone
};

struct PpaInfo {
  uint8_t state = kReleased;
  uint32_t epoch = 0;
};

// Data held by one MU
struct MuData {
  uint32_t lpn = kNone;  // global LPN, kNone for garbage
  uint64_t version = 0;
};

struct Record {
  uint64_t seq = 0;
  uint8_t type = 0;
  std::vector<uint32_t> lpns;
  std::vector<uint32_t> ppas;
  std::vector<uint64_t> versions;
  uint8_t reason = 0;
  bool forced_drop = false;
  uint64_t cycle = 0;
  uint64_t durable = 0;
  uint64_t apply = 0;
  bool applied = false;
  // GC record answer
  uint8_t tag = 0;
  uint32_t epoch = 0;
  int pending_releases = 0;
};

struct QueuedRelease {
  Release release;
  uint64_t due = 0;
  bool injected = false;
};

struct QueuedAnswer {
  RemapAnswer answer;
  uint64_t due = 0;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t epoch = 0;
  bool injected = false;
};

struct Shard {
  std::vector<uint32_t> l2p;
  std::vector<uint64_t> version;        // version of the data each entry maps
  std::vector<uint64_t> writes;         // last version written per LPN
  uint64_t next_seq = 0;
  uint64_t head = 0;
  uint64_t applied = 0;                 // next record to pass, in order
  uint64_t release_scan = 0;            // next record whose RELEASE entries may go out
  std::vector<uint32_t> checkpoint;
  std::vector<uint64_t> checkpoint_versions;
  std::deque<Record> journal;           // records from the head on
  uint64_t next_write = 0;
  uint64_t next_checkpoint = 0;
  uint64_t last_apply = 0;
  uint64_t last_durable = 0;
  std::deque<QueuedRelease> releases;
  bool rel_offer = false;
  std::deque<QueuedAnswer> answers;
  bool rsp_offer = false;
  bool req_ready = false;
  std::map<uint8_t, uint32_t> pending_tags;  // GC tag to its request's epoch
  uint64_t max_rel_seq = 0;
};

struct Superblock {
  uint8_t state = kAbsent;     // the allocator's view: ABSENT, FREE, OPEN, SEALED, BAD
  bool declared = false;
  bool erasing = false;        // ERASE issued, not completed
  uint32_t granted = 0;
  uint32_t unreleased = 0;     // granted PPAs whose release was not taken
  int32_t count = 0;           // what the collector's table should hold
  uint64_t erase_cycle = 0;
  bool erased_once = false;
  std::vector<uint32_t> summary;
};

struct FlashJob {
  FlashCommand command;
  uint64_t due = 0;
  uint8_t status = 0;
  uint32_t epoch = 0;
  bool done = false;           // effects applied, completion ready
  bool injected = false;
};

struct ReadJob {
  AxiRead read;
  uint64_t due = 0;
  uint32_t beat = 0;
  uint8_t resp = 0;
};

struct ApbOp {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  std::function<void(const ApbAccess&)> done;
};

// Payload stability of one collector output
struct StreamWatch {
  const char* name = "";
  bool held = false;
  std::vector<uint64_t> payload;
};

class Models {
 public:
  explicit Models(Env& env);

  // Cycle
  void cycle();
  void drive();
  void sample();
  void update();
  void collector_reset(bool asserted);
  void freeze();
  void leak_frozen_grants();

  // Mount support
  void choose_superblocks(const MountPlan& plan);
  void prefill();
  void start_traffic(bool on);

  // Checks
  void erase_safety(uint32_t sb);
  void final_checks();
  int check_cut(const CutImage& image);
  ReplayResult replay(const CutImage& image, int shard) const;
  CutImage cut() const;

  // Memory, ledger and journal
  void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  uint32_t dram_read(uint64_t addr) const;
  void dram_write(uint64_t addr, uint32_t value);
  void set_l2p(int shard, uint32_t local, uint32_t ppa, uint64_t version);
  void release(int shard, uint32_t ppa, uint8_t reason, uint64_t seq, uint64_t due);
  void ppa_state(uint32_t ppa, uint8_t state);
  void ppa_released(uint32_t ppa);
  bool host_take(uint32_t* ppa);
  void host_write(int shard);
  void apply_due(int shard);
  void do_checkpoint(int shard);
  void seal(uint32_t sb);
  void flash_due(FlashJob& job);
  void schedule_head_write(int shard, uint64_t head);
  void expect_logged(uint8_t code, uint32_t detail);
  void expect_logged_beat(uint8_t code, uint32_t detail);
  void watch(StreamWatch& watch, bool valid, bool ready, const std::vector<uint64_t>& payload);
  void progress();

  Env& env;
  Vbza_gc_top* top;
  Rng& rng;
  std::vector<Observer*> observers;
  Env::Stats stats;

  // Collector reset and power
  bool in_reset = false;
  bool power_n = true;
  uint32_t epoch = 0;
  uint64_t reset_release_cycle = 0;
  uint64_t power_low_cycle = 0;
  uint64_t no_new_requests_from = UINT64_MAX;
  bool counts_exact = true;
  bool frozen = false;
  bool leak_pending = false;

  // Configuration
  MountPlan plan;
  bool mounted = false;
  bool traffic = false;
  uint32_t max_inflight = 256;

  // Memory
  std::unordered_map<uint64_t, uint32_t> memory;
  std::deque<ReadJob> reads;
  std::set<uint8_t> read_ids;
  bool ar_ready = false;
  int beat_job = -1;
  bool r_offer = false;
  AxiBeat beat;

  // Flash
  std::unordered_map<uint32_t, MuData> content;
  std::vector<FlashJob> flash_jobs;
  int cpl_job = -1;
  bool fcmd_ready = false;
  std::map<uint8_t, std::deque<uint8_t>> forced_status;
  bool erase_fenced = false;

  // Allocator
  std::vector<Superblock> sbs;
  std::vector<uint16_t> declared;
  std::deque<uint16_t> free_pool;       // FREE in the allocator's view, in FIFO order
  std::vector<uint32_t> host_open;      // superblocks the host writes
  std::vector<uint32_t> host_next;
  int64_t gc_open = -1;
  uint32_t gc_next = 0;
  std::deque<Seal> seals;
  bool seal_offer = false;
  bool grant_offer = false;
  uint32_t grant_ppa = 0;
  bool free_ready = false;
  std::unordered_map<uint32_t, PpaInfo> ppas;

  // Shards
  Shard shards[kShards];

  // Bad pages expected, per lane and for failed copies
  std::deque<uint32_t> bad_expected[kShards + 1];
  bool bad_ready = false;

  // Fence
  bool fence_hold = false;
  bool fence_prev = false;
  bool fence_ack_prev = false;
  uint64_t fence_due = 0;
  bool fence_pending = false;
  bool fence_ack = false;

  // Firmware
  std::deque<ApbOp> apb_queue;
  int apb_phase = 0;
  ApbAccess apb_last;
  uint64_t next_errlog_poll = 0;
  bool errlog_polling = false;
  std::vector<std::pair<uint64_t, std::pair<int, uint64_t>>> head_writes;
  std::vector<ErrlogEntry> errlog_seen;
  std::multiset<std::pair<uint32_t, uint32_t>> errlog_expected;
  std::multiset<std::pair<uint32_t, uint32_t>> errlog_expected_beat;
  std::set<uint8_t> errlog_allowed;
  bool errlog_any = false;
  bool errlog_overflow = false;

  // Output watches
  StreamWatch watch_free{"free", false, {}};
  StreamWatch watch_bad{"bad", false, {}};
  StreamWatch watch_fcmd{"fcmd", false, {}};
  StreamWatch watch_ar{"ar", false, {}};
  StreamWatch watch_remap[kShards] = {{"remap_req0", false, {}}, {"remap_req1", false, {}},
                                      {"remap_req2", false, {}}, {"remap_req3", false, {}}};
  bool free_prev = false;
  uint32_t free_prev_sb = 0;

  // Transfers of the current cycle
  struct Transfers {
    bool apb = false;
    bool rel[kShards] = {false, false, false, false};
    bool seal = false, free = false, grant = false, bad = false, fcmd = false, fcpl = false;
    bool req[kShards] = {false, false, false, false};
    bool rsp[kShards] = {false, false, false, false};
    bool fence_req = false, fence_ack = false, fence_rise = false, ar = false, r = false;
    uint32_t free_sb = 0, bad_ppa = 0;
    FlashCommand command;
    RemapRequest request[kShards];
    AxiRead read;
    uint32_t prdata = 0;
    bool pslverr = false;
  } t;

  uint8_t floors_written = 0;
  uint64_t last_progress = 0;
  uint64_t next_report = 0;
};

}  // namespace bench
}  // namespace gc
}  // namespace bza
