// Point unit

module iol_point_unit
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type point_t = iol_point_t,
    localparam int unsigned Heights = log2_u(point_count(Cfg)),
    localparam int unsigned PriorSumWidth = PriorWidth + MetricFrac + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Height, with the slot
    input logic [Heights-1:0] height_hot_i,

    // Lane z of every height, one cycle after the slot
    input logic [Heights-1:0][ZWidth-1:0] z_i_option_i,
    input logic [Heights-1:0][ZWidth-1:0] z_q_option_i,

    // Table entry, one cycle after the slot
    input point_t entry_i,

    // Lane w of every height, three cycles after the slot
    input logic [Heights-1:0][WWidth-1:0] w_option_i,

    // Prior term, MetricLatency - 1 cycles after the slot
    input logic [PriorSumWidth-1:0] prior_sum_i,

    // Point metric, MetricLatency cycles after the slot
    output logic [MetricWidth-1:0] metric_o
);

  localparam int unsigned AxisWidth = ZWidth + PointWidth;
  localparam int unsigned DotWidth = AxisWidth + 1;
  localparam int unsigned DotShift = ZFrac + PointFrac - BracketFrac - 1;
  localparam int unsigned OffsetWidth = NormWidth + 1;
  localparam int unsigned ChannelWidth = WWidth + 1 + BracketWidth;
  localparam int unsigned ChannelShift = WFrac + BracketFrac - MetricFrac;

  typedef logic signed [ZWidth-1:0] z_t;

  logic [Heights-1:0] height_hot_d1;
  logic [Heights-1:0] height_hot_d2;
  logic [Heights-1:0] height_hot_d3;
  z_t z_i;
  z_t z_q;
  logic [WWidth-1:0] w;
  logic signed [OffsetWidth-1:0] offset_q;
  logic signed [AxisWidth-1:0] in_phase_product;
  logic signed [AxisWidth-1:0] quadrature_product;
  logic signed [DotWidth-1:0] dot;
  logic signed [BracketWidth-1:0] bracket_q;
  logic [WWidth-1:0] w_q;
  logic signed [ChannelWidth-1:0] channel_product;

  // Keep a copy of the height in every unit
  // The decoded height reaches every unit and every bit of its operand
  // selects, so each unit registers its own copy to cut that fan-out.
  always_ff @(posedge clk_i) begin
    height_hot_d1 <= height_hot_i;
    height_hot_d2 <= height_hot_d1;
    height_hot_d3 <= height_hot_d2;
  end

  // Select the symbol by height
  always_comb begin
    z_i = '0;
    z_q = '0;
    w   = '0;
    for (int unsigned b = 0; b < Heights; b++) begin
      z_i |= height_hot_d1[b] ? z_i_option_i[b] : z_t'(0);
      z_q |= height_hot_d1[b] ? z_q_option_i[b] : z_t'(0);
      w |= height_hot_d3[b] ? w_option_i[b] : '0;
    end
  end

  // Negate the norm ahead of the in-phase sum
  always_ff @(posedge clk_i) begin
    offset_q <= -$signed(OffsetWidth'(entry_i.norm));
  end

  // Take the norm off the in-phase product so the bracket is one add
  iol_mult #(
      .AWidth    (ZWidth),
      .BWidth    (PointWidth),
      .SplitWidth(PointWidth / 2)
  ) u_in_phase (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (z_i),
      .b_i      (entry_i.a_i),
      .addend_i (AxisWidth'(offset_q) <<< DotShift),
      .product_o(in_phase_product)
  );

  iol_mult #(
      .AWidth    (ZWidth),
      .BWidth    (PointWidth),
      .SplitWidth(PointWidth / 2)
  ) u_quadrature (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      (z_q),
      .b_i      (entry_i.a_q),
      .addend_i ('0),
      .product_o(quadrature_product)
  );

  // Form the bracket
  assign dot = DotWidth'(in_phase_product) + DotWidth'(quadrature_product);

  always_ff @(posedge clk_i) begin
    bracket_q <= BracketWidth'(dot >>> DotShift);
    w_q <= w;
  end

  // Multiply by w and add the prior term
  iol_mult #(
      .AWidth    (WWidth + 1),
      .BWidth    (BracketWidth),
      .SplitWidth(BracketWidth / 2)
  ) u_channel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_i      ($signed({1'b0, w_q})),
      .b_i      (bracket_q),
      .addend_i (ChannelWidth'($signed(prior_sum_i)) <<< ChannelShift),
      .product_o(channel_product)
  );

  assign metric_o = unsigned'(MetricWidth'(channel_product >>> ChannelShift));

`ifndef SYNTHESIS
  a_height_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(height_hot_i))
  else $error("iol_point_unit: height select %b is not one-hot", height_hot_i);
`endif

endmodule
