// Level slices for square QAM

module iol_axis
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type slot_t = iol_slot_t,
    localparam int unsigned Slices = slice_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue slot
    input slot_t slot_i,

    // Level metrics, MetricLatency cycles after the slot
    output logic [Slices-1:0][MetricWidth-1:0] metric_o
);

  localparam int unsigned Heights = Cfg.MaxQamLog2 / 2;
  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned ChannelShift = WFrac + BracketFrac - MetricFrac;
  localparam int unsigned PriorSumWidth = PriorWidth + MetricFrac + 3;
  localparam int unsigned OffsetWidth = NormWidth + 1;

  typedef logic [Heights-1:0][PointWidth-1:0] amp_table_t;
  typedef logic [Heights-1:0][NormWidth-1:0] norm_table_t;
  typedef logic [Heights-1:0][OffsetWidth-1:0] offset_table_t;

  logic [Heights-1:0] height_hot;
  logic [Lanes-1:0][WWidth-1:0] lane_w_d1;
  logic [Lanes-1:0][WWidth-1:0] lane_w_d2;
  logic [Slices-1:0][PriorSumWidth-1:0] prior_sum;

  // Inverse of the reflected Gray code
  function automatic int unsigned gray_inverse(int unsigned label);
    int unsigned value = label;
    for (int unsigned shift = 1; shift < 8; shift++) begin
      value ^= label >> shift;
    end
    return value;
  endfunction

  // Signed level index r = L - 1 - 2 ginv(label) of a slice at one height
  function automatic int signed raw_level(int unsigned slice, int unsigned height);
    int unsigned levels = 1 << height;
    return int'(levels) - 1 - 2 * int'(gray_inverse(slice % levels));
  endfunction

  function automatic logic [4:0] amp_index(int signed raw);
    int unsigned magnitude = unsigned'(raw < 0 ? -raw : raw);
    return 5'((magnitude - 1) / 2);
  endfunction

  // Level constants of a slice for every height
  function automatic amp_table_t slice_amp(int unsigned slice);
    amp_table_t result;
    for (int unsigned b = 0; b < Heights; b++) begin
      int signed raw = raw_level(slice, b + 1);
      logic [PointWidth-1:0] amp = iol_level_pkg::level_amp(3'(b + 1), amp_index(raw));
      result[b] = raw < 0 ? -amp : amp;
    end
    return result;
  endfunction

  function automatic norm_table_t slice_norm(int unsigned slice);
    norm_table_t result;
    for (int unsigned b = 0; b < Heights; b++) begin
      result[b] = iol_level_pkg::level_norm(3'(b + 1), amp_index(raw_level(slice, b + 1)));
    end
    return result;
  endfunction

  // Negate the norms, which the level multiply takes as its addend
  function automatic offset_table_t slice_offset(int unsigned slice);
    norm_table_t   norm = slice_norm(slice);
    offset_table_t result;
    for (int unsigned b = 0; b < Heights; b++) begin
      result[b] = -OffsetWidth'(norm[b]);
    end
    return result;
  endfunction

  // Decode the height and delay w
  always_comb begin
    for (int unsigned b = 0; b < Heights; b++) begin
      height_hot[b] = 32'(slot_i.tag.height) == b + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_w_d1[lane] <= slot_i.sym[lane].w;
    end
    lane_w_d2 <= lane_w_d1;
  end

  // Build the prior sums once per axis
  iol_prior_sum #(
      .Leaves  (Slices),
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
      .pass_i     (2'd0),
      .pass_log2_i(2'd0),
      .sum_o      (prior_sum)
  );

  for (genvar i = 0; i < Slices; i++) begin : g_slice
    localparam amp_table_t Amp = slice_amp(i);
    localparam offset_table_t Offset = slice_offset(i);

    logic [Heights-1:0][ZWidth-1:0] z_option;
    logic [Heights-1:0][WWidth-1:0] w_option;

    // Route the axis component of each height
    // Height b + 1 puts symbol i >> (b + 2) on this slice, its Q axis when bit
    // b + 1 of i is set. Slices past the last lane see zero.
    for (genvar b = 0; b < Heights; b++) begin : g_route
      if ((i >> (b + 2)) >= int'(Lanes)) begin : g_idle
        assign z_option[b] = '0;
        assign w_option[b] = '0;
      end else if (((i >> (b + 1)) % 2) == 1) begin : g_quadrature
        assign z_option[b] = unsigned'(slot_i.sym[i>>(b+2)].z_q);
        assign w_option[b] = lane_w_d2[i>>(b+2)];
      end else begin : g_in_phase
        assign z_option[b] = unsigned'(slot_i.sym[i>>(b+2)].z_i);
        assign w_option[b] = lane_w_d2[i>>(b+2)];
      end
    end

    iol_slice #(
        .Cfg(Cfg)
    ) u_slice (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .height_hot_i(height_hot),
        .z_option_i  (z_option),
        .amp_i       (Amp),
        .offset_i    (Offset),
        .w_option_i  (w_option),
        .prior_sum_i (prior_sum[i]),
        .metric_o    (metric_o[i])
    );
  end

`ifndef SYNTHESIS
  // Square bound of the numerics: |2za| <= 19.3 and a^2 <= 1.46
  localparam logic signed [BracketWidth-1:0] BracketLimit = BracketWidth'(21) <<< BracketFrac;
  localparam int unsigned BracketStage = 3;

  logic [MetricLatency:0] valid_d;
  logic [BracketStage:0] square_d;
  logic [Slices-1:0] bracket_in_range;
  logic [Slices-1:0] metric_fits;

  // Track valid slots through the pipeline
  assign valid_d[0]  = slot_i.tag.valid;
  assign square_d[0] = slot_i.tag.valid && !slot_i.tag.frame.profile.table_mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d[MetricLatency:1] <= '0;
      square_d[BracketStage:1] <= '0;
    end else begin
      valid_d[MetricLatency:1] <= valid_d[MetricLatency-1:0];
      square_d[BracketStage:1] <= square_d[BracketStage-1:0];
    end
  end

  for (genvar i = 0; i < Slices; i++) begin : g_check
    logic signed [MetricWidth:0] channel;
    logic signed [MetricWidth:0] prior;
    logic signed [MetricWidth:0] exact_metric;

    assign bracket_in_range[i] = g_slice[i].u_slice.bracket < BracketLimit
        && g_slice[i].u_slice.bracket > -BracketLimit;
    assign channel = (MetricWidth + 1)'(g_slice[i].u_slice.channel_product >>> ChannelShift);
    assign prior = (MetricWidth + 1)'($signed(prior_sum[i]));
    assign exact_metric = channel + prior;
    assign metric_fits[i] = exact_metric[MetricWidth] == exact_metric[MetricWidth-1];
  end

  a_square_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      square_d[0] |-> slot_i.tag.height >= 1 && 32'(slot_i.tag.height) <= Heights
      && slot_i.tag.sym_count >= 1 && 32'(slot_i.tag.sym_count) <= Lanes
      && (32'(slot_i.tag.sym_count) << (slot_i.tag.height + 1)) <= Slices)
  else
    $error(
        "iol_axis: square slot of height %0d, %0d symbols", slot_i.tag.height, slot_i.tag.sym_count
    );

  a_bracket_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) square_d[BracketStage] |-> &bracket_in_range)
  else $error("iol_axis: bracket beyond the square bound");

  a_metric_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_d[MetricLatency-1] |-> &metric_fits)
  else $error("iol_axis: metric overflow");
`endif

endmodule
