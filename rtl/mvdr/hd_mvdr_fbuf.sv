module hd_mvdr_fbuf
  import hd_pkg::*;
#(
    parameter  hd_cfg_t     Cfg       = HdCfgLarge,
    localparam int unsigned NumCh     = Cfg.NumCh,
    localparam int unsigned TriWords  = NumCh * (NumCh + 1) / 2,
    localparam int unsigned HalfWords = NumCh * NumCh + TriWords,
    localparam int unsigned AddrW     = $clog2(2 * HalfWords)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // factor entries from hd_qr
    input  logic    fac_valid_i,
    output logic    fac_ready_o,
    input  hd_fac_t fac_i,

    // oldest factor
    output logic                           head_full_o,
    output logic                           head_empty_o,
    output logic [WeightSeqW-1:0]          head_seq_o,
    output logic [       QrW-1:0]          head_min_diag_o,
    output logic [     NumCh-1:0][QrW-1:0] head_diag_o,
    input  logic                           head_release_i,

    // reads of the oldest factor, data two cycles after the enable
    input  logic                     rd_en_i,
    input  logic                     rd_qh_i,
    input  logic        [ChIdxW-1:0] rd_row_i,
    input  logic        [ChIdxW-1:0] rd_col_i,
    output hd_cplx_qr_t              rd_data_o
);

  // first word of each row of U in the packed upper triangle
  function automatic logic [AddrW-1:0] tri_base(logic [ChIdxW-1:0] row);
    int unsigned base;
    base = 0;
    for (int unsigned k = 0; k < NumCh; k++) begin
      if (k < 32'(row)) base += NumCh - k;
    end
    return AddrW'(base);
  endfunction

  function automatic logic [AddrW-1:0] word_addr(logic half, logic qh, logic [ChIdxW-1:0] row,
                                                 logic [ChIdxW-1:0] col);
    logic [AddrW-1:0] offset;
    if (qh) offset = AddrW'(TriWords) + AddrW'(row) * AddrW'(NumCh) + AddrW'(col);
    else offset = tri_base(row) + AddrW'(col) - AddrW'(row);
    return (half ? AddrW'(HalfWords) : '0) + offset;
  endfunction

  // fill side
  logic [1:0] full_q;
  logic [1:0] empty_q;
  logic [1:0][WeightSeqW-1:0] seq_q;
  logic [1:0][QrW-1:0] min_q;
  logic [1:0][NumCh-1:0][QrW-1:0] diag_q;
  logic wr_half_q;
  logic rd_half_q;
  logic open_q;

  logic wr_last_q;
  logic wr_last_half_q;
  logic fac_fire;
  logic fac_diag;
  logic [QrW-1:0] fac_mag;

  assign fac_ready_o = !full_q[wr_half_q];
  assign fac_fire = fac_valid_i && fac_ready_o;
  assign fac_diag = !fac_i.empty && !fac_i.qh && (fac_i.row == fac_i.col);
  assign fac_mag = fac_i.value.re;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q    <= '0;
      empty_q   <= '0;
      seq_q     <= '0;
      min_q     <= '0;
      wr_half_q <= 1'b0;
      rd_half_q <= 1'b0;
      open_q    <= 1'b0;
    end else if (clear_i) begin
      full_q    <= '0;
      empty_q   <= '0;
      seq_q     <= '0;
      min_q     <= '0;
      wr_half_q <= 1'b0;
      rd_half_q <= 1'b0;
      open_q    <= 1'b0;
    end else begin
      if (fac_fire) begin
        open_q <= !fac_i.last;
        if (!open_q) min_q[wr_half_q] <= '1;
        if (fac_diag && (!open_q || (fac_mag < min_q[wr_half_q]))) min_q[wr_half_q] <= fac_mag;
        if (fac_i.last) begin
          empty_q[wr_half_q] <= fac_i.empty;
          seq_q[wr_half_q] <= fac_i.seq;
          wr_half_q <= !wr_half_q;
        end
      end
      // a half turns full with its last write, so no read can meet that write
      if (wr_last_q) full_q[wr_last_half_q] <= 1'b1;
      if (head_release_i) begin
        full_q[rd_half_q] <= 1'b0;
        rd_half_q <= !rd_half_q;
      end
    end
  end

  // diagonal, data only
  always_ff @(posedge clk_i) begin
    if (fac_fire && fac_diag) diag_q[wr_half_q][fac_i.row] <= fac_mag;
  end

  assign head_full_o = full_q[rd_half_q];
  assign head_empty_o = empty_q[rd_half_q];
  assign head_seq_o = seq_q[rd_half_q];
  assign head_min_diag_o = min_q[rd_half_q];
  assign head_diag_o = diag_q[rd_half_q];

  // storage, written one cycle after the beat
  logic wr_en_q;
  logic [AddrW-1:0] wr_addr_q;
  hd_cplx_qr_t wr_data_q;
  logic [AddrW-1:0] rd_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en_q        <= 1'b0;
      wr_last_q      <= 1'b0;
      wr_last_half_q <= 1'b0;
    end else if (clear_i) begin
      wr_en_q        <= 1'b0;
      wr_last_q      <= 1'b0;
      wr_last_half_q <= 1'b0;
    end else begin
      wr_en_q        <= fac_fire && !fac_i.empty;
      wr_last_q      <= fac_fire && fac_i.last;
      wr_last_half_q <= wr_half_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fac_fire) begin
      wr_addr_q <= word_addr(wr_half_q, fac_i.qh, fac_i.row, fac_i.col);
      wr_data_q <= fac_i.value;
    end
  end

  // the read address is registered, so the RAM pins see no address arithmetic
  logic rd_en_q;
  logic [AddrW-1:0] rd_addr_q;

  assign rd_addr = word_addr(rd_half_q, rd_qh_i, rd_row_i, rd_col_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_en_q <= 1'b0;
    end else if (clear_i) begin
      rd_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_en_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) rd_addr_q <= rd_addr;
  end

  hd_ram_1r1w #(
      .Words(2 * HalfWords),
      .Width($bits(hd_cplx_qr_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (wr_en_q),
      .waddr_i(wr_addr_q),
      .wdata_i(wr_data_q),
      .re_i   (rd_en_q),
      .raddr_i(rd_addr_q),
      .rdata_o(rd_data_o)
  );

`ifndef SYNTHESIS
  a_fac_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && fac_valid_i && !fac_ready_o |=> fac_valid_i && $stable(
      fac_i
  ));

  a_empty_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fac_fire && fac_i.empty |-> fac_i.last && !open_q);

  a_entry_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fac_fire && !fac_i.empty |-> 32'(fac_i.row) < NumCh && 32'(fac_i.col) < NumCh &&
      (fac_i.qh || fac_i.col >= fac_i.row));

  a_diag_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fac_fire && fac_diag |-> !fac_i.value.re[QrW-1] && fac_i.value.im == '0);

  // every beat of a factor carries the seq of its first beat
  logic [WeightSeqW-1:0] open_seq_q;

  always_ff @(posedge clk_i) begin
    if (fac_fire && !open_q) open_seq_q <= fac_i.seq;
  end

  a_seq_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    fac_fire && open_q |-> fac_i.seq == open_seq_q);

  a_release_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    head_release_i |-> full_q[rd_half_q]);

  a_read_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    rd_en_i |-> full_q[rd_half_q] && !empty_q[rd_half_q]);

  a_write_other_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    wr_en_q && rd_en_q |-> (wr_addr_q >= AddrW'(HalfWords)) != (rd_addr_q >= AddrW'(HalfWords)));
`endif

endmodule
