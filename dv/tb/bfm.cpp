// Bus-functional models around the block

#include "bfm.h"

#include <algorithm>
#include <cinttypes>

namespace bza {

void StreamWatch::check(Reporter& report, bool valid, bool ready, const std::vector<uint64_t>& payload) {
  if (held_) {
    if (!valid)
      report.fail("%s valid dropped before the transfer", name_);
    else if (payload != payload_)
      report.fail("%s payload changed while valid and not ready", name_);
  }
  held_ = valid && !ready;
  payload_ = payload;
}

// AXI4 slave DRAM

Beat AxiDram::read_beat(uint64_t addr) const {
  auto it = memory_.find(addr >> 4);
  if (it != memory_.end()) return it->second;
  if (volatile_seed == 0 || in_ring(addr)) return Beat{{0, 0, 0, 0}};
  Beat beat;
  uint64_t value = (addr >> 4) * 0x9E3779B97F4A7C15ull ^ volatile_seed;
  for (int i = 0; i < 4; i++) {
    value ^= value >> 29;
    value *= 0xBF58476D1CE4E5B9ull;
    value ^= value >> 32;
    beat.w[i] = (uint32_t)value;
  }
  return beat;
}

void AxiDram::write_beat(uint64_t addr, const Beat& beat, uint16_t strobe) {
  Beat& stored = memory_.try_emplace(addr >> 4, Beat{{0, 0, 0, 0}}).first->second;
  for (int byte = 0; byte < 16; byte++) {
    if (!(strobe & (1u << byte))) continue;
    uint32_t mask = 0xFFu << (8 * (byte & 3));
    stored.w[byte >> 2] = (stored.w[byte >> 2] & ~mask) | (beat.w[byte >> 2] & mask);
  }
}

uint32_t AxiDram::read_word(uint64_t addr) const { return read_beat(addr).w[(addr >> 2) & 3]; }

void AxiDram::write_word(uint64_t addr, uint32_t value) {
  Beat beat{{0, 0, 0, 0}};
  beat.w[(addr >> 2) & 3] = value;
  write_beat(addr & ~0xFull, beat, (uint16_t)(0xF << (4 * ((addr >> 2) & 3))));
}

void AxiDram::clear_volatile() {
  for (auto it = memory_.begin(); it != memory_.end();) {
    if (in_ring(it->first << 4))
      ++it;
    else
      it = memory_.erase(it);
  }
}

std::vector<Beat> AxiDram::ring_image() const {
  std::vector<Beat> image(kRingBeats);
  for (uint32_t i = 0; i < kRingBeats; i++) image[i] = read_beat(ring_base + 16ull * i);
  return image;
}

void AxiDram::load_ring(const std::vector<Beat>& image) {
  for (uint32_t i = 0; i < kRingBeats && i < image.size(); i++) memory_[(ring_base >> 4) + i] = image[i];
  ring_undo_.clear();
}

std::vector<uint64_t> AxiDram::unacked_ring_beats() const {
  std::vector<uint64_t> beats;
  for (const auto& entry : ring_undo_) beats.push_back(entry.first);
  return beats;
}

void AxiDram::revert_ring_beat(uint64_t addr) {
  auto it = ring_undo_.find(addr);
  if (it == ring_undo_.end()) return;
  memory_[addr >> 4] = it->second;
  ring_undo_.erase(it);
}

void AxiDram::release_reads() {
  for (auto& burst : reads_) burst->held = false;
}

size_t AxiDram::held_reads() const {
  size_t held = 0;
  for (const auto& burst : reads_) held += burst->held;
  return held;
}

void AxiDram::release_writes() {
  for (auto& burst : awaiting_w_) burst->held = false;
  for (auto& burst : responses_) burst->held = false;
}

size_t AxiDram::held_writes() const {
  size_t held = 0;
  for (const auto& burst : awaiting_w_) held += burst->held;
  for (const auto& burst : responses_) held += burst->held;
  return held;
}

bool AxiDram::journal_burst_open() const {
  for (const auto& burst : awaiting_w_)
    if (burst->id == 0 && !burst->data.empty()) return true;
  return false;
}

void AxiDram::store_arrival(const WriteBurst& burst, size_t index) {
  uint64_t addr = burst.addr + 16ull * index;
  if (burst.error || !in_ring(addr)) return;
  ring_undo_.emplace(addr, read_beat(addr));
  write_beat(addr, burst.data[index], burst.strobe[index]);
}

void AxiDram::reset() {
  ring_undo_.clear();
  awaiting_w_.clear();
  responses_.clear();
  early_w_.clear();
  reads_.clear();
  writes_outstanding_ = 0;
  reads_outstanding_ = 0;
  b_hold_ = nullptr;
  r_hold_ = nullptr;
  aw_watch_.reset();
  w_watch_.reset();
  ar_watch_.reset();
  fail_write = nullptr;
  fail_read = nullptr;
  fail_read_beats = nullptr;
  hold_read = nullptr;
  aw_waited_ = w_waited_ = ar_waited_ = false;
  hold_write = nullptr;
}

void AxiDram::drive(bool junk) {
  if (junk) {
    top_->axi_awready = 1;
    top_->axi_wready = 1;
    top_->axi_arready = 1;
    top_->axi_bvalid = 0;
    top_->axi_rvalid = 0;
    return;
  }
  awready_ = !rng_.chance(backpressure);
  wready_ = !rng_.chance(backpressure);
  arready_ = !rng_.chance(backpressure) && !hold_ar;
  if (slow_timing) {
    awready_ = aw_waited_;
    wready_ = w_waited_;
    arready_ = ar_waited_ && !hold_ar;
  }
  top_->axi_awready = awready_;
  top_->axi_wready = wready_;
  top_->axi_arready = arready_;

  // Pick the next write response, in order per ID
  if (!b_hold_) {
    uint32_t blocked = 0;
    for (auto& burst : responses_) {
      uint32_t bit = 1u << burst->id;
      if (!(blocked & bit) && burst->due <= now_ && !burst->held) {
        if (slow_timing || !rng_.chance(backpressure)) b_hold_ = burst.get();
        break;
      }
      blocked |= bit;
    }
  }
  top_->axi_bvalid = b_hold_ != nullptr;
  top_->axi_bid = b_hold_ ? b_hold_->id : 0;
  top_->axi_bresp = (b_hold_ && b_hold_->error) ? 2 : 0;

  // Pick a read beat, interleaving bursts of different IDs
  if (!r_hold_ && slow_timing) {
    for (auto& burst : reads_)
      if (burst->due <= now_ && !burst->held && (!r_hold_ || burst->due < r_hold_->due)) r_hold_ = burst.get();
  } else if (!r_hold_ && !rng_.chance(backpressure)) {
    std::vector<ReadBurst*> ready;
    for (auto& burst : reads_)
      if (burst->due <= now_ && !burst->held) ready.push_back(burst.get());
    if (!ready.empty()) r_hold_ = ready[rng_.uniform(0, (uint32_t)ready.size() - 1)];
  }
  top_->axi_rvalid = r_hold_ != nullptr;
  if (r_hold_) {
    const Beat& beat = r_hold_->data[r_hold_->next];
    top_->axi_rid = r_hold_->id;
    bool error = r_hold_->error || ((r_hold_->error_beats >> r_hold_->next) & 1);
    for (int i = 0; i < 4; i++) top_->axi_rdata[i] = error ? error_beat.w[i] : beat.w[i];
    top_->axi_rresp = error ? 2 : 0;
    top_->axi_rlast = r_hold_->next + 1 == r_hold_->beats;
  } else {
    top_->axi_rlast = 0;
  }
}

void AxiDram::sample() {
  aw_fire_ = top_->axi_awvalid && awready_;
  aw_payload_.id = top_->axi_awid;
  aw_payload_.addr = top_->axi_awaddr;
  aw_payload_.beats = top_->axi_awlen + 1u;
  aw_watch_.check(report_, top_->axi_awvalid, awready_,
                  {top_->axi_awid, top_->axi_awaddr, top_->axi_awlen, top_->axi_awsize, top_->axi_awburst,
                   top_->axi_awlock, top_->axi_awcache, top_->axi_awprot});
  if (aw_fire_)
    check_attributes("AW", top_->axi_awaddr, top_->axi_awlen, top_->axi_awsize, top_->axi_awburst, top_->axi_awlock,
                     top_->axi_awcache, top_->axi_awprot);

  w_fire_ = top_->axi_wvalid && wready_;
  for (int i = 0; i < 4; i++) w_payload_.data.w[i] = top_->axi_wdata[i];
  w_payload_.strobe = top_->axi_wstrb;
  w_payload_.last = top_->axi_wlast;
  w_watch_.check(report_, top_->axi_wvalid, wready_,
                 {top_->axi_wdata[0], top_->axi_wdata[1], top_->axi_wdata[2], top_->axi_wdata[3], top_->axi_wstrb,
                  top_->axi_wlast});

  ar_fire_ = top_->axi_arvalid && arready_;
  ar_payload_.id = top_->axi_arid;
  ar_payload_.addr = top_->axi_araddr;
  ar_payload_.beats = top_->axi_arlen + 1u;
  ar_watch_.check(report_, top_->axi_arvalid, arready_,
                  {top_->axi_arid, top_->axi_araddr, top_->axi_arlen, top_->axi_arsize, top_->axi_arburst,
                   top_->axi_arlock, top_->axi_arcache, top_->axi_arprot});
  if (ar_fire_)
    check_attributes("AR", top_->axi_araddr, top_->axi_arlen, top_->axi_arsize, top_->axi_arburst, top_->axi_arlock,
                     top_->axi_arcache, top_->axi_arprot);

  b_fire_ = b_hold_ && top_->axi_bready;
  r_fire_ = r_hold_ && top_->axi_rready;
  aw_waited_ = top_->axi_awvalid && !aw_fire_;
  w_waited_ = top_->axi_wvalid && !w_fire_;
  ar_waited_ = top_->axi_arvalid && !ar_fire_;
  fired_ = aw_fire_ || w_fire_ || ar_fire_ || b_fire_ || r_fire_;
}

void AxiDram::check_attributes(const char* channel, uint64_t addr, uint32_t len, uint32_t size, uint32_t burst,
                               uint32_t lock, uint32_t cache, uint32_t prot) {
  if (size != 4 || burst != 1 || lock != 0 || cache != 3 || prot != 0)
    report_.fail("%s addr 0x%010" PRIx64 " size %u burst %u lock %u cache %u prot %u, expected 4, INCR, 0, 0011, 000",
                 channel, addr, size, burst, lock, cache, prot);
  if (addr & 0xF) report_.fail("%s addr 0x%010" PRIx64 " not aligned to 16 bytes", channel, addr);
  if ((addr & 0xFFF) + 16ull * (len + 1) > 4096)
    report_.fail("%s addr 0x%010" PRIx64 " len %u crosses a 4 KiB boundary", channel, addr, len);
}

void AxiDram::finish_wdata(WriteBurst* burst, uint64_t cycle, uint64_t wlast_cycle) {
  burst->wlast_cycle = wlast_cycle;
  burst->due = std::max<uint64_t>(burst->aw_cycle + latency, cycle + 1);
  if (slow_timing) burst->due = wlast_cycle + slow_answer;
}

void AxiDram::update(uint64_t cycle) {
  now_ = cycle + 1;
  done_writes.clear();
  done_reads.clear();

  // Accept a read request and take its data now
  if (ar_fire_) {
    auto burst = std::make_unique<ReadBurst>(ar_payload_);
    burst->ar_cycle = cycle;
    burst->due = cycle + latency;
    if (slow_timing) burst->due = cycle + slow_answer + 1 - std::min<uint64_t>(burst->beats, slow_answer);
    if (reads_outstanding_ >= 16) report_.fail("AR accepted with 16 reads outstanding");
    for (auto& other : reads_)
      if (other->id == burst->id) report_.fail("AR ID %u reused before RLAST", burst->id);
    bool in_l2p = burst->addr >= l2p_base && burst->addr < l2p_base + (16ull << 30);
    if (!in_l2p && !in_ring(burst->addr)) report_.fail("AR addr 0x%010" PRIx64 " outside the table and the ring", burst->addr);
    for (uint32_t i = 0; i < burst->beats; i++) burst->data.push_back(read_beat(burst->addr + 16ull * i));
    if (fail_read && fail_read(*burst)) {
      burst->error = true;
      fail_read = nullptr;
    }
    if (fail_read_beats) {
      burst->error_beats = fail_read_beats(*burst);
      if (burst->error_beats) fail_read_beats = nullptr;
    }
    if (hold_read && hold_read(*burst)) burst->held = true;
    reads_.push_back(std::move(burst));
    reads_outstanding_++;
  }

  // Accept a write request
  if (aw_fire_) {
    auto burst = std::make_unique<WriteBurst>(aw_payload_);
    burst->aw_cycle = cycle;
    if (writes_outstanding_ >= 16) report_.fail("AW accepted with 16 writes outstanding");
    writes_outstanding_++;
    if (burst->id == 0) {
      if (!in_ring(burst->addr) || !in_ring(burst->addr + 16ull * burst->beats - 1) || burst->beats > 16)
        report_.fail("journal AW addr 0x%010" PRIx64 " len %u outside the ring or over 16 beats", burst->addr,
                     burst->beats - 1);
    } else if (burst->id == 1) {
      uint64_t end = burst->addr + 16ull * burst->beats - 1;
      if (burst->addr < l2p_base || burst->beats > 8 || (burst->addr >> 7) != (end >> 7))
        report_.fail("L2P AW addr 0x%010" PRIx64 " len %u not inside one chunk of the table", burst->addr,
                     burst->beats - 1);
    } else if (burst->id == 2) {
      bool in_l2p = burst->addr >= l2p_base && burst->addr < l2p_base + (16ull << 30);
      if (!in_l2p && !in_ring(burst->addr)) report_.fail("replay AW addr 0x%010" PRIx64 " outside the table and the ring", burst->addr);
    } else {
      report_.fail("AW ID %u, expected 0 (journal), 1 (L2P) or 2 (replay)", burst->id);
    }
    if (fail_write && fail_write(*burst)) {
      burst->error = true;
      fail_write = nullptr;
    }
    uint64_t wlast_cycle = cycle;
    if (hold_write && hold_write(*burst)) burst->held = true;
    while (!early_w_.empty() && burst->data.size() < burst->beats) {
      const WBeat& beat = early_w_.front();
      wlast_cycle = beat.cycle;
      if (beat.last != (burst->data.size() + 1 == burst->beats))
        report_.fail("WLAST=%d on beat %zu of a %u-beat burst", beat.last, burst->data.size(), burst->beats);
      burst->data.push_back(beat.data);
      burst->strobe.push_back(beat.strobe);
      store_arrival(*burst, burst->data.size() - 1);
      early_w_.pop_front();
    }
    if (burst->data.size() == burst->beats) {
      finish_wdata(burst.get(), cycle, wlast_cycle);
      responses_.push_back(std::move(burst));
    } else {
      awaiting_w_.push_back(std::move(burst));
    }
  }

  // Accept a write data beat
  if (w_fire_) {
    w_payload_.cycle = cycle;
    if (awaiting_w_.empty()) {
      early_w_.push_back(w_payload_);
      if (early_w_.size() > 64) report_.fail("more than 64 W beats ahead of their AW");
    } else {
      WriteBurst* burst = awaiting_w_.front().get();
      if (w_payload_.last != (burst->data.size() + 1 == burst->beats))
        report_.fail("WLAST=%d on beat %zu of a %u-beat burst at 0x%010" PRIx64, w_payload_.last, burst->data.size(),
                     burst->beats, burst->addr);
      burst->data.push_back(w_payload_.data);
      burst->strobe.push_back(w_payload_.strobe);
      store_arrival(*burst, burst->data.size() - 1);
      if (burst->data.size() == burst->beats) {
        finish_wdata(burst, cycle, cycle);
        responses_.push_back(std::move(awaiting_w_.front()));
        awaiting_w_.pop_front();
      }
    }
  }

  // Send a write response and commit its data
  if (b_fire_) {
    WriteBurst* burst = b_hold_;
    burst->b_cycle = cycle;
    for (uint32_t i = 0; i < burst->beats; i++) {
      uint64_t addr = burst->addr + 16ull * i;
      if (in_ring(addr))
        ring_undo_.erase(addr);
      else if (!burst->error)
        write_beat(addr, burst->data[i], burst->strobe[i]);
    }
    done_writes.push_back(*burst);
    WriteBurst record = *burst;
    record.data.clear();
    record.strobe.clear();
    write_log.push_back(record);
    auto it = std::find_if(responses_.begin(), responses_.end(), [&](const auto& p) { return p.get() == burst; });
    responses_.erase(it);
    writes_outstanding_--;
    b_hold_ = nullptr;
  }

  // Send a read beat
  if (r_fire_) {
    ReadBurst* burst = r_hold_;
    burst->next++;
    r_hold_ = nullptr;
    if (burst->next == burst->beats) {
      burst->last_cycle = cycle;
      ReadBurst record = *burst;
      record.data.clear();
      done_reads.push_back(record);
      read_log.push_back(record);
      auto it = std::find_if(reads_.begin(), reads_.end(), [&](const auto& p) { return p.get() == burst; });
      reads_.erase(it);
      reads_outstanding_--;
    }
  }
}

// Flash back end

void Flash::reset() {
  if (grant_hold_ && grant_reused_) return_reusable(grant_ppa_, grant_seq_);
  grant_hold_ = false;
  grant_reused_ = false;
  gc_sources_.clear();
  cpl_hold_ = false;
  outstanding_.clear();
  stray.clear();
  latency_by_htag.clear();
  req_watch_.reset();
}

void Flash::drive(bool junk) {
  if (junk) {
    top_->grant_valid = 1;
    top_->grant_ppa = 0x5A5A5A5Au;
    top_->prog_req_ready = 1;
    top_->prog_cpl_valid = 1;
    top_->prog_cpl_tag = 0x7FF;
    top_->prog_cpl_ppa = 0x5A5A5A5Au;
    top_->prog_cpl_status = 0;
    return;
  }

  // Offer a released PPA or a fresh one
  if (!grant_hold_ && !rng_.chance(grant_gap)) {
    grant_hold_ = true;
    grant_reused_ = reuse && rng_.chance(reuse_chance) && take_reusable(&grant_ppa_);
    if (!grant_reused_) {
      if (next_ppa == kPpaNone) next_ppa++;
      grant_ppa_ = next_ppa;
      next_ppa += rng_.uniform(1, 3);
    }
  }
  top_->grant_valid = grant_hold_;
  top_->grant_ppa = grant_ppa_;

  req_ready_ = !rng_.chance(req_backpressure);
  top_->prog_req_ready = req_ready_;

  // Offer a completion that is due, in random order
  if (!cpl_hold_) {
    if (!stray.empty()) {
      cpl_hold_ = true;
      cpl_hold_stray_ = true;
      cpl_program_.request = stray.front();
      cpl_program_.fail = false;
    } else {
      std::vector<const Program*> due;
      for (const auto& entry : outstanding_)
        if (entry.second.due <= now_) due.push_back(&entry.second);
      if (!due.empty()) {
        cpl_hold_ = true;
        cpl_hold_stray_ = false;
        cpl_program_ = *due[rng_.uniform(0, (uint32_t)due.size() - 1)];
      }
    }
  }
  top_->prog_cpl_valid = cpl_hold_;
  top_->prog_cpl_tag = cpl_program_.request.tag;
  top_->prog_cpl_ppa = cpl_program_.request.ppa;
  top_->prog_cpl_status = cpl_program_.fail;
}

void Flash::sample() {
  grant_fire = grant_hold_ && top_->grant_ready;
  grant_taken = grant_ppa_;
  req_fire = top_->prog_req_valid && req_ready_;
  request = ProgRequest{top_->prog_req_ppa, top_->prog_req_lpn, top_->prog_req_htag, top_->prog_req_offset,
                        top_->prog_req_tag};
  req_watch_.check(report_, top_->prog_req_valid, req_ready_,
                   {top_->prog_req_ppa, top_->prog_req_lpn, top_->prog_req_htag, top_->prog_req_offset,
                    top_->prog_req_tag});
  cpl_fire = cpl_hold_ && top_->prog_cpl_ready;
  cpl_stray = cpl_hold_stray_;
  cpl_tag = cpl_program_.request.tag;
  cpl_ppa = cpl_program_.request.ppa;
  cpl_fail = cpl_program_.fail;

  // Watch the release and GC ports for the reuse pool
  rel_fire_ = top_->rel_valid && top_->rel_ready;
  rel_ppa_ = top_->rel_ppa;
  rel_reason_ = top_->rel_reason;
  rel_seq_ = top_->rel_seq;
  gc_req_fire_ = top_->gc_req_valid && top_->gc_req_ready;
  gc_req_tag_ = top_->gc_req_tag;
  gc_src_ = top_->gc_req_src_ppa;
  gc_rsp_fire_ = top_->gc_rsp_valid && top_->gc_rsp_ready;
  gc_rsp_tag_ = top_->gc_rsp_tag;
}

bool Flash::take_reusable(uint32_t* ppa) {
  for (auto it = pool_.begin(); it != pool_.end() && it->first < reuse_head_seq; ++it) {
    bool held = false;
    for (const auto& source : gc_sources_) held |= source.second == it->second;
    if (held) continue;
    *ppa = it->second;
    grant_seq_ = it->first;
    released_.erase(it->second);
    pool_.erase(it);
    return true;
  }
  return false;
}

// Keep the latest releasing record of a PPA that replay releases again
void Flash::return_reusable(uint32_t ppa, uint64_t seq) {
  auto known = released_.find(ppa);
  if (known != released_.end()) {
    if (known->second >= seq) return;
    pool_.erase({known->second, ppa});
  }
  released_[ppa] = seq;
  pool_.insert({seq, ppa});
}

void Flash::update(uint64_t cycle) {
  now_ = cycle + 1;
  if (grant_fire) {
    grant_hold_ = false;
    if (on_grant) on_grant(grant_taken);
  }
  if (reuse && rel_fire_ && rel_reason_ != kRelRetired) return_reusable(rel_ppa_, rel_seq_);
  if (gc_req_fire_) gc_sources_[gc_req_tag_] = gc_src_;
  if (gc_rsp_fire_) gc_sources_.erase(gc_rsp_tag_);
  if (req_fire) {
    if (outstanding_.count(request.tag)) report_.fail("program tag %u issued while outstanding", request.tag);
    int low = latency_min, high = latency_max;
    auto it = latency_by_htag.find(request.htag);
    if (it != latency_by_htag.end()) {
      low = it->second.first;
      high = it->second.second;
    }
    Program program{request, cycle + rng_.uniform(low, high), false};
    program.fail = fail_if ? fail_if(request) : rng_.chance(fail_rate);
    outstanding_[request.tag] = program;
  }
  if (cpl_fire) {
    cpl_hold_ = false;
    if (cpl_stray)
      stray.pop_front();
    else
      outstanding_.erase(cpl_tag);
  }
}

// Host side

void Host::push(const Desc& desc, uint64_t not_before) { queue_.emplace(not_before, desc); }

void Host::reset() {
  queue_.clear();
  gc_queue_.clear();
  desc_hold_ = false;
  gc_hold_ = false;
  cpl_watch_.reset();
  rel_watch_.reset();
  gc_rsp_watch_.reset();
}

void Host::drive(bool junk) {
  if (junk) {
    top_->desc_valid = 1;
    top_->desc_opcode = 0;
    top_->desc_tag = 0xBEEF;
    top_->desc_lpn = 0x20;
    top_->desc_count = 1;
    top_->cpl_ready = 1;
    top_->rel_ready = 1;
    top_->gc_req_valid = 1;
    top_->gc_req_tag = 0xEE;
    top_->gc_req_lpn = 0x20;
    top_->gc_req_src_ppa = 1;
    top_->gc_req_dst_ppa = 2;
    top_->gc_rsp_ready = 1;
    return;
  }
  if (!desc_hold_ && !queue_.empty() && queue_.begin()->first <= now_) {
    desc_hold_ = true;
    desc_payload_ = queue_.begin()->second;
    queue_.erase(queue_.begin());
  }
  top_->desc_valid = desc_hold_;
  top_->desc_opcode = desc_payload_.read;
  top_->desc_tag = desc_payload_.tag;
  top_->desc_lpn = desc_payload_.lpn;
  top_->desc_count = desc_payload_.count & 0x3F;

  if (!gc_hold_ && !gc_queue_.empty()) gc_hold_ = true;
  top_->gc_req_valid = gc_hold_;
  if (gc_hold_) {
    const GcReq& req = gc_queue_.front();
    top_->gc_req_tag = req.tag;
    top_->gc_req_lpn = req.lpn;
    top_->gc_req_src_ppa = req.src;
    top_->gc_req_dst_ppa = req.dst;
  }

  cpl_ready_ = !rng_.chance(cpl_backpressure);
  rel_ready_ = !rng_.chance(rel_backpressure);
  gc_rsp_ready_ = !rng_.chance(gc_rsp_backpressure);
  top_->cpl_ready = cpl_ready_;
  top_->rel_ready = rel_ready_;
  top_->gc_rsp_ready = gc_rsp_ready_;
}

void Host::sample(uint64_t cycle) {
  (void)cycle;
  desc_fire = desc_hold_ && top_->desc_ready;
  desc = desc_payload_;

  cpl_shown = top_->cpl_valid;
  cpl_shown_tag = top_->cpl_tag;
  cpl_fire = top_->cpl_valid && cpl_ready_;
  cpl.tag = top_->cpl_tag;
  cpl.read = top_->cpl_opcode;
  cpl.status = top_->cpl_status;
  for (int i = 0; i < 4; i++) cpl.ppas[i] = top_->cpl_ppas[i];
  cpl.mask = top_->cpl_mask;
  cpl.last = top_->cpl_last;
  cpl_watch_.check(report_, top_->cpl_valid, cpl_ready_,
                   {top_->cpl_tag, top_->cpl_opcode, top_->cpl_status, top_->cpl_ppas[0], top_->cpl_ppas[1],
                    top_->cpl_ppas[2], top_->cpl_ppas[3], top_->cpl_mask, top_->cpl_last});

  rel_fire = top_->rel_valid && rel_ready_;
  rel_ppa = top_->rel_ppa;
  rel_reason = top_->rel_reason;
  rel_seq = top_->rel_seq;
  rel_watch_.check(report_, top_->rel_valid, rel_ready_, {top_->rel_ppa, top_->rel_reason, top_->rel_seq});

  gc_req_fire = gc_hold_ && top_->gc_req_ready;
  if (gc_hold_) gc_req = gc_queue_.front();
  gc_rsp_fire = top_->gc_rsp_valid && gc_rsp_ready_;
  gc_rsp_tag = top_->gc_rsp_tag;
  gc_rsp_result = top_->gc_rsp_result;
  gc_rsp_watch_.check(report_, top_->gc_rsp_valid, gc_rsp_ready_, {top_->gc_rsp_tag, top_->gc_rsp_result});
}

void Host::update(uint64_t cycle) {
  now_ = cycle + 1;
  if (desc_fire) desc_hold_ = false;
  if (gc_req_fire) {
    gc_queue_.pop_front();
    gc_hold_ = false;
  }
}

// APB4 requester

void Apb::start(bool write, uint16_t addr, uint32_t data, uint8_t strobe) {
  phase_ = 1;
  write_ = write;
  addr_ = addr;
  data_ = data;
  strobe_ = strobe;
  done = false;
  complete_ = false;
}

void Apb::drive() {
  top_->psel = phase_ != 0;
  top_->penable = phase_ == 2;
  top_->pwrite = write_;
  top_->paddr = addr_;
  top_->pwdata = write_ ? data_ : 0;
  top_->pstrb = write_ ? strobe_ : 0;
  top_->pprot = 0;
}

void Apb::sample() {
  if (phase_ == 2) {
    if (!top_->pready) report_.fail("pready low outside reset (access to 0x%03x)", addr_);
    complete_ = top_->pready;
    rdata = top_->prdata;
    slverr = top_->pslverr;
  }
}

void Apb::update() {
  if (phase_ == 1) {
    phase_ = 2;
  } else if (phase_ == 2 && complete_) {
    phase_ = 0;
    done = true;
  }
}

}  // namespace bza
