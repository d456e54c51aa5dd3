// Frame room of the hard bit allowance
//
// At frame start we walk every CTU once to sum the reserves and slice headers still to
// come, so that a CTU's room needs only running sums. For each CTU the sequencer of jr_rc
// asks for, we wait for the bound of the CTU before it, then take the cap less what is
// coded, in flight and reserved, a term a cycle, and turn the room into the allowance and
// the minimal flag that stage 2 receives.
module jr_rc_room
  import jr_pkg::*;
  import jr_rc_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input jr_cfg_t i_cfg,
    input logic    i_frame_start,
    input logic    i_abort,

    // Bound of each CTU from its REC_CTU word, in CTU order
    input logic        i_bound_valid,
    input logic [31:0] i_bound,

    // Parameter-set bits of the frame
    input logic [31:0] i_header_bits,

    input logic                   i_start,
    input logic                   i_checked,
    input logic [ CTU_ADDR_W-1:0] i_addr,
    input logic [CTU_COORD_W-1:0] i_x,
    input logic [CTU_COORD_W-1:0] i_y,
    input logic                   i_first_in_slice,
    input logic [           31:0] i_coded_bits,

    output logic        o_done,
    output logic [31:0] o_allowance,
    output logic        o_minimal,
    output logic        o_idle
);

  localparam int COUNT_W = CTU_ADDR_W + 1;
  localparam int STEP_W = 3;
  localparam int QUOTIENT_W = 19;
  localparam int RECIPROCAL_W = 18;
  localparam int THIRD_PRODUCT_W = QUOTIENT_W + RECIPROCAL_W;
  // floor(x / 3) = (x * 174,763) >> 19, exact for every x below 2^19
  localparam logic [RECIPROCAL_W-1:0] THIRD = 18'd174763;
  localparam int THIRD_SHIFT = 19;
  localparam logic [31:0] CTU_LIMIT_8 = 32'd81920;
  localparam logic [31:0] CTU_LIMIT_10 = 32'd102400;

  typedef enum logic [1:0] {
    R_IDLE,
    R_WAIT,
    R_STEP
  } room_state_e;

  localparam int CLASS_FULL = 0;
  localparam int CLASS_RIGHT = 1;
  localparam int CLASS_BOTTOM = 2;
  localparam int CLASS_CORNER = 3;
  localparam int CLASSES = 4;

  logic                        limit_on;
  logic signed [   ROOM_W-1:0] ctu_limit;
  logic        [CTU_COORD_W:0] ctu_cols;
  logic        [CTU_COORD_W:0] ctu_rows;
  logic        [EIGHTHS_W-1:0] last_width8;
  logic        [EIGHTHS_W-1:0] last_height8;
  logic        [RESERVE_W-1:0] reserve_r    [CLASSES];

  assign limit_on  = i_cfg.slice_bytes != '0;
  assign ctu_limit = i_cfg.fmt_p010 ? ROOM_W'(CTU_LIMIT_10) : ROOM_W'(CTU_LIMIT_8);
  assign ctu_cols  = (CTU_COORD_W + 1)'((i_cfg.pic_w + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);
  assign ctu_rows  = (CTU_COORD_W + 1)'((i_cfg.pic_h + PIC_DIM_W'(CTB_SIZE - 1)) >> CTB_LOG2);

  // Blocks of 8x8 in the last CTU column and row, 1 to 8
  always_comb begin
    logic [2:0] width8;
    logic [2:0] height8;
    width8 = 3'((i_cfg.pic_w + PIC_DIM_W'(7)) >> 3);
    height8 = 3'((i_cfg.pic_h + PIC_DIM_W'(7)) >> 3);
    last_width8 = (width8 == '0) ? EIGHTHS_W'(8) : EIGHTHS_W'(width8);
    last_height8 = (height8 == '0) ? EIGHTHS_W'(8) : EIGHTHS_W'(height8);
  end

  // Reserves by CTU class. The shadow set is steady through the frame.
  always_ff @(posedge i_clk) begin
    reserve_r[CLASS_FULL] <= reserve_bits(
        EIGHTHS_W'(8), EIGHTHS_W'(8), i_cfg.sao_luma, i_cfg.sao_chroma, limit_on
    );
    reserve_r[CLASS_RIGHT] <= reserve_bits(
        last_width8, EIGHTHS_W'(8), i_cfg.sao_luma, i_cfg.sao_chroma, limit_on
    );
    reserve_r[CLASS_BOTTOM] <= reserve_bits(
        EIGHTHS_W'(8), last_height8, i_cfg.sao_luma, i_cfg.sao_chroma, limit_on
    );
    reserve_r[CLASS_CORNER] <= reserve_bits(
        last_width8, last_height8, i_cfg.sao_luma, i_cfg.sao_chroma, limit_on
    );
  end

  function automatic logic [1:0] ctu_class(input logic [CTU_COORD_W:0] x,
                                           input logic [CTU_COORD_W:0] y);
    return {y == ctu_rows - 1'b1, x == ctu_cols - 1'b1};
  endfunction

  // ------------------------------------------------------------------
  // Frame walk: reserves and slice headers of every CTU
  // ------------------------------------------------------------------
  logic                 walk_busy_r;
  logic [CTU_COORD_W:0] walk_x_r;
  logic [CTU_COORD_W:0] walk_y_r;
  logic [  COUNT_W-1:0] walk_slice_r;
  logic [    SUM_W-1:0] future_total_r;
  logic                 walk_last;
  logic                 walk_slice_start;
  logic [RESERVE_W-1:0] walk_reserve;

  assign walk_last = (walk_x_r == ctu_cols - 1'b1) && (walk_y_r == ctu_rows - 1'b1);
  assign walk_slice_start = walk_slice_r == '0;
  assign walk_reserve = reserve_r[ctu_class(walk_x_r, walk_y_r)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= 1'b0;
    end else if (i_abort) begin
      walk_busy_r <= 1'b0;
    end else if (i_frame_start) begin
      walk_busy_r <= 1'b1;
    end else if (walk_busy_r && walk_last) begin
      walk_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      walk_x_r       <= '0;
      walk_y_r       <= '0;
      walk_slice_r   <= '0;
      future_total_r <= '0;
    end else if (walk_busy_r) begin
      future_total_r <= future_total_r + SUM_W'(scaled_reserve(
          walk_reserve
      )) + (walk_slice_start ? SUM_W'(SLICE_START_BITS) : '0);

      if (i_cfg.slice_ctus != '0 && walk_slice_r + 1'b1 == COUNT_W'(i_cfg.slice_ctus)) begin
        walk_slice_r <= '0;
      end else begin
        walk_slice_r <= walk_slice_r + 1'b1;
      end

      if (walk_x_r == ctu_cols - 1'b1) begin
        walk_x_r <= '0;
        walk_y_r <= walk_y_r + 1'b1;
      end else begin
        walk_x_r <= walk_x_r + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------
  // Bounds of the CTUs in flight
  // ------------------------------------------------------------------
  logic [COUNT_W-1:0] bounds_r;
  logic [       31:0] bound_last_r;
  logic [  SUM_W-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounds_r     <= '0;
      bound_last_r <= '0;
      in_flight_r  <= '0;
    end else if (i_frame_start || i_abort) begin
      bounds_r     <= '0;
      bound_last_r <= '0;
      in_flight_r  <= '0;
    end else if (i_bound_valid) begin
      bounds_r     <= bounds_r + 1'b1;
      bound_last_r <= i_bound;
      in_flight_r  <= add_sat(bound_last_r, i_bound);
    end
  end

  // ------------------------------------------------------------------
  // Room of one CTU
  // ------------------------------------------------------------------
  room_state_e                       state_r;
  logic        [         STEP_W-1:0] step_r;
  logic        [      RESERVE_W-1:0] reserve_ctu_r;
  logic                              first_r;
  logic        [          SUM_W-1:0] coded_r;
  logic        [        COUNT_W-1:0] addr_r;
  logic        [          SUM_W-1:0] seen_total_r;
  logic        [                2:0] starts_r;
  logic signed [         ROOM_W-1:0] room_r;
  logic                              room_small_r;
  logic                              room_large_r;
  logic        [THIRD_PRODUCT_W-1:0] product_r;
  logic                              done_r;
  logic        [               31:0] allowance_r;
  logic                              minimal_r;
  logic                              ready;

  // The bound of the CTU before, and the walk, must be in
  assign ready = !walk_busy_r && (bounds_r >= addr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= R_IDLE;
      step_r  <= '0;
    end else if (i_frame_start || i_abort) begin
      state_r <= R_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        R_IDLE: begin
          step_r <= '0;
          if (i_start) begin
            state_r <= i_checked ? R_WAIT : R_STEP;
          end
        end
        R_WAIT: begin
          if (ready) begin
            state_r <= R_STEP;
          end
        end
        R_STEP: begin
          step_r <= step_r + 1'b1;
          if (!i_checked || step_r == STEP_W'(7)) begin
            state_r <= R_IDLE;
          end
        end
        default: state_r <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == R_IDLE && i_start) begin
      addr_r        <= COUNT_W'(i_addr);
      first_r       <= i_first_in_slice;
      coded_r       <= i_coded_bits;
      reserve_ctu_r <= reserve_r[ctu_class((CTU_COORD_W+1)'(i_x), (CTU_COORD_W+1)'(i_y))];
    end
  end

  // Reserves and slice starts seen so far in the pass, CTU k included, and the slice
  // starts of CTUs k - 2 to k
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_total_r <= '0;
      starts_r     <= '0;
    end else if (i_frame_start || i_abort) begin
      seen_total_r <= '0;
      starts_r     <= '0;
    end else if (state_r == R_STEP && i_checked && step_r == '0) begin
      seen_total_r <= seen_total_r + SUM_W'(scaled_reserve(
          reserve_ctu_r
      )) + (first_r ? SUM_W'(SLICE_START_BITS) : '0);
      starts_r <= {starts_r[1:0], first_r};
    end
  end

  logic [1:0] window_starts;

  assign window_starts = 2'(starts_r[0]) + 2'(starts_r[1]) + 2'(starts_r[2]);

  // V = C - 8 PS - Q(n) - bounds in flight - slices from n on - reserves after k
  always_ff @(posedge i_clk) begin
    if (state_r == R_STEP && !i_checked) begin
      minimal_r <= 1'b0;
    end else if (state_r == R_STEP) begin
      case (step_r)
        3'd0: room_r <= $signed(ROOM_W'(i_cfg.cap_bits)) - $signed(ROOM_W'(i_header_bits));
        3'd1: room_r <= room_r - $signed(ROOM_W'(coded_r)) - $signed(ROOM_W'(in_flight_r));
        3'd2: room_r <= room_r - $signed(ROOM_W'(future_total_r)) + $signed(ROOM_W'(seen_total_r));
        3'd3: room_r <= room_r - $signed(ROOM_W'(SLICE_START_BITS) * ROOM_W'(window_starts));
        3'd4: begin
          room_small_r <= room_r <= 0;
          room_large_r <= (room_r <<< 1) >= ctu_limit + (ctu_limit <<< 1);
          minimal_r    <= (room_r <<< 1) < $signed(ROOM_W'(reserve_ctu_r) * ROOM_W'(3));
        end
        3'd5:
        product_r <= THIRD_PRODUCT_W'($unsigned(
            QUOTIENT_W'(room_r <<< 1)
        )) * THIRD_PRODUCT_W'(THIRD);
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= (state_r == R_STEP) && (!i_checked || step_r == STEP_W'(7));
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == R_STEP && !i_checked) begin
      allowance_r <= 32'(ctu_limit);
    end else if (state_r == R_STEP && step_r == STEP_W'(6)) begin
      if (room_small_r) begin
        allowance_r <= '0;
      end else if (room_large_r) begin
        allowance_r <= 32'(ctu_limit);
      end else begin
        allowance_r <= 32'(product_r >> THIRD_SHIFT);
      end
    end
  end

  assign o_done = done_r;
  assign o_allowance = allowance_r;
  assign o_minimal = minimal_r;
  // A CTU waiting for its bound needs no clock, because the bound wakes jr_rc at the top level
  assign o_idle = !walk_busy_r && (state_r == R_IDLE || (state_r == R_WAIT && !ready)) && !done_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == R_IDLE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_frame_start || i_abort)
    state_r == R_STEP && i_checked |-> bounds_r == addr_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == R_STEP && i_checked && step_r == STEP_W'(5) && !room_small_r && !room_large_r
        |-> (room_r <<< 1) < (ROOM_W'(1) <<< QUOTIENT_W));
`endif
endmodule
