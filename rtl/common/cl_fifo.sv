// Flop FIFO with valid/ready on both sides
`include "cl_assert.svh"

module cl_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 push_valid_i,
    output logic                 push_ready_o,
    input  T                     push_data_i,
    output logic                 pop_valid_o,
    input  logic                 pop_ready_i,
    output T                     pop_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  T                     entries_q   [DEPTH];
  logic [  PtrBits-1:0] read_ptr_q;
  logic [  PtrBits-1:0] write_ptr_q;
  logic [CountBits-1:0] count_q;
  logic                 push;
  logic                 pop;

  assign push_ready_o = (count_q != CountBits'(DEPTH));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = entries_q[read_ptr_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountBits'(push) - CountBits'(pop);
    end
  end

  // Storage needs no reset
  always_ff @(posedge clk_i) begin
    if (push) entries_q[write_ptr_q] <= push_data_i;
  end

  `CL_ASSERT(cl_fifo_count_range, int'(count_q) <= int'(DEPTH))
  `CL_ASSERT_STABLE(cl_fifo_pop_stable, pop_valid_o, pop_ready_i, pop_data_o)

endmodule
