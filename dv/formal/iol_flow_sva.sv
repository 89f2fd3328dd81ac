// Issue-to-output flow checker

module iol_flow_sva
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   group_valid_i,
    input logic                   group_ready_i,
    input group_t                 group_i,
    input logic                   m_llr_tvalid_i,
    input logic                   m_llr_tready_i,
    input logic   [            5:0] out_count_i,
    input logic   [CreditWidth-1:0] credit_count_i
);

  localparam int unsigned GroupWaitMax = flow_wait_max(Cfg);
  localparam int unsigned ResultLatencyMax = flow_result_latency(Cfg);
  localparam int unsigned FillGroupsMax = flow_fill_groups(Cfg);
  localparam int unsigned LlrsOutMax = flow_llrs_out_max(Cfg);

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  typedef struct {
    longint unsigned llr_end;
    longint unsigned taken;
    longint unsigned completed;
    int unsigned     fill_takes;
    bit              complete;
    int unsigned     epoch;
  } entry_t;

  entry_t entries_q[$];
  longint unsigned cycle_q;
  longint unsigned llrs_in_q;
  longint unsigned llrs_out_q;
  int unsigned epoch_q;
  logic premises_q;
  logic frame_open_q;
  logic [4:0] frame_fill_q;
  int unsigned offer_gap_q;
  int unsigned group_wait_q;

  logic take;
  logic out_handshake;
  logic [5:0] take_llrs;
  logic [5:0] out_llrs;
  logic [5:0] take_fill;
  logic take_completes;
  logic idle;
  logic premises_broken;

  assign take = group_valid_i && group_ready_i;
  assign out_handshake = m_llr_tvalid_i && m_llr_tready_i;
  assign take_llrs = 6'(group_i.sym_count) * 6'(group_i.frame.profile.order_log2);
  assign out_llrs = out_handshake ? out_count_i : '0;
  assign take_fill = 6'(frame_fill_q) + take_llrs;
  assign take_completes = group_i.last || take_fill >= 6'(SlotLlrs);
  assign idle = llrs_in_q == llrs_out_q && !frame_open_q &&
      credit_count_i == CreditWidth'(OutFifoDepth);
  assign premises_broken = !m_llr_tready_i ||
      (frame_open_q && !group_valid_i && offer_gap_q + 1 >= OfferGapMax);

  // Find the worst ages among the groups whose last LLR leaves now
  int unsigned leaving_age;
  int unsigned leaving_complete_age;
  int unsigned leaving_fill_takes;

  always_comb begin
    leaving_age = 0;
    leaving_complete_age = 0;
    leaving_fill_takes = 0;
    foreach (entries_q[i]) begin
      if (entries_q[i].llr_end <= llrs_out_q + 64'(out_llrs) && premises_q &&
          !premises_broken && entries_q[i].epoch == epoch_q) begin
        if (32'(cycle_q - entries_q[i].taken) > leaving_age) begin
          leaving_age = 32'(cycle_q - entries_q[i].taken);
        end
        if (entries_q[i].complete && 32'(cycle_q - entries_q[i].completed) > leaving_complete_age)
        begin
          leaving_complete_age = 32'(cycle_q - entries_q[i].completed);
        end
        if (entries_q[i].fill_takes > leaving_fill_takes) begin
          leaving_fill_takes = entries_q[i].fill_takes;
        end
      end
    end
  end

  // Track groups, LLRs and the premises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q.delete();
      cycle_q <= 0;
      llrs_in_q <= 0;
      llrs_out_q <= 0;
      epoch_q <= 0;
      premises_q <= 1'b1;
      frame_open_q <= 1'b0;
      frame_fill_q <= '0;
      offer_gap_q <= 0;
      group_wait_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      offer_gap_q <= (frame_open_q && !group_valid_i) ? offer_gap_q + 1 : 0;
      group_wait_q <= (group_valid_i && !group_ready_i) ? group_wait_q + 1 : 0;

      if (premises_broken) begin
        premises_q <= 1'b0;
        epoch_q <= epoch_q + 1;
      end else if (idle) begin
        premises_q <= 1'b1;
      end

      while (entries_q.size() != 0 && entries_q[0].llr_end <= llrs_out_q + 64'(out_llrs)) begin
        void'(entries_q.pop_front());
      end
      llrs_out_q <= llrs_out_q + 64'(out_llrs);

      if (take) begin
        foreach (entries_q[i]) begin
          if (!entries_q[i].complete) begin
            entries_q[i].fill_takes++;
            if (take_completes) begin
              entries_q[i].complete  = 1'b1;
              entries_q[i].completed = cycle_q;
            end
          end
        end
        entries_q.push_back('{
            llr_end: llrs_in_q + 64'(take_llrs),
            taken: cycle_q,
            completed: cycle_q,
            fill_takes: 0,
            complete: group_i.last || take_fill[4:0] == '0,
            epoch: premises_broken ? epoch_q + 1 : epoch_q
        });
        llrs_in_q <= llrs_in_q + 64'(take_llrs);
        frame_open_q <= !group_i.last;
        frame_fill_q <= group_i.last ? '0 : take_fill[4:0];
      end
    end
  end

  // Progress while the output is ready and open frames are fed
  flow_group_taken_in_time :
  assert property (group_wait_q >= GroupWaitMax |-> !premises_q);
  flow_beat_filled_in_time :
  assert property (leaving_fill_takes <= FillGroupsMax);
  flow_llrs_out_in_time :
  assert property (leaving_complete_age <= ResultLatencyMax);
  flow_group_out_in_time :
  assert property (leaving_age <= LlrsOutMax);

endmodule
