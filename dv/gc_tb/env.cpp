// Collector test environment

#include "env.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

#include "Vbza_gc_top.h"
#include "gc_regs.h"
#include "models.h"
#include "verilated.h"

namespace bza {
namespace gc {

using namespace bench;

namespace {

VerilatedContext* make_context(int argc, char** argv) {
  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  return context;
}

uint64_t aligned_base(Rng& rng, uint32_t high_low, uint32_t high_high) {
  return ((uint64_t)rng.uniform(high_low, high_high) << 32) | ((uint64_t)rng.uniform(0, 0xFFFF) << 16);
}

}  // namespace

// Knob presets

void Knobs::set_backpressure(double probability) {
  dram.ar_backpressure = dram.r_backpressure = probability;
  flash.cmd_backpressure = flash.cpl_gap = probability;
  for (auto& s : shard) s.rel_gap = s.req_backpressure = s.rsp_gap = probability;
  allocator.seal_gap = allocator.grant_gap = allocator.free_backpressure = probability;
  firmware.bad_backpressure = probability;
}

void Knobs::set_fast() {
  dram.latency = 20;
  flash.load_latency = 100;
  flash.copy_latency = 200;
  flash.copy_spread = 100;
  flash.erase_latency = 300;
  for (auto& s : shard) {
    s.apply_delay_max = 60;
    s.answer_delay_max = 60;
    s.checkpoint_interval = 1500;
    s.head_write_delay = 20;
  }
  fence.delay_max = 30;
}

// Construction

Env::Env(const std::string& test, uint64_t seed_, int argc, char** argv)
    : rng(seed_ * 0x9E3779B97F4A7C15ull + 0x6C01ull),
      seed(seed_),
      context(make_context(argc, argv)),
      top(new Vbza_gc_top(context.get())) {
  report.test = test;
  report.seed = seed;
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+') plusargs_.push_back(argv[i]);

  // Place the summary buffer and the tables apart, 4 KiB aligned
  p2l_buf = aligned_base(rng, 0x01, 0x0F);
  for (int s = 0; s < kShards; s++) l2p_base[s] = aligned_base(rng, 0x10 + 0x20 * s, 0x2F + 0x20 * s);
  models_.reset(new Models(*this));

  // Start with rst_n high so that the first reset is an edge
  top->clk = 0;
  top->rst_n = 1;
  top->power_fail_n = 1;
  top->eval();
}

Env::~Env() { top->final(); }

const char* Env::plusarg(const char* name) const {
  size_t length = strlen(name);
  for (const std::string& arg : plusargs_)
    if (!arg.compare(1, length, name) && arg.size() > length + 1 && arg[length + 1] == '=')
      return arg.c_str() + length + 2;
  return nullptr;
}

uint64_t Env::plusarg_number(const char* name, uint64_t fallback) const {
  const char* value = plusarg(name);
  return value ? strtoull(value, nullptr, 0) : fallback;
}

// Cycle control

bool Env::ok() const { return !report.stopped() && !report.halted; }

void Env::stop() { report.halted = true; }

void Env::step(uint64_t cycles) {
  Models& m = *models_;
  for (uint64_t i = 0; i < cycles && ok(); i++) {
    // Track the debounced power failure, one cycle late at worst
    if (!m.power_n && !m.in_reset) {
      power_low_run_++;
      if (power_low_run_ == m.plan.debounce + 2) {
        m.freeze();
        m.no_new_requests_from = cycle + 5;
        report.note("power failure taken about now");
      }
    }
    m.cycle();
    cycle++;

    bool work = !m.flash_jobs.empty() || !m.reads.empty() || !m.seals.empty() || !m.apb_queue.empty();
    for (int s = 0; s < kShards; s++)
      work = work || !m.shards[s].releases.empty() || !m.shards[s].answers.empty();
    if (m.in_reset || m.frozen) m.last_progress = cycle;
    if (work && cycle - m.last_progress > watchdog_limit) {
      report.fail("watchdog: no transfer on any port for %" PRIu64 " cycles (%zu flash jobs, %zu reads, %zu seals)",
                  watchdog_limit, m.flash_jobs.size(), m.reads.size(), m.seals.size());
      stop();
    }
    if (cycle >= cycle_limit) {
      report.fail("cycle limit %" PRIu64 " reached", cycle_limit);
      stop();
    }
    if (context->gotFinish() || context->gotError()) {
      report.fail("simulation stopped by an assertion or $finish");
      stop();
    }
  }
}

bool Env::run_until(const std::function<bool()>& pred, uint64_t max_cycles, const char* what) {
  uint64_t end = cycle + max_cycles;
  while (ok()) {
    if (pred()) return true;
    if (cycle >= end) {
      report.fail("timeout after %" PRIu64 " cycles waiting for %s", max_cycles, what);
      stop();
      return false;
    }
    step();
  }
  return false;
}

// Reset and power

void Env::assert_reset() { models_->collector_reset(true); }

void Env::release_reset() { models_->collector_reset(false); }

bool Env::in_reset() const { return models_->in_reset; }

void Env::reset_collector(uint32_t cycles) {
  assert_reset();
  step(cycles);
  release_reset();
}

void Env::set_power_fail_n(bool level) {
  Models& m = *models_;
  if (level == m.power_n) return;
  m.power_n = level;
  if (!level) {
    power_low_run_ = 0;
    m.power_low_cycle = cycle;
  }
  for (Observer* observer : m.observers) observer->power_fail_changed(!level, cycle);
}

bool Env::power_fail_n() const { return models_->power_n; }

// APB

void Env::apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strobe) {
  models_->apb_queue.push_back(ApbOp{write, addr, data, strobe, nullptr});
}

bool Env::apb_busy() const { return !models_->apb_queue.empty(); }

ApbAccess Env::apb_last() const { return models_->apb_last; }

uint32_t Env::apb_read(uint16_t addr, bool* slverr) {
  bool done = false;
  ApbAccess result;
  models_->apb_queue.push_back(ApbOp{false, addr, 0, 0, [&](const ApbAccess& a) {
                                       result = a;
                                       done = true;
                                     }});
  run_until([&] { return done; }, 2000, "an APB read");
  if (slverr) *slverr = result.slverr;
  return result.rdata;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  bool done = false;
  ApbAccess result;
  models_->apb_queue.push_back(ApbOp{true, addr, data, strobe, [&](const ApbAccess& a) {
                                       result = a;
                                       done = true;
                                     }});
  run_until([&] { return done; }, 2000, "an APB write");
  return result.slverr;
}

bool Env::apb_expect(uint16_t addr, uint32_t expected, uint32_t mask, const char* what) {
  bool slverr = false;
  uint32_t value = apb_read(addr, &slverr);
  if (slverr || (value & mask) != (expected & mask)) {
    report.fail("%s (0x%03x) read 0x%08x%s, expected 0x%08x under mask 0x%08x", what ? what : "register", addr, value,
                slverr ? " with PSLVERR" : "", expected, mask);
    return false;
  }
  return true;
}

uint64_t Env::apb_read64(uint16_t lo_addr) {
  uint32_t lo = apb_read(lo_addr);
  uint32_t hi = apb_read((uint16_t)(lo_addr + 4));
  return ((uint64_t)hi << 32) | lo;
}

void Env::apb_write64(uint16_t lo_addr, uint64_t value) {
  if (apb_write(lo_addr, (uint32_t)value) || apb_write((uint16_t)(lo_addr + 4), (uint32_t)(value >> 32)))
    report.fail("64-bit write at 0x%03x answered PSLVERR", lo_addr);
}

TableResult Env::table_op(uint8_t op, uint16_t sb, uint8_t state, int32_t arg) {
  TableResult result;
  if (op != kRead && apb_write(reg::kTblArg, (uint32_t)arg & 0x3FFFFF)) report.fail("TBL_ARG write answered PSLVERR");
  result.slverr = apb_write(reg::kTblCmd, reg::tbl_cmd(op, sb, state));
  if (result.slverr) return result;
  uint32_t value = 0;
  uint64_t start = cycle;
  do {
    value = apb_read(reg::kTblResult);
  } while (ok() && (value & reg::kTblBusy) && cycle - start < 200);
  if (value & reg::kTblBusy) report.fail("TBL_RESULT still BUSY %" PRIu64 " cycles after TBL_CMD", cycle - start);
  result.count = reg::tbl_count(value);
  result.state = (uint8_t)reg::tbl_state(value);
  result.refused = value & reg::kTblRefused;
  return result;
}

// Firmware

bool Env::wait_init_done(uint64_t max_cycles) {
  uint64_t start = cycle;
  while (ok() && cycle - start < max_cycles) {
    if (apb_read(reg::kStatus) & reg::kStatusInitDone) return true;
    step(8);
  }
  report.fail("STATUS.INIT_DONE not set %" PRIu64 " cycles after reset", max_cycles);
  stop();
  return false;
}

void Env::write_config(const MountPlan& plan) {
  struct Setting {
    uint16_t addr;
    uint32_t value;
  } settings[] = {
      {reg::kSbPages, plan.sb_pages},
      {reg::kGcLow, plan.gc_low},
      {reg::kGcHigh, plan.gc_high},
      {reg::kVictimMaxValid, plan.victim_max_valid},
      {reg::kMaxInflight, plan.max_inflight},
      {reg::kCopyRetry, plan.copy_retry},
      {reg::kRescanLimit, plan.rescan_limit},
      {reg::kSettle, plan.settle},
      {reg::kDebounce, plan.debounce},
      {reg::kP2lBufLo, (uint32_t)p2l_buf},
      {reg::kP2lBufHi, (uint32_t)(p2l_buf >> 32)},
      {reg::kIrqEnable, 0x7F},
  };
  for (const Setting& setting : settings)
    if (apb_write(setting.addr, setting.value))
      report.fail("configuration write 0x%08x to 0x%03x answered PSLVERR", setting.value, setting.addr);
  for (int s = 0; s < kShards; s++) apb_write64(reg::l2p_base_lo(s), l2p_base[s]);
  models_->max_inflight = plan.max_inflight;
  models_->plan.debounce = plan.debounce;
}

void Env::declare_superblocks() {
  Models& m = *models_;
  for (uint16_t sb : m.declared) {
    Superblock& block = m.sbs[sb];
    if (block.state == kSealed) {
      TableResult r = table_op(kSet, sb, kSealed, block.count);
      if (r.slverr || r.refused || r.state != kSealed || r.count != block.count)
        report.fail("declaring superblock %u SEALED with %d gave state %u count %d%s", sb, block.count, r.state, r.count,
                    r.refused ? " refused" : "");
    } else if (block.state == kFree) {
      TableResult r = table_op(kSet, sb, kFree, 0);
      if (r.slverr || r.refused || r.state != kFree || r.count != 0)
        report.fail("declaring superblock %u FREE gave state %u count %d%s", sb, r.state, r.count,
                    r.refused ? " refused" : "");
      m.free_pool.push_back(sb);
    }
  }
}

void Env::write_floors() {
  for (int s = 0; s < kShards; s++) apb_write64(reg::floor_lo(s), models_->shards[s].next_seq - 1);
}

void Env::write_head_seqs() {
  for (int s = 0; s < kShards; s++) apb_write64(reg::head_seq_lo(s), models_->shards[s].head);
}

void Env::set_enable(bool enable) {
  if (apb_write(reg::kCtrl, enable ? reg::kCtrlEnable : 0)) report.fail("CTRL write answered PSLVERR");
}

const MountPlan& Env::plan() const { return models_->plan; }

bool Env::mount(const MountPlan& plan) {
  Models& m = *models_;
  m.choose_superblocks(plan);
  for (int s = 0; s < kShards; s++) {
    Shard& shard = m.shards[s];
    uint32_t lpns = knobs.shard[s].lpns;
    shard.l2p.assign(lpns, kNone);
    shard.version.assign(lpns, 0);
    shard.writes.assign(lpns, 0);
    for (uint32_t l = 0; l < lpns; l++) m.dram_write(l2p_base[s] + 4ull * l, kNone);
  }
  m.prefill();
  report.note("mounting %zu superblocks of %u MUs, %u prefilled", m.declared.size(), plan.sb_pages,
              plan.prefill_sealed);
  if (!wait_init_done()) return false;
  write_config(plan);
  declare_superblocks();
  write_head_seqs();
  write_floors();
  // Give FLOORS_OK the specification's 4 cycles to show the last floor
  step(4);
  apb_expect(reg::kStatus, reg::kStatusFloorsOk, reg::kStatusFloorsOk, "STATUS.FLOORS_OK after the floor writes");
  // Clear HOLD with the ENABLE write, which opens the release and seal inputs
  set_enable(plan.enable);
  m.mounted = true;
  m.start_traffic(plan.host_traffic);
  report.note("mounted");
  return ok();
}

void Env::rebuild_table() {
  Models& m = *models_;
  report.note("rebuilding the table after a reset");

  // Check that the reset closed the inputs, so no release meets an ABSENT entry
  apb_expect(reg::kCtrl, reg::kCtrlHold, ~0u, "CTRL after the reset");
  if (!wait_init_done()) return;
  write_config(m.plan);
  apb_expect(reg::kStatus, 0, reg::kStatusFloorsOk, "STATUS.FLOORS_OK before the floor writes");
  for (uint16_t sb : m.free_pool) {
    TableResult r = table_op(kWrite, sb, kFree, 0);
    if (r.refused || r.state != kFree) report.fail("rewriting superblock %u FREE gave state %u", sb, r.state);
  }
  for (uint16_t sb : m.declared) {
    Superblock& block = m.sbs[sb];
    if (block.erasing || block.state == kFree || block.state == kAbsent) continue;
    // Rewrite a superblock whose seal is still queued as OPEN, as the seal
    // adds its count and makes it SEALED when the collector takes it
    uint8_t state = block.state;
    for (const Seal& seal : m.seals)
      if (seal.sb == sb) state = kOpen;
    TableResult r = table_op(kWrite, sb, state, block.count);
    if (r.refused || r.state != state || r.count != block.count)
      report.fail("rewriting superblock %u %u with count %d gave state %u count %d", sb, state, block.count,
                  r.state, r.count);
  }
  write_head_seqs();
  write_floors();
  // Give FLOORS_OK the specification's 4 cycles to show the last floor
  step(4);
  apb_expect(reg::kStatus, reg::kStatusFloorsOk, reg::kStatusFloorsOk, "STATUS.FLOORS_OK after the floor writes");
  set_enable(m.plan.enable);
}

std::vector<ErrlogEntry> Env::drain_errlog() {
  std::vector<ErrlogEntry> entries;
  for (int guard = 0; guard < 64 && ok(); guard++) {
    uint32_t status = apb_read(reg::kErrlogStatus);
    if (status & 0x100) models_->errlog_overflow = true;
    if ((status & 0x1F) == 0) break;
    ErrlogEntry entry;
    entry.code = apb_read(reg::kErrlogHead0) & 0x1F;
    entry.detail = apb_read(reg::kErrlogHead1);
    apb_write(reg::kErrlogPop, 1);
    entries.push_back(entry);
    models_->errlog_seen.push_back(entry);
  }
  apb_write(reg::kErrlogPop, 2);
  return entries;
}

void Env::expect_error(uint8_t code, uint32_t detail) { models_->expect_logged(code, detail); }

void Env::allow_error(uint8_t code) { models_->errlog_allowed.insert(code); }

void Env::allow_errors(bool any) { models_->errlog_any = any; }

// Observers

void Env::add_observer(Observer* observer) { models_->observers.push_back(observer); }

void Env::remove_observer(Observer* observer) {
  auto& list = models_->observers;
  list.erase(std::remove(list.begin(), list.end(), observer), list.end());
}

// Shards

uint32_t Env::l2p(int shard, uint32_t local) const {
  const auto& table = models_->shards[shard].l2p;
  return local < table.size() ? table[local] : kNone;
}

uint64_t Env::next_seq(int shard) const { return models_->shards[shard].next_seq; }

uint64_t Env::head_seq(int shard) const { return models_->shards[shard].head; }

uint64_t Env::applied_seq(int shard) const { return models_->shards[shard].applied; }

void Env::checkpoint(int shard) { models_->do_checkpoint(shard); }

void Env::checkpoint_all() {
  for (int s = 0; s < kShards; s++) checkpoint(s);
}

void Env::inject_release(int shard, const Release& release) {
  QueuedRelease queued;
  queued.release = release;
  queued.due = cycle;
  queued.injected = true;
  models_->shards[shard].releases.push_back(queued);
}

void Env::inject_answer(int shard, uint8_t tag, uint8_t result) {
  QueuedAnswer answer;
  answer.answer.tag = tag;
  answer.answer.result = result;
  answer.due = cycle;
  answer.injected = true;
  models_->shards[shard].answers.push_back(answer);
}

size_t Env::remaps_pending(int shard) const { return models_->shards[shard].pending_tags.size(); }

void Env::set_host_traffic(bool on) { models_->start_traffic(on); }

// Allocator

void Env::inject_seal(uint16_t sb, uint32_t count) {
  Seal item;
  item.sb = sb;
  item.count = count;
  models_->seals.push_back(item);
}

const std::vector<uint32_t>& Env::summary(uint16_t sb) const { return models_->sbs[sb].summary; }

uint8_t Env::allocator_state(uint16_t sb) const { return models_->sbs[sb].state; }

int32_t Env::expected_count(uint16_t sb) const { return models_->sbs[sb].count; }

std::vector<uint16_t> Env::superblocks() const { return models_->declared; }

// Flash

void Env::inject_completion(uint16_t tag, uint8_t status) {
  FlashJob job;
  job.command.tag = tag;
  job.status = status;
  job.done = true;
  job.injected = true;
  job.epoch = models_->epoch;
  models_->flash_jobs.push_back(job);
}

void Env::force_status(uint8_t op, uint8_t status, uint32_t times) {
  for (uint32_t i = 0; i < times; i++) models_->forced_status[op].push_back(status);
}

bool Env::flash_holds(uint32_t ppa, uint32_t lpn) const {
  auto it = models_->content.find(ppa);
  if (it == models_->content.end() || it->second.lpn != lpn) return false;
  int s = shard_of(lpn);
  uint32_t local = local_lpn(lpn);
  const Shard& shard = models_->shards[s];
  return local < shard.version.size() && it->second.version == shard.version[local];
}

size_t Env::flash_outstanding() const { return models_->flash_jobs.size(); }

void Env::hold_fence(bool hold) { models_->fence_hold = hold; }

// Cut and replay

CutImage Env::cut() const { return models_->cut(); }

ReplayResult Env::replay(const CutImage& image, int shard) const { return models_->replay(image, shard); }

int Env::check_cut(const CutImage& image) { return models_->check_cut(image); }

// End of test

bool Env::drain(uint64_t max_cycles) {
  Models& m = *models_;
  report.note("draining");
  set_host_traffic(false);
  set_enable(false);
  auto quiet = [&] {
    if (!m.flash_jobs.empty() || !m.reads.empty() || !m.seals.empty()) return false;
    for (int s = 0; s < kShards; s++) {
      const Shard& shard = m.shards[s];
      if (shard.applied != shard.next_seq || !shard.releases.empty() || !shard.answers.empty()) return false;
    }
    return true;
  };
  uint64_t end = cycle + max_cycles;
  while (ok()) {
    if (cycle >= end) {
      report.fail("drain did not end within %" PRIu64 " cycles", max_cycles);
      stop();
      return false;
    }
    if (quiet() && (m.frozen || (apb_read(reg::kStatus) & reg::kStatusIdle))) {
      step(500);
      if (quiet()) break;
    }
    step(200);
  }
  report.note("drained");
  return ok();
}

void Env::final_checks() {
  Models& m = *models_;
  if (!ok()) return;
  m.final_checks();

  // Compare the table with the allocator and the ledger
  if (m.counts_exact && m.mounted) {
    for (uint16_t sb : m.declared) {
      const Superblock& block = m.sbs[sb];
      if (block.erasing) continue;
      TableResult r = table_op(kRead, sb);
      bool state_ok = true;
      switch (block.state) {
        case kFree: state_ok = r.state == kFree || r.state == kOpen; break;
        case kOpen: state_ok = r.state == kOpen; break;
        case kSealed: state_ok = r.state >= kSealed && r.state <= kStuck; break;
        case kBad: state_ok = r.state == kBad; break;
        default: break;
      }
      if (!state_ok) report.fail("superblock %u is %u in the table, the allocator holds %u", sb, r.state, block.state);
      if (r.count != block.count) report.fail("superblock %u count %d in the table, %d expected", sb, r.count, block.count);
    }
  }

  // Match the error log
  drain_errlog();
  auto expected = m.errlog_expected;
  auto expected_beat = m.errlog_expected_beat;
  for (const ErrlogEntry& entry : m.errlog_seen) {
    auto it = expected.find({entry.code, entry.detail});
    auto beat = expected_beat.find({entry.code, entry.detail & ~3u});
    if (it != expected.end()) {
      expected.erase(it);
    } else if (beat != expected_beat.end()) {
      expected_beat.erase(beat);
    } else if (!m.errlog_any && !m.errlog_allowed.count((uint8_t)entry.code)) {
      report.fail("error log entry code %u detail 0x%08x was not expected", entry.code, entry.detail);
    }
  }
  if (!m.errlog_overflow && m.counts_exact)
    for (const auto& set : {expected, expected_beat})
      for (const auto& entry : set)
        report.fail("error log entry code %u detail 0x%08x expected and never logged", entry.first, entry.second);
}

const Env::Stats& Env::stats() const { return models_->stats; }

void Env::print_stats() { models_->progress(); }

int Env::finish() {
  print_stats();
  if (report.failed()) {
    printf("RESULT FAIL %s seed=%" PRIu64 " errors=%d cycles=%" PRIu64 "\n", report.test.c_str(), seed, report.errors,
           cycle);
    return 1;
  }
  printf("RESULT PASS %s seed=%" PRIu64 " cycles=%" PRIu64 "\n", report.test.c_str(), seed, cycle);
  return 0;
}

// Test registry

namespace {

std::map<std::string, TestFunction>& registry() {
  static std::map<std::string, TestFunction> table;
  return table;
}

}  // namespace

const std::map<std::string, TestFunction>& test_table() { return registry(); }

TestRegistrar::TestRegistrar(const char* name, TestFunction function) { registry()[name] = function; }

}  // namespace gc
}  // namespace bza
