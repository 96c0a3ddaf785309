package nhn_pkg;

  import nhn_cfg_pkg::*;

  // address geometry
  localparam int unsigned AddrW = 44;
  localparam int unsigned LineOffW = 6;
  localparam int unsigned LineW = AddrW - LineOffW;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatsPerLine = 2;

  // identifier widths
  localparam int unsigned AgentW = (NumAgents > 1) ? $clog2(NumAgents) : 1;
  // a source is an agent, the I/O port, or none for an eviction tracker
  localparam int unsigned SrcW = $clog2(NumAgents + 2);
  localparam int unsigned IoSrc = NumAgents;
  localparam int unsigned NoSrc = NumAgents + 1;
  localparam int unsigned TrkW = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned DbufW = (NumDataBufs > 1) ? $clog2(NumDataBufs) : 1;
  localparam int unsigned WtW = (NumWriteTrack > 1) ? $clog2(NumWriteTrack) : 1;
  localparam int unsigned SlotW = (NumIoSlots > 1) ? $clog2(NumIoSlots) : 1;
  localparam int unsigned TxnW = 8;
  localparam int unsigned NumClasses = 4;
  localparam int unsigned ClassW = 2;

  // snoop filter geometry
  localparam int unsigned SetIdxBits = $clog2(SfSets);
  localparam int unsigned SetW = (SetIdxBits > 0) ? SetIdxBits : 1;
  localparam int unsigned BankBits = $clog2(SfBanks);
  localparam int unsigned BankW = (BankBits > 0) ? BankBits : 1;
  localparam int unsigned SfRows = SfSets / SfBanks;
  localparam int unsigned RowW = (SfRows > 1) ? $clog2(SfRows) : 1;
  localparam int unsigned WayW = (SfWays > 1) ? $clog2(SfWays) : 1;
  localparam int unsigned TagW = LineW - SetIdxBits;
  localparam int unsigned PtrW = AgentW;
  localparam int unsigned SharerW = SfPairVector ? (2 * PtrW + 1) : NumAgents;
  localparam int unsigned PairCount = NumAgents / 2;
  localparam int unsigned EntryW = TagW + 2 + SharerW;
  localparam int unsigned PlruNodes = SfWays - 1;
  localparam int unsigned MacroWordW = 39;
  localparam int unsigned SfWordW = (EntryW + 1 <= MacroWordW) ? MacroWordW : EntryW + 1;
  localparam int unsigned SfPlruBit = EntryW;

  // AXI geometry
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiDataW = 256;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned IoIdW = 4;
  localparam int unsigned IoDataW = 128;
  localparam int unsigned IoStrbW = IoDataW / 8;
  localparam int unsigned IoMaxOutstanding = 32;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  // request buffer slots: the I/O port has the most
  localparam int unsigned ReqSlotW = $clog2(IoReqCredits);

  // snoop responses and CompAcks taken from RSP_IN per cycle
  localparam int unsigned RspLanes = 4;

  // credit counter width on the home side (an agent may offer up to 15 slots per channel)
  localparam int unsigned CreditW = 4;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [AgentW-1:0] agent_t;
  typedef logic [SrcW-1:0] src_t;
  typedef logic [TrkW-1:0] trk_t;
  typedef logic [DbufW-1:0] dbuf_t;
  typedef logic [WtW-1:0] wt_t;
  typedef logic [TxnW-1:0] txn_t;
  typedef logic [ClassW-1:0] class_t;
  typedef logic [NumAgents-1:0] agent_mask_t;
  typedef logic [NumTrackers-1:0] trk_mask_t;
  typedef logic [SfWays-1:0] way_mask_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [BeatW/8-1:0] beat_strb_t;
  typedef logic [SlotW-1:0] slot_t;

  // request opcodes; the I/O line operations enter only from the I/O port
  typedef enum logic [4:0] {
    REQ_READ_SHARED      = 5'd0,
    REQ_READ_UNIQUE      = 5'd1,
    REQ_CLEAN_UNIQUE     = 5'd2,
    REQ_MAKE_UNIQUE      = 5'd3,
    REQ_WRITE_BACK_FULL  = 5'd4,
    REQ_WRITE_CLEAN_FULL = 5'd5,
    REQ_EVICT            = 5'd6,
    REQ_CLEAN_SHARED     = 5'd7,
    REQ_CLEAN_INVALID    = 5'd8,
    REQ_MAKE_INVALID     = 5'd9,
    REQ_ATOMIC_ADD       = 5'd16,
    REQ_ATOMIC_SWAP      = 5'd17,
    REQ_ATOMIC_COMPARE   = 5'd18,
    REQ_ATOMIC_SMAX      = 5'd19,
    REQ_ATOMIC_SMIN      = 5'd20,
    REQ_ATOMIC_UMAX      = 5'd21,
    REQ_ATOMIC_UMIN      = 5'd22,
    REQ_IO_READ          = 5'd24,
    REQ_IO_WRITE_FULL    = 5'd25,
    REQ_IO_WRITE_PARTIAL = 5'd26
  } req_op_e;

  typedef enum logic [2:0] {
    SNP_SHARED        = 3'd0,
    SNP_UNIQUE        = 3'd1,
    SNP_ONCE          = 3'd2,
    SNP_CLEAN_SHARED  = 3'd3,
    SNP_CLEAN_INVALID = 3'd4,
    SNP_MAKE_INVALID  = 3'd5
  } snp_op_e;

  // cache state of an agent, as carried in responses and data
  typedef enum logic [2:0] {
    CS_I = 3'd0,
    CS_S = 3'd1,
    CS_E = 3'd2,
    CS_O = 3'd3,
    CS_M = 3'd4
  } cstate_e;

  // agent to home responses
  typedef enum logic [1:0] {
    RSPI_SNP_RESP = 2'd0,
    RSPI_COMP_ACK = 2'd1
  } rspi_op_e;

  // home to agent responses
  typedef enum logic [2:0] {
    RSPO_COMP         = 3'd0,
    RSPO_COMP_DBID    = 3'd1,
    RSPO_RETRY_ACK    = 3'd2,
    RSPO_CREDIT_GRANT = 3'd3
  } rspo_op_e;

  // agent to home data
  typedef enum logic [2:0] {
    DATI_COPY_BACK   = 3'd0,
    DATI_COPY_CANCEL = 3'd1,
    DATI_SNP_DATA    = 3'd2,
    DATI_FWD_DATA    = 3'd3,
    DATI_ATOMIC_DATA = 3'd4
  } dati_op_e;

  // home to agent data
  typedef enum logic [0:0] {DATO_COMP_DATA = 1'b0} dato_op_e;

  // REQ: agent to home
  typedef struct packed {
    req_op_e opcode;
    addr_t   addr;
    txn_t    txn_id;
    class_t  qos;
    logic    granted;
  } req_flit_t;

  // SNP: home to agent
  typedef struct packed {
    snp_op_e opcode;
    logic    fwd;
    line_t   line;
    trk_t    trk;
    agent_t  fwd_agent;
    txn_t    fwd_txn_id;
  } snp_flit_t;

  // RSP_IN: agent to home (snoop response or CompAck)
  typedef struct packed {
    rspi_op_e opcode;
    trk_t     trk;
    cstate_e  kept;
    logic     fwded;
    logic     data_home;
    logic     dirty;
  } rspi_flit_t;

  // RSP_OUT: home to agent
  typedef struct packed {
    rspo_op_e opcode;
    txn_t     txn_id;
    trk_t     trk;
    cstate_e  grant;
    class_t   qos;
    logic     err;
  } rspo_flit_t;

  // DAT_IN: agent to home
  typedef struct packed {
    dati_op_e opcode;
    trk_t     trk;
    agent_t   fwd_agent;
    txn_t     fwd_txn_id;
    cstate_e  grant;
    logic     dirty;
    logic     beat;
    logic     last;
    beat_t    data;
  } dati_flit_t;

  // DAT_OUT: home to agent
  typedef struct packed {
    dato_op_e opcode;
    txn_t     txn_id;
    trk_t     trk;
    cstate_e  grant;
    logic     err;
    logic     beat;
    logic     last;
    beat_t    data;
  } dato_flit_t;

  // snoop filter entry
  typedef enum logic [1:0] {
    SF_I = 2'd0,
    SF_S = 2'd1,
    SF_U = 2'd2,
    SF_O = 2'd3
  } sf_state_e;

  typedef struct packed {
    tag_t               tag;
    sf_state_e          state;
    logic [SharerW-1:0] sharers;
  } sf_entry_t;

  typedef logic [SfWordW-1:0] sf_word_t;
  typedef sf_word_t [SfWays-1:0] sf_set_words_t;
  typedef sf_entry_t [SfWays-1:0] sf_set_entries_t;
  typedef logic [PlruNodes-1:0] plru_t;

  // the sharer field of the large build: mode bit, then two pointers or the pair vector
  typedef struct packed {
    logic            vector;
    logic [PtrW-1:0] ptr1;
    logic [PtrW-1:0] ptr0;
  } sharer_ptr_t;

  // decoded view of an entry
  typedef struct packed {
    logic        hit;
    sf_state_e   state;
    agent_mask_t holders;
    logic        exact;
    logic        owner_known;
    agent_t      owner;
  } sf_view_t;

  // internal request, from the ingress or a tracker into the pipeline
  typedef struct packed {
    req_op_e opcode;
    addr_t   addr;
    src_t    src;
    txn_t    txn_id;
    class_t  qos;
    logic    granted;
  } req_t;

  typedef enum logic [1:0] {
    PIPE_NEW    = 2'd0,
    PIPE_WAKE   = 2'd1,
    PIPE_REPLAY = 2'd2,
    PIPE_WALK   = 2'd3
  } pipe_kind_e;

  // decision of a pass at P3, presented to the units at P4
  typedef enum logic [2:0] {
    ACT_EXECUTE  = 3'd0,
    ACT_CHAIN    = 3'd1,
    ACT_REPLAY   = 3'd2,
    ACT_COMPLETE = 3'd3,
    ACT_BOUNCE   = 3'd4,
    ACT_REFUSE   = 3'd5
  } act_e;

  typedef struct packed {
    pipe_kind_e  kind;
    act_e        act;
    logic        has_trk;
    trk_t        trk;
    req_t        req;
    trk_t        pred;
    way_t        way;
    logic        way_valid;
    // snoops
    logic        snp_valid;
    snp_op_e     snp_op;
    agent_mask_t snp_targets;
    agent_mask_t snp_fwd;
    // memory and data
    logic        mem_read;
    logic        mem_read_if_no_fwd;
    logic        mem_read_deferred;
    logic        need_dbuf;
    logic        dbuf_valid;
    dbuf_t       dbuf;
    // completion
    cstate_e     grant;
    logic        comp_now;
    logic        wait_ack;
    // eviction of the victim way
    logic        evict_valid;
    trk_t        evict_trk;
    line_t       evict_line;
    sf_state_e   evict_state;
    agent_mask_t evict_holders;
    logic        evict_dbuf_valid;
    dbuf_t       evict_dbuf;
  } pipe_act_t;

  // summary of a tracker's collected snoop responses
  typedef struct packed {
    logic fwded;
    logic data_home;
    logic dirty;
  } snp_sum_t;

  // snoop request into the snoop unit
  typedef struct packed {
    trk_t        trk;
    snp_op_e     op;
    line_t       line;
    agent_mask_t targets;
    agent_mask_t fwd;
    agent_t      fwd_agent;
    txn_t        fwd_txn_id;
  } snp_req_t;

  // response request into the RSP_OUT unit
  typedef struct packed {
    agent_t     agent;
    rspo_flit_t flit;
  } rspo_req_t;

  // source of a memory write: data buffer, I/O slot bytes, or both merged by strobe
  typedef struct packed {
    logic  buf_valid;
    dbuf_t dbuf;
    logic  io;
    slot_t slot;
  } wr_src_t;

  // memory write request from a tracker
  typedef struct packed {
    trk_t    trk;
    line_t   line;
    wr_src_t src;
  } wr_req_t;

  // one RSP_IN flit taken this cycle
  typedef struct packed {
    agent_t     agent;
    rspi_flit_t flit;
  } rsp_lane_t;

  // per-tracker fields the data path needs to route memory and snoop data
  typedef struct packed {
    src_t       src;
    txn_t       txn_id;
    cstate_e    grant;
    logic       dbuf_valid;
    dbuf_t      dbuf;
    logic       mem_to_buf;
    logic       data_to_io;
    logic       atomic;
    logic [2:0] word;
  } trk_route_t;

  // home to I/O port: read data of a line operation, beat 0 first
  typedef struct packed {
    slot_t slot;
    logic  beat;
    logic  err;
    beat_t data;
  } io_rdata_t;

  // home to I/O port: a write line operation holds its memory B, or its write was suppressed
  typedef struct packed {
    slot_t slot;
    logic  err;
  } io_wdone_t;

  // protocol and memory errors, logged by the control unit
  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_NO_CREDIT    = 4'd1,
    ERR_BAD_OPCODE   = 4'd2,
    ERR_MISALIGNED   = 4'd3,
    ERR_SECOND_REQ   = 4'd4,
    ERR_IDLE_TRK     = 4'd5,
    ERR_NOT_SNOOPED  = 4'd6,
    ERR_BAD_ACK      = 4'd7,
    ERR_DISCONNECTED = 4'd8,
    ERR_MEM_WRITE    = 4'd9,
    ERR_MEM_READ     = 4'd10
  } err_kind_e;

  typedef struct packed {
    err_kind_e kind;
    src_t      src;
    addr_t     addr;
  } err_t;

  // errors found by one unit in one cycle, so the log can count every one
  typedef logic [SrcW:0] err_num_t;

  localparam logic [31:0] SetMask = SfSets - 1;
  localparam logic [31:0] BankMask = SfBanks - 1;

  // field extractors read part of their argument by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t line_set(line_t line);
    return set_t'(line[SetW-1:0] & SetMask[SetW-1:0]);
  endfunction

  function automatic line_t addr_line(addr_t addr);
    return addr[AddrW-1:LineOffW];
  endfunction

  function automatic sf_entry_t word_entry(sf_word_t word);
    return sf_entry_t'(word[EntryW-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tag_t line_tag(line_t line);
    return tag_t'(line >> SetIdxBits);
  endfunction

  function automatic line_t make_line(tag_t tag, set_t set);
    set_t set_bits;
    set_bits = set & SetMask[SetW-1:0];
    return (line_t'(tag) << SetIdxBits) | line_t'(set_bits);
  endfunction

  function automatic logic [BankW-1:0] set_bank(set_t set);
    return BankW'(set & SetMask[SetW-1:0] & BankMask[SetW-1:0]);
  endfunction

  function automatic logic [RowW-1:0] set_row(set_t set);
    return RowW'(set >> BankBits);
  endfunction

  function automatic logic is_atomic(req_op_e op);
    return op inside {REQ_ATOMIC_ADD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE, REQ_ATOMIC_SMAX,
                      REQ_ATOMIC_SMIN, REQ_ATOMIC_UMAX, REQ_ATOMIC_UMIN};
  endfunction

  function automatic logic is_io_op(req_op_e op);
    return op inside {REQ_IO_READ, REQ_IO_WRITE_FULL, REQ_IO_WRITE_PARTIAL};
  endfunction

  function automatic logic is_agent_op(req_op_e op);
    return (op <= REQ_MAKE_INVALID) || is_atomic(op);
  endfunction

  function automatic sf_word_t entry_word(sf_entry_t entry, logic plru_node);
    sf_word_t word;
    word = '0;
    word[EntryW-1:0] = entry;
    word[SfPlruBit] = plru_node;
    return word;
  endfunction

  function automatic agent_mask_t agent_onehot(agent_t agent);
    return agent_mask_t'(1) << agent;
  endfunction

endpackage
