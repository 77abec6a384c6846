module hd_jobs_rdmux
  import hd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic fetch_ok_i,

    // snapshot reads of admitted jobs
    input  logic       snap_valid_i,
    input  hd_rd_cmd_t snap_cmd_i,
    output logic       snap_grant_o,

    // descriptor prefetch
    input  logic       [NumRings-1:0] pf_valid_i,
    input  hd_rd_cmd_t [NumRings-1:0] pf_cmd_i,
    output logic       [NumRings-1:0] pf_grant_o,

    // codebook load
    input  logic       cb_valid_i,
    input  hd_rd_cmd_t cb_cmd_i,
    output logic       cb_grant_o,

    // to the read engine
    output logic       rd_cmd_valid_o,
    input  logic       rd_cmd_ready_i,
    output hd_rd_cmd_t rd_cmd_o
);

  localparam int unsigned NumShared = NumRings + 1;
  localparam int unsigned PtrW = $clog2(NumShared);
  localparam int unsigned PaddedW = 1 << PtrW;

  logic valid_q;
  hd_rd_cmd_t cmd_q;
  logic load;
  logic [PaddedW-1:0] request;
  logic [PaddedW-1:0] shared_grant;
  hd_rd_cmd_t [PaddedW-1:0] shared_cmd;
  logic [PtrW-1:0] last_q;
  logic [PtrW-1:0] pick;
  logic any_shared;
  logic [PtrW:0] index;

  assign load = fetch_ok_i && (!valid_q || rd_cmd_ready_i);
  assign request = PaddedW'({cb_valid_i, pf_valid_i});
  always_comb begin
    shared_cmd = '0;
    shared_cmd[NumRings-1:0] = pf_cmd_i;
    shared_cmd[NumRings] = cb_cmd_i;
  end

  // round-robin over prefetch and codebook, starting after the last grant
  always_comb begin
    pick = '0;
    any_shared = 1'b0;
    for (int k = NumShared; k >= 1; k--) begin
      index = {1'b0, last_q} + (PtrW + 1)'(k);
      if (index >= (PtrW + 1)'(NumShared)) index = index - (PtrW + 1)'(NumShared);
      if (request[index[PtrW-1:0]]) begin
        pick = index[PtrW-1:0];
        any_shared = 1'b1;
      end
    end
  end

  // snapshot reads go first
  assign snap_grant_o = load && snap_valid_i;

  always_comb begin
    shared_grant = '0;
    if (load && !snap_valid_i && any_shared) shared_grant[pick] = 1'b1;
  end

  assign pf_grant_o = shared_grant[NumRings-1:0];
  assign cb_grant_o = shared_grant[NumRings];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      cmd_q   <= '0;
      last_q  <= '0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      cmd_q   <= '0;
      last_q  <= '0;
    end else begin
      if (snap_grant_o) begin
        valid_q <= 1'b1;
        cmd_q   <= snap_cmd_i;
      end else if (shared_grant != '0) begin
        valid_q <= 1'b1;
        cmd_q   <= shared_cmd[pick];
        last_q  <= pick;
      end else if (rd_cmd_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign rd_cmd_valid_o = valid_q;
  assign rd_cmd_o = cmd_q;

`ifndef SYNTHESIS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(
      rd_cmd_o
  ));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({snap_grant_o, shared_grant}));

  a_no_fetch_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !fetch_ok_i |-> !snap_grant_o && (shared_grant == '0));
`endif

endmodule
