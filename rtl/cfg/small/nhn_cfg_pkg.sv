package nhn_cfg_pkg;

  localparam string BuildName = "small";
  localparam int unsigned BuildId = 2;

  // agents and snoop filter
  localparam int unsigned NumAgents = 4;
  localparam int unsigned SfSets = 2048;
  localparam int unsigned SfWays = 8;
  localparam int unsigned SfBanks = 1;
  localparam bit SfPairVector = 1'b0;
  localparam bit SfUseMacro = 1'b1;

  // transaction resources
  localparam int unsigned NumTrackers = 16;
  localparam int unsigned EvictReserve = 1;
  localparam int unsigned ClassReserveDefault = 1;
  localparam int unsigned NumDataBufs = 6;
  localparam int unsigned NumWriteTrack = 16;
  localparam int unsigned NumIoSlots = 4;

  // channel buffering at the home
  localparam int unsigned ReqCredits = 2;
  localparam int unsigned IoReqCredits = 4;
  localparam int unsigned RspInCredits = 4;
  localparam int unsigned DatInCredits = 4;

endpackage
