module hd_mvdr_solve
  import hd_pkg::*;
  import hd_mvdr_pkg::*;
#(
    parameter  hd_cfg_t     Cfg   = HdCfgLarge,
    localparam int unsigned Lanes = Cfg.MvdrMacs
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // job
    input logic start_i,
    input logic [AngleCountW-1:0] count_i,
    input logic [$clog2(Cfg.NumCh+1)-1:0] num_ch_i,
    input hd_cplx16_t [Cfg.NumAngles-1:0][Cfg.NumCh-1:0] steer_i,
    input logic [Cfg.NumCh-1:0][QrW-1:0] diag_i,

    // factor reads, data two cycles after the enable
    output logic rd_en_o,
    output logic rd_qh_o,
    output logic [ChIdxW-1:0] rd_row_o,
    output logic [ChIdxW-1:0] rd_col_o,
    input hd_cplx_qr_t rd_data_i,
    output logic factor_done_o,

    // weights, written once the result register is granted
    output logic out_req_o,
    input logic out_grant_i,
    output logic [Lanes-1:0] out_we_o,
    output logic [Lanes-1:0][$clog2(Cfg.NumAngles)-1:0] out_angle_o,
    output logic [Lanes-1:0][ChIdxW-1:0] out_index_o,
    output hd_cplx16_t [Lanes-1:0] out_value_o,
    output logic [Lanes-1:0] out_exp_we_o,
    output logic [Lanes-1:0][WeightExpW-1:0] out_exp_o,

    output logic done_o,
    output logic busy_o,
    output logic moved_o
);

  localparam int unsigned NumCh = Cfg.NumCh;
  localparam int unsigned NumAngles = Cfg.NumAngles;
  localparam int unsigned AngleIdxW = $clog2(NumAngles);
  localparam int unsigned WaitW = 5;
  localparam int unsigned RowCountW = ChIdxW + 1;
  localparam int unsigned RowSelW = $clog2(NumCh);

  typedef enum logic [3:0] {
    SeqIdle,
    SeqSolve,
    SeqD,
    SeqSq,
    SeqDiv,
    SeqCm,
    SeqW,
    SeqGrant,
    SeqQ,
    SeqExp
  } seq_state_e;

  // job and pass
  seq_state_e state_q;
  logic [AngleCountW-1:0] count_q;
  logic [ChIdxW-1:0] last_q;
  logic [AngleCountW-1:0] base_q;
  logic [Lanes-1:0] active_q;
  logic [WaitW-1:0] wait_q;
  logic [ChIdxW-1:0] col_q;
  logic redo_q;
  logic grant_open_q;
  logic pass_start;
  logic quant_start;
  logic exp_write;
  logic last_pass;

  logic [Lanes-1:0] lane_quot_ready;
  logic [Lanes-1:0] lane_redo;

  assign last_pass = (32'(base_q) + Lanes >= 32'(count_q));

  // reciprocals of the diagonal of U, one divider per lane
  logic [NumCh-1:0][RecipW-1:0] recip_q;
  logic [NumCh-1:0][LenW-1:0] recip_len_q;
  logic [NumCh-1:0] recip_valid_q;

  logic [Lanes-1:0] div_in_valid;
  logic [Lanes-1:0] div_in_ready;
  logic [Lanes-1:0][DivW-1:0] div_den;
  logic [Lanes-1:0] div_out_valid;
  logic [Lanes-1:0][RecipW-1:0] div_quot;
  logic [Lanes-1:0] lane_div_valid;
  logic [Lanes-1:0][DivW-1:0] lane_div_den;

  typedef enum logic [2:0] {
    RcIdle,
    RcRead,
    RcNorm,
    RcStart,
    RcWait
  } rc_state_e;

  rc_state_e [Lanes-1:0] rc_state_q;
  logic [Lanes-1:0][RowCountW-1:0] rc_row_q;
  logic [Lanes-1:0][QrW-1:0] rc_value_q;
  logic [Lanes-1:0][LenW-1:0] rc_len_q;
  logic [Lanes-1:0][DivW-1:0] rc_den_q;
  logic [Lanes-1:0] rc_start;
  logic rc_idle;

  always_comb begin
    rc_idle = 1'b1;
    for (int m = 0; m < Lanes; m++) begin
      if (rc_state_q[m] != RcIdle) rc_idle = 1'b0;
      rc_start[m] = (rc_state_q[m] == RcStart) && div_in_ready[m];
      div_in_valid[m] = rc_start[m] || lane_div_valid[m];
      div_den[m] = (rc_state_q[m] == RcStart) ? rc_den_q[m] : lane_div_den[m];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_state_q    <= '{default: RcIdle};
      rc_row_q      <= '0;
      recip_valid_q <= '0;
    end else if (clear_i) begin
      rc_state_q    <= '{default: RcIdle};
      rc_row_q      <= '0;
      recip_valid_q <= '0;
    end else begin
      if (start_i) recip_valid_q <= '0;
      for (int m = 0; m < Lanes; m++) begin
        unique case (rc_state_q[m])
          RcIdle: begin
            if (start_i && (m < 32'(num_ch_i))) begin
              rc_row_q[m]   <= RowCountW'(32'(num_ch_i) - 1 - m);
              rc_state_q[m] <= RcRead;
            end
          end
          RcRead:  rc_state_q[m] <= RcNorm;
          RcNorm:  rc_state_q[m] <= RcStart;
          RcStart: if (rc_start[m]) rc_state_q[m] <= RcWait;
          RcWait: begin
            if (div_out_valid[m]) begin
              recip_valid_q[RowSelW'(rc_row_q[m])] <= 1'b1;
              if (rc_row_q[m] >= RowCountW'(Lanes)) begin
                rc_row_q[m]   <= rc_row_q[m] - RowCountW'(Lanes);
                rc_state_q[m] <= RcRead;
              end else begin
                rc_state_q[m] <= RcIdle;
              end
            end
          end
          default: rc_state_q[m] <= RcIdle;
        endcase
      end
    end
  end

  // the diagonal is read in RcRead and normalized for the divider in RcNorm
  always_ff @(posedge clk_i) begin
    for (int m = 0; m < Lanes; m++) begin
      rc_value_q[m] <= diag_i[RowSelW'(rc_row_q[m])];
      rc_len_q[m]   <= bit_length(64'(diag_i[RowSelW'(rc_row_q[m])]));
      rc_den_q[m]   <= DivW'(rc_value_q[m]) << (DivW - 32'(rc_len_q[m]));
      if ((rc_state_q[m] == RcWait) && div_out_valid[m]) begin
        recip_q[RowSelW'(rc_row_q[m])] <= div_quot[m];
        recip_len_q[RowSelW'(rc_row_q[m])] <= rc_len_q[m];
      end
    end
  end

  for (genvar m = 0; m < Lanes; m++) begin : gen_div
    hd_divider #(
        .Width(DivW),
        .QuotW(RecipW)
    ) u_divider (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (clear_i),
        .in_valid_i (div_in_valid[m]),
        .in_ready_o (div_in_ready[m]),
        .num_i      (DivW'(1) << (DivW - 1)),
        .den_i      (div_den[m]),
        .out_valid_o(div_out_valid[m]),
        .out_ready_i(1'b1),
        .quot_o     (div_quot[m])
    );
  end

  // back substitution interleaved with y: a row of U starts once its y is in and the z of the
  // row below has settled, and y steps fill the cycles in between
  logic [ChIdxW-1:0] y_row_q;
  logic [ChIdxW-1:0] y_col_q;
  logic y_left_q;
  logic [LatY-1:0] y_pipe_q;
  logic [RowCountW-1:0] y_ready_q;
  logic [ChIdxW-1:0] b_row_q;
  logic [ChIdxW-1:0] b_col_q;
  logic b_open_q;
  logic [WaitW-1:0] b_wait_q;

  logic b_zero;
  logic b_first;
  logic b_last;
  logic b_go;
  logic y_go;
  logic solve_end;

  assign b_zero = (b_row_q == last_q);
  assign b_first = b_zero || (b_col_q == last_q);
  assign b_last = b_zero || (b_col_q == b_row_q + 1'b1);
  assign b_go = (state_q == SeqSolve) && (b_open_q || ((b_wait_q == '0) &&
      (y_ready_q > RowCountW'(last_q - b_row_q)) && recip_valid_q[RowSelW'(b_row_q)]));
  assign y_go = (state_q == SeqSolve) && !b_go && y_left_q;
  assign solve_end = b_go && b_last && (b_row_q == '0);

  // issue
  hd_mvdr_op_t op;
  logic [RecipW-1:0] op_recip;
  logic [LenW-1:0] op_recip_len;

  always_comb begin
    op = '0;
    if (b_go) begin
      op = '{
          valid: 1'b1,
          kind: OpB,
          row: b_row_q,
          col: b_col_q,
          first: b_first,
          last: b_last,
          zero: b_zero
      };
    end else if (y_go) begin
      op = '{
          valid: 1'b1,
          kind: OpY,
          row: y_row_q,
          col: y_col_q,
          first: (y_col_q == '0),
          last: (y_col_q == last_q),
          zero: 1'b0
      };
    end else if ((wait_q == '0) && (state_q inside {SeqD, SeqW, SeqQ})) begin
      op.valid = 1'b1;
      op.col   = col_q;
      op.first = (col_q == '0);
      op.last  = (col_q == last_q);
      unique case (state_q)
        SeqD: op.kind = OpD;
        SeqW: op.kind = OpW;
        default: op.kind = OpQ;
      endcase
    end else if ((wait_q == '0) && (state_q == SeqSq)) begin
      op.valid = 1'b1;
      op.kind  = OpSq;
    end else if ((wait_q == '0) && (state_q == SeqCm)) begin
      op.valid = 1'b1;
      op.kind  = OpCm;
    end
  end

  assign pass_start = (state_q == SeqIdle) ? start_i : (exp_write && !last_pass);
  assign quant_start = (state_q == SeqQ) && (wait_q == '0) && (col_q == '0);
  assign op_recip = recip_q[RowSelW'(b_row_q)];
  assign op_recip_len = recip_len_q[RowSelW'(b_row_q)];

  // a step reaches the lanes two cycles after it is picked, with the factor word it reads
  hd_mvdr_op_t op_q;
  hd_mvdr_op_t lane_op_q;
  logic [1:0][RecipW-1:0] op_recip_q;
  logic [1:0][LenW-1:0] op_recip_len_q;
  logic solve_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q        <= '0;
      lane_op_q   <= '0;
      solve_end_q <= 1'b0;
    end else if (clear_i) begin
      op_q        <= '0;
      lane_op_q   <= '0;
      solve_end_q <= 1'b0;
    end else begin
      op_q        <= op;
      lane_op_q   <= op_q;
      solve_end_q <= solve_end && last_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    op_recip_q <= {op_recip_q[0], op_recip};
    op_recip_len_q <= {op_recip_len_q[0], op_recip_len};
  end

  assign rd_en_o  = y_go || (b_go && !b_zero);
  assign rd_qh_o  = y_go;
  assign rd_row_o = y_go ? y_row_q : b_row_q;
  assign rd_col_o = y_go ? y_col_q : b_col_q;

  // sequence of a pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SeqIdle;
      count_q      <= '0;
      last_q       <= '0;
      base_q       <= '0;
      active_q     <= '0;
      wait_q       <= '0;
      col_q        <= '0;
      redo_q       <= 1'b0;
      grant_open_q <= 1'b0;
      y_row_q      <= '0;
      y_col_q      <= '0;
      y_left_q     <= 1'b0;
      y_pipe_q     <= '0;
      y_ready_q    <= '0;
      b_row_q      <= '0;
      b_col_q      <= '0;
      b_open_q     <= 1'b0;
      b_wait_q     <= '0;
    end else if (clear_i) begin
      state_q      <= SeqIdle;
      count_q      <= '0;
      last_q       <= '0;
      base_q       <= '0;
      active_q     <= '0;
      wait_q       <= '0;
      col_q        <= '0;
      redo_q       <= 1'b0;
      grant_open_q <= 1'b0;
      y_row_q      <= '0;
      y_col_q      <= '0;
      y_left_q     <= 1'b0;
      y_pipe_q     <= '0;
      y_ready_q    <= '0;
      b_row_q      <= '0;
      b_col_q      <= '0;
      b_open_q     <= 1'b0;
      b_wait_q     <= '0;
    end else begin
      if (wait_q != '0) wait_q <= wait_q - 1'b1;
      if (b_wait_q != '0) b_wait_q <= b_wait_q - 1'b1;
      y_pipe_q <= {y_pipe_q[LatY-2:0], y_go && (y_col_q == last_q)};
      if (y_pipe_q[LatY-1]) y_ready_q <= y_ready_q + 1'b1;

      // rows of the pass
      if (pass_start) begin
        y_row_q   <= (state_q == SeqIdle) ? ChIdxW'(num_ch_i - 1'b1) : last_q;
        y_col_q   <= '0;
        y_left_q  <= 1'b1;
        y_ready_q <= '0;
        b_row_q   <= (state_q == SeqIdle) ? ChIdxW'(num_ch_i - 1'b1) : last_q;
        b_col_q   <= (state_q == SeqIdle) ? ChIdxW'(num_ch_i - 1'b1) : last_q;
        b_open_q  <= 1'b0;
        b_wait_q  <= '0;
      end
      if (y_go) begin
        y_col_q <= y_col_q + 1'b1;
        if (y_col_q == last_q) begin
          y_col_q <= '0;
          y_row_q <= y_row_q - 1'b1;
          if (y_row_q == '0) y_left_q <= 1'b0;
        end
      end
      if (b_go) begin
        b_open_q <= !b_last;
        b_col_q  <= b_col_q - 1'b1;
        if (b_last) begin
          b_row_q  <= b_row_q - 1'b1;
          b_col_q  <= last_q;
          b_wait_q <= WaitW'(LatZ - 1);
        end
      end

      unique case (state_q)
        SeqIdle: begin
          if (start_i) begin
            count_q <= count_i;
            last_q <= ChIdxW'(num_ch_i - 1'b1);
            base_q <= '0;
            grant_open_q <= 1'b0;
            for (int m = 0; m < Lanes; m++) active_q[m] <= (32'(m) < 32'(count_i));
            state_q <= SeqSolve;
          end
        end

        SeqSolve: begin
          if (solve_end) begin
            wait_q  <= WaitW'(LatZ - 1);
            col_q   <= '0;
            state_q <= SeqD;
          end
        end

        SeqD, SeqW: begin
          if (wait_q == '0) begin
            col_q <= col_q + 1'b1;
            if (col_q == last_q) begin
              col_q   <= '0;
              wait_q  <= WaitW'(((state_q == SeqD) ? LatD : LatW) - 1);
              state_q <= (state_q == SeqD) ? SeqSq : SeqGrant;
            end
          end
        end

        SeqSq: begin
          if (wait_q == '0) state_q <= SeqDiv;
        end

        SeqDiv: begin
          if ((lane_quot_ready & active_q) == active_q) state_q <= SeqCm;
        end

        SeqCm: begin
          if (wait_q == '0) begin
            wait_q  <= WaitW'(LatC - 1);
            col_q   <= '0;
            state_q <= SeqW;
          end
        end

        SeqGrant: begin
          if ((wait_q == '0) && (grant_open_q || out_grant_i)) begin
            grant_open_q <= 1'b1;
            redo_q <= 1'b0;
            state_q <= SeqQ;
          end
        end

        SeqQ: begin
          if (wait_q == '0) begin
            col_q <= col_q + 1'b1;
            if (col_q == last_q) begin
              col_q   <= '0;
              wait_q  <= WaitW'(LatQ - 1);
              state_q <= SeqExp;
            end
          end
        end

        SeqExp: begin
          if (wait_q == '0) begin
            if (!redo_q && ((lane_redo & active_q) != '0)) begin
              redo_q  <= 1'b1;
              state_q <= SeqQ;
            end else if (last_pass) begin
              state_q <= SeqIdle;
            end else begin
              base_q <= base_q + AngleCountW'(Lanes);
              for (int m = 0; m < Lanes; m++) begin
                active_q[m] <= (32'(base_q) + Lanes + 32'(m) < 32'(count_q));
              end
              state_q <= SeqSolve;
            end
          end
        end

        default: state_q <= SeqIdle;
      endcase
    end
  end

  // lanes
  logic [Lanes-1:0] lane_we;
  logic [Lanes-1:0][ChIdxW-1:0] lane_index;
  hd_cplx16_t [Lanes-1:0] lane_value;
  logic [Lanes-1:0][WeightExpW-1:0] lane_exp;

  assign exp_write = (state_q == SeqExp) && (wait_q == '0) &&
      !(!redo_q && ((lane_redo & active_q) != '0));

  for (genvar m = 0; m < Lanes; m++) begin : gen_lane
    hd_cplx16_t [NumCh-1:0] steer;
    logic [AngleCountW-1:0] angle;

    assign angle = base_q + AngleCountW'(m);

    always_comb begin
      steer = '0;
      for (int k = 0; k < NumAngles; k++) begin
        if (angle == AngleCountW'(k)) steer = steer_i[k];
      end
    end

    hd_mvdr_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .op_i         (lane_op_q),
        .rd_data_i    (rd_data_i),
        .recip_i      (op_recip_q[1]),
        .recip_len_i  (op_recip_len_q[1]),
        .steer_i      (steer),
        .pass_start_i (pass_start),
        .quant_start_i(quant_start),
        .quant_redo_i (redo_q),
        .div_valid_o  (lane_div_valid[m]),
        .div_den_o    (lane_div_den[m]),
        .div_done_i   (div_out_valid[m] && (rc_state_q[m] == RcIdle)),
        .div_quot_i   (div_quot[m]),
        .quot_ready_o (lane_quot_ready[m]),
        .out_we_o     (lane_we[m]),
        .out_index_o  (lane_index[m]),
        .out_value_o  (lane_value[m]),
        .out_exp_o    (lane_exp[m]),
        .redo_o       (lane_redo[m])
    );

    assign out_we_o[m] = lane_we[m] && active_q[m];
    assign out_angle_o[m] = AngleIdxW'(angle);
    assign out_index_o[m] = lane_index[m];
    assign out_value_o[m] = lane_value[m];
    assign out_exp_we_o[m] = exp_write && active_q[m];
    assign out_exp_o[m] = lane_exp[m];
  end

  assign factor_done_o = solve_end_q;
  assign out_req_o = (state_q == SeqGrant) && (wait_q == '0) && !grant_open_q;
  assign done_o = exp_write && last_pass;
  assign busy_o = (state_q != SeqIdle);
  assign moved_o = lane_op_q.valid || (out_we_o != '0);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    start_i |-> state_q == SeqIdle && (count_i != '0) && (num_ch_i != '0));

  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) !(b_go && y_go));

  a_y_before_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) solve_end |-> !y_left_q);

  a_recips_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) state_q == SeqD |-> rc_idle);

  // the dividers take |d|^2 only once the reciprocals of U are done
  a_divider_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (lane_div_valid != '0) |-> (state_q == SeqDiv || state_q == SeqSq) && div_in_ready ==
      '1 && rc_idle);

  a_write_in_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (out_we_o != '0) |-> grant_open_q);
`endif

endmodule
