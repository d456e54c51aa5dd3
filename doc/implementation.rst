Synthesis, timing and power
===========================

We synthesize the default build (BIT_DEPTH 10, MAX_PIC_WIDTH 4096, RDO_CAND 3) whole, against the ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 C). With ``JR_MACROS`` defined, the RAM wrappers tile their arrays onto the fakeram7 and fakeregfile macros and the clock-gate wrapper becomes the library's integrated clock gate. Every unit is kept as a module of its own, so its cells, area and slack can be read apart. The tool commands, versions and report formats are described in ``tools/README.rst``.

Constraints
-----------

The core, the AXI4 master and the APB4 slave share one clock, ``i_clk``, at 400 MHz. The constraints are in ``syn/jr_venc.sdc`` and apply to synthesis and layout alike.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock period
     - 2,500 ps
   * - Clock uncertainty
     - 50 ps
   * - Input delay on every data input
     - 750 ps maximum, 50 ps minimum
   * - Output delay on every output
     - 750 ps maximum, 50 ps minimum

Before placement, ``syn/jr_venc_synth.sdc`` adds one exception. The reset input is a false path, because ``i_rst_n`` reaches all 235,000 flops through one net that gets its buffer tree only at placement, and timing it unbuffered says nothing about the layout. So only data pins are timed before placement. After placement the reset is timed like any other input.

Results
-------

``make synth`` builds the netlist in ``build/synth/jr_venc.v`` and prints the table below (``build/synth/summary.txt``). It fails if synthesis fails, a report is missing or a line it needs cannot be parsed. Slack is the synthesis estimate of the layout (wires, clock tree and the buffers that placement will add), not a timing of the bare netlist, whose high-fanout nets are still unbuffered.

Since the SAO merge the loop filter holds its left CTU's columns in a 4,560-bit array of flops (``left_r`` in ``jr_lf_out``). That is over the synthesis tool's default limit for a memory built from flops, so the script raises the limit to 8,192 bits. The array is read several rows at a time, so a RAM macro would not fit it.

The design has 1,995,305 cells, 242,667 of them registers, in 375,520 um2, and misses the 2,500 ps clock by 210 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
   * - jr_regs
     - 10,564
     - 2,868
     - 0
     - 1,563
     - 2.4
   * - jr_fetch
     - 20,126
     - 3,460
     - 156
     - 13,398
     - 11.3
   * - jr_rmd
     - 480,716
     - 48,122
     - 46
     - 72,042
     - 8.4
   * - jr_rc
     - 18,034
     - 4,355
     - 0
     - 2,587
     - 1.7
   * - jr_rdo
     - 214,372
     - 37,463
     - 8
     - 30,819
     - -210.0
   * - jr_pred
     - 110,320
     - 8,695
     - 32
     - 17,237
     - -1.6
   * - jr_xfm
     - 262,343
     - 25,556
     - 69
     - 42,333
     - -26.9
   * - jr_recon (with jr_itx)
     - 577,777
     - 57,456
     - 381
     - 115,840
     - -28.9
   * - jr_lf
     - 253,553
     - 44,750
     - 202
     - 62,155
     - -1.2
   * - jr_cabac
     - 31,076
     - 5,940
     - 40
     - 15,210
     - -5.4
   * - jr_nal
     - 15,929
     - 3,941
     - 0
     - 2,275
     - 4.9
   * - jr_axi_wr_arb
     - 408
     - 59
     - 0
     - 54
     - 1.3
   * - jr_venc (clock gates and wiring)
     - 87
     - 2
     - 0
     - 9
     - -16.8

The worst path is in the coder-cycle count of the reconstruction pass, from ``c2_walk_r`` to ``body_sum_r`` of ``jr_rdo_count`` (-210 ps). That stage runs the Rice parameter chain over the 16 levels of a CG, picks each level's remainder cycles by the parameter it reaches, and adds them into the TB sum. Each step of the chain only compares the parameter with a threshold and increments it, but sixteen such steps and the sum that depends on them are too deep for one cycle. The step takes the parameter up by one while it is below a bound that depends only on the level, so we now build the chain as a prefix of small functions of the parameter. Each level's step is a table of five values, two tables compose by a 5-to-1 multiplexer per entry, and a prefix over the 16 levels is four compositions deep. The counts are the same as the serial chain's (``test-unit-rdo``, and two million random CGs against the serial version). Synthesized on its own at ``medium`` effort, the old jr_rdo_count met the clock on this path with 83 ps to spare. The new one no longer has it among its four worst paths, which now end in ``c2_walk_r`` with under 1 ps to spare because the synthesis trades spare time for area, and it is 30 um2 smaller. The whole design has not been synthesized again with this change.

A run with the same RTL in every unit but the rough decision (which carried an extra clock gate) named a second failing path in the decision pass, at -95 ps from the read pointer of the scorer's evaluation queue (``u_dec.u_eval_fifo.rd_ptr_r``) to ``b_rate_main_r`` of ``jr_rdo_score``. In stage A the scorer takes the queue head, looks up the bin costs of its context states and adds the rate of a PU. For a chroma evaluation the sum holds the residual rate so far, up to ten cbf bin costs and the chroma mode rate, so the head multiplexer, the look-ups and a long chain of adds share one cycle. The fix is to register the queue head ahead of stage A, or to add the chroma cbf costs in the cycle before. Either moves the scorer's timing, so it has to be made together with the decision schedule and the model's cycle count. The estimate per module does not list this path in the run of the table, and the timing of the whole design names only its one latest path, so we take it as failing.

The other negative figures are a few tens of picoseconds on ports between kept units, where the estimate splits the cycle between the driving and the reading unit. The largest are the release of a candidate slot from ``jr_rdo`` (-41.3 ps), the neighbour read data of ``jr_recon`` into ``jr_pred`` (-28.9 ps), a transpose-store read inside ``jr_xfm`` (-26.9 ps) and the NAL packer's idle output into the frame-idle term of ``jr_regs`` (-16.8 ps).

Rate control and the NAL packer meet the clock now. Rate control missed by 170 ps from ``rpt_offset_r`` to ``rpt_product_r`` of ``jr_rc``, where one step of its report sequence looked up the exponential table by the report's offset and multiplied the result by the reported bits. We look the table up in step 0, which already reads the offset, into ``rpt_scale_r``, so step 1 holds only the multiply. The NAL packer missed by 118 ps from ``step_r`` to ``acc_r`` of ``jr_nal``, where one cycle looked up the next header field, turned it into its Exp-Golomb code (a negation, an increment and a leading-one search) and shifted the code into the bit accumulator. The field's code length and bits are now registered a cycle ahead of the accumulator. The look-up runs one field ahead and loads its first field on the last start-code byte, so a header takes the same cycles as before and slice data is not touched.

``jr_rdo_count`` used to walk eight levels of the Rice chain in each of two stages, each step with its own greater1 and greater2 decisions, remainder base, bin count and variable shift, which is how the rate estimator below had failed. That walk was not synthesized on its own. The first stage now works out the flags, the base and the remainder's cycles at each of the five Rice parameters for all 16 levels, so the second stage holds only the chain described above. The counts are the same (``test-unit-rdo``, and the ``counted`` column of the top-level reports), and the latency is unchanged.

Before those changes, the same design missed the clock by 199 ps in the rate estimator of the decision pass, from ``s4_rice_r`` to ``s5_bypass_r`` of ``jr_rate``. Each of stages 3 and 4 runs eight steps of the Rice parameter chain, and every step shifted the threshold by the current parameter, compared it and then counted the bins of ``coeff_abs_level_remaining`` with a variable shift. We now count the bins and take the threshold compares for all five parameter values next to the chain, so a step of the chain is only a small multiplexer and an increment. The results are the same bit for bit (``test-unit-rdo``), the latency is unchanged, and ``jr_rdo`` has no failing path inside it from that estimator.

The rough decision's candidate rank missed by 180 ps at the lowest synthesis effort. We moved the sum of SATD and mode cost one stage earlier (``best_list_cost_r``), so the rank stage holds only the pairwise compares, and the unit now meets the clock.

Clock enables
-------------

Every unit except ``jr_regs`` and the write arbiter runs on a gated clock (``g_cg[u]`` in ``jr_venc``). The gate is open while the unit's job enable is set and the unit is either busy, which is its idle output low, or being woken. A wake is a request, handshake or read that reaches the unit's ports in the current cycle, so the unit's flops take it at the end of that cycle and no cycle is lost. Reset, abort and frame start open every gate. Synthesis turns no other enable into a gate, so these ten gates are the whole of clock gating in the netlist, and the registers behind each gate are the unit's registers from ``make synth``.

A unit's idle output is high when it holds no valid output, has no transaction outstanding and nothing inside it can change without an input. The table lists what each unit waits for and what wakes it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Idle while
     - Woken by
   * - jr_fetch
     - no frame is being fetched or held in its slots
     - source reads, slot releases, read data
   * - jr_rmd
     - no CTU is between its acceptance and the end of the decision pipeline, no result waits for rate control and no line-buffer write is pending
     - a CTU from fetch, or stage 2 busy (it reads the candidate RAM)
   * - jr_rc
     - no result waits, and the sequencer is idle or waits for a coder report that has not arrived
     - a CTU from the rough decision, coder feedback
   * - jr_rdo
     - it is between CTUs, its commit, CTU-start and rollback pulses are out, and the context snapshot has finished its initialisation and dropped stale feedback
     - a CTU from rate control, feedback, levels, TU and block results, a slot release
   * - jr_pred
     - its pipeline is empty and it is not in the cycle after a CTU start
     - a command, a CTU start
   * - jr_xfm
     - its pipeline is empty
     - a block
   * - jr_recon
     - the block queue, inverse transform, adder pipeline, same-depth edge writes, neighbour-store loads and reads and the TU-edge map update have all settled
     - blocks, levels, keep verdicts, CUs, commit, rollback, CTU start, neighbour and loop-filter reads, the same-depth best
   * - jr_lf
     - no CTU is in progress, the write-back has drained, the SAO parameters have been taken and no frame end or abort is pending
     - a CTU from stage 2, a write response
   * - jr_cabac
     - the ring is drained (commit pointer equal to read pointer), the walker, op register and coder are empty (the byte packer may hold fewer than eight bits for the next CTU) and no feedback pulse or abort is pending
     - ring writes and commits, SAO parameters
   * - jr_nal
     - it is idle or waits for a token or for ring space, with no burst open, no write response outstanding and no bytes in the byte path
     - a token, a write response, an APB write

Two hazards decide most of these terms. A registered pulse output would stay high for as long as the gate is closed, so every such pulse keeps its unit busy for its cycle (``o_ring_commit`` and ``o_ctu_start`` of ``jr_rdo``, ``o_sd_done`` of ``jr_recon``). A read whose result is registered a second time inside the unit keeps the unit busy for that cycle, because the wake covers only the request (the neighbour store of ``jr_recon``). The NAL packer can wait for ring space with its clock stopped, but ring space appears when the host writes ``RING_RPTR``, which is no handshake on its ports. The top level therefore opens the packer's gate in the cycle after every APB write.

``make clock-enable`` runs four top-level tests (``frame-basic``, ``frame-416x240``, ``b2b`` and ``decision-64``) with ``+clock_enable_report``, which counts the cycles out of reset and the cycles in which each gate is enabled. The figure is the share of register-cycles with the clock enabled:

.. code-block:: text

   share = sum over units (registers x enabled cycles) / (all registers x cycles)

Registers on the free clock count as enabled in every cycle. For example, a unit of 1,000 registers that is enabled in half of 100,000 cycles adds 50 million enabled register-cycles. The target is at most 40%.

Over 215,409 cycles the measured share is 42.4%, down from 70.3% when most units reported idle only between frames, so the target is still missed. The table gives each unit's share of cycles with its gate open, and its part of all enabled register-cycles. The register counts are those of ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Clock enabled
     - Part of the enabled register-cycles
   * - jr_regs (free clock)
     - 2,850
     - 100.0%
     - 2.9%
   * - jr_fetch
     - 3,460
     - 89.6%
     - 3.1%
   * - jr_rmd
     - 48,117
     - 85.3%
     - 41.2%
   * - jr_rc
     - 4,352
     - 0.1%
     - 0.0%
   * - jr_pred
     - 8,695
     - 10.8%
     - 0.9%
   * - jr_xfm
     - 25,556
     - 19.0%
     - 4.9%
   * - jr_recon
     - 52,263
     - 32.8%
     - 17.2%
   * - jr_rdo
     - 35,749
     - 27.9%
     - 10.0%
   * - jr_lf
     - 44,749
     - 37.6%
     - 16.9%
   * - jr_cabac
     - 5,416
     - 44.1%
     - 2.4%
   * - jr_nal
     - 3,908
     - 12.4%
     - 0.5%

The rough decision alone holds 41% of the enabled register-cycles. Its slot pipeline runs for 4,096 cycles of every CTU, and in these tests it has a CTU in about 85% of the cycles, so its gate cannot close more often without less work. Most of its registers load in every slot, so load enables would save little there. The coder keeps its gate open while its walker waits for the loop filter's SAO parameters of a CTU whose records are already in the ring. Even if it idled in every one of those cycles, it holds only 5,416 registers, so the figure would drop by at most 1 point. The rest of the gap needs the load enables inside the units to count, which they do not, because synthesis builds no gate from them. That takes synthesis with clock gating and a measure of each inferred gate's enable in simulation, and neither is in place yet.

Unit idle checks
----------------

Every unit must idle within 16 cycles of running out of work. ``jr_venc`` has one assertion per gated unit (``g_idle_check[u].a_unit_idle``), enabled with ``+unit_idle_checks``. A unit has work while a request or handshake is on its ports, or while a CTU, block or burst it has taken has not yet been handed on. The counts are kept at the top level from the handshakes, for example blocks into ``jr_pred`` (``cmd_valid``) against blocks out (``blk_valid``). After 16 cycles without work the unit's idle output must be high. ``make test-top-unit-idle`` runs the checks on ``frame-basic``.

Some work shows on no port while it runs. At frame start the decision pass initialises its context states and the NAL packer writes the parameter sets, and a segment start or frame end token sets the packer writing a slice header or flushing its last beat. Such work ends when the unit first reports idle after it was given. Frame start also restarts every unit's count, because it opens every gate. The loop filter hands a CTU on at its CTU end (``lf_ctu_done``), not at the slot release, because the write-back and the line store come after the release. With these rules ``make test-top-unit-idle`` passes, and so do ``frame-416x240`` and ``b2b`` when run with ``+unit_idle_checks``.

The test runs a rough-only frame. With the fine decision, blocks of the decision pass leave ``jr_recon`` without a ``blk_done_valid``, so its count never returns to zero and its check holds only between frames. Counting those blocks out at ``tu_done_valid`` would close that gap.

Power
-----

``make power`` times each unit of the synthesized netlist for power with OpenSTA (``syn/power.tcl``) at the slow corner, with the unit's clock running in every cycle and its inputs toggling at 0.1 per cycle. A gated unit does not switch while its clock is stopped, so the unit's internal and switching power is scaled by the share of cycles its clock was enabled in ``make clock-enable``, and its leakage is taken whole. There is no clock tree yet, so the figure holds the clock pins of the flops but not the tree's buffers.

The table below is from the netlist and the clock enables as they were before the units idled inside a frame. ``make power`` has not been run again since, so its figures still carry the old enables. ``make power`` prints the table (``build/power/units/power.txt``). It took about 96 minutes on a loaded machine, most of it in the three largest units. The design draws 1,204 mW at the slow corner: 192 mW of cell switching and internal power, 927 mW of macro internal power and 85 mW of leakage. The macro figure is an upper bound, because the fakeram libraries charge internal power on every clock edge whether or not the macro is selected, so selecting a macro only on access does not show in it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Clock enabled
     - Cells (mW)
     - Macros (mW)
     - Leakage (mW)
     - Total (mW)
   * - jr_regs
     - 100.0%
     - 1.17
     - 0.00
     - 0.02
     - 1.19
   * - jr_fetch
     - 89.1%
     - 2.56
     - 149.56
     - 20.15
     - 172.26
   * - jr_rmd
     - 87.2%
     - 16.43
     - 63.83
     - 6.86
     - 87.12
   * - jr_rc
     - 81.3%
     - 0.04
     - 0.00
     - 0.00
     - 0.04
   * - jr_pred
     - 87.2%
     - 3.49
     - 60.08
     - 4.31
     - 67.88
   * - jr_xfm
     - 18.8%
     - 15.25
     - 17.79
     - 6.66
     - 39.70
   * - jr_recon
     - 88.2%
     - 129.17
     - 369.24
     - 26.84
     - 525.25
   * - jr_rdo
     - 87.2%
     - 15.10
     - 15.03
     - 1.33
     - 31.47
   * - jr_lf
     - 91.9%
     - 4.82
     - 166.19
     - 13.49
     - 184.50
   * - jr_cabac
     - 98.7%
     - 2.30
     - 85.01
     - 5.20
     - 92.52
   * - jr_nal
     - 98.9%
     - 1.57
     - 0.00
     - 0.02
     - 1.59
   * - jr_axi_wr_arb
     - 100.0%
     - 0.06
     - 0.00
     - 0.00
     - 0.07
