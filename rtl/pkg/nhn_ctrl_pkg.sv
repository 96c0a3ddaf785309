package nhn_ctrl_pkg;

  import nhn_cfg_pkg::*;
  import nhn_pkg::*;

  // register offsets
  localparam logic [ApbAddrW-1:0] RegBuildId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegSfGeometry = 12'h004;
  localparam logic [ApbAddrW-1:0] RegHomeStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] RegConnectCtrl = 12'h010;
  localparam logic [ApbAddrW-1:0] RegConnectStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegConnectBusy = 12'h018;
  localparam logic [ApbAddrW-1:0] RegClassReserve = 12'h020;
  localparam logic [ApbAddrW-1:0] RegAgingThreshold = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h030;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h034;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h038;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h03C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h040;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h044;

  localparam int unsigned AgingDefault = 64;
  localparam int unsigned ErrCountW = 16;

  // units reporting errors, in log priority order
  typedef enum logic [2:0] {
    ERR_UNIT_INGRESS = 3'd0,
    ERR_UNIT_RSP_IN  = 3'd1,
    ERR_UNIT_SNOOP   = 3'd2,
    ERR_UNIT_TRK     = 3'd3,
    ERR_UNIT_DATA    = 3'd4,
    ERR_UNIT_MEM     = 3'd5
  } err_unit_e;

  localparam int unsigned NumErrUnits = 6;

  // connection of one agent
  typedef enum logic [2:0] {
    LINK_UP     = 3'd0,
    LINK_REFUSE = 3'd1,
    LINK_SWEEP  = 3'd2,
    LINK_MASK   = 3'd3,
    LINK_SNAP   = 3'd4,
    LINK_DRAIN  = 3'd5,
    LINK_DOWN   = 3'd6
  } link_state_e;

endpackage
