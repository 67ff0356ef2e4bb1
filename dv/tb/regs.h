// Register offsets and fields of the APB4 slave

#pragma once

#include <cstdint>

#include "bza_awc_regs.h"

namespace bza {
namespace reg {

constexpr uint16_t kId = BZA_REG_ID;
constexpr uint16_t kCtrl = BZA_REG_CTRL;
constexpr uint16_t kStatus = BZA_REG_STATUS;
constexpr uint16_t kL2pBaseLo = BZA_REG_L2P_BASE_LO;
constexpr uint16_t kL2pBaseHi = BZA_REG_L2P_BASE_HI;
constexpr uint16_t kJnlBaseLo = BZA_REG_JNL_BASE_LO;
constexpr uint16_t kJnlBaseHi = BZA_REG_JNL_BASE_HI;
constexpr uint16_t kHeadOff = BZA_REG_HEAD_OFF;
constexpr uint16_t kHeadSeqLo = BZA_REG_HEAD_SEQ_LO;
constexpr uint16_t kHeadSeqHi = BZA_REG_HEAD_SEQ_HI;
constexpr uint16_t kTailOff = BZA_REG_TAIL_OFF;
constexpr uint16_t kNextSeqLo = BZA_REG_NEXT_SEQ_LO;
constexpr uint16_t kDurableOff = BZA_REG_DURABLE_OFF;
constexpr uint16_t kDurableSeqLo = BZA_REG_DURABLE_SEQ_LO;
constexpr uint16_t kAppliedOff = BZA_REG_APPLIED_OFF;
constexpr uint16_t kAppliedSeqLo = BZA_REG_APPLIED_SEQ_LO;
constexpr uint16_t kIrqStatus = BZA_REG_IRQ_STATUS;
constexpr uint16_t kErrlogStatus = BZA_REG_ERRLOG_STATUS;
constexpr uint16_t kErrlogHead0 = BZA_REG_ERRLOG_HEAD0;
constexpr uint16_t kErrlogHead1 = BZA_REG_ERRLOG_HEAD1;
constexpr uint16_t kErrlogPop = BZA_REG_ERRLOG_POP;
constexpr uint16_t kOutstanding = BZA_REG_OUTSTANDING;
constexpr uint16_t kRowsFree = BZA_REG_ROWS_FREE;
constexpr uint16_t kCntWrites = BZA_REG_CNT_WRITES;
constexpr uint16_t kCntReads = BZA_REG_CNT_READS;
constexpr uint16_t kCntInvalid = BZA_REG_CNT_INVALID;
constexpr uint16_t kCntCommits = BZA_REG_CNT_COMMITS;
constexpr uint16_t kCntRingStalls = BZA_REG_CNT_RING_STALLS;

constexpr uint32_t kIdValue = BZA_ID_VALUE;
constexpr uint32_t kCtrlIntakeEn = BZA_CTRL_INTAKE_EN_MASK;
constexpr uint32_t kCtrlInit = BZA_CTRL_INIT_MASK;
constexpr uint32_t kStatusIntakeOpen = BZA_STATUS_INTAKE_OPEN_MASK;
constexpr uint32_t kStatusFatal = BZA_STATUS_FATAL_MASK;
constexpr uint32_t kIrqFatal = BZA_IRQ_FATAL_MASK;
constexpr uint32_t kIrqRingStall = BZA_IRQ_RING_STALL_MASK;

constexpr uint32_t kErrUnknownProgTag = BZA_ERR_UNKNOWN_PROG_TAG;
constexpr uint32_t kErrAxiWrite = BZA_ERR_AXI_WRITE_ERROR;
constexpr uint32_t kErrAxiRead = BZA_ERR_AXI_READ_ERROR;
constexpr uint32_t kErrGc = BZA_ERR_GC_ERROR;

inline uint32_t status_slots(uint32_t status) { return BZA_FIELD_GET(status, BZA_STATUS_SLOTS_USED); }
inline uint32_t status_backlog(uint32_t status) { return BZA_FIELD_GET(status, BZA_STATUS_BACKLOG); }

}  // namespace reg
}  // namespace bza
