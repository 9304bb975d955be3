// ============================================================================
// kt_pts_regs.sv : PCS timestamp unit APB4 register file
// ============================================================================
module kt_pts_regs
  import kt_pts_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 apb_psel_i,
  input  logic                                 apb_penable_i,
  input  logic                                 apb_pwrite_i,
  input  logic           [  KT_PTS_APB_AW-1:0] apb_paddr_i,
  input  logic           [  KT_PTS_APB_DW-1:0] apb_pwdata_i,
  input  logic           [KT_PTS_APB_DW/8-1:0] apb_pstrb_i,
  input  logic           [                2:0] apb_pprot_i,
  output logic           [  KT_PTS_APB_DW-1:0] apb_prdata_o,
  output logic                                 apb_pready_o,
  output logic                                 apb_pslverr_o,
  output logic                                 irq_o,
  output kt_pts_cfg_t                          tx_cfg_o,
  output kt_pts_cfg_t                          rx_cfg_o,
  input  kt_pts_status_t                       tx_status_i,
  input  logic                                 tx_status_valid_i,
  input  logic                                 tx_status_update_i,
  input  kt_pts_status_t                       rx_status_i,
  input  logic                                 rx_status_valid_i,
  input  logic                                 rx_status_update_i,
  input  logic                                 tx_out_of_reset_i,
  input  logic                                 rx_out_of_reset_i
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Constants
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned BYTES        = KT_PTS_APB_DW / 8;
  localparam int unsigned WORD_LSB     = $clog2(BYTES);

  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned CH_TX        = 0;
  localparam int unsigned CH_RX        = 1;

  // Counter order, shared by the counter offsets and the INT_STATUS bits
  localparam int unsigned CNT_STARTS     = 0;
  localparam int unsigned CNT_UNLOCKED   = 1;
  localparam int unsigned CNT_POINT_ERR  = 2;
  localparam int unsigned CNT_MISPLACED  = 3;
  localparam int unsigned CNT_MISSING    = 4;
  localparam int unsigned CNT_BAD_HEADER = 5;

  localparam int unsigned LEVEL_W      = KT_PTS_ST_CONFIGURED + 1;
  localparam int unsigned EVENT_W      = KT_PTS_INT_STALLED + 1;
  localparam int unsigned HOLD_W       = KT_PTS_TIME_W - KT_PTS_APB_DW + KT_PTS_FLAGS_W;

  // A channel block holds the counters and the stamp words of one channel
  localparam int unsigned BLOCK_LSB    = 6;
  localparam int unsigned BLOCK_W      = KT_PTS_APB_AW - BLOCK_LSB;

  localparam logic [BLOCK_W-1:0] TX_BLOCK = KT_PTS_REG_TX_BASE[KT_PTS_APB_AW-1:BLOCK_LSB];
  localparam logic [BLOCK_W-1:0] RX_BLOCK = KT_PTS_REG_RX_BASE[KT_PTS_APB_AW-1:BLOCK_LSB];

  // Stall count stops one above the largest timeout, so any timeout can expire
  localparam int unsigned STALL_W      = KT_PTS_TIMEOUT_W + 1;
  localparam logic [STALL_W-1:0] STALL_MAX = '1;
  // verilog_format: on

  typedef logic [KT_PTS_NUM_COUNTERS-1:0][KT_PTS_CNT_W-1:0] counts_t;

  // ==========================================================================
  // Byte-strobe merge
  // ==========================================================================
  function automatic logic [KT_PTS_APB_DW-1:0] strobe_merge(
      input logic [KT_PTS_APB_DW-1:0] old_value, input logic [KT_PTS_APB_DW-1:0] write_data,
      input logic [BYTES-1:0] strobe);
    logic [KT_PTS_APB_DW-1:0] merged;
    merged = old_value;
    for (int b = 0; b < BYTES; b++) begin
      if (strobe[b]) begin
        merged[8*b+:8] = write_data[8*b+:8];
      end
    end
    return merged;
  endfunction

  // ==========================================================================
  // Signals
  // ==========================================================================
  logic                                               ready_q;
  logic                                               access;
  logic                                               access_done;
  logic                                               write_done;
  logic                                               capture;

  logic           [   KT_PTS_APB_AW-1:0]              addr;
  logic           [         BLOCK_W-1:0]              addr_block;
  logic           [       BLOCK_LSB-1:0]              addr_offset;
  logic                                               addr_in_block;
  logic                                               block_channel;
  logic           [   KT_PTS_APB_DW-1:0]              read_value;
  logic                                               addr_mapped;
  logic                                               addr_read_only;
  logic                                               stamp_lo_read;

  logic           [   KT_PTS_APB_DW-1:0]              rdata_d;
  logic           [   KT_PTS_APB_DW-1:0]              rdata_q;
  logic                                               slverr_d;
  logic                                               slverr_q;

  // Per-channel state, packed so that assertions can take $past of an element
  kt_pts_cfg_t    [    NUM_CHANNELS-1:0]              cfg_d;
  kt_pts_cfg_t    [    NUM_CHANNELS-1:0]              cfg_q;
  logic           [KT_PTS_TIMEOUT_W-1:0]              timeout_d;
  logic           [KT_PTS_TIMEOUT_W-1:0]              timeout_q;
  logic           [    NUM_CHANNELS-1:0][EVENT_W-1:0] int_enable_d;
  logic           [    NUM_CHANNELS-1:0][EVENT_W-1:0] int_enable_q;
  logic           [    NUM_CHANNELS-1:0][EVENT_W-1:0] int_clear;
  logic           [    NUM_CHANNELS-1:0][EVENT_W-1:0] int_set;
  logic           [    NUM_CHANNELS-1:0][EVENT_W-1:0] int_status_d;
  logic           [    NUM_CHANNELS-1:0][EVENT_W-1:0] int_status_q;
  logic                                               irq_d;
  logic                                               irq_q;

  kt_pts_status_t [    NUM_CHANNELS-1:0]              status_in;
  logic           [    NUM_CHANNELS-1:0]              status_valid;
  logic           [    NUM_CHANNELS-1:0]              status_update;
  logic           [    NUM_CHANNELS-1:0]              out_of_reset;
  kt_pts_status_t [    NUM_CHANNELS-1:0]              view;
  counts_t        [    NUM_CHANNELS-1:0]              count_value;
  logic           [    NUM_CHANNELS-1:0][LEVEL_W-1:0] level;
  logic           [    NUM_CHANNELS-1:0][STALL_W-1:0] stall_count_q;
  logic           [    NUM_CHANNELS-1:0]              valid_before_q;
  logic           [    NUM_CHANNELS-1:0]              stalled;
  logic           [    NUM_CHANNELS-1:0]              stalled_q;
  logic           [    NUM_CHANNELS-1:0]              hold_load;
  logic           [    NUM_CHANNELS-1:0][ HOLD_W-1:0] hold_q;

  logic                                               unused_bits;

  // ==========================================================================
  // Channel inputs
  // ==========================================================================
  assign status_in[CH_TX]     = tx_status_i;
  assign status_in[CH_RX]     = rx_status_i;
  assign status_valid[CH_TX]  = tx_status_valid_i;
  assign status_valid[CH_RX]  = rx_status_valid_i;
  assign status_update[CH_TX] = tx_status_update_i;
  assign status_update[CH_RX] = rx_status_update_i;
  assign out_of_reset[CH_TX]  = tx_out_of_reset_i;
  assign out_of_reset[CH_RX]  = rx_out_of_reset_i;

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access        = apb_psel_i && apb_penable_i;
  assign access_done   = access && ready_q;
  assign write_done    = access_done && apb_pwrite_i;

  // Protection and the byte offset within a word are ignored
  assign unused_bits   = ^{apb_pprot_i, apb_paddr_i[WORD_LSB-1:0]};

  // ==========================================================================
  // Address decode
  // ==========================================================================
  assign addr          = {apb_paddr_i[KT_PTS_APB_AW-1:WORD_LSB], WORD_LSB'(0)};
  assign addr_block    = addr[KT_PTS_APB_AW-1:BLOCK_LSB];
  assign addr_offset   = addr[BLOCK_LSB-1:0];
  assign addr_in_block = (addr_block == TX_BLOCK) || (addr_block == RX_BLOCK);
  assign block_channel = (addr_block == RX_BLOCK);

  // ==========================================================================
  // Read mux
  // ==========================================================================
  always_comb begin
    read_value     = '0;
    addr_mapped    = 1'b1;
    addr_read_only = 1'b0;
    stamp_lo_read  = 1'b0;

    unique case (addr)
      KT_PTS_REG_ID: begin
        read_value     = KT_PTS_ID;
        addr_read_only = 1'b1;
      end

      KT_PTS_REG_CTRL: begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          read_value[KT_PTS_CH_SHIFT*ch+KT_PTS_CTRL_FEC]    = cfg_q[ch].fec;
          read_value[KT_PTS_CH_SHIFT*ch+KT_PTS_CTRL_BYPASS] = cfg_q[ch].bypass;
        end
      end

      KT_PTS_REG_TX_DELAY: read_value = cfg_q[CH_TX].delay;
      KT_PTS_REG_RX_DELAY: read_value = cfg_q[CH_RX].delay;
      KT_PTS_REG_TIMEOUT:  read_value = KT_PTS_APB_DW'(timeout_q);
      KT_PTS_REG_CLEAR:    read_value = '0;

      KT_PTS_REG_INT_ENABLE: begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          read_value[KT_PTS_CH_SHIFT*ch+:EVENT_W] = int_enable_q[ch];
        end
      end

      KT_PTS_REG_INT_STATUS: begin
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          read_value[KT_PTS_CH_SHIFT*ch+:EVENT_W] = int_status_q[ch];
        end
      end

      KT_PTS_REG_STATUS: begin
        addr_read_only = 1'b1;
        for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
          read_value[KT_PTS_CH_SHIFT*ch+:LEVEL_W] = level[ch];
        end
      end

      default: begin
        addr_read_only = 1'b1;
        if (addr_in_block) begin
          unique case (addr_offset)
            KT_PTS_OFS_STARTS[BLOCK_LSB-1:0]: begin
              read_value = count_value[block_channel][CNT_STARTS];
            end
            KT_PTS_OFS_UNLOCKED[BLOCK_LSB-1:0]: begin
              read_value = count_value[block_channel][CNT_UNLOCKED];
            end
            KT_PTS_OFS_POINT_ERR[BLOCK_LSB-1:0]: begin
              read_value = count_value[block_channel][CNT_POINT_ERR];
            end
            KT_PTS_OFS_MISPLACED[BLOCK_LSB-1:0]: begin
              read_value = count_value[block_channel][CNT_MISPLACED];
            end
            KT_PTS_OFS_MISSING[BLOCK_LSB-1:0]: begin
              read_value = count_value[block_channel][CNT_MISSING];
            end
            KT_PTS_OFS_BAD_HEADER[BLOCK_LSB-1:0]: begin
              read_value = count_value[block_channel][CNT_BAD_HEADER];
            end
            KT_PTS_OFS_STAMP_LO[BLOCK_LSB-1:0]: begin
              read_value    = view[block_channel].last_stamp[KT_PTS_APB_DW-1:0];
              stamp_lo_read = 1'b1;
            end
            KT_PTS_OFS_STAMP_HI[BLOCK_LSB-1:0]: begin
              read_value = hold_q[block_channel][KT_PTS_FLAGS_W+:KT_PTS_APB_DW];
            end
            KT_PTS_OFS_STAMP_FLAGS[BLOCK_LSB-1:0]: begin
              read_value = KT_PTS_APB_DW'(hold_q[block_channel][KT_PTS_FLAGS_W-1:0]);
            end
            default: addr_mapped = 1'b0;
          endcase
        end else begin
          addr_mapped = 1'b0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Read data and error response
  // ==========================================================================
  // Both are taken in the setup phase, so the APB outputs leave from flops. No
  // write completes in a setup phase, so the last write is already seen. A
  // status copy, event or stall that lands in the access phase is not.
  assign capture = apb_psel_i && !access_done;

  always_comb begin
    rdata_d  = '0;
    slverr_d = 1'b0;
    if (capture) begin
      slverr_d = !addr_mapped || (apb_pwrite_i && addr_read_only);
      if (!apb_pwrite_i) begin
        rdata_d = read_value;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else begin
      rdata_q  <= rdata_d;
      slverr_q <= slverr_d;
    end
  end

  assign apb_prdata_o  = rdata_q;
  assign apb_pready_o  = ready_q;
  assign apb_pslverr_o = slverr_q;

  // ==========================================================================
  // Writable registers
  // ==========================================================================
  always_comb begin
    timeout_d = timeout_q;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg_d[ch]        = cfg_q[ch];
      int_enable_d[ch] = int_enable_q[ch];
      int_clear[ch]    = '0;
    end

    if (write_done) begin
      unique case (addr)
        // Each channel owns one byte of CTRL and of the interrupt registers
        KT_PTS_REG_CTRL: begin
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (apb_pstrb_i[ch]) begin
              cfg_d[ch].fec    = apb_pwdata_i[KT_PTS_CH_SHIFT*ch+KT_PTS_CTRL_FEC];
              cfg_d[ch].bypass = apb_pwdata_i[KT_PTS_CH_SHIFT*ch+KT_PTS_CTRL_BYPASS];
            end
          end
        end

        KT_PTS_REG_TX_DELAY: begin
          cfg_d[CH_TX].delay = strobe_merge(cfg_q[CH_TX].delay, apb_pwdata_i, apb_pstrb_i);
        end

        KT_PTS_REG_RX_DELAY: begin
          cfg_d[CH_RX].delay = strobe_merge(cfg_q[CH_RX].delay, apb_pwdata_i, apb_pstrb_i);
        end

        KT_PTS_REG_TIMEOUT: begin
          timeout_d =
              KT_PTS_TIMEOUT_W'(strobe_merge(KT_PTS_APB_DW'(timeout_q), apb_pwdata_i, apb_pstrb_i));
        end

        // Both clear bits sit in byte 0, bit 0 for transmit and bit 1 for receive
        KT_PTS_REG_CLEAR: begin
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (apb_pstrb_i[0] && apb_pwdata_i[ch]) begin
              cfg_d[ch].clear_seq = cfg_q[ch].clear_seq + KT_PTS_SEQ_W'(1);
            end
          end
        end

        KT_PTS_REG_INT_ENABLE: begin
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (apb_pstrb_i[ch]) begin
              int_enable_d[ch] = apb_pwdata_i[KT_PTS_CH_SHIFT*ch+:EVENT_W];
            end
          end
        end

        KT_PTS_REG_INT_STATUS: begin
          for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
            if (apb_pstrb_i[ch]) begin
              int_clear[ch] = apb_pwdata_i[KT_PTS_CH_SHIFT*ch+:EVENT_W];
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q <= KT_PTS_TIMEOUT_RESET;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        cfg_q[ch]        <= KT_PTS_CFG_RESET;
        int_enable_q[ch] <= '0;
      end
    end else begin
      timeout_q <= timeout_d;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        cfg_q[ch]        <= cfg_d[ch];
        int_enable_q[ch] <= int_enable_d[ch];
      end
    end
  end

  assign tx_cfg_o = cfg_q[CH_TX];
  assign rx_cfg_o = cfg_q[CH_RX];

  // ==========================================================================
  // Per-channel status
  // ==========================================================================
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_channel
    counts_t                           previous_count_q;
    logic    [       KT_PTS_SEQ_W-1:0] previous_clears_q;
    logic                              same_clears;
    logic    [KT_PTS_NUM_COUNTERS-1:0] count_event;
    logic    [            STALL_W-1:0] stall_count_d;

    // Status copy, zero while invalid
    assign view[ch]                        = status_valid[ch] ? status_in[ch] : '0;

    assign count_value[ch][CNT_STARTS]     = view[ch].counters.starts;
    assign count_value[ch][CNT_UNLOCKED]   = view[ch].counters.unlocked;
    assign count_value[ch][CNT_POINT_ERR]  = view[ch].counters.point_errors;
    assign count_value[ch][CNT_MISPLACED]  = view[ch].counters.misplaced;
    assign count_value[ch][CNT_MISSING]    = view[ch].counters.missing;
    assign count_value[ch][CNT_BAD_HEADER] = view[ch].counters.bad_headers;

    // Counter events
    // The first copy after the mirror was reset lands together with its
    // update pulse and follows no valid copy, so it raises no event.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_before_q[ch] <= 1'b0;
      end else begin
        valid_before_q[ch] <= status_valid[ch];
      end
    end

    // Loaded with every copy and compared only after one has been taken, so
    // these need no reset.
    always_ff @(posedge clk_i) begin
      if (status_update[ch]) begin
        previous_count_q  <= count_value[ch];
        previous_clears_q <= view[ch].clear_count;
      end
    end

    assign same_clears = (view[ch].clear_count == previous_clears_q);

    for (genvar i = 0; i < KT_PTS_NUM_COUNTERS; i++) begin : gen_event
      assign count_event[i] = status_update[ch] && valid_before_q[ch] &&
                              (same_clears ? (count_value[ch][i] != previous_count_q[i])
                                           : (count_value[ch][i] != '0));
    end

    // Mirror stall
    always_comb begin
      stall_count_d = stall_count_q[ch];
      if (status_update[ch]) begin
        stall_count_d = '0;
      end else if (stall_count_q[ch] != STALL_MAX) begin
        stall_count_d = stall_count_q[ch] + STALL_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_count_q[ch] <= '0;
        stalled_q[ch]     <= 1'b0;
      end else begin
        stall_count_q[ch] <= stall_count_d;
        stalled_q[ch]     <= stalled[ch];
      end
    end

    assign stalled[ch] = (stall_count_q[ch] > STALL_W'(timeout_q));

    // Status levels
    always_comb begin
      level[ch]                       = '0;
      level[ch][KT_PTS_ST_IN_RESET]   = !out_of_reset[ch];
      level[ch][KT_PTS_ST_MIRROR]     = status_valid[ch];
      level[ch][KT_PTS_ST_STALLED]    = stalled[ch];
      level[ch][KT_PTS_ST_LOCK]       = view[ch].lock;
      level[ch][KT_PTS_ST_ALIGN]      = view[ch].align;
      level[ch][KT_PTS_ST_CONFIGURED] = view[ch].configured;
    end

    // Interrupt events
    assign int_set[ch][KT_PTS_NUM_COUNTERS-1:0] = count_event;
    assign int_set[ch][KT_PTS_INT_STALLED]      = stalled[ch] && !stalled_q[ch];

    // A set wins over a write-1 clear in the same cycle
    assign int_status_d[ch]                     = (int_status_q[ch] & ~int_clear[ch]) | int_set[ch];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        int_status_q[ch] <= '0;
      end else begin
        int_status_q[ch] <= int_status_d[ch];
      end
    end

    // Stamp holding register
    // Loaded when STAMP_LO is taken, from the same copy, so that STAMP_HI
    // and STAMP_FLAGS return the same stamp even if a new copy lands first.
    assign hold_load[ch] = capture && !apb_pwrite_i && stamp_lo_read && (block_channel == 1'(ch));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[ch] <= '0;
      end else if (hold_load[ch]) begin
        hold_q[ch] <= {view[ch].last_stamp[KT_PTS_TIME_W-1:KT_PTS_APB_DW], view[ch].last_flags};
      end
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  always_comb begin
    irq_d = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      irq_d = irq_d || ((int_status_q[ch] & int_enable_q[ch]) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off
  logic [NUM_CHANNELS-1:0] irq_source;
  logic [NUM_CHANNELS-1:0] first_copy;

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : gen_check
    assign irq_source[ch] = (int_status_q[ch] & int_enable_q[ch]) != '0;
    assign first_copy[ch] = status_update[ch] && !valid_before_q[ch];
  end

  // APB protocol
  `KT_ASSERT(ApbSetupFirst, access |-> $past(apb_psel_i && !access_done))
  `KT_ASSERT(ApbAccessFollows, apb_psel_i && !apb_penable_i |=> access)
  `KT_ASSERT(ApbAddrStable, access |-> $stable({apb_paddr_i, apb_pwrite_i}))
  `KT_ASSERT(ApbWdataStable, access && apb_pwrite_i |-> $stable({apb_pwdata_i, apb_pstrb_i}))
  `KT_ASSERT(ApbReadNoStrobe, apb_psel_i && !apb_pwrite_i |-> apb_pstrb_i == '0)
  `KT_ASSERT_KNOWN(ApbSelKnown, apb_psel_i)
  `KT_ASSERT(ApbCtrlKnown, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, addr}))
  `KT_ASSERT(ApbReadyAfterReset, $past(rst_ni) |-> apb_pready_o)
  `KT_ASSERT(ApbQuietOutsideAccess, !access |-> !apb_pslverr_o && (apb_prdata_o == '0))
  `KT_ASSERT(ApbErrorOnBadWrite, $past(capture && apb_pwrite_i && addr_read_only) |-> apb_pslverr_o)

  // Outputs
  `KT_ASSERT_KNOWN(PrdataKnown, apb_prdata_o)
  `KT_ASSERT_KNOWN(CfgKnown, {tx_cfg_o, rx_cfg_o})
  `KT_ASSERT_KNOWN(IrqKnown, irq_o)
  `KT_ASSERT(IrqFollowsStatus, irq_o == $past(irq_source != '0))

  // Mirror inputs
  `KT_ASSERT(UpdateWhenValid, (status_update & ~status_valid) == '0)
  `KT_ASSERT_KNOWN(StatusControlKnown, {status_valid, status_update})
  `KT_ASSERT(TxStatusKnown, tx_status_valid_i |-> !$isunknown(tx_status_i))
  `KT_ASSERT(RxStatusKnown, rx_status_valid_i |-> !$isunknown(rx_status_i))

  // Configuration changes only on a write, and a clear moves its number by one
  `KT_ASSERT(CfgOnWrite, $changed(cfg_q) |-> $past(write_done))
  `KT_ASSERT(TxClearStep, $changed(cfg_q[CH_TX].clear_seq) |->
                          cfg_q[CH_TX].clear_seq == $past(cfg_q[CH_TX].clear_seq) + KT_PTS_SEQ_W'(1))
  `KT_ASSERT(RxClearStep, $changed(cfg_q[CH_RX].clear_seq) |->
                          cfg_q[CH_RX].clear_seq == $past(cfg_q[CH_RX].clear_seq) + KT_PTS_SEQ_W'(1))

  // Events are sticky until a write-1 clear, and a set always lands
  `KT_ASSERT(EventSticky, ($past(int_status_q) & ~int_status_q & ~$past(int_clear)) == '0)
  `KT_ASSERT(EventSetWins, ($past(int_set) & ~int_status_q) == '0)

  // A copy that follows no valid copy raises no counter event
  `KT_ASSERT(TxFirstCopyQuiet, first_copy[CH_TX] |-> int_set[CH_TX][KT_PTS_NUM_COUNTERS-1:0] == '0)
  `KT_ASSERT(RxFirstCopyQuiet, first_copy[CH_RX] |-> int_set[CH_RX][KT_PTS_NUM_COUNTERS-1:0] == '0)

  // Stall count restarts on every copy
  `KT_ASSERT(TxStallRestart, $past(status_update[CH_TX]) |-> stall_count_q[CH_TX] == '0)
  `KT_ASSERT(RxStallRestart, $past(status_update[CH_RX]) |-> stall_count_q[CH_RX] == '0)

  // The holding register moves only on a STAMP_LO read
  `KT_ASSERT(TxHoldOnRead, $changed(hold_q[CH_TX]) |-> $past(hold_load[CH_TX]))
  `KT_ASSERT(RxHoldOnRead, $changed(hold_q[CH_RX]) |-> $past(hold_load[CH_RX]))
  `KT_ASSERT(HoldOneChannel, !(hold_load[CH_TX] && hold_load[CH_RX]))

  `KT_COVER(WriteReadOnly, write_done && addr_read_only)
  `KT_COVER(Unmapped, access_done && !addr_mapped)
  `KT_COVER(SetMeetsClear, (int_set & int_clear) != '0)
  `KT_COVER(StallRise, int_set[CH_TX][KT_PTS_INT_STALLED] || int_set[CH_RX][KT_PTS_INT_STALLED])
  `KT_COVER(CounterEvent, int_set[CH_RX][KT_PTS_NUM_COUNTERS-1:0] != '0)
  // verilog_format: on

endmodule
