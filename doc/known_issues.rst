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
   * - Byte-limited dependent slice segments
     - not built
     - Only CTU-count slices are coded.
   * - Four-deep job queue beyond one running job, abort and per-unit clock enables under traffic
     - not tested at the top level
     - The register logic exists, the top-level tests for it do not yet.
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
   * - Layout and timing sign-off
     - not run
     - Synthesis and the router have not been run on the design.
