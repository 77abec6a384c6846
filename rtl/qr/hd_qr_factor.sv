module hd_qr_factor
  import hd_pkg::*;
  import hd_qr_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter int unsigned TokenDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input hd_qr_factor_wr_t [Cfg.QrProcs-1:0] entry_i,

    // an MVDR pass opens its factor only when a whole one fits
    input logic pass_start_i,
    input logic [NumChW-1:0] pass_ch_i,
    output logic room_o,

    input logic token_valid_i,
    output logic token_ready_o,
    input hd_qr_fac_token_t token_i,

    output logic fac_valid_o,
    input logic fac_ready_i,
    output hd_fac_t fac_o,

    output logic busy_o
);

  localparam int unsigned Procs = Cfg.QrProcs;
  localparam int unsigned MaxEntries = Cfg.NumCh * (Cfg.NumCh + 1) / 2 + Cfg.NumCh * Cfg.NumCh;
  localparam int unsigned Words = 1 << $clog2(MaxEntries);
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned CountW = $clog2(Words + 1);
  localparam int unsigned TokenCountW = $clog2(TokenDepth + 1);

  // entry of the one processor that writes
  hd_qr_fac_entry_t entry;
  logic entry_write;

  always_comb begin
    entry = '0;
    entry_write = 1'b0;
    for (int k = 0; k < Procs; k++) begin
      if (entry_i[k].write) begin
        entry_write = 1'b1;
        entry.last  = entry_i[k].last;
        entry.value = entry_i[k].value;
        entry.row   = ChIdxW'(k) + (entry_i[k].upper ? ChIdxW'(Procs) : '0);
        if (entry_i[k].col < ColW'(Cfg.NumCh)) begin
          entry.col = ChIdxW'(entry_i[k].col) + (entry_i[k].upper ? ChIdxW'(Procs) : '0);
        end else begin
          entry.qh  = 1'b1;
          entry.col = ChIdxW'(entry_i[k].col - ColW'(Cfg.NumCh));
        end
      end
    end
  end

  logic write_q;
  hd_qr_fac_entry_t write_entry_q;
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      open_q  <= 1'b0;
    end else if (clear_i) begin
      write_q <= 1'b0;
      open_q  <= 1'b0;
    end else begin
      write_q <= entry_write;
      if (pass_start_i) begin
        open_q <= 1'b1;
      end else if (write_q && write_entry_q.last) begin
        open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_entry_q <= entry;
  end

  // entry buffer
  logic [AddrW-1:0] wr_ptr_q;
  logic [AddrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic read;
  logic hold_q;
  logic move;
  hd_qr_fac_entry_t read_entry;

  assign room_o = !open_q && (count_q <= CountW'(Words - MaxEntries));

  hd_ram_1r1w #(
      .Words(Words),
      .Width($bits(hd_qr_fac_entry_t))
  ) u_entries (
      .clk_i  (clk_i),
      .we_i   (write_q),
      .waddr_i(wr_ptr_q),
      .wdata_i(write_entry_q),
      .re_i   (read),
      .raddr_i(rd_ptr_q),
      .rdata_o(read_entry)
  );

  // The read data stays at the RAM output until the output register takes it.
  assign read = (count_q != '0) && (!hold_q || move);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      hold_q   <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      hold_q   <= 1'b0;
    end else begin
      if (write_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(write_q) - CountW'(read);
      if (read) begin
        hold_q <= 1'b1;
      end else if (move) begin
        hold_q <= 1'b0;
      end
    end
  end

  // factor tokens in order
  logic head_valid;
  logic head_pop;
  hd_qr_fac_token_t head;
  logic [TokenCountW-1:0] token_count;

  hd_fifo #(
      .T    (hd_qr_fac_token_t),
      .Depth(TokenDepth)
  ) u_tokens (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (token_valid_i),
      .in_ready_o (token_ready_o),
      .in_data_i  (token_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (token_count)
  );

  // output register
  logic out_free;
  logic send_empty;
  logic fac_valid_q;

  assign out_free = !fac_valid_q || fac_ready_i;
  assign send_empty = head_valid && head.empty && out_free;
  assign move = head_valid && !head.empty && hold_q && out_free;
  assign head_pop = send_empty || (move && read_entry.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fac_valid_q <= 1'b0;
      fac_o       <= '0;
    end else if (clear_i) begin
      fac_valid_q <= 1'b0;
    end else if (send_empty) begin
      fac_valid_q <= 1'b1;
      fac_o       <= '0;
      fac_o.seq   <= head.seq;
      fac_o.empty <= 1'b1;
      fac_o.last  <= 1'b1;
    end else if (move) begin
      fac_valid_q <= 1'b1;
      fac_o <= '{
          seq: head.seq,
          empty: 1'b0,
          last: read_entry.last,
          qh: read_entry.qh,
          row: read_entry.row,
          col: read_entry.col,
          value: read_entry.value
      };
    end else if (fac_ready_i) begin
      fac_valid_q <= 1'b0;
    end
  end

  assign fac_valid_o = fac_valid_q;
  assign busy_o = open_q || write_q || (count_q != '0) || hold_q || fac_valid_q
      || (token_count != '0);

`ifndef SYNTHESIS
  logic [Procs-1:0] entry_write_bits;
  logic [NumChW-1:0] pass_ch_q;
  logic [CountW-1:0] written_q;
  int unsigned expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_ch_q <= '0;
      written_q <= '0;
    end else if (pass_start_i) begin
      pass_ch_q <= pass_ch_i;
      written_q <= '0;
    end else if (write_q) begin
      written_q <= written_q + 1'b1;
    end
  end

  for (genvar k = 0; k < Procs; k++) begin : gen_write_bits
    assign entry_write_bits[k] = entry_i[k].write;
  end

  assign expected = int'(pass_ch_q) * (int'(pass_ch_q) + 1) / 2 + int'(pass_ch_q) * int'(pass_ch_q);

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) $onehot0(entry_write_bits));

  a_write_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) write_q |-> open_q);

  a_open_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) pass_start_i |-> room_o);

  a_entry_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    write_q && write_entry_q.last |-> int'(written_q) + 1 == expected);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) int'(count_q) <= int'(Words));

  a_token_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    token_valid_i |-> token_ready_o);

  a_fac_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && fac_valid_o && !fac_ready_i |=> fac_valid_o && $stable(
      fac_o
  ));

  a_fac_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({fac_valid_o, fac_o}));

  a_empty_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fac_valid_o && fac_o.empty |-> fac_o.last);
`endif

endmodule
