// Directed collector tests of the table, registers, errors and power

#include <algorithm>
#include <cinttypes>
#include <set>
#include <vector>

#include "env.h"
#include "gc_directed_support.h"
#include "gc_regs.h"

namespace bza {
namespace gc {
namespace {

// Mount, allocation, double FREE and the free FIFO

void gc_free_fifo(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.allocator.take_free = false;
  MountPlan plan = quiet_plan(12, 32);
  power_up(env);
  if (!env.mount(plan)) return;

  // Every declared superblock is queued in declaration order, and the head is offered as OPEN
  std::vector<uint16_t> declared = env.superblocks();
  env.step(50);
  uint32_t status = env.apb_read(reg::kStatus);
  env.report.note("FREE_COUNT %u after declaring %zu superblocks", reg::status_free_count(status), declared.size());
  if (reg::status_free_count(status) != declared.size() - 1)
    env.report.fail("STATUS.FREE_COUNT is %u with %zu superblocks declared FREE and one offered",
                    reg::status_free_count(status), declared.size());
  if (!env.top->free_valid || env.top->free_sb != declared.front())
    env.report.fail("the free output does not offer superblock %u, the first declared", declared.front());

  // Move a queued superblock out of FREE and back, so it sits in the FIFO twice
  uint16_t twice = declared[2];
  expect_entry(env, env.table_op(kSet, twice, kAbsent, 0), kAbsent, 0, "superblock moved out of FREE");
  expect_entry(env, env.table_op(kSet, twice, kFree, 0), kFree, 0, "superblock moved back to FREE");

  // A FREE write to a FREE entry is refused
  uint16_t queued = declared[5];
  TableResult refused = env.table_op(kSet, queued, kFree, 3);
  env.expect_error(kFreeRefused, queued);
  if (!refused.refused) env.report.fail("SET FREE of FREE superblock %u was not refused", queued);
  expect_entry(env, refused, kFree, 0, "refused FREE write");

  // Let the allocator open superblocks and write
  env.report.note("allocator takes superblocks");
  env.knobs.allocator.take_free = true;
  env.set_host_traffic(true);
  env.run_until([&] { return log.seals.size() >= 2; }, 200000, "two seals");
  env.set_host_traffic(false);
  if (!env.ok()) return;

  // The free output follows the FIFO and never offers the twice-queued superblock twice
  size_t twice_offers = 0;
  for (size_t i = 0; i < log.frees.size(); i++) {
    if (log.frees[i].first == twice) twice_offers++;
    if (i < declared.size() && log.frees[i].first != declared[i])
      env.report.fail("free output offer %zu is superblock %u, superblock %u was queued there", i, log.frees[i].first,
                      declared[i]);
  }
  if (twice_offers > 1) env.report.fail("superblock %u was offered %zu times", twice, twice_offers);
  env.report.note("%zu superblocks opened, %zu sealed", log.frees.size(), log.seals.size());

  // Opened superblocks read OPEN, and a FREE write to them is refused too
  uint16_t opened = log.frees.front().first;
  TableResult open = env.table_op(kRead, opened);
  if (open.state != kOpen && open.state != kSealed)
    env.report.fail("opened superblock %u reads state %u", opened, open.state);
  if (open.state == kOpen) {
    TableResult again = env.table_op(kSet, opened, kFree, 0);
    env.expect_error(kFreeRefused, opened);
    if (!again.refused) env.report.fail("SET FREE of OPEN superblock %u was not refused", opened);
  }
  for (const Seal& seal : log.seals) {
    TableResult sealed = env.table_op(kRead, seal.sb);
    if (sealed.state < kSealed || sealed.state > kStuck)
      env.report.fail("sealed superblock %u reads state %u", seal.sb, sealed.state);
  }
  finish(env, checked);
}

// A firmware change and releases of the same superblock in the same cycles

void gc_table_race(Env& env) {
  AttachedModel checked(env);
  env.knobs.set_fast();
  for (auto& shard : env.knobs.shard) shard.rel_gap = 0;
  power_up(env);
  if (!env.mount(quiet_plan(8, 32))) return;

  uint16_t sb = unused_sb(env, 0);
  expect_entry(env, env.table_op(kSet, sb, kStuck, 40), kStuck, 40, "STUCK superblock with count 40");
  int32_t expected = 40;

  for (int round = 0; round < 8 && env.ok(); round++) {
    // Queue releases on every lane, then start the change while they drain
    int releases = 1 + round % 4;
    for (int s = 0; s < kShards; s++)
      for (int i = 0; i < releases; i++) env.inject_release(s, Release{make_ppa(sb, round * 16 + s * 4 + i), kOverwritten, 1, 0});
    expected -= releases * kShards;
    int32_t change = (round % 2) ? 5 : -3;
    env.apb_start(true, reg::kTblArg, (uint32_t)change & 0x3FFFFF);
    env.apb_start(true, reg::kTblCmd, reg::tbl_cmd(round % 2 ? kAdd : kSet, sb, kStuck));
    expected += change;
    env.step(round * 3);
    env.run_until([&] { return !env.apb_busy(); }, 500, "the table change");
    env.step(100);
    TableResult result = env.table_op(kRead, sb);
    env.report.note("round %d: count %d, expected %d", round, result.count, expected);
    expect_entry(env, result, kStuck, expected, "count after a change racing releases");
  }
  finish(env, checked);
}

// Absolute writes and the HOLD rule

void gc_table_write_hold(Env& env) {
  AttachedModel checked(env);
  env.knobs.set_fast();
  power_up(env);
  if (!env.mount(quiet_plan(8, 32))) return;
  uint16_t sb = unused_sb(env, 0);

  // Refused without HOLD
  TableResult refused = env.table_op(kWrite, sb, kStuck, 9);
  env.expect_error(kWriteRefused, sb);
  if (!refused.refused) env.report.fail("WRITE without HOLD was not refused");
  expect_entry(env, refused, kAbsent, 0, "entry after a refused WRITE");

  // Taken under HOLD, while the release and seal inputs wait
  env.apb_write(reg::kCtrl, reg::kCtrlHold);
  expect_entry(env, env.table_op(kWrite, sb, kStuck, 9), kStuck, 9, "WRITE under HOLD");
  uint64_t releases = env.stats().releases;
  uint64_t seals = env.stats().seals;
  env.inject_release(1, Release{make_ppa(sb, 1), kOverwritten, 2, 0});
  env.inject_seal(sb, 4);
  env.expect_error(kSealState, sb);
  env.step(300);
  if (env.stats().releases != releases) env.report.fail("a release was taken under HOLD");
  if (env.stats().seals != seals) env.report.fail("a seal was taken under HOLD");
  if (env.top->rel_ready || env.top->seal_ready) env.report.fail("rel_ready or seal_ready is high under HOLD");

  // SET and ADD still work under HOLD
  expect_entry(env, env.table_op(kAdd, sb, 0, -2), kStuck, 7, "ADD under HOLD");
  env.apb_write(reg::kCtrl, 0);
  env.run_until([&] { return env.stats().releases > releases && env.stats().seals > seals; }, 500,
                "the held release and seal");
  env.step(20);
  expect_entry(env, env.table_op(kRead, sb), kStuck, 7 - 1 + 4, "entry after the held release and seal");
  finish(env, checked);
}

// Seals and releases into the wrong states, and count limits

void gc_table_states(Env& env) {
  AttachedModel checked(env);
  env.knobs.set_fast();
  env.knobs.allocator.take_free = false;
  power_up(env);
  if (!env.mount(quiet_plan(4, 32))) return;
  uint16_t absent = unused_sb(env, 0), stuck = unused_sb(env, 1), bad = unused_sb(env, 2);
  uint16_t open = unused_sb(env, 3), sealed = unused_sb(env, 4), free_sb = unused_sb(env, 5);

  // Release into ABSENT, BAD and FREE
  env.report.note("releases into ABSENT, BAD and FREE superblocks");
  expect_entry(env, env.table_op(kSet, bad, kBad, 0), kBad, 0, "BAD superblock");
  expect_entry(env, env.table_op(kSet, free_sb, kFree, 0), kFree, 0, "FREE superblock");
  uint32_t ppas[] = {make_ppa(absent, 3), make_ppa(bad, 4), make_ppa(free_sb, 5)};
  for (int i = 0; i < 3; i++) {
    env.inject_release(i, Release{ppas[i], kOverwritten, 5, 0});
    env.expect_error(kReleaseState, ppas[i]);
  }
  env.step(100);
  expect_entry(env, env.table_op(kRead, absent), kAbsent, -1, "ABSENT after a release");
  expect_entry(env, env.table_op(kRead, bad), kBad, -1, "BAD after a release");
  expect_entry(env, env.table_op(kRead, free_sb), kFree, -1, "FREE after a release");

  // Seal into a superblock that is not OPEN
  env.report.note("seal into a STUCK superblock");
  expect_entry(env, env.table_op(kSet, stuck, kStuck, 0), kStuck, 0, "STUCK superblock");
  env.inject_seal(stuck, 17);
  env.expect_error(kSealState, stuck);
  env.step(100);
  expect_entry(env, env.table_op(kRead, stuck), kStuck, 17, "STUCK after a seal");

  // OPEN above 0 and SEALED below 0
  env.report.note("count limits");
  expect_entry(env, env.table_op(kSet, open, kOpen, 0), kOpen, 0, "OPEN superblock");
  expect_entry(env, env.table_op(kAdd, open, 0, 1), kOpen, 1, "OPEN with count 1");
  env.expect_error(kCountLimit, open);
  expect_entry(env, env.table_op(kSet, sealed, kSealed, 0), kSealed, 0, "SEALED with count 0");
  env.inject_release(3, Release{make_ppa(sealed, 0), kOverwritten, 6, 0});
  env.expect_error(kCountLimit, sealed);
  env.step(100);
  expect_entry(env, env.table_op(kRead, sealed), kSealed, -1, "SEALED below 0");

  // Leave nothing that collection or the free output could take
  env.table_op(kSet, sealed, kStuck, 0);
  env.table_op(kSet, free_sb, kAbsent, 0);
  env.knobs.allocator.take_free = true;
  finish(env, checked);
}

// Every register's reset value and access

void gc_registers(Env& env) {
  AttachedModel checked(env);
  power_up(env);
  if (!env.wait_init_done()) return;

  struct Value {
    uint16_t addr;
    uint32_t reset;
    uint32_t writable;
  } values[] = {
      {reg::kCtrl, reg::kCtrlHold, 0x5}, {reg::kGcLow, 16, 0x1FFF},        {reg::kGcHigh, 32, 0x1FFF},
      {reg::kVictimMaxValid, 0x100000, 0x1FFFFF},                      {reg::kSbPages, 1024, 0},
      {reg::kMaxInflight, 256, 0},   {reg::kCopyRetry, 3, 0xF},        {reg::kRescanLimit, 3, 0xF},
      {reg::kSettle, 1024, 0xFFFF},  {reg::kDebounce, 32, 0},          {reg::kP2lBufLo, 0, 0xFFFFF000u},
      {reg::kP2lBufHi, 0, 0xFF},     {reg::kIrqEnable, 0, 0x7F},       {reg::kTblArg, 0, 0x3FFFFF},
  };
  env.report.note("reset values and writable bits");
  env.apb_expect(reg::kId, reg::kIdValue, ~0u, "ID");
  for (const Value& value : values) {
    env.apb_expect(value.addr, value.reset, ~0u, "reset value");
    if (!value.writable) continue;
    if (env.apb_write(value.addr, 0xFFFFFFFFu)) env.report.fail("write to 0x%03x answered PSLVERR", value.addr);
    env.apb_expect(value.addr, value.writable, ~0u, "all ones written");
    env.apb_write(value.addr, value.reset);
  }
  for (int s = 0; s < kShards; s++) {
    uint16_t pairs[] = {reg::l2p_base_lo(s), reg::head_seq_lo(s), reg::floor_lo(s), reg::rel_seq_max_lo(s)};
    for (uint16_t lo : pairs) {
      env.apb_expect(lo, 0, ~0u, "pair LO reset value");
      env.apb_expect((uint16_t)(lo + 4), 0, ~0u, "pair HI reset value");
    }
  }
  env.apb_expect(reg::kIrqStatus, 0, ~0u, "IRQ_STATUS reset value");
  env.apb_expect(reg::kErrlogStatus, 0, ~0u, "ERRLOG_STATUS reset value");
  env.apb_expect(reg::kErrlogHead0, 0, ~0u, "ERRLOG_HEAD0 when empty");
  env.apb_expect(reg::kOutstanding, 0, ~0u, "OUTSTANDING at rest");
  for (uint16_t addr = reg::kCntReleases; addr <= reg::kCntGlitches; addr += 4) env.apb_expect(addr, 0, ~0u, "counter reset value");

  // Refused values
  env.report.note("refused values");
  struct Refusal {
    uint16_t addr;
    uint32_t value;
  } refusals[] = {{reg::kSbPages, 0},        {reg::kSbPages, 33},         {reg::kSbPages, (1u << 20) + 32},
                  {reg::kSbPages, 0x1FFFE0}, {reg::kMaxInflight, 0},     {reg::kMaxInflight, 257},
                  {reg::kMaxInflight, 511},  {reg::kDebounce, 0}};
  for (const Refusal& refusal : refusals) {
    uint32_t before = env.apb_read(refusal.addr);
    if (!env.apb_write(refusal.addr, refusal.value))
      env.report.fail("write of %u to 0x%03x was not refused", refusal.value, refusal.addr);
    env.apb_expect(refusal.addr, before, ~0u, "value after a refused write");
  }
  uint32_t taken[][2] = {{reg::kSbPages, 32}, {reg::kSbPages, 1u << 20}, {reg::kMaxInflight, 1}, {reg::kMaxInflight, 256},
                         {reg::kDebounce, 1}};
  for (auto& value : taken) {
    if (env.apb_write((uint16_t)value[0], value[1])) env.report.fail("write of %u to 0x%03x was refused", value[1], value[0]);
    env.apb_expect((uint16_t)value[0], value[1], ~0u, "accepted value");
  }

  // Byte strobes
  env.apb_write(reg::kSettle, 0xABCD, 0x1);
  env.apb_expect(reg::kSettle, (1024 & 0xFF00) | 0xCD, ~0u, "SETTLE after a low-byte write");
  env.apb_write(reg::kSettle, 1024);

  // Refuse unmapped, write-only and read-only accesses
  env.report.note("PSLVERR cases");
  uint16_t unmapped[] = {0x038, 0x03C, 0x0D8, 0x0DC, 0x0F8, 0x0FC, 0x144, 0x200, 0xFFC};
  for (uint16_t addr : unmapped) {
    bool slverr = false;
    uint32_t value = env.apb_read(addr, &slverr);
    if (!slverr || value) env.report.fail("read of unmapped 0x%03x gave 0x%08x%s", addr, value, slverr ? "" : " without PSLVERR");
    if (!env.apb_write(addr, 1)) env.report.fail("write to unmapped 0x%03x was not refused", addr);
  }
  uint16_t write_only[] = {reg::kErrlogPop, reg::kTblCmd, reg::kRecount};
  for (uint16_t addr : write_only) {
    bool slverr = false;
    uint32_t value = env.apb_read(addr, &slverr);
    if (!slverr || value) env.report.fail("read of write-only 0x%03x gave 0x%08x%s", addr, value, slverr ? "" : " without PSLVERR");
  }
  uint16_t read_only[] = {reg::kId, reg::kStatus, reg::rel_seq_max_lo(2), (uint16_t)(reg::rel_seq_max_lo(3) + 4),
                          reg::kErrlogStatus, reg::kErrlogHead0, reg::kErrlogHead1, reg::kTblResult,
                          reg::kRecountResult, reg::kOutstanding, reg::kCntReleases, reg::kCntGlitches};
  for (uint16_t addr : read_only)
    if (!env.apb_write(addr, 0x5A5A5A5A)) env.report.fail("write to read-only 0x%03x was not refused", addr);
  env.apb_expect(reg::kId, reg::kIdValue, ~0u, "ID after a write");

  // Pulses read 0
  env.apb_write(reg::kCtrl, reg::kCtrlForce | reg::kCtrlClearCounters);
  env.apb_expect(reg::kCtrl, 0, ~0u, "CTRL after FORCE and CLEAR_COUNTERS");

  // Stage LO, commit with HI, and capture HI on a LO read
  env.report.note("64-bit pairs");
  for (int s = 0; s < kShards; s++) {
    uint16_t lo = reg::head_seq_lo(s);
    uint64_t first = 0x1111111100000000ull * (s + 1) + 0x2222 * (s + 1);
    env.apb_write64(lo, first);
    if (env.apb_read64(lo) != first) env.report.fail("HEAD_SEQ[%d] reads back wrong", s);
    env.apb_write(lo, 0x77777777);
    uint32_t low = env.apb_read(lo);
    if (low != (uint32_t)first) env.report.fail("HEAD_SEQ_LO[%d] reads the staged 0x%08x before the HI write", s, low);
    env.apb_write((uint16_t)(lo + 4), 0x88888888u);
    uint64_t second = 0x8888888877777777ull;
    if (env.apb_read64(lo) != second) env.report.fail("HEAD_SEQ[%d] after a LO and HI write is wrong", s);

    // HI read returns the value captured by the LO read
    uint32_t captured_lo = env.apb_read(lo);
    env.apb_write64(lo, 0x0123456789ABCDEFull);
    uint32_t captured_hi = env.apb_read((uint16_t)(lo + 4));
    if (captured_lo != 0x77777777u || captured_hi != 0x88888888u)
      env.report.fail("HEAD_SEQ[%d] LO read did not capture HI: 0x%08x then 0x%08x", s, captured_lo, captured_hi);

    uint16_t floor = reg::floor_lo(s);
    env.apb_write64(floor, 0x00000005FFFFFFF0ull + s);
    if (env.apb_read64(floor) != 0x00000005FFFFFFF0ull + s) env.report.fail("FLOOR[%d] reads back wrong", s);
    if (env.apb_read64(reg::rel_seq_max_lo(s)) != 0x00000005FFFFFFF0ull + s)
      env.report.fail("REL_SEQ_MAX[%d] was not raised to the floor", s);
  }
  env.apb_expect(reg::kStatus, reg::kStatusFloorsOk, reg::kStatusFloorsOk, "STATUS.FLOORS_OK after four floors");
  env.apb_write64(reg::kP2lBufLo, 0xAB12345FFFull);
  env.apb_expect(reg::kP2lBufLo, 0x12345000, ~0u, "P2L_BUF_LO low bits read 0");
  env.apb_expect(reg::kP2lBufHi, 0xAB, ~0u, "P2L_BUF_HI");
  env.apb_write64(reg::l2p_base_lo(3), 0xCD00001234ull);
  env.apb_expect(reg::l2p_base_lo(3), 0x00001000, ~0u, "L2P_BASE_LO low bits read 0");

  // TBL_CMD while BUSY and RECOUNT while BUSY
  env.report.note("commands while BUSY");
  env.apb_write(reg::kSbPages, 32);
  env.apb_write64(reg::kP2lBufLo, env.p2l_buf);
  for (int s = 0; s < kShards; s++) env.apb_write64(reg::l2p_base_lo(s), env.l2p_base[s]);
  env.apb_start(true, reg::kTblCmd, reg::tbl_cmd(kRead, 5, 0));
  env.apb_start(true, reg::kTblCmd, reg::tbl_cmd(kRead, 6, 0));
  bool second_refused = false;
  env.run_until([&] { return !env.apb_busy(); }, 100, "two TBL_CMD writes");
  second_refused = env.apb_last().slverr;
  env.report.note("second TBL_CMD two cycles after the first was %s", second_refused ? "refused as BUSY" : "taken");
  env.step(100);
  env.apb_write(reg::kRecount, 7);
  if (!env.apb_write(reg::kRecount, 8)) env.report.fail("RECOUNT while BUSY was not refused");
  env.apb_expect(reg::kRecountResult, reg::kRecountBusy, reg::kRecountBusy, "RECOUNT_RESULT.BUSY while waiting");

  // Command fields in bytes whose strobe is low read as 0, so this ADD is a READ
  env.step(200);
  env.apb_write(reg::kTblArg, 5);
  env.apb_write(reg::kTblCmd, reg::tbl_cmd(kAdd, 9, kStuck), 0x3);
  env.step(100);
  expect_entry(env, env.table_op(kRead, 9), kAbsent, 0, "entry after an ADD whose op byte was not strobed");

  // IRQ_STATUS and CLEAR_COUNTERS
  env.apb_write(reg::kIrqStatus, 0x7F);
  env.apb_write(reg::kCtrl, reg::kCtrlClearCounters);
  for (uint16_t addr = reg::kCntReleases; addr <= reg::kCntGlitches; addr += 4) env.apb_expect(addr, 0, ~0u, "counter after clear");
  env.report.note("registers checked");
  env.drain(20000);
}

// Error log order, overflow and its interrupts

void gc_errlog_overflow(Env& env) {
  AttachedModel checked(env);
  env.knobs.set_fast();
  for (auto& shard : env.knobs.shard) shard.rel_gap = 0;
  power_up(env);
  if (!env.mount(quiet_plan(4, 32))) return;
  env.apb_write(reg::kIrqStatus, 0x7F);
  uint16_t sb = unused_sb(env, 0);

  // Log twenty errors on one lane, read here rather than by the environment
  env.allow_error(kReleaseState);
  std::vector<uint32_t> ppas;
  for (uint32_t i = 0; i < 20; i++) {
    ppas.push_back(make_ppa(sb, i));
    env.inject_release(0, Release{ppas.back(), kOverwritten, 3, 0});
  }
  env.step(200);
  uint32_t status = env.apb_read(reg::kErrlogStatus);
  env.report.note("ERRLOG_STATUS 0x%08x after 20 errors", status);
  if ((status & 0x1F) != 16 || !(status & 0x100)) env.report.fail("ERRLOG_STATUS is 0x%08x, expected 16 entries and OVERFLOW", status);
  env.apb_expect(reg::kIrqStatus, reg::kIrqErrlog | reg::kIrqErrlogOverflow, reg::kIrqErrlog | reg::kIrqErrlogOverflow,
                 "IRQ_STATUS after the overflow");

  // The oldest sixteen are kept in order
  for (uint32_t i = 0; i < 16 && env.ok(); i++) {
    uint32_t code = env.apb_read(reg::kErrlogHead0) & 0x1F;
    uint32_t detail = env.apb_read(reg::kErrlogHead1);
    if (code != kReleaseState || detail != ppas[i])
      env.report.fail("entry %u is code %u detail 0x%08x, expected RELEASE_STATE 0x%08x", i, code, detail, ppas[i]);
    env.apb_write(reg::kErrlogPop, 1);
  }
  env.apb_expect(reg::kErrlogStatus, 0x100, ~0u, "ERRLOG_STATUS once emptied");
  env.apb_write(reg::kErrlogPop, 2);
  env.apb_expect(reg::kErrlogStatus, 0, ~0u, "ERRLOG_STATUS after clearing OVERFLOW");
  env.apb_write(reg::kIrqStatus, reg::kIrqErrlog | reg::kIrqErrlogOverflow);
  env.apb_expect(reg::kIrqStatus, 0, reg::kIrqErrlog | reg::kIrqErrlogOverflow, "IRQ_STATUS after W1C");
  env.table_op(kSet, sb, kStuck, 0);
  finish(env, checked);
}

// Interrupt line against IRQ_STATUS and IRQ_ENABLE

void gc_irq(Env& env) {
  AttachedModel checked(env);
  env.knobs.set_fast();
  power_up(env);
  if (!env.mount(quiet_plan(4, 32))) return;
  uint16_t sb = unused_sb(env, 0);
  auto line = [&](bool expected, const char* what) {
    env.step(4);
    if ((bool)env.top->irq != expected) env.report.fail("irq is %d %s", (int)env.top->irq, what);
  };

  env.apb_write(reg::kIrqEnable, 0);
  env.apb_write(reg::kIrqStatus, 0x7F);
  line(false, "with every bit cleared");

  // TABLE_DONE
  env.table_op(kRead, sb);
  env.apb_expect(reg::kIrqStatus, reg::kIrqTableDone, reg::kIrqTableDone, "TABLE_DONE after a table read");
  line(false, "with TABLE_DONE set and masked");
  env.apb_write(reg::kIrqEnable, reg::kIrqTableDone);
  line(true, "with TABLE_DONE set and enabled");
  env.apb_write(reg::kIrqStatus, reg::kIrqTableDone);
  line(false, "after TABLE_DONE is cleared");

  // ERRLOG through a refused WRITE
  env.apb_write(reg::kIrqEnable, reg::kIrqErrlog);
  env.table_op(kWrite, sb, kStuck, 1);
  env.expect_error(kWriteRefused, sb);
  env.step(20);
  env.apb_expect(reg::kIrqStatus, reg::kIrqErrlog, reg::kIrqErrlog, "ERRLOG after a refused WRITE");
  line(true, "with ERRLOG set and enabled");
  env.apb_write(reg::kIrqEnable, 0);
  line(false, "with every bit masked");
  env.drain_errlog();
  env.apb_write(reg::kIrqStatus, 0x7F);
  env.apb_write(reg::kIrqEnable, 0x7F);
  line(false, "after clearing every bit");
  env.apb_write(reg::kIrqEnable, 0);
  finish(env, checked);
}

// Back-to-back releases of one superblock on every lane

void gc_release_burst(Env& env) {
  AttachedModel checked(env);
  env.knobs.set_fast();
  for (auto& shard : env.knobs.shard) shard.rel_gap = 0;
  power_up(env);
  if (!env.mount(quiet_plan(4, 32))) return;
  uint16_t sb = unused_sb(env, 0);
  expect_entry(env, env.table_op(kSet, sb, kStuck, 100), kStuck, 100, "STUCK with count 100");

  uint32_t before = env.apb_read(reg::kCntReleases);
  PortLog log(env);
  for (int s = 0; s < kShards; s++)
    for (int i = 0; i < 16; i++) env.inject_release(s, Release{make_ppa(sb, s * 16 + i), kOverwritten, 7, 0});
  env.step(200);

  // Releases of one cycle and of back-to-back cycles are all applied
  uint64_t first = UINT64_MAX, last = 0;
  for (const auto& taken : log.releases) {
    first = std::min(first, taken.second.cycle);
    last = std::max(last, taken.second.cycle);
  }
  env.report.note("64 releases taken in %" PRIu64 " cycles", last - first + 1);
  expect_entry(env, env.table_op(kRead, sb), kStuck, 36, "count after 64 releases");
  env.apb_expect(reg::kCntReleases, before + 64, ~0u, "CNT_RELEASES after 64 releases");
  finish(env, checked);
}

// Unknown flash and remap tags, injected and after a reset of the collector

void gc_unknown_tags(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  env.knobs.flash.copy_latency = 600;
  power_up(env);
  if (!env.mount(victim_plan(12, 32, 4, 0.6))) return;

  env.report.note("completions and answers with no command behind them");
  uint16_t tags[] = {0x000, 0x0FF, 0x100, 0x101, 0x1FF};
  for (uint16_t tag : tags) {
    env.inject_completion(tag, kPass);
    env.expect_error(kUnknownFtag, tag);
    env.step(30);
  }
  for (int s = 0; s < kShards; s++) {
    uint8_t tag = (uint8_t)(0x11 * (s + 1));
    env.inject_answer(s, tag, (uint8_t)(s % 3));
    env.expect_error(kUnknownRtag, ((uint32_t)s << 8) | tag);
    env.step(30);
  }
  env.step(100);
  env.apb_expect(reg::kOutstanding, 0, 0x1FF0000, "in-flight entries after unknown answers");

  // Reset while copies and remaps are in flight, so their completions and answers come back unknown.
  // Releases taken between the reset and the rebuild find ABSENT entries.
  env.drain_errlog();
  env.allow_error(kUnknownFtag);
  env.allow_error(kUnknownRtag);
  env.allow_error(kReleaseState);
  set_ctrl(env, reg::kCtrlForce);
  env.run_until(
      [&] {
        size_t remaps = 0;
        for (int s = 0; s < kShards; s++) remaps += env.remaps_pending(s);
        return env.flash_outstanding() > 1 && remaps > 0;
      },
      100000, "copies and remaps in flight");
  if (!env.ok()) return;
  size_t copies = env.flash_outstanding(), remaps = 0;
  for (int s = 0; s < kShards; s++) remaps += env.remaps_pending(s);
  env.report.note("collector reset with %zu flash commands and %zu remaps outstanding", copies, remaps);
  env.reset_collector(5);
  size_t completions = log.completions.size(), answers = log.answers.size();
  env.rebuild_table();
  env.step(3000);
  size_t stale_completions = log.completions.size() - completions, stale_answers = log.answers.size() - answers;
  size_t ftags = 0, rtags = 0;
  for (const ErrlogEntry& entry : env.drain_errlog()) {
    if (entry.code == kUnknownFtag) ftags++;
    if (entry.code == kUnknownRtag) rtags++;
  }
  env.report.note("%zu stale completions and %zu stale answers, %zu UNKNOWN_FTAG and %zu UNKNOWN_RTAG logged",
                  stale_completions, stale_answers, ftags, rtags);
  if (ftags + rtags < std::min<size_t>(stale_completions + stale_answers, 16))
    env.report.fail("stale completions or answers after the reset were not all logged");
  if (!stale_completions && !stale_answers) env.report.fail("nothing came back after the reset, the case is not exercised");
  finish(env, checked);
}

// Power-fail glitches and a taken failure

void gc_power_fail(Env& env) {
  AttachedModel checked(env);
  PortLog log(env);
  env.knobs.set_fast();
  MountPlan plan = busy_plan(24, 32);
  plan.debounce = 12;
  power_up(env);
  if (!env.mount(plan)) return;
  env.step(5000);

  // Glitches of one cycle and of DEBOUNCE - 1 cycles
  env.report.note("glitches");
  uint32_t lengths[] = {1, plan.debounce - 1, 2};
  uint32_t glitches = env.apb_read(reg::kCntGlitches);
  for (uint32_t length : lengths) {
    env.set_power_fail_n(false);
    env.step(length);
    env.set_power_fail_n(true);
    env.step(30);
    glitches++;
    env.apb_expect(reg::kCntGlitches, glitches, ~0u, "CNT_GLITCHES");
    env.apb_expect(reg::kStatus, 0, reg::kStatusFrozen, "STATUS.FROZEN after a glitch");
  }

  // A taken failure while copies run
  env.run_until([&] { return env.flash_outstanding() > 1; }, 200000, "copies in flight");
  if (!env.ok()) return;
  env.report.note("power failure");
  env.apb_write(reg::kIrqEnable, reg::kIrqPowerFail);
  env.set_power_fail_n(false);
  env.step(plan.debounce + 10);
  env.apb_expect(reg::kStatus, reg::kStatusFrozen, reg::kStatusFrozen, "STATUS.FROZEN");
  env.apb_expect(reg::kIrqStatus, reg::kIrqPowerFail, reg::kIrqPowerFail, "IRQ_STATUS.POWER_FAIL");
  if (!env.top->irq) env.report.fail("irq is low with POWER_FAIL enabled");

  // Releases, seals and table access go on
  uint16_t sb = unused_sb(env, 0);
  env.table_op(kSet, sb, kStuck, 5);
  env.inject_release(2, Release{make_ppa(sb, 1), kOverwritten, 9, 0});
  env.inject_seal(sb, 3);
  env.expect_error(kSealState, sb);
  env.step(3000);
  expect_entry(env, env.table_op(kRead, sb), kStuck, 7, "table after releases and seals under a power failure");
  size_t commands = log.commands.size();
  env.step(5000);
  if (log.commands.size() > commands) env.report.fail("%zu flash commands after the freeze", log.commands.size() - commands);
  env.allow_errors(true);
  env.drain(100000);
  env.final_checks();
}

// APB access in the first cycle after reset

void gc_apb_first_cycle(Env& env) {
  AttachedModel checked(env);
  power_up(env);
  for (int round = 0; round < 3 && env.ok(); round++) {
    env.assert_reset();
    env.step(3 + round);
    if (round == 0) env.apb_start(false, reg::kId);
    if (round == 1) env.apb_start(true, reg::kGcLow, 77);
    if (round == 2) env.apb_start(false, 0x0FC);
    env.release_reset();
    uint64_t start = env.cycle;
    env.run_until([&] { return !env.apb_busy(); }, 20, "the first access after reset");
    ApbAccess first = env.apb_last();
    env.report.note("access %d done %" PRIu64 " cycles after reset", round, first.cycle - start);
    if (round == 0 && (first.rdata != reg::kIdValue || first.slverr))
      env.report.fail("ID read in the first cycle after reset gave 0x%08x", first.rdata);
    if (round == 1) env.apb_expect(reg::kGcLow, 77, ~0u, "GC_LOW written in the first cycle after reset");
    if (round == 2 && (!first.slverr || first.rdata))
      env.report.fail("unmapped read in the first cycle after reset gave 0x%08x without PSLVERR", first.rdata);
  }
  env.apb_expect(reg::kStatus, 0, reg::kStatusInitDone, "STATUS.INIT_DONE right after reset");
  env.wait_init_done();
}

TestRegistrar free_fifo("gc_free_fifo", gc_free_fifo);
TestRegistrar table_race("gc_table_race", gc_table_race);
TestRegistrar table_write_hold("gc_table_write_hold", gc_table_write_hold);
TestRegistrar table_states("gc_table_states", gc_table_states);
TestRegistrar registers("gc_registers", gc_registers);
TestRegistrar errlog_overflow("gc_errlog_overflow", gc_errlog_overflow);
TestRegistrar irq("gc_irq", gc_irq);
TestRegistrar release_burst("gc_release_burst", gc_release_burst);
TestRegistrar unknown_tags("gc_unknown_tags", gc_unknown_tags);
TestRegistrar power_fail("gc_power_fail", gc_power_fail);
TestRegistrar apb_first_cycle("gc_apb_first_cycle", gc_apb_first_cycle);

}  // namespace
}  // namespace gc
}  // namespace bza
