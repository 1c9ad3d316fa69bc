// Pipelined ones count of a wide word
//
// Three register stages: byte counts, sums of eight bytes, and the total. The
// data registers carry no reset because the valid pipeline qualifies them.
`include "cl_assert.svh"

module cl_popcount #(
    parameter  int unsigned Width     = 256,
    localparam int unsigned CountBits = $clog2(Width + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [    Width-1:0] bits_i,
    output logic                 valid_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned GroupBits = 8;
  localparam int unsigned Groups = Width / GroupBits;
  localparam int unsigned GroupsPerPart = 8;
  localparam int unsigned Parts = Groups / GroupsPerPart;
  localparam int unsigned GroupCountBits = $clog2(GroupBits + 1);
  localparam int unsigned PartCountBits = $clog2(GroupBits * GroupsPerPart + 1);
  localparam int unsigned Stages = 3;

  logic [Stages-1:0] valid_q;

  // Stage 1: byte counts
  logic [Groups-1:0][GroupCountBits-1:0] group_count_d;
  logic [Groups-1:0][GroupCountBits-1:0] group_count_q;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_count_d[g] = '0;
      for (int unsigned b = 0; b < GroupBits; b++) begin
        group_count_d[g] += GroupCountBits'(bits_i[g*GroupBits+b]);
      end
    end
  end

  // Stage 2: part sums
  logic [Parts-1:0][PartCountBits-1:0] part_count_d;
  logic [Parts-1:0][PartCountBits-1:0] part_count_q;

  always_comb begin
    for (int unsigned p = 0; p < Parts; p++) begin
      part_count_d[p] = '0;
      for (int unsigned g = 0; g < GroupsPerPart; g++) begin
        part_count_d[p] += PartCountBits'(group_count_q[p*GroupsPerPart+g]);
      end
    end
  end

  // Stage 3: total
  logic [CountBits-1:0] count_d;
  logic [CountBits-1:0] count_q;

  always_comb begin
    count_d = '0;
    for (int unsigned p = 0; p < Parts; p++) begin
      count_d += CountBits'(part_count_q[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) group_count_q <= group_count_d;
    if (valid_q[0]) part_count_q <= part_count_d;
    if (valid_q[1]) count_q <= count_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign count_o = count_q;

  `CL_ASSERT_KNOWN(cl_popcount_valid_known, valid_i)
  `CL_ASSERT_INIT(cl_popcount_width, (Width % (GroupBits * GroupsPerPart)) == 0)

endmodule
