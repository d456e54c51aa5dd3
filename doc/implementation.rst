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

Before placement, ``syn/jr_venc_synth.sdc`` adds one exception. The block registers ``i_rst_n`` once (``rst_n_r`` in ``jr_venc``), and that register reaches all 235,000 flops through one net that gets its buffer tree only at placement. Timing that net unbuffered says nothing about the layout, so the constraints take it as an ideal net (no wire or load delay) that does not propagate. Everything around it is timed: the ``i_rst_n`` input into the reset register, the clock-gate enables, the APB response and the gating of the interrupt and the AXI valids, the reset register itself, and every gate behind the net. These gates include the clock-gate enables (reset ORed with abort, frame start and the wake terms), the RAM enables gated with reset in the fetch and the prediction edge store, the fetch's request flag and the unit resets combined with abort. After placement the net is timed with its tree like any other. A unit synthesized alone takes the same exception on its ``i_rst_n`` input.

Results
-------

``make synth`` builds the netlist in ``build/synth/jr_venc.v`` and prints the table below (``build/synth/summary.txt``). It fails if synthesis fails, a report is missing or a line it needs cannot be parsed. Slack is the synthesis estimate of the layout (wires, clock tree and the buffers that placement will add), not a timing of the bare netlist, whose high-fanout nets are still unbuffered. It covers every path except the ideal reset net of the constraints. The whole-design table below was taken with the present constraints, so it times the reset logic listed under Constraints. Other whole-design figures on this page that predate the registered reset say so. With the present constraints, ``make synth SYNTH_TOP=jr_regs SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096 RDO_CAND=3" SYNTH_EFFORT=0`` gives 11,661 cells, 3,232 registers and 1,727 um2 for jr_regs alone and meets the clock with 6 ps to spare, on a path from the ``i_ring_wptr`` input (750 ps of input delay) into the ring free-space difference.

The loop filter now keeps no array over 4,096 bits in flops, so synthesis runs with the tool's default limit for a memory built from flops. A synthesis run of the whole default build to its word-level stage with that limit finds no array over it in any unit. Its left CTU's columns for SAO sit in a single-port RAM (``u_left`` in ``jr_lf_out``, 38 words of 80 bits in the default build, three fakeram7_64x28 macros), one word per block row and component. The SAO statistics walk keeps its three rotating block rows in twelve one-read one-write RAMs (``g_rot[r].g_bank[b].u_row`` in ``jr_lf_sao_walk``), four banks per row split by block column, each of five 160-bit words on four fakeregfile_32x46 macros. The whole-design table below includes both. Synthesized alone before the walk's RAMs and after them and its new order (``make synth SYNTH_TOP=jr_lf SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096"``), jr_lf gives:

.. list-table::
   :header-rows: 1

   * - jr_lf alone
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
   * - Row buffers in flops
     - 237,623
     - 40,327
     - 205
     - 59,991
     - 33
   * - Row buffers in RAM
     - 209,834
     - 33,193
     - 253
     - 59,863
     - 22

jr_lf_sao_walk went from 8,793 registers and 5,153 um2 to 1,659 registers and 5,141 um2, of which 3,956 um2 are its 48 macros. The area is about even because each bank uses 5 of its macros' 32 words. In both runs the worst path lies in jr_lf_sao_dec, which the change did not touch.

The design has 2,157,726 cells, 257,900 of them registers, in 433,455 um2, and misses the 2,500 ps clock by 149 ps (``make synth`` on the design with the registered ports of jr_xfm, jr_recon, the coder, the NAL packer, rate control and jr_regs, and the RAM wrapper that takes the fewest macros within a tenth of the least area). The last column gives each unit's slack in the run before these changes, which also predates the registered reset and took every path from ``i_rst_n`` as false (2,157,637 cells, 406,732 um2, -119 ps). Most of the area growth is in the macros, because the wrapper no longer uses the 128x64 register file: jr_recon went from 232 to 277 macros and the coder from 40 to 80.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
     - Run before (ps)
   * - jr_regs
     - 11,193
     - 3,105
     - 0
     - 1,661
     - 2.8
     - 2.5
   * - jr_fetch
     - 20,122
     - 3,460
     - 156
     - 13,297
     - 93.1
     - 122.5
   * - jr_rmd
     - 491,865
     - 48,143
     - 46
     - 73,042
     - 1.5
     - 3.0
   * - jr_rc
     - 21,243
     - 4,973
     - 0
     - 3,060
     - 6.3
     - 5.5
   * - jr_rdo
     - 262,621
     - 43,016
     - 56
     - 47,143
     - -48.8
     - -41.9
   * - jr_pred
     - 118,527
     - 8,708
     - 32
     - 18,046
     - 1.4
     - 0.2
   * - jr_xfm
     - 351,438
     - 38,736
     - 145
     - 64,423
     - 15.8
     - -73.6
   * - jr_recon (with jr_itx)
     - 622,835
     - 64,498
     - 277
     - 127,696
     - -149.0
     - -119.0
   * - jr_lf
     - 207,134
     - 33,142
     - 213
     - 59,786
     - -5.1
     - -14.8
   * - jr_cabac
     - 35,315
     - 6,325
     - 80
     - 23,095
     - 5.4
     - -4.6
   * - jr_nal
     - 14,944
     - 3,732
     - 0
     - 2,144
     - 3.3
     - 6.9
   * - jr_axi_wr_arb
     - 395
     - 59
     - 0
     - 52
     - 1.3
     - 1.3
   * - jr_venc (clock gates and wiring)
     - 94
     - 3
     - 0
     - 10
     - -7.5
     - -9.0

The table below gives the worst path of each unit. A path that ends at a unit's port is timed against the share of the cycle that synthesis gives that side of the port, so the same path between two units can show on either side, and such figures move from run to run by a few tens of picoseconds. The whole-design timing can find a path that the unit's own timing passes. Its latest path is then added to the unit that holds its end, and here that is jr_recon.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path (start to end)
     - Slack (ps)
   * - jr_regs
     - ``cfg_r[294]`` to ``o_cfg[294]``
     - 2.8
   * - jr_fetch
     - ``busy_r`` to ``o_idle``
     - 93.1
   * - jr_rmd
     - ``out_head_r`` to ``o_desc[34]``
     - 1.5
   * - jr_rc
     - ``i_desc_ready`` to ``qp_sum_r[30]``
     - 6.3
   * - jr_rdo
     - ``o_ring_commit`` to ``o_cand_release``
     - -48.8
   * - jr_pred
     - ``u_ref.corner4_r[0]`` to ``u_ref.left5_r[159]``
     - 1.4
   * - jr_xfm
     - ``cg_cmd_r[32]`` to ``o_cg_cmd[32]``
     - 15.8
   * - jr_recon
     - ``u_itx.u_small.fast_scaled_r[463]`` to ``u_itx.u_small.g_direct.u_fast.mid_r[205]``
     - -149.0
   * - jr_lf
     - ``u_out.u_wb.w_r[0]`` to ``o_w[0]``
     - -5.1
   * - jr_cabac
     - ``u_walk.rd_ptr_r[10]`` to ``o_ring_rd_ptr[10]``
     - 5.4
   * - jr_nal
     - ``param_bytes_r[25]`` to ``o_param_bytes[25]``
     - 3.3
   * - jr_axi_wr_arb
     - ``i_bresp[0]`` to ``o_b0_resp[0]``
     - 1.3
   * - jr_venc
     - ``o_r_ready`` to ``o_rready``
     - -7.5

jr_xfm now registers its inputs and drives ``o_cg_valid``, ``o_cg_cmd`` and ``o_cg_lvl`` from registers, and jr_recon registers the levels, the keep verdicts and the frame settings at its ports and drives its block-done report, the loop filter's maps and its idle flag from registers, so the border of the two units no longer holds the latest path. The latest path now lies inside jr_recon, in the small lane's direct 4x4 path of the inverse transform, from the scaled levels (``fast_scaled_r``, which now carry the shift by qP / 6) through the rounding shift and clip into the first stage of the 4x4 inverse (``mid_r``), at -149 ps. In the run of the same units before the change to the units' reset, which touched no data path, that path was not among jr_recon's three worst and jr_recon's worst was its ``o_nb_rd_top`` port (-34.1 ps), so the figure moves by more than a hundred picoseconds between runs. Synthesized flat for layout, jr_recon meets the clock by 43 ps by the same estimate, and its layout passes (Layout). jr_rdo's ``o_cand_release`` (-48.8 ps) is driven by one register that synthesis shares with ``o_commit`` and ``o_ring_commit``, so that register carries the load of three ports. The ports of jr_lf (``o_w``, -5.1 ps) and of the top level (``o_rready`` behind the fetch's unregistered ready, -7.5 ps) are registers or a single gate against the share that the AXI ports leave them.

The path from the NAL packer's idle output into the frame end of jr_regs still shows a miss. Its top-level part, the port buffer and the AND of the unit idles, has -9.0 ps against its share, while the packer's side passes by 25.8 ps and the side of jr_regs, which pushes the frame result, by 8.2 ps. Adding up the delays of the three parts (the packer's idle at 2,043 ps, 72 ps at the top level and 306 ps inside jr_regs), the frame end reaches the result FIFO with under 1 ps to spare. That sum is our own reading of the estimate. The path was named from the packer's ``i_ring_rptr``, so in a second run we compared the ring room against a copy of the host's read pointer registered in the packer. The idle output then left at 2,047 ps instead of 2,043 ps, named from ``issue_r``, the top-level part showed -15.4 ps, and the sum came to 2.5 ps late. The length lies in the packer's own ring-room arithmetic (the bytes in use, the burst cut at 4 KB and at the ring end, and the room compare, all built as ripple adders), not in where the pointer comes from, so we took the change out again. A fix would register the bytes in use and the burst limit a cycle ahead. That is safe after a burst, because the next one cannot start for two cycles, but the check must wait a cycle after the head offset loads into an empty FIFO, which moves the packer's AXI timing by a cycle there. The packer now keeps the ring room in a register (``room_r``) that holds the byte path back, so the burst checks hold only the cut at 4 KB and at the ring end. That change has not been through synthesis yet.

The second run also held the rough decision's early start (design document, Stage 1) and gave 2,157,791 cells, 406,705 um2 and -126 ps on the same latest path. jr_rmd showed -1.8 ps there, on the input path from stage 2's read enable ``i_cand_rd_en`` to the candidate RAM's row register (3.0 ps in the first run). The early start does not touch that path, and only the share that synthesis gave the port moved.

The NAL packer's idle output feeds the frame-idle term of jr_regs, which ends the frame and pushes the frame result. The idle output waited for the burst checks, and those read the beat FIFO's head offset through the FIFO's read multiplexer (a 16-way select of 208-bit beats) before adding the ring base, cutting the burst at 4 KB and at the ring end and comparing the ring room. We now keep the head's offset in a register of its own in the packer. Beats are pushed back to back, so the beat behind the head starts at the head's end offset rounded down to a beat. Only the abort drop breaks that, and it empties the FIFO before the packer can go on. An assertion (``a_head_offset``) compares the register with the FIFO head whenever a beat waits outside a drop. The FIFO's copy of the offset is no longer read, and jr_nal went from 3,941 to 3,521 registers and from 2,273 to 2,084 um2. The idle output now leaves the packer at 1,990 ps instead of 2,122 ps, and its slack inside jr_nal went from 10.3 to 78.1 ps. The top-level part of the path, the port buffer and the AND of the unit idles, still shows a miss against its share of the cycle (-17.3 ps in the run after this change, -10.9 ps in the last run), because synthesis gave the three parts new shares. Adding up the delays of the three parts in the run after this change, the frame end reaches the registers of jr_regs when they need it, where before it was about 70 ps late. That sum is our own reading of the estimate, not a figure that synthesis reports. The AXI addresses and beats, the token handshakes and the idle output come in the same cycles as before: a trace of them, bound into the unit testbench of ``make test-unit-nal`` for the comparison, is the same over seeds 1 to 7, and the top-level reports of ``test-top-decision-64``, ``-frame-basic``, ``-sao-decision-64``, ``-sao-frame-basic``, ``-sao-merge``, ``-sao-frame-416x240``, ``-abort``, ``-abort-states`` and ``-b2b`` are unchanged.

The scorer's stage A starts at the head of the evaluation queue, a FIFO of 64 evaluations, and its read multiplexer took about 500 ps of the whole-design path above before the stage's own work (the neighbour modes, the mode-rate compare and the rate sums). We now hold the queue head in a register of its own. It is loaded straight from the issue side when nothing waits in front, and otherwise from the FIFO behind it when the head is taken. The queue gives the same head, count, empty and full in every cycle as the single FIFO did, and an assertion (``a_eval_rest_count``) checks that the FIFO holds one evaluation fewer than the queue. The FIFO keeps 64 entries although it never holds more than 63, because a depth below a power of two adds a range guard to its read. ``make test-unit-rdo`` prints the same figures as before the change (the last CTU's cycles of each of its ten frames, the largest stage-2 CTU of 14,170 cycles, the stall cycles by cause and 28,493 checks passed), and the top-level reports named above are unchanged with both changes in. In the last run jr_rdo grew from 40,568 to 41,223 um2 with the head register, and its worst path inside the unit's own timing is now in the rate estimator (75 ps).

Two paths that failed in earlier runs now meet the clock. In the coder-cycle count of the reconstruction pass (``jr_rdo_count``), sixteen steps of the Rice parameter chain and their sum shared one cycle (-210 ps). Each step takes the parameter up by one while it is below a bound that depends only on the level, so we now build the chain as a prefix of small functions of the parameter. Each level's step is a table of five values, two tables compose by a 5-to-1 multiplexer per entry, and a prefix over the 16 levels is four compositions deep. The counts are the same as the serial chain's (``test-unit-rdo``, and two million random CGs against the serial version). In the scorer's stage A (``jr_rdo_score``, -95 ps), the queue head, the bin-cost look-ups of the context states and up to ten chroma cbf costs shared one cycle. The snapshot of the context states holds still for a whole CTU, so the scorer now looks the bin costs up once at the CTU start, and takes a 64x64 CU's chroma cbf cost from the count of its coded TUs.

Rate control and the NAL packer meet the clock now. Rate control missed by 170 ps from ``rpt_offset_r`` to ``rpt_product_r`` of ``jr_rc``, where one step of its report sequence looked up the exponential table by the report's offset and multiplied the result by the reported bits. We look the table up in step 0, which already reads the offset, into ``rpt_scale_r``, so step 1 holds only the multiply. The NAL packer missed by 118 ps from ``step_r`` to ``acc_r`` of ``jr_nal``, where one cycle looked up the next header field, turned it into its Exp-Golomb code (a negation, an increment and a leading-one search) and shifted the code into the bit accumulator. The field's code length and bits are now registered a cycle ahead of the accumulator. The look-up runs one field ahead and loads its first field on the last start-code byte, so a header takes the same cycles as before and slice data is not touched.

``jr_rdo_count`` used to walk eight levels of the Rice chain in each of two stages, each step with its own greater1 and greater2 decisions, remainder base, bin count and variable shift, which is how the rate estimator below had failed. That walk was not synthesized on its own. The first stage now works out the flags, the base and the remainder's cycles at each of the five Rice parameters for all 16 levels, so the second stage holds only the chain described above. The counts are the same (``test-unit-rdo``, and the ``counted`` column of the top-level reports), and the latency is unchanged.

Before those changes, the same design missed the clock by 199 ps in the rate estimator of the decision pass, from ``s4_rice_r`` to ``s5_bypass_r`` of ``jr_rate``. Each of stages 3 and 4 runs eight steps of the Rice parameter chain, and every step shifted the threshold by the current parameter, compared it and then counted the bins of ``coeff_abs_level_remaining`` with a variable shift. We now count the bins and take the threshold compares for all five parameter values next to the chain, so a step of the chain is only a small multiplexer and an increment. The results are the same bit for bit (``test-unit-rdo``), the latency is unchanged, and ``jr_rdo`` has no failing path inside it from that estimator.

The rough decision's candidate rank missed by 180 ps at the lowest synthesis effort. We moved the sum of SATD and mode cost one stage earlier (``best_list_cost_r``), so the rank stage holds only the pairwise compares, and the unit now meets the clock.

Ports between units
~~~~~~~~~~~~~~~~~~~

A path from one unit into another is timed with a share of the cycle on each side, and the reading side's logic sets how much the driving side gets. A port driven by one register could therefore miss when the unit behind it ran the input into deep logic. In the control and stage-3 units, inputs from other units now go into registers through a few gates, and the outputs to other units come from registers:

- The coder copies the job fields and the SAO set into registers at its ports, and the SAO layout starts from the copy. The walker sees the set a cycle after it arrives, so a CTU whose SAO set comes after the coder has started waiting for it waits one cycle more. That wait is not part of the CTU's coder cycles, which ``test-unit-cabac_top`` still finds equal to the model's.
- The NAL packer copies the job fields behind its header fields and the ring base, size and read pointer. The burst limit is registered, and in the cycle after a new head offset no burst starts and the packer does not report idle, so its idle output comes from registers through a few gates. The token ready no longer depends on the token, and a segment end now waits for the emulation stage as a byte does.
- Rate control registers the frame settings behind the room's reserves, the target, the cap and the header charges. It keeps the reserves of the four CTU shapes in registers, so a CTU's reserve is picked by its place, adds a CTU's SATD to the frame sum from its intake register, and checks the lag by moving the report count up rather than the descriptor's address down.
- jr_regs takes the ring write pointer into a register and copies RING_RPTR, RING_SIZE and RING_THRESH beside it. The free space is worked out from the four copies in the next stage, so RING_SPACE still rises three cycles after the four registers stood together. The unit enables for the clock gates come straight from a register.

The table compares ``make synth`` on the design before these changes with the run after them. The design's worst slack went from -165 ps to -88 ps, and in both runs the latest path lies in jr_xfm's lane merge and jr_recon's inverse transform. The frame-idle input of jr_regs now arrives at 1,731 ps instead of 1,881 ps and has 70.2 ps to spare inside the unit (33.8 ps before).

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst path after
     - Slack after (ps)
     - Slack before (ps)
   * - jr_regs
     - ``cfg_r[56]`` to ``o_cfg[56]``
     - -0.9
     - -4.8
   * - jr_rc
     - ``u_room.room_step_r[2]`` to ``u_room.room_acc_r[32]``
     - 8.2
     - 4.8
   * - jr_lf
     - ``u_out.u_wb.b_ready_r`` to ``o_b_ready``
     - -6.7
     - -17.9
   * - jr_cabac
     - ``u_walk.rd_ptr_r[10]`` to ``o_ring_rd_ptr[10]``
     - 1.8
     - -10.0
   * - jr_nal
     - ``err_r`` to ``o_err_write``
     - 3.7
     - 1.0
   * - jr_venc
     - ``u_fetch/o_r_ready`` to ``o_rready``
     - -7.5
     - -7.8

Three ports still miss against their share. Bits 56 and 59 of ``o_cfg`` are the Cr QP offset, which a unit outside stage 3 reads into deep logic. The loop filter's ``o_b_ready`` and ``o_w`` are registers that the write arbiter passes straight to the top-level ports. The top level's ``o_rready`` is the fetch's ready, which is not registered, behind the AND that holds it low in reset.

Synthesized alone, each unit meets the clock with this margin (before and after): jr_regs 11 and 312 ps, jr_rc 83 and 33 ps, jr_cabac 26 and 28 ps, jr_nal 39 and 34 ps. In jr_regs the input path from ``i_ring_wptr`` was the latest path and is gone. The latest path of jr_rc is now the room's step multiplexer in front of its accumulator, and its worst input path is from ``i_desc`` to ``o_desc_ready`` (47 ps).

Layout
------

The design has about 2.2 million cells, far past the 40,000 at which the requirements allow a block to be laid out in parts, so ``make pnr`` lays out the default build unit by unit. It takes each of the twelve units that ``jr_venc`` instantiates (jr_regs, jr_fetch, jr_rmd, jr_rc, jr_rdo, jr_pred, jr_xfm, jr_recon, jr_lf, jr_cabac, jr_nal and the write arbiter jr_axi_wr_arb) with the parameters of the default build that the unit declares, synthesizes it flat at the slow corner, and places and routes it in the stock OpenROAD flow for ASAP7. Every unit is laid out from one settings file (``syn/layout/config.mk``) and one set of constraints (``syn/jr_venc.sdc``). A unit's ports therefore get the block's own port constraints, 750 ps maximum and 50 ps minimum input and output delay against the 2,500 ps clock with 50 ps uncertainty, and each side of a path between two units is held to its share of the cycle. The whole paths between units are timed only in ``make synth``. The 94 cells of ``jr_venc`` outside the units are not laid out.

A unit passes when its finished layout, timed with the parasitics extracted from its wires, has no negative setup or hold slack at WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), no unrouted net and no violation in the router's DRC report or in a DRC check of the finished layout, and when its routed netlist is proved equal to its RTL. ``syn/layout/check_layout.py`` writes ``build/pnr/<unit>/layout.txt`` and fails on a missing report or a line it cannot read. ``make pnr`` then runs the gate-level test and the check from unknown state (verification document, Gate-level checks) on the netlist of ``make synth``, so ``make synth`` comes first, and it fails unless every part passed. Each step also has its own target (``make pnr-synth-jr_rdo``, ``pnr-flow-jr_rdo``, ``pnr-check-jr_rdo``, ``pnr-eq-jr_rdo``, or ``pnr-jr_rdo`` for all four).

The settings and their reasons:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Core utilization, placement density
     - 50%, 0.60; 40%, 0.50 for jr_recon, jr_rmd and jr_xfm; 3% for jr_axi_wr_arb
     - The transform and rough-decision datapaths are dense in wires. The write arbiter has 391 cells, so its die is sized for its pins.
   * - Aspect ratio, core margin, macro halo
     - 1, 2 um, 2 um
     -
   * - Macro timing
     - One view of each fakeram7 and fakeregfile macro, read at both corners
     - The PDK's macros come with one timing view.
   * - Repair margins
     - 10 ps setup, 15 ps hold
     - The final extraction moves slack by a few picoseconds from the estimates that repair works on.
   * - Hold repair after the clock tree (``post_cts.tcl``)
     - Up to 60% new buffers
     - The tree of a large unit reaches its registers 400 ps and more after the clock port, so every input path needs padding, and the default share ran out before the last one was padded.
   * - Repair after the detailed route
     - Setup and hold on extracted parasitics, 5 ps hold aim
     - The repair before routing sees estimated wires only.
   * - Skew of the clock tree
     - At most 60 ps
     - Without a bound the tree builder spends skew on data paths.

The table gives the layouts of the units. Slack is in picoseconds, the die is square, and the flow time is the sum of the flow's steps on 8 cores that other runs shared.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells (synthesis)
     - Instances (placed)
     - Die (um)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Tree latency WC (ps)
     - Flow (min)
     - Equivalence
     - Layout
   * - jr_regs
     - 11,155
     - 31,919
     - 61.5
     - 463.13
     - 77.85
     - 714.31
     - 12.13
     - 130 to 138
     - 1
     - PASS in 0.1 min
     - PASS
   * - jr_fetch
     - 18,591
     - 82,620
     - 177.7
     - 95.55
     - 50.0
     - 540.87
     - 13.88
     - 236 to 289
     - 2
     - PASS in 0.2 min
     - PASS
   * - jr_rmd
     - 495,147
     - 1,599,317
     - 434.3
     - 2.05
     - 56.41
     - 876.39
     - 11.81
     - 555 to 585
     - 40
     - no answer after 25.9 min
     - PASS
   * - jr_rc
     - 21,197
     - 58,083
     - 82.2
     - 106.86
     - 75.4
     - 538.27
     - 12.77
     - 152 to 156
     - 1
     - PASS in 0.2 min
     - PASS
   * - jr_rdo
     - 258,925
     - 656,821
     - 311.5
     - 19.98
     - 79.57
     - 516.46
     - 6.49
     - 366 to 425
     - 13
     - PASS in 3.5 min
     - PASS
   * - jr_pred
     - 117,854
     - 312,374
     - 196.8
     - 39.36
     - 63.08
     - 520.7
     - 13.06
     - 254 to 301
     - 9
     - PASS in 2.4 min
     - PASS
   * - jr_xfm
     - 339,380
     - 1,056,367
     - 409.2
     - 225.66
     - 79.3
     - 1073.43
     - 11.05
     - 483 to 510
     - 14
     - no answer at the memory budget after 56.5 min
     - PASS
   * - jr_recon
     - 612,935
     - 2,034,175
     - 576.8
     - 2.89
     - 77.4
     - 647.32
     - 11.05
     - 674 to 700
     - 32
     - boxes do not pair
     - PASS
   * - jr_lf
     - 213,567
     - 635,593
     - 360.6
     - 194.85
     - 66.44
     - 1012.58
     - 6.39
     - 447 to 478
     - 19
     - PASS in 2.3 min
     - PASS
   * - jr_cabac
     - 33,311
     - 140,912
     - 219.2
     - 126.83
     - 76.77
     - 987.71
     - 13.04
     - 300 to 348
     - 5
     - PASS in 0.3 min
     - PASS
   * - jr_nal
     - 14,826
     - 41,508
     - 69.6
     - 303.57
     - 74.69
     - 740.81
     - 14.0
     - 132 to 150
     - 1
     - PASS in 0.1 min
     - PASS
   * - jr_axi_wr_arb
     - 393
     - 7,277
     - 45.6
     - 740.35
     - 48.11
     - 850.31
     - 16.11
     - 38 to 39
     - 0
     - PASS in under 0.1 min
     - PASS

Every unit routes without a DRC violation or an unrouted net, and nine of the twelve routed netlists are proved equal to their RTL. The proofs of jr_xfm and jr_rmd ended without an answer, jr_xfm at its 12 GB memory budget after 56 minutes and jr_rmd after 26 minutes, both with no relation found between the registers of the two designs, and the checker proposes to name the reset (``i_rst_n`` low) in the job, which the job does not do yet. The proof of jr_recon stops at once, because the reference holds macros of jr_recon_sd's capture RAMs (from ``u_sd.u_bottom.g_row[8]``) that synthesis removed as never addressed: the RAMs are sized for eight capture contexts, and the unit uses three. The tree latency is the spread of the clock tree's delay from the clock port to the registers at the slow corner, as the tree builder reports it. Input delays are counted from the clock port, so at the fast corner every path from an input to a register must be longer than the tree's delay there, and repair pads each such path with buffers. In the large units that padding is several hundred picoseconds, which is why jr_xfm and jr_recon take every input into a register through at most a few gates and drive every output from a register: a long path behind an input would then miss setup at the slow corner.

The figures were taken unit by unit through the targets of each step, and the two netlist checks through ``make pnr-run-gate-test`` and ``pnr-run-gate-reset``, not by one call of ``make pnr``. jr_rmd, jr_rdo, jr_lf and jr_pred were laid out and proved before the last changes to the RTL. Those changes touched other units and one constant of the prediction package (``RECON_LAT``) that jr_pred does not read, so the four units' own RTL is the one that was laid out, but their layouts were not run again. Every other unit was laid out after its last change. The gate-level checks ran on the netlist of the last ``make synth``, which holds every change.

Stage-2 lanes
-------------

Stage 2 has two datapath lanes of one 4x4 block per cycle each. The small lane takes every 4x4 and 8x8 TB, luma and chroma, and the large lane every 16x16 and 32x32 TB. jr_pred, jr_xfm and the inverse path of jr_recon each hold one lane module per lane, built twice with the lane as a parameter, so a lane carries only the transform sizes and ring depths of its own TBs. A TB of size N passes its lane as (N/4)^2 blocks back to back, and each lane returns its TBs in the order it took them.

.. list-table:: Lanes
   :header-rows: 1

   * - Lane
     - TBs
     - Forward lane (jr_xfm_lane)
     - Inverse lane (jr_itx)
   * - ``LANE_SMALL``
     - 4x4 and 8x8
     - 4- and 8-point passes, direct 4x4 path, 16-block column store, 32-group sign-hiding ring
     - 4- and 8-point passes, direct 4x4 path, 16-block column store
   * - ``LANE_LARGE``
     - 16x16 and 32x32
     - 16- and 32-point passes, 128-block column store (the 32x32 transpose), 128-group sign-hiding ring
     - 16- and 32-point passes, 128-block column store

The shared definitions come first, and every unit builds against them:

* ``jr_pkg`` holds ``S2_LANES``, ``LANE_SMALL``, ``LANE_LARGE`` and the type ``jr_lane_t``, the rule that picks a TB's lane (``tb_lane``), each lane's smallest and largest TB (``lane_min_log2``, ``lane_max_log2``) and ``tb_last_blk``. The block command ``jr_blk_cmd_t`` stays one type for both lanes. It will take a speculation epoch bit when the lanes retire on their own, because then both lanes can hold reconstruction-pass TBs of a quadrant that the 64x64 CU has overruled.
* ``jr_xfm_pkg`` holds each lane's ring depths (``lane_row_depth``, ``lane_col_depth``, ``lane_sdh_depth``) and ``lane_log2n``, which maps sizes a lane never takes onto its own, so that the small lane's 16- and 32-point logic is constant and removed.
* ``jr_pred_pkg`` will give each lane its own command port, source read and neighbour read port. The source store already gives stage 2 32 samples a cycle, one block per lane.
* ``jr_rdo_pkg`` will hold the per-lane TU result (tag, SSE, rate and epoch) and the per-lane state of the rate estimator.

.. list-table:: Interfaces between the stage-2 units
   :header-rows: 1

   * - Path
     - Per lane
     - Now
   * - TB commands, jr_rdo to jr_pred
     - one command stream per lane, each picking its next PU in the cycle of its previous PU's last block
     - one stream
   * - Prediction and source blocks, jr_pred to jr_xfm and jr_recon
     - one block per lane per cycle
     - one stream, split by TB size inside jr_xfm and jr_recon
   * - Levels, jr_xfm to jr_rdo and jr_recon
     - each lane's groups in its own order, to its own rate estimator and inverse lane
     - merged back into issue order (below)
   * - Residual, inside jr_recon
     - each inverse lane beside its own queue of predictions
     - merged into issue order, one prediction queue
   * - TU results (SSE, block done, TU done), jr_recon to jr_rdo
     - one result port per lane, each in its lane's order
     - one port in issue order
   * - Neighbour reads, jr_pred to jr_recon
     - one read port per lane, both served in the same cycle
     - one port

The final neighbour buffers serve both lanes in the same cycle without arbitration. The top-line words above the CTU and its right neighbour and the left CTU column are already copied into flops at the CTU start, so each lane gets its own read multiplexer on them. The edge stores behind them (jr_pred_edge_store, one-read one-write RAMs) are kept twice, one copy per reading lane, and every write goes to both copies. In the reconstruction pass both lanes write final edges, so each lane writes its own bank, and a flop per 4x4 position and component records which bank holds the newer edge. A read takes both banks and picks per position. The same-depth edge stores of the decision pass are written only by the lane of their level (the 4x4 and 8x8 levels by the small lane, the 16x16 and 32x32 levels by the large lane), so each has one writer and two read copies. The per-lane edge capture of the candidates holds at least eight PUs in flight, and it goes behind the RAM wrappers.

The results come back per lane. jr_rdo has a rate estimator per lane, fed by that lane's levels, and the decision pass retires each lane's PUs as their results come. The reconstruction pass's allowance count is one unit that takes the TUs in coding order from both lanes, because the allowance, the context states, the QP predictor and the ring record all follow coding order. A TU that leaves its lane before an earlier TU of the other lane holds its reconstruction in jr_recon until its verdict.

Until jr_rdo and jr_recon take results per lane, the lanes sit behind a merge (``jr_lane_merge``) in jr_xfm and in the inverse path of jr_recon (``jr_itx_lanes``). The merge keeps the lane of every TB in an order queue and passes a TB straight through when it leaves its lane as the oldest. Any other TB waits in its lane's hold queue and leaves as one run of blocks once it is the oldest. The hold queues are RAMs of 256 blocks in the small lane and 128 in the large one. For example, a 32x32 TB followed by 160 4x4 TBs leaves about 140 of them done and waiting when the 32x32 TB comes out. The small lane's direct 4x4 path of the inverse transform is taken only when no large-lane TB is in flight and nothing is held, so that the block done that jr_recon reports early still comes exactly ``ITX_DIRECT_LAT`` cycles ahead of the residual. The merge costs the area of four hold queues and keeps the issue-order wait that the lanes are there to remove. It goes when the consumers take each lane's results in its own order.

TU latency per lane
~~~~~~~~~~~~~~~~~~~

Each lane's passes are built for its own sizes, and the small lane uses that to drop a stage. Its dot products have at most eight taps (the 8-point inverse, and the butterfly halves of the forward transform), so ``jr_xfm_mat`` there adds them straight into the pass's final sum (``PART_REG`` off) instead of registering an 8-tap partial sum first. That takes one cycle out of each of the four passes an 8x8 TU goes through. The large lane keeps the register, because its 32-tap sums are split into four parts that the final sum adds up. The direct 4x4 paths are unchanged. The small lane's final-sum stage now holds an eight-input add ahead of the rounding, shift and clip. Synthesized alone, the small forward lane (``make synth SYNTH_TOP=jr_xfm_lane SYNTH_PARAMS="LANE=0 BIT_DEPTH=10"``) meets the clock by 42 ps and the small inverse lane (``make synth SYNTH_TOP=jr_itx SYNTH_PARAMS="LANE=0"``) by 43 ps. No pass is among the four latest paths of either, which are in sign hiding and in the direct 4x4 paths. The whole design has not been synthesized with this change.

``make test-unit-xfm`` gives the latency from a TU's first block into jr_xfm to its last residual block out of jr_itx, for TUs sent to an empty lane. Every level and residual still equals the reference model's, and the testbench checks the latency of each stage against ``XFM_LAT_*`` and ``ITX_LAT_*``.

.. list-table:: TU latency (``make test-unit-xfm``)
   :header-rows: 1

   * - TU
     - Lane
     - Before (cycles)
     - Now (cycles)
   * - 4x4
     - small
     - 11
     - 12
   * - 8x8
     - small
     - 34
     - 31
   * - 16x16
     - large
     - 82
     - 83
   * - 32x32
     - large
     - 274
     - 275

Each TU now takes one cycle more than the 11, 30, 82 and 274 cycles before jr_xfm registered its inputs at the port.

These are transform latencies, not the link of the schedule. The decision links (a PU's last block to its decided edges) are to be 21, 30, 60 and 172 cycles for 4x4 to 32x32, and they also hold prediction, the rate estimate and the edge write. The large lane is bound by its waits rather than its stages. A 32x32 TU spends 252 of its 274 cycles waiting for whole block columns in both column passes and for its last group in sign hiding, so a shorter pipeline there would give a few percent at most.

Area of jr_recon
~~~~~~~~~~~~~~~~

jr_recon is the largest unit. ``make synth SYNTH_TOP=jr_recon SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096"`` synthesizes it alone with every module below it kept, and gives 533,025 cells, 50,183 registers, 191 macros and 100,983 um2, with 53 ps of slack (``build/synth-jr_recon/summary.txt``). Before the storage changes below, the same target gave 576,001 cells, 57,809 registers, 381 macros and 115,929 um2, with 63 ps of slack. The table breaks the unit down by sub-block, each with the modules below it. Macro areas are those of the library (for example 82.4 um2 for a fakeregfile_32x46 and 275.2 um2 for a fakeregfile_128x64).

.. list-table::
   :header-rows: 1

   * - Sub-block
     - What it holds
     - Registers
     - Macros
     - Area (um2)
     - Macros and area before
   * - Inverse transform, matrix stages of both passes (``jr_xfm_mat``, 2 copies)
     - 512 products and their partial sums each, pipeline registers
     - 32,164
     - 0
     - 47,921
     - 0, 48,096
   * - Inverse transform, rest of the row pass
     - rounding, clipping and output registers
     - 4,478
     - 0
     - 5,132
     - 0, 5,020
   * - Inverse transform, column-pass ring (``jr_xfm_tstore``)
     - 8 banks of 16 words of 293 bits
     - 334
     - 56 fakeregfile_32x46
     - 6,089 (4,615 in macros)
     - 56, 6,092
   * - Inverse transform, rest of the column pass, the 4x4 direct path and control
     - operand selection, the 4x4 fast path (2,685 um2), the residual output
     - 1,734
     - 0
     - 7,307
     - 0, 7,151
   * - Neighbour store, final edges (``u_edges`` of ``jr_recon_nb``)
     - 16 row banks and 16 column banks of 22 words of 40 bits, write forwarding
     - 110
     - 32 fakeregfile_32x46
     - 3,711
     - 32, 3,744
   * - Neighbour store, same-depth levels (``u_levels`` of ``jr_recon_nb``, 2 copies)
     - levels 0 and 1, and levels 2 and 3, each 32 banks of 32 words of 40 bits
     - 16
     - 64 fakeregfile_32x46
     - 6,614 (5,274 in macros)
     - 128 in four stores, 13,242
   * - Neighbour store, top line (``u_line`` of ``jr_recon_nb``)
     - 64 words of 1,280 bits
     - 0
     - 5 fakeram7_64x256
     - 7,587
     - 5, 7,587
   * - Neighbour store, rest (``jr_recon_nb``)
     - the packed pending edges, left column and current and next top line (6,400 bits), read selection
     - 7,710
     - 0
     - 4,820
     - 0, 5,012
   * - Recon CTU buffer (``u_buffer``)
     - 768 words of 160 bits, two slots
     - 3
     - 18 fakeregfile_128x64
     - 5,024 (4,953 in macros)
     - 96, 8,176
   * - Block queue (``jr_recon_blkq``)
     - 256 blocks of prediction, source and command, and two head entries in flops
     - 752
     - 12 fakeregfile_128x64
     - 3,713 (3,302 in macros)
     - 64, 5,841
   * - Same-depth edge capture (``jr_recon_sd``)
     - bottom rows and right columns of the candidates of eight PUs in two RAMs of 320 words of 40 bits (256 when measured), best queue
     - 163
     - 4 fakeregfile_128x64
     - 1,213 (1,101 in macros)
     - 0, 4,121
   * - jr_recon itself
     - QpY and TU-edge maps of two slots (1,792 bits), the add, clip and SSE stages
     - 2,701
     - 0
     - 1,841
     - 0, 1,834

Three changes took the unit from 381 to 191 macros and saved 14,946 um2 (13% of the unit).

The capture RAMs hold five candidates per context, the rough candidates and the added MPM at RDO_CAND 4, addressed by context times five plus slot. The unit has not been synthesized with the fifth slot.

The table above was taken with an earlier rule of the one-read one-write RAM wrapper, which could pick the fakeregfile_128x64 shape. The wrapper now tiles onto fakeregfile_64x64 and fakeregfile_32x46 only, because the lowest pin of the 128x64 shape lies on its bottom edge, and takes the shape with the fewest macros among those within a tenth of the least area. The rule below was the one before it. The one-read one-write RAM wrapper (``jr_ram_1r1w``) picked the macro shape that gives the least library area, and the fewest macros where two shapes tie. It used to pick the shape that wastes the fewest bits, which in ASAP7 is often the smallest one, and that costs far more area per bit (0.056 um2 a bit for fakeregfile_32x46, 0.034 for fakeregfile_128x64). The recon CTU buffer moved from 96 to 18 macros and the block queue from 64 to 12. The rule applies to every unit. By the same arithmetic the loop filter's work RAM (256 words of 160 bits) goes from 32 to 6 macros and the rough candidate lists of jr_rmd from 22 to 6, but the whole design has not been synthesized since. The edge-store banks and the column-pass ring keep fakeregfile_32x46, which is still the least area at their depth.

The four same-depth level stores are now two stores with the level in the word address. The 4x4 and 8x8 levels share one and the 16x16 and 32x32 levels the other, so each bank is 32 words (16 luma words a level) and fits one fakeregfile_32x46. We pair the levels by lane rather than putting all four in one store, because in the two-lane datapath each lane copies the edges of its own two levels, and the two copies can fall in the same cycle where one store has a single write port. The copy still writes one level at a time, and a read of a word in the cycle of its write returns the old contents as before.

The edge capture of ``jr_recon_sd`` moved from 7,680 bits of flops into two RAMs, one for the candidates' bottom rows and one for their right columns. A word holds one 4-sample chunk, addressed by context, slot and chunk, and each RAM has room for eight contexts of four candidates, which is what the two-lane datapath keeps in flight. Today only the three contexts of ``SD_CONTEXTS`` are written, and a best that names context 3 still copies zeros. The copy reads a block's two chunks one cycle ahead, the first step in the cycle the best leaves its queue and each later step in the cycle before its write. A capture write that lands in the cycle of such a read is missed by the RAM, so it is forwarded into the copy. The copy therefore writes the level stores in exactly the cycles it did with flops. ``make test-unit-recon_sd`` runs the RAM version beside the flop version on 200,000 cycles of random captures and bests and compares every output in every cycle.

Some storage was left as it is. The top line is the only user of the single-port wrapper in jr_recon, and its five fakeram7_64x256 cost 0.093 um2 a bit, where every other single-port shape costs 0.042. Picking by area would put it on 61 fakeram7_64x21 and save about 4,100 um2, but at 56 more macros, so ``jr_ram_sp`` still picks the shape that wastes the fewest bits until the layout shows which costs more. The column-pass ring uses half the depth of its 56 macros, but no shape of 16 words exists, and as flops it would be larger. The block queue's two head entries and the neighbour store's packed lines stay in flops because they are read whole or in any position each cycle. The matrix stages are datapath, not storage, and take 47% of the unit.

Coder bypass strings
--------------------

The coder hands the arithmetic coder one step a cycle, a regular bin with up to four bypass bins or up to four bypass bins alone (algorithm document, Coder cycle costs). Bypass bins that follow each other go out as one string, four bins a step, whichever elements they belong to. Escape-heavy residual and long SAO offsets therefore run at the full bypass rate, and an element boundary costs no cycle of its own.

In the residual binarizer a CG's signs and its ``coeff_abs_level_remaining`` codes form one string. Which levels escape, and from which base, follows from the CG's own levels, so ``jr_cabac_cg_bypass`` works it out as the CG word is taken from the ring and does not wait for the greater-1 bins. From the next cycle it writes the sign bins and then one escape code a cycle into a ring of 128 bins, and the binarizer takes the string four bins at a time, the first four with the CG's last greater-1 or greater-2 bin. A CG codes at least one regular bin more than it has escape codes, so the whole string is in the ring by its first chunk unless the ring fills. A code is written into a 40-bin window, and the writer waits while that window could reach bins not yet taken. When it waits the ring holds more than 85 bins, and each of the at most 16 codes after it lowers the fill by three bins at most, so the ring always holds a full chunk while codes are outstanding (``a_no_starve``). Only a last CG with a single level of 1 at scan position 0 hands out its string in the cycle after it is taken, and that string is one sign, which comes straight from the sign logic.

The SAO binarizer lays out the luma string and the chroma string (Cb, then Cr) when it takes the parameters, with the start of each offset, the end of its ones and the tail of signs and band position or edge class. Each cycle it picks the four bins at its position from that layout.

Stage 2's count (``jr_rdo_count``) now sums each CG's remainder bins rather than their cycles and adds the CG's sign bins less one, so the CG's string cycles are that sum shifted right by two. The model counts the same way. ``test-unit-cabac_top`` checks every CTU's coder cycles against the model and passes, with 859,934 bins in 545,425 cycles over its 32 frames (546,335 cycles before). Its stimulus has few escape codes, so the gain there is small.

At the top level the strings save 8% of the coder cycles on noise at QP 0 and at QP 22 and 4% on ``basic`` (next section). Synthesized alone (``make synth SYNTH_TOP=jr_cabac SYNTH_PARAMS="BIT_DEPTH=10 MAX_PIC_WIDTH=4096"``), the coder with the strings meets 400 MHz with 34 ps to spare (31,935 cells, 15,233 um2), and 40 ps with the CTU-start change of the next section (31,900 cells, 15,226 um2). In both runs the latest path is the escape binarizer of ``jr_cabac_cg_bypass``, from ``todo_r`` to the bin ring ``ring_r``, and no path of the walker's read ahead is among the worst. The string sum of ``jr_rdo_count`` has not been synthesized since.

Coder cycles per CTU
--------------------

Every top-level test reports where each CTU's coder cycles go (verification document, Reports). In every test run here the coder handed the arithmetic coder a step in every counted cycle but the CTU start: the walker column holds only the CTU start and the residual column is 0, so no bubble is left between syntax elements. What remains comes from the cost table itself. A regular bin takes a step of its own unless a bypass string follows it, and a string that does not fit behind its regular bin goes on in steps of bypass bins alone, the last of them short.

Between two CTUs the coder now spends one cycle instead of three. The walker reads the next CTU's record word as soon as stage 2 has committed it and the ring port is free, and takes it with the closing step of the CTU before, reading the first CU word in the same cycle. The one cycle left takes the SAO parameters. When the word was not read ahead, because no committed CTU was in the ring, its read and take close the wait for the ring, so the count is the same either way. A slice start now takes one step, because the segment start of a slice loads the frame's context set in the arithmetic coder. We also keep the coder's clock running from frame start until that set is computed (34 cycles). Before, the gate closed in the cycle after frame start and the set was only computed from the first ring write, so a slice start that came soon after could wait for it.

The cost table of the algorithm document, the ``CODER_*`` constants of jr_rdo, the model's count and the unit testbench's own count of jr_rdo changed together (CTU start 1 cycle, slice start 1). The default coder budget, in jr_rc and in the model, grows by the 2 cycles. ``test-unit-cabac_top`` still finds every CTU's coder cycles equal to the model's, and its 32 frames now take 544,600 cycles (545,425 before), with the longest CTU at 11,659 coder cycles (11,662).

The figures are of the one CTU of each picture, and of the worst CTU of ``test-top-sao-frame-416x240``. The first column is the coder before the bypass strings, the second with them, and the third with the CTU start above.

.. list-table::
   :header-rows: 1

   * - Make target
     - Figure
     - Before the strings
     - With the strings
     - Now
   * - ``test-top-frame-qp0``
     - coder cycles
     - 27,377
     - 25,092
     - 25,089
   * - ``test-top-frame-qp22``
     - coder cycles
     - 17,615
     - 16,120
     - 16,117
   * - ``test-top-frame-basic``
     - coder cycles
     - 7,932
     - 7,627
     - 7,624
   * - ``test-top-stage3-qp0``
     - stage-3 cycles
     - not measured
     - 26,281
     - 26,281
   * - ``test-top-stage3-decision-64``
     - stage-3 cycles
     - not measured
     - 7,251
     - 7,251
   * - ``test-top-sao-frame-416x240``
     - worst stage-3 cycles
     - 7,553
     - 7,361
     - 7,361

The stage-3 figures do not move, because the read and take of the CTU word already fell into the wait for the SAO parameters. Stage 3 of a CTU is the loop filter's SAO decision (1,176 to 1,184 cycles in these tests) followed by the coder's cycles, since the loop filter takes a CTU only once the coder has coded the one before. A CTU therefore meets 6,400 stage-3 cycles only with at most about 5,200 coder cycles.

The split of the steps, from the same runs:

.. list-table::
   :header-rows: 1

   * - Make target
     - Regular bins
     - Bypass bins
     - Steps
     - Bypass-only steps (short)
     - Bins a step
   * - ``test-top-frame-qp0``
     - 10,150
     - 60,745
     - 25,088
     - 14,934 (290)
     - 2.82
   * - ``test-top-frame-qp22``
     - 10,144
     - 24,848
     - 16,116
     - 5,968 (300)
     - 2.17
   * - ``test-top-frame-basic``
     - 6,951
     - 3,407
     - 7,623
     - 668 (147)
     - 1.35
   * - ``test-top-sao-frame-416x240``, CTU 18
     - 5,737
     - 2,407
     - 6,178
     - 440 (108)
     - 1.31

Before the bypass strings the same noise CTUs took 27,374 steps at QP 0 (2.59 bins a step) and about 17,612 at QP 22 (1.99 bins a step, from its 17,615 coder cycles less the three of the CTU start), with the same bins.

On ``basic`` and on the camera-like 416x240 picture the coder is bound by its regular bins, which fill over 90% of the steps. Noise is bound by the bypass strings. At QP 0 three steps in five carry bypass bins alone, because a CG's signs and escape codes can only ride behind the CG's own last greater-1 or greater-2 bin, while the regular bins of the next CG carry none. One regular bin and four bypass bins a step would code that CTU in about 14,200 steps instead of 25,088. Getting there needs a step that codes bypass bins ahead of its regular bin, so that the tail of a string rides with the next CG's flags. That changes the arithmetic coder's low update, both binarizers, the cost table, ``jr_rdo_count`` and the model, and it has not been started.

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

With the gates inside the rough decision and the fetch, ``make clock-enable`` measures 32.1% over 231,596 cycles, within the target of 40%. It was run on the design with the transform lanes, the first MPM and the rough decision's early start, with the register counts of the first whole-design run in the synthesis table above. The inner column gives the share of the unit's registers that sit behind gates of their own, and the script also prints each inner gate's share of cycles. The run before, on the design before the transform lanes, measured 33.2% over 233,732 cycles. jr_xfm and jr_recon now hold 17,098 more registers, and their part of the enabled register-cycles grew from 23.2% to 28.1%, while jr_lf's part fell from 21.7% to 16.4% with its 11,609 fewer registers.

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
     - 90.8%
     - 83.5%
     - 0.7%
   * - jr_rmd
     - 48,141
     - 86.7%
     - 82.9%
     - 17.3%
   * - jr_rc
     - 4,355
     - 6.0%
     - none
     - 0.3%
   * - jr_pred
     - 8,708
     - 9.3%
     - none
     - 1.0%
   * - jr_xfm
     - 37,217
     - 16.8%
     - none
     - 7.7%
   * - jr_recon
     - 62,782
     - 26.4%
     - none
     - 20.4%
   * - jr_rdo
     - 42,997
     - 55.0%
     - none
     - 29.1%
   * - jr_lf
     - 33,141
     - 40.1%
     - none
     - 16.4%
   * - jr_cabac
     - 6,172
     - 39.3%
     - none
     - 3.0%
   * - jr_nal
     - 3,521
     - 11.4%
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
