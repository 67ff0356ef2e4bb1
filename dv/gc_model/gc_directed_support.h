// Reference model attachment for directed tests

#pragma once

#include <algorithm>
#include <cinttypes>
#include <vector>

#include "Vbza_gc_top.h"
#include "env.h"
#include "gc_ref_model.h"
#include "gc_regs.h"

namespace bza {
namespace gc {

// Attach before the first reset so that the model sees it
class AttachedModel {
 public:
  explicit AttachedModel(Env& env) : model(env.report), env_(env) {
    Vbza_gc_top* top = env.top.get();
    model.sample_levels = [top]() {
      OutputLevels levels;
      levels.arvalid = top->axi_arvalid;
      levels.fcmd_valid = top->fcmd_valid;
      levels.remap_req_valid = top->remap_req_valid;
      levels.fence_req = top->fence_req;
      levels.free_valid = top->free_valid;
      return levels;
    };
    model.trace = env.plusarg_number("model_trace", 0) != 0;
    env.add_observer(&model);
  }

  ~AttachedModel() { env_.remove_observer(&model); }

  AttachedModel(const AttachedModel&) = delete;
  AttachedModel& operator=(const AttachedModel&) = delete;

  GcModel model;

 private:
  Env& env_;
};

// Port transfers kept for the checks of directed tests
class PortLog : public Observer {
 public:
  explicit PortLog(Env& env) : env_(env) { env.add_observer(this); }
  ~PortLog() override { env_.remove_observer(this); }

  PortLog(const PortLog&) = delete;
  PortLog& operator=(const PortLog&) = delete;

  void release_taken(int shard, const Release& release) override {
    releases.push_back({shard, release});
  }
  void seal_taken(const Seal& seal) override { seals.push_back(seal); }
  void free_taken(uint16_t sb, uint64_t cycle) override { frees.push_back({sb, cycle}); }
  void bad_taken(uint32_t ppa, uint64_t /*cycle*/) override { bad.push_back(ppa); }
  void flash_command(const FlashCommand& command) override { commands.push_back(command); }
  void flash_completion(const FlashCompletion& completion) override { completions.push_back(completion); }
  void remap_request(int shard, const RemapRequest& request) override { requests.push_back({shard, request}); }
  void remap_answer(int shard, const RemapAnswer& answer) override { answers.push_back({shard, answer}); }
  void fence_request(uint64_t cycle) override { fence_rises.push_back(cycle); }
  void fence_ack(uint64_t cycle) override { fence_acks.push_back(cycle); }
  void axi_read(const AxiRead& read) override { reads.push_back(read); }
  void axi_beat(const AxiBeat& beat) override { beats.push_back(beat); }

  // Commands of one op, optionally for one superblock
  std::vector<FlashCommand> of(uint8_t op, int sb = -1) const {
    std::vector<FlashCommand> list;
    for (const auto& command : commands)
      if (command.op == op && (sb < 0 || sb_of(command.src) == (uint32_t)sb)) list.push_back(command);
    return list;
  }
  size_t count(uint8_t op, int sb = -1) const { return of(op, sb).size(); }
  size_t answered(uint8_t result) const {
    size_t total = 0;
    for (const auto& answer : answers)
      if (answer.second.result == result) total++;
    return total;
  }

  std::vector<std::pair<int, Release>> releases;
  std::vector<Seal> seals;
  std::vector<std::pair<uint16_t, uint64_t>> frees;
  std::vector<uint32_t> bad;
  std::vector<FlashCommand> commands;
  std::vector<FlashCompletion> completions;
  std::vector<std::pair<int, RemapRequest>> requests;
  std::vector<std::pair<int, RemapAnswer>> answers;
  std::vector<uint64_t> fence_rises;
  std::vector<uint64_t> fence_acks;
  std::vector<AxiRead> reads;
  std::vector<AxiBeat> beats;

 private:
  Env& env_;
};

inline void power_up(Env& env, uint32_t cycles = 10) {
  env.assert_reset();
  env.step(cycles);
  env.release_reset();
}

// Declared superblocks all FREE, no host traffic and no collection
inline MountPlan quiet_plan(uint32_t superblocks, uint32_t pages) {
  MountPlan plan;
  plan.superblocks = superblocks;
  plan.sb_pages = pages;
  plan.gc_low = 0;
  plan.gc_high = 1;
  plan.enable = false;
  plan.host_traffic = false;
  plan.prefill_sealed = 0;
  return plan;
}

// Host traffic with collection running
inline MountPlan busy_plan(uint32_t superblocks, uint32_t pages) {
  MountPlan plan;
  plan.superblocks = superblocks;
  plan.sb_pages = pages;
  plan.prefill_sealed = superblocks / 4;
  plan.prefill_valid = 0.4;
  plan.gc_low = superblocks / 4;
  plan.gc_high = superblocks / 4 + 4;
  return plan;
}

// Prefilled victims with no host traffic and collection off
inline MountPlan victim_plan(uint32_t superblocks, uint32_t pages, uint32_t sealed, double valid) {
  MountPlan plan = quiet_plan(superblocks, pages);
  plan.prefill_sealed = sealed;
  plan.prefill_valid = valid;
  return plan;
}

inline void expect_entry(Env& env, const TableResult& result, uint8_t state, int32_t count, const char* what) {
  if (result.slverr || result.state != state || result.count != count)
    env.report.fail("%s: state %u count %d%s, expected state %u count %d", what, result.state, result.count,
                    result.slverr ? " with PSLVERR" : "", state, count);
}

// The k-th superblock index, from the top, that the mount did not declare
inline uint16_t unused_sb(Env& env, int k) {
  std::vector<uint16_t> declared = env.superblocks();
  for (int sb = kSuperblocks - 1; sb >= 0; sb--) {
    if (std::find(declared.begin(), declared.end(), (uint16_t)sb) != declared.end()) continue;
    if (k-- == 0) return (uint16_t)sb;
  }
  return 0;
}

inline void set_ctrl(Env& env, uint32_t value) {
  if (env.apb_write(reg::kCtrl, value)) env.report.fail("CTRL write 0x%x answered PSLVERR", value);
}

inline void force(Env& env, bool enable = false) { set_ctrl(env, reg::kCtrlForce | (enable ? reg::kCtrlEnable : 0)); }

// Superblock of the next LOAD_P2L, the next victim claimed
inline int next_load(Env& env, PortLog& log, uint64_t timeout) {
  size_t seen = log.commands.size();
  int sb = -1;
  env.run_until(
      [&] {
        for (size_t i = seen; i < log.commands.size(); i++)
          if (log.commands[i].op == kLoadP2l) {
            sb = (int)sb_of(log.commands[i].src);
            return true;
          }
        return false;
      },
      timeout, "a LOAD_P2L");
  return sb;
}

// Every copy and remap answered
inline bool wait_moves(Env& env, uint64_t timeout) {
  return env.run_until(
      [&] {
        if (env.flash_outstanding()) return false;
        for (int s = 0; s < kShards; s++)
          if (env.remaps_pending(s)) return false;
        return true;
      },
      timeout, "the copies and remaps to end");
}

// Rewrite the table after a collector reset with only some floors written
inline void rebuild_with_floors(Env& env, int floors) {
  env.wait_init_done();
  env.write_config(env.plan());
  set_ctrl(env, reg::kCtrlHold);
  for (uint16_t sb : env.superblocks()) {
    uint8_t state = env.allocator_state(sb);
    if (state == kAbsent) continue;
    TableResult result = env.table_op(kWrite, sb, state, state == kFree ? 0 : env.expected_count(sb));
    if (result.refused) env.report.fail("rewriting superblock %u was refused", sb);
  }
  env.write_head_seqs();
  for (int s = 0; s < floors; s++) env.apb_write64(reg::floor_lo(s), env.next_seq(s) - 1);
  set_ctrl(env, 0);
}

// Drain, compare the table and the log, and close the ledger
inline void finish(Env& env, AttachedModel& checked) {
  if (!env.ok()) return;
  env.drain();
  env.final_checks();
  if (env.ok()) checked.model.check_idle_ledger();
}

}  // namespace gc
}  // namespace bza
