// Iola-SDM soft demapper

module iol_top
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg
) (
    input logic clk,
    input logic rst_ni,

    // Symbols in
    input  logic                             s_axis_sym_tvalid,
    output logic                             s_axis_sym_tready,
    input  logic [  Cfg.Lanes*LaneWidth-1:0] s_axis_sym_tdata,
    input  logic [Cfg.Lanes*LaneWidth/8-1:0] s_axis_sym_tkeep,
    input  logic                             s_axis_sym_tlast,
    input  logic [    ProfileIndexWidth-1:0] s_axis_sym_tuser,

    // Priors in
    input  logic                        s_axis_prior_tvalid,
    output logic                        s_axis_prior_tready,
    input  logic [PriorBeatBytes*8-1:0] s_axis_prior_tdata,
    input  logic [  PriorBeatBytes-1:0] s_axis_prior_tkeep,
    input  logic                        s_axis_prior_tlast,

    // LLRs out
    output logic                               m_axis_llr_tvalid,
    input  logic                               m_axis_llr_tready,
    output logic [  SlotLlrs*Cfg.LlrWidth-1:0] m_axis_llr_tdata,
    output logic [SlotLlrs*Cfg.LlrWidth/8-1:0] m_axis_llr_tkeep,
    output logic                               m_axis_llr_tlast,
    output logic [      ProfileIndexWidth-1:0] m_axis_llr_tuser,

    // APB4
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pslverr,

    // Interrupt
    output logic irq
);

  localparam int unsigned Slices = slice_count(Cfg);
  localparam int unsigned Points = point_count(Cfg);
  localparam int unsigned LeafSelects = leaf_select_copies(Cfg);

  typedef iol_group_t group_t;
  typedef iol_tag_t tag_t;
  typedef iol_slot_t slot_t;
  typedef iol_fold_t fold_t;
  typedef iol_point_t point_t;

  logic rst_sync_n;

  iol_profile_t [NumProfiles-1:0] profiles;
  logic bank_active;
  logic swap_pending;
  logic swap_match;
  logic [ProfileIndexWidth-1:0] swap_profile;
  logic swap_apply;
  logic frame_bind;
  logic frame_bind_bank;
  logic frame_drop;
  logic frame_drop_bank;
  iol_event_t ingress_event;

  logic group_valid;
  logic group_ready;
  group_t group;

  slot_t slot;
  tag_t metric_tag;
  logic leaf_table_lead;
  logic [LeafSelects-1:0] leaf_table_q;
  point_t [Points-1:0] table_entry;
  logic [Slices-1:0][MetricWidth-1:0] slice_metric;
  logic [Points-1:0][MetricWidth-1:0] point_metric;

  fold_t fold;
  logic [1:0] credit_return;
  iol_stat_t post_stat;

  // Reset release
  iol_reset_sync u_reset_sync (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  iol_regs #(
      .Cfg    (Cfg),
      .tag_t  (tag_t),
      .point_t(point_t)
  ) u_regs (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .profiles_o       (profiles),
      .bank_active_o    (bank_active),
      .swap_pending_o   (swap_pending),
      .swap_match_o     (swap_match),
      .swap_profile_o   (swap_profile),
      .swap_apply_i     (swap_apply),
      .frame_bind_i     (frame_bind),
      .frame_bind_bank_i(frame_bind_bank),
      .frame_drop_i     (frame_drop),
      .frame_drop_bank_i(frame_drop_bank),
      .table_tag_i      (slot.tag),
      .table_entry_o    (table_entry),
      .event_i          (ingress_event),
      .stat_i           (post_stat),
      .irq_o            (irq)
  );

  iol_ingress #(
      .Cfg    (Cfg),
      .group_t(group_t)
  ) u_ingress (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
      .s_sym_tvalid_i   (s_axis_sym_tvalid),
      .s_sym_tready_o   (s_axis_sym_tready),
      .s_sym_tdata_i    (s_axis_sym_tdata),
      .s_sym_tkeep_i    (s_axis_sym_tkeep),
      .s_sym_tlast_i    (s_axis_sym_tlast),
      .s_sym_tuser_i    (s_axis_sym_tuser),
      .s_prior_tvalid_i (s_axis_prior_tvalid),
      .s_prior_tready_o (s_axis_prior_tready),
      .s_prior_tdata_i  (s_axis_prior_tdata),
      .s_prior_tkeep_i  (s_axis_prior_tkeep),
      .s_prior_tlast_i  (s_axis_prior_tlast),
      .profiles_i       (profiles),
      .bank_active_i    (bank_active),
      .swap_pending_i   (swap_pending),
      .swap_match_i     (swap_match),
      .swap_profile_i   (swap_profile),
      .swap_apply_o     (swap_apply),
      .frame_bind_o     (frame_bind),
      .frame_bind_bank_o(frame_bind_bank),
      .frame_drop_o     (frame_drop),
      .frame_drop_bank_o(frame_drop_bank),
      .group_valid_o    (group_valid),
      .group_ready_i    (group_ready),
      .group_o          (group),
      .event_o          (ingress_event)
  );

  iol_sched #(
      .Cfg    (Cfg),
      .group_t(group_t),
      .slot_t (slot_t)
  ) u_sched (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .group_valid_i  (group_valid),
      .group_ready_o  (group_ready),
      .group_i        (group),
      .slot_o         (slot),
      .credit_return_i(credit_return)
  );

  iol_axis #(
      .Cfg   (Cfg),
      .slot_t(slot_t)
  ) u_axis (
      .clk_i   (clk),
      .rst_ni  (rst_sync_n),
      .slot_i  (slot),
      .metric_o(slice_metric)
  );

  iol_point #(
      .Cfg    (Cfg),
      .slot_t (slot_t),
      .point_t(point_t)
  ) u_point (
      .clk_i   (clk),
      .rst_ni  (rst_sync_n),
      .slot_i  (slot),
      .entry_i (table_entry),
      .metric_o(point_metric)
  );

  // Tag alongside the metric units
  iol_delay #(
      .data_t(tag_t),
      .Depth (MetricLatency)
  ) u_tag_delay (
      .clk_i (clk),
      .rst_ni(rst_sync_n),
      .data_i(slot.tag),
      .data_o(metric_tag)
  );

  // Table mode one cycle ahead of the metrics
  iol_delay #(
      .data_t(logic),
      .Depth (MetricLatency - 1)
  ) u_leaf_table_delay (
      .clk_i (clk),
      .rst_ni(rst_sync_n),
      .data_i(slot.tag.frame.profile.table_mode),
      .data_o(leaf_table_lead)
  );

  // Copy the leaf select per group of fold leaves
  // The select drives 29 bits of every leaf, so one register per group keeps
  // the fan-out local. Each copy is its own process with a keep attribute,
  // because synthesis merges identical registers otherwise.
  for (genvar copy = 0; copy < LeafSelects; copy++) begin : g_leaf_table
    (* keep *)
    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        leaf_table_q[copy] <= 1'b0;
      end else begin
        leaf_table_q[copy] <= leaf_table_lead;
      end
    end
  end

  iol_fold #(
      .Cfg   (Cfg),
      .tag_t (tag_t),
      .fold_t(fold_t)
  ) u_fold (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .tag_i         (metric_tag),
      .slice_metric_i(slice_metric),
      .point_metric_i(point_metric),
      .leaf_table_i  (leaf_table_q),
      .fold_o        (fold)
  );

  iol_post #(
      .Cfg   (Cfg),
      .fold_t(fold_t)
  ) u_post (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .fold_i         (fold),
      .m_llr_tvalid_o (m_axis_llr_tvalid),
      .m_llr_tready_i (m_axis_llr_tready),
      .m_llr_tdata_o  (m_axis_llr_tdata),
      .m_llr_tkeep_o  (m_axis_llr_tkeep),
      .m_llr_tlast_o  (m_axis_llr_tlast),
      .m_llr_tuser_o  (m_axis_llr_tuser),
      .credit_return_o(credit_return),
      .stat_o         (post_stat)
  );

`ifndef SYNTHESIS
  logic [31:0] credits_out_q;
  logic [SeqWidth-1:0] issue_seq_q;
  logic [SeqWidth-1:0] result_seq_q;
  logic slot_result;
  logic [31:0] slot_credits;

  assign slot_result  = slot.tag.valid && slot.tag.pass_final;
  assign slot_credits = (slot.tag.valid && slot.tag.pass == '0) ? 32'(slot.tag.credits) : 32'd0;

  // Track credits held outside the scheduler and the expected order tags
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      credits_out_q <= '0;
      issue_seq_q   <= '0;
      result_seq_q  <= '0;
    end else begin
      credits_out_q <= credits_out_q + slot_credits - 32'(credit_return);
      if (slot_result) issue_seq_q <= issue_seq_q + 1'b1;
      if (fold.tag.valid) result_seq_q <= result_seq_q + 1'b1;
    end
  end

  // Credit invariant, counting the slot in flight that took them this cycle
  credit_invariant :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      32'(u_sched.credit_q) + credits_out_q + slot_credits == OutFifoDepth)
  else
    $error(
        "iol_top: scheduler credits %0d plus %0d held elsewhere differ from %0d",
        u_sched.credit_q,
        credits_out_q,
        OutFifoDepth
    );

  // Order tags at issue and at the fold output
  issue_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      slot_result |-> slot.tag.seq == issue_seq_q)
  else $error("iol_top: slot issued with tag %0d, expected %0d", slot.tag.seq, issue_seq_q);

  result_order :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      fold.tag.valid |-> fold.tag.seq == result_seq_q)
  else $error("iol_top: result with tag %0d, expected %0d", fold.tag.seq, result_seq_q);

  // Output stream stable while stalled
  llr_stable :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
      && $stable(
      m_axis_llr_tdata
  ) && $stable(
      m_axis_llr_tkeep
  ) && $stable(
      m_axis_llr_tlast
  ) && $stable(
      m_axis_llr_tuser
  ));

  apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_sync_n) psel && penable && pslverr |-> pready);
`endif

endmodule
