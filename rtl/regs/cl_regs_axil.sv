// AXI4-Lite subordinate front end
//
// Address, write data and read address are each captured in a one-deep
// holding register, so no ready depends on a valid. A captured write (address
// and data) or read becomes one access to the register core, and the next
// access starts only after the response handshake. When a read and a write
// both wait, they take turns.
`include "cl_assert.svh"

module cl_regs_axil
  import cl_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic [ 2:0] s_axil_awprot_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    input  logic [ 2:0] s_axil_arprot_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,

    input  logic           access_ready_i,
    output logic           access_valid_o,
    output cl_reg_access_t access_o,
    input  logic           access_done_i,
    input  cl_reg_data_t   access_rdata_i,
    input  logic           access_error_i
);

  logic                 aw_full_q;
  cl_reg_addr_t         aw_addr_q;
  logic                 w_full_q;
  cl_reg_data_t         w_data_q;
  logic           [3:0] w_strb_q;
  logic                 ar_full_q;
  cl_reg_addr_t         ar_addr_q;

  logic                 busy_q;
  logic                 last_write_q;
  logic                 access_valid_q;
  cl_reg_access_t       access_q;

  logic                 b_valid_q;
  logic           [1:0] b_resp_q;
  logic                 r_valid_q;
  cl_reg_data_t         r_data_q;
  logic           [1:0] r_resp_q;

  logic                 aw_take;
  logic                 w_take;
  logic                 ar_take;
  logic                 write_waiting;
  logic                 read_waiting;
  logic                 pick_write;
  logic                 start;
  logic                 b_take;
  logic                 r_take;

  // Protection bits are not checked
  wire                  unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  // Holding registers
  assign s_axil_awready_o = live_i && !aw_full_q;
  assign s_axil_wready_o = live_i && !w_full_q;
  assign s_axil_arready_o = live_i && !ar_full_q;

  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  // Access start, reads and writes alternate
  assign write_waiting = aw_full_q && w_full_q;
  assign read_waiting = ar_full_q;
  assign pick_write = write_waiting && (!read_waiting || !last_write_q);
  assign start = live_i && !busy_q && access_ready_i && (write_waiting || read_waiting);

  assign b_take = b_valid_q && s_axil_bready_i;
  assign r_take = r_valid_q && s_axil_rready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      ar_full_q <= 1'b0;
      busy_q <= 1'b0;
      last_write_q <= 1'b0;
      access_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= CL_AXIL_OKAY;
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= CL_AXIL_OKAY;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
      end else if (start && pick_write) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
      end else if (start && pick_write) begin
        w_full_q <= 1'b0;
      end

      if (ar_take) begin
        ar_full_q <= 1'b1;
      end else if (start && !pick_write) begin
        ar_full_q <= 1'b0;
      end

      if (start) begin
        busy_q <= 1'b1;
        last_write_q <= pick_write;
      end else if (b_take || r_take) begin
        busy_q <= 1'b0;
      end

      access_valid_q <= start;

      // Response
      if (access_done_i && access_q.write) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= access_error_i ? CL_AXIL_SLVERR : CL_AXIL_OKAY;
      end else if (b_take) begin
        b_valid_q <= 1'b0;
      end

      if (access_done_i && !access_q.write) begin
        r_valid_q <= 1'b1;
        r_data_q  <= access_error_i ? '0 : access_rdata_i;
        r_resp_q  <= access_error_i ? CL_AXIL_SLVERR : CL_AXIL_OKAY;
      end else if (r_take) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // Captured payloads
  always_ff @(posedge clk_i) begin
    if (aw_take) aw_addr_q <= s_axil_awaddr_i;
    if (w_take) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
    if (ar_take) ar_addr_q <= s_axil_araddr_i;
    if (start) begin
      access_q.write <= pick_write;
      access_q.full_word <= !pick_write || (w_strb_q == 4'hF);
      access_q.addr <= pick_write ? aw_addr_q : ar_addr_q;
      access_q.wdata <= w_data_q;
    end
  end

  assign access_valid_o = access_valid_q;
  assign access_o = access_q;

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  `CL_ASSERT_STABLE(cl_regs_axil_b_stable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `CL_ASSERT_STABLE(cl_regs_axil_r_stable, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o,
                                                                              s_axil_rresp_o})
  `CL_ASSERT(cl_regs_axil_done_when_busy, access_done_i |-> (busy_q && !b_valid_q && !r_valid_q))
  `CL_ASSERT(cl_regs_axil_one_response, !(b_valid_q && r_valid_q))
  `CL_ASSERT(cl_regs_axil_no_ready_before_live,
             !live_i |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o))

endmodule
