/* DPI helpers of the cl_vref testbench: random data, ones counts and the
   valley search of the C model */
#include "cl_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#define BEAT_WORDS 4
#define BEAT_BITS 128

static uint64_t state = 1;
static uint32_t sweep_ones[3][CL_SWEEP_POSITIONS];

void cl_tb_vref_seed(unsigned int seed)
{
  state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)seed << 1 | 1u);
}

/* xorshift64* */
unsigned int cl_tb_vref_random(void)
{
  state ^= state >> 12;
  state ^= state << 25;
  state ^= state >> 27;
  return (unsigned int)((state * 0x2545F4914F6CDD1Dull) >> 32);
}

unsigned int cl_tb_vref_n(void)
{
  return CL_N;
}

/* Ones of one 128-bit beat, counted bit by bit */
unsigned int cl_tb_vref_ones(const svBitVecVal *data)
{
  unsigned ones = 0;
  for (unsigned w = 0; w < BEAT_WORDS; w++)
    for (unsigned b = 0; b < 32; b++)
      ones += (data[w] >> b) & 1u;
  return ones;
}

/* A beat with exactly the given number of ones at random places */
void cl_tb_vref_beat(unsigned int ones, svBitVecVal *data)
{
  unsigned char bits[BEAT_BITS];
  for (unsigned i = 0; i < BEAT_BITS; i++)
    bits[i] = i < ones;
  for (unsigned i = BEAT_BITS - 1; i > 0; i--) {
    unsigned j = cl_tb_vref_random() % (i + 1);
    unsigned char t = bits[i];
    bits[i] = bits[j];
    bits[j] = t;
  }
  for (unsigned w = 0; w < BEAT_WORDS; w++) {
    uint32_t word = 0;
    for (unsigned b = 0; b < 32; b++)
      word |= (uint32_t)bits[32 * w + b] << b;
    data[w] = word;
  }
}

void cl_tb_vref_set_ones(unsigned int slot, unsigned int position, unsigned int ones)
{
  if (slot < 3 && position < CL_SWEEP_POSITIONS)
    sweep_ones[slot][position] = ones;
}

/* Best vector of cl_valley_search; offsets packed a byte per level, level 0
   in the low byte */
unsigned long long cl_tb_vref_search(unsigned int page_type, unsigned int sweep_step,
                                     unsigned long long center)
{
  int8_t in[CL_LEVELS], out[CL_LEVELS];
  unsigned long long best = 0;
  for (unsigned l = 0; l < CL_LEVELS; l++)
    in[l] = (int8_t)(uint8_t)(center >> (8 * l));
  cl_valley_search(in, page_type, sweep_step, (const uint32_t(*)[CL_SWEEP_POSITIONS])sweep_ones,
                   out);
  for (unsigned l = 0; l < CL_LEVELS; l++)
    best |= (unsigned long long)(uint8_t)out[l] << (8 * l);
  return best;
}

/* Ends the run with the summary as the last line of the log */
void cl_tb_vref_exit(int code)
{
  fflush(stdout);
  fflush(stderr);
  exit(code);
}

#ifdef __cplusplus
}
#endif
