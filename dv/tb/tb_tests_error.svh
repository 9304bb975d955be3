// ============================================================================
// tb_tests_error.svh : error, reset, counter and configuration tests
// ============================================================================

// ============================================================================
// Port monitors
// ============================================================================
// Independent of the block models, they record where frames begin and end on
// every port so that a test can compare cycles and beat counts with the
// specification. They run only while a test of this file has set err_on.
bit              err_on;

// MAC transmit port
bit              err_tx_open;
int              err_tx_beats;
longint unsigned err_tx_first;
byte unsigned    err_tx_bytes[$];
int unsigned     err_underruns;
longint unsigned err_txf_first[$];
longint unsigned err_txf_last[$];
int              err_txf_beats[$];
bit              err_txf_stomp[$];
logic [7:0]      err_txf_keep[$];
int              err_txf_start[$];
byte unsigned    err_txf_bytes[$];

// Toward the fabric
bit              err_ftx_open;
int unsigned     err_ingress_cuts;
longint unsigned err_ftx_first[$];
longint unsigned err_ftx_last[$];

// MAC receive port, section 5.3
bit              err_rx_open;
bit              err_rx_dropping;
longint unsigned err_rx_first[$];
int unsigned     err_rx_dropped;

// Fabric input, sections 6.1 and 6.7
localparam int ERR_FAB_IDLE = 0;
localparam int ERR_FAB_OPEN = 1;
localparam int ERR_FAB_DROP = 2;
localparam int ERR_FAB_CUT  = 3;

int              err_fab_state;
longint unsigned err_admit[$];
int unsigned     err_fab_dropped;

// Admitted frames with their sideband, kept when err_keep_frames is set
bit              err_keep_frames;
longint unsigned err_admit_departure[$];
longint unsigned err_admit_ts[$];
logic [39:0]     err_admit_link[$];
logic [31:0]     err_admit_asym[$];
int              err_admit_start[$];
byte unsigned    err_admit_bytes[$];

always @(posedge clk) begin
  bit transfer;
  if (err_on) begin
    if (rst_n !== 1'b1) begin
      if (err_tx_open) err_underruns++;
      if (err_ftx_open) err_ingress_cuts++;
      err_tx_open     = 1'b0;
      err_ftx_open    = 1'b0;
      err_rx_open     = 1'b0;
      err_rx_dropping = 1'b0;
      err_fab_state   = ERR_FAB_IDLE;
    end else begin

      // MAC transmit
      if (mac_tx_tvalid === 1'b1) begin
        if (!err_tx_open) begin
          err_tx_open  = 1'b1;
          err_tx_beats = 0;
          err_tx_first = tb_cycle;
          err_tx_bytes.delete();
        end
        err_tx_beats++;
        for (int k = 0; k < 8; k++) begin
          if (mac_tx_tkeep[k]) err_tx_bytes.push_back(mac_tx_tdata[8*k+:8]);
        end
        if (mac_tx_tlast === 1'b1) begin
          err_txf_first.push_back(err_tx_first);
          err_txf_last.push_back(tb_cycle);
          err_txf_beats.push_back(err_tx_beats);
          err_txf_stomp.push_back(mac_tx_stomp === 1'b1);
          err_txf_keep.push_back(mac_tx_tkeep);
          err_txf_start.push_back(err_txf_bytes.size());
          foreach (err_tx_bytes[i]) err_txf_bytes.push_back(err_tx_bytes[i]);
          err_tx_open = 1'b0;
        end
      end else if (err_tx_open) begin
        tb_error("MAC transmit: tvalid low inside a frame out of reset");
        err_tx_open = 1'b0;
      end

      // Toward the fabric
      if (fab_tx_tvalid === 1'b1) begin
        if (!err_ftx_open) begin
          tb_check(fab_tx_tuser.sof === 1'b1, "toward the fabric: a frame begins without sof");
          err_ftx_first.push_back(tb_cycle);
          err_ftx_open = 1'b1;
        end
        if (fab_tx_tlast === 1'b1) begin
          err_ftx_last.push_back(tb_cycle);
          err_ftx_open = 1'b0;
        end
      end

      // MAC receive
      if (mac_rx_tvalid === 1'b1) begin
        if (err_rx_dropping) begin
          err_rx_dropped++;
          err_rx_dropping = !mac_rx_tlast;
        end else if (err_rx_open) begin
          err_rx_open = !mac_rx_tlast;
        end else if (mac_rx_tuser.sof) begin
          err_rx_first.push_back(tb_cycle);
          err_rx_open = !mac_rx_tlast;
        end else begin
          err_rx_dropped++;
          err_rx_dropping = !mac_rx_tlast;
        end
      end

      // Fabric input
      transfer = (fab_rx_tvalid === 1'b1) && (fab_rx_tready === 1'b1);
      if (err_keep_frames && transfer && err_fab_state == ERR_FAB_IDLE && fab_rx_tuser.sof) begin
        err_admit_departure.push_back(time_q);
        err_admit_ts.push_back(fab_rx_tuser.ts);
        err_admit_link.push_back(fab_rx_tuser.link_delay);
        err_admit_asym.push_back(fab_rx_tuser.asym);
        err_admit_start.push_back(err_admit_bytes.size());
      end
      if (err_keep_frames && transfer &&
          (err_fab_state == ERR_FAB_OPEN || (err_fab_state == ERR_FAB_IDLE && fab_rx_tuser.sof))) begin
        for (int k = 0; k < 8; k++) begin
          if (fab_rx_tkeep[k]) err_admit_bytes.push_back(fab_rx_tdata[8*k+:8]);
        end
      end
      case (err_fab_state)
        ERR_FAB_IDLE: begin
          if (transfer && fab_rx_tuser.sof) begin
            err_admit.push_back(tb_cycle);
            err_fab_state = fab_rx_tlast ? ERR_FAB_IDLE : ERR_FAB_OPEN;
          end else if (transfer) begin
            err_fab_dropped++;
            err_fab_state = fab_rx_tlast ? ERR_FAB_IDLE : ERR_FAB_DROP;
          end
        end
        ERR_FAB_OPEN: begin
          if (transfer && fab_rx_tlast) err_fab_state = ERR_FAB_IDLE;
          else if (fab_rx_tvalid !== 1'b1) err_fab_state = ERR_FAB_CUT;
        end
        ERR_FAB_DROP: begin
          if (transfer) err_fab_dropped++;
          if (transfer && fab_rx_tlast) err_fab_state = ERR_FAB_IDLE;
        end
        default: begin
          if (transfer && fab_rx_tlast) err_fab_state = ERR_FAB_IDLE;
        end
      endcase
    end
  end
end

// ============================================================================
// Tests
// ============================================================================
class tb_tests_error extends tb_stim;

  task run(input string name, output bit found);
    found = 1'b1;
    case (name)
      "gap_every_beat": test_gap_every_beat();
      "stray_beats":    test_stray_beats();
      "counters_all":   test_counters_all();
      "reset_traffic":  test_reset_traffic();
      "config_burst":   test_config_burst();
      default:          found = 1'b0;
    endcase
  endtask

  task err_read_all(output logic [31:0] values[NUM_COUNTERS]);
    for (int i = 0; i < NUM_COUNTERS; i++) apb.read(REG_COUNTER_BASE + 12'(4 * i), values[i]);
  endtask

  // Counter deltas against the counts a test caused
  task err_check_deltas(input logic [31:0] counts_then[NUM_COUNTERS],
                           input logic [31:0] counts_now[NUM_COUNTERS],
                           input int          want[NUM_COUNTERS],
                           input string       tag);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      if (want[i] < 0) continue;
      tb_check(counts_now[i] - counts_then[i] == 32'(want[i]),
               $sformatf("%s: %s moved by %0d, expected %0d", tag, COUNTER_NAMES[i],
                         counts_now[i] - counts_then[i], want[i]));
    end
  endtask

  // Called at a falling edge inside cycle tb_cycle, returns at the start of
  // cycle c, so that an APB access begun there has its setup phase in c
  task err_to_cycle_start(input longint unsigned c);
    do @(posedge clk); while (tb_cycle + 1 < c);
  endtask

  // Bytes p+8 to p+15 of a frame seen on the MAC port differ from the input
  function bit err_corr_changed(input int record, input tb_frame f);
    tb_parse_t ps;
    bit        changed;
    ps      = tb_parse(f.data);
    changed = 1'b0;
    for (int i = ps.p + 8; i < ps.p + 16; i++) begin
      if (err_txf_bytes[err_txf_start[record] + i] != f.data[i]) changed = 1'b1;
    end
    return changed;
  endfunction

  // Frame offered by the fabric with a residence in range
  function tb_frame err_event_frame(input int encap, input int vlans, input int msg);
    ptp_spec_t s;
    s      = ptp_default(encap, vlans, msg);
    s.corr = random_corr() >> 2;
    return fabric_frame(build_ptp(rng, s), 64'(rng.range(1, 200000)) * ONE_NS);
  endfunction

  // ==========================================================================
  // gap_every_beat: a fabric gap after every beat position in turn
  // ==========================================================================
  task test_gap_every_beat();
    ptp_spec_t   s;
    tb_frame     cut;
    tb_frame     next;
    tb_parse_t   ps;
    logic [31:0] counts_then[NUM_COUNTERS];
    logic [31:0] counts_now[NUM_COUNTERS];
    int          want[NUM_COUNTERS];
    int          beats;
    int          corr_beat;
    int          record;
    int          gap_index;
    int          pairs;
    int          corrected_after_field[2];
    string       tag;
    set_watchdog(80000);
    open_capture();
    err_on = 1'b1;
    configure(1, 32'd0, 32'd0);
    pairs                    = 0;
    corrected_after_field[0] = 0;
    corrected_after_field[1] = 0;
    for (int round = 0; round < 3; round++) begin
      // from the second round the MAC lowers ready at random between frames
      if (round > 0) begin
        u_mac_tx.ready_mode         = u_mac_tx.READY_RANDOM;
        u_mac_tx.ready_drop_percent = 10;
        u_mac_tx.ready_burst_max    = 20;
      end
      for (int kind = 0; kind < 2; kind++) begin
        case (round * 2 + kind)
          0, 2:    s = ptp_default(ENC_IPV6, 2, 0);
          1, 3:    s = ptp_default(ENC_L2, 0, 0);
          4:       s = ptp_default(ENC_IPV4, 1, 1);
          default: s = ptp_default(ENC_L2, 0, 0);
        endcase
        cut       = (round * 2 + kind == 5) ? build_raw(rng, 12) : build_ptp(rng, s);
        ps        = tb_parse(cut.data);
        beats     = cut.beats();
        corr_beat = ps.ptp ? (ps.p + 15) / 8 : beats;
        for (int k = 0; k < beats - 1; k++) begin
          tag = $sformatf("gap after beat %0d of %0d (%s)", k, beats,
                          ps.ptp ? $sformatf("encapsulation %0d, %0d tags, message %0d", ps.encap,
                                             ps.vlans, ps.msg) : "data");
          err_read_all(counts_then);
          s.corr      = random_corr() >> 2;
          cut         = (round * 2 + kind == 5) ? build_raw(rng, 12) : build_ptp(rng, s);
          cut         = fabric_frame(cut, 64'(rng.range(1, 100000)) * ONE_NS);
          cut.gap_at  = k + 1;
          cut.gap_len = (round == 0) ? 1 : rng.range(2, 4);
          next        = err_event_frame(rng.range(0, 2), rng.range(0, 2), 0);
          record      = err_txf_beats.size();

          // Both frames enter the fabric's beat list together, back to back
          @(negedge clk);
          u_fabric.expand(cut);
          gap_index = k + 1;
          if (round > 0 && rng.chance(50)) begin
            // sof on the first beat of the dropped rest, which is still dropped
            u_fabric.slots[gap_index + cut.gap_len].sof = 1'b1;
          end
          if (round > 0 && beats - (k + 1) >= 2) begin
            // a second gap inside the dropped rest
            u_fabric.slots.insert(gap_index + cut.gap_len + 1, u_fabric.slots[gap_index]);
          end
          u_fabric.expand(next);
          wait_idle();
          err_read_all(counts_now);

          // Counters: one gap, nothing dropped between frames, never a runt
          foreach (want[i]) want[i] = 0;
          want[CNT_EGR_FRAMES_IN]  = 2;
          want[CNT_EGR_FRAMES_OUT] = 2;
          want[CNT_FAB_GAP]        = 1;
          want[CNT_CORRECTED]      = (k < corr_beat) ? 1 : -1;
          err_check_deltas(counts_then, counts_now, want, tag);
          if (k >= corr_beat) begin
            tb_check(counts_now[CNT_CORRECTED] - counts_then[CNT_CORRECTED] inside {32'd1, 32'd2},
                     $sformatf("%s: CORRECTED moved by %0d", tag,
                               counts_now[CNT_CORRECTED] - counts_then[CNT_CORRECTED]));
            if (counts_now[CNT_CORRECTED] - counts_then[CNT_CORRECTED] inside {32'd1, 32'd2}) begin
              corrected_after_field[counts_now[CNT_CORRECTED] - counts_then[CNT_CORRECTED] - 1]++;
            end
          end

          // Frames as the MAC saw them
          if (err_txf_beats.size() != record + 2) begin
            tb_error($sformatf("%s: %0d frames on the MAC port, expected 2", tag,
                               err_txf_beats.size() - record));
          end else begin
            tb_check(err_txf_beats[record] == k + 1 && err_txf_stomp[record] &&
                     err_txf_keep[record] == 8'hFF,
                     $sformatf("%s: cut frame of %0d beats, stomp %0d, last keep %h", tag,
                               err_txf_beats[record], err_txf_stomp[record], err_txf_keep[record]));
            tb_check(err_txf_beats[record+1] == next.beats() && !err_txf_stomp[record+1] &&
                     err_corr_changed(record + 1, next),
                     $sformatf("%s: following frame of %0d beats (sent %0d), stomp %0d, corrected %0d",
                               tag, err_txf_beats[record+1], next.beats(), err_txf_stomp[record+1],
                               err_corr_changed(record + 1, next)));
          end
          pairs++;
        end
      end
    end
    $display("%s: %0d cut frames, each followed by an intact one", test_name, pairs);
    $display("%s: frames cut after their correctionField counted as CORRECTED: %0d, not counted: %0d",
             test_name, corrected_after_field[1], corrected_after_field[0]);
    u_mac_tx.ready_mode = u_mac_tx.READY_HIGH;
    tb_check(pairs == 2 * (14 + 7) + 11 + 1, $sformatf("%0d gap positions run, expected 54", pairs));
    apb.check_counters();
    tb_check(u_mac_tx.latency_seen.size() == 1 && u_mac_tx.latency_seen.exists(EGR_LAT),
             $sformatf("egress latency not a single value of %0d cycles", EGR_LAT));
    err_on = 1'b0;
  endtask

  // ==========================================================================
  // stray_beats: beats outside a frame on both inputs
  // ==========================================================================

  // Beats of one frame appended to a driver's list. A stray frame loses the
  // sof of its first beat and an open-ended one the tlast of its last, so that
  // the drop runs on into whatever follows.
  task err_rx_append(input tb_frame f, input bit stray, input bit open_end,
                        inout int good, inout int dropped);
    int first;
    int last;
    first = u_mac_rx.slots.size() + f.idle_before;
    u_mac_rx.expand(f);
    last  = u_mac_rx.slots.size() - 1;
    if (stray) u_mac_rx.slots[first].sof = 1'b0;
    if (open_end) begin
      u_mac_rx.slots[last].last = 1'b0;
      u_mac_rx.slots[last].keep = 8'hFF;
    end
    if (stray) dropped += f.beats();
    else good++;
  endtask

  task err_fab_append(input tb_frame f, input bit stray, input bit open_end,
                         inout int good, inout int dropped);
    int first;
    int last;
    first = u_fabric.slots.size() + f.idle_before;
    u_fabric.expand(f);
    last  = u_fabric.slots.size() - 1;
    if (stray) u_fabric.slots[first].sof = 1'b0;
    if (open_end) begin
      u_fabric.slots[last].last = 1'b0;
      u_fabric.slots[last].keep = 8'hFF;
    end
    if (stray) dropped += f.beats();
    else good++;
  endtask

  task test_stray_beats();
    tb_frame     f;
    logic [31:0] values[NUM_COUNTERS];
    int          rx_good;
    int          rx_dropped;
    int          rx_fcs;
    int          fab_good;
    int          fab_dropped;
    int          unused;
    int          unused_dropped;
    int          beats;
    int          checked_before;
    set_watchdog(60000);
    open_capture();
    err_on = 1'b1;
    configure(1, rng.next32() & 32'h0000_FFFF, random_rate_ratio());
    rx_good     = 0;
    rx_dropped  = 0;
    rx_fcs      = 0;
    fab_good    = 0;
    fab_dropped = 0;
    checked_before = sb.frames_checked;
    for (int round = 0; round < 8; round++) begin
      u_mac_tx.ready_mode         = (round % 2 == 1) ? u_mac_tx.READY_RANDOM : u_mac_tx.READY_HIGH;
      u_mac_tx.ready_drop_percent = 10;
      u_mac_tx.ready_burst_max    = 12;
      @(negedge clk);

      // MAC receive: single, multi-beat, open-ended and gapped stray runs
      for (int step = 0; step < 6; step++) begin
        f     = mixed_frame();
        f.err = rng.chance(30);
        rx_fcs += int'(f.err);
        err_rx_append(f, 1'b0, 1'b0, rx_good, rx_dropped);
        case (step)
          0, 1: begin
            beats = (step == 0) ? 1 : rng.range(2, 5);
            u_mac_rx.add_stray(beats);
            rx_dropped += beats;
          end
          2: begin
            // runs into a frame with sof, which is dropped whole
            err_rx_append(build_raw(rng, rng.range(1, 30)), 1'b1, 1'b1, unused, rx_dropped);
            f = rng.chance(50) ? build_raw(rng, rng.range(1, 8)) : build_ptp_random(rng, 0, random_corr());
            err_rx_append(f, 1'b0, 1'b0, unused, unused_dropped);
            rx_dropped += f.beats();
          end
          3: begin
            err_rx_append(build_raw(rng, rng.range(9, 30)), 1'b1, 1'b1, unused, rx_dropped);
            f             = build_raw(rng, rng.range(1, 20));
            f.idle_before = rng.range(1, 3);
            err_rx_append(f, 1'b1, 1'b0, unused, rx_dropped);
          end
          4: begin
            f             = build_raw(rng, rng.range(1, 8));
            f.idle_before = rng.range(0, 2);
            err_rx_append(f, 1'b1, 1'b0, unused, rx_dropped);
          end
          default: ;
        endcase
      end

      // Fabric: the same shapes between event frames
      for (int step = 0; step < 6; step++) begin
        f = rng.chance(70) ? err_event_frame(rng.range(0, 2), rng.range(0, 2), event_msg())
                           : fabric_frame(build_data(rng, rng.range(14, 200)), 64'd1000);
        err_fab_append(f, 1'b0, 1'b0, fab_good, fab_dropped);
        if (step == 5 && f.beats() > 2) begin
          // sof on a middle beat of an admitted frame
          u_fabric.slots[u_fabric.slots.size() - 1 - rng.range(0, f.beats() - 2)].sof = 1'b1;
        end
        case (step)
          0: begin
            f = build_raw(rng, rng.range(1, 8));
            err_fab_append(f, 1'b1, 1'b0, unused, fab_dropped);
          end
          1: begin
            f = build_raw(rng, rng.range(9, 40));
            err_fab_append(f, 1'b1, 1'b0, unused, fab_dropped);
          end
          2: begin
            err_fab_append(build_raw(rng, rng.range(1, 30)), 1'b1, 1'b1, unused, fab_dropped);
            f = err_event_frame(ENC_L2, 0, 0);
            err_fab_append(f, 1'b0, 1'b0, unused, unused_dropped);
            fab_dropped += f.beats();
          end
          3: begin
            err_fab_append(build_raw(rng, rng.range(9, 30)), 1'b1, 1'b1, unused, fab_dropped);
            f             = build_raw(rng, rng.range(1, 20));
            f.idle_before = rng.range(1, 3);
            err_fab_append(f, 1'b1, 1'b0, unused, fab_dropped);
          end
          default: ;
        endcase
      end
      wait_idle();

      err_read_all(values);
      tb_check(values[CNT_ING_FRAMES_IN] == 32'(rx_good) && values[CNT_ING_FRAMES_OUT] == 32'(rx_good),
               $sformatf("round %0d: ING_FRAMES_IN %0d, ING_FRAMES_OUT %0d, expected %0d", round,
                         values[CNT_ING_FRAMES_IN], values[CNT_ING_FRAMES_OUT], rx_good));
      tb_check(values[CNT_ING_DROP_BEATS] == 32'(rx_dropped),
               $sformatf("round %0d: ING_DROP_BEATS %0d, expected %0d", round,
                         values[CNT_ING_DROP_BEATS], rx_dropped));
      tb_check(values[CNT_ING_FCS_ERR] == 32'(rx_fcs),
               $sformatf("round %0d: ING_FCS_ERR %0d, expected %0d", round, values[CNT_ING_FCS_ERR],
                         rx_fcs));
      tb_check(values[CNT_EGR_FRAMES_IN] == 32'(fab_good) && values[CNT_EGR_FRAMES_OUT] == 32'(fab_good),
               $sformatf("round %0d: EGR_FRAMES_IN %0d, EGR_FRAMES_OUT %0d, expected %0d", round,
                         values[CNT_EGR_FRAMES_IN], values[CNT_EGR_FRAMES_OUT], fab_good));
      tb_check(values[CNT_EGR_DROP_BEATS] == 32'(fab_dropped),
               $sformatf("round %0d: EGR_DROP_BEATS %0d, expected %0d", round,
                         values[CNT_EGR_DROP_BEATS], fab_dropped));
      tb_check(values[CNT_FAB_ERR] == 0 && values[CNT_FAB_GAP] == 0,
               $sformatf("round %0d: FAB_ERR %0d, FAB_GAP %0d after stray beats", round,
                         values[CNT_FAB_ERR], values[CNT_FAB_GAP]));
      tb_check(err_rx_dropped == rx_dropped && err_fab_dropped == fab_dropped,
               $sformatf("round %0d: stimulus dropped %0d and %0d beats, monitors saw %0d and %0d",
                         round, rx_dropped, fab_dropped, err_rx_dropped, err_fab_dropped));
      apb.check_counters();
    end
    u_mac_tx.ready_mode = u_mac_tx.READY_HIGH;
    $display("%s: %0d frames and %0d stray beats on the MAC receive port, %0d and %0d on the fabric",
             test_name, rx_good, rx_dropped, fab_good, fab_dropped);
    tb_check(sb.frames_checked - checked_before == fab_good,
             $sformatf("%0d fabric frames sent, %0d checked", fab_good,
                       sb.frames_checked - checked_before));
    check_latency();
    err_on = 1'b0;
  endtask

  // ==========================================================================
  // counters_all: every counter from its own cause, clear and its timing
  // ==========================================================================
  localparam int ERR_SWEPT = 5;
  localparam int ERR_SWEEP_DELAYS = 52;

  // Counter swept and the port event it is measured against
  function int err_swept_counter(input int i);
    case (i)
      0:       return CNT_ING_FRAMES_IN;    // first beat from the MAC
      1:       return CNT_ING_FRAMES_OUT;   // last beat toward the fabric
      2:       return CNT_EGR_FRAMES_IN;    // admission
      3:       return CNT_EGR_FRAMES_OUT;   // last beat to the MAC
      default: return CNT_CORRECTED;        // admission
    endcase
  endfunction

  // One frame on each path, and a clear (read_counter < 0) or a read of one
  // counter whose access phase ends delay + 2 cycles after the start
  task err_sweep_trial(input int delay, input int read_counter,
                          output longint offset[ERR_SWEPT],
                          output longint start_to_event[ERR_SWEPT],
                          output longint tx_last_offset,
                          output logic [31:0] values[ERR_SWEPT]);
    ptp_spec_t       s;
    tb_frame         rx_frame;
    tb_frame         fab_frame;
    longint unsigned start;
    longint unsigned access_end;
    longint unsigned events[ERR_SWEPT];
    int              marks[4];
    logic [31:0]     rdata;
    wait_idle(20);
    apb.write(REG_COUNTER_CTRL, 32'd1);
    s         = ptp_default(ENC_L2, 0, 0);
    s.corr    = random_corr() >> 2;
    rx_frame  = build_ptp(rng, s);
    fab_frame = fabric_frame(build_ptp(rng, s), 10 * ONE_US);
    marks     = '{err_rx_first.size(), err_ftx_last.size(), err_admit.size(), err_txf_last.size()};
    start     = tb_cycle;
    fork
      begin
        repeat (12) @(posedge clk);
        u_mac_rx.push(rx_frame);
        u_fabric.push(fab_frame);
      end
      begin
        repeat (delay) @(posedge clk);
        if (read_counter < 0) apb.write(REG_COUNTER_CTRL, 32'd1);
        else apb.read(REG_COUNTER_BASE + 12'(4 * read_counter), rdata);
        access_end = tb_cycle;
      end
    join
    wait_idle(20);
    if (err_rx_first.size() != marks[0] + 1 || err_ftx_last.size() != marks[1] + 1 ||
        err_admit.size() != marks[2] + 1 || err_txf_last.size() != marks[3] + 1) begin
      tb_error($sformatf("sweep delay %0d: the two frames were not seen once each on every port", delay));
      foreach (offset[i]) offset[i] = 0;
      foreach (start_to_event[i]) start_to_event[i] = 0;
      foreach (values[i]) values[i] = 32'hFFFF_FFFF;
      tx_last_offset = 0;
      return;
    end
    events[0] = err_rx_first[marks[0]];
    events[1] = err_ftx_last[marks[1]];
    events[2] = err_admit[marks[2]];
    events[3] = err_txf_last[marks[3]];
    events[4] = err_admit[marks[2]];
    foreach (events[i]) begin
      offset[i]         = longint'(access_end - events[i]);
      start_to_event[i] = longint'(events[i] - start);
    end
    tx_last_offset = longint'(access_end - events[3]);
    foreach (values[i]) begin
      if (read_counter < 0) apb.read(REG_COUNTER_BASE + 12'(4 * err_swept_counter(i)), values[i]);
      else values[i] = (read_counter == err_swept_counter(i)) ? rdata : 32'd0;
    end
  endtask

  task err_counter_causes(output int want[NUM_COUNTERS]);
    tb_frame   f;
    ptp_spec_t s;
    int        p;
    foreach (want[i]) want[i] = 0;

    // MAC receive: frames, FCS errors, stray beats
    for (int i = 0; i < 16; i++) begin
      f              = (i % 3 == 0) ? build_ptp_random(rng, rng.range(0, 13), random_corr())
                                    : build_data(rng, rng.range(1, 200));
      f.err          = (i % 4 == 1);
      f.stray_before = (i % 5 == 2) ? rng.range(1, 4) : 0;
      f.idle_before  = rng.range(0, 2);
      want[CNT_ING_FRAMES_IN]++;
      want[CNT_ING_FRAMES_OUT]++;
      want[CNT_ING_FCS_ERR]    += int'(f.err);
      want[CNT_ING_DROP_BEATS] += f.stray_before;
      u_mac_rx.push(f);
    end

    // Fabric: corrected frames and frames that are not
    for (int i = 0; i < 6; i++) begin
      f = err_event_frame(rng.range(0, 2), rng.range(0, 2), event_msg());
      f.idle_before  = rng.range(0, 3);
      f.stray_before = (i % 2 == 0) ? rng.range(1, 3) : 0;
      want[CNT_EGR_DROP_BEATS] += f.stray_before;
      want[CNT_CORRECTED]++;
      u_fabric.push(f);
    end
    u_fabric.push(err_event_frame(ENC_IPV4, 1, general_msg()));
    u_fabric.push(fabric_frame(build_data(rng, 90), 64'd5000));
    want[CNT_EGR_FRAMES_IN] += 8;

    // Saturation, and an incoming largest value that is kept and not counted
    s      = ptp_default(ENC_IPV6, 0, 0);
    s.corr = 64'h7FFF_FFFF_FFFF_FF00;
    u_fabric.push(fabric_frame(build_ptp(rng, s), 64'd1000 * ONE_NS));
    s      = ptp_default(ENC_L2, 1, 1);
    s.corr = 64'h7FFF_FFFF_FFFF_FFFF;
    u_fabric.push(fabric_frame(build_ptp(rng, s), 64'd1000 * ONE_NS));
    want[CNT_SATURATED]++;
    want[CNT_CORRECTED]     += 2;
    want[CNT_EGR_FRAMES_IN] += 2;

    // Residence out of range, a runt, and a runt out of range
    s      = ptp_default(ENC_IPV4, 0, 0);
    s.corr = 64'd77;
    u_fabric.push(fabric_frame(build_ptp(rng, s), 2 * ONE_MS));
    for (int i = 0; i < 2; i++) begin
      s = ptp_default(ENC_L2, 0, 0);
      f = build_ptp(rng, s);
      p = tb_parse(f.data).p;
      while (f.data.size() > p + 10) void'(f.data.pop_back());
      u_fabric.push(fabric_frame(f, (i == 0) ? 64'd1000 * ONE_NS : 2 * ONE_MS));
    end
    want[CNT_RANGE_ERR]     += 2;
    want[CNT_RUNT]          += 2;
    want[CNT_EGR_FRAMES_IN] += 3;

    // Fabric gaps: a data frame, and a Sync cut before its correctionField
    f        = fabric_frame(build_data(rng, 40), 64'd1000);
    f.gap_at = 2;
    u_fabric.push(f);
    f        = err_event_frame(ENC_IPV4, 0, 0);
    f.gap_at = 1;
    u_fabric.push(f);
    want[CNT_FAB_GAP]       += 2;
    want[CNT_EGR_FRAMES_IN] += 2;

    // Fabric error bit on a data frame and on a corrected frame
    f     = fabric_frame(build_data(rng, 70), 64'd1000);
    f.err = 1'b1;
    u_fabric.push(f);
    f     = err_event_frame(ENC_IPV6, 1, 0);
    f.err = 1'b1;
    u_fabric.push(f);
    want[CNT_FAB_ERR]       += 2;
    want[CNT_CORRECTED]++;
    want[CNT_EGR_FRAMES_IN] += 2;
    want[CNT_EGR_FRAMES_OUT] = want[CNT_EGR_FRAMES_IN];
    wait_idle();
  endtask

  task err_compare_counters(input logic [31:0] values[NUM_COUNTERS],
                               input int want[NUM_COUNTERS], input string phase);
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      tb_check(values[i] == 32'(want[i]),
               $sformatf("%s: %s is %0d, expected %0d", phase, COUNTER_NAMES[i], values[i], want[i]));
    end
  endtask

  task test_counters_all();
    int          want[NUM_COUNTERS];
    int          zero[NUM_COUNTERS];
    logic [31:0] values[NUM_COUNTERS];
    logic [31:0] swept[ERR_SWEPT];
    longint      offset[ERR_SWEPT];
    longint      start_to_event[ERR_SWEPT];
    longint      first_start[ERR_SWEPT];
    longint      tx_last_offset;
    longint      sweep_offset[ERR_SWEEP_DELAYS][ERR_SWEPT];
    longint      sweep_tx_last[ERR_SWEEP_DELAYS];
    logic [31:0] sweep_value[ERR_SWEEP_DELAYS][ERR_SWEPT];
    int          transition[ERR_SWEPT];
    int          read_edge;
    bit          monotone;
    string       line;
    set_watchdog(60000);
    open_capture();
    err_on = 1'b1;
    configure(1, 32'd0, 32'd0);
    foreach (zero[i]) zero[i] = 0;
    err_read_all(values);
    err_compare_counters(values, zero, "after reset");

    // Every cause once or more
    err_counter_causes(want);
    err_read_all(values);
    err_compare_counters(values, want, "after traffic");
    apb.check_counters();

    // Clear with the strobe or the bit low leaves every counter, no error
    apb.write_strb(REG_COUNTER_CTRL, 32'hFFFF_FFFF, 4'b1110);
    err_read_all(values);
    err_compare_counters(values, want, "after a clear with pstrb[0] low");
    apb.write_strb(REG_COUNTER_CTRL, 32'hFFFF_FFFE, 4'b1111);
    err_read_all(values);
    err_compare_counters(values, want, "after a write of 0 to bit 0");
    apb.read_check(REG_COUNTER_CTRL);
    apb.write_strb(REG_COUNTER_CTRL, 32'h0000_0001, 4'b0001);
    err_read_all(values);
    err_compare_counters(values, zero, "after a clear");
    apb.check_counters();

    // Clear swept across the port events of one frame on each path
    for (int d = 0; d < ERR_SWEEP_DELAYS; d++) begin
      err_sweep_trial(d, -1, offset, start_to_event, tx_last_offset, swept);
      foreach (offset[i]) begin
        sweep_offset[d][i] = offset[i];
        sweep_value[d][i]  = swept[i];
        if (d == 0) first_start[i] = start_to_event[i];
        tb_check(start_to_event[i] == first_start[i],
                 $sformatf("sweep delay %0d: %s event %0d cycles after the start, %0d before", d,
                           COUNTER_NAMES[err_swept_counter(i)], start_to_event[i], first_start[i]));
      end
      sweep_tx_last[d] = tx_last_offset;
    end
    for (int i = 0; i < ERR_SWEPT; i++) begin
      transition[i] = -1;
      monotone      = 1'b1;
      line          = "";
      for (int d = 0; d < ERR_SWEEP_DELAYS; d++) begin
        line = {line, $sformatf(" %0d:%0d", sweep_offset[d][i], sweep_value[d][i])};
        tb_check(sweep_value[d][i] <= 32'd1,
                 $sformatf("clear sweep: %s read %0d", COUNTER_NAMES[err_swept_counter(i)],
                           sweep_value[d][i]));
        if (sweep_value[d][i] == 0 && transition[i] < 0) transition[i] = d;
        if (transition[i] >= 0 && sweep_value[d][i] != 0) monotone = 1'b0;
      end
      $display("%s: clear sweep %s, offset:value%s", test_name, COUNTER_NAMES[err_swept_counter(i)],
               line);
      tb_check(monotone && transition[i] > 0,
               $sformatf("clear sweep: %s is not 1 before and 0 after a single offset",
                         COUNTER_NAMES[err_swept_counter(i)]));
      if (transition[i] <= 0) continue;
      $display("%s: %s counts in the cycle %0d after its port event (a clear ending there leaves 0)",
               test_name, COUNTER_NAMES[err_swept_counter(i)], sweep_offset[transition[i]][i]);

      // 1 when the clear ends before the port event, 0 once 16 cycles have passed
      tb_check(sweep_offset[transition[i]][i] >= 0,
               $sformatf("clear sweep: %s counted before its port event (clear %0d cycles before it left 0)",
                         COUNTER_NAMES[err_swept_counter(i)], -sweep_offset[transition[i]][i]));
      tb_check(sweep_tx_last[transition[i]] <= 16,
               $sformatf("clear sweep: %s still counting %0d cycles after the frame left",
                         COUNTER_NAMES[err_swept_counter(i)], sweep_tx_last[transition[i]]));
    end

    // Read swept around each transition: the read ending in the counting cycle
    // returns the old value, the next one the new
    for (int i = 0; i < ERR_SWEPT; i++) begin
      if (transition[i] <= 0) continue;
      read_edge = -1;
      for (int d = transition[i] - 3; d <= transition[i] + 4; d++) begin
        if (d < 0 || d >= ERR_SWEEP_DELAYS) continue;
        err_sweep_trial(d, err_swept_counter(i), offset, start_to_event, tx_last_offset, swept);
        tb_check(swept[i] <= 32'd1, $sformatf("read sweep: %s read %0d",
                                               COUNTER_NAMES[err_swept_counter(i)], swept[i]));
        if (swept[i] == 1 && read_edge < 0) read_edge = d;
        if (read_edge >= 0 && swept[i] != 1) begin
          tb_error($sformatf("read sweep: %s reads 0 at offset %0d after reading 1",
                             COUNTER_NAMES[err_swept_counter(i)], offset[i]));
        end
      end
      tb_check(read_edge == transition[i] + 1,
               $sformatf("read sweep: %s first reads 1 at delay %0d, the clear left 0 from delay %0d",
                         COUNTER_NAMES[err_swept_counter(i)], read_edge, transition[i]));
    end

    // Counters exact again after a last clear
    wait_idle();
    apb.write(REG_COUNTER_CTRL, 32'd1);
    err_read_all(values);
    err_compare_counters(values, zero, "after the sweeps and a clear");
    apb.check_counters();
    check_latency();
    err_on = 1'b0;
  endtask

  // ==========================================================================
  // reset_traffic: resets at random beats of traffic on both paths
  // ==========================================================================
  task err_config_nondefault();
    apb.write(REG_CTRL, 32'(rng.range(1, 2)));
    apb.write(REG_LATENCY, (rng.next32() & 32'h000F_FFFF) | 32'd1);
    apb.write(REG_LINK_DELAY_LO, rng.next32() | 32'd1);
    apb.write(REG_LINK_DELAY_HI, 32'(rng.range(1, 255)));
    apb.write(REG_LINK_DELAY_LO, rng.next32() | 32'd1);
    apb.write(REG_ASYMMETRY, rng.next32() | 32'd1);
    apb.write(REG_RATE_RATIO, random_rate_ratio() | 32'd1);
    apb.write(REG_PACE_OVERHEAD, 32'(rng.range(0, 23)));
  endtask

  // Every register of section 7.2 but the counters, against its reset value
  task err_check_reset_values(input bit latency_written, input logic [31:0] latency);
    logic [11:0] addrs[9] = '{REG_ID, REG_CTRL, REG_LATENCY, REG_LINK_DELAY_LO, REG_LINK_DELAY_HI,
                              REG_ASYMMETRY, REG_RATE_RATIO, REG_PACE_OVERHEAD, REG_COUNTER_CTRL};
    logic [31:0] reset[9] = '{32'h4B54_0100, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd24, 32'd0};
    logic [31:0] rdata;
    if (latency_written) reset[2] = latency;
    foreach (addrs[i]) begin
      apb.read(addrs[i], rdata);
      tb_check(rdata === reset[i],
               $sformatf("after reset: register %h reads %h, expected %h", addrs[i], rdata, reset[i]));
    end
  endtask

  task test_reset_traffic();
    tb_frame         f;
    tb_frame         rx_first;
    tb_frame         fab_first;
    int              kind;
    bit              flush;
    bit              drop_run;
    bit              found;
    bit              latency_written;
    logic [31:0]     latency;
    logic [31:0]     rdata;
    int              length;
    int              waited;
    int              rx_mark;
    int              ftx_mark;
    int              admit_mark;
    longint unsigned release_cycle;
    int unsigned     cut_rx;
    int unsigned     cut_admitted;
    int unsigned     admit_delay[3];
    int unsigned     first_cycle_runs;
    int unsigned     underruns_before;
    int unsigned     ingress_cuts_before;
    int unsigned     underrun_runs;
    int unsigned     ingress_cut_runs;
    int unsigned     drop_runs;
    int              unused;
    int              dropped;
    set_watchdog(200000);
    open_capture();
    err_on           = 1'b1;
    cut_rx           = 0;
    cut_admitted     = 0;
    admit_delay      = '{0, 0, 0};
    first_cycle_runs = 0;
    underrun_runs    = 0;
    ingress_cut_runs = 0;
    drop_runs        = 0;
    for (int run = 0; run < 50; run++) begin
      // frames open at reset, no flush, both inputs dropping at reset, no flush
      kind     = run % 4;
      flush    = (kind % 2 == 0);
      drop_run = (kind == 2);
      err_config_nondefault();

      // Long stray runs on both inputs, the fabric one as the rest of a cut
      // frame or not, into drivers left idle by the previous run
      if (drop_run) begin
        @(negedge clk);
        err_rx_append(build_raw(rng, rng.range(320, 640)), 1'b1, 1'b1, unused, dropped);
        if (rng.chance(50)) begin
          err_fab_append(build_raw(rng, rng.range(320, 640)), 1'b1, 1'b0, unused, dropped);
        end else begin
          f        = fabric_frame(build_raw(rng, rng.range(320, 640)), 64'd1000);
          f.gap_at = rng.range(1, 3);
          err_fab_append(f, 1'b0, 1'b0, unused, dropped);
        end
      end

      // Traffic on both paths
      u_fabric.loopback      = !flush;
      u_fabric.loop_idle_max = 2;
      for (int i = 0; i < (drop_run ? 0 : 24); i++) begin
        f              = mixed_frame();
        f.err          = rng.chance(10);
        f.idle_before  = rng.range(0, 1);
        f.gap_percent  = rng.chance(10) ? 10 : 0;
        f.stray_before = rng.chance(5) ? 1 : 0;
        u_mac_rx.push(f);
      end
      for (int i = 0; i < 14; i++) begin
        f             = fabric_frame(mixed_frame(), 64'(rng.range(1, 10000)) * ONE_NS);
        f.idle_before = flush ? rng.range(1, 6) : rng.range(0, 2);
        u_fabric.push(f);
      end
      repeat (drop_run ? rng.range(5, 20) : rng.range(20, 160)) @(posedge clk);

      // Reset point. A flushed run waits for the fabric to be between frames
      // while frames are open on the MAC transmit port and toward the fabric,
      // so that both drivers can be emptied and the first beats placed exactly.
      found  = 1'b0;
      waited = 0;
      while (!found && waited < 3000) begin
        @(negedge clk);
        waited++;
        if (drop_run) begin
          // the beats taken at the coming edge keep both inputs dropping
          found = err_rx_dropping && mac_rx_tlast === 1'b0 &&
                  (err_fab_state == ERR_FAB_DROP || err_fab_state == ERR_FAB_CUT) &&
                  (fab_rx_tvalid === 1'b0 || fab_rx_tlast === 1'b0);
        end else if (flush) begin
          // the beats due at the coming edge are not last ones
          found = fab_rx_tvalid === 1'b0 && err_rx_open && u_mac_rx.slots.size() > 1 &&
                  u_mac_tx.expect_q.size() != 0 && u_mac_tx.expect_q[0].cycle == tb_cycle &&
                  !u_mac_tx.expect_q[0].last && u_mac_rx.expect_q.size() != 0 &&
                  u_mac_rx.expect_q[0].cycle == tb_cycle && !u_mac_rx.expect_q[0].last;
        end else begin
          found = rng.chance(25) && (err_rx_open || err_fab_state == ERR_FAB_OPEN);
        end
      end
      tb_check(found, $sformatf("run %0d: no reset point met within 3000 cycles", run));
      drop_runs    += int'(drop_run && found);
      cut_rx       += int'(err_rx_open);
      cut_admitted += int'(err_fab_state == ERR_FAB_OPEN);
      if (flush) begin
        u_mac_rx.slots.delete();
        u_mac_rx.frames.delete();
        u_fabric.slots.delete();
        u_fabric.egress_q.delete();
      end
      underruns_before    = err_underruns;
      ingress_cuts_before = err_ingress_cuts;

      // Reset from a flop for 1 to 8 cycles
      length = rng.range(1, 8);
      @(posedge clk);
      rst_n <= 1'b0;
      repeat (length - 1) @(posedge clk);
      @(negedge clk);
      rx_mark    = err_rx_first.size();
      ftx_mark   = err_ftx_first.size();
      admit_mark = err_admit.size();
      if (flush) begin
        // first beats in the first cycle after reset
        rx_first  = build_ptp_random(rng, event_msg(), random_corr());
        fab_first = err_event_frame(rng.range(0, 2), rng.range(0, 2), event_msg());
        u_mac_rx.expand(rx_first);
        u_fabric.expand(fab_first);
      end
      @(posedge clk);
      rst_n <= 1'b1;
      release_cycle = tb_cycle;

      // Setup phase of an APB access in the first cycle after reset
      latency_written = rng.chance(30);
      latency         = rng.next32();
      if (latency_written) begin
        apb.write(REG_LATENCY, latency);
      end else begin
        apb.read(REG_PACE_OVERHEAD, rdata);
        tb_check(rdata == 32'd24, $sformatf("run %0d: first access after reset read PACE_OVERHEAD %h",
                                            run, rdata));
      end
      err_check_reset_values(latency_written, latency);

      // The live link delay, asymmetry, latency and rate ratio are zero again,
      // as seen in peer-to-peer frames on both paths
      apb.write(REG_CTRL, 32'd2);
      u_mac_rx.push(build_ptp_random(rng, 0, random_corr()));
      u_fabric.push(err_event_frame(rng.range(0, 2), rng.range(0, 2), 0));
      wait_idle();
      if (err_underruns != underruns_before) underrun_runs++;
      if (err_ingress_cuts != ingress_cuts_before) ingress_cut_runs++;

      // First beats taken in the first cycle after reset
      if (flush) begin
        first_cycle_runs++;
        tb_check(err_rx_first.size() > rx_mark && err_rx_first[rx_mark] == release_cycle + 1,
                 $sformatf("run %0d: MAC receive first beat not presented in the first cycle", run));
        tb_check(err_ftx_first.size() > ftx_mark && err_ftx_first[ftx_mark] == release_cycle + 4,
                 $sformatf("run %0d: frame from the first cycle after reset not forwarded 3 cycles later",
                           run));
        if (err_admit.size() > admit_mark && err_admit[admit_mark] > release_cycle &&
            err_admit[admit_mark] <= release_cycle + 3) begin
          admit_delay[int'(err_admit[admit_mark] - release_cycle) - 1]++;
        end
        tb_check(err_admit.size() > admit_mark && err_admit[admit_mark] <= release_cycle + 2,
                 $sformatf("run %0d: fabric frame offered in the first cycle after reset admitted %0d cycles after release",
                           run, (err_admit.size() > admit_mark) ?
                                longint'(err_admit[admit_mark] - release_cycle) : -1));
      end
      apb.check_counters();
    end
    u_fabric.loopback = 1'b0;
    $display("%s: 50 resets, %0d with a MAC receive frame open, %0d inside an admitted frame",
             test_name, cut_rx, cut_admitted);
    $display("%s: %0d resets cut a frame on the MAC transmit port, %0d a frame toward the fabric",
             test_name, underrun_runs, ingress_cut_runs);
    $display("%s: %0d resets with both inputs dropping", test_name, drop_runs);
    $display("%s: fabric first beat of the first cycle admitted in cycle 1: %0d, 2: %0d, 3: %0d",
             test_name, admit_delay[0], admit_delay[1], admit_delay[2]);
    tb_check(underrun_runs >= 13 && ingress_cut_runs >= 13,
             "fewer than 13 resets cut a frame on each output");
    tb_check(drop_runs == 12, $sformatf("%0d of 12 resets met both inputs dropping", drop_runs));
    tb_check(first_cycle_runs == 25, "first beats after reset placed in fewer than 25 runs");
    check_latency();
    err_on = 1'b0;
  endtask


  // ==========================================================================
  // config_burst: configuration writes that meet admissions and first beats
  // ==========================================================================

  // A configuration write with the values in force before it
  typedef struct {
    logic [11:0]     addr;
    logic [31:0]     value;
    longint unsigned end_cycle;
    logic [1:0]      mode;
    logic [31:0]     latency;
    logic [31:0]     rate_ratio;
    logic [39:0]     link;
    logic [31:0]     link_staged;
    logic [31:0]     asym;
  } err_write_t;

  err_write_t err_writes[$];

  task err_logged_write(input logic [11:0] addr, input logic [31:0] value);
    err_write_t w;
    w.addr        = addr;
    w.value       = value;
    w.mode        = cfg_mode;
    w.latency     = cfg_latency;
    w.rate_ratio  = cfg_rate_ratio;
    w.link        = cfg_link_delay;
    w.link_staged = cfg_link_lo_staged;
    w.asym        = cfg_asym;
    apb.write(addr, value);
    w.end_cycle   = tb_cycle;
    err_writes.push_back(w);
  endtask

  // Bytes of the frame the fabric offers: the beat on the port and the rest of
  // the frame still in the fabric's list
  function void err_offered_frame(output byte unsigned bytes[$]);
    bytes = {};
    for (int k = 0; k < 8; k++) begin
      if (fab_rx_tkeep[k]) bytes.push_back(fab_rx_tdata[8*k+:8]);
    end
    if (fab_rx_tlast === 1'b1) return;
    for (int i = 0; i < u_fabric.slots.size(); i++) begin
      for (int k = 0; k < 8; k++) begin
        if (u_fabric.slots[i].valid && u_fabric.slots[i].keep[k]) begin
          bytes.push_back(u_fabric.slots[i].data[8*k+:8]);
        end
      end
      if (u_fabric.slots[i].valid && u_fabric.slots[i].last) break;
    end
  endfunction

  localparam int ERR_ANY_FRAME  = 0;
  localparam int ERR_CORRECTED  = 1;   // corrected in the mode in force
  localparam int ERR_SYNC_FRAME = 2;

  // Called at a falling edge. Returns at the start of the cycle lead cycles
  // before the next egress admission of a fitting frame, foreseen from the
  // pacing credit of the testbench's model and the first beat at the fabric.
  task err_align_admission(input int lead, input int need, output bit ok);
    int              wait_cycles;
    longint unsigned target;
    byte unsigned    bytes[$];
    tb_parse_t       ps;
    bit              fits;
    ok = 1'b0;
    for (int tries = 0; tries < 600 && !ok; tries++) begin
      @(negedge clk);
      if (u_mac_tx.state == u_mac_tx.EG_IDLE && fab_rx_tvalid === 1'b1 &&
          fab_rx_tuser.sof === 1'b1 && u_mac_tx.ready_q && mac_tx_ready === 1'b1) begin
        err_offered_frame(bytes);
        ps = tb_parse(bytes);
        case (need)
          ERR_CORRECTED:  fits = tb_corrected(ps, int'(cfg_mode));
          ERR_SYNC_FRAME: fits = ps.ptp && ps.msg == 0;
          default:        fits = 1'b1;
        endcase
        wait_cycles = (u_mac_tx.credit < 8) ? 0 : (u_mac_tx.credit - 8) / 8 + 1;
        target      = tb_cycle + 64'(wait_cycles);
        if (fits && target - 64'(lead) > tb_cycle) begin
          err_to_cycle_start(target - 64'(lead));
          ok = 1'b1;
        end
      end
    end
  endtask

  // The same for the next first beat from the MAC receiver, which follows the
  // beats left in the driver's list when the next frame has no idle lead
  task err_align_first_beat(input int lead, output bit ok);
    longint unsigned target;
    ok = 1'b0;
    for (int tries = 0; tries < 600 && !ok; tries++) begin
      @(negedge clk);
      if (u_mac_rx.slots.size() >= 1 && u_mac_rx.frames.size() != 0 && !pause &&
          u_mac_rx.frames[0].idle_before == 0 && u_mac_rx.frames[0].stray_before == 0 &&
          u_mac_rx.frames[0].push_cycle < tb_cycle) begin
        target = tb_cycle + 64'(u_mac_rx.slots.size()) + 1;
        if (target - 64'(lead) > tb_cycle) begin
          err_to_cycle_start(target - 64'(lead));
          ok = 1'b1;
        end
      end
    end
  endtask

  // Aimed write: path 0 an admission, 1 a first beat; same 1 ends in that
  // cycle, 0 in the cycle before. A link delay write is the pair LO then HI.
  task err_aimed_write(input int path, input logic [11:0] addr, input logic [31:0] value,
                          input bit same, input int need, output bit ok);
    int lead;
    lead = same ? 1 : 2;
    if (addr == REG_LINK_DELAY_HI) lead += 2;
    if (path == 0) err_align_admission(lead, need, ok);
    else err_align_first_beat(lead, ok);
    if (!ok) return;
    if (addr == REG_LINK_DELAY_HI) err_logged_write(REG_LINK_DELAY_LO, rng.next32());
    err_logged_write(addr, value);
  endtask

  task err_unaimed_write();
    logic [11:0] addr;
    repeat (rng.range(0, 3)) @(posedge clk);
    case (rng.below(4))
      0:       addr = REG_LATENCY;
      1:       addr = REG_RATE_RATIO;
      2:       addr = REG_ASYMMETRY;
      default: addr = REG_LINK_DELAY_LO;
    endcase
    err_logged_write(addr, rng.next32() & ((addr == REG_LATENCY) ? 32'h00FF_FFFF : 32'hFFFF_FFFF));
  endtask

  // A write that met an egress frame changed it when the model gives another
  // frame for the other value
  function bit err_egress_visible(input err_write_t w, input int a);
    byte unsigned bytes[$];
    byte unsigned out_old[$];
    byte unsigned out_new[$];
    logic [1:0]   mode;
    logic [31:0]  latency;
    logic [31:0]  rate_ratio;
    int           flags;
    int           last;
    last = (a + 1 < err_admit_start.size()) ? err_admit_start[a+1] : err_admit_bytes.size();
    for (int i = err_admit_start[a]; i < last; i++) bytes.push_back(err_admit_bytes[i]);
    mode       = (w.addr == REG_CTRL) ? w.value[1:0] : w.mode;
    latency    = (w.addr == REG_LATENCY) ? w.value : w.latency;
    rate_ratio = (w.addr == REG_RATE_RATIO) ? w.value : w.rate_ratio;
    model_egress(bytes, err_admit_departure[a], err_admit_ts[a], err_admit_link[a], err_admit_asym[a],
                 w.mode, w.latency, w.rate_ratio, out_old, flags);
    model_egress(bytes, err_admit_departure[a], err_admit_ts[a], err_admit_link[a], err_admit_asym[a],
                 mode, latency, rate_ratio, out_new, flags);
    return out_old != out_new;
  endfunction

  // The same for the sideband of an ingress frame
  function bit err_ingress_visible(input err_write_t w);
    case (w.addr)
      REG_CTRL: begin
        return ((w.mode == 2'd2) != (w.value[1:0] == 2'd2)) && (w.link != 0 || w.asym != 0);
      end
      REG_LINK_DELAY_HI: return w.mode == 2'd2 && {w.value[7:0], w.link_staged} != w.link;
      REG_ASYMMETRY:     return w.mode == 2'd2 && w.value != w.asym;
      default:           return 1'b0;
    endcase
  endfunction

  task test_config_burst();
    tb_frame     f;
    int          frames;
    bit          ok;
    int          aimed;
    int          missed;
    int          egress_met[3][2];
    int          ingress_met[3][2];
    int          egress_seen[3][2];
    int          ingress_seen[3][2];
    logic [11:0] egress_regs[3] = '{REG_CTRL, REG_LATENCY, REG_RATE_RATIO};
    logic [11:0] ingress_regs[3] = '{REG_CTRL, REG_LINK_DELAY_HI, REG_ASYMMETRY};
    string       egress_names[3] = '{"CTRL", "LATENCY", "RATE_RATIO"};
    string       ingress_names[3] = '{"CTRL", "LINK_DELAY_HI", "ASYMMETRY"};
    int          admit_mark;
    int          first_mark;
    int          relation;
    set_watchdog(80000);
    open_capture();
    err_on          = 1'b1;
    err_keep_frames = 1'b1;
    err_writes.delete();
    configure(1, rng.next32() & 32'h00FF_FFFF, rng.next32());
    set_link(40'((rng.next64() >> 24) % (100 * ONE_US)) | 40'd1, rng.next32() | 32'd1);
    admit_mark = err_admit.size();
    first_mark = err_rx_first.size();

    // Back-to-back event frames on both paths, with a link delay and asymmetry
    // on every fabric frame so that a Sync differs between all modes
    frames = 0;
    for (int i = 0; i < 300; i++) begin
      f                = build_ptp_random(rng, rng.chance(60) ? 0 : rng.range(1, 3), random_corr() >> 4);
      f.link_delay     = 40'((rng.next64() >> 24) % (100 * ONE_US)) | 40'd1;
      f.asym           = rng.next32() | 32'd1;
      f.sideband_set   = 1'b1;
      u_fabric.push(fabric_frame(f, 64'(rng.range(1, 500000)) * ONE_NS));
      frames++;
    end
    for (int i = 0; i < 360; i++) begin
      f = build_ptp_random(rng, rng.chance(70) ? event_msg() : general_msg(), random_corr());
      u_mac_rx.push(f);
    end

    // Three rounds of end-to-end, peer-to-peer and bypass. Each value is
    // aimed at a frame it changes, to end in its cycle (old value used) or in
    // the cycle before (new value used).
    aimed  = 0;
    missed = 0;
    for (int round = 0; round < 3; round++) begin
      // end-to-end
      err_aimed_write(0, REG_LATENCY, rng.next32() & 32'h00FF_FFFF, 1'b1, ERR_CORRECTED, ok);
      missed += int'(!ok);
      err_unaimed_write();
      err_aimed_write(0, REG_RATE_RATIO, rng.next32(), 1'b0, ERR_CORRECTED, ok);
      missed += int'(!ok);
      err_aimed_write(0, REG_LATENCY, rng.next32() & 32'h00FF_FFFF, 1'b0, ERR_CORRECTED, ok);
      missed += int'(!ok);
      err_unaimed_write();
      err_aimed_write(0, REG_RATE_RATIO, rng.next32(), 1'b1, ERR_CORRECTED, ok);
      missed += int'(!ok);
      err_aimed_write(1, REG_ASYMMETRY, rng.next32(), 1'b1, ERR_ANY_FRAME, ok);
      missed += int'(!ok);
      case (round)
        0:       err_aimed_write(1, REG_CTRL, 32'd2, 1'b1, ERR_ANY_FRAME, ok);
        1:       err_aimed_write(1, REG_CTRL, 32'd2, 1'b0, ERR_ANY_FRAME, ok);
        default: err_aimed_write(0, REG_CTRL, 32'd2, 1'b0, ERR_SYNC_FRAME, ok);
      endcase
      missed += int'(!ok);

      // peer-to-peer
      err_aimed_write(1, REG_ASYMMETRY, rng.next32(), 1'b1, ERR_ANY_FRAME, ok);
      missed += int'(!ok);
      err_aimed_write(1, REG_LINK_DELAY_HI, 32'(rng.below(256)), 1'b0, ERR_ANY_FRAME, ok);
      missed += int'(!ok);
      err_unaimed_write();
      err_aimed_write(1, REG_ASYMMETRY, rng.next32(), 1'b0, ERR_ANY_FRAME, ok);
      missed += int'(!ok);
      err_aimed_write(1, REG_LINK_DELAY_HI, 32'(rng.below(256)), 1'b1, ERR_ANY_FRAME, ok);
      missed += int'(!ok);
      err_aimed_write(0, REG_LATENCY, rng.next32() & 32'h00FF_FFFF, 1'b1, ERR_CORRECTED, ok);
      missed += int'(!ok);
      err_aimed_write(0, REG_RATE_RATIO, rng.next32(), 1'b0, ERR_CORRECTED, ok);
      missed += int'(!ok);
      case (round)
        0:       err_aimed_write(0, REG_CTRL, 32'd0, 1'b1, ERR_SYNC_FRAME, ok);
        1:       err_aimed_write(1, REG_CTRL, 32'd0, 1'b1, ERR_ANY_FRAME, ok);
        default: err_aimed_write(1, REG_CTRL, 32'd3, 1'b0, ERR_ANY_FRAME, ok);   // reserved, as bypass
      endcase
      missed += int'(!ok);

      // bypass
      err_unaimed_write();
      err_unaimed_write();
      err_aimed_write(0, REG_CTRL, 32'd1, round != 0, ERR_SYNC_FRAME, ok);
      missed += int'(!ok);
      aimed += 14;
    end
    tb_check(missed == 0, $sformatf("%0d of %0d aimed writes found no frame", missed, aimed));
    wait_idle();

    // Writes that met a frame, as seen on the ports, and whether the value
    // made a difference to that frame
    egress_met   = '{'{0, 0}, '{0, 0}, '{0, 0}};
    ingress_met  = '{'{0, 0}, '{0, 0}, '{0, 0}};
    egress_seen  = '{'{0, 0}, '{0, 0}, '{0, 0}};
    ingress_seen = '{'{0, 0}, '{0, 0}, '{0, 0}};
    foreach (err_writes[w]) begin
      for (int r = 0; r < 3; r++) begin
        if (err_writes[w].addr == egress_regs[r]) begin
          for (int a = admit_mark; a < err_admit.size(); a++) begin
            if (err_admit[a] != err_writes[w].end_cycle && err_admit[a] != err_writes[w].end_cycle + 1) continue;
            relation = (err_admit[a] == err_writes[w].end_cycle) ? 0 : 1;
            egress_met[r][relation]++;
            if (err_egress_visible(err_writes[w], a)) egress_seen[r][relation]++;
          end
        end
        if (err_writes[w].addr == ingress_regs[r]) begin
          for (int b = first_mark; b < err_rx_first.size(); b++) begin
            if (err_rx_first[b] != err_writes[w].end_cycle && err_rx_first[b] != err_writes[w].end_cycle + 1) continue;
            relation = (err_rx_first[b] == err_writes[w].end_cycle) ? 0 : 1;
            ingress_met[r][relation]++;
            if (err_ingress_visible(err_writes[w])) ingress_seen[r][relation]++;
          end
        end
      end
    end
    for (int r = 0; r < 3; r++) begin
      $display("%s: %s write ending in an admission cycle %0d (%0d changing the frame), in the cycle before %0d (%0d)",
               test_name, egress_names[r], egress_met[r][0], egress_seen[r][0], egress_met[r][1],
               egress_seen[r][1]);
      $display("%s: %s write ending in a first-beat cycle %0d (%0d changing the frame), in the cycle before %0d (%0d)",
               test_name, ingress_names[r], ingress_met[r][0], ingress_seen[r][0], ingress_met[r][1],
               ingress_seen[r][1]);
      tb_check(egress_seen[r][0] != 0 && egress_seen[r][1] != 0,
               $sformatf("no %s write that changes a frame met its admission cycle or the cycle before",
                         egress_names[r]));
      tb_check(ingress_seen[r][0] != 0 && ingress_seen[r][1] != 0,
               $sformatf("no %s write that changes a frame met its first-beat cycle or the cycle before",
                         ingress_names[r]));
    end
    tb_check(sb.frames_checked == frames,
             $sformatf("%0d frames sent by the fabric, %0d checked", frames, sb.frames_checked));
    apb.check_counters();
    check_latency();
    err_keep_frames = 1'b0;
    err_on          = 1'b0;
  endtask

endclass
