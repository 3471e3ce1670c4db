// Unit test of ks_secded_enc: all 256 data bytes against the positional formulation of the
// code, and every code word it produces has a zero syndrome.
#include <cstdio>
#include <memory>

#include "Vks_secded_enc.h"
#include "ks_code_ref.h"
#include "verilated.h"

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto dut = std::make_unique<Vks_secded_enc>(context.get(), "top");
    int mismatches = 0;
    int checked = 0;
    for (uint32_t data = 0; data < 256; ++data) {
        dut->data_in = data;
        dut->eval();
        const uint32_t expected = ks_ref::encode(data);
        const uint32_t got = dut->code_out & 0x1FFF;
        ++checked;
        if (got != expected || ks_ref::syndrome(got) != 0) {
            if (mismatches < 10) {
                std::printf("mismatch: data 0x%02x code 0x%04x, expected 0x%04x\n", data, got, expected);
            }
            ++mismatches;
        }
    }
    dut->final();
    std::printf("FIGURE ks_secded_enc data values checked %d of 256, mismatches %d\n", checked, mismatches);
    const bool ok = mismatches == 0 && checked == 256;
    std::printf("%s ks_secded_enc exhaustive\n", ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
}
