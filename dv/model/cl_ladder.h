/* Job-level model of the recovery ladder */
#ifndef CL_LADDER_H
#define CL_LADDER_H

#include "cl_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CL_DIES 64
#define CL_PAGE_TYPES 3
#define CL_RETRY_ENTRIES 32
#define CL_RETRY_LIMIT_MAX 32
#define CL_XOR_MEMBERS_MAX 31
#define CL_LADDER_SENSES_MAX 128

enum {
  CL_STEP_HARD = 0,
  CL_STEP_RETRY = 1,
  CL_STEP_VALLEY = 2,
  CL_STEP_SOFT2 = 3,
  CL_STEP_SOFT3 = 4,
  CL_STEP_XOR = 5,
  CL_STEP_NONE = 7
};

enum {
  CL_STATUS_DELIVERED = 0,
  CL_STATUS_UNCORRECTABLE = 1,
  CL_STATUS_ERASED = 2,
  CL_STATUS_BAD_DESCRIPTOR = 3,
  CL_STATUS_TIMEOUT = 4,
  CL_STATUS_ABORTED = 5,
  CL_STATUS_DELIVERY_ERROR = 6
};

enum {
  CL_REASON_NONE = 0,
  CL_REASON_ITER_LIMIT = 1,
  CL_REASON_MISCORRECTION = 2,
  CL_REASON_SENSE = 3,
  CL_REASON_AXI = 4,
  CL_REASON_MEMORY = 5,
  CL_REASON_STRIPE = 6,
  CL_REASON_NO_STEP = 7
};

/* Sense roles */
enum {
  CL_ROLE_READ = 0,
  CL_ROLE_SOFT_CENTER = 1,
  CL_ROLE_SOFT_MINUS1 = 2,
  CL_ROLE_SOFT_PLUS1 = 3,
  CL_ROLE_SOFT_MINUS2 = 4,
  CL_ROLE_SOFT_PLUS2 = 5,
  CL_ROLE_VALLEY_BASE = 8,
  CL_ROLE_XOR_BASE = 32
};

#define CL_STEP_BIT(step) (1u << (step))
#define CL_STEPS_ALL 0x3Fu
/* Steps built in this version of the RTL; XOR runs only where xor_built is set */
#define CL_STEPS_RTL CL_STEPS_ALL

typedef struct {
  unsigned die;
  unsigned block;
  unsigned page;
  unsigned page_type;
  unsigned codeword;
} cl_page_addr_t;

typedef struct {
  uint16_t tag;
  uint8_t step_mask;
  uint8_t die;
  uint8_t page_type;
  uint8_t codeword;
  uint16_t block;
  uint16_t page;
  uint32_t hard_addr;
  uint32_t out_addr;
  uint32_t stripe_addr;
  uint8_t stripe_members;
  uint32_t reserved[8];
} cl_job_desc_t;

void cl_desc_unpack(const uint32_t words[8], cl_job_desc_t *desc);
void cl_desc_pack(const cl_job_desc_t *desc, uint32_t words[8]);
int cl_desc_bad(const cl_job_desc_t *desc, int xor_built);
/* A stripe list record holds descriptor words 1 and 2 in its first two words */
void cl_stripe_record_unpack(const uint32_t words[2], cl_page_addr_t *addr);

/* Register state seen by the job */
typedef struct {
  unsigned iter_limit;
  unsigned retry_limit;
  unsigned retry_length[CL_PAGE_TYPES];
  unsigned erased_threshold;
  unsigned soft_step;
  unsigned sweep_step;
  unsigned restart_limit;
  int history_built;
  int xor_built;
  unsigned steps_built;
  /* History entry of the job's block group and page type at its start */
  unsigned history_entry;
  int8_t retry_table[CL_PAGE_TYPES][CL_RETRY_ENTRIES][CL_LEVELS];
  /* Die, page type, mode */
  int8_t llr_table[CL_DIES][CL_PAGE_TYPES][3][8];
} cl_ladder_cfg_t;

/* Register reset values, default LLR tables, steps of this RTL version */
void cl_ladder_default_cfg(cl_ladder_cfg_t *cfg);

/* Injected errors. Retry masks have one bit per walk position, the sweep
   mask bit 7j + k for position k of the page's level j, the soft masks
   bit r - 1 for role r, the member masks one bit per stripe member. The
   sequence masks have bit n for the job's n-th sense in issue order, as a
   channel model sees them; a load error there hits the decode input read of
   that sense's staged copy.

   Double-bit memory errors hit decode mem_decode of the job (counted in
   issue order, XOR members included, restarts not counted), mem_events
   attempts of it in a row. A stopped attempt adds mem_stop_iterations to
   the job's total (CL_MEM_FAULT_DECODE) or its full iteration count
   (CL_MEM_FAULT_OUT, found in the output buffer readout). A soft-slot error
   (CL_MEM_FAULT_SOFT) is found at the slot's load, so the step's senses are
   repeated. An accumulator error (CL_MEM_FAULT_XOR) is found when member
   mem_decode is accumulated, or at the rebuild when the stripe has no such
   member.

   An abort or watchdog expiry (abort_status TIMEOUT or ABORTED) lands while
   sense abort_index of the job is outstanding (CL_ABORT_AT_SENSE) or while
   decode abort_index has no result yet (CL_ABORT_AT_DECODE). */
typedef struct {
  int hard_load_error;
  uint32_t retry_sense_fail;
  uint32_t retry_stage_error;
  uint32_t retry_load_error;
  uint32_t sweep_fail;
  uint32_t sweep_stage_error;
  int valley_sense_fail;
  int valley_stage_error;
  int valley_load_error;
  uint8_t soft_sense_fail[2];
  uint8_t soft_stage_error[2];
  int list_error;
  uint32_t member_sense_fail;
  uint32_t member_stage_error;
  uint32_t member_load_error;
  int out_write_error;
  uint64_t sense_fail_seq;
  uint64_t stage_error_seq;
  uint64_t load_error_seq;
  unsigned mem_events;
  unsigned mem_decode;
  unsigned mem_kind;
  unsigned mem_stop_iterations;
  unsigned abort_at;
  unsigned abort_index;
  unsigned abort_status;
} cl_ladder_faults_t;

enum { CL_MEM_FAULT_DECODE = 0, CL_MEM_FAULT_OUT = 1, CL_MEM_FAULT_SOFT = 2, CL_MEM_FAULT_XOR = 3 };
enum { CL_ABORT_NONE = 0, CL_ABORT_AT_SENSE = 1, CL_ABORT_AT_DECODE = 2 };

/* Raw bits of one sense (9Z bytes); non-zero is a failed sense */
typedef int (*cl_sense_fn_t)(void *context, const cl_page_addr_t *addr, unsigned role,
                             const int8_t offsets[CL_LEVELS], uint8_t *raw);
/* Sense callback over a cl_nand_t handle */
int cl_ladder_nand_sense(void *nand, const cl_page_addr_t *addr, unsigned role,
                         const int8_t offsets[CL_LEVELS], uint8_t *raw);

typedef struct {
  unsigned role;
  cl_page_addr_t addr;
  int8_t offsets[CL_LEVELS];
  int ok;
} cl_ladder_sense_t;

typedef struct {
  unsigned status;
  unsigned last_step;
  unsigned reason;
  unsigned iterations;
  unsigned iterations_total;
  unsigned miscorrections;
  unsigned corrected_bits;
  unsigned retry_reads;
  int32_t ones_disparity;
  int8_t offsets[CL_LEVELS];
  unsigned retry_entry;
  unsigned restarts;
  /* Double-bit errors that reached the scheduler, and the decodes they stopped */
  unsigned mem_uncorrected;
  unsigned decodes_stopped;
  /* History table write-back on a RETRY delivery */
  int history_write;
  unsigned history_entry;
  /* Payload sent to the output address (also for DELIVERY_ERROR) */
  int payload_written;
  uint8_t payload[CL_PAYLOAD_BYTES];
  /* Decodes run (also per step) and senses issued, in issue order */
  unsigned decodes;
  unsigned step_decodes[CL_STEP_XOR + 1];
  unsigned senses;
  cl_ladder_sense_t sense[CL_LADDER_SENSES_MAX];
  /* VALLEY center and result */
  int valley_searched;
  int8_t valley_center[CL_LEVELS];
  int8_t valley_best[CL_LEVELS];
} cl_ladder_result_t;

/* hard_input is the raw read at the descriptor's input address (needed
   when HARD runs); members holds the stripe list (desc->stripe_members
   entries), NULL when XOR does not run */
void cl_ladder_run(const cl_job_desc_t *desc, const cl_ladder_cfg_t *cfg,
                   const uint8_t *hard_input, const cl_page_addr_t *members,
                   cl_sense_fn_t sense, void *sense_context, const cl_ladder_faults_t *faults,
                   cl_ladder_result_t *result);

/* Completion record words; the job context is assigned by the block */
void cl_cpl_pack(const cl_ladder_result_t *result, unsigned tag, unsigned job,
                 uint32_t words[8]);

#ifdef __cplusplus
}
#endif

#endif
