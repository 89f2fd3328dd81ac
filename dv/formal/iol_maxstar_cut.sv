// max* cell with the datapath cut

// The formal jobs read this in place of rtl/iol_maxstar.sv. No control
// decision reads a metric, and the fold times its tags from iol_pkg alone.
module iol_maxstar
  import iol_pkg::*;
(
    input logic clk_i,

    input logic [MetricWidth-1:0] x_i,
    input logic [MetricWidth-1:0] y_i,
    input logic                   max_log_i,

    output logic [MetricWidth-1:0] sum_o
);

  assign sum_o = '0;

endmodule
