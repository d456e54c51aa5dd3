Formal proofs
=============

Three units carry a formal proof at a small size: the neighbour scoreboard ``jr_sb``, the flop FIFO ``jr_fifo`` that carries CTUs and descriptors between the slot rings, and the arithmetic coder ``jr_cabac_bac``. Each proof wraps its unit in a property module ``formal/jr_<unit>_props.sv``. The wrapper resets the unit in the first cycle, limits its inputs to legal behaviour with ``assume``, and states the properties as clocked ``assert property`` checks of one expression each.

The proofs are read by the Yosys SystemVerilog frontend (``read_slang``) with ``SYNTHESIS`` defined. That leaves out the units' own concurrent assertions, because the frontend does not take implications, and those assertions keep running in simulation. The wrappers restate them in a single-expression form and reach the registers they need by hierarchical name (``u_sb.done_r``, for example).

Running the proofs
------------------

``make formal`` runs every ``.sby`` file in ``formal/`` with ``sby -f`` inside ``build/formal/``, prints one line per proof, and closes with ``N passed, M failed``. A proof passes only when SymbiYosys reports PASS for every task in its file. A failure, an error, a timeout (120 s per proof) or an induction that does not close all fail the target. The log of each proof is ``build/formal/<proof>.log`` and its work directories sit next to it.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Size
     - Mode and engine
     - Depth
     - Result
   * - ``jr_sb``
     - ``jr_sb``
     - ``DIM`` 4 (a CTU of 4x4 blocks)
     - prove, ``smtbmc yices``
     - k-induction at 4
     - pass, unbounded
   * - ``jr_fifo``
     - ``jr_fifo``
     - ``DEPTH`` 3 and 4, ``WIDTH`` 4
     - prove, ``abc pdr``
     - none (PDR)
     - pass, unbounded
   * - ``jr_cabac_bac``
     - ``jr_cabac_bac`` with ``jr_fifo`` and ``jr_cabac_pack``
     - ``FIFO_DEPTH`` 8 and 16, all 130 contexts
     - prove, ``smtbmc yices``
     - k-induction at 8
     - pass, unbounded

As run by ``make formal``, all three pass, in 4 s (``jr_cabac_bac``), 12 s (``jr_fifo``) and 12 s (``jr_sb``), about 30 s in all.

Neighbour scoreboard
--------------------

The wrapper keeps its own reference board, one issued bit and one done bit for each block, built only from the unit's inputs. It also has its own statement of which blocks a TU at (x, y) of n blocks reads: the left column from the above-left corner down to y + n - 1, the top row to x + n - 1, the below-left and above-right extensions when the first block of the extension comes earlier in z-scan, and nothing at or beyond the picture limits. The z-scan test is written as a quadrant comparison from the coarsest level down, rather than the bit interleave the unit uses.

For example, a 2x2 TU at (2, 0) with ``i_limit_x`` at 4 reads (1, 0) and (1, 1). It has no top row inside the CTU, and it does not read the below-left blocks (1, 2) and (1, 3), because (1, 2) comes after (2, 0) in z-scan.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_ready_safe``
     - ``o_ready`` is high only if every block the queried TU reads is done.
   * - ``a_read_ready``
     - An issued TU reads only done blocks (the unit's ``a_read_ready``).
   * - ``a_busy``
     - ``o_busy`` is high exactly while an issued block is not yet done.
   * - ``a_board_done``, ``a_board_issued``
     - The unit's done and issued maps equal the reference board.
   * - ``a_done_issued``, ``a_pending_count``
     - The unit's own invariants: every done block was issued, and the pending count equals the blocks issued and not done.

The caller's side of the contract is assumed. These are the rules the unit's ``a_issue_once``, ``a_done_once``, ``a_clear_idle`` and ``a_issue_inside`` check in simulation:

* Every TU is square, aligned to its size and inside the CTU.
* A TU is issued only in a cycle where the query names the same TU and ``o_ready`` is high, and no block of it was issued since the last clear.
* A block is reported done only once, and only after its TU was issued.
* A clear comes only while ``o_busy`` is low, with no issue or done in the same cycle.
* The picture limits are between 1 and ``DIM`` and change only with a clear.

Because a clear is taken only while the board is idle and ``a_busy`` ties ``o_busy`` to the blocks in flight, no block can be read after the next CTU has overwritten its position. At ``DIM`` 8 the base case passes, but the induction step did not finish within five minutes, so the target runs ``DIM`` 4.

FIFO order and occupancy
------------------------

The wrapper keeps a reference count and numbers the accepted pushes and the pops modulo 8. One entry number and one data value are chosen freely at reset and held. Every push with that number must carry that value, and the pop with that number must return it. Because the entry and the value are arbitrary, this shows that every entry leaves in order with its own data. With the reference count it also shows that no entry is lost or duplicated. Pushes while full and pops while empty are allowed, so the wrapper also checks that the FIFO refuses them.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_count``
     - ``o_count`` equals the reference count.
   * - ``a_full``, ``a_empty``
     - ``o_full`` and ``o_empty`` follow the reference count, so a push while full is never accepted.
   * - ``a_index_gap``
     - The push and pop numbers differ by the reference count.
   * - ``a_order``
     - The pop of the tracked entry returns the tracked value.

Depth 3 covers the pointer wrap at a depth that is not a power of two, and depth 4 the usual case.

Coder range and outstanding bits
--------------------------------

The coder is proved with its packet FIFO and byte packer in place. ``i_valid``, ``i_tok_ready``, the context set loaded at an independent ``OP_SEG_START`` and every field of ``i_op`` are free apart from these rules:

* ``op`` is one of the five op codes.
* ``byp_count`` is at most 4.
* ``ctx`` is below 130.
* A segment codes at most 419,430,400 bits (102,400 bits per 64x64 CTU times 4,096 CTUs). The wrapper counts the bits that stage E takes since the last flush and assumes the count stays within this limit.

Context states are not restricted, so the proof covers state 63 as well.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Meaning
   * - ``a_range_bounds``
     - ``range_r`` is within 256 to 510 in every cycle. It changes only on a renormalisation or a flush.
   * - ``a_outstanding_seg``
     - The outstanding count never exceeds the bits coded since the last flush.
   * - ``a_outstanding_bound``
     - The outstanding count stays below 2^29 - 1 - 10, the bound the unit checks.
   * - ``a_fifo_room``
     - The packet FIFO count plus the ops in stages A to E never exceeds ``FIFO_DEPTH``.
   * - ``a_fifo_no_overflow``
     - Stage E never pushes into a full packet FIFO.

The outstanding count can grow without limit for a long enough run of bins, so its bound holds only because a legal segment is bounded. ``a_outstanding_seg`` is the inductive form, and the bound follows from it and the segment limit.

The script maps the LPS table to logic after ``prep``. The frontend builds the table as a ROM, and the induction step treats memory contents as free state, so the induction would start from a corrupted table and fail.

Checks against vacuity
----------------------

Before the proofs were accepted, short bounded runs confirmed that the assumptions leave the interesting states reachable. In the scoreboard a 2x2 TU at (2, 0) is issued after block (1, 1) is done. In the coder the range reaches 256 (step 6), the outstanding count reaches 5 (step 9), and stage E pushes into a FIFO holding 7 entries (step 15). Both FIFO proofs fail as soon as the order check is changed to expect a different value. These runs are not part of ``make formal``.
