// Pictures and picture limits of each shipped build

// One picture in the build's own format, full decision with deblocking and SAO. The source
// and size come from +source and +size (for example +source=noise +size=200x120).
task automatic test_build_picture();
  string source = "testsrc2";
  string size = "64x64";
  int width;
  int height;
  int split = -1;
  job_t job;

  void'($value$plusargs("source=%s", source));
  void'($value$plusargs("size=%s", size));

  // The simulator's %d takes x as a digit, so the size is split by hand
  for (int i = 0; i < size.len(); i++) if (size.getc(i) == "x") split = i;
  width  = size.substr(0, split - 1).atoi();
  height = size.substr(split + 1, size.len() - 1).atoi();
  if (split < 1 || width <= 0 || height <= 0) begin
    check(1'b0, {"picture size ", size, " is not WIDTHxHEIGHT"});
    return;
  end

  job = default_job($sformatf("%s-%s", source, size), source, width, height, BIT_DEPTH == 10);
  job.rough_only = 1'b0;
  job.deblock_disable = 1'b0;
  job.sao_luma = 1'b1;
  job.sao_chroma = 1'b1;
  void'($value$plusargs("qp=%d", job.qp));
  basic_setup();
  run_frame(job);
endtask

// A push that must be refused for exactly the given reasons, with nothing queued by it
task automatic expect_job_refused(job_t job, logic [31:0] reasons, int queued);
  push_job(job, 1'b1);
  expect_reg(REG_JOB_REFUSE, reasons, {"refusal reasons for ", job.name});
  expect_status(jr_tb_reg("JR_STATUS_QUEUE_MASK"), queued << jr_tb_reg("JR_STATUS_QUEUE_SHIFT"), {
                job.name, ": queue unchanged by the refused push"});
endtask

// A frame of the largest width, jobs past the build's limits refused while it runs, then a
// small frame queued behind it
task automatic test_build_limits();
  job_t widest = default_job("widest", "stripes", MAX_PIC_WIDTH, 16, BIT_DEPTH == 10);
  job_t behind = placed_job("behind-widest", "noise", 100, 58, 1'b1, 1);
  job_t wider;
  job_t p010;
  bit widest_ok;
  bit behind_ok;
  result_t result;

  widest.rough_only = 1'b0;
  widest.deblock_disable = 1'b0;
  widest.sao_luma = 1'b1;
  widest.sao_chroma = 1'b1;
  behind.rough_only = 1'b0;
  behind.sao_luma = 1'b1;
  behind.sao_chroma = 1'b1;

  basic_setup();
  prepare_job(widest, widest_ok);
  prepare_job(behind, behind_ok);
  push_job(widest);
  expect_status(jr_tb_reg("JR_STATUS_BUSY"), jr_tb_reg("JR_STATUS_BUSY"), "widest frame started");

  // Widths past MAX_PIC_WIDTH, the first one by a single chroma sample
  wider = widest;
  wider.name = "wider-by-2";
  wider.width = MAX_PIC_WIDTH + 2;
  wider.src_stride = 32'((wider.width * (wider.p010 ? 2 : 1) + 15) / 16 * 16);
  wider.rec_stride = wider.src_stride;
  expect_job_refused(wider, jr_tb_reg("JR_REFUSE_SIZE"), 0);
  if (MAX_PIC_WIDTH < 4096) begin
    wider.name = "wider-4096";
    wider.width = 4096;
    wider.src_stride = 32'((wider.width * (wider.p010 ? 2 : 1) + 15) / 16 * 16);
    wider.rec_stride = wider.src_stride;
    expect_job_refused(wider, jr_tb_reg("JR_REFUSE_SIZE"), 0);
  end

  // P010 only in the 10-bit builds
  p010 = default_job("p010", "testsrc2", 64, 64, 1'b1);
  if (BIT_DEPTH == 8) expect_job_refused(p010, jr_tb_reg("JR_REFUSE_FORMAT"), 0);

  push_job(behind);
  expect_status(jr_tb_reg("JR_STATUS_QUEUE_MASK"), 1 << jr_tb_reg("JR_STATUS_QUEUE_SHIFT"),
                "small job queued behind the widest frame");

  wait_result(result);
  check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == 0,
        "widest frame carries tag 0");
  check_frame(widest, result, widest_ok);
  wait_result(result);
  check(reg_field(result.flags, "JR_RESULT_TAG_MASK", "JR_RESULT_TAG_SHIFT") == 1,
        "frame behind it carries tag 1");
  check_frame(behind, result, behind_ok);
  check_recon_kept(widest, "after the frame behind it");
endtask

task automatic test_builds(string name);
  case (name)
    "picture": test_build_picture();
    "limits":  test_build_limits();
    default:   check(1'b0, {"unknown build test ", name});
  endcase
endtask
