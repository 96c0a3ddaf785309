package nhn_trk_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;

  // life of one tracker
  typedef enum logic [2:0] {
    TRK_IDLE   = 3'd0,
    TRK_PASS   = 3'd1,
    TRK_CHAIN  = 3'd2,
    TRK_WAKE   = 3'd3,
    TRK_PARK   = 3'd4,
    TRK_REPLAY = 3'd5,
    TRK_EXEC   = 3'd6
  } trk_phase_e;

  // outstanding work of an executing tracker
  typedef struct packed {
    logic snp_wait;
    logic snp_send;
    logic issue_wait;
    logic ar_check;
    logic ar_send;
    logic rd_wait;
    logic ack_wait;
    logic buf_want;
    logic data_want;
    logic data_seen;
    logic wr_need;
    logic dbid_send;
    logic comp_send;
    logic opd_wait;
    logic merging;
    logic alu_wait;
    logic cdata_send;
    logic wdone_send;
  } trk_work_t;

  function automatic logic work_left(trk_work_t work);
    return work.snp_wait || work.snp_send || work.issue_wait || work.ar_check || work.ar_send ||
        work.rd_wait || work.ack_wait || work.buf_want || (work.data_want && !work.data_seen) ||
        work.wr_need || work.dbid_send || work.comp_send || work.opd_wait || work.merging ||
        work.alu_wait || work.cdata_send || work.wdone_send;
  endfunction

  // atomic operation handed to the shared ALU
  typedef struct packed {
    trk_t       trk;
    dbuf_t      dbuf;
    req_op_e    op;
    logic [2:0] word;
  } alu_req_t;

  // CompData of an atomic, with the old value taken from its buffer's operand store
  typedef struct packed {
    agent_t agent;
    txn_t   txn_id;
    trk_t   trk;
    dbuf_t  dbuf;
    logic   err;
  } cdata_req_t;

  // re-entry offered to P0
  typedef struct packed {
    trk_t       trk;
    pipe_kind_e kind;
    req_t       req;
  } reent_offer_t;

  // parked replays wake on a match of the low set bits only, and a collision
  // merely costs one extra pass
  localparam int unsigned SetHashBits = (SetIdxBits < 4) ? SetIdxBits : 4;
  localparam int unsigned SetHashes = 1 << SetHashBits;
  localparam int unsigned SetHashMask = SetHashes - 1;

  typedef logic [SetHashes-1:0] set_hash_t;

  function automatic set_hash_t line_set_hash(line_t line);
    return set_hash_t'(1) << (line & line_t'(SetHashMask));
  endfunction

  // adder tree, so the depth grows with the log of the tracker count
  function automatic logic [TrkW:0] count_trackers(trk_mask_t mask);
    logic [TrkW:0] node[2*NumTrackers];
    for (int unsigned leaf = 0; leaf < NumTrackers; leaf++) begin
      node[NumTrackers+leaf] = (TrkW + 1)'(mask[leaf]);
    end
    for (int unsigned inner = NumTrackers - 1; inner >= 1; inner--) begin
      node[inner] = node[2*inner] + node[2*inner+1];
    end
    return node[1];
  endfunction

endpackage
