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

  // Mode index of a profile
  function automatic logic [4:0] mode_of(iol_profile_t profile);
    return {profile.table_mode, profile.order_log2};
  endfunction

endpackage
