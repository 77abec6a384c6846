module hd_cov_mvdr
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter int unsigned SumW = 41,
    parameter int signed TargetMsb = QrW - 5,
    parameter int unsigned ShiftW = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // one pulse ahead of the diagonal of every matrix
    input logic start_i,
    input logic [LoadFracW-1:0] load_frac_i,

    // diagonal of twice R_fb, real
    input logic diag_valid_i,
    input logic diag_last_i,
    input logic signed [SumW-1:0] diag_i,
    output logic scale_valid_o,

    // entries of twice R_fb
    input logic entry_valid_i,
    input logic entry_diag_i,
    input logic entry_last_i,
    input logic [MvdrAddrW-1:0] entry_addr_i,
    input logic signed [SumW-1:0] entry_re_i,
    input logic signed [SumW-1:0] entry_im_i,
    output logic busy_o,

    // matrix buffer
    output logic full_o,
    input logic rd_en_i,
    input logic [MvdrAddrW-1:0] rd_addr_i,
    output hd_cplx_qr_t rd_data_o,
    input logic release_i
);

  localparam int unsigned Words = Cfg.NumCh * Cfg.NumCh;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned ChW = $clog2(Cfg.NumCh);
  localparam int unsigned TraceW = SumW + ChW;
  localparam int unsigned HalfTraceW = TraceW - 1;
  localparam int unsigned SplitW = HalfTraceW / 2;
  localparam int unsigned PartW = HalfTraceW - SplitW;
  localparam int unsigned LowProdW = SplitW + LoadFracW;
  localparam int unsigned HighProdW = PartW + LoadFracW;
  localparam int unsigned LoadW = HalfTraceW;
  localparam int unsigned LoadedW = TraceW + 1;
  localparam int unsigned PreW = QrW + 2;
  localparam logic signed [QrW-1:0] QrMax = {1'b0, {(QrW - 1) {1'b1}}};
  localparam int unsigned ScaleStages = 4;

  // trace and largest diagonal, both of twice R_fb
  logic [TraceW-1:0] trace_q;
  logic [  SumW-1:0] top_diag_q;
  logic [TraceW-1:0] trace_next;

  hd_add_split #(
      .Width(TraceW)
  ) u_trace_add (
      .a_i    (trace_q),
      .b_i    (TraceW'(unsigned'(diag_i))),
      .carry_i(1'b0),
      .sum_o  (trace_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q    <= '0;
      top_diag_q <= '0;
    end else if (clear_i || start_i) begin
      trace_q    <= '0;
      top_diag_q <= '0;
    end else if (diag_valid_i) begin
      trace_q <= trace_next;
      if (SumW'(unsigned'(diag_i)) > top_diag_q) begin
        top_diag_q <= SumW'(unsigned'(diag_i));
      end
    end
  end

  // loading d = (trace x load_frac) >> 16, the trace of R_fb being half the sum above
  // The product is formed as two partial products in one stage and joined in the next.
  logic [HalfTraceW-1:0] trace_half;
  logic [LowProdW-1:0] low_prod_q;
  logic [HighProdW-1:0] high_prod_q;
  logic [LoadW-1:0] load_q;
  logic [LoadedW-1:0] top_q;
  logic signed [ShiftW-1:0] shift_q;
  logic [ScaleStages:1] scale_step_q;
  logic scale_valid_q;

  assign trace_half = trace_q[TraceW-1:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_step_q  <= '0;
      scale_valid_q <= 1'b0;
    end else if (clear_i || start_i) begin
      scale_step_q  <= '0;
      scale_valid_q <= 1'b0;
    end else begin
      scale_step_q <= {scale_step_q[ScaleStages-1:1], diag_valid_i && diag_last_i};
      if (scale_step_q[ScaleStages]) begin
        scale_valid_q <= 1'b1;
      end
    end
  end

  logic [  LoadW-1:0] load_sum;
  logic [LoadedW-1:0] top_sum;

  hd_add_split #(
      .Width(LoadW)
  ) u_join_add (
      .a_i    (LoadW'(high_prod_q) << (SplitW - LoadFracW)),
      .b_i    (LoadW'(low_prod_q >> LoadFracW)),
      .carry_i(1'b0),
      .sum_o  (load_sum)
  );

  hd_add_split #(
      .Width(LoadedW)
  ) u_top_add (
      .a_i    (LoadedW'(top_diag_q)),
      .b_i    (LoadedW'(load_q) << 1),
      .carry_i(1'b0),
      .sum_o  (top_sum)
  );

  always_ff @(posedge clk_i) begin
    // partial products
    low_prod_q <= trace_half[SplitW-1:0] * load_frac_i;
    high_prod_q <= trace_half[HalfTraceW-1:SplitW] * load_frac_i;

    // join, dropping the fraction, then the largest diagonal of twice R_l
    load_q <= load_sum;
    top_q <= top_sum;

    // shift that puts its leading one at the basis bit
    shift_q <= '0;
    for (int b = 0; b < LoadedW; b++) begin
      if (top_q[b]) begin
        shift_q <= ShiftW'(TargetMsb - b);
      end
    end
  end

  assign scale_valid_o = scale_valid_q;

  // entry pipeline: load, shift, round
  logic l1_valid_q;
  logic l2_valid_q;
  logic l3_valid_q;
  logic l1_last_q;
  logic l2_last_q;
  logic l3_last_q;
  logic [MvdrAddrW-1:0] l1_addr_q;
  logic [MvdrAddrW-1:0] l2_addr_q;
  logic [MvdrAddrW-1:0] l3_addr_q;
  logic signed [LoadedW-1:0] l1_re_q;
  logic signed [LoadedW-1:0] l1_im_q;
  logic signed [PreW-1:0] l2_re_q;
  logic signed [PreW-1:0] l2_im_q;
  hd_cplx_qr_t l3_value_q;
  logic [LoadedW-1:0] loaded_re;

  hd_add_split #(
      .Width(LoadedW)
  ) u_load_add (
      .a_i    (LoadedW'(entry_re_i)),
      .b_i    (entry_diag_i ? (LoadedW'(load_q) << 1) : '0),
      .carry_i(1'b0),
      .sum_o  (loaded_re)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l1_last_q  <= 1'b0;
      l2_last_q  <= 1'b0;
      l3_last_q  <= 1'b0;
    end else if (clear_i) begin
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
      l3_valid_q <= 1'b0;
      l1_last_q  <= 1'b0;
      l2_last_q  <= 1'b0;
      l3_last_q  <= 1'b0;
    end else begin
      l1_valid_q <= entry_valid_i;
      l2_valid_q <= l1_valid_q;
      l3_valid_q <= l2_valid_q;
      l1_last_q  <= entry_valid_i && entry_last_i;
      l2_last_q  <= l1_last_q;
      l3_last_q  <= l2_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // loaded entry
    l1_addr_q <= entry_addr_i;
    l1_re_q   <= loaded_re;
    l1_im_q   <= LoadedW'(entry_im_i);

    // shift, keeping one extra bit for the rounding on a right shift
    l2_addr_q <= l1_addr_q;
    if (shift_q >= 0) begin
      l2_re_q <= PreW'(l1_re_q <<< shift_q);
      l2_im_q <= PreW'(l1_im_q <<< shift_q);
    end else begin
      l2_re_q <= PreW'(l1_re_q >>> (-shift_q - 1));
      l2_im_q <= PreW'(l1_im_q >>> (-shift_q - 1));
    end

    // round half up and saturate
    l3_addr_q <= l2_addr_q;
    l3_value_q.re <= saturate((shift_q >= 0) ? l2_re_q : ((l2_re_q + PreW'(1)) >>> 1));
    l3_value_q.im <= saturate((shift_q >= 0) ? l2_im_q : ((l2_im_q + PreW'(1)) >>> 1));
  end

  function automatic logic signed [QrW-1:0] saturate(logic signed [PreW-1:0] value);
    if (value > PreW'(QrMax)) begin
      return QrMax;
    end
    if (value < -PreW'(QrMax)) begin
      return -QrMax;
    end
    return QrW'(value);
  endfunction

  // buffer state
  logic full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= 1'b0;
    end else if (clear_i) begin
      full_q <= 1'b0;
    end else if (l3_valid_q && l3_last_q) begin
      full_q <= 1'b1;
    end else if (release_i) begin
      full_q <= 1'b0;
    end
  end

  assign full_o = full_q;
  assign busy_o = (scale_step_q != '0) || l1_valid_q || l2_valid_q || l3_valid_q;

  // matrix memory, read data registered once more
  logic [2*QrW-1:0] ram_rdata;

  hd_ram_1r1w #(
      .Words(Words),
      .Width(2 * QrW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (l3_valid_q),
      .waddr_i(WordAddrW'(l3_addr_q)),
      .wdata_i(l3_value_q),
      .re_i   (rd_en_i),
      .raddr_i(WordAddrW'(rd_addr_i)),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    rd_data_o <= ram_rdata;
  end

`ifndef SYNTHESIS
  a_release_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) release_i |-> full_q);

  a_read_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    rd_en_i |-> full_q && (32'(rd_addr_i) < Words));

  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (start_i || entry_valid_i || l3_valid_q) |-> !full_q);

  a_entry_scaled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    entry_valid_i |-> scale_valid_q);

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    l3_valid_q |-> 32'(l3_addr_q) < Words);

  a_diag_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    diag_valid_i |-> !diag_i[SumW-1]);

  // twice R_l is positive semidefinite with a non-negative loading, so no part can exceed
  // the largest diagonal and the saturation never acts
  a_no_saturation :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    l2_valid_q |-> (l2_re_q <= PreW'(QrMax)) && (l2_re_q >= -PreW'(QrMax)) &&
      (l2_im_q <= PreW'(QrMax)) && (l2_im_q >= -PreW'(QrMax)));
`endif

endmodule
