/* Recovery ladder model: step decisions and completion fields of one job */
#include "cl_ladder.h"
#include "cl_nand.h"

#include <setjmp.h>
#include <stdlib.h>
#include <string.h>

/* Field masks of the descriptor words; every other bit is reserved */
static const uint32_t desc_used[8] = {
    0x003FFFFFu, 0x000003FFu, 0x0FFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0x0000001Fu, 0x00000000u,
};

void cl_desc_unpack(const uint32_t words[8], cl_job_desc_t *desc)
{
  memset(desc, 0, sizeof *desc);
  desc->tag = (uint16_t)(words[0] & 0xFFFFu);
  desc->step_mask = (uint8_t)((words[0] >> 16) & 0x3Fu);
  desc->die = (uint8_t)(words[1] & 0x3Fu);
  desc->page_type = (uint8_t)((words[1] >> 6) & 0x3u);
  desc->codeword = (uint8_t)((words[1] >> 8) & 0x3u);
  desc->block = (uint16_t)(words[2] & 0xFFFFu);
  desc->page = (uint16_t)((words[2] >> 16) & 0xFFFu);
  desc->hard_addr = words[3];
  desc->out_addr = words[4];
  desc->stripe_addr = words[5];
  desc->stripe_members = (uint8_t)(words[6] & 0x1Fu);
  for (int w = 0; w < 8; w++)
    desc->reserved[w] = words[w] & ~desc_used[w];
}

void cl_desc_pack(const cl_job_desc_t *desc, uint32_t words[8])
{
  words[0] = desc->tag | ((uint32_t)(desc->step_mask & 0x3Fu) << 16);
  words[1] = (desc->die & 0x3Fu) | ((uint32_t)(desc->page_type & 0x3u) << 6) |
             ((uint32_t)(desc->codeword & 0x3u) << 8);
  words[2] = desc->block | ((uint32_t)(desc->page & 0xFFFu) << 16);
  words[3] = desc->hard_addr;
  words[4] = desc->out_addr;
  words[5] = desc->stripe_addr;
  words[6] = desc->stripe_members & 0x1Fu;
  words[7] = 0;
  for (int w = 0; w < 8; w++)
    words[w] |= desc->reserved[w] & ~desc_used[w];
}

int cl_desc_bad(const cl_job_desc_t *desc, int xor_built)
{
  for (int w = 0; w < 8; w++)
    if (desc->reserved[w] & ~desc_used[w])
      return 1;
  if (desc->page_type == 3 || desc->step_mask == 0)
    return 1;
  if (desc->out_addr & 0x1Fu)
    return 1;
  if ((desc->step_mask & CL_STEP_BIT(CL_STEP_HARD)) && (desc->hard_addr & 0x1Fu))
    return 1;
  if (xor_built && (desc->step_mask & CL_STEP_BIT(CL_STEP_XOR)) &&
      ((desc->stripe_addr & 0x1Fu) || desc->stripe_members == 0))
    return 1;
  return 0;
}

void cl_stripe_record_unpack(const uint32_t words[2], cl_page_addr_t *addr)
{
  addr->die = words[0] & 0x3Fu;
  addr->page_type = (words[0] >> 6) & 0x3u;
  addr->codeword = (words[0] >> 8) & 0x3u;
  addr->block = words[1] & 0xFFFFu;
  addr->page = (words[1] >> 16) & 0xFFFu;
}

void cl_ladder_default_cfg(cl_ladder_cfg_t *cfg)
{
  memset(cfg, 0, sizeof *cfg);
  cfg->iter_limit = 20;
  cfg->retry_limit = 8;
  for (int t = 0; t < CL_PAGE_TYPES; t++)
    cfg->retry_length[t] = 1;
  cfg->erased_threshold = 256;
  cfg->soft_step = 4;
  cfg->sweep_step = 2;
  cfg->restart_limit = 2;
  cfg->history_built = 1;
  cfg->xor_built = 1;
  cfg->steps_built = CL_STEPS_RTL;
  for (int d = 0; d < CL_DIES; d++)
    for (int t = 0; t < CL_PAGE_TYPES; t++)
      memcpy(cfg->llr_table[d][t], cl_llr_default, sizeof cl_llr_default);
}

int cl_ladder_nand_sense(void *nand, const cl_page_addr_t *addr, unsigned role,
                         const int8_t offsets[CL_LEVELS], uint8_t *raw)
{
  (void)role;
  return cl_nand_sense((cl_nand_t *)nand, addr->die, addr->block, addr->page, addr->page_type,
                       addr->codeword, offsets, raw);
}

/* Job state */

typedef struct {
  const cl_job_desc_t *desc;
  const cl_ladder_cfg_t *cfg;
  const cl_ladder_faults_t *faults;
  cl_ladder_result_t *result;
  cl_sense_fn_t sense;
  void *sense_context;
  cl_page_addr_t addr;
  unsigned step;
  uint8_t keystream[CL_CW_BYTES];
  int hard_read_checked;
  /* Disparity of the hard read in the decoder, reported once it has a result */
  int disparity_pending;
  int32_t pending_disparity;
  unsigned reason;
  /* Senses issued so far and the index of the last one */
  unsigned sense_count;
  unsigned last_sense;
  /* Smallest |ones disparity| of the retry walk */
  int walk_seen;
  int32_t walk_disparity;
  int8_t walk_vector[CL_LEVELS];
  /* SOFT2 slot for SOFT3 */
  int soft_planes_valid;
  uint8_t planes[3][CL_CW_BYTES];
  int8_t soft_center[CL_LEVELS];
  /* Decodes issued, double-bit errors still to come, a step ended by MEMORY */
  unsigned decode_count;
  unsigned mem_left;
  int step_failed;
  /* Abort or watchdog expiry */
  jmp_buf stop;
  uint8_t decoded[CL_XOR_MEMBERS_MAX][CL_CW_BYTES];
} job_t;

enum { SENSE_OK, SENSE_FAILED, SENSE_STAGE_ERROR };
enum { LOAD_DECODE, LOAD_ERASED };

static const cl_ladder_faults_t no_faults = {0};

static unsigned saturate255(unsigned x)
{
  return x > 255 ? 255 : x;
}

static int32_t abs32(int32_t x)
{
  return x < 0 ? -x : x;
}

static int sense(job_t *job, const cl_page_addr_t *addr, unsigned role,
                 const int8_t offsets[CL_LEVELS], int inject_fail, int inject_stage,
                 uint8_t *raw)
{
  cl_ladder_result_t *res = job->result;
  cl_ladder_sense_t *entry = NULL;
  unsigned index = job->sense_count++;

  job->last_sense = index;
  if (index < 64) {
    inject_fail |= (int)((job->faults->sense_fail_seq >> index) & 1u);
    inject_stage |= (int)((job->faults->stage_error_seq >> index) & 1u);
  }
  if (res->senses < CL_LADDER_SENSES_MAX) {
    entry = &res->sense[res->senses++];
    entry->role = role;
    entry->addr = *addr;
    memcpy(entry->offsets, offsets, CL_LEVELS);
  }
  if (job->faults->abort_at == CL_ABORT_AT_SENSE && index == job->faults->abort_index) {
    if (entry)
      entry->ok = 0;
    longjmp(job->stop, 1);
  }

  int status = SENSE_OK;
  if (inject_fail || !job->sense || job->sense(job->sense_context, addr, role, offsets, raw) != 0)
    status = SENSE_FAILED;
  else if (inject_stage)
    status = SENSE_STAGE_ERROR;
  if (entry)
    entry->ok = status == SENSE_OK;
  return status;
}

static unsigned sense_reason(int status)
{
  return status == SENSE_FAILED ? CL_REASON_SENSE : CL_REASON_AXI;
}

/* Decode input read error on the staged copy of the last sense */
static int staged_load_error(const job_t *job)
{
  return job->last_sense < 64 && ((job->faults->load_error_seq >> job->last_sense) & 1u);
}

/* The zero count reaches the scheduler with the read's decode result or its
   erased finish, never with the load, so a job stopped in between keeps the
   disparity of the read before */
static void hold_disparity(job_t *job, int32_t disparity)
{
  job->pending_disparity = disparity;
  job->disparity_pending = 1;
}

static void report_disparity(job_t *job)
{
  if (job->disparity_pending)
    job->result->ones_disparity = job->pending_disparity;
  job->disparity_pending = 0;
}

/* Loader: disparity of every loaded hard read and the erased check on the
   first one */
static int load(job_t *job, const uint8_t *raw)
{
  unsigned zeros = cl_zero_count(raw);
  hold_disparity(job, (int32_t)CL_N - 2 * (int32_t)zeros);
  if (!job->hard_read_checked) {
    job->hard_read_checked = 1;
    if (zeros < job->cfg->erased_threshold)
      return LOAD_ERASED;
  }
  return LOAD_DECODE;
}

/* One double-bit error reaches the scheduler; returns 1 when it ends the step
   instead of restarting. Inside XOR the accumulator is the only copy, so
   the step fails at once. */
static int memory_event(job_t *job)
{
  cl_ladder_result_t *res = job->result;
  res->mem_uncorrected++;
  if (job->step == CL_STEP_XOR || res->restarts >= job->cfg->restart_limit) {
    job->reason = CL_REASON_MEMORY;
    job->step_failed = 1;
    return 1;
  }
  res->restarts++;
  return 0;
}

/* Engine decode and cl_post; the decoded codeword goes to hard */
static unsigned decode(job_t *job, const uint8_t *h, const uint8_t *w1, const uint8_t *w2,
                       unsigned mode, const uint8_t *keystream, const int8_t *table,
                       uint8_t *hard, cl_post_check_t *check)
{
  const cl_ladder_faults_t *faults = job->faults;
  cl_ladder_result_t *res = job->result;
  int8_t *llr = (int8_t *)malloc(CL_N);
  cl_dec_result_t dec;
  unsigned index = job->decode_count++;

  if (faults->abort_at == CL_ABORT_AT_DECODE && index == faults->abort_index) {
    free(llr);
    longjmp(job->stop, 1);
  }
  report_disparity(job);

  cl_llr_map(h, w1, w2, mode, table, keystream, llr);
  cl_decode(llr, job->cfg->iter_limit, hard, &dec);
  cl_post_check(hard, llr, check);
  free(llr);

  /* An engine cannot stop converged on a non-zero syndrome */
  if (dec.converged && !check->syndrome_zero)
    abort();

  /* Stopped attempts, each restarted from the same source */
  if (index == faults->mem_decode &&
      (faults->mem_kind == CL_MEM_FAULT_DECODE || faults->mem_kind == CL_MEM_FAULT_OUT)) {
    while (job->mem_left > 0) {
      unsigned started =
          faults->mem_kind == CL_MEM_FAULT_OUT ? dec.iterations : faults->mem_stop_iterations;
      job->mem_left--;
      res->decodes_stopped++;
      res->iterations_total = saturate255(res->iterations_total + started);
      /* A stopped attempt that ends the step is the last decode that ran */
      if (memory_event(job)) {
        res->iterations = started;
        return CL_POST_MEMORY;
      }
    }
  }

  res->decodes++;
  res->step_decodes[job->step]++;
  res->iterations = dec.iterations;
  res->iterations_total = saturate255(res->iterations_total + dec.iterations);
  res->corrected_bits = check->corrected;
  return cl_post_outcome(check);
}

/* Decode of a read of the job's codeword through cl_post's outcome */
static unsigned decode_job(job_t *job, const uint8_t *h, const uint8_t *w1, const uint8_t *w2,
                           unsigned mode, const int8_t offsets[CL_LEVELS], unsigned entry)
{
  cl_ladder_result_t *res = job->result;
  uint8_t hard[CL_CW_BYTES];
  cl_post_check_t check;
  const int8_t *table = job->cfg->llr_table[job->desc->die][job->desc->page_type][mode];

  unsigned outcome = decode(job, h, w1, w2, mode, job->keystream, table, hard, &check);
  memcpy(res->offsets, offsets, CL_LEVELS);
  res->retry_entry = entry;
  if (outcome == CL_POST_MEMORY)
    return outcome;
  if (outcome == CL_POST_DELIVERED) {
    memcpy(res->payload, hard, CL_PAYLOAD_BYTES);
    res->payload_written = 1;
  } else if (outcome == CL_POST_MISCORRECTION) {
    res->miscorrections = saturate255(res->miscorrections + 1);
    job->reason = CL_REASON_MISCORRECTION;
  } else {
    job->reason = CL_REASON_ITER_LIMIT;
  }
  return outcome;
}

static int finish_delivered(job_t *job, unsigned step)
{
  cl_ladder_result_t *res = job->result;
  res->last_step = step;
  if (job->faults->out_write_error) {
    res->status = CL_STATUS_DELIVERY_ERROR;
    res->reason = CL_REASON_AXI;
  } else {
    res->status = CL_STATUS_DELIVERED;
    res->reason = CL_REASON_NONE;
  }
  return 1;
}

static int finish_erased(job_t *job, unsigned step)
{
  report_disparity(job);
  job->result->status = CL_STATUS_ERASED;
  job->result->last_step = step;
  job->result->reason = CL_REASON_NONE;
  return 1;
}

/* Staged hard read of the job's codeword: load, erased check, decode.
   Returns 1 when the job has completed. */
static int hard_read(job_t *job, unsigned step, const uint8_t *raw, int load_error,
                     const int8_t offsets[CL_LEVELS], unsigned entry)
{
  if (load_error) {
    job->reason = CL_REASON_AXI;
    return 0;
  }
  if (load(job, raw) == LOAD_ERASED)
    return finish_erased(job, step);
  if (decode_job(job, raw, NULL, NULL, CL_MODE_HARD, offsets, entry) == CL_POST_DELIVERED)
    return finish_delivered(job, step);
  return 0;
}

/* Steps; each returns 1 when the job has completed */

static int step_hard(job_t *job, const uint8_t *hard_input)
{
  static const int8_t zero_offsets[CL_LEVELS] = {0};
  return hard_read(job, CL_STEP_HARD, hard_input, job->faults->hard_load_error, zero_offsets, 0);
}

static unsigned walk_start(const job_t *job)
{
  unsigned length = job->cfg->retry_length[job->desc->page_type];
  unsigned start = job->cfg->history_built ? job->cfg->history_entry : 0;
  return start >= length ? start % length : start;
}

static int step_retry(job_t *job)
{
  const cl_ladder_cfg_t *cfg = job->cfg;
  const cl_ladder_faults_t *faults = job->faults;
  cl_ladder_result_t *res = job->result;
  unsigned length = cfg->retry_length[job->desc->page_type];
  unsigned start = walk_start(job);
  uint8_t raw[CL_CW_BYTES];

  for (unsigned n = 0; n < cfg->retry_limit; n++) {
    unsigned entry = (start + n) % length;
    const int8_t *offsets = cfg->retry_table[job->desc->page_type][entry];
    uint32_t bit = 1u << n;

    res->retry_reads++;
    int status = sense(job, &job->addr, CL_ROLE_READ, offsets, faults->retry_sense_fail & bit,
                       faults->retry_stage_error & bit, raw);
    int load_error = (faults->retry_load_error & bit) || staged_load_error(job);
    if (status != SENSE_OK) {
      job->reason = sense_reason(status);
      return 0;
    }

    int32_t disparity = abs32(cl_ones_disparity(raw));
    if (!job->walk_seen || disparity < job->walk_disparity) {
      job->walk_seen = 1;
      job->walk_disparity = disparity;
      memcpy(job->walk_vector, offsets, CL_LEVELS);
    }

    if (hard_read(job, CL_STEP_RETRY, raw, load_error, offsets, entry)) {
      if (res->status == CL_STATUS_DELIVERED) {
        res->history_write = 1;
        res->history_entry = entry;
      }
      return 1;
    }
    if (load_error || job->step_failed)
      return 0;
  }
  return 0;
}

static void valley_center(job_t *job, int8_t center[CL_LEVELS])
{
  if (job->walk_seen)
    memcpy(center, job->walk_vector, CL_LEVELS);
  else
    memcpy(center, job->cfg->retry_table[job->desc->page_type][walk_start(job)], CL_LEVELS);
}

static int step_valley(job_t *job)
{
  const cl_ladder_faults_t *faults = job->faults;
  cl_ladder_result_t *res = job->result;
  unsigned levels[3];
  unsigned count = cl_page_levels(job->desc->page_type, levels);
  uint32_t ones[3][CL_SWEEP_POSITIONS];
  uint8_t raw[CL_CW_BYTES];
  int status = SENSE_OK;

  valley_center(job, res->valley_center);

  /* Sweep: every sense is issued, the first failure in role order decides */
  for (unsigned j = 0; j < count; j++) {
    for (unsigned k = 0; k < CL_SWEEP_POSITIONS; k++) {
      int8_t offsets[CL_LEVELS];
      unsigned position = CL_SWEEP_POSITIONS * j + k;
      cl_valley_sweep_offsets(res->valley_center, job->desc->page_type, j, k,
                              job->cfg->sweep_step, offsets);
      int one = sense(job, &job->addr, CL_ROLE_VALLEY_BASE + position, offsets,
                      (faults->sweep_fail >> position) & 1u,
                      (faults->sweep_stage_error >> position) & 1u, raw);
      if (one != SENSE_OK && status == SENSE_OK)
        status = one;
      ones[j][k] = cl_ones_count(raw);
    }
  }
  if (status != SENSE_OK) {
    job->reason = sense_reason(status);
    return 0;
  }

  cl_valley_search(res->valley_center, job->desc->page_type, job->cfg->sweep_step,
                   (const uint32_t(*)[CL_SWEEP_POSITIONS])ones, res->valley_best);
  res->valley_searched = 1;

  status = sense(job, &job->addr, CL_ROLE_READ, res->valley_best, faults->valley_sense_fail,
                 faults->valley_stage_error, raw);
  if (status != SENSE_OK) {
    job->reason = sense_reason(status);
    return 0;
  }
  return hard_read(job, CL_STEP_VALLEY, raw, faults->valley_load_error || staged_load_error(job),
                   res->valley_best, 0);
}

static int step_soft(job_t *job, unsigned step)
{
  static const int deltas[6] = {0, 0, -1, 1, -2, 2};
  const cl_ladder_faults_t *faults = job->faults;
  unsigned index = step == CL_STEP_SOFT2 ? 0 : 1;
  unsigned first_role = CL_ROLE_SOFT_CENTER;
  unsigned last_role = step == CL_STEP_SOFT2 ? CL_ROLE_SOFT_PLUS1 : CL_ROLE_SOFT_PLUS2;
  uint8_t reads[6][CL_CW_BYTES];
  int status = SENSE_OK;

  if (step == CL_STEP_SOFT3 && job->soft_planes_valid)
    first_role = CL_ROLE_SOFT_MINUS2;
  else if (step == CL_STEP_SOFT2 || !job->soft_planes_valid) {
    if (job->result->valley_searched)
      memcpy(job->soft_center, job->result->valley_best, CL_LEVELS);
    else
      valley_center(job, job->soft_center);
  }

senses:
  for (unsigned role = first_role; role <= last_role; role++) {
    int8_t offsets[CL_LEVELS];
    cl_offsets_shift(job->soft_center, job->desc->page_type,
                     deltas[role] * (int)job->cfg->soft_step, offsets);
    unsigned bit = 1u << (role - 1);
    int one = sense(job, &job->addr, role, offsets, faults->soft_sense_fail[index] & bit,
                    faults->soft_stage_error[index] & bit, reads[role]);
    if (one != SENSE_OK && status == SENSE_OK)
      status = one;
  }
  if (status != SENSE_OK) {
    job->soft_planes_valid = 0;
    job->reason = sense_reason(status);
    return 0;
  }

  if (first_role == CL_ROLE_SOFT_CENTER) {
    memcpy(job->planes[0], reads[CL_ROLE_SOFT_CENTER], CL_CW_BYTES);
    for (unsigned i = 0; i < CL_CW_BYTES; i++)
      job->planes[1][i] = reads[CL_ROLE_SOFT_MINUS1][i] ^ reads[CL_ROLE_SOFT_PLUS1][i];
  }
  if (step == CL_STEP_SOFT3)
    for (unsigned i = 0; i < CL_CW_BYTES; i++)
      job->planes[2][i] = reads[CL_ROLE_SOFT_MINUS2][i] ^ reads[CL_ROLE_SOFT_PLUS2][i];
  job->soft_planes_valid = 1;

  /* A double-bit error in the slot is found when it is loaded: the slot is
     released and the step's full set of senses goes into a fresh one */
  if (faults->mem_kind == CL_MEM_FAULT_SOFT && job->mem_left > 0 &&
      job->decode_count == faults->mem_decode) {
    job->mem_left--;
    job->soft_planes_valid = 0;
    if (memory_event(job))
      return 0;
    first_role = CL_ROLE_SOFT_CENTER;
    status = SENSE_OK;
    goto senses;
  }

  unsigned mode = step == CL_STEP_SOFT2 ? CL_MODE_SOFT2 : CL_MODE_SOFT3;
  if (decode_job(job, job->planes[0], job->planes[1], job->planes[2], mode, job->soft_center,
                 0) == CL_POST_DELIVERED)
    return finish_delivered(job, step);
  return 0;
}

static int faults_xor_memory(const job_t *job)
{
  return job->faults->mem_kind == CL_MEM_FAULT_XOR && job->mem_left > 0;
}

/* Member reads of the stripe, decoded and descrambled into decoded[];
   returns 0 when a member fails the step.

   A list read error is given as list_error = 1 + the member whose record the
   failed beat carried. The block may take the error before it senses any of
   the members listed ahead of that record, or after it has sensed, decoded
   and accumulated all of them. We run those members as usual, so the senses
   and decodes of the result are the most the block may issue, and any prefix
   of them is allowed. The reason is that of the first member failure among
   them, which the block gives only when that failure reaches it before the
   list error, and STRIPE otherwise. */
static int read_members(job_t *job, const cl_page_addr_t *members, uint8_t (*decoded)[CL_CW_BYTES])
{
  static const int8_t zero_offsets[CL_LEVELS] = {0};
  const cl_ladder_faults_t *faults = job->faults;
  cl_ladder_result_t *res = job->result;
  uint8_t raw[CL_CW_BYTES], keystream[CL_CW_BYTES];
  unsigned listed = job->desc->stripe_members;

  if (!members) {
    job->reason = CL_REASON_STRIPE;
    return 0;
  }
  if (faults->list_error && (unsigned)(faults->list_error - 1) < listed)
    listed = (unsigned)(faults->list_error - 1);
  for (unsigned m = 0; m < listed; m++) {
    const cl_page_addr_t *addr = &members[m];
    uint32_t bit = 1u << m;
    cl_post_check_t check;

    int status = sense(job, addr, CL_ROLE_XOR_BASE + m, zero_offsets,
                       faults->member_sense_fail & bit, faults->member_stage_error & bit, raw);
    if (status != SENSE_OK) {
      job->reason = sense_reason(status);
      return 0;
    }
    if ((faults->member_load_error & bit) || staged_load_error(job)) {
      job->reason = CL_REASON_AXI;
      return 0;
    }
    cl_keystream(cl_page_seed(addr->die, addr->block, addr->page, addr->page_type),
                 addr->codeword, keystream);
    hold_disparity(job, cl_ones_disparity(raw));
    unsigned outcome =
        decode(job, raw, NULL, NULL, CL_MODE_HARD, keystream,
               job->cfg->llr_table[addr->die % CL_DIES][addr->page_type % CL_PAGE_TYPES]
                                  [CL_MODE_HARD],
               decoded[m], &check);
    memset(res->offsets, 0, CL_LEVELS);
    res->retry_entry = 0;
    if (outcome == CL_POST_MEMORY)
      return 0;
    if (!check.syndrome_zero) {
      job->reason = CL_REASON_STRIPE;
      return 0;
    }
    /* An accumulator word flipped by an earlier member is found when this
       member is accumulated into it */
    if (faults->mem_kind == CL_MEM_FAULT_XOR && job->mem_left > 0 && m == faults->mem_decode) {
      job->mem_left--;
      memory_event(job);
      return 0;
    }
  }
  if (faults->list_error) {
    job->reason = CL_REASON_STRIPE;
    return 0;
  }
  return 1;
}

static int step_xor(job_t *job, const cl_page_addr_t *members)
{
  cl_ladder_result_t *res = job->result;
  unsigned count = job->desc->stripe_members;
  uint8_t(*decoded)[CL_CW_BYTES] = job->decoded;
  const uint8_t *member_ptr[CL_XOR_MEMBERS_MAX];
  uint8_t target[CL_CW_BYTES];
  int done = 0;

  if (!read_members(job, members, decoded))
    return 0;

  /* Accumulator error found in the rebuild readout */
  if (faults_xor_memory(job)) {
    memory_event(job);
    return 0;
  }

  {
    cl_post_check_t check;
    for (unsigned m = 0; m < count; m++)
      member_ptr[m] = decoded[m];

    /* The rebuilt target goes through cl_post without a decode of its own */
    cl_xor_rebuild(member_ptr, count, target);
    cl_post_check(target, NULL, &check);
    unsigned outcome = cl_post_outcome(&check);
    if (outcome == CL_POST_DELIVERED) {
      memcpy(res->payload, target, CL_PAYLOAD_BYTES);
      res->payload_written = 1;
      done = finish_delivered(job, CL_STEP_XOR);
    } else if (outcome == CL_POST_MISCORRECTION) {
      res->miscorrections = saturate255(res->miscorrections + 1);
      job->reason = CL_REASON_MISCORRECTION;
    } else {
      job->reason = CL_REASON_ITER_LIMIT;
    }
  }
  return done;
}

void cl_ladder_run(const cl_job_desc_t *desc, const cl_ladder_cfg_t *cfg,
                   const uint8_t *hard_input, const cl_page_addr_t *members,
                   cl_sense_fn_t sense_fn, void *sense_context, const cl_ladder_faults_t *faults,
                   cl_ladder_result_t *result)
{
  job_t *job = (job_t *)calloc(1, sizeof *job);

  memset(result, 0, sizeof *result);
  result->status = CL_STATUS_UNCORRECTABLE;
  result->last_step = CL_STEP_NONE;
  result->reason = CL_REASON_NONE;

  if (cl_desc_bad(desc, cfg->xor_built)) {
    result->status = CL_STATUS_BAD_DESCRIPTOR;
    free(job);
    return;
  }
  if (cfg->iter_limit < 1 || cfg->iter_limit > CL_ITER_MAX || cfg->retry_limit < 1 ||
      cfg->retry_limit > CL_RETRY_LIMIT_MAX || cfg->retry_length[desc->page_type] < 1 ||
      cfg->retry_length[desc->page_type] > CL_RETRY_ENTRIES)
    abort();

  job->desc = desc;
  job->cfg = cfg;
  job->faults = faults ? faults : &no_faults;
  job->result = result;
  job->sense = sense_fn;
  job->sense_context = sense_context;
  job->reason = CL_REASON_NONE;
  job->mem_left = job->faults->mem_events;
  job->addr.die = desc->die;
  job->addr.block = desc->block;
  job->addr.page = desc->page;
  job->addr.page_type = desc->page_type;
  job->addr.codeword = desc->codeword;
  cl_keystream(cl_page_seed(desc->die, desc->block, desc->page, desc->page_type),
               desc->codeword, job->keystream);

  unsigned runnable = desc->step_mask & cfg->steps_built;
  if (!cfg->xor_built)
    runnable &= ~CL_STEP_BIT(CL_STEP_XOR);

  /* An abort or expiry ends the job where it is, with the fields as they stand */
  if (setjmp(job->stop)) {
    result->status = job->faults->abort_status;
    result->reason = job->reason;
    result->payload_written = 0;
    result->history_write = 0;
    free(job);
    return;
  }

  for (unsigned step = CL_STEP_HARD; step <= CL_STEP_XOR; step++) {
    if (!(runnable & CL_STEP_BIT(step)))
      continue;
    result->last_step = step;
    job->step = step;
    job->step_failed = 0;
    int done = 0;
    switch (step) {
    case CL_STEP_HARD:
      done = step_hard(job, hard_input);
      break;
    case CL_STEP_RETRY:
      done = step_retry(job);
      break;
    case CL_STEP_VALLEY:
      done = step_valley(job);
      break;
    case CL_STEP_SOFT2:
    case CL_STEP_SOFT3:
      done = step_soft(job, step);
      break;
    default:
      done = step_xor(job, members);
      break;
    }
    if (done) {
      free(job);
      return;
    }
  }

  result->status = CL_STATUS_UNCORRECTABLE;
  result->reason = runnable ? job->reason : CL_REASON_NO_STEP;
  free(job);
}

void cl_cpl_pack(const cl_ladder_result_t *result, unsigned tag, unsigned job, uint32_t words[8])
{
  words[0] = (tag & 0xFFFFu) | ((job & 0x3Fu) << 16) | ((result->status & 7u) << 24) |
             ((result->last_step & 7u) << 28);
  words[1] = (result->reason & 0xFu) | ((result->iterations & 0x1Fu) << 8) |
             ((result->iterations_total & 0xFFu) << 16) |
             ((result->miscorrections & 0xFFu) << 24);
  words[2] = (result->corrected_bits & 0xFFFFu) | ((result->retry_reads & 0xFFFFu) << 16);
  words[3] = (uint32_t)result->ones_disparity;
  words[4] = 0;
  words[5] = 0;
  for (int l = 0; l < CL_LEVELS; l++)
    words[4 + l / 4] |= (uint32_t)(uint8_t)result->offsets[l] << (8 * (l % 4));
  words[6] = (result->retry_entry & 0xFFu) | ((result->restarts & 0xFFu) << 8);
  words[7] = 0;
}
