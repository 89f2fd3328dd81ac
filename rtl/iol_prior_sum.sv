// Prior sums of every leaf label

module iol_prior_sum
  import iol_pkg::*;
#(
    parameter int unsigned Leaves   = 128,
    parameter int unsigned Levels   = 6,
    parameter int unsigned Latency  = MetricLatency - 1,
    parameter int unsigned SumWidth = PriorWidth + MetricFrac + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot fields
    input logic                                         valid_i,
    input logic        [  SlotLlrs-1:0][PriorWidth-1:0] prior_i,
    input logic signed [ShiftWidth-1:0]                 shift_in_i,
    input logic        [           2:0]                 height_i,
    input logic        [           1:0]                 pass_i,
    input logic        [           1:0]                 pass_log2_i,

    // Prior term of every leaf, Latency cycles later
    output logic [Leaves-1:0][SumWidth-1:0] sum_o
);

  localparam int unsigned TermWidth = PriorWidth + MetricFrac + unsigned'(ShiftMax) - 1;
  localparam int Split = int'(Levels / 2);

  typedef struct packed {
    logic [SlotLlrs-1:0][PriorWidth-1:0] prior;
    logic signed [ShiftWidth-1:0]        shift_in;
    logic [2:0]                          height;
    logic [1:0]                          pass;
    logic [1:0]                          pass_log2;
  } request_t;

  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  request_t request;
  request_t upper;
  // Builds with fewer leaves read only the low codes of the slot, so the
  // unused-bit warning is switched off for this one signal.
  // verilator lint_off UNUSEDSIGNAL
  logic [SlotLlrs-1:0][PriorWidth-1:0] upper_code;
  // verilator lint_on UNUSEDSIGNAL
  logic [Levels-1:0] upper_hot;
  logic [Levels-1:0] lower_hot_q;
  sum_t upper_base;

  function automatic int unsigned level_nodes(int unsigned level);
    return (Leaves + (1 << level) - 1) >> level;
  endfunction

  // Code of label bit b - 1 - j for node n of level j at height b
  function automatic int unsigned code_index(int unsigned level, int unsigned node,
                                             int unsigned height);
    return (node >> (height - level)) * height + height - 1 - level;
  endfunction

  // Find the codes that the upper or the lower levels read
  function automatic bit code_used(int unsigned index, bit upper_stage);
    for (int unsigned j = 0; j < Levels; j++) begin
      if ((int'(j) >= Split) == upper_stage) begin
        for (int unsigned b = j + 1; b <= Levels; b++) begin
          for (int unsigned n = 0; n < level_nodes(j); n++) begin
            if (code_index(j, n, b) == index) return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // Scale a code to metric LSBs, La/2 = code * 2^(F + s_in - 1)
  function automatic term_t scale(logic [PriorWidth-1:0] code, logic signed [ShiftWidth-1:0] shift);
    logic [ShiftWidth-1:0] amount;
    term_t value;
    amount = unsigned'(shift - ShiftWidth'(ShiftMin));
    value  = TermWidth'($signed(code)) <<< (int'(MetricFrac) - 1 + ShiftMin);
    return value <<< amount;
  endfunction

  function automatic logic [Levels-1:0] height_hot(logic [2:0] height);
    logic [Levels-1:0] hot;
    for (int unsigned b = 0; b < Levels; b++) begin
      hot[b] = 32'(height) == b + 1;
    end
    return hot;
  endfunction

  // Clear idle slots so the adders stay quiet
  always_comb begin
    request.prior = '0;
    if (valid_i) begin
      request.prior = prior_i;
    end
    request.shift_in = shift_in_i;
    request.height = height_i;
    request.pass = pass_i;
    request.pass_log2 = pass_log2_i;
  end

  iol_delay #(
      .data_t(request_t),
      .Depth (Latency - 2)
  ) u_request_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(request),
      .data_o(upper)
  );

  // Skip the pass bits, which come first in the label
  always_comb begin
    case (upper.pass_log2)
      2'd1: upper_code = upper.prior >> PriorWidth;
      2'd2: upper_code = upper.prior >> (2 * PriorWidth);
      default: upper_code = upper.prior;
    endcase
  end
  assign upper_hot = height_hot(upper.height);

  // Sum the prior terms of the pass bits
  always_comb begin
    sum_t first;
    sum_t second;
    first  = SumWidth'(scale(upper.prior[0], upper.shift_in));
    second = SumWidth'(scale(upper.prior[1], upper.shift_in));
    case (upper.pass_log2)
      2'd1: upper_base = upper.pass[0] ? -first : first;
      2'd2: upper_base = (upper.pass[1] ? -first : first) + (upper.pass[0] ? -second : second);
      default: upper_base = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    lower_hot_q <= upper_hot;
  end

  // Scale the codes, and keep those of the lower levels for one cycle
  for (genvar k = 0; k < SlotLlrs; k++) begin : g_code
    if (code_used(k, 1'b1) || code_used(k, 1'b0)) begin : g_term
      term_t value;

      assign value = scale(upper_code[k], upper.shift_in);

      if (code_used(k, 1'b0)) begin : g_lower
        term_t value_q;

        always_ff @(posedge clk_i) begin
          value_q <= value;
        end
      end
    end
  end

  // Build the butterfly from the top level down
  // Node n of level j covers leaves n*2^j to n*2^j + 2^j - 1. At height b it
  // adds the code of its label bit when n is even and subtracts it when odd.
  // Levels at or above the height select no code and pass the pass sum down.
  for (genvar j = 0; j < Levels; j++) begin : g_level
    localparam int unsigned Nodes = level_nodes(j);
    localparam bit Upper = j >= Split;

    logic [Levels-1:0] hot;
    sum_t [ Nodes-1:0] value;

    if (Upper) begin : g_upper
      assign hot = upper_hot;
    end else begin : g_lower
      assign hot = lower_hot_q;
    end

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      term_t [Levels-1:0] option;
      term_t selected;
      sum_t parent;

      // Pick the code of this level for every height
      for (genvar b = 1; b <= Levels; b++) begin : g_option
        if (b <= j || code_index(j, n, b) >= SlotLlrs) begin : g_none
          assign option[b-1] = '0;
        end else if (Upper) begin : g_upper_code
          assign option[b-1] = g_code[code_index(j, n, b)].g_term.value;
        end else begin : g_lower_code
          assign option[b-1] = g_code[code_index(j, n, b)].g_term.g_lower.value_q;
        end
      end

      always_comb begin
        selected = '0;
        for (int unsigned b = 0; b < Levels; b++) begin
          selected |= hot[b] ? option[b] : term_t'(0);
        end
      end

      // Start from the pass sum at the top level
      if (j == Levels - 1) begin : g_root
        assign parent = upper_base;
      end else if (j + 1 == Split) begin : g_registered
        assign parent = g_level[j+1].g_stage.value_q[n/2];
      end else begin : g_combinational
        assign parent = g_level[j+1].value[n/2];
      end

      if (n % 2 == 0) begin : g_zero
        assign value[n] = parent + SumWidth'(selected);
      end else begin : g_one
        assign value[n] = parent - SumWidth'(selected);
      end
    end

    // Register the middle and the leaf levels
    if (j == Split) begin : g_stage
      sum_t [Nodes-1:0] value_q;

      always_ff @(posedge clk_i) begin
        value_q <= value;
      end
    end

    if (j == 0) begin : g_leaf
      always_ff @(posedge clk_i) begin
        for (int unsigned n = 0; n < Leaves; n++) begin
          sum_o[n] <= unsigned'(value[n]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Levels >= 2 && Latency >= 2)
    else $fatal(1, "iol_prior_sum: needs two levels and two cycles");
    assert (SumWidth >= TermWidth + unsigned'($clog2(Levels + 2)))
    else $fatal(1, "iol_prior_sum: SumWidth %0d too narrow", SumWidth);
  end

  a_shift_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> shift_in_i >= ShiftWidth'(ShiftMin) && shift_in_i <= ShiftWidth'(ShiftMax))
  else $error("iol_prior_sum: shift_in %0d outside the profile range", shift_in_i);

  a_pass_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && pass_log2_i != 0 |-> pass_log2_i <= 2 && 32'(pass_i) < (1 << pass_log2_i)
      && 32'(height_i) == Levels)
  else $error("iol_prior_sum: pass %0d of %0d at height %0d", pass_i, pass_log2_i, height_i);
`endif

endmodule
