// Unit test of kl_delay_line as a Verilator top, against the rule of *kite-lockstep lockstep
// comparator: specification*, section "Delay lines": dout is din of DEPTH cycles earlier, or the
// reset value where that cycle was before the last edge with rst high; a wire at DEPTH 0.
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkl_delay_line.h"
#include "verilated.h"

#ifndef UNIT_WIDTH
#error "UNIT_WIDTH must match the build's WIDTH"
#endif
#ifndef UNIT_DEPTH
#error "UNIT_DEPTH must match the build's DEPTH"
#endif

namespace {

constexpr int kWords = (UNIT_WIDTH + 31) / 32;
using Value = std::vector<uint32_t>;

// The build's RESET_VALUE: bit 34 (the core-reset bit of the input line) and bit 0 set, within WIDTH.
Value reset_value() {
    Value value(kWords, 0);
    value[0] |= 1u;
    if (UNIT_WIDTH > 34) value[1] |= 1u << 2;
    return value;
}

Value masked(Value value) {
    const int spare = kWords * 32 - UNIT_WIDTH;
    if (spare > 0) value[kWords - 1] &= 0xFFFFFFFFu >> spare;
    return value;
}

template <typename Port>
void put(Port& port, const Value& value) {
    if constexpr (std::is_integral<Port>::value) {
        uint64_t word = value[0];
        if (kWords > 1) word |= uint64_t(value[1]) << 32;
        port = Port(word);
    } else {
        for (int i = 0; i < kWords; ++i) port[i] = value[i];
    }
}

template <typename Port>
Value get(const Port& port) {
    Value value(kWords, 0);
    if constexpr (std::is_integral<Port>::value) {
        const uint64_t word = uint64_t(port);
        value[0] = uint32_t(word);
        if (kWords > 1) value[1] = uint32_t(word >> 32);
    } else {
        for (int i = 0; i < kWords; ++i) value[i] = port[i];
    }
    return value;
}

std::string hex(const Value& value) {
    std::string text;
    char word[12];
    for (int i = kWords - 1; i >= 0; --i) {
        std::snprintf(word, sizeof word, "%08x", value[i]);
        text += word;
    }
    return text;
}

}  // namespace

int main(int argc, char** argv) {
    uint64_t seed = 1;
    const std::string seed_flag = "+verilator+seed+";
    for (int i = 1; i < argc; ++i) {
        const std::string arg = argv[i];
        if (arg.compare(0, seed_flag.size(), seed_flag) == 0) seed = std::stoull(arg.substr(seed_flag.size()));
    }
    VerilatedContext context;
    context.commandArgs(argc, argv);
    Vkl_delay_line top(&context);
    std::mt19937_64 rng(seed * 31 + UNIT_DEPTH);
    const Value reset = reset_value();
    std::deque<Value> stages(UNIT_DEPTH, Value(kWords, 0));   // front: first stage
    bool started = false;
    uint64_t checked = 0;
    uint64_t resets = 0;
    uint64_t reset_value_seen = 0;
    uint64_t errors = 0;
    const uint64_t cycles = 200000;
    top.clk = 0;
    top.rst = 1;
    for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
        // A reset first, then resets in operation of 1 to 3 cycles about one cycle in 50.
        const bool rst = cycle < 2 || (rng() % 50) == 0 || (top.rst && (rng() % 2) == 0 && cycle < cycles - 10);
        Value din(kWords, 0);
        for (auto& word : din) word = uint32_t(rng());
        din = masked(din);
        top.rst = rst;
        put(top.din, din);
        top.eval();
        const Value got = get(top.dout);
        const Value want = UNIT_DEPTH == 0 ? din : stages.back();
        if (started || UNIT_DEPTH == 0) {
            ++checked;
            if (UNIT_DEPTH > 0 && want == reset) ++reset_value_seen;
            if (got != want) {
                if (errors < 20) {
                    std::printf("FAIL kl_delay_line DEPTH %d WIDTH %d cycle %llu: dout %s, expected %s\n", UNIT_DEPTH,
                                UNIT_WIDTH, (unsigned long long)cycle, hex(got).c_str(), hex(want).c_str());
                }
                ++errors;
            }
        }
        context.timeInc(1);
        top.clk = 1;
        top.eval();
        context.timeInc(1);
        top.clk = 0;
        top.eval();
        if (UNIT_DEPTH > 0) {
            if (rst) {
                for (auto& stage : stages) stage = reset;
            } else {
                stages.push_front(din);
                stages.pop_back();
            }
        }
        if (rst) {
            started = true;
            ++resets;
        }
    }
    top.final();
    const bool pass = errors == 0 && checked + 2 >= cycles && resets > 100 && (UNIT_DEPTH == 0 || reset_value_seen > 0);
    std::printf("FIGURE kl_delay_line DEPTH %d WIDTH %d cycles checked %14llu %s\n", UNIT_DEPTH, UNIT_WIDTH,
                (unsigned long long)checked, errors == 0 ? "PASS" : "FAIL");
    std::printf("FIGURE kl_delay_line DEPTH %d WIDTH %d reset cycles     %14llu %s\n", UNIT_DEPTH, UNIT_WIDTH,
                (unsigned long long)resets, resets > 100 ? "PASS" : "FAIL");
    std::printf("%s kl_delay_line DEPTH %d WIDTH %d\n", pass ? "PASS" : "FAIL", UNIT_DEPTH, UNIT_WIDTH);
    return pass ? 0 : 1;
}
