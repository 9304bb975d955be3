// ============================================================================
// tb_frame.svh : frames, header parser and frame builders
// ============================================================================

// ============================================================================
// Frame with its sideband and shaping
// ============================================================================
class tb_frame;
  byte unsigned    data[$];

  // sideband toward the block
  longint unsigned ts;
  bit              ts_rel;        // ts taken as presentation time minus ts_back
  longint unsigned ts_back;
  bit [39:0]       link_delay;
  bit [31:0]       asym;
  bit              err;           // FCS error from the MAC, stomp request from the fabric
  bit              sideband_set;  // link delay and asymmetry chosen by the test
  longint unsigned push_cycle;    // cycle in which the frame was queued

  // shaping
  int              idle_before;
  int              stray_before;  // beats without sof ahead of the frame
  int              gap_at;        // idle cycles before this beat index, -1 none
  int              gap_len;
  int              sof_at;        // sof also set on this beat index, -1 none
  int              gap_percent;   // random idle cycles inside the frame

  function new();
    gap_at  = -1;
    gap_len = 1;
    sof_at  = -1;
    ts_rel  = 1'b1;
    ts_back = 64'd0;
  endfunction

  function int len();
    return data.size();
  endfunction

  function int beats();
    return (data.size() + 7) / 8;
  endfunction
endclass

// ============================================================================
// Parser, after the recognition rules of the specification
// ============================================================================
localparam int ENC_L2   = 0;
localparam int ENC_IPV4 = 1;
localparam int ENC_IPV6 = 2;
localparam int ENC_NONE = 3;

typedef struct {
  bit ptp;
  int msg;
  int encap;
  int vlans;
  int p;          // PTP header, -1 when not PTP
  int csum_off;   // UDP checksum, -1 when none
  int u;          // UDP header, -1 when none
  int h;          // network header
} tb_parse_t;

function automatic int unsigned get16(input byte unsigned d[$], input int i);
  if (i + 1 >= d.size()) return 32'hFFFF_FFFF;
  return {16'd0, d[i], d[i+1]};
endfunction

function automatic bit has(input byte unsigned d[$], input int i);
  return i < d.size();
endfunction

function automatic tb_parse_t tb_parse(input byte unsigned d[$]);
  /* verilator no_inline_task */
  tb_parse_t   ps;
  int          v;
  int          h;
  int unsigned et;
  ps.ptp      = 1'b0;
  ps.msg      = 0;
  ps.encap    = ENC_NONE;
  ps.vlans    = 0;
  ps.p        = -1;
  ps.csum_off = -1;
  ps.u        = -1;
  ps.h        = -1;

  // VLAN tags
  v = 0;
  while (v < 3 && (get16(d, 12 + 4 * v) == 32'h8100 || get16(d, 12 + 4 * v) == 32'h88A8)) begin
    v++;
  end
  if (v == 3) return ps;
  ps.vlans = v;
  h        = 14 + 4 * v;
  ps.h     = h;
  et       = get16(d, 12 + 4 * v);

  // Network and transport
  if (et == 32'h88F7) begin
    ps.encap = ENC_L2;
    ps.p     = h;
  end else if (et == 32'h0800) begin
    if (!has(d, h + 9)) return ps;
    if (d[h] != 8'h45 || (get16(d, h + 6) & 32'h3FFF) != 0 || d[h+9] != 8'd17) return ps;
    ps.encap = ENC_IPV4;
    ps.u     = h + 20;
  end else if (et == 32'h86DD) begin
    if (!has(d, h + 6)) return ps;
    if (d[h][7:4] != 4'h6 || d[h+6] != 8'd17) return ps;
    ps.encap = ENC_IPV6;
    ps.u     = h + 40;
  end else begin
    return ps;
  end
  if (ps.u >= 0) begin
    if (get16(d, ps.u + 2) != 32'd319 && get16(d, ps.u + 2) != 32'd320) begin
      ps.encap = ENC_NONE;
      ps.u     = -1;
      return ps;
    end
    ps.p        = ps.u + 8;
    ps.csum_off = ps.u + 6;
  end

  // PTP version
  if (!has(d, ps.p + 1) || d[ps.p+1][3:0] != 4'd2) begin
    ps.encap    = ENC_NONE;
    ps.p        = -1;
    ps.u        = -1;
    ps.csum_off = -1;
    return ps;
  end
  ps.ptp = 1'b1;
  ps.msg = int'(d[ps.p][3:0]);
  return ps;
endfunction

// Class toward the fabric (ingress class table)
function automatic int tb_ingress_class(input tb_parse_t ps, input int mode);
  /* verilator no_inline_task */
  if (!ps.ptp) return int'(KT_CLASS_DATA);
  case (ps.msg)
    0, 1:              return int'(KT_CLASS_EVENT);
    2, 3:              return (mode == 2) ? int'(KT_CLASS_CPU) : int'(KT_CLASS_EVENT);
    'hA:               return (mode == 2) ? int'(KT_CLASS_CPU) : int'(KT_CLASS_GENERAL);
    8, 9, 'hB, 'hC, 'hD: return int'(KT_CLASS_GENERAL);
    default:           return int'(KT_CLASS_DATA);
  endcase
endfunction

// Non-bypass cell of the delta table
function automatic bit tb_corrected(input tb_parse_t ps, input int mode);
  /* verilator no_inline_task */
  if (!ps.ptp) return 1'b0;
  if (mode == 1) return ps.msg <= 3;
  if (mode == 2) return ps.msg == 0;
  return 1'b0;
endfunction

// ============================================================================
// One's-complement arithmetic
// ============================================================================
function automatic logic [15:0] oc_add(input logic [15:0] a, input logic [15:0] b);
  logic [16:0] s;
  s = {1'b0, a} + {1'b0, b};
  return s[15:0] + {15'd0, s[16]};
endfunction

// Sum of the pseudo-header and the datagram, checksum field taken as zero
function automatic logic [15:0] tb_udp_sum(input byte unsigned d[$], input tb_parse_t ps);
  /* verilator no_inline_task */
  logic [15:0] s;
  int          ulen;
  int          last;
  s = 16'd0;
  if (ps.u < 0) return s;
  ulen = int'(get16(d, ps.u + 4));
  if (ps.encap == ENC_IPV4) begin
    for (int i = 12; i < 20; i += 2) s = oc_add(s, 16'(get16(d, ps.h + i)));
  end else begin
    for (int i = 8; i < 40; i += 2) s = oc_add(s, 16'(get16(d, ps.h + i)));
  end
  s    = oc_add(s, 16'd17);
  s    = oc_add(s, 16'(ulen));
  last = ps.u + ulen;
  if (last > d.size()) last = d.size();
  for (int i = ps.u; i < last; i += 2) begin
    if (i == ps.csum_off) continue;
    s = oc_add(s, {d[i], (i + 1 < last) ? d[i+1] : 8'd0});
  end
  return s;
endfunction

function automatic logic [15:0] tb_udp_csum(input byte unsigned d[$], input tb_parse_t ps);
  /* verilator no_inline_task */
  logic [15:0] c;
  c = ~tb_udp_sum(d, ps);
  return (c == 16'h0000) ? 16'hFFFF : c;
endfunction

function automatic void put16(input tb_frame f, input int i, input logic [15:0] v);
  f.data[i]   = v[15:8];
  f.data[i+1] = v[7:0];
endfunction

function automatic longint unsigned get64(input byte unsigned d[$], input int i);
  longint unsigned v;
  v = 64'd0;
  for (int k = 0; k < 8; k++) v = {v[55:0], d[i+k]};
  return v;
endfunction

function automatic void put64(input tb_frame f, input int i, input longint unsigned v);
  for (int k = 0; k < 8; k++) f.data[i+k] = v[63-8*k-:8];
endfunction

// ============================================================================
// Builders
// ============================================================================
localparam int CS_GOOD = 0;
localparam int CS_BAD  = 1;
localparam int CS_ZERO = 2;

typedef struct {
  int              encap;      // ENC_L2, ENC_IPV4 or ENC_IPV6
  int              vlans;
  int              qinq_mask;  // bit i set: tag i carries TPID 0x88A8
  int              msg;
  longint unsigned corr;
  int              version;
  int              port;
  int              csum;       // CS_GOOD, CS_BAD or CS_ZERO
  int              extra;      // bytes after the PTP message
  int              pad_to;     // frame padded with zeros up to this length
} ptp_spec_t;

function automatic int ptp_msg_len(input int msg);
  case (msg)
    2, 3, 9, 'hA: return 54;
    'hB:          return 64;
    'hD:          return 54;
    default:      return 44;
  endcase
endfunction

function automatic ptp_spec_t ptp_default(input int encap, input int vlans, input int msg);
  ptp_spec_t s;
  s.encap     = encap;
  s.vlans     = vlans;
  s.qinq_mask = 0;
  s.msg       = msg;
  s.corr      = 64'd0;
  s.version   = 2;
  s.port      = (msg < 4) ? 319 : 320;
  s.csum      = CS_GOOD;
  s.extra     = 0;
  s.pad_to    = 0;
  return s;
endfunction

function automatic void push_bytes(input tb_frame f, input tb_rng rng, input int n);
  for (int i = 0; i < n; i++) f.data.push_back(rng.next8());
endfunction

function automatic void push16(input tb_frame f, input logic [15:0] v);
  f.data.push_back(v[15:8]);
  f.data.push_back(v[7:0]);
endfunction

// Ethernet header with tags, up to and including the EtherType
function automatic void push_eth(input tb_frame f, input tb_rng rng, input int vlans,
                                 input int qinq_mask, input logic [15:0] ethertype);
  push_bytes(f, rng, 12);
  f.data[0] = f.data[0] & 8'hFE;
  for (int t = 0; t < vlans; t++) begin
    push16(f, qinq_mask[t] ? 16'h88A8 : 16'h8100);
    push16(f, 16'(rng.next32()));
  end
  push16(f, ethertype);
endfunction

// Builders live in a class so that the simulator compiles each of them once
class tb_gen;
  static function tb_frame ptp(input tb_rng rng, input ptp_spec_t s);
    tb_frame     f;
    tb_parse_t   ps;
    int          mlen;
    int          ulen;
    int          h;
    int          u;
    logic [15:0] hc;
    logic [15:0] c;
    f    = new();
    mlen = ptp_msg_len(s.msg);
    ulen = 8 + mlen + s.extra;

    // Ethernet, IP and UDP
    case (s.encap)
      ENC_L2: push_eth(f, rng, s.vlans, s.qinq_mask, 16'h88F7);
      ENC_IPV4: begin
        push_eth(f, rng, s.vlans, s.qinq_mask, 16'h0800);
        h = f.data.size();
        f.data.push_back(8'h45);
        f.data.push_back(8'h00);
        push16(f, 16'(20 + ulen));
        push16(f, 16'(rng.next32()));
        push16(f, rng.chance(50) ? 16'h4000 : 16'h0000);
        f.data.push_back(8'(rng.range(1, 128)));
        f.data.push_back(8'd17);
        push16(f, 16'd0);
        push_bytes(f, rng, 8);
        hc = 16'd0;
        for (int i = 0; i < 20; i += 2) hc = oc_add(hc, {f.data[h+i], f.data[h+i+1]});
        put16(f, h + 10, ~hc);
      end
      default: begin
        push_eth(f, rng, s.vlans, s.qinq_mask, 16'h86DD);
        f.data.push_back(8'h60 | 8'(rng.below(16)));
        push_bytes(f, rng, 3);
        push16(f, 16'(ulen));
        f.data.push_back(8'd17);
        f.data.push_back(8'(rng.range(1, 128)));
        push_bytes(f, rng, 32);
      end
    endcase
    if (s.encap != ENC_L2) begin
      u = f.data.size();
      push16(f, rng.chance(50) ? 16'(s.port) : 16'(49152 + rng.below(16384)));
      push16(f, 16'(s.port));
      push16(f, 16'(ulen));
      push16(f, 16'd0);
    end

    // PTP message
    f.data.push_back(8'(rng.chance(25) ? rng.below(16) << 4 : 0) | 8'(s.msg & 15));
    f.data.push_back(8'(rng.chance(25) ? rng.below(16) << 4 : 0) | 8'(s.version & 15));
    push16(f, 16'(mlen));
    push_bytes(f, rng, 4);
    for (int k = 0; k < 8; k++) f.data.push_back(s.corr[63-8*k-:8]);
    push_bytes(f, rng, 4);
    // signaling carries no TLV and management a NULL_MANAGEMENT GET, so that decoders accept them
    for (int i = 20; i < mlen; i++) f.data.push_back((s.msg >= 'hC) ? 8'd0 : rng.next8());
    if (s.msg == 'hD) begin
      f.data[f.data.size()-5] = 8'h01;
      f.data[f.data.size()-3] = 8'h02;
    end
    push_bytes(f, rng, s.extra);
    while (f.data.size() < s.pad_to) f.data.push_back(8'd0);

    // UDP checksum
    if (s.encap != ENC_L2) begin
      ps = tb_parse(f.data);
      c  = tb_udp_csum(f.data, ps);
      if (s.csum == CS_ZERO && s.encap == ENC_IPV4) begin
        c = 16'd0;
      end else if (s.csum == CS_BAD) begin
        c = oc_add(c, 16'(rng.range(1, 16'hFFFD)));
        if (c == 16'h0000 || c == 16'hFFFF || c == tb_udp_csum(f.data, ps)) c = c ^ 16'h0101;
      end
      put16(f, u + 6, c);
    end
    return f;
  endfunction

  static function tb_frame ptp_random(input tb_rng rng, input int msg, input longint unsigned corr);
    ptp_spec_t s;
    s           = ptp_default(rng.range(0, 2), rng.range(0, 2), msg);
    s.qinq_mask = rng.range(0, 3);
    s.corr      = corr;
    s.extra     = rng.chance(20) ? rng.range(1, 40) : 0;
    s.pad_to    = rng.chance(20) ? rng.range(60, 200) : 0;
    return ptp(rng, s);
  endfunction

  static function tb_frame data(input tb_rng rng, input int len);
    tb_frame     f;
    ptp_spec_t   s;
    int          kind;
    logic [15:0] ethertypes[5] = '{16'h0806, 16'h88B5, 16'h1234, 16'h8847, 16'h0600};
    kind = rng.range(0, 11);
    s    = ptp_default(rng.range(0, 2), rng.range(0, 2), rng.range(0, 3));
    case (kind)
      0: begin
        s.encap   = ENC_L2;
        s.version = 1;
        f         = ptp(rng, s);
      end
      1: begin
        s.encap = ENC_IPV4;
        s.port  = rng.chance(50) ? 318 : 321;
        f       = ptp(rng, s);
      end
      2: begin
        s.encap = ENC_IPV4;
        f       = ptp(rng, s);
        f.data[14+4*s.vlans+6] = f.data[14+4*s.vlans+6] | (rng.chance(50) ? 8'h20 : 8'h01);
      end
      3: begin
        s.encap = ENC_IPV4;
        f       = ptp(rng, s);
        f.data[14+4*s.vlans] = 8'h46;
      end
      4: begin
        s.encap = ENC_IPV6;
        f       = ptp(rng, s);
        f.data[14+4*s.vlans+6] = 8'd6;
      end
      5: begin
        // three tags ahead of a PTP EtherType
        s.encap = ENC_L2;
        s.vlans = 2;
        f       = ptp(rng, s);
        f.data.insert(12, 8'h00);
        f.data.insert(12, 8'h01);
        f.data.insert(12, 8'h00);
        f.data.insert(12, 8'h81);
      end
      6: begin
        s.encap = ENC_IPV4;
        f       = ptp(rng, s);
        f.data[14+4*s.vlans+9] = 8'd6;
      end
      7: begin
        s.encap = ENC_IPV6;
        f       = ptp(rng, s);
        f.data[14+4*s.vlans] = 8'h40 | (f.data[14+4*s.vlans] & 8'h0F);
      end
      default: begin
        f = new();
        push_eth(f, rng, rng.range(0, 2), rng.range(0, 3), ethertypes[rng.below(5)]);
      end
    endcase
    if (len > 0) begin
      while (f.data.size() < len) f.data.push_back(rng.next8());
      while (f.data.size() > len) void'(f.data.pop_back());
    end
    // any truncation that still parses as PTP is turned into a plain EtherType
    if (tb_parse(f.data).ptp) begin
      if (f.data.size() >= 14) begin
        f.data[12] = 8'h08;
        f.data[13] = 8'h06;
      end
    end
    return f;
  endfunction

  static function tb_frame raw(input tb_rng rng, input int len);
    tb_frame f;
    f = new();
    push_bytes(f, rng, len);
    if (len >= 14) begin
      f.data[12] = 8'h08;
      f.data[13] = 8'h06;
    end
    return f;
  endfunction

endclass

function automatic tb_frame build_ptp(input tb_rng rng, input ptp_spec_t s);
  return tb_gen::ptp(rng, s);
endfunction

function automatic tb_frame build_ptp_random(input tb_rng rng, input int msg, input longint unsigned corr);
  return tb_gen::ptp_random(rng, msg, corr);
endfunction

function automatic tb_frame build_data(input tb_rng rng, input int len);
  return tb_gen::data(rng, len);
endfunction

function automatic tb_frame build_raw(input tb_rng rng, input int len);
  return tb_gen::raw(rng, len);
endfunction


// Random PTP frame of any of the nine encapsulations

// Frames that are not PTP, near misses of the recognition rules among them

// Frame of any length made of random bytes under a plain EtherType

// Sets the two bytes at off inside the UDP payload so that the checksum after
// an edit to new_corr sums to zero, then refreshes the checksum for the old value
function automatic void tune_zero_csum(input tb_frame f, input int off,
                                       input longint unsigned new_corr);
  /* verilator no_inline_task */
  tb_parse_t       ps;
  longint unsigned old_corr;
  logic [15:0]     s;
  ps       = tb_parse(f.data);
  old_corr = get64(f.data, ps.p + 8);
  put16(f, off, 16'd0);
  put64(f, ps.p + 8, new_corr);
  s = tb_udp_sum(f.data, ps);
  put16(f, off, ~s);
  put64(f, ps.p + 8, old_corr);
  put16(f, ps.csum_off, tb_udp_csum(f.data, ps));
endfunction
