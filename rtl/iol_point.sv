// Point units for table constellations

module iol_point
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type slot_t = iol_slot_t,
    parameter type point_t = iol_point_t,
    localparam int unsigned Points = point_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue slot
    input slot_t slot_i,

    // Table entries, one cycle after the slot
    input point_t [Points-1:0] entry_i,

    // Point metrics, MetricLatency cycles after the slot
    output logic [Points-1:0][MetricWidth-1:0] metric_o
);

endmodule
