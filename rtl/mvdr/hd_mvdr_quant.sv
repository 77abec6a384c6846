module hd_mvdr_quant
  import hd_pkg::*;
  import hd_mvdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic pass_start_i,
    input logic quant_start_i,
    input logic quant_redo_i,

    // products of w with their exponents, for the top bit and then for rounding
    input logic top_valid_i,
    input logic round_valid_i,
    input logic [ChIdxW-1:0] index_i,
    input logic signed [PairW-1:0] re_i,
    input logic signed [PairW-1:0] im_i,
    input logic signed [ExpW-1:0] exp_i,
    input logic signed [ExpW-1:0] shift_i,

    output logic signed [ExpW-1:0] vec_exp_o,
    output logic out_we_o,
    output logic [ChIdxW-1:0] out_index_o,
    output hd_cplx16_t out_value_o,
    output logic [WeightExpW-1:0] out_exp_o,
    output logic redo_o
);

  localparam int unsigned QuantW = PairW + MantW - 1;

  logic top_valid_q;
  logic signed [ExpW-1:0] top_q;
  logic signed [ExpW-1:0] exp_q;
  logic overflow_q;

  // largest bit position of the products of w
  logic wt_valid_q;
  logic [PairW-1:0] wt_mag_q;
  logic signed [ExpW-1:0] wt_exp_q;
  logic wt2_valid_q;
  logic signed [ExpW-1:0] wt2_top_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_valid_q  <= 1'b0;
      wt2_valid_q <= 1'b0;
      top_valid_q <= 1'b0;
      top_q       <= '0;
    end else if (clear_i) begin
      wt_valid_q  <= 1'b0;
      wt2_valid_q <= 1'b0;
      top_valid_q <= 1'b0;
      top_q       <= '0;
    end else begin
      wt_valid_q  <= top_valid_i;
      wt2_valid_q <= wt_valid_q && (wt_mag_q != '0);
      if (pass_start_i) begin
        top_valid_q <= 1'b0;
        top_q <= '0;
      end else if (wt2_valid_q) begin
        top_valid_q <= 1'b1;
        if (!top_valid_q || (wt2_top_q > top_q)) top_q <= wt2_top_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    wt_mag_q <= (re_i[PairW-1] ? PairW'(-re_i) : PairW'(re_i)) |
        (im_i[PairW-1] ? PairW'(-im_i) : PairW'(im_i));
    wt_exp_q <= exp_i;
    wt2_top_q <= ExpW'(signed'({1'b0, bit_length(64'(wt_mag_q))})) + wt_exp_q;
  end

  // exponent of the vector, one higher on a redo when a part rounded past the limit
  logic signed [ExpW-1:0] first_exp;

  always_comb begin
    first_exp = OutExpMin;
    if (top_valid_q) begin
      first_exp = top_q - exp_const(15);
      if (first_exp < OutExpMin) first_exp = OutExpMin;
      if (first_exp > OutExpMax) first_exp = OutExpMax;
    end
  end

  assign redo_o = overflow_q && (exp_q != OutExpMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_q <= '0;
    end else if (clear_i) begin
      exp_q <= '0;
    end else if (quant_start_i) begin
      if (!quant_redo_i) exp_q <= first_exp;
      else if (redo_o) exp_q <= exp_q + 1'b1;
    end
  end

  // rounding of w to the vector's exponent
  logic qt_valid_q;
  logic qt_round_q;
  logic [ChIdxW-1:0] qt_index_q;
  logic signed [QuantW-1:0] qt_re_q;
  logic signed [QuantW-1:0] qt_im_q;
  logic qr_valid_q;
  logic [ChIdxW-1:0] qr_index_q;
  logic signed [QuantW-1:0] qr_re_q;
  logic signed [QuantW-1:0] qr_im_q;
  logic signed [PairW:0] round_re;
  logic signed [PairW:0] round_im;

  function automatic logic signed [QuantW-1:0] quant_shift(logic signed [PairW-1:0] value,
                                                           logic signed [ExpW-1:0] shift);
    logic signed [QuantW-1:0] wide;
    wide = QuantW'(value);
    if (shift >= 1) begin
      if (shift > exp_const(PairW)) wide = wide >>> PairW;
      else wide = wide >>> (shift - 1);
    end else if (shift > -exp_const(MantW - 1)) begin
      wide = wide <<< (-shift);
    end else if (value != '0) begin
      // a shift this far left leaves any non-zero part out of range, so only its sign is kept
      wide = (value > 0) ? QuantW'(OutMax + 1) : -QuantW'(OutMax + 1);
    end
    return wide;
  endfunction

  // a rounded value was shifted right, so it fits the pair width
  hd_add_split #(
      .Width(PairW + 1)
  ) u_round_re (
      .a_i    ((PairW + 1)'(qt_re_q)),
      .b_i    ('0),
      .carry_i(1'b1),
      .sum_o  (round_re)
  );

  hd_add_split #(
      .Width(PairW + 1)
  ) u_round_im (
      .a_i    ((PairW + 1)'(qt_im_q)),
      .b_i    ('0),
      .carry_i(1'b1),
      .sum_o  (round_im)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      qt_valid_q <= 1'b0;
      qr_valid_q <= 1'b0;
      out_we_o   <= 1'b0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      qt_valid_q <= 1'b0;
      qr_valid_q <= 1'b0;
      out_we_o   <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      qt_valid_q <= round_valid_i;
      qr_valid_q <= qt_valid_q;
      out_we_o   <= qr_valid_q;
      if (quant_start_i) overflow_q <= 1'b0;
      else if (qr_valid_q && (out_of_range(qr_re_q) || out_of_range(qr_im_q))) begin
        overflow_q <= 1'b1;
      end
    end
  end

  function automatic logic out_of_range(logic signed [QuantW-1:0] value);
    return (value > QuantW'(OutMax)) || (value < -QuantW'(OutMax));
  endfunction

  function automatic logic signed [OutPartW-1:0] saturate(logic signed [QuantW-1:0] value);
    if (value > QuantW'(OutMax)) return OutPartW'(OutMax);
    if (value < -QuantW'(OutMax)) return -OutPartW'(OutMax);
    return OutPartW'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    qt_index_q <= index_i;
    qt_round_q <= (shift_i >= 1);
    qt_re_q <= quant_shift(re_i, shift_i);
    qt_im_q <= quant_shift(im_i, shift_i);
    qr_index_q <= qt_index_q;
    qr_re_q <= qt_round_q ? QuantW'(round_re >>> 1) : qt_re_q;
    qr_im_q <= qt_round_q ? QuantW'(round_im >>> 1) : qt_im_q;
    out_index_o <= qr_index_q;
    out_value_o.re <= saturate(qr_re_q);
    out_value_o.im <= saturate(qr_im_q);
  end

  assign out_exp_o = WeightExpW'(exp_q);

  assign vec_exp_o = exp_q;

`ifndef SYNTHESIS
  // the rounding pipeline carries only what entered it
  a_round_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    qt_valid_q |-> $past(round_valid_i));

  a_clip_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    qr_valid_q |-> $past(qt_valid_q));

  a_write_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) out_we_o |-> $past(qr_valid_q));

  a_one_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !(top_valid_i && round_valid_i));

  // one step up the exponent is always enough
  logic redo_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) redo_pass_q <= 1'b0;
    else if (clear_i) redo_pass_q <= 1'b0;
    else if (quant_start_i) redo_pass_q <= quant_redo_i;
  end

  a_redo_enough :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) redo_pass_q |-> !redo_o);
`endif

endmodule
