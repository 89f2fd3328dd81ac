// APB registers, profiles and constellation table

module iol_regs
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type tag_t = iol_tag_t,
    parameter type point_t = iol_point_t,
    localparam int unsigned Points = point_count(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,

    // Profiles and bank control to the ingress
    output iol_profile_t [      NumProfiles-1:0] profiles_o,
    output logic                                 bank_active_o,
    output logic                                 swap_pending_o,
    output logic                                 swap_match_o,
    output logic         [ProfileIndexWidth-1:0] swap_profile_o,
    input  logic                                 swap_apply_i,
    input  logic                                 frame_bind_i,
    input  logic                                 frame_bind_bank_i,
    input  logic                                 frame_drop_i,
    input  logic                                 frame_drop_bank_i,

    // Table read port, entries one cycle after the issue slot
    input  tag_t                table_tag_i,
    output point_t [Points-1:0] table_entry_o,

    // Events and counter increments
    input iol_event_t event_i,
    input iol_stat_t  stat_i,

    // Interrupt
    output logic irq_o
);

  localparam int unsigned TableDepthLog2 = log2_u(Cfg.TableDepth);
  localparam int unsigned EntryWidth = TableDepthLog2;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned Counters = 3;
  localparam int unsigned BusyWidth = 5;
  localparam int unsigned TableWriteCycles = 5;

  // Address fields
  localparam int unsigned TableSelectBit = 12;
  localparam int unsigned TableBankBit = 11;
  localparam int unsigned TableEntryLsb = 3;
  localparam int unsigned TableEntryFieldWidth = 8;
  localparam int unsigned TableQuadratureBit = 2;
  localparam int unsigned ProfileWindowLsb = 5;
  localparam int unsigned ProfileIndexLsb = 2;

  // SWAP and BANK fields
  localparam int unsigned SwapFieldRequest = 0;
  localparam int unsigned SwapFieldMatch = 4;
  localparam int unsigned SwapFieldProfile = 8;
  localparam int unsigned BankFieldActive = 0;
  localparam int unsigned BankFieldPending = 1;
  localparam int unsigned BankFieldBusy = 2;
  localparam int unsigned BankFieldValid = 4;

  localparam int unsigned CountLlr = 0;
  localparam int unsigned CountSaturated = 1;
  localparam int unsigned CountFrame = 2;

  localparam logic [ApbDataWidth-1:0] ConfigValue = {
    12'd0,
    4'(Cfg.Profiles),
    4'(Cfg.LlrWidth),
    4'(TableDepthLog2),
    4'(Cfg.MaxQamLog2),
    1'b0,
    3'(Cfg.Lanes)
  };

  localparam iol_profile_t ProfileReset = '{
      table_mode: 1'b0,
      order_log2: 4'(Cfg.MaxQamLog2),
      iterative: 1'b0,
      extrinsic: 1'b0,
      max_log: 1'b0,
      shift_in: ShiftWidth'(0),
      shift_out: ShiftWidth'(-2)
  };

  typedef enum logic [3:0] {
    SelNone,
    SelId,
    SelConfig,
    SelSwap,
    SelBank,
    SelStatus,
    SelIrqEnable,
    SelCountLlr,
    SelCountSaturated,
    SelCountFrame,
    SelProfile,
    SelTable
  } select_e;

  // Profile word layout
  function automatic iol_profile_t profile_from_word(logic [ApbDataWidth-1:0] word);
    iol_profile_t profile;
    profile.order_log2 = word[ProfileFieldOrder+:4];
    profile.table_mode = word[ProfileFieldTable];
    profile.iterative = word[ProfileFieldIterative];
    profile.extrinsic = word[ProfileFieldExtrinsic];
    profile.max_log = word[ProfileFieldMaxLog];
    profile.shift_in = $signed(word[ProfileFieldShiftIn+:ShiftWidth]);
    profile.shift_out = $signed(word[ProfileFieldShiftOut+:ShiftWidth]);
    return profile;
  endfunction

  function automatic logic [ApbDataWidth-1:0] profile_to_word(iol_profile_t profile);
    logic [ApbDataWidth-1:0] word;
    word = '0;
    word[ProfileFieldOrder+:4] = profile.order_log2;
    word[ProfileFieldTable] = profile.table_mode;
    word[ProfileFieldIterative] = profile.iterative;
    word[ProfileFieldExtrinsic] = profile.extrinsic;
    word[ProfileFieldMaxLog] = profile.max_log;
    word[ProfileFieldShiftIn+:ShiftWidth] = $unsigned(profile.shift_in);
    word[ProfileFieldShiftOut+:ShiftWidth] = $unsigned(profile.shift_out);
    return word;
  endfunction

  function automatic logic shift_legal(logic signed [ShiftWidth-1:0] shift);
    return (shift >= ShiftWidth'(ShiftMin)) && (shift <= ShiftWidth'(ShiftMax));
  endfunction

  function automatic logic profile_legal(
      logic table_mode, logic [3:0] order_log2, logic signed [ShiftWidth-1:0] shift_in,
      logic signed [ShiftWidth-1:0] shift_out, logic table_valid);
    logic table_legal;
    logic square_legal;
    logic shifts_legal;
    table_legal  = (order_log2 != '0) && (32'(order_log2) <= TableDepthLog2) && table_valid;
    square_legal = !order_log2[0] && (order_log2 >= 4'd2) && (32'(order_log2) <= Cfg.MaxQamLog2);
    shifts_legal = shift_legal(shift_in) && shift_legal(shift_out);
    return (table_mode ? table_legal : square_legal) && shifts_legal;
  endfunction

  // Saturating counter step, a write restarting from this cycle's increment
  function automatic logic [CountWidth-1:0] count_next(
      logic [CountWidth-1:0] count, logic [CountWidth-1:0] increment, logic restart);
    logic [CountWidth:0] sum;
    sum = {1'b0, count} + {1'b0, increment};
    return restart ? increment : (sum[CountWidth] ? '1 : sum[CountWidth-1:0]);
  endfunction

  select_e select;
  select_e register_select;
  logic aligned;
  logic profile_hit;
  logic table_hit;
  logic setup;
  logic access;
  logic table_bank;
  logic [EntryWidth-1:0] table_entry;
  logic table_mapped;
  logic [ProfileIndexWidth-1:0] profile_index;
  iol_profile_t profile_written;
  logic read_only;
  logic refused;
  logic access_error;
  logic write_commit;
  logic [ApbDataWidth-1:0] read_data;

  logic table_write;
  logic table_wait;
  logic table_write_start;
  logic table_write_busy;
  logic table_write_done;
  logic signed [PointWidth-1:0] table_in_phase;
  logic signed [PointWidth-1:0] table_quadrature;

  iol_profile_t [NumProfiles-1:0] profiles_q;
  logic [StatusBits-1:0] status_q;
  logic [StatusBits-1:0] status_set;
  logic [StatusBits-1:0] status_clear;
  logic [StatusBits-1:0] irq_enable_q;
  logic [Counters-1:0][CountWidth-1:0] count_q;
  logic [Counters-1:0][CountWidth-1:0] count_increment;
  logic [Counters-1:0] count_restart;

  logic swap_requested_q;
  logic swap_match_q;
  logic [ProfileIndexWidth-1:0] swap_profile_q;
  logic swap_write;
  logic swap_request;
  logic active_q;
  logic table_valid_q;
  logic [1:0][BusyWidth-1:0] busy_count_q;
  logic [1:0] busy;
  logic [1:0] bind_count;
  logic [1:0] drop_count;
  logic [1:0] done_count;
  logic slot_done;
  logic bank_pending;

  logic unused_inputs;

  // Decode the address
  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign table_bank = paddr_i[TableBankBit];
  assign table_entry = paddr_i[TableEntryLsb+:EntryWidth];
  assign table_mapped = (32'(paddr_i[TableEntryLsb+:TableEntryFieldWidth]) >> EntryWidth) == 0;
  assign profile_index = paddr_i[ProfileIndexLsb+:ProfileIndexWidth];

  always_comb begin
    case (paddr_i)
      RegId: register_select = SelId;
      RegConfig: register_select = SelConfig;
      RegSwap: register_select = SelSwap;
      RegBank: register_select = SelBank;
      RegStatus: register_select = SelStatus;
      RegIrqEnable: register_select = SelIrqEnable;
      RegCountLlr: register_select = SelCountLlr;
      RegCountSat: register_select = SelCountSaturated;
      RegCountFrame: register_select = SelCountFrame;
      default: register_select = SelNone;
    endcase
  end

  assign aligned = paddr_i[1:0] == 2'b00;
  assign profile_hit = paddr_i[ApbAddrWidth-1:ProfileWindowLsb] ==
      RegProfileBase[ApbAddrWidth-1:ProfileWindowLsb];
  assign table_hit = paddr_i[TableSelectBit];
  assign select = !aligned ? SelNone :
      table_hit ? (table_mapped ? SelTable : SelNone) :
      profile_hit ? SelProfile : register_select;

  // Check the access
  assign profile_written = profile_from_word(pwdata_i);
  assign read_only = (select == SelId) || (select == SelConfig) || (select == SelBank);

  always_comb begin
    case (select)
      SelSwap: refused = pwdata_i[SwapFieldRequest] && bank_pending;
      SelProfile: begin
        refused = !profile_legal(
          profile_written.table_mode,
          profile_written.order_log2,
          profile_written.shift_in,
          profile_written.shift_out,
          table_valid_q
        );
      end
      SelTable: refused = (table_bank == active_q) || busy[table_bank] || bank_pending;
      SelNone, SelId, SelConfig, SelBank, SelStatus, SelIrqEnable, SelCountLlr,
          SelCountSaturated, SelCountFrame:
      refused = 1'b0;
      default: refused = 1'b0;
    endcase
  end

  assign access_error = (select == SelNone) ||
      (pwrite_i && ((pstrb_i != 4'b1111) || read_only || refused));

  // Hold table writes until the entry and its norm are stored
  assign table_write = access && pwrite_i && (select == SelTable);
  assign table_wait = table_write && (table_write_busy || !access_error);
  assign table_write_start = table_wait && !table_write_busy;

  // Keep pready low in reset, so no transfer completes while the block is held
  assign pready_o = rst_ni && (!table_wait || table_write_done);
  assign pslverr_o = access && access_error && !table_wait;
  assign write_commit = access && pwrite_i && !access_error && (select != SelTable);

  // Read back
  always_comb begin
    case (select)
      SelId: read_data = IolId;
      SelConfig: read_data = ConfigValue;
      // REQUEST reads as BANK.PENDING, so it stays set until the old bank is free
      SelSwap: begin
        read_data = '0;
        read_data[SwapFieldRequest] = bank_pending;
        read_data[SwapFieldMatch] = swap_match_q;
        read_data[SwapFieldProfile+:ProfileIndexWidth] = swap_profile_q;
      end
      SelBank: begin
        read_data = '0;
        read_data[BankFieldActive] = active_q;
        read_data[BankFieldPending] = bank_pending;
        read_data[BankFieldBusy+:2] = busy;
        read_data[BankFieldValid] = table_valid_q;
      end
      SelStatus: read_data = ApbDataWidth'(status_q);
      SelIrqEnable: read_data = ApbDataWidth'(irq_enable_q);
      SelCountLlr: read_data = count_q[CountLlr];
      SelCountSaturated: read_data = count_q[CountSaturated];
      SelCountFrame: read_data = count_q[CountFrame];
      SelProfile: read_data = profile_to_word(profiles_q[profile_index]);
      SelTable: begin
        read_data = $unsigned(
            ApbDataWidth'(paddr_i[TableQuadratureBit] ? table_quadrature : table_in_phase));
      end
      SelNone: read_data = '0;
      default: read_data = '0;
    endcase
  end

  assign prdata_o = (access && !pwrite_i && !access_error) ? read_data : '0;

  // Profiles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NumProfiles; n++) begin
        profiles_q[n] <= ProfileReset;
      end
    end else if (write_commit && (select == SelProfile)) begin
      profiles_q[profile_index] <= profile_written;
    end
  end

  assign profiles_o = profiles_q;

  // Sticky status, where a new event wins over a clear
  assign status_set[StatusEmptyFrame] = event_i.empty_frame;
  assign status_set[StatusPriorShort] = event_i.prior_short;
  assign status_set[StatusPriorLong] = event_i.prior_long;
  assign status_set[StatusLlrSaturated] = stat_i.llrs_saturated != '0;
  assign status_set[StatusOrderError] = stat_i.order_error;
  assign status_clear = (write_commit && (select == SelStatus)) ? pwdata_i[StatusBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (write_commit && (select == SelIrqEnable)) begin
      irq_enable_q <= pwdata_i[StatusBits-1:0];
    end
  end

  assign irq_o = |(status_q & irq_enable_q);

  // Counters
  assign count_increment[CountLlr] = CountWidth'(stat_i.llrs_out);
  assign count_increment[CountSaturated] = CountWidth'(stat_i.llrs_saturated);
  assign count_increment[CountFrame] = CountWidth'(stat_i.frame_out);
  assign count_restart[CountLlr] = write_commit && (select == SelCountLlr);
  assign count_restart[CountSaturated] = write_commit && (select == SelCountSaturated);
  assign count_restart[CountFrame] = write_commit && (select == SelCountFrame);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Counters; c++) begin
        count_q[c] <= count_next(count_q[c], count_increment[c], count_restart[c]);
      end
    end
  end

  // Swap request
  assign swap_write   = write_commit && (select == SelSwap);
  assign swap_request = swap_write && pwdata_i[SwapFieldRequest];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_requested_q <= 1'b0;
      swap_match_q <= 1'b0;
      swap_profile_q <= '0;
    end else begin
      swap_requested_q <= swap_request || (swap_requested_q && !swap_apply_i);
      if (swap_write) begin
        swap_match_q   <= pwdata_i[SwapFieldMatch];
        swap_profile_q <= pwdata_i[SwapFieldProfile+:ProfileIndexWidth];
      end
    end
  end

  assign swap_pending_o = swap_requested_q;
  assign swap_match_o   = swap_match_q;
  assign swap_profile_o = swap_profile_q;

  // Active bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      table_valid_q <= 1'b0;
    end else if (swap_apply_i) begin
      active_q <= !active_q;
      table_valid_q <= 1'b1;
    end
  end

  assign bank_active_o = active_q;

  // Count the frames bound to each bank
  assign bind_count = {frame_bind_i && frame_bind_bank_i, frame_bind_i && !frame_bind_bank_i};
  assign drop_count = {frame_drop_i && frame_drop_bank_i, frame_drop_i && !frame_drop_bank_i};
  assign slot_done = table_tag_i.valid && table_tag_i.last && table_tag_i.pass_final;
  assign done_count = {slot_done && table_tag_i.frame.bank, slot_done && !table_tag_i.frame.bank};

  for (genvar b = 0; b < 2; b++) begin : g_busy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_count_q[b] <= '0;
      end else begin
        busy_count_q[b] <= busy_count_q[b] + BusyWidth'(bind_count[b]) -
            BusyWidth'(drop_count[b]) - BusyWidth'(done_count[b]);
      end
    end

    assign busy[b] = busy_count_q[b] != '0;
  end

  // The old bank stays pending until its last frame has read it
  assign bank_pending = swap_requested_q || busy[!active_q];

  // Table storage and read port
  iol_table #(
      .Cfg    (Cfg),
      .tag_t  (tag_t),
      .point_t(point_t)
  ) u_table (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .access_capture_i   (setup),
      .access_bank_i      (table_bank),
      .access_entry_i     (table_entry),
      .access_in_phase_o  (table_in_phase),
      .access_quadrature_o(table_quadrature),
      .write_start_i      (table_write_start),
      .write_quadrature_i (paddr_i[TableQuadratureBit]),
      .write_data_i       ($signed(pwdata_i[PointWidth-1:0])),
      .write_busy_o       (table_write_busy),
      .write_done_o       (table_write_done),
      .tag_i              (table_tag_i),
      .entry_o            (table_entry_o)
  );

  assign unused_inputs = ^{pprot_i, pwdata_i, table_tag_i};

`ifndef SYNTHESIS
  logic [ApbAddrWidth+ApbDataWidth+4:0] request;
  logic waiting;
  logic [StatusBits-1:0] previous_set_q;
  logic [Counters-1:0][CountWidth-1:0] previous_count_q;

  assign request = {pwrite_i, paddr_i, pwdata_i, pstrb_i};
  assign waiting = access && !pready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_set_q   <= '0;
      previous_count_q <= '0;
    end else begin
      previous_set_q   <= status_set;
      previous_count_q <= count_q;
    end
  end

  // APB protocol
  apb_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("penable without psel");

  apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access && $stable(request))
  else $error("setup phase not followed by its access phase");

  apb_stable_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |=> access && $stable(request))
  else $error("transfer changed while waiting");

  apb_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> $past(setup || waiting))
  else $error("access phase without setup phase");

  apb_ready_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access |-> ##[0:TableWriteCycles] pready_o)
  else $error("pready not returned in time");

  // A table write keeps its bank unbound
  table_bank_unbound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_wait |-> !(frame_bind_i && (frame_bind_bank_i == table_bank)))
  else $error("frame bound to a bank under write");

  // Counters saturate and restart only on a write
  for (genvar c = 0; c < Counters; c++) begin : g_count_check
    count_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !count_restart[c] |=> count_q[c] >= previous_count_q[c])
    else $error("counter %0d wrapped", c);
  end

  // Busy counts neither wrap nor underflow
  for (genvar b = 0; b < 2; b++) begin : g_busy_check
    busy_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (BusyWidth + 1)'(busy_count_q[b]) + (BusyWidth + 1)'(bind_count[b]) >=
        (BusyWidth + 1)'(drop_count[b]) + (BusyWidth + 1)'(done_count[b]))
    else $error("bank %0d busy count underflow", b);

    busy_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bind_count[b] |-> busy_count_q[b] != '1)
    else $error("bank %0d busy count overflow", b);
  end

  // A swap applies only when requested
  swap_apply_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_apply_i |-> swap_requested_q)
  else $error("swap applied without a request");

  // A new event wins over a clear
  status_set_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (status_q & previous_set_q) == previous_set_q)
  else $error("status event lost");

  // Cover points
  c_table_write_at_bind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_write_start && frame_bind_i);

  c_table_refused_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      table_write && table_bank != active_q && busy[table_bank]);

  c_table_refused_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      table_write && table_bank != active_q && !busy[table_bank] && bank_pending);

  c_swap_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      access && pwrite_i && select == SelSwap && pwdata_i[SwapFieldRequest] && bank_pending);

  c_old_bank_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !swap_requested_q && busy[!active_q]);

  c_profile_write_at_bind :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_commit && select == SelProfile && frame_bind_i);

  c_swap_request_at_bind :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_request && frame_bind_i);

  c_status_set_and_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (status_set & status_clear) != '0);

  c_counter_write_and_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (count_restart[CountLlr] && count_increment[CountLlr] != '0) ||
      (count_restart[CountSaturated] && count_increment[CountSaturated] != '0) ||
      (count_restart[CountFrame] && count_increment[CountFrame] != '0));
`endif

endmodule
