Known issues
============

This is the one list of failing tests, missed targets, features not built
yet and weaknesses found by reasoning or by a probe. A test named in the
table of failing tests still runs in ``make test`` and is reported, but does
not fail the run.

Failing tests
-------------

No test of ``make test`` is known to fail on this version. A failing test is
listed here in a table of its name (``NAME-BUILD``) and its reason.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Best figure and reason
   * - Synthesis of the small build with its units kept apart (``make synth``)
     - With its units kept as modules for the proof, the small build misses
       the estimate with 150 ps held back for wires by 63 ps on the products
       of hd_match (RTL of 781b6f6), and earlier by 43 ps on the gain
       correction of hd_qr (RTL of 58ac3b5). The same products meet the
       estimate by 9 ps in hd_match alone, and the large build whole meets it
       by 3 ps. The miss lies inside the 150 ps held back, and the small
       build's layout meets setup with +197 ps at WC on the routed wires
       (``syn/README.rst``).
   * - Synthesis of hd_mvdr alone (``make synth-unit UNIT=hd_mvdr``)
     - The MVDR unit misses 450 MHz by 16 ps in synthesis of the unit
       alone, on the lane's 28 x 19 multiplier, while a lane alone meets it by
       20 ps. A split of the multiplier over two stages missed by 59 ps and
       was not kept. One run had its latest path in the 35-bit divider of a
       lane. The closure of the MVDR weights (synthesis and layout of both
       builds) has not been done, and no other unit was synthesized again.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Codeword fetch beside a pass
     - hd_match serves a codeword fetch of hd_mvdr only between two passes,
       never beside a pass on another bank, because that needs a second read
       port and decoders in hd_cb and two ECC events in one cycle. A fetch
       waits for at most the pass under way (511 cycles in the large build).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Where
     - Weakness
   * - Team simulator
     - ``make test-x`` and ``make test-random-start`` run the top-level
       tests in the team simulator outside CI, four-state from X and two-state
       from a random start state, and every top-level test of both builds
       passed in both on the RTL of 781b6f6, with the measurement tests at
       2,000 jobs. The tests added after that run (``latency_wbp``,
       ``review_safe_accept``, ``review_bus_bound``, ``review_desc_drop``)
       and the sweeps added to ``safe_entry_write``, ``safe_entry_read``,
       ``ecc_drain`` and five ``meet_*`` tests ran there test by test, not in
       a whole run of either target. The unit testbenches run there by hand
       only. The team simulator did not report a design assertion that
       Verilator reported (the watchdog count bound, since rewritten), so a
       pass there does not show that every assertion held.
   * - Gate-level test
     - ``make gate`` runs ``frame``, ``smoke``, ``reset``, ``e2e``,
       ``alive``, ``safe`` and the eleven ``ctrl_*`` tests on the small
       build's netlist, outside CI, and all 17 passed on the netlist of
       781b6f6. It leaves out the design's assertions, the formal checkers
       bound into the units and the codebook backdoor, so ``reload``,
       ``selftest`` and ``corner`` cannot run on the netlist, and the other
       top-level tests were not run there. The large build's netlist is not
       simulated.
   * - Planted faults
     - Rows M22 and M39 are waived with their reasons in
       ``dv/mutants/waived.tsv``, the most the table allows. Both are
       equivalent at the ports of hd_qr in two-state simulation, and eqy
       proves all of M39's processor but the mutated register, because the
       masking runs through the CORDIC pipeline and the stored row. In four
       states the phantom element of M39 would carry unknown data. The
       equivalence proof of M07 in the large build did not finish within an
       hour and only the small-build proof runs in CI.
   * - Formal proofs
     - The CRC lemma of hd_e2e is proved for one object on one stream to a
       depth of 10 cycles, and the verdict proof (depth 12) assumes it for
       interleaved streams. The CRC cell is proved for 4 to 16 bytes only,
       which covers the small build. The hd_jobs order proofs are bounded:
       two wraps of one ring of two entries at a time (30 cycles), and all
       four rings for 20 cycles. An unbounded proof did not converge.
   * - Timing
     - Synthesis figures are estimates before layout. Synthesis trades spare
       time for area, so a slack of a few picoseconds says that the clock is
       met and little about margin, and its estimate moves by tens of
       picoseconds with changes elsewhere in the design. hd_cov meets it by
       1 ps and hd_jobs by 0 ps alone (``make synth-unit``). The adders on
       the latest paths (micro-rotations, the complex sums, lane tree and
       accumulators of hd_match) are built from a split adder cell because a
       plain sum of that width became one ripple chain.
   * - Cross-unit paths
     - hd_axi stops issuing on the enter condition of hd_safety, which is
       combinational from the fault inputs of hd_safety to the issue enables
       of hd_axi, and the idle output of hd_cb is combinational into the
       engine-reset state of hd_jobs. The unit-by-unit layouts of the large
       build do not time them. Synthesis of the large build whole (RTL of
       781b6f6) gave them +283 ps and +1,313 ps with ideal clocks, and the
       small build's layout times them with its routed wires.
   * - 27-bit QR word
     - In the emulation the worst offset error of one word varies by up to a
       factor of two between neighbouring micro-rotation counts, so the
       margin to 0.05 step rests on six tuning runs and four held-out runs.
   * - RANK_FLOOR reset value
     - RANK_FLOOR resets to 0x40, twice the largest rounding residue (22)
       that a search of the array's bit-exact model found in an exactly
       dependent column, rounded up (rank floor in the datapath section of
       the interface specification). The bound covers columns whose
       coefficients on the independent columns before them have moduli
       summing to at most 2. A column that depends on them through larger
       coefficients leaves more residue, 82 for sums up to 16 in a shorter
       search at N = 16, and it is then kept with no low-rank flag. The
       search samples the bases and is not exhaustive. The QR unit test of
       both builds passes at seeds 1 to 5 (``bash dv/unit/qr/run.sh BUILD
       SEED``) with the worst searched bases as directed cases, and the host
       can raise the floor.
   * - MVDR pass below the floor
     - A boundary vectoring of the QR array whose input lies below
       RANK_FLOOR applies the identity rotation, also on the first row of an
       MVDR pass. That row is then not rotated into the processor's stored
       row, so u_kk and that Q^H row stay zero, where the architecture has the
       processor take the first row whatever its value. The row counts stay
       fixed by position (asserted), and u_kk = 0 makes R_l singular by
       hd_mvdr's rule whenever RANK_FLOOR is above zero, so no weights are
       computed from such a factor. With RANK_FLOOR = 0 an all-zero R_l gives
       the weight status ok with zero weights and an exponent of -128. Found
       by the numeric model (``qr_model.mvdr_pass`` of an all-zero matrix).
   * - Formal proof of hd_mvdr
     - The pairing proof of hd_mvdr (``hd_fv_mvdr``) runs with the solver
       replaced by a stand-in that follows its control order, the singular
       test cut and the RAM data free, and with tags counting modulo 4
       instead of 16, because pdr did not finish within 600 processor seconds
       with the real sequencer or 16 tags. That the real solver follows the
       stand-in's order is not proved. The same property runs as SVA in the
       hd_mvdr unit testbench and the top-level testbench.
   * - Weights accuracy
     - The 2,000-scene figures of the weights (at least 99% within 1% of the
       float model, distortionless response) come from the emulation of the
       whole MVDR chain (``python3 dv/scripts/hd_mvdr.py budget``), which the
       RTL matches bit for bit in the unit tests. The top-level accuracy runs
       of the weights (``mvdr_accuracy``, ``mvdr_accuracy0``) check 200
       scenes per build in ``make test``, because the expected weights take
       about a second a scene in the emulation.
   * - Admission of weights jobs
     - The QR time that admission predicts for a weights job is a constant
       of the build's largest N (1,480 cycles large, 680 small), chosen to
       cover the occupancy that the QR unit test measures (1,424 and 674). A
       weights job with a smaller N is predicted at the same time, which
       spaces its fetches more than needed.
   * - hd_cov waiting for the matrix buffer
     - hd_cov shows busy with no movement while a weights job waits for
       hd_qr to release the matrix buffer, so a WATCHDOG bound below the
       array's time for one weights job could trip its stage watchdog.
   * - House rules
     - Some flags of hd_cov's pipeline are not reset (valid bits that are
       reset qualify them, and the four-state runs on the RTL of 781b6f6
       showed no unknown value). This was found by reading and not changed.
       The literal widths of hd_cov, hd_qr_shadow, hd_axi_age and the job,
       check, record, self-test and inbound checker units of the same
       finding now have names.
   * - hd_e2e verdict
     - The verdict comes 7 cycles after an object's last beat, against 5 in the
       planned cycle budget, because it waits for the object's landing
       words. The large-build latency still meets its target.
   * - hd_cond slot hold
     - hd_cond keeps its staging slot until its last second-pass read, about
       360 cycles per job in the large build against 64 to 128 in the budget.
       Both throughput targets are met with two slots.
   * - AXI stray beats
     - An R beat with a wrong RLAST on an outstanding burst is reported as
       stray but still delivered to its object, which then fails its checks.
       A stray B response on a ring whose oldest write has already completed
       its last W beat cannot be told from the real response and is taken as
       it. If the real response then fails, that record is missing from its
       slot, and the host's scan finds it, because the slot fails its CRC or
       counter check. Stray beats are also reported during an engine-reset
       drain and in the safe state.
   * - Throughput margin
     - The match engine is busy every cycle at the target sizes, so both
       builds run exactly at their targets with no margin: 256.0000 to
       256.0001 (small) and 511.9999 to 512.0001 (large) cycles per record at
       seeds 1 to 3 (test ``throughput``). Any stall of the match engine shows
       directly in the rate.
   * - Random test
     - ``random`` and ``random_full`` check angles only of jobs whose scene
       has a model expectation. ``random_full`` runs the self-test on bank 0
       only, so a self-test that meets a reload of its bank is left to
       ``selftest``. A hidden counter, data ID or length fault is caught
       object by object only when the fault pair is idle at the header beat
       and the object's other fault shows more than 32 cycles later, and
       otherwise by the sticky status of its round.
   * - Records after a ring stops
     - A record that had passed assembly when its ring's write retries ran
       out is still written after STOPPED is set. It is the record that the
       host's recovery scan writes again, bit for bit, so nothing is lost or
       duplicated, but the slot is written once more than the specification's
       description of a stopped ring suggests.
   * - RING_SIZE and DESC_BASE refusal
     - A RING_SIZE or DESC_BASE write is refused while a granted descriptor
       read of the ring is outstanding, also one that a DESC_CONS write has
       dropped. RING_STATUS shows such a read only once its descriptor lands,
       and a dropped read not at all, so the host learns of it from the
       refusal.
   * - Admission window
     - The match backlog that holds a fetch back is a prediction: every job
       is taken to need the configured front-end fill, and the backlog falls
       by one every cycle whether or not the match engine moves. A match
       engine held up by write back-pressure is therefore not seen, and only
       the credit bounds the latency then. With the window's reset value of
       2,100 cycles the latency is at most 2,856 cycles in ``latency_pair``
       and 2,908 in ``latency_wbp``, whose record writes are each held 50
       cycles (team simulator, seed 1). At most four record writes wait for
       their B responses over all rings, so B responses later than about
       2,000 cycles hold later records back (18,356 cycles at 6,000-cycle
       B responses, ``latency_wbp`` with ``+RESPONSE_DELAY``).
