// Symbol and prior ingress

module iol_ingress
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type group_t = iol_group_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Symbol stream
    input  logic                             s_sym_tvalid_i,
    output logic                             s_sym_tready_o,
    // Lane bits 63:52 carry no field
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  Cfg.Lanes*LaneWidth-1:0] s_sym_tdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [Cfg.Lanes*LaneWidth/8-1:0] s_sym_tkeep_i,
    input  logic                             s_sym_tlast_i,
    input  logic [    ProfileIndexWidth-1:0] s_sym_tuser_i,

    // Prior stream
    input  logic                        s_prior_tvalid_i,
    output logic                        s_prior_tready_o,
    input  logic [PriorBeatBytes*8-1:0] s_prior_tdata_i,
    input  logic [  PriorBeatBytes-1:0] s_prior_tkeep_i,
    input  logic                        s_prior_tlast_i,

    // Profiles and table bank
    input  iol_profile_t [      NumProfiles-1:0] profiles_i,
    input  logic                                 bank_active_i,
    input  logic                                 swap_pending_i,
    input  logic                                 swap_match_i,
    input  logic         [ProfileIndexWidth-1:0] swap_profile_i,
    output logic                                 swap_apply_o,
    output logic                                 frame_bind_o,
    output logic                                 frame_bind_bank_o,
    output logic                                 frame_drop_o,
    output logic                                 frame_drop_bank_o,

    // Groups to the scheduler
    output logic   group_valid_o,
    input  logic   group_ready_i,
    output group_t group_o,

    // Sticky events
    output iol_event_t event_o
);

  localparam int unsigned Lanes = Cfg.Lanes;
  localparam int unsigned LaneBytes = LaneWidth / 8;
  localparam int unsigned SymWidth = $bits(iol_sym_t);
  localparam int unsigned CountWidth = 3;
  localparam int unsigned GroupWidth = 2;
  localparam int unsigned NeedEntries = 2 ** CountWidth;
  localparam int unsigned NeedWidth = $clog2(SlotLlrs + 1);
  localparam int unsigned ModeCount = 32;

  localparam int unsigned Slices = slice_count(Cfg);
  localparam int unsigned Points = point_count(Cfg);
  localparam int unsigned PointsLog2 = $clog2(Points);

  // Symbols per slot by {table_mode, order_log2}, at least one so a refused mode cannot stall
  function automatic logic [ModeCount-1:0][CountWidth-1:0] slot_symbol_table();
    logic [ModeCount-1:0][CountWidth-1:0] result;
    for (int unsigned mode = 0; mode < ModeCount; mode++) begin
      int unsigned order_log2;
      int unsigned symbols;
      order_log2 = mode % 16;
      if (mode < 16) begin
        symbols = Slices >> (order_log2 / 2 + 1);
      end else if (order_log2 > PointsLog2) begin
        symbols = 1;
      end else begin
        symbols = Points >> order_log2;
      end
      result[mode] = CountWidth'(max_u(1, min_u(Lanes, symbols)));
    end
    return result;
  endfunction

  localparam logic [ModeCount-1:0][CountWidth-1:0] SlotSymbols = slot_symbol_table();

  // Beat as held in the skid buffer, valid lanes packed to the front and split into groups
  typedef struct packed {
    iol_sym_t [Lanes-1:0]  sym;
    logic [CountWidth-1:0] count;
    logic [CountWidth-1:0] slot_symbols;
    logic [GroupWidth-1:0] last_group;
    logic [CountWidth-1:0] tail_symbols;
    logic [NeedWidth-1:0]  full_need;
    logic [NeedWidth-1:0]  tail_need;
    logic                  first;
    logic                  last;
    iol_frame_t            frame;
  } beat_t;

  // Input side
  logic [Lanes-1:0] lane_valid;
  iol_sym_t [Lanes-1:0] in_sym;
  logic [CountWidth-1:0] in_count;
  logic [CountWidth-1:0] in_slot_symbols;
  logic [NeedEntries-1:0][NeedWidth-1:0] in_need;
  logic [GroupWidth-1:0] in_last_group;
  logic [CountWidth-1:0] in_tail_symbols;
  beat_t in_beat;
  logic in_keep;
  logic sym_handshake;
  logic first_beat;
  logic seen_symbol;
  iol_profile_t bind_profile;
  logic bind_bank;
  iol_frame_t bind_frame;
  logic [CountWidth-1:0] bind_slot_symbols;
  logic [NumProfiles-1:0][CountWidth-1:0] profile_slot_symbols;
  logic [NumProfiles-1:0][NeedEntries-1:0][NeedWidth-1:0] profile_need;
  logic [NeedEntries-1:0][NeedWidth-1:0] bind_need;
  logic [NeedEntries-1:0][NeedWidth-1:0] need_q;
  logic swap_at_frame;
  logic swap_when_idle;
  logic empty_frame;
  logic in_frame_q;
  logic has_symbol_q;
  iol_frame_t frame_q;
  logic [CountWidth-1:0] slot_symbols_q;

  // Drain side
  logic head_valid;
  beat_t head;
  logic next_valid;
  // Only the count of the entry behind the head is read
  // verilator lint_off UNUSEDSIGNAL
  beat_t next;
  // verilator lint_on UNUSEDSIGNAL
  logic pop;
  logic pop_next;
  logic drop_input;
  logic look_valid;
  logic look_empty;
  logic [GroupWidth-1:0] group_index_q;
  logic [CountWidth-1:0] position_q;
  logic final_group;
  logic [CountWidth-1:0] take;
  logic iterative;
  logic [NeedWidth-1:0] need;
  logic out_free;
  logic release_group;
  logic release_empty;
  logic group_last;
  logic group_valid_q;
  group_t group_q;
  group_t group_d;

  // Prior side
  logic [NeedWidth-1:0] prior_need;
  logic prior_ready;
  logic [SlotLlrs-1:0][PriorWidth-1:0] prior;
  logic prior_take;
  logic prior_frame_end;
  logic prior_short;
  logic prior_long;

  // Pack the valid lanes of the offered beat
  always_comb begin
    int unsigned packed_count;
    in_sym = '0;
    packed_count = 0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = &s_sym_tkeep_i[lane*LaneBytes+:LaneBytes];
      if (lane_valid[lane]) begin
        in_sym[packed_count] = s_sym_tdata_i[lane*LaneWidth+:SymWidth];
        packed_count++;
      end
    end
    in_count = CountWidth'(packed_count);
  end

  // Bind profile and bank at the first beat of a frame
  assign sym_handshake = s_sym_tvalid_i && s_sym_tready_o;
  assign first_beat = !in_frame_q;
  assign bind_profile = profiles_i[s_sym_tuser_i];

  // Size groups for every profile ahead of time, so tuser only selects
  always_comb begin
    for (int unsigned index = 0; index < NumProfiles; index++) begin
      profile_slot_symbols[index] = SlotSymbols[{
        profiles_i[index].table_mode, profiles_i[index].order_log2
      }];
      for (int unsigned symbols = 0; symbols < NeedEntries; symbols++) begin
        profile_need[index][symbols] = '0;
        if (profiles_i[index].iterative && (symbols <= MaxLanes)) begin
          profile_need[index][symbols] =
              NeedWidth'(symbols) * NeedWidth'(profiles_i[index].order_log2);
        end
      end
    end
  end

  assign bind_slot_symbols = profile_slot_symbols[s_sym_tuser_i];
  assign bind_need = profile_need[s_sym_tuser_i];

  // Apply a swap at a frame start, or at once between frames without MATCH
  assign swap_at_frame = sym_handshake && first_beat && swap_pending_i &&
      (!swap_match_i || (s_sym_tuser_i == swap_profile_i));
  assign swap_when_idle = !in_frame_q && swap_pending_i && !swap_match_i;
  assign swap_apply_o = swap_at_frame || swap_when_idle;
  assign bind_bank = swap_apply_o ? !bank_active_i : bank_active_i;

  always_comb begin
    bind_frame.profile = bind_profile;
    bind_frame.profile_index = s_sym_tuser_i;
    bind_frame.bank = bind_bank;
  end

  // Take the group sizes of the frame
  assign in_slot_symbols = first_beat ? bind_slot_symbols : slot_symbols_q;
  assign in_need = first_beat ? bind_need : need_q;

  // Split the beat into groups of S, so the drain only selects
  always_comb begin
    in_tail_symbols = in_count;
    in_last_group   = '0;
    for (int unsigned step = 1; step < MaxLanes; step++) begin
      if (in_tail_symbols > in_slot_symbols) begin
        in_tail_symbols = in_tail_symbols - in_slot_symbols;
        in_last_group   = in_last_group + 1'b1;
      end
    end
  end

  // Mark the frame's first symbol and assemble the beat
  assign seen_symbol = !first_beat && has_symbol_q;

  always_comb begin
    in_beat.sym = in_sym;
    in_beat.count = in_count;
    in_beat.slot_symbols = in_slot_symbols;
    in_beat.last_group = in_last_group;
    in_beat.tail_symbols = in_tail_symbols;
    in_beat.full_need = in_need[in_slot_symbols];
    in_beat.tail_need = in_need[in_tail_symbols];
    in_beat.first = (in_count != '0) && !seen_symbol;
    in_beat.last = s_sym_tlast_i;
    in_beat.frame = first_beat ? bind_frame : frame_q;
  end

  assign in_keep = (in_beat.count != '0) || in_beat.last;
  assign empty_frame = sym_handshake && in_beat.last && (in_beat.count == '0) && !seen_symbol;

  // Track the frame on the input side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      has_symbol_q <= 1'b0;
      frame_q <= '0;
      slot_symbols_q <= '0;
      need_q <= '0;
    end else begin
      if (sym_handshake) begin
        in_frame_q   <= !in_beat.last;
        has_symbol_q <= !in_beat.last && (seen_symbol || (in_beat.count != '0));
      end
      if (frame_bind_o) begin
        frame_q <= bind_frame;
        slot_symbols_q <= bind_slot_symbols;
        need_q <= bind_need;
      end
    end
  end

  assign frame_bind_o = sym_handshake && first_beat;
  assign frame_bind_bank_o = bind_bank;
  assign frame_drop_o = empty_frame;
  assign frame_drop_bank_o = in_beat.frame.bank;

  // Hold beats, absorbing empty beats without tlast and a consumed empty tlast beat
  iol_skid #(
      .data_t(beat_t)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (s_sym_tvalid_i && in_keep && !drop_input),
      .ready_o     (s_sym_tready_o),
      .data_i      (in_beat),
      .head_valid_o(head_valid),
      .head_o      (head),
      .next_valid_o(next_valid),
      .next_o      (next),
      .pop_i       (pop),
      .pop_next_i  (pop_next)
  );

  // Size the group taken from the head beat
  assign final_group = (group_index_q == head.last_group);
  assign take = final_group ? head.tail_symbols : head.slot_symbols;
  assign need = final_group ? head.tail_need : head.full_need;
  assign iterative = head.frame.profile.iterative;

  // Look at the beat behind the head, in the buffer or on the port. The port is watched
  // directly because a registered view would cost a cycle at every frame start.
  assign look_valid = next_valid || (sym_handshake && in_keep);
  assign look_empty = next_valid ? (next.count == '0) : (in_count == '0);

  // Release a group when the scheduler side is free and its priors are there. A beat's final
  // group also waits for a later beat, which tells whether the group ends the frame.
  assign out_free = !group_valid_q || group_ready_i;
  assign release_group = head_valid && (head.count != '0) && out_free &&
      (!final_group || head.last || look_valid) && (!iterative || prior_ready);
  assign release_empty = head_valid && (head.count == '0) && (!iterative || prior_ready);
  assign group_last = final_group && (head.last || look_empty);

  // Consume an empty tlast beat together with the group it ends
  assign pop = (release_group && final_group) || release_empty;
  assign pop_next = release_group && final_group && !head.last && next_valid && look_empty;
  assign drop_input = release_group && final_group && !head.last && !next_valid && look_empty;

  // Step through the head beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_index_q <= '0;
      position_q <= '0;
    end else begin
      if (release_group) begin
        group_index_q <= group_index_q + 1'b1;
        position_q <= position_q + head.slot_symbols;
      end
      if (pop) begin
        group_index_q <= '0;
        position_q <= '0;
      end
    end
  end

  // Form the group
  always_comb begin
    group_d = '0;
    for (int unsigned slot_lane = 0; slot_lane < MaxLanes; slot_lane++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if ((CountWidth'(slot_lane) < take) && (lane == 32'(position_q) + slot_lane)) begin
          group_d.sym[slot_lane] = head.sym[lane];
        end
      end
    end
    group_d.sym_count = take;
    group_d.prior = prior;
    group_d.first = head.first && (position_q == '0);
    group_d.last = group_last;
    group_d.frame = head.frame;
  end

  // Register the group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_q <= '0;
    end else begin
      if (group_ready_i) begin
        group_valid_q <= 1'b0;
      end
      if (release_group) begin
        group_valid_q <= 1'b1;
        group_q <= group_d;
      end
    end
  end

  assign group_valid_o = group_valid_q;
  assign group_o = group_q;

  // Align priors with groups of iterative frames. The head's fields are stale or never
  // written while the skid buffer is empty, so the gearbox sees no need then.
  assign prior_need = head_valid ? need : '0;
  assign prior_take = release_group && iterative;
  assign prior_frame_end = (release_group && iterative && group_last) ||
      (release_empty && iterative);

  iol_prior_gearbox u_prior_gearbox (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_prior_tvalid_i(s_prior_tvalid_i),
      .s_prior_tready_o(s_prior_tready_o),
      .s_prior_tdata_i (s_prior_tdata_i),
      .s_prior_tkeep_i (s_prior_tkeep_i),
      .s_prior_tlast_i (s_prior_tlast_i),
      .need_i          (prior_need),
      .ready_o         (prior_ready),
      .prior_o         (prior),
      .take_i          (prior_take),
      .frame_end_i     (prior_frame_end),
      .short_o         (prior_short),
      .long_o          (prior_long)
  );

  always_comb begin
    event_o.empty_frame = empty_frame;
    event_o.prior_short = prior_short;
    event_o.prior_long  = prior_long;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [Lanes*(LaneWidth+LaneBytes)+ProfileIndexWidth:0] sym_offer;
  logic group_held;

  assign sym_offer  = {s_sym_tdata_i, s_sym_tkeep_i, s_sym_tlast_i, s_sym_tuser_i};
  assign group_held = group_valid_o && !group_ready_i;

  // Hold the symbol beat until accepted
  assert property (s_sym_tvalid_i && !s_sym_tready_o |=> s_sym_tvalid_i && $stable(sym_offer))
  else $error("iol_ingress: symbol beat changed while waiting");

  // Hold the group until the scheduler takes it
  assert property (group_held |=> group_valid_o && $stable(group_o))
  else $error("iol_ingress: group changed while waiting");

  // Offer groups of one to S symbols
  assert property (group_valid_o |-> group_o.sym_count inside {[3'd1 : CountWidth'(Lanes)]})
  else $error("iol_ingress: group symbol count out of range");

  // Keep a group's priors within its LLRs
  assert property (release_group |-> need <= NeedWidth'(SlotLlrs))
  else $error("iol_ingress: group needs more than a slot of priors");

  // Apply swaps only when requested
  assert property (swap_apply_o |-> swap_pending_i)
  else $error("iol_ingress: swap applied without a request");

  assert property (swap_apply_o |=> !swap_pending_i)
  else $error("iol_ingress: swap request still pending after it applied");

  // Bind every dropped frame first
  assert property (frame_drop_o |-> frame_bind_o || in_frame_q)
  else $error("iol_ingress: frame dropped without a binding");

  // Hold empty beats only for empty frames
  assert property (head_valid && head.count == '0 |-> head.last && !head.first)
  else $error("iol_ingress: empty beat held without tlast");

  // Step within the head beat
  assert property (head_valid && head.count != '0 |-> position_q < head.count)
  else $error("iol_ingress: position past the head beat");

  assert property (head_valid |-> group_index_q <= head.last_group)
  else $error("iol_ingress: group index past the head beat");

  // Cover points
  c_last_group_held :
  cover property (head_valid && head.count != '0 && final_group && !head.last && !look_valid &&
      out_free && (!iterative || prior_ready));

  c_empty_tlast_from_port :
  cover property (drop_input);

  c_empty_tlast_from_buffer :
  cover property (pop_next);

  c_empty_frame :
  cover property (empty_frame);

  c_empty_iterative_frame :
  cover property (release_empty && iterative);

  c_group_waits_priors :
  cover property (head_valid && head.count != '0 && iterative && !prior_ready && out_free);

  c_swap_idle :
  cover property (swap_when_idle && !sym_handshake);

  c_swap_at_frame :
  cover property (swap_at_frame && !swap_match_i);

  c_swap_at_match :
  cover property (swap_at_frame && swap_match_i);

  c_match_skipped :
  cover property (frame_bind_o && swap_pending_i && swap_match_i && s_sym_tuser_i != swap_profile_i);
`endif

endmodule
