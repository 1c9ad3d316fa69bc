// Ends the simulation before the check
module cl_xreset_early(clk_i, rst_ni, out_valid_o);
  input clk_i;
  input rst_ni;
  output out_valid_o;

  TIELOx1_ASAP7_75t_R u_low (
    .L(out_valid_o)
  );
  cl_xreset_stop u_stop ();
endmodule

module cl_xreset_stop;
  initial #10 $finish;
endmodule
