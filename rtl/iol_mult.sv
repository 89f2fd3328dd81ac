// Two-stage signed multiplier

module iol_mult #(
    parameter int unsigned AWidth = 16,
    parameter int unsigned BWidth = 22,
    parameter int unsigned SplitWidth = BWidth / 2,
    localparam int unsigned ProductWidth = AWidth + BWidth
) (
    input logic clk_i,

    // Used by the assertions only
    input logic rst_ni,

    // Operands
    input logic signed [AWidth-1:0] a_i,
    input logic signed [BWidth-1:0] b_i,

    // Added in the second stage, so it arrives one cycle after the operands
    input logic signed [ProductWidth-1:0] addend_i,

    // a * b + addend, two cycles after the operands
    output logic signed [ProductWidth-1:0] product_o
);

  localparam int unsigned LowWidth = AWidth + SplitWidth + 1;
  localparam int unsigned HighWidth = AWidth + BWidth - SplitWidth;

  logic signed [LowWidth-1:0] low_q;
  logic signed [HighWidth-1:0] high_q;
  logic signed [ProductWidth-1:0] product_q;

  // Multiply by the low and high parts of b
  always_ff @(posedge clk_i) begin
    low_q  <= LowWidth'(a_i) * LowWidth'($signed({1'b0, b_i[SplitWidth-1:0]}));
    high_q <= HighWidth'(a_i) * HighWidth'($signed(b_i[BWidth-1:SplitWidth]));
  end

  // Sum the partial products and the addend
  always_ff @(posedge clk_i) begin
    product_q <= (ProductWidth'(high_q) <<< SplitWidth) + ProductWidth'(low_q) + addend_i;
  end

  assign product_o = product_q;

`ifndef SYNTHESIS
  logic signed [ProductWidth:0] exact_sum;

  assign exact_sum = ((ProductWidth + 1)'(high_q) <<< SplitWidth) + (ProductWidth + 1)'(low_q)
      + (ProductWidth + 1)'(addend_i);

  initial begin
    assert (SplitWidth > 0 && SplitWidth < BWidth)
    else $fatal(1, "iol_mult: SplitWidth %0d outside 1 to %0d", SplitWidth, BWidth - 1);
  end

  a_sum_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exact_sum[ProductWidth] == exact_sum[ProductWidth-1])
  else $error("iol_mult: product plus addend overflows %0d bits", ProductWidth);
`endif

endmodule
