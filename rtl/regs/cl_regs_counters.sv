// Statistics counters
//
// Every counter is 32 bits, starts from zero at reset and wraps. Completions
// and memory events are registered once before they are counted, so a
// counter lags its event by at most two cycles, and a read returns the
// counts as they stood in the cycle the read was served.
`include "cl_assert.svh"

module cl_regs_counters
  import cl_pkg::*;
  import cl_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic           access_valid_i,
    input  cl_reg_access_t access_i,
    output logic           access_done_o,
    output cl_reg_data_t   access_rdata_o,

    input logic    cpl_written_i,
    input cl_cpl_t cpl_i,

    input logic                  miscorrection_i,
    input logic                  sense_error_i,
    input logic                  axi_error_i,
    input logic [CL_ENGINES-1:0] decode_done_i,
    input logic [CL_ENGINES-1:0] stall_i,

    input cl_mem_events_t mem_corrected_i,
    input cl_mem_events_t mem_uncorrected_i,

    output logic timeout_o,
    output logic mem_uncorrected_o
);

  localparam int unsigned IndexBits = $clog2(CL_COUNTERS);

  typedef logic [CL_COUNTER_BITS-1:0] counter_t;
  typedef logic [IndexBits-1:0] index_t;

  // Completion fields that are counted
  typedef struct packed {
    cl_status_e  status;
    cl_step_e    last_step;
    logic [15:0] corrected_bits;
    logic [7:0]  restarts;
  } cpl_count_t;

  logic                             cpl_seen_q;
  cpl_count_t                       cpl_q;
  logic                             delivered;
  cl_mem_events_t                   mem_corrected_q;
  cl_mem_events_t                   mem_uncorrected_q;

  counter_t       [CL_COUNTERS-1:0] count_q;
  counter_t       [CL_COUNTERS-1:0] increment;

  logic                             read_hit;
  index_t                           read_index;
  logic                             done_q;
  cl_reg_data_t                     rdata_q;

  // Only the counted fields of the completion and the word address are used
  wire                              unused_inputs;
  assign unused_inputs = ^{cpl_i, access_i};

  // Event stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_seen_q <= 1'b0;
      cpl_q <= '0;
      mem_corrected_q <= '0;
      mem_uncorrected_q <= '0;
    end else begin
      cpl_seen_q <= cpl_written_i;
      if (cpl_written_i) begin
        cpl_q <= '{
            status: cpl_i.status,
            last_step: cpl_i.last_step,
            corrected_bits: cpl_i.corrected_bits,
            restarts: cpl_i.restarts
        };
      end
      mem_corrected_q   <= mem_corrected_i;
      mem_uncorrected_q <= mem_uncorrected_i;
    end
  end

  assign delivered = cpl_seen_q && (cpl_q.status == CL_STATUS_DELIVERED);

  // Increments
  always_comb begin
    increment = '0;
    increment[CL_COUNT_JOBS_DONE] = counter_t'(cpl_seen_q);
    increment[CL_COUNT_MISCORRECTIONS] = counter_t'(miscorrection_i);
    increment[CL_COUNT_SENSE_ERRORS] = counter_t'(sense_error_i);
    increment[CL_COUNT_AXI_ERRORS] = counter_t'(axi_error_i);
    increment[CL_COUNT_DECODES] = counter_t'(decode_done_i[0]) + counter_t'(decode_done_i[1]);
    increment[CL_COUNT_STALL_CYCLES] = counter_t'(stall_i[0]) + counter_t'(stall_i[1]);
    increment[CL_COUNT_TIMEOUTS] = counter_t'(cpl_seen_q && (cpl_q.status == CL_STATUS_TIMEOUT));
    increment[CL_COUNT_ABORTS] = counter_t'(cpl_seen_q && (cpl_q.status == CL_STATUS_ABORTED));
    increment[CL_COUNT_CORRECTED_BITS] = delivered ? counter_t'(cpl_q.corrected_bits) : '0;
    increment[CL_COUNT_RESTARTS] = cpl_seen_q ? counter_t'(cpl_q.restarts) : '0;
    for (int unsigned s = 0; s < CL_STEPS; s++) begin
      increment[CL_COUNT_DELIVERED_STEP+s] = counter_t'(delivered
                                                        && (cpl_q.last_step == cl_step_e'(s)));
    end
    for (int unsigned m = 0; m < CL_MEMS; m++) begin
      increment[CL_COUNT_MEM_CORRECTED+m] = counter_t'(mem_corrected_q[m][0])
                                            + counter_t'(mem_corrected_q[m][1]);
      increment[CL_COUNT_MEM_UNCORRECTED+m] = counter_t'(mem_uncorrected_q[m][0])
                                              + counter_t'(mem_uncorrected_q[m][1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CL_COUNTERS; c++) begin
        count_q[c] <= count_q[c] + increment[c];
      end
    end
  end

  // Read decode
  always_comb begin
    read_hit   = 1'b1;
    read_index = '0;
    case (access_i.addr[CL_REG_ADDR_BITS-1:2])
      CL_REG_JOBS_DONE[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_JOBS_DONE);
      CL_REG_MISCORRECTIONS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_MISCORRECTIONS);
      CL_REG_SENSE_ERRORS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_SENSE_ERRORS);
      CL_REG_AXI_ERRORS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_AXI_ERRORS);
      CL_REG_DECODES[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_DECODES);
      CL_REG_STALL_CYCLES[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_STALL_CYCLES);
      CL_REG_TIMEOUTS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_TIMEOUTS);
      CL_REG_ABORTS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_ABORTS);
      CL_REG_CORRECTED_BITS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_CORRECTED_BITS);
      CL_REG_RESTARTS[CL_REG_ADDR_BITS-1:2]: read_index = index_t'(CL_COUNT_RESTARTS);
      default: read_hit = 1'b0;
    endcase

    for (int unsigned s = 0; s < CL_STEPS; s++) begin
      if (access_i.addr[CL_REG_ADDR_BITS-1:2] == CL_REG_DELIVERED_STEP[CL_REG_ADDR_BITS-1:2]
          + (CL_REG_ADDR_BITS - 2)'(s)) begin
        read_hit   = 1'b1;
        read_index = index_t'(CL_COUNT_DELIVERED_STEP + s);
      end
    end
    for (int unsigned m = 0; m < CL_MEMS; m++) begin
      if (access_i.addr[CL_REG_ADDR_BITS-1:2] == CL_REG_MEM_CORRECTED[CL_REG_ADDR_BITS-1:2]
          + (CL_REG_ADDR_BITS - 2)'(m)) begin
        read_hit   = 1'b1;
        read_index = index_t'(CL_COUNT_MEM_CORRECTED + m);
      end
      if (access_i.addr[CL_REG_ADDR_BITS-1:2] == CL_REG_MEM_UNCORRECTED[CL_REG_ADDR_BITS-1:2]
          + (CL_REG_ADDR_BITS - 2)'(m)) begin
        read_hit   = 1'b1;
        read_index = index_t'(CL_COUNT_MEM_UNCORRECTED + m);
      end
    end
  end

  // Writes are ignored, reads answer one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q  <= 1'b0;
      rdata_q <= '0;
    end else begin
      done_q <= access_valid_i;
      if (access_valid_i) begin
        rdata_q <= (read_hit && !access_i.write) ? count_q[read_index] : '0;
      end
    end
  end

  assign access_done_o = done_q;
  assign access_rdata_o = rdata_q;

  // Interrupt causes
  assign timeout_o = cpl_seen_q && (cpl_q.status == CL_STATUS_TIMEOUT);
  assign mem_uncorrected_o = (mem_uncorrected_q != '0);

  `CL_ASSERT_INIT(cl_regs_counters_index_width, CL_COUNTERS <= (1 << IndexBits))
  `CL_ASSERT(cl_regs_counters_read_hit, access_valid_i |-> read_hit)
  `CL_ASSERT_KNOWN(cl_regs_counters_events_known, {
                   cpl_written_i, mem_corrected_i, mem_uncorrected_i})

`ifndef CL_NO_ASSERT
  // Each counter moves by exactly the events seen at the ports, one cycle
  // earlier for the strobes and two for the registered events, so none is
  // skipped or counted twice
  logic     [            1:0] settled_q;
  counter_t [CL_COUNTERS-1:0] port_increment;
  logic                       port_delivered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 2'b11) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  assign port_delivered = cpl_written_i && (cpl_i.status == CL_STATUS_DELIVERED);

  always_comb begin
    port_increment = '0;
    port_increment[CL_COUNT_JOBS_DONE] = counter_t'(cpl_written_i);
    port_increment[CL_COUNT_MISCORRECTIONS] = counter_t'(miscorrection_i);
    port_increment[CL_COUNT_SENSE_ERRORS] = counter_t'(sense_error_i);
    port_increment[CL_COUNT_AXI_ERRORS] = counter_t'(axi_error_i);
    port_increment[CL_COUNT_DECODES] = counter_t'($countones(decode_done_i));
    port_increment[CL_COUNT_STALL_CYCLES] = counter_t'($countones(stall_i));
    port_increment[CL_COUNT_TIMEOUTS] = counter_t'(cpl_written_i
                                                   && (cpl_i.status == CL_STATUS_TIMEOUT));
    port_increment[CL_COUNT_ABORTS] = counter_t'(cpl_written_i
                                                 && (cpl_i.status == CL_STATUS_ABORTED));
    port_increment[CL_COUNT_CORRECTED_BITS] = port_delivered ? counter_t'(cpl_i.corrected_bits)
                                                             : '0;
    port_increment[CL_COUNT_RESTARTS] = cpl_written_i ? counter_t'(cpl_i.restarts) : '0;
    for (int unsigned s = 0; s < CL_STEPS; s++) begin
      port_increment[CL_COUNT_DELIVERED_STEP+s] = counter_t'(port_delivered
                                                             && (cpl_i.last_step == cl_step_e'(s)));
    end
    for (int unsigned m = 0; m < CL_MEMS; m++) begin
      port_increment[CL_COUNT_MEM_CORRECTED+m]   = counter_t'($countones(mem_corrected_i[m]));
      port_increment[CL_COUNT_MEM_UNCORRECTED+m] = counter_t'($countones(mem_uncorrected_i[m]));
    end
  end

  for (genvar c = 0; c < CL_COUNTERS; c++) begin : g_counter_check
    if ((c >= CL_COUNT_MISCORRECTIONS) && (c <= CL_COUNT_STALL_CYCLES)) begin : g_strobe
      `CL_ASSERT(
          cl_regs_counters_exact,
          (settled_q == 2'b11) |-> (count_q[c] - $past(count_q[c]) == $past(port_increment[c])))
    end else begin : g_staged
      `CL_ASSERT(
          cl_regs_counters_exact,
          (settled_q == 2'b11) |-> (count_q[c] - $past(count_q[c]) == $past(port_increment[c], 2)))
    end
  end
`endif

endmodule
