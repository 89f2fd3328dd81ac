// Scheduler flow formal harness

module iol_flow_formal
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Groups as the ingress offers them
    input logic       group_valid_i,
    input iol_group_t group_i,

    // Credits as the units behind the scheduler return them
    input logic [1:0] credit_return_i,

    // Free choice of the group to follow
    input logic watch_i
);

  localparam int unsigned ResultLatencyMax = flow_result_latency(Cfg);
  localparam int unsigned GroupWaitMax = flow_wait_max(Cfg);
  localparam int unsigned FillGroupsMax = flow_fill_groups(Cfg);
  localparam int unsigned CreditSumWidth = CreditWidth + 1;
  localparam int unsigned WaitWidth = $clog2(GroupWaitMax + 2);
  localparam int unsigned FillWidth = $clog2(FillGroupsMax + 2);

  logic group_ready;
  iol_slot_t slot;
  logic [1:0] take_credits;
  logic [CreditSumWidth-1:0] credits_out_q;

  iol_sched_dut #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .group_valid_i  (group_valid_i),
      .group_ready_o  (group_ready),
      .group_i        (group_i),
      .slot_o         (slot),
      .credit_return_i(credit_return_i),
      .take_credits_o (take_credits),
      .credits_out_o  (credits_out_q)
  );

  // Reset once at the start
  iol_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Return every credit of a group within ResultLatencyMax cycles of its
  // take, as the fixed pipeline and post_credits_back_in_time guarantee while
  // the output is ready
  logic take;
  logic [ResultLatencyMax-1:0][1:0] recent_credits_q;
  logic [CreditSumWidth-1:0] recent_credits;

  assign take = group_valid_i && group_ready;

  iol_credit_window #(
      .Depth(ResultLatencyMax)
  ) u_credit_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .credits_i   (take ? take_credits : 2'd0),
      .credits_o   (recent_credits_q),
      .credit_sum_o(recent_credits)
  );

  always_comb begin
    if (rst_ni) begin
      assume (credits_out_q <= recent_credits);
    end
  end

  // Take an offered group in time
  logic [WaitWidth-1:0] group_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_wait_q <= '0;
    end else if (group_valid_i && !group_ready) begin
      group_wait_q <= group_wait_q + 1'b1;
    end else begin
      group_wait_q <= '0;
    end
  end

  logic window_clear;

  always_comb begin
    window_clear = 1'b1;
    for (int unsigned age = 0; age < ResultLatencyMax; age++) begin
      if (age < 32'(group_wait_q) && recent_credits_q[age] != '0) begin
        window_clear = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      flow_group_taken_in_time : assert (32'(group_wait_q) < GroupWaitMax);
      flow_wait_window_clear : assert (window_clear);
      flow_credit_balance :
      assert (CreditSumWidth'(u_dut.u_sched.credit_q) + credits_out_q ==
          CreditSumWidth'(OutFifoDepth));
    end
  end

  // Follow each frame's fill of the open output beat
  logic [5:0] take_llrs;
  logic [4:0] frame_fill_q;
  logic [5:0] take_fill;
  logic take_completes;

  assign take_llrs = 6'(group_i.sym_count) * 6'(group_i.frame.profile.order_log2);
  assign take_fill = 6'(frame_fill_q) + take_llrs;
  assign take_completes = group_i.last || take_fill >= 6'(SlotLlrs);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_fill_q <= '0;
    end else if (take) begin
      frame_fill_q <= group_i.last ? '0 : take_fill[4:0];
    end
  end

  // Count the takes until the beat holding a followed group's last LLR is
  // complete. That is the group's own take when it fills the beat exactly or
  // ends the frame, and otherwise the next take that reaches the end of a
  // beat or ends the frame.
  logic watching_q;
  logic [FillWidth-1:0] fill_takes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q   <= 1'b0;
      fill_takes_q <= '0;
    end else if (!watching_q) begin
      watching_q   <= take && watch_i && !group_i.last && take_fill[4:0] != '0;
      fill_takes_q <= '0;
    end else if (take) begin
      watching_q   <= !take_completes;
      fill_takes_q <= take_completes ? fill_takes_q : fill_takes_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      flow_beat_filled_in_time : assert (!watching_q || 32'(fill_takes_q) < FillGroupsMax);
      flow_fill_counted : assert (!watching_q || 32'(fill_takes_q) < 32'(frame_fill_q));
    end
  end

  // Reach a credit wait and the longest fill
  always_comb begin
    if (rst_ni) begin
      cover (group_valid_i && !group_ready && u_dut.u_sched.credit_q < CreditWidth'(2));
      cover (watching_q && take && take_completes && 32'(fill_takes_q) == FillGroupsMax - 1);
    end
  end

endmodule
