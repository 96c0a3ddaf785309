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

  // sweep engine, one batch of agents at a time
  sweep_state_e                 sweep_q;
  sweep_state_e                 sweep_d;
  agent_mask_t                  batch_q;
  set_t                         set_q;
  trk_mask_t                    drain_q;
  logic                         last_set;
  logic                         walk_go;
  agent_mask_t                  ready;

  link_state_e  [NumAgents-1:0] link_q;
  link_state_e  [NumAgents-1:0] link_d;

  for (genvar agent = 0; agent < NumAgents; agent++) begin : g_ready
    assign ready[agent] = (link_q[agent] == LINK_READY);
  end

  assign last_set = (32'(set_q) == SfSets - 1);
  assign walk_go  = walk_valid_o && walk_ready_i;

  always_comb begin
    sweep_d = sweep_q;
    unique case (sweep_q)
      SWEEP_IDLE: begin
        if (ready != '0) begin
          sweep_d = SWEEP_WALK;
        end
      end
      SWEEP_WALK: begin
        if (walk_go && last_set) begin
          sweep_d = SWEEP_MASK;
        end
      end
      SWEEP_MASK: sweep_d = SWEEP_SNAP;
      SWEEP_SNAP: sweep_d = SWEEP_DRAIN;
      SWEEP_DRAIN: begin
        // an error completion for a request sent during the sweep must leave before the
        // ports close, or it would reach the agent after a reconnect
        if ((drain_q == '0) && (((owed_q | rsp_out_busy_q) & batch_q) == '0)) begin
          sweep_d = SWEEP_CLEAR;
        end
      end
      SWEEP_CLEAR: sweep_d = SWEEP_IDLE;
      default: sweep_d = SWEEP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= SWEEP_IDLE;
      batch_q <= '0;
      set_q   <= '0;
      drain_q <= '0;
    end else begin
      sweep_q <= sweep_d;
      if ((sweep_q == SWEEP_IDLE) && (ready != '0)) begin
        batch_q <= ready;
        set_q   <= '0;
      end else if (sweep_q == SWEEP_CLEAR) begin
        batch_q <= '0;
      end
      if (walk_go) begin
        set_q <= last_set ? '0 : set_q + set_t'(1);
      end
      // The copy is taken in the first cycle with the batch masked, and the registered owed
      // snoops are read only from the next, so a snoop taken just before the mask dropped
      // is seen by one or the other. Trackers live then may still carry the batch's data.
      if (sweep_q == SWEEP_SNAP) begin
        drain_q <= trk_busy_i & ~trk_free_i;
      end else begin
        drain_q <= drain_q & ~trk_free_i;
      end
    end
  end

  assign walk_valid_o   = (sweep_q == SWEEP_WALK) && init_done_i;
  assign walk_set_o     = set_q;
  assign walk_remove_o  = batch_q;
  assign sweep_active_o = (sweep_q != SWEEP_IDLE);

  // link state per agent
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
            link_d[agent] = LINK_READY;
          end
        end
        LINK_READY: begin
          if (sweep_q == SWEEP_IDLE) begin
            link_d[agent] = LINK_SWEEP;
          end
        end
        LINK_SWEEP: begin
          if (sweep_q == SWEEP_MASK) begin
            link_d[agent] = LINK_DRAIN;
          end
        end
        LINK_DRAIN: begin
          if (sweep_q == SWEEP_CLEAR) begin
            link_d[agent] = LINK_DOWN;
          end
        end
        LINK_DOWN: begin
          if (connect_ctrl_i[agent]) begin
            link_d[agent] = LINK_UP;
          end
        end
        default: link_d[agent] = LINK_UP;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_q[agent] <= LINK_UP;
      end else begin
        link_q[agent] <= link_d[agent];
      end
    end

    assign req_open_o[agent] = (link_q[agent] == LINK_UP);
    assign port_connected_o[agent] = (link_q[agent] != LINK_DOWN);
    assign snoop_connected_o[agent] = !(link_q[agent] inside {LINK_DRAIN, LINK_DOWN});
    assign connect_status_o[agent] = (link_q[agent] != LINK_DOWN);
    assign connect_busy_o[agent] = !(link_q[agent] inside {LINK_UP, LINK_DOWN}) ||
        (connect_ctrl_i[agent] != connect_status_o[agent]);
    assign walk_absent_o[agent] = (link_q[agent] == LINK_DOWN) || batch_q[agent];

    `NHN_ASSERT(a_link_sweep_in_batch,
                (link_q[agent] inside {LINK_SWEEP, LINK_DRAIN}) == batch_q[agent])
    `NHN_ASSERT(a_link_drain_quiet_owner, (link_q[agent] == LINK_DRAIN) |-> !trk_owner[agent])
  end

  // checks
  `NHN_ASSERT(a_connect_walk_only_walking, walk_valid_o |-> (sweep_q == SWEEP_WALK))
  `NHN_ASSERT(a_connect_batch_nonempty, (sweep_q != SWEEP_IDLE) |-> (batch_q != '0))
  `NHN_ASSERT(a_connect_set_range, 32'(set_q) < SfSets)
  `NHN_ASSERT_KNOWN(a_connect_port_known, port_connected_o)

endmodule
