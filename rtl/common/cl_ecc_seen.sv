// Error counting filter for a SECDED RAM wrapper. We keep one seen bit per
// word, set by the first flagged read of the word and cleared by its next
// write, so a faulty word is counted once however often it is read. The
// read address is given with the read request and the flags come
// READ_LATENCY cycles later, as the wrappers return them.
`include "cl_assert.svh"

module cl_ecc_seen #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned READ_LATENCY = 2,
    localparam int unsigned AddrBits = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_i,
    input  logic [AddrBits-1:0] write_addr_i,
    input  logic [AddrBits-1:0] read_addr_i,
    input  logic                corrected_i,
    input  logic                uncorrected_i,
    output logic                corrected_o,
    output logic                uncorrected_o
);

  // The wrappers write the RAM a cycle after the request, and a read in that
  // cycle still returns the old word. The clear therefore waits for that
  // read's flags and wins over them, and the first read of the new word
  // finds the bit clear.
  localparam int unsigned ClearDelay = READ_LATENCY + 1;

  typedef logic [AddrBits-1:0] addr_t;

  logic  [       WORDS-1:0] seen_q;
  logic  [       WORDS-1:0] set_word;
  logic  [       WORDS-1:0] clear_word;
  addr_t [READ_LATENCY-1:0] read_addr_q;
  logic  [  ClearDelay-1:0] clear_q;
  addr_t [  ClearDelay-1:0] clear_addr_q;
  addr_t                    flag_addr;
  addr_t                    clear_addr;
  logic                     flagged;
  logic                     first;

  // Address pipelines
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= {clear_q[ClearDelay-2:0], write_i};
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q  <= {read_addr_q[READ_LATENCY-2:0], read_addr_i};
    clear_addr_q <= {clear_addr_q[ClearDelay-2:0], write_addr_i};
  end

  assign flag_addr  = read_addr_q[READ_LATENCY-1];
  assign clear_addr = clear_addr_q[ClearDelay-1];
  assign flagged    = corrected_i || uncorrected_i;

  // Seen bits
  for (genvar w = 0; w < WORDS; w++) begin : g_word
    assign set_word[w]   = flagged && (flag_addr == addr_t'(w));
    assign clear_word[w] = clear_q[ClearDelay-1] && (clear_addr == addr_t'(w));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
    end else begin
      seen_q <= (seen_q | set_word) & ~clear_word;
    end
  end

  assign first = !seen_q[flag_addr];
  assign corrected_o = corrected_i && first;
  assign uncorrected_o = uncorrected_i && first;

  `CL_ASSERT_INIT(cl_ecc_seen_latency, READ_LATENCY >= 2)
  `CL_ASSERT_KNOWN(cl_ecc_seen_controls_known, {write_i, corrected_i, uncorrected_i})
  `CL_ASSERT(cl_ecc_seen_write_addr,
             write_i |-> ((AddrBits + 1)'(write_addr_i) < (AddrBits + 1)'(WORDS)))
  `CL_ASSERT(cl_ecc_seen_flag_addr,
             flagged |-> ((AddrBits + 1)'(flag_addr) < (AddrBits + 1)'(WORDS)))

endmodule
