// Collector and shard 0 testbench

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
#include <unordered_map>
#include <vector>

#include "Vbza_gc_awc_tb.h"
#include "dram.h"
#include "ref_model.h"
#include "report.h"
#include "verilated.h"

namespace bza {
namespace gcawc {

constexpr uint32_t kNone = 0xFFFFFFFFu;
constexpr int kOtherShards = 3;

// The specification's bound on a read of a clear range, handshake to last beat
constexpr uint64_t kClearReadBound = 300;

inline uint32_t sb_of(uint32_t ppa) { return ppa >> 20; }
inline uint32_t make_ppa(uint32_t sb, uint32_t offset) { return (sb << 20) | (offset & 0xFFFFFu); }
inline uint32_t global_lpn(uint32_t local) { return ((local >> 5) << 7) | (local & 31); }
inline uint32_t local_lpn(uint32_t global) { return ((global >> 7) << 5) | (global & 31); }

// Flash state of one PPA
struct Page {
  bool programmed = false;
  bool good = false;
  uint32_t lpn = kNone;               // shard-local LPN of the data
  uint64_t version = 0;
};

// Destinations granted to the collector
enum class Dest { kHeld, kCopying, kProgrammed, kRequested, kMapped, kDropPending, kDropped, kRetired, kInternal };

struct CopyEntry {
  bool used = false;
  uint32_t src = kNone;
  uint32_t dst = kNone;
  bool copying = false;
  bool passed = false;
  bool requested = false;
  bool failed = false;
  uint32_t fails = 0;
};

struct FlashJob {
  uint64_t due = 0;
  uint16_t tag = 0;
  uint8_t op = 0;
  uint8_t status = 0;
  uint32_t sb = 0;
};

struct HostCommand {
  Desc desc;
  std::vector<uint64_t> versions;
  uint64_t accept_cycle = 0;
  uint32_t beats_seen = 0;
  uint32_t chunk = 0;
  uint32_t mask = 0;
  uint32_t issued = 0;                // MUs whose first program was requested
  bool starved_overlap = false;       // overlapped a write waiting for a PPA while the allocator was empty
  bool starved_behind = false;        // taken after a write waiting for a PPA while the allocator was empty
  bool over_bound = false;            // reported past the specification's read bound
  bool stalled = false;               // reported as a hang
};

// A journal record that can hold an overlapping host read
struct Hold {
  uint32_t mask = 0;
  uint64_t start = 0;
  uint64_t end = 0;                   // 0 while durable and not yet applied
  const Command* command = nullptr;   // COMMIT records end at the command's last L2P write
  uint32_t lpn = kNone;               // GC records end at their release and, if landed, their L2P write
  uint32_t dst = kNone;
  bool released = false;
  bool landed = false;
  bool written = false;
};

// Host read waits and allocator starvation seen during the run
struct ReadStats {
  uint64_t reads = 0;
  uint64_t longest = 0, longest_tag = 0, longest_cycle = 0;
  uint64_t clear = 0, longest_clear = 0;
  uint64_t starved = 0, longest_starved = 0;
  uint64_t behind = 0, longest_behind = 0, clear_free = 0, longest_clear_free = 0;
  uint64_t longest_after_clear = 0;
  uint64_t starved_cycles = 0, starved_episodes = 0, longest_episode = 0, episode_start = 0;
  bool starving = false;
  uint64_t longest_fence = 0, fences_by_bound = 0;
};

struct ProgReq {
  uint32_t ppa = 0;
  uint32_t lpn = 0;
  uint16_t htag = 0;
  uint32_t offset = 0;
  uint16_t tag = 0;
};

struct NandRead {
  uint32_t ppa;
  uint32_t lpn;
  uint64_t due;
  uint64_t accept_cycle;
};

struct Superblock {
  enum Kind { kUnused, kHost, kCollector } kind = kUnused;
  uint8_t state = 0;                  // table state the testbench expects
  int64_t count = 0;                  // granted minus released
  uint32_t granted = 0;
  uint32_t next_offset = 0;
  uint32_t programmed = 0;
  bool declared = false;
  bool sealed = false;
  bool sealing = false;
  bool ever_used = false;
  bool prefilled = false;
  uint32_t erases = 0;
  uint64_t max_rel_seq = 0;
  bool released_any = false;
  std::vector<uint32_t> summary;      // global LPN per offset
};

class Bench {
 public:
  Bench(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Bench();

  Reporter report;
  Rng rng;
  uint64_t seed;
  Knobs knobs;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbza_gc_awc_tb> top;
  std::unique_ptr<RefModel> model;
  Memory memory;
  std::unique_ptr<ReadPort> awc_read;
  std::unique_ptr<ReadPort> gc_read;
  uint64_t cycle = 0;

  // Memory layout
  uint64_t l2p_base = 0;
  uint64_t jnl_base = 0;
  uint64_t p2l_buf = 0;
  uint64_t other_l2p_base[kOtherShards] = {0, 0, 0};
  uint32_t awc_head_off = 0;
  uint64_t awc_head_seq = 0;
  uint64_t other_floor[kOtherShards] = {0, 0, 0};

  // Cycle control
  void step();
  void describe();
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  bool ok() const { return !report.stopped() && !report.halted; }
  void stop() { report.halted = true; }

  // Firmware
  uint32_t awc_read_reg(uint16_t addr);
  void awc_write_reg(uint16_t addr, uint32_t data);
  uint64_t awc_read64(uint16_t lo);
  uint32_t gc_read_reg(uint16_t addr, bool* slverr = nullptr);
  void gc_write_reg(uint16_t addr, uint32_t data);
  void gc_write64(uint16_t lo, uint64_t value);
  uint32_t table_op(uint32_t op, uint32_t sb, uint32_t state, int32_t arg);
  void power_up();
  void mount_awc();
  void mount_gc();
  void checkpoint();
  void set_host(bool on) { host_on_ = on; }

  // Run and results
  bool collect();
  bool drain();
  void final_checks();
  int finish();

 private:
  // Port models
  void drive_inputs();
  void sample_outputs();
  void update_models();
  void drive_host();
  void drive_flash();
  void drive_allocator();
  void drive_collector_flash();
  void drive_fence();
  void drive_apb();

  // Events
  void on_desc();
  void on_grant_awc(uint32_t ppa);
  void on_prog_req();
  void on_prog_cpl();
  void on_cpl();
  void on_release(uint32_t ppa, uint32_t reason, uint64_t seq);
  void on_remap_req(uint8_t tag, uint32_t lpn, uint32_t src, uint32_t dst);
  void on_remap_rsp(uint8_t tag, uint32_t result);
  void on_write_done(const WriteBurst& burst);
  void on_gc_ar(const ReadBurst& burst);
  void on_fcmd(uint8_t op, uint16_t tag, uint32_t src, uint32_t dst);
  void on_fcpl(const FlashJob& job);
  void on_seal(uint32_t sb, uint32_t count);
  void on_free(uint32_t sb);
  void on_gc_grant(uint32_t ppa);
  void on_bad(uint32_t ppa);
  void update_writes();
  void update_fence();
  void update_nand();
  void update_reads();
  void finish_read(const HostCommand& command);
  bool read_held(const HostCommand& command, uint64_t* clear_from) const;
  void add_hold(const Record& record, uint32_t type, uint64_t seq);
  void end_gc_hold(uint64_t seq, uint32_t reason);
  void parse_journal();
  void check_erase(uint32_t sb);
  uint64_t head_at(uint64_t when) const;
  void count_change(uint32_t sb, int64_t delta, const char* why);

  // Allocator
  void open_host();
  bool open_collector();
  void try_seal(uint32_t sb);
  uint32_t pick_offset(Superblock& block);
  void fill_summary(uint32_t ppa, uint32_t global);

  // Host
  Desc make_desc();
  uint16_t next_tag();
  bool dest_terminal(Dest dest) const;

  std::vector<std::string> plusargs_;
  bool awc_reset_ = true;
  bool gc_reset_ = true;
  bool host_on_ = false;

  // Working set and data
  std::vector<uint32_t> chunks_;
  std::unordered_map<uint32_t, uint64_t> latest_;
  std::unordered_map<uint32_t, Page> pages_;
  uint64_t version_counter_ = 0;

  // Host stream
  std::map<uint16_t, HostCommand> commands_;
  uint16_t tag_counter_ = 0;
  bool desc_hold_ = false;
  Desc desc_payload_{};
  uint64_t next_desc_ = 0;
  bool cpl_ready_ = false;
  uint32_t writes_inflight_ = 0;
  std::vector<NandRead> nand_reads_;
  std::unordered_map<uint32_t, std::vector<Hold>> holds_;
  std::map<uint64_t, std::pair<uint32_t, size_t>> gc_holds_;
  bool grant_starved_ = false;
  bool fence_by_bound_ = false;
  uint64_t host_writes_ = 0, host_reads_ = 0, host_mus_ = 0;

  // Shard 0 flash
  struct Program {
    uint32_t ppa, lpn;
    uint64_t version, due;
    bool fail;
  };
  std::map<uint16_t, Program> programs_;
  bool prog_ready_ = false;
  bool prog_cpl_hold_ = false;
  uint16_t prog_cpl_tag_ = 0;

  // Allocator
  std::vector<Superblock> blocks_;
  std::vector<uint32_t> host_open_;
  uint32_t gc_open_ = kNone;
  std::deque<uint32_t> pool_;
  std::deque<uint32_t> reserve_;
  std::deque<uint32_t> seal_queue_;
  std::set<uint32_t> bad_ppas_;
  bool awc_grant_hold_ = false;
  uint32_t awc_grant_ppa_ = 0;
  bool gc_grant_hold_ = false;
  uint32_t gc_grant_ppa_ = 0;
  bool seal_hold_ = false;
  bool free_ready_ = false;
  bool bad_ready_ = false;
  std::deque<uint32_t> free_expected_;
  uint32_t reserve_taken_ = 0;
  bool reserve_empty_ = false;
  std::vector<uint32_t> declared_;

  // Collector flash, copies and destinations
  bool fcmd_ready_ = false;
  std::vector<FlashJob> flash_jobs_;
  bool fcpl_hold_ = false;
  FlashJob fcpl_job_;
  bool load_out_ = false;
  bool erase_out_ = false;
  std::array<CopyEntry, 256> entries_{};
  std::map<uint32_t, Dest> dests_;
  std::deque<uint32_t> bad_retired_;
  std::deque<uint32_t> bad_copies_;
  std::set<uint32_t> loaded_;
  uint32_t copy_retry_ = 3;
  std::set<uint32_t> gave_up_;
  std::set<uint32_t> stuck_allowed_;
  std::set<uint32_t> stuck_logged_;

  // Fence
  bool fence_ack_ = false;
  bool fence_seen_ = false;
  uint64_t fence_rise_ = 0;
  uint64_t fence_due_ = 0;
  bool fence_done_ = false;
  bool fence_low_expected_ = false;
  bool fence_since_erase_ = false;

  // Journal
  std::vector<uint8_t> acked_;
  uint32_t parse_off_ = 0;
  std::map<uint64_t, std::vector<uint32_t>> record_ppas_;
  std::map<uint64_t, int> releases_left_;
  uint64_t gc_head_written_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> head_history_;
  uint64_t head_at_rise_ = 0;
  uint32_t fw_head_off_ = 0;

  // AWC write channels
  std::deque<std::unique_ptr<WriteBurst>> awaiting_w_;
  std::deque<std::unique_ptr<WriteBurst>> responses_;
  struct WBeat {
    Beat data;
    uint16_t strobe;
    bool last;
  };
  std::deque<WBeat> early_w_;
  WriteBurst* b_hold_ = nullptr;
  bool awready_ = false, wready_ = false;

  // APB
  struct ApbMaster {
    int phase = 0;
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    bool done = false;
    bool complete = false;
    uint32_t rdata = 0;
    bool slverr = false;
  };
  ApbMaster awc_apb_, gc_apb_;
  uint32_t apb_transfer(ApbMaster& master, bool write, uint16_t addr, uint32_t data, bool* slverr);
  void apb_sample(ApbMaster& master, bool pready, uint32_t prdata, bool pslverr);

  // Sampled transfers of the current cycle
  struct Sampled {
    bool desc = false, cpl = false, cpl_shown = false, awc_grant = false, prog_req = false, prog_cpl = false;
    bool rel = false, req = false, rsp = false;
    bool seal = false, free = false, gc_grant = false, bad = false, fcmd = false, fcpl = false;
    bool aw = false, w = false, b = false;
    CplBeat cpl_beat{};
    uint32_t rel_ppa = 0, rel_reason = 0;
    uint64_t rel_seq = 0;
    GcReq req_payload{};
    uint8_t rsp_tag = 0;
    uint32_t rsp_result = 0;
    uint32_t free_sb = 0, bad_ppa = 0;
    uint8_t fcmd_op = 0;
    uint16_t fcmd_tag = 0;
    uint32_t fcmd_src = 0, fcmd_dst = 0;
    ProgReq prog{};
    WriteBurst aw_payload;
    Beat w_data{};
    uint16_t w_strobe = 0;
    bool w_last = false;
    bool fence_req = false;
  } now_;

  // Counts seen at the ports
  uint64_t last_progress_ = 0;
 public:
  struct Counts {
    uint64_t releases = 0, seals = 0, copies = 0, first_copies = 0, landed = 0, dropped = 0, errors = 0;
    uint64_t program_fails = 0, read_fails = 0, loads = 0, erases = 0, freed = 0, fences = 0;
    uint64_t gc_grants = 0, awc_grants = 0, bad = 0, remaps = 0, checkpoints = 0, nand_reads = 0;
    uint64_t reason[5] = {0, 0, 0, 0, 0};
  } counts;

 private:
  uint32_t erased_total_ = 0;
  uint32_t erased_written_ = 0;
  uint32_t erased_prefill_ = 0;
  uint32_t erased_copies_ = 0;
  uint32_t reopened_ = 0;
  bool take_all_free_ = false;
 public:
  bool mounted_ = false;

 private:
  uint64_t landed_while_host_ = 0;

 public:
  ReadStats read_stats;
  bool expect_starvation = false;
};

}  // namespace gcawc
}  // namespace bza
