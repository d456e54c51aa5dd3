// Stage-2 control types and scan tables
package jr_rdo_pkg;
  import jr_pkg::*;

  // Transform units per CU: 2Nx2N has luma, Cb, Cr; 64x64 four of each; NxN four luma and two chroma
  localparam int TU_CNT_W = 4;
  localparam int TUS_2NX2N = 3;
  localparam int TUS_64 = 12;
  localparam int TUS_NXN = 6;

  localparam int SCAN_DIAG = 0;
  localparam int SCAN_HOR = 1;
  localparam int SCAN_VER = 2;

  // Words a CTU can take in the ring: CTU word, 64 CU words, 384 CGs
  localparam int CTU_MAX_WORDS = 449;

  // CU handed from the walker to the record writer
  typedef struct packed {
    jr_rec_cu_t          cu;
    logic [TU_CNT_W-1:0] num_tu;
    logic                qg_start;
    logic [QP_W-1:0]     qg_qp;
    logic [2:0]          qg_x8;
    logic [2:0]          qg_y8;
  } jr_rdo_cu_info_t;

  // One transform unit of the reconstruction walk
  typedef struct packed {
    logic [1:0]        comp;
    logic [2:0]        log2_size;
    logic [3:0]        x4;
    logic [3:0]        y4;
    logic [MODE_W-1:0] mode;
  } jr_rdo_tu_t;

  // Scan position of each raster position in a 4x4 group, per scan type
  typedef logic [15:0][3:0] jr_scan16_t;

  function automatic jr_scan16_t scan_pos_4x4(input int scan);
    jr_scan16_t table_out;
    int i;
    int x;
    int y;
    table_out = '0;
    if (scan == SCAN_HOR) begin
      for (i = 0; i < 16; i++) table_out[i] = 4'(i);
    end else if (scan == SCAN_VER) begin
      for (y = 0; y < 4; y++) begin
        for (x = 0; x < 4; x++) table_out[y*4+x] = 4'(x * 4 + y);
      end
    end else begin
      i = 0;
      for (int d = 0; d < 7; d++) begin
        for (y = 3; y >= 0; y--) begin
          x = d - y;
          if (x >= 0 && x < 4) begin
            table_out[y*4+x] = 4'(i);
            i++;
          end
        end
      end
    end
    return table_out;
  endfunction

  // Up-right diagonal scan position of raster position p in an m x m grid
  function automatic logic [5:0] diag_pos(input int m, input int p);
    int x;
    int y;
    int i;
    logic [5:0] result;
    i = 0;
    result = 0;
    for (int d = 0; d < 2 * m - 1; d++) begin
      for (y = m - 1; y >= 0; y--) begin
        x = d - y;
        if (x >= 0 && x < m) begin
          if (y * m + x == p) result = 6'(i);
          i++;
        end
      end
    end
    return result;
  endfunction

  // Scan index of H.265 clause 7.4.9.11 for 4:2:0
  function automatic logic [1:0] scan_idx(input logic [1:0] comp, input logic [2:0] log2_size,
                                          input logic [MODE_W-1:0] mode);
    logic use_mode;
    use_mode = (log2_size == 3'd2) || (log2_size == 3'd3 && comp == COMP_Y);
    if (use_mode && mode >= MODE_W'(6) && mode <= MODE_W'(14)) return 2'(SCAN_VER);
    if (use_mode && mode >= MODE_W'(22) && mode <= MODE_W'(30)) return 2'(SCAN_HOR);
    return 2'(SCAN_DIAG);
  endfunction

  // Z-order index of a position given in 4x4 blocks
  function automatic logic [7:0] zorder16(input logic [3:0] x, input logic [3:0] y);
    return {y[3], x[3], y[2], x[2], y[1], x[1], y[0], x[0]};
  endfunction

  // Raster position of each scan position in a 4x4 group
  function automatic jr_scan16_t scan_raster_4x4(input int scan);
    jr_scan16_t pos;
    jr_scan16_t raster;
    pos = scan_pos_4x4(scan);
    raster = '0;
    for (int p = 0; p < 16; p++) raster[pos[p]] = 4'(p);
    return raster;
  endfunction

  // Raster index of up-right diagonal scan position s in an m x m grid
  function automatic logic [5:0] diag_raster(input int m, input int s);
    int x;
    int i;
    logic [5:0] result;
    i = 0;
    result = 0;
    for (int d = 0; d < 2 * m - 1; d++) begin
      for (int y = m - 1; y >= 0; y--) begin
        x = d - y;
        if (x >= 0 && x < m) begin
          if (i == s) result = 6'(y * m + x);
          i++;
        end
      end
    end
    return result;
  endfunction
endpackage
