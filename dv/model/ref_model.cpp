// Transaction-level reference model

#include "ref_model.h"

#include <algorithm>
#include <cinttypes>

#include "crc32c.h"

namespace bza {

const char* ppa_state_name(PpaState state) {
  switch (state) {
    case PpaState::kGranted: return "granted";
    case PpaState::kProgramming: return "programming";
    case PpaState::kProgrammed: return "programmed";
    case PpaState::kFailed: return "failed";
    case PpaState::kGcHeld: return "gc-held";
    case PpaState::kMapped: return "mapped";
    case PpaState::kReleasePending: return "release-pending";
    case PpaState::kReleased: return "released";
  }
  return "?";
}

RefModel::RefModel(Reporter& report) : report_(report) {}

void RefModel::start(uint64_t head_seq, uint32_t head_off, uint32_t retry_limit) {
  head_seq_ = head_seq;
  next_seq_ = head_seq;
  completed_prefix_ = head_seq;
  tail_off_ = head_off;
  retry_limit_ = retry_limit;
  journal_started_ = true;
}

void RefModel::set_initial(uint32_t lpn, uint32_t ppa) {
  initial_[lpn] = ppa;
  map_[lpn] = ppa;
  if (ppa != kPpaNone) ledger_[ppa] = PpaEntry{PpaState::kMapped, nullptr, -1};
}

uint32_t RefModel::initial(uint32_t lpn) const {
  auto it = initial_.find(lpn);
  return it == initial_.end() ? kPpaNone : it->second;
}

uint32_t RefModel::current(uint32_t lpn) const {
  auto it = map_.find(lpn);
  return it == map_.end() ? kPpaNone : it->second;
}

std::vector<uint32_t> RefModel::mapped_lpns() const {
  std::vector<uint32_t> lpns;
  for (const auto& entry : map_)
    if (entry.second != kPpaNone) lpns.push_back(entry.first);
  std::sort(lpns.begin(), lpns.end());
  return lpns;
}

const Command* RefModel::ppa_owner(uint32_t ppa) const {
  auto entry = ledger_.find(ppa);
  return entry == ledger_.end() ? nullptr : entry->second.command;
}

void RefModel::for_each_ppa(const std::function<void(uint32_t ppa, PpaState state)>& visit) const {
  for (const auto& entry : ledger_) visit(entry.first, entry.second.state);
}

Command* RefModel::find_tag(uint16_t tag) {
  auto it = by_tag_.find(tag);
  return it == by_tag_.end() ? nullptr : it->second;
}

const Command* RefModel::by_tag(uint16_t tag) const {
  auto it = by_tag_.find(tag);
  return it == by_tag_.end() ? nullptr : it->second;
}

bool RefModel::overlaps(const Command& a, const Command& b) const {
  return a.valid && b.valid && a.chunk == b.chunk && (a.mask & b.mask) != 0;
}

bool RefModel::busy() const {
  return !by_tag_.empty() || !releases_.empty() || !gc_.empty() || pending_applies_ != 0 || failed_held_ != 0;
}

bool RefModel::drained() const { return !busy(); }

// Descriptor accepted

void RefModel::on_desc(const Desc& desc, uint64_t cycle) {
  auto owned = std::make_unique<Command>();
  Command* command = owned.get();
  command->id = commands_.size();
  command->desc = desc;
  command->accept_cycle = cycle;
  uint32_t offset = desc.lpn & (kChunkMus - 1);
  command->valid = desc.count >= 1 && desc.count <= kChunkMus && offset + desc.count <= kChunkMus;
  command->chunk = desc.lpn >> 5;
  if (command->valid) command->mask = (uint32_t)((((1ull << desc.count) - 1) << offset) & 0xFFFFFFFFull);
  if (by_tag_.count(desc.tag)) report_.fail("testbench reused tag 0x%04x while in flight", desc.tag);
  by_tag_[desc.tag] = command;
  commands_.push_back(std::move(owned));

  if (!command->valid) {
    counter_invalid++;
  } else if (desc.read) {
    counter_reads++;
    command->read_lo = std::max(completed_prefix_, next_seq_);
  } else {
    counter_writes++;
    command->ppa.assign(desc.count, kPpaNone);
    command->mu.assign(desc.count, MuState::kNone);
    command->ptag.assign(desc.count, 0);
  }
}

// PPA taken from the grant port

void RefModel::on_grant(uint32_t ppa) {
  if (ppa == kPpaNone) report_.fail("grant of 0xFFFFFFFF taken");
  // A released PPA starts a new life when the back end grants it again
  auto entry = ledger_.find(ppa);
  if (entry != ledger_.end() && entry->second.state != PpaState::kReleased) {
    report_.fail("PPA 0x%08x taken from the grant port while %s", ppa, ppa_state_name(entry->second.state));
    return;
  }
  ledger_[ppa] = PpaEntry{PpaState::kGranted, nullptr, -1};
}

// Program request

void RefModel::on_prog_req(uint32_t ppa, uint32_t lpn, uint16_t htag, uint32_t offset, uint16_t ptag,
                           uint64_t cycle) {
  (void)cycle;
  if (prog_tags_.count(ptag)) report_.fail("program tag %u issued while outstanding", ptag);
  prog_tags_[ptag] = ppa;

  auto entry = ledger_.find(ppa);
  if (entry == ledger_.end()) {
    report_.fail("program of PPA 0x%08x that was never granted (tag %u)", ppa, ptag);
    ledger_[ppa] = PpaEntry{PpaState::kProgramming, nullptr, -1};
    return;
  }
  if (entry->second.state != PpaState::kGranted) {
    report_.fail("program of PPA 0x%08x in state %s, expected granted", ppa, ppa_state_name(entry->second.state));
    return;
  }

  Command* command = find_tag(htag);
  if (!command || command->desc.read || !command->valid) {
    report_.fail("program request with host tag 0x%04x that names no write in flight", htag);
    entry->second.state = PpaState::kProgramming;
    return;
  }
  if (lpn < command->desc.lpn || lpn >= command->desc.lpn + command->desc.count) {
    report_.fail("program LPN 0x%08x outside command tag 0x%04x (LPN 0x%08x count %u)", lpn, htag,
                 command->desc.lpn, command->desc.count);
    return;
  }
  if (offset != (lpn & (kChunkMus - 1)))
    report_.fail("program offset %u, expected %u for LPN 0x%08x", offset, lpn & (kChunkMus - 1), lpn);

  uint32_t mu = lpn - command->desc.lpn;
  switch (command->mu[mu]) {
    case MuState::kNone:
      if (mu != command->next_first)
        report_.fail("tag 0x%04x programs MU %u first, expected MU %u (MU order)", htag, mu, command->next_first);
      command->next_first = std::max(command->next_first, mu + 1);
      break;
    case MuState::kFailed:
      if (ptag != command->ptag[mu])
        report_.fail("reissue of tag 0x%04x MU %u uses program tag %u, expected %u", htag, mu, ptag,
                     command->ptag[mu]);
      break;
    default:
      report_.fail("tag 0x%04x MU %u programmed again while %s", htag, mu,
                   command->mu[mu] == MuState::kPassed ? "passed" : "programming");
      return;
  }
  command->mu[mu] = MuState::kProgramming;
  command->ppa[mu] = ppa;
  command->ptag[mu] = ptag;
  command->outstanding++;
  command->all_ppas.push_back(ppa);
  entry->second = PpaEntry{PpaState::kProgramming, command, (int)mu};
}

// Program completion

void RefModel::on_prog_cpl(uint16_t ptag, uint32_t ppa, bool fail, uint64_t cycle) {
  auto tag = prog_tags_.find(ptag);
  if (tag == prog_tags_.end()) {
    report_.fail("program completion tag %u not outstanding", ptag);
    return;
  }
  prog_tags_.erase(tag);
  auto entry = ledger_.find(ppa);
  if (entry == ledger_.end() || entry->second.state != PpaState::kProgramming || !entry->second.command) return;
  Command* command = entry->second.command;
  int mu = entry->second.mu;
  command->outstanding--;
  if (!fail) {
    entry->second.state = PpaState::kProgrammed;
    command->mu[mu] = MuState::kPassed;
    command->passed++;
    if (command->passed == command->desc.count) command->last_prog_cycle = cycle;
  } else {
    entry->second.state = PpaState::kFailed;
    failed_held_++;
    command->mu[mu] = MuState::kFailed;
    command->fails++;
    counter_prog_fails++;
    if (command->fails > retry_limit_ && !command->aborting) {
      command->aborting = true;
      counter_aborts++;
    }
  }
}

// Completion port

void RefModel::on_cpl_presented(uint16_t tag, uint64_t cycle) {
  Command* command = find_tag(tag);
  if (!command || command->cpl_presented != UINT64_MAX) return;
  command->cpl_presented = cycle;
  if (!command->desc.read && command->committed)
    completed_prefix_ = std::max(completed_prefix_, command->seq + 1);
}

void RefModel::on_cpl(const CplBeat& beat, uint64_t cycle) {
  Command* command = find_tag(beat.tag);
  if (open_read_ && command != open_read_) {
    report_.fail("completion tag 0x%04x inside the beats of read tag 0x%04x", beat.tag, open_read_->desc.tag);
    open_read_ = nullptr;
  }
  if (!command) {
    report_.fail("completion for tag 0x%04x that is not in flight (status %u)", beat.tag, beat.status);
    return;
  }
  if (beat.read != command->desc.read)
    report_.fail("completion tag 0x%04x opcode %d, expected %d", beat.tag, beat.read, command->desc.read);

  bool done = false;
  if (!command->valid || !command->desc.read) {
    bool zero = beat.mask == 0 && beat.ppas[0] == 0 && beat.ppas[1] == 0 && beat.ppas[2] == 0 && beat.ppas[3] == 0;
    if (!beat.last || !zero)
      report_.fail("completion tag 0x%04x must be one beat with last=1, mask=0, ppas=0 (last=%d mask=%x)",
                   beat.tag, beat.last, beat.mask);
    if (!command->valid) {
      if (beat.status != kCplInvalid)
        report_.fail("invalid descriptor tag 0x%04x completed with status %u, expected INVALID", beat.tag, beat.status);
    } else if (beat.status == kCplOk) {
      if (!command->committed)
        report_.fail("write tag 0x%04x completed OK before its COMMIT record is durable", beat.tag);
    } else if (beat.status == kCplProgramFail) {
      // A command whose every PPA failed has nothing to roll back, so its
      // rollback record has no lane; all its PPAs are then retired already.
      bool all_retired = !command->all_ppas.empty();
      for (uint32_t ppa : command->all_ppas) {
        auto entry = ledger_.find(ppa);
        if (entry == ledger_.end() || (entry->second.state != PpaState::kReleasePending &&
                                       entry->second.state != PpaState::kReleased))
          all_retired = false;
      }
      if (!command->aborting || !(command->rollback_durable || all_retired))
        report_.fail("write tag 0x%04x completed PROGRAM_FAIL (aborting=%d, rollback durable=%d)", beat.tag,
                     command->aborting, command->rollback_durable);
    } else {
      report_.fail("write tag 0x%04x completed with status %u", beat.tag, beat.status);
    }

    // Check submission order of OK completions of overlapping writes
    // An aborted write changes no mapping, so its PROGRAM_FAIL completion is free to come later.
    if (command->valid && beat.status == kCplOk) {
      for (const auto& other : by_tag_) {
        const Command* older = other.second;
        if (older->id < command->id && !older->desc.read && overlaps(*older, *command) && !older->completed &&
            !older->aborting)
          report_.fail("write tag 0x%04x completed before older overlapping write tag 0x%04x", beat.tag,
                       older->desc.tag);
      }
    }
    done = true;
  } else {
    uint32_t offset = command->desc.lpn & (kChunkMus - 1);
    uint32_t first_group = offset >> 2;
    uint32_t last_group = (offset + command->desc.count - 1) >> 2;
    uint32_t group = first_group + command->next_group;
    if (group > last_group) {
      report_.fail("read tag 0x%04x has more beats than groups", beat.tag);
      return;
    }
    uint32_t mask = 0;
    for (uint32_t lane = 0; lane < 4; lane++) {
      uint32_t mu = 4 * group + lane;
      if (mu >= offset && mu < offset + command->desc.count) mask |= 1u << lane;
    }
    if (beat.mask != mask)
      report_.fail("read tag 0x%04x group %u mask %x, expected %x", beat.tag, group, beat.mask, mask);
    if (beat.last != (group == last_group))
      report_.fail("read tag 0x%04x group %u last=%d, expected %d", beat.tag, group, beat.last, group == last_group);
    if (beat.status == kCplReadError) {
      command->read_error = true;
    } else if (beat.status != kCplOk) {
      report_.fail("read tag 0x%04x beat status %u", beat.tag, beat.status);
    } else if (command->read_error) {
      report_.fail("read tag 0x%04x beat OK after an earlier READ_ERROR beat", beat.tag);
    }
    for (uint32_t lane = 0; lane < 4; lane++)
      if (mask & (1u << lane)) command->got[4 * group + lane - offset] = beat.ppas[lane];
    command->next_group++;
    open_read_ = beat.last ? nullptr : command;
    if (beat.last) {
      finish_read(*command, cycle);
      done = true;
      if (power_failed()) reads_after_power_fail_++;
    }
  }

  if (done) {
    command->completed = true;
    command->cpl_cycle = cycle;
    by_tag_.erase(beat.tag);
  }
}

// Power failure

void RefModel::on_power_fail(uint64_t cycle) {
  if (!power_failed()) power_fail_cycle_ = cycle;
}

void RefModel::check_reads_after_power_fail() {
  if (!open_read_) return;
  uint32_t offset = open_read_->desc.lpn & (kChunkMus - 1);
  uint32_t groups = ((offset + open_read_->desc.count - 1) >> 2) - (offset >> 2) + 1;
  report_.fail("read tag 0x%04x stopped after %u of %u beats following the power failure at %" PRIu64,
               open_read_->desc.tag, open_read_->next_group, groups, power_fail_cycle_);
}

uint32_t RefModel::value_at(uint32_t lpn, uint64_t prefix) const {
  uint32_t value = initial(lpn);
  auto it = history_.find(lpn);
  if (it == history_.end()) return value;
  for (const auto& step : it->second) {
    if (step.first >= prefix) break;
    value = step.second;
  }
  return value;
}

// Check a read against every allowed prefix of durable records
//
// The COMMIT records a read sees form one prefix in sequence order that holds
// every record durable when the read was accepted. A GC remap that was durable
// but not applied at that point may be seen or not, each LPN on its own.

bool RefModel::read_value_allowed(uint32_t lpn, uint32_t value, uint64_t prefix, uint64_t accept_cycle) const {
  auto it = history_.find(lpn);
  if (it == history_.end()) return value == initial(lpn);
  const auto& steps = it->second;
  int base = -1;
  size_t limit = steps.size();
  for (size_t k = 0; k < steps.size(); k++) {
    bool commit = record_type(steps[k].first) == kRecCommit;
    if (!commit) continue;
    if (steps[k].first < prefix) {
      base = (int)k;
    } else {
      limit = k;
      break;
    }
  }
  int lowest = base;
  for (size_t k = base + 1; k < limit; k++) {
    auto applied = applied_cycle_.find(steps[k].first);
    if (applied != applied_cycle_.end() && applied->second < accept_cycle) lowest = (int)k;
  }
  for (int k = lowest; k < (int)limit; k++) {
    uint32_t at = k < 0 ? initial(lpn) : steps[k].second;
    if (at == value) return true;
  }
  return false;
}

uint32_t RefModel::record_type(uint64_t seq) const {
  auto info = record_info_.find(seq);
  return info == record_info_.end() ? 0 : info->second.first;
}

void RefModel::finish_read(Command& command, uint64_t cycle) {
  (void)cycle;
  if (command.read_error) {
    if (read_errors_allowed <= 0)
      report_.fail("read tag 0x%04x completed READ_ERROR with no AXI read error injected", command.desc.tag);
    else
      read_errors_allowed--;
    return;
  }
  uint64_t low = command.read_lo;
  uint64_t high = next_seq_;
  std::set<uint64_t> candidates{low};
  for (uint32_t i = 0; i < command.desc.count; i++) {
    auto it = history_.find(command.desc.lpn + i);
    if (it == history_.end()) continue;
    for (const auto& step : it->second)
      if (record_type(step.first) == kRecCommit && step.first + 1 > low && step.first + 1 <= high)
        candidates.insert(step.first + 1);
  }
  for (uint64_t prefix : candidates) {
    bool match = true;
    for (uint32_t i = 0; i < command.desc.count && match; i++)
      match = read_value_allowed(command.desc.lpn + i, command.got[i], prefix, command.accept_cycle);
    if (match) return;
  }
  std::string detail;
  char line[256];
  int listed = 0;
  for (uint32_t k = 0; k < 2 * command.desc.count && listed < 4; k++) {
    uint32_t i = k % command.desc.count;
    uint32_t lpn = command.desc.lpn + i;
    uint32_t at_low = value_at(lpn, low);
    uint32_t at_high = value_at(lpn, high);
    bool off_low = command.got[i] != at_low;
    if (k < command.desc.count ? !off_low : (off_low || command.got[i] == at_high)) continue;
    snprintf(line, sizeof(line), "\n    LPN 0x%08x seen 0x%08x, 0x%08x after records before 0x%" PRIx64
             ", 0x%08x after records before 0x%" PRIx64 "; history:",
             lpn, command.got[i], at_low, low, at_high, high);
    detail += line + describe_history(lpn);
    listed++;
  }
  report_.fail("read tag 0x%04x LPN 0x%08x count %u accepted at %" PRIu64 " matches no prefix of the durable COMMIT "
               "records that holds every record durable before it%s",
               command.desc.tag, command.desc.lpn, command.desc.count, command.accept_cycle, detail.c_str());
}

std::string RefModel::describe_history(uint32_t lpn) const {
  static const char* types[4] = {"?", "COMMIT", "GC", "RELEASE"};
  std::string text;
  char line[128];
  snprintf(line, sizeof(line), " initial 0x%08x", initial(lpn));
  text += line;
  auto it = history_.find(lpn);
  if (it == history_.end()) return text;
  size_t first = it->second.size() > 4 ? it->second.size() - 4 : 0;
  for (size_t k = first; k < it->second.size(); k++) {
    uint64_t seq = it->second[k].first;
    auto info = record_info_.find(seq);
    uint32_t type = info == record_info_.end() ? 0 : info->second.first & 3;
    uint64_t durable = info == record_info_.end() ? 0 : info->second.second;
    auto applied = applied_cycle_.find(seq);
    snprintf(line, sizeof(line), ", %s seq 0x%" PRIx64 " durable at %" PRIu64 " applied at %" PRIu64 " -> 0x%08x",
             types[type], seq, durable, applied == applied_cycle_.end() ? 0 : applied->second, it->second[k].second);
    text += line;
  }
  return text;
}

// Release port

void RefModel::expect_release(uint32_t ppa, uint32_t reason, uint64_t seq) {
  auto entry = ledger_.find(ppa);
  if (entry == ledger_.end()) {
    report_.fail("record seq 0x%" PRIx64 " releases PPA 0x%08x that the block never held", seq, ppa);
    return;
  }
  if (entry->second.state == PpaState::kReleasePending || entry->second.state == PpaState::kReleased) {
    report_.fail("record seq 0x%" PRIx64 " releases PPA 0x%08x a second time", seq, ppa);
    return;
  }
  entry->second.state = PpaState::kReleasePending;
  releases_.push_back(ExpectedRelease{ppa, reason, seq});
}

void RefModel::on_release(uint32_t ppa, uint32_t reason, uint64_t seq) {
  auto entry = ledger_.find(ppa);
  if (entry != ledger_.end() && entry->second.state == PpaState::kReleased) {
    report_.fail("PPA 0x%08x released twice (reason %u seq 0x%" PRIx64 ")", ppa, reason, seq);
    return;
  }

  // Find the next release of the same record
  auto front = std::find_if(releases_.begin(), releases_.end(), [&](const ExpectedRelease& e) { return e.seq == seq; });
  if (front == releases_.end()) {
    report_.fail("unexpected release PPA 0x%08x reason %u seq 0x%" PRIx64 ", none expected from that record", ppa,
                 reason, seq);
    return;
  }
  auto pending = apply_writes_left_.find(seq);
  if (pending != apply_writes_left_.end() && pending->second > 0)
    report_.fail("release PPA 0x%08x reason %u seq 0x%" PRIx64 " before %u L2P entries of its record were written", ppa,
                 reason, seq, pending->second);
  auto match = front;
  if (front->ppa != ppa || front->reason != reason) {
    match = std::find_if(front, releases_.end(), [&](const ExpectedRelease& e) {
      return e.ppa == ppa && e.reason == reason && e.seq == seq;
    });
    if (strict_release_order || match == releases_.end())
      report_.fail("release PPA 0x%08x reason %u seq 0x%" PRIx64 ", expected PPA 0x%08x reason %u next from that record",
                   ppa, reason, seq, front->ppa, front->reason);
    if (match == releases_.end()) return;
  }
  releases_.erase(match);
  if (entry != ledger_.end()) entry->second.state = PpaState::kReleased;
}

// GC port

void RefModel::on_gc_req(const GcReq& req, uint64_t cycle) {
  if (gc_.count(req.tag)) report_.fail("testbench reused GC tag %u while in flight", req.tag);
  if (replaying_ && cycle <= replay_running_until_)
    report_.fail("GC tag %u taken at cycle %" PRIu64 " while the replay runs", req.tag, cycle);
  else if (replaying_)
    taken_in_replay_.push_back({req.tag, cycle});
  else if (!journal_started_)
    report_.fail("GC tag %u taken at cycle %" PRIu64 " before the journal was started", req.tag, cycle);
  GcEntry entry;
  entry.req = req;
  entry.accept_cycle = cycle;
  entry.error = req.src == req.dst || req.src == kPpaNone || req.dst == kPpaNone;
  if (!entry.error) {
    // A released PPA may come back as a destination once its superblock is erased
    auto held = ledger_.find(req.dst);
    if (held != ledger_.end() && held->second.state != PpaState::kReleased)
      report_.fail("testbench offered GC destination 0x%08x while %s", req.dst, ppa_state_name(held->second.state));
    ledger_[req.dst] = PpaEntry{PpaState::kGcHeld, nullptr, -1};
  }
  gc_[req.tag] = entry;
}

void RefModel::on_replay_running(uint64_t cycle) {
  replay_running_until_ = std::max(replay_running_until_, cycle);
  for (const auto& taken : taken_in_replay_)
    if (taken.second <= cycle)
      report_.fail("GC tag %u taken at cycle %" PRIu64 " while the replay runs (still busy at %" PRIu64 ")",
                   taken.first, taken.second, cycle);
  taken_in_replay_.erase(std::remove_if(taken_in_replay_.begin(), taken_in_replay_.end(),
                                        [cycle](const std::pair<uint8_t, uint64_t>& taken) {
                                          return taken.second <= cycle;
                                        }),
                         taken_in_replay_.end());
}

void RefModel::on_replay_done() {
  replaying_ = false;
  journal_started_ = true;
  taken_in_replay_.clear();
}

void RefModel::on_gc_rsp(uint8_t tag, uint32_t result) {
  auto it = gc_.find(tag);
  if (it == gc_.end()) {
    report_.fail("GC response for tag %u that is not in flight", tag);
    return;
  }
  if (it->second.error) {
    if (result != kGcError) report_.fail("GC tag %u answered %u, expected ERROR", tag, result);
  } else if (!it->second.decided) {
    report_.fail("GC tag %u answered %u before its GC record is durable", tag, result);
  } else if (result != it->second.result) {
    report_.fail("GC tag %u answered %u, expected %u", tag, result, it->second.result);
  }
  gc_.erase(it);
}

// Durable journal records

void RefModel::on_record(const Record& record) {
  const Beat& header = record.beats[0];
  uint32_t magic = header.w[0] & 0xFF;
  uint32_t type = (header.w[0] >> 8) & 3;
  uint32_t flags = (header.w[0] >> 10) & 3;
  uint32_t length = (header.w[0] >> 12) & 0xFFF;
  uint32_t count = (header.w[0] >> 24) & 0x3F;
  uint32_t reserved = header.w[0] >> 30;
  uint32_t aux = header.w[1];
  uint64_t seq = header.w[2] | ((uint64_t)header.w[3] << 32);

  if (magic != 0xA7 || reserved != 0 || length != record.beats.size() || length < 2)
    report_.fail("record at offset %u: magic 0x%02x reserved %u length %u", record.offset, magic, reserved, length);

  // Check the CRC beat
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < record.beats.size(); i++)
    for (int word = 0; word < 4; word++)
      for (int byte = 0; byte < 4; byte++) bytes.push_back((record.beats[i].w[word] >> (8 * byte)) & 0xFF);
  uint32_t crc = crc32c(bytes.data(), bytes.size());
  const Beat& last = record.beats.back();
  if (last.w[0] != crc || last.w[1] != 0 || last.w[2] != 0 || last.w[3] != 0)
    report_.fail("record seq 0x%" PRIx64 " at offset %u: CRC beat %08x_%08x_%08x_%08x, expected CRC 0x%08x", seq,
                 record.offset, last.w[3], last.w[2], last.w[1], last.w[0], crc);

  if (seq != next_seq_) report_.fail("record at offset %u has seq 0x%" PRIx64 ", expected 0x%" PRIx64, record.offset, seq, next_seq_);
  if (record.offset != tail_off_)
    report_.fail("record seq 0x%" PRIx64 " at offset %u, expected offset %u", seq, record.offset, tail_off_);
  next_seq_ = seq + 1;
  tail_off_ = (record.offset + (uint32_t)record.beats.size()) % kRingBeats;
  records_++;
  record_info_[seq] = {type, record.durable_cycle};

  switch (type) {
    case kRecCommit:
      if (flags != 0) report_.fail("COMMIT seq 0x%" PRIx64 " flags %u", seq, flags);
      apply_commit(record, seq, aux, count);
      break;
    case kRecGc:
      if (flags != 0 || count != 0) report_.fail("GC seq 0x%" PRIx64 " flags %u count %u", seq, flags, count);
      apply_gc(record, seq);
      break;
    case kRecRelease:
      if (count != 0) report_.fail("RELEASE seq 0x%" PRIx64 " count %u", seq, count);
      apply_release(record, seq, aux, flags);
      break;
    default:
      report_.fail("record seq 0x%" PRIx64 " has type %u", seq, type);
  }
}

void RefModel::apply_commit(const Record& record, uint64_t seq, uint32_t lpn, uint32_t count) {
  uint32_t offset = lpn & (kChunkMus - 1);
  if (count < 1 || count > kChunkMus || offset + count > kChunkMus) {
    report_.fail("COMMIT seq 0x%" PRIx64 " LPN 0x%08x count %u is not a valid range", seq, lpn, count);
    return;
  }
  uint32_t first_group = offset >> 2;
  uint32_t last_group = (offset + count - 1) >> 2;
  if (record.beats.size() != 2 + last_group - first_group + 1) {
    report_.fail("COMMIT seq 0x%" PRIx64 " length %zu, expected %u", seq, record.beats.size(),
                 2 + last_group - first_group + 1);
    return;
  }

  // Find the command from its payload PPAs
  Command* command = nullptr;
  std::vector<uint32_t> ppas(count, kPpaNone);
  for (uint32_t group = first_group; group <= last_group; group++) {
    const Beat& beat = record.beats[1 + group - first_group];
    for (uint32_t lane = 0; lane < 4; lane++) {
      uint32_t mu = 4 * group + lane;
      bool inside = mu >= offset && mu < offset + count;
      if (!inside) {
        if (beat.w[lane] != kPpaNone)
          report_.fail("COMMIT seq 0x%" PRIx64 " lane of MU %u outside the command holds 0x%08x", seq, mu, beat.w[lane]);
        continue;
      }
      ppas[mu - offset] = beat.w[lane];
      auto entry = ledger_.find(beat.w[lane]);
      if (!command && entry != ledger_.end()) command = entry->second.command;
    }
  }
  if (!command || command->desc.lpn != lpn || command->desc.count != count || command->desc.read) {
    report_.fail("COMMIT seq 0x%" PRIx64 " LPN 0x%08x count %u matches no write in flight (first PPA 0x%08x)", seq, lpn,
                 count, ppas[0]);
    return;
  }
  if (command->committed) report_.fail("tag 0x%04x committed twice (seq 0x%" PRIx64 ")", command->desc.tag, seq);
  if (command->aborting) report_.fail("aborted tag 0x%04x got a COMMIT record", command->desc.tag);
  if (command->passed != count)
    report_.fail("tag 0x%04x COMMIT seq 0x%" PRIx64 " with %u of %u programs passed", command->desc.tag, seq,
                 command->passed, count);
  for (uint32_t i = 0; i < count; i++) {
    if (ppas[i] != command->ppa[i] || command->mu[i] != MuState::kPassed)
      report_.fail("COMMIT seq 0x%" PRIx64 " MU %u PPA 0x%08x, expected programmed PPA 0x%08x", seq, offset + i,
                   ppas[i], command->ppa[i]);
  }

  // Check submission order against older overlapping writes
  for (const auto& other : by_tag_) {
    const Command* older = other.second;
    if (older->id < command->id && !older->desc.read && overlaps(*older, *command) && !older->committed &&
        !older->aborting)
      report_.fail("COMMIT of tag 0x%04x (seq 0x%" PRIx64 ") before older overlapping write tag 0x%04x", command->desc.tag,
                   seq, older->desc.tag);
  }

  command->committed = true;
  command->seq = seq;
  command->jnl_aw_cycle = record.aw_cycle;
  command->durable_cycle = record.durable_cycle;
  command->applies_left = count;
  by_seq_[seq] = command;
  apply_writes_left_[seq] = count;
  counter_commits++;

  // Move the map and queue the releases in MU order
  for (uint32_t i = 0; i < count; i++) {
    uint32_t target = lpn + i;
    uint32_t previous = current(target);
    if (previous != kPpaNone) expect_release(previous, kRelOverwritten, seq);
    map_[target] = ppas[i];
    history_[target].push_back({seq, ppas[i]});
    applies_[target].push_back({seq, ppas[i]});
    pending_applies_++;
    auto entry = ledger_.find(ppas[i]);
    if (entry != ledger_.end()) entry->second.state = PpaState::kMapped;
  }
}

void RefModel::apply_gc(const Record& record, uint64_t seq) {
  const Beat& header = record.beats[0];
  uint32_t lpn = header.w[1];
  if (record.beats.size() != 3) {
    report_.fail("GC seq 0x%" PRIx64 " length %zu, expected 3", seq, record.beats.size());
    return;
  }
  const Beat& payload = record.beats[1];
  GcReq req{(uint8_t)(payload.w[2] & 0xFF), lpn, payload.w[0], payload.w[1]};
  if ((payload.w[2] >> 8) != 0 || payload.w[3] != 0)
    report_.fail("GC seq 0x%" PRIx64 " payload has nonzero reserved bits", seq);
  auto it = gc_.find(req.tag);
  if (it == gc_.end() || it->second.decided || it->second.error || it->second.req.lpn != lpn ||
      it->second.req.src != req.src || it->second.req.dst != req.dst) {
    report_.fail("GC seq 0x%" PRIx64 " (tag %u LPN 0x%08x src 0x%08x dst 0x%08x) matches no GC request in flight", seq,
                 req.tag, lpn, req.src, req.dst);
    return;
  }
  it->second.decided = true;
  if (current(lpn) == req.src) {
    it->second.result = kGcLanded;
    counter_gc_landed++;
    expect_release(req.src, kRelGcSource, seq);
    map_[lpn] = req.dst;
    history_[lpn].push_back({seq, req.dst});
    applies_[lpn].push_back({seq, req.dst});
    pending_applies_++;
    apply_writes_left_[seq] = 1;
    ledger_[req.dst].state = PpaState::kMapped;
  } else {
    it->second.result = kGcDropped;
    counter_gc_dropped++;
    expect_release(req.dst, kRelGcDropped, seq);
  }
}

void RefModel::apply_release(const Record& record, uint64_t seq, uint32_t aux, uint32_t flags) {
  uint32_t sections[3] = {aux & 0xF, (aux >> 4) & 0xFFF, (aux >> 16) & 0xF};
  if (aux >> 20) report_.fail("RELEASE seq 0x%" PRIx64 " header bits 63:52 are 0x%03x", seq, aux >> 20);
  uint32_t beats = 2 + sections[0] + sections[1] + sections[2];
  if (record.beats.size() != beats) {
    report_.fail("RELEASE seq 0x%" PRIx64 " length %zu, expected %u for section beats %u/%u/%u", seq,
                 record.beats.size(), beats, sections[0], sections[1], sections[2]);
    return;
  }

  // Release every named lane with the reason of its section
  static const uint32_t reasons[3] = {kRelRetired, kRelRolledBack, kRelGcDropped};
  bool summary = (flags & 1) != 0;
  uint32_t index = 1;
  for (int section = 0; section < 3; section++) {
    for (uint32_t beat_index = 0; beat_index < sections[section]; beat_index++, index++) {
      const Beat& beat = record.beats[index];
      for (uint32_t lane = 0; lane < 4; lane++) {
        uint32_t ppa = beat.w[lane];
        if (ppa == kPpaNone) continue;
        auto entry = ledger_.find(ppa);
        PpaState state = entry == ledger_.end() ? PpaState::kReleased : entry->second.state;
        Command* owner = entry == ledger_.end() ? nullptr : entry->second.command;
        if (section == 0) {
          if (state != PpaState::kFailed)
            report_.fail("RELEASE seq 0x%" PRIx64 " retires PPA 0x%08x in state %s", seq, ppa, ppa_state_name(state));
          counter_retired++;
        } else if (section == 1) {
          // A summary may roll back a PPA taken from the grant port before its program was issued
          bool granted = summary && state == PpaState::kGranted;
          if (!granted && (!owner || (!owner->aborting && !summary) || owner->committed))
            report_.fail("RELEASE seq 0x%" PRIx64 " rolls back PPA 0x%08x of no aborted command", seq, ppa);
          if (owner) owner->rollback_durable = true;
          counter_rolled_back++;
        } else if (state != PpaState::kGcHeld) {
          report_.fail("RELEASE seq 0x%" PRIx64 " drops GC PPA 0x%08x in state %s", seq, ppa, ppa_state_name(state));
        }
        if (state == PpaState::kFailed) failed_held_--;
        expect_release(ppa, reasons[section], seq);
      }
    }
  }
}

// L2P table writes

void RefModel::on_l2p_write(uint32_t lpn, uint32_t value, uint64_t aw_cycle, uint64_t cycle) {
  auto& queue = applies_[lpn];
  if (queue.empty()) {
    report_.fail("L2P write of LPN 0x%08x = 0x%08x with no durable record left to apply", lpn, value);
    return;
  }
  if (queue.front().second != value) {
    report_.fail("L2P write of LPN 0x%08x = 0x%08x, expected 0x%08x of record seq 0x%" PRIx64, lpn, value,
                 queue.front().second, queue.front().first);
    auto match = std::find_if(queue.begin(), queue.end(), [&](const auto& e) { return e.second == value; });
    if (match == queue.end()) return;
    pending_applies_ -= match - queue.begin();
    queue.erase(queue.begin(), match);
  }
  applied_cycle_[queue.front().first] = cycle;
  auto left = apply_writes_left_.find(queue.front().first);
  if (left != apply_writes_left_.end() && left->second > 0) left->second--;
  auto owner = by_seq_.find(queue.front().first);
  if (owner != by_seq_.end()) {
    Command* command = owner->second;
    if (command->l2p_aw_cycle == 0) command->l2p_aw_cycle = aw_cycle;
    if (command->applies_left > 0 && --command->applies_left == 0) command->l2p_done_cycle = cycle;
  }
  queue.pop_front();
  pending_applies_--;
}

std::string RefModel::describe_inflight(size_t limit) const {
  std::vector<const Command*> waiting;
  for (const auto& entry : by_tag_) waiting.push_back(entry.second);
  std::sort(waiting.begin(), waiting.end(), [](const Command* a, const Command* b) { return a->id < b->id; });
  std::string text;
  char line[256];
  if (failed_held_) {
    snprintf(line, sizeof(line), "\n    %" PRIu64 " failed PPAs wait for a RELEASE record", failed_held_);
    text += line;
  }
  for (size_t i = 0; i < waiting.size() && i < limit; i++) {
    const Command* c = waiting[i];
    snprintf(line, sizeof(line),
             "\n    tag 0x%04x %s LPN 0x%08x count %u accepted %" PRIu64
             ": programs passed %u failed %u outstanding %u, aborting %d, committed %d, presented %d",
             c->desc.tag, !c->valid ? "invalid" : c->desc.read ? "read" : "write", c->desc.lpn, c->desc.count,
             c->accept_cycle, c->passed, c->fails, c->outstanding, c->aborting, c->committed,
             c->cpl_presented != UINT64_MAX);
    text += line;
  }
  return text;
}

// End-of-test checks

void RefModel::check_drained() {
  int reported = 0;
  for (const auto& entry : by_tag_) {
    const Command* command = entry.second;
    if (reported++ < 8)
      report_.fail("tag 0x%04x (%s LPN 0x%08x count %u) never completed: passed %u/%u, committed %d",
                   command->desc.tag, command->desc.read ? "read" : "write", command->desc.lpn, command->desc.count,
                   command->passed, command->desc.count, command->committed);
  }
  if (!releases_.empty())
    report_.fail("%zu expected releases never seen, first PPA 0x%08x reason %u seq 0x%" PRIx64, releases_.size(),
                 releases_.front().ppa, releases_.front().reason, releases_.front().seq);
  if (pending_applies_ != 0) {
    for (const auto& entry : applies_)
      if (!entry.second.empty()) {
        report_.fail("%" PRIu64 " L2P entries never written, e.g. LPN 0x%08x = 0x%08x of seq 0x%" PRIx64,
                     pending_applies_, entry.first, entry.second.front().second, entry.second.front().first);
        break;
      }
  }
  if (!gc_.empty()) report_.fail("%zu GC requests never answered", gc_.size());

  // Check the ledger and the uniqueness of mappings
  reported = 0;
  for (const auto& entry : ledger_) {
    if (entry.second.state != PpaState::kMapped && entry.second.state != PpaState::kReleased && reported++ < 8)
      report_.fail("PPA 0x%08x lost in state %s", entry.first, ppa_state_name(entry.second.state));
  }
  std::unordered_map<uint32_t, uint32_t> owners;
  for (const auto& entry : map_) {
    if (entry.second == kPpaNone) continue;
    auto inserted = owners.emplace(entry.second, entry.first);
    if (!inserted.second)
      report_.fail("PPA 0x%08x mapped by LPN 0x%08x and LPN 0x%08x", entry.second, inserted.first->second,
                   entry.first);
    auto state = ledger_.find(entry.second);
    if (state == ledger_.end() || state->second.state != PpaState::kMapped)
      report_.fail("mapped PPA 0x%08x of LPN 0x%08x is not in the ledger as mapped", entry.second, entry.first);
  }
}

void RefModel::check_table(const std::function<uint32_t(uint32_t)>& read_entry) {
  int reported = 0;
  std::vector<uint32_t> lpns;
  for (const auto& entry : map_) lpns.push_back(entry.first);
  std::sort(lpns.begin(), lpns.end());
  for (uint32_t lpn : lpns) {
    uint32_t seen = read_entry(lpn);
    uint32_t expected = map_[lpn];
    if (seen != expected && reported++ < 8)
      report_.fail("L2P table LPN 0x%08x holds 0x%08x, expected 0x%08x", lpn, seen, expected);
  }
}

}  // namespace bza
