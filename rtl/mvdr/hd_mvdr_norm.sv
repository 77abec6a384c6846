module hd_mvdr_norm
  import hd_mvdr_pkg::*;
#(
    parameter int unsigned InW  = 40,
    parameter int unsigned OutW = 18,
    parameter int unsigned TagW = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                   valid_i,
    input logic signed [ InW-1:0] re_i,
    input logic signed [ InW-1:0] im_i,
    input logic signed [ExpW-1:0] exp_i,
    input logic        [TagW-1:0] tag_i,

    output logic                   valid_o,
    output logic signed [OutW-1:0] re_o,
    output logic signed [OutW-1:0] im_o,
    output logic signed [ExpW-1:0] exp_o,
    output logic                   zero_o,
    output logic        [TagW-1:0] tag_o
);

  // The mantissa's largest part gets its leading one at bit OutW - 2, and the shift truncates.
  typedef struct packed {
    logic signed [InW-1:0] re;
    logic signed [InW-1:0] im;
    logic signed [ExpW-1:0] exponent;
    logic [TagW-1:0] tag;
  } value_t;

  logic [2:0] valid_q;
  value_t [1:0] value_q;
  logic [InW-1:0] mag_q;
  logic [LenW-1:0] length_q;

  logic signed [ExpW-1:0] amount;
  logic signed [InW+OutW-1:0] wide_re;
  logic signed [InW+OutW-1:0] wide_im;

  assign amount = ExpW'(signed'({1'b0, length_q})) - ExpW'(OutW - 1);

  always_comb begin
    wide_re = (InW + OutW)'(value_q[1].re);
    wide_im = (InW + OutW)'(value_q[1].im);
    if (amount >= 0) begin
      wide_re = wide_re >>> amount;
      wide_im = wide_im >>> amount;
    end else begin
      wide_re = wide_re <<< (-amount);
      wide_im = wide_im <<< (-amount);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  // magnitude, bit length, shift
  always_ff @(posedge clk_i) begin
    value_q[0] <= '{re: re_i, im: im_i, exponent: exp_i, tag: tag_i};
    mag_q <= (re_i[InW-1] ? InW'(-re_i) : InW'(re_i)) | (im_i[InW-1] ? InW'(-im_i) : InW'(im_i));
    value_q[1] <= value_q[0];
    length_q <= bit_length(64'(mag_q));
    re_o <= OutW'(wide_re);
    im_o <= OutW'(wide_im);
    exp_o <= value_q[1].exponent + amount;
    zero_o <= (length_q == '0);
    tag_o <= value_q[1].tag;
  end

  assign valid_o = valid_q[2];

endmodule
