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
     - 978 of 1,052 qualifying scenes (93.0%) in the small build and 717 of
       803 (89.3%) in the large build, over 2,000 scenes at seed 1
       (``make test``, tests ``accuracy-small`` and ``accuracy-large``). Two
       attempts were made in hd_qr: the identity rotation now applies only to
       a zero vectoring input, and the CORDIC carries six fraction bits
       inside. Most remaining misses are peaks that lie near the midpoint of
       two codewords, where the two scores differ by far less than 0.5 dB
       although the peak leads the next candidate peak by more. A
       floating-point QR of the design's own basis still misses 42 of the 74
       small-build scenes, so the basis quantization to 17 bits accounts for
       more than half of the misses and the 20-bit QR cells for the rest.
   * - Accuracy, offsets within 0.05 grid step
     - 2,849 of 3,041 matched peaks (93.7%) in the small build and 2,913 of
       3,055 (95.4%) in the large build, same runs. A Givens QR with exact
       angles and outputs rounded to 20 bits gives the same misses, and 22
       bits would remove most of them.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Feature
     - State
   * - Self-test
     - The periodic known-answer self-test job, its timer, signature compare
       and fault sources 18 and 19 are not built. Stream 9 and its registers
       exist. Design-review finding DR7 has no test yet.
   * - SECDED
     - Codebook words carry 32 reserved check bits that are written as zero
       and never checked, so ECC sources 10 and 11 never fire and the
       bit-flip backdoor has no test at the top level.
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
   * - Planted faults
     - Rows M18 and M22 are waived with their reasons in
       ``dv/mutants/waived.tsv``. M18 is a real fault that only a four-state
       simulation of ``unit-front`` shows. The equivalence proof of M07 in the
       large build did not finish within an hour and only the small-build
       proof runs in CI.
   * - Formal proofs
     - The CRC lemma of hd_e2e is proved for one object on one stream to a
       depth of 10 cycles, and the verdict proof (depth 12) assumes it for
       interleaved streams. The CRC cell is proved for 4 to 16 bytes only,
       which covers the small build. The hd_jobs proofs use free register and
       descriptor inputs and reach a depth of 20 cycles, which covers only
       the first jobs of each ring.
   * - Coverage
     - Line and branch coverage of the RTL from the small build's top-level
       tests (``make coverage``) is 97.3% of lines and 93.0% of branches. It is not
       part of CI, the large build is not measured and the
       test plan has no cover points yet.
   * - Timing
     - Synthesis meets 450 MHz by estimates of 10 ps (small build whole), 43 ps
       (large build whole) and 0 ps (hd_qr alone) (``make synth``, ``make
       synth-unit UNIT=hd_qr``). These are pre-layout figures. Hold is not
       timed.
   * - hd_e2e verdict
     - The verdict comes 7 cycles after an object's last beat, against 5 in the
       architecture's budget, because it waits for the object's landing words.
       The large-build latency still meets its target.
   * - hd_cond slot hold
     - hd_cond keeps its staging slot until its last second-pass read, about
       360 cycles per job in the large build against 64 to 128 in the budget.
       Both throughput targets are met with two slots.
   * - Design checks
     - The design check warns that reads in hd_e2e, hd_cov, hd_fifo and the
       RAM wrapper can index past the end of an array. The indices come from
       fields that never take those values, but a netlist would read any value
       there.
   * - AXI read table
     - An entry is made when an AR is loaded, before its handshake, so a stray
       R beat on that ID in between would be taken as real. The rule that
       ``rst_ni`` also resets the fabric path covers the only way such a beat
       can appear.
   * - Ring positions
     - DESC_CONS must only be written while RING_STATUS.IDLE is set. A write
       with jobs of the ring still in flight leaves CPL_PROD tracking wrong.
   * - Team simulator
     - The unit testbenches run in the team simulator by hand only. ``make
       test`` uses Verilator, and ``make test-poppy`` runs the top-level tests
       in the team simulator outside CI.
