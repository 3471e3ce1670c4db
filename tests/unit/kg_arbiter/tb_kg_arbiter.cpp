// kg_arbiter unit test: lock, choice rule, grant routing, abort application, data-phase return
// and the transaction record, directed and random with resets in operation, against an
// independent model written from the specification (Arbiter, Watchdog and abort, Internal buses).
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "../tb_unit.h"
#include "Vkg_arbiter.h"
#include "verilated.h"

#ifndef TB_ADDR_W
#define TB_ADDR_W 30
#endif

namespace {

using namespace tb_unit;

constexpr int kAddrW = TB_ADDR_W;
constexpr uint32_t kAddrMask = (1u << kAddrW) - 1u;

struct Inputs {
  bool rst = true;
  bool creq_valid = false;
  uint32_t creq_addr = 0;
  uint32_t creq_we = 0;
  uint32_t creq_we_orig = 0;
  uint32_t creq_wdata = 0;
  uint32_t creq_code = 0;
  bool dreq_valid = false;
  uint32_t dreq_addr = 0;
  uint32_t dreq_we = 0;
  uint32_t dreq_wdata = 0;
  bool abort_now = false;
  uint32_t wait_count = 0;
  uint32_t timestamp = 0;
  bool grant = false;
  uint32_t rdata = 0;
};

// Transaction record fields.
struct Record {
  uint32_t addr, timed_out, owner, wdata, we, code, wait, timestamp;
};

Record unpack(const uint32_t words[kRecWords]) {
  Record rec{};
  rec.addr = record_field(words, kRecAddrLsb, kRecAddrW);
  rec.timed_out = record_field(words, kRecTimedOutBit, 1);
  rec.owner = record_field(words, kRecOwnerBit, 1);
  rec.wdata = record_field(words, kRecWdataLsb, 32);
  rec.we = record_field(words, kRecWeLsb, 4);
  rec.code = record_field(words, kRecCodeLsb, kRecCodeW);
  rec.wait = record_field(words, kRecWaitLsb, kRecWaitW);
  rec.timestamp = record_field(words, kRecTsLsb, kRecTsW);
  return rec;
}

struct Outputs {
  uint32_t m_req, m_addr, m_we, m_wdata;
  uint32_t core_grant, core_rdata;
  uint32_t dbg_done, dbg_rdata_valid, dbg_rdata, dbg_rdata_timeout;
  uint32_t rec_valid;
  Record rec;
};

struct ArbiterModel {
  bool locked = false;
  bool owner_dbg_prev = false;
  bool core_data_phase = false;
  bool dbg_data_phase = false;
  bool dbg_aborted = false;

  bool owner_dbg(const Inputs& in) const {
    if (locked) return owner_dbg_prev;
    return in.dreq_valid && !(in.creq_valid && owner_dbg_prev);
  }

  Outputs eval(const Inputs& in) const {
    const bool dbg = owner_dbg(in);
    Outputs out{};
    out.m_req = (dbg ? in.dreq_valid : in.creq_valid) && !in.abort_now;
    out.m_addr = dbg ? in.dreq_addr : in.creq_addr;
    out.m_wdata = dbg ? in.dreq_wdata : in.creq_wdata;
    out.m_we = out.m_req ? (dbg ? in.dreq_we : in.creq_we) : 0;
    const bool transfer = out.m_req && in.grant;
    out.core_grant = !dbg && in.creq_valid && (transfer || in.abort_now);
    out.dbg_done = dbg && in.dreq_valid && (transfer || in.abort_now);
    out.core_rdata = core_data_phase ? in.rdata : 0;
    out.dbg_rdata_valid = dbg_data_phase;
    out.dbg_rdata = dbg_data_phase && !dbg_aborted ? in.rdata : 0;
    out.dbg_rdata_timeout = dbg_data_phase && dbg_aborted;
    out.rec_valid = out.core_grant || out.dbg_done;
    out.rec.addr = out.m_addr;
    out.rec.timed_out = in.abort_now;
    out.rec.owner = dbg;
    out.rec.wdata = out.m_wdata;
    out.rec.we = dbg ? in.dreq_we : in.creq_we_orig;
    const uint32_t check_code = dbg ? kFaultNone : in.creq_code;
    out.rec.code = check_code != kFaultNone ? check_code : (in.abort_now ? kFaultTimeout : kFaultNone);
    out.rec.wait = in.wait_count;
    out.rec.timestamp = in.timestamp;
    return out;
  }

  void edge(const Inputs& in) {
    if (in.rst) {
      *this = ArbiterModel{};
      return;
    }
    const Outputs out = eval(in);
    const bool dbg = owner_dbg(in);
    locked = out.m_req && !in.grant;
    owner_dbg_prev = dbg;
    core_data_phase = !dbg && out.m_req && in.grant;
    dbg_data_phase = out.dbg_done;
    dbg_aborted = out.dbg_done && in.abort_now;
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_arbiter{context}) { dut_->clk = 0; }
  ~Bench() { dut_->final(); }

  const Outputs& cycle(const Inputs& in) {
    drive(in);
    dut_->m_mem_grant = !in.grant;
    dut_->eval();
    const Outputs other_grant = sample();
    dut_->m_mem_grant = in.grant;
    dut_->eval();
    actual_ = sample();
    expected_ = model_.eval(in);
    if (checking_) {
      // Reset acts at the edge: in the first reset cycle the outputs still follow the old state.
      compare(expected_, actual_, in.rst);
      // Only the grant routing and the record may follow m_mem_grant within a cycle.
      grant_probe(other_grant);
      count_coverage(in);
    }
    model_.edge(in);
    if (in.rst) checking_ = true;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
    return actual_;
  }

  // The owner's request un-granted in the cycle just run: the traffic generators hold it.
  bool core_paused() const { return expected_.core_grant == 0; }
  bool dbg_done() const { return expected_.dbg_done != 0; }
  bool port_waiting(const Inputs& in) const { return expected_.m_req && !in.grant; }

  void expect(const char* what, uint32_t expected, uint32_t actual) {
    if (expected != actual) report(what, expected, actual, " (directed)");
  }

  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long records() const { return records_; }
  long aborts_completed() const { return aborts_completed_; }
  long exceptions() const { return exceptions_; }
  long locked_cycles() const { return locked_cycles_; }
  long dbg_wins() const { return dbg_wins_; }

 private:
  void drive(const Inputs& in) {
    dut_->rst = in.rst;
    dut_->creq_valid = in.creq_valid;
    dut_->creq_addr = in.creq_addr & kAddrMask;
    dut_->creq_we = in.creq_we;
    dut_->creq_we_orig = in.creq_we_orig;
    dut_->creq_wdata = in.creq_wdata;
    dut_->creq_code = in.creq_code;
    dut_->dreq_valid = in.dreq_valid;
    dut_->dreq_addr = in.dreq_addr & kAddrMask;
    dut_->dreq_we = in.dreq_we;
    dut_->dreq_wdata = in.dreq_wdata;
    dut_->abort_now = in.abort_now;
    dut_->wait_count = in.wait_count;
    dut_->timestamp = in.timestamp;
    dut_->m_mem_rdata = in.rdata;
  }

  Outputs sample() const {
    Outputs out{};
    out.m_req = dut_->m_mem_req;
    out.m_addr = dut_->m_mem_addr;
    out.m_we = dut_->m_mem_we;
    out.m_wdata = dut_->m_mem_wdata;
    out.core_grant = dut_->core_grant;
    out.core_rdata = dut_->core_rdata;
    out.dbg_done = dut_->dbg_done;
    out.dbg_rdata_valid = dut_->dbg_rdata_valid;
    out.dbg_rdata = dut_->dbg_rdata;
    out.dbg_rdata_timeout = dut_->dbg_rdata_timeout;
    out.rec_valid = dut_->rec_valid;
    const uint32_t words[kRecWords] = {dut_->rec_data[0], dut_->rec_data[1], dut_->rec_data[2]};
    out.rec = unpack(words);
    return out;
  }

  // Compares every output; the record fields only when a record is emitted. Nothing is recorded
  // in reset, so rec_valid is low then although the core path stays live.
  void compare(const Outputs& exp, const Outputs& act, bool rst) {
    auto check = [&](const char* signal, uint32_t expected, uint32_t actual) {
      if (expected != actual) report(signal, expected, actual, "");
    };
    check("m_mem_req", exp.m_req, act.m_req);
    check("m_mem_addr", exp.m_addr, act.m_addr);
    check("m_mem_we", exp.m_we, act.m_we);
    check("m_mem_wdata", exp.m_wdata, act.m_wdata);
    check("core_grant", exp.core_grant, act.core_grant);
    check("core_rdata", exp.core_rdata, act.core_rdata);
    check("dbg_done", exp.dbg_done, act.dbg_done);
    check("dbg_rdata_valid", exp.dbg_rdata_valid, act.dbg_rdata_valid);
    check("dbg_rdata", exp.dbg_rdata, act.dbg_rdata);
    check("dbg_rdata_timeout", exp.dbg_rdata_timeout, act.dbg_rdata_timeout);
    check("rec_valid", rst ? 0 : exp.rec_valid, act.rec_valid);
    if (!rst && exp.rec_valid) {
      check("rec_data[29:0] address", exp.rec.addr, act.rec.addr);
      check("rec_data[30] timed out", exp.rec.timed_out, act.rec.timed_out);
      check("rec_data[31] owner", exp.rec.owner, act.rec.owner);
      check("rec_data[63:32] write data", exp.rec.wdata, act.rec.wdata);
      check("rec_data[67:64] enables", exp.rec.we, act.rec.we);
      check("rec_data[70:68] code", exp.rec.code, act.rec.code);
      check("rec_data[79:71] wait", exp.rec.wait, act.rec.wait);
      check("rec_data[95:80] timestamp", exp.rec.timestamp, act.rec.timestamp);
    }
  }

  void grant_probe(const Outputs& other) {
    const char* note = " (m_mem_grant toggled in-cycle)";
    auto check = [&](const char* signal, uint32_t with_grant, uint32_t without) {
      if (with_grant != without) report(signal, with_grant, without, note);
    };
    check("m_mem_req", actual_.m_req, other.m_req);
    check("m_mem_addr", actual_.m_addr, other.m_addr);
    check("m_mem_we", actual_.m_we, other.m_we);
    check("m_mem_wdata", actual_.m_wdata, other.m_wdata);
    check("core_rdata", actual_.core_rdata, other.core_rdata);
    check("dbg_rdata_valid", actual_.dbg_rdata_valid, other.dbg_rdata_valid);
    check("dbg_rdata", actual_.dbg_rdata, other.dbg_rdata);
    check("dbg_rdata_timeout", actual_.dbg_rdata_timeout, other.dbg_rdata_timeout);
  }

  void count_coverage(const Inputs& in) {
    if (in.rst) return;
    if (expected_.rec_valid) ++records_;
    if (expected_.rec_valid && in.abort_now) ++aborts_completed_;
    if (model_.locked) ++locked_cycles_;
    const bool dbg = model_.owner_dbg(in);
    if (!model_.locked && in.dreq_valid && in.creq_valid && model_.owner_dbg_prev) ++exceptions_;
    if (!model_.locked && dbg && in.creq_valid) ++dbg_wins_;
  }

  void report(const char* signal, uint32_t expected, uint32_t actual, const char* note) {
    mismatches_.report(cycle_, signal, expected, actual, note);
  }

  std::unique_ptr<Vkg_arbiter> dut_;
  ArbiterModel model_;
  Outputs actual_{};
  Outputs expected_{};
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", 30};
  long records_ = 0;
  long aborts_completed_ = 0;
  long exceptions_ = 0;
  long locked_cycles_ = 0;
  long dbg_wins_ = 0;
};

Inputs quiet() {
  Inputs in;
  in.rst = false;
  return in;
}

void set_core(Inputs& in, uint32_t addr, uint32_t we, uint32_t code = kFaultNone) {
  in.creq_valid = true;
  in.creq_addr = addr;
  in.creq_we_orig = we;
  in.creq_code = code;
  in.creq_we = code == kFaultNone ? we : 0;
  in.creq_wdata = 0xC0DE0000u ^ addr;
}

void set_dbg(Inputs& in, uint32_t addr, uint32_t we) {
  in.dreq_valid = true;
  in.dreq_addr = addr;
  in.dreq_we = we;
  in.dreq_wdata = 0xDB600000u ^ addr;
}

void reset(Bench& bench, int cycles) {
  Inputs in;
  in.rst = true;
  for (int step = 0; step < cycles; ++step) bench.cycle(in);
}

void directed(Bench& bench) {
  reset(bench, 2);

  // The specification's cycle-steal diagram: core every cycle, bring-up request in cycle 1.
  {
    Inputs in = quiet();
    in.grant = true;
    set_core(in, 0x100, 0x0);
    in.rdata = 0x11111111u;
    Outputs out = bench.cycle(in);
    bench.expect("cycle 0 m_mem_addr", 0x100, out.m_addr);
    bench.expect("cycle 0 core_grant", 1, out.core_grant);
    set_core(in, 0x101, 0xF);
    set_dbg(in, 0x200, 0x0);
    in.rdata = 0x22222222u;
    out = bench.cycle(in);
    bench.expect("cycle 1 m_mem_addr (bring-up wins)", 0x200, out.m_addr);
    bench.expect("cycle 1 m_mem_we", 0x0, out.m_we);
    bench.expect("cycle 1 core_grant (core pays one cycle)", 0, out.core_grant);
    bench.expect("cycle 1 dbg_done", 1, out.dbg_done);
    bench.expect("cycle 1 core_rdata", 0x22222222u, out.core_rdata);
    bench.expect("cycle 1 rec owner", 1, out.rec.owner);
    in.dreq_valid = false;
    in.rdata = 0x33333333u;
    out = bench.cycle(in);
    bench.expect("cycle 2 m_mem_addr (core again)", 0x101, out.m_addr);
    bench.expect("cycle 2 m_mem_we", 0xF, out.m_we);
    bench.expect("cycle 2 core_grant", 1, out.core_grant);
    bench.expect("cycle 2 core_rdata (bring-up data phase)", 0, out.core_rdata);
    bench.expect("cycle 2 dbg_rdata_valid", 1, out.dbg_rdata_valid);
    bench.expect("cycle 2 dbg_rdata", 0x33333333u, out.dbg_rdata);
    bench.expect("cycle 2 dbg_rdata_timeout", 0, out.dbg_rdata_timeout);
    set_core(in, 0x102, 0x0);
    in.rdata = 0x44444444u;
    out = bench.cycle(in);
    bench.expect("cycle 3 core_rdata (after a core write)", 0x44444444u, out.core_rdata);
    bench.expect("cycle 3 dbg_rdata outside a data phase", 0, out.dbg_rdata);
  }

  // Choice exception: the bring-up presents in consecutive cycles; the core goes between.
  {
    Inputs in = quiet();
    in.grant = true;
    set_core(in, 0x110, 0x0);
    set_dbg(in, 0x210, 0x0);
    Outputs out = bench.cycle(in);
    bench.expect("exception: first cycle bring-up", 1, out.dbg_done);
    set_dbg(in, 0x211, 0x0);
    out = bench.cycle(in);
    bench.expect("exception: core after a bring-up cycle", 1, out.core_grant);
    bench.expect("exception: m_mem_addr", 0x110, out.m_addr);
    set_core(in, 0x111, 0x0);
    out = bench.cycle(in);
    bench.expect("exception: bring-up again", 1, out.dbg_done);
    in.dreq_valid = false;
    bench.cycle(in);
  }

  // Lock: an un-granted core request keeps the port; the bring-up waits, then wins.
  {
    Inputs in = quiet();
    set_core(in, 0x120, 0xF);
    in.grant = false;
    bench.cycle(in);
    set_dbg(in, 0x220, 0x3);
    Outputs out = bench.cycle(in);
    bench.expect("lock: core keeps the port", 0x120, out.m_addr);
    bench.expect("lock: no bring-up completion", 0, out.dbg_done);
    // The core breaks its hold rule while locked: its changed request goes out.
    set_core(in, 0x121, 0x1, 1);
    out = bench.cycle(in);
    bench.expect("lock: hold break keeps the owner", 0x121, out.m_addr);
    bench.expect("lock: hold break enables", 0x0, out.m_we);
    in.grant = true;
    out = bench.cycle(in);
    bench.expect("lock: core granted", 1, out.core_grant);
    bench.expect("lock: record code of the hold break", 1, out.rec.code);
    out = bench.cycle(in);
    bench.expect("after lock: bring-up wins", 1, out.dbg_done);
    bench.expect("after lock: bring-up enables", 0x3, out.m_we);
    bench.expect("after lock: record enables", 0x3, out.rec.we);
    in.dreq_valid = false;
    bench.cycle(in);
  }

  // Lock to the bring-up: the core waits, then goes first.
  {
    Inputs in = quiet();
    set_dbg(in, 0x230, 0xF);
    in.grant = false;
    bench.cycle(in);
    set_core(in, 0x130, 0x0);
    Outputs out = bench.cycle(in);
    bench.expect("dbg lock: bring-up keeps the port", 0x230, out.m_addr);
    bench.expect("dbg lock: core not granted", 0, out.core_grant);
    in.grant = true;
    out = bench.cycle(in);
    bench.expect("dbg lock: bring-up done", 1, out.dbg_done);
    set_dbg(in, 0x231, 0x0);
    out = bench.cycle(in);
    bench.expect("dbg lock: core next", 1, out.core_grant);
    in.dreq_valid = false;
    in.creq_valid = false;
    bench.cycle(in);
  }

  // m_mem_we is zero without a request, whatever the core's enables say.
  {
    Inputs in = quiet();
    set_core(in, 0x140, 0xF);
    in.creq_valid = false;
    in.grant = true;
    Outputs out = bench.cycle(in);
    bench.expect("idle m_mem_req", 0, out.m_req);
    bench.expect("idle m_mem_we", 0, out.m_we);
    bench.expect("idle m_mem_addr shows the core", 0x140, out.m_addr);
    bench.expect("idle core_grant", 0, out.core_grant);
    bench.expect("idle rec_valid", 0, out.rec_valid);
  }

  // Core abort with the grant in the abort cycle, then the zero data phase.
  {
    Inputs in = quiet();
    set_core(in, 0x150, 0xF);
    for (uint32_t wait = 0; wait < 4; ++wait) {
      in.wait_count = wait;
      bench.cycle(in);
    }
    in.abort_now = true;
    in.wait_count = 4;
    in.grant = true;
    in.timestamp = 0xBEEF;
    in.rdata = 0x55555555u;
    Outputs out = bench.cycle(in);
    bench.expect("core abort m_mem_req", 0, out.m_req);
    bench.expect("core abort m_mem_we", 0, out.m_we);
    bench.expect("core abort core_grant", 1, out.core_grant);
    bench.expect("core abort rec_valid", 1, out.rec_valid);
    bench.expect("core abort rec timed out", 1, out.rec.timed_out);
    bench.expect("core abort rec code", kFaultTimeout, out.rec.code);
    bench.expect("core abort rec wait", 4, out.rec.wait);
    bench.expect("core abort rec enables", 0xF, out.rec.we);
    bench.expect("core abort rec timestamp", 0xBEEF, out.rec.timestamp);
    in.abort_now = false;
    in.wait_count = 0;
    set_core(in, 0x151, 0x0);
    in.rdata = 0x66666666u;
    out = bench.cycle(in);
    bench.expect("after core abort core_rdata", 0, out.core_rdata);
    bench.expect("after core abort the next request goes out", 1, out.m_req);
  }

  // Abort of a request that already has a check code keeps that code.
  {
    Inputs in = quiet();
    set_core(in, 0x160, 0x6, kFaultIllegalBe);
    in.abort_now = true;
    in.wait_count = 9;
    Outputs out = bench.cycle(in);
    bench.expect("coded abort rec code", kFaultIllegalBe, out.rec.code);
    bench.expect("coded abort rec timed out", 1, out.rec.timed_out);
    bench.expect("coded abort rec enables", 0x6, out.rec.we);
    in.abort_now = false;
    in.grant = true;
    bench.cycle(in);
  }

  // A core owner that drops its request in the abort cycle: nothing completes.
  {
    Inputs in = quiet();
    set_core(in, 0x170, 0x0);
    bench.cycle(in);
    in.creq_valid = false;
    in.abort_now = true;
    Outputs out = bench.cycle(in);
    bench.expect("dropped abort core_grant", 0, out.core_grant);
    bench.expect("dropped abort rec_valid", 0, out.rec_valid);
    in.abort_now = false;
    bench.cycle(in);
  }

  // Bring-up abort: completes, then a zero data phase flagged as timed out.
  {
    Inputs in = quiet();
    set_dbg(in, 0x240, 0xF);
    bench.cycle(in);
    in.abort_now = true;
    in.grant = true;
    in.wait_count = 1;
    Outputs out = bench.cycle(in);
    bench.expect("dbg abort m_mem_req", 0, out.m_req);
    bench.expect("dbg abort dbg_done", 1, out.dbg_done);
    bench.expect("dbg abort rec owner", 1, out.rec.owner);
    bench.expect("dbg abort rec code", kFaultTimeout, out.rec.code);
    bench.expect("dbg abort rec write data", 0xDB600000u ^ 0x240u, out.rec.wdata);
    in = quiet();
    in.rdata = 0x77777777u;
    out = bench.cycle(in);
    bench.expect("after dbg abort dbg_rdata_valid", 1, out.dbg_rdata_valid);
    bench.expect("after dbg abort dbg_rdata", 0, out.dbg_rdata);
    bench.expect("after dbg abort dbg_rdata_timeout", 1, out.dbg_rdata_timeout);
    bench.expect("after dbg abort core_rdata", 0, out.core_rdata);
  }

  // Reset in the middle of a locked bring-up access: the port comes back to the core.
  {
    Inputs in = quiet();
    set_dbg(in, 0x250, 0x0);
    bench.cycle(in);
    bench.cycle(in);
    reset(bench, 1);
    in = quiet();
    set_core(in, 0x180, 0x0);
    set_dbg(in, 0x251, 0x0);
    in.grant = true;
    Outputs out = bench.cycle(in);
    bench.expect("after reset: unlocked, bring-up wins", 1, out.dbg_done);
    in.dreq_valid = false;
    bench.cycle(in);
  }
}

// Random traffic on both masters. Aborts come from a watchdog model with a short TIMEOUT, or
// at random (random_abort) to reach every combination of abort with grant, drop and owner.
void random_traffic(Bench& bench, std::mt19937& rng, long cycles) {
  Inputs in = quiet();
  bool core_hold = false;
  bool dbg_pending = false;
  uint32_t watchdog_count = 0;
  long reset_left = 0;
  for (long step = 0; step < cycles; ++step) {
    const uint32_t phase = static_cast<uint32_t>(step / 3000) % 6;
    const uint32_t grant_percent = phase == 0 ? 100 : phase == 1 ? 60 : phase == 2 ? 20 : 75;
    const bool random_abort = phase == 4;
    const uint32_t timeout = phase == 5 ? 2 : 6;
    const uint32_t core_percent = phase == 3 ? 40 : 90;
    const uint32_t dbg_percent = phase == 0 || phase == 5 ? 60 : 20;
    if (reset_left == 0 && rng() % 2500 == 0) reset_left = 1 + rng() % 3;
    in.rst = reset_left > 0;

    // Core: holds a paused request, breaking the hold rule now and then.
    if (!core_hold || rng() % 100 < 8) {
      const bool valid = rng() % 100 < core_percent;
      const uint32_t we = rng() & 0xFu;
      const uint32_t code = rng() % 4 == 0 ? 1 + rng() % 4 : kFaultNone;
      set_core(in, rng() & kAddrMask, we, code);
      in.creq_valid = valid;
      // The arbiter forwards the sanitized enables as given, whatever the code says.
      if (rng() % 8 == 0) in.creq_we = rng() & 0xFu;
      in.creq_wdata = rng();
    }
    // Bring-up: one request held until done, sometimes back to back.
    if (!dbg_pending) {
      if (rng() % 100 < dbg_percent) {
        set_dbg(in, rng() & kAddrMask, rng() % 2 ? 0x0u : rng() & 0xFu);
        in.dreq_wdata = rng();
        dbg_pending = true;
      } else {
        in.dreq_valid = false;
        in.dreq_addr = rng() & kAddrMask;
      }
    }
    if (random_abort) {
      in.abort_now = rng() % 100 < 8;
      in.wait_count = rng() & 0x1FFu;
    } else {
      in.abort_now = watchdog_count >= timeout;
      in.wait_count = watchdog_count;
    }
    in.grant = rng() % 100 < grant_percent;
    in.rdata = rng();
    in.timestamp = rng() & 0xFFFFu;

    bench.cycle(in);

    const bool waiting = bench.port_waiting(in);
    watchdog_count = in.rst || !waiting ? 0 : std::min(watchdog_count + 1, kWaitMax);
    core_hold = !in.rst && in.creq_valid && bench.core_paused();
    if (in.rst || bench.dbg_done()) dbg_pending = false;
    if (in.rst) in.dreq_valid = false;
    if (reset_left > 0) --reset_left;
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0xa4b17e42u};

  directed(bench);
  random_traffic(bench, rng, 300000);

  long coverage_holes = 0;
  if (bench.records() < 1000 || bench.aborts_completed() < 100 || bench.exceptions() < 100 ||
      bench.locked_cycles() < 1000 || bench.dbg_wins() < 100) {
    std::fprintf(stderr,
                 "COVERAGE records %ld, aborts %ld, choice exceptions %ld, locked cycles %ld, "
                 "bring-up wins %ld\n",
                 bench.records(), bench.aborts_completed(), bench.exceptions(),
                 bench.locked_cycles(), bench.dbg_wins());
    ++coverage_holes;
  }
  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line(
      "kg_arbiter (ADDR_W %d): %ld cycles, %ld records, %ld aborts, %ld choice exceptions, %ld "
      "mismatches",
      kAddrW, bench.cycles(), bench.records(), bench.aborts_completed(), bench.exceptions(),
      bench.errors());
}
