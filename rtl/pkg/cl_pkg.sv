// Carlingford-LDPC shared types
package cl_pkg;

  import cl_code_pkg::*;

  // Build options
`ifdef CL_NO_XOR
  localparam bit CL_XOR_EN = 1'b0;
`else
  localparam bit CL_XOR_EN = 1'b1;
`endif
`ifdef CL_NO_HISTORY
  localparam bit CL_HISTORY_EN = 1'b0;
`else
  localparam bit CL_HISTORY_EN = 1'b1;
`endif

  // Job contexts and tags
  localparam int unsigned CL_JOBS = 64;
  localparam int unsigned CL_JOB_BITS = 6;
  localparam int unsigned CL_GEN_BITS = 4;
  localparam int unsigned CL_ROLE_BITS = 6;
  localparam int unsigned CL_SLOTS_PER_JOB = 8;
  localparam int unsigned CL_SLOT_BITS = 3;

  typedef logic [CL_JOB_BITS-1:0] cl_job_t;
  typedef logic [CL_GEN_BITS-1:0] cl_gen_t;
  typedef logic [CL_ROLE_BITS-1:0] cl_role_t;
  typedef logic [CL_SLOT_BITS-1:0] cl_slot_t;

  typedef struct packed {
    cl_job_t job;
    cl_gen_t gen;
  } cl_jobref_t;

  typedef struct packed {
    cl_job_t  job;
    cl_role_t role;
    cl_gen_t  gen;
  } cl_tag_t;

  // Sense roles
  localparam cl_role_t CL_ROLE_READ = 6'd0;
  localparam cl_role_t CL_ROLE_SOFT_BASE = 6'd1;  // 1..5: center, -1, +1, -2, +2
  localparam cl_role_t CL_ROLE_SOFT_CENTER = 6'd1;
  localparam cl_role_t CL_ROLE_SOFT_MINUS1 = 6'd2;
  localparam cl_role_t CL_ROLE_SOFT_PLUS1 = 6'd3;
  localparam cl_role_t CL_ROLE_SOFT_MINUS2 = 6'd4;
  localparam cl_role_t CL_ROLE_SOFT_PLUS2 = 6'd5;
  // 8 + 7 x (index of the level among the page's levels) + sweep position
  localparam cl_role_t CL_ROLE_VALLEY_BASE = 6'd8;
  localparam cl_role_t CL_ROLE_XOR_BASE = 6'd32;  // 32 + member index

  // Codeword geometry
  localparam int unsigned CL_N = CL_COLUMNS * CL_Z;
  localparam int unsigned CL_CW_BYTES = CL_N / 8;
  localparam int unsigned CL_AXI_DATA_BITS = 256;
  localparam int unsigned CL_AXI_STRB_BITS = CL_AXI_DATA_BITS / 8;
  localparam int unsigned CL_CW_BEATS = CL_N / CL_AXI_DATA_BITS;
  localparam int unsigned CL_PAYLOAD_COLUMNS = 65;
  localparam int unsigned CL_PAYLOAD_BYTES = CL_PAYLOAD_COLUMNS * CL_Z / 8;
  localparam int unsigned CL_PAYLOAD_BEATS = CL_PAYLOAD_BYTES / CL_AXI_STRB_BITS;
  localparam int unsigned CL_CRC_COLUMN = 65;
  localparam int unsigned CL_CRC_BITS = 32;
  localparam int unsigned CL_SENSE_DATA_BITS = 128;
  localparam int unsigned CL_SENSE_BEATS = CL_N / CL_SENSE_DATA_BITS;
  localparam int unsigned CL_ZERO_COUNT_BITS = $clog2(CL_N + 1);
  localparam int unsigned CL_COLUMN_BITS = 7;

  typedef logic [CL_COLUMN_BITS-1:0] cl_column_t;
  typedef logic [CL_ZERO_COUNT_BITS-1:0] cl_count_t;

  // Ones disparity of a sense, 2 x ones - N
  localparam int unsigned CL_DISPARITY_BITS = CL_ZERO_COUNT_BITS + 1;
  typedef logic signed [CL_DISPARITY_BITS-1:0] cl_disparity_t;

  // Latency of cl_popcount, valid in to valid out
  localparam int unsigned CL_POPCOUNT_LATENCY = 3;

  // Fixed-point decoder
  localparam int unsigned CL_LLR_BITS = 4;
  localparam int unsigned CL_APP_BITS = 7;
  localparam int unsigned CL_MAG_BITS = 6;
  localparam int signed CL_LLR_MAX = 7;
  localparam int signed CL_APP_MAX = 63;
  localparam int unsigned CL_ITER_MAX = 20;
  localparam int unsigned CL_ITER_BITS = 5;
  localparam int unsigned CL_ITER_TOTAL_BITS = 8;
  localparam int unsigned CL_SOFT_INDEX_BITS = 3;
  localparam int unsigned CL_SOFT_INDICES = 8;

  typedef logic signed [CL_LLR_BITS-1:0] cl_llr_t;
  typedef logic [CL_ITER_BITS-1:0] cl_iter_t;

  // NAND addressing
  localparam int unsigned CL_DIES = 64;
  localparam int unsigned CL_DIE_BITS = 6;
  localparam int unsigned CL_BLOCK_BITS = 16;
  localparam int unsigned CL_PAGE_BITS = 12;
  localparam int unsigned CL_LEVELS = 7;
  localparam int unsigned CL_OFFSET_BITS = 8;
  localparam int unsigned CL_PAGE_TYPES = 3;
  localparam int unsigned CL_RETRY_ENTRIES = 32;
  localparam int unsigned CL_RETRY_INDEX_BITS = 5;
  localparam int unsigned CL_HISTORY_GROUPS = 256;
  localparam int unsigned CL_GROUP_BITS = 8;
  localparam int unsigned CL_GROUP_LSB = 4;  // group = block[11:4]
  localparam int unsigned CL_XOR_MEMBERS_MAX = 31;
  localparam int unsigned CL_PAGE_LEVELS_MAX = 3;
  localparam int unsigned CL_SWEEP_POSITIONS = 7;
  localparam int unsigned CL_SWEEP_SENSES_MAX = CL_PAGE_LEVELS_MAX * CL_SWEEP_POSITIONS;

  // Soft slots, three planes each: h, s-1 ^ s+1, s-2 ^ s+2
  localparam int unsigned CL_SOFT_SLOTS = 4;
  localparam int unsigned CL_SOFT_SLOT_BITS = 2;
  localparam int unsigned CL_SOFT_PLANES = 3;
  localparam int unsigned CL_SOFT_SENSES = 5;

  typedef logic [CL_SOFT_SLOT_BITS-1:0] cl_soft_slot_t;
  typedef logic [CL_SOFT_SENSES-1:0] cl_soft_valid_t;  // bit r - 1 for soft role r

  typedef logic [CL_DIE_BITS-1:0] cl_die_t;
  typedef logic [CL_BLOCK_BITS-1:0] cl_block_t;
  typedef logic [CL_PAGE_BITS-1:0] cl_page_t;
  typedef logic signed [CL_OFFSET_BITS-1:0] cl_offset_t;
  typedef cl_offset_t [CL_LEVELS-1:0] cl_offsets_t;

  typedef enum logic [1:0] {
    CL_PAGE_LOWER  = 2'd0,
    CL_PAGE_MIDDLE = 2'd1,
    CL_PAGE_UPPER  = 2'd2
  } cl_page_type_e;

  typedef enum logic [1:0] {
    CL_MODE_HARD  = 2'd0,
    CL_MODE_SOFT2 = 2'd1,
    CL_MODE_SOFT3 = 2'd2
  } cl_llr_mode_e;

  // Ladder steps, status and reasons
  typedef enum logic [2:0] {
    CL_STEP_HARD   = 3'd0,
    CL_STEP_RETRY  = 3'd1,
    CL_STEP_VALLEY = 3'd2,
    CL_STEP_SOFT2  = 3'd3,
    CL_STEP_SOFT3  = 3'd4,
    CL_STEP_XOR    = 3'd5,
    CL_STEP_NONE   = 3'd7
  } cl_step_e;

  localparam int unsigned CL_STEPS = 6;
  typedef logic [CL_STEPS-1:0] cl_step_mask_t;

  typedef enum logic [2:0] {
    CL_STATUS_DELIVERED      = 3'd0,
    CL_STATUS_UNCORRECTABLE  = 3'd1,
    CL_STATUS_ERASED         = 3'd2,
    CL_STATUS_BAD_DESCRIPTOR = 3'd3,
    CL_STATUS_TIMEOUT        = 3'd4,
    CL_STATUS_ABORTED        = 3'd5,
    CL_STATUS_DELIVERY_ERROR = 3'd6
  } cl_status_e;

  typedef enum logic [3:0] {
    CL_REASON_NONE          = 4'd0,
    CL_REASON_ITER_LIMIT    = 4'd1,
    CL_REASON_MISCORRECTION = 4'd2,
    CL_REASON_SENSE         = 4'd3,
    CL_REASON_AXI           = 4'd4,
    CL_REASON_MEMORY        = 4'd5,
    CL_REASON_STRIPE        = 4'd6,
    CL_REASON_NO_STEP       = 4'd7
  } cl_reason_e;

  // Descriptor, eight 32-bit words
  typedef struct packed {
    logic [31:0]   reserved7;
    logic [26:0]   reserved6;
    logic [4:0]    stripe_members;
    logic [31:0]   stripe_addr;
    logic [31:0]   out_addr;
    logic [31:0]   hard_addr;
    logic [3:0]    reserved2;
    cl_page_t      page;
    cl_block_t     block;
    logic [21:0]   reserved1;
    logic [1:0]    codeword;
    logic [1:0]    page_type;
    cl_die_t       die;
    logic [9:0]    reserved0;
    cl_step_mask_t step_mask;
    logic [15:0]   desc_tag;
  } cl_desc_t;

  // Completion record, eight 32-bit words
  typedef struct packed {
    logic [31:0]        reserved7;
    logic [15:0]        reserved6;
    logic [7:0]         restarts;
    logic [7:0]         retry_entry;
    logic [7:0]         reserved5;
    cl_offset_t         offset6;
    cl_offset_t         offset5;
    cl_offset_t         offset4;
    cl_offset_t         offset3;
    cl_offset_t         offset2;
    cl_offset_t         offset1;
    cl_offset_t         offset0;
    logic signed [31:0] ones_disparity;
    logic [15:0]        retry_reads;
    logic [15:0]        corrected_bits;
    logic [7:0]         miscorrections;
    logic [7:0]         iterations_total;
    logic [2:0]         reserved1;
    cl_iter_t           iterations;
    logic [3:0]         reserved0b;
    cl_reason_e         reason;
    logic               reserved0a;
    cl_step_e           last_step;
    logic               reserved0;
    cl_status_e         status;
    logic [1:0]         reserved0c;
    cl_job_t            job;
    logic [15:0]        desc_tag;
  } cl_cpl_t;

  // Sense interface
  typedef struct packed {
    cl_tag_t       tag;
    cl_die_t       die;
    cl_block_t     block;
    cl_page_t      page;
    cl_page_type_e page_type;
    logic [1:0]    codeword;
    cl_offsets_t   offsets;
  } cl_sense_req_t;

  typedef enum logic [1:0] {
    CL_SENSE_OK        = 2'd0,
    CL_SENSE_FAIL      = 2'd1,
    CL_SENSE_FAIL_ECC  = 2'd2,
    CL_SENSE_FAIL_BUSY = 2'd3
  } cl_sense_status_e;

  typedef struct packed {
    cl_sense_status_e status;
    cl_tag_t          tag;
  } cl_sense_user_t;

  // Configuration from the registers
  typedef struct packed {
    logic                          enable;
    logic [31:0]                   staging_base;
    logic [15:0]                   erased_threshold;
    logic [5:0]                    retry_limit;
    logic [CL_PAGE_TYPES-1:0][5:0] retry_length;
    cl_iter_t                      iter_limit;
    logic [7:0]                    soft_step;
    logic [7:0]                    sweep_step;
    logic [1:0]                    restart_limit;
    logic [23:0]                   watchdog;
  } cl_cfg_t;

  // AXI manager client side
  localparam int unsigned CL_AXI_ADDR_BITS = 32;
  localparam int unsigned CL_AXI_ID_BITS = 4;
  localparam int unsigned CL_AXI_REQ_BEATS_BITS = 8;
  localparam int unsigned CL_AXI_BURST_BEATS = 16;
  localparam int unsigned CL_AXI_BURST_LEN_BITS = $clog2(CL_AXI_BURST_BEATS);

  typedef logic [CL_AXI_DATA_BITS-1:0] cl_beat_t;

  // Lanes of a beat in cl_soft. A layout build with fewer than
  // CL_AXI_DATA_BITS lanes keeps the low lanes of each half beat, so both
  // sense beats of a word still reach the slots. Lanes sit at the low end of a
  // beat-wide vector, and the caller keeps its own number of them.
  function automatic int unsigned cl_lane_bit(int unsigned lanes, int unsigned lane);
    return (lane < lanes / 2) ? lane : CL_AXI_DATA_BITS / 2 + lane - lanes / 2;
  endfunction

  function automatic cl_beat_t cl_lanes_of_beat(int unsigned lanes, cl_beat_t beat);
    cl_beat_t kept;
    kept = '0;
    for (int unsigned k = 0; k < lanes; k++) kept[k] = beat[cl_lane_bit(lanes, k)];
    return kept;
  endfunction

  // Dropped lanes read as zero
  function automatic cl_beat_t cl_beat_of_lanes(int unsigned lanes, cl_beat_t kept);
    cl_beat_t beat;
    beat = '0;
    for (int unsigned k = 0; k < lanes; k++) beat[cl_lane_bit(lanes, k)] = kept[k];
    return beat;
  endfunction

  typedef struct packed {
    logic [CL_AXI_ADDR_BITS-1:0]      addr;
    logic [CL_AXI_REQ_BEATS_BITS-1:0] beats;
  } cl_axi_req_t;

  typedef enum logic [0:0] {
    CL_RD_CLIENT_LOAD = 1'd0,
    CL_RD_CLIENT_XOR  = 1'd1
  } cl_rd_client_e;

  typedef enum logic [0:0] {
    CL_WR_CLIENT_SENSE = 1'd0,
    CL_WR_CLIENT_POST  = 1'd1
  } cl_wr_client_e;

  localparam int unsigned CL_RD_CLIENTS = 2;
  localparam int unsigned CL_WR_CLIENTS = 2;

  // Sense commands and results between cl_sched and cl_sense
  typedef struct packed {
    cl_jobref_t    owner;
    cl_step_e      step;
    cl_role_t      role;
    logic [5:0]    walk;
    cl_die_t       die;
    cl_block_t     block;
    cl_page_t      page;
    cl_page_type_e page_type;
    logic [1:0]    codeword;
    cl_offsets_t   center;
    cl_soft_slot_t soft_slot;
  } cl_sense_cmd_t;

  typedef struct packed {
    cl_jobref_t                     owner;
    cl_role_t                       role;
    cl_slot_t                       slot;
    logic                           ok;
    cl_reason_e                     reason;
    logic [CL_RETRY_INDEX_BITS-1:0] entry;
    cl_offsets_t                    offsets;
    cl_disparity_t                  disparity;
  } cl_sense_done_t;

  // Claimed sense data as cl_sense takes it in, for cl_vref and cl_soft. A
  // response ends with one tap that has last set, with or without data; ok
  // on that tap says the status was good and exactly CL_SENSE_BEATS beats came.
  localparam int unsigned CL_SENSE_BEAT_BITS = $clog2(CL_SENSE_BEATS);

  typedef struct packed {
    cl_jobref_t                    owner;
    cl_role_t                      role;
    cl_soft_slot_t                 soft_slot;
    logic [CL_SENSE_BEAT_BITS-1:0] beat;
    logic                          data_valid;
    logic                          last;
    logic                          ok;
    logic [CL_SENSE_DATA_BITS-1:0] data;
  } cl_sense_tap_t;

  // Ones count of one sense from cl_vref, a fixed number of cycles after the
  // tap with last set
  localparam int unsigned CL_VREF_COUNT_LATENCY = 4;

  // Ones count of one sense from cl_vref
  typedef struct packed {
    cl_jobref_t owner;
    cl_role_t   role;
    logic       ok;
    cl_count_t  ones;
  } cl_vref_count_t;

  // Valley search of one job, after all of its sweep senses ended good
  typedef struct packed {
    cl_jobref_t    owner;
    cl_page_type_e page_type;
    cl_offsets_t   center;
  } cl_valley_req_t;

  typedef struct packed {
    cl_jobref_t  owner;
    cl_offsets_t best;
  } cl_valley_rsp_t;

  // Soft slot ownership, from cl_sched to cl_soft
  typedef struct packed {
    cl_jobref_t    owner;
    cl_soft_slot_t slot;
  } cl_soft_claim_t;

  typedef struct packed {
    cl_job_t  job;
    cl_slot_t slot;
  } cl_slot_free_t;

  typedef struct packed {
    logic [CL_GROUP_BITS-1:0]       group;
    cl_page_type_e                  page_type;
    logic [CL_RETRY_INDEX_BITS-1:0] entry;
  } cl_hist_update_t;

  // Decode path
  typedef enum logic [0:0] {
    CL_SRC_BUFFER = 1'd0,
    CL_SRC_SLOT   = 1'd1
  } cl_src_e;

  // A decode with xor_member set is a stripe member: cl_post sends a member
  // with a zero syndrome to the job's XOR accumulator instead of data out
  typedef struct packed {
    cl_jobref_t  owner;
    cl_step_e    step;
    logic [31:0] out_addr;
    logic        deliver;
    logic        xor_member;
  } cl_dec_ctx_t;

  typedef struct packed {
    cl_dec_ctx_t   ctx;
    cl_src_e       src;
    logic [31:0]   src_addr;
    cl_soft_slot_t soft_slot;
    cl_llr_mode_e  mode;
    cl_die_t       die;
    cl_page_type_e page_type;
    logic [31:0]   seed;
    logic [1:0]    codeword;
    logic          erased_check;
  } cl_dec_req_t;

  localparam int unsigned CL_ENGINES = 2;
  localparam int unsigned CL_BANKS_PER_ENGINE = 2;
  localparam int unsigned CL_BANK_BITS = 2;  // {engine, bank}

  typedef logic [CL_BANK_BITS-1:0] cl_bank_t;

  // Memories behind SECDED, 64 data bits and 8 check bits per code word
  localparam int unsigned CL_ECC_DATA_BITS = 64;
  localparam int unsigned CL_ECC_CHECK_BITS = 8;
  localparam int unsigned CL_ECC_CODE_BITS = CL_ECC_DATA_BITS + CL_ECC_CHECK_BITS;

  // Check bits of one code word, and stored bits of a word of any width
  function automatic int unsigned cl_ecc_check_bits(int unsigned bits);
    return $clog2(bits + $clog2(bits + 1) + 1) + 1;
  endfunction

  function automatic int unsigned cl_ecc_code_width(int unsigned width);
    int unsigned slices;
    int unsigned last;
    slices = (width + CL_ECC_DATA_BITS - 1) / CL_ECC_DATA_BITS;
    last   = width - (slices - 1) * CL_ECC_DATA_BITS;
    return (slices - 1) * CL_ECC_CODE_BITS + last + cl_ecc_check_bits(last);
  endfunction

  typedef enum logic [2:0] {
    CL_MEM_LLR  = 3'd0,
    CL_MEM_APP  = 3'd1,
    CL_MEM_Q    = 3'd2,
    CL_MEM_SIGN = 3'd3,
    CL_MEM_ROW  = 3'd4,
    CL_MEM_SOFT = 3'd5,
    CL_MEM_OUT  = 3'd6,
    CL_MEM_XOR  = 3'd7
  } cl_mem_e;

  localparam int unsigned CL_MEMS = 8;

  // Read events per memory and engine, one cycle each; memories outside the
  // engines use engine 0
  typedef logic [CL_MEMS-1:0][CL_ENGINES-1:0] cl_mem_events_t;

  // Error injection from ERR_INJECT, held until the owner of the memory
  // flips data bit 0 (and bit 1 when double_bit) of the first code word of
  // one write. With at_iter clear that is the next write; with at_iter set it
  // is the first write in iteration iter of a decode on that engine.
  typedef struct packed {
    logic     armed;
    cl_mem_e  mem;
    logic     engine;
    logic     double_bit;
    logic     at_iter;
    cl_iter_t iter;
  } cl_inject_t;

  // Abort of one job, a one-cycle request to every unit that can hold a part
  // of the job; each answers with exactly one one-cycle acknowledge once
  // nothing of the job is left in it and its AXI bursts for the job ended
  localparam int unsigned CL_ABORT_UNITS = 4;
  localparam int unsigned CL_ABORT_SENSE = 0;
  localparam int unsigned CL_ABORT_DMEM = 1;
  localparam int unsigned CL_ABORT_POST = 2;
  localparam int unsigned CL_ABORT_XOR = 3;

  typedef struct packed {
    logic       valid;
    cl_jobref_t owner;
  } cl_abort_t;

  typedef logic [CL_ABORT_UNITS-1:0] cl_abort_ack_t;

  typedef struct packed {
    cl_bank_t      bank;
    cl_jobref_t    owner;
    cl_src_e       src;
    logic [31:0]   src_addr;
    cl_soft_slot_t soft_slot;
    cl_llr_mode_e  mode;
    cl_die_t       die;
    cl_page_type_e page_type;
    logic [31:0]   seed;
    logic [1:0]    codeword;
  } cl_load_cmd_t;

  typedef struct packed {
    cl_bank_t                    bank;
    cl_column_t                  column;
    logic [CL_Z*CL_LLR_BITS-1:0] llr;
  } cl_bank_write_t;

  // Bank handed from cl_dmem to an engine
  typedef struct packed {
    cl_dec_ctx_t                   ctx;
    logic                          bank;
    logic [CL_ZERO_COUNT_BITS-1:0] zero_count;
  } cl_eng_start_t;

  localparam int unsigned CL_LLR_READ_LATENCY = 2;

  // error is an AXI read error on the source, mem_error a double-bit error
  // in the soft slot read for the load
  typedef struct packed {
    cl_bank_t                      bank;
    logic                          error;
    logic                          mem_error;
    logic [CL_ZERO_COUNT_BITS-1:0] zero_count;
  } cl_load_done_t;

  typedef enum logic [1:0] {
    CL_DMEM_EVT_LOAD_ERROR = 2'd0,
    CL_DMEM_EVT_ERASED     = 2'd1,
    CL_DMEM_EVT_MEMORY     = 2'd2
  } cl_dmem_evt_e;

  typedef struct packed {
    cl_jobref_t                    owner;
    cl_dmem_evt_e                  kind;
    cl_mem_e                       mem;
    logic [CL_ZERO_COUNT_BITS-1:0] zero_count;
  } cl_dmem_evt_t;

  // Engine output to cl_post: one column of hard decisions per beat
  // A decode stopped by a double-bit error has mem_error set, names the
  // memory and is followed by a single beat with last set
  typedef struct packed {
    cl_dec_ctx_t                   ctx;
    cl_bank_t                      bank;
    cl_iter_t                      iterations;
    logic                          converged;
    logic                          mem_error;
    cl_mem_e                       mem;
    logic [CL_ZERO_COUNT_BITS-1:0] zero_count;
  } cl_dec_head_t;

  typedef struct packed {
    cl_column_t      column;
    logic            last;
    logic [CL_Z-1:0] hard;
    logic [CL_Z-1:0] channel;
  } cl_dec_beat_t;

  // ACCUMULATED: a stripe member with a zero syndrome went into its XOR
  // accumulator. MEMORY: a double-bit error stopped the decode or its
  // readout, and no data of it left the block as good.
  typedef enum logic [2:0] {
    CL_POST_DELIVERED      = 3'd0,
    CL_POST_DELIVERY_ERROR = 3'd1,
    CL_POST_ITER_LIMIT     = 3'd2,
    CL_POST_MISCORRECTION  = 3'd3,
    CL_POST_MEMORY         = 3'd4,
    CL_POST_ACCUMULATED    = 3'd5
  } cl_post_outcome_e;

  typedef struct packed {
    cl_jobref_t                    owner;
    cl_post_outcome_e              outcome;
    cl_mem_e                       mem;
    cl_iter_t                      iterations;
    logic                          converged;
    logic [15:0]                   corrected_bits;
    logic [CL_ZERO_COUNT_BITS-1:0] zero_count;
  } cl_post_result_t;

  // XOR rebuild. cl_sched starts a stripe with its list, cl_xor takes an
  // accumulator (a third stripe waits), reads the list and returns one
  // member record per member. cl_post streams members with a zero syndrome
  // into the accumulator; REBUILD sends the accumulator, with K added when
  // even is set, through cl_post; RELEASE frees it without a rebuild.
  typedef enum logic [1:0] {
    CL_XOR_START   = 2'd0,
    CL_XOR_REBUILD = 2'd1,
    CL_XOR_RELEASE = 2'd2
  } cl_xor_cmd_e;

  typedef struct packed {
    cl_xor_cmd_e kind;
    cl_jobref_t  owner;
    logic [31:0] list_addr;
    logic [4:0]  members;
    logic        even;
    logic [31:0] out_addr;
  } cl_xor_cmd_t;

  typedef enum logic [1:0] {
    CL_XOR_EVT_MEMBER     = 2'd0,
    CL_XOR_EVT_LIST_ERROR = 2'd1,
    CL_XOR_EVT_MEMORY     = 2'd2
  } cl_xor_evt_e;

  typedef struct packed {
    cl_xor_evt_e   kind;
    cl_jobref_t    owner;
    logic [4:0]    member;
    logic          last;
    cl_die_t       die;
    cl_block_t     block;
    cl_page_t      page;
    cl_page_type_e page_type;
    logic [1:0]    codeword;
  } cl_xor_evt_t;

  // One column of a stripe member from cl_post to cl_xor; error marks a
  // double-bit error in the output buffer readout, after which the rest of
  // the member is not sent
  typedef struct packed {
    cl_jobref_t      owner;
    cl_column_t      column;
    logic            last;
    logic            error;
    logic [CL_Z-1:0] data;
  } cl_xor_beat_t;

  // Error log
  typedef enum logic [3:0] {
    CL_LOG_SENSE_FAIL      = 4'd0,
    CL_LOG_SENSE_LENGTH    = 4'd1,
    CL_LOG_SENSE_TAG       = 4'd2,
    CL_LOG_AXI_WRITE       = 4'd3,
    CL_LOG_AXI_READ        = 4'd4,
    CL_LOG_MISCORRECTION   = 4'd5,
    CL_LOG_ERASED          = 4'd6,
    CL_LOG_BAD_DESCRIPTOR  = 4'd7,
    CL_LOG_MEM_CORRECTED   = 4'd8,
    CL_LOG_MEM_UNCORRECTED = 4'd9,
    CL_LOG_TIMEOUT         = 4'd10,
    CL_LOG_REG_REFUSED     = 4'd11,
    CL_LOG_INTERNAL        = 4'd12
  } cl_log_code_e;

  // Error log sources into cl_regs
  localparam int unsigned CL_LOG_SOURCES = 4;
  localparam int unsigned CL_LOG_SCHED = 0;
  localparam int unsigned CL_LOG_SENSE = 1;
  localparam int unsigned CL_LOG_DMEM = 2;
  localparam int unsigned CL_LOG_POST = 3;

  // ERRLOG_DATA layout: {valid, info, gen, job, code}
  localparam int unsigned CL_LOG_INFO_BITS = 17;

  typedef struct packed {
    logic [CL_LOG_INFO_BITS-1:0] info;
    cl_gen_t                     gen;
    cl_job_t                     job;
    cl_log_code_e                code;
  } cl_log_t;

  // Seed from the page address
  localparam logic [31:0] CL_SEED_SALT = 32'hA5A5_1ACE;

  function automatic logic [31:0] cl_page_seed(cl_die_t die, cl_block_t block, cl_page_t page,
                                               cl_page_type_e page_type);
    logic [31:0] seed;
    seed = {die, block, page_type, 8'd0} ^ {20'd0, page} ^ CL_SEED_SALT;
    return (seed == '0) ? 32'd1 : seed;
  endfunction

endpackage
