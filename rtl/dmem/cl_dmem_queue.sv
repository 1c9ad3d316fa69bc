// RAM-backed request queue with withdrawal by key
//
// Entries are kept in a 1R1W RAM and prefetched into a two-entry head, so
// the head is always a flop and pops at full rate. A push into an empty
// queue bypasses the RAM. The queue holds DEPTH + 2 entries in order. Each
// entry's key and alive bit sit in flops beside the RAM, and a kill clears
// the alive bit of every entry with its key, wherever it is. The owner pops
// a dead entry without using it.
`include "cl_assert.svh"

module cl_dmem_queue #(
    parameter type T = logic,
    parameter type K = logic,
    parameter int unsigned DEPTH = 64
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,
    input  K     push_key_i,
    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,
    output logic pop_alive_o,
    input  logic kill_valid_i,
    input  K     kill_key_i
);

  localparam int unsigned Width = $bits(T);
  localparam int unsigned PtrBits = $clog2(DEPTH);
  localparam int unsigned CountBits = $clog2(DEPTH + 1);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountBits = $clog2(HeadDepth + 1);

  logic [      PtrBits-1:0] read_ptr_q;
  logic [      PtrBits-1:0] write_ptr_q;
  logic [    CountBits-1:0] ram_count_q;
  logic                     read_pending_q;
  logic                     ram_empty;
  logic                     bypass;
  logic                     ram_write;
  logic                     ram_read;
  logic                     push;
  logic [        Width-1:0] ram_rdata;

  // Keys and alive bits of the RAM entries and of the read in flight
  K     [        DEPTH-1:0] key_q;
  logic [        DEPTH-1:0] alive_q;
  K                         pending_key_q;
  logic                     pending_alive_q;

  // Head entries
  T     [    HeadDepth-1:0] head_data_q;
  K     [    HeadDepth-1:0] head_key_q;
  logic [    HeadDepth-1:0] head_alive_q;
  logic                     head_read_q;
  logic                     head_write_q;
  logic [HeadCountBits-1:0] head_count_q;
  logic                     head_push;
  logic                     head_pop;
  T                         head_push_data;
  K                         head_push_key;
  logic                     head_push_alive;

  function automatic logic killed(K key, logic kill_valid, K kill_key);
    return kill_valid && (key == kill_key);
  endfunction

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Bypass or RAM write
  assign ram_empty = (ram_count_q == '0);
  assign bypass = ram_empty && !read_pending_q && (head_count_q != HeadCountBits'(HeadDepth));
  assign push_ready_o = bypass || (ram_count_q != CountBits'(DEPTH));
  assign push = push_valid_i && push_ready_o;
  assign ram_write = push && !bypass;

  // Prefetch only when the head has room for the data in flight
  assign ram_read = !ram_empty
                 && ((HeadCountBits + 1)'(head_count_q) + (HeadCountBits + 1)'(read_pending_q)
                     < (HeadCountBits + 1)'(HeadDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      ram_count_q <= '0;
      read_pending_q <= 1'b0;
      alive_q <= '0;
      pending_alive_q <= 1'b0;
    end else begin
      if (ram_write) write_ptr_q <= next_ptr(write_ptr_q);
      if (ram_read) read_ptr_q <= next_ptr(read_ptr_q);
      ram_count_q <= ram_count_q + CountBits'(ram_write) - CountBits'(ram_read);
      read_pending_q <= ram_read;

      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (killed(key_q[i], kill_valid_i, kill_key_i)) alive_q[i] <= 1'b0;
      end
      if (ram_write) alive_q[write_ptr_q] <= !killed(push_key_i, kill_valid_i, kill_key_i);
      if (ram_read) begin
        pending_alive_q <= alive_q[read_ptr_q] &&
            !killed(key_q[read_ptr_q], kill_valid_i, kill_key_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_write) key_q[write_ptr_q] <= push_key_i;
    if (ram_read) pending_key_q <= key_q[read_ptr_q];
  end

  cl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wdata_i(push_data_i)
  );

  // Head
  assign head_push = read_pending_q || (push_valid_i && bypass);
  assign head_push_data = read_pending_q ? T'(ram_rdata) : push_data_i;
  assign head_push_key = read_pending_q ? pending_key_q : push_key_i;
  assign head_push_alive = (read_pending_q ? pending_alive_q : 1'b1) && !killed(
      head_push_key, kill_valid_i, kill_key_i
  );
  assign head_pop = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_read_q  <= 1'b0;
      head_write_q <= 1'b0;
      head_count_q <= '0;
      head_alive_q <= '0;
    end else begin
      if (head_push) head_write_q <= !head_write_q;
      if (head_pop) head_read_q <= !head_read_q;
      head_count_q <= head_count_q + HeadCountBits'(head_push) - HeadCountBits'(head_pop);
      for (int unsigned i = 0; i < HeadDepth; i++) begin
        if (killed(head_key_q[i], kill_valid_i, kill_key_i)) head_alive_q[i] <= 1'b0;
      end
      if (head_push) head_alive_q[head_write_q] <= head_push_alive;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_push) begin
      head_data_q[head_write_q] <= head_push_data;
      head_key_q[head_write_q]  <= head_push_key;
    end
  end

  assign pop_valid_o = (head_count_q != '0);
  assign pop_data_o = head_data_q[head_read_q];
  assign pop_alive_o = head_alive_q[head_read_q] && !killed(
      head_key_q[head_read_q], kill_valid_i, kill_key_i
  );

  `CL_ASSERT_INIT(cl_dmem_queue_depth, DEPTH >= 2)
  `CL_ASSERT(cl_dmem_queue_count_range, ram_count_q <= CountBits'(DEPTH))
  `CL_ASSERT(cl_dmem_queue_head_range, head_count_q <= HeadCountBits'(HeadDepth))
  `CL_ASSERT(cl_dmem_queue_prefetch_room,
             read_pending_q |-> (head_count_q != HeadCountBits'(HeadDepth)))
  `CL_ASSERT(cl_dmem_queue_bypass_exclusive, (push_valid_i && bypass) |-> !read_pending_q)
  `CL_ASSERT(cl_dmem_queue_head_room,
             head_push |-> ((head_count_q != HeadCountBits'(HeadDepth)) || head_pop))
  `CL_ASSERT(cl_dmem_queue_alive_falls,
             (pop_valid_o && !pop_ready_i && !pop_alive_o) |=> (pop_valid_o && !pop_alive_o))
  `CL_ASSERT_STABLE(cl_dmem_queue_pop_stable, pop_valid_o, pop_ready_i, pop_data_o)

endmodule
