module hd_fv_jobs
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgSmall,
    parameter bit Fair = 1'b0,
    parameter int unsigned Patience = 2,
    parameter int unsigned Bound = 10,
    parameter bit SmallRings = 1'b0,
    parameter int unsigned RingSize = 1,
    parameter logic [3:0] Rings = 4'b1111,
    parameter bit WrapWitness = 1'b0,
    parameter int unsigned WrapRing = 0,
    localparam int unsigned SlotIdxW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input hd_stream_sts_t [NumStreams-1:0] stream_sts_i,
    input logic axi_idle_i,
    input logic e2e_idle_i,
    input hd_reg_rsp_t safety_reg_rsp_i,
    input hd_reg_rsp_t cal_reg_rsp_i,
    input logic rd_cmd_ready_i,
    input logic land_valid_i,
    input hd_land_t land_i,
    input logic [Cfg.AxiDataW-1:0] land_data_i,
    input logic verdict_valid_i,
    input hd_verdict_t verdict_i,
    input logic [Cfg.NumSlots-1:0] slot_free_i,
    input logic job_ready_i,
    input logic cal_release_i,
    input logic cal_release_set_i,
    input logic credit_return_i,
    input hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_i,
    input logic result_valid_i,
    input hd_peak_t [Cfg.NumAngles-1:0] result_peaks_i,
    input logic [2:0] result_count_i,
    input logic rec_ready_i,
    input logic wr_done_valid_i,
    input logic wr_done_ok_i,
    input logic safe_state_i,
    input logic [NumRings-1:0] poison_rings_i
);

  localparam int unsigned TokenDepth = 4;
  localparam int unsigned WriteDepth = 4;
  localparam int unsigned DescDepth = 2;

  logic rd_cmd_valid;
  hd_rd_cmd_t rd_cmd;
  logic job_valid;
  hd_job_t job;
  logic result_ready;
  hd_job_t result_job;
  logic rec_valid;
  hd_wr_cmd_t rec_cmd;
  hd_rec_payload_t rec_payload;
  hd_wr_done_t wr_done;

  hd_jobs #(
      .Cfg(Cfg)
  ) u_jobs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .apb_rsp_o        (),
      .safety_reg_req_o (),
      .safety_reg_rsp_i (safety_reg_rsp_i),
      .cal_reg_req_o    (),
      .cal_reg_rsp_i    (cal_reg_rsp_i),
      .clear_o          (),
      .drain_o          (),
      .axi_idle_i       (axi_idle_i),
      .e2e_idle_i       (e2e_idle_i),
      .stream_cfg_o     (),
      .stream_resync_o  (),
      .skip_limit_o     (),
      .stream_sts_i     (stream_sts_i),
      .retry_limit_o    (),
      .watchdog_bound_o (),
      .rd_cmd_valid_o   (rd_cmd_valid),
      .rd_cmd_ready_i   (rd_cmd_ready_i),
      .rd_cmd_o         (rd_cmd),
      .land_valid_i     (land_valid_i),
      .land_i           (land_i),
      .land_data_i      (land_data_i),
      .verdict_valid_i  (verdict_valid_i),
      .verdict_i        (verdict_i),
      .desc_drop_o      (),
      .slot_free_i      (slot_free_i),
      .slot_claim_o     (),
      .slot_claim_idx_o (),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready_i),
      .job_o            (job),
      .cal_release_i    (cal_release_i),
      .cal_release_set_i(cal_release_set_i),
      .credit_return_i  (credit_return_i),
      .bank_state_i     (bank_state_i),
      .bank_use_o       (),
      .bank_use_idx_o   (),
      .load_req_valid_o (),
      .load_req_bank_o  (),
      .result_valid_i   (result_valid_i),
      .result_ready_o   (result_ready),
      .result_job_i     (result_job),
      .result_peaks_i   (result_peaks_i),
      .result_count_i   (result_count_i),
      .rec_valid_o      (rec_valid),
      .rec_ready_i      (rec_ready_i),
      .rec_cmd_o        (rec_cmd),
      .rec_hdr_o        (),
      .rec_payload_o    (rec_payload),
      .wr_done_valid_i  (wr_done_valid_i),
      .wr_done_i        (wr_done),
      .safe_state_i     (safe_state_i),
      .poison_rings_i   (poison_rings_i),
      .fault_o          (),
      .done_event_o     (),
      .stage_mon_o      (),
      .st_admit_o       (),
      // inputs held idle, where inputs added to hd_jobs are tied off as well
      .apb_req_i        ('0),
      .cb_idle_i        (1'b1),
      .load_req_ready_i (1'b0),
      .st_pending_i     (1'b0),
      .st_busy_i        (1'b0),
      .st_desc_i        ('0)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // descriptor reads in flight, per ring
  logic [NumRings-1:0][DescDepth-1:0] desc_land_q;
  logic [NumRings-1:0][1:0] desc_count_q;
  logic [1:0] desc_ring;
  logic desc_issue;

  logic [NumRings-1:0] desc_push;
  logic [NumRings-1:0] desc_pop;

  assign desc_ring  = rd_cmd.tag.stream[1:0];
  assign desc_issue = rd_cmd_valid && rd_cmd_ready_i && (rd_cmd.tag.stream < StreamSnap0);

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      desc_push[r] = desc_issue && (desc_ring == 2'(r));
      desc_pop[r]  = verdict_valid_i && (verdict_i.stream == StreamW'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_land_q  <= '0;
      desc_count_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        if (desc_pop[r]) desc_land_q[r][0] <= desc_land_q[r][1];
        if (desc_push[r]) desc_land_q[r][desc_count_q[r]-2'(desc_pop[r])] <= rd_cmd.tag.land[0];
        desc_count_q[r] <= desc_count_q[r] + 2'(desc_push[r]) - 2'(desc_pop[r]);
      end
    end
  end

  // tokens between job_o and the result port, in order
  hd_job_t [TokenDepth-1:0] token_q;
  logic [2:0] token_count_q;
  logic token_push;
  logic token_pop;
  logic [4:0] credit_count_q;
  logic [1:0][4:0] cal_count_q;

  assign token_push = job_valid && job_ready_i;
  assign token_pop  = result_valid_i && result_ready;
  assign result_job = token_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_q        <= '0;
      token_count_q  <= '0;
      credit_count_q <= '0;
      cal_count_q    <= '0;
    end else begin
      if (token_pop) begin
        for (int t = 0; t < TokenDepth - 1; t++) token_q[t] <= token_q[t+1];
      end
      if (token_push) token_q[token_count_q-3'(token_pop)] <= job;
      token_count_q  <= token_count_q + 3'(token_push) - 3'(token_pop);
      credit_count_q <= credit_count_q + 5'(token_push) - 5'(credit_return_i);
      for (int c = 0; c < 2; c++) begin
        cal_count_q[c] <= cal_count_q[c] +
            5'(token_push && job.cal_held && (job.cal_set == 1'(c))) -
            5'(cal_release_i && (cal_release_set_i == 1'(c)));
      end
    end
  end

  // record writes in flight, completed in issue order
  hd_wr_cmd_t [WriteDepth-1:0] write_q;
  logic [2:0] write_count_q;
  logic write_push;
  logic write_pop;

  assign write_push = rec_valid && rec_ready_i;
  assign write_pop = wr_done_valid_i;
  assign wr_done = '{ring: write_q[0].ring, tag: write_q[0].tag, ok: wr_done_ok_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q       <= '0;
      write_count_q <= '0;
    end else begin
      if (write_pop) begin
        for (int w = 0; w < WriteDepth - 1; w++) write_q[w] <= write_q[w+1];
      end
      if (write_push) write_q[write_count_q-3'(write_pop)] <= rec_cmd;
      write_count_q <= write_count_q + 3'(write_push) - 3'(write_pop);
    end
  end

  // fairness counters, each obligation is met after at most Patience cycles
  logic [3:0] wait_job_q;
  logic [3:0] wait_result_q;
  logic [3:0] wait_credit_q;
  logic [3:0] wait_cal_q;
  logic [3:0] wait_rec_q;
  logic [3:0] wait_done_q;
  logic result_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_job_q    <= '0;
      wait_result_q <= '0;
      wait_credit_q <= '0;
      wait_cal_q    <= '0;
      wait_rec_q    <= '0;
      wait_done_q   <= '0;
      result_hold_q <= 1'b0;
    end else begin
      wait_job_q    <= (job_valid && !job_ready_i) ? wait_job_q + 4'd1 : '0;
      wait_result_q <= ((token_count_q != '0) && !token_pop) ? wait_result_q + 4'd1 : '0;
      wait_credit_q <= ((credit_count_q != '0) && !credit_return_i) ? wait_credit_q + 4'd1 : '0;
      wait_cal_q    <= ((cal_count_q != '0) && !cal_release_i) ? wait_cal_q + 4'd1 : '0;
      wait_rec_q    <= (rec_valid && !rec_ready_i) ? wait_rec_q + 4'd1 : '0;
      wait_done_q   <= ((write_count_q != '0) && !write_pop) ? wait_done_q + 4'd1 : '0;
      result_hold_q <= result_valid_i && !result_ready;
    end
  end

  // settings normally written through the host port
  logic [NumRings-1:0] ring_stopped;

  // settings that the host leaves alone while rings run
  typedef struct packed {
    logic enable;
    logic [3:0] credit_limit;
    logic [15:0] fetch_delay;
    logic [NumRings-1:0] ring_enable;
    logic [NumRings-1:0][2:0] ring_prio;
    logic [NumRings-1:0][3:0] ring_size;
  } settings_t;

  settings_t settings;
  settings_t settings_q;

  assign settings = '{
          enable: u_jobs.enable,
          credit_limit: u_jobs.credit_limit,
          fetch_delay: u_jobs.fetch_delay,
          ring_enable: u_jobs.ring_enable,
          ring_prio: u_jobs.ring_prio,
          ring_size: u_jobs.ring_size
      };

  always_ff @(posedge clk_i) settings_q <= settings;

  assign ring_stopped = u_jobs.ring_stopped;

  always_comb begin
    if (init_q)
      assume (!rst_ni);
      else assume (rst_ni);

    // no engine reset, no codebook load and no position writes
    assume (!u_jobs.clear && !u_jobs.drain && !u_jobs.cb_start);
    assume ((u_jobs.cons_wr == '0) && (u_jobs.counter_wr == '0));

    // small rings with fixed settings, so that rings wrap within the depth
    if (SmallRings) begin
      for (int r = 0; r < NumRings; r++) assume (u_jobs.ring_size[r] == 4'(RingSize));
      if (!init_q) assume (settings == settings_q);
      assume ((u_jobs.ring_enable & ~Rings) == '0);
    end

    // descriptor reads return in order per ring
    if (land_valid_i) begin
      assume (land_i.stream < StreamSnap0);
      assume (desc_count_q[land_i.stream[1:0]] != '0);
      assume (land_i.land[0] == desc_land_q[land_i.stream[1:0]][0]);
    end
    if (verdict_valid_i) begin
      assume (verdict_i.stream < StreamSnap0);
      assume (desc_count_q[verdict_i.stream[1:0]] != '0);
      assume (verdict_i.land == {1'b0, desc_land_q[verdict_i.stream[1:0]][0]});
    end
    if (desc_issue) assume (desc_count_q[desc_ring] < 2'(DescDepth));

    // pipeline stand-in
    if (token_count_q == 3'(TokenDepth)) assume (!job_ready_i);
    if (credit_return_i) assume (credit_count_q != '0);
    if (cal_release_i) assume (cal_count_q[cal_release_set_i] != '0);
    if (result_valid_i) assume (token_count_q != '0);
    if (result_hold_q) assume (result_valid_i);
    if (write_count_q == 3'(WriteDepth)) assume (!rec_ready_i);
    if (wr_done_valid_i) assume (write_count_q != '0);

    if (Fair) begin
      assume (!safe_state_i && (ring_stopped == '0) && wr_done_ok_i);
      if (wait_job_q >= 4'(Patience)) assume (!job_valid || job_ready_i);
      if (wait_result_q >= 4'(Patience)) assume ((token_count_q == '0) || result_valid_i);
      if (wait_credit_q >= 4'(Patience)) assume ((credit_count_q == '0) || credit_return_i);
      if (wait_cal_q >= 4'(Patience)) assume ((cal_count_q == '0) || cal_release_i);
      if (wait_rec_q >= 4'(Patience)) assume (!rec_valid || rec_ready_i);
      if (wait_done_q >= 4'(Patience)) assume ((write_count_q == '0) || wr_done_valid_i);
    end
  end

  // record that starts the third pass over a ring
  localparam logic [15:0] WrapIndex = 16'(2 << RingSize);

  logic wrap_record;

  assign wrap_record = rec_valid && rec_ready_i && (rec_cmd.ring == 2'(WrapRing)) &&
      (rec_payload.ring_index == WrapIndex);

  // The witness task expects this assertion to fail. Its trace is the
  // shortest in which one ring writes the first record of its third pass.
  always_comb begin
    if (WrapWitness && !init_q && rst_ni) begin
      wrap_witness : assert (!wrap_record);
    end
  end

  hd_fv_jobs_check #(
      .Bound((Fair && !WrapWitness) ? Bound : 0)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear         (u_jobs.clear),
      .admit         (u_jobs.admit),
      .head_idx      (u_jobs.head_idx),
      .cons_wr       (u_jobs.cons_wr),
      .position_wdata(u_jobs.position_wdata),
      .rec_valid_o   (rec_valid),
      .rec_ready_i   (rec_ready_i),
      .rec_ring      (rec_cmd.ring),
      .rec_index     (rec_payload.ring_index)
  );

endmodule
