// Level slices for square QAM

module iol_axis
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type slot_t = iol_slot_t,
    localparam int unsigned Slices = slice_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue slot
    input slot_t slot_i,

    // Level metrics, MetricLatency cycles after the slot
    output logic [Slices-1:0][MetricWidth-1:0] metric_o
);

endmodule
