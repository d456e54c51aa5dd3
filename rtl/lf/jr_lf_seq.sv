// Deblocking edge segments of the loop filter window
//
// The window is walked one four-line edge segment per cycle, in the order
// luma vertical, chroma vertical (Cb, Cr), luma horizontal, chroma
// horizontal. For each segment we give, one cycle later, the work buffer
// locations of its two blocks, the QpY of both sides and whether it is
// filtered at all. The QpY line of the CTU row above and the left CTU's last
// column are kept here, because the recon buffer slots they came from are
// reused.
module jr_lf_seq
  import jr_pkg::*;
  import jr_lf_pkg::*;
#(
    parameter  int MAX_PIC_WIDTH = 4096,
    localparam int QLINE_IDX_W   = $clog2(MAX_PIC_WIDTH / CTB_SIZE)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_accept,
    input logic [QLINE_IDX_W-1:0]           i_accept_x,
    input logic [QLINE_IDX_W-1:0]           i_ctu_x,
    input logic                             i_restart,
    input logic                             i_run,
    input logic                             i_capture,
    input logic                             i_first_col,
    input logic                             i_first_row,
    input logic                             i_last_col,
    input logic [  PIC_DIM_W-1:0]           i_rem_w,
    input logic [  PIC_DIM_W-1:0]           i_rem_h,
    input logic [           63:0][QP_W-1:0] i_qpy_map,
    input logic [          255:0][     1:0] i_edge_map,

    output logic               o_enable,
    output logic               o_last,
    output logic               o_vertical,
    output logic               o_chroma,
    output logic               o_cr,
    output logic               o_p_bank,
    output logic [WORK_AW-1:0] o_p_addr,
    output logic [WORK_AW-1:0] o_q_addr,
    output logic [   QP_W-1:0] o_qp_p,
    output logic [   QP_W-1:0] o_qp_q
);

  localparam int QLINE_GROUPS = 1 << QLINE_IDX_W;

  // Neighbour side data
  logic [QLINE_GROUPS-1:0][7:0][QP_W-1:0] qline_r;
  logic [7:0][QP_W-1:0] above_qp_r;
  logic [QP_W-1:0] above_left_qp_r;
  logic [7:0][QP_W-1:0] left_qp_r;
  logic [15:0] left_top_luma_r;
  logic [15:0] left_top_chroma_r;

  // Segment counters
  jr_lf_pass_e pass_r;
  logic chroma_comp_r;
  logic [BLK_IDX_W-1:0] outer_r;
  logic [2:0] inner_r;
  logic [BLK_IDX_W-1:0] seg_outer_last;
  logic [2:0] seg_inner_last;
  logic [BLK_IDX_W-1:0] p_bx;
  logic [BLK_IDX_W-1:0] p_by;
  logic [BLK_IDX_W-1:0] q_bx;
  logic [BLK_IDX_W-1:0] q_by;
  logic seg_edge;
  logic q_bank;
  logic seg_enable;
  logic seg_vertical;
  logic seg_chroma;
  logic seg_p_bank;
  logic [WORK_AW-1:0] seg_p_addr;
  logic [WORK_AW-1:0] seg_q_addr;
  logic [QP_W-1:0] seg_qp_p;
  logic [QP_W-1:0] seg_qp_q;

  // Neighbour QpY and TU edges. The above-left QpY comes from the previous
  // CTU's copy of its above entries, because the QpY line entry itself is
  // replaced as soon as that CTU has been filtered.
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      above_left_qp_r <= above_qp_r[7];
      above_qp_r <= qline_r[i_accept_x];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qline_r <= '0;
    end else if (i_capture) begin
      for (int i = 0; i < 8; i++) begin
        qline_r[i_ctu_x][i] <= i_qpy_map[56+i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_capture) begin
      for (int i = 0; i < 8; i++) begin
        left_qp_r[i] <= i_qpy_map[i*8+7];
      end
      for (int i = 0; i < 16; i++) begin
        left_top_luma_r[i]   <= i_edge_map[i*16+15][1];
        left_top_chroma_r[i] <= i_edge_map[i*16+14][1];
      end
    end
  end

  // Filter sequence: luma vertical, chroma vertical, luma horizontal, chroma
  // horizontal. Every pass walks all its segments at one per cycle, so a
  // block is read in the next pass long after its last write.
  assign seg_outer_last = (pass_r == PASS_LUMA_V || pass_r == PASS_LUMA_H) ? BLK_IDX_W'(16) :
      BLK_IDX_W'(8);
  assign seg_inner_last = (pass_r == PASS_LUMA_V || pass_r == PASS_LUMA_H) ? 3'd7 : 3'd3;
  assign o_last = i_run && pass_r == PASS_CHROMA_H && chroma_comp_r &&
      outer_r == seg_outer_last && inner_r == seg_inner_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= PASS_LUMA_V;
      chroma_comp_r <= 1'b0;
      outer_r <= BLK_IDX_W'(1);
      inner_r <= '0;
    end else if (i_restart) begin
      pass_r <= PASS_LUMA_V;
      chroma_comp_r <= 1'b0;
      outer_r <= BLK_IDX_W'(1);
      inner_r <= '0;
    end else if (i_run) begin
      inner_r <= inner_r + 3'd1;
      if (inner_r == seg_inner_last) begin
        inner_r <= '0;
        outer_r <= outer_r + 1'b1;
        if (outer_r == seg_outer_last) begin
          case (pass_r)
            PASS_LUMA_V: begin
              pass_r  <= PASS_CHROMA_V;
              outer_r <= BLK_IDX_W'(1);
            end
            PASS_CHROMA_V: begin
              chroma_comp_r <= !chroma_comp_r;
              outer_r <= chroma_comp_r ? '0 : BLK_IDX_W'(1);
              if (chroma_comp_r) begin
                pass_r <= PASS_LUMA_H;
              end
            end
            PASS_LUMA_H: begin
              pass_r  <= PASS_CHROMA_H;
              outer_r <= '0;
            end
            default: begin
              chroma_comp_r <= !chroma_comp_r;
              outer_r <= '0;
            end
          endcase
        end
      end
    end
  end

  // Segment blocks, QpY and TU edge
  always_comb begin
    logic [WORK_AW:0] p_loc;
    logic [WORK_AW:0] q_loc;
    logic [2:0] k;
    logic [BLK_IDX_W-1:0] o;
    logic [1:0] comp;
    logic in_picture;
    logic open;
    k = inner_r;
    o = outer_r;
    seg_vertical = (pass_r == PASS_LUMA_V) || (pass_r == PASS_CHROMA_V);
    seg_chroma = (pass_r == PASS_CHROMA_V) || (pass_r == PASS_CHROMA_H);
    comp = !seg_chroma ? COMP_Y : (chroma_comp_r ? COMP_CR : COMP_CB);
    if (seg_vertical) begin
      p_bx = BLK_IDX_W'({k, 1'b0});
      q_bx = BLK_IDX_W'({k, 1'b1});
      p_by = o;
      q_by = o;
    end else begin
      p_bx = o;
      q_bx = o;
      p_by = BLK_IDX_W'({k, 1'b0});
      q_by = BLK_IDX_W'({k, 1'b1});
    end
    p_loc = work_loc(comp, p_bx, p_by);
    q_loc = work_loc(comp, q_bx, q_by);
    seg_p_bank = p_loc[WORK_AW];
    q_bank = q_loc[WORK_AW];
    seg_p_addr = p_loc[WORK_AW-1:0];
    seg_q_addr = q_loc[WORK_AW-1:0];

    seg_qp_p = '0;
    seg_qp_q = '0;
    seg_edge = 1'b0;
    in_picture = 1'b0;
    open = 1'b0;
    case (pass_r)
      PASS_LUMA_V: begin
        open = k != '0 || !i_first_col;
        in_picture = PIC_DIM_W'({k, 3'b000}) < i_rem_w && PIC_DIM_W'({o - 1'b1, 2'b00}) < i_rem_h;
        seg_edge = (k == '0) || i_edge_map[{o[3:0]-4'd1, k, 1'b0}][0];
        seg_qp_p = (k == '0) ? left_qp_r[3'((o-1'b1)>>1)] : i_qpy_map[{3'((o-1'b1)>>1), k-3'd1}];
        seg_qp_q = i_qpy_map[{3'((o-1'b1)>>1), k}];
      end
      PASS_CHROMA_V: begin
        open = k != '0 || !i_first_col;
        in_picture = PIC_DIM_W'({k, 4'b0000}) < i_rem_w && PIC_DIM_W'({o - 1'b1, 3'b000}) < i_rem_h;
        seg_edge = (k == '0) || i_edge_map[{3'(o-1'b1), 1'b0, k[1:0], 2'b00}][0];
        seg_qp_p = (k == '0) ? left_qp_r[3'(o-1'b1)] : i_qpy_map[{3'(o-1'b1), k[1:0], 1'b0}-6'd1];
        seg_qp_q = i_qpy_map[{3'(o-1'b1), k[1:0], 1'b0}];
      end
      PASS_LUMA_H: begin
        open = (k != '0 || !i_first_row) && (o != '0 || !i_first_col) &&
            (o != BLK_IDX_W'(16) || i_last_col);
        in_picture = PIC_DIM_W'({k, 3'b000}) < i_rem_h && (o == '0 || PIC_DIM_W'({o - 1'b1, 2'b00}) < i_rem_w);
        if (k == '0) begin
          seg_edge = 1'b1;
          seg_qp_p = (o == '0) ? above_left_qp_r : above_qp_r[3'((o-1'b1)>>1)];
        end else begin
          seg_edge = (o == '0) ? left_top_luma_r[{k, 1'b0}] : i_edge_map[{k, 1'b0, 4'(o-1'b1)}][1];
          seg_qp_p = (o == '0) ? left_qp_r[k-3'd1] : i_qpy_map[{k-3'd1, 3'((o-1'b1)>>1)}];
        end
        seg_qp_q = (o == '0) ? left_qp_r[k] : i_qpy_map[{k, 3'((o-1'b1)>>1)}];
      end
      default: begin
        open = (k != '0 || !i_first_row) && (o != '0 || !i_first_col) &&
            (o != BLK_IDX_W'(8) || i_last_col);
        in_picture = PIC_DIM_W'({k, 4'b0000}) < i_rem_h && (o == '0 || PIC_DIM_W'({o - 1'b1, 3'b000}) < i_rem_w);
        if (k == '0) begin
          seg_edge = 1'b1;
          seg_qp_p = (o == '0) ? above_left_qp_r : above_qp_r[3'(o-1'b1)];
        end else begin
          seg_edge = (o == '0) ? left_top_chroma_r[{k[1:0], 2'b00}] :
              i_edge_map[{k[1:0], 2'b00, 3'(o - 1'b1), 1'b0}][1];
          seg_qp_p = (o == '0) ? left_qp_r[{k[1:0], 1'b0} - 3'd1] :
              i_qpy_map[{{k[1:0], 1'b0} - 3'd1, 3'(o - 1'b1)}];
        end
        seg_qp_q = (o == '0) ? left_qp_r[{k[1:0], 1'b0}] : i_qpy_map[{k[1:0], 1'b0, 3'(o-1'b1)}];
      end
    endcase
    seg_enable = i_run && open && in_picture && seg_edge;
  end

  // Segment register, so the work buffer addresses leave from flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_enable <= 1'b0;
    end else begin
      o_enable <= seg_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_enable) begin
      o_vertical <= seg_vertical;
      o_chroma <= seg_chroma;
      o_cr <= chroma_comp_r;
      o_p_bank <= seg_p_bank;
      o_p_addr <= seg_p_addr;
      o_q_addr <= seg_q_addr;
      o_qp_p <= seg_qp_p;
      o_qp_q <= seg_qp_q;
    end
  end

`ifndef SYNTHESIS
  a_pair_across_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seg_enable |-> seg_p_bank != q_bank);
  a_run_after_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_run && i_restart));
`endif
endmodule
