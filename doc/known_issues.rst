Known issues
============

Each line is a feature not built yet, a target not met, or a test that fails, with its reason. Tests listed in ``dv/known_failures.txt`` run in CI but do not fail it.

.. list-table::
   :header-rows: 1

   * - Item
     - Kind
     - Reason
   * - Rate control beyond fixed QP (frame targets, buffer model, hard cap, bit allowance, two-pass small frames)
     - not built
     - The interfaces are final but only fixed-QP mode is implemented.
   * - Early termination, the transform-skip trial and the work limit in stage 2
     - not built
     - Their rules are fixed in the algorithm document. The scheduler leaves room for them.
   * - SAO statistics, decision and application
     - not built
     - Every CTU codes SAO as off.
   * - Per-unit clock enables under traffic, the RING_SPACE interrupt, differing QG QPs, the frame cap and byte-limited segments
     - not tested at the top level
     - The top-level tests for them are not written yet (see the test plan).
   * - Line and branch coverage
     - not built
     - The coverage target and its 90% check are not in place yet, so no coverage figure has been measured.
   * - BD-rate at most 3.0% against the exhaustive 35-mode full RDO
     - target missed
     - ``make model-bdrate`` measures 7.7% (YUV 6:1:1) and 8.3% (luma) over four pictures at QP 22, 27, 32 and 37 on the reference model. Keeping only the rough candidates costs about 2.5%, the decision pass with source references inside the CTU and luma-only splits about 5.6%. Not part of CI, because it runs the exhaustive model.
   * - TU latency of the transform path
     - target missed
     - From the first block into jr_xfm to the last residual out of jr_itx the transform path takes 13 cycles for 4x4, 41 for 8x8, 89 for 16x16 and 281 for 32x32, measured by ``make test-unit-xfm``, against whole-TU budgets (prediction and reconstruction included) of 16, 28, 70 and 230. The column pass needs the whole TU and exact sign hiding waits for every group of the TU. The stage-2 cycle figure that this costs is not measured yet.
   * - Column-pass buffers of the forward and inverse transforms are flops of about 33 to 37 kbit each
     - rule broken
     - They need up to eight reads per cycle from TUs of mixed sizes, which the RAM wrappers cannot give. Arrays over 4,096 bits should sit behind the RAM wrappers.
   * - Stage-2 cycles with the full decision
     - target missed
     - CTUs take up to 8,893 stage-2 cycles against the 6,400 target (``make test-top-decision-64``, per-CTU figures in ``build/tb/report-decision-64.txt``), and most full-decision CTUs of the other decision tests take 6,592 to 7,847. Early termination and the work limit, which bound this, are not built, and the 64x64 CU's chroma is evaluated only after the 64x64 decision.
   * - Coder cycles per CTU
     - target missed
     - The coder spends 7,972 cycles on the single CTU of ``make test-top-frame-basic`` (10,359 bins), counted from its record word to its end, against the 6,400 target. Where the time goes (record walk, SAO wait or stream backpressure) has not been measured.
   * - Pipeline depth of the decision pass and the rate estimator
     - timing not met by estimate
     - Three stages of ``jr_rdo_dec`` and ``jr_rate`` (the mode rate with the forwarded best mode, a 25x32 multiply in one stage, and the whole-CG syntax with 45 context look-ups) are too deep for 2.5 ns. Synthesis has not been run on them.
   * - ``jr_rdo_dec`` has about 1,350 lines
     - style rule broken
     - The decision pass should be split into modules of at most about 600 lines of logic.
   * - SATD sums of the reference model
     - model differs from the specification
     - The model's ``satd_ctu`` and ``satd_qg`` still include 8x8 PUs outside the picture. Rate control does not use them yet, so no test compares them.
   * - APB read data
     - weakness
     - The register block captures read data in the APB setup phase, so a value that changes between setup and access is returned as it was at setup.
   * - Byte-limited dependent slice segments and the slice-start context load
     - not built
     - The coder always starts independent segments, and a slice start stalls it for about 35 cycles while the contexts are initialised.
   * - ``test-top-cycle-targets-rough`` and ``test-top-cycle-targets-decision``
     - failing tests, listed in ``dv/known_failures.txt``
     - They hold every CTU to the 6,400-cycle target and fail on the coder and stage-2 misses above. The other top-level tests report cycle misses in their report files without failing on them.
   * - Six planted faults survive their unit tests
     - test weakness
     - ``make mutants`` kills 24 of 30. Faults 6 and 11 (valid flags of a rough-decision lane set during reset or abort) and 17 (a chroma beat flag of the fetch tile assembler) need new unit checks. Faults 26, 27 and 29 are probably equivalent and have not been shown so. The list with reasons is ``dv/mutants/survivors.txt``.
   * - Loop-filter cycles at the top level
     - not measured
     - The top level has no observation point at the loop filter's output, so its cycles are measured only in ``make test-unit-lf``.
   * - Rough-decision interval at the top level
     - not held
     - The rough decision's 4,096-cycle interval is reported per CTU, but in the top-level tests stage 2 and the coder are slower, so no CTU runs back to back and the interval is held only in ``make test-unit-rmd``.
   * - Layout and timing sign-off
     - not run
     - Synthesis and the router have not been run on the design.
