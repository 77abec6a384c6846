module hd_mvdr_lane
  import hd_pkg::*;
  import hd_mvdr_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // step of the sequencer, with the factor word it read one cycle before
    input hd_mvdr_op_t op_i,
    input hd_cplx_qr_t rd_data_i,
    input logic [RecipW-1:0] recip_i,
    input logic [LenW-1:0] recip_len_i,
    input hd_cplx16_t [Cfg.NumCh-1:0] steer_i,

    input logic pass_start_i,
    input logic quant_start_i,
    input logic quant_redo_i,

    // reciprocal of |d|^2
    output logic div_valid_o,
    output logic [DivW-1:0] div_den_o,
    input logic div_done_i,
    input logic [RecipW-1:0] div_quot_i,
    output logic quot_ready_o,

    // quantized weights
    output logic out_we_o,
    output logic [ChIdxW-1:0] out_index_o,
    output hd_cplx16_t out_value_o,
    output logic [WeightExpW-1:0] out_exp_o,
    output logic redo_o
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned ChSelW = $clog2(NumCh);

  // d shares the normalization of s, and c that of z
  if (DMantW != MantW || CMantW != MantW) begin : gen_mant_check
    $error("hd_mvdr_lane: d and c mantissas must match the z mantissa");
  end

  typedef struct packed {
    logic signed [YW-1:0] im;
    logic signed [YW-1:0] re;
  } acc_t;

  typedef struct packed {
    hd_mvdr_op_t op;
    logic signed [ExpW-1:0] lsb;
    logic signed [ExpW-1:0] exponent;
  } stage_t;

  // exact reciprocal exponent -(RecipW + n - 1) of a quotient for an n-bit value
  function automatic logic signed [ExpW-1:0] recip_exp(logic [LenW-1:0] length);
    return -$signed(ExpW'(RecipW) + ExpW'(length) - ExpW'(1));
  endfunction

  function automatic logic signed [ExpW-1:0] max_exp(logic signed [ExpW-1:0] first,
                                                     logic signed [ExpW-1:0] second);
    return (first > second) ? first : second;
  endfunction

  // floor of value * 2^-shift into a term, shift >= -1
  function automatic logic signed [TermW-1:0] floor_term(logic signed [ProdW-1:0] value,
                                                         logic signed [ExpW-1:0] shift);
    logic signed [ProdW:0] wide;
    wide = (ProdW + 1)'(value);
    if (shift < 0) wide = wide <<< 1;
    else if (shift > exp_const(ProdW)) wide = wide >>> ProdW;
    else wide = wide >>> shift;
    return TermW'(wide);
  endfunction

  // lane state
  acc_t [NumCh-1:0] y_q;
  logic [NumCh-1:0][LenW-1:0] ty_q;
  hd_mvdr_float_t [NumCh-1:0] z_q;
  logic [ChSelW-1:0] op_col;
  logic [ChSelW-1:0] op_row;
  logic signed [ExpW-1:0] max_ze_q;
  hd_mvdr_mant_t dm_q;
  logic signed [ExpW-1:0] de_q;
  logic d_zero_q;
  logic [RecipW-1:0] qm_q;
  logic [LenW-1:0] div_len_q;
  logic signed [ExpW-1:0] rm_q;
  hd_mvdr_mant_t cm_q;
  logic signed [ExpW-1:0] ce_q;
  logic signed [ExpW-1:0] exp_q;

  // M0: operands
  hd_mvdr_float_t z_sel;
  hd_cplx16_t a_sel;
  logic signed [ExpW-1:0] row_lsb;
  logic signed [ExpW-1:0] lsb_q;
  logic signed [MulXW-1:0] x_re;
  logic signed [MulXW-1:0] x_im;
  logic signed [MulXW-1:0] x_neg_re;
  logic signed [MulXW-1:0] x_neg_im;
  logic signed [MulXW-1:0] c_re;
  logic signed [MulXW-1:0] c_im;
  hd_mvdr_mulx_t [3:0] mul_a;
  hd_mvdr_mulz_t [3:0] mul_b;
  logic signed [ExpW-1:0] op_lsb;

  // the indices are cut to the build's channels, so no read passes the end of the arrays
  assign op_col = op_i.col[ChSelW-1:0];
  assign op_row = op_i.row[ChSelW-1:0];
  assign z_sel = z_q[op_col];
  assign a_sel = steer_i[op_col];
  assign row_lsb = max_exp(
      ExpW'(signed'({1'b0, ty_q[op_row]})), max_ze_q + ExpW'(UZBound)
  ) - ExpW'(AccW - HeadroomW);
  assign x_re = MulXW'(rd_data_i.re);
  assign x_im = MulXW'(rd_data_i.im);
  assign x_neg_re = -x_re;
  assign x_neg_im = -x_im;
  assign c_re = MulXW'(cm_q.re);
  assign c_im = MulXW'(cm_q.im);

  always_comb begin
    mul_a  = '0;
    mul_b  = '0;
    op_lsb = '0;
    unique case (op_i.kind)
      OpY: begin
        mul_a = {x_im, x_re, x_im, x_re};
        mul_b = {MulZW'(a_sel.re), MulZW'(a_sel.im), MulZW'(a_sel.im), MulZW'(a_sel.re)};
      end
      OpB: begin
        op_lsb = op_i.first ? row_lsb : lsb_q;
        if (!op_i.zero) begin
          mul_a = {x_neg_im, x_neg_re, x_im, x_neg_re};
          mul_b = {
            MulZW'(z_sel.mant.re),
            MulZW'(z_sel.mant.im),
            MulZW'(z_sel.mant.im),
            MulZW'(z_sel.mant.re)
          };
        end
      end
      OpD: begin
        op_lsb = max_ze_q + ExpW'(AZBound) - ExpW'(AccW - HeadroomW);
        mul_a = {-MulXW'(a_sel.im), MulXW'(a_sel.re), MulXW'(a_sel.im), MulXW'(a_sel.re)};
        mul_b = {
          MulZW'(z_sel.mant.re), MulZW'(z_sel.mant.im), MulZW'(z_sel.mant.im), MulZW'(z_sel.mant.re)
        };
      end
      OpSq: begin
        mul_a = {MulXW'(0), MulXW'(0), MulXW'(dm_q.im), MulXW'(dm_q.re)};
        mul_b = {MulZW'(0), MulZW'(0), MulZW'(dm_q.im), MulZW'(dm_q.re)};
      end
      OpCm: begin
        mul_a = {-MulXW'(dm_q.im), MulXW'(0), MulXW'(0), MulXW'(dm_q.re)};
        mul_b = {MulZW'({1'b0, qm_q}), MulZW'(0), MulZW'(0), MulZW'({1'b0, qm_q})};
      end
      OpW, OpQ: begin
        mul_a = {c_re, c_im, -c_im, c_re};
        mul_b = {
          MulZW'(z_sel.mant.im), MulZW'(z_sel.mant.re), MulZW'(z_sel.mant.im), MulZW'(z_sel.mant.re)
        };
      end
      default: ;
    endcase
  end

  stage_t m0_q;
  hd_mvdr_mulx_t [3:0] mul_a_q;
  hd_mvdr_mulz_t [3:0] mul_b_q;
  acc_t y_row_q;

  // valid of the stages M0 to M3
  logic [3:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], op_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    m0_q.op <= op_i;
    m0_q.lsb <= op_lsb;
    m0_q.exponent <= z_sel.exponent;
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
    y_row_q <= y_q[op_row];
    if (op_i.valid && (op_i.kind == OpB) && op_i.first) lsb_q <= row_lsb;
  end

  // M1: products, and the shift of every product and of the row's y
  stage_t m1_q;
  hd_mvdr_prod_t [3:0] prod_q;
  logic signed [ExpW-1:0] shift_q;
  acc_t y_init_q;

  function automatic logic signed [YW-1:0] shift_y(logic signed [YW-1:0] value,
                                                   logic signed [ExpW-1:0] shift);
    if (shift < 0) return value <<< (-shift);
    if (shift >= exp_const(YW)) return value >>> (YW - 1);
    return value >>> shift;
  endfunction

  always_ff @(posedge clk_i) begin
    m1_q <= m0_q;
    for (int i = 0; i < 4; i++) prod_q[i] <= ProdW'(mul_a_q[i]) * ProdW'(mul_b_q[i]);
    unique case (m0_q.op.kind)
      OpY: shift_q <= ExpW'(YDrop);
      OpB, OpD: shift_q <= m0_q.lsb - m0_q.exponent;
      default: shift_q <= '0;
    endcase
    y_init_q <= '0;
    if ((m0_q.op.kind == OpB) && m0_q.op.first) begin
      y_init_q.re <= shift_y(y_row_q.re, m0_q.lsb);
      y_init_q.im <= shift_y(y_row_q.im, m0_q.lsb);
    end
    m1_q.exponent <= m0_q.exponent + ce_q;
  end

  // M2: terms on the frame
  // A subtracted term of y is inverted here, and the pair adder's carry completes its negation.
  stage_t m2_q;
  hd_mvdr_term_t [3:0] term_q;
  acc_t y_init2_q;
  logic signed [ExpW-1:0] quant_shift_q;

  always_ff @(posedge clk_i) begin
    m2_q <= m1_q;
    for (int i = 0; i < 4; i++) term_q[i] <= floor_term(prod_q[i], shift_q);
    if (m1_q.op.kind == OpY) term_q[1] <= ~floor_term(prod_q[1], shift_q);
    y_init2_q <= y_init_q;
    quant_shift_q <= exp_q - m1_q.exponent;
  end

  // M3: real and imaginary sums
  stage_t m3_q;
  logic signed [PairW-1:0] pair_re_q;
  logic signed [PairW-1:0] pair_im_q;
  acc_t y_init3_q;
  logic signed [ExpW-1:0] quant_shift3_q;
  logic signed [PairW-1:0] pair_re;
  logic signed [PairW-1:0] pair_im;

  hd_add_split #(
      .Width(PairW)
  ) u_pair_re (
      .a_i    (PairW'(term_q[0])),
      .b_i    (PairW'(term_q[1])),
      .carry_i(m2_q.op.kind == OpY),
      .sum_o  (pair_re)
  );

  hd_add_split #(
      .Width(PairW)
  ) u_pair_im (
      .a_i    (PairW'(term_q[2])),
      .b_i    (PairW'(term_q[3])),
      .carry_i(1'b0),
      .sum_o  (pair_im)
  );

  always_ff @(posedge clk_i) begin
    m3_q <= m2_q;
    pair_re_q <= pair_re;
    pair_im_q <= pair_im;
    y_init3_q <= y_init2_q;
    quant_shift3_q <= quant_shift_q;
  end

  // M4: accumulators of y and of the frames
  acc_t y_acc_q;
  acc_t f_acc_q;
  logic y_done_q;
  logic [ChIdxW-1:0] y_row_done_q;
  logic f_done_q;
  logic f_is_d_q;
  logic [ChIdxW-1:0] f_row_q;
  logic signed [ExpW-1:0] f_lsb_q;
  acc_t y_base;
  acc_t f_base;
  acc_t y_sum;
  acc_t f_sum;

  assign y_base = m3_q.op.first ? '0 : y_acc_q;
  assign f_base = m3_q.op.first ? y_init3_q : f_acc_q;

  hd_add_split #(
      .Width(YW)
  ) u_y_re (
      .a_i    (y_base.re),
      .b_i    (YW'(pair_re_q)),
      .carry_i(1'b0),
      .sum_o  (y_sum.re)
  );

  hd_add_split #(
      .Width(YW)
  ) u_y_im (
      .a_i    (y_base.im),
      .b_i    (YW'(pair_im_q)),
      .carry_i(1'b0),
      .sum_o  (y_sum.im)
  );

  hd_add_split #(
      .Width(AccW)
  ) u_f_re (
      .a_i    (f_base.re),
      .b_i    (AccW'(pair_re_q)),
      .carry_i(1'b0),
      .sum_o  (f_sum.re)
  );

  hd_add_split #(
      .Width(AccW)
  ) u_f_im (
      .a_i    (f_base.im),
      .b_i    (AccW'(pair_im_q)),
      .carry_i(1'b0),
      .sum_o  (f_sum.im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_done_q <= 1'b0;
      f_done_q <= 1'b0;
    end else if (clear_i) begin
      y_done_q <= 1'b0;
      f_done_q <= 1'b0;
    end else begin
      y_done_q <= valid_q[3] && (m3_q.op.kind == OpY) && m3_q.op.last;
      f_done_q <= valid_q[3] && (m3_q.op.kind inside {OpB, OpD}) && m3_q.op.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[3] && (m3_q.op.kind == OpY)) begin
      y_acc_q <= y_sum;
    end
    if (valid_q[3] && (m3_q.op.kind inside {OpB, OpD})) begin
      f_acc_q <= f_sum;
    end
    y_row_done_q <= m3_q.op.row;
    f_row_q <= m3_q.op.row;
    f_is_d_q <= (m3_q.op.kind == OpD);
    f_lsb_q <= m3_q.lsb;
  end

  // y rows and their bit lengths
  logic ty_valid_q;
  logic [ChIdxW-1:0] ty_row_q;
  logic [YW-1:0] ty_mag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ty_valid_q <= 1'b0;
    end else if (clear_i) begin
      ty_valid_q <= 1'b0;
    end else begin
      ty_valid_q <= y_done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (y_done_q) y_q[y_row_done_q] <= y_acc_q;
    ty_row_q <= y_row_done_q;
    ty_mag_q <= (y_acc_q.re[YW-1] ? YW'(-y_acc_q.re) : YW'(y_acc_q.re)) |
        (y_acc_q.im[YW-1] ? YW'(-y_acc_q.im) : YW'(y_acc_q.im));
    if (ty_valid_q) ty_q[ty_row_q] <= bit_length(64'(ty_mag_q));
  end

  // normalization of a frame sum (s of a row, or d)
  logic s_valid;
  hd_mvdr_mant_t s_mant;
  logic signed [ExpW-1:0] s_exp;
  logic s_zero;
  logic [ChIdxW:0] s_tag;

  hd_mvdr_norm #(
      .InW (AccW),
      .OutW(MantW),
      .TagW(ChIdxW + 1)
  ) u_norm_s (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(f_done_q),
      .re_i   (f_acc_q.re),
      .im_i   (f_acc_q.im),
      .exp_i  (f_lsb_q),
      .tag_i  ({f_is_d_q, f_row_q}),
      .valid_o(s_valid),
      .re_o   (s_mant.re),
      .im_o   (s_mant.im),
      .exp_o  (s_exp),
      .zero_o (s_zero),
      .tag_o  (s_tag)
  );

  // s times the reciprocal of u_kk
  logic [RecipW-1:0] fin_recip_q;
  logic signed [ExpW-1:0] fin_rexp_q;
  logic x1_valid_q;
  logic x1_zero_q;
  logic [ChIdxW-1:0] x1_row_q;
  logic signed [WideW-1:0] x1_re_q;
  logic signed [WideW-1:0] x1_im_q;
  logic signed [ExpW-1:0] x1_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q <= 1'b0;
    end else if (clear_i) begin
      x1_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= s_valid && !s_tag[ChIdxW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_i.valid && (op_i.kind == OpB) && op_i.last) begin
      fin_recip_q <= recip_i;
      fin_rexp_q  <= recip_exp(recip_len_i);
    end
    x1_re_q   <= s_mant.re * $signed({1'b0, fin_recip_q});
    x1_im_q   <= s_mant.im * $signed({1'b0, fin_recip_q});
    x1_exp_q  <= s_exp + fin_rexp_q;
    x1_zero_q <= s_zero;
    x1_row_q  <= s_tag[ChIdxW-1:0];
  end

  // normalization of a product (z of a row, or c)
  logic p_in_valid;
  logic signed [WideW-1:0] p_in_re;
  logic signed [WideW-1:0] p_in_im;
  logic signed [ExpW-1:0] p_in_exp;
  logic [ChIdxW+1:0] p_in_tag;
  logic p_valid;
  hd_mvdr_mant_t p_mant;
  logic signed [ExpW-1:0] p_exp;
  logic p_zero;
  logic [ChIdxW+1:0] p_tag;
  logic cm_valid;

  assign cm_valid = valid_q[3] && (m3_q.op.kind == OpCm);
  assign p_in_valid = x1_valid_q || cm_valid;
  assign p_in_re = cm_valid ? WideW'(pair_re_q) : x1_re_q;
  assign p_in_im = cm_valid ? WideW'(pair_im_q) : x1_im_q;
  assign p_in_exp = cm_valid ? rm_q - de_q : x1_exp_q;
  assign p_in_tag = cm_valid ? {1'b1, 1'b0, ChIdxW'(0)} : {1'b0, x1_zero_q, x1_row_q};

  hd_mvdr_norm #(
      .InW (WideW),
      .OutW(MantW),
      .TagW(ChIdxW + 2)
  ) u_norm_p (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .valid_i(p_in_valid),
      .re_i   (p_in_re),
      .im_i   (p_in_im),
      .exp_i  (p_in_exp),
      .tag_i  (p_in_tag),
      .valid_o(p_valid),
      .re_o   (p_mant.re),
      .im_o   (p_mant.im),
      .exp_o  (p_exp),
      .zero_o (p_zero),
      .tag_o  (p_tag)
  );

  // z of a row, flushed below the exponent range and saturated above it
  hd_mvdr_float_t z_new;
  logic z_we;

  function automatic logic signed [MantW-1:0] sat_mant(logic signed [MantW-1:0] value);
    if (value > 0) return MantW'((1 << (MantW - 1)) - 1);
    if (value < 0) return -MantW'((1 << (MantW - 1)) - 1);
    return '0;
  endfunction

  assign z_we = p_valid && !p_tag[ChIdxW+1];

  always_comb begin
    z_new.mant = p_mant;
    z_new.exponent = p_exp;
    if (p_tag[ChIdxW] || p_zero || (p_exp < ZExpMin)) begin
      z_new.mant = '0;
      z_new.exponent = ZExpMin;
    end else if (p_exp > ZExpMax) begin
      z_new.mant.re  = sat_mant(p_mant.re);
      z_new.mant.im  = sat_mant(p_mant.im);
      z_new.exponent = ZExpMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_ze_q <= ZExpMin;
      d_zero_q <= 1'b0;
      quot_ready_o <= 1'b0;
    end else if (clear_i) begin
      max_ze_q <= ZExpMin;
      d_zero_q <= 1'b0;
      quot_ready_o <= 1'b0;
    end else begin
      if (pass_start_i) begin
        max_ze_q <= ZExpMin;
        quot_ready_o <= 1'b0;
      end else begin
        if (z_we) max_ze_q <= max_exp(max_ze_q, z_new.exponent);
        if (div_done_i) quot_ready_o <= 1'b1;
      end
      if (s_valid && s_tag[ChIdxW]) d_zero_q <= s_zero;
    end
  end

  always_ff @(posedge clk_i) begin
    if (z_we) z_q[p_tag[ChIdxW-1:0]] <= z_new;
    if (s_valid && s_tag[ChIdxW]) begin
      dm_q <= s_mant;
      de_q <= s_exp;
    end
    if (div_done_i) begin
      qm_q <= div_quot_i;
      rm_q <= recip_exp(div_len_q);
    end
    if (p_valid && p_tag[ChIdxW+1]) begin
      cm_q <= (d_zero_q || p_zero) ? '0 : p_mant;
      ce_q <= p_exp;
    end
  end

  // |d|^2 normalized for the divider
  logic sq_valid_q;
  logic [DivW-1:0] sq_q;
  logic [LenW-1:0] sq_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_valid_q  <= 1'b0;
      div_valid_o <= 1'b0;
    end else if (clear_i) begin
      sq_valid_q  <= 1'b0;
      div_valid_o <= 1'b0;
    end else begin
      sq_valid_q  <= valid_q[3] && (m3_q.op.kind == OpSq);
      div_valid_o <= sq_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sq_q <= DivW'(pair_re_q);
    sq_len_q <= bit_length(64'($unsigned(DivW'(pair_re_q))));
    if (sq_valid_q) begin
      div_den_o <= sq_q << (DivW - 32'(sq_len_q));
      div_len_q <= sq_len_q;
    end
  end

  // exponent of the vector and rounding of w

  hd_mvdr_quant u_quant (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .pass_start_i (pass_start_i),
      .quant_start_i(quant_start_i),
      .quant_redo_i (quant_redo_i),
      .top_valid_i  (valid_q[3] && (m3_q.op.kind == OpW)),
      .round_valid_i(valid_q[3] && (m3_q.op.kind == OpQ)),
      .index_i      (m3_q.op.col),
      .re_i         (pair_re_q),
      .im_i         (pair_im_q),
      .exp_i        (m3_q.exponent),
      .shift_i      (quant_shift3_q),
      .vec_exp_o    (exp_q),
      .out_we_o     (out_we_o),
      .out_index_o  (out_index_o),
      .out_value_o  (out_value_o),
      .out_exp_o    (out_exp_o),
      .redo_o       (redo_o)
  );

`ifndef SYNTHESIS
  // the products of the back substitution always shift right, and d's by at most one left
  a_frame_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    valid_q[1] && !m1_q.op.zero && (m1_q.op.kind == OpB) |-> shift_q >= exp_const(
      9
  ));

  a_d_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    valid_q[1] && (m1_q.op.kind == OpD) |-> shift_q >= -exp_const(
      1
  ));

  a_divider_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) div_done_i |-> !quot_ready_o);

  a_norm_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !(x1_valid_q && cm_valid));
`endif

endmodule
