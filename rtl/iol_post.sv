// LLR output stage

module iol_post
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type fold_t = iol_fold_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Class sums from the fold
    input fold_t fold_i,

    // LLR stream
    output logic                               m_llr_tvalid_o,
    input  logic                               m_llr_tready_i,
    output logic [  SlotLlrs*Cfg.LlrWidth-1:0] m_llr_tdata_o,
    output logic [SlotLlrs*Cfg.LlrWidth/8-1:0] m_llr_tkeep_o,
    output logic                               m_llr_tlast_o,
    output logic [      ProfileIndexWidth-1:0] m_llr_tuser_o,

    // Credits back to the scheduler
    output logic [1:0] credit_return_o,

    // Counter increments
    output iol_stat_t stat_o
);

  localparam int unsigned LlrWidth = Cfg.LlrWidth;
  localparam int unsigned LlrMax = (1 << (LlrWidth - 1)) - 1;
  localparam int unsigned DataWidth = SlotLlrs * LlrWidth;
  localparam int unsigned KeepWidth = DataWidth / 8;
  localparam int unsigned FillWidth = $clog2(SlotLlrs);
  localparam int unsigned CountWidth = FillWidth + 1;
  localparam int unsigned DiffWidth = MetricWidth + 1;
  localparam int unsigned ValueWidth = MetricWidth + 2;
  localparam int unsigned ShiftSumWidth = 4;
  localparam int unsigned SaturatedGroups = 4;
  localparam int unsigned SaturatedGroupSize = SlotLlrs / SaturatedGroups;
  localparam int unsigned SaturatedGroupWidth = $clog2(SaturatedGroupSize) + 1;

  typedef logic [SlotLlrs-1:0][LlrWidth-1:0] codes_t;
  typedef logic [2*SlotLlrs-1:0][LlrWidth-1:0] aligned_t;
  typedef logic [SlotLlrs-1:0][PriorWidth-1:0] priors_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [ValueWidth-1:0] value_t;
  typedef logic [ShiftSumWidth-1:0] shift_sum_t;

  // Binary point position plus a shift code
  function automatic shift_sum_t shift_sum(logic signed [ShiftWidth-1:0] shift);
    return shift_sum_t'(MetricFrac) + unsigned'(shift_sum_t'(shift));
  endfunction

  // Result control carried down the stages
  typedef struct packed {
    logic [CountWidth-1:0]        llr_count;
    logic                         last;
    logic [1:0]                   credits;
    logic [ProfileIndexWidth-1:0] profile_index;
    logic signed [ShiftWidth-1:0] shift_out;
  } result_t;

  typedef struct packed {
    logic [CountWidth-1:0]        count;
    logic                         last;
    logic [ProfileIndexWidth-1:0] user;
  } header_t;

  // One output beat as held in the FIFO
  typedef struct packed {
    codes_t  data;
    header_t header;
  } beat_t;

  logic fold_result;
  logic order_error;
  logic [SeqWidth-1:0] seq_expected_q;

  diff_t [SlotLlrs-1:0] llr_d;
  priors_t prior_d;
  logic llr_valid_q;
  result_t llr_result_q;
  diff_t [SlotLlrs-1:0] llr_q;
  priors_t prior_q;
  shift_sum_t prior_shift_q;

  logic [FillWidth-1:0] fill_q;
  logic [CountWidth-1:0] fill_total;
  value_t [SlotLlrs-1:0] value_d;
  logic value_valid_q;
  result_t value_result_q;
  value_t [SlotLlrs-1:0] value_q;
  logic [FillWidth-1:0] value_fill_q;
  logic [CountWidth-1:0] value_total_q;

  shift_sum_t value_round_shift;
  value_t round_half;
  value_t round_half_down;
  value_t [SlotLlrs-1:0] rounded_d;
  logic [SlotLlrs-1:0] llr_mask_d;
  logic value_full;
  logic [1:0] beat_push_d;
  header_t [1:0] beat_header_d;
  logic [1:0] beat_return_d;
  logic round_valid_q;
  logic round_last_q;
  logic signed [ShiftWidth-1:0] round_shift_out_q;
  value_t [SlotLlrs-1:0] rounded_q;
  logic [SlotLlrs-1:0] round_mask_q;
  logic [FillWidth-1:0] round_fill_q;
  logic round_full_q;
  logic [1:0] round_push_q;
  header_t [1:0] round_header_q;
  logic [1:0] round_return_q;

  shift_sum_t round_shift;
  codes_t codes;
  logic [SlotLlrs-1:0] saturated;
  aligned_t aligned;
  codes_t merged_first;
  codes_t merged_second;
  codes_t partial_d;
  codes_t partial_q;
  logic [1:0] pack_push_q;
  beat_t [1:0] pack_beat_q;
  logic [1:0] pack_return_q;
  logic [SaturatedGroups-1:0][SaturatedGroupWidth-1:0] saturated_group_d;
  logic [SaturatedGroups-1:0][SaturatedGroupWidth-1:0] pack_saturated_q;

  logic fifo_valid;
  beat_t fifo_beat;
  logic fifo_pop;
  logic [1:0] fifo_push;
  beat_t [1:0] fifo_push_beat;
  logic out_ready;
  logic out_bypass;
  logic out_load;
  beat_t out_next;
  logic [KeepWidth-1:0] out_keep_next;
  logic out_valid_q;
  codes_t out_data_q;
  logic [KeepWidth-1:0] out_keep_q;
  logic out_last_q;
  logic [ProfileIndexWidth-1:0] out_user_q;
  logic [CountWidth-1:0] out_count_q;
  logic out_handshake;

  logic [CountWidth-1:0] saturated_count;
  iol_stat_t stat_q;

  // Take only the final pass of a symbol as a result
  assign fold_result = fold_i.tag.valid && fold_i.tag.pass_final;

  // Check the order tag
  assign order_error = fold_result && (fold_i.tag.seq != seq_expected_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_expected_q <= '0;
    end else if (fold_result) begin
      seq_expected_q <= fold_i.tag.seq + 1'b1;
    end
  end

  // Form L and keep the priors of extrinsic frames
  always_comb begin
    for (int unsigned k = 0; k < SlotLlrs; k++) begin
      llr_d[k] = diff_t'(signed'(fold_i.sum0[k])) - diff_t'(signed'(fold_i.sum1[k]));
    end
  end

  assign prior_d = fold_i.tag.frame.profile.extrinsic ? fold_i.tag.prior : priors_t'('0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      llr_valid_q  <= 1'b0;
      llr_result_q <= '0;
    end else begin
      llr_valid_q <= fold_result;
      if (fold_result) begin
        llr_result_q <= '{
            llr_count: fold_i.tag.llr_count,
            last: fold_i.tag.last,
            credits: fold_i.tag.credits,
            profile_index: fold_i.tag.frame.profile_index,
            shift_out: fold_i.tag.frame.profile.shift_out
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fold_result) begin
      llr_q         <= llr_d;
      prior_q       <= prior_d;
      prior_shift_q <= shift_sum(fold_i.tag.frame.profile.shift_in);
    end
  end

  // Scale and subtract the prior
  always_comb begin
    for (int unsigned k = 0; k < SlotLlrs; k++) begin
      value_d[k] = value_t'(llr_q[k]) - (value_t'(signed'(prior_q[k])) <<< prior_shift_q);
    end
  end

  // Track the fill of the partial beat
  assign fill_total = CountWidth'(fill_q) + llr_result_q.llr_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q         <= '0;
      value_valid_q  <= 1'b0;
      value_result_q <= '0;
      value_fill_q   <= '0;
      value_total_q  <= '0;
    end else begin
      value_valid_q <= llr_valid_q;
      if (llr_valid_q) begin
        fill_q         <= llr_result_q.last ? '0 : fill_total[FillWidth-1:0];
        value_result_q <= llr_result_q;
        value_fill_q   <= fill_q;
        value_total_q  <= fill_total;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (llr_valid_q) begin
      value_q <= value_d;
    end
  end

  // Round half away from zero
  // A negative value takes half minus one, so that the arithmetic shift of the
  // next stage rounds its magnitude up on a tie and no negation is needed.
  assign value_round_shift = shift_sum(value_result_q.shift_out);
  assign round_half = value_t'(1'b1) <<< (value_round_shift - 1'b1);
  assign round_half_down = round_half - value_t'(1'b1);

  always_comb begin
    for (int unsigned k = 0; k < SlotLlrs; k++) begin
      if (value_q[k][ValueWidth-1]) begin
        rounded_d[k] = value_q[k] + round_half_down;
      end else begin
        rounded_d[k] = value_q[k] + round_half;
      end
      llr_mask_d[k] = (CountWidth'(k) < value_result_q.llr_count);
    end
  end

  // Count the beats the result completes and the credits it leaves unused
  assign value_full = value_total_q[FillWidth];

  always_comb begin
    beat_push_d[0] = value_full || value_result_q.last;
    beat_push_d[1] = value_full && value_result_q.last && (value_total_q[FillWidth-1:0] != '0);

    beat_header_d[0] = '{
        count: value_full ? CountWidth'(SlotLlrs) : value_total_q,
        last: value_result_q.last && !beat_push_d[1],
        user: value_result_q.profile_index
    };
    beat_header_d[1] = '{
        count: CountWidth'(value_total_q[FillWidth-1:0]),
        last: 1'b1,
        user: value_result_q.profile_index
    };

    beat_return_d = value_result_q.credits - 2'(beat_push_d[0]) - 2'(beat_push_d[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_valid_q     <= 1'b0;
      round_last_q      <= 1'b0;
      round_shift_out_q <= '0;
      round_fill_q      <= '0;
      round_full_q      <= 1'b0;
      round_push_q      <= '0;
      round_header_q    <= '0;
      round_return_q    <= '0;
    end else begin
      round_valid_q <= value_valid_q;
      if (value_valid_q) begin
        round_last_q      <= value_result_q.last;
        round_shift_out_q <= value_result_q.shift_out;
        round_fill_q      <= value_fill_q;
        round_full_q      <= value_full;
        round_push_q      <= beat_push_d;
        round_header_q    <= beat_header_d;
        round_return_q    <= beat_return_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (value_valid_q) begin
      rounded_q    <= rounded_d;
      round_mask_q <= llr_mask_d;
    end
  end

  // Scale and saturate
  assign round_shift = shift_sum(round_shift_out_q);

  always_comb begin
    for (int unsigned k = 0; k < SlotLlrs; k++) begin
      value_t scaled;
      logic [ValueWidth-LlrWidth:0] upper;
      logic in_range;
      logic [LlrWidth-1:0] saturated_code;
      logic [LlrWidth-1:0] in_range_code;

      scaled = rounded_q[k] >>> round_shift;
      upper = unsigned'(scaled[ValueWidth-1:LlrWidth-1]);
      in_range = (upper == '0) || ((&upper) && (scaled[LlrWidth-2:0] != '0));
      saturated[k] = round_mask_q[k] && !in_range;

      saturated_code = scaled[ValueWidth-1] ? LlrWidth'(-LlrMax) : LlrWidth'(LlrMax);
      in_range_code = in_range ? unsigned'(scaled[LlrWidth-1:0]) : saturated_code;
      codes[k] = round_mask_q[k] ? in_range_code : '0;
    end
  end

  // Shift the codes to the fill position
  always_comb begin
    aligned = aligned_t'({{SlotLlrs * LlrWidth{1'b0}}, codes});
    for (int unsigned b = 0; b < FillWidth; b++) begin
      if (round_fill_q[b]) begin
        aligned = aligned << ((1 << b) * LlrWidth);
      end
    end
  end

  assign merged_first  = partial_q | aligned[SlotLlrs-1:0];
  assign merged_second = aligned[2*SlotLlrs-1:SlotLlrs];

  // Count saturated LLRs in groups
  always_comb begin
    for (int unsigned g = 0; g < SaturatedGroups; g++) begin
      saturated_group_d[g] = '0;
      for (int unsigned i = 0; i < SaturatedGroupSize; i++) begin
        saturated_group_d[g] += SaturatedGroupWidth'(saturated[g*SaturatedGroupSize+i]);
      end
    end
  end

  // Pack the result into beats
  assign partial_d = round_last_q ? codes_t'('0) : (round_full_q ? merged_second : merged_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else if (round_valid_q) begin
      partial_q <= partial_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_push_q      <= '0;
      pack_return_q    <= '0;
      pack_saturated_q <= '0;
    end else if (round_valid_q) begin
      pack_push_q      <= round_push_q;
      pack_return_q    <= round_return_q;
      pack_saturated_q <= saturated_group_d;
    end else begin
      pack_push_q      <= '0;
      pack_return_q    <= '0;
      pack_saturated_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (round_valid_q) begin
      pack_beat_q[0] <= '{data: merged_first, header: round_header_q[0]};
      pack_beat_q[1] <= '{data: merged_second, header: round_header_q[1]};
    end
  end

  // Queue beats behind the output register
  assign out_ready = !out_valid_q || m_llr_tready_i;
  assign out_bypass = out_ready && !fifo_valid && pack_push_q[0];
  assign fifo_pop = out_ready && fifo_valid;
  assign fifo_push = out_bypass ? {1'b0, pack_push_q[1]} : pack_push_q;
  assign fifo_push_beat[0] = out_bypass ? pack_beat_q[1] : pack_beat_q[0];
  assign fifo_push_beat[1] = pack_beat_q[1];

  iol_llr_fifo #(
      .beat_t(beat_t),
      .Depth (OutFifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .beat_i (fifo_push_beat),
      .valid_o(fifo_valid),
      .beat_o (fifo_beat),
      .pop_i  (fifo_pop)
  );

  // Load the output register
  assign out_load = fifo_valid || pack_push_q[0];
  assign out_next = fifo_valid ? fifo_beat : pack_beat_q[0];

  always_comb begin
    for (int unsigned b = 0; b < KeepWidth; b++) begin
      out_keep_next[b] = (8 * b < 32'(out_next.header.count) * LlrWidth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= out_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_data_q  <= '0;
      out_keep_q  <= '0;
      out_last_q  <= 1'b0;
      out_user_q  <= '0;
      out_count_q <= '0;
    end else if (out_ready && out_load) begin
      out_data_q  <= out_next.data;
      out_keep_q  <= out_keep_next;
      out_last_q  <= out_next.header.last;
      out_user_q  <= out_next.header.user;
      out_count_q <= out_next.header.count;
    end
  end

  assign m_llr_tvalid_o  = out_valid_q;
  assign m_llr_tdata_o   = DataWidth'(out_data_q);
  assign m_llr_tkeep_o   = out_keep_q;
  assign m_llr_tlast_o   = out_last_q;
  assign m_llr_tuser_o   = out_user_q;

  // Return unused credits and one per beat sent
  assign out_handshake   = out_valid_q && m_llr_tready_i;
  assign credit_return_o = pack_return_q + 2'(out_handshake);

  // Report counter increments
  always_comb begin
    saturated_count = '0;
    for (int unsigned g = 0; g < SaturatedGroups; g++) begin
      saturated_count += CountWidth'(pack_saturated_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.llrs_out       <= out_handshake ? out_count_q : '0;
      stat_q.frame_out      <= out_handshake && out_last_q;
      stat_q.llrs_saturated <= saturated_count;
      stat_q.order_error    <= order_error;
    end
  end

  assign stat_o = stat_q;

`ifndef SYNTHESIS
  logic [31:0] credits_held_q;
  logic [31:0] beats_held_q;
  logic [31:0] credits_in_stages;
  logic [DataWidth-1:0] out_data_valid_bits;
  logic frame_open_q;
  logic [31:0] group_bits;

  // Track credits and beats inside the unit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_held_q <= '0;
      beats_held_q   <= '0;
      frame_open_q   <= 1'b0;
    end else begin
      if (fold_result) begin
        frame_open_q <= !fold_i.tag.last;
      end
      credits_held_q <= credits_held_q + (fold_result ? 32'(fold_i.tag.credits) : 0)
          - 32'(credit_return_o);
      beats_held_q <= beats_held_q + 32'(pack_push_q[0]) + 32'(pack_push_q[1]) - 32'(out_handshake);
    end
  end

  assign credits_in_stages = (llr_valid_q ? 32'(llr_result_q.credits) : 0)
      + (value_valid_q ? 32'(value_result_q.credits) : 0)
      + (round_valid_q ? 32'(round_return_q) + 32'(round_push_q[0]) + 32'(round_push_q[1]) : 0)
      + 32'(pack_return_q) + 32'(pack_push_q[0]) + 32'(pack_push_q[1]);

  // Bits per symbol implied by the group height
  assign group_bits = fold_i.tag.frame.profile.table_mode ?
      32'(fold_i.tag.height) + 32'(fold_i.tag.pass_log2) : 2 * 32'(fold_i.tag.height);

  assign out_data_valid_bits = ~({DataWidth{1'b1}} << (32'(out_count_q) * LlrWidth));

  axis_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_llr_tvalid_o && !m_llr_tready_i |=> m_llr_tvalid_o)
  else $error("iol_post: tvalid dropped before tready");

  axis_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_llr_tvalid_o && !m_llr_tready_i |=> $stable(
      {m_llr_tdata_o, m_llr_tkeep_o, m_llr_tlast_o, m_llr_tuser_o}
  ))
  else $error("iol_post: payload changed before tready");

  keep_full_unless_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_llr_tvalid_o && !m_llr_tlast_o |-> (&m_llr_tkeep_o) && out_count_q == CountWidth'(SlotLlrs))
  else $error("iol_post: partial beat without tlast");

  keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_llr_tvalid_o |-> m_llr_tkeep_o[0] && ((m_llr_tkeep_o + 1'b1) & m_llr_tkeep_o) == '0)
  else $error("iol_post: tkeep %h not contiguous from byte 0", m_llr_tkeep_o);

  unused_llrs_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_llr_tvalid_o |-> (m_llr_tdata_o & ~out_data_valid_bits) == '0)
  else $error("iol_post: nonzero code beyond the valid LLRs");

  result_final_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> 32'(fold_i.tag.pass) == (1 << fold_i.tag.pass_log2) - 1)
  else $error("iol_post: final pass %0d of %0d", fold_i.tag.pass, 1 << fold_i.tag.pass_log2);

  result_bits_per_symbol :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> 32'(fold_i.tag.frame.profile.order_log2) == group_bits)
  else $error("iol_post: group height does not match the order");

  result_llr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> 32'(fold_i.tag.llr_count) ==
      32'(fold_i.tag.sym_count) * 32'(fold_i.tag.frame.profile.order_log2))
  else $error("iol_post: %0d LLRs for %0d symbols", fold_i.tag.llr_count, fold_i.tag.sym_count);

  result_frame_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> fold_i.tag.first == !frame_open_q)
  else $error("iol_post: first flag %0d inside or outside a frame", fold_i.tag.first);

  posterior_without_priors :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result && !fold_i.tag.frame.profile.iterative |-> fold_i.tag.prior == '0)
  else $error("iol_post: priors on a frame that takes none");

  order_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> fold_i.tag.seq == seq_expected_q)
  else $error("iol_post: seq %0d, expected %0d", fold_i.tag.seq, seq_expected_q);

  result_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> fold_i.tag.llr_count != '0 && 32'(fold_i.tag.llr_count) <= SlotLlrs)
  else $error("iol_post: result with %0d LLRs", fold_i.tag.llr_count);

  result_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result |-> fold_i.tag.credits == (fold_i.tag.last ? 2'd2 : 2'd1))
  else $error("iol_post: result reserved %0d credits", fold_i.tag.credits);

  credits_cover_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      value_valid_q |-> value_result_q.credits >= 2'(beat_push_d[0]) + 2'(beat_push_d[1]))
  else $error("iol_post: result completes more beats than its credits");

  credits_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credits_held_q == credits_in_stages + beats_held_q)
  else
    $error(
        "iol_post: %0d credits held, %0d in stages, %0d beats",
        credits_held_q,
        credits_in_stages,
        beats_held_q
    );

  beats_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_held_q == 32'(u_fifo.level) + 32'(out_valid_q))
  else $error("iol_post: %0d beats held, FIFO and output register disagree", beats_held_q);

  credits_within_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_held_q <= OutFifoDepth)
  else $error("iol_post: %0d credits held, more than the FIFO depth", credits_held_q);

  // Cover points
  c_fifo_two_beats :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_push == 2'b11);

  c_bypass_and_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni) out_bypass && fifo_push[0]);

  c_all_credits_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      32'(u_fifo.level) + 32'(out_valid_q) == OutFifoDepth);

  c_multi_pass_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fold_result && fold_i.tag.pass_log2 != '0 && m_llr_tvalid_o && !m_llr_tready_i);
`endif

endmodule
