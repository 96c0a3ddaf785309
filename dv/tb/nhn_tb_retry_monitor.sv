module nhn_tb_retry_monitor
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input longint unsigned                 cycle_i,
    input agent_mask_t                     req_valid_i,
    input req_flit_t       [NumAgents-1:0] req_flit_i,
    input agent_mask_t                     rspo_valid_i,
    input rspo_flit_t      [NumAgents-1:0] rspo_flit_i,
    input agent_mask_t                     rspi_valid_i,
    input rspi_flit_t      [NumAgents-1:0] rspi_flit_i,
    input agent_mask_t                     dato_valid_i,
    input dato_flit_t      [NumAgents-1:0] dato_flit_i,
    input agent_mask_t                     dati_valid_i,
    input dati_flit_t      [NumAgents-1:0] dati_flit_i,
    input logic                            mem_ar_i,
    input logic            [   AxiIdW-1:0] mem_arid_i,
    input logic                            io_ar_i,
    input logic            [    IoIdW-1:0] io_arid_i,
    input addr_t                           io_araddr_i,
    input logic            [          7:0] io_arlen_i,
    input logic            [          2:0] io_arsize_i,
    input logic            [          3:0] io_arqos_i,
    input logic                            io_rlast_i,
    input logic            [    IoIdW-1:0] io_rid_i,
    input logic                            io_aw_i,
    input logic            [    IoIdW-1:0] io_awid_i,
    input addr_t                           io_awaddr_i,
    input logic            [          7:0] io_awlen_i,
    input logic            [          2:0] io_awsize_i,
    input logic            [          3:0] io_awqos_i,
    input logic                            io_b_i,
    input logic            [    IoIdW-1:0] io_bid_i,
    input logic                            reserve_write_i,
    input logic            [         31:0] write_data_i,
    input logic            [          3:0] write_strobe_i,
    input logic                            aging_write_i,
    input int unsigned                     trk_free_i
);

  // I/O bursts in flight by direction and ID
  localparam int IoRead = 0;
  localparam int IoWrite = 1;
  typedef struct {
    class_t          qos;
    int unsigned     lines;
    longint unsigned accepted;
  } io_burst_t;
  io_burst_t       io_bursts[2][int][$];

  // With +GRANT_TRACE every port event of the retry rules is printed, limited to the cycles
  // from +GRANT_TRACE_FROM to +GRANT_TRACE_TO when those are given.
  bit              trace;
  longint unsigned trace_from;
  longint unsigned trace_to;
  int unsigned     awaiting_ack;
  req_op_e         op_of[NumAgents][int];

  initial begin
    trace = $test$plusargs("GRANT_TRACE");
    if (!$value$plusargs("GRANT_TRACE_FROM=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("GRANT_TRACE_TO=%d", trace_to)) trace_to = '1;
  end

  function automatic bit tracing();
    return trace && cycle_i >= trace_from && cycle_i <= trace_to;
  endfunction

  task automatic print(string event_text);
    $display("GRANT %0d free %0d awaiting_ack %0d %s", cycle_i, trk_free_i, awaiting_ack,
             event_text);
  endtask

  function automatic bit read_of(int a, txn_t txn);
    return op_of[a].exists(int'(txn)) && nhn_tb_retry_stats::is_read(op_of[a][int'(txn)]);
  endfunction

  // lines a burst can touch, at most
  function automatic int unsigned burst_lines(addr_t addr, logic [7:0] len, logic [2:0] size);
    return (int'(addr[5:0]) + (int'(len) + 1) * (1 << size)) / 64 + 1;
  endfunction

  function automatic void burst_open(int direction, int id, logic [3:0] qos, addr_t addr,
                                     logic [7:0] len, logic [2:0] size);
    io_burst_t burst = '{qos[3:2], burst_lines(addr, len, size), cycle_i};
    io_bursts[direction][id].push_back(burst);
    retry_stats.io_lines[burst.qos] += burst.lines;
  endfunction

  // R and B of one ID come in the order of its AR or AW handshakes
  function automatic void burst_close(int direction, int id);
    io_burst_t burst;
    if (!io_bursts[direction].exists(id) || io_bursts[direction][id].size() == 0) return;
    burst = io_bursts[direction][id].pop_front();
    retry_stats.io_lines[burst.qos] -= burst.lines;
    retry_stats.io_hold(cycle_i - burst.accepted);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_ack = 0;
      foreach (io_bursts[direction]) io_bursts[direction].delete();
      if (retry_stats != null) retry_stats.clear();
    end else if (retry_stats != null) begin
      retry_stats.sample_free(trk_free_i);
      retry_stats.trace = trace;
      retry_stats.reserve_tick(cycle_i);
      retry_stats.cycle_begin(cycle_i);

      // tracker holdings seen at the ports
      for (int a = 0; a < NumAgents; a++) begin
        if (rspo_valid_i[a] && rspo_flit_i[a].opcode inside {RSPO_COMP, RSPO_COMP_DBID})
          retry_stats.response(a, int'(rspo_flit_i[a].txn_id), int'(rspo_flit_i[a].trk),
                               rspo_flit_i[a].opcode, 0, rspo_flit_i[a].err, cycle_i);
        if (dato_valid_i[a] && dato_flit_i[a].last)
          retry_stats.response(a, int'(dato_flit_i[a].txn_id), int'(dato_flit_i[a].trk), RSPO_COMP,
                               1, dato_flit_i[a].err, cycle_i);
        if (rspi_valid_i[a] && rspi_flit_i[a].opcode == RSPI_COMP_ACK)
          retry_stats.tracker_end(a, int'(rspi_flit_i[a].trk), 1, cycle_i);
        if (dati_valid_i[a] && dati_flit_i[a].last &&
            dati_flit_i[a].opcode inside {DATI_COPY_BACK, DATI_COPY_CANCEL})
          retry_stats.tracker_end(a, int'(dati_flit_i[a].trk), 0, cycle_i);
      end
      if (io_ar_i)
        burst_open(IoRead, int'(io_arid_i), io_arqos_i, io_araddr_i, io_arlen_i, io_arsize_i);
      if (io_aw_i)
        burst_open(IoWrite, int'(io_awid_i), io_awqos_i, io_awaddr_i, io_awlen_i, io_awsize_i);
      if (io_rlast_i) burst_close(IoRead, int'(io_rid_i));
      if (io_b_i) burst_close(IoWrite, int'(io_bid_i));
      if (reserve_write_i) retry_stats.write_reserve(write_data_i, write_strobe_i, cycle_i);
      if (aging_write_i) retry_stats.write_aging(write_data_i, write_strobe_i, cycle_i);

      // A grant in the cycle of another agent's RetryAck was decided before that agent was
      // owed, so grants are taken first and do not count against it.
      for (int a = 0; a < NumAgents; a++) begin
        if (rspo_valid_i[a] && rspo_flit_i[a].opcode == RSPO_CREDIT_GRANT)
          retry_stats.grant(a, rspo_flit_i[a].qos, cycle_i);
      end
      for (int a = 0; a < NumAgents; a++) begin
        if (rspo_valid_i[a] && rspo_flit_i[a].opcode == RSPO_RETRY_ACK)
          retry_stats.retry(a, rspo_flit_i[a].qos, cycle_i, int'(rspo_flit_i[a].txn_id));
      end
      for (int a = 0; a < NumAgents; a++) begin
        if (!req_valid_i[a]) continue;
        retry_stats.request(a, int'(req_flit_i[a].txn_id), req_flit_i[a].granted,
                            req_flit_i[a].qos, req_flit_i[a].opcode, cycle_i);
        if (req_flit_i[a].granted) retry_stats.resend(a, req_flit_i[a].qos, cycle_i);
      end
      retry_stats.cycle_end(cycle_i);

      // port trace
      for (int a = 0; a < NumAgents; a++) begin
        if (req_valid_i[a]) op_of[a][int'(req_flit_i[a].txn_id)] = req_flit_i[a].opcode;
        if (dato_valid_i[a] && dato_flit_i[a].last && !dato_flit_i[a].err &&
            read_of(a, dato_flit_i[a].txn_id))
          awaiting_ack++;
        if (rspo_valid_i[a] && rspo_flit_i[a].opcode == RSPO_COMP && !rspo_flit_i[a].err &&
            read_of(a, rspo_flit_i[a].txn_id))
          awaiting_ack++;
        if (rspi_valid_i[a] && rspi_flit_i[a].opcode == RSPI_COMP_ACK && awaiting_ack > 0)
          awaiting_ack--;
      end
      if (tracing()) begin
        for (int a = 0; a < NumAgents; a++) begin
          if (req_valid_i[a])
            print($sformatf("REQ agent %0d class %0d op %0d txn %0d%s", a, req_flit_i[a].qos,
                            req_flit_i[a].opcode, req_flit_i[a].txn_id,
                            req_flit_i[a].granted ? " granted" : ""));
          if (rspo_valid_i[a])
            print($sformatf("%s agent %0d class %0d txn %0d trk %0d", rspo_name(rspo_flit_i[a]), a,
                            rspo_flit_i[a].qos, rspo_flit_i[a].txn_id, rspo_flit_i[a].trk));
          if (dato_valid_i[a] && dato_flit_i[a].last)
            print($sformatf("CompData agent %0d txn %0d trk %0d", a, dato_flit_i[a].txn_id,
                            dato_flit_i[a].trk));
          if (rspi_valid_i[a] && rspi_flit_i[a].opcode == RSPI_COMP_ACK)
            print($sformatf("CompAck agent %0d trk %0d", a, rspi_flit_i[a].trk));
        end
        if (mem_ar_i) print($sformatf("AR trk %0d", mem_arid_i));
        if (io_ar_i) print($sformatf("IO_AR class %0d", io_arqos_i[3:2]));
      end
    end
  end

  function automatic string rspo_name(rspo_flit_t flit);
    case (flit.opcode)
      RSPO_RETRY_ACK: return "RetryAck";
      RSPO_CREDIT_GRANT: return "CreditGrant";
      RSPO_COMP_DBID: return "CompDBIDResp";
      default: return "Comp";
    endcase
  endfunction

endmodule
