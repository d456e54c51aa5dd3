/* Library check: encodes in sequence and in parallel threads give the same results */
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "jr_model.h"

typedef struct encode_task {
    jr_model_job job;
    jr_model_source source;
    jr_model_result result;
    int status;
} encode_task;

static void *run_task(void *argument)
{
    encode_task *task = argument;
    task->status = jr_model_encode(&task->job, &task->source, &task->result);
    return NULL;
}

static int same_result(const jr_model_result *a, const jr_model_result *b)
{
    return a->stream_size == b->stream_size && a->recon_size == b->recon_size &&
           a->records_size == b->records_size && a->candidates_size == b->candidates_size &&
           a->work_size == b->work_size && !memcmp(a->work, b->work, a->work_size) &&
           !memcmp(a->stream, b->stream, a->stream_size) &&
           !memcmp(a->recon, b->recon, a->recon_size) &&
           !memcmp(a->records, b->records, a->records_size) &&
           !memcmp(a->candidates, b->candidates, a->candidates_size);
}

static void fill_picture(uint8_t *data, int width, int height, int p010, unsigned seed)
{
    size_t samples = (size_t)width * (size_t)height * 3 / 2;
    unsigned state = seed;

    for (size_t i = 0; i < samples; i++) {
        size_t x = i % (size_t)width, y = i / (size_t)width;
        state = state * 1103515245u + 12345u;
        unsigned value = (unsigned)((x * 3 + y * 5) & 0xff) ^ ((state >> 16) & 0x1f);
        if (p010) {
            unsigned word = (value << 2 | (state >> 8 & 3)) << 6;
            data[2 * i] = (uint8_t)word;
            data[2 * i + 1] = (uint8_t)(word >> 8);
        } else {
            data[i] = (uint8_t)value;
        }
    }
}

int main(void)
{
    enum { TASKS = 4 };
    encode_task tasks[TASKS], reference[TASKS];
    pthread_t threads[TASKS];
    uint8_t *pictures[TASKS];
    int passed = 0, failed = 0;

    for (int t = 0; t < TASKS; t++) {
        encode_task *task = &tasks[t];
        jr_model_defaults(&task->job);
        task->job.width = 136;
        task->job.height = 72;
        task->job.p010 = t & 1;
        task->job.qp = 20 + 6 * t;
        task->job.rough_only = t == 3;
        task->job.sign_hiding = 1;
        size_t bytes = task->job.p010 ? 2 : 1;
        size_t stride = (size_t)task->job.width * bytes;
        pictures[t] = malloc(stride * (size_t)task->job.height * 3 / 2);
        fill_picture(pictures[t], task->job.width, task->job.height, task->job.p010, (unsigned)t);
        task->source.luma = pictures[t];
        task->source.chroma = pictures[t] + stride * (size_t)task->job.height;
        task->source.luma_stride = stride;
        task->source.chroma_stride = stride;
        reference[t] = *task;
        run_task(&reference[t]);
    }

    for (int t = 0; t < TASKS; t++)
        pthread_create(&threads[t], NULL, run_task, &tasks[t]);
    for (int t = 0; t < TASKS; t++)
        pthread_join(threads[t], NULL);

    for (int t = 0; t < TASKS; t++) {
        int ok = !tasks[t].status && !reference[t].status && reference[t].result.stream_size > 0 &&
                 same_result(&tasks[t].result, &reference[t].result);
        printf("%s library-thread-%d\n", ok ? "PASS" : "FAIL", t);
        ok ? passed++ : failed++;
        jr_model_release(&tasks[t].result);
        jr_model_release(&reference[t].result);
        free(pictures[t]);
    }

    /* Flat entry gives the same stream as the structured one */
    {
        jr_model_job job;
        jr_model_defaults(&job);
        job.width = 72;
        job.height = 40;
        job.qp = 30;
        uint8_t *picture = malloc(72 * 40 * 3 / 2);
        fill_picture(picture, 72, 40, 0, 7u);
        jr_model_source source = {picture, picture + 72 * 40, 72, 72};
        jr_model_result result;
        static uint8_t stream[1 << 16], recon[72 * 40 * 3 / 2];
        static char records[1 << 16];
        int stream_size = 0, recon_size = 0, records_size = 0;
        int status = jr_model_encode_flat((const int *)&job, (int)(sizeof(job) / sizeof(int)),
                                          picture, stream, sizeof(stream), &stream_size, recon,
                                          sizeof(recon), &recon_size, records, sizeof(records),
                                          &records_size);
        int ok = !status && !jr_model_encode(&job, &source, &result) &&
                 (size_t)stream_size == result.stream_size &&
                 !memcmp(stream, result.stream, result.stream_size) &&
                 (size_t)recon_size == result.recon_size &&
                 !memcmp(recon, result.recon, result.recon_size) &&
                 (size_t)records_size == result.records_size;
        int small = jr_model_encode_flat((const int *)&job, 3, picture, stream, 16, &stream_size,
                                         recon, sizeof(recon), &recon_size, records,
                                         sizeof(records), &records_size) == -10;
        printf("%s library-flat\n", ok ? "PASS" : "FAIL");
        ok ? passed++ : failed++;
        printf("%s library-flat-capacity\n", small ? "PASS" : "FAIL");
        small ? passed++ : failed++;
        jr_model_release(&result);
        free(picture);
    }

    /* A job the block refuses */
    jr_model_job refused;
    jr_model_defaults(&refused);
    refused.qp = 52;
    int ok = jr_model_check(&refused) != 0;
    printf("%s library-refuse-qp\n", ok ? "PASS" : "FAIL");
    ok ? passed++ : failed++;

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
