Microarchitecture
=================

This document gives the contracts between the units of ``hd_doa``. Types and
constants are those of ``hd_pkg`` and register addresses those of
``hd_reg_pkg``. What is visible at the block's ports is specified in the
interface specification (``interface.rst``), which rules where the two differ.

Common rules
------------

Every unit runs on ``clk_i`` with the synchronized active-low reset ``rst_ni``.
``clear_i`` is the engine clear, a one-cycle synchronous pulse from hd_jobs at
the end of an engine reset. It returns all pipeline, stream and ring-position
state to its reset value. Configuration registers, calibration coefficients,
codebook contents and VALID bank states survive it.

Streams between units use a valid/ready handshake. Valid never drops and the
payload never changes until ready is seen. A job travels as an ``hd_job_t``
token on every beat of its stream, with ``first`` on its first beat and
``last`` on its last. No stage reorders jobs. The token on the last beat of a
job is the one that counts downstream.

A job whose ``fault`` field is not ``FaultNone`` when it reaches a stage is
passed on as one beat with ``first`` and ``last`` both set. The stage reads no
RAM and issues no AXI traffic for it, and must pass it within a few cycles. A
stage that finds a fault sets ``fault`` and then does the same.

Admission (hd_jobs)
-------------------

At admission hd_jobs fills the token from the validated descriptor and the
shadow registers (rank fraction and floor). A job that is admitted without a
fault also:

* claims a free staging slot (``slot_claim_o`` with its index) and issues the
  snapshot read with ``tag.stream`` the ring's snapshot stream and ``tag.land``
  the slot,
* raises its bank's in-use count (``bank_use_o``) and sets ``bank_held``,
* raises the in-use count of its calibration set and sets ``cal_held``.

Every admitted job, poisoned or not, takes one admission credit. hd_match
returns it with ``credit_return_o`` when the job enters its match pass, or when
a poisoned job passes hd_match.

A job poisoned at admission (descriptor fault, configuration reject, bank not
VALID, alive poisoning) never fetches its snapshot object. hd_jobs counts such
jobs per ring and sends the count with the ring's next snapshot read as
``tag.skip_add``, then clears it. The counter check adds it to the stream's skip
count just before that object's check, so a commit of an earlier object cannot
erase it.

Read path (hd_jobs, hd_axi, hd_e2e)
-----------------------------------

A read command names a bus-aligned address, a beat count
(``ceil((16 + exp_len) / bus bytes)``) and a tag. hd_axi splits it into INCR
bursts of full-width beats at 4 KB boundaries and at ``AxiMaxBurstBeats``, with
the AXI ID equal to ``tag.stream``. It keeps at most ``AxiMaxOutstanding``
bursts in flight and holds ``r_ready`` high. Every R beat of a command goes to
hd_e2e in arrival order with the command's tag, ``first`` on the command's first
beat, ``last`` on its last beat and ``err`` when the beat's response is not
OKAY. Beats after an error are still delivered. An R beat whose ID has no
outstanding burst is dropped and pulses ``fault_o.stray``. ``fault_o.rd_err``
pulses on every error beat.

hd_e2e accepts a beat in every cycle. It selects the stream's CRC state by
``tag.stream``, checks data ID, length (against ``tag.exp_len``) and counter on
the header beat and the CRC after the last beat, and emits exactly one verdict
per object, a few cycles after its last beat. The verdict kind is the first
failing check in the order AXI error, CRC, data ID, length, counter. Each check
also pulses its ``fault_o`` bit, with the stream, within a few cycles of the
beat that shows it.

The payload is realigned to start at bit 0 of word 0. Descriptor and codebook
payloads leave through the landing port (``land_o`` with the payload word index
in ``addr``), snapshot and self-test payloads are written into staging slot
``tag.land``. Landing writes of an object always precede its verdict. Bytes
past the payload length in the last word are zero.

Counter rule. Let d = (received - reference) mod 2^16 and lim = window +
skip. The counter passes when d is in [1, lim]. An object commits only when
every check passes, which sets the reference to its counter and clears the skip
count. A failed object adds one to the skip count. When an object fails only
its counter check and d is in [lim + 1, 2^15), the reference still moves to its
counter and the skip count clears, so a forward jump cannot lock the stream.
The first object after reset, engine clear or a resync passes the counter
check with any value. A skip count that reaches the skip limit pulses
``fault_o.resync`` and holds at the limit. A stream with ``cnt_en`` clear skips
the counter check.

Staging slots (hd_e2e, hd_cond)
-------------------------------

A slot is free, claimed, or done. ``slot_free_o`` shows free slots, a claim
makes the slot claimed, the snapshot verdict makes it done with
``slot_kind_o``, and ``slot_release_i`` frees it. hd_cond reads only a done slot
whose kind is ``E2eOk``, with one cycle of read latency. It releases the slot
when it has read it, or at once when the kind is a fault, and then sets the
token's fault to ``{4'h2, kind}``.

Record path (hd_peak, hd_jobs, hd_e2e, hd_axi)
----------------------------------------------

hd_peak hands one result per job through a FIFO of at least two results.
hd_jobs builds the header fields (ring's record data ID, the ring's record
counter, length 48, flags with the ring number in bits 1:0) and the payload,
and passes them with the completion slot address and a tag. hd_e2e computes the
CRC and hands the 64-byte record to hd_axi as one 512-bit word, byte 0 in bits
7:0. hd_axi writes it with AXI ID equal to the ring, keeps it until its B
response is OKAY, and retries it up to ``retry_limit_i`` times on SLVERR or
DECERR. Records of one ring are issued in order, but a retry may follow later
records of that ring. Each record ends in one ``wr_done_o``: ``ok`` set on
OKAY, clear when its retries ran out. hd_jobs advances the completion index in
order over OKAY records only, and stops the ring when a record fails.

Codebook (hd_jobs, hd_cb, hd_match)
-----------------------------------

A load command from the host reaches hd_cb as ``load_req_valid_i``. hd_cb
makes the bank INVALID at once, waits until the bank's in-use count is zero,
then sets it LOADING and raises ``load_req_ready_o`` for one cycle, after which
hd_jobs issues the codebook read with ``tag.land`` the bank. The load's verdict
makes the bank VALID when it is ``E2eOk`` and INVALID otherwise. Codeword c,
element n is payload byte ``4 * (c * NumCh + n)``. Bank word ``c * WordsPerCw +
w`` holds elements ``w * MatchElems`` to ``w * MatchElems + MatchElems - 1``.
hd_match lowers the in-use count with ``use_dec_o`` when a job that has
``bank_held`` leaves it.

A bank word holds its samples in the low bits (sample e in bits ``32e`` to
``32e + 31``) and their check bits above all the data (bits ``W + 7e`` to
``W + 7e + 6``, with W the data width of 256 or 128 bits). A read passes the
RAM and two decoder stages, so ``CbReadLatency`` is 3, and ``rd_uncorr_o`` is
aligned with the data. The ECC fault pulse with its bank and word address,
and the bank turning INVALID, follow one cycle later. A large bank is two rows
of ``fakeram7_256x256`` and ``fakeram_256x64`` macros, a small bank one
``fakeram_256x128`` and one ``fakeram7_256x32`` (``syn/macros.rst``).

Datapath streams
----------------

hd_cond emits, for every snapshot l and every subarray s in order, the vector
``x[l][s + n]`` for n below N, zero above. The token carries the block exponent.

hd_cov emits the N rows of the basis B (N by Kb) in ``QrW``-bit words, entries
past Kb zero. B is scaled so that its largest real or imaginary part lies at
bit 19, four bits below the top of the 24-bit word.

hd_qr emits the Kb rows of Q^H, each of N entries (zero past N), with r_kk in
``qh_rdiag_o`` and ``qh_row_valid_o`` set when r_kk is at least the absolute
floor. Rows below the floor are zero. Q^H entries are 20-bit words (``QhW``),
and a row of unit norm has norm 2^17. r_kk is a 24-bit word (``QrW``) in the
scale of B. Rank and ``low_rank`` are valid on the last beat of a job.

Each row processor of hd_qr holds three CORDIC pipelines (phase, real Givens
and imaginary Givens) rather than two vectoring and three rotation
pipelines. The boundary element is vectored in the phase and real pipelines,
and every other element is rotated in the same pipelines by the stored
direction bits, with the imaginary pipeline following the real one step for
step, so every complex rotation is still three real CORDIC rotations. A
vectoring applies the identity rotation only when both of its input parts are
zero, and the floor acts on r_kk alone. The pipelines have no enable. The
finished rows of a job go into one of two shadow banks, and a job's last basis
row enters only when a bank is free for it, so no processor ever waits for
hd_match. The token carries the rank (columns whose r_kk is at least the floor
and at least the rank fraction of the largest r_jj) and ``low_rank`` (rank
below Kb).

The basis rows, the residuals passed between processors, the stored rows and
the CORDIC data path of hd_qr are 24-bit words, and identity columns enter at
a quarter of full scale (2^21). A pipeline runs 22 micro-rotations
(``CordicIters``), one per cycle, and two cycles of gain correction. Its
outputs saturate after the last register, and every reader registers them. A
micro-rotation forms both the sum and the difference of each pair and selects
one with the direction bit afterwards, so the select never precedes an adder.
Each adder also forms its upper quarter for both carries. Every entry of Q^H
is rounded to nearest and saturated to 20 bits as it enters its shadow row.

The written-back entry is forwarded to the next row, so each input row
occupies ``max(Kb + N, 25)`` cycles (``CordicIters`` + 3). The results below
come from ``make test`` (tests ``unit-qr-large`` and ``unit-qr-small``), with
bases back to back at the largest size and hd_match always ready. The latency
runs from the first basis row taken to the last row of Q^H taken.

=====  ===================  =============
Build  Initiation interval  Array latency
=====  ===================  =============
Large  400 cycles           812 cycles
Small  200 cycles           396 cycles
=====  ===================  =============

hd_match takes the rows of Q^H in ``QhW``-bit parts, in which a unit row has
norm 2^(QhW - 3). It emits one score per codeword 0 to ``cw_count - 1`` in
order. The square of each accumulator ``q_k^H a`` is formed as the numeric
precision section below gives, summed over the valid rows and saturated to
``2^32 - 1``. A score is therefore close to the sum of
``|q_k^H a|^2 / 2^(2 QhW - 4)`` (2^36 at ``QhW`` = 20), which keeps the score
of a unit row at the interface specification's ``|u^H a|^2 / 4`` for any
``QhW``, and a source 40 dB below a full-scale one still scores about
4 x 10^5.

hd_peak reports up to ``num_angles`` peaks ordered by score, highest first,
the lower index first on a tie. A job of rank zero reports none. The offset
magnitude is rounded to Q0.15 from a 16-bit quotient, and the offset is positive when ``s[i+1]`` is
larger than ``s[i-1]``.

Safety interfaces
-----------------

Fault outputs are one-cycle pulses. ``stage_mon_o.busy`` is high while the
stage holds a job, ``stage_mon_o.moved`` pulses when a beat enters or leaves it.
hd_safety holds every stage watchdog cleared while the engine is in the safe
state, and the own alive counter keeps counting there.

Numeric precision
-----------------

The estimator rounds at the points below. Every other operation is exact.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Quantization
   * - hd_cond
     - Scaling by ``2^-e`` rounds to nearest and saturates to plus or minus
       32767. With unity calibration it is exact for the accuracy scenes,
       whose exponent is never positive.
   * - hd_cov
     - The 40-bit covariance is exact. The basis is shifted so that its
       largest part lies at bit 15 of the 20-bit word, and a right shift
       rounds to nearest.
   * - hd_qr
     - Each CORDIC pipeline carries 32 bits (20, 2 guard and 10 fraction
       bits) through 20 micro-rotations whose shifts truncate. The gain
       correction multiplies by 10188014 x 2^-24 in three 8-bit slices, each
       product truncated 6 bits below the output LSB, and rounds to nearest.
       The phase rotation hands its result to the Givens rotations with 4
       more fraction bits, so an element is rounded to the 20-bit word once
       per processor. The residuals passed between processors and the rows of
       Q^H are 20-bit words.
   * - hd_match
     - Products and sums are exact. The square of each accumulator is formed
       from its part above bit 12 and the cross term with the part below,
       each rounded to a quarter LSB, and the sum over the rows is rounded to
       the LSB and saturates at 32 bits. Only the square of the low part is
       left out.
   * - hd_peak
     - The threshold product is truncated. The 16-bit quotient is rounded to
       the 15-bit offset.

``dv/scripts/hd_fixed.py`` emulates these steps bit for bit, and any stage can
run in floating point instead. At seed 1 it reproduces every index miss of the
accuracy runs of both builds, with the design's peaks, and every offset miss.
The classifier checks this agreement and fails when a single miss differs.

Floor rule
~~~~~~~~~~

The floating-point model (``dv/scripts/hd_model.py``) and the array apply
RANK_FLOOR differently. The array rotates every column and zeroes the Q^H row
of a column whose r_kk is below the floor, as the orthonormalization rule of
the interface specification states. The model leaves such a column out of the
QR, so later columns are orthogonalized against the kept columns only. When a
dropped column precedes a kept one, the two sides keep different subspaces and
compute different later r_kk, without any quantization. Columns headed
"masked" below count misses against a floating-point model that follows the
specified rule.

Classification of misses
~~~~~~~~~~~~~~~~~~~~~~~~

The accuracy runs at seed 1 (``make test``, tests ``accuracy-small`` and
``accuracy-large``), with RANK_FLOOR at its reset value 0x20 and the model
zeroing the row of a column below the floor as the specification orders,
give the figures below.

=====  ==========================  ===========================
Build  Peak indices match          Offsets within 0.05 step
=====  ==========================  ===========================
Small  972 of 1,028 (94.6%)        2,818 of 3,026 (93.1%)
Large  662 of 704 (94.0%)          2,656 of 2,769 (95.9%)
=====  ==========================  ===========================

Every miss of these runs is assigned to one class by::

   python3 dv/scripts/hd_classify.py \
       --log build/verif/small/accuracy_verilator_1.log \
       --scenes build/verif/small/scenes_accuracy_2000.txt

and likewise for the large build. An index miss takes the first class that
applies, in the order of the table. The last two columns count the misses
that recur with only the basis or only the QR quantized.

=========================================================  =====  =====  =============  =============
Class                                                      Small  Large  Basis alone    QR alone
=========================================================  =====  =====  =============  =============
(a) Column kept on one side and dropped on the other       0      3      0 / 1          0 / 1
(f) Same columns kept, a dropped one ahead of a kept one   0      0
(c) Top-K or threshold decision flips                      0      0
(b) Peak moves by up to two codewords                      55     39     23 / 16        13 / 16
(e) Other (small scene 868)                                1      0      1 / 0          1 / 0
Index misses                                               56     42
(d) Offset beyond 0.05 step at a matching index            208    113    112 / 59       101 / 66
=========================================================  =====  =====  =============  =============

hd_cond, hd_match and hd_peak alone cause no miss. The qualifying scenes that
keep a column with r_kk below four times the floor (414 of 1,028 small, 506
of 704 large) hold 41 of the 56 small and 38 of the 42 large index misses.

Before the model followed the specified rule, with RANK_FLOOR at 0x40, the
same runs missed 57 of 1,052 small and 74 of 803 large scenes. In the large
build 37 of those 74 came from the model's floor rule alone, which left a
column below the floor out of the QR instead of zeroing its row.

A floating-point QR of the model's basis gives an r_kk between 0x20 and 0x80
in 113 of the first 400 small scenes and 203 of the first 400 large ones. The
count holds, but in the small build few misses come from a decision at the
floor itself. Most come from the precision of the columns just above it. A
column with r_kk near 0x40 carries six or seven significant bits through the
20-bit words, so its direction is known to about 1%. The scores near a peak
then move by more than 0.1% against one neighbour in twenty (the p95 error
below), while one model peak in nine has its two highest codewords within
0.1% of each other.

Stage error budget
~~~~~~~~~~~~~~~~~~

The budget was measured before RANK_FLOOR moved to 0x20 and before the model
took the specified floor rule, on the scene files of those runs, so "the
model" below is the old one and "masked" the one now in use. Each row
quantizes one stage as listed and runs the rest in floating point with the
array's floor rule at RANK_FLOOR 0x40. The score error is the error
of the rise and fall of each model peak (its score minus that of a neighbour)
in parts per million of the peak score. A scale common to all scores moves no
peak, so it is not counted. Misses are counted against the model as the
accuracy test does, and against the masked model. The figures come from::

   python3 dv/scripts/hd_errbudget.py \
       --scenes build/verif/small/scenes_accuracy_2000.txt

and likewise for the large build, with the scene files of the accuracy runs.
The small build has 1,052 qualifying scenes (1,058 masked) and the large build
803 (813 masked). Misses are given as small / large.

============================  ===========  ===========  =======  =========  =======  =========
Stage quantized alone         Error        Error        Index    Offset     Masked   Masked
                              median       p95          misses   misses     index    offset
============================  ===========  ===========  =======  =========  =======  =========
None                          0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
hd_cond normalization         0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
Basis, rounded (as built)     9.1 / 12.6   872 / 927    40 / 62  138 / 120  36 / 37  145 / 145
Basis, truncated              15.7 / 19.1  1590 / 1290  67 / 82  188 / 130  65 / 56  194 / 147
QR as built                   17 / 33.3    863 / 1260   35 / 68  141 / 134  31 / 42  146 / 157
QR before (18 steps, 6 bits)  21.3 / 42    1170 / 1490  49 / 83  174 / 125  46 / 66  177 / 140
QR, 28 steps                  16.8 / 30.7  896 / 1140   44 / 65  147 / 126  40 / 36  154 / 145
QR, 24-bit words              1.8 / 2.6    132 / 108    11 / 44  10 / 26    5 / 8    9 / 21
QR, 24-bit words, 28 steps    0.98 / 1.8   53.2 / 69.2  7 / 39   1 / 21     1 / 1    0 / 2
Score as built                2e-4 / 1e-4  6e-4 / 3e-4  6 / 39   1 / 21     0 / 0    0 / 0
Score, 8 more bits            7e-7 / 4e-7  2e-6 / 1e-6  6 / 39   1 / 21     0 / 0    0 / 0
Quotient as built             0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
Quotient, 15 bits, truncated  0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
============================  ===========  ===========  =======  =========  =======  =========

The row "QR before" is the array before its change to one rounding per
processor (18 micro-rotations, 6 fraction bits, each pipeline output rounded
to the word). "QR as built" runs 20 micro-rotations. The rows with 24-bit words take the basis unrounded with its
largest part at bit 19. The other QR rows keep the 20-bit words.

Whole datapath
~~~~~~~~~~~~~~

The next table quantizes every stage, with the changes listed, at two floors.
Wider words move the basis's largest part up by the same number of bits and
widen the basis word, the residual words and Q^H alike, with RANK_FLOOR
scaled along. hd_match then takes the wider Q^H at the same score scale. At
0x400 more scenes qualify: 1,419 small (1,420 masked) and 1,741 large (1,761
masked). The same command gives these figures.

============================  =====  =======  =========  =======  =========
Datapath                      Floor  Index    Offset     Masked   Masked
                                     misses   misses     index    offset
============================  =====  =======  =========  =======  =========
As built                      0x40   57 / 74  189 / 138  54 / 54  194 / 157
QR 28 steps                   0x40   49 / 65  182 / 164  46 / 46  186 / 183
Words 2 bits wider            0x40   20 / 54  51 / 67    15 / 24  54 / 73
Words 4 bits wider            0x40   13 / 45  10 / 32    7 / 8    10 / 24
Words 2 bits wider, 28 steps  0x40   16 / 49  45 / 66    12 / 19  48 / 70
Words 4 bits wider, 28 steps  0x40   8 / 43   2 / 21     2 / 5    1 / 7
As built                      0x400  25 / 70  6 / 18     2 / 2    2 / 3
QR 28 steps                   0x400  25 / 68  7 / 19     2 / 2    3 / 3
Words 2 bits wider            0x400  24 / 68  4 / 16     1 / 0    0 / 2
Words 4 bits wider            0x400  25 / 68  4 / 16     1 / 0    1 / 0
Words 2 bits wider, 28 steps  0x400  24 / 68  3 / 17     0 / 0    0 / 0
Words 4 bits wider, 28 steps  0x400  24 / 68  3 / 16     0 / 0    0 / 0
============================  =====  =======  =========  =======  =========

Rank floor
~~~~~~~~~~

Both sides use the same floor. The float column counts the floating-point
datapath with the array's rule against the model, which is the floor rule
alone. The same command gives these figures.

======  ===========  ========  ========  =========  =======  =========
Floor   Qualifying   Float     Design    Design     Masked   Masked
        scenes       index     index     offset     index    offset
======  ===========  ========  ========  =========  =======  =========
0x1000  1605 / 1954  47 / 100  47 / 102  27 / 87    0 / 2    0 / 0
0x400   1419 / 1741  24 / 68   25 / 70   6 / 18     2 / 2    2 / 3
0x100   1253 / 1345  31 / 83   37 / 96   39 / 89    6 / 21   36 / 101
0x40    1052 / 803   6 / 39    57 / 74   189 / 138  54 / 54  194 / 157
0x20    1028 / 704   1 / 3     57 / 44   208 / 113  56 / 42  208 / 113
0x10    1025 / 698   0 / 0     55 / 40   208 / 113  55 / 40  208 / 113
0x8     1025 / 698   0 / 0     55 / 40   208 / 113  55 / 40  208 / 113
0x4     1025 / 698   0 / 0     55 / 40   208 / 113  55 / 40  208 / 113
======  ===========  ========  ========  =========  =======  =========

A lower floor removes the floor-rule misses but keeps more columns of low
precision, so the design still misses 5.4% of the small and 5.7% of the large
scenes. A higher floor drops those columns on both sides.

Widths to change
~~~~~~~~~~~~~~~~

The score of hd_match and the quotient of hd_peak cost no miss, and hd_cond is
exact on these scenes. Accuracy is set by the basis word and the QR words.
More micro-rotations gain little while the words stay at 20 bits (28 of them
turn 57 and 74 index misses into 49 and 65), because every residual passed
between processors is rounded at the same LSB as the basis, and a column just
above the floor keeps only a few significant bits. Once the words are wider,
the angle resolution of 20 micro-rotations becomes the limit.

The model must first apply the floor as the interface specification states,
which removes 6 small and 39 large misses at 0x40. Against a model that does,
the following changes are expected to reach the index target:

* At RANK_FLOOR 0x40, the basis word and the QR words are widened by four bits
  (the basis's largest part at bit 19 of a 24-bit word) and the CORDIC runs
  28 micro-rotations, which fit in the frame. This leaves 2 of 1,058 small
  (0.2%) and 5 of 813 large (0.6%) index misses, and 1 and 7 offset misses.
  With 20 micro-rotations it leaves 7 (0.7%) and 8 (1.0%), and 10 and 24
  offsets. The offset target is not met at this floor.
* RANK_FLOOR is raised to 0x400, and the words are widened by two bits with
  28 micro-rotations. This leaves no index and no offset miss in either
  build. The design as built misses 2 small (0.1%) and 2 large (0.1%) index
  and 2 and 3 offsets at this floor.

A higher floor changes the estimator, because it drops basis columns that a
wider datapath could keep. Its effect on the angle error against the true
sources was not evaluated. Only seed 1 was run.
