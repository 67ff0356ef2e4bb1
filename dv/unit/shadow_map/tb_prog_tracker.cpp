// Program tracker and shadow map unit test

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vtb_tracker_top.h"
#include "verilated.h"

namespace {

constexpr int kSlots = 64;
constexpr int kGroups = 8;
constexpr int kLanes = 4;
constexpr int kUnits = 32;
constexpr uint32_t kNone = 0xFFFFFFFFu;

enum UnitState { kIdle, kOut, kPassed, kFailed };
enum SlotPhase { kUnused, kPopping, kAllocating, kRunning, kChecking, kFreeing };

struct Unit {
  UnitState state = kIdle;
  uint32_t ppa = 0;
};

// Expected state of one command, written from the port descriptions only
struct Command {
  SlotPhase phase = kUnused;
  uint32_t lpn = 0;
  int count = 0;
  uint16_t htag = 0;
  std::array<int, kGroups> rows{};
  int first_group = 0;
  int last_group = 0;
  int next_group = 0;
  int next_offset = 0;
  int fails = 0;
  int outstanding = 0;
  bool abort_due = false;
  bool abort_seen = false;
  bool done_seen = false;
  bool rolled_back = false;
  std::array<Unit, kUnits> units{};
  int check_group = 0;
  bool check_waiting = false;
  int free_group = 0;

  int offset_of(int row, int lane) const {
    for (int group = first_group; group <= last_group; ++group) {
      if (rows[group] == row) return group * kLanes + lane;
    }
    return -1;
  }
  bool in_range(int offset) const {
    const int first = lpn & 31;
    return offset >= first && offset < first + count;
  }
  bool all_passed() const {
    for (int offset = 0; offset < kUnits; ++offset) {
      if (in_range(offset) && units[offset].state != kPassed) return false;
    }
    return true;
  }
};

struct Program {
  int slot;
  int offset;
  int tag;
  uint32_t ppa;
};

struct Completion {
  bool active = false;
  bool duplicate = false;
  int tag = 0;
  uint32_t ppa = 0;
  bool fail = false;
  int index = -1;  // position in the outstanding list
  int slot = -1;
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int cycles = 60000;
  int fail_percent = 6;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoul(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+cycles=", 8)) cycles = std::atoi(argv[i] + 8);
    if (!std::strncmp(argv[i], "+fail=", 6)) fail_percent = std::atoi(argv[i] + 6);
  }
  std::printf("tb_prog_tracker: seed %u, %d cycles, %d%% program failures\n", seed, cycles, fail_percent);
  std::mt19937 rng(seed);
  auto chance = [&](int percent) { return static_cast<int>(rng() % 100) < percent; };

  std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  std::unique_ptr<Vtb_tracker_top> top(new Vtb_tracker_top{context.get()});
  Vtb_tracker_top* d = top.get();
  uint64_t cycle = 0;
  int errors = 0;
  auto fail = [&](const char* what, int value) {
    if (errors < 20) std::printf("FAIL cycle %llu: %s (%d)\n", static_cast<unsigned long long>(cycle), what, value);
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
  auto idle_inputs = [&]() {
    d->in_row_pop = 0;
    d->in_alloc_valid = 0;
    d->ap_row_free_valid = 0;
    d->jw_row_free_valid = 0;
    d->jw_sm_new_rd_valid = 0;
    d->grant_valid = 0;
    d->prog_req_ready = 0;
    d->prog_cpl_valid = 0;
    d->cs_pt_retire_take_valid = 0;
    d->jw_pt_retire_pop_valid = 0;
    d->cs_pt_rollback_take_valid = 0;
  };

  // Model state
  std::array<Command, kSlots> slots;
  std::vector<int> row_owner(512, -1);
  std::deque<uint32_t> granted;       // granted, not yet seen on the request port
  std::vector<Program> flash;         // programs at the flash
  std::deque<uint32_t> retire_new;    // failed PPAs not yet taken by the sequencer
  std::deque<uint32_t> retire_taken;  // taken, waiting for their record
  std::deque<int> err_expected;
  std::map<uint32_t, int> ledger;     // PPA to final owner count
  uint32_t next_ppa = 0x100;
  Completion cpl;
  Completion last_pass;  // index holds the cycle in which a duplicate may follow
  int popping = -1, checking = -1, freeing = -1, last_freed = -1;
  uint64_t n_grants = 0, n_passes = 0, n_fails = 0, n_dups = 0, n_done = 0, n_aborts = 0,
           n_rollbacks = 0, n_retired = 0, n_resets = 0, n_jobs = 0;
  uint64_t passed_final = 0, retired_final = 0, rolled_final = 0;
  const int retry_limit = 3;
  const int reset_at = cycles / 4;
  const int drain_at = cycles / 10 * 6;
  const int audit_at = cycles / 100 * 85;
  const int freeze_at = cycles / 100 * 95;
  bool freeze_seen = false;
  bool audited = false;
  int grant_outage = 0;
  int freeze_start = -1;
  uint64_t grants_since_reset = 0;

  auto reset_model = [&]() {
    slots = {};
    std::fill(row_owner.begin(), row_owner.end(), -1);
    granted.clear();
    flash.clear();
    retire_new.clear();
    retire_taken.clear();
    err_expected.clear();
    ledger.clear();
    cpl = Completion();
    popping = checking = freeing = last_freed = -1;
  };

  idle_inputs();
  d->pw_freeze = 0;
  d->cr_retry_limit = retry_limit;
  d->rst_n = 0;
  d->clk = 0;
  d->eval();
  for (int i = 0; i < 3; ++i) {
    if (d->grant_ready || d->prog_cpl_ready || d->pt_job_ready) fail("port ready in reset", 0);
    edge();
  }
  d->rst_n = 1;
  d->eval();

  for (int step = 0; step < cycles; ++step) {
    // Reset in mid-traffic
    if (step == reset_at) {
      std::printf("  cycle %llu: reset in mid-traffic\n", static_cast<unsigned long long>(cycle));
      idle_inputs();
      d->rst_n = 0;
      d->eval();
      edge();
      edge();
      d->rst_n = 1;
      d->eval();
      reset_model();
      grants_since_reset = 0;
      passed_final = rolled_final = retired_final = 0;
      ++n_resets;
      continue;
    }
    const bool draining = step >= drain_at && step < audit_at;

    // Audit the PPA ledger once everything has drained
    if (step == audit_at) {
      for (int s = 0; s < kSlots; ++s) {
        if (slots[s].phase != kUnused) fail("command still open after the drain", s);
      }
      if (!flash.empty() || !granted.empty() || !retire_new.empty() || !retire_taken.empty()) {
        fail("programs or retire entries left after the drain", static_cast<int>(flash.size()));
      }
      for (const auto& entry : ledger) {
        if (entry.second != 1) fail("PPA owned more than once", static_cast<int>(entry.first));
      }
      if (ledger.size() != grants_since_reset) fail("granted PPAs missing from the ledger", static_cast<int>(ledger.size()));
      std::printf("  cycle %llu: ledger of %zu PPAs: %llu committed, %llu rolled back, %llu retired\n",
                  static_cast<unsigned long long>(cycle), ledger.size(),
                  static_cast<unsigned long long>(passed_final), static_cast<unsigned long long>(rolled_final),
                  static_cast<unsigned long long>(retired_final));
      audited = true;
    }
    if (step == freeze_start) {
      std::printf("  cycle %llu: freeze with %zu programs at the flash\n", static_cast<unsigned long long>(cycle),
                  flash.size());
    }
    if (freeze_start < 0 && step >= freeze_at && !flash.empty()) freeze_start = step;
    const bool frozen = freeze_start >= 0;

    // Registered events from the last cycle
    if (freeze_start >= 0 && step >= freeze_start + 3 && (d->pt_rl_done_valid || d->pt_rl_abort_valid || d->pt_err_tag)) {
      fail("slot event after the freeze", 0);
    }
    if (d->pt_err_tag) {
      if (err_expected.empty() || err_expected.front() != static_cast<int>(d->pt_err_tag_value)) {
        fail("unexpected stale-tag report", d->pt_err_tag_value);
      } else {
        err_expected.pop_front();
      }
    }
    if (d->pt_rl_abort_valid) {
      Command& c = slots[d->pt_rl_abort_slot];
      if (!c.abort_due || c.abort_seen) fail("unexpected abort", d->pt_rl_abort_slot);
      c.abort_seen = true;
      ++n_aborts;
    }
    if (d->pt_rl_done_valid) {
      const int s = d->pt_rl_done_slot;
      Command& c = slots[s];
      if (c.phase != kRunning || c.abort_due || c.done_seen || !c.all_passed()) {
        fail("unexpected done", s);
      } else {
        c.done_seen = true;
        c.phase = kChecking;
        ++n_done;
      }
    }
    if (d->sm_jw_new_rd_data_valid && checking >= 0) {
      Command& c = slots[checking];
      for (int lane = 0; lane < kLanes; ++lane) {
        const int offset = c.check_group * kLanes + lane;
        uint32_t expect = kNone;
        if (c.in_range(offset) && c.units[offset].state == kPassed) expect = c.units[offset].ppa;
        if (d->sm_jw_new_rd_data[lane] != expect) fail("shadow row content", offset);
      }
      c.check_waiting = false;
      if (++c.check_group > c.last_group) {
        for (int offset = 0; offset < kUnits; ++offset) {
          if (c.in_range(offset) && c.units[offset].state == kPassed) {
            ledger[c.units[offset].ppa] += 1;
            if (c.rolled_back) ++rolled_final; else ++passed_final;
          }
        }
        c.phase = kFreeing;
        c.free_group = c.first_group;
        checking = -1;
      }
    }

    idle_inputs();
    d->pw_freeze = frozen;

    // Intake: pop rows for a new command
    if (popping < 0 && !draining && !frozen && chance(20)) {
      // Reuse the slot freed last half of the time, to meet its leftovers
      const int start = (last_freed >= 0 && chance(50)) ? last_freed : 0;
      for (int i = 0; i < kSlots; ++i) {
        const int s = (start + i) % kSlots;
        if (slots[s].phase == kUnused) {
          Command c;
          c.phase = kPopping;
          c.count = 1 + rng() % kUnits;
          if (chance(30)) c.count = 1 + rng() % 4;
          const int first = rng() % (kUnits - c.count + 1);
          c.lpn = ((rng() & 0x7FFFF) << 5) | first;
          c.htag = rng();
          c.first_group = first / kLanes;
          c.last_group = (first + c.count - 1) / kLanes;
          c.next_group = c.first_group;
          c.next_offset = first;
          slots[s] = c;
          popping = s;
          break;
        }
      }
    }
    d->eval();
    if (popping >= 0 && slots[popping].phase == kPopping && d->sm_row_avail) {
      Command& c = slots[popping];
      d->in_row_pop = 1;
      const int row = d->sm_row_head;
      if (row_owner[row] >= 0) fail("row handed out while owned", row);
      row_owner[row] = popping;
      c.rows[c.next_group++] = row;
      if (c.next_group > c.last_group) c.phase = kAllocating;
    } else if (popping >= 0 && slots[popping].phase == kAllocating && d->pt_job_ready) {
      Command& c = slots[popping];
      d->in_alloc_valid = 1;
      d->in_alloc_slot = popping;
      d->in_alloc_lpn = c.lpn;
      d->in_alloc_count = c.count;
      d->in_alloc_tag = c.htag;
      for (int word = 0; word < 3; ++word) d->in_alloc_rows[word] = 0;
      for (int group = 0; group < kGroups; ++group) {
        for (int bit = 0; bit < 9; ++bit) {
          const int pos = 9 * group + bit;
          if ((c.rows[group] >> bit) & 1) d->in_alloc_rows[pos / 32] |= 1u << (pos % 32);
        }
      }
      c.phase = kRunning;
      popping = -1;
      ++n_jobs;
    }

    // Journal writer: read back a finished or rolled back command
    if (checking < 0) {
      for (int s = 0; s < kSlots; ++s) {
        if (slots[s].phase == kChecking) {
          checking = s;
          slots[s].check_group = slots[s].first_group;
          slots[s].check_waiting = false;
          break;
        }
      }
    }
    if (checking >= 0 && !slots[checking].check_waiting) {
      Command& c = slots[checking];
      d->jw_sm_new_rd_valid = 1;
      d->jw_sm_new_rd_row = c.rows[c.check_group];
      d->eval();
      if (!d->sm_jw_new_rd_ready) fail("lone new-PPA reader refused", checking);
      c.check_waiting = true;
    }

    // Apply engine or journal writer: free the rows
    if (freeing < 0) {
      for (int s = 0; s < kSlots; ++s) {
        if (slots[s].phase == kFreeing) {
          freeing = s;
          break;
        }
      }
    }
    if (freeing >= 0) {
      Command& c = slots[freeing];
      const int row = c.rows[c.free_group];
      if (c.rolled_back) {
        d->jw_row_free_valid = 1;
        d->jw_row_free_row = row;
      } else {
        d->ap_row_free_valid = 1;
        d->ap_row_free_row = row;
      }
      row_owner[row] = -1;
      if (++c.free_group > c.last_group) {
        c = Command();
        last_freed = freeing;
        freeing = -1;
      }
    }

    // Sequencer: take a rollback
    for (int s = 0; s < kSlots; ++s) {
      const bool offered = (d->pt_rollback_vec >> s) & 1;
      if (!offered) continue;
      Command& c = slots[s];
      if (c.phase != kRunning || !c.abort_due || c.outstanding != 0) {
        fail("rollback offered too early", s);
        continue;
      }
      if (chance(50)) {
        d->cs_pt_rollback_take_valid = 1;
        d->cs_pt_rollback_take_slot = s;
        c.rolled_back = true;
        c.phase = kChecking;
        ++n_rollbacks;
        break;
      }
    }

    // Sequencer and journal writer: retire queue
    const int unjournaled = d->pt_retire_cnt;
    if (unjournaled > static_cast<int>(retire_new.size())) fail("retire queue holds unknown entries", unjournaled);
    if (unjournaled > 0 && chance(10)) {
      const int take = 1 + rng() % unjournaled;
      for (int i = 0; i < take; ++i) {
        const uint32_t got = d->pt_retire_ppas[i];
        if (retire_new.empty() || got != retire_new.front()) {
          fail("retire queue order", i);
        } else {
          retire_taken.push_back(got);
          retire_new.pop_front();
        }
      }
      d->cs_pt_retire_take_valid = 1;
      d->cs_pt_retire_take_cnt = take;
    } else if (!retire_taken.empty() && chance(10)) {
      const int pop = 1 + rng() % retire_taken.size();
      for (int i = 0; i < pop; ++i) {
        ledger[retire_taken.front()] += 1;
        retire_taken.pop_front();
        ++retired_final;
      }
      d->jw_pt_retire_pop_valid = 1;
      d->jw_pt_retire_pop_cnt = pop;
    }

    // Flash back end: grants
    // Starve grants now and then so completions overtake issue
    if (grant_outage > 0) {
      --grant_outage;
    } else if (chance(1)) {
      grant_outage = 20 + rng() % 300;
    }
    const bool grant_offer = grant_outage == 0 && chance(80);
    d->grant_valid = grant_offer;
    d->grant_ppa = next_ppa;

    // Flash back end: request backpressure
    d->prog_req_ready = chance(75);

    // Flash back end: completions, held until taken
    if (!cpl.active && !flash.empty() && chance(frozen ? 80 : 40)) {
      cpl.active = true;
      cpl.duplicate = false;
      cpl.index = rng() % flash.size();
      const Program& p = flash[cpl.index];
      cpl.tag = p.tag;
      cpl.ppa = p.ppa;
      cpl.fail = chance(fail_percent);
    } else if (!cpl.active && !frozen && !draining && last_pass.active && last_pass.index == static_cast<int>(cycle) &&
               chance(25)) {
      // Duplicate right behind the original, inside the lookup latency
      cpl = last_pass;
      cpl.duplicate = true;
    } else if (!cpl.active && !frozen && !draining && chance(1)) {
      // Duplicate of a passed program whose rows are still held
      for (int tries = 0; tries < 4 && !cpl.active; ++tries) {
        const int s = rng() % kSlots;
        const Command& c = slots[s];
        if (c.phase != kRunning) continue;
        const int offset = (c.lpn & 31) + rng() % c.count;
        if (c.units[offset].state != kPassed) continue;
        cpl.active = true;
        cpl.duplicate = true;
        cpl.slot = s;
        cpl.tag = c.rows[offset / kLanes] * kLanes + offset % kLanes;
        cpl.ppa = c.units[offset].ppa;
        cpl.fail = false;
      }
    }
    if (cpl.active && cpl.duplicate && slots[cpl.slot].phase != kRunning) cpl.active = false;
    if (cpl.active) {
      d->prog_cpl_valid = 1;
      d->prog_cpl_tag = cpl.tag;
      d->prog_cpl_ppa = cpl.ppa;
      d->prog_cpl_status = cpl.fail;
    }

    // Resolve handshakes
    d->eval();
    if (frozen && d->grant_ready) fail("grant taken after the freeze", 0);
    if (frozen && cpl.active && !d->prog_cpl_ready) fail("completion refused after the freeze", 0);

    if (d->grant_valid && d->grant_ready) {
      granted.push_back(next_ppa++);
      ++n_grants;
      ++grants_since_reset;
    }

    if (d->prog_req_valid && d->prog_req_ready) {
      const uint32_t ppa = d->prog_req_ppa;
      const int tag = d->prog_req_tag;
      const int row = tag / kLanes;
      const int s = row_owner[row];
      if (granted.empty() || granted.front() != ppa) {
        fail("request PPA is not the next grant", ppa);
      } else {
        granted.pop_front();
      }
      if (s < 0 || slots[s].phase != kRunning) {
        fail("request for a row without a running command", row);
      } else {
        Command& c = slots[s];
        const int offset = c.offset_of(row, tag % kLanes);
        if (offset < 0 || !c.in_range(offset)) fail("request tag outside the command", tag);
        else {
          Unit& u = c.units[offset];
          if (d->prog_req_offset != offset) fail("request offset", d->prog_req_offset);
          if (d->prog_req_lpn != ((c.lpn & ~31u) | offset)) fail("request LPN", offset);
          if (d->prog_req_htag != c.htag) fail("request host tag", offset);
          if (u.state == kIdle) {
            if (offset != c.next_offset) fail("new program out of MU order", offset);
            c.next_offset = offset + 1;
          } else if (u.state != kFailed) {
            fail("program issued for a live entry", offset);
          }
          u.state = kOut;
          u.ppa = ppa;
          c.outstanding += 1;
          flash.push_back({s, offset, tag, ppa});
        }
      }
    }

    if (cpl.active && d->prog_cpl_ready) {
      if (frozen) {
        freeze_seen = true;
        if (!cpl.duplicate) flash.erase(flash.begin() + cpl.index);
      } else if (cpl.duplicate) {
        err_expected.push_back(cpl.tag);
        ++n_dups;
      } else {
        const Program p = flash[cpl.index];
        flash.erase(flash.begin() + cpl.index);
        Command& c = slots[p.slot];
        Unit& u = c.units[p.offset];
        c.outstanding -= 1;
        if (cpl.fail) {
          u.state = kFailed;
          retire_new.push_back(p.ppa);
          c.fails += 1;
          if (c.fails > retry_limit) c.abort_due = true;
          ++n_fails;
        } else {
          u.state = kPassed;
          ++n_passes;
          last_pass = {true, true, p.tag, p.ppa, false, static_cast<int>(cycle) + 1, p.slot};
        }
      }
      cpl.active = false;
    }

    edge();
    if (step % 10000 == 0) {
      std::printf("  cycle %llu: %llu jobs, %llu grants, %llu passes, %llu fails, %llu done, %llu aborts, %d errors\n",
                  static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(n_jobs),
                  static_cast<unsigned long long>(n_grants), static_cast<unsigned long long>(n_passes),
                  static_cast<unsigned long long>(n_fails), static_cast<unsigned long long>(n_done),
                  static_cast<unsigned long long>(n_aborts), errors);
    }
  }

  // Nothing may be left over before the freeze
  for (int i = 0; i < 4; ++i) {
    idle_inputs();
    edge();
  }
  if (!err_expected.empty()) fail("stale-tag reports missing", static_cast<int>(err_expected.size()));
  std::printf("tb_prog_tracker: %llu jobs, %llu grants, %llu passes, %llu fails, %llu duplicates, %llu done, "
              "%llu aborts, %llu rollbacks, %llu resets\n",
              static_cast<unsigned long long>(n_jobs), static_cast<unsigned long long>(n_grants),
              static_cast<unsigned long long>(n_passes), static_cast<unsigned long long>(n_fails),
              static_cast<unsigned long long>(n_dups), static_cast<unsigned long long>(n_done),
              static_cast<unsigned long long>(n_aborts), static_cast<unsigned long long>(n_rollbacks),
              static_cast<unsigned long long>(n_resets));
  if (n_done == 0 || n_fails == 0 || n_dups == 0 || n_aborts == 0 || n_rollbacks == 0 || !freeze_seen ||
      !audited || n_resets == 0) {
    fail("stimulus did not reach every feature", 0);
  }
  d->final();
  std::printf("tb_prog_tracker: %s (%d errors)\n", errors ? "FAILED" : "PASSED", errors);
  return errors ? 1 : 0;
}
