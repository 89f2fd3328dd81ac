// Group stream constraints for the scheduler-side harnesses

module iol_group_assume
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       group_valid_i,
    input logic       group_ready_i,
    input iol_group_t group_i
);

  localparam symbol_table_t SymbolsPerSlot = symbol_table(Cfg);

  logic offer_held_q;
  iol_group_t offer_q;
  logic frame_open_q;
  iol_frame_t frame_q;
  logic [2:0] symbols_max;

  assign symbols_max = SymbolsPerSlot[mode_of(group_i.frame.profile)];

  // Track the offer and the open frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_q <= 1'b0;
      offer_q <= '0;
      frame_open_q <= 1'b0;
      frame_q <= '0;
    end else begin
      offer_held_q <= group_valid_i && !group_ready_i;
      offer_q <= group_i;
      if (group_valid_i && group_ready_i) begin
        frame_open_q <= !group_i.last;
        frame_q <= group_i.frame;
      end
    end
  end

  // Hold the offer, size it for its mode and keep each frame whole
  always_comb begin
    if (rst_ni) begin
      assume (!offer_held_q || (group_valid_i && group_i == offer_q));
      assume (!group_valid_i || (group_i.sym_count != '0 && group_i.sym_count <= symbols_max));
      assume (!group_valid_i || (group_i.first == !frame_open_q));
      assume (!group_valid_i || !frame_open_q || (group_i.frame == frame_q));
    end
  end

endmodule
