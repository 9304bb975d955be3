// ============================================================================
// tb_pkg.sv : testbench types, model imports and shared state
// ============================================================================
package tb_pkg;
  import kt_pkg::*;

  // ==========================================================================
  // Reference model and pcap files
  // ==========================================================================
  import "DPI-C" function void kt_model_egress(
    input  byte unsigned frame[], input int len,
    input  longint unsigned departure, input longint unsigned ts,
    input  longint unsigned link_delay, input int asym,
    input  int mode, input int unsigned latency, input int rate_ratio,
    output byte unsigned out_frame[], output int flags);

  import "DPI-C" function int kt_model_ingress_class(
    input byte unsigned frame[], input int len, input int mode);

  import "DPI-C" function longint kt_model_scaled(
    input longint unsigned res, input int rate_ratio);
  import "DPI-C" function int kt_model_scaled_within(
    input longint unsigned res, input int rate_ratio,
    input longint observed, input int lsb);

  import "DPI-C" function int kt_model_udp_csum_status(
    input byte unsigned frame[], input int len);
  import "DPI-C" function int kt_model_udp_csum_error(
    input byte unsigned frame[], input int len);

  import "DPI-C" function int  kt_pcap_open_read(input string path);
  import "DPI-C" function int  kt_pcap_next(input int handle,
                                            output byte unsigned frame[], output int len);
  import "DPI-C" function void kt_pcap_close(input int handle);
  import "DPI-C" function int  kt_pcap_open_write(input string path);
  import "DPI-C" function void kt_pcap_write(input int handle,
                                             input byte unsigned frame[], input int len);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int              FRAME_MAX  = 9600;   // jumbo frames included
  localparam int              ING_LAT    = 3;
  localparam int              EGR_LAT    = 10;
  localparam longint unsigned CYCLE_TIME = 64'd167772;   // 2.56 ns in 2^-16 ns, plus 0.16
  localparam longint unsigned RES_LIMIT  = 64'h10_0000_0000;  // 2^36

  localparam int FLAG_PTP       = 'h001;
  localparam int FLAG_CORRECTED = 'h002;
  localparam int FLAG_EDITED    = 'h004;
  localparam int FLAG_RUNT      = 'h008;
  localparam int FLAG_RANGE     = 'h010;
  localparam int FLAG_SATURATED = 'h020;

  // Register map
  localparam logic [11:0] REG_ID            = 12'h000;
  localparam logic [11:0] REG_CTRL          = 12'h004;
  localparam logic [11:0] REG_LATENCY       = 12'h008;
  localparam logic [11:0] REG_LINK_DELAY_LO = 12'h00C;
  localparam logic [11:0] REG_LINK_DELAY_HI = 12'h010;
  localparam logic [11:0] REG_ASYMMETRY     = 12'h014;
  localparam logic [11:0] REG_RATE_RATIO    = 12'h018;
  localparam logic [11:0] REG_PACE_OVERHEAD = 12'h01C;
  localparam logic [11:0] REG_COUNTER_CTRL  = 12'h020;
  localparam logic [11:0] REG_COUNTER_BASE  = 12'h040;

  // Counters, in address order
  localparam int CNT_ING_FRAMES_IN      = 0;
  localparam int CNT_ING_FRAMES_OUT     = 1;
  localparam int CNT_ING_FCS_ERR        = 2;
  localparam int CNT_ING_DROP_BEATS     = 3;
  localparam int CNT_EGR_FRAMES_IN      = 4;
  localparam int CNT_EGR_FRAMES_OUT     = 5;
  localparam int CNT_EGR_DROP_BEATS     = 6;
  localparam int CNT_CORRECTED          = 7;
  localparam int CNT_SATURATED          = 8;
  localparam int CNT_RES_ERR_RESIDENCE  = 9;
  localparam int CNT_RES_ERR_PRODUCT    = 10;
  localparam int CNT_RES_ERR_DELTA      = 11;
  localparam int CNT_RES_ERR_CORRECTION = 12;
  localparam int CNT_RANGE_ERR          = 13;
  localparam int CNT_RUNT               = 14;
  localparam int CNT_FAB_GAP            = 15;
  localparam int CNT_FAB_ERR            = 16;
  localparam int NUM_COUNTERS           = 17;

  localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
    "ING_FRAMES_IN", "ING_FRAMES_OUT", "ING_FCS_ERR", "ING_DROP_BEATS",
    "EGR_FRAMES_IN", "EGR_FRAMES_OUT", "EGR_DROP_BEATS", "CORRECTED",
    "SATURATED", "RES_ERR_RESIDENCE", "RES_ERR_PRODUCT", "RES_ERR_DELTA",
    "RES_ERR_CORRECTION", "RANGE_ERR", "RUNT", "FAB_GAP", "FAB_ERR"
  };

  // ==========================================================================
  // Shared state
  // ==========================================================================
  longint unsigned tb_cycle;
  string           test_name = "tb";
  int unsigned     n_pass;
  int unsigned     n_fail;
  int unsigned     max_messages = 40;
  bit              verbose;

  // Configuration in force, written at the edge that ends an APB write. The
  // APB task and the reset process both write it, never in the same cycle.
  /* verilator lint_off MULTIDRIVEN */
  logic [1:0]  cfg_mode;
  logic [31:0] cfg_latency;
  logic [31:0] cfg_link_lo_staged;
  logic [39:0] cfg_link_delay;
  logic [31:0] cfg_asym;
  logic [31:0] cfg_rate_ratio;
  logic [7:0]  cfg_overhead;
  /* verilator lint_on MULTIDRIVEN */

  function automatic void tb_error(input string msg);
    n_fail++;
    if (n_fail <= max_messages) $display("ERROR [cycle %0d] %s", tb_cycle, msg);
    if (n_fail == max_messages) $display("ERROR further messages suppressed");
  endfunction

  function automatic void tb_check(input bit ok, input string msg);
    if (ok) n_pass++;
    else tb_error(msg);
  endfunction

  function automatic void tb_note(input string msg);
    $display("NOTE  [cycle %0d] %s", tb_cycle, msg);
  endfunction

  `include "tb_rng.svh"
  `include "tb_frame.svh"

  // ==========================================================================
  // Model wrappers
  // ==========================================================================
  function automatic void model_egress(input byte unsigned d[$], input longint unsigned departure,
                                       input longint unsigned ts, input logic [39:0] link_delay,
                                       input logic [31:0] asym, input logic [1:0] mode,
                                       input logic [31:0] latency, input logic [31:0] rate_ratio,
                                       output byte unsigned out[$], output int flags);
  /* verilator no_inline_task */
    byte unsigned ib[FRAME_MAX];
    byte unsigned ob[FRAME_MAX];
    foreach (d[i]) ib[i] = d[i];
    kt_model_egress(ib, d.size(), departure, ts, {24'd0, link_delay}, int'(asym), int'(mode),
                    latency, int'(rate_ratio), ob, flags);
    out = {};
    for (int i = 0; i < d.size(); i++) out.push_back(ob[i]);
  endfunction

  function automatic int model_class(input byte unsigned d[$], input int mode);
  /* verilator no_inline_task */
    byte unsigned ib[FRAME_MAX];
    foreach (d[i]) ib[i] = d[i];
    return kt_model_ingress_class(ib, d.size(), mode);
  endfunction

  function automatic int model_csum_status(input byte unsigned d[$]);
  /* verilator no_inline_task */
    byte unsigned ib[FRAME_MAX];
    foreach (d[i]) ib[i] = d[i];
    return kt_model_udp_csum_status(ib, d.size());
  endfunction

  function automatic int model_csum_error(input byte unsigned d[$]);
  /* verilator no_inline_task */
    byte unsigned ib[FRAME_MAX];
    foreach (d[i]) ib[i] = d[i];
    return kt_model_udp_csum_error(ib, d.size());
  endfunction

  // ==========================================================================
  // Egress frame as taken from the fabric
  // ==========================================================================
  class tb_egr_rec;
    byte unsigned    data[$];       // every beat taken, the dropped rest of a cut frame too
    byte unsigned    out[$];        // bytes seen on the MAC transmit port
    int              sent_len;
    bit              cut;
    bit              complete;      // tlast taken
    bit              out_done;
    bit              stomp_seen;
    bit              err;
    longint unsigned ts;
    longint unsigned departure;
    logic [39:0]     link_delay;
    logic [31:0]     asym;
    logic [1:0]      mode;
    logic [31:0]     latency;
    logic [31:0]     rate_ratio;
    longint unsigned admit_cycle;
    int              id;
  endclass

  `include "tb_scoreboard.svh"

  tb_scoreboard sb;

  `include "tb_apb_drv.svh"

endpackage
