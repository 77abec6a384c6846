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
the end of an engine reset. hd_jobs raises it once hd_axi has no transaction
open, the checker of hd_e2e holds no beat, landing word, verdict or fault
report, and hd_cb has no codebook read in its decoders or waiting for its ECC
report, so that every fault of the drained beats and reads is raised first. It returns
all pipeline, stream and ring-position state to its reset value. Configuration registers, calibration coefficients,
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

Each ring has two descriptor buffers, and a buffer is empty, fetching, stale or
ready. A prefetch grant makes it fetching and the verdict of its read makes it
ready. A DESC_CONS write makes a ready buffer empty and a fetching one stale,
and a stale buffer becomes empty when the verdict of its read arrives, which
hd_jobs then ignores. ``desc_drop_o`` shows the stale buffers of every ring,
and hd_e2e marks each descriptor beat whose ring and ``tag.land`` name a stale
buffer when the beat enters the checker. A marked beat still lands and its
object still gets a verdict, but it raises no fault and writes nothing into the
stream table. The beats of a read that came in before the write were checked
as usual, so a header checked by then keeps its faults. A read counts as
outstanding for RING_SIZE and DESC_BASE from its grant until its verdict has
passed the descriptor check of hd_jobs, whether its buffer is fetching or
stale.

Counter rule. Let d = (received - reference) mod 2^16 and lim = window +
skip. The counter passes when d is in [1, lim]. An object commits only when
every check passes, which sets the reference to its counter and clears the skip
count. A failed object adds one to the skip count. When an object fails only
its counter check and d is in [lim + 1, 2^15), the reference still moves to its
counter and the skip count clears, so a forward jump cannot lock the stream.
The first object after reset, engine clear or a resync passes the counter
check with any value. The skip count can reach the skip limit in two places,
on a header beat that adds ``tag.skip_add`` and at the failed end of an object.
``fault_o.resync`` pulses once, in the check of the beat that brings the count
to the limit, and the count then holds at the limit. A one-beat object whose
header brings the count to the limit pulses it even when the object commits. A
stream with ``cnt_en`` clear skips the counter check.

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

hd_peak hands one result per job through a FIFO of at least two results to
hd_mvdr, which passes it on to hd_jobs with the job's weights (see the MVDR
path). hd_jobs builds the header fields (ring's record data ID, the ring's record
counter, length 48, flags with the ring number in bits 1:0) and the payload,
and passes them with the completion slot address and a tag. hd_e2e computes the
CRC and hands the 64-byte record to hd_axi as one 512-bit word, byte 0 in bits
7:0, followed for a long record by its other beats. hd_axi writes it with AXI ID equal to the ring, keeps it until its B
response is OKAY, and retries it up to ``retry_limit_i`` times on SLVERR or
DECERR. Records of one ring are issued in order, but a retry may follow later
records of that ring. Each record ends in one ``wr_done_o``, with ``ok`` set
on OKAY and clear when its retries ran out. hd_jobs advances the completion
index in order over OKAY records only, and stops the ring when a record fails.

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
``bank_held`` and no weights leaves it. hd_mvdr lowers it for a weights job
(see the MVDR path).

A bank word holds its samples in the low bits (sample e in bits ``32e`` to
``32e + 31``) and their check bits above all the data (bits ``W + 7e`` to
``W + 7e + 6``, with W the data width of 256 or 128 bits). A read passes the
RAM and two decoder stages, so ``CbReadLatency`` is 3, and ``rd_uncorr_o`` is
aligned with the data. The ECC fault pulse with its bank and word address,
and the bank turning INVALID, follow one cycle later. A large bank is two rows
of ``fakeram7_256x256`` and ``fakeram_256x64`` macros, a small bank one
``fakeram_256x128`` and one ``fakeram7_256x32`` (``syn/macros.rst``).

hd_match goes on reading codewords during an engine-reset drain. hd_cb
drives ``idle_o`` high while no read is requested in the current cycle, none
is in the RAM or decoder stages and no ECC pulse is pending, and hd_jobs
raises the clear only in the cycle after one in which ``idle_o``,
``axi_idle_i`` and ``e2e_idle_i`` are all high. Every read taken before the
clear is therefore counted, and an uncorrectable word has made its bank
INVALID before the clear. The request input counts towards ``idle_o``
combinationally, because a read taken in the deciding cycle would otherwise
still be in the decoders at the clear. A read requested in the clear cycle
itself belongs to a job that the clear drops, and it is not taken.

hd_match reads no codeword for a job whose ``fault`` is set when its last
Q^H row fills a buffer half, or whose ``cw_count`` is zero. Every other job
reads each of its ``cw_count`` codewords once, in order, whatever its reads
return. An uncorrectable word sets ``FaultEccUncorr`` on the job's token
(unless it already carries a fault) but does not shorten the pass, so every
word the job names is read and counted. Assertions in hd_match check both
rules against the job's fault, codeword count and N as they were at the fill.

Datapath streams
----------------

hd_cond emits, for every snapshot l and every subarray s in order, the vector
``x[l][s + n]`` for n below N, zero above. The token carries the block exponent.

hd_cov emits the N rows of the basis B (N by Kb) in ``QrW``-bit words, entries
past Kb zero. B is scaled so that its largest real or imaginary part lies at
bit 22, four bits below the top of the 27-bit word.

hd_qr emits the Kb rows of Q^H, each of N entries (zero past N), with r_kk in
``qh_rdiag_o`` and ``qh_row_valid_o`` set when r_kk is at least the absolute
floor. Rows below the floor are zero. Q^H entries are 20-bit words (``QhW``),
and a row of unit norm has norm 2^17. r_kk is a 27-bit word (``QrW``) in the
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
the CORDIC data path of hd_qr are 27-bit words, and identity columns enter at
a quarter of full scale (2^24). A pipeline runs 24 micro-rotations
(``CordicIters``), one per cycle, and two cycles of gain correction. Its
outputs saturate after the last register, and every reader registers them. A
micro-rotation forms both the sum and the difference of each pair and selects
one with the direction bit afterwards, so the select never precedes an adder.
Each adder also forms its upper quarter for both carries. Every entry of Q^H
is rounded to nearest and saturated to 20 bits as it enters its shadow row.

The written-back entry is forwarded to the next row, so each input row
occupies ``max(Kb + N, 27)`` cycles (``CordicIters`` + 3). The results below
come from ``make test`` (tests ``unit-qr-large`` and ``unit-qr-small``), with
bases back to back at the largest size and hd_match always ready. The latency
runs from the first basis row taken to the last row of Q^H taken.

=====  ===================  =============
Build  Initiation interval  Array latency
=====  ===================  =============
Large  432 cycles           874 cycles
Small  216 cycles           426 cycles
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
magnitude is rounded to Q0.15 from a 16-bit quotient, and the offset is
positive when ``s[i+1]`` is larger than ``s[i-1]``.

MVDR path
---------

A job whose token has ``weights`` set gets MVDR weights for its peaks. hd_cov
forms its loaded covariance R_l beside the basis, hd_qr factorizes it in an
MVDR pass after the job's basis pass, and hd_mvdr, which sits between hd_peak
and record assembly, reads the codewords of the peaks through hd_match and
computes the weights. Tokens without ``weights`` take the same path as
before, with a few cycles added in hd_mvdr.

Token fields. At admission hd_jobs sets ``weights`` for a job of a ring whose
WEIGHTS is set, or for a self-test with ST_MVDR.WEIGHTS, and copies
``load_frac`` from the descriptor (from ST_MVDR for the self-test). ``wseq``
counts weights tokens. It is incremented at the admission of each one and
cleared by the engine clear. Record assembly takes the slot size from
``weights`` in the token, never from the live RING_CTRL (DR22).

Matrix buffer (hd_cov, hd_qr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a weights token that is not poisoned, hd_cov forms ``R_l = R_fb + d I``
in both triangles from its Hermitian accumulators, with ``d = (trace(R_fb) *
load_frac) >> 16`` added before scaling, scales R_l by the power of two of the
numeric precision section and writes it into its MVDR matrix buffer, one
complex QR word per address at ``row * Cfg.NumCh + col``. It does so before it
offers the token's first basis row, and waits with that token while the
buffer is full. Only one matrix is buffered. A diagonal pass (trace and
largest diagonal), the loading multiply in two partial products and the
matrix pass add about N^2 + N + 15 cycles to a weights job in hd_cov (709
cycles in all against 421 for a DoA job at the large target, unit test
``unit-front``).

==================  =========  =====================  ==================================================
Port on hd_cov      Direction  Type                   Description
==================  =========  =====================  ==================================================
``mvdr_full_o``     out        1                      The buffer holds the matrix of the oldest weights token not yet released
``mvdr_rd_en_i``    in         1                      Read enable
``mvdr_rd_addr_i``  in         ``MvdrAddrW``          ``row * Cfg.NumCh + col``
``mvdr_rd_data_o``  out        ``hd_cplx_qr_t``       Read data, ``MvdrReadLatency`` (2) cycles after the enable
``mvdr_release_i``  in         1                      One pulse when hd_qr has read the whole matrix
==================  =========  =====================  ==================================================

hd_qr reads the matrix for the sweep-1 feed of the job's MVDR pass and pulses
the release after its last read. A poisoned weights token has no matrix, so
hd_cov wrote none and hd_qr releases nothing for it.

MVDR pass (hd_qr)
~~~~~~~~~~~~~~~~~

After the basis pass of a weights job, hd_qr runs the complex Givens QR of
``[R_l | I]``, which gives U upper triangular with a real non-negative
diagonal and Q^H, with ``R_l = Q U``. The array keeps its P = ``Cfg.QrProcs``
row processors (8 large, 4 small), so for N above P the pass runs in two
sweeps. Sweep 1 feeds the N rows of ``[R_l | I]`` and eliminates columns 0 to
P - 1. The N - P rows that leave the last processor, each with N - P matrix
entries and N augmented entries, go into the recirculation buffer and enter
processor 0 again as sweep 2, a pass of N - P columns whose augmented part is
data rather than identity. For N up to P one sweep does it. Processor k's
stored row grows to (N - k) + N entries, and rows occupy ``max(width, 27)``
cycles as in the basis pass. The identity enters at ``IdentityValue`` (2^24)
as in the basis pass, and Q^H rows stay at the 27-bit QR word.

Row counts of an MVDR pass are fixed by position, never by data. Processor k
counts the pass's first row as its own whatever its value, so exactly N - P
rows leave sweep 1, also for an all-zero or rank-one R_l, and an assertion
checks the count. An MVDR pass runs neither the relative rank test nor the
zeroing of Q^H rows, and every row of U and Q^H is kept, so the singular test
belongs to hd_mvdr alone (DR21). A boundary vectoring whose input lies below
the floor still applies the identity rotation. A first row whose boundary
element lies below the floor is therefore not rotated into the stored row,
which stays zero with its Q^H row, and u_kk is zero. R_l is then singular by
hd_mvdr's rule whenever RANK_FLOOR is above zero (see the known issues).

The basis pass, sweep 1 and sweep 2 are three wavefront passes in job order,
and a processor never holds rows of two passes. The finished rows (row k of U
from column k on, and row k of Q^H) drain through the shadow rows to hd_mvdr
instead of hd_match, with the destination travelling with the pass. They are
written into a factor buffer in hd_qr (512 words large, 128 small, up to four
factors waiting), which drains to the factor port row by row, row k's U
entries from the diagonal on and then its N Q^H entries. An MVDR pass starts
only when its whole factor fits. A weights job holds the array for 1,424
cycles in the large build and 674 in the small build (``unit-qr``), against
the architecture's estimate of about 1,400 (432 for the basis, 512 for sweep
1, a wait of about 200 for the first recirculated row and 256 for sweep 2)
and 660.

Factor entries (hd_qr, hd_mvdr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================  =========  ============  ===============================================
Port on hd_qr     Direction  Type          Description
================  =========  ============  ===============================================
``fac_valid_o``   out        1             A factor beat is offered
``fac_ready_i``   in         1             hd_mvdr takes the beat
``fac_o``         out        ``hd_fac_t``  The beat, with ``seq``, ``empty`` and ``last``
================  =========  ============  ===============================================

hd_qr emits exactly one factor for every weights token that it passes, in
token order (DR19). A full factor is N(N+1)/2 U entries (row k, columns k to
N - 1, with u_kk real, non-negative and an imaginary part of zero) and N x N
Q^H entries (row k, columns 0 to N - 1), one beat each. Rows and entries come
in any order, every beat carries the token's ``wseq`` in ``seq``, and the
final beat has ``last``. A token that was poisoned before hd_qr (its fault was
set when hd_qr accepted it) gets an empty factor, one beat with ``empty`` and
``last`` set. ``fac_ready_i`` may be low for any time. hd_qr then holds the
factor and may stall its MVDR output, but never the Q^H of its basis passes
to hd_match.

hd_mvdr pops exactly one factor for every weights token, poisoned, without
peaks or not, and an assertion compares ``seq`` with the token's ``wseq``.
The factor of a poisoned or peakless token is popped and discarded unused.
The factor buffer of hd_mvdr is ping-pong, so the next job's factor drains
while the current one is used.

Codeword fetch (hd_mvdr, hd_match)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

hd_match owns the bank port, so hd_mvdr reads the codewords of a job's peaks
through it.

=======================  =========  ====================================  ===========================================================
Port on hd_match         Direction  Type                                  Description
=======================  =========  ====================================  ===========================================================
``fetch_valid_i``        in         1                                     A fetch request is offered
``fetch_ready_o``        out        1                                     The request is taken and its words follow
``fetch_i``              in         ``hd_fetch_req_t``                    Bank, count (1 to ``Cfg.NumAngles``), words per codeword (``ceil(N / Cfg.MatchElems)``) and the codeword index of each peak
``fetch_word_valid_o``   out        1                                     A word is on ``fetch_word_o``
``fetch_word_o``         out        ``hd_cplx16_t [Cfg.MatchElems]``      SECDED-decoded bank word, element 0 low
``fetch_word_uncorr_o``  out        1                                     The word had an uncorrectable error
``fetch_word_last_o``    out        1                                     The last word of the request
=======================  =========  ====================================  ===========================================================

The words come in order, words 0 to W - 1 of the first codeword, then those
of the second, and so on. Word w of the codeword with index c is bank word
``c * WordsPerCw + w``, as a pass reads it. A fetch is at most K x W words (8
large, 6 small), and the words take no back-pressure. They start no earlier
than the cycle after the request is taken. hd_match serves a pending fetch
between two passes, ahead of the next pass, and never beside a pass, because
the bank port and its decoders serve one read at a time. A fetch therefore
waits for at most the pass under way (511 cycles large) and never cuts one.
The never-idle assertion of hd_match exempts only the fetch's own cycles.

A double-bit error in a fetched word poisons the job, because hd_mvdr sets
``FaultEccUncorr`` on its token, and hd_cb invalidates the bank and reports
the word as it does for a pass. The record then carries the fault and no
angles or weights.

Bank in-use counts (hd_match, hd_mvdr, hd_cb)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A weights job holds its bank until hd_mvdr has decided on it, so that a load
waits for its fetch and no job mixes banks. hd_match lowers the count with
``use_dec_o`` at the end of a job's pass only when the token has no
``weights``. For a weights token with ``bank_held``, hd_mvdr lowers it
exactly once with ``wuse_dec_o`` and ``wuse_dec_bank_o``, where it decides:
after the last word of the fetch, or at once when no fetch is needed (a
poisoned token, no peaks, a singular R_l or an empty factor) (DR20). hd_cb
takes these on a second decrement port, ``wuse_dec_i`` and
``wuse_dec_bank_i``. Both ports may fire in one cycle, also for one bank.
Every count is zero whenever the pipeline is empty, which an assertion at the
top level checks, and the engine clear clears them.

Weights (hd_mvdr)
~~~~~~~~~~~~~~~~~

hd_mvdr takes the result port that hd_peak drove to hd_jobs (``result_valid``
and ``result_ready``, ``hd_job_t``, ``hd_peak_t [Cfg.NumAngles]`` and the
count) and drives the same port to hd_jobs and hd_safety, with
``wres_weights_o`` (``hd_weights_t``) beside it. Every token passes in order.
A token without ``weights``, a poisoned token and a token with no peaks pass
within a few cycles, a weights token after its factor has been popped.

For a weights job with peaks and a full factor, hd_mvdr first tests the
diagonal. When any u_kk is below the token's ``rank_floor`` the status is
``WeightsSingular`` and no fetch is made. Otherwise it fetches the codewords
of the peaks and for each peak k computes ``y_k = Q^H a_k``, solves ``U z_k =
y_k`` by back substitution with the reciprocals of the real diagonal from the
divider cell, forms the complex ``d_k = a_k^H z_k`` and ``w_k = z_k *
conj(d_k) / |d_k|^2``, again with a reciprocal from the divider cell, and
quantizes w_k to 16-bit I and Q parts with one signed exponent (DR23). It
uses ``Cfg.MvdrMacs`` complex MACs (4 large, 2 small), enough for a job within
about 500 cycles of its factor and peaks. y steps fill the gaps of the back
substitution while a row waits for the previous z, and each MAC lane has its
own divider for the reciprocals. A job at the target sizes takes 517 cycles
(large) and 469 (small) from the later of its token and the last beat of its
factor to its result, with the fetch served at once (``unit-mvdr``). The
factor buffer holds both halves in one RAM wrapper. The word widths are those
of the numeric precision section.

hd_mvdr sets ``hd_weights_t.status`` (``WeightsNone`` for a token without
``weights``, a poisoned token or one with no peaks, ``WeightsOk`` or
``WeightsSingular`` otherwise), and hd_jobs writes it into record status bits
3:2. Entries of angles from the peak count on, channels from N on, and every
entry of a record whose status is not ``WeightsOk``, are zero. hd_mvdr has
its own watchdog stage, ``StageMvdr`` (7), so ``NumStages`` is 8.

Long record (hd_jobs, hd_e2e, hd_axi)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a weights token, hd_jobs sets ``rec_cmd_o.weights``, addresses the
record with the long slot, writes the weight status into status bits 3:2 of
``rec_payload_o`` and drives ``rec_weights_o`` (``hd_weights_t``), which is
valid with ``rec_valid_o`` and zero for a record that is not long. A poisoned
job of a weights ring gets the long record with zero weights. hd_e2e takes
``rec_weights_i``, lays the long record out as the interface specification
gives, sets the header length and computes the CRC one bus beat per cycle. It
takes the long record from its input at the last beat, so hd_jobs holds
``rec_weights_o`` stable until ``rec_ready_i`` (an assertion checks it). The
record port to hd_axi carries the first 64 bytes with the CRC of the whole
record and the long length. For a long record the other beats (9 large, 7
small, the last one padded with zeros) follow on ``wr_ext_valid``,
``wr_ext_data`` and ``wr_ext_last``, one per cycle from the cycle after the
record handshake, with no back-pressure, and hd_axi holds its ready low until
``wr_ext_last``. hd_axi keeps those beats per write slot in a RAM wrapper
(64 x 256 bits large, 32 x 128 small), writes the record as one burst of 11
beats and retries it whole. At most four record writes wait for their B
responses, as before.

Self-test. ST_MVDR lives in hd_safety with the other self-test setup
registers. hd_safety drives ``st_desc_o.load_frac`` from it and the WEIGHTS
bit on ``st_weights_o``, and hd_jobs sets the self-test token's ``weights``
and ``load_frac`` from them. hd_safety takes the result port after hd_mvdr,
with ``result_weights_i``, and runs the signature CRC over the weights after
the peaks as the interface specification gives.

Admission. A weights job holds the QR array for about three basis intervals,
during which the match engine would idle, so admission predicts QR occupancy
as well as match occupancy. The window rule stays. The targets are a stream
of weights jobs at one record per 1,536 cycles (768 small) with a latency of
at most 5,000 cycles (large), DoA jobs mixed 1:3 with weights jobs within the
3,000-cycle latency, and DoA-only streams as before.

Memories. The MVDR path adds three memories of 27-bit complex words, each
behind the RAM wrappers of ``rtl/common``.

=====================  ========  ==============================  =====  =====
Memory                 Unit      Words                           Large  Small
=====================  ========  ==============================  =====  =====
MVDR matrix buffer     hd_cov    N x N                           256    64
Recirculation buffer   hd_qr     (N - P) x (2N - P)              192    48
Factor output buffer   hd_qr     factors waiting for hd_mvdr     512    128
Factor buffer          hd_mvdr   2 x (N^2 + N (N + 1) / 2)       784    200
=====================  ========  ==============================  =====  =====

The long records' beats past the first 64 bytes add a fourth memory in
hd_axi, of other words (see the long record above).

Safety interfaces
-----------------

Fault outputs are one-cycle pulses. ``stage_mon_o.busy`` is high while the
stage holds a job, ``stage_mon_o.moved`` pulses when a beat enters or leaves it.
hd_axi is busy whenever it is not idle and moves on any AXI handshake.

Safe-state entry. hd_safety drives ``safe_enter_o`` in every cycle whose
events put the engine into the safe state in the next cycle (an enabled
class 2 event, or a set bit raised to class 2). The read and write engines of
hd_axi issue no burst while ``safe_enter_i``, ``safe_state_i``, ``drain_i`` or
``clear_i`` is high. An address is registered in the cycle it is issued and
presented from the next, so no address is presented for the first time in a
safe-state cycle, whichever path (descriptor, snapshot, codebook or self-test
read, record write or retry) requested it. An address already presented stays
until accepted, W beats of every issued write keep flowing, and ``r_ready`` and
``b_ready`` stay high. Note that ``safe_enter_o`` is combinational from the
fault inputs of hd_safety to the issue enables of hd_axi, a path across the
block that must be kept short in layout.

Bus timeout. hd_axi keeps one age tracker per direction (``hd_axi_age``), with
16 entries for reads, allocated at issue and freed when the burst's last R
beat is looked up, and 4 entries for writes, indexed by record slot and freed
by the B response. Each entry stores a free-running 24-bit stamp taken at
issue and a count of stamp wraps saturating at 2, so the age is exact up to
twice the stamp range and past every bound above it. An age matrix marks the
oldest entry, and three registered stages pick it, subtract its stamp and
compare the age with BUS_TIMEOUT. An entry fires once, and its flag clears
when the entry is allocated again. The timing, counted from the first cycle
of the address valid as cycle 1, is in the table.

======================================================  ==============================
Event                                                   Cycle
======================================================  ==============================
Transaction decided as timed out (still open, oldest)   ``BUS_TIMEOUT + 1`` or later
``fault_o.timeout`` pulse                               3 cycles after that cycle
FAULT_STATUS[21] set                                    4 cycles after that cycle
``fault_pair_o`` leaves idle (class 1 or 2)             5 cycles after that cycle
======================================================  ==============================

The end of a transaction reaches the tracker one cycle after its last R beat
or B response, and the oldest entry is skipped in that cycle, so the next one
is judged from the cycle after.

Stage watchdogs and the own alive counter. Each stage keeps a tripped flag
that is set at the trip and cleared when the stage moves or goes idle, or by
the engine clear. hd_safety holds the own counter (``own_alive_hold_o``, which
is SAFE_STATUS[1]) from the cycle after the trip pulse until a cycle in which
no stage is tripped, and hd_alive restarts the counter's period while it is
held, so the next step comes exactly OWN_ALIVE cycles after the first cycle in
which SAFE_STATUS[1] reads 0. In the safe state the watchdog counts are held
cleared and no stage trips, but a tripped flag set before it stays until its
stage moves or goes idle.

The unit tests ``unit-axi-large`` and ``unit-axi-small`` check every timeout
pulse against a reference of the oldest transaction, cycle by cycle, while one
of R, B, ARREADY, AWREADY or WREADY is held and other traffic moves, and enter
the safe state at each cycle around a held AR and a back-pressured record
write. The same tests run the tracker alone with its stamp started just below
the wrap, with ages that span it and an entry started in the wrap cycle. ``unit-safety-large`` and ``unit-safety-small`` check source 21, the
BUS_TIMEOUT register and the release of the own counter.

Numeric precision
-----------------

The estimator rounds at the points below. Every other operation is exact, and
rounding to nearest takes a half upward throughout.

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
       largest part lies at bit 22 of the 27-bit word, and a right shift
       rounds to nearest.
   * - hd_qr
     - Each CORDIC pipeline carries 34 bits (27, 2 guard and 5 fraction bits)
       through 24 micro-rotations whose shifts truncate. The gain correction
       multiplies by 10188014 x 2^-24 in three 8-bit slices, each product
       truncated 6 bits below the output LSB, then rounds to nearest and
       saturates. The phase rotation hands its result to the Givens rotations
       with 4 more fraction bits, so an element is rounded to the 27-bit word
       once per processor. The residuals passed between processors and the
       stored rows are 27-bit words. A row of Q^H leaves rounded to nearest
       at ``QhW`` = 20 bits and saturated to plus or minus 2^19 - 1, so a
       unit row has norm 2^17.
   * - hd_match
     - Products and sums are exact. The square of each accumulator is formed
       from its part above bit ``QhW - 8`` (bit 12), saturated to 24 bits,
       and the cross term with the part below, each rounded to a quarter LSB.
       The sum over the rows is rounded to the LSB and saturates at 32 bits.
       Only the square of the part below is left out, less than 2^-12 LSB
       per row.
   * - hd_peak
     - The threshold product is truncated. The 16-bit quotient is rounded to
       the 15-bit offset.

``dv/scripts/hd_fixed.py`` emulates these steps bit for bit, and any stage can
run in floating point instead. ``dv/run.sh`` computes the self-test signature
with it for the tests ``selftest`` and ``throughput_st`` of ``make test``, from
the scene placed as the self-test object, and the testbench requires
ST_LAST_SIG to equal it before it programs ST_EXP_SIG, so a passing
``selftest`` shows that the emulation and the RTL agree bit for bit on that
scene. The emulation also reproduces every index miss of the accuracy runs at
seeds 1 and 5 of the small build (the classifier below), and it predicts no
miss at seed 1 of the large build, where the RTL has none. Its QR gives the
same r_kk and kept rows of Q^H as the model of the QR unit test on the 298
fault-free bases of that test's seed-1 cases of both builds, before the cases
at RANK_FLOOR and the rank threshold were added. No make target repeats these
comparisons. They were run by hand.

Word length
~~~~~~~~~~~

The 20-bit CORDIC word of the requirements cannot reach the accuracy target.
With 20-bit basis and QR words the emulation misses the peak indices of 55 of
1,025 qualifying scenes (5.4%) in the small build and 40 of 698 (5.7%) in the
large build at seed 1. A 24-bit word meets the index target, but one to three
matched peaks per accuracy run still land past 0.05 grid step, and each of
them needs both the basis rounding and the array. The quadratic interpolation
is poorly conditioned on a dense codebook, because the curvature between
neighbouring codewords is about a thousandth of the peak score, so the offset
target needs score errors about ten times smaller than the index target does.

The basis word, the residuals passed between processors, the stored rows and
the CORDIC data path are therefore widened together, and the basis keeps its
largest part four bits below the top of the word. The micro-rotation count
grows with them, because the angle left after the last micro-rotation is
multiplied by r_00, and each added word bit pays only with about one more
micro-rotation. The chosen width and count are the smallest whose worst offset
error over six tuning runs stays under 0.025 grid step, half the target, with
at least 99% of the qualifying scenes matching the model's peak indices in
every run. A margin is required rather than zero misses, because a width that
misses now and then passes three seeds by chance too often. The tuning runs
are seeds 1, 2 and 3 of both builds, with 2,000 scenes each as ``dv/run.sh``
generates them for the accuracy test (1,025, 1,034 and 976 qualifying scenes
in the small build, 698, 683 and 693 in the large build). Seeds 4 and 5 are
held out and run once on the RTL.

The sweep covered words of 24 to 28 bits at 22, 24, 26 and 28
micro-rotations, and 23, 25 and 27 micro-rotations at 26 and 27 bits, each
with five and six CORDIC fraction bits. Every other stage is quantized as
built, Q^H enters hd_match at 20 bits, and the rank floor is 0x10 at a basis
scale of bit 19, scaled with the word. Each cell gives the figure at five /
six fraction bits. Offset misses are summed over the six runs, and the index
match is that of the worst run.

====  =====  ===================  =============  ======================
Word  Steps  Worst offset (step)  Offset misses  Lowest index match (%)
====  =====  ===================  =============  ======================
24    22     0.1679 / 0.1053      24 / 15        99.32 / 99.51
24    24     0.1659 / 0.1559      26 / 24        99.56 / 99.71
24    26     0.1697 / 0.1965      22 / 25        99.56 / 99.51
24    28     0.1392 / 0.1841      26 / 27        99.57 / 99.61
25    22     0.1474 / 0.1566      6 / 4          99.57 / 99.71
25    24     0.1269 / 0.1505      4 / 4          99.41 / 99.80
25    26     0.1054 / 0.1065      3 / 5          99.56 / 99.41
25    28     0.1106 / 0.1020      6 / 3          99.71 / 99.56
26    22     0.0563 / 0.0522      2 / 1          99.80 / 99.69
26    23     0.0828 / 0.0608      2 / 1          99.59 / 99.86
26    24     0.0691 / 0.0818      2 / 1          99.69 / 99.69
26    25     0.0383 / 0.0436      0 / 0          99.85 / 99.90
26    26     0.0421 / 0.0627      0 / 1          99.80 / 99.69
26    27     0.0371 / 0.0343      0 / 0          99.71 / 99.69
26    28     0.0353 / 0.0361      0 / 0          99.86 / 99.69
27    22     0.0481 / 0.0422      0 / 0          99.80 / 99.80
27    23     0.0292 / 0.0285      0 / 0          99.90 / 99.80
27    24     0.0190 / 0.0293      0 / 0          99.80 / 99.80
27    25     0.0214 / 0.0222      0 / 0          99.90 / 99.80
27    26     0.0367 / 0.0309      0 / 0          99.90 / 99.90
27    28     0.0248 / 0.0333      0 / 0          99.90 / 99.90
28    22     0.0443 / 0.0509      0 / 1          99.80 / 99.86
28    24     0.0118 / 0.0138      0 / 0          99.86 / 99.90
28    26     0.0130 / 0.0116      0 / 0          100.00 / 100.00
28    28     0.0207 / 0.0119      0 / 0          100.00 / 100.00
====  =====  ===================  =============  ======================

The choice is a 27-bit word with 24 micro-rotations and five fraction bits,
which gives a worst offset error of 0.0190 grid step and no offset miss. Its
micro-rotation adder is 34 bits wide (27, 2 guard and 5 fraction bits). Four
fraction bits also pass at this width and count (0.0228 step, a 33-bit
adder), with less margin. No 26-bit row passes. From 25 micro-rotations up
the 26-bit word misses no offset at five fraction bits, but its worst error
stays at 0.035 step or more. Note that the worst offset error of one word varies by up to
a factor of two between neighbouring counts (0.019 to 0.037 at 27 bits),
because it is set by the single most sensitive peak of the six runs. At 28
bits it stays at or below 0.021 from 24 micro-rotations up.

The width of the Q^H rows handed to hd_match does not matter at the chosen
word. With 27 bits, 24 micro-rotations and five fraction bits, Q^H of 18, 20,
22 and 24 bits gives a worst offset error of 0.0199, 0.0190, 0.0194 and 0.0194
step, so Q^H stays at 20 bits and hd_match is unchanged.

No make target produces these figures. They come from these commands, run by
hand (and likewise seeds 2 and 3 and the large build)::

   python3 dv/scripts/hd_scene.py --build small --jobs 2000 --seed 1 \
       --out build/num/scenes_small_1.txt
   python3 dv/scripts/hd_errbudget.py --words 24,25,26,27,28 \
       --iters 22,24,26,28 --fracs 5,6 \
       --scenes build/num/scenes_small_1.txt --scenes build/num/scenes_small_2.txt \
       --scenes build/num/scenes_small_3.txt --scenes build/num/scenes_large_1.txt \
       --scenes build/num/scenes_large_2.txt --scenes build/num/scenes_large_3.txt

The refinements ran ``--words 26 --iters 23,25,27`` and ``--words 27 --iters
23,25`` in the same way, and the chosen row with ``--fracs 4`` and with
``--qh-widths 18,22,24``.

The RTL takes the choice through ``QrW`` (27) in ``hd_pkg`` and
``CordicIters`` (24) and ``CordicFrac`` (5) in ``hd_qr_pkg``. hd_cov, every
processor, shadow row and CORDIC stage of hd_qr, and RANK_FLOOR follow these
names. The split adder of a micro-rotation grows from 32 to 34 bits, a
26-bit lower part and an 8-bit upper quarter formed for both carries. Each
micro-rotation is still one adder between two registers, and the direction
still selects after the adders, so the stored-entry loop is as long in cycles
as before, three cycles more than the micro-rotation count. ``make synth-unit
UNIT=hd_qr`` meets 450 MHz with 150 ps held back by +47 ps, and its latest
path is the gain correction after the last micro-rotation. hd_cov meets it by +1 ps, with its latest path in the MAC
accumulation. The synthesized area of hd_qr grows by about 15%.

RANK_FLOOR keeps its own rule, twice the largest rounding residue that the
array leaves in r_kk of an exactly dependent column. At 27 bits and 24
micro-rotations the rank cases of the QR unit test first gave at most 10, and
the reset value was 0x14. An adversarial search of the unit test's model,
which matches the array bit for bit, later found 22, so the reset value is now
0x40. The search and its limits are given with the rank floor in the interface
specification, and no accuracy result was used.

Each added micro-rotation lengthens the array latency by about N + 2 Kb
cycles. The QR unit test measures 874 cycles in the large build and 426 in the
small build, 62 and 30 more than at 22 micro-rotations, and initiation
intervals of 432 and 216 cycles against 512 and 256. The front end of the
admission credit derivation becomes 1,753 cycles (large) and 943 (small), which
leaves about 295 cycles of the 2,048-cycle window at C = 4 and about 340 of the
1,280-cycle window at C = 5, so both credit reset values stand.

Stage error budget
~~~~~~~~~~~~~~~~~~

Each row quantizes one stage as built and runs the rest in floating point.
The score error is the error of the rise and fall of each model peak (its
score minus that of a neighbour) in parts per million of the peak score. A
scale common to all scores moves no peak, so it is not counted. Misses are
counted against the model peaks of the scene file, as the accuracy test
counts them, at RANK_FLOOR 0x14. No make target produces these figures. They
come from these commands, run by hand::

   python3 dv/scripts/hd_scene.py --build small --jobs 2000 --seed 1 \
       --out build/num/scenes_small_1.txt
   python3 dv/scripts/hd_errbudget.py --scenes build/num/scenes_small_1.txt

and likewise for the large build. These are the scenes of the accuracy runs at
seed 1. There are 1,025 qualifying scenes in the small build and 698 in the
large build, with about 3,070 and 2,790 matched peaks.

==============================  ============  ============  =======  =========
Stage quantized alone           Error         Error         Index    Offset
                                median        p95           misses   misses
==============================  ============  ============  =======  =========
hd_cond normalization           0 / 0         0 / 0         0 / 0    0 / 0
Basis, 27-bit word (as built)   0.11 / 0.18   6.60 / 3.85   0 / 0    0 / 0
Basis, 20-bit word              13.5 / 21.6   892 / 465     36 / 19  153 / 95
QR as built                     0.23 / 0.49   10.5 / 7.28   1 / 1    0 / 0
QR, 20-bit words, 20 steps      24.1 / 57.0   919 / 885     30 / 33  161 / 110
Q^H to hd_match, 20 bits        0.34 / 0.35   1.00 / 1.02   0 / 0    0 / 0
Score                           2e-4 / 1e-4   6e-4 / 3e-4   0 / 0    0 / 0
Quotient                        0 / 0         0 / 0         0 / 0    0 / 0
Whole datapath as built         0.53 / 0.74   13.6 / 7.47   1 / 0    0 / 0
Whole datapath, 24-bit words    1.91 / 3.76   85.4 / 58.6   5 / 1    1 / 2
Whole datapath, 20-bit words    27.9 / 60.1   1350 / 991    55 / 40  208 / 113
==============================  ============  ============  =======  =========

The QR rows take the basis unrounded. The 20-bit rows are the first datapath
(basis at bit 15, 20 micro-rotations, ten fraction bits), and the 24-bit row
is the previous one (basis at bit 19, 22 micro-rotations, six fraction bits),
both with Q^H at 20 bits. hd_cond, hd_match and hd_peak cost no miss. The
array alone moves one peak index in each build, and no stage misses an
offset.

Accuracy runs
~~~~~~~~~~~~~

The accuracy runs give the figures below at RANK_FLOOR 0x14. At the reset
value 0x40 the seed-1 runs of both builds give the same figures
(``SEED=1 dv/run.sh accuracy BUILD``), and the emulation keeps the same rows
and peaks in all 4,000 scenes of seed 1. Seed 1 is a
tuning seed of the word sweep. Seeds 4 and 5 were held out and run once,
after the widths were fixed. Every run meets both the index target (99%) and
the offset target (every matched peak within 0.05 grid step). These runs were
made in the team simulator through ``dv/run.sh`` (the command is in
``tools/README.rst``), each with the scene file that ``dv/run.sh`` writes for
its seed.

=====  ====  ============================  ============================
Build  Seed  Peak indices match            Offsets within 0.05 step
=====  ====  ============================  ============================
Small  1     1,024 of 1,025 (99.9%)        3,074 of 3,074
Small  4     1,015 of 1,015 (100%)         3,045 of 3,045
Small  5     1,002 of 1,003 (99.9%)        3,008 of 3,008
Large  1     698 of 698 (100%)             2,792 of 2,792
Large  4     697 of 697 (100%)             2,788 of 2,788
Large  5     690 of 690 (100%)             2,760 of 2,760
=====  ====  ============================  ============================

The two index misses were classified by this command, run by hand and not by
a make target::

   python3 dv/scripts/hd_classify.py --log LOG \
       --scenes build/verif/small/scenes_accuracy_2000_1.txt

where LOG is the run's log in ``build/verif/small``, and likewise for seed 5. The classifier first requires the emulation to
reproduce every miss of the run, and it did so in both. Both are class (b), a
peak that moves by up to two codewords where the model's gap to the
neighbour lies below the score error. The one of seed 1 recurs with only the
QR quantized, and the one of seed 5 needs both the basis rounding and the
array. No miss involves the rank floor, and no kept column has r_kk below four
times the floor.

MVDR weights
~~~~~~~~~~~~

The weights chain rounds at the points below, and every other operation is
exact. hd_cov forms twice R_l, because the forward-backward sum of the basis
path is kept without its halving. The trace of R_fb is the trace of the
accumulators, so the loading added to twice R_fb is 2d with
d = (T x load_frac) >> 16.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Unit
     - Quantization
   * - hd_cov
     - The entries of twice R_fb (41 bits), the trace T (43 bits) and d are
       exact. The matrix is shifted so that the leading one of its largest
       diagonal entry lies at bit 22, the basis bit, and a right shift rounds
       to nearest. The result saturates to plus or minus 2^26 - 1, which a
       positive semidefinite matrix never reaches.
   * - hd_qr
     - The MVDR pass rounds as the basis pass does. U and Q^H leave at the
       27-bit word, and a unit row of Q^H has norm 2^24.
   * - hd_mvdr
     - See the formats below. The weights are rounded to nearest once, from
       exact products.

hd_mvdr computes y = Q^H a, solves U z = y from the last row up, forms
d = a^H z and c = conj(d) / abs(d)^2, and multiplies every z_n by c. Its
formats are given below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Quantity
     - Format
   * - y
     - 40-bit integer. Each of the four real products of an element is
       truncated by 8 bits before the sum.
   * - z
     - 18-bit mantissa pair with a shared 10-bit exponent per element. A zero
       has the lowest exponent, a smaller exponent flushes to zero and a
       larger one saturates.
   * - Row sums
     - 40-bit accumulator per row of the back substitution and for d. Its LSB
       lies 34 bits below the largest bound of the row's addends (2^43 for
       u times z, 2^33 for conj(a) times z, 2^b for a y of bit length b),
       and every addend is truncated to that LSB on its own.
   * - Reciprocals
     - 18-bit quotients of the restoring divider, for u_kk and abs(d)^2. The
       divisor is normalized to its leading one, so the quotient of a value
       v of bit length n is floor(2^(17 + n) / v), truncated. A power of two
       and zero saturate the quotient to all ones.
   * - s, d, c
     - 18-bit mantissas, truncated when normalized.
   * - w
     - 16-bit I and Q with one exponent E per angle, the smallest in -128 to
       127 that keeps every rounded part within plus or minus 32767. A half
       rounds upward, so 32767.5 moves E up and -32767.5 does not. A vector
       with d = 0 has E = -128 and zero weights.

z needs an exponent per element because z = 2^24 R_l^-1 a spans the
condition number of R_l, up to 2^16 at a load_frac of one and without a
bound at load_frac = 0. A fixed-point z would need about 16 more bits at a
load_frac of one, and no width would do without loading. Truncating
each addend to the row's frame makes the sum independent of the order in
which the MAC lanes add. The 18-bit mantissas keep every multiplication within
one 27 x 18 multiplier (Q^H times a, u times z, s times a reciprocal, z times
c) and every sum within a 40-bit adder. The errors of hd_mvdr stay well below
those of the matrix and QR words, so a wider mantissa would not change the
result.

The budget below compares the emulation with the floating-point model
(scipy.linalg.qr of R_l and a triangular solve, w = z / (a^H z)) on the
scenes of the accuracy runs at seed 1, 2,000 of each build at N = 16, Kb = 8,
K = 4, L = 32 (large) and N = 8, Kb = 4, K = 3, L = 16 (small), with the
codewords at the emulation's peak indices. load_frac is drawn per scene,
log-uniform over 1 to 4,096, and the same scenes then run at load_frac = 0.
Each stage row solves in floating point from that stage's output: the
rounded matrix, then U and Q^H of the MVDR pass, then the weights of hd_mvdr.
The error is the norm of the difference over the model's norm.

The rows give the rms and the largest relative error in percent, then the
targets' figures. No vector is singular and every scene has peaks.

=========================  ===============  ===============  ===============  ===============
Figure                     Large, 1-4,096   Large, 0         Small, 1-4,096   Small, 0
=========================  ===============  ===============  ===============  ===============
R_l word (%)               0.0071 / 0.082   0.029 / 0.18     0.0057 / 0.055   0.017 / 0.21
QR words (%)               0.027 / 0.23     0.11 / 0.63      0.016 / 0.13     0.050 / 0.54
hd_mvdr, whole chain (%)   0.027 / 0.23     0.11 / 0.63      0.017 / 0.14     0.050 / 0.54
hd_mvdr against QR (%)     0.0038 / 0.016   0.0056 / 0.025   0.0043 / 0.021   0.0067 / 0.034
Vectors within 1%          8,000 of 8,000   8,000 of 8,000   6,000 of 6,000   6,000 of 6,000
Worst abs(w^H a - 1)       0.093%           0.16%            0.074%           0.14%
=========================  ===============  ===============  ===============  ===============

The 27-bit matrix and QR words suffice. With loading the whole chain stays
below a quarter of the 1% target, and the QR words contribute most of it. The
row "hd_mvdr against QR" compares hd_mvdr with an exact solve from the same U
and Q^H, and lies four to twenty times below the chain's error. Without
loading the error grows three- to fourfold and still meets the 1% figure on
these scenes, which have twice as many snapshots as channels. An all-zero
channel without loading makes R_l singular, which hd_mvdr reports.

No make target produces these figures. They come from these commands, run by
hand::

   python3 dv/scripts/hd_mvdr.py budget --build large --scenes 2000 --seed 1 --jobs 3
   python3 dv/scripts/hd_mvdr.py budget --build small --scenes 2000 --seed 1 --jobs 3

The same script writes the expected weights of a scene file for the top-level
tests (``expect``, with the jobs' load_frac values) and the cases of the
hd_mvdr unit test (``vectors``), both from the emulation.
