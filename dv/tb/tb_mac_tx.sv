// ============================================================================
// tb_mac_tx.sv : MAC transmitter, egress timing and pacing checker
// ============================================================================
module tb_mac_tx
  import kt_pkg::*;
  import tb_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  input  logic [63:0]  time_i,

  input  logic         fab_rx_tvalid,
  input  logic         fab_rx_tready,
  input  logic [63:0]  fab_rx_tdata,
  input  logic [7:0]   fab_rx_tkeep,
  input  logic         fab_rx_tlast,
  input  kt_fab_user_t fab_rx_tuser,

  input  logic         mac_tx_tvalid,
  input  logic [63:0]  mac_tx_tdata,
  input  logic [7:0]   mac_tx_tkeep,
  input  logic         mac_tx_tlast,
  input  logic         mac_tx_stomp,
  output logic         mac_tx_ready
);

  // Generator made by seed(), which tb_top calls at time zero
  tb_rng rng;

  function automatic void seed(input longint unsigned value);
    rng = new(value, 3);
  endfunction

  // ==========================================================================
  // Ready
  // ==========================================================================
  localparam int READY_HIGH   = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_WIRE   = 2;

  int ready_mode;
  int ready_drop_percent = 5;
  int ready_burst_max    = 20;
  int ready_low_left;

  // Wire model: 8 bytes sent a cycle, every frame padded to 60 bytes and
  // followed by 24 bytes of preamble, FCS and gap. READY_WIRE holds ready low
  // while the bytes waiting for the wire reach wire_limit.
  int wire_limit = 96;
  int wire_backlog;
  int wire_backlog_max;
  int wire_frame_len;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      wire_backlog   = 0;
      wire_frame_len = 0;
    end else begin
      wire_backlog = (wire_backlog > 8) ? wire_backlog - 8 : 0;
      if (mac_tx_tvalid === 1'b1) begin
        wire_backlog   += popcount8(mac_tx_tkeep);
        wire_frame_len += popcount8(mac_tx_tkeep);
        if (mac_tx_tlast === 1'b1) begin
          wire_backlog   += ((wire_frame_len < 60) ? 60 - wire_frame_len : 0) + 24;
          wire_frame_len  = 0;
        end
      end
      if (wire_backlog > wire_backlog_max) wire_backlog_max = wire_backlog;
    end

    case (ready_mode)
      READY_HIGH:   mac_tx_ready <= 1'b1;
      READY_WIRE:   mac_tx_ready <= (wire_backlog < wire_limit);
      default: begin
        if (ready_low_left > 0) begin
          ready_low_left--;
          mac_tx_ready <= 1'b0;
        end else if (rng.chance(ready_drop_percent)) begin
          ready_low_left = rng.range(0, ready_burst_max - 1);
          mac_tx_ready <= 1'b0;
        end else begin
          mac_tx_ready <= 1'b1;
        end
      end
    endcase
  end

  // ==========================================================================
  // Egress reference state
  // ==========================================================================
  typedef enum int {
    EG_IDLE,
    EG_OPEN,
    EG_DROP,
    EG_CUT
  } eg_state_e;

  typedef struct {
    longint unsigned cycle;
    logic [7:0]      keep;
    bit              last;
    bit              stomp;
  } expect_t;

  eg_state_e       state;
  int              credit;
  bit              ready_q;
  bit              ready_q_known;
  bit              ready_ring[32];
  longint unsigned reset_end;
  expect_t         expect_q[$];
  tb_egr_rec       taking;
  tb_egr_rec       pending[$];
  tb_egr_rec       sending;
  bit              out_open;
  longint unsigned latency_q[$];
  int unsigned     latency_seen[int];
  int              next_id;

  // Statistics
  int unsigned     frames_admitted;
  int unsigned     late_ready_frames;    // ready low in the admission cycle
  int unsigned     bubbles_checked;
  longint unsigned last_admit;
  int              last_admit_len;
  int unsigned     spacing_min_frames[int];
  longint unsigned admit_cycles[$];
  bit              record_admissions;

  function automatic void count_latency(input int cycles);
    if (latency_seen.exists(cycles)) latency_seen[cycles] = latency_seen[cycles] + 1;
    else latency_seen[cycles] = 1;
  endfunction

  function automatic bit idle();
    return state == EG_IDLE && expect_q.size() == 0 && pending.size() == 0 && !out_open;
  endfunction

  function automatic void reset_state();
    state         = EG_IDLE;
    credit        = 0;
    ready_q_known = 1'b0;
    expect_q.delete();
    pending.delete();
    latency_q.delete();
    taking        = null;
    sending       = null;
    out_open      = 1'b0;
    last_admit    = 0;
  endfunction

  function automatic int popcount8(input logic [7:0] v);
    int n;
    n = 0;
    for (int k = 0; k < 8; k++) n += int'(v[k]);
    return n;
  endfunction

  function automatic void try_check(input tb_egr_rec r);
    if (r.complete && r.out_done) sb.check_egress(r);
  endfunction

  // A corrected frame with its residence out of range is stomped
  function automatic bit range_stomp(input tb_egr_rec r);
    tb_parse_t       ps;
    longint unsigned res;
    ps  = tb_parse(r.data);
    res = r.departure - r.ts + {32'd0, r.latency};
    return tb_corrected(ps, int'(r.mode)) && res >= RES_LIMIT;
  endfunction

  function automatic int end_charge(input int length);
    return ((length < 60) ? 60 - length : 0) + int'(cfg_overhead);
  endfunction

  // Takes one beat of an admitted frame, returns the bytes charged
  function automatic int take_beat();
    int      charge;
    expect_t e;
    for (int k = 0; k < 8; k++) begin
      if (fab_rx_tkeep[k]) taking.data.push_back(fab_rx_tdata[8*k+:8]);
    end
    taking.sent_len += popcount8(fab_rx_tkeep);
    charge  = popcount8(fab_rx_tkeep);
    e       = '{default: 0};
    e.cycle = tb_cycle + 64'(EGR_LAT);
    e.keep  = fab_rx_tkeep;
    e.last  = fab_rx_tlast;
    if (fab_rx_tlast) begin
      taking.err      = fab_rx_tuser.err;
      taking.complete = 1'b1;
      e.stomp         = taking.err || range_stomp(taking);
      charge += end_charge(taking.sent_len);
      if (taking.err) sb.count(CNT_FAB_ERR);
    end
    expect_q.push_back(e);
    latency_q.push_back(tb_cycle);
    return charge;
  endfunction

  // ==========================================================================
  // Per-cycle checks
  // ==========================================================================
  always @(posedge clk) begin
    bit      exp_ready;
    bit      transfer;
    int      charge;
    expect_t e;
    tb_egr_rec done;

    if (!rst_n) begin
      if (fab_rx_tready !== 1'b0) tb_error("fab_rx_tready_o not low during reset");
      if (mac_tx_tvalid !== 1'b0) tb_error("mac_tx_tvalid_o not low during reset");
      reset_state();
      reset_end = tb_cycle + 1;
    end else begin

      // Ready toward the fabric
      exp_ready = (state != EG_IDLE) || (ready_q && credit < 8);
      if (state != EG_IDLE || ready_q_known) begin
        if (fab_rx_tready !== exp_ready) begin
          tb_error($sformatf("egress: fab_rx_tready_o %b, expected %b (state %s, registered ready %b, credit %0d)",
                             fab_rx_tready, exp_ready, state.name(), ready_q, credit));
        end else begin
          n_pass++;
        end
        if (state == EG_IDLE && exp_ready && fab_rx_tvalid === 1'b1 && fab_rx_tuser.sof) begin
          bubbles_checked++;
        end
      end

      // MAC transmit beat
      if (expect_q.size() != 0 && expect_q[0].cycle == tb_cycle) begin
        e = expect_q.pop_front();
        if (mac_tx_tvalid !== 1'b1) begin
          tb_error($sformatf("egress: beat expected on the MAC port, tvalid %b", mac_tx_tvalid));
        end else begin
          tb_check(mac_tx_tkeep === e.keep && mac_tx_tlast === e.last,
                   $sformatf("egress: keep %h last %b, expected %h %b", mac_tx_tkeep,
                             mac_tx_tlast, e.keep, e.last));
          tb_check(mac_tx_stomp === (e.last && e.stomp),
                   $sformatf("egress: stomp %b on a %s beat, expected %b", mac_tx_stomp,
                             e.last ? "last" : "middle", e.last && e.stomp));
        end
      end else if (mac_tx_tvalid !== 1'b0) begin
        tb_error($sformatf("egress: unexpected tvalid %b on the MAC port", mac_tx_tvalid));
      end

      // Assembly of the frame seen by the MAC
      if (mac_tx_tvalid === 1'b1) begin
        if (latency_q.size() == 0) begin
          tb_error("egress: beat on the MAC port with no beat taken from the fabric");
        end else begin
          count_latency(int'(tb_cycle - latency_q.pop_front()));
        end
        if (!out_open) begin
          out_open = 1'b1;
          sending  = (pending.size() != 0) ? pending[0] : null;
          if (sending == null) tb_error("egress: frame on the MAC port with no frame admitted");
          if (tb_cycle >= reset_end + 11) begin
            tb_check(ready_ring[5'(tb_cycle - 11)] == 1'b1,
                     "egress: frame started more than 11 cycles after mac_tx_ready_i fell");
            if (ready_ring[5'(tb_cycle - 10)] == 1'b0) late_ready_frames++;
          end
        end
        if (sending != null) begin
          for (int k = 0; k < 8; k++) begin
            if (mac_tx_tkeep[k]) sending.out.push_back(mac_tx_tdata[8*k+:8]);
          end
        end
        if (mac_tx_tlast === 1'b1) begin
          out_open = 1'b0;
          sb.count(CNT_EGR_FRAMES_OUT);
          if (sending != null) begin
            done            = pending.pop_front();
            done.stomp_seen = (mac_tx_stomp === 1'b1);
            done.out_done   = 1'b1;
            try_check(done);
          end
          sending = null;
        end
      end

      // Beat from the fabric
      transfer = (fab_rx_tvalid === 1'b1) && (fab_rx_tready === 1'b1);
      charge   = 0;
      case (state)
        EG_IDLE: begin
          if (transfer && fab_rx_tuser.sof) begin
            taking             = new();
            taking.id          = next_id++;
            taking.admit_cycle = tb_cycle;
            taking.departure   = time_i;
            taking.ts          = fab_rx_tuser.ts;
            taking.link_delay  = fab_rx_tuser.link_delay;
            taking.asym        = fab_rx_tuser.asym;
            taking.mode        = cfg_mode;
            taking.latency     = cfg_latency;
            taking.rate_ratio  = cfg_rate_ratio;
            pending.push_back(taking);
            sb.count(CNT_EGR_FRAMES_IN);
            frames_admitted++;
            if (record_admissions) admit_cycles.push_back(tb_cycle);
            if (last_admit != 0 && last_admit_len == 60) spacing_min_frames[int'(tb_cycle - last_admit)]++;
            last_admit = tb_cycle;
            charge     = take_beat();
            state      = fab_rx_tlast ? EG_IDLE : EG_OPEN;
            if (fab_rx_tlast) try_check(taking);
          end else if (transfer) begin
            sb.count(CNT_EGR_DROP_BEATS);
            if (!fab_rx_tlast) state = EG_DROP;
          end
        end
        EG_OPEN: begin
          if (transfer) begin
            charge = take_beat();
            if (fab_rx_tlast) begin
              state = EG_IDLE;
              try_check(taking);
            end
          end else if (fab_rx_tvalid !== 1'b1) begin
            // cut: the last beat taken ends the frame toward the MAC
            expect_q[$].last  = 1'b1;
            expect_q[$].stomp = 1'b1;
            taking.cut        = 1'b1;
            charge            = end_charge(taking.sent_len);
            sb.count(CNT_FAB_GAP);
            state             = EG_CUT;
          end
        end
        EG_DROP: begin
          if (transfer) begin
            sb.count(CNT_EGR_DROP_BEATS);
            if (fab_rx_tlast) state = EG_IDLE;
          end
        end
        default: begin
          if (transfer) begin
            for (int k = 0; k < 8; k++) begin
              if (fab_rx_tkeep[k]) taking.data.push_back(fab_rx_tdata[8*k+:8]);
            end
            if (fab_rx_tlast) begin
              taking.complete = 1'b1;
              state           = EG_IDLE;
              try_check(taking);
            end
          end
        end
      endcase
      if (state == EG_IDLE && taking != null && taking.complete) last_admit_len = taking.sent_len;

      // Pacing credit
      credit = credit - 8 + charge;
      if (credit < 0) credit = 0;
      ready_q       = (mac_tx_ready === 1'b1);
      ready_q_known = 1'b1;
    end
    ready_ring[5'(tb_cycle)] = (mac_tx_ready === 1'b1);
  end

endmodule
