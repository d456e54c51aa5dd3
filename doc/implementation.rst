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

Before placement, ``syn/jr_venc_synth.sdc`` adds one exception. The reset input is a false path, because ``i_rst_n`` reaches all 276,000 flops through one net that gets its buffer tree only at placement, and timing it unbuffered says nothing about the layout. So only data pins are timed before placement. After placement the reset is timed like any other input.

Results
-------

``make synth`` builds the netlist in ``build/synth/jr_venc.v`` and prints the table below (``build/synth/summary.txt``). It fails if synthesis fails, a report is missing or a line it needs cannot be parsed. Slack is the synthesis estimate of the layout (wires, clock tree and the buffers that placement will add), not a timing of the bare netlist, whose high-fanout nets are still unbuffered.

The design has 2,266,574 cells, 276,111 of them registers, in 388,756 um2, and misses the 2,500 ps clock by 216 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Macros
     - Area (um2)
     - Worst slack (ps)
   * - jr_regs
     - 10,332
     - 2,844
     - 0
     - 1,529
     - -7.5
   * - jr_fetch
     - 20,055
     - 3,460
     - 156
     - 13,396
     - 115.0
   * - jr_rmd
     - 484,867
     - 48,117
     - 46
     - 72,438
     - 0.4
   * - jr_rc
     - 702
     - 112
     - 0
     - 83
     - 21.1
   * - jr_rdo
     - 182,295
     - 34,299
     - 8
     - 26,842
     - -216.0
   * - jr_pred
     - 105,694
     - 8,727
     - 32
     - 16,928
     - 8.0
   * - jr_xfm
     - 584,968
     - 72,280
     - 44
     - 84,358
     - -13.7
   * - jr_recon (with jr_itx)
     - 782,079
     - 86,094
     - 197
     - 129,790
     - -30.5
   * - jr_lf
     - 51,031
     - 10,795
     - 104
     - 26,258
     - -1.0
   * - jr_cabac
     - 28,457
     - 5,416
     - 40
     - 14,841
     - -10.9
   * - jr_nal
     - 15,610
     - 3,908
     - 0
     - 2,232
     - 5.1
   * - jr_axi_wr_arb
     - 408
     - 59
     - 0
     - 54
     - 1.3
   * - jr_venc (clock gates and wiring)
     - 76
     - 0
     - 0
     - 8
     - -9.3

Only one path misses by more than a few tens of picoseconds. It runs inside the rate estimator of the decision pass, from ``s4_rice_r`` to ``s5_bypass_r`` of ``jr_rate``, and is the stage that the known issues already name as too deep. The other negative figures sit on ports between kept units. There the estimate shares the cycle between the driving and the reading unit, and a few picoseconds go either way, for example where a unit reads ``i_cfg`` deep inside a stage instead of latching it at frame start (``jr_regs`` to ``o_cfg``) or where a wide command fans out to two units (``u_pred`` to ``u_xfm``).

The rough decision's candidate rank missed by 180 ps at the lowest synthesis effort. We moved the sum of SATD and mode cost one stage earlier (``best_list_cost_r``), so the rank stage holds only the pairwise compares, and the unit now meets the clock.

Clock enables
-------------

Every unit except ``jr_regs`` and the write arbiter runs on a gated clock (``g_cg[u]`` in ``jr_venc``), whose enable is the unit's job enable ANDed with its activity. Synthesis turns no other enable into a gate, so these ten gates are the whole of clock gating in the netlist, and the registers behind each gate are the unit's registers from ``make synth``.

``make clock-enable`` runs four top-level tests (``frame-basic``, ``frame-416x240``, ``b2b`` and ``decision-64``) with ``+clock_enable_report``, which counts the cycles out of reset and the cycles in which each gate is enabled. The figure is the share of register-cycles with the clock enabled:

.. code-block:: text

   share = sum over units (registers x enabled cycles) / (all registers x cycles)

Registers on the free clock count as enabled in every cycle. For example, a unit of 1,000 registers that is enabled in half of 100,000 cycles adds 50 million enabled register-cycles. The target is at most 40%.

Over 203,978 cycles the measured share is 70.3%, so the target is missed. Most units report idle only between frames, so their clocks run for the whole frame even while they wait for work. The transform, whose idle follows its pipeline, is the exception.

.. list-table::
   :header-rows: 1

   * - Unit
     - Registers
     - Clock enabled
   * - jr_regs (free clock)
     - 2,844
     - 100.0%
   * - jr_fetch
     - 3,460
     - 89.1%
   * - jr_rmd
     - 48,117
     - 87.2%
   * - jr_rc
     - 112
     - 81.3%
   * - jr_pred
     - 8,727
     - 87.2%
   * - jr_xfm
     - 72,280
     - 18.8%
   * - jr_recon
     - 86,094
     - 88.2%
   * - jr_rdo
     - 34,299
     - 87.2%
   * - jr_lf
     - 10,795
     - 91.9%
   * - jr_cabac
     - 5,416
     - 98.7%
   * - jr_nal
     - 3,908
     - 98.9%

Unit idle checks
----------------

Every unit must idle within 16 cycles of running out of work. ``jr_venc`` has one assertion per gated unit (``g_idle_check[u].a_unit_idle``), enabled with ``+unit_idle_checks``. A unit has work while a request or handshake is on its ports, or while a CTU, block or burst it has taken has not yet been handed on. The counts are kept at the top level from the handshakes, for example blocks into ``jr_pred`` (``cmd_valid``) against blocks out (``blk_valid``). After 16 cycles without work the unit's idle output must be high. ``make test-top-unit-idle`` runs the checks on ``frame-basic``. It fails for ``jr_rmd``, ``jr_rc``, ``jr_pred``, ``jr_recon``, ``jr_rdo``, ``jr_lf``, ``jr_cabac`` and ``jr_nal``, which hold their idle low for the whole frame or, for ``jr_pred``, while the neighbour store of ``jr_recon`` is busy.

Power
-----

``make power`` times each unit of the synthesized netlist for power with OpenSTA (``syn/power.tcl``) at the slow corner, with the unit's clock running in every cycle and its inputs toggling at 0.1 per cycle. A gated unit does not switch while its clock is stopped, so the unit's internal and switching power is scaled by the share of cycles its clock was enabled in ``make clock-enable``, and its leakage is taken whole. There is no clock tree yet, so the figure holds the clock pins of the flops but not the tree's buffers.

``make power`` prints the table below (``build/power/units/power.txt``). It took about 96 minutes on a loaded machine, most of it in the three largest units. The design draws 1,204 mW at the slow corner: 192 mW of cell switching and internal power, 927 mW of macro internal power and 85 mW of leakage. The macro figure is an upper bound, because the fakeram libraries charge internal power on every clock edge whether or not the macro is selected, so selecting a macro only on access does not show in it.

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
