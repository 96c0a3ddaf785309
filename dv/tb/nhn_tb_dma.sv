package nhn_tb_dma_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;
  import nhn_tb_pkg::*;

  typedef logic [IoDataW-1:0] io_beat_t;
  typedef logic [IoStrbW-1:0] io_strb_t;
  typedef logic [IoIdW-1:0] io_id_t;

  localparam int unsigned IoBeatBytes = IoDataW / 8;
  localparam int unsigned IoIds = 1 << IoIdW;
  localparam int unsigned PageBytes = 4096;

  localparam logic [1:0] BurstFixed = 2'd0;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [1:0] BurstWrap = 2'd2;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;

  // one visit of a burst to a line
  class nhn_tb_io_segment;
    line_t line;
    line_data_t data;
    line_strb_t lanes;
    line_strb_t strobe;
    int first_beat;
    int last_beat;
    int unsigned tag;
    bit suppressed;
  endclass

  class nhn_tb_io_burst;
    bit write;
    io_id_t id;
    addr_t addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] kind;
    logic [3:0] qos;
    bit served;
    io_beat_t wdata[];
    io_strb_t wstrb[];
    addr_t beat_addr[];
    int beat_segment[];
    nhn_tb_io_segment segments[$];

    // progress
    bit queued;
    bit accepted;
    bit done;
    bit aborted;
    int w_sent;
    int r_seen;
    logic [1:0] resp;
    logic [1:0] rresp[];
    io_beat_t rdata[];
    longint unsigned accept_cycle;
    longint unsigned last_w_cycle;
    longint unsigned done_cycle;

    // SLVERR allowed on a served burst, because a memory error was injected on one of its lines
    bit err_allowed;
    int unsigned serial;
    bit b_checked;

    function int beats();
      return int'(len) + 1;
    endfunction

    function int unsigned bytes_per_beat();
      return 1 << size;
    endfunction

    function bit legal();
      int unsigned nb = bytes_per_beat();
      addr_t aligned = addr & ~addr_t'(nb - 1);
      if (size > 3'd4) return 0;
      case (kind)
        BurstIncr: begin
          addr_t last = aligned + addr_t'(beats() * nb) - 1;
          return (addr >> 12) == (last >> 12);
        end
        BurstWrap: return (len inside {8'd1, 8'd3, 8'd7, 8'd15}) && addr == aligned;
        default:   return 0;
      endcase
    endfunction

    // beat addresses and the line visits, as AXI lays them out
    function void plan();
      int unsigned nb = bytes_per_beat();
      int unsigned span = nb * beats();
      addr_t aligned = addr & ~addr_t'(nb - 1);
      addr_t lower = (addr / span) * span;
      addr_t upper = lower + span;
      nhn_tb_io_segment seg = null;
      served = legal();
      beat_addr = new[beats()];
      beat_segment = new[beats()];
      rresp = new[beats()];
      rdata = new[beats()];
      if (wdata.size() != beats()) begin
        wdata = new[beats()];
        wstrb = new[beats()];
      end
      segments.delete();
      for (int n = 0; n < beats(); n++) begin
        addr_t at;
        if (n == 0) at = addr;
        else if (kind == BurstWrap) begin
          at = (beat_addr[n-1] & ~addr_t'(nb - 1)) + nb;
          if (at >= upper) at = lower;
        end else if (kind == BurstFixed) at = addr;
        else at = aligned + addr_t'(n * nb);
        beat_addr[n] = at;
        if (!served) continue;
        if (seg == null || seg.line != addr_line(at)) begin
          seg = new();
          seg.line = addr_line(at);
          seg.data = '0;
          seg.lanes = '0;
          seg.strobe = '0;
          seg.first_beat = n;
          segments.push_back(seg);
        end
        seg.last_beat   = n;
        beat_segment[n] = segments.size() - 1;
        for (addr_t b = at; b < (at & ~addr_t'(nb - 1)) + nb; b++) begin
          int unsigned lane = int'(b % IoBeatBytes);
          int unsigned offset = int'(b % LineBytes);
          seg.lanes[offset] = 1'b1;
          if (write && wstrb[n][lane]) begin
            seg.strobe[offset] = 1'b1;
            seg.data[offset*8+:8] = wdata[n][lane*8+:8];
          end
        end
      end
    endfunction

    // strobes for the addressed lanes of a beat only
    function io_strb_t lane_mask(int n);
      io_strb_t mask = '0;
      int unsigned nb = bytes_per_beat();
      addr_t at = beat_addr[n];
      for (addr_t b = at; b < (at & ~addr_t'(nb - 1)) + nb; b++) mask[b%IoBeatBytes] = 1'b1;
      return mask;
    endfunction

    function string text();
      string direction = "read";
      if (write) direction = "write";
      return $sformatf(
          "%s id %0d addr %h len %0d size %0d burst %0d", direction, id, addr, len, size, kind
      );
    endfunction
  endclass

  class nhn_tb_dma;
    nhn_tb_ref model;

    nhn_tb_io_burst aw_q[$];
    nhn_tb_io_burst w_q[$];
    nhn_tb_io_burst ar_q[$];
    nhn_tb_io_burst write_open[IoIds][$];
    nhn_tb_io_burst read_open[IoIds][$];
    nhn_tb_io_burst finished[$];
    int unsigned open_count;
    int unsigned reads_open;
    int unsigned writes_open;
    int unsigned open_max;
    int unsigned serial;
    int unsigned tag_next;

    // knobs
    int unsigned rready_busy_pct;
    int unsigned bready_busy_pct;
    int unsigned valid_gap_pct;
    int unsigned w_gap_pct;
    bit hold_r;
    bit hold_b;
    bit copy_mode;
    bit hold_w;

    // random traffic
    bit random_on;
    int unsigned random_pct = 10;
    int unsigned random_write_pct = 50;
    int unsigned random_unserved_pct = 0;
    int unsigned random_max_open = 12;
    int unsigned random_max_beats = 64;
    // share of writes sent as whole aligned lines
    int unsigned random_line_pct = 0;
    io_id_t random_ids[$];
    line_t random_lines[$];

    // logs
    longint unsigned first_aw_cycle;
    longint unsigned first_ar_cycle;
    longint unsigned first_w_cycle;
    int unsigned read_lines_done;
    int unsigned write_lines_done;
    int unsigned bursts_done;
    int unsigned bursts_aborted;
    int unsigned slverr_seen;
    int unsigned read_error_lines;

    // line writes and bursts whose B came after an invalidation answered at least held_min
    // cycles after it arrived
    int unsigned held_min;
    int unsigned held_lines;
    int unsigned held_bursts;
    longint unsigned held_max;

    // memory errors are drawn at random, so SLVERR is taken where one hit a line of the burst,
    // and writes cover whole lines so that no merge can be suppressed
    bit errors_random;

    // outputs for the next cycle
    bit awvalid;
    io_id_t awid;
    addr_t awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic [3:0] awqos;
    bit wvalid;
    io_beat_t wdata;
    io_strb_t wstrb;
    bit wlast;
    bit bready;
    bit arvalid;
    io_id_t arid;
    addr_t araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic [3:0] arqos;
    bit rready;

    function new(nhn_tb_ref model);
      this.model = model;
      for (int k = 0; k < 4; k++) random_ids.push_back(io_id_t'(k));
      reset();
    endfunction

    // a reset of the home ends every burst in flight
    function void reset();
      foreach (aw_q[k]) abort(aw_q[k]);
      foreach (ar_q[k]) abort(ar_q[k]);
      foreach (write_open[i]) foreach (write_open[i][k]) abort(write_open[i][k]);
      foreach (read_open[i]) foreach (read_open[i][k]) abort(read_open[i][k]);
      aw_q.delete();
      w_q.delete();
      ar_q.delete();
      foreach (write_open[i]) write_open[i].delete();
      foreach (read_open[i]) read_open[i].delete();
      open_count = 0;
      reads_open = 0;
      writes_open = 0;
      first_aw_cycle = 0;
      first_ar_cycle = 0;
      first_w_cycle = 0;
      clear_outputs();
    endfunction

    function void abort(nhn_tb_io_burst burst);
      if (burst.done || burst.aborted) return;
      burst.aborted = 1;
      bursts_aborted++;
    endfunction

    function void clear_outputs();
      awvalid = 0;
      awid = '0;
      awaddr = '0;
      awlen = '0;
      awsize = '0;
      awburst = '0;
      awqos = '0;
      wvalid = 0;
      wdata = '0;
      wstrb = '0;
      wlast = 0;
      bready = 0;
      arvalid = 0;
      arid = '0;
      araddr = '0;
      arlen = '0;
      arsize = '0;
      arburst = '0;
      arqos = '0;
      rready = 0;
    endfunction

    function bit idle();
      return aw_q.size() == 0 && ar_q.size() == 0 && w_q.size() == 0 && open_count == 0;
    endfunction

    function bit writes_pending();
      if (aw_q.size() > 0 || w_q.size() > 0) return 1;
      foreach (write_open[i]) if (write_open[i].size() > 0) return 1;
      return 0;
    endfunction

    // a burst with its data; strobes default to every addressed lane
    function nhn_tb_io_burst make(bit write, io_id_t id, addr_t addr, int beats, int size,
                                  logic [1:0] kind = BurstIncr, logic [3:0] qos = '0);
      nhn_tb_io_burst burst = new();
      burst.write = write;
      burst.id = id;
      burst.addr = addr;
      burst.len = 8'(beats - 1);
      burst.size = 3'(size);
      burst.kind = kind;
      burst.qos = qos;
      burst.serial = serial++;
      burst.wdata = new[beats];
      burst.wstrb = new[beats];
      burst.plan();
      foreach (burst.wdata[n]) begin
        burst.wdata[n] = {$urandom, $urandom, $urandom, $urandom};
        burst.wstrb[n] = burst.served ? burst.lane_mask(n) : '1;
      end
      burst.plan();
      return burst;
    endfunction

    function void send(nhn_tb_io_burst burst);
      burst.queued = 1;
      if (burst.write) aw_q.push_back(burst);
      else ar_q.push_back(burst);
    endfunction

    // random legal burst at a line of the pool, or now and then one the port does not serve
    function nhn_tb_io_burst random_burst(bit write);
      nhn_tb_io_burst burst;
      line_t line = random_lines[$urandom%random_lines.size()];
      int size = chance(60) ? 4 : int'($urandom % 5);
      int unsigned nb = 1 << size;
      int beats;
      logic [1:0] kind = chance(70) ? BurstIncr : BurstWrap;
      addr_t addr = {line, LineOffW'($urandom)};
      io_id_t id = random_ids[$urandom%random_ids.size()];
      if (chance(random_unserved_pct)) return random_unserved(write, id, addr);
      if (write && errors_random && addr_line(addr | 44'hfff) - line < 4) line = line - 4;
      if (kind == BurstWrap) begin
        beats = 2 << ($urandom % 4);
        addr &= ~addr_t'(nb - 1);
      end else begin
        int unsigned roll = $urandom % 100;
        int unsigned room;
        if (roll < 45) beats = int'(pick(1, 4));
        else if (roll < 80) beats = int'(pick(5, 16));
        else beats = int'(pick(17, random_max_beats));
        // stay inside the 4 KiB page, sometimes ending exactly at its end
        if (chance(10)) addr = addr | 44'hfc0;
        room = (PageBytes - int'(addr % PageBytes) + (int'(addr % nb))) / nb;
        if (beats > int'(room)) beats = int'(room);
        if (chance(10)) beats = int'(room);
        if (beats > 256) beats = 256;
      end
      if (write && (errors_random || (random_line_pct > 0 && chance(random_line_pct)))) begin
        int unsigned left = PageBytes / LineBytes - int'(line % (PageBytes / LineBytes));
        addr  = {line, LineOffW'(0)};
        beats = 4 * int'(pick(1, 4));
        if (beats > 4 * int'(left)) beats = 4 * int'(left);
        return make(write, id, addr, beats, 4, BurstIncr, 4'($urandom));
      end
      burst = make(write, id, addr, beats, size, kind, 4'($urandom));
      if (write) random_strobes(burst);
      return burst;
    endfunction

    function nhn_tb_io_burst random_unserved(bit write, io_id_t id, addr_t addr);
      case ($urandom % 6)
        0: return make(write, id, addr, int'(pick(1, 8)), 4, BurstFixed);
        1: return make(write, id, addr, int'(pick(1, 4)), 4, 2'd3);
        2: return make(write, id, addr & ~addr_t'(31), int'(pick(1, 4)), int'(pick(5, 7)));
        3: return make(write, id, addr & ~addr_t'(15), 2 * int'(pick(1, 4)) + 1, 4, BurstWrap);
        4: return make(write, id, addr | addr_t'(1), 4, 2, BurstWrap);
        default: return make(write, id, {addr[AddrW-1:12], 12'hff0}, int'(pick(2, 16)), 4);
      endcase
    endfunction

    // some beats full, some partial, a few with no strobe at all
    function void random_strobes(nhn_tb_io_burst burst);
      foreach (burst.wstrb[n]) begin
        int unsigned roll = $urandom % 100;
        io_strb_t lanes = burst.lane_mask(n);
        if (roll < 55) burst.wstrb[n] = lanes;
        else if (roll < 95) burst.wstrb[n] = lanes & io_strb_t'({$urandom, $urandom});
        else burst.wstrb[n] = '0;
      end
      burst.plan();
    endfunction

    function void generate_random();
      if (!random_on || random_lines.size() == 0 || !chance(random_pct)) return;
      if (open_count + aw_q.size() + ar_q.size() >= random_max_open) return;
      send(random_burst(chance(random_write_pct)));
    endfunction

    // one cycle: take the handshakes of the cycle that ended, then drive the next one
    function void step(bit awready, bit wready, bit bvalid, io_id_t bid, logic [1:0] bresp,
                       bit arready, bit rvalid, io_id_t rid, io_beat_t rdata, logic [1:0] rresp,
                       bit rlast);
      bit aw_taken = awvalid && awready;
      bit ar_taken = arvalid && arready;
      bit w_taken = wvalid && wready;
      if (aw_taken) accept(aw_q.pop_front());
      if (ar_taken) accept(ar_q.pop_front());
      if (w_taken) begin
        nhn_tb_io_burst burst = w_q[0];
        if (first_w_cycle == 0) first_w_cycle = now;
        foreach (burst.segments[k])
          if (burst.segments[k].last_beat == burst.w_sent)
            model.io_ready(burst.segments[k].line, burst.segments[k].tag);
        burst.w_sent++;
        if (burst.w_sent == burst.beats()) begin
          burst.last_w_cycle = now;
          void'(w_q.pop_front());
        end
      end
      if (bvalid) check_b_order(bid);
      if (bvalid && bready) take_b(bid, bresp);
      if (rvalid && rready) take_r(rid, rdata, rresp, rlast);
      if (reads_open > IoMaxOutstanding / 2 || writes_open > IoMaxOutstanding / 2)
        fail($sformatf(
             "I/O port holds %0d reads and %0d writes, more than %0d of either",
             reads_open,
             writes_open,
             IoMaxOutstanding / 2
             ));
      if (open_count > open_max) open_max = open_count;

      generate_random();
      drive(aw_taken, ar_taken, w_taken);
    endfunction

    function void accept(nhn_tb_io_burst burst);
      burst.accepted = 1;
      burst.accept_cycle = now;
      open_count++;
      if (burst.write) writes_open++;
      else reads_open++;
      if (burst.write) begin
        if (first_aw_cycle == 0) first_aw_cycle = now;
        write_open[burst.id].push_back(burst);
        w_q.push_back(burst);
        foreach (burst.segments[k]) begin
          burst.segments[k].tag = tag_next++;
          model.io_write(burst.segments[k].line, burst.segments[k].data, burst.segments[k].strobe,
                         burst.segments[k].tag);
        end
      end else begin
        if (first_ar_cycle == 0) first_ar_cycle = now;
        read_open[burst.id].push_back(burst);

        // memory can change under a line before the write that changed it is known to be done,
        // so the value at acceptance is kept
        foreach (burst.segments[k]) model.note(burst.segments[k].line);
      end
      if (verbose) $display("%0d DMA accepted %s", now, burst.text());
    endfunction

    // B waits until every agent has answered the invalidation of each line of the burst
    function void check_b_order(io_id_t bid);
      nhn_tb_io_burst burst;
      if (write_open[bid].size() == 0 || write_open[bid][0].b_checked) return;
      burst = write_open[bid][0];
      burst.b_checked = 1;
      foreach (burst.segments[k]) begin
        string early = model.io_b_early(burst.segments[k].line, burst.segments[k].tag, now);
        if (early != "")
          fail($sformatf("I/O B for %s while line %h is not yet invalidated: %s", burst.text(),
                         burst.segments[k].line, early));
      end
    endfunction

    function void take_b(io_id_t bid, logic [1:0] bresp);
      nhn_tb_io_burst burst;
      if (write_open[bid].size() == 0) begin
        fail($sformatf("I/O B for id %0d with no write open", bid));
        return;
      end
      burst = write_open[bid].pop_front();
      if (burst.w_sent != burst.beats())
        fail($sformatf("I/O B before the last W beat of %s", burst.text()));
      burst.resp = bresp;
      if (verbose) $display("%0d DMA B resp %0d for %s", now, bresp, burst.text());
      if (!burst.served) begin
        if (bresp != RespSlverr)
          fail($sformatf("I/O unserved %s answered with B %0d, not SLVERR", burst.text(), bresp));
      end else if (bresp != RespOkay && !(bresp == RespSlverr && (burst.err_allowed || memory_error(
              burst
          )))) begin
        fail($sformatf("I/O %s answered with B %0d", burst.text(), bresp));
      end
      if (bresp == RespSlverr) slverr_seen++;
      count_held(burst);
      foreach (burst.segments[k]) begin
        model.io_commit(burst.segments[k].line, burst.segments[k].tag,
                        burst.segments[k].suppressed);
        write_lines_done++;
      end
      complete(burst);
    endfunction

    function void count_held(nhn_tb_io_burst burst);
      bit held = 0;
      foreach (burst.segments[k]) begin
        longint unsigned cycles = model.io_write_held(burst.segments[k].line, burst.segments[k].tag);
        if (cycles > held_max) held_max = cycles;
        if (held_min == 0 || cycles < held_min) continue;
        held_lines++;
        held = 1;
      end
      if (held) held_bursts++;
    endfunction

    function void take_r(io_id_t rid, io_beat_t data, logic [1:0] resp, bit last);
      nhn_tb_io_burst burst;
      int n;
      if (read_open[rid].size() == 0) begin
        fail($sformatf("I/O R beat for id %0d with no read open", rid));
        return;
      end
      burst = read_open[rid][0];
      n = burst.r_seen;
      burst.rdata[n] = data;
      burst.rresp[n] = resp;
      burst.r_seen++;
      if (last != (burst.r_seen == burst.beats())) begin
        fail($sformatf("I/O RLAST %0d on beat %0d of %s", last, n, burst.text()));
      end
      if (burst.r_seen < burst.beats()) return;
      void'(read_open[rid].pop_front());
      check_read(burst);
      complete(burst);
    endfunction

    function bit memory_error(nhn_tb_io_burst burst);
      if (!errors_random) return 0;
      foreach (burst.segments[k]) begin
        line_t line = burst.segments[k].line;
        if (mem_berr_cycle.exists(line) && mem_berr_cycle[line] >= burst.accept_cycle) return 1;
      end
      return 0;
    endfunction

    function void complete(nhn_tb_io_burst burst);
      burst.done = 1;
      burst.done_cycle = now;
      open_count--;
      if (burst.write) writes_open--;
      else reads_open--;
      bursts_done++;
      finished.push_back(burst);
      if (finished.size() > 256) void'(finished.pop_front());
    endfunction

    // every beat of a line carries the same response, and OKAY data is a value the line had
    function void check_read(nhn_tb_io_burst burst);
      if (verbose) $display("%0d DMA R done for %s", now, burst.text());
      if (!burst.served) begin
        foreach (burst.rresp[n]) begin
          if (burst.rresp[n] != RespSlverr) begin
            fail(
                $sformatf(
                "I/O unserved %s beat %0d answered %0d, not SLVERR", burst.text(), n, burst.rresp[n]
                ));
            break;
          end
        end
        burst.resp = RespSlverr;
        slverr_seen++;
        return;
      end
      burst.resp = RespOkay;
      foreach (burst.segments[k]) begin
        nhn_tb_io_segment seg = burst.segments[k];
        line_data_t seen = '0;
        logic [1:0] resp = burst.rresp[seg.first_beat];
        for (int n = seg.first_beat; n <= seg.last_beat; n++) begin
          int unsigned nb = burst.bytes_per_beat();
          addr_t at = burst.beat_addr[n];
          if (burst.rresp[n] != resp)
            fail($sformatf("I/O beats of line %h in %s differ in response", seg.line, burst.text()
                 ));
          for (addr_t b = at; b < (at & ~addr_t'(nb - 1)) + nb; b++) begin
            seen[(b%LineBytes)*8+:8] = burst.rdata[n][(b%IoBeatBytes)*8+:8];
          end
        end
        if (resp != RespOkay) begin
          bit hit = errors_random && mem_rerr_cycle.exists(
              seg.line
          ) && mem_rerr_cycle[seg.line] >= burst.accept_cycle;
          burst.resp = resp;
          slverr_seen++;
          read_error_lines++;
          if (!(resp == RespSlverr && (burst.err_allowed || hit)))
            fail($sformatf("I/O %s line %h answered %0d", burst.text(), seg.line, resp));
          continue;
        end
        if (!model.io_read_ok(seg.line, seen, seg.lanes, burst.accept_cycle)) begin
          fail($sformatf("I/O %s returned a stale value for line %h", burst.text(), seg.line));
        end
        read_lines_done++;
      end
    endfunction

    function void drive(bit aw_taken, bit ar_taken, bit w_taken);
      nhn_tb_io_burst burst;

      // a valid that was not taken stays with its payload
      if (!(awvalid && !aw_taken)) begin
        awvalid = 0;
        if (aw_q.size() > 0 && !chance(valid_gap_pct)) begin
          burst = aw_q[0];
          awvalid = 1;
          awid = burst.id;
          awaddr = burst.addr;
          awlen = burst.len;
          awsize = burst.size;
          awburst = burst.kind;
          awqos = burst.qos;
        end
      end
      if (!(arvalid && !ar_taken)) begin
        arvalid = 0;
        if (ar_q.size() > 0 && !chance(valid_gap_pct)) begin
          burst = ar_q[0];
          arvalid = 1;
          arid = burst.id;
          araddr = burst.addr;
          arlen = burst.len;
          arsize = burst.size;
          arburst = burst.kind;
          arqos = burst.qos;
        end
      end

      // W follows the AW order, with beats only of bursts whose AW is taken
      if (!(wvalid && !w_taken)) begin
        wvalid = 0;
        if (w_q.size() > 0 && !hold_w && !chance(w_gap_pct)) begin
          burst  = w_q[0];
          wvalid = 1;
          wdata  = burst.wdata[burst.w_sent];
          wstrb  = burst.wstrb[burst.w_sent];
          wlast  = (burst.w_sent == burst.beats() - 1);
        end
      end

      rready = !hold_r && !(copy_mode && writes_pending()) && !chance(rready_busy_pct);
      bready = !hold_b && !chance(bready_busy_pct);
    endfunction
  endclass

  nhn_tb_dma io_master;

endpackage
