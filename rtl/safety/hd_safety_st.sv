module hd_safety_st
  import hd_pkg::*;
  import hd_reg_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // register block
    input  logic                write_i,
    input  logic [ApbAddrW-1:0] addr_i,
    input  logic [RegDataW-1:0] wdata_i,
    output logic [RegDataW-1:0] rdata_o,
    output logic                known_o,
    output logic                read_only_o,
    output logic                refused_o,

    // admission
    output logic     pending_o,
    output logic     busy_o,
    output hd_desc_t desc_o,
    output logic     weights_o,
    input  logic     admit_i,

    // score stream
    input logic              score_valid_i,
    input logic              score_ready_i,
    input logic              score_self_test_i,
    input logic [ScoreW-1:0] score_i,

    // results
    input logic                            result_valid_i,
    input logic                            result_ready_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the flag, fault and rank fields of the token are signed
    input hd_job_t                         result_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input hd_peak_t    [Cfg.NumAngles-1:0] result_peaks_i,
    input logic        [  AngleCountW-1:0] result_count_i,
    // verilator lint_off UNUSEDSIGNAL
    // a build below the largest N and K leaves entries unread
    input hd_weights_t                     result_weights_i,
    // verilator lint_on UNUSEDSIGNAL

    // outcomes
    output logic mismatch_o,
    output logic skip_o
);

  localparam int unsigned WordW = ScoreW;
  localparam int unsigned SigWords = 10;
  localparam int unsigned SigFirstBit = 64;
  localparam int unsigned AngleWords = 1 + Cfg.NumCh;
  localparam int unsigned WeightWords = Cfg.NumAngles * AngleWords;
  localparam int unsigned MaxWords = SigWords + WeightWords;
  localparam int unsigned WordsLeftW = $clog2(MaxWords + 1);
  localparam int unsigned AddrHiW = AxiAddrW - RegDataW;
  localparam logic [RegDataW-1:0] IntervalReset = RegDataW'(450_000);
  localparam logic [CrcW-1:0] CrcInit = '1;

  // ST_CTRL and ST_STATUS fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlTrigger = 1;
  localparam int unsigned CtrlCancel = 2;
  localparam int unsigned StatusFaultLsb = 8;
  localparam int unsigned StatusOutcomeLsb = 2;

  // ST_MVDR, to move to the register package with the decode of hd_jobs
  localparam int unsigned MvdrWeights = 31;

  typedef enum logic [1:0] {
    OutcomeNone     = 2'd0,
    OutcomePass     = 2'd1,
    OutcomeMismatch = 2'd2,
    OutcomeSkip     = 2'd3
  } outcome_e;

  // setup and timer registers
  logic enable_q;
  logic [RegDataW-1:0] interval_q;
  logic [RegDataW-1:0] interval_last_q;
  logic [RegDataW-1:0] addr_lo_q;
  logic [AddrHiW-1:0] addr_hi_q;
  logic [RegDataW-1:0] shape_q;
  logic [RegDataW-1:0] shape2_q;
  logic [RegDataW-1:0] codebook_q;
  logic [CrcW-1:0] exp_sig_q;
  logic [LoadFracW-1:0] load_frac_q;
  logic weights_q;

  // state and results
  logic [RegDataW-1:0] timer_q;
  logic pending_q;
  logic in_flight_q;
  logic [CrcW-1:0] last_sig_q;
  outcome_e outcome_q;
  logic [FaultCodeW-1:0] skip_fault_q;
  logic [RegCountW-1:0] pass_q;
  logic [RegCountW-1:0] mismatch_q;
  logic [RegCountW-1:0] skip_q;
  logic [RegCountW-1:0] overrun_q;
  logic mismatch_event_q;
  logic skip_event_q;

  // signature pipeline
  logic score_take;
  logic result_take;
  // verilator lint_off UNUSEDSIGNAL
  // the tag, ring index, fault and status bytes are not signed
  hd_rec_payload_t payload;
  // verilator lint_on UNUSEDSIGNAL
  logic [WeightWords*WordW-1:0] weight_words;
  logic sign_weights;
  logic [MaxWords*WordW-1:0] words_q;
  logic [WordsLeftW-1:0] words_left_q;
  logic [FaultCodeW-1:0] fault_q;
  logic word_valid_q;
  logic [WordW-1:0] word_q;
  logic word_last_q;
  logic [CrcW-1:0] crc_q;
  logic [CrcW-1:0] crc_next;
  logic finish_q;
  logic [CrcW-1:0] signature;
  logic poisoned;

  // register access
  logic ctrl_wr;
  logic interval_wr;
  logic pass_wr;
  logic mismatch_wr;
  logic skip_wr;
  logic overrun_wr;

  always_comb begin
    rdata_o = '0;
    known_o = 1'b1;
    read_only_o = 1'b0;
    refused_o = 1'b0;
    unique case (addr_i)
      RegStCtrl: rdata_o[CtrlEnable] = enable_q;
      RegStInterval: begin
        rdata_o   = interval_q;
        refused_o = wdata_i == '0;
      end
      RegStAddrLo: rdata_o = addr_lo_q;
      RegStAddrHi: rdata_o[AddrHiW-1:0] = addr_hi_q;
      RegStShape: rdata_o = shape_q;
      RegStShape2: rdata_o = shape2_q;
      RegStCodebook: rdata_o = codebook_q;
      RegStExpSig: rdata_o = exp_sig_q;
      RegStMvdr: begin
        rdata_o[LoadFracW-1:0] = load_frac_q;
        rdata_o[MvdrWeights]   = weights_q;
      end
      RegStLastSig: begin
        rdata_o = last_sig_q;
        read_only_o = 1'b1;
      end
      RegStStatus: begin
        rdata_o[0] = pending_q;
        rdata_o[1] = in_flight_q;
        rdata_o[StatusOutcomeLsb+:$bits(outcome_e)] = outcome_q;
        rdata_o[StatusFaultLsb+:FaultCodeW] = skip_fault_q;
        read_only_o = 1'b1;
      end
      RegStPass: rdata_o = pass_q;
      RegStMismatch: rdata_o = mismatch_q;
      RegStSkip: rdata_o = skip_q;
      RegStOverrun: rdata_o = overrun_q;
      default: known_o = 1'b0;
    endcase
  end

  assign ctrl_wr = write_i && (addr_i == RegStCtrl);
  assign interval_wr = write_i && (addr_i == RegStInterval);
  assign pass_wr = write_i && (addr_i == RegStPass);
  assign mismatch_wr = write_i && (addr_i == RegStMismatch);
  assign skip_wr = write_i && (addr_i == RegStSkip);
  assign overrun_wr = write_i && (addr_i == RegStOverrun);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      interval_q <= IntervalReset;
      interval_last_q <= IntervalReset - RegDataW'(1);
      addr_lo_q <= '0;
      addr_hi_q <= '0;
      shape_q <= '0;
      shape2_q <= '0;
      codebook_q <= '0;
      exp_sig_q <= '0;
      load_frac_q <= '0;
      weights_q <= 1'b0;
    end else if (write_i) begin
      unique case (addr_i)
        RegStCtrl: enable_q <= wdata_i[CtrlEnable];
        RegStInterval: begin
          interval_q <= wdata_i;
          interval_last_q <= wdata_i - RegDataW'(1);
        end
        RegStAddrLo: addr_lo_q <= wdata_i;
        RegStAddrHi: addr_hi_q <= wdata_i[AddrHiW-1:0];
        RegStShape: shape_q <= wdata_i;
        RegStShape2: shape2_q <= wdata_i;
        RegStCodebook: codebook_q <= wdata_i;
        RegStExpSig: exp_sig_q <= wdata_i;
        RegStMvdr: begin
          load_frac_q <= wdata_i[LoadFracW-1:0];
          weights_q   <= wdata_i[MvdrWeights];
        end
        default: ;
      endcase
    end
  end

  // timer and requests
  logic restart;
  logic expiry;
  logic trigger;
  logic cancel;
  logic held;
  logic [1:0] requests;
  logic start;
  logic [1:0] overrun_add;

  assign restart = interval_wr || (ctrl_wr && wdata_i[CtrlEnable] && !enable_q);
  assign expiry = enable_q && (timer_q == interval_last_q);
  assign trigger = ctrl_wr && wdata_i[CtrlTrigger] && !wdata_i[CtrlCancel];
  assign cancel = ctrl_wr && wdata_i[CtrlCancel] && pending_q && !admit_i;
  assign held = (pending_q && !cancel) || in_flight_q;
  assign requests = 2'(expiry) + 2'(trigger);
  assign start = !held && (requests != '0);
  assign overrun_add = requests - 2'(start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (restart || expiry || !enable_q) begin
      timer_q <= '0;
    end else begin
      timer_q <= timer_q + RegDataW'(1);
    end
  end

  // a pending self-test survives the engine clear, one in flight is dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      in_flight_q <= 1'b0;
    end else begin
      if (start) pending_q <= 1'b1;
      else if (admit_i || cancel) pending_q <= 1'b0;
      if (clear_i) in_flight_q <= 1'b0;
      else if (admit_i) in_flight_q <= 1'b1;
      else if (finish_q) in_flight_q <= 1'b0;
    end
  end

  // record payload bytes 8 to 47 as the job would report them
  always_comb begin
    payload = '0;
    payload.rank = $bits(payload.rank)'(result_job_i.rank);
    payload.peak_count = $bits(payload.peak_count)'(result_count_i);
    payload.exponent = result_job_i.exponent;
    for (int p = 0; p < Cfg.NumAngles; p++) begin
      if (AngleCountW'(p) < result_count_i) begin
        payload.edge_mask[p] = result_peaks_i[p].edge_flag;
        payload.peaks[p].index = $bits(payload.peaks[p].index)'(result_peaks_i[p].index);
        payload.peaks[p].offset = result_peaks_i[p].offset;
        payload.peaks[p].score = result_peaks_i[p].score;
      end
    end
  end

  // weights in record order, an exponent word and the weights of each angle
  always_comb begin
    weight_words = '0;
    for (int unsigned k = 0; k < Cfg.NumAngles; k++) begin
      weight_words[k*AngleWords*WordW+:WordW] = WordW'(result_weights_i.exponent[k]);
      for (int unsigned n = 0; n < Cfg.NumCh; n++) begin
        weight_words[(k*AngleWords+1+n)*WordW+:WordW] = result_weights_i.weight[k][n];
      end
    end
  end

  assign sign_weights = result_job_i.weights && (result_weights_i.status == WeightsOk);

  assign score_take   = score_valid_i && score_ready_i && score_self_test_i && in_flight_q;
  assign result_take  = result_valid_i && result_ready_i && result_job_i.self_test && in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_q <= '0;
      words_left_q <= '0;
      fault_q <= '0;
      word_valid_q <= 1'b0;
      word_q <= '0;
      word_last_q <= 1'b0;
      finish_q <= 1'b0;
    end else if (clear_i) begin
      words_q <= '0;
      words_left_q <= '0;
      fault_q <= '0;
      word_valid_q <= 1'b0;
      word_q <= '0;
      word_last_q <= 1'b0;
      finish_q <= 1'b0;
    end else begin
      if (result_take) begin
        words_q <= {weight_words, payload[SigFirstBit+:SigWords*WordW]};
        words_left_q <= WordsLeftW'(SigWords);
        if (sign_weights) begin
          words_left_q <= WordsLeftW'(SigWords) +
              WordsLeftW'(result_count_i) * WordsLeftW'(AngleWords);
        end
        fault_q <= result_job_i.fault;
      end else if (words_left_q != '0) begin
        words_q <= words_q >> WordW;
        words_left_q <= words_left_q - 1'b1;
      end
      word_valid_q <= score_take || (words_left_q != '0);
      word_q <= score_take ? score_i : words_q[WordW-1:0];
      word_last_q <= words_left_q == WordsLeftW'(1);
      finish_q <= word_valid_q && word_last_q;
    end
  end

  hd_crc32 #(
      .Bytes(WordW / 8)
  ) u_crc (
      .crc_i (crc_q),
      .data_i(word_q),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= CrcInit;
    end else if (admit_i) begin
      crc_q <= CrcInit;
    end else if (word_valid_q) begin
      crc_q <= crc_next;
    end
  end

  // compare and count
  logic count_pass;
  logic count_mismatch;
  logic count_skip;

  assign signature = ~crc_q;
  assign poisoned = fault_q != FaultNone;
  assign count_pass = finish_q && !poisoned && (signature == exp_sig_q);
  assign count_mismatch = finish_q && !poisoned && (signature != exp_sig_q);
  assign count_skip = finish_q && poisoned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sig_q <= '0;
      outcome_q <= OutcomeNone;
      skip_fault_q <= '0;
      pass_q <= '0;
      mismatch_q <= '0;
      skip_q <= '0;
      overrun_q <= '0;
      mismatch_event_q <= 1'b0;
      skip_event_q <= 1'b0;
    end else begin
      if (finish_q && !poisoned) last_sig_q <= signature;
      if (count_pass) outcome_q <= OutcomePass;
      if (count_mismatch) outcome_q <= OutcomeMismatch;
      if (count_skip) begin
        outcome_q <= OutcomeSkip;
        skip_fault_q <= fault_q;
      end
      pass_q <= count_next(pass_q, pass_wr, 2'(count_pass));
      mismatch_q <= count_next(mismatch_q, mismatch_wr, 2'(count_mismatch));
      skip_q <= count_next(skip_q, skip_wr, 2'(count_skip));
      overrun_q <= count_next(overrun_q, overrun_wr, overrun_add);
      mismatch_event_q <= count_mismatch;
      skip_event_q <= count_skip;
    end
  end

  // job fields in descriptor form
  always_comb begin
    desc_o = '0;
    desc_o.snap_addr_lo = addr_lo_q;
    desc_o.snap_addr_hi[AddrHiW-1:0] = addr_hi_q;
    desc_o.load_frac = load_frac_q;
    {desc_o.num_sub, desc_o.num_angles, desc_o.num_basis, desc_o.num_ch} = shape_q;
    {desc_o.flags, desc_o.bank, desc_o.num_virt, desc_o.num_snap} = shape2_q;
    {desc_o.thr_frac, desc_o.cw_count} = codebook_q;
  end

  assign pending_o = pending_q;
  assign busy_o = pending_q || in_flight_q;
  assign weights_o = weights_q;
  assign mismatch_o = mismatch_event_q;
  assign skip_o = skip_event_q;

`ifndef SYNTHESIS
  a_admit_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_i |-> pending_q && !in_flight_q);

  a_one_self_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pending_q && in_flight_q));

  a_one_word_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !(score_take && (words_left_q != '0)));

  a_no_score_after_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (words_left_q != '0) || finish_q |-> !score_take);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {count_pass, count_mismatch, count_skip}
  ));

  a_signed_angles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_take |-> result_count_i <= AngleCountW'(Cfg.NumAngles));

  a_interval_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) interval_q != '0);
`endif

endmodule
