// ============================================================================
// tb_tod_clk_if.sv : clock and reset of one domain
// ============================================================================
`timescale 1ns / 1fs

interface tb_tod_clk_if;
  logic clk;
  logic rst_n;

  // Set by the testbench
  longint unsigned period_fs = 64'd2_560_000;
  longint unsigned start_fs  = 64'd1_000_000;
  bit              stop;
  bit              go;

  // Kept by the generator
  longint unsigned edge_fs;
  longint unsigned next_edge_fs;
  longint unsigned edges;
  bit              stopped;

  function automatic longint unsigned now_fs();
    return longint'($realtime * 1.0e6 + 0.5);
  endfunction

  // ==========================================================================
  // Generator
  // ==========================================================================
  // Delays are whole fs, so an edge lands exactly where the period puts it
  // and the testbench can place 1PPS edges between two clock edges.
  /* verilator lint_off ZERODLY */
  initial begin
    longint unsigned period;
    clk = 1'b0;
    wait (go);
    next_edge_fs = now_fs() + start_fs;
    #(real'(start_fs) * 1.0e-6);
    forever begin
      period       = period_fs;
      edge_fs      = next_edge_fs;
      next_edge_fs = edge_fs + period;
      edges++;
      clk = 1'b1;
      #(real'(period / 2) * 1.0e-6);
      clk = 1'b0;
      #(real'(period - period / 2) * 1.0e-6);
      if (stop) begin
        stopped = 1'b1;
        wait (!stop);
        stopped      = 1'b0;
        next_edge_fs = now_fs() + period_fs / 2;
        #(real'(period_fs / 2) * 1.0e-6);
      end
    end
  end
  /* verilator lint_on ZERODLY */

  // ==========================================================================
  // Reset, asserted and released by a flop of this domain
  // ==========================================================================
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
endinterface
