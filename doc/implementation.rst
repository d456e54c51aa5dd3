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

The loop filter keeps its left CTU's columns for SAO in a single-port RAM (``u_left`` in ``jr_lf_out``, 38 words of 80 bits in the default build, three fakeram7_64x28 macros). Before, they were a 4,560-bit array of flops, read several rows at a time. Each word now holds the four rows of one block row and component, which is all that block row reads at once. The SAO statistics walk still holds its three rotating block rows in 8,160 bits of flops (``row_buf_r`` in ``jr_lf_sao_walk``). That array is over the synthesis tool's default limit for a memory built from flops, so the synthesis script keeps the limit raised to 8,192 bits. A synthesis run with the default limit stops on it, and before this change it stopped on both arrays. The table below was measured before the change. Synthesized alone after it (``make synth SYNTH_TOP=jr_lf SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096"``), jr_lf has 40,327 registers, 205 macros and 59,991 um2, against 44,750 registers, 202 macros and 62,132 um2 in the table. The two runs differ in more than this change (one unit alone against the whole design), so only the drop in registers, close to the 4,560 bits that left the flops, is read from them.

The design has 2,044,100 cells, 247,920 of them registers, in 386,944 um2, and misses the 2,500 ps clock by 73 ps (``make synth`` on the design with the bound of the hard bit allowance, the per-quadrant cursors of the decision pass, the shorter 4x4 link and the gates inside the rough decision and the fetch).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
   * - jr_regs
     - 10,818
     - 2,964
     - 0
     - 1,608
     - 1.8
   * - jr_fetch
     - 20,118
     - 3,460
     - 156
     - 13,295
     - 127.6
   * - jr_rmd
     - 485,103
     - 48,143
     - 46
     - 72,584
     - -13.6
   * - jr_rc
     - 18,050
     - 4,355
     - 0
     - 2,588
     - 0.2
   * - jr_rdo
     - 245,715
     - 42,706
     - 28
     - 40,413
     - -42.0
   * - jr_pred
     - 118,775
     - 8,699
     - 32
     - 18,090
     - 1.5
   * - jr_xfm
     - 264,963
     - 25,342
     - 69
     - 42,484
     - -73.0
   * - jr_recon (with jr_itx)
     - 580,004
     - 57,559
     - 381
     - 116,193
     - -32.6
   * - jr_lf
     - 253,373
     - 44,750
     - 202
     - 62,132
     - -2.1
   * - jr_cabac
     - 30,756
     - 5,940
     - 40
     - 15,209
     - -10.9
   * - jr_nal
     - 15,929
     - 3,941
     - 0
     - 2,286
     - 4.3
   * - jr_axi_wr_arb
     - 408
     - 59
     - 0
     - 54
     - 1.3
   * - jr_venc (clock gates and wiring)
     - 88
     - 2
     - 0
     - 9
     - -17.2

The worst path is now in the forward transform's row pass, from the row length register ``len_r`` to the matrix stage's data registers of ``jr_xfm`` (-73 ps). The next are the release of a candidate slot from ``jr_rdo`` (-42.0 ps, a port between kept units), the scorer's stage C into its 16x16 costs (``c_eval_r`` to ``cost16_r`` of ``jr_rdo_score``, -36.2 ps), the neighbour read data of ``jr_recon`` into ``jr_pred`` (-32.6 ps), the NAL packer's idle output into the frame-idle term of ``jr_regs`` (-17.2 ps), the rough decision's descriptor output (-13.6 ps) and the coder's token output (-10.9 ps). The port figures split the cycle between the driving and the reading unit, so they move from run to run by a few tens of picoseconds.

Two paths that failed in earlier runs now meet the clock. In the coder-cycle count of the reconstruction pass (``jr_rdo_count``), sixteen steps of the Rice parameter chain and their sum shared one cycle (-210 ps). Each step takes the parameter up by one while it is below a bound that depends only on the level, so we now build the chain as a prefix of small functions of the parameter. Each level's step is a table of five values, two tables compose by a 5-to-1 multiplexer per entry, and a prefix over the 16 levels is four compositions deep. The counts are the same as the serial chain's (``test-unit-rdo``, and two million random CGs against the serial version). In the scorer's stage A (``jr_rdo_score``, -95 ps), the queue head, the bin-cost look-ups of the context states and up to ten chroma cbf costs shared one cycle. The snapshot of the context states holds still for a whole CTU, so the scorer now looks the bin costs up once at the CTU start, and takes a 64x64 CU's chroma cbf cost from the count of its coded TUs.

Rate control and the NAL packer meet the clock now. Rate control missed by 170 ps from ``rpt_offset_r`` to ``rpt_product_r`` of ``jr_rc``, where one step of its report sequence looked up the exponential table by the report's offset and multiplied the result by the reported bits. We look the table up in step 0, which already reads the offset, into ``rpt_scale_r``, so step 1 holds only the multiply. The NAL packer missed by 118 ps from ``step_r`` to ``acc_r`` of ``jr_nal``, where one cycle looked up the next header field, turned it into its Exp-Golomb code (a negation, an increment and a leading-one search) and shifted the code into the bit accumulator. The field's code length and bits are now registered a cycle ahead of the accumulator. The look-up runs one field ahead and loads its first field on the last start-code byte, so a header takes the same cycles as before and slice data is not touched.

``jr_rdo_count`` used to walk eight levels of the Rice chain in each of two stages, each step with its own greater1 and greater2 decisions, remainder base, bin count and variable shift, which is how the rate estimator below had failed. That walk was not synthesized on its own. The first stage now works out the flags, the base and the remainder's cycles at each of the five Rice parameters for all 16 levels, so the second stage holds only the chain described above. The counts are the same (``test-unit-rdo``, and the ``counted`` column of the top-level reports), and the latency is unchanged.

Before those changes, the same design missed the clock by 199 ps in the rate estimator of the decision pass, from ``s4_rice_r`` to ``s5_bypass_r`` of ``jr_rate``. Each of stages 3 and 4 runs eight steps of the Rice parameter chain, and every step shifted the threshold by the current parameter, compared it and then counted the bins of ``coeff_abs_level_remaining`` with a variable shift. We now count the bins and take the threshold compares for all five parameter values next to the chain, so a step of the chain is only a small multiplexer and an increment. The results are the same bit for bit (``test-unit-rdo``), the latency is unchanged, and ``jr_rdo`` has no failing path inside it from that estimator.

The rough decision's candidate rank missed by 180 ps at the lowest synthesis effort. We moved the sum of SATD and mode cost one stage earlier (``best_list_cost_r``), so the rank stage holds only the pairwise compares, and the unit now meets the clock.

Area of jr_recon
~~~~~~~~~~~~~~~~

jr_recon is the largest unit. ``make synth SYNTH_TOP=jr_recon SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096"`` synthesizes it alone with every module below it kept, and gives 576,001 cells, 57,809 registers, 381 macros and 115,929 um2, with 63 ps of slack (``build/synth-jr_recon/summary.txt``). That is within 0.3% of its figure in the whole design. The table breaks it down by sub-block, each with the modules below it. Macro areas are those of the library (for example 82.4 um2 for a fakeregfile_32x46 and 275.2 um2 for a fakeregfile_128x64).

.. list-table::
   :header-rows: 1

   * - Sub-block
     - What it holds
     - Registers
     - Macros
     - Area (um2)
   * - Inverse transform, matrix stages of both passes (``jr_xfm_mat``, 2 copies)
     - 512 products and their partial sums each, pipeline registers
     - 32,164
     - 0
     - 48,096
   * - Inverse transform, rest of the row pass
     - rounding, clipping and output registers
     - 4,478
     - 0
     - 5,020
   * - Inverse transform, column-pass ring (``jr_xfm_tstore``)
     - 8 banks of 16 words of 293 bits
     - 334
     - 56 fakeregfile_32x46
     - 6,092 (4,615 in macros)
   * - Inverse transform, rest of the column pass, the 4x4 direct path and control
     - operand selection, the 4x4 fast path (2,680 um2), the residual output
     - 1,734
     - 0
     - 7,151
   * - Neighbour store, five edge stores (``jr_pred_edge_store``)
     - the final edges and one store for each of the four same-depth levels, each 16 row banks and 16 column banks of 22 words of 40 bits
     - 142
     - 160 fakeregfile_32x46
     - 16,986 (13,186 in macros)
   * - Neighbour store, top line (``u_line`` of ``jr_recon_nb``)
     - 64 words of 1,280 bits
     - 0
     - 5 fakeram7_64x256
     - 7,587
   * - Neighbour store, rest (``jr_recon_nb``)
     - the packed pending edges, left column and current and next top line (6,400 bits), read selection
     - 7,711
     - 0
     - 5,012
   * - Recon CTU buffer (``u_buffer``)
     - 768 words of 160 bits, two slots
     - 5
     - 96 fakeregfile_32x46
     - 8,176 (7,912 in macros)
   * - Block queue (``jr_recon_blkq``)
     - 256 blocks of prediction, source and command, and two head entries in flops
     - 751
     - 64 fakeregfile_32x46
     - 5,841 (5,274 in macros)
   * - Same-depth edge capture (``jr_recon_sd``)
     - bottom rows and right columns of 12 candidates (7,680 bits of flops), best queue
     - 7,701
     - 0
     - 4,121
   * - jr_recon itself
     - QpY and TU-edge maps of two slots (1,792 bits), the add, clip and SSE stages
     - 2,701
     - 0
     - 1,834

Some of this need not be there. The RAM wrappers pick the macro shape that wastes the fewest bits, and in ASAP7 that is often the smallest shape, which costs far more area per bit (fakeregfile_32x46 takes 0.056 um2 a bit, fakeregfile_128x64 0.034). The four same-depth level stores are never written or read at two levels in one cycle, and they use only the 16 luma words of their 22. The edge capture is a flop array that is written a 4-sample chunk at a time and read one chunk a cycle by the copy. We propose these removals, and have made none of them yet because the datapath of jr_recon is being split into two lanes:

.. list-table::
   :header-rows: 1

   * - Change
     - Macros
     - Area saved (um2)
   * - Recon CTU buffer on 18 fakeregfile_128x64 in place of 96 fakeregfile_32x46
     - 96 to 18
     - 2,958
   * - Block queue on 12 fakeregfile_128x64 in place of 64 fakeregfile_32x46
     - 64 to 12
     - 1,972
   * - The four same-depth level stores as one store with the level in the address, 32 banks of 64 words on 64 fakeregfile_32x46
     - 128 to 64
     - 5,274 in macros, and some of the read selection
   * - The edge capture of ``jr_recon_sd`` in two RAMs of 96 words of 40 bits (3 fakeregfile_32x46 each), with one more cycle in the copy
     - 0 to 6
     - about 3,000 (an estimate from the module's 4,121 um2, of which about 2,240 um2 are its flops)

Together they would take jr_recon from 381 to 193 macros and save about 13,200 um2, 11% of the unit. The first two need the wrappers to pick their shape by area, which changes the macros of other units too. The column-pass ring uses half the depth of its 56 macros, but no shape of 16 words exists, and as flops it would be larger. The matrix stages are datapath, not storage, and take 41% of the unit.

Coder bypass strings
--------------------

The coder hands the arithmetic coder one step a cycle, a regular bin with up to four bypass bins or up to four bypass bins alone (algorithm document, Coder cycle costs). Bypass bins that follow each other go out as one string, four bins a step, whichever elements they belong to. Escape-heavy residual and long SAO offsets therefore run at the full bypass rate, and an element boundary costs no cycle of its own.

In the residual binarizer a CG's signs and its ``coeff_abs_level_remaining`` codes form one string. Which levels escape, and from which base, follows from the CG's own levels, so ``jr_cabac_cg_bypass`` works it out as the CG word is taken from the ring and does not wait for the greater-1 bins. From the next cycle it writes the sign bins and then one escape code a cycle into a ring of 128 bins, and the binarizer takes the string four bins at a time, the first four with the CG's last greater-1 or greater-2 bin. A CG codes at least one regular bin more than it has escape codes, so the whole string is in the ring by its first chunk unless the ring fills. A code is written into a 40-bin window, and the writer waits while that window could reach bins not yet taken. When it waits the ring holds more than 85 bins, and each of the at most 16 codes after it lowers the fill by three bins at most, so the ring always holds a full chunk while codes are outstanding (``a_no_starve``). Only a last CG with a single level of 1 at scan position 0 hands out its string in the cycle after it is taken, and that string is one sign, which comes straight from the sign logic.

The SAO binarizer lays out the luma string and the chroma string (Cb, then Cr) when it takes the parameters, with the start of each offset, the end of its ones and the tail of signs and band position or edge class. Each cycle it picks the four bins at its position from that layout.

Stage 2's count (``jr_rdo_count``) now sums each CG's remainder bins rather than their cycles and adds the CG's sign bins less one, so the CG's string cycles are that sum shifted right by two. The model counts the same way. ``test-unit-cabac_top`` checks every CTU's coder cycles against the model and passes, with 859,934 bins in 545,425 cycles over its 32 frames (546,335 cycles before). Its stimulus has few escape codes, so the gain there is small.

Before the change, one CTU of noise at QP 0 took 70,896 bins in 27,374 steps, 2.59 bins a step (``test-top-frame-qp0``), and noise at QP 22 took 17,615 coder cycles (``test-top-frame-qp22``). The top-level figures after the change have not been measured yet, and the new paths (the escape binarizer into the ring, the SAO layout and the string sum of ``jr_rdo_count``) have not been through synthesis.

Clock enables
-------------

Every unit except ``jr_regs`` and the write arbiter runs on a gated clock (``g_cg[u]`` in ``jr_venc``). The gate is open while the unit's job enable is set and the unit is either busy, which is its idle output low, or being woken. A wake is a request, handshake or read that reaches the unit's ports in the current cycle, so the unit's flops take it at the end of that cycle and no cycle is lost. Reset, abort and frame start open every gate. Inside the fetch and the rough decision, register groups that load in few of their unit's cycles have gates of their own, described below. Synthesis turns no other enable into a gate, so these gates are the whole of clock gating in the netlist.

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

The abort pulse clears the units in its own cycle, which brings two hazards. The prediction drops its blocks from the abort cycle on, so a TU can be cut short on its way into ``jr_xfm``, and its column pass would then wait for the rest of that TU and never go idle. ``jr_xfm`` is therefore cleared by the abort like the other units. Also, a pulse that a unit registers in the abort cycle reaches the others only after they are cleared. ``jr_rdo`` drops its commit, CTU-start, candidate-release and rollback pulses in the abort cycle, keeps its commit pointer where it was and clears a pending rollback. A ring commit let through there would leave a CTU of the aborted frame ahead of the coder's read pointer, and the coder would start on it with no frame to write to. ``jr_cabac`` asserts that no ring commit comes in the cycle after an abort (``a_no_commit_after_abort``).

Reset has a similar hazard. The valid flops of the pipelines have a synchronous reset, so up to the first reset edge they hold whatever state the flops powered up in. The edge stores (``jr_pred_edge_store``) qualify their RAM write and read enables with ``i_rst_n``, because their chroma word addresses can pass the end of the RAM for a random command.

Gates inside the units
~~~~~~~~~~~~~~~~~~~~~~

A unit's gate stays open for whole CTUs, but many of its registers load only now and then. In the rough decision the reference stores load on setup and commit slots, a PU's reference stages once per PU (every fourth slot at 4x4, every 256th at 32x32), and the SATD stages after the quarter combination once per 8x8 block above the 4x4 level. Each such group has a load enable and its own ``jr_clk_gate``, placed on the unit's gated clock, so its clock runs only while both gates are open. The group's registers keep their load condition too, so the gate removes only edges on which nothing would load and every output stays the same. Valid bits and other reset state stay on the unit's clock, because a synchronous reset needs clock edges.

.. list-table::
   :header-rows: 1

   * - Unit
     - Group (gate instance)
     - Registers
     - Gate opens on
   * - jr_fetch
     - each of the four row-buffer rows (``u_rx.g_row[r].u_cg``)
     - 640
     - a beat or a row copy into that row
   * - jr_fetch
     - tile write stage (``u_rx.u_write_cg``)
     - 330
     - a tile write
   * - jr_rmd
     - CTU contexts (``u_ctx_cg``)
     - 146
     - a CTU's acceptance
   * - jr_rmd
     - held source tile (``u_tile_cg``)
     - 320
     - a lane read
   * - jr_rmd
     - output queue (``u_queue_cg``)
     - 926
     - a CTU's last candidate list
   * - jr_rmd_ref
     - reference stores (``u_store_cg``)
     - 4,010
     - CTU setup, a word of the row above, a commit
   * - jr_rmd_ref
     - gather, substitution and filter stages
     - 1,325, 1,292 and 2,694
     - a gather, then the valid of the stage before
   * - jr_rmd_satd (each of 9 lanes)
     - held quarters (``u_hold_cg``) and quarter pairs (``u_pair_cg``)
     - 240 and 512
     - quarters 0 and 2, and quarter 1, of an 8x8 block
   * - jr_rmd_satd (each of 9 lanes)
     - stages 6 to 9 (``u_s6_cg`` to ``u_s9_cg``)
     - 1,089, 577, 85 and 25
     - a 4x4 block or the last quarter of an 8x8 block, then the valid of the stage before
   * - jr_rmd_decide
     - SATD sums of each batch (``g_acc[b].u_cg``)
     - 225 each
     - a SATD of that batch
   * - jr_rmd_decide
     - PU snapshot and 64x64 sums
     - 966 and 946
     - a PU's last slot, a 32x32 snapshot
   * - jr_rmd_decide
     - compare, rank, list, best (with the neighbour modes), merge and candidate stages
     - 1,264, 249, 402, 1,134, 120 and 39
     - the valid of the stage before
   * - jr_rmd_decide
     - 8x8 SATD sums for rate control (``u_sum_cg``)
     - 416
     - a best 8x8 mode

Together these hold 39,901 of the rough decision's registers and 2,890 of the fetch's, by declared width in the default build.

The lanes' valid chains now open the SATD stage gates, so a stray valid would clock a stage for nothing. ``jr_rmd`` asserts that every lane's prediction valid and SATD valid follow the slot tokens exactly (``a_pred_valid`` and ``a_satd_valid``), also after reset and abort, and ``jr_rmd_satd`` asserts that the held quarters and the quarter pairs were loaded in the cycles before the stage that uses them. ``make test-unit-rmd`` runs with these assertions.

Measurement
~~~~~~~~~~~

``make clock-enable`` runs four top-level tests (``frame-basic``, ``frame-416x240``, ``b2b`` and ``decision-64``) with ``+clock_enable_report``, with which the testbench's checker of ``jr_venc`` counts the cycles out of reset and the cycles in which each unit's gate is enabled. Every ``jr_clk_gate`` also counts the edges of its input clock on which its enable is high, and the report lists each gate by its instance path. The input clock of a gate inside a unit is the unit's gated clock, so such a gate counts only cycles in which both gates are open. The figure is the share of register-cycles with the clock enabled:

.. code-block:: text

   share = sum over units (registers x enabled cycles) / (all registers x cycles)

Registers on the free clock count as enabled in every cycle, and registers behind a gate inside a unit count in the cycles that gate counted. For example, a unit of 1,000 registers that is enabled in half of 100,000 cycles adds 50 million enabled register-cycles. If 400 of those registers sit behind an inner gate that is open in 10,000 of the cycles, the unit adds 30 million for its other 600 registers and 4 million for the 400, so 34 million. The target is at most 40%.

The unit register counts are those of the last ``make synth`` (table above), because synthesis reports registers per unit only. The counts of the inner groups are their declared widths in the default build, listed in ``scripts/clock_enable.py``, and are taken out of their unit's count. The script fails if the report holds a gate that has no count, or lacks one that has.

Before the gates inside the units, ``make clock-enable`` measured 43.3% over 208,478 cycles, so the target was missed then. The table gives each unit's share of cycles with its gate open, and its part of all enabled register-cycles in that run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Clock enabled
     - Part of the enabled register-cycles
   * - jr_regs (free clock)
     - 2,868
     - 100.0%
     - 2.7%
   * - jr_fetch
     - 3,460
     - 89.3%
     - 2.9%
   * - jr_rmd
     - 48,122
     - 84.8%
     - 38.8%
   * - jr_rc
     - 4,355
     - 0.1%
     - 0.0%
   * - jr_pred
     - 8,695
     - 10.3%
     - 0.8%
   * - jr_xfm
     - 25,556
     - 18.7%
     - 4.5%
   * - jr_recon
     - 57,456
     - 31.4%
     - 17.1%
   * - jr_rdo
     - 37,463
     - 31.4%
     - 11.2%
   * - jr_lf
     - 44,750
     - 43.9%
     - 18.7%
   * - jr_cabac
     - 5,940
     - 45.3%
     - 2.6%
   * - jr_nal
     - 3,941
     - 12.8%
     - 0.5%

The rough decision held 39% of the enabled register-cycles. Its slot pipeline runs for 4,096 cycles of every CTU, and in these tests it has a CTU in about 85% of the cycles, so its own gate cannot close more often without less work. That is why the gates inside it matter most. The lanes and the first three SATD stages load in every slot and stay on the unit's clock.

With the gates inside the rough decision and the fetch, ``make clock-enable`` measures 33.2% over 233,732 cycles, within the target of 40%. It was run on the design whose synthesis table is above, with that table's register counts. The inner column gives the share of the unit's registers that sit behind gates of their own, and the script also prints each inner gate's share of cycles.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Clock enabled
     - Registers behind inner gates
     - Part of the enabled register-cycles
   * - jr_regs (free clock)
     - 2,964
     - 100.0%
     - none
     - 3.6%
   * - jr_fetch
     - 3,460
     - 90.5%
     - 83.5%
     - 0.7%
   * - jr_rmd
     - 48,143
     - 86.6%
     - 82.9%
     - 17.0%
   * - jr_rc
     - 4,355
     - 6.7%
     - none
     - 0.4%
   * - jr_pred
     - 8,699
     - 9.0%
     - none
     - 1.0%
   * - jr_xfm
     - 25,342
     - 16.5%
     - none
     - 5.1%
   * - jr_recon
     - 57,559
     - 25.9%
     - none
     - 18.1%
   * - jr_rdo
     - 42,706
     - 56.0%
     - none
     - 29.0%
   * - jr_lf
     - 44,750
     - 40.0%
     - none
     - 21.7%
   * - jr_cabac
     - 5,940
     - 40.1%
     - none
     - 2.9%
   * - jr_nal
     - 3,941
     - 11.2%
     - none
     - 0.5%

The inner groups are counted at their declared widths, and synthesis keeps about 1,950 fewer registers in them (for example 5,710 of the 6,436 declared in ``jr_rmd_decide``), so the figure reads about half a point low.

Unit idle checks
----------------

Every unit must idle within 16 cycles of running out of work. The testbench binds a checker to ``jr_venc`` (``jr_tb_venc_checker`` in ``dv/tb/``) that has one assertion per gated unit (``g_idle_check[u].a_unit_idle``), enabled with ``+unit_idle_checks``. A unit has work while a request or handshake is on its ports, or while a CTU, block or burst it has taken has not yet been handed on. The checker keeps the counts from the handshakes at the top level, for example blocks into ``jr_pred`` (``cmd_valid``) against blocks out (``blk_valid``). After 16 cycles without work the unit's idle output must be high. ``make test-top-unit-idle`` runs the checks on ``frame-basic``.

Some work shows on no port while it runs. At frame start the decision pass initialises its context states and the NAL packer writes the parameter sets, and a segment start or frame end token sets the packer writing a slice header or flushing its last beat. Such work ends when the unit first reports idle after it was given. Frame start also restarts every unit's count, because it opens every gate. The loop filter hands a CTU on at its CTU end (``lf_ctu_done``), not at the slot release, because the write-back and the line store come after the release. With these rules ``make test-top-unit-idle`` passes, and so do ``frame-416x240`` and ``b2b`` when run with ``+unit_idle_checks``.

The test runs a rough-only frame. With the fine decision, blocks of the decision pass leave ``jr_recon`` without a ``blk_done_valid``, so its count never returns to zero and its check holds only between frames. Counting those blocks out at ``tu_done_valid`` would close that gap.

Power
-----

``make power`` times each unit of the synthesized netlist for power with OpenSTA (``syn/power.tcl``) at the slow corner, with the unit's clock running in every cycle and its inputs toggling at 0.1 per cycle. A gated unit does not switch while its clock is stopped, so the unit's internal and switching power is scaled by the share of cycles its clock was enabled in ``make clock-enable``, and its leakage is taken whole. There is no clock tree yet, so the figure holds the clock pins of the flops but not the tree's buffers. The scaling uses each unit's own gate only, so the gates inside the fetch and the rough decision do not show in it yet.

The table below is from ``make power`` on the design before the bound of the hard bit allowance, the per-quadrant cursors of the decision pass, the shorter 4x4 link and the gates inside the rough decision and the fetch, with that design's netlist and its clock enables (43.3% of register-cycles). ``make power`` prints the table (``build/power/units/power.txt``). It took about 96 minutes on a loaded machine, most of it in the three largest units. The design draws 879 mW at the slow corner: 81 mW of cell switching and internal power, 674 mW of macro internal power and 124 mW of leakage. The macro figure is an upper bound, because the fakeram libraries charge internal power on every clock edge whether or not the macro is selected, so selecting a macro only on access does not show in it.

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
     - 1.18
   * - jr_fetch
     - 89.3%
     - 1.55
     - 150.01
     - 20.15
     - 171.71
   * - jr_rmd
     - 84.8%
     - 15.97
     - 62.08
     - 6.89
     - 84.93
   * - jr_rc
     - 0.1%
     - 0.00
     - 0.00
     - 0.03
     - 0.03
   * - jr_pred
     - 10.3%
     - 0.42
     - 7.08
     - 4.31
     - 11.82
   * - jr_xfm
     - 18.7%
     - 8.54
     - 27.77
     - 9.33
     - 45.64
   * - jr_recon
     - 31.4%
     - 36.69
     - 255.51
     - 49.88
     - 342.08
   * - jr_rdo
     - 31.4%
     - 7.06
     - 5.42
     - 1.38
     - 13.86
   * - jr_lf
     - 43.9%
     - 8.33
     - 126.60
     - 26.52
     - 161.46
   * - jr_cabac
     - 45.3%
     - 1.25
     - 39.06
     - 5.21
     - 45.52
   * - jr_nal
     - 12.8%
     - 0.20
     - 0.00
     - 0.03
     - 0.23
   * - jr_axi_wr_arb
     - 100.0%
     - 0.06
     - 0.00
     - 0.00
     - 0.07
