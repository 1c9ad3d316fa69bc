// Error log
//
// Every source hands its entry to a one-entry holding register of its own,
// and the 64-entry FIFO in a RAM takes at most one held entry per cycle,
// picked round-robin among the full registers. A source is ready while its
// register is empty or being taken, so log_ready_o never follows log_valid_i.
// An entry that finds the FIFO full is dropped and sets the sticky overflow
// bit, and a read of ERRLOG_DATA pops the oldest entry (zero when empty).
`include "cl_assert.svh"

module cl_regs_log
  import cl_pkg::*;
  import cl_reg_pkg::*;
#(
    parameter int unsigned SOURCES = CL_LOG_SOURCES + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    input  logic           access_valid_i,
    input  cl_reg_access_t access_i,
    output logic           access_done_o,
    output cl_reg_data_t   access_rdata_o,

    input logic [SOURCES-1:0] log_valid_i,
    output logic [SOURCES-1:0] log_ready_o,
    input cl_log_t [SOURCES-1:0] log_i,

    output logic log_pending_o
);

  localparam int unsigned PtrBits = $clog2(CL_ERRLOG_ENTRIES);
  localparam int unsigned SourceBits = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned EntryBits = $bits(cl_log_t);

  typedef logic [PtrBits-1:0] log_ptr_t;
  typedef logic [CL_ERRLOG_COUNT_BITS-1:0] log_count_t;

  log_ptr_t                      read_ptr_q;
  log_ptr_t                      write_ptr_q;
  log_count_t                    count_q;
  logic                          overflow_q;

  logic         [   SOURCES-1:0] held_q;
  cl_log_t      [   SOURCES-1:0] held_entry_q;
  logic         [   SOURCES-1:0] load;
  logic         [   SOURCES-1:0] take;
  logic         [SourceBits-1:0] take_index;
  logic                          arrival;
  cl_log_t                       arrival_entry;
  logic                          push;
  logic                          pop;
  logic                          drop;

  cl_reg_addr_t                  word_addr;
  logic                          sel_count;
  logic                          sel_data;

  logic                          done_q;
  logic                          popped_q;
  cl_reg_data_t                  rdata_q;
  cl_log_t                       ram_rdata;

  assign word_addr = {access_i.addr[CL_REG_ADDR_BITS-1:2], 2'b00};
  assign sel_count = (word_addr == CL_REG_ERRLOG_COUNT);
  assign sel_data = (word_addr == CL_REG_ERRLOG_DATA);

  // Holding registers
  assign log_ready_o = live_i ? (~held_q | take) : '0;
  assign load = log_valid_i & log_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= load | (held_q & ~take);
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_hold
    always_ff @(posedge clk_i) begin
      if (load[s]) held_entry_q[s] <= log_i[s];
    end
  end

  // Pick among the held entries
  cl_arb_rr #(
      .N(SOURCES)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (held_q),
      .accept_i     (arrival),
      .grant_o      (take),
      .grant_index_o(take_index)
  );

  assign arrival = (take != '0);
  assign arrival_entry = held_entry_q[take_index];

  // A pop in the same cycle makes room for the arrival
  assign pop = access_valid_i && !access_i.write && sel_data && (count_q != '0);
  assign push = arrival && ((count_q != log_count_t'(CL_ERRLOG_ENTRIES)) || pop);
  assign drop = arrival && !push;

  cl_ram_1r1w #(
      .DEPTH(CL_ERRLOG_ENTRIES),
      .WIDTH(EntryBits)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (pop),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (push),
      .waddr_i(write_ptr_q),
      .wdata_i(arrival_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
      overflow_q <= 1'b0;
      done_q <= 1'b0;
      popped_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_q + log_count_t'(push) - log_count_t'(pop);

      if (drop) begin
        overflow_q <= 1'b1;
      end else if (access_valid_i && access_i.write && access_i.full_word && sel_count
                   && access_i.wdata[CL_ERRLOG_OVERFLOW_BIT]) begin
        overflow_q <= 1'b0;
      end

      done_q   <= access_valid_i;
      popped_q <= pop;
      if (access_valid_i) begin
        rdata_q <= '0;
        if (sel_count) begin
          rdata_q[CL_ERRLOG_COUNT_BITS-1:0] <= count_q;
          rdata_q[CL_ERRLOG_OVERFLOW_BIT]   <= overflow_q;
        end
      end
    end
  end

  assign access_done_o = done_q;
  always_comb begin
    access_rdata_o = rdata_q;
    if (popped_q) begin
      access_rdata_o = CL_REG_DATA_BITS'(ram_rdata);
      access_rdata_o[CL_ERRLOG_VALID_BIT] = 1'b1;
    end
  end
  assign log_pending_o = (count_q != '0);

  `CL_ASSERT_INIT(cl_regs_log_layout, EntryBits + 1 == CL_REG_DATA_BITS)
  `CL_ASSERT(cl_regs_log_count_range, count_q <= log_count_t'(CL_ERRLOG_ENTRIES))
  `CL_ASSERT(cl_regs_log_one_take, $onehot0(take))
  `CL_ASSERT(cl_regs_log_take_held, (take & ~held_q) == '0)
  `CL_ASSERT(cl_regs_log_no_ready_before_live, !live_i |-> (log_ready_o == '0))
  `CL_ASSERT(cl_regs_log_empty_before_live, !live_i |-> (held_q == '0))
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_check
    `CL_ASSERT_STABLE(cl_regs_log_source_stable, log_valid_i[s], log_ready_o[s], log_i[s])
    `CL_ASSERT_STABLE(cl_regs_log_held_stable, held_q[s], take[s], held_entry_q[s])
    `CL_ASSERT(cl_regs_log_no_ready_while_held, (held_q[s] && !take[s]) |-> !log_ready_o[s])
  end

endmodule
