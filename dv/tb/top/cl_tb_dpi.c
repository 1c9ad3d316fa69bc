/* DPI functions of the top-level testbench: NAND contents, sense data, ladder expectations */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "svdpi.h"

#include "cl_ladder.h"
#include "cl_model.h"
#include "cl_nand.h"

/* Verilator compiles this file as C++; the DPI functions keep C linkage */
#ifdef __cplusplus
extern "C" {
#endif

enum { CW_NORMAL = 0, CW_BAD_CRC = 1, CW_ERASED = 2 };

/* Result vector layout shared with cl_tb_top */
enum {
  RES_STATUS,
  RES_LAST_STEP,
  RES_REASON,
  RES_ITERATIONS,
  RES_ITERATIONS_TOTAL,
  RES_MISCORRECTIONS,
  RES_CORRECTED,
  RES_RETRY_READS,
  RES_DISPARITY,
  RES_OFFSET0,
  RES_RETRY_ENTRY = RES_OFFSET0 + CL_LEVELS,
  RES_RESTARTS,
  RES_HISTORY_WRITE,
  RES_HISTORY_ENTRY,
  RES_PAYLOAD_WRITTEN,
  RES_DECODES,
  RES_SENSES,
  RES_VALLEY_SEARCHED,
  RES_VALLEY_CENTER0,
  RES_VALLEY_BEST0 = RES_VALLEY_CENTER0 + CL_LEVELS,
  RES_STEP_DECODES0 = RES_VALLEY_BEST0 + CL_LEVELS,
  RES_MEM_UNCORRECTED = RES_STEP_DECODES0 + CL_STEP_XOR + 1,
  RES_DECODES_STOPPED,
  RES_FIELDS
};

/* Further inputs of cl_tb_ladder: stripe faults, memory errors, abort, the stripe list */
enum {
  X_RESTART_LIMIT,
  X_LIST_ERROR,
  X_MEMBER_SENSE_FAIL,
  X_MEMBER_STAGE_ERROR,
  X_MEMBER_LOAD_ERROR,
  X_MEM_EVENTS,
  X_MEM_DECODE,
  X_MEM_KIND,
  X_MEM_STOP_ITERATIONS,
  X_ABORT_AT,
  X_ABORT_INDEX,
  X_ABORT_STATUS,
  X_MEMBERS,
  X_MEMBER0,
  X_WORDS = X_MEMBER0 + 5 * CL_XOR_MEMBERS_MAX
};

static cl_nand_t *nand;
static uint64_t payload_seed;

static uint64_t mix64(uint64_t x)
{
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static int open_size(const svOpenArrayHandle handle)
{
  return svSize(handle, 1);
}

static void *open_ptr(const svOpenArrayHandle handle, int need, const char *what)
{
  if (open_size(handle) < need) {
    fprintf(stderr, "cl_tb_dpi: %s holds %d elements, %d needed\n", what, open_size(handle), need);
    return NULL;
  }
  return svGetArrayPtr(handle);
}

int cl_tb_model_z(void)
{
  return CL_Z;
}

unsigned cl_tb_crc32(const svOpenArrayHandle data, int length)
{
  const uint8_t *bytes = (const uint8_t *)open_ptr(data, length, "crc data");
  if (!bytes)
    return 0;
  return (unsigned)crc32(crc32(0L, Z_NULL, 0), bytes, (uInt)length);
}

/* NAND with default cells, sigmas scaled for a raw BER target at zero offsets */
int cl_tb_nand_setup(long long seed, double raw_ber)
{
  cl_nand_params_t params;
  cl_nand_default_params(&params);
  if (raw_ber > 0.0 && cl_nand_calibrate(&params, raw_ber, 3) < 0.0)
    return -1;
  if (nand)
    cl_nand_free(nand);
  nand = cl_nand_create((uint64_t)seed, &params);
  payload_seed = mix64((uint64_t)seed ^ 0x7061796C6F6164ull);
  return nand ? 0 : -1;
}

void cl_tb_payload_bytes(int die, int block, int page, int page_type, int codeword,
                         uint8_t *payload)
{
  uint64_t state = payload_seed ^ mix64(((uint64_t)die << 40) ^ ((uint64_t)block << 24) ^
                                        ((uint64_t)page << 4) ^ ((uint64_t)page_type << 2) ^
                                        (uint64_t)codeword);
  for (int i = 0; i < CL_PAYLOAD_BYTES; i += 8) {
    uint64_t word;
    state = mix64(state);
    word = state;
    for (int b = 0; b < 8 && i + b < CL_PAYLOAD_BYTES; b++)
      payload[i + b] = (uint8_t)(word >> (8 * b));
  }
}

int cl_tb_payload(int die, int block, int page, int page_type, int codeword,
                  const svOpenArrayHandle payload)
{
  uint8_t *out = (uint8_t *)open_ptr(payload, CL_PAYLOAD_BYTES, "payload");
  if (!out)
    return -1;
  cl_tb_payload_bytes(die, block, page, page_type, codeword, out);
  return 0;
}

static void encode_codeword(int die, int block, int page, int page_type, int codeword, int kind,
                            uint8_t *scrambled)
{
  uint8_t payload[CL_PAYLOAD_BYTES];
  uint8_t plain[CL_CW_BYTES];
  uint8_t keystream[CL_CW_BYTES];

  cl_tb_payload_bytes(die, block, page, page_type, codeword, payload);
  if (kind == CW_BAD_CRC) {
    uint8_t info[CL_INFO_BYTES];
    uint32_t crc = cl_crc32(payload, CL_PAYLOAD_BYTES) ^ 0x00010000u;
    memset(info, 0, sizeof info);
    memcpy(info, payload, CL_PAYLOAD_BYTES);
    for (int b = 0; b < 4; b++)
      info[CL_CRC_OFFSET + b] = (uint8_t)(crc >> (8 * b));
    cl_encode_info(info, plain);
  } else {
    cl_encode(payload, plain);
  }
  cl_keystream(cl_page_seed((unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type),
               (unsigned)codeword, keystream);
  cl_scramble(plain, keystream, scrambled);
}

/* Stripe parity: the XOR of the encoded data codewords, with the codeword of an
   all-zero payload added for an even count, so that it is itself a codeword with
   its CRC. Its wordline must be programmed already; only its own slot changes. */
int cl_tb_program_parity(int die, int block, int page, int page_type, int codeword,
                         const svOpenArrayHandle data_addrs, int count)
{
  const int *addr = (const int *)open_ptr(data_addrs, 5 * count, "data addresses");
  uint8_t payload[CL_PAYLOAD_BYTES];
  uint8_t plain[CL_CW_BYTES], parity[CL_CW_BYTES], keystream[CL_CW_BYTES];
  cl_post_check_t check;

  if (!nand || !addr || count < 1)
    return -1;
  memset(parity, 0, sizeof parity);
  for (int d = 0; d < count; d++) {
    const int *a = addr + 5 * d;
    cl_tb_payload_bytes(a[0], a[1], a[2], a[3], a[4], payload);
    cl_encode(payload, plain);
    for (int i = 0; i < CL_CW_BYTES; i++)
      parity[i] ^= plain[i];
  }
  if (count % 2 == 0) {
    memset(payload, 0, sizeof payload);
    cl_encode(payload, plain);
    for (int i = 0; i < CL_CW_BYTES; i++)
      parity[i] ^= plain[i];
  }
  cl_post_check(parity, NULL, &check);
  if (!check.syndrome_zero || !check.crc_ok || !check.shortened_ok)
    return -1;
  cl_keystream(cl_page_seed((unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type),
               (unsigned)codeword, keystream);
  cl_scramble(parity, keystream, plain);
  return cl_nand_program_codeword(nand, (unsigned)die, (unsigned)block, (unsigned)page,
                                  (unsigned)page_type, (unsigned)codeword, plain);
}

/* Program a wordline; kinds holds the twelve codeword kinds, page type major. A wordline
   whose codewords are all erased is left unprogrammed, which reads as state E. */
int cl_tb_program(int die, int block, int page, const svOpenArrayHandle kinds, double retention_mv,
                  double disturb_mv)
{
  const int *kind = (const int *)open_ptr(kinds, 3 * CL_NAND_CODEWORDS, "kinds");
  static uint8_t pages[3][CL_NAND_PAGE_BYTES];
  int erased = 0;

  if (!nand || !kind)
    return -1;
  for (int i = 0; i < 3 * CL_NAND_CODEWORDS; i++)
    erased += kind[i] == CW_ERASED;
  if (erased == 3 * CL_NAND_CODEWORDS)
    return cl_nand_erase(nand, (unsigned)die, (unsigned)block, (unsigned)page);
  if (erased != 0)
    return -1;
  for (int t = 0; t < 3; t++)
    for (int c = 0; c < CL_NAND_CODEWORDS; c++)
      encode_codeword(die, block, page, t, c, kind[t * CL_NAND_CODEWORDS + c],
                      pages[t] + (size_t)c * CL_CW_BYTES);
  if (cl_nand_program(nand, (unsigned)die, (unsigned)block, (unsigned)page, pages[0], pages[1],
                      pages[2]) != 0)
    return -1;
  return cl_nand_set_stress(nand, (unsigned)die, (unsigned)block, (unsigned)page, retention_mv,
                            disturb_mv);
}

int cl_tb_sense_read(int die, int block, int page, int page_type, int codeword,
                     const svOpenArrayHandle offsets, const svOpenArrayHandle data)
{
  const int8_t *offset = (const int8_t *)open_ptr(offsets, CL_LEVELS, "offsets");
  uint8_t *out = (uint8_t *)open_ptr(data, CL_CW_BYTES, "sense data");
  if (!nand || !offset || !out)
    return -1;
  return cl_nand_sense(nand, (unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type,
                       (unsigned)codeword, offset, out);
}

/* Raw bit errors of a sense against the stored bits */
int cl_tb_read_errors(int die, int block, int page, int page_type, int codeword,
                      const svOpenArrayHandle offsets)
{
  const int8_t *offset = (const int8_t *)open_ptr(offsets, CL_LEVELS, "offsets");
  uint8_t raw[CL_CW_BYTES];
  uint8_t stored[CL_CW_BYTES];
  int errors = 0;

  if (!nand || !offset)
    return -1;
  if (cl_nand_sense(nand, (unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type,
                    (unsigned)codeword, offset, raw) != 0 ||
      cl_nand_stored(nand, (unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type,
                     (unsigned)codeword, stored) != 0)
    return -1;
  for (int i = 0; i < CL_CW_BYTES; i++)
    errors += __builtin_popcount((unsigned)(raw[i] ^ stored[i]));
  return errors;
}

/* Offsets of the page's levels that minimize raw errors, one level at a time over
   -range..range in steps of step */
int cl_tb_best_offsets(int die, int block, int page, int page_type, int codeword, int range,
                       int step, const svOpenArrayHandle best)
{
  int8_t *out = (int8_t *)open_ptr(best, CL_LEVELS, "best offsets");
  uint8_t raw[CL_CW_BYTES];
  uint8_t stored[CL_CW_BYTES];
  unsigned levels[3];
  unsigned count = cl_page_levels((unsigned)page_type, levels);
  int best_errors = -1;

  if (!nand || !out || step <= 0)
    return -1;
  memset(out, 0, CL_LEVELS);
  if (cl_nand_stored(nand, (unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type,
                     (unsigned)codeword, stored) != 0)
    return -1;
  for (int pass = 0; pass < 2; pass++) {
    for (unsigned j = 0; j < count; j++) {
      int8_t trial[CL_LEVELS];
      int keep = out[levels[j]];
      memcpy(trial, out, CL_LEVELS);
      for (int value = -range; value <= range; value += step) {
        int errors = 0;
        trial[levels[j]] = (int8_t)value;
        cl_nand_sense(nand, (unsigned)die, (unsigned)block, (unsigned)page, (unsigned)page_type,
                      (unsigned)codeword, trial, raw);
        for (int i = 0; i < CL_CW_BYTES; i++)
          errors += __builtin_popcount((unsigned)(raw[i] ^ stored[i]));
        if (best_errors < 0 || errors < best_errors) {
          best_errors = errors;
          keep = value;
        }
      }
      out[levels[j]] = (int8_t)keep;
    }
  }
  return best_errors;
}

/* Expected outcome of one job from the ladder model. The fault masks have bit n for the
   job's n-th sense, which is the index the channel model counts per NAND address. */
int cl_tb_ladder(const svOpenArrayHandle desc_words, int iter_limit, int retry_limit,
                 const svOpenArrayHandle retry_lengths, int erased_threshold, int soft_step,
                 int sweep_step, int history_entry, int history_built, int xor_built,
                 const svOpenArrayHandle retry_table, const svOpenArrayHandle llr_table,
                 const svOpenArrayHandle hard_input, int hard_load_error, long long sense_fail,
                 long long stage_error, long long load_error, int out_write_error,
                 const svOpenArrayHandle extra_words, const svOpenArrayHandle result_fields,
                 const svOpenArrayHandle payload, const svOpenArrayHandle sense_offsets,
                 const svOpenArrayHandle sense_roles)
{
  static cl_ladder_cfg_t cfg;
  static cl_ladder_result_t result;
  const uint32_t *words = (const uint32_t *)open_ptr(desc_words, 8, "descriptor");
  const int *lengths = (const int *)open_ptr(retry_lengths, CL_PAGE_TYPES, "retry lengths");
  const int8_t *retry = (const int8_t *)open_ptr(retry_table, (int)sizeof cfg.retry_table, "retry table");
  const int8_t *llr = (const int8_t *)open_ptr(llr_table, (int)sizeof cfg.llr_table, "llr table");
  const uint8_t *hard = (const uint8_t *)open_ptr(hard_input, CL_CW_BYTES, "hard input");
  const int *extra = (const int *)open_ptr(extra_words, X_WORDS, "extra inputs");
  int *fields = (int *)open_ptr(result_fields, RES_FIELDS, "result");
  uint8_t *out_payload = (uint8_t *)open_ptr(payload, CL_PAYLOAD_BYTES, "payload");
  int8_t *out_offsets = (int8_t *)open_ptr(sense_offsets, CL_LADDER_SENSES_MAX * CL_LEVELS, "sense offsets");
  uint8_t *out_roles = (uint8_t *)open_ptr(sense_roles, CL_LADDER_SENSES_MAX, "sense roles");
  cl_job_desc_t desc;
  cl_ladder_faults_t faults;
  cl_page_addr_t members[CL_XOR_MEMBERS_MAX];
  int member_count;

  if (!nand || !words || !lengths || !retry || !llr || !hard || !extra || !fields ||
      !out_payload || !out_offsets || !out_roles)
    return -1;

  cl_desc_unpack(words, &desc);
  cl_ladder_default_cfg(&cfg);
  cfg.iter_limit = (unsigned)iter_limit;
  cfg.retry_limit = (unsigned)retry_limit;
  for (int t = 0; t < CL_PAGE_TYPES; t++)
    cfg.retry_length[t] = (unsigned)lengths[t];
  cfg.erased_threshold = (unsigned)erased_threshold;
  cfg.soft_step = (unsigned)soft_step;
  cfg.sweep_step = (unsigned)sweep_step;
  cfg.history_entry = (unsigned)history_entry;
  cfg.history_built = history_built;
  cfg.xor_built = xor_built;
  cfg.restart_limit = (unsigned)extra[X_RESTART_LIMIT];
  memcpy(cfg.retry_table, retry, sizeof cfg.retry_table);
  memcpy(cfg.llr_table, llr, sizeof cfg.llr_table);

  memset(&faults, 0, sizeof faults);
  faults.hard_load_error = hard_load_error;
  faults.sense_fail_seq = (uint64_t)sense_fail;
  faults.stage_error_seq = (uint64_t)stage_error;
  faults.load_error_seq = (uint64_t)load_error;
  faults.out_write_error = out_write_error;
  faults.list_error = extra[X_LIST_ERROR];
  faults.member_sense_fail = (uint32_t)extra[X_MEMBER_SENSE_FAIL];
  faults.member_stage_error = (uint32_t)extra[X_MEMBER_STAGE_ERROR];
  faults.member_load_error = (uint32_t)extra[X_MEMBER_LOAD_ERROR];
  faults.mem_events = (unsigned)extra[X_MEM_EVENTS];
  faults.mem_decode = (unsigned)extra[X_MEM_DECODE];
  faults.mem_kind = (unsigned)extra[X_MEM_KIND];
  faults.mem_stop_iterations = (unsigned)extra[X_MEM_STOP_ITERATIONS];
  faults.abort_at = (unsigned)extra[X_ABORT_AT];
  faults.abort_index = (unsigned)extra[X_ABORT_INDEX];
  faults.abort_status = (unsigned)extra[X_ABORT_STATUS];

  member_count = extra[X_MEMBERS];
  if (member_count < 0 || member_count > CL_XOR_MEMBERS_MAX)
    return -1;
  for (int m = 0; m < member_count; m++) {
    const int *a = extra + X_MEMBER0 + 5 * m;
    members[m].die = (unsigned)a[0];
    members[m].block = (unsigned)a[1];
    members[m].page = (unsigned)a[2];
    members[m].page_type = (unsigned)a[3];
    members[m].codeword = (unsigned)a[4];
  }

  memset(&result, 0, sizeof result);
  cl_ladder_run(&desc, &cfg, hard, member_count ? members : NULL, cl_ladder_nand_sense, nand,
                &faults, &result);

  fields[RES_STATUS] = (int)result.status;
  fields[RES_LAST_STEP] = (int)result.last_step;
  fields[RES_REASON] = (int)result.reason;
  fields[RES_ITERATIONS] = (int)result.iterations;
  fields[RES_ITERATIONS_TOTAL] = (int)result.iterations_total;
  fields[RES_MISCORRECTIONS] = (int)result.miscorrections;
  fields[RES_CORRECTED] = (int)result.corrected_bits;
  fields[RES_RETRY_READS] = (int)result.retry_reads;
  fields[RES_DISPARITY] = (int)result.ones_disparity;
  for (int l = 0; l < CL_LEVELS; l++)
    fields[RES_OFFSET0 + l] = result.offsets[l];
  fields[RES_RETRY_ENTRY] = (int)result.retry_entry;
  fields[RES_RESTARTS] = (int)result.restarts;
  fields[RES_HISTORY_WRITE] = result.history_write;
  fields[RES_HISTORY_ENTRY] = (int)result.history_entry;
  fields[RES_PAYLOAD_WRITTEN] = result.payload_written;
  fields[RES_DECODES] = (int)result.decodes;
  fields[RES_SENSES] = (int)(result.senses < CL_LADDER_SENSES_MAX ? result.senses : CL_LADDER_SENSES_MAX);
  fields[RES_VALLEY_SEARCHED] = result.valley_searched;
  for (int l = 0; l < CL_LEVELS; l++) {
    fields[RES_VALLEY_CENTER0 + l] = result.valley_center[l];
    fields[RES_VALLEY_BEST0 + l] = result.valley_best[l];
  }
  for (int t = 0; t <= CL_STEP_XOR; t++)
    fields[RES_STEP_DECODES0 + t] = (int)result.step_decodes[t];
  fields[RES_MEM_UNCORRECTED] = (int)result.mem_uncorrected;
  fields[RES_DECODES_STOPPED] = (int)result.decodes_stopped;
  memcpy(out_payload, result.payload, CL_PAYLOAD_BYTES);
  memset(out_offsets, 0, CL_LADDER_SENSES_MAX * CL_LEVELS);
  memset(out_roles, 0, CL_LADDER_SENSES_MAX);
  for (int n = 0; n < fields[RES_SENSES]; n++) {
    memcpy(out_offsets + n * CL_LEVELS, result.sense[n].offsets, CL_LEVELS);
    out_roles[n] = (uint8_t)result.sense[n].role;
  }
  return 0;
}

int cl_tb_result_fields(void)
{
  return RES_FIELDS;
}

#ifdef __cplusplus
}
#endif
