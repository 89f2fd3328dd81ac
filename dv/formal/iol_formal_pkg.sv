// Reference tables for the formal harnesses and checkers

package iol_formal_pkg;

  import iol_pkg::*;

  localparam int unsigned ModeCount = 32;

  typedef logic [ModeCount-1:0][2:0] symbol_table_t;
  typedef logic [ModeCount-1:0][1:0] pass_table_t;

  // Symbols per slot of every legal {table_mode, order_log2}, zero for a refused mode
  function automatic symbol_table_t symbol_table(iol_cfg_t cfg);
    symbol_table_t result;
    int unsigned   slices = slice_count(cfg);
    int unsigned   points = point_count(cfg);
    int unsigned   points_log2 = log2_u(points);
    int unsigned   table_log2 = log2_u(cfg.TableDepth);
    for (int unsigned mode = 0; mode < ModeCount; mode++) begin
      int unsigned order_log2;
      order_log2   = mode % 16;
      result[mode] = '0;
      if (mode < 16 && order_log2 >= 2 && order_log2 <= cfg.MaxQamLog2 && order_log2 % 2 == 0) begin
        result[mode] = 3'(min_u(cfg.Lanes, (slices / 2) >> (order_log2 / 2)));
      end
      if (mode >= 16 && order_log2 >= 1 && order_log2 <= table_log2) begin
        result[mode] = 3'((order_log2 > points_log2) ? 1 : min_u(cfg.Lanes, points >> order_log2));
      end
    end
    return result;
  endfunction

  // log2 of the passes per symbol of every mode
  function automatic pass_table_t pass_table(iol_cfg_t cfg);
    pass_table_t result;
    int unsigned points_log2 = log2_u(point_count(cfg));
    for (int unsigned mode = 0; mode < ModeCount; mode++) begin
      int unsigned order_log2;
      order_log2   = mode % 16;
      result[mode] = (mode >= 16 && order_log2 > points_log2) ? 2'(order_log2 - points_log2) : '0;
    end
    return result;
  endfunction

  // Cycles from a take to the handshake of the beat it completes. The post
  // unit takes five stages, and the second of two beats finished together
  // leaves one cycle later through the FIFO.
  localparam int unsigned PostLatency = 6;

  // Cycles the ingress may leave symbols it holds without an offered group
  localparam int unsigned OfferGapMax = 2;

  function automatic int unsigned passes_max(iol_cfg_t cfg);
    int unsigned table_log2 = log2_u(cfg.TableDepth);
    int unsigned points_log2 = log2_u(point_count(cfg));
    return (table_log2 > points_log2) ? 1 << (table_log2 - points_log2) : 1;
  endfunction

  function automatic int unsigned flow_result_latency(iol_cfg_t cfg);
    int unsigned passes = passes_max(cfg);
    return passes + MetricLatency + fold_latency(cfg) + ((passes > 1) ? MultiPassExtra : 0) +
        PostLatency;
  endfunction

  // Every credit held downstream comes back once the youngest slot in flight
  // has left, so a refused group waits for that slot and one more cycle.
  function automatic int unsigned flow_wait_max(iol_cfg_t cfg);
    return flow_result_latency(cfg) + 1;
  endfunction

  // Takes after a group before the beat holding its last LLR is complete. A
  // group may hold one symbol, so the fewest LLRs of a slot is the smallest m.
  function automatic int unsigned flow_fill_groups(iol_cfg_t cfg);
    symbol_table_t symbols = symbol_table(cfg);
    int unsigned   fewest = SlotLlrs;
    for (int unsigned mode = 0; mode < ModeCount; mode++) begin
      if (symbols[mode] != '0) begin
        fewest = min_u(fewest, mode % 16);
      end
    end
    return (SlotLlrs - 1 + fewest - 1) / fewest;
  endfunction

  // Cycles from a take to the handshake of its last LLR, when every group of
  // an open frame is offered within OfferGapMax cycles
  function automatic int unsigned flow_llrs_out_max(iol_cfg_t cfg);
    return flow_fill_groups(cfg) * (OfferGapMax - 1 + flow_wait_max(cfg)) +
        flow_result_latency(cfg);
  endfunction

  // Mode index of a profile
  function automatic logic [4:0] mode_of(iol_profile_t profile);
    return {profile.table_mode, profile.order_log2};
  endfunction

endpackage
