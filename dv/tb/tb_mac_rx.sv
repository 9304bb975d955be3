// ============================================================================
// tb_mac_rx.sv : MAC receiver driver and ingress path checker
// ============================================================================
module tb_mac_rx
  import kt_pkg::*;
  import tb_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  input  logic [63:0]  time_next,
  input  logic         pause,

  output logic         mac_rx_tvalid,
  output logic [63:0]  mac_rx_tdata,
  output logic [7:0]   mac_rx_tkeep,
  output logic         mac_rx_tlast,
  output kt_rx_user_t  mac_rx_tuser,

  input  logic         fab_tx_tvalid,
  input  logic [63:0]  fab_tx_tdata,
  input  logic [7:0]   fab_tx_tkeep,
  input  logic         fab_tx_tlast,
  input  kt_fab_user_t fab_tx_tuser
);

  // ==========================================================================
  // Driver
  // ==========================================================================
  typedef struct {
    bit              valid;
    bit              sof;
    bit              first;
    bit              last;
    logic [63:0]     data;
    logic [7:0]      keep;
    bit              fcs_err;
    bit              ts_rel;
    longint unsigned ts;
  } slot_t;

  // Generators are made by seed(), which tb_top calls at time zero
  tb_rng       rng;        // driver process
  tb_rng       push_rng;   // caller of push
  tb_frame     frames[$];
  slot_t       slots[$];

  function automatic void seed(input longint unsigned value);
    rng      = new(value, 1);
    push_rng = new(value, 6);
  endfunction

  // A MAC timestamp is taken somewhat before the first beat is presented
  function automatic void push(input tb_frame f);
    if (f.ts_rel && f.ts_back == 0) f.ts_back = 64'(push_rng.below(32'h0004_0000));
    f.push_cycle = tb_cycle;
    frames.push_back(f);
  endfunction

  function automatic logic [7:0] keep_of(input int bytes);
    return (bytes >= 8) ? 8'hFF : 8'((1 << bytes) - 1);
  endfunction

  function automatic void add_stray(input int beats);
    slot_t s;
    for (int i = 0; i < beats; i++) begin
      s         = '{default: 0};
      s.valid   = 1'b1;
      s.last    = (i == beats - 1);
      s.data    = {rng.next32(), rng.next32()};
      s.keep    = s.last ? keep_of(rng.range(1, 8)) : 8'hFF;
      s.fcs_err = rng.chance(50);
      slots.push_back(s);
    end
  endfunction

  function automatic void expand(input tb_frame f);
    slot_t s;
    int    nb;
    add_stray(f.stray_before);
    for (int i = 0; i < f.idle_before; i++) slots.push_back('{default: 0});
    nb = f.beats();
    for (int b = 0; b < nb; b++) begin
      if (b == f.gap_at) begin
        for (int i = 0; i < f.gap_len; i++) slots.push_back('{default: 0});
      end
      if (b > 0 && f.gap_percent > 0 && rng.chance(f.gap_percent)) begin
        slots.push_back('{default: 0});
      end
      s        = '{default: 0};
      s.valid  = 1'b1;
      s.first  = (b == 0);
      s.sof    = (b == 0) || (b == f.sof_at);
      s.last   = (b == nb - 1);
      s.data   = {rng.next32(), rng.next32()};
      s.keep   = keep_of(f.len() - 8 * b);
      for (int k = 0; k < 8; k++) begin
        if (8 * b + k < f.len()) s.data[8*k+:8] = f.data[8*b+k];
      end
      s.fcs_err = s.last ? f.err : rng.chance(50);
      s.ts_rel  = f.ts_rel;
      s.ts      = f.ts_rel ? f.ts_back : f.ts;
      slots.push_back(s);
    end
  endfunction

  always @(posedge clk) begin
    slot_t s;
    s = '{default: 0};
    // a frame queued at this edge waits for the next one, whatever the process order
    if (slots.size() == 0 && frames.size() != 0 && frames[0].push_cycle < tb_cycle && !pause) begin
      expand(frames.pop_front());
    end
    if (slots.size() != 0) s = slots.pop_front();
    mac_rx_tvalid        <= s.valid;
    mac_rx_tdata         <= s.valid ? s.data : {rng.next32(), rng.next32()};
    mac_rx_tkeep         <= s.valid ? s.keep : rng.next8();
    mac_rx_tlast         <= s.valid ? s.last : rng.chance(50);
    mac_rx_tuser.sof     <= s.valid ? s.sof : rng.chance(50);
    mac_rx_tuser.fcs_err <= s.fcs_err;
    if (s.valid && s.first) begin
      mac_rx_tuser.ts <= s.ts_rel ? time_next - s.ts : s.ts;
    end else begin
      mac_rx_tuser.ts <= {rng.next32(), rng.next32()};
    end
  end

  // ==========================================================================
  // Ingress checker
  // ==========================================================================
  typedef struct {
    longint unsigned cycle;
    logic [63:0]     data;
    logic [7:0]      keep;
    bit              last;
    kt_fab_user_t    user;
  } expect_t;

  expect_t         expect_q[$];
  longint unsigned latency_q[$];
  int unsigned     latency_seen[int];
  bit              open;
  bit              dropping;
  byte unsigned    bytes[$];
  logic [1:0]      frame_mode;

  function automatic void count_latency(input int cycles);
    if (latency_seen.exists(cycles)) latency_seen[cycles] = latency_seen[cycles] + 1;
    else latency_seen[cycles] = 1;
  endfunction

  function automatic bit idle();
    return frames.size() == 0 && slots.size() == 0 && expect_q.size() == 0 && !open;
  endfunction

  function automatic void reset_state();
    expect_q.delete();
    latency_q.delete();
    open     = 1'b0;
    dropping = 1'b0;
    bytes.delete();
  endfunction

  function automatic bit lanes_equal(input logic [63:0] a, input logic [63:0] b,
                                     input logic [7:0] keep);
    for (int k = 0; k < 8; k++) begin
      if (keep[k] && a[8*k+:8] !== b[8*k+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    expect_t e;
    int      model_cls;
    int      tb_cls;
    if (!rst_n) begin
      if (fab_tx_tvalid !== 1'b0) tb_error("fab_tx_tvalid_o not low during reset");
      reset_state();
    end else begin

      // Output toward the fabric
      if (expect_q.size() != 0 && expect_q[0].cycle == tb_cycle) begin
        e = expect_q.pop_front();
        if (fab_tx_tvalid !== 1'b1) begin
          tb_error($sformatf("ingress: beat expected toward the fabric, tvalid %b", fab_tx_tvalid));
        end else begin
          tb_check(fab_tx_tkeep === e.keep && fab_tx_tlast === e.last &&
                   lanes_equal(fab_tx_tdata, e.data, e.keep),
                   $sformatf("ingress: beat data %h keep %h last %b, expected %h %h %b",
                             fab_tx_tdata, fab_tx_tkeep, fab_tx_tlast, e.data, e.keep, e.last));
          tb_check(fab_tx_tuser === e.user,
                   $sformatf("ingress: tuser sof %b ts %h link %h asym %h cls %0d err %b, expected %b %h %h %h %0d %b",
                             fab_tx_tuser.sof, fab_tx_tuser.ts, fab_tx_tuser.link_delay,
                             fab_tx_tuser.asym, fab_tx_tuser.cls, fab_tx_tuser.err, e.user.sof,
                             e.user.ts, e.user.link_delay, e.user.asym, e.user.cls, e.user.err));
        end
        if (e.last) begin
          sb.count(CNT_ING_FRAMES_OUT);
          if (e.user.err) sb.count(CNT_ING_FCS_ERR);
        end
      end else if (fab_tx_tvalid !== 1'b0) begin
        tb_error($sformatf("ingress: unexpected tvalid %b toward the fabric", fab_tx_tvalid));
      end

      // Latency of every beat
      if (fab_tx_tvalid === 1'b1) begin
        if (latency_q.size() == 0) begin
          tb_error("ingress: beat toward the fabric with no beat presented");
        end else begin
          count_latency(int'(tb_cycle - latency_q.pop_front()));
        end
      end

      // Input from the MAC
      if (mac_rx_tvalid) begin
        if (!open && !dropping && !mac_rx_tuser.sof) begin
          sb.count(CNT_ING_DROP_BEATS);
          dropping = !mac_rx_tlast;
        end else if (dropping) begin
          sb.count(CNT_ING_DROP_BEATS);
          dropping = !mac_rx_tlast;
        end else begin
          e.user = '0;
          if (!open) begin
            open       = 1'b1;
            frame_mode = cfg_mode;
            bytes.delete();
            sb.count(CNT_ING_FRAMES_IN);
            e.user.sof = 1'b1;
            e.user.ts  = mac_rx_tuser.ts;
            if (cfg_mode == 2'd2) begin
              e.user.link_delay = cfg_link_delay;
              e.user.asym       = cfg_asym;
            end
          end
          for (int k = 0; k < 8; k++) begin
            if (mac_rx_tkeep[k]) bytes.push_back(mac_rx_tdata[8*k+:8]);
          end
          e.cycle = tb_cycle + 64'(ING_LAT);
          e.data  = mac_rx_tdata;
          e.keep  = mac_rx_tkeep;
          e.last  = mac_rx_tlast;
          if (mac_rx_tlast) begin
            model_cls = model_class(bytes, int'(frame_mode));
            tb_cls    = tb_ingress_class(tb_parse(bytes), int'(frame_mode));
            tb_check(model_cls == tb_cls,
                     $sformatf("ingress: model class %0d, testbench class %0d (%0d bytes, mode %0d)",
                               model_cls, tb_cls, bytes.size(), frame_mode));
            e.user.cls = kt_class_e'(model_cls[1:0]);
            e.user.err = mac_rx_tuser.fcs_err;
            open = 1'b0;
          end
          expect_q.push_back(e);
          latency_q.push_back(tb_cycle);
        end
      end
    end
  end

endmodule
