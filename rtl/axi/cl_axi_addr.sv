// AR or AW channel of the AXI4 manager: client pick and address register
`include "cl_assert.svh"

module cl_axi_addr
  import cl_pkg::*;
#(
    parameter int unsigned CLIENTS = 2,
    localparam int unsigned ClientBits = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [CLIENTS-1:0]                            eligible_i,
    input  logic [CLIENTS-1:0][     CL_AXI_ADDR_BITS-1:0] addr_i,
    input  logic [CLIENTS-1:0][CL_AXI_BURST_LEN_BITS-1:0] len_i,
    output logic [CLIENTS-1:0]                            grant_o,

    output logic                        valid_o,
    input  logic                        ready_i,
    output logic [  CL_AXI_ID_BITS-1:0] id_o,
    output logic [CL_AXI_ADDR_BITS-1:0] addr_o,
    output logic [                 7:0] len_o
);

  logic                             valid_q;
  logic [       CL_AXI_ID_BITS-1:0] id_q;
  logic [     CL_AXI_ADDR_BITS-1:0] addr_q;
  logic [CL_AXI_BURST_LEN_BITS-1:0] len_q;
  logic                             open;
  logic [           ClientBits-1:0] grant_index;
  logic                             load;

  // One burst per cycle
  assign open = !valid_q || ready_i;

  cl_arb_rr #(
      .N(CLIENTS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (open ? eligible_i : '0),
      .accept_i     (load),
      .grant_o      (grant_o),
      .grant_index_o(grant_index)
  );

  assign load = (grant_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      id_q <= '0;
      addr_q <= '0;
      len_q <= '0;
    end else if (open) begin
      valid_q <= load;
      if (load) begin
        id_q   <= CL_AXI_ID_BITS'(grant_index);
        addr_q <= addr_i[grant_index];
        len_q  <= len_i[grant_index];
      end
    end
  end

  assign valid_o = valid_q;
  assign id_o = id_q;
  assign addr_o = addr_q;
  assign len_o = 8'(len_q);

  `CL_ASSERT_STABLE(cl_axi_addr_stable, valid_o, ready_i, {id_o, addr_o, len_o})
  `CL_ASSERT(cl_axi_addr_no_4k_cross, valid_o |-> ((32'(addr_o[11:5]) + 32'(len_o)) < 128))
  `CL_ASSERT(cl_axi_addr_max_len, valid_o |-> (len_o < 8'd16))
  `CL_ASSERT(cl_axi_addr_grant_eligible, (grant_o & ~eligible_i) == '0)

endmodule
