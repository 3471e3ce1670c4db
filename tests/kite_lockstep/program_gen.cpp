// Random program generator: encodings typed from the MIPS-I formats (R: op rs rt rd shamt
// funct; I: op rs rt immediate), only the instructions the instruction-set model executes.
#include "program_gen.h"

#include <random>
#include <vector>

namespace kl_tb {

namespace {

constexpr int kBaseReg = 16;   // $s0, the data pointer; never a destination
constexpr int kFirstReg = 1;
constexpr int kLastReg = 15;

uint32_t r_type(uint32_t funct, int rs, int rt, int rd, uint32_t shamt) {
    return (uint32_t(rs) << 21) | (uint32_t(rt) << 16) | (uint32_t(rd) << 11) | (shamt << 6) | funct;
}

uint32_t i_type(uint32_t opcode, int rs, int rt, uint32_t imm) {
    return (opcode << 26) | (uint32_t(rs) << 21) | (uint32_t(rt) << 16) | (imm & 0xFFFF);
}

// Coprocessor 0 moves (rs 0: mfc0, rs 4: mtc0) and jr.
constexpr int kCp0Status = 12;
constexpr int kCp0Epc = 14;
constexpr int kCountReg = 24;   // interrupt count, handler only
constexpr int kK0 = 26;
constexpr int kK1 = 27;
uint32_t mfc0(int rt, int rd) { return (0x10u << 26) | (uint32_t(rt) << 16) | (uint32_t(rd) << 11); }
uint32_t mtc0(int rt, int rd) { return (0x10u << 26) | (4u << 21) | (uint32_t(rt) << 16) | (uint32_t(rd) << 11); }
uint32_t jr(int rs) { return (uint32_t(rs) << 21) | 0x08; }

class Generator {
public:
    explicit Generator(uint64_t seed) : engine_(seed) {}
    uint32_t below(uint32_t bound) { return uint32_t(engine_() % bound); }
    int reg() { return kFirstReg + int(below(kLastReg - kFirstReg + 1)); }
    int src() { return below(8) == 0 ? 0 : reg(); }

    uint32_t alu() {
        switch (below(9)) {
        case 0: return r_type(0x21, src(), src(), reg(), 0);         // addu
        case 1: return r_type(0x23, src(), src(), reg(), 0);         // subu
        case 2: return r_type(0x25, src(), src(), reg(), 0);         // or
        case 3: return r_type(0x2b, src(), src(), reg(), 0);         // sltu
        case 4: return r_type(0x02, 0, src(), reg(), below(32));     // srl
        case 5: return r_type(0x00, 0, src(), reg(), below(32));     // sll
        case 6: return i_type(0x09, src(), reg(), below(0x10000));   // addiu
        case 7: return i_type(0x0d, src(), reg(), below(0x10000));   // ori
        default: return i_type(0x0f, 0, reg(), below(0x10000));      // lui
        }
    }

    // Aligned offset of a size-byte access inside the data area.
    uint32_t offset(uint32_t size) { return below(kDataBytes / size) * size; }

    uint32_t load() {
        static const uint32_t opcodes[5] = {0x20, 0x21, 0x23, 0x24, 0x25};   // lb lh lw lbu lhu
        static const uint32_t sizes[5] = {1, 2, 4, 1, 2};
        const uint32_t pick = below(5);
        return i_type(opcodes[pick], kBaseReg, reg(), offset(sizes[pick]));
    }

    uint32_t store() {
        static const uint32_t opcodes[3] = {0x28, 0x29, 0x2b};   // sb sh sw
        static const uint32_t sizes[3] = {1, 2, 4};
        const uint32_t pick = below(3);
        return i_type(opcodes[pick], kBaseReg, src(), offset(sizes[pick]));
    }

private:
    std::mt19937_64 engine_;
};

}  // namespace

Program random_program(uint64_t seed, int body_instructions, bool interrupts) {
    Generator gen(seed);
    std::vector<uint32_t> code;
    // Prologue: the data pointer, then every working register from random values.
    code.push_back(i_type(0x0f, 0, kBaseReg, kDataBase >> 16));           // lui $s0
    code.push_back(i_type(0x0d, kBaseReg, kBaseReg, kDataBase & 0xFFFF));  // ori $s0
    for (int reg = kFirstReg; reg <= kLastReg; ++reg) {
        code.push_back(i_type(0x0f, 0, reg, gen.below(0x10000)));
        code.push_back(i_type(0x0d, reg, reg, gen.below(0x10000)));
    }
    if (interrupts) {
        code.push_back(i_type(0x0d, 0, kK1, 1));   // ori $k1, $zero, 1
        code.push_back(mtc0(kK1, kCp0Status));     // interrupts on
    }
    const size_t body_start = code.size();
    while (int(code.size() - body_start) < body_instructions) {
        const uint32_t kind = gen.below(16);
        if (kind < 6) {
            code.push_back(gen.alu());
        } else if (kind < 9) {
            code.push_back(gen.load());
            code.push_back(0);   // nop: the load delay slot never uses the loaded register
        } else if (kind < 13) {
            code.push_back(gen.store());
        } else {
            // Forward branch over 1..4 instructions after its ALU delay slot.
            const uint32_t skip = 1 + gen.below(4);
            const uint32_t opcode = gen.below(2) ? 0x04 : 0x05;   // beq, bne
            code.push_back(i_type(opcode, gen.src(), gen.src(), skip));
            code.push_back(gen.alu());
            for (uint32_t i = 0; i < skip; ++i) code.push_back(gen.alu());
        }
    }
    // Loop back to the body start: beq $zero, $zero with a nop in the delay slot.
    const int32_t back = int32_t(body_start) - int32_t(code.size() + 1);
    code.push_back(i_type(0x04, 0, 0, uint32_t(back)));
    code.push_back(0);

    Program program;
    program.entry = kProgramBase;
    for (size_t i = 0; i < code.size(); ++i) program.words[kProgramBase + 4 * uint32_t(i)] = code[i];
    if (interrupts) {
        // Handler: count the interrupt, store the count (a write the compare sees), and return
        // to EPC with interrupts on again in the delay slot of jr.
        const uint32_t handler[6] = {
            mfc0(kK0, kCp0Epc),
            i_type(0x09, kCountReg, kCountReg, 1),            // addiu $t8, $t8, 1
            i_type(0x2b, kBaseReg, kCountReg, kDataBytes - 4),  // sw $t8, last word($s0)
            i_type(0x0d, 0, kK1, 1),
            jr(kK0),
            mtc0(kK1, kCp0Status),
        };
        for (uint32_t i = 0; i < 6; ++i) program.words[kInterruptVector + 4 * i] = handler[i];
    }
    for (uint32_t addr = kDataBase; addr < kDataBase + kDataBytes; addr += 4) {
        program.words[addr] = uint32_t(gen.below(0xFFFFFFFFu)) ^ (gen.below(2) << 31);
    }
    return program;
}

}  // namespace kl_tb
