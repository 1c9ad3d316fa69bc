// Ordering and no loss or duplication through cl_fifo
`include "cl_assert.svh"

module fv_fifo (
    input logic       clk_i,
    input logic       push_valid_i,
    input logic [3:0] push_data_i,
    input logic       pop_ready_i,
    input logic [3:0] pick_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CountBits = 5;

  // Reset in the first cycle, then a pick held for the whole run
  logic                 rst_ni;
  logic [          3:0] pick_q;
  logic                 push_ready;
  logic                 pop_valid;
  logic [          3:0] pop_data;
  logic [          1:0] count;
  logic [CountBits-1:0] pushes_q;
  logic [CountBits-1:0] pops_q;
  logic                 seen_q;
  logic [          3:0] seen_data_q;
  logic                 push;
  logic                 pop;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) pick_q <= pick_i;
  end

  cl_fifo #(
      .T    (logic [3:0]),
      .DEPTH(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;

  // Numbered pushes and pops, and the data of push number pick
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushes_q <= '0;
      pops_q <= '0;
      seen_q <= 1'b0;
      seen_data_q <= '0;
    end else begin
      if (push && (pushes_q != '1)) pushes_q <= pushes_q + 1'b1;
      if (pop && (pops_q != '1)) pops_q <= pops_q + 1'b1;
      if (push && (pushes_q == CountBits'(pick_q))) begin
        seen_q <= 1'b1;
        seen_data_q <= push_data_i;
      end
    end
  end

  logic pick_popped;
  logic held_matches;
  assign pick_popped  = pop && (pops_q == CountBits'(pick_q));
  assign held_matches = (CountBits'(count) == pushes_q - pops_q);

`ifdef FORMAL
  // The induction needs the picked entry's place in the storage
  logic [CountBits-1:0] ahead;
  logic [CountBits-1:0] place;
  assign ahead = CountBits'(pick_q) - pops_q;
  assign place = CountBits'((int'(u_fifo.read_ptr_q) + int'(ahead)) % Depth);

  always_comb begin
    if (rst_ni && (pushes_q != '1)) begin
      assert (pops_q <= pushes_q);
      assert (held_matches);
      assert (!pick_popped || (seen_q && (pop_data == seen_data_q)));
      assert (int'(u_fifo.read_ptr_q) < Depth);
      assert (int'(u_fifo.write_ptr_q) < Depth);
      assert (int'(u_fifo.count_q) <= Depth);
      assert (int'(u_fifo.write_ptr_q) == (int'(u_fifo.read_ptr_q) + int'(u_fifo.count_q)) % Depth);
      assert (pushes_q - pops_q == CountBits'(u_fifo.count_q));
      assert (seen_q == (pushes_q > CountBits'(pick_q)));
      if (seen_q && (pops_q <= CountBits'(pick_q))) begin
        assert (u_fifo.entries_q[2'(place)] == seen_data_q);
      end
    end
  end
`else
  `CL_ASSERT(fv_fifo_no_extra_pop, (pushes_q != '1) |-> (pops_q <= pushes_q))
  `CL_ASSERT(fv_fifo_count, (pushes_q != '1) |-> held_matches)
  `CL_ASSERT(fv_fifo_order,
             ((pushes_q != '1) && pick_popped) |-> (seen_q && (pop_data == seen_data_q)))
`endif

endmodule
