// PU picker of the decision pass. Each level walks its PUs in its issue order with one
// cursor per quadrant, so a quadrant whose PUs are ready need not wait for the last
// PUs of the quadrant before it. A cursor's PU is ready once the PUs of its level that
// it reads and its four children are decided, and we offer the ready PU of the earliest
// quadrant, the smaller level on a tie, while fewer PUs are in flight than jr_recon_sd
// has contexts.
module jr_rdo_pick
  import jr_rdo_pkg::*;
  import jr_rdo_dec_pkg::*;
  import jr_rdo_order_pkg::*;
  import jr_pred_pkg::SD_CONTEXTS;
(
    input logic i_clk,
    input logic i_rst_n,

    // CTU setup
    input logic       i_start,
    input logic [3:0] i_lim8_x,
    input logic [3:0] i_lim8_y,

    // Next PU
    output logic       o_ready,
    output logic [1:0] o_level,
    output logic [7:0] o_pu,
    output logic [1:0] o_ctx,
    input  logic       i_take,

    // Edges of a decided PU written, in the order the PUs were taken
    input logic i_sd_done,

    // Quadrant progress for the chroma walk
    input  logic [1:0] i_chroma_next,
    output logic       o_chroma_due,
    output logic       o_luma_end
);

  // Issue order of each level
  function automatic logic [7:0] order_at(input logic [2:0] level, input logic [7:0] index);
    case (level)
      3'(LVL_4):  return ORDER4[index[7:0]];
      3'(LVL_8):  return ORDER8[index[5:0]];
      3'(LVL_16): return ORDER16[index[3:0]];
      default:    return ORDER32[index[1:0]];
    endcase
  endfunction

  // PUs of one quadrant of a level, the stretch of its issue order that the cursor walks
  function automatic logic [6:0] quadrant_total(input logic [2:0] level);
    return 7'd64 >> (2 * level);
  endfunction

  // A PU is ready when every PU of its level that it reads is decided. Neighbours that
  // z-scan decides later, or that are not evaluated because they cross the picture
  // edge, are unavailable and never waited for.
  function automatic logic neighbours_decided(input logic [2:0] level, input logic [7:0] z,
                                              input logic [255:0] decided, input logic [3:0] lim_x,
                                              input logic [3:0] lim_y);
    logic [4:0] side;
    logic [4:0] x;
    logic [4:0] y;
    logic [4:0] nx;
    logic [4:0] ny;
    logic [7:0] nz;
    logic ok;
    side = 5'd16 >> level;
    x = {1'b0, x4_of(z)};
    y = {1'b0, y4_of(z)};
    ok = 1'b1;
    for (int n = 0; n < 5; n++) begin
      case (n)
        0: begin
          nx = x - 5'd1;
          ny = y;
        end
        1: begin
          nx = x;
          ny = y - 5'd1;
        end
        2: begin
          nx = x - 5'd1;
          ny = y - 5'd1;
        end
        3: begin
          nx = x + 5'd1;
          ny = y - 5'd1;
        end
        default: begin
          nx = x - 5'd1;
          ny = y + 5'd1;
        end
      endcase
      nz = zorder16(nx[3:0], ny[3:0]);
      // Coordinates below zero wrap past the side and fall out here
      if (nx < side && ny < side && nz < z && pu_inside_of(
              level, nz, lim_x, lim_y
          ) && !decided[nz]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Level scoreboards and cursors
  logic [255:0] decided4_r;
  logic [63:0] decided8_r;
  logic [15:0] decided16_r;
  logic [3:0] decided32_r;
  logic [3:0][3:0][6:0] cursor_r;
  logic [3:0][3:0][7:0] cursor_pu;
  logic [3:0][3:0] cursor_end;
  logic [3:0][3:0] cursor_inside;
  logic [3:0][3:0] cursor_ready;
  logic [3:0][3:0] ready_r;
  logic [3:0][3:0] cursor_skip;
  logic [3:0][3:0] cursor_take;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      for (int q = 0; q < 4; q++) begin
        logic [255:0] same;
        logic children;
        logic [7:0] index;
        index = 8'(q * (64 >> (2 * l))) + 8'(cursor_r[l][q]);
        cursor_pu[l][q] = order_at(3'(l), index);
        cursor_end[l][q] = (cursor_r[l][q] == quadrant_total(3'(l)));
        cursor_inside[l][q] = pu_inside_of(3'(l), cursor_pu[l][q], i_lim8_x, i_lim8_y);
        case (l)
          0: begin
            same = decided4_r;
            children = 1'b1;
          end
          1: begin
            same = 256'(decided8_r);
            children = &decided4_r[{cursor_pu[l][q][5:0], 2'b00}+:4];
          end
          2: begin
            same = 256'(decided16_r);
            children = &decided8_r[{cursor_pu[l][q][3:0], 2'b00}+:4];
          end
          default: begin
            same = 256'(decided32_r);
            children = &decided16_r[{cursor_pu[l][q][1:0], 2'b00}+:4];
          end
        endcase
        cursor_ready[l][q] = !cursor_end[l][q] && cursor_inside[l][q] && children &&
            neighbours_decided(3'(l), cursor_pu[l][q], same, i_lim8_x, i_lim8_y);
        cursor_skip[l][q] = !cursor_end[l][q] && !cursor_inside[l][q];
      end
    end
  end

  // Decided PUs come back in issue order, so a short queue names them
  localparam int FLIGHT_W = 2;

  // The queue has four entries so that its wrapping pointers never pass its end
  logic [3:0][2:0] flight_level_r;
  logic [3:0][7:0] flight_pu_r;
  logic [1:0] flight_wr_r;
  logic [1:0] flight_rd_r;
  logic [FLIGHT_W-1:0] flight_count_r;
  logic [1:0] ctx_next_r;

  // Pick between PUs: the ready PU of the earliest quadrant, the smaller level on a tie
  logic pick_any;
  logic [1:0] pick_level;
  logic [1:0] pick_quad;

  always_comb begin
    pick_any   = 1'b0;
    pick_level = '0;
    pick_quad  = '0;
    for (int q = 3; q >= 0; q--) begin
      for (int l = 3; l >= 0; l--) begin
        if (ready_r[l][q]) begin
          pick_any   = 1'b1;
          pick_level = 2'(l);
          pick_quad  = 2'(q);
        end
      end
    end
    if (flight_count_r == FLIGHT_W'(SD_CONTEXTS)) pick_any = 1'b0;
  end

  // Every level has left the quadrant whose chroma is next
  always_comb begin
    o_chroma_due = (i_chroma_next != 2'd3);
    o_luma_end   = &cursor_end;
    for (int l = 0; l < 4; l++) begin
      for (int q = 0; q < 4; q++) begin
        if (!cursor_end[l][q] && 2'(q) <= i_chroma_next) o_chroma_due = 1'b0;
      end
    end
  end

  // Cursors: a PU outside the picture is passed over, a picked PU leaves its cursor
  always_comb begin
    cursor_take = '0;
    cursor_take[pick_level][pick_quad] = i_take;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cursor_r <= '0;
      ready_r  <= '0;
    end else begin
      for (int l = 0; l < 4; l++) begin
        for (int q = 0; q < 4; q++) begin
          if (cursor_skip[l][q] || cursor_take[l][q]) cursor_r[l][q] <= cursor_r[l][q] + 1'b1;
          ready_r[l][q] <= cursor_ready[l][q] && !cursor_take[l][q];
        end
      end
    end
  end

  // Scoreboards and the PUs in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      decided4_r     <= '0;
      decided8_r     <= '0;
      decided16_r    <= '0;
      decided32_r    <= '0;
      flight_count_r <= '0;
      ctx_next_r     <= '0;
      flight_wr_r    <= '0;
      flight_rd_r    <= '0;
    end else begin
      if (i_take) begin
        flight_level_r[flight_wr_r] <= 3'(pick_level);
        flight_pu_r[flight_wr_r]    <= cursor_pu[pick_level][pick_quad];
        flight_wr_r <= flight_wr_r + 1'b1;
        ctx_next_r <= (ctx_next_r == 2'(SD_CONTEXTS - 1)) ? '0 : ctx_next_r + 1'b1;
      end
      if (i_sd_done) begin
        case (flight_level_r[flight_rd_r])
          3'(LVL_4): decided4_r[flight_pu_r[flight_rd_r]] <= 1'b1;
          3'(LVL_8): decided8_r[flight_pu_r[flight_rd_r][5:0]] <= 1'b1;
          3'(LVL_16): decided16_r[flight_pu_r[flight_rd_r][3:0]] <= 1'b1;
          default: decided32_r[flight_pu_r[flight_rd_r][1:0]] <= 1'b1;
        endcase
        flight_rd_r <= flight_rd_r + 1'b1;
      end
      if (i_take != i_sd_done) begin
        flight_count_r <= i_take ? flight_count_r + 1'b1 : flight_count_r - 1'b1;
      end
    end
  end

  assign o_ready = pick_any;
  assign o_level = pick_level;
  assign o_pu    = cursor_pu[pick_level][pick_quad];
  assign o_ctx   = ctx_next_r;

`ifndef SYNTHESIS
  a_decided_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sd_done |-> flight_count_r != '0)
  else $error("jr_rdo_pick: a PU decided that was not in flight");
  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> pick_any)
  else $error("jr_rdo_pick: PU taken while none was ready");
  a_pu_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && pick_level == 2'(LVL_4) |-> !decided4_r[cursor_pu[0][pick_quad]])
  else $error("jr_rdo_pick: a 4x4 PU issued twice");
`endif
endmodule
