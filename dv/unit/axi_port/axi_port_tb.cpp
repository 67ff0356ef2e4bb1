// Memory port unit test

#include <array>
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vbza_axi_port.h"
#include "report.h"
#include "verilated.h"

namespace {

constexpr int kReaders = 3;
constexpr int kWriters = 3;
constexpr uint32_t kOkay = 0;
constexpr uint32_t kSlvErr = 2;

// Expected read data and response of one beat
uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

uint32_t beat_word(uint64_t addr, int word) { return uint32_t(mix(addr * 4 + word + 1)); }

uint32_t beat_resp(uint64_t addr) { return (mix(addr ^ 0x5a5a) % 23 == 0) ? kSlvErr : kOkay; }

struct ReadBurst {
  uint64_t addr = 0;
  int len = 0;
  int tag = 0;
  int beat = 0;
};

struct Reader {
  bool valid = false;
  ReadBurst pending;
  std::map<int, ReadBurst> open;  // by tag
  int issued = 0;
  int finished = 0;
};

struct WriteBurst {
  uint64_t addr = 0;
  int len = 0;
  std::vector<std::array<uint32_t, 4>> data;
  std::vector<uint32_t> strb;
};

struct Writer {
  bool aw_valid = false;
  WriteBurst aw;
  std::deque<WriteBurst> data_queue;  // bursts whose W beats are still to send
  int w_beat = 0;
  std::deque<uint32_t> expect_b;  // responses the slave sent, in order
  std::deque<WriteBurst> aw_expect;  // bursts whose AW the slave has not seen
  std::deque<WriteBurst> awaiting;   // bursts whose W beats the slave has not finished
  int completed = 0;
};

struct SlaveRead {
  int id;
  uint64_t addr;
  int len;
  int beat;
  uint64_t ready_cycle;
};

struct SlaveWrite {
  int id;
  uint64_t addr;
  int len;
};

struct SlaveB {
  int id;
  uint32_t resp;
  uint64_t ready_cycle;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    dut_ = std::make_unique<Vbza_axi_port>(context_.get());
    report_.test = "axi_port";
    report_.seed = seed;
  }

  int run(uint64_t cycles) {
    reset(5);
    uint64_t next_reset = 4000 + rng_() % 4000;
    for (uint64_t n = 0; n < cycles && !report_.stopped(); n++) {
      if (n == next_reset) {
        report_.note("reset in mid-traffic");
        reset(1 + rng_() % 4);
        next_reset = n + 4000 + rng_() % 4000;
      }
      step();
      if (n % 5000 == 0) {
        report_.note("%d reads and %d writes finished", reads_done_, writes_done_);
      }
    }
    drain();
    report_.note("%d read bursts and %d write bursts checked, %d write errors seen", reads_done_,
                 writes_done_, write_errors_);
    if (reads_done_ < 500 || writes_done_ < 500) report_.fail("too little traffic finished");
    if (write_errors_ == 0) report_.fail("no write error response was exercised");
    report_.note("at most %d reads and %d writes outstanding", max_reads_, max_writes_);
    if (max_reads_ != 16 || max_writes_ != 16) report_.fail("outstanding limits not reached");
    return report_.failed() ? 1 : 0;
  }

 private:
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vbza_axi_port> dut_;
  bza::Reporter report_;
  Reader readers_[kReaders];
  Writer writers_[kWriters];
  std::vector<SlaveRead> slave_reads_;
  std::deque<SlaveWrite> slave_w_order_;
  int slave_w_beat_ = 0;
  std::deque<SlaveB> slave_b_[kWriters];
  bool read_id_busy_[16] = {};
  int slave_writes_open_ = 0;
  bool stop_new_ = false;
  int reads_done_ = 0;
  int writes_done_ = 0;
  int write_errors_ = 0;
  bool arready_ = false;
  bool awready_ = false;
  bool wready_ = false;

  bool chance(int percent) { return int(rng_() % 100) < percent; }

  void clear_models() {
    for (auto& r : readers_) r = Reader();
    for (auto& w : writers_) w = Writer();
    slave_reads_.clear();
    slave_w_order_.clear();
    slave_w_beat_ = 0;
    for (auto& q : slave_b_) q.clear();
    for (bool& b : read_id_busy_) b = false;
    slave_writes_open_ = 0;
    pending_err_.clear();
  }

  // Assert reset with a falling edge, so the asynchronous reset fires even from a
  // random power-up state
  void reset(int cycles) {
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    zero_inputs();
    dut_->eval();
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      check_quiet();
      dut_->clk = 1;
      dut_->eval();
      report_.cycle++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    clear_models();
  }

  void zero_inputs() {
    dut_->rd_ar_valid = 0;
    dut_->ap_ar_valid = 0;
    dut_->rp_ar_valid = 0;
    dut_->jw_aw_valid = 0;
    dut_->jw_w_valid = 0;
    dut_->ap_aw_valid = 0;
    dut_->ap_w_valid = 0;
    dut_->rp_aw_valid = 0;
    dut_->rp_w_valid = 0;
    dut_->axi_awready = 0;
    dut_->axi_wready = 0;
    dut_->axi_bvalid = 0;
    dut_->axi_arready = 0;
    dut_->axi_rvalid = 0;
  }

  void check_quiet() {
    if (dut_->axi_arvalid || dut_->axi_awvalid || dut_->axi_wvalid || dut_->axi_rready ||
        dut_->axi_bready || dut_->ax_rd_ar_ready || dut_->ax_jw_aw_ready || dut_->ax_rd_r_valid)
      report_.fail("valid or ready high in reset");
  }

  ReadBurst new_read(Reader& r) {
    ReadBurst b;
    b.len = int(rng_() % 8);
    uint64_t page = rng_() % 1024;
    uint64_t offset = (rng_() % (256 - (b.len + 1))) * 16;
    b.addr = (page << 12) + offset;
    do {
      b.tag = int(rng_() % 16);
    } while (r.open.count(b.tag));
    return b;
  }

  WriteBurst new_write(bool full_strobes) {
    WriteBurst b;
    b.len = int(rng_() % 8);
    uint64_t page = rng_() % 1024;
    b.addr = (page << 12) + (rng_() % (256 - (b.len + 1))) * 16;
    for (int i = 0; i <= b.len; i++) {
      std::array<uint32_t, 4> d;
      for (auto& x : d) x = uint32_t(rng_());
      b.data.push_back(d);
      b.strb.push_back(full_strobes ? 0xFFFF : uint32_t(rng_() & 0xFFFF));
    }
    return b;
  }

  // Drive inputs before the clock edge
  void drive() {
    // Read requesters
    for (int i = 0; i < kReaders; i++) {
      Reader& r = readers_[i];
      if (!r.valid && !stop_new_ && r.open.size() < 12 && chance(30)) {
        r.pending = new_read(r);
        r.valid = true;
      }
    }
    set_ar(dut_->rd_ar_valid, dut_->rd_ar_addr, dut_->rd_ar_len, dut_->rd_ar_rtag, readers_[0]);
    set_ar(dut_->ap_ar_valid, dut_->ap_ar_addr, dut_->ap_ar_len, dut_->ap_ar_rtag, readers_[1]);
    set_ar(dut_->rp_ar_valid, dut_->rp_ar_addr, dut_->rp_ar_len, dut_->rp_ar_rtag, readers_[2]);

    // Writers
    for (int i = 0; i < kWriters; i++) {
      Writer& w = writers_[i];
      if (!w.aw_valid && !stop_new_ && w.data_queue.size() < 6 && chance(20)) {
        w.aw = new_write(i == 0);
        w.aw_valid = true;
      }
    }
    dut_->jw_aw_valid = writers_[0].aw_valid;
    dut_->jw_aw_addr = writers_[0].aw.addr;
    dut_->jw_aw_len = writers_[0].aw.len;
    dut_->ap_aw_valid = writers_[1].aw_valid;
    dut_->ap_aw_addr = writers_[1].aw.addr;
    dut_->ap_aw_len = writers_[1].aw.len;
    dut_->rp_aw_valid = writers_[2].aw_valid;
    dut_->rp_aw_addr = writers_[2].aw.addr;
    dut_->rp_aw_len = writers_[2].aw.len;
    set_w(0);
    set_w(1);
    set_w(2);

    // Slave channels
    arready_ = chance(75);
    awready_ = chance(75);
    wready_ = chance(75);
    dut_->axi_arready = arready_;
    dut_->axi_awready = awready_;
    dut_->axi_wready = wready_;

    // R beat from a random ready burst
    dut_->axi_rvalid = 0;
    std::vector<int> ready_reads;
    for (size_t i = 0; i < slave_reads_.size(); i++)
      if (slave_reads_[i].ready_cycle <= report_.cycle) ready_reads.push_back(int(i));
    if (!ready_reads.empty() && chance(75)) {
      SlaveRead& s = slave_reads_[ready_reads[rng_() % ready_reads.size()]];
      uint64_t addr = s.addr + 16 * s.beat;
      dut_->axi_rvalid = 1;
      dut_->axi_rid = s.id;
      for (int k = 0; k < 4; k++) dut_->axi_rdata[k] = beat_word(addr, k);
      dut_->axi_rresp = beat_resp(addr);
      dut_->axi_rlast = (s.beat == s.len);
    }

    // B from a random writer queue head
    // Responses are held back for a while in every window, so the write limit is reached.
    dut_->axi_bvalid = 0;
    if (report_.cycle % 5000 >= 1000 && report_.cycle % 5000 < 1600) return;
    int first = int(rng_() % kWriters);
    for (int k = 0; k < kWriters; k++) {
      int id = (first + k) % kWriters;
      if (!slave_b_[id].empty() && slave_b_[id].front().ready_cycle <= report_.cycle &&
          chance(75)) {
        dut_->axi_bvalid = 1;
        dut_->axi_bid = id;
        dut_->axi_bresp = slave_b_[id].front().resp;
        break;
      }
    }
  }

  template <typename A, typename L, typename T>
  void set_ar(uint8_t& valid, A& addr, L& len, T& tag, const Reader& r) {
    valid = r.valid;
    addr = r.pending.addr;
    len = r.pending.len;
    tag = r.pending.tag;
  }

  void set_w(int i) {
    Writer& w = writers_[i];
    bool valid = !w.data_queue.empty() && chance(80);
    const WriteBurst* b = valid ? &w.data_queue.front() : nullptr;
    if (i == 0) {
      dut_->jw_w_valid = valid;
      if (b) {
        for (int k = 0; k < 4; k++) dut_->jw_w_data[k] = b->data[w.w_beat][k];
        dut_->jw_w_last = (w.w_beat == b->len);
      }
    } else if (i == 1) {
      dut_->ap_w_valid = valid;
      if (b) {
        for (int k = 0; k < 4; k++) dut_->ap_w_data[k] = b->data[w.w_beat][k];
        dut_->ap_w_strb = b->strb[w.w_beat];
        dut_->ap_w_last = (w.w_beat == b->len);
      }
    } else {
      dut_->rp_w_valid = valid;
      if (b) {
        for (int k = 0; k < 4; k++) dut_->rp_w_data[k] = b->data[w.w_beat][k];
        dut_->rp_w_strb = b->strb[w.w_beat];
        dut_->rp_w_last = (w.w_beat == b->len);
      }
    }
  }

  // Sample handshakes and outputs before the clock edge
  void sample() {
    max_reads_ = std::max(max_reads_, int(dut_->ax_rd_outstanding));
    max_writes_ = std::max(max_writes_, int(dut_->ax_wr_outstanding));
    // Requester side AR
    uint8_t ar_ready[kReaders] = {dut_->ax_rd_ar_ready, dut_->ax_ap_ar_ready, dut_->ax_rp_ar_ready};
    for (int i = 0; i < kReaders; i++) {
      Reader& r = readers_[i];
      if (r.valid && ar_ready[i]) {
        r.open[r.pending.tag] = r.pending;
        r.valid = false;
        r.issued++;
      }
    }

    // Requester side R
    struct Rout {
      uint8_t valid;
      const VlWide<4>* data;
      uint8_t resp, last, tag;
    };
    Rout outs[kReaders] = {
        {dut_->ax_rd_r_valid, &dut_->ax_rd_r_data, dut_->ax_rd_r_resp, dut_->ax_rd_r_last,
         dut_->ax_rd_r_rtag},
        {dut_->ax_ap_r_valid, &dut_->ax_ap_r_data, dut_->ax_ap_r_resp, dut_->ax_ap_r_last,
         dut_->ax_ap_r_rtag},
        {dut_->ax_rp_r_valid, &dut_->ax_rp_r_data, dut_->ax_rp_r_resp, dut_->ax_rp_r_last,
         dut_->ax_rp_r_rtag}};
    int r_count = 0;
    for (int i = 0; i < kReaders; i++) {
      if (!outs[i].valid) continue;
      r_count++;
      Reader& r = readers_[i];
      auto it = r.open.find(outs[i].tag);
      if (it == r.open.end()) {
        report_.fail("requester %d got a beat for tag %d with no open read", i, outs[i].tag);
        continue;
      }
      ReadBurst& b = it->second;
      uint64_t addr = b.addr + 16 * b.beat;
      for (int k = 0; k < 4; k++) {
        if ((*outs[i].data)[k] != beat_word(addr, k)) {
          report_.fail("requester %d tag %d beat %d word %d: got %08x expected %08x", i, b.tag,
                       b.beat, k, (*outs[i].data)[k], beat_word(addr, k));
          break;
        }
      }
      if (outs[i].resp != beat_resp(addr))
        report_.fail("requester %d tag %d beat %d: resp %d expected %d", i, b.tag, b.beat,
                     outs[i].resp, beat_resp(addr));
      bool last = (b.beat == b.len);
      if (outs[i].last != last)
        report_.fail("requester %d tag %d beat %d: last %d expected %d", i, b.tag, b.beat,
                     outs[i].last, last);
      b.beat++;
      if (last) {
        r.open.erase(it);
        r.finished++;
        reads_done_++;
      }
    }
    if (r_count > 1) report_.fail("R beat routed to %d requesters", r_count);

    // Requester side AW and W
    uint8_t aw_ready[kWriters] = {dut_->ax_jw_aw_ready, dut_->ax_ap_aw_ready, dut_->ax_rp_aw_ready};
    uint8_t w_ready[kWriters] = {dut_->ax_jw_w_ready, dut_->ax_ap_w_ready, dut_->ax_rp_w_ready};
    uint8_t w_valid[kWriters] = {dut_->jw_w_valid, dut_->ap_w_valid, dut_->rp_w_valid};
    for (int i = 0; i < kWriters; i++) {
      Writer& w = writers_[i];
      if (w.aw_valid && aw_ready[i]) {
        w.data_queue.push_back(w.aw);
        w.awaiting.push_back(w.aw);
        w.aw_expect.push_back(w.aw);
        w.aw_valid = false;
      }
      if (w_valid[i] && w_ready[i]) {
        const WriteBurst& b = w.data_queue.front();
        if (w.w_beat == b.len) {
          w.data_queue.pop_front();
          w.w_beat = 0;
        } else {
          w.w_beat++;
        }
      }
    }

    // Requester side B
    uint8_t b_valid[kWriters] = {dut_->ax_jw_b_valid, dut_->ax_ap_b_valid, dut_->ax_rp_b_valid};
    uint8_t b_resp[kWriters] = {dut_->ax_jw_b_resp, dut_->ax_ap_b_resp, dut_->ax_rp_b_resp};
    for (int i = 0; i < kWriters; i++) {
      if (!b_valid[i]) continue;
      Writer& w = writers_[i];
      if (w.expect_b.empty()) {
        report_.fail("writer %d got an unexpected write response", i);
        continue;
      }
      if (b_resp[i] != w.expect_b.front())
        report_.fail("writer %d response %d expected %d", i, b_resp[i], w.expect_b.front());
      w.expect_b.pop_front();
      w.completed++;
      writes_done_++;
    }
    if (dut_->ax_wr_err) {
      write_errors_++;
      if (pending_err_.empty()) {
        report_.fail("write error pulse without an error response");
      } else {
        if (dut_->ax_wr_err_id != pending_err_.front())
          report_.fail("write error ID %d expected %d", dut_->ax_wr_err_id, pending_err_.front());
        pending_err_.pop_front();
      }
    }

    // Slave side AR
    if (dut_->axi_arvalid && arready_) {
      int id = dut_->axi_arid;
      if (read_id_busy_[id]) report_.fail("AR reuses busy ID %d", id);
      if (dut_->axi_arsize != 4 || dut_->axi_arburst != 1 || dut_->axi_arcache != 3 ||
          dut_->axi_arlock || dut_->axi_arprot)
        report_.fail("AR attributes wrong");
      read_id_busy_[id] = true;
      slave_reads_.push_back(
          {id, dut_->axi_araddr, dut_->axi_arlen, 0, report_.cycle + 20 + rng_() % 80});
    }
    if (dut_->axi_rvalid) {
      for (size_t i = 0; i < slave_reads_.size(); i++) {
        SlaveRead& s = slave_reads_[i];
        if (s.id != dut_->axi_rid) continue;
        if (s.beat == s.len) {
          read_id_busy_[s.id] = false;
          slave_reads_.erase(slave_reads_.begin() + i);
        } else {
          s.beat++;
        }
        break;
      }
    }

    // Slave side AW and W
    if (dut_->axi_awvalid && awready_) {
      int id = dut_->axi_awid;
      if (id >= kWriters) {
        report_.fail("AW with ID %d", id);
      } else {
        if (dut_->axi_awsize != 4 || dut_->axi_awburst != 1 || dut_->axi_awcache != 3 ||
            dut_->axi_awlock || dut_->axi_awprot)
          report_.fail("AW attributes wrong");
        Writer& w = writers_[id];
        if (w.aw_expect.empty()) {
          report_.fail("AW for writer %d that sent nothing", id);
        } else {
          if (w.aw_expect.front().addr != dut_->axi_awaddr ||
              w.aw_expect.front().len != dut_->axi_awlen)
            report_.fail("AW for writer %d has address %llx length %d", id,
                         (unsigned long long)dut_->axi_awaddr, dut_->axi_awlen);
          w.aw_expect.pop_front();
        }
        slave_w_order_.push_back({id, dut_->axi_awaddr, dut_->axi_awlen});
        slave_writes_open_++;
        if (slave_writes_open_ > 16) report_.fail("%d writes outstanding", slave_writes_open_);
      }
    }
    if (dut_->axi_wvalid && wready_) {
      if (slave_w_order_.empty()) {
        report_.fail("W beat before AW");
      } else {
        SlaveWrite& s = slave_w_order_.front();
        Writer& w = writers_[s.id];
        const WriteBurst& b = w.awaiting.front();
        for (int k = 0; k < 4; k++) {
          if (dut_->axi_wdata[k] != b.data[slave_w_beat_][k]) {
            report_.fail("writer %d beat %d word %d data wrong", s.id, slave_w_beat_, k);
            break;
          }
        }
        if (dut_->axi_wstrb != b.strb[slave_w_beat_])
          report_.fail("writer %d beat %d strobe %04x expected %04x", s.id, slave_w_beat_,
                       dut_->axi_wstrb, b.strb[slave_w_beat_]);
        bool last = (slave_w_beat_ == s.len);
        if (dut_->axi_wlast != last) report_.fail("WLAST wrong on beat %d", slave_w_beat_);
        if (last) {
          uint32_t resp = chance(3) ? kSlvErr : kOkay;
          slave_b_[s.id].push_back({s.id, resp, report_.cycle + 5 + rng_() % 40});
          w.expect_b.push_back(resp);
          w.awaiting.pop_front();
          slave_w_order_.pop_front();
          slave_w_beat_ = 0;
        } else {
          slave_w_beat_++;
        }
      }
    }
    if (dut_->axi_bvalid) {
      int id = dut_->axi_bid;
      if (dut_->axi_bresp != kOkay) pending_err_.push_back(id);
      slave_b_[id].pop_front();
      slave_writes_open_--;
    }
  }

  std::deque<int> pending_err_;
  int max_reads_ = 0;
  int max_writes_ = 0;

  void step() {
    drive();
    dut_->eval();
    sample();
    dut_->clk = 1;
    context_->timeInc(1);
    dut_->eval();
    dut_->clk = 0;
    context_->timeInc(1);
    dut_->eval();
    report_.cycle++;
  }

  void drain() {
    stop_new_ = true;
    for (int n = 0; n < 3000; n++) step();
    for (int i = 0; i < kReaders; i++) {
      if (readers_[i].valid || !readers_[i].open.empty())
        report_.fail("requester %d still has %zu reads open", i, readers_[i].open.size());
    }
    for (int i = 0; i < kWriters; i++) {
      if (!writers_[i].expect_b.empty() || !writers_[i].awaiting.empty() ||
          !writers_[i].data_queue.empty())
        report_.fail("writer %d still has writes open", i);
    }
    if (dut_->ax_rd_outstanding != 0 || dut_->ax_wr_outstanding != 0)
      report_.fail("outstanding counts %d and %d after drain", dut_->ax_rd_outstanding,
                   dut_->ax_wr_outstanding);
  }
};

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  uint64_t cycles = 20000;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+') {
      if (seed == 1 && i == 1) {
        seed = strtoull(argv[i], nullptr, 0);
      } else {
        cycles = strtoull(argv[i], nullptr, 0);
      }
    }
  }
  Bench bench(seed, argc, argv);
  int status = bench.run(cycles);
  printf("axi_port seed %llu: %s\n", (unsigned long long)seed, status ? "FAILED" : "passed");
  return status;
}
