// Reset of a proof harness, in the first cycle and on restart
module fv_reset (
    input  logic clk_i,
    input  logic restart_i,
    output logic rst_no
);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_no = !(init_q || restart_i);

endmodule
