Known issues
============

Each line is a feature not built yet, a target not met, or a test that fails, with its reason. Tests listed in ``dv/known_failures.txt`` run in CI but do not fail it, and the test summary counts them as known failures.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - Hard bit allowance and coder allowance in stage 2
     - not built
     - Rate control sets the QG QPs and passes H.265's per-CTU limit as the allowance, but stage 2 neither charges the bit bound nor counts the coder's cycles, so no residual is dropped. A frame can pass its cap, and a CTU coded at its reserve (SAO off) never occurs.
   * - ``test-top-rc-tight-416x240``, ``test-top-rc-tight-200x120`` and ``test-top-rc-tight-nxn``
     - failing tests, listed in ``dv/known_failures.txt``
     - Their caps lie below the size at the highest QP that rate control may pick, so only the hard bit allowance can hold them.
   * - Frame sizes within 5% of target
     - target missed
     - Over the 48 frames of ``make test-top-frame-sizes`` (two passes, job QP 32, measured before the same-depth decision was merged), 26 miss 5% and none passes its cap. Frames of four CTUs or more are within 5% (416x240 within 1.4%), but frames of one or two CTUs miss by up to 16% (mandelbrot 100x58 P010 at the QP 36 target, -15.9%), because one correction with a fixed slope cannot follow content whose size changes at another rate per QP. Noise frames come out 34% to 63% under target, because the coder floor holds them at the job QP plus 12. A single-pass frame (more CTUs than ``JOB_QP.TWO_PASS``) missed by 17.4% in ``test-top-rc-one-pass``.
   * - Rate-control ratios
     - differs from the architecture
     - The architecture names a reciprocal table for the ratios. jr_rc takes every ratio as a difference of log2 values from a table instead, which also needs no divider (algorithm document, Rate control).
   * - Early termination, the transform-skip trial and the work limit in stage 2
     - not built
     - Their rules are fixed in the algorithm document and the model implements them as options. The work limit planned with today's TU latencies (chain constant 4,111 cycles) cuts every full CTU to one candidate per PU, which the model measures at 9.89% BD-rate, so it waits for the latency targets. The exact stop saves rate and comparison work but no datapath cycles.
   * - Stage-2 cycles with the full decision
     - target missed
     - With same-depth references every PU waits for the decision of the PU before it, and the four levels are not interleaved yet, so a decided CTU takes 19,400 to 22,500 stage-2 cycles against the 6,400 target (``make test-top-decision-64`` and the other decision tests, per-CTU figures in ``build/tb/report-*.txt``). The first build, on source references, took up to 8,893.
   * - ``test-top-decision-all4x4``, ``-all4x4-c4``, ``-all8x8``, ``-all8x8-c4``, ``-all4x4-ts``, ``-all4x4-ts-c4``, ``-cutoff`` and ``-seeds``, and ``test-top-cycle-targets-decision``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to 6,400 stage-2 cycles and fail on the miss above. Their comparisons with the model and the decoder pass.
   * - BD-rate at most 3.0% against the exhaustive 35-mode full RDO
     - target missed
     - No measured set reaches 3.0% (algorithm document, Measured choices). The adopted set, same-depth references alone, measured 5.05% (YUV 6:1:1) with ``make model-bdrate``, down from 7.72% for the first build. The best set, with the missing most probable modes added as candidates, measured 4.12%, but it does not fit a work limit planned from data alone. These figures were taken before SAO was built. With SAO, the adopted set measures 4.89%.
   * - TU latency of the transform path
     - target missed
     - ``make test-unit-xfm`` measures 13, 34, 82 and 274 cycles for 4x4 to 32x32 from the first block into jr_xfm to the last residual out of jr_itx, against whole-TU budgets of 16, 28, 70 and 230 with prediction and reconstruction. Exact sign hiding holds a TU until its last group is quantized, and the inverse transform needs every group before its first block, so the waits alone are 4G - 4 cycles for a TU of G groups. 32x32 cannot reach 230 at 16 samples a cycle. An 8x8 path like the direct 4x4 one is not built.
   * - Coder cycles per CTU
     - target missed
     - The coder spends 7,972 cycles on the single CTU of ``make test-top-frame-basic`` (10,359 bins) against the 6,400 target. Where the time goes has not been measured, and the coder allowance that bounds it is not built.
   * - ``test-top-cycle-targets-rough``
     - failing test, listed in ``dv/known_failures.txt``
     - It holds the coder to 6,400 cycles per CTU and fails on the miss above.
   * - Stage 3 on one CTU
     - not built
     - The coder still lags the loop filter by a CTU, and the stage-3 count from the loop filter's start to the coder's last bin is not formed. The loop filter's own cycles are measured at the top level (1,600 to 2,600 per CTU, write-back stalls included).
   * - SAO decision point
     - weakness
     - The loop filter hands the SAO parameters to the coder at most 1,180 cycles after it accepts a CTU, within the specified D_max of 1,200 but above the aim of about 1,000 (loading 419, deblocking 400, statistics and decision 360).
   * - Byte-limited dependent slice segments and the slice-start context load
     - not built
     - The coder always starts independent segments, and a slice start stalls it for about 35 cycles while the contexts are initialised.
   * - Clock enables in at most 40% of register-cycles
     - target missed
     - ``make clock-enable`` measures 70.3% over four top-level tests (doc implementation, Clock enables). Most units report idle only between frames, so their clocks run for the whole frame.
   * - ``test-top-unit-idle``
     - failing test, listed in ``dv/known_failures.txt``
     - Eight units (jr_rmd, jr_rc, jr_pred, jr_recon, jr_rdo, jr_lf, jr_cabac, jr_nal) do not idle within 16 cycles of running out of work, for the reason above.
   * - Synthesis timing at 400 MHz
     - target missed
     - ``make synth`` misses the 2,500 ps clock by 216 ps on the default build, in the rate estimator of the decision pass (``jr_rate``), and by up to 31 ps on ports between units. It was run before the same-depth decision and SAO were merged, and the units changed since then (jr_rdo, jr_recon, jr_pred, jr_lf) have not been synthesized again. Slack in jr_xfm is only a few picoseconds.
   * - Layout and timing sign-off
     - not run
     - The router has not been run, and no equivalence check or gate-level test has been made.
   * - The macro configuration of the RAM wrappers
     - not tested
     - The wrappers map arrays onto the PDK's macros only for synthesis. Simulation and the CI checks use their behavioural arrays, and no simulation models of the macros are written.
   * - Out-of-range array reads that the design check reports
     - weakness
     - ``make elab`` still warns of reads that can pass the end of an array in jr_ram_sp, jr_ram_1r1w, jr_fifo, jr_rmd_lane_dir, jr_rmd_lane_ang, jr_rmd_decide and jr_ctx_init.
   * - Line and branch coverage
     - not built
     - The coverage target and its 90% check are not in place, so no coverage figure has been measured.
   * - Unit testbenches with their own C references
     - rule broken
     - The unit testbenches of jr_pred, jr_recon, jr_rdo, jr_lf, jr_cabac and jr_rmd still take their expected values from C reimplementations of their own rather than from the reference model's functions. jr_xfm and jr_rc use the model.
   * - SAO parameters of a two-pass frame in the testbench
     - test weakness
     - The SAO monitor skips first-pass descriptors but not their SAO sets, so it would pair them wrongly on a two-pass frame with SAO on. No passing test runs that combination.
   * - Six planted faults survive their unit tests
     - test weakness
     - ``make mutants`` kills 24 of 30. Faults 6 and 11 (valid flags of a rough-decision lane set during reset or abort) and 17 (a chroma beat flag of the fetch tile assembler) need new unit checks. Faults 26, 27 and 29 are probably equivalent and have not been shown so. The list with reasons is ``dv/mutants/survivors.txt``.
   * - Rough-decision interval at the top level
     - not held
     - The rough decision's 4,096-cycle interval is reported per CTU, but in the top-level tests stage 2 and the coder are slower, so no CTU runs back to back and the interval is held only in ``make test-unit-rmd``.
   * - Job, abort, interrupt and unit-enable tests in the other builds
     - not tested
     - ``test-top-jobs``, ``test-top-abort-states``, ``test-top-irq`` and ``test-top-unit-en`` run only in the default build. A job with any unit enable clear is refused, so an enable change never reaches a running frame, and the tests check that staged changes reach neither the running frame nor queued jobs.
   * - RING_SPACE after a write to RING_THRESH alone
     - specification gap
     - The register document does not say whether a write to RING_THRESH alone can raise RING_SPACE, so no test covers it.
