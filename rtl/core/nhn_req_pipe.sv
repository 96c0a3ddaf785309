`include "nhn_assert.svh"

module nhn_req_pipe
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    output logic                                init_done_o,
    input  agent_mask_t                         connected_i,
    // new requests from the ingress
    input  logic                                new_valid_i,
    input  req_t                                new_req_i,
    input  logic        [ReqSlotW-1:0]          new_slot_i,
    input  logic                                new_needs_trk_i,
    output logic                                new_ready_o,
    // tracker re-entries
    input  logic                                reent_valid_i,
    input  trk_t                                reent_trk_i,
    input  pipe_kind_e                          reent_kind_i,
    input  req_t                                reent_req_i,
    output logic                                reent_ready_o,
    // tracker allocation at P0
    input  trk_mask_t                           trk_busy_i,
    output logic                                alloc_valid_o,
    output trk_t                                alloc_trk_o,
    output req_t                                alloc_req_o,
    // live trackers for the hazard check
    input  line_t       [NumTrackers-1:0]       trk_line_i,
    input  trk_mask_t                           trk_way_valid_i,
    input  way_t        [NumTrackers-1:0]       trk_way_i,
    input  trk_mask_t                           trk_has_succ_i,
    input  trk_mask_t                           trk_free_i,
    // data buffer taken at P4
    input  logic                                dbuf_avail_i,
    input  dbuf_t                               dbuf_next_i,
    output logic                                dbuf_alloc_o,
    // decision at P4
    output logic                                act_valid_o,
    output pipe_act_t                           act_o,
    // memory read issued at P4
    output logic                                ar_valid_o,
    output trk_t                                ar_trk_o,
    // snoop issued at P4
    output logic                                snp_valid_o,
    output snp_req_t                            snp_o,
    // tracker-less Evict: completion to the agent and outcome to the ingress
    output logic                                evict_comp_valid_o,
    output rspo_req_t                           evict_comp_o,
    output logic                                evict_done_o,
    output src_t                                evict_done_src_o,
    output logic        [ReqSlotW-1:0]          evict_done_slot_o,
    output logic                                evict_bounce_o,
    // utilisation for the throughput report
    output logic                                pass_o
);

endmodule
