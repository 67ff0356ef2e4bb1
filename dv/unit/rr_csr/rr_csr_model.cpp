// Bzura-RR CSR reference model

#include "rr_csr_model.h"

namespace rr_csr {

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  return mask;
}

namespace {

// Offsets from the register table of the specification
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kStatus = 0x008;
constexpr uint32_t kRetrySteps = 0x00C;
constexpr uint32_t kRetryMax = 0x010;
constexpr uint32_t kSoftReads = 0x014;
constexpr uint32_t kHardMag = 0x018;
constexpr uint32_t kOffset = 0x01C;
constexpr uint32_t kIter = 0x020;
constexpr uint32_t kHistAddr = 0x024;
constexpr uint32_t kHistData = 0x028;
constexpr uint32_t kIrqStatus = 0x030;
constexpr uint32_t kIrqEnable = 0x034;
constexpr uint32_t kErrlogStatus = 0x038;
constexpr uint32_t kErrlogHead0 = 0x03C;
constexpr uint32_t kErrlogHead1 = 0x040;
constexpr uint32_t kErrlogPop = 0x044;
constexpr uint32_t kDelta = 0x080;
constexpr uint32_t kLlr = 0x0A0;
constexpr uint32_t kCounterFirst = 0x100;
constexpr uint32_t kRetry = 0x400;
constexpr uint32_t kIdValue = 0xB2A77201u;

uint32_t merge(uint32_t old_value, uint32_t data, uint32_t mask) { return (old_value & ~mask) | (data & mask); }

uint32_t field5(int value) { return uint32_t(value) & 0x1F; }

int signed5(uint32_t bits) {
  bits &= 0x1F;
  return (bits & 0x10) ? int(bits) - 32 : int(bits);
}

}  // namespace

// While SOFT_READS is not 0, count 0 must map to a positive LLR and count SOFT_READS to a negative one
bool Model::llr_rule(const int* row, uint32_t reads) { return reads == 0 || (row[0] > 0 && row[reads] < 0); }

// Every offset of step s is 0 at step 0, -4 (s + 1) / 2 at odd s and +4 s / 2 at even s
uint32_t Model::default_offset(int step) {
  int value = step == 0 ? 0 : (step % 2 ? -4 * (step + 1) / 2 : 4 * step / 2);
  uint32_t byte = uint32_t(value) & 0xFF;
  return byte | (byte << 8) | (byte << 16) | (byte << 24);
}

int Model::default_llr(int count) {
  static const int kRow[kCounts] = {12, 7, 4, 1, -1, -4, -7, -12};
  return kRow[count];
}

void Model::reset() {
  ready = false;
  enable = true;
  retry_steps = 16;
  retry_max = 15;
  soft_reads = 7;
  hard_mag = 8;
  offset = 1;
  hard_iter = 10;
  soft_iter = 20;
  hist_addr = 0;
  irq_enable = 0;
  irq_status = 0;
  for (int p = 0; p < kPages; p++) {
    delta[p][0] = 4;
    delta[p][1] = 8;
    delta[p][2] = 12;
    for (int n = 0; n < kCounts; n++) llr[p][n] = default_llr(n);
    for (int s = 0; s < kSteps; s++) retry[p][s] = default_offset(s);
  }
  for (uint32_t& c : counter) c = 0;
  for (uint32_t& c : step_held) c = 0;
  counters_cleared = false;
  log.clear();
  overflow = false;
  rdata = 0;
  rdata_alt = 0;
  rdata_has_alt = false;
  slverr = false;
  write_ok = false;
}

uint32_t Model::delta_word(int page) const { return delta[page][0] | (delta[page][1] << 8) | (delta[page][2] << 16); }

uint32_t Model::llr_word(int page, bool upper) const {
  uint32_t word = 0;
  for (int n = 0; n < 4; n++) word |= field5(llr[page][n + (upper ? 4 : 0)]) << (8 * n);
  return word;
}

uint32_t Model::deltas_bus(int page) const { return delta[page][0] | (delta[page][1] << 7) | (delta[page][2] << 14); }

uint64_t Model::llr_bus(int page) const {
  uint64_t bus = 0;
  for (int n = 0; n < kCounts; n++) bus |= uint64_t(field5(llr[page][n])) << (5 * n);
  return bus;
}

Decode Model::decode(const Inputs& in) const {
  Decode d;
  uint32_t offset_addr = in.paddr & 0xFFC;
  uint32_t mask = byte_mask(in.pstrb);
  auto rw = [&](uint32_t value) {
    d.readable = true;
    d.writable = true;
    d.value = value;
  };
  auto ro = [&](uint32_t value) {
    d.readable = true;
    d.value = value;
  };
  if (offset_addr >= kCounterFirst && offset_addr < kCounterFirst + 4 * kCounters) {
    ro(counters_cleared ? 0 : counter[(offset_addr - kCounterFirst) / 4]);
    return d;
  }
  if (offset_addr >= kRetry && offset_addr < kRetry + 64 * kPages) {
    rw(retry[(offset_addr - kRetry) / 64][((offset_addr - kRetry) % 64) / 4]);
    return d;
  }
  if (offset_addr >= kDelta && offset_addr < kDelta + 4 * kPages) {
    rw(delta_word(int((offset_addr - kDelta) / 4)));
    return d;
  }
  if (offset_addr >= kLlr && offset_addr < kLlr + 8 * kPages) {
    int page = int((offset_addr - kLlr) / 8);
    bool upper = (offset_addr & 4) != 0;
    uint32_t word = llr_word(page, upper);
    rw(word);
    uint32_t merged = merge(word, in.pwdata, mask);
    int row[kCounts];
    for (int n = 0; n < kCounts; n++) row[n] = llr[page][n];
    for (int n = 0; n < 4; n++) {
      if (((merged >> (8 * n)) & 0x1F) == 0x10) d.refused = true;
      row[n + (upper ? 4 : 0)] = signed5(merged >> (8 * n));
    }
    if (!llr_rule(row, soft_reads)) d.refused = true;
    return d;
  }
  uint32_t merged;
  switch (offset_addr) {
    case kId:
      ro(kIdValue);
      break;
    case kCtrl:
      rw(enable ? 1 : 0);
      break;
    case kStatus:
      ro((in.fl_seen ? 1u : 0u) | (in.in_use == 0 ? 2u : 0u) | ((in.in_use & 0x1F) << 16));
      break;
    case kRetrySteps:
      rw(retry_steps);
      merged = merge(retry_steps, in.pwdata, mask) & 0x1F;
      d.refused = merged == 0 || merged > 16;
      break;
    case kRetryMax:
      rw(retry_max);
      break;
    case kSoftReads:
      rw(soft_reads);
      merged = merge(soft_reads, in.pwdata, mask) & 0x7;
      d.refused = !(merged == 0 || merged == 3 || merged == 5 || merged == 7);
      for (int p = 0; p < kPages; p++)
        if (!llr_rule(llr[p], merged)) d.refused = true;
      break;
    case kHardMag:
      rw(hard_mag);
      d.refused = (merge(hard_mag, in.pwdata, mask) & 0xF) == 0;
      break;
    case kOffset:
      rw(offset);
      break;
    case kIter:
      rw(hard_iter | (soft_iter << 8));
      merged = merge(hard_iter | (soft_iter << 8), in.pwdata, mask);
      d.refused = (merged & 0x1F) == 0 || ((merged >> 8) & 0x1F) == 0;
      break;
    case kHistAddr:
      rw(hist_addr);
      break;
    case kHistData:
      rw(in.hist_rdata & 0xF);
      break;
    case kIrqStatus:
      rw(irq_status);
      break;
    case kIrqEnable:
      rw(irq_enable);
      break;
    case kErrlogStatus:
      ro(uint32_t(log.size()) | (overflow ? 0x100u : 0u));
      break;
    case kErrlogHead0:
    case kErrlogHead1: {
      bool head1 = offset_addr == kErrlogHead1;
      ro(log.empty() ? 0 : (head1 ? log[0].detail : log[0].code));
      // Errors of one cycle may be logged in either order
      if (log.size() >= 2 && log[1].cycle == log[0].cycle) {
        d.has_alternate = true;
        d.alternate = head1 ? log[1].detail : log[1].code;
      }
      break;
    }
    case kErrlogPop:
      d.writable = true;
      break;
    default:
      break;
  }
  return d;
}

Outputs Model::outputs(const Inputs& in) const {
  Outputs o;
  o.pready = ready;
  o.complete = in.psel && in.penable && ready;
  o.prdata = rdata;
  o.prdata_alt = rdata_alt;
  o.prdata_has_alt = rdata_has_alt;
  o.pslverr = slverr;
  o.irq = (irq_status & irq_enable) != 0;
  o.enable = enable;
  o.retry_steps = retry_steps;
  o.retry_max = retry_max;
  o.soft_reads = soft_reads;
  o.hard_mag = hard_mag;
  o.offset = offset;
  o.hard_iter = hard_iter;
  o.soft_iter = soft_iter;
  o.tbl_offsets = retry[in.tbl_page & 3][in.tbl_step & 15];
  o.hist_index = hist_addr;
  bool writing = o.complete && in.pwrite && write_ok;
  uint32_t offset_addr = in.paddr & 0xFFC;
  o.hist_write = writing && offset_addr == kHistData && (in.pstrb & 1);
  o.hist_wdata = in.pwdata & 0xF;
  o.hist_clear = writing && offset_addr == kCtrl && (in.pstrb & 2) && (in.pwdata & 0x200);
  return o;
}

void Model::swap_head() {
  if (log.size() >= 2 && log[0].cycle == log[1].cycle) {
    LogEntry first = log[0];
    log[0] = log[1];
    log[1] = first;
  }
}

void Model::clock(const Inputs& in, uint64_t cycle) {
  bool complete = in.psel && in.penable && ready;
  bool decoding = in.psel && !complete;
  uint32_t offset_addr = in.paddr & 0xFFC;
  uint32_t mask = byte_mask(in.pstrb);
  uint32_t data = in.pwdata & mask;

  // Register write of a completing transfer
  bool do_write = complete && in.pwrite && write_ok;
  bool clear_counters = false;
  bool pop = false;
  bool clear_overflow = false;
  uint32_t irq_clear = 0;
  if (do_write) {
    if (offset_addr >= kRetry && offset_addr < kRetry + 64 * kPages) {
      uint32_t& entry = retry[(offset_addr - kRetry) / 64][((offset_addr - kRetry) % 64) / 4];
      entry = merge(entry, in.pwdata, mask);
    } else if (offset_addr >= kDelta && offset_addr < kDelta + 4 * kPages) {
      int page = int((offset_addr - kDelta) / 4);
      uint32_t word = merge(delta_word(page), in.pwdata, mask);
      for (int k = 0; k < 3; k++) delta[page][k] = (word >> (8 * k)) & 0x7F;
    } else if (offset_addr >= kLlr && offset_addr < kLlr + 8 * kPages) {
      int page = int((offset_addr - kLlr) / 8);
      bool upper = (offset_addr & 4) != 0;
      uint32_t word = merge(llr_word(page, upper), in.pwdata, mask);
      for (int n = 0; n < 4; n++) llr[page][n + (upper ? 4 : 0)] = signed5(word >> (8 * n));
    } else {
      switch (offset_addr) {
        case kCtrl:
          if (in.pstrb & 1) enable = in.pwdata & 1;
          if (in.pstrb & 2) {
            clear_counters = (in.pwdata & 0x100) != 0;
            if (in.pwdata & 0x200) hist_clears++;
          }
          break;
        case kRetrySteps:
          retry_steps = merge(retry_steps, in.pwdata, mask) & 0x1F;
          break;
        case kRetryMax:
          retry_max = merge(retry_max, in.pwdata, mask) & 0xF;
          break;
        case kSoftReads:
          soft_reads = merge(soft_reads, in.pwdata, mask) & 0x7;
          break;
        case kHardMag:
          hard_mag = merge(hard_mag, in.pwdata, mask) & 0xF;
          break;
        case kOffset:
          offset = merge(offset, in.pwdata, mask) & 0x3;
          break;
        case kIter: {
          uint32_t word = merge(hard_iter | (soft_iter << 8), in.pwdata, mask);
          hard_iter = word & 0x1F;
          soft_iter = (word >> 8) & 0x1F;
          break;
        }
        case kHistAddr:
          hist_addr = merge(hist_addr, in.pwdata, mask) & 0xFF;
          break;
        case kIrqStatus:
          irq_clear = data & kIrqMask;
          break;
        case kIrqEnable:
          irq_enable = merge(irq_enable, in.pwdata, mask) & kIrqMask;
          break;
        case kErrlogPop:
          pop = (data & 1) != 0;
          clear_overflow = (data & 2) != 0;
          break;
        default:
          break;
      }
    }
  }

  // Decode a transfer that does not complete in this cycle
  if (decoding) {
    Decode d = decode(in);
    bool ok = in.pwrite ? (d.writable && !d.refused) : d.readable;
    rdata = (!in.pwrite && ok) ? d.value : 0;
    rdata_has_alt = !in.pwrite && ok && d.has_alternate;
    rdata_alt = rdata_has_alt ? d.alternate : 0;
    slverr = !ok;
    write_ok = in.pwrite && ok;
    if (in.pwrite && d.writable && d.refused) refused_total++;
  } else {
    rdata = 0;
    rdata_alt = 0;
    rdata_has_alt = false;
    slverr = false;
    write_ok = false;
  }

  // Count each event a cycle late, dropping the events of the clearing cycle
  uint32_t step[kCounters] = {};
  step[kRequests] = in.ev_request;
  step[kReads] = in.ev_read;
  step[kRetryOk] = in.ev_result && in.result_status == 0;
  step[kSoftOk] = in.ev_result && in.result_status == 1;
  step[kUncorrectable] = in.ev_result && in.result_status == 2;
  step[kReadFail] = in.ev_result && in.result_status == 3;
  step[kDecodes] = in.ev_decode;
  step[kIterations] = in.ev_decode ? in.iter : 0;
  step[kCorrected] = in.ev_result ? in.corrected : 0;
  step[kStrayBeats] = in.ev_stray;
  step[kResetBursts] = in.ev_reset_burst;
  step[kHistoryHits] = in.ev_hist_hit;
  for (int c = 0; c < kCounters; c++) {
    counter[c] = counters_cleared ? 0 : counter[c] + step_held[c];
    step_held[c] = step[c];
  }
  counters_cleared = clear_counters;

  // Log the errors, judging full before this cycle's pop
  std::size_t held = log.size();
  bool pushed = false;
  bool lost = false;
  const bool valid[2] = {in.sns_log, in.out_log};
  const uint32_t code[2] = {in.sns_code, in.out_code};
  const uint32_t detail[2] = {in.sns_detail, in.out_detail};
  for (int source = 0; source < 2; source++) {
    if (!valid[source]) continue;
    if (log.size() < std::size_t(kLogDepth)) {
      log.push_back({code[source], detail[source], cycle});
      pushed = true;
      pushed_total++;
    } else {
      lost = true;
      lost_total++;
    }
  }
  if (pop && held != 0) log.pop_front();
  if (lost) {
    overflow = true;
  } else if (clear_overflow) {
    overflow = false;
  }

  // Set and clear IRQ_STATUS, an event winning over its clear
  uint32_t irq_set = (pushed ? 1u : 0u) | (lost ? 2u : 0u) |
                     ((in.ev_result && in.result_status == 2) ? 4u : 0u) |
                     ((in.ev_result && in.result_status == 3) ? 8u : 0u);
  irq_status = (irq_status & ~irq_clear) | irq_set;

  ready = true;
}

}  // namespace rr_csr
