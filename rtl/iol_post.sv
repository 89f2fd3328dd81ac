// LLR output stage

module iol_post
  import iol_pkg::*;
#(
    parameter iol_cfg_t Cfg = IolDefaultCfg,
    parameter type fold_t = iol_fold_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Class sums from the fold
    input fold_t fold_i,

    // LLR stream
    output logic                                  m_llr_tvalid_o,
    input  logic                                  m_llr_tready_i,
    output logic [SlotLlrs*Cfg.LlrWidth-1:0]      m_llr_tdata_o,
    output logic [SlotLlrs*Cfg.LlrWidth/8-1:0]    m_llr_tkeep_o,
    output logic                                  m_llr_tlast_o,
    output logic [ProfileIndexWidth-1:0]          m_llr_tuser_o,

    // Credits back to the scheduler
    output logic [1:0] credit_return_o,

    // Counter increments
    output iol_stat_t stat_o
);

endmodule
