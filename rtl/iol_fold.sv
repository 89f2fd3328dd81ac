// Two-class max* fold

module iol_fold
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type tag_t = iol_tag_t,
    parameter type fold_t = iol_fold_t,
    localparam int unsigned Slices = slice_count(Cfg),
    localparam int unsigned Points = point_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Leaf metrics and the tag of their slot
    input tag_t                                tag_i,
    input logic [Slices-1:0][MetricWidth-1:0]  slice_metric_i,
    input logic [Points-1:0][MetricWidth-1:0]  point_metric_i,

    // Class sums per LLR position, tag.valid marks a result
    output fold_t fold_o
);

endmodule
