// Job context and event types of cl_sched
package cl_job_pkg;

  import cl_pkg::*;

  // 32-byte aligned addresses keep only their beat address
  localparam int unsigned CL_ADDR_LSB = 5;
  localparam int unsigned CL_BEAT_ADDR_BITS = CL_AXI_ADDR_BITS - CL_ADDR_LSB;
  localparam int unsigned CL_WALK_BITS = 6;
  localparam int unsigned CL_SENSE_COUNT_BITS = 6;
  localparam int unsigned CL_RETRY_READS_BITS = 6;
  localparam int unsigned CL_JOB_COUNT_BITS = 7;
  localparam int unsigned CL_RESTART_BITS = 2;
  localparam int unsigned CL_MEMBER_BITS = 5;

  // Stripes whose members cl_sched sequences at once, one per accumulator of
  // cl_xor, and the members of one stripe between sense and decode result
  localparam int unsigned CL_XOR_LANES = 2;
  localparam int unsigned CL_XOR_LANE_BITS = 1;
  localparam int unsigned CL_XOR_POSITIONS = CL_SLOTS_PER_JOB - 1;

  typedef logic [CL_BEAT_ADDR_BITS-1:0] cl_beat_addr_t;
  typedef logic [CL_XOR_LANE_BITS-1:0] cl_xor_lane_t;
  typedef logic [CL_MEMBER_BITS-1:0] cl_member_t;
  typedef logic [$clog2(CL_XOR_POSITIONS)-1:0] cl_xor_pos_t;

  // Member position of an XOR lane
  typedef enum logic [2:0] {
    CL_POS_FREE,
    CL_POS_RECORD,
    CL_POS_SENSING,
    CL_POS_STAGED,
    CL_POS_DECODING,
    CL_POS_FAILED
  } cl_xor_pos_state_e;

  typedef struct packed {
    cl_die_t       die;
    cl_block_t     block;
    cl_page_t      page;
    cl_page_type_e page_type;
    logic [1:0]    codeword;
  } cl_member_addr_t;

  typedef struct packed {
    cl_xor_pos_state_e state;
    cl_member_t        member;
    cl_member_addr_t   addr;
    cl_slot_t          slot;
    cl_reason_e        reason;
  } cl_xor_position_t;

  // Info of an internal error log entry for an event dropped by its
  // generation: the flag below and the event kind
  localparam int unsigned CL_LOG_STALE_FLAG = 16;

  typedef enum logic [3:0] {
    CL_JOB_HARD_DECODE   = 4'd0,
    CL_JOB_RETRY_SENSE   = 4'd1,
    CL_JOB_RETRY_DECODE  = 4'd2,
    CL_JOB_DONE          = 4'd3,
    CL_JOB_QUARANTINE    = 4'd4,
    CL_JOB_VALLEY_SWEEP  = 4'd5,
    CL_JOB_VALLEY_SEARCH = 4'd6,
    CL_JOB_VALLEY_SENSE  = 4'd7,
    CL_JOB_VALLEY_DECODE = 4'd8,
    CL_JOB_SOFT_WAIT     = 4'd9,
    CL_JOB_SOFT_SENSE    = 4'd10,
    CL_JOB_SOFT_DECODE   = 4'd11,
    CL_JOB_ABORTING      = 4'd12,
    CL_JOB_XOR_WAIT      = 4'd13,
    CL_JOB_XOR_RUN       = 4'd14,
    CL_JOB_XOR_REBUILD   = 4'd15
  } cl_job_state_e;

  // Context word, one per job, held in the context RAM. The step field is
  // the step that runs (or ran last), CL_STEP_NONE when no step ran. The
  // read fields belong to the read being loaded and decoded, and are copied
  // to the reported entry and offsets once its decode has run. The center is
  // the valley center, known once a retry sense succeeded or cl_sense has
  // reported the walk's first entry, and the soft center is the best vector
  // when the search ran and the center otherwise.
  typedef struct packed {
    cl_job_state_e                  state;
    logic [15:0]                    desc_tag;
    cl_step_mask_t                  step_mask;
    cl_die_t                        die;
    cl_page_type_e                  page_type;
    logic [1:0]                     codeword;
    cl_block_t                      block;
    cl_page_t                       page;
    cl_beat_addr_t                  hard_addr;
    cl_beat_addr_t                  out_addr;
    cl_step_e                       step;
    logic [CL_WALK_BITS-1:0]        walk;
    cl_slot_t                       slot;
    logic                           first_read;
    logic [CL_SENSE_COUNT_BITS-1:0] senses;
    cl_status_e                     status;
    cl_reason_e                     reason;
    cl_iter_t                       iterations;
    logic [CL_ITER_TOTAL_BITS-1:0]  iterations_total;
    logic [7:0]                     miscorrections;
    logic [15:0]                    corrected_bits;
    logic                           loaded;
    logic [CL_ZERO_COUNT_BITS-1:0]  zero_count;
    logic [CL_RETRY_READS_BITS-1:0] retry_reads;
    logic [CL_RETRY_INDEX_BITS-1:0] read_entry;
    cl_offsets_t                    read_offsets;
    logic [CL_RETRY_INDEX_BITS-1:0] entry;
    cl_offsets_t                    offsets;
    logic                           sense_failed;
    cl_role_t                       fail_role;
    logic                           center_known;
    cl_count_t                      center_disparity;
    cl_offsets_t                    center;
    logic                           searched;
    cl_offsets_t                    best;
    logic                           soft_held;
    cl_soft_slot_t                  soft_slot;
    logic                           soft_added;
    logic                           planes_valid;
    logic [CL_RESTART_BITS-1:0]     restarts;
    cl_beat_addr_t                  stripe_addr;
    logic [CL_MEMBER_BITS-1:0]      stripe_members;
    cl_xor_lane_t                   xor_lane;
    logic                           slot_held;
  } cl_job_ctx_t;

  // Events in priority order of the arbiter
  typedef enum logic [3:0] {
    CL_EVT_WRITTEN      = 4'd0,
    CL_EVT_ABORT_DONE   = 4'd1,
    CL_EVT_POST         = 4'd2,
    CL_EVT_DMEM         = 4'd3,
    CL_EVT_XOR          = 4'd4,
    CL_EVT_VALLEY       = 4'd5,
    CL_EVT_SENSE        = 4'd6,
    CL_EVT_SOFT_GRANT   = 4'd7,
    CL_EVT_ABORT        = 4'd8,
    CL_EVT_ISSUE_CPL    = 4'd9,
    CL_EVT_XOR_LANE     = 4'd10,
    CL_EVT_ISSUE_DECODE = 4'd11,
    CL_EVT_ISSUE_VALLEY = 4'd12,
    CL_EVT_ISSUE_SENSE  = 4'd13,
    CL_EVT_XOR_START    = 4'd14,
    CL_EVT_DESC         = 4'd15
  } cl_job_evt_e;

  localparam int unsigned CL_EVENT_KINDS = 16;

  // Job queues
  localparam int unsigned CL_QUEUES = 6;
  localparam int unsigned CL_QUEUE_DECODE = 0;
  localparam int unsigned CL_QUEUE_SENSE = 1;
  localparam int unsigned CL_QUEUE_CPL = 2;
  localparam int unsigned CL_QUEUE_VALLEY = 3;
  localparam int unsigned CL_QUEUE_SOFT = 4;
  localparam int unsigned CL_QUEUE_XOR = 5;

  typedef struct packed {
    cl_job_evt_e kind;
    cl_jobref_t  owner;
  } cl_job_evt_t;

  // What the member sequencing made of an event of a job in the XOR step
  typedef struct packed {
    logic         stale;
    logic         sense;
    logic         fail;
    cl_reason_e   reason;
    logic         rebuild;
    logic         finish;
    logic         start;
    cl_xor_lane_t lane;
  } cl_xor_verdict_t;

  // Actions of one event in the step stage, all cleared when the event is
  // dropped
  typedef struct packed {
    logic free;
    logic active_dec;
    logic quarantine_inc;
    logic quarantine_dec;
    logic dec_push;
    logic sense_push;
    logic valley_push;
    logic soft_wait_push;
    logic cpl_push;
    logic xor_start_push;
    logic close;
    logic abort_take;
    logic dec_load;
    logic sense_load;
    logic valley_load;
    logic cpl_load;
    logic soft_claim;
    logic soft_release;
    logic slot_free;
    logic hist_upd;
  } cl_step_act_t;

  // What a load event or decode result does to its job
  typedef struct packed {
    logic                        stale;
    logic                        fail;
    cl_reason_e                  fail_reason;
    logic                        decode_failed;
    cl_reason_e                  decode_reason;
    logic                        finish;
    cl_status_e                  finish_status;
    cl_reason_e                  finish_reason;
    logic                        slot_free;
    logic                        dec_push;
    logic                        soft_wait_push;
    logic                        soft_release;
    logic                        hist_upd;
    logic                        log;
    cl_log_code_e                log_code;
    logic [CL_LOG_INFO_BITS-1:0] log_info;
  } cl_result_t;

  // Descriptor check results, one bit per rule, also the log info
  typedef struct packed {
    logic xor_fields;
    logic hard_align;
    logic out_align;
    logic mask_zero;
    logic page_type;
    logic reserved;
  } cl_desc_check_t;

endpackage
