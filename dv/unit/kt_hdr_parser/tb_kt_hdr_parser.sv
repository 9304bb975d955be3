// ============================================================================
// tb_kt_hdr_parser.sv : header parser unit testbench
// ============================================================================
module tb_kt_hdr_parser;

  import kt_pkg::*;
  import tb_frame_pkg::*;

  localparam int    RESET_CYCLES    = 4;
  localparam int    RANDOM_FRAMES   = 3000;
  localparam int    WATCHDOG_CYCLES = 400000;
  localparam string TB_NAME         = "tb_kt_hdr_parser";

  typedef struct {
    int       cycle;
    verdict_t verdict;
    int       frame;
    bit       at_last;
  } expect_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                         clk_i;
  logic                         rst_ni;
  kt_beat_t                     beat;
  logic                         verdict_valid;
  kt_parse_t                    verdict;
  logic      [KT_BEATIDX_W-1:0] verdict_beat;

  `include "tb_unit.svh"

  kt_hdr_parser u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_i         (beat),
      .verdict_valid_o(verdict_valid),
      .verdict_o      (verdict),
      .verdict_beat_o (verdict_beat)
  );

  // ==========================================================================
  // Stimulus and expectations
  // ==========================================================================
  kt_beat_t    stimulus     [ $];
  expect_t     expected     [ $];
  int          frames;

  // Verdict kinds seen, for the end-of-run completeness check
  int          seen_ptp     [ 3] [3];
  int          seen_msg     [16];
  int          seen_not_ptp;
  int          seen_at_last;

  // Queue one frame; idle_pct is the chance of an idle cycle before each beat
  function automatic void send(input bytes_t frame, input int idle_pct, input bytes_t ghost = {});
    verdict_t model;
    int       beats;
    model = model_verdict(frame);
    beats = beat_count(frame);
    for (int index = 0; index < beats; index++) begin
      while ($urandom_range(99) < idle_pct) stimulus.push_back(idle_beat());
      if (index == model.beat) begin
        expected.push_back('{cycle: stimulus.size() + 1, verdict: model, frame: frames,
                           at_last: (index == beats - 1)});
      end
      stimulus.push_back(frame_beat(frame, index, ghost));
    end
    frames++;
  endfunction

  function automatic void send_spec(input spec_t spec, input int idle_pct);
    send(write_frame(spec), idle_pct);
  endfunction

  function automatic void gap(input int cycles);
    repeat (cycles) stimulus.push_back(idle_beat());
  endfunction

  // ==========================================================================
  // Directed frames
  // ==========================================================================
  localparam kt_encap_e ENCAPS[3] = '{KT_ENCAP_L2, KT_ENCAP_IPV4, KT_ENCAP_IPV6};

  // Every encapsulation, tag count and TPID order, every messageType,
  // back to back
  function automatic void directed_encaps();
    spec_t spec;
    foreach (ENCAPS[e]) begin
      for (int tags = 0; tags <= 2; tags++) begin
        for (int order = 0; order < (1 << tags); order++) begin
          for (int msg = 0; msg < 16; msg++) begin
            spec = ptp_spec(ENCAPS[e], tags, 4'(msg));
            for (int i = 0; i < tags; i++) spec.tpid[i] = order[i] ? ETH_QINQ : ETH_VLAN;
            send_spec(spec, 0);
          end
        end
      end
    end
  endfunction

  // versionPTP other than 2
  function automatic void directed_versions();
    spec_t spec;
    foreach (ENCAPS[e]) begin
      for (int tags = 0; tags <= 2; tags++) begin
        for (int version = 0; version < 16; version++) begin
          if (version == 2) continue;
          spec            = ptp_spec(ENCAPS[e], tags, 4'($urandom()));
          spec.ptp_second = {4'($urandom()), 4'(version)};
          send_spec(spec, 10);
        end
      end
    end
  endfunction

  // IPv4 options, version, fragments, reserved flag and protocol
  function automatic void directed_ipv4();
    localparam bit [7:0] FIRSTS[6] = '{8'h46, 8'h4F, 8'h44, 8'h55, 8'h65, 8'h05};
    localparam bit [15:0] FRAGS[7] = '{
        16'h2000,
        16'h0001,
        16'h1FFF,
        16'h00B9,
        16'h6000,
        16'h8000,
        16'hC000
    };
    localparam bit [7:0] PROTOS[5] = '{8'd6, 8'd0, 8'd16, 8'd18, 8'd145};
    spec_t spec;
    for (int tags = 0; tags <= 2; tags++) begin
      foreach (FIRSTS[i]) begin
        spec          = ptp_spec(KT_ENCAP_IPV4, tags, 4'h0);
        spec.ip_first = FIRSTS[i];
        send_spec(spec, 10);
      end
      foreach (FRAGS[i]) begin
        spec         = ptp_spec(KT_ENCAP_IPV4, tags, 4'h1);
        spec.ip_frag = FRAGS[i];
        send_spec(spec, 10);
      end
      foreach (PROTOS[i]) begin
        spec          = ptp_spec(KT_ENCAP_IPV4, tags, 4'h0);
        spec.ip_proto = PROTOS[i];
        send_spec(spec, 10);
      end
    end
  endfunction

  // IPv6 next header, version and traffic class
  function automatic void directed_ipv6();
    localparam bit [7:0] NEXTS[8] = '{8'd0, 8'd6, 8'd43, 8'd44, 8'd60, 8'd16, 8'd18, 8'd58};
    localparam bit [7:0] FIRSTS[5] = '{8'h40, 8'h70, 8'hE6, 8'h6F, 8'h60};
    spec_t spec;
    for (int tags = 0; tags <= 2; tags++) begin
      foreach (NEXTS[i]) begin
        spec          = ptp_spec(KT_ENCAP_IPV6, tags, 4'h0);
        spec.ip_proto = NEXTS[i];
        send_spec(spec, 10);
      end
      foreach (FIRSTS[i]) begin
        spec          = ptp_spec(KT_ENCAP_IPV6, tags, 4'h1);
        spec.ip_first = FIRSTS[i];
        send_spec(spec, 10);
      end
    end
  endfunction

  // UDP ports, including 319 and 320 as source or byte-swapped
  function automatic void directed_ports();
    localparam bit [15:0] PORTS[8] = '{
        16'd318,
        16'd321,
        16'd0,
        16'h3F01,
        16'h4001,
        16'h0140,
        16'h013F,
        16'd1319
    };
    spec_t spec;
    for (int e = 1; e <= 2; e++) begin
      for (int tags = 0; tags <= 2; tags++) begin
        foreach (PORTS[i]) begin
          spec         = ptp_spec(ENCAPS[e], tags, 4'($urandom()));
          spec.udp_dst = PORTS[i];
          send_spec(spec, 10);
        end
        spec         = ptp_spec(ENCAPS[e], tags, 4'h0);
        spec.udp_src = 16'd319;
        spec.udp_dst = 16'd5000;
        send_spec(spec, 10);
      end
    end
  endfunction

  // Other EtherTypes after each tag count, and a third tag
  function automatic void directed_ethertypes();
    localparam bit [15:0] TYPES[12] = '{
        16'h0806,
        16'h88CC,
        16'h8847,
        16'h88F8,
        16'h88F6,
        16'h0801,
        16'h86DC,
        16'h9100,
        16'h8200,
        16'h0000,
        16'hFFFF,
        16'hF788
    };
    spec_t spec;
    for (int tags = 0; tags <= 2; tags++) begin
      foreach (TYPES[i]) begin
        spec           = ptp_spec(KT_ENCAP_L2, tags, 4'h0);
        spec.ethertype = TYPES[i];
        send_spec(spec, 10);
      end
    end
    foreach (ENCAPS[e]) begin
      for (int order = 0; order < 8; order++) begin
        spec = ptp_spec(ENCAPS[e], 3, 4'h0);
        spec.tpid = '{
            order[0] ? ETH_QINQ : ETH_VLAN,
            order[1] ? ETH_QINQ : ETH_VLAN,
            order[2] ? ETH_QINQ : ETH_VLAN
        };
        send_spec(spec, 10);
      end
    end
  endfunction

  // Every length up to two beats past the correctionField, so the frame
  // ends at every beat and lane before and after the messageType. The
  // lanes past the cut still hold the rest of the PTP frame.
  function automatic void directed_runts();
    bytes_t whole;
    bytes_t cut;
    int     limit;
    foreach (ENCAPS[e]) begin
      for (int tags = 0; tags <= 2; tags++) begin
        limit = model_verdict(write_frame(ptp_spec(ENCAPS[e], tags, 4'h0))).corr_offset + 16;
        for (int length = 1; length <= limit; length++) begin
          whole = write_frame(ptp_spec(ENCAPS[e], tags, 4'($urandom())));
          cut   = whole[0:length-1];
          send(cut, (length % 3 == 0) ? 0 : 25, whole);
        end
      end
    end
  endfunction

  // Frames long enough to saturate the beat index
  function automatic void directed_long();
    spec_t spec;
    for (int i = 0; i < 12; i++) begin
      spec         = ptp_spec(ENCAPS[i%3], i % 3, 4'(i));
      spec.payload = $urandom_range(100, 1400);
      send_spec(spec, (i < 6) ? 0 : 15);
      if (i % 4 == 0) begin
        spec           = ptp_spec(KT_ENCAP_L2, 0, 4'h0);
        spec.ethertype = 16'h0806;
        spec.payload   = $urandom_range(130, 600);
        send_spec(spec, 5);
      end
    end
  endfunction

  // ==========================================================================
  // Random frames
  // ==========================================================================
  // Most fields are valid, and each can be spoiled on its own, so the random
  // frames reach every step of the header walk.
  function automatic spec_t random_spec();
    spec_t spec;
    spec = ptp_spec(ENCAPS[$urandom_range(2)], $urandom_range(2), 4'($urandom()));
    if ($urandom_range(19) == 0) spec.tags = 3;
    if ($urandom_range(24) == 0) spec.ethertype = 16'($urandom());
    if ($urandom_range(19) == 0) spec.ip_first = 8'($urandom());
    if ($urandom_range(19) == 0) spec.ip_frag = 16'($urandom());
    if ($urandom_range(19) == 0) spec.ip_proto = 8'($urandom());
    if ($urandom_range(19) == 0) spec.udp_dst = 16'($urandom_range(316, 323));
    if ($urandom_range(19) == 0) spec.ptp_second = 8'($urandom());
    spec.payload = $urandom_range(4, 120);
    if ($urandom_range(3) == 0) spec.length = $urandom_range(1, 100);
    return spec;
  endfunction

  function automatic void random_frames(input int count);
    bytes_t frame;
    int     idle_pct;
    for (int i = 0; i < count; i++) begin
      idle_pct = ($urandom_range(3) == 0) ? 0 : $urandom_range(40);
      if ($urandom_range(19) == 0) begin
        frame.delete();
        repeat ($urandom_range(1, 90)) frame.push_back(8'($urandom()));
        send(frame, idle_pct);
      end else begin
        send_spec(random_spec(), idle_pct);
      end
      if ($urandom_range(4) == 0) gap($urandom_range(1, 3));
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  function automatic void record(input verdict_t model, input bit at_last);
    if (!model.ptp) begin
      seen_not_ptp++;
      if (at_last) seen_at_last++;
    end else begin
      seen_ptp[int'(model.encap)][model.vlans]++;
      seen_msg[model.msg_type]++;
    end
  endfunction

  function automatic void compare(input expect_t want, input int cycle);
    verdict_t model;
    bit       ok;
    model = want.verdict;
    ok = (verdict.ptp == model.ptp) && (verdict_beat == KT_BEATIDX_W'(model.beat)) &&
         (verdict.encap == model.encap) && (int'(verdict.vlans) == model.vlans) &&
         (int'(verdict.corr_offset) == model.corr_offset);
    if (model.ptp) begin
      ok = ok && (verdict.msg_type == kt_msg_e'(model.msg_type));
      if (model.encap != KT_ENCAP_L2) ok = ok && (int'(verdict.csum_offset) == model.csum_offset);
    end else begin
      ok = ok && (verdict.msg_type == KT_MSG_SYNC) && (verdict.csum_offset == '0);
    end
    check(ok, $sformatf(
          {
            "cycle %0d frame %0d: got ptp %0d msg %h encap %0d vlans %0d corr %0d csum %0d",
            " beat %0d, model %s"
          },
          cycle,
          want.frame,
          verdict.ptp,
          verdict.msg_type,
          verdict.encap,
          verdict.vlans,
          verdict.corr_offset,
          verdict.csum_offset,
          verdict_beat,
          verdict_text(
              model
          )
          ));
    record(model, want.at_last);
  endfunction

  function automatic void monitor(input int cycle);
    if ($isunknown(verdict_valid)) begin
      check(1'b0, $sformatf("cycle %0d: verdict_valid_o unknown", cycle));
    end else if (verdict_valid) begin
      if ((expected.size() != 0) && (expected[0].cycle == cycle)) begin
        compare(expected.pop_front(), cycle);
      end else begin
        check(1'b0, $sformatf("cycle %0d: verdict with none due", cycle));
      end
    end else if ((expected.size() != 0) && (expected[0].cycle == cycle)) begin
      check(1'b0, $sformatf(
            "cycle %0d frame %0d: no verdict, model %s",
            cycle,
            expected[0].frame,
            verdict_text(
                expected[0].verdict
            )
            ));
      void'(expected.pop_front());
    end
  endfunction

  // Every kind of verdict must have been made at least once
  function automatic void completeness();
    foreach (seen_ptp[e, v]) begin
      check(seen_ptp[e][v] > 0, $sformatf("no PTP verdict for encapsulation %0d with %0d tags", e, v
            ));
    end
    foreach (seen_msg[m]) check(seen_msg[m] > 0, $sformatf("no PTP verdict for message %h", m));
    check(seen_not_ptp > 0, "no verdict for a frame that is not PTP");
    check(seen_at_last > 0, "no frame decided at its last beat");
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int unsigned seed;
    int          cycle;

    seed = 32'(plusarg_seed());
    process::self().srandom(seed);
    frames       = 0;
    seen_not_ptp = 0;
    seen_at_last = 0;
    foreach (seen_ptp[e, v]) seen_ptp[e][v] = 0;
    foreach (seen_msg[m]) seen_msg[m] = 0;

    directed_encaps();
    gap(2);
    directed_versions();
    directed_ipv4();
    directed_ipv6();
    directed_ports();
    directed_ethertypes();
    directed_runts();
    directed_long();
    random_frames(RANDOM_FRAMES);
    gap(4);
    $display("tb_kt_hdr_parser: seed %0d, %0d frames, %0d cycles", seed, frames, stimulus.size());
    if (stimulus.size() > WATCHDOG_CYCLES) $fatal(1, "stimulus exceeds the cycle watchdog");

    beat = idle_beat();
    reset_for(RESET_CYCLES);

    for (cycle = 0; cycle <= stimulus.size(); cycle++) begin
      @(negedge clk_i);
      monitor(cycle);
      beat = (cycle < stimulus.size()) ? stimulus[cycle] : idle_beat();
    end
    @(negedge clk_i);
    monitor(cycle);

    check(expected.size() == 0, $sformatf("%0d verdicts never came", expected.size()));
    completeness();
    finish_test();
  end

endmodule
