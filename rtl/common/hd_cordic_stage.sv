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

  logic dir_q;
  logic clockwise;
  logic signed [Width-1:0] x_shifted;
  logic signed [Width-1:0] y_shifted;
  logic signed [Width-1:0] x_next;
  logic signed [Width-1:0] y_next;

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

  always_comb begin
    if (ident_i) begin
      x_next = x_i;
      y_next = y_i;
    end else if (clockwise) begin
      x_next = x_i + y_shifted;
      y_next = y_i - x_shifted;
    end else begin
      x_next = x_i - y_shifted;
      y_next = y_i + x_shifted;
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
