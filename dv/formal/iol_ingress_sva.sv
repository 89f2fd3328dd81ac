// Ingress checker

module iol_ingress_sva
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t,
    localparam int unsigned Lanes = Cfg.Lanes
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the unit
    input logic                                 s_sym_tvalid_i,
    input logic                                 s_sym_tready_i,
    input logic         [  Lanes*LaneWidth-1:0] s_sym_tdata_i,
    input logic         [Lanes*LaneWidth/8-1:0] s_sym_tkeep_i,
    input logic                                 s_sym_tlast_i,
    input logic         [ProfileIndexWidth-1:0] s_sym_tuser_i,
    input iol_profile_t [      NumProfiles-1:0] profiles_i,
    input logic                                 bank_active_i,
    input logic                                 swap_apply_i,
    input logic                                 group_valid_i,
    input logic                                 group_ready_i,
    input group_t                               group_i,

    // Skid buffer occupancy and the step through the head beat
    input logic       head_valid_i,
    input logic [2:0] head_count_i,
    input logic [2:0] position_i,
    input logic       next_valid_i,
    input logic [2:0] next_count_i
);

  localparam int unsigned LaneBytes = LaneWidth / 8;
  localparam symbol_table_t SymbolsPerSlot = symbol_table(Cfg);

  typedef struct {
    iol_sym_t    sym;
    int unsigned frame;
    int unsigned beat;
    iol_frame_t  binding;
  } entry_t;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic sym_handshake;
  logic group_handshake;
  logic frame_started_q;
  logic frame_has_symbol_q;
  int unsigned frames_in_q;
  int unsigned frames_out_q;
  int unsigned beats_in_q;
  logic out_frame_open_q;
  iol_frame_t binding_q;
  iol_frame_t binding;
  entry_t symbols_q[$];
  logic [Lanes-1:0] lane_valid;
  logic [2:0] beat_symbols;

  // Accepted symbols and the frame each belongs to
  assign sym_handshake   = s_sym_tvalid_i && s_sym_tready_i;
  assign group_handshake = group_valid_i && group_ready_i;

  always_comb begin
    beat_symbols = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = &s_sym_tkeep_i[lane*LaneBytes+:LaneBytes];
      beat_symbols += 3'(lane_valid[lane]);
    end
    binding = binding_q;
    if (!frame_started_q) begin
      binding.profile = profiles_i[s_sym_tuser_i];
      binding.profile_index = s_sym_tuser_i;
      binding.bank = swap_apply_i ? !bank_active_i : bank_active_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_started_q <= 1'b0;
      frame_has_symbol_q <= 1'b0;
      frames_in_q <= 0;
      frames_out_q <= 0;
      beats_in_q <= 0;
      out_frame_open_q <= 1'b0;
      binding_q <= '0;
      symbols_q.delete();
    end else begin
      if (group_handshake) begin
        for (int unsigned j = 0; j < 32'(group_i.sym_count); j++) begin
          if (symbols_q.size() != 0) void'(symbols_q.pop_front());
        end
        out_frame_open_q <= !group_i.last;
        if (group_i.last) frames_out_q <= frames_out_q + 1;
      end
      if (sym_handshake) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (lane_valid[lane]) begin
            symbols_q.push_back('{sym: s_sym_tdata_i[lane*LaneWidth+:$bits(iol_sym_t)],
                                frame: frames_in_q, beat: beats_in_q, binding: binding});
          end
        end
        beats_in_q <= beats_in_q + 1;
        binding_q <= binding;
        frame_started_q <= !s_sym_tlast_i;
        frame_has_symbol_q <= !s_sym_tlast_i && (frame_has_symbol_q || beat_symbols != '0);
        if (s_sym_tlast_i && (frame_has_symbol_q || beat_symbols != '0)) begin
          frames_in_q <= frames_in_q + 1;
        end
      end
    end
  end

  // Compare the offered group with the oldest accepted symbols
  logic group_in_order;
  logic group_one_frame;
  logic group_one_beat;
  logic group_last_expected;
  logic group_frame_expected;
  int unsigned symbols_inside;

  always_comb begin
    int unsigned count;
    count = 32'(group_i.sym_count);
    group_in_order = symbols_q.size() >= count;
    group_one_frame = 1'b1;
    group_one_beat = 1'b1;
    group_last_expected = 1'b0;
    group_frame_expected = 1'b0;
    if (group_in_order && count != 0) begin
      for (int unsigned j = 0; j < count; j++) begin
        group_in_order &= (group_i.sym[j] == symbols_q[j].sym);
        group_one_frame &= (symbols_q[j].frame == symbols_q[0].frame);
        group_one_beat &= (symbols_q[j].beat == symbols_q[0].beat);
      end
      group_frame_expected = (symbols_q[0].frame == frames_out_q) &&
          (group_i.frame == symbols_q[0].binding);
      group_last_expected = (frames_in_q > symbols_q[0].frame) &&
          (symbols_q.size() == count || symbols_q[count].frame != symbols_q[0].frame);
    end
    symbols_inside = (group_valid_i ? 32'(group_i.sym_count) : 0) +
        (head_valid_i ? 32'(head_count_i) - 32'(position_i) : 0) +
        (next_valid_i ? 32'(next_count_i) : 0);
  end

  group_held :
  assert property (group_valid_i && !group_ready_i |=> group_valid_i && $stable(
      {group_i.sym, group_i.sym_count, group_i.first, group_i.last, group_i.frame}
  ));
  group_size :
  assert property (group_valid_i |-> group_i.sym_count != '0 &&
      group_i.sym_count <= SymbolsPerSlot[mode_of(
      group_i.frame.profile
  )]);
  group_symbols_in_order :
  assert property (group_handshake |-> group_in_order);
  group_single_frame :
  assert property (group_handshake |-> group_one_frame);
  group_single_beat :
  assert property (group_handshake |-> group_one_beat);
  group_first_flag :
  assert property (group_handshake |-> group_i.first == !out_frame_open_q);
  group_frame_kept :
  assert property (group_handshake |-> group_frame_expected);
  group_last_flag :
  assert property (group_handshake |-> group_i.last == group_last_expected);
  symbols_in_flight :
  assert property (symbols_q.size() <= 3 * Lanes);
  symbols_held :
  assert property (symbols_q.size() == symbols_inside);
  frames_in_flight :
  assert property (frames_in_q - frames_out_q + 32'(frame_has_symbol_q) <= 4);

  // Progress of posterior frames while the inputs are always offered. The
  // window opens at reset or at an idle ingress, which leaves every register
  // that forms groups as reset leaves it.
  logic premises_q;
  logic premises_broken;
  logic idle;
  int unsigned offer_gap_q;

  assign idle = symbols_q.size() == 0 && !frame_started_q && !out_frame_open_q &&
      !head_valid_i && !group_valid_i;
  assign premises_broken = !s_sym_tvalid_i || (!s_sym_tlast_i && beat_symbols == '0) ||
      (sym_handshake && !frame_started_q && binding.profile.iterative);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      premises_q <= 1'b1;
      offer_gap_q <= 0;
    end else begin
      offer_gap_q <= (symbols_q.size() != 0 && !group_valid_i) ? offer_gap_q + 1 : 0;
      if (premises_broken) begin
        premises_q <= 1'b0;
      end else if (idle) begin
        premises_q <= 1'b1;
      end
    end
  end

  group_offered_in_time :
  assert property (offer_gap_q >= OfferGapMax |-> !premises_q);
  group_frame_fed :
  assert property (out_frame_open_q && premises_q |-> symbols_q.size() != 0);

endmodule
