// AXI4-Lite manager for register access from the tests
module cl_tb_axil
  import cl_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        awvalid_o,
    input  logic        awready_i,
    output logic [15:0] awaddr_o,
    output logic [ 2:0] awprot_o,
    output logic        wvalid_o,
    input  logic        wready_i,
    output logic [31:0] wdata_o,
    output logic [ 3:0] wstrb_o,
    input  logic        bvalid_i,
    output logic        bready_o,
    input  logic [ 1:0] bresp_i,
    output logic        arvalid_o,
    input  logic        arready_i,
    output logic [15:0] araddr_o,
    output logic [ 2:0] arprot_o,
    input  logic        rvalid_i,
    output logic        rready_o,
    input  logic [31:0] rdata_i,
    input  logic [ 1:0] rresp_i
);

  // Knobs
  int       delay_max = 2;
  int       ready_pct = 80;
  int       timeout = 4000;

  tb_random rng;
  int       accesses;

  initial begin
    accesses = 0;
    rng = new(64'hA11E);
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    bready_o = 1'b0;
    arvalid_o = 1'b0;
    rready_o = 1'b0;
    awaddr_o = '0;
    awprot_o = '0;
    wdata_o = '0;
    wstrb_o = '0;
    araddr_o = '0;
    arprot_o = '0;
  end

  function automatic void seed(longint unsigned value);
    rng = new(value);
  endfunction

  // Run one access on the bus; ok is low when reset or the timeout cut it short. Outputs
  // change only at the falling edge: Verilator commits nonblocking assignments made by
  // different statements of a suspended task in code order, which loses a valid raised
  // in the same time step as the previous access lowered it.
  task automatic serve(axil_request_t request);
    bit ok;
    bit aw_done;
    bit w_done;
    int aw_delay;
    int w_delay;
    int waited;
    logic [1:0] resp;
    logic [31:0] data;
    ok = 1'b1;
    resp = 2'b11;
    data = '0;
    waited = 0;
    if (!request.no_delay) @(negedge clk_i);
    if (request.write) begin
      aw_delay = request.no_delay ? 0 : rng.range(0, delay_max);
      w_delay = request.no_delay ? 0 : rng.range(0, delay_max);
      aw_done = 1'b0;
      w_done = 1'b0;
      awaddr_o = request.addr;
      awprot_o = 3'b000;
      wdata_o = request.data;
      wstrb_o = request.strb;
      awvalid_o = (aw_delay == 0);
      wvalid_o = (w_delay == 0);
      while (!(aw_done && w_done)) begin
        @(posedge clk_i);
        if (!rst_ni) begin
          ok = 1'b0;
          break;
        end
        if (awvalid_o && awready_i) aw_done = 1'b1;
        if (wvalid_o && wready_i) w_done = 1'b1;
        if (aw_delay > 0) aw_delay--;
        if (w_delay > 0) w_delay--;
        if (++waited > timeout) begin
          tb_fail($sformatf(
                  "AXI4-Lite write 0x%04h not accepted in %0d cycles", request.addr, timeout));
          ok = 1'b0;
          break;
        end
        @(negedge clk_i);
        awvalid_o = !aw_done && aw_delay == 0;
        wvalid_o  = !w_done && w_delay == 0;
      end
      if (ok) @(negedge clk_i);
      awvalid_o = 1'b0;
      wvalid_o = 1'b0;
      waited = 0;
      while (ok) begin
        bready_o = request.no_delay ? 1'b1 : rng.chance(ready_pct);
        @(posedge clk_i);
        if (!rst_ni) begin
          ok = 1'b0;
          break;
        end
        if (bvalid_i && bready_o) begin
          resp = bresp_i;
          break;
        end
        if (++waited > timeout) begin
          tb_fail($sformatf(
                  "AXI4-Lite write 0x%04h got no response in %0d cycles", request.addr, timeout));
          ok = 1'b0;
        end
        @(negedge clk_i);
      end
    end else begin
      repeat (request.no_delay ? 0 : rng.range(0, delay_max)) @(negedge clk_i);
      araddr_o  = request.addr;
      arprot_o  = 3'b000;
      arvalid_o = 1'b1;
      forever begin
        @(posedge clk_i);
        if (!rst_ni) begin
          ok = 1'b0;
          break;
        end
        if (arready_i) break;
        if (++waited > timeout) begin
          tb_fail($sformatf(
                  "AXI4-Lite read 0x%04h not accepted in %0d cycles", request.addr, timeout));
          ok = 1'b0;
          break;
        end
      end
      @(negedge clk_i);
      arvalid_o = 1'b0;
      waited = 0;
      while (ok) begin
        rready_o = request.no_delay ? 1'b1 : rng.chance(ready_pct);
        @(posedge clk_i);
        if (!rst_ni) begin
          ok = 1'b0;
          break;
        end
        if (rvalid_i && rready_o) begin
          data = rdata_i;
          resp = rresp_i;
          break;
        end
        if (++waited > timeout) begin
          tb_fail($sformatf("AXI4-Lite read 0x%04h got no data in %0d cycles", request.addr, timeout
                  ));
          ok = 1'b0;
        end
        @(negedge clk_i);
      end
    end
    @(negedge clk_i);
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    bready_o = 1'b0;
    arvalid_o = 1'b0;
    rready_o = 1'b0;
    axil_result_data[request.ticket] = data;
    axil_result_resp[request.ticket] = resp;
    axil_result_ok[request.ticket] = ok;
    accesses++;
  endtask

  // Accesses queued through regbus, served in order
  initial begin
    forever begin
      axil_request_t request;
      wait (axil_queue.size() != 0);
      request = axil_queue.pop_front();
      serve(request);
      regbus::check(request);
      axil_served++;
    end
  end

  // Subordinate outputs hold while waiting, and a response comes only for an access the
  // subordinate took since the last reset
  logic        b_hold_q;
  logic [ 1:0] b_payload_q;
  logic        r_hold_q;
  logic [33:0] r_payload_q;
  int          aw_taken_q;
  int          w_taken_q;
  int          b_taken_q;
  int          ar_taken_q;
  int          r_taken_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_hold_q <= 1'b0;
      r_hold_q <= 1'b0;
      aw_taken_q <= 0;
      w_taken_q <= 0;
      b_taken_q <= 0;
      ar_taken_q <= 0;
      r_taken_q <= 0;
    end else begin
      if (b_hold_q && (!bvalid_i || bresp_i != b_payload_q))
        tb_fail("AXI4-Lite B changed before bready");
      if (r_hold_q && (!rvalid_i || {rdata_i, rresp_i} != r_payload_q))
        tb_fail("AXI4-Lite R changed before rready");
      if (bvalid_i && (b_taken_q >= aw_taken_q || b_taken_q >= w_taken_q))
        tb_fail("AXI4-Lite B response with no write taken");
      if (rvalid_i && r_taken_q >= ar_taken_q) tb_fail("AXI4-Lite R response with no read taken");
      aw_taken_q <= aw_taken_q + int'(awvalid_o && awready_i);
      w_taken_q <= w_taken_q + int'(wvalid_o && wready_i);
      b_taken_q <= b_taken_q + int'(bvalid_i && bready_o);
      ar_taken_q <= ar_taken_q + int'(arvalid_o && arready_i);
      r_taken_q <= r_taken_q + int'(rvalid_i && rready_o);
      b_hold_q <= bvalid_i && !bready_o;
      b_payload_q <= bresp_i;
      r_hold_q <= rvalid_i && !rready_o;
      r_payload_q <= {rdata_i, rresp_i};
    end
  end

endmodule
