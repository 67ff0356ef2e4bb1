// Four shards under the collector

#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

namespace bza {
namespace sys {

namespace {

uint64_t region(Rng& rng, uint32_t high) {
  return ((uint64_t)high << 32) | ((uint64_t)rng.uniform(0, 0xFFF) << 20) | ((uint64_t)rng.uniform(0, 0xFF) << 12);
}

}  // namespace

// Construction

Bench::Bench(const std::string& test, uint64_t seed_, int argc, char** argv)
    : rng(seed_ * 0x9E3779B97F4A7C15ull + 0x5157ull), seed(seed_), context(new VerilatedContext) {
  report.test = test;
  report.seed = seed;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+') plusargs_.push_back(argv[i]);
  if (test == "sys_long") {
    knobs.cuts = 12;
    knobs.gc_resets = 3;
  }

  // Read knob overrides
  auto number = [&](const char* name, double fallback) {
    std::string key = std::string("+") + name + "=";
    for (const std::string& arg : plusargs_)
      if (!arg.compare(0, key.size(), key)) return strtod(arg.c_str() + key.size(), nullptr);
    return fallback;
  };
#define BZA_KNOB(name) knobs.name = (decltype(knobs.name))number(#name, (double)knobs.name)
  BZA_KNOB(sb_pages);
  BZA_KNOB(chunks);
  BZA_KNOB(spare);
  BZA_KNOB(gc_low);
  BZA_KNOB(gc_high);
  BZA_KNOB(settle);
  BZA_KNOB(segment_erases);
  BZA_KNOB(cuts);
  BZA_KNOB(gc_resets);
  BZA_KNOB(hard_share);
  BZA_KNOB(host_inflight);
  BZA_KNOB(max_mus);
  BZA_KNOB(host_gap);
  BZA_KNOB(read_share);
  BZA_KNOB(read_inflight);
  BZA_KNOB(dram_latency);
  BZA_KNOB(backpressure);
  BZA_KNOB(prog_min);
  BZA_KNOB(prog_max);
  BZA_KNOB(prog_fail);
  BZA_KNOB(copy_min);
  BZA_KNOB(copy_max);
  BZA_KNOB(copy_fail);
  BZA_KNOB(copy_read_fail);
  BZA_KNOB(erase_fail);
  BZA_KNOB(load_latency);
  BZA_KNOB(erase_latency);
  BZA_KNOB(nand_min);
  BZA_KNOB(nand_max);
  BZA_KNOB(fence_max);
  BZA_KNOB(checkpoint_interval);
  BZA_KNOB(enable_in_replay);
  BZA_KNOB(reset_wait);
  BZA_KNOB(reset_hunt);
  BZA_KNOB(old_cpl_delay);
  BZA_KNOB(answer_hold);
  BZA_KNOB(segment_limit);
  BZA_KNOB(cycle_limit);
#undef BZA_KNOB

  // Place the tables, the rings and the summary buffer apart
  memory.reset(new Memory);
  p2l_buf = region(rng, rng.uniform(0x02, 0x0F));
  for (int s = 0; s < kShards; s++) {
    shards.emplace_back(new Shard(*this, s));
    Shard& shard = *shards.back();
    shard.l2p_base = region(rng, 0x10 + 0x10 * s + rng.uniform(0, 0xF));
    shard.jnl_base = region(rng, 0x80 + 0x10 * s + rng.uniform(0, 0xF));
    shard.head_off = rng.uniform(0, kRingBeats - 1);
    shard.head_seq = ((uint64_t)rng.uniform(0, 0xFF) << 32) | (0xFFFFFFFFu - rng.uniform(0, 3000));
    shard.tag_counter = (uint16_t)rng.uniform(0, 0xFFFF);
    shard.acked.assign(kRingBeats, 0);
  }
  blocks_.resize(kBlocks);
  new_top(seed);
}

Bench::~Bench() {
  if (top) top->final();
}

// Build a new model of the design, whose state starts random
void Bench::new_top(uint64_t reset_seed) {
  if (top) top->final();
  top.reset();
  context->randReset(2);
  context->randSeed((int)(reset_seed & 0x7FFFFFFF));
  top.reset(new Vbza_sys_tb(context.get()));

#define BZA_BIND_PIN(S, name) shard.pins.name = &top->s##S##_##name;
  {
    Shard& shard = *shards[0];
    BZA_SHARD_PINS(BZA_BIND_PIN, 0)
  }
  {
    Shard& shard = *shards[1];
    BZA_SHARD_PINS(BZA_BIND_PIN, 1)
  }
  {
    Shard& shard = *shards[2];
    BZA_SHARD_PINS(BZA_BIND_PIN, 2)
  }
  {
    Shard& shard = *shards[3];
    BZA_SHARD_PINS(BZA_BIND_PIN, 3)
  }
#undef BZA_BIND_PIN

  for (auto& owned : shards) {
    Shard& shard = *owned;
    ShardPins& p = shard.pins;
    ReadPins pins{p.axi_arvalid, p.axi_arready, p.axi_arid,    p.axi_araddr, p.axi_arlen,  p.axi_arsize,
                  p.axi_arburst, p.axi_arlock,  p.axi_arcache, p.axi_arprot, p.axi_rvalid, p.axi_rid,
                  &(*p.axi_rdata)[0], p.axi_rresp, p.axi_rlast, p.axi_rready};
    static const char* names[] = {"shard 0", "shard 1", "shard 2", "shard 3"};
    shard.read.reset(new ReadPort(names[shard.index], pins, *memory, rng, report));
    shard.read->latency = knobs.dram_latency;
    shard.read->backpressure = knobs.backpressure;
  }
  ReadPins gc_pins{&top->gc_axi_arvalid, &top->gc_axi_arready, &top->gc_axi_arid,   &top->gc_axi_araddr,
                   &top->gc_axi_arlen,   &top->gc_axi_arsize,  &top->gc_axi_arburst, &top->gc_axi_arlock,
                   &top->gc_axi_arcache, &top->gc_axi_arprot,  &top->gc_axi_rvalid,  &top->gc_axi_rid,
                   &top->gc_axi_rdata[0], &top->gc_axi_rresp,  &top->gc_axi_rlast,   &top->gc_axi_rready};
  gc_port.reset(new ReadPort("collector", gc_pins, *memory, rng, report));
  gc_port->latency = knobs.dram_latency;
  gc_port->backpressure = knobs.backpressure;
}

// Cycle control

void Bench::step() {
  if (!ok()) return;
  drive_inputs();
  top->clk = 0;
  top->eval();
  report.cycle = cycle;
  sample_outputs();
  top->clk = 1;
  top->eval();
  update_models();
  cycle++;

  bool work = !flash_jobs_.empty() || !nand_reads.empty();
  for (auto& shard : shards) work = work || !shard->commands.empty() || !shard->programs.empty();
  if (work && cycle - last_progress_ > 50000) {
    report.fail("watchdog: no transfer for 50000 cycles with work outstanding");
    describe();
    stop();
  }
  if (cycle >= knobs.cycle_limit) {
    report.fail("cycle limit %" PRIu64 " reached", knobs.cycle_limit);
    stop();
  }
  if (context->gotFinish() || context->gotError()) {
    report.fail("simulation stopped by an assertion or $finish");
    stop();
  }
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  uint64_t end = cycle + timeout;
  while (ok()) {
    if (done()) return true;
    if (cycle >= end) {
      report.fail("timeout after %" PRIu64 " cycles waiting for %s", timeout, what);
      describe();
      stop();
      return false;
    }
    step();
  }
  return false;
}

void Bench::describe() {
  report.note("pool %zu, host open %zu, GC open %d, seal queue %zu, free expected %zu, flash jobs %zu, fence %d",
              pool_.size(), host_open_.size(), gc_open_ == kNone ? -1 : (int)gc_open_, seal_queue_.size(),
              free_expected_.size(), flash_jobs_.size(), fence_seen_);
  for (auto& shard : shards) {
    report.note("  shard %d: %zu commands, %zu programs, grant hold %d, replaying %d, %zu replay releases left",
                shard->index, shard->commands.size(), shard->programs.size(), shard->grant_hold, shard->replaying,
                shard->replay_left);
    int shown = 0;
    for (const auto& entry : shard->commands)
      if (shown++ < 4)
        report.note("    tag 0x%04x %s LPN 0x%08x count %u accepted %" PRIu64, entry.first,
                    entry.second.desc.read ? "read" : "write", entry.second.desc.lpn, entry.second.desc.count,
                    entry.second.accept_cycle);
  }
  for (uint32_t sb : declared_) {
    const Superblock& block = blocks_[sb];
    report.note("  superblock %u kind %d sealed %d free %d erasing %d bad %d granted %u next %u owed %" PRId64, sb,
                (int)block.kind, block.sealed, block.free_queued, block.erasing, block.bad, block.granted,
                block.next_offset, block.owed);
  }
}

// Inputs for the next edge

void Bench::drive_inputs() {
  top->awc_rst_n = !resetting_awc;
  top->gc_rst_n = !resetting_gc;
  for (auto& shard : shards) shard->drive();

  top->gc_power_fail_n = power_good;
  if (resetting_gc) {
    top->gc_seal_valid = 0;
    top->gc_seal_sb = 0;
    top->gc_seal_count = 0;
    top->gc_free_ready = 0;
    top->gc_grant_valid = 0;
    top->gc_grant_ppa = 0;
    top->gc_bad_ready = 0;
    top->gc_fcmd_ready = 0;
    top->gc_fcpl_valid = 0;
    top->gc_fcpl_tag = 0;
    top->gc_fcpl_status = 0;
    top->gc_fence_ack = 0;
    gc_port->idle();
    gc_apb_ = ApbMaster{};
  } else {
    drive_allocator();
    drive_collector_flash();
    drive_fence();
    gc_port->drive(cycle);
  }
  drive_apb(gc_apb_, &top->gc_psel, &top->gc_penable, &top->gc_pwrite, &top->gc_paddr, &top->gc_pwdata,
            &top->gc_pstrb, &top->gc_pprot);
}

void Bench::drive_apb(ApbMaster& master, CData* psel, CData* penable, CData* pwrite, SData* paddr, IData* pwdata,
                      CData* pstrb, CData* pprot) {
  *psel = master.phase != 0;
  *penable = master.phase == 2;
  *pwrite = master.write;
  *paddr = master.addr;
  *pwdata = master.write ? master.data : 0;
  *pstrb = master.write ? 0xF : 0;
  *pprot = 0;
}

// Grant a host PPA from an open superblock, keeping two superblocks for the collector
uint32_t Bench::take_host_ppa() {
  std::vector<uint32_t> open;
  for (uint32_t sb : host_open_)
    if (blocks_[sb].next_offset < knobs.sb_pages) open.push_back(sb);
  if (open.size() < 2 && pool_.size() > 2) {
    uint32_t sb = pool_.front();
    pool_.pop_front();
    open_block(sb, Superblock::kHost);
    open.push_back(sb);
  }
  while (!open.empty()) {
    size_t pick = rng.uniform(0, (uint32_t)open.size() - 1);
    uint32_t offset = pick_offset(open[pick]);
    if (offset != kNone) return make_ppa(open[pick], offset);
    open.erase(open.begin() + pick);
  }
  return kNone;
}

uint32_t Bench::pick_offset(uint32_t sb) {
  Superblock& block = blocks_[sb];
  while (block.next_offset < knobs.sb_pages && bad_ppas.count(make_ppa(sb, block.next_offset))) block.next_offset++;
  if (block.next_offset >= knobs.sb_pages) {
    try_seal(sb);
    return kNone;
  }
  return block.next_offset++;
}

void Bench::open_block(uint32_t sb, Superblock::Kind kind) {
  Superblock& block = blocks_[sb];
  if (block.erases) (kind == Superblock::kHost ? reopened_host_ : reopened_gc_)++;
  block.kind = kind;
  block.next_offset = 0;
  block.granted = 0;
  block.programmed = 0;
  block.sealed = false;
  block.sealing = false;
  block.summary.assign(knobs.sb_pages, kNone);
  for (uint32_t offset = 0; offset < knobs.sb_pages; offset++) bad_ppas.erase(make_ppa(sb, offset));
  if (kind == Superblock::kHost)
    host_open_.push_back(sb);
  else
    gc_open_ = sb;
}

void Bench::drive_allocator() {
  // Grant collector destinations from the GC open superblock
  if (!gc_grant_hold_ && !rng.chance(knobs.backpressure)) {
    bool need = gc_open_ == kNone || blocks_[gc_open_].next_offset >= knobs.sb_pages;
    if (need && gc_open_ != kNone) {
      pick_offset(gc_open_);
      if (blocks_[gc_open_].next_offset >= knobs.sb_pages) gc_open_ = kNone;
    }
    if (gc_open_ == kNone && !pool_.empty()) {
      uint32_t sb = pool_.front();
      pool_.pop_front();
      open_block(sb, Superblock::kCollector);
    }
    if (gc_open_ != kNone) {
      uint32_t offset = pick_offset(gc_open_);
      if (offset != kNone) {
        gc_grant_hold_ = true;
        gc_grant_ppa_ = make_ppa(gc_open_, offset);
      }
    }
  }
  top->gc_grant_valid = gc_grant_hold_;
  top->gc_grant_ppa = gc_grant_ppa_;

  // Seal full superblocks
  if (!seal_hold_ && !seal_queue_.empty() && !rng.chance(knobs.backpressure)) seal_hold_ = true;
  top->gc_seal_valid = seal_hold_;
  top->gc_seal_sb = seal_hold_ ? seal_queue_.front() : 0;
  top->gc_seal_count = seal_hold_ ? blocks_[seal_queue_.front()].granted : 0;

  // Take free superblocks while the pool is short
  free_ready_ = (pool_.size() < 4 || take_all_free_) && !rng.chance(knobs.backpressure);
  top->gc_free_ready = free_ready_;
  bad_ready_ = !rng.chance(knobs.backpressure);
  top->gc_bad_ready = bad_ready_;
}

void Bench::drive_collector_flash() {
  fcmd_ready_ = !rng.chance(knobs.backpressure);
  top->gc_fcmd_ready = fcmd_ready_;
  if (!fcpl_hold_ && !rng.chance(knobs.backpressure)) {
    std::vector<size_t> due;
    for (size_t i = 0; i < flash_jobs_.size(); i++)
      if (flash_jobs_[i].due <= cycle) due.push_back(i);
    if (!due.empty()) hold_completion(due[rng.uniform(0, (uint32_t)due.size() - 1)]);
  }
  top->gc_fcpl_valid = fcpl_hold_;
  top->gc_fcpl_tag = fcpl_job_.tag;
  top->gc_fcpl_status = fcpl_job_.status;
}

void Bench::hold_completion(size_t index) {
  fcpl_job_ = flash_jobs_[index];
  flash_jobs_.erase(flash_jobs_.begin() + index);
  fcpl_hold_ = true;

  // The sequencer writes the summary into the buffer before it completes
  if (fcpl_job_.op == 0) {
    const Superblock& block = blocks_[fcpl_job_.sb];
    for (uint32_t offset = 0; offset < knobs.sb_pages; offset++)
      memory->write_word(p2l_buf + 4ull * offset, offset < block.summary.size() ? block.summary[offset] : kNone);
  }
}

bool Bench::old_tag_outstanding(uint16_t tag) const {
  for (const FlashJob& job : flash_jobs_)
    if (job.generation != generation_ && job.tag == tag) return true;
  return fcpl_hold_ && fcpl_job_.generation != generation_ && fcpl_job_.tag == tag;
}

// The fence waits for every host read taken before the request and its NAND reads
void Bench::drive_fence() {
  bool clear = true;
  if (fence_seen_) {
    for (auto& shard : shards)
      for (const auto& entry : shard->commands)
        if (entry.second.desc.read && entry.second.accept_cycle < fence_rise_) clear = false;
    for (const NandRead& read : nand_reads)
      if (read.accept_cycle < fence_rise_) clear = false;
  }
  fence_ack_ = fence_seen_ && cycle >= fence_due_ && clear;
  top->gc_fence_ack = fence_ack_;
}

// Outputs before the edge

void Bench::sample_outputs() {
  for (auto& shard : shards) shard->sample();
  GcSampled& s = gnow_;
  s = GcSampled{};
  if (resetting_gc) return;
  s.seal = seal_hold_ && top->gc_seal_ready;
  s.free = top->gc_free_valid && free_ready_;
  s.free_sb = top->gc_free_sb;
  s.gc_grant = gc_grant_hold_ && top->gc_grant_ready;
  s.bad = top->gc_bad_valid && bad_ready_;
  s.bad_ppa = top->gc_bad_ppa;
  s.fcmd = top->gc_fcmd_valid && fcmd_ready_;
  s.fcmd_op = top->gc_fcmd_op;
  s.fcmd_tag = top->gc_fcmd_tag;
  s.fcmd_src = top->gc_fcmd_src;
  s.fcmd_dst = top->gc_fcmd_dst;
  s.fcpl = fcpl_hold_ && top->gc_fcpl_ready;
  s.fence_req = top->gc_fence_req;
  gc_port->sample();
  apb_sample(gc_apb_, top->gc_pready, top->gc_prdata, top->gc_pslverr);
}

void Bench::apb_sample(ApbMaster& master, bool pready, uint32_t prdata, bool pslverr) {
  if (master.phase != 2) return;
  master.complete = pready;
  master.rdata = prdata;
  master.slverr = pslverr;
}

// Transfers taken at the edge

void Bench::update_models() {
  for (auto& shard : shards) shard->update();
  if (resetting_gc) return;
  const GcSampled& s = gnow_;
  if (s.seal || s.free || s.gc_grant || s.bad || s.fcmd || s.fcpl || gc_port->fired()) last_progress_ = cycle;

  if (gc_apb_.phase == 1) {
    gc_apb_.phase = 2;
  } else if (gc_apb_.phase == 2 && gc_apb_.complete) {
    gc_apb_.phase = 0;
    gc_apb_.done = true;
  }
  gc_port->update(cycle);
  if (s.seal) on_seal(seal_queue_.front());
  if (s.free) on_free(s.free_sb);
  if (s.gc_grant) on_gc_grant(gc_grant_ppa_);
  if (s.bad) {
    if (!bad_ppas.count(s.bad_ppa))
      report.fail("bad-page output gives PPA 0x%08x, which was neither retired nor a failed copy destination",
                  s.bad_ppa);
  }
  if (s.fcmd) on_fcmd(s.fcmd_op, s.fcmd_tag, s.fcmd_src, s.fcmd_dst);
  if (s.fcpl) {
    fcpl_hold_ = false;
    on_fcpl(fcpl_job_);
  }
  update_fence();
  update_nand();
}

void Bench::update_nand() {
  for (auto it = nand_reads.begin(); it != nand_reads.end();) {
    if (it->due > cycle) {
      ++it;
      continue;
    }
    auto page = pages.find(it->ppa);
    if (page == pages.end() || !page->second.programmed)
      report.fail("data corruption: NAND read of PPA 0x%08x for LPN 0x%08x finds an erased page", it->ppa, it->lpn);
    else if (!page->second.good || page->second.lpn != it->lpn)
      report.fail("data corruption: NAND read of PPA 0x%08x for LPN 0x%08x finds LPN 0x%08x (good %d)", it->ppa,
                  it->lpn, page->second.lpn, page->second.good);
    counts.nand_reads++;
    it = nand_reads.erase(it);
  }
}

// Releases, remaps and answers on the lanes

void Bench::on_release(Shard& shard, uint32_t ppa, uint32_t reason, uint64_t seq) {
  counts.releases++;
  shard.delivered.insert({seq, ppa});

  // Releases of replayed records may trail the end of replay
  auto expected = shard.replay_releases.find({seq, ppa});
  if (expected != shard.replay_releases.end() && expected->second > 0) {
    expected->second--;
    shard.replay_left--;
    counts.replay_releases++;
  } else if (shard.replaying) {
    report.fail("data corruption: shard %d replay released PPA 0x%08x reason %u seq 0x%" PRIx64
                ", which no replayed record releases",
                shard.index, ppa, reason, seq);
  } else {
    shard.model->on_release(ppa, reason, seq);
  }
  Superblock& block = blocks_[sb_of(ppa)];
  if (!block.declared || block.kind == Superblock::kUnused)
    report.fail("shard %d released PPA 0x%08x (reason %u seq 0x%" PRIx64 ") into superblock %u, which holds no data",
                shard.index, ppa, reason, seq, sb_of(ppa));
  block.owed--;
  if (reason == kRelRetired) bad_ppas.insert(ppa);
}

void Bench::on_remap_req(Shard& shard, const GcReq& req, bool to_model) {
  if (stale_tags_.count({shard.index, req.tag}))
    report.fail("GC tag %u reused: shard %d takes a remap with it while the shard still holds the remap of that tag "
                "from before collector reset %u",
                req.tag, shard.index, generation_);
  if (to_model) shard.model->on_gc_req(req, cycle);
  CopyEntry& entry = entries_[req.tag];
  if (!entry.used || !entry.passed || entry.requested || entry.src != req.src || entry.dst != req.dst) {
    report.fail("shard %d remap tag %u LPN 0x%08x src 0x%08x dst 0x%08x matches no passed copy", shard.index, req.tag,
                req.lpn, req.src, req.dst);
    return;
  }
  entry.requested = true;
  auto page = pages.find(req.src);
  if (page == pages.end() || page->second.lpn != global_lpn(shard.index, req.lpn))
    report.fail("shard %d remap tag %u names LPN 0x%08x, but source 0x%08x holds global LPN 0x%08x", shard.index,
                req.tag, req.lpn, req.src, page == pages.end() ? kNone : page->second.lpn);
}

void Bench::on_remap_rsp(Shard& shard, uint8_t tag, uint32_t result) {
  shard.model->on_gc_rsp(tag, result);

  // An answer to a remap from before a collector reset must find its tag unused
  // by the new collector, or it is taken for the new copy's answer.
  if (stale_tags_.erase({shard.index, tag})) {
    counts.old_answers++;
    stale_since_poll_++;
    report.note("shard %d answers GC tag %u from before collector reset %u, %" PRIu64 " copies since the reset",
                shard.index, tag, generation_, counts.copies - copies_at_reset_);
    const CopyEntry& entry = entries_[tag];
    auto page = entry.used ? pages.find(entry.src) : pages.end();
    if (entry.used && entry.passed && page != pages.end() && shard_of(page->second.lpn) == shard.index)
      report.fail("GC tag %u reused: shard %d answers the remap from before collector reset %u while the new copy "
                  "with that tag waits for its answer from the same shard",
                  tag, shard.index, generation_);
    return;
  }
  CopyEntry& entry = entries_[tag];
  if (!entry.used || !entry.requested) {
    report.fail("shard %d remap answer for tag %u, which has no request", shard.index, tag);
    return;
  }
  if (result == kGcLanded) {
    counts.landed++;
  } else if (result == kGcDropped) {
    counts.dropped++;
  } else {
    counts.errors++;
    blocks_[sb_of(entry.dst)].owed--;
  }
  entry = CopyEntry{};
}

// Allocator streams

void Bench::fill_summary(uint32_t ppa, uint32_t global) {
  Superblock& block = blocks_[sb_of(ppa)];
  uint32_t offset = ppa & 0xFFFFF;
  if (offset < block.summary.size()) block.summary[offset] = global;
}

void Bench::try_seal(uint32_t sb) {
  Superblock& block = blocks_[sb];
  if (block.sealing || block.sealed || block.kind == Superblock::kUnused || block.next_offset < knobs.sb_pages ||
      block.programmed < block.granted)
    return;
  for (auto& shard : shards)
    if (shard->grant_hold && sb_of(shard->grant_ppa) == sb) return;
  if (gc_grant_hold_ && sb_of(gc_grant_ppa_) == sb) return;
  block.sealing = true;
  seal_queue_.push_back(sb);
}

void Bench::on_seal(uint32_t sb) {
  seal_hold_ = false;
  seal_queue_.pop_front();
  Superblock& block = blocks_[sb];
  block.sealed = true;
  block.sealing = false;
  counts.seals++;
  host_open_.erase(std::remove(host_open_.begin(), host_open_.end(), sb), host_open_.end());
  if (gc_open_ == sb) gc_open_ = kNone;
}

void Bench::on_free(uint32_t sb) {
  counts.freed++;
  // The free FIFO keeps the order of its pushes
  auto queued = std::find(free_expected_.begin(), free_expected_.end(), sb);
  if (queued == free_expected_.end()) {
    report.fail("free output offers superblock %u, which was neither declared FREE nor erased", sb);
    return;
  }
  if (queued != free_expected_.begin())
    report.fail("free output offers superblock %u ahead of superblock %u, which became FREE first", sb,
                free_expected_.front());
  free_expected_.erase(queued);
  Superblock& block = blocks_[sb];
  block.free_queued = false;
  if (block.owed != 0) report.fail("superblock %u offered with %" PRId64 " PPAs still owed", sb, block.owed);
  pool_.push_back(sb);
}

void Bench::on_gc_grant(uint32_t ppa) {
  gc_grant_hold_ = false;
  Superblock& block = blocks_[sb_of(ppa)];
  block.granted++;
  block.owed++;
  if (block.erases) counts.reused_gc++;
}

// Collector flash commands

void Bench::on_fcmd(uint8_t op, uint16_t tag, uint32_t src, uint32_t dst) {
  if (old_tag_outstanding(tag))
    report.fail("flash tag 0x%03x reused: the collector issues op %u with it while the sequencer still holds the "
                "command of that tag from before collector reset %u",
                tag, op, generation_);
  FlashJob job;
  job.generation = generation_;
  job.tag = tag;
  job.op = op;
  job.sb = sb_of(src);
  job.src = src;
  job.dst = dst;
  if (op == 0) {
    if (tag != 0x100 || load_out_ || (src & 0xFFFFF) || dst != 0)
      report.fail("LOAD_P2L tag 0x%03x src 0x%08x dst 0x%08x (one outstanding: %d)", tag, src, dst, load_out_);
    if (!blocks_[job.sb].sealed) report.fail("LOAD_P2L of superblock %u, which is not sealed", job.sb);
    load_out_ = true;
    job.due = cycle + knobs.load_latency;
    counts.loads++;
  } else if (op == 1) {
    CopyEntry& entry = entries_[tag & 0xFF];
    if (tag >= 0x100) report.fail("COPY with tag 0x%03x", tag);
    counts.copies++;
    if (entry.used && entry.copying) {
      report.fail("COPY tag %u issued while its entry is busy", tag);
    } else if (entry.used) {
      if (entry.src != src) report.fail("reissued COPY tag %u has src 0x%08x, expected 0x%08x", tag, src, entry.src);
    } else {
      entry = CopyEntry{};
      entry.used = true;
      entry.src = src;
    }
    entry.dst = dst;
    entry.copying = true;
    auto page = pages.find(src);
    if (page == pages.end() || !page->second.programmed || !page->second.good)
      report.fail("COPY tag %u from PPA 0x%08x, which holds no data", tag, src);
    if (!blocks_[sb_of(src)].sealed)
      report.fail("COPY tag %u from PPA 0x%08x of superblock %u, which is not sealed", tag, src, sb_of(src));
    if (pages.count(dst) && pages[dst].programmed)
      report.fail("COPY tag %u to PPA 0x%08x, which holds data", tag, dst);
    Superblock& target = blocks_[sb_of(dst)];
    if (target.kind != Superblock::kCollector || target.sealed)
      report.fail("COPY destination 0x%08x is not in the GC open superblock", dst);
    fill_summary(dst, page == pages.end() ? kNone : page->second.lpn);
    target.programmed++;
    try_seal(sb_of(dst));
    job.due = cycle + rng.uniform(knobs.copy_min, knobs.copy_max);
    job.status = rng.chance(knobs.copy_read_fail) ? 1 : rng.chance(knobs.copy_fail) ? 2 : 0;
  } else if (op == 2) {
    if (tag != 0x101 || erase_out_ || (src & 0xFFFFF) || dst != 0)
      report.fail("ERASE tag 0x%03x src 0x%08x dst 0x%08x (one outstanding: %d)", tag, src, dst, erase_out_);
    erase_out_ = true;
    counts.erases++;
    check_erase(job.sb);

    // The superblock loses its data at the command
    Superblock& block = blocks_[job.sb];
    for (uint32_t offset = 0; offset < knobs.sb_pages; offset++) pages.erase(make_ppa(job.sb, offset));
    block.summary.assign(knobs.sb_pages, kNone);
    block.erasing = true;
    job.due = cycle + knobs.erase_latency;
    job.status = rng.chance(knobs.erase_fail) ? 3 : 0;
  } else {
    report.fail("flash command with op %u", op);
    return;
  }
  flash_jobs_.push_back(job);
}

void Bench::on_fcpl(const FlashJob& job) {
  // A completion from before a collector reset changes nothing the new
  // collector owns, and no new command may hold its tag.
  if (job.generation != generation_) {
    counts.old_completions++;
    stale_since_poll_++;
    const CopyEntry& entry = entries_[job.tag & 0xFF];
    bool clash = job.op == 0 ? load_out_ : job.op == 2 ? erase_out_ : entry.used && entry.copying;
    if (clash)
      report.fail("flash tag 0x%03x reused: its completion from before collector reset %u arrives while the new "
                  "command with that tag is outstanding",
                  job.tag, job.generation + 1);
    return;
  }
  if (job.op == 0) {
    load_out_ = false;
  } else if (job.op == 1) {
    CopyEntry& entry = entries_[job.tag & 0xFF];
    entry.copying = false;
    if (job.status == 0) {
      pages[entry.dst] = pages[entry.src];
      entry.passed = true;
    } else if (job.status == 1) {
      counts.copy_read_fails++;
      blocks_[sb_of(entry.dst)].owed--;
      fill_summary(entry.dst, kNone);
      entry = CopyEntry{};
    } else {
      Page& page = pages[entry.dst];
      page.programmed = true;
      page.good = false;
      bad_ppas.insert(entry.dst);
      fill_summary(entry.dst, kNone);
      blocks_[sb_of(entry.dst)].owed--;
      counts.copy_program_fails++;
      // Past COPY_RETRY the source stays valid, so its victim may end STUCK
      if (++entry.fails > 3) {
        entry = CopyEntry{};
      }
    }
  } else {
    erase_out_ = false;
    Superblock& block = blocks_[job.sb];
    block.erasing = false;
    block.kind = Superblock::kUnused;
    block.sealed = false;
    block.owed = 0;
    block.erases++;
    if (job.status == 0) {
      erased_++;
      segment_erased_++;
      block.free_queued = true;
      free_expected_.push_back(job.sb);
    } else {
      counts.erase_fails++;
      block.bad = true;
      report.note("erase of superblock %u failed, it is BAD", job.sb);
    }
  }
}

// Read fence

void Bench::update_fence() {
  const GcSampled& s = gnow_;
  if (fence_low_expected_) {
    if (s.fence_req) report.fail("fence_req still high in the cycle after its acknowledge");
    fence_low_expected_ = false;
    return;
  }
  if (fence_seen_ && !s.fence_req) {
    report.fail("fence_req fell before fence_ack");
    fence_seen_ = false;
  }
  if (!fence_seen_ && s.fence_req) {
    fence_seen_ = true;
    fence_rise_ = cycle;
    fence_due_ = cycle + rng.uniform(2, knobs.fence_max);
    for (auto& shard : shards) head_at_rise_[shard->index] = shard->head_seq;
    counts.fences++;
  }
  if (fence_seen_ && fence_ack_ && s.fence_req) {
    fence_seen_ = false;
    fence_low_expected_ = true;
    fence_since_erase_ = true;
  }
}

// Erase safety at the ERASE command

void Bench::check_erase(uint32_t sb) {
  Superblock& block = blocks_[sb];
  if (!block.sealed || block.kind == Superblock::kUnused)
    report.fail("ERASE of superblock %u, which is not a sealed superblock", sb);
  if (block.owed != 0)
    report.fail("ERASE of superblock %u with %" PRId64 " PPAs still to be released or mapped", sb, block.owed);
  if (!fence_since_erase_) report.fail("ERASE of superblock %u without a fence handshake since the last erase", sb);
  fence_since_erase_ = false;

  // Nothing maps into it, now or after replay from the checkpointed head
  int reported = 0;
  for (auto& shard : shards) {
    for (uint32_t lpn : shard->lpns) {
      uint32_t table = memory->read_word(shard->l2p_base + 4ull * lpn);
      uint32_t durable = shard->model->current(lpn);
      if (((sb_of(table) == sb && table != kNone) || (sb_of(durable) == sb && durable != kNone)) && reported++ < 4)
        report.fail("data corruption: ERASE of superblock %u while shard %d LPN 0x%08x maps to 0x%08x (durable "
                    "0x%08x)",
                    sb, shard->index, lpn, table, durable);
    }
    for (auto it = shard->record_ppas.lower_bound(head_at_rise_[shard->index]); it != shard->record_ppas.end(); ++it)
      for (uint32_t ppa : it->second)
        if (sb_of(ppa) == sb && reported++ < 4)
          report.fail("data corruption: ERASE of superblock %u while shard %d record seq 0x%" PRIx64
                      " after the head names PPA 0x%08x",
                      sb, shard->index, it->first, ppa);
    for (const auto& program : shard->programs)
      if (sb_of(program.second.ppa) == sb)
        report.fail("ERASE of superblock %u with a program of 0x%08x outstanding", sb, program.second.ppa);
  }

  // Nothing in flight names it
  for (const FlashJob& job : flash_jobs_)
    if (job.generation != generation_ && job.op == 1 && (sb_of(job.src) == sb || sb_of(job.dst) == sb))
      report.fail("ERASE of superblock %u while a COPY from before the collector reset, src 0x%08x dst 0x%08x, is "
                  "outstanding",
                  sb, job.src, job.dst);
  for (const CopyEntry& entry : entries_)
    if (entry.used && (sb_of(entry.src) == sb || sb_of(entry.dst) == sb))
      report.fail("ERASE of superblock %u while copy src 0x%08x dst 0x%08x is in flight", sb, entry.src, entry.dst);
  for (const NandRead& read : nand_reads)
    if (sb_of(read.ppa) == sb)
      report.fail("data corruption: ERASE of superblock %u while a NAND read of 0x%08x is pending", sb, read.ppa);
}

}  // namespace sys
}  // namespace bza
