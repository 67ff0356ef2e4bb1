// CRC-32C unit testbench

#include <verilated.h>

#include <cstdint>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_crc32c.h"
#include "crc32c.h"
#include "report.h"

namespace {

using Bytes = std::vector<uint8_t>;

struct Expect {
  uint32_t crc;
  uint64_t due;
};

class CrcBench {
 public:
  CrcBench(VerilatedContext* context, uint64_t seed) : top_(new Vbza_crc32c(context)), rng_(seed) {
    report_.test = "crc32c";
    report_.seed = seed;
  }

  int Run();

 private:
  void Step(bool valid, bool first, bool last, const uint8_t* beat);
  void Feed(const Bytes& record, int gap_percent);

  std::unique_ptr<Vbza_crc32c> top_;
  std::mt19937_64 rng_;
  bza::Reporter report_;
  uint64_t now_ = 0;
  std::deque<Expect> expect_;
  int checked_ = 0;
};

// One clock with the given beat on the input
void CrcBench::Step(bool valid, bool first, bool last, const uint8_t* beat) {
  top_->in_valid = valid;
  top_->in_first = first;
  top_->in_last = last;
  for (int word = 0; word < 4; word++) {
    uint32_t value = static_cast<uint32_t>(rng_());
    if (valid) value = beat[4 * word] | beat[4 * word + 1] << 8 | beat[4 * word + 2] << 16 |
                       static_cast<uint32_t>(beat[4 * word + 3]) << 24;
    top_->in_data[word] = value;
  }
  top_->clk = 0;
  top_->eval();
  report_.cycle = now_;
  if (top_->crc_valid) {
    if (expect_.empty()) {
      report_.fail("CRC result with no record");
    } else {
      Expect expect = expect_.front();
      expect_.pop_front();
      if (now_ != expect.due) report_.fail("CRC result at cycle %llu, expected %llu", (unsigned long long)now_,
                                           (unsigned long long)expect.due);
      if (top_->crc_value != expect.crc)
        report_.fail("CRC %08x, expected %08x", top_->crc_value, expect.crc);
      checked_++;
    }
  } else if (!expect_.empty() && expect_.front().due <= now_) {
    report_.fail("CRC result missing");
    expect_.pop_front();
  }
  top_->clk = 1;
  top_->eval();
  now_++;
}

// Stream a record of whole beats with random idle cycles between them
void CrcBench::Feed(const Bytes& record, int gap_percent) {
  size_t beats = record.size() / 16;
  for (size_t i = 0; i < beats; i++) {
    while (static_cast<int>(rng_() % 100) < gap_percent) Step(false, false, false, nullptr);
    bool last = i + 1 == beats;
    if (last) expect_.push_back({bza::crc32c(record.data(), record.size()), now_ + 2});
    Step(true, i == 0, last, &record[16 * i]);
  }
}

int CrcBench::Run() {
  const char* check = "123456789";
  uint32_t reference = bza::crc32c(reinterpret_cast<const uint8_t*>(check), 9);
  if (reference != 0xE3069283u) report_.fail("software CRC check value %08x", reference);

  top_->rst_n = 1;
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 0;
  for (int i = 0; i < 3; i++) Step(false, false, false, nullptr);
  top_->rst_n = 1;

  // Published 32-byte vectors
  struct Vector {
    const char* name;
    uint32_t crc;
  };
  const Vector vectors[] = {{"zeros", 0x8A9136AAu}, {"ones", 0x62A8AB43u}, {"ascending", 0x46DD794Eu},
                            {"descending", 0x113FDB5Cu}};
  for (int v = 0; v < 4; v++) {
    Bytes record(32);
    for (int i = 0; i < 32; i++) {
      if (v == 0) record[i] = 0x00;
      if (v == 1) record[i] = 0xFF;
      if (v == 2) record[i] = static_cast<uint8_t>(i);
      if (v == 3) record[i] = static_cast<uint8_t>(31 - i);
    }
    if (bza::crc32c(record.data(), record.size()) != vectors[v].crc)
      report_.fail("software CRC of %s vector", vectors[v].name);
    Feed(record, 0);
  }
  for (int i = 0; i < 4; i++) Step(false, false, false, nullptr);
  report_.note("published vectors: %d checked", checked_);

  // Random records, back to back and with gaps
  for (int n = 0; n < 4000 && !report_.stopped(); n++) {
    size_t beats = 1 + rng_() % (n % 10 == 0 ? 520 : 12);
    Bytes record(16 * beats);
    for (uint8_t& byte : record) byte = static_cast<uint8_t>(rng_());
    Feed(record, n < 1000 ? 0 : 30);
    if (n % 1000 == 999) report_.note("%d random records checked", checked_ - 4);
  }
  for (int i = 0; i < 4; i++) Step(false, false, false, nullptr);
  if (!expect_.empty()) report_.fail("%zu CRC results missing", expect_.size());

  report_.note("%s: %d records checked", report_.errors ? "FAIL" : "PASS", checked_);
  return report_.errors ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 10);
  CrcBench bench(context.get(), seed);
  return bench.Run();
}
