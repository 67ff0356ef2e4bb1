// Replay with AXI error responses

#include <algorithm>
#include <cinttypes>
#include <map>
#include <set>
#include <unordered_map>
#include <vector>

#include "crc32c.h"
#include "regs.h"
#include "tests.h"

namespace bza {
namespace {

constexpr uint32_t kStopMagic = 1;
constexpr uint32_t kStopAxiError = 6;

using Table = std::unordered_map<uint32_t, uint32_t>;

struct Release {
  uint32_t ppa;
  uint32_t reason;
  uint64_t seq;
};

// A record placed in the ring by the test
struct Placed {
  uint32_t offset = 0;
  uint64_t seq = 0;
  uint32_t type = 0;
  uint32_t lpn = 0;
  uint32_t reason = 0;
  std::vector<uint32_t> ppas;
  std::vector<Beat> beats;
};

uint32_t beats_crc(const std::vector<Beat>& beats) {
  std::vector<uint8_t> bytes;
  for (const Beat& beat : beats)
    for (uint32_t word : beat.w)
      for (int byte = 0; byte < 4; byte++) bytes.push_back((word >> (8 * byte)) & 0xFF);
  return crc32c(bytes.data(), bytes.size());
}

std::vector<Beat> seal_record(uint32_t type, uint32_t count, uint32_t aux, uint64_t seq, std::vector<Beat> payload) {
  uint32_t length = (uint32_t)payload.size() + 2;
  std::vector<Beat> beats;
  beats.push_back(Beat{{0xA7u | (type << 8) | (length << 12) | (count << 24), aux, (uint32_t)seq,
                        (uint32_t)(seq >> 32)}});
  beats.insert(beats.end(), payload.begin(), payload.end());
  beats.push_back(Beat{{beats_crc(beats), 0, 0, 0}});
  return beats;
}

// Firmware side of a replay: a journal written into the ring, the
// checkpointed table, and what the ports show while the replay runs
class ReplayBench {
 public:
  explicit ReplayBench(Env& env) : env(env) {}
  ~ReplayBench() { env.dispatch_hook = nullptr; }

  Env& env;
  uint32_t head_off = 0;
  uint64_t head_seq = 0;
  uint32_t next_off = 0;
  uint64_t next_seq = 0;
  uint32_t next_ppa = 0;
  Table initial;
  std::vector<Placed> records;
  std::vector<Beat> ring_before;

  // Seen during the replay
  std::vector<Release> releases;
  std::vector<WriteBurst> ring_writes;
  std::vector<WriteBurst> table_writes;
  std::vector<ReadBurst> ring_reads;
  std::vector<ReadBurst> table_reads;
  uint64_t started = 0;
  uint64_t done_at = 0;

  void power_up(size_t chunk_count) {
    env.head_off = 16 * env.rng.uniform(0, kRingBeats / 16 - 1);
    env.power_up();
    env.pick_chunks(chunk_count);
    env.init_table();
    head_off = next_off = env.head_off;
    head_seq = next_seq = env.head_seq;
    next_ppa = 0x40000000u + (env.rng.uniform(0, 0xFF) << 16);
    for (uint32_t chunk : env.chunks)
      for (uint32_t mu = 0; mu < kChunkMus; mu++) {
        uint32_t lpn = (chunk << 5) | mu;
        initial[lpn] = env.dram.read_word(env.l2p_base + 4ull * lpn);
      }
  }

  void place(Placed record) {
    record.offset = next_off;
    record.seq = next_seq++;
    for (size_t i = 0; i < record.beats.size(); i++)
      env.dram.write_beat(env.jnl_base + 16ull * ((next_off + i) % kRingBeats), record.beats[i]);
    next_off = (next_off + (uint32_t)record.beats.size()) % kRingBeats;
    records.push_back(std::move(record));
  }

  void add_commit(uint32_t chunk, uint32_t offset, uint32_t count) {
    Placed record;
    record.type = kRecCommit;
    record.lpn = (chunk << 5) | offset;
    std::vector<Beat> payload;
    for (uint32_t i = 0; i < count; i++) record.ppas.push_back(next_ppa++);
    for (uint32_t group = offset >> 2; group <= (offset + count - 1) >> 2; group++) {
      Beat beat{{kPpaNone, kPpaNone, kPpaNone, kPpaNone}};
      for (uint32_t lane = 0; lane < 4; lane++) {
        uint32_t mu = 4 * group + lane;
        if (mu >= offset && mu < offset + count) beat.w[lane] = record.ppas[mu - offset];
      }
      payload.push_back(beat);
    }
    record.beats = seal_record(kRecCommit, count, record.lpn, next_seq, payload);
    place(std::move(record));
  }

  // One section of retired or rolled-back PPAs
  void add_release(bool retired, uint32_t beats) {
    Placed record;
    record.type = kRecRelease;
    std::vector<Beat> payload(beats, Beat{{kPpaNone, kPpaNone, kPpaNone, kPpaNone}});
    uint32_t lanes = 4 * beats - env.rng.uniform(0, 3);
    for (uint32_t i = 0; i < lanes; i++) {
      payload[i / 4].w[i % 4] = next_ppa;
      record.ppas.push_back(next_ppa++);
    }
    uint32_t aux = retired ? beats : beats << 4;
    record.reason = retired ? kRelRetired : kRelRolledBack;
    record.beats = seal_record(kRecRelease, 0, aux, next_seq, payload);
    place(std::move(record));
  }

  // Table after the first `count` records, with the releases of each record
  Table table_after(size_t count, std::vector<std::vector<Release>>* per_record = nullptr) const {
    Table table = initial;
    for (size_t index = 0; index < count && index < records.size(); index++) {
      const Placed& record = records[index];
      std::vector<Release> made;
      if (record.type == kRecCommit) {
        for (size_t i = 0; i < record.ppas.size(); i++) {
          uint32_t old = table[record.lpn + (uint32_t)i];
          if (old != kPpaNone && old != record.ppas[i]) made.push_back(Release{old, kRelOverwritten, record.seq});
          table[record.lpn + (uint32_t)i] = record.ppas[i];
        }
      } else {
        for (uint32_t ppa : record.ppas) made.push_back(Release{ppa, record.reason, record.seq});
      }
      if (per_record) per_record->push_back(made);
    }
    return table;
  }

  // Start the replay from the head with a fresh block view
  bool start() {
    ring_before = env.dram.ring_image();
    env.dispatch_hook = [this] { observe(); };
    env.apb_write(reg::kL2pBaseLo, (uint32_t)env.l2p_base & 0xFFFFF000u);
    env.apb_write(reg::kL2pBaseHi, (uint32_t)(env.l2p_base >> 32) & 0xFF);
    env.apb_write(reg::kJnlBaseLo, (uint32_t)env.jnl_base & 0xFFFFF000u);
    env.apb_write(reg::kJnlBaseHi, (uint32_t)(env.jnl_base >> 32) & 0xFF);
    env.apb_write(reg::kHeadOff, head_off);
    env.apb_write(reg::kHeadSeqLo, (uint32_t)head_seq);
    env.apb_write(reg::kHeadSeqHi, (uint32_t)(head_seq >> 32));
    env.apb_write(BZA_REG_IRQ_ENABLE, BZA_IRQ_ALL_MASK);
    started = env.cycle;
    env.apb_write(reg::kCtrl, BZA_CTRL_REPLAY_START_MASK);
    env.report.note("replay of %zu records from offset %u seq 0x%" PRIx64 ", journal ends at offset %u", records.size(),
                    head_off, head_seq, next_off);
    return env.ok();
  }

  // Wait for REPLAY_DONE and for the AXI port to go quiet
  bool wait_done(uint64_t timeout) {
    uint64_t limit = env.cycle + timeout;
    while (env.ok() && env.cycle < limit) {
      env.run(32);
      if (env.apb_read(reg::kStatus) & BZA_STATUS_REPLAY_DONE_MASK) {
        done_at = env.cycle;
        break;
      }
    }
    if (!done_at) {
      env.report.fail("REPLAY_DONE not set %" PRIu64 " cycles after REPLAY_START", env.cycle - started);
      return false;
    }
    env.run_until([&] { return env.dram.idle(); }, 2000, "the AXI port to go idle after REPLAY_DONE");
    env.run(200);
    return env.ok();
  }

  void observe() {
    if (env.host.rel_fire) releases.push_back(Release{env.host.rel_ppa, env.host.rel_reason, env.host.rel_seq});
    for (const WriteBurst& burst : env.dram.done_writes)
      (env.dram.in_ring(burst.addr) ? ring_writes : table_writes).push_back(burst);
    for (const ReadBurst& burst : env.dram.done_reads)
      (env.dram.in_ring(burst.addr) ? ring_reads : table_reads).push_back(burst);
    if (env.host.desc_fire || env.host.cpl_fire || env.flash.grant_fire || env.flash.req_fire || env.host.gc_rsp_fire)
      env.report.fail("host or flash transfer during the replay");
  }

  // Ring beats that differ from before the replay
  uint32_t ring_changes(uint32_t* first) const {
    std::vector<Beat> ring = env.dram.ring_image();
    uint32_t changed = 0;
    for (uint32_t i = 0; i < kRingBeats; i++) {
      const Beat& a = ring[i];
      const Beat& b = ring_before[i];
      if (a.w[0] != b.w[0] || a.w[1] != b.w[1] || a.w[2] != b.w[2] || a.w[3] != b.w[3]) {
        if (!changed) *first = i;
        changed++;
      }
    }
    return changed;
  }

  // Record index that holds a ring beat, counted from the head
  size_t record_at(uint32_t beat) const {
    for (size_t i = 0; i < records.size(); i++) {
      uint32_t start = (records[i].offset + kRingBeats - head_off) % kRingBeats;
      if (beat >= start && beat < start + records[i].beats.size()) return i;
    }
    return records.size();
  }
};

// STATUS, IRQ and error log after a replay that a fatal AXI error ended
struct FatalView {
  uint32_t status = 0;
  uint32_t reason = 0;
  uint32_t stop_off = 0;
  uint64_t stop_seq = 0;
  std::vector<ErrlogEntry> log;
};

FatalView read_fatal(Env& env) {
  FatalView view;
  view.status = env.apb_read(reg::kStatus);
  view.reason = BZA_FIELD_GET(view.status, BZA_STATUS_REPLAY_STOP);
  view.stop_off = env.apb_read(BZA_REG_REPLAY_STOP_OFF) & 0x3FFF;
  view.stop_seq = env.apb_read64(BZA_REG_REPLAY_STOP_SEQ_LO);
  view.log = env.read_errlog();
  for (const ErrlogEntry& entry : view.log)
    env.report.note("error log: code %u tag 0x%04x detail 0x%08x", entry.code, entry.tag, entry.detail);
  return view;
}

void expect_fatal_status(Env& env, const FatalView& view, uint32_t reason) {
  uint32_t irq = env.apb_read(reg::kIrqStatus);
  uint32_t outstanding = env.apb_read(reg::kOutstanding);
  if (view.reason != reason || !(view.status & BZA_STATUS_FATAL_MASK) ||
      !(view.status & BZA_STATUS_REPLAY_DONE_MASK) || (view.status & BZA_STATUS_REPLAY_BUSY_MASK))
    env.report.fail("STATUS 0x%08x after the replay: stop reason %u FATAL %u REPLAY_DONE %u, expected reason %u, FATAL "
                    "and REPLAY_DONE",
                    view.status, view.reason, (view.status >> 4) & 1, (view.status >> 6) & 1, reason);
  if (!(irq & BZA_IRQ_FATAL_MASK) || !(irq & BZA_IRQ_REPLAY_DONE_MASK))
    env.report.fail("IRQ_STATUS 0x%08x after the replay, expected FATAL and REPLAY_DONE", irq);
  if (outstanding & 0x1F1F) env.report.fail("OUTSTANDING 0x%08x after REPLAY_DONE", outstanding);
  if (!env.top->irq) env.report.fail("irq low with FATAL set and enabled");
}

// Check that the journal never starts after the fatal error
void expect_closed(Env& env) {
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn);
  env.host.push(env.range_desc(false, env.chunks[0], 0, 1));
  GcReq req{0x33, env.chunks[0] << 5, 0x0C000000u, 0x0C000001u};
  env.host.push_gc(req);
  env.run(400);
  uint32_t status = env.apb_read(reg::kStatus);
  if (env.host.queued() != 2 || (status & reg::kStatusIntakeOpen))
    env.report.fail("after a fatal replay STATUS 0x%08x and %zu of 2 offered requests taken", status,
                    2 - env.host.queued());
  uint32_t tail = env.apb_read(reg::kTailOff) & 0x3FFF;
  uint64_t next = env.apb_read64(reg::kNextSeqLo);
  uint64_t durable = env.apb_read64(reg::kDurableSeqLo);
  if (tail != 0 || next != 0 || durable != ~0ull)
    env.report.fail("after a fatal replay TAIL_OFF %u NEXT_SEQ 0x%" PRIx64 " DURABLE_SEQ 0x%" PRIx64
                    ", expected the reset values 0, 0 and all ones",
                    tail, next, durable);
  env.host.reset();
}

// Check the table and releases against a prefix of the records
//
// The stop point names the first record not applied. The record at the stop
// point may have been applied in full when the error came, since replay
// applies it again, but no later record and no record whose beats were read
// with an error may change the table or release anything.
void expect_prefix(Env& env, const ReplayBench& bench, uint64_t stop_seq, size_t last_good) {
  size_t applied = (size_t)(stop_seq - bench.head_seq);
  if (stop_seq < bench.head_seq || applied > last_good) {
    env.report.fail("REPLAY_STOP_SEQ 0x%" PRIx64 " is outside the good records 0x%" PRIx64 " to 0x%" PRIx64, stop_seq,
                    bench.head_seq, bench.head_seq + last_good);
    applied = std::min<size_t>(last_good, stop_seq < bench.head_seq ? 0 : applied);
  }
  std::vector<std::vector<Release>> made;
  Table before = bench.table_after(applied, &made);
  Table after = before;
  if (applied < last_good) after = bench.table_after(applied + 1, &made);
  int reported = 0;
  bool as_before = true, as_after = true;
  for (const auto& entry : bench.initial) {
    uint32_t seen = env.dram.read_word(env.l2p_base + 4ull * entry.first);
    as_before &= seen == before.at(entry.first);
    as_after &= seen == after.at(entry.first);
  }
  if (!as_before && !as_after) {
    for (const auto& entry : bench.initial) {
      uint32_t seen = env.dram.read_word(env.l2p_base + 4ull * entry.first);
      if (seen != before.at(entry.first) && seen != after.at(entry.first) && reported++ < 6)
        env.report.fail("data corruption: L2P entry of LPN 0x%08x is 0x%08x, expected 0x%08x from the %zu records "
                        "before the stop point",
                        entry.first, seen, before.at(entry.first), applied);
    }
    if (!reported)
      env.report.fail("data corruption: the table mixes the records before the stop point with part of record seq "
                      "0x%" PRIx64,
                      stop_seq);
  }

  // Releases only of applied records, in order within each
  std::map<uint64_t, size_t> next_of;
  for (const Release& release : bench.releases) {
    size_t index = (size_t)(release.seq - bench.head_seq);
    bool allowed = release.seq >= bench.head_seq && index < made.size();
    size_t& next = next_of[release.seq];
    if (!allowed || next >= made[index].size() || made[index][next].ppa != release.ppa ||
        made[index][next].reason != release.reason) {
      if (reported++ < 6)
        env.report.fail("data corruption: release of PPA 0x%08x reason %u seq 0x%" PRIx64
                        ", which no record up to the stop point makes next",
                        release.ppa, release.reason, release.seq);
      continue;
    }
    next++;
  }
  env.report.note("stop point after %zu records, table %s, %zu releases", applied,
                  as_before ? "as before the stop point" : "with the record at the stop point applied",
                  bench.releases.size());
}

// A ring read answers SLVERR on one beat of the first burst
//
// The ring holds 30 COMMIT and RELEASE records from a 16-beat aligned head.
// +error_beat picks the failing beat of the first 16-beat burst.

void test_replay_ring_error(Env& env) {
  ReplayBench bench(env);
  bench.power_up(8);
  uint32_t error_beat = (uint32_t)env.rng.uniform(0, 15);
  for (const std::string& arg : env.plusargs)
    if (arg.rfind("+error_beat=", 0) == 0) error_beat = (uint32_t)strtoul(arg.c_str() + 12, nullptr, 0);

  // Write the journal
  for (int i = 0; i < 30; i++) {
    if (env.rng.chance(0.7)) {
      uint32_t count = env.rng.uniform(1, 32);
      bench.add_commit(env.chunks[env.rng.uniform(0, 7)], env.rng.uniform(0, 32 - count), count);
    } else {
      bench.add_release(env.rng.chance(0.5), env.rng.uniform(1, 3));
    }
  }
  size_t bad_record = bench.record_at(error_beat);
  std::string layout;
  for (size_t i = 0; i < bench.records.size() && bench.records[i].offset - bench.head_off < 40; i++)
    layout += " " + std::to_string(bench.records[i].beats.size());
  env.report.note("SLVERR on beat %u of the first ring burst, inside record %zu; first record lengths%s", error_beat,
                  bad_record, layout.c_str());

  // Fail the first ring read on that beat only
  uint64_t ring_head = env.jnl_base + 16ull * bench.head_off;
  uint64_t armed_reads = 0;
  env.dram.fail_read_beats = [&](const ReadBurst& burst) -> uint32_t {
    if (!env.dram.in_ring(burst.addr)) return 0;
    armed_reads++;
    if (burst.addr != ring_head || burst.beats <= error_beat) {
      env.report.fail("first ring read at 0x%010" PRIx64 " of %u beats, expected 16 beats at the head 0x%010" PRIx64,
                      burst.addr, burst.beats, ring_head);
      return ~0u;
    }
    return 1u << error_beat;
  };
  if (!bench.start() || !bench.wait_done(200000)) return;
  if (!armed_reads) env.report.fail("no ring read was issued");

  // Stop reason 6, FATAL, logged as a replay stop only
  FatalView view = read_fatal(env);
  expect_fatal_status(env, view, kStopAxiError);
  int stops = 0, read_errors = 0, write_errors = 0;
  for (const ErrlogEntry& entry : view.log) {
    stops += entry.code == BZA_ERR_REPLAY_STOP;
    read_errors += entry.code == reg::kErrAxiRead;
    write_errors += entry.code == reg::kErrAxiWrite;
    if (entry.code == BZA_ERR_REPLAY_STOP && BZA_FIELD_GET(entry.detail, BZA_ERRLOG_DETAIL_REASON) != kStopAxiError)
      env.report.fail("REPLAY_STOP entry with detail 0x%08x, expected reason %u", entry.detail, kStopAxiError);
  }
  if (stops != 1 || read_errors || write_errors)
    env.report.fail("error log holds %d REPLAY_STOP, %d AXI_READ_ERROR and %d AXI_WRITE_ERROR entries, expected one "
                    "REPLAY_STOP with reason 6 only",
                    stops, read_errors, write_errors);

  // Nothing zeroed, no record from the failed beat on applied
  uint32_t first = 0;
  uint32_t changed = bench.ring_changes(&first);
  if (changed || !bench.ring_writes.empty())
    env.report.fail("data corruption: %zu ring writes changed %u beats from offset %u after a fatal ring read",
                    bench.ring_writes.size(), changed, first);
  uint32_t stop_index = (uint32_t)(view.stop_seq - bench.head_seq);
  bool boundary = stop_index <= bench.records.size() &&
                  view.stop_off == (stop_index < bench.records.size() ? bench.records[stop_index].offset : bench.next_off);
  if (!boundary)
    env.report.fail("REPLAY_STOP_OFF %u and REPLAY_STOP_SEQ 0x%" PRIx64 " name no record of the journal", view.stop_off,
                    view.stop_seq);
  expect_prefix(env, bench, view.stop_seq, bad_record);
  expect_closed(env);
  env.report.note("replay ended %" PRIu64 " cycles after REPLAY_START with %zu ring reads, %zu table reads and %zu "
                  "table writes",
                  bench.done_at - bench.started, bench.ring_reads.size(), bench.table_reads.size(),
                  bench.table_writes.size());
}

// The L2P read of a replayed COMMIT answers SLVERR on its first beat

void test_replay_l2p_error(Env& env) {
  ReplayBench bench(env);
  bench.power_up(2);
  uint32_t offset = 4 * env.rng.uniform(0, 6) + env.rng.uniform(0, 2);
  bench.add_commit(env.chunks[0], offset, 8);
  uint64_t chunk_base = env.l2p_base + 128ull * env.chunks[0];
  env.dram.fail_read_beats = [&](const ReadBurst& burst) -> uint32_t {
    return !env.dram.in_ring(burst.addr) && burst.addr >= chunk_base && burst.addr < chunk_base + 128 ? 1u : 0u;
  };
  if (!bench.start() || !bench.wait_done(100000)) return;
  bool failed = false;
  for (const ReadBurst& burst : bench.table_reads) failed |= burst.error_beats != 0;
  if (!failed) {
    env.report.fail("replay never read the table of its COMMIT at LPN 0x%08x", bench.records[0].lpn);
    return;
  }

  // Stop reason 6, FATAL, logged as an AXI read error of host tag 0
  FatalView view = read_fatal(env);
  expect_fatal_status(env, view, kStopAxiError);
  bool read_error = false, stop = false;
  for (const ErrlogEntry& entry : view.log) {
    read_error |= entry.code == reg::kErrAxiRead && entry.tag == 0;
    stop |= entry.code == BZA_ERR_REPLAY_STOP && BZA_FIELD_GET(entry.detail, BZA_ERRLOG_DETAIL_REASON) == kStopAxiError;
  }
  if (!read_error) env.report.fail("no AXI_READ_ERROR entry with host tag 0 for the replay's L2P read");
  if (!stop) env.report.fail("no REPLAY_STOP entry with reason 6");

  // Nothing zeroed, the COMMIT all or nothing, no release from the failed beat
  uint32_t first = 0;
  uint32_t changed = bench.ring_changes(&first);
  if (changed || !bench.ring_writes.empty())
    env.report.fail("data corruption: %zu ring writes changed %u beats from offset %u after a fatal table read",
                    bench.ring_writes.size(), changed, first);
  expect_prefix(env, bench, view.stop_seq, 1);
  expect_closed(env);
}

// A zeroing write answers SLVERR after the walk stopped at the journal end

void test_replay_zero_error(Env& env) {
  ReplayBench bench(env);
  bench.power_up(4);
  int count = (int)env.rng.uniform(2, 6);
  for (int i = 0; i < count; i++) {
    uint32_t mus = env.rng.uniform(1, 32);
    bench.add_commit(env.chunks[env.rng.uniform(0, 3)], env.rng.uniform(0, 32 - mus), mus);
  }
  uint32_t skip = env.rng.uniform(0, 3);
  env.dram.fail_write = [&, skip](const WriteBurst& burst) mutable {
    if (burst.id != 2 || !env.dram.in_ring(burst.addr)) return false;
    return skip-- == 0;
  };
  env.expect_write_error = true;
  if (!bench.start() || !bench.wait_done(200000)) return;

  // FATAL with the walk's own stop reason and stop point
  FatalView view = read_fatal(env);
  expect_fatal_status(env, view, kStopMagic);
  if (view.stop_off != bench.next_off || view.stop_seq != bench.next_seq)
    env.report.fail("REPLAY_STOP_OFF %u REPLAY_STOP_SEQ 0x%" PRIx64 ", expected the journal end %u seq 0x%" PRIx64,
                    view.stop_off, view.stop_seq, bench.next_off, bench.next_seq);
  bool write_error = false, stop = false;
  for (const ErrlogEntry& entry : view.log) {
    write_error |= entry.code == reg::kErrAxiWrite && entry.detail == 2;
    stop |= entry.code == BZA_ERR_REPLAY_STOP && BZA_FIELD_GET(entry.detail, BZA_ERRLOG_DETAIL_REASON) == kStopMagic;
  }
  if (!write_error) env.report.fail("no AXI_WRITE_ERROR entry for write ID 2");
  if (!stop) env.report.fail("no REPLAY_STOP entry with reason 1 for the walk");

  // Every record applied, the zeroing stopped
  size_t failed = bench.ring_writes.size();
  for (size_t i = 0; i < bench.ring_writes.size(); i++)
    if (bench.ring_writes[i].error) failed = i;
  if (failed == bench.ring_writes.size()) env.report.fail("no zeroing write answered SLVERR");
  expect_prefix(env, bench, view.stop_seq, bench.records.size());
  env.report.note("%zu zeroing writes, SLVERR on write %zu", bench.ring_writes.size(), failed);
  expect_closed(env);
}

TestRegistrar replay_ring_error("replay_ring_error", test_replay_ring_error);
TestRegistrar replay_l2p_error("replay_l2p_error", test_replay_l2p_error);
TestRegistrar replay_zero_error("replay_zero_error", test_replay_zero_error);

}  // namespace
}  // namespace bza
