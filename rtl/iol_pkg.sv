// Iola-SDM package

package iol_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned Lanes;
    int unsigned MaxQamLog2;
    int unsigned TableDepth;
    int unsigned LlrWidth;
    int unsigned Profiles;
  } iol_cfg_t;

  localparam iol_cfg_t IolDefaultCfg = '{
      Lanes: 4,
      MaxQamLog2: 12,
      TableDepth: 256,
      LlrWidth: 8,
      Profiles: 8
  };

  // Stream formats
  localparam int unsigned MaxLanes = 4;
  localparam int unsigned LaneWidth = 64;
  localparam int unsigned ZWidth = 16;
  localparam int unsigned ZFrac = 12;
  localparam int unsigned WWidth = 20;
  localparam int unsigned WFrac = 4;
  localparam int unsigned PriorWidth = 8;
  localparam int unsigned PriorBeatBytes = 32;
  localparam int unsigned SlotLlrs = 32;
  localparam int unsigned MaxLlrWidth = 8;
  localparam int unsigned ProfileIndexWidth = 3;
  localparam int unsigned NumProfiles = 8;

  // Fixed-point formats
  localparam int unsigned PointWidth = 22;
  localparam int unsigned PointFrac = 20;
  localparam int unsigned NormWidth = 26;
  localparam int unsigned NormFrac = 22;
  localparam int unsigned BracketWidth = 30;
  localparam int unsigned BracketFrac = 22;
  localparam int unsigned MetricInt = 24;
  localparam int unsigned MetricFrac = 5;
  localparam int unsigned MetricWidth = MetricInt + MetricFrac;

  // max* correction segments, in metric LSBs; a shift of 0 drops that term
  localparam int unsigned MaxStarSegments = 8;
  localparam int unsigned MaxStarEnd = 123;
  localparam int unsigned MaxStarBreak[MaxStarSegments] = '{0, 9, 15, 21, 27, 47, 78, 94};
  localparam int unsigned MaxStarValue[MaxStarSegments] = '{22, 18, 15, 13, 11, 6, 2, 1};
  localparam int unsigned MaxStarShiftA[MaxStarSegments] = '{1, 1, 2, 2, 2, 3, 0, 0};
  localparam int unsigned MaxStarShiftB[MaxStarSegments] = '{0, 0, 0, 0, 0, 0, 0, 0};

  // Pipeline
  localparam int unsigned MaxStarLatency = 2;
  localparam int unsigned MetricLatency = 6;
  localparam int unsigned MaxPasses = 4;
  localparam int unsigned PassUnitsMax = 64;
  localparam int unsigned MultiPassExtra = 4;
  localparam int unsigned LeafSelectGroup = 8;
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned OutFifoDepth = 32;
  localparam int unsigned CreditWidth = 6;

  // Register map
  localparam int unsigned ApbAddrWidth = 13;
  localparam int unsigned ApbDataWidth = 32;

  localparam logic [31:0] IolId = 32'h494f_4c01;

  localparam logic [ApbAddrWidth-1:0] RegId = 13'h000;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 13'h004;
  localparam logic [ApbAddrWidth-1:0] RegSwap = 13'h008;
  localparam logic [ApbAddrWidth-1:0] RegBank = 13'h00c;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 13'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 13'h014;
  localparam logic [ApbAddrWidth-1:0] RegCountLlr = 13'h020;
  localparam logic [ApbAddrWidth-1:0] RegCountSat = 13'h024;
  localparam logic [ApbAddrWidth-1:0] RegCountFrame = 13'h028;
  localparam logic [ApbAddrWidth-1:0] RegProfileBase = 13'h040;
  localparam logic [ApbAddrWidth-1:0] RegTableBase = 13'h1000;
  localparam logic [ApbAddrWidth-1:0] RegTableBankStride = 13'h0800;

  // Status bits
  localparam int unsigned StatusEmptyFrame = 0;
  localparam int unsigned StatusPriorShort = 1;
  localparam int unsigned StatusPriorLong = 2;
  localparam int unsigned StatusLlrSaturated = 3;
  localparam int unsigned StatusOrderError = 4;
  localparam int unsigned StatusBits = 5;

  // Profile fields
  localparam int unsigned ShiftWidth = 3;
  localparam int signed ShiftMin = -3;
  localparam int signed ShiftMax = 1;

  typedef struct packed {
    logic                         table_mode;
    logic [3:0]                   order_log2;
    logic                         iterative;
    logic                         extrinsic;
    logic                         max_log;
    logic signed [ShiftWidth-1:0] shift_in;
    logic signed [ShiftWidth-1:0] shift_out;
  } iol_profile_t;

  localparam int unsigned ProfileFieldOrder = 0;
  localparam int unsigned ProfileFieldTable = 4;
  localparam int unsigned ProfileFieldIterative = 8;
  localparam int unsigned ProfileFieldExtrinsic = 9;
  localparam int unsigned ProfileFieldMaxLog = 10;
  localparam int unsigned ProfileFieldShiftIn = 12;
  localparam int unsigned ProfileFieldShiftOut = 16;

  // Symbol lane
  typedef struct packed {
    logic [WWidth-1:0]        w;
    logic signed [ZWidth-1:0] z_q;
    logic signed [ZWidth-1:0] z_i;
  } iol_sym_t;

  // Table entry as seen by a point unit
  typedef struct packed {
    logic [NormWidth-1:0]         norm;
    logic signed [PointWidth-1:0] a_q;
    logic signed [PointWidth-1:0] a_i;
  } iol_point_t;

  // Per-frame binding shared by every slot of a frame
  typedef struct packed {
    iol_profile_t                 profile;
    logic [ProfileIndexWidth-1:0] profile_index;
    logic                         bank;
  } iol_frame_t;

  // Ingress to scheduler: up to MaxLanes symbols of one frame
  typedef struct packed {
    iol_sym_t [MaxLanes-1:0]                  sym;
    logic [2:0]                               sym_count;
    logic [SlotLlrs-1:0][PriorWidth-1:0]      prior;
    logic                                     first;
    logic                                     last;
    iol_frame_t                               frame;
  } iol_group_t;

  // Control and order tag of one issue slot, everything but the symbols
  typedef struct packed {
    logic                                valid;
    iol_frame_t                          frame;
    logic [2:0]                          height;
    logic [2:0]                          sym_count;
    logic [1:0]                          pass;
    logic [1:0]                          pass_log2;
    logic                                pass_final;
    logic                                first;
    logic                                last;
    logic [5:0]                          llr_count;
    logic [1:0]                          credits;
    logic [SeqWidth-1:0]                 seq;
    logic [SlotLlrs-1:0][PriorWidth-1:0] prior;
  } iol_tag_t;

  // Scheduler to metric units
  typedef struct packed {
    iol_tag_t                tag;
    iol_sym_t [MaxLanes-1:0] sym;
  } iol_slot_t;

  // Fold to post: two class sums per LLR position
  typedef struct packed {
    iol_tag_t                                      tag;
    logic [SlotLlrs-1:0][MetricWidth-1:0]          sum0;
    logic [SlotLlrs-1:0][MetricWidth-1:0]          sum1;
  } iol_fold_t;

  // Post to registers: statistics of one cycle
  typedef struct packed {
    logic [5:0] llrs_out;
    logic [5:0] llrs_saturated;
    logic       frame_out;
    logic       order_error;
  } iol_stat_t;

  // Ingress to registers: sticky events
  typedef struct packed {
    logic empty_frame;
    logic prior_short;
    logic prior_long;
  } iol_event_t;

  // Derived sizes
  // The sizing functions take whole structs and read only some fields, so
  // unused-bit warnings are switched off around them.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned min_u(int unsigned a, int unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic int unsigned max_u(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned log2_u(int unsigned value);
    int unsigned result = 0;
    while ((1 << (result + 1)) <= value) result++;
    return result;
  endfunction

  function automatic int unsigned slice_count(iol_cfg_t cfg);
    return 2 * min_u(cfg.Lanes << (cfg.MaxQamLog2 / 2), PassUnitsMax);
  endfunction

  function automatic int unsigned point_count(iol_cfg_t cfg);
    return min_u(cfg.Lanes * min_u(cfg.TableDepth, PassUnitsMax), PassUnitsMax);
  endfunction

  function automatic int unsigned fold_height(iol_cfg_t cfg);
    return max_u(cfg.MaxQamLog2 / 2, log2_u(min_u(cfg.TableDepth, PassUnitsMax)));
  endfunction

  function automatic int unsigned fold_blocks(iol_cfg_t cfg);
    int unsigned leaves = max_u(slice_count(cfg), point_count(cfg));
    int unsigned block = 1 << fold_height(cfg);
    return (leaves + block - 1) / block;
  endfunction

  function automatic int unsigned fold_leaves(iol_cfg_t cfg);
    return fold_blocks(cfg) << fold_height(cfg);
  endfunction

  function automatic int unsigned leaf_select_copies(iol_cfg_t cfg);
    return (fold_leaves(cfg) + LeafSelectGroup - 1) / LeafSelectGroup;
  endfunction

  function automatic int unsigned fold_latency(iol_cfg_t cfg);
    return MaxStarLatency * (fold_height(cfg) - 1);
  endfunction

  // Symbols per slot for a profile
  function automatic int unsigned symbols_per_slot(iol_cfg_t cfg, iol_profile_t profile);
    int unsigned units;
    int unsigned order_log2 = 32'(profile.order_log2);
    if (profile.table_mode) begin
      units = point_count(cfg);
      if ((1 << order_log2) > units) return 1;
      return min_u(cfg.Lanes, units >> order_log2);
    end
    units = slice_count(cfg);
    return min_u(cfg.Lanes, units >> (order_log2 / 2 + 1));
  endfunction

  // Group height of a profile: levels per axis or points per pass
  function automatic int unsigned group_height(iol_cfg_t cfg, iol_profile_t profile);
    int unsigned order_log2 = 32'(profile.order_log2);
    if (profile.table_mode) return min_u(order_log2, log2_u(point_count(cfg)));
    return order_log2 / 2;
  endfunction

  // Passes per symbol, as log2
  function automatic int unsigned pass_log2(iol_cfg_t cfg, iol_profile_t profile);
    int unsigned units_log2 = log2_u(point_count(cfg));
    int unsigned order_log2 = 32'(profile.order_log2);
    if (!profile.table_mode || order_log2 <= units_log2) return 0;
    return order_log2 - units_log2;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
