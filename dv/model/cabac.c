/* Byte and bit writers, scans and the arithmetic coder */
#include <pthread.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "model.h"

/* Byte buffer */
static void buffer_reserve(byte_buffer *buffer, size_t extra)
{
    if (buffer->size + extra <= buffer->capacity)
        return;
    size_t capacity = buffer->capacity ? buffer->capacity : 4096;
    while (capacity < buffer->size + extra)
        capacity *= 2;
    buffer->data = realloc(buffer->data, capacity);
    if (!buffer->data) {
        fprintf(stderr, "jr_model: out of memory\n");
        abort();
    }
    buffer->capacity = capacity;
}

void buffer_put(byte_buffer *buffer, uint8_t byte)
{
    buffer_reserve(buffer, 1);
    buffer->data[buffer->size++] = byte;
}

void buffer_append(byte_buffer *buffer, const void *data, size_t size)
{
    buffer_reserve(buffer, size);
    memcpy(buffer->data + buffer->size, data, size);
    buffer->size += size;
}

void buffer_printf(byte_buffer *buffer, const char *format, ...)
{
    va_list args;
    va_start(args, format);
    int length = vsnprintf(NULL, 0, format, args);
    va_end(args);

    buffer_reserve(buffer, (size_t)length + 1);
    va_start(args, format);
    vsnprintf((char *)buffer->data + buffer->size, (size_t)length + 1, format, args);
    va_end(args);
    buffer->size += (size_t)length;
}

void buffer_free(byte_buffer *buffer)
{
    free(buffer->data);
    buffer->data = NULL;
    buffer->size = 0;
    buffer->capacity = 0;
}

/* RBSP bits, most significant first */
void bits_put(bit_writer *writer, uint32_t value, int count)
{
    for (int i = count - 1; i >= 0; i--) {
        writer->accumulator = (writer->accumulator << 1) | ((value >> i) & 1);
        writer->count++;
        if (writer->count == 8) {
            buffer_put(&writer->bytes, (uint8_t)writer->accumulator);
            writer->accumulator = 0;
            writer->count = 0;
        }
    }
}

void bits_ue(bit_writer *writer, uint32_t value)
{
    uint32_t code = value + 1;
    int length = 0;

    while ((code >> length) > 1)
        length++;
    bits_put(writer, 0, length);
    bits_put(writer, code, length + 1);
}

void bits_se(bit_writer *writer, int value)
{
    bits_ue(writer, value > 0 ? (uint32_t)(2 * value - 1) : (uint32_t)(-2 * value));
}

void bits_align_with_one(bit_writer *writer)
{
    bits_put(writer, 1, 1);
    while (writer->count)
        bits_put(writer, 0, 1);
}

int bits_aligned(const bit_writer *writer)
{
    return writer->count == 0;
}

/* Scans of H.265 clauses 6.5.3 to 6.5.5, for blocks of 1x1 to 8x8 */
static uint8_t scans[4][3][64];
static pthread_once_t scans_once = PTHREAD_ONCE_INIT;

static void build_scans(void)
{
    for (int log2 = 0; log2 < 4; log2++) {
        int size = 1 << log2;
        int i = 0, x = 0, y = 0;

        while (i < size * size) {
            while (y >= 0) {
                if (x < size && y < size)
                    scans[log2][0][i++] = (uint8_t)(y * size + x);
                y--;
                x++;
            }
            y = x;
            x = 0;
        }
        for (i = 0; i < size * size; i++) {
            scans[log2][1][i] = (uint8_t)i;
            scans[log2][2][i] = (uint8_t)((i % size) * size + i / size);
        }
    }
}

void scan_tables_init(void)
{
    pthread_once(&scans_once, build_scans);
}

const uint8_t *scan_order(int log2_size, int scan_index)
{
    scan_tables_init();
    return scans[log2_size][scan_index];
}

int z_index(int x4, int y4)
{
    int z = 0;

    for (int bit = 0; bit < 4; bit++) {
        z |= ((x4 >> bit) & 1) << (2 * bit);
        z |= ((y4 >> bit) & 1) << (2 * bit + 1);
    }
    return z;
}

/* Context states hold pStateIdx in bits 6:1 and valMps in bit 0 */
void contexts_init(uint8_t *contexts, int qp)
{
    int clipped = qp < 0 ? 0 : qp > 51 ? 51 : qp;

    for (int i = 0; i < NUM_CTX; i++) {
        int value = context_init_values[i];
        int slope = (value >> 4) * 5 - 45;
        int offset = ((value & 15) << 3) - 16;
        int state = ((slope * clipped) >> 4) + offset;

        state = state < 1 ? 1 : state > 126 ? 126 : state;
        if (state <= 63)
            contexts[i] = (uint8_t)((63 - state) << 1);
        else
            contexts[i] = (uint8_t)(((state - 64) << 1) | 1);
    }
}

/* Arithmetic coder, H.265 clause 9.3.4.3 in the low-and-carry form */
void cabac_start(cabac_coder *coder)
{
    coder->low = 0;
    coder->range = 510;
    coder->bits_left = 23;
    coder->buffered_byte = 0xff;
    coder->buffered_count = 0;
    coder->out.size = 0;
}

static void cabac_write_out(cabac_coder *coder)
{
    uint32_t lead = coder->low >> (24 - coder->bits_left);

    coder->bits_left += 8;
    coder->low &= 0xffffffffu >> coder->bits_left;
    if (lead == 0xff) {
        coder->buffered_count++;
    } else if (coder->buffered_count > 0) {
        int carry = (int)(lead >> 8);
        buffer_put(&coder->out, (uint8_t)(coder->buffered_byte + carry));
        uint8_t fill = (uint8_t)((0xff + carry) & 0xff);
        while (coder->buffered_count > 1) {
            buffer_put(&coder->out, fill);
            coder->buffered_count--;
        }
        coder->buffered_byte = (int)(lead & 0xff);
    } else {
        coder->buffered_count = 1;
        coder->buffered_byte = (int)lead;
    }
}

static void cabac_check_out(cabac_coder *coder)
{
    if (coder->bits_left < 12)
        cabac_write_out(coder);
}

/* Put-out bits in the carry form of the coder. A carry turns the held bits 0 1 ... 1 into
   1 0 ... 0 and leaves only the last 0 held, and a 0 put out settles everything before it. */
static void track_carry(segment_bits *track)
{
    size_t i = track->bits.size;

    while (i > 0 && track->bits.data[i - 1] == 1)
        track->bits.data[--i] = 0;
    if (i > 0)
        track->bits.data[i - 1] = 1;
    if (track->held > 1) {
        track->settled += track->held - 1;
        track->held = 1;
    } else {
        track->settled += track->held;
        track->held = 0;
    }
}

static void track_put(segment_bits *track, int bit)
{
    buffer_put(&track->bits, (uint8_t)bit);
    if (!bit) {
        track->settled += track->held;
        track->held = 1;
    } else if (track->held) {
        track->held++;
    } else {
        track->settled++;
    }
}

/* The low register's bottom 10 bits take the addition, and each shift puts out bit 9 */
static void track_bin(cabac_coder *coder, uint32_t add, int shifts)
{
    uint32_t window = (coder->low & 1023u) + add;

    if (!coder->track)
        return;
    if (window >> 10)
        track_carry(coder->track);
    for (int i = 0; i < shifts; i++)
        track_put(coder->track, (int)((window >> (9 - i)) & 1));
}

void cabac_encode(cabac_coder *coder, uint8_t *state, int bin)
{
    int p_state = *state >> 1;
    int mps = *state & 1;
    uint32_t lps = range_lps[p_state][(coder->range >> 6) & 3];

    coder->regular_bins++;
    coder->range -= lps;
    if (bin != mps) {
        int shift = 0;
        while ((lps << shift) < 256)
            shift++;
        track_bin(coder, coder->range, shift);
        coder->low = (coder->low + coder->range) << shift;
        coder->range = lps << shift;
        coder->bits_left -= shift;
        if (p_state == 0)
            mps = 1 - mps;
        p_state = next_state_lps[p_state];
    } else {
        if (p_state < 62)
            p_state++;
        if (coder->range < 256) {
            track_bin(coder, 0, 1);
            coder->low <<= 1;
            coder->range <<= 1;
            coder->bits_left--;
        }
    }
    *state = (uint8_t)((p_state << 1) | mps);
    cabac_check_out(coder);
}

void cabac_bypass(cabac_coder *coder, int bin)
{
    coder->bypass_bins++;
    if (coder->track) {
        uint32_t window = ((coder->low & 1023u) << 1) + (bin ? coder->range : 0);
        if (window >> 11)
            track_carry(coder->track);
        track_put(coder->track, (int)((window >> 10) & 1));
    }
    coder->low <<= 1;
    if (bin)
        coder->low += coder->range;
    coder->bits_left--;
    cabac_check_out(coder);
}

void cabac_terminate(cabac_coder *coder, int bin)
{
    coder->range -= 2;
    if (bin) {
        track_bin(coder, coder->range, 7);
        coder->low += coder->range;
        coder->low <<= 7;
        coder->range = 2 << 7;
        coder->bits_left -= 7;
    } else if (coder->range < 256) {
        track_bin(coder, 0, 1);
        coder->low <<= 1;
        coder->range <<= 1;
        coder->bits_left--;
    }
    cabac_check_out(coder);
}

/* Flush after a terminating bin of 1; the stop bit follows in the RBSP */
void cabac_finish(cabac_coder *coder)
{
    if ((coder->low >> (32 - coder->bits_left)) != 0) {
        buffer_put(&coder->out, (uint8_t)(coder->buffered_byte + 1));
        while (coder->buffered_count > 1) {
            buffer_put(&coder->out, 0x00);
            coder->buffered_count--;
        }
        coder->low -= 1u << (32 - coder->bits_left);
    } else {
        if (coder->buffered_count > 0)
            buffer_put(&coder->out, (uint8_t)coder->buffered_byte);
        while (coder->buffered_count > 1) {
            buffer_put(&coder->out, 0xff);
            coder->buffered_count--;
        }
    }
}

/* Flush the coder into an aligned RBSP and add the trailing bits */
void cabac_flush(cabac_coder *coder, bit_writer *writer)
{
    cabac_finish(coder);
    for (size_t i = 0; i < coder->out.size; i++)
        bits_put(writer, coder->out.data[i], 8);
    bits_put(writer, coder->low >> 8, 24 - coder->bits_left);
    bits_align_with_one(writer);
}

/* Bin sinks */
void sink_bin(bin_sink *sink, int context, int bin)
{
    uint8_t *state = &sink->contexts[context];

    if (sink->bound) {
        sink_bound_bin(sink, context, bin);
        return;
    }
    if (sink->estimate) {
        sink->bits_q15 += bits_q15(*state >> 1, bin != (*state & 1));
        return;
    }
    cabac_encode(sink->coder, state, bin);
}

void sink_bypass(bin_sink *sink, uint32_t value, int count)
{
    if (sink->bound) {
        sink_bound_bypass(sink, count);
        return;
    }
    if (sink->estimate) {
        sink->bits_q15 += (uint64_t)count * 32768u;
        return;
    }
    for (int i = count - 1; i >= 0; i--)
        cabac_bypass(sink->coder, (value >> i) & 1);
}
