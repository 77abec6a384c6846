module hd_jobs_admit
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    localparam int unsigned SlotIdxW = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // global settings
    input logic                                   enable_i,
    input logic                                   safe_state_i,
    input logic                                   drain_i,
    input logic [     CreditW-1:0]                credit_limit_i,
    input logic [ FetchDelayW-1:0]                fetch_delay_i,
    input logic [AdmitWindowW-1:0]                admit_window_i,
    input logic [AdmitWindowW-1:0]                front_fill_i,
    input logic [      RatioW-1:0]                rank_frac_i,
    input logic [         QrW-1:0]                rank_floor_i,
    input logic [    NumRings-1:0]                ring_enable_i,
    input logic [    NumRings-1:0][RingPrioW-1:0] ring_prio_i,
    input logic [    NumRings-1:0]                ring_weights_i,
    input logic [    NumRings-1:0]                poison_rings_i,

    // ring heads
    input  logic     [NumRings-1:0]                 head_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // reserved bytes and the unused upper bits of the sized fields are dropped
    input  hd_desc_t [NumRings-1:0]                 head_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [NumRings-1:0][FaultCodeW-1:0] head_fault_i,
    input  logic     [NumRings-1:0][   ObjLenW-1:0] head_exp_len_i,
    input  logic     [NumRings-1:0][ReadBeatsW-1:0] head_beats_i,
    input  logic     [NumRings-1:0][  RingPtrW-1:0] head_idx_i,
    input  logic     [NumRings-1:0]                 space_ok_i,
    output logic     [NumRings-1:0]                 admit_o,

    // self-test job
    input  logic     st_pending_i,
    // verilator lint_off UNUSEDSIGNAL
    // the self-test has no tag and no reserved bytes
    input  hd_desc_t st_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     st_weights_i,
    output logic     st_admit_o,

    // codebook banks
    input  hd_bank_state_e [Cfg.NumBanks-1:0] bank_state_i,
    input  logic                              cb_busy_i,
    input  logic           [       BankW-1:0] cb_bank_i,
    output logic                              bank_use_o,
    output logic           [       BankW-1:0] bank_use_idx_o,

    // staging slots
    input  logic [Cfg.NumSlots-1:0] slot_free_i,
    output logic                    slot_claim_o,
    output logic [    SlotIdxW-1:0] slot_claim_idx_o,

    // snapshot read
    output logic       snap_valid_o,
    output hd_rd_cmd_t snap_cmd_o,
    input  logic       snap_grant_i,

    // job token
    output logic    job_valid_o,
    input  logic    job_ready_i,
    output hd_job_t job_o,

    // returns
    input  logic                    credit_return_i,
    input  logic                    cal_release_i,
    input  logic                    cal_release_set_i,
    output logic [  NumCalSets-1:0] cal_busy_o,
    output logic [CreditCountW-1:0] credits_o,

    output logic cfg_reject_o
);

  localparam int unsigned RingIdxW = $clog2(NumRings);
  localparam int unsigned CountW = CreditCountW;
  // room for a full window, a full fill and the longest match pass
  localparam int unsigned BacklogW = AdmitWindowW + 2;
  localparam int unsigned MatchWordsMax = (Cfg.NumCh + Cfg.MatchElems - 1) / Cfg.MatchElems;

  // QR array time of a job. A weights job adds the MVDR pass, whose rows of [R_l | I] are 2N
  // entries wide. The wait of the N - P recirculated rows is set so that the sum covers the
  // occupancy that the QR unit test measures (1,424 cycles large, 674 small), because a
  // prediction short of it lets weights jobs queue up to the credit.
  localparam int unsigned QrBasisCycles = Cfg.NumCh * QrW;
  localparam int unsigned MvdrRowCycles = (2 * Cfg.NumCh > QrW) ? 2 * Cfg.NumCh : QrW;
  localparam int unsigned RecircRows = (Cfg.NumCh > Cfg.QrProcs) ? Cfg.NumCh - Cfg.QrProcs : 0;
  localparam int unsigned RecircWait = (RecircRows != 0) ? 35 * Cfg.QrProcs : 0;
  localparam int unsigned QrWeightsCycles = QrBasisCycles + (Cfg.NumCh + RecircRows) *
      MvdrRowCycles + RecircWait;

  logic [NumRings-1:0] bank_ok;
  logic [NumRings-1:0][FaultCodeW-1:0] fault;
  logic [NumRings-1:0] poisoned;
  logic [NumRings-1:0] candidate;
  logic [NumRings-1:0][RingIdxW+2:0] rank_key;
  logic [NumRings-1:0] grant;
  logic [RingIdxW-1:0] winner;
  logic fire;
  logic admit_ok;
  logic st_valid;
  logic st_bank_ok;
  logic st_poisoned;
  logic st_candidate;
  logic st_grant;
  logic [FaultCodeW-1:0] st_fault_q;
  logic [ObjLenW-1:0] st_exp_len_q;
  logic [ReadBeatsW-1:0] st_beats_q;
  logic [SkipW-1:0] st_skip_q;
  logic sel_poisoned;
  logic [FaultCodeW-1:0] sel_fault;

  logic [Cfg.NumSlots-1:0] slot_avail;
  logic [SlotIdxW-1:0] slot_pick;

  logic job_valid_q;
  hd_job_t job_q;
  hd_job_t job_d;
  logic snap_valid_q;
  hd_rd_cmd_t snap_q;
  hd_rd_cmd_t snap_d;
  logic claim_q;
  logic [SlotIdxW-1:0] claim_idx_q;
  logic bank_use_q;
  logic [BankW-1:0] bank_use_idx_q;
  logic cfg_reject_q;

  logic [RingIdxW-1:0] last_q;
  logic [CountW-1:0] credit_q;
  logic [FetchDelayW-1:0] delay_q;
  logic [BacklogW-1:0] backlog_q;
  logic [BacklogW-1:0] backlog_base;
  logic [BacklogW-1:0] job_pass;
  logic [BacklogW-1:0] job_span;
  logic [BacklogW-1:0] qr_q;
  logic window_ok;
  logic [WeightSeqW-1:0] wseq_q;
  logic [NumRings-1:0][SkipW-1:0] skip_q;
  logic [NumCalSets-1:0][CountW-1:0] cal_count_q;

  // verilator lint_off UNUSEDSIGNAL
  // reserved bytes are not part of the token
  hd_desc_t desc;
  // verilator lint_on UNUSEDSIGNAL
  logic slot_pick_free;

  // staging slot choice, lowest free index
  always_comb begin
    slot_pick = '0;
    for (int s = 0; s < Cfg.NumSlots; s++) begin
      slot_avail[s] = slot_free_i[s] && !(claim_q && (claim_idx_q == SlotIdxW'(s)));
    end
    slot_pick_free = 1'b0;
    for (int s = Cfg.NumSlots - 1; s >= 0; s--) begin
      if (slot_avail[s]) begin
        slot_pick = SlotIdxW'(s);
        slot_pick_free = 1'b1;
      end
    end
  end

  // arbitration, priority then round-robin after the last winner
  assign admit_ok = enable_i && !safe_state_i && !drain_i && !job_valid_q &&
      (credit_q < CountW'(credit_limit_i)) && (delay_q == '0);

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      rank_key[r] = {ring_prio_i[r], ~(RingIdxW'(r) - last_q - RingIdxW'(1))};
    end
    for (int r = 0; r < NumRings; r++) begin
      grant[r] = admit_ok && candidate[r] && !st_candidate;
      for (int j = 0; j < NumRings; j++) begin
        if ((j != r) && candidate[j] && (rank_key[j] > rank_key[r])) grant[r] = 1'b0;
      end
    end
    winner = '0;
    for (int r = 0; r < NumRings; r++) begin
      if (grant[r]) winner = RingIdxW'(r);
    end
  end

  assign fire = (grant != '0) || st_grant;
  assign admit_o = grant;
  assign desc = st_grant ? st_desc_i : head_desc_i[winner];
  assign sel_fault = st_grant ? st_fault_q : fault[winner];
  assign sel_poisoned = sel_fault != FaultNone;

  // token and snapshot read
  always_comb begin
    job_d = '0;
    job_d.ring = winner;
    job_d.ring_idx = st_grant ? '0 : head_idx_i[winner];
    job_d.self_test = st_grant;
    job_d.fault = sel_fault;
    job_d.tag = desc.tag;
    job_d.num_ch = desc.num_ch[NumChW-1:0];
    job_d.num_basis = desc.num_basis[NumBasisW-1:0];
    job_d.num_angles = desc.num_angles[AngleCountW-1:0];
    job_d.num_sub = desc.num_sub[NumSubW-1:0];
    job_d.num_snap = desc.num_snap[NumSnapW-1:0];
    job_d.num_virt = desc.num_virt[NumVirtW-1:0];
    job_d.bank = desc.bank[BankW-1:0];
    job_d.bank_held = !sel_poisoned;
    job_d.cal_set = desc.flags[DescFlagCalSet];
    job_d.cal_held = !sel_poisoned;
    job_d.fb_en = desc.flags[DescFlagFbEn];
    job_d.cw_count = desc.cw_count[CwCountW-1:0];
    job_d.thr_frac = desc.thr_frac;
    job_d.rank_frac = rank_frac_i;
    job_d.rank_floor = rank_floor_i;
    job_d.slot = sel_poisoned ? '0 : slot_pick;
    job_d.weights = st_grant ? st_weights_i : ring_weights_i[winner];
    if (job_d.weights) begin
      job_d.load_frac = desc.load_frac;
      job_d.wseq = wseq_q;
    end

    snap_d = '0;
    snap_d.tag.stream = st_grant ? StreamSelfTest : StreamSnap0 + StreamW'(winner);
    snap_d.tag.land = slot_pick;
    snap_d.tag.exp_len = st_grant ? st_exp_len_q : head_exp_len_i[winner];
    snap_d.tag.skip_add = st_grant ? st_skip_q : skip_q[winner];
    snap_d.addr = AxiAddrW'({desc.snap_addr_hi, desc.snap_addr_lo});
    snap_d.beats = st_grant ? st_beats_q : head_beats_i[winner];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      snap_valid_q <= 1'b0;
      snap_q <= '0;
      claim_q <= 1'b0;
      claim_idx_q <= '0;
      bank_use_q <= 1'b0;
      bank_use_idx_q <= '0;
      cfg_reject_q <= 1'b0;
      last_q <= '0;
    end else if (clear_i) begin
      job_valid_q <= 1'b0;
      job_q <= '0;
      snap_valid_q <= 1'b0;
      snap_q <= '0;
      claim_q <= 1'b0;
      claim_idx_q <= '0;
      bank_use_q <= 1'b0;
      bank_use_idx_q <= '0;
      cfg_reject_q <= 1'b0;
      last_q <= '0;
    end else begin
      if (fire) begin
        job_valid_q <= 1'b1;
        job_q <= job_d;
        if (!st_grant) last_q <= winner;
      end else if (job_ready_i) begin
        job_valid_q <= 1'b0;
      end
      if (fire && !sel_poisoned) begin
        snap_valid_q <= 1'b1;
        snap_q <= snap_d;
      end else if (snap_grant_i) begin
        snap_valid_q <= 1'b0;
      end
      claim_q <= fire && !sel_poisoned;
      claim_idx_q <= slot_pick;
      bank_use_q <= fire && !sel_poisoned;
      bank_use_idx_q <= desc.bank[BankW-1:0];
      cfg_reject_q <= fire && (sel_fault[FaultCodeW-1-:FaultClassW] == FaultClassCfg);
    end
  end

  // fault of each head, first failing rule
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      bank_ok[r] = 1'b0;
      for (int b = 0; b < Cfg.NumBanks; b++) begin
        if ((head_desc_i[r].bank == DescFieldW'(b)) && (bank_state_i[b] == BankValid) &&
            !(cb_busy_i && (cb_bank_i == BankW'(b)))) begin
          bank_ok[r] = 1'b1;
        end
      end
      if (head_fault_i[r][FaultCodeW-1-:FaultClassW] == FaultClassDesc) fault[r] = head_fault_i[r];
      else if (poison_rings_i[r]) fault[r] = FaultAlive;
      else if (head_fault_i[r] != FaultNone) fault[r] = head_fault_i[r];
      else if (!bank_ok[r]) fault[r] = FaultBankInvalid;
      else fault[r] = FaultNone;
      poisoned[r] = fault[r] != FaultNone;
      candidate[r] = head_valid_i[r] && ring_enable_i[r] && space_ok_i[r] &&
          (poisoned[r] || ((slot_avail != '0) && !snap_valid_q && window_ok));
    end
  end

  // an eligible self-test outranks every ring
  always_comb begin
    st_bank_ok = 1'b0;
    for (int b = 0; b < Cfg.NumBanks; b++) begin
      if ((st_desc_i.bank == DescFieldW'(b)) && (bank_state_i[b] == BankValid) &&
          !(cb_busy_i && (cb_bank_i == BankW'(b)))) begin
        st_bank_ok = 1'b1;
      end
    end
  end

  assign st_poisoned = st_fault_q != FaultNone;
  assign st_candidate = st_valid &&
      (st_poisoned || (st_bank_ok && (slot_avail != '0) && !snap_valid_q && window_ok));
  assign st_grant = admit_ok && st_candidate;
  assign st_admit_o = st_grant;

  // credits and fetch delay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      delay_q  <= '0;
    end else if (clear_i) begin
      credit_q <= '0;
      delay_q  <= '0;
    end else begin
      credit_q <= credit_q + CountW'(fire) - CountW'(credit_return_i && (credit_q != '0));
      if (credit_return_i) delay_q <= fetch_delay_i;
      else if (delay_q != '0) delay_q <= delay_q - FetchDelayW'(1);
    end
  end

  // Predicted match backlog: the cycles until the match engine finishes every admitted job,
  // taking each fetch to need the worst front-end fill before its pass. A job that will run is
  // admitted only while its own predicted match start lies within the window, because the
  // credit bounds latency only when fetches are spaced.
  always_comb begin
    job_pass = BacklogW'(job_d.cw_count);
    if ((MatchWordsMax > 1) && (32'(job_d.num_ch) > Cfg.MatchElems)) job_pass = job_pass << 1;
    backlog_base = (backlog_q > BacklogW'(front_fill_i)) ? backlog_q : BacklogW'(front_fill_i);
  end

  assign window_ok = backlog_q <= BacklogW'(admit_window_i);

  // A weights job holds the QR array for its MVDR pass after its basis pass, so the next job's
  // basis pass, and with it its match start, waits for the array. The QR prediction counts down
  // to the array's free time and stays zero while only DoA jobs are admitted, which leaves their
  // admission as it was.
  always_comb begin
    job_span = job_pass;
    if (job_d.weights) job_span = BacklogW'(QrWeightsCycles);
    else if ((qr_q != '0) && (job_pass < BacklogW'(QrBasisCycles)))
      job_span = BacklogW'(QrBasisCycles);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
      qr_q <= '0;
    end else if (clear_i) begin
      backlog_q <= '0;
      qr_q <= '0;
    end else if (fire && !sel_poisoned) begin
      backlog_q <= backlog_base + job_span - BacklogW'(1);
      if (job_d.weights) qr_q <= backlog_base + BacklogW'(QrWeightsCycles - 1);
      else if (qr_q != '0) qr_q <= backlog_base + BacklogW'(QrBasisCycles - 1);
    end else begin
      if (backlog_q != '0) backlog_q <= backlog_q - BacklogW'(1);
      if (qr_q != '0) qr_q <= qr_q - BacklogW'(1);
    end
  end

  // weights tokens in admission order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wseq_q <= '0;
    end else if (clear_i) begin
      wseq_q <= '0;
    end else if (fire && job_d.weights) begin
      wseq_q <= wseq_q + WeightSeqW'(1);
    end
  end

  // skip counts of jobs poisoned before their fetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= '0;
    end else if (clear_i) begin
      skip_q <= '0;
    end else if (fire && !st_grant) begin
      if (!poisoned[winner]) skip_q[winner] <= '0;
      else if (skip_q[winner] != '1) skip_q[winner] <= skip_q[winner] + SkipW'(1);
    end
  end

  // self-test head, validated by the descriptor rules while the self-test is pending
  logic st_check_start;
  logic st_check_busy_q;
  logic st_stale_q;
  logic st_head_valid_q;
  logic st_check_valid;
  logic [FaultCodeW-1:0] st_check_fault;
  logic [ObjLenW-1:0] st_check_exp_len;
  logic [ReadBeatsW-1:0] st_check_beats;
  // verilator lint_off UNUSEDSIGNAL
  // the self-test has a single head
  logic st_check_buffer;
  // verilator lint_on UNUSEDSIGNAL

  assign st_check_start = st_pending_i && !st_head_valid_q && !st_check_busy_q;

  hd_jobs_check #(
      .Cfg(Cfg)
  ) u_st_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .in_valid_i   (st_check_start),
      .in_buffer_i  (1'b0),
      .in_kind_i    (E2eOk),
      .in_desc_i    (st_desc_i),
      .out_valid_o  (st_check_valid),
      .out_buffer_o (st_check_buffer),
      .out_fault_o  (st_check_fault),
      .out_exp_len_o(st_check_exp_len),
      .out_beats_o  (st_check_beats)
  );

  // a withdrawal during the check makes its result stale, because the setup may change after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_check_busy_q <= 1'b0;
      st_stale_q <= 1'b0;
      st_head_valid_q <= 1'b0;
      st_fault_q <= '0;
      st_exp_len_q <= '0;
      st_beats_q <= '0;
    end else if (clear_i) begin
      st_check_busy_q <= 1'b0;
      st_stale_q <= 1'b0;
      st_head_valid_q <= 1'b0;
      st_fault_q <= '0;
      st_exp_len_q <= '0;
      st_beats_q <= '0;
    end else begin
      if (st_check_start) st_check_busy_q <= 1'b1;
      else if (st_check_valid) st_check_busy_q <= 1'b0;
      if (st_check_start) st_stale_q <= 1'b0;
      else if (st_check_busy_q && !st_pending_i) st_stale_q <= 1'b1;
      if (st_check_valid) begin
        st_head_valid_q <= st_pending_i && !st_stale_q;
        st_fault_q <= st_check_fault;
        st_exp_len_q <= st_check_exp_len;
        st_beats_q <= st_check_beats;
      end else if (!st_pending_i || st_grant) begin
        st_head_valid_q <= 1'b0;
      end
    end
  end

  assign st_valid = st_head_valid_q && st_pending_i;

  // skip count of self-tests poisoned before their fetch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_skip_q <= '0;
    end else if (clear_i) begin
      st_skip_q <= '0;
    end else if (st_grant) begin
      if (!st_poisoned) st_skip_q <= '0;
      else if (st_skip_q != '1) st_skip_q <= st_skip_q + SkipW'(1);
    end
  end

  // calibration set use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_count_q <= '0;
    end else if (clear_i) begin
      cal_count_q <= '0;
    end else begin
      for (int c = 0; c < NumCalSets; c++) begin
        cal_count_q[c] <= cal_count_q[c] +
            CountW'(fire && !sel_poisoned && (job_d.cal_set == 1'(c))) -
            CountW'(cal_release_i && (cal_release_set_i == 1'(c)) && (cal_count_q[c] != '0));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCalSets; c++) cal_busy_o[c] = cal_count_q[c] != '0;
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign snap_valid_o = snap_valid_q;
  assign snap_cmd_o = snap_q;
  assign slot_claim_o = claim_q;
  assign slot_claim_idx_o = claim_idx_q;
  assign bank_use_o = bank_use_q;
  assign bank_use_idx_o = bank_use_idx_q;
  assign cfg_reject_o = cfg_reject_q;
  assign credits_o = credit_q;

`ifndef SYNTHESIS
  // the backlog doubles a pass for a second word, so a third word per codeword needs a multiply
  initial begin
    assert (MatchWordsMax <= 2)
    else $fatal(1, "match pass prediction covers at most two words per codeword");
    assert (QrWeightsCycles >= 2 * Cfg.BankCodewords)
    else $fatal(1, "the QR time of a weights job must cover its match pass");
  end

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({grant, st_grant}));

  a_snap_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && snap_valid_o && !snap_grant_i |=> snap_valid_o && $stable(
      snap_cmd_o
  ));

  a_snap_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) snap_grant_i |-> snap_valid_o);

  a_st_bank_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) st_grant && !st_poisoned |-> st_bank_ok);

  a_credit_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> credit_q < CountW'(credit_limit_i));

  a_no_admit_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !safe_state_i && !drain_i);

  a_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire && !sel_poisoned |-> slot_pick_free);

  a_credit_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    credit_return_i |-> credit_q != '0);

  a_window_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire && !sel_poisoned |-> backlog_q <= BacklogW'(admit_window_i));

  a_qr_in_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) qr_q <= backlog_q);

  a_qr_doa_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (qr_q == '0) && (ring_weights_i == '0) && !st_weights_i |=> qr_q == '0);

  a_wseq_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && fire |=> wseq_q == $past(
      wseq_q
  ) + WeightSeqW'($past(
      job_d.weights
  )));

  a_doa_token_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o && !job_o.weights |-> (job_o.load_frac == '0) && (job_o.wseq == '0));

  a_cal_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    cal_release_i |-> cal_count_q[cal_release_set_i] != '0);
`endif

endmodule
