// kg_req_classify unit test: every enable pattern against every address class, protection
// state and RAM word index around PROTECT_TOP and around the bounds of the write-protect
// windows (empty, full-RAM, overlapping, with PROTECT_TOP), then random requests and random
// windows, each compared with an independent model written from the specification (Request
// checks, Write-protect windows, Unit interfaces).
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "../tb_unit.h"
#include "Vkg_req_classify.h"
#include "verilated.h"

// The make fragment passes the parameters of a variant build to both Verilator and this file.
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
constexpr int kBoundW = kRamWordsW + 1;  // WBW: a window bound reaches 2**RAM_WORDS_W
constexpr uint32_t kBoundMask = (1u << kBoundW) - 1u;

struct Expected {
  uint32_t in_ram;
  uint32_t in_regs;
  uint32_t code;
  uint32_t we_safe;
  uint32_t check_ok;
};

Expected classify_model(uint32_t addr, uint32_t we, bool armed, const Windows& windows) {
  const uint32_t window = (addr >> kWindowLsb) & 0x7u;
  const uint32_t alias_field = (addr >> kRamWordsW) & ((1u << (kWindowLsb - kRamWordsW)) - 1u);
  const uint32_t word_index = addr & kWordMask;
  const bool in_ram = window == kWindowRam;
  const bool alias = in_ram && alias_field != 0;
  const bool protected_hit = (in_ram && we != 0 && armed && word_index < kProtectTop) ||
                             windows.hit(in_ram, we, word_index);
  Expected exp{};
  exp.in_ram = in_ram;
  exp.in_regs = window == kWindowRegs;
  if (!legal_enables(we)) {
    exp.code = kFaultIllegalBe;
  } else if (alias) {
    exp.code = kFaultAlias;
  } else if (protected_hit) {
    exp.code = kFaultProtected;
  } else {
    exp.code = kFaultNone;
  }
  exp.we_safe = exp.code == kFaultNone ? we : 0;
  exp.check_ok = exp.code == kFaultNone;
  return exp;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_req_classify{context}) {}
  ~Bench() { dut_->final(); }

  void set_windows(const Windows& windows) {
    windows_ = windows;
    dut_->win_enable = windows.enable & 3u;
    dut_->win_base = Windows::pack(windows.base, kBoundW);
    dut_->win_limit = Windows::pack(windows.limit, kBoundW);
  }

  void apply(uint32_t addr, uint32_t we, bool armed) {
    dut_->addr = addr & kAddrMask;
    dut_->we = we;
    dut_->protect_armed = armed;
    dut_->eval();
    const Expected exp = classify_model(addr & kAddrMask, we, armed, windows_);
    check("in_ram", exp.in_ram, dut_->in_ram, addr, we, armed);
    check("in_regs", exp.in_regs, dut_->in_regs, addr, we, armed);
    check("code", exp.code, dut_->code, addr, we, armed);
    check("we_safe", exp.we_safe, dut_->we_safe, addr, we, armed);
    check("check_ok", exp.check_ok, dut_->check_ok, addr, we, armed);
    ++code_seen_[exp.code & 7u];
    const uint32_t word_index = addr & kWordMask;
    const bool in_ram = ((addr >> kWindowLsb) & 7u) == kWindowRam;
    const bool region_hit = in_ram && we != 0 && armed && word_index < kProtectTop;
    if (exp.code == kFaultProtected && !region_hit) ++window_blocks_;
    if (windows_.enable != 0 && in_ram && we == 0 && windows_.hit(in_ram, 0xF, word_index)) {
      ++window_reads_;
    }
    ++vectors_;
  }

  long errors() const { return mismatches_.count(); }
  long vectors() const { return vectors_; }
  long code_seen(uint32_t code) const { return code_seen_[code]; }
  long window_blocks() const { return window_blocks_; }
  long window_reads() const { return window_reads_; }

 private:
  void check(const char* signal, uint32_t expected, uint32_t actual, uint32_t addr, uint32_t we,
             bool armed) {
    if (expected == actual) return;
    char context[160];
    std::snprintf(context, sizeof context,
                  " (addr 0x%08x we 0x%x protect_armed %d windows en %u [0x%x,0x%x) [0x%x,0x%x))",
                  addr & kAddrMask, we, armed ? 1 : 0, windows_.enable, windows_.base[0],
                  windows_.limit[0], windows_.base[1], windows_.limit[1]);
    mismatches_.report(vectors_, signal, expected, actual, context);
  }

  std::unique_ptr<Vkg_req_classify> dut_;
  MismatchLog mismatches_{"vector", 20};
  Windows windows_;
  long vectors_ = 0;
  long code_seen_[8] = {};
  long window_blocks_ = 0;
  long window_reads_ = 0;
};

// RAM word indices around PROTECT_TOP and at the ends of the RAM, those that exist.
std::vector<uint32_t> word_indices(std::mt19937& rng) {
  std::vector<uint32_t> indices = {0u, kWordMask, 1u};
  const uint64_t around[] = {static_cast<uint64_t>(kProtectTop) - 1u, kProtectTop,
                             static_cast<uint64_t>(kProtectTop) + 1u};
  for (uint64_t index : around) {
    if (index <= kWordMask) indices.push_back(static_cast<uint32_t>(index));
  }
  for (int pick = 0; pick < 3; ++pick) indices.push_back(rng() & kWordMask);
  return indices;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Bench bench{context.get()};
  std::mt19937 rng{0x6b67c1a5u};

  // Address classes: plain RAM, RAM aliased by each single alias bit and by all of them,
  // the register window and every other window, each at the chosen word indices.
  const int alias_bits = kWindowLsb - kRamWordsW;
  const uint32_t alias_all = ((1u << alias_bits) - 1u) << kRamWordsW;
  for (uint32_t word_index : word_indices(rng)) {
    std::vector<uint32_t> addresses;
    addresses.push_back(word_index);
    for (int bit = 0; bit < alias_bits; ++bit) {
      addresses.push_back((1u << (kRamWordsW + bit)) | word_index);
    }
    addresses.push_back(alias_all | word_index);
    for (uint32_t window = 1; window < 8; ++window) {
      addresses.push_back((window << kWindowLsb) | word_index);
      addresses.push_back((window << kWindowLsb) | (rng() & alias_all) | word_index);
    }
    for (uint32_t addr : addresses) {
      for (uint32_t we = 0; we < 16; ++we) {
        bench.apply(addr, we, false);
        bench.apply(addr, we, true);
      }
    }
  }

  // Write-protect windows: each window alone and both together, every enable pattern at the
  // RAM word indices inside, at and outside each bound, in the RAM window, aliased and in
  // other windows; empty windows (limit equal to and below base), the full RAM (limit
  // 2**RAM_WORDS_W), a window over the PROTECT_TOP region, and each window disabled.
  const uint32_t ram_words = kWordMask + 1u;
  const uint32_t low = ram_words / 4;
  const uint32_t high = ram_words / 2 + 1;
  struct WindowCase {
    uint32_t enable, base0, limit0, base1, limit1;
  };
  const WindowCase window_cases[] = {
      {1, low, high, 0, 0},
      {2, 0, 0, low, high},
      {3, low, high, high - 1, ram_words},
      {1, 0, ram_words, 0, 0},
      {2, 0, 0, 0, ram_words},
      {3, high, high, high, low},
      {1, 0, 1, 0, 0},
      {2, 0, 0, kWordMask, ram_words},
      {3, 0, kProtectTop == 0 ? 2 : kProtectTop, kProtectTop, kProtectTop + 1},
      {0, low, high, 0, ram_words},
  };
  for (const WindowCase& wc : window_cases) {
    Windows windows;
    windows.enable = wc.enable;
    windows.base[0] = wc.base0 & kBoundMask;
    windows.limit[0] = wc.limit0 & kBoundMask;
    windows.base[1] = wc.base1 & kBoundMask;
    windows.limit[1] = wc.limit1 & kBoundMask;
    bench.set_windows(windows);
    std::vector<uint32_t> indices = {0u, kWordMask};
    for (uint32_t bound : {wc.base0, wc.limit0, wc.base1, wc.limit1, kProtectTop}) {
      for (int delta = -1; delta <= 1; ++delta) {
        const int64_t index = static_cast<int64_t>(bound) + delta;
        if (index >= 0 && index <= kWordMask) indices.push_back(static_cast<uint32_t>(index));
      }
    }
    for (uint32_t word_index : indices) {
      const uint32_t addresses[] = {word_index, (1u << kRamWordsW) | word_index,
                                    (kWindowRegs << kWindowLsb) | word_index,
                                    (1u << kWindowLsb) | word_index};
      for (uint32_t addr : addresses) {
        for (uint32_t we = 0; we < 16; ++we) {
          bench.apply(addr, we, false);
          bench.apply(addr, we, true);
        }
      }
    }
  }
  bench.set_windows(Windows{});
  const long directed = bench.vectors();

  // Random requests, biased towards the RAM window so alias and protection show up; the
  // windows change every 500 vectors (random bounds, sometimes empty or the full RAM).
  for (int step = 0; step < 200000; ++step) {
    if (step % 500 == 0) {
      Windows windows;
      windows.enable = rng() % 4;
      for (int n = 0; n < kWindowCount; ++n) {
        windows.base[n] = rng() % (ram_words + 1);
        windows.limit[n] = rng() % 4 == 0 ? ram_words : rng() % (ram_words + 1);
      }
      bench.set_windows(windows);
    }
    uint32_t addr = rng() & kAddrMask;
    const uint32_t shape = rng() % 4;
    if (shape == 0) addr &= kWordMask;
    if (shape == 1) addr &= ~(7u << kWindowLsb);
    bench.apply(addr, rng() & 0xFu, (rng() & 1u) != 0);
  }

  // A test that never saw a code cannot claim to check it.
  long coverage_holes = 0;
  const uint32_t required[] = {kFaultNone, kFaultIllegalBe, kFaultAlias};
  for (uint32_t code : required) {
    if (bench.code_seen(code) == 0) {
      std::fprintf(stderr, "COVERAGE code %u never expected\n", code);
      ++coverage_holes;
    }
  }
  if (bench.window_blocks() == 0 || bench.window_reads() == 0) {
    std::fprintf(stderr, "COVERAGE window writes blocked %ld, window reads %ld\n",
                 bench.window_blocks(), bench.window_reads());
    ++coverage_holes;
  }
  if (kProtectTop != 0 && bench.code_seen(kFaultProtected) == 0) {
    std::fprintf(stderr, "COVERAGE code PROTECTED never expected\n");
    ++coverage_holes;
  }

  Verdict verdict;
  verdict.require(bench.errors() == 0, "mismatches");
  verdict.require(coverage_holes == 0, "coverage holes");
  verdict.require(!context->gotError(), "simulation error");
  return verdict.finish_line(
      "kg_req_classify (ADDR_W %d, RAM_BYTES_LOG2 %d, PROTECT_TOP %u): %ld directed + %ld random "
      "vectors, %ld window writes blocked, %ld mismatches",
      kAddrW, TB_RAM_BYTES_LOG2, kProtectTop, directed, bench.vectors() - directed,
      bench.window_blocks(), bench.errors());
}
