// ============================================================================
// tb_tod_time_if.sv : 1PPS input and the time outputs
// ============================================================================
`timescale 1ns / 1fs

interface tb_tod_time_if;
  import kt_tod_pkg::*;

  logic                     pps_i;
  kt_tod_time_t             tod;
  logic [KT_TOD_TIME_W-1:0] time_bus;
  logic                     pps_o;
endinterface
