// Host, back end and memory of one shard

#include <algorithm>
#include <cinttypes>

#include "bench.h"
#include "bza_awc_regs.h"

namespace bza {
namespace sys {

// Inputs for the next edge

void Shard::reset_ports() {
  ShardPins& p = pins;
  *p.desc_valid = 0;
  *p.desc_opcode = 0;
  *p.desc_tag = 0;
  *p.desc_lpn = 0;
  *p.desc_count = 0;
  *p.cpl_ready = 0;
  *p.grant_valid = 0;
  *p.grant_ppa = 0;
  *p.prog_req_ready = 0;
  *p.prog_cpl_valid = 0;
  *p.prog_cpl_tag = 0;
  *p.prog_cpl_ppa = 0;
  *p.prog_cpl_status = 0;
  *p.axi_awready = 0;
  *p.axi_wready = 0;
  *p.axi_bvalid = 0;
  *p.axi_bid = 0;
  *p.axi_bresp = 0;
  read->idle();
  apb = ApbMaster{};
}

void Shard::drive() {
  ShardPins& p = pins;
  Knobs& knobs = bench.knobs;
  Rng& rng = bench.rng;
  *p.power_fail_n = bench.power_good;
  if (bench.resetting_awc) {
    reset_ports();
  } else {
    // Host descriptors
    if (!desc_hold && bench.host_on && bench.power_good && !replaying && bench.cycle >= next_desc &&
        commands.size() < 40) {
      size_t reads = commands.size() - writes_inflight;
      bool is_read = rng.chance(knobs.read_share);
      if ((is_read && reads < knobs.read_inflight) || (!is_read && writes_inflight < knobs.host_inflight)) {
        desc_payload = make_desc();
        desc_payload.read = is_read;
        desc_hold = true;
      }
    }
    *p.desc_valid = desc_hold;
    *p.desc_opcode = desc_payload.read;
    *p.desc_tag = desc_payload.tag;
    *p.desc_lpn = desc_payload.lpn;
    *p.desc_count = desc_payload.count & 0x3F;
    cpl_ready = !rng.chance(knobs.backpressure);
    *p.cpl_ready = cpl_ready;

    // Host PPAs, offered once the shard asks for one
    if (!grant_hold && *p.grant_ready && !rng.chance(knobs.backpressure)) {
      uint32_t ppa = bench.take_host_ppa();
      if (ppa != kNone) {
        grant_hold = true;
        grant_ppa = ppa;
      }
    }
    *p.grant_valid = grant_hold;
    *p.grant_ppa = grant_ppa;

    // Programs with out-of-order completions
    prog_ready = !rng.chance(knobs.backpressure);
    *p.prog_req_ready = prog_ready;
    if (!prog_cpl_hold && !rng.chance(knobs.backpressure)) {
      std::vector<uint16_t> due;
      for (const auto& entry : programs)
        if (entry.second.due <= bench.cycle) due.push_back(entry.first);
      if (!due.empty()) {
        prog_cpl_hold = true;
        prog_cpl_tag = due[rng.uniform(0, (uint32_t)due.size() - 1)];
      }
    }
    *p.prog_cpl_valid = prog_cpl_hold;
    if (prog_cpl_hold) {
      const Program& program = programs[prog_cpl_tag];
      *p.prog_cpl_tag = prog_cpl_tag;
      *p.prog_cpl_ppa = program.ppa;
      *p.prog_cpl_status = program.fail;
    }

    // Memory
    read->drive(bench.cycle);
    awready = !rng.chance(knobs.backpressure);
    wready = !rng.chance(knobs.backpressure);
    *p.axi_awready = awready;
    *p.axi_wready = wready;
    if (!b_hold && !rng.chance(knobs.backpressure)) {
      uint32_t blocked = 0;
      for (auto& burst : responses) {
        uint32_t bit = 1u << burst->id;
        if (!(blocked & bit) && burst->due <= bench.cycle) {
          b_hold = burst.get();
          break;
        }
        blocked |= bit;
      }
    }
    *p.axi_bvalid = b_hold != nullptr;
    *p.axi_bid = b_hold ? b_hold->id : 0;
    *p.axi_bresp = 0;
  }
  *p.psel = apb.phase != 0;
  *p.penable = apb.phase == 2;
  *p.pwrite = apb.write;
  *p.paddr = apb.addr;
  *p.pwdata = apb.write ? apb.data : 0;
  *p.pstrb = apb.write ? 0xF : 0;
  *p.pprot = 0;
}

Desc Shard::make_desc() {
  Knobs& knobs = bench.knobs;
  Rng& rng = bench.rng;
  Desc desc;
  uint32_t chunk = chunks[rng.uniform(0, (uint32_t)chunks.size() - 1)];
  desc.count = rng.chance(0.1) ? rng.uniform(1, 32) : rng.uniform(1, knobs.max_mus);
  uint32_t offset = rng.uniform(0, 32 - desc.count);
  desc.lpn = (chunk << 5) | offset;
  desc.tag = bench.next_tag(*this);
  return desc;
}

uint16_t Bench::next_tag(Shard& shard) {
  do {
    shard.tag_counter++;
  } while (shard.commands.count(shard.tag_counter) || shard.model->tag_in_flight(shard.tag_counter));
  return shard.tag_counter;
}

// Outputs before the edge

void Shard::sample() {
  Sampled& s = now;
  s = Sampled{};
  if (bench.resetting_awc) return;
  ShardPins& p = pins;
  s.desc = desc_hold && *p.desc_ready;
  s.cpl_shown = *p.cpl_valid;
  s.cpl = *p.cpl_valid && cpl_ready;
  s.cpl_beat.tag = *p.cpl_tag;
  s.cpl_beat.read = *p.cpl_opcode;
  s.cpl_beat.status = *p.cpl_status;
  for (int i = 0; i < 4; i++) s.cpl_beat.ppas[i] = (*p.cpl_ppas)[i];
  s.cpl_beat.mask = *p.cpl_mask;
  s.cpl_beat.last = *p.cpl_last;
  s.grant = grant_hold && *p.grant_ready;
  s.prog_req = *p.prog_req_valid && prog_ready;
  s.prog_ppa = *p.prog_req_ppa;
  s.prog_lpn = *p.prog_req_lpn;
  s.prog_htag = *p.prog_req_htag;
  s.prog_offset = *p.prog_req_offset;
  s.prog_tag = *p.prog_req_tag;
  s.prog_cpl = prog_cpl_hold && *p.prog_cpl_ready;

  // Lanes as the collector sees them
  s.rel = *p.rel_valid && *p.rel_ready;
  s.rel_ppa = *p.rel_ppa;
  s.rel_reason = *p.rel_reason;
  s.rel_seq = *p.rel_seq;
  s.req = *p.req_valid && *p.req_ready;
  s.req_payload = GcReq{*p.req_tag, *p.req_lpn, *p.req_src_ppa, *p.req_dst_ppa};
  s.rsp = *p.rsp_valid && *p.rsp_ready;
  s.rsp_tag = *p.rsp_tag;
  s.rsp_result = *p.rsp_result;
  if (*p.quiesce_done && bench.power_good) bench.report.fail("shard %d quiesce_done high without a power failure", index);
  if (replaying && *p.irq) replay_done = true;

  s.aw = *p.axi_awvalid && awready;
  s.aw_payload = WriteBurst{};
  s.aw_payload.id = *p.axi_awid;
  s.aw_payload.addr = *p.axi_awaddr;
  s.aw_payload.beats = *p.axi_awlen + 1u;
  if (s.aw && (*p.axi_awsize != 4 || *p.axi_awburst != 1 || *p.axi_awcache != 3 || *p.axi_awlock != 0 ||
               *p.axi_awprot != 0))
    bench.report.fail("shard %d AW 0x%010" PRIx64 " has size %u burst %u cache %u", index, s.aw_payload.addr,
                      *p.axi_awsize, *p.axi_awburst, *p.axi_awcache);
  s.w = *p.axi_wvalid && wready;
  for (int i = 0; i < 4; i++) s.w_data.w[i] = (*p.axi_wdata)[i];
  s.w_strobe = *p.axi_wstrb;
  s.w_last = *p.axi_wlast;
  s.b = b_hold && *p.axi_bready;
  read->sample();
  if (apb.phase == 2) {
    apb.complete = *p.pready;
    apb.rdata = *p.prdata;
    apb.slverr = *p.pslverr;
  }
}

// Transfers taken at the edge

void Shard::update() {
  if (bench.resetting_awc) return;
  const Sampled& s = now;
  if (replaying && replay_done) end_replay();
  if (s.desc || s.cpl || s.grant || s.prog_req || s.prog_cpl || s.rel || s.req || s.rsp || s.aw || s.w || s.b ||
      read->fired())
    bench.last_progress_mark();

  if (apb.phase == 1) {
    apb.phase = 2;
  } else if (apb.phase == 2 && apb.complete) {
    apb.phase = 0;
    apb.done = true;
  }

  // In the order the reference model expects
  if (s.desc) on_desc();
  if (s.cpl_shown && !replaying) model->on_cpl_presented(s.cpl_beat.tag, bench.cycle);
  if (s.grant) {
    grant_hold = false;
    if (!replaying) model->on_grant(grant_ppa);
    Superblock& block = bench.block(sb_of(grant_ppa));
    block.granted++;
    block.owed++;
    if (block.erases) bench.counts.reused_host++;
  }
  if (s.prog_req) on_prog_req();
  if (s.prog_cpl) on_prog_cpl();
  if (s.req) {
    if (replaying) early_remaps.push_back({s.req_payload, bench.cycle});
    bench.on_remap_req(*this, s.req_payload, !replaying);
  }
  read->update(bench.cycle);

  // Write channels, whose data lands in memory at the response
  if (s.aw) {
    auto burst = std::make_unique<WriteBurst>(s.aw_payload);
    burst->aw_cycle = bench.cycle;
    while (!early_w.empty() && burst->data.size() < burst->beats) {
      burst->data.push_back(early_w.front().data);
      burst->strobe.push_back(early_w.front().strobe);
      early_w.pop_front();
    }
    if (burst->data.size() == burst->beats) {
      burst->due = bench.cycle + bench.knobs.dram_latency / 2;
      responses.push_back(std::move(burst));
    } else {
      awaiting_w.push_back(std::move(burst));
    }
  }
  if (s.w) {
    if (awaiting_w.empty()) {
      early_w.push_back(WBeat{s.w_data, s.w_strobe, s.w_last});
    } else {
      WriteBurst* burst = awaiting_w.front().get();
      if (s.w_last != (burst->data.size() + 1 == burst->beats))
        bench.report.fail("shard %d WLAST=%d on beat %zu of a %u-beat burst at 0x%010" PRIx64, index, s.w_last,
                          burst->data.size(), burst->beats, burst->addr);
      burst->data.push_back(s.w_data);
      burst->strobe.push_back(s.w_strobe);
      if (burst->data.size() == burst->beats) {
        burst->due = bench.cycle + bench.knobs.dram_latency / 2;
        responses.push_back(std::move(awaiting_w.front()));
        awaiting_w.pop_front();
      }
    }
  }
  if (s.b) {
    WriteBurst* burst = b_hold;
    b_hold = nullptr;
    for (uint32_t i = 0; i < burst->beats; i++)
      bench.memory->write_beat(burst->addr + 16ull * i, burst->data[i], burst->strobe[i]);
    WriteBurst done = *burst;
    auto it = std::find_if(responses.begin(), responses.end(), [&](const auto& p) { return p.get() == burst; });
    responses.erase(it);
    on_write_done(done);
  }

  if (s.cpl) on_cpl(s.cpl_beat);
  if (s.rel) bench.on_release(*this, s.rel_ppa, s.rel_reason, s.rel_seq);
  if (s.rsp) bench.on_remap_rsp(*this, s.rsp_tag, s.rsp_result);
}

// Check the replayed table and start a new epoch, once irq shows the end of replay
void Shard::end_replay() {
  int reported = 0;
  for (uint32_t lpn : lpns) {
    uint32_t seen = bench.memory->read_word(l2p_base + 4ull * lpn);
    auto want = walked.find(lpn);
    uint32_t expected = want == walked.end() ? kNone : want->second;
    if (seen != expected && reported++ < 4)
      bench.report.fail("data corruption (seed %" PRIu64 ", cut at cycle %" PRIu64 "): shard %d replayed LPN 0x%08x "
                        "to 0x%08x, expected 0x%08x",
                        bench.seed, cut_cycle, index, lpn, seen, expected);
  }
  replaying = false;
  model.reset(new RefModel(bench.report));
  model->start(walk.stop_seq, walk.stop_off, BZA_RETRY_LIMIT_RESET);
  for (uint32_t lpn : lpns) model->set_initial(lpn, bench.memory->read_word(l2p_base + 4ull * lpn));

  // A remap taken as the port opened is seen here up to four cycles early,
  // because irq is registered twice after the end of replay
  for (const auto& early : early_remaps) {
    if (bench.cycle - early.second > 4)
      bench.report.fail("shard %d took remap request tag %u LPN 0x%08x at cycle %" PRIu64 " while it replays (cut at "
                        "cycle %" PRIu64 ", replay ended at %" PRIu64 ")",
                        index, early.first.tag, early.first.lpn, early.second, cut_cycle, bench.cycle);
    model->on_gc_req(early.first, early.second);
  }
  early_remaps.clear();
  parse_off = walk.stop_off;
  record_ppas.clear();
  for (const RingRecord& record : walk.records) {
    std::vector<uint32_t>& named = record_ppas[record.seq];
    for (size_t i = 1; i + 1 < record.beats.size(); i++)
      for (uint32_t lane = 0; lane < (record.type == kRecGc ? 2u : 4u); lane++)
        if (record.beats[i].w[lane] != kNone) named.push_back(record.beats[i].w[lane]);
  }
}

// Host descriptors and completions

void Shard::on_desc() {
  desc_hold = false;
  next_desc = bench.cycle + bench.rng.uniform(0, 2 * bench.knobs.host_gap);
  HostCommand command;
  command.desc = desc_payload;
  command.accept_cycle = bench.cycle;
  if (!command.desc.read) {
    for (uint32_t i = 0; i < command.desc.count; i++) command.versions.push_back(++bench.version_counter);
    writes_inflight++;
    bench.counts.host_writes++;
    bench.counts.host_mus += command.desc.count;
  } else {
    bench.counts.host_reads++;
  }
  commands[command.desc.tag] = command;
  model->on_desc(desc_payload, bench.cycle);
}

void Shard::on_cpl(const CplBeat& beat) {
  model->on_cpl(beat, bench.cycle);
  auto it = commands.find(beat.tag);
  if (it == commands.end()) return;
  HostCommand& command = it->second;
  const Desc& desc = command.desc;
  if (desc.read) {
    // Read the MUs from NAND, as the back end would with these PPAs
    uint32_t group = (desc.lpn & 31) / 4 + command.beats_seen++;
    if (beat.status == kCplOk) {
      for (uint32_t lane = 0; lane < 4; lane++) {
        if (!(beat.mask & (1u << lane)) || beat.ppas[lane] == kNone) continue;
        uint32_t lpn = (desc.lpn & ~31u) | (4 * group + lane);
        bench.nand_reads.push_back(NandRead{beat.ppas[lane], global_lpn(index, lpn),
                                            bench.cycle + bench.rng.uniform(bench.knobs.nand_min, bench.knobs.nand_max),
                                            command.accept_cycle});
      }
    }
    if (beat.last) commands.erase(it);
    return;
  }
  if (beat.status == kCplOk)
    for (uint32_t i = 0; i < desc.count; i++) bench.latest[global_lpn(index, desc.lpn + i)] = command.versions[i];
  writes_inflight--;
  commands.erase(it);
}

// Programs

void Shard::on_prog_req() {
  const Sampled& s = now;
  model->on_prog_req(s.prog_ppa, s.prog_lpn, s.prog_htag, s.prog_offset, s.prog_tag, bench.cycle);
  uint64_t version = 0;
  auto command = commands.find(s.prog_htag);
  if (command != commands.end() && !command->second.desc.read) {
    uint32_t mu = s.prog_lpn - command->second.desc.lpn;
    if (mu < command->second.versions.size()) version = command->second.versions[mu];
  }
  auto page = bench.pages.find(s.prog_ppa);
  if (page != bench.pages.end() && page->second.programmed)
    bench.report.fail("data corruption: shard %d program of PPA 0x%08x, which holds global LPN 0x%08x and was not "
                      "erased",
                      index, s.prog_ppa, page->second.lpn);
  if (programs.count(s.prog_tag)) bench.report.fail("shard %d program tag %u issued while outstanding", index, s.prog_tag);
  bool fail = bench.rng.chance(bench.knobs.prog_fail);
  uint64_t due = bench.cycle + bench.rng.uniform(bench.knobs.prog_min, bench.knobs.prog_max);
  programs[s.prog_tag] = Program{s.prog_ppa, global_lpn(index, s.prog_lpn), version, due, fail};

  // The back end writes the LPN into the superblock summary
  uint32_t sb = sb_of(s.prog_ppa);
  Superblock& block = bench.block(sb);
  if (block.kind != Superblock::kHost || block.sealed)
    bench.report.fail("shard %d program of PPA 0x%08x in superblock %u, which is no open host superblock", index,
                      s.prog_ppa, sb);
  bench.fill_summary(s.prog_ppa, global_lpn(index, s.prog_lpn));
  block.programmed++;
  bench.try_seal(sb);
}

void Shard::on_prog_cpl() {
  prog_cpl_hold = false;
  Program program = programs[prog_cpl_tag];
  programs.erase(prog_cpl_tag);
  model->on_prog_cpl(prog_cpl_tag, program.ppa, program.fail, bench.cycle);
  Page& page = bench.pages[program.ppa];
  page.programmed = true;
  page.good = !program.fail;
  page.lpn = program.lpn;
  page.version = program.version;
  if (program.fail) {
    bench.counts.prog_fails++;
    bench.bad_ppas.insert(program.ppa);
    bench.fill_summary(program.ppa, kNone);
  }
}

// Journal and table writes

void Shard::on_write_done(const WriteBurst& burst) {
  if (replaying) return;
  if (burst.id == 0) {
    uint32_t first = (uint32_t)((burst.addr - jnl_base) >> 4);
    if (burst.addr < jnl_base || first + burst.beats > kRingBeats)
      bench.report.fail("shard %d journal write at 0x%010" PRIx64 " outside the ring", index, burst.addr);
    for (uint32_t i = 0; i < burst.beats; i++) acked[(first + i) % kRingBeats] = 1;
    parse_journal();
  } else if (burst.id == 1) {
    for (uint32_t i = 0; i < burst.beats; i++) {
      uint64_t addr = burst.addr + 16ull * i;
      for (uint32_t lane = 0; lane < 4; lane++) {
        uint32_t strobe = (burst.strobe[i] >> (4 * lane)) & 0xF;
        if (strobe == 0) continue;
        uint32_t lpn = (uint32_t)((addr - l2p_base) >> 2) + lane;
        model->on_l2p_write(lpn, burst.data[i].w[lane], burst.aw_cycle, bench.cycle);
      }
    }
  } else {
    bench.report.fail("shard %d write ID %u at 0x%010" PRIx64 " outside a replay", index, burst.id, burst.addr);
  }
}

void Shard::parse_journal() {
  while (acked[parse_off]) {
    Beat header = bench.memory->read_beat(jnl_base + 16ull * parse_off);
    uint32_t length = (header.w[0] >> 12) & 0xFFF;
    if ((header.w[0] & 0xFF) != 0xA7 || length < 2 || length > kMaxRecordBeats) {
      bench.report.fail("shard %d journal beat at offset %u is no record header", index, parse_off);
      bench.stop();
      return;
    }
    for (uint32_t i = 0; i < length; i++)
      if (!acked[(parse_off + i) % kRingBeats]) return;
    Record record;
    record.offset = parse_off;
    record.durable_cycle = bench.cycle;
    for (uint32_t i = 0; i < length; i++) {
      uint32_t offset = (parse_off + i) % kRingBeats;
      record.beats.push_back(bench.memory->read_beat(jnl_base + 16ull * offset));
      acked[offset] = 0;
    }
    uint64_t seq = header.w[2] | ((uint64_t)header.w[3] << 32);
    model->on_record(record);

    // Keep every PPA the record names, for the erase check
    uint32_t type = (header.w[0] >> 8) & 3;
    std::vector<uint32_t>& named = record_ppas[seq];
    if (type == kRecGc) {
      named.push_back(record.beats[1].w[0]);
      named.push_back(record.beats[1].w[1]);
    } else {
      for (uint32_t i = 1; i + 1 < length; i++)
        for (uint32_t lane = 0; lane < 4; lane++)
          if (record.beats[i].w[lane] != kNone) named.push_back(record.beats[i].w[lane]);
    }
    parse_off = (parse_off + length) % kRingBeats;
  }
}

bool Shard::idle() const {
  return commands.empty() && !desc_hold && programs.empty() && model->drained() && !read->busy() &&
         responses.empty() && awaiting_w.empty();
}

}  // namespace sys
}  // namespace bza
