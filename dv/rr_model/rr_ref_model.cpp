// Read-recovery reference model

#include "rr_ref_model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

namespace bza {
namespace rr {

// Beat and bit conversion

Bits bits_of(const std::vector<Beat>& beats) {
  Bits bits(beats.size() * kBeatBits);
  for (size_t b = 0; b < beats.size(); b++)
    for (int i = 0; i < kBeatBits; i++) bits[b * kBeatBits + i] = (beats[b].word[i / 64] >> (i % 64)) & 1;
  return bits;
}

std::vector<Beat> beats_of(const Bits& bits, int first_bit, int count) {
  std::vector<Beat> beats(count);
  for (int b = 0; b < count; b++)
    for (int i = 0; i < kBeatBits; i++)
      if (bits[first_bit + b * kBeatBits + i]) beats[b].word[i / 64] |= 1ull << (i % 64);
  return beats;
}

// Registers

uint32_t Registers::retry_reset(int step) {
  int offset = step == 0 ? 0 : (step & 1 ? -4 * (step + 1) / 2 : 4 * step / 2);
  uint32_t byte = (uint8_t)(int8_t)offset;
  return byte | byte << 8 | byte << 16 | byte << 24;
}

void Registers::reset() {
  *this = Registers();
  for (int p = 0; p < kPages; p++) {
    delta[p] = 4 | 8 << 8 | 12 << 16;
    const int row[8] = {12, 7, 4, 1, -1, -4, -7, -12};
    llr_lo[p] = llr_hi[p] = 0;
    for (int n = 0; n < 4; n++) {
      llr_lo[p] |= (uint32_t)(row[n] & 0x1F) << (8 * n);
      llr_hi[p] |= (uint32_t)(row[n + 4] & 0x1F) << (8 * n);
    }
    for (int s = 0; s < kSteps; s++) retry[p][s] = retry_reset(s);
  }
}

JobParams Registers::copy(int page) const {
  JobParams p;
  for (int n = 0; n < 8; n++) {
    uint32_t field = ((n < 4 ? llr_lo[page] : llr_hi[page]) >> (8 * (n % 4))) & 0x1F;
    p.llr[n] = (int8_t)(field & 0x10 ? (int)field - 32 : (int)field);
  }
  for (int k = 0; k < 3; k++) p.delta[k] = (delta[page] >> (8 * k)) & 0x7F;
  p.hard_mag = hard_mag;
  p.offset = offset;
  p.hard_iter = hard_iter;
  p.soft_iter = soft_iter;
  p.soft_reads = soft_reads;
  p.retry_max = retry_max;
  p.retry_steps = retry_steps;
  return p;
}

// Model

RefModel::RefModel(Reporter& report) : report_(report) { reset(0); }

void RefModel::fail(const char* fmt, ...) {
  char text[2048];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  report_.fail("model: %s", text);
}

int RefModel::active_jobs() const {
  int count = (int)unbound_.size() + (int)no_read_jobs_.size();
  for (const Job& job : jobs_) count += job.active;
  return count;
}

uint64_t RefModel::drain_started() const {
  uint64_t first = ~0ull;
  for (const auto& item : reads_)
    if (item.second.draining) first = std::min(first, item.second.drain_cycle);
  return first;
}

bool RefModel::waiting_for_first_read(uint64_t addr) const {
  for (const Pending& pending : unbound_)
    if (pending.request.addr == addr) return true;
  return false;
}

bool RefModel::quiet(uint64_t cycle) const {
  return active_jobs() == 0 && reads_.empty() && cycle > last_event_ + 12;
}

uint32_t RefModel::counter(uint16_t addr) const { return (uint32_t)counters_.at((addr - reg::kCntRequests) / 4); }

int RefModel::errlog_pending() const {
  int count = 0;
  for (const Expected& e : errlog_) count += !e.optional;
  return count;
}

void RefModel::reset(uint64_t cycle) {
  regs_.reset();
  for (int p = 0; p < kPages; p++)
    for (int s = 0; s < kSteps; s++) retry_changes_[p * kSteps + s].assign(1, {cycle, regs_.retry[p][s]});
  history_.fill(0);
  history_cycle_.fill(cycle);
  history_firmware_cycle_.fill(0);
  for (auto& pending : history_pending_) pending.clear();
  for (auto& either : history_either_) either.clear();
  unbound_.clear();
  no_read_jobs_.clear();
  for (Job& job : jobs_) job = Job();
  reads_.clear();
  fl_seen_ = false;
  reset_cycle_ = cycle;
  last_event_ = cycle;
  data_owner_ = nullptr;
  counters_.fill(0);
  irq_status_ = 0;
  errlog_.clear();
  errlog_held_ = 0;
  errlog_overflow_ = false;
  errlog_uncertain_ = false;
}

void RefModel::fl_idle(bool level, uint64_t cycle) {
  fl_idle_ = level;
  if (!level) return;
  fl_seen_ = true;

  // An overlong burst is answered once the flash is idle
  std::vector<int> drained;
  for (auto& item : reads_)
    if (item.second.draining) drained.push_back(item.first);
  if (!drained.empty()) cover("drain_ended_by_fl_idle");
  for (int tag : drained) {
    Read read = reads_[tag];
    reads_.erase(tag);
    answered(tag, read, false, cycle);
  }
}

// Requests

void RefModel::request_taken(const Request& request, uint64_t cycle) {
  last_event_ = cycle;
  if (!fl_seen_) fail("request 0x%04x taken before fl_idle was seen", request.host_tag);
  if (!regs_.enable) fail("request 0x%04x taken with CTRL.ENABLE clear", request.host_tag);
  int jobs_in_use = 0;
  for (const Job& job : jobs_) jobs_in_use += job.active;
  jobs_in_use += (int)unbound_.size() + (int)no_read_jobs_.size();
  if (jobs_in_use >= kJobs) fail("request 0x%04x taken with all %d jobs in use", request.host_tag, kJobs);

  Pending pending;
  pending.request = request;
  pending.params = regs_.copy(request.page);
  // A success writes its entry at its verdict, which the ports do not show,
  // so an update still waiting for its result may already be seen
  int entry = 4 * request.die + request.page;
  pending.hist = history_[entry];
  pending.hist_options.assign(1, history_[entry]);
  for (const auto* values : {&history_pending_[entry], &history_either_[entry]})
    for (int value : *values)
      if (std::find(pending.hist_options.begin(), pending.hist_options.end(), value) == pending.hist_options.end())
        pending.hist_options.push_back(value);
  if (pending.hist_options.size() > 1) cover("history_copy_during_update");
  pending.cycle = cycle;
  counters_[0]++;
  requests_++;

  for (const Job& job : jobs_)
    if (job.active && job.start.request.addr == request.addr) cover("two_jobs_one_codeword");
  for (const Pending& other : unbound_)
    if (other.request.addr == request.addr) cover("two_jobs_one_codeword");

  int hard_reads = std::min(pending.params.retry_max, pending.params.retry_steps - 1);
  bool soft = !(request.flags & kFlagNoSoft) && pending.params.soft_reads != 0;
  if (hard_reads <= 0 && !soft) {
    no_read_jobs_.emplace_back();
    Job& job = no_read_jobs_.back();
    job.active = true;
    job.start = pending;
    cover("job_without_reads");
    end_job(job, kUncorrectable, cycle);
    return;
  }
  unbound_.push_back(pending);
}

void RefModel::begin_hard(Job& job) {
  const JobParams& p = job.start.params;
  job.steps.clear();
  bool usable = job.start.hist != 0 && job.start.hist < p.retry_steps;
  if (usable) job.steps.push_back(job.start.hist);
  for (int s = 1; s < p.retry_steps; s++)
    if (!usable || s != job.start.hist) job.steps.push_back(s);
  if ((int)job.steps.size() > p.retry_max) job.steps.resize(std::max(p.retry_max, 0));
  job.phase = job.steps.empty() ? kSoft : kHard;
}

// Retry table values held since the job started

uint32_t RefModel::shifted(uint32_t base, int shift) const {
  uint32_t result = 0;
  for (int k = 0; k < 4; k++) {
    int value = (int8_t)(base >> (8 * k)) + shift;
    value = std::max(-128, std::min(127, value));
    result |= (uint32_t)(uint8_t)(int8_t)value << (8 * k);
  }
  return result;
}

bool RefModel::offsets_match(const Job& job, int step, int shift, uint32_t offsets) const {
  const auto& changes = retry_changes_[job.start.request.page * kSteps + step];
  for (size_t i = 0; i < changes.size(); i++) {
    bool held_after = i + 1 == changes.size() || changes[i + 1].first + 1 >= job.start.cycle;
    if (held_after && shifted(changes[i].second, shift) == offsets) return true;
  }
  return false;
}

static int soft_shift(const JobParams& p, int read) {
  if (read == 0) return 0;
  int magnitude = p.delta[(read - 1) / 2];
  return read & 1 ? magnitude : -magnitude;
}

// Commands

void RefModel::command_taken(const Command& command, uint64_t cycle) {
  last_event_ = cycle;
  counters_[1]++;
  int slot = command.tag >> 3;
  int index = command.tag & 7;
  Job& job = jobs_[slot];

  // Bind the job to the oldest matching request
  if (!job.active) {
    auto chosen = unbound_.end();
    for (int pass = 0; pass < 2 && chosen == unbound_.end(); pass++)
      for (auto it = unbound_.begin(); it != unbound_.end(); ++it) {
        if (it->request.addr != command.addr || it->request.page != command.page) continue;
        bool fits = false;
        for (int hist : it->hist_options) {
          Job trial;
          trial.start = *it;
          trial.start.hist = hist;
          begin_hard(trial);
          fits = trial.phase == kHard ? index == 0 && offsets_match(trial, trial.steps[0], 0, command.offsets)
                                      : index == 0 && offsets_match(trial, 0, 0, command.offsets);
          if (fits) {
            it->hist = hist;
            break;
          }
        }
        if (fits || pass == 1) {
          chosen = it;
          break;
        }
      }
    if (chosen == unbound_.end()) {
      fail("command tag 0x%02x (job %d) for address 0x%012llx page %d matches no waiting request", command.tag, slot,
           (unsigned long long)command.addr, command.page);
      return;
    }
    job = Job();
    job.active = true;
    job.start = *chosen;
    unbound_.erase(chosen);
    begin_hard(job);
    const JobParams& p = job.start.params;
    job.start.hit = job.start.hist != 0 && job.start.hist < p.retry_steps && p.retry_max > 0;
    counters_[11] += job.start.hit;
  }

  const Request& request = job.start.request;
  if (command.addr != request.addr || command.page != request.page)
    fail("command of job %d (host 0x%04x) carries address 0x%012llx page %d, the request 0x%012llx page %d", slot,
         request.host_tag, (unsigned long long)command.addr, command.page, (unsigned long long)request.addr,
         request.page);
  if (reads_.count(command.tag)) fail("command tag 0x%02x issued while its read is outstanding", command.tag);

  switch (job.phase) {
    case kEnded:
      fail("command tag 0x%02x of job %d (host 0x%04x) after the job ended", command.tag, slot, request.host_tag);
      return;
    case kHard: {
      int step = job.steps[job.next_step];
      if (job.next_step == 0 && step == job.start.hist) cover("history_step_first");
      if (job.outstanding) fail("job %d issued a hard read before the verdict of the last", slot);
      if (index != 0) fail("hard read of job %d has read index %d", slot, index);
      if (!offsets_match(job, step, 0, command.offsets))
        fail("hard read %d of job %d (host 0x%04x) carries offsets 0x%08x, not those of step %d (0x%08x)",
             job.reads + 1, slot, request.host_tag, command.offsets, step, regs_.retry[request.page][step]);
      job.step = step;
      job.next_step++;
      job.outstanding = true;
      break;
    }
    case kSoft: {
      const JobParams& p = job.start.params;
      if (job.soft_issued >= p.soft_reads) {
        fail("job %d issued more than SOFT_READS = %d soft reads", slot, p.soft_reads);
        return;
      }
      if (index != job.soft_issued) fail("soft read of job %d has index %d, expected %d", slot, index, job.soft_issued);
      int shift = soft_shift(p, job.soft_issued);
      if (!offsets_match(job, job.best_step, shift, command.offsets))
        fail("soft read %d of job %d (host 0x%04x) carries offsets 0x%08x, expected best step %d shifted by %d (0x%08x)",
             index, slot, request.host_tag, command.offsets, job.best_step, shift,
             shifted(regs_.retry[request.page][job.best_step], shift));
      job.soft_issued++;
      break;
    }
  }
  job.reads++;
  reads_[command.tag] = Read();
}

// Read data

void RefModel::beat_taken(uint8_t tag, const Beat& data, bool last, bool status, uint64_t cycle) {
  last_event_ = cycle;
  auto it = reads_.find(tag);
  if (it == reads_.end()) {
    if (!fl_seen_) {
      counters_[10] += last;
      cover("stray_before_fl_idle");
    } else {
      cover("stray_after_fl_idle");
      if (jobs_[tag >> 3].active) cover("stray_on_job_in_use");
      if (!jobs_[tag >> 3].active && unbound_.empty() && no_read_jobs_.empty()) cover("stray_on_free_job");
      counters_[9]++;
      if (last) log(kErrStray, tag, cycle);
    }
    return;
  }

  Read& read = it->second;
  if (read.draining) {
    if (last) {
      Read done = read;
      reads_.erase(it);
      answered(tag, done, false, cycle);
    }
    return;
  }
  read.beats++;
  read.data.push_back(data);
  if (last) {
    bool ok = true;
    if (status) {
      ok = false;
      cover(read.beats > 1 ? "failed_read_of_several_beats" : "failed_read");
    } else if (read.beats < kBeats) {
      ok = false;
      cover("short_burst");
      log(kErrLength, tag | read.beats << 8, cycle);
    }
    Read done = read;
    reads_.erase(it);
    answered(tag, done, ok, cycle);
  } else if (read.beats == kBeats) {
    log(kErrLength, tag | kBeats << 8, cycle);
    cover("long_burst");
    read.draining = true;
    read.drain_cycle = cycle;
    if (fl_idle_) {
      Read done = read;
      reads_.erase(it);
      answered(tag, done, false, cycle);
    }
  }
}

void RefModel::answered(int tag, const Read& read, bool ok, uint64_t cycle) {
  Job& job = jobs_[tag >> 3];
  const JobParams& p = job.start.params;
  const Code& code = block_code();
  if (!job.active) return;

  if (job.phase == kHard) {
    job.outstanding = false;
    if (!ok) {
      end_job(job, kReadFail, cycle);
      return;
    }
    Llrs channel = hard_llrs(bits_of(read.data), p.hard_mag);
    DecodeResult result = decode(code, channel, p.offset, p.hard_iter);
    counters_[6]++;
    counters_[7] += result.iterations;
    job.last_iterations = result.iterations;
    DecodeRecord record{tag >> 3, job.start.request.host_tag, false, job.step, result.success, result.iterations,
                        result.syndrome_weight, 0, cycle};
    if (result.success) record.corrected = corrected_bits(code, result.bits, channel);
    if (on_decode) on_decode(record);
    if (result.success) {
      job.decoded = result.bits;
      job.expected.corrected = (uint16_t)record.corrected;
      end_job(job, kRetryOk, cycle);
      return;
    }
    if (result.iterations == p.hard_iter) cover("hard_iteration_limit");
    if (result.syndrome_weight < job.best_weight) {
      job.best_weight = result.syndrome_weight;
      job.best_step = job.step;
    }
    if (job.next_step < job.steps.size()) return;
    cover((int)job.steps.size() == p.retry_max ? "retry_max_reached" : "retry_steps_used_up");
    bool soft = !(job.start.request.flags & kFlagNoSoft) && p.soft_reads != 0;
    if (!soft) {
      cover(p.soft_reads == 0 ? "soft_reads_zero" : "no_soft_flag");
      end_job(job, kUncorrectable, cycle);
      return;
    }
    job.phase = kSoft;
    return;
  }

  if (job.phase != kSoft) return;
  int index = tag & 7;
  if ((int)job.soft_sensed.size() < p.soft_reads) job.soft_sensed.resize(p.soft_reads);
  job.soft_answered++;
  if (index != job.soft_answered - 1) cover("soft_burst_out_of_order");
  if (index == p.soft_reads - 1 && job.soft_answered == 1) cover("soft_burst_last_first");
  if (!ok && job.soft_answered < job.soft_issued) cover("soft_read_failed_with_others_outstanding");
  if (ok)
    job.soft_sensed[index] = bits_of(read.data);
  else
    job.failed = true;
  if (job.soft_answered < p.soft_reads) return;
  if (job.failed) {
    end_job(job, kReadFail, cycle);
    return;
  }

  // Count the reads that sensed 1
  std::vector<uint8_t> counts(kBits, 0);
  for (const Bits& sensed : job.soft_sensed)
    for (int j = 0; j < kBits; j++) counts[j] += sensed[j];
  Llrs channel = soft_llrs(counts, p.llr);
  DecodeResult result = decode(code, channel, p.offset, p.soft_iter);
  cover(p.soft_reads == 7 ? "soft_set_of_7" : p.soft_reads == 5 ? "soft_set_of_5" : "soft_set_of_3");
  counters_[6]++;
  counters_[7] += result.iterations;
  job.last_iterations = result.iterations;
  if (!result.success && result.iterations == p.soft_iter) cover("soft_iteration_limit");
  DecodeRecord record{tag >> 3, job.start.request.host_tag, true, job.best_step, result.success, result.iterations,
                      result.syndrome_weight, 0, cycle};
  if (result.success) record.corrected = corrected_bits(code, result.bits, channel);
  if (on_decode) on_decode(record);
  if (result.success) {
    job.decoded = result.bits;
    job.expected.corrected = (uint16_t)record.corrected;
    end_job(job, kSoftOk, cycle);
  } else {
    end_job(job, kUncorrectable, cycle);
  }
}

void RefModel::end_job(Job& job, uint8_t status, uint64_t cycle) {
  job.phase = kEnded;

  // A failed read or a job without reads ends in the cycle the ports show.
  // A decode ends after its last beat, and a success before its first data
  // beat leaves.
  bool seen = status == kReadFail || job.reads == 0;
  job.end_first = seen ? cycle : cycle + 1;
  job.end_last = seen ? cycle : ~0ull;
  job.expected.host_tag = job.start.request.host_tag;
  job.expected.status = status;
  job.expected.reads = (uint8_t)job.reads;
  job.expected.step = (uint8_t)(status == kRetryOk ? job.step : job.best_step);
  job.expected.iterations = (uint8_t)job.last_iterations;
  if (status != kRetryOk && status != kSoftOk) job.expected.corrected = 0;
  if ((status == kRetryOk || status == kSoftOk) && !(job.start.request.flags & kFlagNoHistoryUpdate))
    history_pending_[4 * job.start.request.die + job.start.request.page].push_back(job.expected.step);
}

// Jobs that have ended with a host tag, after settling a swap between two
// requests that no port event could tell apart
std::vector<RefModel::Job*> RefModel::ended_with_host(uint16_t host_tag) {
  std::vector<Job*> found;
  for (Job& job : jobs_)
    if (job.active && job.phase == kEnded && job.start.request.host_tag == host_tag) found.push_back(&job);
  for (Job& job : no_read_jobs_)
    if (job.start.request.host_tag == host_tag) found.push_back(&job);
  if (!found.empty()) return found;

  Pending* owner = nullptr;
  for (Job& job : jobs_)
    if (job.active && job.start.request.host_tag == host_tag) owner = &job.start;
  for (Pending& pending : unbound_)
    if (pending.request.host_tag == host_tag) owner = &pending;
  if (!owner) return found;
  for (Job& job : jobs_)
    if (job.active && job.phase == kEnded && interchangeable(job.start, *owner)) {
      std::swap(job.start.request.host_tag, owner->request.host_tag);
      job.expected.host_tag = host_tag;
      found.push_back(&job);
      return found;
    }
  return found;
}

bool RefModel::interchangeable(const Pending& a, const Pending& b) const {
  const JobParams& x = a.params;
  const JobParams& y = b.params;
  return a.request.addr == b.request.addr && a.request.page == b.request.page && a.request.die == b.request.die &&
         a.request.flags == b.request.flags && a.hist == b.hist && x.llr == y.llr && x.delta[0] == y.delta[0] &&
         x.delta[1] == y.delta[1] && x.delta[2] == y.delta[2] && x.hard_mag == y.hard_mag && x.offset == y.offset &&
         x.hard_iter == y.hard_iter && x.soft_iter == y.soft_iter && x.soft_reads == y.soft_reads &&
         x.retry_max == y.retry_max && x.retry_steps == y.retry_steps;
}

// Outputs

void RefModel::data_taken(uint16_t host_tag, const Beat& data, bool last, uint64_t cycle) {
  last_event_ = cycle;
  if (!data_owner_) {
    std::vector<Job*> found = ended_with_host(host_tag);
    for (Job* job : found)
      if ((job->expected.status == kRetryOk || job->expected.status == kSoftOk) && job->data_beats == 0)
        data_owner_ = job;
    if (!data_owner_) {
      fail("data beat for host tag 0x%04x, which has no corrected job waiting to send", host_tag);
      return;
    }
  } else if (data_owner_->start.request.host_tag != host_tag) {
    fail("data beat for host tag 0x%04x inside the 64 beats of host tag 0x%04x", host_tag,
         data_owner_->start.request.host_tag);
    return;
  }

  Job& job = *data_owner_;
  if (job.data_beats == 0) job.end_last = std::min(job.end_last, cycle);
  int index = job.data_beats++;
  std::vector<Beat> expected = beats_of(job.decoded, index * kBeatBits, 1);
  if (data != expected[0])
    fail("data beat %d of host tag 0x%04x is %016llx%016llx, the model decoded %016llx%016llx", index, host_tag,
         (unsigned long long)data.word[1], (unsigned long long)data.word[0], (unsigned long long)expected[0].word[1],
         (unsigned long long)expected[0].word[0]);
  if (last != (index == kUserBeats - 1))
    fail("data beat %d of host tag 0x%04x has dout_last %d", index, host_tag, (int)last);

  // Compare with what was written
  const Bits* original = written ? written(job.start.request.addr) : nullptr;
  if (original) {
    Beat wanted = beats_of(*original, index * kBeatBits, 1)[0];
    if (data != wanted)
      fail("DATA CORRUPTION: host tag 0x%04x codeword 0x%012llx beat %d delivered %016llx%016llx, written "
           "%016llx%016llx",
           host_tag, (unsigned long long)job.start.request.addr, index, (unsigned long long)data.word[1],
           (unsigned long long)data.word[0], (unsigned long long)wanted.word[1], (unsigned long long)wanted.word[0]);
  }
  if (job.data_beats == kUserBeats) data_owner_ = nullptr;
}

void RefModel::result_taken(const Result& result, uint64_t cycle) {
  last_event_ = cycle;
  results_++;
  std::vector<Job*> found = ended_with_host(result.host_tag);
  if (found.empty()) {
    // Report a result that the model did not expect yet, and drop its job
    for (Job& job : jobs_)
      if (job.active && job.start.request.host_tag == result.host_tag) {
        fail("result status %d for host tag 0x%04x (job %d) before the model's job ended (%d reads made)",
             result.status, result.host_tag, (int)(&job - &jobs_[0]), job.reads);
        for (auto it = reads_.begin(); it != reads_.end();)
          it = (it->first >> 3) == (int)(&job - &jobs_[0]) ? reads_.erase(it) : std::next(it);
        job = Job();
        return;
      }
    for (auto it = unbound_.begin(); it != unbound_.end(); ++it)
      if (it->request.host_tag == result.host_tag) {
        fail("result status %d for host tag 0x%04x before any read of its job", result.status, result.host_tag);
        unbound_.erase(it);
        return;
      }
    fail("result for host tag 0x%04x, which has no job", result.host_tag);
    return;
  }

  Job& job = *found[0];
  check_result_order(job);
  const Result& e = job.expected;
  if (result.status != e.status || result.reads != e.reads || result.step != e.step ||
      result.iterations != e.iterations || result.corrected != e.corrected)
    fail("result of host tag 0x%04x: status %d reads %d step %d iterations %d corrected %d; the model expects status "
         "%d reads %d step %d iterations %d corrected %d",
         result.host_tag, result.status, result.reads, result.step, result.iterations, result.corrected, e.status,
         e.reads, e.step, e.iterations, e.corrected);
  bool corrected = e.status == kRetryOk || e.status == kSoftOk;
  if (corrected && job.data_beats != kUserBeats)
    fail("result of host tag 0x%04x after %d of its 64 data beats", result.host_tag, job.data_beats);
  if (data_owner_ == &job) data_owner_ = nullptr;

  // Counters, history, log and interrupt
  int slot = -1;
  for (int j = 0; j < kJobs; j++)
    if (&jobs_[j] == &job) slot = j;
  status_counts_[e.status]++;
  const char* names[4] = {"result_retry_ok", "result_soft_ok", "result_uncorrectable", "result_read_fail"};
  cover(names[e.status & 3]);
  if (corrected && (job.start.request.flags & kFlagNoHistoryUpdate)) cover("no_history_update");
  counters_[2 + e.status]++;
  if (corrected) counters_[8] += e.corrected;
  if (corrected && !(job.start.request.flags & kFlagNoHistoryUpdate))
    history_update(4 * job.start.request.die + job.start.request.page, job, cycle);
  if (e.status == kUncorrectable) {
    irq_status_ |= reg::kIrqUncorrectable;
    // A job without a read has no job index the model knows
    if (slot >= 0)
      log(kErrUncorrectable, (uint32_t)slot | (uint32_t)result.host_tag << 16, cycle);
    else
      log(kErrUncorrectable, (uint32_t)result.host_tag << 16, cycle, false, 0xFFFF0000u);
  }
  if (e.status == kReadFail) {
    irq_status_ |= reg::kIrqReadFail;
    log(kErrReadFail, (uint32_t)slot | (uint32_t)result.host_tag << 16, cycle);
  }

  if (slot >= 0) {
    job = Job();
  } else {
    for (auto it = no_read_jobs_.begin(); it != no_read_jobs_.end(); ++it)
      if (&*it == &job) {
        no_read_jobs_.erase(it);
        break;
      }
  }
}

// Results leave in the order in which their jobs end. Two jobs on one
// codeword run independently and their order is free.
void RefModel::check_result_order(const Job& job) {
  auto check = [&](const Job& other) {
    if (&other == &job || other.start.request.addr == job.start.request.addr) return;
    if (other.end_last < job.end_first)
      fail("result of host tag 0x%04x (ended in cycles %llu to %llu) left before that of host tag 0x%04x, which "
           "ended by cycle %llu",
           job.start.request.host_tag, (unsigned long long)job.end_first, (unsigned long long)job.end_last,
           other.start.request.host_tag, (unsigned long long)other.end_last);
    else if (job.end_last < other.end_first)
      cover("result_order_decided");
  };
  for (const Job& other : jobs_)
    if (other.active && other.phase == kEnded) check(other);
  for (const Job& other : no_read_jobs_) check(other);
}

// A firmware write or clear of the entry after the job's last beat may come
// before or after its update, which the ports do not show, so the entry may
// hold either value until a read of HIST_DATA tells
void RefModel::history_update(int entry, const Job& job, uint64_t cycle) {
  int step = job.expected.step;
  auto& pending = history_pending_[entry];
  auto found = std::find(pending.begin(), pending.end(), step);
  if (found != pending.end()) pending.erase(found);
  auto& either = history_either_[entry];
  if (history_firmware_cycle_[entry] >= job.end_first) {
    cover("history_write_during_update");
    if (either.empty()) either.push_back(history_[entry]);
    if (std::find(either.begin(), either.end(), step) == either.end()) either.push_back(step);
    if (either.size() == 1) either.clear();
  } else {
    history_[entry] = step;
    either.clear();
  }
  history_cycle_[entry] = cycle;
}

// Error log

void RefModel::log(uint32_t code, uint32_t detail, uint64_t cycle, bool optional, uint32_t mask) {
  last_event_ = cycle;
  Expected expected{ErrlogEntry{code, detail}, cycle, optional, mask};
  errlog_.push_back(expected);
  if ((int)errlog_.size() >= kErrlogDepth - 1) errlog_uncertain_ = true;
  if (optional) return;
  irq_status_ |= reg::kIrqErrlog;
  errlog_held_++;
  if (errlog_held_ >= kErrlogDepth - 1) errlog_uncertain_ = true;
  if (errlog_held_ > kErrlogDepth) {
    cover("errlog_overflow");
    errlog_overflow_ = true;
    irq_status_ |= reg::kIrqOverflow;
  }
}

void RefModel::errlog_popped(const ErrlogEntry& entry, uint64_t cycle) {
  (void)cycle;
  for (size_t i = 0; i < errlog_.size(); i++) {
    const Expected& candidate = errlog_[i];
    if (candidate.entry.code != entry.code || (candidate.entry.detail & candidate.mask) != (entry.detail & candidate.mask))
      continue;

    // Entries of one cycle may come in any order, and optional ones may be absent
    for (size_t k = 0; k < i; k++)
      if (!errlog_[k].optional && errlog_[k].cycle != candidate.cycle && !errlog_uncertain_) {
        fail("error log entry code %u detail 0x%08x came before the older entry code %u detail 0x%08x", entry.code,
             entry.detail, errlog_[k].entry.code, errlog_[k].entry.detail);
        break;
      }
    std::deque<Expected> kept;
    for (size_t k = 0; k < errlog_.size(); k++) {
      const Expected& e = errlog_[k];
      bool skipped = k < i && e.cycle != candidate.cycle && (e.optional || errlog_uncertain_);
      if (k == i || skipped) {
        if (!e.optional) errlog_held_--;
        continue;
      }
      kept.push_back(e);
    }
    errlog_.swap(kept);
    return;
  }
  fail("error log entry code %u detail 0x%08x was not expected", entry.code, entry.detail);
}

// Registers

// Entry 0 of a row must favour 0 and entry SOFT_READS must favour 1
bool RefModel::llr_rule(uint32_t lo, uint32_t hi, int soft_reads) {
  auto entry = [&](int n) {
    uint32_t field = ((n < 4 ? lo : hi) >> (8 * (n % 4))) & 0x1F;
    return field & 0x10 ? (int)field - 32 : (int)field;
  };
  return entry(0) > 0 && entry(soft_reads) < 0;
}

void RefModel::apb_write(uint16_t addr, uint32_t data, uint8_t strobe, bool slverr, uint64_t cycle) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strobe & (1 << b)) mask |= 0xFFu << (8 * b);
  bool decided = true;
  bool dummy = false;
  uint32_t current = register_read(addr, &dummy, &decided, cycle);
  uint32_t merged = (current & ~mask) | (data & mask);
  bool refused = false;
  addr &= 0xFFC;
  bool copied = (addr >= reg::kRetrySteps && addr <= reg::kIter) || (addr >= 0x080 && addr < 0x0C0);
  if (copied && active_jobs() > 0) cover("copied_register_written_during_job");
  if (addr >= 0x400 && addr < 0x500 && active_jobs() > 0) cover("retry_table_written_during_job");

  if (addr == reg::kCtrl) {
    regs_.enable = merged & 1;
    if (merged & reg::kCtrlClearCounters) counters_.fill(0);
    if (merged & reg::kCtrlHistClear) {
      history_.fill(0);
      history_cycle_.fill(cycle);
      history_firmware_cycle_.fill(cycle);
      for (auto& either : history_either_) either.clear();
    }
  } else if (addr == reg::kRetrySteps) {
    int value = merged & 0x1F;
    refused = value == 0 || value > 16;
    if (!refused) regs_.retry_steps = value;
  } else if (addr == reg::kRetryMax) {
    regs_.retry_max = merged & 0xF;
  } else if (addr == reg::kSoftReads) {
    int value = merged & 7;
    refused = !(value == 0 || value == 3 || value == 5 || value == 7);
    for (int p = 0; p < kPages && !refused && value != 0; p++)
      refused = !llr_rule(regs_.llr_lo[p], regs_.llr_hi[p], value);
    if (!refused) regs_.soft_reads = value;
  } else if (addr == reg::kHardMag) {
    refused = (merged & 0xF) == 0;
    if (!refused) regs_.hard_mag = merged & 0xF;
  } else if (addr == reg::kOffset) {
    regs_.offset = merged & 3;
  } else if (addr == reg::kIter) {
    refused = (merged & 0x1F) == 0 || ((merged >> 8) & 0x1F) == 0;
    if (!refused) {
      regs_.hard_iter = merged & 0x1F;
      regs_.soft_iter = (merged >> 8) & 0x1F;
    }
  } else if (addr == reg::kHistAddr) {
    regs_.hist_addr = merged & 0xFF;
  } else if (addr == reg::kHistData) {
    history_[regs_.hist_addr] = merged & 0xF;
    history_cycle_[regs_.hist_addr] = cycle;
    history_firmware_cycle_[regs_.hist_addr] = cycle;
    history_either_[regs_.hist_addr].clear();
  } else if (addr == reg::kIrqStatus) {
    irq_status_ &= ~(data & mask & 0xF);
  } else if (addr == reg::kIrqEnable) {
    regs_.irq_enable = merged & 0xF;
  } else if (addr == reg::kErrlogPop) {
    if (merged & 2) errlog_overflow_ = false;
  } else if (addr >= 0x080 && addr < 0x090) {
    regs_.delta[(addr - 0x080) / 4] = merged & 0x7F7F7F;
  } else if (addr >= 0x0A0 && addr < 0x0C0) {
    uint32_t value = merged & 0x1F1F1F1F;
    for (int n = 0; n < 4; n++) refused = refused || ((value >> (8 * n)) & 0x1F) == 0x10;
    int page = (addr - 0x0A0) / 8;
    uint32_t lo = addr & 4 ? regs_.llr_lo[page] : value;
    uint32_t hi = addr & 4 ? value : regs_.llr_hi[page];
    if (!refused && regs_.soft_reads != 0) refused = !llr_rule(lo, hi, regs_.soft_reads);
    if (!refused) (addr & 4 ? regs_.llr_hi[page] : regs_.llr_lo[page]) = value;
  } else if (addr >= 0x400 && addr < 0x500) {
    int page = (addr - 0x400) / 64, step = (addr - 0x400) % 64 / 4;
    if (regs_.retry[page][step] != merged) retry_changes_[page * kSteps + step].push_back({cycle, merged});
    regs_.retry[page][step] = merged;
  } else {
    refused = true;  // read-only or unmapped
  }
  if (slverr != refused)
    fail("APB write of 0x%08x (strobe 0x%x) to 0x%03x answered PSLVERR %d, expected %d", data, strobe, addr,
         (int)slverr, (int)refused);
}

uint32_t RefModel::register_read(uint16_t addr, bool* slverr, bool* decided, uint64_t cycle) const {
  *slverr = false;
  *decided = true;
  addr &= 0xFFC;
  bool settled = quiet(cycle);
  switch (addr) {
    case reg::kId: return reg::kIdValue;
    case reg::kCtrl: return regs_.enable ? 1 : 0;
    case reg::kStatus: {
      *decided = settled;
      uint32_t jobs = (uint32_t)active_jobs();
      return (fl_seen_ ? reg::kStatusFlSeen : 0) | (jobs == 0 ? reg::kStatusIdle : 0) | jobs << 16;
    }
    case reg::kRetrySteps: return (uint32_t)regs_.retry_steps;
    case reg::kRetryMax: return (uint32_t)regs_.retry_max;
    case reg::kSoftReads: return (uint32_t)regs_.soft_reads;
    case reg::kHardMag: return (uint32_t)regs_.hard_mag;
    case reg::kOffset: return (uint32_t)regs_.offset;
    case reg::kIter: return (uint32_t)(regs_.hard_iter | regs_.soft_iter << 8);
    case reg::kHistAddr: return (uint32_t)regs_.hist_addr;
    case reg::kHistData:
      *decided = cycle > history_cycle_[regs_.hist_addr] + 2 && history_pending_[regs_.hist_addr].empty() &&
                 history_either_[regs_.hist_addr].empty();
      return (uint32_t)history_[regs_.hist_addr];
    case reg::kIrqStatus: {
      bool optional = false;
      for (const Expected& e : errlog_) optional = optional || e.optional;
      *decided = settled && !errlog_uncertain_ && !optional;
      return irq_status_;
    }
    case reg::kIrqEnable: return regs_.irq_enable;
    case reg::kErrlogStatus: {
      bool optional = false;
      for (const Expected& e : errlog_) optional = optional || e.optional;
      *decided = settled && !errlog_uncertain_ && !optional;
      return (uint32_t)errlog_held_ | (errlog_overflow_ ? 0x100u : 0u);
    }
    case reg::kErrlogHead0:
    case reg::kErrlogHead1: *decided = false; return 0;
    case reg::kErrlogPop: *slverr = true; return 0;
    default: break;
  }
  if (addr >= 0x080 && addr < 0x090) return regs_.delta[(addr - 0x080) / 4];
  if (addr >= 0x0A0 && addr < 0x0C0) return addr & 4 ? regs_.llr_hi[(addr - 0x0A0) / 8] : regs_.llr_lo[(addr - 0x0A0) / 8];
  if (addr >= 0x400 && addr < 0x500) return regs_.retry[(addr - 0x400) / 64][(addr - 0x400) % 64 / 4];
  if (addr >= reg::kCntRequests && addr <= reg::kCntHistoryHits) {
    *decided = settled;
    return counter(addr);
  }
  *slverr = true;
  return 0;
}

void RefModel::apb_read(uint16_t addr, uint32_t data, bool slverr, uint64_t cycle) {
  // An empty log after an overflow settles which entries were dropped
  if ((addr & 0xFFC) == reg::kErrlogStatus && !slverr && (data & 0x1F) == 0 && errlog_uncertain_) {
    std::deque<Expected> kept;
    for (const Expected& e : errlog_)
      if (e.cycle + 8 >= cycle) kept.push_back(e);
    errlog_.swap(kept);
    errlog_held_ = errlog_pending();
    if (errlog_.empty()) errlog_uncertain_ = false;
    errlog_overflow_ = data & 0x100;
  }
  // A settled read of a raced history entry tells which write came last
  int entry = regs_.hist_addr;
  if ((addr & 0xFFC) == reg::kHistData && !slverr && !history_either_[entry].empty() &&
      cycle > history_cycle_[entry] + 2 && history_pending_[entry].empty()) {
    auto& either = history_either_[entry];
    if (std::find(either.begin(), either.end(), (int)data) == either.end())
      fail("HIST_DATA of entry %d read %u after a firmware write met a job's update, which left %d or %d", entry,
           data, either[0], either.size() > 1 ? either[1] : either[0]);
    history_[entry] = (int)data;
    either.clear();
  }
  bool expected_error = false, decided = true;
  uint32_t expected = register_read(addr, &expected_error, &decided, cycle);
  if (slverr != expected_error)
    fail("APB read of 0x%03x answered PSLVERR %d, expected %d", addr, (int)slverr, (int)expected_error);
  if (expected_error && data != 0) fail("refused APB read of 0x%03x returned 0x%08x, not 0", addr, data);
  if (!expected_error && decided && data != expected)
    fail("APB read of 0x%03x returned 0x%08x, the model holds 0x%08x", addr, data, expected);
}

// End of test

void RefModel::check_end(uint64_t cycle) {
  if (!quiet(cycle)) {
    fail("the test ended with %d jobs in use and %zu reads outstanding in the model", active_jobs(), reads_.size());
    for (const Job& job : jobs_)
      if (job.active)
        report_.note("model: job %d host 0x%04x phase %d reads %d soft %d/%d", (int)(&job - &jobs_[0]),
                     job.start.request.host_tag, (int)job.phase, job.reads, job.soft_issued, job.soft_answered);
    for (const Pending& p : unbound_) report_.note("model: request host 0x%04x never got a read", p.request.host_tag);
  }
  if (!errlog_uncertain_)
    for (const Expected& e : errlog_)
      if (!e.optional)
        fail("error log entry code %u detail 0x%08x from cycle %llu was never read", e.entry.code, e.entry.detail,
             (unsigned long long)e.cycle);
}

}  // namespace rr
}  // namespace bza
