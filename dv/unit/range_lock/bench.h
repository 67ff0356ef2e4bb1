// Range lock unit bench

#ifndef RANGE_LOCK_BENCH_H
#define RANGE_LOCK_BENCH_H

#include <cstdint>
#include <memory>
#include <random>
#include <string>

#include "range_lock_model.h"

class Vbza_range_lock;
class VerilatedContext;

namespace range_lock {

struct Drive {
  bool reset = false;
  bool in_valid = false;
  Request in;
  bool rd_valid = false;
  Request rd;
  bool ap_valid = false;
  Request ap;
  Events events;
};

// Drives the design and the model side by side and compares every output each cycle
class Bench {
 public:
  Bench(VerilatedContext* context, int slots);
  ~Bench();

  void Start(const std::string& test, uint64_t seed);
  Outputs Tick(const Drive& drive);
  void Reset(int cycles);
  void Expect(bool condition, const std::string& what);

  Model& model() { return model_; }
  int slots() const { return model_.slots(); }
  uint64_t cycle() const { return cycle_; }
  uint64_t checks() const { return checks_; }
  uint64_t errors() const { return errors_; }

 private:
  void Apply(const Drive& drive);
  void Compare(const Outputs& expected);
  void Mismatch(const char* field, uint64_t design, uint64_t expected);

  VerilatedContext* context_;
  std::unique_ptr<Vbza_range_lock> dut_;
  Model model_;
  std::mt19937_64 junk_;
  std::string test_;
  uint64_t seed_ = 0;
  uint64_t cycle_ = 0;
  uint64_t checks_ = 0;
  uint64_t errors_ = 0;
};

}  // namespace range_lock

#endif
