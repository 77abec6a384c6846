module hd_secded_dec #(
    localparam int unsigned DataW  = 32,
    localparam int unsigned CheckW = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic valid_i,
    input logic [DataW-1:0] data_i,
    input logic [CheckW-1:0] check_i,

    output logic valid_o,
    output logic [DataW-1:0] data_o,
    output logic corr_o,
    output logic uncorr_o
);

  // The columns of the check matrix come from the encoder applied to one-hot
  // words, so the code table exists only in the encoder.
  logic [DataW-1:0][CheckW-1:0] column;

  for (genvar j = 0; j < DataW; j++) begin : g_column
    hd_secded_enc u_column (
        .data_i (DataW'(1) << j),
        .check_o(column[j])
    );
  end

  // syndrome stage
  logic [CheckW-1:0] recomputed;
  logic valid_q;
  logic [DataW-1:0] data_q;
  logic [CheckW-1:0] syndrome_q;

  hd_secded_enc u_syndrome (
      .data_i (data_i),
      .check_o(recomputed)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q     <= data_i;
    syndrome_q <= recomputed ^ check_i;
  end

  // correction stage
  logic [DataW-1:0] flip;
  logic data_error;
  logic check_error;
  logic corrected;
  logic uncorrectable;

  for (genvar j = 0; j < DataW; j++) begin : g_flip
    assign flip[j] = (syndrome_q == column[j]);
  end

  assign data_error = |flip;
  assign check_error = (syndrome_q != '0) && ((syndrome_q & (syndrome_q - 1'b1)) == '0);
  assign corrected = data_error || check_error;
  assign uncorrectable = (syndrome_q != '0) && !corrected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      corr_o   <= 1'b0;
      uncorr_o <= 1'b0;
    end else if (clear_i) begin
      valid_o  <= 1'b0;
      corr_o   <= 1'b0;
      uncorr_o <= 1'b0;
    end else begin
      valid_o  <= valid_q;
      corr_o   <= valid_q && corrected;
      uncorr_o <= valid_q && uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= data_q ^ flip;
  end

`ifndef SYNTHESIS
  // distinct columns of odd weight three or more give a distance of four
  logic code_ok;

  always_comb begin
    code_ok = 1'b1;
    for (int j = 0; j < DataW; j++) begin
      if (($countones(column[j]) < 3) || !(^column[j])) code_ok = 1'b0;
      for (int k = j + 1; k < DataW; k++) begin
        if (column[j] == column[k]) code_ok = 1'b0;
      end
    end
  end

  a_code_distance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) code_ok);

  a_flags_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(corr_o && uncorr_o));

  a_flags_need_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (corr_o || uncorr_o) |-> valid_o);

  // A clear acts on the edge where disable iff already sees it low, so every attempt that
  // expects a word to move on also requires no clear at its first edge.
  a_clean_word_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && valid_i && (recomputed == check_i) |=> ##1 valid_o && !corr_o && !uncorr_o &&
      (data_o == $past(
      data_i, 2
  )));

  a_even_syndrome_uncorrectable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && valid_q && (syndrome_q != '0) && !(^syndrome_q) |=> uncorr_o);

  a_correction_one_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && valid_q |=> $countones(
      data_o ^ $past(data_q)
  ) <= (corr_o ? 1 : 0));
`endif

endmodule
