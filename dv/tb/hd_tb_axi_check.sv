// a testbench monitor: queues of transaction start cycles, blocking assignments
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
module hd_tb_axi_check #(
    parameter type axi_req_t = hd_pkg::hd_axi128_req_t,
    parameter type axi_rsp_t = hd_pkg::hd_axi128_rsp_t
) (
    input logic           clk_i,
    input logic           rst_ni,
    input axi_req_t       req_i,
    input axi_rsp_t       rsp_i,
    input logic     [1:0] fault_pair_i,
    input logic           safe_watch_i
);
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int unsigned NumIds = 16;
  localparam longint unsigned Never = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    logic [3:0] id;
    longint unsigned start;
  } start_t;

  // cycles since time zero, the same count as the tests keep
  longint unsigned cycle = 0;

  // handshakes
  logic ar_done, aw_done, w_done, r_done, b_done;
  logic ar_waiting_q, aw_waiting_q;
  logic new_ar, new_aw;
  logic new_ar_q, new_aw_q;
  hd_axi_ax_t ar_q, aw_q;
  logic [$bits(req_i.w_data)-1:0] w_data_q;
  logic [$bits(req_i.w_strb)-1:0] w_strb_q;
  logic w_last_q;
  logic ar_held, aw_held, w_held;
  logic ar_kept, aw_kept, w_kept;

  assign ar_done = req_i.ar_valid && rsp_i.ar_ready;
  assign aw_done = req_i.aw_valid && rsp_i.aw_ready;
  assign w_done = req_i.w_valid && rsp_i.w_ready;
  assign r_done = rsp_i.r_valid && req_i.r_ready;
  assign b_done = rsp_i.b_valid && req_i.b_ready;
  assign new_ar = req_i.ar_valid && !ar_waiting_q;
  assign new_aw = req_i.aw_valid && !aw_waiting_q;
  assign ar_held = req_i.ar_valid && !rsp_i.ar_ready;
  assign aw_held = req_i.aw_valid && !rsp_i.aw_ready;
  assign w_held = req_i.w_valid && !rsp_i.w_ready;
  assign ar_kept = req_i.ar_valid && req_i.ar == ar_q;
  assign aw_kept = req_i.aw_valid && req_i.aw == aw_q;
  assign w_kept = req_i.w_valid && req_i.w_data == w_data_q && req_i.w_strb == w_strb_q &&
      req_i.w_last == w_last_q;

  // outstanding transactions
  int unsigned reads_open[NumIds];
  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;
  int unsigned aw_lengths[$];
  int unsigned w_lengths[$];
  int unsigned w_beats = 0;
  int unsigned aw_accepted = 0;
  int unsigned w_bursts = 0;
  int unsigned r_beats_by_id[NumIds];

  // start cycles for the bus timeout
  longint unsigned ar_since = 0;
  longint unsigned aw_since = 0;
  bit w_presented = 0;
  start_t read_starts[$];
  // W bursts follow their AWs in order, so entry i of both queues is one write
  start_t aw_starts[$];
  longint unsigned w_starts[$];

  // safe state as the tests track it
  bit safe_seen = 0;
  longint unsigned safe_start = 0;
  logic safe_now;

  assign safe_now = safe_watch_i && (safe_seen || fault_pair_i == FaultPairFault);

  // first cycle of a fault on the pair after a test arms the watch
  bit pair_watch = 0;
  longint unsigned pair_fault_cycle = 0;

  // last movement on the bus
  longint unsigned last_handshake_cycle = 0;
  longint unsigned last_r_cycle = 0;
  bit move_watch = 0;
  longint unsigned move_cycle = 0;

  function automatic int unsigned open_writes();
    return aw_lengths.size();
  endfunction

  function automatic longint unsigned oldest_read_start();
    if (read_starts.size() > 0) return read_starts[0].start;
    if (req_i.ar_valid) return ar_since;
    return Never;
  endfunction

  function automatic longint unsigned read_start(logic [3:0] id);
    foreach (read_starts[i]) if (read_starts[i].id == id) return read_starts[i].start;
    return Never;
  endfunction

  function automatic longint unsigned oldest_write_start();
    longint unsigned start = Never;
    if (aw_starts.size() > 0) start = aw_starts[0].start;
    else if (req_i.aw_valid) start = aw_since;
    if (w_starts.size() > 0 && w_starts[0] < start) start = w_starts[0];
    return start;
  endfunction

  function automatic void clear_all();
    foreach (reads_open[i]) reads_open[i] = 0;
    reads_outstanding  = 0;
    writes_outstanding = 0;
    aw_lengths.delete();
    w_lengths.delete();
    w_beats = 0;
    w_presented = 0;
    read_starts.delete();
    aw_starts.delete();
    w_starts.delete();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
      aw_waiting_q <= 1'b0;
      new_ar_q <= 1'b0;
      new_aw_q <= 1'b0;
    end else begin
      ar_waiting_q <= ar_held;
      aw_waiting_q <= aw_held;
      new_ar_q <= new_ar;
      new_aw_q <= new_aw;
      ar_q <= req_i.ar;
      aw_q <= req_i.aw;
      w_data_q <= req_i.w_data;
      w_strb_q <= req_i.w_strb;
      w_last_q <= req_i.w_last;
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_all();
    end else begin
      // start cycles
      if (new_ar) ar_since = cycle;
      if (new_aw) aw_since = cycle;
      if (req_i.w_valid && w_beats == 0 && !w_presented) begin
        w_presented = 1;
        w_starts.push_back(cycle);
      end

      // reads
      if (ar_done) begin
        automatic start_t entry;
        entry.id = req_i.ar.id;
        entry.start = ar_since;
        read_starts.push_back(entry);
        reads_open[req_i.ar.id]++;
        reads_outstanding++;
      end
      if (r_done) begin
        r_beats_by_id[rsp_i.r_id]++;
        if (rsp_i.r_last && reads_open[rsp_i.r_id] > 0) begin
          reads_open[rsp_i.r_id]--;
          reads_outstanding--;
          foreach (read_starts[i]) begin
            if (read_starts[i].id == rsp_i.r_id) begin
              read_starts.delete(i);
              break;
            end
          end
        end
      end

      // write bursts against their addresses
      if (aw_done) begin
        automatic start_t entry;
        entry.id = req_i.aw.id;
        entry.start = aw_since;
        aw_lengths.push_back(req_i.aw.len + 1);
        aw_starts.push_back(entry);
        writes_outstanding++;
        aw_accepted++;
      end
      if (w_done) begin
        w_beats++;
        if (req_i.w_last) begin
          w_lengths.push_back(w_beats);
          w_beats = 0;
          w_presented = 0;
          w_bursts++;
        end else if (w_beats >= AxiMaxBurstBeats) begin
          fail($sformatf("W burst of %0d beats without w_last", w_beats));
        end
      end
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        automatic int unsigned expected = aw_lengths.pop_front();
        automatic int unsigned seen = w_lengths.pop_front();
        if (expected != seen)
          fail($sformatf("AW of %0d beats got a W burst of %0d", expected, seen));
      end
      // B returns in order within an ID only, so it ends the oldest write of its ID
      if (b_done && writes_outstanding > 0) begin
        writes_outstanding--;
        foreach (aw_starts[i]) begin
          if (aw_starts[i].id == rsp_i.b_id) begin
            aw_starts.delete(i);
            if (i < w_starts.size()) w_starts.delete(i);
            break;
          end
        end
      end

      // The pair leaves idle one cycle after the safe state begins, so the cycle before the
      // first fault cycle is checked here, and the assertions take every cycle from then on.
      if (safe_watch_i && !safe_seen && fault_pair_i == FaultPairFault) begin
        safe_seen  = 1;
        safe_start = cycle - 1;
        if (new_ar_q) fail("ar_valid rose in the first cycle of the safe state");
        if (new_aw_q) fail("aw_valid rose in the first cycle of the safe state");
      end
      if (!safe_watch_i) safe_seen = 0;

      if (ar_done || aw_done || w_done || r_done || b_done) last_handshake_cycle = cycle;
      if (r_done) last_r_cycle = cycle;
      if (move_watch && move_cycle == 0 && (ar_done || aw_done || w_done || r_done || b_done))
        move_cycle = cycle;

      if (pair_watch && pair_fault_cycle == 0 && fault_pair_i == FaultPairFault) begin
        pair_fault_cycle = cycle;
      end
    end
    cycle++;
  end

  // address and data held until accepted
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_held |=> ar_kept)
  else fail("AR dropped or changed before ar_ready");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_held |=> aw_kept)
  else fail("AW dropped or changed before aw_ready");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_held |=> w_kept)
  else fail("W beat dropped or changed before w_ready");

  // safe state
  safe_no_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_now |-> !new_ar)
  else fail("new AR presented in the safe state");

  safe_no_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) safe_now |-> !new_aw)
  else fail("new AW presented in the safe state");

  safe_r_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_now && reads_outstanding > 0 |-> req_i.r_ready)
  else fail("r_ready low with reads outstanding in the safe state");

  safe_b_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    safe_now && writes_outstanding > 0 |-> req_i.b_ready)
  else fail("b_ready low with writes outstanding in the safe state");

endmodule
