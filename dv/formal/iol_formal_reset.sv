// Single reset for formal harnesses

module iol_formal_reset (
    input logic clk_i,
    input logic rst_ni
);

  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

endmodule
