// Slot scheduler

module iol_sched
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t,
    parameter type slot_t = iol_slot_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Groups from the ingress
    input  logic   group_valid_i,
    output logic   group_ready_o,
    input  group_t group_i,

    // Issue slot, tag.valid marks a slot
    output slot_t slot_o,

    // Output buffer credits returned by the post unit
    input logic [1:0] credit_return_i
);

endmodule
