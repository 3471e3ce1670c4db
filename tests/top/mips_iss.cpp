// MIPS-I subset (the GCD routine's instructions), big-endian, with load and branch delay slots,
// and the Plasma core's interrupt entry (jr, mfc0 and mtc0 for the handler's return).
#include "mips_iss.h"

#include <fstream>
#include <sstream>

namespace tb {

Listing load_listing(const std::string& path) {
    Listing listing;
    std::ifstream file(path);
    std::string line;
    std::vector<std::string> open_labels;
    while (std::getline(file, line)) {
        const auto hash = line.find('#');
        if (hash != std::string::npos) line = line.substr(0, hash);
        std::istringstream fields(line);
        std::string head;
        std::string word;
        if (!(fields >> head)) continue;
        if (head.back() == ':') {
            open_labels.push_back(head.substr(0, head.size() - 1));
            continue;
        }
        if (!(fields >> word)) continue;
        const uint32_t addr = static_cast<uint32_t>(std::stoul(head, nullptr, 16));
        if (listing.words.empty()) listing.entry = addr;
        listing.words[addr] = static_cast<uint32_t>(std::stoul(word, nullptr, 16));
        for (const auto& label : open_labels) listing.labels[label] = addr;
        open_labels.clear();
    }
    return listing;
}

void MipsIss::reset() {
    for (auto& reg : regs_) reg = 0;
    current_ = Access();
    inflight_ = Access();
    ibuf_valid_ = false;
    fetch_pc_ = entry_pc_;
    branch_pending_ = false;
    load_pending_reg_ = 0;
    has_next_data_ = false;
    next_in_delay_slot_ = false;
    cp0_status_ = 0;
    cp0_epc_ = 0;
    issue_fetch();
}

// The interrupted instruction is re-executed after the handler returns to EPC
// (Integration of the Plasma soft-core with the OPB bus, section 2.5.2). A fetch
// already granted behind it is discarded; a granted load still completes.
void MipsIss::take_interrupt(uint32_t pc) {
    cp0_epc_ = pc;
    cp0_status_ &= ~1u;
    ++interrupts_taken_;
    if (inflight_.kind == Kind::kFetch) inflight_ = Access();
    fetch_pc_ = kInterruptVector;
    branch_pending_ = false;
    has_next_data_ = false;
}

void MipsIss::fail(const std::string& why) {
    if (error_.empty()) error_ = why;
}

void MipsIss::issue_fetch() {
    current_ = Access();
    current_.kind = Kind::kFetch;
    current_.byte_addr = fetch_pc_;
    request_.valid = true;
    request_.addr = fetch_pc_ >> 2;
    request_.we = 0;
    request_.wdata = 0;
    if (branch_pending_ && fetch_pc_ == branch_slot_pc_) {
        fetch_pc_ = branch_target_;
        branch_pending_ = false;
    } else {
        fetch_pc_ += 4;
    }
}

static uint32_t sign_extend16(uint32_t value) { return uint32_t(int32_t(int16_t(value & 0xFFFF))); }

void MipsIss::edge(bool granted, uint32_t rdata) {
    // Data phase of the access granted in the previous cycle.
    if (inflight_.kind == Kind::kFetch) {
        ibuf_valid_ = true;
        ibuf_ = rdata;
        ibuf_pc_ = inflight_.byte_addr;
    } else if (inflight_.kind == Kind::kLoad) {
        const int shift_bytes = 4 - inflight_.size - int(inflight_.byte_addr & 3);
        uint32_t value = rdata >> (8 * shift_bytes);
        if (inflight_.size == 1) {
            value &= 0xFF;
            if (inflight_.sign) value = uint32_t(int32_t(int8_t(value)));
        } else if (inflight_.size == 2) {
            value &= 0xFFFF;
            if (inflight_.sign) value = sign_extend16(value);
        }
        if (inflight_.dest != 0) regs_[inflight_.dest] = value;
        if (load_pending_reg_ == inflight_.dest) load_pending_reg_ = 0;
    }
    inflight_ = Access();
    if (!granted) return;   // paused: hold the request
    inflight_ = current_;
    has_next_data_ = false;
    if (ibuf_valid_) {
        ibuf_valid_ = false;
        if (interrupt_ && (cp0_status_ & 1u) && !next_in_delay_slot_) {
            take_interrupt(ibuf_pc_);
        } else {
            execute(ibuf_, ibuf_pc_);
        }
    }
    if (has_next_data_) {
        current_ = next_data_;
    } else {
        issue_fetch();
    }
}

void MipsIss::execute(uint32_t instr, uint32_t pc) {
    last_pc_ = pc;
    ++executed_;
    next_in_delay_slot_ = false;
    const uint32_t opcode = instr >> 26;
    const int rs = (instr >> 21) & 31;
    const int rt = (instr >> 16) & 31;
    const int rd = (instr >> 11) & 31;
    const uint32_t shamt = (instr >> 6) & 31;
    const uint32_t funct = instr & 63;
    const uint32_t imm = instr & 0xFFFF;
    const uint32_t simm = sign_extend16(imm);
    auto read = [&](int index) {
        // The listing keeps the MIPS-I load delay slot; a use inside it is a listing error.
        if (index != 0 && index == load_pending_reg_) fail("load-use in the load delay slot");
        return regs_[index];
    };
    auto write = [&](int index, uint32_t value) {
        if (index != 0) regs_[index] = value;
    };
    auto jump_to = [&](uint32_t target) {
        if (fetch_pc_ == pc + 4) {
            branch_pending_ = true;
            branch_slot_pc_ = pc + 4;
            branch_target_ = target;
        } else {
            fetch_pc_ = target;   // the delay slot is already fetched
        }
    };
    auto branch = [&](bool taken) {
        next_in_delay_slot_ = true;
        if (taken) jump_to(pc + 4 + (simm << 2));
    };
    auto data_access = [&](Kind kind, int size, bool sign) {
        next_data_ = Access();
        next_data_.kind = kind;
        next_data_.byte_addr = read(rs) + simm;
        next_data_.size = size;
        next_data_.sign = sign;
        next_data_.dest = rt;
        if (next_data_.byte_addr % size != 0) fail("unaligned access");
        request_.valid = true;
        request_.addr = next_data_.byte_addr >> 2;
        request_.we = 0;
        request_.wdata = 0;
        if (kind == Kind::kStore) {
            const uint32_t value = read(rt);
            const uint32_t lane = next_data_.byte_addr & 3;
            if (size == 4) {
                request_.we = 0xF;
                request_.wdata = value;
            } else if (size == 2) {
                request_.we = lane == 0 ? 0xC : 0x3;
                request_.wdata = (value & 0xFFFF) * 0x10001u;
            } else {
                request_.we = static_cast<uint8_t>(8u >> lane);
                request_.wdata = (value & 0xFF) * 0x01010101u;
            }
        } else {
            load_pending_reg_ = rt;
        }
        has_next_data_ = true;
    };
    if (opcode == 0) {
        switch (funct) {
        case 0x02: write(rd, read(rt) >> shamt); break;                  // srl
        case 0x00: write(rd, read(rt) << shamt); break;                  // sll (nop)
        case 0x21: write(rd, read(rs) + read(rt)); break;                // addu
        case 0x23: write(rd, read(rs) - read(rt)); break;                // subu
        case 0x25: write(rd, read(rs) | read(rt)); break;                // or
        case 0x2b: write(rd, read(rs) < read(rt) ? 1 : 0); break;        // sltu
        case 0x08:                                                       // jr
            next_in_delay_slot_ = true;
            jump_to(read(rs));
            break;
        default: fail("unknown special instruction");
        }
        return;
    }
    switch (opcode) {
    case 0x04: branch(read(rs) == read(rt)); break;                      // beq
    case 0x05: branch(read(rs) != read(rt)); break;                      // bne
    case 0x09: write(rt, read(rs) + simm); break;                        // addiu
    case 0x0d: write(rt, read(rs) | imm); break;                         // ori
    case 0x0f: write(rt, imm << 16); break;                              // lui
    case 0x20: data_access(Kind::kLoad, 1, true); break;                 // lb
    case 0x21: data_access(Kind::kLoad, 2, true); break;                 // lh
    case 0x23: data_access(Kind::kLoad, 4, false); break;                // lw
    case 0x24: data_access(Kind::kLoad, 1, false); break;                // lbu
    case 0x25: data_access(Kind::kLoad, 2, false); break;                // lhu
    case 0x28: data_access(Kind::kStore, 1, false); break;               // sb
    case 0x29: data_access(Kind::kStore, 2, false); break;               // sh
    case 0x2b: data_access(Kind::kStore, 4, false); break;               // sw
    case 0x10:                                                           // mfc0, mtc0
        if (rs == 0 && rd == 12) {
            write(rt, cp0_status_);
        } else if (rs == 0 && rd == 14) {
            write(rt, cp0_epc_);
        } else if (rs == 4 && rd == 12) {
            cp0_status_ = read(rt) & 1u;
        } else {
            fail("unknown coprocessor 0 access");
        }
        break;
    default: fail("unknown instruction");
    }
}

}  // namespace tb
