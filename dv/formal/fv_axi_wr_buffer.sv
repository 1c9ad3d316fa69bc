// Order and no loss or duplication through cl_axi_wr_buffer
`include "fv_assert.svh"

module fv_axi_wr_buffer
  import cl_pkg::*;
(
    input logic       clk_i,
    input logic       restart_i,
    input logic       live_i,
    input logic       data_valid_i,
    input logic [3:0] data_i,
    input logic       claim_i,
    input logic [1:0] claim_len_i,
    input logic       fetch_i,
    input logic       read_i,
    input logic [3:0] pick_i
);

  localparam int unsigned Beats = 4;
  localparam int unsigned CountBits = 5;

  typedef logic [CountBits-1:0] count_t;

  logic       rst_ni;
  logic [3:0] pick_q;

  // A restart resets the block and the checks, with a new pick
  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(restart_i),
      .rst_no   (rst_ni)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) pick_q <= pick_i;
  end

  logic           data_ready;
  logic     [2:0] unclaimed;
  logic           claim;
  logic           fetch;
  logic           read;
  cl_beat_t       rdata;
  count_t         pushes_q;
  count_t         claimed_q;
  count_t         reads_q;

  // Bursts claim only buffered beats, and the W side reads only claimed ones.
  // It fetches with every read and at will in between.
  assign claim = claim_i && (3'(claim_len_i) < unclaimed);
  assign read  = read_i && (reads_q != claimed_q);
  assign fetch = fetch_i || read;

  cl_axi_wr_buffer #(
      .BEATS(Beats)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .live_i      (live_i),
      .data_valid_i(data_valid_i),
      .data_ready_o(data_ready),
      .data_i      (cl_beat_t'(data_i)),
      .unclaimed_o (unclaimed),
      .claim_i     (claim),
      .claim_len_i (4'(claim_len_i)),
      .fetch_i     (fetch),
      .read_i      (read),
      .rdata_o     (rdata)
  );

  // Numbered beats in, claimed and read, the beat taken last cycle, which is
  // still on its way into the RAM, and the data of beat pick
  logic       push;
  logic       writing_q;
  logic       seen_q;
  logic [3:0] seen_data_q;
  logic       pick_read_q;

  assign push = data_valid_i && data_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushes_q <= '0;
      claimed_q <= '0;
      reads_q <= '0;
      seen_q <= 1'b0;
      seen_data_q <= '0;
      pick_read_q <= 1'b0;
      writing_q <= 1'b0;
    end else begin
      writing_q <= push && (pushes_q != '1);
      if (push && (pushes_q != '1)) pushes_q <= pushes_q + 1'b1;
      if (claim && (pushes_q != '1)) claimed_q <= claimed_q + count_t'(claim_len_i) + 1'b1;
      if (read && (reads_q != '1)) reads_q <= reads_q + 1'b1;
      if (push && (pushes_q == count_t'(pick_q))) begin
        seen_q <= 1'b1;
        seen_data_q <= data_i;
      end
      pick_read_q <= read && (reads_q == count_t'(pick_q));
    end
  end

  logic live;
  logic claims_held;
  logic unclaimed_right;
  logic takes_when_room;
  logic pick_match;
  assign live = (pushes_q < count_t'(15));
  assign claims_held = (claimed_q <= pushes_q);
  assign unclaimed_right = (count_t'(unclaimed) == pushes_q - count_t'(writing_q) - claimed_q);
  assign takes_when_room = data_ready == (live_i && ((pushes_q - reads_q) < count_t'(Beats)));
  assign pick_match = !pick_read_q || (seen_q && (rdata[3:0] == seen_data_q));

`ifdef FORMAL
  always_comb begin
    if (rst_ni && live) begin
      assert (claims_held);
      assert (unclaimed_right);
      assert (takes_when_room);
      assert (pick_match);
    end
  end
`else
  `FV_ASSERT(fv_axi_wr_buffer_claims_held, live |-> claims_held)
  `FV_ASSERT(fv_axi_wr_buffer_unclaimed, live |-> unclaimed_right)
  `FV_ASSERT(fv_axi_wr_buffer_room, live |-> takes_when_room)
  `FV_ASSERT(fv_axi_wr_buffer_order, live |-> pick_match)
`endif

  wire unused_rdata;
  assign unused_rdata = ^rdata[CL_AXI_DATA_BITS-1:4];

endmodule
