// Private memories of one decoder engine
`include "cl_assert.svh"

module cl_dmem_emem
  import cl_ldpc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cl_emem_req_t req_i,
    output cl_emem_rsp_t rsp_o
);

  typedef logic [CL_APP_WIDTH-1:0] app_bits_t;
  typedef logic [CL_Q_WIDTH-1:0] q_bits_t;

  app_bits_t app_rdata;
  q_bits_t   q_rdata;

  // The abort acknowledge is handled in cl_dmem
  wire       unused_abort_ack;
  assign unused_abort_ack = ^req_i.abort_ack;

  // APP values
  cl_ram_1r1w #(
      .DEPTH(CL_APP_DEPTH),
      .WIDTH(CL_APP_WIDTH)
  ) u_app (
      .clk_i  (clk_i),
      .re_i   (req_i.app.re),
      .raddr_i(req_i.app.raddr),
      .rdata_o(app_rdata),
      .we_i   (req_i.app.we),
      .waddr_i(req_i.app.waddr),
      .wdata_i(app_bits_t'(req_i.app.wdata))
  );

  // Q FIFO storage
  cl_ram_1r1w #(
      .DEPTH(CL_Q_DEPTH),
      .WIDTH(CL_Q_WIDTH)
  ) u_q (
      .clk_i  (clk_i),
      .re_i   (req_i.q.re),
      .raddr_i(req_i.q.raddr),
      .rdata_o(q_rdata),
      .we_i   (req_i.q.we),
      .waddr_i(req_i.q.waddr),
      .wdata_i(q_bits_t'(req_i.q.wdata))
  );

  // Edge signs
  cl_ram_1r1w #(
      .DEPTH(CL_SIGN_DEPTH),
      .WIDTH(CL_SIGN_WIDTH)
  ) u_sign (
      .clk_i  (clk_i),
      .re_i   (req_i.sign.re),
      .raddr_i(req_i.sign.raddr),
      .rdata_o(rsp_o.sign),
      .we_i   (req_i.sign.we),
      .waddr_i(req_i.sign.waddr),
      .wdata_i(req_i.sign.wdata)
  );

  // Compressed rows, one bit plane of a layer per word
  cl_ram_1r1w #(
      .DEPTH(CL_MIN_DEPTH),
      .WIDTH(CL_MIN_WIDTH)
  ) u_min (
      .clk_i  (clk_i),
      .re_i   (req_i.row.re),
      .raddr_i(req_i.row.raddr),
      .rdata_o(rsp_o.row),
      .we_i   (req_i.row.we),
      .waddr_i(req_i.row.waddr),
      .wdata_i(req_i.row.wdata)
  );

  assign rsp_o.app = cl_app_word_t'(app_rdata);
  assign rsp_o.q = cl_q_word_t'(q_rdata);

  // No engine abort is requested yet
  assign rsp_o.abort_req = '0;

  `CL_ASSERT(cl_dmem_emem_app_raddr,
             req_i.app.re |-> (req_i.app.raddr < cl_app_addr_t'(CL_APP_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_app_waddr,
             req_i.app.we |-> (req_i.app.waddr < cl_app_addr_t'(CL_APP_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_sign_raddr,
             req_i.sign.re |-> (req_i.sign.raddr < cl_sign_addr_t'(CL_SIGN_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_sign_waddr,
             req_i.sign.we |-> (req_i.sign.waddr < cl_sign_addr_t'(CL_SIGN_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_min_raddr,
             req_i.row.re |-> (req_i.row.raddr < cl_min_addr_t'(CL_MIN_DEPTH)))
  `CL_ASSERT(cl_dmem_emem_min_waddr,
             req_i.row.we |-> (req_i.row.waddr < cl_min_addr_t'(CL_MIN_DEPTH)))
  `CL_ASSERT_KNOWN(cl_dmem_emem_enables_known, {req_i.app.re, req_i.app.we, req_i.q.re, req_i.q.we,
                                                req_i.sign.re, req_i.sign.we, req_i.row.re,
                                                req_i.row.we})

endmodule
