// Top-level testbench types, random source and check counters
package cl_tb_pkg;

  import cl_pkg::*;
  import cl_code_pkg::*;

  import cl_reg_pkg::*;

  // DPI functions of cl_tb_dpi.c
  import "DPI-C" function int cl_tb_model_z();
  import "DPI-C" function int cl_tb_result_fields();
  import "DPI-C" function int unsigned cl_tb_crc32(
    input byte unsigned data[],
    input int length
  );
  import "DPI-C" function int cl_tb_nand_setup(
    input longint seed,
    input real raw_ber
  );
  import "DPI-C" function int cl_tb_payload(
    input int die,
    input int block,
    input int page,
    input int page_type,
    input int codeword,
    output byte unsigned payload[]
  );
  import "DPI-C" function int cl_tb_program(
    input int die,
    input int block,
    input int page,
    input int kinds[],
    input real retention_mv,
    input real disturb_mv
  );
  import "DPI-C" function int cl_tb_sense_read(
    input int die,
    input int block,
    input int page,
    input int page_type,
    input int codeword,
    input byte offsets[],
    output byte unsigned data[]
  );
  import "DPI-C" function int cl_tb_read_errors(
    input int  die,
    input int  block,
    input int  page,
    input int  page_type,
    input int  codeword,
    input byte offsets  []
  );
  import "DPI-C" function int cl_tb_best_offsets(
    input int die,
    input int block,
    input int page,
    input int page_type,
    input int codeword,
    input int range,
    input int step,
    output byte best[]
  );
  import "DPI-C" function int cl_tb_program_parity(
    input int die,
    input int block,
    input int page,
    input int page_type,
    input int codeword,
    input int data_addrs[],
    input int count
  );
  import "DPI-C" function int cl_tb_ladder(
    input int unsigned desc_words[],
    input int iter_limit,
    input int retry_limit,
    input int retry_lengths[],
    input int erased_threshold,
    input int soft_step,
    input int sweep_step,
    input int history_entry,
    input int history_built,
    input int xor_built,
    input byte retry_table[],
    input byte llr_table[],
    input byte unsigned hard_input[],
    input int hard_load_error,
    input longint sense_fail,
    input longint stage_error,
    input longint load_error,
    input int out_write_error,
    input int extra[],
    output int result_fields[],
    output byte unsigned payload[],
    output byte sense_offsets[],
    output byte unsigned sense_roles[]
  );

  // Result vector of cl_tb_ladder
  localparam int RES_STATUS = 0;
  localparam int RES_LAST_STEP = 1;
  localparam int RES_REASON = 2;
  localparam int RES_ITERATIONS = 3;
  localparam int RES_ITERATIONS_TOTAL = 4;
  localparam int RES_MISCORRECTIONS = 5;
  localparam int RES_CORRECTED = 6;
  localparam int RES_RETRY_READS = 7;
  localparam int RES_DISPARITY = 8;
  localparam int RES_OFFSET0 = 9;
  localparam int RES_RETRY_ENTRY = 16;
  localparam int RES_RESTARTS = 17;
  localparam int RES_HISTORY_WRITE = 18;
  localparam int RES_HISTORY_ENTRY = 19;
  localparam int RES_PAYLOAD_WRITTEN = 20;
  localparam int RES_DECODES = 21;
  localparam int RES_SENSES = 22;
  localparam int RES_VALLEY_SEARCHED = 23;
  localparam int RES_VALLEY_CENTER0 = 24;
  localparam int RES_VALLEY_BEST0 = 31;
  localparam int RES_STEP_DECODES0 = 38;
  localparam int RES_MEM_UNCORRECTED = 44;
  localparam int RES_DECODES_STOPPED = 45;
  localparam int RES_FIELDS = 46;

  // Further model inputs of cl_tb_ladder
  localparam int X_RESTART_LIMIT = 0;
  localparam int X_LIST_ERROR = 1;
  localparam int X_MEMBER_SENSE_FAIL = 2;
  localparam int X_MEMBER_STAGE_ERROR = 3;
  localparam int X_MEMBER_LOAD_ERROR = 4;
  localparam int X_MEM_EVENTS = 5;
  localparam int X_MEM_DECODE = 6;
  localparam int X_MEM_KIND = 7;
  localparam int X_MEM_STOP_ITERATIONS = 8;
  localparam int X_ABORT_AT = 9;
  localparam int X_ABORT_INDEX = 10;
  localparam int X_ABORT_STATUS = 11;
  localparam int X_MEMBERS = 12;
  localparam int X_MEMBER0 = 13;
  localparam int X_WORDS = X_MEMBER0 + 5 * CL_XOR_MEMBERS_MAX;

  // Kinds of injected double-bit errors and abort points, as in cl_ladder.h
  localparam int MEM_FAULT_DECODE = 0;
  localparam int MEM_FAULT_OUT = 1;
  localparam int MEM_FAULT_SOFT = 2;
  localparam int MEM_FAULT_XOR = 3;
  localparam int ABORT_NONE = 0;
  localparam int ABORT_AT_SENSE = 1;
  localparam int ABORT_AT_DECODE = 2;

  // Registers of the contract, by offset
  localparam logic [15:0] REG_RELEASE = 16'h001C;
  localparam logic [15:0] REG_ABORT = 16'h0060;
  localparam logic [15:0] REG_ERR_INJECT = 16'h0064;
  localparam logic [15:0] REG_TIMEOUTS = 16'h0098;
  localparam logic [15:0] REG_ABORTS = 16'h009C;
  localparam logic [15:0] REG_CORRECTED_BITS = 16'h00A8;
  localparam logic [15:0] REG_RESTARTS = 16'h00AC;
  localparam logic [15:0] REG_DELIVERED_STEP = 16'h0100;
  localparam logic [15:0] REG_MEM_CORRECTED = 16'h00C0;
  localparam logic [15:0] REG_MEM_UNCORRECTED = 16'h00E0;

  // Senses the ladder model reports per job
  localparam int SENSES_MAX = 128;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Sizes in bytes and beats
  localparam int unsigned CW_BYTES = CL_CW_BYTES;
  localparam int unsigned PAYLOAD_BYTES = CL_PAYLOAD_BYTES;
  localparam int unsigned JOB_STAGING_BYTES = CL_SLOTS_PER_JOB * CL_CW_BYTES;
  localparam int unsigned STAGING_BYTES = CL_JOBS * JOB_STAGING_BYTES;
  localparam int unsigned RING_ENTRIES = 64;

  localparam int unsigned STEP_HARD = 0;
  localparam int unsigned STEP_RETRY = 1;
  localparam int unsigned STEP_VALLEY = 2;
  localparam int unsigned STEP_SOFT2 = 3;
  localparam int unsigned STEP_SOFT3 = 4;
  localparam int unsigned STEP_XOR = 5;

  // Sense response faults
  typedef enum int {
    SENSE_GOOD,
    SENSE_FAIL_FIRST,
    SENSE_FAIL_MID,
    SENSE_FAIL_LAST,
    SENSE_SHORT,
    SENSE_LONG,
    SENSE_WITHHOLD,
    SENSE_DUPLICATE
  } sense_fault_e;

  // Codeword content of a programmed address
  typedef enum int {
    CW_NORMAL  = 0,
    CW_BAD_CRC = 1,
    CW_ERASED  = 2
  } cw_kind_e;

  // NAND address of one codeword
  typedef struct packed {
    logic [5:0]  die;
    logic [15:0] block;
    logic [11:0] page;
    logic [1:0]  page_type;
    logic [1:0]  codeword;
  } nand_addr_t;


  // One sense request as the channel model saw it; serial numbers the requests of the run
  typedef struct {
    longint unsigned cycle;
    cl_sense_req_t   req;
    nand_addr_t      address;
    int              index;
    int              serial;
    sense_fault_e    fault;
    bit              answered;
  } sense_request_t;

  // End of one response on the sense stream; request is -1 for an unknown or stale tag
  typedef struct {
    realtime          at;
    cl_tag_t          tag;
    int               request;
    bit               stale;
    cl_sense_status_e status;
    int               beats;
  } response_end_t;

  // One AXI burst at the buffer model
  typedef struct {
    bit              write;
    int              id;
    longint unsigned addr;
    int              len;
    bit              fail;
    bit              decerr;
    int              fail_beat;
    int              beat;
    longint unsigned due;
    longint unsigned start;
  } axi_burst_t;


  // Checks and failures
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  int unsigned fail_print_limit = 200;
  bit verbose = 1'b0;
  // End the run at the first failed check (planted-fault runs)
  bit fail_fast = 1'b0;

  // Bodies live in a class so they are compiled once
  class tb_report;
    static function void fail(string message);
      checks_failed++;
      if (checks_failed <= fail_print_limit) $display("%0t FAIL %s", $time, message);
      if (fail_fast) $fatal(1, "first failed check: %s", message);
    endfunction

    static function bit check(bit condition, string message);
      if (condition) checks_passed++;
      else fail(message);
      return condition;
    endfunction

    static function bit check_eq(longint seen, longint expected, string what);
      if (seen == expected) begin
        checks_passed++;
        return 1'b1;
      end
      fail($sformatf(
           "%s: expected %0d (0x%0h), seen %0d (0x%0h)", what, expected, expected, seen, seen));
      return 1'b0;
    endfunction
  endclass

  function automatic void tb_fail(string message);
    tb_report::fail(message);
  endfunction

  function automatic bit tb_check(bit condition, string message);
    return tb_report::check(condition, message);
  endfunction

  function automatic bit tb_check_eq(longint seen, longint expected, string what);
    return tb_report::check_eq(seen, expected, what);
  endfunction

  function automatic void tb_note(string message);
    if (verbose) $display("%0t %s", $time, message);
  endfunction

  // Seeded generator (splitmix64), one per model so their streams do not interact
  class tb_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    // Uniform in lo..hi inclusive
    function int range(int lo, int hi);
      longint unsigned span;
      if (hi <= lo) return lo;
      span = longint'(hi) - longint'(lo) + 1;
      return lo + int'(next64() % span);
    endfunction

    function bit chance(int percent);
      if (percent >= 100) return 1'b1;
      if (percent <= 0) return 1'b0;
      return (next64() % 100) < longint'(percent);
    endfunction
  endclass

  // Address keys
  function automatic longint unsigned addr_key(nand_addr_t address);
    return longint'(address);
  endfunction

  function automatic int unsigned history_index(logic [15:0] block, logic [1:0] page_type);
    return 3 * int'(block[11:4]) + int'(page_type);
  endfunction

  function automatic logic [15:0] retry_addr(int page_type, int entry, int word);
    return CL_REG_RETRY_TABLE + 16'(256 * page_type + 8 * entry + 4 * word);
  endfunction

  function automatic logic [15:0] llr_addr(int die, int page_type, int mode);
    return CL_REG_LLR_TABLE + 16'(4 * ((3 * die + page_type) * 3 + mode));
  endfunction

  function automatic logic [15:0] history_addr(int group, int page_type);
    return CL_REG_HISTORY + 16'(4 * (3 * group + page_type));
  endfunction

  function automatic logic [31:0] llr_word(int table_values[8]);
    logic [31:0] word;
    word = '0;
    for (int i = 0; i < 8; i++) word[4*i+:4] = 4'(table_values[i]);
    return word;
  endfunction


  // Register accesses, queued for the AXI4-Lite driver. The API is a class so that its
  // bodies are compiled once instead of at every call site.
  typedef struct {
    int unsigned ticket;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          no_delay;
    bit          check_resp;
    logic [1:0]  expected_resp;
    logic [31:0] expected_data;
    logic [31:0] mask;
    string       what;
  } axil_request_t;

  axil_request_t axil_queue[$];
  int unsigned axil_next_ticket = 0;
  int unsigned axil_served = 0;
  logic [31:0] axil_result_data[int unsigned];
  logic [1:0] axil_result_resp[int unsigned];
  bit axil_result_ok[int unsigned];

  class regbus;
    static function axil_request_t make(bit write, logic [15:0] addr, logic [31:0] data,
                                        logic [3:0] strb);
      axil_request_t request;
      request.ticket = 0;
      request.write = write;
      request.addr = addr;
      request.data = data;
      request.strb = strb;
      request.no_delay = 1'b0;
      request.check_resp = 1'b1;
      request.expected_resp = RESP_OKAY;
      request.expected_data = '0;
      request.mask = '0;
      request.what = "";
      return request;
    endfunction

    // Checks of a served access against what the caller asked for
    static function void check(axil_request_t request);
      logic [ 1:0] resp;
      logic [31:0] data;
      if (!axil_result_ok[request.ticket]) return;
      resp = axil_result_resp[request.ticket];
      data = axil_result_data[request.ticket];
      if (request.check_resp) begin
        void'(tb_check(
            resp == request.expected_resp,
            $sformatf(
                "%s 0x%04h: %s %0d, expected %0d",
                request.write ? "write" : "read",
                request.addr,
                request.write ? "bresp" : "rresp",
                resp,
                request.expected_resp)
        ));
      end
      if (request.mask != '0 && resp == RESP_OKAY) begin
        void'(tb_check(
            (data & request.mask) == (request.expected_data & request.mask),
            $sformatf(
                "%s (0x%04h): expected 0x%08h, seen 0x%08h (mask 0x%08h)",
                request.what,
                request.addr,
                request.expected_data,
                data,
                request.mask)
        ));
      end
    endfunction

    // Queue an access and wait for its result
    static task automatic access (input axil_request_t request, output logic [31:0] data_out,
                                  output logic [1:0] resp, output bit ok);
      int unsigned ticket;
      ticket = axil_next_ticket++;
      request.ticket = ticket;
      axil_queue.push_back(request);
      wait (axil_served > ticket);
      data_out = axil_result_data[ticket];
      resp = axil_result_resp[ticket];
      ok = axil_result_ok[ticket];
      axil_result_data.delete(ticket);
      axil_result_resp.delete(ticket);
      axil_result_ok.delete(ticket);
    endtask

    static task automatic write_raw(input logic [15:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb, input bit no_delay,
                                    output logic [1:0] resp, output bit ok);
      axil_request_t request;
      logic [31:0] unused;
      request = make(1'b1, addr, data, strb);
      request.no_delay = no_delay;
      request.check_resp = 1'b0;
      access (request, unused, resp, ok);
    endtask

    static task automatic read_raw(input logic [15:0] addr, input bit no_delay,
                                   output logic [31:0] data, output logic [1:0] resp,
                                   output bit ok);
      axil_request_t request;
      request = make(1'b0, addr, '0, 4'h0);
      request.no_delay = no_delay;
      request.check_resp = 1'b0;
      access (request, data, resp, ok);
    endtask

    static task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                                       input logic [3:0] strb, input logic [1:0] expected);
      axil_request_t request;
      logic [31:0] unused_data;
      logic [1:0] unused_resp;
      bit unused_ok;
      request = make(1'b1, addr, data, strb);
      request.expected_resp = expected;
      access (request, unused_data, unused_resp, unused_ok);
    endtask

    static task automatic write(input logic [15:0] addr, input logic [31:0] data);
      write_expect(addr, data, 4'hF, RESP_OKAY);
    endtask

    static task automatic read_expect(input logic [15:0] addr, output logic [31:0] data,
                                      input logic [1:0] expected);
      axil_request_t request;
      logic [1:0] unused_resp;
      bit unused_ok;
      request = make(1'b0, addr, '0, 4'h0);
      request.expected_resp = expected;
      access (request, data, unused_resp, unused_ok);
    endtask

    static task automatic read(input logic [15:0] addr, output logic [31:0] data);
      read_expect(addr, data, RESP_OKAY);
    endtask

    static task automatic read_check(input logic [15:0] addr, input logic [31:0] expected,
                                     input logic [31:0] mask, input string what);
      axil_request_t request;
      logic [31:0] unused_data;
      logic [1:0] unused_resp;
      bit unused_ok;
      request = make(1'b0, addr, '0, 4'h0);
      request.expected_data = expected;
      request.mask = mask;
      request.what = what;
      access (request, unused_data, unused_resp, unused_ok);
    endtask
  endclass

  function automatic string status_name(int unsigned status);
    case (status)
      0: return "DELIVERED";
      1: return "UNCORRECTABLE";
      2: return "ERASED";
      3: return "BAD_DESCRIPTOR";
      4: return "TIMEOUT";
      5: return "ABORTED";
      6: return "DELIVERY_ERROR";
      default: return $sformatf("status%0d", status);
    endcase
  endfunction

  // One job from descriptor to completion
  class tb_job;
    int                     index;
    logic            [15:0] tag;
    logic            [31:0] words               [                     8];
    int unsigned            desc_words          [                     8];
    nand_addr_t             address;
    cw_kind_e               kind;
    bit                     aged;
    logic            [31:0] hard_addr;
    logic            [31:0] out_addr;
    int                     history_start;
    int                     group_slot;

    // Injected faults; bit n of a mask is the job's n-th sense
    bit                     hard_load_error;
    bit              [63:0] sense_fail_mask;
    bit              [63:0] stage_error_mask;
    bit              [63:0] load_error_mask;
    bit                     out_write_error;
    sense_fault_e           sense_faults        [                     $];

    // XOR stripe: member addresses in list order and their faults by member index
    logic            [31:0] list_addr;
    nand_addr_t             members             [                     $];
    bit                     list_error;
    bit              [31:0] member_sense_fail;
    bit              [31:0] member_stage_error;
    bit              [31:0] member_load_error;
    bit              [31:0] member_seen;

    // Double-bit errors and abort point given to the model
    int                     mem_events;
    int                     mem_decode;
    int                     mem_kind;
    int                     mem_stop_iterations;
    int                     mem_target;
    // Memory of a second double-bit flip of the random mix in the same decode, or -1
    int                     mem_target2;
    // Memories of every open flip that explains the job's restarts as well as the one taken,
    // when they are not all the same memory
    bit              [ 7:0] mem_choices;
    int                     abort_at;
    int                     abort_index;
    int                     abort_status;

    // Fields whose value depends on timing the model cannot know: an aborted job is
    // checked for status, step, reason, restarts and miscorrections, and a restarted
    // one may add up to total_slack iterations to its total
    bit                     aborted_check;
    int                     total_slack;
    // Stopped at a known point of a race, so every field is the stopped run's
    bit                     stop_fields;

    // An abort or expiry racing the job's end: the completion may show either the stop
    // (result) or the run without it (alt_result); race_any_stop accepts TIMEOUT and ABORTED
    bit                     race;
    bit                     race_any_stop;
    bit                     race_stopped;
    bit                     race_loose;
    // Members are sensed ahead of their decodes, so a step that fails part way may have
    // sensed members the model never reaches
    bit                     members_ahead;
    int                     alt_result          [            RES_FIELDS];
    int                     completed_ctx;
    longint unsigned        load_cycle;
    longint unsigned        stage_cycle;

    // Expectations
    int                     result              [            RES_FIELDS];
    byte unsigned           payload             [         PAYLOAD_BYTES];
    byte unsigned           original            [         PAYLOAD_BYTES];
    byte                    sense_offsets       [SENSES_MAX * CL_LEVELS];
    byte unsigned           sense_roles         [            SENSES_MAX];

    // Observations
    bit                     submitted;
    bit                     completed;
    bit                     abandoned;
    int                     ctx_index;
    int                     generation;
    int                     senses_seen;
    byte                    first_offsets       [             CL_LEVELS];
    int                     out_beats;
    longint unsigned        submit_cycle;
    longint unsigned        done_cycle;

    function new(int job_index);
      index = job_index;
      ctx_index = -1;
      generation = -1;
      group_slot = -1;
      kind = CW_NORMAL;
      sense_fail_mask = 0;
      stage_error_mask = 0;
      load_error_mask = 0;
      list_addr = '0;
      list_error = 1'b0;
      member_sense_fail = '0;
      member_stage_error = '0;
      member_load_error = '0;
      member_seen = '0;
      mem_events = 0;
      mem_decode = 0;
      mem_kind = 0;
      mem_stop_iterations = 0;
      mem_target = 0;
      mem_target2 = -1;
      mem_choices = '0;
      abort_at = 0;
      abort_index = 0;
      abort_status = 0;
      aborted_check = 1'b0;
      stop_fields = 1'b0;
      total_slack = 0;
      race = 1'b0;
      race_any_stop = 1'b0;
      race_stopped = 1'b0;
      race_loose = 1'b0;
      members_ahead = 1'b0;
      load_cycle = 0;
      stage_cycle = 0;
    endfunction

    function bit delivered();
      return result[RES_STATUS] == int'(CL_STATUS_DELIVERED);
    endfunction

    function string describe();
      return $sformatf(
          "job %0d tag 0x%04h (die %0d block %0d page %0d type %0d cw %0d, steps %06b)",
          index,
          tag,
          address.die,
          address.block,
          address.page,
          address.page_type,
          address.codeword,
          words[0][21:16]
      );
    endfunction
  endclass

  // One error log entry a test expects. Bits outside mask are not shown at the ports. An
  // entry with a job takes its job field from the job's completion, and its generation from
  // the job's sense tags when it had any.
  class tb_log_entry;
    cl_log_t value;
    cl_log_t mask;
    tb_job   job;
    string   what;

    function new(cl_log_t entry_value, cl_log_t entry_mask, tb_job entry_job, string entry_what);
      value = entry_value;
      mask = entry_mask;
      job = entry_job;
      what = entry_what;
    endfunction

    function cl_log_t wanted();
      cl_log_t result;
      result = value;
      if (job != null) begin
        result.job = cl_job_t'(job.completed_ctx);
        if (job.generation >= 0) result.gen = cl_gen_t'(job.generation);
      end
      return result;
    endfunction

    function cl_log_t compared();
      cl_log_t result;
      result = mask;
      if (job != null) begin
        result.job = '1;
        result.gen = (job.generation >= 0) ? '1 : '0;
      end
      return result;
    endfunction

    function bit accepts(logic [31:0] data);
      if (!data[31] || (job != null && !job.completed)) return 1'b0;
      return ((data[30:0] ^ wanted()) & compared()) == '0;
    endfunction

    function string describe();
      cl_log_t want;
      cl_log_t care;
      want = wanted();
      care = compared();
      return $sformatf("%s (code %0d job %s gen %s info 0x%05h mask 0x%05h)", what, want.code,
                       care.job == '0 ? "any" : $sformatf("%0d", want.job),
                       care.gen == '0 ? "any" : $sformatf("%0d", want.gen), want.info, care.info);
    endfunction
  endclass

  // A creation or launch request for the job process of cl_tb_top
  class tb_service;
    bit         launch;
    tb_job      job;
    nand_addr_t address;
    int         step_mask;
    cw_kind_e   kind;
    bit         aged;
    real        retention_mv;
    real        disturb_mv;
  endclass

endpackage
