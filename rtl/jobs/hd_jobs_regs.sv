module hd_jobs_regs
  import hd_pkg::*;
  import hd_reg_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter type apb_req_t = hd_apb_req_t,
    parameter type apb_rsp_t = hd_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // host port
    // verilator lint_off UNUSEDSIGNAL
    // pprot is not checked, every access is allowed
    input  apb_req_t apb_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output apb_rsp_t apb_rsp_o,

    // forwarded blocks
    output hd_reg_req_t safety_reg_req_o,
    input hd_reg_rsp_t safety_reg_rsp_i,
    output hd_reg_req_t cal_reg_req_o,
    input hd_reg_rsp_t cal_reg_rsp_i,
    input logic [NumCalSets-1:0] cal_busy_i,

    // engine reset
    output logic clear_o,
    output logic drain_o,
    input  logic axi_idle_i,
    input  logic e2e_idle_i,
    input  logic cb_idle_i,

    // streams
    output hd_stream_cfg_t [ NumStreams-1:0] stream_cfg_o,
    output logic           [ NumStreams-1:0] stream_resync_o,
    output logic           [      SkipW-1:0] skip_limit_o,
    input  hd_stream_sts_t [ NumStreams-1:0] stream_sts_i,
    output logic           [RetryLimitW-1:0] retry_limit_o,
    output logic           [  WatchdogW-1:0] watchdog_bound_o,

    // global settings
    output logic                   enable_o,
    output logic [    CreditW-1:0] credit_limit_o,
    output logic [FetchDelayW-1:0] fetch_delay_o,
    output logic [AdmitWindowW-1:0] admit_window_o,
    output logic [AdmitWindowW-1:0] front_fill_o,
    output logic [     RatioW-1:0] rank_frac_o,
    output logic [        QrW-1:0] rank_floor_o,

    // codebook load
    output logic                              cb_start_o,
    output logic           [       BankW-1:0] cb_bank_o,
    output logic           [    AxiAddrW-1:0] cb_addr_o,
    input  logic                              cb_busy_i,
    input  logic           [       BankW-1:0] cb_last_bank_i,
    input  hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_i,

    // ring settings
    output logic [NumRings-1:0]                ring_enable_o,
    output logic [NumRings-1:0]                ring_stopped_o,
    output logic [NumRings-1:0]                ring_weights_o,
    output logic [NumRings-1:0][RingPrioW-1:0] ring_prio_o,
    output logic [NumRings-1:0][ AxiAddrW-1:0] desc_base_o,
    output logic [NumRings-1:0][RingSizeW-1:0] ring_size_o,
    output logic [NumRings-1:0][ RingPtrW-1:0] desc_prod_o,
    output logic [NumRings-1:0][ AxiAddrW-1:0] cpl_base_o,
    output logic [NumRings-1:0][ RingPtrW-1:0] cpl_host_cons_o,
    output logic [NumRings-1:0][  DataIdW-1:0] rec_data_id_o,

    // ring positions held elsewhere
    output logic [NumRings-1:0]                     cons_wr_o,
    output logic [NumRings-1:0]                     counter_wr_o,
    output logic [RingPtrW-1:0]                     position_wdata_o,
    input  logic [NumRings-1:0][      RingPtrW-1:0] desc_cons_i,
    input  logic [NumRings-1:0][      RingPtrW-1:0] cpl_prod_i,
    input  logic [NumRings-1:0][       ObjCntW-1:0] rec_counter_i,
    input  logic [NumRings-1:0]                     ring_idle_i,
    input  logic [NumRings-1:0][PrefetchCountW-1:0] ring_held_i,
    input  logic [NumRings-1:0]                     ring_reading_i,
    input  logic [NumRings-1:0]                     ring_stop_i,

    // status
    input logic safe_state_i,
    input logic idle_i,

    // self-test setup guard and refused writes
    input  logic st_busy_i,
    output logic prog_error_o
);

  localparam int unsigned BusShift = $clog2(Cfg.AxiDataW / 8);
  localparam logic [31:0] CbLoMask = ~32'((1 << BusShift) - 1);
  localparam int unsigned StreamShift = $clog2(RegStreamStride);
  localparam int unsigned RingShift = $clog2(RegRingStride);
  localparam int unsigned CalSetBit = $clog2(RegCalSetStride);
  localparam logic [ApbAddrW-1:0] StreamEnd = RegStreamBase + RegStreamStride * ApbAddrW'(NumStreams);
  localparam logic [ApbAddrW-1:0] RingEnd = RegRingBase + RegRingStride * ApbAddrW'(NumRings);
  localparam logic [31:0] BuildValue = {
    3'b000,
    Cfg.AxiDataW == 256,
    4'(Cfg.NumSlots),
    4'(Cfg.NumBanks),
    4'(Cfg.NumAngles),
    8'(Cfg.NumBasis),
    8'(Cfg.NumCh)
  };
  localparam logic [31:0] Build2Value = {8'(Cfg.MaxVirt), 8'(Cfg.MaxSnap), 16'(Cfg.BankCodewords)};
  localparam int unsigned ProgBits = 7;
  localparam int unsigned ProgCbCmd = 4;
  localparam int unsigned ProgSelfTest = 5;
  localparam int unsigned ProgCal = 6;

  typedef enum logic [1:0] {
    EngIdle,
    EngDrain,
    EngClear
  } eng_state_e;

  typedef enum logic [1:0] {
    TargetLocal,
    TargetSafety,
    TargetCal
  } target_e;

  // access pipeline
  logic                                   accept;
  logic                                   acc_q;
  logic           [   ApbAddrW-1:0]       acc_addr_q;
  logic                                   acc_write_q;
  logic           [           31:0]       acc_wdata_q;
  logic           [            3:0]       acc_strb_q;
  logic                                   fwd_wait_q;
  target_e                                fwd_target_q;
  logic                                   pready_q;
  logic                                   pslverr_q;
  logic           [           31:0]       prdata_q;

  target_e                                target;
  logic                                   cal_refused;
  logic                                   st_refused;
  logic                                   ring_busy;
  logic                                   size_busy;
  logic                                   base_busy;
  logic                                   enable_stopped;
  logic                                   weights_busy;
  logic           [   ProgBits-1:0]       state_refused;
  logic                                   value_refused;
  logic                                   cal_defined;
  logic           [   ProgBits-1:0]       prog_refused;
  logic                                   addr_ok;
  logic                                   read_only;
  logic                                   refused;
  logic                                   local_write;
  logic           [           31:0]       rdata;
  logic           [           31:0]       byte_mask;
  logic           [           31:0]       wdata;

  // decoded location
  logic           [StreamShift+3:0]       stream_index;
  logic           [  RingShift+1:0]       ring_index;
  logic           [            3:0]       stream;
  logic           [           31:0]       sel_stream_id;
  logic           [            7:0]       sel_stream_window;
  logic                                   sel_stream_cnt_en;
  hd_stream_sts_t                         sel_stream_sts;
  logic           [            1:0]       ring;
  logic           [            5:0]       ring_offset;
  logic           [            3:0]       stream_offset;
  logic                                   in_global;
  logic                                   in_stream;
  logic                                   in_ring;

  // registers
  eng_state_e                             eng_q;
  logic                                   clear_q;
  logic                                   enable_q;
  logic           [            3:0]       credit_limit_q;
  logic           [           15:0]       fetch_delay_q;
  logic           [AdmitWindowW-1:0]      admit_window_q;
  logic           [AdmitWindowW-1:0]      front_fill_q;
  logic           [           15:0]       rank_frac_q;
  logic           [        QrW-1:0]       rank_floor_q;
  logic           [           23:0]       watchdog_q;
  logic           [            3:0]       retry_q;
  logic           [            7:0]       skip_limit_q;
  logic           [           31:0]       cb_addr_lo_q;
  logic           [            7:0]       cb_addr_hi_q;
  logic                                   cb_start_q;
  logic           [            1:0]       cb_bank_q;
  logic           [   ProgBits-1:0]       prog_error_q;
  logic                                   prog_event_q;

  logic           [ NumStreams-1:0][31:0] stream_id_q;
  logic           [ NumStreams-1:0][ 7:0] stream_window_q;
  logic           [ NumStreams-1:0]       stream_cnt_en_q;
  logic           [ NumStreams-1:0]       resync_q;

  logic           [           31:0]       ring_rdata;
  logic                                   ring_addr_ok;
  logic                                   ring_read_only;

  // access phase capture
  assign accept = apb_req_i.psel && apb_req_i.penable && !acc_q && !fwd_wait_q && !pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= 1'b0;
      acc_addr_q <= '0;
      acc_write_q <= 1'b0;
      acc_wdata_q <= '0;
      acc_strb_q <= '0;
    end else begin
      acc_q <= accept;
      if (accept) begin
        acc_addr_q  <= apb_req_i.paddr;
        acc_write_q <= apb_req_i.pwrite;
        acc_wdata_q <= apb_req_i.pwdata;
        acc_strb_q  <= apb_req_i.pstrb;
      end
    end
  end

  // decode
  always_comb begin
    if ((acc_addr_q >= RegSafetyBase) && (acc_addr_q <= RegSafetyLast)) target = TargetSafety;
    else if ((acc_addr_q >= RegStCtrl) && (acc_addr_q <= RegStMvdr)) target = TargetSafety;
    else if ((acc_addr_q >= RegCalBase) && (acc_addr_q <= RegCalLast)) target = TargetCal;
    else target = TargetLocal;
  end

  // an undefined coefficient address is left to the calibration block, which answers with an error
  assign cal_defined = (acc_addr_q[1:0] == 2'b00) && (32'(acc_addr_q[CalSetBit-1:2]) < Cfg.MaxVirt);
  assign cal_refused = acc_write_q && (target == TargetCal) && cal_defined &&
      cal_busy_i[acc_addr_q[CalSetBit]];
  assign st_refused = acc_write_q && st_busy_i && (acc_addr_q[1:0] == 2'b00) &&
      (((acc_addr_q >= RegStAddrLo) && (acc_addr_q <= RegStExpSig)) || (acc_addr_q == RegStMvdr));
  assign in_global = acc_addr_q < RegStreamBase;
  assign in_stream = (acc_addr_q >= RegStreamBase) && (acc_addr_q < StreamEnd);
  assign in_ring = (acc_addr_q >= RegRingBase) && (acc_addr_q < RingEnd);
  assign stream_index = (StreamShift + 4)'(acc_addr_q - RegStreamBase);
  assign ring_index = (RingShift + 2)'(acc_addr_q - RegRingBase);
  assign stream = stream_index[StreamShift+:4];
  assign ring = ring_index[RingShift+:2];
  assign stream_offset = stream_index[StreamShift-1:0];
  assign ring_offset = ring_index[RingShift-1:0];

  // read data and access rights
  always_comb begin
    rdata = '0;
    addr_ok = 1'b0;
    read_only = 1'b0;
    if (acc_addr_q[1:0] == 2'b00) begin
      if (in_global) begin
        addr_ok = 1'b1;
        unique case (acc_addr_q)
          RegId: begin
            rdata = IdValue;
            read_only = 1'b1;
          end
          RegBuild: begin
            rdata = BuildValue;
            read_only = 1'b1;
          end
          RegBuild2: begin
            rdata = Build2Value;
            read_only = 1'b1;
          end
          RegCtrl: rdata = {30'b0, eng_q != EngIdle, enable_q};
          RegStatus: begin
            rdata = {28'b0, idle_i, eng_q != EngIdle, safe_state_i, eng_q == EngIdle};
            read_only = 1'b1;
          end
          RegCredit: rdata = {fetch_delay_q, 12'b0, credit_limit_q};
          RegAdmitWindow: rdata = {front_fill_q, admit_window_q};
          RegRankFrac: rdata = {16'b0, rank_frac_q};
          RegRankFloor: rdata = 32'(rank_floor_q);
          RegWatchdog: rdata = {8'b0, watchdog_q};
          RegRetry: rdata = {28'b0, retry_q};
          RegSkipLimit: rdata = {24'b0, skip_limit_q};
          RegBankStatus: begin
            for (int b = 0; b < Cfg.NumBanks; b++) rdata[2*b+:2] = bank_state_i[b];
            read_only = 1'b1;
          end
          RegProgError: rdata = 32'(prog_error_q);
          RegCbAddrLo: rdata = cb_addr_lo_q & CbLoMask;
          RegCbAddrHi: rdata = {24'b0, cb_addr_hi_q};
          RegCbCmd: rdata = {1'b0, cb_busy_i, 28'b0, cb_last_bank_i};
          default: addr_ok = 1'b0;
        endcase
      end else if (in_stream) begin
        addr_ok = 1'b1;
        unique case (stream_offset)
          OffStreamDataId[3:0]: rdata = sel_stream_id;
          OffStreamCtrl[3:0]: rdata = {23'b0, sel_stream_cnt_en, sel_stream_window};
          OffStreamStatus[3:0]: begin
            rdata = {7'b0, sel_stream_sts.ref_valid, sel_stream_sts.skip, sel_stream_sts.ref_cnt};
            read_only = 1'b1;
          end
          default: addr_ok = 1'b0;
        endcase
      end else if (in_ring) begin
        rdata = ring_rdata;
        addr_ok = ring_addr_ok;
        read_only = ring_read_only;
      end
    end
  end

  // byte strobes merge into the current value
  always_comb begin
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{acc_strb_q[b]}};
  end

  assign wdata = (rdata & ~byte_mask) | (acc_wdata_q & byte_mask);

  // refused writes, by the state they meet or by their value
  assign ring_busy = ring_enable_o[ring] || !ring_idle_i[ring];
  assign size_busy = ring_busy || (ring_held_i[ring] != '0) || ring_reading_i[ring];
  assign base_busy = ring_enable_o[ring] || ring_reading_i[ring];
  assign enable_stopped = wdata[0] && ring_stopped_o[ring];

  // The record stride follows WEIGHTS, so it changes only on a ring that is disabled and has no
  // job in flight. A write that also sets ENABLE is taken, and the ring's first job uses it.
  assign weights_busy = (wdata[RingCtrlWeights] != ring_weights_o[ring]) && ring_busy;

  // a write met by running state is decided here once, for both pslverr and PROG_ERROR
  always_comb begin
    state_refused = '0;
    value_refused = 1'b0;
    if (acc_write_q) begin
      if (in_global) begin
        unique case (acc_addr_q)
          RegCredit: value_refused = wdata[3:0] == 4'd0;
          RegCbCmd: begin
            state_refused[ProgCbCmd] = wdata[31] && cb_busy_i;
            value_refused = wdata[31] && ({1'b0, wdata[1:0]} >= 3'(Cfg.NumBanks));
          end
          default:   ;
        endcase
      end else if (in_ring) begin
        unique case (ring_offset)
          OffRingCtrl[5:0]: state_refused[3'(ring)] = enable_stopped || weights_busy;
          OffDescBaseLo[5:0], OffDescBaseHi[5:0]: state_refused[3'(ring)] = base_busy;
          OffRingSize[5:0]: begin
            state_refused[3'(ring)] = size_busy;
            value_refused = (wdata == '0) || (wdata > 32'd15);
          end
          OffDescCons[5:0], OffRecCounter[5:0]: state_refused[3'(ring)] = ring_busy;
          default: ;
        endcase
      end
      state_refused[ProgSelfTest] = st_refused;
      state_refused[ProgCal] = cal_refused;
    end
  end

  assign refused = (state_refused != '0) || value_refused;

  assign local_write = acc_q && (target == TargetLocal) && acc_write_q && addr_ok && !read_only &&
      !refused;

  // response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wait_q <= 1'b0;
      fwd_target_q <= TargetLocal;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      pready_q   <= 1'b0;
      pslverr_q  <= 1'b0;
      prdata_q   <= '0;
      fwd_wait_q <= 1'b0;
      if (acc_q) begin
        if ((target != TargetLocal) && !refused) begin
          fwd_wait_q   <= 1'b1;
          fwd_target_q <= target;
        end else if (target != TargetLocal) begin
          pready_q  <= 1'b1;
          pslverr_q <= 1'b1;
        end else begin
          pready_q  <= 1'b1;
          pslverr_q <= !addr_ok || (acc_write_q && (read_only || refused));
          prdata_q  <= (acc_write_q || !addr_ok) ? '0 : rdata;
        end
      end
      if (fwd_wait_q) begin
        pready_q <= 1'b1;
        if (fwd_target_q == TargetSafety) begin
          pslverr_q <= safety_reg_rsp_i.error;
          prdata_q  <= safety_reg_rsp_i.rdata;
        end else begin
          pslverr_q <= cal_reg_rsp_i.error;
          prdata_q  <= cal_reg_rsp_i.rdata;
        end
      end
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready_q;
    apb_rsp_o.pslverr = pslverr_q;
    apb_rsp_o.prdata = prdata_q;
  end

  always_comb begin
    safety_reg_req_o = '0;
    safety_reg_req_o.valid = acc_q && (target == TargetSafety) && !refused;
    safety_reg_req_o.write = acc_write_q;
    safety_reg_req_o.addr = acc_addr_q;
    safety_reg_req_o.wdata = acc_wdata_q;
    cal_reg_req_o = '0;
    cal_reg_req_o.valid = acc_q && (target == TargetCal) && !refused;
    cal_reg_req_o.write = acc_write_q;
    cal_reg_req_o.addr = acc_addr_q;
    cal_reg_req_o.wdata = acc_wdata_q;
  end

  // engine reset sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_q   <= EngIdle;
      clear_q <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      unique case (eng_q)
        EngIdle: begin
          if (local_write && (acc_addr_q == RegCtrl) && wdata[1]) eng_q <= EngDrain;
        end
        // the checker's pipeline and the codebook decoders empty after the bus, so
        // that the faults of the last beats and reads are raised before the clear
        EngDrain: begin
          if (axi_idle_i && e2e_idle_i && cb_idle_i) begin
            eng_q   <= EngClear;
            clear_q <= 1'b1;
          end
        end
        EngClear: eng_q <= EngIdle;
        default:  eng_q <= EngIdle;
      endcase
    end
  end

  // refused writes recorded in PROG_ERROR
  assign prog_refused = acc_q ? state_refused : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_error_q <= '0;
      prog_event_q <= 1'b0;
    end else begin
      if (local_write && (acc_addr_q == RegProgError)) begin
        prog_error_q <= (prog_error_q & ~ProgBits'(acc_wdata_q & byte_mask)) | prog_refused;
      end else begin
        prog_error_q <= prog_error_q | prog_refused;
      end
      prog_event_q <= prog_refused != '0;
    end
  end

  assign prog_error_o = prog_event_q;

  // selected stream
  always_comb begin
    sel_stream_id = '0;
    sel_stream_window = '0;
    sel_stream_cnt_en = 1'b0;
    sel_stream_sts = '0;
    for (int s = 0; s < NumStreams; s++) begin
      if (stream == 4'(s)) begin
        sel_stream_id = stream_id_q[s];
        sel_stream_window = stream_window_q[s];
        sel_stream_cnt_en = stream_cnt_en_q[s];
        sel_stream_sts = stream_sts_i[s];
      end
    end
  end

  // global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      credit_limit_q <= 4'(Cfg.CreditReset);
      fetch_delay_q <= '0;
      admit_window_q <= AdmitWindowW'(Cfg.WindowReset);
      front_fill_q <= AdmitWindowW'(Cfg.FrontFillReset);
      rank_frac_q <= 16'h0100;
      rank_floor_q <= QrW'(RankFloorReset);
      watchdog_q <= 24'h010000;
      retry_q <= 4'd3;
      skip_limit_q <= 8'd16;
      cb_addr_lo_q <= '0;
      cb_addr_hi_q <= '0;
      cb_start_q <= 1'b0;
      cb_bank_q <= '0;
    end else begin
      cb_start_q <= 1'b0;
      if (local_write && in_global) begin
        unique case (acc_addr_q)
          RegCtrl: enable_q <= wdata[0];
          RegCredit: begin
            credit_limit_q <= wdata[3:0];
            fetch_delay_q  <= wdata[31:16];
          end
          RegAdmitWindow: begin
            admit_window_q <= wdata[15:0];
            front_fill_q   <= wdata[31:16];
          end
          RegRankFrac: rank_frac_q <= wdata[15:0];
          RegRankFloor: rank_floor_q <= wdata[QrW-1:0];
          RegWatchdog: watchdog_q <= wdata[23:0];
          RegRetry: retry_q <= wdata[3:0];
          RegSkipLimit: skip_limit_q <= wdata[7:0];
          RegCbAddrLo: cb_addr_lo_q <= wdata & CbLoMask;
          RegCbAddrHi: cb_addr_hi_q <= wdata[7:0];
          RegCbCmd: begin
            cb_start_q <= wdata[31];
            cb_bank_q  <= wdata[1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // stream registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_id_q <= '0;
      stream_window_q <= {NumStreams{8'd1}};
      stream_cnt_en_q <= {1'b0, {(NumStreams - 1) {1'b1}}};
      resync_q <= '0;
    end else begin
      resync_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        if (local_write && in_stream && (stream == 4'(s))) begin
          unique case (stream_offset)
            OffStreamDataId[3:0]: stream_id_q[s] <= wdata;
            OffStreamCtrl[3:0]: begin
              stream_window_q[s] <= wdata[7:0];
              stream_cnt_en_q[s] <= wdata[8];
              resync_q[s] <= wdata[31];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // ring registers
  hd_jobs_ring_regs u_ring_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_q),
      .write_i         (local_write && in_ring),
      .ring_i          (ring),
      .offset_i        (ring_offset),
      .wdata_i         (wdata),
      .rdata_o         (ring_rdata),
      .addr_ok_o       (ring_addr_ok),
      .read_only_o     (ring_read_only),
      .ring_enable_o   (ring_enable_o),
      .ring_stopped_o  (ring_stopped_o),
      .ring_weights_o  (ring_weights_o),
      .ring_prio_o     (ring_prio_o),
      .desc_base_o     (desc_base_o),
      .ring_size_o     (ring_size_o),
      .desc_prod_o     (desc_prod_o),
      .cpl_base_o      (cpl_base_o),
      .cpl_host_cons_o (cpl_host_cons_o),
      .rec_data_id_o   (rec_data_id_o),
      .cons_wr_o       (cons_wr_o),
      .counter_wr_o    (counter_wr_o),
      .position_wdata_o(position_wdata_o),
      .desc_cons_i     (desc_cons_i),
      .cpl_prod_i      (cpl_prod_i),
      .rec_counter_i   (rec_counter_i),
      .ring_idle_i     (ring_idle_i),
      .ring_held_i     (ring_held_i),
      .ring_stop_i     (ring_stop_i)
  );

  // outputs
  always_comb begin
    for (int s = 0; s < NumStreams; s++) begin
      stream_cfg_o[s].data_id = stream_id_q[s];
      stream_cfg_o[s].window  = stream_window_q[s];
      stream_cfg_o[s].cnt_en  = stream_cnt_en_q[s];
    end
  end

  assign stream_resync_o = resync_q;
  assign skip_limit_o = skip_limit_q;
  assign retry_limit_o = retry_q;
  assign watchdog_bound_o = watchdog_q;
  assign clear_o = clear_q;
  assign drain_o = eng_q != EngIdle;
  assign enable_o = enable_q;
  assign credit_limit_o = credit_limit_q;
  assign fetch_delay_o = fetch_delay_q;
  assign admit_window_o = admit_window_q;
  assign front_fill_o = front_fill_q;
  assign rank_frac_o = rank_frac_q;
  assign rank_floor_o = rank_floor_q;
  assign cb_start_o = cb_start_q;
  assign cb_bank_o = cb_bank_q;
  assign cb_addr_o = {cb_addr_hi_q, cb_addr_lo_q};

`ifndef SYNTHESIS
  a_pready_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_q |=> !pready_q);

  a_fwd_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_wait_q && (fwd_target_q == TargetSafety) |-> safety_reg_rsp_i.valid);

  a_cal_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_wait_q && (fwd_target_q == TargetCal) |-> cal_reg_rsp_i.valid);

  a_clear_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |=> !clear_o);

  a_weights_idle_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((ring_weights_o ^ $past(
      ring_weights_o
  )) & ($past(
      ring_enable_o
  ) | ~$past(
      ring_idle_i
  ))) == '0);

  a_clear_after_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      clear_o
  ) |-> $past(
      axi_idle_i && e2e_idle_i && cb_idle_i
  ) && drain_o);

  a_stable_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
        $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));
`endif

endmodule
