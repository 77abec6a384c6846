module hd_mvdr
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // factor entries from hd_qr
    input  logic    fac_valid_i,
    output logic    fac_ready_o,
    input  hd_fac_t fac_i,

    // results from hd_peak
    input  logic                         result_valid_i,
    output logic                         result_ready_o,
    input  hd_job_t                      result_job_i,
    input  hd_peak_t [Cfg.NumAngles-1:0] result_peaks_i,
    input  logic     [  AngleCountW-1:0] result_count_i,

    // codeword fetch through hd_match
    output logic                               fetch_valid_o,
    input  logic                               fetch_ready_i,
    output hd_fetch_req_t                      fetch_o,
    input  logic                               fetch_word_valid_i,
    input  hd_cplx16_t    [Cfg.MatchElems-1:0] fetch_word_i,
    input  logic                               fetch_word_uncorr_i,
    input  logic                               fetch_word_last_i,

    // results with weights to hd_jobs
    output logic                            wres_valid_o,
    input  logic                            wres_ready_i,
    output hd_job_t                         wres_job_o,
    output hd_peak_t    [Cfg.NumAngles-1:0] wres_peaks_o,
    output logic        [  AngleCountW-1:0] wres_count_o,
    output hd_weights_t                     wres_weights_o,

    // bank in-use count
    output logic             wuse_dec_o,
    output logic [BankW-1:0] wuse_dec_bank_o,

    output hd_stage_mon_t stage_mon_o
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned NumAngles = Cfg.NumAngles;
  localparam int unsigned MatchElems = Cfg.MatchElems;
  localparam int unsigned ChW = $clog2(NumCh + 1);
  localparam int unsigned ElemShift = $clog2(MatchElems);
  localparam int unsigned WordsPerCw = NumCh >> ElemShift;
  localparam int unsigned WordIdxW = (WordsPerCw > 1) ? $clog2(WordsPerCw) : 1;
  localparam int unsigned AngleIdxW = $clog2(NumAngles);
  localparam int unsigned Lanes = Cfg.MvdrMacs;
  localparam int unsigned InDepth = 2;

  typedef struct packed {
    hd_job_t job;
    hd_peak_t [NumAngles-1:0] peaks;
    logic [AngleCountW-1:0] count;
  } result_t;

  typedef enum logic [2:0] {
    CtlIdle,
    CtlFetch,
    CtlWords,
    CtlFail,
    CtlSolve
  } ctl_state_e;

  // token intake
  result_t in_data;
  result_t head;
  logic head_valid;
  logic head_pop;
  logic [$clog2(InDepth+1)-1:0] in_fill;

  assign in_data = '{job: result_job_i, peaks: result_peaks_i, count: result_count_i};

  hd_fifo #(
      .T    (result_t),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (result_valid_i),
      .in_ready_o (result_ready_o),
      .in_data_i  (in_data),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (in_fill)
  );

  // factor buffer
  logic fac_fire;
  logic fac_full;
  logic fac_empty;
  logic [WeightSeqW-1:0] fac_seq;
  logic [QrW-1:0] fac_min_diag;
  logic [NumCh-1:0][QrW-1:0] fac_diag;
  logic fac_release;
  logic fac_rd_en;
  logic fac_rd_qh;
  logic [ChIdxW-1:0] fac_rd_row;
  logic [ChIdxW-1:0] fac_rd_col;
  hd_cplx_qr_t fac_rd_data;

  assign fac_fire = fac_valid_i && fac_ready_o;

  hd_mvdr_fbuf #(
      .Cfg(Cfg)
  ) u_fbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .fac_valid_i    (fac_valid_i),
      .fac_ready_o    (fac_ready_o),
      .fac_i          (fac_i),
      .head_full_o    (fac_full),
      .head_empty_o   (fac_empty),
      .head_seq_o     (fac_seq),
      .head_min_diag_o(fac_min_diag),
      .head_diag_o    (fac_diag),
      .head_release_i (fac_release),
      .rd_en_i        (fac_rd_en),
      .rd_qh_i        (fac_rd_qh),
      .rd_row_i       (fac_rd_row),
      .rd_col_i       (fac_rd_col),
      .rd_data_o      (fac_rd_data)
  );

  // decision on the head token
  ctl_state_e state_q;
  logic out_valid_q;
  logic head_weights;
  logic head_skip;
  logic head_singular;
  logic head_decide;
  logic pass_through;
  logic skip_done;
  logic start_fetch;

  assign head_weights = head.job.weights;
  assign head_singular = (fac_min_diag < head.job.rank_floor);
  assign head_skip = (head.job.fault != FaultNone) || (head.count == '0) || fac_empty ||
      head_singular;
  assign head_decide = (state_q == CtlIdle) && head_valid && (!head_weights || fac_full);
  assign pass_through = head_decide && !head_weights && !out_valid_q;
  assign skip_done = head_decide && head_weights && head_skip && !out_valid_q;
  assign start_fetch = head_decide && head_weights && !head_skip;
  assign head_pop = pass_through || skip_done || start_fetch;

  // job under work
  hd_job_t job_q;
  hd_peak_t [NumAngles-1:0] peaks_q;
  logic [AngleCountW-1:0] count_q;
  logic [ChW-1:0] num_ch_q;
  logic fetch_valid_q;
  logic uncorr_q;
  logic [AngleIdxW-1:0] word_cw_q;
  logic [WordIdxW-1:0] word_idx_q;
  logic [WordIdxW-1:0] words_last_q;
  logic word_fire;
  logic words_done;
  logic solve_start;
  logic solve_done;
  logic solve_factor_done;
  logic fail_done;

  logic [ChW-1:0] head_ch;
  logic [WordIdxW:0] head_words;

  always_comb begin
    head_ch = ChW'(head.job.num_ch);
    if (head.job.num_ch == '0) head_ch = ChW'(1);
    else if (32'(head.job.num_ch) > NumCh) head_ch = ChW'(NumCh);
    head_words = (WordIdxW + 1)'((32'(head_ch) + MatchElems - 1) >> ElemShift);
  end

  assign word_fire   = fetch_word_valid_i;
  assign words_done  = word_fire && fetch_word_last_i;
  assign solve_start = words_done && !uncorr_q && !fetch_word_uncorr_i;
  assign fail_done   = (state_q == CtlFail) && !out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CtlIdle;
      job_q         <= '0;
      peaks_q       <= '0;
      count_q       <= '0;
      num_ch_q      <= '0;
      fetch_valid_q <= 1'b0;
      uncorr_q      <= 1'b0;
      word_cw_q     <= '0;
      word_idx_q    <= '0;
      words_last_q  <= '0;
    end else if (clear_i) begin
      state_q       <= CtlIdle;
      job_q         <= '0;
      peaks_q       <= '0;
      count_q       <= '0;
      num_ch_q      <= '0;
      fetch_valid_q <= 1'b0;
      uncorr_q      <= 1'b0;
      word_cw_q     <= '0;
      word_idx_q    <= '0;
      words_last_q  <= '0;
    end else begin
      unique case (state_q)
        CtlIdle: begin
          if (start_fetch) begin
            job_q         <= head.job;
            peaks_q       <= head.peaks;
            count_q       <= head.count;
            num_ch_q      <= head_ch;
            fetch_valid_q <= 1'b1;
            uncorr_q      <= 1'b0;
            word_cw_q     <= '0;
            word_idx_q    <= '0;
            words_last_q  <= WordIdxW'(head_words - 1'b1);
            state_q       <= CtlFetch;
          end
        end

        CtlFetch: begin
          if (fetch_ready_i) begin
            fetch_valid_q <= 1'b0;
            state_q <= CtlWords;
          end
        end

        CtlWords: begin
          if (words_done) state_q <= solve_start ? CtlSolve : CtlFail;
        end

        CtlFail: begin
          if (fail_done) state_q <= CtlIdle;
        end

        CtlSolve: begin
          if (solve_done) state_q <= CtlIdle;
        end

        default: state_q <= CtlIdle;
      endcase

      // word position, codeword by codeword
      if (word_fire) begin
        if (fetch_word_uncorr_i) uncorr_q <= 1'b1;
        if (word_idx_q == words_last_q) begin
          word_idx_q <= '0;
          word_cw_q  <= word_cw_q + 1'b1;
        end else begin
          word_idx_q <= word_idx_q + 1'b1;
        end
      end
    end
  end

  // fetch request
  always_comb begin
    fetch_o = '0;
    fetch_o.bank = job_q.bank;
    fetch_o.count = count_q;
    fetch_o.words = FetchWordsW'((32'(num_ch_q) + MatchElems - 1) >> ElemShift);
    for (int k = 0; k < NumAngles; k++) begin
      if (AngleCountW'(k) < count_q) fetch_o.index[k] = peaks_q[k].index;
    end
  end

  assign fetch_valid_o = fetch_valid_q;

  // steering vectors, data only
  hd_cplx16_t [NumAngles-1:0][NumCh-1:0] steer_q;

  always_ff @(posedge clk_i) begin
    if (word_fire) begin
      for (int e = 0; e < MatchElems; e++) begin
        steer_q[word_cw_q][32'(word_idx_q)*MatchElems+e] <= fetch_word_i[e];
      end
    end
  end

  // bank count release, once per weights token that holds its bank
  logic dec_q;
  logic [BankW-1:0] dec_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q      <= 1'b0;
      dec_bank_q <= '0;
    end else if (clear_i) begin
      dec_q      <= 1'b0;
      dec_bank_q <= '0;
    end else begin
      dec_q <= (skip_done && head.job.bank_held) || (words_done && job_q.bank_held);
      dec_bank_q <= skip_done ? head.job.bank : job_q.bank;
    end
  end

  assign wuse_dec_o = dec_q;
  assign wuse_dec_bank_o = dec_bank_q;

  // solver
  logic wgt_req;
  logic wgt_grant;
  logic wgt_open_q;
  logic [Lanes-1:0] wgt_we;
  logic [Lanes-1:0][AngleIdxW-1:0] wgt_angle;
  logic [Lanes-1:0][ChIdxW-1:0] wgt_index;
  hd_cplx16_t [Lanes-1:0] wgt_value;
  logic [Lanes-1:0] wgt_exp_we;
  logic [Lanes-1:0][WeightExpW-1:0] wgt_exp;
  logic solve_busy;
  logic solve_moved;

  assign wgt_grant = wgt_req && (wgt_open_q || !out_valid_q);

  hd_mvdr_solve #(
      .Cfg(Cfg)
  ) u_solve (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (solve_start),
      .count_i      (count_q),
      .num_ch_i     (num_ch_q),
      .steer_i      (steer_q),
      .diag_i       (fac_diag),
      .rd_en_o      (fac_rd_en),
      .rd_qh_o      (fac_rd_qh),
      .rd_row_o     (fac_rd_row),
      .rd_col_o     (fac_rd_col),
      .rd_data_i    (fac_rd_data),
      .factor_done_o(solve_factor_done),
      .out_req_o    (wgt_req),
      .out_grant_i  (wgt_grant),
      .out_we_o     (wgt_we),
      .out_angle_o  (wgt_angle),
      .out_index_o  (wgt_index),
      .out_value_o  (wgt_value),
      .out_exp_we_o (wgt_exp_we),
      .out_exp_o    (wgt_exp),
      .done_o       (solve_done),
      .busy_o       (solve_busy),
      .moved_o      (solve_moved)
  );

  assign fac_release = skip_done || (words_done && !solve_start) || solve_factor_done;

  // result register
  hd_job_t out_job_q;
  hd_peak_t [NumAngles-1:0] out_peaks_q;
  logic [AngleCountW-1:0] out_count_q;
  hd_weights_t out_weights_q;
  logic out_fire;

  assign out_fire = out_valid_q && wres_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      wgt_open_q  <= 1'b0;
      out_job_q   <= '0;
      out_peaks_q <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      wgt_open_q  <= 1'b0;
      out_job_q   <= '0;
      out_peaks_q <= '0;
      out_count_q <= '0;
    end else begin
      if (out_fire) out_valid_q <= 1'b0;
      if (wgt_grant) wgt_open_q <= 1'b1;

      if (pass_through || skip_done) begin
        out_valid_q <= 1'b1;
        out_job_q   <= head.job;
        out_peaks_q <= head.peaks;
        out_count_q <= head.count;
      end else if (fail_done) begin
        out_valid_q <= 1'b1;
        out_job_q <= job_q;
        out_job_q.fault <= FaultEccUncorr;
        out_peaks_q <= '0;
        out_count_q <= '0;
      end else if (solve_done) begin
        out_valid_q <= 1'b1;
        wgt_open_q  <= 1'b0;
        out_job_q   <= job_q;
        out_peaks_q <= peaks_q;
        out_count_q <= count_q;
      end
    end
  end

  // weights, zero unless written by the solver
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_weights_q <= '0;
    end else if (clear_i) begin
      out_weights_q <= '0;
    end else begin
      if (pass_through || skip_done || fail_done) begin
        out_weights_q <= '0;
        if (skip_done && head_weights && (head.job.fault == FaultNone) && (head.count != '0) &&
            !fac_empty) begin
          out_weights_q.status <= WeightsSingular;
        end
      end else if (wgt_grant && !wgt_open_q) begin
        out_weights_q <= '0;
      end else begin
        for (int m = 0; m < Lanes; m++) begin
          if (wgt_we[m]) out_weights_q.weight[wgt_angle[m]][wgt_index[m]] <= wgt_value[m];
          if (wgt_exp_we[m]) out_weights_q.exponent[wgt_angle[m]] <= wgt_exp[m];
        end
        if (solve_done) out_weights_q.status <= WeightsOk;
      end
    end
  end

  assign wres_valid_o = out_valid_q;
  assign wres_job_o = out_job_q;
  assign wres_peaks_o = out_peaks_q;
  assign wres_count_o = out_count_q;
  assign wres_weights_o = out_weights_q;

  // stage monitor
  assign stage_mon_o.busy = (in_fill != '0) || (state_q != CtlIdle) || out_valid_q;
  assign stage_mon_o.moved = (result_valid_i && result_ready_o) || out_fire || fac_fire ||
      (fetch_valid_o && fetch_ready_i) || word_fire || solve_moved;

`ifndef SYNTHESIS
  a_result_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && result_valid_i && !result_ready_o |=> result_valid_i && $stable(
      in_data
  ));

  a_result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && wres_valid_o && !wres_ready_i |=> wres_valid_o && $stable(
      {wres_job_o, wres_peaks_o, wres_count_o, wres_weights_o}
  ));

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable(
      fetch_o
  ));

  // the factor entry belongs to the token that pops it
  a_pairing :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    head_decide && head_weights |-> fac_seq == head.job.wseq);

  a_empty_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    head_decide && head_weights && fac_empty |-> head.job.fault != FaultNone);

  // the words come after the cycle in which the request is taken
  a_words_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    word_fire |-> (state_q == CtlWords) && 32'(word_cw_q) < 32'(count_q));

  a_words_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    word_fire |-> fetch_word_last_i == ((word_idx_q == words_last_q) &&
      (32'(word_cw_q) + 1 == 32'(count_q))));

  a_count_angles :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    head_valid |-> 32'(head.count) <= NumAngles);

  a_solve_in_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    solve_busy |-> state_q == CtlSolve);

  a_write_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (wgt_we != '0) || (wgt_exp_we != '0) |-> wgt_open_q && !out_valid_q);

  // the weights stay open only while the job that opened them solves
  a_weights_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wgt_open_q |-> (state_q == CtlSolve));

  // one count release per weights token with its bank held, counted from the decision
  logic dec_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dec_owed_q <= 1'b0;
    else if (clear_i) dec_owed_q <= 1'b0;
    else if (start_fetch && head.job.bank_held) dec_owed_q <= 1'b1;
    else if (words_done) dec_owed_q <= 1'b0;
  end

  a_dec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    words_done |-> dec_owed_q == job_q.bank_held);

  a_dec_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && ((skip_done && head.job.bank_held) || (words_done && job_q.bank_held)) |=>
      wuse_dec_o);

  a_dec_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && wuse_dec_o |-> $past(
      (skip_done && head.job.bank_held) || (words_done && job_q.bank_held)
  ));

  a_no_dec_unowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !(skip_done && start_fetch) && !(skip_done && words_done));
`endif

endmodule
