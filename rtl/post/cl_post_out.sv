// Output buffers, data out and results of cl_post
//
// Decided codewords wait here in arrival order, each with the payload columns
// that were written into its buffer as they arrived. A codeword that passed and
// is marked for delivery is written to its output address, and its result goes
// out after the write response. Any other codeword reports its result straight
// away. The buffer is freed with the result.
`include "cl_assert.svh"

module cl_post_out
  import cl_pkg::*, cl_code_pkg::*;
#(
    localparam int unsigned Buffers = 2,
    localparam int unsigned BufferBits = $clog2(Buffers),
    localparam int unsigned CountBits = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Payload columns into the buffers
    input  logic                              column_valid_i,
    input  logic             [BufferBits-1:0] column_buffer_i,
    input  cl_column_t                        column_index_i,
    input  logic             [      CL_Z-1:0] column_data_i,
    // Decided codewords
    input  logic                              record_valid_i,
    input  logic             [BufferBits-1:0] record_buffer_i,
    input  cl_dec_head_t                      record_head_i,
    input  cl_post_outcome_e                  record_outcome_i,
    input  logic                              record_internal_i,
    input  logic                              record_shortened_i,
    input  logic             [ CountBits-1:0] record_corrected_i,
    output logic                              buffer_free_valid_o,
    output logic             [BufferBits-1:0] buffer_free_o,
    // Bank release, once the payload has been read out
    output logic                              bank_release_valid_o,
    output cl_bank_t                          bank_release_o,
    // Results
    output logic                              post_result_valid_o,
    input  logic                              post_result_ready_i,
    output cl_post_result_t                   post_result_o,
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
    // Events
    output logic                              miscorrection_o,
    output logic                              log_valid_o,
    input  logic                              log_ready_i,
    output cl_log_t                           log_o
);

  localparam int unsigned BeatsPerColumn = CL_Z / CL_AXI_DATA_BITS;
  localparam int unsigned PartBits = (BeatsPerColumn > 1) ? $clog2(BeatsPerColumn) : 1;
  localparam int unsigned PayloadBeatBits = $clog2(CL_PAYLOAD_BEATS);
  localparam int unsigned ColumnDepth = 3;
  localparam int unsigned ColumnCountBits = $clog2(ColumnDepth + 1);
  localparam int unsigned LogDepth = 2;
  localparam int unsigned LogInfoBits = 17;

  typedef struct packed {
    logic [BufferBits-1:0] buffer;
    cl_dec_head_t          head;
    cl_post_outcome_e      outcome;
    logic                  internal;
    logic                  shortened;
    logic [CountBits-1:0]  corrected;
  } record_t;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_REQUEST,
    OUT_DATA,
    OUT_RESPONSE,
    OUT_RESULT
  } out_state_e;

  // Decided codewords
  logic    record_active;
  record_t record_push;
  record_t record;
  logic    record_push_ready;
  logic    record_present;
  logic    record_pop;
  logic [$clog2(Buffers+1)-1:0] record_count_unused;

  assign record_push.buffer = record_buffer_i;
  assign record_push.head = record_head_i;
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

  // Sequencing of one record
  out_state_e                       state_q;
  out_state_e                       state_d;
  logic                             write_out;
  logic                             response_error_q;
  logic                             beat_taken;
  logic                             result_taken;
  logic       [PayloadBeatBits-1:0] beats_sent_q;
  logic                             beats_done;

  assign record_active = record_present && (state_q != OUT_IDLE);
  assign write_out = (record.outcome == CL_POST_DELIVERED) && record.head.ctx.deliver;
  assign beat_taken = wr_data_valid_o && wr_data_ready_i;
  assign beats_done = beat_taken && (beats_sent_q == PayloadBeatBits'(CL_PAYLOAD_BEATS - 1));
  assign result_taken = post_result_valid_o && post_result_ready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      OUT_IDLE: if (record_present) state_d = write_out ? OUT_REQUEST : OUT_RESULT;
      OUT_REQUEST: if (wr_req_ready_i) state_d = OUT_DATA;
      OUT_DATA: if (beats_done) state_d = OUT_RESPONSE;
      OUT_RESPONSE: if (wr_resp_valid_i) state_d = OUT_RESULT;
      OUT_RESULT: if (result_taken) state_d = OUT_IDLE;
      default: state_d = OUT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= OUT_IDLE;
      response_error_q <= 1'b0;
      beats_sent_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == OUT_IDLE) begin
        response_error_q <= 1'b0;
        beats_sent_q <= '0;
      end else begin
        if (beat_taken) beats_sent_q <= beats_sent_q + 1'b1;
        if (wr_resp_valid_i && wr_resp_ready_o) response_error_q <= wr_resp_error_i;
      end
    end
  end

  assign wr_req_valid_o  = (state_q == OUT_REQUEST);
  assign wr_req_o.addr   = record.head.ctx.out_addr;
  assign wr_req_o.beats  = CL_AXI_REQ_BEATS_BITS'(CL_PAYLOAD_BEATS);
  assign wr_resp_ready_o = (state_q == OUT_RESPONSE);

  // Buffer reads run ahead of the beats into a short column queue
  logic                             reading;
  logic                             read_pending_q;
  cl_column_t                       read_column_q;
  logic       [ColumnCountBits-1:0] queued;
  logic                             queue_valid;
  logic                             queue_pop;
  logic       [           CL_Z-1:0] queue_head;
  logic       [       PartBits-1:0] part_q;
  logic                             part_last;
  logic       [           CL_Z-1:0] read_data;
  logic                             queue_ready_unused;

  assign reading = ((state_q == OUT_REQUEST) || (state_q == OUT_DATA))
                 && (read_column_q < cl_column_t'(CL_PAYLOAD_COLUMNS))
                 && ((queued + ColumnCountBits'(read_pending_q)) < ColumnCountBits'(ColumnDepth));
  assign part_last = (part_q == PartBits'(BeatsPerColumn - 1));
  assign queue_pop = beat_taken && part_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_column_q <= '0;
      part_q <= '0;
    end else begin
      read_pending_q <= reading;
      if (state_q == OUT_IDLE) begin
        read_column_q <= '0;
        part_q <= '0;
      end else begin
        if (reading) read_column_q <= read_column_q + 1'b1;
        if (beat_taken) part_q <= part_last ? '0 : part_q + 1'b1;
      end
    end
  end

  cl_fifo #(
      .T    (logic [CL_Z-1:0]),
      .DEPTH(ColumnDepth)
  ) u_column_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_pending_q),
      .push_ready_o(queue_ready_unused),
      .push_data_i (read_data),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_head),
      .count_o     (queued)
  );

  assign wr_data_valid_o = (state_q == OUT_DATA) && queue_valid;

  always_comb begin
    wr_data_o = queue_head[CL_AXI_DATA_BITS-1:0];
    for (int unsigned p = 0; p < BeatsPerColumn; p++) begin
      if (part_q == PartBits'(p)) wr_data_o = queue_head[p*CL_AXI_DATA_BITS+:CL_AXI_DATA_BITS];
    end
  end

  // Ping-pong payload buffers
  logic [Buffers-1:0][CL_Z-1:0] buffer_data;
  logic [Buffers-1:0]           buffer_write;
  logic [Buffers-1:0]           buffer_read;

  for (genvar b = 0; b < Buffers; b++) begin : gen_buffers
    assign buffer_write[b] = column_valid_i && (column_buffer_i == BufferBits'(b));
    assign buffer_read[b]  = reading && (record.buffer == BufferBits'(b));

    cl_ram_1p #(
        .DEPTH(CL_PAYLOAD_COLUMNS),
        .WIDTH(CL_Z)
    ) u_buffer (
        .clk_i  (clk_i),
        .req_i  (buffer_write[b] || buffer_read[b]),
        .we_i   (buffer_write[b]),
        .addr_i (buffer_write[b] ? column_index_i : read_column_q),
        .wdata_i(column_data_i),
        .rdata_o(buffer_data[b])
    );
  end

  assign read_data = buffer_data[record.buffer];

  // Result, events and log
  cl_post_outcome_e                          outcome;
  logic                                      log_needed;
  logic                                      log_push_ready;
  cl_log_t                                   log_push;
  logic                                      miscorrection_q;
  logic             [$clog2(LogDepth+1)-1:0] log_count_unused;

  always_comb begin
    outcome = record.outcome;
    if (write_out) outcome = response_error_q ? CL_POST_DELIVERY_ERROR : CL_POST_DELIVERED;
  end

  always_comb begin
    log_push.gen  = record.head.ctx.owner.gen;
    log_push.job  = record.head.ctx.owner.job;
    log_push.code = CL_LOG_MISCORRECTION;
    log_push.info = {record.shortened, record.corrected};
    if (record.internal) begin
      log_push.code = CL_LOG_INTERNAL;
      log_push.info = LogInfoBits'(record.head.iterations);
    end else if (outcome == CL_POST_DELIVERY_ERROR) begin
      log_push.code = CL_LOG_AXI_WRITE;
      log_push.info = LogInfoBits'(record.head.bank);
    end
  end

  assign log_needed = record.internal || (outcome == CL_POST_MISCORRECTION)
                    || (outcome == CL_POST_DELIVERY_ERROR);

  assign post_result_valid_o = (state_q == OUT_RESULT) && (!log_needed || log_push_ready);
  assign post_result_o.owner = record.head.ctx.owner;
  assign post_result_o.outcome = outcome;
  assign post_result_o.mem = CL_MEM_OUT;
  assign post_result_o.iterations = record.head.iterations;
  assign post_result_o.converged = record.head.converged;
  assign post_result_o.corrected_bits = record.corrected;
  assign post_result_o.zero_count = record.head.zero_count;

  // The bank stays with the codeword until its payload has left the buffer,
  // so a later buffer read error can still restart the decode from the bank.
  // A codeword that is not written out gives its bank back as soon as its
  // record reaches the head of the record queue.
  logic bank_release_valid_q;
  cl_bank_t bank_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_release_valid_q <= 1'b0;
      bank_release_q <= '0;
    end else begin
      bank_release_valid_q <= ((state_q == OUT_IDLE) && record_present && !write_out)
                            || ((state_q == OUT_DATA) && beats_done);
      bank_release_q <= record.head.bank;
    end
  end

  assign bank_release_valid_o = bank_release_valid_q;
  assign bank_release_o = bank_release_q;

  assign record_pop = result_taken;
  assign buffer_free_valid_o = result_taken;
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
      miscorrection_q <= result_taken && (outcome == CL_POST_MISCORRECTION);
    end
  end

  assign miscorrection_o = miscorrection_q;

  `CL_ASSERT_KNOWN(cl_post_out_record_known, record_valid_i)
  `CL_ASSERT_KNOWN(cl_post_out_resp_known, wr_resp_valid_i)
  `CL_ASSERT(cl_post_out_record_room, record_valid_i |-> record_push_ready)
  `CL_ASSERT(cl_post_out_write_after_pass,
             wr_req_valid_o |-> ((record.outcome == CL_POST_DELIVERED) && record.head.ctx.deliver))
  `CL_ASSERT(cl_post_out_buffer_owned,
             (column_valid_i && record_active) |-> (column_buffer_i != record.buffer))
  `CL_ASSERT(cl_post_out_column_range,
             column_valid_i |-> (column_index_i < cl_column_t'(CL_PAYLOAD_COLUMNS)))
  `CL_ASSERT(cl_post_out_response_expected, wr_resp_valid_i |-> (state_q == OUT_RESPONSE))
  `CL_ASSERT(cl_post_out_queue_room, read_pending_q |-> (queued < ColumnCountBits'(ColumnDepth)))
  `CL_ASSERT(cl_post_out_result_record, post_result_valid_o |-> record_present)
  `CL_ASSERT_STABLE(cl_post_out_result_stable, post_result_valid_o, post_result_ready_i,
                    post_result_o)
  `CL_ASSERT_STABLE(cl_post_out_req_stable, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `CL_ASSERT_STABLE(cl_post_out_data_stable, wr_data_valid_o, wr_data_ready_i, wr_data_o)
  `CL_ASSERT_STABLE(cl_post_out_log_stable, log_valid_o, log_ready_i, log_o)
  `CL_ASSERT_INIT(cl_post_out_payload_beats,
                  CL_PAYLOAD_BEATS == CL_PAYLOAD_COLUMNS * BeatsPerColumn)

endmodule
