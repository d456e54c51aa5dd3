// Four lanes of four dot products per cycle: a product stage, then 8-tap
// partial sums that the caller adds up with its rounding offset. Each output
// slot has its own tap count, so the forward passes can feed a slot just the
// butterfly part its frequency needs; with SHARED all slots take the lane's
// 32 operands. Operands are registered on entry and held while idle, unless
// OPERAND_REG is cleared for a caller whose operands come from a RAM.
// Without PART_REG the partial sums go straight to the caller's final sum,
// for a lane whose slots have at most eight taps and so one part each.
module jr_xfm_mat
  import jr_xfm_pkg::*;
#(
    parameter int IN_W = 16,
    parameter int SIDE_W = 1,
    parameter bit SHARED = 1'b1,
    parameter bit OPERAND_REG = 1'b1,
    parameter bit PART_REG = 1'b1,
    parameter int TAPS0 = 32,
    parameter int TAPS1 = 32,
    parameter int TAPS2 = 32,
    parameter int TAPS3 = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                             i_valid,
    input logic signed [       3:0][         3:0][  XFM_TAPS-1:0][IN_W-1:0] i_data,
    input logic signed [       3:0][XFM_TAPS-1:0][XFM_COEF_W-1:0]           i_coef,
    input logic        [SIDE_W-1:0]                                         i_side,

    output logic                                                               o_valid,
    output logic signed [       3:0][3:0][XFM_TAPS/8-1:0][IN_W+XFM_COEF_W+2:0] o_part,
    output logic        [SIDE_W-1:0]                                           o_side,
    output logic                                                               o_busy
);
  localparam int PROD_W = IN_W + XFM_COEF_W;
  localparam int PART_W = IN_W + XFM_COEF_W + 3;
  localparam int PARTS = XFM_TAPS / 8;

  function automatic int slot_taps(input int slot);
    case (slot)
      0: return TAPS0;
      1: return TAPS1;
      2: return TAPS2;
      default: return TAPS3;
    endcase
  endfunction

  logic              op_valid;
  logic [SIDE_W-1:0] op_side;
  logic              prod_valid_r;
  logic [SIDE_W-1:0] prod_side_r;
  logic              part_valid;
  logic [SIDE_W-1:0] part_side;

  if (OPERAND_REG) begin : g_op_reg
    logic              op_valid_r;
    logic [SIDE_W-1:0] op_side_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        op_valid_r <= 1'b0;
      end else begin
        op_valid_r <= i_valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        op_side_r <= i_side;
      end
    end

    assign op_valid = op_valid_r;
    assign op_side  = op_side_r;
  end else begin : g_op_wire
    assign op_valid = i_valid;
    assign op_side  = i_side;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid) begin
      prod_side_r <= op_side;
    end
  end

  if (PART_REG) begin : g_part_reg
    logic              part_valid_r;
    logic [SIDE_W-1:0] part_side_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        part_valid_r <= 1'b0;
      end else begin
        part_valid_r <= prod_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (prod_valid_r) begin
        part_side_r <= prod_side_r;
      end
    end

    assign part_valid = part_valid_r;
    assign part_side  = part_side_r;
  end else begin : g_part_wire
    assign part_valid = prod_valid_r;
    assign part_side  = prod_side_r;
  end

  // Operands shared by the four slots
  if (SHARED) begin : g_shared
    logic signed [3:0][XFM_TAPS-1:0][IN_W-1:0] shared;

    if (OPERAND_REG) begin : g_reg
      logic signed [3:0][XFM_TAPS-1:0][IN_W-1:0] shared_r;

      always_ff @(posedge i_clk) begin
        if (i_valid) begin
          for (int lane = 0; lane < 4; lane++) begin
            shared_r[lane] <= i_data[lane][0];
          end
        end
      end

      assign shared = shared_r;
    end else begin : g_wire
      always_comb begin
        for (int lane = 0; lane < 4; lane++) begin
          shared[lane] = i_data[lane][0];
        end
      end
    end
  end

  for (genvar out = 0; out < 4; out++) begin : g_slot
    localparam int TAPS = slot_taps(out);
    localparam int NPART = (TAPS + 7) / 8;

    logic signed [     3:0][      TAPS-1:0][  IN_W-1:0] data;
    logic signed [TAPS-1:0][XFM_COEF_W-1:0]             coef;
    logic signed [     3:0][      TAPS-1:0][PROD_W-1:0] prod_nxt;
    logic signed [     3:0][      TAPS-1:0][PROD_W-1:0] prod_r;
    logic signed [     3:0][     NPART-1:0][PART_W-1:0] part_nxt;
    logic signed [     3:0][     NPART-1:0][PART_W-1:0] part_sum;

    // Operand registers
    if (OPERAND_REG) begin : g_coef
      logic signed [TAPS-1:0][XFM_COEF_W-1:0] coef_r;

      always_ff @(posedge i_clk) begin
        if (i_valid) begin
          for (int tap = 0; tap < TAPS; tap++) begin
            coef_r[tap] <= i_coef[out][tap];
          end
        end
      end

      assign coef = coef_r;
    end else begin : g_coef
      always_comb begin
        for (int tap = 0; tap < TAPS; tap++) begin
          coef[tap] = i_coef[out][tap];
        end
      end
    end

    if (SHARED) begin : g_data
      always_comb begin
        for (int lane = 0; lane < 4; lane++) begin
          for (int tap = 0; tap < TAPS; tap++) begin
            data[lane][tap] = g_shared.shared[lane][tap];
          end
        end
      end
    end else if (OPERAND_REG) begin : g_data
      logic signed [3:0][TAPS-1:0][IN_W-1:0] data_r;

      always_ff @(posedge i_clk) begin
        if (i_valid) begin
          for (int lane = 0; lane < 4; lane++) begin
            for (int tap = 0; tap < TAPS; tap++) begin
              data_r[lane][tap] <= i_data[lane][out][tap];
            end
          end
        end
      end

      assign data = data_r;
    end else begin : g_data
      always_comb begin
        for (int lane = 0; lane < 4; lane++) begin
          for (int tap = 0; tap < TAPS; tap++) begin
            data[lane][tap] = i_data[lane][out][tap];
          end
        end
      end
    end

    // Products
    always_comb begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int tap = 0; tap < TAPS; tap++) begin
          prod_nxt[lane][tap] = PROD_W'($signed(data[lane][tap])) * PROD_W'($signed(coef[tap]));
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (op_valid) begin
        prod_r <= prod_nxt;
      end
    end

    // Partial sums of eight taps
    always_comb begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int part = 0; part < NPART; part++) begin
          part_nxt[lane][part] = '0;
          for (int tap = part * 8; tap < part * 8 + 8 && tap < TAPS; tap++) begin
            part_nxt[lane][part] = part_nxt[lane][part] + PART_W'($signed(prod_r[lane][tap]));
          end
        end
      end
    end

    if (PART_REG) begin : g_part_reg
      logic signed [3:0][NPART-1:0][PART_W-1:0] part_r;

      always_ff @(posedge i_clk) begin
        if (prod_valid_r) begin
          part_r <= part_nxt;
        end
      end

      assign part_sum = part_r;
    end else begin : g_part_wire
      assign part_sum = part_nxt;
    end

    always_comb begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int part = 0; part < PARTS; part++) begin
          o_part[lane][out][part] = (part < NPART) ? part_sum[lane][part%NPART] : '0;
        end
      end
    end
  end

  assign o_valid = part_valid;
  assign o_side  = part_side;
  assign o_busy  = (OPERAND_REG && op_valid) || prod_valid_r || (PART_REG && part_valid);

  // Slots read only their own taps
  logic unused_operands;
  assign unused_operands = ^{i_data, i_coef};

endmodule
