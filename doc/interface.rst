Interface
=========

Jarosite-VENC has one clock, one synchronous active-low reset, an APB4 slave for its registers, one AXI4 master with a 128-bit data bus for every memory access, and one level interrupt. This page gives what is seen at those ports. The registers are in :doc:`interface_registers`, and the bitstream the block writes is fixed in :doc:`algorithm`.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Meaning
   * - ``BIT_DEPTH``
     - 8, 10
     - 10
     - Widest sample the build handles. A build of 8 refuses P010 jobs.
   * - ``MAX_PIC_WIDTH``
     - 1920, 4096
     - 4096
     - Widest picture, which sizes every line buffer.
   * - ``RDO_CAND``
     - 2, 3, 4
     - 3
     - Rough candidates kept per PU for the fine decision.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock of the whole block, APB and AXI included (400 MHz target)
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address. An access at an address that is not a multiple of 4 gets PSLVERR and has no effect.
   * - ``i_pwdata``, ``o_prdata``
     - in, out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - Ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 response (no wait states outside reset, see Reset)
   * - ``o_aw*``, ``o_w*``, ``i_b*``
     - 
     - 
     - AXI4 write channels: ID 4 bits, address 32 bits, ``awlen`` 8 bits, ``awsize`` always 4 (16 bytes), ``awburst`` always INCR, ``awcache`` 0011, ``awprot`` 000, data 128 bits with 16 strobes
   * - ``o_ar*``, ``i_r*``
     - 
     - 
     - AXI4 read channels, with the same fixed attributes
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

AXI4 master
-----------

Every access is an INCR burst of 16-byte beats with at most 16 beats, aligned to 16 bytes, and never crosses a 4 KB boundary. There are three kinds of traffic, each with its own ID:

.. list-table::
   :header-rows: 1

   * - ID
     - Traffic
     - Outstanding
     - Ordering the block relies on
   * - 0
     - Source reads (luma and chroma planes of the current job)
     - up to 8 bursts
     - Read data of ID 0 returns in request order, as AXI4 requires within one ID
   * - 1
     - Reconstruction writes
     - any number
     - None between bursts; the block waits for every response before the frame ends
   * - 2
     - Stream writes into the ring
     - any number
     - None; the write pointer only covers bytes whose response has arrived

Writes of IDs 1 and 2 are interleaved at burst granularity, and the W beats of a burst follow its address in AW order with no interleaving. Reads and writes are independent, so the interconnect may reorder traffic of different IDs freely. The block never reads what it has written in the same frame, so no read-after-write order is needed.

The first write data beat may be presented before its address is accepted. Byte strobes are partial only at the ends of a CTU's reconstruction rows and at a stream ring position that is not a multiple of 16. Each CTU writes back the window that its loop-filter pass finalizes, which lies a few samples left of the CTU's own columns (x0-4 to x0+59 in luma, x0-5 to x0+58 with SAO, and likewise in chroma), so the ends of its rows fall inside a beat in mid-row as well as at an unaligned right edge of the picture.

A response other than OKAY on a read sets the frame's read-error flag. The frame completes with the returned data and stays decodable. A response other than OKAY on a write sets the frame's write-error flag and the frame completes.

Frame sequencing
----------------

Software stages a job in the JOB registers and pushes it into the four-deep queue. When the block is idle and a job is queued, the head job is copied into the block's shadow set and the frame starts. A frame ends only when every unit is idle and every write response has arrived. Its result entry then goes into the result FIFO and FRAME_DONE is raised. The next queued job can start, leaving the queue, in the following cycle, and the units see its frame-start pulse one cycle after that. Frames never overlap, so the reconstruction writes of one job can never use the next job's addresses.

A frame is coded as one IDR picture with VPS, SPS and PPS in front of it, and its bytes follow the previous frame's last byte in the stream ring, with no padding.

Stream ring
-----------

The ring is RING_SIZE bytes at RING_BASE. The block writes at RING_WPTR and software reads at RING_RPTR, both byte offsets from RING_BASE that wrap at RING_SIZE. The ring is empty when the two are equal. The block keeps at least 16 bytes free, so a full ring never looks empty, and stalls the coder while there is no room. While the free space is short it writes shorter bursts. When RING_SIZE is not a multiple of 16, the beat that holds the ring's last byte has its strobes off past it, and the next byte goes to offset 0. RING_WPTR moves only when a write response has arrived and never moves backward between ring setups. A write to RING_BASE or RING_SIZE sets RING_WPTR to 0 from the second cycle after its access phase, and software sets RING_RPTR to match. The next frame's first byte then goes to offset 0. Software may write RING_RPTR at any time. A value written in the same cycle as a hardware update of RING_WPTR is seen by the block in the next cycle, which only delays the point at which it sees the new space.

Abort
-----

Writing CTRL.ABORT stops the running job and discards the queued ones. The block stops issuing bursts, lets every outstanding transaction complete and accepts its response (a write burst already started is sent to its end), drops the CTUs in its pipeline, and raises ABORT_DONE. The result entry of the aborted frame has ABORTED set, and RESULT_OFFSET gives the ring offset of that frame's first byte. Software must drop every byte from that offset up to RING_WPTR, because that part of the ring holds an incomplete picture (for example two complete slices of a four-slice frame). The next job writes its bytes after RING_WPTR. The block is then idle and accepts new jobs.

Reset
-----

``i_rst_n`` resets the whole block at once, since there is one clock domain. The block registers ``i_rst_n`` once before it reaches the logic. Take cycle R as the first cycle in which ``i_rst_n`` is high again after a reset. The logic is then in reset from the cycle after ``i_rst_n`` falls up to cycle R, both included. Every unit clock runs while ``i_rst_n`` is low and in cycle R, so the synchronous reset reaches every flop. A reset of one cycle is enough. From cycle R + 1 every control register holds its reset value and no AXI request is outstanding.

The ports never take a transfer into logic that is in reset. An access while ``i_rst_n`` is low completes with PSLVERR and has no effect. The APB slave answers as follows:

.. list-table::
   :header-rows: 1

   * - Access phase
     - Response
   * - In a cycle with ``i_rst_n`` low
     - PREADY high, PSLVERR high, read data 0.
   * - In cycle R
     - One wait state (PREADY low in R). The access completes in cycle R + 1 like any later access, also when its setup phase was in reset.
   * - From cycle R + 1 on
     - No wait states, as described in :doc:`interface_registers`.

So an access whose setup phase is in cycle R completes in R + 1 without a wait state, and it sees every register at its reset value. ``o_irq``, ``o_arvalid``, ``o_awvalid``, ``o_wvalid``, ``o_rready`` and ``o_bready`` are low in every cycle with ``i_rst_n`` low and in cycle R.

The AXI4 master must be reset together with the interconnect and the slaves it talks to, as AXI4 requires of the two ends of an interface. A reset of the block alone while transactions are outstanding is not supported: read data of a request made before the reset would be taken as data of the next job, and a half-sent write burst would be left open. Software that must reset the block alone first writes CTRL.ABORT and waits for ABORT_DONE, after which nothing is outstanding.

Observation points
------------------

The testbench measures stage cycles and reads the syntax records through these signals of the top level. They are part of the verification interface and keep their names.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``fetch_desc_valid``, ``fetch_desc_ready``, ``fetch_desc``
     - CTU handoff from fetch to the rough decision
   * - ``rmd_desc_valid``, ``rmd_desc_ready``, ``rmd_desc``
     - CTU handoff from the rough decision to rate control
   * - ``rc_desc_valid``, ``rc_desc_ready``, ``rc_desc``, ``rc_qp_set``
     - CTU handoff into stage 2
   * - ``s2_desc_valid``, ``s2_desc_ready``, ``s2_desc``
     - CTU handoff from stage 2 to the loop filter
   * - ``lf_ctu_done``, ``lf_ctu_desc``
     - The loop filter has finished the CTU of ``lf_ctu_desc`` (one cycle per CTU)
   * - ``ring_wr_en``, ``ring_wr_addr``, ``ring_wr_data``, ``ring_commit``, ``ring_commit_ptr``
     - Syntax records written into the coefficient ring, published per CTU at commit (format in ``jr_pkg``)
   * - ``fb_valid``, ``fb``
     - Coder feedback per CTU, with its bit, bin and cycle counts
   * - ``coder_obs``
     - Where the coder's cycles of the CTU in ``fb`` went (``jr_coder_obs_t`` in ``jr_cabac_pkg``), valid with ``fb_valid``
   * - ``coder_stream_wait``
     - The coder offers a step that it cannot hand on for lack of stream space
   * - ``sao_valid``, ``sao_ready``, ``sao``
     - SAO parameters per CTU

The loop filter hands over one ``sao`` set per CTU, in the order of the ``s2_desc`` handshakes and also when both slice SAO flags are clear. The fields of ``jr_sao_t`` carry the parameters as follows:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``merge_left``, ``merge_up``
     - The merge flags. When one is set, the other fields hold the neighbour's parameters.
   * - ``type_luma``, ``type_chroma``
     - 0 off, 1 band offset, 2 edge offset. Cb and Cr share ``type_chroma``.
   * - ``eo_luma``, ``eo_chroma``
     - Edge class of luma, and the class shared by Cb and Cr
   * - ``band_pos[c]``
     - Band position of component c (0 luma, 1 Cb, 2 Cr)
   * - ``offset[c][i]``
     - SaoOffsetVal[c][i+1] as a signed 6-bit value, so edge categories 3 and 4 carry negative values

A component whose slice flag is clear, or whose type is off, has all its fields zero.
