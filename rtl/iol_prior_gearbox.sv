// Prior byte gearbox

module iol_prior_gearbox
  import iol_pkg::*;
#(
    localparam int unsigned NeedWidth = $clog2(SlotLlrs + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Prior stream
    input  logic                        s_prior_tvalid_i,
    output logic                        s_prior_tready_o,
    input  logic [PriorBeatBytes*8-1:0] s_prior_tdata_i,
    input  logic [  PriorBeatBytes-1:0] s_prior_tkeep_i,
    input  logic                        s_prior_tlast_i,

    // Priors of the group on offer, ready_o does not depend on take_i
    input  logic [NeedWidth-1:0]                 need_i,
    output logic                                 ready_o,
    output logic [ SlotLlrs-1:0][PriorWidth-1:0] prior_o,
    input  logic                                 take_i,
    input  logic                                 frame_end_i,

    // Prior frame errors
    output logic short_o,
    output logic long_o
);

  localparam int unsigned RingBytes = 64;
  localparam int unsigned RingIndexWidth = $clog2(RingBytes);
  localparam int unsigned BeatIndexWidth = $clog2(PriorBeatBytes);
  localparam int unsigned BeatCountWidth = BeatIndexWidth + 1;
  localparam int unsigned SumWidth = RingIndexWidth + 1;
  localparam logic [PriorWidth-1:0] CodeMin = {1'b1, {(PriorWidth - 1) {1'b0}}};
  localparam logic [PriorWidth-1:0] CodeMinMapped = CodeMin + 1'b1;

  typedef struct packed {
    logic [PriorBeatBytes-1:0][PriorWidth-1:0] data;
    logic [BeatCountWidth-1:0]                 count;
    logic                                      last;
  } beat_t;

  typedef logic [RingBytes-1:0][PriorWidth-1:0] ring_t;

  typedef enum logic [1:0] {
    GearRun,
    GearResolve,
    GearDiscard
  } gear_state_e;

  beat_t in_beat;
  logic in_keep;

  logic head_valid;
  beat_t head;
  logic next_valid;
  // Only the count of the entry behind the head is read
  // verilator lint_off UNUSEDSIGNAL
  beat_t next;
  // verilator lint_on UNUSEDSIGNAL
  logic pop;
  logic pop_next;
  logic end_on_next;

  gear_state_e state_q;
  gear_state_e state_d;
  ring_t ring_q;
  logic [RingBytes-1:0] ring_write;
  ring_t ring_data;
  logic [RingIndexWidth-1:0] write_index_q;
  logic [RingIndexWidth-1:0] write_index_d;
  logic [RingIndexWidth-1:0] read_index_q;
  logic [RingIndexWidth-1:0] read_index_d;
  logic [RingIndexWidth-1:0] level_q;
  logic [RingIndexWidth-1:0] level_d;
  logic tlast_seen_q;
  logic tlast_seen_d;
  logic short_seen_q;
  logic short_seen_d;

  logic head_same;
  logic [BeatCountWidth-1:0] same_count;
  logic [SumWidth-1:0] avail;
  logic tlast_visible;
  logic [NeedWidth-1:0] consumed;
  logic short_need;
  logic short_take;
  logic [SumWidth-1:0] remain_taken;
  logic [SumWidth-1:0] remain;
  logic write;
  logic long_event;
  logic running;
  logic step;
  logic frame_end;
  logic flush;
  logic step_pop;
  logic [PriorBeatBytes-1:0][PriorWidth-1:0] view;
  ring_t [RingIndexWidth:0] ring_stage;
  logic [PriorBeatBytes-1:0][PriorWidth-1:0] head_shifted;
  ring_t [RingIndexWidth:0] write_stage;
  logic [RingIndexWidth:0][RingBytes-1:0] mask_stage;

  // Count the leading valid bytes and map -128 to -127
  always_comb begin
    in_beat.count = BeatCountWidth'(PriorBeatBytes);
    for (int unsigned byte_index = PriorBeatBytes; byte_index > 0; byte_index--) begin
      if (!s_prior_tkeep_i[byte_index-1]) begin
        in_beat.count = BeatCountWidth'(byte_index - 1);
      end
    end
    for (int unsigned byte_index = 0; byte_index < PriorBeatBytes; byte_index++) begin
      in_beat.data[byte_index] = s_prior_tdata_i[byte_index*PriorWidth+:PriorWidth];
      if (in_beat.data[byte_index] == CodeMin) begin
        in_beat.data[byte_index] = CodeMinMapped;
      end
    end
    in_beat.last = s_prior_tlast_i;
  end

  // Drop beats with no byte and no tlast
  assign in_keep = (in_beat.count != '0) || in_beat.last;

  iol_skid #(
      .data_t(beat_t)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (s_prior_tvalid_i && in_keep),
      .ready_o     (s_prior_tready_o),
      .data_i      (in_beat),
      .head_valid_o(head_valid),
      .head_o      (head),
      .next_valid_o(next_valid),
      .next_o      (next),
      .pop_i       (pop),
      .pop_next_i  (pop_next)
  );

  // Count the bytes on offer for the current prior frame
  assign head_same = head_valid && running && !tlast_seen_q;
  assign same_count = head_same ? head.count : '0;
  assign avail = SumWidth'(level_q) + SumWidth'(same_count);
  assign tlast_visible = tlast_seen_q || (head_same && head.last);
  assign ready_o = running && ((avail >= SumWidth'(need_i)) || tlast_visible);

  // Close a frame on an empty tlast beat queued behind the head
  assign end_on_next = head_same && !head.last && next_valid && (next.count == '0);

  // Size the remainder before the take is known, so take_i only selects
  assign short_need = (avail < SumWidth'(need_i));
  assign remain_taken = short_need ? '0 : avail - SumWidth'(need_i);
  assign consumed = take_i ? need_i : '0;
  assign short_take = take_i && short_need;
  assign remain = take_i ? remain_taken : avail;

  // Rotate the ring so the oldest held byte comes first
  assign ring_stage[0] = ring_q;

  for (genvar stage = 0; stage < RingIndexWidth; stage++) begin : g_read_rotate
    localparam int unsigned Step = 2 ** stage;
    assign ring_stage[stage+1] = read_index_q[stage] ?
        ring_t'({ring_stage[stage][Step-1:0], ring_stage[stage][RingBytes-1:Step]}) :
        ring_stage[stage];
  end

  // Line the head bytes up behind the held bytes
  assign head_shifted = head.data << {level_q[BeatIndexWidth-1:0], 3'b000};

  // Present ring bytes, then head bytes, then zeros
  always_comb begin
    for (int unsigned index = 0; index < PriorBeatBytes; index++) begin
      view[index] = (SumWidth'(index) < SumWidth'(level_q)) ? ring_stage[RingIndexWidth][index] :
          (SumWidth'(index) < avail) ? head_shifted[index] : '0;
      prior_o[index] = (NeedWidth'(index) < need_i) ? view[index] : '0;
    end
  end

  // Sort the cycle into a step inside the frame or its end
  assign running = (state_q == GearRun);
  assign step = running && !frame_end_i;
  assign frame_end = running && frame_end_i;
  assign flush = frame_end && !tlast_seen_q;

  // Pull the head beat into the ring only when the group on offer needs more than the ring
  // holds. The ring then holds less than a beat before each pull, so 64 entries suffice, and
  // the prior stream is taken no further ahead than the skid buffer's two beats.
  assign step_pop = step && head_same && (need_i > level_q);

  // Pop beats into the ring, with the frame's end, or while skipping a prior frame
  assign pop = step_pop || (flush && head_same) || (!running && head_valid);
  assign pop_next = flush && end_on_next;
  assign write = step_pop;
  assign long_event = (frame_end && (remain != '0)) ||
      ((state_q == GearResolve) && head_valid && (head.count != '0));

  // Update the level and the frame flags
  assign level_d = (frame_end || short_take) ? '0 :
      step_pop ? RingIndexWidth'(remain) : level_q - consumed;
  assign tlast_seen_d = !frame_end && (tlast_seen_q || (step_pop && head.last));
  assign short_seen_d = !frame_end && (short_seen_q || short_take);

  // After a frame without a visible tlast, skip through the prior frame's tlast
  always_comb begin
    case (state_q)
      GearRun: begin
        state_d = (flush && !tlast_visible && !end_on_next) ?
            ((remain != '0) ? GearDiscard : GearResolve) : GearRun;
      end
      GearResolve: begin
        state_d = !head_valid ? GearResolve :
            ((head.count != '0) && !head.last) ? GearDiscard : GearRun;
      end
      GearDiscard: begin
        state_d = (head_valid && head.last) ? GearRun : GearDiscard;
      end
      default: begin
        state_d = GearRun;
      end
    endcase
  end

  // Advance the ring pointers
  assign write_index_d = write ? write_index_q + head.count : write_index_q;
  assign read_index_d  = write_index_d - level_d;

  // Update the control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= GearRun;
      write_index_q <= '0;
      read_index_q <= '0;
      level_q <= '0;
      tlast_seen_q <= 1'b0;
      short_seen_q <= 1'b0;
    end else begin
      state_q <= state_d;
      write_index_q <= write_index_d;
      read_index_q <= read_index_d;
      level_q <= level_d;
      tlast_seen_q <= tlast_seen_d;
      short_seen_q <= short_seen_d;
    end
  end

  // Rotate the head beat and its byte mask to the write position
  always_comb begin
    write_stage[0] = '0;
    write_stage[0][PriorBeatBytes-1:0] = head.data;
    for (int unsigned index = 0; index < RingBytes; index++) begin
      mask_stage[0][index] = write && (BeatCountWidth'(index) < head.count) &&
          (index < PriorBeatBytes);
    end
  end

  for (genvar stage = 0; stage < RingIndexWidth; stage++) begin : g_write_rotate
    localparam int unsigned Step = 2 ** stage;
    localparam int unsigned Keep = RingBytes - Step;
    assign write_stage[stage+1] = write_index_q[stage] ?
        ring_t'({write_stage[stage][Keep-1:0], write_stage[stage][RingBytes-1:Keep]}) :
        write_stage[stage];
    assign mask_stage[stage+1] = write_index_q[stage] ?
        {mask_stage[stage][Keep-1:0], mask_stage[stage][RingBytes-1:Keep]} : mask_stage[stage];
  end

  assign ring_write = mask_stage[RingIndexWidth];
  assign ring_data  = write_stage[RingIndexWidth];

  // Write the ring
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < RingBytes; index++) begin
      if (ring_write[index]) begin
        ring_q[index] <= ring_data[index];
      end
    end
  end

  assign short_o = short_take && !short_seen_q;
  assign long_o  = long_event;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [PriorBeatBytes*9:0] prior_offer;
  logic prior_held;

  assign prior_offer = {s_prior_tdata_i, s_prior_tkeep_i, s_prior_tlast_i};
  assign prior_held  = s_prior_tvalid_i && !s_prior_tready_o;

  // Hold the prior beat until accepted
  assert property (prior_held |=> s_prior_tvalid_i && $stable(prior_offer))
  else $error("iol_prior_gearbox: prior beat changed while waiting");

  // Take priors only when offered
  assert property (take_i || frame_end_i |-> ready_o)
  else $error("iol_prior_gearbox: priors taken while not ready");

  // Never take more than the ring holds
  assert property (take_i && !frame_end_i && !short_take && !pop |-> consumed <= level_q)
  else $error("iol_prior_gearbox: ring underflow");

  // Keep pointers and level consistent
  assert property (read_index_q == write_index_q - level_q)
  else $error("iol_prior_gearbox: ring pointers disagree with the level");

  // Hold nothing while skipping a prior frame
  assert property (state_q != GearRun |-> level_q == '0 && !tlast_seen_q)
  else $error("iol_prior_gearbox: bytes held while skipping a prior frame");

  // Pull a beat only into a ring that holds less than one
  assert property (step_pop |-> level_q < RingIndexWidth'(PriorBeatBytes))
  else $error("iol_prior_gearbox: beat pulled into a ring holding a beat");

  // Leave the skipping states only on a popped beat
  assert property (state_q != GearRun && !pop |=> state_q == $past(state_q))
  else $error("iol_prior_gearbox: skipping state left without a beat");

  // Cover points
  c_prior_short :
  cover property (short_o);

  c_prior_long_in_frame :
  cover property (frame_end && remain != '0);

  c_prior_long_after_frame :
  cover property (state_q == GearResolve && head_valid && head.count != '0);

  c_prior_discard :
  cover property (state_q == GearDiscard && head_valid && !head.last);

  c_prior_empty_tlast_behind :
  cover property (flush && end_on_next);

  c_prior_empty_tlast_late :
  cover property (state_q == GearResolve && head_valid && head.count == '0 && head.last);
`endif

endmodule
