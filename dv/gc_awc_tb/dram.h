// Shared DRAM and AXI read port models

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <unordered_map>
#include <vector>

#include "ref_model.h"
#include "report.h"
#include "verilated.h"

namespace bza {
namespace gcawc {

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint32_t uniform(uint32_t low, uint32_t high) {
    return high <= low ? low : low + (uint32_t)(engine_() % ((uint64_t)high - low + 1));
  }
  bool chance(double probability) { return probability > 0 && (engine_() % 1000000) < probability * 1000000; }

 private:
  std::mt19937_64 engine_;
};

// Test settings, each can be changed with a plusarg of the same name
struct Knobs {
  uint32_t sb_pages = 64;
  uint32_t chunks = 16;               // shard 0 chunks in use, 32 LPNs each
  uint32_t prefill = 8;               // superblocks that hold the initial mapping
  uint32_t spare = 6;                 // FREE superblocks beyond the allocator's own
  uint32_t gc_reserve = 40;           // superblocks kept for collector destinations
  uint32_t gc_low = 5;
  uint32_t gc_high = 7;
  uint32_t settle = 2048;
  uint32_t target_erases = 12;        // passing erases of superblocks shard 0 wrote
  uint32_t host_inflight = 12;        // write commands in flight at most
  uint32_t max_mus = 8;
  uint32_t host_gap = 20;             // mean cycles between descriptors
  double read_share = 0.1;
  uint32_t read_inflight = 4;         // host reads outstanding at most
  uint32_t dram_latency = 60;
  double backpressure = 0.25;
  uint32_t prog_min = 100;
  uint32_t prog_max = 600;
  double prog_fail = 0.01;
  uint32_t copy_min = 200;
  uint32_t copy_max = 900;
  double copy_fail = 0.02;
  uint32_t load_latency = 300;
  uint32_t erase_latency = 800;
  uint32_t nand_min = 200;            // NAND read of a host read completion
  uint32_t nand_max = 4000;
  uint32_t fence_max = 60;
  uint64_t fence_bound = 0;           // cycles a pending host read holds the fence, 0 for no limit
  uint32_t clear_read_check = 0;      // 1 checks reads of a clear range against kClearReadBound
  uint64_t read_stall = 20000;        // cycles a read may stay pending once its range is clear
  uint32_t checkpoint_interval = 1500;
  uint64_t cycle_limit = 4000000;
};

// AXI4 read channels of one master
struct ReadPins {
  CData* arvalid;
  CData* arready;
  CData* arid;
  QData* araddr;
  CData* arlen;
  CData* arsize;
  CData* arburst;
  CData* arlock;
  CData* arcache;
  CData* arprot;
  CData* rvalid;
  CData* rid;
  EData* rdata;
  CData* rresp;
  CData* rlast;
  CData* rready;
};

struct ReadBurst {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint64_t due = 0;
  uint32_t next = 0;
  std::vector<Beat> data;
};

struct WriteBurst {
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint64_t aw_cycle = 0;
  uint64_t due = 0;
  std::vector<Beat> data;
  std::vector<uint16_t> strobe;
};

class Memory {
 public:
  Beat read_beat(uint64_t addr) const;
  void write_beat(uint64_t addr, const Beat& beat, uint16_t strobe = 0xFFFF);
  uint32_t read_word(uint64_t addr) const { return read_beat(addr).w[(addr >> 2) & 3]; }
  void write_word(uint64_t addr, uint32_t value);

 private:
  std::unordered_map<uint64_t, Beat> beats_;
};

// One AXI read master served by the shared memory
class ReadPort {
 public:
  ReadPort(const char* name, const ReadPins& pins, Memory& memory, Rng& rng, Reporter& report)
      : name_(name), pins_(pins), memory_(memory), rng_(rng), report_(report) {}
  uint32_t latency = 60;
  double backpressure = 0.25;
  std::function<void(const ReadBurst&)> on_request;
  void idle();
  void drive(uint64_t cycle);
  void sample();
  void update(uint64_t cycle);
  bool busy() const { return !bursts_.empty(); }
  bool fired() const { return ar_fire_ || r_fire_; }

 private:
  const char* name_;
  ReadPins pins_;
  Memory& memory_;
  Rng& rng_;
  Reporter& report_;
  std::vector<std::unique_ptr<ReadBurst>> bursts_;
  ReadBurst* hold_ = nullptr;
  bool arready_ = false;
  bool ar_fire_ = false, r_fire_ = false, ar_held_ = false;
  ReadBurst ar_payload_;
  std::vector<uint64_t> ar_last_;
};

}  // namespace gcawc
}  // namespace bza
