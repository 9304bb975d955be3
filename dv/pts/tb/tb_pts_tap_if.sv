// ============================================================================
// tb_pts_tap_if.sv : tap and stamp signals of one channel
// ============================================================================
interface tb_pts_tap_if;
  import kt_pts_pkg::*;

  logic                        valid;
  logic [ KT_PTS_HEADER_W-1:0] header;
  logic [KT_PTS_PAYLOAD_W-1:0] payload;
  logic                        mark;
  logic                        align;
  logic [  KT_PTS_PHASE_W-1:0] phase;
  logic                        stamp_valid;
  logic [   KT_PTS_TIME_W-1:0] stamp;
  kt_pts_flags_t               stamp_flags;
endinterface
