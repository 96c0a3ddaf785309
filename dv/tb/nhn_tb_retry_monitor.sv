module nhn_tb_retry_monitor
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input longint unsigned                 cycle_i,
    input agent_mask_t                     req_valid_i,
    input req_flit_t       [NumAgents-1:0] req_flit_i,
    input agent_mask_t                     rspo_valid_i,
    input rspo_flit_t      [NumAgents-1:0] rspo_flit_i,
    input int unsigned                     trk_free_i
);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (retry_stats != null) retry_stats.clear();
    end else if (retry_stats != null) begin
      retry_stats.sample_free(trk_free_i);
      for (int a = 0; a < NumAgents; a++) begin
        if (rspo_valid_i[a] && rspo_flit_i[a].opcode == RSPO_RETRY_ACK)
          retry_stats.retry(a, rspo_flit_i[a].qos, cycle_i);
        if (rspo_valid_i[a] && rspo_flit_i[a].opcode == RSPO_CREDIT_GRANT)
          retry_stats.grant(a, rspo_flit_i[a].qos, cycle_i);
        if (req_valid_i[a] && req_flit_i[a].granted)
          retry_stats.resend(a, req_flit_i[a].qos, cycle_i);
      end
    end
  end

endmodule
