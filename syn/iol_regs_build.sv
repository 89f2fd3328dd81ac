// Register unit at a chosen build

module iol_regs_build
  import iol_pkg::*;
#(
    parameter int unsigned Lanes = IolDefaultCfg.Lanes,
    parameter int unsigned MaxQamLog2 = IolDefaultCfg.MaxQamLog2,
    parameter int unsigned TableDepth = IolDefaultCfg.TableDepth,
    parameter int unsigned LlrWidth = IolDefaultCfg.LlrWidth,
    localparam iol_cfg_t Cfg = '{
        Lanes: Lanes,
        MaxQamLog2: MaxQamLog2,
        TableDepth: TableDepth,
        LlrWidth: LlrWidth,
        Profiles: NumProfiles
    },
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

    // Profiles and bank control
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

    // Table read port
    input  iol_tag_t                table_tag_i,
    output iol_point_t [Points-1:0] table_entry_o,

    // Events and counter increments
    input iol_event_t event_i,
    input iol_stat_t  stat_i,

    // Interrupt
    output logic irq_o
);

  iol_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .profiles_o       (profiles_o),
      .bank_active_o    (bank_active_o),
      .swap_pending_o   (swap_pending_o),
      .swap_match_o     (swap_match_o),
      .swap_profile_o   (swap_profile_o),
      .swap_apply_i     (swap_apply_i),
      .frame_bind_i     (frame_bind_i),
      .frame_bind_bank_i(frame_bind_bank_i),
      .frame_drop_i     (frame_drop_i),
      .frame_drop_bank_i(frame_drop_bank_i),
      .table_tag_i      (table_tag_i),
      .table_entry_o    (table_entry_o),
      .event_i          (event_i),
      .stat_i           (stat_i),
      .irq_o            (irq_o)
  );

endmodule
