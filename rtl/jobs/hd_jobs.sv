module hd_jobs
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter type apb_req_t = hd_apb_req_t,
    parameter type apb_rsp_t = hd_apb_rsp_t,
    localparam int unsigned SlotIdxW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // host port
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // register bus to hd_safety and hd_cond
    output hd_reg_req_t safety_reg_req_o,
    input  hd_reg_rsp_t safety_reg_rsp_i,
    output hd_reg_req_t cal_reg_req_o,
    input  hd_reg_rsp_t cal_reg_rsp_i,

    // engine reset
    output logic clear_o,
    output logic drain_o,
    input  logic axi_idle_i,
    input  logic e2e_idle_i,
    input  logic cb_idle_i,

    // stream settings and status
    output hd_stream_cfg_t [NumStreams-1:0] stream_cfg_o,
    output logic [NumStreams-1:0] stream_resync_o,
    output logic [SkipW-1:0] skip_limit_o,
    input hd_stream_sts_t [NumStreams-1:0] stream_sts_i,
    output logic [RetryLimitW-1:0] retry_limit_o,
    output logic [WatchdogW-1:0] watchdog_bound_o,

    // read commands
    output logic rd_cmd_valid_o,
    input logic rd_cmd_ready_i,
    output hd_rd_cmd_t rd_cmd_o,

    // descriptor landing and verdicts
    input logic land_valid_i,
    input hd_land_t land_i,
    input logic [Cfg.AxiDataW-1:0] land_data_i,
    input logic verdict_valid_i,
    input hd_verdict_t verdict_i,
    output logic [NumRings-1:0][NumDescBuffers-1:0] desc_drop_o,

    // staging slots
    input logic [Cfg.NumSlots-1:0] slot_free_i,
    output logic slot_claim_o,
    output logic [SlotIdxW-1:0] slot_claim_idx_o,

    // job tokens
    output logic job_valid_o,
    input logic job_ready_i,
    output hd_job_t job_o,

    // releases
    input logic cal_release_i,
    input logic cal_release_set_i,
    input logic credit_return_i,

    // codebook banks
    input hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_i,
    output logic bank_use_o,
    output logic [BankW-1:0] bank_use_idx_o,
    output logic load_req_valid_o,
    output logic [BankW-1:0] load_req_bank_o,
    input logic load_req_ready_i,

    // results
    input logic result_valid_i,
    output logic result_ready_o,
    input hd_job_t result_job_i,
    input hd_peak_t [Cfg.NumAngles-1:0] result_peaks_i,
    input logic [AngleCountW-1:0] result_count_i,
    input hd_weights_t result_weights_i,

    // records
    output logic rec_valid_o,
    input logic rec_ready_i,
    output hd_wr_cmd_t rec_cmd_o,
    output hd_obj_hdr_t rec_hdr_o,
    output hd_rec_payload_t rec_payload_o,
    output hd_weights_t rec_weights_o,
    input logic wr_done_valid_i,
    input hd_wr_done_t wr_done_i,

    // self-test job
    input logic st_pending_i,
    input logic st_busy_i,
    input hd_desc_t st_desc_i,
    input logic st_weights_i,
    output logic st_admit_o,

    // safety
    input logic safe_state_i,
    input logic [NumRings-1:0] poison_rings_i,
    output hd_jobs_fault_t fault_o,
    output logic [NumRings-1:0] done_event_o,
    output hd_stage_mon_t stage_mon_o
);

  logic clear;
  logic drain;
  logic fetch_ok;

  // global settings
  logic enable;
  logic [CreditW-1:0] credit_limit;
  logic [FetchDelayW-1:0] fetch_delay;
  logic [AdmitWindowW-1:0] admit_window;
  logic [AdmitWindowW-1:0] front_fill;
  logic [RatioW-1:0] rank_frac;
  logic [QrW-1:0] rank_floor;
  logic [NumCalSets-1:0] cal_busy;
  logic [CreditCountW-1:0] credits;
  logic cfg_reject;
  logic rec_retry;
  logic prog_error;

  // codebook load
  logic cb_start;
  logic [BankW-1:0] cb_bank;
  logic [AxiAddrW-1:0] cb_addr;
  logic cb_busy;
  logic [BankW-1:0] cb_last_bank;
  logic cb_valid;
  hd_rd_cmd_t cb_cmd;
  logic cb_grant;

  // ring settings and positions
  logic [NumRings-1:0] ring_enable;
  logic [NumRings-1:0] ring_stopped;
  logic [NumRings-1:0] ring_weights;
  logic [NumRings-1:0][RingPrioW-1:0] ring_prio;
  logic [NumRings-1:0][AxiAddrW-1:0] desc_base;
  logic [NumRings-1:0][RingSizeW-1:0] ring_size;
  logic [NumRings-1:0][RingPtrW-1:0] desc_prod;
  logic [NumRings-1:0][AxiAddrW-1:0] cpl_base;
  logic [NumRings-1:0][RingPtrW-1:0] cpl_host_cons;
  logic [NumRings-1:0][DataIdW-1:0] rec_data_id;
  logic [NumRings-1:0] cons_wr;
  logic [NumRings-1:0] counter_wr;
  logic [RingPtrW-1:0] position_wdata;
  logic [NumRings-1:0][RingPtrW-1:0] desc_cons;
  logic [NumRings-1:0][RingPtrW-1:0] cpl_prod;
  logic [NumRings-1:0][ObjCntW-1:0] rec_counter;
  logic [NumRings-1:0] ring_idle;
  logic [NumRings-1:0][PrefetchCountW-1:0] ring_held;
  logic [NumRings-1:0] ring_reading;
  logic [NumRings-1:0] ring_stop;

  // ring heads and prefetch
  logic [NumRings-1:0] pf_valid;
  hd_rd_cmd_t [NumRings-1:0] pf_cmd;
  logic [NumRings-1:0] pf_grant;
  logic [NumRings-1:0] head_valid;
  hd_desc_t [NumRings-1:0] head_desc;
  logic [NumRings-1:0][FaultCodeW-1:0] head_fault;
  logic [NumRings-1:0][ObjLenW-1:0] head_exp_len;
  logic [NumRings-1:0][ReadBeatsW-1:0] head_beats;
  logic [NumRings-1:0][RingPtrW-1:0] head_idx;
  logic [NumRings-1:0] space_ok;
  logic [NumRings-1:0] admit;

  // snapshot read
  logic snap_valid;
  hd_rd_cmd_t snap_cmd;
  logic snap_grant;

  assign fetch_ok = !drain && !safe_state_i;
  assign clear_o  = clear;
  assign drain_o  = drain;

  hd_jobs_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .safety_reg_req_o(safety_reg_req_o),
      .safety_reg_rsp_i(safety_reg_rsp_i),
      .cal_reg_req_o   (cal_reg_req_o),
      .cal_reg_rsp_i   (cal_reg_rsp_i),
      .cal_busy_i      (cal_busy),
      .clear_o         (clear),
      .drain_o         (drain),
      .axi_idle_i      (axi_idle_i),
      .e2e_idle_i      (e2e_idle_i),
      .cb_idle_i       (cb_idle_i),
      .stream_cfg_o    (stream_cfg_o),
      .stream_resync_o (stream_resync_o),
      .skip_limit_o    (skip_limit_o),
      .stream_sts_i    (stream_sts_i),
      .retry_limit_o   (retry_limit_o),
      .watchdog_bound_o(watchdog_bound_o),
      .enable_o        (enable),
      .credit_limit_o  (credit_limit),
      .fetch_delay_o   (fetch_delay),
      .admit_window_o  (admit_window),
      .front_fill_o    (front_fill),
      .rank_frac_o     (rank_frac),
      .rank_floor_o    (rank_floor),
      .cb_start_o      (cb_start),
      .cb_bank_o       (cb_bank),
      .cb_addr_o       (cb_addr),
      .cb_busy_i       (cb_busy),
      .cb_last_bank_i  (cb_last_bank),
      .bank_state_i    (bank_state_i),
      .ring_enable_o   (ring_enable),
      .ring_stopped_o  (ring_stopped),
      .ring_weights_o  (ring_weights),
      .ring_prio_o     (ring_prio),
      .desc_base_o     (desc_base),
      .ring_size_o     (ring_size),
      .desc_prod_o     (desc_prod),
      .cpl_base_o      (cpl_base),
      .cpl_host_cons_o (cpl_host_cons),
      .rec_data_id_o   (rec_data_id),
      .cons_wr_o       (cons_wr),
      .counter_wr_o    (counter_wr),
      .position_wdata_o(position_wdata),
      .desc_cons_i     (desc_cons),
      .cpl_prod_i      (cpl_prod),
      .rec_counter_i   (rec_counter),
      .ring_idle_i     (ring_idle),
      .ring_held_i     (ring_held),
      .ring_reading_i  (ring_reading),
      .ring_stop_i     (ring_stop),
      .safe_state_i    (safe_state_i),
      .idle_i          ((ring_idle == '1) && !cb_busy),
      .st_busy_i       (st_busy_i),
      .prog_error_o    (prog_error)
  );

  hd_jobs_cbload #(
      .Cfg(Cfg)
  ) u_cbload (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .start_i         (cb_start),
      .bank_i          (cb_bank),
      .addr_i          (cb_addr),
      .busy_o          (cb_busy),
      .bank_o          (cb_last_bank),
      .load_req_valid_o(load_req_valid_o),
      .load_req_bank_o (load_req_bank_o),
      .load_req_ready_i(load_req_ready_i),
      .cmd_valid_o     (cb_valid),
      .cmd_o           (cb_cmd),
      .cmd_grant_i     (cb_grant),
      .done_i          (verdict_valid_i && (verdict_i.stream == StreamCodebook))
  );

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    hd_jobs_ring #(
        .Cfg (Cfg),
        .Ring(r)
    ) u_ring (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .clear_i        (clear),
        .enable_i       (ring_enable[r]),
        .fetch_ok_i     (fetch_ok),
        .desc_base_i    (desc_base[r]),
        .size_i         (ring_size[r]),
        .desc_prod_i    (desc_prod[r]),
        .cpl_host_cons_i(cpl_host_cons[r]),
        .cons_wr_i      (cons_wr[r]),
        .cons_wdata_i   (position_wdata),
        .land_valid_i   (land_valid_i),
        .land_i         (land_i),
        .land_data_i    (land_data_i),
        .verdict_valid_i(verdict_valid_i),
        .verdict_i      (verdict_i),
        .pf_valid_o     (pf_valid[r]),
        .pf_cmd_o       (pf_cmd[r]),
        .pf_grant_i     (pf_grant[r]),
        .head_valid_o   (head_valid[r]),
        .head_desc_o    (head_desc[r]),
        .head_fault_o   (head_fault[r]),
        .head_exp_len_o (head_exp_len[r]),
        .head_beats_o   (head_beats[r]),
        .head_idx_o     (head_idx[r]),
        .space_ok_o     (space_ok[r]),
        .admit_i        (admit[r]),
        .cons_o         (desc_cons[r]),
        .held_o         (ring_held[r]),
        .reading_o      (ring_reading[r]),
        .stale_o        (desc_drop_o[r])
    );
  end

  hd_jobs_admit #(
      .Cfg(Cfg)
  ) u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .clear_i          (clear),
      .enable_i         (enable),
      .safe_state_i     (safe_state_i),
      .drain_i          (drain),
      .credit_limit_i   (credit_limit),
      .fetch_delay_i    (fetch_delay),
      .admit_window_i   (admit_window),
      .front_fill_i     (front_fill),
      .rank_frac_i      (rank_frac),
      .rank_floor_i     (rank_floor),
      .ring_enable_i    (ring_enable),
      .ring_prio_i      (ring_prio),
      .ring_weights_i   (ring_weights),
      .poison_rings_i   (poison_rings_i),
      .head_valid_i     (head_valid),
      .head_desc_i      (head_desc),
      .head_fault_i     (head_fault),
      .head_exp_len_i   (head_exp_len),
      .head_beats_i     (head_beats),
      .head_idx_i       (head_idx),
      .space_ok_i       (space_ok),
      .admit_o          (admit),
      .st_pending_i     (st_pending_i),
      .st_desc_i        (st_desc_i),
      .st_weights_i     (st_weights_i),
      .st_admit_o       (st_admit_o),
      .bank_state_i     (bank_state_i),
      .cb_busy_i        (cb_busy),
      .cb_bank_i        (cb_last_bank),
      .bank_use_o       (bank_use_o),
      .bank_use_idx_o   (bank_use_idx_o),
      .slot_free_i      (slot_free_i),
      .slot_claim_o     (slot_claim_o),
      .slot_claim_idx_o (slot_claim_idx_o),
      .snap_valid_o     (snap_valid),
      .snap_cmd_o       (snap_cmd),
      .snap_grant_i     (snap_grant),
      .job_valid_o      (job_valid_o),
      .job_ready_i      (job_ready_i),
      .job_o            (job_o),
      .credit_return_i  (credit_return_i),
      .cal_release_i    (cal_release_i),
      .cal_release_set_i(cal_release_set_i),
      .cal_busy_o       (cal_busy),
      .credits_o        (credits),
      .cfg_reject_o     (cfg_reject)
  );

  hd_jobs_rdmux u_rdmux (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear),
      .fetch_ok_i    (fetch_ok),
      .snap_valid_i  (snap_valid),
      .snap_cmd_i    (snap_cmd),
      .snap_grant_o  (snap_grant),
      .pf_valid_i    (pf_valid),
      .pf_cmd_i      (pf_cmd),
      .pf_grant_o    (pf_grant),
      .cb_valid_i    (cb_valid),
      .cb_cmd_i      (cb_cmd),
      .cb_grant_o    (cb_grant),
      .rd_cmd_valid_o(rd_cmd_valid_o),
      .rd_cmd_ready_i(rd_cmd_ready_i),
      .rd_cmd_o      (rd_cmd_o)
  );

  hd_jobs_rec #(
      .Cfg(Cfg)
  ) u_rec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .drain_i         (drain),
      .safe_state_i    (safe_state_i),
      .rec_data_id_i   (rec_data_id),
      .cpl_base_i      (cpl_base),
      .size_i          (ring_size),
      .stopped_i       (ring_stopped),
      .cons_wr_i       (cons_wr),
      .counter_wr_i    (counter_wr),
      .wdata_i         (position_wdata),
      .admit_i         (admit),
      .result_valid_i  (result_valid_i),
      .result_ready_o  (result_ready_o),
      .result_job_i    (result_job_i),
      .result_peaks_i  (result_peaks_i),
      .result_count_i  (result_count_i),
      .result_weights_i(result_weights_i),
      .rec_valid_o     (rec_valid_o),
      .rec_ready_i     (rec_ready_i),
      .rec_cmd_o       (rec_cmd_o),
      .rec_hdr_o       (rec_hdr_o),
      .rec_payload_o   (rec_payload_o),
      .rec_weights_o   (rec_weights_o),
      .wr_done_valid_i (wr_done_valid_i),
      .wr_done_i       (wr_done_i),
      .cpl_prod_o      (cpl_prod),
      .rec_counter_o   (rec_counter),
      .ring_idle_o     (ring_idle),
      .stop_o          (ring_stop),
      .done_event_o    (done_event_o),
      .rec_retry_o     (rec_retry),
      .stage_mon_o     (stage_mon_o)
  );

  assign fault_o.rec_retry  = rec_retry;
  assign fault_o.cfg_reject = cfg_reject;
  assign fault_o.prog_error = prog_error;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // the checkers below read the reset only to disable themselves
  // admission order of every ring, followed at the record input
  logic [NumRings-1:0][RingPtrW-1:0] expect_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_idx_q <= '0;
    end else if (clear) begin
      expect_idx_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        if (cons_wr[r]) expect_idx_q[r] <= position_wdata;
        else if (result_valid_i && result_ready_o && !result_job_i.self_test &&
                 (result_job_i.ring == RingW'(r))) begin
          expect_idx_q[r] <= expect_idx_q[r] + RingPtrW'(1);
        end
      end
    end
  end

  a_record_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    result_valid_i && result_ready_o && !result_job_i.self_test |->
        result_job_i.ring_idx == expect_idx_q[result_job_i.ring]);

  a_no_admit_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit != '0 |-> !safe_state_i && !drain);

  a_credit_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit != '0 |-> credits < CreditCountW'(credit_limit));

  a_rd_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    !clear && rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(
      rd_cmd_o
  ));

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    !clear && job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  a_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    !clear && rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_hdr_o
  ) && $stable(
      rec_payload_o
  ) && $stable(
      rec_weights_o
  ));

  a_load_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
    !clear && load_req_valid_o && !load_req_ready_i |=> load_req_valid_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule

