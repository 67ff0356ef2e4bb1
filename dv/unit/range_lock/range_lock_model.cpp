// Range lock reference model

#include "range_lock_model.h"

namespace range_lock {

bool Overlap(uint32_t chunk_a, uint32_t mask_a, uint32_t chunk_b, uint32_t mask_b) {
  return chunk_a == chunk_b && (mask_a & mask_b) != 0;
}

namespace {

bool Hits(const SlotEvent& event, unsigned slot) { return event.valid && event.slot == slot; }

}  // namespace

Model::Model(int slots) : slots_(slots), slot_(slots) { Reset(); }

void Model::Reset() {
  for (auto& s : slot_) s = Slot{};
  for (auto& l : lock_) l = ReadLock{};
  for (auto& w : window_) w = Window{};
  wait_ = Window{};
  last_winner_ = 2;
  pending_ = Request{};
  registered_ = Outputs{};
  last_written_ = Written{};
}

bool Model::ready(unsigned s) const {
  const Slot& x = slot_[s];
  return x.valid && !x.seqd && !x.aborting && x.progdone && x.pfdone && x.deps == 0;
}

uint64_t Model::ReadyVector() const {
  uint64_t vec = 0;
  for (int s = 0; s < slots_; ++s) {
    if (ready(s)) vec |= uint64_t{1} << s;
  }
  return vec;
}

// Round robin, starting after the last winner
int Model::Winner(bool in_valid, bool rd_valid, bool ap_valid) const {
  const bool valid[3] = {in_valid, rd_valid, ap_valid};
  for (int step = 1; step <= 3; ++step) {
    int candidate = (last_winner_ + step) % 3;
    if (valid[candidate]) return candidate;
  }
  return -1;
}

Outputs Model::Peek(bool reset, bool in_valid, bool rd_valid, bool ap_valid) const {
  Outputs out;
  if (reset) return out;
  out = registered_;
  int winner = Winner(in_valid, rd_valid, ap_valid);
  out.in_ready = winner == 0;
  out.rd_ready = winner == 1;
  out.ap_ready = winner == 2;
  out.ready_vec = ReadyVector();
  return out;
}

void Model::NoteFollowsOwnWrite(const Request& request) {
  if (request.kind == Kind::kIdle || request.kind == Kind::kReadUnlock ||
      request.kind == Kind::kWindowUnlock)
    return;
  if (last_written_.table != Kind::kIdle && last_written_.chunk == request.chunk)
    ++stats_.follows_own_write;
}

void Model::Decide(const Events& events) {
  const Request& r = pending_;
  auto freed = [&](unsigned s) { return Hits(events.ap_free, s) || Hits(events.jw_free, s); };
  auto live = [&](unsigned s) { return slot_[s].valid && !freed(s); };
  auto sequenced = [&](unsigned s) { return slot_[s].seqd || Hits(events.seq, s); };
  auto durable = [&](unsigned s) { return slot_[s].durable || Hits(events.durable, s); };

  registered_.rd_rsp_valid = false;
  registered_.rd_rsp_grant = false;
  registered_.rd_rsp_lock = 0;
  registered_.ap_rsp_valid = false;
  registered_.ap_rsp_grant = false;
  registered_.ap_rsp_win = 0;
  registered_.ap_rsp_stale = 0;

  NoteFollowsOwnWrite(r);
  last_written_ = Written{};

  switch (r.kind) {
    case Kind::kIdle:
      break;

    case Kind::kAlloc: {
      uint64_t deps = 0;
      for (int s = 0; s < slots_; ++s) {
        if (static_cast<unsigned>(s) == r.slot) continue;
        if (!Overlap(slot_[s].chunk, slot_[s].mask, r.chunk, r.mask) || !slot_[s].valid) continue;
        if (freed(s)) {
          if (!slot_[s].seqd) ++stats_.same_cycle_free_dropped;
          continue;
        }
        if (sequenced(s)) {
          if (!slot_[s].seqd) ++stats_.same_cycle_seq_dropped;
          continue;
        }
        deps |= uint64_t{1} << s;
      }
      if (deps != 0) ++stats_.deps_written;
      if (r.slot < static_cast<unsigned>(slots_)) {
        Slot fresh;
        fresh.valid = true;
        fresh.chunk = r.chunk;
        fresh.mask = r.mask;
        fresh.deps = deps;
        slot_[r.slot] = fresh;
      }
      last_written_ = Written{Kind::kAlloc, r.slot, r.chunk};
      break;
    }

    case Kind::kReadLock: {
      bool by_window = false;
      for (const Window& w : window_) {
        if (w.valid && Overlap(w.chunk, w.mask, r.chunk, r.mask)) by_window = true;
      }
      bool by_wait = wait_.valid && Overlap(wait_.chunk, wait_.mask, r.chunk, r.mask);
      bool by_slot = false;
      bool by_event_only = false;
      if (!r.prefetch) {
        for (int s = 0; s < slots_; ++s) {
          if (!live(s) || !Overlap(slot_[s].chunk, slot_[s].mask, r.chunk, r.mask)) continue;
          if (slot_[s].durable || slot_[s].applying) by_slot = true;
          if (durable(s) && !slot_[s].durable && !slot_[s].applying) by_event_only = true;
        }
        if (by_event_only && !by_slot) ++stats_.same_cycle_durable_deny;
        by_slot = by_slot || by_event_only;
      }
      int free = -1;
      for (int l = kReadLocks - 1; l >= 0; --l) {
        if (!lock_[l].valid) free = l;
      }
      bool grant = !by_window && !by_wait && !by_slot && free >= 0;
      if (by_window) ++stats_.denies_read_by_window;
      if (by_wait) ++stats_.denies_read_by_wait;
      if (!r.prefetch && by_slot) ++stats_.denies_host_by_slot;
      if (free < 0) ++stats_.denies_read_full;
      registered_.rd_rsp_valid = true;
      registered_.rd_rsp_grant = grant;
      if (grant) {
        registered_.rd_rsp_lock = free;
        lock_[free] = ReadLock{true, r.prefetch, r.chunk, r.mask, r.slot};
        last_written_ = Written{Kind::kReadLock, static_cast<unsigned>(free), r.chunk};
        if (r.prefetch)
          ++stats_.grants_prefetch;
        else
          ++stats_.grants_host;
      }
      break;
    }

    case Kind::kReadUnlock: {
      ReadLock& l = lock_[r.entry];
      if (l.valid && l.prefetch && l.slot < static_cast<unsigned>(slots_)) slot_[l.slot].pfdone = true;
      l.valid = false;
      break;
    }

    case Kind::kWindow: {
      bool by_lock = false;
      bool by_window = false;
      for (const ReadLock& l : lock_) {
        if (l.valid && Overlap(l.chunk, l.mask, r.chunk, r.mask)) by_lock = true;
      }
      for (const Window& w : window_) {
        if (w.valid && Overlap(w.chunk, w.mask, r.chunk, r.mask)) by_window = true;
      }
      int free = -1;
      for (int w = kWindows - 1; w >= 0; --w) {
        if (!window_[w].valid) free = w;
      }
      bool grant = !by_lock && !by_window && free >= 0;
      if (by_lock) ++stats_.denies_window_by_lock;
      if (by_window) ++stats_.denies_window_by_window;
      if (free < 0) ++stats_.denies_window_full;
      registered_.ap_rsp_valid = true;
      registered_.ap_rsp_grant = grant;
      if (!grant) {
        wait_ = Window{true, r.chunk, r.mask};
        last_written_ = Written{Kind::kWindow, 0, r.chunk};
        break;
      }
      ++stats_.grants_window;
      registered_.ap_rsp_win = free;
      window_[free] = Window{true, r.chunk, r.mask};
      wait_.valid = false;
      last_written_ = Written{Kind::kWindow, static_cast<unsigned>(free), r.chunk};
      bool commit = !r.gc && r.slot < static_cast<unsigned>(slots_);
      if (commit) {
        registered_.ap_rsp_stale = slot_[r.slot].stale;
        if (slot_[r.slot].stale != 0) ++stats_.stale_responses;
        slot_[r.slot].applying = true;
      }
      for (int s = 0; s < slots_; ++s) {
        if (commit && static_cast<unsigned>(s) == r.slot) continue;
        Slot& x = slot_[s];
        if (!live(s) || x.chunk != r.chunk || !x.pfdone) continue;
        if ((x.mask & r.mask) != 0) ++stats_.stale_marks;
        x.stale |= x.mask & r.mask;
      }
      break;
    }

    case Kind::kWindowUnlock:
      window_[r.entry].valid = false;
      break;
  }
}

void Model::ApplyEvents(const Events& events) {
  auto in_range = [&](const SlotEvent& e) { return e.valid && e.slot < static_cast<unsigned>(slots_); };
  if (in_range(events.done)) slot_[events.done.slot].progdone = true;
  if (in_range(events.abort)) slot_[events.abort.slot].aborting = true;
  if (in_range(events.seq)) {
    slot_[events.seq.slot].seqd = true;
    for (auto& x : slot_) x.deps &= ~(uint64_t{1} << events.seq.slot);
  }
  if (in_range(events.durable)) slot_[events.durable.slot].durable = true;
  for (const SlotEvent* e : {&events.ap_free, &events.jw_free}) {
    if (!in_range(*e)) continue;
    slot_[e->slot] = Slot{};
    for (auto& x : slot_) x.deps &= ~(uint64_t{1} << e->slot);
  }
}

void Model::Step(bool reset, const Request* intake, const Request* reader, const Request* apply,
                 const Events& events) {
  if (reset) {
    Reset();
    return;
  }

  Decide(events);
  ApplyEvents(events);

  int winner = Winner(intake != nullptr, reader != nullptr, apply != nullptr);
  pending_ = Request{};
  if (winner == 0) pending_ = *intake;
  if (winner == 1) pending_ = *reader;
  if (winner == 2) pending_ = *apply;
  if (winner >= 0) last_winner_ = winner;
}

}  // namespace range_lock
