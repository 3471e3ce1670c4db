// Unit test of kl_compare: random output vectors with fields equal or not at random, every
// self-test bit index and none, against the reference model's compare rules.
#include <cstdio>
#include <cstring>
#include <random>

#include "Vkl_compare.h"
#include "kl_model.h"
#include "verilated.h"

#ifndef HARNESS_ADDR_W
#define HARNESS_ADDR_W 30
#endif
#ifndef HARNESS_AUX_W
#define HARNESS_AUX_W 8
#endif

namespace {

constexpr int kVectors = 1000000;

// Packs one core's outputs as "Compared output vector" lays them out.
template <typename Wide>
void pack(const kl::Params& params, const kl::CoreOut& out, Wide& wide) {
    const int words = (params.cmp_w() + 31) / 32;
    for (int i = 0; i < words; ++i) wide[i] = 0;
    int pos = 0;
    auto put = [&](uint64_t value, int width) {
        for (int bit = 0; bit < width; ++bit, ++pos) {
            if ((value >> bit) & 1) wide[pos / 32] |= 1u << (pos % 32);
        }
    };
    put(out.req, 1);
    put(out.addr, params.addr_w);
    put(out.we, 4);
    put(out.wdata, 32);
    put(out.aux, params.aux_w);
}

}  // namespace

int main(int argc, char** argv) {
    VerilatedContext context;
    context.commandArgs(argc, argv);
    Vkl_compare top(&context);
    kl::Params params;
    params.addr_w = HARNESS_ADDR_W;
    params.aux_w = HARNESS_AUX_W;
    std::mt19937_64 rng(17);
    const uint32_t addr_mask = (1u << params.addr_w) - 1;
    const uint32_t aux_mask = params.aux_w >= 32 ? 0xFFFFFFFFu : ((1u << params.aux_w) - 1);
    int errors = 0;
    uint64_t qualified_count = 0;
    uint64_t with_fields[5] = {};
    for (int vector = 0; vector < kVectors; ++vector) {
        kl::CoreOut pri;
        kl::CoreOut shd;
        pri.req = rng() & 1;
        shd.req = (rng() % 4) ? pri.req : !pri.req;
        pri.addr = uint32_t(rng()) & addr_mask;
        shd.addr = (rng() % 2) ? pri.addr : (uint32_t(rng()) & addr_mask);
        pri.we = (rng() % 3) ? 0 : uint32_t(rng() & 0xF);
        shd.we = (rng() % 2) ? pri.we : uint32_t(rng() & 0xF);
        pri.wdata = uint32_t(rng());
        shd.wdata = (rng() % 2) ? pri.wdata : (pri.wdata ^ (1u << (rng() % 32)));
        pri.aux = uint32_t(rng()) & aux_mask;
        shd.aux = (rng() % 2) ? pri.aux : (uint32_t(rng()) & aux_mask);
        const bool inject = rng() % 4 != 0;
        const int index = int(rng() % uint64_t(params.cmp_w()));
        pack(params, pri, top.pri_cmp);
        pack(params, shd, top.shd_cmp);
        const int words = (params.cmp_w() + 31) / 32;
        for (int i = 0; i < words; ++i) top.inj_mask[i] = 0;
        if (inject) top.inj_mask[index / 32] = 1u << (index % 32);
        top.eval();

        const uint32_t want_real = kl::compare_fields(pri, shd);
        uint32_t want_test = want_real;
        bool want_qualified = false;
        if (inject) {
            int bit = 0;
            const int field = kl::field_of_index(params, index, &bit);
            want_test = kl::inverted_fields(pri, shd, field, bit, &want_qualified);
        }
        if (want_qualified) ++qualified_count;
        for (int field = 0; field < 5; ++field) {
            if ((want_real >> field) & 1) ++with_fields[field];
        }
        if (top.real_fields != want_real || top.test_fields != want_test || top.inj_qualified != want_qualified) {
            if (errors < 10) {
                std::printf("FAIL vector %d (index %d%s): real 0x%x want 0x%x, test 0x%x want 0x%x, qualified %d want %d\n",
                            vector, index, inject ? "" : ", none", top.real_fields, want_real, top.test_fields,
                            want_test, top.inj_qualified, want_qualified);
            }
            ++errors;
        }
    }
    top.final();
    bool ok = errors == 0;
    std::printf("FIGURE kl_compare vectors against the model %12d vectors %s\n", kVectors, ok ? "PASS" : "FAIL");
    std::printf("FIGURE kl_compare vectors with a qualified self-test bit %12llu vectors %s\n",
                (unsigned long long)qualified_count, qualified_count > 0 ? "PASS" : "FAIL");
    for (int field = 0; field < 5; ++field) {
        if (with_fields[field] == 0) ok = false;
    }
    ok = ok && qualified_count > 0;
    std::printf("%s kl_compare (%d mismatches)\n", ok ? "PASS" : "FAIL", errors);
    return ok ? 0 : 1;
}
