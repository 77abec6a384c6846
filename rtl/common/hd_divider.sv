module hd_divider #(
    parameter  int unsigned Width  = 35,
    parameter  int unsigned QuotW  = 15,
    localparam int unsigned CountW = $clog2(QuotW + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic in_valid_i,
    output logic in_ready_o,
    input logic [Width-1:0] num_i,
    input logic [Width-1:0] den_i,

    output logic out_valid_o,
    input logic out_ready_i,
    output logic [QuotW-1:0] quot_o
);

  // restoring division of a proper fraction, one quotient bit per cycle
  typedef enum logic [1:0] {
    DivIdle,
    DivRun,
    DivDone
  } div_state_e;

  div_state_e state_q;
  logic [CountW-1:0] count_q;
  logic [Width-1:0] rem_q;
  logic [Width-1:0] den_q;
  logic [QuotW-1:0] quot_q;

  logic [Width:0] rem_shift;
  logic [Width+1:0] rem_diff;
  logic fits;

  assign rem_shift = {rem_q, 1'b0};
  assign rem_diff = {1'b0, rem_shift} - {2'b00, den_q};
  assign fits = !rem_diff[Width+1];

  assign in_ready_o = (state_q == DivIdle);
  assign out_valid_o = (state_q == DivDone);
  assign quot_o = quot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DivIdle;
      count_q <= '0;
      rem_q   <= '0;
      den_q   <= '0;
      quot_q  <= '0;
    end else if (clear_i) begin
      state_q <= DivIdle;
      count_q <= '0;
      rem_q   <= '0;
      den_q   <= '0;
      quot_q  <= '0;
    end else begin
      unique case (state_q)
        DivIdle: begin
          if (in_valid_i) begin
            den_q   <= den_i;
            rem_q   <= num_i;
            count_q <= CountW'(QuotW);
            quot_q  <= '0;
            // a quotient of one or more saturates, which also covers a zero divisor
            if (num_i >= den_i) begin
              quot_q  <= '1;
              state_q <= DivDone;
            end else begin
              state_q <= DivRun;
            end
          end
        end

        DivRun: begin
          quot_q <= {quot_q[QuotW-2:0], fits};
          if (fits) rem_q <= rem_diff[Width-1:0];
          else rem_q <= rem_shift[Width-1:0];
          count_q <= count_q - 1'b1;
          if (count_q == CountW'(1)) state_q <= DivDone;
        end

        DivDone: begin
          if (out_ready_i) state_q <= DivIdle;
        end

        default: state_q <= DivIdle;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_rem_below_den :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    state_q == DivRun |-> rem_q < den_q);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      quot_o
  ));
`endif

endmodule
