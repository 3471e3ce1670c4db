// Constructors of the design under test: kite_jtag in Verilator, or the model-only
// stand-in, each with the bring-up port model on its master port.
#pragma once
#include <memory>

#include "bench.h"
#include "port_model.h"

namespace jtag {

std::unique_ptr<Dut> make_block_dut(PortModel* port, const Params& params, uint64_t seed);

}  // namespace jtag
