// Random CTUs through one jr_rdo_plan build, each plan compared with the model's
module rdo_plan_bench
  import jr_pkg::*;
  import jr_rdo_dec_pkg::work_plan_t;
#(
    parameter int RDO_CAND = 3
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  int   i_cases,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  import "DPI-C" function void plan_model(
    input int rdo_candidates,
    input int lim8_x,
    input int lim8_y,
    input int list32[16],
    input int list64[4],
    input int qp_differs[4],
    input int transform_skip,
    input int budget,
    output int cycles,
    output int steps,
    output int removed,
    output int mpm,
    output int rank,
    output int shared64_only
  );

  localparam int MAX_CANDIDATES = 4;
  localparam int MODES = 35;
  localparam int READY_LIMIT = 32;

  logic                                    frame_start = 1'b0;
  logic       [          15:0]             budget = '0;
  logic                                    start = 1'b0;
  logic                                    decided = 1'b1;
  logic                                    ts_en = 1'b0;
  logic       [           3:0]             lim8_x = 4'd8;
  logic       [           3:0]             lim8_y = 4'd8;
  logic       [           1:0]             qg_depth = '0;
  logic       [QG_PER_CTU-1:0][  QP_W-1:0] qg_qp = '0;
  logic                                    cand_rd_en;
  logic       [  PU_IDX_W-1:0]             cand_rd_pu;
  logic       [  RDO_CAND-1:0][MODE_W-1:0] cand_rd_modes;
  logic                                    ready;
  work_plan_t                              plan;
  logic                                    commit = 1'b0;
  logic       [          15:0]             last_cycles;
  logic       [           2:0]             last_steps;
  logic       [          15:0]             last_removed;

  jr_rdo_plan #(
      .RDO_CAND(RDO_CAND)
  ) u_plan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_frame_start  (frame_start),
      .i_budget       (budget),
      .i_start        (start),
      .i_decided      (decided),
      .i_ts_en        (ts_en),
      .i_lim8_x       (lim8_x),
      .i_lim8_y       (lim8_y),
      .i_qg_depth     (qg_depth),
      .i_qg_qp        (qg_qp),
      .o_cand_rd_en   (cand_rd_en),
      .o_cand_rd_pu   (cand_rd_pu),
      .i_cand_rd_modes(cand_rd_modes),
      .o_ready        (ready),
      .o_plan         (plan),
      .i_commit       (commit),
      .o_last_cycles  (last_cycles),
      .o_last_steps   (last_steps),
      .o_last_removed (last_removed)
  );

  // Candidate RAM, one cycle from address to data
  logic [RDO_CAND-1:0][MODE_W-1:0] lists[5];
  int reads_outside = 0;
  int steps_seen[5] = '{0, 0, 0, 0, 0};

  always @(posedge i_clk) begin
    if (cand_rd_en) begin
      if (cand_rd_pu >= PU_IDX_W'(336) && cand_rd_pu <= PU_IDX_W'(340))
        cand_rd_modes <= lists[int'(cand_rd_pu)-336];
      else begin
        cand_rd_modes <= 'x;
        reads_outside++;
      end
    end
  end

  // Cycles from the start to the plan, counting the start's own cycle
  localparam int PLAN_CYCLES = 12;
  bit counting = 1'b0;
  int count = 0;
  int latency = 0;

  always @(posedge i_clk) begin
    if (start) begin
      counting <= 1'b1;
      count    <= 1;
    end else if (counting && !ready) begin
      count <= count + 1;
    end else if (counting) begin
      counting <= 1'b0;
      latency  <= count;
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) o_passed++;
    else begin
      o_failed++;
      if (o_failed <= 10) $display("FAIL RDO_CAND %0d: %s", RDO_CAND, what);
    end
  endfunction

  // A rough list of distinct modes, some taken from the 64x64 list
  function automatic void draw_list(int share, input int list64[4], output int list[4]);
    for (int k = 0; k < MAX_CANDIDATES; k++) list[k] = 0;
    for (int k = 0; k < RDO_CAND; k++) begin
      bit again;
      do begin
        list[k] = ($urandom % 100 < share) ? list64[$urandom%RDO_CAND] : $urandom % MODES;
        again   = 0;
        for (int j = 0; j < k; j++) again |= list[j] == list[k];
      end while (again);
    end
  endfunction

  task automatic run_case(int index);
    int list64[4];
    int list32[16];
    int quadrant[4];
    int qp_differs[4];
    int full_cycles, cycles, steps, removed, mpm, rank, shared64_only;
    int share = $urandom % 101;
    int wait_cycles = 0;
    int expected_keep;

    // Stimulus
    lim8_x = ($urandom % 2) ? 4'd8 : 4'(1 + $urandom % 8);
    lim8_y = ($urandom % 2) ? 4'd8 : 4'(1 + $urandom % 8);
    ts_en = $urandom % 2;
    decided = ($urandom % 10) != 0;
    qg_depth = 2'($urandom % 3);
    begin
      logic [QP_W-1:0] base = QP_W'($urandom % 52);
      for (int g = 0; g < QG_PER_CTU; g++)
      qg_qp[g] = ($urandom % 4 == 0) ? QP_W'($urandom % 52) : base;
    end
    begin
      int none[4] = '{0, 0, 0, 0};
      draw_list(0, none, list64);
    end
    for (int q = 0; q < 4; q++) begin
      draw_list(share, list64, quadrant);
      for (int k = 0; k < MAX_CANDIDATES; k++) list32[q*MAX_CANDIDATES+k] = quadrant[k];
      for (int k = 0; k < RDO_CAND; k++) lists[q][k] = MODE_W'(quadrant[k]);
      qp_differs[q] = (qg_depth != 0) && (qg_qp[4*q] != qg_qp[0]);
    end
    for (int k = 0; k < RDO_CAND; k++) lists[4][k] = MODE_W'(list64[k]);

    // Budget around the full plan, the default now and then
    plan_model(RDO_CAND, int'(lim8_x), int'(lim8_y), list32, list64, qp_differs, int'(ts_en), 65535,
               full_cycles, steps, removed, mpm, rank, shared64_only);
    full_cycles += removed;
    case ($urandom % 8)
      0: budget = '0;
      1: budget = 16'(full_cycles);
      2: budget = 16'(65535);
      default: begin
        int value = full_cycles - int'($urandom % 4400);
        budget = 16'((value < 1) ? 1 : (value > 65535) ? 65535 : value);
      end
    endcase
    plan_model(RDO_CAND, int'(lim8_x), int'(lim8_y), list32, list64, qp_differs, int'(ts_en),
               int'(budget), cycles, steps, removed, mpm, rank, shared64_only);
    if (decided) steps_seen[steps]++;
    if (!decided) begin
      cycles = 0;
      steps = 0;
      removed = 0;
      mpm = 1;
      rank = RDO_CAND;
      shared64_only = 0;
    end

    // Frame, CTU, commit
    @(posedge i_clk);
    frame_start <= 1'b1;
    @(posedge i_clk);
    frame_start <= 1'b0;
    start <= 1'b1;
    @(posedge i_clk);
    start <= 1'b0;
    @(posedge i_clk);
    while (!ready && wait_cycles < READY_LIMIT) begin
      @(posedge i_clk);
      wait_cycles++;
    end
    check(ready, $sformatf("case %0d: plan ready after %0d cycles", index, wait_cycles));
    expected_keep = (rank < RDO_CAND) ? rank : RDO_CAND;
    check(int'(plan.mpm_keep) == mpm && int'(plan.cand_keep) == expected_keep &&
          plan.drop64_unshared == shared64_only, $sformatf(
          "case %0d: plan keeps MPM %0d, %0d candidates, drop64 %0d, model %0d, %0d and %0d",
          index,
          plan.mpm_keep,
          plan.cand_keep,
          plan.drop64_unshared,
          mpm,
          expected_keep,
          shared64_only
          ));
    commit <= 1'b1;
    @(posedge i_clk);
    commit <= 1'b0;
    @(posedge i_clk);
    check(latency == (decided ? PLAN_CYCLES : 1), $sformatf(
          "case %0d: plan ready %0d cycles after the start", index, latency));
    check(int'(last_cycles) == cycles && int'(last_steps) == steps && int'(last_removed) == removed,
          $sformatf(
          "case %0d: lim8 %0dx%0d ts %0d budget %0d: plan %0d steps %0d removed %0d, model %0d %0d %0d",
          index,
          lim8_x,
          lim8_y,
          ts_en,
          budget,
          last_cycles,
          last_steps,
          last_removed,
          cycles,
          steps,
          removed
          ));
  endtask

  initial begin
    o_done   = 1'b0;
    o_passed = 0;
    o_failed = 0;
    wait (i_rst_n);
    for (int i = 0; i < i_cases; i++) run_case(i);
    check(reads_outside == 0, $sformatf("%0d reads outside the 32x32 and 64x64 PUs", reads_outside
          ));
    // With two candidates the rank step removes nothing, so no plan can stop there
    for (int k = 0; k < 5; k++) begin
      if (k != 2 || RDO_CAND > 2) begin
        check(steps_seen[k] != 0, $sformatf("no CTU planned with %0d steps", k));
      end
    end
    $display("RDO_CAND %0d: %0d CTUs, %0d, %0d, %0d, %0d and %0d of them planned with 0 to 4 steps",
             RDO_CAND, i_cases, steps_seen[0], steps_seen[1], steps_seen[2], steps_seen[3],
             steps_seen[4]);
    o_done = 1'b1;
  end
endmodule
