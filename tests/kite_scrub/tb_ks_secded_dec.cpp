// Unit test of ks_secded_dec, exhaustive: every data byte with no error, every single-bit and
// every double-bit error of its 13 bits, and all 8192 received words against the decode table.
#include <cstdio>
#include <memory>

#include "Vks_secded_dec.h"
#include "ks_code_ref.h"
#include "verilated.h"

namespace {

struct Expect {
    uint32_t data;
    uint32_t syndrome;
    bool correctable;
    bool uncorrectable;
};

// Decode table of the specification, from the positional syndrome.
Expect table_decode(uint32_t word) {
    const uint32_t syndrome = ks_ref::syndrome(word);
    const uint32_t hamming = syndrome & 0xF;
    const bool overall = (syndrome >> 4) & 1;
    Expect out{word & 0xFF, syndrome, false, false};
    if (!overall) {
        out.uncorrectable = hamming != 0;
        return out;
    }
    if (hamming > 12) {
        out.uncorrectable = true;
        return out;
    }
    out.correctable = true;
    for (int bit = 0; bit < 8; ++bit) {
        if (uint32_t(ks_ref::kPosition[bit]) == hamming) out.data ^= 1u << bit;
    }
    return out;
}

}  // namespace

int main(int argc, char** argv) {
    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    auto dut = std::make_unique<Vks_secded_dec>(context.get(), "top");
    int mismatches = 0;
    auto apply = [&](uint32_t word, const Expect& expect, const char* what) {
        dut->code_in = word;
        dut->eval();
        const bool ok = dut->data_out == expect.data && dut->syndrome == expect.syndrome &&
                        bool(dut->err_correctable) == expect.correctable &&
                        bool(dut->err_uncorrectable) == expect.uncorrectable &&
                        !(dut->err_correctable && dut->err_uncorrectable);
        if (!ok) {
            if (mismatches < 10) {
                std::printf("mismatch (%s): in 0x%04x: data 0x%02x syn 0x%02x ce %d ue %d, expected "
                            "data 0x%02x syn 0x%02x ce %d ue %d\n",
                            what, word, dut->data_out, dut->syndrome, dut->err_correctable,
                            dut->err_uncorrectable, expect.data, expect.syndrome, expect.correctable,
                            expect.uncorrectable);
            }
            ++mismatches;
        }
        return ok;
    };
    int clean = 0, clean_right = 0, singles = 0, singles_corrected = 0, doubles = 0, doubles_detected = 0;
    int doubles_miscorrected = 0;
    for (uint32_t data = 0; data < 256; ++data) {
        const uint32_t code = ks_ref::encode(data);
        ++clean;
        if (apply(code, Expect{data, 0, false, false}, "no error")) ++clean_right;
        for (int bit = 0; bit < 13; ++bit) {
            // Expected from the injected error alone: the original byte, flagged correctable,
            // syndrome {1, position of the flipped bit}.
            const Expect expect{data, 0x10u | uint32_t(ks_ref::kPosition[bit]), true, false};
            ++singles;
            if (apply(code ^ (1u << bit), expect, "single")) ++singles_corrected;
        }
        for (int first = 0; first < 13; ++first) {
            for (int second = first + 1; second < 13; ++second) {
                const uint32_t word = code ^ (1u << first) ^ (1u << second);
                const Expect expect{word & 0xFF,
                                    uint32_t(ks_ref::kPosition[first] ^ ks_ref::kPosition[second]), false,
                                    true};
                ++doubles;
                dut->code_in = word;
                dut->eval();
                if (dut->err_correctable) ++doubles_miscorrected;
                if (apply(word, expect, "double")) ++doubles_detected;
            }
        }
    }
    int table_words = 0;
    for (uint32_t word = 0; word < 8192; ++word) {
        apply(word, table_decode(word), "table");
        ++table_words;
    }
    dut->final();
    std::printf("FIGURE ks_secded_dec clean words %d, decoded right %d\n", clean, clean_right);
    std::printf("FIGURE ks_secded_dec single-bit errors corrected %d of %d\n", singles_corrected, singles);
    std::printf("FIGURE ks_secded_dec double-bit errors detected %d of %d, miscorrected %d\n",
                doubles_detected, doubles, doubles_miscorrected);
    std::printf("FIGURE ks_secded_dec received words against the decode table %d of 8192\n", table_words);
    const bool ok = mismatches == 0 && clean == 256 && clean_right == clean && singles == 256 * 13 &&
                    singles_corrected == singles && doubles == 256 * 78 && doubles_detected == doubles && doubles_miscorrected == 0 &&
                    table_words == 8192;
    std::printf("%s ks_secded_dec exhaustive (%d mismatches)\n", ok ? "PASS" : "FAIL", mismatches);
    return ok ? 0 : 1;
}
