/* Ladder decisions: every HARD and RETRY path, error cases, and the later steps */
#include <math.h>
#include <stdlib.h>

#include "cl_ladder.h"
#include "cl_nand.h"
#include "cl_test.h"

/* Retention of the stressed wordlines and the retry vectors around it */
#define STRESS_MV 200.0

static cl_nand_params_t params;
static cl_nand_t *nand;
static int8_t good_vector[CL_LEVELS];
static int8_t bad_vector[CL_LEVELS];
static const int8_t zero_vector[CL_LEVELS] = {0};
static uint64_t rng = 99;

typedef struct {
  cl_job_desc_t desc;
  uint8_t payload[CL_PAYLOAD_BYTES];
  uint8_t codeword[CL_CW_BYTES];
  uint8_t keystream[CL_CW_BYTES];
  uint8_t raw[CL_CW_BYTES];
} job_case_t;

/* A job whose codeword is programmed, with its zero-offset read as the
   HARD input */
static void make_job(job_case_t *job, unsigned block, unsigned page_type, double stress,
                     unsigned mask)
{
  static const int8_t zero[CL_LEVELS] = {0};
  uint8_t stored[CL_CW_BYTES];

  memset(&job->desc, 0, sizeof job->desc);
  job->desc.tag = (uint16_t)(0x100 + block);
  job->desc.step_mask = (uint8_t)mask;
  job->desc.die = (uint8_t)(block % 64);
  job->desc.page_type = (uint8_t)page_type;
  job->desc.codeword = (uint8_t)(block % 4);
  job->desc.block = (uint16_t)block;
  job->desc.page = (uint16_t)(block * 3 % 4096);
  job->desc.hard_addr = 0x10000;
  job->desc.out_addr = 0x20000;

  test_fill(&rng, job->payload, CL_PAYLOAD_BYTES);
  cl_encode(job->payload, job->codeword);
  cl_keystream(cl_page_seed(job->desc.die, job->desc.block, job->desc.page, page_type),
               job->desc.codeword, job->keystream);
  cl_scramble(job->codeword, job->keystream, stored);
  cl_nand_program_codeword(nand, job->desc.die, job->desc.block, job->desc.page, page_type,
                           job->desc.codeword, stored);
  cl_nand_set_stress(nand, job->desc.die, job->desc.block, job->desc.page, stress, 0.0);
  cl_nand_sense(nand, job->desc.die, job->desc.block, job->desc.page, page_type,
                job->desc.codeword, zero, job->raw);
}

static void base_cfg(cl_ladder_cfg_t *cfg, unsigned page_type)
{
  cl_ladder_default_cfg(cfg);
  cfg->retry_length[page_type] = 4;
  cfg->retry_limit = 4;
  for (unsigned e = 0; e < 4; e++)
    memcpy(cfg->retry_table[page_type][e], e == 2 ? good_vector : bad_vector, CL_LEVELS);
}

static void run(const job_case_t *job, const cl_ladder_cfg_t *cfg,
                const cl_ladder_faults_t *faults, cl_ladder_result_t *res)
{
  cl_ladder_run(&job->desc, cfg, job->raw, NULL, cl_ladder_nand_sense, nand, faults, res);
}

/* Direct decode of a hard read for the expected iteration count */
static unsigned direct_iterations(const job_case_t *job, const uint8_t *raw, int *delivered)
{
  int8_t *llr = malloc(CL_N);
  uint8_t hard[CL_CW_BYTES];
  cl_dec_result_t dec;
  cl_llr_map(raw, NULL, NULL, CL_MODE_HARD, cl_llr_default[CL_MODE_HARD], job->keystream, llr);
  cl_decode(llr, 20, hard, &dec);
  *delivered = memcmp(hard, job->codeword, CL_CW_BYTES) == 0;
  free(llr);
  return dec.iterations;
}

static int fail_second_sense(void *context, const cl_page_addr_t *addr, unsigned role,
                             const int8_t offsets[CL_LEVELS], uint8_t *raw)
{
  int *calls = context;
  if (++*calls == 2)
    return 1;
  return cl_ladder_nand_sense(nand, addr, role, offsets, raw);
}

static void hard_paths(void)
{
  job_case_t job;
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t res;
  cl_ladder_faults_t faults;
  int ok;

  /* HARD delivers */
  make_job(&job, 1, 0, 0.0, CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_RETRY));
  base_cfg(&cfg, 0);
  run(&job, &cfg, NULL, &res);
  unsigned iterations = direct_iterations(&job, job.raw, &ok);
  unsigned errors = 0;
  for (unsigned i = 0; i < CL_SHORTENED_FIRST; i++)
    errors += CL_BIT(job.raw, i) != (CL_BIT(job.codeword, i) ^ CL_BIT(job.keystream, i));
  for (unsigned i = CL_SHORTENED_END; i < CL_N; i++)
    errors += CL_BIT(job.raw, i) != (CL_BIT(job.codeword, i) ^ CL_BIT(job.keystream, i));
  CHECK(ok, "fresh read decodes directly");
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_HARD &&
            res.reason == CL_REASON_NONE,
        "HARD delivers: status %u step %u reason %u", res.status, res.last_step, res.reason);
  CHECK(res.iterations == iterations && res.iterations_total == iterations, "HARD iterations");
  CHECK(res.corrected_bits == errors, "HARD corrected %u, %u raw errors", res.corrected_bits,
        errors);
  CHECK(res.payload_written && memcmp(res.payload, job.payload, CL_PAYLOAD_BYTES) == 0,
        "HARD payload");
  CHECK(res.ones_disparity == (int32_t)CL_N - 2 * (int32_t)cl_zero_count(job.raw), "disparity");
  CHECK(res.retry_reads == 0 && res.senses == 0 && res.decodes == 1 && !res.history_write &&
            res.miscorrections == 0 && res.retry_entry == 0,
        "HARD counters");

  /* Delivery error */
  memset(&faults, 0, sizeof faults);
  faults.out_write_error = 1;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERY_ERROR && res.reason == CL_REASON_AXI &&
            res.last_step == CL_STEP_HARD && res.payload_written,
        "HARD delivery error");

  /* Erased HARD input */
  memset(job.raw, 0xFF, CL_CW_BYTES);
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_ERASED && res.last_step == CL_STEP_HARD &&
            res.reason == CL_REASON_NONE && res.decodes == 0 && res.iterations == 0 &&
            res.ones_disparity == (int32_t)CL_N && !res.payload_written,
        "erased HARD input");

  /* Erased threshold is strict: a count equal to the threshold decodes */
  job.raw[0] = 0x00;
  cfg.erased_threshold = 8;
  run(&job, &cfg, NULL, &res);
  CHECK(res.status != CL_STATUS_ERASED && res.decodes >= 1, "zero count at the threshold");
  cfg.erased_threshold = 9;
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_ERASED, "zero count below the threshold");

  /* Miscorrection: a codeword with a wrong CRC */
  {
    uint8_t info[CL_INFO_BYTES], cw[CL_CW_BYTES];
    memcpy(info, job.payload, CL_PAYLOAD_BYTES);
    uint32_t crc = cl_crc32(job.payload, CL_PAYLOAD_BYTES) ^ 0x10u;
    for (int b = 0; b < 4; b++)
      info[CL_CRC_OFFSET + b] = (uint8_t)(crc >> (8 * b));
    memset(info + CL_CRC_OFFSET + 4, 0, CL_INFO_BYTES - CL_CRC_OFFSET - 4);
    cl_encode_info(info, cw);
    cl_scramble(cw, job.keystream, job.raw);
    cfg = (cl_ladder_cfg_t){0};
    base_cfg(&cfg, 0);
    job.desc.step_mask = CL_STEP_BIT(CL_STEP_HARD);
    run(&job, &cfg, NULL, &res);
    CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_MISCORRECTION &&
              res.miscorrections == 1 && res.iterations == 1 && res.last_step == CL_STEP_HARD &&
              !res.payload_written,
          "miscorrection on HARD: status %u reason %u", res.status, res.reason);
  }
}

static void retry_paths(void)
{
  job_case_t job;
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t res;
  cl_ladder_faults_t faults;
  int ok;
  const unsigned both = CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_RETRY);

  /* HARD fails, the walk from history entry 1 delivers at entry 2 */
  make_job(&job, 20, 1, STRESS_MV, both);
  base_cfg(&cfg, 1);
  cfg.history_entry = 1;
  run(&job, &cfg, NULL, &res);
  unsigned hard_iterations = direct_iterations(&job, job.raw, &ok);
  CHECK(!ok && hard_iterations == 20, "stressed read fails directly");
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_RETRY,
        "RETRY delivers: status %u step %u", res.status, res.last_step);
  CHECK(res.retry_reads == 2 && res.senses == 2 && res.retry_entry == 2 &&
            memcmp(res.offsets, good_vector, CL_LEVELS) == 0,
        "RETRY walk: %u reads, entry %u", res.retry_reads, res.retry_entry);
  CHECK(res.sense[0].role == CL_ROLE_READ && memcmp(res.sense[0].offsets, bad_vector, 7) == 0 &&
            memcmp(res.sense[1].offsets, good_vector, 7) == 0 && res.sense[1].ok,
        "RETRY sense list");
  CHECK(res.sense[0].addr.die == job.desc.die && res.sense[0].addr.block == job.desc.block &&
            res.sense[0].addr.page == job.desc.page && res.sense[0].addr.page_type == 1 &&
            res.sense[0].addr.codeword == job.desc.codeword,
        "RETRY sense address");
  CHECK(res.history_write && res.history_entry == 2, "history write-back");
  CHECK(res.decodes == 3 && res.iterations_total == 40 + res.iterations, "RETRY iterations");
  CHECK(memcmp(res.payload, job.payload, CL_PAYLOAD_BYTES) == 0, "RETRY payload");
  {
    uint8_t read[CL_CW_BYTES];
    cl_ladder_nand_sense(nand, &res.sense[1].addr, 0, good_vector, read);
    CHECK(res.ones_disparity == cl_ones_disparity(read), "disparity of the delivered read");
  }

  /* Delivery error on RETRY keeps the history */
  memset(&faults, 0, sizeof faults);
  faults.out_write_error = 1;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERY_ERROR && res.last_step == CL_STEP_RETRY &&
            !res.history_write,
        "RETRY delivery error");

  /* Exhausted walk */
  job.desc.step_mask = CL_STEP_BIT(CL_STEP_RETRY);
  cfg.history_entry = 3;
  cfg.retry_limit = 3;
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_ITER_LIMIT &&
            res.last_step == CL_STEP_RETRY && res.retry_reads == 3 && res.retry_entry == 1 &&
            res.iterations == 20 && res.iterations_total == 60 && !res.history_write,
        "exhausted walk: status %u reason %u reads %u entry %u", res.status, res.reason,
        res.retry_reads, res.retry_entry);

  /* History entry past the length wraps */
  cfg.retry_limit = 4;
  cfg.history_entry = 6;
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.retry_reads == 1 && res.retry_entry == 2,
        "history 6 of length 4 starts at 2");

  /* Build without history starts at 0 */
  cfg.history_built = 0;
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.retry_reads == 3 && res.retry_entry == 2,
        "no history: walk 0, 1, 2");
  cfg.history_built = 1;

  /* Walk wraps modulo the length */
  cfg.history_entry = 3;
  run(&job, &cfg, NULL, &res);
  CHECK(res.retry_reads == 4 && res.retry_entry == 2 && res.sense[1].ok &&
            memcmp(res.sense[0].offsets, bad_vector, 7) == 0,
        "walk 3, 0, 1, 2");

  /* Sense failure ends the step at once */
  cfg.history_entry = 0;
  memset(&faults, 0, sizeof faults);
  faults.retry_sense_fail = 1u << 1;
  job.desc.step_mask = (uint8_t)both;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_SENSE &&
            res.retry_reads == 2 && res.retry_entry == 0 && res.decodes == 2 &&
            res.last_step == CL_STEP_RETRY && !res.sense[1].ok,
        "sense failure: reason %u reads %u", res.reason, res.retry_reads);

  /* Failure reported by the sense callback */
  {
    int calls = 0;
    cl_ladder_run(&job.desc, &cfg, job.raw, NULL, fail_second_sense, &calls, NULL, &res);
    CHECK(res.reason == CL_REASON_SENSE && res.retry_reads == 2 && calls == 2,
          "callback sense failure");
  }

  /* Staging write error and decode input read error */
  memset(&faults, 0, sizeof faults);
  faults.retry_stage_error = 1u;
  run(&job, &cfg, &faults, &res);
  CHECK(res.reason == CL_REASON_AXI && res.retry_reads == 1 && res.decodes == 1 &&
            res.ones_disparity == (int32_t)CL_N - 2 * (int32_t)cl_zero_count(job.raw),
        "staging error: reason %u, disparity of the HARD input kept", res.reason);
  memset(&faults, 0, sizeof faults);
  faults.retry_load_error = 1u << 2;
  cfg.history_entry = 0;
  run(&job, &cfg, &faults, &res);
  CHECK(res.reason == CL_REASON_AXI && res.retry_reads == 3 &&
            res.status == CL_STATUS_UNCORRECTABLE,
        "load error at the good entry");

  /* HARD input lost to AXI: the first retry read is checked for erased */
  memset(&faults, 0, sizeof faults);
  faults.hard_load_error = 1;
  cfg.history_entry = 2;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_RETRY && res.decodes == 1,
        "HARD load error then RETRY");
  CHECK(job.desc.step_mask == both, "mask kept");
  {
    job_case_t blank = job;
    blank.desc.block = 4000;
    blank.desc.page = 1;
    run(&blank, &cfg, &faults, &res);
    CHECK(res.status == CL_STATUS_ERASED && res.last_step == CL_STEP_RETRY &&
              res.retry_reads == 1 && res.decodes == 0,
          "erased first retry read after a HARD load error");
    blank.desc.step_mask = CL_STEP_BIT(CL_STEP_RETRY);
    run(&blank, &cfg, NULL, &res);
    CHECK(res.status == CL_STATUS_ERASED && res.last_step == CL_STEP_RETRY, "erased, no HARD");
    /* Only the first hard read is checked */
    blank.desc.step_mask = (uint8_t)both;
    run(&blank, &cfg, NULL, &res);
    CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_ITER_LIMIT &&
              res.decodes == 1 + cfg.retry_limit,
          "erased retry read after a loaded HARD input is decoded");
  }

  /* Total iterations saturate at 255 */
  cfg.retry_length[1] = 1;
  memcpy(cfg.retry_table[1][0], bad_vector, CL_LEVELS);
  cfg.retry_limit = 32;
  cfg.history_entry = 0;
  run(&job, &cfg, NULL, &res);
  CHECK(res.retry_reads == 32 && res.iterations == 20 && res.iterations_total == 255 &&
            res.decodes == 33 && res.reason == CL_REASON_ITER_LIMIT,
        "iterations total saturates: %u", res.iterations_total);

  /* Iteration limit register */
  cfg.retry_limit = 2;
  cfg.iter_limit = 5;
  run(&job, &cfg, NULL, &res);
  CHECK(res.iterations == 5 && res.iterations_total == 15, "iteration limit 5");

  /* Miscorrection on HARD, RETRY delivers */
  {
    job_case_t mis;
    uint8_t info[CL_INFO_BYTES], cw[CL_CW_BYTES];
    make_job(&mis, 21, 2, STRESS_MV, both);
    memset(info, 0, sizeof info);
    memcpy(info, mis.payload, CL_PAYLOAD_BYTES);
    cl_encode_info(info, cw);
    cl_scramble(cw, mis.keystream, mis.raw);
    base_cfg(&cfg, 2);
    cfg.history_entry = 2;
    run(&mis, &cfg, NULL, &res);
    CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_RETRY &&
              res.miscorrections == 1 && res.decodes == 2,
          "miscorrection counted, RETRY delivers");
  }
}

static void descriptors(void)
{
  job_case_t job;
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t res;
  uint32_t words[8], again[8];

  make_job(&job, 30, 0, 0.0, CL_STEP_BIT(CL_STEP_HARD));
  base_cfg(&cfg, 0);

  job.desc.stripe_addr = 0x40;
  job.desc.stripe_members = 3;
  cl_desc_pack(&job.desc, words);
  cl_job_desc_t back;
  cl_desc_unpack(words, &back);
  cl_desc_pack(&back, again);
  CHECK(memcmp(words, again, sizeof words) == 0 && back.tag == job.desc.tag &&
            back.block == job.desc.block && back.page == job.desc.page &&
            back.codeword == job.desc.codeword && back.stripe_members == 3,
        "descriptor round trip");
  CHECK(words[0] == (job.desc.tag | 1u << 16) && words[1] == (30u | 1u << 9) &&
            words[2] == (30u | 90u << 16),
        "descriptor layout");

  /* Reserved bits of every word */
  static const uint32_t reserved_bit[8] = {1u << 22, 1u << 10, 1u << 28, 0, 0, 0, 1u << 5, 1u};
  for (int w = 0; w < 8; w++) {
    if (!reserved_bit[w])
      continue;
    cl_desc_pack(&job.desc, words);
    words[w] |= reserved_bit[w];
    cl_job_desc_t bad;
    cl_desc_unpack(words, &bad);
    cl_ladder_run(&bad, &cfg, job.raw, NULL, cl_ladder_nand_sense, nand, NULL, &res);
    CHECK(res.status == CL_STATUS_BAD_DESCRIPTOR && res.last_step == CL_STEP_NONE &&
              res.reason == CL_REASON_NONE && res.decodes == 0 && res.senses == 0,
          "reserved bit in word %d", w);
  }

  cl_job_desc_t d = job.desc;
  d.page_type = 3;
  CHECK(cl_desc_bad(&d, 1), "page type 3");
  d = job.desc;
  d.step_mask = 0;
  CHECK(cl_desc_bad(&d, 1), "empty step mask");
  d = job.desc;
  d.out_addr = 0x20010;
  CHECK(cl_desc_bad(&d, 1), "misaligned output");
  d = job.desc;
  d.hard_addr = 0x10008;
  CHECK(cl_desc_bad(&d, 1), "misaligned HARD input");
  d.step_mask = CL_STEP_BIT(CL_STEP_RETRY);
  CHECK(!cl_desc_bad(&d, 1), "HARD input address ignored without HARD");
  d = job.desc;
  d.step_mask = CL_STEP_BIT(CL_STEP_XOR);
  d.stripe_addr = 0x44;
  CHECK(cl_desc_bad(&d, 1) && !cl_desc_bad(&d, 0), "misaligned stripe list");
  d.stripe_addr = 0x40;
  d.stripe_members = 0;
  CHECK(cl_desc_bad(&d, 1) && !cl_desc_bad(&d, 0), "no stripe members");
  d.stripe_members = 31;
  CHECK(!cl_desc_bad(&d, 1), "good stripe");

  /* No runnable step, in a build with HARD and RETRY only */
  cfg.steps_built = CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_RETRY);
  job.desc.step_mask = CL_STEP_BIT(CL_STEP_VALLEY) | CL_STEP_BIT(CL_STEP_SOFT3);
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_NO_STEP &&
            res.last_step == CL_STEP_NONE && res.decodes == 0,
        "no built step");
  job.desc.step_mask = CL_STEP_BIT(CL_STEP_XOR);
  cfg.xor_built = 0;
  cfg.steps_built = CL_STEPS_ALL;
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_NO_STEP,
        "XOR only in a build without XOR");

  /* Unbuilt steps after a failed HARD keep its reason */
  cfg = (cl_ladder_cfg_t){0};
  base_cfg(&cfg, 0);
  cfg.steps_built = CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_RETRY);
  memset(job.raw, 0x55, CL_CW_BYTES);
  job.desc.step_mask = CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_SOFT2);
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_ITER_LIMIT &&
            res.last_step == CL_STEP_HARD,
        "unbuilt SOFT2 after HARD");

  /* Completion record layout */
  memset(&res, 0, sizeof res);
  res.status = 6;
  res.last_step = 5;
  res.reason = 4;
  res.iterations = 19;
  res.iterations_total = 201;
  res.miscorrections = 3;
  res.corrected_bits = 0xBEEF;
  res.retry_reads = 17;
  res.ones_disparity = -1234;
  for (int l = 0; l < CL_LEVELS; l++)
    res.offsets[l] = (int8_t)(l % 2 ? -l - 1 : l + 1);
  res.retry_entry = 31;
  res.restarts = 2;
  cl_cpl_pack(&res, 0xCAFE, 45, words);
  CHECK(words[0] == (0xCAFEu | 45u << 16 | 6u << 24 | 5u << 28), "word 0 %08x", words[0]);
  CHECK(words[1] == (4u | 19u << 8 | 201u << 16 | 3u << 24), "word 1 %08x", words[1]);
  CHECK(words[2] == (0xBEEFu | 17u << 16), "word 2");
  CHECK(words[3] == (uint32_t)-1234, "word 3");
  CHECK(words[4] == 0xFC03FE01u && words[5] == 0x0007FA05u, "offset words %08x %08x", words[4],
        words[5]);
  CHECK(words[6] == (31u | 2u << 8) && words[7] == 0, "word 6");
}

/* VALLEY, SOFT2, SOFT3 and XOR as specified, run with every step built */
static void later_steps(void)
{
  job_case_t job;
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t res;
  cl_ladder_faults_t faults;

  /* VALLEY after a failed walk */
  make_job(&job, 40, 1, 150.0, CL_STEP_BIT(CL_STEP_RETRY) | CL_STEP_BIT(CL_STEP_VALLEY));
  base_cfg(&cfg, 1);
  cfg.steps_built = CL_STEPS_ALL;
  cfg.retry_length[1] = 2;
  cfg.retry_limit = 2;
  memset(cfg.retry_table[1][0], 0, CL_LEVELS);
  memcpy(cfg.retry_table[1][1], bad_vector, CL_LEVELS);
  cfg.sweep_step = 3;
  run(&job, &cfg, NULL, &res);

  int32_t d0, d1;
  {
    uint8_t read[CL_CW_BYTES];
    cl_ladder_nand_sense(nand, &res.sense[0].addr, 0, cfg.retry_table[1][0], read);
    d0 = abs(cl_ones_disparity(read));
    cl_ladder_nand_sense(nand, &res.sense[0].addr, 0, cfg.retry_table[1][1], read);
    d1 = abs(cl_ones_disparity(read));
  }
  const int8_t *center = d1 < d0 ? cfg.retry_table[1][1] : cfg.retry_table[1][0];
  CHECK(res.valley_searched && memcmp(res.valley_center, center, CL_LEVELS) == 0,
        "VALLEY center is the walk vector with the smaller disparity");
  CHECK(res.senses == 2 + 21 + 1, "VALLEY senses %u", res.senses);
  uint32_t ones[3][CL_SWEEP_POSITIONS];
  int sweep_ok = 1;
  for (unsigned j = 0; j < 3; j++)
    for (unsigned k = 0; k < CL_SWEEP_POSITIONS; k++) {
      const cl_ladder_sense_t *s = &res.sense[2 + 7 * j + k];
      int8_t expect[CL_LEVELS];
      uint8_t read[CL_CW_BYTES];
      cl_valley_sweep_offsets(center, 1, j, k, 3, expect);
      sweep_ok &= s->role == CL_ROLE_VALLEY_BASE + 7 * j + k &&
                  memcmp(s->offsets, expect, CL_LEVELS) == 0;
      cl_ladder_nand_sense(nand, &s->addr, s->role, s->offsets, read);
      ones[j][k] = cl_ones_count(read);
    }
  CHECK(sweep_ok, "sweep roles and vectors");
  int8_t best[CL_LEVELS];
  cl_valley_search(center, 1, 3, (const uint32_t(*)[CL_SWEEP_POSITIONS])ones, best);
  CHECK(memcmp(best, res.valley_best, CL_LEVELS) == 0 &&
            memcmp(res.sense[23].offsets, best, CL_LEVELS) == 0 && res.sense[23].role == 0,
        "VALLEY best vector and final read");
  {
    cl_nand_params_t aged = params;
    aged.retention_mv = 150.0;
    printf("VALLEY: raw BER %.4f at the center, %.4f at the best vector\n",
           cl_nand_raw_ber(&aged, 1, center), cl_nand_raw_ber(&aged, 1, best));
  }
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_VALLEY &&
            memcmp(res.offsets, best, CL_LEVELS) == 0 && res.retry_entry == 0 &&
            res.retry_reads == 2,
        "VALLEY delivers: status %u step %u reason %u", res.status, res.last_step, res.reason);

  memset(&faults, 0, sizeof faults);
  faults.sweep_fail = 1u << 9;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_SENSE &&
            res.last_step == CL_STEP_VALLEY && res.senses == 2 + 21 && !res.valley_searched,
        "sweep failure");

  /* The first failure in role order decides, whatever its kind */
  memset(&faults, 0, sizeof faults);
  faults.sweep_stage_error = 1u << 3;
  faults.sweep_fail = 1u << 12;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_AXI &&
            res.senses == 2 + 21 && !res.valley_searched,
        "sweep staging error ahead of a sweep failure: reason %u", res.reason);

  /* Sequence masks count the job's senses in issue order */
  memset(&faults, 0, sizeof faults);
  faults.sense_fail_seq = 1ull << 5;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_SENSE &&
            res.senses == 2 + 21 && !res.sense[5].ok && res.sense[6].ok,
        "sequence mask on sweep position 3");
  memset(&faults, 0, sizeof faults);
  faults.load_error_seq = 1ull << 23;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_AXI &&
            res.senses == 2 + 21 + 1 && res.valley_searched && res.decodes == 2,
        "load error on the VALLEY read: reason %u decodes %u", res.reason, res.decodes);

  /* SOFT2 miscorrects with an all-zero table, SOFT3 reuses its slot */
  make_job(&job, 41, 0, 0.0, CL_STEP_BIT(CL_STEP_SOFT2) | CL_STEP_BIT(CL_STEP_SOFT3));
  base_cfg(&cfg, 0);
  cfg.steps_built = CL_STEPS_ALL;
  memset(cfg.retry_table[0][0], 0, CL_LEVELS);
  memset(cfg.llr_table[job.desc.die][0][CL_MODE_SOFT2], 0, 8);
  run(&job, &cfg, NULL, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_SOFT3 &&
            res.miscorrections == 1 && res.decodes == 2 && res.senses == 5,
        "SOFT3 after a SOFT2 miscorrection: status %u step %u senses %u", res.status,
        res.last_step, res.senses);
  int soft_ok = 1;
  static const int deltas[5] = {0, -1, 1, -2, 2};
  for (unsigned r = 0; r < 5 && r < res.senses; r++) {
    int8_t expect[CL_LEVELS];
    cl_offsets_shift(zero_vector, 0, deltas[r] * 4, expect);
    soft_ok &= res.sense[r].role == r + 1 && memcmp(res.sense[r].offsets, expect, 7) == 0;
  }
  CHECK(soft_ok, "soft senses center on the history vector");
  CHECK(memcmp(res.offsets, zero_vector, CL_LEVELS) == 0, "soft decode offsets");

  memset(&faults, 0, sizeof faults);
  faults.soft_sense_fail[0] = 1u << 1;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_SOFT3 &&
            res.senses == 3 + 5 && res.decodes == 1,
        "SOFT3 senses all five after a SOFT2 sense failure");
  faults.soft_sense_fail[1] = 1u << 4;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_SENSE &&
            res.last_step == CL_STEP_SOFT3,
        "both soft steps fail");
  memset(&faults, 0, sizeof faults);
  faults.soft_stage_error[1] = 1u << 3;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_AXI,
        "soft staging error");

  /* XOR over a stripe of data codewords and a parity codeword */
  for (unsigned width = 3; width <= 4; width++) {
    job_case_t data[4];
    uint8_t sum[CL_PAYLOAD_BYTES], parity[CL_CW_BYTES], ks[CL_CW_BYTES], stored[CL_CW_BYTES];
    cl_page_addr_t members[4];
    memset(sum, 0, sizeof sum);
    for (unsigned d = 0; d < width; d++) {
      make_job(&data[d], 50 + 10 * width + d, d % 3, 0.0, CL_STEP_BIT(CL_STEP_XOR));
      for (unsigned i = 0; i < CL_PAYLOAD_BYTES; i++)
        sum[i] ^= data[d].payload[i];
    }
    cl_encode(sum, parity);
    cl_page_addr_t parity_addr = {63, 900 + width, 5, 1, 3};
    cl_keystream(cl_page_seed(63, 900 + width, 5, 1), 3, ks);
    cl_scramble(parity, ks, stored);
    cl_nand_program_codeword(nand, 63, 900 + width, 5, 1, 3, stored);

    unsigned count = 0;
    members[count++] = parity_addr;
    for (unsigned d = 1; d < width; d++) {
      cl_page_addr_t a = {data[d].desc.die, data[d].desc.block, data[d].desc.page,
                          data[d].desc.page_type, data[d].desc.codeword};
      members[count++] = a;
    }
    job = data[0];
    job.desc.stripe_members = (uint8_t)count;
    job.desc.stripe_addr = 0x3000;
    base_cfg(&cfg, job.desc.page_type);
    cfg.steps_built = CL_STEPS_ALL;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, NULL, &res);
    CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_XOR &&
              memcmp(res.payload, job.payload, CL_PAYLOAD_BYTES) == 0 && res.decodes == count,
          "XOR rebuild from %u members: status %u reason %u", count, res.status, res.reason);
    int roles = res.senses == count;
    for (unsigned m = 0; m < count && m < res.senses; m++)
      roles &= res.sense[m].role == CL_ROLE_XOR_BASE + m &&
               res.sense[m].addr.block == members[m].block;
    CHECK(roles, "XOR member senses");

    memset(&faults, 0, sizeof faults);
    faults.list_error = 1;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.reason == CL_REASON_STRIPE && res.senses == 0, "list read error");
    memset(&faults, 0, sizeof faults);
    faults.member_sense_fail = 1u << 1;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.reason == CL_REASON_SENSE && res.senses == 2, "member sense failure");
    members[count - 1].page = 4095;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, NULL, &res);
    CHECK(res.reason == CL_REASON_STRIPE && res.status == CL_STATUS_UNCORRECTABLE,
          "member that does not decode");
  }
}

/* Double-bit memory errors: restarts, the restart limit, soft slots, XOR */
static void memory_errors(void)
{
  job_case_t job;
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t clean, res;
  cl_ladder_faults_t faults;

  /* HARD then RETRY; the HARD decode fails and the walk delivers at entry 2 */
  make_job(&job, 70, 1, STRESS_MV, CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_RETRY));
  base_cfg(&cfg, 1);
  run(&job, &cfg, NULL, &clean);
  CHECK(clean.status == CL_STATUS_DELIVERED && clean.last_step == CL_STEP_RETRY &&
            clean.decodes == 4 && clean.restarts == 0,
        "memory base case: status %u step %u decodes %u", clean.status, clean.last_step,
        clean.decodes);

  /* One stopped attempt of the delivering decode: restarted, result as clean */
  memset(&faults, 0, sizeof faults);
  faults.mem_events = 1;
  faults.mem_decode = 3;
  faults.mem_kind = CL_MEM_FAULT_DECODE;
  faults.mem_stop_iterations = 2;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.restarts == 1 && res.mem_uncorrected == 1 &&
            res.iterations == clean.iterations && res.corrected_bits == clean.corrected_bits &&
            res.iterations_total == clean.iterations_total + 2 && res.decodes == 4 &&
            res.decodes_stopped == 1 && memcmp(res.payload, clean.payload, CL_PAYLOAD_BYTES) == 0,
        "restart of the last decode: restarts %u total %u", res.restarts, res.iterations_total);

  /* In the output buffer the stopped attempt had run every iteration */
  faults.mem_kind = CL_MEM_FAULT_OUT;
  faults.mem_events = 2;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.restarts == 2 &&
            res.iterations_total == clean.iterations_total + 2 * clean.iterations,
        "two output buffer restarts: total %u", res.iterations_total);

  /* Past the limit the step fails with MEMORY and the ladder continues */
  faults.mem_kind = CL_MEM_FAULT_DECODE;
  faults.mem_decode = 0;
  faults.mem_events = 3;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_RETRY &&
            res.restarts == 2 && res.mem_uncorrected == 3 && res.decodes == 3,
        "HARD at the restart limit, RETRY delivers: restarts %u decodes %u", res.restarts,
        res.decodes);
  cfg.restart_limit = 0;
  faults.mem_events = 1;
  faults.mem_decode = 2;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_MEMORY &&
            res.last_step == CL_STEP_RETRY && res.restarts == 0 && res.retry_reads == 2 &&
            res.iterations == faults.mem_stop_iterations,
        "limit 0 ends the walk with MEMORY: reason %u reads %u iterations %u", res.reason,
        res.retry_reads, res.iterations);

  /* Soft slot: the step's senses are repeated into a fresh slot */
  make_job(&job, 71, 0, 0.0, CL_STEP_BIT(CL_STEP_SOFT2));
  base_cfg(&cfg, 0);
  memset(cfg.retry_table[0][0], 0, CL_LEVELS);
  run(&job, &cfg, NULL, &clean);
  memset(&faults, 0, sizeof faults);
  faults.mem_kind = CL_MEM_FAULT_SOFT;
  faults.mem_events = 1;
  faults.mem_decode = 0;
  run(&job, &cfg, &faults, &res);
  CHECK(clean.senses == 3 && res.senses == 6 && res.restarts == 1 &&
            res.status == clean.status && res.iterations_total == clean.iterations_total &&
            res.sense[3].role == CL_ROLE_SOFT_CENTER,
        "soft slot error repeats the senses: %u senses", res.senses);
  faults.mem_events = 3;
  run(&job, &cfg, &faults, &res);
  CHECK(res.senses == 9 && res.status == CL_STATUS_UNCORRECTABLE &&
            res.reason == CL_REASON_MEMORY && res.decodes == 0,
        "soft slot errors past the limit");

  /* Abort while a sense is outstanding and while a decode runs */
  make_job(&job, 72, 1, STRESS_MV, CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_RETRY));
  base_cfg(&cfg, 1);
  run(&job, &cfg, NULL, &clean);
  memset(&faults, 0, sizeof faults);
  faults.abort_at = CL_ABORT_AT_SENSE;
  faults.abort_index = 1;
  faults.abort_status = CL_STATUS_ABORTED;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_ABORTED && res.last_step == CL_STEP_RETRY &&
            res.reason == CL_REASON_ITER_LIMIT && res.retry_reads == 2 && res.decodes == 2 &&
            !res.payload_written && !res.history_write,
        "abort at the second retry sense: status %u reads %u", res.status, res.retry_reads);
  faults.abort_at = CL_ABORT_AT_DECODE;
  faults.abort_index = 0;
  faults.abort_status = CL_STATUS_TIMEOUT;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == CL_STATUS_TIMEOUT && res.last_step == CL_STEP_HARD &&
            res.reason == CL_REASON_NONE && res.decodes == 0 && res.iterations_total == 0,
        "expiry during the HARD decode");

  /* The disparity of a read counts only once its decode has a result */
  CHECK(res.ones_disparity == 0, "expiry during the HARD decode: disparity %d",
        res.ones_disparity);
  faults.abort_index = 1;
  faults.abort_status = CL_STATUS_ABORTED;
  run(&job, &cfg, &faults, &res);
  {
    uint8_t read[CL_CW_BYTES];
    cl_ladder_nand_sense(nand, &res.sense[0].addr, CL_ROLE_READ, res.sense[0].offsets, read);
    CHECK(res.status == CL_STATUS_ABORTED && res.last_step == CL_STEP_RETRY &&
              res.decodes == 1 && res.retry_reads == 1 &&
              res.ones_disparity == cl_ones_disparity(job.raw) &&
              cl_ones_disparity(read) != cl_ones_disparity(job.raw),
          "abort during the first retry decode: disparity %d, HARD input %d, retry read %d",
          res.ones_disparity, cl_ones_disparity(job.raw), cl_ones_disparity(read));
  }
  faults.abort_index = clean.decodes;
  faults.abort_status = CL_STATUS_ABORTED;
  run(&job, &cfg, &faults, &res);
  CHECK(res.status == clean.status && res.history_write == clean.history_write,
        "abort after the outcome changes nothing");
}

/* XOR stripes of 2 to 32 codewords, member failures and accumulator errors */
static void xor_stripes(void)
{
  static const unsigned widths[] = {1, 2, 30, 31};
  static job_case_t data[CL_XOR_MEMBERS_MAX];
  cl_page_addr_t members[CL_XOR_MEMBERS_MAX];
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t res;
  cl_ladder_faults_t faults;
  uint8_t sum[CL_PAYLOAD_BYTES], zero_payload[CL_PAYLOAD_BYTES];
  uint8_t parity[CL_CW_BYTES], k[CL_CW_BYTES], ks[CL_CW_BYTES], stored[CL_CW_BYTES];

  memset(zero_payload, 0, sizeof zero_payload);
  cl_encode(zero_payload, k);

  for (unsigned w = 0; w < sizeof widths / sizeof widths[0]; w++) {
    unsigned count = widths[w];

    /* Data codewords 0 to count-1, the target being 0; the parity codeword is
       their XOR, with K added for an even count, so it encodes their payload XOR */
    memset(sum, 0, sizeof sum);
    memset(parity, 0, sizeof parity);
    for (unsigned d = 0; d < count; d++) {
      make_job(&data[d], 400 + 40 * w + d, d % 3, 0.0, CL_STEP_BIT(CL_STEP_XOR));
      for (unsigned i = 0; i < CL_PAYLOAD_BYTES; i++)
        sum[i] ^= data[d].payload[i];
      for (unsigned i = 0; i < CL_CW_BYTES; i++)
        parity[i] ^= data[d].codeword[i];
    }
    if (count % 2 == 0)
      for (unsigned i = 0; i < CL_CW_BYTES; i++)
        parity[i] ^= k[i];
    {
      uint8_t encoded[CL_CW_BYTES];
      cl_encode(sum, encoded);
      CHECK(memcmp(encoded, parity, CL_CW_BYTES) == 0, "parity of %u codewords", count);
    }
    cl_page_addr_t parity_addr = {62, 1000 + w, 7, 2, 1};
    cl_keystream(cl_page_seed(62, 1000 + w, 7, 2), 1, ks);
    cl_scramble(parity, ks, stored);
    cl_nand_program_codeword(nand, 62, 1000 + w, 7, 2, 1, stored);

    members[0] = parity_addr;
    for (unsigned d = 1; d < count; d++) {
      cl_page_addr_t a = {data[d].desc.die, data[d].desc.block, data[d].desc.page,
                          data[d].desc.page_type, data[d].desc.codeword};
      members[d] = a;
    }
    job_case_t job = data[0];
    job.desc.stripe_members = (uint8_t)count;
    job.desc.stripe_addr = 0x3000;
    base_cfg(&cfg, job.desc.page_type);
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, NULL, &res);
    CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_XOR &&
              memcmp(res.payload, job.payload, CL_PAYLOAD_BYTES) == 0 && res.decodes == count &&
              res.senses == count && res.offsets[3] == 0 && res.retry_entry == 0,
          "stripe of %u members: status %u reason %u", count, res.status, res.reason);
    unsigned last_iterations = res.iterations;

    /* Without XOR built the step is ignored */
    cfg.xor_built = 0;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, NULL, &res);
    CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_NO_STEP &&
              res.senses == 0,
          "stripe of %u without XOR built", count);
    cfg.xor_built = 1;

    /* Accumulator error: every member read, then MEMORY without a restart */
    memset(&faults, 0, sizeof faults);
    faults.mem_kind = CL_MEM_FAULT_XOR;
    faults.mem_events = 1;
    faults.mem_decode = count;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_MEMORY &&
              res.restarts == 0 && res.senses == count && res.iterations == last_iterations,
          "accumulator error found by the rebuild in a stripe of %u", count);
    if (count > 1) {
      faults.mem_decode = 1;
      cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults,
                    &res);
      CHECK(res.reason == CL_REASON_MEMORY && res.decodes == 2 && res.senses == 2,
            "accumulator error found by the second member in a stripe of %u", count);
    }

    /* A member decode stopped by a double-bit error fails the step at once */
    faults.mem_kind = CL_MEM_FAULT_DECODE;
    faults.mem_decode = count - 1;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.status == CL_STATUS_UNCORRECTABLE && res.reason == CL_REASON_MEMORY &&
              res.restarts == 0 && res.decodes == count - 1,
          "member memory error in a stripe of %u", count);

    /* The last member fails to sense, fails to decode, or the list read fails */
    memset(&faults, 0, sizeof faults);
    faults.member_sense_fail = 1u << (count - 1);
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.reason == CL_REASON_SENSE && res.senses == count && res.decodes == count - 1,
          "last member sense failure in a stripe of %u", count);
    memset(&faults, 0, sizeof faults);
    faults.list_error = 1;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.reason == CL_REASON_STRIPE && res.senses == 0 && res.last_step == CL_STEP_XOR,
          "list error in a stripe of %u", count);
    members[count - 1].page = 4094;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, NULL, &res);
    CHECK(res.reason == CL_REASON_STRIPE && res.status == CL_STATUS_UNCORRECTABLE &&
              res.iterations == cfg.iter_limit,
          "last member does not decode in a stripe of %u", count);

    /* Abort while the last member senses */
    memset(&faults, 0, sizeof faults);
    faults.abort_at = CL_ABORT_AT_SENSE;
    faults.abort_index = count - 1;
    faults.abort_status = CL_STATUS_ABORTED;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    CHECK(res.status == CL_STATUS_ABORTED && res.last_step == CL_STEP_XOR &&
              res.reason == CL_REASON_NONE && res.decodes == count - 1,
          "abort in a stripe of %u", count);
  }
}

static unsigned saturate_total(unsigned total)
{
  return total > 255 ? 255 : total;
}

/* Senses, decodes and reason of a list error job as read_members gives them */
static int list_run_is(const cl_ladder_result_t *res, unsigned senses, unsigned decodes,
                       unsigned reason)
{
  return res->status == CL_STATUS_UNCORRECTABLE && res->last_step == CL_STEP_XOR &&
         res->reason == reason && res->senses == senses && res->decodes == decodes &&
         res->step_decodes[CL_STEP_XOR] == decodes && !res->payload_written;
}

/* Stripe list read errors on a 20-member list: list_error is 1 + the member
   whose record the failed beat carried */
static void list_errors(void)
{
  enum { COUNT = 20, MIDDLE = 11, FAILED = 4 };
  static job_case_t data[COUNT];
  cl_page_addr_t members[COUNT];
  cl_ladder_cfg_t cfg;
  cl_ladder_result_t clean, res, next;
  cl_ladder_faults_t faults;
  uint8_t zero_payload[CL_PAYLOAD_BYTES], parity[CL_CW_BYTES], k[CL_CW_BYTES];
  uint8_t ks[CL_CW_BYTES], stored[CL_CW_BYTES], read[CL_CW_BYTES];

  /* Target 0, parity as the first record, data 1 to 19 after it */
  memset(zero_payload, 0, sizeof zero_payload);
  cl_encode(zero_payload, k);
  memcpy(parity, k, CL_CW_BYTES);
  for (unsigned d = 0; d < COUNT; d++) {
    make_job(&data[d], 600 + d, d % 3, 0.0, CL_STEP_BIT(CL_STEP_XOR));
    for (unsigned i = 0; i < CL_CW_BYTES; i++)
      parity[i] ^= data[d].codeword[i];
  }
  cl_keystream(cl_page_seed(61, 1100, 9, 0), 2, ks);
  cl_scramble(parity, ks, stored);
  cl_nand_program_codeword(nand, 61, 1100, 9, 0, 2, stored);
  members[0] = (cl_page_addr_t){61, 1100, 9, 0, 2};
  for (unsigned d = 1; d < COUNT; d++) {
    cl_page_addr_t a = {data[d].desc.die, data[d].desc.block, data[d].desc.page,
                        data[d].desc.page_type, data[d].desc.codeword};
    members[d] = a;
  }
  job_case_t job = data[0];
  job.desc.stripe_members = COUNT;
  job.desc.stripe_addr = 0x5000;
  base_cfg(&cfg, job.desc.page_type);

  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, NULL, &clean);
  CHECK(clean.status == CL_STATUS_DELIVERED && clean.last_step == CL_STEP_XOR &&
            clean.senses == COUNT && clean.decodes == COUNT &&
            memcmp(clean.payload, job.payload, CL_PAYLOAD_BYTES) == 0,
        "list error base case: status %u reason %u senses %u", clean.status, clean.reason,
        clean.senses);

  /* Error on the first record: nothing sensed */
  memset(&faults, 0, sizeof faults);
  faults.list_error = 1;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, 0, 0, CL_REASON_STRIPE) && res.iterations == 0 &&
            res.iterations_total == 0,
        "list error on record 0: reason %u senses %u decodes %u", res.reason, res.senses,
        res.decodes);

  /* Error in the middle: members 0 to 10 in list order, and the fields of member 10 */
  faults.list_error = 1 + MIDDLE;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, MIDDLE, MIDDLE, CL_REASON_STRIPE),
        "list error on record %u: reason %u senses %u decodes %u", MIDDLE, res.reason,
        res.senses, res.decodes);
  {
    int order = res.senses == MIDDLE;
    for (unsigned m = 0; m < res.senses && m < MIDDLE; m++)
      order &= res.sense[m].role == CL_ROLE_XOR_BASE + m && res.sense[m].ok &&
               res.sense[m].addr.die == members[m].die &&
               res.sense[m].addr.block == members[m].block &&
               res.sense[m].addr.page == members[m].page &&
               memcmp(res.sense[m].offsets, zero_vector, CL_LEVELS) == 0;
    CHECK(order, "list error on record %u: members sensed in list order", MIDDLE);
  }
  cl_ladder_nand_sense(nand, &members[MIDDLE - 1], CL_ROLE_XOR_BASE, zero_vector, read);
  CHECK(res.ones_disparity == cl_ones_disparity(read) && res.retry_entry == 0 &&
            memcmp(res.offsets, zero_vector, CL_LEVELS) == 0,
        "list error on record %u: disparity %d of member %u", MIDDLE, res.ones_disparity,
        MIDDLE - 1);

  /* Each record in turn: one more member, its iterations added to the total */
  {
    int prefix_ok = 1;
    faults.list_error = 1;
    cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
    for (unsigned m = 1; m < COUNT; m++) {
      faults.list_error = (int)(1 + m);
      cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults,
                    &next);
      if (!list_run_is(&next, m, m, CL_REASON_STRIPE) ||
          next.iterations_total != saturate_total(res.iterations_total + next.iterations)) {
        prefix_ok = 0;
        printf("list error on record %u: senses %u decodes %u reason %u total %u after %u\n", m,
               next.senses, next.decodes, next.reason, next.iterations_total,
               res.iterations_total);
      }
      res = next;
    }
    CHECK(prefix_ok, "list error on every record of %u", COUNT);
  }

  /* A member failure ahead of the record gives its own reason */
  memset(&faults, 0, sizeof faults);
  faults.member_sense_fail = 1u << FAILED;
  faults.list_error = 1 + MIDDLE;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, FAILED + 1, FAILED, CL_REASON_SENSE) && !res.sense[FAILED].ok,
        "sense failure of member %u ahead of record %u: reason %u senses %u decodes %u", FAILED,
        MIDDLE, res.reason, res.senses, res.decodes);
  faults.list_error = 1 + FAILED + 1;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, FAILED + 1, FAILED, CL_REASON_SENSE),
        "sense failure of member %u, record %u fails: reason %u", FAILED, FAILED + 1, res.reason);
  faults.member_sense_fail = 0;
  faults.member_stage_error = 1u << FAILED;
  faults.list_error = 1 + MIDDLE;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, FAILED + 1, FAILED, CL_REASON_AXI),
        "staging error of member %u ahead of record %u: reason %u", FAILED, MIDDLE, res.reason);

  /* A member on or after the failed record is never sensed, so its failure is not seen */
  faults.member_stage_error = 0;
  faults.member_sense_fail = 1u << FAILED;
  faults.list_error = 1 + FAILED;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, FAILED, FAILED, CL_REASON_STRIPE),
        "sense failure of member %u on the failed record: reason %u senses %u", FAILED,
        res.reason, res.senses);

  /* A member decode stopped by a double-bit error ahead of the record */
  memset(&faults, 0, sizeof faults);
  faults.list_error = 1 + MIDDLE;
  faults.mem_kind = CL_MEM_FAULT_DECODE;
  faults.mem_events = 1;
  faults.mem_decode = FAILED;
  faults.mem_stop_iterations = 3;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, FAILED + 1, FAILED, CL_REASON_MEMORY) && res.restarts == 0 &&
            res.decodes_stopped == 1,
        "member memory error ahead of record %u: reason %u senses %u", MIDDLE, res.reason,
        res.senses);

  /* Past the last record every member runs and the step still fails with STRIPE */
  memset(&faults, 0, sizeof faults);
  faults.list_error = 1 + COUNT;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, COUNT, COUNT, CL_REASON_STRIPE) &&
            res.iterations == clean.iterations && res.iterations_total == clean.iterations_total &&
            res.ones_disparity == clean.ones_disparity,
        "list error past the list: reason %u senses %u decodes %u", res.reason, res.senses,
        res.decodes);
  faults.list_error = 1 + CL_XOR_MEMBERS_MAX;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(list_run_is(&res, COUNT, COUNT, CL_REASON_STRIPE),
        "list error past the longest list: reason %u senses %u", res.reason, res.senses);

  /* A step ahead of XOR that delivers never reads the list */
  job.desc.step_mask = CL_STEP_BIT(CL_STEP_HARD) | CL_STEP_BIT(CL_STEP_XOR);
  faults.list_error = 1 + MIDDLE;
  cl_ladder_run(&job.desc, &cfg, job.raw, members, cl_ladder_nand_sense, nand, &faults, &res);
  CHECK(res.status == CL_STATUS_DELIVERED && res.last_step == CL_STEP_HARD && res.senses == 0 &&
            res.decodes == 1,
        "list error behind a HARD delivery: status %u step %u", res.status, res.last_step);
}

/* Stressed wordlines on the top-level testbench's NAND (raw BER 0.04% fresh):
   codewords that HARD and RETRY cannot correct and SOFT2, SOFT3 or VALLEY can */
static void stress_cases(void)
{
  static const struct {
    double retention_mv;
    double disturb_mv;
    unsigned mask;
    unsigned sweep_step;
  } stress[] = {
      {170.0, 0.0, 0x1B, 2},
      {0.0, 600.0, 0x1B, 2},
      {0.0, 700.0, 0x1B, 2},
      {250.0, 0.0, 0x07, 6},
  };
  cl_nand_params_t tb_params;
  cl_nand_default_params(&tb_params);
  cl_nand_calibrate(&tb_params, 0.0004, 3);
  cl_nand_t *saved = nand;
  nand = cl_nand_create(77, &tb_params);

  unsigned soft_total[2] = {0, 0};
  for (unsigned c = 0; c < sizeof stress / sizeof stress[0]; c++) {
    unsigned delivered[CL_STEP_XOR + 1] = {0};
    unsigned moved = 0;
    for (unsigned i = 0; i < 12; i++) {
      job_case_t job;
      cl_ladder_cfg_t cfg;
      cl_ladder_result_t res;
      static const int8_t zero[CL_LEVELS] = {0};
      unsigned page_type = i % 3;
      make_job(&job, 200 + 20 * c + i, page_type, stress[c].retention_mv, stress[c].mask);
      cl_nand_set_stress(nand, job.desc.die, job.desc.block, job.desc.page,
                         stress[c].retention_mv, stress[c].disturb_mv);
      cl_nand_sense(nand, job.desc.die, job.desc.block, job.desc.page, page_type,
                    job.desc.codeword, zero, job.raw);
      cl_ladder_default_cfg(&cfg);
      cfg.iter_limit = 12;
      cfg.retry_length[page_type] = 2;
      cfg.retry_limit = 2;
      memset(cfg.retry_table[page_type][1], -1, CL_LEVELS);
      cfg.sweep_step = stress[c].sweep_step;
      run(&job, &cfg, NULL, &res);
      if (res.status == CL_STATUS_DELIVERED) {
        delivered[res.last_step]++;
        CHECK(memcmp(res.payload, job.payload, CL_PAYLOAD_BYTES) == 0, "stress payload");
      }
      moved += res.valley_searched && memcmp(res.valley_best, res.valley_center, CL_LEVELS) != 0;
    }
    printf("retention %.0f mV, disturb %.0f mV: delivered HARD %u RETRY %u VALLEY %u SOFT2 %u "
           "SOFT3 %u, valley moved %u\n",
           stress[c].retention_mv, stress[c].disturb_mv, delivered[0], delivered[1], delivered[2],
           delivered[3], delivered[4], moved);
    soft_total[0] += delivered[CL_STEP_SOFT2];
    soft_total[1] += delivered[CL_STEP_SOFT3];
    if (stress[c].mask & CL_STEP_BIT(CL_STEP_SOFT2))
      CHECK(delivered[CL_STEP_SOFT2] + delivered[CL_STEP_SOFT3] > 0,
            "soft steps deliver what HARD and RETRY cannot");
    else
      CHECK(delivered[CL_STEP_VALLEY] > 0 && moved > 0, "VALLEY moves the vector and delivers");
  }
  CHECK(soft_total[0] > 0 && soft_total[1] > 0, "both soft steps deliver on stressed wordlines");
  cl_nand_free(nand);
  nand = saved;
}

int main(void)
{
  static const int8_t zero[CL_LEVELS] = {0};

  cl_nand_default_params(&params);
  cl_nand_calibrate(&params, 0.0012, 3);
  nand = cl_nand_create(1234, &params);

  /* Retry vectors: one that follows the retention shift, one that goes the
     other way */
  for (int l = 0; l < CL_LEVELS; l++) {
    good_vector[l] = (int8_t)lrint(-STRESS_MV * (l + 0.5) / 7.0 / params.dac_step_mv);
    bad_vector[l] = (int8_t)(-good_vector[l] / 2);
  }
  {
    cl_nand_params_t aged = params;
    aged.retention_mv = STRESS_MV;
    for (unsigned t = 0; t < 3; t++) {
      double at_good = cl_nand_raw_ber(&aged, t, good_vector);
      double at_bad = cl_nand_raw_ber(&aged, t, bad_vector);
      double at_zero = cl_nand_raw_ber(&aged, t, zero);
      printf("page type %u, %.0f mV retention: raw BER %.4f good, %.4f bad, %.4f zero\n", t,
             STRESS_MV, at_good, at_bad, at_zero);
      CHECK(at_good < 0.0035 && at_bad > 0.02 && at_zero > 0.008, "retry vectors of page type %u",
            t);
    }
  }

  hard_paths();
  retry_paths();
  descriptors();
  memory_errors();
  xor_stripes();
  list_errors();
  later_steps();
  stress_cases();

  cl_nand_free(nand);
  return test_finish();
}
