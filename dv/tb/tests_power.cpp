// Power-loss, replay and power-cut tests

#include <algorithm>
#include <cinttypes>
#include <deque>
#include <map>
#include <set>
#include <tuple>
#include <unordered_map>
#include <unordered_set>

#include "crc32c.h"
#include "regs.h"
#include "tests.h"

namespace bza {

namespace {

constexpr uint64_t kHoldUp = 4096;
constexpr uint32_t kStopPowerFail = 7;

uint64_t header_seq(const Beat& beat) { return beat.w[2] | ((uint64_t)beat.w[3] << 32); }

// Journal records as firmware and replay see them

struct RingRecord {
  uint32_t offset = 0;
  uint32_t length = 0;
  uint64_t seq = 0;
  uint32_t type = 0;
  uint32_t flags = 0;
  uint32_t count = 0;
  uint32_t aux = 0;
  std::vector<Beat> beats;
};

struct Release {
  uint32_t ppa;
  uint32_t reason;
  uint64_t seq;
  bool operator==(const Release& other) const {
    return ppa == other.ppa && reason == other.reason && seq == other.seq;
  }
};

// Give the length a header implies, 0 if it implies none
uint32_t implied_length(const Beat& header) {
  uint32_t type = (header.w[0] >> 8) & 3;
  uint32_t count = (header.w[0] >> 24) & 0x3F;
  uint32_t aux = header.w[1];
  switch (type) {
    case kRecCommit: {
      uint32_t offset = aux & (kChunkMus - 1);
      if (count < 1 || count > kChunkMus || offset + count > kChunkMus) return 0;
      return 2 + ((offset + count - 1) >> 2) - (offset >> 2) + 1;
    }
    case kRecGc:
      return 3;
    case kRecRelease:
      return 2 + (aux & 0xF) + ((aux >> 4) & 0xFFF) + ((aux >> 16) & 0xF);
    default:
      return 0;
  }
}

uint32_t beats_crc(const std::vector<Beat>& beats, size_t count) {
  std::vector<uint8_t> bytes;
  bytes.reserve(16 * count);
  for (size_t i = 0; i < count; i++)
    for (int word = 0; word < 4; word++)
      for (int byte = 0; byte < 4; byte++) bytes.push_back((beats[i].w[word] >> (8 * byte)) & 0xFF);
  return crc32c(bytes.data(), bytes.size());
}

std::vector<Beat> make_record(uint32_t type, uint32_t flags, uint32_t count, uint32_t aux, uint64_t seq,
                              const std::vector<Beat>& payload) {
  std::vector<Beat> beats;
  uint32_t length = (uint32_t)payload.size() + 2;
  beats.push_back(Beat{{0xA7u | (type << 8) | (flags << 10) | (length << 12) | (count << 24), aux, (uint32_t)seq,
                        (uint32_t)(seq >> 32)}});
  beats.insert(beats.end(), payload.begin(), payload.end());
  beats.push_back(Beat{{beats_crc(beats, beats.size()), 0, 0, 0}});
  return beats;
}

// Walk the ring from the head with the checks of replay
//
// The stop reason is the first failing check in the order the specification
// lists them: magic, type, length, sequence number, CRC.

struct Walk {
  std::vector<RingRecord> records;
  uint32_t stop_off = 0;
  uint64_t stop_seq = 0;
  uint32_t reason = 0;
  uint32_t failing = 0;
  bool full_lap = false;
};

Walk walk_ring(const std::vector<Beat>& ring, uint32_t head_off, uint64_t head_seq) {
  Walk walk;
  uint32_t offset = head_off;
  uint64_t seq = head_seq;
  uint32_t distance = 0;
  while (true) {
    if (distance >= kRingBeats) {
      walk.full_lap = true;
      walk.failing = 1u << 3;
      break;
    }
    const Beat& header = ring[offset];
    uint32_t type = (header.w[0] >> 8) & 3;
    uint32_t length = (header.w[0] >> 12) & 0xFFF;
    uint32_t failing = 0;
    if ((header.w[0] & 0xFF) != 0xA7) failing |= 1u << 1;
    if (type == 0) failing |= 1u << 2;
    if (type != 0 && (length != implied_length(header) || distance + length > kRingBeats)) failing |= 1u << 3;
    if (header_seq(header) != seq) failing |= 1u << 4;
    RingRecord record;
    if (length >= 2 && distance + length <= kRingBeats) {
      for (uint32_t i = 0; i < length; i++) record.beats.push_back(ring[(offset + i) % kRingBeats]);
      const Beat& last = record.beats.back();
      if (last.w[0] != beats_crc(record.beats, length - 1) || last.w[1] || last.w[2] || last.w[3])
        failing |= 1u << 5;
    }
    if (failing) {
      walk.failing = failing;
      break;
    }
    record.offset = offset;
    record.length = length;
    record.seq = seq;
    record.type = type;
    record.flags = (header.w[0] >> 10) & 3;
    record.count = (header.w[0] >> 24) & 0x3F;
    record.aux = header.w[1];
    walk.records.push_back(std::move(record));
    offset = (offset + length) % kRingBeats;
    distance += length;
    seq++;
  }
  walk.stop_off = offset;
  walk.stop_seq = seq;
  for (uint32_t reason = 1; reason <= 5; reason++)
    if (walk.failing & (1u << reason)) {
      walk.reason = reason;
      break;
    }
  return walk;
}

using Table = std::unordered_map<uint32_t, uint32_t>;

uint32_t table_at(const Table& table, uint32_t lpn) {
  auto it = table.find(lpn);
  return it == table.end() ? kPpaNone : it->second;
}

// Apply one record to a table as replay does, with its releases
void apply_record(Table& table, const RingRecord& record, std::vector<Release>* releases,
                  std::unordered_map<uint32_t, uint64_t>* writer = nullptr) {
  switch (record.type) {
    case kRecCommit: {
      uint32_t offset = record.aux & (kChunkMus - 1);
      uint32_t first_group = offset >> 2;
      for (uint32_t i = 0; i < record.count; i++) {
        uint32_t mu = offset + i;
        uint32_t lpn = record.aux + i;
        uint32_t ppa = record.beats[1 + (mu >> 2) - first_group].w[mu & 3];
        uint32_t old = table_at(table, lpn);
        if (old != kPpaNone && old != ppa && releases) releases->push_back(Release{old, kRelOverwritten, record.seq});
        table[lpn] = ppa;
        if (writer) (*writer)[lpn] = record.seq;
      }
      break;
    }
    case kRecGc: {
      uint32_t lpn = record.aux;
      uint32_t source = record.beats[1].w[0];
      uint32_t destination = record.beats[1].w[1];
      if (table_at(table, lpn) == source) {
        table[lpn] = destination;
        if (writer) (*writer)[lpn] = record.seq;
        if (releases) releases->push_back(Release{source, kRelGcSource, record.seq});
      } else if (releases) {
        releases->push_back(Release{destination, kRelGcDropped, record.seq});
      }
      break;
    }
    case kRecRelease: {
      static const uint32_t reasons[3] = {kRelRetired, kRelRolledBack, kRelGcDropped};
      uint32_t sections[3] = {record.aux & 0xF, (record.aux >> 4) & 0xFFF, (record.aux >> 16) & 0xF};
      uint32_t index = 1;
      for (int section = 0; section < 3; section++)
        for (uint32_t beat = 0; beat < sections[section]; beat++, index++)
          for (uint32_t lane = 0; lane < 4; lane++)
            if (record.beats[index].w[lane] != kPpaNone && releases)
              releases->push_back(Release{record.beats[index].w[lane], reasons[section], record.seq});
      break;
    }
  }
}

// Harness that plays firmware and power supply around the block

enum class CutKind { kWarned, kHard };
enum class Tear { kKeepArrived, kDropUnacked, kRandomBeats };

struct CutStats {
  int cuts = 0;
  int warned = 0;
  int hard = 0;
  int in_replay = 0;
  int replays = 0;
  int torn = 0;
  uint64_t worst_quiesce = 0;
  uint64_t records_replayed = 0;
  int reasons[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  int lost_ppas = 0;
  uint64_t reused = 0;
  int reused_checked = 0;
};

class PowerHarness {
 public:
  explicit PowerHarness(Env& env) : env(env) {
    env.step_hook = [this] { on_cycle(); };
    release_index_ = env.release_log.size();
  }
  ~PowerHarness() {
    env.step_hook = nullptr;
    env.dispatch_hook = nullptr;
    env.flash.on_grant = nullptr;
  }

  Env& env;
  CutStats stats;

  // Firmware state
  Table copy;
  uint32_t head_off = 0;
  uint64_t head_seq = 0;
  std::vector<uint32_t> lpns;
  bool checkpoints_enabled = true;
  double replay_cut_chance = 0.5;
  int replay_cut_point = -1;
  int replay_cut_kind = -1;
  double replay_backpressure = -1;
  std::deque<std::pair<int, int>> replay_cut_plan;
  bool keep_dut_once = false;
  bool skip_ingest_once = false;
  bool reset_requested = false;

  // Power glitch and reset helpers
  void pulse(uint64_t cycles);
  void reset_with_accesses();
  void ingest_now(bool lenient) { ingest_epoch(lenient); }
  uint64_t glitch_start = 0;
  uint64_t glitch_end = 0;

  // Traffic mix
  double reads = 0.3;
  double invalid = 0.03;
  uint32_t max_gap = 40;
  double gc_rate = 0.004;

  // Bring-up
  void start(size_t chunk_count, bool random_ring);
  void start_lpns();
  bool replay_start();

  // Firmware checkpoint
  bool checkpoint();

  // Let the back end grant released PPAs again once the head has passed them
  void enable_reuse(double chance);

  // Journal written by the test, replayed from a cold start
  void start_cold(size_t chunk_count);
  void hold_ppa(uint32_t ppa) { ppas_[ppa]; }
  uint32_t place(const std::vector<Beat>& record);
  uint32_t fabricate_off = 0;
  uint64_t fabricate_seq = 0;

  // Cuts
  void arm_cut(CutKind kind, uint64_t at, Tear tear);
  void arm_cut_when(CutKind kind, std::function<bool()> when, Tear tear);
  bool finish_warned_cut(const std::function<void()>& before_cut = nullptr);
  void cut();
  bool cut_happened() const { return env.powered_off(); }

  // Replay and its checks, then intake again
  bool recover(bool cut_in_replay, bool reopen = true);
  void resume(bool move_head = true);
  bool power_cycle(CutKind kind, uint64_t at, Tear tear, bool cut_in_replay);

  // Traffic
  void traffic(uint64_t cycles, uint64_t checkpoint_period);
  Tear random_tear();

  // Replay observer state
  Walk walk;
  std::vector<Beat> ring_before;
  std::unordered_set<uint32_t> replay_chunks;
  std::unordered_map<uint64_t, std::deque<Release>> replay_expected;
  size_t replay_release_count = 0;
  size_t replay_released = 0;
  size_t zero_bursts = 0;
  uint64_t ring_reads = 0;
  uint64_t table_reads = 0;
  uint64_t table_writes = 0;
  uint64_t zero_beats_expected = 0;
  uint64_t zero_beats_written = 0;
  uint64_t journal_writes_in_replay = 0;
  int zero_outside_reported = 0;
  std::function<bool()> replay_trigger;
  std::function<void()> after_replay_start;

  uint64_t fall_cycle = 0;
  uint64_t quiesce_cycle = 0;
  bool last_cut_lenient = false;
  uint64_t hold_up = kHoldUp;

 private:
  void on_cycle();
  void observe_replay();
  void ingest_epoch(bool lenient);
  void note_release(const Release& release);
  void check_replay(const Table& expected, const std::unordered_map<uint32_t, uint64_t>& writer);
  void check_ledger(const std::unordered_set<uint32_t>& mapped);
  bool read_ring_record(uint32_t offset, uint64_t seq, RingRecord* record);
  std::vector<Release> releases_of(const Table& table, const RingRecord& record) const;

  // Releases of a PPA since it was last granted, and the head at that grant
  struct PpaInfo {
    std::map<uint64_t, uint32_t> released;
    bool may_be_lost = false;
    int reuses = 0;
    uint64_t reused_at = 0;
  };
  std::unordered_map<uint32_t, PpaInfo> ppas_;
  std::set<std::pair<uint64_t, uint32_t>> delivered_;
  size_t release_index_ = 0;
  std::unordered_set<uint32_t> reused_in_epoch_;
  void take_releases();
  void on_grant(uint32_t ppa);

  // Epoch data kept for the checks after a cut
  struct EpochCommand {
    uint32_t lpn;
    uint32_t count;
    std::vector<uint32_t> ppa;
    std::vector<uint32_t> all_ppas;
    bool committed;
    uint64_t seq;
    bool posted;
  };
  std::vector<EpochCommand> epoch_commands_;
  uint64_t epoch_durable_end_ = 0;
  bool epoch_has_durable_ = false;

  bool armed_ = false;
  bool falling_ = false;
  CutKind kind_ = CutKind::kWarned;
  uint64_t cut_at_ = 0;
  std::function<bool()> cut_when_;
  Tear tear_ = Tear::kKeepArrived;
  bool replay_busy_ = false;
};

// Power supply and cut timing

void PowerHarness::on_cycle() {
  if (glitch_end != 0) {
    env.power_good = !(env.cycle >= glitch_start && env.cycle < glitch_end);
    if (env.cycle >= glitch_end) glitch_end = 0;
  }
  bool fire = false;
  if (armed_) fire = cut_when_ ? cut_when_() : env.cycle >= cut_at_;
  if (replay_busy_ && replay_trigger && !armed_ && !falling_ && replay_trigger()) {
    replay_trigger = nullptr;
    if (reset_requested) return;
    fire = true;
  }
  if (fire) {
    armed_ = false;
    cut_when_ = nullptr;
    if (kind_ == CutKind::kHard) {
      cut();
      return;
    }
    env.power_good = false;
    env.quiesce_allowed = true;
    env.summary_may_use_reserve = true;
    env.model->on_power_fail(env.cycle);
    falling_ = true;
    fall_cycle = env.cycle;
    quiesce_cycle = 0;
  }
  if (falling_ && quiesce_cycle == 0 && env.top->quiesce_done) quiesce_cycle = env.cycle;
  if (falling_ && quiesce_cycle == 0 && env.cycle >= fall_cycle + hold_up) {
    env.report.fail("quiesce_done did not rise within the hold-up time of %" PRIu64
                    " cycles after power_fail_n fell at %" PRIu64,
                    hold_up, fall_cycle);
    last_cut_lenient = true;
    tear_ = Tear::kRandomBeats;
    cut();
  }
}

void PowerHarness::arm_cut(CutKind kind, uint64_t at, Tear tear) {
  armed_ = true;
  kind_ = kind;
  cut_at_ = at;
  cut_when_ = nullptr;
  tear_ = tear;
}

void PowerHarness::arm_cut_when(CutKind kind, std::function<bool()> when, Tear tear) {
  armed_ = true;
  kind_ = kind;
  cut_when_ = std::move(when);
  tear_ = tear;
}

// Wait for quiesce_done, check the status it reports, then cut
bool PowerHarness::finish_warned_cut(const std::function<void()>& before_cut) {
  env.run_until([&] { return quiesce_cycle != 0; }, hold_up + 16, "quiesce_done");
  if (cut_happened()) return false;
  if (!env.ok()) return false;
  uint64_t latency = quiesce_cycle - fall_cycle;
  stats.worst_quiesce = std::max(stats.worst_quiesce, latency);
  uint32_t status = env.apb_read(reg::kStatus);
  uint32_t irq = env.apb_read(reg::kIrqStatus);
  if (!(status & BZA_STATUS_PF_TAKEN_MASK) || !(status & BZA_STATUS_QUIESCE_DONE_MASK) ||
      (status & BZA_STATUS_INTAKE_OPEN_MASK) || !(irq & BZA_IRQ_QUIESCE_DONE_MASK))
    env.report.fail("after quiesce_done STATUS 0x%08x IRQ_STATUS 0x%08x, expected PF_TAKEN, QUIESCE_DONE and its IRQ "
                    "set and INTAKE_OPEN clear",
                    status, irq);
  if (env.top->desc_ready) env.report.fail("desc_ready high after a power failure was taken");
  if (before_cut) before_cut();
  if (!cut_happened()) cut();
  return true;
}

void PowerHarness::cut() {
  std::vector<uint64_t> unacked = env.dram.unacked_ring_beats();
  if (!unacked.empty()) stats.torn++;
  switch (tear_) {
    case Tear::kKeepArrived:
      break;
    case Tear::kDropUnacked:
      for (uint64_t addr : unacked) env.dram.revert_ring_beat(addr);
      break;
    case Tear::kRandomBeats:
      for (uint64_t addr : unacked)
        if (env.rng.chance(0.5)) env.dram.revert_ring_beat(addr);
      break;
  }
  falling_ = false;
  armed_ = false;
  if (kind_ == CutKind::kHard && !replay_busy_) last_cut_lenient = true;
  stats.cuts++;
  if (replay_busy_)
    stats.in_replay++;
  else if (kind_ == CutKind::kHard)
    stats.hard++;
  else
    stats.warned++;
  env.power_off();
}

Tear PowerHarness::random_tear() {
  uint32_t pick = env.rng.uniform(0, 9);
  return pick < 4 ? Tear::kKeepArrived : pick < 7 ? Tear::kDropUnacked : Tear::kRandomBeats;
}

// Drive power_fail_n low for a number of cycles from the next one
void PowerHarness::pulse(uint64_t cycles) {
  glitch_start = env.cycle + 1;
  glitch_end = glitch_start + cycles;
}

// Reset the block, then offer a transfer on every port in the first cycle
void PowerHarness::reset_with_accesses() {
  env.dispatch_hook = nullptr;
  env.assert_reset();
  env.run(env.rng.uniform(2, 20));
  env.power_good = true;
  falling_ = false;
  armed_ = false;
  env.quiesce_allowed = false;
  env.summary_may_use_reserve = false;
  env.reset_models();
  env.release_reset();

  Desc early = env.range_desc(false, env.chunks[0], 0, 1);
  env.host.push(early);
  uint16_t stray_tag = (uint16_t)env.rng.uniform(0, 0x7FF);
  env.flash.stray.push_back(ProgRequest{0x12345678u, 0, 0, 0, stray_tag});
  GcReq bad{0x42, env.chunks[0] << 5, 0x0BADBADBu, 0x0BADBADBu};
  env.host.push_gc(bad);
  env.apb.start(false, reg::kId, 0, 0);
  env.step();
  if (env.host.desc_fire) env.report.fail("descriptor accepted in the first cycle after reset");
  env.run_until([&] { return env.apb.done; }, 10, "the first APB read after reset");
  if (env.apb.rdata != reg::kIdValue || env.apb.slverr)
    env.report.fail("first APB read after reset returned 0x%08x slverr %d", env.apb.rdata, env.apb.slverr);
  uint64_t until = env.cycle + 200;
  env.run_until([&] { return env.cycle >= until; }, 300, "200 cycles after reset");
  if (!env.flash.stray.empty()) env.report.fail("stray program completion not taken within 200 cycles after reset");
  if (env.host.gc_queued() != 1) env.report.fail("GC request taken after reset before replay");
  if (!env.model->commands().empty()) env.report.fail("descriptor accepted after reset before replay");
  bool unknown = false, gc_error = false;
  for (const ErrlogEntry& entry : env.read_errlog()) {
    unknown |= entry.code == reg::kErrUnknownProgTag && entry.detail == stray_tag;
    gc_error |= entry.code == reg::kErrGc && entry.detail == bad.tag;
  }
  if (!unknown) env.report.fail("no UNKNOWN_PROG_TAG entry for program tag %u after reset", stray_tag);
  if (gc_error) env.report.fail("GC_ERROR entry for GC tag 0x%02x before replay", bad.tag);

  // Withdraw the waiting GC request, since this harness offers none during replay
  env.host.reset();
  env.report.note("reset with an access on every port in its first cycle");
}

// Bring-up with a fresh journal

void PowerHarness::start_lpns() {
  lpns.clear();
  for (uint32_t chunk : env.chunks)
    for (uint32_t mu = 0; mu < kChunkMus; mu++) lpns.push_back((chunk << 5) | mu);
}

void PowerHarness::start(size_t chunk_count, bool random_ring) {
  env.power_up();
  env.reset_models();
  env.pick_chunks(chunk_count);
  env.init_table();
  start_lpns();
  if (random_ring) {
    std::vector<Beat> ring(kRingBeats);
    for (Beat& beat : ring)
      for (uint32_t& word : beat.w) word = (uint32_t)env.rng.next();
    env.dram.load_ring(ring);
  }
  env.bring_up(false);
  head_off = env.head_off;
  head_seq = env.head_seq;
  env.fw_head_off = head_off;
  copy.clear();
  for (uint32_t lpn : lpns) {
    copy[lpn] = env.model->initial(lpn);
    if (copy[lpn] != kPpaNone) ppas_[copy[lpn]];
  }
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn);
}

// Bring a block up with no journal, for the test to write one
void PowerHarness::start_cold(size_t chunk_count) {
  env.power_up();
  env.pick_chunks(chunk_count);
  env.init_table();
  start_lpns();
  head_off = env.head_off;
  head_seq = env.head_seq;
  fabricate_off = head_off;
  fabricate_seq = head_seq;
  env.fw_head_off = head_off;
  copy.clear();
  for (uint32_t lpn : lpns) {
    copy[lpn] = env.model->initial(lpn);
    if (copy[lpn] != kPpaNone) ppas_[copy[lpn]];
  }
  env.power_off();
}

// Write a record at the end of the fabricated journal
uint32_t PowerHarness::place(const std::vector<Beat>& record) {
  uint32_t offset = fabricate_off;
  for (size_t i = 0; i < record.size(); i++)
    env.dram.write_beat(env.jnl_base + 16ull * ((offset + i) % kRingBeats), record[i]);
  fabricate_off = (offset + (uint32_t)record.size()) % kRingBeats;
  fabricate_seq++;
  return offset;
}

// Start replay from the firmware head on a block that is out of reset
bool PowerHarness::replay_start() {
  env.apb_write(reg::kL2pBaseLo, (uint32_t)env.l2p_base & 0xFFFFF000u);
  env.apb_write(reg::kL2pBaseHi, (uint32_t)(env.l2p_base >> 32) & 0xFF);
  env.apb_write(reg::kJnlBaseLo, (uint32_t)env.jnl_base & 0xFFFFF000u);
  env.apb_write(reg::kJnlBaseHi, (uint32_t)(env.jnl_base >> 32) & 0xFF);
  env.apb_write(reg::kHeadOff, head_off);
  env.apb_write(reg::kHeadSeqLo, (uint32_t)head_seq);
  env.apb_write(reg::kHeadSeqHi, (uint32_t)(head_seq >> 32));
  env.apb_write(BZA_REG_IRQ_ENABLE, BZA_IRQ_ALL_MASK);
  if (!env.ok()) return false;
  replay_busy_ = true;
  env.apb_write(reg::kCtrl, BZA_CTRL_REPLAY_START_MASK);
  return env.ok();
}

// Firmware checkpoint

bool PowerHarness::read_ring_record(uint32_t offset, uint64_t seq, RingRecord* record) {
  Beat header = env.dram.read_beat(env.jnl_base + 16ull * offset);
  uint32_t length = (header.w[0] >> 12) & 0xFFF;
  if ((header.w[0] & 0xFF) != 0xA7 || header_seq(header) != seq || length < 2 || length != implied_length(header))
    return false;
  record->beats.clear();
  for (uint32_t i = 0; i < length; i++)
    record->beats.push_back(env.dram.read_beat(env.jnl_base + 16ull * ((offset + i) % kRingBeats)));
  if (record->beats.back().w[0] != beats_crc(record->beats, length - 1)) return false;
  record->offset = offset;
  record->length = length;
  record->seq = seq;
  record->type = (header.w[0] >> 8) & 3;
  record->flags = (header.w[0] >> 10) & 3;
  record->count = (header.w[0] >> 24) & 0x3F;
  record->aux = header.w[1];
  return true;
}

std::vector<Release> PowerHarness::releases_of(const Table& table, const RingRecord& record) const {
  std::vector<Release> releases;
  Table scratch;
  if (record.type == kRecCommit) {
    for (uint32_t i = 0; i < record.count; i++) scratch[record.aux + i] = table_at(table, record.aux + i);
  } else if (record.type == kRecGc) {
    scratch[record.aux] = table_at(table, record.aux);
  }
  apply_record(scratch, record, &releases);
  return releases;
}

// Move the head over applied records whose releases have all been taken
//
// A record's releases that are still queued in the block when power fails are
// lost, so the head must not pass a record before firmware has taken them.
bool PowerHarness::checkpoint() {
  if (!checkpoints_enabled || !env.power_good || !env.ok()) return false;
  take_releases();
  uint64_t applied = env.apb_read64(reg::kAppliedSeqLo);
  if (!env.ok() || !env.power_good) return false;
  Table updated = copy;
  uint32_t offset = head_off;
  uint64_t seq = head_seq;
  while (seq < applied) {
    RingRecord record;
    if (!read_ring_record(offset, seq, &record)) {
      env.report.fail("checkpoint: no valid record seq 0x%" PRIx64 " at offset %u below APPLIED_SEQ 0x%" PRIx64, seq,
                      offset, applied);
      return false;
    }
    bool taken = true;
    for (const Release& release : releases_of(updated, record)) taken &= delivered_.count({release.seq, release.ppa}) != 0;
    if (!taken) break;
    apply_record(updated, record, nullptr);
    offset = (offset + record.length) % kRingBeats;
    seq++;
  }
  if (seq == head_seq) return true;

  // Keep the new copy, then tell the block
  copy.swap(updated);
  head_off = offset;
  head_seq = seq;
  env.fw_head_off = offset;
  env.apb_write(reg::kHeadSeqLo, (uint32_t)seq);
  env.apb_write(reg::kHeadSeqHi, (uint32_t)(seq >> 32));
  env.apb_write(reg::kHeadOff, offset);
  if (env.ok()) env.flash.reuse_head_seq = seq;
  return true;
}

void PowerHarness::enable_reuse(double chance) {
  env.flash.reuse = true;
  env.flash.reuse_chance = chance;
  env.flash.reuse_head_seq = head_seq;
  env.flash.on_grant = [this](uint32_t ppa) { on_grant(ppa); };
}

// Check a grant of a PPA seen before, and start its new life
void PowerHarness::on_grant(uint32_t ppa) {
  take_releases();
  auto it = ppas_.find(ppa);
  if (it == ppas_.end()) return;
  PpaInfo& info = it->second;
  if (info.released.empty()) {
    env.report.fail("data corruption: PPA 0x%08x granted again while it is mapped or in flight", ppa);
    return;
  }
  uint64_t last = info.released.rbegin()->first;
  if (last >= head_seq)
    env.report.fail("data corruption: PPA 0x%08x granted again with the head at seq 0x%" PRIx64
                    ", before it passed the releasing record 0x%" PRIx64,
                    ppa, head_seq, last);
  info.released.clear();
  info.may_be_lost = false;
  info.reuses++;
  info.reused_at = head_seq;
  reused_in_epoch_.insert(ppa);
  stats.reused++;
}

// Random traffic with checkpoints, until the time is up or power is cut

void PowerHarness::traffic(uint64_t cycles, uint64_t checkpoint_period) {
  uint64_t end = env.cycle + cycles;
  uint64_t next_checkpoint = env.cycle + checkpoint_period;
  while (env.ok() && env.cycle < end && !falling_) {
    if (env.power_good && env.host.queued() < 3) {
      uint64_t when = env.cycle;
      for (int i = 0; i < 4; i++) env.host.push(env.random_desc(reads, invalid), when += env.rng.uniform(1, max_gap));
    }
    if (env.power_good && env.rng.chance(gc_rate * 32) && env.host.gc_queued() < 2) {
      GcReq req;
      if (env.random_gc(&req, 0.05)) env.host.push_gc(req);
    }
    env.run(32);
    if (env.ok() && env.cycle >= next_checkpoint) {
      checkpoint();
      next_checkpoint = env.cycle + checkpoint_period;
    }
  }
}

// Accounting after a cut

void PowerHarness::take_releases() {
  for (; release_index_ < env.release_log.size(); release_index_++) {
    const ExpectedRelease& taken = env.release_log[release_index_];
    delivered_.insert({taken.seq, taken.ppa});
    note_release(Release{taken.ppa, taken.reason, taken.seq});
  }
}

void PowerHarness::note_release(const Release& release) {
  PpaInfo& info = ppas_[release.ppa];
  if (info.reuses && release.seq < info.reused_at) {
    env.report.fail("data corruption: PPA 0x%08x released by record 0x%" PRIx64
                    " after it was granted again with the head at seq 0x%" PRIx64,
                    release.ppa, release.seq, info.reused_at);
    return;
  }
  auto it = info.released.find(release.seq);
  if (it != info.released.end()) {
    if (it->second != release.reason)
      env.report.fail("data corruption: PPA 0x%08x released by record 0x%" PRIx64 " with reasons %u and %u",
                      release.ppa, release.seq, it->second, release.reason);
    return;
  }
  if (!info.released.empty())
    env.report.fail("data corruption: PPA 0x%08x released by record 0x%" PRIx64 " and again by record 0x%" PRIx64,
                    release.ppa, info.released.begin()->first, release.seq);
  info.released[release.seq] = release.reason;
}

// Take the epoch's ledger, releases and commands before the block is replaced
void PowerHarness::ingest_epoch(bool lenient) {
  env.model->for_each_ppa([&](uint32_t ppa, PpaState state) {
    PpaInfo& info = ppas_[ppa];
    bool in_flight = state != PpaState::kMapped && state != PpaState::kReleasePending && state != PpaState::kReleased;
    if (lenient && in_flight) info.may_be_lost = true;
  });
  take_releases();
  epoch_has_durable_ = !env.record_log.empty();
  epoch_durable_end_ = epoch_has_durable_ ? env.record_log.back().seq + 1 : 0;
  epoch_commands_.clear();
  for (const auto& command : env.model->commands()) {
    if (command->desc.read || !command->valid) continue;
    epoch_commands_.push_back(EpochCommand{command->desc.lpn, command->desc.count, command->ppa, command->all_ppas,
                                           command->committed, command->seq,
                                           command->cpl_presented != UINT64_MAX});

    // Drop the PPAs that this command gave up and the back end granted again
    EpochCommand& kept = epoch_commands_.back();
    auto stale = [&](uint32_t ppa) {
      return reused_in_epoch_.count(ppa) && env.model->ppa_owner(ppa) != command.get();
    };
    kept.all_ppas.erase(std::remove_if(kept.all_ppas.begin(), kept.all_ppas.end(), stale), kept.all_ppas.end());
    if (std::any_of(kept.ppa.begin(), kept.ppa.end(), stale)) kept.ppa.clear();
  }
  reused_in_epoch_.clear();
}

void PowerHarness::check_ledger(const std::unordered_set<uint32_t>& mapped) {
  int reported = 0;
  int lost = 0;
  for (const auto& entry : ppas_) {
    bool is_mapped = mapped.count(entry.first) != 0;
    bool released = !entry.second.released.empty();
    if (entry.second.reuses) stats.reused_checked++;
    if (is_mapped && released && reported++ < 8)
      env.report.fail("data corruption: PPA 0x%08x is mapped after replay and was released by record 0x%" PRIx64,
                      entry.first, entry.second.released.begin()->first);
    if (!is_mapped && !released) {
      if (entry.second.may_be_lost)
        lost++;
      else if (reported++ < 8)
        env.report.fail("data corruption: PPA 0x%08x is neither mapped nor released after replay", entry.first);
    }
  }
  for (uint32_t ppa : mapped)
    if (!ppas_.count(ppa) && reported++ < 8)
      env.report.fail("data corruption: replayed table maps PPA 0x%08x that the block never held", ppa);
  stats.lost_ppas = lost;
}

// Replay and its checks

void PowerHarness::observe_replay() {
  for (const WriteBurst& burst : env.dram.done_writes) {
    if (burst.id == 0 && falling_) {
      journal_writes_in_replay++;
      continue;
    }
    if (burst.id != 2) {
      env.report.fail("write ID %u at 0x%010" PRIx64 " during replay, expected ID 2", burst.id, burst.addr);
      continue;
    }
    if (env.dram.in_ring(burst.addr)) {
      uint32_t offset = (uint32_t)((burst.addr - env.jnl_base) >> 4);
      uint32_t distance = (offset + kRingBeats - walk.stop_off) % kRingBeats;
      if (distance + burst.beats > zero_beats_expected && !zero_outside_reported++)
        env.report.fail("data corruption: replay wrote ring beats %u to %u, outside the %" PRIu64
                        " beats from the stop point %u to the head %u",
                        offset, offset + burst.beats - 1, zero_beats_expected, walk.stop_off, head_off);
      zero_bursts++;
      zero_beats_written += burst.beats;
      continue;
    }
    uint64_t chunk = (burst.addr - env.l2p_base) >> 7;
    if (!replay_chunks.count((uint32_t)chunk))
      env.report.fail("replay wrote the L2P table at 0x%010" PRIx64 ", outside every replayed record", burst.addr);
    table_writes++;
  }
  for (const ReadBurst& burst : env.dram.done_reads) {
    if (env.dram.in_ring(burst.addr))
      ring_reads++;
    else
      table_reads++;
  }
  if (env.host.rel_fire) {
    Release seen{env.host.rel_ppa, env.host.rel_reason, env.host.rel_seq};
    note_release(seen);
    delivered_.insert({seen.seq, seen.ppa});
    auto queue = replay_expected.find(seen.seq);
    if (queue == replay_expected.end() || queue->second.empty()) {
      env.report.fail("data corruption: replay released PPA 0x%08x reason %u seq 0x%" PRIx64
                      ", which no replayed record releases",
                      seen.ppa, seen.reason, seen.seq);
    } else if (!(queue->second.front() == seen)) {
      const Release& front = queue->second.front();
      env.report.fail("data corruption: replay released PPA 0x%08x reason %u seq 0x%" PRIx64
                      ", expected PPA 0x%08x reason %u next from that record",
                      seen.ppa, seen.reason, seen.seq, front.ppa, front.reason);
      auto match = std::find(queue->second.begin(), queue->second.end(), seen);
      if (match != queue->second.end()) queue->second.erase(match);
    } else {
      queue->second.pop_front();
      replay_released++;
    }
  }
  if (env.host.desc_fire) env.report.fail("descriptor accepted during replay");
  if (env.host.cpl_fire) env.report.fail("completion tag 0x%04x during replay", env.host.cpl.tag);
  if (env.flash.grant_fire || env.flash.req_fire) env.report.fail("PPA grant or program request during replay");
  if (env.host.gc_rsp_fire) env.report.fail("GC response during replay");
}

// Replay until a replay runs to its end, then check it; true when checked
bool PowerHarness::recover(bool cut_in_replay, bool reopen) {
  if (env.report.stopped()) return false;
  bool lenient = last_cut_lenient;
  last_cut_lenient = false;
  if (!skip_ingest_once) ingest_epoch(lenient);
  skip_ingest_once = false;
  env.dispatch_hook = nullptr;

  Walk first;
  bool have_first = false;
  for (int attempt = 0; attempt < 16; attempt++) {
    ring_before = env.dram.ring_image();
    walk = walk_ring(ring_before, head_off, head_seq);
    if (have_first && (walk.stop_off != first.stop_off || walk.stop_seq != first.stop_seq))
      env.report.fail("data corruption: after a cut in replay the ring walks to seq 0x%" PRIx64 " offset %u, before it "
                      "walked to seq 0x%" PRIx64 " offset %u",
                      walk.stop_seq, walk.stop_off, first.stop_seq, first.stop_off);
    if (!have_first) {
      first = walk;
      have_first = true;
      if (epoch_has_durable_ && walk.stop_seq < epoch_durable_end_)
        env.report.fail("data corruption: record seq 0x%" PRIx64 " was durable before the cut, but the ring from head "
                        "0x%" PRIx64 " (offset %u) holds good records only to seq 0x%" PRIx64 " (stop reason %u)",
                        epoch_durable_end_ - 1, head_seq, head_off, walk.stop_seq, walk.reason);
      for (const EpochCommand& command : epoch_commands_)
        if (command.posted && command.committed && command.seq >= walk.stop_seq)
          env.report.fail("data corruption: write LPN 0x%08x seq 0x%" PRIx64 " completed before the cut but is not in "
                          "the journal",
                          command.lpn, command.seq);
    }

    // Expect the table and releases of the walk
    Table expected = copy;
    std::unordered_map<uint32_t, uint64_t> writer;
    std::vector<Release> releases;
    replay_chunks.clear();
    for (const RingRecord& record : walk.records) {
      apply_record(expected, record, &releases, &writer);
      if (record.type != kRecRelease) replay_chunks.insert(record.aux >> 5);
    }
    replay_expected.clear();
    for (const Release& release : releases) replay_expected[release.seq].push_back(release);
    replay_release_count = releases.size();
    replay_released = 0;
    zero_bursts = ring_reads = table_reads = table_writes = zero_beats_written = journal_writes_in_replay = 0;
    zero_outside_reported = 0;
    zero_beats_expected = walk.full_lap                   ? 0
                          : walk.records.empty()          ? kRingBeats
                                                          : (head_off + kRingBeats - walk.stop_off) % kRingBeats;

    // Power up a new block on the kept ring and restore the checkpoint
    if (keep_dut_once)
      env.dram.volatile_seed = env.rng.next() | 1;
    else
      env.power_on(env.rng.next());
    keep_dut_once = false;
    for (uint32_t lpn : lpns) env.dram.write_word(env.l2p_base + 4ull * lpn, table_at(copy, lpn));
    env.reset_models();
    env.dispatch_hook = [this] { observe_replay(); };
    stats.replays++;
    if (!replay_start()) return false;
    if (after_replay_start) after_replay_start();

    // Draw a cut at some point of the walk
    if (replay_backpressure >= 0) env.dram.backpressure = replay_backpressure;
    bool cut_planned = !replay_cut_plan.empty() || (cut_in_replay && attempt < 3 && env.rng.chance(replay_cut_chance));
    reset_requested = false;
    if (cut_planned) {
      int planned_kind = replay_cut_kind;
      int planned_point = replay_cut_point;
      if (!replay_cut_plan.empty()) {
        planned_point = replay_cut_plan.front().first;
        planned_kind = replay_cut_plan.front().second;
        replay_cut_plan.pop_front();
      }
      CutKind kind = planned_kind == 0 ? CutKind::kWarned
                     : planned_kind == 1 ? CutKind::kHard
                     : env.rng.chance(0.5) ? CutKind::kWarned
                                           : CutKind::kHard;
      reset_requested = planned_kind == 2;
      uint32_t point = planned_point >= 0 ? (uint32_t)planned_point : env.rng.uniform(0, 4);
      uint64_t base = env.cycle;
      uint64_t reads_at = env.rng.uniform(1, (uint32_t)std::max<size_t>(1, walk.records.size() / 2 + 1));
      uint64_t applies_at = env.rng.uniform(1, (uint32_t)std::max<size_t>(1, replay_chunks.size()));
      uint64_t releases_at = env.rng.uniform(1, (uint32_t)std::max<size_t>(1, releases.size()));
      uint64_t zero_at = env.rng.uniform(0, (uint32_t)(zero_beats_expected / 16));
      uint64_t cycle_at = base + env.rng.uniform(1, 300 + 300 * (uint32_t)walk.records.size());
      kind_ = kind;
      tear_ = random_tear();
      bool* requested = &reset_requested;
      bool resetting = reset_requested;
      *requested = false;
      replay_trigger = [=]() {
        bool now = false;
        switch (point) {
          case 0: now = env.cycle >= cycle_at; break;
          case 1: now = ring_reads >= reads_at; break;
          case 2: now = table_reads >= applies_at; break;
          case 3: now = replay_released >= releases_at; break;
          default: now = zero_bursts > zero_at; break;
        }
        if (now && resetting) *requested = true;
        return now;
      };
    } else {
      replay_trigger = nullptr;
    }

    // Wait for the end of the walk and of its releases
    bool done = false;
    uint64_t limit = env.cycle + 60000 + 600ull * walk.records.size() + 3ull * zero_beats_expected;
    uint64_t done_cycle = 0;
    while (env.ok() && env.cycle < limit) {
      env.run(48);
      if (falling_ || !env.ok() || reset_requested) break;
      uint32_t status = env.apb_read(reg::kStatus);
      if ((status & BZA_STATUS_REPLAY_DONE_MASK) && done_cycle == 0) done_cycle = env.cycle;
      if (done_cycle && (replay_released >= replay_release_count || env.cycle > done_cycle + 20000)) {
        done = true;
        break;
      }
    }
    if (reset_requested && env.ok()) {
      replay_busy_ = false;
      replay_trigger = nullptr;
      env.dispatch_hook = nullptr;
      stats.cuts++;
      stats.in_replay++;
      reset_with_accesses();
      release_index_ = env.release_log.size();
      reset_requested = false;
      keep_dut_once = true;
      continue;
    }
    if (falling_) {
      bool finished = false;
      finish_warned_cut([&] {
        // Replay may have finished before the power failure was taken, which then writes a summary
        uint32_t status = env.apb_read(reg::kStatus);
        uint32_t reason = BZA_FIELD_GET(status, BZA_STATUS_REPLAY_STOP);
        uint64_t stop_seq = env.apb_read64(BZA_REG_REPLAY_STOP_SEQ_LO);
        finished = reason != kStopPowerFail && (status & BZA_STATUS_REPLAY_DONE_MASK) &&
                   zero_beats_written >= zero_beats_expected;
        if (!finished && reason != kStopPowerFail)
          env.report.fail("power failure during replay left STATUS 0x%08x, expected stop reason 7", status);
        if (!finished && (stop_seq < head_seq || stop_seq > walk.stop_seq))
          env.report.fail("power failure during replay left REPLAY_STOP_SEQ 0x%" PRIx64 " outside the walk 0x%" PRIx64
                          " to 0x%" PRIx64,
                          stop_seq, head_seq, walk.stop_seq);
        if (!finished && journal_writes_in_replay)
          env.report.fail("power failure during replay wrote %" PRIu64 " journal bursts", journal_writes_in_replay);
      });
      if (!cut_happened()) return false;
      if (finished) {
        env.report.note("replay finished before the power failure was taken, so the walk now ends with its summary");
        have_first = false;
      }
    }
    if (cut_happened()) {
      replay_busy_ = false;
      replay_trigger = nullptr;
      env.dispatch_hook = nullptr;
      for (; release_index_ < env.release_log.size(); release_index_++) {
        const ExpectedRelease& taken = env.release_log[release_index_];
        delivered_.insert({taken.seq, taken.ppa});
      }
      continue;
    }
    if (!done) {
      if (env.ok()) {
        uint32_t status = env.apb_read(reg::kStatus);
        uint32_t stop_off = env.apb_read(BZA_REG_REPLAY_STOP_OFF);
        uint64_t stop_seq = env.apb_read64(BZA_REG_REPLAY_STOP_SEQ_LO);
        env.report.fail("replay did not finish: STATUS 0x%08x REPLAY_STOP_OFF %u REPLAY_STOP_SEQ 0x%" PRIx64
                        "; expected stop at offset %u seq 0x%" PRIx64 " after %zu records from head %u seq 0x%" PRIx64
                        "; %zu of %zu releases seen, %" PRIu64 " of %" PRIu64 " zero beats written",
                        status, stop_off, stop_seq, walk.stop_off, walk.stop_seq, walk.records.size(), head_off,
                        head_seq, replay_released, replay_release_count, zero_beats_written, zero_beats_expected);
      }
      return false;
    }
    replay_trigger = nullptr;
    replay_busy_ = false;
    release_index_ = env.release_log.size();
    uint32_t longest = 0;
    for (const RingRecord& record : walk.records) longest = std::max(longest, record.length);
    env.report.note("cut %d replayed %zu records (longest %u beats) from seq 0x%" PRIx64 ", stop reason %u at offset "
                    "%u, %zu releases, %" PRIu64 " beats zeroed",
                    stats.cuts, walk.records.size(), longest, head_seq, walk.reason, walk.stop_off,
                    replay_release_count, zero_beats_written);
    check_replay(expected, writer);
    stats.records_replayed += walk.records.size();
    stats.reasons[walk.reason]++;
    if (reopen && env.ok()) resume();
    return env.ok();
  }
  env.report.fail("too many cuts in one replay");
  return false;
}

void PowerHarness::check_replay(const Table& expected, const std::unordered_map<uint32_t, uint64_t>& writer) {
  env.run(64);
  env.dispatch_hook = nullptr;
  if (!env.ok()) return;

  // Registers of the stop point
  uint32_t status = env.apb_read(reg::kStatus);
  uint32_t reason = BZA_FIELD_GET(status, BZA_STATUS_REPLAY_STOP);
  uint32_t stop_off = env.apb_read(BZA_REG_REPLAY_STOP_OFF) & 0x3FFF;
  uint64_t stop_seq = env.apb_read64(BZA_REG_REPLAY_STOP_SEQ_LO);
  if (reason != walk.reason || stop_off != walk.stop_off || stop_seq != walk.stop_seq) {
    std::string detail;
    for (const RingRecord& record : walk.records)
      if (record.offset == stop_off) {
        char line[200];
        const Beat& header = record.beats[0];
        snprintf(line, sizeof(line), "; the record there is good: header %08x_%08x_%08x_%08x, %u beats",
                 header.w[3], header.w[2], header.w[1], header.w[0], record.length);
        detail = line;
      }
    env.report.fail("data corruption: replay stopped at offset %u seq 0x%" PRIx64 " reason %u, expected offset %u seq "
                    "0x%" PRIx64 " reason %u (failing checks 0x%02x)%s",
                    stop_off, stop_seq, reason, walk.stop_off, walk.stop_seq, walk.reason, walk.failing,
                    detail.c_str());
  }
  if ((status & (BZA_STATUS_REPLAY_BUSY_MASK | BZA_STATUS_FATAL_MASK | BZA_STATUS_PF_TAKEN_MASK)) ||
      !(status & BZA_STATUS_REPLAY_DONE_MASK))
    env.report.fail("STATUS 0x%08x after replay, expected REPLAY_DONE only", status);
  uint32_t tail = env.apb_read(reg::kTailOff) & 0x3FFF;
  uint64_t next = env.apb_read64(reg::kNextSeqLo);
  uint32_t durable_off = env.apb_read(reg::kDurableOff) & 0x3FFF;
  uint64_t durable_seq = env.apb_read64(reg::kDurableSeqLo);
  uint32_t applied_off = env.apb_read(reg::kAppliedOff) & 0x3FFF;
  uint64_t applied_seq = env.apb_read64(reg::kAppliedSeqLo);
  if (tail != walk.stop_off || durable_off != walk.stop_off || applied_off != walk.stop_off || next != walk.stop_seq ||
      applied_seq != walk.stop_seq || durable_seq != walk.stop_seq - 1)
    env.report.fail("after replay TAIL_OFF %u DURABLE_OFF %u APPLIED_OFF %u NEXT_SEQ 0x%" PRIx64 " DURABLE_SEQ 0x%" PRIx64
                    " APPLIED_SEQ 0x%" PRIx64 ", expected offset %u and seq 0x%" PRIx64 " (durable one less)",
                    tail, durable_off, applied_off, next, durable_seq, applied_seq, walk.stop_off, walk.stop_seq);
  uint32_t replayed = env.apb_read(BZA_REG_CNT_REPLAYED);
  if (replayed != walk.records.size())
    env.report.fail("CNT_REPLAYED %u, expected %zu records", replayed, walk.records.size());
  uint32_t irq = env.apb_read(reg::kIrqStatus);
  if (!(irq & BZA_IRQ_REPLAY_DONE_MASK)) env.report.fail("IRQ_STATUS 0x%08x after replay, REPLAY_DONE clear", irq);
  bool logged = false;
  for (const ErrlogEntry& entry : env.read_errlog())
    logged |= entry.code == BZA_ERR_REPLAY_STOP &&
              BZA_FIELD_GET(entry.detail, BZA_ERRLOG_DETAIL_REASON) == walk.reason &&
              BZA_FIELD_GET(entry.detail, BZA_ERRLOG_DETAIL_OFF) == walk.stop_off;
  if (!logged)
    env.report.fail("no REPLAY_STOP entry with reason %u offset %u in the error log", walk.reason, walk.stop_off);

  // Releases of every replayed record, each once
  if (replay_released != replay_release_count)
    env.report.fail("data corruption: replay made %zu of the %zu releases of its records", replay_released,
                    replay_release_count);

  // Table against the walk
  std::unordered_set<uint32_t> mapped;
  int reported = 0;
  Table table;
  for (uint32_t lpn : lpns) {
    uint32_t seen = env.dram.read_word(env.l2p_base + 4ull * lpn);
    table[lpn] = seen;
    uint32_t want = table_at(expected, lpn);
    if (seen != want && reported++ < 8)
      env.report.fail("data corruption: replayed L2P entry of LPN 0x%08x is 0x%08x, expected 0x%08x", lpn, seen, want);
    if (seen == kPpaNone) continue;
    if (!mapped.insert(seen).second && reported++ < 8)
      env.report.fail("data corruption: PPA 0x%08x mapped twice after replay", seen);
  }

  // Every command all or nothing
  std::unordered_map<uint32_t, uint64_t> commit_of;
  for (const RingRecord& record : walk.records)
    if (record.type == kRecCommit) {
      uint32_t offset = record.aux & 31;
      for (uint32_t i = 0; i < record.count; i++)
        commit_of[record.beats[1 + ((offset + i) >> 2) - (offset >> 2)].w[(offset + i) & 3]] = record.seq;
    }
  for (const EpochCommand& command : epoch_commands_) {
    if (command.committed && command.seq < head_seq) continue;
    auto commit = command.ppa.empty() ? commit_of.end() : commit_of.find(command.ppa[0]);
    if (commit != commit_of.end()) {
      for (uint32_t i = 0; i < command.count; i++) {
        uint32_t lpn = command.lpn + i;
        auto last = writer.find(lpn);
        bool later = last != writer.end() && last->second > commit->second;
        if (table[lpn] != command.ppa[i] && !later && reported++ < 8)
          env.report.fail("data corruption: write LPN 0x%08x count %u seq 0x%" PRIx64 " is partly replayed: LPN 0x%08x "
                          "holds 0x%08x, not 0x%08x",
                          command.lpn, command.count, commit->second, lpn, table[lpn], command.ppa[i]);
      }
    } else {
      for (uint32_t ppa : command.all_ppas)
        if (mapped.count(ppa) && reported++ < 8)
          env.report.fail("data corruption: write LPN 0x%08x count %u has no COMMIT record in the journal but maps PPA "
                          "0x%08x",
                          command.lpn, command.count, ppa);
    }
  }

  // Ring zeroed from the stop point to the head, nothing else changed
  std::vector<Beat> ring = env.dram.ring_image();
  uint32_t zero_start = walk.stop_off;
  int ring_errors = 0;
  for (uint32_t k = 0; k < kRingBeats; k++) {
    uint32_t offset = (zero_start + k) % kRingBeats;
    bool zero = k < zero_beats_expected;
    const Beat& beat = ring[offset];
    const Beat& before = ring_before[offset];
    bool same = beat.w[0] == before.w[0] && beat.w[1] == before.w[1] && beat.w[2] == before.w[2] &&
                beat.w[3] == before.w[3];
    bool empty = !beat.w[0] && !beat.w[1] && !beat.w[2] && !beat.w[3];
    if ((zero ? !empty : !same) && ring_errors++ < 4)
      env.report.fail("ring beat %u after replay is %08x_%08x_%08x_%08x, expected %s (stop %u, head %u)", offset,
                      beat.w[3], beat.w[2], beat.w[1], beat.w[0], zero ? "zero" : "unchanged", walk.stop_off, head_off);
  }

  check_ledger(mapped);
}

// Open the intake on the replayed state with a fresh model
void PowerHarness::resume(bool move_head) {
  env.head_off = walk.stop_off;
  env.reset_models();
  env.model->start(walk.stop_seq, walk.stop_off, BZA_RETRY_LIMIT_RESET);
  env.journal_start_off = walk.stop_off;
  env.journal_start_seq = walk.stop_seq;
  env.parse_off = walk.stop_off;
  for (uint32_t lpn : lpns) env.model->set_initial(lpn, env.dram.read_word(env.l2p_base + 4ull * lpn));
  env.fw_head_off = head_off;
  if (move_head) checkpoint();

  // Check the firmware decoder against the replayed table
  if (head_seq == walk.stop_seq) {
    int reported = 0;
    for (uint32_t lpn : lpns) {
      uint32_t seen = env.model->initial(lpn);
      if (table_at(copy, lpn) != seen && reported++ < 4)
        env.report.fail("firmware copy of LPN 0x%08x is 0x%08x after the checkpoint, the table holds 0x%08x", lpn,
                        table_at(copy, lpn), seen);
    }
  }
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn);
}

// One cut in traffic, then replay with its checks
bool PowerHarness::power_cycle(CutKind kind, uint64_t at, Tear tear, bool cut_in_replay) {
  arm_cut(kind, at, tear);
  env.run_until([&] { return falling_ || cut_happened(); }, at - env.cycle + 10, "the cut");
  if (falling_) finish_warned_cut();
  if (!cut_happened()) return false;
  return recover(cut_in_replay);
}

// Directed helpers

Desc write_desc(Env& env, uint32_t chunk, uint32_t offset, uint32_t count) {
  return env.range_desc(false, chunk, offset, count);
}

void print_stats(Env& env, const CutStats& stats) {
  env.report.note("%d cuts (%d warned, %d hard, %d during replay), %d replays, %d with journal beats in flight, "
                  "%" PRIu64 " records replayed, worst quiesce %" PRIu64 " cycles, stop reasons 1-5: %d %d %d %d %d, "
                  "%d PPAs lost in hard cuts",
                  stats.cuts, stats.warned, stats.hard, stats.in_replay, stats.replays, stats.torn,
                  stats.records_replayed, stats.worst_quiesce, stats.reasons[1], stats.reasons[2], stats.reasons[3],
                  stats.reasons[4], stats.reasons[5], stats.lost_ppas);
  if (stats.reused)
    env.report.note("%" PRIu64 " released PPAs granted again, %d checks of a reused PPA after replay", stats.reused,
                    stats.reused_checked);
}



uint64_t plus_value(Env& env, const char* name, uint64_t fallback) {
  std::string prefix = std::string("+") + name + "=";
  for (const std::string& arg : env.plusargs)
    if (arg.compare(0, prefix.size(), prefix) == 0) return strtoull(arg.c_str() + prefix.size(), nullptr, 0);
  return fallback;
}

// Record builders for a journal written by the test

std::vector<Beat> commit_record(uint64_t seq, uint32_t lpn, const std::vector<uint32_t>& ppas) {
  uint32_t offset = lpn & 31;
  uint32_t count = (uint32_t)ppas.size();
  std::vector<Beat> payload;
  for (uint32_t group = offset >> 2; group <= (offset + count - 1) >> 2; group++) {
    Beat beat{{kPpaNone, kPpaNone, kPpaNone, kPpaNone}};
    for (uint32_t lane = 0; lane < 4; lane++) {
      uint32_t mu = 4 * group + lane;
      if (mu >= offset && mu < offset + count) beat.w[lane] = ppas[mu - offset];
    }
    payload.push_back(beat);
  }
  return make_record(kRecCommit, 0, count, lpn, seq, payload);
}

std::vector<Beat> gc_record(uint64_t seq, uint32_t lpn, uint32_t source, uint32_t destination, uint8_t tag) {
  return make_record(kRecGc, 0, 0, lpn, seq, {Beat{{source, destination, tag, 0}}});
}

std::vector<Beat> lanes(const std::vector<uint32_t>& ppas, uint32_t beats) {
  std::vector<Beat> payload(beats, Beat{{kPpaNone, kPpaNone, kPpaNone, kPpaNone}});
  for (size_t i = 0; i < ppas.size(); i++) payload[i / 4].w[i % 4] = ppas[i];
  return payload;
}

std::vector<Beat> release_record(uint64_t seq, bool summary, const std::vector<Beat>& retired,
                                 const std::vector<Beat>& rolled, const std::vector<Beat>& dropped) {
  std::vector<Beat> payload = retired;
  payload.insert(payload.end(), rolled.begin(), rolled.end());
  payload.insert(payload.end(), dropped.begin(), dropped.end());
  uint32_t aux = (uint32_t)retired.size() | ((uint32_t)rolled.size() << 4) | ((uint32_t)dropped.size() << 16);
  return make_record(kRecRelease, summary ? 1 : 0, 0, aux, seq, payload);
}

// Every record type and size, across the ring end and a carry into the upper word

void test_power_replay_records(Env& env) {
  env.head_off = kRingBeats - 7;
  env.head_seq = (env.head_seq & ~0xFFFFFFFFull) | 0xFFFFFFFEull;
  PowerHarness harness(env);
  harness.start_cold(8);
  uint32_t next = 0x40000000u + (env.rng.uniform(0, 0xFF) << 16);
  auto fresh = [&](uint32_t count) {
    std::vector<uint32_t> ppas;
    for (uint32_t i = 0; i < count; i++) {
      harness.hold_ppa(next);
      ppas.push_back(next++);
    }
    return ppas;
  };
  uint32_t c0 = env.chunks[0] << 5, c1 = env.chunks[1] << 5;
  uint64_t& seq = harness.fabricate_seq;
  std::vector<uint32_t> first = fresh(5);
  harness.place(commit_record(seq, c0 + 3, first));
  harness.place(release_record(seq, false, lanes(fresh(2), 1), {}, {}));
  std::vector<uint32_t> moved = fresh(1);
  harness.place(gc_record(seq, c0 + 4, first[1], moved[0], 7));
  harness.place(gc_record(seq, c0 + 5, 0x0BAD0000u, fresh(1)[0], 8));
  harness.place(release_record(seq, false, {}, {}, {}));
  harness.place(commit_record(seq, c1, fresh(32)));
  uint32_t rolled = (uint32_t)plus_value(env, "rolled_beats", 8);
  harness.place(release_record(seq, false, {}, lanes(fresh(4 * rolled - 2), rolled), {}));
  harness.place(release_record(seq, true, lanes(fresh(5), 2), lanes(fresh(300), 79), lanes(fresh(3), 1)));
  harness.place(commit_record(seq, c0 + 31, fresh(1)));

  // Leave a record of the previous lap after the journal
  uint32_t stale_off = harness.fabricate_off;
  std::vector<Beat> stale = gc_record(seq - kRingBeats, c0 + 2, 1, 2, 9);
  for (size_t i = 0; i < stale.size(); i++)
    env.dram.write_beat(env.jnl_base + 16ull * ((stale_off + i) % kRingBeats), stale[i]);
  env.report.note("journal of %" PRIu64 " records from offset %u seq 0x%" PRIx64 ", stale record at offset %u",
                  seq - harness.head_seq, harness.head_off, harness.head_seq, stale_off);
  if (!harness.recover(false)) return;
  if (harness.walk.reason != 4) env.report.fail("the walk of the test journal stops with reason %u, expected 4",
                                                harness.walk.reason);

  // Carry on with traffic and two more cuts
  harness.traffic(4000, 1500);
  if (!harness.power_cycle(CutKind::kWarned, env.cycle + 10, Tear::kKeepArrived, false)) return;
  harness.traffic(3000, 100000);
  harness.power_cycle(CutKind::kHard, env.cycle + 10, Tear::kRandomBeats, false);
  print_stats(env, harness.stats);
}

// A ring whose previous lap is left behind the tail

void test_power_replay_stale(Env& env) {
  env.head_off = kRingBeats - 300;
  PowerHarness harness(env);
  harness.start(8, false);

  // Fill every other lane of the ring with old two-beat records
  for (uint32_t k = 0; k + 1 < kRingBeats; k += 2) {
    uint32_t offset = (harness.head_off + k) % kRingBeats;
    std::vector<Beat> old = release_record(harness.head_seq - 20000 + k / 2, false, {}, {}, {});
    for (size_t i = 0; i < old.size(); i++)
      env.dram.write_beat(env.jnl_base + 16ull * ((offset + i) % kRingBeats), old[i]);
  }
  harness.checkpoints_enabled = false;
  for (int round = 0; round < 4 && env.ok(); round++) {
    harness.traffic(2500, 100000);
    CutKind kind = round % 2 ? CutKind::kHard : CutKind::kWarned;
    if (!harness.power_cycle(kind, env.cycle + 5, Tear::kKeepArrived, false)) return;
  }
  print_stats(env, harness.stats);
  if (harness.stats.reasons[4] == 0) env.report.note("no walk ended on an aligned stale record");
}

// Cuts while a journal record is half written

void test_power_mid_record(Env& env) {
  PowerHarness harness(env);
  harness.start(16, true);
  for (int round = 0; round < 8 && env.ok(); round++) {
    CutKind kind = round % 2 ? CutKind::kWarned : CutKind::kHard;
    uint64_t open_seq = 0;
    bool open_valid = false;
    harness.arm_cut_when(kind, [&] {
      if (!env.dram.journal_burst_open()) return false;
      Beat header = env.dram.read_beat(env.jnl_base + 16ull * env.parse_off);
      open_valid = (header.w[0] & 0xFF) == 0xA7;
      open_seq = header_seq(header);
      return true;
    }, Tear::kKeepArrived);
    harness.traffic(30000, 2000);
    if (!env.powered_off() && env.ok()) harness.finish_warned_cut();
    if (!env.powered_off()) {
      env.report.fail("no journal record was half written within 30000 cycles");
      return;
    }
    if (!harness.recover(false)) return;
    if (kind == CutKind::kWarned && open_valid && harness.walk.stop_seq <= open_seq)
      env.report.fail("data corruption: record seq 0x%" PRIx64 " was being written when power_fail_n fell but replay "
                      "stops before it",
                      open_seq);
  }
  print_stats(env, harness.stats);
}

// Power failing again during replay, at each point of the walk

void test_power_replay_cuts(Env& env) {
  PowerHarness harness(env);
  harness.start(8, true);
  harness.checkpoints_enabled = false;
  for (int kind = 0; kind < 2 && env.ok(); kind++) {
    harness.traffic(9000, 100000);
    harness.arm_cut(CutKind::kWarned, env.cycle + 5, Tear::kKeepArrived);
    env.run_until([&] { return env.powered_off() || !env.power_good; }, 100, "the cut");
    if (!env.powered_off()) harness.finish_warned_cut();
    for (int point = 0; point < 5; point++) harness.replay_cut_plan.push_back({point, kind});
    if (!harness.recover(false)) return;
    harness.checkpoints_enabled = false;
  }
  print_stats(env, harness.stats);
  if (harness.stats.in_replay < 6) env.report.fail("only %d cuts landed inside a replay", harness.stats.in_replay);
}

// Glitches one cycle shorter than DEBOUNCE and exactly as long

void test_power_glitch(Env& env) {
  PowerHarness harness(env);
  harness.start(8, true);
  for (uint32_t debounce : {32u, 7u}) {
    if (debounce != 32) env.apb_write(BZA_REG_DEBOUNCE, debounce);
    harness.traffic(1500, 100000);
    harness.pulse(debounce - 1);
    harness.traffic(400, 100000);
    uint32_t glitches = env.apb_read(BZA_REG_CNT_GLITCHES);
    uint32_t status = env.apb_read(reg::kStatus);
    if (glitches != 1 || (status & BZA_STATUS_PF_TAKEN_MASK))
      env.report.fail("after a %u-cycle low with DEBOUNCE %u: CNT_GLITCHES %u STATUS 0x%08x, expected 1 glitch and "
                      "no power failure",
                      debounce - 1, debounce, glitches, status);
    size_t before = env.model->commands().size();
    harness.traffic(1500, 100000);
    if (env.model->commands().size() == before) env.report.fail("intake stopped after a glitch");
    env.report.note("%u-cycle low ignored with DEBOUNCE %u", debounce - 1, debounce);

    // Take one exactly as long
    env.quiesce_allowed = true;
    env.summary_may_use_reserve = true;
    harness.pulse(debounce);
    harness.fall_cycle = harness.glitch_start;
    harness.quiesce_cycle = 0;
    uint64_t limit = env.cycle + kHoldUp;
    env.run_until([&] { return env.top->quiesce_done != 0 || env.cycle > limit; }, kHoldUp + 100, "quiesce_done");
    if (!env.top->quiesce_done) {
      env.report.fail("a %u-cycle low with DEBOUNCE %u was not taken", debounce, debounce);
      return;
    }
    env.report.note("%u-cycle low taken, quiesce_done after %" PRIu64 " cycles", debounce, env.cycle - harness.glitch_start);
    harness.cut();
    if (!harness.recover(false)) return;
  }
  print_stats(env, harness.stats);
}

// Review case R-2: a torn record followed by a complete one

void test_power_torn_r2(Env& env) {
  PowerHarness harness(env);
  harness.start(4, true);
  harness.checkpoints_enabled = false;
  for (int round = 0; round < 2 && env.ok(); round++) {
    // Write full chunks so that every record is ten beats
    uint64_t when = env.cycle;
    for (int i = 0; i < 200; i++)
      env.host.push(write_desc(env, env.chunks[i % env.chunks.size()], 0, 32), when += env.rng.uniform(20, 60));
    uint32_t torn_off = 0, torn_length = 0, next_length = 0;
    uint64_t torn_seq = 0;
    harness.arm_cut_when(CutKind::kHard, [&] {
      std::vector<uint64_t> unacked = env.dram.unacked_ring_beats();
      if (unacked.size() < 6) return false;
      std::set<uint64_t> present(unacked.begin(), unacked.end());
      auto complete = [&](uint32_t offset, uint32_t* length, uint64_t* seq) {
        uint64_t addr = env.jnl_base + 16ull * offset;
        if (!present.count(addr)) return false;
        Beat header = env.dram.read_beat(addr);
        *length = (header.w[0] >> 12) & 0xFFF;
        *seq = header_seq(header);
        if ((header.w[0] & 0xFF) != 0xA7 || *length < 2) return false;
        for (uint32_t i = 0; i < *length; i++)
          if (!present.count(env.jnl_base + 16ull * ((offset + i) % kRingBeats))) return false;
        return true;
      };
      uint64_t next_seq = 0;
      if (!complete(env.parse_off, &torn_length, &torn_seq)) return false;
      if (!complete((env.parse_off + torn_length) % kRingBeats, &next_length, &next_seq)) return false;
      torn_off = env.parse_off;
      env.dram.revert_ring_beat(env.jnl_base + 16ull * ((torn_off + torn_length - 1) % kRingBeats));
      return true;
    }, Tear::kKeepArrived);
    harness.traffic(40000, 100000);
    if (!env.powered_off()) {
      env.report.fail("two journal records were never in flight together");
      return;
    }
    env.report.note("cut with seq 0x%" PRIx64 " (%u beats at offset %u) torn and the next record (%u beats) complete",
                    torn_seq, torn_length, torn_off, next_length);
    if (!harness.recover(false)) return;
    if (harness.walk.stop_off != torn_off || harness.walk.stop_seq != torn_seq)
      env.report.fail("the test's walk stops at offset %u, expected the torn record at %u", harness.walk.stop_off,
                      torn_off);

    // Write a new record with that number, shorter in the first round and as long in the second
    uint32_t count = round == 0 ? 1 : 32;
    Desc write = write_desc(env, env.chunks[0], 0, count);
    env.host.push(write);
    env.run_until([&] { return env.model->records() >= 1; }, 20000, "the new record");
    harness.arm_cut(CutKind::kHard, env.cycle + 1, Tear::kKeepArrived);
    env.run(4);
    if (!harness.recover(false)) return;
    const std::vector<RingRecord>& records = harness.walk.records;
    if (records.empty() || records.back().seq != torn_seq || records.back().offset != torn_off ||
        harness.walk.stop_seq != torn_seq + 1)
      env.report.fail("after the new record seq 0x%" PRIx64 " the walk stops at seq 0x%" PRIx64 " offset %u",
                      torn_seq, harness.walk.stop_seq, harness.walk.stop_off);
    env.report.note("replay stopped after the new %u-beat record seq 0x%" PRIx64 ", reason %u",
                    records.empty() ? 0 : records.back().length, torn_seq, harness.walk.reason);
    env.host.reset();
  }
  print_stats(env, harness.stats);
}

// Fill the ring to the summary reserve with records that release nothing
// A RELEASE record is at most the summary reserve long, so the filler uses
// records of that size.
void fill_to_reserve(PowerHarness& harness, uint32_t beats) {
  while (beats > 0) {
    uint32_t length = std::min<uint32_t>(beats, kSummaryReserve);
    if (beats - length > 0 && beats - length < 3) length -= 3;
    harness.place(release_record(harness.fabricate_seq, false, {}, lanes({}, length - 2), {}));
    beats -= length;
  }
}

// DR-6 and R-6: a power failure with the ring at the reserve and every slot full

// Fill the ring to the reserve and 64 slots, then take a power failure whose
// summary fills the reserve, and replay
bool fill_reserve_and_cut(Env& env, PowerHarness& harness) {
  harness.start_cold(80);
  fill_to_reserve(harness, kRingBeats - kSummaryReserve - 2);
  if (!harness.recover(false, false)) return false;
  harness.resume(false);
  harness.checkpoints_enabled = false;

  // Fill every slot with a full chunk and fail six first programs
  // Six retired PPAs still take the two retired beats of the largest summary.
  // Eight would fill the retire queue, whose back-pressure on program
  // completions is specified, and the programs behind it could then not
  // finish while the ring has no room for a RELEASE record.
  std::map<std::pair<uint16_t, uint32_t>, int> attempts;
  std::set<uint16_t> failing;
  env.flash.latency_min = 300;
  env.flash.latency_max = 900;
  env.flash.fail_if = [&](const ProgRequest& request) {
    int attempt = attempts[{request.htag, request.lpn}]++;
    return failing.count(request.htag) && (request.lpn & 31) == 9 && attempt == 0;
  };
  for (int i = 0; i < 64; i++) {
    Desc desc = write_desc(env, env.chunks[i], 0, 32);
    if (i < 6) failing.insert(desc.tag);
    env.host.push(desc);
  }
  for (int i = 0; i < 4; i++) {
    uint32_t lpn = (env.chunks[64 + i] << 5) | 1;
    GcReq req{env.next_gc_tag(), lpn, env.model->current(lpn), env.next_gc_ppa++};
    if (req.src == kPpaNone) req.src = env.model->current(lpn + 1), req.lpn = lpn + 1;
    env.host.push_gc(req);
  }
  env.watchdog_enabled = false;
  env.run_until([&] {
    return env.host.queued() == 0 && env.flash.outstanding() == 0 && env.model->counter_prog_fails >= 6 &&
           env.model->inflight() == 64;
  }, 60000, "every slot to fill");
  env.run(500);
  uint32_t status = env.apb_read(reg::kStatus);
  uint32_t stalls = env.apb_read(reg::kCntRingStalls);
  if (reg::status_slots(status) != 64 || stalls == 0 || env.model->records() != 0)
    env.report.fail("before the power failure STATUS 0x%08x CNT_RING_STALLS %u with %u records, expected 64 slots, "
                    "stalls and no record",
                    status, stalls, env.model->records());

  // Take the power failure
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2);
  harness.finish_warned_cut();
  uint32_t summary = env.record_log.empty() ? 0 : env.record_log.back().length;
  env.report.note("power failure with the ring at the reserve and 64 full slots: summary of %u beats, quiesce_done "
                  "after %" PRIu64 " cycles",
                  summary, harness.quiesce_cycle - harness.fall_cycle);
  if (summary != kSummaryReserve) env.report.fail("summary of %u beats, expected %u", summary, kSummaryReserve);

  // Drop the failure picker, which refers to this function's state
  env.flash.fail_if = nullptr;
  return harness.recover(false, false);
}

void test_power_reserve_full(Env& env) {
  PowerHarness harness(env);
  if (!fill_reserve_and_cut(env, harness)) return;

  // R-6: intake stays closed until the head moves
  harness.resume(false);
  Desc late = write_desc(env, env.chunks[70], 0, 4);
  env.host.push(late);

  // The GC port stays closed with it
  bool gc_offered = false;
  for (uint32_t mu = 0; mu < kChunkMus && !gc_offered; mu++) {
    uint32_t lpn = (env.chunks[71] << 5) | mu;
    uint32_t source = env.model->current(lpn);
    if (source == kPpaNone) continue;
    env.host.push_gc(GcReq{env.next_gc_tag(), lpn, source, env.next_gc_ppa++});
    gc_offered = true;
  }
  env.run(3000);
  uint32_t status = env.apb_read(reg::kStatus);
  if (!env.model->commands().empty() || env.top->desc_ready)
    env.report.fail("descriptor accepted with the ring inside the summary reserve (STATUS 0x%08x)", status);
  if (!gc_offered) env.report.fail("no mapped LPN to offer a GC request on");
  if (env.host.gc_queued() != 1 || env.top->gc_req_ready)
    env.report.fail("GC request taken with the ring inside the summary reserve");
  env.report.note("intake and GC port closed after the replay, STATUS.INTAKE_OPEN %u", status & 1);
  harness.checkpoints_enabled = true;
  harness.checkpoint();
  env.watchdog_enabled = true;
  if (env.drain(40000)) env.final_checks();
  if (env.model->commands().empty()) env.report.fail("intake did not open after the head moved");
  if (env.host.gc_queued() != 0) env.report.fail("GC request not taken after the head moved");
}

// A second power failure right after the replay of a full ring
// The replay leaves the tail one beat short of the head, where not even an
// empty summary fits, so the quiesce must write nothing.

void test_power_reserve_again(Env& env) {
  PowerHarness harness(env);
  if (!fill_reserve_and_cut(env, harness)) return;
  harness.resume(false);
  harness.checkpoints_enabled = false;
  uint32_t tail = env.apb_read(reg::kTailOff) & 0x3FFF;
  uint32_t used = (tail + kRingBeats - harness.head_off) % kRingBeats;
  env.report.note("replay left %u beats used, %u before the head", used, kRingBeats - 1 - used);
  if (kRingBeats - 1 - used >= 2) env.report.fail("replay left room for an empty summary, so the case is not reached");

  // Take the second power failure with nothing to summarize
  size_t records = env.record_log.size();
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2);
  harness.finish_warned_cut([&] {
    if (env.record_log.size() != records)
      env.report.fail("%zu records written by a power failure with nothing to summarize", env.record_log.size() - records);
  });
  env.report.note("second power failure: quiesce_done after %" PRIu64 " cycles",
                  harness.quiesce_cycle - harness.fall_cycle);
  if (!harness.recover(false, false)) return;
  harness.resume(false);
  harness.checkpoints_enabled = true;
  harness.checkpoint();
  for (int i = 0; i < 8; i++) env.host.push(write_desc(env, env.chunks[70 + i], 0, 8));
  if (env.drain(40000)) env.final_checks();
}

// A GC request waits at the port while the replay of a full ring runs
void test_power_reserve_late(Env& env) {
  PowerHarness harness(env);
  int replays = 0;
  harness.after_replay_start = [&] {
    env.report.note("replay %d started", ++replays);
    if (replays != 2) return;
    for (uint32_t mu = 0; mu < kChunkMus; mu++) {
      uint32_t lpn = (env.chunks[71] << 5) | mu;
      uint32_t source = env.dram.read_word(env.l2p_base + 4ull * lpn);
      if (source == kPpaNone) continue;
      env.host.push_gc(GcReq{env.next_gc_tag(), lpn, source, env.next_gc_ppa++});
      env.report.note("GC request on LPN 0x%08x offered during the replay", lpn);
      break;
    }
  };
  if (!fill_reserve_and_cut(env, harness)) return;
  harness.after_replay_start = nullptr;
  harness.resume(false);
  harness.checkpoints_enabled = false;
  uint32_t tail = env.apb_read(reg::kTailOff) & 0x3FFF;
  uint32_t used = (tail + kRingBeats - harness.head_off) % kRingBeats;
  env.report.note("replay left %u beats used from head %u, GC requests still queued at the port %zu", used,
                  harness.head_off, env.host.gc_queued());
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2);
  harness.finish_warned_cut();
  env.report.note("second power failure: quiesce_done cycle %" PRIu64, harness.quiesce_cycle);
}

// R-5 and DR-9: a power failure while APPLY_PAUSE holds a backlog of sixteen overlapping records

void test_power_apply_pause(Env& env) {
  PowerHarness harness(env);
  harness.start(60, true);
  harness.checkpoints_enabled = false;
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn | BZA_CTRL_APPLY_PAUSE_MASK);
  for (int i = 0; i < 16; i++) env.host.push(write_desc(env, env.chunks[0], 0, 32));
  env.watchdog_enabled = false;
  env.run_until([&] { return reg::status_backlog(env.apb_read(reg::kStatus)) == 16; }, 60000, "a backlog of 16");
  for (int i = 1; i <= 48; i++) env.host.push(write_desc(env, env.chunks[i], 0, 32));
  env.run_until([&] { return env.host.queued() == 0 && env.flash.outstanding() == 0; }, 60000, "every slot to fill");
  env.run(200);
  uint32_t status = env.apb_read(reg::kStatus);
  if (reg::status_slots(status) != 64 || reg::status_backlog(status) != 16 ||
      !(status & BZA_STATUS_APPLY_PAUSED_MASK))
    env.report.fail("before the power failure STATUS 0x%08x, expected 64 slots, backlog 16 and APPLY_PAUSED", status);
  size_t writes_before = env.dram.write_log.size();
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2);
  harness.finish_warned_cut();
  size_t table_writes = 0;
  for (size_t i = writes_before; i < env.dram.write_log.size(); i++) table_writes += env.dram.write_log[i].id == 1;
  env.report.note("power failure under APPLY_PAUSE: quiesce_done after %" PRIu64 " cycles, %zu L2P writes",
                  harness.quiesce_cycle - harness.fall_cycle, table_writes);
  if (table_writes < 16) env.report.fail("only %zu L2P writes after the power failure, expected the 16 durable records",
                                         table_writes);
  harness.recover(false);
  print_stats(env, harness.stats);
}

// Reset during replay and during quiesce

void test_power_reset_replay(Env& env) {
  PowerHarness harness(env);
  harness.start(8, true);
  harness.checkpoints_enabled = false;
  harness.traffic(8000, 100000);
  harness.power_cycle(CutKind::kWarned, env.cycle + 5, Tear::kKeepArrived, false);
  harness.traffic(6000, 100000);
  harness.arm_cut(CutKind::kHard, env.cycle + 5, Tear::kKeepArrived);
  env.run(10);
  for (int point : {1, 2, 4}) harness.replay_cut_plan.push_back({point, 2});
  harness.recover(false);
  print_stats(env, harness.stats);
}

void test_power_reset_quiesce(Env& env) {
  PowerHarness harness(env);
  harness.start(16, true);
  for (int round = 0; round < 3 && env.ok(); round++) {
    harness.traffic(5000, 2000);
    harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
    env.run_until([&] { return !env.power_good; }, 100, "the power failure");
    env.run(env.rng.uniform(40, 400));
    if (harness.quiesce_cycle != 0) env.report.note("quiesce finished before the reset");
    harness.ingest_now(true);
    harness.skip_ingest_once = true;
    harness.reset_with_accesses();
    harness.keep_dut_once = true;
    harness.stats.cuts++;
    if (!harness.recover(false)) return;
  }
  print_stats(env, harness.stats);
}

// Target: quiesce within 4,096 cycles with 64 slots of 32 entries

void test_power_quiesce_bound(Env& env) {
  struct Mix {
    const char* name;
    int durable;
    bool overlapping;
    bool ready;
  };
  static const Mix mixes[] = {
      {"16 durable overlapping, 48 ready", 16, true, true},
      {"16 durable apart, 48 ready", 16, false, true},
      {"16 durable overlapping, 48 programming", 16, true, false},
      {"8 durable overlapping, 56 programming", 8, true, false},
      {"64 programming", 0, false, false},
  };
  uint64_t worst = 0;
  const char* worst_name = "";
  std::string all;
  int measured = 0;
  for (const Mix& mix : mixes) {
    if (env.report.failed()) break;
    if (env.powered_off()) env.power_on(env.rng.next());
    PowerHarness harness(env);
    harness.start(80, true);
    harness.checkpoints_enabled = false;
    env.watchdog_enabled = false;
    env.flash.latency_min = 200;
    env.flash.latency_max = 2000;
    env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn | BZA_CTRL_APPLY_PAUSE_MASK);
    for (int i = 0; i < mix.durable; i++)
      env.host.push(write_desc(env, env.chunks[mix.overlapping ? 0 : 1 + i], 0, 32));
    if (mix.durable)
      env.run_until([&] { return reg::status_backlog(env.apb_read(reg::kStatus)) == (uint32_t)mix.durable; }, 80000,
                    "the durable backlog");
    for (int i = 0; i < 64 - mix.durable; i++) {
      Desc desc = write_desc(env, env.chunks[17 + i], 0, 32);
      if (!mix.ready) env.flash.latency_by_htag[desc.tag] = {10000000, 10000000};
      env.host.push(desc);
    }
    uint64_t limit = env.cycle + 80000;
    size_t programs = mix.ready ? 0u : 32u * (64 - mix.durable);
    while (env.ok() && env.cycle < limit) {
      env.run(64);
      if (env.host.queued() == 0 && env.flash.outstanding() == programs &&
          reg::status_slots(env.apb_read(reg::kStatus)) == 64)
        break;
    }
    env.run(200);
    uint32_t status = env.apb_read(reg::kStatus);
    if (reg::status_slots(status) != 64 || reg::status_backlog(status) != (uint32_t)mix.durable)
      env.report.fail("mix %s: STATUS 0x%08x before the power failure", mix.name, status);
    harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
    env.run(2);
    harness.finish_warned_cut();
    uint64_t latency = harness.quiesce_cycle ? harness.quiesce_cycle - harness.fall_cycle : kHoldUp + 1;
    env.report.note("mix %s: quiesce_done %" PRIu64 " cycles after power_fail_n fell", mix.name, latency);
    char line[128];
    snprintf(line, sizeof(line), "%s%s %" PRIu64, all.empty() ? "" : ", ", mix.name, latency);
    all += line;
    if (latency > worst) {
      worst = latency;
      worst_name = mix.name;
    }
    measured++;
    env.flash.latency_by_htag.clear();
  }
  bool complete = measured == (int)(sizeof(mixes) / sizeof(mixes[0]));
  bool pass = worst <= kHoldUp && complete;
  printf("TARGET quiesce bound: power_fail_n to quiesce_done within 4096 cycles with 64 slots of 32 entries required "
         "(100-cycle DRAM latency, 25%% backpressure); measured worst %" PRIu64 " cycles (%s) over %d mixes: %s: %s\n",
         worst, worst_name, measured, all.c_str(), pass ? "met" : complete ? "MISSED" : "NOT MEASURED");
  if (!complete) env.report.fail("quiesce bound measured in %d mixes only", measured);
  if (worst > kHoldUp) env.report.fail("quiesce bound missed: %" PRIu64 " cycles", worst);
}

// Quiesce bound from the take edge with a backlog of GC records on one LPN
//
// APPLY_PAUSE holds sixteen durable GC records that move one LPN in a chain,
// so every one of them reads its entry and they apply one at a time. Behind
// them 64 ready writes of 32 MUs wait unsequenced, so the summary rolls back
// every slot. The memory is either the slow legal one of the bound
// (+slow_memory=1) or the DRAM model at 100 cycles and 25% backpressure.

bool load_gc_chain(Env& env, PowerHarness& harness, uint32_t debounce) {
  harness.start(80, true);
  harness.checkpoints_enabled = false;
  env.watchdog_enabled = false;
  env.flash.latency_min = 200;
  env.flash.latency_max = 2000;
  if (!env.apb_write(BZA_REG_DEBOUNCE, debounce)) return false;
  env.apb_write(reg::kCtrl, reg::kCtrlIntakeEn | BZA_CTRL_APPLY_PAUSE_MASK);

  // Queue sixteen remaps of one mapped LPN, each from the last one's destination
  uint32_t lpn = env.chunks[0] << 5;
  while (env.model->current(lpn) == kPpaNone && (lpn & 31) != 31) lpn++;
  if (env.model->current(lpn) == kPpaNone) {
    env.dram.write_word(env.l2p_base + 4ull * lpn, env.next_old_ppa);
    env.model->set_initial(lpn, env.next_old_ppa++);
  }
  uint32_t source = env.model->current(lpn);
  for (int i = 0; i < 16; i++) {
    GcReq req{env.next_gc_tag(), lpn, source, env.next_gc_ppa++};
    env.host.push_gc(req);
    source = req.dst;
  }
  env.run_until([&] { return reg::status_backlog(env.apb_read(reg::kStatus)) == 16; }, 40000, "16 durable GC records");

  // Fill every slot with a ready write
  for (int i = 0; i < 64; i++) env.host.push(write_desc(env, env.chunks[1 + i], 0, 32));
  env.run_until([&] { return env.host.queued() == 0 && env.flash.outstanding() == 0; }, 80000, "64 ready writes");
  env.run_until([&] { return env.dram.idle(); }, 2000, "the AXI port to go idle");
  env.run(200);
  if (!env.ok()) return false;
  uint32_t status = env.apb_read(reg::kStatus);
  if (reg::status_slots(status) != 64 || reg::status_backlog(status) != 16 ||
      !(status & BZA_STATUS_APPLY_PAUSED_MASK)) {
    env.report.fail("before the power failure STATUS 0x%08x, expected 64 slots, backlog 16 and APPLY_PAUSED", status);
    return false;
  }
  return true;
}

void test_power_quiesce_take(Env& env) {
  uint32_t debounce = (uint32_t)plus_value(env, "debounce", BZA_DEBOUNCE_RESET);
  bool slow = plus_value(env, "slow_memory", 0) != 0;
  const char* memory = slow ? "slow legal memory" : "DRAM model at 100 cycles and 25% backpressure";
  PowerHarness harness(env);
  harness.hold_up = 2 * kHoldUp;
  if (!load_gc_chain(env, harness, debounce)) return;
  env.report.note("16 GC records of LPN held by APPLY_PAUSE, 64 ready writes of 32 MUs, DEBOUNCE %u, %s", debounce,
                  memory);

  // Cut with the memory of the case
  if (slow) {
    env.dram.slow_timing = true;
    env.dram.slow_answer = 108;
  } else {
    env.dram.latency = 100;
    env.dram.backpressure = 0.25;
  }
  size_t writes_before = env.dram.write_log.size();
  size_t reads_before = env.dram.read_log.size();
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2);
  harness.finish_warned_cut();
  if (harness.quiesce_cycle == 0) {
    env.report.fail("quiesce_done never seen after power_fail_n fell at cycle %" PRIu64 " (DEBOUNCE %u, %s)",
                    harness.fall_cycle, debounce, memory);
    return;
  }

  // Check that the memory kept the timing the bound assumes
  uint64_t worst_write = 0, worst_read = 0;
  size_t table_writes = 0;
  for (size_t i = writes_before; i < env.dram.write_log.size(); i++) {
    const WriteBurst& burst = env.dram.write_log[i];
    worst_write = std::max(worst_write, burst.b_cycle - burst.wlast_cycle);
    table_writes += burst.id == 1;
  }
  for (size_t i = reads_before; i < env.dram.read_log.size(); i++)
    worst_read = std::max(worst_read, env.dram.read_log[i].last_cycle - env.dram.read_log[i].ar_cycle);
  env.report.note("memory after the fall: %zu writes, worst answer %" PRIu64 " cycles after WLAST, %zu reads, worst "
                  "RLAST %" PRIu64 " cycles after AR, %zu L2P writes",
                  env.dram.write_log.size() - writes_before, worst_write, env.dram.read_log.size() - reads_before,
                  worst_read, table_writes);
  if (slow && (worst_write > 110 || worst_read > 110))
    env.report.fail("the slow memory answered %" PRIu64 " cycles after WLAST and %" PRIu64 " after AR, outside the "
                    "110 cycles of the bound, so the bound was not measured",
                    worst_write, worst_read);
  if (table_writes < 16)
    env.report.fail("only %zu L2P writes after the power failure, expected the 16 GC records", table_writes);

  // Measure from the fall and from the take edge
  uint64_t from_fall = harness.quiesce_cycle - harness.fall_cycle;
  uint64_t from_take = from_fall - (debounce + 1);
  printf("TARGET quiesce from the take edge: within 4096 cycles required by the specification (DEBOUNCE %u, %s); "
         "measured %" PRIu64 " cycles (%" PRIu64 " from power_fail_n falling): %s\n",
         debounce, memory, from_take, from_fall, from_take <= kHoldUp ? "met" : "MISSED");
  if (from_take > kHoldUp)
    env.report.fail("quiesce_done %" PRIu64 " cycles after the take edge at cycle %" PRIu64 ", bound 4096 (DEBOUNCE "
                    "%u, %s)",
                    from_take, harness.fall_cycle + debounce + 1, debounce, memory);
  if (!slow) {
    printf("TARGET quiesce from power_fail_n: within 4096 cycles with 64 slots of 32 entries required (100-cycle DRAM "
           "latency, 25%% backpressure, DEBOUNCE %u); measured %" PRIu64 " cycles: %s\n",
           debounce, from_fall, from_fall <= kHoldUp ? "met" : "MISSED");
    if (from_fall > kHoldUp)
      env.report.fail("quiesce_done %" PRIu64 " cycles after power_fail_n fell at cycle %" PRIu64 ", target 4096",
                      from_fall, harness.fall_cycle);
  }
}

// Reads that hold read locks over records waiting to be applied, with the
// completion output stopped, at full load

struct StoppedOutput {
  std::vector<const Command*> writes;
  std::vector<const Command*> finished;
  std::vector<const Command*> waiting;
  uint64_t stopped_at = 0;
};

// Table reads of one host read's range issued after it was accepted
int table_reads_of(Env& env, const Command* read) {
  uint64_t addr = env.l2p_base + 4ull * (read->desc.lpn & ~3u);
  int count = 0;
  for (const ReadBurst& burst : env.dram.read_log)
    if (burst.addr == addr && burst.ar_cycle >= read->accept_cycle) count++;
  return count;
}

bool setup_stopped_output(Env& env, PowerHarness& harness, StoppedOutput* setup) {
  harness.start(80, true);
  harness.checkpoints_enabled = false;
  env.watchdog_enabled = false;
  env.flash.latency_min = 200;
  env.flash.latency_max = 2000;

  // Fill 56 slots with writes whose programs never finish
  for (int i = 0; i < 56; i++) {
    Desc desc = write_desc(env, env.chunks[16 + i], 0, 32);
    env.flash.latency_by_htag[desc.tag] = {10000000, 10000000};
    env.host.push(desc);
  }
  env.run_until([&] { return env.host.queued() == 0 && env.flash.outstanding() == 56u * 32; }, 80000,
                "56 slots programming");

  // Take the last 8 slots with writes that finish after the reads start
  std::vector<uint16_t> tags;
  for (int i = 0; i < 8; i++) {
    Desc desc = write_desc(env, env.chunks[i], 0, 32);
    env.flash.latency_by_htag[desc.tag] = {600, 700};
    env.host.push(desc);
    tags.push_back(desc.tag);
  }
  env.run_until([&] { return env.host.queued() == 0 && reg::status_slots(env.apb_read(reg::kStatus)) == 64; }, 20000,
                "64 slots");
  if (!env.ok()) return false;
  for (uint16_t tag : tags) setup->writes.push_back(env.model->by_tag(tag));

  // Stop taking completions and read 16 chunks. The first eight reads, of
  // chunks that no write touches, fill the beat buffers, and the next eight,
  // of the written chunks, are granted locks behind them.
  env.host.cpl_backpressure = 1.0;
  setup->stopped_at = env.cycle;
  tags.clear();
  for (int i = 0; i < 16; i++) {
    Desc desc = env.range_desc(true, env.chunks[(i + 8) % 16], 0, 32);
    env.host.push(desc);
    tags.push_back(desc.tag);
  }
  env.run_until([&] { return env.host.queued() == 0; }, 20000, "the reads to be taken");
  if (!env.ok()) return false;
  std::vector<const Command*> reads;
  for (uint16_t tag : tags) reads.push_back(env.model->by_tag(tag));

  // Wait until every write is durable and its apply is held by a waiting read
  auto committed = [&] {
    return std::all_of(setup->writes.begin(), setup->writes.end(), [](const Command* c) { return c->committed; });
  };
  env.run_until([&] { return committed() && reg::status_backlog(env.apb_read(reg::kStatus)) == 8; }, 40000,
                "8 durable writes held from applying");
  env.run(300);
  if (!env.ok()) return false;
  uint32_t status = env.apb_read(reg::kStatus);
  if (reg::status_slots(status) != 64 || reg::status_backlog(status) != 8)
    env.report.fail("before the power failure STATUS 0x%08x, expected 64 slots and 8 records held from applying",
                    status);
  for (const Command* read : reads) {
    if (read->completed) env.report.fail("read tag 0x%04x completed with cpl_ready low", read->desc.tag);
    (table_reads_of(env, read) ? setup->finished : setup->waiting).push_back(read);
  }
  env.report.note("completions stopped %" PRIu64 " cycles before the power failure: %zu reads translated, %zu reads "
                  "hold locks without translating",
                  env.cycle - setup->stopped_at, setup->finished.size(), setup->waiting.size());
  if (setup->finished.size() != 8 || setup->waiting.size() != 8)
    env.report.fail("expected 8 translated reads and 8 reads waiting for their beat buffers");
  return env.ok();
}

// Check what the host sees for the reads after the power failure
void check_stopped_reads(Env& env, const StoppedOutput& setup, bool output_back) {
  for (const Command* read : setup.waiting) {
    if (table_reads_of(env, read) != 0)
      env.report.fail("read tag 0x%04x read the table after the power failure", read->desc.tag);
    if (read->completed || read->next_group != 0)
      env.report.fail("read tag 0x%04x ended at the freeze sent %u completion beats", read->desc.tag,
                      read->next_group);
  }
  if (!output_back) return;
  env.model->check_reads_after_power_fail();
  for (const Command* read : setup.finished)
    if (!read->completed) env.report.fail("translated read tag 0x%04x never completed", read->desc.tag);
  for (const Command* write : setup.writes)
    if (!write->completed) env.report.fail("durable write tag 0x%04x never completed", write->desc.tag);
  env.report.note("%zu reads completed after the power failure, %zu never completed",
                  env.model->reads_completed_after_power_fail(), setup.waiting.size());
}

void report_stopped_quiesce(Env& env, PowerHarness& harness, const char* what) {
  uint64_t latency = harness.quiesce_cycle ? harness.quiesce_cycle - harness.fall_cycle : kHoldUp + 1;
  bool met = harness.quiesce_cycle != 0 && latency <= kHoldUp;
  printf("TARGET quiesce %s: power_fail_n to quiesce_done within 4096 cycles with 64 slots of 32 entries required "
         "(100-cycle DRAM latency, 25%% backpressure); measured %" PRIu64 " cycles: %s\n",
         what, latency, met ? "met" : "MISSED");
  if (!met) env.report.fail("quiesce bound missed %s", what);
}

// The host stops taking completions before power_fail_n falls and never
// takes one again

void test_power_cpl_stopped(Env& env) {
  PowerHarness harness(env);
  StoppedOutput setup;
  if (!setup_stopped_output(env, harness, &setup)) return;
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2);
  harness.finish_warned_cut([&] {
    env.run(500);
    check_stopped_reads(env, setup, false);
    if (!env.top->cpl_valid) env.report.fail("cpl_valid low with completions held back");
  });
  report_stopped_quiesce(env, harness, "with the completion output stopped");
  harness.recover(false);
  print_stats(env, harness.stats);
}

// The host takes completions again shortly after the freeze

void test_power_cpl_return(Env& env) {
  PowerHarness harness(env);
  StoppedOutput setup;
  if (!setup_stopped_output(env, harness, &setup)) return;
  harness.arm_cut(CutKind::kWarned, env.cycle + 1, Tear::kKeepArrived);
  env.run(2 + BZA_DEBOUNCE_RESET + 100);
  env.host.cpl_backpressure = 0.25;
  harness.finish_warned_cut([&] {
    uint64_t quiet_since = env.cycle;
    env.run_until(
        [&] {
          if (env.top->cpl_valid) quiet_since = env.cycle;
          return env.cycle > quiet_since + 500;
        },
        20000, "the completion output to drain");
    check_stopped_reads(env, setup, true);
  });
  report_stopped_quiesce(env, harness, "with the completion output back after the freeze");
  harness.recover(false);
  print_stats(env, harness.stats);
}

// A read's AR handshake one cycle before, at or after the take, with an
// overlapping durable write held from applying by its read lock
//
// The seed places the handshake: seed mod 3 gives 1 before, at or after the
// take edge. The read completes in the first two cases, with the mapping from
// before the write, and the write is applied only after the read's last
// beat. In the third case the read is ended and sends nothing.

void test_power_read_take(Env& env) {
  int place = (int)(env.report.seed % 3) - 1;
  PowerHarness harness(env);
  harness.start(16, true);
  harness.checkpoints_enabled = false;
  env.watchdog_enabled = false;
  env.dram.backpressure = 0.0;
  env.host.cpl_backpressure = 0.0;
  uint32_t chunk = env.chunks[0];
  uint64_t table_addr = env.l2p_base + 128ull * chunk;

  // Start a write whose programs finish after the read is granted
  Desc write = write_desc(env, chunk, 0, 32);
  env.flash.latency_by_htag[write.tag] = {1500, 1500};
  env.host.push(write);
  env.run(400);

  // Hold ARREADY and let the overlapping read take its lock and raise its AR
  env.dram.hold_ar = true;
  Desc read = env.range_desc(true, chunk, 0, 32);
  env.host.push(read);
  env.run_until([&] { return env.top->axi_arvalid && env.top->axi_araddr == table_addr; }, 2000,
                "the read's AR held at the port");
  if (!env.ok()) return;
  const Command* writer = env.model->by_tag(write.tag);
  const Command* reader = env.model->by_tag(read.tag);
  if (!writer || !reader) {
    env.report.fail("write or read not accepted");
    return;
  }

  // Wait until the write is durable and its apply waits behind the read lock
  env.run_until([&] { return writer->committed && writer->completed; }, 6000, "the write to be durable");
  env.run(200);
  if (!env.ok()) return;
  uint32_t backlog = reg::status_backlog(env.apb_read(reg::kStatus));
  if (backlog != 1) env.report.fail("BACKLOG %u with the write durable behind the read lock, expected 1", backlog);
  if (env.dram.read_word(table_addr) != env.model->initial(chunk << 5))
    env.report.fail("the write was applied while the read held its lock");

  // Track where desc_ready falls, which is the cycle after the take edge
  uint64_t closed_at = 0;
  auto harness_hook = env.step_hook;
  env.step_hook = [&] {
    harness_hook();
    if (closed_at == 0 && harness.fall_cycle != 0 && !env.top->desc_ready) closed_at = env.cycle;
  };

  // Drop power_fail_n, then open ARREADY for one handshake at the chosen edge
  uint64_t fall = env.cycle + 1;
  uint64_t take = fall + BZA_DEBOUNCE_RESET + 1;
  uint64_t handshake = take + place;
  harness.arm_cut(CutKind::kWarned, fall, Tear::kKeepArrived);
  env.run(handshake - env.cycle);
  env.dram.hold_ar = false;
  env.step();
  env.run(4);
  if (!env.ok()) return;
  if (harness.fall_cycle != fall) env.report.fail("power_fail_n fell at %" PRIu64 ", expected %" PRIu64,
                                                  harness.fall_cycle, fall);
  if (closed_at != take + 1)
    env.report.fail("desc_ready fell in cycle %" PRIu64 ", expected %" PRIu64 " after the take edge %" PRIu64, closed_at,
                    take + 1, take);

  // Check what the host sees once quiesce is done
  harness.finish_warned_cut([&] {
    env.run(600);
    ReadBurst burst;
    for (const ReadBurst& logged : env.dram.read_log)
      if (logged.addr == table_addr && logged.ar_cycle >= reader->accept_cycle) burst = logged;
    if (burst.ar_cycle != handshake) {
      env.report.fail("read AR handshake at %" PRIu64 ", expected %" PRIu64, burst.ar_cycle, handshake);
      return;
    }
    env.report.note("read AR handshake %d cycles from the take edge at %" PRIu64, place, take);
    uint64_t apply_aw = 0;
    for (const WriteBurst& logged : env.dram.write_log)
      if (logged.id == 1 && logged.addr == table_addr && logged.aw_cycle > reader->accept_cycle) apply_aw = logged.aw_cycle;
    if (!apply_aw) env.report.fail("the durable write was not applied before quiesce_done");
    if (place <= 0) {
      if (!reader->completed)
        env.report.fail("read with its AR handshake %d cycles from the take was not completed", place);
      else
        env.model->check_reads_after_power_fail();
      if (apply_aw && apply_aw <= burst.last_cycle)
        env.report.fail("write applied at %" PRIu64 " before the read's last beat at %" PRIu64, apply_aw,
                        burst.last_cycle);
    } else if (reader->completed || reader->next_group != 0) {
      env.report.fail("read with its AR handshake after the take sent %u completion beats", reader->next_group);
    }
    env.report.note("read %s, write applied at %" PRIu64 ", read's last beat at %" PRIu64,
                    reader->completed ? "completed" : "ended", apply_aw, burst.last_cycle);
  });
  harness.recover(false);
}

// Review case R-1: a released PPA granted again once the head has passed its record

void test_power_ppa_reuse(Env& env) {
  PowerHarness harness(env);
  harness.start(6, true);
  env.flash.fail_rate = 0;
  harness.enable_reuse(1.0);

  // Count every grant and note each one of the watched PPA
  uint32_t watched = kPpaNone;
  uint64_t grants = 0;
  std::vector<uint64_t> watched_grants;
  auto harness_grant = env.flash.on_grant;
  env.flash.on_grant = [&](uint32_t ppa) {
    harness_grant(ppa);
    grants++;
    if (ppa == watched) watched_grants.push_back(env.cycle);
  };

  auto find = [&](uint16_t tag) -> const Command* {
    const auto& commands = env.model->commands();
    for (auto it = commands.rbegin(); it != commands.rend(); ++it)
      if ((*it)->desc.tag == tag) return it->get();
    return nullptr;
  };
  auto applied = [&](const std::vector<uint16_t>& tags, const char* what) {
    return env.run_until([&] {
      for (uint16_t tag : tags) {
        const Command* command = find(tag);
        if (!command || !command->completed || command->l2p_done_cycle == 0) return false;
      }
      return true;
    }, 60000, what);
  };
  auto write_one = [&](uint32_t lpn, const char* what) -> const Command* {
    Desc desc = write_desc(env, lpn >> 5, lpn & 31, 1);
    env.host.push(desc);
    if (!applied({desc.tag}, what)) return nullptr;
    return find(desc.tag);
  };
  auto head_past = [&](uint64_t seq) {
    for (int tries = 0; tries < 200 && env.ok(); tries++) {
      harness.checkpoint();
      if (harness.head_seq > seq) return true;
      env.run(200);
    }
    env.report.fail("the head did not pass record 0x%" PRIx64 " (head 0x%" PRIx64 ")", seq, harness.head_seq);
    return false;
  };
  size_t life_start = 0;
  auto released = [&](uint32_t ppa) {
    std::vector<ExpectedRelease> found;
    for (size_t i = life_start; i < env.release_log.size(); i++)
      if (env.release_log[i].ppa == ppa) found.push_back(env.release_log[i]);
    return found;
  };

  for (int round = 0; round < 2 && env.ok(); round++) {
    CutKind kind = round == 0 ? CutKind::kWarned : CutKind::kHard;
    uint32_t chunk_a = env.chunks[3 * round], chunk_b = env.chunks[3 * round + 1];
    uint32_t chunk_c = env.chunks[3 * round + 2];

    // Pick an unmapped A, so that its first write releases nothing
    uint32_t a = chunk_a << 5;
    for (uint32_t mu = 0; mu < kChunkMus; mu++)
      if (env.model->current((chunk_a << 5) | mu) == kPpaNone) {
        a = (chunk_a << 5) | mu;
        break;
      }
    uint32_t b = (chunk_b << 5) | env.rng.uniform(0, 31);

    // Map A to X and move the head past that record
    // X may itself be a PPA granted again, so only its releases from here on count.
    life_start = env.release_log.size();
    const Command* first = write_one(a, "the write that maps A to X");
    if (!first) return;
    uint32_t x = first->ppa[0];
    watched = x;
    watched_grants.clear();
    if (!head_past(first->seq)) return;

    // Map A to Y, which releases X
    const Command* second = write_one(a, "the write that maps A to Y");
    if (!second) return;
    uint32_t y = second->ppa[0];
    uint64_t releasing = second->seq;
    if (!env.run_until([&] { return !released(x).empty(); }, 20000, "the release of X")) return;

    // Give the block grants while the head is still before the releasing record
    uint64_t before = grants;
    std::vector<uint16_t> others;
    for (uint32_t mu = 0; mu < 6; mu++) {
      Desc desc = write_desc(env, chunk_c, 4 * mu, 2);
      env.host.push(desc);
      others.push_back(desc.tag);
    }
    if (!applied(others, "the writes before the checkpoint")) return;
    uint64_t window = grants - before;
    if (window < 12) env.report.fail("only %" PRIu64 " grants while X waited for the head", window);
    if (!watched_grants.empty())
      env.report.fail("X 0x%08x granted again at cycle %" PRIu64 " before the head passed record 0x%" PRIx64, x,
                      watched_grants[0], releasing);

    // Move the head past the releasing record, then write B until a write takes X
    if (!head_past(releasing)) return;
    uint64_t head_cycle = env.cycle;
    uint64_t mapping = 0;
    for (int attempt = 0; attempt < 32 && env.ok() && mapping == 0; attempt++) {
      const Command* write = write_one(b, "a write of B");
      if (!write) return;
      if (write->ppa[0] == x) mapping = write->seq;
    }
    if (watched_grants.empty() || mapping == 0) {
      env.report.fail("X 0x%08x was never granted again and mapped to B", x);
      return;
    }
    if (watched_grants.size() != 1 || watched_grants[0] < head_cycle)
      env.report.fail("X 0x%08x granted %zu times after its release, first at cycle %" PRIu64
                      ", the head passed its record at %" PRIu64,
                      x, watched_grants.size(), watched_grants[0], head_cycle);
    env.report.note("A 0x%08x mapped to X 0x%08x then Y 0x%08x by record 0x%" PRIx64 ", %" PRIu64
                    " grants before the checkpoint, X granted again at %" PRIu64 " and mapped to B 0x%08x by record "
                    "0x%" PRIx64,
                    a, x, y, releasing, window, watched_grants[0], b, mapping);

    // Cut before the next checkpoint and replay from the head
    harness.checkpoints_enabled = false;
    harness.arm_cut(kind, env.cycle + 5, Tear::kKeepArrived);
    env.run_until([&] { return env.powered_off() || !env.power_good; }, 100, "the cut");
    if (!env.powered_off()) harness.finish_warned_cut();
    if (!harness.recover(false)) return;
    harness.checkpoints_enabled = true;

    // Check that replay maps B to X again and never releases X a second time
    bool replayed = false;
    for (const RingRecord& record : harness.walk.records)
      if (record.type == kRecCommit && record.seq == mapping && record.aux == b) replayed = true;
    if (!replayed) env.report.fail("the walk from head 0x%" PRIx64 " holds no record 0x%" PRIx64 " mapping B to X",
                                   harness.head_seq, mapping);
    uint32_t seen = env.dram.read_word(env.l2p_base + 4ull * b);
    if (seen != x) env.report.fail("after replay B 0x%08x maps 0x%08x, expected X 0x%08x", b, seen, x);
    std::vector<ExpectedRelease> releases = released(x);
    if (releases.size() != 1 || releases[0].seq != releasing || releases[0].reason != kRelOverwritten)
      env.report.fail("X 0x%08x released %zu times, expected once by record 0x%" PRIx64, x, releases.size(),
                      releasing);
    env.report.note("%s cut: replay of %zu records left B mapped to X, X released once",
                    kind == CutKind::kWarned ? "warned" : "hard", harness.walk.records.size());
    watched = kPpaNone;
  }
  print_stats(env, harness.stats);
}

}  // namespace

// Power-cut campaign

void test_power_cut_campaign(Env& env) {
  PowerHarness harness(env);
  static const size_t chunk_counts[4] = {2, 8, 24, 64};
  size_t chunk_count = chunk_counts[env.report.seed % 4];
  int target = (int)plus_value(env, "cuts", 50);
  double warned = (double)plus_value(env, "warned_percent", 60) / 100;
  static const int latencies[3] = {40, 70, 100};
  env.dram.latency = latencies[(env.report.seed / 4) % 3];
  harness.start(chunk_count, true);
  env.flash.fail_rate = env.report.seed % 3 == 0 ? 0.02 : 0.002;
  env.flash.req_backpressure = 0.25;
  harness.max_gap = env.rng.uniform(4, 60);
  bool reuse = plus_value(env, "reuse", env.report.seed & 1) != 0;
  if (reuse) harness.enable_reuse(0.5);
  env.report.note("%zu chunks, %d cuts, DRAM latency %d, program fail rate %.3f, descriptor gap up to %u, released "
                  "PPAs %s",
                  chunk_count, target, env.dram.latency, env.flash.fail_rate, harness.max_gap,
                  reuse ? "granted again" : "never granted again");
  while (env.ok() && harness.stats.cuts < target) {
    // Cut in traffic
    uint64_t run = env.rng.uniform(200, 5000);
    uint64_t period = env.rng.uniform(300, 3000);
    CutKind kind = env.rng.chance(warned) ? CutKind::kWarned : CutKind::kHard;
    harness.arm_cut(kind, env.cycle + run, harness.random_tear());
    harness.traffic(run + 100, period);
    if (!env.powered_off() && env.ok()) harness.finish_warned_cut();
    if (!env.powered_off()) break;

    // Cut again at some points of the replay, mostly before the zeroing
    uint32_t again = env.rng.uniform(0, 99);
    int count = again < 20 ? 0 : again < 50 ? 1 : again < 80 ? 2 : 3;
    for (int i = 0; i < count && harness.stats.cuts + i + 1 < target; i++)
      harness.replay_cut_plan.push_back({env.rng.chance(0.1) ? 4 : (int)env.rng.uniform(0, 3), -1});
    harness.replay_backpressure = env.rng.chance(0.3) ? 0.25 : 0.0;
    if (!harness.recover(false) || env.report.failed()) break;
    env.dram.backpressure = 0.25;
    if (harness.stats.cuts % 10 < 3) print_stats(env, harness.stats);
  }
  print_stats(env, harness.stats);
  if (env.ok() && harness.stats.cuts < target)
    env.report.fail("campaign ran %d of %d cuts", harness.stats.cuts, target);
  if (env.ok() && reuse && harness.stats.reused_checked == 0)
    env.report.fail("no PPA was granted again and then checked after a replay");
}

namespace {
TestRegistrar register_campaign("power_cut_campaign", test_power_cut_campaign);
TestRegistrar register_replay_records("power_replay_records", test_power_replay_records);
TestRegistrar register_replay_stale("power_replay_stale", test_power_replay_stale);
TestRegistrar register_mid_record("power_mid_record", test_power_mid_record);
TestRegistrar register_replay_cuts("power_replay_cuts", test_power_replay_cuts);
TestRegistrar register_glitch("power_glitch", test_power_glitch);
TestRegistrar register_torn_r2("power_torn_r2", test_power_torn_r2);
TestRegistrar register_reserve_full("power_reserve_full", test_power_reserve_full);
TestRegistrar register_apply_pause("power_apply_pause", test_power_apply_pause);
TestRegistrar register_reset_replay("power_reset_replay", test_power_reset_replay);
TestRegistrar register_reset_quiesce("power_reset_quiesce", test_power_reset_quiesce);
TestRegistrar register_quiesce_bound("power_quiesce_bound", test_power_quiesce_bound);
TestRegistrar register_quiesce_take("power_quiesce_take", test_power_quiesce_take);
TestRegistrar register_cpl_stopped("power_cpl_stopped", test_power_cpl_stopped);
TestRegistrar register_cpl_return("power_cpl_return", test_power_cpl_return);
TestRegistrar register_read_take("power_read_take", test_power_read_take);
TestRegistrar register_reserve_again("power_reserve_again", test_power_reserve_again);
TestRegistrar register_reserve_late("power_reserve_late", test_power_reserve_late);
TestRegistrar register_ppa_reuse("power_ppa_reuse", test_power_ppa_reuse);
}  // namespace

}  // namespace bza
