module hd_qr
  import hd_pkg::*;
  import hd_qr_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // basis rows
    input logic row_valid_i,
    output logic row_ready_o,
    input hd_job_t row_job_i,
    input hd_cplx_qr_t [Cfg.NumBasis-1:0] row_i,
    input logic row_first_i,
    input logic row_last_i,

    // Rows of Q^H. A unit-norm row has norm 2^(QhW - 3), and r_kk is in the scale of the basis
    // rows.
    output logic qh_valid_o,
    input logic qh_ready_i,
    output hd_job_t qh_job_o,
    output hd_cplx_qh_t [Cfg.NumCh-1:0] qh_row_o,
    output logic [QrW-1:0] qh_rdiag_o,
    output logic qh_row_valid_o,
    output logic qh_first_o,
    output logic qh_last_o,

    // MVDR matrix of hd_cov, read two cycles ahead and released after the last read
    input logic mvdr_full_i,
    output logic mvdr_rd_en_o,
    output logic [MvdrAddrW-1:0] mvdr_rd_addr_o,
    input hd_cplx_qr_t mvdr_rd_data_i,
    output logic mvdr_release_o,

    // MVDR factor, one per weights token
    output logic fac_valid_o,
    input logic fac_ready_i,
    output hd_fac_t fac_o,

    output hd_stage_mon_t stage_mon_o
);

  localparam int unsigned Procs = Cfg.QrProcs;
  localparam int unsigned ChW = $clog2(Cfg.NumCh + 1);

  hd_qr_shadow_wr_t [Procs-1:0] shadow_wr;
  hd_qr_factor_wr_t [Procs-1:0] factor_wr;
  hd_qr_elem_t link[Procs+1];
  logic [QrW-1:0] link_floor[Procs+1];
  logic [NumBanks-1:0] bank_reserved;

  // row intake
  logic accept;
  logic faulty;
  logic token_ready;
  logic feed_busy_q;
  logic frame_end;
  logic load_row;
  logic job_open_q;
  logic bank_free;
  logic next_bank_q;
  logic [KbW-1:0] in_kb;
  logic [ChW-1:0] in_ch;
  logic [ChW-1:0] row_count_q;
  logic weights_last;
  logic mvdr_idle;
  logic fac_token_ready;

  assign faulty = (row_job_i.fault != FaultNone);
  assign weights_last = row_job_i.weights && row_last_i;

  always_comb begin
    in_kb = row_job_i.num_basis;
    if (row_job_i.num_basis == '0) begin
      in_kb = KbW'(1);
    end else if (int'(row_job_i.num_basis) > int'(Cfg.NumBasis)) begin
      in_kb = KbW'(Cfg.NumBasis);
    end
    in_ch = ChW'(row_job_i.num_ch);
    if (row_job_i.num_ch == '0) begin
      in_ch = ChW'(1);
    end else if (int'(row_job_i.num_ch) > int'(Cfg.NumCh)) begin
      in_ch = ChW'(Cfg.NumCh);
    end
  end

  // element feed
  hd_cplx_qr_t [Cfg.NumBasis-1:0] feed_row_q;
  logic [KbW-1:0] feed_kb_q;
  logic [ChW-1:0] feed_ch_q;
  logic [ChW-1:0] feed_ident_q;
  logic feed_first_q;
  logic feed_last_q;
  logic feed_bank_q;
  logic [QrW-1:0] feed_floor_q;
  logic [FrameW-1:0] feed_elem_q;
  logic [FrameW-1:0] feed_frame_q;
  logic [FrameW-1:0] in_frame;
  logic [FrameW-1:0] ident_offset;
  hd_qr_elem_t feed_elem;

  assign in_frame = (FrameW'(in_kb) + FrameW'(in_ch) > FrameW'(FrameMin))
      ? FrameW'(in_kb) + FrameW'(in_ch) : FrameW'(FrameMin);
  assign frame_end = (feed_elem_q == feed_frame_q - 1'b1);

  // Only the last row of a job writes shadow rows, so it alone waits for a free shadow bank and
  // the processors never wait for the output. Ready therefore depends on row_last_i. The last
  // row of a weights job also needs a place for its factor token.
  assign bank_free = !bank_reserved[next_bank_q];
  assign row_ready_o = token_ready && (!feed_busy_q || frame_end) && mvdr_idle
      && (!row_last_i || faulty || bank_free) && (!weights_last || fac_token_ready);
  assign accept = row_valid_i && row_ready_o;
  assign load_row = accept && !faulty;

  assign ident_offset = feed_elem_q - FrameW'(feed_kb_q);

  always_comb begin
    feed_elem = '0;
    feed_elem.tag.first = feed_first_q;
    feed_elem.tag.last = feed_last_q;
    feed_elem.tag.kb = feed_kb_q;
    feed_elem.tag.bank = feed_bank_q;
    feed_elem.tag.row_end = (feed_elem_q == FrameW'(feed_kb_q) + FrameW'(feed_ch_q) - 1'b1);
    if (feed_elem_q < FrameW'(feed_kb_q)) begin
      feed_elem.valid   = feed_busy_q;
      feed_elem.tag.col = ColW'(feed_elem_q);
      for (int k = 0; k < Cfg.NumBasis; k++) begin
        if (feed_elem_q == FrameW'(k)) begin
          feed_elem.value = feed_row_q[k];
        end
      end
    end else if (ident_offset < FrameW'(feed_ch_q)) begin
      feed_elem.valid   = feed_busy_q;
      feed_elem.tag.col = ColW'(Cfg.NumCh) + ColW'(ident_offset);
      if (ident_offset == FrameW'(feed_ident_q)) begin
        feed_elem.value.re = IdentityValue;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_busy_q  <= 1'b0;
      feed_kb_q    <= '0;
      feed_ch_q    <= '0;
      feed_ident_q <= '0;
      feed_first_q <= 1'b0;
      feed_last_q  <= 1'b0;
      feed_bank_q  <= 1'b0;
      next_bank_q  <= 1'b0;
      feed_floor_q <= '0;
      feed_elem_q  <= '0;
      feed_frame_q <= '0;
      feed_row_q   <= '0;
      row_count_q  <= '0;
      job_open_q   <= 1'b0;
    end else if (clear_i) begin
      feed_busy_q <= 1'b0;
      feed_elem_q <= '0;
      row_count_q <= '0;
      job_open_q  <= 1'b0;
      next_bank_q <= 1'b0;
    end else begin
      if (accept) begin
        job_open_q <= !row_last_i && !faulty;
      end

      if (load_row) begin
        feed_busy_q  <= 1'b1;
        feed_row_q   <= row_i;
        feed_kb_q    <= in_kb;
        feed_ch_q    <= in_ch;
        feed_ident_q <= row_first_i ? '0 : row_count_q;
        row_count_q  <= row_first_i ? ChW'(1) : row_count_q + 1'b1;
        feed_first_q <= row_first_i;
        feed_last_q  <= row_last_i;
        feed_floor_q <= row_job_i.rank_floor;
        feed_elem_q  <= '0;
        feed_frame_q <= in_frame;
        feed_bank_q  <= next_bank_q;
        if (row_last_i) begin
          next_bank_q <= !next_bank_q;
        end
      end else if (feed_busy_q) begin
        if (frame_end) begin
          feed_busy_q <= 1'b0;
        end else begin
          feed_elem_q <= feed_elem_q + 1'b1;
        end
      end
    end
  end

  // MVDR pass
  hd_qr_elem_t mvdr_elem;
  logic mvdr_pass_start;
  logic [NumChW-1:0] mvdr_pass_ch;
  logic mvdr_moved;
  logic fac_room;
  logic fac_busy;

  hd_qr_mvdr #(
      .Cfg(Cfg)
  ) u_mvdr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .start_i         (load_row && weights_last),
      .start_ch_i      (NumChW'(in_ch)),
      .basis_free_i    (!feed_busy_q || frame_end),
      .room_i          (fac_room),
      .idle_o          (mvdr_idle),
      .pass_start_o    (mvdr_pass_start),
      .pass_ch_o       (mvdr_pass_ch),
      .moved_o         (mvdr_moved),
      .matrix_full_i   (mvdr_full_i),
      .matrix_rd_en_o  (mvdr_rd_en_o),
      .matrix_rd_addr_o(mvdr_rd_addr_o),
      .matrix_rd_data_i(mvdr_rd_data_i),
      .matrix_release_o(mvdr_release_o),
      .recirc_i        (link[Procs]),
      .elem_o          (mvdr_elem)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link[0] <= '0;
    end else if (clear_i) begin
      link[0] <= '0;
    end else if (mvdr_elem.valid) begin
      link[0] <= mvdr_elem;
    end else begin
      link[0] <= feed_elem;
    end
  end

  assign link_floor[0] = feed_floor_q;

  // row processors
  for (genvar k = 0; k < Procs; k++) begin : gen_proc
    hd_qr_proc #(
        .Cfg  (Cfg),
        .Index(k)
    ) u_proc (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .clear_i (clear_i),
        .in_i    (link[k]),
        .floor_i (link_floor[k]),
        .out_o   (link[k+1]),
        .floor_o (link_floor[k+1]),
        .shadow_o(shadow_wr[k]),
        .factor_o(factor_wr[k])
    );
  end

  // shadow rows and output
  logic out_busy;

  hd_qr_shadow #(
      .Cfg(Cfg)
  ) u_shadow (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .shadow_i      (shadow_wr),
      .reserve_i     (load_row && row_last_i),
      .reserve_bank_i(next_bank_q),
      .reserved_o    (bank_reserved),
      .token_valid_i (accept && row_last_i),
      .token_ready_o (token_ready),
      .token_i       (row_job_i),
      .qh_valid_o    (qh_valid_o),
      .qh_ready_i    (qh_ready_i),
      .qh_job_o      (qh_job_o),
      .qh_row_o      (qh_row_o),
      .qh_rdiag_o    (qh_rdiag_o),
      .qh_row_valid_o(qh_row_valid_o),
      .qh_first_o    (qh_first_o),
      .qh_last_o     (qh_last_o),
      .busy_o        (out_busy)
  );

  // factor port
  hd_qr_fac_token_t fac_token;

  assign fac_token = '{seq: row_job_i.wseq, empty: faulty};

  hd_qr_factor #(
      .Cfg(Cfg)
  ) u_factor (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .entry_i      (factor_wr),
      .pass_start_i (mvdr_pass_start),
      .pass_ch_i    (mvdr_pass_ch),
      .room_o       (fac_room),
      .token_valid_i(accept && weights_last),
      .token_ready_o(fac_token_ready),
      .token_i      (fac_token),
      .fac_valid_o  (fac_valid_o),
      .fac_ready_i  (fac_ready_i),
      .fac_o        (fac_o),
      .busy_o       (fac_busy)
  );

  assign stage_mon_o.busy = feed_busy_q || job_open_q || out_busy || !mvdr_idle || fac_busy;
  assign stage_mon_o.moved = accept || (qh_valid_o && qh_ready_i) || (fac_valid_o && fac_ready_i)
      || mvdr_moved;

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.QrProcs == Cfg.NumBasis)
    else $fatal(1, "one row processor per basis column");
    assert (2 * Cfg.NumCh < (1 << ColW))
    else $fatal(1, "column index too narrow");
    assert (FrameMin < (1 << FrameW))
    else $fatal(1, "frame counter too narrow");
  end

  a_row_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && row_valid_i && !row_ready_o |=> row_valid_i && $stable(
      {row_job_i, row_i, row_first_i, row_last_i}
  ));

  a_first_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    accept && !job_open_q |-> row_first_i);

  a_fault_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    accept && faulty |-> row_first_i && row_last_i);

  a_reserve_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    load_row && row_last_i |-> bank_free);

  a_feed_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && feed_busy_q && !frame_end && !load_row |=> feed_elem_q == $past(
      feed_elem_q
  ) + 1'b1);

  a_one_feed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !(mvdr_elem.valid && feed_elem.valid));

  a_frame_covers_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    feed_busy_q |-> FrameW'(feed_kb_q) + FrameW'(feed_ch_q) <= feed_frame_q);
`endif

endmodule
