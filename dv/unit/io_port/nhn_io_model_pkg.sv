package nhn_io_model_pkg;

  typedef logic [511:0] line_data_t;
  typedef logic [63:0] line_mask_t;

  localparam int unsigned BurstFixed = 0;
  localparam int unsigned BurstIncr = 1;
  localparam int unsigned BurstWrap = 2;
  localparam int unsigned RespOkay = 0;
  localparam int unsigned RespSlvErr = 2;

  // one line operation expected from the port
  class line_op;
    bit         is_write;
    int         burst_id;
    int         qos;
    longint     line;
    int         beats;
    int         beats_seen;
    line_data_t data;
    line_mask_t strb;
    bit         complete;
    bit         issued;
    bit         served;
    bit         done;
    bit         err;
    int         r_sent;
  endclass

  // one AXI burst, with the beat addresses and line split worked out beat by beat
  class axi_burst;
    bit     is_write;
    int     serial;
    int     id;
    longint addr;
    int     len;
    int     size;
    int     kind;
    int     qos;
    bit     bad;
    int     strb_mode;
    longint beat_addr  [$];
    int     beat_op    [$];
    line_op ops        [$];
    int     beats_done;
    int     w_sent;
    int     w_seen;

    function void plan();
      longint bytes;
      longint aligned;
      longint total;
      longint lower;
      longint upper;
      longint last;
      longint a;
      int     beats;

      bytes = 64'd1 << size;
      beats = len + 1;
      bad   = 0;
      if (kind != BurstIncr && kind != BurstWrap) bad = 1;
      if (size > 4) bad = 1;
      if (!bad && kind == BurstIncr) begin
        aligned = (addr / bytes) * bytes;
        last = aligned + longint'(len) * bytes;
        if ((addr >> 12) != (last >> 12)) bad = 1;
      end
      if (!bad && kind == BurstWrap) begin
        if (!(beats inside {2, 4, 8, 16})) bad = 1;
        if ((addr % bytes) != 0) bad = 1;
      end
      beat_addr.delete();
      beat_op.delete();
      ops.delete();
      if (bad) return;

      aligned = (addr / bytes) * bytes;
      total = bytes * beats;
      lower = (addr / total) * total;
      upper = lower + total;
      a = addr;
      for (int beat = 0; beat < beats; beat++) begin
        beat_addr.push_back(a);
        if (kind == BurstIncr) begin
          a = aligned + longint'(beat + 1) * bytes;
        end else begin
          a = a + bytes;
          if (a >= upper) a = lower;
        end
      end

      for (int beat = 0; beat < beats; beat++) begin
        if (beat == 0 || (beat_addr[beat] >> 6) != (beat_addr[beat-1] >> 6)) begin
          line_op op = new();
          op.is_write = is_write;
          op.burst_id = serial;
          op.qos = qos >> 2;
          op.line = beat_addr[beat] >> 6;
          op.strb = '0;
          op.data = '0;
          ops.push_back(op);
        end
        beat_op.push_back(ops.size() - 1);
        begin
          line_op last_op = ops[ops.size()-1];
          last_op.beats++;
        end
      end
    endfunction

    // byte lanes of a beat
    function int lane_low(int beat);
      return int'(beat_addr[beat] & 15);
    endfunction

    function int lane_high(int beat);
      longint bytes = 64'd1 << size;
      return int'((((beat_addr[beat] / bytes) * bytes) & 15) + bytes - 1);
    endfunction
  endclass

  // memory content of a line never written: a fixed pattern of its address
  function automatic line_data_t initial_line(longint line);
    line_data_t data;
    for (int word = 0; word < 16; word++) begin
      data[word*32+:32] = 32'(line * 32'h9E3779B1) ^ 32'(word * 32'h85EBCA6B) ^ 32'h5A5A0000;
    end
    return data;
  endfunction

endpackage
