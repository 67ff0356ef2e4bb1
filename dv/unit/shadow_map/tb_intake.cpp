// Intake unit test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_intake.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 64;
constexpr int kRows = 512;
constexpr int kGroups = 8;
constexpr int kStatusInvalid = 1;

struct Descriptor {
  int opcode;  // 0 write, 1 read
  uint16_t tag;
  uint32_t lpn;
  int count;
  bool invalid() const {
    const int first = lpn & 31;
    return count == 0 || count > 32 || first + count > 32;
  }
  bool write() const { return opcode == 0 && !invalid(); }
  int groups() const {
    const int first = lpn & 31;
    return (first + count - 1) / 4 - first / 4 + 1;
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int cycles = 100000;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoul(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+cycles=", 8)) cycles = std::atoi(argv[i] + 8);
  }
  std::printf("tb_intake: seed %u, %d cycles\n", seed, cycles);
  std::mt19937 rng(seed);
  auto chance = [&](int percent) { return static_cast<int>(rng() % 100) < percent; };

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  std::unique_ptr<Vbza_intake> top(new Vbza_intake{context.get()});
  Vbza_intake* d = top.get();
  uint64_t cycle = 0;
  int errors = 0;
  auto fail = [&](const char* what, long value) {
    if (errors < 20) std::printf("FAIL cycle %llu: %s (%ld)\n", static_cast<unsigned long long>(cycle), what, value);
    ++errors;
  };
  auto edge = [&]() {
    d->clk = 1;
    d->eval();
    context->timeInc(1);
    d->clk = 0;
    d->eval();
    context->timeInc(1);
    ++cycle;
  };

  // Model state
  std::deque<Descriptor> order;   // accepted descriptors, in the order they must leave
  std::vector<bool> busy(kSlots, false);
  std::vector<int> popped;        // rows handed to the command at the head
  std::deque<int> to_free;        // slots the apply engine will free
  std::vector<int> slot_rows(kSlots, 0);
  int next_row = 0;
  // The second half runs with a small row pool, so rows run out before slots
  int row_pool = kRows;
  int rows_free = row_pool;
  uint64_t n_writes = 0, n_reads = 0, n_invalid = 0, n_resets = 0, n_closed = 0;
  uint64_t n_slots_full = 0, n_rows_short = 0;
  uint64_t cnt_write = 0, cnt_read = 0, err_invalid = 0;
  const int reset_at = cycles / 2;
  bool enabled = true, freeze = false;
  int job_room = 2, prefetch_room = 2;

  auto idle = [&]() {
    d->desc_valid = 0;
    d->ca_in_cpl_ready = 0;
    d->ap_slot_free_valid = 0;
    d->jw_slot_free_valid = 0;
    d->rl_in_ready = 0;
    d->rd_in_ready = 0;
    d->sm_row_avail = 0;
  };

  idle();
  d->cr_intake_en = 1;
  d->cr_fatal = 0;
  d->cs_reserve_ok = 1;
  d->cs_journal_open = 1;
  d->jw_cpl_pending = 0;
  d->pw_freeze = 0;
  d->pt_job_ready = 1;
  d->rd_pf_ready = 1;
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  for (int i = 0; i < 3; ++i) {
    d->desc_valid = 1;
    d->eval();
    if (d->desc_ready) fail("descriptor accepted in reset", 0);
    edge();
  }
  d->rst_n = 1;
  d->eval();
  Descriptor offer{};
  bool offering = false;

  for (int step = 0; step < cycles; ++step) {
    if (step == reset_at) {
      std::printf("  cycle %llu: reset in mid-traffic\n", static_cast<unsigned long long>(cycle));
      idle();
      d->rst_n = 0;
      d->eval();
      edge();
      edge();
      d->rst_n = 1;
      d->eval();
      order.clear();
      popped.clear();
      to_free.clear();
      std::fill(busy.begin(), busy.end(), false);
      std::fill(slot_rows.begin(), slot_rows.end(), 0);
      row_pool = 5 * kGroups;
      rows_free = row_pool;
      offering = false;
      job_room = prefetch_room = 2;
      ++n_resets;
      continue;
    }

    // Counter pulses from the last cycle
    cnt_write += d->in_cnt_write;
    cnt_read += d->in_cnt_read;
    err_invalid += d->in_err_invalid;

    idle();
    if (step % 5000 == 0) {
      enabled = !chance(20);
      d->cr_intake_en = enabled;
    }
    d->pw_freeze = freeze;

    // Command source
    if (!offering && chance(50)) {
      offer.opcode = chance(40);
      offer.tag = rng();
      offer.count = chance(90) ? 1 + rng() % 32 : rng() % 64;
      const bool fits = offer.count >= 1 && offer.count <= 32 && chance(80);
      const int first = fits ? rng() % (33 - offer.count) : rng() % 32;
      offer.lpn = (rng() << 5) | first;
      offering = true;
    }
    if (offering) {
      d->desc_valid = 1;
      d->desc_opcode = offer.opcode;
      d->desc_tag = offer.tag;
      d->desc_lpn = offer.lpn;
      d->desc_count = offer.count;
    }

    // Claims of the writes taken, before this cycle's frees
    int claims = 0;
    int rows_owed = -static_cast<int>(popped.size());
    for (bool b : busy) claims += b;
    for (const Descriptor& e : order) {
      if (e.write()) {
        ++claims;
        rows_owed += e.groups();
      }
    }
    if (claims > kSlots) fail("writes held without a slot", claims);
    if (rows_owed > rows_free) fail("writes held without rows", rows_owed);
    const bool slot_room = claims < kSlots;
    const bool row_room = rows_free >= rows_owed + kGroups;

    // Downstream units with backpressure
    d->ca_in_cpl_ready = chance(70);
    d->rd_in_ready = chance(70);
    d->rl_in_ready = chance(60);
    d->sm_rows_free = rows_free;
    d->sm_row_avail = rows_free > 0 && chance(80);
    d->sm_row_head = next_row;
    // Tracker and prefetch queues drain at random and fill only by allocation
    if (job_room < 2 && chance(20)) ++job_room;
    if (prefetch_room < 2 && chance(20)) ++prefetch_room;
    d->pt_job_ready = job_room > 0;
    d->rd_pf_ready = prefetch_room > 0;
    if (!to_free.empty() && chance(5)) {
      const int pick = rng() % to_free.size();
      const int slot = to_free[pick];
      to_free.erase(to_free.begin() + pick);
      busy[slot] = false;
      rows_free += slot_rows[slot];
      slot_rows[slot] = 0;
      if (chance(50)) {
        d->ap_slot_free_valid = 1;
        d->ap_slot_free_slot = slot;
      } else {
        d->jw_slot_free_valid = 1;
        d->jw_slot_free_slot = slot;
      }
    }

    d->eval();
    if (d->desc_ready && !enabled) fail("descriptor accepted while disabled", 0);

    // Take a valid write only while one more write finds a slot and rows
    // Reads and invalid descriptors claim neither and are taken regardless.
    const bool claims_slot = offering && offer.write();
    if (d->desc_ready && claims_slot && !slot_room) fail("write accepted with every slot claimed", claims);
    if (d->desc_ready && claims_slot && !row_room) fail("write accepted without rows for another write", rows_free);
    if (offering && !d->desc_ready && enabled && (!claims_slot || (slot_room && row_room)) && order.size() <= 1) {
      fail("descriptor refused with room for it", claims);
    }
    if (!slot_room) ++n_slots_full;
    if (slot_room && !row_room) ++n_rows_short;

    // A write with its rows never waits for a slot
    if (!order.empty() && order.front().write() && static_cast<int>(popped.size()) == order.front().groups() &&
        d->pt_job_ready && d->rd_pf_ready && !d->in_rl_valid) {
      fail("write waits for a slot", order.front().tag);
    }
    if (d->in_rl_valid && (!d->pt_job_ready || !d->rd_pf_ready)) fail("lock request without room", 0);

    // Outputs must follow descriptor order
    const int outputs = d->in_cpl_valid + d->in_rd_valid + d->in_rl_valid;
    if (outputs > 1) fail("more than one command presented", outputs);
    if (d->in_row_pop) {
      if (order.empty() || order.front().opcode != 0 || order.front().invalid()) fail("row popped without a write", 0);
      popped.push_back(next_row);
      next_row = (next_row + 1) % kRows;
      --rows_free;
    }
    if (d->in_cpl_valid && d->ca_in_cpl_ready) {
      if (order.empty() || !order.front().invalid()) {
        fail("unexpected invalid completion", d->in_cpl_tag);
      } else {
        const Descriptor& e = order.front();
        if (d->in_cpl_tag != e.tag || d->in_cpl_opcode != e.opcode || d->in_cpl_status != kStatusInvalid) {
          fail("invalid completion fields", d->in_cpl_tag);
        }
        order.pop_front();
        ++n_invalid;
      }
    }
    if (d->in_rd_valid && d->rd_in_ready) {
      if (order.empty() || order.front().invalid() || order.front().opcode != 1) {
        fail("unexpected read", d->in_rd_tag);
      } else {
        const Descriptor& e = order.front();
        if (d->in_rd_tag != e.tag || d->in_rd_lpn != e.lpn || d->in_rd_count != e.count) fail("read fields", e.tag);
        order.pop_front();
        ++n_reads;
      }
    }
    if (d->in_rl_valid && d->rl_in_ready) {
      if (!d->in_alloc_valid) fail("allocation not broadcast in the lock handshake", 0);
      if (order.empty() || order.front().invalid() || order.front().opcode != 0) {
        fail("unexpected write allocation", d->in_alloc_tag);
      } else {
        const Descriptor& e = order.front();
        const int first = e.lpn & 31;
        const int slot = d->in_alloc_slot;
        uint32_t mask = 0;
        for (int unit = first; unit < first + e.count; ++unit) mask |= 1u << unit;
        if (busy[slot]) fail("busy slot allocated", slot);
        if (d->in_rl_slot != slot) fail("lock and allocation slots differ", slot);
        if (d->in_alloc_tag != e.tag || d->in_alloc_lpn != e.lpn || d->in_alloc_count != e.count) {
          fail("allocation fields", e.tag);
        }
        if (d->in_alloc_mask != mask || d->in_rl_mask != mask) fail("allocation mask", mask);
        if (d->in_rl_chunk != (e.lpn >> 5)) fail("lock chunk", e.lpn);
        const int first_group = first / 4, last_group = (first + e.count - 1) / 4;
        if (static_cast<int>(popped.size()) != last_group - first_group + 1) {
          fail("rows popped for the write", static_cast<long>(popped.size()));
        } else {
          for (int group = first_group; group <= last_group; ++group) {
            const int lsb = 9 * group;
            const uint64_t low = static_cast<uint64_t>(d->in_alloc_rows[0]) |
                                 (static_cast<uint64_t>(d->in_alloc_rows[1]) << 32);
            uint64_t row = lsb + 9 <= 64 ? (low >> lsb) : lsb >= 64 ? (d->in_alloc_rows[2] >> (lsb - 64))
                                                        : ((low >> lsb) | (static_cast<uint64_t>(d->in_alloc_rows[2]) << (64 - lsb)));
            if (static_cast<int>(row & 0x1FF) != popped[group - first_group]) fail("allocation row list", group);
          }
        }
        busy[slot] = true;
        slot_rows[slot] = static_cast<int>(popped.size());
        to_free.push_back(slot);
        --job_room;
        --prefetch_room;
        popped.clear();
        order.pop_front();
        ++n_writes;
      }
    } else if (d->in_alloc_valid) {
      fail("allocation without the lock handshake", 0);
    }
    int used = 0;
    for (bool b : busy) used += b;
    if (!d->in_alloc_valid && !d->ap_slot_free_valid && !d->jw_slot_free_valid &&
        static_cast<int>(d->in_slots_used) != used) {
      fail("slots in use", d->in_slots_used);
    }
    if (offering && d->desc_ready) {
      order.push_back(offer);
      offering = false;
    }
    if (!d->desc_ready && !enabled) ++n_closed;

    edge();
    if (step % 20000 == 0) {
      std::printf("  cycle %llu: %llu writes, %llu reads, %llu invalid, %d errors\n",
                  static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(n_writes),
                  static_cast<unsigned long long>(n_reads), static_cast<unsigned long long>(n_invalid), errors);
    }
  }

  // Freeze: nothing more leaves the intake
  d->pw_freeze = 1;
  d->desc_valid = 1;
  for (int i = 0; i < 20; ++i) {
    cnt_write += d->in_cnt_write;
    cnt_read += d->in_cnt_read;
    err_invalid += d->in_err_invalid;
    d->eval();
    if (d->desc_ready || d->in_cpl_valid || d->in_rd_valid || d->in_rl_valid || d->in_row_pop) {
      fail("intake active after the freeze", i);
    }
    edge();
  }
  std::printf("tb_intake: %llu writes, %llu reads, %llu invalid, %llu counted writes, %llu counted reads, "
              "%llu error reports, %llu resets\n",
              static_cast<unsigned long long>(n_writes), static_cast<unsigned long long>(n_reads),
              static_cast<unsigned long long>(n_invalid), static_cast<unsigned long long>(cnt_write),
              static_cast<unsigned long long>(cnt_read), static_cast<unsigned long long>(err_invalid),
              static_cast<unsigned long long>(n_resets));
  // Pulses in flight at the reset are lost with it
  if (std::llabs(static_cast<long long>(cnt_write) - static_cast<long long>(n_writes)) > static_cast<long long>(n_resets) ||
      std::llabs(static_cast<long long>(cnt_read) - static_cast<long long>(n_reads)) > static_cast<long long>(n_resets)) {
    fail("write or read counter pulses disagree", static_cast<long>(cnt_write));
  }
  if (err_invalid + n_resets < n_invalid) fail("invalid descriptors not reported", static_cast<long>(err_invalid));
  std::printf("tb_intake: %llu cycles with every slot claimed, %llu short of rows\n",
              static_cast<unsigned long long>(n_slots_full), static_cast<unsigned long long>(n_rows_short));
  if (n_writes == 0 || n_reads == 0 || n_invalid == 0 || n_resets == 0 || n_closed == 0 || n_slots_full == 0 ||
      n_rows_short == 0) {
    fail("stimulus did not reach every feature", 0);
  }
  d->final();
  std::printf("tb_intake: %s (%d errors)\n", errors ? "FAILED" : "PASSED", errors);
  return errors ? 1 : 0;
}
