// Summary scanner unit test

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vbza_gc_scan_bench.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr uint32_t kNone = 0xFFFFFFFFu;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;
constexpr uint32_t kPass = 0;
constexpr uint32_t kErrP2lFail = 12;
constexpr uint32_t kErrAxiRead = 13;
constexpr int kShards = 4;
constexpr int kLatency = 100;
constexpr int kSummaryIds = 4;
constexpr int kIds = 16;
constexpr uint64_t kAddrMask = (uint64_t(1) << 40) - 1;

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

// Address split of a global LPN
int shard_of(uint32_t lpn) { return int((lpn >> 5) & 3); }
uint32_t local_of(uint32_t lpn) { return ((lpn >> 7) << 5) | (lpn & 31); }

enum class Fault { kNone, kFreeze, kReset };
enum class Mover { kAlways, kRandom, kOnePer16, kStalls };

// Traffic of one scan
struct Knobs {
  uint32_t pages = 256;
  double none = 0.2;
  double valid = 0.5;
  double bad_line = 0.0;
  bool bad_burst = false;
  bool load_fail = false;
  bool recount = false;
  Fault fault = Fault::kNone;
  Mover mover = Mover::kRandom;
};

struct Scan {
  Knobs knobs;
  uint32_t sb = 0;
  int slot = 0;
  std::vector<uint32_t> summary;
  std::map<uint32_t, int> bad_bursts;  // burst to failing beat
  std::set<uint64_t> bad_lines;

  // Expected at the start
  std::set<uint32_t> valid;  // offsets
  std::multiset<uint32_t> err_lpns;
  std::multiset<uint64_t> lines;
  std::set<uint32_t> bad_burst_addrs;

  // Seen
  std::set<uint32_t> moved;
  std::set<uint32_t> bursts_read;
  std::vector<std::pair<uint32_t, uint32_t>> errors;
  uint64_t started = 0;
  uint64_t loaded = 0;
  uint64_t first_move = 0;
  uint64_t last_move = 0;
  uint64_t starved = 0;
  int events = 0;
  int reads = 0;
  uint64_t sum_error_at = 0;
  int reads_after_error = 0;
};

struct Read {
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int beat = 0;
  uint64_t due = 0;
  int bad_beat = -1;
};

struct Config {
  uint64_t p2l = 0;
  uint64_t base[kShards] = {};
  uint32_t pages = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_gc_scan_bench>(context_.get());
    report_.test = "gc_scan";
    report_.seed = seed;

    // Give the asynchronous reset an edge to act on
    dut_->rst_n = 1;
    dut_->clk = 1;
    dut_->eval();
  }

  int run(uint64_t cycles) {
    reset(4);
    rate_invalid();
    rate_valid();
    directed();
    if (big_) full_superblock();
    random_scans(cycles);
    report_.note("%d scans, %d recounts, %llu valid MUs moved, %d resets, %d freezes, %llu cycles",
                 scans_done_, recounts_done_, (unsigned long long)moved_total_, resets_, freezes_,
                 (unsigned long long)now_);
    return report_.failed() ? 1 : 0;
  }

  bool big_ = false;

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_gc_scan_bench> dut_;
  bza::Reporter report_;
  uint64_t now_ = 0;

  // Memory contents
  std::unordered_map<uint64_t, uint32_t> l2p_;  // by word address
  std::vector<uint32_t> p2l_mem_;
  Config cfg_;

  // Scans offered and running
  std::unique_ptr<Scan> offer_scan_;
  std::unique_ptr<Scan> offer_recount_;
  std::unique_ptr<Scan> active_;
  bool active_recount_ = false;
  bool er_idle_ = true;
  int er_idle_hold_ = 0;

  // Flash model
  bool load_pending_ = false;
  uint64_t load_due_ = 0;
  bool load_seen_ = false;

  // DRAM model
  std::vector<Read> reads_;
  bool id_open_[kIds] = {};
  bool beat_valid_ = false;
  int beat_read_ = -1;
  uint32_t beat_words_[4] = {};
  uint32_t beat_resp_ = 0;
  bool beat_last_ = false;
  int beat_id_ = 0;
  int outstanding_ = 0;
  int ar_pct_ = 75;
  int r_pct_ = 75;

  // Mover model
  uint64_t last_take_ = 0;
  int stall_phase_ = 0;
  bool mv_ready_ = false;

  // Freeze and reset
  bool frozen_ = false;
  uint64_t frozen_at_ = 0;
  int ar_after_freeze_ = 0;
  bool prev_fl_valid_ = false;
  bool in_reset_ = false;

  int scans_done_ = 0;
  int recounts_done_ = 0;
  uint64_t moved_total_ = 0;
  int resets_ = 0;
  int freezes_ = 0;

  uint32_t rand32() { return uint32_t(rng_()); }
  int pct() { return int(rng_() % 100); }
  double unit() { return double(rng_() % 1000000) / 1000000.0; }

  // Memory words
  uint32_t read_word(uint64_t addr) {
    addr &= kAddrMask;
    if (addr >= cfg_.p2l && addr < cfg_.p2l + 4 * uint64_t(p2l_mem_.size())) {
      return p2l_mem_[(addr - cfg_.p2l) / 4];
    }
    auto it = l2p_.find(addr);
    if (it != l2p_.end()) return it->second;
    return uint32_t(mix(addr + 11));
  }

  uint64_t l2p_addr(uint32_t lpn) const {
    return (cfg_.base[shard_of(lpn)] + 4 * uint64_t(local_of(lpn))) & kAddrMask;
  }

  // New configuration between batches
  void new_config(uint32_t pages) {
    cfg_.pages = pages;
    cfg_.p2l = (uint64_t(0xF0 + rng_() % 8) << 32) | (rng_() & 0xFFFFF000u);
    for (int s = 0; s < kShards; s++) {
      cfg_.base[s] = (uint64_t(16 * s + rng_() % 8) << 32) | (rng_() & 0xFFFFF000u);
    }
    p2l_mem_.assign(pages, 0);
    for (uint32_t o = 0; o < pages; o++) p2l_mem_[o] = uint32_t(mix(o + now_));
  }

  // Build the summary and the L2P entries of one scan
  std::unique_ptr<Scan> make_scan(const Knobs& knobs) {
    auto scan = std::make_unique<Scan>();
    scan->knobs = knobs;
    scan->sb = rand32() % 4096;
    scan->slot = int(rng_() % 2);
    scan->summary.resize(knobs.pages);
    uint32_t run = rand32();
    for (uint32_t o = 0; o < knobs.pages; o++) {
      uint32_t lpn;
      if (unit() < knobs.none) {
        lpn = kNone;
      } else if (o > 0 && pct() < 3) {
        lpn = scan->summary[rng_() % o];
        if (lpn == kNone) lpn = rand32() & 0x7FFFFFFF;
      } else if (pct() < 70) {
        lpn = ++run == kNone ? ++run : run;
      } else {
        lpn = run = rand32() & 0xFFFFFFFE;
      }
      scan->summary[o] = lpn;
      if (lpn == kNone) continue;
      uint32_t ppa = (scan->sb << 20) | o;
      uint64_t addr = l2p_addr(lpn);
      if (unit() < knobs.valid) {
        l2p_[addr] = ppa;
      } else {
        int pick = pct();
        if (pick < 30) {
          l2p_[addr] = kNone;
        } else if (pick < 60) {
          l2p_[addr] = (scan->sb << 20) | ((o + 1 + rand32() % 7) & 0xFFFFF);
        } else if (pick < 80) {
          l2p_[addr] = (((scan->sb + 1) & 0xFFF) << 20) | o;
        } else {
          l2p_[addr] = rand32();
        }
        if (l2p_[addr] == ppa) l2p_[addr] ^= 1;
      }
    }
    if (knobs.bad_burst) {
      uint32_t bursts = knobs.pages / 32;
      int count = 1 + int(rng_() % 2);
      for (int i = 0; i < count; i++) scan->bad_bursts[rand32() % bursts] = int(rng_() % 8);
    }
    if (knobs.bad_line > 0) {
      for (uint32_t o = 0; o < knobs.pages; o++) {
        if (scan->summary[o] != kNone && unit() < knobs.bad_line) {
          scan->bad_lines.insert(l2p_addr(scan->summary[o]) & ~uint64_t(15));
        }
      }
    }
    return scan;
  }

  // Expected results from the memory as it stands
  void expect(Scan& scan) {
    for (uint32_t o = 0; o < scan.knobs.pages; o++) {
      uint32_t lpn = scan.summary[o];
      if (lpn == kNone) continue;
      uint64_t addr = l2p_addr(lpn);
      uint64_t line = addr & ~uint64_t(15);
      scan.lines.insert(line);
      if (scan.bad_lines.count(line)) {
        scan.err_lpns.insert(lpn);
      } else if (read_word(addr) == ((scan.sb << 20) | o)) {
        scan.valid.insert(o);
      }
    }
    for (auto& b : scan.bad_bursts) {
      scan.bad_burst_addrs.insert(uint32_t(cfg_.p2l + 128 * uint64_t(b.first)));
    }
  }

  // Drive and clock
  void drive() {
    auto* d = dut_.get();
    d->rst_n = in_reset_ ? 0 : 1;
    d->cr_frozen = frozen_;
    d->cr_sb_pages = cfg_.pages;
    d->cr_p2l_buf = cfg_.p2l;
    for (int w = 0; w < 5; w++) d->cr_l2p_base[w] = 0;
    for (int s = 0; s < kShards; s++) {
      for (int b = 0; b < 40; b++) {
        if ((cfg_.base[s] >> b) & 1) {
          int bit = 40 * s + b;
          d->cr_l2p_base[bit / 32] |= 1u << (bit % 32);
        }
      }
    }
    d->er_sc_valid = offer_scan_ != nullptr;
    d->er_sc_sb = offer_scan_ ? offer_scan_->sb : 0;
    d->er_sc_slot = offer_scan_ ? offer_scan_->slot : 0;
    d->cr_recount_valid = offer_recount_ != nullptr;
    d->cr_recount_sb = offer_recount_ ? offer_recount_->sb : 0;
    if (er_idle_hold_ > 0) {
      er_idle_hold_--;
    } else if (pct() < 2) {
      er_idle_ = !er_idle_ || pct() < 30;
      er_idle_hold_ = int(rng_() % 40);
    }
    d->er_idle = er_idle_;

    // Flash port
    d->fl_sc_ready = pct() < 70;
    d->fl_sc_cpl_valid = 0;
    d->fl_sc_cpl_status = 0;
    if (load_pending_ && now_ >= load_due_ && !in_reset_) {
      d->fl_sc_cpl_valid = 1;
      d->fl_sc_cpl_status = (active_ && active_->knobs.load_fail) ? 1 + rand32() % 3 : kPass;
    }

    // Mover
    Mover mode = active_ ? active_->knobs.mover : Mover::kRandom;
    switch (mode) {
      case Mover::kAlways:
        mv_ready_ = true;
        break;
      case Mover::kRandom:
        mv_ready_ = pct() < 75;
        break;
      case Mover::kOnePer16:
        mv_ready_ = last_take_ == 0 || now_ >= last_take_ + 16;
        break;
      case Mover::kStalls:
        stall_phase_ = (stall_phase_ + 1) % 260;
        mv_ready_ = stall_phase_ >= 200;
        break;
    }
    d->mv_sc_ready = mv_ready_;

    // DRAM
    d->axi_arready = pct() < ar_pct_;
    if (!beat_valid_ && !in_reset_ && pct() < r_pct_) pick_beat();
    d->axi_rvalid = beat_valid_;
    d->axi_rid = beat_id_;
    for (int w = 0; w < 4; w++) d->axi_rdata[w] = beat_words_[w];
    d->axi_rresp = beat_resp_;
    d->axi_rlast = beat_last_;
  }

  void pick_beat() {
    std::vector<int> ready;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].due <= now_) ready.push_back(int(i));
    }
    if (ready.empty()) return;
    int i = ready[rng_() % ready.size()];
    Read& r = reads_[i];
    uint64_t addr = r.addr + 16 * uint64_t(r.beat);
    for (int w = 0; w < 4; w++) beat_words_[w] = read_word(addr + 4 * w);
    bool bad = r.id < kSummaryIds ? r.bad_beat == r.beat
                                  : active_ && active_->bad_lines.count(addr & ~uint64_t(15)) > 0;
    beat_resp_ = bad ? kSlvErr : kOkay;
    beat_last_ = r.beat == r.len;
    beat_id_ = r.id;
    beat_read_ = i;
    beat_valid_ = true;
  }

  void tick() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    observe();
    dut_->clk = 1;
    dut_->eval();
    now_++;
    report_.cycle = now_;
  }

  // Observe one cycle before its edge
  void observe() {
    auto* d = dut_.get();
    if (in_reset_) {
      if (d->sc_er_ready || d->sc_recount_ready || d->axi_arvalid || d->sc_mv_valid) {
        report_.fail("port open in reset");
      }
      return;
    }
    if (int(d->ax_outstanding) != outstanding_) {
      report_.fail("ax_outstanding %d, expected %d", int(d->ax_outstanding), outstanding_);
    }

    // Starts
    bool start = d->er_sc_valid && d->sc_er_ready;
    bool recount = d->cr_recount_valid && d->sc_recount_ready;
    if (recount && (!er_idle_ || d->er_sc_valid)) report_.fail("recount taken while a victim is offered or in progress");
    if (start && recount) report_.fail("start and recount taken together");
    if ((start || recount) && active_) report_.fail("start taken while a scan runs");
    if (frozen_ && (start || recount)) report_.fail("start taken while frozen");
    if (d->sc_busy != (active_ != nullptr && active_->started < now_)) {
      if (!(active_ && frozen_)) report_.fail("sc_busy %d while the model has %s", d->sc_busy, active_ ? "a scan" : "none");
    }

    // Flash command
    if (d->sc_fl_valid && !prev_fl_valid_ && frozen_ && now_ > frozen_at_) report_.fail("LOAD_P2L raised while frozen");
    prev_fl_valid_ = d->sc_fl_valid;
    if (d->sc_fl_valid && d->fl_sc_ready) {
      if (!active_ || load_seen_) {
        report_.fail("unexpected LOAD_P2L");
      } else {
        if (d->sc_fl_sb != active_->sb) report_.fail("LOAD_P2L for %u, expected %u", d->sc_fl_sb, active_->sb);
        load_seen_ = true;
        load_pending_ = true;
        load_due_ = now_ + 5 + rng_() % 200;
      }
    }
    if (d->fl_sc_cpl_valid) {
      load_pending_ = false;
      if (active_ && d->fl_sc_cpl_status == kPass) {
        for (uint32_t o = 0; o < active_->knobs.pages; o++) p2l_mem_[o] = active_->summary[o];
      }
      if (active_) active_->loaded = now_;
    }

    // AR channel
    if (d->axi_arvalid && d->axi_arready) on_ar();

    // R channel
    if (!d->axi_rready && now_ > 1 && d->axi_rvalid) report_.fail("RREADY low");
    if (beat_valid_ && d->axi_rready) on_r();

    // Mover
    if (d->sc_mv_valid && mv_ready_) on_move();
    if (active_ && mv_ready_ && !d->sc_mv_valid && active_->first_move != 0 &&
        active_->knobs.mover == Mover::kOnePer16 && active_->moved.size() < active_->valid.size()) {
      active_->starved++;
    }

    // Errors and events
    if (d->sc_err_valid) {
      if (frozen_ && now_ > frozen_at_ + 1) report_.fail("error logged after the freeze");
      if (!active_) {
        report_.fail("error %u with no scan", d->sc_err_code);
      } else {
        active_->errors.push_back({d->sc_err_code, d->sc_err_info});
      }
    }
    if (d->sc_evt_valid_mu) {
      if (frozen_ && now_ > frozen_at_ + 1) report_.fail("valid MU event after the freeze");
      if (active_) active_->events++;
    }

    // Ends
    if (d->sc_done_valid || d->sc_recount_done) {
      if (frozen_) report_.fail("scan ended while frozen");
      finish(d->sc_recount_done, d->sc_recount_done ? d->sc_recount_ok : d->sc_done_ok, d->sc_done_slot,
             d->sc_recount_count);
    }

    if (start) begin_scan(false);
    if (recount) begin_scan(true);
  }

  void begin_scan(bool recount) {
    active_ = recount ? std::move(offer_recount_) : std::move(offer_scan_);
    active_recount_ = recount;
    active_->started = now_;
    expect(*active_);
    load_seen_ = false;
    last_take_ = 0;
  }

  void on_ar() {
    auto* d = dut_.get();
    int id = d->axi_arid;
    uint64_t addr = d->axi_araddr;
    if (frozen_) ar_after_freeze_++;
    if (id_open_[id]) report_.fail("AR ID %d reused before its last beat", id);
    if (d->axi_arsize != 4 || d->axi_arburst != 1 || d->axi_arlock != 0 || d->axi_arcache != 3 ||
        d->axi_arprot != 0) {
      report_.fail("AR attributes size %d burst %d lock %d cache %d prot %d", d->axi_arsize, d->axi_arburst,
                   d->axi_arlock, d->axi_arcache, d->axi_arprot);
    }
    Read r;
    r.id = id;
    r.addr = addr;
    r.len = d->axi_arlen;
    r.due = now_ + kLatency;
    if (!active_) {
      report_.fail("AR with no scan");
    } else if (active_->loaded == 0 || frozen_) {
      if (!frozen_) report_.fail("AR before the summary was loaded");
    } else if (id < kSummaryIds) {
      uint64_t offset = (addr - cfg_.p2l) & kAddrMask;
      uint32_t burst = uint32_t(offset / 128);
      if (r.len != 7 || offset % 128 != 0 || burst >= active_->knobs.pages / 32) {
        report_.fail("summary read at %llx length %d", (unsigned long long)addr, r.len);
      } else if (!active_->bursts_read.insert(burst).second) {
        report_.fail("summary burst %u read twice", burst);
      }
      auto bad = active_->bad_bursts.find(burst);
      if (bad != active_->bad_bursts.end()) r.bad_beat = bad->second;
    } else {
      auto it = active_->lines.find(addr);
      if (r.len != 0) report_.fail("L2P read of length %d", r.len);
      if (it == active_->lines.end()) {
        report_.fail("unexpected L2P read at %llx", (unsigned long long)addr);
      } else {
        active_->lines.erase(it);
      }
    }
    if (active_) {
      active_->reads++;
      if (active_->sum_error_at != 0 && now_ > active_->sum_error_at + 2) active_->reads_after_error++;
    }
    id_open_[id] = true;
    outstanding_++;
    if (outstanding_ > 16) report_.fail("%d reads outstanding", outstanding_);
    reads_.push_back(r);
  }

  void on_r() {
    Read& r = reads_[beat_read_];
    if (r.id < kSummaryIds && beat_resp_ != kOkay && active_ && active_->sum_error_at == 0) {
      active_->sum_error_at = now_;
    }
    r.beat++;
    beat_valid_ = false;
    if (beat_last_) {
      id_open_[r.id] = false;
      outstanding_--;
      reads_.erase(reads_.begin() + beat_read_);
    }
  }

  void on_move() {
    auto* d = dut_.get();
    if (!active_ || active_recount_) {
      if (!frozen_) report_.fail("valid MU with no scan");
      return;
    }
    Scan& s = *active_;
    uint32_t src = d->sc_mv_src;
    uint32_t offset = src & 0xFFFFF;
    if ((src >> 20) != s.sb || offset >= s.knobs.pages) {
      report_.fail("valid MU %08x outside superblock %u", src, s.sb);
      return;
    }
    uint32_t lpn = s.summary[offset];
    if (!s.valid.count(offset)) report_.fail("MU %08x is not valid", src);
    if (!s.moved.insert(offset).second) report_.fail("MU %08x moved twice", src);
    if (d->sc_mv_lpn != local_of(lpn) || int(d->sc_mv_shard) != shard_of(lpn)) {
      report_.fail("MU %08x has LPN %08x shard %d, expected %08x shard %d", src, d->sc_mv_lpn, d->sc_mv_shard,
                   local_of(lpn), shard_of(lpn));
    }
    if (int(d->sc_mv_slot) != s.slot) report_.fail("MU %08x slot %d, expected %d", src, d->sc_mv_slot, s.slot);
    if (s.first_move == 0) s.first_move = now_;
    s.last_move = now_;
    last_take_ = now_;
    moved_total_++;
  }

  // Compare a finished scan with the model
  void finish(bool recount, bool ok, int slot, uint32_t count) {
    if (!active_) {
      report_.fail("scan end with no scan");
      return;
    }
    Scan& s = *active_;
    if (recount != active_recount_) report_.fail("end of the wrong kind of scan");
    bool want_ok = !s.knobs.load_fail && s.bad_bursts.empty();
    if (ok != want_ok) report_.fail("scan of %u ended ok=%d, expected %d", s.sb, ok, want_ok);
    if (!recount && slot != s.slot) report_.fail("done slot %d, expected %d", slot, s.slot);
    int summary_errors = 0;
    std::multiset<uint32_t> err_lpns;
    for (auto& e : s.errors) {
      if (s.knobs.load_fail) {
        if (e.first != kErrP2lFail || e.second != s.sb) report_.fail("error %u %08x on a failed load", e.first, e.second);
      } else if (e.first != kErrAxiRead) {
        report_.fail("error code %u", e.first);
      } else if (s.bad_burst_addrs.count(e.second)) {
        summary_errors++;
      } else {
        err_lpns.insert(e.second);
      }
    }
    if (s.knobs.load_fail) {
      if (s.errors.size() != 1) report_.fail("%zu errors for a failed load", s.errors.size());
      if (s.reads != 0) report_.fail("%d reads after a failed load", s.reads);
      if (!s.moved.empty()) report_.fail("MUs moved after a failed load");
    } else if (!s.bad_bursts.empty()) {
      std::set<uint32_t> distinct;
      for (auto& e : s.errors) {
        if (s.bad_burst_addrs.count(e.second) && !distinct.insert(e.second).second) {
          report_.fail("summary error at %08x logged twice", e.second);
        }
      }
      if (summary_errors == 0) report_.fail("summary read error not logged");
      // Only the requests already in the scanner's and the port's registers may follow the error
      if (s.reads_after_error > 4) report_.fail("%d reads issued after the summary error", s.reads_after_error);
      for (uint32_t lpn : err_lpns) {
        if (!s.err_lpns.count(lpn)) report_.fail("AXI_READ %08x not expected", lpn);
      }
    } else {
      if (err_lpns != s.err_lpns) report_.fail("%zu L2P read errors logged, expected %zu", err_lpns.size(), s.err_lpns.size());
      if (!s.lines.empty()) report_.fail("%zu L2P reads missing", s.lines.size());
      if (s.bursts_read.size() != s.knobs.pages / 32) report_.fail("%zu summary bursts read", s.bursts_read.size());
      if (!recount && s.moved != s.valid) report_.fail("%zu MUs moved, expected %zu", s.moved.size(), s.valid.size());
      if (recount && count != s.valid.size()) report_.fail("recount %u, expected %zu", count, s.valid.size());
    }
    int found = recount ? int(count) : int(s.moved.size());
    if (recount && !s.moved.empty()) report_.fail("recount moved MUs");
    if (want_ok && s.events != found) report_.fail("%d valid MU events for %d valid MUs", s.events, found);
    if (recount) {
      recounts_done_++;
    } else {
      scans_done_++;
    }
    last_done_ = now_;
    last_scan_ = std::move(active_);
  }

  uint64_t last_done_ = 0;
  std::unique_ptr<Scan> last_scan_;

  void reset(int cycles) {
    in_reset_ = true;
    frozen_ = false;
    reads_.clear();
    beat_valid_ = false;
    for (bool& open : id_open_) open = false;
    outstanding_ = 0;
    load_pending_ = false;
    active_.reset();
    for (int i = 0; i < cycles; i++) tick();
    in_reset_ = false;
  }

  // Run until the running scan ends
  bool wait_end(uint64_t limit) {
    uint64_t start = now_;
    while ((active_ || offer_scan_ || offer_recount_) && now_ - start < limit && !report_.stopped()) tick();
    if (active_ || offer_scan_ || offer_recount_) {
      report_.fail("scan did not end within %llu cycles", (unsigned long long)limit);
      reset(3);
      offer_scan_.reset();
      offer_recount_.reset();
      return false;
    }
    return true;
  }

  uint64_t limit_for(uint32_t pages) { return 4000 + 40 * uint64_t(pages); }

  // Run until the scan has started and issued more AXI reads than given
  // A scan that stalls fails here instead of holding the test until its time
  // limit.
  bool wait_reads(int reads, uint64_t limit) {
    uint64_t start = now_;
    while (!(active_ && active_->reads > reads) && !report_.stopped()) {
      if (now_ - start >= limit) {
        report_.fail("scan did not pass %d AXI reads within %llu cycles", reads, (unsigned long long)limit);
        return false;
      }
      tick();
    }
    return true;
  }

  Scan* run_one(const Knobs& k) {
    new_config(k.pages);
    auto scan = make_scan(k);
    if (k.recount) {
      er_idle_ = true;
      offer_recount_ = std::move(scan);
    } else {
      offer_scan_ = std::move(scan);
    }
    if (!wait_end(limit_for(k.pages))) return nullptr;
    return last_scan_.get();
  }

  // Rate with no valid MU
  void rate_invalid() {
    Knobs k;
    k.pages = 1024;
    k.none = 0;
    k.valid = 0;
    k.mover = Mover::kAlways;
    Scan* s = run_one(k);
    if (!s) return;
    double rate = double(last_done_ - s->loaded) / k.pages;
    report_.note("rate: %u entries with no valid MU in %llu cycles, %.2f cycles each (target 10)", k.pages,
                 (unsigned long long)(last_done_ - s->loaded), rate);
    if (rate > 10.0) report_.fail("entries read at %.2f cycles each, target 10", rate);
  }

  // Rate with every MU valid
  void rate_valid() {
    Knobs k;
    k.pages = 1024;
    k.none = 0;
    k.valid = 1;
    k.mover = Mover::kAlways;
    Scan* s = run_one(k);
    if (!s) return;
    double own = double(s->last_move - s->first_move) / double(s->moved.size() - 1);
    report_.note("rate: %zu valid MUs found at %.2f cycles each with the mover always ready", s->moved.size(), own);
    k.mover = Mover::kOnePer16;
    s = run_one(k);
    if (!s) return;
    double paced = double(s->last_move - s->first_move) / double(s->moved.size() - 1);
    report_.note("rate: mover at one per 16 cycles took %zu MUs at %.2f cycles each, %llu cycles starved",
                 s->moved.size(), paced, (unsigned long long)s->starved);
    if (s->starved != 0 || paced > 16.01) report_.fail("scanner held back a mover of one MU per 16 cycles");
  }

  // Directed cases
  void directed() {
    report_.note("directed: small superblock");
    Knobs k;
    k.pages = 32;
    run_one(k);

    report_.note("directed: empty summary");
    k.pages = 256;
    k.none = 1.0;
    run_one(k);

    report_.note("directed: LOAD_P2L failure");
    k = Knobs();
    k.load_fail = true;
    run_one(k);

    report_.note("directed: summary read error");
    k = Knobs();
    k.pages = 512;
    k.bad_burst = true;
    run_one(k);

    report_.note("directed: L2P read errors");
    k = Knobs();
    k.bad_line = 0.1;
    run_one(k);

    report_.note("directed: recount");
    k = Knobs();
    k.recount = true;
    run_one(k);

    report_.note("directed: mover stalls");
    k = Knobs();
    k.pages = 512;
    k.valid = 0.9;
    k.none = 0;
    k.mover = Mover::kStalls;
    run_one(k);

    report_.note("directed: recount and scan offered together");
    k = Knobs();
    new_config(k.pages);
    offer_scan_ = make_scan(k);
    k.recount = true;
    offer_recount_ = make_scan(k);
    er_idle_ = true;
    er_idle_hold_ = 1000000;
    wait_end(2 * limit_for(k.pages));
    er_idle_hold_ = 0;

    report_.note("directed: freeze while loading");
    k = Knobs();
    new_config(k.pages);
    offer_scan_ = make_scan(k);
    wait_reads(-1, limit_for(k.pages));
    freeze_and_reset();

    report_.note("directed: freeze while reading");
    k = Knobs();
    k.pages = 1024;
    new_config(k.pages);
    offer_scan_ = make_scan(k);
    wait_reads(40, limit_for(k.pages));
    freeze_and_reset();

    report_.note("directed: reset while reading, start in the first cycle after");
    k = Knobs();
    k.pages = 1024;
    new_config(k.pages);
    offer_scan_ = make_scan(k);
    wait_reads(60, limit_for(k.pages));
    reset_then_start();
  }

  void freeze_and_reset() {
    frozen_ = true;
    frozen_at_ = now_;
    ar_after_freeze_ = 0;
    freezes_++;
    for (int i = 0; i < 600 && !report_.stopped(); i++) tick();
    if (ar_after_freeze_ > 2) report_.fail("%d reads issued after the freeze", ar_after_freeze_);
    reset_then_start();
  }

  // Reset in mid-traffic with the next start offered from the first cycle
  void reset_then_start() {
    resets_++;
    offer_recount_.reset();
    Knobs k;
    k.pages = 64 + 32 * uint32_t(rng_() % 8);
    new_config(k.pages);
    offer_scan_ = make_scan(k);
    reset(1 + int(rng_() % 4));
    wait_end(limit_for(k.pages));
  }

  // One full-size superblock with few live entries
  void full_superblock() {
    report_.note("directed: SB_PAGES of 2^20");
    Knobs k;
    k.pages = 1u << 20;
    k.none = 1.0;
    k.valid = 1.0;
    k.mover = Mover::kAlways;
    new_config(k.pages);
    auto scan = make_scan(k);
    for (int i = 0; i < 64; i++) {
      uint32_t o = (i < 8) ? k.pages - 1 - i : rand32() % k.pages;
      uint32_t lpn = rand32();
      scan->summary[o] = lpn;
      if (i % 2 == 0) l2p_[l2p_addr(lpn)] = (scan->sb << 20) | o;
    }
    offer_scan_ = std::move(scan);
    uint64_t start = now_;
    if (wait_end(1500000)) report_.note("SB_PAGES of 2^20 scanned in %llu cycles", (unsigned long long)(now_ - start));
  }

  // Random scans with faults
  void random_scans(uint64_t cycles) {
    uint64_t stop = now_ + cycles;
    int n = 0;
    while (now_ < stop && !report_.stopped()) {
      Knobs k;
      static const uint32_t kPages[] = {32, 64, 96, 128, 256, 512, 1024};
      k.pages = kPages[rng_() % 7];
      if (pct() < 20) k.pages = 32 * (1 + rand32() % 64);
      static const double kNoneShare[] = {0.0, 0.1, 0.5, 0.95, 1.0};
      k.none = kNoneShare[rng_() % 5];
      static const double kValidShare[] = {0.0, 0.3, 0.7, 1.0};
      k.valid = kValidShare[rng_() % 4];
      k.bad_line = pct() < 20 ? 0.03 : 0.0;
      k.bad_burst = pct() < 10;
      k.load_fail = pct() < 5;
      k.recount = pct() < 20;
      k.mover = Mover(rng_() % 4);
      ar_pct_ = pct() < 80 ? 75 : 30 + pct() % 70;
      r_pct_ = pct() < 80 ? 75 : 30 + pct() % 70;
      int fault = pct();
      k.fault = fault < 5 ? Fault::kFreeze : fault < 13 ? Fault::kReset : Fault::kNone;

      new_config(k.pages);
      bool both = !k.recount && pct() < 15;
      auto scan = make_scan(k);
      if (k.recount) {
        offer_recount_ = std::move(scan);
      } else {
        offer_scan_ = std::move(scan);
      }
      if (both) {
        Knobs r = k;
        r.recount = true;
        r.fault = Fault::kNone;
        offer_recount_ = make_scan(r);
      }
      if (k.fault != Fault::kNone) {
        uint64_t at = now_ + 50 + rng_() % (10 * k.pages + 400);
        while ((active_ || offer_scan_ || offer_recount_) && now_ < at && !report_.stopped()) tick();
        if (active_ || offer_scan_ || offer_recount_) {
          if (k.fault == Fault::kFreeze) {
            freeze_and_reset();
          } else {
            reset_then_start();
          }
          offer_scan_.reset();
          offer_recount_.reset();
          continue;
        }
      }
      wait_end(2 * limit_for(k.pages));
      for (int gap = int(rng_() % 12); gap > 0; gap--) tick();
      if (++n % 25 == 0) {
        report_.note("random: %d scans, %d recounts, %llu valid MUs moved", scans_done_, recounts_done_,
                     (unsigned long long)moved_total_);
      }
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 400000;
  bool big = false;
  int plain = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] == '+') continue;
    if (std::string(argv[i]) == "big") {
      big = true;
      continue;
    }
    if (plain++ == 0) {
      seed = strtoull(argv[i], nullptr, 0);
    } else {
      cycles = strtoull(argv[i], nullptr, 0);
    }
  }
  Bench bench(seed, argc, argv);
  bench.big_ = big;
  int status = bench.run(cycles);
  printf("gc_scan seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
