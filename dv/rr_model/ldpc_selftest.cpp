// Reference decoder self-test

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>

#include "ldpc_ref.h"

using namespace bza::rr;

namespace {

int failures = 0;

void fail(const char* what, int index) {
  printf("FAIL %s (codeword %d)\n", what, index);
  failures++;
}

// Layered decoder with full check messages
// It keeps every message instead of the compressed state, so it checks the
// reference decoder's bookkeeping by another route.
DecodeResult edge_decode(const Code& code, const Llrs& channel, int offset, int max_iterations) {
  const int z = code.z;
  std::vector<int> q(channel.begin(), channel.end());
  std::vector<std::vector<std::vector<int>>> r(code.layers.size());
  for (size_t l = 0; l < code.layers.size(); l++) r[l].assign(z, std::vector<int>(code.layers[l].size(), 0));
  auto sat = [](int x) { return std::max(-127, std::min(127, x)); };
  DecodeResult result;
  for (int iteration = 1; iteration <= max_iterations; iteration++) {
    int weight = 0;
    bool flipped = false;
    for (size_t l = 0; l < code.layers.size(); l++) {
      const auto& entries = code.layers[l];
      size_t count = entries.size();
      for (int i = 0; i < z; i++) {
        std::vector<int> t(count), where(count);
        int parity = 0;
        for (size_t e = 0; e < count; e++) {
          where[e] = entries[e].column * z + (i + entries[e].shift) % z;
          parity ^= q[where[e]] < 0;
          t[e] = sat(q[where[e]] - r[l][i][e]);
        }
        weight += parity;
        for (size_t e = 0; e < count; e++) {
          int smallest = 15;
          int negative = 0;
          for (size_t other = 0; other < count; other++) {
            if (other == e) continue;
            smallest = std::min(smallest, std::min(std::abs(t[other]), 15));
            negative ^= t[other] < 0;
          }
          int mag = std::max(smallest - offset, 0);
          r[l][i][e] = negative ? -mag : mag;
          int updated = sat(t[e] + r[l][i][e]);
          if ((updated < 0) != (q[where[e]] < 0)) flipped = true;
          q[where[e]] = updated;
        }
      }
    }
    result.iterations = iteration;
    result.syndrome_weight = weight;
    if (weight == 0 && !flipped) {
      result.success = true;
      break;
    }
  }
  result.bits.resize(q.size());
  for (size_t j = 0; j < q.size(); j++) result.bits[j] = q[j] < 0;
  return result;
}

Bits random_info(std::mt19937_64& rng, const Code& code) {
  Bits info(code.user_bits());
  for (auto& bit : info) bit = rng() & 1;
  return info;
}

bool same_result(const DecodeResult& a, const DecodeResult& b) {
  return a.success == b.success && a.iterations == b.iterations && a.syndrome_weight == b.syndrome_weight &&
         a.bits == b.bits;
}

}  // namespace

int main(int argc, char** argv) {
  int codewords = 300;
  bool structured = false;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+codewords=", 11)) codewords = atoi(argv[i] + 11);
    if (!strcmp(argv[i], "+structured")) structured = true;
  }

  // Check the generated table
  // A structured random code stands in with +structured, which checks the
  // decoder and encoder alone and never passes the run.
  Code stand_in = structured_code(7);
  const Code& code = structured ? stand_in : block_code();
  std::string problem = structured ? "" : check_structure(code);
  printf("code: %d layers, %d columns, %d entries\n", (int)code.layers.size(), code.columns, code.entries());
  if (!problem.empty()) fail(problem.c_str(), -1);
  if (code.entries() != 417) fail("the code does not have 417 entries", -1);

  // Encode and decode without noise
  std::mt19937_64 rng(0x5EED0001);
  for (int n = 0; n < 20; n++) {
    Bits info = random_info(rng, code);
    Bits word = encode(code, info);
    if (word.empty()) {
      fail("encoding left a parity equation unsatisfied", n);
      continue;
    }
    if (!std::equal(info.begin(), info.end(), word.begin())) fail("encoding changed the information bits", n);
    Llrs channel = hard_llrs(word, 8);
    DecodeResult result = decode(code, channel, 1, 10);
    if (!result.success || result.iterations != 1 || result.syndrome_weight != 0 || result.bits != word)
      fail("a clean codeword did not decode in one iteration", n);
    if (corrected_bits(code, result.bits, channel) != 0) fail("a clean codeword reported corrected bits", n);
  }
  printf("clean codewords: 20 encoded and decoded in one iteration\n");

  // Decode noisy words, cross-checked against the per-edge decoder
  int hard_failed = 0, soft_failed = 0, miscorrected = 0, cross = 0;
  std::bernoulli_distribution flip(0.004);
  std::normal_distribution<double> noise(0.0, 1.0);
  const LlrRow row = {12, 7, 4, 1, -1, -4, -7, -12};
  const double levels[7] = {0, 4, -4, 8, -8, 12, -12};
  const double mean = 16.0, sigma = mean / 2.457;
  for (int n = 0; n < codewords; n++) {
    Bits word = encode(code, random_info(rng, code));

    // Hard read with independent errors
    Bits sensed = word;
    for (auto& bit : sensed) bit ^= flip(rng);
    Llrs channel = hard_llrs(sensed, 8);
    DecodeResult hard = decode(code, channel, 1, 10);
    if (n < 40) {
      cross++;
      if (!same_result(hard, edge_decode(code, channel, 1, 10))) fail("hard decode differs from the per-edge decoder", n);
    }
    if (hard.success && syndrome_weight(code, hard.bits) != 0) fail("a success left an unsatisfied check", n);
    if (hard.success && hard.bits != word) miscorrected++;
    if (!hard.success) hard_failed++;

    // Soft set on the Gaussian cell model
    std::vector<uint8_t> counts(word.size());
    for (size_t j = 0; j < word.size(); j++) {
      double vt = (word[j] ? -mean : mean) + sigma * noise(rng);
      for (double level : levels) counts[j] += vt < level;
    }
    Llrs soft = soft_llrs(counts, row);
    DecodeResult decoded = decode(code, soft, 1, 20);
    if (n < 10) {
      cross++;
      if (!same_result(decoded, edge_decode(code, soft, 1, 20))) fail("soft decode differs from the per-edge decoder", n);
    }
    if (decoded.success && syndrome_weight(code, decoded.bits) != 0) fail("a soft success left an unsatisfied check", n);
    if (decoded.success && decoded.bits != word) miscorrected++;
    if (!decoded.success) soft_failed++;
  }
  printf("noisy codewords: %d, cross-checked decodes: %d\n", codewords, cross);
  printf("hard, 0.4%% independent errors, 10 iterations: %d uncorrected (%.2f%%)\n", hard_failed,
         100.0 * hard_failed / codewords);
  printf("soft, 7 reads at 0.7%% center error rate, 20 iterations: %d uncorrected (%.2f%%)\n", soft_failed,
         100.0 * soft_failed / codewords);
  if (miscorrected) printf("DATA CORRUPTION %d successes with data that differ from what was written\n", miscorrected);

  // Check the iteration limit and a decode that fails
  {
    Bits word = encode(code, random_info(rng, code));
    Bits sensed = word;
    std::bernoulli_distribution heavy(0.05);
    for (auto& bit : sensed) bit ^= heavy(rng);
    DecodeResult result = decode(code, hard_llrs(sensed, 8), 1, 3);
    if (result.success || result.iterations != 3 || result.syndrome_weight == 0)
      fail("a word with 5% errors did not fail at the iteration limit", -1);
  }

  if (structured) fail("a stand-in code was used", -1);
  printf("%s\n", failures ? "RESULT FAIL" : "RESULT PASS");
  printf("%d passed, %d failed\n", failures ? 0 : 1, failures ? 1 : 0);
  return failures ? 1 : 0;
}
