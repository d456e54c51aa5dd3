// Reference CABAC encoder for the coder testbench, written from H.265 clauses 9.3.2.2 and 9.3.4
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NUM_CTX 130
#define MAX_BYTES (1 << 22)

static const uint8_t range_lps[64][4] = {
  {128, 176, 208, 240},
  {128, 167, 197, 227},
  {128, 158, 187, 216},
  {123, 150, 178, 205},
  {116, 142, 169, 195},
  {111, 135, 160, 185},
  {105, 128, 152, 175},
  {100, 122, 144, 166},
  {95, 116, 137, 158},
  {90, 110, 130, 150},
  {85, 104, 123, 142},
  {81, 99, 117, 135},
  {77, 94, 111, 128},
  {73, 89, 105, 122},
  {69, 85, 100, 116},
  {66, 80, 95, 110},
  {62, 76, 90, 104},
  {59, 72, 86, 99},
  {56, 69, 81, 94},
  {53, 65, 77, 89},
  {51, 62, 73, 85},
  {48, 59, 69, 80},
  {46, 56, 66, 76},
  {43, 53, 63, 72},
  {41, 50, 59, 69},
  {39, 48, 56, 65},
  {37, 45, 54, 62},
  {35, 43, 51, 59},
  {33, 41, 48, 56},
  {32, 39, 46, 53},
  {30, 37, 43, 50},
  {29, 35, 41, 48},
  {27, 33, 39, 45},
  {26, 31, 37, 43},
  {24, 30, 35, 41},
  {23, 28, 33, 39},
  {22, 27, 32, 37},
  {21, 26, 30, 35},
  {20, 24, 29, 33},
  {19, 23, 27, 31},
  {18, 22, 26, 30},
  {17, 21, 25, 28},
  {16, 20, 23, 27},
  {15, 19, 22, 25},
  {14, 18, 21, 24},
  {14, 17, 20, 23},
  {13, 16, 19, 22},
  {12, 15, 18, 21},
  {12, 14, 17, 20},
  {11, 14, 16, 19},
  {11, 13, 15, 18},
  {10, 12, 15, 17},
  {10, 12, 14, 16},
  {9, 11, 13, 15},
  {9, 11, 12, 14},
  {8, 10, 12, 14},
  {8, 9, 11, 13},
  {7, 9, 11, 12},
  {7, 9, 10, 12},
  {7, 8, 10, 11},
  {6, 8, 9, 11},
  {6, 7, 9, 10},
  {6, 7, 8, 9},
  {2, 2, 2, 2}
};
static const uint8_t trans_lps[64] = {0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12, 13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63};

// Table 9-5 to 9-37 init values, initType 0, in the coder's context order
static const uint8_t init_value[NUM_CTX] = {
  153, 200, 139, 141, 157, 184, 184, 63, 111, 141, 94, 138, 182, 154, 154, 154, 139, 139,
  110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63,
  110, 110, 124, 125, 140, 153, 125, 127, 140, 109, 111, 143, 127, 111, 79, 108, 123, 63,
  91, 171, 134, 141,
  111, 111, 125, 110, 110, 94, 124, 108, 124, 107, 125, 141, 179, 153, 125, 107, 125, 141,
  179, 153, 125, 107, 125, 141, 179, 153, 125, 140, 139, 182, 182, 152, 136, 152, 136, 153,
  136, 139, 111, 136, 139, 111,
  140, 92, 137, 138, 140, 152, 138, 139, 153, 74, 149, 92, 139, 107, 122, 152, 140, 179,
  166, 182, 140, 227, 122, 197,
  138, 153, 136, 167, 152, 152};

static uint8_t state[NUM_CTX];
static uint32_t low, range;
static int first_bit;
static uint32_t outstanding;
static uint8_t bytes[MAX_BYTES];
static uint32_t byte_count;
static uint32_t bit_pos;
static uint32_t bits_coded;
static uint32_t max_outstanding;

static void write_bit(int b) {
  if (bit_pos == 0) bytes[byte_count] = 0;
  if (b) bytes[byte_count] |= (uint8_t)(0x80 >> bit_pos);
  if (++bit_pos == 8) {
    bit_pos = 0;
    byte_count++;
  }
}

static void put_bit(int b) {
  if (first_bit)
    first_bit = 0;
  else
    write_bit(b);
  while (outstanding > 0) {
    write_bit(1 - b);
    outstanding--;
  }
}

static void renorm(void) {
  while (range < 256) {
    if (low < 256) {
      put_bit(0);
    } else if (low >= 512) {
      low -= 512;
      put_bit(1);
    } else {
      low -= 256;
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
    }
    range <<= 1;
    low <<= 1;
    bits_coded++;
  }
}

static int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

int ref_init_state(int ctx, int qp) {
  int slope = init_value[ctx] >> 4, offset = init_value[ctx] & 15;
  int m = slope * 5 - 45, n = (offset << 3) - 16;
  int pre = clip3(1, 126, ((m * clip3(0, 51, qp)) >> 4) + n);
  int mps = pre <= 63 ? 0 : 1;
  int p = mps ? pre - 64 : 63 - pre;
  return (mps << 6) | p;
}

void ref_clear(void) {
  byte_count = 0;
  bit_pos = 0;
  bits_coded = 0;
  max_outstanding = 0;
  low = 0;
  range = 510;
  first_bit = 1;
  outstanding = 0;
}

void ref_load_ctx(int qp) {
  for (int i = 0; i < NUM_CTX; i++) state[i] = (uint8_t)ref_init_state(i, qp);
}

int ref_ctx(int ctx) { return state[ctx]; }

void ref_decision(int ctx, int bin) {
  int p = state[ctx] & 63, mps = state[ctx] >> 6;
  uint32_t lps = range_lps[p][(range >> 6) & 3];
  range -= lps;
  if (bin != mps) {
    low += range;
    range = lps;
    if (p == 0) mps = 1 - mps;
    p = trans_lps[p];
  } else if (p < 62) {
    p++;
  }
  state[ctx] = (uint8_t)((mps << 6) | p);
  renorm();
}

void ref_bypass(int bin) {
  low <<= 1;
  if (bin) low += range;
  if (low >= 1024) {
    put_bit(1);
    low -= 1024;
  } else if (low < 512) {
    put_bit(0);
  } else {
    low -= 512;
    outstanding++;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
  }
  bits_coded++;
}

// A terminating bin of 1 flushes, writes the alignment bits and starts a new segment
void ref_terminate(int bin) {
  range -= 2;
  if (bin) {
    low += range;
    range = 2;
    renorm();
    put_bit((low >> 9) & 1);
    write_bit((low >> 8) & 1);
    write_bit(1);
    bits_coded += 3;
    while (bit_pos != 0) write_bit(0);
    low = 0;
    range = 510;
    first_bit = 1;
    outstanding = 0;
  } else {
    renorm();
  }
}

// A bypass bin that keeps the pending bits outstanding, when there is one
int ref_stall_bypass(void) {
  uint32_t l0 = low << 1, l1 = (low << 1) + range;
  if (l0 >= 512 && l0 < 1024) return 0;
  if (l1 >= 512 && l1 < 1024) return 1;
  return -1;
}

int ref_byte_count(void) { return (int)byte_count; }
int ref_byte(int i) { return bytes[i]; }
int ref_take_bits(void) {
  int b = (int)bits_coded;
  bits_coded = 0;
  return b;
}
int ref_outstanding(void) { return (int)outstanding; }
int ref_max_outstanding(void) { return (int)max_outstanding; }
int ref_range(void) { return (int)range; }

#ifdef __cplusplus
}
#endif
