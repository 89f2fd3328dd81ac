// Scheduler checker

module iol_sched_sva
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t,
    parameter type slot_t = iol_slot_t,
    parameter int unsigned GroupWaitMax = 8
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     group_valid_i,
    input logic                     group_ready_i,
    input group_t                   group_i,
    input slot_t                    slot_i,
    input logic   [            1:0] credit_return_i,
    input logic   [CreditWidth-1:0] credit_count_i,
    input logic   [   SeqWidth-1:0] seq_next_i
);

  localparam symbol_table_t SymbolsPerSlot = symbol_table(Cfg);
  localparam pass_table_t PassesLog2 = pass_table(Cfg);
  localparam int unsigned CreditSumWidth = CreditWidth + 1;
  localparam int unsigned AgeWidth = 4;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic issue;
  logic [1:0] issue_credits;
  logic [2:0] symbols_max;
  logic frame_open_q;
  iol_frame_t frame_q;
  logic [CreditSumWidth-1:0] credits_out_q;
  group_t issued_q;
  logic [SeqWidth-1:0] slot_count_q;
  logic [AgeWidth-1:0] since_multi_q;
  logic [AgeWidth-1:0] group_wait_q;
  logic credit_short_q;
  logic [1:0] slot_passes_log2;
  logic [5:0] slot_llrs;

  assign issue = group_valid_i && group_ready_i;
  assign issue_credits = group_i.last ? 2'd2 : 2'd1;
  assign symbols_max = SymbolsPerSlot[mode_of(group_i.frame.profile)];
  assign slot_passes_log2 = PassesLog2[mode_of(slot_i.tag.frame.profile)];
  assign slot_llrs = 6'(issued_q.sym_count) * 6'(issued_q.frame.profile.order_log2);

  // Track frames, credits, results and waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      frame_q <= '0;
      credits_out_q <= '0;
      issued_q <= '0;
      slot_count_q <= '0;
      since_multi_q <= '1;
      group_wait_q <= '0;
      credit_short_q <= 1'b0;
    end else begin
      if (issue) begin
        frame_open_q <= !group_i.last;
        frame_q <= group_i.frame;
        issued_q <= group_i;
      end
      credits_out_q <= credits_out_q + (issue ? CreditSumWidth'(issue_credits) : '0) -
          CreditSumWidth'(credit_return_i);
      if (slot_i.tag.valid && slot_i.tag.pass == '0) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
      if (slot_i.tag.valid && slot_i.tag.pass_final && slot_i.tag.pass_log2 != '0) begin
        since_multi_q <= '0;
      end else if (since_multi_q != '1) begin
        since_multi_q <= since_multi_q + 1'b1;
      end
      if (group_valid_i && !group_ready_i) begin
        group_wait_q   <= (group_wait_q != '1) ? group_wait_q + 1'b1 : group_wait_q;
        credit_short_q <= credit_short_q || (credit_count_i < CreditWidth'(2));
      end else begin
        group_wait_q   <= '0;
        credit_short_q <= 1'b0;
      end
    end
  end

  // Groups as the ingress and the registers guarantee them
  group_held :
  assert property (group_valid_i && !group_ready_i |=> group_valid_i && $stable(group_i));
  group_size :
  assert property (group_valid_i |-> group_i.sym_count != '0 && group_i.sym_count <= symbols_max);
  group_first_flag :
  assert property (group_valid_i |-> group_i.first == !frame_open_q);
  group_frame_whole :
  assert property (group_valid_i && frame_open_q |-> group_i.frame == frame_q);

  // Credits as the post unit returns them
  credits_returned_held :
  assert property (CreditSumWidth'(credit_return_i) <= credits_out_q);

  // Slots of each group
  sched_one_slot_per_group :
  assert property (issue |=> slot_i.tag.valid && slot_i.tag.pass == '0);
  sched_slot_from_issue :
  assert property (slot_i.tag.valid && slot_i.tag.pass == '0 |-> $past(issue));
  sched_seq_consecutive :
  assert property (issue |=> slot_i.tag.seq == slot_count_q);
  sched_seq_counted :
  assert property (seq_next_i == slot_count_q + SeqWidth'($past(issue)));
  sched_slot_fields :
  assert property (issue |=> slot_i.tag.first == issued_q.first &&
      slot_i.tag.last == issued_q.last &&
      slot_i.tag.frame == issued_q.frame && slot_i.tag.sym_count == issued_q.sym_count &&
      slot_i.tag.prior == issued_q.prior && slot_i.sym == issued_q.sym);
  sched_credits :
  assert property (slot_i.tag.valid |-> slot_i.tag.credits == (issued_q.last ? 2'd2 : 2'd1));
  sched_pass_count :
  assert property (slot_i.tag.valid |-> slot_i.tag.pass_log2 == slot_passes_log2 &&
      slot_i.tag.pass_final == (slot_i.tag.pass == 2'((1 << slot_passes_log2) - 1)));
  sched_pass_follows :
  assert property (slot_i.tag.valid && !slot_i.tag.pass_final |=> slot_i.tag.valid && !$past(
      issue
  ) && slot_i.tag.pass == $past(
      slot_i.tag.pass
  ) + 1'b1 && $stable(
      slot_i.tag.seq
  ));
  sched_pass_preceded :
  assert property (slot_i.tag.valid && slot_i.tag.pass != '0 |-> $past(
      slot_i.tag.valid && !slot_i.tag.pass_final
  ));
  sched_llr_count :
  assert property (slot_i.tag.valid |->
      slot_i.tag.llr_count == (slot_i.tag.pass_final ? slot_llrs : '0));
  sched_multi_gap :
  assert property (slot_i.tag.valid && slot_i.tag.pass_log2 == '0 |->
      32'(since_multi_q) >= MultiPassExtra);

  // Credit count
  sched_credit_balance :
  assert property (CreditSumWidth'(credit_count_i) + credits_out_q ==
      CreditSumWidth'(OutFifoDepth));
  sched_issue_with_credits :
  assert property (issue |-> CreditSumWidth'(credit_count_i) >= CreditSumWidth'(issue_credits));

  // Progress while two credits are free
  sched_group_taken_in_time :
  assert property (32'(group_wait_q) >= GroupWaitMax |-> credit_short_q);

endmodule
