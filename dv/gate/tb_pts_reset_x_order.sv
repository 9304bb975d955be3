// ============================================================================
// tb_pts_reset_x_order.sv : one reset release order, flops from X
// ============================================================================
`timescale 1ns / 1fs

module tb_pts_reset_x_order
  import kt_pts_pkg::*;
#(
  parameter int unsigned ORDER = 0
) (
  input  logic        tx_clk_i,
  input  logic        rx_clk_i,
  input  logic        pclk_i,
  output int unsigned passed_o,
  output int unsigned failed_o,
  output logic        done_o
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned   DOMAINS        = 3;
  localparam int unsigned   TX             = 0;
  localparam int unsigned   RX             = 1;
  localparam int unsigned   REGS           = 2;
  localparam int unsigned   RESET_CYCLES   = 6;
  localparam int unsigned   GAP_CYCLES     = 4;
  localparam int unsigned   SETTLE_CYCLES  = 64;
  localparam int unsigned   QUIET_CYCLES   = 8;
  // MIRROR_VALID and CONFIGURED of both channels
  localparam logic [31:0]   STATUS_IDLE    = 32'h0000_2222;
  // verilog_format: on

  // Release orders, first domain first
  localparam int unsigned RELEASE[6][DOMAINS] = '{
    '{TX, RX, REGS},
    '{TX, REGS, RX},
    '{RX, TX, REGS},
    '{RX, REGS, TX},
    '{REGS, TX, RX},
    '{REGS, RX, TX}
  };
  localparam string DOMAIN_NAMES[DOMAINS] = '{"tx", "rx", "p"};

  // ==========================================================================
  // Block
  // ==========================================================================
  logic                        tx_rst_n;
  logic                        rx_rst_n;
  logic                        prst_n;
  logic [   KT_PTS_TIME_W-1:0] tx_time;
  logic [   KT_PTS_TIME_W-1:0] rx_time;
  logic                        tx_stamp_valid;
  logic [   KT_PTS_TIME_W-1:0] tx_stamp;
  kt_pts_flags_t               tx_stamp_flags;
  logic                        rx_stamp_valid;
  logic [   KT_PTS_TIME_W-1:0] rx_stamp;
  kt_pts_flags_t               rx_stamp_flags;
  logic                        apb_psel;
  logic                        apb_penable;
  logic [   KT_PTS_APB_AW-1:0] apb_paddr;
  logic [   KT_PTS_APB_DW-1:0] apb_prdata;
  logic                        apb_pready;
  logic                        apb_pslverr;
  logic                        irq;

  // Both taps stay idle, so no stamp is ever due
  kt_pts_top u_dut (
    .tx_clk_i         (tx_clk_i),
    .tx_rst_ni        (tx_rst_n),
    .tx_time_i        (tx_time),
    .tx_tap_valid_i   (1'b0),
    .tx_tap_header_i  ('0),
    .tx_tap_payload_i ('0),
    .tx_tap_mark_i    (1'b0),
    .tx_tap_align_i   (1'b0),
    .tx_tap_phase_i   ('0),
    .tx_stamp_valid_o (tx_stamp_valid),
    .tx_stamp_o       (tx_stamp),
    .tx_stamp_flags_o (tx_stamp_flags),
    .rx_clk_i         (rx_clk_i),
    .rx_rst_ni        (rx_rst_n),
    .rx_time_i        (rx_time),
    .rx_tap_valid_i   (1'b0),
    .rx_tap_header_i  ('0),
    .rx_tap_payload_i ('0),
    .rx_tap_mark_i    (1'b0),
    .rx_tap_align_i   (1'b0),
    .rx_tap_phase_i   ('0),
    .rx_stamp_valid_o (rx_stamp_valid),
    .rx_stamp_o       (rx_stamp),
    .rx_stamp_flags_o (rx_stamp_flags),
    .pclk_i           (pclk_i),
    .prst_ni          (prst_n),
    .apb_psel_i       (apb_psel),
    .apb_penable_i    (apb_penable),
    .apb_pwrite_i     (1'b0),
    .apb_paddr_i      (apb_paddr),
    .apb_pwdata_i     ('0),
    .apb_pstrb_i      ('0),
    .apb_pprot_i      ('0),
    .apb_prdata_o     (apb_prdata),
    .apb_pready_o     (apb_pready),
    .apb_pslverr_o    (apb_pslverr),
    .irq_o            (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned passed;
  int unsigned failed;
  int unsigned samples_in_reset[DOMAINS];
  int unsigned pclk_cycles_out_of_reset;
  realtime     release_time[DOMAINS];
  logic        access_phase;
  logic [31:0] expected_rdata;

  assign passed_o = passed;
  assign failed_o = failed;

  function automatic string order_name();
    return $sformatf("%s, %s, %s", DOMAIN_NAMES[RELEASE[ORDER][0]],
                     DOMAIN_NAMES[RELEASE[ORDER][1]], DOMAIN_NAMES[RELEASE[ORDER][2]]);
  endfunction

  function automatic void check(input logic ok, input string what);
    if (ok === 1'b1) begin
      passed++;
    end else begin
      failed++;
      $error("tb_pts_reset_x: order %s: %0.3f ns: %s", order_name(), $realtime, what);
    end
  endfunction

  function automatic void check_level(input string name, input logic seen, input logic expected);
    check(seen === expected, $sformatf("%s is %b, expected %b", name, seen, expected));
  endfunction

  // Time buses and the pclk cycles since release, from the rising edges
  always @(posedge tx_clk_i) tx_time <= tx_time + 64'd167772;
  always @(posedge rx_clk_i) rx_time <= rx_time + 64'd167772;

  always @(posedge pclk_i) begin
    if (prst_n === 1'b1) pclk_cycles_out_of_reset <= pclk_cycles_out_of_reset + 1;
  end

  // Each domain's outputs are sampled in the middle of its own cycles. With
  // the taps idle no stamp is made, in reset or after it.
  always @(negedge tx_clk_i) begin
    if (tx_rst_n !== 1'b1) samples_in_reset[TX]++;
    check_level("tx_stamp_valid_o", tx_stamp_valid, 1'b0);
  end

  always @(negedge rx_clk_i) begin
    if (rx_rst_n !== 1'b1) samples_in_reset[RX]++;
    check_level("rx_stamp_valid_o", rx_stamp_valid, 1'b0);
  end

  // No access fails and no interrupt is enabled, so apb_pslverr_o and irq_o
  // stay low throughout. The setup phase of an access may fall in the first
  // cycle after prst_ni rises, and apb_pready_o is high from the edge that
  // ends it.
  always @(negedge pclk_i) begin
    check_level("apb_pslverr_o", apb_pslverr, 1'b0);
    check_level("irq_o", irq, 1'b0);
    if (prst_n !== 1'b1) begin
      samples_in_reset[REGS]++;
      check_level("apb_pready_o in reset", apb_pready, 1'b0);
    end else begin
      check_level($sformatf("apb_pready_o %0d cycles after reset", pclk_cycles_out_of_reset),
                  apb_pready, pclk_cycles_out_of_reset > 0);
      if (access_phase) begin
        check(apb_prdata === expected_rdata,
              $sformatf("read 0x%03h gave 0x%08h, expected 0x%08h", apb_paddr, apb_prdata,
                        expected_rdata));
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Read in the cycle after the current pclk edge, with its setup phase there
  task automatic read(input logic [KT_PTS_APB_AW-1:0] address, input logic [31:0] expected);
    apb_psel       <= 1'b1;
    apb_paddr      <= address;
    expected_rdata <= expected;
    @(posedge pclk_i);
    apb_penable  <= 1'b1;
    access_phase <= 1'b1;
    @(posedge pclk_i);
    apb_psel     <= 1'b0;
    apb_penable  <= 1'b0;
    access_phase <= 1'b0;
  endtask

  task automatic release_domain(input int unsigned domain, input int unsigned cycles);
    case (domain)
      TX: begin
        repeat (cycles) @(posedge tx_clk_i);
        tx_rst_n <= 1'b1;
      end
      RX: begin
        repeat (cycles) @(posedge rx_clk_i);
        rx_rst_n <= 1'b1;
      end
      default: begin
        repeat (cycles) @(posedge pclk_i);
        prst_n <= 1'b1;
      end
    endcase
    release_time[domain] = $realtime;
    if (domain == REGS) read(KT_PTS_REG_ID, KT_PTS_ID);
  endtask

  initial begin
    passed         = 0;
    failed         = 0;
    done_o         = 1'b0;
    access_phase   = 1'b0;
    expected_rdata = '0;
    tx_time        = 64'h0000_1000_0000_0000;
    rx_time        = 64'h0000_2000_0000_0000;
    apb_psel       = 1'b0;
    apb_penable    = 1'b0;
    apb_paddr      = '0;

    pclk_cycles_out_of_reset = 0;
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      samples_in_reset[d] = 0;
      release_time[d]     = 0.0;
    end

    // All three resets are asserted by nonblocking assignments at time 0,
    // after every flop has started to wait for its edge, so none misses it.
    tx_rst_n <= 1'b0;
    rx_rst_n <= 1'b0;
    prst_n   <= 1'b0;

    // Each reset released from its own clock, the next one a few of its own
    // edges after the one before
    for (int unsigned step = 0; step < DOMAINS; step++) begin
      release_domain(RELEASE[ORDER][step], (step == 0) ? RESET_CYCLES : GAP_CYCLES);
    end

    // Both configuration copies and both status copies land well inside
    // this wait, so STATUS shows every level known
    repeat (SETTLE_CYCLES) @(posedge pclk_i);
    read(KT_PTS_REG_STATUS, STATUS_IDLE);
    repeat (QUIET_CYCLES) @(posedge pclk_i);
    @(negedge pclk_i);

    // Every domain was seen in reset, and released in the planned order
    for (int unsigned d = 0; d < DOMAINS; d++) begin
      check(samples_in_reset[d] > 0, $sformatf("%s domain never sampled in reset", DOMAIN_NAMES[d]));
    end
    check(release_time[RELEASE[ORDER][0]] > 0.0 &&
          release_time[RELEASE[ORDER][1]] > release_time[RELEASE[ORDER][0]] &&
          release_time[RELEASE[ORDER][2]] > release_time[RELEASE[ORDER][1]],
          $sformatf("release order not kept: released at %0.3f, %0.3f and %0.3f ns",
                    release_time[RELEASE[ORDER][0]], release_time[RELEASE[ORDER][1]],
                    release_time[RELEASE[ORDER][2]]));
    $display("tb_pts_reset_x: order %s: %0d, %0d and %0d samples in reset, %0d checks", order_name(),
             samples_in_reset[TX], samples_in_reset[RX], samples_in_reset[REGS], passed + failed);
    done_o = 1'b1;
  end

endmodule
