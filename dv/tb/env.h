// Top-level test environment

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vbza_awc_top.h"
#include "bfm.h"
#include "ref_model.h"
#include "report.h"
#include "verilated.h"

namespace bza {

struct ErrlogEntry {
  uint32_t code;
  uint32_t slot;
  uint32_t tag;
  uint32_t detail;
};

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  Reporter report;
  Rng rng;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbza_awc_top> top;
  AxiDram dram;
  Flash flash;
  Host host;
  Apb apb;
  std::unique_ptr<RefModel> model;
  uint64_t cycle = 0;

  // Memory layout and firmware state
  uint64_t l2p_base = 0;
  uint64_t jnl_base = 0;
  uint32_t head_off = 0;
  uint64_t head_seq = 0;
  uint32_t fw_head_off = 0;
  std::vector<uint32_t> chunks;
  uint32_t next_old_ppa = 0x80000000u;
  uint32_t next_gc_ppa = 0xC0000000u;

  // Watchdog and limits
  bool watchdog_enabled = true;
  uint64_t watchdog_limit = 20000;
  uint64_t cycle_limit = 3000000;
  bool expect_write_error = false;
  bool strict_release_order = true;

  // Cycle control
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t timeout, const char* what);
  bool ok() const { return !report.stopped() && !stopped_ && !powered_off_; }
  void stop() {
    stopped_ = true;
    report.halted = true;
  }

  // Reset and bring-up
  void power_up();
  void assert_reset();
  void release_reset();
  bool in_reset() const { return in_reset_; }
  void reset_models();
  void pick_chunks(size_t count);
  void init_table();
  bool bring_up(bool enable_intake = true);
  void check_init_pointers();

  // Firmware access
  uint32_t apb_read(uint16_t addr, bool* slverr = nullptr);
  bool apb_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xF);
  uint64_t apb_read64(uint16_t lo);
  std::vector<ErrlogEntry> read_errlog();
  void checkpoint();

  // Traffic
  uint16_t next_tag();
  uint8_t next_gc_tag();
  Desc random_desc(double read_probability, double invalid_probability);
  Desc range_desc(bool read, uint32_t chunk, uint32_t offset, uint32_t count);
  bool random_gc(GcReq* req, double error_probability);

  // Power and replay support
  // power_good drives power_fail_n. step_hook runs at the start of every cycle
  // and may cut power; while power is off every loop of the test stops. A
  // dispatch_hook takes the place of the model for the transfers of a cycle.
  bool power_good = true;
  bool quiesce_allowed = false;
  bool summary_may_use_reserve = false;
  std::function<void()> step_hook;
  std::function<void()> dispatch_hook;
  std::vector<ExpectedRelease> release_log;
  std::string coverage_file;
  std::vector<std::string> plusargs;
  void power_off() { powered_off_ = true; }
  bool powered_off() const { return powered_off_; }
  void replace_dut(uint64_t reset_seed);
  void power_on(uint64_t reset_seed);

  // End of test
  bool drain(uint64_t timeout);
  void final_checks(bool registers = true);
  int finish();

  // Journal state seen by the testbench
  uint32_t parse_off = 0;
  bool journal_dead = false;
  struct RecordInfo {
    uint32_t offset;
    uint32_t length;
    uint64_t seq;
    uint64_t durable_cycle;
  };
  std::vector<RecordInfo> record_log;
  uint32_t journal_start_off = 0;
  uint64_t journal_start_seq = 0;

 private:
  void dispatch();
  void check_reset_outputs();
  void journal_commit(const WriteBurst& burst);
  void l2p_commit(const WriteBurst& burst);
  void parse_journal();

  bool in_reset_ = false;
  bool stopped_ = false;
  bool powered_off_ = false;
  int dut_count_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t reset_release_cycle_ = 0;
  uint16_t tag_counter_ = 0;
  uint8_t gc_tag_counter_ = 0;
  std::vector<uint8_t> acked_;
  std::vector<uint64_t> beat_aw_;
};

}  // namespace bza
