// Ones counts of the valley sweep senses, per job and sweep role
//
// Good counts of the sweep roles are written with their generation, one word
// per job and role. The search owns the port while it reads, so a count that
// arrives then waits in a holding register and is written at the next free
// cycle. Good counts are at least CL_SENSE_BEATS cycles apart, so one holding
// register is enough.
`include "cl_assert.svh"

module cl_vref_table
  import cl_pkg::*, cl_valley_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             count_valid_i,
    input  cl_vref_count_t   count_i,
    input  logic             read_en_i,
    input  cl_valley_addr_t  read_addr_i,
    output cl_valley_entry_t read_entry_o
);

  localparam int unsigned EntryBits = $bits(cl_valley_entry_t);

  // Sweep counts to keep
  logic             sweep_count;
  cl_role_t         sweep_index;
  cl_valley_addr_t  count_addr;
  cl_valley_entry_t count_entry;

  assign sweep_index = count_i.role - CL_ROLE_VALLEY_BASE;
  assign sweep_count = count_valid_i && count_i.ok && (count_i.role >= CL_ROLE_VALLEY_BASE)
      && (sweep_index < cl_role_t'(CL_SWEEP_SENSES_MAX));
  assign count_addr = cl_valley_addr_t'(count_i.owner.job) * cl_valley_addr_t'(CL_SWEEP_SENSES_MAX)
      + cl_valley_addr_t'(sweep_index);
  assign count_entry = '{gen: count_i.owner.gen, ones: count_i.ones};

  // Port arbitration, reads first
  logic             hold_valid_q;
  cl_valley_addr_t  hold_addr_q;
  cl_valley_entry_t hold_entry_q;
  logic             write_en;
  cl_valley_addr_t  write_addr;
  cl_valley_entry_t write_entry;
  logic             hold_load;

  always_comb begin
    write_en = 1'b0;
    write_addr = count_addr;
    write_entry = count_entry;
    hold_load = 1'b0;
    if (read_en_i) begin
      hold_load = sweep_count;
    end else if (hold_valid_q) begin
      write_en = 1'b1;
      write_addr = hold_addr_q;
      write_entry = hold_entry_q;
      hold_load = sweep_count;
    end else begin
      write_en = sweep_count;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load) begin
      hold_valid_q <= 1'b1;
    end else if (write_en) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_load) begin
      hold_addr_q  <= count_addr;
      hold_entry_q <= count_entry;
    end
  end

  // Count RAM
  logic [EntryBits-1:0] ram_rdata;

  cl_ram_1p #(
      .DEPTH(CL_VALLEY_TABLE_DEPTH),
      .WIDTH(EntryBits)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (read_en_i || write_en),
      .we_i   (!read_en_i),
      .addr_i (read_en_i ? read_addr_i : write_addr),
      .wdata_i(write_entry),
      .rdata_o(ram_rdata)
  );

  assign read_entry_o = cl_valley_entry_t'(ram_rdata);

  `CL_ASSERT_KNOWN(cl_vref_table_count_valid_known, count_valid_i)
  `CL_ASSERT_KNOWN(cl_vref_table_read_en_known, read_en_i)
  // One held count at a time
  `CL_ASSERT(cl_vref_table_hold_free, (sweep_count && hold_valid_q) |-> !read_en_i)
  // A search never reads a count that is still held
  `CL_ASSERT(cl_vref_table_read_after_write,
             (read_en_i && hold_valid_q) |-> (read_addr_i != hold_addr_q))
  `CL_ASSERT(cl_vref_table_read_range, read_en_i |-> (int'(read_addr_i) < CL_VALLEY_TABLE_DEPTH))

endmodule
