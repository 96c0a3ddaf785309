`include "nhn_assert.svh"

// Each counter holds the cycles that one tracker, request or owed grant has spent in its
// current phase, and each property bounds one phase.
module nhn_formal_bounds
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
#(
    parameter int unsigned NumLines     = 3,
    parameter int unsigned AdmitLimit   = 112,
    parameter int unsigned PassLimit    = 4,
    parameter int unsigned ReentryLimit = 12,
    parameter int unsigned ParkLimit    = 8,
    parameter int unsigned ChainLimit   = 40,
    parameter int unsigned ExecLimit    = 48,
    parameter int unsigned DeliverLimit = 60,
    parameter int unsigned VisitLimit   = 2,
    parameter int unsigned AgingLimit   = 64,
    parameter int unsigned PromoteLimit = 64,
    parameter int unsigned GapLimit     = 40
) (
    input logic clk_i,
    input logic rst_ni,

    // trackers
    input trk_phase_e [NumTrackers-1:0] trk_phase_i,
    input trk_mask_t                    trk_evict_i,
    input src_t       [NumTrackers-1:0] trk_src_i,
    input txn_t       [NumTrackers-1:0] trk_txn_i,

    // requests and grants of the model agents
    input logic        [NumAgents-1:0][NumLines-1:0] out_i,
    input logic        [NumAgents-1:0][NumLines-1:0] retried_i,
    input logic        [NumAgents-1:0][NumLines-1:0] owed_i,
    input agent_mask_t                               grant_i
);

  localparam int unsigned CountW = 8;

  typedef logic [CountW-1:0] count_t;

  typedef enum logic [2:0] {
    G_PASS    = 3'd0,
    G_REENTRY = 3'd1,
    G_PARK    = 3'd2,
    G_CHAIN   = 3'd3,
    G_EXEC    = 3'd4,
    G_NONE    = 3'd7
  } group_e;

  function automatic group_e phase_group(trk_phase_e phase);
    unique case (phase)
      TRK_PASS: return G_PASS;
      TRK_WAKE, TRK_REPLAY: return G_REENTRY;
      TRK_PARK: return G_PARK;
      TRK_CHAIN: return G_CHAIN;
      TRK_EXEC: return G_EXEC;
      default: return G_NONE;
    endcase
  endfunction

  function automatic count_t bump(count_t count);
    return count + count_t'(count != '1);
  endfunction

  // tracker phases
  group_e [NumTrackers-1:0] group;
  group_e [NumTrackers-1:0] group_q;
  count_t [NumTrackers-1:0] stay_q;
  count_t [NumTrackers-1:0] stay;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_trk
    assign group[t] = phase_group(trk_phase_i[t]);
    assign stay[t]  = (group[t] == group_q[t]) ? bump(stay_q[t]) : count_t'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q[t] <= G_NONE;
        stay_q[t]  <= '0;
      end else begin
        group_q[t] <= group[t];
        stay_q[t]  <= stay[t];
      end
    end
  end

  // passes through the pipeline in one busy period of a tracker
  count_t [NumTrackers-1:0] visits_q;
  count_t [NumTrackers-1:0] visits;
  logic                     visit_ok;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_visit
    logic enter;

    assign enter = (group[t] == G_PASS) && (group_q[t] != G_PASS);
    assign visits[t] = (trk_phase_i[t] == TRK_IDLE) ? '0 : enter ? bump(visits_q[t]) : visits_q[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        visits_q[t] <= '0;
      end else begin
        visits_q[t] <= visits[t];
      end
    end
  end

  always_comb begin
    visit_ok = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      visit_ok = visit_ok && (visits[t] <= count_t'(VisitLimit));
    end
  end

  // A request is admitted when a tracker holds it, and delivered once no tracker holds it
  // again. An Evict completed in the pipeline never takes a tracker, so its pass counts as
  // admission.
  logic   [NumAgents-1:0][NumLines-1:0] held;
  logic   [NumAgents-1:0][NumLines-1:0] was_held_q;
  count_t [NumAgents-1:0][NumLines-1:0] admit_q;
  count_t [NumAgents-1:0][NumLines-1:0] deliver_q;
  count_t [NumAgents-1:0][NumLines-1:0] owe_q;
  count_t                               gap_q;
  count_t [NumAgents-1:0][NumLines-1:0] admit;
  count_t [NumAgents-1:0][NumLines-1:0] deliver;
  count_t [NumAgents-1:0][NumLines-1:0] owe;
  count_t                               gap;

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        held[a][l] = 1'b0;
        for (int t = 0; t < NumTrackers; t++) begin
          if ((trk_phase_i[t] != TRK_IDLE) && !trk_evict_i[t] && (trk_src_i[t] == src_t'(a)) &&
              (trk_txn_i[t] == txn_t'(l))) begin
            held[a][l] = 1'b1;
          end
        end
        admit[a][l] = (out_i[a][l] && !retried_i[a][l] && !held[a][l] && !was_held_q[a][l]) ?
            bump(admit_q[a][l]) : '0;
        deliver[a][l] = (out_i[a][l] && !held[a][l] && was_held_q[a][l]) ? bump(deliver_q[a][l]) :
            '0;
        owe[a][l] = owed_i[a][l] ? bump(owe_q[a][l]) : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_held_q <= '0;
      admit_q    <= '0;
      deliver_q  <= '0;
      owe_q      <= '0;
      gap_q      <= '0;
    end else begin
      for (int a = 0; a < NumAgents; a++) begin
        for (int l = 0; l < NumLines; l++) begin
          was_held_q[a][l] <= out_i[a][l] && !retried_i[a][l] && (held[a][l] || was_held_q[a][l]);
          admit_q[a][l]    <= admit[a][l];
          deliver_q[a][l]  <= deliver[a][l];
          owe_q[a][l]      <= owe[a][l];
        end
      end
      gap_q <= gap;
    end
  end

  // while any grant is owed, some CreditGrant is sent at least every GapLimit cycles
  assign gap = ((owed_i != '0) && (grant_i == '0)) ? bump(gap_q) : '0;

  // properties
  logic pass_ok;
  logic reentry_ok;
  logic park_ok;
  logic chain_ok;
  logic exec_ok;
  logic admit_ok;
  logic deliver_ok;
  logic gap_ok;
  logic promote_ok;

  function automatic logic stays_within(group_e want, group_e [NumTrackers-1:0] now,
                                        count_t [NumTrackers-1:0] count, int unsigned limit);
    logic ok = 1'b1;
    for (int t = 0; t < NumTrackers; t++) begin
      if ((now[t] == want) && (count[t] > count_t'(limit))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  assign pass_ok    = stays_within(G_PASS, group, stay, PassLimit);
  assign reentry_ok = stays_within(G_REENTRY, group, stay, ReentryLimit);
  assign park_ok    = stays_within(G_PARK, group, stay, ParkLimit);
  assign chain_ok   = stays_within(G_CHAIN, group, stay, ChainLimit);
  assign exec_ok    = stays_within(G_EXEC, group, stay, ExecLimit);

  always_comb begin
    admit_ok   = 1'b1;
    deliver_ok = 1'b1;
    promote_ok = 1'b1;
    for (int a = 0; a < NumAgents; a++) begin
      for (int l = 0; l < NumLines; l++) begin
        admit_ok   = admit_ok && (admit[a][l] <= count_t'(AdmitLimit));
        deliver_ok = deliver_ok && (deliver[a][l] <= count_t'(DeliverLimit));
        promote_ok = promote_ok && (owe[a][l] <= count_t'(AgingLimit + PromoteLimit));
      end
    end
  end

  assign gap_ok = (gap <= count_t'(GapLimit));

  // an I/O line operation executes
  logic io_exec;

  always_comb begin
    io_exec = 1'b0;
    for (int t = 0; t < NumTrackers; t++) begin
      if ((trk_phase_i[t] == TRK_EXEC) && !trk_evict_i[t] && (trk_src_i[t] == src_t'(IoSrc))) begin
        io_exec = 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      f_io_exec : cover (io_exec);
      f_pass_bound : assert (pass_ok);
      f_reentry_bound : assert (reentry_ok);
      f_park_bound : assert (park_ok);
      f_chain_bound : assert (chain_ok);
      f_exec_bound : assert (exec_ok);
      f_admit_bound : assert (admit_ok);
      f_deliver_bound : assert (deliver_ok);
      f_gap_bound : assert (gap_ok);
      f_promote_bound : assert (promote_ok);
      f_visit_bound : assert (visit_ok);
    end
  end
`else
  `NHN_ASSERT(a_formal_pass_bound, pass_ok)
  `NHN_ASSERT(a_formal_reentry_bound, reentry_ok)
  `NHN_ASSERT(a_formal_park_bound, park_ok)
  `NHN_ASSERT(a_formal_chain_bound, chain_ok)
  `NHN_ASSERT(a_formal_exec_bound, exec_ok)
  `NHN_ASSERT(a_formal_admit_bound, admit_ok)
  `NHN_ASSERT(a_formal_deliver_bound, deliver_ok)
  `NHN_ASSERT(a_formal_gap_bound, gap_ok)
  `NHN_ASSERT(a_formal_promote_bound, promote_ok)
  `NHN_ASSERT(a_formal_visit_bound, visit_ok)
`endif

endmodule
