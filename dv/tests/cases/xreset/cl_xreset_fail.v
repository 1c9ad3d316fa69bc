// Ready from a flop without reset, and valid from a reset flop that takes
// the unknown ready on the first edge after reset
module cl_xreset_fail(clk_i, rst_ni, out_valid_o, out_ready_o);
  input clk_i;
  input rst_ni;
  output out_valid_o;
  output out_ready_o;
  wire valid_qn;
  wire ready_qn;
  wire high;

  TIEHIx1_ASAP7_75t_R u_high (
    .H(high)
  );
  DFFASRHQNx1_ASAP7_75t_R u_valid (
    .CLK(clk_i),
    .D(ready_qn),
    .RESETN(rst_ni),
    .SETN(high),
    .QN(valid_qn)
  );
  DFFHQNx1_ASAP7_75t_R u_ready (
    .CLK(clk_i),
    .D(ready_qn),
    .QN(ready_qn)
  );
  INVx1_ASAP7_75t_R u_valid_out (
    .A(valid_qn),
    .Y(out_valid_o)
  );
  INVx1_ASAP7_75t_R u_ready_out (
    .A(ready_qn),
    .Y(out_ready_o)
  );
endmodule
