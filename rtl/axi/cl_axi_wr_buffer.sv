// Write buffer of one client
//
// Beats are taken from the client as long as there is room and pass one
// register on their way into the RAM. A burst claims its beats when its
// address is issued, which is only allowed once they are all written, so the
// W channel never waits for the client. The W side reads claimed beats in
// order and sees the RAM output directly. It fetches the next beat whenever a
// burst is open and reads it only when its queue takes it, so that WREADY
// never reaches the RAM.
`include "cl_assert.svh"

module cl_axi_wr_buffer
  import cl_pkg::*;
#(
    parameter int unsigned BEATS = 32,
    localparam int unsigned CountBits = $clog2(BEATS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    input  logic     data_valid_i,
    output logic     data_ready_o,
    input  cl_beat_t data_i,

    output logic [            CountBits-1:0] unclaimed_o,
    input  logic                             claim_i,
    input  logic [CL_AXI_BURST_LEN_BITS-1:0] claim_len_i,

    input  logic     fetch_i,
    input  logic     read_i,
    output cl_beat_t rdata_o
);

  localparam int unsigned PtrBits = $clog2(BEATS);

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [CountBits-1:0] count_t;

  ptr_t     write_ptr_q;
  ptr_t     read_ptr_q;
  count_t   held_q;
  count_t   unclaimed_q;
  count_t   claimed_q;
  logic     push;

  // Input stage
  logic     stage_valid_q;
  cl_beat_t stage_data_q;

  assign data_ready_o = live_i && (held_q != count_t'(BEATS));
  assign push = data_valid_i && data_ready_o;
  assign unclaimed_o = unclaimed_q;

  cl_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(CL_AXI_DATA_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (fetch_i),
      .raddr_i(read_ptr_q),
      .rdata_o(rdata_o),
      .we_i   (stage_valid_q),
      .waddr_i(write_ptr_q),
      .wdata_i(stage_data_q)
  );

  // A beat is written the cycle after it is taken, so that no RAM pin is
  // driven straight from a port. Room counts it from the handshake, and it
  // becomes claimable only once written.
  always_ff @(posedge clk_i) begin
    stage_data_q <= data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      held_q <= '0;
      unclaimed_q <= '0;
      claimed_q <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= push;
      if (stage_valid_q) write_ptr_q <= write_ptr_q + 1'b1;
      if (read_i) read_ptr_q <= read_ptr_q + 1'b1;
      held_q <= held_q + count_t'(push) - count_t'(read_i);
      unclaimed_q <= unclaimed_q + count_t'(stage_valid_q)
                     - (claim_i ? count_t'(claim_len_i) + 1'b1 : '0);
      claimed_q <= claimed_q + (claim_i ? count_t'(claim_len_i) + 1'b1 : '0) - count_t'(read_i);
    end
  end

  `CL_ASSERT_INIT(cl_axi_wr_buffer_power_of_two, BEATS == (1 << PtrBits))
  `CL_ASSERT(cl_axi_wr_buffer_no_overflow, held_q <= count_t'(BEATS))
  `CL_ASSERT(cl_axi_wr_buffer_claim_held, claim_i |-> (count_t'(claim_len_i) < unclaimed_q))
  `CL_ASSERT(cl_axi_wr_buffer_read_claimed, read_i |-> (claimed_q != '0))
  `CL_ASSERT(cl_axi_wr_buffer_read_fetched, read_i |-> fetch_i)
  `CL_ASSERT(cl_axi_wr_buffer_balance,
             (32'(claimed_q) + 32'(unclaimed_q) + 32'(stage_valid_q)) == 32'(held_q))
  `CL_ASSERT(cl_axi_wr_buffer_stage_slot_free,
             stage_valid_q |-> ((32'(claimed_q) + 32'(unclaimed_q)) < BEATS))
  `CL_ASSERT_STABLE(cl_axi_wr_buffer_data_stable, data_valid_i, data_ready_o, data_i)

endmodule
