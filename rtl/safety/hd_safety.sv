module hd_safety
  import hd_pkg::*;
  import hd_reg_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // registers
    input  hd_reg_req_t reg_req_i,
    output hd_reg_rsp_t reg_rsp_o,

    // fault sources
    input hd_e2e_fault_t e2e_fault_i,
    input hd_axi_fault_t axi_fault_i,
    input hd_jobs_fault_t jobs_fault_i,
    input hd_cb_fault_t cb_fault_i,
    input hd_alive_fault_t [NumAliveSrc-1:0] alive_fault_i,
    input hd_stage_mon_t [NumStages-1:0] stage_mon_i,
    input logic [WatchdogW-1:0] watchdog_bound_i,
    input logic [NumRings-1:0] done_event_i,

    // self-test job
    output logic st_pending_o,
    output logic st_busy_o,
    output hd_desc_t st_desc_o,
    output logic st_weights_o,
    input logic st_admit_i,
    input logic score_valid_i,
    input logic score_ready_i,
    input logic score_self_test_i,
    input logic [ScoreW-1:0] score_i,
    input logic result_valid_i,
    input logic result_ready_i,
    input hd_job_t result_job_i,
    input hd_peak_t [Cfg.NumAngles-1:0] result_peaks_i,
    input logic [AngleCountW-1:0] result_count_i,
    input hd_weights_t result_weights_i,

    // alive monitor settings
    output hd_alive_cfg_t [NumAliveSrc-1:0] alive_cfg_o,
    output logic [AlivePeriodW-1:0] own_alive_period_o,
    output logic own_alive_hold_o,

    // bus timeout bound
    output logic [BusTimeoutW-1:0] bus_timeout_o,

    // reactions
    output logic [FaultPairW-1:0] fault_pair_o,
    output logic irq_done_o,
    output logic irq_error_o,
    output logic safe_state_o,
    output logic safe_enter_o,
    output logic [NumRings-1:0] poison_rings_o
);

  localparam int unsigned NumAlive = NumAliveSrc;
  localparam int unsigned AliveKinds = 4;
  localparam int unsigned ClassW = 2;
  localparam int unsigned SrcIdxW = 5;
  localparam int unsigned NumE2eSrc = 5;
  localparam int unsigned WinW = AliveWindowW;
  localparam int unsigned PeriodW = AlivePeriodW;

  // register fields
  localparam int unsigned FirstStreamLsb = 8;
  localparam int unsigned FirstValidBit = 31;
  localparam int unsigned IrqErrorBit = 8;
  localparam int unsigned SafeStateBit = 0;
  localparam int unsigned SafeHoldBit = 1;
  localparam int unsigned AliveIncLsb = 8;
  localparam int unsigned EccBankLsb = 16;
  localparam int unsigned EccUncorrBit = 30;
  localparam int unsigned EccValidBit = 31;

  // ST_MVDR, to move to the register package with the decode of hd_jobs

  // reset values
  localparam logic [NumFaultSrc-1:0] FaultEnableReset = '1;
  localparam logic [PeriodW-1:0] OwnAliveReset = 24'd1000;
  localparam logic [BusTimeoutW-1:0] BusTimeoutReset = 24'h01_0000;
  localparam logic [7:0] AliveIncReset = 8'd1;
  localparam logic [WinW-1:0] WinMaxReset = '1;

  // alive status bit order, stall in bit 0
  localparam int unsigned AliveStall = 0;
  localparam int unsigned AliveJump = 1;
  localparam int unsigned AliveEarly = 2;
  localparam int unsigned AliveExpiry = 3;

  function automatic logic [NumFaultSrc-1:0][ClassW-1:0] class_reset();
    logic [NumFaultSrc-1:0][ClassW-1:0] classes;
    for (int i = 0; i < NumFaultSrc; i++) classes[i] = ClassW'(ClassPair);
    classes[FsEccCorr] = ClassW'(ClassStatus);
    return classes;
  endfunction

  function automatic logic [SrcIdxW-1:0] lowest_source(logic [NumFaultSrc-1:0] sources);
    logic [SrcIdxW-1:0] index;
    index = '0;
    for (int i = NumFaultSrc - 1; i >= 0; i--) begin
      if (sources[i]) index = SrcIdxW'(i);
    end
    return index;
  endfunction

  // registers
  logic [NumFaultSrc-1:0] fault_status_q;
  logic [NumFaultSrc-1:0] fault_enable_q;
  logic [NumFaultSrc-1:0][ClassW-1:0] fault_class_q;
  logic first_valid_q;
  logic [SrcIdxW-1:0] first_source_q;
  logic first_stream_valid_q;
  logic [StreamW-1:0] first_stream_q;
  logic [NumRings-1:0] irq_done_status_q;
  logic irq_error_status_q;
  logic [NumRings-1:0] irq_done_enable_q;
  logic irq_error_enable_q;
  logic [NumAlive-1:0][NumRings-1:0] poison_map_q;
  logic [PeriodW-1:0] own_period_q;
  logic [BusTimeoutW-1:0] bus_timeout_q;
  hd_alive_cfg_t [NumAlive-1:0] alive_cfg_q;
  logic [NumAlive-1:0][AliveKinds-1:0] alive_status_q;
  logic [RegCountW-1:0] ecc_corr_q;
  logic [RegCountW-1:0] ecc_uncorr_q;
  logic ecc_last_valid_q;
  logic ecc_last_uncorr_q;
  logic [1:0] ecc_last_bank_q;
  logic [8:0] ecc_last_addr_q;

  // reactions
  logic [1:0] fault_pair_q;
  logic safe_q;
  logic hold_q;
  logic irq_done_q;
  logic irq_error_q;
  logic [NumRings-1:0] poison_q;
  logic [NumFaultSrc-1:0] safe_level_q;
  hd_reg_rsp_t rsp_q;

  // fault events
  logic [NumFaultSrc-1:0] event_raw;
  logic [NumFaultSrc-1:0] event_en;
  logic [NumAlive-1:0][AliveKinds-1:0] alive_event;
  logic watchdog_trip;
  logic watchdog_hung;
  logic st_mismatch;
  logic st_skip;

  always_comb begin
    event_raw = '0;
    event_raw[FsE2eCrc] = e2e_fault_i.crc;
    event_raw[FsE2eCounter] = e2e_fault_i.counter;
    event_raw[FsE2eId] = e2e_fault_i.id;
    event_raw[FsE2eLength] = e2e_fault_i.length;
    event_raw[FsE2eResync] = e2e_fault_i.resync;
    event_raw[FsAxiRead] = axi_fault_i.rd_err;
    event_raw[FsAxiWrite] = axi_fault_i.wr_err;
    event_raw[FsRecRetry] = jobs_fault_i.rec_retry;
    event_raw[FsAxiStray] = axi_fault_i.stray;
    event_raw[FsCbLoad] = cb_fault_i.load_fail;
    event_raw[FsEccCorr] = cb_fault_i.ecc_corr;
    event_raw[FsEccUncorr] = cb_fault_i.ecc_uncorr;
    event_raw[FsWatchdog] = watchdog_trip;
    event_raw[FsCfgReject] = jobs_fault_i.cfg_reject;
    event_raw[FsStMismatch] = st_mismatch;
    event_raw[FsStSkip] = st_skip;
    event_raw[FsProgError] = jobs_fault_i.prog_error;
    event_raw[FsBusTimeout] = axi_fault_i.timeout;
    for (int s = 0; s < NumAlive; s++) begin
      alive_event[s][AliveStall]  = alive_fault_i[s].stall;
      alive_event[s][AliveJump]   = alive_fault_i[s].jump;
      alive_event[s][AliveEarly]  = alive_fault_i[s].early;
      alive_event[s][AliveExpiry] = alive_fault_i[s].expiry;
      event_raw[FsAliveStall] |= alive_fault_i[s].stall;
      event_raw[FsAliveJump] |= alive_fault_i[s].jump;
      event_raw[FsAliveEarly] |= alive_fault_i[s].early;
      event_raw[FsAliveExpiry] |= alive_fault_i[s].expiry;
    end
  end

  assign event_en = event_raw & fault_enable_q;

  // register decode
  logic req_write;
  logic alive_block;
  logic st_block;
  logic [31:0] st_read_data;
  logic st_known;
  logic st_read_only;
  logic st_refused;
  logic [1:0] alive_index;
  logic [3:0] alive_offset;
  logic addr_known;
  logic addr_read_only;
  logic value_refused;
  logic req_error;
  logic [31:0] read_data;
  logic write_ok;

  assign req_write = reg_req_i.valid && reg_req_i.write;
  assign alive_block = reg_req_i.addr[11:6] == RegAliveBase[11:6];
  assign alive_index = reg_req_i.addr[5:4];
  assign alive_offset = reg_req_i.addr[3:0];
  assign st_block = (reg_req_i.addr >= RegStCtrl) && (reg_req_i.addr <= RegStMvdr);

  always_comb begin
    read_data = '0;
    addr_known = 1'b1;
    addr_read_only = 1'b0;
    value_refused = 1'b0;
    if (alive_block) begin
      unique case (alive_offset)
        OffAliveCtrl[3:0]: begin
          read_data[0] = alive_cfg_q[alive_index].enable;
          read_data[AliveIncLsb+:8] = alive_cfg_q[alive_index].increment;
        end
        OffAliveWinMin[3:0]: read_data[WinW-1:0] = alive_cfg_q[alive_index].win_min;
        OffAliveWinMax[3:0]: read_data[WinW-1:0] = alive_cfg_q[alive_index].win_max;
        OffAliveStatus[3:0]: read_data[AliveKinds-1:0] = alive_status_q[alive_index];
        default: addr_known = 1'b0;
      endcase
    end else if (st_block) begin
      read_data = st_read_data;
      addr_known = st_known;
      addr_read_only = st_read_only;
      value_refused = st_refused;
    end else begin
      unique case (reg_req_i.addr)
        RegFaultStatus: read_data[NumFaultSrc-1:0] = fault_status_q;
        RegFaultEnable: read_data[NumFaultSrc-1:0] = fault_enable_q;
        RegFaultClass0: read_data = fault_class_q[15:0];
        RegFaultClass1: read_data[2*(NumFaultSrc-16)-1:0] = fault_class_q[NumFaultSrc-1:16];
        RegFaultFirst: begin
          read_data[SrcIdxW-1:0] = first_source_q;
          read_data[FirstStreamLsb+:StreamW] = first_stream_q;
          read_data[FirstValidBit] = first_valid_q;
          addr_read_only = 1'b1;
        end
        RegIrqStatus: begin
          read_data[NumRings-1:0] = irq_done_status_q;
          read_data[IrqErrorBit]  = irq_error_status_q;
        end
        RegIrqEnable: begin
          read_data[NumRings-1:0] = irq_done_enable_q;
          read_data[IrqErrorBit]  = irq_error_enable_q;
        end
        RegPoisonRings: read_data[NumAlive*NumRings-1:0] = poison_map_q;
        RegOwnAlive: begin
          read_data[PeriodW-1:0] = own_period_q;
          value_refused = reg_req_i.wdata[PeriodW-1:0] == '0;
        end
        RegSafeStatus: begin
          read_data[SafeStateBit] = safe_q;
          read_data[SafeHoldBit] = hold_q;
          addr_read_only = 1'b1;
        end
        RegEccCorr: read_data = ecc_corr_q;
        RegEccUncorr: read_data = ecc_uncorr_q;
        RegEccLast: begin
          read_data[8:0] = ecc_last_addr_q;
          read_data[EccBankLsb+:2] = ecc_last_bank_q;
          read_data[EccUncorrBit] = ecc_last_uncorr_q;
          read_data[EccValidBit] = ecc_last_valid_q;
          addr_read_only = 1'b1;
        end
        RegBusTimeout: begin
          read_data[BusTimeoutW-1:0] = bus_timeout_q;
          value_refused = reg_req_i.wdata[BusTimeoutW-1:0] == '0;
        end
        default: addr_known = 1'b0;
      endcase
    end
  end

  assign req_error = !addr_known || (reg_req_i.write && (addr_read_only || value_refused));
  assign write_ok  = req_write && !req_error;

  // write-one-to-clear requests
  logic [NumFaultSrc-1:0] fault_clear;
  logic [NumRings-1:0] irq_done_clear;
  logic irq_error_clear;
  logic [NumAlive-1:0][AliveKinds-1:0] alive_clear;

  always_comb begin
    fault_clear = '0;
    irq_done_clear = '0;
    irq_error_clear = 1'b0;
    alive_clear = '0;
    if (write_ok && reg_req_i.addr == RegFaultStatus) begin
      fault_clear = reg_req_i.wdata[NumFaultSrc-1:0];
    end
    if (write_ok && reg_req_i.addr == RegIrqStatus) begin
      irq_done_clear  = reg_req_i.wdata[NumRings-1:0];
      irq_error_clear = reg_req_i.wdata[IrqErrorBit];
    end
    if (write_ok && alive_block && alive_offset == OffAliveStatus[3:0]) begin
      alive_clear[alive_index] = reg_req_i.wdata[AliveKinds-1:0];
    end
  end

  // sticky status, a same-cycle event beats the clear
  logic [NumFaultSrc-1:0] fault_status_d;

  assign fault_status_d = (fault_status_q & ~fault_clear) | event_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_status_q     <= '0;
      irq_done_status_q  <= '0;
      irq_error_status_q <= 1'b0;
      alive_status_q     <= '0;
    end else begin
      fault_status_q     <= fault_status_d;
      irq_done_status_q  <= (irq_done_status_q & ~irq_done_clear) | done_event_i;
      irq_error_status_q <= (irq_error_status_q && !irq_error_clear) || (event_en != '0);
      for (int s = 0; s < NumAlive; s++) begin
        alive_status_q[s] <= (alive_status_q[s] & ~alive_clear[s]) | alive_event[s];
      end
    end
  end

  // codebook ECC counts, raw events whatever the enables hold
  logic ecc_corr_clear;
  logic ecc_uncorr_clear;

  assign ecc_corr_clear   = write_ok && (reg_req_i.addr == RegEccCorr);
  assign ecc_uncorr_clear = write_ok && (reg_req_i.addr == RegEccUncorr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_q        <= '0;
      ecc_uncorr_q      <= '0;
      ecc_last_valid_q  <= 1'b0;
      ecc_last_uncorr_q <= 1'b0;
      ecc_last_bank_q   <= '0;
      ecc_last_addr_q   <= '0;
    end else begin
      ecc_corr_q   <= count_next(ecc_corr_q, ecc_corr_clear, 2'(cb_fault_i.ecc_corr));
      ecc_uncorr_q <= count_next(ecc_uncorr_q, ecc_uncorr_clear, 2'(cb_fault_i.ecc_uncorr));
      if (cb_fault_i.ecc_corr || cb_fault_i.ecc_uncorr) begin
        ecc_last_valid_q  <= 1'b1;
        ecc_last_uncorr_q <= cb_fault_i.ecc_uncorr;
        ecc_last_bank_q   <= cb_fault_i.ecc_bank;
        ecc_last_addr_q   <= cb_fault_i.ecc_addr;
      end
    end
  end

  // self-test timer, job and signature
  hd_safety_st #(
      .Cfg(Cfg)
  ) u_st (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear_i),
      .write_i          (write_ok && st_block),
      .addr_i           (reg_req_i.addr),
      .wdata_i          (reg_req_i.wdata),
      .rdata_o          (st_read_data),
      .known_o          (st_known),
      .read_only_o      (st_read_only),
      .refused_o        (st_refused),
      .pending_o        (st_pending_o),
      .busy_o           (st_busy_o),
      .desc_o           (st_desc_o),
      .weights_o        (st_weights_o),
      .admit_i          (st_admit_i),
      .score_valid_i    (score_valid_i),
      .score_ready_i    (score_ready_i),
      .score_self_test_i(score_self_test_i),
      .score_i          (score_i),
      .result_valid_i   (result_valid_i),
      .result_ready_i   (result_ready_i),
      .result_job_i     (result_job_i),
      .result_peaks_i   (result_peaks_i),
      .result_count_i   (result_count_i),
      .result_weights_i (result_weights_i),
      .mismatch_o       (st_mismatch),
      .skip_o           (st_skip)
  );

  // first fault capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q        <= 1'b0;
      first_source_q       <= '0;
      first_stream_valid_q <= 1'b0;
      first_stream_q       <= '0;
    end else if (fault_status_d == '0) begin
      first_valid_q        <= 1'b0;
      first_source_q       <= '0;
      first_stream_valid_q <= 1'b0;
      first_stream_q       <= '0;
    end else begin
      if (!first_valid_q && event_en != '0) begin
        first_valid_q  <= 1'b1;
        first_source_q <= lowest_source(event_en);
      end
      if (!first_stream_valid_q && event_en[NumE2eSrc-1:0] != '0) begin
        first_stream_valid_q <= 1'b1;
        first_stream_q       <= e2e_fault_i.stream;
      end
    end
  end

  // configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_enable_q     <= FaultEnableReset;
      fault_class_q      <= class_reset();
      irq_done_enable_q  <= '0;
      irq_error_enable_q <= 1'b0;
      poison_map_q       <= '0;
      own_period_q       <= OwnAliveReset;
      bus_timeout_q      <= BusTimeoutReset;
      for (int s = 0; s < NumAlive; s++) begin
        alive_cfg_q[s].enable    <= 1'b0;
        alive_cfg_q[s].increment <= AliveIncReset;
        alive_cfg_q[s].win_min   <= '0;
        alive_cfg_q[s].win_max   <= WinMaxReset;
      end
    end else if (write_ok) begin
      if (alive_block) begin
        unique case (alive_offset)
          OffAliveCtrl[3:0]: begin
            alive_cfg_q[alive_index].enable    <= reg_req_i.wdata[0];
            alive_cfg_q[alive_index].increment <= reg_req_i.wdata[AliveIncLsb+:8];
          end
          OffAliveWinMin[3:0]: alive_cfg_q[alive_index].win_min <= reg_req_i.wdata[WinW-1:0];
          OffAliveWinMax[3:0]: alive_cfg_q[alive_index].win_max <= reg_req_i.wdata[WinW-1:0];
          default: ;
        endcase
      end else begin
        unique case (reg_req_i.addr)
          RegFaultEnable: fault_enable_q <= reg_req_i.wdata[NumFaultSrc-1:0];
          RegFaultClass0: fault_class_q[15:0] <= reg_req_i.wdata;
          RegFaultClass1:
          fault_class_q[NumFaultSrc-1:16] <= reg_req_i.wdata[2*(NumFaultSrc-16)-1:0];
          RegIrqEnable: begin
            irq_done_enable_q  <= reg_req_i.wdata[NumRings-1:0];
            irq_error_enable_q <= reg_req_i.wdata[IrqErrorBit];
          end
          RegPoisonRings: poison_map_q <= reg_req_i.wdata[NumAlive*NumRings-1:0];
          RegOwnAlive: own_period_q <= reg_req_i.wdata[PeriodW-1:0];
          RegBusTimeout: bus_timeout_q <= reg_req_i.wdata[BusTimeoutW-1:0];
          default: ;
        endcase
      end
    end
  end

  // register response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= reg_req_i.valid;
      rsp_q.error <= reg_req_i.valid && req_error;
      rsp_q.rdata <= (reg_req_i.valid && !reg_req_i.write && addr_known) ? read_data : '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // stage watchdogs, held cleared in the safe state
  hd_safety_watchdog #(
      .NumMon(NumStages),
      .BoundW(WatchdogW)
  ) u_watchdog (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .freeze_i   (safe_q),
      .stage_mon_i(stage_mon_i),
      .bound_i    (watchdog_bound_i),
      .trip_o     (watchdog_trip),
      .hung_o     (watchdog_hung)
  );

  // reaction classes
  logic [NumFaultSrc-1:0] class_pair;
  logic [NumFaultSrc-1:0] class_safe;
  logic [NumFaultSrc-1:0] safe_level;
  logic safe_enter;

  for (genvar i = 0; i < NumFaultSrc; i++) begin : g_class
    assign class_pair[i] = fault_class_q[i] != ClassW'(ClassStatus);
    assign class_safe[i] = fault_class_q[i][1];
  end

  // a set bit whose class is raised to safe also enters the safe state
  assign safe_level = fault_status_q & class_safe;
  assign safe_enter = ((event_en & class_safe) != '0) || ((safe_level & ~safe_level_q) != '0);

  // fault pair, safe state and own counter hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_pair_q <= FaultPairIdle;
      safe_q       <= 1'b0;
      safe_level_q <= '0;
      hold_q       <= 1'b0;
    end else begin
      fault_pair_q <= ((fault_status_q & class_pair) != '0) ? FaultPairFault : FaultPairIdle;
      safe_level_q <= safe_level;
      if (safe_enter) safe_q <= 1'b1;
      else if (clear_i) safe_q <= 1'b0;
      hold_q <= !clear_i && (watchdog_trip || (hold_q && watchdog_hung));
    end
  end

  // interrupts and ring poisoning
  logic [NumRings-1:0] poison;

  always_comb begin
    poison = '0;
    for (int s = 0; s < NumAlive; s++) begin
      if (alive_status_q[s] != '0) poison |= poison_map_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_done_q  <= 1'b0;
      irq_error_q <= 1'b0;
      poison_q    <= '0;
    end else begin
      irq_done_q  <= (irq_done_status_q & irq_done_enable_q) != '0;
      irq_error_q <= irq_error_status_q && irq_error_enable_q;
      poison_q    <= poison;
    end
  end

  // outputs
  assign alive_cfg_o = alive_cfg_q;
  assign own_alive_period_o = own_period_q;
  assign own_alive_hold_o = hold_q;
  assign fault_pair_o = fault_pair_q;
  assign irq_done_o = irq_done_q;
  assign irq_error_o = irq_error_q;
  assign safe_state_o = safe_q;
  assign safe_enter_o = safe_enter;
  assign bus_timeout_o = bus_timeout_q;
  assign poison_rings_o = poison_q;

`ifndef SYNTHESIS
  a_pair_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fault_pair_o == FaultPairIdle || fault_pair_o == FaultPairFault);

  a_pair_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fault_status_q & class_pair) != '0 |=> fault_pair_o == FaultPairFault);

  a_safe_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_state_o && !clear_i |=> safe_state_o);

  a_safe_entered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_enter |=> safe_state_o);

  a_event_sticks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_en != '0 |=> (fault_status_q & $past(
      event_en
  )) == $past(
      event_en
  ) && irq_error_status_q);

  a_first_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_valid_q == (fault_status_q != '0));

  a_rsp_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.valid == $past(
      reg_req_i.valid
  ));

  a_hold_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_alive_hold_o && watchdog_hung && !clear_i |=> own_alive_hold_o);

  a_hold_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !watchdog_hung && !watchdog_trip |=> !own_alive_hold_o);

  a_bus_timeout_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_timeout_o != '0);

  a_own_period_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_alive_period_o != '0);
`endif

endmodule
