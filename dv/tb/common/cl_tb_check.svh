// Cycle count and check tally of a unit testbench, included in the module body
// after cl_tb_clock.svh

localparam int unsigned FailPrintLimit = 50;

longint unsigned cycle;

initial cycle = 0;

always @(posedge clk) cycle <= cycle + 1;

int unsigned passed = 0;
int unsigned failed = 0;

// Only the first failures are printed, because one fault in a random run
// tends to fail every later check of the same kind
function automatic void check(bit condition, string message);
  if (condition) begin
    passed++;
  end else begin
    failed++;
    if (failed <= FailPrintLimit) $display("FAIL [%0d] %s", cycle, message);
  end
endfunction
