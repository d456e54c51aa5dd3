// Testbench classes and job description
package jr_tb_pkg;

  import "DPI-C" function int unsigned jr_tb_reg(input string name);

  // Bins and steps of one CTU at the range stage of the arithmetic coder. A control step
  // is any op other than a bin step (terminate bin, segment start and end, context load).
  typedef struct packed {
    logic [31:0] regular;
    logic [31:0] bypass;
    logic [31:0] bypass_steps;
    logic [31:0] short_steps;
    logic [31:0] control_steps;
  } jr_tb_bin_split_t;

  // Jobs
  typedef struct {
    string       name;
    string       source;
    int          frame;
    int          width;
    int          height;
    bit          p010;
    int          qp;
    int          qg_depth;
    int          slice_ctus;
    int          slice_bytes;
    bit          deblock_disable;
    int          beta;
    int          tc;
    bit          sao_luma;
    bit          sao_chroma;
    bit          sign_hiding;
    bit          transform_skip;
    int          cb_offset;
    int          cr_offset;
    int          quant_offset;
    bit          rough_only;
    bit          rc_enable;
    int          two_pass_ctus;
    logic [31:0] target_bits;
    logic [31:0] cap_bits;
    logic [31:0] src_luma;
    logic [31:0] src_chroma;
    logic [31:0] src_stride;
    logic [31:0] rec_luma;
    logic [31:0] rec_chroma;
    logic [31:0] rec_stride;
    int          slot;
  } job_t;

  function automatic job_t default_job(string name, string source, int width, int height, bit p010);
    job_t job;
    int   row = width * (p010 ? 2 : 1);
    job.name = name;
    job.source = source;
    job.frame = 0;
    job.width = width;
    job.height = height;
    job.p010 = p010;
    job.qp = 32;
    job.qg_depth = 0;
    job.slice_ctus = 0;
    job.slice_bytes = 0;
    job.deblock_disable = 1'b1;
    job.beta = 0;
    job.tc = 0;
    job.sao_luma = 1'b0;
    job.sao_chroma = 1'b0;
    job.sign_hiding = 1'b0;
    job.transform_skip = 1'b0;
    job.cb_offset = 0;
    job.cr_offset = 0;
    job.quant_offset = 171;
    job.rough_only = 1'b1;
    job.rc_enable = 1'b0;
    job.two_pass_ctus = 0;
    job.target_bits = 32'd1_000_000;
    job.cap_bits = 32'hFFFF_FFFF;
    // Strides carry a pad so that the guard bytes show stray writes
    job.src_stride = 32'((row + 15) / 16 * 16 + 32);
    job.rec_stride = 32'((row + 15) / 16 * 16 + 48);
    job.src_luma = 32'h1000_0000;
    job.src_chroma = 32'h1000_0000 + ((job.src_stride * 32'(height) + 32'hFFF) & ~32'hFFF);
    // The guard row below the luma plane must not reach into the chroma plane
    job.rec_luma = 32'h2000_0000;
    job.rec_chroma = 32'h2000_0000 + ((job.rec_stride * 32'(height + 1) + 32'hFFF) & ~32'hFFF);
    job.slot = 0;
    return job;
  endfunction

  // APB4 host with the register helpers. The test and the ring reader share it and take
  // turns on the bus.
  class apb_host;
    virtual jr_tb_apb_if vif;
    bit busy;
    int accesses;
    int passed;
    int failed;
    int unsigned work_budget;
    int unsigned coder_budget;

    function new(virtual jr_tb_apb_if vif);
      this.vif = vif;
      work_budget = jr_tb_reg("JR_WORK_BUDGET_MASK");
      void'($value$plusargs("work_budget=%d", work_budget));
      // 0 selects the default budget, as in the model
      coder_budget = 0;
      void'($value$plusargs("coder_budget=%d", coder_budget));
    endfunction

    // A failure names its check, so that a known failure excuses only the checks it lists
    function void check(bit ok, string what, string name = "unnamed");
      if (ok) passed++;
      else begin
        failed++;
        $display("CHECK-FAIL %s: [%0t] %s", name, $time, what);
      end
    endfunction

    task lock();
      while (busy) @(posedge vif.i_clk);
      busy = 1'b1;
    endtask

    function void unlock();
      busy = 1'b0;
    endfunction

    // The setup phase starts after the next clock edge, or at once when the caller is
    // already at an edge (now_setup)
    task transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                  input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                  input bit now_setup = 1'b0);
      if (!now_setup) @(posedge vif.i_clk);
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? data : 32'($urandom);
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'($urandom);
      @(posedge vif.i_clk);
      vif.penable <= 1'b1;
      @(posedge vif.i_clk);

      // PRDATA and PSLVERR count only at an edge that ends the access phase with PREADY high
      while (!vif.pready) @(posedge vif.i_clk);
      if (vif.psel && vif.penable) begin
        rdata = vif.prdata;
        error = vif.pslverr;
      end else begin
        check(1'b0, $sformatf("apb: transfer to %03h left its access phase before PREADY", addr), "apb");
        rdata = 'x;
        error = 1'bx;
      end
      accesses++;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(input logic [11:0] addr, input logic [31:0] data, output logic error,
               input logic [3:0] strb = 4'hF);
      logic [31:0] unused;
      lock();
      transfer(1'b1, addr, data, strb, unused, error);
      unlock();
    endtask

    task read(input logic [11:0] addr, output logic [31:0] data, output logic error);
      lock();
      transfer(1'b0, addr, '0, '0, data, error);
      unlock();
    endtask

    task wr(int unsigned addr, logic [31:0] data, bit expect_error = 1'b0, logic [3:0] strb = 4'hF);
      logic error;
      write(12'(addr), data, error, strb);
      if (error !== expect_error)
        check(1'b0, $sformatf(
              "write %h to %03h: PSLVERR %0d, expected %0d", data, addr, error, expect_error), "apb");
    endtask

    task rd(int unsigned addr, output logic [31:0] data, input bit expect_error = 1'b0);
      logic error;
      read(12'(addr), data, error);
      if (error !== expect_error)
        check(1'b0, $sformatf("read of %03h: PSLVERR %0d, expected %0d", addr, error, expect_error
              ), "apb");
    endtask

    task expect_reg(int unsigned addr, logic [31:0] expected, string what);
      logic [31:0] value;
      rd(addr, value);
      check(value === expected, $sformatf(
            "%s (%03h) reads %h, expected %h", what, addr, value, expected), "apb");
    endtask

    task program_job(job_t job);
      wr(jr_tb_reg("JR_REG_JOB_SRC_LUMA"), job.src_luma);
      wr(jr_tb_reg("JR_REG_JOB_SRC_CHROMA"), job.src_chroma);
      wr(jr_tb_reg("JR_REG_JOB_SRC_STRIDE"), job.src_stride);
      wr(jr_tb_reg("JR_REG_JOB_PIC_SIZE"), 32'(job.width) | (32'(job.height) << 16));
      wr(jr_tb_reg("JR_REG_JOB_FORMAT"), job.p010 ? jr_tb_reg("JR_FORMAT_P010") : 0);
      wr(jr_tb_reg("JR_REG_JOB_REC_LUMA"), job.rec_luma);
      wr(jr_tb_reg("JR_REG_JOB_REC_CHROMA"), job.rec_chroma);
      wr(jr_tb_reg("JR_REG_JOB_REC_STRIDE"), job.rec_stride | jr_tb_reg("JR_REC_ENABLE"));
      wr(jr_tb_reg("JR_REG_JOB_QP"), 32'(job.qp) | (32'(job.qg_depth) << jr_tb_reg(
         "JR_QP_QG_DEPTH_SHIFT")) | (job.rc_enable ? jr_tb_reg("JR_QP_RC_ENABLE") : 0) | ((32'(
         job.two_pass_ctus) << jr_tb_reg("JR_QP_TWO_PASS_SHIFT")) & jr_tb_reg("JR_QP_TWO_PASS_MASK")));
      wr(jr_tb_reg("JR_REG_JOB_TARGET_BITS"), job.target_bits);
      wr(jr_tb_reg("JR_REG_JOB_CAP_BITS"), job.cap_bits);
      wr(jr_tb_reg("JR_REG_JOB_SLICE"), 32'(job.slice_ctus) | (32'(job.slice_bytes) << jr_tb_reg(
         "JR_SLICE_BYTES_SHIFT")));
      wr(jr_tb_reg("JR_REG_JOB_LF"), (job.deblock_disable ? jr_tb_reg("JR_LF_DEBLOCK_DISABLE"
         ) : 0) | ((32'(job.beta) & 32'hF) << jr_tb_reg("JR_LF_BETA_SHIFT"
         )) | ((32'(job.tc) & 32'hF) << jr_tb_reg("JR_LF_TC_SHIFT")) | (job.sao_luma ? jr_tb_reg(
         "JR_LF_SAO_LUMA") : 0) | (job.sao_chroma ? jr_tb_reg("JR_LF_SAO_CHROMA") : 0));
      wr(jr_tb_reg("JR_REG_JOB_CODING"), (job.sign_hiding ? jr_tb_reg("JR_CODING_SDH"
         ) : 0) | (job.transform_skip ? jr_tb_reg("JR_CODING_TS"
         ) : 0) | (job.rough_only ? jr_tb_reg("JR_CODING_ROUGH_ONLY"
         ) : 0) | ((32'(job.cb_offset) & 32'h1F) << jr_tb_reg("JR_CODING_CB_OFFSET_SHIFT"
         )) | ((32'(job.cr_offset) & 32'h1F) << jr_tb_reg("JR_CODING_CR_OFFSET_SHIFT"
         )) | (32'(job.quant_offset) << jr_tb_reg("JR_CODING_QOFFSET_SHIFT")));
      // The work limit is left wide open, because the decision does not apply the plan yet
      wr(jr_tb_reg("JR_REG_JOB_WORK_BUDGET"), work_budget);
      wr(jr_tb_reg("JR_REG_JOB_CODER_BUDGET"), coder_budget);
      wr(jr_tb_reg("JR_REG_JOB_UNIT_EN"), jr_tb_reg("JR_UNIT_EN_ALL"));
    endtask

  endclass

endpackage
