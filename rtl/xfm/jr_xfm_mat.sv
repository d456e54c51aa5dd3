// Four lanes of four dot products of up to 32 taps each, one set per cycle.
// Operands are registered on entry and held while no valid data enters, so
// the multipliers only toggle for real work. A product stage is followed by
// a stage of 8-tap partial sums; the caller adds the four partials together
// with its rounding offset.
module jr_xfm_mat
  import jr_xfm_pkg::*;
#(
    parameter int IN_W   = 16,
    parameter int SIDE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                                   i_valid,
    input logic signed [       3:0][XFM_TAPS-1:0][      IN_W-1:0] i_data,
    input logic signed [       3:0][XFM_TAPS-1:0][XFM_COEF_W-1:0] i_coef,
    input logic        [SIDE_W-1:0]                               i_side,

    output logic                                                               o_valid,
    output logic signed [       3:0][3:0][XFM_TAPS/8-1:0][IN_W+XFM_COEF_W+2:0] o_part,
    output logic        [SIDE_W-1:0]                                           o_side,
    output logic                                                               o_busy
);
  localparam int PROD_W = IN_W + XFM_COEF_W;
  localparam int PART_W = IN_W + XFM_COEF_W + 3;
  localparam int PARTS = XFM_TAPS / 8;

  logic                                                               op_valid_r;
  logic signed [       3:0][XFM_TAPS-1:0][      IN_W-1:0]             data_r;
  logic signed [       3:0][XFM_TAPS-1:0][XFM_COEF_W-1:0]             coef_r;
  logic        [SIDE_W-1:0]                                           op_side_r;

  logic                                                               prod_valid_r;
  logic signed [       3:0][         3:0][  XFM_TAPS-1:0][PROD_W-1:0] prod_nxt;
  logic signed [       3:0][         3:0][  XFM_TAPS-1:0][PROD_W-1:0] prod_r;
  logic        [SIDE_W-1:0]                                           prod_side_r;

  logic                                                               part_valid_r;
  logic signed [       3:0][         3:0][     PARTS-1:0][PART_W-1:0] part_nxt;
  logic signed [       3:0][         3:0][     PARTS-1:0][PART_W-1:0] part_r;
  logic        [SIDE_W-1:0]                                           part_side_r;


  // Operand registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      data_r    <= i_data;
      coef_r    <= i_coef;
      op_side_r <= i_side;
    end
  end

  // Products
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      for (int out = 0; out < 4; out++) begin
        for (int tap = 0; tap < XFM_TAPS; tap++) begin
          prod_nxt[lane][out][tap] = PROD_W'($signed(data_r[lane][tap])) *
              PROD_W'($signed(coef_r[out][tap]));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= op_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid_r) begin
      prod_r      <= prod_nxt;
      prod_side_r <= op_side_r;
    end
  end

  // Partial sums of eight taps
  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      for (int out = 0; out < 4; out++) begin
        for (int part = 0; part < PARTS; part++) begin
          part_nxt[lane][out][part] = '0;
          for (int tap = 0; tap < 8; tap++) begin
            part_nxt[lane][out][part] = part_nxt[lane][out][part] +
                PART_W'($signed(prod_r[lane][out][part*8+tap]));
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      part_r      <= part_nxt;
      part_side_r <= prod_side_r;
    end
  end

  assign o_valid = part_valid_r;
  assign o_part  = part_r;
  assign o_side  = part_side_r;
  assign o_busy  = op_valid_r || prod_valid_r || part_valid_r;

endmodule
