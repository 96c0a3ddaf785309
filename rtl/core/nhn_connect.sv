`include "nhn_assert.svh"

module nhn_connect
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_ctrl_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          init_done_i,
    input  agent_mask_t                   connect_ctrl_i,
    // activity of each agent
    input  trk_mask_t                     trk_busy_i,
    input  src_t        [NumTrackers-1:0] trk_src_i,
    input  trk_mask_t                     trk_free_i,
    input  agent_mask_t                   ingress_busy_i,
    input  agent_mask_t                   snp_owed_i,
    input  agent_mask_t                   rsp_out_busy_i,
    // gates per agent
    output agent_mask_t                   port_connected_o,
    output agent_mask_t                   req_open_o,
    output agent_mask_t                   snoop_connected_o,
    // status
    output agent_mask_t                   connect_status_o,
    output agent_mask_t                   connect_busy_o,
    output logic                          sweep_active_o,
    // sweep passes into the pipeline
    output logic                          walk_valid_o,
    output set_t                          walk_set_o,
    output agent_mask_t                   walk_remove_o,
    output agent_mask_t                   walk_absent_o,
    input  logic                          walk_ready_i
);

  // activity, registered
  agent_mask_t trk_owner;
  agent_mask_t owner_q;
  agent_mask_t ingress_busy_q;
  agent_mask_t owed_q;
  agent_mask_t rsp_out_busy_q;
  agent_mask_t quiet;

  always_comb begin
    trk_owner = '0;
    for (int unsigned trk = 0; trk < NumTrackers; trk++) begin
      for (int unsigned agent = 0; agent < NumAgents; agent++) begin
        if (trk_busy_i[trk] && (trk_src_i[trk] == src_t'(agent))) begin
          trk_owner[agent] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q        <= '0;
      ingress_busy_q <= '0;
      owed_q         <= '0;
      rsp_out_busy_q <= '0;
    end else begin
      owner_q        <= trk_owner;
      ingress_busy_q <= ingress_busy_i;
      owed_q         <= snp_owed_i;
      rsp_out_busy_q <= rsp_out_busy_i;
    end
  end

  assign quiet = ~owner_q & ~ingress_busy_q & ~owed_q & ~rsp_out_busy_q;

  // link state per agent
  link_state_e [NumAgents-1:0] link_q;
  link_state_e [NumAgents-1:0] link_d;
  agent_mask_t                 sweeping;
  agent_mask_t                 removing;
  agent_mask_t                 snapping;
  agent_mask_t                 wrapped;

  // The walk runs while any agent is sweeping. An agent joins it at any set and is swept
  // once the walk has passed every set since, so agents leaving at different times share
  // one walk instead of queueing for whole sweeps.
  set_t                        set_q;
  set_t                        set_next;
  set_t        [NumAgents-1:0] last_q;
  logic                        last_set;
  logic                        walk_go;
  trk_mask_t                   drain_q;

  assign last_set = (32'(set_q) == SfSets - 1);
  assign walk_go  = walk_valid_o && walk_ready_i;
  assign set_next = walk_go ? (last_set ? '0 : set_q + set_t'(1)) : set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q   <= '0;
      drain_q <= '0;
    end else begin
      set_q <= set_next;
      // Trackers live in the first cycle an agent is masked may still carry its data, and
      // the registered owed snoops are read only from the next cycle, so a snoop taken just
      // before the mask dropped is seen by one or the other. Agents masked later add their
      // trackers, and every draining agent waits for the whole copy.
      if (snapping != '0) begin
        drain_q <= (drain_q | trk_busy_i) & ~trk_free_i;
      end else begin
        drain_q <= drain_q & ~trk_free_i;
      end
    end
  end

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_link
    always_comb begin
      link_d[agent] = link_q[agent];
      unique case (link_q[agent])
        LINK_UP: begin
          if (!connect_ctrl_i[agent]) begin
            link_d[agent] = LINK_REFUSE;
          end
        end
        LINK_REFUSE: begin
          if (quiet[agent]) begin
            link_d[agent] = LINK_SWEEP;
          end
        end
        LINK_SWEEP: begin
          if (wrapped[agent]) begin
            link_d[agent] = LINK_MASK;
          end
        end
        LINK_MASK: link_d[agent] = LINK_SNAP;
        LINK_SNAP: link_d[agent] = LINK_DRAIN;
        LINK_DRAIN: begin
          if ((drain_q == '0) && !owed_q[agent] && !rsp_out_busy_q[agent]) begin
            link_d[agent] = LINK_DOWN;
          end
        end
        LINK_DOWN: begin
          if (connect_ctrl_i[agent]) begin
            link_d[agent] = LINK_UP;
          end
        end
        default:   link_d[agent] = LINK_UP;
      endcase
    end

    // the set walked just before the agent joined is its last
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[agent] <= LINK_UP;
        last_q[agent] <= '0;
      end else begin
        link_q[agent] <= link_d[agent];
        if ((link_q[agent] == LINK_REFUSE) && quiet[agent]) begin
          last_q[agent] <= (set_next == '0) ? set_t'(SfSets - 1) : set_next - set_t'(1);
        end
      end
    end

    assign sweeping[agent] = (link_q[agent] == LINK_SWEEP);
    assign snapping[agent] = (link_q[agent] == LINK_SNAP);
    assign wrapped[agent] = walk_go && (set_q == last_q[agent]);

    // An agent stays removed until its ports close, which is after its last pass has
    // left P3, because the pipeline reads the mask there.
    assign removing[agent] = (link_q[agent] inside {LINK_SWEEP, LINK_MASK, LINK_SNAP, LINK_DRAIN});

    assign req_open_o[agent] = (link_q[agent] == LINK_UP);
    assign port_connected_o[agent] = (link_q[agent] != LINK_DOWN);
    assign snoop_connected_o[agent] = (link_q[agent] inside {LINK_UP, LINK_REFUSE, LINK_SWEEP});
    assign connect_status_o[agent] = (link_q[agent] != LINK_DOWN);
    assign connect_busy_o[agent] = !(link_q[agent] inside {LINK_UP, LINK_DOWN}) ||
        (connect_ctrl_i[agent] != connect_status_o[agent]);
    assign walk_absent_o[agent] = (link_q[agent] == LINK_DOWN) || removing[agent];

    `NHN_ASSERT(a_link_drain_quiet_owner, (link_q[agent] == LINK_DRAIN) |-> !trk_owner[agent])
    `NHN_ASSERT(a_link_last_in_range, 32'(last_q[agent]) < SfSets)
  end

  assign walk_valid_o   = (sweeping != '0) && init_done_i;
  assign walk_set_o     = set_q;
  assign walk_remove_o  = removing;
  assign sweep_active_o = (removing != '0);

  // checks
  `NHN_INVARIANT(a_connect_set_range, 32'(set_q) < SfSets)
  `NHN_ASSERT(a_connect_drain_needs_masked, (drain_q != '0) |-> (removing != '0))
  `NHN_ASSERT_KNOWN(a_connect_port_known, port_connected_o)

endmodule
