`include "nhn_assert.svh"

module nhn_tracker_entry
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_trk_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // allocation at P1 and decision at P4
    input  logic                           alloc_valid_i,
    input  trk_t                           alloc_trk_i,
    input  req_t                           alloc_req_i,
    input  logic                           act_valid_i,
    input  pipe_act_t                      act_i,
    input  logic                           act_pred_gone_i,
    input  logic                           act_pred_pin_valid_i,
    input  way_t                           act_pred_pin_way_i,
    // trackers freed this cycle
    input  trk_mask_t                      free_all_i,
    input  set_hash_t                      freed_sets_i,
    input  logic                           evict_freed_i,
    // events
    input  logic                           snp_done_i,
    input  snp_sum_t                       snp_sum_i,
    input  logic                           snp_unissued_i,
    input  logic         [   RspLanes-1:0] ack_valid_i,
    input  trk_t         [   RspLanes-1:0] ack_trk_i,
    input  agent_t       [   RspLanes-1:0] ack_agent_i,
    output logic         [   RspLanes-1:0] ack_take_o,
    input  logic                           dat_done_i,
    input  logic                           dat_write_i,
    input  logic                           rd_done_i,
    input  logic                           rd_err_i,
    input  logic                           opd_done_i,
    input  logic                           alu_done_i,
    // grants
    input  logic                           reent_gnt_i,
    input  logic                           ar_gnt_i,
    input  logic                           snp_gnt_i,
    input  logic                           rsp_gnt_i,
    input  logic                           wr_gnt_i,
    input  logic                           dbuf_gnt_i,
    input  dbuf_t                          dbuf_idx_i,
    input  logic                           release_gnt_i,
    input  logic                           alu_gnt_i,
    input  logic                           cdata_gnt_i,
    input  logic                           wdone_gnt_i,
    // requests
    output logic                           reent_want_o,
    output reent_offer_t                   reent_o,
    output logic                           ar_want_o,
    output logic                           snp_want_o,
    output snp_req_t                       snp_o,
    output logic                           rsp_want_o,
    output rspo_req_t                      rsp_o,
    output logic                           wr_want_o,
    output wr_req_t                        wr_o,
    output logic                           dbuf_want_o,
    output logic                           release_want_o,
    output dbuf_t                          release_idx_o,
    output logic                           alu_want_o,
    output alu_req_t                       alu_o,
    output logic                           cdata_want_o,
    output cdata_req_t                     cdata_o,
    output logic                           wdone_want_o,
    output io_wdone_t                      wdone_o,
    // state
    output logic                           busy_o,
    output logic                           drain_o,
    output logic                           free_soon_o,
    output logic                           evict_o,
    output trk_phase_e                     phase_o,
    output trk_t                           pred_o,
    output line_t                          line_o,
    output class_t                         qos_o,
    output src_t                           src_o,
    output logic                           open_o,
    output logic                           ack_wait_o,
    output logic                           refused_o,
    output logic                           pin_valid_o,
    output way_t                           pin_way_o,
    output logic                           has_succ_o,
    output logic                           free_o,
    output set_hash_t                      set_hash_o,
    output trk_route_t                     route_o
);

  localparam trk_t Self = trk_t'(Index);

  trk_phase_e                 phase_q;
  trk_phase_e                 phase_d;
  logic                       evict_q;
  logic                       evict_d;
  req_t                       req_q;
  req_t                       req_d;
  trk_t                       pred_q;
  trk_t                       pred_d;
  logic                       has_succ_q;
  logic                       has_succ_d;
  logic                       pin_valid_q;
  logic                       pin_valid_d;
  way_t                       pin_way_q;
  way_t                       pin_way_d;
  logic                       missed_q;
  logic                       missed_d;
  logic                       failed_q;
  logic                       failed_d;
  logic                       free_q;
  logic                       free_d;
  logic                       refused_q;
  logic                       refused_d;
  trk_work_t                  work_q;
  trk_work_t                  work_d;
  logic                       buf_held_q;
  logic                       buf_held_d;
  dbuf_t                      buf_q;
  dbuf_t                      buf_d;
  cstate_e                    grant_q;
  cstate_e                    grant_d;
  snp_op_e                    snp_op_q;
  snp_op_e                    snp_op_d;
  agent_mask_t                snp_targets_q;
  agent_mask_t                snp_targets_d;

  logic                       alloc_mine;
  logic                       act_mine;
  logic                       evict_mine;
  logic                       succ_mine;
  logic                       replay_kick;
  logic                       alloc_kick;
  logic                       pred_freed;
  logic                       pred_act;
  logic                       in_exec;
  logic                       copy_back;
  logic                       comp_op;
  logic                       agent_src;
  logic                       atomic_op;
  logic                       io_read;
  logic                       io_full;
  logic                       io_partial;
  logic                       merge_op;
  logic                       home_op;
  logic                       line_ready;
  logic        [RspLanes-1:0] ack_match;
  logic                       data_pending;
  logic                       dbid_ready;
  logic                       comp_ready;
  logic                       cdata_left;

  // decode of the shared buses
  assign alloc_mine = alloc_valid_i && (alloc_trk_i == Self);
  assign act_mine = act_valid_i && act_i.has_trk && (act_i.trk == Self);
  assign evict_mine = act_valid_i && act_i.evict_valid && (act_i.evict_trk == Self);
  assign succ_mine = act_valid_i && act_i.has_trk && (act_i.act == ACT_CHAIN) &&
      (act_i.pred == Self);
  assign replay_kick = evict_freed_i || ((freed_sets_i & set_hash_o) != '0);
  assign alloc_kick = evict_freed_i ||
      ((freed_sets_i & line_set_hash(addr_line(alloc_req_i.addr))) != '0);
  assign pred_freed = free_all_i[pred_q];
  assign pred_act = act_valid_i && act_i.has_trk && (act_i.trk == pred_q);

  assign in_exec = (phase_q == TRK_EXEC);
  assign copy_back = req_q.opcode inside {REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL};
  assign comp_op = req_q.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE, REQ_CLEAN_SHARED,
                                        REQ_CLEAN_INVALID, REQ_MAKE_INVALID};
  assign agent_src = (req_q.src != src_t'(IoSrc));

  // atomics and partial I/O writes merge into a line held in the buffer, and the home alone
  // decides whether these and the other I/O operations write memory
  assign atomic_op = is_atomic(req_q.opcode);
  assign io_read = (req_q.opcode == REQ_IO_READ);
  assign io_full = (req_q.opcode == REQ_IO_WRITE_FULL);
  assign io_partial = (req_q.opcode == REQ_IO_WRITE_PARTIAL);
  assign merge_op = atomic_op || io_partial;
  assign home_op = merge_op || io_read || io_full;

  // CompAck lanes, lowest matching lane taken
  for (genvar lane = 0; lane < RspLanes; lane++) begin : g_ack
    assign ack_match[lane] = ack_valid_i[lane] && (ack_trk_i[lane] == Self) && in_exec &&
        work_q.ack_wait && agent_src && (ack_agent_i[lane] == agent_t'(req_q.src));
  end
  assign ack_take_o = ack_match & (~ack_match + RspLanes'(1));

  // next state
  always_comb begin
    phase_d       = phase_q;
    evict_d       = evict_q;
    req_d         = req_q;
    pred_d        = pred_q;
    has_succ_d    = has_succ_q || succ_mine;
    pin_valid_d   = pin_valid_q && (phase_q != TRK_IDLE);
    pin_way_d     = pin_way_q;
    missed_d      = missed_q;
    failed_d      = failed_q;
    free_d        = 1'b0;
    refused_d     = refused_q;
    work_d        = work_q;
    buf_held_d    = buf_held_q;
    buf_d         = buf_q;
    grant_d       = grant_q;
    snp_op_d      = snp_op_q;
    snp_targets_d = snp_targets_q;

    unique case (phase_q)
      TRK_IDLE: begin
        if (alloc_mine) begin
          phase_d     = TRK_PASS;
          evict_d     = 1'b0;
          req_d       = alloc_req_i;
          has_succ_d  = 1'b0;
          pin_valid_d = 1'b0;
          missed_d    = alloc_kick;
          failed_d    = 1'b0;
          refused_d   = 1'b0;
          work_d      = '0;
        end else if (evict_mine) begin
          phase_d = TRK_EXEC;
          evict_d = 1'b1;
          req_d = '0;
          req_d.addr = {act_i.evict_line, LineOffW'(0)};
          has_succ_d = 1'b0;
          pin_valid_d = 1'b0;
          missed_d = 1'b0;
          failed_d = 1'b0;
          refused_d = 1'b0;
          work_d = '0;
          work_d.snp_wait = 1'b1;
          work_d.snp_send = !((act_i.evict_state == SF_S) || act_i.evict_dbuf_valid);
          work_d.buf_want = (act_i.evict_state inside {SF_U, SF_O}) && !act_i.evict_dbuf_valid;
          buf_held_d = act_i.evict_dbuf_valid;
          buf_d = act_i.evict_dbuf;
          grant_d = CS_I;
          snp_op_d = SNP_CLEAN_INVALID;
          snp_targets_d = act_i.evict_holders;
        end else if (act_mine && (act_i.act == ACT_CHAIN)) begin
          // an Evict that must wait for its line takes its tracker here, at P4
          evict_d    = 1'b0;
          req_d      = act_i.req;
          has_succ_d = 1'b0;
          missed_d   = 1'b0;
          failed_d   = 1'b0;
          refused_d  = 1'b0;
          work_d      = '0;
          pred_d      = act_i.pred;
          phase_d     = act_pred_gone_i ? TRK_WAKE : TRK_CHAIN;
          pin_valid_d = act_pred_pin_valid_i;
          pin_way_d   = act_pred_pin_way_i;
        end
      end

      TRK_PASS: begin
        if (replay_kick) begin
          missed_d = 1'b1;
        end
        if (act_mine) begin
          unique case (act_i.act)
            ACT_EXECUTE: begin
              phase_d          = TRK_EXEC;
              pin_valid_d      = act_i.way_valid;
              pin_way_d        = act_i.way;
              work_d           = '0;
              work_d.snp_wait  = act_i.snp_valid;
              work_d.snp_send  = act_i.snp_valid && act_i.need_dbuf && !act_i.dbuf_valid;
              // a merge reads memory from here once its buffer is held, never at P4
              work_d.ar_check  = act_i.mem_read_if_no_fwd && !(merge_op && !act_i.snp_valid);
              work_d.ar_send   = merge_op && act_i.mem_read_if_no_fwd && !act_i.snp_valid;
              work_d.issue_wait = act_i.mem_read_deferred;
              work_d.rd_wait   = act_i.mem_read;
              work_d.ack_wait  = act_i.wait_ack;
              work_d.buf_want  = act_i.need_dbuf && !act_i.dbuf_valid;
              buf_held_d       = act_i.dbuf_valid;
              work_d.data_want = copy_back;
              work_d.dbid_send = copy_back || atomic_op;
              work_d.comp_send = comp_op && !act_i.mem_read && !act_i.mem_read_if_no_fwd &&
                  !act_i.mem_read_deferred;
              work_d.opd_wait  = atomic_op;
              work_d.merging   = merge_op;
              work_d.wr_need   = io_full;
              buf_d            = act_i.dbuf;
              grant_d          = act_i.grant;
              snp_op_d         = act_i.snp_op;
              snp_targets_d    = act_i.snp_targets;
            end
            ACT_CHAIN: begin
              pred_d      = act_i.pred;
              phase_d     = act_pred_gone_i ? TRK_WAKE : TRK_CHAIN;
              pin_valid_d = act_pred_pin_valid_i;
              pin_way_d   = act_pred_pin_way_i;
            end
            ACT_REPLAY: begin
              pin_valid_d = 1'b0;
              phase_d     = (missed_q || replay_kick) ? TRK_REPLAY : TRK_PARK;
            end
            // a chained Evict owns its tracker, so its Comp goes out here and not from P4
            ACT_COMPLETE: begin
              phase_d          = TRK_EXEC;
              pin_valid_d      = act_i.way_valid;
              pin_way_d        = act_i.way;
              work_d           = '0;
              work_d.comp_send = 1'b1;
              buf_held_d       = 1'b0;
              grant_d          = CS_I;
            end
            // a second request from one agent holds its tracker only to send the error Comp
            ACT_REFUSE: begin
              phase_d          = TRK_EXEC;
              pin_valid_d      = 1'b0;
              work_d           = '0;
              work_d.comp_send = 1'b1;
              buf_held_d       = 1'b0;
              grant_d          = CS_I;
              refused_d        = 1'b1;
            end
            default: begin
              phase_d = TRK_IDLE;
              free_d  = 1'b1;
            end
          endcase
        end
      end

      // A waiting successor keeps a hidden copy of its predecessor's pin, updated by the
      // predecessor's decisions at P4. A tracker frees only after a decision of its own, so the
      // copy is the pin it frees with, and it is shown from then until this pass decides.
      TRK_CHAIN: begin
        if (pred_act) begin
          pin_valid_d = act_i.way_valid && (act_i.act inside {ACT_EXECUTE, ACT_COMPLETE});
          pin_way_d   = act_i.way;
        end
        if (pred_freed) begin
          phase_d = TRK_WAKE;
        end
      end

      TRK_WAKE, TRK_REPLAY: begin
        if (reent_gnt_i) begin
          phase_d  = TRK_PASS;
          missed_d = 1'b0;
        end
      end

      TRK_PARK: begin
        if (replay_kick) begin
          phase_d = TRK_REPLAY;
        end
      end

      TRK_EXEC: begin
        // responses and data
        if (snp_done_i) begin
          work_d.snp_wait = 1'b0;
          if (snp_sum_i.data_home) begin
            work_d.data_want = 1'b1;
          end
          if (work_q.ar_check) begin
            work_d.ar_check = 1'b0;
            work_d.ar_send  = home_op ? !snp_sum_i.data_home : !snp_sum_i.fwded;
          end
          if (work_q.comp_send && (req_q.opcode == REQ_CLEAN_UNIQUE) && snp_sum_i.dirty) begin
            grant_d = CS_M;
          end
        end
        if (dat_done_i) begin
          work_d.data_seen = 1'b1;
          work_d.wr_need   = work_q.wr_need || (dat_write_i && !home_op);
        end
        if (rd_done_i) begin
          work_d.rd_wait = 1'b0;
          failed_d = failed_q || rd_err_i;
        end
        if (opd_done_i) begin
          work_d.opd_wait = 1'b0;
        end

        // a read that grants E or M is asked for once the snoop unit has sent every snoop
        if (work_q.issue_wait && !snp_unissued_i) begin
          work_d.issue_wait = 1'b0;
          work_d.ar_send    = 1'b1;
        end

        // merge, once the line is in the buffer: an atomic goes to the ALU, and a read error
        // suppresses the write and is returned instead
        if (work_q.merging && line_ready) begin
          if (failed_q) begin
            work_d.merging = 1'b0;
            work_d.cdata_send = atomic_op;
            work_d.wdone_send = io_partial;
          end else if (io_partial) begin
            work_d.merging = 1'b0;
            work_d.wr_need = 1'b1;
          end
        end
        if (alu_gnt_i) begin
          work_d.merging  = 1'b0;
          work_d.alu_wait = 1'b1;
        end
        if (alu_done_i) begin
          work_d.alu_wait   = 1'b0;
          work_d.wr_need    = 1'b1;
          work_d.cdata_send = 1'b1;
        end
        if (cdata_gnt_i) begin
          work_d.cdata_send = 1'b0;
        end
        if (wdone_gnt_i) begin
          work_d.wdone_send = 1'b0;
        end
        if (ack_match != '0) begin
          work_d.ack_wait = 1'b0;
        end

        // grants
        if (dbuf_gnt_i) begin
          work_d.buf_want = 1'b0;
          buf_held_d      = 1'b1;
          buf_d           = dbuf_idx_i;
        end
        if (snp_gnt_i) begin
          work_d.snp_send = 1'b0;
        end
        if (ar_gnt_i) begin
          work_d.ar_send = 1'b0;
          work_d.rd_wait = 1'b1;
        end
        if (rsp_gnt_i) begin
          if (work_q.dbid_send) begin
            work_d.dbid_send = 1'b0;
          end else begin
            work_d.comp_send = 1'b0;
          end
        end
        if (wr_gnt_i) begin
          // the memory port releases the buffer after the last W beat
          work_d.wr_need = 1'b0;
          buf_held_d = 1'b0;
        end
        if (release_gnt_i) begin
          buf_held_d = 1'b0;
        end

        // completion
        // the buffer goes last, once nothing else can land in it
        if (!work_left(work_d) && !buf_held_d) begin
          phase_d = TRK_IDLE;
          free_d  = 1'b1;
        end
      end

      default: begin
        phase_d = TRK_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= TRK_IDLE;
      evict_q       <= 1'b0;
      req_q         <= '0;
      pred_q        <= '0;
      has_succ_q    <= 1'b0;
      pin_valid_q   <= 1'b0;
      pin_way_q     <= '0;
      missed_q      <= 1'b0;
      failed_q      <= 1'b0;
      free_q        <= 1'b0;
      refused_q     <= 1'b0;
      work_q        <= '0;
      buf_held_q    <= 1'b0;
      buf_q         <= '0;
      grant_q       <= CS_I;
      snp_op_q      <= SNP_SHARED;
      snp_targets_q <= '0;
    end else begin
      phase_q       <= phase_d;
      evict_q       <= evict_d;
      req_q         <= req_d;
      pred_q        <= pred_d;
      has_succ_q    <= has_succ_d;
      pin_valid_q   <= pin_valid_d;
      pin_way_q     <= pin_way_d;
      missed_q      <= missed_d;
      failed_q      <= failed_d;
      free_q        <= free_d;
      refused_q     <= refused_d;
      work_q        <= work_d;
      buf_held_q    <= buf_held_d;
      buf_q         <= buf_d;
      grant_q       <= grant_d;
      snp_op_q      <= snp_op_d;
      snp_targets_q <= snp_targets_d;
    end
  end

  // requests
  assign data_pending = work_q.data_want && !work_q.data_seen;
  assign dbid_ready = work_q.dbid_send && buf_held_q;
  assign comp_ready = work_q.comp_send && !work_q.snp_wait && !work_q.snp_send && !data_pending &&
      !work_q.wr_need;

  assign reent_want_o = (phase_q == TRK_WAKE) || (phase_q == TRK_REPLAY);
  assign reent_o = '{
          trk: Self,
          kind: (phase_q == TRK_WAKE) ? PIPE_WAKE : PIPE_REPLAY,
          req: req_q
      };

  assign ar_want_o = in_exec && work_q.ar_send && (!merge_op || buf_held_q);

  assign snp_want_o = in_exec && work_q.snp_send && !work_q.buf_want;
  assign snp_o = '{
          trk: Self,
          op: snp_op_q,
          line: line_o,
          targets: snp_targets_q,
          fwd: '0,
          fwd_agent: agent_t'(req_q.src),
          fwd_txn_id: req_q.txn_id
      };

  assign rsp_want_o = in_exec && (dbid_ready || comp_ready);
  assign rsp_o = '{
          agent: agent_t'(req_q.src),
          flit: '{
              opcode: work_q.dbid_send ? RSPO_COMP_DBID : RSPO_COMP,
              txn_id: req_q.txn_id,
              trk: Self,
              grant: work_q.dbid_send ? CS_I : grant_q,
              qos: req_q.qos,
              err: refused_q
          }
      };

  // A write waits for every snoop response. Snooped data then finds its buffer still held, and
  // the memory B of an I/O line write, which completes the line at the port, comes only after
  // every agent it snooped has dropped its copy. An atomic writes only after its CompData has
  // taken the old value, because the buffer and its operand store are freed after the last W beat.
  assign wr_want_o = in_exec && work_q.wr_need && !work_q.snp_wait &&
      (io_full || (buf_held_q && !work_q.cdata_send));
  assign wr_o = '{
          trk: Self,
          line: line_o,
          src: '{
              buf_valid: !io_full,
              dbuf: buf_q,
              io: io_full || io_partial,
              slot: slot_t'(req_q.txn_id)
          }
      };

  // merge inputs
  assign line_ready = buf_held_q && !work_q.buf_want && !work_q.snp_wait && !work_q.snp_send &&
      !work_q.ar_check && !work_q.ar_send && !work_q.rd_wait && !data_pending;

  assign alu_want_o = in_exec && work_q.merging && atomic_op && line_ready &&
      !work_q.opd_wait && !failed_q;
  assign alu_o = '{trk: Self, dbuf: buf_q, op: req_q.opcode, word: req_q.addr[5:3]};

  assign cdata_want_o = in_exec && work_q.cdata_send && !work_q.opd_wait;
  assign cdata_o = '{
          agent: agent_t'(req_q.src),
          txn_id: req_q.txn_id,
          trk: Self,
          dbuf: buf_q,
          err: failed_q
      };

  assign wdone_want_o = in_exec && work_q.wdone_send;
  assign wdone_o = '{slot: slot_t'(req_q.txn_id), err: 1'b1};

  assign dbuf_want_o = in_exec && work_q.buf_want;
  assign release_want_o = in_exec && buf_held_q && !work_left(work_q);
  assign release_idx_o = buf_q;

  // state
  assign busy_o = (phase_q != TRK_IDLE);

  // only the memory data and CompAck are left
  trk_work_t work_left_over;

  always_comb begin
    work_left_over          = work_q;
    work_left_over.rd_wait  = 1'b0;
    work_left_over.ack_wait = 1'b0;
  end

  assign drain_o = in_exec && work_q.ack_wait && !work_left(work_left_over);

  // A draining tracker whose read is done and whose CompAck arrives now is idle in the next
  // cycle. The registered tracker counts take this free a cycle early, so that a streaming
  // read's tracker reaches the admission rule no later than when the counts were popcounts.
  assign free_soon_o = drain_o && !work_q.rd_wait && !buf_held_q && !dat_done_i &&
      (ack_match != '0);
  assign evict_o = evict_q;
  assign phase_o = phase_q;
  assign pred_o = pred_q;
  assign line_o = addr_line(req_q.addr);
  assign qos_o = req_q.qos;
  // an eviction serves no request, so it shows no source
  assign src_o = evict_q ? src_t'(NoSrc) : req_q.src;

  // The request stays outstanding for its agent until its last completion has been sent and any
  // CompAck received. An atomic is done for its agent once its CompData is granted, although
  // its tracker still writes the line.
  assign cdata_left = atomic_op && (work_q.merging || work_q.alu_wait || work_q.cdata_send);
  assign open_o = busy_o && !evict_q && agent_src && !(in_exec && !work_q.comp_send &&
      !work_q.dbid_send && !work_q.ack_wait && !cdata_left);
  assign ack_wait_o = in_exec && work_q.ack_wait;
  assign refused_o = refused_q;
  assign pin_valid_o = pin_valid_q && (phase_q != TRK_CHAIN);
  assign pin_way_o = pin_way_q;
  assign has_succ_o = has_succ_q;
  assign free_o = free_q;
  assign set_hash_o = line_set_hash(line_o);
  assign route_o = '{
          src: src_o,
          txn_id: req_q.txn_id,
          grant: grant_q,
          dbuf_valid: in_exec && buf_held_q,
          dbuf: buf_q,
          mem_to_buf: merge_op,
          data_to_io: io_read,
          atomic: atomic_op,
          word: req_q.addr[5:3]
      };

  // allocation and decisions
  `NHN_ASSERT_NEVER(a_alloc_busy, alloc_mine && busy_o)
  `NHN_ASSERT_NEVER(a_evict_busy, evict_mine && busy_o)
  `NHN_ASSERT_NEVER(a_act_not_in_pass,
                    act_mine && (act_i.act != ACT_CHAIN) && (phase_q != TRK_PASS))
  `NHN_ASSERT_NEVER(
      a_chain_bad_phase,
      act_mine && (act_i.act == ACT_CHAIN) && !((phase_q == TRK_PASS) || ((phase_q == TRK_IDLE) && (act_i.req.opcode == REQ_EVICT))))
  `NHN_ASSERT_NEVER(a_chain_reentry,
                    act_mine && (act_i.act == ACT_CHAIN) && (act_i.kind != PIPE_NEW))
  `NHN_ASSERT_NEVER(
      a_deferred_snoop_fwd,
      act_mine && (act_i.act == ACT_EXECUTE) && act_i.snp_valid && act_i.need_dbuf && !act_i.dbuf_valid && (act_i.snp_fwd != '0))
  `NHN_ASSERT_NEVER(a_copy_back_buffer,
                    act_mine && (act_i.act == ACT_EXECUTE) && copy_back && !act_i.need_dbuf)
  `NHN_ASSERT_NEVER(a_comp_now_snoop,
                    act_mine && (act_i.act == ACT_EXECUTE) && act_i.comp_now && act_i.snp_valid)

  // events
  `NHN_ASSERT_NEVER(a_event_not_exec, (snp_done_i || dat_done_i || rd_done_i) && !in_exec)
  `NHN_ASSERT_NEVER(a_data_no_buffer, dat_done_i && !buf_held_q && !io_read)
  `NHN_ASSERT_NEVER(
      a_home_data_no_buffer,
      snp_done_i && snp_sum_i.data_home && !buf_held_q && !work_q.buf_want && !io_read)
  `NHN_ASSERT_NEVER(a_operand_not_atomic, opd_done_i && !(in_exec && atomic_op))
  `NHN_ASSERT_NEVER(a_alu_done_unwanted, alu_done_i && !work_q.alu_wait)
  `NHN_ASSERT_NEVER(a_merge_read_no_buffer, in_exec && merge_op && work_q.rd_wait && !buf_held_q)

  // The snoop unit's flag misses a snoop that still waits here or in the issue register, so a
  // read that waits on the flag must have sent every snoop from P4.
  `NHN_ASSERT_NEVER(a_issue_wait_snoop_sent, work_q.issue_wait && work_q.snp_send)

  // grants
  `NHN_ASSERT_NEVER(a_reent_unwanted, reent_gnt_i && !reent_want_o)
  `NHN_ASSERT_NEVER(a_ar_unwanted, ar_gnt_i && !ar_want_o)
  `NHN_ASSERT_NEVER(a_snp_unwanted, snp_gnt_i && !snp_want_o)
  `NHN_ASSERT_NEVER(a_rsp_unwanted, rsp_gnt_i && !rsp_want_o)
  `NHN_ASSERT_NEVER(a_wr_unwanted, wr_gnt_i && !wr_want_o)
  `NHN_ASSERT_NEVER(a_dbuf_unwanted, dbuf_gnt_i && !dbuf_want_o)
  `NHN_ASSERT_NEVER(a_release_unwanted, release_gnt_i && !release_want_o)
  `NHN_ASSERT_NEVER(a_alu_unwanted, alu_gnt_i && !alu_want_o)
  `NHN_ASSERT_NEVER(a_cdata_unwanted, cdata_gnt_i && !cdata_want_o)
  `NHN_ASSERT_NEVER(a_wdone_unwanted, wdone_gnt_i && !wdone_want_o)
  `NHN_ASSERT_NEVER(a_free_while_busy, free_q && busy_o)
  `NHN_ASSERT_NEVER(a_free_soon_kept, free_soon_o && !free_d)

  // invariants for the unbounded proofs
  `NHN_INVARIANT(
      i_phase_known,
      phase_q inside {TRK_IDLE, TRK_PASS, TRK_CHAIN, TRK_WAKE, TRK_PARK, TRK_REPLAY, TRK_EXEC})
  `NHN_INVARIANT(i_free_idle, !free_q || (phase_q == TRK_IDLE))
  `NHN_INVARIANT(i_buffer_in_exec, !buf_held_q || in_exec)
  `NHN_INVARIANT(i_work_in_exec, in_exec || !work_left(work_q))
  `NHN_INVARIANT(i_evict_in_exec, !evict_q || in_exec || (phase_q == TRK_IDLE))
  `NHN_INVARIANT(i_refused_in_exec, !refused_q || in_exec || (phase_q == TRK_IDLE))

  // work flags of one request type only
  `NHN_INVARIANT(i_atomic_work,
                 atomic_op || !(work_q.opd_wait || work_q.alu_wait || work_q.cdata_send))
  `NHN_INVARIANT(i_merge_work, merge_op || !work_q.merging)
  `NHN_INVARIANT(i_wdone_work, io_partial || !work_q.wdone_send)
  `NHN_INVARIANT(i_comp_work,
                 comp_op || (req_q.opcode == REQ_EVICT) || refused_q || !work_q.comp_send)
  `NHN_INVARIANT(i_dbid_work, copy_back || atomic_op || !work_q.dbid_send)
  `NHN_INVARIANT(i_dbid_first, !work_q.dbid_send || !(work_q.wr_need || work_q.alu_wait))
  `NHN_INVARIANT(i_evict_work, !evict_q || !(work_q.ar_check || work_q.ar_send ||
                 work_q.rd_wait || work_q.ack_wait || work_q.dbid_send || work_q.comp_send ||
                 work_q.opd_wait || work_q.merging || work_q.alu_wait || work_q.cdata_send ||
                 work_q.wdone_send))
  `NHN_INVARIANT(i_atomic_steps, $countones(
                 {work_q.merging, work_q.alu_wait, work_q.cdata_send}) <= 1)
  `NHN_INVARIANT(i_copy_work, !copy_back || refused_q || !(work_q.snp_wait || work_q.snp_send ||
                 work_q.ar_check || work_q.ar_send || work_q.rd_wait || work_q.ack_wait ||
                 work_q.comp_send))
  `NHN_INVARIANT(i_read_work, !(work_q.issue_wait || work_q.ar_check || work_q.ar_send ||
                 work_q.rd_wait) ||
                 (!evict_q && !refused_q && !work_q.comp_send &&
                  (req_q.opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE} ||
                   home_op)))
  `NHN_INVARIANT(i_read_steps, !(work_q.ar_check && (work_q.ar_send || work_q.rd_wait)) &&
                 !(work_q.ar_send && work_q.rd_wait) &&
                 !(work_q.issue_wait && (work_q.ar_check || work_q.ar_send || work_q.rd_wait)))
  `NHN_INVARIANT(i_snp_steps, !work_q.snp_send || work_q.snp_wait)
  `NHN_INVARIANT(i_buffer_steps, !(work_q.buf_want && buf_held_q) &&
                 !(merge_op && work_q.rd_wait && !buf_held_q))
  `NHN_INVARIANT(i_line_steps, !(work_q.alu_wait || work_q.cdata_send || work_q.wdone_send) ||
                 !(work_q.snp_wait || work_q.snp_send || work_q.ar_check || work_q.ar_send ||
                   work_q.rd_wait || work_q.buf_want || data_pending))
  `NHN_INVARIANT(i_io_write_snooped, !(io_full || io_partial) || work_q.wr_need ||
                 work_q.merging || !work_q.snp_wait)
  `NHN_INVARIANT(i_ack_work, !work_q.ack_wait || (agent_src && !refused_q && (req_q.opcode inside
                 {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE})))

`ifdef NHN_INVARIANTS
  // a refused tracker has only its Comp left
  trk_work_t work_refused;

  always_comb begin
    work_refused           = work_q;
    work_refused.comp_send = 1'b0;
  end

  `NHN_INVARIANT(i_refused_work, !refused_q || (work_refused == '0))
`endif

endmodule
