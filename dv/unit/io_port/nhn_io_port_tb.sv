`timescale 1ns / 1ps

module nhn_io_port_tb;
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_io_pkg::*;
  import nhn_io_model_pkg::*;

  localparam int unsigned NumIds = 1 << IoIdW;
  localparam int unsigned InitCycles = 40;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned CycleLimit = 2000000;

  // home states of a line operation
  localparam int unsigned HomeBuffered = 0;
  localparam int unsigned HomeWaiting = 1;
  localparam int unsigned HomeSecondBeat = 2;
  localparam int unsigned HomeWriteBack = 3;

  class home_op;
    line_op       op;
    int           slot;
    int           state;
    longint       ready_at;
    bit     [1:0] beats_read;
  endclass

  logic             clk;
  logic             rst_n;
  logic             init_done;

  logic             awvalid;
  logic             awready;
  io_id_t           awid;
  addr_t            awaddr;
  logic       [7:0] awlen;
  logic       [2:0] awsize;
  logic       [1:0] awburst;
  logic       [3:0] awqos;
  logic             wvalid;
  logic             wready;
  io_data_t         wdata;
  io_strb_t         wstrb;
  logic             wlast;
  logic             bvalid;
  logic             bready;
  io_id_t           bid;
  logic       [1:0] bresp;
  logic             arvalid;
  logic             arready;
  io_id_t           arid;
  addr_t            araddr;
  logic       [7:0] arlen;
  logic       [2:0] arsize;
  logic       [1:0] arburst;
  logic       [3:0] arqos;
  logic             rvalid;
  logic             rready;
  io_id_t           rid;
  io_data_t         rdata;
  logic       [1:0] rresp;
  logic             rlast;

  logic             io_req_valid;
  req_t             io_req;
  logic             io_req_credit;
  logic             io_wd_rd;
  slot_t            io_wd_slot;
  logic             io_wd_beat;
  beat_t            io_wd_data;
  beat_strb_t       io_wd_strb;
  logic             io_rdata_valid;
  io_rdata_t        io_rdata;
  logic             io_wdone_valid;
  io_wdone_t        io_wdone;

  nhn_io_port u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .s_axi_awvalid_i (awvalid),
      .s_axi_awready_o (awready),
      .s_axi_awid_i    (awid),
      .s_axi_awaddr_i  (awaddr),
      .s_axi_awlen_i   (awlen),
      .s_axi_awsize_i  (awsize),
      .s_axi_awburst_i (awburst),
      .s_axi_awqos_i   (awqos),
      .s_axi_wvalid_i  (wvalid),
      .s_axi_wready_o  (wready),
      .s_axi_wdata_i   (wdata),
      .s_axi_wstrb_i   (wstrb),
      .s_axi_wlast_i   (wlast),
      .s_axi_bvalid_o  (bvalid),
      .s_axi_bready_i  (bready),
      .s_axi_bid_o     (bid),
      .s_axi_bresp_o   (bresp),
      .s_axi_arvalid_i (arvalid),
      .s_axi_arready_o (arready),
      .s_axi_arid_i    (arid),
      .s_axi_araddr_i  (araddr),
      .s_axi_arlen_i   (arlen),
      .s_axi_arsize_i  (arsize),
      .s_axi_arburst_i (arburst),
      .s_axi_arqos_i   (arqos),
      .s_axi_rvalid_o  (rvalid),
      .s_axi_rready_i  (rready),
      .s_axi_rid_o     (rid),
      .s_axi_rdata_o   (rdata),
      .s_axi_rresp_o   (rresp),
      .s_axi_rlast_o   (rlast),
      .io_req_valid_o  (io_req_valid),
      .io_req_o        (io_req),
      .io_req_credit_i (io_req_credit),
      .io_wd_rd_i      (io_wd_rd),
      .io_wd_slot_i    (io_wd_slot),
      .io_wd_beat_i    (io_wd_beat),
      .io_wd_data_o    (io_wd_data),
      .io_wd_strb_o    (io_wd_strb),
      .io_rdata_valid_i(io_rdata_valid),
      .io_rdata_i      (io_rdata),
      .io_wdone_valid_i(io_wdone_valid),
      .io_wdone_i      (io_wdone)
  );

  // test knobs
  string      test_name;
  int         reads_planned;
  int         writes_planned;
  int         pct_bad;
  int         id_count;
  longint     line_base;
  int         line_range;
  int         max_len;
  int         pct_long;
  int         lat_min;
  int         lat_max;
  int         pct_err;
  int         pct_rready;
  int         pct_bready;
  int         pct_wvalid;
  int         pct_avalid;
  int         pct_take;
  int         pct_full;
  bit         copy_mode;
  bit         bhold_mode;
  bit         first_mode;
  bit         reset_mode;
  bit         directed_mode;
  bit         rate_mode;
  int         rate_len;
  int         mem_latency;
  int         data_lat_max;

  // master
  axi_burst   ar_plan         [         $];
  axi_burst   aw_plan         [         $];
  axi_burst   w_plan          [         $];
  axi_burst   w_mon           [         $];
  axi_burst   ar_cur;
  axi_burst   aw_cur;
  axi_burst   r_exp           [    NumIds] [$];
  axi_burst   b_exp           [    NumIds] [$];
  int         serial;
  int         rd_out;
  int         wr_out;
  bit         ar_fire;
  bit         aw_fire;
  bit         w_fire;

  // home
  line_op     rd_ops          [         $];
  line_op     wr_ops          [         $];
  line_op     slot_op         [NumIoSlots];
  home_op     home            [         $];
  line_data_t mem             [longint];
  int         credits_port;
  int         credits_owed;
  int         credits_initial;
  bit         wd_armed;
  line_op     wd_op;
  int         wd_beat;

  // progress and results
  longint     cycle;
  longint     last_progress;
  longint     init_cycle;
  bit         init_seen;
  longint     first_ar_cycle;
  longint     first_aw_cycle;
  int         errors;
  int         reqs_seen;
  longint     first_req_cycle;
  longint     last_req_cycle;
  int         r_beats;
  int         bursts_done;
  int         id_switches;
  int         last_rid;
  bit         traffic_done;
  bit         in_reset;

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "TEST %s FAILED: too many errors", test_name);
  endfunction

  function automatic line_data_t mem_read(longint line);
    return mem.exists(line) ? mem[line] : initial_line(line);
  endfunction

  // stimulus
  function automatic axi_burst new_burst(bit is_write);
    axi_burst burst = new();
    int       roll;
    burst.is_write = is_write;
    burst.serial = serial++;
    burst.id = range(0, id_count - 1);
    burst.qos = range(0, 15);
    burst.strb_mode = chance(pct_full) ? 1 : (chance(5) ? 2 : 0);
    burst.size = chance(60) ? 4 : range(0, 4);
    burst.kind = chance(75) ? BurstIncr : BurstWrap;
    burst.addr = ((line_base + longint'(range(0, line_range - 1))) << 6) + longint'(range(0, 63));
    if (burst.kind == BurstWrap) begin
      burst.len  = (1 << range(1, 4)) - 1;
      burst.addr = burst.addr & ~((64'd1 << burst.size) - 1);
    end else begin
      burst.len = chance(pct_long) ? range(0, 255) : range(0, max_len);
    end

    // keep a legal INCR inside its page, then spoil some bursts on purpose
    if (burst.kind == BurstIncr) begin
      longint bytes = 64'd1 << burst.size;
      longint room = (4096 - (((burst.addr / bytes) * bytes) & 4095)) / bytes;
      if (longint'(burst.len) >= room) burst.len = int'(room - 1);
    end
    if (chance(pct_bad)) begin
      roll = range(0, 5);
      case (roll)
        0: burst.kind = BurstFixed;
        1: burst.kind = 3;
        2: burst.size = range(5, 7);
        3: begin
          burst.kind = BurstIncr;
          burst.size = 4;
          burst.addr = ((burst.addr >> 12) << 12) + 4096 - 16 * range(1, 4);
          burst.len  = range(4, 20);
        end
        4: begin
          burst.kind = BurstWrap;
          burst.len  = 2 * range(1, 7);
        end
        default: begin
          burst.kind = BurstWrap;
          burst.size = range(1, 4);
          burst.len  = 3;
          burst.addr = (burst.addr & ~64'hF) | 64'd1;
        end
      endcase
    end
    burst.plan();
    return burst;
  endfunction

  function automatic axi_burst fixed_burst(bit is_write, longint addr, int len, int size, int kind,
                                           int strb_mode);
    axi_burst burst = new();
    burst.is_write = is_write;
    burst.serial = serial++;
    burst.id = 1;
    burst.qos = 4;
    burst.addr = addr;
    burst.len = len;
    burst.size = size;
    burst.kind = kind;
    burst.strb_mode = strb_mode;
    burst.plan();
    return burst;
  endfunction

  function automatic void plan_directed();
    longint base = line_base << 6;
    for (int dir = 1; dir >= 0; dir--) begin
      bit write = (dir == 1);
      begin
        axi_burst list[$];
        list.push_back(fixed_burst(write, base + 'h000, 3, 4, BurstIncr, 1));
        list.push_back(fixed_burst(write, base + 'h108, 15, 4, BurstIncr, 1));
        list.push_back(fixed_burst(write, base + 'h203, 255, 0, BurstIncr, 0));
        list.push_back(fixed_burst(write, base + 'h302, 20, 2, BurstIncr, 1));
        list.push_back(fixed_burst(write, base + 'h420, 15, 4, BurstWrap, 1));
        list.push_back(fixed_burst(write, base + 'h530, 7, 4, BurstWrap, 1));
        list.push_back(fixed_burst(write, base + 'h618, 3, 3, BurstWrap, 0));
        list.push_back(fixed_burst(write, base + 'h630, 3, 4, BurstWrap, 1));
        list.push_back(fixed_burst(write, base + 'h701, 1, 0, BurstWrap, 1));
        list.push_back(fixed_burst(write, base + 'h1000, 255, 4, BurstIncr, 1));
        list.push_back(fixed_burst(write, base + 'h040, 3, 4, BurstFixed, 1));
        list.push_back(fixed_burst(write, base + 'h080, 3, 4, 3, 1));
        list.push_back(fixed_burst(write, base + 'h0C0, 1, 5, BurstIncr, 1));
        list.push_back(fixed_burst(write, base + 'h1FF0, 1, 4, BurstIncr, 1));
        list.push_back(fixed_burst(write, base + 'h800, 2, 4, BurstWrap, 1));
        list.push_back(fixed_burst(write, base + 'h904, 3, 3, BurstWrap, 1));
        list.push_back(fixed_burst(write, base + 'hA00, 3, 4, BurstIncr, 2));
        list.push_back(fixed_burst(write, base + 'hA40, 7, 3, BurstIncr, 0));
        foreach (list[index]) begin
          if (write) aw_plan.push_back(list[index]);
          else ar_plan.push_back(list[index]);
        end
      end
    end
  endfunction

  function automatic void plan_traffic();
    if (directed_mode) plan_directed();
    for (int index = 0; index < reads_planned; index++) begin
      axi_burst burst;
      if (rate_mode) begin
        burst = fixed_burst(0, (line_base + index) << 6, rate_len, 4, BurstIncr, 1);
        burst.id = index % NumIds;
      end else begin
        burst = new_burst(0);
      end
      ar_plan.push_back(burst);
    end
    for (int index = 0; index < writes_planned; index++) begin
      axi_burst burst;
      if (rate_mode) begin
        burst = fixed_burst(1, (line_base + 4096 + index) << 6, rate_len, 4, BurstIncr, 1);
        burst.id = index % NumIds;
      end else begin
        burst = new_burst(1);
      end
      aw_plan.push_back(burst);
    end
  endfunction

  function automatic bit writes_pending();
    if (aw_plan.size() != 0 || w_plan.size() != 0 || aw_cur != null) return 1;
    for (int id = 0; id < NumIds; id++) if (b_exp[id].size() != 0) return 1;
    return 0;
  endfunction

  function automatic bit reads_pending();
    if (ar_plan.size() != 0 || ar_cur != null) return 1;
    for (int id = 0; id < NumIds; id++) if (r_exp[id].size() != 0) return 1;
    return 0;
  endfunction

  // master, driven between clock edges
  function automatic void drive_master();
    if (ar_fire) ar_cur = null;
    if (aw_fire) aw_cur = null;
    ar_fire = 0;
    aw_fire = 0;

    if (ar_cur == null && ar_plan.size() != 0 && chance(pct_avalid)) begin
      ar_cur = ar_plan.pop_front();
      arid = io_id_t'(ar_cur.id);
      araddr = addr_t'(ar_cur.addr);
      arlen = 8'(ar_cur.len);
      arsize = 3'(ar_cur.size);
      arburst = 2'(ar_cur.kind);
      arqos = 4'(ar_cur.qos);
    end
    arvalid = (ar_cur != null);

    if (aw_cur == null && aw_plan.size() != 0 && chance(pct_avalid)) begin
      aw_cur = aw_plan.pop_front();
      awid = io_id_t'(aw_cur.id);
      awaddr = addr_t'(aw_cur.addr);
      awlen = 8'(aw_cur.len);
      awsize = 3'(aw_cur.size);
      awburst = 2'(aw_cur.kind);
      awqos = 4'(aw_cur.qos);
      w_plan.push_back(aw_cur);
    end
    awvalid = (aw_cur != null);

    if (w_fire || !wvalid) begin
      wvalid = 1'b0;
      if (w_plan.size() != 0 && chance(pct_wvalid)) begin
        axi_burst burst = w_plan[0];
        for (int word = 0; word < IoDataW / 32; word++) wdata[word*32+:32] = $urandom;
        case (burst.strb_mode)
          1: wstrb = '1;
          2: wstrb = '0;
          default: wstrb = io_strb_t'($urandom);
        endcase
        wlast  = (burst.w_sent == burst.len);
        wvalid = 1'b1;
        burst.w_sent++;
        if (burst.w_sent == burst.len + 1) void'(w_plan.pop_front());
      end
    end
    w_fire = 0;

    rready = chance(pct_rready);
    bready = chance(pct_bready);
    if (copy_mode && writes_pending()) rready = 1'b0;
    if (bhold_mode && reads_pending()) bready = 1'b0;
  endfunction

  // home model, driven between clock edges
  function automatic void drive_home();
    int eligible[$];

    io_req_credit = 1'b0;
    if (credits_owed > 0) begin
      io_req_credit = 1'b1;
      credits_owed--;
      credits_port++;
    end

    // the ingress hands buffered operations to trackers in any order
    foreach (home[index]) begin
      if (home[index].state == HomeBuffered && chance(pct_take)) begin
        home[index].state = HomeWaiting;
        if (home[index].op.is_write) begin
          home[index].ready_at = cycle + longint'(range(0, data_lat_max));
        end else begin
          home[index].ready_at = cycle + longint'(range(lat_min, lat_max));
        end
        credits_owed++;
      end
    end

    // read data, beat 0 before beat 1
    io_rdata_valid = 1'b0;
    eligible = home.find_index(item)
        with (!item.op.is_write && item.state != HomeBuffered && item.ready_at <= cycle);
    if (eligible.size() != 0) begin
      home_op entry = home[eligible[range(0, eligible.size()-1)]];
      bit second = (entry.state == HomeSecondBeat);
      if (!second) begin
        entry.op.data = mem_read(entry.op.line);
        entry.op.err  = chance(pct_err);
      end
      io_rdata_valid = 1'b1;
      io_rdata.slot  = slot_t'(entry.slot);
      io_rdata.beat  = second;
      io_rdata.err   = entry.op.err;
      io_rdata.data  = entry.op.err ? beat_t'({8{$urandom}}) : entry.op.data[second*256+:256];
      if (second) begin
        entry.op.served = 1;
        entry.op.done = 1;
        home = home.find(item) with (item != entry);
      end else begin
        entry.state = HomeSecondBeat;
        entry.ready_at = cycle + longint'(range(0, 3));
      end
      last_progress = cycle;
    end

    // write data read from the slot, in any beat order and sometimes twice
    io_wd_rd = 1'b0;
    eligible = home.find_index(item)
        with (item.op.is_write && item.state == HomeWaiting && item.ready_at <= cycle);
    if (eligible.size() != 0) begin
      home_op entry = home[eligible[range(0, eligible.size()-1)]];
      int beat = range(0, 1);
      if (entry.beats_read[beat] && !chance(20)) beat = 1 - beat;
      entry.beats_read[beat] = 1'b1;
      io_wd_rd = 1'b1;
      io_wd_slot = slot_t'(entry.slot);
      io_wd_beat = beat[0];
      if (entry.beats_read == 2'b11) begin
        entry.state = HomeWriteBack;
        entry.ready_at = cycle + longint'(range(lat_min, lat_max));
      end
    end

    // memory B, in any order
    io_wdone_valid = 1'b0;
    eligible = home.find_index(item) with (item.state == HomeWriteBack && item.ready_at <= cycle);
    if (eligible.size() != 0) begin
      home_op entry = home[eligible[range(0, eligible.size()-1)]];
      entry.op.err = chance(pct_err);
      if (!entry.op.err) begin
        line_data_t line = mem_read(entry.op.line);
        for (int byte_idx = 0; byte_idx < 64; byte_idx++) begin
          if (entry.op.strb[byte_idx]) line[byte_idx*8+:8] = entry.op.data[byte_idx*8+:8];
        end
        mem[entry.op.line] = line;
      end
      entry.op.done = 1;
      io_wdone_valid = 1'b1;
      io_wdone.slot = slot_t'(entry.slot);
      io_wdone.err = entry.op.err;
      home = home.find(item) with (item != entry);
      last_progress = cycle;
    end
  endfunction

  // checks on every clock edge
  function automatic void check_request();
    line_op op;
    int     slot;
    longint line;
    if (!io_req_valid) return;
    last_progress = cycle;
    reqs_seen++;
    if (reqs_seen == 1) first_req_cycle = cycle;
    last_req_cycle = cycle;
    if (credits_port == 0) fail("line operation sent without a credit");
    credits_port--;
    line = longint'(io_req.addr >> 6);
    if (io_req.addr[5:0] != '0) fail("line operation address not line aligned");
    if (io_req.src != src_t'(IoSrc)) fail("line operation source is not the I/O port");
    if (io_req.granted) fail("line operation sent as granted");
    slot = int'(io_req.txn_id);
    if (slot >= NumIoSlots) begin
      fail($sformatf("txn_id %0d is not a slot", slot));
      return;
    end
    if (io_req.opcode == REQ_IO_READ) begin
      if (rd_ops.size() == 0) begin
        fail("read line operation with no read outstanding");
        return;
      end
      op = rd_ops.pop_front();
    end else if (io_req.opcode inside {REQ_IO_WRITE_FULL, REQ_IO_WRITE_PARTIAL}) begin
      if (wr_ops.size() == 0) begin
        fail("write line operation with no write outstanding");
        return;
      end
      op = wr_ops.pop_front();
      if (!op.complete) fail($sformatf("write to line %0h sent before all its data", line));
      if ((op.strb == '1) != (io_req.opcode == REQ_IO_WRITE_FULL)) begin
        fail($sformatf(
             "write to line %0h sent as %s with strobes %h", line, io_req.opcode.name(), op.strb));
      end
    end else begin
      fail($sformatf("opcode %0d is not an I/O line operation", io_req.opcode));
      return;
    end
    if (op.line != line) fail($sformatf("line operation to %0h, expected %0h", line, op.line));
    if (int'(io_req.qos) != op.qos) fail($sformatf("class %0d, expected %0d", io_req.qos, op.qos));
    foreach (home[index]) begin
      if (home[index].op.line == line) begin
        fail($sformatf("line %0h sent while an older operation to it is at the home", line));
      end
    end
    if (slot_op[slot] != null) begin
      if (!slot_op[slot].done)
        fail($sformatf("slot %0d reused while its line is at the home", slot));
      // the last beat may still wait in the R register
      if (!slot_op[slot].is_write && slot_op[slot].r_sent + 1 < slot_op[slot].beats) begin
        fail($sformatf("slot %0d reused before its R beats were presented", slot));
      end
    end
    op.issued = 1;
    slot_op[slot] = op;
    begin
      home_op entry = new();
      entry.op = op;
      entry.slot = slot;
      entry.state = HomeBuffered;
      home.push_back(entry);
    end
  endfunction

  function automatic void check_write_data();
    if (wd_armed && wd_op != null) begin
      line_mask_t strb = wd_op.strb;
      line_data_t data = wd_op.data;
      if (io_wd_strb != strb[wd_beat*32+:32]) begin
        fail($sformatf("write data strobes %h, expected %h", io_wd_strb, strb[wd_beat*32+:32]));
      end
      for (int byte_idx = 0; byte_idx < 32; byte_idx++) begin
        if (strb[wd_beat*32+byte_idx] && io_wd_data[byte_idx*8+:8] != data[(wd_beat*32+byte_idx)*8+:8]) begin
          fail($sformatf(
               "write data byte %0d of line %0h wrong", wd_beat * 32 + byte_idx, wd_op.line));
          break;
        end
      end
    end
    wd_armed = io_wd_rd;
    if (io_wd_rd) begin
      wd_op   = slot_op[io_wd_slot];
      wd_beat = int'(io_wd_beat);
    end
  endfunction

  function automatic void check_master();
    // AR and AW
    if (arvalid && arready) begin
      if (rd_out >= IoTags) fail("AR accepted with 16 reads outstanding");
      if (first_ar_cycle < 0) first_ar_cycle = cycle;
      r_exp[ar_cur.id].push_back(ar_cur);
      foreach (ar_cur.ops[index]) rd_ops.push_back(ar_cur.ops[index]);
      rd_out++;
      ar_fire = 1;
      last_progress = cycle;
    end
    if (awvalid && awready) begin
      if (wr_out >= IoTags) fail("AW accepted with 16 writes outstanding");
      if (first_aw_cycle < 0) first_aw_cycle = cycle;
      b_exp[aw_cur.id].push_back(aw_cur);
      w_mon.push_back(aw_cur);
      foreach (aw_cur.ops[index]) wr_ops.push_back(aw_cur.ops[index]);
      wr_out++;
      aw_fire = 1;
      last_progress = cycle;
    end
    if (init_seen && cycle > init_cycle && !(arvalid && arready) && rd_out < IoTags && !arready) begin
      fail("ARREADY low with fewer than 16 reads outstanding");
    end
    if (init_seen && cycle > init_cycle && !(awvalid && awready) && wr_out < IoTags && !awready) begin
      fail("AWREADY low with fewer than 16 writes outstanding");
    end

    // W
    if (wvalid && wready) begin
      axi_burst burst;
      w_fire = 1;
      last_progress = cycle;
      if (w_mon.size() == 0) begin
        fail("W beat accepted before its AW");
        return;
      end
      burst = w_mon[0];
      if (!burst.bad) begin
        int beat = burst.w_seen;
        line_op op = burst.ops[burst.beat_op[beat]];
        int base = int'(burst.beat_addr[beat] & 48);
        for (int lane = burst.lane_low(beat); lane <= burst.lane_high(beat); lane++) begin
          if (wstrb[lane]) begin
            op.data[(base+lane)*8+:8] = wdata[lane*8+:8];
            op.strb[base+lane] = 1'b1;
          end
        end
        op.beats_seen++;
        if (op.beats_seen == op.beats) op.complete = 1;
      end
      burst.w_seen++;
      if (burst.w_seen == burst.len + 1) void'(w_mon.pop_front());
    end

    // R
    if (rvalid && rready) begin
      axi_burst burst;
      int       beat;
      int       expect_resp;
      last_progress = cycle;
      r_beats++;
      if (r_beats > 1 && int'(rid) != last_rid) id_switches++;
      last_rid = int'(rid);
      if (r_exp[rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read outstanding", rid));
        return;
      end
      burst = r_exp[rid][0];
      beat = burst.beats_done;
      expect_resp = RespSlvErr;
      if (!burst.bad) begin
        line_op op = burst.ops[burst.beat_op[beat]];
        int base = int'(burst.beat_addr[beat] & 48);
        if (!op.served) fail($sformatf("R beat of line %0h before the home returned it", op.line));
        expect_resp = op.err ? RespSlvErr : RespOkay;
        if (!op.err) begin
          for (int lane = burst.lane_low(beat); lane <= burst.lane_high(beat); lane++) begin
            if (rdata[lane*8+:8] != op.data[(base+lane)*8+:8]) begin
              fail($sformatf(
                   "ID %0d burst %0d beat %0d lane %0d: %h, expected %h",
                   rid,
                   burst.serial,
                   beat,
                   lane,
                   rdata[lane*8+:8],
                   op.data[(base+lane)*8+:8]
                   ));
              break;
            end
          end
        end
        op.r_sent++;
      end
      if (int'(rresp) != expect_resp) begin
        fail($sformatf(
             "ID %0d burst %0d beat %0d RRESP %0d, expected %0d",
             rid,
             burst.serial,
             beat,
             rresp,
             expect_resp
             ));
      end
      if (rlast != (beat == burst.len)) fail($sformatf("RLAST wrong on beat %0d", beat));
      burst.beats_done++;
      if (burst.beats_done == burst.len + 1) begin
        void'(r_exp[rid].pop_front());
        rd_out--;
        bursts_done++;
      end
    end

    // B
    if (bvalid && bready) begin
      axi_burst burst;
      int       expect_resp;
      last_progress = cycle;
      if (b_exp[bid].size() == 0) begin
        fail($sformatf("B for ID %0d with no write outstanding", bid));
        return;
      end
      burst = b_exp[bid].pop_front();
      if (burst.w_seen != burst.len + 1) fail("B before the last W beat");
      expect_resp = burst.bad ? RespSlvErr : RespOkay;
      foreach (burst.ops[index]) begin
        if (!burst.ops[index].done)
          fail($sformatf("B before line %0h was written", burst.ops[index].line));
        if (burst.ops[index].err) expect_resp = RespSlvErr;
      end
      if (int'(bresp) != expect_resp) begin
        fail($sformatf(
             "ID %0d burst %0d BRESP %0d, expected %0d", bid, burst.serial, bresp, expect_resp));
      end
      wr_out--;
      bursts_done++;
    end
  endfunction

  always @(posedge clk) begin
    // random initial state holds until the first edge, which applies the reset
    if (!rst_n && cycle > 0) begin
      if (arready || awready || wready || rvalid || bvalid || io_req_valid) begin
        fail("port active in reset");
      end
    end else if (rst_n) begin
      if (init_done && !init_seen) begin
        init_seen  = 1;
        init_cycle = cycle;
      end
      if (!init_seen || cycle == init_cycle) begin
        if (arready || awready || wready) fail("AXI ready before the SF walk ended");
      end
      check_write_data();
      check_request();
      check_master();
    end
    cycle++;
  end

  always @(negedge clk) begin
    if (rst_n && !in_reset) begin
      drive_master();
      if (init_done) drive_home();
    end
  end

  function automatic void clear_state();
    ar_plan.delete();
    aw_plan.delete();
    w_plan.delete();
    w_mon.delete();
    ar_cur = null;
    aw_cur = null;
    for (int id = 0; id < NumIds; id++) begin
      r_exp[id].delete();
      b_exp[id].delete();
    end
    rd_ops.delete();
    wr_ops.delete();
    for (int slot = 0; slot < NumIoSlots; slot++) slot_op[slot] = null;
    home.delete();
    rd_out = 0;
    wr_out = 0;
    ar_fire = 0;
    aw_fire = 0;
    w_fire = 0;
    credits_port = 0;
    credits_owed = 0;
    wd_armed = 0;
    init_seen = 0;
    first_ar_cycle = -1;
    first_aw_cycle = -1;
  endfunction

  task automatic reset_port(int cycles);
    in_reset = 1;
    rst_n = 1'b0;
    init_done = 1'b0;
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    io_req_credit = 1'b0;
    io_rdata_valid = 1'b0;
    io_wdone_valid = 1'b0;
    io_wd_rd = 1'b0;
    clear_state();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  task automatic start_traffic();
    plan_traffic();
    // in the first-cycle test AR and AW are already presented when the walk ends
    if (first_mode) begin
      drive_master();
    end
    repeat (InitCycles) @(negedge clk);
    init_done = 1'b1;
    credits_owed = IoReqCredits;
  endtask

  function automatic bit all_done();
    return !reads_pending() && !writes_pending() && home.size() == 0 && rd_ops.size() == 0
        && wr_ops.size() == 0 && w_mon.size() == 0;
  endfunction

  task automatic run_until_done();
    last_progress = cycle;
    while (!all_done()) begin
      @(negedge clk);
      if (cycle - last_progress > StallLimit) begin
        $fatal(
            1,
            "TEST %s FAILED: no progress for %0d cycles (reads left %0d, writes left %0d, home %0d)",
            test_name, StallLimit, rd_out, wr_out, home.size());
      end
      if (cycle > CycleLimit) $fatal(1, "TEST %s FAILED: cycle limit", test_name);
    end
  endtask

  task automatic set_knobs();
    reads_planned = 300;
    writes_planned = 300;
    pct_bad = 6;
    id_count = NumIds;
    line_base = 64'h1234_5600;
    line_range = 256;
    max_len = 15;
    pct_long = 5;
    lat_min = 0;
    lat_max = 40;
    pct_err = 3;
    pct_rready = 75;
    pct_bready = 75;
    pct_wvalid = 85;
    pct_avalid = 50;
    pct_take = 50;
    pct_full = 60;
    copy_mode = 0;
    bhold_mode = 0;
    first_mode = 0;
    reset_mode = 0;
    directed_mode = 0;
    rate_mode = 0;
    rate_len = 0;
    mem_latency = 0;
    data_lat_max = -1;
    case (test_name)
      "io_port/first": begin
        first_mode = 1;
        pct_avalid = 100;
        reads_planned = 20;
        writes_planned = 20;
      end
      "io_port/directed": begin
        directed_mode = 1;
        reads_planned = 0;
        writes_planned = 0;
        pct_err = 0;
      end
      "io_port/random": ;
      "io_port/order": begin
        id_count = 2;
        max_len = 3;
        lat_max = 150;
        pct_take = 20;
        reads_planned = 400;
        writes_planned = 400;
      end
      "io_port/hold": begin
        line_range = 3;
        id_count = 4;
        max_len = 5;
        lat_max = 20;
      end
      "io_port/copy": begin
        copy_mode = 1;
        reads_planned = 150;
        writes_planned = 150;
      end
      "io_port/bhold": begin
        bhold_mode = 1;
        reads_planned = 150;
        writes_planned = 150;
      end
      "io_port/reset": reset_mode = 1;
      "io_port/rate_read": begin
        rate_mode = 1;
        writes_planned = 0;
        reads_planned = 2000;
      end
      "io_port/rate_write": begin
        rate_mode = 1;
        reads_planned = 0;
        writes_planned = 2000;
      end
      "io_port/rate_mixed": begin
        rate_mode = 1;
        reads_planned = 2000;
        writes_planned = 2000;
      end
      "io_port/rate_line": begin
        rate_mode = 1;
        rate_len = 3;
        reads_planned = 1000;
        writes_planned = 1000;
      end
      "io_port/bw_read": begin
        rate_mode = 1;
        rate_len = 3;
        mem_latency = 120;
        reads_planned = 400;
        writes_planned = 0;
      end
      "io_port/bw_mixed": begin
        rate_mode = 1;
        rate_len = 3;
        mem_latency = 120;
        reads_planned = 400;
        writes_planned = 400;
      end
      "io_port/bw_write": begin
        rate_mode = 1;
        rate_len = 3;
        mem_latency = 120;
        reads_planned = 0;
        writes_planned = 400;
      end
      default: $fatal(1, "TEST %s FAILED: unknown test", test_name);
    endcase
    if (data_lat_max < 0) data_lat_max = lat_max;
    if (rate_mode) begin
      pct_bad = 0;
      pct_err = 0;
      lat_min = mem_latency;
      lat_max = mem_latency;
      data_lat_max = 1;
      pct_rready = 100;
      pct_bready = 100;
      pct_wvalid = 100;
      pct_avalid = 100;
      pct_take = 100;
    end
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "io_port/random";
    cycle  = 0;
    errors = 0;
    serial = 0;
    set_knobs();
    wvalid = 1'b0;
    reset_port(5);
    start_traffic();

    if (first_mode) begin
      @(negedge clk);
      @(negedge clk);
      if (first_ar_cycle != init_cycle + 1 || first_aw_cycle != init_cycle + 1) begin
        fail($sformatf(
             "first AR at %0d and AW at %0d, walk ended at %0d",
             first_ar_cycle,
             first_aw_cycle,
             init_cycle
             ));
      end
    end

    if (reset_mode) begin
      repeat (range(1500, 3000)) @(negedge clk);
      $display("reset with %0d reads and %0d writes outstanding", rd_out, wr_out);
      reset_port(range(1, 6));
      start_traffic();
    end

    run_until_done();

    if (rate_mode) begin
      $display("RESULT %s line operations per cycle %0.3f (%0d over %0d cycles)", test_name,
               real'(reqs_seen) / real'(last_req_cycle - first_req_cycle + 1), reqs_seen,
               last_req_cycle - first_req_cycle + 1);
    end
    $display("bursts %0d, R beats %0d, R ID switches %0d, cycles %0d", bursts_done, r_beats,
             id_switches, cycle);
    if (errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST %s FAILED", test_name);
    end
  end

endmodule
