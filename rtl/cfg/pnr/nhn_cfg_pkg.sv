package nhn_cfg_pkg;

  localparam string BuildName = "pnr";
  localparam int unsigned BuildId = 4;

  // agents and snoop filter
  localparam int unsigned NumAgents = 2;
  localparam int unsigned SfSets = 2048;
  localparam int unsigned SfWays = 2;
  localparam int unsigned SfBanks = 1;
  localparam bit SfPairVector = 1'b0;
  localparam bit SfUseMacro = 1'b1;

  // transaction resources
  localparam int unsigned NumTrackers = 4;
  localparam int unsigned EvictReserve = 1;
  localparam int unsigned ClassReserveDefault = 0;
  localparam int unsigned NumDataBufs = 2;
  localparam int unsigned NumWriteTrack = 4;
  localparam int unsigned NumIoSlots = 2;

  // channel buffering at the home
  localparam int unsigned ReqCredits = 2;
  localparam int unsigned IoReqCredits = 4;
  localparam int unsigned RspInCredits = 4;
  localparam int unsigned DatInCredits = 4;

endpackage
