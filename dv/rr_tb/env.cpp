// Read-recovery test environment

#include "env.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstring>

#include "Vbza_rr_top.h"
#include "verilated.h"

namespace bza {
namespace rr {

namespace {

VerilatedContext* make_context(int argc, char** argv) {
  auto* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  return context;
}

template <typename Wide>
Beat beat_from(const Wide& wide) {
  Beat beat;
  beat.word[0] = (uint64_t)wide[0] | (uint64_t)wide[1] << 32;
  beat.word[1] = (uint64_t)wide[2] | (uint64_t)wide[3] << 32;
  return beat;
}

template <typename Wide>
void beat_to(Wide& wide, const Beat& beat) {
  wide[0] = (uint32_t)beat.word[0];
  wide[1] = (uint32_t)(beat.word[0] >> 32);
  wide[2] = (uint32_t)beat.word[1];
  wide[3] = (uint32_t)(beat.word[1] >> 32);
}

}  // namespace

std::map<std::string, TestFunction>& test_table() {
  static std::map<std::string, TestFunction> table;
  return table;
}

// Knob presets

void Knobs::set_backpressure(double probability) {
  flash.cmd_backpressure = probability;
  flash.beat_gap = probability;
  host.req_gap = probability;
  host.dout_backpressure = probability;
  host.res_backpressure = probability;
}

void Knobs::set_fast() {
  flash.latency_min = 200;
  flash.latency_max = 2000;
}

// Construction

Env::Env(const std::string& test, uint64_t seed_, int argc, char** argv)
    : rng(seed_ * 0x9E3779B97F4A7C15ull + 0x5252ull),
      seed(seed_),
      context(make_context(argc, argv)),
      top(new Vbza_rr_top(context.get())),
      model(report) {
  report.test = test;
  report.seed = seed;
  for (int i = 1; i < argc; i++)
    if (argv[i][0] == '+') plusargs_.push_back(argv[i]);
  watchdog_limit = plusarg_number("watchdog", watchdog_limit);
  model.written = [this](uint64_t addr) -> const Bits* {
    const Codeword* word = codeword(addr);
    return word ? &word->data : nullptr;
  };
  model.on_decode = [this](const DecodeRecord& record) { decodes.push_back(record); };

  // Start from reset with every input quiet
  top->clk = 0;
  top->rst_n = 1;
  top->eval();
  reset_block(8);
}

Env::~Env() { top->final(); }

const char* Env::plusarg(const char* name) const {
  size_t length = strlen(name);
  for (const std::string& arg : plusargs_)
    if (!arg.compare(1, length, name) && arg.size() > length + 1 && arg[length + 1] == '=')
      return arg.c_str() + length + 2;
  return nullptr;
}

uint64_t Env::plusarg_number(const char* name, uint64_t fallback) const {
  const char* value = plusarg(name);
  return value ? strtoull(value, nullptr, 0) : fallback;
}

bool Env::ok() const { return !report.stopped() && !report.halted; }

// NAND model

Codeword& Env::write_codeword(uint64_t addr, uint8_t die, uint8_t page) {
  Codeword& word = nand_[addr];
  word.addr = addr;
  word.die = die;
  word.page = page;
  Bits info(kUserBits);
  for (auto& bit : info) bit = rng.next() & 1;
  word.data = encode(block_code(), info);
  if (word.data.empty()) report.fail("the encoder left a parity equation unsatisfied");
  word.shift = shift_of(die, addr);
  word.vt.resize(kBits);
  // Half of the cells sit in an outer state, as another page's bit places
  // them, so that a read far from the right level senses noise rather than
  // a constant word, which would be a codeword
  for (int j = 0; j < kBits; j++) {
    double distance = rng.next() & 1 ? knobs.cells.outer : knobs.cells.mean;
    double mean = word.data[j] ? -distance : distance;
    word.vt[j] = (float)(word.shift + mean + knobs.cells.sigma * rng.gaussian());
  }
  return word;
}

void Env::set_shift(uint8_t die, uint32_t block, double shift) { shifts_[{die, block}] = shift; }

double Env::shift_of(uint8_t die, uint64_t addr) {
  auto key = std::make_pair((int)die, (uint32_t)(addr >> 24));
  auto it = shifts_.find(key);
  return it == shifts_.end() ? 0.0 : it->second;
}

const Codeword* Env::codeword(uint64_t addr) const {
  auto it = nand_.find(addr);
  return it == nand_.end() ? nullptr : &it->second;
}

// Sense at the page type's offset: a cell reads 1 below the read level
// Count the raw bit errors of one read
void Env::count_errors(int level, const Codeword& word, const Bits& sensed) {
  SenseCount& count = sense_counts[level];
  count.bits += kBits;
  for (int j = 0; j < kBits; j++) count.errors += sensed[j] != word.data[j];
}

Bits Env::sense(const Codeword& word, uint32_t offsets) {
  Bits sensed(kBits);
  if (knobs.cells.independent) {
    std::bernoulli_distribution flip(knobs.cells.error_rate);
    for (int j = 0; j < kBits; j++) sensed[j] = word.data[j] ^ (uint8_t)flip(rng.engine());
    count_errors(kIndependentLevel, word, sensed);
    return sensed;
  }
  double level = (int8_t)(offsets >> (8 * word.page));
  for (int j = 0; j < kBits; j++) sensed[j] = word.vt[j] < level;
  count_errors((int)level, word, sensed);
  return sensed;
}

// Requests

uint16_t Env::request(uint64_t addr, uint8_t die, uint8_t page, uint8_t flags) {
  PendingRequest pending;
  pending.request.host_tag = next_host_tag_++;
  if (next_host_tag_ == 0) next_host_tag_ = 0x100;
  pending.request.addr = addr;
  pending.request.die = die;
  pending.request.page = page;
  pending.request.flags = flags;
  queue_.push_back(pending);
  return pending.request.host_tag;
}

// APB

void Env::apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strobe,
                    std::function<void(uint32_t, bool)> done) {
  apb_queue_.push_back(ApbOp{write, addr, data, strobe, done});
}

uint32_t Env::apb_read(uint16_t addr, bool* slverr) {
  bool done = false, error = false;
  uint32_t value = 0;
  apb_start(false, addr, 0, 0, [&](uint32_t rdata, bool e) {
    value = rdata;
    error = e;
    done = true;
  });
  run_until([&] { return done; }, 5000, "an APB read");
  if (slverr) *slverr = error;
  return value;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  bool done = false, error = false;
  apb_start(true, addr, data, strobe, [&](uint32_t, bool e) {
    error = e;
    done = true;
  });
  run_until([&] { return done; }, 5000, "an APB write");
  return error;
}

bool Env::apb_expect(uint16_t addr, uint32_t expected, uint32_t mask, const char* what) {
  bool slverr = false;
  uint32_t value = apb_read(addr, &slverr);
  if (slverr || (value & mask) != (expected & mask)) {
    report.fail("%s (0x%03x) read 0x%08x%s, expected 0x%08x under mask 0x%08x", what, addr, value,
                slverr ? " with PSLVERR" : "", expected, mask);
    return false;
  }
  return true;
}

std::vector<ErrlogEntry> Env::drain_errlog() {
  std::vector<ErrlogEntry> entries;
  for (int guard = 0; guard < 40 && ok(); guard++) {
    uint32_t status = apb_read(reg::kErrlogStatus);
    if ((status & 0x1F) == 0) break;
    ErrlogEntry entry;
    entry.code = apb_read(reg::kErrlogHead0) & 0x1F;
    entry.detail = apb_read(reg::kErrlogHead1);
    apb_write(reg::kErrlogPop, 1);
    report.note("error log entry: code %u detail 0x%08x", entry.code, entry.detail);
    model.errlog_popped(entry, cycle);
    entries.push_back(entry);
  }
  return entries;
}

void Env::check_counters(const char* when) {
  report.note("checking counters and status %s", when);
  for (uint16_t addr = reg::kCntRequests; addr <= reg::kCntHistoryHits; addr += 4) apb_read(addr);
  apb_read(reg::kStatus);
  apb_read(reg::kErrlogStatus);
  apb_read(reg::kIrqStatus);
}

void Env::wait_fl_seen() {
  run_until([&] { return fl_seen; }, 100000, "fl_idle after reset");
}

void Env::watch_decodes(bool on) {
  watching_ = on;
  if (on) watched_decodes_ = (uint32_t)model.counter(reg::kCntDecodes);
}

// Reset

void Env::reset_block(uint32_t cycles) {
  run_until([&] { return apb_phase_ == 0; }, 100, "the APB access before reset");
  report.note("reset asserted for %u cycles with %zu bursts owed", cycles, bursts_.size());
  if (!bursts_.empty()) model.cover("reset_with_reads_outstanding");
  in_reset = true;
  top->rst_n = 0;
  top->eval();
  for (Burst& burst : bursts_) burst.before_reset = true;
  open_.clear();
  for (PendingRequest& pending : queue_) pending.sent = false;
  model.reset(cycle);
  fl_seen = false;
  cmd_held_ = dout_held_ = res_held_ = Held();
  step(cycles);
  top->rst_n = 1;
  in_reset = false;
  model.reset(cycle);
  released_at_ = cycle;
  report.note("reset released");
}

// Cycle

void Env::drive() {
  // Request source
  if (!queue_.empty()) {
    PendingRequest& front = queue_.front();
    if (!front.sent && !rng.chance(knobs.host.req_gap)) front.sent = true;
    top->req_valid = front.sent;
    top->req_host_tag = front.request.host_tag;
    top->req_addr = front.request.addr;
    top->req_die = front.request.die;
    top->req_page = front.request.page;
    top->req_flags = front.request.flags;
  } else {
    top->req_valid = 0;
  }

  // Flash sequencer
  top->cmd_ready = !rng.chance(knobs.flash.cmd_backpressure);
  flash_cycle();

  // Consumers
  top->dout_ready = !knobs.host.hold_outputs && !rng.chance(knobs.host.dout_backpressure);
  top->res_ready = !knobs.host.hold_outputs && !rng.chance(knobs.host.res_backpressure);

  // Firmware
  if (watching_ && apb_queue_.empty() && apb_phase_ == 0 && !in_reset)
    apb_start(false, reg::kCntDecodes, 0, 0, [this](uint32_t value, bool) {
      while (watched_decodes_ != value) {
        watched_decodes_++;
        timeline_.decode_ends.push_back(cycle);
      }
    });
  if (apb_phase_ == 0 && !apb_queue_.empty() && !in_reset) {
    apb_phase_ = 1;
    if (cycle == released_at_) model.cover("access_in_first_cycle_after_reset");
  }
  top->psel = apb_phase_ != 0;
  top->penable = apb_phase_ == 2;
  if (apb_phase_) {
    const ApbOp& op = apb_queue_.front();
    top->pwrite = op.write;
    top->paddr = op.addr;
    top->pwdata = op.data;
    top->pstrb = op.write ? op.strobe : 0;
  }
  top->pprot = 0;
}

bool Env::tag_busy(uint8_t tag) const {
  if (flash_tags_.count(tag)) return true;
  return top->cmd_valid && top->cmd_tag == tag;
}

bool Env::stray_pending(uint8_t tag) const {
  for (const Burst& burst : bursts_)
    if (burst.stray && burst.tag == tag) return true;
  return false;
}

void Env::flash_cycle() {
  bool owes = !flash_tags_.empty() || !bursts_.empty();
  top->fl_idle = !owes && !knobs.flash.hold_idle_low;

  // Offer a beat, holding one not yet taken
  if (offering_ < 0 && !rng.chance(knobs.flash.beat_gap)) {
    std::vector<int> ready;
    for (size_t i = 0; i < bursts_.size(); i++)
      if (bursts_[i].due <= cycle) ready.push_back((int)i);
    if (!ready.empty()) {
      if (knobs.flash.interleave) {
        offering_ = ready[rng.uniform(0, (uint32_t)ready.size() - 1)];
      } else {
        offering_ = ready[0];
        for (int i : ready)
          if (bursts_[i].sent > 0) offering_ = i;
      }
    }
  }
  if (offering_ >= 0) {
    const Burst& burst = bursts_[offering_];
    bool last = burst.sent + 1 == burst.beats.size() && !burst.no_last;
    top->rd_valid = 1;
    top->rd_tag = burst.tag;
    beat_to(top->rd_data, burst.beats[burst.sent]);
    top->rd_last = last;
    top->rd_status = last && burst.fail_last;
  } else {
    top->rd_valid = 0;
    top->rd_last = 0;
    top->rd_status = 0;
  }

  // Inject a stray burst on a tag with no read outstanding
  if (knobs.flash.stray > 0 && fl_seen && !in_reset && rng.chance(knobs.flash.stray)) {
    bool pending = false;
    for (const Burst& burst : bursts_) pending = pending || burst.stray;
    if (!pending) inject_stray();
  }
}

void Env::inject_stray() {
  Burst burst;
  burst.tag = (uint8_t)(rng.uniform(0, kJobs - 1) << 3 | 7);
  if (knobs.flash.stray_any_index) {
    // Pick a job in use about as often as asked, then any read index
    int job = (int)rng.uniform(0, kJobs - 1);
    if (rng.chance(knobs.flash.stray_in_use))
      for (int tries = 0; tries < kJobs && !model.job_in_use(job); tries++) job = (job + 1) % kJobs;
    burst.tag = (uint8_t)(job << 3 | rng.uniform(0, 7));

    // A tag whose read drains is still owed its end, so it is not a stray
    if (model.drain_started() != ~0ull) return;
  }
  if (tag_busy(burst.tag)) return;
  burst.stray = true;
  burst.due = cycle;
  burst.beats.resize(rng.uniform(1, 3));
  for (Beat& beat : burst.beats) {
    beat.word[0] = rng.next();
    beat.word[1] = rng.next();
  }
  bursts_.push_back(burst);
}

void Env::send_stray(uint8_t tag, int beats) {
  Burst burst;
  burst.tag = tag;
  burst.stray = true;
  burst.due = cycle;
  burst.beats.resize(beats);
  for (Beat& beat : burst.beats) {
    beat.word[0] = rng.next();
    beat.word[1] = rng.next();
  }
  bursts_.push_back(burst);
}

void Env::start_burst(uint8_t tag, uint32_t offsets, uint8_t page, uint64_t addr) {
  Burst burst;
  burst.tag = tag;
  const FlashKnobs& k = knobs.flash;
  Command command{tag, addr, page, offsets};
  int64_t latency = k.latency ? k.latency(command) : -1;
  burst.due = cycle + (latency >= 0 ? (uint64_t)latency : rng.uniform(k.latency_min, k.latency_max));
  char fault = k.fault ? k.fault(command) : 0;
  if (!fault && rng.chance(k.read_fail)) fault = 'F';
  if (!fault && rng.chance(k.short_burst)) fault = 'S';
  if (!fault && rng.chance(k.long_burst)) fault = 'L';
  if (!fault && rng.chance(k.runaway_burst)) fault = 'R';
  const Codeword* word = codeword(addr);
  if (fault == 'F') {
    burst.fail_last = true;
    burst.beats.resize(rng.chance(k.fail_long) ? rng.uniform(2, kBeats) : 1);
  } else {
    Bits sensed;
    if (word && word->page == page) {
      sensed = sense(*word, offsets);
    } else {
      report.fail("command for address 0x%012" PRIx64 " page %d, which was never written", addr, page);
      sensed.assign(kBits, 0);
    }
    burst.beats = beats_of(sensed, 0, kBeats);
    if (fault == 'S') burst.beats.resize(rng.uniform(1, kBeats - 1));
    if (fault == 'L' || fault == 'R' || fault == 'X')
      for (uint32_t extra = rng.uniform(1, 6); extra > 0; extra--) burst.beats.push_back(burst.beats.back());
    burst.no_last = fault == 'R';
    burst.fail_last = fault == 'X';
  }
  bursts_.push_back(burst);
}

void Env::step(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles && ok(); n++) {
    report.cycle = cycle;
    drive();
    top->eval();

    // Hold a command back while a stray of its tag is owed, so that the
    // stray's beats can never be taken as the new read's
    if (top->cmd_valid && top->cmd_ready && stray_pending((uint8_t)top->cmd_tag)) {
      top->cmd_ready = 0;
      top->eval();
      if (commands_held_for_strays++ == 0) model.cover("command_held_behind_stray");
    }

    // Sample the transfers of this edge
    bool req_take = top->req_valid && top->req_ready;
    bool cmd_take = top->cmd_valid && top->cmd_ready;
    bool rd_take = top->rd_valid && top->rd_ready;
    bool dout_take = top->dout_valid && top->dout_ready;
    bool res_take = top->res_valid && top->res_ready;
    bool apb_done = apb_phase_ == 2 && top->pready;
    Request req;
    if (req_take) req = queue_.front().request;
    Command cmd{(uint8_t)top->cmd_tag, (uint64_t)top->cmd_addr, (uint8_t)top->cmd_page, (uint32_t)top->cmd_offsets};
    uint8_t rd_tag = top->rd_tag;
    Beat rd_data = beat_from(top->rd_data);
    bool rd_last = top->rd_last, rd_status = top->rd_status;
    uint16_t dout_tag = top->dout_host_tag;
    Beat dout_data = beat_from(top->dout_data);
    bool dout_last = top->dout_last;
    Result res{(uint16_t)top->res_host_tag, (uint8_t)top->res_status, (uint8_t)top->res_reads,
               (uint8_t)top->res_step, (uint8_t)top->res_iterations, (uint16_t)top->res_corrected};
    uint32_t prdata = top->prdata;
    bool pslverr = top->pslverr;
    bool fl_idle = top->fl_idle;
    if (top->rd_valid && !top->rd_ready && !in_reset) rd_stall_cycles++;
    bool held_back = (top->res_valid && !top->res_ready) || (top->dout_valid && !top->dout_ready);
    result_wait_ = held_back ? result_wait_ + 1 : 0;
    if (result_wait_ == 10000) model.cover("output_held_10000_cycles");
    if (model.active_jobs() == kJobs && !table_full_seen_) {
      table_full_seen_ = true;
      model.cover("all_jobs_in_use");
    }

    // Ready outputs after reset: pready low only in the first cycle, rd_ready
    // high from it, req_ready high while a job is free once fl_idle was seen
    if (!in_reset && cycle == released_at_) {
      if (top->pready) report.fail("pready is high in the first cycle after reset");
      if (!top->rd_ready) report.fail("rd_ready is low in the first cycle after reset");
    }
    if (!in_reset && cycle > released_at_ && !top->pready) report.fail("pready is low outside the first cycle after reset");
    if (!in_reset) {
      bool free_job = model.fl_seen() && model.regs().enable && model.active_jobs() < kJobs;
      if ((bool)top->req_ready != free_job)
        report.fail("req_ready is %d with %d jobs in use, ENABLE %d and fl_idle %s", top->req_ready,
                    model.active_jobs(), (int)model.regs().enable, model.fl_seen() ? "seen" : "not seen");
    }

    // Every ready and valid output is low in reset
    if (in_reset && (top->req_ready || top->cmd_valid || top->rd_ready || top->dout_valid || top->res_valid ||
                     top->pready))
      report.fail("a ready or valid output is high in reset (req_ready %d cmd_valid %d rd_ready %d dout_valid %d "
                  "res_valid %d pready %d)",
                  top->req_ready, top->cmd_valid, top->rd_ready, top->dout_valid, top->res_valid, top->pready);

    // A valid stays high with its payload stable until the transfer
    auto hold = [&](Held& held, bool valid, bool taken, std::vector<uint64_t> payload, const char* port) {
      if (held.valid && !held.taken && !in_reset) {
        if (!valid) report.fail("%s_valid fell before the transfer", port);
        else if (payload != held.payload) report.fail("%s payload changed before the transfer", port);
      }
      held.valid = valid;
      held.taken = taken;
      held.payload = payload;
    };
    hold(cmd_held_, top->cmd_valid, cmd_take, {cmd.tag, cmd.addr, cmd.page, cmd.offsets}, "cmd");
    if (!top->cmd_valid) cmd_idle_cycle_ = cycle + 1;
    hold(dout_held_, top->dout_valid, dout_take, {dout_tag, dout_data.word[0], dout_data.word[1], dout_last}, "dout");
    hold(res_held_, top->res_valid, res_take,
         {res.host_tag, res.status, res.reads, res.step, res.iterations, res.corrected}, "res");

    // Clock edge
    top->clk = 1;
    top->eval();
    cycle++;
    report.cycle = cycle;

    // Request taken
    if (req_take) {
      queue_.pop_front();
      if (open_.count(req.host_tag)) report.fail("host tag 0x%04x reused while open", req.host_tag);
      open_[req.host_tag] = req;
      request_cycle[req.host_tag] = cycle;
      model.request_taken(req, cycle);
      last_progress_ = cycle;
    }

    // Firmware access
    if (apb_done) {
      ApbOp op = apb_queue_.front();
      apb_queue_.pop_front();
      apb_phase_ = 0;
      if (op.write)
        model.apb_write(op.addr, op.data, op.strobe, pslverr, cycle);
      else
        model.apb_read(op.addr, prdata, pslverr, cycle);
      if (op.done) op.done(prdata, pslverr);
    } else if (apb_phase_ == 1) {
      apb_phase_ = 2;
    }

    // Command taken by the flash
    // No command is formed while a read drains. One offered after the port
    // has been idle since the drain began must have been formed during it.
    if (cmd_take && model.drain_started() != ~0ull && cmd_idle_cycle_ >= model.drain_started() + 2)
      report.fail("command tag 0x%02x offered while a read drains (drain from cycle %" PRIu64 ", port idle at %" PRIu64
                  ")",
                  cmd.tag, model.drain_started(), cmd_idle_cycle_);
    if (cmd_take) {
      commands.push_back({cycle, cmd});
      flash_tags_.insert(cmd.tag);
      model.command_taken(cmd, cycle);
      start_burst(cmd.tag, cmd.offsets, cmd.page, cmd.addr);
      last_progress_ = cycle;
    }

    // Beat taken
    if (rd_take) {
      Burst& burst = bursts_.at(offering_);
      if (burst.stray && fl_seen && model.job_in_use(rd_tag >> 3)) stray_beats_in_use[rd_tag & 7]++;
      if (burst.stray && fl_seen && !model.job_in_use(rd_tag >> 3) && !model.any_job_unplaced())
        stray_beats_free[rd_tag & 7]++;
      burst.sent++;
      rd_beats++;
      model.beat_taken(rd_tag, rd_data, rd_last, rd_status, cycle);
      if (rd_last) last_beat_cycle[rd_tag] = cycle;
      if (burst.sent == burst.beats.size()) {
        if (!burst.stray) flash_tags_.erase(burst.tag);
        bursts_.erase(bursts_.begin() + offering_);
      }
      offering_ = -1;
      last_progress_ = cycle;
    }
    model.fl_idle(fl_idle && !in_reset, cycle);
    if (fl_idle && !in_reset) fl_seen = true;

    // Outputs taken
    if (dout_take) {
      last_data_cycle[dout_tag] = cycle;
      if (!open_.count(dout_tag)) report.fail("data beat for host tag 0x%04x, which is not open", dout_tag);
      model.data_taken(dout_tag, dout_data, dout_last, cycle);
      last_progress_ = cycle;
    }
    if (res_take) {
      results.push_back({cycle, res});
      if (!open_.count(res.host_tag)) report.fail("result for host tag 0x%04x, which is not open", res.host_tag);
      open_.erase(res.host_tag);
      results_[res.host_tag] = res;
      model.result_taken(res, cycle);
      last_progress_ = cycle;
    }

    top->clk = 0;
    top->eval();
    if (on_cycle) on_cycle();

    // Watchdog and limits
    bool work = !open_.empty() || !queue_.empty() || !bursts_.empty();
    if (!work || in_reset) last_progress_ = cycle;
    if (cycle - last_progress_ > watchdog_limit) {
      report.fail("watchdog: no transfer on any port for %" PRIu64 " cycles with %zu requests open, %zu queued, %zu "
                  "bursts owed",
                  watchdog_limit, open_.size(), queue_.size(), bursts_.size());
      report.halted = true;
    }
    if (cycle >= cycle_limit) {
      report.fail("cycle limit %" PRIu64 " reached", cycle_limit);
      report.halted = true;
    }
    if (context->gotFinish() || context->gotError()) {
      report.fail("simulation stopped by an assertion or $finish");
      report.halted = true;
    }
  }
}

bool Env::run_until(const std::function<bool()>& done, uint64_t max_cycles, const char* what) {
  uint64_t end = cycle + max_cycles;
  while (ok()) {
    if (done()) return true;
    if (cycle >= end) {
      report.fail("timeout after %" PRIu64 " cycles waiting for %s", max_cycles, what);
      report.halted = true;
      return false;
    }
    step();
  }
  return false;
}

// Run until every request is answered and the flash owes nothing, then read
// the error log and the counters
bool Env::drain(uint64_t max_cycles) {
  bool watching = watching_;
  double stray = knobs.flash.stray;
  watching_ = false;
  knobs.flash.stray = 0;
  bool done = run_until(
      [&] { return queue_.empty() && open_.empty() && bursts_.empty() && flash_tags_.empty() && !apb_busy(); },
      max_cycles, "every request to be answered");
  if (!done) return false;
  step(20);
  drain_errlog();
  check_counters("at a quiet point");
  watching_ = watching;
  knobs.flash.stray = stray;
  return ok();
}

int Env::finish() {
  if (ok()) {
    model.check_end(cycle);
    if (!open_.empty() || !queue_.empty())
      report.fail("%zu requests were never answered", open_.size() + queue_.size());
  }
  printf("cycles: %" PRIu64 ", requests %" PRIu64 ", results %" PRIu64 ", decodes %zu, read beats %" PRIu64 "\n",
         cycle, model.requests(), model.results(), decodes.size(), rd_beats);
  for (const auto& item : model.covers) printf("COVER %s %" PRIu64 "\n", item.first.c_str(), item.second);
  bool pass = !report.failed();
  printf("RESULT %s %s seed=%" PRIu64 "\n", pass ? "PASS" : "FAIL", report.test.c_str(), seed);
  fflush(stdout);
  return pass ? 0 : 1;
}

}  // namespace rr
}  // namespace bza
