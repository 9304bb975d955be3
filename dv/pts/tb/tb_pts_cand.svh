// ============================================================================
// tb_pts_cand.svh : channel state under one configuration history
// ============================================================================
// One candidate is the channel as it would be if its configuration copies
// landed in the cycles this candidate chose. A channel keeps several while a
// copy is in flight and drops those that the stamps contradict.
class tb_pts_cand;
  bit          receive;

  // Configuration in use
  int          entry;
  tb_cfg_t     cfg;
  bit          restart_now;     // BYPASS changed in this cycle
  bit          mark_lost_now;   // the FEC change clears the tracker after this cycle's mark
  bit          after_prst;
  bit          after_chrst;
  bit [7:0]    seq_taken;

  // Descrambler
  bit [63:0]   history;
  bit          fresh;

  // Slot tracker
  bit          synced;
  bit          locked;
  int          count;

  // Receive decoder
  kt_pts_rx_state_e rx_state;
  bit          t_pending;

  // Start waiting for its point block
  bit          start_pending;
  tb_point_t   start_rec;

  // Control blocks of the last three cycles, newest in bit 0
  bit [2:0]    ctrl_ring;

  tb_point_t   pend[$];

  // Counters; stamps are counted when made and when due, since either reading
  // of 18.4 gives the same value once the pipeline is empty
  int unsigned cnt[NUM_CNT];
  int unsigned cnt_made[3];
  int unsigned passes;          // frame starts passed on (receive) or seen (transmit)
  int unsigned lost;            // stamps lost to a channel reset

  function new(input bit rx);
    receive = rx;
    reset();
    entry = -1;
  endfunction

  function tb_pts_cand clone();
    tb_pts_cand c;
    c = new(receive);
    c.entry         = entry;
    c.cfg           = cfg;
    c.restart_now   = restart_now;
    c.mark_lost_now = mark_lost_now;
    c.after_prst    = after_prst;
    c.after_chrst   = after_chrst;
    c.seq_taken     = seq_taken;
    c.history       = history;
    c.fresh         = fresh;
    c.synced        = synced;
    c.locked        = locked;
    c.count         = count;
    c.rx_state      = rx_state;
    c.t_pending     = t_pending;
    c.start_pending = start_pending;
    c.start_rec     = start_rec;
    c.ctrl_ring     = ctrl_ring;
    c.pend          = pend;
    c.cnt           = cnt;
    c.cnt_made      = cnt_made;
    c.passes        = passes;
    c.lost          = lost;
    return c;
  endfunction

  function bit same(input tb_pts_cand c);
    if (c.entry != entry || c.cfg != cfg || c.restart_now != restart_now ||
        c.mark_lost_now != mark_lost_now ||
        c.after_prst != after_prst || c.after_chrst != after_chrst ||
        c.seq_taken != seq_taken || c.history != history || c.fresh != fresh ||
        c.synced != synced || c.locked != locked || c.count != count ||
        c.rx_state != rx_state || c.t_pending != t_pending ||
        c.start_pending != start_pending || c.ctrl_ring != ctrl_ring ||
        c.pend.size() != pend.size() || c.passes != passes)
      return 1'b0;
    if (start_pending && c.start_rec != start_rec) return 1'b0;
    foreach (pend[i]) if (c.pend[i] != pend[i]) return 1'b0;
    foreach (cnt[i]) if (c.cnt[i] != cnt[i]) return 1'b0;
    foreach (cnt_made[i]) if (c.cnt_made[i] != cnt_made[i]) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Channel reset
  // ==========================================================================
  function void reset();
    lost += pend.size() + int'(start_pending);
    cfg           = CFG_UNCONF;
    restart_now   = 1'b0;
    mark_lost_now = 1'b0;
    after_prst    = 1'b0;
    after_chrst   = 1'b1;
    history       = '0;
    fresh         = 1'b1;
    synced        = 1'b0;
    locked        = 1'b0;
    count         = 0;
    rx_state      = KT_PTS_RX_INIT;
    t_pending     = 1'b0;
    start_pending = 1'b0;
    ctrl_ring     = '0;
    pend.delete();
    foreach (cnt[i]) cnt[i] = 0;
    foreach (cnt_made[i]) cnt_made[i] = 0;
    seq_taken     = '0;
  endfunction

  // ==========================================================================
  // A configuration copy lands, before this cycle's slot
  // ==========================================================================
  function void take(input int index, input tb_entry_t e);
    tb_cfg_t prev;
    prev  = cfg;
    entry = index;
    cfg   = e.cfg;
    if (e.kind == ENTRY_PRST) after_prst = 1'b1;
    if (prev.fec != cfg.fec) begin
      synced = 1'b0;
      locked = 1'b0;
    end
    if (prev.bypass != cfg.bypass) restart_now = 1'b1;
    if (cfg.configured) begin
      if (after_prst || after_chrst || cfg.clear_seq != seq_taken) clear_counters();
      seq_taken   = cfg.clear_seq;
      after_prst  = 1'b0;
      after_chrst = 1'b0;
    end
  endfunction

  function void clear_counters();
    foreach (cnt[i]) cnt[i] = 0;
    foreach (cnt_made[i]) cnt_made[i] = 0;
  endfunction

  function void bump(input int i);
    if (cnt[i] != 32'hFFFF_FFFF) cnt[i]++;
  endfunction

  function void bump_made(input int i);
    if (cnt_made[i] != 32'hFFFF_FFFF) cnt_made[i]++;
  endfunction

  // ==========================================================================
  // Stamp due in this edge, if any
  // ==========================================================================
  function bit due(input longint unsigned edge_index, output tb_point_t p);
    if (pend.size() != 0 && pend[0].due == edge_index) begin
      p = pend[0];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function longint unsigned value_of(input tb_point_t p, input bit x);
    int delta;
    delta = spec_delta(p.cfg.fec, int'(p.slot), p.flags[0], x);
    return spec_value(receive, p.time_value, p.cfg.delay,
                      spec_count(receive, delta, int'(p.phase)));
  endfunction

  // Compare the stamp output of this edge; the stamp is consumed either way
  function bit check(input longint unsigned edge_index, input bit out_valid,
                     input bit [63:0] out_stamp, input bit [3:0] out_flags,
                     output string why, output tb_point_t p);
    bit expected;
    why      = "";
    expected = due(edge_index, p);
    if (pend.size() != 0 && pend[0].due < edge_index) begin
      why = $sformatf("stamp due in edge %0d was never checked", pend[0].due);
      void'(pend.pop_front());
      return 1'b0;
    end
    if (!expected) begin
      if (out_valid) why = $sformatf("unexpected stamp %h flags %b", out_stamp, out_flags);
      return !out_valid;
    end
    void'(pend.pop_front());
    bump(CNT_STARTS);
    if (p.flags[1]) bump(CNT_UNLOCK);
    if (p.flags[3]) bump(CNT_PTERR);
    if (!out_valid) begin
      why = $sformatf("no stamp, expected one with flags %b (point block in edge %0d)",
                      p.flags, p.point_edge);
      return 1'b0;
    end
    if (out_flags != p.flags) begin
      why = $sformatf("stamp flags %b, expected %b (point block in edge %0d, slot %0d)",
                      out_flags, p.flags, p.point_edge, p.slot);
      return 1'b0;
    end
    // an unconfigured stamp is exact to the reset configuration
    if ((p.flags & FLAG_ANY) == 0 || (p.flags & FLAG_ANY) == FLAG_UNCONF) begin
      if (out_stamp != value_of(p, p.x)) begin
        why = $sformatf({"stamp %h, expected %h (fec %0b slot %0d lane %0d x %0b phase %0d ",
                         "delay %0d time %h, point block in edge %0d)"},
                        out_stamp, value_of(p, p.x), p.cfg.fec, p.slot, p.flags[0] ? 4 : 0,
                        p.x, p.phase, signed'(p.cfg.delay), p.time_value, p.point_edge);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // One tap cycle
  // ==========================================================================
  function void step(input longint unsigned edge_index, input tb_tap_t tap);
    bit         restart;
    bit [63:0]  clear;
    bit [127:0] line;
    bit         ctrl;
    bit         is_start;
    bit         would_zero;
    bit         stamped;
    bit         mark;
    tb_point_t  p;

    restart       = !tap.align || restart_now;
    restart_now   = 1'b0;
    mark          = tap.mark && !mark_lost_now;
    mark_lost_now = 1'b0;

    // descrambler
    line  = {tap.payload, history};
    clear = cfg.bypass ? tap.payload : (tap.payload ^ line[88:25] ^ line[69:6]);

    // slot tracker
    would_zero = (count == 79);
    count      = would_zero ? 0 : count + 1;
    if (!cfg.fec || !tap.align) begin
      synced = 1'b0;
      locked = 1'b0;
    end else if (mark) begin
      if (!synced) begin
        synced = 1'b1;
        locked = 1'b0;
      end else if (would_zero) begin
        locked = 1'b1;
      end else begin
        bump(CNT_MISPL);
        locked = 1'b0;
      end
      count = 0;
    end else if (synced && would_zero) begin
      bump(CNT_MISS);
      locked = 1'b0;
    end

    ctrl     = tap.valid && tap.header != 2'b01;
    is_start = tap.valid && tap.header == 2'b10 &&
               (clear[7:0] == 8'h78 || clear[7:0] == 8'h33 || clear[7:0] == 8'h66);

    if (tap.valid && tap.align && (tap.header == 2'b00 || tap.header == 2'b11)) bump(CNT_BADHDR);

    // x of earlier point blocks whose group goes on in this cycle. A mark
    // here moves the count but not the group.
    foreach (pend[i]) begin
      if (!pend[i].x_done) begin
        if (tap.mark) pend[i].x_cut = 1'b1;
        if (ctrl) begin
          pend[i].x      = 1'b1;
          pend[i].x_done = 1'b1;
        end else if (pend[i].x_next == 3'd3) begin
          pend[i].x_done = 1'b1;
        end else begin
          pend[i].x_next++;
        end
      end
    end

    // point block of a pending start
    if (tap.valid && start_pending) begin
      int m;
      p             = start_rec;
      start_pending = 1'b0;
      p.due         = edge_index + 64'(LATENCY);
      p.point_edge  = edge_index;
      p.slot        = 7'(count);
      p.phase       = tap.phase;
      p.time_value  = tap.time_value;
      p.edge_fs     = tap.edge_fs;
      p.block_id    = tap.block_id;
      p.line_slot   = tap.line_slot;
      p.tainted     = p.tainted || tap.tainted;
      if ((p.cfg.fec && !locked) || !tap.align) p.flags |= FLAG_UNLOCK;
      if (tap.header != 2'b01) p.flags |= FLAG_PTERR;
      m        = count % 4;
      p.x      = 1'b0;
      p.x_done = 1'b0;
      p.x_cut  = 1'b0;
      // an earlier block of the group, or this one, being control settles x to 0
      if (ctrl || (m >= 1 && ctrl_ring[0]) || (m >= 2 && ctrl_ring[1]) ||
          (m >= 3 && ctrl_ring[2]) || m == 3 || !p.cfg.fec)
        p.x_done = 1'b1;
      p.x_next = 3'(m + 1);
      pend.push_back(p);
      bump_made(0);
      if (p.flags[1]) bump_made(1);
      if (p.flags[3]) bump_made(2);
    end

    // start detection
    stamped = 1'b0;
    if (!tap.align) begin
      rx_state  = KT_PTS_RX_INIT;
      t_pending = 1'b0;
    end
    if (tap.valid) begin
      if (!receive) stamped = is_start;
      else if (tap.align) stamped = decode(block_class(tap.header, clear[7:0]));
    end
    if (stamped) begin
      passes++;
      start_pending = 1'b1;
      start_rec     = '0;
      start_rec.cfg = cfg;
      start_rec.tainted = tap.tainted;
      if (clear[7:0] != 8'h78) start_rec.flags |= FLAG_LANE4;
      if (!tap.align || (fresh && !cfg.bypass)) start_rec.flags |= FLAG_UNLOCK;
      if (!cfg.configured) start_rec.flags |= FLAG_UNCONF;
    end

    // descrambler history
    if (restart) begin
      history = '0;
      fresh   = 1'b1;
    end else if (tap.valid) begin
      history = tap.payload;
      fresh   = 1'b0;
    end

    ctrl_ring = {ctrl_ring[1:0], ctrl};
  endfunction

  // ==========================================================================
  // Receive decoder
  // ==========================================================================
  static function kt_pts_block_e block_class(input bit [1:0] header, input bit [7:0] btype);
    if (header == 2'b01) return KT_PTS_BLK_D;
    if (header != 2'b10) return KT_PTS_BLK_E;
    case (btype)
      8'h1E, 8'h2D, 8'h4B, 8'h55:                             return KT_PTS_BLK_C;
      8'h33, 8'h66, 8'h78:                                    return KT_PTS_BLK_S;
      8'h87, 8'h99, 8'hAA, 8'hB4, 8'hCC, 8'hD2, 8'hE1, 8'hFF: return KT_PTS_BLK_T;
      default:                                                return KT_PTS_BLK_E;
    endcase
  endfunction

  // Returns 1 when the slot is a frame start passed to the MAC. A T block in
  // RX_D or RX_E waits for the class of the next slot.
  function bit decode(input kt_pts_block_e c);
    if (t_pending) begin
      rx_state  = (c == KT_PTS_BLK_C || c == KT_PTS_BLK_S) ? KT_PTS_RX_T : KT_PTS_RX_E;
      t_pending = 1'b0;
    end
    case (rx_state)
      KT_PTS_RX_INIT, KT_PTS_RX_C, KT_PTS_RX_T: begin
        case (c)
          KT_PTS_BLK_C: rx_state = KT_PTS_RX_C;
          KT_PTS_BLK_S: begin
            rx_state = KT_PTS_RX_D;
            return 1'b1;
          end
          default:      rx_state = KT_PTS_RX_E;
        endcase
      end
      KT_PTS_RX_D: begin
        case (c)
          KT_PTS_BLK_D: rx_state = KT_PTS_RX_D;
          KT_PTS_BLK_T: t_pending = 1'b1;
          default:      rx_state = KT_PTS_RX_E;
        endcase
      end
      default: begin
        case (c)
          KT_PTS_BLK_C: rx_state = KT_PTS_RX_C;
          KT_PTS_BLK_D: rx_state = KT_PTS_RX_D;
          KT_PTS_BLK_T: t_pending = 1'b1;
          default:      rx_state = KT_PTS_RX_E;
        endcase
      end
    endcase
    return 1'b0;
  endfunction
endclass
