// ============================================================================
// tb_frame_pkg.sv : frame writer and header verdict model
// ============================================================================
package tb_frame_pkg;

  import kt_pkg::*;

  typedef byte unsigned bytes_t[$];

  // ==========================================================================
  // Field values
  // ==========================================================================
  localparam bit [15:0] ETH_VLAN     = 16'h8100;
  localparam bit [15:0] ETH_QINQ     = 16'h88A8;
  localparam bit [15:0] ETH_PTP      = 16'h88F7;
  localparam bit [15:0] ETH_IPV4     = 16'h0800;
  localparam bit [15:0] ETH_IPV6     = 16'h86DD;
  localparam bit [ 7:0] PROTO_UDP    = 8'd17;
  localparam bit [15:0] PORT_EVENT   = 16'd319;
  localparam bit [15:0] PORT_GENERAL = 16'd320;
  localparam int PTP_HEADER_LEN      = 34;
  localparam int PTP_SYNC_LEN        = 44;

  // ==========================================================================
  // Frame description
  // ==========================================================================
  typedef struct {
    int        tags;
    bit [15:0] tpid[3];
    bit [15:0] ethertype;
    bit [7:0]  ip_first;    // IPv4 version and IHL, or IPv6 version and class
    bit [15:0] ip_frag;     // IPv4 flags and fragment offset
    bit [7:0]  ip_proto;    // IPv4 protocol or IPv6 next header
    bit [15:0] udp_src;
    bit [15:0] udp_dst;
    bit [7:0]  ptp_first;   // transportSpecific and messageType
    bit [7:0]  ptp_second;  // minorVersionPTP and versionPTP
    int        payload;     // bytes after the Ethernet, IP and UDP headers
    int        length;      // cut or padded to this length when above 0
  } spec_t;

  // What the parser must report for one frame
  typedef struct {
    bit        ptp;
    bit [3:0]  msg_type;
    kt_encap_e encap;
    int        vlans;
    int        corr_offset;
    int        csum_offset;
    int        beat;
  } verdict_t;

  // ==========================================================================
  // Frame writer
  // ==========================================================================
  function automatic bit [15:0] random_tpid();
    return ($urandom_range(1) == 0) ? ETH_VLAN : ETH_QINQ;
  endfunction

  // A well-formed PTP frame of the given encapsulation
  function automatic spec_t ptp_spec(input kt_encap_e encap, input int tags, input bit [3:0] msg);
    spec_t spec;
    spec.tags = tags;
    foreach (spec.tpid[i]) spec.tpid[i] = random_tpid();
    unique case (encap)
      KT_ENCAP_IPV4: spec.ethertype = ETH_IPV4;
      KT_ENCAP_IPV6: spec.ethertype = ETH_IPV6;
      default:       spec.ethertype = ETH_PTP;
    endcase
    spec.ip_first   = (encap == KT_ENCAP_IPV6) ? {4'h6, 4'($urandom())} : 8'h45;
    spec.ip_frag    = ($urandom_range(1) == 0) ? 16'h4000 : 16'h0000;
    spec.ip_proto   = PROTO_UDP;
    spec.udp_src    = 16'($urandom());
    spec.udp_dst    = (msg < 4'h8) ? PORT_EVENT : PORT_GENERAL;
    spec.ptp_first  = {4'($urandom()), msg};
    spec.ptp_second = {4'($urandom()), 4'd2};
    spec.payload    = PTP_SYNC_LEN;
    spec.length     = 0;
    return spec;
  endfunction

  function automatic void put16(ref bytes_t frame, input bit [15:0] value);
    frame.push_back(value[15:8]);
    frame.push_back(value[7:0]);
  endfunction

  function automatic void put_random(ref bytes_t frame, input int count);
    repeat (count) frame.push_back(8'($urandom()));
  endfunction

  function automatic bytes_t write_frame(input spec_t spec);
    bytes_t frame;
    bit     udp;
    int     ihl_bytes;

    // Addresses and tags
    put_random(frame, 12);
    for (int i = 0; i < spec.tags; i++) begin
      put16(frame, spec.tpid[i]);
      put16(frame, 16'($urandom()));
    end
    put16(frame, spec.ethertype);

    // IP header
    udp = 1'b0;
    if (spec.ethertype == ETH_IPV4) begin
      udp       = 1'b1;
      ihl_bytes = (spec.ip_first[3:0] > 4'd5) ? 4 * int'(spec.ip_first[3:0]) : 20;
      frame.push_back(spec.ip_first);
      frame.push_back(8'($urandom()));
      put16(frame, 16'(ihl_bytes + 8 + spec.payload));
      put16(frame, 16'($urandom()));
      put16(frame, spec.ip_frag);
      frame.push_back(8'($urandom_range(1, 255)));
      frame.push_back(spec.ip_proto);
      put_random(frame, 2 + 8 + ihl_bytes - 20);
    end else if (spec.ethertype == ETH_IPV6) begin
      udp = 1'b1;
      frame.push_back(spec.ip_first);
      put_random(frame, 3);
      put16(frame, 16'(8 + spec.payload));
      frame.push_back(spec.ip_proto);
      frame.push_back(8'($urandom_range(1, 255)));
      put_random(frame, 32);
    end

    // UDP header
    if (udp) begin
      put16(frame, spec.udp_src);
      put16(frame, spec.udp_dst);
      put16(frame, 16'(8 + spec.payload));
      put16(frame, 16'($urandom()));
    end

    // PTP header and body, or any payload
    if (udp || (spec.ethertype == ETH_PTP)) begin
      frame.push_back(spec.ptp_first);
      frame.push_back(spec.ptp_second);
      put16(frame, 16'(spec.payload));
      put_random(frame, spec.payload - 4);
    end else begin
      put_random(frame, spec.payload);
    end

    // Length
    if (spec.length > 0) begin
      while (frame.size() > spec.length) void'(frame.pop_back());
      put_random(frame, spec.length - frame.size());
    end
    return frame;
  endfunction

  // ==========================================================================
  // Verdict model
  // ==========================================================================
  // Fields are read by frame offset in header order. A frame is decided at
  // the beat of the first byte that rules PTP out, at the messageType beat,
  // or at its last beat if a byte that is needed is missing.
  function automatic verdict_t not_ptp_at(input int offset);
    verdict_t verdict;
    verdict.ptp         = 1'b0;
    verdict.msg_type    = '0;
    verdict.encap       = KT_ENCAP_NONE;
    verdict.vlans       = 0;
    verdict.corr_offset = 0;
    verdict.csum_offset = 0;
    verdict.beat        = offset / 8;
    return verdict;
  endfunction

  function automatic verdict_t model_verdict(input bytes_t frame);
    int               length;
    verdict_t         at_end;
    verdict_t         verdict;
    int               type_at;
    int               tags;
    int               header;
    int               udp;
    int               ptp_at;
    bit        [15:0] ethertype;
    bit        [15:0] port;
    kt_encap_e        encap;

    length  = frame.size();
    at_end  = not_ptp_at(length - 1);
    type_at = 12;
    tags    = 0;
    udp     = 0;

    // EtherType behind up to two tags
    forever begin
      if (type_at + 1 >= length) return at_end;
      ethertype = {frame[type_at], frame[type_at+1]};
      if ((ethertype != ETH_VLAN) && (ethertype != ETH_QINQ)) break;
      if (tags == 2) return not_ptp_at(type_at);
      tags++;
      type_at += 4;
    end
    header = type_at + 2;

    // Network header
    if (ethertype == ETH_PTP) begin
      encap  = KT_ENCAP_L2;
      ptp_at = header;
    end else if (ethertype == ETH_IPV4) begin
      encap = KT_ENCAP_IPV4;
      if (header >= length) return at_end;
      if (frame[header] != 8'h45) return not_ptp_at(header);
      if (header + 7 >= length) return at_end;
      if ((frame[header+6][5:0] != 0) || (frame[header+7] != 0)) return not_ptp_at(header + 6);
      if (header + 9 >= length) return at_end;
      if (frame[header+9] != PROTO_UDP) return not_ptp_at(header + 9);
      udp = header + 20;
    end else if (ethertype == ETH_IPV6) begin
      encap = KT_ENCAP_IPV6;
      if (header >= length) return at_end;
      if (frame[header][7:4] != 4'h6) return not_ptp_at(header);
      if (header + 6 >= length) return at_end;
      if (frame[header+6] != PROTO_UDP) return not_ptp_at(header + 6);
      udp = header + 40;
    end else begin
      return not_ptp_at(type_at);
    end

    // UDP destination port
    if (udp != 0) begin
      if (udp + 3 >= length) return at_end;
      port = {frame[udp+2], frame[udp+3]};
      if ((port != PORT_EVENT) && (port != PORT_GENERAL)) return not_ptp_at(udp + 2);
      ptp_at = udp + 8;
    end

    // messageType and versionPTP
    if (ptp_at + 1 >= length) return at_end;
    if (frame[ptp_at+1][3:0] != 4'd2) return not_ptp_at(ptp_at);

    verdict             = not_ptp_at(ptp_at);
    verdict.ptp         = 1'b1;
    verdict.msg_type    = frame[ptp_at][3:0];
    verdict.encap       = encap;
    verdict.vlans       = tags;
    verdict.corr_offset = ptp_at + 8;
    verdict.csum_offset = (udp != 0) ? udp + 6 : 0;
    return verdict;
  endfunction

  function automatic string verdict_text(input verdict_t verdict);
    return $sformatf(
        "ptp %0d msg %h encap %0d vlans %0d corr %0d csum %0d beat %0d",
        verdict.ptp,
        verdict.msg_type,
        verdict.encap,
        verdict.vlans,
        verdict.corr_offset,
        verdict.csum_offset,
        verdict.beat
    );
  endfunction

  // ==========================================================================
  // Beats
  // ==========================================================================
  function automatic int beat_count(input bytes_t frame);
    return (frame.size() + 7) / 8;
  endfunction

  // Lanes past the end of the frame have keep low and carry the bytes of
  // ghost, the frame before it was cut, or random bytes past its end
  function automatic kt_beat_t frame_beat(input bytes_t frame, input int index,
                                          input bytes_t ghost);
    kt_beat_t beat;
    int       offset;
    beat.valid = 1'b1;
    beat.sof   = (index == 0);
    beat.last  = (index == beat_count(frame) - 1);
    beat.err   = 1'b0;
    for (int lane = 0; lane < KT_KEEP_W; lane++) begin
      offset = 8 * index + lane;
      if (offset < frame.size()) begin
        beat.data[8*lane+:8] = frame[offset];
        beat.keep[lane]      = 1'b1;
      end else begin
        beat.data[8*lane+:8] = (offset < ghost.size()) ? ghost[offset] : 8'($urandom());
        beat.keep[lane]      = 1'b0;
      end
    end
    return beat;
  endfunction

  // An idle cycle with random contents
  function automatic kt_beat_t idle_beat();
    kt_beat_t beat;
    beat       = '0;
    beat.sof   = 1'($urandom());
    beat.last  = 1'($urandom());
    beat.err   = 1'($urandom());
    beat.keep  = KT_KEEP_W'($urandom());
    beat.data  = {$urandom(), $urandom()};
    beat.valid = 1'b0;
    return beat;
  endfunction

endpackage
