// Constrained scheduler for formal harnesses

module iol_sched_dut
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter bit CutDatapath = 1'b1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       group_valid_i,
    output logic                       group_ready_o,
    input  iol_group_t                 group_i,
    output iol_slot_t                  slot_o,
    input  logic       [          1:0] credit_return_i,
    output logic       [          1:0] take_credits_o,
    output logic       [CreditWidth:0] credits_out_o
);

  localparam int unsigned CreditSumWidth = CreditWidth + 1;

  iol_group_t group;

  // Cut the datapath where no property reads it
  always_comb begin
    group = group_i;
    if (CutDatapath) begin
      group.sym   = '0;
      group.prior = '0;
    end
  end

  iol_sched #(
      .Cfg    (Cfg),
      .group_t(iol_group_t),
      .slot_t (iol_slot_t)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .group_valid_i  (group_valid_i),
      .group_ready_o  (group_ready_o),
      .group_i        (group),
      .slot_o         (slot_o),
      .credit_return_i(credit_return_i)
  );

  // Constrain groups as the ingress and the registers guarantee
  iol_group_assume #(
      .Cfg(Cfg)
  ) u_group_assume (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(group_valid_i),
      .group_ready_i(group_ready_o),
      .group_i      (group)
  );

  // Count the credits held downstream
  logic take;
  logic [CreditSumWidth-1:0] credits_out_q;

  assign take = group_valid_i && group_ready_o;
  assign take_credits_o = group_i.last ? 2'd2 : 2'd1;
  assign credits_out_o = credits_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_out_q <= '0;
    end else begin
      credits_out_q <= credits_out_q + (take ? CreditSumWidth'(take_credits_o) : '0) -
          CreditSumWidth'(credit_return_i);
    end
  end

  // Return no more credits than are held downstream
  always_comb begin
    if (rst_ni) begin
      assume (CreditSumWidth'(credit_return_i) <= credits_out_q);
    end
  end

endmodule
