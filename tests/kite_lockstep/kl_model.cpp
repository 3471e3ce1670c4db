// Reference model of kite_lockstep; every rule cites the specification section it follows.
#include "kl_model.h"

namespace kl {

namespace {

uint64_t width_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

uint32_t groups_of(uint32_t fields) {
    return ((fields & kMemFields) ? 1u : 0u) | ((fields & kAuxFields) ? 2u : 0u);
}

}  // namespace

int field_of_index(const Params& params, int index, int* bit_in_field) {
    // Compared output vector: request, address, enables, write data, auxiliary outputs.
    const int widths[5] = {1, params.addr_w, 4, 32, params.aux_w};
    int base = 0;
    for (int field = 0; field < 5; ++field) {
        if (index < base + widths[field]) {
            *bit_in_field = index - base;
            return field;
        }
        base += widths[field];
    }
    *bit_in_field = 0;
    return -1;
}

uint32_t compare_fields(const CoreOut& pri, const CoreOut& shd) {
    // Compare groups: address and enables need both requests, write data both writes.
    const bool both_req = pri.req && shd.req;
    const bool both_write = both_req && pri.we != 0 && shd.we != 0;
    uint32_t fields = 0;
    if (pri.req != shd.req) fields |= 1u << kFieldReq;
    if (both_req && pri.addr != shd.addr) fields |= 1u << kFieldAddr;
    if (both_req && pri.we != shd.we) fields |= 1u << kFieldWe;
    if (both_write && pri.wdata != shd.wdata) fields |= 1u << kFieldWdata;
    if (pri.aux != shd.aux) fields |= 1u << kFieldAux;
    return fields;
}

uint32_t inverted_fields(const CoreOut& pri, const CoreOut& shd, int field, int bit, bool* qualified) {
    const uint32_t real_fields = compare_fields(pri, shd);
    const bool both_req = pri.req && shd.req;
    const bool both_write = both_req && pri.we != 0 && shd.we != 0;
    CoreOut inverted = pri;
    *qualified = false;
    switch (field) {
    case kFieldReq: *qualified = true; inverted.req = !pri.req; break;
    case kFieldAddr: *qualified = both_req; inverted.addr ^= 1u << bit; break;
    case kFieldWe: *qualified = both_req; inverted.we ^= 1u << bit; break;
    case kFieldWdata: *qualified = both_write; inverted.wdata ^= 1u << bit; break;
    case kFieldAux: *qualified = true; inverted.aux ^= 1u << bit; break;
    default: return real_fields;
    }
    if (!*qualified) return real_fields;
    // Qualification stays that of the un-inverted values: only the chosen field can change, so
    // recompute that field alone.
    const uint32_t field_bit = 1u << field;
    return (real_fields & ~field_bit) | (compare_fields(inverted, shd) & field_bit);
}

Model::Model(const Params& params) : params_(params) {
    in_line_.assign(params_.delay, 0);
    out_line_.assign(params_.delay, CoreOut());
}

CoreOut Model::mask(const CoreOut& out) const {
    CoreOut masked = out;
    masked.addr &= uint32_t(width_mask(params_.addr_w));
    masked.we &= 0xF;
    masked.aux &= uint32_t(width_mask(params_.aux_w));
    return masked;
}

CoreOut Model::delayed_primary(const Inputs& in) const {
    return params_.delay == 0 ? mask(in.pri) : out_line_.back();
}

uint32_t Model::read_register(uint32_t offset, bool* mapped) const {
    *mapped = true;
    const bool recorded = (status_ & kStatusMismatch) != 0;
    switch (offset) {
    case kRegId: return kIdValue;
    case kRegConfig:
        return uint32_t(params_.delay) | (uint32_t(params_.aux_w) << 8) |
               (uint32_t(params_.addr_w) << 16) | (uint32_t(params_.count_w) << 24);
    case kRegCtrl: return ctrl_;
    case kRegStatus: return status_;
    case kRegCount: return uint32_t(count_);
    case kRegFirstInfo:
        if (!recorded) return 0;
        return rec_fields_ | (groups_of(rec_fields_) << 8) | (uint32_t(rec_pri_req_) << 16) |
               (uint32_t(rec_shd_req_) << 17);
    case kRegFirstStamp: return recorded ? rec_stamp_ : 0;
    case kRegFirstPriAddr: return recorded ? rec_pri_addr_ : 0;
    case kRegFirstShdAddr: return recorded ? rec_shd_addr_ : 0;
    case kRegInject:
        return inj_index_ | (uint32_t(inj_pending_) << 8) | (inj_only_a_ ? kInjOnlyA : 0) |
               (inj_only_b_ ? kInjOnlyB : 0) | (inj_fields_ << 16);
    case kRegCycle: return cycle_;
    case kRegCheck: return check_value();
    default: *mapped = false; return 0;
    }
}

uint32_t Model::check_value() const {
    // Registers, CHECK: unit A [5:0], unit B [13:8] shown active high, the pair [17:16].
    return res_a_fields_ | (uint32_t(res_a_any_) << 5) | (res_b_fields_ << 8) | (uint32_t(res_b_any_) << 13) |
           (uint32_t(pair_p_) << 16) | (uint32_t(pair_n_) << 17);
}

Outputs Model::eval(const Inputs& in) const {
    Outputs out;
    const uint64_t in_mask = width_mask(params_.in_w);
    // Delay lines: with DELAY 0 the input line is a wire.
    out.shd_in = params_.delay == 0 ? (in.pri_in & in_mask) : in_line_.back();
    // Detection: mismatch and mismatch_fields are unit A's result flops.
    out.mismatch_fields = res_a_fields_;
    out.mismatch = res_a_any_;
    out.lockstep_error = (status_ & kStatusError) != 0;
    out.lockstep_error_p = pair_p_;
    out.lockstep_error_n = pair_n_;
    // Registers: zero wait states; data and error only in the access phase.
    out.pready = true;
    const bool access = in.psel && in.penable;
    bool mapped = false;
    const uint32_t value = read_register(in.paddr & 0xFFC, &mapped);
    out.pslverr = access && !mapped;
    out.prdata = (access && !in.pwrite && mapped) ? value : 0;
    return out;
}

void Model::edge(const Inputs& in) {
    const uint64_t in_mask = width_mask(params_.in_w);
    if (in.rst) {
        // Reset and idle: every flop; the record fields are read as zero instead.
        in_line_.assign(params_.delay, 1ull << kInResetBit);
        out_line_.assign(params_.delay, CoreOut());
        warm_ = 0;
        ctrl_ = kCtrlReset;
        status_ = 0;
        count_ = 0;
        cycle_ = 0;
        inj_pending_ = false;
        inj_index_ = 0;
        inj_only_a_ = false;
        inj_only_b_ = false;
        inj_fields_ = 0;
        res_a_fields_ = 0;
        res_a_any_ = false;
        res_a_real_ = 0;
        res_b_fields_ = 0;
        res_b_any_ = false;
        res_b_real_ = 0;
        single_applied_ = false;
        pair_p_ = false;
        pair_n_ = true;
        return;
    }
    const CoreOut pri = delayed_primary(in);
    const CoreOut shd = mask(in.shd);
    const bool armed_now = warm_ == params_.delay;

    // Compare groups: real fields D, and test fields I with the pending bit inverted where it
    // is compared (Self-test); each unit inverts only if it is chosen.
    const uint32_t real_fields = compare_fields(pri, shd);
    uint32_t inverted = real_fields;
    bool applied = false;
    int inj_field = -1;
    if (inj_pending_ && armed_now) {
        int bit = 0;
        inj_field = field_of_index(params_, int(inj_index_), &bit);
        bool qualified = false;
        const uint32_t fields = inverted_fields(pri, shd, inj_field, bit, &qualified);
        if (qualified) {
            applied = true;
            inverted = fields;
        }
    }
    const bool single_unit = inj_only_a_ || inj_only_b_;
    const bool mask_a = inj_pending_ && !inj_only_b_;
    const bool mask_b = inj_pending_ && !inj_only_a_;
    const uint32_t test_a = mask_a ? inverted : real_fields;
    const uint32_t test_b = mask_b ? inverted : real_fields;
    const uint32_t ctrl_now = ctrl_;
    const uint32_t enables = ((ctrl_now & kCtrlMemEn) ? kMemFields : 0) |
                             ((ctrl_now & kCtrlAuxEn) ? kAuxFields : 0);
    // Redundant compare: both units gate alike (compare_on is armed with rst low).
    const uint32_t real_a = armed_now ? (real_fields & enables) : 0;
    const uint32_t test_en_a = armed_now ? (test_a & enables) : 0;
    const uint32_t real_b = real_a;
    const uint32_t test_en_b = armed_now ? (test_b & enables) : 0;

    // Cross-check of the registered results of the cycle before.
    const bool disagree = res_a_fields_ != res_b_fields_ || res_a_any_ != res_b_any_ || res_a_real_ != res_b_real_;
    const bool cmp_fault = disagree;
    const bool cmp_fault_error = cmp_fault && (!single_applied_ || (ctrl_now & kCtrlInjErr));

    // Registers: the writes of this cycle act first.
    const bool access = in.psel && in.penable;
    const uint32_t offset = in.paddr & 0xFFC;
    bool inject_written = false;
    bool inject_arm = false;
    bool error_cleared = false;
    if (access && in.pwrite) {
        switch (offset) {
        case kRegCtrl: ctrl_ = in.pwdata & 0x7; break;
        case kRegStatus:
            status_ &= ~(in.pwdata & kStatusAll);
            error_cleared = (in.pwdata & kStatusError) != 0;
            break;
        case kRegCount: count_ = 0; break;
        case kRegInject:
            if (in.pwdata & kInjArm) {
                const uint32_t index = in.pwdata & 0x7F;
                const bool only_a = (in.pwdata & kInjOnlyA) != 0;
                const bool only_b = (in.pwdata & kInjOnlyB) != 0;
                if (index < uint32_t(params_.cmp_w()) && !(only_a && only_b)) {
                    inject_written = true;
                    inject_arm = true;
                    inj_index_ = index;
                    inj_only_a_ = only_a;
                    inj_only_b_ = only_b;
                }
            } else {
                inject_written = true;
                inject_arm = false;
            }
            break;
        default: break;
        }
    }

    // Detection, first-mismatch record and count: then the events of this cycle.
    const bool real_event = real_a != 0;
    const bool injected_event = applied && (((test_en_a | test_en_b) >> inj_field) & 1u);
    const bool inj_error = injected_event && (ctrl_now & kCtrlInjErr);
    if (real_event) {
        if (!(status_ & kStatusMismatch)) {
            rec_fields_ = real_a;
            rec_pri_req_ = pri.req;
            rec_shd_req_ = shd.req;
            rec_pri_addr_ = pri.addr;
            rec_shd_addr_ = shd.addr;
            rec_stamp_ = cycle_;
            status_ |= kStatusMismatch;
        }
        const uint64_t count_max = width_mask(params_.count_w);
        if (count_ < count_max) ++count_;
    }
    if (injected_event) status_ |= kStatusInjected;
    if (real_event || inj_error || cmp_fault_error) status_ |= kStatusError;
    if (cmp_fault) status_ |= kStatusCmpFault;
    if (applied) inj_fields_ = test_en_a | test_en_b;
    if (inject_written) {
        inj_pending_ = inject_arm;
    } else if (applied) {
        inj_pending_ = false;
    }
    single_applied_ = applied && single_unit;
    res_a_fields_ = real_a | test_en_a;
    res_a_any_ = res_a_fields_ != 0;
    res_a_real_ = real_a;
    res_b_fields_ = real_b | test_en_b;
    res_b_any_ = res_b_fields_ != 0;
    res_b_real_ = real_b;

    // Two-rail error pair: its own copy of the error, real events from unit B.
    const bool pair_error_now = pair_p_ == pair_n_;
    const bool pair_error_next = (pair_error_now && !error_cleared) || real_b != 0 || inj_error || cmp_fault_error;
    pair_p_ = !pair_p_;
    pair_n_ = pair_error_next ? pair_p_ : !pair_p_;

    if (warm_ < params_.delay) ++warm_;
    ++cycle_;
    if (params_.delay > 0) {
        in_line_.push_front(in.pri_in & in_mask);
        in_line_.pop_back();
        out_line_.push_front(mask(in.pri));
        out_line_.pop_back();
    }
}

}  // namespace kl
