// ============================================================================
// tb_apb.sv : APB reset values and ready checks
// ============================================================================
module tb_apb
  import kt_pkg::*;
  import tb_pkg::*;
(
  tb_apb_if bus
);

  longint unsigned reset_end;

  initial begin
    bus.psel    <= 1'b0;
    bus.penable <= 1'b0;
  end

  // Configuration in force returns to its reset values
  always @(posedge bus.clk) begin
    if (!bus.rst_n) begin
      cfg_mode           <= 2'd0;
      cfg_latency        <= 32'd0;
      cfg_link_lo_staged <= 32'd0;
      cfg_link_delay     <= 40'd0;
      cfg_asym           <= 32'd0;
      cfg_rate_ratio     <= 32'd0;
      cfg_overhead       <= KT_OVH_RESET;
      reset_end          <= tb_cycle + 1;
      if (bus.pready !== 1'b0) tb_error("apb_pready_o not low during reset");
    end else if (tb_cycle > reset_end && bus.pready !== 1'b1) begin
      tb_error($sformatf("apb_pready_o %b after reset", bus.pready));
    end
  end

endmodule
