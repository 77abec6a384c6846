module hd_add_split #(
    parameter  int unsigned Width = 32,
    localparam int unsigned HighW = Width / 4,
    localparam int unsigned LowW  = Width - HighW
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  // The upper quarter is formed for both carries out of the lower part, because synthesis
  // otherwise builds a sum of this width as one ripple chain that misses the clock.
  logic [LowW:0] low;
  logic [HighW-1:0] high_plain;
  logic [HighW-1:0] high_carry;

  assign low = {1'b0, a_i[LowW-1:0]} + {1'b0, b_i[LowW-1:0]} + (LowW + 1)'(carry_i);
  assign high_plain = a_i[Width-1:LowW] + b_i[Width-1:LowW];
  assign high_carry = a_i[Width-1:LowW] + b_i[Width-1:LowW] + 1'b1;
  assign sum_o = {low[LowW] ? high_carry : high_plain, low[LowW-1:0]};

endmodule
