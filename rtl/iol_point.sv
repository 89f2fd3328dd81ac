// Point units for table constellations

module iol_point
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type slot_t = iol_slot_t,
    parameter type point_t = iol_point_t,
    localparam int unsigned Points = point_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue slot
    input slot_t slot_i,

    // Table entries, one cycle after the slot
    input point_t [Points-1:0] entry_i,

    // Point metrics, MetricLatency cycles after the slot
    output logic [Points-1:0][MetricWidth-1:0] metric_o
);

  localparam int unsigned Heights = log2_u(Points);
  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned ChannelWidth = WWidth + 1 + BracketWidth;
  localparam int unsigned ChannelShift = WFrac + BracketFrac - MetricFrac;
  localparam int unsigned PriorSumWidth = PriorWidth + MetricFrac + 3;

  typedef logic signed [ZWidth-1:0] z_t;

  logic [Heights-1:0] height_hot;
  z_t [Lanes-1:0] lane_z_i_d1;
  z_t [Lanes-1:0] lane_z_q_d1;
  logic [Lanes-1:0][WWidth-1:0] lane_w_d1;
  logic [Lanes-1:0][WWidth-1:0] lane_w_d2;
  logic [Lanes-1:0][WWidth-1:0] lane_w_d3;
  logic [Points-1:0][PriorSumWidth-1:0] prior_sum;

  // Decode the height and delay it with the symbols
  always_comb begin
    for (int unsigned b = 0; b < Heights; b++) begin
      height_hot[b] = 32'(slot_i.tag.height) == b + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_z_i_d1[lane] <= slot_i.sym[lane].z_i;
      lane_z_q_d1[lane] <= slot_i.sym[lane].z_q;
      lane_w_d1[lane]   <= slot_i.sym[lane].w;
    end
    lane_w_d2 <= lane_w_d1;
    lane_w_d3 <= lane_w_d2;
  end

  // Build the prior sums once per symbol or pass
  iol_prior_sum #(
      .Leaves  (Points),
      .Levels  (Heights),
      .Latency (MetricLatency - 1),
      .SumWidth(PriorSumWidth)
  ) u_prior_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (slot_i.tag.valid),
      .prior_i    (slot_i.tag.prior),
      .shift_in_i (slot_i.tag.frame.profile.shift_in),
      .height_i   (slot_i.tag.height),
      .pass_i     (slot_i.tag.pass),
      .pass_log2_i(slot_i.tag.pass_log2),
      .sum_o      (prior_sum)
  );

  for (genvar u = 0; u < Points; u++) begin : g_unit
    logic [Heights-1:0][ZWidth-1:0] z_i_option;
    logic [Heights-1:0][ZWidth-1:0] z_q_option;
    logic [Heights-1:0][WWidth-1:0] w_option;

    // Route the symbol of each height
    // At height b + 1 the unit serves symbol u >> (b + 1). A multi-pass symbol
    // has the full height, so every unit serves symbol 0.
    for (genvar b = 0; b < Heights; b++) begin : g_route
      if ((u >> (b + 1)) >= int'(Lanes)) begin : g_idle
        assign z_i_option[b] = '0;
        assign z_q_option[b] = '0;
        assign w_option[b]   = '0;
      end else begin : g_lane
        assign z_i_option[b] = unsigned'(lane_z_i_d1[u>>(b+1)]);
        assign z_q_option[b] = unsigned'(lane_z_q_d1[u>>(b+1)]);
        assign w_option[b]   = lane_w_d3[u>>(b+1)];
      end
    end

    iol_point_unit #(
        .Cfg    (Cfg),
        .point_t(point_t)
    ) u_unit (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .height_hot_i(height_hot),
        .z_i_option_i(z_i_option),
        .z_q_option_i(z_q_option),
        .entry_i     (entry_i[u]),
        .w_option_i  (w_option),
        .prior_sum_i (prior_sum[u]),
        .metric_o    (metric_o[u])
    );
  end

`ifndef SYNTHESIS
  // Table bound of the numerics: |2Re(z conj a)| <= 64 and |a|^2 < 8
  localparam logic signed [BracketWidth-1:0] BracketLimit = BracketWidth'(72) <<< BracketFrac;
  localparam int unsigned SquareWidth = 2 * PointWidth + 1;
  localparam int unsigned KeptWidth = MetricWidth + ChannelShift;

  typedef struct packed {
    logic       table_slot;
    logic [2:0] height;
    logic [2:0] sym_count;
    logic [1:0] pass_log2;
  } check_t;

  check_t [MetricLatency:0] check;
  logic [MetricLatency:0][Points-1:0] unit_busy;
  logic [Points-1:0] norm_matches;
  logic [Points-1:0] bracket_in_range;
  logic [Points-1:0] metric_fits;

  // Track table slots and the units that serve their symbols
  assign check[0] = '{
          table_slot: slot_i.tag.valid && slot_i.tag.frame.profile.table_mode,
          height: slot_i.tag.height,
          sym_count: slot_i.tag.sym_count,
          pass_log2: slot_i.tag.pass_log2
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check[MetricLatency:1] <= '0;
    end else begin
      check[MetricLatency:1] <= check[MetricLatency-1:0];
    end
  end

  always_comb begin
    for (int unsigned stage = 0; stage <= MetricLatency; stage++) begin
      for (int unsigned u = 0; u < Points; u++) begin
        unit_busy[stage][u] = check[stage].table_slot && (check[stage].pass_log2 != 0
            || u < (32'(check[stage].sym_count) << check[stage].height));
      end
    end
  end

  for (genvar u = 0; u < Points; u++) begin : g_check
    logic signed [SquareWidth-1:0] square_sum;

    assign square_sum = SquareWidth'(entry_i[u].a_i) * SquareWidth'(entry_i[u].a_i)
        + SquareWidth'(entry_i[u].a_q) * SquareWidth'(entry_i[u].a_q);
    assign norm_matches[u] = entry_i[u].norm
        == NormWidth'(unsigned'(square_sum >>> (2 * PointFrac - NormFrac)));
    assign bracket_in_range[u] = g_unit[u].u_unit.bracket_q <= BracketLimit
        && g_unit[u].u_unit.bracket_q >= -BracketLimit;
    assign metric_fits[u] = &g_unit[u].u_unit.channel_product[ChannelWidth-1:KeptWidth-1]
        || ~|g_unit[u].u_unit.channel_product[ChannelWidth-1:KeptWidth-1];
  end

  a_table_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check[0].table_slot |-> check[0].height >= 1 && 32'(check[0].height) <= Heights
      && check[0].sym_count >= 1 && 32'(check[0].sym_count) <= Lanes
      && (32'(check[0].sym_count) << check[0].height) <= Points
      && (check[0].pass_log2 == 0 || (32'(check[0].height) == Heights && check[0].sym_count == 1)))
  else
    $error("iol_point: table slot of height %0d, %0d symbols", check[0].height, check[0].sym_count);

  a_entry_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (unit_busy[1] & ~norm_matches) == '0)
  else $error("iol_point: table entry norm differs from a_i^2 + a_q^2");

  a_bracket_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (unit_busy[4] & ~bracket_in_range) == '0)
  else $error("iol_point: bracket beyond the table bound");

  a_metric_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (unit_busy[MetricLatency] & ~metric_fits) == '0)
  else $error("iol_point: metric overflow");
`endif

endmodule
