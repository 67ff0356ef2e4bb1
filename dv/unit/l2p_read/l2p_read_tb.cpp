// L2P reader unit test

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vbza_l2p_read.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kLocks = 8;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;
constexpr uint32_t kStatusOk = 0;
constexpr uint32_t kStatusReadError = 2;
constexpr uint32_t kUnmapped = 0xFFFFFFFFu;

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

// L2P table contents
uint32_t table_entry(uint32_t lpn) {
  uint64_t h = mix(lpn + 77);
  return (h % 7 == 0) ? kUnmapped : uint32_t(h >> 8);
}

// Range of one descriptor, from the LPN and count
struct Range {
  uint32_t lpn = 0;
  int count = 0;
  uint32_t chunk() const { return lpn >> 5; }
  int offset() const { return int(lpn & 31); }
  int first_group() const { return offset() / 4; }
  int last_group() const { return (offset() + count - 1) / 4; }
  uint32_t mask() const {
    uint64_t m = ((uint64_t(1) << count) - 1) << offset();
    return uint32_t(m);
  }
};

struct Job {
  bool host = false;
  int slot = 0;        // prefetch
  int rows[8] = {};    // prefetch
  uint32_t tag = 0;    // host
  Range range;
  int lock = -1;
  int beats_seen = 0;
  int rows_written = 0;
  std::vector<uint32_t> resp;  // per beat, host
};

struct Beat {
  int lock;
  int beat;
  int len;
  uint64_t addr;
  uint64_t due;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_l2p_read>(context_.get());
    report_.test = "l2p_read";
    report_.seed = seed;
    base_ = (uint64_t(rng_() % 256) << 32) | (uint64_t(rng_() % 0x100000) << 12);
  }

  int run(uint64_t cycles) {
    reset(5);
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      uint64_t phase = n % 8000;
      freeze_ = (phase >= 6000 && phase < 6600);
      if (phase == 6600) {
        report_.note("reset after a freeze in mid-traffic");
        reset(1 + rng_() % 3);
      }
      step();
      if (n % 4000 == 0)
        report_.note("%d prefetches, %d host reads, %d completion beats", prefetches_done_,
                     reads_done_, cpl_beats_);
    }
    drain();
    report_.note("%d prefetches and %d host reads checked (%d with errors), %d denials", prefetches_done_,
                 reads_done_, error_reads_, denials_);
    if (prefetches_done_ < 300 || reads_done_ < 300) report_.fail("too little traffic finished");
    if (error_reads_ == 0 || denials_ == 0) report_.fail("errors or denials not exercised");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_l2p_read> dut_;
  bza::Reporter report_;
  uint64_t base_;
  bool freeze_ = false;
  bool freeze_seen_ = false;
  bool stop_new_ = false;

  // Sources
  std::deque<Job> pf_waiting_;    // broadcast, lock not granted
  std::deque<Job> host_waiting_;  // accepted, lock not granted
  bool host_valid_ = false;
  Job host_offer_;
  std::set<int> slots_busy_;
  std::set<int> rows_busy_;
  uint32_t next_tag_ = 1;

  // Range lock model
  bool lock_held_[kLocks] = {};
  Job lock_job_[kLocks];
  bool lock_read_[kLocks] = {};
  bool rl_ready_ = false;
  struct Answer {
    uint64_t due;
    bool host;
  };
  std::deque<Answer> answers_;
  bool last_req_valid_ = false;
  bool last_req_taken_ = false;

  // Memory port model
  bool ar_ready_ = false;
  std::vector<Beat> beats_;
  uint64_t last_beat_due_ = 0;

  // Completions
  std::deque<Job> cpl_expect_;
  int cpl_beat_ = 0;
  std::deque<uint32_t> err_expect_;
  bool cpl_ready_ = false;

  int prefetches_done_ = 0;
  int reads_done_ = 0;
  int error_reads_ = 0;
  int cpl_beats_ = 0;
  int denials_ = 0;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  Range random_range() {
    Range r;
    r.count = chance(30) ? 1 + int(rng_() % 4) : 1 + int(rng_() % 32);
    int offset = int(rng_() % (33 - r.count));
    r.lpn = (uint32_t(rng_() % 4096) << 5) | uint32_t(offset);
    return r;
  }

  void clear_models() {
    pf_waiting_.clear();
    host_waiting_.clear();
    host_valid_ = false;
    slots_busy_.clear();
    rows_busy_.clear();
    for (int i = 0; i < kLocks; i++) {
      lock_held_[i] = false;
      lock_read_[i] = false;
    }
    answers_.clear();
    beats_.clear();
    cpl_expect_.clear();
    cpl_beat_ = 0;
    err_expect_.clear();
    last_req_valid_ = false;
    last_req_taken_ = false;
    freeze_seen_ = false;
    last_beat_due_ = 0;
  }

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->in_rd_valid = 0;
    dut_->in_alloc_valid = 0;
    dut_->rl_rd_ready = 0;
    dut_->rl_rd_rsp_valid = 0;
    dut_->ax_rd_ar_ready = 0;
    dut_->ax_rd_r_valid = 0;
    dut_->ca_rd_cpl_ready = 0;
    dut_->pw_freeze = 0;
    dut_->cr_l2p_base = base_;
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      if (dut_->rd_in_ready || dut_->rd_pf_ready || dut_->rd_rl_valid || dut_->rd_ar_valid ||
          dut_->rd_cpl_valid || dut_->rd_sm_old_wr_valid)
        report_.fail("valid or ready high in reset");
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    clear_models();
  }

  void drive() {
    dut_->pw_freeze = freeze_;
    dut_->cr_l2p_base = base_;

    // Prefetch job broadcast, only with queue room as the intake does
    dut_->in_alloc_valid = 0;
    if (!stop_new_ && !freeze_ && dut_->rd_pf_ready && slots_busy_.size() < 40 && chance(15)) {
      Job j;
      j.range = random_range();
      do {
        j.slot = int(rng_() % 64);
      } while (slots_busy_.count(j.slot));
      for (int g = 0; g < 8; g++) {
        do {
          j.rows[g] = int(rng_() % 512);
        } while (rows_busy_.count(j.rows[g]));
        rows_busy_.insert(j.rows[g]);
      }
      slots_busy_.insert(j.slot);
      dut_->in_alloc_valid = 1;
      dut_->in_alloc_slot = j.slot;
      dut_->in_alloc_lpn = j.range.lpn;
      dut_->in_alloc_count = j.range.count;
      for (int w = 0; w < 3; w++) dut_->in_alloc_rows[w] = 0;
      for (int g = 0; g < 8; g++) {
        for (int b = 0; b < 9; b++) {
          int pos = 9 * g + b;
          dut_->in_alloc_rows[pos / 32] |= ((uint32_t(j.rows[g]) >> b) & 1u) << (pos % 32);
        }
      }
      pf_waiting_.push_back(j);
    }

    // Host read stream, held until taken
    if (!host_valid_ && !stop_new_ && chance(20)) {
      host_offer_ = Job();
      host_offer_.host = true;
      host_offer_.range = random_range();
      host_offer_.tag = next_tag_++ & 0xFFFF;
      host_valid_ = true;
    }
    dut_->in_rd_valid = host_valid_;
    dut_->in_rd_tag = host_offer_.tag;
    dut_->in_rd_lpn = host_offer_.range.lpn;
    dut_->in_rd_count = host_offer_.range.count;

    // Range lock
    rl_ready_ = chance(70);
    dut_->rl_rd_ready = rl_ready_;
    dut_->rl_rd_rsp_valid = 0;
    if (!answers_.empty() && answers_.front().due == report_.cycle) {
      Answer a = answers_.front();
      answers_.pop_front();
      std::deque<Job>& q = a.host ? host_waiting_ : pf_waiting_;
      std::vector<int> free_locks;
      for (int i = 0; i < kLocks; i++)
        if (!lock_held_[i]) free_locks.push_back(i);
      bool grant = !free_locks.empty() && chance(75) && !q.empty();
      dut_->rl_rd_rsp_valid = 1;
      dut_->rl_rd_rsp_grant = grant;
      dut_->rl_rd_rsp_lock = grant ? free_locks[rng_() % free_locks.size()] : rng_() % kLocks;
      if (grant) {
        int lock = dut_->rl_rd_rsp_lock;
        Job j = q.front();
        q.pop_front();
        j.lock = lock;
        lock_held_[lock] = true;
        lock_read_[lock] = false;
        lock_job_[lock] = j;
      } else {
        denials_++;
      }
    }

    // Memory port
    ar_ready_ = chance(70);
    dut_->ax_rd_ar_ready = ar_ready_;
    dut_->ax_rd_r_valid = 0;
    std::vector<int> due;
    for (size_t i = 0; i < beats_.size(); i++)
      if (beats_[i].due <= report_.cycle) due.push_back(int(i));
    if (!due.empty()) {
      // Keep beats of one burst in order
      int pick = due[rng_() % due.size()];
      for (size_t i = 0; i < beats_.size(); i++) {
        if (beats_[i].lock == beats_[pick].lock) {
          pick = int(i);
          break;
        }
      }
      Beat b = beats_[pick];
      beats_.erase(beats_.begin() + pick);
      Job& j = lock_job_[b.lock];
      uint32_t first_lpn = uint32_t((b.addr - base_) / 4);
      for (int k = 0; k < 4; k++) dut_->ax_rd_r_data[k] = table_entry(first_lpn + k);
      uint32_t resp = (j.host && chance(3)) ? kSlvErr : kOkay;
      dut_->ax_rd_r_resp = resp;
      dut_->ax_rd_r_last = (b.beat == b.len);
      dut_->ax_rd_r_rtag = b.lock;
      dut_->ax_rd_r_valid = 1;
      j.resp.push_back(resp);
      j.beats_seen++;
      if (j.host && b.beat == b.len) {
        cpl_expect_.push_back(j);
        bool failed = std::any_of(j.resp.begin(), j.resp.end(), [](uint32_t r) { return r != kOkay; });
        if (failed) {
          err_expect_.push_back(j.tag);
          error_reads_++;
        }
      }
    }

    // Stall the completion port for a while in every window, so finished reads
    // wait in the buffer while their locks are granted again.
    uint64_t phase = report_.cycle % 8000;
    cpl_ready_ = (phase >= 2000 && phase < 2500) ? false : chance(70);
    dut_->ca_rd_cpl_ready = cpl_ready_;
  }

  void sample() {
    // Host read handshake
    if (dut_->in_rd_valid && dut_->rd_in_ready) {
      host_waiting_.push_back(host_offer_);
      host_valid_ = false;
    }

    // Lock requests and unlocks
    bool new_request = dut_->rd_rl_valid && !dut_->rd_rl_unlock && (!last_req_valid_ || last_req_taken_);
    if (new_request && freeze_seen_) report_.fail("lock request started during a freeze");
    last_req_valid_ = dut_->rd_rl_valid && !dut_->rd_rl_unlock;
    last_req_taken_ = rl_ready_;
    freeze_seen_ = freeze_;
    if (dut_->rd_rl_valid && rl_ready_) {
      if (dut_->rd_rl_unlock) {
        int lock = dut_->rd_rl_lock;
        Job& j = lock_job_[lock];
        if (!lock_held_[lock]) {
          report_.fail("unlock of lock %d not held", lock);
        } else {
          int groups = j.range.last_group() - j.range.first_group() + 1;
          if (j.host != (dut_->rd_rl_class == 0))
            report_.fail("unlock of lock %d has the wrong class", lock);
          if (j.beats_seen != groups) report_.fail("lock %d unlocked before its last beat", lock);
          if (!j.host) {
            if (dut_->rd_rl_slot != j.slot) report_.fail("prefetch unlock names slot %d, expected %d", dut_->rd_rl_slot, j.slot);
            if (j.rows_written != groups)
              report_.fail("prefetch of slot %d unlocked after %d of %d rows", j.slot,
                           j.rows_written, groups);
            for (int g = 0; g < 8; g++) rows_busy_.erase(j.rows[g]);
            slots_busy_.erase(j.slot);
            prefetches_done_++;
          }
          lock_held_[lock] = false;
        }
      } else {
        bool host = (dut_->rd_rl_class == 0);
        std::deque<Job>& q = host ? host_waiting_ : pf_waiting_;
        if (q.empty()) {
          report_.fail("lock request of class %d with nothing waiting", dut_->rd_rl_class);
        } else {
          const Job& j = q.front();
          if (dut_->rd_rl_chunk != j.range.chunk() || dut_->rd_rl_mask != j.range.mask())
            report_.fail("lock request chunk %x mask %08x, expected %x %08x", dut_->rd_rl_chunk,
                         dut_->rd_rl_mask, j.range.chunk(), j.range.mask());
          if (!host && dut_->rd_rl_slot != j.slot) report_.fail("prefetch lock request names slot %d", dut_->rd_rl_slot);
        }
        answers_.push_back({report_.cycle + 2, host});
      }
    }

    // AR requests
    if (dut_->rd_ar_valid && ar_ready_) {
      int lock = dut_->rd_ar_rtag;
      if (lock >= kLocks || !lock_held_[lock] || lock_read_[lock]) {
        report_.fail("AR with tag %d for no granted lock", lock);
      } else {
        Job& j = lock_job_[lock];
        lock_read_[lock] = true;
        uint64_t addr = base_ + 128ull * j.range.chunk() + 16ull * j.range.first_group();
        int len = j.range.last_group() - j.range.first_group();
        if (dut_->rd_ar_addr != addr || dut_->rd_ar_len != uint32_t(len))
          report_.fail("AR address %llx length %d, expected %llx %d",
                       (unsigned long long)dut_->rd_ar_addr, dut_->rd_ar_len,
                       (unsigned long long)addr, len);
        uint64_t due = report_.cycle + 10 + rng_() % 60;
        for (int b = 0; b <= len; b++) beats_.push_back({lock, b, len, addr + 16 * b, due + b});
      }
    }

    // Old-PPA row writes
    if (dut_->rd_sm_old_wr_valid) {
      bool found = false;
      for (int l = 0; l < kLocks && !found; l++) {
        Job& j = lock_job_[l];
        if (!lock_held_[l] || j.host) continue;
        int g = j.range.first_group() + j.rows_written;
        if (g > j.range.last_group() || j.rows[g] != int(dut_->rd_sm_old_wr_row)) continue;
        found = true;
        for (int k = 0; k < 4; k++) {
          uint32_t want = table_entry((j.range.chunk() << 5) + 4 * g + k);
          if (dut_->rd_sm_old_wr_data[k] != want)
            report_.fail("slot %d group %d lane %d old PPA %08x expected %08x", j.slot, g, k,
                         dut_->rd_sm_old_wr_data[k], want);
        }
        j.rows_written++;
      }
      if (!found) report_.fail("old-PPA write to unexpected row %d", dut_->rd_sm_old_wr_row);
    }

    // Read errors
    if (dut_->rd_err_axi) {
      if (err_expect_.empty()) {
        report_.fail("read error pulse for tag %d not expected", dut_->rd_err_tag);
      } else {
        if (dut_->rd_err_tag != err_expect_.front())
          report_.fail("read error tag %d expected %d", dut_->rd_err_tag, err_expect_.front());
        err_expect_.pop_front();
      }
    }

    // Completion beats
    if (dut_->rd_cpl_valid && cpl_ready_) {
      if (cpl_expect_.empty()) {
        report_.fail("completion beat with no read finished");
      } else {
        Job& j = cpl_expect_.front();
        int g = j.range.first_group() + cpl_beat_;
        bool last = (g == j.range.last_group());
        bool failed = false;
        for (int b = 0; b <= cpl_beat_; b++) failed |= (j.resp[b] != kOkay);
        uint32_t status = failed ? kStatusReadError : kStatusOk;
        if (dut_->rd_cpl_tag != j.tag) report_.fail("completion tag %d expected %d", dut_->rd_cpl_tag, j.tag);
        if (dut_->rd_cpl_status != status)
          report_.fail("tag %d beat %d status %d expected %d", j.tag, cpl_beat_, dut_->rd_cpl_status, status);
        if (dut_->rd_cpl_last != last) report_.fail("tag %d beat %d last %d", j.tag, cpl_beat_, dut_->rd_cpl_last);
        uint32_t mask = (j.range.mask() >> (4 * g)) & 0xF;
        if (dut_->rd_cpl_mask != mask)
          report_.fail("tag %d beat %d mask %x expected %x", j.tag, cpl_beat_, dut_->rd_cpl_mask, mask);
        for (int k = 0; k < 4; k++) {
          uint32_t want = table_entry((j.range.chunk() << 5) + 4 * g + k);
          if (dut_->rd_cpl_ppas[k] != want) {
            report_.fail("tag %d beat %d lane %d PPA %08x expected %08x", j.tag, cpl_beat_, k,
                         dut_->rd_cpl_ppas[k], want);
            break;
          }
        }
        cpl_beats_++;
        if (last) {
          cpl_expect_.pop_front();
          cpl_beat_ = 0;
          reads_done_++;
        } else {
          cpl_beat_++;
        }
      }
    }
  }

  void step() {
    drive();
    dut_->eval();
    sample();
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  void drain() {
    stop_new_ = true;
    freeze_ = false;
    for (int n = 0; n < 4000; n++) step();
    if (!pf_waiting_.empty() || !host_waiting_.empty() || host_valid_)
      report_.fail("%zu prefetches and %zu reads still wait for a lock", pf_waiting_.size(),
                   host_waiting_.size());
    for (int l = 0; l < kLocks; l++)
      if (lock_held_[l]) report_.fail("lock %d still held after drain", l);
    if (!cpl_expect_.empty()) report_.fail("%zu completions not posted", cpl_expect_.size());
    if (!err_expect_.empty()) report_.fail("%zu read errors not reported", err_expect_.size());
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 24000;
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
  printf("l2p_read seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
