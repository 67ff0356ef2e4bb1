// Four shards under the collector

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <type_traits>
#include <unordered_map>
#include <vector>

#include "Vbza_sys_tb.h"
#include "dram.h"
#include "ref_model.h"
#include "report.h"
#include "verilated.h"

namespace bza {
namespace sys {

using gcawc::Memory;
using gcawc::ReadBurst;
using gcawc::ReadPins;
using gcawc::ReadPort;
using gcawc::Rng;
using gcawc::WriteBurst;

constexpr uint32_t kNone = 0xFFFFFFFFu;
constexpr int kShards = 4;
constexpr uint32_t kBlocks = 4096;

inline uint32_t sb_of(uint32_t ppa) { return ppa >> 20; }
inline uint32_t make_ppa(uint32_t sb, uint32_t offset) { return (sb << 20) | (offset & 0xFFFFFu); }
inline uint32_t global_lpn(int shard, uint32_t local) {
  return ((local >> 5) << 7) | ((uint32_t)shard << 5) | (local & 31);
}
inline int shard_of(uint32_t global) { return (int)((global >> 5) & 3); }
inline uint32_t local_lpn(uint32_t global) { return ((global >> 7) << 5) | (global & 31); }

// Test settings, each can be changed with a plusarg of the same name
struct Knobs {
  uint32_t sb_pages = 64;
  uint32_t chunks = 6;                // chunks in use per shard, 32 LPNs each
  uint32_t spare = 14;                // FREE superblocks at mount
  uint32_t gc_low = 5;
  uint32_t gc_high = 7;
  uint32_t settle = 1024;
  uint32_t segment_erases = 2;        // erases between two cuts or resets
  uint32_t cuts = 5;                  // power cuts in the run
  uint32_t gc_resets = 1;             // resets of the collector alone
  double hard_share = 0.5;            // cuts without a taken power failure
  uint32_t host_inflight = 10;        // write commands in flight per shard
  uint32_t max_mus = 8;
  uint32_t host_gap = 40;             // mean cycles between descriptors of a shard
  double read_share = 0.2;
  uint32_t read_inflight = 3;
  uint32_t dram_latency = 60;
  double backpressure = 0.2;
  uint32_t prog_min = 100;
  uint32_t prog_max = 600;
  double prog_fail = 0.01;
  uint32_t copy_min = 200;
  uint32_t copy_max = 900;
  double copy_fail = 0.02;
  double copy_read_fail = 0.005;
  double erase_fail = 0.03;
  uint32_t load_latency = 300;
  uint32_t erase_latency = 800;
  uint32_t nand_min = 200;
  uint32_t nand_max = 3000;
  uint32_t fence_max = 60;
  uint32_t checkpoint_interval = 1500;
  uint32_t enable_in_replay = 0;      // 1 sets the collector's ENABLE before the replays end
  uint32_t reset_wait = 1;            // 0 sets ENABLE after a collector reset without waiting for old commands
  uint32_t reset_hunt = 200000;       // cycles to wait for copies and remaps outstanding before a collector reset
  uint32_t old_cpl_delay = 0;         // extra latency of commands the sequencer holds across a collector reset
  uint32_t answer_hold = 0;           // cycles the shards keep APPLY_PAUSE set from a collector reset on
  uint64_t segment_limit = 1500000;   // cycles a segment may take to reach its erases
  uint64_t cycle_limit = 12000000;
};

// Pins of one shard, the same for all four
#define BZA_SHARD_PINS(X, S)                                                                                        \
  X(S, desc_valid) X(S, desc_opcode) X(S, desc_tag) X(S, desc_lpn) X(S, desc_count) X(S, desc_ready)                \
  X(S, cpl_ready) X(S, cpl_valid) X(S, cpl_tag) X(S, cpl_opcode) X(S, cpl_status) X(S, cpl_ppas) X(S, cpl_mask)      \
  X(S, cpl_last) X(S, grant_valid) X(S, grant_ppa) X(S, grant_ready) X(S, prog_req_ready) X(S, prog_req_valid)       \
  X(S, prog_req_ppa) X(S, prog_req_lpn) X(S, prog_req_htag) X(S, prog_req_offset) X(S, prog_req_tag)                 \
  X(S, prog_cpl_valid) X(S, prog_cpl_tag) X(S, prog_cpl_ppa) X(S, prog_cpl_status) X(S, prog_cpl_ready)             \
  X(S, axi_awready) X(S, axi_awvalid) X(S, axi_awid) X(S, axi_awaddr) X(S, axi_awlen) X(S, axi_awsize)               \
  X(S, axi_awburst) X(S, axi_awlock) X(S, axi_awcache) X(S, axi_awprot) X(S, axi_wready) X(S, axi_wvalid)            \
  X(S, axi_wdata) X(S, axi_wstrb) X(S, axi_wlast) X(S, axi_bvalid) X(S, axi_bid) X(S, axi_bresp) X(S, axi_bready)    \
  X(S, axi_arready) X(S, axi_arvalid) X(S, axi_arid) X(S, axi_araddr) X(S, axi_arlen) X(S, axi_arsize)               \
  X(S, axi_arburst) X(S, axi_arlock) X(S, axi_arcache) X(S, axi_arprot) X(S, axi_rvalid) X(S, axi_rid)               \
  X(S, axi_rdata) X(S, axi_rresp) X(S, axi_rlast) X(S, axi_rready) X(S, psel) X(S, penable) X(S, pwrite)             \
  X(S, paddr) X(S, pwdata) X(S, pstrb) X(S, pprot) X(S, pready) X(S, prdata) X(S, pslverr) X(S, power_fail_n)       \
  X(S, quiesce_done) X(S, irq) X(S, rel_valid) X(S, rel_ready) X(S, rel_ppa) X(S, rel_reason) X(S, rel_seq)          \
  X(S, req_valid) X(S, req_ready) X(S, req_tag) X(S, req_lpn) X(S, req_src_ppa) X(S, req_dst_ppa) X(S, rsp_valid)   \
  X(S, rsp_ready) X(S, rsp_tag) X(S, rsp_result)

#define BZA_DECLARE_PIN(S, name) std::remove_reference_t<decltype(Vbza_sys_tb::s0_##name)>* name;
struct ShardPins {
  BZA_SHARD_PINS(BZA_DECLARE_PIN, 0)
};
#undef BZA_DECLARE_PIN

// Flash state of one PPA
struct Page {
  bool programmed = false;
  bool good = false;
  uint32_t lpn = kNone;               // global LPN of the data
  uint64_t version = 0;
};

// A journal record as firmware reads it from the ring
struct RingRecord {
  uint32_t offset = 0;
  uint32_t length = 0;
  uint64_t seq = 0;
  uint32_t type = 0;
  uint32_t flags = 0;
  uint32_t count = 0;
  uint32_t aux = 0;
  std::vector<Beat> beats;
};

struct Release {
  uint32_t ppa;
  uint32_t reason;
  uint64_t seq;
};

// Ring walk with the checks of replay
struct Walk {
  std::vector<RingRecord> records;
  uint32_t stop_off = 0;
  uint64_t stop_seq = 0;
  uint32_t reason = 0;
};

using Table = std::unordered_map<uint32_t, uint32_t>;

uint32_t implied_length(const Beat& header);
bool read_record(const Memory& memory, uint64_t jnl_base, uint32_t offset, uint64_t seq, RingRecord* record,
                 uint32_t* reason);
Walk walk_ring(const Memory& memory, uint64_t jnl_base, uint32_t head_off, uint64_t head_seq);
void apply_record(Table& table, const RingRecord& record, std::vector<Release>* releases);

struct HostCommand {
  Desc desc;
  std::vector<uint64_t> versions;
  uint64_t accept_cycle = 0;
  uint32_t beats_seen = 0;
};

struct NandRead {
  uint32_t ppa;
  uint32_t lpn;
  uint64_t due;
  uint64_t accept_cycle;
};

struct WBeat {
  Beat data;
  uint16_t strobe;
  bool last;
};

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

class Bench;

// One Bzura-AWC instance with its host, back end and firmware state
class Shard {
 public:
  Shard(Bench& bench, int index) : bench(bench), index(index) {}
  Bench& bench;
  int index;
  ShardPins pins{};
  std::unique_ptr<RefModel> model;
  std::unique_ptr<ReadPort> read;

  // Memory layout and firmware state
  uint64_t l2p_base = 0;
  uint64_t jnl_base = 0;
  std::vector<uint32_t> chunks;
  std::vector<uint32_t> lpns;         // shard-local
  Table copy;                         // firmware's checkpointed table
  uint32_t head_off = 0;
  uint64_t head_seq = 0;
  std::set<std::pair<uint64_t, uint32_t>> delivered;

  // Host stream
  std::map<uint16_t, HostCommand> commands;
  uint16_t tag_counter = 0;
  bool desc_hold = false;
  Desc desc_payload{};
  uint64_t next_desc = 0;
  bool cpl_ready = false;
  uint32_t writes_inflight = 0;

  // Back end
  struct Program {
    uint32_t ppa, lpn;
    uint64_t version, due;
    bool fail;
  };
  std::map<uint16_t, Program> programs;
  bool prog_ready = false;
  bool prog_cpl_hold = false;
  uint16_t prog_cpl_tag = 0;
  bool grant_hold = false;
  uint32_t grant_ppa = 0;

  // Write channels
  std::deque<std::unique_ptr<WriteBurst>> awaiting_w;
  std::deque<std::unique_ptr<WriteBurst>> responses;
  std::deque<WBeat> early_w;
  WriteBurst* b_hold = nullptr;
  bool awready = false, wready = false;

  // Journal seen during the epoch
  std::vector<uint8_t> acked;
  uint32_t parse_off = 0;
  std::map<uint64_t, std::vector<uint32_t>> record_ppas;

  // Replay in progress
  bool replaying = false;
  bool replay_done = false;           // irq showed REPLAY_DONE
  std::map<std::pair<uint64_t, uint32_t>, int> replay_releases;
  size_t replay_left = 0;
  Walk walk;
  Table walked;                       // the table replay must leave
  uint64_t cut_cycle = 0;
  std::vector<std::pair<GcReq, uint64_t>> early_remaps;   // taken before irq showed REPLAY_DONE
  void end_replay();

  ApbMaster apb;
  bool rel_ready = false, req_ready = false, rsp_ready = false;

  void bind(Vbza_sys_tb* top);
  void reset_ports();
  void drive();
  void sample();
  void update();
  void on_desc();
  void on_cpl(const CplBeat& beat);
  void on_prog_req();
  void on_prog_cpl();
  void on_write_done(const WriteBurst& burst);
  void parse_journal();
  Desc make_desc();
  bool idle() const;

  // Sampled transfers of the cycle
  struct Sampled {
    bool desc = false, cpl = false, cpl_shown = false, grant = false, prog_req = false, prog_cpl = false;
    bool rel = false, req = false, rsp = false, aw = false, w = false, b = false;
    CplBeat cpl_beat{};
    uint32_t rel_ppa = 0, rel_reason = 0;
    uint64_t rel_seq = 0;
    GcReq req_payload{};
    uint8_t rsp_tag = 0;
    uint32_t rsp_result = 0;
    uint32_t prog_ppa = 0, prog_lpn = 0, prog_offset = 0;
    uint16_t prog_htag = 0, prog_tag = 0;
    WriteBurst aw_payload;
    Beat w_data{};
    uint16_t w_strobe = 0;
    bool w_last = false;
  } now;
};

struct Superblock {
  enum Kind { kUnused, kHost, kCollector } kind = kUnused;
  bool declared = false;
  bool sealed = false;
  bool sealing = false;
  bool free_queued = false;           // erased or declared FREE, not yet offered
  bool erasing = false;               // ERASE issued, completion not seen
  bool bad = false;
  uint32_t granted = 0;
  uint32_t next_offset = 0;
  uint32_t programmed = 0;
  int64_t owed = 0;                   // PPAs still to be released to the collector or to stay mapped
  uint32_t erases = 0;
  std::vector<uint32_t> summary;      // global LPN per offset
};

struct CopyEntry {
  bool used = false;
  uint32_t src = kNone;
  uint32_t dst = kNone;
  bool copying = false;
  bool passed = false;
  bool requested = false;
  uint32_t fails = 0;
};

struct FlashJob {
  uint64_t due = 0;
  uint16_t tag = 0;
  uint8_t op = 0;
  uint8_t status = 0;
  uint32_t sb = 0;
  uint32_t src = 0, dst = 0;
  uint32_t generation = 0;            // collector resets before the command was issued
};

struct Counts {
  uint64_t releases = 0, seals = 0, copies = 0, landed = 0, dropped = 0, errors = 0;
  uint64_t copy_program_fails = 0, copy_read_fails = 0, loads = 0, erases = 0, erase_fails = 0, freed = 0;
  uint64_t fences = 0, checkpoints = 0, nand_reads = 0, host_writes = 0, host_mus = 0, host_reads = 0;
  uint64_t prog_fails = 0, reused_host = 0, reused_gc = 0, cuts = 0, warned = 0, hard = 0, gc_resets = 0;
  uint64_t replayed_records = 0, replay_releases = 0, stuck = 0, worst_quiesce = 0;
  uint64_t resets_with_commands = 0, resets_with_remaps = 0, resets_with_both = 0, old_completions = 0;
  uint64_t old_answers = 0, old_ftags_logged = 0, longest_reset_wait = 0;
  bool log_overflowed = false;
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
  std::unique_ptr<Vbza_sys_tb> top;
  std::unique_ptr<Memory> memory;
  std::vector<std::unique_ptr<Shard>> shards;
  std::unique_ptr<ReadPort> gc_port;
  uint64_t cycle = 0;
  uint64_t p2l_buf = 0;
  Counts counts;

  // Cycle control
  void step();
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  bool ok() const { return !report.stopped() && !report.halted; }
  void stop() { report.halted = true; }
  void describe();

  // Firmware
  uint32_t apb_transfer(ApbMaster& master, bool write, uint16_t addr, uint32_t data, bool* slverr);
  uint32_t awc_read(int shard, uint16_t addr);
  void awc_write(int shard, uint16_t addr, uint32_t data);
  uint64_t awc_read64(int shard, uint16_t lo);
  uint32_t gc_read(uint16_t addr);
  void gc_write(uint16_t addr, uint32_t data);
  void gc_write64(uint16_t lo, uint64_t value);
  uint32_t table_op(uint32_t op, uint32_t sb, uint32_t state, int32_t arg);
  void power_up();
  void mount();
  void configure_gc();
  void rebuild_gc(const char* why, bool enable);
  void checkpoint(Shard& shard);
  void checkpoint_all();
  void poll_gc_log();

  // Run, cuts and resets
  bool segment(uint32_t erases);
  void power_cut();
  void gc_reset();
  bool drain();
  void final_checks();
  int finish();

  // Events used by the shards
  void on_release(Shard& shard, uint32_t ppa, uint32_t reason, uint64_t seq);
  void on_remap_req(Shard& shard, const GcReq& req, bool to_model);
  void on_remap_rsp(Shard& shard, uint8_t tag, uint32_t result);
  uint16_t next_tag(Shard& shard);
  void fill_summary(uint32_t ppa, uint32_t global);
  void try_seal(uint32_t sb);
  uint32_t take_host_ppa();

  std::unordered_map<uint32_t, Page> pages;
  std::unordered_map<uint32_t, uint64_t> latest;    // global LPN to its latest completed version
  uint64_t version_counter = 0;
  std::vector<NandRead> nand_reads;
  std::set<uint32_t> bad_ppas;
  bool host_on = false;
  bool resetting_awc = true;
  bool resetting_gc = true;
  bool power_good = true;
  bool mounted = false;
  void last_progress_mark() { last_progress_ = cycle; }
  Superblock& block(uint32_t sb) { return blocks_[sb]; }

 private:
  void drive_inputs();
  void sample_outputs();
  void update_models();
  void drive_allocator();
  void drive_collector_flash();
  void drive_fence();
  void drive_apb(ApbMaster& master, CData* psel, CData* penable, CData* pwrite, SData* paddr, IData* pwdata,
                 CData* pstrb, CData* pprot);
  void apb_sample(ApbMaster& master, bool pready, uint32_t prdata, bool pslverr);
  void update_fence();
  void update_nand();
  void on_fcmd(uint8_t op, uint16_t tag, uint32_t src, uint32_t dst);
  void on_fcpl(const FlashJob& job);
  void hold_completion(size_t index);
  bool old_tag_outstanding(uint16_t tag) const;
  void on_seal(uint32_t sb);
  void on_free(uint32_t sb);
  void on_gc_grant(uint32_t ppa);
  void check_erase(uint32_t sb);
  void open_block(uint32_t sb, Superblock::Kind kind);
  uint32_t pick_offset(uint32_t sb);
  void new_top(uint64_t reset_seed);
  void check_mapping(const char* when);
  int64_t expected_count(uint32_t sb) const;
  void reset_collector_side(bool sequencer_too);
  size_t old_flash_commands() const;
  size_t remaps_in_shards() const;
  bool wait_with_checkpoints(const std::function<bool()>& done, uint64_t limit);
  std::vector<uint64_t> rebuild_gc_floors_;
  bool take_all_free_ = false;

  std::vector<std::string> plusargs_;
  uint64_t last_progress_ = 0;

  // Allocator
  std::vector<Superblock> blocks_;
  std::vector<uint32_t> declared_;
  std::vector<uint32_t> host_open_;
  uint32_t gc_open_ = kNone;
  std::deque<uint32_t> pool_;
  std::deque<uint32_t> seal_queue_;
  std::deque<uint32_t> free_expected_;
  bool gc_grant_hold_ = false;
  uint32_t gc_grant_ppa_ = 0;
  bool seal_hold_ = false;
  bool free_ready_ = false;
  bool bad_ready_ = false;

  // Collector flash and copies
  bool fcmd_ready_ = false;
  std::vector<FlashJob> flash_jobs_;
  bool fcpl_hold_ = false;
  FlashJob fcpl_job_;
  bool load_out_ = false;
  bool erase_out_ = false;
  std::array<CopyEntry, 256> entries_{};
  std::set<std::pair<int, uint8_t>> stale_tags_;   // remaps sent before a collector reset
  uint32_t generation_ = 0;                         // collector resets so far
  uint64_t stale_since_poll_ = 0;                   // old completions and answers since the last log poll
  uint64_t copies_at_reset_ = 0;

  // Fence
  bool fence_ack_ = false;
  bool fence_seen_ = false;
  bool fence_low_expected_ = false;
  bool fence_since_erase_ = false;
  uint64_t fence_rise_ = 0;
  uint64_t fence_due_ = 0;
  std::array<uint64_t, kShards> head_at_rise_{};

  // Sampled collector transfers
  struct GcSampled {
    bool seal = false, free = false, gc_grant = false, bad = false, fcmd = false, fcpl = false, fence_req = false;
    uint32_t free_sb = 0, bad_ppa = 0;
    uint8_t fcmd_op = 0;
    uint16_t fcmd_tag = 0;
    uint32_t fcmd_src = 0, fcmd_dst = 0;
  } gnow_;

  ApbMaster gc_apb_;
  uint32_t erased_ = 0;
  uint32_t segment_erased_ = 0;
  uint32_t reopened_host_ = 0, reopened_gc_ = 0;
};

}  // namespace sys
}  // namespace bza
