`include "nhn_assert.svh"

module nhn_rsp_in
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_done_i,
    input  agent_mask_t                        connected_i,
    // RSP_IN channel
    input  agent_mask_t                        rspi_valid_i,
    input  rspi_flit_t  [NumAgents-1:0]        rspi_flit_i,
    output agent_mask_t                        rspi_credit_o,
    // snoop responses to the snoop unit
    output logic        [RspLanes-1:0]         snp_rsp_valid_o,
    // CompAcks to the trackers
    output logic        [RspLanes-1:0]         ack_valid_o,
    // flits of both lanes
    output rsp_lane_t   [RspLanes-1:0]         lane_o,
    // protocol errors found here
    output logic                               err_valid_o,
    output err_t                               err_o
);

endmodule
