// Level slice

module iol_slice
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    localparam int unsigned Heights = Cfg.MaxQamLog2 / 2,
    localparam int unsigned OffsetWidth = NormWidth + 1,
    localparam int unsigned PriorSumWidth = PriorWidth + MetricFrac + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Height and axis component, with the slot
    input logic [Heights-1:0]             height_hot_i,
    input logic [Heights-1:0][ZWidth-1:0] z_option_i,

    // Level constants of every height, tied off by the axis
    input logic [Heights-1:0][ PointWidth-1:0] amp_i,
    input logic [Heights-1:0][OffsetWidth-1:0] offset_i,

    // Lane w of every height, two cycles after the slot
    input logic [Heights-1:0][WWidth-1:0] w_option_i,

    // Prior term, MetricLatency - 1 cycles after the slot
    input logic [PriorSumWidth-1:0] prior_sum_i,

    // Level metric, MetricLatency cycles after the slot
    output logic [MetricWidth-1:0] metric_o
);

  localparam int unsigned LevelWidth = ZWidth + PointWidth;
  localparam int unsigned LevelShift = ZFrac + PointFrac - BracketFrac - 1;
  localparam int unsigned ChannelWidth = WWidth + 1 + BracketWidth;
  localparam int unsigned ChannelShift = WFrac + BracketFrac - MetricFrac;

  typedef logic signed [ZWidth-1:0] z_t;
  typedef logic signed [PointWidth-1:0] amp_t;
  typedef logic signed [OffsetWidth-1:0] offset_t;

  z_t z;
  z_t z_q;
  logic [Heights-1:0] height_hot_d1;
  logic [Heights-1:0] height_hot_d2;
  amp_t amp;
  offset_t offset;
  logic [WWidth-1:0] w;
  logic [WWidth-1:0] w_q;
  logic signed [LevelWidth-1:0] level_product;
  logic signed [BracketWidth-1:0] bracket;
  logic signed [ChannelWidth-1:0] channel_product;
  logic signed [MetricWidth-1:0] metric_q;

  // Select z by height
  always_comb begin
    z = '0;
    for (int unsigned b = 0; b < Heights; b++) begin
      z |= height_hot_i[b] ? z_t'(z_option_i[b]) : z_t'(0);
    end
  end

  // Keep a copy of the height in every slice
  // The decoded height reaches every slice and every bit of its operand
  // selects, so each slice registers its own copy to cut that fan-out.
  always_ff @(posedge clk_i) begin
    z_q <= z;
    height_hot_d1 <= height_hot_i;
    height_hot_d2 <= height_hot_d1;
  end

  // Select the level constants
  always_comb begin
    amp = '0;
    offset = '0;
    w = '0;
    for (int unsigned b = 0; b < Heights; b++) begin
      amp |= height_hot_d1[b] ? amp_t'(amp_i[b]) : amp_t'(0);
      offset |= height_hot_d2[b] ? offset_t'(offset_i[b]) : offset_t'(0);
      w |= height_hot_d2[b] ? w_option_i[b] : '0;
    end
  end

  // Form the bracket 2za - a^2, the norm entering as the addend
  iol_mult #(
      .AWidth    (ZWidth),
      .BWidth    (PointWidth),
      .SplitWidth(PointWidth / 2)
  ) u_level (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (z_q),
      .b_i      (amp),
      .addend_i (LevelWidth'(offset) <<< LevelShift),
      .product_o(level_product)
  );

  assign bracket = BracketWidth'(level_product >>> LevelShift);

  always_ff @(posedge clk_i) begin
    w_q <= w;
  end

  iol_mult #(
      .AWidth    (WWidth + 1),
      .BWidth    (BracketWidth),
      .SplitWidth(BracketWidth / 2)
  ) u_channel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({1'b0, w_q})),
      .b_i      (bracket),
      .addend_i ('0),
      .product_o(channel_product)
  );

  // Add the prior term
  always_ff @(posedge clk_i) begin
    metric_q <= MetricWidth'(channel_product >>> ChannelShift) + MetricWidth'($signed(prior_sum_i));
  end

  assign metric_o = unsigned'(metric_q);

`ifndef SYNTHESIS
  a_height_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(height_hot_i))
  else $error("iol_slice: height select %b is not one-hot", height_hot_i);
`endif

endmodule
