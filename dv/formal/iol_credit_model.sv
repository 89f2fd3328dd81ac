// Downstream credit model

module iol_credit_model
  import iol_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 take_i,
    input  logic                 last_i,
    input  logic [          1:0] credit_return_i,
    output logic [          1:0] take_credits_o,
    output logic [CreditWidth:0] credits_out_o
);

  localparam int unsigned CreditSumWidth = CreditWidth + 1;

  logic [CreditSumWidth-1:0] credits_out_q;

  assign take_credits_o = last_i ? 2'd2 : 2'd1;
  assign credits_out_o  = credits_out_q;

  // Count the credits held downstream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_out_q <= '0;
    end else begin
      credits_out_q <= credits_out_q + (take_i ? CreditSumWidth'(take_credits_o) : '0) -
          CreditSumWidth'(credit_return_i);
    end
  end

  // Return no more credits than are held
  always_comb begin
    if (rst_ni) begin
      assume (CreditSumWidth'(credit_return_i) <= credits_out_q);
    end
  end

endmodule
