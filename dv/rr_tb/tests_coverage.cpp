// Directed tests for coverage holes

#include "tests_common.h"

namespace bza {
namespace rr {

namespace {

// CTRL written one byte at a time, so a low strobe keeps ENABLE or the pulses
void test_cov_ctrl_strobe(Env& env) {
  env.knobs.set_fast();
  narrow_cells(env);
  env.set_shift(2, 41, step_level(2));
  env.wait_fl_seen();

  // Give the counters and the history something to clear
  env.write_codeword(address(41, 0), 2, 1);
  uint16_t first = env.request(address(41, 0), 2, 1);
  env.drain();
  expect_case(env, status_is(env, first, kRetryOk), "a job that sets counters and a history entry");
  write_reg(env, reg::kHistAddr, 4 * 2 + 1);
  env.apb_read(reg::kHistData);

  // Pulses in byte 1 with byte 0 not written: ENABLE stays set
  env.check_counters("before the byte 1 write");
  if (env.apb_write(reg::kCtrl, reg::kCtrlClearCounters | reg::kCtrlHistClear, 0x2))
    env.report.fail("a CTRL write of byte 1 alone was refused");
  env.apb_read(reg::kCtrl);
  env.apb_read(reg::kHistData);
  env.check_counters("after the byte 1 write");
  env.write_codeword(address(41, 1), 2, 1);
  uint16_t second = env.request(address(41, 1), 2, 1);
  env.drain();
  expect_case(env, status_is(env, second, kRetryOk), "a request taken after the byte 1 write");

  // ENABLE cleared with the pulses set in a byte that is not written
  env.check_counters("before the byte 0 write");
  if (env.apb_write(reg::kCtrl, reg::kCtrlClearCounters | reg::kCtrlHistClear, 0x1))
    env.report.fail("a CTRL write of byte 0 alone was refused");
  env.apb_read(reg::kCtrl);
  env.apb_read(reg::kHistData);
  env.check_counters("after the byte 0 write");
  env.write_codeword(address(41, 2), 2, 1);
  uint16_t held = env.request(address(41, 2), 2, 1);
  env.step(500);
  expect_case(env, !env.request_done(held) && env.model.requests() == 2, "no request taken while disabled");
  if (env.apb_write(reg::kCtrl, reg::kCtrlEnable, 0x1)) env.report.fail("a CTRL write of ENABLE was refused");
  env.drain();
  expect_case(env, status_is(env, held, kRetryOk) && env.result_of(held).reads == 1,
              "the held request taken after ENABLE, at its history step");
}

// Soft sets streamed without gaps while the loader reads the sets before them
// The loader waits whenever the intake holds its bank, and with the beats of
// seven bursts interleaved at random a wait can see every bank busy. The
// cells are clean enough for one-iteration decodes, so that the decoder
// keeps up with the sets and every load meets a streaming set.
void test_cov_bank_waits(Env& env) {
  env.knobs.flash.beat_gap = 0;
  env.knobs.flash.cmd_backpressure = 0;
  env.knobs.host.dout_backpressure = 0;
  env.knobs.host.res_backpressure = 0;
  env.knobs.cells.mean = 16.0;
  env.knobs.cells.sigma = 4.0;
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 0);

  // Stagger the sets by about the time one takes to stream
  const int jobs = (int)env.plusarg_number("jobs", 16);
  const int rounds = (int)env.plusarg_number("rounds", 4);
  const uint64_t spacing = env.plusarg_number("spacing", 500);
  uint64_t first_due = 0;
  env.knobs.flash.latency = [&](const Command& command) -> int64_t {
    uint64_t due = first_due + spacing * (command.addr & 0xFF);
    return due > env.cycle ? (int64_t)(due - env.cycle) : 1;
  };
  int soft = 0;
  for (int round = 0; round < rounds; round++) {
    first_due = env.cycle + 2500;
    std::vector<uint16_t> hosts;
    for (int k = 0; k < jobs; k++) {
      uint64_t addr = address(42 + round, k);
      env.write_codeword(addr, (uint8_t)k, (uint8_t)(k & 3));
      hosts.push_back(env.request(addr, (uint8_t)k, (uint8_t)(k & 3)));
    }
    env.drain();
    for (uint16_t host : hosts) soft += status_is(env, host, kSoftOk);
  }
  env.knobs.flash.latency = nullptr;
  expect_case(env, soft == jobs * rounds, "every staggered soft set decoded");
}

TestRegistrar cov_ctrl_strobe("rr_cov_ctrl_strobe", test_cov_ctrl_strobe);
TestRegistrar cov_bank_waits("rr_cov_bank_waits", test_cov_bank_waits);

}  // namespace
}  // namespace rr
}  // namespace bza
