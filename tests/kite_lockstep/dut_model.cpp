// Model-only build: a second reference model stands in for the design, so the bench, the
// cores and the tests run (and their own checks are exercised) without the RTL.
#include "lockstep_bench.h"

namespace kl_tb {

kl::Params build_params() {
    kl::Params params;
#ifdef HARNESS_DELAY
    params.delay = HARNESS_DELAY;
#endif
#ifdef HARNESS_IN_W
    params.in_w = HARNESS_IN_W;
#endif
#ifdef HARNESS_ADDR_W
    params.addr_w = HARNESS_ADDR_W;
#endif
#ifdef HARNESS_AUX_W
    params.aux_w = HARNESS_AUX_W;
#endif
#ifdef HARNESS_COUNT_W
    params.count_w = HARNESS_COUNT_W;
#endif
    return params;
}

namespace {

class ModelDut : public Dut {
public:
    explicit ModelDut(const kl::Params& params) : model_(params) {}
    kl::Outputs eval(const kl::Inputs& in) override {
        last_ = in;
        return model_.eval(in);
    }
    void tick() override { model_.edge(last_); }

private:
    kl::Model model_;
    kl::Inputs last_;
};

}  // namespace

std::unique_ptr<Dut> make_dut(const kl::Params& params) { return std::make_unique<ModelDut>(params); }

void start_simulator(int argc, char** argv) {
    (void)argc;
    (void)argv;
}

}  // namespace kl_tb
