// Read buffer of one client
//
// Space for a burst is reserved when its address is issued, so the R channel
// never waits. Bursts are recorded in issue order and a burst is handed to the
// client once its last beat is in, each beat with its own error flag. Beats
// leave the RAM through a two-entry output queue, which keeps one beat per
// cycle going under back-pressure although the RAM output is only valid in
// the cycle after a read.
`include "cl_assert.svh"

module cl_axi_rd_buffer
  import cl_pkg::*;
#(
    parameter int unsigned BEATS = 64,
    parameter int unsigned RECORDS = 32,
    localparam int unsigned FreeBits = $clog2(BEATS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [             FreeBits-1:0] free_o,
    output logic                             record_space_o,
    input  logic                             reserve_i,
    input  logic [CL_AXI_BURST_LEN_BITS-1:0] reserve_len_i,
    input  logic                             reserve_last_i,

    input  logic     beat_valid_i,
    input  cl_beat_t beat_data_i,
    input  logic     beat_error_i,
    input  logic     beat_last_i,
    output logic     burst_error_o,

    output logic     data_valid_o,
    input  logic     data_ready_i,
    output cl_beat_t data_o,
    output logic     data_last_o,
    output logic     data_error_o
);

  localparam int unsigned BeatPtrBits = $clog2(BEATS);
  localparam int unsigned RecordBits = $clog2(RECORDS);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);

  typedef logic [BeatPtrBits:0] beat_ptr_t;
  typedef logic [RecordBits:0] record_ptr_t;
  typedef logic [FreeBits-1:0] free_t;
  typedef logic [OutCountBits-1:0] out_count_t;

  typedef struct packed {
    logic     last;
    logic     error;
    cl_beat_t data;
  } out_beat_t;

  // Beat storage
  beat_ptr_t                                                          write_ptr_q;
  beat_ptr_t                                                          read_ptr_q;
  free_t                                                              free_q;
  cl_beat_t                                                           ram_rdata;
  logic        [                BEATS-1:0]                            beat_error_q;

  // Burst records: written at issue, completed at the last beat, drained
  logic        [              RECORDS-1:0][CL_AXI_BURST_LEN_BITS-1:0] record_len_q;
  logic        [              RECORDS-1:0]                            record_last_q;
  record_ptr_t                                                        issue_ptr_q;
  record_ptr_t                                                        response_ptr_q;
  record_ptr_t                                                        drain_ptr_q;
  logic                                                               error_seen_q;
  logic        [CL_AXI_BURST_LEN_BITS-1:0]                            response_beat_q;
  logic        [CL_AXI_BURST_LEN_BITS-1:0]                            drain_beat_q;
  logic        [           RecordBits-1:0]                            drain_index;
  logic                                                               drain_end;
  logic                                                               record_ready;

  // Output queue
  logic                                                               fetch;
  logic                                                               read_beat;
  logic                                                               in_flight_q;
  logic                                                               in_flight_last_q;
  logic                                                               in_flight_error_q;
  out_count_t                                                         out_count;
  logic                                                               out_push_ready;
  logic                                                               out_pop;
  out_beat_t                                                          out_push;
  out_beat_t                                                          out_head;

  assign free_o = free_q;
  assign record_space_o = ((issue_ptr_q - drain_ptr_q) != record_ptr_t'(RECORDS));
  assign burst_error_o = error_seen_q || beat_error_i;

  cl_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(CL_AXI_DATA_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (fetch),
      .raddr_i(read_ptr_q[BeatPtrBits-1:0]),
      .rdata_o(ram_rdata),
      .we_i   (beat_valid_i),
      .waddr_i(write_ptr_q[BeatPtrBits-1:0]),
      .wdata_i(beat_data_i)
  );

  // Drain complete bursts while the output queue has room for the beat
  assign drain_index = drain_ptr_q[RecordBits-1:0];
  assign record_ready = (drain_ptr_q != response_ptr_q);
  assign drain_end = (drain_beat_q == record_len_q[drain_index]);
  assign out_pop = data_valid_o && data_ready_i;
  assign read_beat = record_ready
                     && ((32'(out_count) + 32'(in_flight_q)) < (OutDepth + 32'(out_pop)));

  // The RAM reads the next beat whenever one is waiting, and the beat counts
  // as read only when read_beat takes it. This keeps the client's ready off
  // the RAM pins, at the cost of repeated reads of one beat while the client
  // stalls with the queue full.
  assign fetch = record_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      free_q <= free_t'(BEATS);
      issue_ptr_q <= '0;
      response_ptr_q <= '0;
      drain_ptr_q <= '0;
      error_seen_q <= 1'b0;
      response_beat_q <= '0;
      drain_beat_q <= '0;
      beat_error_q <= '0;
      in_flight_q <= 1'b0;
      in_flight_last_q <= 1'b0;
      in_flight_error_q <= 1'b0;
    end else begin
      free_q <= free_q - (reserve_i ? free_t'(reserve_len_i) + 1'b1 : '0) + free_t'(read_beat);

      if (reserve_i) issue_ptr_q <= issue_ptr_q + 1'b1;

      if (beat_valid_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        beat_error_q[write_ptr_q[BeatPtrBits-1:0]] <= beat_error_i;
        if (beat_last_i) begin
          response_ptr_q <= response_ptr_q + 1'b1;
          error_seen_q <= 1'b0;
          response_beat_q <= '0;
        end else begin
          error_seen_q <= error_seen_q || beat_error_i;
          response_beat_q <= response_beat_q + 1'b1;
        end
      end

      in_flight_q <= read_beat;
      if (read_beat) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        in_flight_last_q <= drain_end && record_last_q[drain_index];
        in_flight_error_q <= beat_error_q[read_ptr_q[BeatPtrBits-1:0]];
        if (drain_end) begin
          drain_ptr_q  <= drain_ptr_q + 1'b1;
          drain_beat_q <= '0;
        end else begin
          drain_beat_q <= drain_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_i) begin
      record_len_q[issue_ptr_q[RecordBits-1:0]]  <= reserve_len_i;
      record_last_q[issue_ptr_q[RecordBits-1:0]] <= reserve_last_i;
    end
  end

  assign out_push = '{last: in_flight_last_q, error: in_flight_error_q, data: ram_rdata};

  cl_fifo #(
      .T    (out_beat_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_flight_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_push),
      .pop_valid_o (data_valid_o),
      .pop_ready_i (data_ready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign data_o = out_head.data;
  assign data_last_o = out_head.last;
  assign data_error_o = out_head.error;

`ifndef CL_NO_ASSERT
  // Beats written and not yet read, and the length of the burst being filled
  free_t                             held;
  logic  [CL_AXI_BURST_LEN_BITS-1:0] response_len;
  assign held = free_t'(write_ptr_q - read_ptr_q);
  assign response_len = record_len_q[response_ptr_q[RecordBits-1:0]];

  // Beats written and not yet taken by the client, and the error beats among
  // them. A flag copied to other beats of its burst, or lost, makes the error
  // beats outnumber the beats stored sooner or later.
  int unsigned              stored;
  logic        [FreeBits:0] error_beats_q;

  assign stored = 32'(held) + 32'(in_flight_q) + 32'(out_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_beats_q <= '0;
    end else begin
      error_beats_q <= error_beats_q + (FreeBits + 1)'(beat_valid_i && beat_error_i)
                     - (FreeBits + 1)'(out_pop && data_error_o);
    end
  end

  `CL_ASSERT_INIT(cl_axi_rd_buffer_power_of_two,
                  (BEATS == (1 << BeatPtrBits)) && (RECORDS == (1 << RecordBits)))
  `CL_ASSERT(cl_axi_rd_buffer_free_range, free_q <= free_t'(BEATS))
  `CL_ASSERT(cl_axi_rd_buffer_reserve_fits,
             reserve_i |-> (free_t'(reserve_len_i) < free_q) && record_space_o)
  `CL_ASSERT(cl_axi_rd_buffer_beat_expected, beat_valid_i |-> (response_ptr_q != issue_ptr_q))
  `CL_ASSERT(cl_axi_rd_buffer_no_overflow, (32'(held) + 32'(free_q)) <= BEATS)
  `CL_ASSERT(cl_axi_rd_buffer_last_position,
             beat_valid_i |-> (beat_last_i == (response_beat_q == response_len)))
  `CL_ASSERT(cl_axi_rd_buffer_records, (issue_ptr_q - drain_ptr_q) <= record_ptr_t'(RECORDS))
  `CL_ASSERT(cl_axi_rd_buffer_out_room, in_flight_q |-> out_push_ready)
  `CL_ASSERT(cl_axi_rd_buffer_read_fetched, read_beat |-> fetch)
  `CL_ASSERT(cl_axi_rd_buffer_error_own_beat, 32'(error_beats_q) <= stored)
`else
  wire unused_out_ready;
  assign unused_out_ready = out_push_ready;
`endif

endmodule
