// Header names an output that has no declaration
module cl_xreset_undeclared(clk_i, rst_ni, out_valid_o, out_ready_o);
  input clk_i;
  input rst_ni;
  output out_valid_o;
  wire high;

  TIEHIx1_ASAP7_75t_R u_high (
    .H(high)
  );
  BUFx2_ASAP7_75t_R u_valid_out (
    .A(high),
    .Y(out_valid_o)
  );
endmodule
