// Job-flow model self-test

#include <cstdio>
#include <functional>
#include <random>

#include "rr_ref_model.h"

using namespace bza;
using namespace bza::rr;

namespace {

int failures = 0;

struct Script {
  Reporter report;
  RefModel model{report};
  uint64_t cycle = 100;
  Bits word;
  std::mt19937_64 rng{11};

  Script() {
    report.test = "model_selftest";
    report.max_errors = 2;
    model.reset(0);
    model.fl_idle(true, 1);
    Bits info(kUserBits);
    for (auto& bit : info) bit = rng() & 1;
    word = encode(block_code(), info);
    model.written = [this](uint64_t) { return &word; };
  }

  void burst(uint8_t tag, const Bits& sensed, int beats = kBeats, bool fail = false) {
    std::vector<Beat> data = beats_of(sensed, 0, kBeats);
    for (int b = 0; b < beats; b++) model.beat_taken(tag, data[b % kBeats], b == beats - 1, fail, ++cycle);
  }

  Bits noisy(double rate) {
    Bits sensed = word;
    std::bernoulli_distribution flip(rate);
    for (auto& bit : sensed) bit ^= flip(rng);
    return sensed;
  }

  void data(uint16_t host, const Bits& bits) {
    std::vector<Beat> beats = beats_of(bits, 0, kUserBeats);
    for (int b = 0; b < kUserBeats; b++) model.data_taken(host, beats[b], b == kUserBeats - 1, ++cycle);
  }
};

// Run a scenario and check whether the model reported a fault
void expect(const char* name, bool fault_planted, const std::function<void(Script&)>& scenario) {
  Script script;
  scenario(script);
  bool reported = script.report.errors > 0;
  bool ok = reported == fault_planted;
  printf("%s %s: %d model reports\n", ok ? "ok  " : "FAIL", name, script.report.errors);
  if (!ok) failures++;
}

Command hard_command(int job, int step, uint64_t addr = 0x1000) {
  return Command{(uint8_t)(job << 3), addr, 0, Registers::retry_reset(step)};
}

uint32_t shifted(uint32_t base, int shift) {
  uint32_t out = 0;
  for (int k = 0; k < 4; k++) out |= (uint32_t)(uint8_t)(int8_t)((int8_t)(base >> (8 * k)) + shift) << (8 * k);
  return out;
}

// A hard success at the first step
void clean_success(Script& s, const Result& reported, bool corrupt_data, int step) {
  s.model.request_taken(Request{0x42, 0x1000, 3, 0, 0}, ++s.cycle);
  s.model.command_taken(hard_command(5, step), ++s.cycle);
  s.burst(5 << 3, s.word);
  Bits out = s.word;
  if (corrupt_data) out[700] ^= 1;
  s.data(0x42, out);
  s.model.result_taken(reported, ++s.cycle);
}

// Two failing hard reads, then a soft set of clean reads
void walk_to_soft(Script& s, int wrong_soft_index, int soft_shift_error, uint8_t reported_step) {
  s.model.apb_write(reg::kRetryMax, 2, 0xF, false, ++s.cycle);
  s.model.request_taken(Request{0x77, 0x1000, 9, 0, 0}, ++s.cycle);
  s.model.command_taken(hard_command(2, 1), ++s.cycle);
  s.burst(2 << 3, s.noisy(0.06));
  s.model.command_taken(hard_command(2, 2), ++s.cycle);
  s.burst(2 << 3, s.noisy(0.025));
  const int shifts[7] = {0, 4, -4, 8, -8, 12, -12};
  for (int r = 0; r < 7; r++) {
    int index = r == wrong_soft_index ? (r + 1) % 7 : r;
    s.model.command_taken(Command{(uint8_t)(2 << 3 | index), 0x1000, 0,
                                  shifted(Registers::retry_reset(2), shifts[r] + (r == 3 ? soft_shift_error : 0))},
                          ++s.cycle);
  }
  for (int r = 6; r >= 0; r--) s.burst((uint8_t)(2 << 3 | r), s.word);
  s.data(0x77, s.word);
  s.model.result_taken(Result{0x77, kSoftOk, 9, reported_step, 1, 0}, ++s.cycle);
}

}  // namespace

int main() {
  expect("hard success", false, [](Script& s) { clean_success(s, Result{0x42, kRetryOk, 1, 1, 1, 0}, false, 1); });
  expect("wrong result status", true, [](Script& s) { clean_success(s, Result{0x42, kSoftOk, 1, 1, 1, 0}, false, 1); });
  expect("wrong iteration count", true, [](Script& s) { clean_success(s, Result{0x42, kRetryOk, 1, 1, 2, 0}, false, 1); });
  expect("corrupted data", true, [](Script& s) { clean_success(s, Result{0x42, kRetryOk, 1, 1, 1, 0}, true, 1); });
  expect("wrong first step", true, [](Script& s) { clean_success(s, Result{0x42, kRetryOk, 1, 2, 1, 0}, false, 2); });

  // The best step of the walk is the one with the lower syndrome weight, step 2
  expect("soft set", false, [](Script& s) { walk_to_soft(s, -1, 0, 2); });
  expect("soft read index out of order", true, [](Script& s) { walk_to_soft(s, 3, 0, 2); });
  expect("soft offsets off by one", true, [](Script& s) { walk_to_soft(s, -1, 1, 2); });
  expect("wrong final step", true, [](Script& s) { walk_to_soft(s, -1, 0, 1); });

  // A failed read ends the job READ_FAIL and logs it when the result is taken
  expect("read failure", false, [](Script& s) {
    s.model.request_taken(Request{0x10, 0x1000, 1, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(0, 1), ++s.cycle);
    s.burst(0, s.word, 1, true);
    s.model.result_taken(Result{0x10, kReadFail, 1, 0, 0, 0}, ++s.cycle);
    s.cycle += 20;
    s.model.errlog_popped(ErrlogEntry{kErrReadFail, 0x10u << 16 | 0}, s.cycle);
    s.model.check_end(s.cycle + 20);
  });
  expect("read failure never logged", true, [](Script& s) {
    s.model.request_taken(Request{0x10, 0x1000, 1, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(0, 1), ++s.cycle);
    s.burst(0, s.word, 1, true);
    s.model.result_taken(Result{0x10, kReadFail, 1, 0, 0, 0}, ++s.cycle);
    s.model.check_end(s.cycle + 20);
  });
  expect("short burst", false, [](Script& s) {
    s.model.request_taken(Request{0x11, 0x1000, 1, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(4, 1), ++s.cycle);
    s.burst(4 << 3, s.word, 30);
    s.model.result_taken(Result{0x11, kReadFail, 1, 0, 0, 0}, ++s.cycle);
    s.model.errlog_popped(ErrlogEntry{kErrLength, 4u << 3 | 30u << 8}, s.cycle + 10);
    s.model.errlog_popped(ErrlogEntry{kErrReadFail, 0x11u << 16 | 4}, s.cycle + 12);
    s.model.check_end(s.cycle + 40);
  });
  // A request between a success and its result may see either history value
  auto history_race = [](Script& s, int first_step) {
    s.model.request_taken(Request{0x20, 0x1000, 7, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(1, 1), ++s.cycle);
    s.burst(1 << 3, s.noisy(0.06));
    s.model.command_taken(hard_command(1, 2), ++s.cycle);
    s.burst(1 << 3, s.word);
    s.model.request_taken(Request{0x21, 0x2000, 7, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(3, first_step, 0x2000), ++s.cycle);
    s.data(0x20, s.word);
    s.model.result_taken(Result{0x20, kRetryOk, 2, 2, 1, 0}, ++s.cycle);
  };
  expect("history update seen before the result", false, [&](Script& s) { history_race(s, 2); });
  expect("history update not yet seen", false, [&](Script& s) { history_race(s, 1); });
  expect("history step that no entry held", true, [&](Script& s) { history_race(s, 3); });

  // Results leave in the order in which the jobs' failed reads ended them
  auto two_failures = [](Script& s, bool swapped) {
    s.model.request_taken(Request{0x30, 0x1000, 1, 0, 0}, ++s.cycle);
    s.model.request_taken(Request{0x31, 0x2000, 2, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(0, 1, 0x1000), ++s.cycle);
    s.model.command_taken(hard_command(1, 1, 0x2000), ++s.cycle);
    s.burst(0, s.word, 1, true);
    s.burst(1 << 3, s.word, 1, true);
    s.model.result_taken(Result{(uint16_t)(swapped ? 0x31 : 0x30), kReadFail, 1, 0, 0, 0}, ++s.cycle);
    s.model.result_taken(Result{(uint16_t)(swapped ? 0x30 : 0x31), kReadFail, 1, 0, 0, 0}, ++s.cycle);
  };
  expect("results in end order", false, [&](Script& s) { two_failures(s, false); });
  expect("results out of end order", true, [&](Script& s) { two_failures(s, true); });

  // A firmware write of HIST_DATA after a success's last beat may land
  // before or after its update; one before the last beat always loses
  auto history_write = [](Script& s, bool before_last_beat, uint32_t read_back) {
    s.model.apb_write(reg::kHistAddr, 12, 0xF, false, ++s.cycle);
    s.model.request_taken(Request{0x42, 0x1000, 3, 0, 0}, ++s.cycle);
    s.model.command_taken(hard_command(5, 1), ++s.cycle);
    if (before_last_beat) s.model.apb_write(reg::kHistData, 9, 0xF, false, ++s.cycle);
    s.burst(5 << 3, s.word);
    if (!before_last_beat) s.model.apb_write(reg::kHistData, 9, 0xF, false, ++s.cycle);
    s.data(0x42, s.word);
    s.model.result_taken(Result{0x42, kRetryOk, 1, 1, 1, 0}, ++s.cycle);
    s.cycle += 5;
    s.model.apb_read(reg::kHistData, read_back, false, ++s.cycle);
  };
  expect("firmware write after the update", false, [&](Script& s) { history_write(s, false, 9); });
  expect("firmware write before the update", false, [&](Script& s) { history_write(s, false, 1); });
  expect("raced entry holding neither value", true, [&](Script& s) { history_write(s, false, 4); });
  expect("firmware write before the last beat kept", true, [&](Script& s) { history_write(s, true, 9); });

  expect("stray logged", false, [](Script& s) {
    s.model.beat_taken(0x33, Beat(), true, false, ++s.cycle);
    s.model.errlog_popped(ErrlogEntry{kErrStray, 0x33}, s.cycle + 10);
    s.model.check_end(s.cycle + 40);
  });
  expect("stray before fl_idle logged", true, [](Script& s) {
    s.model.reset(s.cycle);
    s.model.beat_taken(0x33, Beat(), true, false, ++s.cycle);
    s.model.errlog_popped(ErrlogEntry{kErrStray, 0x33}, s.cycle + 10);
  });
  expect("request before fl_idle", true, [](Script& s) {
    s.model.reset(s.cycle);
    s.model.request_taken(Request{0x10, 0x1000, 1, 0, 0}, ++s.cycle);
  });
  expect("refused RETRY_STEPS write", false, [](Script& s) {
    s.model.apb_write(reg::kRetrySteps, 17, 0xF, true, ++s.cycle);
    s.model.apb_read(reg::kRetrySteps, 16, false, ++s.cycle);
  });
  expect("RETRY_STEPS write taken wrongly", true, [](Script& s) {
    s.model.apb_write(reg::kRetrySteps, 17, 0xF, false, ++s.cycle);
  });

  printf("%s\n%d passed, %d failed\n", failures ? "RESULT FAIL" : "RESULT PASS", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
