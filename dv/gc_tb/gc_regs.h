// Collector register offsets

#pragma once

#include <cstdint>

namespace bza {
namespace gc {
namespace reg {

constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kGcLow = 0x00C;
constexpr uint16_t kGcHigh = 0x010;
constexpr uint16_t kVictimMaxValid = 0x014;
constexpr uint16_t kSbPages = 0x018;
constexpr uint16_t kMaxInflight = 0x01C;
constexpr uint16_t kCopyRetry = 0x020;
constexpr uint16_t kRescanLimit = 0x024;
constexpr uint16_t kSettle = 0x028;
constexpr uint16_t kDebounce = 0x02C;
constexpr uint16_t kP2lBufLo = 0x030;
constexpr uint16_t kP2lBufHi = 0x034;
constexpr uint16_t kL2pBaseLo = 0x040;
constexpr uint16_t kHeadSeqLo = 0x060;
constexpr uint16_t kFloorLo = 0x080;
constexpr uint16_t kRelSeqMaxLo = 0x0A0;
constexpr uint16_t kIrqStatus = 0x0C0;
constexpr uint16_t kIrqEnable = 0x0C4;
constexpr uint16_t kErrlogStatus = 0x0C8;
constexpr uint16_t kErrlogHead0 = 0x0CC;
constexpr uint16_t kErrlogHead1 = 0x0D0;
constexpr uint16_t kErrlogPop = 0x0D4;
constexpr uint16_t kTblArg = 0x0E0;
constexpr uint16_t kTblCmd = 0x0E4;
constexpr uint16_t kTblResult = 0x0E8;
constexpr uint16_t kRecount = 0x0EC;
constexpr uint16_t kRecountResult = 0x0F0;
constexpr uint16_t kOutstanding = 0x0F4;
constexpr uint16_t kCntReleases = 0x100;
constexpr uint16_t kCntSeals = 0x104;
constexpr uint16_t kCntPasses = 0x108;
constexpr uint16_t kCntVictims = 0x10C;
constexpr uint16_t kCntValidMus = 0x110;
constexpr uint16_t kCntCopies = 0x114;
constexpr uint16_t kCntLanded = 0x118;
constexpr uint16_t kCntDropped = 0x11C;
constexpr uint16_t kCntRemapErrors = 0x120;
constexpr uint16_t kCntProgramFails = 0x124;
constexpr uint16_t kCntReadFails = 0x128;
constexpr uint16_t kCntRescans = 0x12C;
constexpr uint16_t kCntStuck = 0x130;
constexpr uint16_t kCntErases = 0x134;
constexpr uint16_t kCntEraseFails = 0x138;
constexpr uint16_t kCntFreed = 0x13C;
constexpr uint16_t kCntGlitches = 0x140;

// Per-shard registers
inline uint16_t l2p_base_lo(int shard) { return (uint16_t)(kL2pBaseLo + 8 * shard); }
inline uint16_t head_seq_lo(int shard) { return (uint16_t)(kHeadSeqLo + 8 * shard); }
inline uint16_t floor_lo(int shard) { return (uint16_t)(kFloorLo + 8 * shard); }
inline uint16_t rel_seq_max_lo(int shard) { return (uint16_t)(kRelSeqMaxLo + 8 * shard); }

constexpr uint32_t kIdValue = 0xB2A76C01u;

// CTRL bits
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlForce = 1u << 1;
constexpr uint32_t kCtrlHold = 1u << 2;
constexpr uint32_t kCtrlClearCounters = 1u << 8;

// STATUS bits
constexpr uint32_t kStatusInitDone = 1u << 0;
constexpr uint32_t kStatusCollecting = 1u << 1;
constexpr uint32_t kStatusSelecting = 1u << 2;
constexpr uint32_t kStatusScanning = 1u << 3;
constexpr uint32_t kStatusIdle = 1u << 4;
constexpr uint32_t kStatusFloorsOk = 1u << 5;
constexpr uint32_t kStatusFrozen = 1u << 6;
inline uint32_t status_erase_wait(uint32_t status) { return (status >> 8) & 7; }
inline uint32_t status_free_count(uint32_t status) { return (status >> 16) & 0x1FFF; }

// IRQ bits
constexpr uint32_t kIrqErrlog = 1u << 0;
constexpr uint32_t kIrqErrlogOverflow = 1u << 1;
constexpr uint32_t kIrqStuck = 1u << 2;
constexpr uint32_t kIrqEraseFail = 1u << 3;
constexpr uint32_t kIrqPowerFail = 1u << 4;
constexpr uint32_t kIrqTableDone = 1u << 5;
constexpr uint32_t kIrqRecountDone = 1u << 6;

// TBL_CMD and TBL_RESULT fields
inline uint32_t tbl_cmd(uint32_t op, uint32_t sb, uint32_t state) {
  return (sb & 0xFFF) | ((state & 7) << 12) | ((op & 3) << 16);
}
constexpr uint32_t kTblRefused = 1u << 30;
constexpr uint32_t kTblBusy = 1u << 31;
inline int32_t tbl_count(uint32_t result) {
  return (int32_t)((result & 0x3FFFFF) << 10) >> 10;
}
inline uint32_t tbl_state(uint32_t result) { return (result >> 22) & 7; }

// RECOUNT_RESULT fields
constexpr uint32_t kRecountFailed = 1u << 30;
constexpr uint32_t kRecountBusy = 1u << 31;

}  // namespace reg
}  // namespace gc
}  // namespace bza
