bind hd_mvdr hd_fv_mvdr_check u_fv_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .fac_valid_i   (fac_valid_i),
    .fac_ready_o   (fac_ready_o),
    .fac_i         (fac_i),
    .result_valid_i(result_valid_i),
    .result_ready_o(result_ready_o),
    .result_job_i  (result_job_i),
    .wres_valid_o  (wres_valid_o),
    .wres_ready_i  (wres_ready_i),
    .wres_job_o    (wres_job_o),
    .head_pop      (head_pop),
    .fac_release   (fac_release),
    .fac_empty     (fac_empty),
    .fac_seq       (fac_seq),
    .fac_rd_en     (fac_rd_en)
);
