// ============================================================================
// kt_tod_accum_sva.sv : segmented accumulator properties for simulation
// ============================================================================
module kt_tod_accum_sva
  import kt_tod_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic         [KT_TOD_PERIOD_W-1:0] period_i,
  input  logic signed  [   KT_TOD_ADJ_W-1:0] adj_i,
  input  logic signed  [  KT_TOD_SLEW_W-1:0] slew_i,
  input  kt_tod_step_t                       step_i,
  input  logic                               load_i,
  input  kt_tod_time_t                       load_time_i,
  input  kt_tod_time_t                       tod_i,
  input  logic         [  KT_TOD_TIME_W-1:0] time_i,
  output int unsigned                        failures_o
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned X_W   = KT_TOD_NS_W + KT_TOD_FRAC_W;
  localparam int unsigned SUM_W = X_W + 2;
  localparam int unsigned LAG   = KT_TOD_OUT_LATENCY - 1;

  localparam logic signed [SUM_W-1:0] NS_PER_SEC = SUM_W'(KT_TOD_NS_PER_SEC);
  localparam logic signed [SUM_W-1:0] SECOND     = NS_PER_SEC <<< KT_TOD_FRAC_W;
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic [KT_TOD_SEC_W-1:0] sec;
    logic [X_W-1:0]          x;
  } ref_time_t;

  // ==========================================================================
  // Failure count
  // ==========================================================================
  int unsigned failures;

  initial begin
    failures = 0;
  end

  assign failures_o = failures;

  function automatic void fail(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================
  // One wide sum a cycle, step included, and one wrap of whole seconds
  sum_t                          total;
  sum_t                          total_ns;
  sum_t                          wraps;
  ref_time_t                     tod_d;
  ref_time_t                     tod_q;
  logic      [KT_TOD_TACC_W-1:0] bus_q;
  ref_time_t                     tod_history_q[1:LAG];
  logic      [KT_TOD_TACC_W-1:0] bus_history_q[1:LAG];

  assign total = sum_t'(tod_q.x) + sum_t'(period_i) + sum_t'(adj_i) + sum_t'(slew_i)
               + (step_i.valid ? (sum_t'(step_i.offset) <<< KT_TOD_LOW_W) : '0);
  assign total_ns = total >>> KT_TOD_FRAC_W;

  always_comb begin
    if (total_ns < -NS_PER_SEC) begin
      wraps = -2;
    end else if (total_ns < 0) begin
      wraps = -1;
    end else if (total_ns < NS_PER_SEC) begin
      wraps = 0;
    end else if (total_ns < 2 * NS_PER_SEC) begin
      wraps = 1;
    end else begin
      wraps = 2;
    end

    tod_d.sec = tod_q.sec + KT_TOD_SEC_W'(wraps);
    tod_d.x   = {KT_TOD_NS_W'(total_ns - wraps * NS_PER_SEC), total[KT_TOD_FRAC_W-1:0]};

    if (load_i) begin
      tod_d.sec = load_time_i.sec;
      tod_d.x   = {load_time_i.ns, load_time_i.frac, KT_TOD_LOW_W'(0)};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tod_q <= '0;
      bus_q <= '0;
      for (int k = 1; k <= LAG; k++) begin
        tod_history_q[k] <= '0;
        bus_history_q[k] <= '0;
      end
    end else begin
      tod_q            <= tod_d;
      bus_q            <= bus_q + KT_TOD_TACC_W'(period_i);
      tod_history_q[1] <= tod_q;
      bus_history_q[1] <= bus_q;
      for (int k = 2; k <= LAG; k++) begin
        tod_history_q[k] <= tod_history_q[k-1];
        bus_history_q[k] <= bus_history_q[k-1];
      end
    end
  end

  kt_tod_time_t tod_expected;

  assign tod_expected = '{
      sec: tod_history_q[LAG].sec,
      ns: tod_history_q[LAG].x[X_W-1:KT_TOD_FRAC_W],
      frac: tod_history_q[LAG].x[KT_TOD_FRAC_W-1:KT_TOD_LOW_W]
    };

  // ==========================================================================
  // Properties
  // ==========================================================================
  // verilog_format: off
  TodEqualsSum: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tod_i == tod_expected)
  else fail("TodEqualsSum");

  TimeEqualsSum: assert property (@(posedge clk_i) disable iff (!rst_ni)
    time_i == bus_history_q[LAG][KT_TOD_TACC_W-1:KT_TOD_LOW_W])
  else fail("TimeEqualsSum");

  ReferenceInRange: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tod_q.x < X_W'(SECOND))
  else fail("ReferenceInRange");
  // verilog_format: on

endmodule
