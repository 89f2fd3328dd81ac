// Output beat FIFO

module iol_llr_fifo #(
    parameter type beat_t = logic,
    parameter int unsigned Depth = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Up to two beats in, push_i[1] only together with push_i[0]
    input logic  [1:0] push_i,
    input beat_t [1:0] beat_i,

    // Oldest beat
    output logic  valid_o,
    output beat_t beat_o,
    input  logic  pop_i
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned BankAddressWidth = IndexWidth - 1;
  localparam int unsigned BeatWidth = $bits(beat_t);

  // Keep every array within 4,096 bits, the flow's limit for one memory
  localparam int unsigned ArrayBitsMax = 4096;
  localparam int unsigned ChunkWidth = ArrayBitsMax / BankDepth;
  localparam int unsigned Chunks = (BeatWidth + ChunkWidth - 1) / ChunkWidth;

  logic [IndexWidth:0] write_pointer_q;
  logic [IndexWidth:0] read_pointer_q;
  logic [IndexWidth:0] level;
  logic [IndexWidth-1:0] write_index;
  logic [BankAddressWidth-1:0] write_address_next;
  logic [IndexWidth-1:0] read_index;
  logic [1:0] push_count;

  logic [Banks-1:0] bank_write_enable;
  logic [Banks-1:0][BankAddressWidth-1:0] bank_write_address;
  logic [Banks-1:0][BeatWidth-1:0] bank_write_data;
  logic [Banks-1:0][BeatWidth-1:0] bank_read_data;

  assign level = write_pointer_q - read_pointer_q;
  assign valid_o = (level != '0);
  assign push_count = {1'b0, push_i[0]} + {1'b0, push_i[1]};

  assign write_index = write_pointer_q[IndexWidth-1:0];
  assign write_address_next = write_index[IndexWidth-1:1] + BankAddressWidth'(write_index[0]);
  assign read_index = read_pointer_q[IndexWidth-1:0];

  // Advance the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + (IndexWidth + 1)'(push_count);
      if (pop_i) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
    end
  end

  // Steer the first beat to the bank of the write index and the second to the other
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (write_index[0] == b[0]) begin
        bank_write_enable[b]  = push_i[0];
        bank_write_address[b] = write_index[IndexWidth-1:1];
        bank_write_data[b]    = beat_i[0];
      end else begin
        bank_write_enable[b]  = push_i[1];
        bank_write_address[b] = write_address_next;
        bank_write_data[b]    = beat_i[1];
      end
    end
  end

  // Store even and odd beats in their own banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar c = 0; c < Chunks; c++) begin : g_chunk
      localparam int unsigned Low = c * ChunkWidth;
      localparam int unsigned Width = (BeatWidth - Low < ChunkWidth) ? BeatWidth - Low : ChunkWidth;

      iol_regarray #(
          .Width(Width),
          .Depth(BankDepth)
      ) u_array (
          .clk_i          (clk_i),
          .write_enable_i (bank_write_enable[b]),
          .write_address_i(bank_write_address[b]),
          .write_data_i   (bank_write_data[b][Low+:Width]),
          .read_address_i (read_index[IndexWidth-1:1]),
          .read_data_o    (bank_read_data[b][Low+:Width])
      );
    end
  end

  assign beat_o = beat_t'(bank_read_data[read_index[0]]);

  // Check the build parameters
  if (Depth < 2 || (Depth & (Depth - 1)) != 0) begin : g_depth_check
    $error("iol_llr_fifo: Depth must be a power of two of at least 2");
  end

`ifndef SYNTHESIS
  push_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[1] |-> push_i[0])
  else $error("iol_llr_fifo: second beat pushed without the first");

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(level) + 32'(push_count) - 32'(pop_i) <= Depth)
  else $error("iol_llr_fifo: overflow, level %0d, %0d pushed", level, push_count);

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o)
  else $error("iol_llr_fifo: pop while empty");

  level_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level) <= Depth)
  else $error("iol_llr_fifo: level %0d beyond depth %0d", level, Depth);
`endif

endmodule
