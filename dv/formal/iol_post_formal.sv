// Post unit formal harness

module iol_post_formal
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter int unsigned BeatAgeMax = PostLatency
) (
    input logic clk_i,
    input logic rst_ni,

    // Results as the fold delivers them
    input logic                         result_valid_i,
    input logic [                  5:0] result_llrs_i,
    input logic                         result_last_i,
    input logic [ProfileIndexWidth-1:0] result_user_i,

    // Output stream ready
    input logic m_llr_tready_i,

    // Free choice of the beat to follow
    input logic watch_i,
    input logic watch_second_i
);

  localparam int unsigned DataWidth = SlotLlrs * Cfg.LlrWidth;
  localparam int unsigned KeepWidth = DataWidth / 8;
  localparam int unsigned BeatIndexWidth = 7;
  localparam int unsigned AgeWidth = 5;
  localparam int unsigned CreditSumWidth = CreditWidth + 1;

  typedef logic [BeatIndexWidth-1:0] beat_index_t;

  iol_fold_t fold;
  logic m_llr_tvalid;
  logic [DataWidth-1:0] m_llr_tdata;
  logic [KeepWidth-1:0] m_llr_tkeep;
  logic m_llr_tlast;
  logic [ProfileIndexWidth-1:0] m_llr_tuser;
  logic [1:0] credit_return;
  iol_stat_t stat;

  logic frame_open_q;
  logic [ProfileIndexWidth-1:0] frame_user_q;
  logic [SeqWidth-1:0] results_q;

  // Present results with their order tag and no data
  always_comb begin
    fold = '0;
    fold.tag.valid = result_valid_i;
    fold.tag.pass_final = 1'b1;
    fold.tag.first = !frame_open_q;
    fold.tag.last = result_last_i;
    fold.tag.llr_count = result_llrs_i;
    fold.tag.credits = result_last_i ? 2'd2 : 2'd1;
    fold.tag.seq = results_q;
    fold.tag.frame.profile_index = result_user_i;
  end

  iol_post #(
      .Cfg   (Cfg),
      .fold_t(iol_fold_t)
  ) u_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fold_i         (fold),
      .m_llr_tvalid_o (m_llr_tvalid),
      .m_llr_tready_i (m_llr_tready_i),
      .m_llr_tdata_o  (m_llr_tdata),
      .m_llr_tkeep_o  (m_llr_tkeep),
      .m_llr_tlast_o  (m_llr_tlast),
      .m_llr_tuser_o  (m_llr_tuser),
      .credit_return_o(credit_return),
      .stat_o         (stat)
  );

  // Reset once at the start
  iol_formal_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Track frames and the credits that the results hold
  logic [CreditSumWidth-1:0] credits_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      frame_user_q <= '0;
      results_q <= '0;
      credits_held_q <= '0;
    end else begin
      if (result_valid_i) begin
        frame_open_q <= !result_last_i;
        frame_user_q <= result_user_i;
        results_q <= results_q + 1'b1;
      end
      credits_held_q <= credits_held_q + (result_valid_i ? CreditSumWidth'(fold.tag.credits) : '0) -
          CreditSumWidth'(credit_return);
    end
  end

  // Deliver results as the scheduler and fold guarantee
  always_comb begin
    if (rst_ni) begin
      assume (!result_valid_i || (result_llrs_i != '0 && 32'(result_llrs_i) <= SlotLlrs));
      assume (!result_valid_i || !frame_open_q || result_user_i == frame_user_q);
      assume (!result_valid_i || 32'(credits_held_q) + 32'(fold.tag.credits) <= OutFifoDepth);
    end
  end

  // Account for every credit inside the unit
  logic [CreditSumWidth-1:0] credits_in_stages;
  logic [CreditSumWidth-1:0] beats_held;

  assign credits_in_stages =
      (u_post.llr_valid_q ? CreditSumWidth'(u_post.llr_result_q.credits) : '0) +
      (u_post.value_valid_q ? CreditSumWidth'(u_post.value_result_q.credits) : '0) +
      (u_post.round_valid_q ? CreditSumWidth'(u_post.round_return_q) +
      CreditSumWidth'(u_post.round_push_q[0]) + CreditSumWidth'(u_post.round_push_q[1]) : '0) +
      CreditSumWidth'(u_post.pack_return_q) + CreditSumWidth'(u_post.pack_push_q[0]) +
      CreditSumWidth'(u_post.pack_push_q[1]);

  assign beats_held = CreditSumWidth'(u_post.u_fifo.level) + CreditSumWidth'(u_post.out_valid_q);

  always_comb begin
    if (rst_ni) begin
      post_credit_balance : assert (credits_held_q == credits_in_stages + beats_held);
      post_fifo_no_overflow :
      assert (32'(u_post.u_fifo.level) + 32'(u_post.fifo_push[0]) +
          32'(u_post.fifo_push[1]) - 32'(u_post.fifo_pop) <= OutFifoDepth);
      post_fifo_no_underflow : assert (!u_post.fifo_pop || u_post.fifo_valid);
      post_order_flag_clear : assert (!stat.order_error);
    end
  end

  // Pack a reference copy of the beats
  typedef struct packed {
    logic [5:0]                   count;
    logic                         last;
    logic [ProfileIndexWidth-1:0] user;
  } header_t;

  typedef struct packed {
    logic [1:0] beats;
    header_t [1:0] header;
    logic [4:0] fill;
  } pack_t;

  function automatic pack_t pack_step(logic [4:0] fill, logic [5:0] llrs, logic last,
                                      logic [ProfileIndexWidth-1:0] user);
    pack_t result;
    logic [5:0] total;
    logic full;
    logic [5:0] rest;
    logic tail;
    total = 6'(fill) + llrs;
    full = total[5];
    rest = {1'b0, total[4:0]};
    tail = last && (rest != '0);
    result.beats = 2'(full) + 2'(tail);
    result.header[0] = '{
        count: full ? 6'(SlotLlrs) : rest,
        last: last && !(full && tail),
        user: user
    };
    result.header[1] = '{count: rest, last: 1'b1, user: user};
    result.fill = last ? '0 : total[4:0];
    return result;
  endfunction

  pack_t model_step;
  logic [4:0] fill_q;
  beat_index_t beats_model_q;

  assign model_step = pack_step(fill_q, result_llrs_i, result_last_i, result_user_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      beats_model_q <= '0;
    end else if (result_valid_i) begin
      fill_q <= model_step.fill;
      beats_model_q <= beats_model_q + BeatIndexWidth'(model_step.beats);
    end
  end

  // Follow one freely chosen beat to the output
  logic watch_take;
  logic watch_pick_second;
  logic watch_armed_q;
  beat_index_t watch_index_q;
  header_t watch_header_q;
  logic [AgeWidth-1:0] watch_age_q;
  beat_index_t beats_pushed_q;
  beat_index_t beats_out_q;
  logic out_handshake;
  logic watch_out;
  logic [KeepWidth-1:0] watch_keep;
  logic ready_low_seen_q;

  assign watch_take = !watch_armed_q && watch_i && result_valid_i && (model_step.beats != '0);
  assign watch_pick_second = watch_second_i && (model_step.beats == 2'd2);
  assign out_handshake = m_llr_tvalid && m_llr_tready_i;
  assign watch_out = watch_armed_q && out_handshake && (beats_out_q == watch_index_q);

  // Map an LLR count to its byte enables
  function automatic logic [KeepWidth-1:0] keep_of(logic [5:0] count);
    logic [KeepWidth-1:0] keep;
    for (int unsigned b = 0; b < KeepWidth; b++) begin
      keep[b] = (8 * b < 32'(count) * Cfg.LlrWidth);
    end
    return keep;
  endfunction

  assign watch_keep = keep_of(watch_header_q.count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_index_q <= '0;
      watch_header_q <= '0;
      watch_age_q <= '0;
      beats_pushed_q <= '0;
      beats_out_q <= '0;
      ready_low_seen_q <= 1'b0;
    end else begin
      beats_pushed_q <= beats_pushed_q + BeatIndexWidth'(u_post.pack_push_q[0]) +
          BeatIndexWidth'(u_post.pack_push_q[1]);
      if (out_handshake) begin
        beats_out_q <= beats_out_q + 1'b1;
      end
      if (!m_llr_tready_i) begin
        ready_low_seen_q <= 1'b1;
      end
      if (watch_armed_q && watch_age_q != '1) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
      if (watch_out) begin
        watch_armed_q <= 1'b0;
      end
      if (watch_take) begin
        watch_armed_q <= 1'b1;
        watch_index_q <= beats_model_q + BeatIndexWidth'(watch_pick_second);
        watch_header_q <= model_step.header[watch_pick_second];
        watch_age_q <= '0;
      end
    end
  end

  // Check the output beats against the reference
  beat_index_t beats_pending;
  logic out_held_q;
  logic [KeepWidth+ProfileIndexWidth:0] out_payload_q;

  assign beats_pending = beats_model_q - beats_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_held_q <= 1'b0;
      out_payload_q <= '0;
    end else begin
      out_held_q <= m_llr_tvalid && !m_llr_tready_i;
      out_payload_q <= {m_llr_tkeep, m_llr_tlast, m_llr_tuser};
    end
  end

  always_comb begin
    if (rst_ni) begin
      post_beats_within_credits : assert (32'(beats_pending) <= OutFifoDepth);
      post_beat_not_invented : assert (!out_handshake || beats_pending != '0);
      post_beat_matches :
      assert (!watch_out || (m_llr_tkeep == watch_keep &&
          m_llr_tlast == watch_header_q.last && m_llr_tuser == watch_header_q.user));
      post_output_held :
      assert (!out_held_q || (m_llr_tvalid &&
          {m_llr_tkeep, m_llr_tlast, m_llr_tuser} == out_payload_q));
      post_beat_out_in_time :
      assert (ready_low_seen_q || !watch_armed_q || 32'(watch_age_q) < BeatAgeMax);
    end
  end

  // Locate every beat between the reference and the output
  pack_t llr_step;
  logic [1:0] value_beats;
  logic [1:0] round_beats;
  logic [1:0] pack_beats;
  beat_index_t beats_in_stages;
  beat_index_t watch_ahead;
  beat_index_t watch_queued;
  logic watch_in_queue;
  header_t watch_found;
  logic [AgeWidth-1:0] watch_age_expected;
  logic [BeatIndexWidth-1:0] queue_index;
  header_t [1:0] fifo_header;
  header_t out_header;

  assign llr_step = pack_step(
      u_post.fill_q,
      u_post.llr_result_q.llr_count,
      u_post.llr_result_q.last,
      u_post.llr_result_q.profile_index
  );
  assign value_beats = u_post.value_valid_q ?
      2'(u_post.beat_push_d[0]) + 2'(u_post.beat_push_d[1]) : '0;
  assign round_beats = u_post.round_valid_q ?
      2'(u_post.round_push_q[0]) + 2'(u_post.round_push_q[1]) : '0;
  assign pack_beats = 2'(u_post.pack_push_q[0]) + 2'(u_post.pack_push_q[1]);
  assign beats_in_stages = BeatIndexWidth'(u_post.llr_valid_q ? llr_step.beats : '0) +
      BeatIndexWidth'(value_beats) + BeatIndexWidth'(round_beats) + BeatIndexWidth'(pack_beats);

  assign out_header = '{
          count: u_post.out_count_q,
          last: u_post.out_last_q,
          user: u_post.out_user_q
      };
  assign watch_ahead = watch_index_q - beats_pushed_q;
  assign watch_queued = watch_index_q - beats_out_q;
  assign watch_in_queue = watch_queued < beats_pushed_q - beats_out_q;
  assign queue_index = BeatIndexWidth'(u_post.u_fifo.read_pointer_q) + watch_queued -
      BeatIndexWidth'(u_post.out_valid_q);
  assign fifo_header[0] = u_post.u_fifo.g_bank[0].g_chunk[0].u_array.entry_q[queue_index[4:1]][9:0];
  assign fifo_header[1] = u_post.u_fifo.g_bank[1].g_chunk[0].u_array.entry_q[queue_index[4:1]][9:0];

  always_comb begin
    beat_index_t ahead;
    ahead = watch_ahead;
    watch_found = '0;
    watch_age_expected = '0;
    if (watch_in_queue) begin
      watch_found = (u_post.out_valid_q && watch_queued == '0) ? out_header :
          fifo_header[queue_index[0]];
    end else if (ahead < BeatIndexWidth'(pack_beats)) begin
      watch_found = u_post.pack_beat_q[ahead[0]].header;
      watch_age_expected = 3;
    end else begin
      ahead -= BeatIndexWidth'(pack_beats);
      if (ahead < BeatIndexWidth'(round_beats)) begin
        watch_found = u_post.round_header_q[ahead[0]];
        watch_age_expected = 2;
      end else begin
        ahead -= BeatIndexWidth'(round_beats);
        if (ahead < BeatIndexWidth'(value_beats)) begin
          watch_found = u_post.beat_header_d[ahead[0]];
          watch_age_expected = 1;
        end else begin
          ahead -= BeatIndexWidth'(value_beats);
          watch_found = llr_step.header[ahead[0]];
        end
      end
    end
  end

  // Keep the reference and the packer in step, and find the followed beat
  // where the counts place it
  always_comb begin
    if (rst_ni) begin
      post_fill_agrees : assert (fill_q == (u_post.llr_valid_q ? llr_step.fill : u_post.fill_q));
      post_beats_in_stages : assert (beats_model_q - beats_pushed_q == beats_in_stages);
      post_beats_queued :
      assert (beats_pushed_q - beats_out_q ==
          BeatIndexWidth'(u_post.u_fifo.level) + BeatIndexWidth'(u_post.out_valid_q));
      post_out_keep :
      assert (!u_post.out_valid_q || u_post.out_keep_q == keep_of(u_post.out_count_q));
      post_watch_pending : assert (!watch_armed_q || watch_queued < beats_pending);
      post_watch_located : assert (!watch_armed_q || watch_found == watch_header_q);
      post_queue_short : assert (ready_low_seen_q || 32'(u_post.u_fifo.level) <= 1);
      post_watch_age_staged :
      assert (!watch_armed_q || watch_in_queue || watch_age_q == watch_age_expected);
      post_watch_age_queued :
      assert (ready_low_seen_q || !watch_armed_q || !watch_in_queue ||
          32'(watch_age_q) + 32'(watch_queued) < BeatAgeMax);
    end
  end

  // Return every credit of a result within PostLatency cycles
  logic [PostLatency-1:0][1:0] recent_credits_q;
  logic [CreditSumWidth-1:0] recent_credits;

  iol_credit_window #(
      .Depth(PostLatency)
  ) u_credit_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .credits_i   (result_valid_i ? fold.tag.credits : 2'd0),
      .credits_o   (recent_credits_q),
      .credit_sum_o(recent_credits)
  );

  always_comb begin
    if (rst_ni) begin
      post_credits_back_in_time : assert (ready_low_seen_q || credits_held_q <= recent_credits);
    end
  end

  // Reach two beats in one cycle, a full queue and a held partial last beat
  always_comb begin
    if (rst_ni) begin
      cover (u_post.pack_push_q == 2'b11 && u_post.fifo_valid);
      cover (32'(u_post.u_fifo.level) == OutFifoDepth - 1 && u_post.out_valid_q);
      cover (out_held_q && m_llr_tlast && !m_llr_tkeep[KeepWidth-1]);
      cover (watch_out && watch_age_q == AgeWidth'(BeatAgeMax - 1) && !ready_low_seen_q);
    end
  end

endmodule
