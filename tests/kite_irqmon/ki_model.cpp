// Reference model of kite_irqmon: line measurement states, statistics, alarm, APB registers.
#include "ki_model.h"

#include <algorithm>

namespace ki {

namespace {
uint32_t sat_add(uint32_t value, uint64_t add, uint32_t max) {
    const uint64_t sum = uint64_t(value) + add;
    return sum > max ? max : static_cast<uint32_t>(sum);
}
}  // namespace

KiModel::KiModel(const KiParams& params) : params_(params) { reset(); }

void KiModel::clear_stats() {
    for (int line = 0; line < kLines; ++line) {
        line_count_[line] = 0;
        line_max_[line] = 0;
    }
    last_ = 0;
    min_ = params_.cnt_max();
    max_ = 0;
    sum_ = 0;
    count_ = 0;
    service_last_ = 0;
    service_max_ = 0;
    withdrawn_ = 0;
    unanswered_ = 0;
    for (auto& bin : hist_) bin = 0;
}

void KiModel::reset() {
    out_ = KiOutputs();
    for (auto& line : lines_) line = Line();
    alarm_en_ = false;
    limit_ = params_.cnt_max();
    threshold_ = params_.cnt_max();
    bin_width_ = kBinWidthReset;
    status_ = 0;
    first_line_ = 0;
    first_kind_ = 0;
    first_latency_ = 0;
    first_stamp_ = 0;
    stamp_ = 0;
    previous_ = 0;
    line_en_ = params_.line_mask();
    line_alarm_ = 0;
    for (int line = 0; line < kLines; ++line) line_threshold_[line] = line < params_.irq_w ? params_.cnt_max() : 0;
    clear_stats();
}

int KiModel::bin_of(uint32_t latency) const {
    int bin = 0;
    for (int edge = 1; edge < kBins; ++edge) {
        if (uint64_t(latency) >= uint64_t(edge) * bin_width_) ++bin;
    }
    return bin;
}

bool KiModel::mapped(uint32_t offset) const {
    offset &= 0xFFC;
    if (offset < kOffHistBase) return offset <= kOffFirstStamp;
    if (offset < kOffMapEnd) return true;
    if (offset == kOffLineEn || offset == kOffLineAlarm) return true;
    return offset >= kOffLineThresholdBase && offset < kOffLineThresholdEnd;
}

uint32_t KiModel::read_reg(uint32_t offset) const {
    offset &= 0xFFC;
    if (offset >= kOffHistBase && offset < kOffLineBase) return hist_[(offset - kOffHistBase) / 4];
    if (offset >= kOffLineBase && offset < kOffMapEnd) {
        const int line = static_cast<int>((offset - kOffLineBase) / 8);
        if (line >= params_.irq_w) return 0;
        return (offset & 4) ? line_max_[line] : line_count_[line];
    }
    if (offset >= kOffLineThresholdBase && offset < kOffLineThresholdEnd) {
        return line_threshold_[(offset - kOffLineThresholdBase) / 4];
    }
    switch (offset) {
    case kOffLineEn: return line_en_;
    case kOffLineAlarm: return line_alarm_;
    case kOffId: return kIdValue;
    case kOffConfig: return uint32_t(params_.irq_w) | (uint32_t(params_.cnt_w) << 8);
    case kOffCtrl: return alarm_en_ ? kCtrlAlarmEn : 0;
    case kOffStatus: {
        uint32_t value = status_;
        for (int line = 0; line < params_.irq_w; ++line) {
            if (lines_[line].state == LineState::kWait) value |= 1u << (kStatusPendingLsb + line);
        }
        return value;
    }
    case kOffCmd: return 0;
    case kOffLimit: return limit_;
    case kOffThreshold: return threshold_;
    case kOffBinWidth: return bin_width_;
    case kOffStamp: return stamp_;
    case kOffLast: return last_;
    case kOffMin: return min_;
    case kOffMax: return max_;
    case kOffSum: return sum_;
    case kOffCount: return count_;
    case kOffServiceLast: return service_last_;
    case kOffServiceMax: return service_max_;
    case kOffWithdrawn: return withdrawn_;
    case kOffUnanswered: return unanswered_;
    case kOffFirstInfo: return first_line_ | (first_kind_ << kFirstKindBit);
    case kOffFirstLatency: return first_latency_;
    case kOffFirstStamp: return first_stamp_;
    default: return 0;
    }
}

void KiModel::step(const KiInputs& in) {
    events_.clear();
    const uint64_t this_cycle = cycle_++;
    if (in.rst) {
        reset();
        return;
    }
    const uint32_t cnt_max = params_.cnt_max();
    const uint32_t addr_mask = params_.addr_w >= 32 ? 0xFFFFFFFFu : (1u << params_.addr_w) - 1;
    const bool fetch = in.mon_req && in.mon_grant && (in.mon_we & 0xF) == 0 &&
                       (in.mon_addr & addr_mask) == params_.vector_addr;

    // Line measurements, from this cycle's state, inputs and LIMIT.
    bool latency_alarm = false;
    bool unanswered_alarm = false;
    int record_line = -1;
    uint32_t record_kind = 0;
    uint32_t record_latency = 0;
    uint32_t latency_lines = 0;
    uint32_t unanswered_lines = 0;
    Line next_lines[kLines];
    for (int index = 0; index < params_.irq_w; ++index) {
        const Line& line = lines_[index];
        Line next = line;
        const bool high = (in.irq >> index) & 1;
        const bool rise = high && !((previous_ >> index) & 1);
        bool alarm = false;
        uint32_t alarm_kind = 0;
        if (!((line_en_ >> index) & 1)) {
            // Disabled: no event of any kind, a measurement in flight is dropped.
            next_lines[index] = Line();
            continue;
        }
        switch (line.state) {
        case LineState::kIdle:
            if (rise) {
                if (limit_ == 0) {
                    events_.push_back({EventKind::kUnanswered, index, 0, this_cycle});
                    next.state = LineState::kOverdue;
                    next.count = 0;
                    alarm = true;
                    alarm_kind = 1;
                    unanswered_alarm = true;
                    unanswered_lines |= 1u << index;
                } else {
                    next.state = LineState::kWait;
                    next.count = 1;
                }
            }
            break;
        case LineState::kWait:
            if (!high) {
                events_.push_back({EventKind::kWithdrawn, index, line.count, this_cycle});
                next.state = LineState::kIdle;
                next.count = 0;
            } else if (fetch && line.count <= limit_) {
                events_.push_back({EventKind::kAnswered, index, line.count, this_cycle});
                next.state = LineState::kServe;
                next.count = 1;
                if (line.count > line_threshold_[index]) {
                    alarm = true;
                    alarm_kind = 0;
                    latency_alarm = true;
                    latency_lines |= 1u << index;
                }
            } else if (line.count >= limit_) {
                events_.push_back({EventKind::kUnanswered, index, line.count, this_cycle});
                next.state = LineState::kOverdue;
                next.count = 0;
                alarm = true;
                alarm_kind = 1;
                unanswered_alarm = true;
                unanswered_lines |= 1u << index;
            } else {
                next.count = std::min(line.count + 1, cnt_max);
            }
            break;
        case LineState::kServe:
            if (!high) {
                events_.push_back({EventKind::kServed, index, line.count, this_cycle});
                next.state = LineState::kIdle;
                next.count = 0;
            } else {
                next.count = std::min(line.count + 1, cnt_max);
            }
            break;
        case LineState::kOverdue:
            if (!high) {
                next.state = LineState::kIdle;
                next.count = 0;
            }
            break;
        }
        if (alarm && record_line < 0) {
            record_line = index;
            record_kind = alarm_kind;
            record_latency = line.state == LineState::kIdle ? 0 : line.count;
        }
        next_lines[index] = next;
    }

    // APB decode of this cycle.
    const bool setup = in.psel && !in.penable;
    const bool write = in.psel && in.penable && in.pwrite;
    const uint32_t offset = in.paddr & 0xFFC;
    const bool clear_cmd = write && offset == kOffCmd && (in.pwdata & kCmdClearStats);
    const uint32_t status_w1c = (write && offset == kOffStatus) ? (in.pwdata & 7u) : 0;
    const uint32_t line_mask = params_.line_mask();
    const uint32_t line_alarm_mask = line_mask | (line_mask << kLineAlarmUnansweredLsb);
    const uint32_t line_alarm_w1c = (write && offset == kOffLineAlarm) ? (in.pwdata & line_alarm_mask) : 0;

    KiOutputs next_out;
    next_out.pready = true;
    next_out.prdata = (setup && !in.pwrite) ? read_reg(offset) : 0;
    next_out.pslverr = setup && !mapped(offset);
    next_out.alarm_irq = alarm_en_ && (status_ & (kStatusLatency | kStatusUnanswered)) != 0;

    // Statistics.
    if (clear_cmd) {
        clear_stats();
    } else {
        for (const auto& event : events_) {
            switch (event.kind) {
            case EventKind::kAnswered:
                line_count_[event.line] = sat_add(line_count_[event.line], 1, cnt_max);
                line_max_[event.line] = std::max(line_max_[event.line], event.value);
                last_ = event.value;   // events are in line order: the highest line is last
                min_ = std::min(min_, event.value);
                max_ = std::max(max_, event.value);
                sum_ = sat_add(sum_, event.value, params_.sum_max());
                count_ = sat_add(count_, 1, cnt_max);
                hist_[bin_of(event.value)] = sat_add(hist_[bin_of(event.value)], 1, cnt_max);
                break;
            case EventKind::kWithdrawn: withdrawn_ = sat_add(withdrawn_, 1, cnt_max); break;
            case EventKind::kUnanswered: unanswered_ = sat_add(unanswered_, 1, cnt_max); break;
            case EventKind::kServed:
                service_last_ = event.value;
                service_max_ = std::max(service_max_, event.value);
                break;
            }
        }
    }

    // Alarm status (set wins over clear) and the first-alarm record.
    uint32_t status_next = status_ & ~status_w1c;
    if (latency_alarm) status_next |= kStatusLatency;
    if (unanswered_alarm) status_next |= kStatusUnanswered;
    const bool record_valid = (status_ & kStatusRecord) != 0;
    const bool record_clear = (status_w1c & kStatusRecord) != 0;
    if (record_line >= 0 && (!record_valid || record_clear)) {
        status_next |= kStatusRecord;
        first_line_ = static_cast<uint32_t>(record_line);
        first_kind_ = record_kind;
        first_latency_ = record_latency;
        first_stamp_ = stamp_;
    } else if (record_clear) {
        first_line_ = 0;
        first_kind_ = 0;
        first_latency_ = 0;
        first_stamp_ = 0;
    }
    status_ = status_next;
    line_alarm_ = (line_alarm_ & ~line_alarm_w1c) | latency_lines | (unanswered_lines << kLineAlarmUnansweredLsb);

    // Register writes other than STATUS and CMD.
    if (write) {
        switch (offset) {
        case kOffCtrl: alarm_en_ = (in.pwdata & kCtrlAlarmEn) != 0; break;
        case kOffLimit: limit_ = in.pwdata & cnt_max; break;
        case kOffThreshold:
            threshold_ = in.pwdata & cnt_max;
            for (int line = 0; line < params_.irq_w; ++line) line_threshold_[line] = threshold_;
            break;
        case kOffBinWidth: bin_width_ = in.pwdata & cnt_max; break;
        case kOffLineEn: line_en_ = in.pwdata & line_mask; break;
        default:
            if (offset >= kOffLineThresholdBase && offset < kOffLineThresholdEnd) {
                const int line = static_cast<int>((offset - kOffLineThresholdBase) / 4);
                if (line < params_.irq_w) line_threshold_[line] = in.pwdata & cnt_max;
            }
            break;
        }
    }

    for (int index = 0; index < params_.irq_w; ++index) lines_[index] = next_lines[index];
    previous_ = in.irq & line_mask;
    ++stamp_;
    out_ = next_out;
}

}  // namespace ki
