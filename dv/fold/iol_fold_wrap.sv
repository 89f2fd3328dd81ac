// Fold with flat ports for the testbench

module iol_fold_wrap
  import iol_pkg::*;
#(
    localparam iol_cfg_t Cfg = IolDefaultCfg,
    localparam int unsigned Slices = slice_count(Cfg),
    localparam int unsigned Points = point_count(Cfg)
) (
    input logic clk,
    input logic rst_ni,

    // Tag fields of the slot
    input logic                           in_valid,
    input logic                           in_table_mode,
    input logic [                    3:0] in_order_log2,
    input logic                           in_iterative,
    input logic                           in_extrinsic,
    input logic                           in_max_log,
    input logic [         ShiftWidth-1:0] in_shift_in,
    input logic [         ShiftWidth-1:0] in_shift_out,
    input logic [  ProfileIndexWidth-1:0] in_profile_index,
    input logic                           in_bank,
    input logic [                    2:0] in_height,
    input logic [                    2:0] in_sym_count,
    input logic [                    1:0] in_pass,
    input logic [                    1:0] in_pass_log2,
    input logic                           in_pass_final,
    input logic                           in_first,
    input logic                           in_last,
    input logic [                    5:0] in_llr_count,
    input logic [                    1:0] in_credits,
    input logic [           SeqWidth-1:0] in_seq,
    input logic [SlotLlrs*PriorWidth-1:0] in_prior,

    // Leaves, element i in bits 30i and up
    input logic [Slices*MetricWidth-1:0] slice_metric,
    input logic [Points*MetricWidth-1:0] point_metric,

    // Result
    output logic                            out_valid,
    output logic                            out_table_mode,
    output logic [                     3:0] out_order_log2,
    output logic                            out_iterative,
    output logic                            out_extrinsic,
    output logic                            out_max_log,
    output logic [          ShiftWidth-1:0] out_shift_in,
    output logic [          ShiftWidth-1:0] out_shift_out,
    output logic [   ProfileIndexWidth-1:0] out_profile_index,
    output logic                            out_bank,
    output logic [                     2:0] out_height,
    output logic [                     2:0] out_sym_count,
    output logic [                     1:0] out_pass,
    output logic [                     1:0] out_pass_log2,
    output logic                            out_pass_final,
    output logic                            out_first,
    output logic                            out_last,
    output logic [                     5:0] out_llr_count,
    output logic [                     1:0] out_credits,
    output logic [            SeqWidth-1:0] out_seq,
    output logic [ SlotLlrs*PriorWidth-1:0] out_prior,
    output logic [SlotLlrs*MetricWidth-1:0] out_sum0,
    output logic [SlotLlrs*MetricWidth-1:0] out_sum1
);

  iol_tag_t tag;
  iol_fold_t fold;
  logic fold_rst_n;

  // Keep the fold in reset until the first reset pulse ends, because the
  // simulator starts with a random value on rst_ni.
  logic power_on = 1'b1;

  always @(posedge rst_ni) power_on <= 1'b0;

  assign fold_rst_n = rst_ni && !power_on;

  // Assemble the tag
  always_comb begin
    tag = '0;
    tag.valid = in_valid;
    tag.frame.profile.table_mode = in_table_mode;
    tag.frame.profile.order_log2 = in_order_log2;
    tag.frame.profile.iterative = in_iterative;
    tag.frame.profile.extrinsic = in_extrinsic;
    tag.frame.profile.max_log = in_max_log;
    tag.frame.profile.shift_in = in_shift_in;
    tag.frame.profile.shift_out = in_shift_out;
    tag.frame.profile_index = in_profile_index;
    tag.frame.bank = in_bank;
    tag.height = in_height;
    tag.sym_count = in_sym_count;
    tag.pass = in_pass;
    tag.pass_log2 = in_pass_log2;
    tag.pass_final = in_pass_final;
    tag.first = in_first;
    tag.last = in_last;
    tag.llr_count = in_llr_count;
    tag.credits = in_credits;
    tag.seq = in_seq;
    tag.prior = in_prior;
  end

  iol_fold #(
      .Cfg(Cfg)
  ) u_fold (
      .clk_i         (clk),
      .rst_ni        (fold_rst_n),
      .tag_i         (tag),
      .slice_metric_i(slice_metric),
      .point_metric_i(point_metric),
      .leaf_table_i  ({leaf_select_copies(Cfg) {in_table_mode}}),
      .fold_o        (fold)
  );

  // Split the result
  assign out_valid = fold.tag.valid;
  assign out_table_mode = fold.tag.frame.profile.table_mode;
  assign out_order_log2 = fold.tag.frame.profile.order_log2;
  assign out_iterative = fold.tag.frame.profile.iterative;
  assign out_extrinsic = fold.tag.frame.profile.extrinsic;
  assign out_max_log = fold.tag.frame.profile.max_log;
  assign out_shift_in = fold.tag.frame.profile.shift_in;
  assign out_shift_out = fold.tag.frame.profile.shift_out;
  assign out_profile_index = fold.tag.frame.profile_index;
  assign out_bank = fold.tag.frame.bank;
  assign out_height = fold.tag.height;
  assign out_sym_count = fold.tag.sym_count;
  assign out_pass = fold.tag.pass;
  assign out_pass_log2 = fold.tag.pass_log2;
  assign out_pass_final = fold.tag.pass_final;
  assign out_first = fold.tag.first;
  assign out_last = fold.tag.last;
  assign out_llr_count = fold.tag.llr_count;
  assign out_credits = fold.tag.credits;
  assign out_seq = fold.tag.seq;
  assign out_prior = fold.tag.prior;
  assign out_sum0 = fold.sum0;
  assign out_sum1 = fold.sum1;

endmodule
