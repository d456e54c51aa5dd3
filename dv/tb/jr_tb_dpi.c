/* Testbench helpers: register map, sparse memory, stream, model and decoder checks */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "jr_venc_regs.h"
#include "jr_model.h"

/* The simulator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

/* Register map, taken from the software header only */
typedef struct {
    const char *name;
    uint32_t value;
} reg_entry;

#define REG(x) {#x, x}
static const reg_entry reg_table[] = {
    REG(JR_ID_VALUE), REG(JR_REG_ID), REG(JR_REG_BUILD), REG(JR_REG_CTRL),
    REG(JR_REG_STATUS), REG(JR_REG_IRQ_STATUS), REG(JR_REG_IRQ_ENABLE), REG(JR_REG_JOB_PUSH),
    REG(JR_REG_JOB_REFUSE), REG(JR_REG_RESULT_BYTES), REG(JR_REG_RESULT_QP_SUM),
    REG(JR_REG_RESULT_FLAGS), REG(JR_REG_RESULT_OFFSET), REG(JR_REG_RESULT_POP),
    REG(JR_REG_RING_BASE), REG(JR_REG_RING_SIZE), REG(JR_REG_RING_WPTR), REG(JR_REG_RING_RPTR),
    REG(JR_REG_RING_THRESH), REG(JR_REG_JOB_SRC_LUMA), REG(JR_REG_JOB_SRC_CHROMA),
    REG(JR_REG_JOB_SRC_STRIDE), REG(JR_REG_JOB_PIC_SIZE), REG(JR_REG_JOB_FORMAT),
    REG(JR_REG_JOB_REC_LUMA), REG(JR_REG_JOB_REC_CHROMA), REG(JR_REG_JOB_REC_STRIDE),
    REG(JR_REG_JOB_QP), REG(JR_REG_JOB_TARGET_BITS), REG(JR_REG_JOB_CAP_BITS),
    REG(JR_REG_JOB_SLICE), REG(JR_REG_JOB_LF), REG(JR_REG_JOB_CODING),
    REG(JR_REG_JOB_WORK_BUDGET), REG(JR_REG_JOB_UNIT_EN), REG(JR_REG_JOB_CODER_BUDGET),
    REG(JR_BUILD_BIT_DEPTH_SHIFT), REG(JR_BUILD_BIT_DEPTH_MASK), REG(JR_BUILD_MAX_W64_SHIFT),
    REG(JR_BUILD_MAX_W64_MASK), REG(JR_BUILD_RDO_CAND_SHIFT), REG(JR_BUILD_RDO_CAND_MASK),
    REG(JR_CTRL_ABORT), REG(JR_STATUS_BUSY), REG(JR_STATUS_ABORTING), REG(JR_STATUS_QUEUE_SHIFT),
    REG(JR_STATUS_QUEUE_MASK), REG(JR_STATUS_RESULTS_SHIFT), REG(JR_STATUS_RESULTS_MASK),
    REG(JR_IRQ_FRAME_DONE), REG(JR_IRQ_QUEUE_SPACE), REG(JR_IRQ_RING_SPACE), REG(JR_IRQ_ERROR),
    REG(JR_IRQ_ABORT_DONE), REG(JR_REFUSE_FULL), REG(JR_REFUSE_ALIGN), REG(JR_REFUSE_SIZE),
    REG(JR_REFUSE_FORMAT), REG(JR_REFUSE_QP), REG(JR_REFUSE_UNIT_EN), REG(JR_REFUSE_RANGE),
    REG(JR_REFUSE_RING),
    REG(JR_RESULT_VALID), REG(JR_RESULT_ERR_READ), REG(JR_RESULT_ERR_WRITE),
    REG(JR_RESULT_ABORTED), REG(JR_RESULT_OVERSIZE_SEG), REG(JR_RESULT_TAG_SHIFT),
    REG(JR_RESULT_TAG_MASK), REG(JR_RESULT_CTUS_SHIFT), REG(JR_RESULT_CTUS_MASK),
    REG(JR_PIC_WIDTH_SHIFT), REG(JR_PIC_WIDTH_MASK), REG(JR_PIC_HEIGHT_SHIFT),
    REG(JR_PIC_HEIGHT_MASK), REG(JR_FORMAT_P010), REG(JR_REC_STRIDE_MASK), REG(JR_REC_ENABLE),
    REG(JR_QP_QP_SHIFT), REG(JR_QP_QP_MASK), REG(JR_QP_QG_DEPTH_SHIFT), REG(JR_QP_QG_DEPTH_MASK),
    REG(JR_QP_RC_ENABLE), REG(JR_QP_TWO_PASS_SHIFT), REG(JR_QP_TWO_PASS_MASK),
    REG(JR_SLICE_CTUS_SHIFT), REG(JR_SLICE_CTUS_MASK), REG(JR_SLICE_BYTES_SHIFT),
    REG(JR_SLICE_BYTES_MASK), REG(JR_LF_DEBLOCK_DISABLE), REG(JR_LF_BETA_SHIFT),
    REG(JR_LF_BETA_MASK), REG(JR_LF_TC_SHIFT), REG(JR_LF_TC_MASK), REG(JR_LF_SAO_LUMA),
    REG(JR_LF_SAO_CHROMA), REG(JR_CODING_SDH), REG(JR_CODING_TS), REG(JR_CODING_ROUGH_ONLY),
    REG(JR_CODING_CB_OFFSET_SHIFT), REG(JR_CODING_CB_OFFSET_MASK), REG(JR_CODING_CR_OFFSET_SHIFT),
    REG(JR_CODING_CR_OFFSET_MASK), REG(JR_CODING_QOFFSET_SHIFT), REG(JR_CODING_QOFFSET_MASK),
    REG(JR_WORK_BUDGET_MASK), REG(JR_CODER_BUDGET_MASK), REG(JR_UNIT_EN_ALL),
};

uint32_t jr_tb_reg(const char *name)
{
    for (size_t i = 0; i < sizeof reg_table / sizeof reg_table[0]; i++)
        if (strcmp(reg_table[i].name, name) == 0)
            return reg_table[i].value;
    fprintf(stderr, "jr_tb_reg: %s is not in the register header\n", name);
    exit(2);
}

/* Sparse byte memory, 4 KB pages allocated on first write */
#define PAGE_BITS 12
#define PAGE_SIZE (1u << PAGE_BITS)
static uint8_t *pages[1u << (32 - PAGE_BITS)];

static uint8_t *page_of(uint32_t addr, int create)
{
    uint32_t index = addr >> PAGE_BITS;
    if (!pages[index] && create)
        pages[index] = (uint8_t *)calloc(PAGE_SIZE, 1);
    return pages[index];
}

static uint8_t mem_byte(uint32_t addr)
{
    uint8_t *page = page_of(addr, 0);
    return page ? page[addr & (PAGE_SIZE - 1)] : 0;
}

static void mem_set(uint32_t addr, uint8_t value)
{
    page_of(addr, 1)[addr & (PAGE_SIZE - 1)] = value;
}

void jr_tb_mem_clear(void)
{
    for (size_t i = 0; i < sizeof pages / sizeof pages[0]; i++) {
        free(pages[i]);
        pages[i] = NULL;
    }
}

void jr_tb_mem_fill(uint32_t addr, uint32_t length, int value)
{
    for (uint32_t i = 0; i < length; i++)
        mem_set(addr + i, (uint8_t)value);
}

void jr_tb_mem_read_beat(uint32_t addr, svBitVecVal *data)
{
    for (int word = 0; word < 4; word++) {
        uint32_t value = 0;
        for (int b = 0; b < 4; b++)
            value |= (uint32_t)mem_byte(addr + word * 4 + b) << (8 * b);
        data[word] = value;
    }
}

void jr_tb_mem_write_beat(uint32_t addr, const svBitVecVal *data, uint32_t strobe)
{
    for (int b = 0; b < 16; b++)
        if (strobe & (1u << b))
            mem_set(addr + b, (uint8_t)(data[b / 4] >> (8 * (b % 4))));
}

uint32_t jr_tb_mem_read32(uint32_t addr)
{
    uint32_t value = 0;
    for (int b = 0; b < 4; b++)
        value |= (uint32_t)mem_byte(addr + b) << (8 * b);
    return value;
}

/* Host copy of the stream, in ring order */
static uint8_t *stream;
static uint64_t stream_size, stream_capacity;

void jr_tb_stream_reset(void)
{
    stream_size = 0;
}

void jr_tb_stream_take(uint32_t addr, uint32_t length)
{
    if (stream_size + length > stream_capacity) {
        stream_capacity = 2 * (stream_size + length) + 65536;
        stream = (uint8_t *)realloc(stream, stream_capacity);
    }
    for (uint32_t i = 0; i < length; i++)
        stream[stream_size++] = mem_byte(addr + i);
}

unsigned long long jr_tb_stream_size(void)
{
    return stream_size;
}

/* Source pictures and model results, one slot per job in flight */
#define SLOTS 4

typedef struct {
    int width, height, p010;
    uint8_t *luma, *chroma;
    size_t row_bytes;
} picture;

typedef struct {
    jr_model_result result;
    int valid;
    int line_count;
    char **lines;
    int sao_count;
    char **sao_lines;
    int work_count;
    char **work_lines;
    int segment_count;
    char **segment_lines;
} model_slot;

/* Splits a text in place into one string per line */
static char **split_lines(char *text, size_t size, int *count)
{
    int lines = 0;
    for (size_t i = 0; i < size; i++)
        if (text[i] == '\n')
            lines++;
    char **out = (char **)calloc(lines + 1, sizeof(char *));
    int line = 0;
    char *start = text;
    for (size_t i = 0; i < size; i++)
        if (text[i] == '\n') {
            text[i] = 0;
            out[line++] = start;
            start = text + i + 1;
        }
    *count = lines;
    return out;
}

static picture sources[SLOTS];
static model_slot models[SLOTS];

/* Decision options of the model, set once per test from its plusargs */
static int option_same_depth, option_split_chroma, option_mpm_candidates, option_drop64;
static int option_work_limit, option_ts_trial, option_work_budget;

/* The job's JOB_WORK_BUDGET, which the model's work limit plans against */
void jr_tb_model_work_budget(int budget)
{
    option_work_budget = budget;
}

void jr_tb_model_options(int same_depth, int split_chroma, int mpm_candidates, int drop64,
                         int work_limit, int ts_trial)
{
    option_same_depth = same_depth;
    option_split_chroma = split_chroma;
    option_mpm_candidates = mpm_candidates;
    option_drop64 = drop64;
    option_work_limit = work_limit;
    option_ts_trial = ts_trial;
}

/* Allowances of the model, also set once per test */
static int option_bit_allowance, option_coder_allowance, option_coder_budget;

void jr_tb_model_allowances(int bit_allowance, int coder_allowance, int coder_budget)
{
    option_bit_allowance = bit_allowance;
    option_coder_allowance = coder_allowance;
    option_coder_budget = coder_budget;
}

/* Early termination applied in the model's decision, for the tests that ask for it */
static int option_early_stop;

void jr_tb_model_early_stop(int on)
{
    option_early_stop = on;
}

/* Job fields that jr_tb_model_run does not take, set before each run */
static int option_slice_bytes;

void jr_tb_model_job_extra(int slice_bytes, int work_budget)
{
    option_slice_bytes = slice_bytes;
    option_work_budget = work_budget;
}

/* Loads frame number `frame` of a raw NV12 or P010 file into the memory model */
int jr_tb_source_load(int slot, const char *path, int frame, int width, int height, int p010,
                      uint32_t luma_addr, uint32_t chroma_addr, uint32_t stride)
{
    picture *pic = &sources[slot % SLOTS];
    FILE *file = fopen(path, "rb");
    if (!file) {
        printf("source %s cannot be opened (make sources writes it)\n", path);
        return -1;
    }
    free(pic->luma);
    free(pic->chroma);
    pic->width = width;
    pic->height = height;
    pic->p010 = p010;
    pic->row_bytes = (size_t)width * (p010 ? 2 : 1);
    size_t luma_bytes = pic->row_bytes * height;
    size_t chroma_bytes = pic->row_bytes * (height / 2);
    pic->luma = (uint8_t *)malloc(luma_bytes);
    pic->chroma = (uint8_t *)malloc(chroma_bytes);
    fseek(file, (long)((luma_bytes + chroma_bytes) * frame), SEEK_SET);
    size_t got = fread(pic->luma, 1, luma_bytes, file);
    got += fread(pic->chroma, 1, chroma_bytes, file);
    fclose(file);
    if (got != luma_bytes + chroma_bytes) {
        printf("source %s is short\n", path);
        return -1;
    }
    for (int y = 0; y < height; y++)
        for (size_t x = 0; x < pic->row_bytes; x++)
            mem_set(luma_addr + y * stride + (uint32_t)x, pic->luma[y * pic->row_bytes + x]);
    for (int y = 0; y < height / 2; y++)
        for (size_t x = 0; x < pic->row_bytes; x++)
            mem_set(chroma_addr + y * stride + (uint32_t)x, pic->chroma[y * pic->row_bytes + x]);
    return 0;
}

int jr_tb_model_run(int slot, int qp, int qg_depth, int slice_ctus, int deblock_disable,
                    int beta, int tc, int sao_luma, int sao_chroma, int sign_hiding,
                    int transform_skip, int cb_offset, int cr_offset, int quant_offset,
                    int rough_only, int rdo_candidates, int rc_enable, int two_pass_ctus,
                    uint32_t target_bits, uint32_t cap_bits)
{
    picture *pic = &sources[slot % SLOTS];
    model_slot *model = &models[slot % SLOTS];
    if (model->valid)
        jr_model_release(&model->result);
    model->valid = 0;
    free(model->lines);
    model->lines = NULL;
    model->line_count = 0;
    free(model->sao_lines);
    model->sao_lines = NULL;
    model->sao_count = 0;
    free(model->work_lines);
    model->work_lines = NULL;
    model->work_count = 0;
    free(model->segment_lines);
    model->segment_lines = NULL;
    model->segment_count = 0;

    jr_model_job job;
    jr_model_defaults(&job);
    job.width = pic->width;
    job.height = pic->height;
    job.p010 = pic->p010;
    job.qp = qp;
    job.qg_depth = qg_depth;
    job.slice_ctus = slice_ctus;
    job.deblock_disable = deblock_disable;
    job.beta_offset_div2 = beta;
    job.tc_offset_div2 = tc;
    job.sao_luma = sao_luma;
    job.sao_chroma = sao_chroma;
    job.sign_hiding = sign_hiding;
    job.transform_skip = transform_skip;
    job.cb_qp_offset = cb_offset;
    job.cr_qp_offset = cr_offset;
    job.quant_offset = quant_offset;
    job.rough_only = rough_only;
    job.rdo_candidates = rdo_candidates;
    job.qp_spread = 0;
    job.rc_enable = rc_enable;
    job.two_pass_ctus = two_pass_ctus;
    job.target_bits = target_bits;
    job.cap_bits = cap_bits;
    job.same_depth = option_same_depth;
    job.split_chroma = option_split_chroma;
    job.mpm_candidates = option_mpm_candidates;
    job.drop64 = option_drop64;
    job.work_limit = option_work_limit;
    job.work_budget = option_work_budget;
    job.ts_trial = option_ts_trial;
    job.bit_allowance = option_bit_allowance;
    job.coder_allowance = option_coder_allowance;
    job.coder_budget = option_coder_budget;
    job.slice_bytes = option_slice_bytes;
    job.early_stop = option_early_stop;
    if (jr_model_check(&job) != 0) {
        printf("the model refuses the job\n");
        return -1;
    }
    jr_model_source planes = {pic->luma, pic->chroma, pic->row_bytes, pic->row_bytes};
    if (jr_model_encode(&job, &planes, &model->result) != 0) {
        printf("the model failed to encode the job\n");
        return -1;
    }
    model->valid = 1;

    /* one string per CTU line */
    model->lines = split_lines(model->result.records, model->result.records_size,
                               &model->line_count);
    model->sao_lines = split_lines(model->result.sao, model->result.sao_size, &model->sao_count);
    model->work_lines = split_lines(model->result.work, model->result.work_size,
                                    &model->work_count);
    model->segment_lines = split_lines(model->result.segments, model->result.segments_size,
                                       &model->segment_count);
    return 0;
}

/* 0 when two slots hold the same stream, reconstruction and records, 1 when they differ
   and -1 when either has no model run */
int jr_tb_model_same(int slot, int other)
{
    const jr_model_result *a = &models[slot % SLOTS].result;
    const jr_model_result *b = &models[other % SLOTS].result;
    if (!models[slot % SLOTS].valid || !models[other % SLOTS].valid)
        return -1;
    if (a->stream_size != b->stream_size || a->recon_size != b->recon_size ||
        a->records_size != b->records_size)
        return 1;
    if (memcmp(a->stream, b->stream, a->stream_size) || memcmp(a->recon, b->recon, a->recon_size) ||
        memcmp(a->records, b->records, a->records_size))
        return 1;
    return 0;
}

/* The model's slice segments: count, one line each as its segments file has them, and
   the oversize flag, or -1 and "" without a model run */
int jr_tb_model_segment_count(int slot)
{
    model_slot *model = &models[slot % SLOTS];
    return model->valid ? model->segment_count : -1;
}

const char *jr_tb_model_segment(int slot, int index)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid || index < 0 || index >= model->segment_count)
        return "";
    return model->segment_lines[index];
}

int jr_tb_model_oversize(int slot)
{
    model_slot *model = &models[slot % SLOTS];
    return model->valid ? model->result.oversize_segment : -1;
}

int jr_tb_model_records(int slot)
{
    model_slot *model = &models[slot % SLOTS];
    return model->valid ? model->line_count : -1;
}

const char *jr_tb_model_record(int slot, int index)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid || index < 0 || index >= model->line_count)
        return "";
    return model->lines[index];
}

int jr_tb_model_sao_count(int slot)
{
    model_slot *model = &models[slot % SLOTS];
    return model->valid ? model->sao_count : -1;
}

const char *jr_tb_model_sao(int slot, int index)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid || index < 0 || index >= model->sao_count)
        return "";
    return model->sao_lines[index];
}

/* Stream bytes and the sum of the CTU QPs of the model's frame, or -1 */
int jr_tb_model_stream_bytes(int slot)
{
    model_slot *model = &models[slot % SLOTS];
    return model->valid ? (int)model->result.stream_size : -1;
}

int jr_tb_model_qp_sum(int slot)
{
    model_slot *model = &models[slot % SLOTS];
    int sum = 0;
    if (!model->valid)
        return -1;
    for (int i = 0; i < model->line_count; i++) {
        int address, x, y, qp;
        if (sscanf(model->lines[i], "ctu %d x %d y %d qp %d", &address, &x, &y, &qp) != 4)
            return -1;
        sum += qp;
    }
    return sum;
}

/* Blocks the model's 64x64 reuse saved in CTU ctu (its work report), or -1 */
int jr_tb_model_reuse(int slot, int ctu)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid)
        return -1;
    int found = -1;
    for (int i = 0; i < model->work_count; i++) {
        int address, candidates, blocks, reuse;
        if (sscanf(model->work_lines[i], "ctu %d candidates %d blocks %d reuse64 %d", &address,
                   &candidates, &blocks, &reuse) == 4 &&
            address == ctu)
            found = reuse;
    }
    return found;
}

/* The work plan of CTU ctu in the model's work report: 0, or -1 when it has none */
int jr_tb_model_plan(int slot, int ctu, int *plan, int *steps, int *removed)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid)
        return -1;
    for (int i = 0; i < model->work_count; i++) {
        int address;
        const char *fields = strstr(model->work_lines[i], " plan ");
        if (sscanf(model->work_lines[i], "ctu %d", &address) == 1 && address == ctu && fields &&
            sscanf(fields, " plan %d steps %d removed %d", plan, steps, removed) == 3)
            return 0;
    }
    return -1;
}

/* The model's decision-pass work of one CTU, as its work report has it */
const char *jr_tb_model_work(int slot, int index)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid || index < 0 || index >= model->work_count)
        return "";
    return model->work_lines[index];
}

/* Allowance fields of one CTU's work report: 0, or -1 when they are missing */
int jr_tb_model_allowance(int slot, int index, int *minimal, int *cycles, int *limit_drops,
                          int *room_drops, int *coder_drops, long long *bits, long long *bound)
{
    const char *line = jr_tb_model_work(slot, index);
    const char *size = strstr(line, " bits ");
    const char *state = strstr(line, " minimal ");

    if (!size || !state || sscanf(size, " bits %lld bound %lld", bits, bound) != 2 ||
        sscanf(state, " minimal %d cycles %d tree %*d dropped %d,%d,%d", minimal, cycles,
               limit_drops, room_drops, coder_drops) != 5)
        return -1;
    return 0;
}

/* Byte offset of the n-th start code (n from 0) in the model stream, or -1 */
int jr_tb_model_nal_offset(int slot, int n)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid)
        return -1;
    const uint8_t *bytes = model->result.stream;
    for (size_t i = 0; i + 3 < model->result.stream_size; i++)
        if (bytes[i] == 0 && bytes[i + 1] == 0 && bytes[i + 2] == 0 && bytes[i + 3] == 1) {
            if (n-- == 0)
                return (int)i;
            i += 3;
        }
    return -1;
}

/* Picture buffers for the comparisons, in the source layout with stride width */
static uint8_t *read_recon(uint32_t luma_addr, uint32_t chroma_addr, uint32_t stride, int width,
                           int height, int p010, size_t *size)
{
    size_t row = (size_t)width * (p010 ? 2 : 1);
    *size = row * height + row * (height / 2);
    uint8_t *out = (uint8_t *)malloc(*size);
    for (int y = 0; y < height; y++)
        for (size_t x = 0; x < row; x++)
            out[y * row + x] = mem_byte(luma_addr + y * stride + (uint32_t)x);
    for (int y = 0; y < height / 2; y++)
        for (size_t x = 0; x < row; x++)
            out[row * height + y * row + x] = mem_byte(chroma_addr + y * stride + (uint32_t)x);
    return out;
}

/* Bytes that differ from `value` between the end of each row and the stride, and in the
   stride after the last row */
int jr_tb_guard_check(uint32_t addr, uint32_t stride, uint32_t row_bytes, int rows, int value)
{
    int changed = 0;
    for (int y = 0; y <= rows; y++)
        for (uint32_t x = (y < rows ? row_bytes : 0); x < stride; x++)
            if (mem_byte(addr + y * stride + x) != (uint8_t)value)
                changed++;
    return changed;
}

static void report_difference(const char *what, const uint8_t *expected, const uint8_t *seen,
                              size_t size, int width, int height, int p010)
{
    size_t row = (size_t)width * (p010 ? 2 : 1);
    size_t count = 0, first = size;
    for (size_t i = 0; i < size; i++)
        if (expected[i] != seen[i]) {
            if (first == size)
                first = i;
            count++;
        }
    if (!count)
        return;
    const char *plane = first < row * height ? "luma" : "chroma";
    size_t offset = first < row * height ? first : first - row * height;
    printf("  %s: %zu bytes differ, first in %s at x %zu y %zu (expected %02x, seen %02x)\n", what,
           count, plane, (offset % row) / (p010 ? 2 : 1), offset / row, expected[first],
           seen[first]);
}

/* Writes the frame's stream, decodes it with ffmpeg and compares the picture with the
   written-back reconstruction. Returns 0 when they agree. */
int jr_tb_decode_check(const char *folder, const char *name, unsigned long long stream_start,
                       uint32_t bytes, int width, int height, int p010, uint32_t rec_luma,
                       uint32_t rec_chroma, uint32_t rec_stride)
{
    char stream_path[512], decoded_path[512], log_path[512], command[2048];
    snprintf(stream_path, sizeof stream_path, "%s/%s.hevc", folder, name);
    snprintf(decoded_path, sizeof decoded_path, "%s/%s.yuv", folder, name);
    snprintf(log_path, sizeof log_path, "%s/%s.ffmpeg.log", folder, name);
    if (stream_start + bytes > stream_size) {
        printf("  %s: only %llu of its %u stream bytes were read from the ring\n", name,
               (unsigned long long)(stream_size - stream_start), bytes);
        return -1;
    }
    FILE *file = fopen(stream_path, "wb");
    if (!file) {
        printf("  %s: cannot write %s\n", name, stream_path);
        return -1;
    }
    fwrite(stream + stream_start, 1, bytes, file);
    fclose(file);
    remove(decoded_path);
    snprintf(command, sizeof command,
             "ffmpeg -nostdin -v error -y -i %s -f rawvideo -pix_fmt %s %s > %s 2>&1", stream_path,
             p010 ? "p010le" : "nv12", decoded_path, log_path);
    int status = system(command);
    file = fopen(log_path, "rb");
    long log_size = 0;
    if (file) {
        fseek(file, 0, SEEK_END);
        log_size = ftell(file);
        fclose(file);
    }
    if (status != 0 || log_size != 0) {
        printf("  %s: ffmpeg reported errors (status %d), see %s\n", name, status, log_path);
        return -1;
    }

    size_t size;
    uint8_t *recon = read_recon(rec_luma, rec_chroma, rec_stride, width, height, p010, &size);
    uint8_t *decoded = (uint8_t *)calloc(size, 1);
    file = fopen(decoded_path, "rb");
    size_t got = file ? fread(decoded, 1, size, file) : 0;
    int extra = file ? fgetc(file) != EOF : 0;
    if (file)
        fclose(file);
    int result = 0;
    if (got != size || extra) {
        printf("  %s: the decoded picture has the wrong size\n", name);
        result = -1;
    } else if (memcmp(recon, decoded, size) != 0) {
        report_difference("decoded picture against the RTL recon", decoded, recon, size, width,
                          height, p010);
        result = -1;
    }
    free(recon);
    free(decoded);
    return result;
}

int jr_tb_model_recon_check(int slot, int width, int height, int p010, uint32_t rec_luma,
                            uint32_t rec_chroma, uint32_t rec_stride)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid)
        return -1;
    size_t size;
    uint8_t *recon = read_recon(rec_luma, rec_chroma, rec_stride, width, height, p010, &size);
    int result = 0;
    if (model->result.recon_size != size) {
        printf("  model recon has %zu bytes, expected %zu\n", model->result.recon_size, size);
        result = -1;
    } else if (memcmp(recon, model->result.recon, size) != 0) {
        report_difference("model recon against the RTL recon", model->result.recon, recon, size,
                          width, height, p010);
        result = -1;
    }
    free(recon);
    return result;
}

/* Compares `bytes` stream bytes with the start of the model stream; whole streams when
   `whole` is set */
int jr_tb_model_stream_check(int slot, unsigned long long stream_start, uint32_t bytes, int whole)
{
    model_slot *model = &models[slot % SLOTS];
    if (!model->valid || stream_start + bytes > stream_size)
        return -1;
    const uint8_t *seen = stream + stream_start;
    const uint8_t *expected = model->result.stream;
    size_t common = bytes < model->result.stream_size ? bytes : model->result.stream_size;
    for (size_t i = 0; i < common; i++)
        if (seen[i] != expected[i]) {
            printf("  stream differs from the model at byte %zu of %u (model %02x, RTL %02x)\n", i,
                   bytes, expected[i], seen[i]);
            return -1;
        }
    if ((whole && bytes != model->result.stream_size) || bytes > model->result.stream_size) {
        printf("  stream has %u bytes, the model's %zu\n", bytes, model->result.stream_size);
        return -1;
    }
    return 0;
}

int jr_tb_mkdir(const char *path)
{
    char command[1024];
    snprintf(command, sizeof command, "mkdir -p %s", path);
    return system(command);
}

/* Compares two ranges of the captured stream */
int jr_tb_stream_compare(unsigned long long first, unsigned long long second, uint32_t bytes)
{
    if (first + bytes > stream_size || second + bytes > stream_size)
        return -1;
    return memcmp(stream + first, stream + second, bytes) ? -1 : 0;
}

/* Slice segments of a frame in the captured stream, parsed from the stream alone */
#define MAX_SEGMENTS 8192

typedef struct {
    int address;
    int bytes;
    int dependent;
} stream_segment;

static stream_segment segments[MAX_SEGMENTS];
static int segment_total;

static int read_bit(const uint8_t *rbsp, int size, int *position)
{
    if (*position >= 8 * size)
        return -1;
    int bit = (rbsp[*position >> 3] >> (7 - (*position & 7))) & 1;
    (*position)++;
    return bit;
}

/* Returns the number of slice segment NAL units (type 20) between stream_start and
   stream_start + bytes, or -1 when a header cannot be read. dependent_enabled is the PPS
   flag, address_bits the length of slice_segment_address. */
int jr_tb_stream_segments(unsigned long long stream_start, uint32_t bytes, int dependent_enabled,
                          int address_bits)
{
    if (stream_start + bytes > stream_size)
        return -1;
    const uint8_t *data = stream + stream_start;
    segment_total = 0;

    size_t i = 0;
    while (i + 4 <= bytes) {
        if (!(data[i] == 0 && data[i + 1] == 0 && data[i + 2] == 0 && data[i + 3] == 1)) {
            i++;
            continue;
        }
        size_t begin = i + 4;
        size_t end = begin;
        while (end + 4 <= bytes &&
               !(data[end] == 0 && data[end + 1] == 0 && data[end + 2] == 0 && data[end + 3] == 1))
            end++;
        if (end + 4 > bytes)
            end = bytes;
        i = end;
        if (end - begin < 3 || ((data[begin] >> 1) & 63) != 20)
            continue;
        if (segment_total == MAX_SEGMENTS)
            return -1;

        /* Header bits without emulation prevention */
        uint8_t rbsp[16];
        int size = 0, zeros = 0;
        for (size_t k = begin + 2; k < end && size < (int)sizeof rbsp; k++) {
            if (zeros >= 2 && data[k] == 3) {
                zeros = 0;
                continue;
            }
            zeros = data[k] == 0 ? zeros + 1 : 0;
            rbsp[size++] = data[k];
        }
        int position = 0;
        int first = read_bit(rbsp, size, &position);
        read_bit(rbsp, size, &position);
        int leading = 0;
        while (read_bit(rbsp, size, &position) == 0 && leading < 8)
            leading++;
        if (first < 0 || leading != 0)
            return -1;
        stream_segment *segment = &segments[segment_total++];
        segment->address = 0;
        segment->dependent = 0;
        segment->bytes = (int)(end - begin);
        if (!first) {
            if (dependent_enabled)
                segment->dependent = read_bit(rbsp, size, &position);
            for (int b = 0; b < address_bits; b++)
                segment->address = (segment->address << 1) | read_bit(rbsp, size, &position);
            if (segment->dependent < 0 || segment->address < 0)
                return -1;
        }
    }
    return segment_total;
}

int jr_tb_segment_address(int index)
{
    return index >= 0 && index < segment_total ? segments[index].address : -1;
}

int jr_tb_segment_bytes(int index)
{
    return index >= 0 && index < segment_total ? segments[index].bytes : -1;
}

int jr_tb_segment_dependent(int index)
{
    return index >= 0 && index < segment_total ? segments[index].dependent : -1;
}

#ifdef __cplusplus
}
#endif
