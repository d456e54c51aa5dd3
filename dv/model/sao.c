/* Sample adaptive offset: parameters, syntax and application */
#include <stdlib.h>
#include <string.h>
#include "model.h"

static const char *const component_names[3] = {"y", "cb", "cr"};

int sao_offset_limit(int bit_depth)
{
    int depth = bit_depth < 10 ? bit_depth : 10;

    return (1 << (depth - 5)) - 1;
}

int sao_component_enabled(const encoder *enc, int component)
{
    return component ? enc->job.sao_chroma : enc->job.sao_luma;
}

/* Merge candidates, H.265 clause 7.3.8.3 */
int sao_merge_left_allowed(const encoder *enc, int address)
{
    return address % enc->ctb_columns > 0 && address - 1 >= enc->slice_start[address];
}

int sao_merge_up_allowed(const encoder *enc, int address)
{
    return address >= enc->ctb_columns &&
           address - enc->ctb_columns >= enc->slice_start[address];
}

/* Resolves the merge flags into the parameters the CTU applies. A flag that the syntax
   cannot carry at this CTU is cleared, and a component the slice leaves off is off. */
void sao_resolve(const encoder *enc, int address, sao_params *params)
{
    if (params->merge_left && !sao_merge_left_allowed(enc, address))
        params->merge_left = 0;
    if (params->merge_left)
        params->merge_up = 0;
    if (params->merge_up && !sao_merge_up_allowed(enc, address))
        params->merge_up = 0;

    if (params->merge_left || params->merge_up) {
        int source = params->merge_left ? address - 1 : address - enc->ctb_columns;
        int left = params->merge_left, up = params->merge_up;
        *params = enc->sao[source];
        params->merge_left = left;
        params->merge_up = up;
        return;
    }
    for (int c = 0; c < 3; c++) {
        sao_component *component = &params->component[c];
        if (!sao_component_enabled(enc, c))
            memset(component, 0, sizeof(*component));
        if (component->type == SAO_OFF)
            memset(component, 0, sizeof(*component));
    }
    params->component[2].type = params->component[1].type;
    params->component[2].eo_class = params->component[1].eo_class;
}

/* SAO syntax of one CTU, H.265 clause 7.3.8.3 with the binarizations of clause 9.3.3 */
void code_sao_params(const encoder *enc, bin_sink *sink, int address, const sao_params *params)
{
    int limit = sao_offset_limit(enc->bit_depth);

    if (!enc->job.sao_luma && !enc->job.sao_chroma)
        return;
    if (sao_merge_left_allowed(enc, address)) {
        sink_bin(sink, CTX_SAO_MERGE, params->merge_left);
        if (params->merge_left)
            return;
    }
    if (sao_merge_up_allowed(enc, address)) {
        sink_bin(sink, CTX_SAO_MERGE, params->merge_up);
        if (params->merge_up)
            return;
    }

    for (int c = 0; c < 3; c++) {
        const sao_component *component = &params->component[c];
        if (!sao_component_enabled(enc, c))
            continue;

        if (c < 2) {
            sink_bin(sink, CTX_SAO_TYPE, component->type != SAO_OFF);
            if (component->type != SAO_OFF)
                sink_bypass(sink, component->type == SAO_EDGE, 1);
        }
        if (component->type == SAO_OFF)
            continue;

        /* Truncated unary magnitudes, all bypass */
        for (int i = 0; i < 4; i++) {
            int magnitude = abs(component->offset[i]);
            for (int k = 0; k < magnitude; k++)
                sink_bypass(sink, 1, 1);
            if (magnitude < limit)
                sink_bypass(sink, 0, 1);
        }

        if (component->type == SAO_BAND) {
            for (int i = 0; i < 4; i++)
                if (component->offset[i])
                    sink_bypass(sink, component->offset[i] < 0, 1);
            sink_bypass(sink, (uint32_t)component->band_position, 5);
        } else if (c < 2) {
            sink_bypass(sink, (uint32_t)component->eo_class, 2);
        }
    }
}

void code_sao(const encoder *enc, bin_sink *sink)
{
    code_sao_params(enc, sink, enc->ctu_address, &enc->sao[enc->ctu_address]);
}

/* Record line of one CTU, with only the values that the syntax carries */
void record_sao(encoder *enc)
{
    const sao_params *params = &enc->sao[enc->ctu_address];

    buffer_printf(&enc->sao_records, "sao %d", enc->ctu_address);
    if (!enc->job.sao_luma && !enc->job.sao_chroma) {
        buffer_printf(&enc->sao_records, " none\n");
        return;
    }
    if (params->merge_left || params->merge_up) {
        buffer_printf(&enc->sao_records, " merge %s\n", params->merge_left ? "left" : "up");
        return;
    }
    for (int c = 0; c < 3; c++) {
        const sao_component *component = &params->component[c];
        if (!sao_component_enabled(enc, c))
            continue;
        buffer_printf(&enc->sao_records, " %s ", component_names[c]);
        if (component->type == SAO_OFF) {
            buffer_printf(&enc->sao_records, "off");
            continue;
        }
        if (component->type == SAO_BAND)
            buffer_printf(&enc->sao_records, "band %d", component->band_position);
        else
            buffer_printf(&enc->sao_records, "edge %d", component->eo_class);
        buffer_printf(&enc->sao_records, " %d,%d,%d,%d", component->offset[0],
                      component->offset[1], component->offset[2], component->offset[3]);
    }
    buffer_printf(&enc->sao_records, "\n");
}

/* Test pattern in place of the decision. CTU k takes case (k + seed) of the table below,
   so a picture of a few CTUs already reaches band positions at both ends, every edge class
   in both components, offsets at their limits and both merges. */
enum {
    PATTERN_CASES = 10
};

static uint32_t pattern_random(uint32_t *state)
{
    *state = *state * 1103515245u + 12345u;
    return (*state >> 16) & 0x7fff;
}

static void pattern_offsets(sao_component *component, int limit, int style, uint32_t *state)
{
    for (int i = 0; i < 4; i++) {
        int magnitude;
        switch (style) {
        case 0:
            magnitude = limit;
            break;
        case 1:
            magnitude = i & 1 ? limit : (int)(pattern_random(state) % (uint32_t)(limit + 1));
            break;
        default:
            magnitude = (int)(pattern_random(state) % (uint32_t)(limit + 1));
            break;
        }
        if (component->type == SAO_EDGE)
            component->offset[i] = i < 2 ? magnitude : -magnitude;
        else
            component->offset[i] = (i == 1 || (i == 3 && style != 0)) ? -magnitude : magnitude;
    }
}

static void pattern_component(sao_component *component, int type, int value, int limit,
                              int style, uint32_t *state)
{
    memset(component, 0, sizeof(*component));
    component->type = type;
    if (type == SAO_BAND)
        component->band_position = value;
    else if (type == SAO_EDGE)
        component->eo_class = value;
    if (type != SAO_OFF)
        pattern_offsets(component, limit, style, state);
}

static int random_value(int type, uint32_t *state)
{
    return (int)(pattern_random(state) % (type == SAO_BAND ? 32u : 4u));
}

static void random_params(sao_params *params, int limit, uint32_t *state)
{
    int luma_type = (int)(pattern_random(state) % 3);
    int chroma_type = (int)(pattern_random(state) % 3);

    pattern_component(&params->component[0], luma_type, random_value(luma_type, state), limit, 2,
                      state);
    pattern_component(&params->component[1], chroma_type, random_value(chroma_type, state),
                      limit, 2, state);
    pattern_component(&params->component[2], chroma_type,
                      chroma_type == SAO_BAND ? random_value(chroma_type, state)
                                              : params->component[1].eo_class,
                      limit, 2, state);
}

static void sao_pattern(const encoder *enc, int address, sao_params *params)
{
    static const struct {
        int merge;
        int luma_type, luma_value;
        int cb_type, cb_value;
        int cr_band;
        int style;
    } cases[PATTERN_CASES] = {
        {0, SAO_BAND, 0, SAO_BAND, 31, 28, 0},
        {0, SAO_EDGE, 0, SAO_EDGE, 1, 0, 0},
        {1, SAO_OFF, 0, SAO_OFF, 0, 0, 2},
        {0, SAO_EDGE, 2, SAO_EDGE, 3, 0, 1},
        {0, SAO_BAND, 31, SAO_BAND, 0, 29, 1},
        {2, SAO_OFF, 0, SAO_OFF, 0, 0, 2},
        {0, SAO_EDGE, 3, SAO_EDGE, 2, 0, 2},
        {0, SAO_EDGE, 1, SAO_EDGE, 0, 0, 1},
        {0, SAO_OFF, 0, SAO_BAND, 15, 30, 2},
        {0, SAO_BAND, 29, SAO_OFF, 0, 0, 2},
    };
    int limit = sao_offset_limit(enc->bit_depth);
    int index = (address + enc->job.sao_pattern) % PATTERN_CASES;
    uint32_t state = (uint32_t)(address * 7919 + enc->job.sao_pattern);

    memset(params, 0, sizeof(*params));
    params->merge_left = cases[index].merge == 1;
    params->merge_up = cases[index].merge == 2;
    if (params->merge_left || params->merge_up) {
        /* Where the merge is not possible the CTU codes random parameters of its own */
        if ((params->merge_left && sao_merge_left_allowed(enc, address)) ||
            (params->merge_up && sao_merge_up_allowed(enc, address)))
            return;
        params->merge_left = 0;
        params->merge_up = 0;
        random_params(params, limit, &state);
        return;
    }
    pattern_component(&params->component[0], cases[index].luma_type, cases[index].luma_value,
                      limit, cases[index].style, &state);
    pattern_component(&params->component[1], cases[index].cb_type, cases[index].cb_value, limit,
                      cases[index].style, &state);
    pattern_component(&params->component[2], cases[index].cb_type,
                      cases[index].cb_type == SAO_BAND ? cases[index].cr_band
                                                       : cases[index].cb_value,
                      limit, cases[index].style == 0 ? 0 : 2, &state);
}

/* Parameters of the current CTU: the test pattern, or off */
void sao_decide_ctu(encoder *enc)
{
    sao_params *params = &enc->sao[enc->ctu_address];

    memset(params, 0, sizeof(*params));
    if (enc->job.sao_pattern)
        sao_pattern(enc, enc->ctu_address, params);
    sao_resolve(enc, enc->ctu_address, params);
}

/* Application, H.265 clause 8.7.3, on the deblocked picture */
static const int edge_neighbours[4][2][2] = {
    {{-1, 0}, {1, 0}},
    {{0, -1}, {0, 1}},
    {{-1, -1}, {1, 1}},
    {{1, -1}, {-1, 1}},
};

static int sign_of(int value)
{
    return (value > 0) - (value < 0);
}

int sao_edge_category(int sample, int first, int second)
{
    static const int category[5] = {1, 2, 0, 3, 4};

    return category[2 + sign_of(sample - first) + sign_of(sample - second)];
}

int sao_band_category(const sao_component *component, int sample, int bit_depth)
{
    int band = sample >> (bit_depth - 5);
    int k = (band - component->band_position) & 31;

    return k < 4 ? k + 1 : 0;
}

static void apply_ctb(const encoder *enc, const plane *input, plane *output,
                      const sao_component *params, int x0, int y0, int size, int width,
                      int height)
{
    int maximum = (1 << enc->bit_depth) - 1;
    int shift = enc->bit_depth - (enc->bit_depth < 10 ? enc->bit_depth : 10);

    for (int y = y0; y < y0 + size && y < height; y++)
        for (int x = x0; x < x0 + size && x < width; x++) {
            int sample = input->samples[y * input->stride + x];
            int category;

            if (params->type == SAO_BAND) {
                category = sao_band_category(params, sample, enc->bit_depth);
            } else {
                const int (*offsets)[2] = edge_neighbours[params->eo_class];
                int xa = x + offsets[0][0], ya = y + offsets[0][1];
                int xb = x + offsets[1][0], yb = y + offsets[1][1];
                /* Loop filtering across slices is enabled in every slice, so only the
                   picture edge stops an edge offset */
                if (xa < 0 || ya < 0 || xb < 0 || yb < 0 || xa >= width || xb >= width ||
                    ya >= height || yb >= height)
                    continue;
                category = sao_edge_category(sample, input->samples[ya * input->stride + xa],
                                             input->samples[yb * input->stride + xb]);
            }
            if (!category)
                continue;
            int value = sample + (params->offset[category - 1] << shift);
            output->samples[y * output->stride + x] =
                (uint16_t)(value < 0 ? 0 : value > maximum ? maximum : value);
        }
}

void sao_apply_picture(encoder *enc)
{
    for (int c = 0; c < 3; c++) {
        if (!sao_component_enabled(enc, c))
            continue;
        plane *output = &enc->recon[c];
        plane input = *output;
        size_t bytes = (size_t)output->stride * (size_t)output->height * sizeof(uint16_t);
        int shift = c ? 1 : 0;

        input.samples = malloc(bytes);
        memcpy(input.samples, output->samples, bytes);
        for (int address = 0; address < enc->ctb_count; address++) {
            const sao_component *params = &enc->sao[address].component[c];
            if (params->type == SAO_OFF)
                continue;
            apply_ctb(enc, &input, output, params,
                      ((address % enc->ctb_columns) << CTB_LOG2) >> shift,
                      ((address / enc->ctb_columns) << CTB_LOG2) >> shift, CTB_SIZE >> shift,
                      enc->width8 >> shift, enc->height8 >> shift);
        }
        free(input.samples);
    }
}
