`include "nhn_assert.svh"

module nhn_trackers
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // allocation at P1 and decision at P4
    input  logic                                 alloc_valid_i,
    input  trk_t                                 alloc_trk_i,
    input  req_t                                 alloc_req_i,
    input  logic                                 act_valid_i,
    input  pipe_act_t                            act_i,
    // view for the pipeline
    output trk_mask_t                            trk_busy_o,
    output trk_mask_t                            trk_entry_busy_o,
    output trk_mask_t                            trk_evict_o,
    output line_t      [NumTrackers-1:0]         trk_line_o,
    output trk_mask_t                            trk_way_valid_o,
    output way_t       [NumTrackers-1:0]         trk_way_o,
    output trk_mask_t                            trk_has_succ_o,
    output trk_mask_t                            trk_free_o,
    output trk_mask_t                            trk_open_o,
    output trk_mask_t                            trk_ack_wait_o,
    // view for the data path
    output trk_route_t [NumTrackers-1:0]         trk_route_o,
    // accounting for the ingress
    output logic       [         TrkW:0]         free_count_o,
    output logic       [ NumClasses-1:0][TrkW:0] class_count_o,
    output logic       [         TrkW:0]         evict_count_o,
    output logic       [         TrkW:0]         drain_count_o,
    output logic                                 late_take_o,
    // re-entry into P0
    output logic                                 reent_valid_o,
    output trk_t                                 reent_trk_o,
    output pipe_kind_e                           reent_kind_o,
    output req_t                                 reent_req_o,
    input  logic                                 reent_ready_i,
    // deferred memory read
    output logic                                 ar_valid_o,
    output trk_t                                 ar_trk_o,
    input  logic                                 ar_ready_i,
    // memory write, which takes a write-tracking entry
    output logic                                 wr_valid_o,
    output wr_req_t                              wr_o,
    input  logic                                 wr_ready_i,
    // deferred snoop
    output logic                                 snp_valid_o,
    output snp_req_t                             snp_o,
    input  logic                                 snp_ready_i,
    // responses to agents
    output logic                                 rsp_valid_o,
    output rspo_req_t                            rsp_o,
    input  logic                                 rsp_ready_i,
    // deferred data buffer allocation and release
    output logic                                 dbuf_req_o,
    input  logic                                 dbuf_gnt_i,
    input  dbuf_t                                dbuf_idx_i,
    output logic                                 dbuf_release_o,
    output dbuf_t                                dbuf_release_idx_o,
    // atomics: shared ALU and CompData
    output logic                                 alu_valid_o,
    output alu_req_t                             alu_o,
    input  logic                                 alu_ready_i,
    output logic                                 cdata_valid_o,
    output cdata_req_t                           cdata_o,
    input  logic                                 cdata_ready_i,
    // I/O write whose memory write was suppressed
    output logic                                 wdone_valid_o,
    output io_wdone_t                            wdone_o,
    input  logic                                 wdone_ready_i,
    // events
    input  trk_mask_t                            snp_done_i,
    input  snp_sum_t   [NumTrackers-1:0]         snp_sum_i,
    input  trk_mask_t                            snp_unissued_i,
    input  logic       [   RspLanes-1:0]         ack_valid_i,
    input  rsp_lane_t  [   RspLanes-1:0]         ack_lane_i,
    input  trk_mask_t                            dat_done_i,
    input  trk_mask_t                            dat_write_i,
    input  trk_mask_t                            rd_done_i,
    input  trk_mask_t                            rd_err_i,
    input  trk_mask_t                            opd_done_i,
    input  trk_mask_t                            alu_done_i,
    // protocol errors found here
    output logic                                 err_valid_o,
    output err_t                                 err_o,
    output err_num_t                             err_num_o
);


  `NHN_STATIC_ASSERT(g_count_tree, (NumTrackers > 1) && ((NumTrackers & (NumTrackers - 1)) == 0),
                     "the tracker count must be a power of two")

  // per-tracker state
  trk_mask_t                                    busy;
  trk_mask_t                                    evict;
  trk_mask_t                                    draining;
  trk_mask_t                                    free_soon;
  trk_phase_e   [NumTrackers-1:0]               phase;
  trk_t         [NumTrackers-1:0]               pred;
  class_t       [NumTrackers-1:0]               qos;
  src_t         [NumTrackers-1:0]               src;
  trk_mask_t                                    open;
  trk_mask_t                                    ack_wait;
  trk_mask_t                                    refused;
  trk_mask_t                                    pin_valid;
  way_t         [NumTrackers-1:0]               pin_way;
  trk_mask_t                                    has_succ;
  trk_mask_t                                    free_pulse;
  line_t        [NumTrackers-1:0]               line;
  trk_route_t   [NumTrackers-1:0]               route;
  set_hash_t    [NumTrackers-1:0]               set_hash;
  logic         [NumTrackers-1:0][RspLanes-1:0] ack_take;

  // requests and grants
  trk_mask_t                                    reent_want;
  reent_offer_t [NumTrackers-1:0]               reent_offer;
  trk_mask_t                                    reent_gnt;
  trk_mask_t                                    ar_want;
  trk_mask_t                                    ar_gnt;
  trk_mask_t                                    snp_want;
  snp_req_t     [NumTrackers-1:0]               snp_offer;
  trk_mask_t                                    snp_gnt;
  trk_mask_t                                    rsp_want;
  rspo_req_t    [NumTrackers-1:0]               rsp_offer;
  trk_mask_t                                    rsp_gnt;
  trk_mask_t                                    wr_want;
  wr_req_t      [NumTrackers-1:0]               wr_offer;
  trk_mask_t                                    wr_gnt;
  trk_mask_t                                    dbuf_want;
  trk_mask_t                                    dbuf_gnt;
  trk_mask_t                                    release_want;
  dbuf_t        [NumTrackers-1:0]               release_idx;
  trk_mask_t                                    release_gnt;
  trk_mask_t                                    alu_want;
  alu_req_t     [NumTrackers-1:0]               alu_offer;
  trk_mask_t                                    alu_gnt;
  trk_mask_t                                    cdata_want;
  cdata_req_t   [NumTrackers-1:0]               cdata_offer;
  trk_mask_t                                    cdata_gnt;
  trk_mask_t                                    wdone_want;
  io_wdone_t    [NumTrackers-1:0]               wdone_offer;
  trk_mask_t                                    wdone_gnt;

  // broadcasts
  logic                                         act_pred_gone;
  set_hash_t                                    freed_sets;
  logic                                         evict_freed;
  trk_mask_t                                    act_alloc;
  trk_mask_t                                    alloc_mask;
  trk_t         [   RspLanes-1:0]               ack_trk;
  agent_t       [   RspLanes-1:0]               ack_agent;

  assign act_pred_gone = free_pulse[act_i.pred] || !busy[act_i.pred];

  for (genvar hash = 0; hash < SetHashes; hash++) begin : g_freed_sets
    trk_mask_t in_set;
    for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_trk
      assign in_set[trk] = set_hash[trk][hash];
    end
    assign freed_sets[hash] = |(free_pulse & in_set);
  end
  assign evict_freed = |(free_pulse & evict);

  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_ack_lane
    assign ack_trk[lane]   = ack_lane_i[lane].flit.trk;
    assign ack_agent[lane] = ack_lane_i[lane].agent;
    `NHN_ASSERT_NEVER(a_ack_opcode,
                      ack_valid_i[lane] && (ack_lane_i[lane].flit.opcode != RSPI_COMP_ACK))
  end

  // tracker entries
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_entry
    nhn_tracker_entry #(
        .Index(trk)
    ) u_entry (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .alloc_valid_i       (alloc_valid_i),
        .alloc_trk_i         (alloc_trk_i),
        .alloc_req_i         (alloc_req_i),
        .act_valid_i         (act_valid_i),
        .act_i               (act_i),
        .act_pred_gone_i     (act_pred_gone),
        .act_pred_pin_valid_i(pin_valid[act_i.pred]),
        .act_pred_pin_way_i  (pin_way[act_i.pred]),
        .free_all_i          (free_pulse),
        .freed_sets_i        (freed_sets),
        .evict_freed_i       (evict_freed),
        .snp_done_i          (snp_done_i[trk]),
        .snp_sum_i           (snp_sum_i[trk]),
        .snp_unissued_i      (snp_unissued_i[trk]),
        .ack_valid_i         (ack_valid_i),
        .ack_trk_i           (ack_trk),
        .ack_agent_i         (ack_agent),
        .ack_take_o          (ack_take[trk]),
        .dat_done_i          (dat_done_i[trk]),
        .dat_write_i         (dat_write_i[trk]),
        .rd_done_i           (rd_done_i[trk]),
        .rd_err_i            (rd_err_i[trk]),
        .opd_done_i          (opd_done_i[trk]),
        .alu_done_i          (alu_done_i[trk]),
        .reent_gnt_i         (reent_gnt[trk]),
        .ar_gnt_i            (ar_gnt[trk]),
        .snp_gnt_i           (snp_gnt[trk]),
        .rsp_gnt_i           (rsp_gnt[trk]),
        .wr_gnt_i            (wr_gnt[trk]),
        .dbuf_gnt_i          (dbuf_gnt[trk]),
        .dbuf_idx_i          (dbuf_idx_i),
        .release_gnt_i       (release_gnt[trk]),
        .alu_gnt_i           (alu_gnt[trk]),
        .cdata_gnt_i         (cdata_gnt[trk]),
        .wdone_gnt_i         (wdone_gnt[trk]),
        .reent_want_o        (reent_want[trk]),
        .reent_o             (reent_offer[trk]),
        .ar_want_o           (ar_want[trk]),
        .snp_want_o          (snp_want[trk]),
        .snp_o               (snp_offer[trk]),
        .rsp_want_o          (rsp_want[trk]),
        .rsp_o               (rsp_offer[trk]),
        .wr_want_o           (wr_want[trk]),
        .wr_o                (wr_offer[trk]),
        .dbuf_want_o         (dbuf_want[trk]),
        .release_want_o      (release_want[trk]),
        .release_idx_o       (release_idx[trk]),
        .alu_want_o          (alu_want[trk]),
        .alu_o               (alu_offer[trk]),
        .cdata_want_o        (cdata_want[trk]),
        .cdata_o             (cdata_offer[trk]),
        .wdone_want_o        (wdone_want[trk]),
        .wdone_o             (wdone_offer[trk]),
        .busy_o              (busy[trk]),
        .drain_o             (draining[trk]),
        .free_soon_o         (free_soon[trk]),
        .evict_o             (evict[trk]),
        .phase_o             (phase[trk]),
        .pred_o              (pred[trk]),
        .line_o              (line[trk]),
        .qos_o               (qos[trk]),
        .src_o               (src[trk]),
        .open_o              (open[trk]),
        .ack_wait_o          (ack_wait[trk]),
        .refused_o           (refused[trk]),
        .pin_valid_o         (pin_valid[trk]),
        .pin_way_o           (pin_way[trk]),
        .has_succ_o          (has_succ[trk]),
        .free_o              (free_pulse[trk]),
        .set_hash_o          (set_hash[trk]),
        .route_o             (route[trk])
    );
  end

  // view for the pipeline
  // Trackers taken at P4 count as busy at once, because P0 may allocate in the same cycle. A
  // chained pass that already holds its tracker is marked too, which changes nothing and keeps
  // a tracker lookup off the P0 ready path.
  always_comb begin
    act_alloc = '0;
    if (act_valid_i && act_i.evict_valid) begin
      act_alloc[act_i.evict_trk] = 1'b1;
    end
    if (act_valid_i && act_i.has_trk && (act_i.act == ACT_CHAIN)) begin
      act_alloc[act_i.trk] = 1'b1;
    end
  end

  // a tracker picked at P0 is written at P1 and counts as busy from then on
  assign alloc_mask = alloc_valid_i ? trk_mask_t'(1) << alloc_trk_i : '0;

  assign trk_busy_o       = busy | act_alloc | alloc_mask;
  assign trk_entry_busy_o = busy;
  assign trk_evict_o      = busy & evict;

  // a tracker taken at P4 shows its new line at once, because the P1 compare sees it as busy
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_line
    always_comb begin
      trk_line_o[trk] = line[trk];
      if (act_alloc[trk] && act_i.evict_valid && (act_i.evict_trk == trk_t'(trk))) begin
        trk_line_o[trk] = act_i.evict_line;
      end else if (act_alloc[trk]) begin
        trk_line_o[trk] = addr_line(act_i.req.addr);
      end
    end
  end

  // A tracker keeps its pin through its free cycle and its successor takes it over at the end of
  // that cycle, so the pin is shown under the freeing tracker while a successor waits for it.
  // Otherwise a pass whose P2 falls in the free cycle sees the way unpinned and can evict it.
  assign trk_way_valid_o = pin_valid & (busy | (free_pulse & has_succ));
  assign trk_way_o = pin_way;

  // A tracker shows the source of its own request from the cycle it counts as busy, so one
  // written at P1 shows it from P1 and one taken at P4 from P4. An eviction shows none.
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_route
    always_comb begin
      trk_route_o[trk] = route[trk];
      if (alloc_mask[trk]) begin
        trk_route_o[trk].src = alloc_req_i.src;
      end else if (act_alloc[trk] && act_i.evict_valid && (act_i.evict_trk == trk_t'(trk))) begin
        trk_route_o[trk].src = src_t'(NoSrc);
      end else if (act_alloc[trk]) begin
        trk_route_o[trk].src = act_i.req.src;
      end
    end
  end

  // a refused request's tracker is never a chain tail, so nothing waits behind it
  assign trk_has_succ_o = busy & (has_succ | refused);
  assign trk_free_o = free_pulse;
  assign trk_open_o = open;
  assign trk_ack_wait_o = ack_wait;

  // accounting for the ingress
  // The counts are registers, so no tracker state reaches the admission margins. Each is taken
  // from the trackers as they will be in the next cycle: those written at P1 and P4 are added,
  // and a tracker leaves the counts a cycle early when its CompAck frees it. A tracker that
  // frees in any other way stays in the busy, class and eviction counts for one more cycle,
  // which errs toward refusing, and a tracker that starts to drain is counted a cycle late.
  trk_mask_t                          chain_taken;
  trk_mask_t                          evict_taken;
  trk_mask_t                          held_next;
  trk_mask_t                          evict_next;
  trk_mask_t                          drain_next;
  trk_mask_t                          ack_any;
  logic      [        TrkW:0]         free_count_q;
  logic      [        TrkW:0]         evict_count_q;
  logic      [        TrkW:0]         drain_count_q;
  logic      [NumClasses-1:0][TrkW:0] class_count_q;
  logic                               late_take_q;

  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_ack_any
    assign ack_any[trk] = (ack_take[trk] != '0);
  end

  assign evict_taken = (act_valid_i && act_i.evict_valid) ? trk_mask_t'(1) << act_i.evict_trk : '0;
  assign chain_taken = act_alloc & ~evict_taken & ~busy;
  assign held_next   = (busy & ~free_soon) | alloc_mask | evict_taken | chain_taken;
  assign evict_next  = (busy & evict) | evict_taken;
  assign drain_next  = draining & ~ack_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q  <= (TrkW + 1)'(NumTrackers);
      evict_count_q <= '0;
      drain_count_q <= '0;
    end else begin
      free_count_q  <= count_trackers(~held_next);
      evict_count_q <= count_trackers(evict_next);
      drain_count_q <= count_trackers(drain_next);
    end
  end

  for (genvar class_idx = 0; class_idx < NumClasses; class_idx++) begin : g_class
    trk_mask_t in_class;
    for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_trk
      assign in_class[trk] =
          (busy[trk] && !free_soon[trk] && !evict[trk] && (qos[trk] == class_t'(class_idx))) ||
          (alloc_mask[trk] && (alloc_req_i.qos == class_t'(class_idx))) ||
          (chain_taken[trk] && (act_i.req.qos == class_t'(class_idx)));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        class_count_q[class_idx] <= '0;
      end else begin
        class_count_q[class_idx] <= count_trackers(in_class);
      end
    end
  end

  // A tracker taken at P4 is in the counts of the next cycle, but not in the margins the ingress
  // formed from this cycle's counts. The flag tells it to take one more tracker off them. An
  // eviction within the reserve leaves the margins unchanged, because the live evictions rise
  // with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_take_q <= 1'b0;
    end else begin
      late_take_q <= (chain_taken != '0) ||
          ((evict_taken != '0) && (evict_count_q >= (TrkW + 1)'(EvictReserve)));
    end
  end

  assign free_count_o  = free_count_q;
  assign class_count_o = class_count_q;
  assign evict_count_o = evict_count_q;
  assign drain_count_o = drain_count_q;
  assign late_take_o   = late_take_q;

`ifndef SYNTHESIS
  // registered counts against the entries, simulation only
  trk_mask_t free_soon_q;
  trk_mask_t draining_q;
  trk_mask_t late_free;
  trk_mask_t counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_soon_q <= '0;
      draining_q  <= '0;
    end else begin
      free_soon_q <= free_soon;
      draining_q  <= draining;
    end
  end

  assign late_free = free_pulse & ~free_soon_q;
  assign counted   = busy | late_free;

  `NHN_ASSERT(a_count_free, free_count_q == count_trackers(~counted))
  `NHN_ASSERT(a_count_evict, evict_count_q == count_trackers(counted & evict))
  `NHN_ASSERT(a_count_drain, drain_count_q == count_trackers(draining & draining_q))

  for (genvar class_idx = 0; class_idx < NumClasses; class_idx++) begin : g_class_check
    trk_mask_t in_class;
    for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_trk
      assign in_class[trk] = counted[trk] && !evict[trk] && (qos[trk] == class_t'(class_idx));
    end
    `NHN_ASSERT(a_count_class, class_count_q[class_idx] == count_trackers(in_class))
  end

  // shown sources, which hold for a tracker's whole busy life
  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_src_check
    `NHN_ASSERT(a_src_stable, trk_busy_o[trk] |=> !trk_busy_o[trk] || $stable(trk_route_o[trk].src))
    `NHN_ASSERT(
        a_src_evict,
        (busy[trk] && evict[trk]) || evict_taken[trk] |-> trk_route_o[trk].src == src_t'(NoSrc))
    `NHN_ASSERT(a_src_own,
                busy[trk] && !evict[trk] |-> trk_route_o[trk].src == g_entry[trk].u_entry.req_q.src)
  end
`endif

  // re-entry into P0
  reent_offer_t reent_out;

  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(reent_offer_t)
  ) u_reent (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (reent_want),
      .offer_i(reent_offer),
      .valid_o(reent_valid_o),
      .offer_o(reent_out),
      .ready_i(reent_ready_i),
      .gnt_o  (reent_gnt)
  );

  assign reent_trk_o  = reent_out.trk;
  assign reent_kind_o = reent_out.kind;
  assign reent_req_o  = reent_out.req;

  // responses to agents
  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(rspo_req_t)
  ) u_rsp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (rsp_want),
      .offer_i(rsp_offer),
      .valid_o(rsp_valid_o),
      .offer_o(rsp_o),
      .ready_i(rsp_ready_i),
      .gnt_o  (rsp_gnt)
  );

  // atomics to the shared ALU
  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(alu_req_t)
  ) u_alu (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (alu_want),
      .offer_i(alu_offer),
      .valid_o(alu_valid_o),
      .offer_o(alu_o),
      .ready_i(alu_ready_i),
      .gnt_o  (alu_gnt)
  );

  // atomic completions
  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(cdata_req_t)
  ) u_cdata (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (cdata_want),
      .offer_i(cdata_offer),
      .valid_o(cdata_valid_o),
      .offer_o(cdata_o),
      .ready_i(cdata_ready_i),
      .gnt_o  (cdata_gnt)
  );

  // suppressed I/O writes
  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(io_wdone_t)
  ) u_wdone (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (wdone_want),
      .offer_i(wdone_offer),
      .valid_o(wdone_valid_o),
      .offer_o(wdone_o),
      .ready_i(wdone_ready_i),
      .gnt_o  (wdone_gnt)
  );

  // deferred memory reads
  trk_mask_t ar_pick;

  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_ar_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ar_want),
      .advance_i(ar_ready_i),
      .gnt_o    (ar_pick),
      .idx_o    (ar_trk_o),
      .valid_o  (ar_valid_o)
  );

  assign ar_gnt = ar_ready_i ? ar_pick : '0;

  // deferred snoops
  nhn_trk_issue #(
      .Width  (NumTrackers),
      .offer_t(snp_req_t)
  ) u_snp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .want_i (snp_want),
      .offer_i(snp_offer),
      .valid_o(snp_valid_o),
      .offer_o(snp_o),
      .ready_i(snp_ready_i),
      .gnt_o  (snp_gnt)
  );

  // memory writes
  trk_mask_t wr_pick;
  trk_t      wr_idx;

  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_want),
      .advance_i(wr_ready_i),
      .gnt_o    (wr_pick),
      .idx_o    (wr_idx),
      .valid_o  (wr_valid_o)
  );

  assign wr_o   = wr_offer[wr_idx];
  assign wr_gnt = wr_ready_i ? wr_pick : '0;

  // data buffer requests
  trk_mask_t dbuf_pick;
  trk_t      unused_dbuf_idx;

  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_dbuf_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dbuf_want),
      .advance_i(dbuf_gnt_i),
      .gnt_o    (dbuf_pick),
      .idx_o    (unused_dbuf_idx),
      .valid_o  (dbuf_req_o)
  );

  assign dbuf_gnt = dbuf_gnt_i ? dbuf_pick : '0;

  // data buffer release, always taken
  trk_t release_pick_idx;

  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_release_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (release_want),
      .advance_i(1'b1),
      .gnt_o    (release_gnt),
      .idx_o    (release_pick_idx),
      .valid_o  (dbuf_release_o)
  );

  assign dbuf_release_idx_o = release_idx[release_pick_idx];

  // error log
  logic      [RspLanes-1:0] ack_taken;
  logic      [RspLanes-1:0] ack_bad;
  logic      [RspLanes-1:0] ack_bad_first;
  rsp_lane_t                ack_bad_lane;
  trk_mask_t                unused_rd_err_gnt;
  trk_t                     rd_err_idx;
  logic                     rd_err_any;
  logic                     err_valid_q;
  err_t                     err_q;
  logic                     err_valid_d;
  err_t                     err_d;

  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_ack_check
    trk_mask_t taken_by;
    for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_trk
      assign taken_by[trk] = ack_take[trk][lane];
    end
    assign ack_taken[lane] = |taken_by;
  end

  // a CompAck nobody expects: idle tracker, other agent or second copy
  assign ack_bad = ack_valid_i & ~ack_taken;
  assign ack_bad_first = ack_bad & (~ack_bad + RspLanes'(1));

  always_comb begin
    ack_bad_lane = '0;
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      if (ack_bad_first[lane]) begin
        ack_bad_lane = ack_lane_i[lane];
      end
    end
  end

  nhn_rr_arb #(
      .Width(NumTrackers)
  ) u_rd_err_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_err_i),
      .advance_i(1'b1),
      .gnt_o    (unused_rd_err_gnt),
      .idx_o    (rd_err_idx),
      .valid_o  (rd_err_any)
  );

  always_comb begin
    err_valid_d = 1'b0;
    err_d       = '0;
    if (ack_bad != '0) begin
      err_valid_d = 1'b1;
      err_d.kind  = ERR_BAD_ACK;
      err_d.src   = src_t'(ack_bad_lane.agent);
      err_d.addr  = {line[ack_bad_lane.flit.trk], LineOffW'(0)};
    end else if (rd_err_any) begin
      err_valid_d = 1'b1;
      err_d.kind  = ERR_MEM_READ;
      err_d.src   = src[rd_err_idx];
      err_d.addr  = {line[rd_err_idx], LineOffW'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= err_valid_d;
      err_q       <= err_d;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // every bad CompAck and read error is counted
  err_num_t err_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_num_q <= '0;
    end else begin
      err_num_q <= err_num_t'($countones(ack_bad)) + err_num_t'($countones(rd_err_i));
    end
  end

  assign err_num_o = err_num_q;

  // CompAck lanes carry no snoop result
  logic unused_ack_fields;
  always_comb begin
    unused_ack_fields = 1'b0;
    for (int unsigned lane = 0; lane < RspLanes; lane++) begin
      unused_ack_fields ^= ^{ack_lane_i[lane].flit.kept, ack_lane_i[lane].flit.fwded,
                             ack_lane_i[lane].flit.data_home, ack_lane_i[lane].flit.dirty};
    end
  end

  // invariants
  `NHN_ASSERT_NEVER(
      a_alloc_twice,
      alloc_valid_i && act_valid_i && act_i.evict_valid && (act_i.evict_trk == alloc_trk_i))
  `NHN_ASSERT_NEVER(
      a_event_idle,
      ((snp_done_i | dat_done_i | rd_done_i | rd_err_i | opd_done_i | alu_done_i) & ~busy) != '0)
  `NHN_ASSERT_NEVER(a_rd_err_without_done, (rd_err_i & ~rd_done_i) != '0)
  `NHN_ASSERT(
      a_chain_pred_live,
      act_valid_i && act_i.has_trk && (act_i.act == ACT_CHAIN) |-> free_pulse[act_i.pred] || (busy[act_i.pred] && (line[act_i.pred] == addr_line(
      act_i.req.addr))))

`ifndef SYNTHESIS
  // a woken successor holds exactly the pin its predecessor frees with
  trk_mask_t pin_copy_stale;

  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_pin_copy
    assign pin_copy_stale[trk] = busy[trk] && (phase[trk] == TRK_CHAIN) &&
        free_pulse[pred[trk]] && ((g_entry[trk].u_entry.pin_valid_q != pin_valid[pred[trk]]) ||
        (pin_valid[pred[trk]] && (g_entry[trk].u_entry.pin_way_q != pin_way[pred[trk]])));
  end

  `NHN_ASSERT_NEVER(a_pin_copy, pin_copy_stale != '0)
`endif

  // invariants for the unbounded proofs
`ifdef NHN_INVARIANTS
  trk_mask_t head;
  trk_mask_t chained;
  trk_mask_t tail;
  trk_mask_t successor;
  trk_mask_t headless;
  trk_mask_t anchor;
  logic      two_heads;
  logic      two_tails;
  logic      shared_pred;

  always_comb begin
    for (int trk = 0; trk < NumTrackers; trk++) begin
      head[trk] = busy[trk] && !evict[trk] && !refused[trk] &&
          (phase[trk] inside {TRK_EXEC, TRK_WAKE, TRK_PARK, TRK_REPLAY});
      chained[trk] = busy[trk] && (phase[trk] == TRK_CHAIN);
      tail[trk] = busy[trk] && !has_succ[trk] && !refused[trk] && (phase[trk] != TRK_PASS);
      // a chain hangs from a head, an eviction, or a tracker in its pass or free cycle
      anchor[trk] = head[trk] || free_pulse[trk] ||
          (busy[trk] && (phase[trk] inside {TRK_PASS, TRK_EXEC}));
    end

    successor = '0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      if (chained[trk]) begin
        successor[pred[trk]] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  // every pair of trackers
  always_comb begin
    headless    = chained;
    two_heads   = 1'b0;
    two_tails   = 1'b0;
    shared_pred = 1'b0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      for (int other = 0; other < NumTrackers; other++) begin
        if ((line[other] == line[trk]) && anchor[other]) begin
          headless[trk] = 1'b0;
        end
        if ((other > trk) && (line[other] == line[trk])) begin
          two_heads = two_heads || (head[trk] && head[other]);
          two_tails = two_tails || (tail[trk] && tail[other]);
        end
        if ((other > trk) && chained[trk] && chained[other] &&
            ((pred[trk] == pred[other]) ||
             ((pred[trk] == trk_t'(other)) && (pred[other] == trk_t'(trk))))) begin
          shared_pred = 1'b1;
        end
      end
    end
  end
`else
  // Simulation keys the same checks by line and by predecessor, because comparing every
  // pair of trackers costs 4,096 iterations a cycle in the large build.
  logic      head_seen  [line_t];
  logic      tail_seen  [line_t];
  logic      anchor_seen[line_t];
  trk_mask_t pred_taken;

  always_comb begin
    head_seen.delete();
    tail_seen.delete();
    anchor_seen.delete();
    two_heads = 1'b0;
    two_tails = 1'b0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      two_heads = two_heads || (head[trk] && head_seen.exists(line[trk]));
      two_tails = two_tails || (tail[trk] && tail_seen.exists(line[trk]));
      if (head[trk]) begin
        head_seen[line[trk]] = 1'b1;
      end
      if (tail[trk]) begin
        tail_seen[line[trk]] = 1'b1;
      end
      if (anchor[trk]) begin
        anchor_seen[line[trk]] = 1'b1;
      end
    end

    headless    = '0;
    pred_taken  = '0;
    shared_pred = 1'b0;
    for (int trk = 0; trk < NumTrackers; trk++) begin
      headless[trk] = chained[trk] && !anchor_seen.exists(line[trk]);
      shared_pred = shared_pred || (chained[trk] && pred_taken[pred[trk]]) ||
          (chained[trk] && chained[pred[trk]] && (pred[trk] != trk_t'(trk)) &&
           (pred[pred[trk]] == trk_t'(trk)));
      pred_taken[pred[trk]] = pred_taken[pred[trk]] || chained[trk];
    end
  end
`endif

  for (genvar trk = 0; trk < NumTrackers; trk++) begin : g_invariant
    `NHN_INVARIANT(i_chain_pred_live, !chained[trk] || busy[pred[trk]] || free_pulse[pred[trk]])
    `NHN_INVARIANT(i_chain_pred_line, !chained[trk] || (line[pred[trk]] == line[trk]))
    `NHN_INVARIANT(i_chain_pred_other, !chained[trk] || (pred[trk] != trk_t'(trk)))
    `NHN_INVARIANT(i_chain_pred_link, !chained[trk] || has_succ[pred[trk]])
    `NHN_INVARIANT(i_chain_has_head, !headless[trk])
    `NHN_INVARIANT(i_successor_exists, !(busy[trk] && has_succ[trk]) || successor[trk])
  end

  `NHN_INVARIANT(i_one_head_per_line, !two_heads && !two_tails)
  `NHN_INVARIANT(i_one_successor, !shared_pred)
`endif

endmodule
