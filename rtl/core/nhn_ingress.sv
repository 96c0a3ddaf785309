`include "nhn_assert.svh"

module nhn_ingress
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  init_done_i,
    input  agent_mask_t                           connected_i,
    // REQ channel
    input  agent_mask_t                           req_valid_i,
    input  req_flit_t   [NumAgents-1:0]           req_flit_i,
    output agent_mask_t                           req_credit_o,
    // line operations from the I/O port
    input  logic                                  io_req_valid_i,
    input  req_t                                  io_req_i,
    output logic                                  io_req_credit_o,
    // to the pipeline
    output logic                                  new_valid_o,
    output req_t                                  new_req_o,
    output logic        [ReqSlotW-1:0]            new_slot_o,
    output logic                                  new_needs_trk_o,
    input  logic                                  new_ready_i,
    // outcome of a tracker-less Evict at P4
    input  logic                                  evict_done_i,
    input  src_t                                  evict_done_src_i,
    input  logic        [ReqSlotW-1:0]            evict_done_slot_i,
    input  logic                                  evict_bounce_i,
    input  agent_mask_t                           evict_comp_sent_i,
    // tracker accounting
    input  logic        [TrkW:0]                  trk_free_count_i,
    input  logic        [NumClasses-1:0][TrkW:0]  trk_class_count_i,
    input  logic        [TrkW:0]                  trk_evict_count_i,
    // configuration
    input  logic        [NumClasses-1:0][TrkW:0]  class_reserve_i,
    input  logic        [NumClasses-1:0][7:0]     aging_threshold_i,
    // protocol errors found here
    output logic                                  err_valid_o,
    output err_t                                  err_o
);

endmodule
