// Expected bins, bytes and context states of the coder testbench, from the reference model's coder
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#include "unit_coder.h"

static cabac_coder coder;
static segment_bits track;
static uint8_t contexts[NUM_CTX];
static byte_buffer stream;
static uint64_t shifts_taken;
static uint64_t flushed_bits;
static int longest_held;

int model_init_state(int ctx, int qp) {
  uint8_t states[NUM_CTX];
  contexts_init(states, qp);
  return unit_coder_hardware_state(states[ctx]);
}

static void restart(void) {
  cabac_start(&coder);
  track.bits.size = 0;
  track.settled = 0;
  track.held = 0;
  shifts_taken = 0;
}

void model_clear(void) {
  coder.track = &track;
  stream.size = 0;
  flushed_bits = 0;
  longest_held = 0;
  restart();
}

void model_load_ctx(int qp) { contexts_init(contexts, qp); }

int model_ctx(int ctx) { return unit_coder_hardware_state(contexts[ctx]); }

static void note_held(void) {
  int held = unit_coder_held(&coder);
  if (held > longest_held) longest_held = held;
}

void model_decision(int ctx, int bin) {
  cabac_encode(&coder, &contexts[ctx], bin);
  note_held();
}

void model_bypass(int bin) {
  cabac_bypass(&coder, bin);
  note_held();
}

// A terminating bin of 1 flushes, writes the stop bit and alignment and starts a new segment
void model_terminate(int bin) {
  cabac_terminate(&coder, bin);
  if (bin) {
    flushed_bits += cabac_shifts(&coder) - shifts_taken + 3;
    unit_coder_flush(&coder, &stream);
    restart();
  }
}

int model_stall_bypass(void) { return unit_coder_held_bypass(&coder); }

int model_byte_count(void) { return (int)stream.size; }

int model_byte(int i) { return stream.data[i]; }

// Bits put out since the previous call, with the 3 of a flush
int model_take_bits(void) {
  uint64_t now = cabac_shifts(&coder);
  uint64_t bits = flushed_bits + now - shifts_taken;
  shifts_taken = now;
  flushed_bits = 0;
  return (int)bits;
}

int model_longest_held(void) { return longest_held; }

#ifdef __cplusplus
}
#endif
