// FIFO wrapper test

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>

#include "Vbza_fifo.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  unsigned seed = (seed_arg && *seed_arg) ? std::atoi(seed_arg + 6) : 1;
  std::mt19937 rng(seed);
  Vbza_fifo* dut = new Vbza_fifo;
  std::deque<uint32_t> model;
  const unsigned depth = DEPTH;
  const uint32_t mask = (WIDTH >= 32) ? 0xFFFFFFFFu : ((1u << WIDTH) - 1);
  int errors = 0;
  long pushes = 0, pops = 0;

  // Reset from a random state
  dut->clk = 0;
  dut->rst_n = 1;
  dut->in_valid = 0;
  dut->out_ready = 0;
  dut->eval();
  dut->rst_n = 0;
  dut->eval();
  for (int i = 0; i < 4; i++) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  // Random traffic in phases of different push and pop rates
  for (long cycle = 0; cycle < 200000; cycle++) {
    int phase = (cycle / 5000) % 4;
    unsigned push_pct = phase == 0 ? 90 : phase == 1 ? 30 : 60;
    unsigned pop_pct = phase == 0 ? 30 : phase == 1 ? 90 : phase == 2 ? 60 : 100;
    dut->in_valid = (rng() % 100) < push_pct;
    dut->in_data = rng() & mask;
    dut->out_ready = (rng() % 100) < pop_pct;
    dut->eval();

    // Check the outputs against the model
    if (dut->count != model.size()) {
      if (errors++ < 10)
        std::printf("FAIL fifo seed=%u cycle=%ld: count %u, expected %zu\n", seed, cycle,
                    (unsigned)dut->count, model.size());
    }
    if (dut->in_ready != (model.size() < depth)) {
      if (errors++ < 10)
        std::printf("FAIL fifo seed=%u cycle=%ld: in_ready %u with %zu held\n", seed, cycle,
                    (unsigned)dut->in_ready, model.size());
    }
    bool did_pop = dut->out_valid && dut->out_ready;
    bool did_push = dut->in_valid && dut->in_ready;
    if (did_pop) {
      if (model.empty() || dut->out_data != model.front()) {
        if (errors++ < 10)
          std::printf("FAIL fifo seed=%u cycle=%ld: out %x, expected %x\n", seed, cycle,
                      (unsigned)dut->out_data, model.empty() ? 0u : model.front());
      }
      if (!model.empty()) model.pop_front();
      pops++;
    }
    if (did_push) {
      model.push_back(dut->in_data);
      pushes++;
    }
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  std::printf("fifo depth %u width %u seed %u: %ld pushes, %ld pops, %d errors\n", depth, WIDTH,
              seed, pushes, pops, errors);
  delete dut;
  return errors ? 1 : 0;
}
