package hd_reg_pkg;

  // global registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegBuild2 = 12'h008;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegCredit = 12'h018;
  localparam logic [11:0] RegRankFrac = 12'h01C;
  localparam logic [11:0] RegRankFloor = 12'h020;
  localparam logic [11:0] RegWatchdog = 12'h024;
  localparam logic [11:0] RegRetry = 12'h028;
  localparam logic [11:0] RegSkipLimit = 12'h02C;
  localparam logic [11:0] RegProgError = 12'h030;
  localparam logic [11:0] RegAdmitWindow = 12'h034;
  localparam logic [11:0] RegBankStatus = 12'h040;
  localparam logic [11:0] RegCbAddrLo = 12'h044;
  localparam logic [11:0] RegCbAddrHi = 12'h048;
  localparam logic [11:0] RegCbCmd = 12'h04C;

  // self-test job and timer
  localparam logic [11:0] RegStCtrl = 12'h060;
  localparam logic [11:0] RegStInterval = 12'h064;
  localparam logic [11:0] RegStAddrLo = 12'h068;
  localparam logic [11:0] RegStAddrHi = 12'h06C;
  localparam logic [11:0] RegStShape = 12'h070;
  localparam logic [11:0] RegStShape2 = 12'h074;
  localparam logic [11:0] RegStCodebook = 12'h078;
  localparam logic [11:0] RegStExpSig = 12'h07C;
  localparam logic [11:0] RegStLastSig = 12'h080;
  localparam logic [11:0] RegStStatus = 12'h084;
  localparam logic [11:0] RegStPass = 12'h088;
  localparam logic [11:0] RegStMismatch = 12'h08C;
  localparam logic [11:0] RegStSkip = 12'h090;
  localparam logic [11:0] RegStOverrun = 12'h094;
  localparam logic [11:0] RegStMvdr = 12'h098;

  // block code "HD" and version 1.0
  localparam logic [15:0] IdBlockCode = 16'h4844;
  localparam logic [7:0] IdVersionMajor = 8'd1;
  localparam logic [7:0] IdVersionMinor = 8'd0;
  localparam logic [31:0] IdValue = {IdBlockCode, IdVersionMajor, IdVersionMinor};

  // stream block, one 16-byte group per stream
  localparam logic [11:0] RegStreamBase = 12'h100;
  localparam logic [11:0] RegStreamStride = 12'h010;
  localparam logic [11:0] OffStreamDataId = 12'h0;
  localparam logic [11:0] OffStreamCtrl = 12'h4;
  localparam logic [11:0] OffStreamStatus = 12'h8;

  // ring block, one 64-byte group per ring
  localparam logic [11:0] RegRingBase = 12'h200;
  localparam logic [11:0] RegRingStride = 12'h040;
  localparam logic [11:0] OffRingCtrl = 12'h00;
  localparam logic [11:0] OffDescBaseLo = 12'h04;
  localparam logic [11:0] OffDescBaseHi = 12'h08;
  localparam logic [11:0] OffRingSize = 12'h0C;
  localparam logic [11:0] OffDescProd = 12'h10;
  localparam logic [11:0] OffDescCons = 12'h14;
  localparam logic [11:0] OffCplBaseLo = 12'h18;
  localparam logic [11:0] OffCplBaseHi = 12'h1C;
  localparam logic [11:0] OffCplHostCons = 12'h20;
  localparam logic [11:0] OffCplProd = 12'h24;
  localparam logic [11:0] OffRecDataId = 12'h28;
  localparam logic [11:0] OffRecCounter = 12'h2C;
  localparam logic [11:0] OffRingStatus = 12'h30;

  // safety and alive block, decoded by hd_safety
  localparam logic [11:0] RegSafetyBase = 12'h400;
  localparam logic [11:0] RegSafetyLast = 12'h4FF;
  localparam logic [11:0] RegFaultStatus = 12'h400;
  localparam logic [11:0] RegFaultEnable = 12'h404;
  localparam logic [11:0] RegFaultClass0 = 12'h408;
  localparam logic [11:0] RegFaultClass1 = 12'h40C;
  localparam logic [11:0] RegFaultFirst = 12'h410;
  localparam logic [11:0] RegIrqStatus = 12'h414;
  localparam logic [11:0] RegIrqEnable = 12'h418;
  localparam logic [11:0] RegPoisonRings = 12'h41C;
  localparam logic [11:0] RegOwnAlive = 12'h420;
  localparam logic [11:0] RegSafeStatus = 12'h424;
  localparam logic [11:0] RegEccCorr = 12'h428;
  localparam logic [11:0] RegEccUncorr = 12'h42C;
  localparam logic [11:0] RegEccLast = 12'h430;
  localparam logic [11:0] RegBusTimeout = 12'h434;
  localparam logic [11:0] RegAliveBase = 12'h440;
  localparam logic [11:0] RegAliveStride = 12'h010;
  localparam logic [11:0] OffAliveCtrl = 12'h0;
  localparam logic [11:0] OffAliveWinMin = 12'h4;
  localparam logic [11:0] OffAliveWinMax = 12'h8;
  localparam logic [11:0] OffAliveStatus = 12'hC;

  // calibration block, decoded by hd_cond
  localparam logic [11:0] RegCalBase = 12'h800;
  localparam logic [11:0] RegCalLast = 12'h9FF;
  localparam logic [11:0] RegCalSetStride = 12'h100;

endpackage
