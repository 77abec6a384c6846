module hd_peak
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // scores
    input logic score_valid_i,
    output logic score_ready_o,
    input hd_job_t score_job_i,
    input logic [ScoreW-1:0] score_i,
    input logic score_first_i,
    input logic score_last_i,

    // results
    output logic result_valid_o,
    input logic result_ready_i,
    output hd_job_t result_job_o,
    output hd_peak_t [Cfg.NumAngles-1:0] result_peaks_o,
    output logic [AngleCountW-1:0] result_count_o,

    output hd_stage_mon_t stage_mon_o
);

  localparam int unsigned NumPeaks = Cfg.NumAngles;
  localparam int unsigned Codewords = Cfg.BankCodewords;
  localparam int unsigned IdxW = $clog2(Codewords);
  localparam int unsigned LenW = IdxW + 1;
  localparam int unsigned RamWords = 2 * Codewords;
  localparam int unsigned RamAddrW = $clog2(RamWords);
  localparam int unsigned FracW = 16;
  localparam int unsigned DivW = ScoreW + 2;
  localparam int unsigned QuotW = 16;
  localparam int unsigned ResultDepth = 2;
  localparam logic signed [15:0] HalfStep = 16'sd16384;

  typedef struct packed {
    hd_job_t job;
    logic [LenW-1:0] length;
    logic [ScoreW-1:0] max;
  } half_info_t;

  typedef struct packed {
    logic [IdxW-1:0]   first;
    logic [IdxW-1:0]   last;
    logic [ScoreW-1:0] value;
    logic [ScoreW-1:0] left;
    logic [ScoreW-1:0] right;
  } run_t;

  typedef struct packed {
    logic [IdxW-1:0] index;
    logic [ScoreW-1:0] score;
    logic [ScoreW:0] curve;
    logic [ScoreW-1:0] spread;
    logic left_higher;
    logic interp;
    logic signed [15:0] offset;
    logic edge_flag;
  } cand_t;

  typedef struct packed {
    hd_job_t job;
    hd_peak_t [NumPeaks-1:0] peaks;
    logic [AngleCountW-1:0] count;
  } result_t;

  typedef enum logic [2:0] {
    ScanIdle,
    ScanThresh,
    ScanRead,
    ScanDrain,
    ScanPrep,
    ScanDivide,
    ScanPush
  } scan_state_e;

  // fill side
  logic [1:0] full_q;
  logic [1:0] full_set;
  logic [1:0] full_clr;
  logic fill_half_q;
  logic fill_active_q;
  logic [LenW-1:0] fill_idx_q;
  logic [ScoreW-1:0] fill_max_q;
  half_info_t [1:0] info_q;

  logic fill_fire;
  logic [LenW-1:0] fill_pos;
  logic [ScoreW-1:0] fill_max_next;

  assign score_ready_o = !full_q[fill_half_q];
  assign fill_fire = score_valid_i && score_ready_o;
  assign fill_pos = score_first_i ? '0 : fill_idx_q;
  assign fill_max_next = (score_first_i || (score_i > fill_max_q)) ? score_i : fill_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_half_q   <= 1'b0;
      fill_active_q <= 1'b0;
      fill_idx_q    <= '0;
      fill_max_q    <= '0;
      info_q        <= '0;
    end else if (clear_i) begin
      fill_half_q   <= 1'b0;
      fill_active_q <= 1'b0;
      fill_idx_q    <= '0;
      fill_max_q    <= '0;
      info_q        <= '0;
    end else if (fill_fire) begin
      fill_idx_q <= fill_pos + 1'b1;
      fill_max_q <= fill_max_next;
      fill_active_q <= !score_last_i;
      if (score_last_i) begin
        info_q[fill_half_q] <= '{job: score_job_i, length: fill_pos + 1'b1, max: fill_max_next};
        fill_half_q <= !fill_half_q;
      end
    end
  end

  always_comb begin
    full_set = '0;
    if (fill_fire && score_last_i) full_set[fill_half_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
    end else if (clear_i) begin
      full_q <= '0;
    end else begin
      full_q <= (full_q & ~full_clr) | full_set;
    end
  end

  // score buffer
  logic ram_we;
  logic [RamAddrW-1:0] ram_waddr;
  logic ram_re;
  logic [RamAddrW-1:0] ram_raddr;
  logic [ScoreW-1:0] ram_rdata;

  assign ram_we = fill_fire && (fill_pos < LenW'(Codewords));
  assign ram_waddr = {fill_half_q, fill_pos[IdxW-1:0]};

  hd_ram_1r1w #(
      .Words(RamWords),
      .Width(ScoreW)
  ) u_score_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(score_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // scan control
  scan_state_e state_q;
  logic scan_half_q;
  hd_job_t scan_job_q;
  logic [IdxW-1:0] scan_last_q;
  logic [ScoreW-1:0] scan_max_q;
  logic [FracW-1:0] scan_frac_q;
  logic [AngleCountW-1:0] scan_limit_q;
  logic [ScoreW-1:0] thresh_q;
  logic [IdxW-1:0] rd_idx_q;

  logic rd_valid_q;
  logic [IdxW-1:0] rd_pos_q;
  logic rd_last_q;

  logic raw_valid_q;
  run_t raw_q;

  logic cand_valid_q;
  cand_t cand_q;

  logic [NumPeaks-1:0] list_valid_q;
  cand_t [NumPeaks-1:0] list_q;

  logic [NumPeaks-1:0] div_pending_q;
  logic [NumPeaks-1:0] div_running_q;
  logic [NumPeaks-1:0] div_negative_q;
  logic [NumPeaks-1:0][DivW-1:0] div_num_q;
  logic [NumPeaks-1:0][DivW-1:0] div_den_q;
  logic [NumPeaks-1:0] div_in_ready;
  logic [NumPeaks-1:0] div_out_valid;
  logic [NumPeaks-1:0][QuotW-1:0] div_quot;

  half_info_t next_info;
  logic skip_job;
  logic [AngleCountW-1:0] angle_limit;
  logic [ScoreW-1:0] thresh_value;
  logic pipe_busy;

  logic result_push;
  logic result_in_ready;
  result_t result_in;
  result_t result_out;
  logic [$clog2(ResultDepth+1)-1:0] result_fill;

  assign next_info = info_q[scan_half_q];
  assign skip_job = (next_info.job.fault != FaultNone) || (next_info.job.rank == '0) ||
      (next_info.job.num_angles == '0);
  assign angle_limit = (next_info.job.num_angles > AngleCountW'(NumPeaks)) ? AngleCountW'(NumPeaks) :
      next_info.job.num_angles;
  assign thresh_value = ScoreW'(((ScoreW + FracW)'(scan_max_q) * scan_frac_q) >> FracW);
  assign pipe_busy = rd_valid_q || raw_valid_q || cand_valid_q;

  assign ram_re = (state_q == ScanRead);
  assign ram_raddr = {scan_half_q, rd_idx_q};

  always_comb begin
    full_clr = '0;
    if ((state_q == ScanIdle) && full_q[scan_half_q] && skip_job) full_clr[scan_half_q] = 1'b1;
    if ((state_q == ScanRead) && (rd_idx_q == scan_last_q)) full_clr[scan_half_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ScanIdle;
      scan_half_q  <= 1'b0;
      scan_job_q   <= '0;
      scan_last_q  <= '0;
      scan_max_q   <= '0;
      scan_frac_q  <= '0;
      scan_limit_q <= '0;
      thresh_q     <= '0;
      rd_idx_q     <= '0;
    end else if (clear_i) begin
      state_q      <= ScanIdle;
      scan_half_q  <= 1'b0;
      scan_job_q   <= '0;
      scan_last_q  <= '0;
      scan_max_q   <= '0;
      scan_frac_q  <= '0;
      scan_limit_q <= '0;
      thresh_q     <= '0;
      rd_idx_q     <= '0;
    end else begin
      unique case (state_q)
        ScanIdle: begin
          if (full_q[scan_half_q]) begin
            scan_job_q <= next_info.job;
            scan_last_q <= IdxW'(next_info.length - 1'b1);
            scan_max_q <= next_info.max;
            scan_frac_q <= next_info.job.thr_frac;
            scan_limit_q <= angle_limit;
            rd_idx_q <= '0;
            if (skip_job) begin
              scan_half_q <= !scan_half_q;
              state_q <= ScanPush;
            end else begin
              state_q <= ScanThresh;
            end
          end
        end

        ScanThresh: begin
          thresh_q <= thresh_value;
          state_q  <= ScanRead;
        end

        ScanRead: begin
          rd_idx_q <= rd_idx_q + 1'b1;
          if (rd_idx_q == scan_last_q) begin
            scan_half_q <= !scan_half_q;
            state_q <= ScanDrain;
          end
        end

        ScanDrain: begin
          if (!pipe_busy) state_q <= ScanPrep;
        end

        ScanPrep: begin
          state_q <= ScanDivide;
        end

        ScanDivide: begin
          if ((div_pending_q == '0) && (div_running_q == '0)) state_q <= ScanPush;
        end

        ScanPush: begin
          if (result_in_ready) state_q <= ScanIdle;
        end

        default: state_q <= ScanIdle;
      endcase
    end
  end

  // run tracking over the read stream
  logic [ScoreW-1:0] run_value_q;
  logic [IdxW-1:0] run_first_q;
  logic run_left_lower_q;
  logic [ScoreW-1:0] run_left_q;

  logic rd_differs;
  logic rd_lower;
  logic raw_valid;
  run_t raw;

  assign rd_differs = (ram_rdata != run_value_q);
  assign rd_lower   = (ram_rdata < run_value_q);

  // A run is closed by the first differing score or by the end of the curve. Both cannot
  // qualify in one cycle, because the old run needs a lower score after it and the new
  // final run needs a higher one, so one candidate per cycle is enough.
  always_comb begin
    raw_valid = 1'b0;
    raw = '{
        first: run_first_q,
        last: rd_pos_q - 1'b1,
        value: run_value_q,
        left: run_left_q,
        right: ram_rdata
    };
    if (rd_valid_q) begin
      if (rd_pos_q == '0) begin
        raw_valid = rd_last_q;
        raw = '{first: '0, last: '0, value: ram_rdata, left: '0, right: '0};
      end else if (rd_differs) begin
        if (run_left_lower_q && rd_lower) begin
          raw_valid = 1'b1;
        end else if (rd_last_q && !rd_lower) begin
          raw_valid = 1'b1;
          raw = '{
              first: rd_pos_q,
              last: rd_pos_q,
              value: ram_rdata,
              left: run_value_q,
              right: '0
          };
        end
      end else if (rd_last_q) begin
        raw_valid = run_left_lower_q;
        raw.last  = rd_pos_q;
        raw.right = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q       <= 1'b0;
      rd_pos_q         <= '0;
      rd_last_q        <= 1'b0;
      run_value_q      <= '0;
      run_first_q      <= '0;
      run_left_lower_q <= 1'b0;
      run_left_q       <= '0;
      raw_valid_q      <= 1'b0;
      raw_q            <= '0;
    end else if (clear_i) begin
      rd_valid_q       <= 1'b0;
      rd_pos_q         <= '0;
      rd_last_q        <= 1'b0;
      run_value_q      <= '0;
      run_first_q      <= '0;
      run_left_lower_q <= 1'b0;
      run_left_q       <= '0;
      raw_valid_q      <= 1'b0;
      raw_q            <= '0;
    end else begin
      rd_valid_q  <= ram_re;
      rd_pos_q    <= rd_idx_q;
      rd_last_q   <= ram_re && (rd_idx_q == scan_last_q);
      raw_valid_q <= raw_valid;
      raw_q       <= raw;
      if (rd_valid_q && ((rd_pos_q == '0) || rd_differs)) begin
        run_value_q      <= ram_rdata;
        run_first_q      <= rd_pos_q;
        run_left_lower_q <= (rd_pos_q == '0) || !rd_lower;
        run_left_q       <= run_value_q;
      end
    end
  end

  // candidate classification
  logic [IdxW-1:0] raw_centre;
  logic raw_single;
  logic raw_even;
  logic raw_edge;
  cand_t cand;

  assign raw_centre = IdxW'(({1'b0, raw_q.first} + {1'b0, raw_q.last}) >> 1);
  assign raw_single = (raw_q.first == raw_q.last);
  assign raw_even   = raw_q.first[0] ^ raw_q.last[0];
  assign raw_edge   = (raw_centre == '0) || (raw_centre == scan_last_q);

  always_comb begin
    cand.index = raw_centre;
    cand.score = raw_q.value;
    // divider operands straight from the neighbours, to keep subtractions out of the prep cycle
    cand.curve = {raw_q.value, 1'b0} - {1'b0, raw_q.left} - {1'b0, raw_q.right};
    cand.left_higher = (raw_q.left > raw_q.right);
    cand.spread = cand.left_higher ? raw_q.left - raw_q.right : raw_q.right - raw_q.left;
    cand.interp = raw_single && !raw_edge;
    cand.edge_flag = raw_edge;
    cand.offset = (raw_even && !raw_edge) ? HalfStep : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
    end else if (clear_i) begin
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
    end else begin
      cand_valid_q <= raw_valid_q && (raw_q.value >= thresh_q);
      cand_q       <= cand;
    end
  end

  // top-k insertion, ties keep the earlier and lower index ahead
  logic  [NumPeaks-1:0] keeps_place;
  logic  [NumPeaks-1:0] above_keeps;
  logic  [NumPeaks-1:0] above_valid;
  cand_t [NumPeaks-1:0] above;

  always_comb begin
    for (int j = 0; j < NumPeaks; j++) begin
      keeps_place[j] = list_valid_q[j] && (list_q[j].score >= cand_q.score);
    end
    above_keeps = {keeps_place[NumPeaks-2:0], 1'b1};
    above_valid = {list_valid_q[NumPeaks-2:0], 1'b0};
    above = {list_q[NumPeaks-2:0], cand_q};
  end

  // interpolation operands, offset sign follows the larger neighbour
  logic [NumPeaks-1:0][DivW-1:0] prep_den;
  logic [NumPeaks-1:0][DivW-1:0] prep_num;
  logic [NumPeaks-1:0] prep_negative;

  always_comb begin
    for (int j = 0; j < NumPeaks; j++) begin
      prep_den[j] = {list_q[j].curve, 1'b0};
      prep_negative[j] = list_q[j].left_higher;
      prep_num[j] = DivW'(list_q[j].spread);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_valid_q   <= '0;
      list_q         <= '0;
      div_pending_q  <= '0;
      div_running_q  <= '0;
      div_negative_q <= '0;
      div_num_q      <= '0;
      div_den_q      <= '0;
    end else if (clear_i) begin
      list_valid_q   <= '0;
      list_q         <= '0;
      div_pending_q  <= '0;
      div_running_q  <= '0;
      div_negative_q <= '0;
      div_num_q      <= '0;
      div_den_q      <= '0;
    end else begin
      if ((state_q == ScanIdle) && full_q[scan_half_q]) begin
        list_valid_q <= '0;
        list_q <= '0;
      end else if (cand_valid_q) begin
        for (int j = 0; j < NumPeaks; j++) begin
          if ((AngleCountW'(j) < scan_limit_q) && !keeps_place[j]) begin
            if (above_keeps[j]) begin
              list_valid_q[j] <= 1'b1;
              list_q[j] <= cand_q;
            end else begin
              list_valid_q[j] <= above_valid[j];
              list_q[j] <= above[j];
            end
          end
        end
      end

      if (state_q == ScanPrep) begin
        div_pending_q  <= list_valid_q & interp_mask(list_q);
        div_negative_q <= prep_negative;
        div_num_q      <= prep_num;
        div_den_q      <= prep_den;
      end

      for (int j = 0; j < NumPeaks; j++) begin
        if (div_pending_q[j] && div_in_ready[j]) begin
          div_pending_q[j] <= 1'b0;
          div_running_q[j] <= 1'b1;
        end
        if (div_out_valid[j]) begin
          div_running_q[j] <= 1'b0;
          list_q[j].offset <= clamp_offset(div_quot[j], div_negative_q[j]);
        end
      end
    end
  end

  function automatic logic [NumPeaks-1:0] interp_mask(cand_t [NumPeaks-1:0] list);
    for (int j = 0; j < NumPeaks; j++) interp_mask[j] = list[j].interp;
  endfunction

  // the quotient carries one bit below the offset LSB, which rounds the magnitude to nearest
  function automatic logic signed [15:0] clamp_offset(logic [QuotW-1:0] quot, logic negative);
    logic [15:0] magnitude;
    magnitude = 16'(({1'b0, quot} + 17'd1) >> 1);
    if (magnitude > HalfStep) magnitude = HalfStep;
    return negative ? -$signed(magnitude) : $signed(magnitude);
  endfunction

  // one divider per kept peak, so interpolation adds only a few cycles to the scan
  for (genvar j = 0; j < NumPeaks; j++) begin : gen_div
    hd_divider #(
        .Width(DivW),
        .QuotW(QuotW)
    ) u_divider (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (div_pending_q[j]),
        .in_ready_o (div_in_ready[j]),
        .num_i      (div_num_q[j]),
        .den_i      (div_den_q[j]),
        .out_valid_o(div_out_valid[j]),
        .out_ready_i(1'b1),
        .quot_o     (div_quot[j])
    );
  end

  // result
  always_comb begin
    result_in.job   = scan_job_q;
    result_in.count = '0;
    for (int j = 0; j < NumPeaks; j++) begin
      result_in.peaks[j] = '0;
      if (list_valid_q[j]) begin
        result_in.peaks[j].index = CodeIdxW'(list_q[j].index);
        result_in.peaks[j].offset = list_q[j].offset;
        result_in.peaks[j].score = list_q[j].score;
        result_in.peaks[j].edge_flag = list_q[j].edge_flag;
        result_in.count = result_in.count + 1'b1;
      end
    end
  end

  assign result_push = (state_q == ScanPush);

  hd_fifo #(
      .T    (result_t),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (result_push),
      .in_ready_o (result_in_ready),
      .in_data_i  (result_in),
      .out_valid_o(result_valid_o),
      .out_ready_i(result_ready_i),
      .out_data_o (result_out),
      .count_o    (result_fill)
  );

  assign result_job_o = result_out.job;
  assign result_peaks_o = result_out.peaks;
  assign result_count_o = result_out.count;

  // stage monitor
  assign stage_mon_o.busy = fill_active_q || (full_q != '0) || (state_q != ScanIdle) ||
      (result_fill != '0);
  assign stage_mon_o.moved = fill_fire || (result_valid_o && result_ready_i);

`ifndef SYNTHESIS
  a_score_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && score_valid_i && !score_ready_o |=> score_valid_i && $stable(
      score_i
  ) && $stable(
      score_first_i
  ) && $stable(
      score_last_i
  ));

  a_result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && result_valid_o && !result_ready_i |=> result_valid_o && $stable(
      result_out
  ));

  a_first_opens_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_fire |-> (score_first_i == !fill_active_q));

  a_job_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_fire |-> fill_pos < LenW'(Codewords));

  a_length_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fill_fire && score_last_i && (score_job_i.fault == FaultNone) |->
      (fill_pos + 1'b1) == LenW'(score_job_i.cw_count));

  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) (full_set & full_q) == '0);

  a_list_sorted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    state_q == ScanPrep |-> list_sorted(
      list_valid_q, list_q
  ));

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    result_push |-> offsets_in_range(
      result_in.peaks
  ));

  a_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    result_push |-> result_in.count <= AngleCountW'(NumPeaks));

  function automatic logic list_sorted(logic [NumPeaks-1:0] valid, cand_t [NumPeaks-1:0] list);
    list_sorted = 1'b1;
    for (int j = 1; j < NumPeaks; j++) begin
      if (valid[j] && !valid[j-1]) list_sorted = 1'b0;
      if (valid[j] && (list[j].score > list[j-1].score)) list_sorted = 1'b0;
      if (valid[j] && (list[j].score == list[j-1].score) && (list[j].index < list[j-1].index))
        list_sorted = 1'b0;
    end
  endfunction

  function automatic logic offsets_in_range(hd_peak_t [NumPeaks-1:0] peaks);
    offsets_in_range = 1'b1;
    for (int j = 0; j < NumPeaks; j++) begin
      if ((peaks[j].offset > HalfStep) || (peaks[j].offset < -HalfStep)) offsets_in_range = 1'b0;
    end
  endfunction
`endif

endmodule
