// Shared test steps

#pragma once

#include <cinttypes>
#include <cmath>
#include <vector>

#include "env.h"

namespace bza {
namespace rr {

// A NAND address: block in bits 47:24, codeword index below
inline uint64_t address(uint32_t block, uint32_t index) { return (uint64_t)block << 24 | index; }

// Offset of a retry step at its reset value
inline int step_level(int step) { return step == 0 ? 0 : (step & 1 ? -4 * (step + 1) / 2 : 4 * step / 2); }

// Cells for which only the read level of the right step decodes
inline void narrow_cells(Env& env) {
  env.knobs.cells.mean = 10.0;
  env.knobs.cells.sigma = 4.0;
}

// Cells that fail every hard read near the right level and decode soft
inline void soft_cells(Env& env) {
  env.knobs.cells.mean = 16.0;
  env.knobs.cells.sigma = 8.0;
}

// LLR rows whose sign changes at the middle count of a soft set, so that a
// set of 3 or 5 reads never maps every count to one sign
inline uint64_t llr_row_for(int soft_reads) {
  const int rows[3][8] = {{12, 4, -4, -12, -12, -12, -12, -12},
                          {12, 7, 2, -2, -7, -12, -12, -12},
                          {12, 7, 4, 1, -1, -4, -7, -12}};
  const int* row = rows[soft_reads <= 3 ? 0 : soft_reads <= 5 ? 1 : 2];
  uint64_t packed = 0;
  for (int n = 0; n < 8; n++) packed |= (uint64_t)(row[n] & 0x1F) << (8 * n);
  return packed;
}

// Set the set size and its rows in an order that the LLR rule takes: the
// size first when the old rows suit it, else the rows first
inline void set_soft_reads(Env& env, int soft_reads) {
  bool refused = env.apb_write(reg::kSoftReads, (uint32_t)soft_reads);
  uint64_t row = llr_row_for(soft_reads);
  for (int p = 0; p < kPages; p++) {
    env.apb_write(reg::llr_lo(p), (uint32_t)row);
    env.apb_write(reg::llr_hi(p), (uint32_t)(row >> 32));
  }
  if (refused && env.apb_write(reg::kSoftReads, (uint32_t)soft_reads))
    env.report.fail("SOFT_READS %d refused after its rows were written", soft_reads);
}

// Cells at the soft target's noise level: 0.7% raw errors at the center read
inline void soft_target_cells(Env& env) {
  env.knobs.cells.mean = 16.0;
  env.knobs.cells.sigma = 16.0 / 2.457;
}

inline bool write_reg(Env& env, uint16_t addr, uint32_t value) {
  bool refused = env.apb_write(addr, value);
  if (refused) env.report.fail("write of 0x%08x to 0x%03x was refused", value, addr);
  return !refused;
}

// Check that a test reached the case it was written for
inline void expect_case(Env& env, bool reached, const char* what) {
  if (!reached) env.report.fail("the test did not reach its case: %s", what);
}

inline bool status_is(Env& env, uint16_t host_tag, uint8_t status) {
  return env.request_done(host_tag) && env.result_of(host_tag).status == status;
}

inline void print_figure(Env& env, const char* name, double value, const char* unit, const char* target, bool met) {
  printf("TARGET %-34s %10.1f %-8s %-22s %s\n", name, value, unit, target, met ? "met" : "MISSED");
  if (!met) env.report.fail("target missed: %s = %.1f %s, %s", name, value, unit, target);
}

}  // namespace rr
}  // namespace bza
