`include "nhn_assert.svh"

module nhn_ctrl
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_ctrl_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  init_done_i,
    // APB
    input  logic                                  apb_psel_i,
    input  logic                                  apb_penable_i,
    input  logic                                  apb_pwrite_i,
    input  logic        [   ApbAddrW-1:0]         apb_paddr_i,
    input  logic        [   ApbDataW-1:0]         apb_pwdata_i,
    input  logic        [ ApbDataW/8-1:0]         apb_pstrb_i,
    output logic                                  apb_pready_o,
    output logic        [   ApbDataW-1:0]         apb_prdata_o,
    output logic                                  apb_pslverr_o,
    output logic                                  irq_o,
    // error reports of the units
    input  logic        [NumErrUnits-1:0]         err_valid_i,
    input  err_t        [NumErrUnits-1:0]         err_i,
    input  err_num_t    [NumErrUnits-1:0]         err_num_i,
    // activity of each agent
    input  trk_mask_t                             trk_busy_i,
    input  src_t        [NumTrackers-1:0]         trk_src_i,
    input  trk_mask_t                             trk_free_i,
    input  agent_mask_t                           ingress_busy_i,
    input  agent_mask_t                           snp_owed_i,
    input  agent_mask_t                           rsp_out_busy_i,
    // gates per agent
    output agent_mask_t                           port_connected_o,
    output agent_mask_t                           req_open_o,
    output agent_mask_t                           snoop_connected_o,
    // ingress configuration
    output logic        [ NumClasses-1:0][TrkW:0] class_reserve_o,
    output logic        [ NumClasses-1:0][   7:0] aging_threshold_o,
    // sweep passes into the pipeline
    output logic                                  walk_valid_o,
    output set_t                                  walk_set_o,
    output agent_mask_t                           walk_remove_o,
    output agent_mask_t                           walk_absent_o,
    input  logic                                  walk_ready_i
);

  agent_mask_t                 connect_ctrl;
  agent_mask_t                 connect_status;
  agent_mask_t                 connect_busy;
  logic                        sweep_active;
  logic                        irq_enable;
  logic                        log_arm;
  logic                        count_clear;
  logic                        irq_clear;
  logic                        log_valid;
  logic                        log_multi;
  err_t                        log_err;
  logic        [ErrCountW-1:0] log_count;
  logic                        irq_pending;

  nhn_regs u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (apb_psel_i),
      .penable_i        (apb_penable_i),
      .pwrite_i         (apb_pwrite_i),
      .paddr_i          (apb_paddr_i),
      .pwdata_i         (apb_pwdata_i),
      .pstrb_i          (apb_pstrb_i),
      .pready_o         (apb_pready_o),
      .prdata_o         (apb_prdata_o),
      .pslverr_o        (apb_pslverr_o),
      .init_done_i      (init_done_i),
      .sweep_active_i   (sweep_active),
      .connect_status_i (connect_status),
      .connect_busy_i   (connect_busy),
      .log_valid_i      (log_valid),
      .log_multi_i      (log_multi),
      .log_err_i        (log_err),
      .log_count_i      (log_count),
      .irq_pending_i    (irq_pending),
      .connect_ctrl_o   (connect_ctrl),
      .class_reserve_o  (class_reserve_o),
      .aging_threshold_o(aging_threshold_o),
      .irq_enable_o     (irq_enable),
      .log_arm_o        (log_arm),
      .count_clear_o    (count_clear),
      .irq_clear_o      (irq_clear)
  );

  nhn_err_log u_err_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .err_valid_i  (err_valid_i),
      .err_i        (err_i),
      .err_num_i    (err_num_i),
      .arm_i        (log_arm),
      .count_clear_i(count_clear),
      .irq_clear_i  (irq_clear),
      .irq_enable_i (irq_enable),
      .valid_o      (log_valid),
      .multi_o      (log_multi),
      .err_o        (log_err),
      .count_o      (log_count),
      .irq_pending_o(irq_pending),
      .irq_o        (irq_o)
  );

  nhn_connect u_connect (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .connect_ctrl_i   (connect_ctrl),
      .trk_busy_i       (trk_busy_i),
      .trk_src_i        (trk_src_i),
      .trk_free_i       (trk_free_i),
      .ingress_busy_i   (ingress_busy_i),
      .snp_owed_i       (snp_owed_i),
      .rsp_out_busy_i   (rsp_out_busy_i),
      .port_connected_o (port_connected_o),
      .req_open_o       (req_open_o),
      .snoop_connected_o(snoop_connected_o),
      .connect_status_o (connect_status),
      .connect_busy_o   (connect_busy),
      .sweep_active_o   (sweep_active),
      .walk_valid_o     (walk_valid_o),
      .walk_set_o       (walk_set_o),
      .walk_remove_o    (walk_remove_o),
      .walk_absent_o    (walk_absent_o),
      .walk_ready_i     (walk_ready_i)
  );

  `NHN_ASSERT(a_ctrl_snoop_within_port, (snoop_connected_o & ~port_connected_o) == '0)
  `NHN_ASSERT(a_ctrl_open_within_snoop, (req_open_o & ~snoop_connected_o) == '0)

endmodule
