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

Datapath streams
----------------

hd_cond emits, for every snapshot l and every subarray s in order, the vector
``x[l][s + n]`` for n below N, zero above. The token carries the block exponent.

hd_cov emits the N rows of the basis B (N by Kb), entries past Kb zero.

hd_qr emits the Kb rows of Q^H, each of N entries (zero past N), with r_kk in
``qh_rdiag_o`` and ``qh_row_valid_o`` set when r_kk is at least the absolute
floor. Rows below the floor are zero. Q^H entries are scaled by 2^17, so a row
of unit norm has norm 2^17, and r_kk is in the scale of B. Rank and
``low_rank`` are valid on the last beat of a job.

Each row processor of hd_qr holds three CORDIC pipelines of 22 stages (phase,
real Givens and imaginary Givens) rather than two vectoring and three rotation
pipelines. The boundary element is vectored in the phase and real pipelines,
and every other element is rotated in the same pipelines by the stored
direction bits, with the imaginary pipeline following the real one step for
step, so every complex rotation is still three real CORDIC rotations. Each
input row occupies ``max(Kb + N, 24)`` cycles, which gives one basis every 384
cycles in the large build and every 192 in the small build. A vectoring applies
the identity rotation only when both of its input parts are zero, and the
floor acts on r_kk alone. A
processor stalls only when its shadow row is still full at a job's last row,
together with the processors upstream of it. The token carries the rank (columns whose
r_kk is at least the floor and at least the rank fraction of the largest r_jj)
and ``low_rank`` (rank below Kb).

hd_match emits one score per codeword 0 to ``cw_count - 1`` in order. Each
accumulator ``q_k^H a`` is rounded at bit 12 and saturated to 24 bits, then
``floor(re^2 / 2^12) + floor(im^2 / 2^12)`` is summed over the valid rows and
saturated to ``2^32 - 1``. A score is therefore close to the sum of
``|q_k^H a|^2 / 2^36``, and a source 40 dB below a full-scale one still scores
about 4 x 10^5.

hd_peak reports up to ``num_angles`` peaks ordered by score, highest first,
the lower index first on a tie. A job of rank zero reports none. The offset
magnitude is truncated to Q0.15, and the offset is positive when ``s[i+1]`` is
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
     - Each CORDIC pipeline carries 28 bits (20, 2 guard and 6 fraction bits)
       through 18 micro-rotations whose shifts truncate. The gain correction
       (79594 x 2^-17) rounds every output to nearest and saturates it to 20
       bits, so the residuals passed between processors and the rows of Q^H
       are 20-bit words.
   * - hd_match
     - Products and sums are exact. The accumulator rounds at bit 12, each
       square is truncated at bit 12, and the score saturates at 32 bits.
   * - hd_peak
     - The threshold product and the 15-bit quotient are truncated.

``dv/scripts/hd_fixed.py`` emulates these steps bit for bit, and any stage can
run in floating point instead. At seed 1 it reproduces every index miss of the
accuracy runs of both builds, with the design's peaks, and every offset miss.
The classifier checks this agreement and fails when a single miss differs.
Only seed 1 was run.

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

Every miss of the accuracy runs at seed 1 is assigned to one class by::

   bash dv/run.sh accuracy small
   python3 dv/scripts/hd_classify.py \
       --log build/verif/small/accuracy_verilator_1.log \
       --scenes build/verif/small/scenes_accuracy_2000.txt

and likewise for the large build. An index miss takes the first class that
applies, in the order of the table.

=========================================================  =====  =====
Class                                                      Small  Large
=========================================================  =====  =====
(a) Column kept on one side and dropped on the other       7      40
(f) Same columns kept, a dropped one ahead of a kept one   3      4
(c) Top-K or threshold decision flips                      0      0
(b) Peak moves by up to two codewords                      64     41
(e) Other                                                  0      1
Index misses                                               74     86
(d) Offset beyond 0.05 step at a matching index            192    142
=========================================================  =====  =====

In class (b) the model's score difference between its peak codeword and the
one the design reports is below the sum of the design's score errors at the
two. Of the class (a) misses, 3 (small) and 32 (large) occur in floating
point with the array's rule as well, so they come from the floor rule and not
from quantization, like class (f). The large scene 1929 (class e) loses a weak
fourth peak at codeword 26 whose shape depends on a column with r_kk of 71.
The design's scores there are 8% below the model's and form no local maximum.
The classifier also reruns every miss with one stage quantized alone. With
only the basis rounded, 24 of the 64 small and 14 of the 41 large class (b)
misses recur, and with only the QR quantized 25 and 17. The two errors add,
and hd_match and hd_peak alone cause none.

A floating-point QR of the model's basis gives an r_kk between 0x20 and 0x80
in 113 of the first 400 small scenes and 203 of the first 400 large ones. The
count holds, but few misses come from a decision at the floor itself. Most
come from the precision of the columns just above it. A column with r_kk near
0x40 carries six or seven significant bits through the 20-bit words, so its
direction is known to about 1%. The scores near a peak then move by up to
0.2% in one peak of twenty (the p95 error below), while one model peak in nine
has its two highest codewords within 0.1% of each other. The qualifying scenes that keep a column with r_kk below 0x100 (563 of 1,052
small, 617 of 803 large) hold 63 of the 74 small and 73 of the 86 large index
misses.

Stage error budget
~~~~~~~~~~~~~~~~~~

Each row quantizes one stage as listed and runs the rest in floating point
with the array's floor rule at RANK_FLOOR 0x40. The score error is the error
of the rise and fall of each model peak (its score minus that of a neighbour)
in parts per million of the peak score. A scale common to all scores moves no
peak, so it is not counted. Misses are counted against the model as the
accuracy test does, and against the masked model. The figures come from::

   python3 dv/scripts/hd_errbudget.py \
       --scenes build/verif/small/scenes_accuracy_2000.txt

and likewise for the large build, with the scene files of the accuracy runs.
The small build has 1,052 qualifying scenes (1,058 masked) and the large build
803 (813 masked). Misses are given as small / large.

===============================  ===========  ===========  =======  =========  =======  =========
Stage quantized alone            Error        Error        Index    Offset     Masked   Masked
                                 median       p95          misses   misses     index    offset
===============================  ===========  ===========  =======  =========  =======  =========
None                             0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
hd_cond normalization            0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
Basis, rounded (as built)        9.1 / 12.6   872 / 927    40 / 62  138 / 120  36 / 37  145 / 145
Basis, truncated                 15.7 / 19.1  1589 / 1291  67 / 82  188 / 130  65 / 56  194 / 147
QR, 18 steps, 6 bits (as built)  21.3 / 42.0  1175 / 1495  49 / 83  174 / 125  46 / 66  177 / 140
QR, 28 steps                     22.3 / 41.4  1431 / 1535  62 / 74  180 / 144  59 / 56  186 / 158
QR, 28 steps, 10 bits, nearest   20.9 / 39.8  1237 / 1567  59 / 82  176 / 141  57 / 59  181 / 156
QR, 24-bit words                 5.7 / 6.9    435 / 515    28 / 54  88 / 78    23 / 21  89 / 97
Score, rounded (as built)        0.20 / 0.14  0.55 / 0.40  6 / 39   1 / 21     0 / 0    0 / 0
Score, truncated                 0.21 / 0.14  0.58 / 0.40  6 / 39   1 / 21     0 / 0    0 / 0
Score, 8 more bits               0.01 / 0.01  0.03 / 0.03  6 / 39   1 / 21     0 / 0    0 / 0
Quotient, 15 bits (as built)     0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
Quotient, 18 bits, nearest       0 / 0        0 / 0        6 / 39   1 / 21     0 / 0    0 / 0
===============================  ===========  ===========  =======  =========  =======  =========

The QR row with 24-bit words takes the basis unrounded with its largest part
at bit 19. The rows with more micro-rotations or fraction bits keep the 20-bit
words.

Whole datapath
~~~~~~~~~~~~~~

The next table quantizes every stage, with the changes listed, at two floors.
Wider words move the basis's largest part up by the same number of bits and
widen the basis word, the residual words and Q^H alike, with RANK_FLOOR
scaled along. hd_match then takes the wider Q^H at the same score scale. At 0x400 more scenes qualify: 1,419 small (1,420 masked) and
1,741 large (1,761 masked). The same command gives these figures.

=======================================  =====  =======  =========  =======  =========
Datapath                                 Floor  Index    Offset     Masked   Masked
                                                misses   misses     index    offset
=======================================  =====  =======  =========  =======  =========
As built                                 0x40   74 / 86  192 / 142  72 / 71  196 / 168
QR 28 steps, 10 bits                     0x40   58 / 86  213 / 145  56 / 71  219 / 161
Words 2 bits wider                       0x40   31 / 61  93 / 89    26 / 31  97 / 107
Words 4 bits wider                       0x40   27 / 55  92 / 78    21 / 23  93 / 92
Words 2 bits wider, 28 steps, 10 bits    0x40   21 / 54  59 / 72    17 / 24  62 / 85
Words 4 bits wider, 28 steps, 10 bits    0x40   9 / 41   2 / 24     3 / 4    1 / 9
As built                                 0x400  26 / 71  10 / 20    3 / 5    6 / 5
QR 28 steps, 10 bits                     0x400  28 / 69  7 / 20     5 / 2    4 / 5
Words 2 bits wider                       0x400  25 / 69  5 / 17     1 / 1    2 / 2
Words 4 bits wider                       0x400  24 / 68  3 / 16     0 / 0    0 / 2
Words 2 bits wider, 28 steps, 10 bits    0x400  24 / 68  3 / 15     0 / 0    0 / 0
Words 4 bits wider, 28 steps, 10 bits    0x400  24 / 69  5 / 16     1 / 1    0 / 0
=======================================  =====  =======  =========  =======  =========

Rank floor
~~~~~~~~~~

Both sides use the same floor. The float column counts the floating-point
datapath with the array's rule against the model, which is the floor rule
alone. The same command gives these figures.

======  ===========  ========  ========  =========  =======  =========
Floor   Qualifying   Float     Design    Design     Masked   Masked
        scenes       index     index     offset     index    offset
======  ===========  ========  ========  =========  =======  =========
0x1000  1605 / 1954  47 / 100  48 / 101  27 / 87    1 / 1    0 / 0
0x400   1419 / 1741  24 / 68   26 / 71   10 / 20    3 / 5    6 / 5
0x100   1253 / 1345  31 / 83   43 / 96   55 / 110   13 / 23  52 / 138
0x40    1052 / 803   6 / 39    74 / 86   192 / 142  72 / 71  196 / 168
0x20    1028 / 704   1 / 3     70 / 47   202 / 126  69 / 45  202 / 126
0x10    1025 / 698   0 / 0     69 / 43   198 / 127  69 / 43  198 / 127
0x8     1025 / 698   0 / 0     69 / 43   198 / 127  69 / 43  198 / 127
0x4     1025 / 698   0 / 0     69 / 43   198 / 127  69 / 43  198 / 127
======  ===========  ========  ========  =========  =======  =========

A lower floor removes the floor-rule misses but keeps more columns of low
precision, so the design still misses 6.7% of the small and 6.2% of the large
scenes. A higher floor drops those columns on both sides.

Widths to change
~~~~~~~~~~~~~~~~

The score width and inner-product rounding of hd_match and the quotient of
hd_peak cost no miss, and hd_cond is exact on these scenes. Accuracy is set by
the basis word and the QR words. More micro-rotations or fraction bits inside
the CORDIC do not help while the words stay at 20 bits, because every residual
passed between processors is rounded at the same LSB as the basis.

The model must first apply the floor as the interface specification states,
which removes 6 small and 39 large misses at 0x40. After that, two changes
each reach the index target:

* At RANK_FLOOR 0x40, the basis and QR words are widened by four bits and the
  CORDIC runs 28 micro-rotations with 10 fraction bits. This is expected to
  miss 3 small (0.3%) and 4 large (0.5%) scenes, and 1 and 9 offsets.
* RANK_FLOOR is raised to 0x400, and the words are widened by two bits with
  the same CORDIC. This is expected to miss no index and no offset in either
  build. At 0x400 the design as built already misses only 3 small (0.2%) and
  5 large (0.3%) scenes, and 6 and 5 offsets.

A higher floor changes the estimator, because it drops basis columns that a
wider datapath could keep. Its effect on the angle error against the true
sources was not evaluated.
