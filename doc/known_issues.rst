Known issues
============

This is the one list of failing tests, missed targets, features not built
yet and weaknesses found by reasoning or by a probe. A test named in the
first column of the first table still runs in ``make test`` and is reported,
but does not fail the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``accuracy-small``
     - Misses the accuracy target (below). The test stays in and fails.
   * - ``accuracy-large``
     - Misses the accuracy target (below). The test stays in and fails.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Best figure and reason
   * - Accuracy, peak indices in 99% of qualifying scenes
     - 972 of 1,028 qualifying scenes (94.6%) in the small build and 662 of 704
       (94.0%) in the large build at seed 1, and 97.2% and 94.5% at seed 2
       (``make test``, tests ``accuracy-small`` and ``accuracy-large``). Two attempts were made. The first
       rounded every requantization in hd_cov, hd_qr, hd_match and hd_peak,
       ran the QR array at 20 micro-rotations with ten fraction bits and a
       24-bit gain constant, and took it off its global stall. The second made
       the floating-point model zero the Q^H row of a column below RANK_FLOOR,
       as the specification orders, instead of leaving the column out of the
       QR, and set RANK_FLOOR from the rounding residue of a dependent column
       (0x20). The miss classes of the numeric section of the
       microarchitecture (``dv/scripts/hd_classify.py``) show that the rest
       comes from the 20-bit words of the basis and of the QR array. A column
       with r_kk near the floor keeps six or seven significant bits, so the
       scores near a peak move by tenths of a percent, while two codewords at
       a peak often differ by less. The stage error budget
       (``dv/scripts/hd_errbudget.py``) expects basis and QR words four bits
       wider, with 28 micro-rotations, to leave 0.2% (small) and 0.6% (large)
       misses. The requirements fix the CORDIC word at 20 bits, so this is not
       done. A floor of 0x400 would also meet the target, but the floor is set
       from its own purpose and never from an accuracy result.
   * - Accuracy, offsets within 0.05 grid step
     - 2,818 of 3,026 matched peaks (93.1%) in the small build and 2,656 of
       2,769 (95.9%) in the large build at seed 1, and 93.9% and 95.6% at
       seed 2, same runs. The causes are those of the index misses.
   * - Timing with room for wires
     - ``make synth-unit UNIT=hd_qr`` misses 450 MHz by 32 ps with 150 ps of
       the period held back for wires and clock skew (``syn/hd_doa.sdc``), so
       it has 118 ps of that room. Two attempts were made (the global stall
       is gone, and the half-turn stage of the Givens pipelines was dropped).
       The critical path is one CORDIC micro-rotation, its direction select
       and a 32-bit add. With the same room (``make synth``) the large build
       whole misses by 105 ps on that path, and the small build whole misses
       by 10 ps on the first adder stage after the multipliers of hd_match.
       Every other unit meets it.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Layout
     - ``make pnr`` (place and route at both corners, equivalence of the
       routed netlists, gate-level simulation from X) has not been run.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Where
     - Weakness
   * - Team simulator
     - ``make test-4state`` runs the top-level tests in the team simulator
       from a random start state, outside CI. There ``reset`` fails on both
       builds, although every testbench check passes: design assertions fire
       in hd_secded_dec, hd_qr and (large build) hd_qr_proc after the first
       engine reset. Verilator passes the same test. The unit testbenches run
       in the team simulator by hand only.
   * - Planted faults
     - Row M22 is waived with its reason in ``dv/mutants/waived.tsv``. The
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
     - Synthesis figures are estimates before layout. Hold is not timed. The
       unit figures with 150 ps held back are 0 to 17 ps for hd_jobs, hd_e2e,
       hd_cov, hd_peak, hd_cond, hd_axi, hd_match and hd_alive, so layout may
       still miss in those units. Synthesis gives the same result for the same
       RTL, but its estimate moves by tens of picoseconds with changes
       elsewhere in the design. Registering the alive inputs moved the small
       build from +33 to -10 ps and the large build from -92 to -105 ps, on
       paths in hd_match and hd_qr that the change does not touch.
   * - hd_e2e verdict
     - The verdict comes 7 cycles after an object's last beat, against 5 in the
       architecture's budget, because it waits for the object's landing words.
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
       it. Stray beats are also reported during an engine-reset drain and in
       the safe state.
   * - Throughput margin
     - The small build's throughput has little margin. An intermediate
       version of the QR array gave 256.11 to 256.16 cycles per record at
       seeds 1 to 3, and the current one gives 256.000 at seed 1.
