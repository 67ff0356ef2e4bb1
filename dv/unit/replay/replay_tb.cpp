// Replay engine unit testbench

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vbza_replay.h"
#include "verilated.h"

namespace {

constexpr uint32_t kNone = 0xFFFFFFFFu;
constexpr uint32_t kRingBeats = 16384;
constexpr uint64_t kJnlBase = 0x9A00040000ull;
constexpr uint64_t kL2pBase = 0x3C00000000ull;
constexpr unsigned kSummaryReserve = 517;
constexpr int kReadsOutstanding = 16;

constexpr unsigned kCommit = 1;
constexpr unsigned kGc = 2;
constexpr unsigned kRelease = 3;

constexpr unsigned kOverwritten = 0;
constexpr unsigned kRetired = 1;
constexpr unsigned kRolledBack = 2;
constexpr unsigned kGcSource = 3;
constexpr unsigned kGcDropped = 4;

constexpr int kStopMagic = 1;
constexpr int kStopType = 2;
constexpr int kStopLength = 3;
constexpr int kStopSeq = 4;
constexpr int kStopCrc = 5;
constexpr int kStopAxi = 6;
constexpr int kStopPower = 7;

struct Beat {
  uint64_t lo = 0;
  uint64_t hi = 0;
  bool operator==(const Beat& other) const { return lo == other.lo && hi == other.hi; }
  bool operator!=(const Beat& other) const { return !(*this == other); }
  uint32_t lane(unsigned k) const {
    return static_cast<uint32_t>((k < 2 ? lo : hi) >> (32 * (k & 1)));
  }
  void set_lane(unsigned k, uint32_t value) {
    uint64_t& word = k < 2 ? lo : hi;
    const unsigned shift = 32 * (k & 1);
    word = (word & ~(0xFFFFFFFFull << shift)) | (static_cast<uint64_t>(value) << shift);
  }
};

Beat Lanes(uint32_t a, uint32_t b, uint32_t c, uint32_t d) {
  Beat beat;
  beat.lo = a | (static_cast<uint64_t>(b) << 32);
  beat.hi = c | (static_cast<uint64_t>(d) << 32);
  return beat;
}

// CRC-32C, bit at a time, reflected
uint32_t Crc32c(const std::vector<uint8_t>& bytes) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint8_t byte : bytes) {
    crc ^= byte;
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0x82F63B78u & (0u - (crc & 1u)));
  }
  return ~crc;
}

uint32_t BeatsCrc(const std::vector<Beat>& beats, size_t count) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i < count; ++i) {
    for (int b = 0; b < 8; ++b) bytes.push_back(static_cast<uint8_t>(beats[i].lo >> (8 * b)));
    for (int b = 0; b < 8; ++b) bytes.push_back(static_cast<uint8_t>(beats[i].hi >> (8 * b)));
  }
  return Crc32c(bytes);
}

struct Release {
  uint32_t ppa;
  unsigned reason;
  uint64_t seq;
  bool operator==(const Release& o) const {
    return ppa == o.ppa && reason == o.reason && seq == o.seq;
  }
};

// Journal record encoder
struct Encoder {
  static Beat Header(unsigned type, unsigned flags, unsigned len, unsigned count, uint32_t aux,
                     uint64_t seq) {
    Beat h;
    h.lo = 0xA7ull | (static_cast<uint64_t>(type & 3) << 8) |
           (static_cast<uint64_t>(flags & 3) << 10) | (static_cast<uint64_t>(len & 0xFFF) << 12) |
           (static_cast<uint64_t>(count & 0x3F) << 24) | (static_cast<uint64_t>(aux) << 32);
    h.hi = seq;
    return h;
  }

  static std::vector<Beat> Seal(std::vector<Beat> beats) {
    Beat crc;
    crc.lo = BeatsCrc(beats, beats.size());
    beats.push_back(crc);
    return beats;
  }

  static std::vector<Beat> Commit(uint32_t lpn, unsigned count, const std::vector<uint32_t>& ppas,
                                  uint64_t seq) {
    const unsigned first = lpn & 31;
    const unsigned g0 = first >> 2;
    const unsigned g1 = (first + count - 1) >> 2;
    std::vector<Beat> beats;
    beats.push_back(Header(kCommit, 0, 2 + g1 - g0 + 1, count, lpn, seq));
    for (unsigned g = g0; g <= g1; ++g) {
      Beat row = Lanes(kNone, kNone, kNone, kNone);
      for (unsigned k = 0; k < 4; ++k) {
        const unsigned mu = 4 * g + k;
        if (mu >= first && mu < first + count) row.set_lane(k, ppas[mu - first]);
      }
      beats.push_back(row);
    }
    return Seal(beats);
  }

  static std::vector<Beat> Gc(uint32_t lpn, uint32_t src, uint32_t dst, unsigned tag,
                              uint64_t seq) {
    std::vector<Beat> beats;
    beats.push_back(Header(kGc, 0, 3, 0, lpn, seq));
    Beat body;
    body.lo = src | (static_cast<uint64_t>(dst) << 32);
    body.hi = tag & 0xFF;
    beats.push_back(body);
    return Seal(beats);
  }

  static void Section(std::vector<Beat>& beats, const std::vector<uint32_t>& ppas) {
    for (size_t i = 0; i < ppas.size(); i += 4) {
      Beat row = Lanes(kNone, kNone, kNone, kNone);
      for (size_t k = 0; k < 4 && i + k < ppas.size(); ++k) row.set_lane(k, ppas[i + k]);
      beats.push_back(row);
    }
  }

  static std::vector<Beat> ReleaseRecord(const std::vector<uint32_t>& retired,
                                         const std::vector<uint32_t>& rolled,
                                         const std::vector<uint32_t>& dropped, bool summary,
                                         uint64_t seq) {
    // Section counts are in beats, as the specification's record format says
    const unsigned retired_beats = (retired.size() + 3) / 4;
    const unsigned rolled_beats = (rolled.size() + 3) / 4;
    const unsigned dropped_beats = (dropped.size() + 3) / 4;
    const unsigned payload = retired_beats + rolled_beats + dropped_beats;
    const uint32_t aux = static_cast<uint32_t>(retired_beats & 0xF) |
                         (static_cast<uint32_t>(rolled_beats & 0xFFF) << 4) |
                         (static_cast<uint32_t>(dropped_beats & 0xF) << 16);
    std::vector<Beat> beats;
    beats.push_back(Header(kRelease, summary ? 1 : 0, payload + 2, 0, aux, seq));
    Section(beats, retired);
    Section(beats, rolled);
    Section(beats, dropped);
    return Seal(beats);
  }
};

// Persistent buffer and DRAM image, one map entry per 16-byte beat
struct Memory {
  std::map<uint64_t, Beat> beats;
  std::set<uint64_t> read_errors;   // beat addresses whose reads return SLVERR
  std::set<uint64_t> read_errors_once;  // the same for the first read only
  std::set<uint64_t> write_errors;  // beat addresses whose writes return SLVERR

  static Beat Filler(uint64_t addr) {
    uint64_t x = addr * 0x9E3779B97F4A7C15ull + 0x1234567ull;
    x ^= x >> 29;
    Beat b;
    b.lo = x * 0xBF58476D1CE4E5B9ull;
    b.hi = (x ^ (x >> 31)) * 0x94D049BB133111EBull;
    return b;
  }
  Beat Read(uint64_t addr) const {
    auto it = beats.find(addr & ~0xFull);
    return it == beats.end() ? Filler(addr & ~0xFull) : it->second;
  }
  void Write(uint64_t addr, const Beat& data, uint16_t strb) {
    Beat cur = Read(addr);
    for (int byte = 0; byte < 16; ++byte) {
      if (!((strb >> byte) & 1)) continue;
      uint64_t& dst = byte < 8 ? cur.lo : cur.hi;
      const uint64_t src = byte < 8 ? data.lo : data.hi;
      const unsigned shift = 8 * (byte & 7);
      dst = (dst & ~(0xFFull << shift)) | (src & (0xFFull << shift));
    }
    beats[addr & ~0xFull] = cur;
  }
  static uint64_t RingAddr(uint32_t off) { return kJnlBase + 16ull * (off % kRingBeats); }
  Beat Ring(uint32_t off) const { return Read(RingAddr(off)); }
  void SetRing(uint32_t off, const Beat& b) { beats[RingAddr(off)] = b; }
  uint32_t Entry(uint32_t lpn) const {
    return Read(kL2pBase + 4ull * lpn).lane((lpn >> 0) & 3);
  }
  void SetEntry(uint32_t lpn, uint32_t ppa) {
    Beat b = Read(kL2pBase + 4ull * lpn);
    b.set_lane(lpn & 3, ppa);
    beats[(kL2pBase + 4ull * lpn) & ~0xFull] = b;
  }
};

// Software replay, written from the Replay section of the specification
struct ModelResult {
  int reason = 0;
  uint32_t stop_off = 0;
  uint64_t stop_seq = 0;
  uint32_t zero_beats = 0;
  bool fatal = false;
  bool table_read_error = false;
  int applied = 0;
  std::vector<Release> releases;
  std::vector<uint32_t> record_offsets;       // start of each applied record
  std::vector<size_t> release_marks;          // releases before each applied record
  std::vector<std::map<uint32_t, uint32_t>> tables;  // table after each record, power tests only
  std::map<uint32_t, uint32_t> final_table;
};

ModelResult ModelReplay(Memory mem, uint32_t head_off, uint64_t head_seq,
                        const std::vector<uint32_t>& lpns, bool keep_tables) {
  ModelResult out;
  uint32_t off = head_off;
  uint64_t seq = head_seq;
  uint32_t room = kRingBeats;
  auto snapshot = [&]() {
    std::map<uint32_t, uint32_t> table;
    for (uint32_t lpn : lpns) table[lpn] = mem.Entry(lpn);
    return table;
  };
  if (keep_tables) out.tables.push_back(snapshot());
  auto stop = [&](int reason, bool fatal) {
    out.final_table = snapshot();
    out.reason = reason;
    out.stop_off = off;
    out.stop_seq = seq;
    out.fatal = fatal;
    out.zero_beats = fatal ? 0 : room;
  };
  for (;;) {
    if (room == 0) return stop(kStopLength, false), out;
    if (mem.read_errors.count(Memory::RingAddr(off))) return stop(kStopAxi, true), out;
    const Beat h = mem.Ring(off);
    const unsigned magic = h.lo & 0xFF;
    const unsigned type = (h.lo >> 8) & 3;
    const unsigned len = (h.lo >> 12) & 0xFFF;
    const unsigned count = (h.lo >> 24) & 0x3F;
    const uint32_t aux = static_cast<uint32_t>(h.lo >> 32);
    if (magic != 0xA7) return stop(kStopMagic, false), out;
    if (type == 0) return stop(kStopType, false), out;
    bool len_ok = false;
    const unsigned first = aux & 31;
    if (type == kCommit) {
      const bool count_ok = count >= 1 && count <= 32 && first + count <= 32;
      len_ok = count_ok && len == 2 + ((first + count - 1) >> 2) - (first >> 2) + 1;
    } else if (type == kGc) {
      len_ok = len == 3;
    } else {
      const unsigned retired = aux & 0xF;
      const unsigned rolled = (aux >> 4) & 0xFFF;
      const unsigned dropped = (aux >> 16) & 0xF;
      const unsigned want = 2 + retired + rolled + dropped;
      len_ok = len == want && len <= kSummaryReserve;
    }
    if (!len_ok || len > room) return stop(kStopLength, false), out;
    if (h.hi != seq) return stop(kStopSeq, false), out;
    std::vector<Beat> rec;
    for (unsigned i = 0; i < len; ++i) {
      if (mem.read_errors.count(Memory::RingAddr(off + i))) return stop(kStopAxi, true), out;
      rec.push_back(mem.Ring(off + i));
    }
    const Beat& tail = rec.back();
    if (static_cast<uint32_t>(tail.lo) != BeatsCrc(rec, len - 1) || (tail.lo >> 32) != 0 ||
        tail.hi != 0) {
      return stop(kStopCrc, false), out;
    }

    // Apply
    if (type == kCommit) {
      const uint32_t lpn = aux;
      const uint64_t addr = kL2pBase + 16ull * (lpn >> 2);
      const unsigned groups = len - 2;
      for (unsigned g = 0; g < groups; ++g) {
        if (mem.read_errors.count(addr + 16 * g)) {
          out.table_read_error = true;
          return stop(kStopAxi, true), out;
        }
      }
      for (unsigned g = 0; g < groups; ++g) {
        if (mem.write_errors.count(addr + 16 * g)) return stop(kStopAxi, true), out;
      }
      std::vector<Release> rels;
      for (unsigned i = 0; i < count; ++i) {
        const unsigned mu = first + i;
        const uint32_t target = (lpn & ~31u) + mu;
        const uint32_t fresh = rec[1 + mu / 4 - first / 4].lane(mu & 3);
        const uint32_t old = mem.Entry(target);
        mem.SetEntry(target, fresh);
        if (old != kNone && old != fresh) rels.push_back({old, kOverwritten, seq});
      }
      out.releases.insert(out.releases.end(), rels.begin(), rels.end());
    } else if (type == kGc) {
      const uint32_t lpn = aux;
      const uint32_t src = static_cast<uint32_t>(rec[1].lo);
      const uint32_t dst = static_cast<uint32_t>(rec[1].lo >> 32);
      const uint64_t addr = (kL2pBase + 4ull * lpn) & ~0xFull;
      if (mem.read_errors.count(addr)) {
        out.table_read_error = true;
        return stop(kStopAxi, true), out;
      }
      if (mem.Entry(lpn) == src) {
        if (mem.write_errors.count(addr)) return stop(kStopAxi, true), out;
        mem.SetEntry(lpn, dst);
        out.releases.push_back({src, kGcSource, seq});
      } else {
        out.releases.push_back({dst, kGcDropped, seq});
      }
    } else {
      const unsigned retired_beats = aux & 0xF;
      const unsigned rolled_beats = (aux >> 4) & 0xFFF;
      for (unsigned j = 0; j + 2 < len; ++j) {
        const unsigned reason =
            j < retired_beats ? kRetired
                              : (j < retired_beats + rolled_beats ? kRolledBack : kGcDropped);
        for (unsigned k = 0; k < 4; ++k) {
          const uint32_t ppa = rec[1 + j].lane(k);
          if (ppa != kNone) out.releases.push_back({ppa, reason, seq});
        }
      }
    }
    out.record_offsets.push_back(off);
    out.release_marks.push_back(out.releases.size());
    if (keep_tables) out.tables.push_back(snapshot());
    ++out.applied;
    off = (off + len) % kRingBeats;
    room -= len;
    ++seq;
  }
}

// Ring builder, keeping its own view of the table to aim GC sources
struct RingBuilder {
  Memory& mem;
  std::mt19937& rng;
  uint32_t off;
  uint64_t seq;
  uint32_t next_ppa = 0x00200000u;
  std::vector<uint32_t> chunks;
  std::map<uint32_t, uint32_t> table;
  std::vector<uint32_t> lpns;
  std::vector<uint32_t> touched;

  RingBuilder(Memory& m, std::mt19937& r, uint32_t head_off, uint64_t head_seq, int chunk_count)
      : mem(m), rng(r), off(head_off), seq(head_seq) {
    for (int c = 0; c < chunk_count; ++c) chunks.push_back(0x1000u + 7u * c + (rng() % 5) * 100u);
    for (uint32_t chunk : chunks) {
      for (uint32_t mu = 0; mu < 32; ++mu) {
        const uint32_t lpn = chunk * 32 + mu;
        const uint32_t ppa = (rng() % 4 == 0) ? kNone : Fresh();
        mem.SetEntry(lpn, ppa);
        table[lpn] = ppa;
        lpns.push_back(lpn);
      }
    }
  }
  unsigned Draw(unsigned n) { return static_cast<unsigned>(rng() % n); }
  uint32_t Fresh() { return next_ppa++; }
  uint32_t Lpn() { return chunks[Draw(chunks.size())] * 32 + Draw(32); }

  void Put(const std::vector<Beat>& beats) {
    for (size_t i = 0; i < beats.size(); ++i) mem.SetRing(off + i, beats[i]);
    off = (off + beats.size()) % kRingBeats;
    ++seq;
  }
  std::vector<Beat> MakeCommit() {
    const uint32_t lpn = Lpn();
    const unsigned room = 32 - (lpn & 31);
    const unsigned count = 1 + Draw(std::min(room, Draw(3) == 0 ? 32u : 6u));
    touched.push_back(lpn);
    std::vector<uint32_t> ppas;
    for (unsigned i = 0; i < count; ++i) {
      // An occasional rewrite of the same PPA must not release it
      const uint32_t cur = table[lpn + i];
      ppas.push_back((cur != kNone && Draw(10) == 0) ? cur : Fresh());
      table[lpn + i] = ppas.back();
    }
    return Encoder::Commit(lpn, count, ppas, seq);
  }
  std::vector<Beat> MakeGc() {
    const uint32_t lpn = Lpn();
    const uint32_t cur = table[lpn];
    const bool land = cur != kNone && Draw(3) != 0;
    const uint32_t src = land ? cur : Fresh();
    const uint32_t dst = Fresh();
    if (land) table[lpn] = dst;
    return Encoder::Gc(lpn, src, dst, Draw(256), seq);
  }
  std::vector<Beat> MakeRelease(unsigned max_rolled) {
    std::vector<uint32_t> retired(Draw(16));
    std::vector<uint32_t> rolled(Draw(max_rolled + 1));
    std::vector<uint32_t> dropped(Draw(16));
    for (auto& p : retired) p = Fresh();
    for (auto& p : rolled) p = Fresh();
    for (auto& p : dropped) p = Fresh();
    return Encoder::ReleaseRecord(retired, rolled, dropped, Draw(4) == 0, seq);
  }
  std::vector<Beat> MakeAny() {
    const unsigned pick = Draw(10);
    if (pick < 6) return MakeCommit();
    if (pick < 8) return MakeGc();
    return MakeRelease(Draw(8) == 0 ? 600 : 40);
  }
};

struct Options {
  std::string name;
  uint32_t seed = 1;
  int ready_percent = 75;
  int min_latency = 20;
  int max_latency = 120;
  int64_t power_fail_at = -1;  // cycle after start
  int64_t reset_at = -1;       // cycle after start
  uint64_t max_cycles = 400000;
};

struct RunResult {
  bool finished = false;
  bool done = false;
  bool quiesced = false;
  int reason = 0;
  uint32_t stop_off = 0;
  uint64_t stop_seq = 0;
  bool fatal = false;
  int init_pulses = 0;
  int err_pulses = 0;
  int table_error_pulses = 0;
  int replayed = 0;
  std::vector<Release> releases;
  uint64_t cycles = 0;
};

class Bench {
 public:
  Bench(const Options& opt, int argc, char** argv) : opt_(opt), rng_(opt.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    const char* args[] = {"replay_tb", "+verilator+rand+reset+2"};
    ctx_->commandArgs(2, args);
    ctx_->commandArgsAdd(argc, const_cast<const char**>(argv));
    ctx_->randSeed(static_cast<int>(opt.seed));
    dut_ = std::make_unique<Vbza_replay>(ctx_.get());
  }

  Memory mem;
  std::mt19937& rng() { return rng_; }
  int errors() const { return errors_; }
  uint64_t held_cycles() const { return rel_held_cycles_; }
  void SetReady(int percent) { opt_.ready_percent = percent; }
  void StallAfter(size_t releases) { stall_after_ = releases; }
  bool stall_done() const { return stall_done_; }

  void Fail(const std::string& what) {
    ++errors_;
    if (errors_ <= 12) {
      std::printf("  ERROR [%s seed %u cycle %llu] %s\n", opt_.name.c_str(), opt_.seed,
                  static_cast<unsigned long long>(cycle_), what.c_str());
    }
  }

  void Reset(int cycles) {
    dut_->rst_n = 0;
    DriveIdle();
    for (int i = 0; i < cycles; ++i) Edge();
    DropTraffic();
    dut_->rst_n = 1;
  }

  // Start a replay and run it to completion, or to the injected reset
  RunResult Run(uint32_t head_off, uint64_t head_seq, const Options& run_opt);

  // Check the outcome against the model
  void Compare(const RunResult& got, const ModelResult& want, const Memory& before,
               const std::vector<uint32_t>& lpns);

  // Check a replay that a ring read error stopped, against the walk without it
  void CompareRingError(const RunResult& got, const ModelResult& clean, size_t failed_record,
                        uint64_t head_seq, const Memory& before, const std::vector<uint32_t>& lpns);

 private:
  bool Chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  unsigned Draw(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  void DriveIdle();
  void Edge();
  void DropTraffic();
  void Cycle(RunResult& result, bool power_fail);

  struct ReadBurst {
    uint64_t addr;
    unsigned beats;
    unsigned sent;
    unsigned tag;
    uint64_t due;
  };
  struct WriteBurst {
    uint64_t addr;
    unsigned beats;
    unsigned sent;
    bool error;
  };

  Options opt_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vbza_replay> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int debug_cycles_ = std::getenv("REPLAY_DEBUG") ? std::atoi(std::getenv("REPLAY_DEBUG")) : 0;

  std::vector<ReadBurst> reads_;
  std::deque<WriteBurst> aw_queue_;
  std::deque<std::pair<uint64_t, bool>> b_queue_;  // due cycle, error
  uint64_t last_b_due_ = 0;

  // Protocol tracking
  bool ar_was_valid_ = false;
  bool aw_was_valid_ = false;
  bool rel_was_valid_ = false;
  uint64_t ar_payload_ = 0;
  uint64_t aw_payload_ = 0;
  uint64_t rel_payload_ = 0;

  // Release arbiter output stage
  int rel_stage_ = 0;
  uint64_t rel_held_cycles_ = 0;
  size_t stall_after_ = 0;
  bool stalling_ = false;
  bool stall_done_ = false;
  int quiet_cycles_ = 0;
  int fatal_due_ = 0;  // cycles left for FATAL after a ring read error
  bool power_fail_ = false;
  bool ar_valid_before_power_ = false;
  bool aw_valid_before_power_ = false;
};

void Bench::DriveIdle() {
  dut_->cr_replay_start = 0;
  dut_->cr_jnl_base = kJnlBase;
  dut_->cr_l2p_base = kL2pBase;
  dut_->pw_taken = 0;
  dut_->ax_rp_ar_ready = 0;
  dut_->ax_rp_r_valid = 0;
  dut_->ax_rp_aw_ready = 0;
  dut_->ax_rp_w_ready = 0;
  dut_->ax_rp_b_valid = 0;
  dut_->ra_rp_rel_ready = 0;
  dut_->ra_rp_rel_held = 0;
}

void Bench::Edge() {
  dut_->clk = 0;
  dut_->eval();
  dut_->clk = 1;
  dut_->eval();
  ++cycle_;
}

// The interconnect is reset with the block, so nothing in flight survives
void Bench::DropTraffic() {
  reads_.clear();
  aw_queue_.clear();
  b_queue_.clear();
  last_b_due_ = 0;
  ar_was_valid_ = aw_was_valid_ = rel_was_valid_ = false;
  rel_stage_ = 0;
  fatal_due_ = 0;
}

void Bench::Cycle(RunResult& result, bool power_fail) {
  Vbza_replay& d = *dut_;
  d.pw_taken = power_fail ? 1 : 0;

  // Draw the readies, with a stall window now and then
  const int limit = (cycle_ % 97) < 19 ? 0 : opt_.ready_percent;
  d.ax_rp_ar_ready = (reads_.size() < static_cast<size_t>(kReadsOutstanding) && Chance(limit));
  d.ax_rp_aw_ready = Chance(limit);
  bool w_open = false;
  for (auto& w : aw_queue_) {
    if (w.sent < w.beats) {
      w_open = true;
      break;
    }
  }
  d.ax_rp_w_ready = w_open && Chance(limit);
  // Hold the port from the walk's last release until the replay has gone quiet
  if (stall_after_ > 0 && !stall_done_ && result.releases.size() >= stall_after_) stalling_ = true;
  if (stalling_) {
    const bool quiet = result.err_pulses > 0 && reads_.empty() && aw_queue_.empty() && b_queue_.empty() &&
                       !d.rp_ar_valid && !d.rp_aw_valid;
    quiet_cycles_ = quiet ? quiet_cycles_ + 1 : 0;
    if (quiet_cycles_ > 50) {
      stalling_ = false;
      stall_done_ = true;
    }
  }

  // The arbiter's output stage holds two releases and drains at the port
  const bool stage_take = rel_stage_ > 0 && !stalling_ && Chance(limit);
  d.ra_rp_rel_ready = d.rp_rel_valid && Chance(limit) && rel_stage_ < 2;
  d.ra_rp_rel_held = rel_stage_ > 0;
  if (rel_stage_ > 0) ++rel_held_cycles_;

  // Return one read beat from any burst that is due
  d.ax_rp_r_valid = 0;
  std::vector<size_t> due;
  for (size_t i = 0; i < reads_.size(); ++i) {
    if (reads_[i].due <= cycle_) due.push_back(i);
  }
  size_t finished_read = 0;
  bool read_finished = false;
  if (!due.empty() && Chance(90)) {
    ReadBurst& burst = reads_[due[Draw(due.size())]];
    const uint64_t addr = burst.addr + 16ull * burst.sent;
    const Beat beat = mem.Read(addr);
    d.ax_rp_r_valid = 1;
    d.ax_rp_r_data[0] = static_cast<uint32_t>(beat.lo);
    d.ax_rp_r_data[1] = static_cast<uint32_t>(beat.lo >> 32);
    d.ax_rp_r_data[2] = static_cast<uint32_t>(beat.hi);
    d.ax_rp_r_data[3] = static_cast<uint32_t>(beat.hi >> 32);
    const bool first_read_fails = mem.read_errors_once.erase(addr) != 0;
    d.ax_rp_r_resp = (mem.read_errors.count(addr) || first_read_fails) ? 2 : 0;
    d.ax_rp_r_rtag = burst.tag;
    // FATAL must follow an error response on the ring within two cycles
    const bool ring = burst.addr >= kJnlBase && burst.addr < kJnlBase + 16ull * kRingBeats;
    if (ring && d.ax_rp_r_resp != 0 && fatal_due_ == 0) fatal_due_ = 2;
    ++burst.sent;
    d.ax_rp_r_last = burst.sent == burst.beats;
    if (burst.sent == burst.beats) {
      finished_read = static_cast<size_t>(&burst - reads_.data());
      read_finished = true;
    }
  }

  // Return a write response in order
  d.ax_rp_b_valid = 0;
  if (!b_queue_.empty() && b_queue_.front().first <= cycle_) {
    d.ax_rp_b_valid = 1;
    d.ax_rp_b_resp = b_queue_.front().second ? 2 : 0;
    b_queue_.pop_front();
  }

  d.clk = 0;
  d.eval();

  if (debug_cycles_ > 0) {
    --debug_cycles_;
    std::printf("    %llu: busy %d ar %d/%d %010llx len %u tag %u r %d tag %u last %d aw %d/%d w %d/%d "
                "rel %d/%d\n",
                static_cast<unsigned long long>(cycle_), d.rp_busy, d.rp_ar_valid,
                d.ax_rp_ar_ready, static_cast<unsigned long long>(d.rp_ar_addr), d.rp_ar_len,
                d.rp_ar_rtag, d.ax_rp_r_valid, d.ax_rp_r_rtag, d.ax_rp_r_last, d.rp_aw_valid,
                d.ax_rp_aw_ready, d.rp_w_valid, d.ax_rp_w_ready, d.rp_rel_valid,
                d.ra_rp_rel_ready);
  }

  // Sample the handshakes before the edge
  const bool ar_fire = d.rp_ar_valid && d.ax_rp_ar_ready;
  const bool aw_fire = d.rp_aw_valid && d.ax_rp_aw_ready;
  const bool w_fire = d.rp_w_valid && d.ax_rp_w_ready;
  const bool rel_fire = d.rp_rel_valid && d.ra_rp_rel_ready;

  // Valid and payload hold until the transfer
  const uint64_t ar_now = d.rp_ar_addr ^ (static_cast<uint64_t>(d.rp_ar_len) << 40) ^
                          (static_cast<uint64_t>(d.rp_ar_rtag) << 52);
  const uint64_t aw_now = d.rp_aw_addr ^ (static_cast<uint64_t>(d.rp_aw_len) << 40);
  const uint64_t rel_now = d.rp_rel_ppa ^ (static_cast<uint64_t>(d.rp_rel_reason) << 32) ^
                           (d.rp_rel_seq * 0x9E3779B97F4A7C15ull);
  if (ar_was_valid_ && (!d.rp_ar_valid || ar_now != ar_payload_)) Fail("AR changed before ready");
  if (aw_was_valid_ && (!d.rp_aw_valid || aw_now != aw_payload_)) Fail("AW changed before ready");
  if (rel_was_valid_ && (!d.rp_rel_valid || rel_now != rel_payload_))
    Fail("release changed before ready");
  if (power_fail && !power_fail_) {
    power_fail_ = true;
    ar_valid_before_power_ = d.rp_ar_valid;
    aw_valid_before_power_ = d.rp_aw_valid;
  }
  if (power_fail_ && d.rp_ar_valid && !ar_valid_before_power_) Fail("AR raised after power fail");
  if (power_fail_ && d.rp_aw_valid && !aw_valid_before_power_) Fail("AW raised after power fail");
  if (ar_fire) ar_valid_before_power_ = false;
  if (aw_fire) aw_valid_before_power_ = false;
  ar_was_valid_ = d.rp_ar_valid && !ar_fire;
  aw_was_valid_ = d.rp_aw_valid && !aw_fire;
  rel_was_valid_ = d.rp_rel_valid && !rel_fire;
  ar_payload_ = ar_now;
  aw_payload_ = aw_now;
  rel_payload_ = rel_now;

  if (ar_fire) {
    const uint64_t addr = d.rp_ar_addr;
    const unsigned beats = d.rp_ar_len + 1u;
    if (beats > 16) Fail("AR burst longer than 16 beats");
    if ((addr & 0xFFF) + 16ull * beats > 0x1000) Fail("AR burst crosses 4 KiB");
    for (auto& r : reads_) {
      if (r.tag == d.rp_ar_rtag) Fail("AR tag reused while outstanding");
    }
    const bool ring = addr >= kJnlBase && addr < kJnlBase + 16ull * kRingBeats;
    const bool table = addr >= kL2pBase && addr < kL2pBase + (1ull << 34);
    if (!ring && !table) Fail("AR outside the ring and the table");
    const unsigned latency =
        opt_.min_latency + Draw(static_cast<unsigned>(opt_.max_latency - opt_.min_latency + 1));
    reads_.push_back({addr, beats, 0, d.rp_ar_rtag, cycle_ + latency});
  }
  if (aw_fire) {
    const uint64_t addr = d.rp_aw_addr;
    const unsigned beats = d.rp_aw_len + 1u;
    if (beats > 16) Fail("AW burst longer than 16 beats");
    if ((addr & 0xFFF) + 16ull * beats > 0x1000) Fail("AW burst crosses 4 KiB");
    bool error = false;
    for (unsigned i = 0; i < beats; ++i) error |= mem.write_errors.count(addr + 16ull * i) != 0;
    aw_queue_.push_back({addr, beats, 0, error});
  }
  if (w_fire) {
    WriteBurst* burst = nullptr;
    for (auto& w : aw_queue_) {
      if (w.sent < w.beats) {
        burst = &w;
        break;
      }
    }
    if (!burst) {
      Fail("W beat without an address");
    } else {
      Beat beat;
      beat.lo = d.rp_w_data[0] | (static_cast<uint64_t>(d.rp_w_data[1]) << 32);
      beat.hi = d.rp_w_data[2] | (static_cast<uint64_t>(d.rp_w_data[3]) << 32);
      const uint64_t addr = burst->addr + 16ull * burst->sent;
      if (!burst->error) mem.Write(addr, beat, d.rp_w_strb);
      ++burst->sent;
      if (d.rp_w_last != (burst->sent == burst->beats)) Fail("W last does not match AW length");
      if (burst->sent == burst->beats) {
        const uint64_t due = std::max(
            last_b_due_ + 1, cycle_ + opt_.min_latency + Draw(opt_.max_latency - opt_.min_latency));
        last_b_due_ = due;
        b_queue_.push_back({due, burst->error});
      }
    }
    while (!aw_queue_.empty() && aw_queue_.front().sent == aw_queue_.front().beats)
      aw_queue_.pop_front();
  }
  if (rel_fire) {
    result.releases.push_back({d.rp_rel_ppa, d.rp_rel_reason, d.rp_rel_seq});
  }
  if (read_finished) reads_.erase(reads_.begin() + static_cast<long>(finished_read));
  rel_stage_ += (rel_fire ? 1 : 0) - (stage_take ? 1 : 0);

  d.clk = 1;
  d.eval();
  ++cycle_;

  if (fatal_due_ > 0 && --fatal_due_ == 0 && !d.rp_fatal)
    Fail("FATAL not set two cycles after a ring read error response");

  // Status pulses
  if (d.rp_init_valid && (d.rp_rel_valid || rel_stage_ > 0))
    Fail("stop point applied while a release waits at the port");
  if (d.rp_init_valid) ++result.init_pulses;
  if (d.rp_cnt_replayed) ++result.replayed;
  if (d.rp_err_axi) ++result.table_error_pulses;
  if (d.rp_stop_valid) {
    ++result.err_pulses;
    result.reason = d.rp_stop_reason;
    result.stop_off = d.rp_stop_off;
    result.stop_seq = d.rp_stop_seq;
  }
}

RunResult Bench::Run(uint32_t head_off, uint64_t head_seq, const Options& run_opt) {
  RunResult result;
  Vbza_replay& d = *dut_;
  power_fail_ = false;
  ar_valid_before_power_ = aw_valid_before_power_ = false;

  d.cr_head_off = head_off;
  d.cr_head_seq = head_seq;
  d.cr_replay_start = 1;
  const uint64_t begin = cycle_;
  Cycle(result, false);
  d.cr_replay_start = 0;
  if (!d.rp_busy) Fail("busy not set after start");
  if (d.rp_done || d.rp_quiesced) Fail("done or quiesced still set after start");

  while (cycle_ - begin < opt_.max_cycles) {
    const int64_t elapsed = static_cast<int64_t>(cycle_ - begin);
    if (run_opt.reset_at >= 0 && elapsed == run_opt.reset_at) {
      result.cycles = cycle_ - begin;
      return result;
    }
    const bool power_fail = run_opt.power_fail_at >= 0 && elapsed >= run_opt.power_fail_at;
    Cycle(result, power_fail);
    if (d.rp_done || d.rp_quiesced) {
      result.finished = true;
      break;
    }
    if (elapsed > 0 && elapsed % 200000 == 0) {
      std::printf("  %s: %lld cycles, %d records replayed, %zu releases\n", opt_.name.c_str(),
                  static_cast<long long>(elapsed), result.replayed, result.releases.size());
    }
  }
  result.cycles = cycle_ - begin;
  result.done = d.rp_done;
  result.quiesced = d.rp_quiesced;
  result.fatal = d.rp_fatal;
  if (!result.finished) {
    Fail("replay did not finish");
    return result;
  }
  if (d.rp_busy) Fail("busy still set at the end");
  if (d.rp_stop_reason != result.reason && !result.quiesced) Fail("stop reason changed after the stop");
  if (result.quiesced) result.reason = d.rp_stop_reason;

  // Let pulses settle and check that nothing is left in flight
  for (int i = 0; i < 4; ++i) Cycle(result, power_fail_);
  if (!reads_.empty()) Fail("reads outstanding at the end");
  if (!aw_queue_.empty() || !b_queue_.empty()) Fail("writes outstanding at the end");
  if (d.rp_ar_valid || d.rp_aw_valid || d.rp_w_valid) Fail("request valid at the end");
  for (int i = 0; i < 64 && (d.rp_rel_valid || rel_stage_ > 0); ++i) {
    d.ra_rp_rel_ready = 1;
    Cycle(result, power_fail_);
  }
  return result;
}

void Bench::Compare(const RunResult& got, const ModelResult& want, const Memory& before,
                    const std::vector<uint32_t>& lpns) {
  char text[256];
  if (!got.finished) return;
  if (!got.done) Fail("done not set");
  if (got.quiesced) Fail("quiesced without a power fail");
  if (got.reason != want.reason || got.stop_off != want.stop_off ||
      got.stop_seq != want.stop_seq) {
    std::snprintf(text, sizeof text, "stop %d at %u seq %llu, expected %d at %u seq %llu",
                  got.reason, got.stop_off, static_cast<unsigned long long>(got.stop_seq),
                  want.reason, want.stop_off, static_cast<unsigned long long>(want.stop_seq));
    Fail(text);
  }
  if (got.err_pulses != 1) Fail("stop not logged exactly once");
  if (got.table_error_pulses != (want.table_read_error ? 1 : 0))
    Fail("table read error not flagged exactly once");
  if (got.init_pulses != (want.fatal ? 0 : 1)) Fail("init pulse count wrong");
  if (got.fatal != want.fatal) Fail("fatal flag wrong");
  if (got.replayed != want.applied) {
    std::snprintf(text, sizeof text, "%d records replayed, expected %d", got.replayed,
                  want.applied);
    Fail(text);
  }
  if (got.releases.size() != want.releases.size()) {
    std::snprintf(text, sizeof text, "%zu releases, expected %zu", got.releases.size(),
                  want.releases.size());
    Fail(text);
  }
  for (size_t i = 0; i < std::min(got.releases.size(), want.releases.size()); ++i) {
    if (!(got.releases[i] == want.releases[i])) {
      std::snprintf(text, sizeof text,
                    "release %zu is %08x reason %u seq %llu, expected %08x reason %u seq %llu", i,
                    got.releases[i].ppa, got.releases[i].reason,
                    static_cast<unsigned long long>(got.releases[i].seq), want.releases[i].ppa,
                    want.releases[i].reason, static_cast<unsigned long long>(want.releases[i].seq));
      Fail(text);
      break;
    }
  }

  // Table against the model
  const auto& table = want.final_table;
  for (uint32_t lpn : lpns) {
    if (mem.Entry(lpn) != table.at(lpn)) {
      std::snprintf(text, sizeof text, "L2P entry %u is %08x, expected %08x", lpn, mem.Entry(lpn),
                    table.at(lpn));
      Fail(text);
      break;
    }
  }

  // Ring zeroed from the stop point to the head and untouched elsewhere
  for (uint32_t i = 0; i < kRingBeats; ++i) {
    const uint32_t off = (want.stop_off + i) % kRingBeats;
    const bool zeroed = i < want.zero_beats;
    const Beat expect = zeroed ? Beat{} : before.Ring(off);
    if (mem.Ring(off) != expect) {
      std::snprintf(text, sizeof text, "ring beat %u %s", off,
                    zeroed ? "not zeroed" : "changed outside the zeroed range");
      Fail(text);
      break;
    }
  }
}

// The walk stops at the record it is on when the error response comes, which
// may lie before the record that holds the failed beat. Every record before
// the stop point is applied in full, the record at the stop point at most up
// to its table write and part of its releases, and nothing from the failed
// record on. Nothing is zeroed.
void Bench::CompareRingError(const RunResult& got, const ModelResult& clean, size_t failed_record,
                             uint64_t head_seq, const Memory& before,
                             const std::vector<uint32_t>& lpns) {
  char text[256];
  if (!got.finished) return;
  if (!got.done || got.quiesced) Fail("done not set, or quiesced without a power fail");
  if (got.reason != kStopAxi || !got.fatal) {
    std::snprintf(text, sizeof text, "stop reason %d fatal %d, expected %d and fatal", got.reason,
                  got.fatal ? 1 : 0, kStopAxi);
    Fail(text);
  }
  if (got.err_pulses != 1) Fail("stop not logged exactly once");
  if (got.table_error_pulses != 0) Fail("table read error flagged for a ring read");
  if (got.init_pulses != 0) Fail("init pulse after a fatal stop");

  // Stop point at a record boundary no later than the failed record
  const uint64_t index = got.stop_seq - head_seq;
  if (got.stop_seq < head_seq || index > failed_record) {
    std::snprintf(text, sizeof text, "stop seq %llu past the failed record, seq %llu",
                  static_cast<unsigned long long>(got.stop_seq),
                  static_cast<unsigned long long>(head_seq + failed_record));
    Fail(text);
    return;
  }
  const uint32_t expect_off =
      index < clean.record_offsets.size() ? clean.record_offsets[index] : clean.stop_off;
  if (got.stop_off != expect_off) Fail("stop offset does not match its sequence");
  if (got.replayed != static_cast<int>(index)) {
    std::snprintf(text, sizeof text, "%d records replayed, stop point after %llu", got.replayed,
                  static_cast<unsigned long long>(index));
    Fail(text);
  }

  // Releases of the records before the stop point, then part of its own
  const size_t done = index > 0 ? clean.release_marks[index - 1] : 0;
  const size_t most = index < failed_record ? clean.release_marks[index] : done;
  if (got.releases.size() < done || got.releases.size() > most) {
    std::snprintf(text, sizeof text, "%zu releases, expected %zu to %zu", got.releases.size(), done,
                  most);
    Fail(text);
  }
  for (size_t i = 0; i < std::min(got.releases.size(), clean.releases.size()); ++i) {
    if (!(got.releases[i] == clean.releases[i])) {
      Fail("releases are not a prefix of the model's");
      break;
    }
  }

  // Table before the stop record, or after it when it was applied
  bool match_before = true;
  bool match_after = index < failed_record;
  for (uint32_t lpn : lpns) {
    match_before &= mem.Entry(lpn) == clean.tables[index].at(lpn);
    if (match_after) match_after &= mem.Entry(lpn) == clean.tables[index + 1].at(lpn);
  }
  if (!match_before && !match_after) Fail("table is not a record boundary state");

  for (uint32_t off = 0; off < kRingBeats; ++off) {
    if (mem.Ring(off) != before.Ring(off)) {
      std::snprintf(text, sizeof text, "ring beat %u changed after a fatal stop", off);
      Fail(text);
      break;
    }
  }
}

// Scenario plumbing
struct Scenario {
  std::string name;
  uint32_t head_off;
  uint64_t head_seq;
};

void PrintResult(const char* name, const RunResult& r, const ModelResult& m) {
  std::printf("  %s: stop reason %d at offset %u seq %llu, %d records, %zu releases, %llu cycles"
              " (model %d records)\n",
              name, r.reason, r.stop_off, static_cast<unsigned long long>(r.stop_seq), r.replayed,
              r.releases.size(), static_cast<unsigned long long>(r.cycles), m.applied);
}

int RunCase(const std::string& name, uint32_t seed, int argc, char** argv) {
  Options opt;
  opt.name = name;
  // Every case draws its own ring from the seed and its name
  uint32_t name_hash = 2166136261u;
  for (char c : name) name_hash = (name_hash ^ static_cast<uint8_t>(c)) * 16777619u;
  opt.seed = seed * 7919u + name_hash;
  std::mt19937 pick(opt.seed);
  opt.ready_percent = 50 + static_cast<int>(pick() % 51);
  Bench bench(opt, argc, argv);
  std::mt19937& rng = bench.rng();
  Memory& mem = bench.mem;

  // Earlier lap: old records everywhere in the ring
  uint32_t head_off = rng() % kRingBeats;
  uint64_t head_seq = 1000 + rng() % 100000;
  if (name == "wrap") head_off = kRingBeats - 23;
  if (name == "ring_dropped_error") head_off &= ~15u;
  if (name == "seq_carry") head_seq = 0x00000000FFFFFFFDull;
  if (name == "full_lap" || name == "past_head") head_off = rng() % 64;

  RingBuilder old_lap(mem, rng, (head_off + 5000) % kRingBeats, head_seq - 100000, 6);
  if (name != "full_lap" && name != "past_head") {
    while (old_lap.off != (head_off + 4000) % kRingBeats) {
      const auto rec = old_lap.MakeAny();
      const uint32_t left = (head_off + 4000 + kRingBeats - old_lap.off) % kRingBeats;
      if (rec.size() > left) {
        for (uint32_t i = 0; i < left; ++i) mem.SetRing(old_lap.off + i, Beat{});
        break;
      }
      old_lap.Put(rec);
    }
  }

  RingBuilder ring(mem, rng, head_off, head_seq, 0);
  for (uint32_t lpn : old_lap.lpns) ring.table[lpn] = mem.Entry(lpn);
  ring.chunks = old_lap.chunks;
  ring.lpns = old_lap.lpns;
  ring.next_ppa = old_lap.next_ppa + 0x10000;

  int records = 20 + static_cast<int>(rng() % 40);
  if (name == "wrap") records = 30;
  std::vector<uint32_t> starts;
  uint32_t end_off = 0;
  auto build = [&](int n) {
    for (int i = 0; i < n; ++i) {
      starts.push_back(ring.off);
      ring.Put(ring.MakeAny());
    }
    end_off = ring.off;
  };

  Options run_opt = opt;
  uint32_t failed_beat = kRingBeats;
  if (name == "basic" || name == "wrap" || name == "seq_carry" || name == "random" ||
      name == "release_stall") {
    build(records);
    // End of the journal: a zero beat, or the earlier lap's data for random
    if (name != "random") mem.SetRing(end_off, Beat{});
  } else if (name == "torn") {
    build(records);
    auto rec = ring.MakeAny();
    const unsigned cut = 1 + rng() % (rec.size() - 1);
    rec[cut].lo ^= 1ull << (rng() % 64);
    ring.Put(rec);
  } else if (name == "stale_lap") {
    build(records);
    // A whole record of the earlier lap at the end, valid except for its sequence
    const uint64_t keep = ring.seq;
    ring.seq = head_seq - 2000;
    ring.Put(ring.MakeCommit());
    ring.seq = keep;
  } else if (name == "bad_type") {
    build(records);
    auto rec = ring.MakeGc();
    rec[0].lo &= ~0x300ull;
    rec = Encoder::Seal(std::vector<Beat>(rec.begin(), rec.end() - 1));
    ring.Put(rec);
  } else if (name == "bad_length") {
    build(records);
    // A COMMIT whose range leaves its chunk, with a consistent length and CRC
    std::vector<Beat> body;
    body.push_back(Encoder::Header(kCommit, 0, 3, 4, ring.chunks[0] * 32 + 30, ring.seq));
    body.push_back(Lanes(kNone, kNone, 0x1234, 0x1235));
    ring.Put(Encoder::Seal(body));
  } else if (name == "full_lap") {
    // Bare RELEASE records fill the ring exactly once
    for (uint32_t i = 0; i < kRingBeats / 2; ++i) {
      ring.Put(Encoder::ReleaseRecord({}, {}, {}, false, ring.seq));
    }
    records = kRingBeats / 2;
  } else if (name == "past_head") {
    // Large summaries fill most of the lap, then a header that would pass the head
    uint32_t used = 0;
    while (used + 517 <= kRingBeats - 300) {
      std::vector<uint32_t> retired(15), rolled(2028), dropped(15);
      for (auto& p : retired) p = (rng() % 8 == 0) ? ring.Fresh() : kNone;
      for (auto& p : rolled) p = (rng() % 8 == 0) ? ring.Fresh() : kNone;
      for (auto& p : dropped) p = (rng() % 8 == 0) ? ring.Fresh() : kNone;
      auto rec = Encoder::ReleaseRecord(retired, rolled, dropped, true, ring.seq);
      used += rec.size();
      ring.Put(rec);
    }
    std::vector<uint32_t> rolled(4 * (kRingBeats - used));
    mem.SetRing(ring.off, Encoder::ReleaseRecord({}, rolled, {}, true, ring.seq)[0]);
  } else if (name == "ring_read_error") {
    build(records);
    failed_beat = (starts[rng() % starts.size()] + rng() % 2) % kRingBeats;
    mem.read_errors.insert(Memory::RingAddr(failed_beat));
  } else if (name == "ring_dropped_error") {
    // A RELEASE record at an aligned head, then an error on the first read of
    // a later beat of the first burst. The rewind for the record's second pass
    // drops that read, so the walk only sees the good second read.
    std::vector<uint32_t> retired(1 + ring.Draw(8)), dropped(ring.Draw(8));
    for (auto& p : retired) p = ring.Fresh();
    for (auto& p : dropped) p = ring.Fresh();
    const auto release = Encoder::ReleaseRecord(retired, {}, dropped, false, ring.seq);
    starts.push_back(ring.off);
    ring.Put(release);
    build(records);
    mem.SetRing(end_off, Beat{});
    failed_beat = (head_off + release.size() + ring.Draw(16 - release.size())) % kRingBeats;
    mem.read_errors_once.insert(Memory::RingAddr(failed_beat));
  } else if (name == "table_read_error" || name == "table_write_error") {
    build(records);
    const uint32_t lpn = ring.touched.empty() ? ring.lpns[0] : ring.touched[rng() % ring.touched.size()];
    const uint64_t addr = (kL2pBase + 4ull * lpn) & ~0xFull;
    if (name == "table_read_error") {
      mem.read_errors.insert(addr);
    } else {
      mem.write_errors.insert(addr);
    }
    mem.SetRing(end_off, Beat{});
  } else if (name == "power_fail" || name == "power_rerun" || name == "reset_rerun" ||
             name == "replay_twice") {
    build(records);
    mem.SetRing(end_off, Beat{});
  } else {
    std::printf("unknown test %s\n", name.c_str());
    return 1;
  }

  std::printf("%s seed %u: head %u seq %llu, %d records, ready %d%%\n", name.c_str(), seed,
              head_off, static_cast<unsigned long long>(head_seq), records, opt.ready_percent);

  const Memory before = mem;
  ModelResult want = ModelReplay(before, head_off, head_seq, ring.lpns, false);
  if (name == "release_stall") bench.StallAfter(want.releases.size());

  // Walk the ring without its failed beat, and find the record that holds it
  ModelResult clean;
  size_t failed_record = 0;
  if (failed_beat < kRingBeats) {
    Memory healed = before;
    healed.read_errors.clear();
    healed.read_errors_once.clear();
    clean = ModelReplay(healed, head_off, head_seq, ring.lpns, true);
    const uint32_t distance = (failed_beat + kRingBeats - head_off) % kRingBeats;
    while (failed_record + 1 < clean.record_offsets.size() &&
           (clean.record_offsets[failed_record + 1] + kRingBeats - head_off) % kRingBeats <= distance)
      ++failed_record;
  }

  bench.Reset(3 + static_cast<int>(rng() % 4));

  if (name == "power_fail" || name == "power_rerun") {
    // Several cuts, each on the original ring and table
    const int cuts = name == "power_fail" ? 40 : 1;
    const ModelResult tables = ModelReplay(before, head_off, head_seq, ring.lpns, true);
    for (int cut = 0; cut < cuts; ++cut) {
      if (cut > 0) {
        bench.mem = before;
        bench.Reset(2);
        // Slow readies keep requests waiting, so cuts land on them too
        bench.SetReady(10 + static_cast<int>(rng() % 91));
      }
      // Cut during the walk or during the zeroing that follows it
      const uint64_t walk_span = 60ull * (want.applied + 2) + 400;
      run_opt.power_fail_at = 2 + static_cast<int64_t>(
          rng() % (rng() % 2 ? walk_span : walk_span + 4ull * want.zero_beats));
      RunResult got = bench.Run(head_off, head_seq, run_opt);
      PrintResult(name.c_str(), got, want);
      if (!got.quiesced || got.done) {
        // The cut came after completion, so the run must match the model
        if (!got.quiesced) {
          bench.Compare(got, want, before, ring.lpns);
        } else {
          bench.Fail("done and quiesced both set");
        }
      } else {
        if (got.reason != kStopPower) bench.Fail("quiesced without stop reason 7");
        if (got.init_pulses != 0) bench.Fail("init pulse after a power fail");
        const uint64_t index = got.stop_seq - head_seq;
        if (index > static_cast<uint64_t>(want.applied)) {
          bench.Fail("stop point beyond the model's end");
        } else {
          const uint32_t expect_off =
              index < want.record_offsets.size() ? want.record_offsets[index] : want.stop_off;
          if (got.stop_off != expect_off) bench.Fail("stop offset does not match its sequence");
          // Releases are a prefix of the model's list
          if (got.releases.size() > want.releases.size()) bench.Fail("too many releases");
          for (size_t i = 0; i < std::min(got.releases.size(), want.releases.size()); ++i) {
            if (!(got.releases[i] == want.releases[i])) {
              bench.Fail("releases are not a prefix of the model's");
              break;
            }
          }
          if (index > 0 && got.releases.size() < want.release_marks[index - 1])
            bench.Fail("releases of an applied record are missing");
          // The table is the state before or after the stopped record
          bool match_before = true;
          bool match_after = index + 1 < tables.tables.size();
          for (uint32_t lpn : ring.lpns) {
            match_before &= bench.mem.Entry(lpn) == tables.tables[index].at(lpn);
            if (match_after) match_after &= bench.mem.Entry(lpn) == tables.tables[index + 1].at(lpn);
          }
          if (!match_before && !match_after) bench.Fail("table is not a record boundary state");
          // Ring beats are original, or zero past the walk's stop point
          for (uint32_t off = 0; off < kRingBeats; ++off) {
            const Beat now = bench.mem.Ring(off);
            if (now == before.Ring(off)) continue;
            const uint32_t from_stop = (off + kRingBeats - want.stop_off) % kRingBeats;
            if (!(now == Beat{}) || from_stop >= want.zero_beats) {
              bench.Fail("ring changed outside the zeroed range");
              break;
            }
          }
        }
      }
      }
    if (name == "power_rerun") {
      // Power returns: reset, restore the checkpoint table, replay in the first cycle
      for (uint32_t lpn : ring.lpns) bench.mem.SetEntry(lpn, before.Entry(lpn));
      const Memory persisted = bench.mem;
      const ModelResult second = ModelReplay(persisted, head_off, head_seq, ring.lpns, false);
      if (second.stop_off != want.stop_off || second.stop_seq != want.stop_seq)
        bench.Fail("an interrupted replay moved the stop point");
      bench.Reset(2);
      Options clean = opt;
      RunResult again = bench.Run(head_off, head_seq, clean);
      PrintResult("rerun", again, second);
      bench.Compare(again, second, persisted, ring.lpns);
    }
  } else if (name == "reset_rerun") {
    const uint64_t walk_span = 60ull * (want.applied + 2) + 400;
    run_opt.reset_at = 2 + static_cast<int64_t>(
        rng() % (rng() % 2 ? walk_span : walk_span + 4ull * want.zero_beats));
    RunResult cut = bench.Run(head_off, head_seq, run_opt);
    std::printf("  reset after %llu cycles, %d records replayed\n",
                static_cast<unsigned long long>(cut.cycles), cut.replayed);
    bench.Reset(1 + static_cast<int>(rng() % 3));
    for (uint32_t lpn : ring.lpns) bench.mem.SetEntry(lpn, before.Entry(lpn));
    const Memory persisted = bench.mem;
    const ModelResult second = ModelReplay(persisted, head_off, head_seq, ring.lpns, false);
    if (second.stop_off != want.stop_off || second.stop_seq != want.stop_seq)
      bench.Fail("a reset replay moved the stop point");
    Options clean = opt;
    RunResult again = bench.Run(head_off, head_seq, clean);
    PrintResult(name.c_str(), again, second);
    bench.Compare(again, second, persisted, ring.lpns);
  } else if (name == "replay_twice") {
    RunResult first = bench.Run(head_off, head_seq, run_opt);
    PrintResult("first", first, want);
    bench.Compare(first, want, before, ring.lpns);
    // A second replay from the same head, table not restored, lands on the same table
    const Memory after = bench.mem;
    const ModelResult second = ModelReplay(after, head_off, head_seq, ring.lpns, false);
    RunResult again = bench.Run(head_off, head_seq, run_opt);
    PrintResult("second", again, second);
    bench.Compare(again, second, after, ring.lpns);
    for (uint32_t lpn : ring.lpns) {
      if (after.Entry(lpn) != bench.mem.Entry(lpn)) {
        bench.Fail("second replay changed the table");
        break;
      }
    }
  } else {
    RunResult got = bench.Run(head_off, head_seq, run_opt);
    PrintResult(name.c_str(), got, want);
    if (failed_beat < kRingBeats) {
      std::printf("  failed beat %u in record %zu\n", failed_beat, failed_record);
      bench.CompareRingError(got, clean, failed_record, head_seq, before, ring.lpns);
    } else {
      bench.Compare(got, want, before, ring.lpns);
    }
    if (name == "full_lap" && (want.reason != kStopLength || want.zero_beats != 0))
      bench.Fail("full lap case not built as intended");
    if (name == "past_head" && want.reason != kStopLength)
      bench.Fail("past head case not built as intended");
    if (name == "torn" && want.reason != kStopCrc) bench.Fail("torn case not built as intended");
    if (name == "stale_lap" && want.reason != kStopSeq)
      bench.Fail("stale case not built as intended");
    if (name == "bad_type" && want.reason != kStopType)
      bench.Fail("bad type case not built as intended");
    if (name == "bad_length" && want.reason != kStopLength)
      bench.Fail("bad length case not built as intended");
    if ((name == "ring_read_error" || name == "table_read_error") && want.reason != kStopAxi)
      bench.Fail("read error case not built as intended");
    if (name == "ring_dropped_error" && !bench.mem.read_errors_once.empty())
      bench.Fail("the failing first read never came");
    if (name == "seq_carry" && (want.stop_seq >> 32) == 0)
      bench.Fail("sequence did not carry into the upper word");
    if (name == "wrap" && want.stop_off > head_off)
      bench.Fail("wrap case did not wrap");
    if (name == "release_stall" && (want.releases.empty() || !bench.stall_done()))
      bench.Fail("release port stall not exercised");
  }

  std::printf("  %s: %llu cycles with a release held at the port\n", name.c_str(),
              static_cast<unsigned long long>(bench.held_cycles()));
  std::printf("%s seed %u: %s\n", name.c_str(), seed, bench.errors() ? "FAILED" : "passed");
  std::fflush(stdout);
  return bench.errors() ? 1 : 0;
}

bool SelfTest() {
  const std::vector<uint8_t> check = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  if (Crc32c(check) != 0xE3069283u) {
    std::printf("CRC-32C self test failed\n");
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "all";
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = static_cast<uint32_t>(std::strtoul(arg.c_str() + 6, nullptr, 0));
  }
  if (!SelfTest()) return 1;
  const std::vector<std::string> all = {
      "basic",           "wrap",           "seq_carry",         "torn",          "stale_lap",
      "bad_type",        "bad_length",     "full_lap",          "past_head",     "ring_read_error",
      "ring_dropped_error", "table_read_error", "table_write_error", "power_fail", "power_rerun",
      "reset_rerun",     "replay_twice",   "random",         "release_stall"};
  int failed = 0;
  for (const auto& name : all) {
    if (test != "all" && test != name) continue;
    failed += RunCase(name, seed, argc, argv);
  }
  std::printf("replay: %d case(s) failed\n", failed);
  return failed ? 1 : 0;
}
