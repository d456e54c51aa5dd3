// Rough mode decision constants and helpers
package jr_rmd_pkg;

  // Schedule: four levels of 1,024 slots, one 4x4 block and one batch per slot
  localparam int SLOT_W = 12;
  localparam int LEVELS = 4;
  localparam int LANES = 9;
  localparam int BATCHES = 4;
  localparam int MODES = 35;
  localparam int LANE_DIR = 8;

  // Reference line: left column bottom-up, corner at REF_CORNER, top row
  localparam int REF_N = 129;
  localparam int REF_CORNER = 64;
  localparam int REF_IDX_W = 8;
  localparam int REF_UNITS = 33;

  // 4x4-unit coordinates inside the CTU
  localparam int POS_W = 4;

  // SATD of a PU up to 32x32, of the 64x64 PU, and costs
  localparam int SATD_W = 25;
  localparam int SATD64_W = 27;
  localparam int COST_W = 28;
  localparam int COST_ADD_W = 12;

  // Candidate list PU bases per level
  localparam int PU_BASE_8 = 256;
  localparam int PU_BASE_16 = 320;
  localparam int PU_BASE_32 = 336;
  localparam int PU_64 = 340;

  // Pipeline offsets from the gather cycle of a slot
  localparam int STAGE_SELECT = 3;
  localparam int STAGE_ACC = 12;

  // Source tiles committed to the reference stores: a whole 4x4 block, or
  // the bottom-row or right-column tile of a larger PU
  localparam logic [1:0] COMMIT_BLOCK = 2'd0;
  localparam logic [1:0] COMMIT_BOTTOM = 2'd1;
  localparam logic [1:0] COMMIT_RIGHT = 2'd2;

  // Angle magnitude and inverse angle of angular lanes 0 to 7 (H.265 table 8-5)
  function automatic int lane_angle(input int lane);
    case (lane)
      0: return 32;
      1: return 26;
      2: return 21;
      3: return 17;
      4: return 13;
      5: return 9;
      6: return 5;
      default: return 2;
    endcase
  endfunction

  function automatic int lane_inv_angle(input int lane);
    case (lane)
      0: return -256;
      1: return -315;
      2: return -390;
      3: return -482;
      4: return -630;
      5: return -910;
      6: return -1638;
      default: return -4096;
    endcase
  endfunction

  // Mode of a lane in a batch. Lanes 0 to 7 run one angle magnitude in four
  // directions; lane 8 runs horizontal, vertical, planar and DC.
  function automatic logic [jr_pkg::MODE_W-1:0] lane_mode(input int lane, input int batch);
    if (lane == LANE_DIR) begin
      case (batch)
        0: return 6'd10;
        1: return 6'd26;
        2: return 6'd0;
        default: return 6'd1;
      endcase
    end
    case (batch)
      0: return 6'(2 + lane);
      1: return 6'(18 - lane);
      2: return 6'(18 + lane);
      default: return 6'(34 - lane);
    endcase
  endfunction

  // Lane 0 has mode 18 in batches 1 and 2; batch 2 stays idle
  function automatic logic lane_active(input int lane, input int batch);
    return !(lane == 0 && batch == 2);
  endfunction

  // Lane and batch that compute mode m
  function automatic int mode_lane(input int m);
    if (m == 0 || m == 1 || m == 10 || m == 26) return LANE_DIR;
    if (m <= 9) return m - 2;
    if (m <= 18) return 18 - m;
    if (m <= 25) return m - 18;
    return 34 - m;
  endfunction

  function automatic int mode_batch(input int m);
    if (m == 10) return 0;
    if (m == 26) return 1;
    if (m == 0) return 2;
    if (m == 1) return 3;
    if (m <= 9) return 0;
    if (m <= 18) return 1;
    if (m <= 25) return 2;
    return 3;
  endfunction

  // Z-order index of a 4x4 unit and back
  function automatic logic [2*POS_W-1:0] zorder(input logic [POS_W-1:0] x,
                                                input logic [POS_W-1:0] y);
    logic [2*POS_W-1:0] z;
    for (int b = 0; b < POS_W; b++) begin
      z[2*b]   = x[b];
      z[2*b+1] = y[b];
    end
    return z;
  endfunction

  function automatic logic [POS_W-1:0] zorder_x(input logic [2*POS_W-1:0] z);
    logic [POS_W-1:0] x;
    for (int b = 0; b < POS_W; b++) x[b] = z[2*b];
    return x;
  endfunction

  function automatic logic [POS_W-1:0] zorder_y(input logic [2*POS_W-1:0] z);
    logic [POS_W-1:0] y;
    for (int b = 0; b < POS_W; b++) y[b] = z[2*b+1];
    return y;
  endfunction

  // Slot decoding. Level 0 walks the 256 blocks with four batches each.
  // Larger levels walk the 64 8x8 regions, and inside a region the batches
  // with the four 4x4 blocks of each batch in a row, so that the 8x8 Hadamard
  // of one mode has its quarters in consecutive cycles.
  typedef struct packed {
    logic [1:0]       level;
    logic [1:0]       batch;
    logic [1:0]       sub;
    logic [POS_W-1:0] bx;
    logic [POS_W-1:0] by;
    logic [POS_W-1:0] pu_x;
    logic [POS_W-1:0] pu_y;
    logic [8:0]       pu;
    logic             pu_first;
    logic             pu_last;
    logic             region_first;
    logic             region_last;
    logic             satd_out;
  } slot_info_t;

  function automatic slot_info_t slot_decode(input logic [SLOT_W-1:0] slot);
    slot_info_t info;
    logic [9:0] idx;
    logic [5:0] region;
    logic [POS_W-1:0] mask;
    idx = slot[9:0];
    info.level = slot[11:10];
    if (info.level == 2'd0) begin
      info.batch = idx[1:0];
      info.sub = 2'd0;
      info.bx = zorder_x(idx[9:2]);
      info.by = zorder_y(idx[9:2]);
      info.pu = {1'b0, idx[9:2]};
      info.pu_first = (idx[1:0] == 2'd0);
      info.pu_last = (idx[1:0] == 2'd3);
      info.region_first = 1'b1;
      info.region_last = 1'b1;
      info.satd_out = 1'b1;
    end else begin
      region = idx[9:4];
      info.batch = idx[3:2];
      info.sub = idx[1:0];
      info.bx = {region[4], region[2], region[0], idx[0]};
      info.by = {region[5], region[3], region[1], idx[1]};
      info.satd_out = (idx[1:0] == 2'd3);
      case (info.level)
        2'd1: begin
          info.pu = 9'(PU_BASE_8) + 9'(region);
          info.pu_first = (idx[3:0] == 4'd0);
          info.pu_last = (idx[3:0] == 4'hF);
          info.region_first = 1'b1;
          info.region_last = 1'b1;
        end
        2'd2: begin
          info.pu = 9'(PU_BASE_16) + 9'(region[5:2]);
          info.pu_first = (idx[5:0] == 6'd0);
          info.pu_last = (idx[5:0] == 6'h3F);
          info.region_first = (region[1:0] == 2'd0);
          info.region_last = (region[1:0] == 2'd3);
        end
        default: begin
          info.pu = 9'(PU_BASE_32) + 9'(region[5:4]);
          info.pu_first = (idx[7:0] == 8'd0);
          info.pu_last = (idx[7:0] == 8'hFF);
          info.region_first = (region[3:0] == 4'd0);
          info.region_last = (region[3:0] == 4'hF);
        end
      endcase
    end
    mask = POS_W'('1) << info.level;
    info.pu_x = info.bx & mask;
    info.pu_y = info.by & mask;
    return info;
  endfunction

endpackage
