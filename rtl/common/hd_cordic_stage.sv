module hd_cordic_stage #(
    parameter int unsigned Width = 24,
    parameter int unsigned Shift = 0,
    parameter int unsigned TagW = 1,
    parameter bit ExtDir = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic valid_i,
    input logic vec_i,
    input logic ident_i,
    input logic [TagW-1:0] tag_i,
    input logic signed [Width-1:0] x_i,
    input logic signed [Width-1:0] y_i,
    input logic dir_ext_i,

    output logic valid_o,
    output logic vec_o,
    output logic ident_o,
    output logic [TagW-1:0] tag_o,
    output logic signed [Width-1:0] x_o,
    output logic signed [Width-1:0] y_o,
    output logic dir_o
);

  localparam int unsigned HighW = Width / 4;
  localparam int unsigned LowW = Width - HighW;

  logic dir_q;
  logic clockwise;
  logic signed [Width-1:0] x_shifted;
  logic signed [Width-1:0] y_shifted;
  logic signed [Width-1:0] x_next;
  logic signed [Width-1:0] y_next;
  (* keep *) logic signed [Width-1:0] x_plus;
  (* keep *) logic signed [Width-1:0] x_minus;
  (* keep *) logic signed [Width-1:0] y_plus;
  (* keep *) logic signed [Width-1:0] y_minus;

  // Each adder is split, with its upper part formed for both carries, because synthesis builds a
  // plain 32-bit sum as one ripple chain that misses the clock.
  function automatic logic [Width-1:0] add_select(logic [Width-1:0] a, logic [Width-1:0] b,
                                                  logic carry_in);
    logic [LowW:0] low;
    logic [HighW-1:0] high_carry;
    logic [HighW-1:0] high_plain;
    low = {1'b0, a[LowW-1:0]} + {1'b0, b[LowW-1:0]} + (LowW + 1)'(carry_in);
    high_plain = a[Width-1:LowW] + b[Width-1:LowW];
    high_carry = a[Width-1:LowW] + b[Width-1:LowW] + 1'b1;
    return {low[LowW] ? high_carry : high_plain, low[LowW-1:0]};
  endfunction

  // direction of this micro-rotation
  always_comb begin
    if (vec_i) begin
      clockwise = !y_i[Width-1];
    end else if (ExtDir) begin
      clockwise = dir_ext_i;
    end else begin
      clockwise = dir_q;
    end
  end

  assign x_shifted = x_i >>> Shift;
  assign y_shifted = y_i >>> Shift;

  // Both sums are formed and the direction picks one afterwards, so the select and its fan-out
  // run beside the adders instead of ahead of them. The sums are kept, because synthesis would
  // otherwise merge a sum and a difference chosen against each other into one adder with the
  // select on its input.
  assign x_plus = add_select(x_i, y_shifted, 1'b0);
  assign x_minus = add_select(x_i, ~y_shifted, 1'b1);
  assign y_plus = add_select(y_i, x_shifted, 1'b0);
  assign y_minus = add_select(y_i, ~x_shifted, 1'b1);

  always_comb begin
    if (ident_i) begin
      x_next = x_i;
      y_next = y_i;
    end else if (clockwise) begin
      x_next = x_plus;
      y_next = y_minus;
    end else begin
      x_next = x_minus;
      y_next = y_plus;
    end
  end

  // direction kept from the vectoring element of the row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_q <= 1'b0;
    end else if (clear_i) begin
      dir_q <= 1'b0;
    end else if (valid_i && vec_i) begin
      dir_q <= clockwise;
    end
  end

  assign dir_o = dir_q;

  // element control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      vec_o   <= 1'b0;
      ident_o <= 1'b0;
      tag_o   <= '0;
    end else if (clear_i) begin
      valid_o <= 1'b0;
      vec_o   <= 1'b0;
      ident_o <= 1'b0;
      tag_o   <= '0;
    end else begin
      valid_o <= valid_i;
      vec_o   <= vec_i;
      ident_o <= ident_i;
      tag_o   <= tag_i;
    end
  end

  // element data
  always_ff @(posedge clk_i) begin
    x_o <= x_next;
    y_o <= y_next;
  end

`ifndef SYNTHESIS
  a_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {x_o, y_o, tag_o}
  ));
`endif

endmodule
