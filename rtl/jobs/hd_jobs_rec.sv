module hd_jobs_rec
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic drain_i,
    input logic safe_state_i,

    // ring settings
    input logic [NumRings-1:0][  DataIdW-1:0] rec_data_id_i,
    input logic [NumRings-1:0][ AxiAddrW-1:0] cpl_base_i,
    input logic [NumRings-1:0][RingSizeW-1:0] size_i,
    input logic [NumRings-1:0]                stopped_i,
    input logic [NumRings-1:0]                cons_wr_i,
    input logic [NumRings-1:0]                counter_wr_i,
    input logic [RingPtrW-1:0]                wdata_i,
    input logic [NumRings-1:0]                admit_i,

    // results
    input  logic                            result_valid_i,
    output logic                            result_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // the shadow configuration of a job is not reported in its record
    input  hd_job_t                         result_job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  hd_peak_t    [Cfg.NumAngles-1:0] result_peaks_i,
    input  logic        [  AngleCountW-1:0] result_count_i,
    // verilator lint_off UNUSEDSIGNAL
    // angles and channels past the build's own are not recorded
    input  hd_weights_t                     result_weights_i,
    // verilator lint_on UNUSEDSIGNAL

    // records
    output logic            rec_valid_o,
    input  logic            rec_ready_i,
    output hd_wr_cmd_t      rec_cmd_o,
    output hd_obj_hdr_t     rec_hdr_o,
    output hd_rec_payload_t rec_payload_o,
    output hd_weights_t     rec_weights_o,
    input  logic            wr_done_valid_i,
    input  hd_wr_done_t     wr_done_i,

    // ring state
    output logic          [NumRings-1:0][RingPtrW-1:0] cpl_prod_o,
    output logic          [NumRings-1:0][ ObjCntW-1:0] rec_counter_o,
    output logic          [NumRings-1:0]               ring_idle_o,
    output logic          [NumRings-1:0]               stop_o,
    output logic          [NumRings-1:0]               done_event_o,
    output logic                                       rec_retry_o,
    output hd_stage_mon_t                              stage_mon_o
);

  localparam int unsigned MaxPeaks = 4;
  localparam int unsigned Window = 1 << WrTagW;
  localparam int unsigned InFlightW = RingPtrW + 1;
  localparam int unsigned SlotShift = $clog2(RecordBytes);
  localparam int unsigned LongBytes = weights_rec_bytes(Cfg.NumAngles, Cfg.NumCh);
  localparam int unsigned LongSlotShift = $clog2(LongBytes);

  typedef struct packed {
    logic [RingW-1:0]        ring;
    logic [RingPtrW-1:0]     ring_idx;
    logic                    self_test;
    logic [FaultCodeW-1:0]   fault;
    logic [JobTagW-1:0]      tag;
    logic [ExponentW-1:0]    exponent;
    logic [RankCountW-1:0]   rank;
    logic                    low_rank;
    logic [AngleCountW-1:0]  count;
    hd_peak_t [MaxPeaks-1:0] peaks;
    logic                    weights;
    hd_wstatus_e             wstatus;
  } result_t;

  // weights of the build's own angles and channels
  typedef struct packed {
    logic [Cfg.NumAngles-1:0][WeightExpW-1:0] exponent;
    hd_cplx16_t [Cfg.NumAngles-1:0][Cfg.NumCh-1:0] weight;
  } weights_t;

  logic    res_valid_q;
  result_t res_q;
  result_t res_d;
  logic    res_take;
  logic    res_leave;
  logic    res_drop;
  logic    res_window_ok;
  logic    res_stopped;
  logic [RingPtrW-1:0] res_slot_mask;
  logic [AxiAddrW-1:0] res_base;
  logic [AxiAddrW-1:0] res_addr;
  logic [RingW-1:0] ring;
  weights_t res_weights_q;
  weights_t res_weights_d;
  logic res_weights_ok;

  logic rec_valid_q;
  hd_wr_cmd_t rec_cmd_q;
  hd_obj_hdr_t rec_hdr_q;
  hd_rec_payload_t rec_payload_q;
  hd_rec_payload_t payload_d;
  weights_t rec_weights_q;
  logic rec_load;

  logic [NumRings-1:0][RingPtrW-1:0] cpl_prod_q;
  logic [NumRings-1:0][Window-1:0] done_mask_q;
  logic [NumRings-1:0][ObjCntW-1:0] counter_q;
  logic [NumRings-1:0][InFlightW-1:0] in_flight_q;
  logic [NumRings-1:0] done_event_q;
  logic rec_retry_q;
  logic [NumRings-1:0] retire;
  logic [NumRings-1:0] advance;

  // result capture
  always_comb begin
    res_d = '0;
    res_d.ring = result_job_i.ring;
    res_d.ring_idx = result_job_i.ring_idx;
    res_d.self_test = result_job_i.self_test;
    res_d.fault = result_job_i.fault;
    res_d.tag = result_job_i.tag;
    res_d.exponent = result_job_i.exponent;
    res_d.rank = result_job_i.rank;
    res_d.low_rank = result_job_i.low_rank;
    res_d.count = result_count_i;
    for (int p = 0; p < Cfg.NumAngles; p++) res_d.peaks[p] = result_peaks_i[p];
    res_d.weights = result_job_i.weights;
    if (result_job_i.weights && (result_job_i.fault == FaultNone) && (result_count_i != '0))
      res_d.wstatus = result_weights_i.status;
    else res_d.wstatus = WeightsNone;
  end

  // weights only for a long record with status ok, zero past the job's angles and channels
  assign res_weights_ok = res_d.wstatus == WeightsOk;

  always_comb begin
    res_weights_d = '0;
    for (int k = 0; k < Cfg.NumAngles; k++) begin
      if (res_weights_ok && (AngleCountW'(k) < result_count_i)) begin
        res_weights_d.exponent[k] = result_weights_i.exponent[k];
        for (int n = 0; n < Cfg.NumCh; n++) begin
          if (NumChW'(n) < result_job_i.num_ch) begin
            res_weights_d.weight[k][n] = result_weights_i.weight[k][n];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) res_weights_q <= '0;
    else if (res_take) res_weights_q <= res_weights_d;
  end

  assign result_ready_o = !res_valid_q || res_leave;
  assign res_take = result_valid_i && result_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q <= 1'b0;
      res_q <= '0;
    end else if (clear_i) begin
      res_valid_q <= 1'b0;
      res_q <= '0;
    end else begin
      if (res_take) begin
        res_valid_q <= 1'b1;
        res_q <= res_d;
      end else if (res_leave) begin
        res_valid_q <= 1'b0;
      end
    end
  end

  // drop, window and slot address
  assign ring = res_q.ring;
  assign res_stopped = stopped_i[ring] || stop_o[ring];
  assign res_drop = res_q.self_test || res_stopped;
  assign res_window_ok = ((res_q.ring_idx - cpl_prod_q[ring]) >> WrTagW) == '0;
  assign res_slot_mask = RingPtrW'(((RingPtrW + 1)'(1) << size_i[ring]) - (RingPtrW + 1)'(1));
  // A long slot starts on a multiple of its size, so that no record crosses a 4 KB boundary.
  assign res_base = res_q.weights ? cpl_base_i[ring] & ~AxiAddrW'((1 << LongSlotShift) - 1) :
      cpl_base_i[ring];
  assign res_addr = res_base + (AxiAddrW'(res_q.ring_idx & res_slot_mask) <<
      (res_q.weights ? LongSlotShift : SlotShift));
  assign rec_load = res_valid_q && !res_drop && res_window_ok && !drain_i && !safe_state_i &&
      (!rec_valid_q || rec_ready_i);
  assign res_leave = res_valid_q && (res_drop || rec_load);

  // payload
  always_comb begin
    payload_d = '0;
    payload_d.tag = res_q.tag;
    payload_d.ring_index = res_q.ring_idx;
    payload_d.fault = res_q.fault;
    payload_d.status[RecStatusFault] = res_q.fault != FaultNone;
    payload_d.status[RecStatusWeights+:$bits(hd_wstatus_e)] = res_q.wstatus;
    if (res_q.fault == FaultNone) begin
      payload_d.status[RecStatusLowRank] = res_q.low_rank;
      payload_d.rank = RecFieldW'(res_q.rank);
      payload_d.peak_count = RecFieldW'(res_q.count);
      payload_d.exponent = res_q.exponent;
      for (int p = 0; p < Cfg.NumAngles; p++) begin
        if (AngleCountW'(p) < res_q.count) begin
          payload_d.edge_mask[p] = res_q.peaks[p].edge_flag;
          payload_d.peaks[p].index = $bits(payload_d.peaks[p].index)'(res_q.peaks[p].index);
          payload_d.peaks[p].offset = res_q.peaks[p].offset;
          payload_d.peaks[p].score = res_q.peaks[p].score;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_cmd_q <= '0;
      rec_hdr_q <= '0;
      rec_payload_q <= '0;
      rec_weights_q <= '0;
    end else if (clear_i) begin
      rec_valid_q <= 1'b0;
      rec_cmd_q <= '0;
      rec_hdr_q <= '0;
      rec_payload_q <= '0;
    end else begin
      if (rec_load) begin
        rec_valid_q <= 1'b1;
        rec_cmd_q.weights <= res_q.weights;
        rec_cmd_q.ring <= ring;
        rec_cmd_q.tag <= res_q.ring_idx[WrTagW-1:0];
        rec_cmd_q.addr <= res_addr;
        rec_hdr_q.data_id <= rec_data_id_i[ring];
        rec_hdr_q.counter <= counter_q[ring];
        rec_hdr_q.length <= res_q.weights ? ObjLenW'(LongBytes - ObjHeaderBytes) :
            ObjLenW'(PayloadBytes);
        rec_hdr_q.flags <= ObjFlagsW'(ring);
        rec_hdr_q.crc <= '0;
        rec_payload_q <= payload_d;
        rec_weights_q <= res_weights_q;
      end else if (rec_ready_i) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  // record counters survive the engine clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int r = 0; r < NumRings; r++) begin
        if (counter_wr_i[r]) counter_q[r] <= wdata_i;
        else if (rec_load && (ring == RingW'(r))) counter_q[r] <= counter_q[r] + ObjCntW'(1);
      end
    end
  end

  // completion in ring order
  always_comb begin
    for (int r = 0; r < NumRings; r++) begin
      stop_o[r] = wr_done_valid_i && (wr_done_i.ring == RingW'(r)) && !wr_done_i.ok;
      retire[r] = (wr_done_valid_i && (wr_done_i.ring == RingW'(r))) ||
          (res_leave && res_drop && !res_q.self_test && (ring == RingW'(r)));
      advance[r] = done_mask_q[r][cpl_prod_q[r][WrTagW-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_prod_q   <= '0;
      done_mask_q  <= '0;
      in_flight_q  <= '0;
      done_event_q <= '0;
      rec_retry_q  <= 1'b0;
    end else if (clear_i) begin
      cpl_prod_q   <= '0;
      done_mask_q  <= '0;
      in_flight_q  <= '0;
      done_event_q <= '0;
      rec_retry_q  <= 1'b0;
    end else begin
      rec_retry_q <= stop_o != '0;
      for (int r = 0; r < NumRings; r++) begin
        done_event_q[r] <= advance[r] && !cons_wr_i[r];
        if (cons_wr_i[r]) begin
          cpl_prod_q[r]  <= wdata_i;
          done_mask_q[r] <= '0;
        end else begin
          if (advance[r]) begin
            cpl_prod_q[r] <= cpl_prod_q[r] + RingPtrW'(1);
            done_mask_q[r][cpl_prod_q[r][WrTagW-1:0]] <= 1'b0;
          end
          if (wr_done_valid_i && wr_done_i.ok && (wr_done_i.ring == RingW'(r))) begin
            done_mask_q[r][wr_done_i.tag] <= 1'b1;
          end
        end
        in_flight_q[r] <= in_flight_q[r] + InFlightW'(admit_i[r]) -
            InFlightW'(retire[r] && (in_flight_q[r] != '0));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NumRings; r++) ring_idle_o[r] = in_flight_q[r] == '0;
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_cmd_o = rec_cmd_q;
  assign rec_hdr_o = rec_hdr_q;
  assign rec_payload_o = rec_payload_q;

  always_comb begin
    rec_weights_o = '0;
    rec_weights_o.status =
        hd_wstatus_e'(rec_payload_q.status[RecStatusWeights+:$bits(hd_wstatus_e)]);
    for (int k = 0; k < Cfg.NumAngles; k++) begin
      rec_weights_o.exponent[k] = rec_weights_q.exponent[k];
      for (int n = 0; n < Cfg.NumCh; n++) rec_weights_o.weight[k][n] = rec_weights_q.weight[k][n];
    end
  end
  assign cpl_prod_o = cpl_prod_q;
  assign rec_counter_o = counter_q;
  assign done_event_o = done_event_q;
  assign rec_retry_o = rec_retry_q;
  assign stage_mon_o.busy = res_valid_q || rec_valid_q;
  assign stage_mon_o.moved = res_take || (rec_valid_q && rec_ready_i);

`ifndef SYNTHESIS
  a_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_cmd_o
  ) && $stable(
      rec_hdr_o
  ) && $stable(
      rec_payload_o
  ));

  a_weights_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && rec_valid_o && !rec_ready_i |=> $stable(
      rec_weights_o
  ));

  a_short_no_weights :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_cmd_o.weights |-> rec_weights_o == '0);

  a_weights_only_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && (rec_weights_o.status != WeightsOk) |-> rec_weights_o.weight == '0);

  a_fault_no_wstatus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && (rec_payload_o.fault != FaultNone) |-> rec_weights_o.status == WeightsNone);

  a_no_record_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_load |-> !safe_state_i && !drain_i);

  a_done_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wr_done_valid_i && wr_done_i.ok |->
        !done_mask_q[wr_done_i.ring][wr_done_i.tag]);

  a_retire_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wr_done_valid_i |-> in_flight_q[wr_done_i.ring] != '0);
`endif

endmodule
