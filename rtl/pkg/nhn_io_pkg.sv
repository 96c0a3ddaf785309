package nhn_io_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;

  // bursts outstanding in each direction
  localparam int unsigned IoTags = IoMaxOutstanding / 2;
  localparam int unsigned IoTagW = $clog2(IoTags);
  localparam int unsigned IoOutW = $clog2(IoTags + 1);

  // lanes of one AXI beat and beats of a line
  localparam int unsigned IoLanes = IoStrbW;
  localparam int unsigned IoLaneW = $clog2(IoLanes);
  localparam int unsigned IoMaxSize = IoLaneW;
  localparam int unsigned IoQuarters = LineBytes / IoLanes;
  localparam int unsigned IoQuarterW = $clog2(IoQuarters);
  localparam int unsigned IoCountW = 9;
  localparam int unsigned IoCreditW = $clog2(IoReqCredits + 1);
  localparam int unsigned IoSlotCountW = $clog2(NumIoSlots + 1);

  typedef logic [IoIdW-1:0] io_id_t;
  typedef logic [IoTagW-1:0] io_tag_t;
  typedef logic [LineOffW-1:0] line_off_t;
  typedef logic [IoCountW-1:0] io_count_t;
  typedef logic [IoDataW-1:0] io_data_t;
  typedef logic [IoStrbW-1:0] io_strb_t;
  typedef logic [LineBytes-1:0] line_strb_t;
  typedef logic [NumIoSlots-1:0] slot_mask_t;
  typedef logic [IoTags-1:0] io_tag_mask_t;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'd0,
    AXI_BURST_INCR  = 2'd1,
    AXI_BURST_WRAP  = 2'd2,
    AXI_BURST_RSVD  = 2'd3
  } axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'd0,
    AXI_RESP_EXOKAY = 2'd1,
    AXI_RESP_SLVERR = 2'd2,
    AXI_RESP_DECERR = 2'd3
  } axi_resp_e;

  // AR or AW as presented at the port
  typedef struct packed {
    io_id_t     id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    axi_burst_e burst;
    logic [3:0] qos;
  } io_ax_t;

  // a checked burst, or what is left of it to split
  typedef struct packed {
    io_id_t     id;
    line_t      line;
    line_off_t  off;
    logic [2:0] size;
    logic       inline_wrap;
    line_off_t  wrap_mask;
    logic [1:0] line_wrap;
    io_count_t  left;
    logic       bad;
    class_t     qos;
  } io_burst_t;

  // the beats of one burst that fall in one line
  typedef struct packed {
    io_id_t     id;
    line_t      line;
    line_off_t  off;
    logic [2:0] size;
    line_off_t  wrap_mask;
    io_count_t  beats;
    logic       last;
    logic       bad;
    class_t     qos;
  } io_run_t;

  // what the R side needs of a read slot
  typedef struct packed {
    io_id_t     id;
    line_off_t  off;
    logic [2:0] size;
    line_off_t  wrap_mask;
    io_count_t  beats;
    logic       last;
    logic       bad;
  } io_rinfo_t;

  // a write burst and the tag that orders its B
  typedef struct packed {
    io_tag_t   tag;
    io_burst_t burst;
  } io_wburst_t;

  // a write line whose data is complete, waiting to be sent
  typedef struct packed {
    slot_t  slot;
    line_t  line;
    class_t qos;
  } io_wline_t;

  typedef struct packed {
    logic    valid;
    slot_t   slot;
    logic    first;
    logic [IoQuarterW-1:0] quarter;
    io_data_t data;
    io_strb_t strb;
  } io_wbeat_t;

  // splitting functions read part of their arguments by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LineOffW:0] io_step(logic [2:0] size);
    return (LineOffW + 1)'(1) << size;
  endfunction

  // checks and splitting state of a new burst; a burst not served keeps its beat count only
  function automatic io_burst_t io_burst(io_ax_t ax);
    io_burst_t        burst;
    logic             incr;
    logic             wrap;
    logic      [12:0] step;
    logic      [12:0] span;
    logic      [12:0] first;
    logic      [12:0] final_beat;

    incr       = (ax.burst == AXI_BURST_INCR);
    wrap       = (ax.burst == AXI_BURST_WRAP);
    step       = 13'd1 << ax.size;
    span       = (13'(ax.len) + 13'd1) << ax.size;
    first      = {1'b0, ax.addr[11:0]} & ~(step - 13'd1);
    final_beat = first + (13'(ax.len) << ax.size);

    burst.id   = ax.id;
    burst.line = addr_line(ax.addr);
    burst.off  = ax.addr[LineOffW-1:0];
    burst.size = ax.size;
    burst.left = io_count_t'(ax.len) + io_count_t'(1);
    burst.qos  = class_t'(ax.qos[3:2]);

    burst.bad  = !(incr || wrap) || (ax.size > 3'(IoMaxSize));
    if (incr && final_beat[12]) begin
      burst.bad = 1'b1;
    end
    if (wrap && !(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
      burst.bad = 1'b1;
    end
    if (wrap && (({9'd0, ax.addr[3:0]} & (step - 13'd1)) != '0)) begin
      burst.bad = 1'b1;
    end

    // a wrap container of at most one line wraps inside it, a larger one across lines
    burst.inline_wrap = wrap && (span <= 13'd64);
    burst.wrap_mask   = burst.inline_wrap ? (span[LineOffW-1:0] - 1'b1) : '1;
    burst.line_wrap   = 2'd0;
    if (wrap && (span == 13'd128)) begin
      burst.line_wrap = 2'd1;
    end
    if (wrap && (span == 13'd256)) begin
      burst.line_wrap = 2'd3;
    end
    return burst;
  endfunction

  // line offset of the beat after the one at off
  function automatic line_off_t io_next_off(line_off_t off, logic [2:0] size, line_off_t wrap_mask);
    logic [LineOffW:0] step;
    logic [LineOffW:0] sum;
    step = io_step(size);
    sum  = ({1'b0, off} & ~(step - 1'b1)) + step;
    return (off & ~wrap_mask) | (sum[LineOffW-1:0] & wrap_mask);
  endfunction

  // the beat at off is the last one of its line
  function automatic logic io_line_end(line_off_t off, logic [2:0] size, logic inline_wrap);
    logic [LineOffW:0] step;
    logic [LineOffW:0] sum;
    step = io_step(size);
    sum  = ({1'b0, off} & ~(step - 1'b1)) + step;
    return !inline_wrap && sum[LineOffW];
  endfunction

  // beats of the burst that fall in its current line
  function automatic io_count_t io_run_beats(io_burst_t burst);
    logic [LineOffW:0] step;
    logic [LineOffW:0] room;
    step = io_step(burst.size);
    room = ((LineOffW + 1)'(LineBytes) - ({1'b0, burst.off} & ~(step - 1'b1))) >> burst.size;
    if (burst.bad || burst.inline_wrap || (burst.left < io_count_t'(room))) begin
      return burst.left;
    end
    return io_count_t'(room);
  endfunction

  function automatic line_t io_next_line(line_t line, logic [1:0] line_wrap);
    line_t next;
    next = line + 1'b1;
    if (line_wrap != 2'd0) begin
      next = {line[LineW-1:2], (line[1:0] & ~line_wrap) | (next[1:0] & line_wrap)};
    end
    return next;
  endfunction

  // byte lanes a beat at off carries
  function automatic io_strb_t io_lanes(line_off_t off, logic [2:0] size);
    logic     [IoLaneW:0] step;
    logic     [IoLaneW:0] upper;
    logic     [IoLanes:0] below_upper;
    io_strb_t             below_lower;
    step = (IoLaneW + 1)'(1) << size;
    upper = ({1'b0, off[IoLaneW-1:0]} & ~(step - 1'b1)) + step;
    below_upper = ((IoLanes + 1)'(1) << upper) - 1'b1;
    below_lower = (io_strb_t'(1) << off[IoLaneW-1:0]) - 1'b1;
    return below_upper[IoLanes-1:0] & ~below_lower;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
