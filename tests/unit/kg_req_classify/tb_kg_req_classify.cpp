// kg_req_classify unit test: every enable pattern against every address class, protection
// state and RAM word index around PROTECT_TOP, then random requests, each compared with an
// independent model written from the specification (Request checks, Unit interfaces).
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

struct Expected {
  uint32_t in_ram;
  uint32_t in_regs;
  uint32_t code;
  uint32_t we_safe;
};

Expected classify_model(uint32_t addr, uint32_t we, bool armed) {
  const uint32_t window = (addr >> kWindowLsb) & 0x7u;
  const uint32_t alias_field = (addr >> kRamWordsW) & ((1u << (kWindowLsb - kRamWordsW)) - 1u);
  const uint32_t word_index = addr & kWordMask;
  const bool in_ram = window == kWindowRam;
  const bool alias = in_ram && alias_field != 0;
  const bool protected_hit = in_ram && we != 0 && armed && word_index < kProtectTop;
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
  return exp;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkg_req_classify{context}) {}
  ~Bench() { dut_->final(); }

  void apply(uint32_t addr, uint32_t we, bool armed) {
    dut_->addr = addr & kAddrMask;
    dut_->we = we;
    dut_->protect_armed = armed;
    dut_->eval();
    const Expected exp = classify_model(addr & kAddrMask, we, armed);
    check("in_ram", exp.in_ram, dut_->in_ram, addr, we, armed);
    check("in_regs", exp.in_regs, dut_->in_regs, addr, we, armed);
    check("code", exp.code, dut_->code, addr, we, armed);
    check("we_safe", exp.we_safe, dut_->we_safe, addr, we, armed);
    ++code_seen_[exp.code & 7u];
    ++vectors_;
  }

  long errors() const { return mismatches_.count(); }
  long vectors() const { return vectors_; }
  long code_seen(uint32_t code) const { return code_seen_[code]; }

 private:
  void check(const char* signal, uint32_t expected, uint32_t actual, uint32_t addr, uint32_t we,
             bool armed) {
    if (expected == actual) return;
    char context[64];
    std::snprintf(context, sizeof context, " (addr 0x%08x we 0x%x protect_armed %d)",
                  addr & kAddrMask, we, armed ? 1 : 0);
    mismatches_.report(vectors_, signal, expected, actual, context);
  }

  std::unique_ptr<Vkg_req_classify> dut_;
  MismatchLog mismatches_{"vector", 20};
  long vectors_ = 0;
  long code_seen_[8] = {};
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
  const long directed = bench.vectors();

  // Random requests, biased towards the RAM window so alias and protection show up.
  for (int step = 0; step < 200000; ++step) {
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
      "vectors, %ld mismatches",
      kAddrW, TB_RAM_BYTES_LOG2, kProtectTop, directed, bench.vectors() - directed, bench.errors());
}
