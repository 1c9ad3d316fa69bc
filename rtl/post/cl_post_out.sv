// Data out, member readout and results of cl_post
//
// Decided codewords wait here in arrival order. A codeword that passed and is
// marked for delivery is read out of its buffer and written to its output
// address, one request of at most 16 beats at a time, and a request is made
// only once all of its beats have been read and checked. A stripe member with
// a zero syndrome is read out to cl_xor instead. A double-bit error in the
// readout stops both before the next request or beat, and the result waits
// for every request already made. Any other codeword reports its result
// straight away, and a dropped one leaves without a result.
`include "cl_assert.svh"

module cl_post_out
  import cl_pkg::*, cl_code_pkg::*;
#(
    localparam int unsigned BurstBeats = 16,
    localparam int unsigned BurstColumns = BurstBeats * CL_AXI_DATA_BITS / CL_Z,
    parameter int unsigned QUEUE_COLUMNS = BurstColumns + BurstColumns / 2,
    localparam int unsigned Buffers = 2,
    localparam int unsigned BufferBits = $clog2(Buffers),
    localparam int unsigned CountBits = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Columns into the buffers
    input  logic                              column_valid_i,
    input  logic             [BufferBits-1:0] column_buffer_i,
    input  cl_column_t                        column_index_i,
    input  logic             [      CL_Z-1:0] column_data_i,
    // Decided codewords
    input  logic                              record_valid_i,
    input  logic             [BufferBits-1:0] record_buffer_i,
    input  cl_dec_head_t                      record_head_i,
    input  logic                              record_banked_i,
    input  cl_post_outcome_e                  record_outcome_i,
    input  logic                              record_internal_i,
    input  logic                              record_shortened_i,
    input  logic             [ CountBits-1:0] record_corrected_i,
    input  logic             [   Buffers-1:0] dropped_i,
    output logic                              buffer_free_valid_o,
    output logic             [BufferBits-1:0] buffer_free_o,
    // Bank release, once the codeword is no longer needed for a restart
    output logic                              bank_release_valid_o,
    output cl_bank_t                          bank_release_o,
    // Results
    output logic                              post_result_valid_o,
    input  logic                              post_result_ready_i,
    output cl_post_result_t                   post_result_o,
    // Stripe members to cl_xor
    output logic                              xor_beat_valid_o,
    input  logic                              xor_beat_ready_i,
    output cl_xor_beat_t                      xor_beat_o,
    // Data out through the write client
    output logic                              wr_req_valid_o,
    input  logic                              wr_req_ready_i,
    output cl_axi_req_t                       wr_req_o,
    output logic                              wr_data_valid_o,
    input  logic                              wr_data_ready_i,
    output cl_beat_t                          wr_data_o,
    input  logic                              wr_resp_valid_i,
    output logic                              wr_resp_ready_o,
    input  logic                              wr_resp_error_i,
    // Error injection and memory events
    input  cl_inject_t                        inject_i,
    output logic                              inject_done_o,
    output cl_mem_events_t                    mem_corrected_o,
    output cl_mem_events_t                    mem_uncorrected_o,
    // Events
    output logic                              miscorrection_o,
    output logic                              log_valid_o,
    input  logic                              log_ready_i,
    output cl_log_t                           log_o
);

  localparam int unsigned BeatsPerColumn = CL_Z / CL_AXI_DATA_BITS;
  localparam int unsigned PartBits = (BeatsPerColumn > 1) ? $clog2(BeatsPerColumn) : 1;
  localparam int unsigned BurstShift = $clog2(BurstBeats * CL_AXI_STRB_BITS);
  localparam int unsigned QueueBits = $clog2(QUEUE_COLUMNS + 1);
  localparam int unsigned Requests = (CL_PAYLOAD_BEATS + BurstBeats - 1) / BurstBeats;
  localparam int unsigned LastRequestBeats = CL_PAYLOAD_BEATS - (Requests - 1) * BurstBeats;
  localparam int unsigned RequestBits = $clog2(Requests + 1);
  localparam int unsigned BeatCountBits = QueueBits + PartBits;
  localparam int unsigned ResponseBits = RequestBits;
  localparam int unsigned LogDepth = 2;
  localparam int unsigned LogInfoBits = 17;

  typedef struct packed {
    logic [BufferBits-1:0] buffer;
    cl_dec_head_t          head;
    logic                  banked;
    cl_post_outcome_e      outcome;
    logic                  internal;
    logic                  shortened;
    logic [CountBits-1:0]  corrected;
  } record_t;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_DATA,
    OUT_MEMBER,
    OUT_RESULT,
    OUT_DROP
  } out_state_e;

  // Decided codewords
  record_t                         record_push;
  record_t                         record;
  logic                            record_push_ready;
  logic                            record_present;
  logic                            record_pop;
  logic    [$clog2(Buffers+1)-1:0] record_count_unused;

  assign record_push.buffer = record_buffer_i;
  assign record_push.head = record_head_i;
  assign record_push.banked = record_banked_i;
  assign record_push.outcome = record_outcome_i;
  assign record_push.internal = record_internal_i;
  assign record_push.shortened = record_shortened_i;
  assign record_push.corrected = record_corrected_i;

  cl_fifo #(
      .T    (record_t),
      .DEPTH(Buffers)
  ) u_record_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(record_valid_i),
      .push_ready_o(record_push_ready),
      .push_data_i (record_push),
      .pop_valid_o (record_present),
      .pop_ready_i (record_pop),
      .pop_data_o  (record),
      .count_o     (record_count_unused)
  );

  // Buffers and readout
  logic                       read_clear;
  logic                       read_enable;
  cl_column_t                 read_limit;
  logic                       read_idle;
  logic                       read_done;
  logic                       read_error;
  logic                       queue_valid;
  logic                       queue_pop;
  logic       [     CL_Z-1:0] queue_data;
  logic       [QueueBits-1:0] queue_count;

  cl_post_buffer #(
      .QUEUE_COLUMNS(QUEUE_COLUMNS)
  ) u_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .write_valid_i    (column_valid_i),
      .write_buffer_i   (column_buffer_i),
      .write_column_i   (column_index_i),
      .write_data_i     (column_data_i),
      .inject_i         (inject_i),
      .inject_done_o    (inject_done_o),
      .mem_corrected_o  (mem_corrected_o),
      .mem_uncorrected_o(mem_uncorrected_o),
      .read_clear_i     (read_clear),
      .read_enable_i    (read_enable),
      .read_buffer_i    (record.buffer),
      .read_limit_i     (read_limit),
      .read_idle_o      (read_idle),
      .read_done_o      (read_done),
      .read_error_o     (read_error),
      .queue_valid_o    (queue_valid),
      .queue_pop_i      (queue_pop),
      .queue_data_o     (queue_data),
      .queue_count_o    (queue_count)
  );

  // Sequencing of one record
  out_state_e       state_q;
  out_state_e       state_d;
  logic             dropped;
  logic             write_out;
  logic             halted;
  logic             result_taken;
  logic             data_finished;
  logic             member_finished;
  cl_post_outcome_e outcome_q;
  cl_mem_e          mem_q;
  logic             response_error_q;

  assign dropped = record_present && dropped_i[record.buffer];
  assign write_out = (record.outcome == CL_POST_DELIVERED) && record.head.ctx.deliver;
  assign halted = dropped || read_error;
  assign result_taken = post_result_valid_o && post_result_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      OUT_IDLE: begin
        if (record_present) begin
          if (dropped) begin
            state_d = OUT_DROP;
          end else if (write_out) begin
            state_d = OUT_DATA;
          end else if (record.outcome == CL_POST_ACCUMULATED) begin
            state_d = OUT_MEMBER;
          end else begin
            state_d = OUT_RESULT;
          end
        end
      end
      OUT_DATA: if (data_finished) state_d = dropped ? OUT_DROP : OUT_RESULT;
      OUT_MEMBER: if (member_finished) state_d = dropped ? OUT_DROP : OUT_RESULT;
      OUT_RESULT: begin
        if (result_taken) begin
          state_d = OUT_IDLE;
        end else if (dropped && !post_result_valid_o) begin
          state_d = OUT_DROP;
        end
      end
      OUT_DROP: state_d = OUT_IDLE;
      default: state_d = OUT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OUT_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign read_clear = (state_q == OUT_IDLE);
  assign read_enable = ((state_q == OUT_DATA) || (state_q == OUT_MEMBER)) && !dropped;
  assign read_limit  = (state_q == OUT_MEMBER) ? cl_column_t'(CL_COLUMNS)
                                               : cl_column_t'(CL_PAYLOAD_COLUMNS);

  // Data out requests. A request is raised only for beats that are in the
  // queue and not yet promised to an earlier request, and it stays up until
  // taken even if the record is halted meanwhile, because its data is good.
  logic                             req_valid_q;
  logic [CL_AXI_REQ_BEATS_BITS-1:0] req_beats_q;
  logic [     CL_AXI_ADDR_BITS-1:0] req_addr_q;
  logic [          RequestBits-1:0] requests_q;
  logic [        BeatCountBits-1:0] owed_q;
  logic [         ResponseBits-1:0] responses_q;
  logic [        BeatCountBits-1:0] held_beats;
  logic [        BeatCountBits-1:0] spare_beats;
  logic [        BeatCountBits-1:0] next_beats;
  logic                             req_raise;
  logic                             req_taken;
  logic                             beat_taken;
  logic                             resp_taken;
  logic [             PartBits-1:0] part_q;
  logic                             part_last;

  assign part_last = (part_q == PartBits'(BeatsPerColumn - 1));
  assign held_beats = BeatCountBits'(queue_count) * BeatCountBits'(BeatsPerColumn)
                    - BeatCountBits'(part_q);
  assign spare_beats = held_beats - owed_q - (req_valid_q ? BeatCountBits'(req_beats_q) : '0);
  assign next_beats = (requests_q == RequestBits'(Requests - 1)) ? BeatCountBits'(LastRequestBeats)
                                                                   : BeatCountBits'(BurstBeats);
  assign req_raise = (state_q == OUT_DATA) && !halted && !req_valid_q
                   && (requests_q != RequestBits'(Requests)) && (spare_beats >= next_beats);
  assign req_taken = wr_req_valid_o && wr_req_ready_i;
  assign beat_taken = wr_data_valid_o && wr_data_ready_i;
  assign resp_taken = wr_resp_valid_i && wr_resp_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      requests_q <= '0;
      owed_q <= '0;
      responses_q <= '0;
      part_q <= '0;
      response_error_q <= 1'b0;
    end else if (state_q == OUT_IDLE) begin
      req_valid_q <= 1'b0;
      requests_q <= '0;
      owed_q <= '0;
      responses_q <= '0;
      part_q <= '0;
      response_error_q <= 1'b0;
    end else begin
      if (req_raise) begin
        req_valid_q <= 1'b1;
        requests_q  <= requests_q + 1'b1;
      end else if (req_taken) begin
        req_valid_q <= 1'b0;
      end
      owed_q <= owed_q + (req_taken ? BeatCountBits'(req_beats_q) : '0)
              - BeatCountBits'(beat_taken);
      responses_q <= responses_q + ResponseBits'(req_taken) - ResponseBits'(resp_taken);
      if (beat_taken) part_q <= part_last ? '0 : part_q + 1'b1;
      if (resp_taken && wr_resp_error_i) response_error_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_raise) begin
      req_beats_q <= CL_AXI_REQ_BEATS_BITS'(next_beats);
      req_addr_q  <= record.head.ctx.out_addr + (CL_AXI_ADDR_BITS'(requests_q) << BurstShift);
    end
  end

  assign wr_req_valid_o  = req_valid_q;
  assign wr_req_o.addr   = req_addr_q;
  assign wr_req_o.beats  = req_beats_q;
  assign wr_data_valid_o = (state_q == OUT_DATA) && (owed_q != '0);
  assign wr_resp_ready_o = (state_q == OUT_DATA) && (responses_q != '0);

  always_comb begin
    wr_data_o = queue_data[CL_AXI_DATA_BITS-1:0];
    for (int unsigned p = 0; p < BeatsPerColumn; p++) begin
      if (part_q == PartBits'(p)) wr_data_o = queue_data[p*CL_AXI_DATA_BITS+:CL_AXI_DATA_BITS];
    end
  end

  // Data out ends with every request made, or halted, once the beats and
  // responses of the requests made are through and no read is in flight
  assign data_finished = (state_q == OUT_DATA) && !req_valid_q && (owed_q == '0)
                       && (responses_q == '0) && read_idle
                       && (halted || (requests_q == RequestBits'(Requests)));

  // Member readout, one column per beat
  logic         member_valid_q;
  cl_xor_beat_t member_beat_q;
  cl_column_t   member_column_q;
  logic         member_last_q;
  logic         member_error_q;
  logic         member_load;
  logic         member_taken;
  logic         member_bad;

  assign member_taken = xor_beat_valid_o && xor_beat_ready_i;
  assign member_bad = read_error && !queue_valid;
  assign member_load = (state_q == OUT_MEMBER) && !dropped && !member_last_q
                     && (!member_valid_q || member_taken) && (queue_valid || member_bad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_valid_q  <= 1'b0;
      member_column_q <= '0;
      member_last_q   <= 1'b0;
      member_error_q  <= 1'b0;
    end else if (state_q == OUT_IDLE) begin
      member_valid_q  <= 1'b0;
      member_column_q <= '0;
      member_last_q   <= 1'b0;
      member_error_q  <= 1'b0;
    end else begin
      if (member_load) begin
        member_valid_q  <= 1'b1;
        member_column_q <= member_column_q + 1'b1;
        member_last_q   <= member_bad || (member_column_q == cl_column_t'(CL_COLUMNS - 1));
        member_error_q  <= member_bad;
      end else if (member_taken) begin
        member_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (member_load) begin
      member_beat_q.owner  <= record.head.ctx.owner;
      member_beat_q.column <= member_column_q;
      member_beat_q.last   <= member_bad || (member_column_q == cl_column_t'(CL_COLUMNS - 1));
      member_beat_q.error  <= member_bad;
      member_beat_q.data   <= member_bad ? '0 : queue_data;
    end
  end

  assign xor_beat_valid_o = member_valid_q;
  assign xor_beat_o = member_beat_q;

  assign member_finished = (state_q == OUT_MEMBER) && !member_valid_q && read_idle
                         && (dropped || member_last_q);

  assign queue_pop = ((state_q == OUT_DATA) && beat_taken && part_last)
                   || (member_load && !member_bad);

  // Outcome, fixed on the way into the result
  cl_post_outcome_e final_outcome;
  cl_mem_e          final_mem;

  always_comb begin
    final_outcome = record.outcome;
    final_mem = (record.outcome == CL_POST_MEMORY) ? record.head.mem : CL_MEM_OUT;
    if (state_q == OUT_DATA) begin
      if (read_error) final_outcome = CL_POST_MEMORY;
      else if (response_error_q) final_outcome = CL_POST_DELIVERY_ERROR;
    end else if (state_q == OUT_MEMBER) begin
      if (member_error_q) final_outcome = CL_POST_MEMORY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q <= CL_POST_ITER_LIMIT;
      mem_q <= CL_MEM_OUT;
    end else if ((state_d == OUT_RESULT) && (state_q != OUT_RESULT)) begin
      outcome_q <= final_outcome;
      mem_q <= final_mem;
    end
  end

  // Result, events and log
  logic                             log_needed;
  logic                             log_push_ready;
  cl_log_t                          log_push;
  logic                             miscorrection_q;
  logic    [$clog2(LogDepth+1)-1:0] log_count_unused;

  always_comb begin
    log_push.gen  = record.head.ctx.owner.gen;
    log_push.job  = record.head.ctx.owner.job;
    log_push.code = CL_LOG_MISCORRECTION;
    log_push.info = {record.shortened, record.corrected};
    if (record.internal) begin
      log_push.code = CL_LOG_INTERNAL;
      log_push.info = LogInfoBits'(record.head.iterations);
    end else if (outcome_q == CL_POST_DELIVERY_ERROR) begin
      log_push.code = CL_LOG_AXI_WRITE;
      log_push.info = LogInfoBits'(record.head.bank);
    end
  end

  assign log_needed = record.internal || (outcome_q == CL_POST_MISCORRECTION)
                    || (outcome_q == CL_POST_DELIVERY_ERROR);

  assign post_result_valid_o = (state_q == OUT_RESULT) && (!log_needed || log_push_ready);
  assign post_result_o.owner = record.head.ctx.owner;
  assign post_result_o.outcome = outcome_q;
  assign post_result_o.mem = mem_q;
  assign post_result_o.iterations = record.head.iterations;
  assign post_result_o.converged = record.head.converged;
  assign post_result_o.corrected_bits = record.corrected;
  assign post_result_o.zero_count = record.head.zero_count;

  // The bank stays with the codeword until its payload has been read out of
  // the buffer without error, so a double-bit error there can still restart
  // the decode from the bank. Every other record gives its bank back when it
  // moves on to its result or is dropped. The rebuild holds no bank.
  logic     released_q;
  logic     release_now;
  logic     bank_release_valid_q;
  cl_bank_t bank_release_q;

  assign release_now = record_present && record.banked
                     && !(released_q && (state_q != OUT_IDLE))
                     && (((state_q == OUT_DATA) && read_done)
                         || ((state_d == OUT_RESULT) && (state_q != OUT_RESULT))
                         || (state_d == OUT_DROP));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
      bank_release_valid_q <= 1'b0;
      bank_release_q <= '0;
    end else begin
      released_q <= release_now || (released_q && (state_q != OUT_IDLE));
      bank_release_valid_q <= release_now;
      bank_release_q <= record.head.bank;
    end
  end

  assign bank_release_valid_o = bank_release_valid_q;
  assign bank_release_o = bank_release_q;

  assign record_pop = result_taken || (state_q == OUT_DROP);
  assign buffer_free_valid_o = record_pop;
  assign buffer_free_o = record.buffer;

  cl_fifo #(
      .T    (cl_log_t),
      .DEPTH(LogDepth)
  ) u_log_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(result_taken && log_needed),
      .push_ready_o(log_push_ready),
      .push_data_i (log_push),
      .pop_valid_o (log_valid_o),
      .pop_ready_i (log_ready_i),
      .pop_data_o  (log_o),
      .count_o     (log_count_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miscorrection_q <= 1'b0;
    end else begin
      miscorrection_q <= result_taken && (outcome_q == CL_POST_MISCORRECTION);
    end
  end

  assign miscorrection_o = miscorrection_q;

  `CL_ASSERT_KNOWN(cl_post_out_record_known, record_valid_i)
  `CL_ASSERT_KNOWN(cl_post_out_resp_known, wr_resp_valid_i)
  `CL_ASSERT_KNOWN(cl_post_out_xor_ready_known, xor_beat_ready_i)
  `CL_ASSERT(cl_post_out_record_room, record_valid_i |-> record_push_ready)
  `CL_ASSERT(cl_post_out_write_after_pass,
             wr_req_valid_o |-> ((record.outcome == CL_POST_DELIVERED) && record.head.ctx.deliver))
  `CL_ASSERT(cl_post_out_member_after_pass,
             xor_beat_valid_o |-> (record.outcome == CL_POST_ACCUMULATED))
  `CL_ASSERT(
      cl_post_out_buffer_owned,
      (column_valid_i && record_present && (state_q != OUT_IDLE)) |-> (column_buffer_i != record.buffer))
  `CL_ASSERT(cl_post_out_response_expected, wr_resp_valid_i |-> (responses_q != '0))
  `CL_ASSERT(cl_post_out_data_held, wr_data_valid_o |-> queue_valid)
  `CL_ASSERT(cl_post_out_spare_range, (state_q == OUT_DATA) |-> (held_beats >= owed_q))
  `CL_ASSERT(cl_post_out_result_record, post_result_valid_o |-> record_present)
  `CL_ASSERT(cl_post_out_delivered_clean,
             (post_result_valid_o && (outcome_q == CL_POST_DELIVERED)) |-> (state_q == OUT_RESULT))
  `CL_ASSERT(cl_post_out_release_once, bank_release_valid_q |-> !release_now)
  `CL_ASSERT(cl_post_out_member_column,
             member_load |-> (member_column_q < cl_column_t'(CL_COLUMNS)))
  `CL_ASSERT_STABLE(cl_post_out_result_stable, post_result_valid_o, post_result_ready_i,
                    post_result_o)
  `CL_ASSERT_STABLE(cl_post_out_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `CL_ASSERT_STABLE(cl_post_out_data_stable, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `CL_ASSERT_STABLE(cl_post_out_xor_stable, xor_beat_valid_o, xor_beat_ready_i, xor_beat_o)
  `CL_ASSERT_STABLE(cl_post_out_log_stable, log_valid_o, log_ready_i, log_o)
  `CL_ASSERT_INIT(cl_post_out_payload_beats,
                  CL_PAYLOAD_BEATS == CL_PAYLOAD_COLUMNS * BeatsPerColumn)
  `CL_ASSERT_INIT(cl_post_out_burst_columns, BurstColumns * BeatsPerColumn == BurstBeats)
  `CL_ASSERT_INIT(cl_post_out_queue_burst, QUEUE_COLUMNS >= BurstColumns)

endmodule
