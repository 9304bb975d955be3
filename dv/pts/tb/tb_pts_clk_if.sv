// ============================================================================
// tb_pts_clk_if.sv : clock, reset and time bus of one domain
// ============================================================================
`timescale 1ns / 1fs

interface tb_pts_clk_if;
  logic        clk;
  logic        rst_n;
  logic [63:0] time_bus;

  // Set by the testbench
  longint unsigned period_fs   = 64'd2_560_000;
  longint unsigned start_fs    = 64'd1_000_000;
  longint unsigned time_offset = 64'd0;
  bit              stop;
  bit              go;            // set once the test has chosen the above

  // Kept by the generator
  longint unsigned edge_fs;     // time of the latest rising edge
  longint unsigned edges;       // rising edges so far
  bit              stopped;     // the clock is held low

  // Time bus value for an edge at t_fs
  function automatic logic [63:0] bus_value(input longint unsigned t_fs);
    return (t_fs * 64'd65536) / 64'd1_000_000 + time_offset;
  endfunction

  function automatic longint unsigned now_fs();
    return longint'($realtime * 1.0e6 + 0.5);
  endfunction

  // ==========================================================================
  // Generator
  // ==========================================================================
  // Every delay is a whole number of fs, so edges land exactly where the
  // period puts them and the time bus can be computed from them.
  /* verilator lint_off ZERODLY */
  initial begin
    longint unsigned next_fs;
    longint unsigned period;
    clk = 1'b0;
    wait (go);
    next_fs  = now_fs() + start_fs;
    time_bus = bus_value(next_fs);
    #(real'(start_fs) * 1.0e-6);
    forever begin
      period  = period_fs;
      edge_fs = next_fs;
      edges++;
      clk = 1'b1;
      time_bus <= bus_value(edge_fs + period);
      #(real'(period / 2) * 1.0e-6);
      clk = 1'b0;
      #(real'(period - period / 2) * 1.0e-6);
      next_fs = edge_fs + period;
      if (stop) begin
        stopped = 1'b1;
        wait (!stop);
        stopped  = 1'b0;
        next_fs  = now_fs() + period_fs / 2;
        time_bus = bus_value(next_fs);
        #(real'(period_fs / 2) * 1.0e-6);
      end
    end
  end
  /* verilator lint_on ZERODLY */

  // ==========================================================================
  // Reset, asserted and released by a flop of this domain
  // ==========================================================================
  // Power-on reset falls just after time zero, so that every flop sees its
  // edge before the first clock edge
  initial begin
    rst_n = 1'b1;
    #0.001;
    rst_n = 1'b0;
  end

  task automatic reset_assert();
    @(posedge clk);
    rst_n <= 1'b0;
  endtask

  task automatic reset_release();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic reset_pulse(input int cycles);
    reset_assert();
    repeat (cycles - 1) @(posedge clk);
    reset_release();
  endtask
endinterface
