// Recent credit window

module iol_credit_window
  import iol_pkg::*;
#(
    parameter int unsigned Depth = 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic [          1:0]      credits_i,
    output logic [    Depth-1:0][1:0] credits_o,
    output logic [CreditWidth:0]      credit_sum_o
);

  localparam int unsigned CreditSumWidth = CreditWidth + 1;

  logic [Depth-1:0][1:0] credits_q;

  assign credits_o = credits_q;

  // Shift in the credits of each cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
    end else begin
      credits_q <= {credits_q[Depth-2:0], credits_i};
    end
  end

  // Add up the window
  always_comb begin
    credit_sum_o = '0;
    for (int unsigned age = 0; age < Depth; age++) begin
      credit_sum_o += CreditSumWidth'(credits_q[age]);
    end
  end

endmodule
