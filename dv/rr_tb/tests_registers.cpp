// Register, error log and interrupt tests

#include "Vbza_rr_top.h"
#include "tests_common.h"

namespace bza {
namespace rr {

namespace {

void expect_refused(Env& env, uint16_t addr, uint32_t value, uint8_t strobe, bool refused) {
  bool slverr = env.apb_write(addr, value, strobe);
  if (slverr != refused)
    env.report.fail("write of 0x%08x (strobe 0x%x) to 0x%03x %s", value, strobe, addr,
                    refused ? "was taken, expected a refusal" : "was refused");
  env.apb_read(addr);
}

void check_irq_pin(Env& env) {
  uint32_t status = env.apb_read(reg::kIrqStatus);
  uint32_t enable = env.apb_read(reg::kIrqEnable);
  env.step(2);
  bool expected = (status & enable & 0xF) != 0;
  if ((bool)env.top->irq != expected)
    env.report.fail("irq is %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", env.top->irq, status, enable);
}

void test_registers(Env& env) {
  env.knobs.set_fast();
  env.wait_fl_seen();
  env.step(20);

  // Reset values of every mapped register
  const uint16_t plain[] = {reg::kId,        reg::kCtrl,         reg::kStatus,       reg::kRetrySteps,
                            reg::kRetryMax,  reg::kSoftReads,    reg::kHardMag,      reg::kOffset,
                            reg::kIter,      reg::kHistAddr,     reg::kHistData,     reg::kIrqStatus,
                            reg::kIrqEnable, reg::kErrlogStatus, reg::kErrlogHead0,  reg::kErrlogHead1};
  for (uint16_t addr : plain) env.apb_read(addr);
  env.apb_expect(reg::kErrlogHead0, 0, ~0u, "ERRLOG_HEAD0 of an empty log");
  for (int p = 0; p < kPages; p++) {
    env.apb_read(reg::delta(p));
    env.apb_read(reg::llr_lo(p));
    env.apb_read(reg::llr_hi(p));
    for (int s = 0; s < kSteps; s++) env.apb_read(reg::retry(p, s));
  }
  for (uint16_t addr = reg::kCntRequests; addr <= reg::kCntHistoryHits; addr += 4) env.apb_read(addr);

  // Unmapped, read-only and write-only addresses
  const uint16_t unmapped[] = {0x02C, 0x048, 0x07C, 0x090, 0x09C, 0x0C0, 0x0FC, 0x130, 0x3FC, 0x500, 0xFFC};
  for (uint16_t addr : unmapped) {
    env.apb_read(addr);
    expect_refused(env, addr, 0xFFFFFFFFu, 0xF, true);
  }
  const uint16_t read_only[] = {reg::kId, reg::kStatus, reg::kErrlogStatus, reg::kErrlogHead0, reg::kErrlogHead1,
                                reg::kCntRequests, reg::kCntHistoryHits};
  for (uint16_t addr : read_only) expect_refused(env, addr, 0, 0xF, true);
  env.apb_read(reg::kErrlogPop);

  // Refused values, judged after the byte merge
  expect_refused(env, reg::kRetrySteps, 0, 0xF, true);
  expect_refused(env, reg::kRetrySteps, 17, 0xF, true);
  expect_refused(env, reg::kRetrySteps, 0x1F, 0xF, true);
  expect_refused(env, reg::kRetrySteps, 9, 0xF, false);
  expect_refused(env, reg::kRetrySteps, 0x100, 0x2, false);
  for (uint32_t value : {1u, 2u, 4u, 6u}) expect_refused(env, reg::kSoftReads, value, 0xF, true);
  // The reset rows suit 5 and 7 reads, and the LLR rule refuses 3
  for (uint32_t value : {0u, 5u, 7u}) expect_refused(env, reg::kSoftReads, value, 0xF, false);
  expect_refused(env, reg::kSoftReads, 3, 0xF, true);
  expect_refused(env, reg::kHardMag, 0, 0xF, true);
  expect_refused(env, reg::kHardMag, 0x10, 0xF, true);
  expect_refused(env, reg::kHardMag, 3, 0xF, false);
  expect_refused(env, reg::kIter, 0x1400, 0xF, true);
  expect_refused(env, reg::kIter, 0x000A, 0xF, true);
  expect_refused(env, reg::kIter, 0x0000, 0x2, true);
  expect_refused(env, reg::kIter, 0x0007, 0x1, false);
  expect_refused(env, reg::kIter, 0x1F1F, 0xF, false);
  for (int n = 0; n < 4; n++) {
    expect_refused(env, reg::llr_lo(1), 0x0C0C0C0Cu & ~(0xFFu << (8 * n)) | 0x10u << (8 * n), 0xF, true);
    expect_refused(env, reg::llr_hi(2), 0x1F1F1F1Fu & ~(0xFFu << (8 * n)) | 0x10u << (8 * n),
                   (uint8_t)(0xF & ~(1 << n)), false);
  }
  expect_refused(env, reg::llr_hi(2), 0x111F0110u, 0xE, false);

  // The LLR rule: entry 0 positive and entry SOFT_READS negative
  expect_refused(env, reg::llr_hi(2), 0x14191C1Fu, 0xF, false);
  expect_refused(env, reg::llr_lo(0), 0x01040700u, 0xF, true);
  expect_refused(env, reg::llr_hi(0), 0x01F9FCFFu, 0xF, true);
  expect_refused(env, reg::kSoftReads, 3, 0xF, true);
  expect_refused(env, reg::kSoftReads, 5, 0xF, false);
  expect_refused(env, reg::llr_hi(3), 0x00000100u, 0x2, true);
  expect_refused(env, reg::kSoftReads, 0, 0xF, false);
  expect_refused(env, reg::llr_lo(3), 0xF4F9FC00u, 0xF, false);
  expect_refused(env, reg::kSoftReads, 7, 0xF, true);
  expect_refused(env, reg::llr_lo(3), 0x0104070Cu, 0xF, false);
  expect_refused(env, reg::kSoftReads, 7, 0xF, false);
  expect_refused(env, reg::kRetryMax, 0xFFFFFFFFu, 0xF, false);
  expect_refused(env, reg::kOffset, 0xFFFFFFFEu, 0xF, false);
  expect_refused(env, reg::kHistAddr, 0x1234u, 0x1, false);
  expect_refused(env, reg::delta(3), 0xFFFFFFFFu, 0x5, false);
  expect_refused(env, reg::retry(2, 7), 0x8081FF7Fu, 0xF, false);
  expect_refused(env, reg::retry(3, 15), 0x11223344u, 0x6, false);
  expect_refused(env, reg::kIrqEnable, 0xFFu, 0xF, false);
  expect_refused(env, reg::kCtrl, 0xFFFFFFFEu, 0xF, false);

  // Requests wait while CTRL.ENABLE is clear
  env.knobs.cells.independent = true;
  env.knobs.cells.error_rate = 0.001;
  env.write_codeword(address(40, 0), 5, 0);
  uint16_t held = env.request(address(40, 0), 5, 0);
  env.step(500);
  expect_case(env, env.model.requests() == 0, "no request taken while disabled");
  expect_refused(env, reg::kCtrl, 1, 0xF, false);
  env.drain();
  expect_case(env, env.request_done(held), "the held request taken after ENABLE");

  // An UNCORRECTABLE job without reads raises its interrupt bits
  write_reg(env, reg::kRetryMax, 0);
  write_reg(env, reg::kSoftReads, 0);
  env.write_codeword(address(40, 1), 6, 1);
  uint16_t none = env.request(address(40, 1), 6, 1);
  env.drain();
  expect_case(env, status_is(env, none, kUncorrectable) && env.result_of(none).reads == 0,
              "an UNCORRECTABLE result without a read");
  check_irq_pin(env);
  expect_refused(env, reg::kIrqStatus, reg::kIrqUncorrectable, 0xF, false);
  check_irq_pin(env);
  expect_refused(env, reg::kIrqStatus, 0xF, 0xF, false);
  check_irq_pin(env);

  // Fill the error log past its 16 entries with strays
  for (int k = 0; k < 19; k++) {
    env.send_stray((uint8_t)(k * 5 + 1), 1);
    env.step(40);
  }
  env.step(20);
  env.apb_expect(reg::kErrlogStatus, 16 | 0x100, ~0u, "ERRLOG_STATUS after 19 strays");
  check_irq_pin(env);
  std::vector<ErrlogEntry> logged = env.drain_errlog();
  expect_case(env, logged.size() == 16, "16 entries held of 19");
  env.apb_expect(reg::kErrlogStatus, 0x100, ~0u, "ERRLOG_STATUS after the pops");
  expect_refused(env, reg::kErrlogPop, 2, 0xF, false);
  env.apb_expect(reg::kErrlogStatus, 0, ~0u, "ERRLOG_STATUS after clearing OVERFLOW");

  // Counter and history clears
  env.check_counters("before the clears");
  expect_refused(env, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlClearCounters | reg::kCtrlHistClear, 0x3, false);
  env.check_counters("after CLEAR_COUNTERS");
  env.apb_read(reg::kCtrl);
  write_reg(env, reg::kHistAddr, 0);
  env.apb_read(reg::kHistData);
}

TestRegistrar registers("rr_registers", test_registers);

}  // namespace
}  // namespace rr
}  // namespace bza
