// LDPC reference decoder and encoder

#include "ldpc_ref.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <random>
#include <set>

#if __has_include("rr_code_table.h")
#include "rr_code_table.h"
#define BZA_RR_HAVE_CODE_TABLE 1
#endif

namespace bza {
namespace rr {

int Code::entries() const {
  int total = 0;
  for (const auto& layer : layers) total += (int)layer.size();
  return total;
}

// Generated table

const Code& block_code() {
  static Code code;
  static bool built = false;
  if (!built) {
#ifdef BZA_RR_HAVE_CODE_TABLE
    code.z = RR_CODE_Z;
    code.columns = RR_CODE_COLS;
    code.info_columns = RR_CODE_INFO_COLS;
    code.layers.assign(RR_CODE_LAYERS, {});
    for (const rr_code_entry& row : rr_code_table)
      code.layers.at(row.layer).push_back(Entry{row.column, row.shift});
#else
    fprintf(stderr, "FAIL the generated code table is missing\n");
    exit(1);
#endif
    built = true;
  }
  return code;
}

// Structured code for self-tests
// Information columns take three distinct layers at random, and the parity
// part follows the specification's dual diagonal with p0 in layers 0, L/2 - 1
// and L - 1.

Code structured_code(uint64_t seed, int z, int layers, int info_columns) {
  std::mt19937_64 rng(seed);
  Code code;
  code.z = z;
  code.info_columns = info_columns;
  code.columns = info_columns + layers;
  code.layers.assign(layers, {});
  for (int c = 0; c < info_columns; c++) {
    std::set<int> chosen;
    while ((int)chosen.size() < 3) chosen.insert((int)(rng() % layers));
    for (int l : chosen) code.layers[l].push_back(Entry{c, (int)(rng() % z)});
  }
  int p0 = info_columns;
  int shift = 1 + (int)(rng() % (z - 1));
  code.layers[0].push_back(Entry{p0, shift});
  code.layers[layers / 2 - 1].push_back(Entry{p0, 0});
  code.layers[layers - 1].push_back(Entry{p0, shift});
  for (int k = 1; k < layers; k++) {
    code.layers[k - 1].push_back(Entry{p0 + k, 0});
    code.layers[k].push_back(Entry{p0 + k, 0});
  }
  return code;
}

// Structure check

std::string check_structure(const Code& code) {
  char text[256];
  int layers = (int)code.layers.size();
  std::vector<std::map<int, int>> shifts(layers);
  for (int l = 0; l < layers; l++) {
    if ((int)code.layers[l].size() > 32) {
      snprintf(text, sizeof text, "layer %d has %zu entries", l, code.layers[l].size());
      return text;
    }
    for (const Entry& e : code.layers[l]) {
      if (e.column < 0 || e.column >= code.columns || e.shift < 0 || e.shift >= code.z || shifts[l].count(e.column)) {
        snprintf(text, sizeof text, "layer %d has a bad or repeated entry (%d, %d)", l, e.column, e.shift);
        return text;
      }
      shifts[l][e.column] = e.shift;
    }
  }

  // Column weights
  for (int c = 0; c < code.info_columns; c++) {
    int weight = 0;
    for (int l = 0; l < layers; l++) weight += (int)shifts[l].count(c);
    if (weight != 3) {
      snprintf(text, sizeof text, "information column %d has weight %d", c, weight);
      return text;
    }
  }

  // Dual-diagonal parity part
  int p0 = code.info_columns;
  for (int l = 0; l < layers; l++) {
    bool want = l == 0 || l == layers / 2 - 1 || l == layers - 1;
    if ((bool)shifts[l].count(p0) != want) return "p0 is not in layers 0, L/2 - 1 and L - 1 only";
  }
  if (shifts[0][p0] == 0 || shifts[0][p0] != shifts[layers - 1][p0] || shifts[layers / 2 - 1][p0] != 0)
    return "p0 shifts break the rule";
  for (int k = 1; k < layers; k++)
    for (int l = 0; l < layers; l++) {
      bool want = l == k - 1 || l == k;
      if ((bool)shifts[l].count(p0 + k) != want || (want && shifts[l][p0 + k] != 0)) {
        snprintf(text, sizeof text, "parity column p%d breaks the dual diagonal", k);
        return text;
      }
    }

  // Adjacent layers share only their parity column
  for (int l = 0; l < layers; l++) {
    int next = (l + 1) % layers;
    int shared = 0;
    for (const auto& item : shifts[l])
      if (shifts[next].count(item.first)) shared++;
    if (shared != 1) {
      snprintf(text, sizeof text, "layers %d and %d share %d columns", l, next, shared);
      return text;
    }
  }

  // No 4-cycle
  for (int a = 0; a < layers; a++)
    for (int b = a + 1; b < layers; b++) {
      std::vector<int> common;
      for (const auto& item : shifts[a])
        if (shifts[b].count(item.first)) common.push_back(item.first);
      for (size_t i = 0; i < common.size(); i++)
        for (size_t j = i + 1; j < common.size(); j++) {
          int c1 = common[i], c2 = common[j];
          int sum = shifts[a][c1] - shifts[a][c2] + shifts[b][c2] - shifts[b][c1];
          if (((sum % code.z) + code.z) % code.z == 0) {
            snprintf(text, sizeof text, "4-cycle through layers %d, %d and columns %d, %d", a, b, c1, c2);
            return text;
          }
        }
    }
  return "";
}

// Decoder

namespace {

int sat(int x) { return x > 127 ? 127 : (x < -127 ? -127 : x); }
int hd(int x) { return x < 0 ? 1 : 0; }

struct CheckState {
  uint8_t m1 = 0;
  uint8_t m2 = 0;
  uint8_t idx = 0;
  uint8_t sp = 0;
};

int message(const CheckState& state, const std::vector<uint8_t>& signs, int e, int offset) {
  int mag = e == state.idx ? state.m2 : state.m1;
  mag = std::max(mag - offset, 0);
  return (state.sp ^ signs[e]) ? -mag : mag;
}

}  // namespace

DecodeResult decode(const Code& code, const Llrs& channel, int offset, int max_iterations) {
  const int z = code.z;
  const int layers = (int)code.layers.size();
  std::vector<int> q(channel.begin(), channel.end());

  // Compressed state per layer and check, signs per layer, check and entry
  std::vector<std::vector<CheckState>> state(layers, std::vector<CheckState>(z));
  std::vector<std::vector<std::vector<uint8_t>>> signs(layers);
  for (int l = 0; l < layers; l++)
    signs[l].assign(z, std::vector<uint8_t>(code.layers[l].size(), 0));

  DecodeResult result;
  std::vector<int> t, a, position;
  for (int iteration = 1; iteration <= max_iterations; iteration++) {
    int weight = 0;
    bool flipped = false;
    for (int l = 0; l < layers; l++) {
      const auto& entries = code.layers[l];
      int count = (int)entries.size();
      t.assign(count, 0);
      a.assign(count, 0);
      position.assign(count, 0);
      for (int i = 0; i < z; i++) {
        CheckState& cs = state[l][i];
        std::vector<uint8_t>& sg = signs[l][i];

        // Phase 1: extrinsic values and parity
        int parity = 0;
        uint8_t sign_product = 0;
        for (int e = 0; e < count; e++) {
          position[e] = entries[e].column * z + (i + entries[e].shift) % z;
          int value = q[position[e]];
          parity ^= hd(value);
          t[e] = sat(value - message(cs, sg, e, offset));
          a[e] = std::min(std::abs(t[e]), 15);
          sign_product ^= (uint8_t)hd(t[e]);
        }
        weight += parity;

        // New compressed state
        int m1 = 16, idx = 0;
        for (int e = 0; e < count; e++)
          if (a[e] < m1) {
            m1 = a[e];
            idx = e;
          }
        int m2 = 16;
        for (int e = 0; e < count; e++)
          if (e != idx) m2 = std::min(m2, a[e]);
        if (m2 == 16) m2 = 15;
        cs.m1 = (uint8_t)m1;
        cs.m2 = (uint8_t)m2;
        cs.idx = (uint8_t)idx;
        cs.sp = sign_product;
        for (int e = 0; e < count; e++) sg[e] = (uint8_t)hd(t[e]);

        // Phase 2: posterior write
        for (int e = 0; e < count; e++) {
          int updated = sat(t[e] + message(cs, sg, e, offset));
          if (hd(updated) != hd(q[position[e]])) flipped = true;
          q[position[e]] = updated;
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
  for (size_t j = 0; j < q.size(); j++) result.bits[j] = (uint8_t)hd(q[j]);
  return result;
}

// Encoder
// Summing every layer's equation cancels the parity columns p1 to p(L-1),
// which appear twice with shift 0, and the two p0 entries of equal shift,
// which leaves p0 as the sum of the information parts. The dual diagonal
// then gives p(l+1) from layer l, top down.

namespace {

std::vector<uint8_t> layer_sum(const Code& code, const Bits& word, int l, int skip_column) {
  std::vector<uint8_t> sum(code.z, 0);
  for (const Entry& e : code.layers[l]) {
    if (e.column == skip_column) continue;
    for (int i = 0; i < code.z; i++) sum[i] ^= word[e.column * code.z + (i + e.shift) % code.z];
  }
  return sum;
}

}  // namespace

Bits encode(const Code& code, const Bits& info) {
  const int z = code.z;
  const int layers = (int)code.layers.size();
  Bits word(code.bits(), 0);
  std::copy(info.begin(), info.begin() + code.user_bits(), word.begin());
  int p0 = code.info_columns;

  // p0 as the sum of every layer's information part
  for (int l = 0; l < layers; l++)
    for (const Entry& e : code.layers[l]) {
      if (e.column >= code.info_columns) continue;
      for (int i = 0; i < z; i++) word[p0 * z + i] ^= word[e.column * z + (i + e.shift) % z];
    }

  // p1 to p(L-1) down the dual diagonal
  for (int l = 0; l + 1 < layers; l++) {
    int next = p0 + l + 1;
    std::vector<uint8_t> known = layer_sum(code, word, l, next);
    int shift = 0;
    for (const Entry& e : code.layers[l])
      if (e.column == next) shift = e.shift;
    for (int i = 0; i < z; i++) word[next * z + (i + shift) % z] = known[i];
  }

  if (syndrome_weight(code, word) != 0) return Bits();
  return word;
}

int syndrome_weight(const Code& code, const Bits& word) {
  int weight = 0;
  for (int l = 0; l < (int)code.layers.size(); l++)
    for (uint8_t bit : layer_sum(code, word, l, -1)) weight += bit;
  return weight;
}

// Channel LLRs

Llrs hard_llrs(const Bits& sensed, int hard_mag) {
  Llrs llrs(sensed.size());
  for (size_t j = 0; j < sensed.size(); j++) llrs[j] = (int8_t)(sensed[j] ? -hard_mag : hard_mag);
  return llrs;
}

Llrs soft_llrs(const std::vector<uint8_t>& counts, const LlrRow& row) {
  Llrs llrs(counts.size());
  for (size_t j = 0; j < counts.size(); j++) llrs[j] = row.at(counts[j] & 7);
  return llrs;
}

Bits hard_decisions(const Llrs& channel) {
  Bits bits(channel.size());
  for (size_t j = 0; j < channel.size(); j++) bits[j] = channel[j] < 0 ? 1 : 0;
  return bits;
}

int corrected_bits(const Code& code, const Bits& decoded, const Llrs& channel) {
  int count = 0;
  for (int j = 0; j < code.user_bits(); j++) count += decoded[j] != (channel[j] < 0 ? 1 : 0);
  return count;
}

}  // namespace rr
}  // namespace bza
