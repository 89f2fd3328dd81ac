// APB registers, profiles and constellation table

module iol_regs
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type tag_t = iol_tag_t,
    parameter type point_t = iol_point_t,
    localparam int unsigned Points = point_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [3:0]              pstrb_i,
    input  logic [2:0]              pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // Profiles and bank control to the ingress
    output iol_profile_t [NumProfiles-1:0] profiles_o,
    output logic                           bank_active_o,
    output logic                           swap_pending_o,
    output logic                           swap_match_o,
    output logic [ProfileIndexWidth-1:0]   swap_profile_o,
    input  logic                           swap_apply_i,
    input  logic                           frame_bind_i,
    input  logic                           frame_bind_bank_i,
    input  logic                           frame_drop_i,
    input  logic                           frame_drop_bank_i,

    // Table read port, entries one cycle after the issue slot
    input  tag_t               table_tag_i,
    output point_t [Points-1:0] table_entry_o,

    // Events and counter increments
    input iol_event_t event_i,
    input iol_stat_t  stat_i,

    // Interrupt
    output logic irq_o
);

endmodule
