// ============================================================================
// tb_pts_pkg.sv : testbench types, checks and classes
// ============================================================================
package tb_pts_pkg;
  import kt_pts_pkg::*;
  import kpm_dpi_pkg::*;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int    LATENCY     = 10;
  localparam int    NUM_CNT     = 6;
  localparam int    CNT_STARTS  = 0;
  localparam int    CNT_UNLOCK  = 1;
  localparam int    CNT_PTERR   = 2;
  localparam int    CNT_MISPL   = 3;
  localparam int    CNT_MISS    = 4;
  localparam int    CNT_BADHDR  = 5;
  localparam string CNT_NAMES[NUM_CNT] = '{"STARTS", "UNLOCKED", "POINT_ERR", "MISPLACED",
                                           "MISSING", "BAD_HEADER"};

  localparam bit [3:0] FLAG_LANE4  = 4'b0001;
  localparam bit [3:0] FLAG_UNLOCK = 4'b0010;
  localparam bit [3:0] FLAG_UNCONF = 4'b0100;
  localparam bit [3:0] FLAG_PTERR  = 4'b1000;
  localparam bit [3:0] FLAG_ANY    = 4'b1110;

  // A configuration copy lands within this many cycles of pclk plus this many
  // of the channel clock after its write. A second write inside a round trip
  // waits for the first copy's acknowledge, about one and a half round trips.
  // A register reset takes the channel's copy away by its bound_loss-th edge.
  int bound_ch   = 12;
  int bound_pclk = 8;
  int bound_loss = 4;

  // ==========================================================================
  // Records
  // ==========================================================================
  // Configuration as the channel uses it
  typedef struct packed {
    bit        configured;
    bit        fec;
    bit        bypass;
    bit [31:0] delay;
    bit [7:0]  clear_seq;
  } tb_cfg_t;

  localparam tb_cfg_t CFG_UNCONF = '0;

  // Configuration the register file offers a channel
  localparam int ENTRY_COPY  = 0;   // a register value
  localparam int ENTRY_PRST  = 1;   // copy lost to the register reset
  localparam int ENTRY_CHRST = 2;   // copy lost to the channel reset

  typedef struct {
    tb_cfg_t         cfg;
    int              kind;
    longint unsigned avail_fs;      // the register took the value
    int              edges_seen;    // channel edges since
    int              bound_ch;
    longint unsigned bound_fs;
  } tb_entry_t;

  // One tap cycle, as driven
  typedef struct packed {
    bit        valid;
    bit [1:0]  header;
    bit [63:0] payload;
    bit        mark;
    bit        align;
    bit [6:0]  phase;
    bit [63:0] time_value;
    bit [63:0] edge_fs;
    bit [63:0] block_id;
    bit [31:0] line_slot;
    bit        tainted;     // differs from the line, no line check near it
  } tb_tap_t;

  // A stamp on its way
  typedef struct packed {
    bit [63:0] due;         // channel edge that samples the stamp
    bit [63:0] point_edge;
    bit [3:0]  flags;
    tb_cfg_t   cfg;         // configuration of the start block
    bit [6:0]  slot;
    bit [6:0]  phase;
    bit [63:0] time_value;
    bit [63:0] edge_fs;
    bit [63:0] block_id;
    bit [31:0] line_slot;
    bit        tainted;
    bit        x;
    bit        x_done;
    bit        x_cut;       // a mark came inside the group before x was settled
    bit [2:0]  x_next;      // next block of the group to look at
  } tb_point_t;

  // ==========================================================================
  // Results
  // ==========================================================================
  string       test_name = "tb";
  int unsigned n_pass;
  int unsigned n_fail;
  int unsigned n_ref_fail;    // the two references disagree
  int unsigned max_messages = 40;
  bit          verbose;

  function automatic string now_str();
    return $sformatf("%0.3f ns", $realtime);
  endfunction

  function automatic void tb_error(input string msg);
    n_fail++;
    if (n_fail <= max_messages) $display("ERROR [%s] %s", now_str(), msg);
    if (n_fail == max_messages) $display("ERROR further messages suppressed");
  endfunction

  function automatic void tb_check(input bit ok, input string msg);
    if (ok) n_pass++;
    else tb_error(msg);
  endfunction

  function automatic void ref_error(input string msg);
    n_ref_fail++;
    tb_error({"reference disagreement: ", msg});
  endfunction

  function automatic void tb_note(input string msg);
    $display("NOTE  [%s] %s", now_str(), msg);
  endfunction

  function automatic int urange(input int lo, input int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic longint unsigned urand64();
    return {$urandom, $urandom};
  endfunction

  // ==========================================================================
  // Stamp arithmetic of the specification
  // ==========================================================================
  function automatic int spec_delta(input bit fec, input int slot, input bit lane4, input bit x);
    int lane;
    lane = lane4 ? 4 : 0;
    if (!fec) return 2 + 8 * lane;
    return 1 + 8 * lane + 4 * int'(x) - 7 * (slot / 4) - 2 * (slot % 4);
  endfunction

  function automatic int spec_count(input bit receive, input int delta, input int phase);
    return receive ? delta - phase : phase + delta;
  endfunction

  function automatic longint unsigned spec_value(input bit receive, input longint unsigned t,
                                                 input bit [31:0] delay, input int count);
    longint          ui_term;
    longint          delay_term;
    ui_term    = (longint'(count) * 64'sd166_592_671 + 64'sd32768) >>> 16;
    delay_term = longint'(signed'(delay));
    return receive ? t - delay_term + ui_term : t + delay_term + ui_term;
  endfunction

  `include "tb_pts_cand.svh"
  `include "tb_pts_chan_env.svh"
  `include "tb_pts_apb_env.svh"
  `include "tb_pts_tests.svh"
  `include "tb_pts_tests_error.svh"
  `include "tb_pts_tests_system.svh"

endpackage
