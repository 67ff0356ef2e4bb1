// Shadow map unit test

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vbza_shadow_map.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 4;
constexpr int kSlots = 64;
constexpr int kGroups = 8;
constexpr uint32_t kNone = 0xFFFFFFFFu;

enum EntryState { kFree = 0, kProgramming = 1, kProgrammed = 2, kFailed = 3 };

// Expected behaviour of the shadow map, kept from the port descriptions only
struct Model {
  int rows;
  int next_fresh = 0;                 // rows handed out from the counter so far
  std::set<int> free_rows;            // rows back on the free list
  std::set<int> allocated;            // rows handed out and not freed
  std::vector<std::array<int, kLanes>> state;
  std::vector<std::array<uint32_t, kLanes>> new_ppa;
  std::vector<std::array<uint32_t, kLanes>> old_ppa;
  std::vector<bool> old_known;
  std::vector<std::array<uint16_t, kGroups>> slot_rows;
  std::vector<bool> slot_known;

  explicit Model(int row_count) : rows(row_count) { reset(); }

  void reset() {
    next_fresh = 0;
    free_rows.clear();
    allocated.clear();
    state.assign(rows, {kFree, kFree, kFree, kFree});
    new_ppa.assign(rows, {0, 0, 0, 0});
    old_ppa.assign(rows, {0, 0, 0, 0});
    old_known.assign(rows, false);
    slot_rows.assign(kSlots, {});
    slot_known.assign(kSlots, false);
  }

  int free_count() const { return (rows - next_fresh) + static_cast<int>(free_rows.size()); }

  std::array<uint32_t, kLanes> new_row(int row) const {
    std::array<uint32_t, kLanes> out{};
    for (int lane = 0; lane < kLanes; ++lane) {
      const int s = state[row][lane];
      out[lane] = (s == kProgramming || s == kProgrammed) ? new_ppa[row][lane] : kNone;
    }
    return out;
  }
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbza_shadow_map> dut;
  uint64_t cycle = 0;
  int errors = 0;

  explicit Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vbza_shadow_map{context.get()});
    dut->clk = 0;
  }

  void settle() { dut->eval(); }

  void edge() {
    dut->clk = 1;
    dut->eval();
    context->timeInc(1);
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    ++cycle;
  }

  void fail(const char* what) {
    if (errors < 20) std::printf("FAIL cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what);
    ++errors;
  }
};

void clear_inputs(Vbza_shadow_map* d) {
  d->in_row_pop = 0;
  d->ap_row_free_valid = 0;
  d->jw_row_free_valid = 0;
  d->in_alloc_valid = 0;
  d->jw_sm_rows_rd_valid = 0;
  d->ap_sm_rows_rd_valid = 0;
  d->pt_sm_new_wr_valid = 0;
  d->jw_sm_new_rd_valid = 0;
  d->ap_sm_new_rd_valid = 0;
  d->rd_sm_old_wr_valid = 0;
  d->ap_sm_old_rd_valid = 0;
  d->pt_sm_lookup_valid = 0;
  d->pt_sm_cpl_valid = 0;
}

void put_row(VlWide<4>& bus, const std::array<uint32_t, kLanes>& row) {
  for (int lane = 0; lane < kLanes; ++lane) bus[lane] = row[lane];
}

std::array<uint32_t, kLanes> get_row(const VlWide<4>& bus) {
  return {bus[0], bus[1], bus[2], bus[3]};
}

uint64_t get_rows_word(const VlWide<3>& bus, int group) {
  const int lsb = 9 * group;
  const uint64_t low = static_cast<uint64_t>(bus[0]) | (static_cast<uint64_t>(bus[1]) << 32);
  if (lsb + 9 <= 64) return (low >> lsb) & 0x1FF;
  if (lsb >= 64) return (bus[2] >> (lsb - 64)) & 0x1FF;
  return ((low >> lsb) | (static_cast<uint64_t>(bus[2]) << (64 - lsb))) & 0x1FF;
}

void put_rows_word(VlWide<3>& bus, const std::array<uint16_t, kGroups>& rows) {
  bus[0] = bus[1] = bus[2] = 0;
  for (int group = 0; group < kGroups; ++group) {
    for (int bit = 0; bit < 9; ++bit) {
      const int pos = 9 * group + bit;
      if ((rows[group] >> bit) & 1) bus[pos / 32] |= 1u << (pos % 32);
    }
  }
}

// A read issued in one cycle and checked in the next
struct PendingRow {
  bool valid = false;
  std::array<uint32_t, kLanes> data{};
};

struct PendingSlot {
  bool valid = false;
  bool known = false;
  std::array<uint16_t, kGroups> rows{};
};

struct Pending {
  bool lookup = false;
  int lookup_state = 0;
  PendingRow jw_new;
  PendingRow ap_new;
  PendingRow ap_old;
  bool ap_old_known = false;
  PendingSlot jw_rows;
  PendingSlot ap_rows;
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int cycles = 200000;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoul(argv[i] + 6, nullptr, 0);
    if (!std::strncmp(argv[i], "+cycles=", 8)) cycles = std::atoi(argv[i] + 8);
  }
  std::printf("tb_shadow_map: seed %u, %d cycles\n", seed, cycles);
  std::mt19937 rng(seed);
  auto chance = [&](int percent) { return static_cast<int>(rng() % 100) < percent; };

  Bench bench(argc, argv);
  Vbza_shadow_map* d = bench.dut.get();
  const int rows = 512;
  Model model(rows);

  // Reset with inputs idle
  clear_inputs(d);
  d->rst_n = 0;
  bench.settle();
  for (int i = 0; i < 3; ++i) {
    if (d->sm_jw_new_rd_ready || d->sm_ap_new_rd_ready) bench.fail("read port ready in reset");
    bench.edge();
  }
  d->rst_n = 1;
  bench.settle();

  Pending pending;
  std::deque<std::pair<int, int>> recent_frees;    // (row, cycle) still settling
  std::deque<int> expected_dfree;
  int jw_row = -1, ap_row = -1;                      // held new-PPA read requests
  int last_winner = -1;                              // 0 journal writer, 1 apply
  uint64_t pops = 0, frees = 0, dfrees = 0, lookups = 0, reads = 0, resets = 0;
  int reset_at = cycles / 2;
  bool first_after_reset = false;
  uint32_t next_ppa = 0x1000;

  for (int step = 0; step < cycles; ++step) {
    // Check last cycle's reads
    if (pending.lookup && d->sm_pt_lookup_state != pending.lookup_state) {
      bench.fail("lookup state mismatch");
    }
    if (pending.jw_new.valid != static_cast<bool>(d->sm_jw_new_rd_data_valid)) {
      bench.fail("journal new-PPA data valid mismatch");
    } else if (pending.jw_new.valid && get_row(d->sm_jw_new_rd_data) != pending.jw_new.data) {
      bench.fail("journal new-PPA data mismatch");
    }
    if (pending.ap_new.valid != static_cast<bool>(d->sm_ap_new_rd_data_valid)) {
      bench.fail("apply new-PPA data valid mismatch");
    } else if (pending.ap_new.valid && get_row(d->sm_ap_new_rd_data) != pending.ap_new.data) {
      bench.fail("apply new-PPA data mismatch");
    }
    if (pending.ap_old.valid != static_cast<bool>(d->sm_ap_old_rd_data_valid)) {
      bench.fail("old-PPA data valid mismatch");
    } else if (pending.ap_old.valid && pending.ap_old_known &&
               get_row(d->sm_ap_old_rd_data) != pending.ap_old.data) {
      bench.fail("old-PPA data mismatch");
    }
    for (PendingSlot* slot_read : {&pending.jw_rows, &pending.ap_rows}) {
      if (!slot_read->valid || !slot_read->known) continue;
      const VlWide<3>& bus = (slot_read == &pending.jw_rows) ? d->sm_jw_rows : d->sm_ap_rows;
      for (int group = 0; group < kGroups; ++group) {
        if (get_rows_word(bus, group) != slot_read->rows[group]) bench.fail("slot row table mismatch");
      }
    }
    if (d->sm_err_dfree) {
      if (expected_dfree.empty() || static_cast<int>(d->sm_err_dfree_row) != expected_dfree.front()) {
        bench.fail("unexpected double-free report");
      } else {
        expected_dfree.pop_front();
      }
    }
    pending = Pending();

    // Rows freed two cycles ago are settled
    while (!recent_frees.empty() && bench.cycle >= static_cast<uint64_t>(recent_frees.front().second) + 2) {
      model.free_rows.insert(recent_frees.front().first);
      recent_frees.pop_front();
    }
    if (recent_frees.empty() && expected_dfree.empty() &&
        static_cast<int>(d->sm_rows_free) != model.free_count()) {
      bench.fail("free row count mismatch");
    }

    // Reset in mid-traffic
    if (step == reset_at) {
      std::printf("  cycle %llu: reset in mid-traffic\n", static_cast<unsigned long long>(bench.cycle));
      clear_inputs(d);
      d->rst_n = 0;
      bench.settle();
      bench.edge();
      bench.edge();
      d->rst_n = 1;
      model.reset();
      recent_frees.clear();
      expected_dfree.clear();
      jw_row = ap_row = -1;
      last_winner = -1;
      ++resets;
      first_after_reset = true;
      bench.settle();
      continue;
    }

    clear_inputs(d);
    std::vector<int> live(model.allocated.begin(), model.allocated.end());
    auto pick_live = [&]() { return live[rng() % live.size()]; };
    std::set<int> touched;  // rows written this cycle by the state writers

    // Pop a row
    bench.settle();
    const bool avail = d->sm_row_avail;
    const bool expect_avail = model.free_count() > 0 && (model.next_fresh < rows || !model.free_rows.empty());
    if (avail && !expect_avail) bench.fail("row available with an empty model free list");
    if (!avail && expect_avail) bench.fail("no row available although the model has one");
    int popped = -1;
    if (avail && model.allocated.size() < static_cast<size_t>(rows - 8) && (first_after_reset || chance(30))) {
      d->in_row_pop = 1;
      popped = d->sm_row_head;
      if (model.next_fresh < rows) {
        if (popped != model.next_fresh) bench.fail("fresh rows out of order");
        ++model.next_fresh;
      } else if (!model.free_rows.erase(popped)) {
        bench.fail("popped a row that is not free");
      }
      if (model.allocated.count(popped)) bench.fail("row handed out twice");
      ++pops;
    }

    // Free rows
    const bool settling_full = !recent_frees.empty() && recent_frees.size() > 4;
    if (!live.empty() && !settling_full && chance(12)) {
      const int row = pick_live();
      d->ap_row_free_valid = 1;
      d->ap_row_free_row = row;
      model.allocated.erase(row);
      for (int lane = 0; lane < kLanes; ++lane) model.state[row][lane] = kFree;
      recent_frees.emplace_back(row, bench.cycle);
      touched.insert(row);
      ++frees;
    }
    live.assign(model.allocated.begin(), model.allocated.end());
    if (!live.empty() && chance(8)) {
      const int row = pick_live();
      if (!touched.count(row)) {
        d->jw_row_free_valid = 1;
        d->jw_row_free_row = row;
        model.allocated.erase(row);
        for (int lane = 0; lane < kLanes; ++lane) model.state[row][lane] = kFree;
        recent_frees.emplace_back(row, bench.cycle);
        touched.insert(row);
        ++frees;
      }
    } else if (!model.free_rows.empty() && chance(2)) {
      // Double free of a settled free row
      auto it = model.free_rows.begin();
      std::advance(it, rng() % model.free_rows.size());
      d->jw_row_free_valid = 1;
      d->jw_row_free_row = *it;
      expected_dfree.push_back(*it);
      ++dfrees;
    }
    live.assign(model.allocated.begin(), model.allocated.end());

    // Sample what reads see before this cycle's writes
    Model before = model;

    // Write a new PPA and complete another entry
    if (!live.empty() && chance(50)) {
      const int row = pick_live();
      const int lane = rng() % kLanes;
      const int s = model.state[row][lane];
      if (s == kFree || s == kFailed) {
        d->pt_sm_new_wr_valid = 1;
        d->pt_sm_new_wr_row = row;
        d->pt_sm_new_wr_lane = lane;
        d->pt_sm_new_wr_ppa = next_ppa;
        model.new_ppa[row][lane] = next_ppa++;
        model.state[row][lane] = kProgramming;
        touched.insert(row * kLanes + lane + 100000);
      }
    }
    if (!live.empty() && chance(40)) {
      const int row = pick_live();
      const int lane = rng() % kLanes;
      if (before.state[row][lane] == kProgramming && !touched.count(row * kLanes + lane + 100000)) {
        const bool pass = chance(80);
        d->pt_sm_cpl_valid = 1;
        d->pt_sm_cpl_tag = row * kLanes + lane;
        d->pt_sm_cpl_pass = pass;
        model.state[row][lane] = pass ? kProgrammed : kFailed;
      }
    }

    // Look up any entry
    int lookup_tag = rng() % (rows * kLanes);
    for (const auto& settling : recent_frees) {
      if (settling.first == lookup_tag / kLanes) lookup_tag = -1;
    }
    if (lookup_tag >= 0 && chance(50)) {
      const int tag = lookup_tag;
      d->pt_sm_lookup_valid = 1;
      d->pt_sm_lookup_tag = tag;
      pending.lookup = true;
      pending.lookup_state = before.state[tag / kLanes][tag % kLanes];
      ++lookups;
    }

    // Request new-PPA reads, holding each until accepted
    if (first_after_reset) {
      d->pt_sm_lookup_valid = 1;
      d->pt_sm_lookup_tag = 0;
      pending.lookup = true;
      pending.lookup_state = kFree;
      first_after_reset = false;
    }
    if (jw_row < 0 && !live.empty() && chance(30)) jw_row = pick_live();
    if (ap_row < 0 && !live.empty() && chance(30)) ap_row = pick_live();
    if (jw_row >= 0 && !model.allocated.count(jw_row)) jw_row = -1;
    if (ap_row >= 0 && !model.allocated.count(ap_row)) ap_row = -1;
    d->jw_sm_new_rd_valid = jw_row >= 0;
    d->jw_sm_new_rd_row = jw_row < 0 ? 0 : jw_row;
    d->ap_sm_new_rd_valid = ap_row >= 0;
    d->ap_sm_new_rd_row = ap_row < 0 ? 0 : ap_row;

    // Old-PPA traffic
    if (!live.empty() && chance(20)) {
      const int row = pick_live();
      std::array<uint32_t, kLanes> data{};
      for (auto& word : data) word = rng();
      d->rd_sm_old_wr_valid = 1;
      d->rd_sm_old_wr_row = row;
      put_row(d->rd_sm_old_wr_data, data);
      model.old_ppa[row] = data;
      model.old_known[row] = true;
    }
    if (!live.empty() && chance(20)) {
      const int row = pick_live();
      d->ap_sm_old_rd_valid = 1;
      d->ap_sm_old_rd_row = row;
      pending.ap_old.valid = true;
      pending.ap_old.data = before.old_ppa[row];
      pending.ap_old_known = before.old_known[row];
    }

    // Slot row table traffic
    if (chance(10)) {
      const int slot = rng() % kSlots;
      std::array<uint16_t, kGroups> list{};
      for (auto& row : list) row = rng() % rows;
      d->in_alloc_valid = 1;
      d->in_alloc_slot = slot;
      put_rows_word(d->in_alloc_rows, list);
      model.slot_rows[slot] = list;
      model.slot_known[slot] = true;
    }
    if (chance(20)) {
      const int slot = rng() % kSlots;
      d->jw_sm_rows_rd_valid = 1;
      d->jw_sm_rows_rd_slot = slot;
      pending.jw_rows = {true, before.slot_known[slot], before.slot_rows[slot]};
    }
    if (chance(20)) {
      const int slot = rng() % kSlots;
      d->ap_sm_rows_rd_valid = 1;
      d->ap_sm_rows_rd_slot = slot;
      pending.ap_rows = {true, before.slot_known[slot], before.slot_rows[slot]};
    }

    // Resolve the new-PPA arbitration
    bench.settle();
    const bool jw_take = d->jw_sm_new_rd_valid && d->sm_jw_new_rd_ready;
    const bool ap_take = d->ap_sm_new_rd_valid && d->sm_ap_new_rd_ready;
    if (jw_take && ap_take) bench.fail("both new-PPA readers accepted");
    if (d->jw_sm_new_rd_valid && d->ap_sm_new_rd_valid) {
      if (!jw_take && !ap_take) bench.fail("neither new-PPA reader accepted");
      const int winner = jw_take ? 0 : 1;
      if (last_winner >= 0 && winner == last_winner) bench.fail("new-PPA arbitration not round robin");
    } else if ((d->jw_sm_new_rd_valid && !jw_take) || (d->ap_sm_new_rd_valid && !ap_take)) {
      bench.fail("lone new-PPA reader refused");
    }
    if (jw_take) {
      pending.jw_new = {true, before.new_row(jw_row)};
      last_winner = 0;
      jw_row = -1;
      ++reads;
    }
    if (ap_take) {
      pending.ap_new = {true, before.new_row(ap_row)};
      last_winner = 1;
      ap_row = -1;
      ++reads;
    }
    if (popped >= 0) model.allocated.insert(popped);

    bench.edge();
    if (step % 50000 == 0) {
      std::printf("  cycle %llu: %llu pops, %llu frees, %llu reads, %d errors\n",
                  static_cast<unsigned long long>(bench.cycle), static_cast<unsigned long long>(pops),
                  static_cast<unsigned long long>(frees), static_cast<unsigned long long>(reads),
                  bench.errors);
    }
  }

  // Every double free must have been reported
  for (int i = 0; i < 4; ++i) {
    clear_inputs(d);
    bench.settle();
    if (d->sm_err_dfree) {
      if (!expected_dfree.empty() && static_cast<int>(d->sm_err_dfree_row) == expected_dfree.front()) {
        expected_dfree.pop_front();
      } else {
        bench.fail("unexpected double-free report at the end");
      }
    }
    bench.edge();
  }
  if (!expected_dfree.empty()) bench.fail("double free not reported");

  // Every row comes back exactly once
  // Free every live row, then drain the list and expect each row once.
  clear_inputs(d);
  for (int row : std::vector<int>(model.allocated.begin(), model.allocated.end())) {
    d->ap_row_free_valid = 1;
    d->ap_row_free_row = row;
    bench.edge();
  }
  clear_inputs(d);
  for (int i = 0; i < 4; ++i) bench.edge();
  bench.settle();
  if (d->sm_rows_free != static_cast<unsigned>(rows)) bench.fail("not every row is free after draining");
  std::set<int> drained;
  while (true) {
    bench.settle();
    if (!d->sm_row_avail) break;
    const int row = d->sm_row_head;
    if (!drained.insert(row).second) bench.fail("row listed twice");
    d->in_row_pop = 1;
    bench.edge();
    if (drained.size() > static_cast<size_t>(rows)) break;
  }
  if (drained.size() != static_cast<size_t>(rows)) bench.fail("free list lost rows");

  d->final();
  std::printf("tb_shadow_map: %llu pops, %llu frees, %llu double frees, %llu lookups, %llu reads, %llu resets\n",
              static_cast<unsigned long long>(pops), static_cast<unsigned long long>(frees),
              static_cast<unsigned long long>(dfrees), static_cast<unsigned long long>(lookups),
              static_cast<unsigned long long>(reads), static_cast<unsigned long long>(resets));
  if (pops == 0 || frees == 0 || dfrees == 0 || lookups == 0 || reads == 0 || resets == 0) {
    bench.fail("stimulus did not reach every feature");
  }
  std::printf("tb_shadow_map: %s (%d errors)\n", bench.errors ? "FAILED" : "PASSED", bench.errors);
  return bench.errors ? 1 : 0;
}
