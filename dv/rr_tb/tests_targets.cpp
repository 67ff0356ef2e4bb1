// Performance and correction targets

#include <algorithm>
#include <cstdio>

#include "tests_common.h"

namespace bza {
namespace rr {

namespace {

// Quiet ports: no backpressure, no gaps, outputs always ready, and the
// shortest read latency of the specification's range
void quiet_ports(Env& env) {
  env.knobs.set_backpressure(0.0);
  env.knobs.flash.latency_min = env.knobs.flash.latency_max = 2000;
}

// The specification's 25% backpressure on the data and result outputs
void output_backpressure(Env& env) {
  env.knobs.host.dout_backpressure = 0.25;
  env.knobs.host.res_backpressure = 0.25;
}

// Cycle of the last beat of the only burst of an address
uint64_t last_beat_of(Env& env, uint64_t addr) {
  uint64_t last = 0;
  for (const auto& item : env.commands)
    if (item.second.addr == addr && env.last_beat_cycle.count(item.second.tag))
      last = std::max(last, env.last_beat_cycle[item.second.tag]);
  return last;
}

uint64_t result_cycle(Env& env, uint16_t host) {
  for (const auto& item : env.results)
    if (item.second.host_tag == host) return item.first;
  return 0;
}

// One hard decode alone: its last beat, verdict and outputs
struct Single {
  uint64_t last_beat = 0;
  uint64_t verdict = 0;
  uint64_t result = 0;
  uint64_t last_data = 0;
  int iterations = 0;
  bool success = false;
};

Single single_decode(Env& env, uint64_t addr, double error_rate, uint8_t flags) {
  Single single;
  env.knobs.cells.independent = true;
  env.knobs.cells.error_rate = error_rate;
  env.write_codeword(addr, 2, 0);
  size_t ends = env.timeline().decode_ends.size();
  size_t decodes = env.decodes.size();
  env.watch_decodes(true);
  uint16_t host = env.request(addr, 2, 0, flags);
  env.run_until([&] { return env.request_done(host); }, 200000, "the single decode");
  env.step(20);
  env.watch_decodes(false);
  env.drain();
  if (env.timeline().decode_ends.size() != ends + 1 || env.decodes.size() != decodes + 1) {
    env.report.fail("expected one decode, saw %zu ends and the model %zu decodes",
                    env.timeline().decode_ends.size() - ends, env.decodes.size() - decodes);
    return single;
  }
  single.last_beat = last_beat_of(env, addr);
  single.verdict = env.timeline().decode_ends.back();
  single.result = result_cycle(env, host);
  single.last_data = env.last_data_cycle.count(host) ? env.last_data_cycle[host] : 0;
  single.iterations = env.decodes.back().iterations;
  single.success = env.decodes.back().success;
  return single;
}

// Iteration cycles, verdict and output latency, decode gap, single-burst intake
void test_targets(Env& env) {
  quiet_ports(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 1);

  // Iteration cycles from decodes that run to 1 and to 31 iterations
  write_reg(env, reg::kIter, 1 | 20 << 8);
  Single one = single_decode(env, address(20, 0), 0.05, kFlagNoSoft);
  write_reg(env, reg::kIter, 31 | 20 << 8);
  Single many = single_decode(env, address(20, 1), 0.05, kFlagNoSoft);
  expect_case(env, one.iterations == 1 && many.iterations == 31, "decodes of 1 and 31 iterations");
  double iteration = (double)((many.verdict - many.last_beat) - (one.verdict - one.last_beat)) / 30.0;
  print_figure(env, "iteration over the code", iteration, "cycles", "<= 480", iteration <= 480);

  // Verdict and output latency of corrected hard reads
  write_reg(env, reg::kIter, 10 | 20 << 8);
  double worst_margin = -1e9, worst_verdict = 0, worst_bound = 0, worst_output = 0;
  for (int k = 0; k < 4; k++) {
    Single s = single_decode(env, address(20, 2 + k), 0.002 + 0.001 * k, kFlagNoSoft);
    if (!s.success) continue;
    double verdict = (double)(s.verdict - s.last_beat);
    double bound = 200.0 + 480.0 * s.iterations;
    if (verdict - bound > worst_margin) {
      worst_margin = verdict - bound;
      worst_verdict = verdict;
      worst_bound = bound;
    }
    double output = (double)std::max(s.result, s.last_data) - (double)s.verdict;
    worst_output = std::max(worst_output, output);
    printf("hard decode of %d iterations: verdict %.0f cycles after the last beat (bound %.0f), outputs done %.0f "
           "cycles after it\n",
           s.iterations, verdict, bound, output);
  }
  char bound_text[40];
  snprintf(bound_text, sizeof bound_text, "<= %.0f (200 + 480 I)", worst_bound);
  print_figure(env, "verdict after the last beat", worst_verdict, "cycles", bound_text, worst_margin <= 0);
  print_figure(env, "last data beat and result", worst_output, "cycles", "<= 100 after verdict", worst_output <= 100);

  // Intake of one burst
  env.knobs.cells.error_rate = 0.002;
  uint64_t stalls = env.rd_stall_cycles;
  uint64_t addr = address(20, 10);
  env.write_codeword(addr, 2, 1);
  env.request(addr, 2, 1, kFlagNoSoft);
  env.drain();
  double stalled = (double)(env.rd_stall_cycles - stalls);
  double rate = 72.0 / (72.0 + stalled);
  print_figure(env, "intake of one burst", rate, "beats/cyc", ">= 1.0", rate >= 1.0);

  // Gap between queued decodes, half of them successes whose data leave
  // against backpressure
  write_reg(env, reg::kIter, 10 | 20 << 8);
  env.knobs.cells.independent = false;
  output_backpressure(env);
  size_t first = env.timeline().decode_ends.size();
  size_t first_decode = env.decodes.size();
  env.watch_decodes(true);
  for (int k = 0; k < 8; k++) {
    env.knobs.cells.mean = 10.0;
    env.knobs.cells.sigma = k % 2 ? 12.0 : 4.0;
    env.set_shift((uint8_t)k, 21, step_level(1));
    env.write_codeword(address(21, k), (uint8_t)k, 0);
    env.request(address(21, k), (uint8_t)k, 0, kFlagNoSoft);
  }
  env.run_until([&] { return env.all_answered(); }, 400000, "the queued decodes");
  env.step(20);
  env.watch_decodes(false);
  env.drain();
  const auto& ends = env.timeline().decode_ends;
  double worst_gap = 0;
  uint64_t inputs_done = 0;
  for (size_t d = first_decode; d < env.decodes.size(); d++) inputs_done = std::max(inputs_done, env.decodes[d].input_cycle);
  int measured = 0, successes = 0;
  for (size_t d = first_decode; d < env.decodes.size(); d++) successes += env.decodes[d].success;
  for (size_t e = first + 1; e < ends.size() && first_decode + (e - first) < env.decodes.size(); e++) {
    if (ends[e - 1] < inputs_done) continue;  // the next input may not have been in yet
    int iterations = env.decodes[first_decode + (e - first)].iterations;
    double gap = (double)(ends[e] - ends[e - 1]) - iterations * iteration;
    worst_gap = std::max(worst_gap, gap);
    measured++;
  }
  printf("decode ends: %zu, successes %d, gaps measured: %d\n", ends.size() - first, successes, measured);
  expect_case(env, measured >= 3 && successes >= 2, "at least three queued decodes with successes among them");
  print_figure(env, "idle cycles between queued decodes", worst_gap, "cycles", "<= 64", worst_gap <= 64);

  // Job bound with the decoder and outputs to itself, first beats within L
  // cycles and the soft set interleaved beat by beat
  quiet_ports(env);
  const int latency = 2000;
  env.knobs.flash.latency_min = env.knobs.flash.latency_max = latency - 10;
  // Errors enough that every decode, soft included, runs to its limit
  env.knobs.cells.independent = true;
  env.knobs.cells.error_rate = 0.2;
  struct Bound {
    int retry_max, hard_iter, soft_iter;
  } bounds[] = {{0, 10, 1}, {0, 10, 20}, {2, 10, 20}};
  int k = 0;
  for (const Bound& b : bounds) {
    write_reg(env, reg::kIter, (uint32_t)(b.hard_iter | b.soft_iter << 8));
    write_reg(env, reg::kRetryMax, (uint32_t)b.retry_max);
    uint64_t addr = address(24, k++);
    env.write_codeword(addr, 5, 0);
    uint16_t host = env.request(addr, 5, 0);
    env.drain();
    double elapsed = (double)(result_cycle(env, host) - env.request_cycle[host]);
    double bound = b.retry_max * (latency + 16 + 200 + 480.0 * b.hard_iter) + latency + 16 + 165 * 7 + 200 +
                   480.0 * b.soft_iter + 100;
    char name[64], bound_text[40];
    snprintf(name, sizeof name, "job end, RETRY_MAX %d, SOFT_ITER %d", b.retry_max, b.soft_iter);
    snprintf(bound_text, sizeof bound_text, "<= %.0f (job bound)", bound);
    print_figure(env, name, elapsed, "cycles", bound_text, elapsed <= bound);
  }
  write_reg(env, reg::kIter, 10 | 20 << 8);
  write_reg(env, reg::kRetryMax, 15);
}

// Soft bursts back to back with a hard verdict and a queued decode waiting
void test_target_intake(Env& env) {
  quiet_ports(env);
  env.wait_fl_seen();
  write_reg(env, reg::kRetryMax, 1);

  // Iteration cycles of this build, from lone decodes of 1 and 4 iterations
  write_reg(env, reg::kIter, 1 | 20 << 8);
  Single one = single_decode(env, address(23, 0), 0.05, kFlagNoSoft);
  write_reg(env, reg::kIter, 4 | 20 << 8);
  Single four = single_decode(env, address(23, 1), 0.05, kFlagNoSoft);
  double iteration = (double)((four.verdict - four.last_beat) - (one.verdict - one.last_beat)) / 3.0;
  size_t first_end = env.timeline().decode_ends.size();
  size_t first_decode = env.decodes.size();
  uint64_t results_before = env.model.results();

  env.knobs.cells.independent = true;
  env.knobs.cells.error_rate = 0.05;
  output_backpressure(env);
  write_reg(env, reg::kIter, 3 | 20 << 8);

  uint64_t start = env.cycle + 4000;
  uint64_t hard_a = address(22, 0), hard_c = address(22, 1), soft_b = address(22, 2);
  env.knobs.flash.latency = [&](const Command& command) -> int64_t {
    uint64_t due = command.addr == hard_a ? start - 200 : command.addr == hard_c ? start - 120 : start;
    return due > env.cycle ? (int64_t)(due - env.cycle) : 0;
  };
  env.write_codeword(hard_a, 1, 0);
  env.write_codeword(hard_c, 2, 0);
  env.write_codeword(soft_b, 3, 0);
  env.request(hard_a, 1, 0, kFlagNoSoft);
  env.request(hard_c, 2, 0, kFlagNoSoft);
  env.run_until([&] { return env.model.requests() >= 2; }, 10000, "the hard requests");
  write_reg(env, reg::kRetryMax, 0);
  env.request(soft_b, 3, 0);

  // Record the read port cycle by cycle through the soft bursts
  std::vector<uint8_t> offered, taken;
  uint64_t beats = env.rd_beats, stalls = env.rd_stall_cycles;
  env.watch_decodes(true);
  env.on_cycle = [&] {
    if (env.cycle < start) return;
    uint64_t now_beats = env.rd_beats, now_stalls = env.rd_stall_cycles;
    taken.push_back(now_beats != beats);
    offered.push_back(now_beats != beats || now_stalls != stalls);
    beats = now_beats;
    stalls = now_stalls;
  };
  env.run_until([&] { return env.model.results() >= results_before + 3; }, 400000, "the three jobs");
  env.on_cycle = nullptr;
  env.watch_decodes(false);
  env.drain();
  env.knobs.flash.latency = nullptr;

  // Fewest beats in any 16 cycles with a beat offered in every one
  int worst = 16, windows = 0, total = 0, span = 0;
  for (size_t i = 0; i + 16 <= offered.size(); i++) {
    bool busy = true;
    int count = 0;
    for (size_t k = i; k < i + 16; k++) {
      busy = busy && offered[k];
      count += taken[k];
    }
    if (!busy) continue;
    windows++;
    worst = std::min(worst, count);
  }
  for (size_t i = 0; i < offered.size(); i++)
    if (offered[i]) total += taken[i], span++;
  printf("soft intake: %d beats in %d offered cycles, %d full windows\n", total, span, windows);
  expect_case(env, windows > 100, "soft bursts offered back to back");
  print_figure(env, "intake under interleaving", worst, "beats/16", ">= 7", worst >= 7);
  print_figure(env, "mean intake under interleaving", span ? (double)total / span * 16.0 : 0, "beats/16", ">= 7",
               span && (double)total / span * 16.0 >= 7);

  // Verdict of the first hard read and the gap before the queued one
  const auto& ends = env.timeline().decode_ends;
  if (ends.size() >= first_end + 2 && env.decodes.size() >= first_decode + 2) {
    uint64_t a_last = last_beat_of(env, hard_a);
    double verdict = (double)(ends[first_end] - a_last);
    double bound = 200.0 + 480.0 * env.decodes[first_decode].iterations;
    char bound_text[40];
    snprintf(bound_text, sizeof bound_text, "<= %.0f (200 + 480 I)", bound);
    print_figure(env, "hard verdict during soft intake", verdict, "cycles", bound_text, verdict <= bound);
    double gap = (double)(ends[first_end + 1] - ends[first_end]) - env.decodes[first_decode + 1].iterations * iteration;
    print_figure(env, "idle before the queued decode", gap, "cycles", "<= 64", gap <= 64);
  } else {
    env.report.fail("expected two hard decodes, saw %zu ends", ends.size() - first_end);
  }
}

// Correction rates over many codewords
void rate_run(Env& env, bool soft) {
  const int codewords = (int)env.plusarg_number("codewords", 200);
  env.knobs.set_backpressure(0.25);
  env.knobs.flash.latency_min = 200;
  env.knobs.flash.latency_max = 2000;
  env.watchdog_limit = 400000;
  env.wait_fl_seen();
  uint8_t flags = 0;
  if (soft) {
    // The target's noise level is that of the two-state model, without outer states
    soft_target_cells(env);
    env.knobs.cells.outer = env.knobs.cells.mean;
    write_reg(env, reg::kRetryMax, 0);
  } else {
    env.knobs.cells.independent = true;
    env.knobs.cells.error_rate = 0.004;
    write_reg(env, reg::kRetryMax, 1);
    flags = kFlagNoSoft;
  }
  std::vector<std::pair<uint64_t, uint16_t>> open;
  int issued = 0, uncorrected = 0, done = 0, bad = 0;
  while ((done < codewords) && env.ok()) {
    while (issued < codewords && (int)open.size() < 20) {
      uint64_t addr = address(30, (uint32_t)issued);
      uint8_t die = (uint8_t)(issued % 64);
      env.write_codeword(addr, die, (uint8_t)(issued & 3));
      open.push_back({addr, env.request(addr, die, (uint8_t)(issued & 3), flags)});
      issued++;
    }
    env.step(200);
    for (auto it = open.begin(); it != open.end();) {
      if (!env.request_done(it->second)) {
        ++it;
        continue;
      }
      uint8_t status = env.result_of(it->second).status;
      uncorrected += status == kUncorrectable;
      bad += status == kReadFail;
      done++;
      it = open.erase(it);
    }
    if (done && done % 500 == 0) printf("%d codewords decoded, %d uncorrected\n", done, uncorrected);
  }
  env.drain();

  // Check the noise level the run had
  // The hard run flips bits independently, and the soft run's center read is
  // the one at the default level, since RETRY_MAX 0 puts the best step at 0.
  const Env::SenseCount& sensed = env.sense_counts[soft ? 0 : Env::kIndependentLevel];
  double raw = sensed.bits ? 100.0 * (double)sensed.errors / (double)sensed.bits : 0.0;
  double raw_target = soft ? 0.7 : 0.4;
  printf("%s raw bit error rate: %.3f%% over %llu bits\n", soft ? "center read" : "hard read", raw,
         (unsigned long long)sensed.bits);
  print_figure(env, soft ? "center read raw bit error rate" : "hard read raw bit error rate", raw, "percent",
               soft ? "0.63 to 0.77" : "0.36 to 0.44",
               sensed.bits > 0 && raw >= 0.9 * raw_target && raw <= 1.1 * raw_target);
  double percent = 100.0 * uncorrected / std::max(codewords, 1);
  printf("%s correction: %d codewords, %d uncorrected, %d read failures\n", soft ? "soft" : "hard", codewords,
         uncorrected, bad);
  // The target is judged over at least 2,000 codewords; a shorter run only
  // guards against a gross failure
  bool full = codewords >= 2000;
  print_figure(env, soft ? "soft uncorrected codewords" : "hard uncorrected codewords", percent, "percent",
               full ? "<= 1 (2,000 or more)" : "<= 5 (short run)", percent <= (full ? 1.0 : 5.0));
}

void test_rate_hard(Env& env) { rate_run(env, false); }
void test_rate_soft(Env& env) { rate_run(env, true); }

TestRegistrar targets("rr_targets", test_targets);
TestRegistrar target_intake("rr_target_intake", test_target_intake);
TestRegistrar rate_hard("rr_rate_hard", test_rate_hard);
TestRegistrar rate_soft("rr_rate_soft", test_rate_soft);

}  // namespace
}  // namespace rr
}  // namespace bza
