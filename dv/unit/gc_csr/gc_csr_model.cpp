// Collector CSR reference model

#include "gc_csr_model.h"

#include "bza_gc_regs.h"

namespace gc_csr {

uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  return mask;
}

namespace {

uint32_t merge(uint32_t old_value, uint32_t data, uint32_t mask) { return (old_value & ~mask) | (data & mask); }

uint32_t sign_extend_arg(uint32_t arg) {
  arg &= BZA_GC_TBL_ARG_MASK;
  return (arg & 0x200000u) ? (arg | 0xFFC00000u) : arg;
}

int popcount4(uint32_t lanes) {
  int n = 0;
  for (int i = 0; i < 4; i++) n += (lanes >> i) & 1;
  return n;
}

// Per-shard groups: 0 L2P_BASE, 1 HEAD_SEQ, 2 FLOOR, 3 REL_SEQ_MAX
bool shard_group(uint32_t offset, int* group, int* shard, bool* upper) {
  if (offset < 0x040 || offset >= 0x0C0) return false;
  *group = int((offset - 0x040) / 0x20);
  *shard = int((offset >> 3) & 3);
  *upper = (offset & 4) != 0;
  return true;
}

}  // namespace

void Model::reset() {
  ready = false;
  enable = false;
  hold = true;
  gc_low = BZA_GC_GC_LOW_RESET;
  gc_high = BZA_GC_GC_HIGH_RESET;
  victim_max = BZA_GC_VICTIM_MAX_VALID_RESET;
  sb_pages = BZA_GC_SB_PAGES_RESET;
  max_inflight = BZA_GC_MAX_INFLIGHT_RESET;
  copy_retry = BZA_GC_COPY_RETRY_RESET;
  rescan_limit = BZA_GC_RESCAN_LIMIT_RESET;
  settle = BZA_GC_SETTLE_RESET;
  debounce = BZA_GC_DEBOUNCE_RESET;
  p2l_lo = 0;
  p2l_hi = 0;
  tbl_arg = 0;
  irq_enable = 0;
  irq_status = 0;
  for (int s = 0; s < kShards; s++) {
    l2p_lo[s] = l2p_hi[s] = 0;
    head_lo[s] = head_hi[s] = head_stage[s] = head_hold[s] = 0;
    floor_lo[s] = floor_hi[s] = floor_stage[s] = floor_hold[s] = 0;
    max_hold[s] = 0;
  }
  force_q = false;
  floor_write_q = 0;
  for (uint32_t& c : counter) c = 0;
  write_ok = false;
  rdata = 0;
  slverr = false;
  for (auto& q : queue) q.clear();
  log.clear();
  overflow = false;
  tbl_busy = tbl_pending = tbl_refused_write = false;
  tbl_result = 0;
  req_op = req_sb = req_state = req_arg = 0;
  rc_busy = rc_pending = false;
  rc_result = 0;
  rc_sb = 0;
  sync1 = sync2 = true;
  low_count = 0;
  taken = false;
  glitch_q = false;
}

uint32_t Model::status(const Inputs& in) const {
  bool idle = in.er_idle && !in.sc_busy && in.wait_count == 0;
  return uint32_t(in.init_done) | (uint32_t(in.collecting) << 1) | (uint32_t(in.se_busy) << 2) |
         (uint32_t(in.sc_busy) << 3) | (uint32_t(idle) << 4) | (uint32_t(in.floors_ok) << 5) |
         (uint32_t(taken) << 6) | ((in.wait_count & 7) << 8) | ((in.free_count & 0x1FFF) << 16);
}

Decode Model::decode(const Inputs& in) const {
  Decode d;
  uint32_t offset = in.paddr & 0xFFF;
  uint32_t mask = byte_mask(in.pstrb);
  if (offset & 3) return d;
  d.readable = true;
  int group, shard;
  bool upper;
  if (shard_group(offset, &group, &shard, &upper)) {
    d.writable = group != 3;
    switch (group) {
      case 0:
        d.value = upper ? l2p_hi[shard] : l2p_lo[shard];
        break;
      case 1:
        d.value = upper ? head_hold[shard] : head_lo[shard];
        break;
      case 2:
        d.value = upper ? floor_hold[shard] : floor_lo[shard];
        break;
      default:
        d.value = upper ? max_hold[shard] : uint32_t(in.rel_seq_max[shard]);
        break;
    }
    return d;
  }
  if (offset >= BZA_GC_REG_CNT_RELEASES && offset <= BZA_GC_REG_CNT_GLITCHES) {
    d.value = counter[(offset - BZA_GC_REG_CNT_RELEASES) / 4];
    return d;
  }
  auto rw = [&](uint32_t value) {
    d.value = value;
    d.writable = true;
  };
  auto wo = [&]() {
    d.readable = false;
    d.writable = true;
  };
  uint32_t merged;
  switch (offset) {
    case BZA_GC_REG_ID:
      d.value = BZA_GC_ID_VALUE;
      break;
    case BZA_GC_REG_CTRL:
      rw(uint32_t(enable) | (uint32_t(hold) << BZA_GC_CTRL_HOLD_SHIFT));
      break;
    case BZA_GC_REG_STATUS:
      d.value = status(in);
      break;
    case BZA_GC_REG_GC_LOW:
      rw(gc_low);
      break;
    case BZA_GC_REG_GC_HIGH:
      rw(gc_high);
      break;
    case BZA_GC_REG_VICTIM_MAX_VALID:
      rw(victim_max);
      break;
    case BZA_GC_REG_SB_PAGES:
      rw(sb_pages);
      merged = merge(sb_pages, in.pwdata, mask) & BZA_GC_SB_PAGES_MASK;
      d.refused = merged == 0 || merged > BZA_GC_SB_PAGES_MAX || merged % BZA_GC_SB_PAGES_MULTIPLE != 0;
      break;
    case BZA_GC_REG_MAX_INFLIGHT:
      rw(max_inflight);
      merged = merge(max_inflight, in.pwdata, mask) & BZA_GC_MAX_INFLIGHT_MASK;
      d.refused = merged == 0 || merged > BZA_GC_MAX_INFLIGHT_MAX;
      break;
    case BZA_GC_REG_COPY_RETRY:
      rw(copy_retry);
      break;
    case BZA_GC_REG_RESCAN_LIMIT:
      rw(rescan_limit);
      break;
    case BZA_GC_REG_SETTLE:
      rw(settle);
      break;
    case BZA_GC_REG_DEBOUNCE:
      rw(debounce);
      d.refused = (merge(debounce, in.pwdata, mask) & BZA_GC_DEBOUNCE_MASK) == 0;
      break;
    case BZA_GC_REG_P2L_BUF_LO:
      rw(p2l_lo);
      break;
    case BZA_GC_REG_P2L_BUF_HI:
      rw(p2l_hi);
      break;
    case BZA_GC_REG_IRQ_STATUS:
      rw(irq_status);
      break;
    case BZA_GC_REG_IRQ_ENABLE:
      rw(irq_enable);
      break;
    case BZA_GC_REG_ERRLOG_STATUS:
      d.value = log_status();
      break;
    case BZA_GC_REG_ERRLOG_HEAD0:
      d.value = log.empty() ? 0 : log.front().code;
      break;
    case BZA_GC_REG_ERRLOG_HEAD1:
      d.value = log.empty() ? 0 : log.front().info;
      break;
    case BZA_GC_REG_ERRLOG_POP:
      wo();
      break;
    case BZA_GC_REG_TBL_ARG:
      rw(tbl_arg);
      break;
    case BZA_GC_REG_TBL_CMD:
      wo();
      d.refused = tbl_busy;
      break;
    case BZA_GC_REG_TBL_RESULT:
      d.value = tbl_result;
      break;
    case BZA_GC_REG_RECOUNT:
      wo();
      d.refused = rc_busy;
      break;
    case BZA_GC_REG_RECOUNT_RESULT:
      d.value = rc_result;
      break;
    case BZA_GC_REG_OUTSTANDING:
      d.value = (in.ax_outstanding & 0x1F) | ((in.in_use & 0x1FF) << 16);
      break;
    default:
      d.readable = false;
      break;
  }
  return d;
}

void Model::clock(const Inputs& in, uint64_t cycle) {
  // Values of this cycle
  bool setup = in.psel && !in.penable;
  bool access = in.psel && in.penable && ready;
  bool do_write = access && in.pwrite && write_ok;
  bool power_good = sync2;
  bool take = !taken && !power_good && low_count + 1 >= debounce;
  Decode d = decode(in);
  uint32_t offset = in.paddr & 0xFFF;
  uint32_t mask = byte_mask(in.pstrb);
  uint32_t data = in.pwdata & mask;
  bool hold_now = hold;

  // Setup phase response and HI captures
  uint32_t next_rdata = 0;
  bool next_slverr = false;
  bool next_write_ok = false;
  if (setup) {
    bool ok = in.pwrite ? (d.writable && !d.refused) : d.readable;
    next_rdata = (!in.pwrite && ok) ? d.value : 0;
    next_slverr = !ok;
    next_write_ok = in.pwrite && ok;
    int group, shard;
    bool upper;
    if (!in.pwrite && (offset & 3) == 0 && shard_group(offset, &group, &shard, &upper) && !upper) {
      if (group == 1) head_hold[shard] = head_hi[shard];
      if (group == 2) floor_hold[shard] = floor_hi[shard];
      if (group == 3) max_hold[shard] = uint32_t(in.rel_seq_max[shard] >> 32);
    }
  }

  // Write effects
  bool force_next = false;
  uint32_t floor_write_next = 0;
  bool clear_counters = false;
  bool log_pop = false;
  bool log_clear = false;
  uint32_t irq_clear = 0;
  bool tbl_start = false;
  bool rc_start = false;
  if (do_write) {
    int group, shard;
    bool upper;
    if (shard_group(offset, &group, &shard, &upper)) {
      if (group == 0) {
        if (upper)
          l2p_hi[shard] = merge(l2p_hi[shard], data, mask) & BZA_GC_BASE_HI_MASK;
        else
          l2p_lo[shard] = merge(l2p_lo[shard], data, mask) & BZA_GC_BASE_LO_MASK;
      } else if (group == 1) {
        if (upper) {
          head_hi[shard] = merge(head_hi[shard], data, mask);
          head_lo[shard] = head_stage[shard];
        } else {
          head_stage[shard] = merge(head_stage[shard], data, mask);
        }
      } else if (group == 2) {
        if (upper) {
          floor_hi[shard] = merge(floor_hi[shard], data, mask);
          floor_lo[shard] = floor_stage[shard];
          floor_write_next = 1u << shard;
        } else {
          floor_stage[shard] = merge(floor_stage[shard], data, mask);
        }
      }
    } else {
      switch (offset) {
        case BZA_GC_REG_CTRL: {
          uint32_t merged = merge(d.value, data, mask);
          enable = merged & BZA_GC_CTRL_ENABLE_MASK;
          hold = merged & BZA_GC_CTRL_HOLD_MASK;
          force_next = data & BZA_GC_CTRL_FORCE_MASK;
          clear_counters = data & BZA_GC_CTRL_CLEAR_COUNTERS_MASK;
          break;
        }
        case BZA_GC_REG_GC_LOW:
          gc_low = merge(gc_low, data, mask) & BZA_GC_GC_LOW_MASK;
          break;
        case BZA_GC_REG_GC_HIGH:
          gc_high = merge(gc_high, data, mask) & BZA_GC_GC_HIGH_MASK;
          break;
        case BZA_GC_REG_VICTIM_MAX_VALID:
          victim_max = merge(victim_max, data, mask) & BZA_GC_VICTIM_MAX_VALID_MASK;
          break;
        case BZA_GC_REG_SB_PAGES:
          sb_pages = merge(sb_pages, data, mask) & BZA_GC_SB_PAGES_MASK;
          break;
        case BZA_GC_REG_MAX_INFLIGHT:
          max_inflight = merge(max_inflight, data, mask) & BZA_GC_MAX_INFLIGHT_MASK;
          break;
        case BZA_GC_REG_COPY_RETRY:
          copy_retry = merge(copy_retry, data, mask) & BZA_GC_COPY_RETRY_MASK;
          break;
        case BZA_GC_REG_RESCAN_LIMIT:
          rescan_limit = merge(rescan_limit, data, mask) & BZA_GC_RESCAN_LIMIT_MASK;
          break;
        case BZA_GC_REG_SETTLE:
          settle = merge(settle, data, mask) & BZA_GC_SETTLE_MASK;
          break;
        case BZA_GC_REG_DEBOUNCE:
          debounce = merge(debounce, data, mask) & BZA_GC_DEBOUNCE_MASK;
          break;
        case BZA_GC_REG_P2L_BUF_LO:
          p2l_lo = merge(p2l_lo, data, mask) & BZA_GC_BASE_LO_MASK;
          break;
        case BZA_GC_REG_P2L_BUF_HI:
          p2l_hi = merge(p2l_hi, data, mask) & BZA_GC_BASE_HI_MASK;
          break;
        case BZA_GC_REG_IRQ_STATUS:
          irq_clear = data & kIrqMask;
          break;
        case BZA_GC_REG_IRQ_ENABLE:
          irq_enable = merge(irq_enable, data, mask) & kIrqMask;
          break;
        case BZA_GC_REG_ERRLOG_POP:
          log_pop = data & BZA_GC_ERRLOG_POP_POP_MASK;
          log_clear = data & BZA_GC_ERRLOG_POP_CLEAR_OVERFLOW_MASK;
          break;
        case BZA_GC_REG_TBL_ARG:
          tbl_arg = merge(tbl_arg, data, mask) & BZA_GC_TBL_ARG_MASK;
          break;
        case BZA_GC_REG_TBL_CMD:
          tbl_start = true;
          break;
        case BZA_GC_REG_RECOUNT:
          rc_start = true;
          break;
        default:
          break;
      }
    }
  }

  // Table access
  bool refused_write = false;
  bool tbl_done = tbl_busy && in.tb_rsp_valid;
  if (tbl_start) {
    uint32_t op = BZA_GC_FIELD_GET(data, BZA_GC_TBL_CMD_OP);
    refused_write = op == BZA_GC_TBL_OP_WRITE && !hold_now;
    tbl_busy = true;
    tbl_pending = true;
    tbl_refused_write = refused_write;
    tbl_result = BZA_GC_TBL_RESULT_BUSY_MASK;
    req_op = refused_write ? BZA_GC_TBL_OP_READ : op;
    req_sb = BZA_GC_FIELD_GET(data, BZA_GC_TBL_CMD_SB);
    req_state = BZA_GC_FIELD_GET(data, BZA_GC_TBL_CMD_STATE);
    req_arg = sign_extend_arg(tbl_arg);
  } else if (tbl_done) {
    bool changed = in.tb_rsp_ok && (req_op == BZA_GC_TBL_OP_SET || req_op == BZA_GC_TBL_OP_WRITE);
    bool refused = tbl_refused_write || !in.tb_rsp_ok;
    uint32_t state = changed ? req_state : in.tb_rsp_state;
    tbl_busy = false;
    tbl_pending = false;
    tbl_result = (refused ? BZA_GC_TBL_RESULT_REFUSED_MASK : 0) | (state << BZA_GC_TBL_RESULT_STATE_SHIFT) |
                 (in.tb_rsp_count & BZA_GC_TBL_RESULT_COUNT_MASK);
  } else if (tbl_pending && in.tb_ready) {
    tbl_pending = false;
  }

  // Recount
  bool rc_done_now = rc_busy && in.rc_done;
  if (rc_start) {
    rc_busy = true;
    rc_pending = true;
    rc_sb = data & BZA_GC_RECOUNT_SB_MASK;
    rc_result = BZA_GC_RECOUNT_RESULT_BUSY_MASK;
  } else if (rc_done_now) {
    rc_busy = false;
    rc_pending = false;
    rc_result = (in.rc_ok ? 0 : BZA_GC_RECOUNT_RESULT_FAILED_MASK) | (in.rc_count & BZA_GC_RECOUNT_RESULT_COUNT_MASK);
  } else if (rc_pending && in.rc_ready) {
    rc_pending = false;
  }

  // Move the oldest queued error to the log
  // Errors of one cycle go lowest source first. An error that finds its
  // source queue full is lost.
  std::size_t queue_before[kSources];
  for (int s = 0; s < kSources; s++) queue_before[s] = queue[s].size();
  std::size_t log_before = log.size();
  int pick = -1;
  for (int s = 0; s < kSources; s++) {
    if (queue[s].empty()) continue;
    if (pick < 0 || queue[s].front().cause < queue[pick].front().cause) pick = s;
  }
  bool pushed = false;
  bool lost = false;
  LogEntry moved{};
  if (pick >= 0) {
    moved = queue[pick].front();
    queue[pick].pop_front();
    if (log_before < std::size_t(kLogDepth)) {
      pushed = true;
      uint64_t latency = cycle + 1 - moved.cause;
      if (latency > worst_latency) worst_latency = latency;
      if (latency > uint64_t(kVisibleBound)) late_entries++;
    } else {
      lost = true;
    }
  }
  if (log_pop && !log.empty()) log.pop_front();
  if (pushed) {
    log.push_back(moved);
    pushed_total++;
  }
  for (int s = 0; s < kSources; s++) {
    bool valid = s == kCsrSource ? refused_write : in.err_valid[s];
    if (!valid) continue;
    if (queue_before[s] >= std::size_t(kQueueDepth)) {
      lost = true;
      lost_total++;
      continue;
    }
    LogEntry e;
    e.code = s == kCsrSource ? BZA_GC_ERR_WRITE_REFUSED : (in.err_code[s] & 0x1F);
    e.info = s == kCsrSource ? req_sb : in.err_info[s];
    e.cause = cycle;
    e.source = s;
    queue[s].push_back(e);
  }
  if (pick >= 0 && !pushed) lost_total++;
  if (lost)
    overflow = true;
  else if (log_clear)
    overflow = false;

  // Counters
  uint32_t step[kCounters] = {};
  step[kReleases] = uint32_t(popcount4(in.release_lanes));
  for (int c = kSeals; c < kGlitches; c++) step[c] = in.event[c] ? 1 : 0;
  step[kGlitches] = glitch_q ? 1 : 0;
  for (int c = 0; c < kCounters; c++) counter[c] = clear_counters ? 0 : counter[c] + step[c];

  // Power fail
  bool glitch_next = false;
  if (!taken) {
    if (!power_good) {
      low_count++;
      taken = take;
    } else {
      glitch_next = low_count != 0;
      low_count = 0;
    }
  }
  if (take) takes++;
  glitch_q = glitch_next;
  sync2 = sync1;
  sync1 = in.power_fail_n;

  // Interrupt status
  uint32_t set = (pushed ? BZA_GC_IRQ_ERRLOG_MASK : 0) | (lost ? BZA_GC_IRQ_ERRLOG_OVERFLOW_MASK : 0) |
                 (in.event[kStuck] ? BZA_GC_IRQ_STUCK_MASK : 0) |
                 (in.event[kEraseFails] ? BZA_GC_IRQ_ERASE_FAIL_MASK : 0) |
                 (take ? BZA_GC_IRQ_POWER_FAIL_MASK : 0) | (tbl_done ? BZA_GC_IRQ_TABLE_DONE_MASK : 0) |
                 (rc_done_now ? BZA_GC_IRQ_RECOUNT_DONE_MASK : 0);
  irq_status = (irq_status & ~irq_clear) | set;

  // Registered outputs
  force_q = force_next;
  floor_write_q = floor_write_next;
  write_ok = next_write_ok;
  rdata = next_rdata;
  slverr = next_slverr;
  ready = true;
}

}  // namespace gc_csr
