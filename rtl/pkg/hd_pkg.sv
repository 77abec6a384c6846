package hd_pkg;

  // build configuration
  typedef struct packed {
    int unsigned NumCh;
    int unsigned NumBasis;
    int unsigned NumAngles;
    int unsigned NumBanks;
    int unsigned BankCodewords;
    int unsigned MaxSnap;
    int unsigned MaxVirt;
    int unsigned SlotSamples;
    int unsigned NumSlots;
    int unsigned AxiDataW;
    int unsigned MatchRows;
    int unsigned MatchElems;
    int unsigned CovMacs;
    int unsigned QrProcs;
    int unsigned MvdrMacs;
    int unsigned CreditReset;
    int unsigned FrontFillReset;
    int unsigned WindowReset;
  } hd_cfg_t;

  localparam hd_cfg_t HdCfgLarge = '{
      NumCh: 16,
      NumBasis: 8,
      NumAngles: 4,
      NumBanks: 4,
      BankCodewords: 256,
      MaxSnap: 64,
      MaxVirt: 32,
      SlotSamples: 1024,
      NumSlots: 2,
      AxiDataW: 256,
      MatchRows: 8,
      MatchElems: 8,
      CovMacs: 16,
      QrProcs: 8,
      MvdrMacs: 4,
      CreditReset: 4,
      FrontFillReset: 1760,
      WindowReset: 2100
  };

  localparam hd_cfg_t HdCfgSmall = '{
      NumCh: 8,
      NumBasis: 4,
      NumAngles: 3,
      NumBanks: 2,
      BankCodewords: 128,
      MaxSnap: 32,
      MaxVirt: 16,
      SlotSamples: 256,
      NumSlots: 2,
      AxiDataW: 128,
      MatchRows: 4,
      MatchElems: 4,
      CovMacs: 16,
      QrProcs: 4,
      MvdrMacs: 2,
      CreditReset: 5,
      FrontFillReset: 944,
      WindowReset: 65535
  };

  // fixed block sizes
  localparam int unsigned NumRings = 4;
  localparam int unsigned NumStreams = 10;
  localparam int unsigned StreamW = 4;
  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiMaxOutstanding = 16;
  localparam int unsigned AxiMaxBurstBeats = 16;
  localparam int unsigned AxiOutIdxW = $clog2(AxiMaxOutstanding);
  localparam int unsigned AxiWriteSlots = 4;
  localparam int unsigned AxiWriteSlotW = $clog2(AxiWriteSlots);
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned RegDataW = 32;
  localparam int unsigned ObjHeaderBytes = 16;
  localparam int unsigned DescBytes = 64;
  localparam int unsigned RecordBytes = 64;
  localparam int unsigned PayloadBytes = 48;
  localparam int unsigned SampleW = 16;
  localparam int unsigned QrW = 27;
  localparam int unsigned QhW = 20;
  localparam int unsigned RankFloorReset = 'h40;
  localparam int unsigned ScoreW = 32;
  localparam int unsigned CodeIdxW = 10;
  localparam int unsigned CbReadLatency = 3;

  // field widths
  localparam int unsigned DataIdW = 32;
  localparam int unsigned ObjCntW = 16;
  localparam int unsigned ObjLenW = 16;
  localparam int unsigned ObjFlagsW = 32;
  localparam int unsigned CrcW = 32;
  localparam int unsigned RingW = 2;
  localparam int unsigned RingPtrW = 16;
  localparam int unsigned BankW = 2;
  localparam int unsigned LandW = 2;
  localparam int unsigned LandAddrW = 10;
  localparam int unsigned ReadBeatsW = 10;
  localparam int unsigned WrTagW = 4;
  localparam int unsigned SkipW = 8;
  localparam int unsigned WindowW = 8;
  localparam int unsigned RetryLimitW = 4;
  localparam int unsigned WatchdogW = 24;
  localparam int unsigned EccAddrW = 9;
  localparam int unsigned NumChW = 5;
  localparam int unsigned NumBasisW = 4;
  localparam int unsigned AngleCountW = 3;
  localparam int unsigned NumSubW = 6;
  localparam int unsigned NumSnapW = 7;
  localparam int unsigned NumVirtW = 6;
  localparam int unsigned CwCountW = 9;
  localparam int unsigned RatioW = 16;
  localparam int unsigned JobSlotW = 2;
  localparam int unsigned ExponentW = 8;
  localparam int unsigned RankCountW = 4;
  localparam int unsigned FaultPairW = 2;
  localparam int unsigned AxiRespW = 2;
  localparam int unsigned BusTimeoutW = 24;
  localparam int unsigned DescFieldW = 8;
  localparam int unsigned DescCountW = 16;
  localparam int unsigned JobTagW = 32;
  localparam int unsigned RecFieldW = 8;

  // MVDR weights
  localparam int unsigned LoadFracW = 16;
  localparam int unsigned WeightSeqW = 4;
  localparam int unsigned WeightExpW = 8;
  localparam int unsigned ChIdxW = 4;
  localparam int unsigned FetchWordsW = 2;
  localparam int unsigned MvdrAddrW = 8;
  localparam int unsigned MvdrReadLatency = 2;
  localparam int unsigned WeightsMaxAngles = 4;
  localparam int unsigned WeightsMaxCh = 16;
  localparam int unsigned RingCtrlWeights = 8;

  // register, ring and admission fields
  localparam int unsigned RingRegOffsetW = 6;
  localparam int unsigned RingSizeW = 4;
  localparam int unsigned RingPrioW = 3;
  localparam int unsigned NumDescBuffers = 2;
  localparam int unsigned PrefetchCountW = 2;
  localparam int unsigned CreditW = 4;
  localparam int unsigned CreditCountW = 5;
  localparam int unsigned FetchDelayW = 16;
  localparam int unsigned AdmitWindowW = 16;
  localparam int unsigned FaultCodeW = 8;
  localparam int unsigned NumCalSets = 2;
  localparam int unsigned FaultClassW = 4;

  // alive inputs and the engine's own counter
  localparam int unsigned NumAliveSrc = 4;
  localparam int unsigned AliveCountW = 8;
  localparam int unsigned AliveWindowW = 24;
  localparam int unsigned AlivePeriodW = 24;

  // stream numbers, also the AXI read ID of each stream
  localparam logic [StreamW-1:0] StreamDesc0 = 4'd0;
  localparam logic [StreamW-1:0] StreamSnap0 = 4'd4;
  localparam logic [StreamW-1:0] StreamCodebook = 4'd8;
  localparam logic [StreamW-1:0] StreamSelfTest = 4'd9;

  // sample types, real part in the low half as in memory
  typedef struct packed {
    logic signed [SampleW-1:0] im;
    logic signed [SampleW-1:0] re;
  } hd_cplx16_t;

  typedef struct packed {
    logic signed [QrW-1:0] im;
    logic signed [QrW-1:0] re;
  } hd_cplx_qr_t;

  typedef struct packed {
    logic signed [QhW-1:0] im;
    logic signed [QhW-1:0] re;
  } hd_cplx_qh_t;

  // object header, byte 0 in the least significant bits
  typedef struct packed {
    logic [CrcW-1:0] crc;
    logic [ObjFlagsW-1:0] flags;
    logic [ObjLenW-1:0] length;
    logic [ObjCntW-1:0] counter;
    logic [DataIdW-1:0] data_id;
  } hd_obj_hdr_t;

  // descriptor payload
  localparam int unsigned DescFlagCalSet = 0;
  localparam int unsigned DescFlagFbEn = 1;

  typedef struct packed {
    logic [175:0]          reserved;
    logic [LoadFracW-1:0]  load_frac;
    logic [RatioW-1:0]     thr_frac;
    logic [DescCountW-1:0] cw_count;
    logic [DescFieldW-1:0] flags;
    logic [DescFieldW-1:0] bank;
    logic [DescFieldW-1:0] num_virt;
    logic [DescFieldW-1:0] num_snap;
    logic [DescFieldW-1:0] num_sub;
    logic [DescFieldW-1:0] num_angles;
    logic [DescFieldW-1:0] num_basis;
    logic [DescFieldW-1:0] num_ch;
    logic [JobTagW-1:0]    tag;
    logic [31:0]           snap_addr_hi;
    logic [31:0]           snap_addr_lo;
  } hd_desc_t;

  // record payload
  typedef struct packed {
    logic [ScoreW-1:0] score;
    logic signed [15:0] offset;
    logic [15:0] index;
  } hd_peak_rec_t;

  localparam int unsigned RecStatusLowRank = 0;
  localparam int unsigned RecStatusFault = 1;
  localparam int unsigned RecStatusWeights = 2;

  // weight status, bits [3:2] of the record status
  typedef enum logic [1:0] {
    WeightsNone     = 2'd0,
    WeightsOk       = 2'd1,
    WeightsSingular = 2'd2
  } hd_wstatus_e;

  // A weights record is the 64-byte record followed, per angle, by an exponent word and the N
  // complex weights of the build's largest N.
  function automatic int unsigned weights_rec_bytes(int unsigned num_angles, int unsigned num_ch);
    return RecordBytes + num_angles * 4 * (1 + num_ch);
  endfunction

  typedef struct packed {
    hd_peak_rec_t [3:0] peaks;
    logic [31:0] reserved;
    logic [RecFieldW-1:0] edge_mask;
    logic [RecFieldW-1:0] exponent;
    logic [RecFieldW-1:0] peak_count;
    logic [RecFieldW-1:0] rank;
    logic [RecFieldW-1:0] status;
    logic [FaultCodeW-1:0] fault;
    logic [RingPtrW-1:0] ring_index;
    logic [JobTagW-1:0] tag;
  } hd_rec_payload_t;

  // fault codes, object in the high nibble and kind in the low nibble
  typedef enum logic [7:0] {
    FaultNone        = 8'h00,
    FaultDescCrc     = 8'h11,
    FaultDescCounter = 8'h12,
    FaultDescId      = 8'h13,
    FaultDescLength  = 8'h14,
    FaultDescAxi     = 8'h15,
    FaultSnapCrc     = 8'h21,
    FaultSnapCounter = 8'h22,
    FaultSnapId      = 8'h23,
    FaultSnapLength  = 8'h24,
    FaultSnapAxi     = 8'h25,
    FaultCfgBasis    = 8'h31,
    FaultCfgSlot     = 8'h32,
    FaultCfgSmooth   = 8'h33,
    FaultCfgSubarray = 8'h34,
    FaultCfgRange    = 8'h35,
    FaultCfgAlign    = 8'h36,
    FaultBankInvalid = 8'h41,
    FaultEccUncorr   = 8'h42,
    FaultAlive       = 8'h51
  } hd_fault_e;

  // fault classes, the high nibble of a fault code
  localparam logic [FaultClassW-1:0] FaultClassDesc = 4'h1;
  localparam logic [FaultClassW-1:0] FaultClassCfg = 4'h3;

  // e2e verdict kinds, combined with the object nibble above
  typedef enum logic [3:0] {
    E2eOk      = 4'h0,
    E2eCrc     = 4'h1,
    E2eCounter = 4'h2,
    E2eId      = 4'h3,
    E2eLength  = 4'h4,
    E2eAxi     = 4'h5
  } hd_e2e_kind_e;

  // job token
  typedef struct packed {
    logic [RingW-1:0]            ring;
    logic [RingPtrW-1:0]         ring_idx;
    logic                        self_test;
    logic [FaultCodeW-1:0]       fault;
    logic [JobTagW-1:0]          tag;
    logic [NumChW-1:0]           num_ch;
    logic [NumBasisW-1:0]        num_basis;
    logic [AngleCountW-1:0]      num_angles;
    logic [NumSubW-1:0]          num_sub;
    logic [NumSnapW-1:0]         num_snap;
    logic [NumVirtW-1:0]         num_virt;
    logic [BankW-1:0]            bank;
    logic                        bank_held;
    logic                        cal_set;
    logic                        cal_held;
    logic                        fb_en;
    logic [CwCountW-1:0]         cw_count;
    logic [RatioW-1:0]           thr_frac;
    logic [RatioW-1:0]           rank_frac;
    logic [QrW-1:0]              rank_floor;
    logic [JobSlotW-1:0]         slot;
    logic signed [ExponentW-1:0] exponent;
    logic [RankCountW-1:0]       rank;
    logic                        low_rank;
    logic                        weights;
    logic [LoadFracW-1:0]        load_frac;
    logic [WeightSeqW-1:0]       wseq;
  } hd_job_t;

  // one entry of an MVDR factor from hd_qr to hd_mvdr: row k of U from column k on, then row k
  // of Q^H, rows in order, and a single element flagged empty for a token that ran no pass
  typedef struct packed {
    logic [WeightSeqW-1:0] seq;
    logic empty;
    logic last;
    logic qh;
    logic [ChIdxW-1:0] row;
    logic [ChIdxW-1:0] col;
    hd_cplx_qr_t value;
  } hd_fac_t;

  // codeword fetch from hd_mvdr to hd_match
  typedef struct packed {
    logic [BankW-1:0] bank;
    logic [AngleCountW-1:0] count;
    logic [FetchWordsW-1:0] words;
    logic [WeightsMaxAngles-1:0][CodeIdxW-1:0] index;
  } hd_fetch_req_t;

  // weights of one job from hd_mvdr to record assembly
  typedef struct packed {
    hd_wstatus_e status;
    logic [WeightsMaxAngles-1:0][WeightExpW-1:0] exponent;
    hd_cplx16_t [WeightsMaxAngles-1:0][WeightsMaxCh-1:0] weight;
  } hd_weights_t;

  // read command from hd_jobs to hd_axi, carried with every beat
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [LandW-1:0]   land;
    logic [ObjLenW-1:0] exp_len;
    logic [SkipW-1:0]   skip_add;
  } hd_rd_tag_t;

  typedef struct packed {
    hd_rd_tag_t tag;
    logic [AxiAddrW-1:0] addr;
    logic [ReadBeatsW-1:0] beats;
  } hd_rd_cmd_t;

  // R beat sideband from hd_axi to hd_e2e
  typedef struct packed {
    hd_rd_tag_t tag;
    logic first;
    logic last;
    logic err;
  } hd_rd_beat_t;

  // landing write from hd_e2e (realigned payload words)
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [LandW-1:0] land;
    logic [LandAddrW-1:0] addr;
  } hd_land_t;

  // object verdict from hd_e2e
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [LandW-1:0] land;
    hd_e2e_kind_e kind;
  } hd_verdict_t;

  // per-stream configuration and status
  typedef struct packed {
    logic [DataIdW-1:0] data_id;
    logic [WindowW-1:0] window;
    logic               cnt_en;
  } hd_stream_cfg_t;

  typedef struct packed {
    logic [ObjCntW-1:0] ref_cnt;
    logic [SkipW-1:0]   skip;
    logic               ref_valid;
  } hd_stream_sts_t;

  // record write request from hd_e2e to hd_axi
  // weights marks the long record of a weights ring
  typedef struct packed {
    logic weights;
    logic [RingW-1:0] ring;
    logic [WrTagW-1:0] tag;
    logic [AxiAddrW-1:0] addr;
  } hd_wr_cmd_t;

  typedef struct packed {
    logic [RingW-1:0] ring;
    logic [WrTagW-1:0] tag;
    logic ok;
  } hd_wr_done_t;

  // peak result from hd_peak
  typedef struct packed {
    logic [CodeIdxW-1:0] index;
    logic signed [15:0] offset;
    logic [ScoreW-1:0] score;
    logic edge_flag;
  } hd_peak_t;

  // codebook bank states
  typedef enum logic [1:0] {
    BankInvalid = 2'd0,
    BankLoading = 2'd1,
    BankValid   = 2'd2
  } hd_bank_state_e;

  // fault sources, bit positions of the safety status
  typedef enum int unsigned {
    FsE2eCrc      = 0,
    FsE2eCounter  = 1,
    FsE2eId       = 2,
    FsE2eLength   = 3,
    FsE2eResync   = 4,
    FsAxiRead     = 5,
    FsAxiWrite    = 6,
    FsRecRetry    = 7,
    FsAxiStray    = 8,
    FsCbLoad      = 9,
    FsEccCorr     = 10,
    FsEccUncorr   = 11,
    FsAliveStall  = 12,
    FsAliveJump   = 13,
    FsAliveEarly  = 14,
    FsAliveExpiry = 15,
    FsWatchdog    = 16,
    FsCfgReject   = 17,
    FsStMismatch  = 18,
    FsStSkip      = 19,
    FsProgError   = 20,
    FsBusTimeout  = 21
  } hd_fault_src_e;

  localparam int unsigned NumFaultSrc = 22;

  typedef struct packed {
    logic crc;
    logic counter;
    logic id;
    logic length;
    logic resync;
    logic [StreamW-1:0] stream;
  } hd_e2e_fault_t;

  typedef struct packed {
    logic rd_err;
    logic wr_err;
    logic stray;
    logic timeout;
  } hd_axi_fault_t;

  typedef struct packed {
    logic rec_retry;
    logic cfg_reject;
    logic prog_error;
  } hd_jobs_fault_t;

  // ecc_bank and ecc_addr locate the word of an ecc_corr or ecc_uncorr pulse
  typedef struct packed {
    logic load_fail;
    logic ecc_corr;
    logic ecc_uncorr;
    logic [BankW-1:0] ecc_bank;
    logic [EccAddrW-1:0] ecc_addr;
  } hd_cb_fault_t;

  typedef struct packed {
    logic stall;
    logic jump;
    logic early;
    logic expiry;
  } hd_alive_fault_t;

  // per-source alive monitor settings
  typedef struct packed {
    logic                    enable;
    logic [AliveCountW-1:0]  increment;
    logic [AliveWindowW-1:0] win_min;
    logic [AliveWindowW-1:0] win_max;
  } hd_alive_cfg_t;

  // stage activity for the watchdogs
  typedef struct packed {
    logic busy;
    logic moved;
  } hd_stage_mon_t;

  localparam int unsigned NumStages = 8;
  localparam int unsigned StageCond = 0;
  localparam int unsigned StageCov = 1;
  localparam int unsigned StageQr = 2;
  localparam int unsigned StageMatch = 3;
  localparam int unsigned StagePeak = 4;
  localparam int unsigned StageJobs = 5;
  localparam int unsigned StageAxi = 6;
  localparam int unsigned StageMvdr = 7;

  // dual-rail fault pair codes
  localparam logic [FaultPairW-1:0] FaultPairIdle = 2'b01;
  localparam logic [FaultPairW-1:0] FaultPairFault = 2'b10;

  // reaction classes
  typedef enum logic [1:0] {
    ClassStatus = 2'd0,
    ClassPair   = 2'd1,
    ClassSafe   = 2'd2
  } hd_class_e;

  // internal register bus, response exactly one cycle after the request
  typedef struct packed {
    logic valid;
    logic write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0] wdata;
  } hd_reg_req_t;

  typedef struct packed {
    logic valid;
    logic error;
    logic [31:0] rdata;
  } hd_reg_rsp_t;

  // APB4 subordinate port
  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0]          pprot;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [31:0]         pwdata;
    logic [3:0]          pstrb;
  } hd_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } hd_apb_rsp_t;

  // AXI4 manager port, one set of structs per data width
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } hd_axi_ax_t;

  typedef struct packed {
    hd_axi_ax_t aw;
    logic aw_valid;
    logic [255:0] w_data;
    logic [31:0] w_strb;
    logic w_last;
    logic w_valid;
    logic b_ready;
    hd_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } hd_axi256_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [AxiIdW-1:0] b_id;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [AxiIdW-1:0] r_id;
    logic [255:0] r_data;
    logic [1:0] r_resp;
    logic r_last;
    logic r_valid;
  } hd_axi256_rsp_t;

  typedef struct packed {
    hd_axi_ax_t aw;
    logic aw_valid;
    logic [127:0] w_data;
    logic [15:0] w_strb;
    logic w_last;
    logic w_valid;
    logic b_ready;
    hd_axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } hd_axi128_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [AxiIdW-1:0] b_id;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    logic [AxiIdW-1:0] r_id;
    logic [127:0] r_data;
    logic [1:0] r_resp;
    logic r_last;
    logic r_valid;
  } hd_axi128_rsp_t;

  localparam logic [AxiRespW-1:0] AxiRespOkay = 2'b00;
  localparam logic [AxiRespW-1:0] AxiRespSlvErr = 2'b10;
  localparam logic [AxiRespW-1:0] AxiRespDecErr = 2'b11;

  // register count that saturates, a clear in the same cycle counts the new events after it
  localparam int unsigned RegCountW = 32;

  function automatic logic [RegCountW-1:0] count_next(logic [RegCountW-1:0] count, logic clear,
                                                      logic [1:0] add);
    logic [RegCountW:0] sum;
    sum = {1'b0, count} + (RegCountW + 1)'(add);
    if (clear) return RegCountW'(add);
    else if (sum[RegCountW]) return '1;
    else return sum[RegCountW-1:0];
  endfunction

endpackage
