/* Hard bit allowance and coder allowance of the reconstruction pass */
#include <math.h>
#include <pthread.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>
#include "model.h"

enum {
    STATELESS_REGULAR_BITS = 6,
    TERMINATE_BITS = 26,
    SEGMENT_HEADER_BITS = 96,
    QP_DELTA_BITS = 40,
    QP_DELTA_CYCLES = 7,
    SPLIT_FLAG_BITS = 6,
    CU64_BITS = 103,
    CU_BITS = 37,
    CU8_BITS = 43,
    NXN_BITS = 94,
    CU64_CYCLES = 17,
    CU_CYCLES = 6,
    CU8_CYCLES = 7,
    NXN_CYCLES = 16,
    CTU_START_CYCLES = 1,
    SLICE_START_CYCLES = 1,
    STAGE3_CYCLES = 6400,
    SAO_DECISION_CYCLES = 1200
};

/* Largest cost of a regular bin over every range, in 1/256 bit rounded up, by state and
   by whether the bin is the LPS */
static uint16_t bin_cost[63][2];
static pthread_once_t bin_cost_once = PTHREAD_ONCE_INIT;

static void build_bin_cost(void)
{
    for (int state = 0; state < 63; state++)
        for (int lps = 0; lps < 2; lps++) {
            int worst = 0;
            for (int range = 256; range < 511; range++) {
                int range_lps_value = range_lps[state][(range >> 6) & 3];
                int after = lps ? range_lps_value : range - range_lps_value;
                /* The tolerance keeps exact powers of two from rounding up */
                int cost = (int)ceil(256.0 * log2((double)range / after) - 1e-9);
                worst = cost > worst ? cost : worst;
            }
            bin_cost[state][lps] = (uint16_t)worst;
        }
}

/* Bound sink: charges each bin and adapts the states as the coder would */
void sink_bound_bin(bin_sink *sink, int context, int bin)
{
    uint8_t *state = &sink->contexts[context];
    int p_state = *state >> 1;
    int mps = *state & 1;

    if (sink->skip_residual && sink->in_residual)
        return;
    pthread_once(&bin_cost_once, build_bin_cost);
    sink->bound_q8 += bin_cost[p_state][bin != mps];
    sink->cycles++;
    sink->bypass_run = 0;
    sink->rides = 1;
    if (bin != mps) {
        if (p_state == 0)
            mps = 1 - mps;
        p_state = next_state_lps[p_state];
    } else if (p_state < 62) {
        p_state++;
    }
    *state = (uint8_t)((p_state << 1) | mps);
}

/* A bypass string that follows a regular bin rides with it for its first four bins */
void sink_bound_bypass(bin_sink *sink, int count)
{
    if (sink->skip_residual && sink->in_residual)
        return;
    for (int i = 0; i < count; i++) {
        int carried = sink->rides ? sink->bypass_run - 4 : sink->bypass_run;
        if (carried >= 0 && carried % 4 == 0)
            sink->cycles++;
        sink->bypass_run++;
    }
    sink->bound_q8 += 256 * (uint64_t)count;
}

void sink_string_end(bin_sink *sink)
{
    sink->bypass_run = 0;
    sink->rides = 0;
}

/* Per-CTU limit of H.265 */
static int64_t ctu_limit(const encoder *enc)
{
    return 5 * 6144 * enc->bit_depth / 3;
}

static int ceil_div4(int value)
{
    return (value + 3) / 4;
}

static int64_t scaled(int64_t bits)
{
    return (3 * bits + 1) / 2;
}

/* SAO syntax at its worst, bits and cycles */
static int64_t sao_bits(const encoder *enc)
{
    int omax = sao_offset_limit(enc->bit_depth);
    int luma = enc->job.sao_luma, chroma = enc->job.sao_chroma;
    int regular = (luma || chroma) ? 2 + luma + chroma : 0;
    int bypass = luma * (4 * omax + 10) + chroma * (8 * omax + 19);

    return STATELESS_REGULAR_BITS * regular + bypass;
}

/* Bypass bins behind a type bin beyond the four that ride with it */
static int rest_div4(int value)
{
    return value > 4 ? ceil_div4(value - 4) : 0;
}

/* Band offset's signs and position (4 + 5 bins) cost more than an edge class. The type's
   second bin, the offsets and the tails of a type are one string. */
static int sao_cycles(const encoder *enc)
{
    int component = 4 * sao_offset_limit(enc->bit_depth) + 9;
    int cycles = (enc->job.sao_luma || enc->job.sao_chroma) ? 2 : 0;

    if (enc->job.sao_luma)
        cycles += 1 + rest_div4(1 + component);
    if (enc->job.sao_chroma)
        cycles += 1 + rest_div4(1 + 2 * component);
    return cycles;
}

static int coder_budget(const encoder *enc)
{
    if (enc->job.coder_budget)
        return enc->job.coder_budget;
    return STAGE3_CYCLES - SAO_DECISION_CYCLES - CTU_START_CYCLES - sao_cycles(enc);
}

/* Slice start, slice end and frame end of the current CTU */
static int slice_cycles(const encoder *enc)
{
    int address = enc->ctu_address;
    int cycles = enc->slice_start[address] == address ? SLICE_START_CYCLES : 0;

    if (address + 1 == enc->ctb_count)
        cycles += 2;
    else if (enc->slice_start[address + 1] == address + 1)
        cycles++;
    return cycles;
}

/* Geometry */
static int inside(const encoder *enc, int x, int y, int size)
{
    return x + size <= enc->width8 && y + size <= enc->height8;
}

static int cu_bits(int log2_size, int nxn)
{
    if (log2_size == 6)
        return CU64_BITS;
    if (nxn)
        return NXN_BITS;
    return log2_size == 3 ? CU8_BITS : CU_BITS;
}

static int cu_cycles(int log2_size, int nxn)
{
    if (log2_size == 6)
        return CU64_CYCLES;
    if (nxn)
        return NXN_CYCLES;
    return log2_size == 3 ? CU8_CYCLES : CU_CYCLES;
}

typedef struct charge {
    int64_t bits;
    int cycles;
} charge;

/* Quadrant q with every 8x8 CU inside the picture NxN */
static charge undecided_quadrant(const encoder *enc, int q)
{
    int x0 = (enc->ctu_x << CTB_LOG2) + (q & 1) * 32, y0 = (enc->ctu_y << CTB_LOG2) + (q >> 1) * 32;
    charge total = {0, 0};

    if (inside(enc, x0, y0, 32)) {
        total.bits += SPLIT_FLAG_BITS;
        total.cycles++;
    }
    for (int j = 0; j < 32; j += 16)
        for (int i = 0; i < 32; i += 16)
            if (inside(enc, x0 + i, y0 + j, 16)) {
                total.bits += SPLIT_FLAG_BITS;
                total.cycles++;
            }
    for (int j = 0; j < 32; j += 8)
        for (int i = 0; i < 32; i += 8)
            if (inside(enc, x0 + i, y0 + j, 8)) {
                total.bits += NXN_BITS;
                total.cycles += NXN_CYCLES;
            }
    return total;
}

/* Quadrant q as decided: its CUs and the split nodes of 16x16 and 32x32 above them */
static charge decided_quadrant(const encoder *enc, int q)
{
    const ctu_decision *decision = &enc->decision;
    int x0 = (enc->ctu_x << CTB_LOG2) + (q & 1) * 32, y0 = (enc->ctu_y << CTB_LOG2) + (q >> 1) * 32;
    int nodes32 = 0, nodes16 = 0;
    charge total = {0, 0};

    for (int i = 0; i < decision->cu_count; i++) {
        const cu_decision *cu = &decision->cu[i];
        if ((cu->x & ~31) != x0 || (cu->y & ~31) != y0)
            continue;
        total.bits += cu_bits(cu->log2_size, cu->nxn);
        total.cycles += cu_cycles(cu->log2_size, cu->nxn);
        if (cu->log2_size >= 4) {
            total.bits += SPLIT_FLAG_BITS;
            total.cycles++;
        }
        if (cu->log2_size < 5 && inside(enc, x0, y0, 32))
            nodes32 = 1;
        if (cu->log2_size < 4 && inside(enc, cu->x & ~15, cu->y & ~15, 16))
            nodes16 |= 1 << (((cu->y >> 4) & 1) * 2 + ((cu->x >> 4) & 1));
    }
    int split_nodes = nodes32 + __builtin_popcount((unsigned)nodes16);
    total.bits += SPLIT_FLAG_BITS * split_nodes;
    total.cycles += split_nodes;
    return total;
}

static int groups_inside(const encoder *enc)
{
    int size = CTB_SIZE >> enc->job.qg_depth;
    int count = 0;

    for (int y = 0; y < CTB_SIZE; y += size)
        for (int x = 0; x < CTB_SIZE; x += size)
            if ((enc->ctu_x << CTB_LOG2) + x < enc->width8 && (enc->ctu_y << CTB_LOG2) + y < enc->height8)
                count++;
    return count;
}

/* Under a byte limit any CTU may start a dependent segment */
static int64_t segment_header_bits(const encoder *enc)
{
    return enc->job.slice_bytes ? SEGMENT_HEADER_BITS : 0;
}

/* Reserve of a CTU: the stateless bound of its minimal coding */
static int64_t minimal_node_bits(const encoder *enc, int x, int y, int log2_size)
{
    int size = 1 << log2_size;

    if (x >= enc->width8 || y >= enc->height8)
        return 0;
    if (!inside(enc, x, y, size) && log2_size > 3) {
        int half = size >> 1;
        return minimal_node_bits(enc, x, y, log2_size - 1) +
               minimal_node_bits(enc, x + half, y, log2_size - 1) +
               minimal_node_bits(enc, x, y + half, log2_size - 1) +
               minimal_node_bits(enc, x + half, y + half, log2_size - 1);
    }
    return STATELESS_REGULAR_BITS * (log2_size == 6 ? 9 : 6) + 5;
}

static int64_t reserve_bits(const encoder *enc)
{
    int luma = enc->job.sao_luma, chroma = enc->job.sao_chroma;
    int64_t sao_off = (luma || chroma) ? STATELESS_REGULAR_BITS * (2 + luma + chroma) : 0;

    return minimal_node_bits(enc, enc->ctu_x << CTB_LOG2, enc->ctu_y << CTB_LOG2, CTB_LOG2) +
           sao_off + TERMINATE_BITS + segment_header_bits(enc);
}

/* Frame set-up, after the parameter sets are written */
void allowance_frame_start(encoder *enc)
{
    allowance *allow = &enc->allow;
    int x = enc->ctu_x, y = enc->ctu_y;

    allow->final_bound = calloc((size_t)enc->ctb_count, sizeof(int64_t));
    allow->reserve = calloc((size_t)enc->ctb_count, sizeof(int64_t));
    allow->parameter_bits = 8 * (int64_t)enc->stream.size;
    for (int k = 0; k < enc->ctb_count; k++) {
        enc->ctu_x = k % enc->ctb_columns;
        enc->ctu_y = k / enc->ctb_columns;
        allow->reserve[k] = reserve_bits(enc);
    }
    enc->ctu_x = x;
    enc->ctu_y = y;
}

void allowance_free(encoder *enc)
{
    free(enc->allow.final_bound);
    free(enc->allow.reserve);
}

/* Room of CTU k in the cap, from the counts that jr_rc holds when it hands the CTU on. The
   coded CTUs are charged their reported shifts and every slice its header charge. */
int64_t room_of_ctu(const room_counts *counts, int k)
{
    int n = k - 2 > 0 ? k - 2 : 0;
    int64_t room = counts->cap - counts->parameter_bits -
                   (int64_t)SEGMENT_HEADER_BITS * counts->slices;

    if (counts->byte_limit)
        room -= (int64_t)SEGMENT_HEADER_BITS * n;
    for (int j = 0; j < n && counts->reported; j++)
        room -= counts->reported[j];
    for (int j = n; j < k; j++)
        room -= scaled(counts->final_bound[j]);
    for (int j = k + 1; j < counts->ctb_count; j++)
        room -= scaled(counts->reserve[j]);
    return room;
}

/* Largest final bound that fits both the per-CTU limit and the room, 3B <= 2V */
int64_t allowance_of_room(int64_t limit, int has_room, int64_t room)
{
    int64_t fit = room > 0 ? 2 * room / 3 : 0;

    if (!has_room || fit > limit)
        return limit;
    return fit;
}

static int64_t frame_room(const encoder *enc)
{
    const allowance *allow = &enc->allow;
    room_counts counts = {0};

    counts.cap = enc->job.cap_bits;
    counts.parameter_bits = allow->parameter_bits;
    for (int j = 0; j < enc->ctb_count; j++)
        counts.slices += enc->slice_start[j] == j;
    counts.byte_limit = enc->job.slice_bytes != 0;
    counts.ctb_count = enc->ctb_count;
    counts.reported = enc->rc ? enc->rc->bits : NULL;
    counts.final_bound = allow->final_bound;
    counts.reserve = allow->reserve;
    return room_of_ctu(&counts, enc->ctu_address);
}

/* Room of the current CTU, before its decision. A CTU whose room is below its own reserve
   is coded minimally from the start, as jr_rc marks it. jr_rc has no switch for this, so
   the mark does not wait for the bit allowance option, which stands for stage 2's drops. */
int allowance_room(encoder *enc)
{
    allowance *allow = &enc->allow;
    int address = enc->ctu_address;

    /* The first of two passes measures sizes for rate control, so the cap does not cut them */
    allow->has_room = enc->job.cap_bits != 0 && !(enc->rc && enc->rc->pass == 1);
    allow->room = allow->has_room ? frame_room(enc) : 0;
    allow->minimal_first = allow->has_room && 3 * allow->reserve[address] > 2 * allow->room;
    return allow->minimal_first;
}

/* The first check that refuses a bound and whose allowance is on, or -1 */
static int refusal(const encoder *enc, int64_t bits, int cycles)
{
    const allowance *allow = &enc->allow;

    if (enc->job.bit_allowance && bits > ctu_limit(enc))
        return DROP_LIMIT;
    if (enc->job.bit_allowance && allow->has_room && 3 * bits > 2 * allow->room)
        return DROP_ROOM;
    if (enc->job.coder_allowance && cycles > allow->budget)
        return DROP_CODER;
    return -1;
}

/* Split flags that precede each CU in coding order */
static void walk_flags(encoder *enc, int x, int y, int log2_size, int *next)
{
    allowance *allow = &enc->allow;
    const ctu_decision *decision = &enc->decision;
    int size = 1 << log2_size;

    if (x >= enc->width8 || y >= enc->height8 || *next >= decision->cu_count)
        return;
    const cu_decision *cu = &decision->cu[*next];
    int split = !(cu->x == x && cu->y == y && cu->log2_size == log2_size);
    if (inside(enc, x, y, size) && log2_size > 3) {
        int *flag = allow->flags[*next][allow->flag_count[*next]++];
        flag[0] = x;
        flag[1] = y;
        flag[2] = log2_size;
        flag[3] = split;
    }
    if (split) {
        int half = size >> 1;
        walk_flags(enc, x, y, log2_size - 1, next);
        walk_flags(enc, x + half, y, log2_size - 1, next);
        walk_flags(enc, x, y + half, log2_size - 1, next);
        walk_flags(enc, x + half, y + half, log2_size - 1, next);
        return;
    }
    (*next)++;
}

/* Releases the cu_qp_delta charge of every QG that ends before z-order position next8 */
static void release_groups(encoder *enc, int next8)
{
    allowance *allow = &enc->allow;
    int size = CTB_SIZE >> enc->job.qg_depth;
    int cells = (size >> 3) * (size >> 3);
    int x0 = enc->ctu_x << CTB_LOG2, y0 = enc->ctu_y << CTB_LOG2;
    int ended = 0;

    for (int y = 0; y < CTB_SIZE; y += size)
        for (int x = 0; x < CTB_SIZE; x += size)
            if (x0 + x < enc->width8 && y0 + y < enc->height8 &&
                z_index(x >> 3, y >> 3) + cells <= next8)
                ended++;
    if (allow->groups_charged == 1)
        ended = next8 >= 64;
    while (allow->groups_released < ended) {
        allow->bound -= QP_DELTA_BITS;
        allow->cycles -= QP_DELTA_CYCLES;
        allow->groups_released++;
    }
}

/* The pass has judged every TB of CU index: its non-residual syntax is charged at the
   adapted states and its worst-case charge released */
void allowance_cu_end(encoder *enc, int index, const coding_unit *cu)
{
    allowance *allow = &enc->allow;
    bin_sink sink = {0};

    if (allow->minimal)
        return;
    sink.contexts = allow->contexts;
    sink.bound = 1;
    sink.skip_residual = 1;
    for (int f = 0; f < allow->flag_count[index]; f++) {
        const int *flag = allow->flags[index][f];
        sink_bin(&sink, CTX_SPLIT_CU + split_flag_context(enc, flag[0], flag[1],
                                                          CTB_LOG2 - flag[2]), flag[3]);
    }
    code_coding_unit(enc, &sink, cu);
    allow->bound += (int64_t)((sink.bound_q8 + 255) >> 8) -
                    (cu_bits(cu->log2_size, cu->nxn) + SPLIT_FLAG_BITS * allow->flag_count[index]);
    allow->cycles += sink.cycles - (cu_cycles(cu->log2_size, cu->nxn) + allow->flag_count[index]);

    int next8 = 64;
    if (index + 1 < enc->decision.cu_count) {
        const cu_decision *following = &enc->decision.cu[index + 1];
        next8 = z_index((following->x & 63) >> 3, (following->y & 63) >> 3);
    }
    release_groups(enc, next8);
}

/* Start of the CTU's reconstruction pass, after its decision */
void allowance_ctu_start(encoder *enc)
{
    allowance *allow = &enc->allow;
    int address = enc->ctu_address;
    int whole = inside(enc, enc->ctu_x << CTB_LOG2, enc->ctu_y << CTB_LOG2, CTB_SIZE);
    int groups = groups_inside(enc);
    int wide = enc->decision.cu_count == 1 && enc->decision.cu[0].log2_size == 6;

    if (enc->slice_start[address] == address)
        contexts_init(allow->contexts, enc->job.qp);
    memcpy(allow->start_contexts, allow->contexts, NUM_CTX);
    allow->start_qpy = enc->last_qpy;
    allow->budget = coder_budget(enc);
    allow->minimal = allow->minimal_first;
    memset(allow->drops, 0, sizeof(allow->drops));
    allow->next_quadrant = 0;

    int64_t fixed_bits = sao_bits(enc) + TERMINATE_BITS + segment_header_bits(enc) +
                         (whole ? SPLIT_FLAG_BITS : 0);
    int fixed_cycles = 1 + (whole ? 1 : 0) + slice_cycles(enc);
    allow->bound = fixed_bits + (int64_t)QP_DELTA_BITS * groups;
    allow->cycles = fixed_cycles + QP_DELTA_CYCLES * groups;
    for (int q = 0; q < 4; q++) {
        charge undecided = undecided_quadrant(enc, q);
        allow->quadrant_charge[q] = undecided.bits;
        allow->quadrant_cycles[q] = undecided.cycles;
        allow->bound += undecided.bits;
        allow->cycles += undecided.cycles;
    }

    int next = 0;
    memset(allow->flag_count, 0, sizeof(allow->flag_count));
    walk_flags(enc, enc->ctu_x << CTB_LOG2, enc->ctu_y << CTB_LOG2, CTB_LOG2, &next);
    allow->groups_charged = wide ? 1 : groups;
    allow->groups_released = 0;

    /* A 64x64 CU rolls back to a start charge of its own */
    if (wide) {
        allow->bound = fixed_bits + QP_DELTA_BITS + CU64_BITS;
        allow->cycles = fixed_cycles + QP_DELTA_CYCLES + CU64_CYCLES;
        allow->next_quadrant = 4;
    }
}

/* After the CTU's last CU. A CTU whose final bound or count does not fit rolls back and is
   coded minimally, in the partition that the picture edge forces with the rough best
   modes. */
void allowance_ctu_finish(encoder *enc)
{
    allowance *allow = &enc->allow;

    if (allow->minimal) {
        allow->final_bound[enc->ctu_address] = allow->reserve[enc->ctu_address];
        return;
    }
    allow->final_bound[enc->ctu_address] = allow->bound;
    if (refusal(enc, allow->bound, allow->cycles) < 0)
        return;
    allowance_ctu_minimal(enc);
}

/* Minimal coding of the current CTU, from the states and QP before its pass */
void allowance_ctu_minimal(encoder *enc)
{
    allowance *allow = &enc->allow;

    memcpy(allow->contexts, allow->start_contexts, NUM_CTX);
    enc->last_qpy = allow->start_qpy;
    memset(allow->drops, 0, sizeof(allow->drops));
    allow->minimal = 1;
    allow->final_bound[enc->ctu_address] = allow->reserve[enc->ctu_address];
    rough_only_decide(enc);
    reconstruct_ctu(enc);
}

/* The pass reaches a CU: a quadrant it enters swaps its undecided charge for its decided one */
void allowance_cu_start(encoder *enc, const cu_decision *cu)
{
    allowance *allow = &enc->allow;
    int q = ((cu->y >> 5) & 1) * 2 + ((cu->x >> 5) & 1);

    if (allow->minimal)
        return;
    while (allow->next_quadrant <= q && allow->next_quadrant < 4) {
        int entered = allow->next_quadrant++;
        charge decided = decided_quadrant(enc, entered);
        allow->bound += decided.bits - allow->quadrant_charge[entered];
        allow->cycles += decided.cycles - allow->quadrant_cycles[entered];
    }
}

/* Admits or drops the residual of one TB, whose levels and reconstruction code_block has
   just made. A dropped TB is reconstructed as its prediction. Returns the nonzero count. */
int allowance_block(encoder *enc, transform_block *block, int mode, int x_current,
                    int y_current, int nonzero)
{
    allowance *allow = &enc->allow;
    int admitted = 0;

    if (nonzero && !allow->minimal) {
        uint8_t contexts[NUM_CTX];
        bin_sink sink = {0};

        memcpy(contexts, allow->contexts, NUM_CTX);
        sink.contexts = contexts;
        sink.bound = 1;
        code_residual(&sink, block->levels, block->log2_size, block->component, block->scan_index,
                      enc->job.sign_hiding, enc->job.transform_skip, block->transform_skip);
        int64_t bits = allow->bound + (int64_t)((sink.bound_q8 + 255) >> 8);
        int cycles = allow->cycles + sink.cycles;
        int reason = refusal(enc, bits, cycles);
        if (reason >= 0) {
            allow->drops[reason]++;
        } else {
            allow->bound = bits;
            allow->cycles = cycles;
            memcpy(allow->contexts, contexts, NUM_CTX);
            admitted = 1;
        }
    }
    if (admitted || !nonzero)
        return nonzero;

    /* Dropped: cbf 0 and the prediction as reconstruction */
    plane *target = &enc->recon[block->component];
    int size = 1 << block->log2_size;
    int32_t prediction[1024];

    memset(block->levels, 0, sizeof(int16_t) * (size_t)(size * size));
    predict_block(enc, block->component, block->x, block->y, block->log2_size, mode, REFS_RECON,
                  x_current, y_current, prediction);
    for (int j = 0; j < size; j++)
        for (int i = 0; i < size; i++)
            target->samples[(block->y + j) * target->stride + block->x + i] =
                (uint16_t)prediction[j * size + i];
    return 0;
}

/* Bytes of an RBSP after emulation prevention, the header's zeros carried into the data */
size_t escaped_size(const byte_buffer *header, const uint8_t *data, size_t size)
{
    size_t total = 0;
    int zeros = 0;

    for (size_t part = 0; part < 2; part++) {
        const uint8_t *bytes = part ? data : header->data;
        size_t count = part ? size : header->size;
        for (size_t i = 0; i < count; i++) {
            if (zeros >= 2 && bytes[i] <= 3) {
                total++;
                zeros = 0;
            }
            total++;
            zeros = bytes[i] == 0 ? zeros + 1 : 0;
        }
    }
    return total;
}

/* End of the CTU, after its terminating bin and any flush: its exact coder cycles */
void allowance_ctu_end(encoder *enc, uint64_t coded_bits)
{
    allowance *allow = &enc->allow;
    uint8_t contexts[NUM_CTX];
    bin_sink sink = {0};

    allow->coded_bits = coded_bits;

    memcpy(contexts, enc->contexts, NUM_CTX);
    sink.contexts = contexts;
    sink.bound = 1;
    code_ctu(enc, &sink);
    int total = sink.cycles;
    memset(&sink, 0, sizeof(sink));
    sink.contexts = contexts;
    sink.bound = 1;
    code_sao(enc, &sink);
    allow->exact_cycles = CTU_START_CYCLES + total + 1 + slice_cycles(enc);
    allow->tree_cycles = CTU_START_CYCLES + total - sink.cycles + 1 + slice_cycles(enc);
}

void allowance_record(encoder *enc)
{
    const allowance *allow = &enc->allow;

    buffer_printf(&enc->work_report, " bits %llu bound %lld", (unsigned long long)allow->coded_bits,
                  (long long)allow->final_bound[enc->ctu_address]);
    if (allow->has_room)
        buffer_printf(&enc->work_report, " room %lld allowance %lld", (long long)allow->room,
                      (long long)allowance_of_room(ctu_limit(enc), 1, allow->room));
    else
        buffer_printf(&enc->work_report, " room none");
    buffer_printf(&enc->work_report, " minimal %d cycles %d tree %d dropped %d,%d,%d",
                  allow->minimal, allow->exact_cycles, allow->tree_cycles,
                  allow->drops[DROP_LIMIT], allow->drops[DROP_ROOM], allow->drops[DROP_CODER]);
}

/* Bound of the current CTU as its REC_CTU word carries it, which the coder adds to the
   segment's size to decide a break */
int64_t allowance_segment_bound(const encoder *enc)
{
    return scaled(enc->allow.final_bound[enc->ctu_address]);
}
