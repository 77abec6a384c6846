module hd_doa
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter type apb_req_t = hd_apb_req_t,
    parameter type apb_rsp_t = hd_apb_rsp_t,
    parameter type axi_req_t = hd_axi256_req_t,
    parameter type axi_rsp_t = hd_axi256_rsp_t,
    localparam int unsigned SlotIdxW = 2,
    localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW,
    localparam int unsigned SlotAddrW = $clog2(SlotWords),
    localparam int unsigned BankAddrW = $clog2(Cfg.BankCodewords * Cfg.NumCh / Cfg.MatchElems)
) (
    input logic clk_i,
    input logic rst_ni,

    // host
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // memory
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // alive sources
    input logic [NumAliveSrc-1:0] alive_strobe_i,
    input logic [NumAliveSrc-1:0][AliveCountW-1:0] alive_count_i,

    // own alive counter
    output logic [AliveCountW-1:0] own_alive_count_o,
    output logic own_alive_strobe_o,

    // safety outputs
    output logic [FaultPairW-1:0] fault_pair_o,
    output logic irq_done_o,
    output logic irq_error_o
);

  // reset
  logic rst_n;
  logic clear;

  hd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // register buses
  hd_reg_req_t safety_reg_req;
  hd_reg_rsp_t safety_reg_rsp;
  hd_reg_req_t cal_reg_req;
  hd_reg_rsp_t cal_reg_rsp;

  // settings
  hd_stream_cfg_t [NumStreams-1:0] stream_cfg;
  logic [NumStreams-1:0] stream_resync;
  hd_stream_sts_t [NumStreams-1:0] stream_sts;
  logic [SkipW-1:0] skip_limit;
  logic [RetryLimitW-1:0] retry_limit;
  logic [WatchdogW-1:0] watchdog_bound;
  hd_alive_cfg_t [3:0] alive_cfg;
  logic [AlivePeriodW-1:0] own_alive_period;
  logic own_alive_hold;

  // read path
  logic drain;
  logic axi_idle;
  logic e2e_idle;
  logic cb_idle;
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  hd_rd_cmd_t rd_cmd;
  logic beat_valid;
  hd_rd_beat_t beat;
  logic [Cfg.AxiDataW-1:0] beat_data;
  logic land_valid;
  hd_land_t land;
  logic [Cfg.AxiDataW-1:0] land_data;
  logic verdict_valid;
  hd_verdict_t verdict;
  logic [NumRings-1:0][NumDescBuffers-1:0] desc_drop;

  // staging slots
  logic [Cfg.NumSlots-1:0] slot_free;
  logic slot_claim;
  logic [SlotIdxW-1:0] slot_claim_idx;
  logic [Cfg.NumSlots-1:0] slot_done;
  hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind;
  logic slot_rd_en;
  logic [SlotIdxW-1:0] slot_rd_idx;
  logic [SlotAddrW-1:0] slot_rd_addr;
  logic [Cfg.AxiDataW-1:0] slot_rd_data;
  logic slot_release;
  logic [SlotIdxW-1:0] slot_release_idx;

  // job path
  logic job_valid;
  logic job_ready;
  hd_job_t job;
  logic cal_release;
  logic cal_release_set;
  logic credit_return;

  logic vec_valid;
  logic vec_ready;
  hd_job_t vec_job;
  hd_cplx16_t [Cfg.NumCh-1:0] vec;
  logic vec_first;
  logic vec_last;

  logic row_valid;
  logic row_ready;
  hd_job_t row_job;
  hd_cplx_qr_t [Cfg.NumBasis-1:0] row;
  logic row_first;
  logic row_last;

  logic qh_valid;
  logic qh_ready;
  hd_job_t qh_job;
  hd_cplx_qh_t [Cfg.NumCh-1:0] qh_row;
  logic [QrW-1:0] qh_rdiag;
  logic qh_row_valid;
  logic qh_first;
  logic qh_last;

  logic score_valid;
  logic score_ready;
  hd_job_t score_job;
  logic [ScoreW-1:0] score;
  logic score_first;
  logic score_last;

  logic peak_valid;
  logic peak_ready;
  hd_job_t peak_job;
  hd_peak_t [Cfg.NumAngles-1:0] peak_peaks;
  logic [AngleCountW-1:0] peak_count;

  logic result_valid;
  logic result_ready;
  hd_job_t result_job;
  hd_peak_t [Cfg.NumAngles-1:0] result_peaks;
  logic [AngleCountW-1:0] result_count;
  hd_weights_t result_weights;

  // MVDR weights
  logic mvdr_full;
  logic mvdr_rd_en;
  logic [MvdrAddrW-1:0] mvdr_rd_addr;
  hd_cplx_qr_t mvdr_rd_data;
  logic mvdr_release;
  logic fac_valid;
  logic fac_ready;
  hd_fac_t fac;
  logic fetch_valid;
  logic fetch_ready;
  hd_fetch_req_t fetch_req;
  logic fetch_word_valid;
  hd_cplx16_t [Cfg.MatchElems-1:0] fetch_word;
  logic fetch_word_uncorr;
  logic fetch_word_last;
  logic wuse_dec;
  logic [BankW-1:0] wuse_dec_bank;

  // codebook
  hd_bank_state_e [Cfg.NumBanks-1:0] bank_state;
  logic bank_use;
  logic [BankW-1:0] bank_use_idx;
  logic use_dec;
  logic [BankW-1:0] use_dec_bank;
  logic load_req_valid;
  logic [BankW-1:0] load_req_bank;
  logic load_req_ready;
  logic cb_rd_en;
  logic [BankW-1:0] cb_rd_bank;
  logic [BankAddrW-1:0] cb_rd_addr;
  logic [Cfg.AxiDataW-1:0] cb_rd_data;
  logic cb_rd_uncorr;

  // records
  logic rec_valid;
  logic rec_ready;
  hd_wr_cmd_t rec_cmd;
  hd_obj_hdr_t rec_hdr;
  hd_rec_payload_t rec_payload;
  hd_weights_t rec_weights;
  logic wr_valid;
  logic wr_ready;
  hd_wr_cmd_t wr_cmd;
  logic [RecordBytes*8-1:0] wr_data;
  logic wr_ext_valid;
  logic [Cfg.AxiDataW-1:0] wr_ext_data;
  logic wr_ext_last;
  logic wr_done_valid;
  hd_wr_done_t wr_done;

  // safety
  logic safe_state;
  logic safe_enter;
  logic [BusTimeoutW-1:0] bus_timeout;
  logic [NumRings-1:0] poison_rings;
  logic [NumRings-1:0] done_event;
  hd_e2e_fault_t e2e_fault;
  hd_axi_fault_t axi_fault;
  hd_jobs_fault_t jobs_fault;
  hd_cb_fault_t cb_fault;
  hd_alive_fault_t [3:0] alive_fault;
  hd_stage_mon_t [NumStages-1:0] stage_mon;

  // self-test job
  logic st_pending;
  logic st_busy;
  hd_desc_t st_desc;
  logic st_weights;
  logic st_admit;

  hd_jobs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_jobs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .safety_reg_req_o (safety_reg_req),
      .safety_reg_rsp_i (safety_reg_rsp),
      .cal_reg_req_o    (cal_reg_req),
      .cal_reg_rsp_i    (cal_reg_rsp),
      .clear_o          (clear),
      .drain_o          (drain),
      .axi_idle_i       (axi_idle),
      .e2e_idle_i       (e2e_idle),
      .cb_idle_i        (cb_idle),
      .stream_cfg_o     (stream_cfg),
      .stream_resync_o  (stream_resync),
      .skip_limit_o     (skip_limit),
      .stream_sts_i     (stream_sts),
      .retry_limit_o    (retry_limit),
      .watchdog_bound_o (watchdog_bound),
      .rd_cmd_valid_o   (rd_cmd_valid),
      .rd_cmd_ready_i   (rd_cmd_ready),
      .rd_cmd_o         (rd_cmd),
      .land_valid_i     (land_valid),
      .land_i           (land),
      .land_data_i      (land_data),
      .verdict_valid_i  (verdict_valid),
      .verdict_i        (verdict),
      .desc_drop_o      (desc_drop),
      .slot_free_i      (slot_free),
      .slot_claim_o     (slot_claim),
      .slot_claim_idx_o (slot_claim_idx),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .cal_release_i    (cal_release),
      .cal_release_set_i(cal_release_set),
      .credit_return_i  (credit_return),
      .bank_state_i     (bank_state),
      .bank_use_o       (bank_use),
      .bank_use_idx_o   (bank_use_idx),
      .load_req_valid_o (load_req_valid),
      .load_req_bank_o  (load_req_bank),
      .load_req_ready_i (load_req_ready),
      .result_valid_i   (result_valid),
      .result_ready_o   (result_ready),
      .result_job_i     (result_job),
      .result_peaks_i   (result_peaks),
      .result_count_i   (result_count),
      .result_weights_i (result_weights),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready),
      .rec_cmd_o        (rec_cmd),
      .rec_hdr_o        (rec_hdr),
      .rec_payload_o    (rec_payload),
      .rec_weights_o    (rec_weights),
      .wr_done_valid_i  (wr_done_valid),
      .wr_done_i        (wr_done),
      .st_pending_i     (st_pending),
      .st_busy_i        (st_busy),
      .st_desc_i        (st_desc),
      .st_weights_i     (st_weights),
      .st_admit_o       (st_admit),
      .safe_state_i     (safe_state),
      .poison_rings_i   (poison_rings),
      .fault_o          (jobs_fault),
      .done_event_o     (done_event),
      .stage_mon_o      (stage_mon[StageJobs])
  );

  hd_axi #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .axi_req_o      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .rd_cmd_valid_i (rd_cmd_valid),
      .rd_cmd_ready_o (rd_cmd_ready),
      .rd_cmd_i       (rd_cmd),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .beat_data_o    (beat_data),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_cmd_i       (wr_cmd),
      .wr_data_i      (wr_data),
      .wr_ext_valid_i (wr_ext_valid),
      .wr_ext_data_i  (wr_ext_data),
      .wr_ext_last_i  (wr_ext_last),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .retry_limit_i  (retry_limit),
      .drain_i        (drain),
      .safe_state_i   (safe_state),
      .safe_enter_i   (safe_enter),
      .bus_timeout_i  (bus_timeout),
      .idle_o         (axi_idle),
      .fault_o        (axi_fault),
      .stage_mon_o    (stage_mon[StageAxi])
  );

  hd_e2e #(
      .Cfg(Cfg)
  ) u_e2e (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .beat_valid_i      (beat_valid),
      .beat_i            (beat),
      .beat_data_i       (beat_data),
      .desc_drop_i       (desc_drop),
      .stream_cfg_i      (stream_cfg),
      .stream_resync_i   (stream_resync),
      .skip_limit_i      (skip_limit),
      .stream_sts_o      (stream_sts),
      .land_valid_o      (land_valid),
      .land_o            (land),
      .land_data_o       (land_data),
      .verdict_valid_o   (verdict_valid),
      .verdict_o         (verdict),
      .slot_free_o       (slot_free),
      .slot_claim_i      (slot_claim),
      .slot_claim_idx_i  (slot_claim_idx),
      .slot_done_o       (slot_done),
      .slot_kind_o       (slot_kind),
      .slot_rd_en_i      (slot_rd_en),
      .slot_rd_idx_i     (slot_rd_idx),
      .slot_rd_addr_i    (slot_rd_addr),
      .slot_rd_data_o    (slot_rd_data),
      .slot_release_i    (slot_release),
      .slot_release_idx_i(slot_release_idx),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .rec_cmd_i         (rec_cmd),
      .rec_hdr_i         (rec_hdr),
      .rec_payload_i     (rec_payload),
      .rec_weights_i     (rec_weights),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_cmd_o          (wr_cmd),
      .wr_data_o         (wr_data),
      .wr_ext_valid_o    (wr_ext_valid),
      .wr_ext_data_o     (wr_ext_data),
      .wr_ext_last_o     (wr_ext_last),
      .fault_o           (e2e_fault),
      .idle_o            (e2e_idle)
  );

  hd_cond #(
      .Cfg(Cfg)
  ) u_cond (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .reg_req_i         (cal_reg_req),
      .reg_rsp_o         (cal_reg_rsp),
      .job_valid_i       (job_valid),
      .job_ready_o       (job_ready),
      .job_i             (job),
      .slot_done_i       (slot_done),
      .slot_kind_i       (slot_kind),
      .slot_rd_en_o      (slot_rd_en),
      .slot_rd_idx_o     (slot_rd_idx),
      .slot_rd_addr_o    (slot_rd_addr),
      .slot_rd_data_i    (slot_rd_data),
      .slot_release_o    (slot_release),
      .slot_release_idx_o(slot_release_idx),
      .cal_release_o     (cal_release),
      .cal_release_set_o (cal_release_set),
      .vec_valid_o       (vec_valid),
      .vec_ready_i       (vec_ready),
      .vec_job_o         (vec_job),
      .vec_o             (vec),
      .vec_first_o       (vec_first),
      .vec_last_o        (vec_last),
      .stage_mon_o       (stage_mon[StageCond])
  );

  hd_cov #(
      .Cfg(Cfg)
  ) u_cov (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .vec_valid_i   (vec_valid),
      .vec_ready_o   (vec_ready),
      .vec_job_i     (vec_job),
      .vec_i         (vec),
      .vec_first_i   (vec_first),
      .vec_last_i    (vec_last),
      .row_valid_o   (row_valid),
      .row_ready_i   (row_ready),
      .row_job_o     (row_job),
      .row_o         (row),
      .row_first_o   (row_first),
      .row_last_o    (row_last),
      .mvdr_full_o   (mvdr_full),
      .mvdr_rd_en_i  (mvdr_rd_en),
      .mvdr_rd_addr_i(mvdr_rd_addr),
      .mvdr_rd_data_o(mvdr_rd_data),
      .mvdr_release_i(mvdr_release),
      .stage_mon_o   (stage_mon[StageCov])
  );

  hd_qr #(
      .Cfg(Cfg)
  ) u_qr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .row_valid_i   (row_valid),
      .row_ready_o   (row_ready),
      .row_job_i     (row_job),
      .row_i         (row),
      .row_first_i   (row_first),
      .row_last_i    (row_last),
      .qh_valid_o    (qh_valid),
      .qh_ready_i    (qh_ready),
      .qh_job_o      (qh_job),
      .qh_row_o      (qh_row),
      .qh_rdiag_o    (qh_rdiag),
      .qh_row_valid_o(qh_row_valid),
      .qh_first_o    (qh_first),
      .qh_last_o     (qh_last),
      .mvdr_full_i   (mvdr_full),
      .mvdr_rd_en_o  (mvdr_rd_en),
      .mvdr_rd_addr_o(mvdr_rd_addr),
      .mvdr_rd_data_i(mvdr_rd_data),
      .mvdr_release_o(mvdr_release),
      .fac_valid_o   (fac_valid),
      .fac_ready_i   (fac_ready),
      .fac_o         (fac),
      .stage_mon_o   (stage_mon[StageQr])
  );

  hd_cb #(
      .Cfg(Cfg)
  ) u_cb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .drain_i         (drain),
      .load_req_valid_i(load_req_valid),
      .load_req_bank_i (load_req_bank),
      .load_req_ready_o(load_req_ready),
      .land_valid_i    (land_valid),
      .land_i          (land),
      .land_data_i     (land_data),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .bank_state_o    (bank_state),
      .use_inc_i       (bank_use),
      .use_inc_bank_i  (bank_use_idx),
      .use_dec_i       (use_dec),
      .use_dec_bank_i  (use_dec_bank),
      .wuse_dec_i      (wuse_dec),
      .wuse_dec_bank_i (wuse_dec_bank),
      .rd_en_i         (cb_rd_en),
      .rd_bank_i       (cb_rd_bank),
      .rd_addr_i       (cb_rd_addr),
      .rd_data_o       (cb_rd_data),
      .rd_uncorr_o     (cb_rd_uncorr),
      .idle_o          (cb_idle),
      .fault_o         (cb_fault)
  );

  hd_match #(
      .Cfg(Cfg)
  ) u_match (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .clear_i            (clear),
      .qh_valid_i         (qh_valid),
      .qh_ready_o         (qh_ready),
      .qh_job_i           (qh_job),
      .qh_row_i           (qh_row),
      .qh_rdiag_i         (qh_rdiag),
      .qh_row_valid_i     (qh_row_valid),
      .qh_first_i         (qh_first),
      .qh_last_i          (qh_last),
      .cb_rd_en_o         (cb_rd_en),
      .cb_rd_bank_o       (cb_rd_bank),
      .cb_rd_addr_o       (cb_rd_addr),
      .cb_rd_data_i       (cb_rd_data),
      .cb_rd_uncorr_i     (cb_rd_uncorr),
      .fetch_valid_i      (fetch_valid),
      .fetch_ready_o      (fetch_ready),
      .fetch_i            (fetch_req),
      .fetch_word_valid_o (fetch_word_valid),
      .fetch_word_o       (fetch_word),
      .fetch_word_uncorr_o(fetch_word_uncorr),
      .fetch_word_last_o  (fetch_word_last),
      .score_valid_o      (score_valid),
      .score_ready_i      (score_ready),
      .score_job_o        (score_job),
      .score_o            (score),
      .score_first_o      (score_first),
      .score_last_o       (score_last),
      .credit_return_o    (credit_return),
      .use_dec_o          (use_dec),
      .use_dec_bank_o     (use_dec_bank),
      .stage_mon_o        (stage_mon[StageMatch])
  );

  hd_peak #(
      .Cfg(Cfg)
  ) u_peak (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .clear_i       (clear),
      .score_valid_i (score_valid),
      .score_ready_o (score_ready),
      .score_job_i   (score_job),
      .score_i       (score),
      .score_first_i (score_first),
      .score_last_i  (score_last),
      .result_valid_o(peak_valid),
      .result_ready_i(peak_ready),
      .result_job_o  (peak_job),
      .result_peaks_o(peak_peaks),
      .result_count_o(peak_count),
      .stage_mon_o   (stage_mon[StagePeak])
  );

  hd_safety #(
      .Cfg(Cfg)
  ) u_safety (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .reg_req_i         (safety_reg_req),
      .reg_rsp_o         (safety_reg_rsp),
      .e2e_fault_i       (e2e_fault),
      .axi_fault_i       (axi_fault),
      .jobs_fault_i      (jobs_fault),
      .cb_fault_i        (cb_fault),
      .alive_fault_i     (alive_fault),
      .stage_mon_i       (stage_mon),
      .watchdog_bound_i  (watchdog_bound),
      .done_event_i      (done_event),
      .st_pending_o      (st_pending),
      .st_busy_o         (st_busy),
      .st_desc_o         (st_desc),
      .st_weights_o      (st_weights),
      .st_admit_i        (st_admit),
      .score_valid_i     (score_valid),
      .score_ready_i     (score_ready),
      .score_self_test_i (score_job.self_test),
      .score_i           (score),
      .result_valid_i    (result_valid),
      .result_ready_i    (result_ready),
      .result_job_i      (result_job),
      .result_peaks_i    (result_peaks),
      .result_count_i    (result_count),
      .result_weights_i  (result_weights),
      .alive_cfg_o       (alive_cfg),
      .own_alive_period_o(own_alive_period),
      .own_alive_hold_o  (own_alive_hold),
      .bus_timeout_o     (bus_timeout),
      .fault_pair_o      (fault_pair_o),
      .irq_done_o        (irq_done_o),
      .irq_error_o       (irq_error_o),
      .safe_state_o      (safe_state),
      .safe_enter_o      (safe_enter),
      .poison_rings_o    (poison_rings)
  );

  hd_mvdr #(
      .Cfg(Cfg)
  ) u_mvdr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .clear_i            (clear),
      .fac_valid_i        (fac_valid),
      .fac_ready_o        (fac_ready),
      .fac_i              (fac),
      .result_valid_i     (peak_valid),
      .result_ready_o     (peak_ready),
      .result_job_i       (peak_job),
      .result_peaks_i     (peak_peaks),
      .result_count_i     (peak_count),
      .fetch_valid_o      (fetch_valid),
      .fetch_ready_i      (fetch_ready),
      .fetch_o            (fetch_req),
      .fetch_word_valid_i (fetch_word_valid),
      .fetch_word_i       (fetch_word),
      .fetch_word_uncorr_i(fetch_word_uncorr),
      .fetch_word_last_i  (fetch_word_last),
      .wres_valid_o       (result_valid),
      .wres_ready_i       (result_ready),
      .wres_job_o         (result_job),
      .wres_peaks_o       (result_peaks),
      .wres_count_o       (result_count),
      .wres_weights_o     (result_weights),
      .wuse_dec_o         (wuse_dec),
      .wuse_dec_bank_o    (wuse_dec_bank),
      .stage_mon_o        (stage_mon[StageMvdr])
  );

  hd_alive u_alive (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .alive_strobe_i(alive_strobe_i),
      .alive_count_i (alive_count_i),
      .cfg_i         (alive_cfg),
      .own_period_i  (own_alive_period),
      .own_hold_i    (own_alive_hold),
      .own_count_o   (own_alive_count_o),
      .own_strobe_o  (own_alive_strobe_o),
      .fault_o       (alive_fault)
  );

endmodule
