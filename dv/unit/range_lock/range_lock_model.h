// Range lock reference model

#ifndef RANGE_LOCK_MODEL_H
#define RANGE_LOCK_MODEL_H

#include <cstdint>
#include <vector>

namespace range_lock {

constexpr int kReadLocks = 8;
constexpr int kWindows = 8;
constexpr int kPortSlots = 64;

enum class Kind { kIdle, kAlloc, kReadLock, kReadUnlock, kWindow, kWindowUnlock };

struct Request {
  Kind kind = Kind::kIdle;
  unsigned slot = 0;
  uint32_t chunk = 0;
  uint32_t mask = 0;
  bool prefetch = false;
  bool gc = false;
  unsigned entry = 0;
};

struct SlotEvent {
  bool valid = false;
  unsigned slot = 0;
};

struct Events {
  SlotEvent done;
  SlotEvent abort;
  SlotEvent seq;
  SlotEvent durable;
  SlotEvent ap_free;
  SlotEvent jw_free;
};

struct Outputs {
  bool in_ready = false;
  bool rd_ready = false;
  bool ap_ready = false;
  bool rd_rsp_valid = false;
  bool rd_rsp_grant = false;
  unsigned rd_rsp_lock = 0;
  bool ap_rsp_valid = false;
  bool ap_rsp_grant = false;
  unsigned ap_rsp_win = 0;
  uint32_t ap_rsp_stale = 0;
  uint64_t ready_vec = 0;
};

struct Slot {
  bool valid = false;
  bool seqd = false;
  bool durable = false;
  bool applying = false;
  bool aborting = false;
  bool progdone = false;
  bool pfdone = false;
  uint32_t chunk = 0;
  uint32_t mask = 0;
  uint32_t stale = 0;
  uint64_t deps = 0;
};

struct ReadLock {
  bool valid = false;
  bool prefetch = false;
  uint32_t chunk = 0;
  uint32_t mask = 0;
  unsigned slot = 0;
};

struct Window {
  bool valid = false;
  uint32_t chunk = 0;
  uint32_t mask = 0;
};

// Counts of the cases that the tests must reach
struct Stats {
  uint64_t grants_host = 0;
  uint64_t grants_prefetch = 0;
  uint64_t grants_window = 0;
  uint64_t denies_host_by_slot = 0;
  uint64_t denies_read_by_window = 0;
  uint64_t denies_read_by_wait = 0;
  uint64_t denies_read_full = 0;
  uint64_t denies_window_by_lock = 0;
  uint64_t denies_window_by_window = 0;
  uint64_t denies_window_full = 0;
  uint64_t deps_written = 0;
  uint64_t stale_marks = 0;
  uint64_t stale_responses = 0;
  uint64_t same_cycle_seq_dropped = 0;
  uint64_t same_cycle_free_dropped = 0;
  uint64_t same_cycle_durable_deny = 0;
  uint64_t follows_own_write = 0;
};

class Model {
 public:
  explicit Model(int slots);

  void Reset();

  // Outputs in the current cycle for the given request valids
  Outputs Peek(bool reset, bool in_valid, bool rd_valid, bool ap_valid) const;

  // One clock edge; a null request means its valid is low
  void Step(bool reset, const Request* intake, const Request* reader, const Request* apply,
            const Events& events);

  int slots() const { return slots_; }
  const Slot& slot(unsigned s) const { return slot_[s]; }
  const ReadLock& lock(unsigned l) const { return lock_[l]; }
  const Window& window(unsigned w) const { return window_[w]; }
  bool ready(unsigned s) const;
  uint64_t ReadyVector() const;
  const Stats& stats() const { return stats_; }

 private:
  struct Written {
    Kind table = Kind::kIdle;
    unsigned entry = 0;
    uint32_t chunk = 0;
  };

  int Winner(bool in_valid, bool rd_valid, bool ap_valid) const;
  void Decide(const Events& events);
  void ApplyEvents(const Events& events);
  void NoteFollowsOwnWrite(const Request& request);

  int slots_;
  std::vector<Slot> slot_;
  ReadLock lock_[kReadLocks];
  Window window_[kWindows];
  Window wait_;
  int last_winner_ = 2;
  Request pending_;
  Outputs registered_;
  Written last_written_;
  Stats stats_;
};

bool Overlap(uint32_t chunk_a, uint32_t mask_a, uint32_t chunk_b, uint32_t mask_b);

}  // namespace range_lock

#endif
