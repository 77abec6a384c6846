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
   * - Layout sign-off (``make pnr``), small build
     - The small build whole has no layout sign-off. Its third layout, from
       ad62098 with the score RAMs' pin edges aligned to the M5 tracks and
       the rows in front of them cut, routed every net with no DRC violation,
       with setup slack +287 ps (WC) and +1,089 ps (BC) and hold slack +50 ps
       and +19 ps. The equivalence proof of that routed netlist gave no
       verdict in two runs of 34 and 39 minutes, both stopped before their
       budget ran out, and the first layout's proof gave none in 47 minutes.
       The layout is also of the RTL before the last fixes of hd_jobs, hd_cb,
       hd_alive, hd_axi and hd_e2e. The small build's units are now kept
       apart through synthesis and layout and proved one at a time. The
       first layout on that path routed clean, but eight of its twelve
       proofs were refused, because dead logic removal left unread output
       bits of the units undriven. The flow now holds those drivers, but no
       layout of the small build has run with it (``syn/README.rst``). The second layout failed
       detailed routing at the pins of a score RAM, which the third layout's
       cure mends (``syn/README.rst``). Every unit of the large build passed
       on the RTL of its layout, but the units changed since then (hd_jobs,
       hd_axi, hd_e2e, hd_cb, hd_match, hd_safety, hd_alive, hd_qr and
       hd_cov) were not laid out again on the RTL of this version.
   * - Synthesis of the small build with its units kept apart (``make synth``)
     - With its units kept as modules for the proof, the small build misses
       the estimate by 43 ps on the gain correction of hd_qr, inside the
       150 ps held back for wires, on the RTL of 58ac3b5. Built flat it met
       the clock by 31 ps. Not run again on the RTL of this version.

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
       from a random start state. The unit testbenches run there by hand only.
       Every top-level test of both builds passed from X except the listed
       ``accuracy`` runs, with the measurement tests at 2,000 jobs, on the
       RTL before the tests and fixes of the ``meet_*``, ``review_*`` and
       ``random_full`` groups, and no unknown value reached a control output,
       an accepted AXI or APB beat or a completed read. ``make
       test-random-start`` was not run on that RTL. The team simulator did
       not report a design assertion that Verilator reported (the watchdog
       count bound, since rewritten), so a pass there does not show that
       every assertion held.
   * - Gate-level test
     - ``make gate`` runs ``frame``, ``smoke``, ``reset``, ``e2e``,
       ``alive``, ``safe`` and the eleven ``ctrl_*`` tests on the small
       build's netlist, outside CI, and all 17 passed on the netlist of the
       RTL before the ``meet_*`` and ``review_*`` fixes. It leaves out the
       design's assertions, the formal checkers bound into the units and the
       codebook backdoor, so ``reload``, ``selftest`` and ``corner`` cannot run
       on the netlist, and the other top-level tests were not run there. The
       large build's netlist is not simulated.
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
     - Synthesis figures are estimates before layout. With 150 ps held back
       for wires, the whole builds meet 450 MHz by 31 ps (small) and 3 ps
       (large) on the RTL before the 27-bit QR word, and hd_qr alone by
       47 ps and hd_cov by 1 ps with it (``make synth``, ``make
       synth-unit``). Synthesis trades spare time for area, so these
       say that the clock is met and little about margin, and its estimate
       moves by tens of picoseconds with changes elsewhere in the design.
       The adders on the latest paths (micro-rotations, the complex sums,
       lane tree and accumulators of hd_match) are built from a split adder
       cell because a plain sum of that width became one ripple chain.
   * - 27-bit QR word
     - The layouts of hd_qr and hd_cov are of the 24-bit RTL, the whole
       builds were not synthesized with it, and hd_cov meets 450 MHz in
       synthesis by 1 ps. Its top-level tests ran in Verilator (``.ci/run``)
       and from a random start state in the team simulator, but not
       four-state from X. In the emulation the worst offset error of one
       word varies by up to a factor of two between neighbouring
       micro-rotation counts, so the margin to 0.05 step rests on six tuning
       runs and four held-out runs.
   * - hd_e2e verdict
     - The verdict comes 7 cycles after an object's last beat, against 5 in the
       planned cycle budget, because it waits for the object's landing
       words.
       The large-build latency still meets its target.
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
       builds run exactly at their targets with no margin: 256.000 (small)
       and 512.000 (large) cycles per record at seeds 1 to 3 (``make test``,
       test ``throughput``, and ``make throughput SEED=2`` and ``SEED=3``). Any stall
       of the match engine shows directly in the rate.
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
   * - Safe-state issue path
     - hd_axi stops issuing in the cycle before the safe state on the enter
       condition of hd_safety, which is combinational from the fault inputs
       of hd_safety to the issue enables of hd_axi. Synthesis of the whole
       design was not run on this RTL, so the slack of that path is not
       known.
   * - Admission window
     - The match backlog that holds a fetch back is a prediction: every job
       is taken to need the configured front-end fill, and the backlog falls
       by one every cycle whether or not the match engine moves. A match
       engine held up by write back-pressure is therefore not seen, and only
       the credit bounds the latency then. In ``latency_pair`` the window
       leaves 44 cycles of the 3,000-cycle target (2,956 at worst, team
       simulator, seed 1).
   * - Bus timeout stamp
     - The unit test crosses one wrap of the 24-bit stamp. An age spanning
       two wraps (more than 2^24 cycles), where the wrap count saturates, is
       covered by reasoning only, because no test runs that long.
