// Transform unit constants and latencies
package jr_xfm_pkg;

  // Fixed latency from the first block of a TU in to the first block out,
  // when no larger TU is still in flight ahead of it
  localparam int XFM_LAT_4 = 12;
  localparam int XFM_LAT_8 = 20;
  localparam int XFM_LAT_16 = 44;
  localparam int XFM_LAT_32 = 150;

  localparam int ITX_LAT_4 = 8;
  localparam int ITX_LAT_8 = 14;
  localparam int ITX_LAT_16 = 30;
  localparam int ITX_LAT_32 = 90;

endpackage
