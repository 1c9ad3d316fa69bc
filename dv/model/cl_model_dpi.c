/* DPI-C wrappers of the reference model for the SystemVerilog testbenches */
#include "cl_ladder.h"
#include "cl_nand.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Open arrays. A wrong size is reported and the call does nothing, so a
   testbench mistake shows up as a mismatch instead of a crash. */

static int array_size(const svOpenArrayHandle h)
{
  return svSize(h, 1);
}

static int copy_in(const svOpenArrayHandle h, void *dst, size_t count, const char *what)
{
  if (array_size(h) < (int)count) {
    fprintf(stderr, "cl_model_dpi: %s holds %d bytes, %zu needed\n", what, array_size(h), count);
    return -1;
  }
  const uint8_t *data = (const uint8_t *)svGetArrayPtr(h);
  if (data && svSizeOfArray(h) >= (int)count) {
    memcpy(dst, data, count);
    return 0;
  }
  int left = svLeft(h, 1), dir = svLeft(h, 1) <= svRight(h, 1) ? 1 : -1;
  for (size_t i = 0; i < count; i++)
    ((uint8_t *)dst)[i] = *(const uint8_t *)svGetArrElemPtr1(h, left + dir * (int)i);
  return 0;
}

static int copy_out(const svOpenArrayHandle h, const void *src, size_t count, const char *what)
{
  if (array_size(h) < (int)count) {
    fprintf(stderr, "cl_model_dpi: %s holds %d bytes, %zu needed\n", what, array_size(h), count);
    return -1;
  }
  uint8_t *data = (uint8_t *)svGetArrayPtr(h);
  if (data && svSizeOfArray(h) >= (int)count) {
    memcpy(data, src, count);
    return 0;
  }
  int left = svLeft(h, 1), dir = svLeft(h, 1) <= svRight(h, 1) ? 1 : -1;
  for (size_t i = 0; i < count; i++)
    *(uint8_t *)svGetArrElemPtr1(h, left + dir * (int)i) = ((const uint8_t *)src)[i];
  return 0;
}

static int copy_words_in(const svOpenArrayHandle h, uint32_t *dst, size_t count, const char *what)
{
  if (array_size(h) < (int)count) {
    fprintf(stderr, "cl_model_dpi: %s holds %d words, %zu needed\n", what, array_size(h), count);
    return -1;
  }
  int left = svLeft(h, 1), dir = svLeft(h, 1) <= svRight(h, 1) ? 1 : -1;
  for (size_t i = 0; i < count; i++)
    dst[i] = *(const uint32_t *)svGetArrElemPtr1(h, left + dir * (int)i);
  return 0;
}

static int copy_words_out(const svOpenArrayHandle h, const uint32_t *src, size_t count,
                          const char *what)
{
  if (array_size(h) < (int)count) {
    fprintf(stderr, "cl_model_dpi: %s holds %d words, %zu needed\n", what, array_size(h), count);
    return -1;
  }
  int left = svLeft(h, 1), dir = svLeft(h, 1) <= svRight(h, 1) ? 1 : -1;
  for (size_t i = 0; i < count; i++)
    *(uint32_t *)svGetArrElemPtr1(h, left + dir * (int)i) = src[i];
  return 0;
}

/* Code */

unsigned int cl_dpi_z(void)
{
  return CL_Z;
}

unsigned int cl_dpi_crc32(const svOpenArrayHandle data, unsigned int length)
{
  uint8_t *buf = (uint8_t *)malloc(length ? length : 1);
  uint32_t crc = 0;
  if (copy_in(data, buf, length, "crc data") == 0)
    crc = cl_crc32(buf, length);
  free(buf);
  return crc;
}

void cl_dpi_encode(const svOpenArrayHandle payload, const svOpenArrayHandle codeword)
{
  uint8_t in[CL_PAYLOAD_BYTES], out[CL_CW_BYTES];
  if (copy_in(payload, in, sizeof in, "payload"))
    return;
  cl_encode(in, out);
  copy_out(codeword, out, sizeof out, "codeword");
}

void cl_dpi_encode_info(const svOpenArrayHandle info, const svOpenArrayHandle codeword)
{
  uint8_t in[CL_INFO_BYTES], out[CL_CW_BYTES];
  if (copy_in(info, in, sizeof in, "info"))
    return;
  cl_encode_info(in, out);
  copy_out(codeword, out, sizeof out, "codeword");
}

int cl_dpi_syndrome_weight(const svOpenArrayHandle codeword)
{
  uint8_t in[CL_CW_BYTES];
  if (copy_in(codeword, in, sizeof in, "codeword"))
    return -1;
  return cl_syndrome_weight(in);
}

/* Scrambling and LLRs */

unsigned int cl_dpi_page_seed(unsigned int die, unsigned int block, unsigned int page,
                              unsigned int page_type)
{
  return cl_page_seed(die, block, page, page_type);
}

void cl_dpi_keystream(unsigned int seed, unsigned int codeword_index,
                      const svOpenArrayHandle keystream)
{
  uint8_t out[CL_CW_BYTES];
  cl_keystream(seed, codeword_index, out);
  copy_out(keystream, out, sizeof out, "keystream");
}

unsigned int cl_dpi_zero_count(const svOpenArrayHandle raw)
{
  uint8_t in[CL_CW_BYTES];
  if (copy_in(raw, in, sizeof in, "raw"))
    return 0;
  return cl_zero_count(in);
}

void cl_dpi_llr_default(unsigned int mode, const svOpenArrayHandle table)
{
  if (mode < 3)
    copy_out(table, cl_llr_default[mode], 8, "llr table");
}

void cl_dpi_llr_map(const svOpenArrayHandle h, const svOpenArrayHandle w1,
                    const svOpenArrayHandle w2, unsigned int mode, const svOpenArrayHandle table,
                    const svOpenArrayHandle keystream, const svOpenArrayHandle llr)
{
  uint8_t hp[CL_CW_BYTES], w1p[CL_CW_BYTES], w2p[CL_CW_BYTES], ks[CL_CW_BYTES];
  int8_t tab[8];
  int8_t *out = (int8_t *)malloc(CL_N);

  memset(w1p, 0, sizeof w1p);
  memset(w2p, 0, sizeof w2p);
  if (copy_in(h, hp, sizeof hp, "h plane") || copy_in(table, tab, 8, "llr table") ||
      copy_in(keystream, ks, sizeof ks, "keystream"))
    goto done;
  if (mode >= CL_MODE_SOFT2 && copy_in(w1, w1p, sizeof w1p, "w1 plane"))
    goto done;
  if (mode >= CL_MODE_SOFT3 && copy_in(w2, w2p, sizeof w2p, "w2 plane"))
    goto done;
  cl_llr_map(hp, w1p, w2p, mode, tab, ks, out);
  copy_out(llr, out, CL_N, "llr");
done:
  free(out);
}

/* Decoder and cl_post */

void cl_dpi_decode(const svOpenArrayHandle llr, unsigned int iter_limit,
                   const svOpenArrayHandle hard, unsigned int *iterations,
                   svBit *converged)
{
  int8_t *in = (int8_t *)malloc(CL_N);
  uint8_t out[CL_CW_BYTES];
  cl_dec_result_t result = {0, 0};

  *iterations = 0;
  *converged = 0;
  if (copy_in(llr, in, CL_N, "llr") == 0) {
    cl_decode(in, iter_limit, out, &result);
    copy_out(hard, out, sizeof out, "hard");
    *iterations = result.iterations;
    *converged = (svBit)(result.converged != 0);
  }
  free(in);
}

/* APP values after one layer of one iteration, for tracing an engine */
typedef struct {
  unsigned iteration;
  unsigned layer;
  int8_t *app;
  int taken;
} snapshot_t;

static void take_snapshot(void *context, unsigned iteration, unsigned layer, const int8_t *app)
{
  snapshot_t *snap = (snapshot_t *)context;
  if (iteration == snap->iteration && layer == snap->layer) {
    memcpy(snap->app, app, CL_N);
    snap->taken = 1;
  }
}

int cl_dpi_decode_snapshot(const svOpenArrayHandle llr, unsigned int iter_limit,
                           unsigned int iteration, unsigned int layer,
                           const svOpenArrayHandle app)
{
  int8_t *in = (int8_t *)malloc(CL_N);
  snapshot_t snap = {iteration, layer, (int8_t *)malloc(CL_N), 0};
  int status = -1;

  if (copy_in(llr, in, CL_N, "llr") == 0) {
    cl_decode_ex(in, iter_limit, NULL, NULL, NULL, take_snapshot, &snap);
    if (snap.taken) {
      copy_out(app, snap.app, CL_N, "app");
      status = 0;
    }
  }
  free(in);
  free(snap.app);
  return status;
}

void cl_dpi_post_check(const svOpenArrayHandle hard, const svOpenArrayHandle llr,
                       svBit *syndrome_zero, svBit *crc_ok, svBit *shortened_ok,
                       unsigned int *corrected)
{
  uint8_t h[CL_CW_BYTES];
  int8_t *l = (int8_t *)malloc(CL_N);
  cl_post_check_t check = {0, 0, 0, 0};

  if (copy_in(hard, h, sizeof h, "hard") == 0 && copy_in(llr, l, CL_N, "llr") == 0)
    cl_post_check(h, l, &check);
  *syndrome_zero = (svBit)check.syndrome_zero;
  *crc_ok = (svBit)check.crc_ok;
  *shortened_ok = (svBit)check.shortened_ok;
  *corrected = check.corrected;
  free(l);
}

/* Soft planes, valley search and XOR */

void cl_dpi_soft_planes(const svOpenArrayHandle center, const svOpenArrayHandle minus1,
                        const svOpenArrayHandle plus1, const svOpenArrayHandle minus2,
                        const svOpenArrayHandle plus2, const svOpenArrayHandle h,
                        const svOpenArrayHandle w1, const svOpenArrayHandle w2)
{
  uint8_t in[5][CL_CW_BYTES], out[3][CL_CW_BYTES];
  if (copy_in(center, in[0], CL_CW_BYTES, "center") || copy_in(minus1, in[1], CL_CW_BYTES, "-1") ||
      copy_in(plus1, in[2], CL_CW_BYTES, "+1") || copy_in(minus2, in[3], CL_CW_BYTES, "-2") ||
      copy_in(plus2, in[4], CL_CW_BYTES, "+2"))
    return;
  cl_soft_planes(in[0], in[1], in[2], in[3], in[4], out[0], out[1], out[2]);
  copy_out(h, out[0], CL_CW_BYTES, "h");
  copy_out(w1, out[1], CL_CW_BYTES, "w1");
  copy_out(w2, out[2], CL_CW_BYTES, "w2");
}

int cl_dpi_valley_level(const svOpenArrayHandle ones, int center, unsigned int sweep_step)
{
  uint32_t counts[CL_SWEEP_POSITIONS];
  if (copy_words_in(ones, counts, CL_SWEEP_POSITIONS, "ones counts"))
    return center;
  return cl_valley_level(counts, center, sweep_step, NULL, NULL, NULL);
}

unsigned int cl_dpi_ones_count(const svOpenArrayHandle raw)
{
  uint8_t in[CL_CW_BYTES];
  if (copy_in(raw, in, sizeof in, "raw"))
    return 0;
  return cl_ones_count(in);
}

/* members holds count codewords back to back */
void cl_dpi_xor_rebuild(const svOpenArrayHandle members, unsigned int count,
                        const svOpenArrayHandle target)
{
  const uint8_t *rows[CL_XOR_MEMBERS_MAX];
  uint8_t out[CL_CW_BYTES];
  if (count > CL_XOR_MEMBERS_MAX)
    return;
  uint8_t *all = (uint8_t *)malloc((size_t)CL_XOR_MEMBERS_MAX * CL_CW_BYTES);
  if (copy_in(members, all, (size_t)count * CL_CW_BYTES, "stripe members") == 0) {
    for (unsigned m = 0; m < count; m++)
      rows[m] = all + (size_t)m * CL_CW_BYTES;
    cl_xor_rebuild(rows, count, out);
    copy_out(target, out, sizeof out, "target");
  }
  free(all);
}

/* NAND model */

void *cl_dpi_nand_create(unsigned long long seed)
{
  return cl_nand_create(seed, NULL);
}

void cl_dpi_nand_free(void *nand)
{
  cl_nand_free((cl_nand_t *)nand);
}

double cl_dpi_nand_calibrate(void *nand, double target_ber, unsigned int page_type)
{
  cl_nand_params_t params = *cl_nand_get_params((cl_nand_t *)nand);
  double scale = cl_nand_calibrate(&params, target_ber, page_type);
  if (scale > 0)
    cl_nand_set_params((cl_nand_t *)nand, &params);
  return scale;
}

void cl_dpi_nand_set_condition(void *nand, double retention_mv, double disturb_mv,
                               double read_noise_mv)
{
  cl_nand_params_t params = *cl_nand_get_params((cl_nand_t *)nand);
  params.retention_mv = retention_mv;
  params.disturb_mv = disturb_mv;
  params.read_noise_mv = read_noise_mv;
  cl_nand_set_params((cl_nand_t *)nand, &params);
}

int cl_dpi_nand_set_stress(void *nand, unsigned int die, unsigned int block, unsigned int page,
                           double retention_mv, double disturb_mv)
{
  return cl_nand_set_stress((cl_nand_t *)nand, die, block, page, retention_mv, disturb_mv);
}

double cl_dpi_nand_raw_ber(void *nand, unsigned int page_type, const svOpenArrayHandle offsets)
{
  int8_t off[CL_LEVELS];
  if (copy_in(offsets, off, CL_LEVELS, "offsets"))
    return -1.0;
  return cl_nand_raw_ber(cl_nand_get_params((cl_nand_t *)nand), page_type, off);
}

int cl_dpi_nand_program(void *nand, unsigned int die, unsigned int block, unsigned int page,
                        const svOpenArrayHandle lower, const svOpenArrayHandle middle,
                        const svOpenArrayHandle upper)
{
  uint8_t *pages = (uint8_t *)malloc(3 * (size_t)CL_NAND_PAGE_BYTES);
  int status = -1;
  if (copy_in(lower, pages, CL_NAND_PAGE_BYTES, "lower page") == 0 &&
      copy_in(middle, pages + CL_NAND_PAGE_BYTES, CL_NAND_PAGE_BYTES, "middle page") == 0 &&
      copy_in(upper, pages + 2 * CL_NAND_PAGE_BYTES, CL_NAND_PAGE_BYTES, "upper page") == 0)
    status = cl_nand_program((cl_nand_t *)nand, die, block, page, pages, pages + CL_NAND_PAGE_BYTES,
                             pages + 2 * CL_NAND_PAGE_BYTES);
  free(pages);
  return status;
}

int cl_dpi_nand_program_codeword(void *nand, unsigned int die, unsigned int block,
                                 unsigned int page, unsigned int page_type, unsigned int codeword,
                                 const svOpenArrayHandle data)
{
  uint8_t in[CL_CW_BYTES];
  if (copy_in(data, in, sizeof in, "codeword"))
    return -1;
  return cl_nand_program_codeword((cl_nand_t *)nand, die, block, page, page_type, codeword, in);
}

int cl_dpi_nand_erase(void *nand, unsigned int die, unsigned int block, unsigned int page)
{
  return cl_nand_erase((cl_nand_t *)nand, die, block, page);
}

int cl_dpi_nand_sense(void *nand, unsigned int die, unsigned int block, unsigned int page,
                      unsigned int page_type, unsigned int codeword,
                      const svOpenArrayHandle offsets, const svOpenArrayHandle data)
{
  int8_t off[CL_LEVELS];
  uint8_t out[CL_CW_BYTES];
  if (copy_in(offsets, off, CL_LEVELS, "offsets"))
    return -1;
  int status = cl_nand_sense((cl_nand_t *)nand, die, block, page, page_type, codeword, off, out);
  if (status == 0)
    copy_out(data, out, sizeof out, "sense data");
  return status;
}

/* Ladder model. The configuration and fault arrays use the index layout
   of cl_model_dpi_pkg. The last run is kept so that its senses can be read. */

enum {
  CFG_ITER_LIMIT,
  CFG_RETRY_LIMIT,
  CFG_RETRY_LENGTH_LOWER,
  CFG_RETRY_LENGTH_MIDDLE,
  CFG_RETRY_LENGTH_UPPER,
  CFG_ERASED_THRESHOLD,
  CFG_SOFT_STEP,
  CFG_SWEEP_STEP,
  CFG_HISTORY_BUILT,
  CFG_XOR_BUILT,
  CFG_STEPS_BUILT,
  CFG_HISTORY_ENTRY,
  CFG_WORDS
};

enum {
  FAULT_HARD_LOAD,
  FAULT_RETRY_SENSE,
  FAULT_RETRY_STAGE,
  FAULT_RETRY_LOAD,
  FAULT_SWEEP,
  FAULT_VALLEY_SENSE,
  FAULT_VALLEY_STAGE,
  FAULT_VALLEY_LOAD,
  FAULT_SOFT2_SENSE,
  FAULT_SOFT3_SENSE,
  FAULT_SOFT2_STAGE,
  FAULT_SOFT3_STAGE,
  FAULT_LIST,
  FAULT_MEMBER_SENSE,
  FAULT_MEMBER_STAGE,
  FAULT_MEMBER_LOAD,
  FAULT_OUT_WRITE,
  FAULT_WORDS
};

enum { INFO_PAYLOAD_WRITTEN, INFO_HISTORY_WRITE, INFO_HISTORY_ENTRY, INFO_SENSES, INFO_DECODES,
       INFO_WORDS };

static cl_ladder_result_t last_run;

void cl_dpi_ladder_default_cfg(const svOpenArrayHandle cfg)
{
  cl_ladder_cfg_t c;
  uint32_t words[CFG_WORDS];
  cl_ladder_default_cfg(&c);
  words[CFG_ITER_LIMIT] = c.iter_limit;
  words[CFG_RETRY_LIMIT] = c.retry_limit;
  for (int t = 0; t < CL_PAGE_TYPES; t++)
    words[CFG_RETRY_LENGTH_LOWER + t] = c.retry_length[t];
  words[CFG_ERASED_THRESHOLD] = c.erased_threshold;
  words[CFG_SOFT_STEP] = c.soft_step;
  words[CFG_SWEEP_STEP] = c.sweep_step;
  words[CFG_HISTORY_BUILT] = (uint32_t)c.history_built;
  words[CFG_XOR_BUILT] = (uint32_t)c.xor_built;
  words[CFG_STEPS_BUILT] = c.steps_built;
  words[CFG_HISTORY_ENTRY] = c.history_entry;
  copy_words_out(cfg, words, CFG_WORDS, "ladder configuration");
}

static void unpack_cfg(const uint32_t c[CFG_WORDS], cl_ladder_cfg_t *cfg)
{
  cfg->iter_limit = c[CFG_ITER_LIMIT];
  cfg->retry_limit = c[CFG_RETRY_LIMIT];
  for (int t = 0; t < CL_PAGE_TYPES; t++)
    cfg->retry_length[t] = c[CFG_RETRY_LENGTH_LOWER + t];
  cfg->erased_threshold = c[CFG_ERASED_THRESHOLD];
  cfg->soft_step = c[CFG_SOFT_STEP];
  cfg->sweep_step = c[CFG_SWEEP_STEP];
  cfg->history_built = c[CFG_HISTORY_BUILT] != 0;
  cfg->xor_built = c[CFG_XOR_BUILT] != 0;
  cfg->steps_built = c[CFG_STEPS_BUILT];
  cfg->history_entry = c[CFG_HISTORY_ENTRY];
}

static void unpack_faults(const uint32_t f[FAULT_WORDS], cl_ladder_faults_t *faults)
{
  memset(faults, 0, sizeof *faults);
  faults->hard_load_error = f[FAULT_HARD_LOAD] != 0;
  faults->retry_sense_fail = f[FAULT_RETRY_SENSE];
  faults->retry_stage_error = f[FAULT_RETRY_STAGE];
  faults->retry_load_error = f[FAULT_RETRY_LOAD];
  faults->sweep_fail = f[FAULT_SWEEP];
  faults->valley_sense_fail = f[FAULT_VALLEY_SENSE] != 0;
  faults->valley_stage_error = f[FAULT_VALLEY_STAGE] != 0;
  faults->valley_load_error = f[FAULT_VALLEY_LOAD] != 0;
  faults->soft_sense_fail[0] = (uint8_t)f[FAULT_SOFT2_SENSE];
  faults->soft_sense_fail[1] = (uint8_t)f[FAULT_SOFT3_SENSE];
  faults->soft_stage_error[0] = (uint8_t)f[FAULT_SOFT2_STAGE];
  faults->soft_stage_error[1] = (uint8_t)f[FAULT_SOFT3_STAGE];
  faults->list_error = f[FAULT_LIST];
  faults->member_sense_fail = f[FAULT_MEMBER_SENSE];
  faults->member_stage_error = f[FAULT_MEMBER_STAGE];
  faults->member_load_error = f[FAULT_MEMBER_LOAD];
  faults->out_write_error = f[FAULT_OUT_WRITE] != 0;
}

static int cfg_in_range(const cl_ladder_cfg_t *cfg)
{
  if (cfg->iter_limit < 1 || cfg->iter_limit > CL_ITER_MAX || cfg->retry_limit < 1 ||
      cfg->retry_limit > CL_RETRY_LIMIT_MAX)
    return 0;
  for (int t = 0; t < CL_PAGE_TYPES; t++)
    if (cfg->retry_length[t] < 1 || cfg->retry_length[t] > CL_RETRY_ENTRIES)
      return 0;
  return 1;
}

static int ladder_run(const svOpenArrayHandle desc, const svOpenArrayHandle cfg_words,
                      const svOpenArrayHandle retry_table, const svOpenArrayHandle llr_table,
                      const svOpenArrayHandle hard_input, const svOpenArrayHandle member_words,
                      void *nand, const svOpenArrayHandle fault_words, uint8_t *input,
                      cl_ladder_cfg_t *cfg, uint32_t record[8])
{
  uint32_t words[8], c[CFG_WORDS], f[FAULT_WORDS];
  uint32_t list[2 * CL_XOR_MEMBERS_MAX];
  cl_page_addr_t members[CL_XOR_MEMBERS_MAX];
  cl_job_desc_t job;
  cl_ladder_faults_t faults;
  unsigned member_count = 0;

  if (copy_words_in(desc, words, 8, "descriptor") ||
      copy_words_in(cfg_words, c, CFG_WORDS, "ladder configuration") ||
      copy_words_in(fault_words, f, FAULT_WORDS, "faults") ||
      copy_in(retry_table, cfg->retry_table, sizeof cfg->retry_table, "retry table") ||
      copy_in(llr_table, cfg->llr_table, sizeof cfg->llr_table, "llr table") ||
      copy_in(hard_input, input, CL_CW_BYTES, "hard input"))
    return -1;

  cl_desc_unpack(words, &job);
  unpack_cfg(c, cfg);
  unpack_faults(f, &faults);
  if (!cfg_in_range(cfg)) {
    fprintf(stderr, "cl_model_dpi: ladder configuration out of range\n");
    return -1;
  }

  member_count = (unsigned)array_size(member_words) / 2;
  if (member_count > CL_XOR_MEMBERS_MAX)
    member_count = CL_XOR_MEMBERS_MAX;
  if (member_count && copy_words_in(member_words, list, 2 * member_count, "stripe list"))
    return -1;
  for (unsigned m = 0; m < member_count; m++)
    cl_stripe_record_unpack(&list[2 * m], &members[m]);
  if ((job.step_mask & CL_STEP_BIT(CL_STEP_XOR)) && member_count < job.stripe_members &&
      !faults.list_error && cfg->xor_built && (cfg->steps_built & CL_STEP_BIT(CL_STEP_XOR))) {
    fprintf(stderr, "cl_model_dpi: stripe list holds %u members, %u needed\n", member_count,
            job.stripe_members);
    return -1;
  }

  cl_ladder_run(&job, cfg, input, member_count ? members : NULL, cl_ladder_nand_sense, nand,
                &faults, &last_run);
  cl_cpl_pack(&last_run, job.tag, 0, record);
  return 0;
}

int cl_dpi_ladder_run(const svOpenArrayHandle desc, const svOpenArrayHandle cfg_words,
                      const svOpenArrayHandle retry_table, const svOpenArrayHandle llr_table,
                      const svOpenArrayHandle hard_input, const svOpenArrayHandle member_words,
                      void *nand, const svOpenArrayHandle fault_words,
                      const svOpenArrayHandle cpl, const svOpenArrayHandle payload,
                      const svOpenArrayHandle info)
{
  uint8_t *input = (uint8_t *)malloc(CL_CW_BYTES);
  cl_ladder_cfg_t *cfg = (cl_ladder_cfg_t *)malloc(sizeof *cfg);
  uint32_t record[8], out[INFO_WORDS];

  memset(&last_run, 0, sizeof last_run);
  int status = ladder_run(desc, cfg_words, retry_table, llr_table, hard_input, member_words, nand,
                          fault_words, input, cfg, record);
  if (status == 0) {
    out[INFO_PAYLOAD_WRITTEN] = (uint32_t)last_run.payload_written;
    out[INFO_HISTORY_WRITE] = (uint32_t)last_run.history_write;
    out[INFO_HISTORY_ENTRY] = last_run.history_entry;
    out[INFO_SENSES] = last_run.senses;
    out[INFO_DECODES] = last_run.decodes;
    copy_words_out(cpl, record, 8, "completion");
    copy_out(payload, last_run.payload, CL_PAYLOAD_BYTES, "payload");
    copy_words_out(info, out, INFO_WORDS, "ladder info");
  }
  free(input);
  free(cfg);
  return status;
}

/* Sense n of the last run: info holds role, die, block, page, page type,
   codeword and the success flag */
int cl_dpi_ladder_sense(unsigned int index, const svOpenArrayHandle info,
                        const svOpenArrayHandle offsets)
{
  if (index >= last_run.senses)
    return -1;
  const cl_ladder_sense_t *s = &last_run.sense[index];
  uint32_t words[7] = {s->role, s->addr.die, s->addr.block, s->addr.page, s->addr.page_type,
                       s->addr.codeword, (uint32_t)s->ok};
  copy_words_out(info, words, 7, "sense info");
  copy_out(offsets, s->offsets, CL_LEVELS, "offsets");
  return 0;
}

#ifdef __cplusplus
}
#endif
