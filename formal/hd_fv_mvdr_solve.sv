module hd_mvdr_solve
  import hd_pkg::*;
#(
    parameter  hd_cfg_t     Cfg   = HdCfgLarge,
    localparam int unsigned Lanes = Cfg.MvdrMacs
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // job
    input logic start_i,
    input logic [AngleCountW-1:0] count_i,
    input logic [$clog2(Cfg.NumCh+1)-1:0] num_ch_i,
    input hd_cplx16_t [Cfg.NumAngles-1:0][Cfg.NumCh-1:0] steer_i,
    input logic [Cfg.NumCh-1:0][QrW-1:0] diag_i,

    // factor reads, data one cycle after the enable
    output logic rd_en_o,
    output logic rd_qh_o,
    output logic [ChIdxW-1:0] rd_row_o,
    output logic [ChIdxW-1:0] rd_col_o,
    input hd_cplx_qr_t rd_data_i,
    output logic factor_done_o,

    // weights, written once the result register is granted
    output logic out_req_o,
    input logic out_grant_i,
    output logic [Lanes-1:0] out_we_o,
    output logic [Lanes-1:0][$clog2(Cfg.NumAngles)-1:0] out_angle_o,
    output logic [Lanes-1:0][ChIdxW-1:0] out_index_o,
    output hd_cplx16_t [Lanes-1:0] out_value_o,
    output logic [Lanes-1:0] out_exp_we_o,
    output logic [Lanes-1:0][WeightExpW-1:0] out_exp_o,

    output logic done_o,
    output logic busy_o,
    output logic moved_o
);

  // Stand-in for the solver with the control order of the real one and free timing: reads of
  // the factor and one factor release after the start, one grant request, and the end only
  // after both. The choices are left undriven and made free by the proof script.
  logic read_choice;
  logic release_choice;
  logic request_choice;
  logic end_choice;
  logic busy_q;
  logic released_q;
  logic granted_q;

  assign rd_en_o = busy_q && !released_q && read_choice;
  assign factor_done_o = busy_q && !released_q && release_choice;
  assign out_req_o = busy_q && !granted_q && request_choice;
  assign done_o = busy_q && released_q && granted_q && end_choice;
  assign busy_o = busy_q;
  assign moved_o = 1'b0;

  assign rd_qh_o = 1'b0;
  assign rd_row_o = '0;
  assign rd_col_o = '0;
  assign out_we_o = '0;
  assign out_angle_o = '0;
  assign out_index_o = '0;
  assign out_value_o = '0;
  assign out_exp_we_o = '0;
  assign out_exp_o = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      released_q <= 1'b0;
      granted_q  <= 1'b0;
    end else if (clear_i) begin
      busy_q     <= 1'b0;
      released_q <= 1'b0;
      granted_q  <= 1'b0;
    end else begin
      if (start_i) begin
        busy_q     <= 1'b1;
        released_q <= 1'b0;
        granted_q  <= 1'b0;
      end
      if (factor_done_o) released_q <= 1'b1;
      if (out_req_o && out_grant_i) granted_q <= 1'b1;
      if (done_o) busy_q <= 1'b0;
    end
  end

endmodule
