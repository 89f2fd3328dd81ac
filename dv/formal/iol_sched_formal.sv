// Scheduler formal harness

module iol_sched_formal
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter int unsigned GroupWaitMax = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Groups as the ingress offers them
    input logic       group_valid_i,
    input iol_group_t group_i,

    // Credits as the post unit returns them
    input logic [1:0] credit_return_i
);

  localparam pass_table_t PassesLog2 = pass_table(Cfg);
  localparam int unsigned CreditSumWidth = CreditWidth + 1;
  localparam int unsigned AgeWidth = 4;

  logic group_ready;
  iol_slot_t slot;
  logic [1:0] issue_credits;
  logic [CreditSumWidth-1:0] credits_out_q;

  iol_sched_dut #(
      .Cfg(Cfg),
      .CutDatapath(1'b0)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .group_valid_i  (group_valid_i),
      .group_ready_o  (group_ready),
      .group_i        (group_i),
      .slot_o         (slot),
      .credit_return_i(credit_return_i),
      .take_credits_o (issue_credits),
      .credits_out_o  (credits_out_q)
  );

  // Reset once at the start
  iol_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  logic issue;

  assign issue = group_valid_i && group_ready;

  // Follow the slots of each group
  logic issue_q;
  iol_group_t issued_q;
  logic [SeqWidth-1:0] slot_count_q;
  logic slot_more_q;
  logic [1:0] slot_pass_q;
  logic [SeqWidth-1:0] slot_seq_q;
  logic [1:0] slot_passes_log2;
  logic slot_last_pass;
  logic [5:0] slot_llrs;
  logic [AgeWidth-1:0] since_multi_q;

  assign slot_passes_log2 = PassesLog2[mode_of(slot.tag.frame.profile)];
  assign slot_last_pass = (slot.tag.pass == 2'((1 << slot_passes_log2) - 1));
  assign slot_llrs = 6'(issued_q.sym_count) * 6'(issued_q.frame.profile.order_log2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issued_q <= '0;
      slot_count_q <= '0;
      slot_more_q <= 1'b0;
      slot_pass_q <= '0;
      slot_seq_q <= '0;
      since_multi_q <= '1;
    end else begin
      issue_q <= issue;
      if (issue) begin
        issued_q <= group_i;
      end
      if (slot.tag.valid && slot.tag.pass == '0) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      slot_more_q <= slot.tag.valid && !slot.tag.pass_final;
      slot_pass_q <= slot.tag.pass;
      slot_seq_q  <= slot.tag.seq;
      if (slot.tag.valid && slot.tag.pass_final && slot.tag.pass_log2 != '0) begin
        since_multi_q <= '0;
      end else if (since_multi_q != '1) begin
        since_multi_q <= since_multi_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      sched_one_slot_per_group : assert (issue_q == (slot.tag.valid && slot.tag.pass == '0));
      sched_seq_consecutive : assert (!issue_q || slot.tag.seq == slot_count_q);
      sched_seq_counted : assert (u_dut.u_sched.seq_q == slot_count_q + SeqWidth'(issue_q));
      sched_slot_fields :
      assert (!issue_q || (slot.tag.first == issued_q.first &&
          slot.tag.last == issued_q.last && slot.tag.frame == issued_q.frame &&
          slot.tag.sym_count == issued_q.sym_count && slot.tag.prior == issued_q.prior &&
          slot.sym == issued_q.sym));
      sched_credits : assert (!slot.tag.valid || slot.tag.credits == (issued_q.last ? 2'd2 : 2'd1));
      sched_pass_count :
      assert (!slot.tag.valid || (slot.tag.pass_log2 == slot_passes_log2 &&
          slot.tag.pass_final == slot_last_pass));
      sched_pass_follows :
      assert (!slot_more_q || (slot.tag.valid && !issue_q &&
          slot.tag.pass == slot_pass_q + 1'b1 && slot.tag.seq == slot_seq_q));
      sched_pass_preceded : assert (!(slot.tag.valid && slot.tag.pass != '0) || slot_more_q);
      sched_llr_count :
      assert (!slot.tag.valid || slot.tag.llr_count == (slot.tag.pass_final ? slot_llrs : '0));
      sched_multi_gap :
      assert (!(slot.tag.valid && slot.tag.pass_log2 == '0) ||
          32'(since_multi_q) >= MultiPassExtra);
    end
  end

  // Keep the credit count in step with the credits held downstream
  always_comb begin
    if (rst_ni) begin
      sched_credit_balance :
      assert (CreditSumWidth'(u_dut.u_sched.credit_q) + credits_out_q ==
          CreditSumWidth'(OutFifoDepth));
      sched_issue_with_credits :
      assert (!issue || CreditSumWidth'(u_dut.u_sched.credit_q) >= CreditSumWidth'(issue_credits));
    end
  end

  // Take an offered group in time while two credits are free
  logic [AgeWidth-1:0] group_wait_q;
  logic credit_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_wait_q   <= '0;
      credit_short_q <= 1'b0;
    end else if (group_valid_i && !group_ready) begin
      group_wait_q   <= (group_wait_q != '1) ? group_wait_q + 1'b1 : group_wait_q;
      credit_short_q <= credit_short_q || (u_dut.u_sched.credit_q < CreditWidth'(2));
    end else begin
      group_wait_q   <= '0;
      credit_short_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      sched_group_taken_in_time : assert (credit_short_q || 32'(group_wait_q) < GroupWaitMax);
    end
  end

  // Reach the corners the proof is about
  always_comb begin
    if (rst_ni) begin
      cover (slot.tag.valid && slot.tag.pass_log2 == '0 && 32'(since_multi_q) == MultiPassExtra);
      cover (slot.tag.valid && slot.tag.pass == 2'd3);
      cover (group_valid_i && !group_ready && u_dut.u_sched.credit_q == '0);
      cover (32'(group_wait_q) == GroupWaitMax - 1);
    end
  end

endmodule
