// Skid buffer with a view of its two oldest entries

module iol_skid #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Upstream, ready_o is a register output and low in reset
    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,

    // Oldest entry and the one behind it
    output logic  head_valid_o,
    output data_t head_o,
    output logic  next_valid_o,
    output data_t next_o,

    // Pop the head, and with pop_next_i also the entry behind it
    input logic pop_i,
    input logic pop_next_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  if (Depth < 2) begin : g_depth_check
    $error("iol_skid: Depth must be at least 2");
  end

  data_t [Depth-1:0] entry_q;
  data_t [Depth-1:0] entry_d;
  data_t [Depth+1:0] padded;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] kept;
  logic ready_q;
  logic push;
  logic [CountWidth-1:0] pops;

  assign push = valid_i && ready_q;
  assign pops = CountWidth'(pop_i) + CountWidth'(pop_next_i);
  assign kept = count_q - pops;
  assign count_d = kept + CountWidth'(push);

  // Pad past the last entry so the shifts never index out of range
  always_comb begin
    padded = '0;
    padded[Depth-1:0] = entry_q;
  end

  // Shift out popped entries and append the new one
  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      entry_d[index] = entry_q[index];
      if (pop_i && !pop_next_i) begin
        entry_d[index] = padded[index+1];
      end
      if (pop_next_i) begin
        entry_d[index] = padded[index+2];
      end
      if (push && (CountWidth'(index) == kept)) begin
        entry_d[index] = data_i;
      end
    end
  end

  // Track occupancy and ready
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= (count_d < CountWidth'(Depth));
    end
  end

  // Move payloads
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
  end

  assign ready_o = ready_q;
  assign head_valid_o = (count_q != '0);
  assign head_o = entry_q[0];
  assign next_valid_o = |count_q[CountWidth-1:1];
  assign next_o = entry_q[1];

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Pop only held entries
  assert property (pop_i |-> head_valid_o)
  else $error("iol_skid: pop of an empty buffer");

  assert property (pop_next_i |-> pop_i && next_valid_o)
  else $error("iol_skid: second pop without a second entry");

  // Accept nothing while full
  assert property (count_q == CountWidth'(Depth) |-> !ready_q)
  else $error("iol_skid: ready while every entry is held");

  assert property (push |-> kept != CountWidth'(Depth))
  else $error("iol_skid: push into a full buffer");
`endif

endmodule
