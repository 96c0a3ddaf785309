`include "nhn_assert.svh"

module nhn_rsp_out
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_done_i,
    input  agent_mask_t                        connected_i,
    // tracker responses
    input  logic                               trk_rsp_valid_i,
    input  rspo_req_t                          trk_rsp_i,
    output logic                               trk_rsp_ready_o,
    // Comp of a tracker-less Evict, always taken
    input  logic                               evict_comp_valid_i,
    input  rspo_req_t                          evict_comp_i,
    output agent_mask_t                        evict_comp_sent_o,
    // RSP_OUT channel
    output agent_mask_t                        rspo_valid_o,
    output rspo_flit_t  [NumAgents-1:0]        rspo_flit_o,
    input  agent_mask_t                        rspo_credit_i
);

endmodule
