module nhn_ctrl_tb;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_ctrl_pkg::*;

  logic                                  clk;
  logic                                  rst_n;

  // APB
  logic                                  psel;
  logic                                  penable;
  logic                                  pwrite;
  logic        [   ApbAddrW-1:0]         paddr;
  logic        [   ApbDataW-1:0]         pwdata;
  logic        [ ApbDataW/8-1:0]         pstrb;
  logic                                  pready;
  logic        [   ApbDataW-1:0]         prdata;
  logic                                  pslverr;
  logic                                  irq;

  // unit reports and activity
  logic        [NumErrUnits-1:0]         err_valid;
  err_t        [NumErrUnits-1:0]         err;
  err_num_t    [NumErrUnits-1:0]         err_num;
  logic                                  init_done;
  trk_mask_t                             trk_busy;
  src_t        [NumTrackers-1:0]         trk_src;
  trk_mask_t                             trk_free;
  agent_mask_t                           ingress_busy;
  agent_mask_t                           snp_owed;
  agent_mask_t                           rsp_out_busy;

  // outputs
  agent_mask_t                           port_connected;
  agent_mask_t                           req_open;
  agent_mask_t                           snoop_connected;
  logic        [ NumClasses-1:0][TrkW:0] class_reserve;
  logic        [ NumClasses-1:0][   7:0] aging_threshold;
  logic                                  walk_valid;
  set_t                                  walk_set;
  agent_mask_t                           walk_remove;
  agent_mask_t                           walk_absent;
  logic                                  walk_ready;

  nhn_ctrl u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_i      (init_done),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_paddr_i      (paddr),
      .apb_pwdata_i     (pwdata),
      .apb_pstrb_i      (pstrb),
      .apb_pready_o     (pready),
      .apb_prdata_o     (prdata),
      .apb_pslverr_o    (pslverr),
      .irq_o            (irq),
      .err_valid_i      (err_valid),
      .err_i            (err),
      .err_num_i        (err_num),
      .trk_busy_i       (trk_busy),
      .trk_src_i        (trk_src),
      .trk_free_i       (trk_free),
      .ingress_busy_i   (ingress_busy),
      .snp_owed_i       (snp_owed),
      .rsp_out_busy_i   (rsp_out_busy),
      .port_connected_o (port_connected),
      .req_open_o       (req_open),
      .snoop_connected_o(snoop_connected),
      .class_reserve_o  (class_reserve),
      .aging_threshold_o(aging_threshold),
      .walk_valid_o     (walk_valid),
      .walk_set_o       (walk_set),
      .walk_remove_o    (walk_remove),
      .walk_absent_o    (walk_absent),
      .walk_ready_i     (walk_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string       test_name;
  int unsigned seed;
  int          errors;
  longint      cycle;
  int          walk_ready_pct;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "TEST %s FAILED: too many errors", test_name);
  endfunction

  function automatic void expect_eq(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Sweep monitor: the walk passes the sets in order, and an agent leaves the snoop targets
  // exactly when the walk has passed every set while the agent was removed.
  int          sweeps_done;
  int          walk_next;
  int          covered     [NumAgents];
  agent_mask_t remove_prev;
  agent_mask_t snoop_prev;
  agent_mask_t port_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_next   = 0;
      remove_prev = '0;
      snoop_prev  = '1;
      port_prev   = '1;
      foreach (covered[a]) covered[a] = 0;
    end else begin
      for (int a = 0; a < NumAgents; a++) begin
        if (walk_remove[a] && !remove_prev[a]) covered[a] = 0;
      end
      if (walk_valid && walk_ready) begin
        expect_eq("sweep set", longint'(walk_set), longint'(walk_next));
        walk_next = (walk_next == SfSets - 1) ? 0 : walk_next + 1;
        for (int a = 0; a < NumAgents; a++) begin
          if (walk_remove[a] && !walk_absent[a]) fail("swept agent not absent");
          if (walk_remove[a] && snoop_connected[a]) begin
            covered[a]++;
            if (covered[a] == SfSets) sweeps_done++;
          end
        end
      end
      if (walk_valid && !init_done) fail("sweep pass before the initialization walk ended");
      if ((req_open & ~snoop_connected) != '0) fail("requests open to an agent not snooped");
      if ((snoop_connected & ~port_connected) != '0) fail("snooped agent without its ports");
      for (int a = 0; a < NumAgents; a++) begin
        if (snoop_prev[a] && !snoop_connected[a] && covered[a] != SfSets) begin
          fail($sformatf(
               "agent %0d left the snoop targets after %0d of %0d sets", a, covered[a], SfSets));
        end
        if (port_prev[a] && !port_connected[a]) begin
          if (snoop_prev[a]) fail($sformatf("agent %0d ports closed with snoops still open", a));
          if (snp_owed[a]) fail($sformatf("agent %0d ports closed with a snoop owed", a));
          if (rsp_out_busy[a]) fail($sformatf("agent %0d ports closed with a response waiting", a));
        end
        if (!port_connected[a] && walk_remove[a]) fail("a disconnected agent is still removed");
      end
      remove_prev = walk_remove;
      snoop_prev  = snoop_connected;
      port_prev   = port_connected;
    end
  end

  always @(negedge clk) walk_ready <= ($urandom % 100) < walk_ready_pct;

  // APB master
  task automatic apb_access(input logic write, input logic [ApbAddrW-1:0] addr,
                            input logic [ApbDataW-1:0] data, input logic [ApbDataW/8-1:0] strb,
                            output logic [ApbDataW-1:0] rdata, output logic slverr);
    int waited;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strb : '0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 16);
    if (!pready) fail($sformatf("no PREADY for offset 0x%0h", addr));
    if (waited != 1) fail($sformatf("wait states at offset 0x%0h", addr));
    rdata  = prdata;
    slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data, bit expect_err = 0,
                           logic [ApbDataW/8-1:0] strb = '1);
    logic [ApbDataW-1:0] rdata;
    logic                slverr;
    apb_access(1'b1, addr, data, strb, rdata, slverr);
    if (slverr !== expect_err)
      fail($sformatf("write 0x%0h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task automatic reg_read(logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                          input bit expect_err = 0);
    logic slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
    if (slverr !== expect_err)
      fail($sformatf("read 0x%0h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  task automatic reg_check(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected, string what);
    logic [ApbDataW-1:0] data;
    reg_read(addr, data);
    expect_eq(what, longint'(data), longint'(expected));
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= '0;
    pwdata <= '0;
    pstrb <= '0;
    err_valid <= '0;
    err <= '0;
    err_num <= '0;
    trk_busy <= '0;
    trk_free <= '0;
    ingress_busy <= '0;
    snp_owed <= '0;
    rsp_out_busy <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic logic [ApbDataW-1:0] agents_word(agent_mask_t mask);
    return ApbDataW'(mask);
  endfunction

  // registers
  task automatic test_apb();
    logic [ApbDataW-1:0] data;
    logic [ApbDataW-1:0] reserve;
    int                  room;

    // first transfer starts in the first cycle after reset
    reg_check(RegBuildId, {8'(NumDataBufs), 8'(NumTrackers), 8'(NumAgents), 8'(BuildId)},
              "BUILD_ID");
    reg_check(RegSfGeometry, {7'd0, 1'(SfPairVector), 8'(SfWays), 16'(SfSets)}, "SF_GEOMETRY");
    reg_check(RegHomeStatus, 32'd0, "HOME_STATUS before init");
    init_done <= 1'b1;
    @(posedge clk);
    reg_check(RegHomeStatus, 32'd1, "HOME_STATUS after init");
    reg_check(RegConnectCtrl, agents_word('1), "CONNECT_CTRL reset");
    reg_check(RegConnectStatus, agents_word('1), "CONNECT_STATUS reset");
    reg_check(RegConnectBusy, 32'd0, "CONNECT_BUSY reset");
    reg_check(RegClassReserve, {4{8'(ClassReserveDefault)}}, "CLASS_RESERVE reset");
    reg_check(RegAgingThreshold, {4{8'd64}}, "AGING_THRESHOLD reset");
    reg_check(RegErrStatus, 32'd0, "ERR_STATUS reset");
    reg_check(RegErrCount, 32'd0, "ERR_COUNT reset");
    reg_check(RegIrqEnable, 32'd0, "IRQ_ENABLE reset");
    reg_check(RegIrqStatus, 32'd0, "IRQ_STATUS reset");

    // class reservations: legal, then refused, then merged by strobes
    reserve = {8'd1, 8'd2, 8'd0, 8'd3};
    reg_write(RegClassReserve, reserve);
    reg_check(RegClassReserve, reserve, "CLASS_RESERVE written");
    expect_eq("class 0 reservation", longint'(class_reserve[0]), 3);
    expect_eq("class 2 reservation", longint'(class_reserve[2]), 2);
    reg_write(RegClassReserve, {24'd0, 8'(NumTrackers)}, 1);
    reg_check(RegClassReserve, reserve, "CLASS_RESERVE after refused write");
    room = NumTrackers - EvictReserve - 3 - 1;
    reg_write(RegClassReserve, {8'd0, 8'(room), 16'd0}, 1, 4'b0100);
    reg_check(RegClassReserve, reserve, "CLASS_RESERVE after refused byte");
    reg_write(RegClassReserve, {8'd0, 8'(room - 1), 16'd0}, 0, 4'b0100);
    reg_check(RegClassReserve, {8'd1, 8'(room - 1), 8'd0, 8'd3}, "CLASS_RESERVE byte write");
    expect_eq("class 2 reservation", longint'(class_reserve[2]), longint'(room - 1));

    // aging thresholds by strobe
    reg_write(RegAgingThreshold, 32'h11223344, 0, 4'b0101);
    reg_check(RegAgingThreshold, 32'h40224044, "AGING_THRESHOLD byte write");
    expect_eq("class 0 threshold", longint'(aging_threshold[0]), 'h44);
    expect_eq("class 3 threshold", longint'(aging_threshold[3]), 'h40);

    // offsets not listed, read-only writes and unused bits
    reg_read(12'h00C, data, 1);
    reg_read(12'h002, data, 1);
    reg_read(12'hFFC, data, 1);
    reg_write(12'h048, 32'hFFFFFFFF, 1);
    reg_write(RegBuildId, 32'h0, 0);
    reg_check(RegBuildId, {8'(NumDataBufs), 8'(NumTrackers), 8'(NumAgents), 8'(BuildId)},
              "BUILD_ID after write");
    reg_write(RegIrqEnable, 32'hFFFFFFFF);
    reg_check(RegIrqEnable, 32'd1, "IRQ_ENABLE unused bits");
    reg_write(RegIrqEnable, 32'h1, 0, 4'b0010);
    reg_check(RegIrqEnable, 32'd1, "IRQ_ENABLE without its byte strobe");
  endtask

  // error log
  task automatic report(int unit, err_kind_e kind, int src, addr_t addr, int num);
    err_valid[unit] <= 1'b1;
    err[unit] <= '{kind: kind, src: src_t'(src), addr: addr};
    err_num[unit] <= err_num_t'(num);
  endtask

  task automatic report_cycle();
    @(posedge clk);
    err_valid <= '0;
    err_num   <= '0;
  endtask

  task automatic test_errlog();
    logic  [ApbDataW-1:0] data;
    addr_t                addr;

    init_done <= 1'b1;
    addr = 44'hABC_DEF0_1240;

    // three units in one cycle: the log takes the first by unit order
    report(ERR_UNIT_TRK, ERR_BAD_ACK, 1, 44'h123, 2);
    report(ERR_UNIT_SNOOP, ERR_NOT_SNOOPED, NumAgents - 1, addr, 3);
    report(ERR_UNIT_MEM, ERR_MEM_WRITE, 0, 44'h456, 1);
    report_cycle();
    repeat (3) @(posedge clk);
    reg_check(RegErrStatus, {19'd0, 5'(NumAgents - 1), 4'(ERR_NOT_SNOOPED), 4'b0011},
              "ERR_STATUS after one cycle of three units");
    reg_check(RegErrAddrLo, addr[31:0], "ERR_ADDR_LO");
    reg_check(RegErrAddrHi, 32'(addr[43:32]), "ERR_ADDR_HI");
    reg_check(RegErrCount, 32'd6, "ERR_COUNT counts every error");
    reg_check(RegIrqStatus, 32'd1, "IRQ_STATUS");
    if (irq) fail("irq_o high while disabled");

    // interrupt level
    reg_write(RegIrqEnable, 32'd1);
    if (!irq) fail("irq_o low with an enabled error pending");
    reg_write(RegIrqStatus, 32'd1);
    if (irq) fail("irq_o high after IRQ_STATUS was cleared");
    reg_check(RegIrqStatus, 32'd0, "IRQ_STATUS cleared");

    // re-arm: one error is not multiple, a second keeps the first logged
    reg_write(RegErrStatus, 32'd1);
    reg_check(RegErrStatus, 32'd0, "ERR_STATUS re-armed");
    report(ERR_UNIT_DATA, ERR_IDLE_TRK, 2, '0, 1);
    report_cycle();
    repeat (3) @(posedge clk);
    reg_check(RegErrStatus, {19'd0, 5'd2, 4'(ERR_IDLE_TRK), 4'b0001}, "single error");
    if (!irq) fail("irq_o low after a new error");
    report(ERR_UNIT_INGRESS, ERR_BAD_OPCODE, 0, 44'h40, 1);
    report_cycle();
    repeat (3) @(posedge clk);
    reg_check(RegErrStatus, {19'd0, 5'd2, 4'(ERR_IDLE_TRK), 4'b0011}, "second error");
    reg_check(RegErrCount, 32'd8, "ERR_COUNT after two more");

    // clears while errors keep coming lose nothing
    reg_write(RegErrCount, 32'd0, 0, 4'b1000);
    reg_check(RegErrCount, 32'd0, "ERR_COUNT cleared by any strobe");
    fork
      begin
        report(ERR_UNIT_RSP_IN, ERR_NO_CREDIT, 3, '0, 1);
        repeat (11) @(posedge clk);
        report_cycle();
      end
      begin
        repeat (2) @(posedge clk);
        reg_write(RegIrqStatus, 32'd1);
        reg_write(RegErrStatus, 32'd1);
      end
    join
    repeat (3) @(posedge clk);
    reg_check(RegIrqStatus, 32'd1, "IRQ_STATUS set by an error during its clear");
    reg_check(RegErrStatus, {19'd0, 5'd3, 4'(ERR_NO_CREDIT), 4'b0011}, "re-armed under errors");
    reg_check(RegErrCount, 32'd12, "ERR_COUNT under clears");
    reg_write(RegErrCount, 32'd0);
    fork
      begin
        report(ERR_UNIT_RSP_IN, ERR_NO_CREDIT, 3, '0, 1);
        repeat (5) @(posedge clk);
        report_cycle();
      end
      begin
        @(posedge clk);
        reg_write(RegErrCount, 32'd0);
      end
    join
    repeat (3) @(posedge clk);
    reg_read(RegErrCount, data);
    if (data == 0 || data > 6) fail($sformatf("ERR_COUNT %0d after a clear under errors", data));

    // saturation
    repeat (40000 / (NumErrUnits * ((1 << $bits(
        err_num_t
    )) - 1)) + 1) begin
      for (int unit = 0; unit < NumErrUnits; unit++) begin
        err_num[unit] <= '1;
      end
      @(posedge clk);
    end
    err_num <= '0;
    repeat (40000 / (NumErrUnits * ((1 << $bits(
        err_num_t
    )) - 1)) + 1) begin
      for (int unit = 0; unit < NumErrUnits; unit++) begin
        err_num[unit] <= '1;
      end
      @(posedge clk);
    end
    err_num <= '0;
    repeat (3) @(posedge clk);
    reg_check(RegErrCount, 32'hFFFF, "ERR_COUNT saturates");
    reg_write(RegErrCount, 32'd0);
    reg_check(RegErrCount, 32'd0, "ERR_COUNT cleared after saturation");
  endtask

  // connect and disconnect
  task automatic wait_status(int agent, bit value, int limit);
    int waited = 0;
    while (port_connected[agent] != value && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (port_connected[agent] != value)
      fail($sformatf(
           "agent %0d not %s after %0d cycles", agent, value ? "connected" : "disconnected", limit
           ));
  endtask

  task automatic set_ctrl(agent_mask_t mask);
    reg_write(RegConnectCtrl, agents_word(mask));
  endtask

  task automatic test_connect();
    logic [ApbDataW-1:0] data;
    int                  sweep_limit;
    int                  sweeps_at_start;
    int                  other;

    other = 2 % NumAgents;
    sweep_limit = 5 * SfSets + 200;
    for (int trk = 0; trk < NumTrackers; trk++) trk_src[trk] <= src_t'(trk % (NumAgents + 1));
    repeat (4) @(posedge clk);
    init_done <= 1'b1;
    walk_ready_pct = 60;

    // agent 1 busy in every way: nothing is swept until all of it has ended
    trk_busy <= trk_mask_t'(1) << 1;
    ingress_busy <= agent_mask_t'(1) << 1;
    snp_owed <= agent_mask_t'(1) << 1;
    set_ctrl(~(agent_mask_t'(1) << 1));
    @(posedge clk);
    if (req_open[1]) fail("requests still open after the disconnect write");
    reg_check(RegConnectBusy, 32'd2, "CONNECT_BUSY during disconnect");
    reg_check(RegConnectStatus, agents_word('1), "CONNECT_STATUS during disconnect");
    repeat (40) begin
      @(posedge clk);
      if (walk_valid) fail("sweep started with agent 1 still busy");
    end
    ingress_busy <= '0;
    rsp_out_busy <= agent_mask_t'(1) << 1;
    repeat (20) @(posedge clk);
    snp_owed <= '0;
    repeat (20) @(posedge clk);
    rsp_out_busy <= '0;
    repeat (20) @(posedge clk);
    if (walk_valid) fail("sweep started with a transaction of agent 1 live");

    // another agent's tracker is live when the sweep ends, and a snoop to agent 1 arrives
    trk_busy <= (trk_mask_t'(1) << 1) | (trk_mask_t'(1) << other);
    trk_free <= trk_mask_t'(1) << 1;
    @(posedge clk);
    trk_free <= '0;
    trk_busy <= trk_mask_t'(1) << other;
    repeat (10) @(posedge clk);
    if (!walk_valid) fail("no sweep after agent 1 went quiet");
    expect_eq("sweep removes", longint'(walk_remove), 2);
    reg_check(RegHomeStatus, 32'd3, "HOME_STATUS during a sweep");
    snp_owed <= agent_mask_t'(1) << 1;
    sweeps_at_start = sweeps_done;
    while (sweeps_done == sweeps_at_start) @(posedge clk);
    repeat (3) @(posedge clk);
    if (snoop_connected[1]) fail("agent 1 still a snoop target after its sweep");
    if (!port_connected[1]) fail("agent 1 ports closed with a snoop owed");
    repeat (20) @(posedge clk);
    snp_owed <= '0;
    repeat (20) @(posedge clk);
    if (!port_connected[1]) fail("agent 1 ports closed while a live tracker may bring its data");
    rsp_out_busy <= agent_mask_t'(1) << 1;
    trk_free <= trk_mask_t'(1) << other;
    trk_busy <= '0;
    @(posedge clk);
    trk_free <= '0;
    repeat (20) @(posedge clk);
    if (!port_connected[1]) fail("agent 1 ports closed with a response waiting for it");
    rsp_out_busy <= '0;
    wait_status(1, 0, 10);
    reg_check(RegConnectStatus, agents_word(~(agent_mask_t'(1) << 1)), "agent 1 disconnected");
    reg_check(RegConnectBusy, 32'd0, "CONNECT_BUSY after disconnect");
    reg_check(RegHomeStatus, 32'd1, "HOME_STATUS after the sweep");

    // connect again
    set_ctrl('1);
    @(posedge clk);
    if (!port_connected[1] || !req_open[1] || !snoop_connected[1]) fail("agent 1 not connected");
    reg_check(RegConnectStatus, agents_word('1), "agent 1 connected again");

    if (NumAgents < 4) return;

    // two agents at once share one sweep
    sweeps_at_start = sweeps_done;
    set_ctrl(~agent_mask_t'(5));
    repeat (6) @(posedge clk);
    expect_eq("shared sweep", longint'(walk_remove), 5);
    wait_status(0, 0, sweep_limit);
    wait_status(2, 0, 10);
    expect_eq("both swept by one walk", sweeps_done - sweeps_at_start, 2);

    // staggered: agent 3 ends step 2 during agent 1's walk and joins it
    ingress_busy <= agent_mask_t'(8);
    set_ctrl(~agent_mask_t'(4'b1111));
    repeat (6) @(posedge clk);
    expect_eq("agent 1 removed alone", longint'(walk_remove), 2);
    if (!walk_absent[0] || !walk_absent[2] || walk_absent[3])
      fail("absent agents wrong during the sweep");
    repeat (200) @(posedge clk);
    ingress_busy <= '0;
    sweeps_at_start = sweeps_done;
    wait_status(1, 0, sweep_limit);
    if (!port_connected[3]) fail("agent 3 disconnected before the walk passed every set");
    repeat (6) @(posedge clk);
    expect_eq("agent 3 still removed", longint'(walk_remove), 8);
    wait_status(3, 0, sweep_limit);
    expect_eq("both agents swept", sweeps_done - sweeps_at_start, 2);
    reg_check(RegConnectStatus, agents_word(~agent_mask_t'(4'b1111)), "agents 0 to 3 disconnected");

    // connect requested in mid-disconnect waits for it to end
    set_ctrl('1);
    repeat (4) @(posedge clk);
    set_ctrl(~agent_mask_t'(1));
    repeat (6) @(posedge clk);
    set_ctrl('1);
    reg_check(RegConnectBusy, 32'd1, "agent 0 busy");
    wait_status(0, 0, sweep_limit);
    @(posedge clk);
    wait_status(0, 1, 4);
    reg_check(RegConnectStatus, agents_word('1), "reconnected after the disconnect ended");
  endtask

  task automatic test_connect_start();
    init_done <= 1'b1;
    walk_ready_pct = 30;
    set_ctrl(~agent_mask_t'(1));
  endtask

  task automatic test_reset();
    test_connect_start();
    repeat ($urandom_range(SfSets / 2, 10)) @(posedge clk);
    if (!walk_valid) fail("no sweep to interrupt");
    apply_reset();
    @(posedge clk);
    if (walk_valid) fail("sweep after reset");
    if (port_connected != '1 || snoop_connected != '1 || req_open != '1)
      fail("agents not connected after reset");
    reg_check(RegConnectCtrl, agents_word('1), "CONNECT_CTRL after reset");
    reg_check(RegConnectBusy, 32'd0, "CONNECT_BUSY after reset");
    set_ctrl(~agent_mask_t'(1));
    wait_status(0, 0, 5 * SfSets + 200);
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ctrl/apb";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    sweeps_done = 0;
    init_done = 1'b0;
    walk_ready_pct = 100;
    for (int trk = 0; trk < NumTrackers; trk++) trk_src[trk] = '0;
    apply_reset();
    case (test_name)
      "ctrl/apb": test_apb();
      "ctrl/errlog": test_errlog();
      "ctrl/connect": test_connect();
      "ctrl/reset": test_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    repeat (5) @(posedge clk);
    if (errors == 0) $display("TEST %s PASSED", test_name);
    else $display("TEST %s FAILED with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(10 * 400000);
    $fatal(1, "TEST %s FAILED: watchdog", test_name);
  end

endmodule
