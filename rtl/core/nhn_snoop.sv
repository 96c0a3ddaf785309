`include "nhn_assert.svh"

module nhn_snoop
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_done_i,
    input  agent_mask_t                         connected_i,
    // snoop requests: P4 first, then deferred ones from the trackers
    input  logic                                p4_snp_valid_i,
    input  snp_req_t                            p4_snp_i,
    input  logic                                trk_snp_valid_i,
    input  snp_req_t                            trk_snp_i,
    output logic                                trk_snp_ready_o,
    // SNP channel
    output agent_mask_t                         snp_valid_o,
    output snp_flit_t   [NumAgents-1:0]         snp_flit_o,
    input  agent_mask_t                         snp_credit_i,
    // snoop responses taken from RSP_IN
    input  logic        [RspLanes-1:0]          rsp_valid_i,
    input  rsp_lane_t   [RspLanes-1:0]          rsp_lane_i,
    // collected results per tracker
    output trk_mask_t                           snp_done_o,
    output snp_sum_t    [NumTrackers-1:0]       snp_sum_o,
    // agents that owe a snoop response or have a snoop waiting
    output agent_mask_t                         snp_owed_o,
    // protocol errors found here
    output logic                                err_valid_o,
    output err_t                                err_o
);

endmodule
