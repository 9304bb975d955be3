// ============================================================================
// tb_fabric.sv : store-and-forward fabric model
// ============================================================================
module tb_fabric
  import kt_pkg::*;
  import tb_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  input  logic [63:0]  time_next,
  input  logic         pause,

  input  logic         fab_tx_tvalid,
  input  logic [63:0]  fab_tx_tdata,
  input  logic [7:0]   fab_tx_tkeep,
  input  logic         fab_tx_tlast,
  input  kt_fab_user_t fab_tx_tuser,

  output logic         fab_rx_tvalid,
  input  logic         fab_rx_tready,
  output logic [63:0]  fab_rx_tdata,
  output logic [7:0]   fab_rx_tkeep,
  output logic         fab_rx_tlast,
  output kt_fab_user_t fab_rx_tuser
);

  // Generators are made by seed(), which tb_top calls at time zero
  tb_rng rng;        // egress driver
  tb_rng loop_rng;   // frames taken from the ingress path

  function automatic void seed(input longint unsigned value);
    rng      = new(value, 2);
    loop_rng = new(value, 5);
  endfunction

  // ==========================================================================
  // Frames taken from the ingress path
  // ==========================================================================
  bit          loopback;
  bit          forward_err = 1'b1;
  int          loop_idle_max;
  int          loop_stray_percent;
  tb_frame     received[$];
  tb_frame     egress_q[$];
  tb_frame     rx_frame;
  bit          rx_open;
  kt_class_e   rx_class[$];

  always @(posedge clk) begin
    tb_frame f;
    if (!rst_n) begin
      rx_open = 1'b0;
    end else if (fab_tx_tvalid === 1'b1) begin
      if (!rx_open && fab_tx_tuser.sof) begin
        rx_frame            = new();
        rx_frame.ts_rel     = 1'b0;
        rx_frame.ts         = fab_tx_tuser.ts;
        rx_frame.link_delay = fab_tx_tuser.link_delay;
        rx_frame.asym       = fab_tx_tuser.asym;
        rx_open             = 1'b1;
      end
      if (rx_open) begin
        for (int k = 0; k < 8; k++) begin
          if (fab_tx_tkeep[k]) rx_frame.data.push_back(fab_tx_tdata[8*k+:8]);
        end
        if (fab_tx_tlast) begin
          rx_open = 1'b0;
          received.push_back(rx_frame);
          rx_class.push_back(fab_tx_tuser.cls);
          if (loopback) begin
            f              = rx_frame;
            f.err          = forward_err && fab_tx_tuser.err;
            f.idle_before  = loop_rng.range(0, loop_idle_max);
            f.stray_before = (loop_stray_percent > 0 && loop_rng.chance(loop_stray_percent)) ?
                             loop_rng.range(1, 3) : 0;
            push(f);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Frames toward the egress path
  // ==========================================================================
  typedef struct {
    bit              valid;
    bit              first;
    bit              last;
    bit              sof;
    logic [63:0]     data;
    logic [7:0]      keep;
    bit              err;
    bit              ts_rel;
    longint unsigned ts;
    logic [39:0]     link_delay;
    logic [31:0]     asym;
  } slot_t;

  slot_t       slots[$];
  bit          presenting;   // two-state, so the first edge loads a slot

  function automatic void push(input tb_frame f);
    f.push_cycle = tb_cycle;
    egress_q.push_back(f);
  endfunction

  function automatic bit idle();
    return egress_q.size() == 0 && slots.size() == 0 && !presenting && !rx_open;
  endfunction

  function automatic logic [7:0] keep_of(input int bytes);
    return (bytes >= 8) ? 8'hFF : 8'((1 << bytes) - 1);
  endfunction

  function automatic void expand(input tb_frame f);
    slot_t s;
    int    nb;
    for (int i = 0; i < f.stray_before; i++) begin
      s       = '{default: 0};
      s.valid = 1'b1;
      s.last  = (i == f.stray_before - 1);
      s.data  = {rng.next32(), rng.next32()};
      s.keep  = s.last ? keep_of(rng.range(1, 8)) : 8'hFF;
      s.err   = rng.chance(50);
      slots.push_back(s);
    end
    for (int i = 0; i < f.idle_before; i++) slots.push_back('{default: 0});
    nb = f.beats();
    for (int b = 0; b < nb; b++) begin
      if (b == f.gap_at) begin
        for (int i = 0; i < f.gap_len; i++) slots.push_back('{default: 0});
      end
      s            = '{default: 0};
      s.valid      = 1'b1;
      s.first      = (b == 0);
      s.sof        = (b == 0);
      s.last       = (b == nb - 1);
      s.data       = {rng.next32(), rng.next32()};
      s.keep       = keep_of(f.len() - 8 * b);
      for (int k = 0; k < 8; k++) begin
        if (8 * b + k < f.len()) s.data[8*k+:8] = f.data[8*b+k];
      end
      s.err        = s.last ? f.err : rng.chance(50);
      s.ts_rel     = f.ts_rel;
      s.ts         = f.ts_rel ? f.ts_back : f.ts;
      s.link_delay = f.link_delay;
      s.asym       = f.asym;
      slots.push_back(s);
    end
  endfunction

  // A beat is held until it is taken, and fields that are not valid on a beat
  // carry random values.
  always @(posedge clk) begin
    slot_t s;
    if (!presenting || fab_rx_tready === 1'b1) begin
      s = '{default: 0};
      // a frame queued at this edge waits for the next one, whatever the process order
      if (slots.size() == 0 && egress_q.size() != 0 && egress_q[0].push_cycle < tb_cycle && !pause) begin
        expand(egress_q.pop_front());
      end
      if (slots.size() != 0) s = slots.pop_front();
      presenting                <= s.valid;
      fab_rx_tvalid             <= s.valid;
      fab_rx_tdata              <= s.valid ? s.data : {rng.next32(), rng.next32()};
      fab_rx_tkeep              <= s.valid ? s.keep : rng.next8();
      fab_rx_tlast              <= s.valid ? s.last : rng.chance(50);
      fab_rx_tuser.sof          <= s.valid ? s.sof : rng.chance(50);
      fab_rx_tuser.err          <= s.valid ? s.err : rng.chance(50);
      fab_rx_tuser.cls          <= kt_class_e'(rng.below(4));
      if (s.valid && s.first) begin
        fab_rx_tuser.ts         <= s.ts_rel ? time_next - s.ts : s.ts;
        fab_rx_tuser.link_delay <= s.link_delay;
        fab_rx_tuser.asym       <= s.asym;
      end else begin
        fab_rx_tuser.ts         <= {rng.next32(), rng.next32()};
        fab_rx_tuser.link_delay <= 40'({rng.next32(), rng.next32()});
        fab_rx_tuser.asym       <= rng.next32();
      end
    end
  end

endmodule
