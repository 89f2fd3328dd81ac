// Top level at a chosen build

module iol_top_build
  import iol_pkg::*;
#(
    parameter int unsigned Lanes      = IolDefaultCfg.Lanes,
    parameter int unsigned MaxQamLog2 = IolDefaultCfg.MaxQamLog2,
    parameter int unsigned TableDepth = IolDefaultCfg.TableDepth,
    parameter int unsigned LlrWidth   = IolDefaultCfg.LlrWidth
) (
    input logic clk,
    input logic rst_ni,

    // Symbols in
    input  logic                         s_axis_sym_tvalid,
    output logic                         s_axis_sym_tready,
    input  logic [  Lanes*LaneWidth-1:0] s_axis_sym_tdata,
    input  logic [Lanes*LaneWidth/8-1:0] s_axis_sym_tkeep,
    input  logic                         s_axis_sym_tlast,
    input  logic [ProfileIndexWidth-1:0] s_axis_sym_tuser,

    // Priors in
    input  logic                        s_axis_prior_tvalid,
    output logic                        s_axis_prior_tready,
    input  logic [PriorBeatBytes*8-1:0] s_axis_prior_tdata,
    input  logic [  PriorBeatBytes-1:0] s_axis_prior_tkeep,
    input  logic                        s_axis_prior_tlast,

    // LLRs out
    output logic                           m_axis_llr_tvalid,
    input  logic                           m_axis_llr_tready,
    output logic [  SlotLlrs*LlrWidth-1:0] m_axis_llr_tdata,
    output logic [SlotLlrs*LlrWidth/8-1:0] m_axis_llr_tkeep,
    output logic                           m_axis_llr_tlast,
    output logic [  ProfileIndexWidth-1:0] m_axis_llr_tuser,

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

  localparam iol_cfg_t Cfg = '{
      Lanes: Lanes,
      MaxQamLog2: MaxQamLog2,
      TableDepth: TableDepth,
      LlrWidth: LlrWidth,
      Profiles: NumProfiles
  };

  iol_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk                (clk),
      .rst_ni             (rst_ni),
      .s_axis_sym_tvalid  (s_axis_sym_tvalid),
      .s_axis_sym_tready  (s_axis_sym_tready),
      .s_axis_sym_tdata   (s_axis_sym_tdata),
      .s_axis_sym_tkeep   (s_axis_sym_tkeep),
      .s_axis_sym_tlast   (s_axis_sym_tlast),
      .s_axis_sym_tuser   (s_axis_sym_tuser),
      .s_axis_prior_tvalid(s_axis_prior_tvalid),
      .s_axis_prior_tready(s_axis_prior_tready),
      .s_axis_prior_tdata (s_axis_prior_tdata),
      .s_axis_prior_tkeep (s_axis_prior_tkeep),
      .s_axis_prior_tlast (s_axis_prior_tlast),
      .m_axis_llr_tvalid  (m_axis_llr_tvalid),
      .m_axis_llr_tready  (m_axis_llr_tready),
      .m_axis_llr_tdata   (m_axis_llr_tdata),
      .m_axis_llr_tkeep   (m_axis_llr_tkeep),
      .m_axis_llr_tlast   (m_axis_llr_tlast),
      .m_axis_llr_tuser   (m_axis_llr_tuser),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pprot              (pprot),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .irq                (irq)
  );

`ifndef SYNTHESIS
  // Check the build against the tested ranges
  if (Lanes < 1 || Lanes > MaxLanes) begin : gen_lanes_range
    $error("Lanes %0d is outside 1 to %0d", Lanes, MaxLanes);
  end
  if (MaxQamLog2 < 6 || MaxQamLog2 > 12 || MaxQamLog2 % 2 != 0) begin : gen_order_range
    $error("MaxQamLog2 %0d is not an even value from 6 to 12", MaxQamLog2);
  end
  if (TableDepth < 16 || TableDepth > 256 || (TableDepth & (TableDepth - 1)) != 0)
  begin : gen_depth_range
    $error("TableDepth %0d is not a power of two from 16 to 256", TableDepth);
  end
  if (LlrWidth < 4 || LlrWidth > MaxLlrWidth) begin : gen_width_range
    $error("LlrWidth %0d is outside 4 to %0d", LlrWidth, MaxLlrWidth);
  end
`endif

endmodule
