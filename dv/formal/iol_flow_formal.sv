// Issue-to-output flow formal harness

module iol_flow_formal
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter int unsigned Lanes = IolDefaultCfg.Lanes,
    parameter int unsigned MaxQamLog2 = IolDefaultCfg.MaxQamLog2,
    parameter int unsigned TableDepth = IolDefaultCfg.TableDepth,
    parameter int unsigned LlrWidth = IolDefaultCfg.LlrWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Groups as the ingress offers them
    input logic       group_valid_i,
    input iol_group_t group_i,

    // Output stream ready
    input logic m_llr_tready_i,

    // Free choice of the group to follow
    input logic watch_i
);

  localparam iol_cfg_t Cfg = '{
      Lanes: Lanes,
      MaxQamLog2: MaxQamLog2,
      TableDepth: TableDepth,
      LlrWidth: LlrWidth,
      Profiles: NumProfiles
  };

  localparam int unsigned GroupWaitMax = flow_wait_max(Cfg);
  localparam int unsigned ResultLatencyMax = flow_result_latency(Cfg);
  localparam int unsigned FillGroupsMax = flow_fill_groups(Cfg);
  localparam int unsigned LlrsOutMax = flow_llrs_out_max(Cfg);
  localparam int unsigned CountWidth = 12;
  localparam int unsigned AgeWidth = $clog2(ResultLatencyMax + 2);
  localparam int unsigned LongAgeWidth = $clog2(LlrsOutMax + 2);
  localparam int unsigned FillWidth = $clog2(FillGroupsMax + 2);
  localparam int unsigned WaitWidth = $clog2(GroupWaitMax + 2);
  localparam int unsigned GapWidth = $clog2(OfferGapMax + 2);
  localparam int unsigned KeepWidth = SlotLlrs * LlrWidth / 8;

  typedef iol_tag_t tag_t;
  typedef logic [CountWidth-1:0] count_t;

  logic group_ready;
  iol_group_t group_control;
  iol_slot_t slot;
  tag_t metric_tag;
  iol_fold_t fold;
  logic m_llr_tvalid;
  logic [SlotLlrs*LlrWidth-1:0] m_llr_tdata;
  logic [KeepWidth-1:0] m_llr_tkeep;
  logic m_llr_tlast;
  logic [ProfileIndexWidth-1:0] m_llr_tuser;
  logic [1:0] credit_return;
  iol_stat_t stat;

  // Cut the datapath, which no property reads
  always_comb begin
    group_control = group_i;
    group_control.sym = '0;
    group_control.prior = '0;
  end

  iol_sched #(
      .Cfg    (Cfg),
      .group_t(iol_group_t),
      .slot_t (iol_slot_t)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .group_valid_i  (group_valid_i),
      .group_ready_o  (group_ready),
      .group_i        (group_control),
      .slot_o         (slot),
      .credit_return_i(credit_return)
  );

  iol_delay #(
      .data_t(tag_t),
      .Depth (MetricLatency)
  ) u_tag_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(slot.tag),
      .data_o(metric_tag)
  );

  iol_fold #(
      .Cfg   (Cfg),
      .tag_t (tag_t),
      .fold_t(iol_fold_t)
  ) u_fold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tag_i         (metric_tag),
      .slice_metric_i('0),
      .point_metric_i('0),
      .fold_o        (fold)
  );

  iol_post #(
      .Cfg   (Cfg),
      .fold_t(iol_fold_t)
  ) u_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fold_i         (fold),
      .m_llr_tvalid_o (m_llr_tvalid),
      .m_llr_tready_i (m_llr_tready_i),
      .m_llr_tdata_o  (m_llr_tdata),
      .m_llr_tkeep_o  (m_llr_tkeep),
      .m_llr_tlast_o  (m_llr_tlast),
      .m_llr_tuser_o  (m_llr_tuser),
      .credit_return_o(credit_return),
      .stat_o         (stat)
  );

  // Reset once at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Constrain groups as the ingress and the registers guarantee
  iol_group_assume #(
      .Cfg(Cfg)
  ) u_group_assume (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(group_valid_i),
      .group_ready_i(group_ready),
      .group_i      (group_control)
  );

  // Keep the output ready and let no open frame starve
  logic take;
  logic frame_open_q;
  logic [GapWidth-1:0] offer_gap_q;

  assign take = group_valid_i && group_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      offer_gap_q  <= '0;
    end else begin
      if (take) begin
        frame_open_q <= !group_i.last;
      end
      offer_gap_q <= (frame_open_q && !group_valid_i && !take) ? offer_gap_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (m_llr_tready_i);
      assume (group_valid_i || !frame_open_q || 32'(offer_gap_q) + 1 < OfferGapMax);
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

  always_comb begin
    if (rst_ni) begin
      flow_group_taken_in_time : assert (32'(group_wait_q) < GroupWaitMax);
    end
  end

  // Count LLRs taken and LLRs sent
  logic [5:0] take_llrs;
  logic [5:0] out_llrs;
  count_t outstanding_q;

  assign take_llrs = 6'(group_i.sym_count) * 6'(group_i.frame.profile.order_log2);
  assign out_llrs = (m_llr_tvalid && m_llr_tready_i) ? 6'($countones(m_llr_tkeep) * 8 / LlrWidth) :
      '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + (take ? count_t'(take_llrs) : '0) - count_t'(out_llrs);
    end
  end

  // Follow each frame's fill of the open output beat
  logic [4:0] frame_fill_q;
  logic [5:0] take_fill;
  logic take_completes;

  assign take_fill = 6'(frame_fill_q) + take_llrs;
  assign take_completes = group_i.last || take_fill >= 6'(SlotLlrs);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_fill_q <= '0;
    end else if (take) begin
      frame_fill_q <= group_i.last ? '0 : take_fill[4:0];
    end
  end

  // Follow one group until its last LLR has left. The beat holding that LLR
  // is complete at the take of the group itself, when it fills the beat
  // exactly or ends the frame, and otherwise at the next take that reaches
  // the end of a beat or ends the frame.
  logic watching_q;
  count_t watch_ahead_q;
  count_t watch_ahead;
  logic watch_start;
  logic watch_done;
  logic watch_complete;
  logic complete_q;
  logic [FillWidth-1:0] fill_takes_q;
  logic [AgeWidth-1:0] complete_age_q;
  logic [LongAgeWidth-1:0] watch_age_q;

  assign watch_start = take && watch_i && !watching_q;
  assign watch_ahead = watching_q ? watch_ahead_q : outstanding_q + count_t'(take_llrs);
  assign watch_done = watch_ahead <= count_t'(out_llrs);
  assign watch_complete = watch_start ? (group_i.last || take_fill[4:0] == '0) :
      (take && take_completes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      watch_ahead_q <= '0;
      complete_q <= 1'b0;
      fill_takes_q <= '0;
      complete_age_q <= '0;
      watch_age_q <= '0;
    end else if (watching_q || watch_start) begin
      watching_q <= !watch_done;
      watch_ahead_q <= watch_ahead - count_t'(out_llrs);
      complete_q <= (watching_q && complete_q) || watch_complete;
      if (watch_start) begin
        fill_takes_q <= '0;
      end else if (take && !complete_q) begin
        fill_takes_q <= fill_takes_q + 1'b1;
      end
      complete_age_q <= (watching_q && complete_q) ? complete_age_q + 1'b1 : AgeWidth'(1);
      watch_age_q <= watching_q ? watch_age_q + 1'b1 : LongAgeWidth'(1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      flow_outstanding_counted : assert (!watching_q || watch_ahead_q <= outstanding_q);
      flow_beat_filled_in_time : assert (!watching_q || 32'(fill_takes_q) <= FillGroupsMax);
      flow_llrs_out_in_time :
      assert (!(watching_q && complete_q) || 32'(complete_age_q) <= ResultLatencyMax);
      flow_group_out_in_time : assert (!watching_q || 32'(watch_age_q) <= LlrsOutMax);
    end
  end

  // Reach the longest waits
  always_comb begin
    if (rst_ni) begin
      cover (32'(group_wait_q) == GroupWaitMax - 1);
      cover (watching_q && complete_q && 32'(complete_age_q) == ResultLatencyMax);
      cover (watching_q && 32'(fill_takes_q) == FillGroupsMax);
    end
  end

endmodule
