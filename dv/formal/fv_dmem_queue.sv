// Order, no loss or duplication, and withdrawal by key through cl_dmem_queue
`include "fv_assert.svh"

module fv_dmem_queue #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned PICK_BITS = 3
) (
    input logic                 clk_i,
    input logic                 restart_i,
    input logic                 push_valid_i,
    input logic [          3:0] push_data_i,
    input logic [          1:0] push_key_i,
    input logic                 pop_ready_i,
    input logic                 kill_valid_i,
    input logic [          1:0] kill_key_i,
    input logic [PICK_BITS-1:0] pick_i
);

  localparam int unsigned Depth = DEPTH;
  localparam int unsigned CountBits = PICK_BITS + 1;

  typedef logic [CountBits-1:0] count_t;

  logic                 rst_ni;
  logic [PICK_BITS-1:0] pick_q;

  // A restart resets the block and the checks, with a new pick
  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(restart_i),
      .rst_no   (rst_ni)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) pick_q <= pick_i;
  end

  logic       push_ready;
  logic       pop_valid;
  logic [3:0] pop_data;
  logic       pop_alive;

  cl_dmem_queue #(
      .T    (logic [3:0]),
      .K    (logic [1:0]),
      .DEPTH(Depth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .push_key_i  (push_key_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .pop_alive_o (pop_alive),
      .kill_valid_i(kill_valid_i),
      .kill_key_i  (kill_key_i)
  );

  // Numbered pushes and pops, and the entry numbered pick with its key and
  // whether a kill of that key came since its push
  logic         push;
  logic         pop;
  count_t       pushes_q;
  count_t       pops_q;
  logic         seen_q;
  logic   [3:0] seen_data_q;
  logic   [1:0] seen_key_q;
  logic         seen_killed_q;
  logic         pick_push;
  logic         pick_pop;

  assign push = push_valid_i && push_ready;
  assign pop = pop_valid && pop_ready_i;
  assign pick_push = push && (pushes_q == count_t'(pick_q));
  assign pick_pop = pop && (pops_q == count_t'(pick_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushes_q <= '0;
      pops_q <= '0;
      seen_q <= 1'b0;
      seen_data_q <= '0;
      seen_key_q <= '0;
      seen_killed_q <= 1'b0;
    end else begin
      if (push && (pushes_q != '1)) pushes_q <= pushes_q + 1'b1;
      if (pop && (pops_q != '1)) pops_q <= pops_q + 1'b1;
      if (pick_push) begin
        seen_q <= 1'b1;
        seen_data_q <= push_data_i;
        seen_key_q <= push_key_i;
        seen_killed_q <= kill_valid_i && (kill_key_i == push_key_i);
      end else if (seen_q && kill_valid_i && (kill_key_i == seen_key_q)) begin
        seen_killed_q <= 1'b1;
      end
    end
  end

  // Cycles in which entries are held and none is shown
  logic [1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= ((pops_q != pushes_q) && !pop_valid) ? wait_q + 1'b1 : '0;
    end
  end

  logic live;
  logic pops_counted;
  logic within_depth;
  logic in_time;
  logic pick_match;
  assign live = (pushes_q != '1);
  assign pops_counted = (pops_q <= pushes_q) && (!pop_valid || (pops_q != pushes_q));
  // The queue holds Depth + 2 entries, and shows a held entry within a cycle
  assign within_depth = !push || ((pushes_q - pops_q) < count_t'(Depth + 2));
  assign in_time = (wait_q < 2'd2);
  assign pick_match = !pick_pop || (seen_q && (pop_data == seen_data_q)
      && (pop_alive == !(seen_killed_q || (kill_valid_i && (kill_key_i == seen_key_q)))));

`ifdef FORMAL
  always_comb begin
    if (rst_ni && live) begin
      assert (pops_counted);
      assert (within_depth);
      assert (in_time);
      assert (pick_match);
    end
  end

  // The induction needs the queue's state against the counters, and the
  // picked entry's place: in the head, in the RAM read in flight or in the
  // RAM behind them
  localparam int unsigned PtrBits = $clog2(Depth);

  typedef logic [PtrBits-1:0] ptr_t;

  count_t held;
  count_t ahead;
  count_t in_ram;
  ptr_t   place;
  logic   head_place;
  logic   picked_held;

  assign held = count_t'(u_queue.head_count_q) + count_t'(u_queue.read_pending_q)
      + count_t'(u_queue.ram_count_q);
  assign ahead = count_t'(pick_q) - pops_q;
  assign in_ram = ahead - count_t'(u_queue.head_count_q) - count_t'(u_queue.read_pending_q);
  assign place = ptr_t'((int'(u_queue.read_ptr_q) + int'(in_ram)) % Depth);
  assign head_place = u_queue.head_read_q ^ ahead[0];
  assign picked_held = seen_q && (pops_q <= count_t'(pick_q));

  always_comb begin
    if (rst_ni && live) begin
      assert (pushes_q - pops_q == held);
      assert (int'(u_queue.ram_count_q) <= Depth);
      assert (int'(u_queue.head_count_q) + int'(u_queue.read_pending_q) <= 2);
      assert (int'(u_queue.write_ptr_q)
          == (int'(u_queue.read_ptr_q) + int'(u_queue.ram_count_q)) % Depth);
      assert (u_queue.head_write_q == (u_queue.head_read_q ^ (u_queue.head_count_q == 2'd1)));
      assert ((u_queue.head_count_q != '0) || u_queue.read_pending_q
          || (u_queue.ram_count_q == '0));
      assert ((wait_q == '0) || (u_queue.head_count_q != '0));
      assert (seen_q == (pushes_q > count_t'(pick_q)));
      if (picked_held) begin
        if (ahead < count_t'(u_queue.head_count_q)) begin
          assert (u_queue.head_data_q[head_place] == seen_data_q);
          assert (u_queue.head_key_q[head_place] == seen_key_q);
          assert (u_queue.head_alive_q[head_place] == !seen_killed_q);
        end else if (u_queue.read_pending_q && (ahead == count_t'(u_queue.head_count_q))) begin
          assert (u_queue.ram_rdata == seen_data_q);
          assert (u_queue.pending_key_q == seen_key_q);
          assert (u_queue.pending_alive_q == !seen_killed_q);
        end else begin
          assert (u_queue.u_ram.g_flop.mem_q[place] == seen_data_q);
          assert (u_queue.key_q[place] == seen_key_q);
          assert (u_queue.alive_q[place] == !seen_killed_q);
        end
      end
    end
  end
`else
  `FV_ASSERT(fv_dmem_queue_counted, live |-> pops_counted)
  `FV_ASSERT(fv_dmem_queue_depth, live |-> within_depth)
  `FV_ASSERT(fv_dmem_queue_in_time, live |-> in_time)
  `FV_ASSERT(fv_dmem_queue_order, live |-> pick_match)
`endif

endmodule
