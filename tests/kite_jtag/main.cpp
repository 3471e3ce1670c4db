// Entry point of the kite_jtag test binaries: `--list` prints the tests, a test name
// runs that test; +verilator+seed+N and +verilator+rand+reset+M set the run options.
#include <cstdio>
#include <cstring>
#include <string>

#include "bench.h"
#include "registry.h"

namespace jtag {

RunOptions g_run_options;

std::map<std::string, TestFn>& registry() {
    static std::map<std::string, TestFn> tests;
    return tests;
}

bool figure(const char* name, double value, const char* unit, const char* target, bool pass) {
    std::printf("FIGURE %-48s %14.3f %-10s (target %s) %s\n", name, value, unit, target, pass ? "PASS" : "FAIL");
    return pass;
}

}  // namespace jtag

int main(int argc, char** argv) {
    std::string test;
    for (int i = 1; i < argc; ++i) {
        const char* arg = argv[i];
        if (std::strcmp(arg, "--list") == 0) {
            for (const auto& entry : jtag::registry()) std::printf("%s\n", entry.first.c_str());
            return 0;
        }
        if (std::strncmp(arg, "+verilator+seed+", 16) == 0) {
            jtag::g_run_options.seed = std::stoull(arg + 16);
        } else if (std::strncmp(arg, "+verilator+rand+reset+", 22) == 0) {
            jtag::g_run_options.rand_reset = std::atoi(arg + 22);
        } else if (arg[0] != '+') {
            test = arg;
        }
    }
    auto found = jtag::registry().find(test);
    if (found == jtag::registry().end()) {
        std::printf("FAIL unknown test '%s' (--list shows the tests)\n", test.c_str());
        return 2;
    }
    const bool pass = found->second();
    std::printf("%s %s\n", pass ? "PASS" : "FAIL", test.c_str());
    return pass ? 0 : 1;
}
