// Order, no loss or duplication, and withdrawal by key through cl_dmem_queue
`include "fv_assert.svh"

module fv_dmem_queue (
    input logic       clk_i,
    input logic       restart_i,
    input logic       push_valid_i,
    input logic [3:0] push_data_i,
    input logic [1:0] push_key_i,
    input logic       pop_ready_i,
    input logic       kill_valid_i,
    input logic [1:0] kill_key_i,
    input logic [2:0] pick_i
);

  // Two RAM entries, as in the soft request queue, plus the two-entry head
  localparam int unsigned Depth = 2;
  localparam int unsigned CountBits = 4;

  typedef logic [CountBits-1:0] count_t;

  logic       rst_ni;
  logic [2:0] pick_q;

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
`else
  `FV_ASSERT(fv_dmem_queue_counted, live |-> pops_counted)
  `FV_ASSERT(fv_dmem_queue_depth, live |-> within_depth)
  `FV_ASSERT(fv_dmem_queue_in_time, live |-> in_time)
  `FV_ASSERT(fv_dmem_queue_order, live |-> pick_match)
`endif

endmodule
