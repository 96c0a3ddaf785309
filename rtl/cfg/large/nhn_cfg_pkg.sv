package nhn_cfg_pkg;

  localparam string BuildName = "large";
  localparam int unsigned BuildId = 1;

  // agents and snoop filter
  localparam int unsigned NumAgents = 16;
  localparam int unsigned SfSets = 8192;
  localparam int unsigned SfWays = 16;
  localparam int unsigned SfBanks = 4;
  localparam bit SfPairVector = 1'b1;
  localparam bit SfUseMacro = 1'b1;

  // transaction resources
  localparam int unsigned NumTrackers = 64;
  localparam int unsigned EvictReserve = 4;
  localparam int unsigned ClassReserveDefault = 1;
  localparam int unsigned NumDataBufs = 16;
  localparam int unsigned NumWriteTrack = 64;
  localparam int unsigned NumIoSlots = 8;

  // channel buffering at the home
  localparam int unsigned ReqCredits = 2;
  localparam int unsigned IoReqCredits = 4;
  localparam int unsigned RspInCredits = 4;
  localparam int unsigned DatInCredits = 4;

endpackage
