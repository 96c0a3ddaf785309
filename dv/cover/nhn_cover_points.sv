`include "nhn_assert.svh"

module nhn_cover_points
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input agent_mask_t                   req_valid_i,
    input req_flit_t   [  NumAgents-1:0] req_flit_i,
    input agent_mask_t                   snp_valid_o,
    input snp_flit_t   [  NumAgents-1:0] snp_flit_o,
    input agent_mask_t                   rspo_valid_o,
    input rspo_flit_t  [  NumAgents-1:0] rspo_flit_o,
    input logic                          act_valid,
    input pipe_act_t                     act,
    input trk_mask_t                     trk_busy,
    input line_t       [NumTrackers-1:0] trk_line,
    input trk_mask_t                     trk_way_valid,
    input way_t        [NumTrackers-1:0] trk_way,
    input agent_mask_t                   port_connected,
    input agent_mask_t                   snp_owed
);

  // last write-back per agent that has not yet had its CompDBIDResp
  agent_mask_t                 wb_open_q;
  line_t       [NumAgents-1:0] wb_line_q;
  txn_t        [NumAgents-1:0] wb_txn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_open_q <= '0;
      wb_line_q <= '0;
      wb_txn_q  <= '0;
    end else begin
      for (int a = 0; a < NumAgents; a++) begin
        if (rspo_valid_o[a] && (rspo_flit_o[a].opcode == RSPO_COMP_DBID) &&
            (rspo_flit_o[a].txn_id == wb_txn_q[a])) begin
          wb_open_q[a] <= 1'b0;
        end
        if (req_valid_i[a] && (req_flit_i[a].opcode == REQ_WRITE_BACK_FULL)) begin
          wb_open_q[a] <= 1'b1;
          wb_line_q[a] <= addr_line(req_flit_i[a].addr);
          wb_txn_q[a]  <= req_flit_i[a].txn_id;
        end
      end
    end
  end

  // a write-back crossing a SnpUnique to its own agent
  agent_mask_t wb_crossing;

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      wb_crossing[a] = wb_open_q[a] && snp_valid_o[a] && (snp_flit_o[a].opcode == SNP_UNIQUE) &&
          (snp_flit_o[a].line == wb_line_q[a]);
    end
  end

  // a back-invalidation taken while another way of its set is held in flight
  logic victim_beside_live;

  always_comb begin
    victim_beside_live = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (act_valid && act.evict_valid && trk_busy[t] && trk_way_valid[t] && (line_set(
              trk_line[t]
          ) == line_set(
              act.evict_line
          )) && (trk_way[t] != act.way)) begin
        victim_beside_live = 1'b1;
      end
    end
  end

  // an atomic that invalidates more than one holder, one of them dirty under a pair vector
  logic atomic_coarse;

  assign atomic_coarse = act_valid && (act.act == ACT_EXECUTE) && is_atomic(
      act.req.opcode
  ) && act.snp_valid && ($countones(
      act.snp_targets
  ) > 1) && SfPairVector;

  // an I/O partial write that snoops an owner
  logic io_partial_owned;

  assign io_partial_owned = act_valid && (act.act == ACT_EXECUTE) &&
      (act.req.opcode == REQ_IO_WRITE_PARTIAL) && act.snp_valid;

  // a disconnect while snoops to the agent are outstanding
  logic disconnect_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disconnect_owed <= 1'b0;
    end else begin
      disconnect_owed <= 1'b0;
      for (int a = 0; a < NumAgents; a++) begin
        if (!port_connected[a] && snp_owed[a]) begin
          disconnect_owed <= 1'b1;
        end
      end
    end
  end

  `NHN_COVER(c_wb_crossing_snp_unique, wb_crossing != '0)
  `NHN_COVER(c_victim_beside_live, victim_beside_live)
  `NHN_COVER(c_atomic_coarse, atomic_coarse)
  `NHN_COVER(c_io_partial_owned, io_partial_owned)
  `NHN_COVER(c_disconnect_owed, disconnect_owed)

endmodule

bind nhn_top nhn_cover_points u_cover_points (.*);
