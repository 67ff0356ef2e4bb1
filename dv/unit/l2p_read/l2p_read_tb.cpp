// L2P reader unit test

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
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
constexpr int kRetry = 4;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;
constexpr uint32_t kStatusOk = 0;
constexpr uint32_t kStatusReadError = 2;
constexpr uint32_t kUnmapped = 0xFFFFFFFFu;
constexpr uint64_t kForever = ~uint64_t(0);
constexpr uint64_t kReadBound = 300;
constexpr uint64_t kRetryBound = 64;
constexpr uint32_t kHotChunks[] = {17, 18, 301, 302, 1999, 2000, 4000, 4001};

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
  bool overlaps(const Range& other) const {
    return chunk() == other.chunk() && (mask() & other.mask()) != 0;
  }
};

Range range_in(uint32_t chunk, int offset, int count) {
  Range r;
  r.lpn = (chunk << 5) | uint32_t(offset);
  r.count = count;
  return r;
}

struct Job {
  bool host = false;
  int slot = 0;        // prefetch
  int rows[8] = {};    // prefetch
  uint32_t tag = 0;    // host
  uint64_t order = 0;  // host, acceptance order
  Range range;
  int lock = -1;
  int beats_seen = 0;
  int rows_written = 0;
  bool dropped = false;        // host, AR taken after the take edge
  std::vector<uint32_t> resp;  // per beat, host
};

struct Beat {
  int lock;
  int beat;
  int len;
  uint64_t addr;
  uint64_t due;
};

// Source of a host lock request, the queue head or one retry entry
struct Choice {
  bool any = false;
  bool retry = false;
  int entry = 0;
};

// Range that the range lock denies to host reads, as a DURABLE or APPLYING write would
struct Block {
  Range range;
  uint64_t until;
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
    case_step_aside();
    case_full_buffer();
    case_retry_on_clear();
    case_lock_exhaustion();
    case_freeze_waiting();
    case_freeze_output_stopped();
    case_reset_waiting();
    if (!report_.stopped()) run_random(cycles);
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

  // Traffic knobs
  bool random_reads_ = false;
  bool random_prefetches_ = false;
  bool random_blocks_ = false;
  bool stall_window_ = false;
  bool mem_hold_ = false;
  bool cpl_stop_ = false;
  uint64_t random_start_ = 0;
  int deny_percent_ = 0;

  // Sources
  std::deque<Job> pf_waiting_;  // broadcast, lock not granted
  std::deque<Job> script_;      // directed reads still to offer
  bool host_valid_ = false;
  Job host_offer_;
  std::set<int> slots_busy_;
  std::set<int> rows_busy_;
  uint32_t next_tag_ = 1;
  uint64_t next_order_ = 0;

  // Host reads waiting for a lock, in the input queue or stepped aside
  std::deque<Job> host_fifo_;
  Job retry_[kRetry];
  bool retry_valid_[kRetry] = {};
  int retry_next_ = 0;
  bool last_retry_ = false;
  Choice predicted_;
  Choice host_req_;
  bool host_answered_ = false;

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
  std::vector<Block> blocked_;
  int64_t clear_on_retry_tag_ = -1;
  int64_t clear_after_deny_tag_ = -1;
  uint64_t cleared_at_ = 0;

  // Memory port model
  bool ar_ready_ = false;
  std::vector<Beat> beats_;

  // Completions
  std::deque<Job> cpl_expect_;
  int cpl_beat_ = 0;
  std::deque<uint32_t> err_expect_;
  bool cpl_ready_ = false;
  std::map<uint64_t, uint32_t> open_reads_;  // acceptance order to tag
  std::map<uint32_t, uint64_t> accepted_at_;
  std::map<uint32_t, uint64_t> granted_at_;
  std::map<uint32_t, uint64_t> done_at_;
  int64_t asked_tag_ = -1;
  std::set<uint32_t> ended_;
  bool last_ar_valid_ = false;
  bool last_ar_taken_ = false;

  int prefetches_done_ = 0;
  int reads_done_ = 0;
  int error_reads_ = 0;
  int cpl_beats_ = 0;
  int denials_ = 0;
  int step_asides_ = 0;
  int retries_granted_ = 0;
  int passes_ = 0;
  int host_requests_ = 0;
  int full_cycles_ = 0;
  bool in_ready_low_seen_ = false;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  Range random_range() {
    Range r;
    r.count = chance(30) ? 1 + int(rng_() % 4) : 1 + int(rng_() % 32);
    int offset = int(rng_() % (33 - r.count));
    r.lpn = (uint32_t(rng_() % 4096) << 5) | uint32_t(offset);
    return r;
  }

  Range random_host_range() {
    Range r = random_range();
    if (random_blocks_ && chance(35)) r.lpn = (kHotChunks[rng_() % 8] << 5) | (r.lpn & 31);
    return r;
  }

  int retry_held() const { return int(std::count(retry_valid_, retry_valid_ + kRetry, true)); }

  bool blocked(const Range& r) const {
    return std::any_of(blocked_.begin(), blocked_.end(), [&](const Block& b) { return b.range.overlaps(r); });
  }

  bool done(uint32_t tag) const { return done_at_.count(tag) != 0; }

  // Pick the source of the next host lock request
  Choice choose() const {
    Choice c;
    int held = retry_held();
    bool fresh = !host_fifo_.empty() && held < kRetry;
    if (!fresh && held == 0) return c;
    c.any = true;
    c.retry = held > 0 && (!fresh || !last_retry_);
    for (int k = 0; k < kRetry; k++) {
      int e = c.retry ? (retry_next_ + k) % kRetry : k;
      if (retry_valid_[e] == c.retry) {
        c.entry = e;
        break;
      }
    }
    return c;
  }

  void clear_models() {
    pf_waiting_.clear();
    host_fifo_.clear();
    host_valid_ = false;
    slots_busy_.clear();
    rows_busy_.clear();
    for (int i = 0; i < kLocks; i++) {
      lock_held_[i] = false;
      lock_read_[i] = false;
    }
    for (int e = 0; e < kRetry; e++) retry_valid_[e] = false;
    retry_next_ = 0;
    last_retry_ = false;
    predicted_ = Choice();
    host_req_ = Choice();
    host_answered_ = false;
    answers_.clear();
    beats_.clear();
    cpl_expect_.clear();
    cpl_beat_ = 0;
    err_expect_.clear();
    open_reads_.clear();
    last_req_valid_ = false;
    last_req_taken_ = false;
    last_ar_valid_ = false;
    last_ar_taken_ = false;
    freeze_seen_ = false;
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
    dut_->ax_rd_ar_sent = 0;
    dut_->ax_rd_r_valid = 0;
    dut_->ca_rd_cpl_ready = 0;
    dut_->pw_freeze = 0;
    dut_->cr_fatal = 0;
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
    dut_->cr_fatal = 0;
    dut_->cr_l2p_base = base_;
    host_answered_ = false;

    // Expire blocks and start new ones on the hot chunks
    blocked_.erase(std::remove_if(blocked_.begin(), blocked_.end(),
                                  [&](const Block& b) { return b.until <= report_.cycle; }),
                   blocked_.end());
    if (random_blocks_ && blocked_.size() < 3 && chance(2)) {
      Range r = random_range();
      r.lpn = (kHotChunks[rng_() % 8] << 5) | (r.lpn & 31);
      blocked_.push_back({r, report_.cycle + 50 + rng_() % 400});
    }

    // Prefetch job broadcast, only with queue room as the intake does
    dut_->in_alloc_valid = 0;
    if (random_prefetches_ && !stop_new_ && !freeze_ && dut_->rd_pf_ready && slots_busy_.size() < 40 &&
        chance(15)) {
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
    if (!host_valid_ && !script_.empty()) {
      host_offer_ = script_.front();
      script_.pop_front();
      host_valid_ = true;
    } else if (!host_valid_ && random_reads_ && !stop_new_ && chance(20)) {
      host_offer_ = Job();
      host_offer_.host = true;
      host_offer_.range = random_host_range();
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
      if (a.host)
        answer_host();
      else
        answer_prefetch();
    }

    // Memory port
    ar_ready_ = !mem_hold_ && chance(70);
    dut_->ax_rd_ar_ready = ar_ready_;

    // The port stand-in sends each AR to memory as it takes it
    dut_->ax_rd_ar_sent = dut_->rd_ar_valid && ar_ready_;
    dut_->ax_rd_ar_sent_rtag = dut_->rd_ar_rtag;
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
      if (j.host && b.beat == b.len && !j.dropped) {
        cpl_expect_.push_back(j);
        bool failed = std::any_of(j.resp.begin(), j.resp.end(), [](uint32_t r) { return r != kOkay; });
        if (failed) {
          err_expect_.push_back(j.tag);
          error_reads_++;
        }
      }
    }

    // Stall the completion port for a while in every window of the random run,
    // so finished reads wait in the buffer while their locks are granted again.
    // The second stall runs into the freeze.
    uint64_t phase = (report_.cycle - random_start_) % 8000;
    bool stalled = stall_window_ && ((phase >= 2000 && phase < 2500) || (phase >= 5900 && phase < 6300));
    cpl_ready_ = (stalled || cpl_stop_) ? false : chance(70);
    dut_->ca_rd_cpl_ready = cpl_ready_;
  }

  std::vector<int> free_locks() const {
    std::vector<int> locks;
    for (int i = 0; i < kLocks; i++)
      if (!lock_held_[i]) locks.push_back(i);
    return locks;
  }

  void grant_lock(int lock, const Job& j) {
    dut_->rl_rd_rsp_valid = 1;
    dut_->rl_rd_rsp_grant = 1;
    dut_->rl_rd_rsp_lock = lock;
    lock_held_[lock] = true;
    lock_read_[lock] = false;
    lock_job_[lock] = j;
    lock_job_[lock].lock = lock;
  }

  void deny_lock() {
    dut_->rl_rd_rsp_valid = 1;
    dut_->rl_rd_rsp_grant = 0;
    dut_->rl_rd_rsp_lock = rng_() % kLocks;
    denials_++;
  }

  void answer_prefetch() {
    std::vector<int> locks = free_locks();
    if (pf_waiting_.empty()) {
      report_.fail("prefetch lock answer with no prefetch waiting");
      deny_lock();
      return;
    }
    if (!locks.empty() && chance(75)) {
      grant_lock(locks[rng_() % locks.size()], pf_waiting_.front());
      pf_waiting_.pop_front();
    } else {
      deny_lock();
    }
  }

  void answer_host() {
    host_answered_ = true;
    Choice req = host_req_;
    host_req_ = Choice();
    if (!req.any || (!req.retry && host_fifo_.empty())) {
      report_.fail("host lock answer with no host request in flight");
      deny_lock();
      return;
    }
    Job& j = req.retry ? retry_[req.entry] : host_fifo_.front();
    std::vector<int> locks = free_locks();
    if (locks.empty()) report_.fail("host lock request for tag %u made with every read lock held", j.tag);

    // Clear the blocking range in the cycle this retry is answered
    if (req.retry && clear_on_retry_tag_ == int64_t(j.tag)) {
      blocked_.clear();
      cleared_at_ = report_.cycle;
      clear_on_retry_tag_ = -1;
    }

    if (!locks.empty() && !blocked(j.range) && !chance(deny_percent_)) {
      granted_at_[j.tag] = report_.cycle;
      grant_lock(locks[rng_() % locks.size()], j);
      if (req.retry) {
        retry_valid_[req.entry] = false;
        retries_granted_++;
      } else {
        host_fifo_.pop_front();
      }
      return;
    }

    deny_lock();
    if (req.retry) {
      if (clear_after_deny_tag_ == int64_t(j.tag)) {
        blocked_.clear();
        cleared_at_ = report_.cycle;
        clear_after_deny_tag_ = -1;
      }
      return;
    }
    if (retry_valid_[req.entry]) report_.fail("model: retry entry %d taken twice", req.entry);
    retry_[req.entry] = j;
    retry_valid_[req.entry] = true;
    host_fifo_.pop_front();
    step_asides_++;
  }

  void sample() {
    bool freeze_before = freeze_seen_;

    // Lock requests and unlocks
    bool new_request = dut_->rd_rl_valid && !dut_->rd_rl_unlock && (!last_req_valid_ || last_req_taken_);
    if (new_request && freeze_seen_) report_.fail("lock request started during a freeze");
    if (new_request && dut_->rd_rl_class == 0) {
      const Job* j = nullptr;
      if (!predicted_.any) {
        report_.fail("host lock request with no host read to ask for");
      } else {
        j = predicted_.retry ? &retry_[predicted_.entry] : &host_fifo_.front();
        host_req_ = predicted_;
        last_retry_ = predicted_.retry;
        if (predicted_.retry) retry_next_ = (predicted_.entry + 1) % kRetry;
      }
      if (j && (dut_->rd_rl_chunk != j->range.chunk() || dut_->rd_rl_mask != j->range.mask()))
        report_.fail("host lock request chunk %x mask %08x, expected %s %d tag %u: %x %08x", dut_->rd_rl_chunk,
                     dut_->rd_rl_mask, predicted_.retry ? "retry entry" : "queue head", predicted_.entry,
                     j->tag, j->range.chunk(), j->range.mask());
      if (j) asked_tag_ = j->tag;
      host_requests_++;
    }
    last_req_valid_ = dut_->rd_rl_valid && !dut_->rd_rl_unlock;
    last_req_taken_ = rl_ready_;
    freeze_seen_ = freeze_;

    // Predict the source of a host request loaded in this cycle
    predicted_ = (!host_req_.any && !host_answered_ && !freeze_) ? choose() : Choice();
    if (retry_held() == kRetry && !host_fifo_.empty()) full_cycles_++;

    // Host read handshake
    if (dut_->in_rd_valid && !dut_->rd_in_ready) in_ready_low_seen_ = true;
    if (dut_->in_rd_valid && dut_->rd_in_ready) {
      host_offer_.order = next_order_++;
      host_fifo_.push_back(host_offer_);
      open_reads_[host_offer_.order] = host_offer_.tag;
      accepted_at_[host_offer_.tag] = report_.cycle;
      host_valid_ = false;
    }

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
          if (j.host && (!lock_read_[lock] || j.dropped)) {
            // A host read whose AR was not taken by the take edge is ended
            if (!freeze_seen_) report_.fail("host read tag %u unlocked without reading and no freeze", j.tag);
            open_reads_.erase(j.order);
            ended_.insert(j.tag);
          } else if (j.beats_seen != groups) {
            report_.fail("lock %d unlocked before its last beat", lock);
          }
          if (!j.host) {
            if (dut_->rd_rl_slot != j.slot)
              report_.fail("prefetch unlock names slot %d, expected %d", dut_->rd_rl_slot, j.slot);
            if (j.rows_written != groups)
              report_.fail("prefetch of slot %d unlocked after %d of %d rows", j.slot, j.rows_written, groups);
            for (int g = 0; g < 8; g++) rows_busy_.erase(j.rows[g]);
            slots_busy_.erase(j.slot);
            prefetches_done_++;
          }
          lock_held_[lock] = false;
        }
      } else {
        bool host = (dut_->rd_rl_class == 0);
        if (!host) {
          if (pf_waiting_.empty()) {
            report_.fail("prefetch lock request with nothing waiting");
          } else {
            const Job& j = pf_waiting_.front();
            if (dut_->rd_rl_chunk != j.range.chunk() || dut_->rd_rl_mask != j.range.mask())
              report_.fail("prefetch lock request chunk %x mask %08x, expected %x %08x", dut_->rd_rl_chunk,
                           dut_->rd_rl_mask, j.range.chunk(), j.range.mask());
            if (dut_->rd_rl_slot != j.slot) report_.fail("prefetch lock request names slot %d", dut_->rd_rl_slot);
          }
        }
        answers_.push_back({report_.cycle + 2, host});
      }
    }

    // AR requests
    // A new AR is loaded in the cycle before it shows, and a host read is not
    // loaded while the freeze is high.
    bool new_ar = dut_->rd_ar_valid && (!last_ar_valid_ || last_ar_taken_);
    if (new_ar && freeze_before && dut_->rd_ar_rtag < kLocks && lock_job_[dut_->rd_ar_rtag].host)
      report_.fail("host read tag %u issued its AR after the freeze", lock_job_[dut_->rd_ar_rtag].tag);
    last_ar_valid_ = dut_->rd_ar_valid;
    last_ar_taken_ = ar_ready_;
    if (dut_->rd_ar_valid && ar_ready_) {
      int lock = dut_->rd_ar_rtag;
      if (lock >= kLocks || !lock_held_[lock] || lock_read_[lock]) {
        report_.fail("AR with tag %d for no granted lock", lock);
      } else {
        Job& j = lock_job_[lock];
        lock_read_[lock] = true;

        // The take edge ends the first freeze cycle's predecessor, so an AR
        // taken while the freeze is driven is after it
        j.dropped = j.host && freeze_seen_;
        uint64_t addr = base_ + 128ull * j.range.chunk() + 16ull * j.range.first_group();
        int len = j.range.last_group() - j.range.first_group();
        if (dut_->rd_ar_addr != addr || dut_->rd_ar_len != uint32_t(len))
          report_.fail("AR address %llx length %d, expected %llx %d", (unsigned long long)dut_->rd_ar_addr,
                       dut_->rd_ar_len, (unsigned long long)addr, len);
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
          for (int e = 0; e < kRetry; e++)
            if (retry_valid_[e] && retry_[e].order < j.order) {
              passes_++;
              break;
            }
          open_reads_.erase(j.order);
          done_at_[j.tag] = report_.cycle;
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

  bool wait_for(const std::function<bool()>& condition, int limit) {
    for (int n = 0; n < limit && !condition(); n++) step();
    return condition();
  }

  // Start a directed case from reset with no background traffic
  void begin_case(const char* name) {
    report_.note("case %s", name);
    random_reads_ = false;
    random_prefetches_ = false;
    random_blocks_ = false;
    stall_window_ = false;
    mem_hold_ = false;
    cpl_stop_ = false;
    freeze_ = false;
    stop_new_ = false;
    ended_.clear();
    deny_percent_ = 0;
    blocked_.clear();
    script_.clear();
    clear_on_retry_tag_ = -1;
    clear_after_deny_tag_ = -1;
    step_asides_ = 0;
    in_ready_low_seen_ = false;
    reset(1 + rng_() % 3);
  }

  uint32_t offer(const Range& r) {
    Job j;
    j.host = true;
    j.range = r;
    j.tag = next_tag_++ & 0xFFFF;
    script_.push_back(j);
    return j.tag;
  }

  void block(const Range& r) { blocked_.push_back({r, kForever}); }

  bool all_done(const std::vector<uint32_t>& tags) const {
    return std::all_of(tags.begin(), tags.end(), [&](uint32_t t) { return done(t); });
  }

  // Check that every read is back and no lock is left behind
  void expect_idle(const char* name) {
    if (!wait_for([&] { return open_reads_.empty() && pf_waiting_.empty() && script_.empty() && !host_valid_; },
                  3000))
      report_.fail("%s: %zu reads still open", name, open_reads_.size());
    for (int n = 0; n < 200; n++) step();
    for (int l = 0; l < kLocks; l++)
      if (lock_held_[l]) report_.fail("%s: lock %d still held", name, l);
  }

  // A denied read steps aside and reads of other ranges pass it
  void case_step_aside() {
    begin_case("step aside");
    uint32_t chunk = 100 + rng_() % 100;
    Range held = range_in(chunk, 4, 12);
    block(held);
    uint32_t first = offer(held);
    std::vector<uint32_t> others;
    for (int i = 0; i < 5; i++) others.push_back(offer(range_in(chunk + 1 + i, int(rng_() % 16), 1 + rng_() % 16)));
    others.push_back(offer(range_in(chunk, 20, 8)));
    uint32_t overlap = offer(range_in(chunk, 8, 2));
    if (!wait_for([&] { return all_done(others); }, 2000)) report_.fail("step aside: reads of clear ranges held");
    uint64_t worst = 0;
    for (uint32_t t : others)
      if (done(t)) worst = std::max(worst, done_at_[t] - accepted_at_[t]);
    report_.note("step aside: worst read of a clear range took %llu cycles", (unsigned long long)worst);
    if (worst > kReadBound) report_.fail("step aside: a read of a clear range took %llu cycles", (unsigned long long)worst);
    for (int n = 0; n < 300; n++) step();
    if (done(first) || done(overlap)) report_.fail("step aside: a read of the blocked range completed");
    if (step_asides_ < 2) report_.fail("step aside: %d reads stepped aside, expected 2", step_asides_);
    blocked_.clear();
    if (!wait_for([&] { return done(first) && done(overlap); }, 1000))
      report_.fail("step aside: stepped-aside reads not granted after the range cleared");
    expect_idle("step aside");
  }

  // Four reads fill the retry buffer and later reads wait in order
  void case_full_buffer() {
    begin_case("full retry buffer");
    uint32_t chunk = 300 + rng_() % 100;
    block(range_in(chunk, 0, 32));
    std::vector<uint32_t> tags;
    for (int i = 0; i < kRetry + 1; i++) tags.push_back(offer(range_in(chunk, 6 * i, 2 + i)));
    tags.push_back(offer(range_in(chunk + 1, 0, 4)));
    tags.push_back(offer(range_in(chunk + 2, 0, 4)));
    tags.push_back(offer(range_in(chunk + 3, 0, 4)));
    for (int n = 0; n < 800; n++) step();
    if (retry_held() != kRetry) report_.fail("full retry buffer: model holds %d stepped-aside reads", retry_held());
    if (step_asides_ != kRetry) report_.fail("full retry buffer: %d reads stepped aside", step_asides_);
    if (count_done(tags) != 0) report_.fail("full retry buffer: a read completed past the full buffer");
    if (!in_ready_low_seen_) report_.fail("full retry buffer: the read stream was never held off");
    blocked_.clear();
    if (!wait_for([&] { return all_done(tags); }, 2000)) report_.fail("full retry buffer: reads lost after release");
    expect_idle("full retry buffer");
  }

  int count_done(const std::vector<uint32_t>& tags) const {
    return int(std::count_if(tags.begin(), tags.end(), [&](uint32_t t) { return done(t); }));
  }

  // A retry answered in the cycle its range clears is granted, and a retry
  // soon after a clear comes without back-off
  void case_retry_on_clear() {
    begin_case("retry as the range clears");
    uint32_t chunk = 500 + rng_() % 100;
    block(range_in(chunk, 0, 32));
    uint32_t tag = offer(range_in(chunk, 3, 9));
    if (!wait_for([&] { return retry_held() == 1; }, 500)) report_.fail("retry on clear: read did not step aside");
    for (int n = 0; n < 60; n++) step();
    clear_on_retry_tag_ = tag;
    if (!wait_for([&] { return granted_at_.count(tag) != 0; }, 500)) report_.fail("retry on clear: never granted");
    if (granted_at_.count(tag) && granted_at_[tag] != cleared_at_)
      report_.fail("retry on clear: granted at %llu, range cleared at %llu", (unsigned long long)granted_at_[tag],
                   (unsigned long long)cleared_at_);

    block(range_in(chunk, 0, 32));
    uint32_t second = offer(range_in(chunk, 16, 16));
    if (!wait_for([&] { return retry_held() == 1; }, 500)) report_.fail("retry on clear: second read did not step aside");
    for (int n = 0; n < 40; n++) step();
    clear_after_deny_tag_ = second;
    if (!wait_for([&] { return granted_at_.count(second) != 0; }, 500)) {
      report_.fail("retry on clear: second read never granted");
    } else {
      uint64_t wait = granted_at_[second] - cleared_at_;
      report_.note("retry on clear: granted %llu cycles after the range cleared", (unsigned long long)wait);
      if (wait > kRetryBound) report_.fail("retry on clear: retry took %llu cycles", (unsigned long long)wait);
    }
    expect_idle("retry on clear");
  }

  // With every read lock held, host reads wait for a lock instead of stepping aside
  void case_lock_exhaustion() {
    begin_case("every read lock held");
    mem_hold_ = true;
    std::vector<uint32_t> tags;
    for (int i = 0; i < kLocks + 3; i++) tags.push_back(offer(range_in(700 + i, 0, 1 + rng_() % 32)));
    if (!wait_for([&] { return free_locks().empty(); }, 1000)) report_.fail("lock exhaustion: locks never all held");
    int asked = host_requests_;
    for (int n = 0; n < 300; n++) step();
    if (host_requests_ != asked) report_.fail("lock exhaustion: %d host requests with every lock held", host_requests_ - asked);
    mem_hold_ = false;
    if (!wait_for([&] { return all_done(tags); }, 3000)) report_.fail("lock exhaustion: reads lost");
    if (step_asides_ != 0) report_.fail("lock exhaustion: %d reads stepped aside with no conflict", step_asides_);
    expect_idle("lock exhaustion");
  }

  // After the freeze no read is asked for, and a granted read whose AR is
  // held at the port through the take is ended
  void case_freeze_waiting() {
    begin_case("freeze with reads waiting");
    uint32_t chunk = 900 + rng_() % 100;
    block(range_in(chunk, 0, 32));
    std::vector<uint32_t> held = {offer(range_in(chunk, 0, 4)), offer(range_in(chunk, 8, 4))};
    if (!wait_for([&] { return retry_held() == 2; }, 500)) report_.fail("freeze: reads did not step aside");
    mem_hold_ = true;
    uint32_t granted = offer(range_in(chunk + 1, 0, 16));
    if (!wait_for([&] { return granted_at_.count(granted) != 0; }, 500)) report_.fail("freeze: clear read not granted");
    uint32_t late = offer(range_in(chunk, 16, 4));
    if (!wait_for([&] { return asked_tag_ == int64_t(late); }, 500)) report_.fail("freeze: late read not asked for");
    freeze_ = true;
    uint32_t queued = offer(range_in(chunk + 2, 0, 4));
    for (int n = 0; n < 20; n++) step();
    mem_hold_ = false;
    blocked_.clear();
    if (!wait_for([&] { return ended_.count(granted) != 0; }, 1000))
      report_.fail("freeze: read with its AR held through the take not ended");
    for (int n = 0; n < 500; n++) step();
    if (retry_held() != 3) report_.fail("freeze: model holds %d stepped-aside reads, expected 3", retry_held());
    for (uint32_t t : {held[0], held[1], late, queued, granted})
      if (done(t)) report_.fail("freeze: read %u completed after the freeze", t);
    freeze_ = false;
    reset(2);
    std::vector<uint32_t> after;
    for (int i = 0; i < 4; i++) after.push_back(offer(range_in(chunk, 8 * i, 8)));
    if (!wait_for([&] { return all_done(after); }, 2000)) report_.fail("freeze: reads after reset lost");
    expect_idle("freeze");
  }

  // With the completion output stopped, the freeze ends the reads that wait
  // for their lock's beat buffer, and the finished reads leave once it returns
  void case_freeze_output_stopped() {
    begin_case("freeze with the completion output stopped");
    cpl_stop_ = true;
    uint32_t chunk = 1000 + rng_() % 50;
    std::vector<uint32_t> finished;
    std::vector<uint32_t> waiting;
    for (int i = 0; i < kLocks; i++) finished.push_back(offer(range_in(chunk + i, 0, 32)));
    if (!wait_for([&] { return cpl_expect_.size() == size_t(kLocks); }, 3000))
      report_.fail("output stopped: %zu of %d reads finished", cpl_expect_.size(), kLocks);

    // Grant every lock again to reads that wait for the buffers
    for (int i = 0; i < kLocks; i++) waiting.push_back(offer(range_in(chunk + kLocks + i, 0, 32)));
    auto all_granted = [&] {
      return std::all_of(waiting.begin(), waiting.end(), [&](uint32_t t) { return granted_at_.count(t) != 0; });
    };
    if (!wait_for(all_granted, 3000)) report_.fail("output stopped: waiting reads not granted");
    uint32_t queued = offer(range_in(chunk + 2 * kLocks, 0, 8));
    for (int n = 0; n < 200; n++) step();
    if (!free_locks().empty()) report_.fail("output stopped: %zu locks free before the freeze", free_locks().size());

    // Freeze and count the cycles until every lock is free
    freeze_ = true;
    uint64_t frozen_at = report_.cycle;
    if (!wait_for([&] { return free_locks().size() == size_t(kLocks); }, 400)) {
      report_.fail("output stopped: %zu locks still held 400 cycles after the freeze", kLocks - free_locks().size());
    } else {
      report_.note("output stopped: every lock free %llu cycles after the freeze",
                   (unsigned long long)(report_.cycle - frozen_at));
    }
    for (uint32_t t : waiting)
      if (!ended_.count(t)) report_.fail("output stopped: read %u was not ended at the freeze", t);

    // Let the output run again
    cpl_stop_ = false;
    if (!wait_for([&] { return all_done(finished); }, 2000)) report_.fail("output stopped: finished reads not posted");
    for (int n = 0; n < 500; n++) step();
    for (uint32_t t : waiting)
      if (done(t)) report_.fail("output stopped: ended read %u completed", t);
    if (done(queued)) report_.fail("output stopped: queued read %u completed after the freeze", queued);
    if (!cpl_expect_.empty()) report_.fail("output stopped: %zu completions not posted", cpl_expect_.size());
    freeze_ = false;
    reset(2);
    std::vector<uint32_t> after;
    for (int i = 0; i < 4; i++) after.push_back(offer(range_in(chunk, 8 * i, 8)));
    if (!wait_for([&] { return all_done(after); }, 2000)) report_.fail("output stopped: reads after reset lost");
    expect_idle("output stopped");
  }

  // Reset empties the retry buffer in mid-traffic
  void case_reset_waiting() {
    begin_case("reset with reads waiting");
    uint32_t chunk = 1100 + rng_() % 100;
    block(range_in(chunk, 0, 32));
    random_reads_ = true;
    random_prefetches_ = true;
    for (int i = 0; i < kRetry + 2; i++) offer(range_in(chunk, 5 * i, 3));
    if (!wait_for([&] { return retry_held() == kRetry; }, 2000)) report_.fail("reset: retry buffer never filled");
    for (int n = 0; n < 100; n++) step();
    reset(1 + rng_() % 3);
    blocked_.clear();
    random_reads_ = false;
    random_prefetches_ = false;
    std::vector<uint32_t> after;
    for (int i = 0; i < 6; i++) after.push_back(offer(range_in(chunk, 5 * i, 3)));
    if (!wait_for([&] { return all_done(after); }, 2000)) report_.fail("reset: reads after reset lost");
    expect_idle("reset");
  }

  void run_random(uint64_t cycles) {
    begin_case("random traffic");
    random_reads_ = true;
    random_prefetches_ = true;
    random_blocks_ = true;
    stall_window_ = true;
    deny_percent_ = 10;
    prefetches_done_ = reads_done_ = error_reads_ = cpl_beats_ = denials_ = 0;
    retries_granted_ = passes_ = full_cycles_ = 0;
    random_start_ = report_.cycle;
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      uint64_t phase = n % 8000;
      freeze_ = (phase >= 6000 && phase < 6600);
      if (phase == 6600) {
        report_.note("reset after a freeze in mid-traffic");
        reset(1 + rng_() % 3);
      }
      step();
      if (n % 4000 == 0)
        report_.note("%d prefetches, %d host reads, %d completion beats", prefetches_done_, reads_done_, cpl_beats_);
    }
    drain();
    report_.note("%d prefetches and %d host reads checked (%d with errors), %d denials", prefetches_done_, reads_done_,
                 error_reads_, denials_);
    report_.note("%d reads stepped aside, %d retries granted, %d reads passed a stepped-aside read, "
                 "%d cycles with the buffer full, %zu reads ended at a freeze",
                 step_asides_, retries_granted_, passes_, full_cycles_, ended_.size());
    if (ended_.empty()) report_.fail("no read was ended at a freeze");
    if (prefetches_done_ < 300 || reads_done_ < 300) report_.fail("too little traffic finished");
    if (error_reads_ == 0 || denials_ == 0) report_.fail("errors or denials not exercised");
    if (step_asides_ == 0 || retries_granted_ == 0 || passes_ == 0 || full_cycles_ == 0)
      report_.fail("stepped-aside reads, overtaking or a full retry buffer not exercised");
  }

  void drain() {
    stop_new_ = true;
    freeze_ = false;
    random_blocks_ = false;
    blocked_.clear();
    for (int n = 0; n < 4000; n++) step();
    if (!pf_waiting_.empty() || !host_fifo_.empty() || retry_held() != 0 || host_valid_)
      report_.fail("%zu prefetches and %zu reads still wait for a lock, %d stepped aside", pf_waiting_.size(),
                   host_fifo_.size(), retry_held());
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
