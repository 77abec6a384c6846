bind hd_cond hd_fv_cond_check #(
    .Cfg(Cfg)
) u_fv_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .slot_done_i  (slot_done_i),
    .slot_kind_i  (slot_kind_i),
    .slot_rd_en_o (slot_rd_en_o),
    .slot_rd_idx_o(slot_rd_idx_o)
);

bind hd_cb hd_fv_cb_check #(
    .Cfg(Cfg)
) u_fv_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .verdict_valid_i(verdict_valid_i),
    .verdict_i      (verdict_i),
    .bank_state_o   (bank_state_o)
);

bind hd_e2e hd_fv_e2e_check #(
    .Cfg(Cfg)
) u_fv_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .beat_valid_i   (beat_valid_i),
    .beat_i         (beat_i),
    .beat_data_i    (beat_data_i),
    .desc_drop_i    (desc_drop_i),
    .stream_cfg_i   (stream_cfg_i),
    .stream_resync_i(stream_resync_i),
    .skip_limit_i   (skip_limit_i),
    .verdict_valid_i(verdict_valid_o),
    .verdict_i      (verdict_o),
    .slot_done_i    (slot_done_o),
    .slot_kind_i    (slot_kind_o),
    // verilator lint_off PINCONNECTEMPTY
    // these outputs only steer the proof environment
    .open_o         (),
    .beat_index_o   (),
    .open_tag_o     (),
    .pending_o      ()
    // verilator lint_on PINCONNECTEMPTY
);

bind hd_jobs hd_fv_jobs_check u_fv_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear         (clear),
    .admit         (admit),
    .head_idx      (head_idx),
    .cons_wr       (cons_wr),
    .position_wdata(position_wdata),
    .rec_valid_o   (rec_valid_o),
    .rec_ready_i   (rec_ready_i),
    .rec_ring      (rec_cmd_o.ring),
    .rec_index     (rec_payload_o.ring_index)
);
