// ============================================================================
// kt_tc_top.sv : Kamet-TC transparent clock top level
// ============================================================================
module kt_tc_top
  import kt_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [KT_TIME_W-1:0] time_i,

  // MAC receive
  input  logic                 mac_rx_tvalid_i,
  input  logic [KT_DATA_W-1:0] mac_rx_tdata_i,
  input  logic [KT_KEEP_W-1:0] mac_rx_tkeep_i,
  input  logic                 mac_rx_tlast_i,
  input  kt_rx_user_t          mac_rx_tuser_i,

  // Toward the fabric
  output logic                 fab_tx_tvalid_o,
  output logic [KT_DATA_W-1:0] fab_tx_tdata_o,
  output logic [KT_KEEP_W-1:0] fab_tx_tkeep_o,
  output logic                 fab_tx_tlast_o,
  output kt_fab_user_t         fab_tx_tuser_o,

  // From the fabric
  input  logic                 fab_rx_tvalid_i,
  output logic                 fab_rx_tready_o,
  input  logic [KT_DATA_W-1:0] fab_rx_tdata_i,
  input  logic [KT_KEEP_W-1:0] fab_rx_tkeep_i,
  input  logic                 fab_rx_tlast_i,
  input  kt_fab_user_t         fab_rx_tuser_i,

  // MAC transmit
  output logic                 mac_tx_tvalid_o,
  output logic [KT_DATA_W-1:0] mac_tx_tdata_o,
  output logic [KT_KEEP_W-1:0] mac_tx_tkeep_o,
  output logic                 mac_tx_tlast_o,
  output logic                 mac_tx_stomp_o,
  input  logic                 mac_tx_ready_i,

  // APB4
  input  logic                 apb_psel_i,
  input  logic                 apb_penable_i,
  input  logic                 apb_pwrite_i,
  input  logic [KT_APB_AW-1:0] apb_paddr_i,
  input  logic [KT_APB_DW-1:0] apb_pwdata_i,
  input  logic [3:0]           apb_pstrb_i,
  input  logic [2:0]           apb_pprot_i,
  output logic [KT_APB_DW-1:0] apb_prdata_o,
  output logic                 apb_pready_o,
  output logic                 apb_pslverr_o
);

endmodule
