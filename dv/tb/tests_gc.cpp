// GC race and program failure tests

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "tests_more.h"

namespace bza {
namespace more {

// Helpers shared with the register and review tests

const Command* find_command(const Env& env, uint16_t tag) {
  const auto& commands = env.model->commands();
  for (auto it = commands.rbegin(); it != commands.rend(); ++it)
    if ((*it)->desc.tag == tag) return it->get();
  return nullptr;
}

void start(Env& env, size_t chunk_count, bool enable_intake) {
  env.power_up();
  env.pick_chunks(chunk_count);
  env.init_table();
  env.bring_up(enable_intake);
}

void fixed_timing(Env& env, int program_latency) {
  env.dram.backpressure = 0;
  env.flash.latency_min = program_latency;
  env.flash.latency_max = program_latency;
  env.flash.req_backpressure = 0;
  env.flash.grant_gap = 0;
  env.host.cpl_backpressure = 0;
  env.host.rel_backpressure = 0;
  env.host.gc_rsp_backpressure = 0;
}

// Releases of different records may interleave, so the model matches each
// release anywhere in its queue and Monitor checks the order inside a record
void relax_release_order(Env& env) {
  env.strict_release_order = false;
  env.model->strict_release_order = false;
}

void ensure_mapped(Env& env, uint32_t lpn) {
  if (env.model->initial(lpn) != kPpaNone) return;
  uint32_t ppa = env.next_old_ppa++;
  env.dram.write_word(env.l2p_base + 4ull * lpn, ppa);
  env.model->set_initial(lpn, ppa);
}

uint32_t read_counter(Env& env, uint16_t addr) { return env.apb_read(addr); }

void expect_register(Env& env, const char* name, uint16_t addr, uint32_t expected) {
  uint32_t seen = env.apb_read(addr);
  if (seen != expected)
    env.report.fail("%s reads 0x%08x (%u), expected 0x%08x (%u)", name, seen, seen, expected, expected);
}

void check_model_counters(Env& env) {
  const RefModel& model = *env.model;
  expect_register(env, "CNT_GC_LANDED", BZA_REG_CNT_GC_LANDED, (uint32_t)model.counter_gc_landed);
  expect_register(env, "CNT_GC_DROPPED", BZA_REG_CNT_GC_DROPPED, (uint32_t)model.counter_gc_dropped);
  expect_register(env, "CNT_PROG_FAILS", BZA_REG_CNT_PROG_FAILS, (uint32_t)model.counter_prog_fails);
  expect_register(env, "CNT_RETIRED", BZA_REG_CNT_RETIRED, (uint32_t)model.counter_retired);
  expect_register(env, "CNT_ABORTS", BZA_REG_CNT_ABORTS, (uint32_t)model.counter_aborts);
  expect_register(env, "CNT_ROLLED_BACK", BZA_REG_CNT_ROLLED_BACK, (uint32_t)model.counter_rolled_back);
}

// Port events, collected once a cycle

struct ReleaseEvent {
  uint32_t ppa;
  uint32_t reason;
  uint64_t seq;
  uint64_t cycle;
};

struct GcEvent {
  GcReq req;
  uint64_t accept = 0;
  uint64_t answer = 0;
  uint32_t result = 3;
};

struct ProgEvent {
  uint64_t cycle;
  uint16_t tag;
  uint16_t htag;
  uint32_t ppa;
  uint32_t lpn;
  bool fail;
  bool stray;
};

class Monitor {
 public:
  explicit Monitor(Env& env) : env_(env), seen_(env.cycle) {}

  std::vector<ReleaseEvent> releases;
  std::vector<GcEvent> gcs;
  std::vector<ProgEvent> requests;
  std::vector<ProgEvent> completions;
  std::vector<std::pair<uint64_t, CplBeat>> cpls;
  std::set<uint16_t> outstanding;
  std::function<void()> each_cycle;

  void collect() {
    if (env_.cycle == seen_ || env_.in_reset()) return;
    seen_ = env_.cycle;
    uint64_t at = env_.cycle - 1;
    Host& host = env_.host;
    Flash& flash = env_.flash;
    if (host.gc_req_fire) {
      GcEvent event;
      event.req = host.gc_req;
      event.accept = at;
      open_gc_[host.gc_req.tag] = gcs.size();
      gcs.push_back(event);
    }
    if (host.gc_rsp_fire) {
      auto it = open_gc_.find(host.gc_rsp_tag);
      if (it != open_gc_.end()) {
        gcs[it->second].answer = at;
        gcs[it->second].result = host.gc_rsp_result;
        open_gc_.erase(it);
      }
    }
    if (host.rel_fire) releases.push_back(ReleaseEvent{host.rel_ppa, host.rel_reason, host.rel_seq, at});
    if (host.cpl_fire) cpls.push_back({at, host.cpl});
    if (flash.req_fire) {
      const ProgRequest& r = flash.request;
      requests.push_back(ProgEvent{at, r.tag, r.htag, r.ppa, r.lpn, false, false});
      outstanding.insert(r.tag);
    }
    if (flash.cpl_fire) {
      completions.push_back(ProgEvent{at, flash.cpl_tag, 0, flash.cpl_ppa, 0, flash.cpl_fail, flash.cpl_stray});
      if (!flash.cpl_stray) outstanding.erase(flash.cpl_tag);
    }
    if (each_cycle) each_cycle();
  }

  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
    return env_.run_until(
        [&] {
          collect();
          return done();
        },
        timeout, what);
  }

  void run(uint64_t cycles) {
    uint64_t end = env_.cycle + cycles;
    run_until([&] { return env_.cycle >= end; }, cycles + 1, "a fixed run");
  }

  bool drain(uint64_t timeout) {
    return run_until(
        [&] {
          return env_.host.queued() == 0 && env_.model->drained() && env_.dram.idle() &&
                 env_.flash.outstanding() == 0;
        },
        timeout, "the block to drain");
  }

 private:
  Env& env_;
  uint64_t seen_;
  std::map<uint8_t, size_t> open_gc_;
};

// Durable records read back from the ring
std::vector<RecordView> read_records(const Env& env) {
  std::vector<RecordView> records;
  for (const Env::RecordInfo& info : env.record_log) {
    RecordView view;
    view.seq = info.seq;
    view.offset = info.offset;
    view.durable_cycle = info.durable_cycle;
    for (uint32_t i = 0; i < info.length; i++)
      view.beats.push_back(env.dram.read_beat(env.jnl_base + 16ull * ((info.offset + i) % kRingBeats)));
    view.type = (view.beats[0].w[0] >> 8) & 3;
    records.push_back(view);
  }
  return records;
}

Table initial_table(const Env& env) {
  Table table;
  for (uint32_t chunk : env.chunks)
    for (uint32_t mu = 0; mu < kChunkMus; mu++) {
      uint32_t lpn = (chunk << 5) | mu;
      table[lpn] = env.model->initial(lpn);
    }
  return table;
}

// Apply the records before end_seq to a table copy, as firmware does for an
// incremental checkpoint, and list the releases each record must make
void fold_records(const std::vector<RecordView>& records, uint64_t end_seq, Table* table,
                  std::map<uint64_t, ReleaseList>* releases) {
  for (const RecordView& record : records) {
    if (record.seq >= end_seq) break;
    const Beat& header = record.beats[0];
    uint32_t aux = header.w[1];
    ReleaseList list;
    if (record.type == kRecCommit) {
      uint32_t count = (header.w[0] >> 24) & 0x3F;
      uint32_t offset = aux & 31;
      for (uint32_t i = 0; i < count; i++) {
        uint32_t mu = offset + i;
        uint32_t group = (mu >> 2) - (offset >> 2);
        uint32_t lpn = aux + i;
        uint32_t old = table->count(lpn) ? (*table)[lpn] : kPpaNone;
        if (old != kPpaNone) list.push_back({old, kRelOverwritten});
        (*table)[lpn] = record.beats[1 + group].w[mu & 3];
      }
    } else if (record.type == kRecGc) {
      uint32_t src = record.beats[1].w[0], dst = record.beats[1].w[1];
      uint32_t old = table->count(aux) ? (*table)[aux] : kPpaNone;
      if (old == src) {
        list.push_back({src, kRelGcSource});
        (*table)[aux] = dst;
      } else {
        list.push_back({dst, kRelGcDropped});
      }
    } else if (record.type == kRecRelease) {
      uint32_t sections[3] = {aux & 0xF, (aux >> 4) & 0xFFF, (aux >> 16) & 0xF};
      static const uint32_t reasons[3] = {kRelRetired, kRelRolledBack, kRelGcDropped};
      uint32_t index = 1;
      for (int section = 0; section < 3; section++)
        for (uint32_t beat = 0; beat < sections[section] && index < record.beats.size(); beat++, index++)
          for (uint32_t lane = 0; lane < 4; lane++)
            if (record.beats[index].w[lane] != kPpaNone)
              list.push_back({record.beats[index].w[lane], reasons[section]});
    }
    if (releases) (*releases)[record.seq] = list;
  }
}

// Compare the releases seen at the port, record by record and in order
void check_release_order(Env& env, const Monitor& monitor) {
  Table table = initial_table(env);
  std::map<uint64_t, ReleaseList> expected;
  fold_records(read_records(env), UINT64_MAX, &table, &expected);
  std::map<uint64_t, ReleaseList> seen;
  for (const ReleaseEvent& event : monitor.releases) seen[event.seq].push_back({event.ppa, event.reason});
  size_t total = 0;
  for (const auto& entry : expected) {
    total += entry.second.size();
    const ReleaseList& got = seen[entry.first];
    if (got == entry.second) continue;
    size_t at = 0;
    while (at < got.size() && at < entry.second.size() && got[at] == entry.second[at]) at++;
    env.report.fail("record seq 0x%" PRIx64 " released %zu PPAs, expected %zu; first difference at release %zu: "
                    "seen 0x%08x reason %u, expected 0x%08x reason %u",
                    entry.first, got.size(), entry.second.size(), at, at < got.size() ? got[at].first : 0,
                    at < got.size() ? got[at].second : 9, at < entry.second.size() ? entry.second[at].first : 0,
                    at < entry.second.size() ? entry.second[at].second : 9);
    return;
  }
  if (total != monitor.releases.size())
    env.report.fail("%zu releases seen at the port, the journal names %zu", monitor.releases.size(), total);
}

void finish_monitored(Env& env, Monitor& monitor, uint64_t timeout) {
  if (!monitor.drain(timeout)) return;
  env.final_checks();
  check_release_order(env, monitor);
}

std::map<uint32_t, const RecordView*> gc_records_by_destination(const std::vector<RecordView>& records) {
  std::map<uint32_t, const RecordView*> by_dst;
  for (const RecordView& record : records)
    if (record.type == kRecGc) by_dst[record.beats[1].w[1]] = &record;
  return by_dst;
}

}  // namespace more

namespace {

using namespace more;

// GC remap of an LPN that a pending write has prefetched, swept over the
// write's phases from before its prefetch to its L2P apply

void test_gc_vs_prefetch(Env& env) {
  enum Kind { kStatic, kAtDurable, kAtApply };
  struct Case {
    Kind kind;
    int64_t delay;
    uint32_t chunk;
    uint16_t tag;
    uint32_t lpn;
    GcReq req;
    bool pushed = false;
  };
  const int static_cases = 150, fine_cases = 48, durable_cases = 24, apply_cases = 30;
  const int total = static_cases + fine_cases + durable_cases + apply_cases;
  start(env, total, true);
  fixed_timing(env, 300);
  relax_release_order(env);
  Monitor monitor(env);

  // Jitter the AXI timing on even seeds
  if (env.report.seed % 2 == 0) env.dram.backpressure = 0.1;

  std::vector<Case> cases;
  uint64_t base = env.cycle + 400;
  for (int i = 0; i < total; i++) {
    Case c;
    if (i < static_cases) {
      c.kind = kStatic;
      c.delay = -320 + 6 * i;
    } else if (i < static_cases + fine_cases) {
      c.kind = kStatic;
      c.delay = -24 + (i - static_cases);
    } else if (i < static_cases + fine_cases + durable_cases) {
      c.kind = kAtDurable;
      c.delay = (i - static_cases - fine_cases) % 8;
    } else {
      c.kind = kAtApply;
      c.delay = 3 * (i - static_cases - fine_cases - durable_cases);
    }
    c.chunk = env.chunks[i];
    c.lpn = (c.chunk << 5) | ((i & 1) ? 9 : 2);
    ensure_mapped(env, c.lpn);
    Desc write = env.range_desc(false, c.chunk, 0, 12);
    env.host.push(write, base + 230ull * i);
    c.tag = write.tag;
    c.req = GcReq{0, c.lpn, env.model->initial(c.lpn), env.next_gc_ppa++};
    cases.push_back(c);
  }

  // Offer each GC request at its delay from the write's intake, durability or L2P AW
  std::map<uint32_t, uint64_t> apply_aw;
  monitor.each_cycle = [&] {
    Vbza_awc_top* top = env.top.get();
    if (top->axi_awvalid && top->axi_awid == 1) {
      uint32_t chunk = (uint32_t)((top->axi_awaddr - env.l2p_base) >> 7);
      apply_aw.emplace(chunk, env.cycle);
    }
    for (int i = 0; i < total; i++) {
      Case& c = cases[i];
      if (c.pushed) continue;
      const Command* write = find_command(env, c.tag);
      uint64_t when = UINT64_MAX;
      if (c.kind == kStatic) {
        int64_t at = (int64_t)(base + 230ull * i) + c.delay;
        when = at < 0 ? 0 : (uint64_t)at;
      } else if (c.kind == kAtDurable && write && write->durable_cycle) {
        when = write->durable_cycle + c.delay;
      } else if (c.kind == kAtApply && apply_aw.count(c.chunk)) {
        when = apply_aw[c.chunk] + c.delay;
      }
      if (env.cycle < when) continue;
      c.req.tag = env.next_gc_tag();
      env.host.push_gc(c.req);
      c.pushed = true;
    }
  };
  monitor.run_until([&] { return std::all_of(cases.begin(), cases.end(), [](const Case& c) { return c.pushed; }); },
                    400000, "every GC request to be offered");
  finish_monitored(env, monitor, 200000);
  if (!env.ok()) return;

  // Place each GC record in the write's phases
  std::vector<RecordView> records = read_records(env);
  auto gc_records = gc_records_by_destination(records);
  std::map<uint32_t, const GcEvent*> gc_events;
  for (const GcEvent& event : monitor.gcs) gc_events[event.req.dst] = &event;
  static const char* names[] = {"before the prefetch", "prefetch in flight", "at the last prefetch beat",
                                "prefetch complete, write not durable", "write durable", "write applying",
                                "recorded after the write"};
  int hits[7] = {0, 0, 0, 0, 0, 0, 0};
  for (const Case& c : cases) {
    const Command* write = find_command(env, c.tag);
    auto record = gc_records.find(c.req.dst);
    auto event = gc_events.find(c.req.dst);
    if (!write || !write->committed || record == gc_records.end() || event == gc_events.end()) {
      env.report.fail("case of write tag 0x%04x: the write or its GC record is missing", c.tag);
      continue;
    }
    uint64_t table = env.l2p_base + 128ull * c.chunk;
    const ReadBurst* prefetch = nullptr;
    for (const ReadBurst& burst : env.dram.read_log)
      if (burst.addr == table && burst.beats == 3 && burst.ar_cycle >= write->accept_cycle) {
        prefetch = &burst;
        break;
      }
    if (!prefetch) {
      env.report.fail("no 3-beat prefetch of chunk 0x%07x after write tag 0x%04x", c.chunk, c.tag);
      continue;
    }
    uint64_t durable = record->second->durable_cycle;
    uint64_t accept = event->second->accept;
    bool before_write = record->second->seq < write->seq;
    int phase;
    if (accept >= write->l2p_aw_cycle && accept < write->l2p_done_cycle)
      phase = 5;
    else if (accept >= write->durable_cycle && accept < write->l2p_aw_cycle)
      phase = 4;
    else if (!before_write)
      phase = 6;
    else if (durable < prefetch->ar_cycle)
      phase = 0;
    else if (durable + 2 < prefetch->last_cycle)
      phase = 1;
    else if (durable <= prefetch->last_cycle + 3)
      phase = 2;
    else
      phase = 3;
    if (accept >= write->l2p_done_cycle) phase = -1;
    if (phase >= 0) hits[phase]++;

    // Check the outcome that the ordering table gives for the phase
    uint32_t expected = before_write ? kGcLanded : kGcDropped;
    if (event->second->result != expected)
      env.report.fail("GC of LPN 0x%08x (%s) answered %u, expected %u", c.lpn, phase >= 0 ? names[phase] : "late",
                      event->second->result, expected);
    if ((phase == 4 || phase == 5) && before_write)
      env.report.fail("GC of LPN 0x%08x accepted while the write was durable has an earlier record", c.lpn);
  }
  for (int phase = 0; phase < 7; phase++) {
    env.report.note("GC records %-38s: %d", names[phase], hits[phase]);
    if (phase < 6 && hits[phase] == 0) env.report.fail("the sweep never placed a GC record %s", names[phase]);
  }
  check_model_counters(env);
}

// Two GC remaps of one LPN, in both orders and at several spacings

void test_gc_double_remap(Env& env) {
  const int cases = 60;
  start(env, cases, true);
  relax_release_order(env);
  Monitor monitor(env);
  struct Pair {
    uint32_t lpn;
    uint32_t first_dst;
    uint32_t second_dst;
    int variant;
  };
  std::vector<Pair> pairs;
  for (int i = 0; i < cases && env.ok(); i++) {
    uint32_t lpn = (env.chunks[i] << 5) | env.rng.uniform(0, 31);
    ensure_mapped(env, lpn);
    uint32_t source = env.model->initial(lpn);
    int variant = i % 3;
    GcReq first{env.next_gc_tag(), lpn, source, env.next_gc_ppa++};
    GcReq second{env.next_gc_tag(), lpn, variant == 0 ? source : first.dst, env.next_gc_ppa++};
    if (variant == 2) std::swap(first.tag, second.tag);
    if (variant == 2) {
      env.host.push_gc(second);
      monitor.run(env.rng.uniform(0, 300));
      env.host.push_gc(first);
    } else {
      env.host.push_gc(first);
      monitor.run(env.rng.uniform(0, 300));
      env.host.push_gc(second);
    }
    pairs.push_back(Pair{lpn, first.dst, second.dst, variant});
    monitor.run(env.rng.uniform(0, 200));
  }
  finish_monitored(env, monitor, 200000);
  if (!env.ok()) return;

  // Check the outcomes. Of two remaps from one source the first lands, a
  // chained pair lands twice, and a chained pair offered in reverse order
  // records the second first, which is dropped.
  std::map<uint32_t, uint32_t> result;
  for (const GcEvent& event : monitor.gcs) result[event.req.dst] = event.result;
  int outcomes[3][2] = {{0, 0}, {0, 0}, {0, 0}};
  for (const Pair& pair : pairs) {
    uint32_t first = result.count(pair.first_dst) ? result[pair.first_dst] : 9;
    uint32_t second = result.count(pair.second_dst) ? result[pair.second_dst] : 9;
    static const uint32_t want[3][2] = {{kGcLanded, kGcDropped}, {kGcLanded, kGcLanded}, {kGcLanded, kGcDropped}};
    if (first != want[pair.variant][0] || second != want[pair.variant][1])
      env.report.fail("GC pair on LPN 0x%08x (variant %d) answered %u and %u, expected %u and %u", pair.lpn,
                      pair.variant, first, second, want[pair.variant][0], want[pair.variant][1]);
    outcomes[pair.variant][0] += first == kGcLanded;
    outcomes[pair.variant][1] += second == kGcLanded;
    uint32_t final_ppa = pair.variant == 1 ? pair.second_dst : pair.first_dst;
    uint32_t table = env.dram.read_word(env.l2p_base + 4ull * pair.lpn);
    if (table != final_ppa)
      env.report.fail("LPN 0x%08x maps 0x%08x after a GC pair, expected 0x%08x", pair.lpn, table, final_ppa);
  }
  env.report.note("GC pairs landed (first/second): same source %d/%d, chained %d/%d, chained reversed %d/%d",
                  outcomes[0][0], outcomes[0][1], outcomes[1][0], outcomes[1][1], outcomes[2][0], outcomes[2][1]);
  check_model_counters(env);
}

// GC against overlapping writes whose programs finish in reverse order

void test_gc_reverse_writes(Env& env) {
  const int groups = 40;
  start(env, groups, true);
  relax_release_order(env);
  env.dram.backpressure = 0.1;
  Monitor monitor(env);
  struct Group {
    uint32_t chunk;
    uint32_t lpn;
    uint16_t older;
    uint16_t younger;
    uint64_t offset;
    bool second_sent = false;
    bool first_sent = false;
    GcReq first;
  };
  std::vector<Group> list;
  uint64_t base = env.cycle + 20;
  for (int i = 0; i < groups; i++) {
    Group group;
    group.chunk = env.chunks[i];
    group.lpn = (group.chunk << 5) | 6;
    ensure_mapped(env, group.lpn);
    Desc older = env.range_desc(false, group.chunk, 0, 16);
    Desc younger = env.range_desc(false, group.chunk, 4, 8);
    env.flash.latency_by_htag[older.tag] = {1500, 1900};
    env.flash.latency_by_htag[younger.tag] = {200, 300};
    uint64_t when = base + 150ull * i;
    env.host.push(older, when);
    env.host.push(younger, when + 1);
    group.older = older.tag;
    group.younger = younger.tag;
    group.offset = when + env.rng.uniform(0, 2600);
    group.first = GcReq{0, group.lpn, env.model->initial(group.lpn), env.next_gc_ppa++};
    list.push_back(group);
  }

  // Offer one GC of the old mapping at a random time, and one of the older
  // write's new mapping right after that write is durable
  monitor.each_cycle = [&] {
    for (Group& group : list) {
      if (!group.first_sent && env.cycle >= group.offset) {
        group.first.tag = env.next_gc_tag();
        env.host.push_gc(group.first);
        group.first_sent = true;
      }
      const Command* older = find_command(env, group.older);
      if (!group.second_sent && older && older->durable_cycle) {
        GcReq req{env.next_gc_tag(), group.lpn, older->ppa[6], env.next_gc_ppa++};
        env.host.push_gc(req);
        group.second_sent = true;
      }
    }
  };
  monitor.run_until(
      [&] {
        return std::all_of(list.begin(), list.end(), [](const Group& g) { return g.first_sent && g.second_sent; });
      },
      200000, "every GC request to be offered");
  finish_monitored(env, monitor, 200000);
  if (!env.ok()) return;

  int reversed = 0, landed = 0, dropped = 0;
  for (const Group& group : list) {
    const Command* older = find_command(env, group.older);
    const Command* younger = find_command(env, group.younger);
    if (!older || !younger || !older->committed || !younger->committed) {
      env.report.fail("writes of chunk 0x%07x did not both commit", group.chunk);
      continue;
    }
    if (younger->last_prog_cycle < older->last_prog_cycle) reversed++;
    if (younger->seq < older->seq)
      env.report.fail("younger write tag 0x%04x sequenced before the older tag 0x%04x", group.younger, group.older);
    uint32_t table = env.dram.read_word(env.l2p_base + 4ull * group.lpn);
    if (table != younger->ppa[2])
      env.report.fail("LPN 0x%08x maps 0x%08x, expected the younger write's 0x%08x", group.lpn, table, younger->ppa[2]);
  }
  for (const GcEvent& event : monitor.gcs) (event.result == kGcLanded ? landed : dropped)++;
  env.report.note("%d of %d groups finished programs in reverse order; GC landed %d, dropped %d", reversed, groups,
                  landed, dropped);
  if (reversed < groups / 2) env.report.fail("only %d groups finished their programs in reverse order", reversed);
  if (landed == 0 || dropped == 0) env.report.fail("GC outcomes did not include both LANDED and DROPPED");
  check_model_counters(env);
}

// Malformed GC requests between good ones: ERROR, logged, no record

void test_gc_errors(Env& env) {
  start(env, 8, true);
  relax_release_order(env);
  Monitor monitor(env);
  std::vector<GcReq> bad;
  uint32_t records_before = env.model->records();
  for (int i = 0; i < 12 && env.ok(); i++) {
    uint32_t lpn = (env.chunks[i % 8] << 5) | env.rng.uniform(0, 31);
    ensure_mapped(env, lpn);
    uint32_t source = env.model->initial(lpn);
    GcReq req{env.next_gc_tag(), lpn, source, source};
    switch (i % 4) {
      case 1: req.src = kPpaNone; req.dst = env.next_gc_ppa++; break;
      case 2: req.dst = kPpaNone; break;
      case 3: req.src = kPpaNone; req.dst = kPpaNone; break;
      default: break;
    }
    env.host.push_gc(req);
    bad.push_back(req);
    monitor.run(env.rng.uniform(0, 40));
  }
  if (!monitor.drain(20000)) return;
  if (env.model->records() != records_before)
    env.report.fail("%u journal records written for malformed GC requests", env.model->records() - records_before);
  uint64_t next = env.apb_read64(reg::kNextSeqLo);
  if (next != env.model->next_seq())
    env.report.fail("NEXT_SEQ 0x%" PRIx64 " after malformed GC requests, expected 0x%" PRIx64, next,
                    env.model->next_seq());
  std::vector<ErrlogEntry> log = env.read_errlog();
  if (log.size() != bad.size())
    env.report.fail("%zu error log entries for %zu malformed GC requests", log.size(), bad.size());
  for (size_t i = 0; i < log.size() && i < bad.size(); i++)
    if (log[i].code != reg::kErrGc || log[i].detail != bad[i].tag || log[i].slot != BZA_ERRLOG_SLOT_NONE)
      env.report.fail("error log entry %zu: code %u slot 0x%02x detail 0x%08x, expected GC_ERROR slot 0xff "
                      "detail 0x%02x",
                      i, log[i].code, log[i].slot, log[i].detail, bad[i].tag);
  for (const GcEvent& event : monitor.gcs)
    if (event.result != kGcError) env.report.fail("malformed GC tag %u answered %u", event.req.tag, event.result);
  env.report.note("%zu malformed GC requests answered ERROR and logged", bad.size());

  // Mix good and malformed requests into write traffic
  uint64_t when = env.cycle;
  for (int i = 0; i < 150; i++) env.host.push(env.random_desc(0.0, 0.0), when += env.rng.uniform(5, 40));
  uint64_t end = env.cycle + 6000;
  int errors = 0;
  while (env.ok() && env.cycle < end) {
    monitor.run(env.rng.uniform(20, 90));
    GcReq req;
    if (!env.random_gc(&req, 0.0)) continue;
    if (errors < 10 && env.rng.chance(0.25)) {
      req.dst = env.rng.chance(0.5) ? req.src : kPpaNone;
      errors++;
    }
    env.host.push_gc(req);
  }
  finish_monitored(env, monitor, 400000);
  if (!env.ok()) return;
  int logged = 0;
  for (const ErrlogEntry& entry : env.read_errlog()) logged += entry.code == reg::kErrGc;
  if (logged != errors) env.report.fail("%d GC_ERROR entries for %d malformed requests", logged, errors);
  check_model_counters(env);
  env.report.note("%zu GC requests, %" PRIu64 " landed, %" PRIu64 " dropped, %d malformed", monitor.gcs.size(),
                  env.model->counter_gc_landed, env.model->counter_gc_dropped, errors + (int)bad.size());
}

// A program failure on the last entry, after every other entry has passed,
// and a failure of its reissue

void test_fail_last_entry(Env& env) {
  start(env, 8, true);
  fixed_timing(env, 300);
  relax_release_order(env);
  Monitor monitor(env);
  std::map<std::pair<uint16_t, uint32_t>, int> attempts;
  std::map<uint16_t, std::pair<uint32_t, int>> plan;
  env.flash.fail_if = [&](const ProgRequest& request) {
    int attempt = attempts[{request.htag, request.lpn}]++;
    auto it = plan.find(request.htag);
    if (it == plan.end() || request.lpn != it->second.first) return false;
    return attempt < it->second.second;
  };

  // Fail the last MU once, twice, and past the retry limit
  static const uint32_t counts[] = {1, 5, 8, 32, 8};
  static const int failures[] = {1, 2, 2, 1, 4};
  uint32_t expected_fails = 0, expected_aborts = 0;
  for (int i = 0; i < 5 && env.ok(); i++) {
    uint32_t count = counts[i];
    Desc desc = env.range_desc(false, env.chunks[i], 32 - count, count);
    uint32_t last = desc.lpn + count - 1;
    plan[desc.tag] = {last, failures[i]};
    env.host.push(desc);
    if (!monitor.drain(60000)) return;
    const Command* command = find_command(env, desc.tag);
    bool abort = failures[i] > 3;
    expected_fails += failures[i];
    expected_aborts += abort;

    // Check that the failure came after every other MU had passed
    uint64_t last_pass = 0, first_fail = UINT64_MAX;
    std::set<uint16_t> tags;
    for (const ProgEvent& request : monitor.requests)
      if (request.htag == desc.tag) tags.insert(request.tag);
    uint16_t last_tag = 0;
    for (const ProgEvent& request : monitor.requests)
      if (request.htag == desc.tag && request.lpn == last) last_tag = request.tag;
    for (const ProgEvent& done : monitor.completions) {
      if (!tags.count(done.tag) || done.cycle < command->accept_cycle) continue;
      if (done.tag == last_tag && done.fail) first_fail = std::min(first_fail, done.cycle);
      if (done.tag != last_tag) last_pass = std::max(last_pass, done.cycle);
    }
    if (!(first_fail > last_pass) || first_fail == UINT64_MAX)
      env.report.fail("tag 0x%04x: the last MU failed at %" PRIu64 ", another MU completed at %" PRIu64, desc.tag,
                      first_fail, last_pass);
    int issued = 0;
    for (const ProgEvent& request : monitor.requests) issued += request.htag == desc.tag && request.lpn == last;
    int want_issued = abort ? 4 : failures[i] + 1;
    if (issued != want_issued)
      env.report.fail("tag 0x%04x: last MU issued %d times, expected %d", desc.tag, issued, want_issued);
    if (command->aborting != abort || command->fails != (uint32_t)failures[i])
      env.report.fail("tag 0x%04x: %u failures, aborted %d", desc.tag, command->fails, command->aborting);
    uint16_t status = 9;
    for (const auto& cpl : monitor.cpls)
      if (cpl.second.tag == desc.tag) status = cpl.second.status;
    if (status != (abort ? kCplProgramFail : kCplOk))
      env.report.fail("tag 0x%04x completed with status %u, expected %u", desc.tag, status,
                      abort ? kCplProgramFail : kCplOk);
    env.report.note("%u-MU write, last MU failed %d times: %s", count, failures[i], abort ? "aborted" : "committed");
  }
  finish_monitored(env, monitor, 20000);
  if (!env.ok()) return;

  // Count the releases by reason
  uint32_t retired = 0, rolled_back = 0;
  for (const ReleaseEvent& event : monitor.releases) {
    retired += event.reason == kRelRetired;
    rolled_back += event.reason == kRelRolledBack;
  }
  uint32_t want_retired = expected_fails;
  if (retired != want_retired || rolled_back != 7)
    env.report.fail("%u RETIRED and %u ROLLED_BACK releases, expected %u and 7", retired, rolled_back, want_retired);
  expect_register(env, "CNT_PROG_FAILS", BZA_REG_CNT_PROG_FAILS, expected_fails);
  expect_register(env, "CNT_RETIRED", BZA_REG_CNT_RETIRED, want_retired);
  expect_register(env, "CNT_ABORTS", BZA_REG_CNT_ABORTS, expected_aborts);
  expect_register(env, "CNT_ROLLED_BACK", BZA_REG_CNT_ROLLED_BACK, 7);
  check_model_counters(env);
}

// Aborts with most programs still outstanding, their late completions and
// the reuse of their program tags by other writes

void test_fail_abort_outstanding(Env& env) {
  start(env, 64, true);
  relax_release_order(env);
  env.flash.latency_min = 100;
  env.flash.latency_max = 900;
  Monitor monitor(env);

  struct Doomed {
    uint16_t tag;
    uint32_t failing_mu;
    uint32_t last_mu;
    uint64_t abort_cycle = 0;
    size_t outstanding_at_abort = 0;
    bool checked_rollback = false;
  };
  std::vector<Doomed> doomed;
  std::map<std::pair<uint16_t, uint32_t>, int> attempts;

  // The failing MU completes fast and every later first attempt is slow, so
  // the abort lands with those programs outstanding. The flash model takes a
  // request's latency before it asks fail_if, so each call sets the latency
  // of the command's next request.
  env.flash.fail_if = [&](const ProgRequest& request) {
    const Doomed* d = nullptr;
    for (const Doomed& item : doomed)
      if (item.tag == request.htag) d = &item;
    if (!d) return false;
    uint32_t mu = request.lpn & 31;
    int attempt = attempts[{request.htag, mu}]++;
    if (attempt == 0 && mu == d->failing_mu) env.flash.latency_by_htag[request.htag] = {2500, 3500};
    if (attempt == 0 && mu == d->last_mu) env.flash.latency_by_htag[request.htag] = {60, 120};
    return mu == d->failing_mu || (attempt == 0 && mu > d->failing_mu && mu % 7 == 3);
  };

  // Check every cycle that an aborted write issues nothing and that its
  // rollback becomes durable only after its programs are done
  monitor.each_cycle = [&] {
    for (Doomed& d : doomed) {
      const Command* command = find_command(env, d.tag);
      if (!command) continue;
      if (command->aborting && !d.abort_cycle) {
        d.abort_cycle = env.cycle - 1;
        d.outstanding_at_abort = command->outstanding;
      }
      if (d.abort_cycle && env.cycle - 1 > d.abort_cycle && env.flash.req_fire && env.flash.request.htag == d.tag)
        env.report.fail("aborted tag 0x%04x issued a program for LPN 0x%08x at %" PRIu64, d.tag, env.flash.request.lpn,
                        env.cycle - 1);
      if (command->rollback_durable && !d.checked_rollback) {
        d.checked_rollback = true;
        if (command->outstanding != 0)
          env.report.fail("rollback of tag 0x%04x durable with %u programs outstanding", d.tag, command->outstanding);
      }
    }
  };

  // Send three doomed writes among random traffic
  uint64_t when = env.cycle + 10;
  for (int i = 0; i < 200; i++) env.host.push(env.random_desc(0.2, 0.0), when += env.rng.uniform(10, 50));
  static const uint32_t fail_mu[] = {0, 13, 20};
  for (int k = 0; k < 3; k++) {
    uint32_t count = 32 - fail_mu[k] / 2;
    uint32_t offset = 32 - count;
    Desc desc = env.range_desc(false, env.chunks[env.chunks.size() - 1 - k], offset, count);
    env.flash.latency_by_htag[desc.tag] = {100, 100};
    Doomed d;
    d.tag = desc.tag;
    d.failing_mu = std::max(fail_mu[k], offset);
    d.last_mu = 31;
    doomed.push_back(d);
    env.host.push(desc, env.cycle + 200 + 3000ull * k);
  }
  finish_monitored(env, monitor, 600000);
  if (!env.ok()) return;

  for (const Doomed& d : doomed) {
    const Command* command = find_command(env, d.tag);
    if (!command || !command->aborting) {
      env.report.fail("tag 0x%04x was not aborted", d.tag);
      continue;
    }
    env.report.note("tag 0x%04x aborted at %" PRIu64 " with %zu programs outstanding", d.tag, d.abort_cycle,
                    d.outstanding_at_abort);
    if (d.outstanding_at_abort < 10)
      env.report.fail("tag 0x%04x aborted with only %zu programs outstanding", d.tag, d.outstanding_at_abort);

    // Check that every passed PPA rolls back and every failed one is retired
    std::set<uint32_t> failed, passed;
    std::map<uint16_t, uint32_t> tag_ppa;
    std::set<uint32_t> own;
    for (uint32_t ppa : command->all_ppas) own.insert(ppa);
    for (const ProgEvent& done : monitor.completions)
      if (!done.stray && own.count(done.ppa)) (done.fail ? failed : passed).insert(done.ppa);
    for (const ReleaseEvent& event : monitor.releases) {
      if (!own.count(event.ppa)) continue;
      uint32_t want = failed.count(event.ppa) ? kRelRetired : kRelRolledBack;
      if (event.reason != want)
        env.report.fail("PPA 0x%08x of aborted tag 0x%04x released with reason %u, expected %u", event.ppa, d.tag,
                        event.reason, want);
      uint64_t done_cycle = 0;
      for (const ProgEvent& done : monitor.completions)
        if (done.ppa == event.ppa) done_cycle = done.cycle;
      if (done_cycle == 0 || done_cycle > event.cycle)
        env.report.fail("PPA 0x%08x of aborted tag 0x%04x released before its program completed", event.ppa, d.tag);
    }
    if (failed.size() + passed.size() != own.size())
      env.report.fail("tag 0x%04x: %zu PPAs, %zu completions", d.tag, own.size(), failed.size() + passed.size());
  }
  check_model_counters(env);
  env.report.note("%" PRIu64 " program failures, %" PRIu64 " aborts, %" PRIu64 " retired, %" PRIu64 " rolled back",
                  env.model->counter_prog_fails, env.model->counter_aborts, env.model->counter_retired,
                  env.model->counter_rolled_back);
}

// Random program failures in random traffic, with a lower retry limit. The
// overlap variant lets an aborted write meet older overlapping writes.

void run_fail_random(Env& env, bool overlap) {
  const int commands = 300;
  start(env, overlap ? 16 : commands, true);
  relax_release_order(env);
  uint32_t limit = env.rng.uniform(0, 2);
  env.apb_write(BZA_REG_RETRY_LIMIT, limit);
  env.model->start(env.head_seq, env.head_off, limit);
  env.flash.fail_rate = 0.08;
  Monitor monitor(env);
  uint64_t when = env.cycle;
  for (int i = 0; i < commands; i++) {
    Desc desc = env.random_desc(0.2, 0.0);
    if (!overlap) desc.lpn = (env.chunks[i] << 5) | (desc.lpn & 31);
    env.host.push(desc, when += env.rng.uniform(5, 40));
  }
  finish_monitored(env, monitor, 1000000);
  if (!env.ok()) return;
  check_model_counters(env);
  env.report.note("retry limit %u: %" PRIu64 " failures, %" PRIu64 " aborts, %" PRIu64 " retired, %" PRIu64
                  " rolled back",
                  limit, env.model->counter_prog_fails, env.model->counter_aborts, env.model->counter_retired,
                  env.model->counter_rolled_back);
  if (env.model->counter_aborts == 0) env.report.fail("no command was aborted");
}

void test_fail_random(Env& env) { run_fail_random(env, false); }

void test_fail_random_overlap(Env& env) { run_fail_random(env, true); }

// Completions with tags that are not outstanding, idle and under traffic

void test_unknown_prog_tag(Env& env) {
  start(env, 16, true);
  relax_release_order(env);
  Monitor monitor(env);
  std::vector<uint16_t> strays;
  for (uint16_t tag : {0, 5, 0x3FF, 0x7FF}) {
    env.flash.stray.push_back(ProgRequest{0x0F000000u + tag, 0, 0, 0, tag});
    strays.push_back(tag);
  }
  if (!monitor.run_until([&] { return env.flash.stray.empty(); }, 200, "the stray completions")) return;

  // Inject more strays while programs are outstanding
  uint64_t when = env.cycle;
  for (int i = 0; i < 120; i++) env.host.push(env.random_desc(0.2, 0.0), when += env.rng.uniform(5, 30));
  uint64_t give_up = env.cycle + 200000;
  while (env.ok() && strays.size() < 14 && env.cycle < give_up) {
    monitor.run(env.rng.uniform(50, 300));
    if (monitor.outstanding.size() < 4) continue;
    uint16_t tag;
    do {
      tag = (uint16_t)env.rng.uniform(0, 0x7FF);
    } while (monitor.outstanding.count(tag));
    env.flash.stray.push_back(ProgRequest{0x0F000000u + tag, 0, 0, 0, tag});
    strays.push_back(tag);
    uint64_t offered = env.cycle;
    monitor.run_until([&] { return env.flash.stray.empty(); }, 100, "the stray completion");
    for (const ProgEvent& request : monitor.requests)
      if (request.tag == tag && request.cycle >= offered)
        env.report.note("program tag %u was issued while its stray completion waited; the entry may mismatch", tag);
  }
  if (strays.size() < 14) env.report.fail("traffic ended after %zu stray completions", strays.size());
  finish_monitored(env, monitor, 400000);
  if (!env.ok()) return;
  std::vector<ErrlogEntry> log = env.read_errlog();
  std::vector<uint16_t> logged;
  for (const ErrlogEntry& entry : log)
    if (entry.code == reg::kErrUnknownProgTag) logged.push_back((uint16_t)entry.detail);
  if (logged != strays) {
    env.report.fail("%zu UNKNOWN_PROG_TAG entries for %zu stray completions", logged.size(), strays.size());
    for (size_t i = 0; i < logged.size() && i < strays.size(); i++)
      if (logged[i] != strays[i]) {
        env.report.fail("entry %zu names tag %u, expected %u", i, logged[i], strays[i]);
        break;
      }
  }
  if (log.size() != logged.size()) env.report.fail("%zu other error log entries", log.size() - logged.size());
  for (const ErrlogEntry& entry : log)
    if (entry.slot != BZA_ERRLOG_SLOT_NONE) {
      env.report.fail("UNKNOWN_PROG_TAG entry for tag %u has slot 0x%02x, expected 0xff", entry.detail, entry.slot);
      break;
    }
  env.report.note("%zu stray completions logged and dropped", strays.size());
}

// GC requests offered before INIT, during a replay and as the replay ends

// Offer one malformed and several landing requests on mapped LPNs
std::vector<GcReq> offer_waiting_gc(Env& env, int count) {
  std::vector<GcReq> offered;
  for (int i = 0; i < count; i++) {
    uint32_t lpn = (env.chunks[i % env.chunks.size()] << 5) | (uint32_t)(2 * i + 1);
    uint32_t source = env.model->current(lpn);
    if (source == kPpaNone) {
      ensure_mapped(env, lpn);
      source = env.model->current(lpn);
    }
    GcReq req{env.next_gc_tag(), lpn, source, i == 0 ? source : env.next_gc_ppa++};
    env.host.push_gc(req);
    offered.push_back(req);
  }
  return offered;
}

// Wait until every offered request is answered and check each answer against the model
void expect_all_answered(Env& env, Monitor& monitor, const std::vector<GcReq>& offered, uint64_t opened,
                         const char* when) {
  monitor.run_until(
      [&] {
        for (const GcReq& req : offered)
          if (env.model->gc_tag_in_flight(req.tag)) return false;
        return env.host.gc_queued() == 0;
      },
      20000, when);
  if (!env.ok()) return;
  size_t landed = 0;
  uint64_t first = UINT64_MAX;
  for (const GcReq& req : offered) {
    const GcEvent* seen = nullptr;
    for (const GcEvent& event : monitor.gcs)
      if (event.req.tag == req.tag && event.accept >= opened) seen = &event;
    if (!seen) {
      env.report.fail("GC tag %u offered before %s was not taken after it", req.tag, when);
      continue;
    }
    first = std::min(first, seen->accept);
    landed += seen->result == kGcLanded;
  }
  if (landed + 1 != offered.size())
    env.report.fail("%zu of %zu GC requests offered before %s landed, expected all but the malformed one", landed,
                    offered.size(), when);
  env.report.note("%zu GC requests waited for %s, first taken %" PRIu64 " cycles after it", offered.size(), when,
                  first == UINT64_MAX ? 0 : first - opened);
}

void test_gc_journal_start(Env& env) {
  env.power_up();
  env.pick_chunks(8);
  env.init_table();

  // Collect port events on every cycle, also inside the register accesses
  Monitor monitor(env);
  struct Hooks {
    Env& env;
    ~Hooks() {
      env.step_hook = nullptr;
      env.dispatch_hook = nullptr;
    }
  } hooks{env};
  env.step_hook = [&] { monitor.collect(); };

  // Offer requests from the first cycle after reset, and keep them waiting through the register writes
  std::vector<GcReq> before_init = offer_waiting_gc(env, 6);
  monitor.run(env.rng.uniform(150, 300));
  if (env.host.gc_queued() != before_init.size())
    env.report.fail("%zu of %zu GC requests taken before INIT", before_init.size() - env.host.gc_queued(),
                    before_init.size());
  uint64_t init_at = env.cycle;
  env.bring_up(true);
  expect_all_answered(env, monitor, before_init, init_at, "INIT");

  // Write and remap under traffic, then drain
  uint64_t when = env.cycle;
  for (int i = 0; i < 60; i++) env.host.push(env.random_desc(0.2, 0.0), when += env.rng.uniform(5, 40));
  for (int i = 0; i < 12 && env.ok(); i++) {
    monitor.run(env.rng.uniform(20, 120));
    GcReq req;
    if (env.random_gc(&req, 0.0)) env.host.push_gc(req);
  }
  finish_monitored(env, monitor, 400000);
  if (!env.ok()) return;

  // Checkpoint at the tail, so the replay walks no record and zeroes the whole ring
  uint64_t end_seq = env.model->next_seq();
  uint32_t end_off = env.model->tail_offset();
  std::vector<std::pair<uint32_t, uint32_t>> table;
  for (uint32_t chunk : env.chunks)
    for (uint32_t mu = 0; mu < kChunkMus; mu++) table.push_back({(chunk << 5) | mu, env.model->current((chunk << 5) | mu)});
  env.report.note("journal ends at seq 0x%" PRIx64 " offset %u", end_seq, end_off);

  // Reset with the persistent ring and the table kept, and start a model at the checkpoint
  env.assert_reset();
  env.run(env.rng.uniform(2, 12));
  env.head_off = end_off;
  env.head_seq = end_seq;
  env.reset_models();
  env.journal_start_off = end_off;
  env.journal_start_seq = end_seq;
  for (const auto& entry : table) env.model->set_initial(entry.first, entry.second);
  env.release_reset();

  // Watch the ports while the replay runs
  uint64_t zero_beats = 0;
  env.dispatch_hook = [&] {
    if (env.host.gc_req_fire) env.model->on_gc_req(env.host.gc_req, env.cycle);
    if (env.host.gc_rsp_fire) env.model->on_gc_rsp(env.host.gc_rsp_tag, env.host.gc_rsp_result);
    for (const WriteBurst& burst : env.dram.done_writes) {
      if (burst.id == 2 && env.dram.in_ring(burst.addr))
        zero_beats += burst.beats;
      else
        env.report.fail("write ID %u at 0x%010" PRIx64 " while the replay runs", burst.id, burst.addr);
    }
    if (env.host.desc_fire || env.host.cpl_fire || env.host.rel_fire || env.flash.grant_fire || env.flash.req_fire)
      env.report.fail("host or flash transfer while the replay runs");
  };

  // Offer requests from the first cycle after reset, through the setup and the whole replay
  std::vector<GcReq> in_replay = offer_waiting_gc(env, 6);
  env.apb_write(reg::kL2pBaseLo, (uint32_t)env.l2p_base & 0xFFFFF000u);
  env.apb_write(reg::kL2pBaseHi, (uint32_t)(env.l2p_base >> 32) & 0xFF);
  env.apb_write(reg::kJnlBaseLo, (uint32_t)env.jnl_base & 0xFFFFF000u);
  env.apb_write(reg::kJnlBaseHi, (uint32_t)(env.jnl_base >> 32) & 0xFF);
  env.apb_write(reg::kHeadOff, end_off);
  env.apb_write(reg::kHeadSeqLo, (uint32_t)end_seq);
  env.apb_write(reg::kHeadSeqHi, (uint32_t)(end_seq >> 32));
  monitor.run(env.rng.uniform(50, 200));
  if (env.host.gc_queued() != in_replay.size())
    env.report.fail("%zu GC requests taken after reset before the replay", in_replay.size() - env.host.gc_queued());

  // Poll STATUS back to back, telling the model each time the replay is still busy
  env.model->on_replay_start();
  env.apb_write(reg::kCtrl, BZA_CTRL_REPLAY_START_MASK);
  uint64_t started = env.cycle;
  uint64_t done_at = 0;
  int busy_polls = 0;
  while (env.ok() && env.cycle < started + 200000) {
    uint64_t before = env.cycle;
    uint32_t status = env.apb_read(reg::kStatus);
    if (status & BZA_STATUS_REPLAY_DONE_MASK) {
      done_at = before;
      break;
    }
    if (status & BZA_STATUS_REPLAY_BUSY_MASK) {
      env.model->on_replay_running(before);
      busy_polls++;
    }
  }
  if (!done_at) {
    env.report.fail("replay not done %" PRIu64 " cycles after REPLAY_START", env.cycle - started);
    return;
  }
  env.model->on_replay_done();
  env.dispatch_hook = nullptr;
  env.report.note("replay zeroed %" PRIu64 " ring beats in %" PRIu64 " cycles, %d STATUS polls saw it busy", zero_beats,
                  done_at - started, busy_polls);
  if (busy_polls < 10) env.report.fail("only %d STATUS polls saw the replay busy", busy_polls);
  if (zero_beats != kRingBeats)
    env.report.fail("replay zeroed %" PRIu64 " ring beats, expected the whole ring of %u", zero_beats, kRingBeats);
  uint64_t stop_seq = env.apb_read64(BZA_REG_REPLAY_STOP_SEQ_LO);
  uint32_t stop_off = env.apb_read(BZA_REG_REPLAY_STOP_OFF) & 0x3FFF;
  if (stop_seq != end_seq || stop_off != end_off)
    env.report.fail("replay stopped at seq 0x%" PRIx64 " offset %u, expected the checkpoint 0x%" PRIx64 " offset %u",
                    stop_seq, stop_off, end_seq, end_off);
  env.model->start(end_seq, end_off, 3);
  expect_all_answered(env, monitor, in_replay, done_at, "the end of the replay");

  // Carry on with traffic from the stop point
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn);
  when = env.cycle;
  for (int i = 0; i < 40; i++) env.host.push(env.random_desc(0.2, 0.0), when += env.rng.uniform(5, 40));
  for (int i = 0; i < 8 && env.ok(); i++) {
    monitor.run(env.rng.uniform(20, 120));
    GcReq req;
    if (env.random_gc(&req, 0.0)) env.host.push_gc(req);
  }
  if (!monitor.drain(400000)) return;
  env.final_checks();
  check_model_counters(env);
}

TestRegistrar gc_vs_prefetch("gc_vs_prefetch", test_gc_vs_prefetch);
TestRegistrar gc_double_remap("gc_double_remap", test_gc_double_remap);
TestRegistrar gc_reverse_writes("gc_reverse_writes", test_gc_reverse_writes);
TestRegistrar gc_errors("gc_errors", test_gc_errors);
TestRegistrar fail_last_entry("fail_last_entry", test_fail_last_entry);
TestRegistrar fail_abort_outstanding("fail_abort_outstanding", test_fail_abort_outstanding);
TestRegistrar fail_random("fail_random", test_fail_random);
TestRegistrar fail_random_overlap("fail_random_overlap", test_fail_random_overlap);
TestRegistrar unknown_prog_tag("unknown_prog_tag", test_unknown_prog_tag);
TestRegistrar gc_journal_start("gc_journal_start", test_gc_journal_start);

}  // namespace
}  // namespace bza
