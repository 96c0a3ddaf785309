`include "nhn_assert.svh"

module nhn_trackers
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // allocation at P0 and decision at P4
    input  logic                                  alloc_valid_i,
    input  trk_t                                  alloc_trk_i,
    input  req_t                                  alloc_req_i,
    input  logic                                  act_valid_i,
    input  pipe_act_t                             act_i,
    // view for the pipeline
    output trk_mask_t                             trk_busy_o,
    output line_t       [NumTrackers-1:0]         trk_line_o,
    output trk_mask_t                             trk_way_valid_o,
    output way_t        [NumTrackers-1:0]         trk_way_o,
    output trk_mask_t                             trk_has_succ_o,
    output trk_mask_t                             trk_free_o,
    // view for the data path
    output trk_route_t  [NumTrackers-1:0]         trk_route_o,
    // accounting for the ingress
    output logic        [TrkW:0]                  free_count_o,
    output logic        [NumClasses-1:0][TrkW:0]  class_count_o,
    output logic        [TrkW:0]                  evict_count_o,
    // re-entry into P0
    output logic                                  reent_valid_o,
    output trk_t                                  reent_trk_o,
    output pipe_kind_e                            reent_kind_o,
    output req_t                                  reent_req_o,
    input  logic                                  reent_ready_i,
    // deferred memory read
    output logic                                  ar_valid_o,
    output trk_t                                  ar_trk_o,
    input  logic                                  ar_ready_i,
    // memory write, which takes a write-tracking entry
    output logic                                  wr_valid_o,
    output wr_req_t                               wr_o,
    input  logic                                  wr_ready_i,
    // deferred snoop
    output logic                                  snp_valid_o,
    output snp_req_t                              snp_o,
    input  logic                                  snp_ready_i,
    // responses to agents
    output logic                                  rsp_valid_o,
    output rspo_req_t                             rsp_o,
    input  logic                                  rsp_ready_i,
    // deferred data buffer allocation and release
    output logic                                  dbuf_req_o,
    input  logic                                  dbuf_gnt_i,
    input  dbuf_t                                 dbuf_idx_i,
    output logic                                  dbuf_release_o,
    output dbuf_t                                 dbuf_release_idx_o,
    // events
    input  trk_mask_t                             snp_done_i,
    input  snp_sum_t    [NumTrackers-1:0]         snp_sum_i,
    input  logic        [RspLanes-1:0]            ack_valid_i,
    input  rsp_lane_t   [RspLanes-1:0]            ack_lane_i,
    input  trk_mask_t                             dat_done_i,
    input  trk_mask_t                             dat_write_i,
    input  trk_mask_t                             rd_done_i,
    input  trk_mask_t                             rd_err_i,
    // protocol errors found here
    output logic                                  err_valid_o,
    output err_t                                  err_o
);

endmodule
