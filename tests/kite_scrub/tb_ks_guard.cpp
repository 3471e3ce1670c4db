// kite_guard above kite_scrub: the GCD routine on the instruction-set model and bring-up
// traffic through the guard, single-bit errors injected in the RAM before and during the run.
// Both blocks are compared with their reference models every cycle; the program's results,
// the bring-up reads and the scrubber's counts are checked against independent expectations.
#include <chrono>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <memory>
#include <numeric>
#include <sstream>
#include <string>
#include <vector>

#include "Vks_guard_top.h"
#include "drivers.h"
#include "kg_model.h"
#include "ks_code.h"
#include "ks_model.h"
#include "ks_ram.h"
#include "verilated.h"

#ifndef HARNESS_CASES_DIR
#define HARNESS_CASES_DIR "tests/cases"
#endif

namespace {

int g_rand_reset = 2;
uint64_t g_seed = 0;
int g_figure_failures = 0;

void figure(const char* name, double value, const char* unit, bool pass) {
    std::printf("FIGURE %-58s %14.3f %-8s %s\n", name, value, unit, pass ? "PASS" : "FAIL");
    if (!pass) ++g_figure_failures;
}

constexpr uint32_t kTableBase = 0x1000;
constexpr uint32_t kResultBase = 0x1800;
constexpr uint32_t kChecksumAddr = 0x17FC;
constexpr uint32_t kDoneAddr = 0x17F8;
// RAM words of the bring-up traffic, clear of the routine's code and data.
constexpr uint32_t kDbgWordLo = 0x1C00 >> 2;
constexpr uint32_t kDbgWordHi = 0x1FFC >> 2;

class GuardBench {
public:
    explicit GuardBench(uint64_t seed)
        : ram(ks::Params().words(), seed * 31 + 3), core(new tb::IdleCore()), shadow(ks::Params().words()),
          known(ks::Params().words()), scrub_params_(), guard_model_(KgParams()), scrub_model_(scrub_params_),
          context_(new VerilatedContext()) {
        context_->randReset(g_rand_reset);
        context_->randSeed(static_cast<int>((seed * 1000003u + g_seed) & 0x7FFFFFFF));
        top_.reset(new Vks_guard_top(context_.get(), "top"));
    }
    ~GuardBench() { top_->final(); }

    ks::Ram13 ram;
    std::unique_ptr<tb::CoreDriver> core;
    tb::DbgHost dbg;
    std::vector<uint32_t> shadow;
    std::vector<uint8_t> known;
    bool rst = true;
    uint64_t cycle = 0;
    uint64_t ce_expected = 0;
    uint64_t ue_expected = 0;
    uint64_t core_lanes_corrected = 0;
    std::function<void()> on_cycle;
    // One APB transfer at a time: address, write, data, and its callback.
    struct Apb {
        bool active = false;
        int phase = 0;
        bool write = false;
        uint32_t addr = 0;
        uint32_t wdata = 0;
        std::function<void(uint32_t)> done;
    } apb;

    const ks::Model& scrub_model() const { return scrub_model_; }
    const ks::Decision& decision() const { return decision_; }
    bool init_done() const { return top_->init_done; }
    uint32_t port_word() const { return top_->m_ram_addr; }

    bool fail(const std::string& why) {
        if (error_.empty()) {
            error_ = "guard_gcd_scrub: FAIL at cycle " + std::to_string(cycle) + ": " + why;
            std::printf("%s\n", error_.c_str());
        }
        return false;
    }
    bool failed() const { return !error_.empty(); }

    int lane_errors(uint32_t word, int lane) const {
        const uint16_t intended = ks::encode(static_cast<uint8_t>(shadow[word] >> (8 * lane)));
        return __builtin_popcount(uint32_t(ram.lane(word, lane) ^ intended));
    }
    void load_word(uint32_t word, uint32_t data) {
        for (int lane = 0; lane < ks::kLanes; ++lane) {
            ram.set_lane(word, lane, ks::encode(static_cast<uint8_t>(data >> (8 * lane))));
        }
        shadow[word] = data;
        known[word] = 0xF;
    }
    uint32_t ram_data(uint32_t byte_addr) const {
        uint32_t value = 0;
        for (int lane = 0; lane < ks::kLanes; ++lane) {
            value |= uint32_t(ks::decode(ram.lane(byte_addr >> 2, lane)).data) << (8 * lane);
        }
        return value;
    }
    uint64_t error_lanes() const {
        uint64_t count = 0;
        for (uint32_t word = 0; word < shadow.size(); ++word) {
            for (int lane = 0; lane < ks::kLanes; ++lane) count += lane_errors(word, lane) != 0;
        }
        return count;
    }
    bool apb_access(bool write, uint32_t addr, uint32_t wdata, uint32_t* rdata) {
        bool done = false;
        apb = Apb();
        apb.active = true;
        apb.phase = 1;
        apb.write = write;
        apb.addr = addr;
        apb.wdata = wdata;
        apb.done = [&](uint32_t value) {
            if (rdata) *rdata = value;
            done = true;
        };
        for (int i = 0; i < 10 && !done; ++i) {
            if (!step()) return false;
        }
        return done || fail("APB transfer did not finish");
    }
    bool run(uint64_t cycles) {
        for (uint64_t i = 0; i < cycles; ++i) {
            if (!step()) return false;
        }
        return true;
    }
    template <typename Until>
    bool run_until(uint64_t limit, Until until) {
        for (uint64_t i = 0; i < limit; ++i) {
            if (!step()) return false;
            if (until()) return true;
        }
        return fail("timed out waiting for a condition");
    }

    bool step() {
        if (failed()) return false;
        KgInputs gin;
        gin.rst = rst;
        const bool response_now = response_next_ && !rst;
        dbg.prepare(cycle, response_now);
        const tb::CoreRequest creq = core->request();
        gin.core_req = creq.valid;
        gin.core_addr = creq.addr & 0x3FFFFFFFu;
        gin.core_we = creq.we & 0xF;
        gin.core_wdata = creq.wdata;
        dbg.request(gin);
        top_->clk = 0;
        top_->rst = rst;
        top_->boot_done = 0;
        top_->s_core_req = gin.core_req;
        top_->s_core_addr_next = gin.core_addr;
        top_->s_core_we_next = gin.core_we;
        top_->s_core_wdata = gin.core_wdata;
        top_->s_dbg_req = gin.dbg_req;
        top_->s_dbg_addr = gin.dbg_addr;
        top_->s_dbg_we = gin.dbg_we;
        top_->s_dbg_wdata = gin.dbg_wdata;
        ks::Inputs sin;
        sin.rst = rst;
        if (apb.active && !rst) {
            sin.psel = true;
            sin.penable = apb.phase == 2;
            sin.pwrite = apb.write;
            sin.paddr = apb.addr;
            sin.pwdata = apb.write ? apb.wdata : 0;
        }
        top_->s_apb_psel = sin.psel;
        top_->s_apb_penable = sin.penable;
        top_->s_apb_pwrite = sin.pwrite;
        top_->s_apb_paddr = sin.paddr;
        top_->s_apb_pwdata = sin.pwdata;
        sin.ram_rdata = ram.rdata();
        top_->m_ram_rdata = sin.ram_rdata;
        top_->m_ram_grant = 0;
        top_->eval();
        bool grant = ram.grant(top_->m_ram_req, top_->m_ram_addr, top_->m_ram_we, top_->m_ram_wdata);
        // Before the first reset edge the state is arbitrary; the RAM performs nothing.
        if (!compare_on_) grant = false;
        sin.ram_grant = grant;
        top_->m_ram_grant = grant;
        top_->eval();

        // The guard against its model, with the memory answer as the scrubber gives it.
        gin.mem_grant = top_->obs_guard_grant;
        gin.mem_rdata = top_->obs_guard_rdata;
        const KgOutputs gexp = guard_model_.eval(gin);
        sin.mem_req = top_->obs_scrub_req;
        sin.mem_addr = top_->obs_guard_addr & (scrub_params_.words() - 1);
        sin.mem_we = top_->obs_guard_we;
        sin.mem_wdata = top_->obs_guard_wdata;
        const ks::Outputs sexp = scrub_model_.eval(sin);
        decision_ = scrub_model_.decide(sin);
        if (compare_on_) {
            std::ostringstream diff;
            auto field = [&](const char* name, uint64_t expected, uint64_t actual) {
                if (expected != actual) {
                    diff << " " << name << " model 0x" << std::hex << expected << " design 0x" << actual << std::dec;
                }
            };
            field("s_core_grant", gexp.core_grant, top_->s_core_grant);
            field("s_core_pause", gexp.core_pause, top_->s_core_pause);
            field("s_core_rdata", gexp.core_rdata, top_->s_core_rdata);
            field("s_dbg_grant", gexp.dbg_grant, top_->s_dbg_grant);
            field("s_dbg_rvalid", gexp.dbg_rvalid, top_->s_dbg_rvalid);
            field("s_dbg_rdata", gexp.dbg_rdata, top_->s_dbg_rdata);
            field("s_dbg_rresp", gexp.dbg_rresp, top_->s_dbg_rresp);
            field("guard m_mem_req", gexp.mem_req, top_->obs_guard_req);
            field("guard m_mem_addr", gexp.mem_addr, top_->obs_guard_addr);
            field("guard m_mem_we", gexp.mem_we, top_->obs_guard_we);
            field("guard m_mem_wdata", gexp.mem_wdata, top_->obs_guard_wdata);
            field("fault", gexp.fault, top_->fault);
            field("fault_code", gexp.fault_code, top_->fault_code);
            field("trace_frozen", gexp.trace_frozen, top_->trace_frozen);
            field("s_mem_grant", sexp.mem_grant, top_->obs_scrub_grant);
            field("s_mem_rdata", sexp.mem_rdata, top_->obs_scrub_rdata);
            field("s_mem_rerr", sexp.mem_rerr, top_->obs_scrub_rerr);
            field("m_ram_req", sexp.ram_req, top_->m_ram_req);
            field("m_ram_addr", sexp.ram_addr, top_->m_ram_addr);
            field("m_ram_we", sexp.ram_we, top_->m_ram_we);
            field("m_ram_wdata", sexp.ram_wdata, top_->m_ram_wdata);
            field("init_done", sexp.init_done, top_->init_done);
            field("irq_uncorrectable", sexp.irq_uncorrectable, top_->irq_uncorrectable);
            field("irq_correctable", sexp.irq_correctable, top_->irq_correctable);
            field("irq_pass", sexp.irq_pass, top_->irq_pass);
            field("s_apb_prdata", sexp.prdata, top_->s_apb_prdata);
            field("s_apb_pready", sexp.pready, top_->s_apb_pready);
            field("s_apb_pslverr", sexp.pslverr, top_->s_apb_pslverr);
            if (!diff.str().empty()) return fail("outputs differ:" + diff.str());
        }
        dbg.observe(cycle, top_->s_dbg_rvalid && !rst, top_->s_dbg_rdata, top_->s_dbg_rresp,
                    top_->s_dbg_grant && !rst, top_->s_core_pause);
        if (!dbg.error.empty()) return fail(dbg.error);
        if (on_cycle) on_cycle();
        if (failed()) return false;

        // Clock edge.
        const bool core_grant = top_->s_core_grant;
        const uint32_t core_rdata = top_->s_core_rdata;
        const bool granted = top_->m_ram_req && grant;
        const uint32_t word = top_->m_ram_addr;
        const uint8_t we = top_->m_ram_we;
        const uint64_t wdata = top_->m_ram_wdata;
        const bool apb_access_phase = apb.active && apb.phase == 2 && !rst;
        const uint32_t prdata = top_->s_apb_prdata;
        top_->clk = 1;
        top_->eval();
        context_->timeInc(1);
        guard_model_.step(gin);
        if (compare_on_) edge_checks(granted, word, we, wdata, sin);
        scrub_model_.step(sin);
        ram.edge(top_->m_ram_req, word, we, wdata, grant);
        if (apb.active) {
            if (rst) {
                apb.active = false;
            } else if (apb.phase == 1) {
                apb.phase = 2;
            } else if (apb_access_phase) {
                apb.active = false;
                if (apb.done) apb.done(prdata);
            }
        }
        if (rst) {
            compare_on_ = true;
            dbg.on_reset();
            core->on_reset();
        } else {
            core->edge(core_grant, core_rdata);
        }
        ++cycle;
        KgInputs hold = gin;
        hold.core_req = false;
        hold.dbg_req = false;
        response_next_ = guard_model_.eval(hold).dbg_rvalid;
        return !failed();
    }

private:
    // Shadow of the intended data, checks of every write on the RAM port, and the expected
    // error count of every read there (counted at its data phase).
    void edge_checks(bool granted, uint32_t word, uint8_t we, uint64_t wdata, const ks::Inputs& sin) {
        if (read_dph_ && !sin.rst) {
            ce_expected += read_ce_;
            ue_expected += read_ue_;
        }
        read_dph_ = false;
        if (!granted) return;
        if (we != 0) {
            for (int lane = 0; lane < ks::kLanes; ++lane) {
                if (!((we >> lane) & 1)) continue;
                const uint16_t code = ks::lane_of(wdata, lane);
                if (decision_.owner == ks::kOwnerWriteback) {
                    if (((known[word] >> lane) & 1) &&
                        code != ks::encode(static_cast<uint8_t>(shadow[word] >> (8 * lane)))) {
                        fail("write-back overwrote newer data or wrote miscorrected data");
                    }
                    continue;
                }
                const uint8_t data = decision_.owner == ks::kOwnerInit ? 0 : static_cast<uint8_t>(sin.mem_wdata >> (8 * lane));
                if (code != ks::encode(data)) fail("write data not the encoded data");
                shadow[word] = (shadow[word] & ~(0xFFu << (8 * lane))) | (uint32_t(data) << (8 * lane));
                known[word] |= static_cast<uint8_t>(1u << lane);
            }
            return;
        }
        read_ce_ = 0;
        read_ue_ = 0;
        for (int lane = 0; lane < ks::kLanes; ++lane) {
            if (!((known[word] >> lane) & 1)) continue;
            const int errors = lane_errors(word, lane);
            if (errors == 1) ++read_ce_;
            if (errors == 2) ++read_ue_;
            if (errors == 1 && decision_.owner == ks::kOwnerMaster) ++core_lanes_corrected;
        }
        read_dph_ = !sin.rst;
    }

    ks::Params scrub_params_;
    KgModel guard_model_;
    ks::Model scrub_model_;
    ks::Decision decision_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vks_guard_top> top_;
    bool compare_on_ = false;
    bool response_next_ = false;
    bool read_dph_ = false;
    int read_ce_ = 0;
    int read_ue_ = 0;
    std::string error_;
};

std::vector<std::pair<uint32_t, uint32_t>> load_pairs() {
    std::vector<std::pair<uint32_t, uint32_t>> pairs;
    std::ifstream file(std::string(HARNESS_CASES_DIR) + "/gcd_pairs.txt");
    std::string line;
    while (std::getline(file, line)) {
        if (line.empty() || line[0] == '#') continue;
        std::istringstream fields(line);
        uint32_t first = 0, second = 0;
        if (fields >> first >> second) pairs.emplace_back(first, second);
    }
    return pairs;
}

bool guard_gcd_scrub() {
    GuardBench bench(101);
    if (!bench.run(1)) return false;
    bench.rst = false;
    // The system holds the core until the RAM is clean.
    if (!bench.run_until(10000, [&] { return bench.init_done(); })) return false;
    if (!bench.apb_access(true, ks::kRegTiming, 0 | (4u << 16), nullptr)) return false;
    const tb::Listing listing = tb::load_listing(std::string(HARNESS_CASES_DIR) + "/gcd.lst");
    const auto pairs = load_pairs();
    if (listing.words.empty() || pairs.empty()) return bench.fail("cannot read the GCD listing or its pairs");
    for (const auto& word : listing.words) bench.load_word(word.first >> 2, word.second);
    bench.load_word(kTableBase >> 2, static_cast<uint32_t>(pairs.size()));
    for (size_t i = 0; i < pairs.size(); ++i) {
        bench.load_word((kTableBase + 4 + 8 * i) >> 2, pairs[i].first);
        bench.load_word((kTableBase + 8 + 8 * i) >> 2, pairs[i].second);
    }
    bench.load_word(kDoneAddr >> 2, 0);
    ks::Rng rng(102);
    std::vector<uint32_t> image(kDbgWordHi + 1);
    for (uint32_t word = kDbgWordLo; word <= kDbgWordHi; ++word) {
        image[word] = rng.u32();
        bench.load_word(word, image[word]);
    }
    bench.ram.mode = ks::GrantMode::kRandom;
    bench.ram.latency_lo = 0;
    bench.ram.latency_hi = 1;
    // Single-bit errors in code, data and the bring-up words, before and during the run.
    uint64_t flips = 0;
    auto flip_one = [&](uint32_t avoid) {
        const bool dbg_region = rng.chance(0.3);
        const uint32_t word = dbg_region ? rng.range(kDbgWordLo, kDbgWordHi) : rng.range(0x400 >> 2, 0x1900 >> 2);
        const int lane = static_cast<int>(rng.range(0, 3));
        if (word == avoid || bench.lane_errors(word, lane) != 0) return;
        bench.ram.flip(word, lane, static_cast<uint16_t>(1u << rng.range(0, 12)));
        ++flips;
    };
    for (int i = 0; i < 80; ++i) flip_one(0xFFFFFFFFu);
    // Bring-up traffic: reads checked against the host's own image, writes update it.
    uint64_t dbg_reads_ok = 0, dbg_writes = 0;
    bool dbg_on = true;
    static const uint8_t kWrites[] = {0xF, 0x3, 0xC, 0x1, 0x2, 0x4, 0x8};
    bench.dbg.source = [&](tb::DbgAccess& access) {
        if (!dbg_on) return false;
        const uint32_t word = rng.range(kDbgWordLo, kDbgWordHi);
        access = tb::DbgAccess();
        access.addr = word;
        access.gap = rng.range(0, 30);
        if (rng.chance(0.5)) {
            access.we = 0;
            access.done = [&, word](uint32_t rdata, int rresp) {
                if (rresp != tb::kRespOkay || rdata != image[word]) {
                    char text[120];
                    std::snprintf(text, sizeof text, "bring-up read of word 0x%x: 0x%08x resp %d, expected 0x%08x",
                                  word, rdata, rresp, image[word]);
                    bench.fail(text);
                }
                ++dbg_reads_ok;
            };
        } else {
            const uint8_t we = kWrites[rng.range(0, 6)];
            const uint32_t wdata = rng.u32();
            access.we = we;
            access.wdata = wdata;
            access.done = [&, word, we, wdata](uint32_t, int rresp) {
                if (rresp != tb::kRespOkay) bench.fail("bring-up write not OKAY");
                for (int lane = 0; lane < 4; ++lane) {
                    if (we & (1u << lane)) image[word] = (image[word] & ~(0xFFu << (8 * lane))) | (wdata & (0xFFu << (8 * lane)));
                }
                ++dbg_writes;
            };
        }
        return true;
    };
    auto* core = new tb::GcdCore(listing.entry);
    bench.core.reset(core);
    bench.on_cycle = [&] {
        if (rng.chance(0.004)) flip_one(bench.port_word());
    };
    if (!bench.run_until(2000000, [&] { return bench.ram_data(kDoneAddr) == 1 || !core->iss.error().empty(); })) {
        return false;
    }
    if (!core->iss.error().empty()) return bench.fail("GCD core: " + core->iss.error());
    const uint64_t executed = core->iss.executed();
    const uint64_t run_cycles = bench.cycle;
    // Quiet end: no new errors, bring-up traffic drained; the core spins in its halt loop, so
    // the scrub reads are forced ones.
    bench.on_cycle = nullptr;
    dbg_on = false;
    if (!bench.run_until(100000, [&] { return !bench.dbg.busy(); })) return false;
    if (!bench.run(uint64_t(2048) * 5 * 3)) return false;
    uint32_t checksum = 0;
    for (size_t i = 0; i < pairs.size(); ++i) {
        const uint32_t in_a = pairs[i].first, in_b = pairs[i].second;
        const uint32_t divisor = std::gcd(in_a, in_b);
        const uint32_t base = kResultBase + 12 * static_cast<uint32_t>(i);
        const uint32_t want[3] = {divisor, ((divisor & 0xFFFF) << 16) | (in_a & 0xFFFF),
                                  ((divisor & 0xFF) << 24) | ((in_a & 0xFF) << 16) | ((in_b & 0xFF) << 8) |
                                      ((divisor >> 8) & 0xFF)};
        for (int word = 0; word < 3; ++word) {
            if (bench.ram_data(base + 4 * word) != want[word]) return bench.fail("GCD result differs");
        }
        checksum += (divisor & 0xFF) + (divisor & 0xFFFF) + uint32_t(int32_t(int16_t(in_a & 0xFFFF))) +
                    uint32_t(int32_t(int8_t(in_a & 0xFF))) + divisor;
    }
    if (bench.ram_data(kChecksumAddr) != checksum) return bench.fail("GCD read-back checksum differs");
    for (uint32_t word = kDbgWordLo; word <= kDbgWordHi; ++word) {
        if (bench.ram_data(word << 2) != image[word]) return bench.fail("bring-up word differs in RAM");
    }
    uint32_t ce_count = 0, ue_count = 0;
    if (!bench.apb_access(false, ks::kRegCeCount, 0, &ce_count)) return false;
    if (!bench.apb_access(false, ks::kRegUeCount, 0, &ue_count)) return false;
    std::printf("  %llu instructions in %llu cycles, %llu single-bit flips, %llu bring-up reads, %llu writes, "
                "%llu core lanes corrected\n",
                (unsigned long long)executed, (unsigned long long)run_cycles, (unsigned long long)flips,
                (unsigned long long)dbg_reads_ok, (unsigned long long)dbg_writes,
                (unsigned long long)bench.core_lanes_corrected);
    figure("GCD results and checksum through guard and scrubber", 1, "run", true);
    figure("bring-up reads right with errors injected", double(dbg_reads_ok), "reads", dbg_reads_ok > 100);
    figure("CE_COUNT against the bench's count of single-bit errors read", double(ce_count), "lanes",
           ce_count == bench.ce_expected && ce_count > 0);
    figure("UE_COUNT (no double-bit error injected)", double(ue_count), "lanes", ue_count == 0);
    figure("lanes left with an error after three quiet passes", double(bench.error_lanes()), "lanes",
           bench.error_lanes() == 0);
    figure("core read lanes corrected on the fly", double(bench.core_lanes_corrected), "lanes",
           bench.core_lanes_corrected > 0);
    return ce_count == bench.ce_expected && ue_count == 0 && bench.error_lanes() == 0 && dbg_reads_ok > 100 &&
           bench.core_lanes_corrected > 0 && !bench.failed();
}

}  // namespace

int main(int argc, char** argv) {
    Verilated::commandArgs(argc, argv);
    for (int i = 2; i < argc; ++i) {
        const std::string arg = argv[i];
        const std::string reset_flag = "+verilator+rand+reset+";
        const std::string seed_flag = "+verilator+seed+";
        if (arg.compare(0, reset_flag.size(), reset_flag) == 0) g_rand_reset = std::stoi(arg.substr(reset_flag.size()));
        if (arg.compare(0, seed_flag.size(), seed_flag) == 0) g_seed = std::stoull(arg.substr(seed_flag.size()));
    }
    if (argc < 2) {
        std::printf("usage: %s <test>|--list [+verilator+...]\n", argv[0]);
        return 2;
    }
    if (std::strcmp(argv[1], "--list") == 0) {
        std::printf("guard_gcd_scrub\n");
        return 0;
    }
    if (std::strcmp(argv[1], "guard_gcd_scrub") != 0) {
        std::printf("unknown test %s\n", argv[1]);
        return 2;
    }
    const auto start = std::chrono::steady_clock::now();
    const bool ok = guard_gcd_scrub() && g_figure_failures == 0;
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("%s guard_gcd_scrub (%.1f s)\n", ok ? "PASS" : "FAIL", seconds);
    return ok ? 0 : 1;
}
