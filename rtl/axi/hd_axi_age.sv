module hd_axi_age
  import hd_pkg::*;
#(
    parameter int unsigned NumEntries = AxiMaxOutstanding,
    localparam int unsigned IdxW = $clog2(NumEntries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic [BusTimeoutW-1:0] now_i,
    input logic [BusTimeoutW-1:0] bound_i,

    // transactions, started in the cycle before their first valid
    input logic            start_i,
    input logic [IdxW-1:0] start_idx_i,
    input logic            end_i,
    input logic [IdxW-1:0] end_idx_i,

    output logic [NumEntries-1:0] used_o,
    output logic                  timeout_o
);

  // The stamp counter wraps every 2^BusTimeoutW cycles. Each entry counts the wraps it has seen up
  // to two, which keeps the age exact below twice the counter range and above any bound past it.
  localparam int unsigned EpochW = 2;
  localparam int unsigned AgeW = BusTimeoutW + EpochW;
  localparam logic [EpochW-1:0] EpochMax = EpochW'(2);

  logic [NumEntries-1:0]                  used_q;
  logic [NumEntries-1:0][BusTimeoutW-1:0] stamp_q;
  logic [NumEntries-1:0][     EpochW-1:0] epoch_q;
  logic [NumEntries-1:0]                  fired_q;
  logic [NumEntries-1:0][ NumEntries-1:0] older_q;
  logic                                   wrap;

  assign wrap = (now_i == '1);

  // entries and their order, row i marks the entries that i is older than
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q  <= '0;
      stamp_q <= '0;
      epoch_q <= '0;
      older_q <= '0;
    end else if (clear_i) begin
      used_q <= '0;
    end else begin
      for (int i = 0; i < NumEntries; i++) begin
        if (wrap && used_q[i] && (epoch_q[i] != EpochMax)) begin
          epoch_q[i] <= epoch_q[i] + 1'b1;
        end
      end

      if (end_i) begin
        used_q[end_idx_i] <= 1'b0;
      end

      if (start_i) begin
        used_q[start_idx_i]  <= 1'b1;
        stamp_q[start_idx_i] <= now_i;
        epoch_q[start_idx_i] <= EpochW'(wrap);
        older_q[start_idx_i] <= '0;
        for (int i = 0; i < NumEntries; i++) begin
          if (IdxW'(i) != start_idx_i) older_q[i][start_idx_i] <= 1'b1;
        end
      end
    end
  end

  // oldest entry, skipped in the cycle of its end
  logic [NumEntries-1:0] oldest;
  logic                  pick_valid;
  logic [      IdxW-1:0] pick_idx;

  always_comb begin
    for (int i = 0; i < NumEntries; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < NumEntries; j++) begin
        beaten |= used_q[j] && older_q[j][i];
      end
      oldest[i] = used_q[i] && !beaten;
    end
  end

  // one-hot select of the oldest entry
  logic [BusTimeoutW-1:0] pick_stamp;
  logic [     EpochW-1:0] pick_epoch;

  always_comb begin
    pick_idx   = '0;
    pick_stamp = '0;
    pick_epoch = '0;
    for (int i = 0; i < NumEntries; i++) begin
      if (oldest[i]) begin
        pick_idx |= IdxW'(i);
        pick_stamp |= stamp_q[i];
        pick_epoch |= epoch_q[i];
      end
    end
  end

  assign pick_valid = (oldest != '0) && !(end_i && oldest[end_idx_i]);

  // age pipeline: pick, subtract, compare
  logic                   sel_valid_q;
  logic [       IdxW-1:0] sel_idx_q;
  logic [BusTimeoutW-1:0] sel_stamp_q;
  logic [     EpochW-1:0] sel_epoch_q;
  logic [BusTimeoutW-1:0] sel_now_q;
  logic                   age_valid_q;
  logic [       IdxW-1:0] age_idx_q;
  logic [       AgeW-1:0] age_q;
  logic                   fire;
  logic                   timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_idx_q   <= '0;
      sel_stamp_q <= '0;
      sel_epoch_q <= '0;
      sel_now_q   <= '0;
      age_valid_q <= 1'b0;
      age_idx_q   <= '0;
      age_q       <= '0;
    end else if (clear_i) begin
      sel_valid_q <= 1'b0;
      age_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= pick_valid;
      sel_idx_q   <= pick_idx;
      sel_stamp_q <= pick_stamp;
      sel_epoch_q <= pick_epoch;
      sel_now_q   <= now_i;
      age_valid_q <= sel_valid_q;
      age_idx_q   <= sel_idx_q;
      age_q       <= {sel_epoch_q, sel_now_q} - AgeW'(sel_stamp_q);
    end
  end

  assign fire = age_valid_q && (age_q > AgeW'(bound_i)) && !fired_q[age_idx_q];

  // a start clears the flag of its entry, also against a late fire of the entry's last user
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q   <= '0;
      timeout_q <= 1'b0;
    end else if (clear_i) begin
      fired_q   <= '0;
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= fire;
      if (fire) fired_q[age_idx_q] <= 1'b1;
      if (start_i) fired_q[start_idx_i] <= 1'b0;
    end
  end

  assign used_o    = used_q;
  assign timeout_o = timeout_q;

`ifndef SYNTHESIS
  a_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    start_i |-> !used_q[start_idx_i]);

  a_end_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) end_i |-> used_q[end_idx_i]);

  a_one_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest));

  a_oldest_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used_q != '0) |-> (oldest != '0));

  // entries whose timeout was reported since their last start
  logic [NumEntries-1:0] reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else if (clear_i) begin
      reported_q <= '0;
    end else begin
      if (fire) reported_q[age_idx_q] <= 1'b1;
      if (start_i) reported_q[start_idx_i] <= 1'b0;
    end
  end

  a_fire_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fire |-> !reported_q[age_idx_q]);
`endif

endmodule
