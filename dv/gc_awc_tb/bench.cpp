// Collector and shard 0 testbench

#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

#include "crc32c.h"

namespace bza {
namespace gcawc {

namespace {

VerilatedContext* make_context(int argc, char** argv) {
  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  return context;
}

uint64_t region(Rng& rng, uint32_t high) {
  return ((uint64_t)high << 32) | ((uint64_t)rng.uniform(0, 0xFFF) << 20) | ((uint64_t)rng.uniform(0, 0xFF) << 12);
}

}  // namespace

// Construction

Bench::Bench(const std::string& test, uint64_t seed_, int argc, char** argv)
    : rng(seed_ * 0x9E3779B97F4A7C15ull + 0xA3C0ull), seed(seed_), context(make_context(argc, argv)) {
  report.test = test;
  report.seed = seed;
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+') plusargs_.push_back(argv[i]);
  top.reset(new Vbza_gc_awc_tb(context.get()));
  model.reset(new RefModel(report));

  // Starve the allocator under single host reads
  // One read at a time, on the DRAM that the specification's read bound
  // assumes, lets every read of a clear range be held to that bound.
  if (test == "gc_awc_read_starve") {
    knobs.spare = 0;
    knobs.gc_low = 2;
    knobs.gc_high = 3;
    knobs.host_gap = 4;
    knobs.host_inflight = 32;
    knobs.max_mus = 16;
    knobs.read_share = 0.4;
    knobs.read_inflight = 1;
    knobs.dram_latency = 100;
    knobs.backpressure = 0.25;
    knobs.clear_read_check = 1;
    knobs.fence_bound = 0;
    expect_starvation = true;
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
  BZA_KNOB(prefill);
  BZA_KNOB(spare);
  BZA_KNOB(gc_reserve);
  BZA_KNOB(gc_low);
  BZA_KNOB(gc_high);
  BZA_KNOB(settle);
  BZA_KNOB(target_erases);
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
  BZA_KNOB(load_latency);
  BZA_KNOB(erase_latency);
  BZA_KNOB(nand_min);
  BZA_KNOB(nand_max);
  BZA_KNOB(fence_max);
  BZA_KNOB(fence_bound);
  BZA_KNOB(clear_read_check);
  BZA_KNOB(read_stall);
  BZA_KNOB(checkpoint_interval);
  BZA_KNOB(cycle_limit);
#undef BZA_KNOB

  // Place the tables, the ring and the summary buffer apart
  l2p_base = region(rng, rng.uniform(0x10, 0x1F));
  jnl_base = region(rng, rng.uniform(0x80, 0x8F));
  p2l_buf = region(rng, rng.uniform(0x02, 0x0F));
  for (int s = 0; s < kOtherShards; s++) {
    other_l2p_base[s] = region(rng, 0x20 + 0x10 * s + rng.uniform(0, 0xF));
    other_floor[s] = ((uint64_t)rng.uniform(0, 3) << 32) | rng.uniform(0, 0xFFFFFF);
  }
  awc_head_off = rng.uniform(0, kRingBeats - 1);
  awc_head_seq = ((uint64_t)rng.uniform(0, 0xFF) << 32) | (0xFFFFFFFFu - rng.uniform(0, 3000));
  tag_counter_ = (uint16_t)rng.uniform(0, 0xFFFF);
  acked_.assign(kRingBeats, 0);
  blocks_.resize(4096);

  ReadPins awc_pins{&top->awc_axi_arvalid, &top->awc_axi_arready, &top->awc_axi_arid,   &top->awc_axi_araddr,
                    &top->awc_axi_arlen,   &top->awc_axi_arsize,  &top->awc_axi_arburst, &top->awc_axi_arlock,
                    &top->awc_axi_arcache, &top->awc_axi_arprot,  &top->awc_axi_rvalid,  &top->awc_axi_rid,
                    &top->awc_axi_rdata[0], &top->awc_axi_rresp,  &top->awc_axi_rlast,   &top->awc_axi_rready};
  ReadPins gc_pins{&top->gc_axi_arvalid, &top->gc_axi_arready, &top->gc_axi_arid,   &top->gc_axi_araddr,
                   &top->gc_axi_arlen,   &top->gc_axi_arsize,  &top->gc_axi_arburst, &top->gc_axi_arlock,
                   &top->gc_axi_arcache, &top->gc_axi_arprot,  &top->gc_axi_rvalid,  &top->gc_axi_rid,
                   &top->gc_axi_rdata[0], &top->gc_axi_rresp,  &top->gc_axi_rlast,   &top->gc_axi_rready};
  awc_read.reset(new ReadPort("shard 0", awc_pins, memory, rng, report));
  gc_read.reset(new ReadPort("collector", gc_pins, memory, rng, report));
  for (ReadPort* port : {awc_read.get(), gc_read.get()}) {
    port->latency = knobs.dram_latency;
    port->backpressure = knobs.backpressure;
  }
  gc_read->on_request = [this](const ReadBurst& burst) { on_gc_ar(burst); };
  head_history_.push_back({0, 0});
}

Bench::~Bench() { top->final(); }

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

  bool work = !commands_.empty() || !programs_.empty() || !flash_jobs_.empty() || !nand_reads_.empty();
  for (const CopyEntry& entry : entries_) work = work || entry.used;
  if (work && cycle - last_progress_ > 30000) {
    report.fail("watchdog: no transfer for 30000 cycles with %zu host commands, %zu programs and %zu flash jobs "
                "outstanding",
                commands_.size(), programs_.size(), flash_jobs_.size());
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

void Bench::describe() {
  report.note("fence: up %d rise %" PRIu64 " due %" PRIu64 ", %zu NAND reads, pool %zu, reserve %zu, host open %zu, "
              "GC open %d, seal queue %zu, free expected %zu",
              fence_seen_, fence_rise_, fence_due_, nand_reads_.size(), pool_.size(), reserve_.size(),
              host_open_.size(), gc_open_ == kNone ? -1 : (int)gc_open_, seal_queue_.size(), free_expected_.size());
  for (const auto& entry : commands_)
    report.note("  host tag 0x%04x %s LPN 0x%08x count %u accepted %" PRIu64, entry.first,
                entry.second.desc.read ? "read" : "write", entry.second.desc.lpn, entry.second.desc.count,
                entry.second.accept_cycle);
  int used = 0;
  for (const CopyEntry& entry : entries_) used += entry.used;
  report.note("  %d copy entries in use, grant offers host %d GC %d, outputs fcmd %d fence %d free %d, descriptor "
              "offered %d ready %d, grant_ready %d",
              used, awc_grant_hold_, gc_grant_hold_, top->gc_fcmd_valid, top->gc_fence_req, top->gc_free_valid,
              desc_hold_, top->awc_desc_ready, top->awc_grant_ready);
  for (uint32_t sb : declared_)
    report.note("  superblock %u kind %d state %u count %" PRId64 " granted %u next %u sealed %d", sb,
                (int)blocks_[sb].kind, blocks_[sb].state, blocks_[sb].count, blocks_[sb].granted,
                blocks_[sb].next_offset, blocks_[sb].sealed);
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t timeout, const char* what) {
  uint64_t end = cycle + timeout;
  while (ok()) {
    if (done()) return true;
    if (cycle >= end) {
      report.fail("timeout after %" PRIu64 " cycles waiting for %s", timeout, what);
      stop();
      return false;
    }
    step();
  }
  return false;
}

// Inputs for the next edge

void Bench::drive_inputs() {
  top->awc_rst_n = !awc_reset_;
  top->gc_rst_n = !gc_reset_;
  top->awc_power_fail_n = 1;
  top->gc_power_fail_n = 1;

  // Idle shards 1 to 3 release nothing and take every request
  top->other_rel_valid = 0;
  for (int i = 0; i < 3; i++) top->other_rel_ppa[i] = 0;
  top->other_rel_reason = 0;
  for (int i = 0; i < 6; i++) top->other_rel_seq[i] = 0;
  top->other_req_ready = 0x7;
  top->other_rsp_valid = 0;
  top->other_rsp_tag = 0;
  top->other_rsp_result = 0;

  if (awc_reset_ || gc_reset_) {
    top->awc_desc_valid = 0;
    top->awc_desc_opcode = 0;
    top->awc_desc_tag = 0;
    top->awc_desc_lpn = 0;
    top->awc_desc_count = 0;
    top->awc_cpl_ready = 0;
    top->awc_grant_valid = 0;
    top->awc_grant_ppa = 0;
    top->awc_prog_req_ready = 0;
    top->awc_prog_cpl_valid = 0;
    top->awc_prog_cpl_tag = 0;
    top->awc_prog_cpl_ppa = 0;
    top->awc_prog_cpl_status = 0;
    top->awc_axi_awready = 0;
    top->awc_axi_wready = 0;
    top->awc_axi_bvalid = 0;
    top->awc_axi_bid = 0;
    top->awc_axi_bresp = 0;
    awc_read->idle();
    gc_read->idle();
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
    awc_apb_ = ApbMaster{};
    gc_apb_ = ApbMaster{};
    drive_apb();
    return;
  }

  drive_host();
  drive_flash();
  drive_allocator();
  drive_collector_flash();
  drive_fence();
  drive_apb();
  awc_read->drive(cycle);
  gc_read->drive(cycle);

  // Shard 0 write channels
  awready_ = !rng.chance(knobs.backpressure);
  wready_ = !rng.chance(knobs.backpressure);
  top->awc_axi_awready = awready_;
  top->awc_axi_wready = wready_;
  if (!b_hold_ && !rng.chance(knobs.backpressure)) {
    uint32_t blocked = 0;
    for (auto& burst : responses_) {
      uint32_t bit = 1u << burst->id;
      if (!(blocked & bit) && burst->due <= cycle) {
        b_hold_ = burst.get();
        break;
      }
      blocked |= bit;
    }
  }
  top->awc_axi_bvalid = b_hold_ != nullptr;
  top->awc_axi_bid = b_hold_ ? b_hold_->id : 0;
  top->awc_axi_bresp = 0;
}

void Bench::drive_host() {
  if (!desc_hold_ && host_on_ && cycle >= next_desc_ && commands_.size() < 48) {
    size_t reads = commands_.size() - writes_inflight_;
    bool read = rng.chance(knobs.read_share);
    if ((read && reads < knobs.read_inflight) || (!read && writes_inflight_ < knobs.host_inflight)) {
      desc_payload_ = make_desc();
      desc_payload_.read = read;
      desc_hold_ = true;
    }
  }
  top->awc_desc_valid = desc_hold_;
  top->awc_desc_opcode = desc_payload_.read;
  top->awc_desc_tag = desc_payload_.tag;
  top->awc_desc_lpn = desc_payload_.lpn;
  top->awc_desc_count = desc_payload_.count & 0x3F;
  cpl_ready_ = !rng.chance(knobs.backpressure);
  top->awc_cpl_ready = cpl_ready_;
}

void Bench::drive_flash() {
  prog_ready_ = !rng.chance(knobs.backpressure);
  top->awc_prog_req_ready = prog_ready_;
  if (!prog_cpl_hold_ && !rng.chance(knobs.backpressure)) {
    std::vector<uint16_t> due;
    for (const auto& entry : programs_)
      if (entry.second.due <= cycle) due.push_back(entry.first);
    if (!due.empty()) {
      prog_cpl_hold_ = true;
      prog_cpl_tag_ = due[rng.uniform(0, (uint32_t)due.size() - 1)];
    }
  }
  top->awc_prog_cpl_valid = prog_cpl_hold_;
  if (prog_cpl_hold_) {
    const Program& program = programs_[prog_cpl_tag_];
    top->awc_prog_cpl_tag = prog_cpl_tag_;
    top->awc_prog_cpl_ppa = program.ppa;
    top->awc_prog_cpl_status = program.fail;
  }
}

void Bench::drive_allocator() {
  // Grant host PPAs from the open superblocks
  if (!awc_grant_hold_ && !rng.chance(knobs.backpressure)) {
    std::vector<uint32_t> open;
    for (uint32_t sb : host_open_)
      if (blocks_[sb].next_offset < knobs.sb_pages) open.push_back(sb);
    if (open.size() < 2 && !pool_.empty()) {
      open_host();
      open.push_back(host_open_.back());
    }
    if (!open.empty()) {
      Superblock& block = blocks_[open[rng.uniform(0, (uint32_t)open.size() - 1)]];
      uint32_t sb = (uint32_t)(&block - blocks_.data());
      uint32_t offset = pick_offset(block);
      if (offset != kNone) {
        awc_grant_hold_ = true;
        awc_grant_ppa_ = make_ppa(sb, offset);
      }
    }
  }
  top->awc_grant_valid = awc_grant_hold_;
  top->awc_grant_ppa = awc_grant_ppa_;

  // Grant collector destinations from the GC open superblock
  if (!gc_grant_hold_ && !rng.chance(knobs.backpressure)) {
    bool need = gc_open_ == kNone || blocks_[gc_open_].next_offset >= knobs.sb_pages;
    if (need && reserve_taken_ >= knobs.gc_reserve) open_collector();
    if (gc_open_ != kNone) {
      uint32_t offset = pick_offset(blocks_[gc_open_]);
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

  // Take free superblocks while the reserve or the pool is short
  bool want = reserve_taken_ < knobs.gc_reserve || pool_.size() < 1 || take_all_free_;
  free_ready_ = want && !rng.chance(knobs.backpressure);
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
    if (!due.empty()) {
      size_t pick = due[rng.uniform(0, (uint32_t)due.size() - 1)];
      fcpl_job_ = flash_jobs_[pick];
      flash_jobs_.erase(flash_jobs_.begin() + pick);
      fcpl_hold_ = true;

      // The sequencer writes the summary into the buffer before it completes
      if (fcpl_job_.op == 0) {
        const Superblock& block = blocks_[fcpl_job_.sb];
        for (uint32_t offset = 0; offset < knobs.sb_pages; offset++)
          memory.write_word(p2l_buf + 4ull * offset, offset < block.summary.size() ? block.summary[offset] : kNone);
      }
    }
  }
  top->gc_fcpl_valid = fcpl_hold_;
  top->gc_fcpl_tag = fcpl_job_.tag;
  top->gc_fcpl_status = fcpl_job_.status;
}

// The host cannot tell when shard 0 translates a read, so the fence waits for
// every read taken before the request and for its NAND read_stats. With
// +fence_bound a read still in shard 0 that long after the request is taken
// as not yet translated.
void Bench::drive_fence() {
  bool clear = true;
  fence_by_bound_ = false;
  if (fence_seen_) {
    for (const auto& entry : commands_) {
      if (!entry.second.desc.read || entry.second.accept_cycle >= fence_rise_) continue;
      if (knobs.fence_bound && cycle >= fence_rise_ + knobs.fence_bound)
        fence_by_bound_ = true;
      else
        clear = false;
    }
    for (const NandRead& read : nand_reads_)
      if (read.accept_cycle < fence_rise_) clear = false;
  }
  fence_ack_ = fence_seen_ && cycle >= fence_due_ && clear;
  top->gc_fence_ack = fence_ack_;
}

void Bench::drive_apb() {
  struct Pins {
    ApbMaster& master;
    CData* psel;
    CData* penable;
    CData* pwrite;
    SData* paddr;
    IData* pwdata;
    CData* pstrb;
    CData* pprot;
  } ports[] = {
      {awc_apb_, &top->awc_psel, &top->awc_penable, &top->awc_pwrite, &top->awc_paddr, &top->awc_pwdata,
       &top->awc_pstrb, &top->awc_pprot},
      {gc_apb_, &top->gc_psel, &top->gc_penable, &top->gc_pwrite, &top->gc_paddr, &top->gc_pwdata, &top->gc_pstrb,
       &top->gc_pprot},
  };
  for (Pins& port : ports) {
    *port.psel = port.master.phase != 0;
    *port.penable = port.master.phase == 2;
    *port.pwrite = port.master.write;
    *port.paddr = port.master.addr;
    *port.pwdata = port.master.write ? port.master.data : 0;
    *port.pstrb = port.master.write ? 0xF : 0;
    *port.pprot = 0;
  }
}

// Outputs before the edge

void Bench::sample_outputs() {
  Sampled& s = now_;
  if (awc_reset_ || gc_reset_) {
    s = Sampled{};
    return;
  }
  s.desc = desc_hold_ && top->awc_desc_ready;
  s.cpl_shown = top->awc_cpl_valid;
  s.cpl = top->awc_cpl_valid && cpl_ready_;
  s.cpl_beat.tag = top->awc_cpl_tag;
  s.cpl_beat.read = top->awc_cpl_opcode;
  s.cpl_beat.status = top->awc_cpl_status;
  for (int i = 0; i < 4; i++) s.cpl_beat.ppas[i] = top->awc_cpl_ppas[i];
  s.cpl_beat.mask = top->awc_cpl_mask;
  s.cpl_beat.last = top->awc_cpl_last;
  s.awc_grant = awc_grant_hold_ && top->awc_grant_ready;
  s.prog_req = top->awc_prog_req_valid && prog_ready_;
  s.prog = ProgReq{top->awc_prog_req_ppa, top->awc_prog_req_lpn, top->awc_prog_req_htag, top->awc_prog_req_offset,
                   top->awc_prog_req_tag};
  s.prog_cpl = prog_cpl_hold_ && top->awc_prog_cpl_ready;

  // Shard 0 lanes as the collector sees them
  s.rel = top->shard0_rel_valid && top->shard0_rel_ready;
  s.rel_ppa = top->shard0_rel_ppa;
  s.rel_reason = top->shard0_rel_reason;
  s.rel_seq = top->shard0_rel_seq;
  s.req = top->shard0_req_valid && top->shard0_req_ready;
  s.req_payload = GcReq{top->shard0_req_tag, top->shard0_req_lpn, top->shard0_req_src_ppa, top->shard0_req_dst_ppa};
  s.rsp = top->shard0_rsp_valid && top->shard0_rsp_ready;
  s.rsp_tag = top->shard0_rsp_tag;
  s.rsp_result = top->shard0_rsp_result;
  if (top->other_req_valid)
    report.fail("remap request on lane mask 0x%x of shards 1 to 3, which hold no LPN in use", top->other_req_valid);
  if (top->awc_quiesce_done) report.fail("quiesce_done high without a power failure");
  if (mounted_ && (!top->awc_axi_rready || !top->awc_axi_bready || !top->gc_axi_rready))
    report.fail("a ready of the AXI response channels is low out of reset");
  if (mounted_ && top->other_rel_ready != 0x7)
    report.fail("rel_ready 0x%x on the idle lanes of shards 1 to 3, which never fill", top->other_rel_ready);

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

  // Shard 0 asks for a PPA that the allocator has no superblock for
  bool space = !pool_.empty();
  for (uint32_t sb : host_open_) space = space || blocks_[sb].next_offset < knobs.sb_pages;
  grant_starved_ = top->awc_grant_ready && !awc_grant_hold_ && !space;

  s.aw = top->awc_axi_awvalid && awready_;
  s.aw_payload = WriteBurst{};
  s.aw_payload.id = top->awc_axi_awid;
  s.aw_payload.addr = top->awc_axi_awaddr;
  s.aw_payload.beats = top->awc_axi_awlen + 1u;
  if (s.aw && (top->awc_axi_awsize != 4 || top->awc_axi_awburst != 1 || top->awc_axi_awcache != 3 ||
               top->awc_axi_awlock != 0 || top->awc_axi_awprot != 0))
    report.fail("shard 0 AW 0x%010" PRIx64 " has size %u burst %u cache %u", s.aw_payload.addr, top->awc_axi_awsize,
                top->awc_axi_awburst, top->awc_axi_awcache);
  s.w = top->awc_axi_wvalid && wready_;
  for (int i = 0; i < 4; i++) s.w_data.w[i] = top->awc_axi_wdata[i];
  s.w_strobe = top->awc_axi_wstrb;
  s.w_last = top->awc_axi_wlast;
  s.b = b_hold_ && top->awc_axi_bready;

  awc_read->sample();
  gc_read->sample();
  apb_sample(awc_apb_, top->awc_pready, top->awc_prdata, top->awc_pslverr);
  apb_sample(gc_apb_, top->gc_pready, top->gc_prdata, top->gc_pslverr);
}

void Bench::apb_sample(ApbMaster& master, bool pready, uint32_t prdata, bool pslverr) {
  if (master.phase != 2) return;
  if (!pready) report.fail("pready low outside reset (access to 0x%03x)", master.addr);
  master.complete = pready;
  master.rdata = prdata;
  master.slverr = pslverr;
}

// Transfers taken at the edge

void Bench::update_models() {
  if (awc_reset_ || gc_reset_) return;
  const Sampled& s = now_;
  bool progress = s.desc || s.cpl || s.awc_grant || s.prog_req || s.prog_cpl || s.rel || s.req || s.rsp || s.seal ||
                  s.free || s.gc_grant || s.bad || s.fcmd || s.fcpl || s.aw || s.w || s.b || awc_read->fired() ||
                  gc_read->fired();
  if (progress) last_progress_ = cycle;

  for (ApbMaster* master : {&awc_apb_, &gc_apb_}) {
    if (master->phase == 1) {
      master->phase = 2;
    } else if (master->phase == 2 && master->complete) {
      master->phase = 0;
      master->done = true;
    }
  }

  // Shard 0, in the order its reference model expects
  if (s.desc) on_desc();
  if (s.cpl_shown) model->on_cpl_presented(s.cpl_beat.tag, cycle);
  if (s.awc_grant) on_grant_awc(awc_grant_ppa_);
  if (s.prog_req) on_prog_req();
  if (s.prog_cpl) on_prog_cpl();
  if (s.req) on_remap_req(s.req_payload.tag, s.req_payload.lpn, s.req_payload.src, s.req_payload.dst);
  awc_read->update(cycle);
  gc_read->update(cycle);
  update_writes();
  if (s.cpl) on_cpl();
  if (s.rel) on_release(s.rel_ppa, s.rel_reason, s.rel_seq);
  if (s.rsp) on_remap_rsp(s.rsp_tag, s.rsp_result);

  // Collector streams
  if (s.seal) on_seal(seal_queue_.front(), blocks_[seal_queue_.front()].granted);
  if (s.free) on_free(s.free_sb);
  if (s.gc_grant) on_gc_grant(gc_grant_ppa_);
  if (s.bad) on_bad(s.bad_ppa);
  if (s.fcmd) on_fcmd(s.fcmd_op, s.fcmd_tag, s.fcmd_src, s.fcmd_dst);
  if (s.fcpl) {
    fcpl_hold_ = false;
    on_fcpl(fcpl_job_);
  }
  update_fence();
  update_nand();
  update_reads();
}

void Bench::update_writes() {
  const Sampled& s = now_;
  if (s.aw) {
    auto burst = std::make_unique<WriteBurst>(s.aw_payload);
    burst->aw_cycle = cycle;
    while (!early_w_.empty() && burst->data.size() < burst->beats) {
      burst->data.push_back(early_w_.front().data);
      burst->strobe.push_back(early_w_.front().strobe);
      early_w_.pop_front();
    }
    if (burst->data.size() == burst->beats) {
      burst->due = cycle + knobs.dram_latency / 2;
      responses_.push_back(std::move(burst));
    } else {
      awaiting_w_.push_back(std::move(burst));
    }
  }
  if (s.w) {
    if (awaiting_w_.empty()) {
      early_w_.push_back(WBeat{s.w_data, s.w_strobe, s.w_last});
    } else {
      WriteBurst* burst = awaiting_w_.front().get();
      if (s.w_last != (burst->data.size() + 1 == burst->beats))
        report.fail("WLAST=%d on beat %zu of a %u-beat burst at 0x%010" PRIx64, s.w_last, burst->data.size(),
                    burst->beats, burst->addr);
      burst->data.push_back(s.w_data);
      burst->strobe.push_back(s.w_strobe);
      if (burst->data.size() == burst->beats) {
        burst->due = cycle + knobs.dram_latency / 2;
        responses_.push_back(std::move(awaiting_w_.front()));
        awaiting_w_.pop_front();
      }
    }
  }

  // Commit the data of a write at its response
  if (s.b) {
    WriteBurst* burst = b_hold_;
    b_hold_ = nullptr;
    for (uint32_t i = 0; i < burst->beats; i++) memory.write_beat(burst->addr + 16ull * i, burst->data[i], burst->strobe[i]);
    WriteBurst done = *burst;
    auto it = std::find_if(responses_.begin(), responses_.end(), [&](const auto& p) { return p.get() == burst; });
    responses_.erase(it);
    on_write_done(done);
  }
}

// Host descriptors and completions

uint16_t Bench::next_tag() {
  do {
    tag_counter_++;
  } while (commands_.count(tag_counter_));
  return tag_counter_;
}

Desc Bench::make_desc() {
  Desc desc;
  uint32_t chunk = chunks_[rng.uniform(0, (uint32_t)chunks_.size() - 1)];
  desc.count = rng.chance(0.1) ? rng.uniform(1, 32) : rng.uniform(1, knobs.max_mus);
  uint32_t offset = rng.uniform(0, 32 - desc.count);
  desc.lpn = (chunk << 5) | offset;
  desc.tag = next_tag();
  return desc;
}

void Bench::on_desc() {
  desc_hold_ = false;
  next_desc_ = cycle + rng.uniform(0, 2 * knobs.host_gap);
  HostCommand command;
  command.desc = desc_payload_;
  command.accept_cycle = cycle;
  command.chunk = command.desc.lpn >> 5;
  uint32_t offset = command.desc.lpn & 31;
  command.mask = command.desc.count >= 32 ? 0xFFFFFFFFu : ((1u << command.desc.count) - 1) << offset;
  if (!command.desc.read) {
    for (uint32_t i = 0; i < command.desc.count; i++) command.versions.push_back(++version_counter_);
    writes_inflight_++;
    host_writes_++;
    host_mus_ += command.desc.count;
  } else {
    host_reads_++;
  }
  commands_[command.desc.tag] = command;
  model->on_desc(desc_payload_, cycle);

  // Keep the write, whose record can later hold overlapping reads
  if (!command.desc.read) {
    Hold hold;
    hold.mask = command.mask;
    hold.command = model->by_tag(command.desc.tag);
    if (hold.command) holds_[command.chunk].push_back(hold);
  }
}

void Bench::on_cpl() {
  const CplBeat& beat = now_.cpl_beat;
  model->on_cpl(beat, cycle);
  auto it = commands_.find(beat.tag);
  if (it == commands_.end()) return;
  HostCommand& command = it->second;
  const Desc& desc = command.desc;
  if (desc.read) {
    // Read the MUs from NAND, as the back end would with these PPAs
    uint32_t group = (desc.lpn & 31) / 4 + command.beats_seen++;
    if (beat.status == kCplOk) {
      for (uint32_t lane = 0; lane < 4; lane++) {
        if (!(beat.mask & (1u << lane)) || beat.ppas[lane] == kNone) continue;
        uint32_t lpn = (desc.lpn & ~31u) | (4 * group + lane);
        nand_reads_.push_back(NandRead{beat.ppas[lane], lpn, cycle + rng.uniform(knobs.nand_min, knobs.nand_max),
                                       command.accept_cycle});
      }
    }
    if (beat.last) {
      finish_read(command);
      commands_.erase(it);
    }
    return;
  }
  if (beat.status == kCplOk)
    for (uint32_t i = 0; i < desc.count; i++) latest_[desc.lpn + i] = command.versions[i];
  writes_inflight_--;
  commands_.erase(it);
}

void Bench::update_nand() {
  for (auto it = nand_reads_.begin(); it != nand_reads_.end();) {
    if (it->due > cycle) {
      ++it;
      continue;
    }
    auto page = pages_.find(it->ppa);
    if (page == pages_.end() || !page->second.programmed)
      report.fail("NAND read of PPA 0x%08x for LPN 0x%08x finds an erased page", it->ppa, it->lpn);
    else if (!page->second.good || page->second.lpn != it->lpn)
      report.fail("NAND read of PPA 0x%08x for LPN 0x%08x finds LPN 0x%08x (good %d)", it->ppa, it->lpn,
                  page->second.lpn, page->second.good);
    counts.nand_reads++;
    it = nand_reads_.erase(it);
  }
}

// Host read waits

void Bench::add_hold(const Record& record, uint32_t type, uint64_t seq) {
  if (type != kRecGc || record.beats.size() != 3) return;
  Hold hold;
  hold.lpn = record.beats[0].w[1];
  hold.mask = 1u << (hold.lpn & 31);
  hold.start = cycle;
  hold.dst = record.beats[1].w[1];
  std::vector<Hold>& list = holds_[hold.lpn >> 5];
  list.push_back(hold);
  gc_holds_[seq] = {hold.lpn >> 5, list.size() - 1};
}

void Bench::end_gc_hold(uint64_t seq, uint32_t reason) {
  auto it = gc_holds_.find(seq);
  if (it == gc_holds_.end()) return;
  Hold& hold = holds_[it->second.first][it->second.second];
  hold.released = true;
  hold.landed = reason == kRelGcSource;
  if (!hold.landed || hold.written) {
    hold.end = cycle;
    gc_holds_.erase(it);
  }
}

// Tell whether a durable, not yet applied record overlapped the read since it
// was taken, and from which cycle its range has been clear
bool Bench::read_held(const HostCommand& command, uint64_t* clear_from) const {
  bool held = false;
  uint64_t last = command.accept_cycle;
  auto list = holds_.find(command.chunk);
  if (list != holds_.end()) {
    for (const Hold& hold : list->second) {
      if (!(hold.mask & command.mask)) continue;
      uint64_t start = hold.command ? hold.command->durable_cycle : hold.start;
      uint64_t end = hold.command ? hold.command->l2p_done_cycle : hold.end;
      if (start == 0 || start > cycle) continue;
      if (end == 0 || end > cycle) end = cycle;
      if (end < command.accept_cycle) continue;
      held = true;
      last = std::max(last, end);
    }
  }
  *clear_from = last;
  return held;
}

void Bench::update_reads() {
  // Track the episodes in which the allocator has no superblock to grant from
  if (grant_starved_) {
    read_stats.starved_cycles++;
    if (!read_stats.starving) {
      read_stats.starved_episodes++;
      read_stats.episode_start = cycle;
      read_stats.starving = true;
    }
    read_stats.longest_episode = std::max(read_stats.longest_episode, cycle - read_stats.episode_start + 1);
  } else {
    read_stats.starving = false;
  }

  for (auto& entry : commands_) {
    HostCommand& read = entry.second;
    if (!read.desc.read) continue;

    // Mark reads that overlap a write still waiting for PPAs
    if (grant_starved_ && !read.starved_overlap) {
      for (const auto& other : commands_) {
        const HostCommand& write = other.second;
        if (!write.desc.read && write.chunk == read.chunk && (write.mask & read.mask) &&
            (uint32_t)__builtin_popcount(write.issued) < write.desc.count)
          read.starved_overlap = true;
      }
    }

    // Mark reads taken behind any write still waiting for PPAs
    if (grant_starved_ && !read.starved_behind) {
      for (const auto& other : commands_) {
        const HostCommand& write = other.second;
        if (!write.desc.read && write.accept_cycle < read.accept_cycle &&
            (uint32_t)__builtin_popcount(write.issued) < write.desc.count)
          read.starved_behind = true;
      }
    }

    // Check the reads that have waited long
    uint64_t wait = cycle - read.accept_cycle;
    if (read.stalled || (wait <= kClearReadBound && wait <= knobs.read_stall)) continue;
    uint64_t clear_from = 0;
    bool held = read_held(read, &clear_from);
    if (knobs.clear_read_check && wait > kClearReadBound && !held && !read.over_bound) {
      report.fail("host read tag 0x%04x LPN 0x%08x count %u taken at cycle %" PRIu64
                  " has no durable overlapping write and is still pending after %" PRIu64
                  " cycles, expected its last beat within %" PRIu64,
                  entry.first, read.desc.lpn, read.desc.count, read.accept_cycle, wait, kClearReadBound);
      read.over_bound = true;
    }
    if (knobs.read_stall && cycle - clear_from > knobs.read_stall) {
      report.fail("host read tag 0x%04x LPN 0x%08x count %u taken at cycle %" PRIu64
                  " is still pending %" PRIu64 " cycles after its range became clear at cycle %" PRIu64,
                  entry.first, read.desc.lpn, read.desc.count, read.accept_cycle, cycle - clear_from, clear_from);
      read.stalled = true;
      describe();
      stop();
    }
  }
}

void Bench::finish_read(const HostCommand& command) {
  uint64_t wait = cycle - command.accept_cycle;
  uint64_t clear_from = 0;
  bool held = read_held(command, &clear_from);
  read_stats.reads++;
  if (wait > read_stats.longest) {
    read_stats.longest = wait;
    read_stats.longest_tag = command.desc.tag;
    read_stats.longest_cycle = command.accept_cycle;
  }
  read_stats.longest_after_clear = std::max(read_stats.longest_after_clear, cycle - clear_from);
  if (!held) {
    read_stats.clear++;
    read_stats.longest_clear = std::max(read_stats.longest_clear, wait);
    if (knobs.clear_read_check && wait > kClearReadBound && !command.over_bound)
      report.fail("host read tag 0x%04x LPN 0x%08x count %u taken at cycle %" PRIu64
                  " has no durable overlapping write and completed after %" PRIu64 " cycles, expected at most %" PRIu64,
                  command.desc.tag, command.desc.lpn, command.desc.count, command.accept_cycle, wait, kClearReadBound);
  }
  if (command.starved_overlap) {
    read_stats.starved++;
    read_stats.longest_starved = std::max(read_stats.longest_starved, wait);
  }
  if (command.starved_behind) {
    read_stats.behind++;
    read_stats.longest_behind = std::max(read_stats.longest_behind, wait);
  } else if (!held) {
    read_stats.clear_free++;
    read_stats.longest_clear_free = std::max(read_stats.longest_clear_free, wait);
  }
}

// Shard 0 programs

void Bench::on_grant_awc(uint32_t ppa) {
  awc_grant_hold_ = false;
  model->on_grant(ppa);
  counts.awc_grants++;
  blocks_[sb_of(ppa)].granted++;
}

void Bench::on_prog_req() {
  const ProgReq& request = now_.prog;
  model->on_prog_req(request.ppa, request.lpn, request.htag, request.offset, request.tag, cycle);
  uint64_t version = 0;
  auto command = commands_.find(request.htag);
  if (command != commands_.end() && !command->second.desc.read) {
    uint32_t mu = request.lpn - command->second.desc.lpn;
    if (mu < command->second.versions.size()) {
      version = command->second.versions[mu];
      command->second.issued |= 1u << mu;
    }
  }
  auto page = pages_.find(request.ppa);
  if (page != pages_.end() && page->second.programmed)
    report.fail("program of PPA 0x%08x, which holds LPN 0x%08x and was not erased", request.ppa, page->second.lpn);
  if (programs_.count(request.tag)) report.fail("program tag %u issued while outstanding", request.tag);
  bool fail = rng.chance(knobs.prog_fail);
  programs_[request.tag] =
      Program{request.ppa, request.lpn, version, cycle + rng.uniform(knobs.prog_min, knobs.prog_max), fail};

  // The back end writes the LPN into the superblock summary
  uint32_t sb = sb_of(request.ppa);
  Superblock& block = blocks_[sb];
  if (block.kind != Superblock::kHost || block.sealed)
    report.fail("program of PPA 0x%08x in superblock %u that is no open host superblock", request.ppa, sb);
  fill_summary(request.ppa, global_lpn(request.lpn));
  block.programmed++;
  try_seal(sb);
}

void Bench::on_prog_cpl() {
  prog_cpl_hold_ = false;
  Program program = programs_[prog_cpl_tag_];
  programs_.erase(prog_cpl_tag_);
  model->on_prog_cpl(prog_cpl_tag_, program.ppa, program.fail, cycle);
  Page& page = pages_[program.ppa];
  page.programmed = true;
  page.good = !program.fail;
  page.lpn = program.lpn;
  page.version = program.version;
  if (program.fail) {
    bad_ppas_.insert(program.ppa);
    fill_summary(program.ppa, kNone);
  }
}

// Shard 0 journal and table writes

void Bench::on_write_done(const WriteBurst& burst) {
  if (burst.id == 0) {
    uint32_t first = (uint32_t)((burst.addr - jnl_base) >> 4);
    if (burst.addr < jnl_base || first + burst.beats > kRingBeats)
      report.fail("journal write at 0x%010" PRIx64 " outside the ring", burst.addr);
    for (uint32_t i = 0; i < burst.beats; i++) acked_[(first + i) % kRingBeats] = 1;
    parse_journal();
  } else if (burst.id == 1) {
    for (uint32_t i = 0; i < burst.beats; i++) {
      uint64_t addr = burst.addr + 16ull * i;
      for (uint32_t lane = 0; lane < 4; lane++) {
        uint32_t strobe = (burst.strobe[i] >> (4 * lane)) & 0xF;
        if (strobe == 0) continue;
        uint32_t lpn = (uint32_t)((addr - l2p_base) >> 2) + lane;
        model->on_l2p_write(lpn, burst.data[i].w[lane], burst.aw_cycle, cycle);
        for (auto it = gc_holds_.begin(); it != gc_holds_.end();) {
          Hold& hold = holds_[it->second.first][it->second.second];
          if (hold.lpn == lpn && hold.dst == burst.data[i].w[lane]) hold.written = true;
          if (hold.released && hold.written) {
            hold.end = cycle;
            it = gc_holds_.erase(it);
          } else {
            ++it;
          }
        }
      }
    }
  } else {
    report.fail("shard 0 write ID %u at 0x%010" PRIx64 " outside a replay", burst.id, burst.addr);
  }
}

void Bench::parse_journal() {
  while (acked_[parse_off_]) {
    Beat header = memory.read_beat(jnl_base + 16ull * parse_off_);
    uint32_t length = (header.w[0] >> 12) & 0xFFF;
    if ((header.w[0] & 0xFF) != 0xA7 || length < 2 || length > kMaxRecordBeats) {
      report.fail("journal beat at offset %u is no record header", parse_off_);
      stop();
      return;
    }
    for (uint32_t i = 0; i < length; i++)
      if (!acked_[(parse_off_ + i) % kRingBeats]) return;
    Record record;
    record.offset = parse_off_;
    record.durable_cycle = cycle;
    for (uint32_t i = 0; i < length; i++) {
      uint32_t offset = (parse_off_ + i) % kRingBeats;
      record.beats.push_back(memory.read_beat(jnl_base + 16ull * offset));
      acked_[offset] = 0;
    }
    uint64_t seq = header.w[2] | ((uint64_t)header.w[3] << 32);
    size_t before = model->pending_releases();
    model->on_record(record);
    size_t after = model->pending_releases();
    if (after > before) releases_left_[seq] += (int)(after - before);
    add_hold(record, (header.w[0] >> 8) & 3, seq);

    // Keep every PPA the record names, for the erase check
    uint32_t type = (header.w[0] >> 8) & 3;
    std::vector<uint32_t>& named = record_ppas_[seq];
    if (type == kRecGc) {
      named.push_back(record.beats[1].w[0]);
      named.push_back(record.beats[1].w[1]);
    } else {
      for (uint32_t i = 1; i + 1 < length; i++)
        for (uint32_t lane = 0; lane < 4; lane++)
          if (record.beats[i].w[lane] != kNone) named.push_back(record.beats[i].w[lane]);
    }
    parse_off_ = (parse_off_ + length) % kRingBeats;
  }
}

// Shard 0 releases and remaps at the collector's lane 0

void Bench::count_change(uint32_t sb, int64_t delta, const char* why) {
  Superblock& block = blocks_[sb];
  if (!block.declared) report.fail("%s names superblock %u, which was never declared", why, sb);
  block.count += delta;
}

void Bench::on_release(uint32_t ppa, uint32_t reason, uint64_t seq) {
  model->on_release(ppa, reason, seq);
  counts.releases++;
  if (reason < 5) counts.reason[reason]++;
  uint32_t sb = sb_of(ppa);
  Superblock& block = blocks_[sb];
  if (block.kind == Superblock::kUnused)
    report.fail("release of PPA 0x%08x (reason %u seq 0x%" PRIx64 ") into superblock %u, which holds no data", ppa,
                reason, seq, sb);
  count_change(sb, -1, "release");
  block.max_rel_seq = block.released_any ? std::max(block.max_rel_seq, seq) : seq;
  block.released_any = true;
  if (reason == kRelRetired) {
    bad_retired_.push_back(ppa);
    bad_ppas_.insert(ppa);
  }
  if (reason == kRelGcSource || reason == kRelGcDropped) end_gc_hold(seq, reason);
  if (reason == kRelGcDropped) {
    auto dest = dests_.find(ppa);
    if (dest == dests_.end() || dest->second != Dest::kDropPending)
      report.fail("GC_DROPPED release of PPA 0x%08x, which is no dropped destination", ppa);
    else
      dest->second = Dest::kDropped;
  }
  auto left = releases_left_.find(seq);
  if (left == releases_left_.end() || left->second <= 0)
    report.fail("release of PPA 0x%08x with seq 0x%" PRIx64 ", which has no release left", ppa, seq);
  else if (--left->second == 0)
    releases_left_.erase(left);
}

void Bench::on_remap_req(uint8_t tag, uint32_t lpn, uint32_t src, uint32_t dst) {
  model->on_gc_req(GcReq{tag, lpn, src, dst}, cycle);
  counts.remaps++;
  CopyEntry& entry = entries_[tag];
  if (!entry.used || !entry.passed || entry.requested || entry.src != src || entry.dst != dst) {
    report.fail("remap tag %u LPN 0x%08x src 0x%08x dst 0x%08x matches no passed copy (src 0x%08x dst 0x%08x)", tag,
                lpn, src, dst, entry.src, entry.dst);
    return;
  }
  entry.requested = true;
  dests_[dst] = Dest::kRequested;
  auto page = pages_.find(src);
  if (page == pages_.end() || page->second.lpn != lpn)
    report.fail("remap tag %u names LPN 0x%08x, but source 0x%08x holds LPN 0x%08x", tag, lpn, src,
                page == pages_.end() ? kNone : page->second.lpn);
}

void Bench::on_remap_rsp(uint8_t tag, uint32_t result) {
  model->on_gc_rsp(tag, result);
  CopyEntry& entry = entries_[tag];
  if (!entry.used || !entry.requested) {
    report.fail("remap answer for tag %u, which has no request", tag);
    return;
  }
  Dest& dest = dests_[entry.dst];
  if (result == kGcLanded) {
    dest = Dest::kMapped;
    counts.landed++;
    if (writes_inflight_ > 0) landed_while_host_++;
  } else if (result == kGcDropped) {
    dest = Dest::kDropPending;
    counts.dropped++;
  } else {
    dest = Dest::kInternal;
    counts.errors++;
    count_change(sb_of(entry.dst), -1, "remap error");
  }
  entry = CopyEntry{};
}

// Allocator

uint32_t Bench::pick_offset(Superblock& block) {
  uint32_t sb = (uint32_t)(&block - blocks_.data());
  while (block.next_offset < knobs.sb_pages && bad_ppas_.count(make_ppa(sb, block.next_offset))) block.next_offset++;
  if (block.next_offset >= knobs.sb_pages) {
    try_seal(sb);
    return kNone;
  }
  return block.next_offset++;
}

void Bench::fill_summary(uint32_t ppa, uint32_t global) {
  Superblock& block = blocks_[sb_of(ppa)];
  uint32_t offset = ppa & 0xFFFFF;
  if (offset < block.summary.size()) block.summary[offset] = global;
}

void Bench::open_host() {
  uint32_t sb = pool_.front();
  pool_.pop_front();
  Superblock& block = blocks_[sb];
  if (block.erases) reopened_++;
  block.kind = Superblock::kHost;
  block.next_offset = 0;
  block.granted = 0;
  block.programmed = 0;
  block.sealed = false;
  block.sealing = false;
  block.ever_used = true;
  block.released_any = false;
  block.summary.assign(knobs.sb_pages, kNone);
  host_open_.push_back(sb);
}

bool Bench::open_collector() {
  if (reserve_.empty()) {
    if (!reserve_empty_) report.fail("the collector used all %u reserved superblocks, raise +gc_reserve", knobs.gc_reserve);
    reserve_empty_ = true;
    return false;
  }
  gc_open_ = reserve_.front();
  reserve_.pop_front();
  Superblock& block = blocks_[gc_open_];
  block.kind = Superblock::kCollector;
  block.next_offset = 0;
  block.granted = 0;
  block.programmed = 0;
  block.sealed = false;
  block.sealing = false;
  block.ever_used = true;
  block.released_any = false;
  block.summary.assign(knobs.sb_pages, kNone);
  return true;
}

void Bench::try_seal(uint32_t sb) {
  Superblock& block = blocks_[sb];
  if (block.sealing || block.sealed || block.next_offset < knobs.sb_pages || block.programmed < block.granted) return;
  if (awc_grant_hold_ && sb_of(awc_grant_ppa_) == sb) return;
  if (gc_grant_hold_ && sb_of(gc_grant_ppa_) == sb) return;
  block.sealing = true;
  seal_queue_.push_back(sb);
}

void Bench::on_seal(uint32_t sb, uint32_t count) {
  seal_hold_ = false;
  seal_queue_.pop_front();
  Superblock& block = blocks_[sb];
  block.sealed = true;
  block.sealing = false;
  block.state = 3;
  block.count += count;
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
  block.state = 2;
  if (block.count != 0) report.fail("superblock %u offered with a count of %" PRId64 " left", sb, block.count);
  if (reserve_taken_ < knobs.gc_reserve) {
    if (block.ever_used) report.fail("superblock %u for the collector reserve was used before", sb);
    reserve_.push_back(sb);
    reserve_taken_++;
  } else {
    pool_.push_back(sb);
  }
}

void Bench::on_gc_grant(uint32_t ppa) {
  gc_grant_hold_ = false;
  counts.gc_grants++;
  blocks_[sb_of(ppa)].granted++;
  if (dests_.count(ppa)) report.fail("destination 0x%08x granted to the collector twice", ppa);
  dests_[ppa] = Dest::kHeld;
}

void Bench::on_bad(uint32_t ppa) {
  counts.bad++;
  // Retired releases and failed copies each keep their own order
  if (!bad_retired_.empty() && bad_retired_.front() == ppa) {
    bad_retired_.pop_front();
  } else if (!bad_copies_.empty() && bad_copies_.front() == ppa) {
    bad_copies_.pop_front();
  } else {
    bool known = std::find(bad_retired_.begin(), bad_retired_.end(), ppa) != bad_retired_.end() ||
                 std::find(bad_copies_.begin(), bad_copies_.end(), ppa) != bad_copies_.end();
    report.fail("bad-page output gives PPA 0x%08x, %s", ppa,
                known ? "out of the order of its source" : "which was neither retired nor a failed copy destination");
  }
}

// Collector flash commands

void Bench::on_fcmd(uint8_t op, uint16_t tag, uint32_t src, uint32_t dst) {
  FlashJob job;
  job.tag = tag;
  job.op = op;
  job.sb = sb_of(src);
  if (op == 0) {
    if (tag != 0x100 || load_out_ || (src & 0xFFFFF) || dst != 0)
      report.fail("LOAD_P2L tag 0x%03x src 0x%08x dst 0x%08x (one outstanding: %d)", tag, src, dst, load_out_);
    if (!blocks_[job.sb].sealed) report.fail("LOAD_P2L of superblock %u, which is not sealed", job.sb);
    load_out_ = true;
    loaded_.insert(job.sb);
    job.due = cycle + knobs.load_latency;
    counts.loads++;
  } else if (op == 1) {
    CopyEntry& entry = entries_[tag & 0xFF];
    if (tag >= 0x100) report.fail("COPY with tag 0x%03x", tag);
    counts.copies++;
    if (entry.used && !(entry.failed && !entry.copying)) {
      report.fail("COPY tag %u issued while its entry is busy", tag);
    } else if (entry.used) {
      if (entry.src != src) report.fail("reissued COPY tag %u has src 0x%08x, expected 0x%08x", tag, src, entry.src);
    } else {
      counts.first_copies++;
      entry = CopyEntry{};
      entry.used = true;
      entry.src = src;
    }
    entry.dst = dst;
    entry.copying = true;
    entry.failed = false;
    auto dest = dests_.find(dst);
    if (dest == dests_.end() || dest->second != Dest::kHeld)
      report.fail("COPY tag %u to destination 0x%08x, which the collector does not hold", tag, dst);
    else
      dest->second = Dest::kCopying;
    auto page = pages_.find(src);
    if (page == pages_.end() || !page->second.programmed || !page->second.good)
      report.fail("COPY tag %u from PPA 0x%08x, which holds no data", tag, src);
    if (!loaded_.count(sb_of(src)) || !blocks_[sb_of(src)].sealed)
      report.fail("COPY tag %u from PPA 0x%08x of superblock %u, which is not being collected", tag, src, sb_of(src));
    if (pages_.count(dst) && pages_[dst].programmed) report.fail("COPY tag %u to PPA 0x%08x, which holds data", tag, dst);
    Superblock& target = blocks_[sb_of(dst)];
    if (target.kind != Superblock::kCollector || target.sealed)
      report.fail("COPY destination 0x%08x is not in the GC open superblock", dst);
    fill_summary(dst, page == pages_.end() ? kNone : global_lpn(page->second.lpn));
    target.programmed++;
    try_seal(sb_of(dst));
    job.due = cycle + rng.uniform(knobs.copy_min, knobs.copy_max);
    job.status = rng.chance(knobs.copy_fail) ? 2 : 0;
  } else if (op == 2) {
    if (tag != 0x101 || erase_out_ || (src & 0xFFFFF) || dst != 0)
      report.fail("ERASE tag 0x%03x src 0x%08x dst 0x%08x (one outstanding: %d)", tag, src, dst, erase_out_);
    erase_out_ = true;
    counts.erases++;
    check_erase(job.sb);

    // The superblock loses its data at the command
    for (uint32_t offset = 0; offset < knobs.sb_pages; offset++) pages_.erase(make_ppa(job.sb, offset));
    loaded_.erase(job.sb);
    job.due = cycle + knobs.erase_latency;
  } else {
    report.fail("flash command with op %u", op);
    return;
  }
  flash_jobs_.push_back(job);
}

void Bench::on_fcpl(const FlashJob& job) {
  if (job.op == 0) {
    load_out_ = false;
  } else if (job.op == 1) {
    CopyEntry& entry = entries_[job.tag & 0xFF];
    entry.copying = false;
    if (job.status == 0) {
      pages_[entry.dst] = pages_[entry.src];
      dests_[entry.dst] = Dest::kProgrammed;
      entry.passed = true;
    } else {
      Page& page = pages_[entry.dst];
      page.programmed = true;
      page.good = false;
      dests_[entry.dst] = Dest::kRetired;
      bad_copies_.push_back(entry.dst);
      bad_ppas_.insert(entry.dst);
      fill_summary(entry.dst, kNone);
      count_change(sb_of(entry.dst), -1, "failed copy");
      counts.program_fails++;
      entry.failed = true;
      // Past COPY_RETRY the source stays valid, so its victim may end STUCK
      // unless a rescan moves it or the host overwrites it
      if (++entry.fails > copy_retry_) {
        gave_up_.insert(entry.src);
        stuck_allowed_.insert(sb_of(entry.src));
        stuck_logged_.insert(sb_of(entry.src));
        report.note("copy of 0x%08x failed %u times, superblock %u may end STUCK", entry.src, entry.fails,
                    sb_of(entry.src));
        entry = CopyEntry{};
      }
    }
  } else {
    erase_out_ = false;
    Superblock& block = blocks_[job.sb];
    erased_total_++;
    stuck_allowed_.erase(job.sb);
    if (block.prefilled)
      erased_prefill_++;
    else if (block.kind == Superblock::kHost)
      erased_written_++;
    else
      erased_copies_++;
    report.note("superblock %u erased and freed: %u written by shard 0 during the run, %u prefilled, %u of copies",
                job.sb, erased_written_, erased_prefill_, erased_copies_);
    block.state = 1;
    block.count = 0;
    block.prefilled = false;
    block.kind = Superblock::kUnused;
    block.sealed = false;
    block.released_any = false;
    block.erases++;
    free_expected_.push_back(job.sb);
  }
}

// Read fence

void Bench::update_fence() {
  const Sampled& s = now_;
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
    head_at_rise_ = head_at(cycle - 1);
    counts.fences++;
  }
  if (fence_seen_ && fence_ack_ && s.fence_req) {
    read_stats.longest_fence = std::max(read_stats.longest_fence, cycle - fence_rise_);
    if (fence_by_bound_) {
      read_stats.fences_by_bound++;
      report.note("fence raised at cycle %" PRIu64 " acknowledged with a host read still in shard 0 after %" PRIu64
                  " cycles",
                  fence_rise_, knobs.fence_bound);
    }
    fence_seen_ = false;
    fence_low_expected_ = true;
    fence_since_erase_ = true;
  }
}

uint64_t Bench::head_at(uint64_t when) const {
  uint64_t value = 0;
  for (const auto& entry : head_history_)
    if (entry.first <= when) value = entry.second;
  return value;
}

// Erase safety at the ERASE command

void Bench::check_erase(uint32_t sb) {
  Superblock& block = blocks_[sb];
  if (!block.sealed || block.kind == Superblock::kUnused)
    report.fail("ERASE of superblock %u, which is not a sealed superblock with data", sb);
  if (block.count != 0)
    report.fail("ERASE of superblock %u whose count should be %" PRId64 ", not 0", sb, block.count);
  if (!fence_since_erase_) report.fail("ERASE of superblock %u without a fence handshake since the last erase", sb);
  fence_since_erase_ = false;

  // Nothing maps into it, now or after replay from the checkpointed head
  int reported = 0;
  for (uint32_t chunk : chunks_) {
    for (uint32_t mu = 0; mu < 32; mu++) {
      uint32_t lpn = (chunk << 5) | mu;
      uint32_t table = memory.read_word(l2p_base + 4ull * lpn);
      uint32_t durable = model->current(lpn);
      if ((sb_of(table) == sb && table != kNone) || (sb_of(durable) == sb && durable != kNone)) {
        if (reported++ < 4)
          report.fail("ERASE of superblock %u while LPN 0x%08x maps to 0x%08x (durable 0x%08x)", sb, lpn, table,
                      durable);
      }

      // The durable mapping still reads back its own LPN
      auto page = pages_.find(durable);
      if ((page == pages_.end() || !page->second.good || page->second.lpn != lpn) && reported++ < 4)
        report.fail("at the ERASE of superblock %u, LPN 0x%08x maps to 0x%08x, which does not hold it", sb, lpn,
                    durable);
    }
  }
  if (block.released_any && block.max_rel_seq >= head_at_rise_)
    report.fail("ERASE of superblock %u after a release with seq 0x%" PRIx64 ", but HEAD_SEQ[0] was 0x%" PRIx64
                " at the fence",
                sb, block.max_rel_seq, head_at_rise_);
  for (auto it = record_ppas_.lower_bound(head_at_rise_); it != record_ppas_.end(); ++it)
    for (uint32_t ppa : it->second)
      if (sb_of(ppa) == sb && reported++ < 4)
        report.fail("ERASE of superblock %u while record seq 0x%" PRIx64 " after the head names PPA 0x%08x", sb,
                    it->first, ppa);

  // Nothing in flight names it
  for (const auto& program : programs_)
    if (sb_of(program.second.ppa) == sb) report.fail("ERASE of superblock %u with a program of 0x%08x outstanding", sb, program.second.ppa);
  for (const CopyEntry& entry : entries_)
    if (entry.used && (sb_of(entry.src) == sb || sb_of(entry.dst) == sb))
      report.fail("ERASE of superblock %u while copy src 0x%08x dst 0x%08x is in flight", sb, entry.src, entry.dst);
  for (const auto& dest : dests_)
    if (sb_of(dest.first) == sb && !dest_terminal(dest.second))
      report.fail("ERASE of superblock %u while destination 0x%08x is not settled", sb, dest.first);
  for (const NandRead& read : nand_reads_)
    if (sb_of(read.ppa) == sb) report.fail("ERASE of superblock %u while a NAND read of 0x%08x is pending", sb, read.ppa);
}

bool Bench::dest_terminal(Dest dest) const {
  return dest == Dest::kMapped || dest == Dest::kDropped || dest == Dest::kRetired || dest == Dest::kInternal;
}

}  // namespace gcawc
}  // namespace bza
