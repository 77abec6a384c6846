package hd_qr_pkg;

  import hd_pkg::*;

  // cordic word
  localparam int unsigned CordicIters = 24;
  localparam int unsigned CordicGuard = 2;
  localparam int unsigned CordicFrac = 5;
  localparam int unsigned CordicW = QrW + CordicGuard + CordicFrac;

  // The Givens pipelines drop the half-turn stage, because their vectoring input x is a stored
  // magnitude and never negative.
  localparam int unsigned GivensLatency = CordicIters + 2;

  // The phase rotation hands its result to the Givens rotation with extra fraction bits, so an
  // element is rounded to the word once per processor.
  localparam int unsigned PhaseFrac = 4;

  // 1 / 1.6467602581 in units of 2^-24, applied as three 8-bit slices, the same for every
  // iteration count from 12 up
  localparam int unsigned GainFrac = 24;
  localparam int unsigned GainSliceW = 8;
  localparam logic [GainFrac-1:0] GainInv = 24'd10188014;

  // bits kept below the output LSB until the final rounding
  localparam int unsigned GainKeep = 6;

  // A stored entry is read one cycle ahead of its pipeline and taken from the pipeline output
  // when it is written back in that cycle, so the same entry of the next row may enter no earlier
  // than this.
  localparam int unsigned FrameMin = GivensLatency + 1;

  // identity columns enter at a quarter of full scale
  localparam logic signed [QrW-1:0] IdentityValue = QrW'(1 << (QrW - 3));

  // Q^H rows leave rounded to the output word
  localparam int unsigned QhDrop = QrW - QhW;
  localparam int unsigned QhHalf = (QhDrop == 0) ? 0 : 1 << (QhDrop - 1);

  localparam int unsigned ColW = 6;
  localparam int unsigned KbW = 4;
  localparam int unsigned FrameW = 6;
  localparam int unsigned NumBanks = 2;

  // The MVDR matrix of hd_cov is read with this latency. Recirculated rows are aligned to it.
  localparam int unsigned MatrixReadLatency = MvdrReadLatency;

  // Matrix columns are numbered from 0 and the augmented columns of Q^H from Cfg.NumCh, in
  // every pass. mvdr sends a pass's finished rows to the factor port, recirc makes the last
  // processor pass its residual rows on, and upper marks the second sweep.
  typedef struct packed {
    logic [ColW-1:0] col;
    logic first;
    logic last;
    logic row_end;
    logic bank;
    logic [KbW-1:0] kb;
    logic mvdr;
    logic recirc;
    logic upper;
  } hd_qr_tag_t;

  typedef struct packed {
    logic valid;
    hd_qr_tag_t tag;
    hd_cplx_qr_t value;
  } hd_qr_elem_t;

  // finished row of one processor, written into its shadow row
  typedef struct packed {
    logic start;
    logic write;
    logic done;
    logic bank;
    logic row_ok;
    logic [ColW-1:0] index;
    logic [QrW-1:0] rdiag;
    hd_cplx_qr_t value;
  } hd_qr_shadow_wr_t;

  // finished entry of an MVDR pass, one processor at a time
  typedef struct packed {
    logic write;
    logic last;
    logic upper;
    logic [ColW-1:0] col;
    hd_cplx_qr_t value;
  } hd_qr_factor_wr_t;

  // factor entry as it waits for the factor port
  typedef struct packed {
    logic last;
    logic qh;
    logic [ChIdxW-1:0] row;
    logic [ChIdxW-1:0] col;
    hd_cplx_qr_t value;
  } hd_qr_fac_entry_t;

  // one factor per weights token, empty when the token arrived with its fault set
  typedef struct packed {
    logic [WeightSeqW-1:0] seq;
    logic empty;
  } hd_qr_fac_token_t;

endpackage
