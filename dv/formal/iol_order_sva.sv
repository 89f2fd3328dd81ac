// Issue-to-fold order checker

module iol_order_sva
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type tag_t = iol_tag_t,
    parameter type fold_t = iol_fold_t,
    localparam int unsigned FoldLatency = fold_latency(Cfg),
    localparam bit MultiPass = log2_u(Cfg.TableDepth) > log2_u(point_count(Cfg)),
    localparam int unsigned FoldTags = MultiPass ? FoldLatency + MultiPassExtra : FoldLatency
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input tag_t                                   slot_tag_i,
    input tag_t  [             MetricLatency-1:0] delay_tags_i,
    input tag_t  [                  FoldTags-1:0] fold_tags_i,
    input fold_t                                  fold_i,
    input logic                                   single_valid_i,
    input logic                                   multi_valid_i,
    input logic  [                  SeqWidth-1:0] seq_next_i,
    input logic  [$clog2(MultiPassExtra + 1)-1:0] gap_i
);

  localparam symbol_table_t SymbolsPerSlot = symbol_table(Cfg);
  localparam pass_table_t PassesLog2 = pass_table(Cfg);
  localparam int unsigned Stages = 1 + MetricLatency + FoldTags;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  tag_t [Stages-1:0] stage_tag;
  logic [Stages-1:0] active;
  logic [Stages-1:0] multi;
  logic [Stages-1:0] consistent;
  logic [Stages-1:0] numbered;
  logic [Stages-1:0] not_overtaken;
  logic [Stages-1:0] gap_covers;
  logic [SeqWidth-1:0] younger;
  logic fold_result;
  logic [SeqWidth-1:0] results_q;

  assign fold_result = fold_i.tag.valid && fold_i.tag.pass_final;

  // Count results at the fold output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_q <= '0;
    end else if (fold_result) begin
      results_q <= results_q + 1'b1;
    end
  end

  // Check the pass fields of a tag
  function automatic logic tag_consistent(tag_t tag);
    logic [4:0] mode;
    mode = mode_of(tag.frame.profile);
    return !tag.valid || (SymbolsPerSlot[mode] != '0 && tag.pass_log2 == PassesLog2[mode] &&
        32'(tag.pass) < (1 << tag.pass_log2) &&
        tag.pass_final == (32'(tag.pass) + 1 == (1 << tag.pass_log2)));
  endfunction

  // Collect the final passes in flight, youngest first
  always_comb begin
    stage_tag[0] = slot_tag_i;
    for (int unsigned i = 0; i < MetricLatency; i++) stage_tag[1+i] = delay_tags_i[i];
    for (int unsigned i = 0; i < FoldTags; i++) stage_tag[1+MetricLatency+i] = fold_tags_i[i];
    for (int unsigned p = 0; p < Stages; p++) begin
      multi[p] = stage_tag[p].pass_log2 != '0;
      active[p] = stage_tag[p].valid && stage_tag[p].pass_final &&
          (p < 1 + MetricLatency + FoldLatency || multi[p]);
      consistent[p] = tag_consistent(stage_tag[p]);
    end
  end

  // Number the tags in issue order and find overtaking
  always_comb begin
    younger = SeqWidth'(slot_tag_i.valid && !slot_tag_i.pass_final);
    for (int unsigned p = 0; p < Stages; p++) begin
      numbered[p] = !active[p] || (stage_tag[p].seq + younger + 1'b1 == seq_next_i);
      younger += SeqWidth'(active[p]);
      not_overtaken[p] = 1'b1;
      for (int unsigned q = 0; q < p; q++) begin
        if (p - q <= MultiPassExtra && active[p] && multi[p] && active[q] && !multi[q]) begin
          not_overtaken[p] = 1'b0;
        end
      end
      gap_covers[p] = !(active[p] && multi[p] && p < MultiPassExtra) ||
          32'(gap_i) >= MultiPassExtra - p;
    end
  end

  // Check that every symbol leaves the fold once, in issue order, on one path
  fold_result_in_order :
  assert property (fold_result |-> fold_i.tag.seq == results_q);
  fold_paths_apart :
  assert property (!(single_valid_i && multi_valid_i));
  fold_result_final :
  assert property (fold_i.tag.valid |-> fold_i.tag.pass_final);
  fold_symbols_counted :
  assert property (seq_next_i == results_q + younger);

  // Tags in flight
  tags_consistent :
  assert property (&consistent);
  tags_numbered :
  assert property (&numbered);
  tags_not_overtaken :
  assert property (&not_overtaken);
  tags_gap_held :
  assert property (&gap_covers);

endmodule
