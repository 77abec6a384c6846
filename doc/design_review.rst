Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the architecture description, and a second time from
those two documents alone. Every case of the second review held and was fixed
in the specification and the design before its test was run. Each finding
below was worked as a concrete case. The last column names the test of ``make
test`` or the run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - The QR array held a job's rows until the whole array drained, so a new
       basis could enter only after the array latency, missing one basis per
       512 cycles (256 small).
     - high
     - Wavefront array with first-row and last-row flags, zeroed operands on a
       first row and shadow rows that drain into the Q buffer.
     - ``unit-qr`` back-to-back bases, initiation interval at most 512 cycles
       (256 small), ``throughput``
   * - DR2
     - N = 16, S = 4, L = 64 passed every listed limit but needs 1,216 samples
       of a 1,024-sample slot, so its fetch could never reserve landing space
       and every ring hung behind it.
     - high
     - Validation also checks V x L against the slot, L x S against 256 and S
       against V - N + 1.
     - ``limits`` (each limit at and one above its value)
   * - DR3
     - With the reference moving only on commit, one descriptor SLVERR at gap
       window 1, or more poisoned jobs than the window, left every later object
       out of window until a host resync.
     - high
     - Per-stream skip count of failed and never-read objects, added to the
       window, cleared on commit, with a resync fault at its limit.
     - ``skip`` (descriptor SLVERR, snapshot CRC fault at window 1)
   * - DR4
     - A reset of the block alone with a W burst open shifted every later
       record by one beat, and a stale R burst could commit another
       detection's snapshots.
     - high
     - ``rst_ni`` must reset the AXI fabric path too. The engine reset drains
       open bursts and outstanding responses first. Stray beats are dropped
       and reported.
     - ``reset`` (each reset in mid-traffic), ``stray`` (stray R and B beats
       under traffic on both builds, also between ARVALID and ARREADY) and
       ``unit-axi``
   * - DR5
     - Resuming after the last valid record lost record k when k got SLVERR,
       k + 1 landed, and a reset came before the retry of k.
     - high
     - The host scans forward from its own consumer index and expected counter
       and resumes at the first slot that fails. Rewritten records are
       identical.
     - ``reset`` (SLVERR on k, OKAY on k + 1, reset, recovery)
   * - DR6
     - An all-zero block gave r_kk = 0 everywhere, CORDIC rotated by a fixed
       angle, the rank came out as Kb and angles were reported for an empty
       scene.
     - high
     - Absolute floor on r_kk, identity rotation for an exactly zero
       vectoring input, no angles at rank zero.
     - ``unit-qr`` rank-deficient bases, ``rank`` at the top level
   * - DR7
     - A self-test that fired while its bank was being reloaded raised a
       signature mismatch, which could stop every ring.
     - medium
     - The self-test waits for a VALID bank with no load queued, a load waits
       for a self-test in flight, and a poisoned self-test counts as skipped.
     - ``selftest`` (the timer expires during a reload of the self-test's
       bank, and there is no mismatch, the self-test stays pending and the
       rings run on)
   * - DR8
     - A plateau of width 3 or 4 gave 0/0 at its centre and the divider
       returned +0.5.
     - medium
     - Plateaus take their offset from the width and bypass the divider.
     - ``unit-peak`` plateaus of width 2, 3 and 4, at the edges too,
       ``fullscale`` (a plateau across the codebook)
   * - DR9
     - Only an admission credit of 4 meets both the throughput and the latency
       target, and the latency margin must also absorb write back-pressure.
     - medium
     - Credit reset value 4 with its derivation in the specification, a
       programmable fetch delay, a record FIFO of at least two records.
     - ``throughput`` (rate and worst latency with write back-pressure)
   * - DR10
     - A full-scale single source at N = 16 made r_00 four times full scale
       and overflowed the 20-bit CORDIC word.
     - medium
     - Three guard bits for B, identity columns at a quarter of full scale,
       saturating CORDIC outputs.
     - ``unit-qr`` full-scale single source at N = 16 and N = 8
   * - DR11
     - The match engine has no spare cycle, so a self-test pass, pipeline fill
       or a stalled score half shows up directly in the measured rate.
     - medium
     - Throughput measured record to record in steady state with the self-test
       off, next bank and Q half selected one job ahead, an assertion that the
       engine never idles while work is ready.
     - ``throughput`` and the match-engine idle assertion
   * - DR12
     - Samples of -32768 give products of 2^31, and 256 of them overflow the
       40-bit accumulator.
     - low
     - hd_cond saturates to plus or minus 32767.
     - ``fullscale`` (L x S = 256 of -32768)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At gap window 1, job 12 was poisoned at admission while snapshot 11
       was in flight. The commit of 11 cleared the skip count that job 12 had
       raised, so snapshot 13 and every later one was out of window.
     - high
     - The count of jobs poisoned before their fetch travels with the ring's
       next snapshot read and is added to the skip count just before that
       object's own check.
     - ``skip`` (poisoned job behind a fetch in flight)
   * - R2
     - Counters arriving as 12, 11, 13, 14 at window 1 accepted 11 in place of
       12 and then rejected every later object, with distance and limit
       growing together.
     - high
     - An object that fails only its counter check by a forward jump still
       moves the reference and clears the skip count.
     - ``skip`` (swapped snapshot objects)
   * - R3
     - In the safe state, stalled stages tripped their watchdogs, which stopped
       the engine's own alive counter.
     - medium
     - Watchdogs are held cleared in the safe state, and the own counter keeps
       counting there.
     - ``safe`` (jobs held in the safe state with a 2,000-cycle watchdog
       bound, with no watchdog firing and the own counter at its period for
       10,000 cycles)
   * - R4
     - A candidate that could not be admitted (a self-test waiting for an
       INVALID bank, a ring whose completion ring was full) blocked every
       lower-priority ring.
     - medium
     - Arbitration only among candidates that meet all their conditions.
     - ``admission`` (a full completion ring beside running rings) and
       ``selftest`` (a pending self-test on an INVALID bank beside running
       rings)
   * - R5
     - A relative rank test zeroed the Q^H row of a weak but real source, and
       the source vanished from the scores.
     - medium
     - Only the absolute floor zeroes a row. The relative fraction sets only
       the low-rank flag and the reported rank.
     - ``unit-qr`` case ``weak_column`` (row kept for a small relative r_kk)

Review of the QR word-length change
-----------------------------------

Widening the QR word by four bits (24-bit basis, residual and stored words)
changes the architecture, so the change was reviewed in the same way from the
requirements and the architecture description. Both findings held and the
architecture was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR13
     - A CORDIC data path widened from 32 to 36 bits (24-bit word, 2 guard
       and 10 fraction bits) lengthens the micro-rotation path, which already
       missed 450 MHz by 32 ps with 150 ps held back. A register added inside
       the micro-rotation loop lengthens the frame to 2 x 28 + 4 = 60 cycles,
       an initiation interval of 960 cycles (480 small).
     - high
     - Fewer internal fraction bits keep the adder near 32 bits, with the
       count confirmed by the stage error budget. Both sums are formed and
       selected by a registered direction bit, so the select is off the adder
       input. The stage is synthesized before the micro-rotation count is
       fixed.
     - ``make synth-unit UNIT=hd_qr`` and ``make synth`` (450 MHz with
       150 ps held back), ``unit-qr`` initiation interval check
   * - DR14
     - At 28 micro-rotations the QR latency grows by 256 cycles (128 small).
       In the small build at credit 4, a 433-cycle read, 85 cycles of verdict,
       hd_cond and hd_cov and 504 cycles of QR fill 1,022 of the 1,024-cycle
       credit window before any pipeline or hand-off cycle, so the match
       engine idles behind every slow read. The large build's throughput
       margin falls from about 270 to about 34 cycles, and a credit of 5
       breaks the 3,000-cycle latency.
     - high
     - The credit is derived again for the chosen micro-rotation count. The
       small build may take its own credit reset value (5). The large build
       keeps credit 4, which allows about 26 micro-rotations unless QR
       latency is cut elsewhere.
     - ``throughput`` on both builds at seeds 1 to 3 (2,000 jobs, reads of
       100 to 400 cycles, write back-pressure, at the target rate), and
       the large build's worst latency

Review of the release fixes and the second widening
---------------------------------------------------

The second widening of the basis and QR words (up to 28 bits) and the safety
changes (no new AXI address in the safe state, a bus timeout per transaction)
were reviewed from the requirements and the architecture description. All
four findings held and the architecture was fixed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR15
     - From idle, jobs A and B on two rings are admitted back to back with
       reads of 400 and 100 cycles. B cannot pass A, so B's latency is its
       front end, the QR latency and two match passes past its own last beat,
       about 2,950 cycles at the 24-bit array before write back-pressure and
       more with each added micro-rotation. The credit window bounds latency
       only when fetches are spaced.
     - high
     - The micro-rotation count is swept with the word width, and this case
       is measured. With 27-bit words and 24 micro-rotations it gave 3,023
       cycles (``make random-start/latency_pair-large``), so a fetch now
       starts only when its predicted match start lies within an admission
       window of 2,200 cycles (ADMIT_WINDOW), which brought it to 2,956
       cycles on the RTL of c9d20e2 with the throughput kept. With every
       record write also held 50 cycles (``latency_wbp``) that window gave
       3,007 cycles, so its reset value is now 2,100, which gives 2,856
       (``latency_pair``) and 2,908 (``latency_wbp``).
     - ``latency_pair`` (large build, reads of 400 and 100 cycles, write
       back-pressure)
   * - DR16
     - A record write's AW is accepted and beat 0 waits for WREADY when the
       safe state begins. A rule of "no handshake begins" leaves WLAST unsent,
       so no B returns, the interconnect stalls other managers' writes and the
       engine reset waits forever.
     - high
     - In the safe state no new AR or AW is presented. A valid already high
       stays until accepted, every accepted AW sends all its W beats, and R
       and B stay ready.
     - ``safe_entry_write`` and ``safe_entry_read`` (safe state at each cycle
       of a back-pressured record write and of a held AR, then an engine reset
       and one record per job), with the testbench's bus protocol assertions
   * - DR17
     - A target that holds ARREADY or AWREADY low for good leaves nothing
       outstanding, so an age count kept on outstanding transactions never
       runs. Every ring stalls until a stage watchdog fires, which also stops
       the own alive counter, so the safety manager sees an engine hang
       instead of a bus fault.
     - medium
     - Each read is aged from its ARVALID to its last R beat, and each write
       from its AWVALID or first WVALID to its B.
     - ``bus_timeout`` (held read response, held write response, ARREADY,
       AWREADY and WREADY low in turn, own counter running)
   * - DR18
     - Choosing the smallest width with zero offset misses on three tuning
       seeds favours a lucky pass. A width that averages 0.3 misses per run
       passes three seeds with probability 0.41 and then misses a held-out
       seed with probability 0.45.
     - medium
     - The smallest width and micro-rotation count whose worst offset error
       on the tuning seeds stays under 0.025 grid step, half the target.
     - ``accuracy`` at held-out seeds 4 and 5 of both builds, run once after
       the widths were fixed

Findings from reading the RTL
-----------------------------

These faults were found by reading the RTL against the specification, not by
a failing test. Each was fixed and got its test.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RD1
     - Codebook reads still in the decoder stages of hd_cb at the engine clear
       were dropped, so ECC_CORR, ECC_UNCORR and ECC_LAST missed up to three
       reads, and an uncorrectable word among them left its bank VALID.
     - medium
     - The engine clear also waits for an idle output of hd_cb.
     - ``unit-front`` (clear during flipped reads), ``ecc_drain``,
       ``review_cb_drain``
   * - RD2
     - A descriptor prefetch granted in the cycle in which a DESC_BASE write
       completed still read from the old base.
     - low
     - DESC_BASE_LO and DESC_BASE_HI are refused while the ring is enabled or
       has a descriptor read outstanding.
     - ``meet_descbase``, ``unit-jobs``
   * - RD3
     - ARVALID could first rise in the first cycle of the safe state, because
       the read was issued on a decision of the cycle of the event.
     - medium
     - hd_axi issues no new address on the safety unit's enter condition, in
       the cycle before the safe state.
     - ``review_safe_accept`` (which fails on a copy that issues on the enter
       condition, where ``safe_entry_read`` and ``safe_entry_write`` passed
       on that copy before their sweeps), ``unit-axi``, the bus protocol
       checker of the testbench
   * - RD4
     - After a stage-watchdog hang the own alive counter stayed held when the
       stage moved again, until an engine reset, which the specification did
       not state.
     - low
     - The specification holds the counter while the hang lasts, and the
       counter resumes one period after the stages move.
     - ``own_alive_hang``, ``unit-safety``

Review of the MVDR beam weights
-------------------------------

The MVDR section of the architecture was reviewed in the same way, from the
requirements and the architecture description. All five findings held, and
the architecture and the specification were fixed. The tests and runs named
in the last column ran on the RTL of the feature and passed in both builds
(``.ci/run`` on 861af25, which the README gives).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR19
     - Weights jobs 7, 8 and 9 run in a row and job 7 fails its snapshot CRC,
       so no factor exists for it. A rule that drops "the factor of a
       poisoned token" discards job 8's factor, so job 8's record carries job
       9's weights under a valid CRC and job 9 waits for ever. A job with no
       peaks leaves its factor behind and shifts every later pairing the other
       way.
     - high
     - hd_qr emits exactly one factor entry per weights token, an empty one
       when it ran no pass, tagged with the job's sequence number. hd_mvdr
       pops one entry per weights token and asserts the tag.
     - ``mvdr_poison`` (jobs poisoned at admission, at the snapshot check,
       in the match pass by a double-bit error and a job with no peaks,
       between good jobs, every record's weights checked against its own
       scene), ``hd_fv_mvdr`` (pairing proof and its SVA), ``unit-qr`` (empty factor), ``unit-mvdr`` (poisoned, peakless
       and empty entries)
   * - DR20
     - A weights job whose match pass meets a double-bit error is poisoned and
       needs no fetch, so a bank count that drops "after the fetch" never
       drops. The reload of that bank then waits for ever, the bank stays
       INVALID and a self-test on it stays pending. Jobs with no peaks and
       singular jobs leak the count in the same way.
     - high
     - The count drops exactly once, where hd_mvdr decides (fetch done or none
       needed). Every count is zero whenever the pipeline is empty, which is
       asserted, and the engine clear clears the counts.
     - ``mvdr_poison`` (a double-bit flip in a weights job's pass followed by a
       reload of the bank), ``mvdr_ecc`` (a double-bit flip in a fetched word
       followed by a reload and a self-test with WEIGHTS on the bank),
       ``mvdr_singular`` (peakless and singular jobs followed by a reload), ``unit-mvdr``
       (release checker), ``unit-front`` (both decrement ports in one cycle)
   * - DR21
     - An all-zero block gives R_l = 0, so every boundary vectoring sees zero
       and applies the identity, no processor takes its first row, and all 16
       rows leave sweep 1 into a buffer for 8. With one source at 30 dB the
       noise u_kk are about 2^-12 of u_00, so the relative rank test zeroes 15
       of 16 Q^H rows and w collapses onto one channel with no flag.
     - high
     - Row counts of an MVDR pass are fixed by position. The first row of a
       pass is stored whatever its value and exactly N - P rows recirculate,
       which is asserted. MVDR passes run no relative rank test and zero no
       Q^H row, and the singular test is hd_mvdr's, on RANK_FLOOR.
     - ``unit-qr`` (MVDR pass of an all-zero, a rank-one and a one-source
       30 dB R_l at N = P, P + 1 and 2P against the model),
       ``mvdr_singular`` (a zero channel and an all-zero block give the
       singular or none status and no X)
   * - DR22
     - The host sets WEIGHTS on a live ring of 32 slots of 64 bytes. Job 9's
       record goes to the base plus 9 x 512, outside the ring, with a valid
       CRC, or jobs already in flight land at the new stride and the recovery
       scan stops at them.
     - medium
     - WEIGHTS changes only while the ring is disabled and idle, and any other
       write that would change it is refused whole and reported. The slot
       size travels in the token.
     - ``mvdr_weights_reg`` (WEIGHTS written on an enabled ring with jobs in
       flight and in the write that disables the ring, records at the old
       stride), ``unit-jobs`` (refusal cases)
   * - DR23
     - With load_frac = 0, FB off, four sources at 30 dB, L = 32 and N = 16,
       the largest diagonal is about 4,001 sigma^2 and the smallest eigenvalue
       about 0.086 sigma^2. Scaled to the 27-bit word, lambda_min is about 90
       LSB, and the rounding of R_l alone (about 3.3 LSB) moves w by several
       percent, beyond any width inside hd_mvdr. Dividing by Re(a^H z) also
       leaves abs(w^H a - 1) equal to the rounding's imaginary part.
     - medium
     - An error budget of the whole MVDR chain in the emulation before the
       widths are frozen. The 1% target holds for load_frac of 1 and up (d at
       least trace / 65,536), and the error at load_frac = 0 is measured and
       stated with no target. w = z / (a^H z) with the complex divisor.
     - The MVDR error budget over 2,000 scenes of each build with load_frac
       from 1 up, a second run at load_frac = 0 reported,
       ``mvdr_accuracy`` and ``mvdr_accuracy0`` on the RTL (200 scenes a
       build), and the distortionless check on every
       vector

The QR occupancy of a weights job (about 1,200 to 1,460 cycles against
1,536), the three new memory sizes, the record lengths of 336 bytes (large)
and 172 bytes (small), and a DoA job behind a weights job in the 1:3 mix,
which is not delayed in hd_mvdr, were also checked and showed no fault.
