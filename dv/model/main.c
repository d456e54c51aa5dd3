/* Command-line front end of the reference model */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "jr_model.h"

typedef struct option_entry {
    const char *name;
    size_t offset;
} option_entry;

static const option_entry job_options[] = {
    {"--width", offsetof(jr_model_job, width)},
    {"--height", offsetof(jr_model_job, height)},
    {"--qp", offsetof(jr_model_job, qp)},
    {"--qg-depth", offsetof(jr_model_job, qg_depth)},
    {"--slice-ctus", offsetof(jr_model_job, slice_ctus)},
    {"--slice-bytes", offsetof(jr_model_job, slice_bytes)},
    {"--deblock-disable", offsetof(jr_model_job, deblock_disable)},
    {"--beta-offset-div2", offsetof(jr_model_job, beta_offset_div2)},
    {"--tc-offset-div2", offsetof(jr_model_job, tc_offset_div2)},
    {"--sao-luma", offsetof(jr_model_job, sao_luma)},
    {"--sao-chroma", offsetof(jr_model_job, sao_chroma)},
    {"--sign-hiding", offsetof(jr_model_job, sign_hiding)},
    {"--transform-skip", offsetof(jr_model_job, transform_skip)},
    {"--cb-qp-offset", offsetof(jr_model_job, cb_qp_offset)},
    {"--cr-qp-offset", offsetof(jr_model_job, cr_qp_offset)},
    {"--quant-offset", offsetof(jr_model_job, quant_offset)},
    {"--rough-only", offsetof(jr_model_job, rough_only)},
    {"--rdo-candidates", offsetof(jr_model_job, rdo_candidates)},
    {"--qp-spread", offsetof(jr_model_job, qp_spread)},
    {"--exhaustive", offsetof(jr_model_job, exhaustive)},
    {"--rc-enable", offsetof(jr_model_job, rc_enable)},
    {"--two-pass", offsetof(jr_model_job, two_pass_ctus)},
    {"--target-bits", offsetof(jr_model_job, target_bits)},
    {"--cap-bits", offsetof(jr_model_job, cap_bits)},
    {"--sao-pattern", offsetof(jr_model_job, sao_pattern)},
    {"--same-depth", offsetof(jr_model_job, same_depth)},
    {"--split-chroma", offsetof(jr_model_job, split_chroma)},
    {"--mpm-candidates", offsetof(jr_model_job, mpm_candidates)},
    {"--drop64", offsetof(jr_model_job, drop64)},
    {"--work-limit", offsetof(jr_model_job, work_limit)},
    {"--work-budget", offsetof(jr_model_job, work_budget)},
    {"--ts-trial", offsetof(jr_model_job, ts_trial)},
    {"--bit-allowance", offsetof(jr_model_job, bit_allowance)},
    {"--coder-allowance", offsetof(jr_model_job, coder_allowance)},
    {"--coder-budget", offsetof(jr_model_job, coder_budget)},
    {"--search-same-depth", offsetof(jr_model_job, search_same_depth)},
    {"--search-snapshot", offsetof(jr_model_job, search_snapshot)},
    {"--exact64", offsetof(jr_model_job, exact64)},
    {"--rough-weight", offsetof(jr_model_job, rough_weight)},
    {"--decided-refs", offsetof(jr_model_job, decided_refs)},
    {"--decided-top", offsetof(jr_model_job, decided_top)},
    {"--mpm-skip64", offsetof(jr_model_job, mpm_skip64)},
    {"--source-below-left", offsetof(jr_model_job, source_below_left)},
    {"--early-stop", offsetof(jr_model_job, early_stop)},
    {"--rough-bits", offsetof(jr_model_job, rough_bits)},
    {"--rough-hadamard", offsetof(jr_model_job, rough_hadamard)},
    {"--rough-unfiltered", offsetof(jr_model_job, rough_unfiltered)},
    {"--split-bias", offsetof(jr_model_job, split_bias)},
    {"--nxn-bias", offsetof(jr_model_job, nxn_bias)},
    {"--decision-lambda", offsetof(jr_model_job, decision_lambda)},
    {"--ts-choice", offsetof(jr_model_job, ts_choice)},
    {"--mpm-fill", offsetof(jr_model_job, mpm_fill)},
    {"--rough-planar", offsetof(jr_model_job, rough_planar)},
    {"--rough-spread", offsetof(jr_model_job, rough_spread)},
};

static void usage(void)
{
    fprintf(stderr,
            "usage: jr_model -i source.yuv -o stream.hevc [--recon file] [--records file]\n"
            "                [--candidates file] [--sao file] [--work file] [--segments file]\n"
            "                [--format nv12|p010]\n"
            "                [job options]\n"
            "job options take an integer value:");
    for (size_t i = 0; i < sizeof(job_options) / sizeof(job_options[0]); i++)
        fprintf(stderr, "%s %s", i % 4 ? "" : "\n   ", job_options[i].name);
    fprintf(stderr, "\n");
}

/* Stream, recon, records, candidates, SAO, work and segment files */
enum { OUTPUTS = 7 };

int main(int argc, char **argv)
{
    jr_model_job job;
    const char *input = NULL, *output = NULL, *recon = NULL, *records = NULL, *candidates = NULL;
    const char *sao = NULL, *work = NULL, *segments = NULL;

    jr_model_defaults(&job);
    for (int i = 1; i < argc; i++) {
        const char *name = argv[i];
        const char *value = i + 1 < argc ? argv[i + 1] : NULL;
        int matched = 0;

        if (!value) {
            usage();
            return 2;
        }
        if (!strcmp(name, "-i")) {
            input = value;
        } else if (!strcmp(name, "-o")) {
            output = value;
        } else if (!strcmp(name, "--recon")) {
            recon = value;
        } else if (!strcmp(name, "--records")) {
            records = value;
        } else if (!strcmp(name, "--candidates")) {
            candidates = value;
        } else if (!strcmp(name, "--sao")) {
            sao = value;
        } else if (!strcmp(name, "--work")) {
            work = value;
        } else if (!strcmp(name, "--segments")) {
            segments = value;
        } else if (!strcmp(name, "--format")) {
            if (strcmp(value, "nv12") && strcmp(value, "p010")) {
                usage();
                return 2;
            }
            job.p010 = !strcmp(value, "p010");
        } else {
            for (size_t k = 0; k < sizeof(job_options) / sizeof(job_options[0]); k++)
                if (!strcmp(name, job_options[k].name)) {
                    *(int *)((char *)&job + job_options[k].offset) =
                        (int)(uint32_t)strtoll(value, NULL, 0);
                    matched = 1;
                }
            if (!matched) {
                usage();
                return 2;
            }
        }
        i++;
    }
    if (!input || !output) {
        usage();
        return 2;
    }
    if (jr_model_check(&job)) {
        fprintf(stderr, "jr_model: job refused\n");
        return 2;
    }

    /* Source frames: luma plane then the interleaved chroma plane, no padding */
    size_t sample_bytes = job.p010 ? 2 : 1;
    size_t stride = (size_t)job.width * sample_bytes;
    size_t frame_size = stride * (size_t)job.height * 3 / 2;
    uint8_t *picture = malloc(frame_size);
    FILE *file = fopen(input, "rb");
    FILE *outputs[OUTPUTS] = {NULL};
    const char *paths[OUTPUTS] = {output, recon, records, candidates, sao, work, segments};
    int status = 0, frames = 0;

    if (!file) {
        fprintf(stderr, "jr_model: cannot open %s\n", input);
        return 1;
    }
    for (int k = 0; k < OUTPUTS; k++)
        if (paths[k] && !(outputs[k] = fopen(paths[k], "wb"))) {
            fprintf(stderr, "jr_model: cannot write %s\n", paths[k]);
            return 1;
        }

    while (fread(picture, 1, frame_size, file) == frame_size) {
        jr_model_source source = {picture, picture + stride * (size_t)job.height, stride, stride};
        jr_model_result result;

        if (jr_model_encode(&job, &source, &result)) {
            fprintf(stderr, "jr_model: encode failed\n");
            return 1;
        }
        const void *data[OUTPUTS] = {result.stream, result.recon, result.records, result.candidates,
                                     result.sao, result.work, result.segments};
        size_t sizes[OUTPUTS] = {result.stream_size, result.recon_size, result.records_size,
                                 result.candidates_size, result.sao_size, result.work_size,
                                 result.segments_size};
        printf("frame %d: %zu bytes, QP sum %u\n", frames, result.stream_size, result.qp_sum);
        for (int k = 2; k < OUTPUTS; k++)
            if (outputs[k])
                fprintf(outputs[k], "frame %d\n", frames);
        for (int k = 0; k < OUTPUTS; k++)
            if (outputs[k] && fwrite(data[k], 1, sizes[k], outputs[k]) != sizes[k])
                status = 1;
        jr_model_release(&result);
        frames++;
    }
    fclose(file);
    for (int k = 0; k < OUTPUTS; k++)
        if (outputs[k] && fclose(outputs[k]))
            status = 1;
    free(picture);
    if (!frames) {
        fprintf(stderr, "jr_model: %s holds no whole frame of %zu bytes\n", input, frame_size);
        return 1;
    }
    if (status)
        fprintf(stderr, "jr_model: write failed\n");
    return status ? 1 : 0;
}
