// LDPC reference decoder and encoder

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace bza {
namespace rr {

constexpr int kZ = 64;
constexpr int kLayers = 16;
constexpr int kColumns = 144;
constexpr int kInfoColumns = 128;
constexpr int kBits = kColumns * kZ;
constexpr int kUserBits = kInfoColumns * kZ;
constexpr int kBeats = 72;
constexpr int kUserBeats = 64;
constexpr int kBeatBits = 128;

using Bits = std::vector<uint8_t>;   // one bit per element, codeword order
using Llrs = std::vector<int8_t>;    // one channel LLR per bit
using LlrRow = std::array<int8_t, 8>;

struct Entry {
  int column = 0;
  int shift = 0;
};

// Base matrix in processing order, layer by layer
struct Code {
  int z = kZ;
  int columns = kColumns;
  int info_columns = kInfoColumns;
  std::vector<std::vector<Entry>> layers;

  int bits() const { return columns * z; }
  int user_bits() const { return info_columns * z; }
  int entries() const;
};

// The generated code of the block
const Code& block_code();

// A code of the same structure from a seed, for self-tests only
Code structured_code(uint64_t seed, int z = kZ, int layers = kLayers, int info_columns = kInfoColumns);

// Check the structural rules of the specification, empty when they hold
std::string check_structure(const Code& code);

struct DecodeResult {
  Bits bits;
  bool success = false;
  int iterations = 0;
  int syndrome_weight = 0;
};

DecodeResult decode(const Code& code, const Llrs& channel, int offset, int max_iterations);

// Encode by back-substitution, empty on a parity equation that does not hold
Bits encode(const Code& code, const Bits& info);

int syndrome_weight(const Code& code, const Bits& word);

// Channel LLRs
Llrs hard_llrs(const Bits& sensed, int hard_mag);
Llrs soft_llrs(const std::vector<uint8_t>& counts, const LlrRow& row);
Bits hard_decisions(const Llrs& channel);

// Corrected user bits of a successful decode
int corrected_bits(const Code& code, const Bits& decoded, const Llrs& channel);

}  // namespace rr
}  // namespace bza
