// Range lock unit testbench

#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "range_lock_model.h"
#include "traffic.h"
#include "verilated.h"

#ifndef RL_SLOTS
#define RL_SLOTS 64
#endif

namespace range_lock {
namespace {

struct Answer {
  bool grant = false;
  unsigned entry = 0;
  uint32_t stale = 0;
};

// Single-requester steps with their expected handshakes
class Steps {
 public:
  explicit Steps(Bench& bench) : b_(bench) {}

  Outputs Idle(int cycles = 1) {
    Outputs out;
    for (int i = 0; i < cycles; ++i) out = b_.Tick(Drive{});
    return out;
  }

  Outputs Event(const Events& events) {
    Drive d;
    d.events = events;
    return b_.Tick(d);
  }

  static Request AllocRequest(unsigned slot, uint32_t chunk, uint32_t mask) {
    return Request{Kind::kAlloc, slot, chunk, mask};
  }
  static Request LockRequest(bool prefetch, unsigned slot, uint32_t chunk, uint32_t mask) {
    return Request{Kind::kReadLock, slot, chunk, mask, prefetch};
  }
  static Request UnlockRequest(unsigned entry) {
    Request r;
    r.kind = Kind::kReadUnlock;
    r.entry = entry;
    return r;
  }
  static Request WindowRequest(bool gc, unsigned slot, uint32_t chunk, uint32_t mask) {
    Request r{Kind::kWindow, slot, chunk, mask};
    r.gc = gc;
    return r;
  }
  static Request WindowUnlockRequest(unsigned entry) {
    Request r;
    r.kind = Kind::kWindowUnlock;
    r.entry = entry;
    return r;
  }

  void Alloc(unsigned slot, uint32_t chunk, uint32_t mask) {
    Drive d;
    d.in_valid = true;
    d.in = AllocRequest(slot, chunk, mask);
    b_.Expect(b_.Tick(d).in_ready, "allocation accepted at once");
  }

  Answer Lock(bool prefetch, unsigned slot, uint32_t chunk, uint32_t mask) {
    Drive d;
    d.rd_valid = true;
    d.rd = LockRequest(prefetch, slot, chunk, mask);
    b_.Expect(b_.Tick(d).rd_ready, "read lock accepted at once");
    Idle();
    Outputs out = Idle();
    b_.Expect(out.rd_rsp_valid, "read lock answered two cycles later");
    return Answer{out.rd_rsp_grant, out.rd_rsp_lock, 0};
  }

  void Unlock(unsigned entry) {
    Drive d;
    d.rd_valid = true;
    d.rd = UnlockRequest(entry);
    b_.Expect(b_.Tick(d).rd_ready, "read unlock accepted at once");
  }

  Answer Window(bool gc, unsigned slot, uint32_t chunk, uint32_t mask) {
    Drive d;
    d.ap_valid = true;
    d.ap = WindowRequest(gc, slot, chunk, mask);
    b_.Expect(b_.Tick(d).ap_ready, "window request accepted at once");
    Idle();
    Outputs out = Idle();
    b_.Expect(out.ap_rsp_valid, "window request answered two cycles later");
    return Answer{out.ap_rsp_grant, out.ap_rsp_win, out.ap_rsp_stale};
  }

  void WindowUnlock(unsigned entry) {
    Drive d;
    d.ap_valid = true;
    d.ap = WindowUnlockRequest(entry);
    b_.Expect(b_.Tick(d).ap_ready, "window unlock accepted at once");
  }

  static Events One(SlotEvent Events::*field, unsigned slot) {
    Events e;
    e.*field = SlotEvent{true, slot};
    return e;
  }
  void Done(unsigned s) { Event(One(&Events::done, s)); }
  void Abort(unsigned s) { Event(One(&Events::abort, s)); }
  void Seq(unsigned s) { Event(One(&Events::seq, s)); }
  void Durable(unsigned s) { Event(One(&Events::durable, s)); }
  void Free(unsigned s) { Event(One(&Events::ap_free, s)); }
  void JwFree(unsigned s) { Event(One(&Events::jw_free, s)); }

  void Prefetch(unsigned slot, uint32_t chunk, uint32_t mask) {
    Answer a = Lock(true, slot, chunk, mask);
    b_.Expect(a.grant, "prefetch lock granted");
    Unlock(a.entry);
    Idle();
  }

  bool Ready(unsigned slot) { return (Idle().ready_vec >> slot) & 1; }

  // Allocate, program and prefetch a slot so that it waits only on its dependencies
  void Prepare(unsigned slot, uint32_t chunk, uint32_t mask) {
    Alloc(slot, chunk, mask);
    Idle();
    Done(slot);
    Prefetch(slot, chunk, mask);
  }

 private:
  Bench& b_;
};

std::string Format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string Format(const char* fmt, ...) {
  char buffer[256];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

// A window request racing the unlock of an overlapping prefetch lock
void TestPrefetchUnlockRace(Bench& b) {
  Steps t(b);
  const uint32_t chunk = 0x123;
  const unsigned a = 1;
  const unsigned other = 2;
  for (int gc = 0; gc <= 1; ++gc) {
    for (int offset = -2; offset <= 2; ++offset) {
      b.Reset(2);
      const uint32_t window_mask = gc ? 0x04u : 0x3Cu;
      const uint32_t expected_stale = 0x0Fu & window_mask;
      if (!gc) {
        t.Prepare(other, chunk, window_mask);
        b.Expect(t.Ready(other), "older writer ready");
        t.Seq(other);
        t.Durable(other);
      }
      t.Alloc(a, chunk, 0x0F);
      t.Idle();
      Answer lock = t.Lock(true, a, chunk, 0x0F);
      b.Expect(lock.grant, "prefetch lock of the younger writer granted");

      // Offer the unlock and the window request with the given skew
      Request unlock = Steps::UnlockRequest(lock.entry);
      Request window = Steps::WindowRequest(gc, other, chunk, window_mask);
      int unlock_at = offset < 0 ? -offset : 0;
      int window_at = offset < 0 ? 0 : offset;
      int unlock_fired = -1;
      int window_fired = -1;
      bool answered = false;
      bool first_grant = false;
      unsigned entry = 0;
      for (int cycle = 0; cycle < 12 && !answered; ++cycle) {
        Drive d;
        d.rd_valid = unlock_fired < 0 && cycle >= unlock_at;
        d.rd = unlock;
        d.ap_valid = window_fired < 0 && cycle >= window_at;
        d.ap = window;
        Outputs out = b.Tick(d);
        if (d.rd_valid && out.rd_ready) unlock_fired = cycle;
        if (d.ap_valid && out.ap_ready) window_fired = cycle;
        if (out.ap_rsp_valid) {
          answered = true;
          first_grant = out.ap_rsp_grant;
          entry = out.ap_rsp_win;
        }
      }
      b.Expect(answered, "window request answered");
      b.Expect(first_grant == (unlock_fired < window_fired),
               Format("window %s with unlock at %d and window at %d", first_grant ? "granted" : "denied",
                      unlock_fired, window_fired));
      for (int retry = 0; retry < 3 && !first_grant; ++retry) {
        Answer again = t.Window(gc, other, chunk, window_mask);
        first_grant = again.grant;
        entry = again.entry;
      }
      b.Expect(first_grant, "window granted once the prefetch completed");

      // The younger writer must now apply with the overlap marked stale
      t.WindowUnlock(entry);
      if (!gc) t.Free(other);
      t.Done(a);
      b.Expect(t.Ready(a), "younger writer ready");
      t.Seq(a);
      t.Durable(a);
      Answer own = t.Window(false, a, chunk, 0x0F);
      b.Expect(own.grant, "younger writer window granted");
      b.Expect(own.stale == expected_stale,
               Format("stale mask 0x%x, expected 0x%x (gc %d offset %d)", own.stale, expected_stale,
                      gc, offset));
    }
  }
}

// Intake compare in the cycle an overlapping slot is sequenced or freed
void TestIntakeWithSeq(Bench& b) {
  Steps t(b);
  const uint32_t chunk = 0x77;
  const unsigned older = 3 % b.slots();
  const unsigned younger = (older + 1) % b.slots();
  for (int freed = 0; freed <= 1; ++freed) {
    for (int offset = -1; offset <= 3; ++offset) {
      b.Reset(2);
      t.Prepare(older, chunk, 0xF0);
      if (freed) {
        t.Abort(older);
        t.Idle();
        b.Expect(!t.Ready(older), "aborting slot not ready");
      } else {
        b.Expect(t.Ready(older), "older writer ready");
      }
      bool never = offset == 3;

      // Allocation offered in cycle 1, event in cycle 1 + offset
      bool alloc_done = false;
      for (int cycle = 0; cycle < 4; ++cycle) {
        Drive d;
        d.in_valid = cycle == 1;
        d.in = Steps::AllocRequest(younger, chunk, 0x30);
        if (!never && cycle == 1 + offset) {
          if (freed)
            d.events.jw_free = SlotEvent{true, older};
          else
            d.events.seq = SlotEvent{true, older};
        }
        Outputs out = b.Tick(d);
        if (d.in_valid) alloc_done = out.in_ready;
      }
      b.Expect(alloc_done, "allocation accepted");
      t.Done(younger);
      t.Prefetch(younger, chunk, 0x30);
      if (never) {
        b.Expect(!t.Ready(younger), "younger writer waits on the older one");
        if (freed)
          t.JwFree(older);
        else
          t.Seq(older);
        t.Idle();
      }
      b.Expect(t.Ready(younger), Format("younger writer ready (freed %d offset %d)", freed, offset));
    }
  }
}

// Requests that follow one another in adjacent cycles
void TestBackToBack(Bench& b) {
  Steps t(b);
  const unsigned s0 = 0;
  const unsigned s1 = 1;
  b.Reset(2);

  // Overlapping allocations order the second behind the first
  t.Alloc(s0, 0x500, 0x3);
  t.Alloc(s1, 0x500, 0x6);
  t.Done(s0);
  t.Done(s1);
  t.Prefetch(s0, 0x500, 0x3);
  t.Prefetch(s1, 0x500, 0x6);
  b.Expect(t.Ready(s0) && !t.Ready(s1), "second overlapping writer waits");
  t.Seq(s0);
  b.Expect(t.Ready(s1), "second writer ready after the first is sequenced");
  t.Free(s0);
  t.Free(s1);

  // Disjoint masks in one chunk do not order
  t.Alloc(s0, 0x501, 0x1);
  t.Alloc(s1, 0x501, 0x2);
  t.Done(s0);
  t.Done(s1);
  t.Prefetch(s0, 0x501, 0x1);
  t.Prefetch(s1, 0x501, 0x2);
  b.Expect(t.Ready(s0) && t.Ready(s1), "disjoint writers both ready");
  t.Free(s0);
  t.Free(s1);

  // A reused slot still holds its old chunk at the stage 1 compare
  t.Alloc(s0, 0x502, 0xFF);
  t.Idle();
  t.Abort(s0);
  t.Prefetch(s0, 0x502, 0xFF);
  t.JwFree(s0);
  t.Alloc(s0, 0x503, 0xFF);
  t.Alloc(s1, 0x502, 0xFF);
  t.Idle();
  t.Done(s1);
  t.Prefetch(s1, 0x502, 0xFF);
  b.Expect(t.Ready(s1), "no order on the old chunk of a reused slot");
  t.Free(s0);
  t.Free(s1);

  t.Alloc(s0, 0x504, 0xFF);
  t.Idle();
  t.Free(s0);
  t.Alloc(s0, 0x505, 0xF0);
  t.Alloc(s1, 0x505, 0x10);
  t.Done(s0);
  t.Done(s1);
  t.Prefetch(s0, 0x505, 0xF0);
  t.Prefetch(s1, 0x505, 0x10);
  b.Expect(t.Ready(s0) && !t.Ready(s1), "order on the new chunk of a reused slot");
  t.Free(s0);
  t.Free(s1);

  // Window grant, then an overlapping host read
  Drive d;
  d.ap_valid = true;
  d.ap = Steps::WindowRequest(true, 0, 0x510, 0x1);
  b.Tick(d);
  d = Drive{};
  d.rd_valid = true;
  d.rd = Steps::LockRequest(false, 0, 0x510, 0x1);
  b.Tick(d);
  Outputs out = t.Idle();
  b.Expect(out.ap_rsp_valid && out.ap_rsp_grant && out.ap_rsp_win == 0, "GC window granted");
  out = t.Idle();
  b.Expect(out.rd_rsp_valid && !out.rd_rsp_grant, "host read behind a new window denied");
  Answer side = t.Lock(false, 0, 0x510, 0x2);
  b.Expect(side.grant && side.entry == 0, "host read beside the window granted");
  t.Unlock(side.entry);
  t.WindowUnlock(0);

  // Host read, then an overlapping window, then an overlapping prefetch
  d = Drive{};
  d.rd_valid = true;
  d.rd = Steps::LockRequest(false, 0, 0x511, 0x1);
  b.Tick(d);
  d = Drive{};
  d.ap_valid = true;
  d.ap = Steps::WindowRequest(true, 0, 0x511, 0x1);
  b.Tick(d);
  d = Drive{};
  d.rd_valid = true;
  d.rd = Steps::LockRequest(true, 0, 0x511, 0x3);
  out = b.Tick(d);
  b.Expect(out.rd_rsp_valid && out.rd_rsp_grant && out.rd_rsp_lock == 0, "host read granted");
  out = t.Idle();
  b.Expect(out.ap_rsp_valid && !out.ap_rsp_grant, "window behind a new read lock denied");
  out = t.Idle();
  b.Expect(out.rd_rsp_valid && !out.rd_rsp_grant, "prefetch behind a new waiting apply denied");
  Answer beside = t.Lock(false, 0, 0x511, 0x4);
  b.Expect(beside.grant && beside.entry == 1, "host read beside the waiting apply granted");
  t.Unlock(0);
  Answer window = t.Window(true, 0, 0x511, 0x1);
  b.Expect(window.grant, "window granted after the read unlock");
  Answer held = t.Lock(true, 0, 0x511, 0x3);
  b.Expect(!held.grant, "prefetch into a held window denied");
  t.WindowUnlock(window.entry);
  t.Unlock(beside.entry);
  t.Idle();
  Answer after = t.Lock(true, 0, 0x511, 0x3);
  b.Expect(after.grant && after.entry == 0, "prefetch granted once the window is released");
  t.Unlock(after.entry);

  // Two overlapping windows, then a read that overlaps only the second
  d = Drive{};
  d.ap_valid = true;
  d.ap = Steps::WindowRequest(true, 0, 0x512, 0x1);
  b.Tick(d);
  d.ap = Steps::WindowRequest(true, 0, 0x512, 0x3);
  b.Tick(d);
  d = Drive{};
  d.rd_valid = true;
  d.rd = Steps::LockRequest(false, 0, 0x512, 0x2);
  out = b.Tick(d);
  b.Expect(out.ap_rsp_valid && out.ap_rsp_grant, "first window granted");
  out = t.Idle();
  b.Expect(out.ap_rsp_valid && !out.ap_rsp_grant, "overlapping second window denied");
  out = t.Idle();
  b.Expect(out.rd_rsp_valid && !out.rd_rsp_grant, "read into the waiting apply denied");
  t.WindowUnlock(0);
  window = t.Window(true, 0, 0x512, 0x3);
  b.Expect(window.grant && window.entry == 0, "second window granted on retry");
  Answer clear = t.Lock(false, 0, 0x512, 0x4);
  b.Expect(clear.grant, "read granted once the waiting apply is served");
  t.Unlock(clear.entry);
  t.WindowUnlock(window.entry);

  // Lock entries taken and reused in adjacent cycles
  d = Drive{};
  d.rd_valid = true;
  d.rd = Steps::LockRequest(false, 0, 0x513, 0x1);
  b.Tick(d);
  d.rd = Steps::LockRequest(false, 0, 0x514, 0x1);
  b.Tick(d);
  d.rd = Steps::UnlockRequest(0);
  out = b.Tick(d);
  b.Expect(out.rd_rsp_valid && out.rd_rsp_grant && out.rd_rsp_lock == 0, "first lock in entry 0");
  d.rd = Steps::LockRequest(false, 0, 0x515, 0x1);
  out = b.Tick(d);
  b.Expect(out.rd_rsp_valid && out.rd_rsp_grant && out.rd_rsp_lock == 1, "second lock in entry 1");
  t.Idle();
  out = t.Idle();
  b.Expect(out.rd_rsp_valid && out.rd_rsp_grant && out.rd_rsp_lock == 0, "freed entry 0 reused");
  t.Unlock(0);
  t.Unlock(1);
  t.Idle();
}

// Every read lock, window entry and slot in use
void TestFullTables(Bench& b) {
  Steps t(b);
  b.Reset(2);
  for (unsigned l = 0; l < kReadLocks; ++l) {
    Answer a = t.Lock(false, 0, 0x100 + l, 0xFFFFFFFF);
    b.Expect(a.grant && a.entry == l, Format("read lock %u granted in order", l));
  }
  b.Expect(!t.Lock(false, 0, 0x108, 0x1).grant, "ninth read lock denied");
  t.Unlock(3);
  Answer a = t.Lock(true, 0, 0x108, 0x1);
  b.Expect(a.grant && a.entry == 3, "freed read lock reused");
  for (unsigned l = 0; l < kReadLocks; ++l) t.Unlock(l);

  for (unsigned w = 0; w < kWindows; ++w) {
    Answer win = t.Window(true, 0, 0x200 + w, 0x1);
    b.Expect(win.grant && win.entry == w, Format("window %u granted in order", w));
  }
  b.Expect(!t.Window(true, 0, 0x208, 0x1).grant, "ninth window denied");
  b.Expect(!t.Lock(false, 0, 0x208, 0x1).grant, "read into the waiting apply denied");
  b.Expect(t.Lock(false, 0, 0x208, 0x2).grant, "read beside the waiting apply granted");
  t.WindowUnlock(5);
  Answer win = t.Window(true, 0, 0x208, 0x1);
  b.Expect(win.grant && win.entry == 5, "freed window reused");
  b.Expect(!t.Lock(true, 0, 0x208, 0x1).grant, "prefetch into a held window denied");
  for (unsigned w = 0; w < kWindows; ++w) t.WindowUnlock(w);
  t.Unlock(0);
  t.Idle();

  // Fill every slot; the upper half overlaps the lower half
  const unsigned slots = b.slots();
  const unsigned half = slots / 2;
  for (unsigned s = 0; s < slots; ++s) t.Alloc(s, 0x300, 1u << (s % half));
  t.Idle();
  for (unsigned s = 0; s < slots; ++s) t.Done(s);
  for (unsigned s = 0; s < slots; ++s) t.Prefetch(s, 0x300, 1u << (s % half));
  uint64_t lower = half >= 64 ? ~uint64_t{0} : (uint64_t{1} << half) - 1;
  uint64_t ready = t.Idle().ready_vec;
  b.Expect(ready == lower, Format("only the older half ready (0x%llx)", static_cast<unsigned long long>(ready)));
  for (unsigned s = 0; s < half; ++s) t.Seq(s);
  t.Idle();
  ready = t.Idle().ready_vec;
  uint64_t upper = (slots >= 64 ? ~uint64_t{0} : (uint64_t{1} << slots) - 1) & ~lower;
  b.Expect(ready == upper, "younger half ready after the older half is sequenced");
}

// Slot events in the cycle of a read-lock decision
void TestSameCycleEvents(Bench& b) {
  Steps t(b);
  const unsigned s = 0;
  const uint32_t chunk = 0x400;
  b.Reset(2);
  t.Prepare(s, chunk, 0xF);
  t.Seq(s);

  // Durable in the decision cycle denies, one cycle later does not
  Drive d;
  d.rd_valid = true;
  d.rd = Steps::LockRequest(false, 0, chunk, 0x1);
  b.Tick(d);
  t.Durable(s);
  Outputs out = t.Idle();
  b.Expect(out.rd_rsp_valid && !out.rd_rsp_grant, "host read denied by durable in its decision cycle");
  t.Free(s);

  t.Prepare(s, chunk, 0xF);
  t.Seq(s);
  b.Tick(d);
  t.Idle();
  d.rd_valid = false;
  d.events.durable = SlotEvent{true, s};
  out = b.Tick(d);
  b.Expect(out.rd_rsp_valid && out.rd_rsp_grant, "host read granted before the slot is durable");
  t.Unlock(out.rd_rsp_lock);
  b.Expect(!t.Lock(false, 0, chunk, 0x8).grant, "host read into a durable slot denied");
  Answer pf = t.Lock(true, 1, chunk, 0x8);
  b.Expect(pf.grant, "prefetch into a durable slot granted");
  t.Unlock(pf.entry);
  t.Idle();

  // A slot freed in the decision cycle does not match
  d = Drive{};
  d.rd_valid = true;
  d.rd = Steps::LockRequest(false, 0, chunk, 0x1);
  b.Tick(d);
  t.Free(s);
  out = t.Idle();
  b.Expect(out.rd_rsp_valid && out.rd_rsp_grant, "host read granted as the slot is freed");
  t.Unlock(out.rd_rsp_lock);

  // An applying slot blocks until it is freed
  const unsigned w = 1 % b.slots();
  t.Prepare(w, chunk + 1, 0x3);
  t.Seq(w);
  t.Durable(w);
  Answer win = t.Window(false, w, chunk + 1, 0x3);
  b.Expect(win.grant && win.stale == 0, "commit window granted with no stale MUs");
  t.WindowUnlock(win.entry);
  b.Expect(!t.Lock(false, 0, chunk + 1, 0x2).grant, "host read into an applying slot denied");
  t.Free(w);
  t.Idle();
  b.Expect(t.Lock(false, 0, chunk + 1, 0x2).grant, "host read granted after the apply");
}

// Reset in the middle of traffic and a request in the first cycle after it
void TestResetMidTraffic(Bench& b, uint64_t seed) {
  Steps t(b);
  for (int round = 0; round < 4; ++round) {
    b.Reset(2);
    Knobs knobs;
    knobs.reset = 0.0;
    Traffic traffic(b, seed + round, knobs);
    traffic.Run(300 + 97 * round);

    // A lock request in flight is lost with the reset
    Drive d;
    d.rd_valid = true;
    d.rd = Steps::LockRequest(false, 0, 0x600, 0x1);
    d.ap_valid = true;
    d.ap = Steps::WindowRequest(true, 0, 0x600, 0x1);
    b.Tick(d);
    Drive reset = d;
    reset.reset = true;
    reset.in_valid = true;
    reset.in = Steps::AllocRequest(0, 0x600, 0x1);
    for (int i = 0; i < 1 + round; ++i) {
      Outputs out = b.Tick(reset);
      b.Expect(!out.in_ready && !out.rd_ready && !out.ap_ready, "no ready in reset");
    }
    Drive first;
    first.in_valid = true;
    first.in = Steps::AllocRequest(0, 0x600, 0x1);
    Outputs out = b.Tick(first);
    b.Expect(out.in_ready, "allocation accepted in the first cycle after reset");
    b.Expect(out.ready_vec == 0, "no slot ready after reset");
    b.Expect(!out.rd_rsp_valid && !out.ap_rsp_valid, "no answer to a request lost in reset");
    Answer lock = t.Lock(false, 0, 0x601, 0x1);
    b.Expect(lock.grant && lock.entry == 0, "read lock table empty after reset");
    Answer win = t.Window(true, 0, 0x602, 0x1);
    b.Expect(win.grant && win.entry == 0, "window table empty after reset");
  }
}

struct RandomCase {
  const char* name;
  Knobs knobs;
  uint64_t seed;
};

std::vector<RandomCase> RandomCases() {
  std::vector<RandomCase> cases;
  Knobs hot;
  hot.chunks = 2;
  Knobs wide;
  wide.chunks = 8;
  wide.alloc = 0.4;
  Knobs single;
  single.chunks = 1;
  single.single_mu = true;
  single.gc = 0.1;
  Knobs busy;
  busy.chunks = 3;
  busy.alloc = 0.6;
  busy.host_read = 0.5;
  busy.hold_max = 80;
  busy.seq = 0.6;
  busy.durable = 0.5;
  for (uint64_t seed = 1; seed <= 2; ++seed) {
    cases.push_back({"random_hot", hot, seed});
    cases.push_back({"random_wide", wide, 100 + seed});
    cases.push_back({"random_single_mu", single, 200 + seed});
    cases.push_back({"random_busy", busy, 300 + seed});
  }
  return cases;
}

}  // namespace
}  // namespace range_lock

int main(int argc, char** argv) {
  using namespace range_lock;
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t cycles = 40000;
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::strcmp(argv[i], "--cycles") == 0) cycles = std::strtoull(argv[i + 1], nullptr, 0);
  }

  Bench bench(context.get(), RL_SLOTS);
  std::printf("range lock unit test, %d slots\n", RL_SLOTS);
  int passed = 0;
  int failed = 0;
  auto run = [&](const std::string& name, uint64_t seed, const std::function<void()>& body) {
    std::printf("  %s (seed %llu) ...\n", name.c_str(), static_cast<unsigned long long>(seed));
    std::fflush(stdout);
    bench.Start(name, seed);
    bench.Reset(2);
    body();
    bool ok = bench.errors() == 0 && bench.checks() > 0;
    std::printf("  %s %s: %llu cycles, %llu checks, %llu errors\n", ok ? "PASS" : "FAIL", name.c_str(),
                static_cast<unsigned long long>(bench.cycle()),
                static_cast<unsigned long long>(bench.checks()),
                static_cast<unsigned long long>(bench.errors()));
    std::fflush(stdout);
    (ok ? passed : failed)++;
  };

  run("prefetch_unlock_race", 0, [&] { TestPrefetchUnlockRace(bench); });
  run("intake_with_seq", 0, [&] { TestIntakeWithSeq(bench); });
  run("back_to_back", 0, [&] { TestBackToBack(bench); });
  run("full_tables", 0, [&] { TestFullTables(bench); });
  run("same_cycle_events", 0, [&] { TestSameCycleEvents(bench); });
  run("reset_mid_traffic", 7, [&] { TestResetMidTraffic(bench, 7); });

  Stats before = bench.model().stats();
  uint64_t resets = 0;
  for (const RandomCase& c : RandomCases()) {
    run(c.name, c.seed, [&] {
      Traffic traffic(bench, c.seed, c.knobs);
      traffic.Run(cycles);
      resets += traffic.resets();
    });
  }

  // Random traffic must reach every race it is meant to
  Stats after = bench.model().stats();
  run("random_reach", 0, [&] {
    struct Item {
      const char* name;
      uint64_t count;
    };
    const Item items[] = {
        {"host grants", after.grants_host - before.grants_host},
        {"prefetch grants", after.grants_prefetch - before.grants_prefetch},
        {"window grants", after.grants_window - before.grants_window},
        {"host denied by slot", after.denies_host_by_slot - before.denies_host_by_slot},
        {"read denied by window", after.denies_read_by_window - before.denies_read_by_window},
        {"read denied by waiting apply", after.denies_read_by_wait - before.denies_read_by_wait},
        {"read denied, table full", after.denies_read_full - before.denies_read_full},
        {"window denied by lock", after.denies_window_by_lock - before.denies_window_by_lock},
        {"window denied by window", after.denies_window_by_window - before.denies_window_by_window},
        {"dependency rows written", after.deps_written - before.deps_written},
        {"stale marks", after.stale_marks - before.stale_marks},
        {"stale responses", after.stale_responses - before.stale_responses},
        {"sequenced in the compare cycle", after.same_cycle_seq_dropped - before.same_cycle_seq_dropped},
        {"durable in the decision cycle", after.same_cycle_durable_deny - before.same_cycle_durable_deny},
        {"request after a write to its chunk", after.follows_own_write - before.follows_own_write},
        {"resets under traffic", resets},
    };
    for (const Item& item : items) {
      std::printf("    %-36s %llu\n", item.name, static_cast<unsigned long long>(item.count));
      bench.Expect(item.count > 0, std::string("random traffic reached ") + item.name);
    }
  });

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
