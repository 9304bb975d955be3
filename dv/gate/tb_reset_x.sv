// ============================================================================
// tb_reset_x.sv : control outputs known from reset, flops from X
// ============================================================================
module tb_reset_x;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned    RESET_CYCLES = 6;
  localparam int unsigned    QUIET_CYCLES = 16;
  localparam logic [11:0]    ID_ADDRESS   = 12'h000;
  localparam logic [31:0]    ID_RESET     = 32'h4B54_0100;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and block
  // ==========================================================================
  logic                 rst_n;
  logic [63:0]          time_value;
  logic                 mac_rx_tvalid;
  logic [63:0]          mac_rx_tdata;
  logic [7:0]           mac_rx_tkeep;
  logic                 mac_rx_tlast;
  kt_rx_user_t          mac_rx_tuser;
  logic                 fab_tx_tvalid;
  logic [63:0]          fab_tx_tdata;
  logic [7:0]           fab_tx_tkeep;
  logic                 fab_tx_tlast;
  kt_fab_user_t         fab_tx_tuser;
  logic                 fab_rx_tvalid;
  logic                 fab_rx_tready;
  logic [63:0]          fab_rx_tdata;
  logic [7:0]           fab_rx_tkeep;
  logic                 fab_rx_tlast;
  kt_fab_user_t         fab_rx_tuser;
  logic                 mac_tx_tvalid;
  logic [63:0]          mac_tx_tdata;
  logic [7:0]           mac_tx_tkeep;
  logic                 mac_tx_tlast;
  logic                 mac_tx_stomp;
  logic                 mac_tx_ready;
  logic                 apb_psel;
  logic                 apb_penable;
  logic                 apb_pwrite;
  logic [11:0]          apb_paddr;
  logic [31:0]          apb_pwdata;
  logic [3:0]           apb_pstrb;
  logic [2:0]           apb_pprot;
  logic [31:0]          apb_prdata;
  logic                 apb_pready;
  logic                 apb_pslverr;

  // The clock starts high without an edge at time 0, so the first sample
  // falls before any rising edge
  logic clk = 1'b1;
  always #1280 clk = ~clk;

  kt_tc_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .time_i          (time_value),
    .mac_rx_tvalid_i (mac_rx_tvalid),
    .mac_rx_tdata_i  (mac_rx_tdata),
    .mac_rx_tkeep_i  (mac_rx_tkeep),
    .mac_rx_tlast_i  (mac_rx_tlast),
    .mac_rx_tuser_i  (mac_rx_tuser),
    .fab_tx_tvalid_o (fab_tx_tvalid),
    .fab_tx_tdata_o  (fab_tx_tdata),
    .fab_tx_tkeep_o  (fab_tx_tkeep),
    .fab_tx_tlast_o  (fab_tx_tlast),
    .fab_tx_tuser_o  (fab_tx_tuser),
    .fab_rx_tvalid_i (fab_rx_tvalid),
    .fab_rx_tready_o (fab_rx_tready),
    .fab_rx_tdata_i  (fab_rx_tdata),
    .fab_rx_tkeep_i  (fab_rx_tkeep),
    .fab_rx_tlast_i  (fab_rx_tlast),
    .fab_rx_tuser_i  (fab_rx_tuser),
    .mac_tx_tvalid_o (mac_tx_tvalid),
    .mac_tx_tdata_o  (mac_tx_tdata),
    .mac_tx_tkeep_o  (mac_tx_tkeep),
    .mac_tx_tlast_o  (mac_tx_tlast),
    .mac_tx_stomp_o  (mac_tx_stomp),
    .mac_tx_ready_i  (mac_tx_ready),
    .apb_psel_i      (apb_psel),
    .apb_penable_i   (apb_penable),
    .apb_pwrite_i    (apb_pwrite),
    .apb_paddr_i     (apb_paddr),
    .apb_pwdata_i    (apb_pwdata),
    .apb_pstrb_i     (apb_pstrb),
    .apb_pprot_i     (apb_pprot),
    .apb_prdata_o    (apb_prdata),
    .apb_pready_o    (apb_pready),
    .apb_pslverr_o   (apb_pslverr)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned cycles_out_of_reset;
  logic        access_phase;

  function automatic void check(input logic ok, input string what);
    if (ok === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $error("tb_reset_x: cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check_level(input string name, input logic seen, input logic expected);
    check(seen === expected, $sformatf("%s is %b, expected %b", name, seen, expected));
  endfunction

  function automatic void check_known(input string name, input logic seen);
    check(!$isunknown(seen), $sformatf("%s is %b", name, seen));
  endfunction

  // Cycle count and time of the time bus, from the rising edge
  always @(posedge clk) begin
    cycle      <= cycle + 1;
    time_value <= time_value + 64'd167772;
    if (rst_n === 1'b1) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  // Every output is sampled in the middle of each cycle, when the rising
  // edge and the logic behind it have settled.
  always @(negedge clk) begin
    check_known("fab_tx_tvalid_o", fab_tx_tvalid);
    check_known("fab_tx_tlast_o", fab_tx_tlast);
    check_known("fab_rx_tready_o", fab_rx_tready);
    check_known("mac_tx_tvalid_o", mac_tx_tvalid);
    check_known("mac_tx_tlast_o", mac_tx_tlast);
    check_known("mac_tx_stomp_o", mac_tx_stomp);
    check_known("apb_pready_o", apb_pready);
    check_known("apb_pslverr_o", apb_pslverr);

    if (rst_n !== 1'b1) begin
      // No port accepts or presents a transfer in reset
      check_level("fab_rx_tready_o in reset", fab_rx_tready, 1'b0);
      check_level("fab_tx_tvalid_o in reset", fab_tx_tvalid, 1'b0);
      check_level("mac_tx_tvalid_o in reset", mac_tx_tvalid, 1'b0);
      check_level("apb_pready_o in reset", apb_pready, 1'b0);
    end else begin
      // Idle inputs, so both streams stay quiet after reset
      check_level("fab_tx_tvalid_o after reset", fab_tx_tvalid, 1'b0);
      check_level("fab_tx_tlast_o after reset", fab_tx_tlast, 1'b0);
      check_level("mac_tx_tvalid_o after reset", mac_tx_tvalid, 1'b0);
      check_level("mac_tx_tlast_o after reset", mac_tx_tlast, 1'b0);
      check_level("mac_tx_stomp_o after reset", mac_tx_stomp, 1'b0);
      check_level("apb_pslverr_o after reset", apb_pslverr, 1'b0);

      // The registered MAC ready is low in the first cycle after reset
      check_level($sformatf("fab_rx_tready_o %0d cycles after reset", cycles_out_of_reset),
                  fab_rx_tready, cycles_out_of_reset > 0);

      // The setup phase of an access may fall in the first cycle after
      // reset, and pready must be high from the access phase on
      if (cycles_out_of_reset > 0) check_level("apb_pready_o after reset", apb_pready, 1'b1);
      if (access_phase) begin
        check(apb_prdata === ID_RESET,
              $sformatf("ID read 0x%08h, expected 0x%08h", apb_prdata, ID_RESET));
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    passed              = 0;
    failed              = 0;
    cycle               = 0;
    cycles_out_of_reset = 0;
    access_phase        = 1'b0;
    time_value          = 64'h0000_1000_0000_0000;
    mac_rx_tvalid       = 1'b0;
    mac_rx_tdata        = '0;
    mac_rx_tkeep        = '0;
    mac_rx_tlast        = 1'b0;
    mac_rx_tuser        = '0;
    fab_rx_tvalid       = 1'b0;
    fab_rx_tdata        = '0;
    fab_rx_tkeep        = '0;
    fab_rx_tlast        = 1'b0;
    fab_rx_tuser        = '0;
    mac_tx_ready        = 1'b1;
    apb_psel            = 1'b0;
    apb_penable         = 1'b0;
    apb_pwrite          = 1'b0;
    apb_paddr           = '0;
    apb_pwdata          = '0;
    apb_pstrb           = '0;
    apb_pprot           = '0;

    // Reset is asserted by a nonblocking assignment at time 0, after every
    // flop has started to wait for its edge, so none of them misses it.
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release from the clock, with the setup phase of an ID read in the
    // first cycle after reset
    rst_n     <= 1'b1;
    apb_psel  <= 1'b1;
    apb_paddr <= ID_ADDRESS;
    @(posedge clk);
    apb_penable  <= 1'b1;
    access_phase <= 1'b1;
    @(posedge clk);
    apb_psel     <= 1'b0;
    apb_penable  <= 1'b0;
    access_phase <= 1'b0;
    repeat (QUIET_CYCLES) @(posedge clk);
    @(negedge clk);

    check(cycles_out_of_reset == QUIET_CYCLES + 2, "reset was not released");
    $display("tb_reset_x: %0d cycles in reset, %0d after", RESET_CYCLES, cycles_out_of_reset);
    $display("tb_reset_x: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_reset_x: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
