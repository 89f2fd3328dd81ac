// Issue-to-fold order formal harness

module iol_order_formal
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

    // Credits as the post unit returns them
    input logic [1:0] credit_return_i
);

  localparam int unsigned PointsLog2 = log2_u(point_count(Cfg));
  localparam bit MultiPass = log2_u(Cfg.TableDepth) > PointsLog2;
  localparam int unsigned FoldLatency = fold_latency(Cfg);
  localparam int unsigned FoldTags = MultiPass ? FoldLatency + MultiPassExtra : FoldLatency;
  localparam pass_table_t PassesLog2 = pass_table(Cfg);
  localparam symbol_table_t SymbolsPerSlot = symbol_table(Cfg);

  typedef iol_tag_t tag_t;

  logic group_ready;
  iol_slot_t slot;
  tag_t metric_tag;
  iol_fold_t fold;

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
      .take_credits_o (),
      .credits_out_o  ()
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
      .leaf_table_i  ({leaf_select_copies(Cfg) {metric_tag.frame.profile.table_mode}}),
      .fold_o        (fold)
  );

  // Reset once at the start
  iol_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Count results at the fold output
  logic fold_result;
  logic [SeqWidth-1:0] results_q;

  assign fold_result = fold.tag.valid && fold.tag.pass_final;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_q <= '0;
    end else if (fold_result) begin
      results_q <= results_q + 1'b1;
    end
  end

  // Collect the final passes in flight, youngest first. Single-pass tags past
  // the fold output are stale copies.
  localparam int unsigned Stages = 1 + MetricLatency + FoldTags;

  tag_t [  Stages-1:0] stage_tag;
  logic [  Stages-1:0] active;
  logic [  Stages-1:0] multi;
  logic [  Stages-1:0] consistent;
  logic [  Stages-1:0] numbered;
  logic [  Stages-1:0] not_overtaken;
  logic [  Stages-1:0] gap_covers;
  logic [SeqWidth-1:0] younger;

  // Check the pass fields of a tag
  function automatic logic tag_consistent(tag_t tag);
    logic [4:0] mode;
    mode = mode_of(tag.frame.profile);
    return !tag.valid || (SymbolsPerSlot[mode] != '0 && tag.pass_log2 == PassesLog2[mode] &&
        32'(tag.pass) < (1 << tag.pass_log2) &&
        tag.pass_final == (32'(tag.pass) + 1 == (1 << tag.pass_log2)));
  endfunction

  always_comb begin
    stage_tag[0] = slot.tag;
    for (int unsigned i = 0; i < MetricLatency; i++) begin
      stage_tag[1+i] = u_tag_delay.g_pipe.stage_q[i];
    end
    for (int unsigned i = 0; i < FoldTags; i++) begin
      stage_tag[1+MetricLatency+i] = u_fold.tag_q[i];
    end
    for (int unsigned p = 0; p < Stages; p++) begin
      multi[p] = stage_tag[p].pass_log2 != '0;
      active[p] = stage_tag[p].valid && stage_tag[p].pass_final &&
          (p < 1 + MetricLatency + FoldLatency || multi[p]);
      consistent[p] = tag_consistent(stage_tag[p]);
    end
  end

  // Number the tags in issue order, and let no single-pass tag overtake an
  // older multi-pass one
  always_comb begin
    younger = SeqWidth'(slot.tag.valid && !slot.tag.pass_final);
    for (int unsigned p = 0; p < Stages; p++) begin
      numbered[p] = !active[p] || (stage_tag[p].seq + younger + 1'b1 == u_dut.u_sched.seq_q);
      younger += SeqWidth'(active[p]);
      not_overtaken[p] = 1'b1;
      for (int unsigned q = 0; q < p; q++) begin
        if (p - q <= MultiPassExtra && active[p] && multi[p] && active[q] && !multi[q]) begin
          not_overtaken[p] = 1'b0;
        end
      end
      gap_covers[p] = !(active[p] && multi[p] && p < MultiPassExtra) ||
          32'(u_dut.u_sched.gap_q) >= MultiPassExtra - p;
    end
  end

  // Check that every symbol leaves the fold once, in issue order, on one path
  always_comb begin
    if (rst_ni) begin
      fold_result_in_order : assert (!fold_result || fold.tag.seq == results_q);
      fold_paths_apart : assert (!(u_fold.single_valid && u_fold.multi_valid));
      fold_result_final : assert (!fold.tag.valid || fold.tag.pass_final);
      fold_symbols_counted : assert (u_dut.u_sched.seq_q == results_q + younger);
    end
  end

  // Keep the tags in flight consistent, numbered and ordered
  always_comb begin
    if (rst_ni) begin
      tags_consistent : assert (&consistent);
      tags_numbered : assert (&numbered);
      tags_not_overtaken : assert (&not_overtaken);
      tags_gap_held : assert (&gap_covers);
    end
  end

  // Reach a single-pass result right behind a four-pass one
  logic multi_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multi_result_q <= 1'b0;
    end else begin
      multi_result_q <= fold_result && fold.tag.pass_log2 == 2'd2;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (multi_result_q && fold_result && fold.tag.pass_log2 == '0);
    end
  end

endmodule
