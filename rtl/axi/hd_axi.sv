module hd_axi
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter type axi_req_t = hd_axi256_req_t,
    parameter type axi_rsp_t = hd_axi256_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // manager port
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // read commands
    input logic rd_cmd_valid_i,
    output logic rd_cmd_ready_o,
    input hd_rd_cmd_t rd_cmd_i,

    // read beats
    output logic beat_valid_o,
    output hd_rd_beat_t beat_o,
    output logic [Cfg.AxiDataW-1:0] beat_data_o,

    // record writes
    input logic wr_valid_i,
    output logic wr_ready_o,
    input hd_wr_cmd_t wr_cmd_i,
    input logic [RecordBytes*8-1:0] wr_data_i,
    input logic wr_ext_valid_i,
    input logic [Cfg.AxiDataW-1:0] wr_ext_data_i,
    input logic wr_ext_last_i,
    output logic wr_done_valid_o,
    output hd_wr_done_t wr_done_o,
    input logic [RetryLimitW-1:0] retry_limit_i,

    // control
    input logic drain_i,
    input logic safe_state_i,
    input logic safe_enter_i,
    input logic [BusTimeoutW-1:0] bus_timeout_i,
    output logic idle_o,
    output hd_axi_fault_t fault_o,

    // bus activity for the watchdog
    output hd_stage_mon_t stage_mon_o
);

  hd_axi_ax_t                         ar;
  logic                               ar_valid;
  logic                               r_ready;
  hd_axi_ax_t                         aw;
  logic                               aw_valid;
  logic       [     Cfg.AxiDataW-1:0] w_data;
  logic       [   Cfg.AxiDataW/8-1:0] w_strb;
  logic                               w_last;
  logic                               w_valid;
  logic                               b_ready;
  logic                               rd_idle;
  logic                               wr_idle;
  logic                               rd_stray;
  logic                               wr_stray;

  // transaction ages
  logic       [      BusTimeoutW-1:0] now_q;
  logic       [AxiMaxOutstanding-1:0] rd_age_used;
  logic       [       AxiOutIdxW-1:0] rd_age_idx;
  logic                               rd_age_start;
  logic                               rd_age_end;
  logic       [       AxiOutIdxW-1:0] rd_age_end_idx;
  logic                               rd_timeout;
  logic                               wr_age_start;
  logic       [    AxiWriteSlotW-1:0] wr_age_start_idx;
  logic                               wr_age_end;
  logic       [    AxiWriteSlotW-1:0] wr_age_end_idx;
  logic                               wr_timeout;

  hd_axi_rd #(
      .Cfg(Cfg)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .cmd_valid_i  (rd_cmd_valid_i),
      .cmd_ready_o  (rd_cmd_ready_o),
      .cmd_i        (rd_cmd_i),
      .ar_o         (ar),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (axi_rsp_i.ar_ready),
      .r_valid_i    (axi_rsp_i.r_valid),
      .r_ready_o    (r_ready),
      .r_id_i       (axi_rsp_i.r_id),
      .r_data_i     (axi_rsp_i.r_data),
      .r_resp_i     (axi_rsp_i.r_resp),
      .r_last_i     (axi_rsp_i.r_last),
      .beat_valid_o (beat_valid_o),
      .beat_o       (beat_o),
      .beat_data_o  (beat_data_o),
      .age_idx_i    (rd_age_idx),
      .age_start_o  (rd_age_start),
      .age_end_o    (rd_age_end),
      .age_end_idx_o(rd_age_end_idx),
      .drain_i      (drain_i),
      .safe_state_i (safe_state_i),
      .safe_enter_i (safe_enter_i),
      .idle_o       (rd_idle),
      .rd_err_o     (fault_o.rd_err),
      .stray_o      (rd_stray)
  );

  hd_axi_wr #(
      .Cfg(Cfg)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .rec_valid_i    (wr_valid_i),
      .rec_ready_o    (wr_ready_o),
      .rec_cmd_i      (wr_cmd_i),
      .rec_data_i     (wr_data_i),
      .rec_ext_valid_i(wr_ext_valid_i),
      .rec_ext_data_i (wr_ext_data_i),
      .rec_ext_last_i (wr_ext_last_i),
      .done_valid_o   (wr_done_valid_o),
      .done_o         (wr_done_o),
      .retry_limit_i  (retry_limit_i),
      .aw_o           (aw),
      .aw_valid_o     (aw_valid),
      .aw_ready_i     (axi_rsp_i.aw_ready),
      .w_data_o       (w_data),
      .w_strb_o       (w_strb),
      .w_last_o       (w_last),
      .w_valid_o      (w_valid),
      .w_ready_i      (axi_rsp_i.w_ready),
      .b_valid_i      (axi_rsp_i.b_valid),
      .b_ready_o      (b_ready),
      .b_id_i         (axi_rsp_i.b_id),
      .b_resp_i       (axi_rsp_i.b_resp),
      .age_start_o    (wr_age_start),
      .age_start_idx_o(wr_age_start_idx),
      .age_end_o      (wr_age_end),
      .age_end_idx_o  (wr_age_end_idx),
      .drain_i        (drain_i),
      .safe_state_i   (safe_state_i),
      .safe_enter_i   (safe_enter_i),
      .idle_o         (wr_idle),
      .wr_err_o       (fault_o.wr_err),
      .stray_o        (wr_stray)
  );

  // manager port
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w_data   = w_data;
    axi_req_o.w_strb   = w_strb;
    axi_req_o.w_last   = w_last;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  // transaction ages against the bus timeout, from a shared free-running stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  always_comb begin
    rd_age_idx = '0;
    for (int i = AxiMaxOutstanding - 1; i >= 0; i--) begin
      if (!rd_age_used[i]) rd_age_idx = AxiOutIdxW'(i);
    end
  end

  hd_axi_age #(
      .NumEntries(AxiMaxOutstanding)
  ) u_rd_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .now_i      (now_q),
      .bound_i    (bus_timeout_i),
      .start_i    (rd_age_start),
      .start_idx_i(rd_age_idx),
      .end_i      (rd_age_end),
      .end_idx_i  (rd_age_end_idx),
      .used_o     (rd_age_used),
      .timeout_o  (rd_timeout)
  );

  // the write ages are kept by record slot, so their used flags are not needed
  // verilator lint_off PINCONNECTEMPTY
  hd_axi_age #(
      .NumEntries(AxiWriteSlots)
  ) u_wr_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .now_i      (now_q),
      .bound_i    (bus_timeout_i),
      .start_i    (wr_age_start),
      .start_idx_i(wr_age_start_idx),
      .end_i      (wr_age_end),
      .end_idx_i  (wr_age_end_idx),
      .used_o     (),
      .timeout_o  (wr_timeout)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign fault_o.stray = rd_stray || wr_stray;
  assign fault_o.timeout = rd_timeout || wr_timeout;
  assign idle_o = rd_idle && wr_idle;

  // a transaction the interconnect never answers holds the manager busy with no handshake
  assign stage_mon_o.busy = !idle_o;
  assign stage_mon_o.moved = (axi_req_o.ar_valid && axi_rsp_i.ar_ready) ||
      (axi_rsp_i.r_valid && axi_req_o.r_ready) || (axi_req_o.aw_valid && axi_rsp_i.aw_ready) ||
      (axi_req_o.w_valid && axi_rsp_i.w_ready) || (axi_rsp_i.b_valid && axi_req_o.b_ready);

`ifndef SYNTHESIS
  // write bursts whose AW was accepted and whose last W beat was not
  int w_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q <= 0;
    end else if (clear_i) begin
      w_owed_q <= 0;
    end else begin
      w_owed_q <= w_owed_q + int'(axi_req_o.aw_valid && axi_rsp_i.aw_ready) -
          int'(axi_req_o.w_valid && axi_rsp_i.w_ready && axi_req_o.w_last);
    end
  end

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid);

  a_drain_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_i && $past(
      drain_i
  ) |-> !beat_valid_o && !wr_done_valid_o);

  a_safe_no_new_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_state_i && axi_req_o.ar_valid |-> $past(
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready
  ));

  a_safe_no_new_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_state_i && axi_req_o.aw_valid |-> $past(
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready
  ));

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));

  a_w_owed_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (w_owed_q > 0) && !axi_req_o.w_valid |=> axi_req_o.w_valid);

  a_safe_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_state_i |-> axi_req_o.r_ready && axi_req_o.b_ready);
`endif

endmodule
