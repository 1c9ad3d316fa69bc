// DPI-C imports of the C reference model, NAND model and ladder model
package cl_model_dpi_pkg;

  // Sizes at the circulant size of the RTL build. The C model is compiled
  // for one size too, so a testbench should compare cl_dpi_z() with
  // CL_MODEL_Z once at the start.
  localparam int unsigned CL_MODEL_Z = cl_code_pkg::CL_Z;
  localparam int unsigned CL_MODEL_N = 72 * CL_MODEL_Z;
  localparam int unsigned CL_MODEL_CW_BYTES = CL_MODEL_N / 8;
  localparam int unsigned CL_MODEL_PAYLOAD_BYTES = 65 * CL_MODEL_Z / 8;
  localparam int unsigned CL_MODEL_INFO_BYTES = 66 * CL_MODEL_Z / 8;
  localparam int unsigned CL_MODEL_PAGE_BYTES = 4 * CL_MODEL_CW_BYTES;

  // Open array arguments take only fixed-size arrays in our simulator, so
  // testbenches declare their buffers with these types
  typedef byte unsigned cl_model_cw_t[CL_MODEL_CW_BYTES];
  typedef byte unsigned cl_model_payload_t[CL_MODEL_PAYLOAD_BYTES];
  typedef byte unsigned cl_model_info_t[CL_MODEL_INFO_BYTES];
  typedef byte unsigned cl_model_page_t[CL_MODEL_PAGE_BYTES];
  typedef byte cl_model_llr_t[CL_MODEL_N];
  typedef byte cl_model_offsets_t[7];
  typedef byte cl_model_llr_values_t[8];

  // A testbench uses only some of the indices below
  /* verilator lint_off UNUSEDPARAM */

  // Ladder configuration words
  localparam int unsigned CL_MODEL_CFG_ITER_LIMIT = 0;
  localparam int unsigned CL_MODEL_CFG_RETRY_LIMIT = 1;
  localparam int unsigned CL_MODEL_CFG_RETRY_LENGTH = 2;  // 2 to 4: lower, middle, upper
  localparam int unsigned CL_MODEL_CFG_ERASED_THRESHOLD = 5;
  localparam int unsigned CL_MODEL_CFG_SOFT_STEP = 6;
  localparam int unsigned CL_MODEL_CFG_SWEEP_STEP = 7;
  localparam int unsigned CL_MODEL_CFG_HISTORY_BUILT = 8;
  localparam int unsigned CL_MODEL_CFG_XOR_BUILT = 9;
  localparam int unsigned CL_MODEL_CFG_STEPS_BUILT = 10;
  localparam int unsigned CL_MODEL_CFG_HISTORY_ENTRY = 11;
  localparam int unsigned CL_MODEL_CFG_WORDS = 12;

  // Ladder fault words; walk, sweep, soft and member faults are bit masks
  localparam int unsigned CL_MODEL_FAULT_HARD_LOAD = 0;
  localparam int unsigned CL_MODEL_FAULT_RETRY_SENSE = 1;
  localparam int unsigned CL_MODEL_FAULT_RETRY_STAGE = 2;
  localparam int unsigned CL_MODEL_FAULT_RETRY_LOAD = 3;
  localparam int unsigned CL_MODEL_FAULT_SWEEP = 4;
  localparam int unsigned CL_MODEL_FAULT_VALLEY_SENSE = 5;
  localparam int unsigned CL_MODEL_FAULT_VALLEY_STAGE = 6;
  localparam int unsigned CL_MODEL_FAULT_VALLEY_LOAD = 7;
  localparam int unsigned CL_MODEL_FAULT_SOFT2_SENSE = 8;
  localparam int unsigned CL_MODEL_FAULT_SOFT3_SENSE = 9;
  localparam int unsigned CL_MODEL_FAULT_SOFT2_STAGE = 10;
  localparam int unsigned CL_MODEL_FAULT_SOFT3_STAGE = 11;
  localparam int unsigned CL_MODEL_FAULT_LIST = 12;
  localparam int unsigned CL_MODEL_FAULT_MEMBER_SENSE = 13;
  localparam int unsigned CL_MODEL_FAULT_MEMBER_STAGE = 14;
  localparam int unsigned CL_MODEL_FAULT_MEMBER_LOAD = 15;
  localparam int unsigned CL_MODEL_FAULT_OUT_WRITE = 16;
  localparam int unsigned CL_MODEL_FAULT_WORDS = 17;

  // Ladder result words besides the completion record
  localparam int unsigned CL_MODEL_INFO_PAYLOAD_WRITTEN = 0;
  localparam int unsigned CL_MODEL_INFO_HISTORY_WRITE = 1;
  localparam int unsigned CL_MODEL_INFO_HISTORY_ENTRY = 2;
  localparam int unsigned CL_MODEL_INFO_SENSES = 3;
  localparam int unsigned CL_MODEL_INFO_DECODES = 4;
  localparam int unsigned CL_MODEL_INFO_WORDS = 5;

  // Sense record words: role, die, block, page, page type, codeword, success
  localparam int unsigned CL_MODEL_SENSE_INFO_WORDS = 7;

  // Steps built in this RTL version (HARD, RETRY) and all steps
  localparam int unsigned CL_MODEL_STEPS_RTL = 32'h1F;
  localparam int unsigned CL_MODEL_STEPS_ALL = 32'h3F;

  // Register images: the retry table is page type, entry, level
  // (3 x 32 x 7 bytes), the LLR table die, page type, mode, soft index
  // (64 x 3 x 3 x 8 bytes)
  localparam int unsigned CL_MODEL_RETRY_TABLE_BYTES = 3 * 32 * 7;
  localparam int unsigned CL_MODEL_LLR_TABLE_BYTES = 64 * 3 * 3 * 8;

  /* verilator lint_on UNUSEDPARAM */

  typedef int unsigned cl_model_cfg_t[CL_MODEL_CFG_WORDS];
  typedef int unsigned cl_model_faults_t[CL_MODEL_FAULT_WORDS];
  typedef int unsigned cl_model_result_info_t[CL_MODEL_INFO_WORDS];
  typedef int unsigned cl_model_sense_info_t[CL_MODEL_SENSE_INFO_WORDS];
  typedef int unsigned cl_model_words_t[8];
  typedef byte cl_model_retry_table_t[CL_MODEL_RETRY_TABLE_BYTES];
  typedef byte cl_model_llr_table_t[CL_MODEL_LLR_TABLE_BYTES];

  // Circulant size of the C model build
  import "DPI-C" function int unsigned cl_dpi_z();

  // Code
  import "DPI-C" function int unsigned cl_dpi_crc32(
    input byte unsigned data  [],
    input int unsigned  length
  );
  import "DPI-C" function void cl_dpi_encode(
    input  byte unsigned payload [],
    output byte unsigned codeword[]
  );
  // Information bytes as given, so a wrong CRC or a set shortened bit can be encoded
  import "DPI-C" function void cl_dpi_encode_info(
    input byte unsigned info[],
    output byte unsigned codeword[]
  );
  import "DPI-C" function int cl_dpi_syndrome_weight(input byte unsigned codeword[]);

  // Scrambling, counts and LLRs
  import "DPI-C" function int unsigned cl_dpi_page_seed(
    input int unsigned die,
    input int unsigned block,
    input int unsigned page,
    input int unsigned page_type
  );
  import "DPI-C" function void cl_dpi_keystream(
    input int unsigned seed,
    input int unsigned codeword_index,
    output byte unsigned keystream[]
  );
  import "DPI-C" function int unsigned cl_dpi_zero_count(input byte unsigned raw[]);
  import "DPI-C" function int unsigned cl_dpi_ones_count(input byte unsigned raw[]);
  import "DPI-C" function void cl_dpi_llr_default(
    input int unsigned mode,
    output byte llr_values[]
  );
  // w1 is read in modes 1 and 2, w2 in mode 2 only
  import "DPI-C" function void cl_dpi_llr_map(
    input byte unsigned h[],
    input byte unsigned w1[],
    input byte unsigned w2[],
    input int unsigned mode,
    input byte llr_values[],
    input byte unsigned keystream[],
    output byte llr[]
  );

  // Decoder and cl_post
  import "DPI-C" function void cl_dpi_decode(
    input byte llr[],
    input int unsigned iter_limit,
    output byte unsigned hard[],
    output int unsigned iterations,
    output bit converged
  );
  // APP values in column order after one layer of one iteration (both
  // counted from 0); returns -1 when the decode stopped earlier
  import "DPI-C" function int cl_dpi_decode_snapshot(
    input byte llr[],
    input int unsigned iter_limit,
    input int unsigned iteration,
    input int unsigned layer,
    output byte app[]
  );
  import "DPI-C" function void cl_dpi_post_check(
    input byte unsigned hard[],
    input byte llr[],
    output bit syndrome_zero,
    output bit crc_ok,
    output bit shortened_ok,
    output int unsigned corrected
  );

  // Soft planes, valley search and XOR rebuild
  import "DPI-C" function void cl_dpi_soft_planes(
    input byte unsigned center[],
    input byte unsigned minus1[],
    input byte unsigned plus1[],
    input byte unsigned minus2[],
    input byte unsigned plus2[],
    output byte unsigned h[],
    output byte unsigned w1[],
    output byte unsigned w2[]
  );
  import "DPI-C" function int cl_dpi_valley_level(
    input int unsigned ones[],
    input int center,
    input int unsigned sweep_step
  );

  // XOR of count descrambled codewords held back to back in members, with the
  // codeword of an all-zero payload added when count is even
  import "DPI-C" function void cl_dpi_xor_rebuild(
    input  byte unsigned members[],
    input  int unsigned  count,
    output byte unsigned target []
  );

  // NAND model
  import "DPI-C" function chandle cl_dpi_nand_create(input longint unsigned seed);
  import "DPI-C" function void cl_dpi_nand_free(input chandle handle);
  // Scales the state sigmas for a raw BER at zero offsets; page type 3 takes
  // the mean of the three pages. Returns the scale, negative on failure.
  import "DPI-C" function real cl_dpi_nand_calibrate(
    input chandle handle,
    input real target_ber,
    input int unsigned page_type
  );
  import "DPI-C" function void cl_dpi_nand_set_condition(
    input chandle handle,
    input real retention_mv,
    input real disturb_mv,
    input real read_noise_mv
  );
  import "DPI-C" function int cl_dpi_nand_set_stress(
    input chandle handle,
    input int unsigned die,
    input int unsigned block,
    input int unsigned page,
    input real retention_mv,
    input real disturb_mv
  );
  import "DPI-C" function real cl_dpi_nand_raw_ber(
    input chandle handle,
    input int unsigned page_type,
    input byte offsets[]
  );
  // Each page holds four scrambled codewords
  import "DPI-C" function int cl_dpi_nand_program(
    input chandle handle,
    input int unsigned die,
    input int unsigned block,
    input int unsigned page,
    input byte unsigned lower[],
    input byte unsigned middle[],
    input byte unsigned upper[]
  );
  import "DPI-C" function int cl_dpi_nand_program_codeword(
    input chandle handle,
    input int unsigned die,
    input int unsigned block,
    input int unsigned page,
    input int unsigned page_type,
    input int unsigned codeword,
    input byte unsigned data[]
  );
  import "DPI-C" function int cl_dpi_nand_erase(
    input chandle handle,
    input int unsigned die,
    input int unsigned block,
    input int unsigned page
  );
  import "DPI-C" function int cl_dpi_nand_sense(
    input chandle handle,
    input int unsigned die,
    input int unsigned block,
    input int unsigned page,
    input int unsigned page_type,
    input int unsigned codeword,
    input byte offsets[],
    output byte unsigned data[]
  );

  // Ladder model. members holds two words per stripe member (descriptor
  // words 1 and 2); pass a two-word array when XOR does not run. cpl
  // receives the completion words with the job context field zero.
  // Returns -1 when an argument is out of range.
  import "DPI-C" function void cl_dpi_ladder_default_cfg(output int unsigned cfg[]);
  import "DPI-C" function int cl_dpi_ladder_run(
    input int unsigned desc[],
    input int unsigned cfg[],
    input byte retry_table[],
    input byte llr_table[],
    input byte unsigned hard_input[],
    input int unsigned members[],
    input chandle handle,
    input int unsigned faults[],
    output int unsigned cpl[],
    output byte unsigned payload[],
    output int unsigned info[]
  );
  // Sense n of the last run, in issue order
  import "DPI-C" function int cl_dpi_ladder_sense(
    input int unsigned index,
    output int unsigned info[],
    output byte offsets[]
  );

endpackage
