/* Sample adaptive offset: statistics, decision, syntax, records and application */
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

        /* Truncated unary magnitudes, then the signs and band position or the class. The
           bypass bins behind a type bin form one string, which Cr continues. */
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

/* Statistics of one component of one CTU, taken right after its deblocking pass */
typedef struct sao_statistics {
    int64_t band_count[32];
    int64_t band_error[32];
    int64_t edge_count[4][5];
    int64_t edge_error[4][5];
} sao_statistics;

static const int edge_neighbours[4][2][2] = {
    {{-1, 0}, {1, 0}},
    {{0, -1}, {0, 1}},
    {{-1, -1}, {1, 1}},
    {{1, -1}, {-1, 1}},
};

static void gather_statistics(const encoder *enc, int component, int address,
                              sao_statistics *statistics)
{
    const plane *deblocked = &enc->filtered[component];
    const plane *source = &enc->source[component];
    int shift = component ? 1 : 0;
    int x0 = ((address % enc->ctb_columns) << CTB_LOG2) >> shift;
    int y0 = ((address / enc->ctb_columns) << CTB_LOG2) >> shift;
    int x_end = x0 + (CTB_SIZE >> shift), y_end = y0 + (CTB_SIZE >> shift);

    if (x_end > enc->width8 >> shift)
        x_end = enc->width8 >> shift;
    if (y_end > enc->height8 >> shift)
        y_end = enc->height8 >> shift;
    memset(statistics, 0, sizeof(*statistics));

    for (int y = y0; y < y_end; y++)
        for (int x = x0; x < x_end; x++) {
            int sample = deblocked->samples[y * deblocked->stride + x];
            int error = source->samples[y * source->stride + x] - sample;
            int band = sample >> (enc->bit_depth - 5);

            statistics->band_count[band]++;
            statistics->band_error[band] += error;

            /* Neighbours to the right of or below the CTB are not deblocked yet, so such
               samples stay out of the edge statistics */
            for (int class = 0; class < 4; class++) {
                int xa = x + edge_neighbours[class][0][0], ya = y + edge_neighbours[class][0][1];
                int xb = x + edge_neighbours[class][1][0], yb = y + edge_neighbours[class][1][1];
                if (xa < 0 || ya < 0 || xb < 0 || yb < 0 || xa >= x_end || xb >= x_end ||
                    ya >= y_end || yb >= y_end)
                    continue;
                int category = sao_edge_category(sample,
                                                 deblocked->samples[ya * deblocked->stride + xa],
                                                 deblocked->samples[yb * deblocked->stride + xb]);
                if (!category)
                    continue;
                statistics->edge_count[class][category]++;
                statistics->edge_error[class][category] += error;
            }
        }
}

/* Rounded mean error, halves toward zero, limited to the largest offset */
static int offset_magnitude(int64_t count, int64_t error, int limit)
{
    int magnitude = 0;

    for (int j = 1; j <= limit; j++)
        if ((2 * j - 1) * count < 2 * (error < 0 ? -error : error))
            magnitude++;
    return magnitude;
}

static int64_t distortion_change(int64_t count, int64_t error, int offset)
{
    return count * offset * offset - 2 * offset * error;
}

static int offset_bins(int offset, int limit)
{
    int magnitude = abs(offset);

    return magnitude == limit ? limit : magnitude + 1;
}

static int64_t choice_cost(int64_t distortion, int64_t lambda, int bins)
{
    return distortion * 256 + lambda * bins;
}

/* Distortion change of given parameters on one component's statistics */
static int64_t params_distortion(const sao_statistics *statistics, const sao_component *component)
{
    int64_t distortion = 0;

    for (int k = 0; k < 4; k++) {
        if (component->type == SAO_BAND) {
            int band = (component->band_position + k) & 31;
            distortion += distortion_change(statistics->band_count[band],
                                            statistics->band_error[band], component->offset[k]);
        } else if (component->type == SAO_EDGE) {
            distortion += distortion_change(statistics->edge_count[component->eo_class][k + 1],
                                            statistics->edge_error[component->eo_class][k + 1],
                                            component->offset[k]);
        }
    }
    return distortion;
}

/* Best band position of one component, without the type bins */
static int64_t band_choice(const sao_statistics *statistics, int limit, int64_t lambda,
                           sao_component *choice)
{
    int offsets[32];
    int64_t best = 0;

    for (int band = 0; band < 32; band++) {
        int magnitude = offset_magnitude(statistics->band_count[band],
                                         statistics->band_error[band], limit);
        offsets[band] = statistics->band_error[band] < 0 ? -magnitude : magnitude;
    }
    for (int position = 0; position < 32; position++) {
        sao_component candidate = {SAO_BAND, 0, position, {0, 0, 0, 0}};
        int bins = 5;
        for (int k = 0; k < 4; k++) {
            candidate.offset[k] = offsets[(position + k) & 31];
            bins += offset_bins(candidate.offset[k], limit) + (candidate.offset[k] != 0);
        }
        int64_t cost = choice_cost(params_distortion(statistics, &candidate), lambda, bins);
        if (position == 0 || cost < best) {
            best = cost;
            *choice = candidate;
        }
    }
    return best;
}

/* Edge offset of one class for one component, with only the offset bins */
static int64_t edge_choice(const sao_statistics *statistics, int class, int limit,
                           int64_t lambda, sao_component *choice)
{
    int bins = 0;

    memset(choice, 0, sizeof(*choice));
    choice->type = SAO_EDGE;
    choice->eo_class = class;
    for (int k = 0; k < 4; k++) {
        int64_t count = statistics->edge_count[class][k + 1];
        int64_t error = statistics->edge_error[class][k + 1];
        int magnitude = offset_magnitude(count, error, limit);
        if (k < 2)
            choice->offset[k] = error > 0 ? magnitude : 0;
        else
            choice->offset[k] = error < 0 ? -magnitude : 0;
        bins += offset_bins(choice->offset[k], limit);
    }
    return choice_cost(params_distortion(statistics, choice), lambda, bins);
}

/* Luma alone, or Cb and Cr together: off, band offset, then edge classes 0 to 3 */
static int64_t type_choice(const sao_statistics *statistics, int first, int last, int limit,
                           int64_t lambda, sao_params *params)
{
    sao_component candidate[3];
    int64_t best = choice_cost(0, lambda, 1);
    int64_t cost = choice_cost(0, lambda, 2);

    for (int c = first; c <= last; c++)
        memset(&params->component[c], 0, sizeof(params->component[c]));

    for (int c = first; c <= last; c++)
        cost += band_choice(&statistics[c], limit, lambda, &candidate[c]);
    if (cost < best) {
        best = cost;
        for (int c = first; c <= last; c++)
            params->component[c] = candidate[c];
    }

    for (int class = 0; class < 4; class++) {
        cost = choice_cost(0, lambda, 2 + 2);
        for (int c = first; c <= last; c++)
            cost += edge_choice(&statistics[c], class, limit, lambda, &candidate[c]);
        if (cost < best) {
            best = cost;
            for (int c = first; c <= last; c++)
                params->component[c] = candidate[c];
        }
    }
    return best;
}

static int64_t merge_distortion(const encoder *enc, const sao_statistics *statistics,
                                const sao_params *neighbour)
{
    int64_t distortion = 0;

    for (int c = 0; c < 3; c++)
        if (sao_component_enabled(enc, c))
            distortion += params_distortion(&statistics[c], &neighbour->component[c]);
    return distortion;
}

static void sao_decide(encoder *enc, int address, sao_params *params)
{
    sao_statistics statistics[3];
    int limit = sao_offset_limit(enc->bit_depth);
    int x0 = (address % enc->ctb_columns) << CTB_LOG2;
    int y0 = (address / enc->ctb_columns) << CTB_LOG2;
    int64_t lambda = lambda_q8(enc->qpy_map[map_index(enc, x0, y0)], enc->bit_depth);
    int left = sao_merge_left_allowed(enc, address);
    int up = sao_merge_up_allowed(enc, address);
    int64_t cost = choice_cost(0, lambda, left + up);

    for (int c = 0; c < 3; c++)
        if (sao_component_enabled(enc, c))
            gather_statistics(enc, c, address, &statistics[c]);

    memset(params, 0, sizeof(*params));
    if (enc->job.sao_luma)
        cost += type_choice(statistics, 0, 0, limit, lambda, params);
    if (enc->job.sao_chroma)
        cost += type_choice(statistics, 1, 2, limit, lambda, params);

    /* Ties go to merge-left, then merge-up, then the new parameters */
    int choice = 0;
    if (up) {
        int64_t merge = choice_cost(
            merge_distortion(enc, statistics, &enc->sao[address - enc->ctb_columns]), lambda,
            1 + left);
        if (merge <= cost) {
            cost = merge;
            choice = 2;
        }
    }
    if (left) {
        int64_t merge =
            choice_cost(merge_distortion(enc, statistics, &enc->sao[address - 1]), lambda, 1);
        if (merge <= cost)
            choice = 1;
    }
    params->merge_left = choice == 1;
    params->merge_up = choice == 2;
}

/* Loop filter of the current CTU: its deblocking pass on a copy of the reconstruction,
   which intra prediction still reads unfiltered, then its SAO parameters */
void loop_filter_ctu(encoder *enc)
{
    int address = enc->ctu_address;
    sao_params *params = &enc->sao[address];

    for (int c = 0; c < 3; c++) {
        int shift = c ? 1 : 0;
        int size = CTB_SIZE >> shift;
        int x0 = (enc->ctu_x << CTB_LOG2) >> shift, y0 = (enc->ctu_y << CTB_LOG2) >> shift;
        const plane *from = &enc->recon[c];
        plane *to = &enc->filtered[c];
        for (int y = y0; y < y0 + size; y++)
            memcpy(to->samples + y * to->stride + x0, from->samples + y * from->stride + x0,
                   (size_t)size * sizeof(uint16_t));
    }
    if (!enc->job.deblock_disable)
        deblock_ctu(enc, enc->filtered, address);

    /* A minimal CTU keeps SAO off */
    memset(params, 0, sizeof(*params));
    if (enc->job.sao_pattern && !enc->allow.minimal)
        sao_pattern(enc, address, params);
    else if ((enc->job.sao_luma || enc->job.sao_chroma) && !enc->allow.minimal)
        sao_decide(enc, address, params);
    sao_resolve(enc, address, params);
}

/* Application, H.265 clause 8.7.3, on the deblocked picture */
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

static void sao_apply_picture(encoder *enc)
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

/* The whole picture is deblocked once the last CTU has passed */
void loop_filter_finish(encoder *enc)
{
    for (int c = 0; c < 3; c++)
        memcpy(enc->recon[c].samples, enc->filtered[c].samples,
               (size_t)enc->recon[c].stride * (size_t)enc->recon[c].height * sizeof(uint16_t));
    sao_apply_picture(enc);
}
