module hd_fv_mvdr
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    // Tokens and factors are numbered modulo 4 rather than 16, because the proof does not
    // finish in time with 16 tags. The unit only carries the tags and holds two factors at
    // most, so four tags already show a pairing that is off by one to three factors.
    localparam int unsigned TagW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic fac_valid_i,
    input hd_fac_t fac_i,
    input logic result_valid_i,
    input logic result_weights_i,
    input logic [WeightSeqW-1:0] result_wseq_i,
    input logic result_poisoned_i,
    input logic result_bank_held_i,
    input logic [BankW-1:0] result_bank_i,
    input logic [NumChW-1:0] result_num_ch_i,
    input logic [AngleCountW-1:0] result_count_i,
    input logic fetch_ready_i,
    input logic fetch_word_valid_i,
    input logic fetch_word_uncorr_i,
    input logic fetch_word_last_i,
    input logic wres_ready_i
);

  logic fac_ready;
  logic result_ready;
  hd_job_t result_job;
  logic fetch_valid;

  // only the fields that steer the pairing are free
  always_comb begin
    result_job = '0;
    result_job.weights = result_weights_i;
    result_job.wseq = result_wseq_i;
    result_job.fault = result_poisoned_i ? FaultSnapCrc : FaultNone;
    result_job.bank_held = result_bank_held_i;
    result_job.bank = result_bank_i;
    result_job.num_ch = result_num_ch_i;
  end

  hd_mvdr #(
      .Cfg(Cfg)
  ) u_mvdr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear_i),
      .fac_valid_i        (fac_valid_i),
      .fac_ready_o        (fac_ready),
      .fac_i              (fac_i),
      .result_valid_i     (result_valid_i),
      .result_ready_o     (result_ready),
      .result_job_i       (result_job),
      .result_peaks_i     ('0),
      .result_count_i     (result_count_i),
      .fetch_valid_o      (fetch_valid),
      .fetch_ready_i      (fetch_ready_i),
      .fetch_o            (),
      .fetch_word_valid_i (fetch_word_valid_i),
      .fetch_word_i       ('0),
      .fetch_word_uncorr_i(fetch_word_uncorr_i),
      .fetch_word_last_i  (fetch_word_last_i),
      .wres_valid_o       (),
      .wres_ready_i       (wres_ready_i),
      .wres_job_o         (),
      .wres_peaks_o       (),
      .wres_count_o       (),
      .wres_weights_o     (),
      .wuse_dec_o         (),
      .wuse_dec_bank_o    (),
      .stage_mon_o        ()
  );

  // reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // tags of the weights tokens and of the factors
  logic [TagW-1:0] token_tag_q;
  logic [TagW-1:0] factor_tag_q;
  logic factor_open_q;
  logic fetch_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_tag_q   <= '0;
      factor_tag_q  <= '0;
      factor_open_q <= 1'b0;
      fetch_open_q  <= 1'b0;
    end else if (clear_i) begin
      token_tag_q   <= '0;
      factor_tag_q  <= '0;
      factor_open_q <= 1'b0;
      fetch_open_q  <= 1'b0;
    end else begin
      if (result_valid_i && result_ready && result_weights_i) token_tag_q <= token_tag_q + 1'b1;
      if (fac_valid_i && fac_ready) begin
        factor_open_q <= !fac_i.last;
        if (fac_i.last) factor_tag_q <= factor_tag_q + 1'b1;
      end
      if (fetch_valid && fetch_ready_i) fetch_open_q <= 1'b1;
      if (fetch_word_valid_i && fetch_word_last_i) fetch_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (init_q) assume (!rst_ni);

    // One factor per weights token in token order, and an empty one alone. Neither port is
    // held stable while it waits, because the unit takes both only at the handshake.
    if (fac_valid_i) assume (fac_i.seq == WeightSeqW'(factor_tag_q));
    if (fac_valid_i && fac_i.empty) assume (fac_i.last && !factor_open_q);
    if (result_valid_i && result_weights_i) assume (result_wseq_i == WeightSeqW'(token_tag_q));
    if (result_valid_i) assume (32'(result_count_i) <= Cfg.NumAngles);

    // codeword words only after a taken request, up to its last word
    if (fetch_word_valid_i) assume (fetch_open_q);
  end

endmodule
