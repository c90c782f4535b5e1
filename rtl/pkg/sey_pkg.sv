package sey_pkg;

  // sizes
  localparam int NumLinks = 16;
  localparam int LinkIdxW = 4;
  localparam int LinkWordW = 16;
  localparam int StubW = 32;
  localparam int StatusW = 2;
  localparam int AlignedW = StubW + StatusW;
  localparam int SlotW = 1 + LinkIdxW + StubW;
  localparam int NumSlots = 4;
  localparam int FrameW = NumSlots * SlotW;
  localparam int FcmdW = 8;
  localparam int BxW = 12;
  localparam int EvtW = 24;
  localparam int StreamW = 32;

  // protected word sizes
  localparam int EccCheckW = 7;
  localparam int EccWordW = AlignedW + EccCheckW;
  localparam int PatternWordW = StubW + EccCheckW;
  localparam int DescHalfDataW = 56;
  localparam int DescHalfCheckW = 8;
  localparam int DescHalfW = DescHalfDataW + DescHalfCheckW;

  // memory depths
  localparam int DelayDepth = 256;
  localparam int DelayAddrW = 8;
  localparam int PatternDepth = 256;
  localparam int PatternAddrW = 8;
  localparam int LatencyDepth = 1024;
  localparam int LatencyAddrW = 10;
  localparam int RingDepth = 512;
  localparam int RingAddrW = 9;
  localparam int DescDepth = 64;
  localparam int DescAddrW = 6;
  localparam int SpyDepth = 64;
  localparam int SpyAddrW = 6;

  // alignment
  localparam int AlignGuardW = 2;
  localparam int AlignGuardMax = 3;
  localparam int AlignSkewMax = 63;
  localparam int AutoDelayMax = AlignSkewMax + AlignGuardMax;
  localparam int AlignSpan = 64;
  localparam int GlobalOffsetW = 5;
  localparam int DelayW = 7;
  localparam int OrbitMin = 128;
  localparam int OrbitDefault = 3564;

  // readout
  localparam int WindowMax = 8;
  localparam int WindowW = 4;
  localparam int WindowsInFlight = 8;
  localparam int WindowCredits = 60;
  localparam int RunEntries = 4;
  localparam int InUseW = $clog2(WindowCredits + RunEntries + 1);
  localparam int BufferMems = 2;
  localparam int MatchOffsetK = 2;
  localparam int StubCountW = 8;
  localparam int TruncMax = 128;
  localparam int DepthMin = 8;
  localparam int DepthMax = 1023;
  localparam int DepthDefault = 128;
  localparam int RunCountW = 24;
  localparam int RestartsW = 2;  // event-counter restarts modulo 4, in flag bits 7:6

  // stub fields (first link word in [31:16])
  localparam int StubOrder1Bit = 31;
  localparam int StubBc0Bit = 30;
  localparam int StubBxLsbHi = 29;
  localparam int StubBxLsbLo = 28;
  localparam int StubValidBit = 27;
  localparam int StubQualityHi = 26;
  localparam int StubQualityLo = 23;
  localparam int StubOrder2Bit = 15;
  localparam int QualityW = 4;
  localparam int PayloadW = 22;
  localparam int StubPositionW = 8;  // payload bits 21:14, that is stub bits 22:16 and 14
  localparam int PayloadKeptW = 14;  // payload bits 13:0, kept by a converted stub

  typedef logic [StubW-1:0] stub_t;

  function automatic logic stub_bc0(stub_t stub);
    return stub[StubBc0Bit];
  endfunction

  function automatic logic [1:0] stub_bx_lsb(stub_t stub);
    return stub[StubBxLsbHi:StubBxLsbLo];
  endfunction

  function automatic logic stub_valid(stub_t stub);
    return stub[StubValidBit];
  endfunction

  function automatic logic [QualityW-1:0] stub_quality(stub_t stub);
    return stub[StubQualityHi:StubQualityLo];
  endfunction

  function automatic logic [PayloadW-1:0] stub_payload(stub_t stub);
    return {stub[22:16], stub[14:0]};
  endfunction

  function automatic logic [StubPositionW-1:0] stub_position(stub_t stub);
    return {stub[22:16], stub[14]};
  endfunction

  // coordinate tables
  localparam int CoordDepth = 256;
  localparam int CoordAddrW = 8;
  localparam int AngleW = 12;
  localparam int CoordCheckW = 6;
  localparam int CoordWordW = AngleW + CoordCheckW;
  localparam logic [AngleW-1:0] AngleReserved = 12'hFFF;  // slot angle of an uncorrectable entry

  // A converted slot's stub is {0, BC0, quality, angle, payload 13:0}. Bit 31 is 1 in every raw
  // slot, so it gives the format of each slot.
  function automatic stub_t stub_converted(stub_t stub, logic [AngleW-1:0] angle);
    return {
      1'b0, stub[StubBc0Bit], stub[StubQualityHi:StubQualityLo], angle, stub[PayloadKeptW-1:0]
    };
  endfunction

  function automatic stub_t stub_raw(stub_t stub);
    return {1'b1, stub[StubW-2:0]};
  endfunction

  // aligned word status
  typedef enum logic [StatusW-1:0] {
    StatusEmpty   = 2'd0,
    StatusValid   = 2'd1,
    StatusErrored = 2'd2,
    StatusMasked  = 2'd3
  } status_e;

  typedef struct packed {
    status_e status;
    stub_t   stub;
  } aligned_word_t;

  typedef aligned_word_t [NumLinks-1:0] aligned_row_t;

  typedef struct packed {
    logic                valid;
    logic [LinkIdxW-1:0] link;
    stub_t               stub;
  } slot_t;

  // receiver word status, decoded from signal detect, data valid and receive error
  typedef enum logic [2:0] {
    RxNormal        = 3'd0,
    RxLossOfSignal  = 3'd1,
    RxIdle          = 3'd2,
    RxCarrierExtend = 3'd3,
    RxErrorProp     = 3'd4
  } rx_status_e;

  // receiver stub as it leaves the link receiver into the aligner
  typedef struct packed {
    logic  present;       // a word was delivered this crossing
    logic  rx_error;      // either word not normal
    logic  order_error;   // either order marker wrong
    logic  parity_error;  // FIFO parity failed
    logic  restart;       // FIFO start, slip or flush in progress: word is not usable
    logic  slip;          // underflow or overflow seen in this crossing
    stub_t stub;
  } rx_stub_t;

  // fast commands
  localparam int CmdCodeW = 3;

  typedef enum logic [CmdCodeW-1:0] {
    CmdIdle      = 3'd0,
    CmdBc0       = 3'd1,
    CmdBcr       = 3'd2,
    CmdEcr       = 3'd3,
    CmdResync    = 3'd4,
    CmdTestPulse = 3'd5,
    CmdUnused6   = 3'd6,
    CmdUnused7   = 3'd7
  } cmd_code_e;

  // extended Hamming (8,4): bit 0 p1, 1 p2, 2 d0, 3 p3, 4 d1, 5 d2, 6 d3, 7 overall parity
  // data nibble is {l1a, code[2:0]} with d3 = l1a
  function automatic logic [FcmdW-1:0] fcmd_encode(logic l1a, logic [CmdCodeW-1:0] code);
    logic [3:0] d;
    logic [6:0] c;
    d = {l1a, code};
    c[0] = d[0] ^ d[1] ^ d[3];
    c[1] = d[0] ^ d[2] ^ d[3];
    c[2] = d[0];
    c[3] = d[1] ^ d[2] ^ d[3];
    c[4] = d[1];
    c[5] = d[2];
    c[6] = d[3];
    return {^c, c};
  endfunction

  // fragment format
  localparam logic [3:0] HeaderTag = 4'hA;
  localparam logic [3:0] TrailerTag = 4'hE;
  localparam int HeaderWords = 3;
  localparam int TrailerWords = 2;
  localparam int FlagsW = 8;
  localparam int WordCountW = 12;

  localparam int FlagTruncated = 0;
  localparam int FlagLost = 1;
  localparam int FlagDescError = 2;
  localparam int FlagEvtMismatch = 3;
  localparam int FlagStale = 4;
  localparam int FlagRingError = 5;
  localparam int FlagRestartsLo = 6;  // flag bits 7:6 carry the restart count

  // Hsiao check-bit column: weight-3 columns in ascending order, then weight 5, then weight 7
  function automatic logic [7:0] hsiao_column(int check_w, int index);
    int found;
    found = 0;
    for (int weight = 3; weight <= check_w; weight += 2) begin
      for (int value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) return 8'(value);
          found++;
        end
      end
    end
    return 8'd0;
  endfunction


  // descriptor as written by the matcher and read by the builder
  typedef struct packed {
    logic [BxW-1:0]        bx;
    logic [RingAddrW-1:0]  start;
    logic [WindowW-1:0]    rows;
    logic [NumLinks-1:0]   error_summary;
    logic [NumLinks-1:0]   link_mask;
    logic [StubCountW-1:0] stub_count;
    logic                  stale;
    logic [StubCountW-1:0] trunc_limit;    // limit in force at the accept
  } window_desc_t;

  localparam int WindowDescW = $bits(window_desc_t);

  typedef struct packed {
    logic [WindowW-1:0]   rows;   // window size in force at the first accept
    logic [RunCountW-1:0] count;
  } run_desc_t;

  localparam int RunDescW = $bits(run_desc_t);

  typedef struct packed {
    logic                   is_run;
    logic                   evt_restart;  // first accept after an event-counter reset or Resync
    logic [RestartsW-1:0]   restarts;     // event-counter restarts before the accept, modulo 4
    logic [EvtW-1:0]        evt;
    logic [WindowDescW-1:0] body;         // window_desc_t, or run_desc_t in the low RunDescW bits
  } desc_t;

  localparam int DescW = $bits(desc_t);

  // second readout output
  localparam int NumOutputs = 2;
  localparam int OutputIdxW = 1;
  localparam int OutFifoDepth = 512;
  localparam int OutFifoAddrW = 9;
  localparam int OutLevelW = 10;  // words held by one output, FIFO and prefetch
  localparam int FragmentMax = HeaderWords + WindowMax * (1 + NumLinks) + TrailerWords;
  localparam int OutCreditsMax = 16;  // an output holding this many window credits takes no fragment
  localparam int OutCreditsW = 5;
  localparam int ReturnCreditsW = 6;  // credits returned in one cycle, both outputs
  localparam int ReturnRunsW = 2;
  localparam int OutDataCheckW = 7;
  localparam int OutDataCodeW = StreamW + OutDataCheckW;
  localparam int FramingW = 9;
  localparam int OutWordW = OutDataCodeW + FramingW;

  // what a fragment's last word returns to the event buffer when it is accepted at its port
  typedef enum logic [1:0] {
    ReturnNone   = 2'd0,
    ReturnCredit = 2'd1,
    ReturnRun    = 2'd2
  } return_e;

  // Framing code words, pairwise distance 6: two flips are corrected, three detected. A field
  // that decodes to none of them is taken as FramingLastNone.
  localparam logic [FramingW-1:0] FramingNotLast = 9'b000_000_000;
  localparam logic [FramingW-1:0] FramingLastCredit = 9'b111_111_000;
  localparam logic [FramingW-1:0] FramingLastRun = 9'b000_111_111;
  localparam logic [FramingW-1:0] FramingLastNone = 9'b111_000_111;

  function automatic logic [FramingW-1:0] framing_encode(logic last, return_e kind);
    if (!last) return FramingNotLast;
    case (kind)
      ReturnCredit: return FramingLastCredit;
      ReturnRun: return FramingLastRun;
      default: return FramingLastNone;
    endcase
  endfunction

  // crossing counter value carried by lost-event fragments; never reached with a legal orbit
  localparam logic [BxW-1:0] BxUnknown = 12'hFFF;

  // register map (byte-wide I2C register address, 32-bit registers)
  localparam int RegAddrW = 8;
  localparam int RegW = 32;

  localparam logic [RegAddrW-1:0] RegId = 8'h00;
  localparam logic [RegAddrW-1:0] RegCommand = 8'h01;
  localparam logic [RegAddrW-1:0] RegLinkEnable = 8'h02;
  localparam logic [RegAddrW-1:0] RegPatternEnable = 8'h03;
  localparam logic [RegAddrW-1:0] RegLatencyDepth = 8'h04;
  localparam logic [RegAddrW-1:0] RegWindowSize = 8'h05;
  localparam logic [RegAddrW-1:0] RegOrbitLength = 8'h06;
  localparam logic [RegAddrW-1:0] RegGlobalOffset = 8'h07;
  localparam logic [RegAddrW-1:0] RegSyncControl = 8'h08;
  localparam logic [RegAddrW-1:0] RegRxControl = 8'h09;
  localparam logic [RegAddrW-1:0] RegTruncLimit = 8'h0A;
  localparam logic [RegAddrW-1:0] RegThrottle = 8'h0B;
  localparam logic [RegAddrW-1:0] RegPatternControl = 8'h0C;
  localparam logic [RegAddrW-1:0] RegAlignTimeout = 8'h0D;
  localparam logic [RegAddrW-1:0] RegAlignControl = 8'h0E;
  localparam logic [RegAddrW-1:0] RegShadowStatus = 8'h10;
  localparam logic [RegAddrW-1:0] RegAlignStatus = 8'h11;
  localparam logic [RegAddrW-1:0] RegAlignReference = 8'h12;
  localparam logic [RegAddrW-1:0] RegLinkMasked = 8'h13;
  localparam logic [RegAddrW-1:0] RegLinkOutOfRange = 8'h14;
  localparam logic [RegAddrW-1:0] RegCrossing = 8'h15;
  localparam logic [RegAddrW-1:0] RegEventCounter = 8'h16;
  localparam logic [RegAddrW-1:0] RegReadoutStatus = 8'h17;
  localparam logic [RegAddrW-1:0] RegAlarm = 8'h18;
  localparam logic [RegAddrW-1:0] RegIrqMask = 8'h19;
  localparam logic [RegAddrW-1:0] RegSeuCount = 8'h1A;
  localparam logic [RegAddrW-1:0] RegPatternAddr = 8'h20;
  localparam logic [RegAddrW-1:0] RegPatternData = 8'h21;
  localparam logic [RegAddrW-1:0] RegCounterSelect = 8'h22;
  localparam logic [RegAddrW-1:0] RegCounterData = 8'h23;
  localparam logic [RegAddrW-1:0] RegCounterClear = 8'h24;
  localparam logic [RegAddrW-1:0] RegPrbsEnable = 8'h28;
  localparam logic [RegAddrW-1:0] RegPrbsStatus = 8'h29;
  localparam logic [RegAddrW-1:0] RegSpyControl = 8'h2C;
  localparam logic [RegAddrW-1:0] RegSpyStatus = 8'h2D;
  localparam logic [RegAddrW-1:0] RegSpyAddr = 8'h2E;
  localparam logic [RegAddrW-1:0] RegSpyData = 8'h2F;
  localparam logic [RegAddrW-1:0] RegCoordEnable = 8'h30;
  localparam logic [RegAddrW-1:0] RegCoordAddr = 8'h31;
  localparam logic [RegAddrW-1:0] RegCoordData = 8'h32;
  localparam logic [RegAddrW-1:0] RegCoordStatus = 8'h33;
  localparam logic [RegAddrW-1:0] RegOutputEnable = 8'h34;
  localparam logic [RegAddrW-1:0] RegOutputStatusBase = 8'h36;  // one register per output
  localparam logic [RegAddrW-1:0] RegLinkStatusBase = 8'h40;
  localparam logic [RegAddrW-1:0] RegLinkLatchedBase = 8'h50;

  localparam logic [RegW-1:0] ChipId = 32'h5E7C_0100;

  // command register bits (self-clearing)
  localparam int CmdBitRealign = 0;
  localparam int CmdBitPatternStart = 1;
  localparam int CmdBitPatternStop = 2;
  localparam int CmdBitClearCounters = 3;
  localparam int CmdBitClearLatched = 4;
  localparam int CmdBitSpyArm = 5;
  localparam int CmdBitSpyTrigger = 6;
  localparam int CmdBitFlushBase = 7;  // bit 7 flushes output 0, bit 8 output 1

  // spy trigger sources (SPY_CONTROL 6:4)
  localparam int SpySourceW = 3;
  typedef enum logic [SpySourceW-1:0] {
    SpyOnCommand   = 3'd0,
    SpyOnAccept    = 3'd1,
    SpyOnBc0       = 3'd2,
    SpyOnError     = 3'd3,
    SpyOnOutOfSync = 3'd4
  } spy_source_e;

  // PRBS-31 checker: b(k) = b(k-31) ^ b(k-28), not inverted
  localparam int PrbsOrder = 31;
  localparam int PrbsTap = 28;
  localparam int PrbsLockPairs = 16;
  localparam int PrbsLossPairs = 4;

  // alarm bits
  localparam int AlarmW = 18;
  localparam int AlarmSeu = 0;
  localparam int AlarmEccCorrected = 1;
  localparam int AlarmEccUncorrectable = 2;
  localparam int AlarmLinkOutOfSync = 3;
  localparam int AlarmLinkError = 4;
  localparam int AlarmFcmdSingle = 5;
  localparam int AlarmFcmdDouble = 6;
  localparam int AlarmFcmdUnused = 7;
  localparam int AlarmStrobe = 8;
  localparam int AlarmBc0Mismatch = 9;
  localparam int AlarmAlignTimeout = 10;
  localparam int AlarmEventLost = 11;
  localparam int AlarmTruncated = 12;
  localparam int AlarmDescError = 13;
  localparam int AlarmEvtMismatch = 14;
  localparam int AlarmThrottle = 15;
  localparam int AlarmPrbs = 16;
  localparam int AlarmOutOfRange = 17;

  // counter index space behind RegCounterSelect
  localparam int CounterW = 16;
  localparam int RxCountersPerLink = 6;
  localparam int RxCntLossOfSignal = 0;
  localparam int RxCntIdle = 1;
  localparam int RxCntCarrierExtend = 2;
  localparam int RxCntErrorWord = 3;
  localparam int RxCntOrderError = 4;
  localparam int RxCntFifoSlip = 5;
  localparam int AlignCountersPerLink = 4;
  localparam int AlignCntErrored = 0;
  localparam int AlignCntOutOfSync = 1;
  localparam int AlignCntReadmit = 2;
  localparam int AlignCntBc0Misplaced = 3;
  localparam int CounterBaseRx = 0;
  localparam int CounterBaseAlign = 96;
  localparam int CounterBaseMonitor = 160;
  localparam int CounterBasePrbsError = 200;
  localparam int CounterBasePrbsLockLoss = 216;
  localparam int CounterBaseOutput = 232;  // 232 + n fragments sent, 234 + n dropped on output n
  localparam int OutputCounters = 2 * NumOutputs;
  localparam int NumCounters = 236;
  localparam int CounterSelW = 8;

  // memories with ECC
  localparam int MemDelay = 0;
  localparam int MemPattern = 1;
  localparam int MemLatency = 2;
  localparam int MemRing = 3;
  localparam int MemDesc = 4;
  localparam int MemSpy = 5;
  localparam int NumMems = 6;
  localparam int MemCoord = 6;  // counted at MonCoordCorrected and MonCoordUncorrectable
  localparam int MemOutput = 7;  // counted at MonOutput*

  // monitor events, each counted by a 16-bit saturating counter
  localparam int MonSeu = 0;
  localparam int MonEccBase = 1;  // corrected at MonEccBase + 2*m, uncorrectable at MonEccBase + 2*m + 1
  localparam int MonAccept = 13;
  localparam int MonLost = 14;
  localparam int MonTruncated = 15;
  localparam int MonDescError = 16;
  localparam int MonEvtMismatch = 17;
  localparam int MonThrottle = 18;
  localparam int MonFragment = 19;
  localparam int MonLinkError = 20;
  localparam int MonOutOfSync = 21;
  localparam int MonFcmdSingle = 22;
  localparam int MonFcmdDouble = 23;
  localparam int MonFcmdUnused = 24;
  localparam int MonStrobeMissing = 25;
  localparam int MonStrobeMisplaced = 26;
  localparam int MonRephase = 27;
  localparam int MonBc0Mismatch = 28;
  localparam int MonAlignTimeout = 29;
  localparam int MonRxError = 30;
  localparam int MonOutOfRange = 31;
  localparam int MonPrbsError = 32;
  localparam int MonPrbsLockLoss = 33;
  localparam int MonCoordCorrected = 34;  // ECC events of memory 6, the coordinate tables
  localparam int MonCoordUncorrectable = 35;
  localparam int MonOutputCorrected = 36;  // output FIFO data word, single error
  localparam int MonOutputUncorrectable = 37;  // output FIFO data word, double error
  localparam int MonFramingCorrected = 38;  // output FIFO framing field, one or two flips
  localparam int MonFramingUncorrectable = 39;  // output FIFO framing field, three or more flips
  localparam int NumMonEvents = 40;

endpackage
