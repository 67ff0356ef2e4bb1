// Range lock random traffic

#ifndef RANGE_LOCK_TRAFFIC_H
#define RANGE_LOCK_TRAFFIC_H

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "bench.h"

namespace range_lock {

struct Knobs {
  unsigned chunks = 3;
  double alloc = 0.2;
  double host_read = 0.15;
  double prefetch = 0.5;
  double gc = 0.03;
  double done = 0.1;
  double abort = 0.005;
  double seq = 0.3;
  double durable = 0.2;
  double jw_free = 0.1;
  double reset = 0.0002;
  unsigned hold_max = 24;
  bool single_mu = false;
};

// Plays the intake, the L2P reader, the apply engine and the event sources by their rules
class Traffic {
 public:
  Traffic(Bench& bench, uint64_t seed, const Knobs& knobs);

  void Run(uint64_t cycles);
  uint64_t resets() const { return resets_; }

 private:
  enum class Prefetch { kIdle, kAsking, kHeld, kDone };

  struct HeldLock {
    bool held = false;
    bool unlocking = false;
    bool prefetch = false;
    unsigned slot = 0;
    uint64_t release_at = 0;
  };

  struct HeldWindow {
    bool held = false;
    bool unlocking = false;
    bool gc = false;
    unsigned slot = 0;
    uint64_t release_at = 0;
  };

  struct PendingFree {
    unsigned slot;
    uint64_t at;
  };

  Drive Next();
  void Observe(const Drive& drive, const Outputs& out);
  void Clear();

  unsigned Pick(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  bool Chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  uint32_t RandomChunk();
  uint32_t RandomMask();
  int RandomSlot(const std::vector<bool>& eligible);

  Bench& bench_;
  Knobs knobs_;
  std::mt19937_64 rng_;
  uint64_t resets_ = 0;
  int reset_left_ = 0;

  std::vector<bool> busy_;
  std::vector<Prefetch> prefetch_;
  std::vector<bool> commit_busy_;
  bool in_hold_ = false;
  Request in_req_;
  bool rd_hold_ = false;
  Request rd_req_;
  bool ap_hold_ = false;
  Request ap_req_;
  std::deque<Request> ap_retry_;
  std::deque<Request> rd_inflight_;
  std::deque<Request> ap_inflight_;
  HeldLock locks_[kReadLocks];
  HeldWindow windows_[kWindows];
  std::vector<PendingFree> frees_;
};

}  // namespace range_lock

#endif
