`include "nhn_assert.svh"

module nhn_data_path
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                init_done_i,
    input  agent_mask_t                         connected_i,
    // DAT_IN channel
    input  agent_mask_t                         dati_valid_i,
    input  dati_flit_t  [NumAgents-1:0]         dati_flit_i,
    output agent_mask_t                         dati_credit_o,
    // DAT_OUT channel
    output agent_mask_t                         dato_valid_o,
    output dato_flit_t  [NumAgents-1:0]         dato_flit_o,
    input  agent_mask_t                         dato_credit_i,
    // AXI R
    input  logic                                m_axi_rvalid_i,
    output logic                                m_axi_rready_o,
    input  logic        [AxiIdW-1:0]            m_axi_rid_i,
    input  logic        [AxiDataW-1:0]          m_axi_rdata_i,
    input  logic        [1:0]                   m_axi_rresp_i,
    input  logic                                m_axi_rlast_i,
    // trackers
    input  trk_mask_t                           trk_busy_i,
    input  trk_route_t  [NumTrackers-1:0]       trk_route_i,
    output trk_mask_t                           dat_done_o,
    output trk_mask_t                           dat_write_o,
    output trk_mask_t                           rd_done_o,
    output trk_mask_t                           rd_err_o,
    // data buffer allocation: P4 first, then deferred requests
    output logic                                dbuf_avail_o,
    output dbuf_t                               dbuf_next_o,
    input  logic                                p4_dbuf_alloc_i,
    input  logic                                trk_dbuf_req_i,
    output logic                                trk_dbuf_gnt_o,
    output dbuf_t                               trk_dbuf_idx_o,
    input  logic                                trk_dbuf_release_i,
    input  dbuf_t                               trk_dbuf_release_idx_i,
    // data buffer read port for the W channel
    input  logic                                wbuf_rd_i,
    input  dbuf_t                               wbuf_rd_idx_i,
    input  logic                                wbuf_rd_beat_i,
    output beat_t                               wbuf_rd_data_o,
    input  logic                                wbuf_release_i,
    input  dbuf_t                               wbuf_release_idx_i,
    // occupancy for the reports
    output logic        [DbufW:0]               dbuf_count_o,
    // protocol errors found here
    output logic                                err_valid_o,
    output err_t                                err_o
);

endmodule
