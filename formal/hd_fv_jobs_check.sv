module hd_fv_jobs_check
  import hd_pkg::*;
#(
    parameter int unsigned Bound = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear,
    input logic [NumRings-1:0] admit,
    input logic [NumRings-1:0][15:0] head_idx,
    input logic [NumRings-1:0] cons_wr,
    input logic [15:0] position_wdata,
    input logic rec_valid_o,
    input logic rec_ready_i,
    input logic [1:0] rec_ring,
    input logic [15:0] rec_index
);

  localparam int unsigned AgeW = (Bound > 0) ? $clog2(Bound + 1) : 1;

  logic [NumRings-1:0][15:0] admit_next_q;
  logic [NumRings-1:0][15:0] rec_next_q;
  logic [NumRings-1:0][AgeW-1:0] age_q;
  logic [NumRings-1:0] pending;
  logic [NumRings-1:0] progress;
  logic rec_leave;
  logic order_ok;

  assign rec_leave = rec_valid_o && rec_ready_i;
  // ring indices run modulo 2^16
  assign order_ok  = 16'(rec_index - rec_next_q[rec_ring]) <
      16'(admit_next_q[rec_ring] - rec_next_q[rec_ring]);

  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      progress[r] = rec_leave && (rec_ring == 2'(r));
      pending[r]  = admit_next_q[r] != rec_next_q[r];
    end
  end

  // next index to admit and lowest index still owed a record, per ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_next_q <= '0;
      rec_next_q   <= '0;
      age_q        <= '0;
    end else if (clear) begin
      admit_next_q <= '0;
      rec_next_q   <= '0;
      age_q        <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        if (cons_wr[r]) begin
          admit_next_q[r] <= position_wdata;
          rec_next_q[r]   <= position_wdata;
        end else begin
          if (admit[r]) admit_next_q[r] <= head_idx[r] + 16'd1;
          if (progress[r]) rec_next_q[r] <= rec_index + 16'd1;
        end
        if (progress[r] || !pending[r] || cons_wr[r]) age_q[r] <= '0;
        else if (age_q[r] != '1) age_q[r] <= age_q[r] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (!init_q && rst_ni && !clear) begin
      for (int r = 0; r < NumRings; r++) begin
        if (admit[r]) assert (head_idx[r] == admit_next_q[r]);
        if (Bound > 0) assert (32'(age_q[r]) < Bound);
      end
      if (rec_leave) assert (order_ok);
      cover (rec_leave && (rec_index == 16'd1));
    end
  end
`endif

`ifndef SYNTHESIS
  a_admit_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear) admit != '0 |-> head_idx[$clog2(
      admit
  )] == admit_next_q[$clog2(
      admit
  )]);

  a_record_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear) rec_leave |-> order_ok);

  if (Bound > 0) begin : g_bound
    for (genvar r = 0; r < NumRings; r++) begin : g_ring
      a_record_within_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni || clear)
        pending[r] && !cons_wr[r] |-> ##[0:Bound-1] (progress[r] || !pending[r] || cons_wr[r]));
    end
  end
`endif

endmodule
