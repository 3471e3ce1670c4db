// Random legal MIPS-I instruction streams for the lockstep harness, on a fixed seed: the
// instruction-set model's subset, aligned accesses to a data area, forward branches with an ALU
// delay slot, a nop after every load, one backward branch that loops the body forever, and
// optionally interrupts enabled with a small handler at the vector.
#pragma once
#include <cstdint>
#include <map>

namespace kl_tb {

struct Program {
    std::map<uint32_t, uint32_t> words;   // byte address -> encoding, code and initial data
    uint32_t entry = 0;
};

constexpr uint32_t kProgramBase = 0x400;
constexpr uint32_t kDataBase = 0x2000;   // data area, 1 KB, addressed through $s0
constexpr uint32_t kDataBytes = 0x400;

constexpr uint32_t kInterruptVector = 0x3C;

Program random_program(uint64_t seed, int body_instructions, bool interrupts);

}  // namespace kl_tb
