// Coder-internal types of jr_cabac
package jr_cabac_pkg;
  import jr_pkg::*;

  localparam int CTX_IDX_W = 8;
  localparam int BYPASS_MAX = 4;
  localparam int BYPASS_CNT_W = 3;

  // Outstanding bits never exceed the bits of one segment. With the per-CTU
  // limit of a 64x64 CTU (102,400 bits) and 4,096 CTUs that is below 2^29.
  localparam int OUTSTANDING_W = 29;
  localparam int DIGIT_W = 11;
  localparam int SHIFT_W = 4;
  localparam int LIT_W = 10;
  localparam int LIT_LEN_W = 4;

  typedef enum logic [2:0] {
    OP_BINS      = 3'd0,
    OP_TERM      = 3'd1,
    OP_SEG_START = 3'd4,
    OP_SEG_END   = 3'd5,
    OP_FRAME_END = 3'd6
  } jr_bin_op_e;

  // One coder cycle: an optional regular bin, then up to four bypass bins.
  // The bypass bins are the low byp_count bits of byp_bits, first bin on top.
  typedef struct packed {
    jr_bin_op_e              op;
    logic                    regular;
    logic [CTX_IDX_W-1:0]    ctx;
    logic                    bin;
    logic [BYPASS_CNT_W-1:0] byp_count;
    logic [BYPASS_MAX-1:0]   byp_bits;
    logic                    dependent;
    logic                    ctu_end;
    logic [CTU_ADDR_W-1:0]   addr;
    logic [FRAME_TAG_W-1:0]  tag;
  } jr_bin_op_t;

  // Cycles of a CTU before its first syntax op: the SAO parameters taken. The
  // CTU word is read and taken before the count starts.
  localparam int CTU_FIXED_CYCLES = 1;

  // Cycles of the segment check under a byte limit, outside its waits: the
  // peek and read of the next CTU word, and the size sum and compare
  localparam int SEG_CHECK_CYCLES = 7;

  // Where the cycles of one CTU went. cycles is the coder's count, op_cycles
  // plus both bubble counts, and the CTU start is among the walker bubbles.
  // The waits are outside it, ring_wait running from the previous CTU's close.
  typedef struct packed {
    logic [15:0] cycles;
    logic [15:0] op_cycles;
    logic [15:0] walk_bubbles;
    logic [15:0] resid_bubbles;
    logic [15:0] sao_wait;
    logic [15:0] stream_wait;
    logic [15:0] ring_wait;
  } jr_coder_obs_t;

  // What stays of an op once its bins are in the range loop
  typedef struct packed {
    jr_bin_op_e            op;
    logic                  dependent;
    logic [CTU_ADDR_W-1:0] addr;
  } jr_op_mark_t;

  typedef enum logic [1:0] {
    PKT_BITS      = 2'd0,
    PKT_SEG_START = 2'd1,
    PKT_SEG_END   = 2'd2,
    PKT_FRAME_END = 2'd3
  } jr_pkt_kind_e;

  // Released stream bits: an optional lead bit, a run of equal bits and up to
  // ten literal bits (the low lit_len bits of lits, first bit on top)
  typedef struct packed {
    jr_pkt_kind_e             kind;
    logic                     lead_en;
    logic                     lead;
    logic                     run_bit;
    logic [OUTSTANDING_W-1:0] run_len;
    logic [LIT_LEN_W-1:0]     lit_len;
    logic [LIT_W-1:0]         lits;
    logic                     dependent;
    logic [CTU_ADDR_W-1:0]    addr;
  } jr_bit_pkt_t;

  // H.265 table 9-52, the four columns of one row
  function automatic logic [3:0][7:0] range_lps_row(input logic [5:0] state);
    case (state)
      6'd0: range_lps_row = {8'd240, 8'd208, 8'd176, 8'd128};
      6'd1: range_lps_row = {8'd227, 8'd197, 8'd167, 8'd128};
      6'd2: range_lps_row = {8'd216, 8'd187, 8'd158, 8'd128};
      6'd3: range_lps_row = {8'd205, 8'd178, 8'd150, 8'd123};
      6'd4: range_lps_row = {8'd195, 8'd169, 8'd142, 8'd116};
      6'd5: range_lps_row = {8'd185, 8'd160, 8'd135, 8'd111};
      6'd6: range_lps_row = {8'd175, 8'd152, 8'd128, 8'd105};
      6'd7: range_lps_row = {8'd166, 8'd144, 8'd122, 8'd100};
      6'd8: range_lps_row = {8'd158, 8'd137, 8'd116, 8'd95};
      6'd9: range_lps_row = {8'd150, 8'd130, 8'd110, 8'd90};
      6'd10: range_lps_row = {8'd142, 8'd123, 8'd104, 8'd85};
      6'd11: range_lps_row = {8'd135, 8'd117, 8'd99, 8'd81};
      6'd12: range_lps_row = {8'd128, 8'd111, 8'd94, 8'd77};
      6'd13: range_lps_row = {8'd122, 8'd105, 8'd89, 8'd73};
      6'd14: range_lps_row = {8'd116, 8'd100, 8'd85, 8'd69};
      6'd15: range_lps_row = {8'd110, 8'd95, 8'd80, 8'd66};
      6'd16: range_lps_row = {8'd104, 8'd90, 8'd76, 8'd62};
      6'd17: range_lps_row = {8'd99, 8'd86, 8'd72, 8'd59};
      6'd18: range_lps_row = {8'd94, 8'd81, 8'd69, 8'd56};
      6'd19: range_lps_row = {8'd89, 8'd77, 8'd65, 8'd53};
      6'd20: range_lps_row = {8'd85, 8'd73, 8'd62, 8'd51};
      6'd21: range_lps_row = {8'd80, 8'd69, 8'd59, 8'd48};
      6'd22: range_lps_row = {8'd76, 8'd66, 8'd56, 8'd46};
      6'd23: range_lps_row = {8'd72, 8'd63, 8'd53, 8'd43};
      6'd24: range_lps_row = {8'd69, 8'd59, 8'd50, 8'd41};
      6'd25: range_lps_row = {8'd65, 8'd56, 8'd48, 8'd39};
      6'd26: range_lps_row = {8'd62, 8'd54, 8'd45, 8'd37};
      6'd27: range_lps_row = {8'd59, 8'd51, 8'd43, 8'd35};
      6'd28: range_lps_row = {8'd56, 8'd48, 8'd41, 8'd33};
      6'd29: range_lps_row = {8'd53, 8'd46, 8'd39, 8'd32};
      6'd30: range_lps_row = {8'd50, 8'd43, 8'd37, 8'd30};
      6'd31: range_lps_row = {8'd48, 8'd41, 8'd35, 8'd29};
      6'd32: range_lps_row = {8'd45, 8'd39, 8'd33, 8'd27};
      6'd33: range_lps_row = {8'd43, 8'd37, 8'd31, 8'd26};
      6'd34: range_lps_row = {8'd41, 8'd35, 8'd30, 8'd24};
      6'd35: range_lps_row = {8'd39, 8'd33, 8'd28, 8'd23};
      6'd36: range_lps_row = {8'd37, 8'd32, 8'd27, 8'd22};
      6'd37: range_lps_row = {8'd35, 8'd30, 8'd26, 8'd21};
      6'd38: range_lps_row = {8'd33, 8'd29, 8'd24, 8'd20};
      6'd39: range_lps_row = {8'd31, 8'd27, 8'd23, 8'd19};
      6'd40: range_lps_row = {8'd30, 8'd26, 8'd22, 8'd18};
      6'd41: range_lps_row = {8'd28, 8'd25, 8'd21, 8'd17};
      6'd42: range_lps_row = {8'd27, 8'd23, 8'd20, 8'd16};
      6'd43: range_lps_row = {8'd25, 8'd22, 8'd19, 8'd15};
      6'd44: range_lps_row = {8'd24, 8'd21, 8'd18, 8'd14};
      6'd45: range_lps_row = {8'd23, 8'd20, 8'd17, 8'd14};
      6'd46: range_lps_row = {8'd22, 8'd19, 8'd16, 8'd13};
      6'd47: range_lps_row = {8'd21, 8'd18, 8'd15, 8'd12};
      6'd48: range_lps_row = {8'd20, 8'd17, 8'd14, 8'd12};
      6'd49: range_lps_row = {8'd19, 8'd16, 8'd14, 8'd11};
      6'd50: range_lps_row = {8'd18, 8'd15, 8'd13, 8'd11};
      6'd51: range_lps_row = {8'd17, 8'd15, 8'd12, 8'd10};
      6'd52: range_lps_row = {8'd16, 8'd14, 8'd12, 8'd10};
      6'd53: range_lps_row = {8'd15, 8'd13, 8'd11, 8'd9};
      6'd54: range_lps_row = {8'd14, 8'd12, 8'd11, 8'd9};
      6'd55: range_lps_row = {8'd14, 8'd12, 8'd10, 8'd8};
      6'd56: range_lps_row = {8'd13, 8'd11, 8'd9, 8'd8};
      6'd57: range_lps_row = {8'd12, 8'd11, 8'd9, 8'd7};
      6'd58: range_lps_row = {8'd12, 8'd10, 8'd9, 8'd7};
      6'd59: range_lps_row = {8'd11, 8'd10, 8'd8, 8'd7};
      6'd60: range_lps_row = {8'd11, 8'd9, 8'd8, 8'd6};
      6'd61: range_lps_row = {8'd10, 8'd9, 8'd7, 8'd6};
      6'd62: range_lps_row = {8'd9, 8'd8, 8'd7, 8'd6};
      6'd63: range_lps_row = {8'd2, 8'd2, 8'd2, 8'd2};
      default: range_lps_row = '0;
    endcase
  endfunction

  // H.265 table 9-53, LPS transitions
  function automatic logic [5:0] next_state_lps(input logic [5:0] state);
    case (state)
      6'd0: next_state_lps = 6'd0;
      6'd1: next_state_lps = 6'd0;
      6'd2: next_state_lps = 6'd1;
      6'd3: next_state_lps = 6'd2;
      6'd4: next_state_lps = 6'd2;
      6'd5: next_state_lps = 6'd4;
      6'd6: next_state_lps = 6'd4;
      6'd7: next_state_lps = 6'd5;
      6'd8: next_state_lps = 6'd6;
      6'd9: next_state_lps = 6'd7;
      6'd10: next_state_lps = 6'd8;
      6'd11: next_state_lps = 6'd9;
      6'd12: next_state_lps = 6'd9;
      6'd13: next_state_lps = 6'd11;
      6'd14: next_state_lps = 6'd11;
      6'd15: next_state_lps = 6'd12;
      6'd16: next_state_lps = 6'd13;
      6'd17: next_state_lps = 6'd13;
      6'd18: next_state_lps = 6'd15;
      6'd19: next_state_lps = 6'd15;
      6'd20: next_state_lps = 6'd16;
      6'd21: next_state_lps = 6'd16;
      6'd22: next_state_lps = 6'd18;
      6'd23: next_state_lps = 6'd18;
      6'd24: next_state_lps = 6'd19;
      6'd25: next_state_lps = 6'd19;
      6'd26: next_state_lps = 6'd21;
      6'd27: next_state_lps = 6'd21;
      6'd28: next_state_lps = 6'd22;
      6'd29: next_state_lps = 6'd22;
      6'd30: next_state_lps = 6'd23;
      6'd31: next_state_lps = 6'd24;
      6'd32: next_state_lps = 6'd24;
      6'd33: next_state_lps = 6'd25;
      6'd34: next_state_lps = 6'd26;
      6'd35: next_state_lps = 6'd26;
      6'd36: next_state_lps = 6'd27;
      6'd37: next_state_lps = 6'd27;
      6'd38: next_state_lps = 6'd28;
      6'd39: next_state_lps = 6'd29;
      6'd40: next_state_lps = 6'd29;
      6'd41: next_state_lps = 6'd30;
      6'd42: next_state_lps = 6'd30;
      6'd43: next_state_lps = 6'd30;
      6'd44: next_state_lps = 6'd31;
      6'd45: next_state_lps = 6'd32;
      6'd46: next_state_lps = 6'd32;
      6'd47: next_state_lps = 6'd33;
      6'd48: next_state_lps = 6'd33;
      6'd49: next_state_lps = 6'd33;
      6'd50: next_state_lps = 6'd34;
      6'd51: next_state_lps = 6'd34;
      6'd52: next_state_lps = 6'd35;
      6'd53: next_state_lps = 6'd35;
      6'd54: next_state_lps = 6'd35;
      6'd55: next_state_lps = 6'd36;
      6'd56: next_state_lps = 6'd36;
      6'd57: next_state_lps = 6'd36;
      6'd58: next_state_lps = 6'd37;
      6'd59: next_state_lps = 6'd37;
      6'd60: next_state_lps = 6'd37;
      6'd61: next_state_lps = 6'd38;
      6'd62: next_state_lps = 6'd38;
      6'd63: next_state_lps = 6'd63;
      default: next_state_lps = '0;
    endcase
  endfunction

endpackage
