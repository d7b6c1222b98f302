// ============================================================================
// regs.h : register offsets and fields used by the testbench
// ============================================================================
#pragma once

#include <cstdint>

#include "mr_regs.h"

namespace tb {
namespace reg {

// ----------------------------------------------------------------------------
// Global registers
// ----------------------------------------------------------------------------
constexpr uint16_t kId            = MR_REG_ID;
constexpr uint16_t kBuild         = MR_REG_BUILD;
constexpr uint16_t kSwitchId      = MR_REG_SWITCH_ID;
constexpr uint16_t kGroupCount    = MR_REG_GROUP_COUNT;
constexpr uint16_t kGntCap        = MR_REG_GNT_CAP;
constexpr uint16_t kRxTimeout     = MR_REG_RX_TIMEOUT;
constexpr uint16_t kBankCtrl      = MR_REG_BANK_CTRL;
constexpr uint16_t kTblAddr       = MR_REG_TBL_ADDR;
constexpr uint16_t kTblData       = MR_REG_TBL_DATA;
constexpr uint16_t kIrqStatus     = MR_REG_IRQ_STATUS;
constexpr uint16_t kIrqEnable     = MR_REG_IRQ_ENABLE;
constexpr uint16_t kErrlogStatus  = MR_REG_ERRLOG_STATUS;
constexpr uint16_t kErrlogData    = MR_REG_ERRLOG_DATA;
constexpr uint16_t kErrlogPop     = MR_REG_ERRLOG_POP;
constexpr uint16_t kAdaptBias     = MR_REG_ADAPT_BIAS;
constexpr uint16_t kAdaptHyst     = MR_REG_ADAPT_HYST;
constexpr uint16_t kLfsrSeed      = MR_REG_LFSR_SEED;
constexpr uint16_t kRerouteTimeout = MR_REG_REROUTE_TIMEOUT;
constexpr uint16_t kMetricWeight  = MR_REG_METRIC_WEIGHT;
constexpr uint16_t kCreditRef     = MR_REG_CREDIT_REF;
constexpr uint16_t kCongCtrl      = MR_REG_CONG_CTRL;
constexpr uint16_t kCongSelLo     = MR_REG_CONG_SEL_LO;
constexpr uint16_t kCongSelHi     = MR_REG_CONG_SEL_HI;
constexpr uint16_t kPortRole0     = MR_REG_PORT_ROLE0;
constexpr uint16_t kPortMaskLo    = MR_REG_PORT_MASK_LO;
constexpr uint16_t kPortMaskHi    = MR_REG_PORT_MASK_HI;

constexpr uint32_t kIdValue       = MR_ID_VALUE;
constexpr uint32_t kBankDone      = MR_BANK_CTRL_DONE_MASK;

// ----------------------------------------------------------------------------
// Port registers
// ----------------------------------------------------------------------------
constexpr uint16_t kPortCredit    = MR_PREG_PORT_CREDIT;
constexpr uint16_t kPortStatus    = MR_PREG_PORT_STATUS;
constexpr uint16_t kCntFlitsIn    = MR_PREG_CNT_FLITS_IN;
constexpr uint16_t kCntPktsIn     = MR_PREG_CNT_PKTS_IN;
constexpr uint16_t kCntFlitsOut   = MR_PREG_CNT_FLITS_OUT;
constexpr uint16_t kCntPktsOut    = MR_PREG_CNT_PKTS_OUT;
constexpr uint16_t kCntDrops      = MR_PREG_CNT_DROPS;
constexpr uint16_t kCntErrors     = MR_PREG_CNT_ERRORS;
constexpr uint16_t kCntNonmin     = MR_PREG_CNT_NONMIN;
constexpr uint16_t kCntRevised    = MR_PREG_CNT_REVISED;

constexpr uint32_t kStatusUp       = MR_PORT_STATUS_UP_MASK;
constexpr uint32_t kStatusBuffered = MR_PORT_STATUS_BUFFERED_MASK;

constexpr uint16_t port_reg(int port, uint16_t off) { return uint16_t(MR_PORT_REG(port, off)); }

constexpr uint32_t tbl_addr(int table, int index, int bank) {
  return ((uint32_t(index) << MR_TBL_ADDR_INDEX_SHIFT) & MR_TBL_ADDR_INDEX_MASK) |
         ((uint32_t(table) << MR_TBL_ADDR_TABLE_SHIFT) & MR_TBL_ADDR_TABLE_MASK) |
         ((uint32_t(bank) << MR_TBL_ADDR_BANK_SHIFT) & MR_TBL_ADDR_BANK_MASK);
}

constexpr uint32_t port_credit(int reserve, int shared) {
  return ((uint32_t(reserve) << MR_PORT_CREDIT_RESERVE_SHIFT) & MR_PORT_CREDIT_RESERVE_MASK) |
         ((uint32_t(shared) << MR_PORT_CREDIT_SHARED_SHIFT) & MR_PORT_CREDIT_SHARED_MASK);
}

// ----------------------------------------------------------------------------
// Responses, tables and error log entries
// ----------------------------------------------------------------------------
constexpr int kOkay   = MR_RESP_OKAY;
constexpr int kSlverr = MR_RESP_SLVERR;

constexpr int kTblGroup    = MR_TBL_GROUP;
constexpr int kTblSwitch   = MR_TBL_SWITCH;
constexpr int kTblEndpoint = MR_TBL_ENDPOINT;

struct LogEntry {
  int code;
  int port;
  int vc;
};

inline LogEntry decode_log(uint32_t v) {
  return LogEntry{int((v & MR_ERRLOG_DATA_CODE_MASK) >> MR_ERRLOG_DATA_CODE_SHIFT),
                  int((v & MR_ERRLOG_DATA_PORT_MASK) >> MR_ERRLOG_DATA_PORT_SHIFT),
                  int((v & MR_ERRLOG_DATA_VC_MASK) >> MR_ERRLOG_DATA_VC_SHIFT)};
}

}  // namespace reg
}  // namespace tb
