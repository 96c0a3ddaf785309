module nhn_tb_axi_mem
  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic  [  AxiIdW-1:0] awid_i,
    input  addr_t                awaddr_i,
    input  logic  [         7:0] awlen_i,
    input  logic  [         2:0] awsize_i,
    input  logic  [         1:0] awburst_i,
    input  logic                 wvalid_i,
    output logic                 wready_o,
    input  logic  [AxiDataW-1:0] wdata_i,
    input  logic  [AxiStrbW-1:0] wstrb_i,
    input  logic                 wlast_i,
    output logic                 bvalid_o,
    input  logic                 bready_i,
    output logic  [  AxiIdW-1:0] bid_o,
    output logic  [         1:0] bresp_o,
    input  logic                 arvalid_i,
    output logic                 arready_o,
    input  logic  [  AxiIdW-1:0] arid_i,
    input  addr_t                araddr_i,
    input  logic  [         7:0] arlen_i,
    input  logic  [         2:0] arsize_i,
    input  logic  [         1:0] arburst_i,
    output logic                 rvalid_o,
    input  logic                 rready_i,
    output logic  [  AxiIdW-1:0] rid_o,
    output logic  [AxiDataW-1:0] rdata_o,
    output logic  [         1:0] rresp_o,
    output logic                 rlast_o
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
    line_data_t        data;
    longint unsigned   due;
    bit                err;
  } burst_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_t             line;
  } aw_t;

  burst_t                         reads        [$];
  burst_t                         writes       [$];
  aw_t                            aw_q         [$];
  logic            [AxiDataW-1:0] w_q          [$];
  longint unsigned                cycle;
  int                             read_active;
  int                             read_beat;
  int                             write_active;
  longint unsigned                r_free_cycle;

  function automatic bit ready_draw();
    return mem_fixed || chance(mem_ready_pct);
  endfunction

  function automatic bit check_burst(string channel, addr_t addr, logic [7:0] len, logic [2:0] size,
                                     logic [1:0] burst);
    if (addr[LineOffW-1:0] != '0 || len != 8'd1 || size != 3'd5 || burst != 2'b01) begin
      fail($sformatf(
           "memory %s: addr %h len %0d size %0d burst %0d is not one line",
           channel,
           addr,
           len,
           size,
           burst
           ));
      return 0;
    end
    return 1;
  endfunction

  // the oldest burst of each ID is the only one that may go
  function automatic bit first_of_id(ref burst_t queue[$], input int index);
    for (int k = 0; k < index; k++) if (queue[k].id == queue[index].id) return 0;
    return 1;
  endfunction

  function automatic int choose(ref burst_t queue[$], input longint unsigned at,
                                input bit in_order);
    int eligible[$];
    for (int k = 0; k < queue.size(); k++) begin
      if (queue[k].due <= at && first_of_id(queue, k)) begin
        if (in_order) return k;
        eligible.push_back(k);
      end
    end
    if (eligible.size() == 0) return -1;
    return eligible[$urandom%eligible.size()];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      aw_q.delete();
      w_q.delete();
      mem_aw_lines.delete();
      mem_issued.delete();
      mem_writes_pending = 0;
      read_active <= -1;
      read_beat <= 0;
      write_active <= -1;
      r_free_cycle <= 0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      rvalid_o <= 1'b0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
    end else begin
      automatic int pick_index;
      automatic int r_index = read_active;
      automatic int r_beat = read_beat;
      automatic int b_index = write_active;

      // read address
      if (arvalid_i && arready_o) begin
        automatic burst_t rd;
        void'(check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i));
        rd.id   = arid_i;
        rd.line = addr_line(araddr_i);
        if (mem_aw_lines.exists(rd.line)) begin
          fail($sformatf("memory AR for line %h while a write to it is in flight", rd.line));
        end
        rd.data = mem_read(rd.line);
        rd.due  = cycle + 64'(mem_fixed ? mem_fixed_latency : pick(mem_lat_min, mem_lat_max));
        rd.err  = !mem_fixed && chance(mem_rerr_pct);
        if (mem_rerr_line.exists(rd.line)) begin
          rd.err = 1;
          mem_rerr_line.delete(rd.line);
        end
        if (rd.err) mem_rerr_count++;
        if (rd.err) mem_rerr_cycle[rd.line] = cycle;
        mem_ar_count++;
        if (verbose) $display("%0d memory AR line %h id %0d", cycle, rd.line, rd.id);
        mem_ar_cycle[rd.line] = cycle;
        reads.push_back(rd);
      end

      // read data
      if (rvalid_o && rready_i) begin
        if (r_beat == 1) begin
          reads.delete(r_index);
          r_index = -1;
          r_beat  = 0;
        end else begin
          r_beat = 1;
        end
      end
      if (!(rvalid_o && !rready_i)) begin
        rvalid_o <= 1'b0;
        if (r_index < 0) begin
          pick_index = choose(reads, cycle + 1, mem_fixed);
          if (pick_index >= 0 && !mem_fixed && chance(mem_rgap_pct)) begin
            stall("R");
          end else if (pick_index >= 0) begin
            if (mem_fixed && reads[pick_index].due < cycle + 1) mem_fixed_slips++;
            r_index = pick_index;
            r_beat  = 0;
          end
        end
        if (r_index >= 0 && (r_beat == 0 || mem_fixed || !chance(mem_rgap_pct))) begin
          rvalid_o <= 1'b1;
          rid_o <= reads[r_index].id;
          rdata_o <= reads[r_index].data[r_beat*AxiDataW+:AxiDataW];
          rresp_o <= reads[r_index].err ? RespSlverr : RespOkay;
          rlast_o <= (r_beat == 1);
        end
      end
      read_active <= r_index;
      read_beat   <= r_beat;

      // write address and data
      if (awvalid_i && awready_o) begin
        automatic aw_t aw;
        void'(check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i));
        aw.id   = awid_i;
        aw.line = addr_line(awaddr_i);
        if (mem_aw_lines.exists(aw.line)) begin
          fail($sformatf("memory AW for line %h while a write to it is in flight", aw.line));
          mem_aw_lines[aw.line]++;
        end else begin
          mem_aw_lines[aw.line] = 1;
        end
        mem_aw_count++;
        if (verbose) $display("%0d memory AW line %h id %0d", cycle, aw.line, aw.id);
        if (mem_aw_total.exists(aw.line)) mem_aw_total[aw.line]++;
        else mem_aw_total[aw.line] = 1;
        aw_q.push_back(aw);
      end
      if (wvalid_i && wready_o) begin
        if (wstrb_i != '1) fail("memory W with a partial strobe");
        if (int'(wlast_i) != w_q.size() % 2) fail("memory W burst is not two beats");
        w_q.push_back(wdata_i);
      end
      if (aw_q.size() > 0 && w_q.size() >= 2) begin
        automatic burst_t wr;
        wr.id = aw_q[0].id;
        wr.line = aw_q[0].line;
        wr.data = {w_q[1], w_q[0]};
        wr.due = cycle + 64'(mem_fixed ? mem_fixed_write_latency :
                                 pick(mem_lat_min / 2 + 1, mem_lat_max / 2 + 1));
        wr.err = !mem_fixed && chance(mem_berr_pct);
        if (mem_berr_line.exists(wr.line)) begin
          wr.err = 1;
          mem_berr_line.delete(wr.line);
        end
        if (wr.err) mem_berr_count++;
        if (wr.err) mem_berr_cycle[wr.line] = cycle;

        // the model sees the write before mem_ordered returns it
        if (atomic_ref != null) atomic_ref.observe_write(wr.line, wr.data);
        mem_issued[wr.line] = wr.data;
        void'(aw_q.pop_front());
        void'(w_q.pop_front());
        void'(w_q.pop_front());
        writes.push_back(wr);
      end

      // write response; memory takes the data only now
      if (bvalid_o && bready_i) begin
        if (verbose)
          $display(
              "%0d memory B line %h id %0d resp %0d",
              cycle,
              writes[b_index].line,
              writes[b_index].id,
              bresp_o
          );
        mem_data[writes[b_index].line] = writes[b_index].data;
        if (mem_aw_lines[writes[b_index].line] > 1) mem_aw_lines[writes[b_index].line]--;
        else begin
          mem_aw_lines.delete(writes[b_index].line);
          mem_issued.delete(writes[b_index].line);
        end
        writes.delete(b_index);
        b_index = -1;
      end
      if (!(bvalid_o && !bready_i)) begin
        bvalid_o <= 1'b0;
        pick_index = mem_hold_b ? -1 : choose(writes, cycle + 1, mem_fixed);
        if (pick_index >= 0 && !ready_draw()) begin
          stall("B");
        end else if (pick_index >= 0) begin
          b_index = pick_index;
          bvalid_o <= 1'b1;
          bid_o <= writes[b_index].id;
          bresp_o <= writes[b_index].err ? RespSlverr : RespOkay;
        end
      end
      write_active <= b_index;

      mem_writes_pending = mem_aw_lines.size();
      if (mem_aw_lines.size() > mem_writes_pending_max)
        mem_writes_pending_max = mem_aw_lines.size();

      // ready for the next cycle
      arready_o <= ready_draw();
      awready_o <= !mem_hold_aw && ready_draw();
      wready_o  <= ready_draw();
    end
  end

  always @(posedge clk_i) cycle <= cycle + 1;

endmodule
