`include "nhn_assert.svh"

module nhn_cover_points
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input agent_mask_t                   req_valid_i,
    input req_flit_t   [  NumAgents-1:0] req_flit_i,
    input agent_mask_t                   dati_valid_i,
    input dati_flit_t  [  NumAgents-1:0] dati_flit_i,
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
    input agent_mask_t                   req_open,
    input agent_mask_t                   snoop_connected,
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

  // trackers executing an atomic under a pair vector with several holders, or an I/O partial
  // write with holders, until the tracker is taken again
  trk_mask_t atomic_coarse_q;
  trk_mask_t io_partial_q;
  logic      atomic_coarse_start;
  logic      io_partial_start;

  assign atomic_coarse_start = act_valid && (act.act == ACT_EXECUTE) && act.has_trk && is_atomic(
      act.req.opcode
  ) && act.snp_valid && ($countones(
      act.snp_targets
  ) > 1) && SfPairVector;
  assign io_partial_start = act_valid && (act.act == ACT_EXECUTE) && act.has_trk &&
      (act.req.opcode == REQ_IO_WRITE_PARTIAL) && act.snp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_coarse_q <= '0;
      io_partial_q    <= '0;
    end else if (act_valid) begin
      if (act.has_trk) begin
        atomic_coarse_q[act.trk] <= atomic_coarse_start;
        io_partial_q[act.trk]    <= io_partial_start;
      end
      if (act.evict_valid) begin
        atomic_coarse_q[act.evict_trk] <= 1'b0;
        io_partial_q[act.evict_trk]    <= 1'b0;
      end
    end
  end

  // dirty snoop data reaching one of them
  logic atomic_coarse;
  logic io_partial_owned;

  always_comb begin
    atomic_coarse = 1'b0;
    io_partial_owned = 1'b0;
    for (int a = 0; a < NumAgents; a++) begin
      if (dati_valid_i[a] && (dati_flit_i[a].opcode == DATI_SNP_DATA) && dati_flit_i[a].dirty) begin
        if (atomic_coarse_q[dati_flit_i[a].trk]) atomic_coarse = 1'b1;
        if (io_partial_q[dati_flit_i[a].trk]) io_partial_owned = 1'b1;
      end
    end
  end

  // a disconnect requested while snoops to the agent are outstanding, and the agent removed
  // from new snoops while one is still unanswered
  logic disconnect_owed;
  logic disconnect_masked_owed;

  always_comb begin
    disconnect_owed = 1'b0;
    disconnect_masked_owed = 1'b0;
    for (int a = 0; a < NumAgents; a++) begin
      if (port_connected[a] && !req_open[a] && snp_owed[a]) begin
        disconnect_owed = 1'b1;
      end
      if (port_connected[a] && !snoop_connected[a] && snp_owed[a]) begin
        disconnect_masked_owed = 1'b1;
      end
    end
  end

  `NHN_COVER(c_wb_crossing_snp_unique, wb_crossing != '0)
  `NHN_COVER(c_victim_beside_live, victim_beside_live)
  `NHN_COVER(c_atomic_coarse, atomic_coarse)
  `NHN_COVER(c_io_partial_owned, io_partial_owned)
  `NHN_COVER(c_disconnect_owed, disconnect_owed)
  `NHN_COVER(c_disconnect_masked_owed, disconnect_masked_owed)

endmodule

bind nhn_top nhn_cover_points u_cover_points (.*);
