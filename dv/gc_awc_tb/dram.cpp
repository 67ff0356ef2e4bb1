// Shared DRAM and AXI read port models

#include "dram.h"

#include <algorithm>
#include <cinttypes>

namespace bza {
namespace gcawc {

// Shared memory

Beat Memory::read_beat(uint64_t addr) const {
  auto it = beats_.find(addr >> 4);
  return it == beats_.end() ? Beat{{0, 0, 0, 0}} : it->second;
}

void Memory::write_beat(uint64_t addr, const Beat& beat, uint16_t strobe) {
  Beat& stored = beats_.try_emplace(addr >> 4, Beat{{0, 0, 0, 0}}).first->second;
  for (int byte = 0; byte < 16; byte++) {
    if (!(strobe & (1u << byte))) continue;
    uint32_t mask = 0xFFu << (8 * (byte & 3));
    stored.w[byte >> 2] = (stored.w[byte >> 2] & ~mask) | (beat.w[byte >> 2] & mask);
  }
}

void Memory::write_word(uint64_t addr, uint32_t value) {
  Beat beat{{0, 0, 0, 0}};
  beat.w[(addr >> 2) & 3] = value;
  write_beat(addr & ~0xFull, beat, (uint16_t)(0xF << (4 * ((addr >> 2) & 3))));
}

// AXI read port

void ReadPort::idle() {
  *pins_.arready = 0;
  *pins_.rvalid = 0;
  *pins_.rlast = 0;
  *pins_.rid = 0;
  *pins_.rresp = 0;
  for (int i = 0; i < 4; i++) pins_.rdata[i] = 0;
}

void ReadPort::drive(uint64_t cycle) {
  arready_ = !rng_.chance(backpressure);
  *pins_.arready = arready_;

  // Pick a beat of any due burst, so IDs interleave
  if (!hold_ && !rng_.chance(backpressure)) {
    std::vector<ReadBurst*> due;
    for (auto& burst : bursts_)
      if (burst->due <= cycle) due.push_back(burst.get());
    if (!due.empty()) hold_ = due[rng_.uniform(0, (uint32_t)due.size() - 1)];
  }
  *pins_.rvalid = hold_ != nullptr;
  *pins_.rid = hold_ ? hold_->id : 0;
  *pins_.rresp = 0;
  *pins_.rlast = hold_ && hold_->next + 1 == hold_->beats;
  for (int i = 0; i < 4; i++) pins_.rdata[i] = hold_ ? hold_->data[hold_->next].w[i] : 0;
}

void ReadPort::sample() {
  ar_fire_ = *pins_.arvalid && arready_;
  r_fire_ = hold_ && *pins_.rready;
  std::vector<uint64_t> payload = {*pins_.arid,  *pins_.araddr,  *pins_.arlen,  *pins_.arsize,
                                   *pins_.arburst, *pins_.arlock, *pins_.arcache, *pins_.arprot};
  if (ar_held_ && (!*pins_.arvalid || payload != ar_last_))
    report_.fail("%s AR valid or payload changed before the transfer", name_);
  ar_held_ = *pins_.arvalid && !arready_;
  ar_last_ = payload;
  ar_payload_.id = *pins_.arid;
  ar_payload_.addr = *pins_.araddr;
  ar_payload_.beats = *pins_.arlen + 1u;
  if (ar_fire_) {
    uint64_t addr = *pins_.araddr;
    if (*pins_.arsize != 4 || *pins_.arburst != 1 || *pins_.arlock != 0 || *pins_.arcache != 3 || *pins_.arprot != 0)
      report_.fail("%s AR 0x%010" PRIx64 " size %u burst %u lock %u cache %u prot %u", name_, addr, *pins_.arsize,
                   *pins_.arburst, *pins_.arlock, *pins_.arcache, *pins_.arprot);
    if ((addr & 0xF) || (addr & 0xFFF) + 16ull * (*pins_.arlen + 1u) > 4096)
      report_.fail("%s AR 0x%010" PRIx64 " len %u is unaligned or crosses 4 KiB", name_, addr, *pins_.arlen);
  }
}

void ReadPort::update(uint64_t cycle) {
  if (ar_fire_) {
    auto burst = std::make_unique<ReadBurst>(ar_payload_);
    burst->due = cycle + latency;
    if (bursts_.size() >= 16) report_.fail("%s AR taken with 16 reads outstanding", name_);
    for (auto& other : bursts_)
      if (other->id == burst->id) report_.fail("%s AR ID %u reused before RLAST", name_, burst->id);
    for (uint32_t i = 0; i < burst->beats; i++) burst->data.push_back(memory_.read_beat(burst->addr + 16ull * i));
    if (on_request) on_request(*burst);
    bursts_.push_back(std::move(burst));
  }
  if (r_fire_) {
    ReadBurst* burst = hold_;
    hold_ = nullptr;
    if (++burst->next == burst->beats) {
      auto it = std::find_if(bursts_.begin(), bursts_.end(), [&](const auto& p) { return p.get() == burst; });
      bursts_.erase(it);
    }
  }
}

}  // namespace gcawc
}  // namespace bza
