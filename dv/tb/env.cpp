// Top-level test environment

#include "env.h"

#include <algorithm>
#include <cinttypes>
#include <set>

#include "crc32c.h"
#include "regs.h"

namespace bza {

namespace {

VerilatedContext* make_context(int argc, char** argv) {
  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  return context;
}

}  // namespace

Env::Env(const std::string& test, uint64_t seed, int argc, char** argv)
    : rng(seed * 0x9E3779B97F4A7C15ull + 0x1234567ull),
      context(make_context(argc, argv)),
      top(new Vbza_awc_top(context.get())),
      dram(top.get(), rng, report),
      flash(top.get(), rng, report),
      host(top.get(), rng, report),
      apb(top.get(), report) {
  report.test = test;
  report.seed = seed;
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+') plusargs.push_back(argv[i]);

  // Place the table and the ring above 4 GiB, 4 KiB aligned
  l2p_base = ((uint64_t)rng.uniform(0x10, 0x3F) << 32) | ((uint64_t)rng.uniform(0, 0xFFFFF) << 12);
  jnl_base = ((uint64_t)rng.uniform(0x80, 0xFE) << 32) | ((uint64_t)rng.uniform(0, 0xFFFFF) << 12);
  head_off = rng.uniform(0, kRingBeats - 1);
  head_seq = ((uint64_t)rng.uniform(0, 0xFF) << 32) | (0xFFFFFFFFu - rng.uniform(0, 3000));
  dram.ring_base = jnl_base;
  dram.l2p_base = l2p_base;
  flash.next_ppa = 0x01000000u + (rng.uniform(0, 0xFF) << 16);
  tag_counter_ = (uint16_t)rng.uniform(0, 0xFFFF);
  reset_models();
}

Env::~Env() { top->final(); }

// Cycle control

void Env::step() {
  if (!ok()) return;
  if (step_hook) step_hook();
  if (!ok()) return;
  if (in_reset_) {
    host.drive(true);
    flash.drive(true);
    dram.drive(true);
    top->psel = 1;
    top->penable = 1;
    top->pwrite = 1;
    top->paddr = reg::kCtrl;
    top->pwdata = 0xFFFFFFFFu;
    top->pstrb = 0xF;
  } else {
    host.drive(false);
    flash.drive(false);
    dram.drive(false);
    apb.drive();
  }
  top->rst_n = !in_reset_;
  top->power_fail_n = power_good;
  top->clk = 0;
  top->eval();
  report.cycle = cycle;

  if (in_reset_) {
    check_reset_outputs();
  } else {
    host.sample(cycle);
    flash.sample();
    dram.sample();
    apb.sample();
    if (cycle > reset_release_cycle_ + 1 && (!top->axi_bready || !top->axi_rready))
      report.fail("axi_bready=%d axi_rready=%d, both must be high out of reset", top->axi_bready, top->axi_rready);
    if (top->quiesce_done && !quiesce_allowed) report.fail("quiesce_done high without a power failure");
  }

  top->clk = 1;
  top->eval();
  if (!in_reset_) {
    host.update(cycle);
    flash.update(cycle);
    dram.update(cycle);
    apb.update();
    dispatch();
  }
  cycle++;

  bool work = model->busy() || host.queued() != 0;
  if (watchdog_enabled && work && cycle - last_progress_ > watchdog_limit) {
    report.fail("watchdog: no transfer on any port for %" PRIu64 " cycles with %zu commands in flight, %zu "
                "descriptors and %zu GC requests queued, %zu releases expected%s",
                watchdog_limit, model->inflight(), host.queued() - host.gc_queued(), host.gc_queued(),
                model->pending_releases(), model->describe_inflight(4).c_str());
    stop();
  }
  if (cycle >= cycle_limit) {
    report.fail("cycle limit %" PRIu64 " reached", cycle_limit);
    stop();
  }
  if (context->gotFinish() || context->gotError()) {
    report.fail("simulation stopped by an assertion or $finish");
    stop();
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && ok(); i++) step();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  uint64_t end = cycle + timeout;
  while (ok()) {
    if (done()) return true;
    if (cycle >= end) {
      report.fail("timeout after %" PRIu64 " cycles waiting for %s (%zu commands in flight, %zu queued)%s", timeout,
                  what, model->inflight(), host.queued(), model->describe_inflight(4).c_str());
      stop();
      return false;
    }
    step();
  }
  return false;
}

void Env::dispatch() {
  bool progress = host.fired() || flash.fired() || dram.fired();
  if (host.rel_fire) release_log.push_back(ExpectedRelease{host.rel_ppa, host.rel_reason, host.rel_seq});
  if (dispatch_hook) {
    dispatch_hook();
    if (progress) last_progress_ = cycle;
    return;
  }
  if (host.desc_fire) model->on_desc(host.desc, cycle);
  if (host.cpl_shown) model->on_cpl_presented(host.cpl_shown_tag, cycle);
  if (flash.grant_fire) model->on_grant(flash.grant_taken);
  if (flash.req_fire) {
    const ProgRequest& r = flash.request;
    model->on_prog_req(r.ppa, r.lpn, r.htag, r.offset, r.tag, cycle);
  }
  if (flash.cpl_fire && !flash.cpl_stray) model->on_prog_cpl(flash.cpl_tag, flash.cpl_ppa, flash.cpl_fail, cycle);
  if (host.gc_req_fire) model->on_gc_req(host.gc_req, cycle);
  for (const WriteBurst& burst : dram.done_writes) {
    if (burst.id == 0)
      journal_commit(burst);
    else if (burst.id == 1)
      l2p_commit(burst);
    else
      report.fail("write ID %u at 0x%010" PRIx64 " outside a replay", burst.id, burst.addr);
  }
  if (host.cpl_fire) model->on_cpl(host.cpl, cycle);
  if (host.rel_fire) model->on_release(host.rel_ppa, host.rel_reason, host.rel_seq);
  if (host.gc_rsp_fire) model->on_gc_rsp(host.gc_rsp_tag, host.gc_rsp_result);
  if (progress) last_progress_ = cycle;
}

void Env::check_reset_outputs() {
  struct Output {
    const char* name;
    bool high;
  } outputs[] = {
      {"desc_ready", top->desc_ready != 0},     {"cpl_valid", top->cpl_valid != 0},
      {"grant_ready", top->grant_ready != 0},   {"prog_req_valid", top->prog_req_valid != 0},
      {"prog_cpl_ready", top->prog_cpl_ready != 0}, {"rel_valid", top->rel_valid != 0},
      {"gc_req_ready", top->gc_req_ready != 0}, {"gc_rsp_valid", top->gc_rsp_valid != 0},
      {"axi_awvalid", top->axi_awvalid != 0},   {"axi_wvalid", top->axi_wvalid != 0},
      {"axi_bready", top->axi_bready != 0},     {"axi_arvalid", top->axi_arvalid != 0},
      {"axi_rready", top->axi_rready != 0},     {"pready", top->pready != 0},
      {"quiesce_done", top->quiesce_done != 0}, {"irq", top->irq != 0},
  };
  for (const Output& output : outputs)
    if (output.high) {
      report.fail("%s high while rst_n is low", output.name);
      return;
    }
}

// Reset and bring-up

void Env::power_up() {
  top->clk = 0;
  top->rst_n = 1;
  top->power_fail_n = 1;
  top->eval();
  assert_reset();
  run(8);
  release_reset();
}

// Replace the block by a new instance with its own random start state
void Env::replace_dut(uint64_t reset_seed) {
#if VM_COVERAGE
  if (!coverage_file.empty()) {
    std::string base = coverage_file;
    if (base.size() > 4 && base.compare(base.size() - 4, 4, ".dat") == 0) base.resize(base.size() - 4);
    context->coveragep()->write(base + "_dut" + std::to_string(dut_count_) + ".dat");
    context->coveragep()->clear();
  }
#endif
  dut_count_++;
  top->final();
  top.reset();
  context->randSeed((int)(reset_seed & 0x7FFFFFFF) | 1);
  top.reset(new Vbza_awc_top(context.get()));
  dram.attach(top.get());
  flash.attach(top.get());
  host.attach(top.get());
  apb.attach(top.get());
}

// Power the block up again after a cut, with only the ring kept
void Env::power_on(uint64_t reset_seed) {
  std::vector<Beat> ring = dram.ring_image();
  replace_dut(reset_seed);
  powered_off_ = false;
  power_good = true;
  quiesce_allowed = false;
  summary_may_use_reserve = false;
  dram.clear_all();
  dram.load_ring(ring);
  dram.volatile_seed = reset_seed * 0x2545F4914F6CDD1Dull + 1;
  power_up();
}

void Env::assert_reset() {
  in_reset_ = true;
  host.reset();
  flash.reset();
  dram.reset();
  apb.reset();
  host.drive(true);
  flash.drive(true);
  dram.drive(true);
  top->rst_n = 0;
  top->eval();
  report.cycle = cycle;
  check_reset_outputs();
}

void Env::release_reset() {
  in_reset_ = false;
  reset_release_cycle_ = cycle;
  last_progress_ = cycle;
}

void Env::reset_models() {
  model = std::make_unique<RefModel>(report);
  model->strict_release_order = strict_release_order;
  record_log.clear();
  acked_.assign(kRingBeats, 0);
  beat_aw_.assign(kRingBeats, 0);
  journal_dead = false;
  parse_off = head_off;
}

void Env::pick_chunks(size_t count) {
  std::set<uint32_t> picked;
  while (picked.size() < count) picked.insert(rng.uniform(0, (1u << 27) - 1));
  chunks.assign(picked.begin(), picked.end());
  for (size_t i = chunks.size(); i > 1; i--) std::swap(chunks[i - 1], chunks[rng.uniform(0, (uint32_t)i - 1)]);
}

void Env::init_table() {
  for (uint32_t chunk : chunks) {
    for (uint32_t mu = 0; mu < kChunkMus; mu++) {
      uint32_t lpn = (chunk << 5) | mu;
      uint32_t ppa = rng.chance(0.3) ? kPpaNone : next_old_ppa++;
      dram.write_word(l2p_base + 4ull * lpn, ppa);
      model->set_initial(lpn, ppa);
    }
  }
}

bool Env::bring_up(bool enable_intake) {
  apb_write(reg::kL2pBaseLo, (uint32_t)l2p_base & 0xFFFFF000u);
  apb_write(reg::kL2pBaseHi, (uint32_t)(l2p_base >> 32) & 0xFF);
  apb_write(reg::kJnlBaseLo, (uint32_t)jnl_base & 0xFFFFF000u);
  apb_write(reg::kJnlBaseHi, (uint32_t)(jnl_base >> 32) & 0xFF);
  apb_write(reg::kHeadOff, head_off);
  apb_write(reg::kHeadSeqLo, (uint32_t)head_seq);
  apb_write(reg::kHeadSeqHi, (uint32_t)(head_seq >> 32));
  fw_head_off = head_off;

  uint32_t id = apb_read(reg::kId);
  if (id != reg::kIdValue) report.fail("ID reads 0x%08x, expected 0x%08x", id, reg::kIdValue);
  uint32_t base = apb_read(reg::kL2pBaseLo);
  if (base != ((uint32_t)l2p_base & 0xFFFFF000u))
    report.fail("L2P_BASE_LO reads 0x%08x, expected 0x%08x", base, (uint32_t)l2p_base & 0xFFFFF000u);

  // Start a fresh journal at the head
  // The model starts first, because the GC port may take a waiting request
  // before the write returns.
  model->start(head_seq, head_off, 3);
  apb_write(reg::kCtrl, reg::kCtrlInit);
  parse_off = head_off;
  journal_start_off = head_off;
  journal_start_seq = head_seq;
  check_init_pointers();

  if (enable_intake) {
    apb_write(reg::kCtrl, reg::kCtrlIntakeEn);
    uint32_t status = apb_read(reg::kStatus);
    if (!(status & reg::kStatusIntakeOpen)) report.fail("STATUS 0x%08x has INTAKE_OPEN clear after INTAKE_EN", status);
  }
  report.note("bring-up done: L2P_BASE 0x%010" PRIx64 " JNL_BASE 0x%010" PRIx64 " HEAD %u seq 0x%" PRIx64, l2p_base,
              jnl_base, head_off, head_seq);
  return ok();
}

// Check the pointers that INIT sets, read from the fourth cycle after the write
void Env::check_init_pointers() {
  run(2);
  uint32_t tail = apb_read(reg::kTailOff) & 0x3FFF;
  uint64_t next = apb_read64(reg::kNextSeqLo);
  uint32_t durable_off = apb_read(reg::kDurableOff) & 0x3FFF;
  uint64_t durable_seq = apb_read64(reg::kDurableSeqLo);
  uint32_t applied_off = apb_read(reg::kAppliedOff) & 0x3FFF;
  uint64_t applied_seq = apb_read64(reg::kAppliedSeqLo);
  if (tail != head_off || durable_off != head_off || applied_off != head_off)
    report.fail("after INIT TAIL_OFF %u DURABLE_OFF %u APPLIED_OFF %u, expected all %u", tail, durable_off, applied_off,
                head_off);
  if (next != head_seq || applied_seq != head_seq || durable_seq != head_seq - 1)
    report.fail("after INIT NEXT_SEQ 0x%" PRIx64 " APPLIED_SEQ 0x%" PRIx64 " DURABLE_SEQ 0x%" PRIx64
                ", expected 0x%" PRIx64 ", 0x%" PRIx64 " and 0x%" PRIx64,
                next, applied_seq, durable_seq, head_seq, head_seq, head_seq - 1);
}

// Firmware access

uint32_t Env::apb_read(uint16_t addr, bool* slverr) {
  run_until([&] { return !apb.busy(); }, 100, "APB idle");
  apb.start(false, addr, 0, 0);
  run_until([&] { return apb.done; }, 100, "APB read");
  if (slverr) *slverr = apb.slverr;
  return apb.rdata;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  run_until([&] { return !apb.busy(); }, 100, "APB idle");
  apb.start(true, addr, data, strobe);
  run_until([&] { return apb.done; }, 100, "APB write");
  if (apb.slverr) report.fail("APB write of 0x%08x to 0x%03x answered PSLVERR", data, addr);
  return !apb.slverr;
}

uint64_t Env::apb_read64(uint16_t lo) {
  uint64_t low = apb_read(lo);
  uint64_t high = apb_read(lo + 4);
  return low | (high << 32);
}

std::vector<ErrlogEntry> Env::read_errlog() {
  std::vector<ErrlogEntry> entries;
  uint32_t held = apb_read(reg::kErrlogStatus) & 0x1F;
  for (uint32_t i = 0; i < held && ok(); i++) {
    uint32_t head0 = apb_read(reg::kErrlogHead0);
    uint32_t head1 = apb_read(reg::kErrlogHead1);
    apb_write(reg::kErrlogPop, 1);
    entries.push_back(ErrlogEntry{head0 & 0xFF, (head0 >> 8) & 0xFF, head0 >> 16, head1});
  }
  return entries;
}

void Env::checkpoint() {
  uint32_t applied_off = apb_read(reg::kAppliedOff) & 0x3FFF;
  uint64_t applied_seq = apb_read64(reg::kAppliedSeqLo);
  apb_write(reg::kHeadOff, applied_off);
  apb_write(reg::kHeadSeqLo, (uint32_t)applied_seq);
  apb_write(reg::kHeadSeqHi, (uint32_t)(applied_seq >> 32));
  fw_head_off = applied_off;
}

// Traffic

uint16_t Env::next_tag() {
  do {
    tag_counter_++;
  } while (model->tag_in_flight(tag_counter_));
  return tag_counter_;
}

uint8_t Env::next_gc_tag() {
  do {
    gc_tag_counter_++;
  } while (model->gc_tag_in_flight(gc_tag_counter_));
  return gc_tag_counter_;
}

Desc Env::range_desc(bool read, uint32_t chunk, uint32_t offset, uint32_t count) {
  Desc desc;
  desc.read = read;
  desc.tag = next_tag();
  desc.lpn = (chunk << 5) | offset;
  desc.count = count;
  return desc;
}

Desc Env::random_desc(double read_probability, double invalid_probability) {
  bool read = rng.chance(read_probability);
  uint32_t chunk = chunks[rng.uniform(0, (uint32_t)chunks.size() - 1)];
  uint32_t offset, count;
  if (rng.chance(invalid_probability)) {
    switch (rng.uniform(0, 2)) {
      case 0:
        offset = rng.uniform(0, 31);
        count = 0;
        break;
      case 1:
        offset = rng.uniform(0, 31);
        count = rng.uniform(33, 63);
        break;
      default:
        offset = rng.uniform(1, 31);
        count = rng.uniform(33 - offset, 32);
        break;
    }
  } else {
    uint32_t kind = rng.uniform(0, 99);
    count = kind < 40 ? rng.uniform(1, 4) : kind < 70 ? rng.uniform(5, 16) : rng.uniform(17, 32);
    offset = rng.uniform(0, 32 - count);
  }
  return range_desc(read, chunk, offset, count);
}

bool Env::random_gc(GcReq* req, double error_probability) {
  std::vector<uint32_t> lpns = model->mapped_lpns();
  if (lpns.empty()) return false;
  req->tag = next_gc_tag();
  req->lpn = lpns[rng.uniform(0, (uint32_t)lpns.size() - 1)];
  req->src = rng.chance(0.8) ? model->current(req->lpn) : 0x70000000u + rng.uniform(0, 0xFFFF);
  req->dst = rng.chance(error_probability) ? req->src : next_gc_ppa++;
  return true;
}

// Journal and table writes seen at the AXI port

void Env::journal_commit(const WriteBurst& burst) {
  if (burst.error) {
    if (!expect_write_error) report.fail("journal write at 0x%010" PRIx64 " answered SLVERR unexpectedly", burst.addr);
    journal_dead = true;
    return;
  }
  uint32_t first = (uint32_t)((burst.addr - jnl_base) >> 4);
  for (uint32_t i = 0; i < burst.beats; i++) {
    uint32_t offset = (first + i) % kRingBeats;
    uint32_t distance = (offset + kRingBeats - fw_head_off) % kRingBeats;
    uint32_t limit = summary_may_use_reserve ? kRingBeats - 2 : kRingBeats - kSummaryReserve - 2;
    if (distance > limit)
      report.fail("journal write at ring offset %u reaches the %s before head %u", offset,
                  summary_may_use_reserve ? "head" : "summary reserve", fw_head_off);
    acked_[offset] = 1;
    beat_aw_[offset] = burst.aw_cycle;
  }
  if (!journal_dead) parse_journal();
}

void Env::parse_journal() {
  while (acked_[parse_off]) {
    Beat header = dram.read_beat(jnl_base + 16ull * parse_off);
    uint32_t magic = header.w[0] & 0xFF;
    uint32_t length = (header.w[0] >> 12) & 0xFFF;
    if (magic != 0xA7 || length < 2 || length > kMaxRecordBeats) {
      report.fail("journal beat at offset %u is no record header (%08x_%08x_%08x_%08x)", parse_off, header.w[3],
                  header.w[2], header.w[1], header.w[0]);
      journal_dead = true;
      return;
    }
    for (uint32_t i = 0; i < length; i++)
      if (!acked_[(parse_off + i) % kRingBeats]) return;
    Record record;
    record.offset = parse_off;
    record.aw_cycle = beat_aw_[parse_off];
    record.durable_cycle = cycle;
    for (uint32_t i = 0; i < length; i++) {
      uint32_t offset = (parse_off + i) % kRingBeats;
      record.beats.push_back(dram.read_beat(jnl_base + 16ull * offset));
      acked_[offset] = 0;
    }
    uint64_t seq = header.w[2] | ((uint64_t)header.w[3] << 32);
    record_log.push_back(RecordInfo{parse_off, length, seq, cycle});
    model->on_record(record);
    parse_off = (parse_off + length) % kRingBeats;
  }
}

void Env::l2p_commit(const WriteBurst& burst) {
  if (burst.error) {
    if (!expect_write_error) report.fail("L2P write at 0x%010" PRIx64 " answered SLVERR unexpectedly", burst.addr);
    return;
  }
  for (uint32_t i = 0; i < burst.beats; i++) {
    uint64_t addr = burst.addr + 16ull * i;
    for (uint32_t lane = 0; lane < 4; lane++) {
      uint32_t strobe = (burst.strobe[i] >> (4 * lane)) & 0xF;
      if (strobe == 0) continue;
      if (strobe != 0xF) report.fail("L2P write at 0x%010" PRIx64 " lane %u has strobe %x", addr, lane, strobe);
      uint32_t lpn = (uint32_t)((addr - l2p_base) >> 2) + lane;
      model->on_l2p_write(lpn, burst.data[i].w[lane], burst.aw_cycle, cycle);
    }
  }
}

// End of test

bool Env::drain(uint64_t timeout) {
  return run_until(
      [&] { return host.queued() == 0 && model->drained() && dram.idle() && flash.outstanding() == 0; }, timeout,
      "the block to drain");
}

void Env::final_checks(bool registers) {
  if (!ok()) return;
  model->check_drained();
  model->check_table([&](uint32_t lpn) { return dram.read_word(l2p_base + 4ull * lpn); });

  // Walk the ring again from the start of the journal
  uint32_t offset = journal_start_off;
  uint64_t seq = journal_start_seq;
  for (const RecordInfo& info : record_log) {
    Beat header = dram.read_beat(jnl_base + 16ull * offset);
    uint64_t seen = header.w[2] | ((uint64_t)header.w[3] << 32);
    uint32_t length = (header.w[0] >> 12) & 0xFFF;
    if ((header.w[0] & 0xFF) != 0xA7 || seen != seq || info.offset != offset || length != info.length) {
      report.fail("ring walk at offset %u: seq 0x%" PRIx64 " length %u, expected seq 0x%" PRIx64 " length %u", offset,
                  seen, length, seq, info.length);
      break;
    }
    std::vector<uint8_t> bytes;
    for (uint32_t i = 0; i + 1 < length; i++) {
      Beat beat = dram.read_beat(jnl_base + 16ull * ((offset + i) % kRingBeats));
      for (int word = 0; word < 4; word++)
        for (int byte = 0; byte < 4; byte++) bytes.push_back((beat.w[word] >> (8 * byte)) & 0xFF);
    }
    Beat last = dram.read_beat(jnl_base + 16ull * ((offset + length - 1) % kRingBeats));
    if (last.w[0] != crc32c(bytes.data(), bytes.size())) {
      report.fail("ring walk: record seq 0x%" PRIx64 " at offset %u was overwritten", seq, offset);
      break;
    }
    offset = (offset + length) % kRingBeats;
    seq++;
  }
  if (!registers || !ok()) return;

  // Compare the pointer and status registers with the model
  uint32_t tail = apb_read(reg::kTailOff) & 0x3FFF;
  uint64_t next = apb_read64(reg::kNextSeqLo);
  uint32_t durable_off = apb_read(reg::kDurableOff) & 0x3FFF;
  uint64_t durable_seq = apb_read64(reg::kDurableSeqLo);
  uint32_t applied_off = apb_read(reg::kAppliedOff) & 0x3FFF;
  uint64_t applied_seq = apb_read64(reg::kAppliedSeqLo);
  if (tail != model->tail_offset() || durable_off != tail || applied_off != tail)
    report.fail("TAIL_OFF %u DURABLE_OFF %u APPLIED_OFF %u, expected all %u", tail, durable_off, applied_off,
                model->tail_offset());
  if (next != model->next_seq() || applied_seq != next)
    report.fail("NEXT_SEQ 0x%" PRIx64 " APPLIED_SEQ 0x%" PRIx64 ", expected both 0x%" PRIx64, next, applied_seq,
                model->next_seq());
  if (durable_seq != model->next_seq() - 1)
    report.fail("DURABLE_SEQ 0x%" PRIx64 ", expected the last record 0x%" PRIx64, durable_seq, model->next_seq() - 1);
  uint32_t status = apb_read(reg::kStatus);
  if (reg::status_slots(status) != 0 || reg::status_backlog(status) != 0 || (status & reg::kStatusFatal))
    report.fail("STATUS 0x%08x after drain: slots %u backlog %u fatal %u", status, reg::status_slots(status),
                reg::status_backlog(status), (status >> 4) & 1);
  uint32_t outstanding = apb_read(reg::kOutstanding);
  uint32_t rows = apb_read(reg::kRowsFree) & 0x3FF;
  if ((outstanding & 0x1F1F) != 0 || rows != 512)
    report.fail("OUTSTANDING 0x%08x ROWS_FREE %u after drain, expected 0 and 512", outstanding, rows);
  uint32_t writes = apb_read(reg::kCntWrites);
  uint32_t reads = apb_read(reg::kCntReads);
  uint32_t invalid = apb_read(reg::kCntInvalid);
  uint32_t commits = apb_read(reg::kCntCommits);
  if (writes != (uint32_t)model->counter_writes || reads != (uint32_t)model->counter_reads ||
      invalid != (uint32_t)model->counter_invalid || commits != (uint32_t)model->counter_commits)
    report.fail("counters writes/reads/invalid/commits %u/%u/%u/%u, expected %u/%u/%u/%u", writes, reads, invalid,
                commits, (uint32_t)model->counter_writes, (uint32_t)model->counter_reads,
                (uint32_t)model->counter_invalid, (uint32_t)model->counter_commits);
}

int Env::finish() {
  if (report.failed()) {
    printf("RESULT FAIL %s seed=%" PRIu64 " cycles=%" PRIu64 " errors=%d\n", report.test.c_str(), report.seed, cycle,
           report.errors);
    return 1;
  }
  printf("RESULT PASS %s seed=%" PRIu64 " cycles=%" PRIu64 "\n", report.test.c_str(), report.seed, cycle);
  return 0;
}

}  // namespace bza
