// Random CTU syntax for the coder top testbench, coded by the reference model
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#include "unit_coder.h"

enum { WORD_CG = 0, WORD_CTU = 1, WORD_CU = 2, WORD_TU = 3 };

typedef struct {
  int kind;
  int field[26];
  int16_t level[16];
} word_t;

typedef struct {
  int first_word;
  int words;
  int raw_merge_left;
  int raw_merge_up;
  int sao[21];
} ctu_t;

static unit_coder coder;
static int coder_live;
static word_t *words;
static int word_count;
static int word_capacity;
static ctu_t *ctus;

static int frame_tag;
static int gen_mode;
static int qg_depth;
static int qg_coded;
static int minimal_every;
static int merge_percent;

// Random numbers
static uint64_t rng_state;

static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 11);
}

static int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }

static int chance(int percent) { return (int)(rnd() % 100) < percent; }

static word_t *new_word(int kind) {
  if (word_count == word_capacity) {
    word_capacity = word_capacity ? 2 * word_capacity : 65536;
    words = (word_t *)realloc(words, (size_t)word_capacity * sizeof(word_t));
    if (!words) abort();
  }
  word_t *w = &words[word_count++];
  memset(w, 0, sizeof(*w));
  w->kind = kind;
  return w;
}

// Levels
static int16_t random_level(void) {
  int r = rnd_range(0, 999);
  int magnitude;
  if (gen_mode == 3 && r < 80)
    magnitude = rnd_range(1, 32768);
  else if (r < 10)
    magnitude = rnd_range(100, 32768);
  else if (r < 60)
    magnitude = rnd_range(4, 99);
  else if (r < 300)
    magnitude = rnd_range(2, 3);
  else
    magnitude = 1;
  if (magnitude == 32768) return -32768;
  return (int16_t)(chance(50) ? -magnitude : magnitude);
}

static void fill_block(transform_block *block, int component, int x, int y, int log2_size, int mode,
                       int transform_skip_enabled) {
  static const int densities[4] = {2, 10, 40, 90};
  int size = 1 << log2_size;
  int density = gen_mode == 3 ? 60 : densities[rnd_range(0, 3)];
  int16_t *levels = unit_coder_levels(&coder, log2_size);

  block->component = component;
  block->x = x;
  block->y = y;
  block->log2_size = log2_size;
  block->cbf = 1;
  block->levels = levels;
  block->scan_index = scan_index_for(log2_size, component, mode);
  block->transform_skip = (log2_size == 2 && transform_skip_enabled) ? chance(40) : 0;
  for (int i = 0; i < size * size; i++)
    if (chance(density)) levels[i] = random_level();

  // Sometimes only a short run near DC survives
  if (chance(15)) {
    int keep = rnd_range(1, 20);
    int groups_log2 = log2_size - 2;
    const uint8_t *group_scan = scan_order(groups_log2, block->scan_index);
    const uint8_t *inner_scan = scan_order(2, block->scan_index);
    int n = 0;
    for (int g = 0; g < 1 << (2 * groups_log2); g++)
      for (int p = 0; p < 16; p++) {
        int gx = group_scan[g] % (1 << groups_log2), gy = group_scan[g] >> groups_log2;
        int px = gx * 4 + (inner_scan[p] & 3), py = gy * 4 + (inner_scan[p] >> 2);
        if (n++ >= keep) levels[py * size + px] = 0;
      }
  }

  int any = 0;
  for (int i = 0; i < size * size; i++) any |= levels[i] != 0;
  if (!any) levels[rnd_range(0, size * size - 1)] = random_level();
}

// One CU with its modes, flags and levels
static int qp_delta_limit(void) { return coder.enc.bit_depth == 10 ? 31 : 25; }

static void add_cu(int x, int y, int log2_size, int minimal) {
  encoder *enc = &coder.enc;
  coding_unit *cu = &enc->syntax.cu[enc->syntax.cu_count++];
  int parts;

  memset(cu, 0, sizeof(*cu));
  cu->x = x;
  cu->y = y;
  cu->log2_size = log2_size;
  cu->nxn = !minimal && log2_size == 3 && (gen_mode == 2 ? chance(90) : chance(50));
  cu->qp_delta_tu = -1;
  parts = cu->nxn ? 4 : 1;

  // Luma modes, often from the most probable list of each PU
  for (int p = 0; p < parts; p++) {
    int px = x + (p & 1) * 4 * (parts == 4), py = y + (p >> 1) * 4 * (parts == 4);
    int list[3];
    int mode;
    mpm_list(neighbour_mode(enc, px, py, px - 1, py), neighbour_mode(enc, px, py, px, py - 1), list);
    mode = (!minimal && chance(40)) ? list[rnd_range(0, 2)] : rnd_range(0, 34);
    for (int q = p; q < 4; q++) cu->luma_mode[q] = mode;
    unit_coder_place_cu(&coder, cu);
  }
  cu->chroma_index = minimal ? 4 : rnd_range(0, 4);
  cu->chroma_mode = chroma_mode_from(cu->chroma_index, cu->luma_mode[0]);

  // Coded block flags, then the TBs in coding order
  int pct = (minimal || gen_mode == 4) ? 0 : (gen_mode == 3 ? 80 : 35);
  int tus = (log2_size == 6 || cu->nxn) ? 4 : 1;
  int ts = enc->job.transform_skip;
  cu->luma_count = tus;
  cu->chroma_count = log2_size == 6 ? 4 : 1;
  for (int t = 0; t < tus; t++) {
    if (log2_size == 6) {
      int tx = x + (t & 1) * 32, ty = y + (t >> 1) * 32;
      if (chance(pct)) fill_block(&cu->luma[t], 0, tx, ty, 5, cu->luma_mode[0], ts);
      if (chance(pct)) fill_block(&cu->cb[t], 1, tx / 2, ty / 2, 4, cu->chroma_mode, ts);
      if (chance(pct)) fill_block(&cu->cr[t], 2, tx / 2, ty / 2, 4, cu->chroma_mode, ts);
    } else if (cu->nxn) {
      if (chance(pct))
        fill_block(&cu->luma[t], 0, x + (t & 1) * 4, y + (t >> 1) * 4, 2, cu->luma_mode[t], ts);
    } else {
      if (chance(pct)) fill_block(&cu->luma[0], 0, x, y, log2_size, cu->luma_mode[0], ts);
    }
  }
  if (log2_size != 6) {
    if (chance(pct)) fill_block(&cu->cb[0], 1, x / 2, y / 2, log2_size == 3 ? 2 : log2_size - 1,
                                cu->chroma_mode, ts);
    if (chance(pct)) fill_block(&cu->cr[0], 2, x / 2, y / 2, log2_size == 3 ? 2 : log2_size - 1,
                                cu->chroma_mode, ts);
  }

  // cu_qp_delta goes with the first TU of its quantization group that has a coded block
  int qg_size = 64 >> qg_depth;
  if (log2_size >= 6 - qg_depth || ((x % qg_size) == 0 && (y % qg_size) == 0)) qg_coded = 0;
  for (int t = 0; t < tus && cu->qp_delta_tu < 0 && !qg_coded; t++) {
    int chroma = log2_size == 6 ? (cu->cb[t].cbf || cu->cr[t].cbf)
                                : (cu->cb[0].cbf || cu->cr[0].cbf);
    if (cu->luma[t].cbf || chroma) cu->qp_delta_tu = t;
  }
  if (cu->qp_delta_tu >= 0) {
    qg_coded = 1;
    cu->qp_delta_coded = 1;
    cu->qp_delta = chance(50) ? rnd_range(-2, 2) : rnd_range(-qp_delta_limit() - 1, qp_delta_limit());
  }
  cu->qpy = rnd_range(0, 51);
}

static void gen_tree(int x, int y, int log2_size, int minimal) {
  encoder *enc = &coder.enc;
  int size = 1 << log2_size;
  int inside = x + size <= enc->width8 && y + size <= enc->height8;
  int split;

  if (x >= enc->width8 || y >= enc->height8) return;
  if (log2_size == 3)
    split = 0;
  else if (!inside)
    split = 1;
  else if (minimal)
    split = 0;
  else
    split = chance(gen_mode == 1 ? 5 : gen_mode == 2 ? 95 : log2_size == 6 ? 70 : 55);
  if (!split) {
    add_cu(x, y, log2_size, minimal);
    return;
  }
  int half = size / 2;
  gen_tree(x, y, log2_size - 1, minimal);
  gen_tree(x + half, y, log2_size - 1, minimal);
  gen_tree(x, y + half, log2_size - 1, minimal);
  gen_tree(x + half, y + half, log2_size - 1, minimal);
}

// SAO as jr_lf hands it over: merge flags only where the syntax carries them
static void gen_sao(ctu_t *u, int address, int minimal) {
  encoder *enc = &coder.enc;
  sao_params *params = &enc->sao[address];
  int limit = sao_offset_limit(enc->bit_depth);
  int *field = u->sao;

  memset(field, 0, sizeof(u->sao));
  if (minimal) return;
  int merge_left = chance(merge_percent) && sao_merge_left_allowed(enc, address);
  int merge_up = !merge_left && chance(merge_percent) && sao_merge_up_allowed(enc, address);
  field[0] = merge_left;
  field[1] = merge_up;
  field[2] = rnd_range(0, 2);
  field[3] = rnd_range(0, 2);
  field[4] = rnd_range(0, 3);
  field[5] = rnd_range(0, 3);
  for (int c = 0; c < 3; c++) {
    int type = c ? field[3] : field[2];
    field[6 + c] = chance(30) ? (chance(50) ? 0 : 31) : rnd_range(0, 31);
    for (int i = 0; i < 4; i++) {
      int magnitude = chance(30) ? limit : rnd_range(0, limit);
      if (chance(15)) magnitude = 0;
      if (type == SAO_EDGE)
        field[9 + 4 * c + i] = i < 2 ? magnitude : -magnitude;
      else
        field[9 + 4 * c + i] = chance(50) ? -magnitude : magnitude;
    }
  }

  params->merge_left = merge_left;
  params->merge_up = merge_up;
  for (int c = 0; c < 3; c++) {
    sao_component *component = &params->component[c];
    component->type = c ? field[3] : field[2];
    component->eo_class = c ? field[5] : field[4];
    component->band_position = field[6 + c];
    for (int i = 0; i < 4; i++) component->offset[i] = field[9 + 4 * c + i];
  }
  unit_coder_resolve_sao(&coder);
}

// Ring words of the CTU in enc.syntax
static void emit_words(ctu_t *u, int address, int minimal, int bound) {
  encoder *enc = &coder.enc;
  int split = 0;
  word_t *w;

  u->first_word = word_count;
  new_word(WORD_CTU);
  for (int k = 0; k < enc->syntax.cu_count; k++) {
    const coding_unit *cu = &enc->syntax.cu[k];
    int cx = cu->x & 63, cy = cu->y & 63;
    int q32 = (cy >= 32) * 2 + (cx >= 32);
    int q16 = ((cy & 31) >= 16) * 2 + ((cx & 31) >= 16);
    if (cu->log2_size < 6) split |= 1;
    if (cu->log2_size < 5) split |= 1 << (1 + q32);
    if (cu->log2_size < 4) split |= 1 << (5 + q32 * 4 + q16);

    w = new_word(WORD_CU);
    w->field[0] = cx >> 3;
    w->field[1] = cy >> 3;
    w->field[2] = cu->log2_size - 3;
    w->field[3] = cu->nxn;
    for (int p = 0; p < 4; p++) {
      int flag = 0, mpm_index = 0, remaining = 0;
      if (p < (cu->nxn ? 4 : 1)) unit_coder_mode_syntax(&coder, cu, p, &flag, &mpm_index, &remaining);
      w->field[4] |= flag << p;
      w->field[5 + p] = mpm_index;
      w->field[9 + p] = remaining;
      w->field[13 + p] = cu->luma_mode[p];
      w->field[19] |= cu->luma[p].cbf << p;
      w->field[20] |= cu->cb[p].cbf << p;
      w->field[21] |= cu->cr[p].cbf << p;
    }
    w->field[17] = cu->chroma_index;
    w->field[18] = cu->chroma_mode;
    w->field[22] = cu->qp_delta_coded;
    w->field[23] = cu->qp_delta;
    w->field[24] = cu->qpy;

    // TBs in coding order, NxN chroma after the fourth luma TB
    const transform_block *order[12];
    int blocks = 0;
    for (int t = 0; t < cu->luma_count; t++) {
      order[blocks++] = &cu->luma[t];
      if (cu->log2_size == 6) {
        order[blocks++] = &cu->cb[t];
        order[blocks++] = &cu->cr[t];
      }
    }
    if (cu->log2_size != 6) {
      order[blocks++] = &cu->cb[0];
      order[blocks++] = &cu->cr[0];
    }
    for (int b = 0; b < blocks; b++) {
      const transform_block *block = order[b];
      int size = 1 << block->log2_size, side = size / 4;
      int mask = block->component ? 31 : 63;
      if (!block->cbf) continue;
      for (int g = 0; g < side * side; g++) {
        int gx = g % side, gy = g / side;
        w = new_word(g == 0 ? WORD_TU : WORD_CG);
        if (g == 0) {
          int last_x, last_y;
          unit_coder_last_position(block, &last_x, &last_y);
          w->field[0] = block->component;
          w->field[1] = block->log2_size;
          w->field[2] = (block->x & mask) >> 2;
          w->field[3] = (block->y & mask) >> 2;
          w->field[4] = block->transform_skip;
          w->field[5] = block->scan_index;
          w->field[6] = last_x;
          w->field[7] = last_y;
          w->field[8] = side * side;
        }
        for (int r = 0; r < 4; r++)
          for (int c = 0; c < 4; c++)
            w->level[r * 4 + c] = block->levels[(gy * 4 + r) * size + gx * 4 + c];
      }
    }
  }

  u->words = word_count - u->first_word;
  w = &words[u->first_word];
  w->field[0] = frame_tag;
  w->field[1] = address;
  w->field[2] = enc->ctu_x;
  w->field[3] = enc->ctu_y;
  w->field[4] = enc->slice_start[address];
  w->field[5] = enc->slice_start[address] == address;
  w->field[6] = address + 1 == enc->ctb_count || enc->slice_start[address + 1] == address + 1;
  w->field[7] = address + 1 == enc->ctb_count;
  w->field[8] = 0;
  w->field[9] = minimal;
  w->field[10] = split;
  w->field[11] = enc->job.qp;
  w->field[12] = bound;
  w->field[13] = u->words;
}

// DPI entry points
int stim_frame_new(int seed, int width, int height, int p010, int sao_luma, int sao_chroma,
                   int sign_hiding, int transform_skip, int qp, int slice_ctus, int tag, int mode,
                   int qg, int slice_bytes, int minimal, int merge) {
  jr_model_job job;

  jr_model_defaults(&job);
  job.width = width;
  job.height = height;
  job.p010 = p010;
  job.sao_luma = sao_luma;
  job.sao_chroma = sao_chroma;
  job.sign_hiding = sign_hiding;
  job.transform_skip = transform_skip;
  job.qp = qp;
  job.qg_depth = qg;
  job.slice_ctus = slice_ctus;
  job.slice_bytes = slice_bytes;
  if (coder_live) unit_coder_free(&coder);
  unit_coder_start(&coder, &job);
  coder_live = 1;

  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed * 0x100000001b3ull);
  for (int i = 0; i < 4; i++) rnd();
  frame_tag = tag;
  gen_mode = mode;
  qg_depth = qg;
  minimal_every = minimal;
  merge_percent = merge;
  word_count = 0;
  free(ctus);
  ctus = (ctu_t *)calloc((size_t)coder.enc.ctb_count, sizeof(ctu_t));

  for (int address = 0; address < coder.enc.ctb_count; address++) {
    int is_minimal = minimal_every && address % minimal_every == minimal_every - 1;
    unit_coder_begin_ctu(&coder, address);
    gen_tree(coder.enc.ctu_x * 64, coder.enc.ctu_y * 64, 6, is_minimal);
    gen_sao(&ctus[address], address, is_minimal);
    int64_t bound = unit_coder_bound(&coder);
    emit_words(&ctus[address], address, is_minimal, (int)bound);
    unit_coder_ctu(&coder, bound);
    words[ctus[address].first_word].field[25] = coder.ctu[address].tree_cycles;
  }
  unit_coder_finish(&coder);
  return coder.enc.ctb_count;
}

// Cases the frame reached: 0 dependent segments, 1 of them in mid-row, 2 slices that start in
// mid-row, 3 and 4 merge-left and merge-up from another segment of the slice, 5 and 6 CTUs
// whose left or upper neighbour is in an earlier slice, 7 minimal CTUs, 8 a segment over the
// byte limit
int stim_reached(int kind) {
  const encoder *enc = &coder.enc;
  int segment = 0;
  int count = 0;
  if (kind == 8) return enc->oversize_segment;
  int *segment_of = (int *)calloc((size_t)enc->ctb_count, sizeof(int));
  for (int address = 0; address < enc->ctb_count; address++) {
    int x = address % enc->ctb_columns;
    const sao_params *params = &enc->sao[address];
    int dependent = coder.ctu[address].dependent_start;
    if (address > 0 && (dependent || enc->slice_start[address] == address)) segment++;
    segment_of[address] = segment;
    switch (kind) {
      case 0: count += dependent; break;
      case 1: count += dependent && x != 0; break;
      case 2: count += enc->slice_start[address] == address && x != 0; break;
      case 3: count += params->merge_left && segment_of[address - 1] != segment; break;
      case 4:
        count += params->merge_up && segment_of[address - enc->ctb_columns] != segment;
        break;
      case 5: count += x != 0 && address - 1 < enc->slice_start[address]; break;
      case 6:
        count += address >= enc->ctb_columns &&
                 address - enc->ctb_columns < enc->slice_start[address] &&
                 address - 1 >= enc->slice_start[address];
        break;
      case 7:
        count += minimal_every && address % minimal_every == minimal_every - 1;
        break;
      default: break;
    }
  }
  free(segment_of);
  return count;
}

int stim_word_kind(int i) { return words[i].kind; }
int stim_word_field(int i, int f) { return words[i].field[f]; }
int stim_word_level(int i, int k) { return words[i].level[k]; }
int stim_ctu_words(int c) { return ctus[c].words; }
int stim_sao_field(int c, int f) { return ctus[c].sao[f]; }

int model_token_count(void) { return coder.token_count; }
int model_token_kind(int i) { return coder.tokens[i].kind; }
int model_token_data(int i) { return coder.tokens[i].data; }
int model_token_dependent(int i) { return coder.tokens[i].dependent; }
int model_token_address(int i) { return coder.tokens[i].address; }
int model_fb_bits(int c) { return (int)coder.ctu[c].bits; }
int model_fb_bins(int c) { return (int)coder.ctu[c].bins; }
int model_fb_cycles(int c) { return coder.ctu[c].cycles; }
int model_fb_ctx(int c, int k) { return unit_coder_hardware_state(coder.ctu[c].contexts[k]); }
int model_segment_count(void) { return coder.enc.segment_count; }
int model_oversize(void) { return coder.enc.oversize_segment; }

const char *model_segments(void) {
  static byte_buffer text;
  text.size = 0;
  buffer_append(&text, coder.enc.segment_report.data, coder.enc.segment_report.size);
  buffer_put(&text, 0);
  return (const char *)text.data;
}

#ifdef __cplusplus
}
#endif
