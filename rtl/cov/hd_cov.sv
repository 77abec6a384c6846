module hd_cov
  import hd_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // subarray vectors
    input logic vec_valid_i,
    output logic vec_ready_o,
    input hd_job_t vec_job_i,
    input hd_cplx16_t [Cfg.NumCh-1:0] vec_i,
    input logic vec_first_i,
    input logic vec_last_i,

    // basis rows
    output logic row_valid_o,
    input logic row_ready_i,
    output hd_job_t row_job_o,
    output hd_cplx_qr_t [Cfg.NumBasis-1:0] row_o,
    output logic row_first_o,
    output logic row_last_o,

    // MVDR matrix buffer
    output logic mvdr_full_o,
    input logic mvdr_rd_en_i,
    input logic [MvdrAddrW-1:0] mvdr_rd_addr_i,
    output hd_cplx_qr_t mvdr_rd_data_o,
    input logic mvdr_release_i,

    output hd_stage_mon_t stage_mon_o
);

  localparam int unsigned Macs = Cfg.CovMacs;
  localparam int unsigned Entries = Cfg.NumCh * (Cfg.NumCh + 1) / 2;
  localparam int unsigned Slots = (Entries + Macs - 1) / Macs;
  localparam int unsigned Cells = Slots * Macs;
  localparam int unsigned CellW = $clog2(Cells);
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned ChW = $clog2(Cfg.NumCh);
  localparam int unsigned ChCountW = $clog2(Cfg.NumCh + 1);
  localparam int unsigned BasisW = $clog2(Cfg.NumBasis);
  localparam int unsigned AccW = 40;
  localparam int unsigned SumW = AccW + 1;
  localparam int unsigned MagW = SumW + 1;
  localparam int unsigned ProdW = 2 * SampleW;
  localparam int unsigned RamWords = 2 * Cfg.NumCh;
  localparam int unsigned RamAddrW = $clog2(RamWords);
  localparam int unsigned PreW = QrW + 2;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned GuardBits = 4;
  localparam int unsigned ShiftW = 8;
  localparam int signed TargetMsb = QrW - 1 - GuardBits;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  typedef struct packed {
    logic signed [SumW-1:0] im;
    logic signed [SumW-1:0] re;
  } sum_t;

  typedef struct packed {
    logic signed [ProdW-1:0] rr;
    logic signed [ProdW-1:0] ii;
    logic signed [ProdW-1:0] ir;
    logic signed [ProdW-1:0] ri;
  } products_t;

  typedef struct packed {
    logic signed [PreW-1:0] im;
    logic signed [PreW-1:0] re;
  } pre_t;

  typedef struct packed {
    hd_cplx_qr_t [Cfg.NumBasis-1:0] row;
    logic first;
    logic last;
  } row_beat_t;

  typedef enum logic [2:0] {
    CovAcc,
    CovDrain,
    CovExtract,
    CovFault,
    CovDiag,
    CovScale,
    CovMatrix,
    CovWrite
  } cov_state_e;

  // lower-triangle entry of each MAC cell, row by row
  typedef logic [ChW-1:0] cell_map_t[Cells];

  function automatic cell_map_t cell_map(bit column);
    cell_map_t map;
    int t;
    t = 0;
    for (int c = 0; c < Cells; c++) begin
      map[c] = '0;
    end
    for (int i = 0; i < Cfg.NumCh; i++) begin
      for (int k = 0; k <= i; k++) begin
        map[t] = ChW'(column ? k : i);
        t++;
      end
    end
    return map;
  endfunction

  typedef logic [CellW-1:0] tri_table_t[Cfg.NumCh];
  typedef logic [SlotW-1:0] slot_table_t[Cfg.NumCh+1];

  function automatic tri_table_t tri_table();
    tri_table_t table_out;
    for (int n = 0; n < Cfg.NumCh; n++) begin
      table_out[n] = CellW'(n * (n + 1) / 2);
    end
    return table_out;
  endfunction

  function automatic slot_table_t slot_table();
    slot_table_t table_out;
    for (int n = 0; n <= Cfg.NumCh; n++) begin
      table_out[n] = SlotW'((n * (n + 1) / 2 + Macs - 1) / Macs);
      if (n == 0) begin
        table_out[n] = SlotW'(1);
      end
    end
    return table_out;
  endfunction

  localparam cell_map_t CellRow = cell_map(1'b0);
  localparam cell_map_t CellCol = cell_map(1'b1);
  localparam tri_table_t TriBase = tri_table();
  localparam slot_table_t SlotsFor = slot_table();

  cov_state_e state_q;
  hd_job_t job_q;
  hd_job_t ext_job_q;

  // vector in process
  hd_cplx16_t [Cfg.NumCh-1:0] x_q;
  logic proc_valid_q;
  logic proc_first_q;
  logic proc_last_q;
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] slot_count_q;
  logic [SlotW-1:0] slot_count_in;
  logic slot_end;
  logic vec_fire;
  logic vec_data;

  assign slot_end = (slot_q == slot_count_q - 1'b1);
  assign vec_ready_o = (state_q == CovAcc) && (!proc_valid_q || (slot_end && !proc_last_q));
  assign vec_fire = vec_valid_i && vec_ready_o;
  assign vec_data = vec_fire && (vec_job_i.fault == FaultNone);
  assign slot_count_in = (32'(vec_job_i.num_ch) <= Cfg.NumCh) ?
                         SlotsFor[ChCountW'(vec_job_i.num_ch)] : SlotW'(Slots);

  // accumulation pipeline
  logic a1_valid_q;
  logic a2_valid_q;
  logic a3_valid_q;
  logic a1_first_q;
  logic a2_first_q;
  logic a3_first_q;
  logic [SlotW-1:0] a1_slot_q;
  logic [SlotW-1:0] a2_slot_q;
  logic [SlotW-1:0] a3_slot_q;
  hd_cplx16_t [Macs-1:0] a1_xi_q;
  hd_cplx16_t [Macs-1:0] a1_xk_q;
  products_t [Macs-1:0] a2_prod_q;
  sum_t [Macs-1:0] a3_sum_q;
  acc_t [Cells-1:0] acc_q;
  acc_t [Macs-1:0] acc_sum;
  logic [Cells-1:0] acc_we;
  logic acc_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proc_valid_q <= 1'b0;
      proc_first_q <= 1'b0;
      proc_last_q  <= 1'b0;
      slot_q       <= '0;
      slot_count_q <= SlotW'(1);
      a1_valid_q   <= 1'b0;
      a2_valid_q   <= 1'b0;
      a3_valid_q   <= 1'b0;
    end else if (clear_i) begin
      proc_valid_q <= 1'b0;
      proc_last_q  <= 1'b0;
      slot_q       <= '0;
      a1_valid_q   <= 1'b0;
      a2_valid_q   <= 1'b0;
      a3_valid_q   <= 1'b0;
    end else begin
      if (vec_data) begin
        proc_valid_q <= 1'b1;
        proc_first_q <= vec_first_i;
        proc_last_q  <= vec_last_i;
        slot_q       <= '0;
        if (vec_first_i) begin
          slot_count_q <= slot_count_in;
        end
      end else if (proc_valid_q) begin
        if (slot_end) begin
          proc_valid_q <= 1'b0;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
      a1_valid_q <= proc_valid_q;
      a2_valid_q <= a1_valid_q;
      a3_valid_q <= a2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_data) begin
      x_q <= vec_i;
    end

    // operands
    a1_slot_q  <= slot_q;
    a1_first_q <= proc_first_q;
    for (int m = 0; m < Macs; m++) begin
      a1_xi_q[m] <= '0;
      a1_xk_q[m] <= '0;
      for (int s = 0; s < Slots; s++) begin
        if (32'(slot_q) == s) begin
          a1_xi_q[m] <= x_q[CellRow[s*Macs+m]];
          a1_xk_q[m] <= x_q[CellCol[s*Macs+m]];
        end
      end
    end

    // x_i conj(x_k)
    a2_slot_q  <= a1_slot_q;
    a2_first_q <= a1_first_q;
    for (int m = 0; m < Macs; m++) begin
      a2_prod_q[m].rr <= a1_xi_q[m].re * a1_xk_q[m].re;
      a2_prod_q[m].ii <= a1_xi_q[m].im * a1_xk_q[m].im;
      a2_prod_q[m].ir <= a1_xi_q[m].im * a1_xk_q[m].re;
      a2_prod_q[m].ri <= a1_xi_q[m].re * a1_xk_q[m].im;
    end

    a3_slot_q  <= a2_slot_q;
    a3_first_q <= a2_first_q;
    for (int m = 0; m < Macs; m++) begin
      a3_sum_q[m].re <= SumW'(a2_prod_q[m].rr) + SumW'(a2_prod_q[m].ii);
      a3_sum_q[m].im <= SumW'(a2_prod_q[m].ir) - SumW'(a2_prod_q[m].ri);
    end
  end

  // accumulate, the first vector of a job overwrites
  // Each lane finds its cell by comparing the slot with every slot number, as the operand
  // select does, so no read index can leave the cell array, even for a slot code that the
  // counter never takes.
  always_comb begin
    acc_we  = '0;
    acc_sum = '0;
    for (int m = 0; m < Macs; m++) begin
      acc_t base;
      base = '0;
      for (int s = 0; s < Slots; s++) begin
        if (a3_valid_q && (32'(a3_slot_q) == s)) begin
          if (!a3_first_q) begin
            base = acc_q[s*Macs+m];
          end
          acc_we[s*Macs+m] = 1'b1;
        end
      end
      acc_sum[m].re = base.re + AccW'(a3_sum_q[m].re);
      acc_sum[m].im = base.im + AccW'(a3_sum_q[m].im);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < Cells; c++) begin
      if (acc_we[c]) begin
        acc_q[c] <= acc_sum[c%Macs];
      end
    end
  end

  assign acc_busy = proc_valid_q || a1_valid_q || a2_valid_q || a3_valid_q;

  // basis halves
  logic fin_q;
  logic [1:0] half_full_q;
  logic [1:0] half_fault_q;
  hd_job_t [1:0] half_job_q;
  logic signed [1:0][ShiftW-1:0] half_shift_q;
  logic write_half_q;
  logic read_half_q;
  logic extract_busy;
  logic half_free;
  logic half_fill;
  logic half_fill_fault;
  logic half_drop;
  logic ext_start;

  // A weights token writes its matrix before its basis, while the accumulators still hold it.
  logic mvdr_done_q;
  logic mvdr_need;
  logic mvdr_start;
  logic mvdr_full;
  logic mvdr_busy;
  logic mvdr_scale_valid;
  logic m1_valid_q;
  logic m2_valid_q;
  logic m3_valid_q;

  assign half_free = !half_full_q[write_half_q] && !extract_busy && !fin_q;
  assign mvdr_need = job_q.weights && !mvdr_done_q;
  assign mvdr_start = (state_q == CovDrain) && !acc_busy && mvdr_need && !mvdr_full && !mvdr_busy &&
                      !extract_busy;
  assign ext_start = (state_q == CovDrain) && !acc_busy && half_free && !mvdr_need;

  // extraction counters, the row counter shared with the matrix passes
  logic [ChW-1:0] ext_row_q;
  logic [BasisW-1:0] ext_col_q;
  logic [ChW-1:0] mvdr_col_q;
  logic ext_last;
  logic ext_issue;
  logic mvdr_row_last;
  logic mvdr_col_last;
  logic mvdr_issue;
  logic mvdr_issue_last;
  logic [ChW-1:0] rd_row;
  logic [ChW-1:0] rd_col;

  assign ext_issue = (state_q == CovExtract);
  assign ext_last = (ext_row_q == ChW'(ext_job_q.num_ch - 1'b1)) &&
                    (ext_col_q == BasisW'(ext_job_q.num_basis - 1'b1));
  assign mvdr_row_last = (ext_row_q == ChW'(ext_job_q.num_ch - 1'b1));
  assign mvdr_col_last = (mvdr_col_q == ChW'(ext_job_q.num_ch - 1'b1));
  assign mvdr_issue = (state_q == CovDiag) || (state_q == CovMatrix);
  assign mvdr_issue_last = mvdr_row_last && ((state_q == CovDiag) || mvdr_col_last);

  always_comb begin
    rd_row = ext_row_q;
    if (state_q == CovDiag) begin
      rd_col = ext_row_q;
    end else if (state_q == CovMatrix) begin
      rd_col = mvdr_col_q;
    end else begin
      rd_col = ChW'(ext_col_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= CovAcc;
      job_q       <= '0;
      ext_job_q   <= '0;
      ext_row_q   <= '0;
      ext_col_q   <= '0;
      mvdr_col_q  <= '0;
      mvdr_done_q <= 1'b0;
    end else if (clear_i) begin
      state_q     <= CovAcc;
      mvdr_done_q <= 1'b0;
    end else begin
      if (vec_fire) begin
        job_q <= vec_job_i;
      end
      unique case (state_q)
        CovAcc: begin
          if (vec_fire && (vec_job_i.fault != FaultNone)) begin
            state_q <= CovFault;
          end else if (proc_valid_q && slot_end && proc_last_q && !vec_fire) begin
            state_q <= CovDrain;
          end
        end
        CovDrain: begin
          ext_row_q  <= '0;
          ext_col_q  <= '0;
          mvdr_col_q <= '0;
          if (mvdr_start) begin
            ext_job_q <= job_q;
            state_q   <= CovDiag;
          end else if (ext_start) begin
            ext_job_q   <= job_q;
            mvdr_done_q <= 1'b0;
            state_q     <= CovExtract;
          end
        end
        CovDiag: begin
          if (mvdr_row_last) begin
            ext_row_q <= '0;
            state_q   <= CovScale;
          end else begin
            ext_row_q <= ext_row_q + 1'b1;
          end
        end
        CovScale: begin
          if (mvdr_scale_valid) begin
            state_q <= CovMatrix;
          end
        end
        CovMatrix: begin
          if (mvdr_issue_last) begin
            state_q <= CovWrite;
          end else if (mvdr_col_last) begin
            mvdr_col_q <= '0;
            ext_row_q  <= ext_row_q + 1'b1;
          end else begin
            mvdr_col_q <= mvdr_col_q + 1'b1;
          end
        end
        CovWrite: begin
          if (!mvdr_busy && !m1_valid_q && !m2_valid_q && !m3_valid_q) begin
            mvdr_done_q <= 1'b1;
            state_q     <= CovDrain;
          end
        end
        CovExtract: begin
          if (ext_last) begin
            state_q <= CovAcc;
          end else if (ext_col_q == BasisW'(ext_job_q.num_basis - 1'b1)) begin
            ext_col_q <= '0;
            ext_row_q <= ext_row_q + 1'b1;
          end else begin
            ext_col_q <= ext_col_q + 1'b1;
          end
        end
        CovFault: begin
          if (half_free) begin
            state_q <= CovAcc;
          end
        end
        default: state_q <= CovAcc;
      endcase
    end
  end

  // extraction pipeline
  logic e1_valid_q;
  logic e2_valid_q;
  logic e3_valid_q;
  logic e1_last_q;
  logic e2_last_q;
  logic e3_last_q;
  logic [CellW-1:0] e1_cell_q;
  logic [CellW-1:0] e1_mirror_q;
  logic e1_conj_q;
  logic e1_mirror_conj_q;
  logic [ChW-1:0] e1_row_q;
  logic [ChW-1:0] e2_row_q;
  logic [BasisW-1:0] e1_col_q;
  logic [BasisW-1:0] e2_col_q;
  logic [ChW-1:0] e3_row_q;
  logic [BasisW-1:0] e3_col_q;
  acc_t e2_entry_q;
  acc_t e2_mirror_q;
  logic e2_conj_q;
  logic e2_mirror_conj_q;
  sum_t e3_sum_q;
  logic [MagW-1:0] mag_or_q;

  // matrix pass tags along the same pipeline
  logic m1_diag_pass_q;
  logic m2_diag_pass_q;
  logic m3_diag_pass_q;
  logic m1_last_q;
  logic m2_last_q;
  logic m3_last_q;
  logic m1_on_diag_q;
  logic m2_on_diag_q;
  logic m3_on_diag_q;
  logic [MvdrAddrW-1:0] m1_addr_q;
  logic [MvdrAddrW-1:0] m2_addr_q;
  logic [MvdrAddrW-1:0] m3_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else if (clear_i) begin
      m1_valid_q <= 1'b0;
      m2_valid_q <= 1'b0;
      m3_valid_q <= 1'b0;
    end else begin
      m1_valid_q <= mvdr_issue;
      m2_valid_q <= m1_valid_q;
      m3_valid_q <= m2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    m1_diag_pass_q <= (state_q == CovDiag);
    m1_last_q      <= mvdr_issue_last;
    m1_on_diag_q   <= (rd_row == rd_col);
    m1_addr_q      <= MvdrAddrW'(32'(rd_row) * Cfg.NumCh + 32'(rd_col));
    m2_diag_pass_q <= m1_diag_pass_q;
    m2_last_q      <= m1_last_q;
    m2_on_diag_q   <= m1_on_diag_q;
    m2_addr_q      <= m1_addr_q;
    m3_diag_pass_q <= m2_diag_pass_q;
    m3_last_q      <= m2_last_q;
    m3_on_diag_q   <= m2_on_diag_q;
    m3_addr_q      <= m2_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e1_last_q  <= 1'b0;
      e2_last_q  <= 1'b0;
      e3_last_q  <= 1'b0;
      fin_q      <= 1'b0;
    end else if (clear_i) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e1_last_q  <= 1'b0;
      e2_last_q  <= 1'b0;
      e3_last_q  <= 1'b0;
      fin_q      <= 1'b0;
    end else begin
      e1_valid_q <= ext_issue;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
      e1_last_q  <= ext_issue && ext_last;
      e2_last_q  <= e1_last_q;
      e3_last_q  <= e2_last_q;
      fin_q      <= e3_valid_q && e3_last_q;
    end
  end

  assign extract_busy = e1_valid_q || e2_valid_q || e3_valid_q;

  always_ff @(posedge clk_i) begin
    logic [ChW-1:0] mirror_row;
    logic [ChW-1:0] mirror_col;
    logic [CellW-1:0] cell_index;
    logic cell_conj;
    logic signed [SumW-1:0] im_a;
    logic signed [SumW-1:0] im_b;

    // cell addresses, upper entries read as the conjugate of the lower ones
    mirror_row = ChW'(ext_job_q.num_ch - 1'b1) - rd_row;
    mirror_col = ChW'(ext_job_q.num_ch - 1'b1) - rd_col;
    if (rd_row >= rd_col) begin
      cell_index = TriBase[rd_row] + CellW'(rd_col);
      cell_conj  = 1'b0;
    end else begin
      cell_index = TriBase[rd_col] + CellW'(rd_row);
      cell_conj  = 1'b1;
    end
    e1_cell_q <= cell_index;
    e1_conj_q <= cell_conj;
    if (!ext_job_q.fb_en) begin
      e1_mirror_q      <= cell_index;
      e1_mirror_conj_q <= cell_conj;
    end else if (mirror_row >= mirror_col) begin
      e1_mirror_q      <= TriBase[mirror_row] + CellW'(mirror_col);
      e1_mirror_conj_q <= 1'b1;
    end else begin
      e1_mirror_q      <= TriBase[mirror_col] + CellW'(mirror_row);
      e1_mirror_conj_q <= 1'b0;
    end
    e1_row_q <= ext_row_q;
    e1_col_q <= ext_col_q;

    // read
    // Both reads compare the address with every cell number, so neither can leave the cell
    // array for an address code that the counters never form.
    e2_entry_q <= '0;
    e2_mirror_q <= '0;
    for (int c = 0; c < Cells; c++) begin
      if (e1_cell_q == CellW'(c)) begin
        e2_entry_q <= acc_q[c];
      end
      if (e1_mirror_q == CellW'(c)) begin
        e2_mirror_q <= acc_q[c];
      end
    end

    e2_conj_q        <= e1_conj_q;
    e2_mirror_conj_q <= e1_mirror_conj_q;
    e2_row_q         <= e1_row_q;
    e2_col_q         <= e1_col_q;

    // twice the basis entry
    // The halving of the average folds into the power-of-two scale, so it costs no bit.
    im_a = e2_conj_q ? -SumW'(e2_entry_q.im) : SumW'(e2_entry_q.im);
    im_b = e2_mirror_conj_q ? -SumW'(e2_mirror_q.im) : SumW'(e2_mirror_q.im);
    e3_sum_q.re <= SumW'(e2_entry_q.re) + SumW'(e2_mirror_q.re);
    e3_sum_q.im <= im_a + im_b;
    e3_row_q <= e2_row_q;
    e3_col_q <= e2_col_q;
  end

  // magnitude bits of the whole basis
  // The OR of all magnitudes has the leading one of their maximum, which is all the scale needs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_or_q <= '0;
    end else if (clear_i || ext_start) begin
      mag_or_q <= '0;
    end else if (e3_valid_q) begin
      logic [MagW-1:0] mag_re;
      logic [MagW-1:0] mag_im;
      mag_re = e3_sum_q.re[SumW-1] ? -MagW'(e3_sum_q.re) : MagW'(e3_sum_q.re);
      mag_im = e3_sum_q.im[SumW-1] ? -MagW'(e3_sum_q.im) : MagW'(e3_sum_q.im);
      mag_or_q <= mag_or_q | mag_re | mag_im;
    end
  end

  // scale of the finished half
  logic signed [ShiftW-1:0] fin_shift;

  always_comb begin
    fin_shift = '0;
    for (int b = 0; b < MagW; b++) begin
      if (mag_or_q[b]) begin
        fin_shift = ShiftW'(TargetMsb - b);
      end
    end
  end

  assign half_fill = fin_q;
  assign half_fill_fault = (state_q == CovFault) && half_free;

  // basis buffer, one memory per column
  logic [Cfg.NumBasis-1:0][2*SumW-1:0] ram_rdata;
  logic [RamAddrW-1:0] ram_raddr;
  logic ram_re;

  for (genvar k = 0; k < Cfg.NumBasis; k++) begin : g_col
    hd_ram_1r1w #(
        .Words(RamWords),
        .Width(2 * SumW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (e3_valid_q && (e3_col_q == BasisW'(k))),
        .waddr_i({write_half_q, e3_row_q}),
        .wdata_i(e3_sum_q),
        .re_i   (ram_re),
        .raddr_i(ram_raddr),
        .rdata_o(ram_rdata[k])
    );
  end

  // stream the rows of the oldest half
  // The half is freed when its last row leaves the FIFO, so the token of the rows in
  // the FIFO is always the one of the half being read.
  logic [ChW-1:0] out_row_q;
  logic out_issued_q;
  logic out_issue;
  logic out_issue_last;
  logic [FifoCountW-1:0] fifo_count;
  logic o1_valid_q;
  logic o2_valid_q;
  logic o1_first_q;
  logic o1_last_q;
  logic o1_fault_q;
  logic o2_first_q;
  logic o2_last_q;
  logic o2_fault_q;
  logic signed [ShiftW-1:0] o1_shift_q;
  logic signed [ShiftW-1:0] o2_shift_q;
  logic [BasisW:0] o1_cols_q;
  logic [BasisW:0] o2_cols_q;
  pre_t [Cfg.NumBasis-1:0] o2_pre_q;
  row_beat_t beat_in;
  row_beat_t beat_out;
  logic fifo_valid;
  logic fifo_ready;
  logic row_fire;
  hd_job_t out_job;

  assign out_job = half_job_q[read_half_q];
  assign out_issue_last = half_fault_q[read_half_q] || (out_row_q == ChW'(out_job.num_ch - 1'b1));
  assign out_issue = half_full_q[read_half_q] && !out_issued_q &&
                     ((32'(o1_valid_q) + 32'(o2_valid_q) + 32'(fifo_count)) < FifoDepth);
  assign ram_re = out_issue && !half_fault_q[read_half_q];
  assign ram_raddr = {read_half_q, out_row_q};
  assign row_fire = row_valid_o && row_ready_i;
  assign half_drop = row_fire && row_last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_full_q  <= '0;
      half_fault_q <= '0;
      half_job_q   <= '0;
      half_shift_q <= '0;
      write_half_q <= 1'b0;
      read_half_q  <= 1'b0;
      out_row_q    <= '0;
      out_issued_q <= 1'b0;
      o1_valid_q   <= 1'b0;
      o2_valid_q   <= 1'b0;
    end else if (clear_i) begin
      half_full_q  <= '0;
      half_fault_q <= '0;
      write_half_q <= 1'b0;
      read_half_q  <= 1'b0;
      out_row_q    <= '0;
      out_issued_q <= 1'b0;
      o1_valid_q   <= 1'b0;
      o2_valid_q   <= 1'b0;
    end else begin
      if (half_fill || half_fill_fault) begin
        half_full_q[write_half_q]  <= 1'b1;
        half_fault_q[write_half_q] <= half_fill_fault;
        half_job_q[write_half_q]   <= half_fill_fault ? job_q : ext_job_q;
        half_shift_q[write_half_q] <= fin_shift;
        write_half_q               <= !write_half_q;
      end
      if (out_issue) begin
        out_row_q <= out_row_q + 1'b1;
        if (out_issue_last) begin
          out_issued_q <= 1'b1;
        end
      end
      if (half_drop) begin
        half_full_q[read_half_q] <= 1'b0;
        read_half_q              <= !read_half_q;
        out_row_q                <= '0;
        out_issued_q             <= 1'b0;
      end
      o1_valid_q <= out_issue;
      o2_valid_q <= o1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    o1_first_q <= (out_row_q == '0);
    o1_last_q  <= out_issue_last;
    o1_fault_q <= half_fault_q[read_half_q];
    o1_shift_q <= half_shift_q[read_half_q];
    o1_cols_q  <= (BasisW + 1)'(out_job.num_basis);

    // shift, keeping one extra bit for the rounding on a right shift
    o2_first_q <= o1_first_q;
    o2_last_q  <= o1_last_q;
    o2_fault_q <= o1_fault_q;
    o2_shift_q <= o1_shift_q;
    o2_cols_q  <= o1_cols_q;
    for (int k = 0; k < Cfg.NumBasis; k++) begin
      sum_t entry;
      entry = ram_rdata[k];
      if (o1_shift_q >= 0) begin
        o2_pre_q[k].re <= PreW'(entry.re <<< o1_shift_q);
        o2_pre_q[k].im <= PreW'(entry.im <<< o1_shift_q);
      end else begin
        o2_pre_q[k].re <= PreW'(entry.re >>> (-o1_shift_q - 1));
        o2_pre_q[k].im <= PreW'(entry.im >>> (-o1_shift_q - 1));
      end
    end
  end

  always_comb begin
    beat_in.first = o2_first_q;
    beat_in.last  = o2_last_q;
    for (int k = 0; k < Cfg.NumBasis; k++) begin
      if (o2_fault_q || (k >= 32'(o2_cols_q))) begin
        beat_in.row[k] = '0;
      end else if (o2_shift_q >= 0) begin
        beat_in.row[k].re = QrW'(o2_pre_q[k].re);
        beat_in.row[k].im = QrW'(o2_pre_q[k].im);
      end else begin
        beat_in.row[k].re = QrW'((o2_pre_q[k].re + PreW'(1)) >>> 1);
        beat_in.row[k].im = QrW'((o2_pre_q[k].im + PreW'(1)) >>> 1);
      end
    end
  end

  hd_fifo #(
      .T    (row_beat_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (o2_valid_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (beat_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(row_ready_i),
      .out_data_o (beat_out),
      .count_o    (fifo_count)
  );

  assign row_valid_o = fifo_valid;
  assign row_job_o = out_job;
  assign row_o = beat_out.row;
  assign row_first_o = beat_out.first;
  assign row_last_o = beat_out.last;

  // MVDR matrix
  hd_cov_mvdr #(
      .Cfg      (Cfg),
      .SumW     (SumW),
      .TargetMsb(TargetMsb),
      .ShiftW   (ShiftW)
  ) u_mvdr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (mvdr_start),
      .load_frac_i  (ext_job_q.load_frac),
      .diag_valid_i (m3_valid_q && m3_diag_pass_q),
      .diag_last_i  (m3_last_q),
      .diag_i       (e3_sum_q.re),
      .scale_valid_o(mvdr_scale_valid),
      .entry_valid_i(m3_valid_q && !m3_diag_pass_q),
      .entry_diag_i (m3_on_diag_q),
      .entry_last_i (m3_last_q),
      .entry_addr_i (m3_addr_q),
      .entry_re_i   (e3_sum_q.re),
      .entry_im_i   (e3_sum_q.im),
      .busy_o       (mvdr_busy),
      .full_o       (mvdr_full),
      .rd_en_i      (mvdr_rd_en_i),
      .rd_addr_i    (mvdr_rd_addr_i),
      .rd_data_o    (mvdr_rd_data_o),
      .release_i    (mvdr_release_i)
  );

  assign mvdr_full_o = mvdr_full;

  // stage monitor
  assign stage_mon_o.busy = (state_q != CovAcc) || acc_busy || extract_busy || fin_q ||
                            (half_full_q != '0);
  assign stage_mon_o.moved = vec_fire || row_fire || m3_valid_q;

`ifndef SYNTHESIS
  a_row_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !clear_i && row_valid_o && !row_ready_i |=> row_valid_o && $stable(
      {row_o, row_last_o, row_job_o}
  ));

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) o2_valid_q |-> fifo_ready);

  a_fill_free_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    half_fill || half_fill_fault |-> !half_full_q[write_half_q]);

  a_one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !(half_fill && half_fill_fault));

  a_fault_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    vec_valid_i && (vec_job_i.fault != FaultNone) |-> vec_first_i && vec_last_i);

  a_no_accumulate_in_extract :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) a3_valid_q |-> !e1_valid_q);

  a_no_accumulate_in_matrix :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) a3_valid_q |-> !m1_valid_q);

  a_matrix_apart_from_basis :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    !((e1_valid_q || e2_valid_q || e3_valid_q) && (m1_valid_q || m2_valid_q || m3_valid_q)));

  // the basis of a weights token leaves only after its matrix is in the buffer
  a_matrix_before_basis :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    ext_start |-> !job_q.weights || (mvdr_done_q && mvdr_full));

  a_wait_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    mvdr_start |-> !mvdr_full && job_q.weights && (job_q.fault == FaultNone));

  // the accumulation writes exactly the cells of one slot inside the cell array
  localparam logic [Cells-1:0] SlotCells = {{(Cells - Macs) {1'b0}}, {Macs{1'b1}}};

  a_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    (proc_valid_q |-> 32'(slot_q) < Slots) and (a3_valid_q |-> 32'(a3_slot_q) < Slots));

  a_acc_one_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    acc_we == (a3_valid_q ? (SlotCells << (32'(a3_slot_q) * Macs)) : '0));

  a_channel_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    vec_data && vec_first_i |-> (vec_job_i.num_ch != '0) &&
    (32'(vec_job_i.num_ch) <= Cfg.NumCh) && (vec_job_i.num_basis != '0) &&
    (32'(vec_job_i.num_basis) <= Cfg.NumBasis));
`endif

endmodule
