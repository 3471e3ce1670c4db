// Shared by the unit testbenches: the specification's constant numbers (codes, windows, legal
// enables, bus fields, register map) and the mismatch log and verdict every test ends with.
// Each testbench keeps its own model of its unit; nothing here models a unit.
#pragma once
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

namespace tb_unit {

// Fault codes, in check priority order (Request checks: check faults).
constexpr uint32_t kFaultNone = 0;
constexpr uint32_t kFaultProtocol = 1;
constexpr uint32_t kFaultIllegalBe = 2;
constexpr uint32_t kFaultAlias = 3;
constexpr uint32_t kFaultProtected = 4;
constexpr uint32_t kFaultTimeout = 5;
// Not a check: a watchpoint matched a transaction record (Watchpoints).
constexpr uint32_t kFaultWatch = 6;

// Bring-up response codes (Bring-up port: response codes).
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespDecode = 1;
constexpr uint32_t kRespBlocked = 2;
constexpr uint32_t kRespTimeout = 3;

// Address windows, the top three word-address bits (Bring-up port).
constexpr uint32_t kWindowRam = 0;
constexpr uint32_t kWindowRegs = 7;

// Enables: 0000 is a read; the legal writes are the four single bytes, the two aligned halves
// and the full word (Request checks), listed in this order.
constexpr uint32_t kWeRead = 0x0;
constexpr uint32_t kWeFull = 0xF;
constexpr int kLegalWriteCount = 7;
constexpr uint32_t kLegalWrites[kLegalWriteCount] = {0x1, 0x2, 0x4, 0x8, 0x3, 0xC, 0xF};

// Membership in the legal enable list above.
constexpr bool legal_enables(uint32_t we) {
  if (we == kWeRead) return true;
  for (uint32_t legal : kLegalWrites) {
    if (we == legal) return true;
  }
  return false;
}

// Owner field of records and fault events: 1 is the bring-up port (Internal buses).
constexpr uint32_t kOwnerDbg = 1;

// Transaction record, 96 bits as three 32-bit words (Internal buses: transaction record).
constexpr int kRecWords = 3;
constexpr int kRecAddrLsb = 0;
constexpr int kRecAddrW = 30;
constexpr int kRecTimedOutBit = 30;
constexpr int kRecOwnerBit = 31;
constexpr int kRecWdataLsb = 32;
constexpr int kRecWeLsb = 64;
constexpr int kRecCodeLsb = 68;
constexpr int kRecCodeW = 3;
constexpr int kRecWaitLsb = 71;
constexpr int kRecWaitW = 9;
constexpr int kRecTsLsb = 80;
constexpr int kRecTsW = 16;
constexpr uint32_t kWaitMax = 511;  // largest value of the 9-bit wait field

// A field of a record held as 32-bit words; no record field crosses a word boundary.
constexpr uint32_t record_field(const uint32_t* words, int lsb, int width) {
  return (words[lsb / 32] >> (lsb % 32)) & (width >= 32 ? 0xFFFFFFFFu : (1u << width) - 1u);
}

// Fault event, 39 bits (Internal buses: fault event).
constexpr int kFevAddrLsb = 4;  // enables are bits 3:0
constexpr int kFevAddrW = 30;
constexpr int kFevOwnerBit = 34;
constexpr int kFevCodeLsb = 35;
constexpr int kFevValidBit = 38;
constexpr uint32_t kFevAddrMask = (1u << kFevAddrW) - 1u;

// Register window: offset bits, word offsets, values and fields (Register window).
constexpr uint32_t kRegOffsetBits = 8;
constexpr uint32_t kRegId = 0x00;
constexpr uint32_t kRegConfig0 = 0x01;
constexpr uint32_t kRegConfig1 = 0x02;
constexpr uint32_t kRegProtect = 0x03;
constexpr uint32_t kRegFaultStatus = 0x04;
constexpr uint32_t kRegFaultInfo = 0x05;
constexpr uint32_t kRegFaultAddr = 0x06;
constexpr uint32_t kRegFaultTime = 0x07;
constexpr uint32_t kRegFaultCount = 0x08;
constexpr uint32_t kRegMaxWait = 0x09;
constexpr uint32_t kRegFaultMask = 0x0A;
constexpr uint32_t kRegTraceCtrl = 0x0B;
constexpr uint32_t kRegCycle = 0x0C;
constexpr uint32_t kRegConfig2 = 0x0D;
constexpr uint32_t kRegTimeoutLimit = 0x0E;
constexpr uint32_t kRegTraceCfg = 0x0F;
constexpr uint32_t kRegWin0Ctrl = 0x10;  // then BASE, LIMIT; window 1 from 0x13
constexpr uint32_t kRegWinStride = 3;
constexpr uint32_t kRegWatch0Ctrl = 0x16;  // then ADDR, AMASK, DATA, DMASK; watchpoint 1 from 0x1B
constexpr uint32_t kRegWatchStride = 5;
constexpr uint32_t kRegWatchStatus = 0x20;
constexpr uint32_t kRegCnt0 = 0x21;  // CNT_CORE_GRANT .. CNT_BLOCKED at 0x21 .. 0x25
constexpr uint32_t kRegLastMapped = 0x25;
constexpr uint32_t kRegTraceBase = 0x80;
constexpr uint32_t kRegTraceStride = 4;  // offsets per trace entry; word 3 reads zero
constexpr uint32_t kIdValue = 0x4B470101u;  // "KG", major version 1, minor 1
constexpr uint32_t kConfig2Value = 0x00050202u;  // 2 windows, 2 watchpoints, 5 counters
constexpr uint32_t kFaultMaskReset = 0x3E;  // WATCH (bit 6) clear at reset
constexpr uint32_t kFaultMaskBits = 0x7E;  // FAULT_MASK [6:1]
constexpr uint32_t kFaultStatusFault = 0x1;  // FAULT_STATUS [0]
constexpr uint32_t kFaultStatusSticky = 0x7E;  // FAULT_STATUS [6:1]
constexpr uint32_t kFaultCountMax = 65535;  // FAULT_COUNT [15:0], saturating
constexpr uint32_t kTraceCtrlRearm = 0x1;  // TRACE_CTRL write [0]
constexpr uint32_t kTraceCtrlFreeze = 0x2;  // TRACE_CTRL write [1]
constexpr int kTraceCtrlCountLsb = 8;  // TRACE_CTRL read [15:8]
constexpr int kConfig0RamBytesLsb = 8;  // CONFIG0 [15:8]
constexpr int kConfig0TraceDepthLsb = 16;  // CONFIG0 [31:16]
constexpr uint32_t kProtectTopMask = 0x7FFFFFFF;  // PROTECT [30:0]
constexpr int kProtectArmedBit = 31;  // PROTECT [31]
constexpr int kFaultInfoOwnerBit = 3;  // FAULT_INFO [3]
constexpr int kFaultInfoWeLsb = 4;  // FAULT_INFO [7:4]
constexpr int kTraceCtrlTriggeredBit = 1;  // TRACE_CTRL read [1]
constexpr int kTraceCfgOwnerBit = 2;  // TRACE_CFG [2]
constexpr int kTraceCfgPostLsb = 8;  // TRACE_CFG [8+TIW-1:8]
constexpr uint32_t kWinCtrlEnable = 0x1;  // WINn_CTRL [0]
constexpr uint32_t kWinCtrlLock = 0x2;  // WINn_CTRL [1]
constexpr uint32_t kWatchCtrlBits = 0x1F;  // WATCHn_CTRL [4:0]
constexpr uint32_t kWatchEnable = 0x01;
constexpr uint32_t kWatchReads = 0x02;
constexpr uint32_t kWatchWrites = 0x04;
constexpr uint32_t kWatchCore = 0x08;
constexpr uint32_t kWatchDbg = 0x10;

// Trace capture filter modes (TRACE_CFG [1:0]).
constexpr uint32_t kFilterAll = 0;
constexpr uint32_t kFilterWrites = 1;
constexpr uint32_t kFilterFaults = 2;
constexpr uint32_t kFilterOwner = 3;

// Run-time timeout limit: legal values are 2 .. TIMEOUT (Run-time timeout limit).
constexpr uint32_t kTimeoutLimitMin = 2;

// Event counters, in register order (Event counters).
constexpr int kCounterCount = 5;
constexpr int kCntCoreGrant = 0;
constexpr int kCntCorePause = 1;
constexpr int kCntDbgAccess = 2;
constexpr int kCntAbort = 3;
constexpr int kCntBlocked = 4;

// The two write-protect windows as registered state (Write-protect windows): enable bit per
// window, and each window's bounds [base, limit) in RAM word indices.
constexpr int kWindowCount = 2;
struct Windows {
  uint32_t enable = 0;
  uint32_t base[kWindowCount] = {0, 0};
  uint32_t limit[kWindowCount] = {0, 0};

  // A window hit: a write (enables not zero) in the RAM window whose word index lies in an
  // enabled window; a window with limit <= base is empty.
  bool hit(bool in_ram, uint32_t we, uint32_t word_index) const {
    if (!in_ram || we == 0) return false;
    for (int n = 0; n < kWindowCount; ++n) {
      if (((enable >> n) & 1u) != 0 && base[n] <= word_index && word_index < limit[n]) {
        return true;
      }
    }
    return false;
  }

  // The bus form of the unit interfaces: window n in bits [n*WBW +: WBW].
  static uint64_t pack(const uint32_t value[kWindowCount], int bound_w) {
    const uint64_t mask = (uint64_t{1} << bound_w) - 1u;
    return (value[0] & mask) | ((value[1] & mask) << bound_w);
  }
};

// Counts the differences between a model's expected value and the design's actual one and
// prints the first print_limit of them, each with its cycle (or vector), signal, expected and
// actual value, and any context the caller adds.
class MismatchLog {
 public:
  MismatchLog(const char* step_name, long print_limit)
      : step_name_(step_name), print_limit_(print_limit) {}

  void report(long step, const char* signal, uint64_t expected, uint64_t actual,
              const char* context = "") {
    if (count_ < print_limit_) {
      std::fprintf(stderr, "MISMATCH %s %ld signal %s expected 0x%llx actual 0x%llx%s\n",
                   step_name_, step, signal, static_cast<unsigned long long>(expected),
                   static_cast<unsigned long long>(actual), context);
    }
    ++count_;
  }

  void check(long step, const char* signal, uint64_t expected, uint64_t actual,
             const char* context = "") {
    if (expected != actual) report(step, signal, expected, actual, context);
  }

  long count() const { return count_; }

 private:
  const char* step_name_;
  long print_limit_;
  long count_ = 0;
};

// The verdict of a unit test: it passes only if every requirement holds; the first one missed
// is the reason given.
class Verdict {
 public:
  void require(bool met, const std::string& reason) {
    if (!met && !failed_) reason_ = reason;
    failed_ = failed_ || !met;
  }

  bool failed() const { return failed_; }

  // Ends a printf-style summary line with ": PASS" or ": FAIL"; gives the exit status.
  __attribute__((format(printf, 2, 3))) int finish_line(const char* format, ...) const {
    va_list args;
    va_start(args, format);
    std::vprintf(format, args);
    va_end(args);
    std::printf(": %s\n", failed_ ? "FAIL" : "PASS");
    return failed_ ? 1 : 0;
  }

  // Prints "PASS", or "FAIL: " and the first reason, on a line of its own; gives the exit status.
  int finish() const {
    if (failed_) {
      std::printf("FAIL: %s\n", reason_.c_str());
      return 1;
    }
    std::printf("PASS\n");
    return 0;
  }

 private:
  bool failed_ = false;
  std::string reason_;
};

}  // namespace tb_unit
