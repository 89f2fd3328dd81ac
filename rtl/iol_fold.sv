// Two-class max* fold

module iol_fold
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type tag_t = iol_tag_t,
    parameter type fold_t = iol_fold_t,
    localparam int unsigned Slices = slice_count(Cfg),
    localparam int unsigned Points = point_count(Cfg),
    localparam int unsigned LeafSelects = leaf_select_copies(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Leaf metrics and the tag of their slot
    input tag_t                               tag_i,
    input logic [Slices-1:0][MetricWidth-1:0] slice_metric_i,
    input logic [Points-1:0][MetricWidth-1:0] point_metric_i,

    // Copies of the tag's table mode, one per group of LeafSelectGroup leaves
    input logic [LeafSelects-1:0] leaf_table_i,

    // Class sums per LLR position, tag.valid marks a result
    output fold_t fold_o
);

  localparam int unsigned Height = fold_height(Cfg);
  localparam int unsigned Leaves = fold_leaves(Cfg);
  localparam int unsigned Blocks = fold_blocks(Cfg);
  localparam int unsigned Latency = fold_latency(Cfg);
  localparam int unsigned LeavesLog2 = log2_u(Leaves);
  localparam int unsigned PassHeight = log2_u(Points);
  localparam int unsigned TableLog2 = log2_u(Cfg.TableDepth);
  localparam int unsigned PassLog2Max = (TableLog2 > PassHeight) ? TableLog2 - PassHeight : 0;
  localparam bit MultiPass = PassLog2Max != 0;
  localparam int unsigned TagDepth = MultiPass ? Latency + MultiPassExtra : Latency;
  localparam int unsigned HeightWidth = $bits(tag_i.height);

  typedef logic [MetricWidth-1:0] metric_t;
  typedef metric_t [1:0] pair_t;

  // LLR positions that a single-pass slot of this height can fill
  function automatic int unsigned height_llrs(int unsigned height);
    int unsigned square_llrs = 0;
    int unsigned table_llrs = 0;
    if (2 * height <= Cfg.MaxQamLog2) begin
      square_llrs = min_u(Cfg.Lanes, Slices >> (height + 1)) * 2 * height;
    end
    if (height <= log2_u(min_u(Cfg.TableDepth, Points))) begin
      table_llrs = min_u(Cfg.Lanes, Points >> height) * height;
    end
    return min_u(SlotLlrs, max_u(square_llrs, table_llrs));
  endfunction

  // LLR positions held after the merge at a fold depth. The carry registers
  // hold only the positions that a smaller height can fill, to save area.
  function automatic int unsigned carry_width(int unsigned depth);
    int unsigned result = 0;
    for (int unsigned height = 1; height <= depth + 1; height++) begin
      result = max_u(result, height_llrs(height));
    end
    return result;
  endfunction

  tag_t [TagDepth-1:0] tag_q;
  logic [Height-1:0][HeightWidth-1:0] stage_height;
  logic [Height-2:0] stage_max_log;

  // The shared tree is kept in heap order. Node i folds nodes 2i and 2i+1,
  // and leaf j is node Leaves + j.
  metric_t tree[2*Blocks : 2*Leaves-1];

  logic single_valid;
  logic multi_valid;
  pair_t [SlotLlrs-1:0] single_sum;
  pair_t [SlotLlrs-1:0] multi_sum;

  // Delay the tag along the fold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= tag_i;
      for (int unsigned i = 1; i < TagDepth; i++) tag_q[i] <= tag_q[i-1];
    end
  end

  // Tap the height and max-log mode at the start of each max* level
  for (genvar depth = 0; depth < Height; depth++) begin : g_stage
    if (depth == 0) begin : g_input
      assign stage_height[depth] = tag_i.height;
    end else begin : g_delayed
      assign stage_height[depth] = tag_q[2*depth-1].height;
    end

    if (depth == 0) begin : g_input_mode
      assign stage_max_log[depth] = tag_i.frame.profile.max_log;
    end else if (depth < Height - 1) begin : g_delayed_mode
      assign stage_max_log[depth] = tag_q[2*depth-1].frame.profile.max_log;
    end
  end

  // Select slice or point leaves
  for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
    metric_t slice_leaf;
    metric_t point_leaf;

    if (leaf < Slices) begin : g_slice
      assign slice_leaf = slice_metric_i[leaf];
    end else begin : g_no_slice
      assign slice_leaf = '0;
    end

    if (leaf < Points) begin : g_point
      assign point_leaf = point_metric_i[leaf];
    end else begin : g_no_point
      assign point_leaf = '0;
    end

    assign tree[Leaves+leaf] = leaf_table_i[leaf/LeafSelectGroup] ? point_leaf : slice_leaf;
  end

  // Build the shared tree up to the halves of each block
  for (genvar node = 2 * Blocks; node < Leaves; node++) begin : g_tree
    localparam int unsigned Level = LeavesLog2 - log2_u(node);

    iol_maxstar u_cell (
        .clk_i    (clk_i),
        .x_i      (tree[2*node]),
        .y_i      (tree[2*node+1]),
        .max_log_i(stage_max_log[Level-1]),
        .sum_o    (tree[node])
    );
  end

  // Fold the classes of every aligned group, all heights at once. Bit k of a
  // group is the max* of bit k-1 of its two halves, which regroups the class
  // trees of the fold order without changing any operand.
  for (genvar height = 1; height <= Height; height++) begin : g_height
    localparam int unsigned Groups = Leaves >> height;

    metric_t class0[height][Groups];
    metric_t class1[height][Groups];

    for (genvar group = 0; group < Groups; group++) begin : g_group
      // Split the group into halves for its first bit
      assign class0[0][group] = tree[2*(Groups+group)];
      assign class1[0][group] = tree[2*(Groups+group)+1];

      // Combine each later bit from the same bit of both halves
      for (genvar label_bit = 1; label_bit < height; label_bit++) begin : g_bit
        iol_maxstar u_class0 (
            .clk_i    (clk_i),
            .x_i      (g_height[height-1].class0[label_bit-1][2*group]),
            .y_i      (g_height[height-1].class0[label_bit-1][2*group+1]),
            .max_log_i(stage_max_log[height-2]),
            .sum_o    (class0[label_bit][group])
        );

        iol_maxstar u_class1 (
            .clk_i    (clk_i),
            .x_i      (g_height[height-1].class1[label_bit-1][2*group]),
            .y_i      (g_height[height-1].class1[label_bit-1][2*group+1]),
            .max_log_i(stage_max_log[height-2]),
            .sum_o    (class1[label_bit][group])
        );
      end
    end
  end

  // Pick up each height's sums at its own depth and carry them to the end
  for (genvar depth = 0; depth < Height - 1; depth++) begin : g_carry
    localparam int unsigned Fresh = depth + 1;
    localparam int unsigned Available = height_llrs(Fresh);
    localparam int unsigned Kept = (depth == 0) ? 0 : carry_width(depth - 1);
    localparam int unsigned Width = carry_width(depth);

    pair_t [Width-1:0] merged;
    pair_t [Width-1:0] middle_q;
    pair_t [Width-1:0] carry_q;

    for (genvar position = 0; position < Width; position++) begin : g_position
      localparam int unsigned Group = position / Fresh;
      localparam int unsigned LabelBit = position % Fresh;

      if (position < Available) begin : g_available
        pair_t fresh;

        assign fresh[0] = g_height[Fresh].class0[LabelBit][Group];
        assign fresh[1] = g_height[Fresh].class1[LabelBit][Group];

        if (position >= Kept) begin : g_fresh
          assign merged[position] = fresh;
        end else begin : g_merge
          assign merged[position] = (stage_height[depth] == HeightWidth'(Fresh)) ?
              fresh : g_carry[depth-1].carry_q[position];
        end
      end else begin : g_keep
        assign merged[position] = g_carry[depth-1].carry_q[position];
      end
    end

    always_ff @(posedge clk_i) begin
      middle_q <= merged;
      carry_q  <= middle_q;
    end
  end

  // Merge the full-height sums with the carried ones
  for (genvar position = 0; position < SlotLlrs; position++) begin : g_single
    localparam int unsigned Group = position / Height;
    localparam int unsigned LabelBit = position % Height;
    localparam bit Available = position < height_llrs(Height);
    localparam bit Carried = position < carry_width(Height - 2);

    pair_t fresh;
    pair_t carried;

    if (Available) begin : g_fresh
      assign fresh[0] = g_height[Height].class0[LabelBit][Group];
      assign fresh[1] = g_height[Height].class1[LabelBit][Group];
    end else begin : g_no_fresh
      assign fresh = '0;
    end

    if (Carried) begin : g_carried
      assign carried = g_carry[Height-2].carry_q[position];
    end else begin : g_not_carried
      assign carried = '0;
    end

    assign single_sum[position] =
        (Available && stage_height[Height-1] == HeightWidth'(Height)) ? fresh : carried;
  end

  assign single_valid = tag_q[Latency-1].valid && tag_q[Latency-1].pass_log2 == '0;

  // Accumulate the passes of a multi-pass symbol. Each odd pass is paired
  // with the pass before it, so passes 0 and 1 and passes 2 and 3 use the
  // same pair cells two cycles apart. The roots follow the local bits by one
  // max* level.
  if (MultiPass) begin : g_pass
    logic pass_max_log;
    logic pass_valid;
    logic [1:0] final_pass_log2;

    pair_t [PassHeight-1:0] local_sum;
    pair_t [PassHeight-1:0] local_prev_q;
    pair_t [PassHeight-1:0] pair_sum;
    pair_t [PassHeight-1:0] pair_middle_q;
    pair_t [PassHeight-1:0] pair_late_q;

    metric_t root_sum;
    metric_t [2:0] root_q;

    assign pass_max_log = tag_q[Latency-1].frame.profile.max_log;
    assign pass_valid = tag_q[TagDepth-1].valid && tag_q[TagDepth-1].pass_final;
    assign final_pass_log2 = tag_q[TagDepth-1].pass_log2;

    // Take the local bits and the root halves of block 0
    for (genvar label_bit = 0; label_bit < PassHeight; label_bit++) begin : g_local
      assign local_sum[label_bit][0] = g_height[Height].class0[label_bit][0];
      assign local_sum[label_bit][1] = g_height[Height].class1[label_bit][0];

      // Pair each odd pass with the pass before it
      for (genvar class_index = 0; class_index < 2; class_index++) begin : g_class
        iol_maxstar u_pair (
            .clk_i    (clk_i),
            .x_i      (local_prev_q[label_bit][class_index]),
            .y_i      (local_sum[label_bit][class_index]),
            .max_log_i(pass_max_log),
            .sum_o    (pair_sum[label_bit][class_index])
        );
      end
    end

    iol_maxstar u_root (
        .clk_i    (clk_i),
        .x_i      (g_height[Height].class0[0][0]),
        .y_i      (g_height[Height].class1[0][0]),
        .max_log_i(pass_max_log),
        .sum_o    (root_sum)
    );

    always_ff @(posedge clk_i) begin
      local_prev_q  <= local_sum;
      pair_middle_q <= pair_sum;
      pair_late_q   <= pair_middle_q;
      root_q[0]     <= root_sum;
      root_q[1]     <= root_q[0];
      root_q[2]     <= root_q[1];
    end

    // Two passes: the roots are the pass-bit classes
    pair_t [SlotLlrs-1:0] two_pass_sum;

    always_comb begin
      two_pass_sum = '0;
      two_pass_sum[0][0] = root_q[2];
      two_pass_sum[0][1] = root_q[1];
      for (int unsigned k = 0; k < PassHeight; k++) two_pass_sum[1+k] = pair_late_q[k];
    end

    if (PassLog2Max >= 2) begin : g_four
      pair_t [PassHeight-1:0] quad_sum;
      metric_t root_pair;
      metric_t [1:0] root_pair_q;
      metric_t root_stride;
      metric_t root_stride_q;
      pair_t [SlotLlrs-1:0] four_pass_sum;
      logic accumulate_max_log;

      assign accumulate_max_log = tag_q[Latency+1].frame.profile.max_log;

      // Join the two pairs of passes
      for (genvar label_bit = 0; label_bit < PassHeight; label_bit++) begin : g_quad_bit
        for (genvar class_index = 0; class_index < 2; class_index++) begin : g_class
          iol_maxstar u_quad (
              .clk_i    (clk_i),
              .x_i      (pair_late_q[label_bit][class_index]),
              .y_i      (pair_sum[label_bit][class_index]),
              .max_log_i(accumulate_max_log),
              .sum_o    (quad_sum[label_bit][class_index])
          );
        end
      end

      // Pair the roots of adjacent passes for the first pass bit
      iol_maxstar u_root_pair (
          .clk_i    (clk_i),
          .x_i      (root_q[0]),
          .y_i      (root_sum),
          .max_log_i(accumulate_max_log),
          .sum_o    (root_pair)
      );

      // Pair the roots two passes apart for the second pass bit
      iol_maxstar u_root_stride (
          .clk_i    (clk_i),
          .x_i      (root_q[1]),
          .y_i      (root_sum),
          .max_log_i(accumulate_max_log),
          .sum_o    (root_stride)
      );

      always_ff @(posedge clk_i) begin
        root_pair_q[0] <= root_pair;
        root_pair_q[1] <= root_pair_q[0];
        root_stride_q  <= root_stride;
      end

      always_comb begin
        four_pass_sum = '0;
        four_pass_sum[0][0] = root_pair_q[1];
        four_pass_sum[0][1] = root_pair;
        four_pass_sum[1][0] = root_stride_q;
        four_pass_sum[1][1] = root_stride;
        for (int unsigned k = 0; k < PassHeight; k++) four_pass_sum[2+k] = quad_sum[k];
      end

      assign multi_sum = (final_pass_log2 == 2'd1) ? two_pass_sum : four_pass_sum;
    end else begin : g_two
      assign multi_sum = two_pass_sum;
    end

    assign multi_valid = pass_valid && final_pass_log2 != '0;
  end else begin : g_single_pass
    assign multi_valid = 1'b0;
    assign multi_sum   = '0;
  end

  // Drive the result of whichever path completes
  always_comb begin
    fold_o.tag = tag_q[Latency-1];
    fold_o.tag.valid = single_valid;
    for (int unsigned j = 0; j < SlotLlrs; j++) begin
      fold_o.sum0[j] = single_sum[j][0];
      fold_o.sum1[j] = single_sum[j][1];
    end

    if (multi_valid) begin
      fold_o.tag = tag_q[TagDepth-1];
      for (int unsigned j = 0; j < SlotLlrs; j++) begin
        fold_o.sum0[j] = multi_sum[j][0];
        fold_o.sum1[j] = multi_sum[j][1];
      end
    end
  end

  // Check the build
  if (Height < 2) begin : g_bad_height
    $error("The fold needs groups of at least two leaves.");
  end

  if (MultiPass && (PassHeight != Height || PassLog2Max > 2)) begin : g_bad_passes
    $error("Multi-pass needs one full block per pass and at most four passes.");
  end

`ifndef SYNTHESIS
  logic llr_count_fits;

  assign llr_count_fits = 32'(tag_i.llr_count) <= height_llrs(32'(tag_i.height));

  // Check the pass sequence at the input
  property pass_follows_p;
    @(posedge clk_i) disable iff (!rst_ni)
    tag_q[0].valid && !tag_q[0].pass_final |->
        tag_i.valid && tag_i.pass == tag_q[0].pass + 2'd1 &&
        tag_i.pass_log2 == tag_q[0].pass_log2 && tag_i.seq == tag_q[0].seq;
  endproperty

  property pass_preceded_p;
    @(posedge clk_i) disable iff (!rst_ni)
    tag_i.valid && tag_i.pass != '0 |->
        tag_q[0].valid && !tag_q[0].pass_final && tag_q[0].pass + 2'd1 == tag_i.pass;
  endproperty

  property pass_fields_p;
    @(posedge clk_i) disable iff (!rst_ni)
    tag_i.valid |->
        32'(tag_i.pass_log2) <= PassLog2Max &&
        tag_i.pass_final == (32'(tag_i.pass) == (1 << tag_i.pass_log2) - 1);
  endproperty

  property pass_layout_p;
    @(posedge clk_i) disable iff (!rst_ni)
    tag_i.valid && tag_i.pass_log2 != '0 |->
        tag_i.frame.profile.table_mode && 32'(tag_i.height) == PassHeight;
  endproperty

  property height_range_p;
    @(posedge clk_i) disable iff (!rst_ni)
    tag_i.valid && tag_i.pass_log2 == '0 |->
        tag_i.height != '0 && 32'(tag_i.height) <= Height && llr_count_fits;
  endproperty

  // Check the select copies
  property leaf_table_copies_p;
    @(posedge clk_i) disable iff (!rst_ni)
    leaf_table_i == {LeafSelects{tag_i.frame.profile.table_mode}};
  endproperty

  // Check the result
  property paths_apart_p;
    @(posedge clk_i) disable iff (!rst_ni) !(single_valid && multi_valid);
  endproperty

  assert property (pass_follows_p)
  else $error("A pass did not follow the previous pass of its symbol.");
  assert property (pass_preceded_p)
  else $error("A pass arrived without the previous pass of its symbol.");
  assert property (pass_fields_p)
  else $error("The pass fields of a slot disagree.");
  assert property (pass_layout_p)
  else $error("A multi-pass slot is not a full-height table slot.");
  assert property (height_range_p)
  else $error("A single-pass slot has a height or LLR count the fold cannot serve.");
  assert property (leaf_table_copies_p)
  else $error("A leaf select copy differs from the tag's table mode.");
  assert property (paths_apart_p)
  else $error("Single-pass and multi-pass results met in one cycle.");
`endif

endmodule
