// Helpers shared by the top-level test files

#pragma once

#include <cstdint>
#include <map>
#include <unordered_map>
#include <utility>
#include <vector>

#include "env.h"

namespace bza {
namespace more {

// Test set-up and checks
const Command* find_command(const Env& env, uint16_t tag);
void start(Env& env, size_t chunk_count, bool enable_intake);
void fixed_timing(Env& env, int program_latency);
void relax_release_order(Env& env);
void ensure_mapped(Env& env, uint32_t lpn);
void expect_register(Env& env, const char* name, uint16_t addr, uint32_t expected);
void check_model_counters(Env& env);

// Durable records read back from the ring
struct RecordView {
  uint64_t seq;
  uint32_t type;
  uint32_t offset;
  uint64_t durable_cycle;
  std::vector<Beat> beats;
};

using Table = std::unordered_map<uint32_t, uint32_t>;
using ReleaseList = std::vector<std::pair<uint32_t, uint32_t>>;

std::vector<RecordView> read_records(const Env& env);
Table initial_table(const Env& env);
void fold_records(const std::vector<RecordView>& records, uint64_t end_seq, Table* table,
                  std::map<uint64_t, ReleaseList>* releases);

}  // namespace more
}  // namespace bza
