// Register array

module iol_regarray #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 16,
    localparam int unsigned AddressWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,

    // Write port
    input logic                    write_enable_i,
    input logic [AddressWidth-1:0] write_address_i,
    input logic [       Width-1:0] write_data_i,

    // Read port, combinational
    input  logic [AddressWidth-1:0] read_address_i,
    output logic [       Width-1:0] read_data_o
);

  logic [Depth-1:0][Width-1:0] entry_q;

  // Write one entry register
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (write_enable_i && (write_address_i == AddressWidth'(unsigned'(e)))) begin
        entry_q[e] <= write_data_i;
      end
    end
  end

  // Read the addressed entry; a single entry ignores the address
  if (Depth == 1) begin : g_single
    assign read_data_o = entry_q[0];
  end else begin : g_multi
    assign read_data_o = entry_q[read_address_i];
  end

`ifndef SYNTHESIS
  write_address_in_range :
  assert property (@(posedge clk_i) write_enable_i |-> 32'(write_address_i) < Depth)
  else $error("iol_regarray: write address %0d beyond depth %0d", write_address_i, Depth);

  read_address_in_range :
  assert property (@(posedge clk_i) 32'(read_address_i) < Depth)
  else $error("iol_regarray: read address %0d beyond depth %0d", read_address_i, Depth);
`endif

endmodule
