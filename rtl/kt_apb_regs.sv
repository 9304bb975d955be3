// ============================================================================
// kt_apb_regs.sv : APB4 configuration registers and event counters
// ============================================================================
module kt_apb_regs
  import kt_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         apb_psel_i,
  input  logic                         apb_penable_i,
  input  logic                         apb_pwrite_i,
  input  logic       [  KT_APB_AW-1:0] apb_paddr_i,
  input  logic       [  KT_APB_DW-1:0] apb_pwdata_i,
  input  logic       [KT_APB_DW/8-1:0] apb_pstrb_i,
  input  logic       [            2:0] apb_pprot_i,
  output logic       [  KT_APB_DW-1:0] apb_prdata_o,
  output logic                         apb_pready_o,
  output logic                         apb_pslverr_o,
  output kt_cfg_t                      cfg_o,
  input  kt_events_t                   events_i
);

  `include "kt_assert.svh"

  // ==========================================================================
  // Register map
  // ==========================================================================
  // verilog_format: off
  localparam logic [KT_APB_AW-1:0] ADDR_ID            = 12'h000;
  localparam logic [KT_APB_AW-1:0] ADDR_CTRL          = 12'h004;
  localparam logic [KT_APB_AW-1:0] ADDR_LATENCY       = 12'h008;
  localparam logic [KT_APB_AW-1:0] ADDR_LINK_DELAY_LO = 12'h00C;
  localparam logic [KT_APB_AW-1:0] ADDR_LINK_DELAY_HI = 12'h010;
  localparam logic [KT_APB_AW-1:0] ADDR_ASYMMETRY     = 12'h014;
  localparam logic [KT_APB_AW-1:0] ADDR_RATE_RATIO    = 12'h018;
  localparam logic [KT_APB_AW-1:0] ADDR_PACE_OVERHEAD = 12'h01C;
  localparam logic [KT_APB_AW-1:0] ADDR_COUNTER_CTRL  = 12'h020;
  localparam logic [KT_APB_AW-1:0] ADDR_COUNTER_BASE  = 12'h040;

  localparam int unsigned BYTES         = KT_APB_DW / 8;
  localparam int unsigned WORD_LSB      = $clog2(BYTES);
  localparam int unsigned WORD_W        = KT_APB_AW - WORD_LSB;
  localparam int unsigned LINK_HI_W     = KT_LINK_W - KT_APB_DW;
  localparam int unsigned MODE_W        = $bits(kt_mode_e);
  localparam int unsigned COUNTER_CLEAR = 0;
  // verilog_format: on

  // ==========================================================================
  // Counter order, one counter per event in the order of kt_events_t
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned NUM_COUNTERS  = $bits(kt_events_t);
  localparam int unsigned COUNTER_IDX_W = $clog2(NUM_COUNTERS);
  localparam int unsigned COUNTER_SLOTS = 2 ** COUNTER_IDX_W;

  localparam int unsigned CNT_ING_FRAMES_IN      = 0;
  localparam int unsigned CNT_ING_FRAMES_OUT     = 1;
  localparam int unsigned CNT_ING_FCS_ERR        = 2;
  localparam int unsigned CNT_ING_DROP_BEATS     = 3;
  localparam int unsigned CNT_EGR_FRAMES_IN      = 4;
  localparam int unsigned CNT_EGR_FRAMES_OUT     = 5;
  localparam int unsigned CNT_EGR_DROP_BEATS     = 6;
  localparam int unsigned CNT_CORRECTED          = 7;
  localparam int unsigned CNT_SATURATED          = 8;
  localparam int unsigned CNT_RES_ERR_RESIDENCE  = 9;
  localparam int unsigned CNT_RES_ERR_PRODUCT    = 10;
  localparam int unsigned CNT_RES_ERR_DELTA      = 11;
  localparam int unsigned CNT_RES_ERR_CORRECTION = 12;
  localparam int unsigned CNT_RANGE_ERR          = 13;
  localparam int unsigned CNT_RUNT               = 14;
  localparam int unsigned CNT_FAB_GAP            = 15;
  localparam int unsigned CNT_FAB_ERR            = 16;

  localparam logic [KT_CNT_W-1:0] COUNT_MAX = '1;

  localparam logic [WORD_W-1:0] COUNTER_WORD_FIRST = ADDR_COUNTER_BASE[KT_APB_AW-1:WORD_LSB];
  localparam logic [WORD_W-1:0] COUNTER_WORD_END   = WORD_W'(COUNTER_WORD_FIRST + NUM_COUNTERS);

  // ==========================================================================
  // Reset values
  // ==========================================================================
  localparam kt_cfg_t CFG_RESET = '{
      mode:           KT_MODE_BYPASS,
      latency:        '0,
      latency_res:    '0,
      link_delay:     '0,
      asym:           '0,
      rate_ratio:     '0,
      rate_ratio_res: '0,
      overhead:       KT_OVH_RESET
  };
  // verilog_format: on

  // ==========================================================================
  // Byte-strobe merge
  // ==========================================================================
  function automatic logic [KT_APB_DW-1:0] strobe_merge(input logic [KT_APB_DW-1:0] old_value,
                                                        input logic [KT_APB_DW-1:0] write_data,
                                                        input logic [BYTES-1:0] strobe);
    logic [KT_APB_DW-1:0] merged;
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
  logic                        ready_q;
  logic                        access;
  logic                        capture;
  logic                        access_done;
  logic                        write_done;

  logic    [    KT_APB_DW-1:0] read_value;
  logic                        addr_mapped;
  logic                        addr_read_only;
  logic    [       WORD_W-1:0] addr_word;
  logic    [    KT_APB_AW-1:0] addr;
  logic                        addr_is_counter;
  logic    [COUNTER_IDX_W-1:0] counter_index;

  kt_cfg_t                     cfg_d;
  kt_cfg_t                     cfg_q;
  logic    [    KT_APB_DW-1:0] link_low_d;
  logic    [    KT_APB_DW-1:0] link_low_q;
  logic    [     KT_LAT_W-1:0] latency_write_d;
  logic    [     KT_LAT_W-1:0] latency_write_q;
  logic    [      KT_RR_W-1:0] ratio_write_d;
  logic    [      KT_RR_W-1:0] ratio_write_q;

  logic                        counter_clear;
  logic    [ NUM_COUNTERS-1:0] event_vec;
  logic    [     KT_CNT_W-1:0] count_next      [COUNTER_SLOTS];

  logic    [    KT_APB_DW-1:0] rdata_d;
  logic    [    KT_APB_DW-1:0] rdata_q;
  logic                        slverr_d;
  logic                        slverr_q;

  logic                        unused_bits;

  assign unused_bits = ^{apb_pprot_i, apb_paddr_i[WORD_LSB-1:0]};

  // ==========================================================================
  // APB handshake
  // ==========================================================================

  // Zero wait states once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign access          = apb_psel_i && apb_penable_i;
  assign access_done     = access && ready_q;
  assign write_done      = access_done && apb_pwrite_i;

  // ==========================================================================
  // Address decode and read mux
  // ==========================================================================
  // The byte offset within a word is ignored
  assign addr_word       = apb_paddr_i[KT_APB_AW-1:WORD_LSB];
  assign addr            = {addr_word, WORD_LSB'(0)};
  assign addr_is_counter = (addr_word >= COUNTER_WORD_FIRST) && (addr_word < COUNTER_WORD_END);
  assign counter_index   = COUNTER_IDX_W'(addr_word - COUNTER_WORD_FIRST);

  always_comb begin
    read_value     = '0;
    addr_mapped    = 1'b1;
    addr_read_only = 1'b0;

    unique case (addr)
      ADDR_ID: begin
        read_value     = KT_ID_VALUE;
        addr_read_only = 1'b1;
      end
      ADDR_CTRL:          read_value = KT_APB_DW'(cfg_q.mode);
      ADDR_LATENCY:       read_value = cfg_q.latency;
      ADDR_LINK_DELAY_LO: read_value = link_low_q;
      ADDR_LINK_DELAY_HI: read_value = KT_APB_DW'(cfg_q.link_delay[KT_LINK_W-1:KT_APB_DW]);
      ADDR_ASYMMETRY:     read_value = cfg_q.asym;
      ADDR_RATE_RATIO:    read_value = cfg_q.rate_ratio;
      ADDR_PACE_OVERHEAD: read_value = KT_APB_DW'(cfg_q.overhead);
      ADDR_COUNTER_CTRL:  read_value = '0;
      default: begin
        if (addr_is_counter) begin
          read_value     = count_next[counter_index];
          addr_read_only = 1'b1;
        end else begin
          addr_mapped = 1'b0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Read data and error response
  // ==========================================================================
  // Both are registered in every cycle of a transfer before its last, so the
  // APB outputs leave from flops. No write completes in such a cycle, hence
  // the registers already hold what the access phase shows and the counters
  // are read at their next value.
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

  assign apb_prdata_o    = rdata_q;
  assign apb_pready_o    = ready_q;
  assign apb_pslverr_o   = slverr_q;

  // ==========================================================================
  // Staged words
  // ==========================================================================
  // LATENCY and RATE_RATIO are merged with their strobes in the setup phase,
  // so their residue trees start from flops rather than from the APB inputs.
  // The staged word is exact because APB holds address, data and strobes
  // through the access phase and only a completed write changes a register.
  assign latency_write_d = strobe_merge(cfg_q.latency, apb_pwdata_i, apb_pstrb_i);
  assign ratio_write_d   = strobe_merge(cfg_q.rate_ratio, apb_pwdata_i, apb_pstrb_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_write_q <= '0;
      ratio_write_q   <= '0;
    end else begin
      latency_write_q <= latency_write_d;
      ratio_write_q   <= ratio_write_d;
    end
  end

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  always_comb begin
    cfg_d      = cfg_q;
    link_low_d = link_low_q;

    if (write_done) begin
      unique case (addr)
        ADDR_CTRL: begin
          if (apb_pstrb_i[0]) begin
            cfg_d.mode = kt_mode_e'(apb_pwdata_i[MODE_W-1:0]);
          end
        end
        ADDR_LATENCY: begin
          cfg_d.latency     = latency_write_q;
          cfg_d.latency_res = kt_res_u(KT_RESV_W'(latency_write_q));
        end
        ADDR_LINK_DELAY_LO: begin
          link_low_d = strobe_merge(link_low_q, apb_pwdata_i, apb_pstrb_i);
        end
        // Any write here moves the staged low word into the live value
        ADDR_LINK_DELAY_HI: begin
          cfg_d.link_delay[KT_APB_DW-1:0] = link_low_q;
          if (apb_pstrb_i[0]) begin
            cfg_d.link_delay[KT_LINK_W-1:KT_APB_DW] = apb_pwdata_i[LINK_HI_W-1:0];
          end
        end
        ADDR_ASYMMETRY: begin
          cfg_d.asym = strobe_merge(cfg_q.asym, apb_pwdata_i, apb_pstrb_i);
        end
        ADDR_RATE_RATIO: begin
          cfg_d.rate_ratio     = ratio_write_q;
          cfg_d.rate_ratio_res = kt_res_s(KT_RESV_W'(ratio_write_q), KT_RR_W);
        end
        ADDR_PACE_OVERHEAD: begin
          if (apb_pstrb_i[0]) begin
            cfg_d.overhead = apb_pwdata_i[KT_OVH_W-1:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q      <= CFG_RESET;
      link_low_q <= '0;
    end else begin
      cfg_q      <= cfg_d;
      link_low_q <= link_low_d;
    end
  end

  assign cfg_o = cfg_q;

  // ==========================================================================
  // Event counters
  // ==========================================================================
  assign counter_clear = write_done && (addr == ADDR_COUNTER_CTRL) &&
                         apb_pstrb_i[0] && apb_pwdata_i[COUNTER_CLEAR];

  // Counter order
  always_comb begin
    event_vec[CNT_ING_FRAMES_IN]      = events_i.ing_frame_in;
    event_vec[CNT_ING_FRAMES_OUT]     = events_i.ing_frame_out;
    event_vec[CNT_ING_FCS_ERR]        = events_i.ing_fcs_err;
    event_vec[CNT_ING_DROP_BEATS]     = events_i.ing_drop_beat;
    event_vec[CNT_EGR_FRAMES_IN]      = events_i.egr_frame_in;
    event_vec[CNT_EGR_FRAMES_OUT]     = events_i.egr_frame_out;
    event_vec[CNT_EGR_DROP_BEATS]     = events_i.egr_drop_beat;
    event_vec[CNT_CORRECTED]          = events_i.corrected;
    event_vec[CNT_SATURATED]          = events_i.saturated;
    event_vec[CNT_RES_ERR_RESIDENCE]  = events_i.residue_err[KT_CHK_RESIDENCE];
    event_vec[CNT_RES_ERR_PRODUCT]    = events_i.residue_err[KT_CHK_PRODUCT];
    event_vec[CNT_RES_ERR_DELTA]      = events_i.residue_err[KT_CHK_DELTA];
    event_vec[CNT_RES_ERR_CORRECTION] = events_i.residue_err[KT_CHK_CORRECTION];
    event_vec[CNT_RANGE_ERR]          = events_i.range_err;
    event_vec[CNT_RUNT]               = events_i.runt;
    event_vec[CNT_FAB_GAP]            = events_i.fab_gap;
    event_vec[CNT_FAB_ERR]            = events_i.fab_err;
  end

  for (genvar i = 0; i < NUM_COUNTERS; i++) begin : gen_counter
    logic [KT_CNT_W-1:0] count_d;
    logic [KT_CNT_W-1:0] count_q;

    // A clear wins over an increment in the same cycle
    always_comb begin
      count_d = count_q;
      if (counter_clear) begin
        count_d = '0;
      end else if (event_vec[i] && (count_q != COUNT_MAX)) begin
        count_d = count_q + KT_CNT_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_d;
      end
    end

    assign count_next[i] = count_d;

    // Saturation, written without $past because Verilator 5.052 reads the
    // first generate instance in $past of a variable local to this block.
    `KT_ASSERT(a_count_saturates, (count_q == COUNT_MAX) && !counter_clear |=> count_q == COUNT_MAX)
    `KT_ASSERT(a_count_no_wrap, !counter_clear |-> count_d >= count_q)
    `KT_ASSERT(a_count_clear, counter_clear |=> count_q == '0)
    `KT_COVER(c_count_saturated, event_vec[i] && (count_q == COUNT_MAX))
  end

  // Unused read slots keep the mux free of out-of-range reads
  for (genvar i = NUM_COUNTERS; i < COUNTER_SLOTS; i++) begin : gen_spare_slot
    assign count_next[i] = '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // APB protocol
  `KT_ASSERT(a_apb_setup_first, access |-> $past(apb_psel_i && !access_done))
  `KT_ASSERT(a_apb_access_follows, apb_psel_i && !apb_penable_i |=> access)
  `KT_ASSERT(a_apb_addr_stable, access |-> $stable({apb_paddr_i, apb_pwrite_i}))
  `KT_ASSERT(a_apb_wdata_stable, access && apb_pwrite_i |-> $stable({apb_pwdata_i, apb_pstrb_i}))
  `KT_ASSERT(a_apb_read_no_strobe, apb_psel_i && !apb_pwrite_i |-> apb_pstrb_i == '0)
  `KT_ASSERT_KNOWN(a_apb_psel_known, apb_psel_i)
  `KT_ASSERT(a_apb_ctrl_known, apb_psel_i |-> !$isunknown({apb_penable_i, apb_pwrite_i, addr}))
  `KT_ASSERT(a_apb_ready_after_reset, $past(rst_ni) |-> apb_pready_o)
  `KT_ASSERT(a_apb_quiet_outside_access, !access |-> !apb_pslverr_o && (apb_prdata_o == '0))

  // Outputs
  `KT_ASSERT_KNOWN(a_prdata_known, apb_prdata_o)
  `KT_ASSERT_KNOWN(a_cfg_known, cfg_o)
  `KT_ASSERT_KNOWN(a_events_known, events_i)

  // Residues match their values
  `KT_ASSERT(a_latency_res, cfg_q.latency_res == kt_res_u(KT_RESV_W'(cfg_q.latency)))
  `KT_ASSERT(a_ratio_res, cfg_q.rate_ratio_res == kt_res_s(KT_RESV_W'(cfg_q.rate_ratio), KT_RR_W))

  `KT_COVER(c_write_read_only, write_done && addr_read_only)
  `KT_COVER(c_unmapped, access_done && !addr_mapped)
  `KT_COVER(c_clear_with_event, counter_clear && (event_vec != '0))

endmodule
