module hd_qr_mvdr
  import hd_pkg::*;
  import hd_qr_pkg::*;
#(
    parameter hd_cfg_t Cfg = HdCfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // pass request, taken with the last basis row of a weights job
    input logic start_i,
    input logic [NumChW-1:0] start_ch_i,
    input logic basis_free_i,
    input logic room_i,
    output logic idle_o,
    output logic pass_start_o,
    output logic [NumChW-1:0] pass_ch_o,
    output logic moved_o,

    // MVDR matrix of hd_cov
    input logic matrix_full_i,
    output logic matrix_rd_en_o,
    output logic [MvdrAddrW-1:0] matrix_rd_addr_o,
    input hd_cplx_qr_t matrix_rd_data_i,
    output logic matrix_release_o,

    // residual rows of the last processor
    input hd_qr_elem_t recirc_i,

    output hd_qr_elem_t elem_o
);

  localparam int unsigned Procs = Cfg.QrProcs;
  localparam int unsigned RecircRows = Cfg.NumCh - Procs;
  localparam int unsigned RecircRowWords = 2 * Cfg.NumCh - Procs;
  localparam int unsigned RecircWords = RecircRows * RecircRowWords;
  localparam int unsigned RecircAddrW = $clog2(RecircWords);
  localparam int unsigned RowW = $clog2(Cfg.NumCh + 1);

  typedef enum logic [2:0] {
    FeedIdle,
    FeedWait,
    FeedSweep1,
    FeedSweep2,
    FeedDrain
  } feed_state_e;

  typedef enum logic [1:0] {
    SourceZero,
    SourceIdentity,
    SourceMatrix,
    SourceRecirc
  } feed_source_e;

  feed_state_e state_q;
  logic busy_q;
  logic two_sweeps_q;
  logic [RowW-1:0] ch_q;
  logic [RowW-1:0] rows_q;
  logic [RowW-1:0] row_q;
  logic [FrameW-1:0] elem_q;
  logic [FrameW-1:0] frame_q;
  logic [FrameW-1:0] count_q;
  logic [FrameW-1:0] split_q;
  logic [KbW-1:0] kb_q;
  logic [MvdrAddrW-1:0] matrix_base_q;
  logic [RecircAddrW-1:0] read_base_q;
  logic [RowW-1:0] rows_written_q;
  logic release_q;

  // sizes of the two sweeps
  logic [RowW-1:0] sweep2_rows;
  logic [FrameW-1:0] sweep1_count;
  logic [FrameW-1:0] sweep2_count;
  logic [FrameW-1:0] sweep1_frame;
  logic [FrameW-1:0] sweep2_frame;

  assign sweep2_rows  = ch_q - RowW'(Procs);
  assign sweep1_count = FrameW'(ch_q) + FrameW'(ch_q);
  assign sweep2_count = sweep1_count - FrameW'(Procs);
  assign sweep1_frame = (sweep1_count > FrameW'(FrameMin)) ? sweep1_count : FrameW'(FrameMin);
  assign sweep2_frame = (sweep2_count > FrameW'(FrameMin)) ? sweep2_count : FrameW'(FrameMin);

  // row sequence
  logic go;
  logic frame_end;
  logic last_row;
  logic next_ready;
  logic sweep2;

  assign sweep2 = (state_q == FeedSweep2);
  assign go = (state_q == FeedWait) && basis_free_i && matrix_full_i && room_i;
  assign frame_end = busy_q && (elem_q == frame_q - 1'b1);
  assign last_row = (row_q == rows_q - 1'b1);

  // A recirculated row enters only when the last processor has written all of it.
  assign next_ready = (rows_written_q > row_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FeedIdle;
      busy_q        <= 1'b0;
      two_sweeps_q  <= 1'b0;
      ch_q          <= '0;
      rows_q        <= '0;
      row_q         <= '0;
      elem_q        <= '0;
      frame_q       <= '0;
      count_q       <= '0;
      split_q       <= '0;
      kb_q          <= '0;
      matrix_base_q <= '0;
      read_base_q   <= '0;
    end else if (clear_i) begin
      state_q <= FeedIdle;
      busy_q  <= 1'b0;
    end else begin
      unique case (state_q)
        FeedIdle: begin
          if (start_i) begin
            state_q      <= FeedWait;
            ch_q         <= RowW'(start_ch_i);
            two_sweeps_q <= (int'(start_ch_i) > int'(Procs));
          end
        end
        FeedWait: begin
          if (go) begin
            state_q       <= FeedSweep1;
            busy_q        <= 1'b1;
            rows_q        <= ch_q;
            row_q         <= '0;
            elem_q        <= '0;
            frame_q       <= sweep1_frame;
            count_q       <= sweep1_count;
            split_q       <= FrameW'(ch_q);
            kb_q          <= two_sweeps_q ? KbW'(Procs) : KbW'(ch_q);
            matrix_base_q <= '0;
          end
        end
        FeedSweep1: begin
          if (!frame_end) begin
            elem_q <= elem_q + 1'b1;
          end else if (!last_row) begin
            row_q         <= row_q + 1'b1;
            elem_q        <= '0;
            matrix_base_q <= matrix_base_q + MvdrAddrW'(Cfg.NumCh);
          end else if (two_sweeps_q) begin
            state_q     <= FeedSweep2;
            busy_q      <= (rows_written_q != '0);
            rows_q      <= sweep2_rows;
            row_q       <= '0;
            elem_q      <= '0;
            frame_q     <= sweep2_frame;
            count_q     <= sweep2_count;
            split_q     <= FrameW'(sweep2_rows);
            kb_q        <= KbW'(sweep2_rows);
            read_base_q <= '0;
          end else begin
            state_q <= FeedDrain;
            busy_q  <= 1'b0;
          end
        end
        FeedSweep2: begin
          if (!busy_q) begin
            busy_q <= (rows_written_q > row_q);
          end else if (!frame_end) begin
            elem_q <= elem_q + 1'b1;
          end else if (!last_row) begin
            busy_q      <= next_ready;
            row_q       <= row_q + 1'b1;
            elem_q      <= '0;
            read_base_q <= read_base_q + RecircAddrW'(RecircRowWords);
          end else begin
            state_q <= FeedDrain;
            busy_q  <= 1'b0;
          end
        end
        FeedDrain: begin
          state_q <= FeedIdle;
        end
        default: begin
          state_q <= FeedIdle;
        end
      endcase
    end
  end

  assign idle_o = (state_q == FeedIdle);
  assign pass_start_o = go;
  assign pass_ch_o = NumChW'(ch_q);
  assign moved_o = go || (busy_q && (elem_q == '0));

  // element requests
  logic request;
  logic in_matrix;
  logic [FrameW-1:0] aug_index;
  feed_source_e source;
  hd_qr_tag_t tag;
  logic recirc_rd_en;
  logic [RecircAddrW-1:0] recirc_rd_addr;

  assign request   = busy_q && (elem_q < count_q);
  assign in_matrix = (elem_q < split_q);
  assign aug_index = elem_q - split_q;

  always_comb begin
    tag         = '0;
    tag.first   = (row_q == '0);
    tag.last    = last_row;
    tag.row_end = (elem_q == count_q - 1'b1);
    tag.kb      = kb_q;
    tag.mvdr    = 1'b1;
    tag.recirc  = !sweep2 && two_sweeps_q;
    tag.upper   = sweep2;
    tag.col     = in_matrix ? ColW'(elem_q) : ColW'(Cfg.NumCh) + ColW'(aug_index);
    if (sweep2) begin
      source = SourceRecirc;
    end else if (in_matrix) begin
      source = SourceMatrix;
    end else if (aug_index == FrameW'(row_q)) begin
      source = SourceIdentity;
    end else begin
      source = SourceZero;
    end
  end

  assign matrix_rd_en_o = request && !sweep2 && in_matrix;
  assign matrix_rd_addr_o = matrix_base_q + MvdrAddrW'(elem_q);
  assign recirc_rd_en = request && sweep2;
  assign recirc_rd_addr = read_base_q + (in_matrix ? RecircAddrW'(elem_q)
      : RecircAddrW'(Cfg.NumCh - Procs) + RecircAddrW'(aug_index));

  // request pipeline, as long as the matrix read
  logic s1_valid_q;
  logic s2_valid_q;
  hd_qr_tag_t s1_tag_q;
  hd_qr_tag_t s2_tag_q;
  feed_source_e s1_source_q;
  feed_source_e s2_source_q;
  hd_cplx_qr_t recirc_rd_data;
  hd_cplx_qr_t recirc_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s1_tag_q    <= '0;
      s2_tag_q    <= '0;
      s1_source_q <= SourceZero;
      s2_source_q <= SourceZero;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= request;
      s2_valid_q  <= s1_valid_q;
      s1_tag_q    <= tag;
      s2_tag_q    <= s1_tag_q;
      s1_source_q <= source;
      s2_source_q <= s1_source_q;
    end
  end

  always_ff @(posedge clk_i) begin
    recirc_data_q <= recirc_rd_data;
  end

  always_comb begin
    elem_o       = '0;
    elem_o.valid = s2_valid_q;
    elem_o.tag   = s2_tag_q;
    unique case (s2_source_q)
      SourceIdentity: elem_o.value.re = IdentityValue;
      SourceMatrix: elem_o.value = matrix_rd_data_i;
      SourceRecirc: elem_o.value = recirc_data_q;
      default: ;
    endcase
  end

  // matrix released after its last read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else if (clear_i) begin
      release_q <= 1'b0;
    end else begin
      release_q <= matrix_rd_en_o && last_row && (elem_q == split_q - 1'b1);
    end
  end

  assign matrix_release_o = release_q;

  // recirculation buffer, written with the residual rows of the last processor
  logic [RowW-1:0] in_row_q;
  logic [RowW-1:0] in_row;
  logic [RecircAddrW-1:0] write_base_q;
  logic recirc_keep;
  logic recirc_we;
  logic [RecircAddrW-1:0] recirc_wr_addr;

  assign in_row = recirc_i.tag.first ? '0 : in_row_q;
  assign recirc_keep = (in_row >= RowW'(Procs));
  assign recirc_we = recirc_i.valid && recirc_i.tag.recirc && recirc_keep;
  assign recirc_wr_addr = write_base_q + RecircAddrW'(recirc_i.tag.col - ColW'(Procs));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_row_q       <= '0;
      write_base_q   <= '0;
      rows_written_q <= '0;
    end else if (clear_i) begin
      in_row_q       <= '0;
      write_base_q   <= '0;
      rows_written_q <= '0;
    end else if (go) begin
      in_row_q       <= '0;
      write_base_q   <= '0;
      rows_written_q <= '0;
    end else if (recirc_i.valid && recirc_i.tag.recirc && recirc_i.tag.row_end) begin
      in_row_q <= in_row + 1'b1;
      if (recirc_keep) begin
        write_base_q   <= write_base_q + RecircAddrW'(RecircRowWords);
        rows_written_q <= rows_written_q + 1'b1;
      end
    end
  end

  hd_ram_1r1w #(
      .Words(RecircWords),
      .Width($bits(hd_cplx_qr_t))
  ) u_recirc (
      .clk_i  (clk_i),
      .we_i   (recirc_we),
      .waddr_i(recirc_wr_addr),
      .wdata_i(recirc_i.value),
      .re_i   (recirc_rd_en),
      .raddr_i(recirc_rd_addr),
      .rdata_o(recirc_rd_data)
  );

`ifndef SYNTHESIS
  initial begin
    assert (MatrixReadLatency == 2)
    else $fatal(1, "the request pipeline covers a matrix read of two cycles");
    assert ((Cfg.NumCh > Procs) && (Cfg.NumCh <= 2 * Procs))
    else $fatal(1, "an MVDR pass takes at most two sweeps");
  end

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) start_i |-> idle_o);

  a_matrix_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    matrix_rd_en_o |-> matrix_full_i);

  // one release per pass, after every read of the matrix
  logic released_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else if (clear_i || go) begin
      released_q <= 1'b0;
    end else if (matrix_release_o) begin
      released_q <= 1'b1;
    end
  end

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    matrix_release_o |-> !released_q && !matrix_rd_en_o);

  a_release_before_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    state_q == FeedDrain |-> released_q || matrix_release_o);

  a_read_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    matrix_rd_en_o |-> !released_q);

  a_recirc_row_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    recirc_i.valid && recirc_i.tag.recirc |-> two_sweeps_q && (in_row < ch_q)
      && (rows_written_q < sweep2_rows));

  // exactly N - P rows recirculate, the last of them with the last row of sweep 1
  a_recirc_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    recirc_we && recirc_i.tag.last && recirc_i.tag.row_end
      |-> (in_row == ch_q - 1'b1) && (rows_written_q == sweep2_rows - 1'b1));

  a_recirc_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    recirc_we |-> (recirc_i.tag.col >= ColW'(Procs))
      && (recirc_i.tag.col - ColW'(Procs) < ColW'(RecircRowWords)));

  a_recirc_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    busy_q && sweep2 |-> rows_written_q > row_q);

  a_sweep2_needs_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) sweep2 |-> two_sweeps_q);
`endif

endmodule
