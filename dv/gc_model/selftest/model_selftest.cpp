// Reference model self-test

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "../gc_ref_model.h"

namespace bza {
namespace gc {
namespace {

// A scripted collector and its surroundings, driven one port event at a time
class Bench {
 public:
  explicit Bench(const std::string& name) : model(report) {
    report.test = name;
    report.max_errors = 1000;
    model.at(0);
    model.reset_changed(true, 0);
    model.reset_changed(false, 4);
    cycle = 4;
  }

  Reporter report;
  GcModel model;
  uint64_t cycle = 0;
  std::map<uint64_t, uint32_t> dram;
  uint64_t p2l = 0x100000;
  uint64_t l2p[kShards] = {0x1000000, 0x2000000, 0x3000000, 0x4000000};

  void step(uint64_t cycles = 1) {
    for (uint64_t i = 0; i < cycles; i++) {
      model.cycle_end(cycle);
      cycle++;
    }
  }

  void write(uint16_t addr, uint32_t data, bool slverr = false, uint8_t strobe = 0xF) {
    ApbAccess access;
    access.write = true;
    access.addr = addr;
    access.wdata = data;
    access.strobe = strobe;
    access.slverr = slverr;
    access.cycle = cycle;
    model.apb_access(access);
    step(2);
  }

  void read(uint16_t addr, uint32_t data, bool slverr = false) {
    ApbAccess access;
    access.addr = addr;
    access.rdata = data;
    access.slverr = slverr;
    access.cycle = cycle;
    model.apb_access(access);
    step(2);
  }

  void write64(uint16_t lo, uint64_t value) {
    write(lo, (uint32_t)value);
    write(lo + 4, (uint32_t)(value >> 32));
  }

  // Firmware table change, finished as the design would report it
  void table(uint32_t op, uint32_t sb, uint32_t state, int32_t arg) {
    write(reg::kTblArg, (uint32_t)arg & 0x3FFFFF);
    write(reg::kTblCmd, reg::tbl_cmd(op, sb, state));
    step(10);
    const Entry& entry = model.entry(sb);
    read(reg::kTblResult, ((uint32_t)entry.count & 0x3FFFFF) | (entry.state << 22) | (refused_next ? reg::kTblRefused : 0));
    refused_next = false;
  }
  bool refused_next = false;

  void mount() {
    write64(reg::kP2lBufLo, p2l);
    for (int s = 0; s < kShards; s++) write64(reg::l2p_base_lo(s), l2p[s]);
    write(reg::kSbPages, 64);
    for (int s = 0; s < kShards; s++) write64(reg::floor_lo(s), 10);
    // Open the release and seal inputs, which the reset closed
    write(reg::kCtrl, 0);
  }

  // Clear the HOLD that the reset sets, for cases that need no mount
  void open_inputs() { write(reg::kCtrl, 0); }

  void release(int lane, uint32_t ppa, uint8_t reason, uint64_t seq) {
    Release event;
    event.ppa = ppa;
    event.reason = reason;
    event.seq = seq;
    event.cycle = cycle;
    model.release_taken(lane, event);
    step();
  }

  void seal(uint16_t sb, uint32_t count) {
    Seal event;
    event.sb = sb;
    event.count = count;
    event.cycle = cycle;
    model.seal_taken(event);
    step();
  }

  void command(uint8_t op, uint16_t tag, uint32_t src, uint32_t dst) {
    FlashCommand event;
    event.op = op;
    event.tag = tag;
    event.src = src;
    event.dst = dst;
    event.cycle = cycle;
    model.flash_command(event);
    step();
  }

  void complete(uint16_t tag, uint8_t status) {
    FlashCompletion event;
    event.tag = tag;
    event.status = status;
    event.cycle = cycle;
    model.flash_completion(event);
    step();
  }

  void grant(uint32_t ppa) {
    model.grant_taken(ppa, cycle);
    step();
  }

  void request(int shard, uint8_t tag, uint32_t lpn, uint32_t src, uint32_t dst) {
    RemapRequest event;
    event.tag = tag;
    event.lpn = lpn;
    event.src = src;
    event.dst = dst;
    event.cycle = cycle;
    model.remap_request(shard, event);
    step();
  }

  void answer(int shard, uint8_t tag, uint8_t result) {
    RemapAnswer event;
    event.tag = tag;
    event.result = result;
    event.cycle = cycle;
    model.remap_answer(shard, event);
    step();
  }

  void ar(uint8_t id, uint64_t addr, uint8_t len) {
    AxiRead event;
    event.id = id;
    event.addr = addr;
    event.len = len;
    event.cycle = cycle;
    model.axi_read(event);
    step();
  }

  void beat(uint8_t id, const uint32_t words[4], bool last, uint8_t resp = 0) {
    AxiBeat event;
    event.id = id;
    event.resp = resp;
    event.last = last;
    for (int i = 0; i < 4; i++) event.words[i] = words[i];
    event.cycle = cycle;
    model.axi_beat(event);
    step();
  }

  // Scan one superblock, with its summary given and L2P answers from dram
  void scan(uint32_t sb, const std::vector<uint32_t>& summary, uint32_t pages = 64) {
    command(kLoadP2l, kTagLoadP2l, sb << 20, 0);
    step(5);
    complete(kTagLoadP2l, kPass);
    for (uint32_t burst = 0; burst < pages / 32; burst++) {
      uint8_t id = burst % 4;
      ar(id, p2l + 128 * burst, 7);
      for (int b = 0; b < 8; b++) {
        uint32_t words[4];
        for (int i = 0; i < 4; i++) {
          uint32_t offset = burst * 32 + b * 4 + i;
          words[i] = offset < summary.size() ? summary[offset] : kNone;
        }
        beat(id, words, b == 7);
      }
      for (int b = 0; b < 32; b++) {
        uint32_t offset = burst * 32 + b;
        uint32_t lpn = offset < summary.size() ? summary[offset] : kNone;
        if (lpn == kNone) continue;
        uint64_t addr = l2p[shard_of(lpn)] + 4ull * local_lpn(lpn);
        ar(4, addr, 0);
        uint32_t words[4] = {kNone, kNone, kNone, kNone};
        words[(addr >> 2) & 3] = dram.count(addr) ? dram[addr] : kNone;
        beat(4, words, true);
      }
    }
  }

  void map(uint32_t lpn, uint32_t ppa) { dram[l2p[shard_of(lpn)] + 4ull * local_lpn(lpn)] = ppa; }

  // Move one valid MU through copy, remap and answer
  void move(uint8_t tag, uint32_t src, uint32_t dst, uint32_t lpn, uint8_t result, uint64_t seq) {
    grant(dst);
    command(kCopy, tag, src, dst);
    complete(tag, kPass);
    int shard = shard_of(lpn);
    request(shard, tag, local_lpn(lpn), src, dst);
    if (result == kLanded) {
      answer(shard, tag, kLanded);
      release(shard, src, kGcSource, seq);
      map(lpn, dst);
    } else if (result == kDropped) {
      answer(shard, tag, kDropped);
      release(shard, dst, kGcDropped, seq);
    } else {
      answer(shard, tag, kError);
    }
  }

  void fence() {
    model.fence_request(cycle);
    step(3);
    model.fence_ack(cycle);
    step();
  }

  // Pop every expected log entry, in the given order
  void log(const std::vector<std::pair<uint32_t, uint32_t>>& entries, bool overflow = false) {
    step(60);
    for (const auto& entry : entries) {
      read(reg::kErrlogHead0, entry.first);
      read(reg::kErrlogHead1, entry.second);
      write(reg::kErrlogPop, 1);
    }
    read(reg::kErrlogStatus, overflow ? 0x100 : 0);
  }
};

struct Case {
  const char* name;
  bool must_fail;
  std::function<void(Bench&)> body;
};

// Mount, seal, claim, move, erase and reuse one superblock
void normal_life(Bench& b, bool head_passed, bool fence, bool balance, uint64_t floor = 10, bool hold_release = false) {
  b.mount();
  if (floor != 10)
    for (int s = 0; s < kShards; s++) b.write64(reg::floor_lo(s), floor);
  b.table(kSet, 5, kFree, 0);
  b.table(kSet, 6, kFree, 0);
  b.table(kSet, 7, kFree, 0);
  b.log({});
  b.model.free_offered(5, b.cycle);
  b.model.free_taken(5, b.cycle);
  b.step();
  b.model.free_offered(6, b.cycle);
  b.model.free_taken(6, b.cycle);
  b.step();

  // Host fills 5 with four MUs, two stay valid
  for (uint32_t o = 0; o < 4; o++) b.map(0x40 + o, (5u << 20) | o);
  b.seal(5, 4);
  b.release(2, (5u << 20) | 1, kOverwritten, 20);
  b.release(2, (5u << 20) | 3, kOverwritten, 21);
  b.map(0x41, kNone);
  b.map(0x43, kNone);
  b.write(reg::kCtrl, reg::kCtrlForce);

  // Claim and scan
  b.scan(5, {0x40, 0x41, 0x42, 0x43});
  b.move(0, (5u << 20) | 0, (6u << 20) | 0, 0x40, kLanded, 30);
  if (balance && !hold_release) b.move(1, (5u << 20) | 2, (6u << 20) | 1, 0x42, kLanded, 31);
  if (hold_release) {
    // The count reaches 0 through a host release while the LANDED answer's release is still held
    b.grant((6u << 20) | 1);
    b.command(kCopy, 1, (5u << 20) | 2, (6u << 20) | 1);
    b.complete(1, kPass);
    b.request(shard_of(0x42), 1, local_lpn(0x42), (5u << 20) | 2, (6u << 20) | 1);
    b.answer(shard_of(0x42), 1, kLanded);
    b.release(0, (5u << 20) | 2, kOverwritten, 31);
  }
  b.step(20);

  // Erase after the head passes every shard's maximum
  for (int s = 0; s < kShards; s++) b.write64(reg::head_seq_lo(s), head_passed ? 40 : 25);
  if (fence) b.fence();
  b.command(kErase, kTagErase, 5u << 20, 0);
  b.complete(kTagErase, kPass);
  b.model.free_offered(7, b.cycle);
  b.model.free_taken(7, b.cycle);
  b.step();
  b.model.free_offered(5, b.cycle);
  b.model.free_taken(5, b.cycle);
  b.step();
  b.read(reg::kCntReleases, 4);
  b.read(reg::kCntCopies, balance ? 2 : 1);
  b.read(reg::kCntErases, 1);
}

// A victim whose count stays one above its valid MUs
void unsettled(Bench& b, uint64_t gap, int scans, bool log_stuck) {
  b.mount();
  b.write(reg::kRescanLimit, 1);
  b.write(reg::kSettle, 100);
  b.write(reg::kCtrl, reg::kCtrlHold);
  b.table(kWrite, 1, kSealed, 2);
  b.table(kSet, 3, kOpen, 0);
  b.write(reg::kCtrl, reg::kCtrlForce);
  b.map(0x80, 1u << 20);
  b.scan(1, {0x80});
  b.move(0, 1u << 20, 3u << 20, 0x80, kLanded, 30);
  for (int i = 1; i < scans; i++) {
    b.step(gap);
    b.scan(1, {0x80});
  }
  b.step(gap);
  if (log_stuck) b.log({{kStuckError, 1}});
}

std::vector<Case> cases() {
  std::vector<Case> list;

  // Accepted behaviour
  list.push_back({"register_reset_values", false, [](Bench& b) {
                    b.read(reg::kId, reg::kIdValue);
                    b.read(reg::kCtrl, reg::kCtrlHold);
                    b.read(reg::kGcLow, 16);
                    b.read(reg::kGcHigh, 32);
                    b.read(reg::kVictimMaxValid, 0x100000);
                    b.read(reg::kSbPages, 1024);
                    b.read(reg::kMaxInflight, 256);
                    b.read(reg::kCopyRetry, 3);
                    b.read(reg::kRescanLimit, 3);
                    b.read(reg::kSettle, 1024);
                    b.read(reg::kDebounce, 32);
                    b.read(0x0FC, 0, true);
                    b.read(reg::kErrlogPop, 0, true);
                    b.write(reg::kId, 1, true);
                    b.write(reg::kSbPages, 33, true);
                    b.write(reg::kSbPages, 0, true);
                    b.write(reg::kSbPages, (1u << 20) + 32, true);
                    b.write(reg::kSbPages, 1u << 20);
                    b.read(reg::kSbPages, 1u << 20);
                    b.write(reg::kMaxInflight, 257, true);
                    b.write(reg::kMaxInflight, 0, true);
                    b.write(reg::kDebounce, 0, true);
                    b.write(reg::kP2lBufLo, 0x12345678);
                    b.read(reg::kP2lBufLo, 0x12345000);
                    b.write(reg::kP2lBufHi, 0x1AB);
                    b.read(reg::kP2lBufHi, 0xAB);
                    b.write(reg::kGcLow, 0xAABB, false, 0x1);
                    b.read(reg::kGcLow, 0xBB);
                  }});
  list.push_back({"pair_capture", false, [](Bench& b) {
                    b.write(reg::head_seq_lo(1), 0x11111111);
                    b.write(reg::head_seq_lo(1) + 4, 0x22222222);
                    b.read(reg::head_seq_lo(1), 0x11111111);
                    b.write(reg::head_seq_lo(1) + 4, 0x33333333);
                    b.read(reg::head_seq_lo(1) + 4, 0x22222222);
                  }});
  list.push_back({"normal_life", false, [](Bench& b) { normal_life(b, true, true, true); }});
  list.push_back({"double_free_refused", false, [](Bench& b) {
                    b.table(kSet, 9, kFree, 0);
                    b.refused_next = true;
                    b.table(kSet, 9, kFree, 0);
                    b.log({{kFreeRefused, 9}});
                  }});
  list.push_back({"write_needs_hold", false, [](Bench& b) {
                    b.open_inputs();
                    b.refused_next = true;
                    b.table(kWrite, 12, kSealed, 7);
                    b.write(reg::kCtrl, reg::kCtrlHold);
                    b.table(kWrite, 12, kSealed, 7);
                    b.log({{kWriteRefused, 12}});
                  }});
  list.push_back({"release_states", false, [](Bench& b) {
                    b.open_inputs();
                    b.release(0, (20u << 20) | 5, kOverwritten, 3);
                    b.table(kSet, 21, kOpen, 0);
                    b.step(100);
                    b.release(1, (21u << 20) | 1, kRetired, 4);
                    b.model.bad_taken((21u << 20) | 1, b.cycle);
                    b.seal(22, 4);
                    b.log({{kReleaseState, (20u << 20) | 5}, {kSealState, 22}});
                  }});
  list.push_back({"program_fail_retry", false, [](Bench& b) {
                    b.mount();
                    b.write(reg::kCopyRetry, 1);
                    b.table(kSet, 3, kFree, 0);
                    b.model.free_offered(3, b.cycle);
                    b.model.free_taken(3, b.cycle);
                    b.step();
                    b.map(0x80, (1u << 20) | 0);
                    b.write(reg::kCtrl, reg::kCtrlHold);
                    b.table(kWrite, 1, kSealed, 1);
                    b.write(reg::kCtrl, reg::kCtrlForce);
                    b.scan(1, {0x80});
                    b.grant((3u << 20) | 0);
                    b.command(kCopy, 7, 1u << 20, (3u << 20) | 0);
                    b.complete(7, kProgramFail);
                    b.model.bad_taken((3u << 20) | 0, b.cycle);
                    b.grant((3u << 20) | 1);
                    b.command(kCopy, 7, 1u << 20, (3u << 20) | 1);
                    b.complete(7, kEraseFail);
                    b.model.bad_taken((3u << 20) | 1, b.cycle);
                    b.log({{kCopyRetry, 1u << 20}});
                    b.model.check_idle_ledger();
                    if (b.model.entry(3).count != -2) b.report.fail("GC superblock count %" PRId64, b.model.entry(3).count);
                  }});
  list.push_back({"unknown_answer_logged", false, [](Bench& b) {
                    b.answer(1, 9, kLanded);
                    b.log({{kUnknownRtag, 0x109}});
                  }});
  list.push_back({"recount", false, [](Bench& b) {
                    b.mount();
                    b.write(reg::kCtrl, reg::kCtrlHold);
                    b.table(kWrite, 8, kSealed, 2);
                    b.write(reg::kCtrl, 0);
                    b.map(0x80, (8u << 20) | 0);
                    b.map(0x81, (8u << 20) | 1);
                    b.write(reg::kRecount, 8);
                    b.write(reg::kRecount, 8, true);
                    b.read(reg::kRecountResult, reg::kRecountBusy);
                    b.scan(8, {0x80, 0x81, 0x82});
                    b.read(reg::kRecountResult, 2);
                    b.read(reg::kCntValidMus, 2);
                  }});
  list.push_back({"rescan_then_stuck", false, [](Bench& b) { unsettled(b, 150, 2, true); }});
  list.push_back({"overflow_cleared_before_empty", false, [](Bench& b) {
                    b.open_inputs();
                    for (uint32_t i = 0; i < 20; i++) b.release(0, (20u << 20) | i, kOverwritten, 3);
                    b.step(60);
                    b.read(reg::kErrlogStatus, 0x110);
                    for (uint32_t i = 0; i < 16; i++) {
                      b.read(reg::kErrlogHead0, kReleaseState);
                      b.read(reg::kErrlogHead1, (20u << 20) | i);
                      b.write(reg::kErrlogPop, 1);
                    }
                    b.write(reg::kErrlogPop, 2);
                    b.read(reg::kErrlogStatus, 0);
                  }});
  list.push_back({"glitch_and_take", false, [](Bench& b) {
                    b.model.power_fail_changed(true, b.cycle);
                    b.step(31);
                    b.model.power_fail_changed(false, b.cycle);
                    b.step(5);
                    b.read(reg::kCntGlitches, 1);
                    b.model.power_fail_changed(true, b.cycle);
                    b.step(40);
                    if (!b.model.frozen()) b.report.fail("no power failure taken after 40 low cycles");
                  }});

  // Faults that the model must catch
  list.push_back({"erase_before_head", true, [](Bench& b) { normal_life(b, false, true, true); }});
  list.push_back({"erase_without_fence", true, [](Bench& b) { normal_life(b, true, false, true); }});
  list.push_back({"erase_with_live_mu", true, [](Bench& b) { normal_life(b, true, true, false); }});
  list.push_back({"erase_below_floor", true, [](Bench& b) { normal_life(b, true, true, true, 50); }});
  list.push_back({"erase_with_open_balance", true, [](Bench& b) { normal_life(b, true, true, true, 10, true); }});
  list.push_back({"unknown_answer_missing", true, [](Bench& b) {
                    b.answer(1, 9, kLanded);
                    b.log({});
                  }});
  list.push_back({"recount_wrong_value", true, [](Bench& b) {
                    b.mount();
                    b.write(reg::kCtrl, reg::kCtrlHold);
                    b.table(kWrite, 8, kSealed, 2);
                    b.write(reg::kCtrl, 0);
                    b.map(0x80, (8u << 20) | 0);
                    b.map(0x81, (8u << 20) | 1);
                    b.write(reg::kRecount, 8);
                    b.scan(8, {0x80, 0x81, 0x82});
                    b.read(reg::kRecountResult, 3);
                  }});
  list.push_back({"stuck_before_rescan", true, [](Bench& b) { unsettled(b, 150, 1, true); }});
  list.push_back({"rescan_before_settle", true, [](Bench& b) { unsettled(b, 20, 2, false); }});
  list.push_back({"rescan_past_limit", true, [](Bench& b) { unsettled(b, 150, 3, false); }});
  list.push_back({"wrong_victim", true, [](Bench& b) {
                    b.mount();
                    b.write(reg::kCtrl, reg::kCtrlHold);
                    b.table(kWrite, 30, kSealed, 5);
                    b.table(kWrite, 31, kSealed, 3);
                    b.table(kWrite, 32, kSealed, 3);
                    b.write(reg::kCtrl, reg::kCtrlForce);
                    b.command(kLoadP2l, kTagLoadP2l, 32u << 20, 0);
                  }});
  list.push_back({"copy_of_invalid_mu", true, [](Bench& b) {
                    b.mount();
                    b.write(reg::kCtrl, reg::kCtrlHold);
                    b.table(kWrite, 1, kSealed, 1);
                    b.write(reg::kCtrl, reg::kCtrlForce);
                    b.map(0x80, (9u << 20));
                    b.scan(1, {0x80});
                    b.grant(3u << 20);
                    b.command(kCopy, 0, 1u << 20, 3u << 20);
                  }});
  list.push_back({"missing_error", true, [](Bench& b) {
                    b.release(0, (20u << 20) | 5, kOverwritten, 3);
                    b.log({});
                  }});
  list.push_back({"free_out_of_order", true, [](Bench& b) {
                    b.table(kSet, 5, kFree, 0);
                    b.table(kSet, 6, kFree, 0);
                    b.step(200);
                    b.model.free_offered(6, b.cycle);
                  }});
  list.push_back({"refusal_missing", true, [](Bench& b) { b.write(reg::kSbPages, 48); }});
  list.push_back({"new_request_after_freeze", true, [](Bench& b) {
                    OutputLevels levels;
                    b.model.sample_levels = [&levels]() { return levels; };
                    b.model.power_fail_changed(true, b.cycle);
                    b.step(40);
                    levels.fcmd_valid = true;
                    b.step(2);
                  }});
  return list;
}

}  // namespace
}  // namespace gc
}  // namespace bza

int main() {
  int failures = 0;
  for (const auto& test : bza::gc::cases()) {
    bza::gc::Bench bench(test.name);
    printf("case %s\n", test.name);
    fflush(stdout);
    test.body(bench);
    bool failed = bench.report.failed();
    bool pass = failed == test.must_fail;
    printf("%s %s: model reported %d errors, %s\n", pass ? "PASS" : "FAIL", test.name, bench.report.errors,
           test.must_fail ? "a fault was planted" : "the behaviour is allowed");
    if (!pass) failures++;
  }
  printf("RESULT %s (%d cases failed)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
