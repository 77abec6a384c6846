module hd_qr_cordic
  import hd_pkg::*;
  import hd_qr_pkg::*;
#(
    parameter int unsigned TagW = 1,
    parameter bit ExtCtrl = 1'b0,
    parameter bit HalfTurn = 1'b1,
    parameter int unsigned InFrac = 0,
    parameter int unsigned OutFrac = 0,
    localparam int unsigned InW = QrW + InFrac,
    localparam int unsigned OutW = QrW + OutFrac
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic valid_i,
    input logic vec_i,
    input logic [TagW-1:0] tag_i,
    input logic signed [InW-1:0] x_i,
    input logic signed [InW-1:0] y_i,

    input logic ext_neg_i,
    input logic ext_ident_i,
    input logic [CordicIters-1:0] ext_dir_i,

    output logic neg_o,
    output logic ident_o,
    output logic [CordicIters-1:0] dir_o,

    output logic valid_o,
    output logic vec_o,
    output logic [TagW-1:0] tag_o,
    output logic signed [OutW-1:0] x_o,
    output logic signed [OutW-1:0] y_o
);

  // gain product, kept from GainKeep bits below the output LSB
  localparam int unsigned SumFrac = OutFrac + GainKeep;
  localparam int unsigned DropBits = CordicFrac + GainFrac - SumFrac;
  localparam int unsigned SumW = CordicW + GainFrac - DropBits + 1;
  localparam int unsigned Slices = (GainFrac + GainSliceW - 1) / GainSliceW;
  localparam int unsigned SliceProdW = CordicW + GainSliceW + 1;
  localparam logic signed [OutW-1:0] SatMax = {1'b0, {(OutW - 1) {1'b1}}};
  localparam logic signed [OutW-1:0] SatMin = -SatMax;
  localparam logic signed [SumW-1:0] RoundHalf = SumW'(1 << (GainKeep - 1));
  localparam int unsigned IdentUp = (SumFrac > CordicFrac) ? SumFrac - CordicFrac : 0;
  localparam int unsigned IdentDown = (CordicFrac > SumFrac) ? CordicFrac - SumFrac : 0;

  logic neg_q;
  logic ident_q;
  logic zero_input;
  logic use_ident;
  logic use_neg;
  logic signed [CordicW-1:0] x_wide;
  logic signed [CordicW-1:0] y_wide;

  logic stage_valid[CordicIters+1];
  logic stage_vec[CordicIters+1];
  logic stage_ident[CordicIters+1];
  logic [TagW-1:0] stage_tag[CordicIters+1];
  logic signed [CordicW-1:0] stage_x[CordicIters+1];
  logic signed [CordicW-1:0] stage_y[CordicIters+1];

  // Only an exactly zero vectoring input applies the identity rotation, because CORDIC would turn
  // it by a fixed, meaningless angle. A small input is still rotated, since skipping it would drop
  // its imaginary part from the row and bend every later column.
  assign zero_input = (x_i == '0) && (y_i == '0);

  always_comb begin
    if (vec_i) begin
      use_ident = zero_input;
      use_neg   = !zero_input && x_i[InW-1];
    end else if (ExtCtrl) begin
      use_ident = ext_ident_i;
      use_neg   = ext_neg_i;
    end else begin
      use_ident = ident_q;
      use_neg   = neg_q;
    end
  end

  assign x_wide = CordicW'(x_i) <<< (CordicFrac - InFrac);
  assign y_wide = CordicW'(y_i) <<< (CordicFrac - InFrac);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neg_q   <= 1'b0;
      ident_q <= 1'b0;
    end else if (clear_i) begin
      neg_q   <= 1'b0;
      ident_q <= 1'b0;
    end else if (valid_i && vec_i) begin
      neg_q   <= use_neg;
      ident_q <= use_ident;
    end
  end

  assign neg_o   = neg_q;
  assign ident_o = ident_q;

  // half-turn for a vectoring input with negative x
  if (HalfTurn) begin : gen_half_turn
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_valid[0] <= 1'b0;
        stage_vec[0]   <= 1'b0;
        stage_ident[0] <= 1'b0;
        stage_tag[0]   <= '0;
      end else if (clear_i) begin
        stage_valid[0] <= 1'b0;
        stage_vec[0]   <= 1'b0;
        stage_ident[0] <= 1'b0;
        stage_tag[0]   <= '0;
      end else begin
        stage_valid[0] <= valid_i;
        stage_vec[0]   <= vec_i;
        stage_ident[0] <= use_ident;
        stage_tag[0]   <= tag_i;
      end
    end

    always_ff @(posedge clk_i) begin
      stage_x[0] <= use_neg ? -x_wide : x_wide;
      stage_y[0] <= use_neg ? -y_wide : y_wide;
    end
  end else begin : gen_no_half_turn
    assign stage_valid[0] = valid_i;
    assign stage_vec[0]   = vec_i;
    assign stage_ident[0] = use_ident;
    assign stage_tag[0]   = tag_i;
    assign stage_x[0]     = x_wide;
    assign stage_y[0]     = y_wide;
  end

  // micro-rotations
  for (genvar i = 0; i < CordicIters; i++) begin : gen_stage
    hd_cordic_stage #(
        .Width (CordicW),
        .Shift (i),
        .TagW  (TagW),
        .ExtDir(ExtCtrl)
    ) u_stage (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .clear_i  (clear_i),
        .valid_i  (stage_valid[i]),
        .vec_i    (stage_vec[i]),
        .ident_i  (stage_ident[i]),
        .tag_i    (stage_tag[i]),
        .x_i      (stage_x[i]),
        .y_i      (stage_y[i]),
        .dir_ext_i(ext_dir_i[i]),
        .valid_o  (stage_valid[i+1]),
        .vec_o    (stage_vec[i+1]),
        .ident_o  (stage_ident[i+1]),
        .tag_o    (stage_tag[i+1]),
        .x_o      (stage_x[i+1]),
        .y_o      (stage_y[i+1]),
        .dir_o    (dir_o[i])
    );
  end

  // gain correction, one product per slice of the constant
  logic part_valid_q;
  logic part_vec_q;
  logic [TagW-1:0] part_tag_q;
  logic signed [SumW-1:0] part_x_q[Slices];
  logic signed [SumW-1:0] part_y_q[Slices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_vec_q   <= 1'b0;
      part_tag_q   <= '0;
    end else if (clear_i) begin
      part_valid_q <= 1'b0;
      part_vec_q   <= 1'b0;
      part_tag_q   <= '0;
    end else begin
      part_valid_q <= stage_valid[CordicIters];
      part_vec_q   <= stage_vec[CordicIters];
      part_tag_q   <= stage_tag[CordicIters];
    end
  end

  for (genvar s = 0; s < Slices; s++) begin : gen_slice
    localparam logic signed [GainSliceW:0] Slice = $signed(
        {1'b0, GainInv[s*GainSliceW+:GainSliceW]}
    );
    localparam int unsigned SliceDrop = DropBits - s * GainSliceW;

    logic signed [SliceProdW-1:0] prod_x;
    logic signed [SliceProdW-1:0] prod_y;

    assign prod_x = SliceProdW'(stage_x[CordicIters]) * SliceProdW'(Slice);
    assign prod_y = SliceProdW'(stage_y[CordicIters]) * SliceProdW'(Slice);

    // the identity rotation has no gain, so its element passes in the top slice unscaled
    always_ff @(posedge clk_i) begin
      if (stage_ident[CordicIters]) begin
        if (s == Slices - 1) begin
          part_x_q[s] <= SumW'(stage_x[CordicIters] >>> IdentDown) <<< IdentUp;
          part_y_q[s] <= SumW'(stage_y[CordicIters] >>> IdentDown) <<< IdentUp;
        end else begin
          part_x_q[s] <= '0;
          part_y_q[s] <= '0;
        end
      end else begin
        part_x_q[s] <= SumW'(prod_x >>> SliceDrop);
        part_y_q[s] <= SumW'(prod_y >>> SliceDrop);
      end
    end
  end

  // gain correction, sum with the rounding half
  logic gain_valid_q;
  logic gain_vec_q;
  logic [TagW-1:0] gain_tag_q;
  logic signed [SumW-1:0] gain_x_q;
  logic signed [SumW-1:0] gain_y_q;
  logic signed [SumW-1:0] sum_x;
  logic signed [SumW-1:0] sum_y;

  always_comb begin
    sum_x = RoundHalf;
    sum_y = RoundHalf;
    for (int s = 0; s < Slices; s++) begin
      sum_x = sum_x + part_x_q[s];
      sum_y = sum_y + part_y_q[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= 1'b0;
      gain_vec_q   <= 1'b0;
      gain_tag_q   <= '0;
    end else if (clear_i) begin
      gain_valid_q <= 1'b0;
      gain_vec_q   <= 1'b0;
      gain_tag_q   <= '0;
    end else begin
      gain_valid_q <= part_valid_q;
      gain_vec_q   <= part_vec_q;
      gain_tag_q   <= part_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    gain_x_q <= sum_x;
    gain_y_q <= sum_y;
  end

  // round and saturate
  function automatic logic signed [OutW-1:0] saturate(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    rounded = value >>> GainKeep;
    if (rounded > SumW'(SatMax)) begin
      return SatMax;
    end else if (rounded < SumW'(SatMin)) begin
      return SatMin;
    end
    return OutW'(rounded);
  endfunction

  // The outputs are saturated after the gain register and every reader registers them, which
  // keeps the stored-entry loop one cycle shorter.
  assign valid_o = gain_valid_q;
  assign vec_o   = gain_vec_q;
  assign tag_o   = gain_tag_q;
  assign x_o     = saturate(gain_x_q);
  assign y_o     = saturate(gain_y_q);

`ifndef SYNTHESIS
  initial begin
    assert (DropBits >= (Slices - 1) * GainSliceW)
    else $fatal(1, "gain slices would shift left");
    assert (CordicFrac >= InFrac)
    else $fatal(1, "cordic fraction too narrow");
    assert (SumW >= CordicW + IdentUp - IdentDown)
    else $fatal(1, "gain sum too narrow for the identity path");
  end

  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {x_o, y_o, tag_o}
  ));

  // without the half-turn stage every vectoring input must have x >= 0
  if (!HalfTurn) begin : gen_half_turn_check
    a_no_half_turn :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !use_neg);
  end

  if (ExtCtrl) begin : gen_ext_check
    a_rotate_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_i && vec_i));
  end
`endif

endmodule
