/* Rate control: frame offset, SATD offsets, coder floor and two-pass frames */
#include <math.h>
#include <stdlib.h>
#include <string.h>
#include "model.h"

enum {
    FEEDBACK_LAG = 2,
    BITS_MAX = (1 << 20) - 1,
    OFFSET_MIN = -512,
    OFFSET_MAX = 511,
    HEADER_BITS = 560,
    SLICE_HEADER_BITS = 72,
    FLOOR_KNEE = 1724
};

static const int dither[16] = {15, 7, 11, 3, 13, 5, 9, 1, 14, 6, 10, 2, 12, 4, 8, 0};

/* Fixed-point helpers */

/* C leaves >> of a negative value to the compiler, so the floor is taken by hand */
static int asr(int value, int shift)
{
    return value >= 0 ? value >> shift : -((-value + (1 << shift) - 1) >> shift);
}

static int clip3(int low, int high, int value)
{
    return value < low ? low : value > high ? high : value;
}

static uint32_t add_saturated(uint32_t a, uint32_t b)
{
    return a + b < a ? 0xffffffffu : a + b;
}

static int log_table(int m)
{
    return (int)lround(128.0 * log2(1.0 + m / 128.0));
}

static uint32_t exp_table(int f)
{
    return (uint32_t)lround(256.0 * pow(2.0, f / 128.0));
}

int rc_log2(uint32_t x)
{
    int e = 31;

    if (x < 2)
        return 0;
    while (!(x >> e))
        e--;
    int m = e >= 7 ? (int)(x >> (e - 7)) & 127 : (int)(x << (7 - e)) & 127;
    return 128 * e + log_table(m);
}

static int slope(int qp)
{
    if (qp < 12)
        return 288;
    if (qp < 22)
        return 256;
    if (qp < 32)
        return 208;
    if (qp < 37)
        return 176;
    if (qp < 42)
        return 144;
    return 96;
}

/* Bits that CTU j would have spent at offset 0 */
static uint32_t virtual_bits(uint32_t bits, int offset)
{
    uint32_t t = bits * exp_table(offset & 127);
    int i = asr(offset, 7);

    return i >= 0 ? (t << i) >> 8 : t >> (8 - i);
}

/* Renormalization shifts of the arithmetic coder since its start. Every eight shifts
   leave one byte in the output or the carry buffer. */
uint64_t cabac_shifts(const cabac_coder *coder)
{
    return 8 * ((uint64_t)coder->out.size + (uint64_t)coder->buffered_count) +
           (uint64_t)(23 - coder->bits_left);
}

/* Frame set-up */
void ratectl_init(rate_control *rc, const jr_model_job *job, int ctu_count)
{
    memset(rc, 0, sizeof(*rc));
    rc->enabled = job->rc_enable;
    rc->qp = job->qp;
    rc->qg_depth = job->qg_depth;
    rc->bit_depth = job->p010 ? 10 : 8;
    rc->ctu_count = ctu_count;
    rc->target = job->target_bits;
    rc->cap = job->cap_bits;
    rc->two_pass = job->rc_enable && job->two_pass_ctus != 0 && ctu_count <= job->two_pass_ctus;
    rc->bits = calloc((size_t)ctu_count, sizeof(uint32_t));
    rc->first_bits = calloc((size_t)ctu_count, sizeof(uint32_t));
    rc->offset = calloc((size_t)ctu_count, sizeof(int));
    rc->reported = calloc((size_t)ctu_count, 1);
    rc->first_reported = calloc((size_t)ctu_count, 1);
}

void ratectl_free(rate_control *rc)
{
    free(rc->bits);
    free(rc->first_bits);
    free(rc->offset);
    free(rc->reported);
    free(rc->first_reported);
    memset(rc, 0, sizeof(*rc));
}

/* Pass 1 is the first of two, pass 2 the second, pass 0 a single pass */
void ratectl_start_pass(rate_control *rc, int pass)
{
    if (rc->pass == 1 && pass == 2)
        rc->first_slices = rc->slices;
    rc->pass = pass;
    rc->slices = 0;
    rc->satd_total = 0;
    memset(rc->bits, 0, (size_t)rc->ctu_count * sizeof(uint32_t));
    memset(rc->offset, 0, (size_t)rc->ctu_count * sizeof(int));
    memset(rc->reported, 0, (size_t)rc->ctu_count);
}

void ratectl_report(rate_control *rc, int first_pass, int address, uint64_t bits)
{
    uint32_t saturated = bits > BITS_MAX ? BITS_MAX : (uint32_t)bits;

    if (address < 0 || address >= rc->ctu_count)
        return;
    if (first_pass) {
        rc->first_bits[address] = saturated;
        rc->first_reported[address] = 1;
    } else {
        rc->bits[address] = saturated;
        rc->reported[address] = 1;
    }
}

/* The reports that CTU k may use are missing */
int ratectl_waiting(const rate_control *rc, int address)
{
    int used = address - FEEDBACK_LAG > 0 ? address - FEEDBACK_LAG : 0;
    const uint8_t *reported = rc->pass == 1 ? rc->first_reported : rc->reported;

    for (int j = 0; j < used; j++)
        if (!reported[j])
            return 1;
    if (rc->pass == 2)
        for (int j = 0; j < rc->ctu_count; j++)
            if (!rc->first_reported[j])
                return 1;
    return 0;
}

/* Frame offset D(k) in Q7 */
static int frame_offset(rate_control *rc, int address)
{
    int used = address - FEEDBACK_LAG > 0 ? address - FEEDBACK_LAG : 0;
    const uint32_t *bits = rc->pass == 1 ? rc->first_bits : rc->bits;
    int slices = rc->pass == 2 ? rc->first_slices : rc->slices;
    uint32_t header = HEADER_BITS + SLICE_HEADER_BITS * (uint32_t)slices;
    uint32_t target = rc->target;
    uint32_t spent = 0;

    if (rc->pass == 1 || (rc->pass == 0 && used == 0))
        return 0;

    if (rc->cap != 0 && rc->cap - (rc->cap >> 4) < target)
        target = rc->cap - (rc->cap >> 4);
    target = target > header ? target - header : 1;
    for (int j = 0; j < used; j++)
        spent = add_saturated(spent, bits[j]);
    uint32_t remaining = target > spent ? target - spent : 1;

    int offset;
    if (rc->pass == 2) {
        uint32_t first_total = 0, first_spent = 0;
        for (int j = 0; j < rc->ctu_count; j++)
            first_total = add_saturated(first_total, rc->first_bits[j]);
        for (int j = 0; j < used; j++)
            first_spent = add_saturated(first_spent, rc->first_bits[j]);
        offset = rc_log2(first_total - first_spent) - rc_log2(remaining);
    } else {
        uint32_t virtual_total = 0;
        for (int j = 0; j < used; j++)
            virtual_total = add_saturated(virtual_total, virtual_bits(bits[j], rc->offset[j]));
        offset = rc_log2(virtual_total) + rc_log2((uint32_t)(rc->ctu_count - used)) -
                 rc_log2((uint32_t)used) - rc_log2(remaining);
    }
    return clip3(OFFSET_MIN, OFFSET_MAX, offset);
}

/* QG QPs of CTU k, one per 16x16 block in z-order. Returns the CTU QP. */
int ratectl_ctu(rate_control *rc, int address, int slice_start, uint32_t satd_ctu,
                const uint32_t *satd_qg, int *qg_qp)
{
    int groups = 1 << (2 * rc->qg_depth);
    int blocks = 16 / groups;

    if (!rc->enabled) {
        for (int i = 0; i < 16; i++)
            qg_qp[i] = rc->qp;
        return rc->qp;
    }

    if (slice_start)
        rc->slices++;
    rc->satd_total = add_saturated(rc->satd_total, satd_ctu);

    int offset = frame_offset(rc, address);
    rc->offset[address] = offset;
    int frame_dq = asr(offset * slope(rc->qp), 7);

    int ctu_offset = 0;
    if (rc->satd_total != 0)
        ctu_offset = clip3(-64, 64, asr(rc_log2(satd_ctu) - rc_log2(rc->satd_total) +
                                        rc_log2((uint32_t)address + 1), 2));

    int floor_qp = 0;
    int floor_log = rc_log2(satd_ctu >> (rc->bit_depth - 8));
    if (floor_log > FLOOR_KNEE) {
        floor_qp = (10 * (floor_log - FLOOR_KNEE) + 127) >> 7;
        floor_qp = floor_qp > 51 ? 51 : floor_qp;
    }

    /* The first 2^m entries of the dither sit 16 / 2^m apart from 15 down, so a frame of
       fewer than eight QGs takes them down to centre them on the fraction */
    int total = rc->ctu_count * groups;
    int centre = total >= 8 ? 0 : total >= 4 ? 1 : total >= 2 ? 3 : 7;

    int low = rc->qp - 13 > 0 ? rc->qp - 13 : 0;
    int high = rc->qp + 12 < 51 ? rc->qp + 12 : 51;
    for (int g = 0; g < groups; g++) {
        int group_offset = 0;
        if (rc->qg_depth > 0 && satd_ctu != 0) {
            uint32_t satd = 0;
            for (int i = 0; i < blocks; i++)
                satd = add_saturated(satd, satd_qg[g * blocks + i]);
            group_offset = clip3(-48, 48, asr(rc_log2(satd) + 256 * rc->qg_depth -
                                              rc_log2(satd_ctu), 2));
        }
        int x = 16 * rc->qp + ctu_offset + group_offset + frame_dq;
        int q = asr(x + dither[(address * groups + g) & 15] - centre, 4);
        q = q > floor_qp ? q : floor_qp;
        q = clip3(low, high, q);
        for (int i = 0; i < blocks; i++)
            qg_qp[g * blocks + i] = q;
    }
    return qg_qp[0];
}

/* Flat entry for the unit testbench of jr_rc, one frame at a time in one global state */
static rate_control unit_state;

int jr_model_rc_frame(int rc_enable, int qp, int qg_depth, int p010, int ctu_count,
                      int two_pass_ctus, uint32_t target_bits, uint32_t cap_bits)
{
    jr_model_job job;

    jr_model_defaults(&job);
    job.rc_enable = rc_enable;
    job.qp = qp;
    job.qg_depth = qg_depth;
    job.p010 = p010;
    job.two_pass_ctus = two_pass_ctus;
    job.target_bits = target_bits;
    job.cap_bits = cap_bits;
    ratectl_free(&unit_state);
    ratectl_init(&unit_state, &job, ctu_count);
    ratectl_start_pass(&unit_state, unit_state.two_pass ? 1 : 0);
    return unit_state.two_pass ? 2 : 1;
}

int jr_model_rc_ctu(int pass1, int address, int slice_start, uint32_t satd_ctu,
                    const uint32_t *satd_qg, int *qg_qp)
{
    rate_control *rc = &unit_state;
    int pass = rc->two_pass ? (pass1 ? 1 : 2) : 0;

    if (address < 0 || address >= rc->ctu_count || (pass1 && !rc->two_pass))
        return -1;
    if (pass != rc->pass)
        ratectl_start_pass(rc, pass);
    if (ratectl_waiting(rc, address))
        return -2;
    return ratectl_ctu(rc, address, slice_start, satd_ctu, satd_qg, qg_qp);
}

void jr_model_rc_feedback(int pass1, int address, uint32_t bits)
{
    ratectl_report(&unit_state, unit_state.two_pass && pass1, address, bits);
}

int jr_model_rc_allowance(int p010)
{
    return 5 * 6144 * (p010 ? 10 : 8) / 3;
}

/* Frame room of the unit testbench's frame: the picture's geometry and the counts that jr_rc
   takes in, the stage-2 bounds given unscaled */
static encoder *unit_room;
static uint8_t *unit_bounded;
static int unit_slices;

int jr_model_rc_room_frame(int width, int height, int sao_luma, int sao_chroma, int byte_limit,
                           int slice_ctus, uint32_t cap_bits, uint32_t parameter_bits)
{
    if (unit_room) {
        allowance_free(unit_room);
        free(unit_room);
        free(unit_bounded);
    }
    unit_room = calloc(1, sizeof(encoder));
    unit_room->job.sao_luma = sao_luma;
    unit_room->job.sao_chroma = sao_chroma;
    unit_room->job.slice_bytes = byte_limit;
    unit_room->job.cap_bits = cap_bits;
    unit_room->job.p010 = unit_state.bit_depth == 10;
    unit_room->width8 = (width + 7) & ~7;
    unit_room->height8 = (height + 7) & ~7;
    unit_room->ctb_columns = (width + 63) >> 6;
    unit_room->ctb_count = unit_room->ctb_columns * ((height + 63) >> 6);
    if (unit_room->ctb_count != unit_state.ctu_count)
        return -1;
    allowance_frame_start(unit_room);
    unit_room->allow.parameter_bits = parameter_bits;
    unit_bounded = calloc((size_t)unit_room->ctb_count, 1);
    unit_slices = slice_ctus ? (unit_room->ctb_count + slice_ctus - 1) / slice_ctus : 1;
    return 0;
}

void jr_model_rc_bound(int address, int64_t bound)
{
    if (unit_room && address >= 0 && address < unit_room->ctb_count) {
        unit_room->allow.final_bound[address] = bound;
        unit_bounded[address] = 1;
    }
}

/* Allowance and minimal mark of CTU k, 0, or -2 while a report or bound is missing */
int jr_model_rc_room(int pass1, int address, uint32_t *allowance_bits, int *minimal)
{
    int64_t limit = jr_model_rc_allowance(unit_state.bit_depth == 10);
    int n = address - FEEDBACK_LAG > 0 ? address - FEEDBACK_LAG : 0;
    room_counts counts = {0};

    *allowance_bits = (uint32_t)limit;
    *minimal = 0;
    if (!unit_room || address < 0 || address >= unit_room->ctb_count)
        return -1;
    if (pass1 || unit_room->job.cap_bits == 0)
        return 0;
    for (int j = 0; j < n; j++)
        if (!unit_state.reported[j])
            return -2;
    for (int j = 0; j < address; j++)
        if (!unit_bounded[j])
            return -2;
    counts.cap = unit_room->job.cap_bits;
    counts.parameter_bits = unit_room->allow.parameter_bits;
    counts.slices = unit_slices;
    counts.byte_limit = unit_room->job.slice_bytes != 0;
    counts.ctb_count = unit_room->ctb_count;
    counts.reported = unit_state.bits;
    counts.final_bound = unit_room->allow.final_bound;
    counts.reserve = unit_room->allow.reserve;
    int64_t room = room_of_ctu(&counts, address);
    *allowance_bits = (uint32_t)allowance_of_room(limit, 1, room);
    *minimal = 3 * unit_room->allow.reserve[address] > 2 * room;
    return 0;
}
