// ============================================================================
// kt_pts_pkg.sv : PCS timestamp unit shared definitions
// ============================================================================
package kt_pts_pkg;

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned KT_PTS_TIME_W     = 64;   // ns x 2^16
  localparam int unsigned KT_PTS_PAYLOAD_W  = 64;
  localparam int unsigned KT_PTS_HEADER_W   = 2;
  localparam int unsigned KT_PTS_PHASE_W    = 7;    // UI, unsigned
  localparam int unsigned KT_PTS_SLOT_W     = 7;    // slot in codeword, 0 to 79
  localparam int unsigned KT_PTS_DELAY_W    = 32;   // signed, 2^-16 ns
  localparam int unsigned KT_PTS_TERM_W     = KT_PTS_DELAY_W + 1;  // signed delay term
  localparam int unsigned KT_PTS_COUNT_W    = 10;   // signed UI count
  localparam int unsigned KT_PTS_UI_W       = 28;   // UI constant, 16 fraction bits
  localparam int unsigned KT_PTS_FRAC_W     = 16;   // fraction bits below the LSB
  localparam int unsigned KT_PTS_PROD_W     = KT_PTS_COUNT_W + KT_PTS_UI_W;  // 38, signed
  localparam int unsigned KT_PTS_OFFSET_W   = 34;   // signed, UI term plus delay term
  localparam int unsigned KT_PTS_CNT_W      = 32;
  localparam int unsigned KT_PTS_SEQ_W      = 8;    // counter clear sequence number
  localparam int unsigned KT_PTS_TIMEOUT_W  = 16;   // mirror stall timeout, pclk cycles
  localparam int unsigned KT_PTS_APB_AW     = 12;
  localparam int unsigned KT_PTS_APB_DW     = 32;
  // verilog_format: on

  // ==========================================================================
  // Line constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned KT_PTS_SLOTS      = 80;   // 66-bit slots per RS-FEC codeword
  localparam int unsigned KT_PTS_GROUP      = 4;    // blocks per 257-bit transcoded group
  localparam int unsigned KT_PTS_LANE_W     = 8;    // UI per lane

  // One UI is 32/825 ns, 2542.0024 in 2^-16 ns. Held with 16 more fraction
  // bits and rounded to nearest: 166,592,670.875 becomes 166,592,671.
  localparam logic [KT_PTS_UI_W-1:0] KT_PTS_UI = 28'd166_592_671;

  // Stamp N cycles after the point block is at the tap
  localparam int unsigned KT_PTS_LATENCY    = 10;
  // verilog_format: on

  // ==========================================================================
  // Sync headers and block types
  // ==========================================================================
  // verilog_format: off
  localparam logic [KT_PTS_HEADER_W-1:0] KT_PTS_HDR_DATA = 2'b01;
  localparam logic [KT_PTS_HEADER_W-1:0] KT_PTS_HDR_CTRL = 2'b10;

  localparam logic [7:0] KT_PTS_BT_IDLE      = 8'h1E;
  localparam logic [7:0] KT_PTS_BT_OS_CTRL   = 8'h2D;
  localparam logic [7:0] KT_PTS_BT_START4    = 8'h33;
  localparam logic [7:0] KT_PTS_BT_OS_OS     = 8'h55;
  localparam logic [7:0] KT_PTS_BT_OS_START4 = 8'h66;
  localparam logic [7:0] KT_PTS_BT_START0    = 8'h78;
  localparam logic [7:0] KT_PTS_BT_OS_CTRL4  = 8'h4B;
  localparam logic [7:0] KT_PTS_BT_TERM0     = 8'h87;
  localparam logic [7:0] KT_PTS_BT_TERM1     = 8'h99;
  localparam logic [7:0] KT_PTS_BT_TERM2     = 8'hAA;
  localparam logic [7:0] KT_PTS_BT_TERM3     = 8'hB4;
  localparam logic [7:0] KT_PTS_BT_TERM4     = 8'hCC;
  localparam logic [7:0] KT_PTS_BT_TERM5     = 8'hD2;
  localparam logic [7:0] KT_PTS_BT_TERM6     = 8'hE1;
  localparam logic [7:0] KT_PTS_BT_TERM7     = 8'hFF;
  // verilog_format: on

  // Block class of the receive decoder
  typedef enum logic [2:0] {
    KT_PTS_BLK_C = 3'd0,
    KT_PTS_BLK_S = 3'd1,
    KT_PTS_BLK_T = 3'd2,
    KT_PTS_BLK_D = 3'd3,
    KT_PTS_BLK_E = 3'd4
  } kt_pts_block_e;

  // Receive decoder state
  typedef enum logic [2:0] {
    KT_PTS_RX_INIT = 3'd0,
    KT_PTS_RX_C    = 3'd1,
    KT_PTS_RX_D    = 3'd2,
    KT_PTS_RX_T    = 3'd3,
    KT_PTS_RX_E    = 3'd4
  } kt_pts_rx_state_e;

  // ==========================================================================
  // Tap slot
  // ==========================================================================
  typedef struct packed {
    logic                        valid;
    logic [KT_PTS_HEADER_W-1:0]  header;
    logic [KT_PTS_PAYLOAD_W-1:0] payload;  // bit 0 first on the line
    logic                        mark;     // slot 0 of a codeword
    logic                        align;    // alignment valid
    logic [KT_PTS_PHASE_W-1:0]   phase;
  } kt_pts_slot_t;

  // ==========================================================================
  // Stamp
  // ==========================================================================
  typedef struct packed {
    logic point_error;   // point block is not a data block
    logic unconfigured;  // configuration copy not yet valid
    logic unlocked;      // no slot lock, alignment low or descrambler fresh
    logic lane4;         // start in lane 4, else lane 0
  } kt_pts_flags_t;

  localparam int unsigned KT_PTS_FLAGS_W = $bits(kt_pts_flags_t);

  // Point record, from the start detector to the stamp arithmetic
  typedef struct packed {
    logic [KT_PTS_TIME_W-1:0]        time_value;  // time bus at the point block
    logic signed [KT_PTS_TERM_W-1:0] delay_term;  // +TX_DELAY or -RX_DELAY
    logic                            fec;         // FEC mode of the start
    logic [KT_PTS_SLOT_W-1:0]        slot;        // slot of the point block
    logic [KT_PTS_PHASE_W-1:0]       phase;       // phase at the point block
    kt_pts_flags_t                   flags;
  } kt_pts_point_t;

  // ==========================================================================
  // Channel configuration, register file to channel
  // ==========================================================================
  typedef struct packed {
    logic                             fec;         // RS-FEC on
    logic                             bypass;      // descrambler bypassed
    logic signed [KT_PTS_DELAY_W-1:0] delay;       // TX_DELAY or RX_DELAY
    logic [KT_PTS_SEQ_W-1:0]          clear_seq;   // counter clear number
  } kt_pts_cfg_t;

  localparam kt_pts_cfg_t KT_PTS_CFG_RESET = '0;

  // ==========================================================================
  // Channel status, channel to register file
  // ==========================================================================
  typedef struct packed {
    logic [KT_PTS_CNT_W-1:0] starts;       // stamps made
    logic [KT_PTS_CNT_W-1:0] unlocked;     // stamps flagged unlocked
    logic [KT_PTS_CNT_W-1:0] point_errors; // stamps flagged point error
    logic [KT_PTS_CNT_W-1:0] misplaced;    // slot-0 marks off count
    logic [KT_PTS_CNT_W-1:0] missing;      // slot 0 without a mark
    logic [KT_PTS_CNT_W-1:0] bad_headers;  // sync header 00 or 11
  } kt_pts_counters_t;

  localparam int unsigned KT_PTS_NUM_COUNTERS = 6;

  typedef struct packed {
    kt_pts_counters_t         counters;
    logic [KT_PTS_TIME_W-1:0] last_stamp;
    kt_pts_flags_t            last_flags;
    logic                     lock;         // slot tracker lock
    logic                     align;        // alignment valid
    logic                     configured;   // configuration copy valid
    logic [KT_PTS_SEQ_W-1:0]  clear_count;  // counter clears done, modulo 256
  } kt_pts_status_t;

  // ==========================================================================
  // Registers
  // ==========================================================================
  // verilog_format: off
  localparam logic [KT_PTS_APB_DW-1:0] KT_PTS_ID = 32'h5054_0100;

  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_ID         = 12'h000;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_CTRL       = 12'h004;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_TX_DELAY   = 12'h008;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_RX_DELAY   = 12'h00C;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_TIMEOUT    = 12'h010;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_CLEAR      = 12'h014;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_INT_ENABLE = 12'h018;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_INT_STATUS = 12'h01C;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_STATUS     = 12'h020;

  // Channel block: counters, then the last stamp
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_TX_BASE    = 12'h040;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_REG_RX_BASE    = 12'h080;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_STARTS     = 12'h000;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_UNLOCKED   = 12'h004;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_POINT_ERR  = 12'h008;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_MISPLACED  = 12'h00C;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_MISSING    = 12'h010;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_BAD_HEADER = 12'h014;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_STAMP_LO   = 12'h020;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_STAMP_HI   = 12'h024;
  localparam logic [KT_PTS_APB_AW-1:0] KT_PTS_OFS_STAMP_FLAGS = 12'h028;

  localparam logic [KT_PTS_TIMEOUT_W-1:0] KT_PTS_TIMEOUT_RESET = 16'd256;
  // verilog_format: on

  // Field positions of CTRL, STATUS and the interrupt registers, per channel
  // at bit 0 (transmit) and bit 8 (receive)
  localparam int unsigned KT_PTS_CH_SHIFT       = 8;
  localparam int unsigned KT_PTS_CTRL_FEC       = 0;
  localparam int unsigned KT_PTS_CTRL_BYPASS    = 1;
  localparam int unsigned KT_PTS_ST_IN_RESET    = 0;
  localparam int unsigned KT_PTS_ST_MIRROR      = 1;
  localparam int unsigned KT_PTS_ST_STALLED     = 2;
  localparam int unsigned KT_PTS_ST_LOCK        = 3;
  localparam int unsigned KT_PTS_ST_ALIGN       = 4;
  localparam int unsigned KT_PTS_ST_CONFIGURED  = 5;
  localparam int unsigned KT_PTS_INT_STALLED    = 6;  // counters take bits 0 to 5

endpackage
