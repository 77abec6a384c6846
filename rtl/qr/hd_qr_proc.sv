module hd_qr_proc
  import hd_pkg::*;
  import hd_qr_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge,
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input hd_qr_elem_t in_i,
    input logic [QrW-1:0] floor_i,

    output hd_qr_elem_t out_o,
    output logic [QrW-1:0] floor_o,

    output hd_qr_shadow_wr_t shadow_o,
    output hd_qr_factor_wr_t factor_o
);

  localparam int unsigned Depth = 2 * Cfg.NumCh - Index;
  localparam int unsigned TagW = $bits(hd_qr_tag_t);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned WideW = QrW + PhaseFrac;

  logic in_vec;
  logic [QrW-1:0] floor_p1_q;
  logic [QrW-1:0] floor_p2_q;
  logic [QrW-1:0] floor_wb_q;

  assign in_vec = in_i.valid && (in_i.tag.col == ColW'(Index));

  // phase vectoring and rotation
  logic p1_valid;
  logic p1_vec;
  hd_qr_tag_t p1_tag;
  logic signed [WideW-1:0] p1_x;
  logic signed [WideW-1:0] p1_y;

  // the phase pipeline steers only itself, so its control outputs stay open
  /* verilator lint_off PINCONNECTEMPTY */
  hd_qr_cordic #(
      .TagW   (TagW),
      .ExtCtrl(1'b0),
      .InFrac (0),
      .OutFrac(PhaseFrac)
  ) u_phase (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (in_i.valid),
      .vec_i      (in_vec),
      .tag_i      (in_i.tag),
      .x_i        (in_i.value.re),
      .y_i        (in_i.value.im),
      .ext_neg_i  (1'b0),
      .ext_ident_i(1'b0),
      .ext_dir_i  ('0),
      .neg_o      (),
      .ident_o    (),
      .dir_o      (),
      .valid_o    (p1_valid),
      .vec_o      (p1_vec),
      .tag_o      (p1_tag),
      .x_o        (p1_x),
      .y_o        (p1_y)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The floor is held in one register per pipeline section and loaded by the vectoring element.
  // The next row cannot overwrite it early because every section is shorter than the frame.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_p1_q <= '0;
    end else if (clear_i) begin
      floor_p1_q <= '0;
    end else if (in_vec) begin
      floor_p1_q <= floor_i;
    end
  end

  // stored row of [R | Q^H]
  logic signed [QrW-1:0] store_re[Depth];
  logic signed [QrW-1:0] store_im[Depth];
  logic [ColW-1:0] read_addr;
  logic [AddrW-1:0] read_index;
  logic [ColW-1:0] write_addr;
  logic [AddrW-1:0] write_index;
  logic signed [QrW-1:0] read_re;
  logic signed [QrW-1:0] read_im;
  logic signed [QrW-1:0] re_x;
  logic signed [QrW-1:0] im_x;
  logic wb_store;
  logic bypass;

  assign read_addr = p1_tag.col - ColW'(Index);
  assign read_index = AddrW'(read_addr);

  // An entry written back in the cycle it is read is taken from the write data, which saves one
  // cycle of the frame.
  assign bypass = wb_store && (write_addr == read_addr);

  always_comb begin
    read_re = '0;
    read_im = '0;
    for (int a = 0; a < Depth; a++) begin
      if (!p1_tag.first && (read_addr == ColW'(a))) begin
        read_re = store_re[a];
        read_im = store_im[a];
      end
    end
    if (!p1_tag.first && bypass) begin
      read_re = re_x;
      read_im = im_x;
    end
  end

  // operand stage
  logic e1_valid_q;
  logic e1_vec_q;
  hd_qr_tag_t e1_tag_q;
  logic signed [WideW-1:0] e1_re_x_q;
  logic signed [WideW-1:0] e1_re_y_q;
  logic signed [WideW-1:0] e1_im_x_q;
  logic signed [WideW-1:0] e1_im_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_vec_q   <= 1'b0;
      e1_tag_q   <= '0;
      floor_p2_q <= '0;
    end else if (clear_i) begin
      e1_valid_q <= 1'b0;
      e1_vec_q   <= 1'b0;
      e1_tag_q   <= '0;
      floor_p2_q <= '0;
    end else begin
      e1_valid_q <= p1_valid;
      e1_vec_q   <= p1_vec;
      e1_tag_q   <= p1_tag;
      if (p1_valid && p1_vec) begin
        floor_p2_q <= floor_p1_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    e1_re_x_q <= WideW'(read_re) <<< PhaseFrac;
    e1_re_y_q <= p1_x;
    e1_im_x_q <= p1_vec ? '0 : WideW'(read_im) <<< PhaseFrac;
    e1_im_y_q <= p1_vec ? '0 : p1_y;
  end

  // Givens rotation, real and imaginary parts
  logic re_valid;
  logic re_vec;
  hd_qr_tag_t re_tag;
  logic signed [QrW-1:0] re_y;
  logic signed [QrW-1:0] im_y;
  logic givens_neg;
  logic givens_ident;
  logic [CordicIters-1:0] givens_dir;

  hd_qr_cordic #(
      .TagW   (TagW),
      .ExtCtrl (1'b0),
      .HalfTurn(1'b0),
      .InFrac  (PhaseFrac),
      .OutFrac (0)
  ) u_givens_re (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (e1_valid_q),
      .vec_i      (e1_vec_q),
      .tag_i      (e1_tag_q),
      .x_i        (e1_re_x_q),
      .y_i        (e1_re_y_q),
      .ext_neg_i  (1'b0),
      .ext_ident_i(1'b0),
      .ext_dir_i  ('0),
      .neg_o      (givens_neg),
      .ident_o    (givens_ident),
      .dir_o      (givens_dir),
      .valid_o    (re_valid),
      .vec_o      (re_vec),
      .tag_o      (re_tag),
      .x_o        (re_x),
      .y_o        (re_y)
  );

  // the imaginary part runs in lockstep with the real part and takes its control and tag
  /* verilator lint_off PINCONNECTEMPTY */
  hd_qr_cordic #(
      .TagW   (1),
      .ExtCtrl (1'b1),
      .HalfTurn(1'b0),
      .InFrac  (PhaseFrac),
      .OutFrac (0)
  ) u_givens_im (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (e1_valid_q),
      .vec_i      (1'b0),
      .tag_i      (1'b0),
      .x_i        (e1_im_x_q),
      .y_i        (e1_im_y_q),
      .ext_neg_i  (givens_neg),
      .ext_ident_i(givens_ident),
      .ext_dir_i  (givens_dir),
      .neg_o      (),
      .ident_o    (),
      .dir_o      (),
      .valid_o    (),
      .vec_o      (),
      .tag_o      (),
      .x_o        (im_x),
      .y_o        (im_y)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // write back
  logic wb_start;
  logic rdiag_ok;
  logic row_ok_q;
  logic [QrW-1:0] rdiag;

  assign write_addr = re_tag.col - ColW'(Index);
  assign write_index = AddrW'(write_addr);
  assign rdiag = re_x[QrW-1] ? '0 : re_x;
  assign rdiag_ok = (rdiag >= floor_p2_q);
  assign wb_store = re_valid && !re_tag.last && (write_addr < ColW'(Depth));
  assign wb_start = re_valid && re_vec && re_tag.last;

  always_ff @(posedge clk_i) begin
    if (wb_store) begin
      store_re[write_index] <= re_x;
      store_im[write_index] <= im_x;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_ok_q   <= 1'b0;
      floor_wb_q <= '0;
    end else if (clear_i) begin
      row_ok_q   <= 1'b0;
      floor_wb_q <= '0;
    end else if (re_valid && re_vec) begin
      row_ok_q   <= rdiag_ok;
      floor_wb_q <= floor_p2_q;
    end
  end

  // shadow row
  logic basis_last;

  assign basis_last = re_valid && re_tag.last && !re_tag.mvdr;

  always_comb begin
    shadow_o.start  = wb_start && !re_tag.mvdr;
    shadow_o.write  = basis_last && (re_tag.col >= ColW'(Cfg.NumCh));
    shadow_o.done   = basis_last && re_tag.row_end;
    shadow_o.bank   = re_tag.bank;
    shadow_o.row_ok = re_vec ? rdiag_ok : row_ok_q;
    shadow_o.index  = re_tag.col - ColW'(Cfg.NumCh);
    shadow_o.rdiag  = rdiag;
    shadow_o.value  = '{re: re_x, im: im_x};
  end

  // factor entry of an MVDR pass
  always_comb begin
    factor_o.write = re_valid && re_tag.last && re_tag.mvdr;
    factor_o.last  = re_tag.row_end && !re_tag.recirc && (re_tag.kb == KbW'(Index + 1));
    factor_o.upper = re_tag.upper;
    factor_o.col   = re_tag.col;
    factor_o.value = re_vec ? '{re: rdiag, im: '0} : '{re: re_x, im: im_x};
  end

  // residual row to the next processor, or from the last one into the recirculation buffer
  logic forward;

  assign forward = re_valid && !re_vec && ((re_tag.kb > KbW'(Index + 1)) || re_tag.recirc);

  logic out_valid_q;
  hd_qr_tag_t out_tag_q;
  hd_cplx_qr_t out_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
    end else if (clear_i) begin
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
    end else begin
      out_valid_q <= forward;
      out_tag_q   <= re_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    out_value_q <= '{re: re_y, im: im_y};
  end

  assign out_o   = '{valid: out_valid_q, tag: out_tag_q, value: out_value_q};

  assign floor_o = floor_wb_q;

`ifndef SYNTHESIS
  // every stored entry is written back no later than the cycle in which the next row reads it
  logic [Depth-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (clear_i) begin
      pending_q <= '0;
    end else begin
      if (re_valid && (write_addr < ColW'(Depth))) begin
        pending_q[write_index] <= 1'b0;
      end
      if (p1_valid && (read_addr < ColW'(Depth))) begin
        pending_q[read_index] <= 1'b1;
      end
    end
  end

  a_recurrence :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    p1_valid && !p1_tag.first && (read_addr < ColW'(Depth)) |-> !pending_q[read_index] || bypass);

  a_col_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    in_i.valid |-> (in_i.tag.col - ColW'(Index)) < ColW'(Depth));

  a_out_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    out_o.valid |-> out_o.tag.col > ColW'(Index));

  a_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && forward |=> out_o.valid && (out_o.tag == $past(
      re_tag
  )));
`endif

endmodule
