// Valid and interrupt from reset flops, data from a flop without reset
module cl_xreset_pass(clk_i, rst_ni, in_valid_i, in_data_i, out_awvalid_o, out_data_o, irq_o);
  input clk_i;
  input rst_ni;
  input in_valid_i, in_data_i;
  output out_awvalid_o;
  output [1:0] out_data_o;
  output irq_o;
  wire valid_qn;
  wire irq_qn;
  wire data_qn;
  wire high;

  TIEHIx1_ASAP7_75t_R u_high (
    .H(high)
  );
  DFFASRHQNx1_ASAP7_75t_R u_valid (
    .CLK(clk_i),
    .D(in_valid_i),
    .RESETN(rst_ni),
    .SETN(high),
    .QN(valid_qn)
  );
  DFFASRHQNx1_ASAP7_75t_R u_irq (
    .CLK(clk_i),
    .D(valid_qn),
    .RESETN(rst_ni),
    .SETN(high),
    .QN(irq_qn)
  );
  DFFHQNx1_ASAP7_75t_R u_data (
    .CLK(clk_i),
    .D(data_qn),
    .QN(data_qn)
  );
  INVx1_ASAP7_75t_R u_valid_out (
    .A(valid_qn),
    .Y(out_awvalid_o)
  );
  INVx1_ASAP7_75t_R u_irq_out (
    .A(irq_qn),
    .Y(irq_o)
  );
  BUFx2_ASAP7_75t_R u_data_out (
    .A(data_qn),
    .Y(out_data_o[0])
  );
  BUFx2_ASAP7_75t_R u_data_high (
    .A(high),
    .Y(out_data_o[1])
  );
  FILLER_ASAP7_75t_R u_filler ();
endmodule
