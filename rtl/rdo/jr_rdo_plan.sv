// Work limit of one CTU, planned when stage 2 accepts it and before any decision work
// issues. We read the rough lists of the four 32x32 PUs and the 64x64 PU, then charge
// W = D + C from the geometry, the QG QPs and the job flags alone, at every candidate's
// full count (an added MPM in every PU up to 32x32) and after each of the four drop
// steps, and keep the first that fits the budget. The plan holds until the next CTU is
// accepted, and its figures for the report are copied again at commit so that they stay
// put while the CTU is handed on.
module jr_rdo_plan
  import jr_pkg::*;
  import jr_rdo_dec_pkg::work_plan_t;
  import jr_rdo_dec_pkg::MPM_CAND;
#(
    parameter int RDO_CAND = 3,
    // Worst-case chain cycles of the decision schedule, the model's WORK_CHAIN_CYCLES
    parameter int CHAIN_CYCLES = 6392,
    parameter int PLAN_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Job and CTU setup
    input logic                            i_frame_start,
    input logic [          15:0]           i_budget,
    input logic                            i_start,
    input logic                            i_decided,
    input logic                            i_ts_en,
    input logic [           3:0]           i_lim8_x,
    input logic [           3:0]           i_lim8_y,
    input logic [           1:0]           i_qg_depth,
    input logic [QG_PER_CTU-1:0][QP_W-1:0] i_qg_qp,

    // Rough candidates, before the issue side starts
    output logic                            o_cand_rd_en,
    output logic [PU_IDX_W-1:0]             o_cand_rd_pu,
    input  logic [RDO_CAND-1:0][MODE_W-1:0] i_cand_rd_modes,

    // Plan of the current CTU
    output logic       o_ready,
    output work_plan_t o_plan,

    // Figures of the last committed CTU
    input  logic              i_commit,
    output logic [PLAN_W-1:0] o_last_cycles,
    output logic [       2:0] o_last_steps,
    output logic [PLAN_W-1:0] o_last_removed
);

  localparam int BUDGET_DEFAULT = 6336;
  localparam int LISTS = 5;
  localparam int CALC_STAGES = 5;
  localparam int KEEP_STEP1 = (RDO_CAND < 2) ? RDO_CAND : 2;
  localparam logic [PU_IDX_W-1:0] PU_32_FIRST = PU_IDX_W'(336);

  typedef enum logic [1:0] {
    P_IDLE,
    P_READ,
    P_CALC,
    P_DONE
  } plan_state_e;

  plan_state_e                                        state_r;
  logic        [       2:0]                           read_r;
  logic        [       2:0]                           calc_r;
  logic                                               capture_r;
  logic        [       2:0]                           capture_list_r;
  logic        [ LISTS-1:0][RDO_CAND-1:0][MODE_W-1:0] lists_r;
  logic                                               decided_r;
  logic        [PLAN_W-1:0]                           budget_r;

  // Budget of the job, 0 for the default
  always_ff @(posedge i_clk) begin
    if (i_frame_start) begin
      budget_r <= (i_budget == '0) ? PLAN_W'(BUDGET_DEFAULT) : PLAN_W'(i_budget);
    end
  end

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= P_IDLE;
      read_r    <= '0;
      calc_r    <= '0;
      decided_r <= 1'b0;
    end else begin
      case (state_r)
        P_READ: begin
          read_r <= read_r + 3'd1;
          if (read_r == 3'(LISTS - 1)) begin
            state_r <= P_CALC;
            calc_r  <= '0;
          end
        end
        P_CALC: begin
          calc_r <= calc_r + 3'd1;
          if (calc_r == 3'(CALC_STAGES)) state_r <= P_DONE;
        end
        default: ;
      endcase
      if (i_start) begin
        state_r   <= i_decided ? P_READ : P_DONE;
        read_r    <= '0;
        decided_r <= i_decided;
      end
    end
  end

  assign o_cand_rd_en = (state_r == P_READ);
  assign o_cand_rd_pu = PU_32_FIRST + PU_IDX_W'(read_r);
  assign o_ready      = (state_r == P_DONE);

  // Lists: the four 32x32 PUs, then the 64x64 PU
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= 1'b0;
    end else begin
      capture_r <= o_cand_rd_en;
    end
    capture_list_r <= read_r;
    if (capture_r) lists_r[capture_list_r] <= i_cand_rd_modes;
  end

  // Stage 1: shared 64x64 candidates per rank, and the areas of each level
  logic [3:0]               qp_differs;
  logic [3:0][RDO_CAND-1:0] shared_full_r;
  logic [3:0][RDO_CAND-1:0] shared_two_r;
  logic [6:0]               area8_r;
  logic [4:0]               area16_r;
  logic [2:0]               area32_r;
  logic                     whole64_r;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      qp_differs[q] = jr_rdo_dec_pkg::qp_at(i_qg_qp, i_qg_depth, 2'(2 * (q % 2)),
                                            2'(2 * (q / 2))) != i_qg_qp[0];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < RDO_CAND; k++) begin
        shared_full_r[q][k] <= 1'b0;
        shared_two_r[q][k]  <= 1'b0;
        for (int j = 0; j < RDO_CAND; j++) begin
          if (!qp_differs[q] && lists_r[q][j] == lists_r[4][k]) begin
            shared_full_r[q][k] <= 1'b1;
            if (j < KEEP_STEP1) shared_two_r[q][k] <= 1'b1;
          end
        end
      end
    end
    area8_r   <= 7'(i_lim8_x * i_lim8_y);
    area16_r  <= 5'(i_lim8_x[3:1] * i_lim8_y[3:1]);
    area32_r  <= 3'(i_lim8_x[3:2] * i_lim8_y[3:2]);
    whole64_r <= (i_lim8_x == 4'd8) && (i_lim8_y == 4'd8);
  end

  // Stage 2: unshared 64x64 quadrant trials, blocks of one candidate at every level, and
  // the fixed part (chain, chroma decision, reconstruction, transform-skip trial)
  logic [       4:0] unshared_full_r;
  logic [       4:0] unshared_two_r;
  logic [      10:0] level_blocks_r;
  logic [PLAN_W-1:0] base_r;

  function automatic logic [4:0] unshared_count(input logic [3:0][RDO_CAND-1:0] shared,
                                                input int kept);
    logic [4:0] count;
    count = '0;
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < RDO_CAND; k++) begin
        if (k < kept && !shared[q][k]) count = count + 5'd1;
      end
    end
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    unshared_full_r <= whole64_r ? unshared_count(shared_full_r, RDO_CAND) : '0;
    unshared_two_r <= whole64_r ? unshared_count(shared_two_r, KEEP_STEP1) : '0;
    level_blocks_r <= 11'(area8_r) * 11'd8 + 11'(area16_r) * 11'd16 + 11'(area32_r) * 11'd64;
    base_r <= PLAN_W'(CHAIN_CYCLES) + PLAN_W'(area8_r) * PLAN_W'(i_ts_en ? 20 : 16);
  end

  // Stage 3: W after each step. The MPM of every PU counts, because the plan cannot know
  // which rough lists will lack it.
  logic [PLAN_W-1:0] full_r;
  logic [PLAN_W-1:0] no_mpm_r;
  logic [PLAN_W-1:0] rank_two_r;
  logic [PLAN_W-1:0] shared_only_r;
  logic [PLAN_W-1:0] rank_one_r;

  always_ff @(posedge i_clk) begin
    full_r <= base_r + PLAN_W'(level_blocks_r) * PLAN_W'(RDO_CAND + MPM_CAND) +
        (PLAN_W'(unshared_full_r) << 6);
    no_mpm_r <= base_r + PLAN_W'(level_blocks_r) * PLAN_W'(RDO_CAND) +
        (PLAN_W'(unshared_full_r) << 6);
    rank_two_r <= base_r + PLAN_W'(level_blocks_r) * PLAN_W'(KEEP_STEP1) + (PLAN_W'(unshared_two_r) << 6);
    shared_only_r <= base_r + PLAN_W'(level_blocks_r) * PLAN_W'(KEEP_STEP1);
    rank_one_r <= base_r + PLAN_W'(level_blocks_r);
  end

  // Stage 4: which plans fit, and what each step removes
  logic [       4:0] fits_r;
  logic [PLAN_W-1:0] planned_r[5];
  logic [PLAN_W-1:0] removed_r[5];

  always_ff @(posedge i_clk) begin
    fits_r[0]    <= full_r <= budget_r;
    fits_r[1]    <= no_mpm_r <= budget_r;
    fits_r[2]    <= rank_two_r <= budget_r;
    fits_r[3]    <= shared_only_r <= budget_r;
    fits_r[4]    <= 1'b1;
    planned_r[0] <= full_r;
    planned_r[1] <= no_mpm_r;
    planned_r[2] <= rank_two_r;
    planned_r[3] <= shared_only_r;
    planned_r[4] <= rank_one_r;
    removed_r[0] <= '0;
    removed_r[1] <= full_r - no_mpm_r;
    removed_r[2] <= full_r - rank_two_r;
    removed_r[3] <= full_r - shared_only_r;
    removed_r[4] <= full_r - rank_one_r;
  end

  // Stage 5: the first step that fits
  logic [       2:0] steps;
  logic [       2:0] steps_r;
  logic [PLAN_W-1:0] cycles_r;
  logic [PLAN_W-1:0] plan_removed_r;

  always_comb begin
    steps = 3'd4;
    for (int s = 3; s >= 0; s--) begin
      if (fits_r[s]) steps = 3'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r        <= '0;
      cycles_r       <= '0;
      plan_removed_r <= '0;
      o_plan         <= '{mpm_keep: 1'b1, cand_keep: 3'(RDO_CAND), drop64_unshared: 1'b0};
    end else if (state_r == P_CALC && calc_r == 3'(CALC_STAGES)) begin
      steps_r <= steps;
      cycles_r <= planned_r[steps];
      plan_removed_r <= removed_r[steps];
      o_plan.mpm_keep <= (steps == 3'd0);
      o_plan.cand_keep <= (steps == 3'd4) ? 3'd1 : (steps <= 3'd1) ? 3'(RDO_CAND) : 3'(KEEP_STEP1);
      o_plan.drop64_unshared <= (steps >= 3'd3);
    end else if (i_start && !i_decided) begin
      steps_r        <= '0;
      cycles_r       <= '0;
      plan_removed_r <= '0;
      o_plan         <= '{mpm_keep: 1'b1, cand_keep: 3'(RDO_CAND), drop64_unshared: 1'b0};
    end
  end

  // Report copy, held while the CTU is handed on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_last_cycles  <= '0;
      o_last_steps   <= '0;
      o_last_removed <= '0;
    end else if (i_commit) begin
      o_last_cycles  <= cycles_r;
      o_last_steps   <= steps_r;
      o_last_removed <= plan_removed_r;
    end
  end

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (state_r == P_IDLE || state_r == P_DONE))
  else $error("jr_rdo_plan: CTU started while its plan was still running");
  a_keep_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ready |-> (o_plan.cand_keep >= 3'd1 && o_plan.cand_keep <= 3'(RDO_CAND)))
  else $error("jr_rdo_plan: candidate count out of range");
  a_rough_only_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ready && !decided_r) |-> (cycles_r == '0 && steps_r == '0))
  else $error("jr_rdo_plan: a rough-only CTU has a plan");
`endif
endmodule
