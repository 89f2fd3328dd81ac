// Ingress formal harness

module iol_ingress_formal
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter int unsigned Lanes = IolDefaultCfg.Lanes,
    parameter int unsigned MaxQamLog2 = IolDefaultCfg.MaxQamLog2,
    parameter int unsigned TableDepth = IolDefaultCfg.TableDepth,
    parameter int unsigned LlrWidth = IolDefaultCfg.LlrWidth,
    parameter bit Progress = 1'b0,
    parameter bit Priors = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Symbol stream, with the lane payloads made up here
    input logic                         s_sym_tvalid_i,
    input logic [Lanes*LaneWidth/8-1:0] s_sym_tkeep_i,
    input logic                         s_sym_tlast_i,
    input logic [ProfileIndexWidth-1:0] s_sym_tuser_i,

    // Prior stream, with no payload since no property reads the priors
    input logic                      s_prior_tvalid_i,
    input logic [PriorBeatBytes-1:0] s_prior_tkeep_i,
    input logic                      s_prior_tlast_i,

    // Register side
    input iol_profile_t [      NumProfiles-1:0] profiles_i,
    input logic                                 bank_active_i,
    input logic                                 swap_pending_i,
    input logic                                 swap_match_i,
    input logic         [ProfileIndexWidth-1:0] swap_profile_i,

    // Scheduler side
    input logic group_ready_i
);

  localparam iol_cfg_t Cfg = '{
      Lanes: Lanes,
      MaxQamLog2: MaxQamLog2,
      TableDepth: TableDepth,
      LlrWidth: LlrWidth,
      Profiles: NumProfiles
  };

  localparam int unsigned LaneBytes = LaneWidth / 8;
  localparam int unsigned SymbolWidth = 5;
  localparam int unsigned FrameWidth = 4;
  localparam int unsigned BeatWidth = ShiftWidth;
  localparam int unsigned FramesInFlightMax = 4;
  localparam int unsigned AgeWidth = 8;

  typedef logic [SymbolWidth-1:0] symbol_index_t;
  typedef logic [FrameWidth-1:0] frame_index_t;
  typedef logic [BeatWidth-1:0] beat_index_t;

  typedef struct packed {
    logic                         bank;
    logic [ProfileIndexWidth-1:0] user;
    beat_index_t                  beat;
    frame_index_t                 frame;
  } stamp_t;

  localparam symbol_table_t SymbolsPerSlot = symbol_table(Cfg);

  logic s_sym_tready;
  logic [Lanes*LaneWidth-1:0] s_sym_tdata;
  logic s_prior_tready;
  logic swap_apply;
  logic frame_bind;
  logic frame_bind_bank;
  logic frame_drop;
  logic frame_drop_bank;
  logic group_valid;
  iol_group_t group;
  iol_event_t events;

  iol_ingress #(
      .Cfg    (Cfg),
      .group_t(iol_group_t)
  ) u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_sym_tvalid_i   (s_sym_tvalid_i),
      .s_sym_tready_o   (s_sym_tready),
      .s_sym_tdata_i    (s_sym_tdata),
      .s_sym_tkeep_i    (s_sym_tkeep_i),
      .s_sym_tlast_i    (s_sym_tlast_i),
      .s_sym_tuser_i    (s_sym_tuser_i),
      .s_prior_tvalid_i (s_prior_tvalid_i),
      .s_prior_tready_o (s_prior_tready),
      .s_prior_tdata_i  ('0),
      .s_prior_tkeep_i  (s_prior_tkeep_i),
      .s_prior_tlast_i  (s_prior_tlast_i),
      .profiles_i       (profiles_i),
      .bank_active_i    (bank_active_i),
      .swap_pending_i   (swap_pending_i),
      .swap_match_i     (swap_match_i),
      .swap_profile_i   (swap_profile_i),
      .swap_apply_o     (swap_apply),
      .frame_bind_o     (frame_bind),
      .frame_bind_bank_o(frame_bind_bank),
      .frame_drop_o     (frame_drop),
      .frame_drop_bank_o(frame_drop_bank),
      .group_valid_o    (group_valid),
      .group_ready_i    (group_ready_i),
      .group_o          (group),
      .event_o          (events)
  );

  // Reset once at the start
  iol_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Count symbols, beats and frames on the input side
  logic sym_handshake;
  logic [Lanes-1:0] lane_valid;
  logic [2:0] beat_symbols;
  logic frame_has_symbol_q;
  symbol_index_t symbols_in_q;
  beat_index_t beats_in_q;
  frame_index_t frames_in_q;
  logic frame_started_q;

  assign sym_handshake = s_sym_tvalid_i && s_sym_tready;

  always_comb begin
    beat_symbols = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_valid[lane] = &s_sym_tkeep_i[lane*LaneBytes+:LaneBytes];
      beat_symbols += 3'(lane_valid[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_has_symbol_q <= 1'b0;
      symbols_in_q <= '0;
      beats_in_q <= '0;
      frames_in_q <= '0;
      frame_started_q <= 1'b0;
    end else if (sym_handshake) begin
      symbols_in_q <= symbols_in_q + SymbolWidth'(beat_symbols);
      beats_in_q <= beats_in_q + 1'b1;
      frame_started_q <= !s_sym_tlast_i;
      frame_has_symbol_q <= !s_sym_tlast_i && (frame_has_symbol_q || beat_symbols != '0);
      if (s_sym_tlast_i && (frame_has_symbol_q || beat_symbols != '0)) begin
        frames_in_q <= frames_in_q + 1'b1;
      end
    end
  end

  // Record the binding expected at the first beat of each frame
  stamp_t stamp_q;
  stamp_t stamp;

  always_comb begin
    stamp.frame = frames_in_q;
    stamp.bank  = swap_apply ? !bank_active_i : bank_active_i;
    stamp.user  = s_sym_tuser_i;
    stamp.beat  = BeatWidth'(beats_in_q);
    if (frame_started_q) begin
      stamp = stamp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_q <= '0;
    end else if (sym_handshake) begin
      stamp_q <= stamp;
    end
  end

  // Give every valid lane its symbol number, beat and frame stamp. The
  // ingress never reads these fields, so numbering them loses no generality.
  always_comb begin
    logic [2:0] rank;
    rank = '0;
    s_sym_tdata = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      iol_sym_t sym;
      sym = '0;
      sym.z_i = ZWidth'(symbols_in_q + SymbolWidth'(rank));
      sym.z_q = ZWidth'(beats_in_q);
      sym.w = WWidth'(stamp);
      s_sym_tdata[lane*LaneWidth+:$bits(iol_sym_t)] = sym;
      rank += 3'(lane_valid[lane]);
    end
  end

  // Stamp every profile with the beat number, so that a frame's profile shows
  // which beat bound it. The ingress passes these fields through unread.
  always_comb begin
    if (rst_ni) begin
      for (int unsigned index = 0; index < NumProfiles; index++) begin
        assume (profiles_i[index].shift_in == ShiftWidth'(beats_in_q));
      end
    end
  end

  // Hold input beats until taken and keep profiles legal
  logic sym_held_q;
  logic [Lanes*LaneBytes+ProfileIndexWidth:0] sym_offer_q;
  logic prior_held_q;
  logic [PriorBeatBytes:0] prior_offer_q;
  logic [NumProfiles-1:0] profile_legal;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sym_held_q <= 1'b0;
      sym_offer_q <= '0;
      prior_held_q <= 1'b0;
      prior_offer_q <= '0;
    end else begin
      sym_held_q <= s_sym_tvalid_i && !s_sym_tready;
      sym_offer_q <= {s_sym_tkeep_i, s_sym_tlast_i, s_sym_tuser_i};
      prior_held_q <= s_prior_tvalid_i && !s_prior_tready;
      prior_offer_q <= {s_prior_tkeep_i, s_prior_tlast_i};
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < NumProfiles; index++) begin
      profile_legal[index] = SymbolsPerSlot[{
        profiles_i[index].table_mode, profiles_i[index].order_log2
      }] != '0;
    end
  end

  always_comb begin
    if (rst_ni && !Priors) begin
      for (int unsigned index = 0; index < NumProfiles; index++) begin
        assume (!profiles_i[index].iterative);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!sym_held_q || (s_sym_tvalid_i &&
          {s_sym_tkeep_i, s_sym_tlast_i, s_sym_tuser_i} == sym_offer_q));
      assume (!prior_held_q || (s_prior_tvalid_i &&
          {s_prior_tkeep_i, s_prior_tlast_i} == prior_offer_q));
      assume (&profile_legal);
    end
  end

  // Follow the groups on the scheduler side
  logic group_handshake;
  symbol_index_t symbols_out_q;
  frame_index_t frames_out_q;
  logic frame_open_q;
  iol_frame_t frame_out_q;
  logic [2:0] group_symbols_max;
  logic [Lanes-1:0] group_in_order;
  logic [Lanes-1:0] group_one_frame;
  logic [Lanes-1:0] group_one_beat;
  stamp_t group_stamp;

  assign group_handshake = group_valid && group_ready_i;
  assign group_symbols_max = SymbolsPerSlot[{
    group.frame.profile.table_mode, group.frame.profile.order_log2
  }];

  assign group_stamp = stamp_t'(group.sym[0].w[$bits(stamp_t)-1:0]);

  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      logic used;
      used = (3'(j) < group.sym_count);
      group_in_order[j] = !used ||
          (SymbolWidth'(group.sym[j].z_i) == symbols_out_q + SymbolWidth'(j));
      group_one_frame[j] = !used || (stamp_t'(group.sym[j].w[$bits(stamp_t)-1:0]) == group_stamp);
      group_one_beat[j] = !used || (group.sym[j].z_q == group.sym[0].z_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      symbols_out_q <= '0;
      frames_out_q  <= '0;
      frame_open_q  <= 1'b0;
      frame_out_q   <= '0;
    end else if (group_handshake) begin
      symbols_out_q <= symbols_out_q + SymbolWidth'(group.sym_count);
      frame_open_q  <= !group.last;
      frame_out_q   <= group.frame;
      if (group.last) begin
        frames_out_q <= frames_out_q + 1'b1;
      end
    end
  end

  // Count the symbols held in the group register and the skid buffer
  logic group_held_q;
  iol_group_t group_control;
  iol_group_t offer_control_q;
  symbol_index_t symbols_pending;
  frame_index_t frames_pending;
  symbol_index_t symbols_inside;

  assign symbols_pending = symbols_in_q - symbols_out_q;

  assign symbols_inside = (group_valid ? SymbolWidth'(group.sym_count) : '0) +
      (u_ingress.head_valid ? SymbolWidth'(u_ingress.head.count - u_ingress.position_q) : '0) +
      (u_ingress.next_valid ? SymbolWidth'(u_ingress.next.count) : '0);

  assign frames_pending = frames_in_q - frames_out_q;

  // Compare held groups without their priors, which no property reads
  always_comb begin
    group_control = group;
    group_control.prior = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_held_q <= 1'b0;
      offer_control_q <= '0;
    end else begin
      group_held_q <= group_valid && !group_ready_i;
      offer_control_q <= group_control;
    end
  end

  always_comb begin
    if (rst_ni) begin
      group_held : assert (!group_held_q || (group_valid && group_control == offer_control_q));
      group_size :
      assert (!group_valid || (group.sym_count != '0 && group.sym_count <= group_symbols_max));
      group_symbols_in_order : assert (!group_handshake || (&group_in_order));
      group_single_frame : assert (!group_handshake || (&group_one_frame));
      group_single_beat : assert (!group_handshake || (&group_one_beat));
      group_first_flag : assert (!group_handshake || group.first == !frame_open_q);
      group_frame_counted : assert (!group_handshake || group_stamp.frame == frames_out_q);
      group_frame_whole : assert (!(group_handshake && frame_open_q) || group.frame == frame_out_q);
      group_frame_kept :
      assert (!group_handshake || (group.frame.profile_index == group_stamp.user &&
          group.frame.bank == group_stamp.bank &&
          group.frame.profile.shift_in == ShiftWidth'(group_stamp.beat)));
      symbols_not_invented :
      assert (!group_handshake || 32'(group.sym_count) <= 32'(symbols_pending));
      symbols_in_flight : assert (32'(symbols_pending) <= 3 * Lanes);
      symbols_held : assert (symbols_pending == symbols_inside);
      frames_in_flight :
      assert (32'(frames_pending) + 32'(frame_has_symbol_q) <= FramesInFlightMax);
    end
  end

  // Number the held symbols in order: the offered group, the rest of the
  // head beat, then the next beat. These invariants let the proof close at
  // three and four lanes.
  logic [Lanes-1:0] offer_numbered;
  logic [Lanes-1:0] head_numbered;
  logic [Lanes-1:0] next_numbered;
  symbol_index_t head_base;
  symbol_index_t next_base;

  assign head_base = symbols_out_q + (group_valid ? SymbolWidth'(group.sym_count) : '0);
  assign next_base = head_base +
      (u_ingress.head_valid ? SymbolWidth'(u_ingress.head.count - u_ingress.position_q) : '0);

  always_comb begin
    for (int unsigned i = 0; i < Lanes; i++) begin
      offer_numbered[i] = !group_valid || 3'(i) >= group.sym_count ||
          SymbolWidth'(group.sym[i].z_i) == symbols_out_q + SymbolWidth'(i);
      head_numbered[i] = !u_ingress.head_valid || 3'(i) < u_ingress.position_q ||
          3'(i) >= u_ingress.head.count || SymbolWidth'(u_ingress.head.sym[i].z_i) ==
          head_base + SymbolWidth'(i) - SymbolWidth'(u_ingress.position_q);
      next_numbered[i] = !u_ingress.next_valid || 3'(i) >= u_ingress.next.count ||
          SymbolWidth'(u_ingress.next.sym[i].z_i) == next_base + SymbolWidth'(i);
    end
  end

  always_comb begin
    if (rst_ni) begin
      held_offer_numbered : assert (&offer_numbered);
      held_head_numbered : assert (&head_numbered);
      held_next_numbered : assert (&next_numbered);
    end
  end

  // Keep the skid buffer, the beat split and the step through the head
  // consistent. k-induction needs these to rule out unreachable states.
  logic skid_count_legal;
  logic head_split_legal;
  logic next_split_legal;
  logic head_step_legal;
  logic frame_size_legal;
  logic [2:0] frame_slot_symbols;

  function automatic logic split_legal(logic [2:0] count, logic [2:0] slot_symbols,
                                       logic [1:0] last_group, logic [2:0] tail_symbols, logic last,
                                       iol_profile_t profile);
    logic sized;
    sized = slot_symbols != '0 && slot_symbols == SymbolsPerSlot[mode_of(profile)];
    if (count == '0) begin
      return sized && last && last_group == '0 && tail_symbols == '0;
    end
    return sized && 32'(count) <= Lanes && tail_symbols != '0 && tail_symbols <= slot_symbols &&
        32'(count) == 32'(last_group) * 32'(slot_symbols) + 32'(tail_symbols);
  endfunction

  assign skid_count_legal = u_ingress.u_skid.count_q <= 2'd2 &&
      !(u_ingress.u_skid.ready_q && u_ingress.u_skid.count_q == 2'd2);

  assign head_split_legal = !u_ingress.head_valid || split_legal(
      u_ingress.head.count,
      u_ingress.head.slot_symbols,
      u_ingress.head.last_group,
      u_ingress.head.tail_symbols,
      u_ingress.head.last,
      u_ingress.head.frame.profile
  );

  assign next_split_legal = !u_ingress.next_valid || split_legal(
      u_ingress.next.count,
      u_ingress.next.slot_symbols,
      u_ingress.next.last_group,
      u_ingress.next.tail_symbols,
      u_ingress.next.last,
      u_ingress.next.frame.profile
  );

  assign head_step_legal = u_ingress.head_valid ?
      (u_ingress.group_index_q <= u_ingress.head.last_group &&
       32'(u_ingress.position_q) == 32'(u_ingress.group_index_q) * 32'(u_ingress.head.slot_symbols)) :
      (u_ingress.group_index_q == '0 && u_ingress.position_q == '0);

  assign frame_slot_symbols = SymbolsPerSlot[mode_of(u_ingress.frame_q.profile)];
  assign frame_size_legal = !u_ingress.in_frame_q ||
      (frame_slot_symbols != '0 && u_ingress.slot_symbols_q == frame_slot_symbols);

  always_comb begin
    if (rst_ni) begin
      skid_count : assert (skid_count_legal);
      skid_head_split : assert (head_split_legal);
      skid_next_split : assert (next_split_legal);
      skid_head_step : assert (head_step_legal);
      frame_sized : assert (frame_size_legal);
    end
  end

  // Progress premises: inputs always offered and prior frames of at most two beats
  logic prior_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prior_open_q <= 1'b0;
    end else if (s_prior_tvalid_i && s_prior_tready) begin
      prior_open_q <= !s_prior_tlast_i;
    end
  end

  if (Progress) begin : g_progress_assumptions
    always_comb begin
      if (rst_ni) begin
        assume (s_sym_tvalid_i);
        assume (s_sym_tlast_i || (|lane_valid));
        assume (s_prior_tvalid_i);
        assume (!prior_open_q || s_prior_tlast_i);
      end
    end
  end

  // Count cycles with symbols held and no group offered
  logic [AgeWidth-1:0] offer_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_gap_q <= '0;
    end else if (symbols_pending == '0 || group_valid) begin
      offer_gap_q <= '0;
    end else if (offer_gap_q != '1) begin
      offer_gap_q <= offer_gap_q + 1'b1;
    end
  end

  if (Progress) begin : g_progress
    always_comb begin
      if (rst_ni) begin
        frames_posterior :
        assert (Priors || !(u_ingress.frame_q.profile.iterative ||
            (u_ingress.head_valid && u_ingress.head.frame.profile.iterative) ||
            (u_ingress.next_valid && u_ingress.next.frame.profile.iterative)));
        group_offered_in_time : assert (32'(offer_gap_q) < OfferGapMax);
        group_frame_fed : assert (!frame_open_q || symbols_pending != '0);
      end
    end
  end

  // Reach frames ended by empty beats and beats split into groups
  logic empty_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_last_q <= 1'b0;
    end else if (sym_handshake) begin
      empty_last_q <= s_sym_tlast_i && beat_symbols == '0 && frame_has_symbol_q;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (group_handshake && group.last && empty_last_q);
      cover (u_ingress.release_group && u_ingress.position_q != '0);
      cover (u_ingress.frame_drop_o && frame_started_q);
      cover (group_handshake && group.frame.profile.iterative && group.last);
    end
  end

endmodule
