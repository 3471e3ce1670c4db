// kg_watch unit test: each term of the watchpoint hit table alone and together, both owners,
// reads, writes and blocked writes, records with a check code or timed out, two watchpoints
// on one record, a pending hit cleared by reset, then random records and watch registers on
// fixed seeds, against an independent model written from the specification (Watchpoints,
// Internal buses, Unit interfaces). Outputs are registered: a hit shows in the next cycle.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>

#include "../tb_unit.h"
#include "Vkg_watch.h"
#include "verilated.h"

#ifndef TB_ADDR_W
#define TB_ADDR_W 30
#endif

namespace {

using namespace tb_unit;

constexpr int kAddrW = TB_ADDR_W;
constexpr uint32_t kAddrMask = (1u << kAddrW) - 1u;

struct Record {
  bool valid = false;
  uint32_t addr = 0;
  bool timed_out = false;
  uint32_t owner = 0;
  uint32_t wdata = 0;
  uint32_t we = 0;
  uint32_t code = 0;
  uint32_t wait = 0;
  uint32_t timestamp = 0;

  void words(uint32_t out[kRecWords]) const {
    out[0] = (addr & kAddrMask) | (timed_out ? 1u << kRecTimedOutBit : 0u) |
             (owner << kRecOwnerBit);
    out[1] = wdata;
    out[2] = (we & 0xFu) | ((code & 7u) << (kRecCodeLsb - 64)) |
             ((wait & kWaitMax) << (kRecWaitLsb - 64)) | ((timestamp & 0xFFFFu) << (kRecTsLsb - 64));
  }
};

struct Watchpoint {
  uint32_t ctrl = 0;
  uint32_t addr = 0;
  uint32_t amask = 0;
  uint32_t data = 0;
  uint32_t dmask = 0;

  // The hit table, term by term.
  bool hits(const Record& rec) const {
    if (!rec.valid) return false;
    const bool enabled = (ctrl & kWatchEnable) != 0;
    const bool kind = rec.we == 0 ? (ctrl & kWatchReads) != 0 : (ctrl & kWatchWrites) != 0;
    const bool owner = rec.owner == kOwnerDbg ? (ctrl & kWatchDbg) != 0 : (ctrl & kWatchCore) != 0;
    const bool address = ((rec.addr ^ addr) & amask & kAddrMask) == 0;
    const bool data_ok = dmask == 0 || (rec.we != 0 && ((rec.wdata ^ data) & dmask) == 0);
    return enabled && kind && owner && address && data_ok;
  }
};

struct WatchModel {
  uint32_t hit = 0;
  uint64_t fev = 0;

  void edge(bool rst, const Record& rec, const Watchpoint points[2]) {
    hit = 0;
    fev = 0;
    if (rst) return;
    for (int n = 0; n < 2; ++n) {
      if (points[n].hits(rec)) hit |= 1u << n;
    }
    if (hit != 0) {
      fev = (uint64_t{1} << kFevValidBit) | (uint64_t{kFaultWatch} << kFevCodeLsb) |
            (uint64_t{rec.owner} << kFevOwnerBit) |
            (uint64_t{rec.addr & kAddrMask} << kFevAddrLsb) | (rec.we & 0xFu);
    }
  }
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_watch{context}) { dut_->clk = 0; }
  ~Bench() { dut_->final(); }

  Watchpoint points[2];

  // One cycle: drive, probe that the outputs ignore this cycle's inputs, compare, edge.
  void cycle(bool rst, const Record& rec) {
    dut_->rst = rst;
    drive_record(rec, true);
    drive_points(true);
    dut_->eval();
    const uint32_t probe_hit = dut_->watch_hit;
    const uint64_t probe_fev = dut_->fev_w;
    drive_record(rec, false);
    drive_points(false);
    dut_->eval();
    last_hit_ = dut_->watch_hit;
    last_fev_ = dut_->fev_w;
    if (checking_) {
      mismatches_.check(cycle_, "watch_hit", model_.hit, dut_->watch_hit);
      mismatches_.check(cycle_, "fev_w", model_.fev, dut_->fev_w);
      mismatches_.check(cycle_, "watch_hit", dut_->watch_hit, probe_hit, " (inputs toggled)");
      mismatches_.check(cycle_, "fev_w", dut_->fev_w, probe_fev, " (inputs toggled)");
      if (model_.hit != 0) ++hits_;
      if (model_.hit == 3) ++double_hits_;
    }
    if (checking_ && !rst && rec.valid) {
      for (int n = 0; n < 2; ++n) {
        if (points[n].hits(rec) && rec.code != kFaultNone) ++hits_with_code_;
        if (points[n].hits(rec) && rec.owner == kOwnerDbg) ++dbg_hits_;
        if (!points[n].hits(rec) && (points[n].ctrl & kWatchEnable)) ++misses_;
      }
    }
    model_.edge(rst, rec, points);
    if (rst) checking_ = true;
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle_;
  }

  // The outputs the cycle after a record: a directed check independent of the model.
  void expect_next(const char* what, const Record& rec, uint32_t hit_expected) {
    cycle(false, rec);
    cycle(false, Record{});
    if (last_hit_ != hit_expected) {
      mismatches_.report(cycle_, what, hit_expected, last_hit_, " (directed)");
    }
    const uint32_t valid = static_cast<uint32_t>((last_fev_ >> kFevValidBit) & 1u);
    if (valid != (hit_expected != 0 ? 1u : 0u)) {
      mismatches_.report(cycle_, what, hit_expected != 0, valid, " (directed fev_w valid)");
    }
  }

  long errors() const { return mismatches_.count(); }
  long cycles() const { return cycle_; }
  long hits() const { return hits_; }
  long double_hits() const { return double_hits_; }
  long hits_with_code() const { return hits_with_code_; }
  long dbg_hits() const { return dbg_hits_; }
  long misses() const { return misses_; }

 private:
  // Probe values: the complement of every input, so a combinational path would show.
  void drive_record(const Record& rec, bool probe) {
    uint32_t words[kRecWords];
    rec.words(words);
    dut_->rec_valid = probe ? !rec.valid : rec.valid;
    for (int word = 0; word < kRecWords; ++word) {
      dut_->rec_data[word] = probe ? ~words[word] : words[word];
    }
  }

  void drive_points(bool probe) {
    uint32_t ctrl = 0;
    uint64_t addr = 0, amask = 0, data = 0, dmask = 0;
    for (int n = 0; n < 2; ++n) {
      ctrl |= (points[n].ctrl & kWatchCtrlBits) << (5 * n);
      addr |= uint64_t{points[n].addr & kAddrMask} << (kAddrW * n);
      amask |= uint64_t{points[n].amask & kAddrMask} << (kAddrW * n);
      data |= uint64_t{points[n].data} << (32 * n);
      dmask |= uint64_t{points[n].dmask} << (32 * n);
    }
    const uint64_t both_addr = (kAddrW * 2 >= 64) ? ~uint64_t{0} : (uint64_t{1} << (2 * kAddrW)) - 1;
    dut_->watch_ctrl = probe ? (~ctrl & 0x3FFu) : ctrl;
    dut_->watch_addr = probe ? (~addr & both_addr) : addr;
    dut_->watch_amask = probe ? (~amask & both_addr) : amask;
    dut_->watch_data = probe ? ~data : data;
    dut_->watch_dmask = probe ? ~dmask : dmask;
  }

  std::unique_ptr<Vkg_watch> dut_;
  WatchModel model_;
  bool checking_ = false;
  long cycle_ = 0;
  MismatchLog mismatches_{"cycle", 20};
  uint32_t last_hit_ = 0;
  uint64_t last_fev_ = 0;
  long hits_ = 0;
  long double_hits_ = 0;
  long hits_with_code_ = 0;
  long dbg_hits_ = 0;
  long misses_ = 0;
};

Record make_record(uint32_t addr, uint32_t we, uint32_t owner, uint32_t wdata) {
  Record rec;
  rec.valid = true;
  rec.addr = addr & kAddrMask;
  rec.we = we;
  rec.owner = owner;
  rec.wdata = wdata;
  rec.wait = 3;
  rec.timestamp = 0x1234;
  return rec;
}

constexpr uint32_t kAllKinds = kWatchEnable | kWatchReads | kWatchWrites | kWatchCore | kWatchDbg;

void directed(Bench& bench) {
  bench.cycle(true, Record{});
  bench.cycle(true, Record{});
  const uint32_t addr = 0x123u & kAddrMask;
  const uint32_t data = 0xCAFE0001u;
  const Record core_write = make_record(addr, 0xF, 0, data);
  const Record core_read = make_record(addr, 0x0, 0, data);
  const Record dbg_write = make_record(addr, 0x3, kOwnerDbg, data);
  const Record dbg_read = make_record(addr, 0x0, kOwnerDbg, data);

  for (int n = 0; n < 2; ++n) {
    Watchpoint& point = bench.points[n];
    bench.points[0] = Watchpoint{};
    bench.points[1] = Watchpoint{};
    // Everything on, masks zero: every record hits.
    point.ctrl = kAllKinds;
    const uint32_t bit = 1u << n;
    bench.expect_next("hit, all terms on", core_write, bit);
    bench.expect_next("hit, all terms on", dbg_read, bit);
    // Enable alone off.
    point.ctrl = kAllKinds & ~kWatchEnable;
    bench.expect_next("hit, disabled", core_write, 0);
    // Kind: reads only, writes only.
    point.ctrl = kAllKinds & ~kWatchWrites;
    bench.expect_next("hit, reads only, a read", core_read, bit);
    bench.expect_next("hit, reads only, a write", core_write, 0);
    point.ctrl = kAllKinds & ~kWatchReads;
    bench.expect_next("hit, writes only, a write", dbg_write, bit);
    bench.expect_next("hit, writes only, a read", dbg_read, 0);
    // A write blocked to a read (a check code, enables as requested) is still a write.
    Record blocked = core_write;
    blocked.code = kFaultProtected;
    bench.expect_next("hit, writes only, a blocked write", blocked, bit);
    // Owner: core only, bring-up only.
    point.ctrl = kAllKinds & ~kWatchDbg;
    bench.expect_next("hit, core only, a core record", core_read, bit);
    bench.expect_next("hit, core only, a bring-up record", dbg_read, 0);
    point.ctrl = kAllKinds & ~kWatchCore;
    bench.expect_next("hit, bring-up only, a bring-up record", dbg_write, bit);
    bench.expect_next("hit, bring-up only, a core record", core_write, 0);
    // Address: exact, masked bits ignored, one compared bit different.
    point.ctrl = kAllKinds;
    point.addr = addr;
    point.amask = kAddrMask;
    bench.expect_next("hit, exact address", core_write, bit);
    bench.expect_next("hit, address low bit differs", make_record(addr ^ 1u, 0xF, 0, data), 0);
    bench.expect_next("hit, address top bit differs",
                      make_record(addr ^ (1u << (kAddrW - 1)), 0xF, 0, data), 0);
    point.amask = kAddrMask & ~0xFu;
    bench.expect_next("hit, address differs in masked bits", make_record(addr ^ 0xAu, 0x0, 0, data),
                      bit);
    point.amask = 0;
    point.addr = ~addr & kAddrMask;
    bench.expect_next("hit, address mask zero", core_read, bit);
    // Data: compared on writes only; a read never passes a non-zero data mask.
    point.addr = 0;
    point.data = data;
    point.dmask = 0xFFFFFFFFu;
    bench.expect_next("hit, data equal", core_write, bit);
    bench.expect_next("hit, data differs", make_record(addr, 0xF, 0, data ^ 0x80000000u), 0);
    bench.expect_next("hit, data mask on a read", core_read, 0);
    point.dmask = 0x0000FFFFu;
    bench.expect_next("hit, data differs in masked bits", make_record(addr, 0x1, 0, data ^ 0xFF0000u),
                      bit);
    point.dmask = 0;
    point.data = ~data;
    bench.expect_next("hit, data mask zero on a read", core_read, bit);
    // Timed-out records and records with a check code are watched too.
    Record aborted = dbg_read;
    aborted.timed_out = true;
    aborted.code = kFaultTimeout;
    bench.expect_next("hit, timed-out record", aborted, bit);
    // No record, no hit.
    Record none = core_write;
    none.valid = false;
    bench.expect_next("hit without rec_valid", none, 0);
  }
  // Both watchpoints on one record: both flags, one event.
  bench.points[0] = Watchpoint{kAllKinds, 0, 0, 0, 0};
  bench.points[1] = Watchpoint{kAllKinds & ~kWatchDbg, addr, kAddrMask, 0, 0};
  bench.expect_next("hit by both", core_write, 3);
  bench.expect_next("hit by one of two", dbg_write, 1);
  // Back-to-back records: each hit in the cycle after its own record.
  bench.cycle(false, core_write);
  bench.cycle(false, dbg_write);
  bench.cycle(false, core_read);
  bench.cycle(false, Record{});
  // A watch register write takes effect from the next cycle: the record of the write's cycle
  // sees the old registers. Modelled as the registers driven in the record's own cycle.
  bench.points[0].ctrl = 0;
  bench.points[1].ctrl = 0;
  bench.cycle(false, core_write);
  bench.points[0].ctrl = kAllKinds;
  bench.cycle(false, core_write);
  bench.cycle(false, Record{});
  // A reset clears a pending hit: the record of a reset cycle makes none.
  bench.cycle(true, core_write);
  bench.cycle(false, Record{});
  bench.cycle(false, core_write);
  bench.cycle(true, Record{});
  bench.cycle(false, Record{});
}

void random_traffic(Bench& bench, std::mt19937& rng, long cycles) {
  const uint32_t hot_addr = 0x2A5u & kAddrMask;
  for (long step = 0; step < cycles; ++step) {
    if (rng() % 200 == 0) {
      const int n = static_cast<int>(rng() % 2);
      Watchpoint& point = bench.points[n];
      point.ctrl = rng() % 4 == 0 ? kAllKinds : rng() & kWatchCtrlBits;
      point.ctrl |= rng() % 3 != 0 ? kWatchEnable : 0u;
      point.addr = rng() % 2 ? hot_addr : rng() & kAddrMask;
      const uint32_t mask_kind = rng() % 4;
      point.amask = mask_kind == 0 ? 0u : mask_kind == 1 ? kAddrMask : rng() & kAddrMask & ~0xFFu;
      point.data = rng() % 2 ? 0x5A5A0000u : rng();
      const uint32_t dmask_kind = rng() % 4;
      point.dmask = dmask_kind < 2 ? 0u : dmask_kind == 2 ? 0xFFFF0000u : rng();
    }
    Record rec;
    rec.valid = rng() % 100 < 70;
    rec.addr = rng() % 2 ? (hot_addr ^ (rng() & 0xFFu)) : rng() & kAddrMask;
    rec.owner = rng() % 3 == 0 ? kOwnerDbg : 0;
    rec.we = rng() % 2 ? 0u : rng() & 0xFu;
    rec.wdata = rng() % 2 ? 0x5A5A0000u | (rng() & 0xFFFFu) : rng();
    rec.code = rng() % 4 == 0 ? rng() % 6 : 0;
    rec.timed_out = rng() % 20 == 0;
    rec.wait = rng() & kWaitMax;
    rec.timestamp = rng();
    bench.cycle(rng() % 3000 == 0, rec);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x3a7c4e11u + kAddrW};

  directed(bench);
  random_traffic(bench, rng, 200000);

  long coverage_holes = 0;
  if (bench.hits() < 1000 || bench.double_hits() < 10 || bench.hits_with_code() < 100 ||
      bench.dbg_hits() < 100 || bench.misses() < 1000) {
    std::fprintf(stderr,
                 "COVERAGE hits %ld, double hits %ld, hits with a code %ld, bring-up hits %ld, "
                 "misses %ld\n",
                 bench.hits(), bench.double_hits(), bench.hits_with_code(), bench.dbg_hits(),
                 bench.misses());
    ++coverage_holes;
  }
  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line(
      "kg_watch (ADDR_W %d): %ld cycles, %ld hit cycles (%ld by both), %ld hits on records with "
      "a code, %ld mismatches",
      kAddrW, bench.cycles(), bench.hits(), bench.double_hits(), bench.hits_with_code(),
      bench.errors());
}
