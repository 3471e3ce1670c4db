// DPI side of kg_cov_save. Each model's counts go to a new file in $KG_COV_DIR, since a harness
// may build several models, each with its own context; the file name starts with the run's first
// argument (the test name of a harness that runs one test per process). Without KG_COV_DIR (a run
// by hand) nothing is written; the coverage targets fail on a run that wrote no data.
#include <unistd.h>

#include <cctype>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace {

std::string run_name() {
    std::ifstream cmdline("/proc/self/cmdline");
    std::string program;
    std::string first;
    std::getline(cmdline, program, '\0');
    std::getline(cmdline, first, '\0');
    std::string name;
    for (const char c : first) {
        if (std::isalnum(static_cast<unsigned char>(c)) || c == '_') name += c;
    }
    return name.empty() ? "run" : name;
}

}  // namespace

extern "C" void kg_cov_save_write() {
    static unsigned models_written = 0;
    const char* dir = std::getenv("KG_COV_DIR");
    if (dir == nullptr || *dir == '\0') {
        std::fprintf(stderr, "kg_cov_save: KG_COV_DIR is not set, coverage not written\n");
        return;
    }
    const std::string path = std::string(dir) + "/" + run_name() + "_" +
                             std::to_string(getpid()) + "_" + std::to_string(models_written++) +
                             ".dat";
    const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
    scope->contextp()->coveragep()->write(path);
}
