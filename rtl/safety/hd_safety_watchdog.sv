module hd_safety_watchdog
  import hd_pkg::*;
#(
    parameter int unsigned NumMon = NumStages,
    parameter int unsigned BoundW = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic freeze_i,

    input hd_stage_mon_t [NumMon-1:0] stage_mon_i,
    input logic [BoundW-1:0] bound_i,

    output logic trip_o,
    output logic hung_o
);

  localparam int unsigned CountW = BoundW + 1;

  logic [NumMon-1:0] trip;
  logic [NumMon-1:0] hung;
  logic trip_q;

  for (genvar i = 0; i < NumMon; i++) begin : g_stage
    logic [CountW-1:0] count_q;
    logic tripped_q;
    logic stalled;
    logic over;

    assign stalled = stage_mon_i[i].busy && !stage_mon_i[i].moved;
    assign over = count_q > CountW'(bound_i);
    assign trip[i] = over && !tripped_q && !clear_i && !freeze_i;
    assign hung[i] = tripped_q;

    // Counting stops at the trip to avoid a wrap back under the bound. A freeze keeps the count
    // cleared but not the trip flag, because the own alive counter stays held until the stage
    // that tripped moves or goes idle.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q   <= '0;
        tripped_q <= 1'b0;
      end else if (clear_i || !stalled) begin
        count_q   <= '0;
        tripped_q <= 1'b0;
      end else if (freeze_i) begin
        count_q <= '0;
      end else begin
        if (trip[i]) tripped_q <= 1'b1;
        if (!tripped_q && !over) count_q <= count_q + 1'b1;
      end
    end

`ifndef SYNTHESIS
    a_held_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> count_q == '0 && !tripped_q);

    a_frozen_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni) freeze_i |=> count_q == '0);

    // the count stops at the first cycle over the bound, also when the bound is lowered. The
    // previous cycle is kept in flops of its own because a lowered bound_i made $past() sample
    // the new value in the simulator
    logic [CountW-1:0] count_prev_q;
    logic over_prev_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_prev_q <= '0;
        over_prev_q  <= 1'b0;
      end else begin
        count_prev_q <= count_q;
        over_prev_q  <= over;
      end
    end

    a_count_stops :
    assert property (@(posedge clk_i) disable iff (!rst_ni) over_prev_q |-> count_q <= count_prev_q);
`endif
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trip_q <= 1'b0;
    end else begin
      trip_q <= |trip;
    end
  end

  assign trip_o = trip_q;
  assign hung_o = |hung;

`ifndef SYNTHESIS
  a_no_trip_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> !trip_o);
`endif

endmodule
