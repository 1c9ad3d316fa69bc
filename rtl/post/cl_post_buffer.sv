// Output buffers of cl_post and their readout. Each buffer holds the 72
// columns of one codeword behind SECDED. A readout reads the columns of one
// buffer in order, two cycles ahead, into a short column queue, and stops at
// the first column with a double-bit error, which never enters the queue.
`include "cl_assert.svh"

module cl_post_buffer
  import cl_pkg::*, cl_code_pkg::*;
#(
    parameter  int unsigned QUEUE_COLUMNS = 12,
    localparam int unsigned Buffers       = 2,
    localparam int unsigned BufferBits    = $clog2(Buffers),
    localparam int unsigned QueueBits     = $clog2(QUEUE_COLUMNS + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Column writes
    input  logic                            write_valid_i,
    input  logic           [BufferBits-1:0] write_buffer_i,
    input  cl_column_t                      write_column_i,
    input  logic           [      CL_Z-1:0] write_data_i,
    // Error injection and memory events
    input  cl_inject_t                      inject_i,
    output logic                            inject_done_o,
    output cl_mem_events_t                  mem_corrected_o,
    output cl_mem_events_t                  mem_uncorrected_o,
    // Readout of columns 0 to read_limit_i - 1
    input  logic                            read_clear_i,
    input  logic                            read_enable_i,
    input  logic           [BufferBits-1:0] read_buffer_i,
    input  cl_column_t                      read_limit_i,
    output logic                            read_idle_o,
    output logic                            read_done_o,
    output logic                            read_error_o,
    // Column queue
    output logic                            queue_valid_o,
    input  logic                            queue_pop_i,
    output logic           [      CL_Z-1:0] queue_data_o,
    output logic           [ QueueBits-1:0] queue_count_o
);

  localparam int unsigned PtrBits = $clog2(QUEUE_COLUMNS);
  localparam int unsigned Latency = 2;

  // Injection takes the next column write
  logic       inject;
  logic [1:0] inject_bits;

  assign inject = write_valid_i && inject_i.armed && (inject_i.mem == CL_MEM_OUT);
  assign inject_bits = inject ? {inject_i.double_bit, 1'b1} : 2'b00;
  assign inject_done_o = inject;

  // The output buffers are not per engine and take the next write
  logic unused_inject;
  assign unused_inject = ^{inject_i.engine, inject_i.at_iter, inject_i.iter};

  // Read issue, with room in the queue for every read in flight
  logic       [   Latency-1:0] issued_q;
  logic       [BufferBits-1:0] issued_buffer_q[Latency];
  logic       [ QueueBits-1:0] in_flight;
  cl_column_t                  read_column_q;
  logic                        error_q;
  logic                        reading;

  assign in_flight = QueueBits'(issued_q[0]) + QueueBits'(issued_q[1]);
  assign reading = read_enable_i && !read_clear_i && !error_q && (read_column_q < read_limit_i)
                 && ((queue_count_o + in_flight) < QueueBits'(QUEUE_COLUMNS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
      read_column_q <= '0;
    end else begin
      issued_q <= {issued_q[0], reading};
      if (read_clear_i) begin
        read_column_q <= '0;
      end else if (reading) begin
        read_column_q <= read_column_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    issued_buffer_q[0] <= read_buffer_i;
    issued_buffer_q[1] <= issued_buffer_q[0];
  end

  // Buffers
  logic [Buffers-1:0][CL_Z-1:0] buffer_data;
  logic [Buffers-1:0]           buffer_corrected;
  logic [Buffers-1:0]           buffer_uncorrected;

  for (genvar b = 0; b < Buffers; b++) begin : gen_buffers
    logic write_hit;
    logic read_hit;

    assign write_hit = write_valid_i && (write_buffer_i == BufferBits'(b));
    assign read_hit  = reading && (read_buffer_i == BufferBits'(b));

    cl_ram_ecc_1p #(
        .DEPTH(CL_COLUMNS),
        .WIDTH(CL_Z)
    ) u_buffer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (write_hit || read_hit),
        .we_i         (write_hit),
        .addr_i       (write_hit ? write_column_i : read_column_q),
        .wdata_i      (write_data_i),
        .rdata_o      (buffer_data[b]),
        .inject_i     (write_hit ? inject_bits : 2'b00),
        .corrected_o  (buffer_corrected[b]),
        .uncorrected_o(buffer_uncorrected[b])
    );

    `CL_ASSERT(cl_post_buffer_port, !(write_hit && read_hit))
  end

  // Landing columns
  logic            land;
  logic            land_corrected;
  logic            land_uncorrected;
  logic [CL_Z-1:0] land_data;
  logic            push;

  assign land = issued_q[Latency-1];
  assign land_data = buffer_data[issued_buffer_q[Latency-1]];
  assign land_corrected = land && buffer_corrected[issued_buffer_q[Latency-1]];
  assign land_uncorrected = land && buffer_uncorrected[issued_buffer_q[Latency-1]];
  assign push = land && !land_uncorrected && !error_q && !read_clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
    end else if (read_clear_i) begin
      error_q <= 1'b0;
    end else if (land_uncorrected) begin
      error_q <= 1'b1;
    end
  end

  assign read_idle_o  = (issued_q == '0);
  assign read_done_o  = read_idle_o && !error_q && (read_column_q == read_limit_i);
  assign read_error_o = error_q;

  // Memory events
  logic corrected_q;
  logic uncorrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q   <= 1'b0;
      uncorrected_q <= 1'b0;
    end else begin
      corrected_q   <= land_corrected;
      uncorrected_q <= land_uncorrected;
    end
  end

  always_comb begin
    mem_corrected_o = '0;
    mem_uncorrected_o = '0;
    mem_corrected_o[CL_MEM_OUT][0] = corrected_q;
    mem_uncorrected_o[CL_MEM_OUT][0] = uncorrected_q;
  end

  // Column queue, emptied by a clear
  logic [CL_Z-1:0] queue_q[QUEUE_COLUMNS];
  logic [PtrBits-1:0] queue_read_q;
  logic [PtrBits-1:0] queue_write_q;
  logic [QueueBits-1:0] queue_count_q;
  logic queue_pop;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(QUEUE_COLUMNS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign queue_pop = queue_pop_i && queue_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (read_clear_i) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (push) queue_write_q <= next_ptr(queue_write_q);
      if (queue_pop) queue_read_q <= next_ptr(queue_read_q);
      queue_count_q <= queue_count_q + QueueBits'(push) - QueueBits'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[queue_write_q] <= land_data;
  end

  assign queue_valid_o = (queue_count_q != '0);
  assign queue_data_o  = queue_q[queue_read_q];
  assign queue_count_o = queue_count_q;

  `CL_ASSERT_KNOWN(cl_post_buffer_write_known, write_valid_i)
  `CL_ASSERT_KNOWN(cl_post_buffer_read_known, {read_clear_i, read_enable_i})
  `CL_ASSERT(cl_post_buffer_clear_idle, read_clear_i |-> read_idle_o)
  `CL_ASSERT(cl_post_buffer_write_range,
             write_valid_i |-> (write_column_i < cl_column_t'(CL_COLUMNS)))
  `CL_ASSERT(cl_post_buffer_limit, read_limit_i <= cl_column_t'(CL_COLUMNS))
  `CL_ASSERT(cl_post_buffer_queue_room, push |-> (queue_count_q < QueueBits'(QUEUE_COLUMNS)))
  `CL_ASSERT(cl_post_buffer_pop_valid, queue_pop_i |-> queue_valid_o)

endmodule
