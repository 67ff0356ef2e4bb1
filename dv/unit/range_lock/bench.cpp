// Range lock unit bench

#include "bench.h"

#include <cstdio>

#include "Vbza_range_lock.h"
#include "verilated.h"

namespace range_lock {

namespace {

constexpr uint64_t kMaxReports = 8;
constexpr uint32_t kChunkMask = (1u << 27) - 1;

}  // namespace

Bench::Bench(VerilatedContext* context, int slots)
    : context_(context), dut_(new Vbza_range_lock(context)), model_(slots) {
  // Count a failed assertion as an error of the test and go on
  context_->fatalOnError(false);
}

Bench::~Bench() { dut_->final(); }

void Bench::Start(const std::string& test, uint64_t seed) {
  test_ = test;
  seed_ = seed;
  junk_.seed(seed ^ 0x5a5a5a5aull);
  cycle_ = 0;
  checks_ = 0;
  errors_ = 0;
}

void Bench::Expect(bool condition, const std::string& what) {
  ++checks_;
  if (condition) return;
  ++errors_;
  if (errors_ <= kMaxReports)
    std::printf("  FAIL %s seed %llu cycle %llu: %s\n", test_.c_str(),
                static_cast<unsigned long long>(seed_), static_cast<unsigned long long>(cycle_),
                what.c_str());
}

// Payload of an idle port is random, so nothing may depend on it
void Bench::Apply(const Drive& d) {
  auto junk = [&](uint64_t mask) { return static_cast<uint32_t>(junk_() & mask); };
  auto slot_or_junk = [&](const SlotEvent& e) { return e.valid ? e.slot : junk(63); };

  dut_->rst_n = !d.reset;

  dut_->in_rl_valid = d.in_valid;
  dut_->in_rl_slot = d.in_valid ? d.in.slot : junk(63);
  dut_->in_rl_chunk = d.in_valid ? d.in.chunk : junk(kChunkMask);
  dut_->in_rl_mask = d.in_valid ? d.in.mask : junk(0xffffffffu);

  dut_->rd_rl_valid = d.rd_valid;
  dut_->rd_rl_unlock = d.rd_valid ? d.rd.kind == Kind::kReadUnlock : junk(1);
  dut_->rd_rl_class = d.rd_valid ? d.rd.prefetch : junk(1);
  dut_->rd_rl_slot = d.rd_valid ? d.rd.slot : junk(63);
  dut_->rd_rl_chunk = d.rd_valid ? d.rd.chunk : junk(kChunkMask);
  dut_->rd_rl_mask = d.rd_valid ? d.rd.mask : junk(0xffffffffu);
  dut_->rd_rl_lock = d.rd_valid ? d.rd.entry : junk(7);

  dut_->ap_rl_valid = d.ap_valid;
  dut_->ap_rl_unlock = d.ap_valid ? d.ap.kind == Kind::kWindowUnlock : junk(1);
  dut_->ap_rl_gc = d.ap_valid ? d.ap.gc : junk(1);
  dut_->ap_rl_slot = d.ap_valid ? d.ap.slot : junk(63);
  dut_->ap_rl_chunk = d.ap_valid ? d.ap.chunk : junk(kChunkMask);
  dut_->ap_rl_mask = d.ap_valid ? d.ap.mask : junk(0xffffffffu);
  dut_->ap_rl_win = d.ap_valid ? d.ap.entry : junk(7);

  dut_->pt_rl_done_valid = d.events.done.valid;
  dut_->pt_rl_done_slot = slot_or_junk(d.events.done);
  dut_->pt_rl_abort_valid = d.events.abort.valid;
  dut_->pt_rl_abort_slot = slot_or_junk(d.events.abort);
  dut_->cs_rl_seq_valid = d.events.seq.valid;
  dut_->cs_rl_seq_slot = slot_or_junk(d.events.seq);
  dut_->jw_rl_durable_valid = d.events.durable.valid;
  dut_->jw_rl_durable_slot = slot_or_junk(d.events.durable);
  dut_->ap_slot_free_valid = d.events.ap_free.valid;
  dut_->ap_slot_free_slot = slot_or_junk(d.events.ap_free);
  dut_->jw_slot_free_valid = d.events.jw_free.valid;
  dut_->jw_slot_free_slot = slot_or_junk(d.events.jw_free);
}

void Bench::Mismatch(const char* field, uint64_t design, uint64_t expected) {
  ++errors_;
  if (errors_ <= kMaxReports)
    std::printf("  FAIL %s seed %llu cycle %llu: %s is 0x%llx, model 0x%llx\n", test_.c_str(),
                static_cast<unsigned long long>(seed_), static_cast<unsigned long long>(cycle_),
                field, static_cast<unsigned long long>(design),
                static_cast<unsigned long long>(expected));
}

void Bench::Compare(const Outputs& e) {
  auto check = [&](const char* field, uint64_t design, uint64_t expected) {
    ++checks_;
    if (design != expected) Mismatch(field, design, expected);
  };
  check("rl_in_ready", dut_->rl_in_ready, e.in_ready);
  check("rl_rd_ready", dut_->rl_rd_ready, e.rd_ready);
  check("rl_ap_ready", dut_->rl_ap_ready, e.ap_ready);
  check("rl_rd_rsp_valid", dut_->rl_rd_rsp_valid, e.rd_rsp_valid);
  check("rl_rd_rsp_grant", dut_->rl_rd_rsp_grant, e.rd_rsp_grant);
  check("rl_rd_rsp_lock", dut_->rl_rd_rsp_lock, e.rd_rsp_lock);
  check("rl_ap_rsp_valid", dut_->rl_ap_rsp_valid, e.ap_rsp_valid);
  check("rl_ap_rsp_grant", dut_->rl_ap_rsp_grant, e.ap_rsp_grant);
  check("rl_ap_rsp_win", dut_->rl_ap_rsp_win, e.ap_rsp_win);
  check("rl_ap_rsp_stale", dut_->rl_ap_rsp_stale, e.ap_rsp_stale);
  check("rl_ready_vec", dut_->rl_ready_vec, e.ready_vec);
}

Outputs Bench::Tick(const Drive& d) {
  Apply(d);
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  Outputs expected = model_.Peek(d.reset, d.in_valid, d.rd_valid, d.ap_valid);
  Compare(expected);
  model_.Step(d.reset, d.in_valid ? &d.in : nullptr, d.rd_valid ? &d.rd : nullptr,
              d.ap_valid ? &d.ap : nullptr, d.events);

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);
  ++checks_;
  if (context_->gotError() || context_->gotFinish()) {
    ++errors_;
    if (errors_ <= kMaxReports)
      std::printf("  FAIL %s seed %llu cycle %llu: assertion failed\n", test_.c_str(),
                  static_cast<unsigned long long>(seed_), static_cast<unsigned long long>(cycle_));
    context_->gotError(false);
    context_->gotFinish(false);
  }
  ++cycle_;
  return expected;
}

// Start from a released reset so that the first cycle has an edge
void Bench::Reset(int cycles) {
  dut_->rst_n = 1;
  dut_->clk = 1;
  dut_->eval();
  Drive reset;
  reset.reset = true;
  for (int i = 0; i < cycles; ++i) Tick(reset);
}

}  // namespace range_lock
