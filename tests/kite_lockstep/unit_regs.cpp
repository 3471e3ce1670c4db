// Unit test of kl_regs as a Verilator top: the compare inputs come from a model of the two units
// (registered results that sometimes disagree, as a faulty unit would), and every output is
// compared in every cycle after the first reset edge with a model of the register block written
// from *kite-lockstep lockstep comparator: specification* (Compare start, Cross-check, Detection,
// Two-rail error pair, First-mismatch record and count, Self-test, Registers).
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkl_regs.h"
#include "kl_model.h"
#include "verilated.h"

#ifndef HARNESS_DELAY
#define HARNESS_DELAY 2
#endif
#ifndef HARNESS_ADDR_W
#define HARNESS_ADDR_W 30
#endif
#ifndef HARNESS_AUX_W
#define HARNESS_AUX_W 8
#endif
#ifndef HARNESS_COUNT_W
#define HARNESS_COUNT_W 16
#endif

namespace {

constexpr int kDelay = HARNESS_DELAY;
constexpr int kAddrW = HARNESS_ADDR_W;
constexpr int kAuxW = HARNESS_AUX_W;
constexpr int kCountW = HARNESS_COUNT_W;
constexpr int kCmpW = 37 + kAddrW + kAuxW;
constexpr int kMaskWords = (kCmpW + 31) / 32;

uint64_t width_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

// Inputs of one cycle, the unit side already registered by the bench's unit model.
struct RegsIn {
    bool rst = true;
    bool psel = false;
    bool penable = false;
    bool pwrite = false;
    uint32_t paddr = 0;
    uint32_t pwdata = 0;
    uint32_t real_a = 0, test_a = 0, res_a_fields = 0, res_a_real = 0;
    bool inj_q_a = false, res_a_any = false;
    uint32_t real_b = 0, test_b = 0, res_b_fields_n = 0x1F, res_b_real_n = 0x1F;
    bool inj_q_b = false, res_b_any_n = true;
    bool pri_req = false, shd_req = false;
    uint32_t pri_addr = 0, shd_addr = 0;
};

struct RegsOut {
    bool compare_on = false;
    uint32_t field_en = 0;
    int mask_a = -1;   // index of the one set bit, -1 for zero, -2 for more than one
    int mask_b = -1;
    bool armed = false;
    bool mismatch = false;
    uint32_t mismatch_fields = 0;
    bool error = false;
    bool pair_p = false;
    bool pair_n = true;
    uint32_t prdata = 0;
    bool pready = true;
    bool pslverr = false;
    bool operator==(const RegsOut& other) const {
        return compare_on == other.compare_on && field_en == other.field_en && mask_a == other.mask_a &&
               mask_b == other.mask_b && armed == other.armed && mismatch == other.mismatch &&
               mismatch_fields == other.mismatch_fields && error == other.error && pair_p == other.pair_p &&
               pair_n == other.pair_n && prdata == other.prdata && pready == other.pready && pslverr == other.pslverr;
    }
};

// Register block model.
class RegsModel {
public:
    bool armed() const { return warm_ == kDelay; }
    bool pending() const { return pending_; }
    int index() const { return int(index_); }
    int mask_a() const { return pending_ && !only_b_ ? int(index_) : -1; }
    int mask_b() const { return pending_ && !only_a_ ? int(index_) : -1; }
    uint32_t field_en() const {
        return ((ctrl_ & kl::kCtrlMemEn) ? kl::kMemFields : 0) | ((ctrl_ & kl::kCtrlAuxEn) ? kl::kAuxFields : 0);
    }
    uint64_t count() const { return count_; }

    RegsOut eval(const RegsIn& in) const {
        RegsOut out;
        out.armed = armed();
        out.compare_on = armed() && !in.rst;
        out.field_en = field_en();
        out.mask_a = mask_a();
        out.mask_b = mask_b();
        out.mismatch = in.res_a_any;
        out.mismatch_fields = in.res_a_fields;
        out.error = (status_ & kl::kStatusError) != 0;
        out.pair_p = pair_p_;
        out.pair_n = pair_n_;
        const bool access = in.psel && in.penable;
        bool mapped = false;
        const uint32_t value = read(in, in.paddr & 0xFFC, &mapped);
        out.pslverr = access && !mapped;
        out.prdata = access && !in.pwrite && mapped ? value : 0;
        return out;
    }

    void edge(const RegsIn& in) {
        if (in.rst) {
            *this = RegsModel();
            return;
        }
        const bool compare_on = armed();
        int bit = 0;
        const int field = kl::field_of_index(params_, int(index_), &bit);
        const bool chosen_q = only_a_ ? in.inj_q_a : only_b_ ? in.inj_q_b : (in.inj_q_a || in.inj_q_b);
        const bool applied = pending_ && compare_on && chosen_q;
        const bool single = only_a_ || only_b_;
        const bool disagree = (in.res_a_fields ^ in.res_b_fields_n) != 0x1F || in.res_a_any == in.res_b_any_n ||
                              (in.res_a_real ^ in.res_b_real_n) != 0x1F;
        const uint32_t ctrl_now = ctrl_;
        const bool cmp_fault_error = disagree && (!single_applied_ || (ctrl_now & kl::kCtrlInjErr));
        bool error_cleared = false;
        bool inject_written = false;
        bool inject_arm = false;
        if (in.psel && in.penable && in.pwrite) {
            switch (in.paddr & 0xFFC) {
            case kl::kRegCtrl: ctrl_ = in.pwdata & 0x7; break;
            case kl::kRegStatus:
                status_ &= ~(in.pwdata & kl::kStatusAll);
                error_cleared = (in.pwdata & kl::kStatusError) != 0;
                break;
            case kl::kRegCount: count_ = 0; break;
            case kl::kRegInject:
                if (in.pwdata & kl::kInjArm) {
                    const uint32_t new_index = in.pwdata & 0x7F;
                    const bool a = (in.pwdata & kl::kInjOnlyA) != 0;
                    const bool b = (in.pwdata & kl::kInjOnlyB) != 0;
                    if (new_index < uint32_t(kCmpW) && !(a && b)) {
                        inject_written = inject_arm = true;
                        index_ = new_index;
                        only_a_ = a;
                        only_b_ = b;
                    }
                } else {
                    inject_written = true;
                }
                break;
            default: break;
            }
        }
        const bool real_event = compare_on && in.real_a != 0;
        const bool injected_event = applied && (((in.test_a | in.test_b) >> field) & 1u);
        const bool inj_error = injected_event && (ctrl_now & kl::kCtrlInjErr);
        if (real_event) {
            if (!(status_ & kl::kStatusMismatch)) {
                rec_fields_ = in.real_a;
                rec_pri_req_ = in.pri_req;
                rec_shd_req_ = in.shd_req;
                rec_pri_addr_ = in.pri_addr;
                rec_shd_addr_ = in.shd_addr;
                rec_stamp_ = cycle_;
                status_ |= kl::kStatusMismatch;
            }
            if (count_ < width_mask(kCountW)) ++count_;
        }
        if (injected_event) status_ |= kl::kStatusInjected;
        if (real_event || inj_error || cmp_fault_error) status_ |= kl::kStatusError;
        if (disagree) status_ |= kl::kStatusCmpFault;
        if (applied) inj_fields_ = in.test_a | in.test_b;
        if (inject_written) {
            pending_ = inject_arm;
        } else if (applied) {
            pending_ = false;
        }
        single_applied_ = applied && single;
        const bool pair_error = ((pair_p_ == pair_n_) && !error_cleared) || (compare_on && in.real_b != 0) ||
                                inj_error || cmp_fault_error;
        pair_p_ = !pair_p_;
        pair_n_ = pair_error ? pair_p_ : !pair_p_;
        if (warm_ < kDelay) ++warm_;
        ++cycle_;
    }

private:
    uint32_t read(const RegsIn& in, uint32_t offset, bool* mapped) const {
        *mapped = true;
        const bool recorded = (status_ & kl::kStatusMismatch) != 0;
        auto groups = [](uint32_t fields) {
            return ((fields & kl::kMemFields) ? 1u : 0u) | ((fields & kl::kAuxFields) ? 2u : 0u);
        };
        switch (offset) {
        case kl::kRegId: return kl::kIdValue;
        case kl::kRegConfig:
            return uint32_t(kDelay) | (uint32_t(kAuxW) << 8) | (uint32_t(kAddrW) << 16) | (uint32_t(kCountW) << 24);
        case kl::kRegCtrl: return ctrl_;
        case kl::kRegStatus: return status_;
        case kl::kRegCount: return uint32_t(count_);
        case kl::kRegFirstInfo:
            return recorded ? rec_fields_ | (groups(rec_fields_) << 8) | (uint32_t(rec_pri_req_) << 16) |
                                  (uint32_t(rec_shd_req_) << 17)
                            : 0;
        case kl::kRegFirstStamp: return recorded ? rec_stamp_ : 0;
        case kl::kRegFirstPriAddr: return recorded ? rec_pri_addr_ : 0;
        case kl::kRegFirstShdAddr: return recorded ? rec_shd_addr_ : 0;
        case kl::kRegInject:
            return index_ | (uint32_t(pending_) << 8) | (only_a_ ? kl::kInjOnlyA : 0) | (only_b_ ? kl::kInjOnlyB : 0) |
                   (inj_fields_ << 16);
        case kl::kRegCycle: return cycle_;
        case kl::kRegCheck:
            return in.res_a_fields | (uint32_t(in.res_a_any) << 5) | ((~in.res_b_fields_n & 0x1F) << 8) |
                   (uint32_t(!in.res_b_any_n) << 13) | (uint32_t(pair_p_) << 16) | (uint32_t(pair_n_) << 17);
        default: *mapped = false; return 0;
        }
    }

    kl::Params params_ = [] {
        kl::Params params;
        params.delay = kDelay;
        params.addr_w = kAddrW;
        params.aux_w = kAuxW;
        params.count_w = kCountW;
        return params;
    }();
    int warm_ = 0;
    uint32_t ctrl_ = kl::kCtrlReset;
    uint32_t status_ = 0;
    uint64_t count_ = 0;
    uint32_t cycle_ = 0;
    uint32_t rec_fields_ = 0, rec_pri_addr_ = 0, rec_shd_addr_ = 0, rec_stamp_ = 0;
    bool rec_pri_req_ = false, rec_shd_req_ = false;
    bool pending_ = false;
    uint32_t index_ = 0;
    bool only_a_ = false, only_b_ = false;
    uint32_t inj_fields_ = 0;
    bool single_applied_ = false;
    bool pair_p_ = false;
    bool pair_n_ = true;
};

template <typename Port>
int one_hot_index(const Port& port) {
    int found = -1;
    for (int bit = 0; bit < kCmpW; ++bit) {
        bool set = false;
        if constexpr (std::is_integral<Port>::value) {
            set = (uint64_t(port) >> bit) & 1u;
        } else {
            set = (port[bit / 32] >> (bit % 32)) & 1u;
        }
        if (!set) continue;
        if (found != -1) return -2;
        found = bit;
    }
    return found;
}

class Bench {
public:
    explicit Bench(uint64_t seed, int argc, char** argv) : rng_(seed * 17 + 3) {
        context_.commandArgs(argc, argv);
        top_.reset(new Vkl_regs(&context_));
        top_->clk = 0;
        top_->eval();
    }
    ~Bench() { top_->final(); }

    RegsIn in;
    RegsModel model;
    uint64_t cycles = 0;
    uint64_t errors = 0;
    uint64_t disagreements = 0;   // cycles with rst low whose driven results disagree
    uint64_t cmp_faults_seen = 0; // of those, cycles where STATUS.CMP_FAULT was set after
    uint64_t pair_equal = 0;
    uint64_t pair_split = 0;      // cycles whose pair error state differs from STATUS.ERROR
    uint64_t injected = 0;
    uint64_t event_faults = 0;    // compared cycles with the two units' real fields made to differ
    double real_rate = 0.05;      // chance of a real difference in a compared cycle
    double fault_rate = 0.01;     // chance of a corrupt result bit in one unit

    uint32_t u32() { return uint32_t(rng_()); }
    bool chance(double probability) { return std::uniform_real_distribution<double>(0, 1)(rng_) < probability; }

    bool fail(const std::string& what) {
        if (errors < 20) std::printf("FAIL kl_regs cycle %llu: %s\n", (unsigned long long)cycles, what.c_str());
        ++errors;
        return false;
    }

    // One cycle: the unit side from the registered outputs, then compare and clock.
    void cycle() {
        drive_ports();
        top_->eval();
        // Unit side: this cycle's gated fields from the block's registered enables and masks.
        const bool compare_on = top_->compare_on;
        const uint32_t field_en = top_->field_en;
        const int mask_a = one_hot_index(top_->inj_mask_a);
        const int mask_b = one_hot_index(top_->inj_mask_b);
        uint32_t diff = chance(real_rate) ? (1u << (u32() % 5)) | (chance(0.2) ? 0x10u : 0u) : 0;
        const int mask = mask_a >= 0 ? mask_a : mask_b;
        int bit = 0;
        kl::Params params;
        params.addr_w = kAddrW;
        params.aux_w = kAuxW;
        const int field = mask >= 0 ? kl::field_of_index(params, mask, &bit) : -1;
        const bool qualified = mask >= 0 && (field == kl::kFieldReq || field == kl::kFieldAux || chance(0.5));
        const uint32_t inverted = field >= 0 ? diff ^ (1u << field) : diff;
        const uint32_t gate = compare_on ? field_en : 0;
        in.real_a = diff & gate;
        in.real_b = diff & gate;
        in.test_a = (mask_a >= 0 && qualified ? inverted : diff) & gate;
        in.test_b = (mask_b >= 0 && qualified ? inverted : diff) & gate;
        in.inj_q_a = mask_a >= 0 && qualified;
        in.inj_q_b = mask_b >= 0 && qualified;
        in.pri_req = chance(0.5);
        in.shd_req = chance(0.5);
        in.pri_addr = u32() & uint32_t(width_mask(kAddrW));
        in.shd_addr = u32() & uint32_t(width_mask(kAddrW));
        in.res_a_fields = res_a_fields_;
        in.res_a_any = res_a_any_;
        in.res_a_real = res_a_real_;
        in.res_b_fields_n = ~res_b_fields_ & 0x1F;
        in.res_b_any_n = !res_b_any_;
        in.res_b_real_n = ~res_b_real_ & 0x1F;
        // A faulty unit's event path: one bit of one unit's real fields wrong in a compared
        // cycle, so that STATUS, COUNT and the record (unit A's events) and the pair (unit B's)
        // take their own, with or without an error recorded and with or without a clearing
        // write: the two error states then differ until a clear in a cycle whose events agree.
        if (compare_on && chance(fault_rate * 4)) {
            uint32_t& target = (u32() & 1) ? in.real_b : in.real_a;
            target ^= 1u << (u32() % 5);
            target &= gate;
            ++event_faults;
        }
        // A faulty unit: one result bit of one unit wrong for a cycle.
        if (!in.rst && chance(fault_rate)) {
            const int which = int(u32() % 11);
            uint32_t& target = (u32() & 1) ? in.res_b_fields_n : in.res_a_fields;
            if (which < 5) target ^= 1u << which;
            else if (which == 5) in.res_b_any_n = !in.res_b_any_n;
            else in.res_a_real ^= 1u << (which - 6);
        }
        drive_ports();
        top_->eval();
        RegsOut got;
        got.compare_on = top_->compare_on;
        got.field_en = top_->field_en;
        got.mask_a = one_hot_index(top_->inj_mask_a);
        got.mask_b = one_hot_index(top_->inj_mask_b);
        got.armed = top_->armed;
        got.mismatch = top_->mismatch;
        got.mismatch_fields = top_->mismatch_fields;
        got.error = top_->lockstep_error;
        got.pair_p = top_->lockstep_error_p;
        got.pair_n = top_->lockstep_error_n;
        got.prdata = top_->s_apb_prdata;
        got.pready = top_->s_apb_pready;
        got.pslverr = top_->s_apb_pslverr;
        const RegsOut want = model.eval(in);
        if (started_ && !(got == want)) {
            char text[300];
            std::snprintf(text, sizeof text,
                          "outputs differ: on %d/%d en %x/%x mask_a %d/%d mask_b %d/%d armed %d/%d mm %d/%d "
                          "fields %x/%x err %d/%d p %d/%d n %d/%d prdata %08x/%08x slverr %d/%d",
                          got.compare_on, want.compare_on, got.field_en, want.field_en, got.mask_a, want.mask_a,
                          got.mask_b, want.mask_b, got.armed, want.armed, got.mismatch, want.mismatch,
                          got.mismatch_fields, want.mismatch_fields, got.error, want.error, got.pair_p, want.pair_p,
                          got.pair_n, want.pair_n, got.prdata, want.prdata, got.pslverr, want.pslverr);
            fail(text);
        }
        if (started_ && got.pair_p == got.pair_n) ++pair_equal;
        if (started_ && (got.pair_p == got.pair_n) != got.error) ++pair_split;
        const bool disagree = (in.res_a_fields ^ in.res_b_fields_n) != 0x1F || in.res_a_any == in.res_b_any_n ||
                              (in.res_a_real ^ in.res_b_real_n) != 0x1F;
        if (started_ && !in.rst && disagree) ++disagreements;
        if (started_ && in.inj_q_a != in.inj_q_b) ++injected;
        model.edge(in);
        context_.timeInc(1);
        top_->clk = 1;
        top_->eval();
        context_.timeInc(1);
        top_->clk = 0;
        top_->eval();
        // The unit model's registers.
        if (in.rst) {
            res_a_fields_ = res_b_fields_ = res_a_real_ = res_b_real_ = 0;
            res_a_any_ = res_b_any_ = false;
            started_ = true;
        } else {
            res_a_fields_ = in.real_a | in.test_a;
            res_a_any_ = res_a_fields_ != 0;
            res_a_real_ = in.real_a;
            res_b_fields_ = in.real_b | in.test_b;
            res_b_any_ = res_b_fields_ != 0;
            res_b_real_ = in.real_b;
        }
        ++cycles;
    }

    void idle(int n) {
        for (int i = 0; i < n; ++i) cycle();
    }
    void reset(int n) {
        in.rst = true;
        idle(n);
        in.rst = false;
    }
    uint32_t access(bool write, uint32_t offset, uint32_t data, bool* slverr) {
        in.psel = true;
        in.penable = false;
        in.pwrite = write;
        in.paddr = (offset & 0xFFC) | (u32() & 3);
        in.pwdata = data;
        cycle();
        in.penable = true;
        cycle();
        const uint32_t rdata = top_->s_apb_prdata;
        if (slverr) *slverr = top_->s_apb_pslverr;
        in.psel = in.penable = in.pwrite = false;
        return rdata;
    }
    uint32_t read(uint32_t offset) { return access(false, offset, u32(), nullptr); }
    void write(uint32_t offset, uint32_t data) { access(true, offset, data, nullptr); }
    bool expect(uint32_t offset, uint32_t want, const char* what) {
        const uint32_t got = read(offset);
        if (got == want) return true;
        char text[160];
        std::snprintf(text, sizeof text, "%s reads 0x%08x, expected 0x%08x", what, got, want);
        return fail(text);
    }

private:
    void drive_ports() {
        top_->rst = in.rst;
        top_->s_apb_psel = in.psel;
        top_->s_apb_penable = in.penable;
        top_->s_apb_pwrite = in.pwrite;
        top_->s_apb_paddr = in.paddr;
        top_->s_apb_pwdata = in.pwdata;
        top_->real_fields_a = in.real_a;
        top_->test_fields_a = in.test_a;
        top_->inj_qualified_a = in.inj_q_a;
        top_->result_a_fields = in.res_a_fields;
        top_->result_a_any = in.res_a_any;
        top_->result_a_real = in.res_a_real;
        top_->real_fields_b = in.real_b;
        top_->test_fields_b = in.test_b;
        top_->inj_qualified_b = in.inj_q_b;
        top_->result_b_fields_n = in.res_b_fields_n;
        top_->result_b_any_n = in.res_b_any_n;
        top_->result_b_real_n = in.res_b_real_n;
        top_->cmp_pri_req = in.pri_req;
        top_->cmp_shd_req = in.shd_req;
        top_->cmp_pri_addr = in.pri_addr;
        top_->cmp_shd_addr = in.shd_addr;
    }

    VerilatedContext context_;
    std::unique_ptr<Vkl_regs> top_;
    std::mt19937_64 rng_;
    bool started_ = false;
    uint32_t res_a_fields_ = 0, res_a_real_ = 0, res_b_fields_ = 0, res_b_real_ = 0;
    bool res_a_any_ = false, res_b_any_ = false;
};

void figure(const char* name, double value, bool pass, int* failures) {
    std::printf("FIGURE kl_regs %-52s %12.0f %s\n", name, value, pass ? "PASS" : "FAIL");
    if (!pass) ++*failures;
}

}  // namespace

int main(int argc, char** argv) {
    uint64_t seed = 1;
    const std::string seed_flag = "+verilator+seed+";
    for (int i = 1; i < argc; ++i) {
        const std::string arg = argv[i];
        if (arg.compare(0, seed_flag.size(), seed_flag) == 0) seed = std::stoull(arg.substr(seed_flag.size()));
    }
    Bench bench(seed, argc, argv);
    int failures = 0;
    // Random initial state, then the first reset edge.
    bench.idle(3);
    bench.reset(1 + int(bench.u32() % 3));
    // The APB map: ID, CONFIG, CTRL, every offset's PSLVERR, read-only registers.
    const uint32_t config = uint32_t(kDelay) | (uint32_t(kAuxW) << 8) | (uint32_t(kAddrW) << 16) |
                            (uint32_t(kCountW) << 24);
    bench.real_rate = 0;
    bench.fault_rate = 0;
    bench.idle(kDelay + 2);
    bench.expect(kl::kRegId, kl::kIdValue, "ID");
    bench.expect(kl::kRegConfig, config, "CONFIG");
    bench.expect(kl::kRegCtrl, kl::kCtrlReset, "CTRL");
    uint64_t unmapped = 0;
    for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
        bool slverr = false;
        bench.access(bench.u32() & 1, offset, bench.u32() & ~(kl::kInjArm | 0x7u), &slverr);
        if (slverr != (offset > kl::kLastMapped)) bench.fail("PSLVERR wrong at offset " + std::to_string(offset));
        if (slverr) ++unmapped;
    }
    // Write-one-to-clear bit by bit: a real event, an injected one, a comparator fault.
    bench.write(kl::kRegCtrl, kl::kCtrlReset);
    bench.write(kl::kRegStatus, kl::kStatusAll);
    bench.write(kl::kRegCount, 0);
    bench.real_rate = 1.0;
    bench.idle(1);
    bench.real_rate = 0;
    bench.write(kl::kRegInject, kl::kInjArm | kl::kInjOnlyA | uint32_t(37 + kAddrW));
    bench.idle(4);
    bench.expect(kl::kRegStatus, kl::kStatusAll, "STATUS with all four bits");
    for (uint32_t bit : {kl::kStatusMismatch, kl::kStatusInjected, kl::kStatusCmpFault, kl::kStatusError}) {
        const uint32_t before = bench.read(kl::kRegStatus);
        bench.write(kl::kRegStatus, bit);
        bench.expect(kl::kRegStatus, before & ~bit, "STATUS after clearing one bit");
    }
    // Self-test control: both unit bits ignored, out of range ignored, cancel keeps index.
    bench.write(kl::kRegInject, kl::kInjArm | kl::kInjOnlyB | 3);
    if ((bench.read(kl::kRegInject) & 0x307F) != (3 | kl::kInjOnlyB)) bench.fail("INJECT not armed with ONLY_B");
    bench.write(kl::kRegInject, kl::kInjArm | kl::kInjOnlyA | kl::kInjOnlyB | 5);
    bench.write(kl::kRegInject, kl::kInjArm | uint32_t(kCmpW));
    if ((bench.read(kl::kRegInject) & 0x307F) != (3 | kl::kInjOnlyB)) bench.fail("INJECT changed by an ignored write");
    bench.write(kl::kRegInject, 0);
    if ((bench.read(kl::kRegInject) & 0x317F) != (3 | kl::kInjOnlyB)) bench.fail("cancel lost the index or unit bit");
    // Count saturation: a real event in every cycle.
    bench.write(kl::kRegStatus, kl::kStatusAll);
    bench.write(kl::kRegCount, 0);
    bench.real_rate = 1.0;
    const uint64_t count_max = width_mask(kCountW);
    bench.idle(int(count_max + 10));
    bench.real_rate = 0;
    const bool saturated = bench.model.count() == count_max;
    bench.expect(kl::kRegCount, uint32_t(count_max), "COUNT saturated");
    figure("COUNT saturated at 2^COUNT_W - 1", double(count_max), saturated, &failures);
    bench.write(kl::kRegCount, bench.u32());
    bench.expect(kl::kRegCount, 0, "COUNT after a write");
    // Random traffic: every register, INJECT with either unit bit, disagreeing results,
    // real differences, resets in operation; the model checks every cycle.
    bench.real_rate = 0.05;
    bench.fault_rate = 0.01;
    uint64_t resets = 0;
    for (int i = 0; i < 60000 && bench.errors == 0; ++i) {
        const uint32_t offset = 4 * (bench.u32() % 14);
        uint32_t data = bench.u32();
        if (offset == kl::kRegInject && bench.chance(0.8)) {
            data = (data & 0x3000u) | kl::kInjArm | (bench.u32() % uint32_t(kCmpW + 4));
        }
        if (offset == kl::kRegStatus && bench.chance(0.7)) data &= 0xFu;
        if (offset == kl::kRegCtrl && bench.chance(0.8)) data = (data & 0x4u) | 0x3u;
        bench.access(bench.chance(0.5), offset, data, nullptr);
        if (bench.chance(0.01)) {
            bench.reset(1 + int(bench.u32() % 2));
            ++resets;
        }
        bench.idle(int(bench.u32() % 3));
    }
    figure("cycles compared with the model", double(bench.cycles), bench.errors == 0, &failures);
    figure("unmapped offsets with PSLVERR", double(unmapped), unmapped == (0x1000 - kl::kLastMapped - 4) / 4,
           &failures);
    figure("cycles with disagreeing unit results", double(bench.disagreements), bench.disagreements > 100,
           &failures);
    figure("cycles with the pair equal", double(bench.pair_equal), bench.pair_equal > 100, &failures);
    figure("cycles with the pair apart from STATUS.ERROR", double(bench.pair_split),
           bench.pair_split > 100, &failures);
    figure("compared cycles with differing real fields of the units", double(bench.event_faults),
           bench.event_faults > 100, &failures);
    figure("resets in operation", double(resets), resets > 10, &failures);
    const bool pass = bench.errors == 0 && failures == 0;
    std::printf("%s kl_regs unit DELAY %d ADDR_W %d AUX_W %d COUNT_W %d\n", pass ? "PASS" : "FAIL", kDelay, kAddrW,
                kAuxW, kCountW);
    return pass ? 0 : 1;
}
