// ============================================================================
// tb_unit.svh : clock, reset, checks and summary of unit testbenches
// ============================================================================
// Included inside a testbench module once TB_NAME, WATCHDOG_CYCLES, clk_i and
// rst_ni are declared.
localparam int unsigned CLK_HALF   = 5;
localparam int unsigned FAIL_LINES = 20;

// Clock
initial begin
  clk_i = 1'b0;
  forever #(CLK_HALF) clk_i = !clk_i;
end

// Reset held over a number of falling edges
task automatic reset_for(input int unsigned cycles);
  rst_ni = 1'b0;
  repeat (cycles) @(negedge clk_i);
  rst_ni = 1'b1;
endtask

function automatic longint unsigned plusarg_seed();
  longint unsigned seed;
  if (!$value$plusargs("SEED=%d", seed)) begin
    seed = 1;
  end
  return seed;
endfunction

// Checks
int unsigned passed = 0;
int unsigned failed = 0;

function automatic void check(input logic ok, input string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    if (failed <= FAIL_LINES) begin
      $display("FAIL %0t: %s", $time, what);
    end
  end
endfunction

// Summary
task automatic finish_test();
  $display("%s: %0d passed, %0d failed", TB_NAME, passed, failed);
  if (failed != 0) begin
    $fatal(1, "%s: %0d checks failed", TB_NAME, failed);
  end
  $finish;
endtask

// Cycle watchdog
initial begin
  repeat (WATCHDOG_CYCLES) @(posedge clk_i);
  $display("%s: %0d passed, %0d failed", TB_NAME, passed, failed + 1);
  $fatal(1, "%s: watchdog expired after %0d cycles", TB_NAME, WATCHDOG_CYCLES);
end
