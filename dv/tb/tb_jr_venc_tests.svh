// Test sequences of tb_jr_venc, methods of its test class

// Registers and reset values
typedef struct {
  int unsigned addr;
  logic [31:0] value;
  string       name;
} reg_value_t;

function automatic void reset_values(ref reg_value_t entries[$]);
  logic [31:0] build = 32'(BIT_DEPTH) | (32'(MAX_PIC_WIDTH / 64) << 8) | (32'(RDO_CAND) << 16);
  entries = '{
      '{REG_ID, jr_tb_reg("JR_ID_VALUE"), "ID"},
      '{REG_BUILD, build, "BUILD"},
      '{REG_CTRL, 0, "CTRL"},
      '{REG_STATUS, 0, "STATUS"},
      '{REG_IRQ_STATUS, 0, "IRQ_STATUS"},
      '{REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      '{REG_JOB_PUSH, 0, "JOB_PUSH"},
      '{REG_JOB_REFUSE, 0, "JOB_REFUSE"},
      '{REG_RESULT_BYTES, 0, "RESULT_BYTES"},
      '{REG_RESULT_QP_SUM, 0, "RESULT_QP_SUM"},
      '{REG_RESULT_FLAGS, 0, "RESULT_FLAGS"},
      '{REG_RESULT_OFFSET, 0, "RESULT_OFFSET"},
      '{REG_RESULT_POP, 0, "RESULT_POP"},
      '{REG_RING_BASE, 0, "RING_BASE"},
      '{REG_RING_SIZE, 0, "RING_SIZE"},
      '{REG_RING_WPTR, 0, "RING_WPTR"},
      '{REG_RING_RPTR, 0, "RING_RPTR"},
      '{REG_RING_THRESH, 0, "RING_THRESH"},
      '{REG_JOB_SRC_LUMA, 0, "JOB_SRC_LUMA"},
      '{REG_JOB_SRC_CHROMA, 0, "JOB_SRC_CHROMA"},
      '{REG_JOB_SRC_STRIDE, 0, "JOB_SRC_STRIDE"},
      '{REG_JOB_PIC_SIZE, 0, "JOB_PIC_SIZE"},
      '{REG_JOB_FORMAT, 0, "JOB_FORMAT"},
      '{REG_JOB_REC_LUMA, 0, "JOB_REC_LUMA"},
      '{REG_JOB_REC_CHROMA, 0, "JOB_REC_CHROMA"},
      '{REG_JOB_REC_STRIDE, 0, "JOB_REC_STRIDE"},
      '{REG_JOB_QP, 0, "JOB_QP"},
      '{REG_JOB_TARGET_BITS, 0, "JOB_TARGET_BITS"},
      '{REG_JOB_CAP_BITS, 0, "JOB_CAP_BITS"},
      '{REG_JOB_SLICE, 0, "JOB_SLICE"},
      '{REG_JOB_LF, 0, "JOB_LF"},
      '{REG_JOB_CODING, 32'h5580_0000, "JOB_CODING"},
      '{REG_JOB_WORK_BUDGET, 0, "JOB_WORK_BUDGET"},
      '{REG_JOB_UNIT_EN, jr_tb_reg("JR_UNIT_EN_ALL"), "JOB_UNIT_EN"},
      '{REG_JOB_CODER_BUDGET, 0, "JOB_CODER_BUDGET"}
  };
endfunction

task automatic check_reset_values(string when);
  reg_value_t entries[$];
  reset_values(entries);
  foreach (entries[i]) expect_reg(entries[i].addr, entries[i].value, {when, ": ", entries[i].name});
endtask

// Writable bits of each read-write register, from the header's field masks
function automatic void writable_masks(ref reg_value_t entries[$]);
  entries = '{
      '{
          REG_IRQ_ENABLE,
          IRQ_FRAME_DONE | IRQ_QUEUE_SPACE | IRQ_RING_SPACE | IRQ_ERROR | IRQ_ABORT_DONE,
          "IRQ_ENABLE"
      },
      '{REG_JOB_SRC_LUMA, 32'hFFFF_FFFF, "JOB_SRC_LUMA"},
      '{REG_JOB_SRC_CHROMA, 32'hFFFF_FFFF, "JOB_SRC_CHROMA"},
      '{REG_JOB_SRC_STRIDE, 32'h0000_FFFF, "JOB_SRC_STRIDE"},
      '{
          REG_JOB_PIC_SIZE,
          jr_tb_reg("JR_PIC_WIDTH_MASK") | jr_tb_reg("JR_PIC_HEIGHT_MASK"),
          "JOB_PIC_SIZE"
      },
      '{REG_JOB_FORMAT, jr_tb_reg("JR_FORMAT_P010"), "JOB_FORMAT"},
      '{REG_JOB_REC_LUMA, 32'hFFFF_FFFF, "JOB_REC_LUMA"},
      '{REG_JOB_REC_CHROMA, 32'hFFFF_FFFF, "JOB_REC_CHROMA"},
      '{
          REG_JOB_REC_STRIDE,
          jr_tb_reg("JR_REC_STRIDE_MASK") | jr_tb_reg("JR_REC_ENABLE"),
          "JOB_REC_STRIDE"
      },
      '{
          REG_JOB_QP,
          jr_tb_reg
          (
              "JR_QP_QP_MASK"
          ) |
          jr_tb_reg
          (
              "JR_QP_QG_DEPTH_MASK"
          ) |
          jr_tb_reg
          (
              "JR_QP_RC_ENABLE"
          ) |
          jr_tb_reg
          (
              "JR_QP_TWO_PASS_MASK"
          ),
          "JOB_QP"
      },
      '{REG_JOB_TARGET_BITS, 32'hFFFF_FFFF, "JOB_TARGET_BITS"},
      '{REG_JOB_CAP_BITS, 32'hFFFF_FFFF, "JOB_CAP_BITS"},
      '{
          REG_JOB_SLICE,
          jr_tb_reg("JR_SLICE_CTUS_MASK") | jr_tb_reg("JR_SLICE_BYTES_MASK"),
          "JOB_SLICE"
      },
      '{
          REG_JOB_LF,
          jr_tb_reg
          (
              "JR_LF_DEBLOCK_DISABLE"
          ) |
          jr_tb_reg
          (
              "JR_LF_BETA_MASK"
          ) |
          jr_tb_reg
          (
              "JR_LF_TC_MASK"
          ) |
          jr_tb_reg
          (
              "JR_LF_SAO_LUMA"
          ) |
          jr_tb_reg
          (
              "JR_LF_SAO_CHROMA"
          ),
          "JOB_LF"
      },
      '{
          REG_JOB_CODING,
          jr_tb_reg
          (
              "JR_CODING_SDH"
          ) |
          jr_tb_reg
          (
              "JR_CODING_TS"
          ) |
          jr_tb_reg
          (
              "JR_CODING_ROUGH_ONLY"
          ) |
          jr_tb_reg
          (
              "JR_CODING_CB_OFFSET_MASK"
          ) |
          jr_tb_reg
          (
              "JR_CODING_CR_OFFSET_MASK"
          ) |
          jr_tb_reg
          (
              "JR_CODING_QOFFSET_MASK"
          ),
          "JOB_CODING"
      },
      '{REG_JOB_WORK_BUDGET, jr_tb_reg("JR_WORK_BUDGET_MASK"), "JOB_WORK_BUDGET"},
      '{REG_JOB_UNIT_EN, jr_tb_reg("JR_UNIT_EN_ALL"), "JOB_UNIT_EN"},
      '{REG_JOB_CODER_BUDGET, jr_tb_reg("JR_CODER_BUDGET_MASK"), "JOB_CODER_BUDGET"}
  };
endfunction

// A job that every check accepts, staged without pushing
task automatic stage_valid_job();
  job_t job = default_job("staged", "testsrc2", 64, 64, 1'b0);
  program_job(job);
endtask

task automatic expect_refusal(string what, logic [31:0] reasons);
  logic [31:0] status;
  wr(REG_JOB_PUSH, 1, 1'b1);
  expect_reg(REG_JOB_REFUSE, reasons, {"refusal reasons for ", what});
  rd(REG_STATUS, status);
  check((status & (jr_tb_reg("JR_STATUS_QUEUE_MASK") | jr_tb_reg("JR_STATUS_BUSY"))) == 0,
        $sformatf("%s: refused job neither queued nor started (STATUS %h)", what, status));
  stage_valid_job();
endtask

task automatic wait_abort_done(string what);
  logic [31:0] value;
  longint start = cycle;
  do begin
    wait_cycles(16);
    rd(REG_IRQ_STATUS, value);
  end while ((value & IRQ_ABORT_DONE) == 0 && cycle - start < 200_000);
  check((value & IRQ_ABORT_DONE) != 0, {what, ": ABORT_DONE raised"});
  rd(REG_STATUS, value);
  check((value & (jr_tb_reg("JR_STATUS_BUSY") | jr_tb_reg("JR_STATUS_ABORTING") | jr_tb_reg(
        "JR_STATUS_QUEUE_MASK"))) == 0, $sformatf(
        "%s: idle after the abort (STATUS %h)", what, value));
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE | IRQ_QUEUE_SPACE | IRQ_FRAME_DONE);
endtask

// Resets the block with the memory model and accesses APB in the first cycle after reset
task automatic reset_with_first_access(bit write_first, int cycles = 6);
  logic [31:0] data;
  logic error;
  reader_on = 1'b0;
  @(posedge clk);
  rst_n <= 1'b0;
  mem_rst_n <= 1'b0;
  wait_cycles(cycles);
  host.lock();
  @(posedge clk);
  rst_n <= 1'b1;
  mem_rst_n <= 1'b1;
  if (write_first) begin
    host.transfer(1'b1, 12'(REG_IRQ_ENABLE), IRQ_ABORT_DONE, 4'hF, data, error, 1'b1);
    check(!error, "write in the first cycle after reset: no PSLVERR");
  end else begin
    host.transfer(1'b0, 12'(REG_ID), 0, 4'h0, data, error, 1'b1);
    check(!error && data == jr_tb_reg("JR_ID_VALUE"), $sformatf(
          "read of ID in the first cycle after reset: %h, PSLVERR %0d", data, error));
  end
  host.unlock();
  if (write_first) begin
    expect_reg(REG_IRQ_ENABLE, IRQ_ABORT_DONE, "IRQ_ENABLE written in the first cycle");
    wr(REG_IRQ_ENABLE, 0);
  end
  ring_rptr = 0;
  stream_search = jr_tb_stream_size();
endtask

task automatic test_apb();
  reg_value_t entries[$];
  logic [31:0] value, old_value;
  int unsigned unmapped[$] = '{
      32'h034,
      32'h038,
      32'h03C,
      32'h054,
      32'h058,
      32'h080,
      32'h0FC,
      32'h144,
      32'h200,
      32'h7F0,
      32'hFFC,
      32'h001,
      32'h102,
      32'h013
  };
  int unsigned read_only[$];

  check_reset_values("after reset");

  // Read-write registers
  writable_masks(entries);
  foreach (entries[i]) begin
    logic [31:0] pattern = $urandom;
    wr(entries[i].addr, 32'hFFFF_FFFF);
    expect_reg(entries[i].addr, entries[i].value, {entries[i].name, " all ones, reserved bits 0"});
    wr(entries[i].addr, 0);
    expect_reg(entries[i].addr, 0, {entries[i].name, " zero"});
    wr(entries[i].addr, pattern);
    expect_reg(entries[i].addr, pattern & entries[i].value, {entries[i].name, " pattern"});
  end
  foreach (entries[i])
    wr(entries[i].addr, (entries[i].addr == REG_JOB_UNIT_EN) ? entries[i].value : 0);
  wr(REG_RING_BASE, 32'h1234_5670);
  expect_reg(REG_RING_BASE, 32'h1234_5670, "RING_BASE");
  wr(REG_RING_SIZE, 32'h0001_0000);
  expect_reg(REG_RING_SIZE, 32'h0001_0000, "RING_SIZE");
  wr(REG_RING_RPTR, 32'h0000_0040);
  expect_reg(REG_RING_RPTR, 32'h0000_0040, "RING_RPTR");
  wr(REG_RING_THRESH, 32'h0000_0800);
  expect_reg(REG_RING_THRESH, 32'h0000_0800, "RING_THRESH");

  // The threshold goes first, so that no RING_SPACE event is made on the way back
  wr(REG_RING_THRESH, 0);
  wr(REG_RING_RPTR, 0);
  wr(REG_RING_SIZE, 0);
  wr(REG_RING_BASE, 0);
  wr(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS cleared after the register walk");

  // Byte strobes
  wr(REG_JOB_SRC_LUMA, 32'h1122_3344);
  wr(REG_JOB_SRC_LUMA, 32'hAABB_CCDD, 1'b0, 4'b0101);
  expect_reg(REG_JOB_SRC_LUMA, 32'h11BB_33DD, "JOB_SRC_LUMA after a write with PSTRB 0101");
  wr(REG_JOB_SRC_LUMA, 0);

  // Read-only registers ignore writes
  read_only = '{
      REG_ID,
      REG_BUILD,
      REG_STATUS,
      REG_JOB_REFUSE,
      REG_RESULT_BYTES,
      REG_RESULT_QP_SUM,
      REG_RESULT_FLAGS,
      REG_RESULT_OFFSET,
      REG_RING_WPTR
  };
  foreach (read_only[i]) begin
    rd(read_only[i], old_value);
    wr(read_only[i], ~old_value);
    expect_reg(read_only[i], old_value, $sformatf("read-only %03h after a write", read_only[i]));
  end

  // Unmapped and unaligned addresses
  foreach (unmapped[i]) begin
    rd(unmapped[i], value, 1'b1);
    wr(unmapped[i], 32'hDEAD_BEEF, 1'b1);
  end
  wr(REG_JOB_SRC_LUMA + 1, 32'hDEAD_BEEF, 1'b1);
  expect_reg(REG_JOB_SRC_LUMA, 0, "JOB_SRC_LUMA after an unaligned write");
  wr(REG_RESULT_POP, 0);
  expect_reg(REG_STATUS, 0, "STATUS after a pop of the empty result FIFO");

  // Abort needs byte 0, and ABORT_DONE is write-one-to-clear with strobes
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"), 1'b0, 4'b1110);
  wait_cycles(20);
  expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after CTRL.ABORT without byte 0");
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  wait_cycles(40);
  expect_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, "IRQ_STATUS after an abort while idle");
  expect_reg(REG_STATUS, 0, "STATUS after an abort while idle, no result entry");
  check(irq == 1'b0, "o_irq low while ABORT_DONE is not enabled");
  wr(REG_IRQ_ENABLE, IRQ_ABORT_DONE);
  wait_cycles(2);
  check(irq == 1'b1, "o_irq high once ABORT_DONE is enabled");
  wr(REG_IRQ_STATUS, 0);
  expect_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, "IRQ_STATUS after writing 0");
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE, 1'b0, 4'b1110);
  expect_reg(REG_IRQ_STATUS, IRQ_ABORT_DONE, "IRQ_STATUS after a W1C without byte 0");
  wr(REG_IRQ_STATUS, IRQ_ABORT_DONE);
  expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after W1C");
  wait_cycles(2);
  check(irq == 1'b0, "o_irq low after W1C");
  wr(REG_IRQ_ENABLE, 0);

  // Refusals of single fields
  ring_setup(32'h4000_0000, 65536);
  stage_valid_job();
  wr(REG_JOB_SRC_LUMA, 32'h1000_0008);
  expect_refusal("luma base off 16 bytes", jr_tb_reg("JR_REFUSE_ALIGN"));
  wr(REG_JOB_SRC_STRIDE, 32'd88);
  expect_refusal("source stride off 16 bytes", jr_tb_reg("JR_REFUSE_ALIGN"));
  wr(REG_JOB_REC_CHROMA, 32'h2000_2004);
  expect_refusal("recon chroma base off 16 bytes", jr_tb_reg("JR_REFUSE_ALIGN"));
  wr(REG_JOB_PIC_SIZE, 32'd6 | (32'd64 << 16));
  expect_refusal("width 6", jr_tb_reg("JR_REFUSE_SIZE"));
  wr(REG_JOB_SRC_STRIDE, 32'(MAX_PIC_WIDTH + 16));
  wr(REG_JOB_REC_STRIDE, 32'(MAX_PIC_WIDTH + 16) | jr_tb_reg("JR_REC_ENABLE"));
  wr(REG_JOB_PIC_SIZE, 32'(MAX_PIC_WIDTH + 2) | (32'd64 << 16));
  expect_refusal("width above MAX_PIC_WIDTH", jr_tb_reg("JR_REFUSE_SIZE"));
  wr(REG_JOB_PIC_SIZE, 32'd64 | (32'd4098 << 16));
  expect_refusal("height 4098", jr_tb_reg("JR_REFUSE_SIZE"));
  wr(REG_JOB_PIC_SIZE, 32'd63 | (32'd64 << 16));
  expect_refusal("odd width", jr_tb_reg("JR_REFUSE_SIZE"));
  wr(REG_JOB_PIC_SIZE, 32'd64 | (32'd63 << 16));
  expect_refusal("odd height", jr_tb_reg("JR_REFUSE_SIZE"));
  wr(REG_JOB_SRC_STRIDE, 32'd48);
  expect_refusal("source stride shorter than a row", jr_tb_reg("JR_REFUSE_SIZE"));
  wr(REG_JOB_REC_STRIDE, 32'd48 | jr_tb_reg("JR_REC_ENABLE"));
  expect_refusal("recon stride shorter than a row", jr_tb_reg("JR_REFUSE_SIZE"));
  if (BIT_DEPTH == 8) begin
    wr(REG_JOB_FORMAT, jr_tb_reg("JR_FORMAT_P010"));
    wr(REG_JOB_SRC_STRIDE, 32'd256);
    wr(REG_JOB_REC_STRIDE, 32'd256 | jr_tb_reg("JR_REC_ENABLE"));
    expect_refusal("P010 in an 8-bit build", jr_tb_reg("JR_REFUSE_FORMAT"));
  end
  wr(REG_JOB_QP, 32'd52);
  expect_refusal("QP 52", jr_tb_reg("JR_REFUSE_QP"));
  wr(REG_JOB_QP, 32'd32 | (32'd3 << jr_tb_reg("JR_QP_QG_DEPTH_SHIFT")));
  expect_refusal("QG depth 3", jr_tb_reg("JR_REFUSE_QP"));
  wr(REG_JOB_UNIT_EN, jr_tb_reg("JR_UNIT_EN_ALL") & ~32'h1);
  expect_refusal("unit enable 0 clear", jr_tb_reg("JR_REFUSE_UNIT_EN"));
  wr(REG_JOB_UNIT_EN, jr_tb_reg("JR_UNIT_EN_ALL") & ~32'h400);
  expect_refusal("unit enable 10 clear", jr_tb_reg("JR_REFUSE_UNIT_EN"));
  wr(REG_JOB_LF, 32'd7 << jr_tb_reg("JR_LF_BETA_SHIFT"));
  expect_refusal("beta offset 7", jr_tb_reg("JR_REFUSE_RANGE"));
  wr(REG_JOB_LF, 32'h9 << jr_tb_reg("JR_LF_TC_SHIFT"));
  expect_refusal("tc offset -7", jr_tb_reg("JR_REFUSE_RANGE"));
  wr(REG_JOB_CODING, (32'd171 << jr_tb_reg("JR_CODING_QOFFSET_SHIFT")) | (32'd13 << jr_tb_reg(
     "JR_CODING_CB_OFFSET_SHIFT")));
  expect_refusal("Cb offset 13", jr_tb_reg("JR_REFUSE_RANGE"));
  wr(REG_JOB_CODING, (32'd171 << jr_tb_reg("JR_CODING_QOFFSET_SHIFT")) | (32'h13 << jr_tb_reg(
     "JR_CODING_CR_OFFSET_SHIFT")));
  expect_refusal("Cr offset -13", jr_tb_reg("JR_REFUSE_RANGE"));
  wr(REG_JOB_SRC_CHROMA, 32'h1000_4004);
  wr(REG_JOB_QP, 32'd60);
  expect_refusal("unaligned chroma base and QP 60", jr_tb_reg("JR_REFUSE_ALIGN") | jr_tb_reg(
                 "JR_REFUSE_QP"));

  // Full queue: one running, four queued, the sixth push refused
  wr(REG_JOB_PUSH, 1);
  expect_reg(REG_JOB_REFUSE, 0, "JOB_REFUSE after an accepted push");
  for (int i = 0; i < 4; i++) wr(REG_JOB_PUSH, 1);
  rd(REG_STATUS, value);
  check((value & jr_tb_reg("JR_STATUS_BUSY")) != 0 && ((value & jr_tb_reg("JR_STATUS_QUEUE_MASK"
        )) >> jr_tb_reg("JR_STATUS_QUEUE_SHIFT")) == 4, $sformatf(
        "one frame running and four queued (STATUS %h)", value));
  wr(REG_JOB_PUSH, 1, 1'b1);
  expect_reg(REG_JOB_REFUSE, jr_tb_reg("JR_REFUSE_FULL"), "refusal reasons for a full queue");
  wr(REG_RING_BASE, 32'h5000_0000, 1'b1);
  wr(REG_RING_SIZE, 32'h0000_1000, 1'b1);
  expect_reg(REG_RING_BASE, 32'h4000_0000, "RING_BASE unchanged by a write while busy");
  expect_reg(REG_RING_SIZE, 32'd65536, "RING_SIZE unchanged by a write while busy");
  wr(REG_JOB_SRC_LUMA, 32'h1234_0000);
  expect_reg(REG_JOB_SRC_LUMA, 32'h1234_0000, "staging register written while a frame runs");

  // Abort clears the queue and ends the running frame with an ABORTED entry
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  wait_abort_done("abort with four queued");
  rd(REG_STATUS, value);
  check(((value & jr_tb_reg("JR_STATUS_RESULTS_MASK")) >> jr_tb_reg("JR_STATUS_RESULTS_SHIFT"
        )) == 1, $sformatf("one result entry after the abort (STATUS %h)", value));
  rd(REG_RESULT_FLAGS, value);
  check((value & RESULT_VALID) != 0 && (value & RESULT_ABORTED) != 0, $sformatf(
        "aborted frame's result flags %h", value));
  wr(REG_RESULT_POP, 0);
  expect_reg(REG_RESULT_FLAGS, 0, "RESULT_FLAGS with the FIFO empty");

  // Reset while a frame runs and the ring reader polls, then access in the first cycle
  stage_valid_job();
  reader_on = 1'b1;
  wr(REG_JOB_PUSH, 1);
  wr(REG_JOB_PUSH, 1);
  wait_cycles(3000 + int'($urandom_range(500, 0)));
  reset_with_first_access(1'b0);
  check_reset_values("after a reset in mid-frame");
  reset_with_first_access(1'b1);
  check_reset_values("after a second reset");
endtask

// One frame end to end, per case
task automatic test_frame(string name);
  job_t job;
  case (name)
    "basic": job = default_job(name, "testsrc2", 64, 64, 1'b0);
    "deblock": begin
      job = default_job(name, "testsrc2", 64, 64, 1'b0);
      job.deblock_disable = 1'b0;
    end
    "p010": begin
      job = default_job(name, "testsrc2", 64, 64, 1'b1);
      job.deblock_disable = 1'b0;
    end
    "200x120": begin
      job = default_job(name, "mandelbrot", 200, 120, 1'b0);
      job.deblock_disable = 1'b0;
    end
    "100x58": begin
      job = default_job(name, "testsrc2", 100, 58, 1'b0);
      job.deblock_disable = 1'b0;
    end
    "416x240": begin
      job = default_job(name, "testsrc2", 416, 240, 1'b0);
      job.deblock_disable = 1'b0;
    end
    "narrow": begin
      job = default_job(name, "mandelbrot", 64, 200, 1'b0);
      job.deblock_disable = 1'b0;
    end
    "flat": begin
      job = default_job(name, "testsrc2", 416, 56, 1'b0);
      job.deblock_disable = 1'b0;
    end
    "qp0", "qp22", "qp51": begin
      job = default_job(name, "noise", 64, 64, BIT_DEPTH == 10);
      job.qp = (name == "qp0") ? 0 : (name == "qp22") ? 22 : 51;
      job.sign_hiding = 1'b1;
      job.deblock_disable = 1'b0;
    end
    "extreme": begin
      job = default_job(name, "extreme", 72, 40, BIT_DEPTH == 10);
      job.qp = 0;
      job.sign_hiding = 1'b1;
      job.deblock_disable = 1'b0;
    end
    "full": begin
      job = default_job(name, "testsrc2", 64, 64, 1'b0);
      job.rough_only = 1'b0;
      job.deblock_disable = 1'b0;
    end
    default: begin
      check(1'b0, {"unknown frame case ", name});
      return;
    end
  endcase
  if (job.p010 && BIT_DEPTH == 8) begin
    check(1'b0, {name, ": P010 needs a 10-bit build"});
    return;
  end
  basic_setup();
  run_frame(job);
endtask

// Two jobs back to back with different format, size and recon address
task automatic test_back_to_back();
  job_t first = default_job("first", "testsrc2", 64, 64, BIT_DEPTH == 10);
  job_t second = default_job("second", "mandelbrot", 200, 120, 1'b0);
  bit first_ok, second_ok;
  result_t first_result, second_result;
  int row = first.width * (first.p010 ? 2 : 1);

  first.deblock_disable  = 1'b0;
  second.deblock_disable = 1'b0;
  sao_plusarg(first);
  sao_plusarg(second);
  second.slot = 1;
  second.src_luma = 32'h1100_0000;
  second.src_chroma = 32'h1108_0000;
  second.rec_luma = 32'h2100_0000;
  second.rec_chroma = 32'h2108_0000;
  basic_setup();
  prepare_job(first, first_ok);
  prepare_job(second, second_ok);
  push_job(first);
  push_job(second);
  wait_result(first_result);
  check_frame(first, first_result, first_ok);
  wait_result(second_result);
  check_frame(second, second_result, second_ok);

  // The first job's recon, its last CTUs included, must survive the second job
  check(jr_tb_model_recon_check(
        first.slot,
        first.width,
        first.height,
        int'(first.p010),
        first.rec_luma,
        first.rec_chroma,
        first.rec_stride
        ) == 0, "first job's recon still equals the model's after the second job");
  check(jr_tb_guard_check(first.rec_luma, first.rec_stride, row, first.height, 'hA5) == 0,
        "no write of the second job around the first job's recon");
  check(((first_result.flags & jr_tb_reg("JR_RESULT_TAG_MASK")) >> jr_tb_reg("JR_RESULT_TAG_SHIFT"
        )) == 0 && ((second_result.flags & jr_tb_reg("JR_RESULT_TAG_MASK")) >> jr_tb_reg(
        "JR_RESULT_TAG_SHIFT")) == 1, "frame tags 0 and 1");
endtask

// Full decision, slices and quantization groups
task automatic test_decision(string name);
  job_t  job;
  string wanted = "";
  case (name)
    "64": begin
      job = default_job("decision-64", "testsrc2", 64, 64, 1'b0);
      job.qp = 27;
    end
    "slices": begin
      job = default_job("decision-slices", "mandelbrot", 200, 120, 1'b0);
      job.slice_ctus = 3;
      job.qg_depth = 1;
    end
    "qg2": begin
      job = default_job("decision-qg2", "testsrc2", 200, 120, BIT_DEPTH == 10);
      job.qg_depth = 2;
      job.qp = 22;
      job.sign_hiding = 1'b1;
    end
    "stripes": begin
      job = default_job("decision-stripes", "stripes", 200, 120, 1'b0);
      wanted = "corner";
    end
    "flat": begin
      job = default_job("decision-flat", "flat", 136, 72, 1'b0);
      job.qg_depth = 1;
      wanted = "64";
    end
    "nxn": begin
      job = default_job("decision-nxn", "mandelbrot", 200, 120, 1'b0);
      job.qp = 22;
      wanted = "nxn";
    end
    "all4x4", "all4x4-ts": begin
      job = default_job({"decision-", name}, "pixels", 128, 64, 1'b0);
      job.transform_skip = name == "all4x4-ts";
      wanted = "all-nxn";
    end
    "all8x8": begin
      job = default_job("decision-all8x8", "ramps", 128, 64, 1'b0);
      wanted = "all-8x8";
    end
    "cutoff": begin
      job = default_job("decision-cutoff", "cutoff", 64, 128, 1'b0);
      wanted = "cutoff";
    end
    // The bottom 16x16 nodes cross the picture edge and are split, so in every CTU the
    // chroma walk ends on the 8x8 at (56, 56), which lies below the picture and is skipped
    "edge": begin
      job = default_job("decision-edge", "testsrc2", 416, 56, 1'b0);
      job.qp = 27;
    end
    default: begin
      check(1'b0, {"unknown decision case ", name});
      return;
    end
  endcase
  job.rough_only = 1'b0;
  job.deblock_disable = 1'b0;
  basic_setup();
  run_frame(job);
  if (wanted == "cutoff")
    check(contains(jr_tb_model_work(job.slot, 1), " truncated64 1"),
          "cutoff: the model finds that a cut-off 64x64 sum would change CTU 1", "model-case");
  if (wanted != "") check_coverage(wanted);
endtask

function automatic bit same_records(int tag, int other);
  if (!u_mon.records.exists(tag) || !u_mon.records.exists(other)) return 1'b0;
  if (u_mon.records[tag].size() != u_mon.records[other].size()) return 1'b0;
  foreach (u_mon.records[tag][i]) if (u_mon.records[tag][i] != u_mon.records[other][i]) return 1'b0;
  return 1'b1;
endfunction

// The same job under three memory latencies and ready rates must give the same records
task automatic test_seeds();
  int latency[3] = '{0, 100, 60};
  int ready[3] = '{100, 70, 25};
  job_t job = default_job("seeds", "pixels", 128, 64, 1'b0);
  int first_tag = -1;

  job.rough_only = 1'b0;
  job.deblock_disable = 1'b0;
  basic_setup();
  for (int run = 0; run < 3; run++) begin
    bit model_ok;
    result_t result;
    int tag;

    u_mem.max_latency = latency[run];
    u_mem.ready_percent = ready[run];
    u_mem.valid_percent = ready[run];
    job.name = $sformatf("seeds-%0d", run);
    prepare_job(job, model_ok);
    push_job(job);
    wait_result(result);
    check_frame(job, result, model_ok);
    tag =
        int'((result.flags & jr_tb_reg("JR_RESULT_TAG_MASK")) >> jr_tb_reg("JR_RESULT_TAG_SHIFT"));
    if (first_tag < 0) first_tag = tag;
    else
      check(same_records(tag, first_tag), $sformatf(
            "seeds: run %0d (latency %0d, ready %0d%%) has the records of run 0",
            run,
            latency[run],
            ready[run]
            ), "records-same");
  end
endtask

// The directed pictures must reach the case they were made for, in the RTL's own records
function automatic bit contains(string text, string part);
  for (int i = 0; i + part.len() <= text.len(); i++)
  if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
  return 1'b0;
endfunction

function automatic int occurrences(string text, string part);
  int count = 0;
  for (int i = 0; i + part.len() <= text.len(); i++)
  if (text.substr(i, i + part.len() - 1) == part) count++;
  return count;
endfunction

task automatic check_coverage(string wanted);
  int hits = 0;
  foreach (u_mon.records[tag]) begin
    foreach (u_mon.records[tag][i]) begin
      string line = u_mon.records[tag][i];
      case (wanted)
        "nxn": if (contains(line, " nxn ")) hits++;
        "64": if (contains(line, " 64 2nx2n ")) hits++;
        "all-nxn": if (contains(line, " cus 64 ") && occurrences(line, " 8 nxn ") == 64) hits++;
        "all-8x8": if (contains(line, " cus 64 ") && occurrences(line, " 8 2nx2n ") == 64) hits++;
        "cutoff": if (contains(line, " cus 4 ") && occurrences(line, " 32 2nx2n ") == 4) hits++;
        "corner": begin
          // The first CU of a CTU reads the above-left corner with modes 11 to 25
          for (int mode = 11; mode <= 25; mode++) begin
            for (int size = 8; size <= 64; size *= 2)
            if (contains(line, $sformatf("| cu 0 0 %0d 2nx2n luma %0d ", size, mode))) hits++;
            if (contains(line, $sformatf("| cu 0 0 8 nxn luma %0d,", mode))) hits++;
          end
        end
        default: ;
      endcase
    end
  end
  check(hits > 0, $sformatf("coverage: %0d CTUs with the %s case", hits, wanted), "case-reached");
endtask

// Directed SAO cases on pictures made for them, with SAO on in both components
task automatic test_sao(string name);
  job_t job;
  case (name)
    "bands": begin
      job = default_job("sao-bands", "saosteps", 200, 120, BIT_DEPTH == 10);
      job.qp = 32;
    end
    "edges": begin
      job = default_job("sao-edges", "saoedges", 256, 128, 1'b0);
      job.qp = 27;
    end
    "merge": begin
      job = default_job("sao-merge", "saorepeat", 320, 192, 1'b0);
      job.qp = 32;
      job.slice_ctus = 7;
      job.rough_only = 1'b0;
    end
    "offsets8": begin
      job = default_job("sao-offsets8", "saosteps", 200, 120, 1'b0);
      job.qp = 32;
    end
    "offsets10": begin
      job = default_job("sao-offsets10", "saosteps", 200, 120, 1'b1);
      job.qp = 32;
    end
    default: begin
      check(1'b0, {"unknown SAO case ", name});
      return;
    end
  endcase
  if (job.p010 && BIT_DEPTH == 8) begin
    check(1'b0, {name, ": P010 needs a 10-bit build"});
    return;
  end
  job.deblock_disable = 1'b0;
  job.sao_luma = 1'b1;
  job.sao_chroma = 1'b1;
  basic_setup();
  run_frame(job);
  check_sao_coverage(name, job);
endtask

// The directed pictures must reach their case in the parameters the RTL decided
task automatic check_sao_coverage(string name, job_t job);
  int columns = (job.width + 63) / 64;
  int limit = job.p010 ? 31 : 7;
  bit found[string];
  foreach (u_sao_mon.params[tag]) begin
    foreach (u_sao_mon.params[tag][i]) begin
      jr_sao_t sao;
      int addr;
      int slice;
      sao   = u_sao_mon.params[tag][i];
      addr  = u_sao_mon.addrs[tag][i];
      slice = job.slice_ctus ? addr / job.slice_ctus * job.slice_ctus : 0;
      if (!sao.merge_left && !sao.merge_up) begin
        for (int c = 0; c < 3; c++) begin
          logic [1:0] sao_type;
          sao_type = (c == 0) ? sao.type_luma : sao.type_chroma;
          if (sao_type == 2'd1 && sao.band_pos[c] == 5'd0) found["band 0"] = 1'b1;
          if (sao_type == 2'd1 && sao.band_pos[c] >= 5'd28) found["band 28 to 31"] = 1'b1;
          if (sao_type != 2'd0)
            for (int k = 0; k < 4; k++) begin
              if (u_sao_mon.offset(sao, c, k) == limit) found["offset at +limit"] = 1'b1;
              if (u_sao_mon.offset(sao, c, k) == -limit) found["offset at -limit"] = 1'b1;
            end
        end
        if (sao.type_luma == 2'd2) found[$sformatf("luma edge class %0d", sao.eo_luma)] = 1'b1;
        if (sao.type_chroma == 2'd2)
          found[$sformatf("chroma edge class %0d", sao.eo_chroma)] = 1'b1;
      end
      if (sao.merge_left) found["merge left"] = 1'b1;
      if (sao.merge_up) found["merge up"] = 1'b1;
      if (sao.merge_up && addr % columns == 0) found["merge up at the picture edge"] = 1'b1;
      if (sao.merge_left && addr - columns < slice) found["merge left under a slice edge"] = 1'b1;
      if (sao.merge_up && addr - columns == slice && slice % columns != 0)
        found["merge up below a mid-row slice start"] = 1'b1;
    end
  end
  case (name)
    "bands": begin
      check(found.exists("band 0"), "coverage: a band offset at band position 0");
      check(found.exists("band 28 to 31"), "coverage: a band offset that covers band 31");
    end
    "edges": begin
      for (int k = 0; k < 4; k++)
      check(found.exists($sformatf("luma edge class %0d", k)), $sformatf(
            "coverage: luma edge offset of class %0d", k));
      check(found.exists("chroma edge class 0") || found.exists("chroma edge class 1"
            ) || found.exists("chroma edge class 2") || found.exists("chroma edge class 3"),
            "coverage: a chroma edge offset");
    end
    "merge": begin
      check(found.exists("merge up at the picture edge"),
            "coverage: merge up in the left CTU column");
      check(found.exists("merge left under a slice edge"),
            "coverage: merge left in the first CTU row of a slice");
      check(found.exists("merge up below a mid-row slice start"),
            "coverage: merge up into the first CTU of a slice that starts in mid-row");
    end
    default: begin
      check(found.exists("offset at +limit"), $sformatf("coverage: an offset of +%0d", limit));
      check(found.exists("offset at -limit"), $sformatf("coverage: an offset of -%0d", limit));
    end
  endcase
endtask

// Random initial state, reset in mid-frame, reset after abort-done
task automatic test_reset();
  job_t job = default_job("after-reset", "mandelbrot", 200, 120, 1'b0);
  job_t short_job = default_job("after-abort-reset", "testsrc2", 64, 64, 1'b0);
  bit model_ok;
  logic [31:0] value;
  longint start;

  job.deblock_disable = 1'b0;
  short_job.deblock_disable = 1'b0;
  basic_setup();
  prepare_job(job, model_ok);
  push_job(job);
  start = cycle;
  while (!(u_mon.stages[3].exists(
      2
  ) && u_mon.stages[3][2].seen) && cycle - start < 400_000)
    wait_cycles(50);
  check(cycle - start < 400_000, "the first frame reached stage 2 of CTU 2 before the reset");
  wait_cycles(int'($urandom_range(300, 0)));
  reset_with_first_access(1'b0);
  check_reset_values("after a reset in mid-frame");

  // The same job again, from a clean start
  basic_setup();
  run_frame(job);

  // Abort, then reset of the block alone once nothing is outstanding
  prepare_job(short_job, model_ok);
  push_job(short_job);
  wait_cycles(5000);
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  wait_abort_done("abort before a reset");
  reader_on = 1'b0;
  wait_cycles(200);
  do_reset(8, 1'b1);
  check_reset_values("after a reset of the block alone after abort-done");
  basic_setup();
  run_frame(short_job);
endtask

// Abort in the third of four slices, with the ring wrapping and a slow host
task automatic test_abort();
  job_t job = default_job("aborted", "testsrc2", 416, 240, 1'b0);
  job_t follow = default_job("after-abort", "testsrc2", 64, 64, 1'b0);
  bit model_ok, follow_ok;
  result_t result;
  longint unsigned start;
  logic [31:0] value;
  int nal;
  longint wait_start;

  job.slice_ctus = 7;
  job.deblock_disable = 1'b0;
  follow.slot = 1;
  follow.src_luma = 32'h1100_0000;
  follow.src_chroma = 32'h1108_0000;
  follow.rec_luma = 32'h2100_0000;
  follow.rec_chroma = 32'h2108_0000;

  wr(REG_IRQ_ENABLE, IRQ_FRAME_DONE | IRQ_ABORT_DONE | IRQ_ERROR);
  ring_setup(32'h4000_0000, 4096);
  reader_max_delay = 600;
  reader_chunk = 512;
  reader_on = 1'b1;

  // A first frame fills and wraps the short_job ring
  prepare_job(follow, follow_ok);
  push_job(follow);
  wait_result(result);
  check_frame(follow, result, follow_ok);

  prepare_job(job, model_ok);
  push_job(job);
  push_job(follow);
  wait_start = cycle;
  while (!(u_mon.feedback.exists(
      1 * 8192 + 15
  ) && u_mon.feedback[1*8192+15].seen) && cycle - wait_start < 1_500_000)
    wait_cycles(20);
  check(cycle - wait_start < 1_500_000, "the coder reached CTU 15, in the third slice");
  wr(REG_CTRL, jr_tb_reg("JR_CTRL_ABORT"));
  wait_abort_done("abort in the third slice");

  rd(REG_RESULT_FLAGS, result.flags);
  rd(REG_RESULT_BYTES, result.bytes);
  rd(REG_RESULT_OFFSET, result.offset);
  wr(REG_RESULT_POP, 0);
  check((result.flags & RESULT_ABORTED) != 0 && (result.flags & RESULT_VALID) != 0, $sformatf(
        "aborted frame's result flags %h", result.flags));
  expect_reg(REG_STATUS, 0, "STATUS after the abort: the queued job was dropped");

  // RESULT_OFFSET is the aborted frame's first byte, and the two whole slices written
  // before the abort follow it
  ring_drain();
  start = stream_search;
  nal   = jr_tb_model_nal_offset(job.slot, 5);
  check(result.offset == 32'((start - ring_origin) % ring_size), $sformatf(
        "RESULT_OFFSET %h, expected the aborted frame's first byte at %h",
        result.offset,
        (start - ring_origin) % ring_size
        ));
  if (model_ok && nal > 0)
    check(jr_tb_model_stream_check(job.slot, start, nal, 0) == 0,
          "the aborted frame's bytes up to its third slice equal the model's");
  stream_search = jr_tb_stream_size();

  // The follow job writes after the dropped bytes
  follow.name   = "after-abort-2";
  prepare_job(follow, follow_ok);
  push_job(follow);
  wait_result(result);
  check_frame(follow, result, follow_ok);
endtask

// Error responses on a source read and a recon write: flagged, and the frame still decodes
task automatic test_axi_errors();
  job_t job = default_job("axi-errors", "testsrc2", 64, 64, 1'b0);
  bit model_ok;
  result_t result;
  logic [31:0] value;

  job.deblock_disable = 1'b0;
  sao_plusarg(job);
  basic_setup();
  prepare_job(job, model_ok);
  u_mem.set_read_errors(job.src_luma + job.src_stride * 8, job.src_luma + job.src_stride * 8 + 15);
  u_mem.set_write_errors(job.rec_chroma + job.rec_stride * 4,
                         job.rec_chroma + job.rec_stride * 4 + 15);
  push_job(job);
  wait_result(result);
  check(u_mem.read_errors > 0 && u_mem.write_errors > 0, $sformatf(
        "memory model answered %0d reads and %0d writes with SLVERR",
        u_mem.read_errors,
        u_mem.write_errors
        ));
  rd(REG_IRQ_STATUS, value);
  check((value & IRQ_ERROR) != 0, $sformatf("IRQ_STATUS.ERROR set (%h)", value));
  check(irq == 1'b1, "o_irq high with ERROR enabled");
  check_frame(job, result, model_ok, RESULT_ERR_READ | RESULT_ERR_WRITE);
  wr(REG_IRQ_STATUS, IRQ_ERROR);
  u_mem.set_read_errors('1, '0);
  u_mem.set_write_errors('1, '0);

  // The next frame carries no error
  job.name = "axi-errors-clean";
  run_frame(job);
endtask
