Verification
============

The block is verified at two levels. The hardest units have testbenches of their own under ``dv/unit/``. The whole block is verified by one top-level testbench, ``tb_jr_venc`` in ``dv/tb/``, which is written from the interface, register and algorithm documents and from the observation points of the top level, never from the RTL. Expected values come from the reference model (see the reference model document) and from ffmpeg's HEVC decoder, never from the design.

Top-level testbench
-------------------

The testbench instantiates ``jr_venc`` with the parameters of the build and surrounds it with behavioural models of the SoC.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - What it does
   * - AXI4 memory
     - ``jr_tb_axi_mem.sv``, ``jr_tb_dpi.c``
     - Sparse byte memory on the C side, 4 KB pages allocated on first write. Each burst gets a latency of 0 to 100 cycles, AWREADY, WREADY and ARREADY drop at random, and so do RVALID and BVALID between beats. Several bursts can be outstanding per ID, and responses come back in order per ID. Write data may arrive before its address. ``+axi_write=`` chooses a stricter write slave for the tests of the write channel (``wait-w``, ``one-burst`` or ``addr-first``, see ``test-top-axi-*``). Chosen address ranges answer with SLVERR (the data is still read or written).
   * - AXI4 checks
     - ``jr_tb_axi_mem.sv``
     - Assertions on every request: no 4 KB crossing, ``len`` at most 15, size 4 (16 bytes), INCR, 16-byte alignment, WLAST on the last beat only, payload stable while valid and not ready, read ID 0 and write IDs 1 and 2, at most eight source reads outstanding, and no request valid from the second cycle of a reset.
   * - Write bounds
     - ``jr_tb_axi_mem.sv``, ``tb_jr_venc.sv``
     - Every strobed byte of every write beat is checked as the memory takes it. A stream write (ID 2) must land inside the ring that the test set up, and a reconstruction write (ID 1) inside the picture rows of the running frame's two planes, taken from the frame's configuration at frame start. A write of either ID that lands within 64 KB of the ring but outside it also counts. The ``test-top-ring-*`` and ``test-top-axi-*`` tests also require the stream bytes to follow each other in AW order, wrapping at the ring's end. A beat with a byte outside counts as a test failure, and the first eight are printed with their burst address, length and strobes.
   * - APB4 host
     - ``jr_tb_pkg.sv``, ``jr_tb_apb_if.sv``
     - Register reads and writes with random PPROT and read PWDATA. Register offsets and field masks come only from ``sw/include/jr_venc_regs.h``, which the C helper includes and hands to SystemVerilog by name, so the two cannot drift. Read data and PSLVERR are taken only at the edge that ends an access phase with PREADY high. Assertions check that PREADY is high in every access phase but one in the first cycle after reset, and that the response is known in every access phase, and every read of IRQ_STATUS must agree with ``o_irq`` in its access phase (some enabled bit set exactly when ``o_irq`` is high, with the enables taken from the writes seen on the bus). A slave that returned the value of the setup phase fails this check on a read during which an interrupt rises.
   * - Stream host
     - ``tb_jr_venc.sv``
     - A thread that polls ``RING_WPTR`` at random intervals, copies the new ring bytes out of memory in order, and writes ``RING_RPTR``. The delay and the bytes taken per poll can be raised to act as a slow host.
   * - Record monitor
     - ``jr_tb_monitor.sv``
     - Keeps a copy of the coefficient ring from ``ring_wr_*`` and decodes the words published by each ``ring_commit`` into the text of the model's records file, one line per CTU. Speculative words that are written again before the commit are never seen. CTUs of a first pass are skipped.
   * - Cycle monitor
     - ``jr_tb_monitor.sv``
     - Per-CTU stage cycles at the descriptor handshakes, the bits, bins and cycles from the coder feedback (``fb_valid``, ``fb``), where the coder's cycles went (``coder_obs``) and the stage-3 cycles, both read with ``fb_valid``.
   * - Block checker
     - ``jr_tb_venc_checker.sv``
     - Bound into ``jr_venc``, so that the RTL holds the design and its own assertions only. It counts each CTU's stage-3 cycles (``s3_cycles``), checks that every unit goes idle within 16 cycles of running out of work (with ``+unit_idle_checks``), and writes the clock-enable counts (with ``+clock_enable_report=FILE``).

There is one simulator build per shipped configuration (``b10w4096c3``, ``b8w1920c2``, ``b10w1920c4``, ``b8w4096c3``), made in ``build/tb/<config>/`` and shared by all its tests, which are selected with ``+test=`` and ``+case=``. Every test prints ``N passed, M failed`` as its last line and exits non-zero on any failure, including an assertion that fired anywhere in the design or the testbench. A watchdog ends a test that runs past its cycle limit. The seed is ``+seed=N`` (1 in CI, ``SEED=N`` on the make command line). The model's decision options are chosen with ``+same_depth=N`` (1 unless a test says 0, because the block decides on same-depth references), ``+split_chroma=1``, ``+mpm_candidates=N`` (1 unless a test says otherwise, because the block adds the first MPM), ``+drop64=1``, ``+work_limit=1`` and ``+ts_trial=N``, and its allowances with ``+bit_allowance=1``, ``+coder_allowance=1`` and ``+coder_budget=N``, which ``MODEL_PLUSARGS`` passes to every top-level test (``make test-top-decision-64 MODEL_PLUSARGS=+split_chroma=1``). ``+work_budget=N`` writes N into ``JOB_WORK_BUDGET`` and gives the model the same budget (by default the register is written with its largest value, so the work limit stays open).A test run with ``+stage2_target`` fails on any CTU over 6,400 stage-2 cycles, and every report lists the model's work line of each CTU after the cycle table, followed by the block's work plan of each CTU.

Checks on every frame
---------------------

When a frame's result entry arrives, the testbench checks:

* the result entry: VALID, the expected error flags, the CTU count, the QP sum (the sum of the CTU QPs in the model's records), and that ``RESULT_OFFSET`` follows the previous frame's last byte in the ring;
* the decode: the frame's bytes from the ring are written to a file and decoded with ``ffmpeg -v error -i frame.hevc -f rawvideo -pix_fmt nv12`` (or ``p010le``). The test fails when ffmpeg prints anything, and the decoded picture must equal the reconstruction that the block wrote back, bit for bit;
* the reconstruction area: the pad between the picture rows and the stride, and the row below the last row, filled with a guard pattern beforehand, must be untouched. The testbench places the chroma plane past that row, so the guard of the luma plane never holds chroma samples;
* the model: the stream must equal the model's byte for byte, the reconstruction must equal the model's, and every CTU record must equal the model's line. When the model cannot run, these comparisons count as failures;
* the SAO parameters, in a job with a slice SAO flag set: the parameters of every CTU at the ``sao`` observation point must equal the model's SAO record, their fields must follow the rules of the interface document (a merged set carries its neighbour's parameters, a component that is off is all zero), and ``sao_valid`` must rise within D_max of the algorithm document after the CTU's ``s2_desc`` handshake (the worst delay goes into the report file);
* the per-CTU size: every CTU's coded bits from the coder feedback must be at most 5 x RawCtuBits / 3 (81,920 bits at 8 bits and 102,400 at 10 bits);
* the frame size, when rate control is on: ``RESULT_BYTES`` times 8 must be at most ``JOB_CAP_BITS`` (a cap of 0 is no cap). Its deviation from ``JOB_TARGET_BITS`` goes into the report file and is marked ``MISS`` beyond 5%, without failing the test;
* the stage cycles (below).

A failing check prints its name (see Known failures). The names of the frame checks are:

.. list-table::
   :header-rows: 1

   * - Name
     - Check
   * - ``result-flags``, ``result-ctus``, ``qp-sum``, ``ring-offset``
     - The result entry
   * - ``ffmpeg``, ``guard-bytes``
     - The decode against the written-back picture, and the guard pattern
   * - ``model-run``, ``stream``, ``recon``, ``records``
     - The model ran, and its stream, reconstruction and CTU records
   * - ``sao``, ``sao-fields``, ``sao-delay``
     - The SAO parameters, their field rules and D_max
   * - ``ctu-size``, ``frame-cap``
     - The per-CTU size and the frame cap
   * - ``reuse``, ``work-plan``, ``work-plan-held``
     - Reference reuse and the work plan against the model, and the plan check that held some CTU
   * - ``stage-figures``, ``fetch-figure``
     - Every CTU has every stage figure, and no fetch figure is below its read beats
   * - ``stage2-plan-cycles``
     - A CTU whose plan fits the work budget (at most 6,336) within 6,400 stage-2 cycles
   * - ``stage2-cycles``, ``stage3-cycles``, ``rough-cycles``, ``cycle-targets``
     - The cycle targets of ``+stage2_target``, ``+stage3_target``, ``+rough_target`` and ``+cycle_targets``
   * - ``record-monitor``, ``sao-orphans``, ``write-bounds``, ``watchdog``
     - The monitors' own errors, AXI writes outside the ring and the planes, and the cycle watchdog

Stage cycles
------------

A stage starts CTU k when the descriptor of k has been handed to it and it has produced the previous CTU, and it ends when its output descriptor for k first shows valid. The fetch has no input handshake and reads ahead of the rough decision, so its time runs from the first source read request (AR of ID 0) inside the CTU's luma or chroma rows to the last read response of those requests, or to ``fetch_desc_valid`` if that comes first. Only requests made after the previous run's last CTU was fetched count, so that a picture coded twice is told apart. The coder time is the cycle count in the coder feedback.

.. list-table::
   :header-rows: 1

   * - Column
     - Input handshake
     - Output valid
     - Target
   * - fetch
     - first source read of the CTU
     - last read response of the CTU
     - at most 6,400
   * - rough
     - ``fetch_desc``
     - ``rmd_desc_valid``
     - 4,096, allowing 32 cycles of handshake registers
   * - rc
     - ``rmd_desc``
     - ``rc_desc_valid``
     - at most 6,400
   * - stage2
     - ``rc_desc``
     - ``s2_desc_valid``
     - at most 6,400
   * - loop filter
     - ``s2_desc``
     - ``lf_ctu_done`` naming the CTU
     - at most 6,400
   * - coder
     - from ``fb.cycles``
     -
     - at most 6,400
   * - stage3
     - ``s2_desc``
     - the coder's last bin of the CTU, read from ``s3_cycles`` at ``fb_valid``
     - at most 6,400

Every CTU's rough figure is held to 4,096 cycles, with the 32-cycle allowance. It runs from the later of the CTU's handover and the previous CTU's output, so the cycles in which the stage waited for its input or for its own previous CTU are left out. A CTU that found the stage idle (the first CTU of a frame, or after the stage waited for input, or after its previous output waited more than 32 cycles to be taken) is marked ``*``. Its figure is then the latency from the handover, which the architecture counts as the stage's cycles for that CTU. A run with ``+rough_target`` fails on any CTU outside 4,096 to 4,128. The fetch figure of a CTU must also be at least its read beats (the CTU's luma and chroma rows times the 16-byte beats of its row segment), because those beats share the one read data bus, so a figure of 0 or 1 fails every test. Every CTU's figures go into ``build/tb/report-<test>.txt`` with its bits and bins and the datapath blocks that the 64x64 reuse saved it (``reuse``, 64 for every 64x64 candidate that a quadrant shares with its 32x32 list, 0 for a rough-only CTU), which must equal ``reuse64`` in the model's work report, and a CTU that misses a target is marked ``MISS`` there and counts as a failure of the test. The work plan that stage 2 made for each CTU (planned cycles, steps and removed cycles) is read from jr_rdo_plan when the CTU is handed to the loop filter. When the model runs with ``+work_limit=1`` and the budget of the job (``+work_budget=N``, the largest value by default), the three figures must equal the model's. Without it the model takes no step, so only the plan before any step (planned plus removed cycles) is compared. When the job's budget is at most the default of 6,336, every CTU whose plan ends at or below it must take at most 6,400 stage-2 cycles, in every test. The wide-open budget of the other tests bounds nothing, so there the check does not apply. ``test-top-decision-budget`` runs the 200x120 decision case at the default budget with the model's work limit, and it fails until the stage finishes within its plan. The loop filter's figure runs from the CTU's handoff to the cycle in which ``lf_ctu_done`` names it, so it includes the SAO decision and the write-back with any AXI stalls. The stage-3 figure runs from the same handoff to the coder's last bin of the CTU, less the cycles in which the coder waited for stream space. The loop filter takes a CTU only once the coder has coded the one before, so the figure holds one CTU and includes the coder's wait for the SAO parameters.

The coder's figure is its own count, which must equal the cost table of the algorithm document (the coder asserts that every counted cycle after the CTU start carries a step). The report gives the split of each CTU's coder cycles that ``coder_obs`` carries:

.. list-table::
   :header-rows: 1

   * - Column
     - Cycles
   * - ``ops``
     - a step handed to the arithmetic coder
   * - ``walker``
     - no step, with the residual binarizer idle. This is 1 for every CTU (the CTU start) when the coder has no bubbles.
   * - ``residual``
     - no step while the residual binarizer works, 0 when it has no bubbles
   * - ``sao wait``
     - waiting for the CTU's SAO parameters, or for the frame's context set at a slice start
   * - ``stream``
     - a step offered but not taken, because the arithmetic coder's packet FIFO is full
   * - ``ring``
     - from the previous CTU's last step until this CTU's word has been read and taken, waiting for its records

``coder`` is the sum of the first three columns, and the waits are outside it.

The next columns count the steps at the range stage of the arithmetic coder (``u_cabac.u_bac``), as the checker sees them:

.. list-table::
   :header-rows: 1

   * - Column
     - Count
   * - ``regular``
     - regular bins, one per step at most
   * - ``bypass``
     - bypass bins, riding with a regular bin or in steps of their own
   * - ``bypass steps``
     - steps of bypass bins alone
   * - ``short``
     - bypass-only steps with fewer than four bins, the ends of strings
   * - ``control``
     - steps that are not bin steps: ``end_of_slice_segment_flag`` with its terminating bin, segment start and end, and frame end

``ops`` is the sum of ``regular``, ``bypass steps`` and ``control``. A line after the table sums the frame: coder cycles, bins, steps, bins a step and the walker, residual, SAO and stream figures. The bins a step can be read against the rate of one regular bin and four bypass bins a step.

Two more columns of the report come from stage 2. ``drops`` is the number of the CTU's TBs that had levels and were coded with cbf 0 because an allowance refused them, or ``min`` for a CTU coded minimally. ``counted`` is the coder cycles that stage 2 counted for the CTU, the ``cycles`` field of its REC_CTU word. It leaves out the SAO syntax and any dependent segment break, so it is below the ``coder`` column by those cycles when the coder follows its cost table. The testbench reads both at the CTU's ``s2_desc`` handshake from ``u_rdo`` (``last_bit_drops_r``, ``last_minimal_r`` and ``last_coder_cycles_r``), as it reads ``reuse``. Neither is compared with the model yet.

The stage-3 figure runs from the loop filter's start on a CTU (its start in the loop filter column) to the coder's last bin of the CTU, which is its ``end_of_slice_segment_flag`` in the range stage of the arithmetic coder (``u_cabac.u_bac``, read by the checker bound into the block), and the cycles in which the coder waited for stream space are left out. The coder's feedback for the CTU comes one cycle after that bin, or a few cycles later when segment and frame markers follow it, and the checker asserts that every feedback follows its own CTU's last bin. Every report lists the figure per CTU with the worst value, and a test run with ``+stage3_target`` fails when a CTU takes more than 6,400 cycles or has no figure.

Tests
-----

Each test is a make target, and ``make test`` runs them all. Tests of the default build use ``b10w4096c3``.

``make test`` and ``make ci`` hand their targets to ``dv/run_tests.py``, which runs them side by side on ``JOBS`` cores (every core by default), each under a limit of 45 minutes and with its log in ``build/results/<target>.log``. A test waits for the build it runs on, a top-level test for the testbench build of its configuration (two cores each) and a unit test for its unit build. The runner starts first the job that heads the longest chain of waiting jobs, timed with the seconds each job took in an earlier run (``dv/job_times.txt``, which ``make ci RECORD_TIMES=1`` writes). A job missing from that file counts as two minutes. In practice the default testbench build starts first, and the unit builds with their runs and planted faults start beside it rather than behind all four testbench builds. A test whose build failed fails without running. The run ends with the wall and CPU time of each stage, the 15 slowest jobs, the total CPU time and the line ``N passed, M failed, K known failures``.

A unit test is one build and one or more runs on it. ``make test-unit-<unit>`` does both, while the job list has ``unit-build-<unit>`` and then ``test-unit-<unit>-run``. The jr_recon testbench holds four benches that run side by side, and there each bench is a job of its own on the shared build, chosen with ``+bench=<name>`` (``test-unit-recon-wide``, ``-narrow``, ``-two`` and ``-one``). The benches that were not chosen get no clock and count as done. Each part writes its own ``coverage-<name>.dat``. The four jr_recon benches run alone make the same 693,417 checks as the four together and reach the same 1,211 of 1,432 RTL coverage points, in 9 CPU seconds against 29.

The jr_rdo testbench stands in for the datapath, rate control, the rough decision and the coder. Its candidate lists, QG QPs, levels and SSE are hashes of the CTU address and of the command's component, size, place, mode and QP (``dv/unit/rdo/rdo_ref.c``), so the same command always returns the same values. One QG in eight gets QP 0 and one QP 51, so cu_qp_delta must wrap into its range (H.265 clause 7.4.9.14) at every slice QP. The expected values come from the model's jr_rdo entry (``unit_rdo.c``), which decides and reconstructs every CTU on the same stimulus: the ring words of every committed CTU (CTU word with its split flags, bound and coder cycles, then the CU, TU and CG words), the CU records, and the rate that jr_rate gives for every TB, also on a burst of 3,000 random TBs. The C file only packs the model's syntax into words and converts the context states. ``make test-unit-rdo`` makes 34,656 checks with seed 1 and passes.

Nearly all of a unit test's time goes into compiling the simulator's C++. We compile the simulation code at -O1 and the code that runs once at start-up (constructors and coverage tables) at -O0, one file at a time, through ccache with its cache in ``build/ccache`` (``.ci/run`` installs ccache, and without it the build runs uncached). The table gives the choice for ``test-unit-rmd`` in CPU seconds, measured alone on a loaded machine.

.. list-table::
   :header-rows: 1

   * - C++ optimization
     - Build
     - Run
   * - -O2 throughout (before)
     - 359
     - 17
   * - -O1 throughout
     - 244
     - 18
   * - -O2 simulation code, -O0 start-up code
     - 223
     - 14
   * - -O1 simulation code, -O0 start-up code (used)
     - 164
     - 17
   * - -O0 throughout
     - 91
     - over 160, stopped

A planted fault (``make mutant-<id>``) copies the tree to ``build/mutants/<id>``, changes its line in the copy and builds the unit there with the unit test's own flags and the main tree's cache. Only the C++ files that the changed line touches are compiled again (7 of 56 for fault 1), so each fault waits in the job list for its unit's build. The test then runs with ``+stop_on_fail``, which ends it at the first mismatch. A fault counts as killed only when its test fails, by a check or by the testbench's cycle watchdog. A build error or the 30-minute limit on the build or the run is never a kill.

``make mutants-report`` sorts every row of ``dv/mutants/table.csv`` into one of four counts and fails unless the last is zero:

.. list-table::
   :header-rows: 1

   * - Count
     - Rule
   * - killed
     - Its unit test failed.
   * - proved equivalent
     - It survived, is listed in ``dv/mutants/equivalence.txt``, and its proof ran and proved in this run. A proof has 10 CPU minutes. The proofs of faults 26 and 29 took 58 and 165 CPU seconds (``make mutant-26``, ``make mutant-29``).
   * - waived
     - It survived and is listed with a reason in ``dv/mutants/survivors.txt``. At most two rows may be waived.
   * - failed
     - Everything else: an unlisted survivor, a listed proof that failed or did not finish, a build that failed for another reason than its fault, a time-out, a row with no outcome, and a row listed as a survivor that was killed or is listed in both files.

A row leaves the count only when its line is gone from the design or when its build fails on the faulted line, that is, when the compiler's error names the faulted file and line. Any other build failure, such as a file missing from the copy or a crashed compiler, fails the row, and its build log is kept in ``build/mutants/<id>-build.log``.

The table gives each unit test's CPU seconds with these builds, built and run alone with ``JOBS=2`` (``make unit-build-<unit>``, then ``make test-unit-<unit>-run``) on a loaded machine, next to the wall seconds of its whole test in the last ``make ci`` before the change, when every unit compiled at -O2 in one job.

.. list-table::
   :header-rows: 1

   * - Unit test
     - Build (CPU s)
     - Run (CPU s)
     - Before, whole test (s)
   * - ``recon`` (four bench jobs)
     - 469
     - 9
     - 2167
   * - ``rdo``
     - 166
     - 21
     - 944
   * - ``lf``
     - 134
     - 22
     - 849
   * - ``pred``
     - 117
     - 4
     - 780
   * - ``rmd``
     - 164
     - 18
     - 753
   * - ``xfm``
     - 181
     - 4
     - 572
   * - ``cabac_top``
     - 83
     - 15
     - 470
   * - ``regs``
     - 100
     - 0
     - 440
   * - ``fetch``
     - 61
     - 1
     - 304
   * - ``rc``
     - 46
     - 0
     - 251
   * - ``nal``
     - 37
     - 3
     - 237
   * - ``sb``
     - 45
     - 2
     - 231
   * - ``rdo_plan``
     - 33
     - 0
     - 179
   * - ``cabac``
     - 10
     - 0
     - 140
   * - ``clk_gate``
     - 6
     - 0
     - 103
   * - ``wr_arb``
     - 7
     - 0
     - 84

The small builds gain most from the cache, because the simulator's own run-time library is the same C++ in every unit and is compiled once. The planted faults measured the same way (``make mutant-<id>``) took 9 to 138 CPU seconds each when killed, 36 on average over the 27 that were run, and fault 27, which survives, 142 seconds with its whole test run.

A new top-level test is a task in one of the ``tb_jr_venc_*.svh`` files, which hold the methods of the testbench's test class (``tb_tests``), and a line in its ``run`` task at the end of ``tb_jr_venc.sv`` that calls it for its ``+test=`` name (a new case of an existing test needs only its ``+case=`` name in that test). A line ``$(eval $(call top_test,NAME,BUILD,PLUSARGS))`` in ``dv/tb/tb.mk`` then makes it the target ``test-top-NAME``, which ``make test`` and ``make ci`` run. The tests are methods of a class rather than tasks of the module because the simulator inlines a module's tasks at every call, which made the whole test program one C++ function of about 180,000 lines that took about 15 minutes to compile in every build.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Target
     - Stimulus and checks
     - Covers
   * - ``test-top-apb``
     - Reset value of every register. Every read-write field written with ones, zeros and a random pattern, with reserved bits read as 0. Byte strobes on a job register and on IRQ_STATUS. Writes to read-only registers ignored. PSLVERR on unmapped and unaligned addresses, in reads and writes, with the write ignored. CTRL.ABORT only with byte 0, ABORT_DONE and ``o_irq`` against IRQ_ENABLE, write-one-to-clear. Every job refusal reason alone and two together, with JOB_REFUSE and the queue checked. One frame running and four queued, the sixth push refused as FULL, RING_BASE and RING_SIZE refused while busy, an abort that drops the queue and leaves one ABORTED result. A reset of the block and the memory model while a frame runs and the ring host polls, then a read in the first cycle after reset, all reset values again, and a write in the first cycle after a second reset.
     - Registers, job checks, abort, interrupts, reset under traffic and the access in the first cycle after reset
   * - ``test-top-frame-basic``
     - 64x64 testsrc2, NV12, QP 32, rough-only decision, deblocking off
     - End-to-end pipeline
   * - ``test-top-frame-deblock``, ``-p010``
     - The same picture with deblocking, then as P010
     - Main and Main 10
   * - ``test-top-frame-200x120``, ``-100x58``
     - Mandelbrot 200x120 and testsrc2 100x58, deblocking on
     - Implicit splits and the conformance window
   * - ``test-top-frame-416x240``
     - Testsrc2 416x240, 28 CTUs, deblocking on
     - Largest test size, CTU rows
   * - ``test-top-frame-narrow``, ``-flat``
     - 64x200 (one CTU wide) and 416x56 (one CTU high)
     - Picture edges on both sides of one CTU
   * - ``test-top-frame-qp0``, ``-qp22``, ``-qp51``
     - 64x64 10-bit noise at QP 0, 22 and 51, sign hiding on
     - Sign hiding at the QP extremes, the per-CTU size limit at QP 0 (review case 4), the coder and stage-3 cycles of a busy CTU
   * - ``test-top-frame-extreme``
     - 72x40 full-swing picture (0 and 1023 alternating) at QP 0 with sign hiding, 10 bits
     - The largest levels, escape codes and level clipping
   * - ``test-top-deblock-chroma-fixed``, ``-rc``, and both in ``b8w1920c2``
     - Testsrc2 136x72 in the build's format (P010 in the default build, NV12 in ``b8w1920c2``), rough-only decision, beta offset 6, both SAO flags, every CTU at QP 51. The first job has both chroma QP offsets at 12 and tc offset -6, and 18 more give each tc offset from -6 to -1 three jobs in which Cb takes the three chroma offsets from 7 to 12 of one parity and Cr the other three, so that every pair of a chroma offset and a tc offset is met by one component. The fixed case codes at job QP 51. In the rate-control case the job QP is 39 and the target half the frame's size at QP 51, so rate control must lift every QG by 12, and the QP sum in the result must be 51 for every CTU. Jobs run four to a queue, and each passes every frame check, so ffmpeg's picture must equal the written-back reconstruction and the model's.
     - The limit of the chroma deblocking index qPi to 57, which changes tC only when qPi passes 57 and the tc offset is negative
   * - ``test-top-b2b``
     - A 64x64 P010 job and a 200x120 NV12 job pushed back to back, with different recon addresses. After both, the first job's recon, its last CTUs included, must still equal the model's and its guard bytes must be untouched.
     - Review case 6
   * - ``test-top-decision-64``, ``-slices``, ``-qg2``
     - Full decision: 64x64 at QP 27, 200x120 in slices of three CTUs (slices start in mid-row) with QG depth 1, 200x120 10-bit at QP 22 with QG depth 2 and sign hiding
     - Fine decision, slices, quantization groups
   * - ``test-top-decision-stripes``
     - Full decision on a 200x120 picture of diagonal stripes. The RTL's records must contain a CTU whose first CU uses a mode from 11 to 25.
     - Modes 11 to 25 at CTU starts, which read the above-left corner (review case 2)
   * - ``test-top-decision-flat``
     - Full decision on an almost flat 136x72 picture with QG depth 1. The records must contain a 64x64 CU.
     - A 64x64 CU winning after the speculative quadrant reconstruction, flat CUs without residual at QG starts (review cases 1 and 2)
   * - ``test-top-decision-nxn``
     - Full decision on mandelbrot 200x120 at QP 22. The records must contain an NxN CU.
     - An 8x8 luma CU split to 4x4 with one 4x4 chroma block
   * - ``test-top-decision-all4x4``, ``-all8x8``, and each with ``-c4``
     - Full decision at QP 32 on the 128x64 pictures ``pixels`` and ``ramps``. The RTL's records must contain a CTU of 64 NxN CUs, or of 64 8x8 2Nx2N CUs, and every CTU must take at most 6,400 stage-2 cycles. The ``-c4`` tests run in RDO_CAND 4.
     - The longest 4x4 and 8x8 chains of the decision pass (review case 11)
   * - ``test-top-decision-all4x4-ts``, ``-all4x4-ts-c4``
     - The all-4x4 picture with transform skip enabled, within 6,400 stage-2 cycles
     - Transform skip on the 4x4 chain (review case 18)
   * - ``test-top-decision-cutoff``
     - Full decision on the 64x128 picture ``cutoff`` at QP 32. The second CTU must split into four 32x32 CUs, and the model's work report must show that a 64x64 sum cut off at the early stop would have won there.
     - 64x64 candidates exempt from the early stop inside a quadrant
   * - ``test-top-decision-edge``
     - Full decision on testsrc2 at 416x56 and QP 27. The bottom 16x16 nodes of every CTU cross the picture edge and are split, so the chroma walk ends on the 8x8 at (56, 56), which lies outside the picture and is skipped. The stream and the reconstruction must equal the model's.
     - The chroma walk's end on a CU outside the picture
   * - ``test-top-decision-seeds``
     - The all-4x4 picture three times, with memory latency up to 0, 100 and 60 cycles and ready and valid rates of 100%, 70% and 25%. Every run must equal the model, and the runs' records must be equal.
     - Decisions and skips that do not depend on issue order (review case 15)
   * - ``test-top-axi-errors``
     - SLVERR on one source read burst and one recon write burst. The result must carry ERR_READ and ERR_WRITE, IRQ_STATUS.ERROR must be set, and the frame must still decode to its recon and match the model (the memory model returns the real data with the error). The next frame must be clean.
     - Error responses
   * - ``test-top-axi-random``, ``-wait-w``, ``-wait-w-gaps``, ``-one-burst``, ``-addr-first``, and each with ``-b8w1920c2``
     - One 64x64 rough-only job at QP 30 with reconstruction writes, under the memory model's write slave chosen with ``+axi_write=``. The ``random`` slave sets every READY at random. The ``wait-w`` slave raises AWREADY only in a cycle in which WVALID is high, or while the whole burst of data for the next address has already arrived, and every other READY is high. In ``-wait-w-gaps`` AWREADY is also dropped in 70% of the cycles, so that whole bursts of data can arrive ahead of their address. The ``one-burst`` slave takes a new address only once every address it took has been answered, and takes data at any time. The ``addr-first`` slave takes a W beat only for an address it holds. The stream writes must follow each other byte by byte in AW order, and after the frame no beat may be left without its address. A hang ends at the cycle watchdog, which prints the write channel's state.
     - Write data that does not wait for the address handshake, write order per ID
   * - ``test-top-reset``
     - Random initial state of every flop (``+verilator+rand+reset+2``, built with ``--x-initial unique``). A 200x120 frame is reset, with the memory model, once stage 2 has passed CTU 2, followed by a read in the first cycle after reset and a check of all reset values. The same job then runs cleanly. A 64x64 job is aborted, and after ABORT_DONE the block alone is reset. The next job must run cleanly.
     - Reset in mid-frame with the memory model, reset after abort-done, no reliance on initial values
   * - ``test-top-abort``
     - A 4 KB ring and a slow host (up to 600 cycles between polls, 512 bytes per poll), so the ring wraps. A 416x240 job in four slices of seven CTUs, with a second job queued behind it, is aborted once the coder has finished CTU 15 (in the third slice). The result entry must be ABORTED, ``RESULT_OFFSET`` must point at the aborted frame's first byte, the frame's bytes up to its third slice must equal the model's, the queued job must be gone, and the next job must start after the dropped bytes and pass every frame check.
     - Review case 7, abort under traffic
   * - ``test-top-jobs``
     - Five jobs of different pictures, sizes, formats, slices and recon addresses, one running and four queued. A sixth push must be refused with PSLVERR and FULL in ``JOB_REFUSE``. Once four results fill the FIFO the fifth job must wait in the queue until a pop. The results must come out in push order with tags 0 to 3 and then 0 again, every frame must pass the frame checks, and every recon must still equal the model's at the end.
     - The job queue under traffic, review case 6
   * - ``test-top-abort-states``
     - A 4 KB ring read by a slow host. Aborts while idle, at the first source read, mid-frame with four jobs queued, with the staged unit enables cleared while only fetch and the rough decision have work, and while a stream write burst of ID 2 has beats left. For the last case the memory model takes only one beat in ten, so that the burst is still open at the access phase, and the test fails unless one of four tries lands inside a burst. After each abort there must be no AXI transaction outstanding and no new request, the block must be idle, a running frame must leave exactly one ABORTED entry whose ``RESULT_OFFSET`` is the frame's first byte, QUEUE_SPACE must be set only when queued jobs were dropped, ``RING_WPTR`` must stay put, and the next job must pass every frame check.
     - Abort in every state, abort with units gated (review case 8)
   * - ``test-top-abort-sweep``
     - A 76x52 mandelbrot job (P010 in a 10-bit build, rough-only, QP 41, SAO luma on) is coded once with the memory always ready, and every cycle in which the loop filter or stage 2 changes state, a descriptor handshake between units changes or a slot is released is noted. The job is then aborted in the cycle before every fourth of those moments and in its own cycle (``+abort_stride=1`` takes all of them), and in the four cycles around the end of each CTU's filter pass, timed from the start of that pass. Every abort must follow the result rules of ``test-top-abort-states``, fire no assertion, and be followed by a 64x64 job that passes every frame check.
     - Assertions under an abort at any cycle
   * - ``test-top-irq``
     - Each of FRAME_DONE, QUEUE_SPACE, RING_SPACE, ERROR and ABORT_DONE is made pending and then checked against ``o_irq`` with no enable, with every other enable, and with its own enable, and cleared by write-one-to-clear (a W1C of other bits or without byte 0 must leave it). QUEUE_SPACE must rise when a job starts and not while one waits in the queue. RING_SPACE, with the threshold at the ring size, must stay clear while the ring fills and with half the bytes read, and rise once the ring is empty.
     - Every interrupt source
   * - ``test-top-ring-32``, ``-128``, ``-240``, ``-256``, ``-240-b8w1920c2``
     - A 64x64 and a 72x40 job into a ring of that many bytes at 0x5000_0000, with the host taking every byte as soon as ``RING_WPTR`` moves. Every stream byte must land inside the ring and follow the previous one, wrapping at ``RING_SIZE``, and 256 bytes on either side of the ring must keep their fill. The frames pass every frame check on the stream that the host took out of the ring.
     - Rings too small for a whole burst
   * - ``test-top-ring-408``, ``-1000``, ``-1311``
     - The same two jobs into rings whose size is not a multiple of 16, read by the host at random intervals, so the ring wraps several times.
     - Ring ends inside a beat
   * - ``test-top-ring-frames-16``, ``-24``, ``-31``
     - Three frames of one 64x64 job into a ring that holds one frame with 16, 24 or 31 bytes to spare (one more when that makes a multiple of 16). The host takes a frame only after its result entry, and the bytes in the ring must then equal ``RESULT_BYTES``.
     - A full ring with a whole frame waiting
   * - ``test-top-ring-resize``
     - A 64x64 frame into an 8 KB ring, then, idle with nothing queued, the ring is moved to 0x6000_0000 and shrunk to 512 bytes, below ``RING_WPTR``. ``RING_WPTR`` must then read 0, the host writes ``RING_RPTR`` to match, and a second frame must stay inside the new ring and pass every frame check.
     - A ring changed between frames
   * - ``test-top-ring-refuse``
     - With RING_SIZE at 0, 16 and 31, and with RING_BASE 8 bytes off a 16-byte boundary, a push of a valid job must be refused with PSLVERR and RING alone in ``JOB_REFUSE``, nothing may be queued or started, and no memory access may follow. The same job then runs in a ring of 32 bytes read as soon as ``RING_WPTR`` moves and passes every frame check.
     - The smallest ring
   * - ``test-top-ring-thresh``
     - A 64x64 frame fills the ring with the host reader off and the threshold at the ring size. With the pointers still, a threshold one byte above the free space must leave RING_SPACE clear, and a write of exactly the free space must set it and raise ``o_irq``. Lowering the threshold further and clearing it to 0 must set nothing. A raise to the ring size followed by a write of 1 must set it again, and with the threshold back at the ring size, emptying the ring must set it once more.
     - RING_SPACE from a write of RING_THRESH alone
   * - ``test-top-ring-space-idle``, ``-moving``
     - RING_RPTR, RING_THRESH and RING_SIZE are written in every order on consecutive APB transfers (two cycles apart), each sequence from settled values with RING_SPACE clear and only RING_SPACE enabled. A reference in the testbench logs every register write, RING_WPTR read and stream write response, computes the free space of each cycle and compares it with the threshold three cycles late, as the block must. ``o_irq`` must follow the predicted RING_SPACE bit in every cycle, and IRQ_STATUS must hold it after the sequence. The idle case runs on a 4,096-byte ring with both pointers at 0, including a raise of the threshold two cycles after a read-pointer write that lifts the free space over it (500 to 2,000 bytes free, threshold 1,000 to 3,000) and a lowered threshold two cycles after a read-pointer write that takes the free space under it (2,000 to 500 free, threshold 1,000 to 400), both of which must set RING_SPACE. It then repeats the size sequences on a ring in use after a 200x120 frame. The moving case queues four 200x120 frames with the host reader off, measures how many cycles after a stream write response RING_WPTR moves, and then starts each sequence 0 to 3 cycles after a response: a lowered threshold behind the space that the response took, and a read-pointer write and a raise of the threshold in both orders. RING_SIZE is not written while a frame runs, because such a write is refused.
     - RING_SPACE when the pointers, the threshold and the size move together
   * - ``test-top-unit-en``
     - While a 200x120 frame codes and a second job waits in the queue, each unit enable in turn is cleared in the staging set and the push refused with UNIT_EN. Both frames and a later job must pass every frame check.
     - Software clock enables under traffic (review case 8)
   * - ``test-top-job-mix``
     - Six jobs back to back with at least one waiting in the queue: extreme 72x40 at QP 0 with sign hiding, the build's widest picture (stripes, ``MAX_PIC_WIDTH`` by 16, P010 in a 10-bit build), noise 64x64 at QP 51, testsrc2 416x56 in slices of three CTUs at QP 22, mandelbrot 64x200 with the full decision and QG depth 2, and testsrc2 100x58 with both SAO flags. The results must come out in push order with tags 0 to 3 and then 0 and 1, every frame must pass the frame checks, and the last four recons must still equal the model's at the end.
     - Jobs back to back across formats, sizes, QPs and the build's widest picture
   * - ``test-top-apb-phase``
     - IRQ_STATUS is read back to back (each setup phase right after the previous access phase) while ABORT_DONE rises after an idle abort, four times with the reads shifted by one cycle, and then through a whole frame while QUEUE_SPACE and FRAME_DONE rise. At least one read must see ``o_irq`` change between its setup and access phases, and no read may disagree with ``o_irq`` in its access phase.
     - Read data of the access phase, not of the setup phase
   * - ``test-top-abort-slow``, ``test-top-abort-push``
     - A 200x120 frame with a job queued behind it is aborted after three CTUs, while a write burst has beats left and the memory takes one beat in twenty. STATUS read right after the abort must show ABORTING, ABORT_DONE and QUEUE_SPACE must then be set, and the aborted frame's entry (ABORTED, tag 0, its first byte in ``RESULT_OFFSET``) must come first. The next job must carry tag 1, because the dropped job never started. It must start its stream at or after the ``RING_WPTR`` read before the abort, the aborted frame's bytes before it must equal the start of the model's stream, and it must pass every frame check. In ``-slow`` the block must be idle after the abort and the next job is pushed then. In ``-push`` its push starts right after the abort's access phase, and it must be accepted and wait in the queue while ABORTING is set. Both run with ``+clock_force_checks``.
     - Abort with a slow memory, a push during an abort, tags of dropped jobs, the stream pointer rules
   * - ``test-top-abort-clocks``
     - ``test-top-abort-states`` with ``+clock_force_checks``, under which the checker requires every unit clock enable in each abort pulse
     - Abort forcing every unit clock on, abort with units gated
   * - ``test-top-abort-run-end``, ``-b8w1920c2``
     - A 64x64 testsrc2 job in NV12, rough-only, with RC_ENABLE, TWO_PASS 64 and a target of 6,000 bits, so that it runs twice, on a memory that is always ready with no added latency. A clean run of the job gives the edge of the second run's first source read, counted from the push, and that run must pass every frame check. The job is then pushed 21 times, and each time CTRL.ABORT is written with its access phase one edge later, from 16 edges before that read to 4 after it. The window reaches further before the read, because the first run ends a few cycles before the second run reads its source. Every abort must raise ABORT_DONE within 30,000 cycles and leave nothing outstanding on AXI, an idle block and exactly one result entry, which has ABORTED set and the frame's first byte in ``RESULT_OFFSET``. A second run that started must have read its source at the same edge as in the clean run, and at least one abort must land on each side of that read. A one-pass 64x64 job follows every abort and must pass every frame check. An abort that never completes is reported, and the block and the memory are reset so that the sweep goes on.
     - Abort at a two-pass job's run boundary
   * - ``test-top-abort-lf-wait``, ``test-top-abort-lf-write``, each also with ``-b8w1920c2``
     - A 76x52 mandelbrot job (P010 in a 10-bit build, NV12 in an 8-bit one), rough-only, at QP 41 with SAO on luma, on a memory that is always ready with no added latency. A clean run of the job finds its windows: the cycles in which stage 2 offers a CTU descriptor that the loop filter does not take (``-wait``), or the reconstruction write beats of each CTU's write-back (``-write``, one window per group of beats less than 256 cycles apart). Each case then runs the job again and aborts inside a window, on each of its first 8 cycles, then every 97 cycles and on its last cycle (``+lf_run`` and ``+lf_step`` change the two numbers). For ``-wait`` the descriptor must wait in the case's own access phase, and for ``-write`` the case must have sent a reconstruction beat less than 256 cycles before the pulse and fewer beats than the clean run. The abort must complete as in ``test-top-abort-run-end``, no assertion may fire, and the same job must then pass every frame check.
     - Abort while a descriptor waits for the loop filter and while the loop filter writes a CTU back
   * - ``test-top-reset-traffic``
     - From random initial state. A one-cycle reset of the block and the memory model with one result waiting, one frame running and three jobs queued, and a STATUS read in the first cycle after it. A three-cycle reset while a stream write burst has beats left, with a push of the reset staging set as the first transfer, which must be refused with PSLVERR and with SIZE and RING alone, since RING_SIZE is back at 0. A two-cycle reset of the block alone, idle with two results waiting, with an IRQ_ENABLE write as the first transfer. In each reset cycle every unit clock enable must be on, and in the first cycle after it no AXI request and no interrupt may be up. After the first reset every register must hold its reset value, after the second STATUS and RING_WPTR must read 0, and after the third the result FIFO must be empty. The frame after each reset must carry tag 0 and pass every frame check.
     - Each reset alone and in mid-traffic, the shortest reset, the access in the first cycle after reset
   * - ``test-top-rough-416x240``
     - ``test-top-frame-416x240`` with ``+rough_target``, which holds each of the 28 CTUs to the rough decision's 4,096 cycles
     - The rough decision's initiation interval on every CTU
   * - ``test-top-b8w1920c2``, ``-b10w1920c4``, ``-b8w4096c3``
     - A 64x64 frame with the full decision in each other shipped build
     - Build parameters
   * - ``test-top-apb-b8w1920c2``
     - The APB test in an 8-bit build, including the FORMAT refusal of P010
     - Build parameters
   * - ``test-top-<source>-<size>-<build>``
     - One picture in the build's own format (NV12 in an 8-bit build, P010 in a 10-bit one) at QP 32 with the full decision, deblocking and both SAO flags, under every frame check. ``b8w1920c2`` runs testsrc2 416x240, mandelbrot 200x120, noise 100x58 and mandelbrot 64x64. ``b10w1920c4`` runs mandelbrot 416x240, noise 200x120, testsrc2 100x58 and testsrc2 64x200. ``b8w4096c3`` runs noise 416x240, testsrc2 200x120, mandelbrot 100x58 and noise 64x64. The picture test takes any source and size as ``+test=builds +case=picture +source=noise +size=200x120``.
     - Picture sizes and content in every build
   * - ``test-top-jobs-<build>``, ``test-top-abort-states-<build>``
     - ``test-top-jobs`` and ``test-top-abort-states`` in each other build, with NV12 in place of P010 in an 8-bit build
     - The job queue and abort in every build
   * - ``test-top-irq-<build>``, ``test-top-ring-thresh-<build>``, ``test-top-unit-en-<build>``, ``test-top-reset-<build>``
     - ``test-top-irq``, ``test-top-ring-thresh``, ``test-top-unit-en`` and ``test-top-reset`` in each other build, with NV12 in place of P010 in an 8-bit build
     - Interrupts, unit enables and reset in every build
   * - ``test-top-limits-<build>``
     - A ``stripes`` picture of ``MAX_PIC_WIDTH`` by 16 with the full decision and both SAO flags. While it runs, jobs of ``MAX_PIC_WIDTH`` + 2 and (in a 1920 build) 4096 samples are refused with SIZE alone, and P010 is refused with FORMAT alone in an 8-bit build, each leaving the queue empty. A noise 100x58 frame queued behind must then carry tag 1, and both frames pass every frame check.
     - ``MAX_PIC_WIDTH`` and the line buffers at full width, in every build (``test-top-limits-b10w4096c3`` is the default build's 4096 by 16 picture in P010)
   * - ``test-top-frame-sizes``
     - Rate control in two passes (``TWO_PASS`` 64, job QP 32) on testsrc2, mandelbrot and noise at 64x64, 100x58, 200x120 and 416x240, in NV12 and P010, at two targets each: halfway between the model's fixed-QP sizes at QP 26 and 27, and at QP 36 and 37. Noise also runs its own size at QP 51 as a target, with job QP 51, because the coder floor holds it at QP 51 and only that target lies where the floor and rate control agree. The cap is 1/8 above the target. The six parts (``test-top-frame-sizes-testsrc2-nv12`` and so on) run ``JOBS`` at a time, then ``dv/tb/frame_sizes.py`` prints every frame's deviation into ``build/tb/report-frame-sizes.txt``, with the CTUs whose QPs the coder floor raised (jr_rc's per-CTU report) and the residuals that the coder allowance dropped (the model's count, which the frame's records have matched). A frame outside 5% of its target is exempt only when one of these two is not zero, and it is listed with its size and reason. The summary fails on a frame over its cap, on a frame outside 5% that is not exempt, on a part without a frame within 5%, and when a part fails. ``make test`` runs the six parts as tests of their own, and each fails on a frame over its cap. The summary runs outside ``make test``.
     - Frame sizes against target and cap, two-pass frames (review case 9)
   * - ``test-top-rc-one-pass``, ``-slices``
     - Testsrc2 416x240 with ``TWO_PASS`` 0, and mandelbrot 200x120 in slices of three CTUs with QG depth 1 in two passes
     - The single-pass frame offset with its virtual bits, header bits per slice
   * - ``test-top-rc-sao-two-pass``
     - Mandelbrot 200x120 (P010 in a 10-bit build) in two passes with both SAO flags, a target halfway between the model's sizes at QP 30 and 31, and a cap of twice the target. The SAO monitor must have dropped one set for every CTU of the first pass, and the second pass's sets must equal the model's.
     - SAO parameters at the observation point in a two-pass frame
   * - ``test-top-rc-qg1``, ``-qg2``
     - A flat 136x72 picture with faint texture that grows from the first quadrant of each CTU to the last and leaves the first 16x16 block of each quadrant flat, in one pass at QG depth 1 (NV12, QP 32) and 2 (P010, QP 37). The test fails unless the RTL's records hold a 64x64 CU in a CTU whose QG QPs differ, and a CU at a QG start without ``cu_qp_delta`` whose QpY is not its QG's QP.
     - Differing QG QPs, QpY and the 64x64 QP rule (review case 1)
   * - ``test-top-rc-noise-qp0``
     - 10-bit noise 200x120 with job QP 0 and the largest target, so rate control gives the lowest QPs it may
     - H.265's per-CTU limit under rate control (review case 4)
   * - ``test-top-rc-tight-416x240``, ``-200x120``, ``-nxn``
     - Testsrc2 416x240 NV12, mandelbrot 200x120 P010, and a smooth 416x240 picture whose last CTU holds full-swing samples and decides NxN in every CU, all with SAO on. The cap is 9/10 of the model's size at the highest QP rate control may give (job QP + 12), so only the hard bit allowance can keep the frame within it. The model runs with both allowances.
     - The hard cap (review cases 3 and 16)
   * - ``test-top-rc-noise-qp22``
     - 8-bit noise 416x240 with SAO on, job QP 10 so that rate control can give no QP above 22, a target of the model's size at QP 22 and a cap 1/8 above it, with both allowances. The model's bit allowance must drop no residual and code no CTU minimally, while its coder allowance drops most of them.
     - The bit allowance's charge against the real size (the review's 6-bit case)
   * - ``test-top-rc-coder-qp0``, ``-coder-qp22``
     - Noise at fixed QP 0 (P010 200x120, every full CTU all NxN) and QP 22 (NV12 416x240), SAO on, both allowances. Every CTU's coder cycles and loop-filter cycles must be within 6,400, and the model's coder allowance must act.
     - The coder allowance and its worst-case charge for syntax still to come (review cases 16 and 17)
   * - ``test-top-rc-qg1-allow``, ``-qg2-allow``
     - Testsrc2 416x240 at QG depth 1 and 2 in two passes, SAO on, a target halfway between the model's sizes at QP 32 and 33 and a cap of 7/10 of it, with both allowances. The QG coverage of ``-qg1`` applies, and the allowances must drop residuals or code CTUs minimally.
     - QpY and cu_qp_delta after residual drops, 64x64 CUs and minimal CTUs (review case 1)
   * - ``test-top-sao-frame-*``, ``test-top-sao-decision-*``, ``-b2b``, ``-axi-errors``, ``test-top-sao-b8w1920c2``, ``-b10w1920c4``, ``-b8w4096c3``
     - The frame, decision, back-to-back and AXI error tests above, and the full-decision frame of each other build, again with both slice SAO flags set (luma alone in ``-frame-200x120``, chroma alone in ``-frame-100x58``)
     - SAO decision, syntax and application against the model and the decoder, in every build
   * - ``test-top-sao-bands``, ``-offsets8``, ``-offsets10``
     - ``saosteps`` 200x120 at QP 32, in P010 (NV12 in an 8-bit build), NV12 and P010. The RTL's parameters must contain band position 0, a band position from 28 to 31, and offsets of ``+omax`` and ``-omax``. ``-offsets8`` also runs in ``b8w1920c2``.
     - Band positions at both ends, including the wrap past band 31, and offsets at their 8- and 10-bit limits
   * - ``test-top-sao-edges``
     - ``saoedges`` 256x128 at QP 27. The RTL's parameters must contain luma edge offset in each of the four classes and a chroma edge offset.
     - Every edge class
   * - ``test-top-sao-merge``
     - ``saorepeat`` 320x192 with the full decision at QP 32, in slices of seven CTUs. The RTL must merge up in the left CTU column, merge left in the first CTU row of a slice, and merge up into the first CTU of a slice that starts in mid-row.
     - Joint merges at the picture edge and at slice edges (review case 13)
   * - ``test-top-seg-mid-row``, ``-small``, ``-merge``, ``-noise``, ``-slices``
     - Deblocking and both SAO flags, under a segment byte limit: mandelbrot 416x240 at 1,400 bytes (rough-only decision), mandelbrot 200x120 (P010 in a 10-bit build) at 100 bytes, ``saorepeat`` 320x192 at 1,200 bytes, 8-bit noise 200x120 at QP 22 and 1,400 bytes, and testsrc2 416x240 in slices of ten CTUs at 1,000 bytes (rough-only decision). The other three take the full decision. The testbench splits the RTL's stream into its slice segment NAL units and reads each header. Every slice must start an independent segment and every other segment must be dependent, the list (address, CTU count, size, kind) must equal the model's, no segment of more than one CTU may pass the limit, and ``OVERSIZE_SEG`` and ``IRQ_STATUS.ERROR`` must be set exactly when a segment does. The tests fail unless the RTL's segments show, in order, a dependent segment starting in mid-row, a single-CTU segment over the limit, SAO merge-left and merge-up across a dependent segment edge, and a slice starting in mid-row. Each segment's fill goes into the report, with the mean fill of the segments that the limit ended while they were within it.
     - Byte-limited dependent segments, SAO merges across them
   * - ``test-top-slices-416x240``, ``-200x120``, ``-200x120-one``
     - Deblocking and both SAO flags on testsrc2 416x240 in slices of five CTUs (rough-only decision), mandelbrot 200x120 (P010 in a 10-bit build, QP 27, beta and tc offsets 2 and -1) in slices of five, and 8-bit mandelbrot 200x120 at QG depth 1 in slices of one CTU, the last two with the full decision. The segment checks above run with no byte limit.
     - Slices that start in mid-row, with every neighbour across the slice edge unavailable
   * - ``test-top-work-qp0-c4``, ``-qp22-c4``
     - 10-bit noise 100x58 at QP 0 and 8-bit noise 100x58 at QP 22 in ``b10w1920c4``, with ``+work_limit=1 +work_budget=0``, so that the block and the model plan at the default budget. The model's plan must drop candidates in at least one CTU, the records must equal the model's, and every CTU must stay within 6,400 stage-2 cycles.
     - The work limit where it acts
   * - ``test-top-work-seeds-qp0-c4``, ``-qp22-c4``
     - The same jobs three times, with memory latency up to 0, 100 and 60 cycles, ready and valid rates of 100%, 70% and 25%, and the stream host polling at most 1, 50 and 400 cycles apart. Every run must pass the frame checks, and the later runs' streams and records must equal the first run's.
     - A work limit that does not depend on issue order
   * - ``test-top-stage3-qp0``, ``-decision-64``
     - ``test-top-frame-qp0`` and ``test-top-decision-64`` with both SAO flags and ``+stage3_target``
     - Stage 3 within 6,400 cycles on a noise CTU at QP 0 and under the full decision
   * - ``test-top-lanes-order-bits``, ``-order-coder``
     - The ``interleave`` picture (128x128, full decision, QP 32), whose CTUs run 16x16 CUs and 8x8 CUs in turn in coding order, three times with the memory settings of ``test-top-decision-seeds``. ``-order-bits`` sets a cap of 9,000 bits with rate control off and the model's bit allowance on, ``-order-coder`` a coder budget of 1,000 cycles with the model's coder allowance on. Every run must equal the model and the runs' records must be equal. The test fails unless the model drops TBs in a CTU that holds both 16x16 and 8x8 CUs and the RTL's records hold such a CTU. ``-order-bits`` also holds the frame to its cap.
     - Drops decided in coding order across the two lanes (review case of the allowance order)
   * - ``test-top-lanes-spec64``
     - The ``quadswide`` picture (128x128, full decision, QP 32) three times as above. The model's work report must show a CTU where the 64x64 CU wins over a quadrant partition that puts TBs of quadrant 2 in both lanes, and the RTL's records must hold a 64x64 CU.
     - Speculative reconstruction in both lanes before a 64x64 win
   * - ``test-top-lanes-stop64``
     - The ``stop64`` picture (128x128, full decision, QP 32) three times as above, with the model's early termination on (``--early-stop 1``). The model is also run with it off, and both streams, reconstructions and records must be equal. The model's work report must show a CTU whose 64x64 decision would change if the candidates shared with the 64x64 list stopped early (``unexempt64 1``).
     - Evaluations that feed a 64x64 sum never stop, whatever the timing
   * - ``test-top-lanes-win64-c4``
     - The ``checknoise`` picture (256x192, full decision, QP 30) in ``b10w1920c4`` with ``+stage2_target``. The model's work report must show a CTU where the 64x64 CU wins over quadrants that decide NxN in all 64 8x8 CUs, and the RTL's records must hold a 64x64 CU.
     - Stage-2 cycles when the 64x64 CU wins after the longest quadrant work
   * - ``test-top-lanes-quads32``, ``-quads32-c4``
     - The ``quads`` picture (128x128, full decision, QP 32) with ``+stage2_target``, in the default build and in ``b10w1920c4``. The RTL's records must hold a CTU of four 32x32 CUs.
     - Stage-2 cycles of a CTU whose chroma decision and reconstruction all go to the large lane
   * - ``test-top-lanes-late-bins``
     - The ``cornernoise`` picture (256x64, full decision, QP 22), a gradient with full-range noise in the bottom-right quadrant of every CTU. No CTU may roll a 64x64 CU back in the model (``spec64 -``), and at least one CTU whose coder cycles are a quarter of its stage-2 cycles or more must close at least half its coder cycles after quadrant 3's last reconstruction.
     - Stage-2 cycles of a CTU whose bins lie in its last quadrant

Gate-level checks
-----------------

Two checks run the netlist of ``make synth`` (``build/synth/jr_venc.v``, the default build) in the four-state simulator, with the PDK's cell models and our own models of the RAM macros (``dv/gate/jr_gate_macros.sv``), and without timing. Every register and macro word starts unknown. The testbench ``tb_jr_venc_gate`` (``dv/gate/``) drives the ports, applies a reset of one cycle, reads ID and STATUS, sets up the ring and runs one job. From cycle R on it checks in every cycle that every control output is known (the valids, readies, WLAST, BREADY, RREADY, the interrupt and the APB response), and that the payload of each output is known while its valid is high (write data only in its strobed byte lanes).

.. list-table::
   :header-rows: 1

   * - Target
     - Job
     - Checks
   * - ``make gate-test``
     - the full decision on the 64x64 picture of ``test-top-decision-64``
     - the known outputs, and the result entry, QP sum, stream and reconstruction against the model and ffmpeg's decode, as in the top-level test
   * - ``make gate-reset``
     - the rough-only frame of ``test-top-frame-basic``
     - the known outputs over at least 20,000 cycles from R, and the same job checks
   * - ``make gate-reset-rtl``
     - as ``gate-reset``, on the RTL
     - as ``gate-reset``

``dv/gate/check_log.py`` fails a run that ends without its ``N passed, M failed`` line, with a failed check, a non-zero exit or a time-out, or with fewer checked cycles than asked. ``make pnr`` runs ``gate-test`` and ``gate-reset``. ``gate-reset-rtl`` is a tool for finding a register without reset, and it is not part of any sign-off.

Known failures
--------------

Every failing check of the top-level testbench prints one line that starts with ``CHECK-FAIL`` and its check name, for example ``CHECK-FAIL stage2-cycles: [76664000] decision-all4x4: CTU 0 takes 11368 stage-2 cycles, target 6400`` (from ``make test-top-decision-all4x4``). A check written without a name reports as ``unnamed``. The runner reads every failing job's log and names three more kinds of failure itself: an assertion of the RTL (``rtl-assertion``) or of the testbench (``tb-assertion``), told apart by the file that the simulator's error message names (the testbench's files start with ``jr_tb_`` or ``tb_``), and any other error or fatal message of the simulator (``simulator-fatal``). The coverage step and the frame-size summary name their misses the same way.

A test that fails on purpose stands in ``dv/known_failures.txt`` with one line: the make target, then the names of the checks it is known to fail, with nothing else on the line. The reason goes in the known-issues list. For example::

    test-top-decision-all4x4 stage2-cycles

The runner accepts such a job as a known failure only when it failed and the set of its failing check names equals its line. It fails the job when:

* any other check failed;
* a listed check no longer fails, or the test passed. The runner says which names to take off the line, and the line must then be changed, so that the list always describes the current design;
* the job ended without a name it can judge: the runner's time limit (``timeout``), a top-level test whose log has no testbench summary line because the simulator crashed (``crash``), a test whose build failed (``not-run``), or a failure without a name (``unnamed``). These four names cannot be listed, so a new check that is to be listed must be given a name (the last argument of ``check``).

A new test that passes needs no line. A new test that fails gets a line with the names that the runner prints for it (``FAILED: <target> (failed checks: ...)``) and an item in the known-issues list. The runner prints the checks of each known failure, and a line for each listed target that is not part of the run (``test-top-frame-sizes`` is run by hand, its parts by CI).

Coverage
--------

Every unit testbench is built with Verilator's line and cover-point counting, and the default top-level build (``b10w4096c3``) with cover-point counting. Each run writes its counts next to its results (``build/unit/<unit>/coverage.dat``, or ``coverage-<bench>.dat`` for a single bench, and ``build/tb/<config>/<test>/coverage.dat``). ``make coverage`` merges what ``make test`` left, has the simulator's coverage tool write it as an lcov file, and reports per RTL file the lines and branches hit (``build/coverage/report.txt``). Lines and branches of the testbenches and the model are not counted. The check fails when lines or branches are under 90% (``line-coverage``, ``branch-coverage``), when a waiver in ``dv/coverage_waivers.txt`` matches nothing (``stale-waivers``), or when a cover point was never hit (``cover-points``). A waiver names a file and a line range and gives its reason. The CI job ``ci-coverage`` is the same step, and its line in ``dv/known_failures.txt`` excuses only the cover points, so the thresholds and the waivers still fail the run.

Line and branch counting in the top-level build takes its build about four times as long (51 against 13 CPU minutes for ``b10w4096c3``) and its runs about half as long again, so the CI run counts lines and branches in the unit tests only. ``make test TOP_COVERAGE_VFLAGS="--coverage-line --coverage-user"`` followed by ``make coverage`` adds the top-level tests.

The cover points sit in ``jr_tb_cover.sv`` and watch the ports and the observation points:

.. list-table::
   :header-rows: 1

   * - Group
     - Cover points
   * - Registers and memory
     - PSLVERR, a rising interrupt, an AXI read error and a write error, ARREADY and WREADY held low, an 8-beat read (a P010 row segment, the fetch's longest burst)
   * - Slices
     - a slice start at the left edge below the first row, a slice start in mid-row, a first-pass CTU of a two-pass frame
   * - Coding tree
     - a minimal CTU, a 64x64 CU, an 8x8 2Nx2N CU, an NxN CU, a CU without residual, a negative and a positive cu_qp_delta, a chroma mode other than DM, a luma mode coded as rem_intra_luma_pred_mode, a transform-skip TB, a 32x32 TB, a vertical scan
   * - SAO
     - band offset, chroma edge offset, merge left, merge up, luma edge offset in each class without a merge

Review cases
------------

The table gives the top-level coverage of the review cases that need a running block.

.. list-table::
   :header-rows: 1

   * - Case
     - Where
   * - QP 0 and 51 at 10 bits, where sign hiding must flip a level
     - ``test-top-frame-qp0`` and ``-qp51``. The records show every level after sign hiding, so a missed flip is a record mismatch even when the stream decodes.
   * - An 8x8 luma CU split to 4x4 with one 4x4 chroma block
     - ``test-top-decision-nxn``. The record fields of an NxN CU (four luma modes, chroma TBs after the fourth luma TB) are checked against the model, and the test fails when no NxN CU occurs.
   * - Modes 11 to 25 at CTU starts (above-left corner samples)
     - ``test-top-decision-stripes``, which fails when no CTU starts with such a mode
   * - A 64x64 CU winning after speculative quadrant reconstruction
     - ``test-top-decision-flat``, which fails when no 64x64 CU is coded
   * - Abort during the third of four slices, with RESULT_OFFSET checked
     - ``test-top-abort``
   * - Reset of the block together with the memory model in mid-traffic
     - ``test-top-apb`` (while a frame runs) and ``test-top-reset`` (in mid-frame, from random initial state)
   * - Reset after abort-done
     - ``test-top-reset``
   * - Back-to-back jobs that change format, size and recon address
     - ``test-top-b2b``
   * - Differing QG QPs with a 64x64 CU and with flat CUs at QG starts
     - ``test-top-rc-qg1`` and ``-qg2``, which fail when either case is missing from the RTL's records
   * - 10-bit noise at QP 0 within H.265's per-CTU limit
     - ``test-top-frame-qp0`` (fixed QP), ``test-top-rc-noise-qp0`` (rate control) and ``test-top-rc-coder-qp0`` (with the allowances)
   * - 8-bit noise at QP 22 keeping its residuals under the bit allowance
     - ``test-top-rc-noise-qp22``
   * - An all-4x4 noise CTU at QP 0 within the coder budget
     - ``test-top-rc-coder-qp0`` and ``-coder-qp22``
   * - The hard frame cap, also with a last CTU that decides NxN everywhere
     - ``test-top-rc-tight-416x240``, ``-200x120`` and ``-nxn``
   * - Small frames within 5% of their target in two passes
     - ``test-top-frame-sizes``
   * - SAO merges over all three components with a joint chroma type and class
     - ``test-top-sao-merge``, and every ``test-top-sao-*`` run compares each CTU's parameters with the model
   * - Byte-limited segments filled from exact sizes, with SAO merges across them
     - ``test-top-seg-*``, which report each segment's fill
   * - A work limit that does not depend on issue order, on noise where it acts
     - ``test-top-work-seeds-qp0-c4`` and ``-qp22-c4``
   * - Stage 3 of one CTU within 6,400 cycles
     - ``test-top-stage3-qp0`` and ``-decision-64``
   * - Allowance drops in coding order with 16x16 and 8x8 CUs interleaved, under several memory seeds
     - ``test-top-lanes-order-bits`` and ``-order-coder``
   * - A 64x64 win after a speculative quadrant pass that used both lanes
     - ``test-top-lanes-spec64``
   * - The 64x64 sums of candidates that early termination would stop, under several memory seeds
     - ``test-top-lanes-stop64``
   * - A CTU of NxN quadrants where the 64x64 CU wins, within 6,400 stage-2 cycles in RDO_CAND 4
     - ``test-top-lanes-win64-c4``
   * - A CTU of 32x32 CUs within 6,400 stage-2 cycles
     - ``test-top-lanes-quads32`` and ``-quads32-c4``

The pictures of the ``lanes`` tests were chosen with the model's own reports, at the job settings of their tests. ``dv/tests/cases/make_cases.py`` writes them. For each candidate picture the model was run from the command line with ``--records`` and ``--work``, and its CTU records and work lines were read:

.. list-table::
   :header-rows: 1

   * - Picture
     - What the model showed
   * - ``interleave``
     - Every CTU has four to eight 16x16 CUs between 8x8 CUs, most of them NxN, in coding order. With the bit allowance under a cap of 9,000 bits the first CTU drops 19 TBs, among them a 16x16 luma TB followed by a kept 8x8 one (the frame is 10,696 bits without the cap). With a coder budget of 1,000 cycles every CTU drops 86 to 94 TBs, and the first CTU drops an 8x8 TB right after a kept 16x16 one as well as the other way round. These pairs were found by comparing each TB's cbf with and without the allowance in a CTU whose partition both runs share.
   * - ``quadswide``
     - The 64x64 CU wins in every CTU. In the third CTU the quadrants' own partition has 22 CUs, 5 of them NxN, and gives quadrant 2 37 small-lane and 2 large-lane TBs (``spec64 22,5,37,2``). Quadrant 2's reconstruction runs under quadrant 3's decision, so it has started when the 64x64 CU wins. Whether both lanes still hold TUs at that moment depends on the RTL's timing, which no input can force.
   * - ``stop64``
     - In the third CTU, candidates of rank 2 and 3 that the quadrants share with the 64x64 list (``{26, 27, 25}`` there) would stop early after 134 blocks in all, and with their 64x64 quadrant costs cut there the 64x64 CU would win against the split that the model codes (``exempt64 134 unexempt64 1``). The streams with and without ``--early-stop 1`` were equal in RDO_CAND 3 and 4.
   * - ``checknoise``
     - At QP 30 in RDO_CAND 4 the ninth CTU (at 0, 128) is one 64x64 CU, and its quadrants decide NxN in all 64 8x8 CUs (``spec64 64,64,96,0``). The picture came from a search over amplitudes, noise and QP. In RDO_CAND 3 the same CTU is not a 64x64 CU.
   * - ``quads``
     - The lower two CTUs are four 32x32 CUs each, in RDO_CAND 3 and 4, and the upper two are 64x64 CUs.

Not written yet
---------------

* Noise CTUs at QP 0 and 22 in RDO_CAND 4 where the work limit acts. The plan itself is built and compared with the model's on every CTU. The directed all-4x4, all-8x8, transform-skip, cut-off and memory-seed tests exist and hold every CTU to 6,400 stage-2 cycles.
* SAO at a CTU coded at its reserve, and unit clock-enable changes under traffic. The testbench sets a wide-open work budget, so that the default tests run every candidate as the model's default does.
* A 64x64 picture with a target of 8,000 bits and a cap of 10,000 that stays within 5% of its target with the bit allowance, and byte-limited noise at QP 22 with the coder allowance's segment-break charge.
* Early termination in the block: ``test-top-lanes-stop64`` runs the model with its stop on and compares the block with it, but the block does not stop candidates yet, so the test cannot show that the block's own stop spares the 64x64 sums.
* Frames of more than one picture per source file beyond the first frame, and the 4096x128 pictures, which take too long in simulation for CI.

Status
------

The figures below come from the runs made while this landing was integrated. A clean clone of the merged design passed ``make lint``, ``make elab`` and ``make formal``, ran ``make mutants`` and ``make test``, which gave 128 passes, no other failures and 25 known failures in 52 minutes. The five segment tests passed there while still listed, and were then taken off the list. The full run is ``make ci``. Every planted fault was then run again on its own (``make mutant-<id>``), and ``make mutants-report`` counted 27 killed, 2 proved equivalent (26 and 29) and 1 waived (27), with none failed.

Every stream of the top-level tests decodes in ffmpeg to the reconstruction the block wrote back. Outside the tests listed in ``dv/known_failures.txt``, every stream, reconstruction and per-CTU record also equals the model's. Every listed top-level test has been run with the named checks (``make test-top-<name>``, judged by the test runner), and each failed exactly the checks its line names. In none of them did the decode, the guard bytes, the result flags or an assertion fail. The tests listed for a cycle target alone compared their streams, reconstructions and records with the model and passed those comparisons.

The listed tests fail for these reasons. The stage-2 tests hold every CTU to 6,400 cycles, and a full decided CTU takes 10,561 to 13,064 with the levels interleaved, most of it with the datapath idle while the decision waits on the three-PU window or on TU results that return in issue order (the ``stage2 use`` lines of the report files split each CTU's cycles per quadrant). ``test-top-decision-budget`` and the four ``test-top-work-*`` tests run the work limit at the default budget, where the plans equal the model's but the stage does not finish within them. The coder and stage-3 tests hold every CTU to 6,400 cycles, and busy CTUs take more (7,932 coder cycles on ``test-top-frame-basic``, 27,377 on noise at QP 0), because the coder allowance that would bound them has no check yet. The rate-control tests with the allowances run the model with its allowances on, and the RTL drops no residual.

In ``test-top-frame-sizes`` (stage 2 dropping nothing, rate control's minimal mark on) no frame passes its cap, and 26 of the 56 frames are within 5% of their target. 18 frames are exempt because the coder floor set their QPs, among them every noise frame at the QP 26 and 36 targets (34% to 63% under), and every noise frame at its own QP 51 size is within 5%. 12 frames miss without an exemption, and the summary lists them (known issues, Frame sizes within 5% of target). Every part passed its own checks, with every stream, reconstruction and record equal to the model's.
