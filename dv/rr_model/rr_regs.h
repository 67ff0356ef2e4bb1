// Read-recovery register offsets

#pragma once

#include <cstdint>

namespace bza {
namespace rr {
namespace reg {

constexpr uint16_t kId = 0x000;
constexpr uint16_t kCtrl = 0x004;
constexpr uint16_t kStatus = 0x008;
constexpr uint16_t kRetrySteps = 0x00C;
constexpr uint16_t kRetryMax = 0x010;
constexpr uint16_t kSoftReads = 0x014;
constexpr uint16_t kHardMag = 0x018;
constexpr uint16_t kOffset = 0x01C;
constexpr uint16_t kIter = 0x020;
constexpr uint16_t kHistAddr = 0x024;
constexpr uint16_t kHistData = 0x028;
constexpr uint16_t kIrqStatus = 0x030;
constexpr uint16_t kIrqEnable = 0x034;
constexpr uint16_t kErrlogStatus = 0x038;
constexpr uint16_t kErrlogHead0 = 0x03C;
constexpr uint16_t kErrlogHead1 = 0x040;
constexpr uint16_t kErrlogPop = 0x044;
constexpr uint16_t kCntRequests = 0x100;
constexpr uint16_t kCntReads = 0x104;
constexpr uint16_t kCntRetryOk = 0x108;
constexpr uint16_t kCntSoftOk = 0x10C;
constexpr uint16_t kCntUncorrectable = 0x110;
constexpr uint16_t kCntReadFail = 0x114;
constexpr uint16_t kCntDecodes = 0x118;
constexpr uint16_t kCntIterations = 0x11C;
constexpr uint16_t kCntCorrected = 0x120;
constexpr uint16_t kCntStrayBeats = 0x124;
constexpr uint16_t kCntResetBursts = 0x128;
constexpr uint16_t kCntHistoryHits = 0x12C;

constexpr uint16_t delta(int page) { return (uint16_t)(0x080 + 4 * page); }
constexpr uint16_t llr_lo(int page) { return (uint16_t)(0x0A0 + 8 * page); }
constexpr uint16_t llr_hi(int page) { return (uint16_t)(0x0A4 + 8 * page); }
constexpr uint16_t retry(int page, int step) { return (uint16_t)(0x400 + 64 * page + 4 * step); }

constexpr uint32_t kIdValue = 0xB2A77201u;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlClearCounters = 1u << 8;
constexpr uint32_t kCtrlHistClear = 1u << 9;
constexpr uint32_t kStatusFlSeen = 1u << 0;
constexpr uint32_t kStatusIdle = 1u << 1;
constexpr uint32_t kIrqErrlog = 1u << 0;
constexpr uint32_t kIrqOverflow = 1u << 1;
constexpr uint32_t kIrqUncorrectable = 1u << 2;
constexpr uint32_t kIrqReadFail = 1u << 3;

}  // namespace reg

// Result status and error log codes
enum Status : uint8_t { kRetryOk = 0, kSoftOk = 1, kUncorrectable = 2, kReadFail = 3 };
enum ErrorCode : uint8_t { kErrStray = 1, kErrLength = 2, kErrReadFail = 3, kErrUncorrectable = 4 };
constexpr uint8_t kFlagNoSoft = 1;
constexpr uint8_t kFlagNoHistoryUpdate = 2;

}  // namespace rr
}  // namespace bza
