// kite-subsys top level: the reference integration of kite_guard, kite_scrub, kite_jtag,
// kite_lockstep and kite_irqmon between a Plasma-class core (with its lockstep shadow)
// and four 13-bit RAM banks, with the address decode, APB bridge, interrupt controller
// and core reset of the subsystem.

module kite_subsys #(
    parameter integer ADDR_W = 30,
    parameter integer RAM_BYTES_LOG2 = 13,
    parameter integer TIMEOUT = 256,
    parameter integer PROTECT_TOP = 0,
    parameter integer EXT_IRQ_W = 4,
    parameter integer DELAY = 2,
    parameter integer AUX_W = 8
) (
    input wire clk,
    input wire rst,
    input wire boot_done,

    // Primary core port (the guard's core port) and the core's control inputs.
    input  wire              s_core_req,
    input  wire [ADDR_W-1:0] s_core_addr_next,
    input  wire [       3:0] s_core_we_next,
    input  wire [      31:0] s_core_wdata,
    input  wire [ AUX_W-1:0] s_core_aux,
    output wire              s_core_grant,
    output wire              s_core_pause,
    output wire [      31:0] s_core_rdata,
    output wire              core_irq,
    output wire              core_rst,

    // Lockstep shadow core: its input bundle and its compared outputs.
    output wire [      34:0] shd_in,
    input  wire              shd_req,
    input  wire [ADDR_W-1:0] shd_addr_next,
    input  wire [       3:0] shd_we_next,
    input  wire [      31:0] shd_wdata,
    input  wire [ AUX_W-1:0] shd_aux,

    // JTAG pins of the loader.
    input  wire tck,
    input  wire tms,
    input  wire tdi,
    output wire tdo,
    output wire tdo_oe,
    input  wire trst_n,

    // RAM port: four 13-bit code-word banks.
    output wire                      m_ram_req,
    output wire [RAM_BYTES_LOG2-3:0] m_ram_addr,
    output wire [               3:0] m_ram_we,
    output wire [              51:0] m_ram_wdata,
    input  wire                      m_ram_grant,
    input  wire [              51:0] m_ram_rdata,

    // External system port (the guard's memory-port protocol).
    output wire              m_sys_req,
    output wire [ADDR_W-1:0] m_sys_addr,
    output wire [       3:0] m_sys_we,
    output wire [      31:0] m_sys_wdata,
    input  wire              m_sys_grant,
    input  wire [      31:0] m_sys_rdata,

    // External APB completer slot.
    output wire        m_apb_psel,
    output wire        m_apb_penable,
    output wire        m_apb_pwrite,
    output wire [11:0] m_apb_paddr,
    output wire [31:0] m_apb_pwdata,
    input  wire [31:0] m_apb_prdata,
    input  wire        m_apb_pready,
    input  wire        m_apb_pslverr,

    // External interrupt lines, levels synchronous to clk.
    input wire [EXT_IRQ_W-1:0] ext_irq,

    // Status.
    output wire       lockstep_error_p,
    output wire       lockstep_error_n,
    output wire       fault,
    output wire [2:0] fault_code,
    output wire       trace_frozen,
    output wire       init_done
);

  `include "kss_defs.vh"

endmodule
