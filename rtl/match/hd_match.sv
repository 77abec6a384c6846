module hd_match
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter int unsigned ReadLatency = CbReadLatency,
    localparam int unsigned WordsPerCw = Cfg.NumCh / Cfg.MatchElems,
    localparam int unsigned BankWords = Cfg.BankCodewords * WordsPerCw,
    localparam int unsigned BankAddrW = $clog2(BankWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // rows of Q^H
    input logic qh_valid_i,
    output logic qh_ready_o,
    input hd_job_t qh_job_i,
    input hd_cplx_qh_t [Cfg.NumCh-1:0] qh_row_i,
    // verilator lint_off UNUSEDSIGNAL
    // scoring needs only the row valid flag, which already carries the floor decision on r_kk
    input logic [QrW-1:0] qh_rdiag_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic qh_row_valid_i,
    input logic qh_first_i,
    input logic qh_last_i,

    // codebook read port
    output logic cb_rd_en_o,
    output logic [BankW-1:0] cb_rd_bank_o,
    output logic [BankAddrW-1:0] cb_rd_addr_o,
    input logic [Cfg.AxiDataW-1:0] cb_rd_data_i,
    input logic cb_rd_uncorr_i,

    // codeword fetch
    input logic fetch_valid_i,
    output logic fetch_ready_o,
    input hd_fetch_req_t fetch_i,
    output logic fetch_word_valid_o,
    output hd_cplx16_t [Cfg.MatchElems-1:0] fetch_word_o,
    output logic fetch_word_uncorr_o,
    output logic fetch_word_last_o,

    // scores
    output logic score_valid_o,
    input logic score_ready_i,
    output hd_job_t score_job_o,
    output logic [ScoreW-1:0] score_o,
    output logic score_first_o,
    output logic score_last_o,

    // credit and bank release
    output logic credit_return_o,
    output logic use_dec_o,
    output logic [BankW-1:0] use_dec_bank_o,

    output hd_stage_mon_t stage_mon_o
);

  localparam int unsigned Rows = Cfg.MatchRows;
  localparam int unsigned Elems = Cfg.MatchElems;
  localparam int unsigned RowIdxW = $clog2(Rows);
  localparam int unsigned RowCountW = RowIdxW + 1;
  localparam int unsigned WordIdxW = (WordsPerCw > 1) ? $clog2(WordsPerCw) : 1;
  localparam int unsigned CwIdxW = $clog2(Cfg.BankCodewords);
  localparam int unsigned ChW = NumChW;

  // arithmetic widths
  localparam int unsigned ProdW = QhW + SampleW;
  localparam int unsigned CplxW = ProdW + 1;
  localparam int unsigned LaneLevels = $clog2(Elems);
  localparam int unsigned SumW = CplxW + LaneLevels;
  localparam int unsigned AccW = SumW + $clog2(WordsPerCw);
  localparam int unsigned ScoreShift = 2 * QhW - 4;
  localparam int unsigned SquareDrop = 12;
  localparam int unsigned AccShift = (ScoreShift - SquareDrop) / 2;
  localparam int unsigned HighW = 24;
  localparam int unsigned SquareW = 2 * HighW - 1;
  localparam int unsigned RowLevels = $clog2(Rows);

  // pipeline stages after the request
  localparam int unsigned StData = ReadLatency;
  localparam int unsigned StOperand = StData + 1;
  localparam int unsigned StProduct = StOperand + 1;
  localparam int unsigned StComplex = StProduct + 1;
  localparam int unsigned StLaneSum = StComplex + LaneLevels;
  localparam int unsigned StAccum = StLaneSum + 1;
  localparam int unsigned StSplit = StAccum + 1;
  localparam int unsigned StSquare = StSplit + 1;
  localparam int unsigned StTerm = StSquare + 1;
  localparam int unsigned StMag = StTerm + 1;
  localparam int unsigned StTotal = StMag + RowLevels;
  localparam int unsigned StScore = StTotal + 1;

  // Every score in flight holds a slot of the output FIFO from its request on, because the
  // read pipeline cannot stall. The depth covers the latency at one codeword per cycle.
  localparam int unsigned ScoreDepth = 32;
  localparam int unsigned ReserveW = $clog2(ScoreDepth + 1);
  localparam int unsigned TokenDepth = 4;

  typedef struct packed {
    logic valid;
    logic nodata;
    logic half;
    logic [WordIdxW-1:0] word;
    logic word_last;
    logic cw_first;
    logic cw_last;
    logic ecc;
    logic [Rows-1:0] rows;
  } beat_t;

  typedef struct packed {
    logic [ScoreW-1:0] score;
    logic first;
    logic last;
    logic ecc;
  } score_entry_t;

  typedef logic signed [SampleW-1:0] elem_t;

  // Q buffer
  logic [1:0] full_q;
  logic [1:0] spent_q;
  logic [1:0] full_set;
  logic [1:0] release_half;
  logic fill_half_q;
  logic [RowCountW-1:0] fill_row_q;
  logic fill_open_q;
  logic [1:0][Rows-1:0] row_valid_q;
  hd_job_t [1:0] half_job_q;
  logic [1:0][WordIdxW-1:0] half_last_word_q;
  logic [1:0][CwIdxW-1:0] half_last_cw_q;
  logic [1:0] half_nodata_q;
  logic [1:0][ChW-1:0] half_num_ch_q;
  hd_cplx_qh_t [1:0][Rows-1:0][Cfg.NumCh-1:0] qbuf_q;

  logic fill_fire;
  logic [RowCountW-1:0] fill_row;
  logic [ChW:0] job_words;
  logic [WordIdxW-1:0] job_last_word;

  assign qh_ready_o = !full_q[fill_half_q];
  assign fill_fire  = qh_valid_i && qh_ready_o;
  assign fill_row   = qh_first_i ? '0 : fill_row_q;

  // words per codeword for the job's own N, at least one and at most a full codeword
  always_comb begin
    job_words = ({1'b0, qh_job_i.num_ch} + (ChW + 1)'(Elems - 1)) >> LaneLevels;
    if (job_words == '0) job_last_word = '0;
    else if (job_words > (ChW + 1)'(WordsPerCw)) job_last_word = WordIdxW'(WordsPerCw - 1);
    else job_last_word = WordIdxW'(job_words - 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_half_q      <= 1'b0;
      fill_open_q      <= 1'b0;
      fill_row_q       <= '0;
      row_valid_q      <= '0;
      half_job_q       <= '0;
      half_last_word_q <= '0;
      half_last_cw_q   <= '0;
      half_nodata_q    <= '0;
      half_num_ch_q    <= '0;
    end else if (clear_i) begin
      fill_half_q      <= 1'b0;
      fill_open_q      <= 1'b0;
      fill_row_q       <= '0;
      row_valid_q      <= '0;
      half_job_q       <= '0;
      half_last_word_q <= '0;
      half_last_cw_q   <= '0;
      half_nodata_q    <= '0;
      half_num_ch_q    <= '0;
    end else if (fill_fire) begin
      fill_row_q  <= fill_row + 1'b1;
      fill_open_q <= !qh_last_i;
      if (qh_first_i) row_valid_q[fill_half_q] <= '0;
      if (fill_row < RowCountW'(Rows)) begin
        row_valid_q[fill_half_q][RowIdxW'(fill_row)] <= qh_row_valid_i;
      end
      if (qh_last_i) begin
        half_job_q[fill_half_q] <= qh_job_i;
        half_last_word_q[fill_half_q] <= job_last_word;
        half_last_cw_q[fill_half_q] <= CwIdxW'(qh_job_i.cw_count - 1'b1);
        half_nodata_q[fill_half_q] <= (qh_job_i.fault != FaultNone) || (qh_job_i.cw_count == '0);
        half_num_ch_q[fill_half_q] <= qh_job_i.num_ch;
        fill_half_q <= !fill_half_q;
      end
    end
  end

  // row storage, data only
  always_ff @(posedge clk_i) begin
    if (fill_fire && (fill_row < RowCountW'(Rows))) begin
      qbuf_q[fill_half_q][RowIdxW'(fill_row)] <= qh_row_i;
    end
  end

  always_comb begin
    full_set = '0;
    if (fill_fire && qh_last_i) full_set[fill_half_q] = 1'b1;
  end

  // request sequencing, one word per cycle across job boundaries
  logic score_half_q;
  logic started_q;
  logic fetch_go;
  logic [CwIdxW-1:0] cw_q;
  logic [WordIdxW-1:0] word_q;
  logic [ReserveW-1:0] reserve_q;

  logic half_ready;
  logic token_ready;
  logic issue_fire;
  logic issue_nodata;
  logic issue_word_last;
  logic issue_job_last;
  beat_t issue_beat;
  logic score_fire;
  logic score_pushed;

  assign half_ready = full_q[score_half_q] && !spent_q[score_half_q];
  assign issue_fire = half_ready && (reserve_q < ReserveW'(ScoreDepth)) &&
      (started_q || token_ready) && !fetch_go;
  assign issue_nodata = half_nodata_q[score_half_q];
  assign issue_word_last = issue_nodata || (word_q == half_last_word_q[score_half_q]);
  assign issue_job_last = issue_nodata ||
      (issue_word_last && (cw_q == half_last_cw_q[score_half_q]));

  always_comb begin
    issue_beat = '0;
    issue_beat.valid = issue_fire;
    issue_beat.nodata = issue_nodata;
    issue_beat.half = score_half_q;
    issue_beat.word = word_q;
    issue_beat.word_last = issue_word_last;
    issue_beat.cw_first = issue_nodata || (cw_q == '0);
    issue_beat.cw_last = issue_job_last;
  end

  // codeword fetch, served only where no pass is under way, so it never cuts one
  // A pending fetch goes ahead of the next pass, so it waits for at most the pass in progress.
  hd_fetch_req_t fetch_q;
  logic fetch_pending_q;
  logic [AngleCountW-1:0] fetch_cw_q;
  logic [FetchWordsW-1:0] fetch_word_q;
  logic [FetchWordsW-1:0] fetch_last_word;
  logic [CodeIdxW-1:0] fetch_index;
  logic fetch_word_end;
  logic fetch_end;
  logic [BankAddrW-1:0] fetch_addr;
  logic [BankAddrW-1:0] pass_addr;

  assign fetch_ready_o = !fetch_pending_q;
  assign fetch_go = fetch_pending_q && !started_q;

  always_comb begin
    if (fetch_q.words == '0) begin
      fetch_last_word = '0;
    end else if (32'(fetch_q.words) > WordsPerCw) begin
      fetch_last_word = FetchWordsW'(WordsPerCw - 1);
    end else begin
      fetch_last_word = fetch_q.words - 1'b1;
    end
    fetch_index = '0;
    for (int k = 0; k < WeightsMaxAngles; k++) begin
      if (32'(fetch_cw_q) == k) begin
        fetch_index = fetch_q.index[k];
      end
    end
  end

  assign fetch_word_end = (fetch_word_q == fetch_last_word);
  assign fetch_end = fetch_word_end && ((fetch_cw_q + 1'b1) >= fetch_q.count);
  assign fetch_addr = BankAddrW'(CwIdxW'(fetch_index)) * BankAddrW'(WordsPerCw) +
                      BankAddrW'(fetch_word_q);
  assign pass_addr = BankAddrW'(cw_q) * BankAddrW'(WordsPerCw) + BankAddrW'(word_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q         <= '0;
      fetch_pending_q <= 1'b0;
      fetch_cw_q      <= '0;
      fetch_word_q    <= '0;
    end else if (clear_i) begin
      fetch_pending_q <= 1'b0;
      fetch_cw_q      <= '0;
      fetch_word_q    <= '0;
    end else if (fetch_go) begin
      if (fetch_end) begin
        fetch_pending_q <= 1'b0;
        fetch_cw_q      <= '0;
        fetch_word_q    <= '0;
      end else if (fetch_word_end) begin
        fetch_cw_q   <= fetch_cw_q + 1'b1;
        fetch_word_q <= '0;
      end else begin
        fetch_word_q <= fetch_word_q + 1'b1;
      end
    end else if (fetch_valid_i && fetch_ready_o) begin
      fetch_q         <= fetch_i;
      fetch_pending_q <= 1'b1;
    end
  end

  assign cb_rd_en_o   = (issue_fire && !issue_nodata) || fetch_go;
  assign cb_rd_bank_o = fetch_go ? fetch_q.bank : half_job_q[score_half_q].bank;
  assign cb_rd_addr_o = fetch_go ? fetch_addr : pass_addr;

  // fetched words, decoded by the bank and passed on without back-pressure
  logic [ReadLatency:1] fetch_read_q;
  logic [ReadLatency:1] fetch_read_last_q;
  logic fetch_word_valid_q;
  logic fetch_word_last_q;
  logic fetch_word_uncorr_q;
  hd_cplx16_t [Elems-1:0] fetch_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_read_q        <= '0;
      fetch_read_last_q   <= '0;
      fetch_word_valid_q  <= 1'b0;
      fetch_word_last_q   <= 1'b0;
      fetch_word_uncorr_q <= 1'b0;
    end else if (clear_i) begin
      fetch_read_q        <= '0;
      fetch_read_last_q   <= '0;
      fetch_word_valid_q  <= 1'b0;
      fetch_word_last_q   <= 1'b0;
      fetch_word_uncorr_q <= 1'b0;
    end else begin
      fetch_read_q        <= {fetch_read_q[ReadLatency-1:1], fetch_go};
      fetch_read_last_q   <= {fetch_read_last_q[ReadLatency-1:1], fetch_go && fetch_end};
      fetch_word_valid_q  <= fetch_read_q[ReadLatency];
      fetch_word_last_q   <= fetch_read_q[ReadLatency] && fetch_read_last_q[ReadLatency];
      fetch_word_uncorr_q <= fetch_read_q[ReadLatency] && cb_rd_uncorr_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_read_q[ReadLatency]) begin
      fetch_data_q <= cb_rd_data_i[Elems*2*SampleW-1:0];
    end
  end

  assign fetch_word_valid_o  = fetch_word_valid_q;
  assign fetch_word_o        = fetch_data_q;
  assign fetch_word_uncorr_o = fetch_word_uncorr_q;
  assign fetch_word_last_o   = fetch_word_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      score_half_q <= 1'b0;
      started_q    <= 1'b0;
      cw_q         <= '0;
      word_q       <= '0;
      reserve_q    <= '0;
    end else if (clear_i) begin
      score_half_q <= 1'b0;
      started_q    <= 1'b0;
      cw_q         <= '0;
      word_q       <= '0;
      reserve_q    <= '0;
    end else begin
      if (issue_fire) begin
        if (issue_job_last) begin
          score_half_q <= !score_half_q;
          started_q <= 1'b0;
          cw_q <= '0;
          word_q <= '0;
        end else if (issue_word_last) begin
          started_q <= 1'b1;
          cw_q <= cw_q + 1'b1;
          word_q <= '0;
        end else begin
          started_q <= 1'b1;
          word_q <= word_q + 1'b1;
        end
      end
      reserve_q <= reserve_q + ReserveW'(issue_fire && issue_word_last) - ReserveW'(score_fire);
    end
  end

  // half ownership, released once the operands of its last word are taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q  <= '0;
      spent_q <= '0;
    end else if (clear_i) begin
      full_q  <= '0;
      spent_q <= '0;
    end else begin
      full_q  <= (full_q & ~release_half) | full_set;
      spent_q <= spent_q & ~release_half;
      if (issue_fire && issue_job_last) spent_q[score_half_q] <= 1'b1;
    end
  end

  // beat control through the pipeline
  beat_t [StScore:1] ctrl_q;
  logic ecc_q;
  logic ecc_now;
  logic data_valid;
  logic data_nodata;
  logic data_half;
  logic [WordIdxW-1:0] data_word;

  assign data_valid = ctrl_q[StData].valid;
  assign data_nodata = ctrl_q[StData].nodata;
  assign data_half = ctrl_q[StData].half;
  assign data_word = ctrl_q[StData].word;
  assign ecc_now = (cb_rd_uncorr_i && !data_nodata) ||
      (ecc_q && !(ctrl_q[StData].cw_first && (data_word == '0)));

  always_comb begin
    release_half = '0;
    if (data_valid && ctrl_q[StData].cw_last && ctrl_q[StData].word_last) begin
      release_half[data_half] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      ecc_q  <= 1'b0;
    end else if (clear_i) begin
      ctrl_q <= '0;
      ecc_q  <= 1'b0;
    end else begin
      ctrl_q[1] <= issue_beat;
      for (int s = 2; s <= StScore; s++) ctrl_q[s] <= ctrl_q[s-1];
      if (data_valid) begin
        ecc_q <= ecc_now;
        ctrl_q[StOperand].ecc <= ecc_now;
        ctrl_q[StOperand].rows <= data_nodata ? '0 : row_valid_q[data_half];
      end
    end
  end

  // operands, elements past the job's N are zeroed
  logic signed [QhW-1:0] qh_re_q[Rows][Elems];
  logic signed [QhW-1:0] qh_im_q[Rows][Elems];
  elem_t cw_re_q[Elems];
  elem_t cw_im_q[Elems];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Elems; e++) begin
      if ((ChW + 1)'(int'(data_word) * Elems + e) < {1'b0, half_num_ch_q[data_half]}) begin
        cw_re_q[e] <= cb_rd_data_i[32*e+:16];
        cw_im_q[e] <= cb_rd_data_i[32*e+16+:16];
      end else begin
        cw_re_q[e] <= '0;
        cw_im_q[e] <= '0;
      end
      for (int k = 0; k < Rows; k++) begin
        qh_re_q[k][e] <= qbuf_q[data_half][k][int'(data_word)*Elems+e].re;
        qh_im_q[k][e] <= qbuf_q[data_half][k][int'(data_word)*Elems+e].im;
      end
    end
  end

  // partial products
  logic signed [ProdW-1:0] prod_rr_q[Rows][Elems];
  logic signed [ProdW-1:0] prod_ii_q[Rows][Elems];
  logic signed [ProdW-1:0] prod_ri_q[Rows][Elems];
  logic signed [ProdW-1:0] prod_ir_q[Rows][Elems];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Rows; k++) begin
      for (int e = 0; e < Elems; e++) begin
        prod_rr_q[k][e] <= qh_re_q[k][e] * cw_re_q[e];
        prod_ii_q[k][e] <= qh_im_q[k][e] * cw_im_q[e];
        prod_ri_q[k][e] <= qh_re_q[k][e] * cw_im_q[e];
        prod_ir_q[k][e] <= qh_im_q[k][e] * cw_re_q[e];
      end
    end
  end

  // complex products and the lane tree, level 0 holds the products
  logic signed [SumW-1:0] lane_re_q[LaneLevels+1][Rows][Elems];
  logic signed [SumW-1:0] lane_im_q[LaneLevels+1][Rows][Elems];

  logic signed [CplxW-1:0] cplx_re[Rows][Elems];
  logic signed [CplxW-1:0] cplx_im[Rows][Elems];

  for (genvar k = 0; k < Rows; k++) begin : g_cplx_row
    for (genvar e = 0; e < Elems; e++) begin : g_cplx_elem
      hd_add_split #(
          .Width(CplxW)
      ) u_re (
          .a_i    (CplxW'(prod_rr_q[k][e])),
          .b_i    (~CplxW'(prod_ii_q[k][e])),
          .carry_i(1'b1),
          .sum_o  (cplx_re[k][e])
      );

      hd_add_split #(
          .Width(CplxW)
      ) u_im (
          .a_i    (CplxW'(prod_ri_q[k][e])),
          .b_i    (CplxW'(prod_ir_q[k][e])),
          .carry_i(1'b0),
          .sum_o  (cplx_im[k][e])
      );
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Rows; k++) begin
      for (int e = 0; e < Elems; e++) begin
        lane_re_q[0][k][e] <= SumW'(cplx_re[k][e]);
        lane_im_q[0][k][e] <= SumW'(cplx_im[k][e]);
      end
    end
  end

  for (genvar l = 1; l <= LaneLevels; l++) begin : g_lane_level
    for (genvar k = 0; k < Rows; k++) begin : g_lane_row
      for (genvar e = 0; e < Elems; e++) begin : g_lane_elem
        if (e < (Elems >> l)) begin : g_sum
          logic [SumW-1:0] sum_re;
          logic [SumW-1:0] sum_im;

          hd_add_split #(
              .Width(SumW)
          ) u_re (
              .a_i    (lane_re_q[l-1][k][2*e]),
              .b_i    (lane_re_q[l-1][k][2*e+1]),
              .carry_i(1'b0),
              .sum_o  (sum_re)
          );

          hd_add_split #(
              .Width(SumW)
          ) u_im (
              .a_i    (lane_im_q[l-1][k][2*e]),
              .b_i    (lane_im_q[l-1][k][2*e+1]),
              .carry_i(1'b0),
              .sum_o  (sum_im)
          );

          always_ff @(posedge clk_i) begin
            lane_re_q[l][k][e] <= sum_re;
            lane_im_q[l][k][e] <= sum_im;
          end
        end else begin : g_idle
          always_ff @(posedge clk_i) begin
            lane_re_q[l][k][e] <= '0;
            lane_im_q[l][k][e] <= '0;
          end
        end
      end
    end
  end

  // accumulation over the words of a codeword
  logic signed [AccW-1:0] acc_re_q[Rows];
  logic signed [AccW-1:0] acc_im_q[Rows];

  for (genvar k = 0; k < Rows; k++) begin : g_acc
    logic [AccW-1:0] base_re;
    logic [AccW-1:0] base_im;
    logic [AccW-1:0] next_re;
    logic [AccW-1:0] next_im;

    assign base_re = (ctrl_q[StLaneSum].word == '0) ? '0 : acc_re_q[k];
    assign base_im = (ctrl_q[StLaneSum].word == '0) ? '0 : acc_im_q[k];

    hd_add_split #(
        .Width(AccW)
    ) u_re (
        .a_i    (base_re),
        .b_i    (AccW'(lane_re_q[LaneLevels][k][0])),
        .carry_i(1'b0),
        .sum_o  (next_re)
    );

    hd_add_split #(
        .Width(AccW)
    ) u_im (
        .a_i    (base_im),
        .b_i    (AccW'(lane_im_q[LaneLevels][k][0])),
        .carry_i(1'b0),
        .sum_o  (next_im)
    );

    always_ff @(posedge clk_i) begin
      acc_re_q[k] <= next_re;
      acc_im_q[k] <= next_im;
    end
  end

  // Score scale. A unit row of Q^H has norm 2^(QhW-3), and the score of a row is
  // |acc|^2 / 2^ScoreShift, which keeps the score of a unit row at |u^H a|^2 / 4 whatever
  // QhW is. Each accumulator is split into acc = high * 2^AccShift + low, with high saturated
  // to 24 bits, so that high^2 lies 12 bits below the score LSB, and |acc|^2 is taken as
  // high^2 * 2^(2 AccShift) + 2 * high * low * 2^AccShift. That leaves out only low^2, below
  // 2^-12 of a score LSB. Both terms are rounded to a quarter LSB, so the score is the sum
  // of |acc_k|^2 / 2^ScoreShift over the valid rows to within half an LSB per row. A unit row
  // against a codeword of 16 full-scale elements lands just below 2^32.
  localparam int unsigned FracBits = 2;
  localparam int unsigned SquareShift = SquareDrop - FracBits;
  localparam int unsigned CrossShift = ScoreShift - AccShift - 1 - FracBits;
  localparam int unsigned CrossW = HighW + AccShift + 1;
  localparam int unsigned TermW = SquareW - SquareShift + 1;
  localparam int unsigned MagW = TermW + 1;
  localparam int unsigned TotalW = MagW + RowLevels;
  localparam logic signed [TotalW-1:0] ScoreMax = {{(TotalW - ScoreW) {1'b0}}, {ScoreW{1'b1}}};

  logic signed [ HighW-1:0] high_re_q[Rows];
  logic signed [ HighW-1:0] high_im_q[Rows];
  logic signed [AccShift:0] low_re_q [Rows];
  logic signed [AccShift:0] low_im_q [Rows];

  function automatic logic signed [HighW-1:0] high_part(logic signed [AccW-AccShift-1:0] shifted);
    if (shifted > (AccW - AccShift)'((1 << (HighW - 1)) - 1)) begin
      return {1'b0, {(HighW - 1) {1'b1}}};
    end else if (shifted < -(AccW - AccShift)'(1 << (HighW - 1))) begin
      return {1'b1, {(HighW - 1) {1'b0}}};
    end
    return HighW'(shifted);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Rows; k++) begin
      high_re_q[k] <= high_part(acc_re_q[k][AccW-1:AccShift]);
      high_im_q[k] <= high_part(acc_im_q[k][AccW-1:AccShift]);
      low_re_q[k]  <= {1'b0, acc_re_q[k][AccShift-1:0]};
      low_im_q[k]  <= {1'b0, acc_im_q[k][AccShift-1:0]};
    end
  end

  // squares and cross products, each with its rounding constant
  logic [SquareW-1:0] square_re_q[Rows];
  logic [SquareW-1:0] square_im_q[Rows];
  logic signed [CrossW-1:0] cross_re_q[Rows];
  logic signed [CrossW-1:0] cross_im_q[Rows];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Rows; k++) begin
      square_re_q[k] <= SquareW'(high_re_q[k] * high_re_q[k]) + SquareW'(1 << (SquareShift - 1));
      square_im_q[k] <= SquareW'(high_im_q[k] * high_im_q[k]) + SquareW'(1 << (SquareShift - 1));
      cross_re_q[k]  <= CrossW'(high_re_q[k] * low_re_q[k]) + CrossW'(1 << (CrossShift - 1));
      cross_im_q[k]  <= CrossW'(high_im_q[k] * low_im_q[k]) + CrossW'(1 << (CrossShift - 1));
    end
  end

  // terms in quarter LSBs
  logic signed [TermW-1:0] term_re_q[Rows];
  logic signed [TermW-1:0] term_im_q[Rows];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Rows; k++) begin
      term_re_q[k] <= TermW'(square_re_q[k] >> SquareShift) + TermW'(cross_re_q[k] >>> CrossShift);
      term_im_q[k] <= TermW'(square_im_q[k] >> SquareShift) + TermW'(cross_im_q[k] >>> CrossShift);
    end
  end

  // magnitudes of the valid rows and the row tree, level 0 holds the magnitudes
  logic signed [TotalW-1:0] row_sum_q[RowLevels+1][Rows];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Rows; k++) begin
      if (ctrl_q[StTerm].rows[k]) begin
        row_sum_q[0][k] <= TotalW'(term_re_q[k]) + TotalW'(term_im_q[k]);
      end else begin
        row_sum_q[0][k] <= '0;
      end
    end
    for (int l = 1; l <= RowLevels; l++) begin
      for (int k = 0; k < Rows; k++) begin
        if (k < (Rows >> l)) row_sum_q[l][k] <= row_sum_q[l-1][2*k] + row_sum_q[l-1][2*k+1];
        else row_sum_q[l][k] <= '0;
      end
    end
  end

  // A term can come out a quarter LSB below zero when the accumulator is near zero, so the
  // rounded total is clamped at both ends.
  logic [ScoreW-1:0] score_q;

  always_ff @(posedge clk_i) begin
    logic signed [TotalW-1:0] rounded;
    rounded = (row_sum_q[RowLevels][0] + TotalW'(1 << (FracBits - 1))) >>> FracBits;
    if (rounded < 0) score_q <= '0;
    else if (rounded > ScoreMax) score_q <= '1;
    else score_q <= ScoreW'(rounded);
  end

  // output FIFO and job tokens
  score_entry_t score_in;
  score_entry_t score_head;
  logic score_in_ready;
  logic score_out_valid;
  logic [$clog2(ScoreDepth+1)-1:0] score_count;
  hd_job_t token_head;
  logic token_out_valid;
  logic [$clog2(TokenDepth+1)-1:0] token_count;

  assign score_pushed = ctrl_q[StScore].valid && ctrl_q[StScore].word_last;

  always_comb begin
    score_in.score = score_q;
    score_in.first = ctrl_q[StScore].cw_first;
    score_in.last  = ctrl_q[StScore].cw_last;
    score_in.ecc   = ctrl_q[StScore].ecc;
  end

  hd_fifo #(
      .T    (score_entry_t),
      .Depth(ScoreDepth)
  ) u_score_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (score_pushed),
      .in_ready_o (score_in_ready),
      .in_data_i  (score_in),
      .out_valid_o(score_out_valid),
      .out_ready_i(score_ready_i && token_out_valid),
      .out_data_o (score_head),
      .count_o    (score_count)
  );

  hd_fifo #(
      .T    (hd_job_t),
      .Depth(TokenDepth)
  ) u_token_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (issue_fire && !started_q),
      .in_ready_o (token_ready),
      .in_data_i  (half_job_q[score_half_q]),
      .out_valid_o(token_out_valid),
      .out_ready_i(score_fire && score_head.last),
      .out_data_o (token_head),
      .count_o    (token_count)
  );

  assign score_valid_o = score_out_valid && token_out_valid;
  assign score_fire = score_valid_o && score_ready_i;
  assign score_o = score_head.score;
  assign score_first_o = score_head.first;
  assign score_last_o = score_head.last;

  always_comb begin
    score_job_o = token_head;
    if (score_head.ecc && (token_head.fault == FaultNone)) score_job_o.fault = FaultEccUncorr;
  end

  // credit and bank release pulses
  logic credit_q;
  logic use_dec_q;
  logic [BankW-1:0] use_dec_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q       <= 1'b0;
      use_dec_q      <= 1'b0;
      use_dec_bank_q <= '0;
    end else if (clear_i) begin
      credit_q       <= 1'b0;
      use_dec_q      <= 1'b0;
      use_dec_bank_q <= '0;
    end else begin
      credit_q <= issue_fire && !started_q;
      use_dec_q <= score_fire && score_head.last && token_head.bank_held && !token_head.weights;
      use_dec_bank_q <= token_head.bank;
    end
  end

  assign credit_return_o = credit_q;
  assign use_dec_o = use_dec_q;
  assign use_dec_bank_o = use_dec_bank_q;

  // stage monitor
  logic pipe_busy;

  always_comb begin
    pipe_busy = 1'b0;
    for (int s = 1; s <= StScore; s++) pipe_busy |= ctrl_q[s].valid;
  end

  assign stage_mon_o.busy  = (full_q != '0) || fill_open_q || pipe_busy || (score_count != '0) ||
                             fetch_pending_q || (fetch_read_q != '0) || fetch_word_valid_q;
  assign stage_mon_o.moved = fill_fire || score_fire || fetch_word_valid_q;

`ifndef SYNTHESIS
  // cycles since hd_peak last refused a score, saturating
  logic [ReserveW-1:0] accept_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) accept_run_q <= '0;
    else if (!score_ready_i) accept_run_q <= '0;
    else if (accept_run_q != ReserveW'(ScoreDepth)) accept_run_q <= accept_run_q + 1'b1;
  end

  a_qh_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && qh_valid_i && !qh_ready_o |=> qh_valid_i && $stable(
      qh_first_i
  ) && $stable(
      qh_last_i
  ));

  a_qh_payload_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && qh_valid_i && !qh_ready_o |=> $stable(
      qh_job_i
  ) && $stable(
      qh_row_i
  ) && $stable(
      qh_row_valid_i
  ));

  a_score_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && score_valid_o && !score_ready_i |=> $stable(
      score_job_o
  ));

  a_token_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issue_fire && !started_q |-> token_ready);

  a_score_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && score_valid_o && !score_ready_i |=> score_valid_o && $stable(
      score_o
  ) && $stable(
      score_first_o
  ) && $stable(
      score_last_o
  ));

  // the fetch's own cycles are the only exemption
  a_no_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    half_ready && (accept_run_q == ReserveW'(ScoreDepth)) && token_ready && !fetch_go
    |-> issue_fire);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    score_pushed |-> score_in_ready);

  a_reserve_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    reserve_q <= ReserveW'(ScoreDepth) && reserve_q >= ReserveW'(score_count));

  a_token_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    score_out_valid |-> token_out_valid);

  a_rows_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_fire |-> fill_row < RowCountW'(Rows) || (qh_job_i.fault != FaultNone));

  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) (full_set & full_q) == '0);

  a_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (release_half & ~spent_q) == '0);

  // bank, fault and read count of the filled halves in fill order, kept apart from
  // half_job_q for the read checks
  localparam int unsigned ReadCountW = CwIdxW + WordIdxW + 2;

  logic [3:0][BankW-1:0] fill_bank_q;
  logic [3:0] fill_poisoned_q;
  logic [3:0][ReadCountW-1:0] fill_reads_q;
  logic [1:0] fill_bank_wr_q;
  logic [1:0] fill_bank_rd_q;
  logic [ReadCountW-1:0] job_reads_q;
  int unsigned fill_words;

  // words per codeword for the job's N, rounded up and kept within one to WordsPerCw
  always_comb begin
    fill_words = (int'(qh_job_i.num_ch) + Elems - 1) / Elems;
    if (fill_words < 1) fill_words = 1;
    if (fill_words > WordsPerCw) fill_words = WordsPerCw;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_bank_q     <= '0;
      fill_poisoned_q <= '0;
      fill_reads_q    <= '0;
      fill_bank_wr_q  <= '0;
      fill_bank_rd_q  <= '0;
      job_reads_q     <= '0;
    end else if (clear_i) begin
      fill_bank_wr_q <= '0;
      fill_bank_rd_q <= '0;
      job_reads_q    <= '0;
    end else begin
      if (fill_fire && qh_last_i) begin
        fill_bank_q[fill_bank_wr_q] <= qh_job_i.bank;
        fill_poisoned_q[fill_bank_wr_q] <= qh_job_i.fault != FaultNone;
        fill_reads_q[fill_bank_wr_q] <= ReadCountW'(int'(qh_job_i.cw_count) * fill_words);
        fill_bank_wr_q <= fill_bank_wr_q + 1'b1;
      end
      if (issue_fire && issue_job_last) begin
        fill_bank_rd_q <= fill_bank_rd_q + 1'b1;
        job_reads_q <= '0;
      end else if (cb_rd_en_o && !fetch_go) begin
        job_reads_q <= job_reads_q + 1'b1;
      end
    end
  end

  a_read_own_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    cb_rd_en_o && !fetch_go |-> (fill_bank_wr_q != fill_bank_rd_q) &&
      (cb_rd_bank_o == fill_bank_q[fill_bank_rd_q]));

  a_no_read_poisoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    cb_rd_en_o && !fetch_go |-> !fill_poisoned_q[fill_bank_rd_q]);

  // an uncorrectable word does not cut the pass short
  a_reads_every_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issue_fire && issue_job_last |->
      job_reads_q + ReadCountW'(cb_rd_en_o && !fetch_go) ==
        (fill_poisoned_q[fill_bank_rd_q] ? '0 : fill_reads_q[fill_bank_rd_q]));

  a_fetch_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && fetch_valid_i && !fetch_ready_o |=> fetch_valid_i && $stable(
      fetch_i
  ));

  a_fetch_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fetch_valid_i |-> (fetch_i.count != '0) && (32'(fetch_i.count) <= Cfg.NumAngles) &&
      (fetch_i.words != '0) && (32'(fetch_i.words) <= WordsPerCw));

  a_fetch_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fetch_go |-> 32'(fetch_index) < Cfg.BankCodewords);

  a_fetch_not_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fetch_go |-> !started_q && !issue_fire);

  a_fetch_words_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fetch_go |-> 32'(fetch_cw_q) < Cfg.NumAngles);

  // passes that ended while a fetch waited, at most the one under way
  logic [1:0] fetch_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_waited_q <= '0;
    end else if (clear_i || !fetch_pending_q || fetch_go) begin
      fetch_waited_q <= '0;
    end else if (issue_fire && issue_job_last && (fetch_waited_q != '1)) begin
      fetch_waited_q <= fetch_waited_q + 1'b1;
    end
  end

  a_fetch_waits_one_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fetch_waited_q <= 2'd1);

  a_fetch_word_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fetch_read_q[ReadLatency] |-> !ctrl_q[StData].valid);

  a_tokens_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) token_count <= ($clog2(
      TokenDepth + 1
  ))'(TokenDepth));
`endif

endmodule
