// Two-stage max* cell

module iol_maxstar
  import iol_pkg::*;
(
    input logic clk_i,

    input logic [MetricWidth-1:0] x_i,
    input logic [MetricWidth-1:0] y_i,
    input logic                   max_log_i,

    // max*(x, y), MaxStarLatency cycles after the inputs
    output logic [MetricWidth-1:0] sum_o
);

  function automatic int unsigned largest_value();
    int unsigned result = 0;
    for (int unsigned s = 0; s < MaxStarSegments; s++) result = max_u(result, MaxStarValue[s]);
    return result;
  endfunction

  localparam int unsigned DiffWidth = MetricWidth + 1;
  localparam int unsigned DistanceWidth = $clog2(MaxStarEnd);
  localparam int unsigned CorrectionWidth = $clog2(largest_value() + 1);
  localparam int unsigned SlopeWidth = max_u(DistanceWidth + 1, CorrectionWidth);
  localparam int unsigned UpperWidth = MetricWidth - CorrectionWidth;

  logic [DiffWidth-1:0] x_minus_y;
  logic [DiffWidth-1:0] y_minus_x;
  logic x_larger;
  logic [DiffWidth-1:0] distance;

  logic [MetricWidth-1:0] larger_q;
  logic [DistanceWidth-1:0] distance_q;
  logic far_q;
  logic max_log_q;

  logic [MaxStarSegments-1:0][CorrectionWidth-1:0] segment_correction;
  logic [CorrectionWidth-1:0] correction;
  logic [CorrectionWidth:0] low_sum;
  logic [UpperWidth-1:0] upper;
  logic [UpperWidth-1:0] upper_next;

  // Subtract both ways and pick the larger input. The differences are one
  // bit wider than a metric, because metrics of opposite sign can be further
  // apart than the metric range.
  assign x_minus_y = {x_i[MetricWidth-1], x_i} - {y_i[MetricWidth-1], y_i};
  assign y_minus_x = {y_i[MetricWidth-1], y_i} - {x_i[MetricWidth-1], x_i};
  assign x_larger  = !x_minus_y[DiffWidth-1];
  assign distance  = x_larger ? x_minus_y : y_minus_x;

  always_ff @(posedge clk_i) begin
    larger_q <= x_larger ? x_i : y_i;
    distance_q <= distance[DistanceWidth-1:0];
    far_q <= distance >= DiffWidth'(MaxStarEnd);
    max_log_q <= max_log_i;
  end

  // Evaluate every segment, at most one of them is selected
  for (genvar s = 0; s < MaxStarSegments; s++) begin : g_segment
    localparam logic [DistanceWidth-1:0] Start = DistanceWidth'(MaxStarBreak[s]);
    localparam logic [SlopeWidth-1:0] Value = SlopeWidth'(MaxStarValue[s]);

    logic above_start;
    logic below_stop;
    logic in_segment;
    logic [SlopeWidth-1:0] slope;

    if (MaxStarBreak[s] == 0) begin : g_from_zero
      assign above_start = 1'b1;
    end else begin : g_from_break
      assign above_start = distance_q >= Start;
    end

    // The last segment runs to MaxStarEnd, which the far flag already covers
    if (s == MaxStarSegments - 1) begin : g_to_end
      assign below_stop = 1'b1;
    end else begin : g_to_break
      assign below_stop = distance_q < DistanceWidth'(MaxStarBreak[s+1]);
    end

    assign in_segment = above_start && below_stop;

    // Form the slope from the offset into the segment
    if (MaxStarShiftA[s] == 0 && MaxStarShiftB[s] == 0) begin : g_flat
      assign slope = '0;
    end else begin : g_sloped
      logic [DistanceWidth-1:0] offset;
      logic [SlopeWidth-1:0] slope_a;
      logic [SlopeWidth-1:0] slope_b;

      assign offset = distance_q - Start;

      if (MaxStarShiftA[s] == 0) begin : g_no_slope_a
        assign slope_a = '0;
      end else begin : g_slope_a
        assign slope_a = SlopeWidth'(offset >> MaxStarShiftA[s]);
      end

      if (MaxStarShiftB[s] == 0) begin : g_no_slope_b
        assign slope_b = '0;
      end else begin : g_slope_b
        assign slope_b = SlopeWidth'(offset >> MaxStarShiftB[s]);
      end

      assign slope = slope_a + slope_b;
    end

    // Clamp at zero where the slope passes the value
    assign segment_correction[s] =
        (in_segment && slope <= Value) ? CorrectionWidth'(Value - slope) : '0;
  end

  // Merge the segments, max-log and far inputs take no correction
  always_comb begin
    correction = '0;
    for (int unsigned s = 0; s < MaxStarSegments; s++) correction |= segment_correction[s];
    if (far_q || max_log_q) correction = '0;
  end

  // Add the correction into the low bits and carry-select the upper bits
  assign low_sum = {1'b0, larger_q[CorrectionWidth-1:0]} + {1'b0, correction};
  assign upper = larger_q[MetricWidth-1:CorrectionWidth];
  assign upper_next = upper + UpperWidth'(1'b1);

  always_ff @(posedge clk_i) begin
    sum_o <= {low_sum[CorrectionWidth] ? upper_next : upper, low_sum[CorrectionWidth-1:0]};
  end

  // Check the segment table
  if (MaxStarBreak[0] != 0) begin : g_bad_first_break
    $error("The first max* segment must start at 0.");
  end

  for (genvar s = 1; s < MaxStarSegments; s++) begin : g_check_break
    if (MaxStarBreak[s] <= MaxStarBreak[s-1] || MaxStarBreak[s] >= MaxStarEnd) begin : g_bad_break
      $error("The max* breakpoints must increase and stay below MaxStarEnd.");
    end
  end

endmodule
