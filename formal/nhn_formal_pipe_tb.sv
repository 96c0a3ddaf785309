`include "nhn_assert.svh"

// Yosys checks a clocked assertion on the values sampled at the clock edge, one step late, so the
// proofs take the harness invariants as immediate assertions of the current step. Other tools
// read them as the concurrent assertions of NHN_INVARIANT.
`ifdef FORMAL
`define NHN_PIPE_INVARIANT(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end
`else
`define NHN_PIPE_INVARIANT(name, prop) `NHN_INVARIANT(name, prop)
`endif

// The request pipeline, with its SF array and hazard check, and the trackers of the formal
// build. Every other unit is replaced by free inputs, held only to the rules listed under
// input rules below.
module nhn_formal_pipe_tb
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ingress
    input logic                new_valid_i,
    input req_t                new_req_i,
    input logic [ReqSlotW-1:0] new_slot_i,
    input logic                new_needs_trk_i,

    // control
    input agent_mask_t connected_i,
    input logic        walk_valid_i,
    input set_t        walk_set_i,
    input agent_mask_t walk_remove_i,
    input agent_mask_t walk_absent_i,

    // RSP_IN and RSP_OUT
    input agent_mask_t                ack_held_i,
    input agent_mask_t                evict_comp_sent_i,
    input logic        [RspLanes-1:0] ack_valid_i,
    input rsp_lane_t   [RspLanes-1:0] ack_lane_i,
    input logic                       rsp_ready_i,

    // snoop unit
    input logic                        snp_ready_i,
    input trk_mask_t                   snp_done_i,
    input snp_sum_t  [NumTrackers-1:0] snp_sum_i,
    input trk_mask_t                   snp_unissued_i,

    // data path, data buffer and atomic unit
    input logic      dbuf_avail_i,
    input dbuf_t     dbuf_next_i,
    input logic      dbuf_gnt_i,
    input dbuf_t     dbuf_idx_i,
    input trk_mask_t dat_done_i,
    input trk_mask_t dat_write_i,
    input trk_mask_t opd_done_i,
    input trk_mask_t alu_done_i,
    input logic      alu_ready_i,
    input logic      cdata_ready_i,
    input logic      wdone_ready_i,

    // memory port
    input logic      ar_ready_i,
    input logic      wr_ready_i,
    input trk_mask_t rd_done_i,
    input trk_mask_t rd_err_i
);

  // pipeline
  logic                         init_done;
  logic                         new_ready;
  logic                         reent_offer_valid;
  trk_t                         reent_trk;
  pipe_kind_e                   reent_kind;
  req_t                         reent_req;
  logic                         reent_ready;
  trk_mask_t                    trk_busy_view;
  trk_mask_t                    trk_entry_busy;
  trk_mask_t                    trk_evict_view;
  logic                         alloc_valid;
  trk_t                         alloc_trk;
  req_t                         alloc_req;
  line_t      [NumTrackers-1:0] trk_line_view;
  trk_mask_t                    trk_way_valid;
  way_t       [NumTrackers-1:0] trk_way;
  trk_mask_t                    trk_has_succ;
  trk_mask_t                    trk_free;
  trk_mask_t                    trk_open;
  trk_mask_t                    trk_ack_wait;
  trk_route_t [NumTrackers-1:0] trk_route;
  src_t       [NumTrackers-1:0] trk_src;
  logic                         act_valid;
  pipe_act_t                    act;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk_src
    assign trk_src[t] = trk_route[t].src;
  end

  nhn_req_pipe u_req_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .connected_i       (connected_i),
      .walk_valid_i      (walk_valid_i),
      .walk_set_i        (walk_set_i),
      .walk_remove_i     (walk_remove_i),
      .walk_absent_i     (walk_absent_i),
      .walk_ready_o      (),
      .new_valid_i       (new_valid_i),
      .new_req_i         (new_req_i),
      .new_slot_i        (new_slot_i),
      .new_needs_trk_i   (new_needs_trk_i),
      .new_ready_o       (new_ready),
      .sf_bank_busy_o    (),
      .reent_valid_i     (reent_offer_valid),
      .reent_trk_i       (reent_trk),
      .reent_kind_i      (reent_kind),
      .reent_req_i       (reent_req),
      .reent_ready_o     (reent_ready),
      .trk_busy_i        (trk_busy_view),
      .trk_entry_busy_i  (trk_entry_busy),
      .trk_evict_i       (trk_evict_view),
      .alloc_valid_o     (alloc_valid),
      .alloc_trk_o       (alloc_trk),
      .alloc_req_o       (alloc_req),
      .trk_line_i        (trk_line_view),
      .trk_way_valid_i   (trk_way_valid),
      .trk_way_i         (trk_way),
      .trk_has_succ_i    (trk_has_succ),
      .trk_free_i        (trk_free),
      .trk_src_i         (trk_src),
      .trk_open_i        (trk_open),
      .trk_ack_wait_i    (trk_ack_wait),
      .ack_held_i        (ack_held_i),
      .evict_comp_sent_i (evict_comp_sent_i),
      .dbuf_avail_i      (dbuf_avail_i),
      .dbuf_next_i       (dbuf_next_i),
      .dbuf_alloc_o      (),
      .act_valid_o       (act_valid),
      .act_o             (act),
      .ar_valid_o        (),
      .ar_trk_o          (),
      .p3_ar_valid_o     (),
      .p3_ar_trk_o       (),
      .p3_ar_line_o      (),
      .snp_valid_o       (),
      .snp_o             (),
      .evict_comp_valid_o(),
      .evict_comp_o      (),
      .evict_done_o      (),
      .evict_done_src_o  (),
      .evict_done_slot_o (),
      .evict_bounce_o    (),
      .refuse_o          (),
      .refuse_src_o      (),
      .refuse_addr_o     (),
      .pass_o            ()
  );

  nhn_trackers u_trackers (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid),
      .alloc_trk_i       (alloc_trk),
      .alloc_req_i       (alloc_req),
      .act_valid_i       (act_valid),
      .act_i             (act),
      .trk_busy_o        (trk_busy_view),
      .trk_entry_busy_o  (trk_entry_busy),
      .trk_evict_o       (trk_evict_view),
      .trk_line_o        (trk_line_view),
      .trk_way_valid_o   (trk_way_valid),
      .trk_way_o         (trk_way),
      .trk_has_succ_o    (trk_has_succ),
      .trk_free_o        (trk_free),
      .trk_open_o        (trk_open),
      .trk_ack_wait_o    (trk_ack_wait),
      .trk_route_o       (trk_route),
      .free_count_o      (),
      .class_count_o     (),
      .evict_count_o     (),
      .drain_count_o     (),
      .late_take_o       (),
      .reent_valid_o     (reent_offer_valid),
      .reent_trk_o       (reent_trk),
      .reent_kind_o      (reent_kind),
      .reent_req_o       (reent_req),
      .reent_ready_i     (reent_ready),
      .ar_valid_o        (),
      .ar_trk_o          (),
      .ar_ready_i        (ar_ready_i),
      .wr_valid_o        (),
      .wr_o              (),
      .wr_ready_i        (wr_ready_i),
      .snp_valid_o       (),
      .snp_o             (),
      .snp_ready_i       (snp_ready_i),
      .rsp_valid_o       (),
      .rsp_o             (),
      .rsp_ready_i       (rsp_ready_i),
      .dbuf_req_o        (),
      .dbuf_gnt_i        (dbuf_gnt_i),
      .dbuf_idx_i        (dbuf_idx_i),
      .dbuf_release_o    (),
      .dbuf_release_idx_o(),
      .alu_valid_o       (),
      .alu_o             (),
      .alu_ready_i       (alu_ready_i),
      .cdata_valid_o     (),
      .cdata_o           (),
      .cdata_ready_i     (cdata_ready_i),
      .wdone_valid_o     (),
      .wdone_o           (),
      .wdone_ready_i     (wdone_ready_i),
      .snp_done_i        (snp_done_i),
      .snp_sum_i         (snp_sum_i),
      .snp_unissued_i    (snp_unissued_i),
      .ack_valid_i       (ack_valid_i),
      .ack_lane_i        (ack_lane_i),
      .dat_done_i        (dat_done_i),
      .dat_write_i       (dat_write_i),
      .rd_done_i         (rd_done_i),
      .rd_err_i          (rd_err_i),
      .opd_done_i        (opd_done_i),
      .alu_done_i        (alu_done_i),
      .err_valid_o       (),
      .err_o             (),
      .err_num_o         ()
  );

  // SF shadow, written by the posted writes of P4
  sf_set_words_t sf_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sf_q <= '0;
    end else if (u_req_pipe.u_sf_array.wr_valid_i) begin
      sf_q <= u_req_pipe.u_sf_array.wr_words_i;
    end
  end

  // tracker view
  trk_phase_e [NumTrackers-1:0] trk_phase;
  line_t      [NumTrackers-1:0] trk_line;
  trk_mask_t                    trk_evict;
  trk_mask_t                    trk_refused;
  req_t       [NumTrackers-1:0] trk_req;

  trk_mask_t                    copy_valid;
  way_t       [NumTrackers-1:0] copy_way;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk_view
    assign copy_valid[t] = u_trackers.g_entry[t].u_entry.pin_valid_q;
    assign copy_way[t] = u_trackers.g_entry[t].u_entry.pin_way_q;
    assign trk_phase[t] = u_trackers.phase[t];
    assign trk_line[t] = u_trackers.line[t];
    assign trk_evict[t] = u_trackers.g_entry[t].u_entry.evict_q;
    assign trk_req[t] = u_trackers.g_entry[t].u_entry.req_q;
  end

  assign trk_refused = u_trackers.refused;

  // pipeline and tracker invariants
  localparam int unsigned Stages = 4;

  logic       [       Stages:1] stage_valid;
  pipe_kind_e [       Stages:1] stage_kind;
  logic       [       Stages:1] stage_has_trk;
  trk_t       [       Stages:1] stage_trk;
  line_t      [       Stages:1] stage_line;
  logic       [       Stages:1] stage_new;
  trk_mask_t  [       Stages:1] stage_tails;
  trk_mask_t  [       Stages:1] stage_own;
  logic       [       Stages:1] stage_phase_ok;
  logic       [       Stages:1] stage_alone;
  trk_mask_t                    trk_busy;
  trk_mask_t                    trk_staged;
  trk_mask_t                    has_succ;
  trk_mask_t                    pin_valid;
  way_t       [NumTrackers-1:0] pin_way;
  trk_mask_t                    p2_chain;
  trk_mask_t                    p3_chain;
  logic                         p4_chains;
  logic                         reent_valid;
  trk_t                         reent_idx;
  logic                         reent_held_ok;
  logic                         reent_offer_ok;
  logic       [            1:0] chain_off_line;
  trk_mask_t                    unpinned;

  assign trk_busy = u_trackers.busy;
  assign has_succ = u_trackers.has_succ;
  assign pin_valid = u_trackers.pin_valid;
  assign pin_way = u_trackers.pin_way;
  assign p2_chain = u_req_pipe.u_hazard.p2_chain_q;
  assign p3_chain = u_req_pipe.u_hazard.p3_chain_q;
  assign p4_chains = u_req_pipe.p4_act_q.act inside {ACT_CHAIN, ACT_BOUNCE, ACT_REFUSE};
  assign reent_valid = u_trackers.u_reent.valid_q;
  assign reent_idx = u_trackers.u_reent.idx_q;
  assign reent_held_ok = !reent_valid || u_trackers.reent_want[reent_idx];
  assign reent_offer_ok = !reent_valid ||
      (u_trackers.u_reent.offer_q == u_trackers.reent_offer[reent_idx]);

  for (genvar s = 1; s <= Stages; s++) begin : g_stage
    trk_mask_t own;

    assign stage_valid[s] = u_req_pipe.stage_valid_q[s];
    assign stage_kind[s] = u_req_pipe.stage_kind_q[s];
    assign stage_has_trk[s] = u_req_pipe.stage_has_trk_q[s];
    assign stage_trk[s] = u_req_pipe.stage_trk_q[s];
    assign stage_line[s] = addr_line(u_req_pipe.stage_req_q[s].addr);
    assign stage_new[s] = stage_valid[s] && (stage_kind[s] == PIPE_NEW);
    assign own = stage_has_trk[s] ? trk_mask_t'(1) << stage_trk[s] : '0;
    assign stage_own[s] = own;

    always_comb begin
      stage_tails[s] = '0;
      stage_alone[s] = 1'b1;
      for (int t = 0; t < NumTrackers; t++) begin
        if (trk_busy[t] && (trk_line[t] == stage_line[s]) && !own[t]) begin
          stage_tails[s][t] = !has_succ[t] && !trk_refused[t];
        end
        if ((trk_busy[t] || u_trackers.free_pulse[t]) && (trk_line[t] == stage_line[s]) &&
            !own[t]) begin
          stage_alone[s] = stage_alone[s] && ((trk_phase[t] == TRK_CHAIN) || trk_refused[t]);
        end
      end
    end

    assign stage_phase_ok[s] = !(stage_valid[s] && stage_has_trk[s]) ||
        (((s == 1) && (stage_kind[s] == PIPE_NEW)) ? (trk_phase[stage_trk[s]] == TRK_IDLE) :
                                                      (trk_phase[stage_trk[s]] == TRK_PASS));

    logic line_ok;
    logic walk_ok;
    logic fresh_ok;
    logic reentry_ok;

    assign line_ok = !(stage_valid[s] && stage_has_trk[s] &&
                       (trk_phase[stage_trk[s]] == TRK_PASS)) ||
        (trk_line[stage_trk[s]] == stage_line[s]);
    assign walk_ok = !(stage_valid[s] && (stage_kind[s] == PIPE_WALK)) || !stage_has_trk[s];
    assign fresh_ok = !(stage_new[s] && stage_has_trk[s] && (s > 1)) || !has_succ[stage_trk[s]];
    assign reentry_ok = !(stage_valid[s] && (stage_kind[s] inside {PIPE_WAKE, PIPE_REPLAY})) ||
        stage_alone[s];

    `NHN_PIPE_INVARIANT(i_stage_phase, stage_phase_ok[s])
    `NHN_PIPE_INVARIANT(i_stage_line, line_ok)
    `NHN_PIPE_INVARIANT(i_walk_untracked, walk_ok)
    `NHN_PIPE_INVARIANT(i_stage_trackerless,
                        !stage_valid[s] || stage_has_trk[s] ||
                   (stage_kind[s] == PIPE_WALK) || (stage_new[s] &&
                   (u_req_pipe.stage_req_q[s].opcode == REQ_EVICT)))
    `NHN_PIPE_INVARIANT(i_new_no_successor, fresh_ok)
    `NHN_PIPE_INVARIANT(i_reentry_alone, reentry_ok)
  end

  always_comb begin
    trk_staged = '0;
    for (int s = 1; s <= Stages; s++) begin
      if (stage_valid[s] && stage_has_trk[s] && !((s == 1) && (stage_kind[s] == PIPE_NEW))) begin
        trk_staged[stage_trk[s]] = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk_staged
    `NHN_PIPE_INVARIANT(i_pass_staged, (trk_phase[t] != TRK_PASS) || trk_staged[t])
  end

  for (genvar s = 2; s <= Stages; s++) begin : g_stage_req
    `NHN_PIPE_INVARIANT(i_stage_req,
                        !(stage_valid[s] && stage_has_trk[s] && (trk_phase[stage_trk[s]] == TRK_PASS)) ||
                   (u_req_pipe.stage_req_q[s] == trk_req[stage_trk[s]]))
  end

  always_comb begin
    chain_off_line = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (trk_busy[t] && (trk_line[t] != stage_line[2]) && p2_chain[t]) begin
        chain_off_line[0] = 1'b1;
      end
      if (trk_busy[t] && (trk_line[t] != stage_line[3]) && p3_chain[t]) begin
        chain_off_line[1] = 1'b1;
      end
    end
  end

  // every chain ends in a tracker that is not chained
  trk_mask_t chain_looped;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      automatic trk_t walk = trk_t'(t);
      for (int step = 0; step < NumTrackers; step++) begin
        if (trk_busy[walk] && (trk_phase[walk] == TRK_CHAIN)) begin
          walk = u_trackers.pred[walk];
        end
      end
      chain_looped[t] = trk_busy[walk] && (trk_phase[walk] == TRK_CHAIN);
    end
  end

  `NHN_PIPE_INVARIANT(i_chain_acyclic, chain_looped == '0)
  trk_mask_t p4_pred;

  assign p4_pred = (stage_valid[4] && (u_req_pipe.p4_act_q.act == ACT_CHAIN)) ?
      trk_mask_t'(1) << u_req_pipe.p4_act_q.pred : '0;

  `NHN_PIPE_INVARIANT(
      i_refused_alone,
      ((trk_busy | u_trackers.free_pulse) & trk_refused & (has_succ | p2_chain | p3_chain | p4_pred | trk_evict | copy_valid)) == '0)

  // A pass reads the set as the posted writes left it, and an executing or woken tracker pins its
  // way, as does a freeing one for its successor. The victim of an eviction left the set when its
  // way was taken, and a replay waits for a way because its line missed.
  trk_mask_t unlisted_held;

  always_comb begin
    unpinned = '0;
    unlisted_held = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      for (int w = 0; w < SfWays; w++) begin
        automatic sf_entry_t entry = word_entry(sf_q[w]);
        automatic logic held = (entry.state != SF_I) && (entry.tag == line_tag(trk_line[t]));
        automatic logic pinned = pin_valid[t] && (pin_way[t] == way_t'(w));
        if (((trk_busy[t] && (trk_phase[t] inside {TRK_EXEC, TRK_WAKE})) ||
             (u_trackers.free_pulse[t] && has_succ[t])) && !trk_evict[t] && !trk_refused[t] &&
            held && !pinned) begin
          unpinned[t] = 1'b1;
        end
        if (((trk_busy[t] && (trk_evict[t] || (trk_phase[t] inside {TRK_PARK, TRK_REPLAY}))) ||
             (u_trackers.free_pulse[t] && trk_evict[t])) && held) begin
          unlisted_held[t] = 1'b1;
        end
      end
    end
  end

  // the pins that P2 and P3 hold cover every other live tracker
  logic [1:0] pin_missed;

  always_comb begin
    pin_missed = '0;
    for (int t = 0; t < NumTrackers; t++) begin
      if (stage_valid[2] && trk_busy[t] && !stage_own[2][t] && !u_req_pipe.u_hazard.p2_pin_q[t]) begin
        pin_missed[0] = 1'b1;
      end
      if (stage_valid[3] && trk_way_valid[t] && !stage_own[3][t] &&
          !u_req_pipe.u_hazard.p3_pinned_q[pin_way[t]]) begin
        pin_missed[1] = 1'b1;
      end
    end
  end

  `NHN_PIPE_INVARIANT(i_pins_held, pin_missed == '0)

  // A chained tracker's hidden pin is its predecessor's while that one executes or frees. Behind
  // a predecessor that has still to pass, the copy is brought up to date by that pass.
  trk_mask_t copy_stale;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      automatic trk_t pred = u_trackers.pred[t];
      copy_stale[t] = trk_busy[t] && (trk_phase[t] == TRK_CHAIN) &&
          ((trk_busy[pred] && (trk_phase[pred] == TRK_EXEC)) || u_trackers.free_pulse[pred]) &&
          ((copy_valid[t] != pin_valid[pred]) || (pin_valid[pred] && (copy_way[t] != pin_way[pred])));
    end
  end

  `NHN_PIPE_INVARIANT(i_pin_copy, copy_stale == '0)

  // a line has at most one valid entry
  logic sf_twice;

  always_comb begin
    sf_twice = 1'b0;
    for (int w = 0; w < SfWays; w++) begin
      for (int other = w + 1; other < SfWays; other++) begin
        if ((word_entry(
                sf_q[w]
            ).state != SF_I) && (word_entry(
                sf_q[other]
            ).state != SF_I) && (word_entry(
                sf_q[w]
            ).tag == word_entry(
                sf_q[other]
            ).tag)) begin
          sf_twice = 1'b1;
        end
      end
    end
  end

  `NHN_PIPE_INVARIANT(i_sf_unique, !sf_twice)

  // P4 against the set as it stands before the write of P4
  logic [3:0] p4_wrong;

  always_comb begin
    automatic pipe_act_t act4 = u_req_pipe.p4_act_q;
    automatic logic walk4 = (stage_kind[4] == PIPE_WALK);
    automatic logic write4 = u_req_pipe.p4_sf_write_q;
    p4_wrong = '0;
    if (stage_valid[4]) begin
      if ((walk4 || (act4.act inside {ACT_CHAIN, ACT_REFUSE, ACT_BOUNCE, ACT_REPLAY})) &&
          (act4.way_valid || act4.evict_valid)) begin
        p4_wrong[0] = 1'b1;
      end
      if (walk4 ? !write4 : (write4 != act4.way_valid)) begin
        p4_wrong[0] = 1'b1;
      end
      if (!(act4.act inside {ACT_EXECUTE, ACT_CHAIN, ACT_REPLAY, ACT_COMPLETE, ACT_BOUNCE,
                             ACT_REFUSE}) || ((act4.act == ACT_BOUNCE) && act4.has_trk)) begin
        p4_wrong[0] = 1'b1;
      end
      for (int w = 0; w < SfWays; w++) begin
        automatic sf_entry_t next = word_entry(u_req_pipe.p4_words_q[w]);
        automatic sf_entry_t now = word_entry(sf_q[w]);
        if (write4 && walk4 && ((next.tag != now.tag) ||
                                ((next.state != SF_I) && (now.state == SF_I)))) begin
          p4_wrong[1] = 1'b1;
        end
        if (write4 && !walk4 && (way_t'(w) == act4.way) && (next.tag != line_tag(
                stage_line[4]
            ))) begin
          p4_wrong[2] = 1'b1;
        end
        if (write4 && !walk4 && (way_t'(w) != act4.way) && (next != now)) begin
          p4_wrong[2] = 1'b1;
        end
      end
      if (act4.evict_valid) begin
        automatic sf_entry_t victim = word_entry(sf_q[act4.way]);
        if ((victim.state == SF_I) || (make_line(
                victim.tag, set_t'(0)
            ) != act4.evict_line) || trk_busy[act4.evict_trk]) begin
          p4_wrong[3] = 1'b1;
        end
        for (int t = 0; t < NumTrackers; t++) begin
          if (trk_way_valid[t] && (pin_way[t] == act4.way) && !stage_own[4][t]) begin
            p4_wrong[3] = 1'b1;
          end
        end
      end
      if (act4.has_trk && !stage_has_trk[4] &&
          (trk_busy[act4.trk] || (act4.act != ACT_CHAIN))) begin
        p4_wrong[3] = 1'b1;
      end
      if (stage_has_trk[4] && !(act4.has_trk && (act4.trk == stage_trk[4]))) begin
        p4_wrong[3] = 1'b1;
      end
      if (act4.evict_valid && (act4.evict_trk == act4.trk)) begin
        p4_wrong[3] = 1'b1;
      end
      if ((act4.act == ACT_CHAIN) && act4.has_trk && ((act4.pred == act4.trk) ||
          (trk_line[act4.pred] != stage_line[4]) || !(u_trackers.free_pulse[act4.pred] ||
          (trk_busy[act4.pred] && !has_succ[act4.pred] && !trk_refused[act4.pred])) ||
          ((stage_tails[4] & ~(trk_mask_t'(1) << act4.pred)) != '0))) begin
        p4_wrong[3] = 1'b1;
      end
    end
  end

  `NHN_PIPE_INVARIANT(i_p4_set, p4_wrong == '0)

  sf_set_words_t sf_stored;
  logic          sf_buffered;

  for (genvar w = 0; w < SfWays; w++) begin : g_sf_stored
    assign sf_stored[w] = u_req_pipe.u_sf_array.g_bank[0].u_bank.g_way[w].u_ram.g_flops.mem_q[0];
  end

  assign sf_buffered = (u_req_pipe.u_sf_array.g_bank[0].u_bank.count_q != '0);

  `NHN_PIPE_INVARIANT(
      i_sf_stored,
      !init_done || ((u_req_pipe.u_sf_array.g_bank[0].u_bank.count_q <= 1) && (u_req_pipe.u_sf_array.g_bank[0].u_bank.buf_valid_q == (sf_buffered ? 2'b1 << u_req_pipe.u_sf_array.g_bank[0].u_bank.head_q : 2'b0)) && (sf_buffered ? (u_req_pipe.u_sf_array.g_bank[0].u_bank.buf_words_q[u_req_pipe.u_sf_array.g_bank[0].u_bank.head_q] == sf_q) : (sf_stored == sf_q))))
  `NHN_PIPE_INVARIANT(i_read_p2, !stage_valid[2] || (u_req_pipe.p2_words == sf_q))
  `NHN_PIPE_INVARIANT(i_read_current, !stage_valid[3] || (u_req_pipe.p3_words_q == sf_q))
  `NHN_PIPE_INVARIANT(i_chain_line, chain_off_line == '0)
  `NHN_PIPE_INVARIANT(i_exec_pinned, unpinned == '0)
  `NHN_PIPE_INVARIANT(i_unlisted, unlisted_held == '0)
  `NHN_PIPE_INVARIANT(i_reentry_held, reent_held_ok)
  `NHN_PIPE_INVARIANT(i_reentry_offer, reent_offer_ok)
  `NHN_PIPE_INVARIANT(i_init_quiet, init_done || ((stage_valid == '0) && (trk_busy == '0)))
  `NHN_PIPE_INVARIANT(
      i_second_at_p2,
      stage_new[2] || !((u_req_pipe.u_hazard.p2_second_q != '0) || u_req_pipe.u_hazard.p2_evict_second_q))
  `NHN_PIPE_INVARIANT(i_second_at_p3, stage_new[3] || !u_req_pipe.u_hazard.p3_second_q)
  `NHN_PIPE_INVARIANT(i_chain_at_p2, stage_new[2] || (p2_chain == '0))
  `NHN_PIPE_INVARIANT(i_chain_at_p3, stage_new[3] || (p3_chain == '0))
  `NHN_PIPE_INVARIANT(i_chain_not_own,
                      ((p2_chain & stage_own[2]) == '0) && ((p3_chain & stage_own[3]) == '0))
  `NHN_PIPE_INVARIANT(i_chain_tail_p2, (p2_chain & trk_busy & has_succ) == '0)
  `NHN_PIPE_INVARIANT(i_chain_tail_p3, (p3_chain & trk_busy & has_succ) == '0)
  `NHN_PIPE_INVARIANT(i_tails_at_p2, !stage_new[2] || ((stage_tails[2] & ~p2_chain) == '0))
  `NHN_PIPE_INVARIANT(i_tails_at_p3, !stage_new[3] || ((stage_tails[3] & ~p3_chain) == '0))
  `NHN_PIPE_INVARIANT(i_tails_at_p4, !stage_new[4] || (stage_tails[4] == '0) || p4_chains)

  // property
  logic one_active;

  always_comb begin
    one_active = 1'b1;
    for (int i = 0; i < NumTrackers; i++) begin
      for (int j = i + 1; j < NumTrackers; j++) begin
        if ((trk_phase[i] == TRK_EXEC) && (trk_phase[j] == TRK_EXEC) && !trk_refused[i] &&
            !trk_refused[j] && (trk_line[i] == trk_line[j])) begin
          one_active = 1'b0;
        end
      end
    end
  end

  // cases the proof must reach under the input rules
  logic chain_on_head;
  logic evict_beside;
  logic refused_beside;
  logic woken_pass;

  always_comb begin
    chain_on_head  = 1'b0;
    evict_beside   = 1'b0;
    refused_beside = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      for (int other = 0; other < NumTrackers; other++) begin
        if ((other != t) && trk_busy[t] && trk_busy[other] && (trk_phase[t] == TRK_EXEC)) begin
          chain_on_head = chain_on_head || ((trk_phase[other] == TRK_CHAIN) &&
                                            (u_trackers.pred[other] == trk_t'(t)) &&
                                            !trk_evict[t]);
          evict_beside = evict_beside || (trk_evict[t] && (trk_phase[other] == TRK_EXEC) &&
                                          !trk_evict[other]);
          refused_beside = refused_beside || (trk_refused[t] && (trk_line[t] == trk_line[other]));
        end
      end
    end
  end

  assign woken_pass = stage_valid[4] && (stage_kind[4] == PIPE_WAKE);

`ifdef FORMAL
  logic past_valid_q = 1'b0;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // input rules
  always_comb begin
    assume (rst_ni == past_valid_q);
    if (rst_ni) begin
      assume (!(new_valid_i && new_ready && !new_needs_trk_i && (new_req_i.opcode != REQ_EVICT)));
      assume (32'(walk_set_i) < SfSets);
      f_one_active : assert (one_active);
      f_chain_on_head : cover (chain_on_head);
      f_evict_beside : cover (evict_beside);
      f_refused_beside : cover (refused_beside);
      f_woken_pass : cover (woken_pass);
    end
  end
`else
  `NHN_ASSERT(a_formal_one_active, one_active)
`endif

endmodule
