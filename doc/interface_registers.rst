Registers
=========

The block has one APB4 slave with 32-bit registers on a 12-bit address. Software fills a staging set of job registers and writes ``JOB_PUSH`` to copy them into a four-deep job queue. When no frame runs, the job at the head of the queue is copied into the shadow set that the units see, and the frame starts. While it runs, software can prepare and push more jobs. At the end of every frame a result entry goes into a four-deep result FIFO, which software reads and pops. The offsets and field masks are defined in ``sw/include/jr_venc_regs.h``, which the testbench also includes.

APB behaviour
-------------

Outside reset every access completes without wait states (PREADY is high in every access phase). Accesses around reset are described in the interface specification, Reset. Read data is driven in the access phase from the register as it stands in that cycle, so a value that changes between setup and access is returned with its new value. A write takes effect at the end of its access phase.

PSLVERR is raised in the access phase, and the write is then ignored, in these cases:

* the address is not in the map below or is not a multiple of 4;
* a write to ``JOB_PUSH`` when the queue already holds four jobs or the staged job is invalid;
* a write to ``RING_BASE`` or ``RING_SIZE`` while a frame runs or a job is queued.

Writes to read-only registers are ignored without an error. Write-only registers read as 0, and reserved bits read as 0. PSTRB applies to every read-write register and to ``IRQ_STATUS``. ``CTRL.ABORT`` takes effect only when byte 0 is strobed. Any write to ``JOB_PUSH`` or ``RESULT_POP`` acts, whatever its data and strobes. PPROT is ignored.

Register map
------------

Access types: RO read-only, RW read-write, WO write-only (reads 0), W1C write one to clear.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - RO
     - 0x4A525643
     - Block identifier.
   * - 0x004
     - BUILD
     - RO
     - see fields
     - Build parameters.
   * - 0x008
     - CTRL
     - WO
     - 0
     - Abort.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - Frame, abort, queue and result state.
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt events.
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables, same bits as IRQ_STATUS.
   * - 0x018
     - JOB_PUSH
     - WO
     - 0
     - Push the staged job.
   * - 0x01C
     - JOB_REFUSE
     - RO
     - 0
     - Reasons of the last push, 0 if it was accepted.
   * - 0x020
     - RESULT_BYTES
     - RO
     - 0
     - Head result: bytes the frame wrote to the ring (for an aborted frame, see Abort).
   * - 0x024
     - RESULT_QP_SUM
     - RO
     - 0
     - Head result: sum of the CTU QPs.
   * - 0x028
     - RESULT_FLAGS
     - RO
     - 0
     - Head result: valid, error flags, tag, CTU count.
   * - 0x02C
     - RESULT_OFFSET
     - RO
     - 0
     - Head result: ring offset of the frame's first byte.
   * - 0x030
     - RESULT_POP
     - WO
     - 0
     - Drop the head result.
   * - 0x040
     - RING_BASE
     - RW
     - 0
     - Stream ring base address. It must be a multiple of 16.
   * - 0x044
     - RING_SIZE
     - RW
     - 0
     - Stream ring size in bytes. A job is refused while it is below 32.
   * - 0x048
     - RING_WPTR
     - RO
     - 0
     - Write offset, moved by the hardware after each write response.
   * - 0x04C
     - RING_RPTR
     - RW
     - 0
     - Read offset, moved by software.
   * - 0x050
     - RING_THRESH
     - RW
     - 0
     - Free space at which RING_SPACE is raised.
   * - 0x100 to 0x140
     - JOB_*
     - RW
     - 0, JOB_UNIT_EN 0x7FF
     - Job staging set, below.

Fields
------

.. list-table::
   :header-rows: 1

   * - Register
     - Field
     - Bits
     - Access
     - Reset
     - Meaning
   * - BUILD
     - BIT_DEPTH
     - 3:0
     - RO
     - build
     - ``BIT_DEPTH`` parameter.
   * - BUILD
     - MAX_W64
     - 15:8
     - RO
     - build
     - ``MAX_PIC_WIDTH`` / 64.
   * - BUILD
     - RDO_CAND
     - 19:16
     - RO
     - build
     - ``RDO_CAND`` parameter.
   * - CTRL
     - ABORT
     - 0
     - WO
     - 0
     - Writing 1 aborts the running frame and discards the queue.
   * - STATUS
     - BUSY
     - 0
     - RO
     - 0
     - A frame runs.
   * - STATUS
     - ABORTING
     - 1
     - RO
     - 0
     - An abort has been written and has not completed.
   * - STATUS
     - QUEUE
     - 6:4
     - RO
     - 0
     - Jobs waiting in the queue, 0 to 4 (the running job is not counted).
   * - STATUS
     - RESULTS
     - 10:8
     - RO
     - 0
     - Entries in the result FIFO, 0 to 4.
   * - IRQ_STATUS
     - FRAME_DONE
     - 0
     - W1C
     - 0
     - A frame ended.
   * - IRQ_STATUS
     - QUEUE_SPACE
     - 1
     - W1C
     - 0
     - A job left the queue, by starting or by being discarded.
   * - IRQ_STATUS
     - RING_SPACE
     - 2
     - W1C
     - 0
     - Ring free space rose to RING_THRESH or more.
   * - IRQ_STATUS
     - ERROR
     - 3
     - W1C
     - 0
     - A result entry with ERR_READ, ERR_WRITE or OVERSIZE_SEG was pushed.
   * - IRQ_STATUS
     - ABORT_DONE
     - 4
     - W1C
     - 0
     - An abort completed.
   * - JOB_REFUSE
     - FULL, ALIGN, SIZE, FORMAT, QP, UNIT_EN, RANGE, RING
     - 7:0
     - RO
     - 0
     - Reason bits, see job checks.
   * - RESULT_FLAGS
     - VALID
     - 0
     - RO
     - 0
     - The FIFO holds an entry. With VALID 0 every result register reads 0.
   * - RESULT_FLAGS
     - ERR_READ
     - 1
     - RO
     - 0
     - A source read returned an error response.
   * - RESULT_FLAGS
     - ERR_WRITE
     - 2
     - RO
     - 0
     - A recon or stream write returned an error response.
   * - RESULT_FLAGS
     - ABORTED
     - 3
     - RO
     - 0
     - The frame was aborted.
   * - RESULT_FLAGS
     - OVERSIZE_SEG
     - 4
     - RO
     - 0
     - A slice segment of the frame passed the byte limit (counted without its start code, see the algorithm document's Slices section).
   * - RESULT_FLAGS
     - TAG
     - 9:8
     - RO
     - 0
     - Frame tag, counting 0 to 3 over started frames.
   * - RESULT_FLAGS
     - CTUS
     - 28:16
     - RO
     - 0
     - CTUs in the picture.
   * - JOB_SRC_LUMA, JOB_SRC_CHROMA
     - base
     - 31:0
     - RW
     - 0
     - Source plane base addresses.
   * - JOB_SRC_STRIDE
     - stride
     - 15:0
     - RW
     - 0
     - Source line stride in bytes, both planes.
   * - JOB_PIC_SIZE
     - WIDTH, HEIGHT
     - 12:0, 28:16
     - RW
     - 0
     - Picture size in samples.
   * - JOB_FORMAT
     - P010
     - 0
     - RW
     - 0
     - 0 is NV12 (Main), 1 is P010 (Main 10).
   * - JOB_REC_LUMA, JOB_REC_CHROMA
     - base
     - 31:0
     - RW
     - 0
     - Reconstruction plane base addresses.
   * - JOB_REC_STRIDE
     - STRIDE, ENABLE
     - 15:0, 31
     - RW
     - 0
     - Reconstruction stride in bytes and write enable.
   * - JOB_QP
     - QP, QG_DEPTH, RC_ENABLE, TWO_PASS
     - 5:0, 9:8, 16, 30:24
     - RW
     - 0
     - Frame QP (also the slice QP), quantization group depth, rate control, two-pass CTU limit.
   * - JOB_TARGET_BITS, JOB_CAP_BITS
     - bits
     - 31:0
     - RW
     - 0
     - Frame bit target and hard cap.
   * - JOB_SLICE
     - CTUS, BYTES
     - 11:0, 31:16
     - RW
     - 0
     - CTUs per slice (0 is one slice per frame) and segment byte limit (0 is no limit). A limit enables dependent slice segments.
   * - JOB_LF
     - DEBLOCK_DISABLE, BETA, TC, SAO_LUMA, SAO_CHROMA
     - 0, 7:4, 11:8, 16, 17
     - RW
     - 0
     - Loop filter controls, BETA and TC as signed offsets divided by 2.
   * - JOB_CODING
     - SDH, TS, ROUGH_ONLY, CB_OFFSET, CR_OFFSET, QOFFSET
     - 0, 1, 2, 12:8, 20:16, 31:23
     - RW
     - 0x55800000 (QOFFSET 171)
     - Sign hiding, transform skip, rough-only decision, signed chroma QP offsets, quantizer rounding offset.
   * - JOB_WORK_BUDGET
     - budget
     - 15:0
     - RW
     - 0
     - Stage-2 work limit.
   * - JOB_UNIT_EN
     - enables
     - 10:0
     - RW
     - 0x7FF
     - One clock enable per unit, in the unit order of the package.
   * - JOB_CODER_BUDGET
     - budget
     - 15:0
     - RW
     - 0
     - Coder cycles that stage 2 lets a CTU's coding tree take, 0 for the default (see below).

Job checks
----------

A push is refused, with PSLVERR and the reason bits in ``JOB_REFUSE``, when any of these holds. Several bits can be set at once.

.. list-table::
   :header-rows: 1

   * - Bit
     - Reason
     - Condition
   * - 0
     - FULL
     - The queue already holds four jobs.
   * - 1
     - ALIGN
     - A source or reconstruction base or stride is not a multiple of 16 bytes.
   * - 2
     - SIZE
     - Width outside 8 to ``MAX_PIC_WIDTH``, height outside 8 to 4096, width or height odd, source stride shorter than a row (width times 1 or 2 bytes), or, with reconstruction enabled, reconstruction stride shorter than a row.
   * - 3
     - FORMAT
     - P010 in a build with ``BIT_DEPTH`` 8.
   * - 4
     - QP
     - QP above 51 or QG depth above 2.
   * - 5
     - UNIT_EN
     - Any unit enable bit is clear. Every job needs every unit.
   * - 6
     - RANGE
     - BETA or TC outside -6 to 6, or CB_OFFSET or CR_OFFSET outside -12 to 12.
   * - 7
     - RING
     - ``RING_SIZE`` below 32 bytes, or ``RING_BASE`` not a multiple of 16. A ring below 32 bytes has no room for a whole beat beside the 16 bytes the block keeps free.

Width and height must be even because the chroma planes are subsampled by two. Other fields (target, cap, slice limits, work budget, coder budget) take any value.

Coder budget
------------

Stage 2 drops a TB's residual when its coder cycles would take the CTU past ``JOB_CODER_BUDGET`` (see the algorithm document's Coder allowance). The budget covers the coding tree, the terminating bin and the slice and segment steps. The SAO syntax and the cycle of the CTU start are left out, and so is the time jr_lf may take to hand over its SAO parameters (``D_max``, 1,200 cycles). With the register at 0 the block takes 6,400 less those three parts, where the SAO part is the worst case for the job's SAO flags and bit depth:

.. list-table::
   :header-rows: 1

   * - SAO flags
     - Budget at 8 bits
     - Budget at 10 bits
   * - neither
     - 5,199
     - 5,199
   * - luma only
     - 5,187
     - 5,163
   * - chroma only
     - 5,178
     - 5,130
   * - both
     - 5,168
     - 5,096

A nonzero value is taken as it is. A budget above the default can let stage 3 pass 6,400 cycles on a CTU, and one below it drops more residual than needed.

Frames
------

A frame starts when no frame runs, the queue is not empty, the result FIFO has room and no abort is in progress. Its job leaves the queue in that cycle, and from the next cycle the shadow set holds the job and the units see a one-cycle frame-start pulse. The shadow set stays unchanged until the frame ends. Unit clock enables follow the running job and are all on between frames.

The frame ends in the first cycle, at least four cycles after the frame-start pulse, in which every unit is idle and every write response has arrived. In that cycle the result entry is pushed and FRAME_DONE is set. The next frame can start at the earliest in the following cycle. If the result FIFO is full, no frame starts until software pops an entry.

A job with ``RC_ENABLE`` set, ``TWO_PASS`` not 0 and at most ``TWO_PASS`` CTUs in its picture runs twice. The first run measures the frame for rate control: it writes no stream and no reconstruction, its end pushes no result and sets no interrupt, and its error responses are reported only if the job is aborted in that run. The second run's frame-start pulse comes in the cycle after the first run ends, and it codes the frame with the same shadow set and tag. An abort during either run ends the job with one aborted result entry. We recommend ``TWO_PASS`` = 64 for every job with rate control on.

Abort
-----

A write of ``CTRL.ABORT`` discards every queued job (QUEUE_SPACE is set if there were any) and pulses abort to the units in the next cycle. The units never see the abort pulse and a frame-start pulse in the same cycle. ``STATUS.ABORTING`` is set from then until the abort completes, which is the first cycle after the pulse in which every unit is idle. If a frame was running it ends in that cycle, and its result entry has ABORTED set. ``RESULT_OFFSET`` then gives the ring offset of the aborted frame's first byte (its VPS start code), so software drops everything from there to ``RING_WPTR``, because the bytes in between hold an incomplete picture. ``RESULT_BYTES`` of that entry counts every stream byte that had passed emulation prevention before the abort, and can be more than reached the ring, because the abort drops the beats whose burst had not started. ABORT_DONE is set in the same cycle. An abort written while no frame runs still completes and sets ABORT_DONE, without a result entry. Jobs pushed while an abort is in progress are kept and start after it.

Interrupts
----------

The interrupt output is level: it is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``. A bit that is set by an event and cleared by a write in the same cycle stays set. Ring free space is computed from the pointers as ``RING_SIZE - ((RING_WPTR - RING_RPTR) mod RING_SIZE)``, so equal pointers mean an empty ring. RING_SPACE is set when the free space goes from below ``RING_THRESH`` to at or above it, whichever of the two moved. A write to ``RING_THRESH`` alone therefore sets RING_SPACE when it lowers the threshold from above the free space to at or below it (with 600 bytes free, a write of 512 over a threshold of 1,024). A write that finds the free space already at or above the old threshold sets nothing, and neither does a raise. The comparison runs three cycles behind ``RING_WPTR``, ``RING_RPTR``, ``RING_SIZE`` and ``RING_THRESH``, all four taken from the same cycle. For example, a ``RING_RPTR`` write whose access phase is in cycle n holds from cycle n + 1, so the RING_SPACE it causes can be read in IRQ_STATUS from cycle n + 4.

A driver that waits for space writes the threshold it needs, clears RING_SPACE and then reads the pointers once more. The read catches space that was freed before the clear, and the interrupt catches space freed after it.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A job register write while a frame runs
     - Only the staging set changes. The shadow set and the queue are unaffected.
   * - A push in the cycle a frame starts
     - The full check uses the queue count before the start, so a push into a full queue is refused even if a job leaves it in the same cycle. A push into an empty queue cannot start a frame before the next cycle.
   * - A pop in the cycle a result entry is pushed
     - Both take effect. The count is unchanged. With the FIFO empty, the pop is ignored and the entry stays.
   * - A pop of an empty result FIFO
     - Ignored, without an error.
   * - A push right after job register writes
     - The check uses the staged values, which APB always leaves a cycle to settle.
   * - RING_RPTR written while the hardware moves RING_WPTR
     - Both registers move independently. RING_SPACE is computed from the latest values of both.
   * - CTRL.ABORT in the cycle a frame would start
     - The frame does not start, and its job is discarded.
   * - CTRL.ABORT in the cycle a frame ends
     - The frame ends normally. The abort completes one cycle or more later, without a result entry.
   * - CTRL.ABORT in the cycle the first run of a two-pass job ends
     - The first run does not end and the second run does not start. The job ends with the abort, two cycles after the write, with one aborted result entry.

Reset
-----

Reset returns every register to the values above, empties the queue and the result FIFO, restarts tags at 0 and ends any frame without a result entry. APB accesses in the cycles of a reset are described in the interface specification, Reset.
