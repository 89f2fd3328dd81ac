// Post unit checker

module iol_post_sva
  import iol_pkg::*;
  import iol_formal_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type fold_t = iol_fold_t,
    parameter int unsigned BeatAgeMax = PostLatency,
    localparam int unsigned KeepWidth = SlotLlrs * Cfg.LlrWidth / 8,
    localparam int unsigned LevelWidth = $clog2(OutFifoDepth) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports of the unit
    input fold_t                             fold_i,
    input logic                              m_llr_tvalid_i,
    input logic                              m_llr_tready_i,
    input logic      [        KeepWidth-1:0] m_llr_tkeep_i,
    input logic                              m_llr_tlast_i,
    input logic      [ProfileIndexWidth-1:0] m_llr_tuser_i,
    input logic      [                  1:0] credit_return_i,
    input iol_stat_t                         stat_i,

    // Stage registers
    input logic                  llr_valid_i,
    input logic [           5:0] llr_count_i,
    input logic                  llr_last_i,
    input logic [           1:0] llr_credits_i,
    input logic [           4:0] fill_i,
    input logic                  value_valid_i,
    input logic [           1:0] value_credits_i,
    input logic [           1:0] value_push_i,
    input logic                  round_valid_i,
    input logic [           1:0] round_return_i,
    input logic [           1:0] round_push_i,
    input logic [           1:0] pack_push_i,
    input logic [           1:0] pack_return_i,
    input logic [LevelWidth-1:0] fifo_level_i,
    input logic [           1:0] fifo_push_i,
    input logic                  fifo_pop_i,
    input logic                  fifo_valid_i,
    input logic                  out_valid_i
);

  localparam int unsigned CreditSumWidth = CreditWidth + 1;

  typedef struct packed {
    logic [5:0]                   count;
    logic                         last;
    logic [ProfileIndexWidth-1:0] user;
  } header_t;

  typedef struct packed {
    logic [1:0]    beats;
    header_t [1:0] header;
    logic [4:0]    fill;
  } pack_t;

  typedef struct {
    header_t     header;
    int unsigned formed;
  } beat_t;

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Pack LLRs into beats of 32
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

  function automatic logic [KeepWidth-1:0] keep_of(logic [5:0] count);
    logic [KeepWidth-1:0] keep;
    for (int unsigned b = 0; b < KeepWidth; b++) keep[b] = (8 * b < 32'(count) * Cfg.LlrWidth);
    return keep;
  endfunction

  logic fold_result;
  logic out_handshake;
  pack_t model_step;
  pack_t llr_step;
  logic [4:0] fill_q;
  logic [CreditSumWidth-1:0] credits_held_q;
  logic [CreditSumWidth-1:0] credits_in_stages;
  logic [CreditSumWidth-1:0] beats_held;
  int unsigned cycle_q;
  logic ready_low_seen_q;
  beat_t beats_q[$];
  beat_t beat_front;
  int unsigned beats_pending;
  int unsigned beats_in_stages;
  int unsigned beats_queued_q;

  assign fold_result = fold_i.tag.valid && fold_i.tag.pass_final;
  assign out_handshake = m_llr_tvalid_i && m_llr_tready_i;
  assign model_step = pack_step(
      fill_q, fold_i.tag.llr_count, fold_i.tag.last, fold_i.tag.frame.profile_index
  );
  assign llr_step = pack_step(fill_i, llr_count_i, llr_last_i, '0);

  // Keep a reference copy of the beats and the credits they hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      credits_held_q <= '0;
      cycle_q <= 0;
      ready_low_seen_q <= 1'b0;
      beats_queued_q <= 0;
      beats_q.delete();
    end else begin
      cycle_q <= cycle_q + 1;
      ready_low_seen_q <= ready_low_seen_q || !m_llr_tready_i;
      credits_held_q <= credits_held_q + (fold_result ? CreditSumWidth'(fold_i.tag.credits) : '0) -
          CreditSumWidth'(credit_return_i);
      beats_queued_q <= beats_queued_q + 32'(pack_push_i[0]) + 32'(pack_push_i[1]) -
          32'(out_handshake);
      if (out_handshake && beats_q.size() != 0) begin
        void'(beats_q.pop_front());
      end
      if (fold_result) begin
        fill_q <= model_step.fill;
        for (int unsigned b = 0; b < 32'(model_step.beats); b++) begin
          beats_q.push_back('{header: model_step.header[b], formed: cycle_q});
        end
      end
    end
  end

  always_comb begin
    beat_front = '{header: '0, formed: 0};
    if (beats_q.size() != 0) beat_front = beats_q[0];
    beats_pending = beats_q.size();
  end

  // Credits inside the unit
  assign credits_in_stages = (llr_valid_i ? CreditSumWidth'(llr_credits_i) : '0) +
      (value_valid_i ? CreditSumWidth'(value_credits_i) : '0) +
      (round_valid_i ? CreditSumWidth'(round_return_i) + CreditSumWidth'(round_push_i[0]) +
      CreditSumWidth'(round_push_i[1]) : '0) + CreditSumWidth'(pack_return_i) +
      CreditSumWidth'(pack_push_i[0]) + CreditSumWidth'(pack_push_i[1]);
  assign beats_held = CreditSumWidth'(fifo_level_i) + CreditSumWidth'(out_valid_i);

  assign beats_in_stages = (llr_valid_i ? 32'(llr_step.beats) : 0) +
      (value_valid_i ? 32'(value_push_i[0]) + 32'(value_push_i[1]) : 0) +
      (round_valid_i ? 32'(round_push_i[0]) + 32'(round_push_i[1]) : 0) +
      32'(pack_push_i[0]) + 32'(pack_push_i[1]);

  post_credit_balance :
  assert property (credits_held_q == credits_in_stages + beats_held);
  post_fifo_no_overflow :
  assert property (32'(fifo_level_i) + 32'(fifo_push_i[0]) + 32'(fifo_push_i[1]) - 32'(fifo_pop_i)
      <= OutFifoDepth);
  post_fifo_no_underflow :
  assert property (fifo_pop_i |-> fifo_valid_i);
  post_order_flag_clear :
  assert property (!stat_i.order_error);

  // Output beats against the reference
  post_beats_within_credits :
  assert property (beats_pending <= OutFifoDepth);
  post_beat_not_invented :
  assert property (out_handshake |-> beats_pending != 0);
  post_beat_matches :
  assert property (out_handshake |-> m_llr_tkeep_i == keep_of(
      beat_front.header.count
  ) && m_llr_tlast_i == beat_front.header.last && m_llr_tuser_i == beat_front.header.user);
  post_output_held :
  assert property (m_llr_tvalid_i && !m_llr_tready_i |=> m_llr_tvalid_i && $stable(
      {m_llr_tkeep_i, m_llr_tlast_i, m_llr_tuser_i}
  ));

  // Progress while the output has always been ready
  post_beat_out_in_time :
  assert property (out_handshake && !ready_low_seen_q |->
      cycle_q - beat_front.formed <= BeatAgeMax);
  post_queue_short :
  assert property (!ready_low_seen_q |-> fifo_level_i <= LevelWidth'(1));

  // Credits of the last PostLatency results
  logic [PostLatency-1:0][1:0] recent_credits_q;
  int unsigned recent_credits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_credits_q <= '0;
    end else begin
      recent_credits_q <= {recent_credits_q[PostLatency-2:0], fold_result ? fold_i.tag.credits : 2'd0};
    end
  end

  always_comb begin
    recent_credits = 0;
    for (int unsigned age = 0; age < PostLatency; age++) begin
      recent_credits += 32'(recent_credits_q[age]);
    end
  end

  post_credits_back_in_time :
  assert property (!ready_low_seen_q |-> 32'(credits_held_q) <= recent_credits);

  // Reference and packer agree
  post_fill_agrees :
  assert property (fill_q == (llr_valid_i ? llr_step.fill : fill_i));
  post_beats_in_stages :
  assert property (beats_pending == beats_in_stages + beats_queued_q);
  post_beats_queued :
  assert property (beats_queued_q == 32'(fifo_level_i) + 32'(out_valid_i));

endmodule
