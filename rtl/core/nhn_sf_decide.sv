`include "nhn_assert.svh"

module nhn_sf_decide
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // the pass in P3
    input  logic                 valid_i,
    input  req_t                 req_i,
    input  pipe_kind_e           kind_i,
    input  sf_set_words_t        words_i,
    input  agent_mask_t          connected_i,
    input  logic                 chain_i,
    input  way_mask_t            pinned_i,
    input  logic                 evict_trk_ok_i,
    // outcome
    output act_e                 act_o,
    output logic                 way_valid_o,
    output way_t                 way_o,
    output logic                 sf_write_o,
    output sf_set_words_t        words_o,
    output logic                 snp_valid_o,
    output snp_op_e              snp_op_o,
    output agent_mask_t          snp_targets_o,
    output agent_mask_t          snp_fwd_o,
    output logic                 mem_read_o,
    output logic                 mem_read_if_no_fwd_o,
    output logic                 need_dbuf_o,
    output cstate_e              grant_o,
    output logic                 comp_now_o,
    output logic                 wait_ack_o,
    output logic                 evict_valid_o,
    output line_t                evict_line_o,
    output sf_state_e            evict_state_o,
    output agent_mask_t          evict_holders_o
);

endmodule
