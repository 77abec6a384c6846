module hd_cond
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    localparam int unsigned SlotIdxW = 2,
    localparam int unsigned SlotWords = Cfg.SlotSamples * 32 / Cfg.AxiDataW,
    localparam int unsigned SlotAddrW = $clog2(SlotWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // calibration registers
    input  hd_reg_req_t reg_req_i,
    output hd_reg_rsp_t reg_rsp_o,

    // job tokens
    input logic job_valid_i,
    output logic job_ready_o,
    input hd_job_t job_i,

    // staging slots
    input logic [Cfg.NumSlots-1:0] slot_done_i,
    input hd_e2e_kind_e [Cfg.NumSlots-1:0] slot_kind_i,
    output logic slot_rd_en_o,
    output logic [SlotIdxW-1:0] slot_rd_idx_o,
    output logic [SlotAddrW-1:0] slot_rd_addr_o,
    input logic [Cfg.AxiDataW-1:0] slot_rd_data_i,
    output logic slot_release_o,
    output logic [SlotIdxW-1:0] slot_release_idx_o,
    output logic cal_release_o,
    output logic cal_release_set_o,

    // subarray vectors
    output logic vec_valid_o,
    input logic vec_ready_i,
    output hd_job_t vec_job_o,
    output hd_cplx16_t [Cfg.NumCh-1:0] vec_o,
    output logic vec_first_o,
    output logic vec_last_o,

    output hd_stage_mon_t stage_mon_o
);

  localparam int unsigned Lanes = Cfg.AxiDataW / 32;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned VirtW = $clog2(Cfg.MaxVirt);
  localparam int unsigned TotalW = $clog2(Cfg.MaxSnap * Cfg.MaxVirt + 1);
  localparam int unsigned WordW = SlotAddrW + 1;
  localparam int unsigned WinSize = Cfg.MaxVirt + Lanes;
  localparam int unsigned WinCountW = $clog2(WinSize + 1);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned ProdW = 2 * SampleW;
  localparam int unsigned YW = SampleW + 3;
  localparam int unsigned MagW = YW;
  localparam int signed ExpMin = -8;
  localparam int signed ExpMax = 3;
  localparam int signed SatMax = 32767;
  localparam int unsigned SetBit = $clog2(hd_reg_pkg::RegCalSetStride);

  typedef hd_cplx16_t [Lanes-1:0] lanes_t;

  typedef struct packed {
    logic signed [ProdW-1:0] rr;
    logic signed [ProdW-1:0] ii;
    logic signed [ProdW-1:0] ri;
    logic signed [ProdW-1:0] ir;
  } products_t;

  typedef struct packed {
    logic signed [YW-1:0] im;
    logic signed [YW-1:0] re;
  } cal_sample_t;

  typedef enum logic [2:0] {
    CondIdle,
    CondWaitSlot,
    CondPass1,
    CondDrain,
    CondPass2,
    CondSingle
  } cond_state_e;

  // calibration registers
  hd_cplx16_t [1:0][Cfg.MaxVirt-1:0] coef_q;
  hd_reg_rsp_t reg_rsp_q;
  logic [ApbAddrW-1:0] reg_offset;
  logic reg_hit;
  logic reg_set;
  logic [SetBit-3:0] reg_index;

  assign reg_offset = reg_req_i.addr - hd_reg_pkg::RegCalBase;
  assign reg_set = reg_offset[SetBit];
  assign reg_index = reg_offset[SetBit-1:2];
  assign reg_hit = (reg_req_i.addr >= hd_reg_pkg::RegCalBase) &&
                   (reg_req_i.addr <= hd_reg_pkg::RegCalLast) && (reg_offset[1:0] == 2'b00) &&
                   (32'(reg_index) < Cfg.MaxVirt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 2; s++) begin
        for (int v = 0; v < Cfg.MaxVirt; v++) begin
          coef_q[s][v] <= '{im: '0, re: 16'sh4000};
        end
      end
    end else if (reg_req_i.valid && reg_req_i.write && reg_hit) begin
      coef_q[reg_set][VirtW'(reg_index)] <= reg_req_i.wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
    end else begin
      reg_rsp_q.valid <= reg_req_i.valid;
      reg_rsp_q.error <= reg_req_i.valid && !reg_hit;
      reg_rsp_q.rdata <= (reg_req_i.valid && !reg_req_i.write && reg_hit) ?
                         coef_q[reg_set][VirtW'(reg_index)] : '0;
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  // job control
  cond_state_e state_q;
  hd_job_t job_q;
  logic [TotalW-1:0] total_q;
  logic [WordW-1:0] words;
  logic [WordW-1:0] rd_word_q;
  logic [TotalW-1:0] remain_q;
  logic [Lanes-1:0][VirtW:0] lane_v_q;
  logic [Lanes-1:0][VirtW:0] lane_v_init;
  logic [VirtW:0] lane_step;
  logic [VirtW:0] num_virt;
  logic [MagW-1:0] max_q;
  logic signed [7:0] exp_next;
  logic signed [7:0] exp_q;
  logic slot_ready;
  hd_e2e_kind_e slot_kind;
  logic issue;
  logic issue_last;
  logic pipe_busy;
  logic emit_fire;
  logic emit_last;
  logic job_fire;
  logic release_slot;

  assign num_virt = (VirtW + 1)'(job_q.num_virt);
  assign words = WordW'((total_q + TotalW'(Lanes - 1)) >> LaneW);
  assign slot_ready = slot_done_i[job_q.slot[$clog2(Cfg.NumSlots)-1:0]];
  assign slot_kind = slot_kind_i[job_q.slot[$clog2(Cfg.NumSlots)-1:0]];
  assign job_ready_o = (state_q == CondIdle);
  assign job_fire = job_valid_i && job_ready_o;

  // channel of each lane in word 0 and the channel advance per word
  // V can be smaller than the lane count, so a lane may wrap more than once. The
  // subtractions depend on the job's V only and settle before the pass starts.
  always_comb begin
    logic [VirtW:0] step;
    step = (VirtW + 1)'(Lanes);
    for (int k = 0; k < Lanes; k++) begin
      if (step >= num_virt) step = step - num_virt;
    end
    lane_step = step;
    for (int j = 0; j < Lanes; j++) begin
      logic [VirtW:0] lane;
      lane = (VirtW + 1)'(j);
      for (int k = 0; k < Lanes; k++) begin
        if (lane >= num_virt) lane = lane - num_virt;
      end
      lane_v_init[j] = lane;
    end
  end

  // block exponent
  always_comb begin
    exp_next = 8'(ExpMax);
    for (int e = ExpMax; e >= ExpMin; e--) begin
      logic [MagW+3:0] limit;
      if (e < 0) limit = (MagW + 4)'((1 << (15 + e)) - 1);
      else limit = (MagW + 4)'(SatMax) << e;
      if ((MagW + 4)'(max_q) <= limit) exp_next = 8'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CondIdle;
      job_q     <= '0;
      total_q   <= '0;
      rd_word_q <= '0;
      remain_q  <= '0;
      lane_v_q  <= '0;
      exp_q     <= '0;
    end else if (clear_i) begin
      state_q   <= CondIdle;
      rd_word_q <= '0;
    end else begin
      unique case (state_q)
        CondIdle: begin
          if (job_fire) begin
            job_q   <= job_i;
            total_q <= TotalW'(job_i.num_snap * job_i.num_virt);
            state_q <= (job_i.fault != FaultNone) ? CondSingle : CondWaitSlot;
          end
        end
        CondWaitSlot: begin
          rd_word_q <= '0;
          remain_q  <= total_q;
          lane_v_q  <= lane_v_init;
          if (slot_ready) begin
            if (slot_kind != E2eOk) begin
              job_q.fault <= {4'h2, slot_kind};
              state_q     <= CondSingle;
            end else begin
              state_q <= CondPass1;
            end
          end
        end
        CondPass1: begin
          if (issue && issue_last) state_q <= CondDrain;
        end
        CondDrain: begin
          rd_word_q <= '0;
          remain_q  <= total_q;
          lane_v_q  <= lane_v_init;
          if (!pipe_busy) begin
            exp_q          <= exp_next;
            job_q.exponent <= exp_next;
            state_q        <= CondPass2;
          end
        end
        CondPass2: begin
          if (emit_fire && emit_last) state_q <= CondIdle;
        end
        CondSingle: begin
          if (vec_valid_o && vec_ready_i) state_q <= CondIdle;
        end
        default: state_q <= CondIdle;
      endcase

      if (issue) begin
        rd_word_q <= rd_word_q + 1'b1;
        remain_q  <= (remain_q > TotalW'(Lanes)) ? remain_q - TotalW'(Lanes) : '0;
        for (int j = 0; j < Lanes; j++) begin
          logic [VirtW+1:0] next;
          next = (VirtW + 2)'(lane_v_q[j]) + (VirtW + 2)'(lane_step);
          lane_v_q[j] <= (next >= (VirtW + 2)'(num_virt)) ?
                         (VirtW + 1)'(next - (VirtW + 2)'(num_virt)) : (VirtW + 1)'(next);
        end
      end
    end
  end

  // slot reads
  // The first pass runs at full rate to find the block maximum. The second issues a
  // read only when the FIFO has room for every word in flight, so the pipeline never
  // stalls.
  logic [FifoCountW-1:0] fifo_count;
  logic [2:0] in_flight;
  logic credit_ok;

  assign issue_last = (rd_word_q == words - 1'b1);
  assign credit_ok = (32'(in_flight) + 32'(fifo_count)) < FifoDepth;
  assign issue = ((state_q == CondPass1) ||
                  ((state_q == CondPass2) && (rd_word_q < words) && credit_ok));

  assign slot_rd_en_o = issue;
  assign slot_rd_idx_o = job_q.slot;
  assign slot_rd_addr_o = SlotAddrW'(rd_word_q);

  // calibration pipeline
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s5_valid_q;
  logic s6_valid_q;
  logic [Lanes-1:0] s1_mask_q;
  logic [Lanes-1:0] s2_mask_q;
  logic [Lanes-1:0] s3_mask_q;
  logic [Lanes-1:0] s4_mask_q;
  lanes_t s1_coef_q;
  lanes_t s2_coef_q;
  lanes_t s2_data_q;
  products_t [Lanes-1:0] s3_prod_q;
  cal_sample_t [Lanes-1:0] s4_y_q;
  logic [Lanes-1:0][MagW-1:0] s5_mag_q;
  logic [MagW-1:0] s6_max_q;
  logic pass2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      max_q      <= '0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
      max_q      <= '0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q && !pass2_q;
      s6_valid_q <= s5_valid_q;
      if (state_q == CondWaitSlot) max_q <= '0;
      else if (s6_valid_q && (s6_max_q > max_q)) max_q <= s6_max_q;
    end
  end

  assign pipe_busy = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q ||
                     s6_valid_q;
  assign in_flight = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass2_q <= 1'b0;
    end else begin
      pass2_q <= (state_q == CondPass2);
    end
  end

  // datapath registers
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Lanes; j++) begin
      s1_coef_q[j] <= coef_q[job_q.cal_set][lane_v_q[j][VirtW-1:0]];
      s1_mask_q[j] <= (32'(remain_q) > j);
    end
    s2_coef_q <= s1_coef_q;
    s2_mask_q <= s1_mask_q;
    s2_data_q <= slot_rd_data_i;

    // products
    for (int j = 0; j < Lanes; j++) begin
      s3_prod_q[j].rr <= s2_data_q[j].re * s2_coef_q[j].re;
      s3_prod_q[j].ii <= s2_data_q[j].im * s2_coef_q[j].im;
      s3_prod_q[j].ri <= s2_data_q[j].re * s2_coef_q[j].im;
      s3_prod_q[j].ir <= s2_data_q[j].im * s2_coef_q[j].re;
    end
    s3_mask_q <= s2_mask_q;

    // round to 14 fraction bits
    for (int j = 0; j < Lanes; j++) begin
      logic signed [ProdW:0] sum_re;
      logic signed [ProdW:0] sum_im;
      sum_re = (ProdW + 1)'(s3_prod_q[j].rr) - (ProdW + 1)'(s3_prod_q[j].ii) + (ProdW + 1)'(8192);
      sum_im = (ProdW + 1)'(s3_prod_q[j].ri) + (ProdW + 1)'(s3_prod_q[j].ir) + (ProdW + 1)'(8192);
      s4_y_q[j].re <= YW'(sum_re >>> 14);
      s4_y_q[j].im <= YW'(sum_im >>> 14);
    end
    s4_mask_q <= s3_mask_q;

    // magnitudes for the exponent
    for (int j = 0; j < Lanes; j++) begin
      logic [MagW-1:0] mag_re;
      logic [MagW-1:0] mag_im;
      mag_re = s4_y_q[j].re[YW-1] ? MagW'(-s4_y_q[j].re) : MagW'(s4_y_q[j].re);
      mag_im = s4_y_q[j].im[YW-1] ? MagW'(-s4_y_q[j].im) : MagW'(s4_y_q[j].im);
      if (!s4_mask_q[j]) s5_mag_q[j] <= '0;
      else s5_mag_q[j] <= (mag_re > mag_im) ? mag_re : mag_im;
    end

    // word maximum, as a tree
    begin
      logic [Lanes-1:0][MagW-1:0] level;
      level = s5_mag_q;
      for (int width = Lanes >> 1; width >= 1; width = width >> 1) begin
        for (int j = 0; j < width; j++) begin
          level[j] = (level[2*j] > level[2*j+1]) ? level[2*j] : level[2*j+1];
        end
      end
      s6_max_q <= level[0];
    end
  end

  // normalization
  // Samples saturate to +-32767 so that 256 products of -32768 cannot overflow the
  // 40-bit covariance accumulators.
  function automatic logic signed [SampleW-1:0] normalize(logic signed [YW-1:0] y,
                                                          logic signed [7:0] e);
    logic signed [YW+8:0] wide;
    logic signed [YW+8:0] rounded;
    wide = (YW + 9)'(y);
    if (e < 0) begin
      rounded = wide <<< (-e);
    end else if (e > 0) begin
      rounded = (wide + ((YW + 9)'(1) <<< (e - 1))) >>> e;
    end else begin
      rounded = wide;
    end
    if (rounded > (YW + 9)'(SatMax)) return SampleW'(SatMax);
    if (rounded < -(YW + 9)'(SatMax)) return SampleW'(-SatMax);
    return SampleW'(rounded);
  endfunction

  lanes_t norm_lanes;
  lanes_t fifo_data;
  logic   fifo_push;
  logic   fifo_valid;
  logic   fifo_pop;
  logic   fifo_ready;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      norm_lanes[j].re = normalize(s4_y_q[j].re, exp_q);
      norm_lanes[j].im = normalize(s4_y_q[j].im, exp_q);
    end
  end

  assign fifo_push = s4_valid_q && pass2_q;

  hd_fifo #(
      .T    (lanes_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (norm_lanes),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  // snapshot window
  // Position 0 holds channel s of the current snapshot. The window moves by one
  // channel per subarray and by the rest of the snapshot after the last one.
  hd_cplx16_t [WinSize-1:0] win_q;
  hd_cplx16_t [WinSize-1:0] win_filled;
  logic [WinCountW-1:0] win_count_q;
  logic [WinCountW-1:0] need_q;
  logic [VirtW:0] sub_q;
  logic [6:0] snap_q;
  logic [WinCountW-1:0] shift;
  logic [WinCountW-1:0] last_shift;
  logic sub_last;

  assign fifo_pop = fifo_valid && (32'(win_count_q) <= Cfg.MaxVirt);
  assign sub_last = (sub_q == (VirtW + 1)'(job_q.num_sub - 1'b1));
  assign emit_last = sub_last && (snap_q == job_q.num_snap - 1'b1);
  assign last_shift = WinCountW'(num_virt) - WinCountW'(job_q.num_sub) + 1'b1;
  assign shift = !emit_fire ? '0 : (sub_last ? last_shift : WinCountW'(1));

  always_comb begin
    for (int p = 0; p < WinSize; p++) begin
      win_filled[p] = win_q[p];
      for (int j = 0; j < Lanes; j++) begin
        if (fifo_pop && (32'(win_count_q) + j == p)) win_filled[p] = fifo_data[j];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < WinSize; p++) begin
      if (32'(p) + 32'(shift) < WinSize) win_q[p] <= win_filled[32'(p)+32'(shift)];
      else win_q[p] <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_count_q <= '0;
      need_q      <= '0;
      sub_q       <= '0;
      snap_q      <= '0;
    end else if (clear_i || (state_q != CondPass2)) begin
      win_count_q <= '0;
      need_q      <= WinCountW'(num_virt);
      sub_q       <= '0;
      snap_q      <= '0;
    end else begin
      win_count_q <= win_count_q + (fifo_pop ? WinCountW'(Lanes) : '0) - shift;
      if (emit_fire) begin
        if (sub_last) begin
          sub_q  <= '0;
          snap_q <= snap_q + 1'b1;
          need_q <= WinCountW'(num_virt);
        end else begin
          sub_q  <= sub_q + 1'b1;
          need_q <= need_q - 1'b1;
        end
      end
    end
  end

  // vector output
  assign vec_valid_o = (state_q == CondSingle) ||
                       ((state_q == CondPass2) && (win_count_q >= need_q));
  assign emit_fire = (state_q == CondPass2) && vec_valid_o && vec_ready_i;
  assign vec_job_o = job_q;
  assign vec_first_o = (state_q == CondSingle) || ((snap_q == '0) && (sub_q == '0));
  assign vec_last_o = (state_q == CondSingle) || emit_last;

  always_comb begin
    for (int n = 0; n < Cfg.NumCh; n++) begin
      if ((state_q == CondPass2) && (n < 32'(job_q.num_ch))) vec_o[n] = win_q[n];
      else vec_o[n] = '0;
    end
  end

  // releases
  assign release_slot = (issue && (state_q == CondPass2) && issue_last) ||
                        ((state_q == CondWaitSlot) && slot_ready && (slot_kind != E2eOk));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_release_o     <= 1'b0;
      slot_release_idx_o <= '0;
      cal_release_o      <= 1'b0;
      cal_release_set_o  <= 1'b0;
    end else if (clear_i) begin
      slot_release_o <= 1'b0;
      cal_release_o  <= 1'b0;
    end else begin
      slot_release_o     <= release_slot;
      slot_release_idx_o <= job_q.slot;
      if (job_fire) begin
        cal_release_o     <= job_i.cal_held && (job_i.fault != FaultNone);
        cal_release_set_o <= job_i.cal_set;
      end else begin
        cal_release_o     <= release_slot && job_q.cal_held;
        cal_release_set_o <= job_q.cal_set;
      end
    end
  end

  // stage monitor
  assign stage_mon_o.busy  = (state_q != CondIdle);
  assign stage_mon_o.moved = job_fire || (vec_valid_o && vec_ready_i);

`ifndef SYNTHESIS
  a_vec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && vec_valid_o && !vec_ready_i |=> vec_valid_o && $stable(
      {vec_o, vec_last_o, vec_first_o}
  ));

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) fifo_push |-> fifo_ready);

  a_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) 32'(win_count_q) <= WinSize);

  a_read_done_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    slot_rd_en_o |-> slot_ready && (slot_kind == E2eOk));

  a_pass2_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    emit_fire && emit_last |-> !pipe_busy && !fifo_valid && !fifo_pop);

  a_cal_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    reg_req_i.valid && reg_req_i.write && reg_hit && (state_q inside {CondPass1, CondDrain,
    CondPass2}) |-> (reg_set != job_q.cal_set) || !job_q.cal_held);

  a_lane_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    issue |-> lane_v_q[0] < num_virt);
`endif

endmodule
