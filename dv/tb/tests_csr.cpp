// Register tests

#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "regs.h"
#include "tests.h"
#include "tests_more.h"

namespace bza {
namespace {

using namespace more;

enum Access { kRo, kRw, kWo, kW1c };

struct RegisterInfo {
  const char* name;
  uint16_t addr;
  Access access;
  uint32_t reset;
  uint32_t writable;
};

// Every register with its reset value and the bits a write can set. The
// pointer registers have no stated reset value. They are expected to hold
// what CTRL.INIT would set from a head of 0, so DURABLE_SEQ reads all ones.
const RegisterInfo kRegisters[] = {
    {"ID", BZA_REG_ID, kRo, BZA_ID_VALUE, 0},
    {"CTRL", BZA_REG_CTRL, kRw, 0, BZA_CTRL_INTAKE_EN_MASK | BZA_CTRL_APPLY_PAUSE_MASK},
    {"STATUS", BZA_REG_STATUS, kRo, 0, 0},
    {"RETRY_LIMIT", BZA_REG_RETRY_LIMIT, kRw, BZA_RETRY_LIMIT_RESET, BZA_RETRY_LIMIT_MASK},
    {"DEBOUNCE", BZA_REG_DEBOUNCE, kRw, BZA_DEBOUNCE_RESET, BZA_DEBOUNCE_MASK},
    {"L2P_BASE_LO", BZA_REG_L2P_BASE_LO, kRw, 0, BZA_BASE_LO_MASK},
    {"L2P_BASE_HI", BZA_REG_L2P_BASE_HI, kRw, 0, BZA_BASE_HI_MASK},
    {"JNL_BASE_LO", BZA_REG_JNL_BASE_LO, kRw, 0, BZA_BASE_LO_MASK},
    {"JNL_BASE_HI", BZA_REG_JNL_BASE_HI, kRw, 0, BZA_BASE_HI_MASK},
    {"HEAD_OFF", BZA_REG_HEAD_OFF, kRw, 0, BZA_RING_OFF_MASK},
    {"HEAD_SEQ_LO", BZA_REG_HEAD_SEQ_LO, kRw, 0, 0xFFFFFFFFu},
    {"HEAD_SEQ_HI", BZA_REG_HEAD_SEQ_HI, kRw, 0, 0xFFFFFFFFu},
    {"TAIL_OFF", BZA_REG_TAIL_OFF, kRo, 0, 0},
    {"NEXT_SEQ_LO", BZA_REG_NEXT_SEQ_LO, kRo, 0, 0},
    {"NEXT_SEQ_HI", BZA_REG_NEXT_SEQ_HI, kRo, 0, 0},
    {"DURABLE_OFF", BZA_REG_DURABLE_OFF, kRo, 0, 0},
    {"DURABLE_SEQ_LO", BZA_REG_DURABLE_SEQ_LO, kRo, 0xFFFFFFFFu, 0},
    {"DURABLE_SEQ_HI", BZA_REG_DURABLE_SEQ_HI, kRo, 0xFFFFFFFFu, 0},
    {"APPLIED_OFF", BZA_REG_APPLIED_OFF, kRo, 0, 0},
    {"APPLIED_SEQ_LO", BZA_REG_APPLIED_SEQ_LO, kRo, 0, 0},
    {"APPLIED_SEQ_HI", BZA_REG_APPLIED_SEQ_HI, kRo, 0, 0},
    {"REPLAY_STOP_OFF", BZA_REG_REPLAY_STOP_OFF, kRo, 0, 0},
    {"REPLAY_STOP_SEQ_LO", BZA_REG_REPLAY_STOP_SEQ_LO, kRo, 0, 0},
    {"REPLAY_STOP_SEQ_HI", BZA_REG_REPLAY_STOP_SEQ_HI, kRo, 0, 0},
    {"IRQ_STATUS", BZA_REG_IRQ_STATUS, kW1c, 0, 0},
    {"IRQ_ENABLE", BZA_REG_IRQ_ENABLE, kRw, 0, BZA_IRQ_ALL_MASK},
    {"ERRLOG_STATUS", BZA_REG_ERRLOG_STATUS, kRo, 0, 0},
    {"ERRLOG_HEAD0", BZA_REG_ERRLOG_HEAD0, kRo, 0, 0},
    {"ERRLOG_HEAD1", BZA_REG_ERRLOG_HEAD1, kRo, 0, 0},
    {"ERRLOG_POP", BZA_REG_ERRLOG_POP, kWo, 0, 0},
    {"OUTSTANDING", BZA_REG_OUTSTANDING, kRo, 0, 0},
    {"ROWS_FREE", BZA_REG_ROWS_FREE, kRo, 512, 0},
    {"CNT_WRITES", BZA_REG_CNT_WRITES, kRo, 0, 0},
    {"CNT_READS", BZA_REG_CNT_READS, kRo, 0, 0},
    {"CNT_INVALID", BZA_REG_CNT_INVALID, kRo, 0, 0},
    {"CNT_COMMITS", BZA_REG_CNT_COMMITS, kRo, 0, 0},
    {"CNT_GC_LANDED", BZA_REG_CNT_GC_LANDED, kRo, 0, 0},
    {"CNT_GC_DROPPED", BZA_REG_CNT_GC_DROPPED, kRo, 0, 0},
    {"CNT_PROG_FAILS", BZA_REG_CNT_PROG_FAILS, kRo, 0, 0},
    {"CNT_RETIRED", BZA_REG_CNT_RETIRED, kRo, 0, 0},
    {"CNT_ABORTS", BZA_REG_CNT_ABORTS, kRo, 0, 0},
    {"CNT_ROLLED_BACK", BZA_REG_CNT_ROLLED_BACK, kRo, 0, 0},
    {"CNT_STALE_FWD", BZA_REG_CNT_STALE_FWD, kRo, 0, 0},
    {"CNT_STALE_REREAD", BZA_REG_CNT_STALE_REREAD, kRo, 0, 0},
    {"CNT_RING_STALLS", BZA_REG_CNT_RING_STALLS, kRo, 0, 0},
    {"CNT_GLITCHES", BZA_REG_CNT_GLITCHES, kRo, 0, 0},
    {"CNT_REPLAYED", BZA_REG_CNT_REPLAYED, kRo, 0, 0},
};

const uint16_t kCounters[] = {BZA_REG_CNT_WRITES,     BZA_REG_CNT_READS,      BZA_REG_CNT_INVALID,
                              BZA_REG_CNT_COMMITS,    BZA_REG_CNT_GC_LANDED,  BZA_REG_CNT_GC_DROPPED,
                              BZA_REG_CNT_PROG_FAILS, BZA_REG_CNT_RETIRED,    BZA_REG_CNT_ABORTS,
                              BZA_REG_CNT_ROLLED_BACK, BZA_REG_CNT_STALE_FWD, BZA_REG_CNT_STALE_REREAD,
                              BZA_REG_CNT_RING_STALLS, BZA_REG_CNT_GLITCHES,  BZA_REG_CNT_REPLAYED};

// One APB transfer that may end in PSLVERR
uint32_t apb_transfer(Env& env, bool write, uint16_t addr, uint32_t data, uint8_t strobe, bool* slverr) {
  env.run_until([&] { return !env.apb.busy(); }, 100, "APB idle");
  env.apb.start(write, addr, data, strobe);
  env.run_until([&] { return env.apb.done; }, 100, "APB transfer");
  *slverr = env.apb.slverr;
  return env.apb.rdata;
}

void expect_refused_write(Env& env, const char* name, uint16_t addr, uint32_t data, uint8_t strobe = 0xF) {
  bool slverr = false;
  apb_transfer(env, true, addr, data, strobe, &slverr);
  if (!slverr) env.report.fail("write of 0x%08x to %s (0x%03x) completed without PSLVERR", data, name, addr);
}

void expect_refused_read(Env& env, const char* name, uint16_t addr) {
  bool slverr = false;
  uint32_t value = apb_transfer(env, false, addr, 0, 0, &slverr);
  if (!slverr || value != 0)
    env.report.fail("read of %s (0x%03x) returned 0x%08x with PSLVERR %d, expected 0 with PSLVERR", name, addr, value,
                    slverr);
}

uint32_t read_ok(Env& env, const char* name, uint16_t addr) {
  bool slverr = false;
  uint32_t value = apb_transfer(env, false, addr, 0, 0, &slverr);
  if (slverr) env.report.fail("read of %s (0x%03x) answered PSLVERR", name, addr);
  return value;
}

void write_ok(Env& env, const char* name, uint16_t addr, uint32_t data, uint8_t strobe = 0xF) {
  bool slverr = false;
  apb_transfer(env, true, addr, data, strobe, &slverr);
  if (slverr) env.report.fail("write of 0x%08x (strobe %x) to %s answered PSLVERR", data, strobe, name);
}

uint32_t merge_bytes(uint32_t old, uint32_t data, uint8_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++)
    if (strobe & (1u << byte)) mask |= 0xFFu << (8 * byte);
  return (old & ~mask) | (data & mask);
}

void check_reset_values(Env& env) {
  for (const RegisterInfo& info : kRegisters) {
    if (info.access == kWo) continue;
    uint32_t value = read_ok(env, info.name, info.addr);
    if (value != info.reset) env.report.fail("%s resets to 0x%08x, expected 0x%08x", info.name, value, info.reset);
  }
}

// Reset values, access types and byte strobes of every register

void test_csr_access(Env& env) {
  env.power_up();
  env.pick_chunks(4);
  env.init_table();
  check_reset_values(env);
  if (env.top->irq) env.report.fail("irq high after reset");
  env.report.note("reset values checked");

  // Check access types
  for (const RegisterInfo& info : kRegisters) {
    switch (info.access) {
      case kRo: {
        uint32_t before = read_ok(env, info.name, info.addr);
        expect_refused_write(env, info.name, info.addr, 0xFFFFFFFFu);
        expect_refused_write(env, info.name, info.addr, 0);
        uint32_t after = read_ok(env, info.name, info.addr);
        if (before != after)
          env.report.fail("refused write changed %s from 0x%08x to 0x%08x", info.name, before, after);
        break;
      }
      case kWo:
        expect_refused_read(env, info.name, info.addr);
        write_ok(env, info.name, info.addr, 0x3);
        break;
      case kW1c:
        write_ok(env, info.name, info.addr, 0xFFFFFFFFu);
        if (read_ok(env, info.name, info.addr) != 0) env.report.fail("%s set by a write of ones", info.name);
        break;
      case kRw: {
        uint32_t ones = 0xFFFFFFFFu;

        // Leave the journal start bits out, since only one start is taken per reset
        if (info.addr == BZA_REG_CTRL) ones &= ~(BZA_CTRL_REPLAY_START_MASK | BZA_CTRL_INIT_MASK);
        static const uint32_t patterns[] = {0xFFFFFFFFu, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x00000001u};
        for (uint32_t pattern : patterns) {
          uint32_t data = pattern & ones;
          if (info.addr == BZA_REG_DEBOUNCE && (data & BZA_DEBOUNCE_MASK) == 0) continue;
          write_ok(env, info.name, info.addr, data);
          uint32_t value = read_ok(env, info.name, info.addr);
          if (value != (data & info.writable))
            env.report.fail("%s reads 0x%08x after a write of 0x%08x, expected 0x%08x", info.name, value, data,
                            data & info.writable);
        }
        write_ok(env, info.name, info.addr, info.reset);
        break;
      }
    }
  }
  env.report.note("access types checked");

  // Check unmapped addresses
  for (uint16_t addr : {0x0BC, 0x0C0, 0x0FC, 0x100, 0x400, 0x800, 0xFFC}) {
    expect_refused_read(env, "an unmapped address", addr);
    expect_refused_write(env, "an unmapped address", addr, 0xFFFFFFFFu);
  }

  // Refuse a DEBOUNCE of 0, whole or through the strobes
  write_ok(env, "DEBOUNCE", BZA_REG_DEBOUNCE, 77);
  expect_refused_write(env, "DEBOUNCE", BZA_REG_DEBOUNCE, 0);
  expect_refused_write(env, "DEBOUNCE", BZA_REG_DEBOUNCE, 0x00000100u);
  expect_refused_write(env, "DEBOUNCE", BZA_REG_DEBOUNCE, 0xFFFFFF00u, 0x1);
  uint32_t debounce = read_ok(env, "DEBOUNCE", BZA_REG_DEBOUNCE);
  if (debounce != 77) env.report.fail("DEBOUNCE reads %u after refused writes of 0, expected 77", debounce);
  write_ok(env, "DEBOUNCE", BZA_REG_DEBOUNCE, 0x00000005u, 0x1);
  debounce = read_ok(env, "DEBOUNCE", BZA_REG_DEBOUNCE);
  if (debounce != 5) env.report.fail("DEBOUNCE reads %u after a byte write of 5", debounce);

  // Check every strobe pattern on a full 32-bit register and on masked ones
  struct Target {
    const char* name;
    uint16_t addr;
    uint32_t writable;
  } targets[] = {{"HEAD_SEQ_LO", BZA_REG_HEAD_SEQ_LO, 0xFFFFFFFFu},
                 {"HEAD_SEQ_HI", BZA_REG_HEAD_SEQ_HI, 0xFFFFFFFFu},
                 {"HEAD_OFF", BZA_REG_HEAD_OFF, BZA_RING_OFF_MASK},
                 {"L2P_BASE_LO", BZA_REG_L2P_BASE_LO, BZA_BASE_LO_MASK},
                 {"IRQ_ENABLE", BZA_REG_IRQ_ENABLE, BZA_IRQ_ALL_MASK}};
  for (const Target& target : targets) {
    uint32_t value = 0;
    for (uint8_t strobe = 0; strobe < 16 && env.ok(); strobe++) {
      uint32_t data = (uint32_t)env.rng.next();
      write_ok(env, target.name, target.addr, data, strobe);
      value = merge_bytes(value, data, strobe) & target.writable;
      uint32_t seen = read_ok(env, target.name, target.addr);
      if (seen != value) {
        env.report.fail("%s reads 0x%08x after 0x%08x with strobe %x, expected 0x%08x", target.name, seen, data,
                        strobe, value);
        break;
      }
    }
    write_ok(env, target.name, target.addr, 0);
  }
  if (env.top->irq) env.report.fail("irq high with IRQ_STATUS clear");
  env.report.note("byte strobes checked");

  // Check that pulses read back 0 and leave the other CTRL bits alone
  write_ok(env, "CTRL", BZA_REG_CTRL, BZA_CTRL_APPLY_PAUSE_MASK);
  write_ok(env, "CTRL", BZA_REG_CTRL, BZA_CTRL_CLEAR_COUNTERS_MASK, 0x2);
  uint32_t ctrl = read_ok(env, "CTRL", BZA_REG_CTRL);
  if (ctrl != BZA_CTRL_APPLY_PAUSE_MASK)
    env.report.fail("CTRL reads 0x%08x after pulses written through byte 1, expected 0x%08x", ctrl,
                    BZA_CTRL_APPLY_PAUSE_MASK);
  uint32_t status = read_ok(env, "STATUS", BZA_REG_STATUS);
  if (!(status & BZA_STATUS_APPLY_PAUSED_MASK))
    env.report.fail("STATUS 0x%08x has APPLY_PAUSED clear with APPLY_PAUSE set and nothing in flight", status);
  write_ok(env, "CTRL", BZA_REG_CTRL, 0);

  // Bring the block up after the register writes and run traffic through it
  env.bring_up();
  uint64_t when = env.cycle;
  for (int i = 0; i < 40; i++) env.host.push(env.random_desc(0.3, 0.05), when += env.rng.uniform(5, 40));
  if (env.drain(200000)) env.final_checks();
}

// A 64-bit register read as LO then HI while its value crosses a carry

void test_csr_seq_pair(Env& env) {
  env.head_seq = (5ull << 32) | 0xFFFFFFF4u;
  more::start(env, 64, true);
  fixed_timing(env, 200);
  uint64_t when = env.cycle;
  for (int i = 0; i < 64; i++) env.host.push(env.range_desc(false, env.chunks[i], 0, 1), when += 30);

  // Catch NEXT_SEQ just below the carry, let it cross, then read HI
  uint32_t low = 0;
  env.run_until(
      [&] {
        low = env.apb_read(BZA_REG_NEXT_SEQ_LO);
        return low >= 0xFFFFFFFAu;
      },
      20000, "NEXT_SEQ_LO below the carry");
  env.run_until([&] { return env.model->next_seq() >= (6ull << 32) + 4; }, 20000, "records past the carry");
  uint32_t high = env.apb_read(BZA_REG_NEXT_SEQ_HI);
  if (high != 5)
    env.report.fail("NEXT_SEQ_HI reads %u after NEXT_SEQ_LO read 0x%08x before the carry, expected the captured 5",
                    high, low);
  uint64_t now = env.apb_read64(BZA_REG_NEXT_SEQ_LO);
  if (now >> 32 != 6) env.report.fail("NEXT_SEQ reads 0x%" PRIx64 " after the carry", now);
  env.report.note("NEXT_SEQ_LO 0x%08x then HI %u across the carry", low, high);

  // Poll every pair with random gaps and keep each value in its bounds
  struct Pair {
    const char* name;
    uint16_t lo;
    uint64_t previous;
  } pairs[] = {{"NEXT_SEQ", BZA_REG_NEXT_SEQ_LO, 0},
               {"DURABLE_SEQ", BZA_REG_DURABLE_SEQ_LO, 0},
               {"APPLIED_SEQ", BZA_REG_APPLIED_SEQ_LO, 0}};
  int polls = 0;
  while (env.ok() && (env.host.queued() != 0 || !env.model->drained())) {
    for (Pair& pair : pairs) {
      uint64_t floor = env.model->next_seq() - 1;
      uint32_t lo = env.apb_read(pair.lo);
      env.run(env.rng.uniform(0, 120));
      uint32_t hi = env.apb_read(pair.lo + 4);
      uint64_t value = lo | ((uint64_t)hi << 32);
      uint64_t ceiling = env.model->next_seq() + 64;
      if (value < pair.previous || value + 80 < floor || value > ceiling)
        env.report.fail("%s read 0x%" PRIx64 " (previous 0x%" PRIx64 ", model next 0x%" PRIx64 ")", pair.name, value,
                        pair.previous, env.model->next_seq());
      pair.previous = value;
      polls++;
    }
  }
  env.report.note("%d LO/HI pairs read", polls);
  if (env.drain(20000)) env.final_checks();
}

// Each counter and error-log entry from its real cause

void test_csr_causes(Env& env) {
  more::start(env, 48, true);
  fixed_timing(env, 300);
  relax_release_order(env);
  const std::vector<uint32_t>& chunks = env.chunks;

  // Send invalid descriptors
  std::vector<uint16_t> invalid_tags;
  for (uint32_t k = 0; k < 3; k++) {
    Desc desc = env.range_desc(k == 1, chunks[0], 30, k == 2 ? 0 : 5);
    env.host.push(desc);
    invalid_tags.push_back(desc.tag);
  }
  if (!env.drain(20000)) return;
  std::vector<ErrlogEntry> log = env.read_errlog();
  if (log.size() != 3) env.report.fail("%zu error log entries for 3 invalid descriptors", log.size());
  for (size_t i = 0; i < log.size() && i < 3; i++)
    if (log[i].code != BZA_ERR_INVALID_DESC || log[i].tag != invalid_tags[i] || log[i].slot != BZA_ERRLOG_SLOT_NONE)
      env.report.fail("entry %zu: code %u slot 0x%02x tag 0x%04x, expected INVALID_DESC slot 0xff tag 0x%04x", i,
                      log[i].code, log[i].slot, log[i].tag, invalid_tags[i]);
  expect_register(env, "CNT_INVALID", BZA_REG_CNT_INVALID, 3);

  // Resolve stale MUs from the forwarding history. The younger write's
  // prefetch finishes long before the older write is applied.
  Desc older = env.range_desc(false, chunks[1], 0, 16);
  Desc younger = env.range_desc(false, chunks[1], 8, 16);
  env.host.push(older);
  env.host.push(younger, env.cycle + 2);
  if (!env.drain(20000)) return;
  expect_register(env, "CNT_STALE_FWD", BZA_REG_CNT_STALE_FWD, 8);
  expect_register(env, "CNT_STALE_REREAD", BZA_REG_CNT_STALE_REREAD, 0);

  // Push the older write out of the history of eight before the younger applies
  Desc first = env.range_desc(false, chunks[2], 4, 4);
  Desc late = env.range_desc(false, chunks[2], 0, 12);
  env.flash.latency_by_htag[late.tag] = {4000, 4000};
  env.host.push(first);
  env.host.push(late, env.cycle + 2);
  for (int i = 0; i < 12; i++) env.host.push(env.range_desc(false, chunks[10 + i], 0, 4), env.cycle + 400 + 40 * i);
  if (!env.drain(40000)) return;
  expect_register(env, "CNT_STALE_FWD", BZA_REG_CNT_STALE_FWD, 8);
  expect_register(env, "CNT_STALE_REREAD", BZA_REG_CNT_STALE_REREAD, 1);
  env.report.note("stale counters checked");

  // Reissue one program, then abort a 4-MU write
  std::map<std::pair<uint16_t, uint32_t>, int> attempts;
  Desc retry = env.range_desc(false, chunks[3], 0, 6);
  Desc doomed = env.range_desc(false, chunks[4], 0, 4);
  env.flash.fail_if = [&](const ProgRequest& request) {
    int attempt = attempts[{request.htag, request.lpn}]++;
    if (request.htag == retry.tag) return request.lpn == retry.lpn + 2 && attempt == 0;
    return request.htag == doomed.tag && request.lpn == doomed.lpn + 1;
  };
  env.host.push(retry);
  env.host.push(doomed);
  if (!env.drain(40000)) return;
  expect_register(env, "CNT_PROG_FAILS", BZA_REG_CNT_PROG_FAILS, 5);
  expect_register(env, "CNT_RETIRED", BZA_REG_CNT_RETIRED, 5);
  expect_register(env, "CNT_ABORTS", BZA_REG_CNT_ABORTS, 1);
  expect_register(env, "CNT_ROLLED_BACK", BZA_REG_CNT_ROLLED_BACK, 3);
  env.flash.fail_if = nullptr;

  // Land two GC remaps, drop one and refuse one
  uint32_t lpn_a = (chunks[5] << 5) | 3, lpn_b = (chunks[6] << 5) | 17;
  ensure_mapped(env, lpn_a);
  ensure_mapped(env, lpn_b);
  uint32_t source_a = env.model->current(lpn_a), source_b = env.model->current(lpn_b);
  GcReq land_a{env.next_gc_tag(), lpn_a, source_a, env.next_gc_ppa++};
  GcReq land_b{env.next_gc_tag(), lpn_b, source_b, env.next_gc_ppa++};
  GcReq drop{env.next_gc_tag(), lpn_a, source_a, env.next_gc_ppa++};
  GcReq bad{env.next_gc_tag(), lpn_b, source_b, source_b};
  for (const GcReq& req : {land_a, land_b, drop, bad}) env.host.push_gc(req);
  if (!env.drain(40000)) return;
  expect_register(env, "CNT_GC_LANDED", BZA_REG_CNT_GC_LANDED, 2);
  expect_register(env, "CNT_GC_DROPPED", BZA_REG_CNT_GC_DROPPED, 1);

  // Send a stray program completion and fail a host read
  env.flash.stray.push_back(ProgRequest{0x0E000000u, 0, 0, 0, 0x123});
  uint64_t table = env.l2p_base + 128ull * chunks[7];
  env.dram.fail_read = [table](const ReadBurst& burst) { return burst.addr >= table && burst.addr < table + 128; };
  env.model->on_read_error_injected();
  Desc read = env.range_desc(true, chunks[7], 0, 32);
  env.host.push(read);
  if (!env.drain(40000)) return;
  log = env.read_errlog();
  struct Want {
    uint32_t code;
    uint32_t tag;
    uint32_t detail;
    bool check_tag;
    bool check_detail;
  };
  std::vector<Want> want = {{BZA_ERR_GC_ERROR, 0, bad.tag, false, true},
                            {BZA_ERR_UNKNOWN_PROG_TAG, 0, 0x123, false, true},
                            {BZA_ERR_AXI_READ_ERROR, read.tag, 0, true, false}};
  if (log.size() != want.size()) env.report.fail("%zu error log entries, expected %zu", log.size(), want.size());
  for (size_t i = 0; i < log.size() && i < want.size(); i++) {
    bool match = log[i].code == want[i].code && (!want[i].check_tag || log[i].tag == want[i].tag) &&
                 (!want[i].check_detail || log[i].detail == want[i].detail);
    if (!match)
      env.report.fail("entry %zu: code %u tag 0x%04x detail 0x%08x, expected code %u tag 0x%04x detail 0x%08x", i,
                      log[i].code, log[i].tag, log[i].detail, want[i].code, want[i].tag, want[i].detail);
  }

  // Hold rows and slots with writes that wait for their programs
  env.flash.latency_min = env.flash.latency_max = 3000;
  uint32_t rows = 0;
  std::vector<uint32_t> sizes = {1, 4, 5, 32, 13};
  for (size_t i = 0; i < sizes.size(); i++) {
    uint32_t offset = (uint32_t)i % (33 - sizes[i]);
    env.host.push(env.range_desc(false, chunks[24 + i], offset, sizes[i]));
    rows += ((offset + sizes[i] - 1) >> 2) - (offset >> 2) + 1;
  }
  env.run(600);
  uint32_t status = env.apb_read(BZA_REG_STATUS);
  uint32_t rows_free = env.apb_read(BZA_REG_ROWS_FREE);
  if (reg::status_slots(status) != sizes.size() || rows_free != 512 - rows)
    env.report.fail("STATUS slots %u ROWS_FREE %u with %zu writes programming, expected %zu and %u",
                    reg::status_slots(status), rows_free, sizes.size(), sizes.size(), 512 - rows);
  if (!env.drain(40000)) return;

  // Keep one host read outstanding on the AXI port
  env.dram.latency = 1500;
  env.host.push(env.range_desc(true, chunks[30], 0, 4));
  env.run(300);
  uint32_t outstanding = env.apb_read(BZA_REG_OUTSTANDING);
  if (outstanding != 0x001) env.report.fail("OUTSTANDING 0x%08x with one read in flight, expected 0x001", outstanding);
  if (!env.drain(40000)) return;
  env.dram.latency = 100;

  // Leave room for four 3-beat records in front of the head
  env.flash.latency_min = env.flash.latency_max = 300;
  uint32_t tail = env.apb_read(BZA_REG_TAIL_OFF);
  uint32_t fake_head = (tail + kSummaryReserve + 13) % kRingBeats;
  env.apb_write(BZA_REG_HEAD_OFF, fake_head);
  env.fw_head_off = fake_head;
  env.watchdog_enabled = false;
  for (int i = 0; i < 6; i++) env.host.push(env.range_desc(false, chunks[32 + i], 0, 1), env.cycle + 20 * i);
  uint32_t records = env.model->records();
  env.run(3000);
  uint32_t irq = env.apb_read(BZA_REG_IRQ_STATUS);
  uint32_t stalls = env.apb_read(BZA_REG_CNT_RING_STALLS);
  env.report.note("%u records fit, CNT_RING_STALLS %u", env.model->records() - records, stalls);
  if (env.model->records() - records != 4 || stalls == 0 || !(irq & BZA_IRQ_RING_STALL_MASK))
    env.report.fail("%u records fit before the head, CNT_RING_STALLS %u, IRQ_STATUS 0x%08x; expected 4, nonzero, "
                    "RING_STALL set",
                    env.model->records() - records, stalls, irq);
  env.checkpoint();
  env.watchdog_enabled = true;
  if (!env.drain(40000)) return;
  env.final_checks();
  check_model_counters(env);

  // Pull power_fail_n low for less than DEBOUNCE, at the default and at 100
  for (int low : {10, 20}) {
    env.power_good = false;
    env.run(low);
    env.power_good = true;
    env.run(60);
  }
  env.apb_write(BZA_REG_DEBOUNCE, 100);
  env.power_good = false;
  env.run(60);
  env.power_good = true;
  env.run(150);
  expect_register(env, "CNT_GLITCHES", BZA_REG_CNT_GLITCHES, 3);
  uint32_t after = env.apb_read(BZA_REG_STATUS);
  if (after & (BZA_STATUS_PF_TAKEN_MASK | BZA_STATUS_QUIESCE_DONE_MASK) || !(after & BZA_STATUS_INTAKE_OPEN_MASK))
    env.report.fail("STATUS 0x%08x after power_fail_n glitches", after);
  Desc write = env.range_desc(false, env.chunks[40], 0, 2);
  env.host.push(write);
  if (env.drain(20000)) env.final_checks();
  env.report.note("counters and error log entries checked");
}

// Error log overflow, pop, interrupt status and enable, and CLEAR_COUNTERS

void test_csr_errlog_irq(Env& env) {
  more::start(env, 8, true);
  std::vector<uint16_t> tags;
  for (int i = 0; i < 20; i++) {
    Desc desc = env.range_desc(i & 1, env.chunks[i % 8], 10 + i % 8, 23 + i % 9);
    env.host.push(desc, env.cycle + 3 * i);
    tags.push_back(desc.tag);
  }
  if (!env.drain(20000)) return;
  uint32_t status = env.apb_read(BZA_REG_ERRLOG_STATUS);
  uint32_t irq_status = env.apb_read(BZA_REG_IRQ_STATUS);
  if (status != (16u | BZA_ERRLOG_STATUS_OVERFLOW_MASK))
    env.report.fail("ERRLOG_STATUS 0x%08x after 20 errors, expected 16 entries and OVERFLOW", status);
  if (irq_status != (BZA_IRQ_ERRLOG_MASK | BZA_IRQ_ERRLOG_OVERFLOW_MASK))
    env.report.fail("IRQ_STATUS 0x%08x after an overflow, expected ERRLOG and ERRLOG_OVERFLOW", irq_status);
  if (env.top->irq) env.report.fail("irq high with IRQ_ENABLE clear");

  // Enable each bit alone and watch the pin
  for (uint32_t bit = 0; bit < 6; bit++) {
    env.apb_write(BZA_REG_IRQ_ENABLE, 1u << bit);
    env.run(2);
    bool want = (irq_status >> bit) & 1;
    if ((env.top->irq != 0) != want)
      env.report.fail("irq %d with IRQ_ENABLE bit %u and IRQ_STATUS 0x%08x", env.top->irq, bit, irq_status);
  }
  env.apb_write(BZA_REG_IRQ_ENABLE, BZA_IRQ_ALL_MASK);

  // Clear one bit at a time, after writes of 0 and of clear bits that change nothing
  env.apb_write(BZA_REG_IRQ_STATUS, 0);
  env.apb_write(BZA_REG_IRQ_STATUS, BZA_IRQ_FATAL_MASK | BZA_IRQ_RING_STALL_MASK);
  if (env.apb_read(BZA_REG_IRQ_STATUS) != irq_status) env.report.fail("IRQ_STATUS changed by a write of clear bits");
  env.apb_write(BZA_REG_IRQ_STATUS, BZA_IRQ_ERRLOG_MASK, 0x1);
  uint32_t left = env.apb_read(BZA_REG_IRQ_STATUS);
  if (left != BZA_IRQ_ERRLOG_OVERFLOW_MASK || !env.top->irq)
    env.report.fail("IRQ_STATUS 0x%08x irq %d after clearing ERRLOG", left, env.top->irq);
  env.apb_write(BZA_REG_IRQ_STATUS, 0xFFFFFFFFu, 0xE);
  if (env.apb_read(BZA_REG_IRQ_STATUS) != left) env.report.fail("W1C through bytes 1 to 3 cleared byte 0 bits");
  env.apb_write(BZA_REG_IRQ_STATUS, BZA_IRQ_ERRLOG_OVERFLOW_MASK);
  env.run(2);
  if (env.apb_read(BZA_REG_IRQ_STATUS) != 0 || env.top->irq)
    env.report.fail("IRQ_STATUS or irq still set after clearing every bit");

  // Check that the log kept the first 16 entries, and clear OVERFLOW without a pop
  uint32_t head0 = env.apb_read(BZA_REG_ERRLOG_HEAD0);
  if ((head0 >> 16) != tags[0]) env.report.fail("oldest entry 0x%08x, expected tag 0x%04x", head0, tags[0]);
  env.apb_write(BZA_REG_ERRLOG_POP, BZA_ERRLOG_POP_CLEAR_OVERFLOW_MASK);
  status = env.apb_read(BZA_REG_ERRLOG_STATUS);
  if (status != 16) env.report.fail("ERRLOG_STATUS 0x%08x after clearing OVERFLOW alone, expected 16", status);
  for (int i = 0; i < 16 && env.ok(); i++) {
    uint32_t entry = env.apb_read(BZA_REG_ERRLOG_HEAD0);
    if ((entry & 0xFF) != BZA_ERR_INVALID_DESC || (entry >> 16) != tags[i] || ((entry >> 8) & 0xFF) != 0xFF)
      env.report.fail("entry %d reads 0x%08x, expected INVALID_DESC of tag 0x%04x", i, entry, tags[i]);
    env.apb_write(BZA_REG_ERRLOG_POP, BZA_ERRLOG_POP_POP_MASK);
    uint32_t held = env.apb_read(BZA_REG_ERRLOG_STATUS) & BZA_ERRLOG_STATUS_ENTRIES_MASK;
    if (held != (uint32_t)(15 - i)) env.report.fail("ERRLOG_STATUS holds %u after %d pops", held, i + 1);
  }
  if (env.apb_read(BZA_REG_ERRLOG_HEAD0) != 0 || env.apb_read(BZA_REG_ERRLOG_HEAD1) != 0)
    env.report.fail("ERRLOG_HEAD0 or HEAD1 nonzero with the log empty");
  env.apb_write(BZA_REG_ERRLOG_POP, BZA_ERRLOG_POP_POP_MASK);
  if (env.apb_read(BZA_REG_ERRLOG_STATUS) != 0) env.report.fail("a pop of the empty log changed ERRLOG_STATUS");
  env.report.note("error log overflow, pop and interrupts checked");

  // Check that a new entry raises ERRLOG again
  env.host.push(env.range_desc(false, env.chunks[0], 31, 2));
  if (!env.drain(20000)) return;
  env.run(2);
  if (env.apb_read(BZA_REG_IRQ_STATUS) != BZA_IRQ_ERRLOG_MASK || !env.top->irq)
    env.report.fail("a new entry did not raise IRQ_STATUS.ERRLOG and irq");

  // Count traffic, then clear the counters through byte 1 alone
  uint64_t when = env.cycle;
  for (int i = 0; i < 40; i++) env.host.push(env.random_desc(0.3, 0.1), when += env.rng.uniform(5, 40));
  if (!env.drain(200000)) return;
  env.final_checks();
  env.apb_write(BZA_REG_CTRL, BZA_CTRL_CLEAR_COUNTERS_MASK, 0x2);
  for (uint16_t addr : kCounters) {
    uint32_t value = env.apb_read(addr);
    if (value != 0) env.report.fail("counter at 0x%03x reads %u after CLEAR_COUNTERS", addr, value);
  }
  uint32_t ctrl = env.apb_read(BZA_REG_CTRL);
  if (ctrl != BZA_CTRL_INTAKE_EN_MASK) env.report.fail("CTRL 0x%08x after CLEAR_COUNTERS through byte 1", ctrl);
  if (env.apb_read(BZA_REG_ID) != BZA_ID_VALUE) env.report.fail("ID changed");

  // Check that the block counts again from zero
  Desc write = env.range_desc(false, env.chunks[1], 0, 3);
  env.host.push(write);
  if (!env.drain(20000)) return;
  expect_register(env, "CNT_WRITES", BZA_REG_CNT_WRITES, 1);
  expect_register(env, "CNT_COMMITS", BZA_REG_CNT_COMMITS, 1);
}

// Fatal errors: an L2P write error, then after reset a prefetch read error

void test_csr_fatal(Env& env) {
  more::start(env, 8, true);
  env.apb_write(BZA_REG_IRQ_ENABLE, BZA_IRQ_FATAL_MASK);
  Desc write = env.range_desc(false, env.chunks[0], 0, 8);
  env.host.push(write);
  if (!env.drain(20000)) return;

  env.expect_write_error = true;
  env.watchdog_enabled = false;
  env.dram.fail_write = [](const WriteBurst& burst) { return burst.id == 1; };
  env.host.push(env.range_desc(false, env.chunks[1], 4, 4));
  env.run_until([&] { return env.dram.fail_write == nullptr; }, 20000, "the L2P write");
  env.run(400);
  uint32_t status = env.apb_read(BZA_REG_STATUS);
  uint32_t ctrl = env.apb_read(BZA_REG_CTRL);
  uint32_t irq = env.apb_read(BZA_REG_IRQ_STATUS);
  if (!(status & BZA_STATUS_FATAL_MASK) || (status & BZA_STATUS_INTAKE_OPEN_MASK) || !(ctrl & BZA_CTRL_INTAKE_EN_MASK))
    env.report.fail("STATUS 0x%08x CTRL 0x%08x after an L2P write error, expected FATAL, intake closed, INTAKE_EN kept",
                    status, ctrl);
  if (!(irq & BZA_IRQ_FATAL_MASK) || !env.top->irq)
    env.report.fail("IRQ_STATUS 0x%08x irq %d after FATAL", irq, env.top->irq);
  std::vector<ErrlogEntry> log = env.read_errlog();
  if (log.size() != 1 || log[0].code != BZA_ERR_AXI_WRITE_ERROR || log[0].detail != 1)
    env.report.fail("error log after an L2P write error holds %zu entries, first code %u detail %u", log.size(),
                    log.empty() ? 0 : log[0].code, log.empty() ? 0 : log[0].detail);

  // Check that FATAL stays when its interrupt is cleared
  env.apb_write(BZA_REG_IRQ_STATUS, BZA_IRQ_FATAL_MASK);
  if (!(env.apb_read(BZA_REG_STATUS) & BZA_STATUS_FATAL_MASK)) env.report.fail("STATUS.FATAL cleared with its IRQ bit");
  Desc late = env.range_desc(false, env.chunks[2], 0, 1);
  env.host.push(late);
  env.run(300);
  if (find_command(env, late.tag)) env.report.fail("descriptor accepted while FATAL");
  env.report.note("L2P write error is fatal");

  // Reset, which clears FATAL, the log and the counters
  env.assert_reset();
  env.run(5);
  env.dram.clear_all();
  env.reset_models();
  env.init_table();
  env.release_reset();
  env.expect_write_error = false;
  env.watchdog_enabled = true;
  check_reset_values(env);

  // Fail a prefetch read, which is fatal and logged with host tag 0
  env.bring_up();
  uint64_t table = env.l2p_base + 128ull * env.chunks[3];
  env.dram.fail_read = [table](const ReadBurst& burst) { return burst.addr >= table && burst.addr < table + 128; };
  env.watchdog_enabled = false;
  Desc prefetched = env.range_desc(false, env.chunks[3], 0, 16);
  env.host.push(prefetched);
  env.run_until([&] { return env.dram.fail_read == nullptr; }, 20000, "the prefetch read");
  env.run(600);
  status = env.apb_read(BZA_REG_STATUS);
  if (!(status & BZA_STATUS_FATAL_MASK)) env.report.fail("STATUS 0x%08x after a prefetch read error", status);
  log = env.read_errlog();
  if (log.size() != 1 || log[0].code != BZA_ERR_AXI_READ_ERROR || log[0].tag != 0)
    env.report.fail("error log after a prefetch read error holds %zu entries, first code %u tag 0x%04x", log.size(),
                    log.empty() ? 0 : log[0].code, log.empty() ? 0 : log[0].tag);
  if (const Command* command = find_command(env, prefetched.tag))
    if (command->completed) env.report.fail("write with a failed prefetch completed");
  env.report.note("prefetch read error is fatal");
}

// Three errors raised within a few cycles of each other, over every spacing

void test_errlog_same_cycle(Env& env) {
  more::start(env, 4, true);
  fixed_timing(env, 200);
  int combos = 0, out_of_order = 0;
  for (int stray_at = 0; stray_at < 7 && env.ok(); stray_at++) {
    for (int gc_at = 0; gc_at < 7 && env.ok(); gc_at++) {
      uint64_t base = env.cycle + 4;
      Desc invalid = env.range_desc(false, env.chunks[0], 20, 20);
      env.host.push(invalid, base + 3);
      uint16_t stray_tag = (uint16_t)env.rng.uniform(0, 0x7FF);
      GcReq bad{env.next_gc_tag(), env.chunks[1] << 5, 0x0BADBADBu, 0x0BADBADBu};
      while (env.ok() && env.cycle < base + 8) {
        if (env.cycle == base + stray_at) env.flash.stray.push_back(ProgRequest{0x0C000000u, 0, 0, 0, stray_tag});
        if (env.cycle == base + gc_at) env.host.push_gc(bad);
        env.step();
      }
      if (!env.drain(2000)) return;
      // The specification gives an error 16 cycles to reach the log
      env.run(16);
      std::vector<ErrlogEntry> log = env.read_errlog();
      bool seen[3] = {false, false, false};
      for (const ErrlogEntry& entry : log) {
        if (entry.code == BZA_ERR_INVALID_DESC && entry.tag == invalid.tag) seen[0] = true;
        if (entry.code == BZA_ERR_UNKNOWN_PROG_TAG && entry.detail == stray_tag) seen[1] = true;
        if (entry.code == BZA_ERR_GC_ERROR && entry.detail == bad.tag) seen[2] = true;
      }
      if (log.size() != 3 || !seen[0] || !seen[1] || !seen[2])
        for (const ErrlogEntry& entry : log)
          env.report.note("  entry code %u slot 0x%02x tag 0x%04x detail 0x%08x (stray tag %u, GC tag %u, "
                          "invalid tag 0x%04x)",
                          entry.code, entry.slot, entry.tag, entry.detail, stray_tag, bad.tag, invalid.tag);
      if (log.size() != 3 || !seen[0] || !seen[1] || !seen[2])
        env.report.fail("stray at +%d, GC at +%d, invalid descriptor at +3: %zu entries, INVALID_DESC %d "
                        "UNKNOWN_PROG_TAG %d GC_ERROR %d",
                        stray_at, gc_at, log.size(), seen[0], seen[1], seen[2]);
      for (size_t i = 1; i < log.size(); i++) out_of_order += log[i].code < log[i - 1].code;
      combos++;
    }
  }
  env.report.note("%d spacings checked, %d entries logged after a higher code", combos, out_of_order);
  env.final_checks();
}

// One journal start per reset, and no intake before it

void test_csr_journal_start(Env& env) {
  env.power_up();
  env.pick_chunks(16);
  env.init_table();
  env.head_off = 1000 + env.rng.uniform(0, 4000);
  env.head_seq = ((uint64_t)env.rng.uniform(1, 9) << 32) | env.rng.uniform(0, 0xFFFF);

  // Set up the registers and open INTAKE_EN with no journal
  write_ok(env, "L2P_BASE_LO", BZA_REG_L2P_BASE_LO, (uint32_t)env.l2p_base & 0xFFFFF000u);
  write_ok(env, "L2P_BASE_HI", BZA_REG_L2P_BASE_HI, (uint32_t)(env.l2p_base >> 32) & 0xFF);
  write_ok(env, "JNL_BASE_LO", BZA_REG_JNL_BASE_LO, (uint32_t)env.jnl_base & 0xFFFFF000u);
  write_ok(env, "JNL_BASE_HI", BZA_REG_JNL_BASE_HI, (uint32_t)(env.jnl_base >> 32) & 0xFF);
  write_ok(env, "HEAD_OFF", BZA_REG_HEAD_OFF, env.head_off);
  write_ok(env, "HEAD_SEQ_LO", BZA_REG_HEAD_SEQ_LO, (uint32_t)env.head_seq);
  write_ok(env, "HEAD_SEQ_HI", BZA_REG_HEAD_SEQ_HI, (uint32_t)(env.head_seq >> 32));
  write_ok(env, "CTRL", BZA_REG_CTRL, BZA_CTRL_INTAKE_EN_MASK);
  env.host.push(env.range_desc(false, env.chunks[0], 0, 8));
  env.host.push(env.range_desc(true, env.chunks[1], 4, 4));
  env.run(env.rng.uniform(100, 300));
  uint32_t status = read_ok(env, "STATUS", BZA_REG_STATUS);
  if (status & BZA_STATUS_INTAKE_OPEN_MASK)
    env.report.fail("STATUS 0x%08x has INTAKE_OPEN set with INTAKE_EN and no journal started", status);
  if (env.host.queued() != 2 || !env.model->commands().empty())
    env.report.fail("%zu descriptors taken with INTAKE_EN set before the journal started", 2 - env.host.queued());
  env.report.note("intake closed with INTAKE_EN set and no journal started");

  // Refuse INIT and REPLAY_START together
  uint32_t tail = read_ok(env, "TAIL_OFF", BZA_REG_TAIL_OFF);
  expect_refused_write(env, "CTRL", BZA_REG_CTRL, BZA_CTRL_INIT_MASK | BZA_CTRL_REPLAY_START_MASK);
  env.run(8);
  status = read_ok(env, "STATUS", BZA_REG_STATUS);
  uint32_t ctrl = read_ok(env, "CTRL", BZA_REG_CTRL);
  uint32_t tail_after = read_ok(env, "TAIL_OFF", BZA_REG_TAIL_OFF);
  if (status & (BZA_STATUS_REPLAY_BUSY_MASK | BZA_STATUS_REPLAY_DONE_MASK | BZA_STATUS_INTAKE_OPEN_MASK))
    env.report.fail("STATUS 0x%08x after a refused write of INIT and REPLAY_START", status);
  if (ctrl != BZA_CTRL_INTAKE_EN_MASK)
    env.report.fail("CTRL reads 0x%08x after a refused write, expected INTAKE_EN kept", ctrl);
  if (tail_after != tail) env.report.fail("TAIL_OFF moved from %u to %u by a refused INIT", tail, tail_after);
  if (!env.dram.read_log.empty()) env.report.fail("%zu AXI reads after a refused REPLAY_START", env.dram.read_log.size());
  env.report.note("INIT with REPLAY_START refused");

  // Start the journal, then take the waiting descriptors
  if (!env.bring_up(true)) return;
  env.run_until([&] { return env.host.queued() == 0; }, 2000, "the waiting descriptors");

  // Refuse a second INIT and a REPLAY_START after it
  uint32_t moved_head = (env.head_off + 77) % kRingBeats;
  write_ok(env, "HEAD_OFF", BZA_REG_HEAD_OFF, moved_head);
  expect_refused_write(env, "CTRL", BZA_REG_CTRL, BZA_CTRL_INIT_MASK | BZA_CTRL_INTAKE_EN_MASK);
  expect_refused_write(env, "CTRL", BZA_REG_CTRL, BZA_CTRL_REPLAY_START_MASK, 0x2);
  write_ok(env, "HEAD_OFF", BZA_REG_HEAD_OFF, env.head_off);
  status = read_ok(env, "STATUS", BZA_REG_STATUS);
  ctrl = read_ok(env, "CTRL", BZA_REG_CTRL);
  if (status & (BZA_STATUS_REPLAY_BUSY_MASK | BZA_STATUS_REPLAY_DONE_MASK))
    env.report.fail("STATUS 0x%08x shows a replay after a refused REPLAY_START", status);
  if (ctrl != BZA_CTRL_INTAKE_EN_MASK) env.report.fail("CTRL reads 0x%08x after refused writes", ctrl);
  env.report.note("second INIT and REPLAY_START after INIT refused");

  // Check that the journal carries on from the first INIT
  uint64_t when = env.cycle;
  for (int i = 0; i < 40; i++) env.host.push(env.random_desc(0.3, 0.05), when += env.rng.uniform(5, 40));
  if (env.drain(200000)) env.final_checks();
}

TestRegistrar csr_access("csr_access", test_csr_access);
TestRegistrar errlog_same_cycle("errlog_same_cycle", test_errlog_same_cycle);
TestRegistrar csr_seq_pair("csr_seq_pair", test_csr_seq_pair);
TestRegistrar csr_causes("csr_causes", test_csr_causes);
TestRegistrar csr_errlog_irq("csr_errlog_irq", test_csr_errlog_irq);
TestRegistrar csr_fatal("csr_fatal", test_csr_fatal);
TestRegistrar csr_journal_start("csr_journal_start", test_csr_journal_start);

}  // namespace
}  // namespace bza
