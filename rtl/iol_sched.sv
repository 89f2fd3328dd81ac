// Slot scheduler

module iol_sched
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t,
    parameter type slot_t = iol_slot_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Groups from the ingress
    input  logic   group_valid_i,
    output logic   group_ready_o,
    input  group_t group_i,

    // Issue slot, tag.valid marks a slot
    output slot_t slot_o,

    // Output buffer credits returned by the post unit
    input logic [1:0] credit_return_i
);

  localparam int unsigned ModeCount = 32;
  localparam int unsigned ModeWidth = $clog2(ModeCount);
  localparam int unsigned HeightWidth = 3;
  localparam int unsigned PassWidth = 2;
  localparam int unsigned LlrCountWidth = 6;
  localparam int unsigned GapCycles = MultiPassExtra;
  localparam int unsigned GapWidth = $clog2(GapCycles + 1);

  localparam int unsigned PointsLog2 = $clog2(point_count(Cfg));

  // Group height and passes by {table_mode, order_log2}
  function automatic logic [ModeCount-1:0][HeightWidth-1:0] height_table();
    logic [ModeCount-1:0][HeightWidth-1:0] result;
    for (int unsigned mode = 0; mode < ModeCount; mode++) begin
      int unsigned order_log2;
      order_log2 = mode % 16;
      if (mode < 16) begin
        result[mode] = HeightWidth'(order_log2 / 2);
      end else begin
        result[mode] = HeightWidth'(min_u(order_log2, PointsLog2));
      end
    end
    return result;
  endfunction

  function automatic logic [ModeCount-1:0][PassWidth-1:0] pass_table();
    logic [ModeCount-1:0][PassWidth-1:0] result;
    for (int unsigned mode = 0; mode < ModeCount; mode++) begin
      int unsigned order_log2;
      order_log2 = mode % 16;
      if ((mode >= 16) && (order_log2 > PointsLog2)) begin
        result[mode] = PassWidth'(min_u(order_log2 - PointsLog2, 2));
      end else begin
        result[mode] = '0;
      end
    end
    return result;
  endfunction

  localparam logic [ModeCount-1:0][HeightWidth-1:0] GroupHeight = height_table();
  localparam logic [ModeCount-1:0][PassWidth-1:0] PassLog2 = pass_table();

  slot_t slot_q;
  slot_t slot_d;
  logic [CreditWidth-1:0] credit_q;
  logic [CreditWidth-1:0] credit_d;
  logic [SeqWidth-1:0] seq_q;
  logic [GapWidth-1:0] gap_q;
  logic [GapWidth-1:0] gap_d;

  logic [ModeWidth-1:0] group_mode;
  logic [PassWidth-1:0] group_pass_log2;
  logic [LlrCountWidth-1:0] group_llrs;
  logic group_multi;
  logic [1:0] group_credits;
  logic credit_ok;
  logic gap_ok;
  logic in_symbol;
  logic issue;
  logic [PassWidth-1:0] next_pass;
  logic next_final;
  logic [LlrCountWidth-1:0] slot_llrs;

  // Decode the offered group
  assign group_mode = {group_i.frame.profile.table_mode, group_i.frame.profile.order_log2};
  assign group_pass_log2 = PassLog2[group_mode];
  assign group_llrs = LlrCountWidth'(group_i.sym_count) *
      LlrCountWidth'(group_i.frame.profile.order_log2);
  assign group_multi = (group_pass_log2 != '0);
  assign group_credits = group_i.last ? 2'd2 : 2'd1;

  // Take a group when its slot can issue now
  assign in_symbol = slot_q.tag.valid && !slot_q.tag.pass_final;
  assign credit_ok = group_i.last ? (credit_q >= CreditWidth'(2'd2)) : (credit_q != '0);
  assign gap_ok = (gap_q == '0) || group_multi;
  assign group_ready_o = !in_symbol && gap_ok && credit_ok;
  assign issue = group_valid_i && group_ready_o;

  // Step to the next pass of the symbol in flight
  assign next_pass = slot_q.tag.pass + 1'b1;
  assign next_final = (next_pass == ~({PassWidth{1'b1}} << slot_q.tag.pass_log2));

  assign slot_llrs = LlrCountWidth'(slot_q.tag.sym_count) *
      LlrCountWidth'(slot_q.tag.frame.profile.order_log2);

  // Build the next slot, a new group or the next pass of the symbol in flight
  always_comb begin
    slot_d = slot_q;
    slot_d.tag.valid = issue || in_symbol;
    if (issue) begin
      slot_d.sym = group_i.sym;
      slot_d.tag.frame = group_i.frame;
      slot_d.tag.height = GroupHeight[group_mode];
      slot_d.tag.sym_count = group_i.sym_count;
      slot_d.tag.pass = '0;
      slot_d.tag.pass_log2 = group_pass_log2;
      slot_d.tag.pass_final = !group_multi;
      slot_d.tag.first = group_i.first;
      slot_d.tag.last = group_i.last;
      slot_d.tag.llr_count = group_multi ? '0 : group_llrs;
      slot_d.tag.credits = group_credits;
      slot_d.tag.seq = seq_q;
      slot_d.tag.prior = group_i.prior;
    end
    if (in_symbol) begin
      slot_d.tag.pass = next_pass;
      slot_d.tag.pass_final = next_final;
      slot_d.tag.llr_count = next_final ? slot_llrs : '0;
    end
  end

  // Count output credits
  assign credit_d = credit_q - (issue ? CreditWidth'(group_credits) : '0) +
      CreditWidth'(credit_return_i);

  // Hold single-pass slots behind the longer multi-pass path
  assign gap_d = (in_symbol && next_final) ? GapWidth'(GapCycles) :
      (gap_q != '0) ? gap_q - 1'b1 : '0;

  // Update the scheduler state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      credit_q <= CreditWidth'(OutFifoDepth);
      seq_q <= '0;
      gap_q <= '0;
    end else begin
      slot_q <= slot_d;
      credit_q <= credit_d;
      gap_q <= gap_d;
      if (issue) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  assign slot_o = slot_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic result_seen_q;
  logic [SeqWidth-1:0] result_seq_q;
  logic [GapWidth:0] since_multi_q;
  logic group_held;
  logic slot_more;

  assign group_held = group_valid_i && !group_ready_o;
  assign slot_more  = slot_o.tag.valid && !slot_o.tag.pass_final;

  // Track the last result and the last multi-pass symbol
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_seen_q <= 1'b0;
      result_seq_q  <= '0;
      since_multi_q <= '1;
    end else begin
      if (slot_o.tag.valid && (slot_o.tag.pass == '0)) begin
        result_seen_q <= 1'b1;
        result_seq_q  <= slot_o.tag.seq;
      end
      if (slot_o.tag.valid && slot_o.tag.pass_final && (slot_o.tag.pass_log2 != '0)) begin
        since_multi_q <= '0;
      end else if (since_multi_q != '1) begin
        since_multi_q <= since_multi_q + 1'b1;
      end
    end
  end

  // Hold the offered group until taken
  assert property (group_held |=> group_valid_i && $stable(group_i))
  else $error("iol_sched: group changed while waiting");

  // Keep credits within the output FIFO
  assert property (credit_q <= CreditWidth'(OutFifoDepth))
  else $error("iol_sched: more credits than output FIFO entries");

  assert property (issue |-> credit_q >= CreditWidth'(group_credits))
  else $error("iol_sched: slot issued without credits");

  // Issue the passes of a symbol on consecutive cycles
  assert property (slot_more |=> slot_o.tag.valid && slot_o.tag.pass == $past(slot_o.tag.pass) + 1)
  else $error("iol_sched: passes of a symbol not consecutive");

  assert property (slot_more |=> $stable(slot_o.tag.seq) && $stable(slot_o.sym))
  else $error("iol_sched: symbol changed between passes");

  assert property (slot_o.tag.valid && slot_o.tag.pass != '0 |-> $past(slot_more))
  else $error("iol_sched: later pass without an earlier one");

  // Number results consecutively
  assert property (slot_o.tag.valid && slot_o.tag.pass == '0 && result_seen_q |->
      slot_o.tag.seq == result_seq_q + 1'b1)
  else $error("iol_sched: result sequence number skipped");

  // Leave the gap after a multi-pass symbol
  assert property (slot_o.tag.valid && slot_o.tag.pass_log2 == '0 |->
      since_multi_q >= (GapWidth + 1)'(GapCycles))
  else $error("iol_sched: single-pass slot inside the multi-pass gap");

  // Issue only counted symbols
  assert property (slot_o.tag.valid |-> slot_o.tag.sym_count inside {[3'd1 : 3'(Cfg.Lanes)]})
  else $error("iol_sched: slot symbol count out of range");

  // Cover points
  c_credits_exhausted :
  cover property (credit_q == '0);

  c_last_waits_credit :
  cover property (group_valid_i && group_i.last && credit_q == CreditWidth'(1));

  c_gap_holds_group :
  cover property (group_valid_i && !group_multi && gap_q != '0 && !in_symbol);

  c_four_passes :
  cover property (slot_o.tag.valid && slot_o.tag.pass == 2'd3);
`endif

endmodule
