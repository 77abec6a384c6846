module hd_mvdr_small
  import hd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic    fac_valid_i,
    output logic    fac_ready_o,
    input  hd_fac_t fac_i,

    input  logic                                result_valid_i,
    output logic                                result_ready_o,
    input  hd_job_t                             result_job_i,
    input  hd_peak_t [HdCfgSmall.NumAngles-1:0] result_peaks_i,
    input  logic     [         AngleCountW-1:0] result_count_i,

    output logic                                      fetch_valid_o,
    input  logic                                      fetch_ready_i,
    output hd_fetch_req_t                             fetch_o,
    input  logic                                      fetch_word_valid_i,
    input  hd_cplx16_t    [HdCfgSmall.MatchElems-1:0] fetch_word_i,
    input  logic                                      fetch_word_uncorr_i,
    input  logic                                      fetch_word_last_i,

    output logic                                   wres_valid_o,
    input  logic                                   wres_ready_i,
    output hd_job_t                                wres_job_o,
    output hd_peak_t    [HdCfgSmall.NumAngles-1:0] wres_peaks_o,
    output logic        [         AngleCountW-1:0] wres_count_o,
    output hd_weights_t                            wres_weights_o,

    output logic             wuse_dec_o,
    output logic [BankW-1:0] wuse_dec_bank_o,

    output hd_stage_mon_t stage_mon_o
);

  hd_mvdr #(
      .Cfg(HdCfgSmall)
  ) u_mvdr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .fac_valid_i        (fac_valid_i),
      .fac_ready_o        (fac_ready_o),
      .fac_i              (fac_i),
      .result_valid_i     (result_valid_i),
      .result_ready_o     (result_ready_o),
      .result_job_i       (result_job_i),
      .result_peaks_i     (result_peaks_i),
      .result_count_i     (result_count_i),
      .fetch_valid_o      (fetch_valid_o),
      .fetch_ready_i      (fetch_ready_i),
      .fetch_o            (fetch_o),
      .fetch_word_valid_i (fetch_word_valid_i),
      .fetch_word_i       (fetch_word_i),
      .fetch_word_uncorr_i(fetch_word_uncorr_i),
      .fetch_word_last_i  (fetch_word_last_i),
      .wres_valid_o       (wres_valid_o),
      .wres_ready_i       (wres_ready_i),
      .wres_job_o         (wres_job_o),
      .wres_peaks_o       (wres_peaks_o),
      .wres_count_o       (wres_count_o),
      .wres_weights_o     (wres_weights_o),
      .wuse_dec_o         (wuse_dec_o),
      .wuse_dec_bank_o    (wuse_dec_bank_o),
      .stage_mon_o        (stage_mon_o)
  );

endmodule
