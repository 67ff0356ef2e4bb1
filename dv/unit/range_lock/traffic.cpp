// Range lock random traffic

#include "traffic.h"

#include <cstdio>

namespace range_lock {

Traffic::Traffic(Bench& bench, uint64_t seed, const Knobs& knobs)
    : bench_(bench), knobs_(knobs), rng_(seed) {
  Clear();
}

void Traffic::Clear() {
  int slots = bench_.slots();
  busy_.assign(slots, false);
  prefetch_.assign(slots, Prefetch::kIdle);
  commit_busy_.assign(slots, false);
  in_hold_ = false;
  rd_hold_ = false;
  ap_hold_ = false;
  ap_retry_.clear();
  rd_inflight_.clear();
  ap_inflight_.clear();
  for (auto& l : locks_) l = HeldLock{};
  for (auto& w : windows_) w = HeldWindow{};
  frees_.clear();
}

uint32_t Traffic::RandomChunk() {
  // Mostly a few hot chunks, now and then one far away
  if (Chance(0.05)) return static_cast<uint32_t>(rng_() & ((1u << 27) - 1));
  return 0x4000000u + Pick(knobs_.chunks);
}

// A write covers a run of MUs inside one chunk
uint32_t Traffic::RandomMask() {
  if (knobs_.single_mu || Chance(0.2)) return 1u << Pick(32);
  unsigned first = Pick(32);
  unsigned count = 1 + Pick(knobs_.single_mu ? 1 : (Chance(0.5) ? 4 : 32 - first));
  if (first + count > 32) count = 32 - first;
  uint64_t run = ((uint64_t{1} << count) - 1) << first;
  return static_cast<uint32_t>(run);
}

int Traffic::RandomSlot(const std::vector<bool>& eligible) {
  std::vector<unsigned> list;
  for (unsigned s = 0; s < eligible.size(); ++s) {
    if (eligible[s]) list.push_back(s);
  }
  if (list.empty()) return -1;
  return static_cast<int>(list[Pick(static_cast<unsigned>(list.size()))]);
}

Drive Traffic::Next() {
  const Model& m = bench_.model();
  const int slots = bench_.slots();
  const uint64_t now = bench_.cycle();
  Drive d;

  // Reset under traffic
  if (reset_left_ == 0 && Chance(knobs_.reset)) {
    reset_left_ = 1 + static_cast<int>(Pick(3));
    ++resets_;
  }
  if (reset_left_ > 0) {
    --reset_left_;
    d.reset = true;
    return d;
  }

  // Intake allocation
  if (!in_hold_ && Chance(knobs_.alloc)) {
    std::vector<bool> free(slots);
    for (int s = 0; s < slots; ++s) free[s] = !busy_[s];
    int s = RandomSlot(free);
    if (s >= 0) {
      in_req_ = Request{Kind::kAlloc, static_cast<unsigned>(s), RandomChunk(), RandomMask()};
      in_hold_ = true;
    }
  }
  d.in_valid = in_hold_;
  d.in = in_req_;

  // Reader: unlock, prefetch or host read
  if (!rd_hold_) {
    for (unsigned l = 0; l < kReadLocks && !rd_hold_; ++l) {
      HeldLock& h = locks_[l];
      if (h.held && !h.unlocking && h.release_at <= now) {
        rd_req_ = Request{};
        rd_req_.kind = Kind::kReadUnlock;
        rd_req_.entry = l;
        rd_req_.chunk = static_cast<uint32_t>(rng_() & 0xff);
        h.unlocking = true;
        rd_hold_ = true;
      }
    }
  }
  if (!rd_hold_ && Chance(knobs_.prefetch)) {
    std::vector<bool> want(slots);
    for (int s = 0; s < slots; ++s)
      want[s] = m.slot(s).valid && !m.slot(s).pfdone && prefetch_[s] == Prefetch::kIdle;
    int s = RandomSlot(want);
    if (s >= 0) {
      rd_req_ = Request{Kind::kReadLock, static_cast<unsigned>(s), m.slot(s).chunk, m.slot(s).mask,
                        true};
      prefetch_[s] = Prefetch::kAsking;
      rd_hold_ = true;
    }
  }
  if (!rd_hold_ && Chance(knobs_.host_read)) {
    rd_req_ = Request{Kind::kReadLock, Pick(64), RandomChunk(), RandomMask(), false};
    rd_hold_ = true;
  }
  d.rd_valid = rd_hold_;
  d.rd = rd_req_;

  // Apply engine: unlock, retry, commit or GC
  if (!ap_hold_) {
    for (unsigned w = 0; w < kWindows && !ap_hold_; ++w) {
      HeldWindow& h = windows_[w];
      if (h.held && !h.unlocking && h.release_at <= now) {
        ap_req_ = Request{};
        ap_req_.kind = Kind::kWindowUnlock;
        ap_req_.entry = w;
        h.unlocking = true;
        ap_hold_ = true;
      }
    }
  }
  if (!ap_hold_ && !ap_retry_.empty() && Chance(0.5)) {
    ap_req_ = ap_retry_.front();
    ap_retry_.pop_front();
    ap_hold_ = true;
  }
  if (!ap_hold_ && ap_retry_.empty()) {
    std::vector<bool> want(slots);
    for (int s = 0; s < slots; ++s)
      want[s] = m.slot(s).valid && m.slot(s).durable && !m.slot(s).applying && !commit_busy_[s];
    int s = RandomSlot(want);
    if (s >= 0 && Chance(0.5)) {
      ap_req_ = Request{Kind::kWindow, static_cast<unsigned>(s), m.slot(s).chunk, m.slot(s).mask};
      commit_busy_[s] = true;
      ap_hold_ = true;
    } else if (Chance(knobs_.gc)) {
      ap_req_ = Request{Kind::kWindow, Pick(64), RandomChunk(), 1u << Pick(32)};
      ap_req_.gc = true;
      ap_hold_ = true;
    }
  }
  d.ap_valid = ap_hold_;
  d.ap = ap_req_;

  // Events from the tracker, the sequencer and the journal writer
  std::vector<bool> want(slots);
  for (int s = 0; s < slots; ++s) want[s] = m.slot(s).valid && !m.slot(s).progdone;
  if (Chance(knobs_.done)) {
    int s = RandomSlot(want);
    if (s >= 0) d.events.done = SlotEvent{true, static_cast<unsigned>(s)};
  }
  for (int s = 0; s < slots; ++s) want[s] = m.ready(s);
  if (Chance(knobs_.seq)) {
    int s = RandomSlot(want);
    if (s >= 0) d.events.seq = SlotEvent{true, static_cast<unsigned>(s)};
  }

  // A slot is never aborted in the cycle it is sequenced
  for (int s = 0; s < slots; ++s)
    want[s] = m.slot(s).valid && !m.slot(s).seqd && !m.slot(s).aborting &&
              !(d.events.seq.valid && d.events.seq.slot == static_cast<unsigned>(s));
  if (Chance(knobs_.abort)) {
    int s = RandomSlot(want);
    if (s >= 0) d.events.abort = SlotEvent{true, static_cast<unsigned>(s)};
  }
  for (int s = 0; s < slots; ++s) want[s] = m.slot(s).valid && m.slot(s).seqd && !m.slot(s).durable;
  if (Chance(knobs_.durable)) {
    int s = RandomSlot(want);
    if (s >= 0) d.events.durable = SlotEvent{true, static_cast<unsigned>(s)};
  }
  for (size_t i = 0; i < frees_.size(); ++i) {
    if (frees_[i].at <= now) {
      d.events.ap_free = SlotEvent{true, frees_[i].slot};
      frees_.erase(frees_.begin() + static_cast<long>(i));
      break;
    }
  }
  for (int s = 0; s < slots; ++s)
    want[s] = m.slot(s).valid && m.slot(s).aborting && prefetch_[s] == Prefetch::kDone &&
              !(d.events.ap_free.valid && d.events.ap_free.slot == static_cast<unsigned>(s));
  if (Chance(knobs_.jw_free)) {
    int s = RandomSlot(want);
    if (s >= 0) d.events.jw_free = SlotEvent{true, static_cast<unsigned>(s)};
  }
  return d;
}

void Traffic::Observe(const Drive& d, const Outputs& out) {
  const uint64_t now = bench_.cycle();
  if (d.reset) {
    Clear();
    return;
  }

  // Slots return to the intake on a free pulse
  for (const SlotEvent* e : {&d.events.ap_free, &d.events.jw_free}) {
    if (!e->valid) continue;
    busy_[e->slot] = false;
    commit_busy_[e->slot] = false;
    prefetch_[e->slot] = Prefetch::kIdle;
  }

  if (d.in_valid && out.in_ready) {
    in_hold_ = false;
    busy_[d.in.slot] = true;
    prefetch_[d.in.slot] = Prefetch::kIdle;
  }

  // Responses belong to the oldest request in flight
  if (out.rd_rsp_valid && !rd_inflight_.empty()) {
    Request r = rd_inflight_.front();
    rd_inflight_.pop_front();
    if (out.rd_rsp_grant) {
      HeldLock& h = locks_[out.rd_rsp_lock];
      h = HeldLock{true, false, r.prefetch, r.slot, now + Pick(knobs_.hold_max)};
      if (r.prefetch) prefetch_[r.slot] = Prefetch::kHeld;
    } else if (r.prefetch) {
      prefetch_[r.slot] = Prefetch::kIdle;
    }
  }
  if (d.rd_valid && out.rd_ready) {
    rd_hold_ = false;
    if (d.rd.kind == Kind::kReadLock) {
      rd_inflight_.push_back(d.rd);
    } else {
      HeldLock& h = locks_[d.rd.entry];
      if (h.prefetch) prefetch_[h.slot] = Prefetch::kDone;
      h = HeldLock{};
    }
  }

  if (out.ap_rsp_valid && !ap_inflight_.empty()) {
    Request r = ap_inflight_.front();
    ap_inflight_.pop_front();
    if (out.ap_rsp_grant) {
      uint64_t release = now + Pick(knobs_.hold_max);
      windows_[out.ap_rsp_win] = HeldWindow{true, false, r.gc, r.slot, release};
      if (!r.gc) {
        uint64_t at = release + Pick(6);
        at = at > 3 ? at - 3 : 0;
        frees_.push_back(PendingFree{r.slot, at});
      }
    } else {
      ap_retry_.push_back(r);
    }
  }
  if (d.ap_valid && out.ap_ready) {
    ap_hold_ = false;
    if (d.ap.kind == Kind::kWindow) {
      ap_inflight_.push_back(d.ap);
    } else {
      windows_[d.ap.entry] = HeldWindow{};
    }
  }
}

void Traffic::Run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    Drive d = Next();
    Outputs out = bench_.Tick(d);
    Observe(d, out);
    if ((i + 1) % 20000 == 0)
      std::printf("    %llu cycles, %llu checks, %llu errors\n",
                  static_cast<unsigned long long>(i + 1),
                  static_cast<unsigned long long>(bench_.checks()),
                  static_cast<unsigned long long>(bench_.errors()));
  }
}

}  // namespace range_lock
