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
