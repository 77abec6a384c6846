module hd_alive
  import hd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // monitored sources
    input logic [NumAliveSrc-1:0] alive_strobe_i,
    input logic [NumAliveSrc-1:0][AliveCountW-1:0] alive_count_i,
    input hd_alive_cfg_t [NumAliveSrc-1:0] cfg_i,

    // own counter
    input logic [AlivePeriodW-1:0] own_period_i,
    input logic own_hold_i,
    output logic [AliveCountW-1:0] own_count_o,
    output logic own_strobe_o,

    output hd_alive_fault_t [NumAliveSrc-1:0] fault_o
);

  localparam int unsigned NumSources = NumAliveSrc;
  localparam int unsigned CountW = AliveCountW;
  localparam int unsigned WinW = AliveWindowW;
  localparam int unsigned GapW = WinW + 1;
  localparam int unsigned PeriodW = AlivePeriodW;

  // inputs registered at the port, which keeps the input delay off the window checks. strobe
  // and counter move together, so the interval between two strobes is unchanged
  logic [NumSources-1:0] strobe_q;
  logic [NumSources-1:0][CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
      count_q  <= '0;
    end else begin
      strobe_q <= alive_strobe_i;
      count_q  <= alive_count_i;
    end
  end

  // source monitors
  for (genvar s = 0; s < NumSources; s++) begin : g_source
    logic armed_q;
    logic [CountW-1:0] last_count_q;
    logic [GapW-1:0] gap_q;
    hd_alive_fault_t fault_q;
    logic [CountW-1:0] expected;
    logic late;
    logic checked;
    logic stall;
    logic jump;
    logic early;
    logic expiry;
    logic failed;

    // a strobe in the cycle of the expiry belongs to the expiry and is not judged
    assign expected = last_count_q + cfg_i[s].increment;
    assign late = gap_q > GapW'(cfg_i[s].win_max);
    assign checked = cfg_i[s].enable && armed_q && strobe_q[s] && !late;
    assign stall = checked && (count_q[s] == last_count_q);
    assign jump = checked && !stall && (count_q[s] != expected);
    assign early = checked && (gap_q < GapW'(cfg_i[s].win_min));
    assign expiry = cfg_i[s].enable && armed_q && late;
    assign failed = stall || jump || early || expiry;

    // the gap counter runs only while armed, so it never passes win_max + 1
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q      <= 1'b0;
        last_count_q <= '0;
        gap_q        <= '0;
        fault_q      <= '0;
      end else begin
        fault_q.stall  <= stall;
        fault_q.jump   <= jump;
        fault_q.early  <= early;
        fault_q.expiry <= expiry;

        if (!cfg_i[s].enable || failed) begin
          armed_q <= 1'b0;
        end else if (strobe_q[s]) begin
          armed_q      <= 1'b1;
          last_count_q <= count_q[s];
          gap_q        <= GapW'(1);
        end else if (armed_q) begin
          gap_q <= gap_q + 1'b1;
        end
      end
    end

    assign fault_o[s] = fault_q;

`ifndef SYNTHESIS
    a_stall_or_jump :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(fault_q.stall && fault_q.jump));

    a_fault_when_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (fault_q != '0) |-> $past(
        cfg_i[s].enable
    ));

    a_gap_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) armed_q && $stable(
        cfg_i[s].win_max
    ) |-> gap_q <= GapW'(cfg_i[s].win_max) + GapW'(1));

    a_expiry_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault_q.expiry |->
        !(fault_q.stall || fault_q.jump || fault_q.early));

    a_fault_disarms :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fault_q != '0 |-> !armed_q);
`endif
  end

  // own alive counter, whose phase restarts while held so that the first step after a hold
  // comes a whole period later, as after reset
  logic [PeriodW-1:0] own_phase_q;
  logic [CountW-1:0] own_count_q;
  logic own_strobe_q;
  logic own_fire;

  assign own_fire = !own_hold_i && (own_phase_q >= own_period_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_phase_q  <= PeriodW'(1);
      own_count_q  <= '0;
      own_strobe_q <= 1'b0;
    end else begin
      own_strobe_q <= own_fire;
      if (own_fire || own_hold_i) begin
        own_phase_q <= PeriodW'(1);
      end else begin
        own_phase_q <= own_phase_q + 1'b1;
      end
      if (own_fire) begin
        own_count_q <= own_count_q + 1'b1;
      end
    end
  end

  assign own_count_o  = own_count_q;
  assign own_strobe_o = own_strobe_q;

`ifndef SYNTHESIS
  // cycles since the last own strobe or the end of a hold, for the period check
  logic [PeriodW:0] own_gap_q;
  logic [PeriodW-1:0] own_period_last_q;
  logic own_period_moved_q;
  logic own_period_moved;

  assign own_period_moved = own_period_i != own_period_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_gap_q          <= '0;
      own_period_last_q  <= '0;
      own_period_moved_q <= 1'b1;
    end else begin
      own_period_last_q <= own_period_i;
      if (own_hold_i) begin
        own_gap_q          <= '0;
        own_period_moved_q <= own_period_moved;
      end else if (own_strobe_o) begin
        own_gap_q          <= (PeriodW + 1)'(1);
        own_period_moved_q <= own_period_moved;
      end else begin
        own_gap_q          <= own_gap_q + 1'b1;
        own_period_moved_q <= own_period_moved_q || own_period_moved;
      end
    end
  end

  a_own_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_strobe_o && !own_period_moved_q && !own_period_moved && own_period_i != '0
      |-> own_gap_q == (PeriodW + 1)'(own_period_i));

  a_own_not_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !own_period_moved_q && !own_period_moved && own_period_i != '0 |-> own_gap_q <= (PeriodW + 1)'(own_period_i));

  a_own_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) own_strobe_o |-> own_count_o == $past(
      own_count_o
  ) + 1'b1);

  a_own_count_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !own_strobe_o |-> own_count_o == $past(
      own_count_o
  ));
`endif

endmodule
