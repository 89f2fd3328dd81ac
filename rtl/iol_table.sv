// Constellation table

module iol_table
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type tag_t = iol_tag_t,
    parameter type point_t = iol_point_t,
    localparam int unsigned Points = point_count(Cfg),
    localparam int unsigned EntryWidth = log2_u(Cfg.TableDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access, addressed by the APB transfer in progress
    input  logic                         access_capture_i,
    input  logic                         access_bank_i,
    input  logic        [EntryWidth-1:0] access_entry_i,
    output logic signed [PointWidth-1:0] access_in_phase_o,
    output logic signed [PointWidth-1:0] access_quadrature_o,
    input  logic                         write_start_i,
    input  logic                         write_quadrature_i,
    input  logic signed [PointWidth-1:0] write_data_i,
    output logic                         write_busy_o,
    output logic                         write_done_o,

    // Point unit read port
    input  tag_t                tag_i,
    output point_t [Points-1:0] entry_o
);

  localparam int unsigned PointsLog2 = log2_u(Points);
  localparam int unsigned Arrays = min_u(Points, Cfg.TableDepth);
  localparam int unsigned ArraysLog2 = log2_u(Arrays);
  localparam int unsigned RowsPerBank = Cfg.TableDepth / Arrays;
  localparam int unsigned RowsPerBankLog2 = log2_u(RowsPerBank);
  localparam int unsigned Rows = 2 * RowsPerBank;
  localparam int unsigned RowWidth = log2_u(Rows);
  localparam int unsigned SplitWidth = PointWidth / 2;
  localparam int unsigned HighProductWidth = PointWidth + PointWidth - SplitWidth;
  localparam int unsigned LowProductWidth = PointWidth + SplitWidth + 1;
  localparam int unsigned SquareWidth = 2 * PointWidth;
  localparam int unsigned SquareSplit = 22;
  localparam int unsigned NormShift = 18;
  localparam int unsigned LowSumWidth = SquareSplit + 1;
  localparam int unsigned HighSumWidth = SquareWidth - SquareSplit + 1;

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [ArraysLog2-1:0] array_t;

  // Row of a bank's entry within its array
  function automatic row_t bank_row(logic bank, row_t row_in_bank);
    return (row_t'(bank) << RowsPerBankLog2) | (row_in_bank & row_t'(RowsPerBank - 1));
  endfunction

  point_t [Arrays-1:0][Rows-1:0] stored;
  logic [Arrays-1:0][Rows-1:0] entry_write;
  point_t [Arrays-1:0] point_data;
  row_t point_row;
  row_t access_row;
  row_t write_row;
  array_t write_array;

  logic write_bank_q;
  logic [EntryWidth-1:0] write_entry_q;
  logic signed [PointWidth-1:0] write_in_phase_q;
  logic signed [PointWidth-1:0] write_quadrature_q;
  logic [3:0] stage_valid_q;

  logic signed [HighProductWidth-1:0] in_phase_high_q;
  logic signed [LowProductWidth-1:0] in_phase_low_q;
  logic signed [HighProductWidth-1:0] quadrature_high_q;
  logic signed [LowProductWidth-1:0] quadrature_low_q;
  logic [SquareWidth-1:0] in_phase_square_q;
  logic [SquareWidth-1:0] quadrature_square_q;
  logic [LowSumWidth-1:0] low_sum_q;
  logic [SquareWidth-SquareSplit-1:0] in_phase_high_square_q;
  logic [SquareWidth-SquareSplit-1:0] quadrature_high_square_q;
  logic [HighSumWidth-1:0] high_sum;
  logic [NormWidth-1:0] norm;
  point_t write_point;

  point_t [Points-1:0] entry_select;

  logic unused_tag;

  // Storage, one group of rows per point unit
  assign point_row   = bank_row(tag_i.frame.bank, row_t'(tag_i.pass));
  assign access_row  = bank_row(access_bank_i, row_t'(32'(access_entry_i) >> ArraysLog2));
  assign write_row   = bank_row(write_bank_q, row_t'(32'(write_entry_q) >> ArraysLog2));
  assign write_array = write_entry_q[ArraysLog2-1:0];

  // Each entry sits in its own register so that the point units and the
  // APB read path can both select from it in the same cycle.
  for (genvar a = 0; a < Arrays; a++) begin : g_array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign entry_write[a][r] = write_done_o && (write_array == array_t'(a)) &&
          (write_row == row_t'(r));

      iol_regarray #(
          .Width($bits(point_t)),
          .Depth(1)
      ) u_entry (
          .clk_i          (clk_i),
          .write_enable_i (entry_write[a][r]),
          .write_address_i(1'b0),
          .write_data_i   (write_point),
          .read_address_i (1'b0),
          .read_data_o    (stored[a][r])
      );
    end

    assign point_data[a] = stored[a][point_row];
  end

  // Capture the addressed entry in the setup phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_in_phase_o   <= '0;
      access_quadrature_o <= '0;
    end else if (access_capture_i) begin
      access_in_phase_o   <= stored[access_entry_i[ArraysLog2-1:0]][access_row].a_i;
      access_quadrature_o <= stored[access_entry_i[ArraysLog2-1:0]][access_row].a_q;
    end
  end

  // Merge the written word into the entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bank_q       <= 1'b0;
      write_entry_q      <= '0;
      write_in_phase_q   <= '0;
      write_quadrature_q <= '0;
    end else if (write_start_i) begin
      write_bank_q       <= access_bank_i;
      write_entry_q      <= access_entry_i;
      write_in_phase_q   <= write_quadrature_i ? access_in_phase_o : write_data_i;
      write_quadrature_q <= write_quadrature_i ? write_data_i : access_quadrature_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[2:0], write_start_i};
    end
  end

  // Square each word as two partial products
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[0]) begin
      in_phase_high_q <= HighProductWidth'(write_in_phase_q) * HighProductWidth'($signed(
          write_in_phase_q[PointWidth-1:SplitWidth]
      ));
      in_phase_low_q <= LowProductWidth'(write_in_phase_q) * LowProductWidth'($signed(
          {1'b0, write_in_phase_q[SplitWidth-1:0]}
      ));
      quadrature_high_q <= HighProductWidth'(write_quadrature_q) * HighProductWidth'($signed(
          write_quadrature_q[PointWidth-1:SplitWidth]
      ));
      quadrature_low_q <= LowProductWidth'(write_quadrature_q) * LowProductWidth'($signed(
          {1'b0, write_quadrature_q[SplitWidth-1:0]}
      ));
    end
  end

  // Add the partial products
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      in_phase_square_q <= $unsigned(
          (SquareWidth'(in_phase_high_q) <<< SplitWidth) + SquareWidth'(in_phase_low_q)
      );
      quadrature_square_q <= $unsigned(
          (SquareWidth'(quadrature_high_q) <<< SplitWidth) + SquareWidth'(quadrature_low_q)
      );
    end
  end

  // Add the squares in two halves
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2]) begin
      low_sum_q <= LowSumWidth'(in_phase_square_q[SquareSplit-1:0]) +
          LowSumWidth'(quadrature_square_q[SquareSplit-1:0]);
      in_phase_high_square_q <= in_phase_square_q[SquareWidth-1:SquareSplit];
      quadrature_high_square_q <= quadrature_square_q[SquareWidth-1:SquareSplit];
    end
  end

  assign high_sum = HighSumWidth'(in_phase_high_square_q) +
      HighSumWidth'(quadrature_high_square_q) + HighSumWidth'(low_sum_q[SquareSplit]);
  assign norm = NormWidth'({high_sum, low_sum_q[SquareSplit-1:NormShift]});

  // Store word and norm together
  always_comb begin
    write_point = '0;
    write_point.a_i = write_in_phase_q;
    write_point.a_q = write_quadrature_q;
    write_point.norm = norm;
  end

  assign write_busy_o = |stage_valid_q;
  assign write_done_o = stage_valid_q[3];

  assign unused_tag   = ^tag_i;

  // Select the slot's entries, unit u taking entry u mod M
  always_comb begin
    for (int unsigned u = 0; u < Points; u++) begin
      entry_select[u] = point_data[u%Arrays];
      for (int unsigned k = 0; k < PointsLog2; k++) begin
        if (32'(tag_i.frame.profile.order_log2) == k) begin
          entry_select[u] = point_data[(u%(1<<k))%Arrays];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_i.valid && tag_i.frame.profile.table_mode) begin
      entry_o <= entry_select;
    end
  end

`ifndef SYNTHESIS
  logic [EntryWidth:0] write_address;

  assign write_address = {write_bank_q, write_entry_q};

  // One table write at a time
  write_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_start_i |-> !write_busy_o)
  else $error("table write started while one is in flight");

  // Stored word and norm stay with one entry
  write_address_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_busy_o |=> $stable(write_address))
  else $error("table write address changed in flight");

  // Point reads stay within the table
  read_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_i.valid && tag_i.frame.profile.table_mode |->
      (32'(tag_i.pass) << PointsLog2) < Cfg.TableDepth)
  else $error("table read beyond the table depth");
`endif

endmodule
