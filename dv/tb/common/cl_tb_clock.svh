// Clock and reset of a unit testbench, included in the module body after its
// ClockPeriod

logic clk;
logic rst_n;

initial begin
  clk = 1'b0;
  forever #(ClockPeriod / 2) clk = ~clk;
end

// Reset is released on a falling edge, half a period clear of the rising
// edge that the flops sample
task automatic reset_dut(int unsigned cycles);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask
