`include "nhn_assert.svh"

module nhn_mem_port
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // tracker lines, for read addresses
    input  line_t       [NumTrackers-1:0]     trk_line_i,
    // reads: P4 first, then deferred ones
    input  logic                              p4_ar_valid_i,
    input  trk_t                              p4_ar_trk_i,
    input  logic                              trk_ar_valid_i,
    input  trk_t                              trk_ar_trk_i,
    output logic                              trk_ar_ready_o,
    // writes from data buffers
    input  logic                              wr_valid_i,
    input  wr_req_t                           wr_i,
    output logic                              wr_ready_o,
    // data buffer read port
    output logic                              wbuf_rd_o,
    output dbuf_t                             wbuf_rd_idx_o,
    output logic                              wbuf_rd_beat_o,
    input  beat_t                             wbuf_rd_data_i,
    output logic                              wbuf_release_o,
    output dbuf_t                             wbuf_release_idx_o,
    // AXI4 manager AR
    output logic                              m_axi_arvalid_o,
    input  logic                              m_axi_arready_i,
    output logic        [AxiIdW-1:0]          m_axi_arid_o,
    output addr_t                             m_axi_araddr_o,
    output logic        [7:0]                 m_axi_arlen_o,
    output logic        [2:0]                 m_axi_arsize_o,
    output logic        [1:0]                 m_axi_arburst_o,
    // AXI4 manager AW
    output logic                              m_axi_awvalid_o,
    input  logic                              m_axi_awready_i,
    output logic        [AxiIdW-1:0]          m_axi_awid_o,
    output addr_t                             m_axi_awaddr_o,
    output logic        [7:0]                 m_axi_awlen_o,
    output logic        [2:0]                 m_axi_awsize_o,
    output logic        [1:0]                 m_axi_awburst_o,
    // AXI4 manager W
    output logic                              m_axi_wvalid_o,
    input  logic                              m_axi_wready_i,
    output logic        [AxiDataW-1:0]        m_axi_wdata_o,
    output logic        [AxiStrbW-1:0]        m_axi_wstrb_o,
    output logic                              m_axi_wlast_o,
    // AXI4 manager B
    input  logic                              m_axi_bvalid_i,
    output logic                              m_axi_bready_o,
    input  logic        [AxiIdW-1:0]          m_axi_bid_i,
    input  logic        [1:0]                 m_axi_bresp_i,
    // occupancy for the reports
    output logic        [WtW:0]               wt_count_o,
    // memory errors
    output logic                              err_valid_o,
    output err_t                              err_o
);

endmodule
