// Bus-functional models around the block

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <unordered_map>
#include <vector>

#include "Vbza_awc_top.h"
#include "ref_model.h"
#include "report.h"

namespace bza {

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  uint32_t uniform(uint32_t low, uint32_t high) { return low + (uint32_t)(engine_() % ((uint64_t)high - low + 1)); }
  bool chance(double probability) { return probability > 0 && (engine_() % 1000000) < probability * 1000000; }

 private:
  std::mt19937_64 engine_;
};

// Payload stability of one output stream while valid and not ready
class StreamWatch {
 public:
  explicit StreamWatch(const char* name) : name_(name) {}
  void check(Reporter& report, bool valid, bool ready, const std::vector<uint64_t>& payload);
  void reset() { held_ = false; }

 private:
  const char* name_;
  bool held_ = false;
  std::vector<uint64_t> payload_;
};

// AXI4 slave DRAM

struct WriteBurst {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint64_t aw_cycle = 0;
  uint64_t wlast_cycle = 0;
  uint64_t due = 0;
  uint64_t b_cycle = 0;
  bool error = false;
  bool held = false;
  std::vector<Beat> data;
  std::vector<uint16_t> strobe;
};

struct ReadBurst {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint64_t ar_cycle = 0;
  uint64_t due = 0;
  uint64_t last_cycle = 0;
  uint32_t next = 0;
  bool error = false;
  uint32_t error_beats = 0;
  bool held = false;
  std::vector<Beat> data;
};

class AxiDram {
 public:
  AxiDram(Vbza_awc_top* top, Rng& rng, Reporter& report) : top_(top), rng_(rng), report_(report) {}
  void attach(Vbza_awc_top* top) { top_ = top; }

  // Configuration
  int latency = 100;
  double backpressure = 0.25;
  bool hold_ar = false;
  uint64_t ring_base = 0;
  uint64_t l2p_base = 0;

  // Memory access
  Beat read_beat(uint64_t addr) const;
  void write_beat(uint64_t addr, const Beat& beat, uint16_t strobe = 0xFFFF);
  uint32_t read_word(uint64_t addr) const;
  void write_word(uint64_t addr, uint32_t value);
  void clear_all() { memory_.clear(); }
  void clear_volatile();
  bool in_ring(uint64_t addr) const { return addr >= ring_base && addr < ring_base + 16ull * kRingBeats; }

  // Persistent journal region
  // Ring beats are stored as their W beats arrive, so a cut can tear a record.
  // Beats of bursts not yet answered can be taken back to model a lost write.
  std::vector<Beat> ring_image() const;
  void load_ring(const std::vector<Beat>& image);
  std::vector<uint64_t> unacked_ring_beats() const;
  void revert_ring_beat(uint64_t addr);
  bool journal_burst_open() const;

  // Beats never written outside the ring read as random data when nonzero
  uint64_t volatile_seed = 0;

  // Error injection, each used once
  std::function<bool(const WriteBurst&)> fail_write;
  std::function<bool(const ReadBurst&)> fail_read;

  // Answer SLVERR on the beats in the returned mask of the first read given a nonzero mask
  std::function<uint32_t(const ReadBurst&)> fail_read_beats;

  // Slow but legal timing in place of the random one. Every AW, W and AR is
  // taken on the second edge after its valid rises, every write is answered
  // slow_answer cycles after its last data beat, and the last beat of every
  // read is due slow_answer cycles after its address.
  bool slow_timing = false;
  int slow_answer = 108;

  // Hold back the data of every read burst the predicate picks at AR
  std::function<bool(const ReadBurst&)> hold_read;
  void release_reads();
  size_t held_reads() const;

  // Hold back the response of every write burst the predicate picks at AW
  std::function<bool(const WriteBurst&)> hold_write;
  void release_writes();
  size_t held_writes() const;

  // Data driven on the beats of a read answered with an error
  Beat error_beat{{0xBAD0BAD0u, 0xBAD0BAD0u, 0xBAD0BAD0u, 0xBAD0BAD0u}};

  // Cycle interface
  void reset();
  void drive(bool junk);
  void sample();
  void update(uint64_t cycle);
  bool idle() const { return writes_outstanding_ == 0 && reads_outstanding_ == 0 && early_w_.empty(); }
  bool fired() const { return fired_; }

  // Completed transfers of this cycle
  std::vector<WriteBurst> done_writes;
  std::vector<ReadBurst> done_reads;
  std::vector<ReadBurst> read_log;
  std::vector<WriteBurst> write_log;

 private:
  void check_attributes(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                        uint32_t lock, uint32_t cache, uint32_t prot);
  void finish_wdata(WriteBurst* burst, uint64_t cycle, uint64_t wlast_cycle);
  void store_arrival(const WriteBurst& burst, size_t index);

  Vbza_awc_top* top_;
  Rng& rng_;
  Reporter& report_;
  std::unordered_map<uint64_t, Beat> memory_;
  std::map<uint64_t, Beat> ring_undo_;
  uint64_t now_ = 0;

  std::deque<std::unique_ptr<WriteBurst>> awaiting_w_;
  std::deque<std::unique_ptr<WriteBurst>> responses_;
  struct WBeat {
    Beat data;
    uint16_t strobe;
    bool last;
    uint64_t cycle;
  };
  std::deque<WBeat> early_w_;
  std::vector<std::unique_ptr<ReadBurst>> reads_;
  int writes_outstanding_ = 0;
  int reads_outstanding_ = 0;

  // Driven this cycle
  bool awready_ = false, wready_ = false, arready_ = false;
  WriteBurst* b_hold_ = nullptr;
  ReadBurst* r_hold_ = nullptr;

  // Sampled this cycle
  bool aw_fire_ = false, w_fire_ = false, ar_fire_ = false, b_fire_ = false, r_fire_ = false, fired_ = false;
  bool aw_waited_ = false, w_waited_ = false, ar_waited_ = false;
  WriteBurst aw_payload_;
  WBeat w_payload_;
  ReadBurst ar_payload_;
  StreamWatch aw_watch_{"AW"}, w_watch_{"W"}, ar_watch_{"AR"};
};

// Flash back end: PPA grants and programs

struct ProgRequest {
  uint32_t ppa;
  uint32_t lpn;
  uint16_t htag;
  uint32_t offset;
  uint16_t tag;
};

class Flash {
 public:
  Flash(Vbza_awc_top* top, Rng& rng, Reporter& report) : top_(top), rng_(rng), report_(report) {}
  void attach(Vbza_awc_top* top) { top_ = top; }

  // Configuration
  int latency_min = 200;
  int latency_max = 2000;
  double req_backpressure = 0.25;
  double grant_gap = 0.1;
  double fail_rate = 0.0;
  uint32_t next_ppa = 0x01000000;
  std::unordered_map<uint16_t, std::pair<int, int>> latency_by_htag;
  std::function<bool(const ProgRequest&)> fail_if;
  std::deque<ProgRequest> stray;

  // Reuse of released PPAs
  // With reuse on, the back end takes every release it sees and may grant the
  // PPA again once reuse_head_seq, the checkpointed head, is past the
  // releasing record. Retired PPAs and the sources of GC requests in flight
  // are never granted again.
  bool reuse = false;
  double reuse_chance = 0.5;
  uint64_t reuse_head_seq = 0;
  std::function<void(uint32_t ppa)> on_grant;

  void reset();
  void drive(bool junk);
  void sample();
  void update(uint64_t cycle);
  bool fired() const { return grant_fire || req_fire || cpl_fire; }
  size_t outstanding() const { return outstanding_.size(); }

  // Completed transfers of this cycle
  bool grant_fire = false;
  uint32_t grant_taken = 0;
  bool req_fire = false;
  ProgRequest request{};
  bool cpl_fire = false;
  bool cpl_stray = false;
  uint16_t cpl_tag = 0;
  uint32_t cpl_ppa = 0;
  bool cpl_fail = false;

 private:
  struct Program {
    ProgRequest request;
    uint64_t due;
    bool fail;
  };
  Vbza_awc_top* top_;
  Rng& rng_;
  Reporter& report_;
  uint64_t now_ = 0;
  bool grant_hold_ = false;
  uint32_t grant_ppa_ = 0;
  bool req_ready_ = false;
  bool cpl_hold_ = false;
  bool cpl_hold_stray_ = false;
  Program cpl_program_{};
  std::map<uint16_t, Program> outstanding_;

  // Released PPAs by releasing record, and GC sources held until answered
  bool take_reusable(uint32_t* ppa);
  void return_reusable(uint32_t ppa, uint64_t seq);
  bool grant_reused_ = false;
  uint64_t grant_seq_ = 0;
  std::map<uint32_t, uint64_t> released_;
  std::set<std::pair<uint64_t, uint32_t>> pool_;
  std::map<uint8_t, uint32_t> gc_sources_;
  bool rel_fire_ = false, gc_req_fire_ = false, gc_rsp_fire_ = false;
  uint32_t rel_ppa_ = 0, rel_reason_ = 0, gc_src_ = 0;
  uint64_t rel_seq_ = 0;
  uint8_t gc_req_tag_ = 0, gc_rsp_tag_ = 0;
  StreamWatch req_watch_{"prog_req"};
};

// Host side: descriptors, completions, releases and GC

struct ScheduledDesc {
  uint64_t not_before;
  Desc desc;
};

class Host {
 public:
  Host(Vbza_awc_top* top, Rng& rng, Reporter& report) : top_(top), rng_(rng), report_(report) {}
  void attach(Vbza_awc_top* top) { top_ = top; }

  double cpl_backpressure = 0.25;
  double rel_backpressure = 0.25;
  double gc_rsp_backpressure = 0.25;

  void push(const Desc& desc, uint64_t not_before = 0);
  void push_gc(const GcReq& req) { gc_queue_.push_back(req); }
  size_t queued() const { return queue_.size() + desc_hold_ + gc_queue_.size(); }
  size_t gc_queued() const { return gc_queue_.size(); }
  void reset();
  void drive(bool junk);
  void sample(uint64_t cycle);
  void update(uint64_t cycle);
  bool fired() const { return desc_fire || cpl_fire || rel_fire || gc_req_fire || gc_rsp_fire; }

  // Transfers of this cycle
  bool desc_fire = false;
  Desc desc{};
  bool cpl_fire = false;
  CplBeat cpl{};
  bool cpl_shown = false;
  uint16_t cpl_shown_tag = 0;
  bool rel_fire = false;
  uint32_t rel_ppa = 0, rel_reason = 0;
  uint64_t rel_seq = 0;
  bool gc_req_fire = false;
  GcReq gc_req{};
  bool gc_rsp_fire = false;
  uint8_t gc_rsp_tag = 0;
  uint32_t gc_rsp_result = 0;

 private:
  Vbza_awc_top* top_;
  Rng& rng_;
  Reporter& report_;
  uint64_t now_ = 0;
  std::multimap<uint64_t, Desc> queue_;
  bool desc_hold_ = false;
  Desc desc_payload_{};
  std::deque<GcReq> gc_queue_;
  bool gc_hold_ = false;
  bool cpl_ready_ = false, rel_ready_ = false, gc_rsp_ready_ = false;
  StreamWatch cpl_watch_{"cpl"}, rel_watch_{"rel"}, gc_rsp_watch_{"gc_rsp"};
};

// APB4 requester

class Apb {
 public:
  Apb(Vbza_awc_top* top, Reporter& report) : top_(top), report_(report) {}
  void attach(Vbza_awc_top* top) { top_ = top; }

  void start(bool write, uint16_t addr, uint32_t data, uint8_t strobe);
  bool busy() const { return phase_ != 0; }
  void reset() { phase_ = 0; }
  void drive();
  void sample();
  void update();
  bool done = false;
  uint32_t rdata = 0;
  bool slverr = false;

 private:
  Vbza_awc_top* top_;
  Reporter& report_;
  int phase_ = 0;
  bool write_ = false;
  uint16_t addr_ = 0;
  uint32_t data_ = 0;
  uint8_t strobe_ = 0;
  bool complete_ = false;
};

}  // namespace bza
