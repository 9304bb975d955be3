// ============================================================================
// tb_scoreboard.svh : egress frame checks and expected counters
// ============================================================================
class tb_scoreboard;

  // Expected counters, a range where the specification leaves the count open
  int unsigned exp_lo[NUM_COUNTERS];
  int unsigned exp_hi[NUM_COUNTERS];

  // Egress capture
  int          pcap;
  int          csv;
  int unsigned pcap_index;

  // Statistics
  int unsigned frames_checked;
  int unsigned frames_edited;
  int unsigned frames_stomped;
  int unsigned frames_saturated;
  int unsigned frames_runt;
  int unsigned frames_range;
  int unsigned frames_bad_csum;
  int unsigned frames_zero_csum;
  int unsigned frames_csum_ffff;
  int unsigned frames_cut;
  int unsigned frames_corr_max;
  int unsigned scaled_checked;
  longint unsigned max_err;        // |scaled - exact| in 2^-41 LSB
  int unsigned encap_seen[3][3];

  function new();
    pcap = -1;
    csv  = 0;
    reset_counts();
  endfunction

  // ==========================================================================
  // Counters
  // ==========================================================================
  function void reset_counts();
    foreach (exp_lo[i]) begin
      exp_lo[i] = 0;
      exp_hi[i] = 0;
    end
  endfunction

  function void count(input int index);
    if (exp_lo[index] != 32'hFFFF_FFFF) exp_lo[index]++;
    if (exp_hi[index] != 32'hFFFF_FFFF) exp_hi[index]++;
  endfunction

  function void count_maybe(input int index);
    if (exp_hi[index] != 32'hFFFF_FFFF) exp_hi[index]++;
  endfunction

  // ==========================================================================
  // Egress capture for the decoder check
  // ==========================================================================
  function bit open_capture(input string dir, input string name);
    string path;
    path = $sformatf("%s/%s.pcap", dir, name);
    pcap = kt_pcap_open_write(path);
    if (pcap < 0) return 1'b0;
    csv = $fopen($sformatf("%s/%s.expect.csv", dir, name), "w");
    if (csv == 0) return 1'b0;
    $fdisplay(csv, "index,correction,checksum,stomped");
    pcap_index = 0;
    return 1'b1;
  endfunction

  function void close_capture();
    if (pcap >= 0) kt_pcap_close(pcap);
    if (csv != 0) $fclose(csv);
    pcap = -1;
    csv  = 0;
  endfunction

  function void capture(input byte unsigned out[$], input byte unsigned exp[$],
                        input tb_parse_t ps, input bit stomped);
    byte unsigned    ob[FRAME_MAX];
    string           corr;
    string           csum;
    int              status;
    longint unsigned value;
    if (pcap < 0 || out.size() == 0) return;
    foreach (out[i]) ob[i] = out[i];
    kt_pcap_write(pcap, ob, out.size());
    // the decoder shows the correctionField of a complete common header only
    corr = "-";
    if (ps.ptp && exp.size() >= ps.p + 34) begin
      value = get64(exp, ps.p + 8);
      corr  = $sformatf("%0d", longint'(value));
    end
    status = model_csum_status(exp);
    csum   = (status == 1) ? "good" : (status == 2) ? "bad" : "none";
    $fdisplay(csv, "%0d,%s,%s,%0d", pcap_index, corr, csum, stomped);
    pcap_index++;
  endfunction

  // ==========================================================================
  // Egress frame check
  // ==========================================================================
  function void check_egress(input tb_egr_rec r);
    byte unsigned    exp[$];
    int              flags;
    tb_parse_t       ps;
    longint unsigned res;
    bit              in_range;
    bit              corrected;
    bit              exp_stomp;
    bit              edited;
    bit              ok;
    int              len;
    int              n;
    int              corr_lo;
    int              csum_lo;
    string           tag;

    len = r.data.size();
    tag = $sformatf("egress frame %0d (admitted in cycle %0d, %0d bytes, mode %0d)",
                    r.id, r.admit_cycle, len, r.mode);
    model_egress(r.data, r.departure, r.ts, r.link_delay, r.asym, r.mode, r.latency,
                 r.rate_ratio, exp, flags);
    ps        = tb_parse(r.data);
    res       = r.departure - r.ts + {32'd0, r.latency};
    in_range  = res < RES_LIMIT;
    corrected = tb_corrected(ps, int'(r.mode));
    edited    = (flags & FLAG_EDITED) != 0;
    frames_checked++;
    if (verbose) begin
      tb_note($sformatf("%s: ptp %0d msg %0h res %0d flags %h stomp %0d cut %0d err %0d", tag,
                        ps.ptp, ps.msg, res, flags, r.stomp_seen, r.cut, r.err));
    end
    if (ps.ptp && ps.encap < 3) encap_seen[ps.encap][ps.vlans]++;

    // Model against the testbench parser
    tb_check(((flags & FLAG_PTP) != 0) == ps.ptp,
             $sformatf("%s: model and testbench parser disagree on PTP (flags %h)", tag, flags));
    tb_check(((flags & FLAG_CORRECTED) != 0) == corrected,
             $sformatf("%s: model and testbench disagree on corrected (flags %h)", tag, flags));
    tb_check(((flags & FLAG_RANGE) != 0) == (corrected && !in_range),
             $sformatf("%s: model and testbench disagree on range (flags %h, res %h)", tag, flags, res));
    tb_check(edited == (corrected && in_range && len >= ps.p + 16),
             $sformatf("%s: model and testbench disagree on edited (flags %h)", tag, flags));
    if (ps.ptp) begin
      tb_check(((flags >> 8) & 15) == ps.msg,
               $sformatf("%s: model messageType %0h, testbench %0h", tag, (flags >> 8) & 15, ps.msg));
    end

    // Stomp and length
    exp_stomp = r.cut || r.err || ((flags & FLAG_RANGE) != 0);
    tb_check(r.stomp_seen == exp_stomp,
             $sformatf("%s: stomp %0d, expected %0d (cut %0d, err %0d, range %0d)", tag,
                       r.stomp_seen, exp_stomp, r.cut, r.err, (flags & FLAG_RANGE) != 0));
    tb_check(r.out.size() == r.sent_len,
             $sformatf("%s: %0d bytes sent, expected %0d", tag, r.out.size(), r.sent_len));
    if (r.stomp_seen) frames_stomped++;
    if (r.cut) frames_cut++;

    // Bytes
    corr_lo = ps.ptp ? ps.p + 8 : -100;
    csum_lo = ps.ptp ? ps.csum_off : -100;
    n       = (r.out.size() < r.sent_len) ? r.out.size() : r.sent_len;
    if (!exp_stomp && !r.stomp_seen) begin
      ok = 1'b1;
      for (int i = 0; i < n; i++) begin
        if (r.out[i] != exp[i]) begin
          if (ok) begin
            tb_error($sformatf("%s: byte %0d (beat %0d lane %0d) is %h, model %h, input %h",
                               tag, i, i / 8, i % 8, r.out[i], exp[i], r.data[i]));
          end
          ok = 1'b0;
        end
      end
      if (ok) n_pass++;
    end else begin
      ok = 1'b1;
      for (int i = 0; i < n; i++) begin
        if (i >= corr_lo && i < corr_lo + 8) continue;
        if (csum_lo >= 0 && i >= csum_lo && i < csum_lo + 2) continue;
        if (r.out[i] != r.data[i]) begin
          if (ok) begin
            tb_error($sformatf("%s: stomped frame byte %0d is %h, input %h", tag, i, r.out[i],
                               r.data[i]));
          end
          ok = 1'b0;
        end
      end
      if (ps.ptp) begin
        ok = ok && field_old_or_new(r, exp, corr_lo, 8, n, tag);
        if (csum_lo >= 0) ok = ok && field_old_or_new(r, exp, csum_lo, 2, n, tag);
      end
      if (ok) n_pass++;
    end

    // Invariants, independent of the model
    if (!r.stomp_seen) check_invariants(r, ps, n, tag);

    // Residence against the exact value
    if (edited && !r.stomp_seen && (flags & FLAG_SATURATED) == 0 &&
        get64(r.data, ps.p + 8) != 64'h7FFF_FFFF_FFFF_FFFF && r.out.size() >= ps.p + 16) begin
      check_scaled(r, ps, res, tag);
    end
    if (edited && get64(r.data, ps.p + 8) == 64'h7FFF_FFFF_FFFF_FFFF) frames_corr_max++;

    // Counters
    if (r.cut) begin
      if (edited) count_maybe(CNT_CORRECTED);
      if (edited && (flags & FLAG_SATURATED) != 0) count_maybe(CNT_SATURATED);
      if ((flags & FLAG_RANGE) != 0) count_maybe(CNT_RANGE_ERR);
    end else begin
      if (edited) count(CNT_CORRECTED);
      if (edited && (flags & FLAG_SATURATED) != 0) count(CNT_SATURATED);
      if ((flags & FLAG_RUNT) != 0) count(CNT_RUNT);
      if ((flags & FLAG_RANGE) != 0) count(CNT_RANGE_ERR);
    end
    if (edited) frames_edited++;
    if (edited && (flags & FLAG_SATURATED) != 0) frames_saturated++;
    if ((flags & FLAG_RUNT) != 0) frames_runt++;
    if ((flags & FLAG_RANGE) != 0) frames_range++;

    capture(r.out, exp, ps, r.stomp_seen || exp_stomp);
  endfunction

  // A field of a stomped frame carries its old or its new value
  function bit field_old_or_new(input tb_egr_rec r, input byte unsigned exp[$], input int lo,
                                input int width, input int n, input string tag);
    bit is_old;
    bit is_new;
    is_old = 1'b1;
    is_new = 1'b1;
    for (int i = lo; i < lo + width && i < n; i++) begin
      if (r.out[i] != r.data[i]) is_old = 1'b0;
      if (r.out[i] != exp[i]) is_new = 1'b0;
    end
    if (!is_old && !is_new) begin
      tb_error($sformatf("%s: stomped frame bytes %0d..%0d hold neither the old nor the new value",
                         tag, lo, lo + width - 1));
    end
    return is_old || is_new;
  endfunction

  function void check_invariants(input tb_egr_rec r, input tb_parse_t ps, input int n,
                                 input string tag);
    int status_in;
    int status_out;
    bit ok;
    ok = 1'b1;
    for (int i = 0; i < n; i++) begin
      if (ps.ptp && i >= ps.p + 8 && i < ps.p + 16) continue;
      if (ps.csum_off >= 0 && i >= ps.csum_off && i < ps.csum_off + 2) continue;
      if (r.out[i] != r.data[i]) ok = 1'b0;
    end
    tb_check(ok, $sformatf("%s: a byte outside the correctionField and checksum changed", tag));
    tb_check(r.out.size() == r.sent_len, $sformatf("%s: length changed", tag));
    if (!ps.ptp || ps.csum_off < 0 || r.cut) return;

    status_in  = model_csum_status(r.data);
    status_out = model_csum_status(r.out);
    if (status_in == 1) begin
      tb_check(status_out == 1, $sformatf("%s: good checksum left bad", tag));
    end else if (status_in == 2) begin
      frames_bad_csum++;
      tb_check(status_out == 2 && model_csum_error(r.out) == model_csum_error(r.data),
               $sformatf("%s: bad checksum error %h on arrival, %h on departure", tag,
                         model_csum_error(r.data), model_csum_error(r.out)));
    end
    if (ps.encap == ENC_IPV4 && get16(r.data, ps.csum_off) == 0) begin
      frames_zero_csum++;
      tb_check(get16(r.out, ps.csum_off) == 0, $sformatf("%s: zero IPv4 checksum changed", tag));
    end
    if (get16(r.out, ps.csum_off) == 32'hFFFF && get16(r.data, ps.csum_off) != 32'hFFFF) begin
      frames_csum_ffff++;
    end
  endfunction

  // new - old against the specified rounding and the exact product
  function void check_scaled(input tb_egr_rec r, input tb_parse_t ps, input longint unsigned res,
                             input string tag);
    longint              observed;
    longint              rounded;
    logic signed [127:0] exact;
    logic signed [127:0] err;
    observed = longint'(get64(r.out, ps.p + 8) - get64(r.data, ps.p + 8));
    if (r.mode == 2'd2 && ps.msg == 0) begin
      observed = observed - longint'({24'd0, r.link_delay}) - longint'(signed'(r.asym));
    end
    rounded = kt_model_scaled(res, int'(r.rate_ratio));
    tb_check(observed == rounded,
             $sformatf("%s: scaled residence %0d, model %0d (res %0d, rr %0d)", tag, observed,
                       rounded, res, signed'(r.rate_ratio)));
    tb_check(kt_model_scaled_within(res, int'(r.rate_ratio), observed, 1) == 1,
             $sformatf("%s: scaled residence %0d more than 1 LSB from exact (res %0d, rr %0d)",
                       tag, observed, res, signed'(r.rate_ratio)));
    exact = (signed'({64'd0, res}) <<< 41)
          + signed'({64'd0, res}) * signed'({{96{r.rate_ratio[31]}}, r.rate_ratio});
    err   = (signed'({{64{observed[63]}}, observed}) <<< 41) - exact;
    if (err < 0) err = -err;
    if (err > signed'({64'd0, max_err})) max_err = 64'(err);
    scaled_checked++;
  endfunction

  function real max_err_lsb();
    return real'(max_err) / 2.0 ** 41;
  endfunction

endclass
