module hd_jobs_ring
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter int unsigned Ring = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // ring settings
    input logic                 enable_i,
    input logic                 fetch_ok_i,
    input logic [ AxiAddrW-1:0] desc_base_i,
    input logic [RingSizeW-1:0] size_i,
    input logic [ RingPtrW-1:0] desc_prod_i,
    input logic [ RingPtrW-1:0] cpl_host_cons_i,
    input logic                 cons_wr_i,
    input logic [ RingPtrW-1:0] cons_wdata_i,

    // descriptor landing
    input logic                           land_valid_i,
    input hd_land_t                       land_i,
    input logic        [Cfg.AxiDataW-1:0] land_data_i,
    input logic                           verdict_valid_i,
    input hd_verdict_t                    verdict_i,

    // prefetch read
    output logic       pf_valid_o,
    output hd_rd_cmd_t pf_cmd_o,
    input  logic       pf_grant_i,

    // head of the ring
    output logic                      head_valid_o,
    output hd_desc_t                  head_desc_o,
    output logic     [FaultCodeW-1:0] head_fault_o,
    output logic     [   ObjLenW-1:0] head_exp_len_o,
    output logic     [ReadBeatsW-1:0] head_beats_o,
    output logic     [  RingPtrW-1:0] head_idx_o,
    output logic                      space_ok_o,
    input  logic                      admit_i,

    // status
    output logic [      RingPtrW-1:0] cons_o,
    output logic [PrefetchCountW-1:0] held_o,
    output logic                      reading_o,
    output logic [NumDescBuffers-1:0] stale_o
);

  localparam int unsigned NumBuffers = NumDescBuffers;
  localparam int unsigned ReservedW = 176;
  localparam int unsigned KeepW = $bits(hd_desc_t) - ReservedW;
  localparam int unsigned DescWords = (KeepW + Cfg.AxiDataW - 1) / Cfg.AxiDataW;
  localparam int unsigned WideW = DescWords * Cfg.AxiDataW;
  localparam int unsigned BusBytes = Cfg.AxiDataW / 8;
  localparam logic [ReadBeatsW-1:0] DescBeats = ReadBeatsW'(DescBytes / BusBytes);
  localparam int unsigned SlotShift = $clog2(DescBytes);

  typedef enum logic [1:0] {
    BufEmpty,
    BufFetch,
    BufStale,
    BufReady
  } buffer_state_e;

  buffer_state_e [    NumBuffers-1:0]                 state_q;
  buffer_state_e [    NumBuffers-1:0]                 state_d;
  logic          [    NumBuffers-1:0][     KeepW-1:0] data_q;
  logic          [    NumBuffers-1:0][FaultCodeW-1:0] fault_q;
  logic          [    NumBuffers-1:0][   ObjLenW-1:0] exp_len_q;
  logic          [    NumBuffers-1:0][ReadBeatsW-1:0] beats_q;

  logic          [      RingPtrW-1:0]                 cons_q;
  logic          [      RingPtrW-1:0]                 pf_q;
  logic          [PrefetchCountW-1:0]                 held_q;
  logic                                               space_ok_q;
  logic                                               addr_fresh_q;
  logic          [      AxiAddrW-1:0]                 pf_addr_q;
  logic          [      RingPtrW-1:0]                 size_mask;

  logic                                               land_hit;
  logic                                               land_buffer;
  logic                                               verdict_hit;
  logic                                               verdict_buffer;
  logic                                               check_valid;
  logic                                               check_buffer;
  logic          [    FaultCodeW-1:0]                 check_fault;
  logic          [       ObjLenW-1:0]                 check_exp_len;
  logic          [    ReadBeatsW-1:0]                 check_beats;

  // verilator lint_off UNUSEDSIGNAL
  // words past the used descriptor fields land on reserved bytes
  function automatic logic [KeepW-1:0] land_merge(
      logic [KeepW-1:0] old_data, logic [LandAddrW-1:0] word, logic [Cfg.AxiDataW-1:0] data);
    logic [WideW-1:0] wide;
    wide = WideW'(old_data);
    for (int w = 0; w < DescWords; w++) begin
      if (word == LandAddrW'(w)) wide[w*Cfg.AxiDataW+:Cfg.AxiDataW] = data;
    end
    return wide[KeepW-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic hd_desc_t unpack_desc(logic [KeepW-1:0] data);
    return hd_desc_t'({ReservedW'(0), data});
  endfunction

  assign size_mask = RingPtrW'(((RingPtrW + 1)'(1) << size_i) - (RingPtrW + 1)'(1));

  // landing
  assign land_hit = land_valid_i && (land_i.stream == StreamW'(Ring)) &&
      (land_i.addr < LandAddrW'(DescWords));
  assign land_buffer = land_i.land[0];

  always_ff @(posedge clk_i) begin
    if (land_hit) data_q[land_buffer] <= land_merge(data_q[land_buffer], land_i.addr, land_data_i);
  end

  // validation
  assign verdict_hit = verdict_valid_i && (verdict_i.stream == StreamW'(Ring));
  assign verdict_buffer = verdict_i.land[0];

  hd_jobs_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .in_valid_i   (verdict_hit),
      .in_buffer_i  (verdict_buffer),
      .in_kind_i    (verdict_i.kind),
      .in_desc_i    (unpack_desc(data_q[verdict_buffer])),
      .out_valid_o  (check_valid),
      .out_buffer_o (check_buffer),
      .out_fault_o  (check_fault),
      .out_exp_len_o(check_exp_len),
      .out_beats_o  (check_beats)
  );

  // buffer states
  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      state_d[b] = state_q[b];
      // a verdict with no read outstanding, as after an engine clear, is ignored
      if (check_valid && (check_buffer == 1'(b))) begin
        if (state_q[b] == BufFetch) state_d[b] = BufReady;
        else if (state_q[b] == BufStale) state_d[b] = BufEmpty;
      end
      if (admit_i && (cons_q[0] == 1'(b))) state_d[b] = BufEmpty;
      if (pf_grant_i && (pf_q[0] == 1'(b))) state_d[b] = BufFetch;
      if (cons_wr_i) begin
        if (state_d[b] == BufFetch) state_d[b] = BufStale;
        else if (state_d[b] == BufReady) state_d[b] = BufEmpty;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {NumBuffers{BufEmpty}};
      fault_q   <= '0;
      exp_len_q <= '0;
      beats_q   <= '0;
    end else if (clear_i) begin
      state_q   <= {NumBuffers{BufEmpty}};
      fault_q   <= '0;
      exp_len_q <= '0;
      beats_q   <= '0;
    end else begin
      state_q <= state_d;
      if (check_valid) begin
        fault_q[check_buffer]   <= check_fault;
        exp_len_q[check_buffer] <= check_exp_len;
        beats_q[check_buffer]   <= check_beats;
      end
    end
  end

  // positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_q <= '0;
      pf_q   <= '0;
      held_q <= '0;
    end else if (clear_i) begin
      cons_q <= '0;
      pf_q   <= '0;
      held_q <= '0;
    end else if (cons_wr_i) begin
      cons_q <= cons_wdata_i;
      pf_q   <= cons_wdata_i;
      held_q <= '0;
    end else begin
      if (admit_i) cons_q <= cons_q + RingPtrW'(1);
      if (pf_grant_i) pf_q <= pf_q + RingPtrW'(1);
      held_q <= held_q + PrefetchCountW'(pf_grant_i) - PrefetchCountW'(admit_i);
    end
  end

  // prefetch address, one cycle behind the pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_addr_q <= '0;
      addr_fresh_q <= 1'b0;
      space_ok_q <= 1'b0;
    end else if (clear_i) begin
      pf_addr_q <= '0;
      addr_fresh_q <= 1'b0;
      space_ok_q <= 1'b0;
    end else begin
      pf_addr_q <= desc_base_i + (AxiAddrW'(pf_q & size_mask) << SlotShift);
      addr_fresh_q <= !(pf_grant_i || cons_wr_i);
      space_ok_q <= ((cons_q - cpl_host_cons_i) & ~size_mask) == '0;
    end
  end

  assign pf_valid_o = enable_i && fetch_ok_i && addr_fresh_q && !held_q[1] &&
      (state_q[pf_q[0]] == BufEmpty) && (pf_q != desc_prod_i);

  always_comb begin
    pf_cmd_o = '0;
    pf_cmd_o.tag.stream = StreamDesc0 + StreamW'(Ring);
    pf_cmd_o.tag.land = {1'b0, pf_q[0]};
    pf_cmd_o.tag.exp_len = ObjLenW'(PayloadBytes);
    pf_cmd_o.addr = pf_addr_q;
    pf_cmd_o.beats = DescBeats;
  end

  // head
  assign head_valid_o = (held_q != '0) && (state_q[cons_q[0]] == BufReady);
  assign head_desc_o = unpack_desc(data_q[cons_q[0]]);
  assign head_fault_o = fault_q[cons_q[0]];
  assign head_exp_len_o = exp_len_q[cons_q[0]];
  assign head_beats_o = beats_q[cons_q[0]];
  assign head_idx_o = cons_q;
  assign space_ok_o = space_ok_q;
  assign cons_o = cons_q;
  assign held_o = PrefetchCountW'(state_q[0] == BufReady) + PrefetchCountW'(state_q[1] == BufReady);

  // a read dropped by a DESC_CONS write is still outstanding until its verdict
  always_comb begin
    reading_o = 1'b0;
    for (int b = 0; b < NumBuffers; b++) begin
      stale_o[b] = state_q[b] == BufStale;
      if (state_q[b] inside {BufFetch, BufStale}) reading_o = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_admit_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) admit_i |-> head_valid_o);

  a_held_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= PrefetchCountW'(NumBuffers));

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) pf_grant_i |-> pf_valid_o);

  a_verdict_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    verdict_hit |-> state_q[verdict_buffer] inside {BufFetch, BufStale});

  a_no_write_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cons_wr_i |-> !enable_i);
`endif

endmodule
