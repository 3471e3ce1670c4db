// Cycle-based reference model of kite_irqmon, written from its specification
// (*kite-irqmon interrupt-latency monitor: specification*).
#pragma once
#include <cstdint>
#include <vector>

namespace ki {

struct KiParams {
    int irq_w = 4;
    int addr_w = 30;
    uint32_t vector_addr = 15;
    int cnt_w = 16;
    uint32_t cnt_max() const { return (1u << cnt_w) - 1; }
    uint32_t line_mask() const { return (1u << irq_w) - 1; }
    uint32_t sum_max() const { return cnt_w + 8 >= 32 ? 0xFFFFFFFFu : (1u << (cnt_w + 8)) - 1; }
};

// Register byte offsets and fields (specification, Register map).
constexpr uint32_t kOffId = 0x000;
constexpr uint32_t kOffConfig = 0x004;
constexpr uint32_t kOffCtrl = 0x008;
constexpr uint32_t kOffStatus = 0x00C;
constexpr uint32_t kOffCmd = 0x010;
constexpr uint32_t kOffLimit = 0x014;
constexpr uint32_t kOffThreshold = 0x018;
constexpr uint32_t kOffBinWidth = 0x01C;
constexpr uint32_t kOffStamp = 0x020;
constexpr uint32_t kOffLast = 0x024;
constexpr uint32_t kOffMin = 0x028;
constexpr uint32_t kOffMax = 0x02C;
constexpr uint32_t kOffSum = 0x030;
constexpr uint32_t kOffCount = 0x034;
constexpr uint32_t kOffServiceLast = 0x038;
constexpr uint32_t kOffServiceMax = 0x03C;
constexpr uint32_t kOffWithdrawn = 0x040;
constexpr uint32_t kOffUnanswered = 0x044;
constexpr uint32_t kOffFirstInfo = 0x048;
constexpr uint32_t kOffFirstLatency = 0x04C;
constexpr uint32_t kOffFirstStamp = 0x050;
constexpr uint32_t kOffHistBase = 0x060;
constexpr uint32_t kOffLineBase = 0x080;
constexpr uint32_t kOffMapEnd = 0x0C0;
constexpr uint32_t kOffLineEn = 0x100;
constexpr uint32_t kOffLineAlarm = 0x104;
constexpr uint32_t kOffLineThresholdBase = 0x120;
constexpr uint32_t kOffLineThresholdEnd = 0x140;
inline uint32_t off_hist(int bin) { return kOffHistBase + 4u * bin; }
inline uint32_t off_line_count(int line) { return kOffLineBase + 8u * line; }
inline uint32_t off_line_max(int line) { return kOffLineBase + 8u * line + 4u; }
inline uint32_t off_line_threshold(int line) { return kOffLineThresholdBase + 4u * line; }

constexpr uint32_t kIdValue = 0x4B490100u;
constexpr uint32_t kStatusLatency = 1u << 0;
constexpr uint32_t kStatusUnanswered = 1u << 1;
constexpr uint32_t kStatusRecord = 1u << 2;
constexpr int kStatusPendingLsb = 8;
constexpr uint32_t kCtrlAlarmEn = 1u << 0;
constexpr uint32_t kCmdClearStats = 1u << 0;
constexpr int kFirstKindBit = 8;
constexpr int kLineAlarmUnansweredLsb = 8;
constexpr uint32_t kBinWidthReset = 8;
constexpr int kLines = 8;
constexpr int kBins = 8;

enum class LineState { kIdle, kWait, kServe, kOverdue };

struct KiInputs {
    bool rst = false;
    bool mon_req = false;
    uint32_t mon_addr = 0;
    uint32_t mon_we = 0;
    bool mon_grant = false;
    uint32_t irq = 0;
    bool psel = false;
    bool penable = false;
    bool pwrite = false;
    uint32_t paddr = 0;
    uint32_t pwdata = 0;
};

struct KiOutputs {
    bool alarm_irq = false;
    uint32_t prdata = 0;
    bool pready = true;
    bool pslverr = false;
};

enum class EventKind { kAnswered, kWithdrawn, kUnanswered, kServed };

// One measurement event of one line in one cycle; value is the latency, the
// unanswered wait or the service time.
struct KiEvent {
    EventKind kind;
    int line;
    uint32_t value;
    uint64_t cycle;
};

class KiModel {
public:
    explicit KiModel(const KiParams& params);
    // Registered outputs of the current cycle.
    const KiOutputs& outputs() const { return out_; }
    // Clock edge ending the current cycle, with that cycle's inputs.
    void step(const KiInputs& in);
    // Value of a register in the current cycle, as a read would return it.
    uint32_t read_reg(uint32_t offset) const;
    bool mapped(uint32_t offset) const;
    // Events of the last step, and the cycle number (cycles since the model was built).
    const std::vector<KiEvent>& events() const { return events_; }
    uint64_t cycle() const { return cycle_; }
    LineState line_state(int line) const { return lines_[line].state; }
    uint32_t line_threshold(int line) const { return line_threshold_[line]; }
    bool line_enabled(int line) const { return (line_en_ >> line) & 1; }
    const KiParams& params() const { return params_; }

private:
    struct Line {
        LineState state = LineState::kIdle;
        uint32_t count = 0;   // wait count (t - r) in WAIT, service count (t - f) in SERVE
    };
    void reset();
    void clear_stats();
    int bin_of(uint32_t latency) const;

    KiParams params_;
    KiOutputs out_;
    Line lines_[kLines];
    // Control and status.
    bool alarm_en_ = false;
    uint32_t limit_ = 0;
    uint32_t threshold_ = 0;
    uint32_t bin_width_ = 0;
    uint32_t status_ = 0;   // bits 2..0
    uint32_t first_line_ = 0;
    uint32_t first_kind_ = 0;
    uint32_t first_latency_ = 0;
    uint32_t first_stamp_ = 0;
    uint32_t stamp_ = 0;
    // Release 1.0: previous samples, per-line enable, thresholds and alarm bits.
    uint32_t previous_ = 0;
    uint32_t line_en_ = 0;
    uint32_t line_alarm_ = 0;
    uint32_t line_threshold_[kLines] = {};
    // Statistics.
    uint32_t line_count_[kLines] = {};
    uint32_t line_max_[kLines] = {};
    uint32_t last_ = 0;
    uint32_t min_ = 0;
    uint32_t max_ = 0;
    uint32_t sum_ = 0;
    uint32_t count_ = 0;
    uint32_t service_last_ = 0;
    uint32_t service_max_ = 0;
    uint32_t withdrawn_ = 0;
    uint32_t unanswered_ = 0;
    uint32_t hist_[kBins] = {};

    std::vector<KiEvent> events_;
    uint64_t cycle_ = 0;
};

}  // namespace ki
