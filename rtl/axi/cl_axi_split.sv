// Request splitter: one client request into INCR bursts of at most 16
// beats that never cross a 4 KB boundary
`include "cl_assert.svh"

module cl_axi_split
  import cl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  cl_axi_req_t req_i,

    output logic                             burst_valid_o,
    input  logic                             burst_ready_i,
    output logic [     CL_AXI_ADDR_BITS-1:0] burst_addr_o,
    output logic [CL_AXI_BURST_LEN_BITS-1:0] burst_len_o,
    output logic                             burst_last_o
);

  localparam int unsigned BeatBytesBits = $clog2(CL_AXI_STRB_BITS);
  localparam int unsigned PageBits = 12;
  localparam int unsigned PageBeats = (1 << PageBits) / CL_AXI_STRB_BITS;
  localparam int unsigned MaxBurstBeats = CL_AXI_BURST_BEATS;

  typedef logic [CL_AXI_REQ_BEATS_BITS-1:0] beats_t;

  logic                                      active_q;
  logic   [CL_AXI_ADDR_BITS-1:BeatBytesBits] beat_addr_q;
  beats_t                                    remaining_q;
  beats_t                                    to_boundary;
  beats_t                                    beats;
  logic                                      take;
  logic                                      finish;
  logic                                      load;

  // Beats up to the next 4 KB boundary, 1 to 128
  assign to_boundary = beats_t'(PageBeats) - beats_t'(beat_addr_q[PageBits-1:BeatBytesBits]);

  always_comb begin
    beats = remaining_q;
    if (beats > beats_t'(MaxBurstBeats)) beats = beats_t'(MaxBurstBeats);
    if (beats > to_boundary) beats = to_boundary;
  end

  assign burst_valid_o = active_q;
  assign burst_addr_o = {beat_addr_q, BeatBytesBits'(0)};
  assign burst_len_o = 4'(beats - 1'b1);
  assign burst_last_o = (remaining_q == beats);

  assign take = burst_valid_o && burst_ready_i;
  assign finish = take && burst_last_o;
  assign req_ready_o = !active_q || finish;
  assign load = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_addr_q <= '0;
      remaining_q <= '0;
    end else begin
      if (load) begin
        active_q <= 1'b1;
        beat_addr_q <= req_i.addr[CL_AXI_ADDR_BITS-1:BeatBytesBits];
        remaining_q <= req_i.beats;
      end else if (take) begin
        active_q <= !finish;
        beat_addr_q <= beat_addr_q + (CL_AXI_ADDR_BITS - BeatBytesBits)'(beats);
        remaining_q <= remaining_q - beats;
      end
    end
  end

  `CL_ASSERT(cl_axi_split_req_beats, load |-> (req_i.beats != '0))
  `CL_ASSERT(cl_axi_split_req_aligned, load |-> (req_i.addr[BeatBytesBits-1:0] == '0))
  `CL_ASSERT(cl_axi_split_no_4k_cross, burst_valid_o |-> (beats_t'(burst_len_o) < to_boundary))
  `CL_ASSERT(cl_axi_split_burst_nonempty, burst_valid_o |-> (remaining_q != '0))
  `CL_ASSERT_STABLE(cl_axi_split_burst_stable, burst_valid_o, burst_ready_i, {
                    burst_addr_o, burst_len_o, burst_last_o})

endmodule
