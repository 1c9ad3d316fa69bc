/* Frame success rate of the fixed-point decoder on the NAND or a Gaussian channel */
#define _POSIX_C_SOURCE 200809L

#include <math.h>
#include <pthread.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "cl_model.h"
#include "cl_nand.h"

enum { CHANNEL_NAND, CHANNEL_GAUSS };

typedef struct {
  unsigned mode;
  double ber;
  unsigned count;
  uint64_t seed;
  unsigned channel;
  unsigned threads;
  unsigned iter_limit;
  unsigned soft_step;
  double gauss_step;
  cl_nand_params_t params[3];
} setup_t;

typedef struct {
  const setup_t *setup;
  unsigned first;
  unsigned stride;
  unsigned corrected;
  unsigned failed;
  unsigned detected_wrong;
  unsigned undetected_wrong;
  unsigned long long raw_errors;
  unsigned long long raw_bits;
  unsigned long long iterations;
  unsigned max_iterations;
  double decode_seconds;
  double cpu_seconds;
} work_t;

static uint64_t mix64(uint64_t x)
{
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static double clock_seconds(clockid_t clock)
{
  struct timespec ts;
  clock_gettime(clock, &ts);
  return (double)ts.tv_sec + 1e-9 * (double)ts.tv_nsec;
}

static double gaussian(uint64_t h)
{
  double u1 = ((double)(mix64(h) >> 11) + 0.5) / 9007199254740992.0;
  double u2 = ((double)(mix64(h ^ 0x5851F42D4C957F2Dull) >> 11) + 0.5) / 9007199254740992.0;
  return sqrt(-2.0 * log(u1)) * cos(6.283185307179586 * u2);
}

/* Inverse of the Gaussian tail Q by bisection */
static double q_inverse(double p)
{
  double low = 0.0, high = 10.0;
  for (int i = 0; i < 200; i++) {
    double mid = 0.5 * (low + high);
    if (0.5 * erfc(mid / sqrt(2.0)) > p)
      low = mid;
    else
      high = mid;
  }
  return 0.5 * (low + high);
}

static void set_bit(uint8_t *buf, unsigned i, unsigned v)
{
  buf[i >> 3] = (uint8_t)((buf[i >> 3] & ~(1u << (i & 7))) | ((v & 1u) << (i & 7)));
}

/* Center, -1, +1, -2, +2 soft steps of a Gaussian two-level channel */
static void gauss_reads(const setup_t *s, uint64_t key, const uint8_t *stored,
                        uint8_t reads[5][CL_CW_BYTES])
{
  double d = q_inverse(s->ber);
  static const int steps[5] = {0, -1, 1, -2, 2};
  for (unsigned i = 0; i < CL_N; i++) {
    double y = (CL_BIT(stored, i) ? -d : d) + gaussian(key * 0x100000001ull + i);
    for (int r = 0; r < 5; r++)
      set_bit(reads[r], i, y < steps[r] * s->gauss_step);
  }
}

static void *worker(void *arg)
{
  work_t *w = arg;
  const setup_t *s = w->setup;
  cl_nand_t *nand[3] = {NULL, NULL, NULL};
  uint8_t *payload = malloc(CL_PAYLOAD_BYTES);
  uint8_t *cw = malloc(CL_CW_BYTES), *stored = malloc(CL_CW_BYTES);
  uint8_t *ks = malloc(CL_CW_BYTES), *hard = malloc(CL_CW_BYTES);
  uint8_t(*reads)[CL_CW_BYTES] = malloc(5 * (size_t)CL_CW_BYTES);
  uint8_t(*planes)[CL_CW_BYTES] = malloc(3 * (size_t)CL_CW_BYTES);
  int8_t *llr = malloc(CL_N);

  if (s->channel == CHANNEL_NAND)
    for (unsigned t = 0; t < 3; t++)
      nand[t] = cl_nand_create(s->seed ^ (0xA0761D6478BD642Full * (t + 1)), &s->params[t]);

  for (unsigned k = w->first; k < s->count; k += w->stride) {
    uint64_t key = mix64(s->seed ^ mix64(k));
    unsigned page_type = k % 3, die = k % 64, block = k % 65536, page = (k / 3) % 4096;
    unsigned codeword = (k / 7) % 4;

    for (unsigned i = 0; i < CL_PAYLOAD_BYTES; i += 8) {
      uint64_t h = mix64(key + i);
      for (unsigned b = 0; b < 8 && i + b < CL_PAYLOAD_BYTES; b++)
        payload[i + b] = (uint8_t)(h >> (8 * b));
    }
    cl_encode(payload, cw);
    cl_keystream(cl_page_seed(die, block, page, page_type), codeword, ks);
    cl_scramble(cw, ks, stored);

    if (s->channel == CHANNEL_NAND) {
      int8_t center[CL_LEVELS] = {0}, offsets[CL_LEVELS];
      static const int steps[5] = {0, -1, 1, -2, 2};
      cl_nand_program_codeword(nand[page_type], die, block, page, page_type, codeword, stored);
      unsigned reads_needed = s->mode == CL_MODE_SOFT3 ? 5 : 1;
      for (unsigned r = 0; r < reads_needed; r++) {
        cl_offsets_shift(center, page_type, steps[r] * (int)s->soft_step, offsets);
        cl_nand_sense(nand[page_type], die, block, page, page_type, codeword, offsets, reads[r]);
      }
      cl_nand_erase(nand[page_type], die, block, page);
    } else {
      gauss_reads(s, key, stored, reads);
    }

    for (unsigned i = 0; i < CL_CW_BYTES; i++) {
      uint8_t diff = reads[0][i] ^ stored[i];
      for (; diff; diff &= (uint8_t)(diff - 1))
        w->raw_errors++;
    }
    w->raw_bits += CL_N;

    if (s->mode == CL_MODE_SOFT3) {
      cl_soft_planes(reads[0], reads[1], reads[2], reads[3], reads[4], planes[0], planes[1],
                     planes[2]);
      cl_llr_map(planes[0], planes[1], planes[2], CL_MODE_SOFT3, cl_llr_default[CL_MODE_SOFT3],
                 ks, llr);
    } else {
      cl_llr_map(reads[0], NULL, NULL, CL_MODE_HARD, cl_llr_default[CL_MODE_HARD], ks, llr);
    }

    cl_dec_result_t res;
    cl_post_check_t post;
    /* Thread CPU time, so that other load on the machine does not count */
    double start = clock_seconds(CLOCK_THREAD_CPUTIME_ID);
    cl_decode(llr, s->iter_limit, hard, &res);
    w->decode_seconds += clock_seconds(CLOCK_THREAD_CPUTIME_ID) - start;
    cl_post_check(hard, llr, &post);

    w->iterations += res.iterations;
    if (res.iterations > w->max_iterations)
      w->max_iterations = res.iterations;
    int right = memcmp(hard, cw, CL_CW_BYTES) == 0;
    unsigned outcome = cl_post_outcome(&post);
    if (outcome == CL_POST_DELIVERED && right)
      w->corrected++;
    else if (outcome == CL_POST_DELIVERED)
      w->undetected_wrong++;
    else if (outcome == CL_POST_MISCORRECTION)
      w->detected_wrong++;
    else
      w->failed++;
  }

  w->cpu_seconds = clock_seconds(CLOCK_THREAD_CPUTIME_ID);
  for (unsigned t = 0; t < 3; t++)
    cl_nand_free(nand[t]);
  free(payload);
  free(cw);
  free(stored);
  free(ks);
  free(hard);
  free(reads);
  free(planes);
  free(llr);
  return NULL;
}

static void usage(const char *name)
{
  fprintf(stderr,
          "usage: %s [--mode soft3|hard] [--ber PERCENT] [--count K] [--seed S]\n"
          "          [--channel nand|gauss] [--threads T] [--iter-limit N]\n"
          "          [--soft-step DAC] [--gauss-step SIGMA]\n",
          name);
}

int main(int argc, char **argv)
{
  setup_t s;
  memset(&s, 0, sizeof s);
  s.mode = CL_MODE_SOFT3;
  s.ber = 0.008;
  s.count = 1000;
  s.seed = 1;
  s.channel = CHANNEL_NAND;
  s.threads = 1;
  s.iter_limit = 20;
  s.soft_step = 4;
  s.gauss_step = 0.25;

  for (int i = 1; i < argc; i++) {
    const char *opt = argv[i], *val = i + 1 < argc ? argv[i + 1] : NULL;
    if (!val) {
      usage(argv[0]);
      return 2;
    }
    if (!strcmp(opt, "--mode")) {
      if (!strcmp(val, "soft3"))
        s.mode = CL_MODE_SOFT3;
      else if (!strcmp(val, "hard"))
        s.mode = CL_MODE_HARD;
      else {
        usage(argv[0]);
        return 2;
      }
    } else if (!strcmp(opt, "--ber")) {
      s.ber = atof(val) / 100.0;
    } else if (!strcmp(opt, "--count")) {
      s.count = (unsigned)strtoul(val, NULL, 0);
    } else if (!strcmp(opt, "--seed")) {
      s.seed = strtoull(val, NULL, 0);
    } else if (!strcmp(opt, "--channel")) {
      s.channel = !strcmp(val, "gauss") ? CHANNEL_GAUSS : CHANNEL_NAND;
    } else if (!strcmp(opt, "--threads")) {
      s.threads = (unsigned)strtoul(val, NULL, 0);
    } else if (!strcmp(opt, "--iter-limit")) {
      s.iter_limit = (unsigned)strtoul(val, NULL, 0);
    } else if (!strcmp(opt, "--soft-step")) {
      s.soft_step = (unsigned)strtoul(val, NULL, 0);
    } else if (!strcmp(opt, "--gauss-step")) {
      s.gauss_step = atof(val);
    } else {
      usage(argv[0]);
      return 2;
    }
    i++;
  }
  if (s.threads < 1 || s.threads > 64 || s.count < 1 || s.ber <= 0.0 || s.ber >= 0.5 ||
      s.iter_limit < 1 || s.iter_limit > CL_ITER_MAX) {
    usage(argv[0]);
    return 2;
  }

  const char *mode_name = s.mode == CL_MODE_SOFT3 ? "soft3" : "hard";
  printf("Z = %u, N = %u bits, %u codewords, seed %llu, iteration limit %u, %u threads\n", CL_Z,
         CL_N, s.count, (unsigned long long)s.seed, s.iter_limit, s.threads);
  printf("raw BER: the fraction of stored bits, over all N bits of every codeword, whose\n"
         "center hard read (zero offsets) differs from the programmed scrambled bit\n");
  printf("corrected: cl_post delivers (zero syndrome, CRC match, shortened bits zero) and the\n"
         "decoded codeword equals the one written\n");

  if (s.channel == CHANNEL_NAND) {
    for (unsigned t = 0; t < 3; t++) {
      cl_nand_default_params(&s.params[t]);
      double scale = cl_nand_calibrate(&s.params[t], s.ber, t);
      if (scale < 0) {
        fprintf(stderr, "cannot calibrate page type %u to %g\n", t, s.ber);
        return 2;
      }
      printf("channel: NAND model, page type %u: state sigmas scaled by %.3f (P-state sigma "
             "%.1f mV), soft step %u DAC = %.0f mV = %.3f sigma\n",
             t, scale, s.params[t].sigma_mv[1], s.soft_step,
             s.soft_step * s.params[t].dac_step_mv,
             s.soft_step * s.params[t].dac_step_mv / s.params[t].sigma_mv[1]);
    }
    printf("page types taken in turn, each calibrated to the target raw BER at zero offsets\n");
  } else {
    printf("channel: Gaussian two-level, separation +-%.3f sigma, soft step %.3f sigma\n",
           q_inverse(s.ber), s.gauss_step);
  }

  work_t *work = calloc(s.threads, sizeof *work);
  pthread_t *tid = calloc(s.threads, sizeof *tid);
  double start = clock_seconds(CLOCK_MONOTONIC);
  for (unsigned t = 0; t < s.threads; t++) {
    work[t].setup = &s;
    work[t].first = t;
    work[t].stride = s.threads;
    pthread_create(&tid[t], NULL, worker, &work[t]);
  }
  work_t sum;
  memset(&sum, 0, sizeof sum);
  for (unsigned t = 0; t < s.threads; t++) {
    pthread_join(tid[t], NULL);
    sum.corrected += work[t].corrected;
    sum.failed += work[t].failed;
    sum.detected_wrong += work[t].detected_wrong;
    sum.undetected_wrong += work[t].undetected_wrong;
    sum.raw_errors += work[t].raw_errors;
    sum.raw_bits += work[t].raw_bits;
    sum.iterations += work[t].iterations;
    sum.decode_seconds += work[t].decode_seconds;
    sum.cpu_seconds += work[t].cpu_seconds;
    if (work[t].max_iterations > sum.max_iterations)
      sum.max_iterations = work[t].max_iterations;
  }
  double elapsed = clock_seconds(CLOCK_MONOTONIC) - start;

  printf("%s BER %.2f%%: %u/%u corrected (%.2f%%)\n", mode_name, 100.0 * s.ber, sum.corrected,
         s.count, 100.0 * sum.corrected / s.count);
  printf("measured raw BER %.4f%%, failed %u, caught by CRC %u, wrong codeword delivered %u\n",
         100.0 * (double)sum.raw_errors / (double)sum.raw_bits, sum.failed, sum.detected_wrong,
         sum.undetected_wrong);
  printf("iterations mean %.2f, max %u\n", (double)sum.iterations / s.count, sum.max_iterations);
  printf("time %.1f s wall, %.1f s CPU; decoder %.1f s CPU, %.0f decodes/s on one core\n",
         elapsed, sum.cpu_seconds, sum.decode_seconds, s.count / sum.decode_seconds);

  /* Targets of the run */
  int missed = 0;
  if (sum.corrected * 100ull < 99ull * s.count) {
    printf("MISS: fewer than 99%% of codewords corrected\n");
    missed = 1;
  }
  if (sum.undetected_wrong != 0) {
    printf("MISS: %u delivered codewords differ from the ones written, target 0\n",
           sum.undetected_wrong);
    missed = 1;
  }

  free(work);
  free(tid);
  return missed;
}
