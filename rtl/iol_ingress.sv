// Symbol and prior ingress

module iol_ingress
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Symbol stream
    input  logic                               s_sym_tvalid_i,
    output logic                               s_sym_tready_o,
    input  logic [Cfg.Lanes*LaneWidth-1:0]     s_sym_tdata_i,
    input  logic [Cfg.Lanes*LaneWidth/8-1:0]   s_sym_tkeep_i,
    input  logic                               s_sym_tlast_i,
    input  logic [ProfileIndexWidth-1:0]       s_sym_tuser_i,

    // Prior stream
    input  logic                               s_prior_tvalid_i,
    output logic                               s_prior_tready_o,
    input  logic [PriorBeatBytes*8-1:0]        s_prior_tdata_i,
    input  logic [PriorBeatBytes-1:0]          s_prior_tkeep_i,
    input  logic                               s_prior_tlast_i,

    // Profiles and table bank
    input  iol_profile_t [NumProfiles-1:0]     profiles_i,
    input  logic                               bank_active_i,
    input  logic                               swap_pending_i,
    input  logic                               swap_match_i,
    input  logic [ProfileIndexWidth-1:0]       swap_profile_i,
    output logic                               swap_apply_o,
    output logic                               frame_bind_o,
    output logic                               frame_bind_bank_o,
    output logic                               frame_drop_o,
    output logic                               frame_drop_bank_o,

    // Groups to the scheduler
    output logic                               group_valid_o,
    input  logic                               group_ready_i,
    output group_t                             group_o,

    // Sticky events
    output iol_event_t                         event_o
);

endmodule
