// kg_req_check unit test: hold rule (a paused write's data included), once-per-request code,
// write-protect windows (a window enabled, moved or disabled while a write is paused keeps
// the held code and permit) and zero-latency checking of the core request, directed and
// random with resets in operation, against an independent model written from the
// specification (Hold rule and once-per-request, Write-protect windows, Internal buses).
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "../tb_unit.h"
#include "Vkg_req_check.h"
#include "verilated.h"

#ifndef TB_ADDR_W
#define TB_ADDR_W 30
#endif
#ifndef TB_RAM_BYTES_LOG2
#define TB_RAM_BYTES_LOG2 13
#endif
#ifndef TB_PROTECT_TOP
#define TB_PROTECT_TOP 0
#endif

namespace {

using namespace tb_unit;

constexpr int kAddrW = TB_ADDR_W;
constexpr int kRamWordsW = TB_RAM_BYTES_LOG2 - 2;
constexpr uint32_t kProtectTop = TB_PROTECT_TOP;
constexpr uint32_t kAddrMask = (1u << kAddrW) - 1u;
constexpr uint32_t kWordMask = (1u << kRamWordsW) - 1u;
constexpr int kWindowLsb = kAddrW - 3;
constexpr int kBoundW = kRamWordsW + 1;

uint32_t classify_code(uint32_t addr, uint32_t we, bool armed, const Windows& windows) {
  const bool legal = legal_enables(we);
  const bool in_ram = ((addr >> kWindowLsb) & 0x7u) == kWindowRam;
  const uint32_t alias_field = (addr >> kRamWordsW) & ((1u << (kWindowLsb - kRamWordsW)) - 1u);
  if (!legal) return kFaultIllegalBe;
  if (in_ram && alias_field != 0) return kFaultAlias;
  if (in_ram && we != 0 && armed && (addr & kWordMask) < kProtectTop) return kFaultProtected;
  if (windows.hit(in_ram, we, addr & kWordMask)) return kFaultProtected;
  return kFaultNone;
}

struct Inputs {
  bool rst = true;
  bool req = false;
  uint32_t addr = 0;
  uint32_t we = 0;
  uint32_t wdata = 0;
  bool grant = false;
  bool armed = false;
  Windows windows;
};

struct Outputs {
  uint32_t valid, addr, we, we_orig, wdata, code, first, hold_break, permit;
};

// Registered state of the checker as the specification describes it.
struct CheckModel {
  bool paused = false;
  bool drop_pending = false;
  uint32_t held_addr = 0;
  uint32_t held_we = 0;
  uint32_t held_wdata = 0;
  uint32_t held_code = 0;

  // A paused write (held enables not zero, legal or not) must also hold its data; the data
  // of a paused read is not compared.
  bool same_request(const Inputs& in) const {
    const bool data_held = held_we == kWeRead || in.wdata == held_wdata;
    return in.addr == held_addr && in.we == held_we && data_held;
  }

  // A hold break by the data alone: address and enables held, a write's data changed.
  bool data_break(const Inputs& in) const {
    return paused && in.req && in.addr == held_addr && in.we == held_we && held_we != kWeRead &&
           in.wdata != held_wdata;
  }

  // A paused read whose data changed: not compared, a continuation.
  bool read_data_change(const Inputs& in) const {
    return paused && in.req && in.addr == held_addr && in.we == held_we && held_we == kWeRead &&
           in.wdata != held_wdata;
  }

  Outputs eval(const Inputs& in) const {
    const bool continuation = paused && in.req && same_request(in);
    const bool hold_break = paused && !continuation;
    Outputs out{};
    out.valid = in.req;
    out.addr = in.addr;
    out.we_orig = in.we;
    out.wdata = in.wdata;
    out.first = in.req && !continuation;
    out.hold_break = hold_break;
    if (continuation) {
      out.code = held_code;
    } else if (hold_break || drop_pending) {
      out.code = kFaultProtocol;
    } else {
      out.code = classify_code(in.addr, in.we, in.armed, in.windows);
    }
    out.we = out.code == kFaultNone ? in.we : 0;
    out.permit = in.req && out.code == kFaultNone;
    return out;
  }

  void edge(const Inputs& in) {
    const Outputs out = eval(in);
    if (in.rst) {
      paused = false;
      drop_pending = false;
      return;
    }
    if (in.req && !in.grant) {
      held_addr = in.addr;
      held_we = in.we;
      held_wdata = in.wdata;
      held_code = out.code;
    }
    paused = in.req && !in.grant;
    if (out.hold_break && !in.req) {
      drop_pending = true;
    } else if (in.req) {
      drop_pending = false;
    }
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_req_check{context}) {
    dut_->clk = 0;
  }
  ~Bench() { dut_->final(); }

  // One clock cycle: drive, compare every output with the model, then the rising edge.
  Outputs cycle(const Inputs& in) {
    drive(in);
    dut_->core_grant = !in.grant;
    dut_->eval();
    const Outputs other_grant = sample();
    dut_->core_grant = in.grant;
    dut_->eval();
    const Outputs actual = sample();
    const Outputs expected = model_.eval(in);
    if (checking_) {
      // Reset acts at the edge: in the first reset cycle the outputs still follow the old state.
      compare(expected, actual, in.req, "");
      compare(actual, other_grant, true, " (core_grant toggled in-cycle)");
      if (expected.first) ++firsts_;
      if (expected.hold_break) ++hold_breaks_;
      if (expected.valid && expected.code == kFaultProtocol) ++protocol_codes_;
      if (model_.data_break(in)) ++data_breaks_;
      if (model_.read_data_change(in)) ++read_data_changes_;
      if (expected.first && expected.code == kFaultProtocol) ++protocol_firsts_;
      if (expected.valid && expected.first && expected.code == kFaultProtected &&
          in.windows.hit(true, in.we, in.addr & kWordMask)) {
        ++window_blocks_;
      }
      // A continuation whose code differs from what a first check would give now: the held
      // code stands against a window or protection change.
      if (expected.valid && !expected.first &&
          classify_code(in.addr, in.we, in.armed, in.windows) != expected.code &&
          expected.code != kFaultProtocol) {
        ++held_against_change_;
      }
    }
    model_.edge(in);
    if (in.rst) checking_ = true;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    return expected;
  }

  // A directed expectation on the value just compared, independent of the model.
  void expect(const char* what, uint32_t expected, uint32_t actual) {
    if (expected == actual) return;
    report(what, expected, actual, " (directed)");
  }

  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long firsts() const { return firsts_; }
  long hold_breaks() const { return hold_breaks_; }
  long protocol_codes() const { return protocol_codes_; }
  long data_breaks() const { return data_breaks_; }
  long read_data_changes() const { return read_data_changes_; }
  long protocol_firsts() const { return protocol_firsts_; }
  long window_blocks() const { return window_blocks_; }
  long held_against_change() const { return held_against_change_; }
  const Outputs& last() const { return last_; }

 private:
  void drive(const Inputs& in) {
    dut_->rst = in.rst;
    dut_->s_core_req = in.req;
    dut_->s_core_addr_next = in.addr;
    dut_->s_core_we_next = in.we;
    dut_->s_core_wdata = in.wdata;
    dut_->protect_armed = in.armed;
    dut_->win_enable = in.windows.enable & 3u;
    dut_->win_base = Windows::pack(in.windows.base, kBoundW);
    dut_->win_limit = Windows::pack(in.windows.limit, kBoundW);
  }

  Outputs sample() {
    last_ = Outputs{dut_->creq_valid,      dut_->creq_addr,  dut_->creq_we,
                    dut_->creq_we_orig,    dut_->creq_wdata, dut_->creq_code,
                    dut_->creq_first,      dut_->creq_hold_break, dut_->creq_permit};
    return last_;
  }

  // creq_code and creq_we describe a request, so they are compared only while creq_valid is high.
  void compare(const Outputs& exp, const Outputs& act, bool valid, const char* note) {
    check("creq_valid", exp.valid, act.valid, note);
    check("creq_addr", exp.addr, act.addr, note);
    check("creq_we_orig", exp.we_orig, act.we_orig, note);
    check("creq_wdata", exp.wdata, act.wdata, note);
    check("creq_first", exp.first, act.first, note);
    check("creq_hold_break", exp.hold_break, act.hold_break, note);
    check("creq_permit", exp.permit, act.permit, note);
    if (valid) {
      check("creq_code", exp.code, act.code, note);
      check("creq_we", exp.we, act.we, note);
    }
  }

  void check(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.check(cycle_, signal, expected, actual, note);
  }

  void report(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.report(cycle_, signal, expected, actual, note);
  }

  std::unique_ptr<Vkg_req_check> dut_;
  CheckModel model_;
  Outputs last_{};
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", 20};
  long firsts_ = 0;
  long hold_breaks_ = 0;
  long protocol_codes_ = 0;
  long data_breaks_ = 0;
  long read_data_changes_ = 0;
  long protocol_firsts_ = 0;
  long window_blocks_ = 0;
  long held_against_change_ = 0;
};

Inputs request(uint32_t addr, uint32_t we, bool grant, bool armed = false) {
  Inputs in;
  in.rst = false;
  in.req = true;
  in.addr = addr & kAddrMask;
  in.we = we;
  in.wdata = 0xA5000000u | addr;
  in.grant = grant;
  in.armed = armed;
  return in;
}

Inputs in_windows(Inputs in, const Windows& windows) {
  in.windows = windows;
  return in;
}

Windows one_window(int index, uint32_t base, uint32_t limit) {
  Windows windows;
  windows.enable = 1u << index;
  windows.base[index] = base;
  windows.limit[index] = limit;
  return windows;
}

Inputs idle(bool armed = false) {
  Inputs in;
  in.rst = false;
  in.armed = armed;
  return in;
}

void reset(Bench& bench, int cycles) {
  Inputs in;
  in.rst = true;
  for (int step = 0; step < cycles; ++step) bench.cycle(in);
}

Inputs with_data(Inputs in, uint32_t wdata) {
  in.wdata = wdata;
  return in;
}

// The hold rule for a paused write's data: a change is a hold break exactly like an address
// change, whatever the store width or the legality of the held pattern; a paused read's data
// is not compared.
void data_hold_rule(Bench& bench, uint32_t ram_word, uint32_t other_word) {
  const uint32_t old_data = 0x11223344u;
  const uint32_t new_data = 0x55667788u;
  // Word, halfword and byte stores, and an illegal pattern; the break with and without the
  // grant in its cycle.
  const uint32_t patterns[] = {0xF, 0x3, 0xC, 0x1, 0x2, 0x4, 0x8, 0x6, 0x9};
  for (uint32_t we : patterns) {
    for (bool grant_in_break : {false, true}) {
      bench.cycle(with_data(request(ram_word, we, false), old_data));
      bench.cycle(with_data(request(ram_word, we, grant_in_break), new_data));
      bench.expect("creq_hold_break on a paused write's data change", 1, bench.last().hold_break);
      bench.expect("creq_code on a paused write's data change", kFaultProtocol, bench.last().code);
      bench.expect("creq_we on a paused write's data change", 0, bench.last().we);
      bench.expect("creq_first on a paused write's data change", 1, bench.last().first);
      bench.expect("creq_wdata on a paused write's data change", new_data, bench.last().wdata);
      if (!grant_in_break) {
        // The changed request, paused in turn, holds the new data: PROTOCOL kept, no
        // second first cycle, no second break.
        bench.cycle(with_data(request(ram_word, we, false), new_data));
        bench.expect("creq_hold_break on the continuation of a data break", 0,
                     bench.last().hold_break);
        bench.expect("creq_first on the continuation of a data break", 0, bench.last().first);
        bench.expect("creq_code on the continuation of a data break", kFaultProtocol,
                     bench.last().code);
        bench.cycle(with_data(request(ram_word, we, true), new_data));
        bench.expect("creq_code granted after a data break", kFaultProtocol, bench.last().code);
        bench.expect("creq_we granted after a data break", 0, bench.last().we);
      }
    }
  }
  // A paused read's data is not compared.
  bench.cycle(with_data(request(ram_word, 0x0, false), old_data));
  bench.cycle(with_data(request(ram_word, 0x0, false), new_data));
  bench.expect("creq_hold_break on a paused read's data change", 0, bench.last().hold_break);
  bench.expect("creq_first on a paused read's data change", 0, bench.last().first);
  bench.expect("creq_code on a paused read's data change", kFaultNone, bench.last().code);
  bench.cycle(with_data(request(ram_word, 0x0, true), old_data));
  bench.expect("creq_hold_break on a granted read's data change", 0, bench.last().hold_break);
  bench.expect("creq_code on a granted read's data change", kFaultNone, bench.last().code);
  // Data and address changed together: one break, charged once.
  bench.cycle(with_data(request(ram_word, 0xF, false), old_data));
  bench.cycle(with_data(request(other_word, 0xF, false), new_data));
  bench.expect("creq_hold_break on a data and address change", 1, bench.last().hold_break);
  bench.expect("creq_code on a data and address change", kFaultProtocol, bench.last().code);
  bench.cycle(with_data(request(other_word, 0xF, true), new_data));
  bench.expect("creq_first after a data and address change", 0, bench.last().first);
  bench.expect("creq_hold_break after a data and address change", 0, bench.last().hold_break);
  bench.expect("creq_code after a data and address change", kFaultProtocol, bench.last().code);
  // A write granted in its first cycle was never paused: new data next cycle is a new request.
  bench.cycle(with_data(request(ram_word, 0xF, true), old_data));
  bench.cycle(with_data(request(ram_word, 0xF, true), new_data));
  bench.expect("creq_hold_break on new data after a grant", 0, bench.last().hold_break);
  bench.expect("creq_code on new data after a grant", kFaultNone, bench.last().code);
  bench.expect("creq_we on new data after a grant", 0xF, bench.last().we);
  // A paused write keeping its data is a continuation: the data compare alone decides.
  bench.cycle(with_data(request(ram_word, 0xC, false), old_data));
  bench.cycle(with_data(request(ram_word, 0xC, true), old_data));
  bench.expect("creq_hold_break on held data", 0, bench.last().hold_break);
  bench.expect("creq_we on held data", 0xC, bench.last().we);
  // One bit of the data changed, at either end of the word.
  for (uint32_t flip : {0x1u, 0x80000000u}) {
    bench.cycle(with_data(request(ram_word, 0x8, false), old_data));
    bench.cycle(with_data(request(ram_word, 0x8, true), old_data ^ flip));
    bench.expect("creq_hold_break on a one-bit data change", 1, bench.last().hold_break);
    bench.expect("creq_code on a one-bit data change", kFaultProtocol, bench.last().code);
  }
}

// Write-protect windows: writes inside, at and outside each bound blocked in their first
// cycle; a window enabled, moved or disabled while a write is paused leaves the held code and
// permit; reads are never affected.
void window_rules(Bench& bench, uint32_t ram_word, uint32_t other_word) {
  const uint32_t ram_words = kWordMask + 1u;
  for (int index = 0; index < kWindowCount; ++index) {
    const Windows window = one_window(index, ram_word, ram_word + 2);
    for (uint32_t offset : {0u, 1u}) {
      bench.cycle(in_windows(request(ram_word + offset, 0xF, true), window));
      bench.expect("creq_code inside a window", kFaultProtected, bench.last().code);
      bench.expect("creq_we inside a window", 0, bench.last().we);
      bench.expect("creq_permit inside a window", 0, bench.last().permit);
    }
    bench.cycle(in_windows(request(ram_word + 2, 0x1, true), window));
    bench.expect("creq_code at a window's limit", kFaultNone, bench.last().code);
    bench.expect("creq_permit at a window's limit", 1, bench.last().permit);
    bench.cycle(in_windows(request(ram_word - 1, 0x3, true), window));
    bench.expect("creq_code below a window's base", kFaultNone, bench.last().code);
    bench.cycle(in_windows(request(ram_word, 0x0, true), window));
    bench.expect("creq_code for a read inside a window", kFaultNone, bench.last().code);
    // Aliased: ALIAS first in priority.
    bench.cycle(in_windows(request((1u << kRamWordsW) | ram_word, 0xF, true), window));
    bench.expect("creq_code for an aliased write into a window", kFaultAlias, bench.last().code);
  }
  // The full RAM and an empty window.
  const Windows full = one_window(1, 0, ram_words);
  bench.cycle(in_windows(request(kWordMask, 0xC, true), full));
  bench.expect("creq_code for the top word in a full-RAM window", kFaultProtected,
               bench.last().code);
  const Windows empty = one_window(0, ram_word + 1, ram_word + 1);
  bench.cycle(in_windows(request(ram_word + 1, 0xF, true), empty));
  bench.expect("creq_code in an empty window", kFaultNone, bench.last().code);

  // Enabled while a write is paused: the held code and permit stand, the write goes out.
  const Windows covering = one_window(0, ram_word, ram_word + 1);
  bench.cycle(request(ram_word, 0xF, false));
  bench.cycle(in_windows(request(ram_word, 0xF, false), covering));
  bench.expect("creq_code when a window is enabled mid-pause", kFaultNone, bench.last().code);
  bench.expect("creq_we when a window is enabled mid-pause", 0xF, bench.last().we);
  bench.expect("creq_permit when a window is enabled mid-pause", 1, bench.last().permit);
  bench.cycle(in_windows(request(ram_word, 0xF, true), covering));
  bench.expect("creq_we granted after a window is enabled", 0xF, bench.last().we);
  bench.cycle(in_windows(request(ram_word, 0xF, true), covering));
  bench.expect("creq_code for the next write into the window", kFaultProtected,
               bench.last().code);
  // Disabled while a blocked write is paused: PROTECTED stands, the write stays a read.
  bench.cycle(in_windows(request(ram_word, 0x8, false), covering));
  bench.cycle(request(ram_word, 0x8, false));
  bench.expect("creq_code when a window is disabled mid-pause", kFaultProtected,
               bench.last().code);
  bench.expect("creq_we when a window is disabled mid-pause", 0, bench.last().we);
  bench.expect("creq_permit when a window is disabled mid-pause", 0, bench.last().permit);
  bench.cycle(request(ram_word, 0x8, true));
  bench.expect("creq_we granted after a window is disabled", 0, bench.last().we);
  // Moved onto and off a paused write.
  const Windows elsewhere = one_window(1, other_word, other_word + 1);
  bench.cycle(in_windows(request(ram_word, 0x4, false), elsewhere));
  bench.cycle(in_windows(request(ram_word, 0x4, false), one_window(1, ram_word, ram_word + 1)));
  bench.expect("creq_permit when a window moves onto a paused write", 1, bench.last().permit);
  bench.cycle(in_windows(request(ram_word, 0x4, true), one_window(1, ram_word, ram_word + 1)));
  bench.cycle(in_windows(request(other_word, 0x4, false), elsewhere));
  bench.expect("creq_code inside a moved window", kFaultProtected, bench.last().code);
  bench.cycle(in_windows(request(other_word, 0x4, true), one_window(1, ram_word, ram_word + 1)));
  bench.expect("creq_permit when a window moves off a paused write", 0, bench.last().permit);
  // A hold break under a window: PROTOCOL is first in priority.
  bench.cycle(in_windows(request(ram_word, 0xF, false), covering));
  bench.cycle(in_windows(request(other_word, 0xF, true), covering));
  bench.expect("creq_code for a hold break under a window", kFaultProtocol, bench.last().code);
}

void directed(Bench& bench) {
  const uint32_t ram_word = 0x10u & kWordMask;
  const uint32_t other_word = 0x21u & kWordMask;
  reset(bench, 2);

  // Continuation: paused twice, then granted; the first cycle only once.
  bench.cycle(request(ram_word, 0xF, false));
  bench.expect("creq_first on a new request", 1, bench.last().first);
  bench.cycle(request(ram_word, 0xF, false));
  bench.expect("creq_first on a continuation", 0, bench.last().first);
  bench.expect("creq_hold_break on a continuation", 0, bench.last().hold_break);
  bench.cycle(request(ram_word, 0xF, true));
  bench.expect("creq_code on a granted continuation", kFaultNone, bench.last().code);
  // Back-to-back granted requests are each a first cycle.
  bench.cycle(request(other_word, 0x0, true));
  bench.expect("creq_first after a grant", 1, bench.last().first);
  bench.cycle(request(other_word, 0x0, true));
  bench.expect("creq_first on a repeated granted request", 1, bench.last().first);

  // Hold break by address: the new request carries PROTOCOL and is not written.
  bench.cycle(request(ram_word, 0x3, false));
  bench.cycle(request(other_word, 0x3, true));
  bench.expect("creq_hold_break on an address change", 1, bench.last().hold_break);
  bench.expect("creq_code after an address change", kFaultProtocol, bench.last().code);
  bench.expect("creq_we after an address change", 0, bench.last().we);
  bench.expect("creq_first after an address change", 1, bench.last().first);

  // Hold break by enables, itself paused: the PROTOCOL code is held for its pause.
  bench.cycle(request(ram_word, 0x1, false));
  bench.cycle(request(ram_word, 0x8, false));
  bench.expect("creq_code after an enable change", kFaultProtocol, bench.last().code);
  bench.cycle(request(ram_word, 0x8, true));
  bench.expect("creq_code held after a hold break", kFaultProtocol, bench.last().code);
  bench.expect("creq_hold_break on its continuation", 0, bench.last().hold_break);

  data_hold_rule(bench, ram_word, other_word);

  // Hold break by drop: flagged in the drop cycle, charged to the next request.
  bench.cycle(request(ram_word, 0x0, false));
  bench.cycle(idle());
  bench.expect("creq_hold_break on a drop", 1, bench.last().hold_break);
  bench.cycle(idle());
  bench.expect("creq_hold_break after a drop", 0, bench.last().hold_break);
  bench.cycle(request(other_word, 0xC, true));
  bench.expect("creq_code charged after a drop", kFaultProtocol, bench.last().code);
  bench.expect("creq_we charged after a drop", 0, bench.last().we);
  bench.cycle(request(other_word, 0xC, true));
  bench.expect("creq_code once the drop is charged", kFaultNone, bench.last().code);

  // Zero latency: an illegal write is suppressed in its own first cycle.
  bench.cycle(request(ram_word, 0x6, true));
  bench.expect("creq_code for 0110", kFaultIllegalBe, bench.last().code);
  bench.expect("creq_we for 0110", 0, bench.last().we);
  bench.cycle(request(ram_word, 0x3, true));
  bench.expect("creq_we for 0011", 0x3, bench.last().we);

  // An aliased read keeps its ALIAS code through its pause.
  const uint32_t aliased = (1u << kRamWordsW) | ram_word;
  bench.cycle(request(aliased, 0x0, false));
  bench.expect("creq_code for an aliased read", kFaultAlias, bench.last().code);
  bench.cycle(request(aliased, 0x0, true));
  bench.expect("creq_code for a paused aliased read", kFaultAlias, bench.last().code);

  if (kProtectTop != 0) {
    // Protection arming mid-pause does not change the paused request's code.
    const uint32_t protected_word = 0;
    bench.cycle(request(protected_word, 0xF, false, false));
    bench.expect("creq_code before arming", kFaultNone, bench.last().code);
    bench.cycle(request(protected_word, 0xF, false, true));
    bench.expect("creq_code when armed mid-pause", kFaultNone, bench.last().code);
    bench.expect("creq_we when armed mid-pause", 0xF, bench.last().we);
    bench.cycle(request(protected_word, 0xF, true, true));
    bench.expect("creq_we granted after arming", 0xF, bench.last().we);
    bench.cycle(request(protected_word, 0xF, true, true));
    bench.expect("creq_code for the next armed write", kFaultProtected, bench.last().code);
    bench.expect("creq_we for the next armed write", 0, bench.last().we);
    // A protected write paused keeps PROTECTED even if the armed input falls.
    bench.cycle(request(protected_word, 0x1, false, true));
    bench.cycle(request(protected_word, 0x1, true, false));
    bench.expect("creq_code held PROTECTED", kFaultProtected, bench.last().code);
    // A protected read is not a fault.
    bench.cycle(request(protected_word, 0x0, true, true));
    bench.expect("creq_code for an armed read", kFaultNone, bench.last().code);
  }

  window_rules(bench, ram_word, other_word);

  // Reset in a pause and with a drop pending: the next request starts clean.
  bench.cycle(request(ram_word, 0xF, false));
  reset(bench, 1);
  bench.cycle(request(other_word, 0xF, true));
  bench.expect("creq_hold_break after reset in a pause", 0, bench.last().hold_break);
  bench.expect("creq_code after reset in a pause", kFaultNone, bench.last().code);
  bench.cycle(request(ram_word, 0xF, false));
  bench.cycle(idle());
  reset(bench, 2);
  bench.cycle(request(other_word, 0xF, true));
  bench.expect("creq_code after reset with a drop pending", kFaultNone, bench.last().code);
}

// Random core traffic: a core that mostly keeps its hold rule, memory with varying wait.
void random_traffic(Bench& bench, std::mt19937& rng, long cycles) {
  Inputs current = idle();
  bool armed = false;
  Windows windows;
  bool last_paused = false;
  long reset_left = 0;
  for (long step = 0; step < cycles; ++step) {
    const uint32_t phase = static_cast<uint32_t>(step / 5000) % 4;
    const uint32_t grant_percent = phase == 0 ? 90 : phase == 1 ? 50 : phase == 2 ? 15 : 70;
    if (reset_left == 0 && rng() % 3000 == 0) reset_left = 1 + rng() % 3;
    if (rng() % 400 == 0) armed = !armed;
    if (rng() % 60 == 0) {
      // A window register write: enable, move or disable a window, at any time.
      const int index = static_cast<int>(rng() % kWindowCount);
      windows.enable ^= (rng() % 2) << index;
      windows.base[index] = rng() % (kWordMask + 2u);
      windows.limit[index] = rng() % 4 == 0 ? kWordMask + 1u : rng() % (kWordMask + 2u);
      if (rng() % 2) windows.limit[index] = windows.base[index] + 1 + rng() % 64;
      windows.limit[index] &= (1u << kBoundW) - 1u;
    }
    Inputs in = current;
    in.rst = reset_left > 0;
    in.armed = armed;
    in.windows = windows;
    const bool keep_hold = last_paused && rng() % 100 < 85;
    // A kept request holds its data too, except for a few percent of paused cycles; a
    // paused read's data changes more often, as the rule does not compare it.
    const uint32_t data_change_percent = current.we == kWeRead ? 50 : 4;
    const bool change_data = !keep_hold || rng() % 100 < data_change_percent;
    if (!keep_hold) {
      in.req = rng() % 100 < 80;
      const uint32_t shape = rng() % 8;
      uint32_t addr = rng() & kAddrMask;
      if (shape < 4) addr &= kWordMask;
      if (shape == 4) addr &= ~(7u << kWindowLsb);
      // Reuse the held address or enables so that near-misses of the hold rule show up.
      if (last_paused && shape == 5) addr = current.addr;
      in.addr = addr;
      in.we = rng() % 4 == 0 ? rng() & 0xFu : (rng() % 2 ? 0x0u : 0xFu);
      if (last_paused && shape == 6) in.we = current.we;
    }
    if (change_data) in.wdata = rng();
    in.grant = rng() % 100 < grant_percent;
    bench.cycle(in);
    last_paused = !in.rst && in.req && !in.grant;
    current = in;
    if (reset_left > 0) --reset_left;
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x3c0ffee5u};

  directed(bench);
  random_traffic(bench, rng, 300000);

  long coverage_holes = 0;
  if (bench.hold_breaks() < 100 || bench.protocol_codes() < 100 || bench.firsts() < 1000) {
    std::fprintf(stderr, "COVERAGE too few hold breaks (%ld), PROTOCOL codes (%ld) or firsts (%ld)\n",
                 bench.hold_breaks(), bench.protocol_codes(), bench.firsts());
    ++coverage_holes;
  }
  if (bench.data_breaks() < 100 || bench.read_data_changes() < 100) {
    std::fprintf(stderr, "COVERAGE too few data hold breaks (%ld) or paused-read data changes (%ld)\n",
                 bench.data_breaks(), bench.read_data_changes());
    ++coverage_holes;
  }
  if (bench.window_blocks() < 100 || bench.held_against_change() < 20) {
    std::fprintf(stderr,
                 "COVERAGE too few window blocks (%ld) or held codes against a change (%ld)\n",
                 bench.window_blocks(), bench.held_against_change());
    ++coverage_holes;
  }
  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line(
      "kg_req_check (ADDR_W %d, RAM_BYTES_LOG2 %d, PROTECT_TOP %u): %ld cycles, %ld hold breaks "
      "(%ld by write data), %ld paused-read data changes, %ld PROTOCOL first cycles, "
      "%ld window blocks, %ld held codes against a change, %ld mismatches",
      kAddrW, TB_RAM_BYTES_LOG2, kProtectTop, bench.cycles(), bench.hold_breaks(),
      bench.data_breaks(), bench.read_data_changes(), bench.protocol_firsts(),
      bench.window_blocks(), bench.held_against_change(), bench.errors());
}
