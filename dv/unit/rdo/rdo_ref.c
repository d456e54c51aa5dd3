/* Stimulus hashes of the jr_rdo unit test, and its expected records and rates from the
 * reference model */
#include <stdint.h>
#include <string.h>

#include "svdpi.h"
#include "unit_coder.h"
#include "unit_rdo.h"

#ifdef __cplusplus
extern "C" {
#endif

#define WORD_U32 10
#define MAX_WORDS 460

enum { KIND_CG = 0, KIND_CTU = 1, KIND_CU = 2, KIND_TU = 3 };

static struct {
  int pic_w, pic_h, slice_qp, qg_depth, bit_depth, rough_only, rdo_cand;
  int sao_luma, sao_chroma, byte_limit;
  uint64_t seed;
} cfg;

/* Model of the frame under test, started at its first CTU */
static unit_rdo model;
static int model_open, model_stale;
static int ctu_addr;
static uint8_t estimate[NUM_CTX];
static int sign_hiding, skip_enabled;

/* Expected output of the current CTU */
static uint32_t words[MAX_WORDS][WORD_U32];
static int nwords;
static uint32_t cus[64][4];
static int ncus;

/* Stimulus */
static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

static uint64_t hash(int a, int b, int c, int d, int e, int f, int g, int h) {
  uint64_t x = cfg.seed;
  int v[8] = {a, b, c, d, e, f, g, h};
  for (int i = 0; i < 8; i++) x = mix(x ^ (uint64_t)(uint32_t)v[i] ^ ((uint64_t)i << 40));
  return x;
}

int ref_cand_mode(int addr, int pu, int k) {
  uint64_t h = hash(1, addr, pu, k, 0, 0, 0, 0);
  /* Favour the modes that change the scan and the MPM corner cases */
  static const int favoured[8] = {0, 1, 10, 26, 6, 14, 22, 30};
  if ((h & 3) == 0) return favoured[(h >> 8) & 7];
  return (int)((h >> 16) % 35);
}

/* QPs 0 and 51 make jumps that only the wrap of cu_qp_delta can code */
int ref_qg_qp(int addr, int idx16) {
  int shift = 2 * (2 - cfg.qg_depth);
  int origin = (idx16 >> shift) << shift;
  uint64_t h = hash(2, addr, origin, 0, 0, 0, 0, 0);
  int qp;
  switch (h & 15) {
  case 0: qp = 0; break;
  case 1: qp = 51; break;
  default: qp = cfg.slice_qp + (int)((h >> 8) % 9) - 4; break;
  }
  if (qp < 0) qp = 0;
  if (qp > 51) qp = 51;
  return qp;
}

static int tb_level(int addr, int comp, int log2, int x4, int y4, int cg, int mode, int qp, int pos) {
  uint64_t tb = hash(3, addr, comp, log2, x4, y4, mode, qp);
  uint64_t cgh = hash(4, (int)tb, (int)(tb >> 32), cg, 0, 0, 0, 0);
  uint64_t ch = hash(5, (int)cgh, (int)(cgh >> 32), pos, 0, 0, 0, 0);
  if ((tb % 10) < 4) return 0;
  if ((cgh % 10) < 5 && cg != 0) return 0;
  if ((ch % 10) < 7) return 0;
  int mag = 1 + (int)((ch >> 8) % 4);
  if (((ch >> 20) & 63) == 0) mag = 1000 + (int)((ch >> 28) % 31768);
  return ((ch >> 4) & 1) ? -mag : mag;
}

static void set_bits(uint32_t *w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    if ((value >> i) & 1) w[b / 32] |= 1u << (b % 32);
    else w[b / 32] &= ~(1u << (b % 32));
  }
}

void ref_levels(int addr, int comp, int log2, int x4, int y4, int cg, int mode, int qp, svBitVecVal *out) {
  for (int i = 0; i < 8; i++) out[i] = 0;
  for (int p = 0; p < 16; p++) {
    int v = tb_level(addr, comp, log2, x4, y4, cg, mode, qp, p);
    set_bits(out, 16 * p, 16, (uint16_t)(int16_t)v);
  }
}

int ref_sse(int addr, int comp, int x4, int y4) { return (int)(hash(6, addr, comp, x4, y4, 0, 0, 0) & 0xffff); }

int ref_sse2(int addr, int comp, int log2, int x4, int y4, int mode, int qp, int recon) {
  uint64_t h = hash(6, addr, comp * 8 + log2, x4 * 16 + y4, mode, qp, recon, 0);
  return (int)(h % (uint64_t)(64 << (2 * log2)));
}

/* The model's blocks take the levels and SSE that the testbench's datapath returns for the
 * same command. Positions are in 4-sample units of the component inside the CTU. */
static block_result stimulus(int component, int x, int y, int log2_size, int mode, int qpy,
                             enum reference_source source, int16_t *levels) {
  int n = 1 << log2_size, m = n / 4, mask = component ? 31 : 63;
  int x4 = (x & mask) >> 2, y4 = (y & mask) >> 2;
  block_result result = {0, 0};
  for (int cg = 0; cg < m * m; cg++)
    for (int p = 0; p < 16; p++) {
      int v = tb_level(ctu_addr, component, log2_size, x4, y4, cg, mode, qpy, p);
      levels[((cg / m) * 4 + p / 4) * n + (cg % m) * 4 + p % 4] = (int16_t)v;
      result.nonzero += v != 0;
    }
  result.sse = (uint64_t)ref_sse2(ctu_addr, component, log2_size, x4, y4, mode, qpy, source == REFS_RECON);
  return result;
}

/* Configuration */
void ref_config(int pic_w, int pic_h, int slice_qp, int qg_depth, int bit_depth, int seed, int rough_only,
                int rdo_cand) {
  cfg.pic_w = pic_w;
  cfg.pic_h = pic_h;
  cfg.slice_qp = slice_qp;
  cfg.qg_depth = qg_depth;
  cfg.bit_depth = bit_depth;
  cfg.rough_only = rough_only;
  cfg.rdo_cand = rdo_cand;
  cfg.seed = mix((uint64_t)seed * 7919u + 17u);
  model_stale = 1;
}

/* The model starts every slice from its own initial states, so the testbench's are not read */
void ref_allow_config(int sao_luma, int sao_chroma, int byte_limit, int bd10, const int *init) {
  (void)bd10;
  (void)init;
  cfg.sao_luma = sao_luma;
  cfg.sao_chroma = sao_chroma;
  cfg.byte_limit = byte_limit;
}

void ref_set_ctx(const int *ctx, int sdh, int ts_en) {
  for (int i = 0; i < NUM_CTX; i++) estimate[i] = (uint8_t)unit_rdo_model_state(ctx[i]);
  sign_hiding = sdh;
  skip_enabled = ts_en;
}

static void open_model(void) {
  jr_model_job job;
  if (model_open) unit_rdo_free(&model);
  jr_model_defaults(&job);
  job.width = cfg.pic_w;
  job.height = cfg.pic_h;
  job.p010 = cfg.bit_depth > 8;
  job.qp = cfg.slice_qp;
  job.qg_depth = cfg.qg_depth;
  job.rough_only = cfg.rough_only;
  job.rdo_candidates = cfg.rdo_cand;
  job.sao_luma = cfg.sao_luma;
  job.sao_chroma = cfg.sao_chroma;
  /* Stage 2 sees only whether a byte limit is set */
  job.slice_bytes = cfg.byte_limit ? 1 : 0;
  unit_rdo_start(&model, &job);
  model.enc.stimulus = stimulus;
  model_open = 1;
  model_stale = 0;
}

/* Packs fields from the most significant end, as a packed struct does */
typedef struct {
  uint32_t *w;
  int pos;
} packer_t;

static void put(packer_t *p, int width, uint64_t value) {
  p->pos -= width;
  set_bits(p->w, p->pos, width, value & ((width == 64) ? ~0ull : ((1ull << width) - 1)));
}

/* TU word and CG words of one coded TB */
static void put_tb(const transform_block *block) {
  int m = 1 << (block->log2_size - 2), n = 4 * m, mask = block->component ? 31 : 63;
  int last_x, last_y;
  if (!block->cbf) return;
  unit_coder_last_position(block, &last_x, &last_y);
  for (int cg = 0; cg < m * m; cg++) {
    uint32_t *w = words[nwords++];
    memset(w, 0, sizeof(words[0]));
    for (int p = 0; p < 16; p++)
      set_bits(w, 16 * p, 16, (uint16_t)block->levels[((cg / m) * 4 + p / 4) * n + (cg % m) * 4 + p % 4]);
    if (cg == 0) {
      packer_t pk = {w, 256 + 33};
      put(&pk, 2, block->component);
      put(&pk, 3, block->log2_size);
      put(&pk, 4, (block->x & mask) >> 2);
      put(&pk, 4, (block->y & mask) >> 2);
      put(&pk, 1, block->transform_skip);
      put(&pk, 2, block->scan_index);
      put(&pk, 5, last_x);
      put(&pk, 5, last_y);
      put(&pk, 7, m * m);
      set_bits(w, 294, 2, KIND_TU);
    } else {
      set_bits(w, 294, 2, KIND_CG);
    }
  }
}

static void put_cu(const coding_unit *cu) {
  int parts = cu->nxn ? 4 : 1;
  int flag[4] = {0, 0, 0, 0}, idx[4] = {0, 0, 0, 0}, rem[4] = {0, 0, 0, 0};
  int cbf_l = 0, cbf_cb = 0, cbf_cr = 0;
  uint64_t modes = 0;
  uint32_t *w = words[nwords++];

  memset(w, 0, sizeof(words[0]));
  for (int p = 0; p < parts; p++) {
    unit_mode_syntax(&model.enc, cu, p, &flag[p], &idx[p], &rem[p]);
    modes |= (uint64_t)cu->luma_mode[p] << (6 * p);
  }
  for (int t = 0; t < cu->luma_count; t++) cbf_l |= cu->luma[t].cbf << t;
  for (int t = 0; t < cu->chroma_count; t++) {
    cbf_cb |= cu->cb[t].cbf << t;
    cbf_cr |= cu->cr[t].cbf << t;
  }

  packer_t pk = {w, 100};
  put(&pk, 3, (cu->x & 63) >> 3);
  put(&pk, 3, (cu->y & 63) >> 3);
  put(&pk, 2, cu->log2_size - 3);
  put(&pk, 1, cu->nxn);
  put(&pk, 4, flag[3] << 3 | flag[2] << 2 | flag[1] << 1 | flag[0]);
  put(&pk, 8, idx[3] << 6 | idx[2] << 4 | idx[1] << 2 | idx[0]);
  put(&pk, 20, rem[3] << 15 | rem[2] << 10 | rem[1] << 5 | rem[0]);
  put(&pk, 24, modes);
  put(&pk, 3, cu->chroma_index);
  put(&pk, 6, cu->chroma_mode);
  put(&pk, 4, cbf_l);
  put(&pk, 4, cbf_cb);
  put(&pk, 4, cbf_cr);
  put(&pk, 1, cu->qp_delta_coded);
  put(&pk, 7, cu->qp_delta_coded ? cu->qp_delta : 0);
  put(&pk, 6, cu->qpy);
  set_bits(w, 294, 2, KIND_CU);
  memcpy(cus[ncus++], w, 16);

  /* TBs in coding order */
  if (cu->log2_size == 6) {
    for (int t = 0; t < 4; t++) {
      put_tb(&cu->luma[t]);
      put_tb(&cu->cb[t]);
      put_tb(&cu->cr[t]);
    }
  } else {
    for (int t = 0; t < cu->luma_count; t++) put_tb(&cu->luma[t]);
    put_tb(&cu->cb[0]);
    put_tb(&cu->cr[0]);
  }
}

/* Split flags of the CTU word: bit 0 the 64x64 node, then the 32x32 and 16x16 nodes in
 * z-order. A node that the picture edge cuts is split. */
static uint32_t split_flags(void) {
  const encoder *enc = &model.enc;
  int x0 = enc->ctu_x * 64, y0 = enc->ctu_y * 64;
  uint32_t split = 0;

  for (int bit = 0; bit < 21; bit++) {
    int log2 = bit == 0 ? 6 : bit < 5 ? 5 : 4;
    int index = bit == 0 ? 0 : bit < 5 ? bit - 1 : bit - 5;
    int size = 1 << log2, x = 0, y = 0;
    for (int b = 0; b < 2; b++) {
      x |= ((index >> (2 * b)) & 1) << (b + log2);
      y |= ((index >> (2 * b + 1)) & 1) << (b + log2);
    }
    int cut = x0 + x + size > enc->width8 || y0 + y + size > enc->height8;
    for (int i = 0; i < enc->syntax.cu_count && !cut; i++) {
      const coding_unit *cu = &enc->syntax.cu[i];
      int cx = cu->x & 63, cy = cu->y & 63;
      cut = cx >= x && cx < x + size && cy >= y && cy < y + size && cu->log2_size < log2;
    }
    split |= (uint32_t)cut << bit;
  }
  return split;
}

int ref_ctu(int tag, int addr, int x, int y, int slice_addr, int first_in_slice, int last_in_slice,
            int last_in_frame, int pass1, int minimal, int ctu_qp, const int *qps) {
  encoder *enc;

  if (!model_open || model_stale) open_model();
  enc = &model.enc;
  ctu_addr = addr;
  enc->job.sign_hiding = sign_hiding;
  enc->job.transform_skip = skip_enabled;
  enc->slice_start[addr] = slice_addr;
  if (addr + 1 < enc->ctb_count) enc->slice_start[addr + 1] = last_in_slice ? addr + 1 : slice_addr;
  for (int pu = 0; pu < PU_COUNT; pu++) {
    enc->rough.count[pu] = cfg.rdo_cand;
    for (int k = 0; k < cfg.rdo_cand; k++) enc->rough.mode[pu][k] = ref_cand_mode(addr, pu, k);
    enc->rough.best[pu] = enc->rough.mode[pu][0];
  }
  for (int i = 0; i < 16; i++) enc->qg_qp[i] = qps[i];
  memcpy(enc->estimate_contexts, estimate, NUM_CTX);

  unit_rdo_ctu(&model, addr, minimal);

  nwords = 1;
  ncus = 0;
  memset(words[0], 0, sizeof(words[0]));
  for (int i = 0; i < enc->syntax.cu_count; i++) put_cu(&enc->syntax.cu[i]);

  packer_t pk = {words[0], 130};
  put(&pk, 2, tag);
  put(&pk, 12, addr);
  put(&pk, 6, x);
  put(&pk, 6, y);
  put(&pk, 12, slice_addr);
  put(&pk, 1, first_in_slice);
  put(&pk, 1, last_in_slice);
  put(&pk, 1, last_in_frame);
  put(&pk, 1, pass1);
  put(&pk, 1, minimal);
  put(&pk, 21, split_flags());
  put(&pk, 6, ctu_qp);
  put(&pk, 16, unit_rdo_cycles(&model));
  put(&pk, 32, (uint64_t)unit_rdo_bound(&model));
  put(&pk, 12, nwords);
  set_bits(words[0], 294, 2, KIND_CTU);
  return nwords;
}

void ref_word(int i, svBitVecVal *out) {
  for (int k = 0; k < WORD_U32; k++) out[k] = words[i][k];
}

int ref_num_cus(void) { return ncus; }

void ref_cu(int i, svBitVecVal *out) {
  for (int k = 0; k < 4; k++) out[k] = cus[i][k];
}

/* Residual rate of one TB at the given states, in Q15 bits */
long long ref_rate(int comp, int log2, int mode, int ts, const int *lv, const int *ctx, int sdh, int ts_en) {
  uint8_t states[NUM_CTX];
  int16_t levels[1024];
  for (int i = 0; i < NUM_CTX; i++) states[i] = (uint8_t)unit_rdo_model_state(ctx[i]);
  for (int i = 0; i < 1 << (2 * log2); i++) levels[i] = (int16_t)lv[i];
  return (long long)unit_rdo_rate(states, sdh, ts_en, levels, log2, comp, mode, ts);
}

#ifdef __cplusplus
}
#endif
