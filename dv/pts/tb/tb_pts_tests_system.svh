// ============================================================================
// tb_pts_tests_system.svh : clock, reset and register tests
// ============================================================================
class tb_pts_tests_system extends tb_pts_tests_error;

  function new(input virtual tb_pts_clk_if txc, input virtual tb_pts_clk_if rxc,
               input virtual tb_pts_clk_if pc, input virtual tb_pts_tap_if txt,
               input virtual tb_pts_tap_if rxt, input virtual tb_pts_apb_if bus,
               input int unsigned s);
    super.new(txc, rxc, pc, txt, rxt, bus, s);
  endfunction

  // ==========================================================================
  // Test selection
  // ==========================================================================
  virtual task run(input string name);
    case (name)
      default: super.run(name);
    endcase
  endtask
endclass
