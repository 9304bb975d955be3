// ============================================================================
// tb_tests_fault.svh : upset injection tests of the residue checks
// ============================================================================

// ============================================================================
// Injection points
// ============================================================================
localparam int FP_RESIDENCE  = 0;
localparam int FP_OP_RES     = 1;
localparam int FP_OP_RR      = 2;
localparam int FP_PRODUCT    = 3;
localparam int FP_SCALED     = 4;
localparam int FP_DELTA_E2E  = 5;
localparam int FP_DELTA_SYNC = 6;
localparam int FP_SUM        = 7;
localparam int FP_HIGH_DIFF  = 8;
localparam int FP_LOW_CARRY  = 9;
localparam int FP_COUNT      = 10;

localparam int FP_LAYOUTS    = 9;    // encapsulation x tag count
localparam int FP_OFFSETS    = 32;   // cycles after admission that are tallied
localparam int FP_MOD        = 651;  // 3 x 7 x 31

localparam int    FP_WIDTH[FP_COUNT] = '{40, 36, 32, 68, 28, 64, 64, 65, 25, 2};
localparam string FP_NAME[FP_COUNT]  = '{
  "u_residence.residence_q", "u_residence.u_mul.op_res_q", "u_residence.u_mul.op_rr_q",
  "u_residence.u_mul.product_q", "u_residence.scaled_q", "u_residence.hold_q.delta_e2e",
  "u_residence.hold_q.delta_sync", "u_adder.sum_q", "u_residence.high_diff_q",
  "u_residence.low_carry_q"
};

// Residue counters, in the order of the check points
localparam int FP_CHECKS               = 4;
localparam int FP_CHECK_CNT[FP_CHECKS] = '{CNT_RES_ERR_RESIDENCE, CNT_RES_ERR_PRODUCT,
                                           CNT_RES_ERR_DELTA, CNT_RES_ERR_CORRECTION};

// Registers read after the delta is formed, at admission + 7
localparam bit FP_LATE[FP_COUNT] = '{0, 0, 0, 0, 0, 1, 1, 1, 0, 0};

// The delta check runs until the last beat leaves, so the upset window of the
// held delta ends there. The sum window ends as the correction leaves.
localparam bit FP_HELD[FP_COUNT] = '{0, 0, 0, 0, 0, 1, 1, 0, 0, 0};

// Read in the cycle of the range decision only
localparam bit FP_UPPER[FP_COUNT] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1};

// Cycles after admission
localparam int FP_DECISION   = 2;  // range decision and residence check
localparam int FP_OPERANDS   = 3;  // multiplier operands
localparam int FP_PRODUCT_AT = 6;  // product check and rounding
localparam int FP_FORMED     = 7;  // delta formed
localparam int FP_HELD_AT    = 8;  // delta held

// Low carry values of the directed upsets of the upper difference
localparam int FP_CARRIES = 3;

// Residence bits that decide the range
localparam int FP_RANGE_LO = 36;
localparam int FP_RANGE_HI = 39;

// ============================================================================
// One frame offered by a fault test, with its upset
// ============================================================================
class fi_job;
  tb_frame         frame;
  int              point;          // -1 without an upset
  int              bit_index;
  bit              check_value;    // register content checked before the flip
  bit              own_check;      // frame checked here instead of by the scoreboard
  bit              isolated;       // counters checked frame by frame
  bit              stomp_known;    // outcome decided before the run
  bit              expect_stomp;
  bit              escape;         // other multiplier operand is 0 mod 651
  bit              calibrate;
  logic [31:0]     rate_ratio;     // value written for this frame, multiplier tests
  int              fixed_offset;   // upset cycle after admission, -1 drawn in the window
  bit              after;          // drawn in the 4 cycles after the window
  tb_egr_rec       rec;
  tb_egr_rec       shadow;
  longint unsigned admit;
  longint unsigned at;
  int              beats;
  int              corr_beat;
  int              layout;
  bit              injected;
  bit              stomp_taken;
  bit              finished;
  bit              stomped;
  bit              exact;          // left as the model's frame without the upset
  bit              moved_out;      // range decision moved out of range by the upset
  bit              moved_in;
  int unsigned     count[NUM_COUNTERS];
  logic [3:0]      counted;        // residue counters that moved, frames sent alone
  bit              has_next;
  longint unsigned next_admit;     // admission of the frame behind
  int              first_seen[FP_COUNT];
  int              held_until[FP_COUNT];

  function new(input tb_frame f);
    tb_parse_t ps;
    frame        = f;
    point        = -1;
    bit_index    = 0;
    check_value  = 1'b0;
    own_check    = 1'b0;
    isolated     = 1'b0;
    stomp_known  = 1'b0;
    expect_stomp = 1'b0;
    escape       = 1'b0;
    calibrate    = 1'b0;
    rate_ratio   = 32'd0;
    fixed_offset = -1;
    after        = 1'b0;
    injected     = 1'b0;
    stomp_taken  = 1'b0;
    finished     = 1'b0;
    stomped      = 1'b0;
    exact        = 1'b0;
    moved_out    = 1'b0;
    moved_in     = 1'b0;
    counted      = 4'd0;
    has_next     = 1'b0;
    next_admit   = 0;
    foreach (count[i]) count[i] = 0;
    beats        = f.beats();
    ps           = tb_parse(f.data);
    // a frame without a correctionField gets the window of an untagged L2 frame
    corr_beat    = ps.ptp ? (ps.p + 15) / 8 : 3;
    layout       = (ps.ptp && ps.encap < 3) ? 3 * ps.encap + ps.vlans : 0;
    foreach (first_seen[p]) begin
      first_seen[p] = -1;
      held_until[p] = -1;
    end
  endfunction
endclass

// ============================================================================
// State of the fault tests
// ============================================================================
// Values forced into the registers, static so that force can read them
logic [39:0] fi_residence_v;
logic [35:0] fi_op_res_v;
logic [31:0] fi_op_rr_v;
logic [67:0] fi_product_v;
logic [27:0] fi_scaled_v;
kt_hold_t    fi_hold_v;
logic [64:0] fi_sum_v;
logic [24:0] fi_high_diff_v;
logic [1:0]  fi_low_carry_v;
bit          fi_carry_assert_off;

fi_job       fi_plans[$];
fi_job       fi_previous;
fi_job       fi_active[$];
int unsigned fi_admitted;
bit          fi_running;
bit          fi_stop;
int          fi_write[FP_COUNT][FP_LAYOUTS];
tb_rng       fi_rng;       // injection cycles, drawn by the monitor
tb_rng       fi_cfg_rng;   // rate ratios written under traffic
int unsigned fi_notes;

// Outcome per injection point
int unsigned fi_upsets[FP_COUNT];
int unsigned fi_stomped[FP_COUNT];
int unsigned fi_harmless[FP_COUNT];
int unsigned fi_corrupt[FP_COUNT];
int unsigned fi_escapes_expected[FP_COUNT];
int unsigned fi_wrong_outcome[FP_COUNT];
int unsigned fi_at[FP_COUNT][FP_OFFSETS];
int unsigned fi_stomped_at[FP_COUNT][FP_OFFSETS];
int unsigned fi_moved_out[FP_COUNT];
int unsigned fi_moved_in[FP_COUNT];
int unsigned fi_after[FP_COUNT];

// Upsets of the upper difference and the low carry in the decision cycle, by
// bit and carry
int unsigned fi_upper_upsets[FP_COUNT][25][FP_CARRIES];
int unsigned fi_upper_detected[FP_COUNT][25][FP_CARRIES];

// Frames checked here, for the totals of the range test
int unsigned fi_frames_range;
int unsigned fi_frames_stomped;

// Counters moved by frames sent alone: index bit 4 stomped, bits 3:0 check points
int unsigned fi_attr[FP_COUNT][32];
int          fi_attr_first[FP_COUNT][32];
int          fi_attr_last[FP_COUNT][32];

// ============================================================================
// Register access
// ============================================================================
function automatic logic [67:0] fi_read(input int point);
  case (point)
    FP_RESIDENCE:  return 68'(u_dut.u_residence.residence_q);
    FP_OP_RES:     return 68'(u_dut.u_residence.u_mul.op_res_q);
    FP_OP_RR:      return 68'(u_dut.u_residence.u_mul.op_rr_q);
    FP_PRODUCT:    return u_dut.u_residence.u_mul.product_q;
    FP_SCALED:     return 68'(u_dut.u_residence.scaled_q);
    FP_DELTA_E2E:  return 68'(u_dut.u_residence.hold_q.delta_e2e);
    FP_DELTA_SYNC: return 68'(u_dut.u_residence.hold_q.delta_sync);
    FP_HIGH_DIFF:  return 68'(u_dut.u_residence.high_diff_q);
    FP_LOW_CARRY:  return 68'(u_dut.u_residence.low_carry_q);
    default:       return 68'(u_dut.u_adder.sum_q);
  endcase
endfunction

// The flipped value is forced and released at once, so that it stays until
// the register's own next write, as an upset of the flop would.
task automatic fi_flip(input int point, input int bit_index);
  case (point)
    FP_RESIDENCE: begin
      fi_residence_v = u_dut.u_residence.residence_q ^ (40'd1 << bit_index);
      force u_dut.u_residence.residence_q = fi_residence_v;
      release u_dut.u_residence.residence_q;
    end
    FP_OP_RES: begin
      fi_op_res_v = u_dut.u_residence.u_mul.op_res_q ^ (36'd1 << bit_index);
      force u_dut.u_residence.u_mul.op_res_q = fi_op_res_v;
      release u_dut.u_residence.u_mul.op_res_q;
    end
    FP_OP_RR: begin
      fi_op_rr_v = u_dut.u_residence.u_mul.op_rr_q ^ (32'd1 << bit_index);
      force u_dut.u_residence.u_mul.op_rr_q = fi_op_rr_v;
      release u_dut.u_residence.u_mul.op_rr_q;
    end
    FP_PRODUCT: begin
      fi_product_v = u_dut.u_residence.u_mul.product_q ^ (68'd1 << bit_index);
      force u_dut.u_residence.u_mul.product_q = fi_product_v;
      release u_dut.u_residence.u_mul.product_q;
    end
    FP_SCALED: begin
      fi_scaled_v = u_dut.u_residence.scaled_q ^ (28'd1 << bit_index);
      force u_dut.u_residence.scaled_q = fi_scaled_v;
      release u_dut.u_residence.scaled_q;
    end
    FP_DELTA_E2E, FP_DELTA_SYNC: begin
      fi_hold_v = u_dut.u_residence.hold_q;
      if (point == FP_DELTA_E2E) fi_hold_v.delta_e2e = fi_hold_v.delta_e2e ^ (64'd1 << bit_index);
      else fi_hold_v.delta_sync = fi_hold_v.delta_sync ^ (64'd1 << bit_index);
      force u_dut.u_residence.hold_q = fi_hold_v;
      release u_dut.u_residence.hold_q;
    end
    FP_HIGH_DIFF: begin
      fi_high_diff_v = u_dut.u_residence.high_diff_q ^ (25'd1 << bit_index);
      force u_dut.u_residence.high_diff_q = fi_high_diff_v;
      release u_dut.u_residence.high_diff_q;
    end
    FP_LOW_CARRY: begin
      // The arithmetic never writes a carry of -2, which an assertion checks
      // in the decision cycle. The upset may put it there, so that one
      // assertion is off until the next falling edge.
      fi_low_carry_v = u_dut.u_residence.low_carry_q ^ (2'd1 << bit_index);
      if (fi_low_carry_v == 2'b10) begin
        $assertoff(0, u_dut.u_residence.LowCarryAboveMinusTwo);
        fi_carry_assert_off = 1'b1;
      end
      force u_dut.u_residence.low_carry_q = fi_low_carry_v;
      release u_dut.u_residence.low_carry_q;
    end
    default: begin
      fi_sum_v = u_dut.u_adder.sum_q ^ (65'd1 << bit_index);
      force u_dut.u_adder.sum_q = fi_sum_v;
      release u_dut.u_adder.sum_q;
    end
  endcase
endtask

function automatic longint unsigned fi_residence(input tb_egr_rec r);
  return r.departure - r.ts + {32'd0, r.latency};
endfunction

// Departure minus ingress above bit 40, and the signed carry into bit 40 of
// the low 40 bits plus the latency
function automatic logic [24:0] fi_high_diff(input tb_egr_rec r);
  return {1'b0, r.departure[63:40]} - {1'b0, r.ts[63:40]};
endfunction

function automatic logic [1:0] fi_low_carry(input tb_egr_rec r);
  logic [41:0] low;
  low = {2'b00, r.departure[39:0]} - {2'b00, r.ts[39:0]} + {10'd0, r.latency};
  return low[41:40];
endfunction

// Content of a register for a frame, from the formulas of the residence and
// the new correctionField
function automatic logic [67:0] fi_expected(input tb_egr_rec r, input tb_frame f,
                                            input int point);
  longint unsigned    res;
  logic signed [67:0] product;
  logic signed [67:0] term;
  logic [63:0]        e2e;
  logic [63:0]        sync;
  logic [63:0]        old;
  logic [63:0]        delta;
  logic [64:0]        sum;
  tb_parse_t          ps;
  res     = fi_residence(r);
  product = signed'({32'd0, res[35:0]}) * signed'({{36{r.rate_ratio[31]}}, r.rate_ratio});
  term    = (product + (68'sd1 <<< 40)) >>> 41;
  e2e     = res + term[63:0];
  sync    = e2e + {24'd0, r.link_delay} + {{32{r.asym[31]}}, r.asym};
  ps      = tb_parse(f.data);
  old     = ps.ptp ? get64(f.data, ps.p + 8) : 64'd0;
  delta   = (r.mode == 2'd2) ? sync : e2e;
  sum     = {old[63], old} + {delta[63], delta};
  case (point)
    FP_RESIDENCE:  return {28'd0, res[39:0]};
    FP_OP_RES:     return {32'd0, res[35:0]};
    FP_OP_RR:      return {36'd0, r.rate_ratio};
    FP_PRODUCT:    return product;
    FP_SCALED:     return {40'd0, term[27:0]};
    FP_DELTA_E2E:  return {4'd0, e2e};
    FP_DELTA_SYNC: return {4'd0, sync};
    FP_HIGH_DIFF:  return {43'd0, fi_high_diff(r)};
    FP_LOW_CARRY:  return {66'd0, fi_low_carry(r)};
    default:       return {3'd0, sum};
  endcase
endfunction

// ============================================================================
// Monitor: admissions, injections and the frames checked here
// ============================================================================
function automatic void fi_note(input string msg);
  fi_notes++;
  if (fi_notes <= 30) tb_note(msg);
endfunction

function automatic string fi_state(input bit stomped);
  if (stomped) return "stomped";
  return "not stomped";
endfunction

function automatic string fi_operand(input bit escape);
  if (escape) return "is 0 mod 651";
  return "is not 0 mod 651";
endfunction

function automatic string fi_or_none(input string list);
  if (list == "") return " none";
  return list;
endfunction

function automatic string fi_describe(input fi_job job);
  return {$sformatf("%s bit %0d flipped at admission + %0d of the frame admitted in cycle %0d",
                    FP_NAME[job.point], job.bit_index, int'(job.at - job.admit), job.admit),
          $sformatf(" (res %h, rr %h, mode %0d)", fi_residence(job.rec), job.rec.rate_ratio,
                    job.rec.mode)};
endfunction

function automatic void fi_window(input fi_job job, output longint unsigned lo,
                                  output longint unsigned hi);
  lo = job.admit + 64'(fi_write[job.point][job.layout]);
  if (job.point == FP_SUM && job.bit_index < 32) lo = lo - 64'd1;
  if (job.point == FP_OP_RES || job.point == FP_OP_RR || FP_UPPER[job.point]) hi = lo;
  else if (FP_HELD[job.point]) hi = job.admit + 64'(job.beats - 1) + 64'(EGR_LAT) - 64'd1;
  else if (FP_LATE[job.point]) hi = job.admit + 64'(job.corr_beat) + 64'(EGR_LAT) - 64'd1;
  else hi = job.admit + 64'(KT_DELTA_CYCLE) - 64'd1;
endfunction

function automatic void fi_admit(input tb_egr_rec r);
  fi_job           job;
  tb_egr_rec       shadow;
  bit              same;
  longint unsigned lo;
  longint unsigned hi;
  if (fi_plans.size() == 0) begin
    tb_error("fault: a frame was admitted that no fault test offered");
    return;
  end
  job       = fi_plans.pop_front();
  job.rec   = r;
  job.admit = r.admit_cycle;
  if (fi_previous != null) begin
    fi_previous.has_next   = 1'b1;
    fi_previous.next_admit = r.admit_cycle;
  end
  fi_previous = job;
  same      = 1'b1;
  for (int i = 0; i < r.data.size() && i < job.frame.data.size(); i++) begin
    if (r.data[i] != job.frame.data[i]) same = 1'b0;
  end
  tb_check(same, $sformatf("fault: frame admitted in cycle %0d is not the one offered", r.admit_cycle));
  if (job.calibrate) begin
    fi_active.push_back(job);
    return;
  end
  if (job.point < 0) begin
    job.finished = 1'b1;
    return;
  end

  fi_window(job, lo, hi);
  if (hi < lo) begin
    tb_error($sformatf("fault: empty injection window for %s (write at +%0d, end at +%0d)",
                       FP_NAME[job.point], lo - job.admit, hi - job.admit));
    hi = lo;
  end
  if (job.after) begin
    lo = hi + 64'd1;
    hi = hi + 64'd4;
  end
  job.at = lo + 64'(fi_rng.below(32'(hi - lo + 1)));
  if (job.fixed_offset >= 0) begin
    job.at = job.admit + 64'(job.fixed_offset);
    tb_check(job.at >= lo && job.at <= hi,
             $sformatf("fault: upset of %s at +%0d outside its window +%0d..+%0d", FP_NAME[job.point],
                       job.fixed_offset, lo - job.admit, hi - job.admit));
  end

  // an operand upset is invisible when the other operand is 0 mod 651
  if (job.point == FP_OP_RES || job.point == FP_OP_RR) begin
    tb_check(r.rate_ratio == job.rate_ratio,
             $sformatf("fault: frame admitted with rate ratio %h, %h written for it",
                       r.rate_ratio, job.rate_ratio));
    if (job.point == FP_OP_RES) job.escape = (int'(r.rate_ratio) % FP_MOD) == 0;
    else job.escape = ((fi_residence(r) & 64'hF_FFFF_FFFF) % 64'(FP_MOD)) == 0;
    job.stomp_known  = 1'b1;
    job.expect_stomp = !job.escape;
  end

  // frames with an upset are taken away from the scoreboard
  if (job.own_check) begin
    shadow             = new();
    shadow.id          = r.id;
    shadow.admit_cycle = r.admit_cycle;
    job.shadow         = shadow;
    same               = 1'b0;
    foreach (u_mac_tx.pending[i]) begin
      if (u_mac_tx.pending[i] == r) begin
        u_mac_tx.pending[i] = shadow;
        same = 1'b1;
      end
    end
    tb_check(same, "fault: admitted frame not found among the pending frames");
  end
  fi_active.push_back(job);
endfunction

// The stomp of a frame checked here is judged by fi_finish, so the
// transmitter's expectation for its last beat takes the value on the port.
function automatic void fi_take_stomp(input fi_job job);
  longint unsigned target;
  bit              found;
  target = job.admit + 64'(job.beats - 1) + 64'(EGR_LAT);
  found  = 1'b0;
  foreach (u_mac_tx.expect_q[i]) begin
    if (u_mac_tx.expect_q[i].cycle == target && u_mac_tx.expect_q[i].last) begin
      u_mac_tx.expect_q[i].stomp = (mac_tx_stomp === 1'b1);
      found = 1'b1;
    end
  end
  tb_check(found, $sformatf("fault: last beat of the frame admitted in cycle %0d not expected",
                            job.admit));
endfunction

function automatic void fi_calibration_step(input fi_job job, input int offset);
  for (int p = 0; p < FP_COUNT; p++) begin
    if (fi_read(p) === fi_expected(job.rec, job.frame, p)) begin
      if (job.first_seen[p] < 0) job.first_seen[p] = offset;
      if (job.held_until[p] == offset - 1 || job.first_seen[p] == offset) job.held_until[p] = offset;
    end
  end
endfunction

// ============================================================================
// Expected outcome of a frame with an upset
// ============================================================================
function automatic void fi_expect(input fi_job job, input int index, input int unsigned count);
  job.count[index] = count;
endfunction

// Cycle in which the adder reads bits 31:0 of the held delta. Bits 63:32 are
// read one cycle later.
function automatic int fi_adder_read(input fi_job job);
  return (job.corr_beat + 2 > FP_HELD_AT) ? job.corr_beat + 2 : FP_HELD_AT;
endfunction

// First cycle in which the half of the sum that holds the upset bit is written
function automatic int fi_sum_written(input fi_job job);
  return fi_adder_read(job) + ((job.bit_index >= 32) ? 2 : 1);
endfunction

// First cycle after admission in which a register holds the frame's value
function automatic int fi_rule_write(input fi_job job, input int point);
  case (point)
    FP_OP_RES, FP_OP_RR:         return FP_OPERANDS;
    FP_PRODUCT:                  return FP_PRODUCT_AT;
    FP_SCALED:                   return FP_FORMED;
    FP_DELTA_E2E, FP_DELTA_SYNC: return FP_HELD_AT;
    FP_SUM:                      return fi_adder_read(job) + 2;
    default:                     return FP_DECISION;
  endcase
endfunction

// Last cycle of the delta check, one earlier when the next frame's delta
// loads before the last beat of this one has left
function automatic longint unsigned fi_delta_end(input fi_job job);
  longint unsigned last;
  last = job.admit + 64'(job.beats) + 64'(EGR_LAT) - 64'd2;
  if (job.has_next && job.next_admit + 64'(FP_FORMED) < last) last = job.next_admit + 64'(FP_FORMED);
  return last;
endfunction

function automatic bit fi_zero_mod(input longint signed value);
  return (value % 64'sd651) == 0;
endfunction

function automatic logic [63:0] fi_old(input tb_egr_rec r);
  tb_parse_t ps;
  ps = tb_parse(r.data);
  return ps.ptp ? get64(r.data, ps.p + 8) : 64'd0;
endfunction

// Check points that see the upset of an in-range frame, as bits 3:0 in the
// order of FP_CHECK_CNT, before the range and edit of the frame apply
function automatic logic [3:0] fi_checks(input fi_job job);
  int         offset;
  int         read;
  bit         rr_zero;
  bit         scaled_zero;
  bit         used;
  bit         keep_max;
  logic [3:0] checks;
  offset      = int'(job.at - job.admit);
  read        = fi_adder_read(job) + ((job.bit_index >= 32) ? 1 : 0);
  rr_zero     = fi_zero_mod(longint'(signed'(job.rec.rate_ratio)));
  scaled_zero = fi_zero_mod((64'sd1 <<< 41) + longint'(signed'(job.rec.rate_ratio)));
  used        = (job.point == FP_DELTA_SYNC) == (job.rec.mode == 2'd2);
  keep_max    = fi_old(job.rec) == 64'h7FFF_FFFF_FFFF_FFFF;
  checks      = 4'b0000;
  case (job.point)
    FP_RESIDENCE: begin
      if (offset == FP_DECISION) checks = {!scaled_zero, !scaled_zero, !rr_zero, 1'b1};
      else if (offset <= FP_FORMED && job.bit_index < 36) checks = 4'b1100;
    end
    FP_HIGH_DIFF, FP_LOW_CARRY: begin
      if (offset == FP_DECISION) checks = {!scaled_zero, !scaled_zero, !rr_zero, 1'b1};
    end
    FP_OP_RES, FP_OP_RR: begin
      if (offset == FP_OPERANDS && !job.escape) checks = 4'b1110;
    end
    FP_PRODUCT: begin
      if (offset == FP_PRODUCT_AT) checks = 4'b1110;
    end
    FP_SCALED: begin
      if (offset == FP_FORMED) checks = 4'b1100;
    end
    FP_DELTA_E2E, FP_DELTA_SYNC: begin
      if (offset >= FP_HELD_AT && job.at <= fi_delta_end(job)) begin
        checks = (used && offset <= read) ? 4'b1100 : 4'b0100;
      end
    end
    default: begin
      if (offset >= fi_sum_written(job) && offset <= job.corr_beat + EGR_LAT - 1) checks = 4'b1000;
    end
  endcase

  // the sum of an incoming maximum takes the old value, not the delta
  if (keep_max && job.point != FP_SUM) checks[3] = 1'b0;
  return checks;
endfunction

// Sum that the adder forms for the frame with its upset, as held in the
// first cycle of the sum
function automatic logic [64:0] fi_sum_seen(input fi_job job);
  tb_egr_rec          r;
  int                 offset;
  int                 k;
  longint unsigned    res;
  logic [39:0]        flipped;
  logic [35:0]        mul_res;
  logic [35:0]        delta_res;
  logic [31:0]        rate_ratio;
  logic signed [67:0] product;
  logic [27:0]        scaled;
  logic [63:0]        e2e;
  logic [63:0]        sync;
  logic [63:0]        delta;
  logic [63:0]        old;
  logic [64:0]        sum;
  r          = job.rec;
  offset     = int'(job.at - job.admit);
  k          = job.bit_index;
  res        = fi_residence(r);
  mul_res    = res[35:0];
  delta_res  = res[35:0];
  rate_ratio = r.rate_ratio;

  // residence and operands
  if (job.point == FP_RESIDENCE && offset <= FP_FORMED) begin
    flipped   = res[39:0] ^ (40'd1 << k);
    delta_res = flipped[35:0];
    if (offset == FP_DECISION) mul_res = flipped[35:0];
  end
  if (job.point == FP_OP_RES && offset == FP_OPERANDS) mul_res = mul_res ^ (36'd1 << k);
  if (job.point == FP_OP_RR && offset == FP_OPERANDS) rate_ratio = rate_ratio ^ (32'd1 << k);

  // product, rounded term and delta
  product = signed'({32'd0, mul_res}) * signed'({{36{rate_ratio[31]}}, rate_ratio});
  if (job.point == FP_PRODUCT && offset == FP_PRODUCT_AT) product = product ^ (68'sd1 <<< k);
  scaled = 28'({product[67], product[67:41]} + {27'd0, product[40]});
  if (job.point == FP_SCALED && offset == FP_FORMED) scaled = scaled ^ (28'd1 << k);
  e2e  = {28'd0, delta_res} + {{36{scaled[27]}}, scaled};
  sync = e2e + {24'd0, r.link_delay} + {{32{r.asym[31]}}, r.asym};

  // held delta, as each half is read
  if (offset >= FP_HELD_AT && offset <= fi_adder_read(job) + ((k >= 32) ? 1 : 0)) begin
    if (job.point == FP_DELTA_E2E) e2e = e2e ^ (64'd1 << k);
    if (job.point == FP_DELTA_SYNC) sync = sync ^ (64'd1 << k);
  end
  delta = (r.mode == 2'd2) ? sync : e2e;

  old = fi_old(r);
  if (old == 64'h7FFF_FFFF_FFFF_FFFF) return {1'b0, old};
  sum = {old[63], old} + {delta[63], delta};
  if (job.point == FP_SUM && offset >= fi_sum_written(job) && offset <= fi_adder_read(job) + 2) begin
    sum = sum ^ (65'd1 << k);
  end
  return sum;
endfunction

// Counters and outcome of a frame with an upset, from the counter rule of the
// residue checks. Returns whether the frame left as expected.
function automatic bit fi_judge(input fi_job job, input int flags, input bit unchanged,
                                output string expected);
  tb_parse_t       ps;
  longint unsigned res;
  bit              decision;
  bit              in_range;
  bit              looks_in;
  bit              corrected;
  bit              complete;
  bit              edit;
  bit              range_stomp;
  bit              stomp;
  logic [64:0]     sum;
  logic [3:0]      checks;
  ps        = tb_parse(job.rec.data);
  res       = fi_residence(job.rec);
  decision  = job.at == job.admit + 64'(FP_DECISION);
  in_range  = res < RES_LIMIT;
  corrected = (flags & FLAG_CORRECTED) != 0;
  complete  = ps.ptp && job.rec.data.size() >= ps.p + 16;

  // range decision as the upset leaves it
  looks_in = in_range;
  if (decision && job.point == FP_RESIDENCE) looks_in = (res ^ (64'd1 << job.bit_index)) < RES_LIMIT;
  if (decision && FP_UPPER[job.point]) begin
    if (!in_range) tb_error($sformatf("fault: %s upset in a frame out of range", FP_NAME[job.point]));
    looks_in = job.point == FP_HIGH_DIFF && job.bit_index == 24;
  end
  edit          = corrected && looks_in && complete;
  range_stomp   = corrected && !looks_in;
  job.moved_out = in_range && !looks_in;
  job.moved_in  = !in_range && looks_in;

  // check points of the frame
  checks = fi_checks(job);
  if (!looks_in) checks = checks & 4'b0001;
  if (!edit) checks[3] = 1'b0;
  for (int c = 0; c < FP_CHECKS; c++) fi_expect(job, FP_CHECK_CNT[c], {31'd0, checks[c]});

  // events of the frame as the block decides it
  sum = fi_sum_seen(job);
  if (edit) fi_expect(job, CNT_CORRECTED, 1);
  if (edit && sum[64] != sum[63]) fi_expect(job, CNT_SATURATED, 1);
  if (corrected && !complete) fi_expect(job, CNT_RUNT, 1);
  if (range_stomp) fi_expect(job, CNT_RANGE_ERR, 1);

  stomp = range_stomp || (edit && checks != 4'b0000);
  if (!edit) begin
    expected = range_stomp ? "left as taken and stomped for its range" : "left as taken, not stomped";
    return unchanged && job.stomped == range_stomp;
  end
  if (stomp) begin
    expected = "edited and stomped";
    return job.stomped;
  end
  if (job.escape) begin
    expected = "not stomped, as the other operand is 0 mod 651";
    return !job.stomped;
  end
  expected = "left as the model gives it, not stomped";
  return job.exact && !job.stomped;
endfunction

// Frame taken from the scoreboard: length, bytes, outcome and counters
function automatic void fi_finish(input fi_job job);
  tb_parse_t    ps;
  byte unsigned exp[$];
  int           flags;
  int           n;
  int           offset;
  bit           same;
  bit           unchanged;
  bit           ok;
  string        expected;
  tb_egr_rec    r;
  r           = job.rec;
  ps          = tb_parse(r.data);
  n           = job.shadow.out.size();
  job.stomped = job.shadow.stomp_seen;
  tb_check(n == r.data.size(),
           $sformatf("fault: frame admitted in cycle %0d left with %0d bytes, %0d taken",
                     job.admit, n, r.data.size()));
  same      = 1'b1;
  unchanged = n == r.data.size();
  for (int i = 0; i < n && i < r.data.size(); i++) begin
    if (job.shadow.out[i] != r.data[i]) unchanged = 1'b0;
    if (ps.ptp && i >= ps.p + 8 && i < ps.p + 16) continue;
    if (ps.csum_off >= 0 && i >= ps.csum_off && i < ps.csum_off + 2) continue;
    if (job.shadow.out[i] != r.data[i]) same = 1'b0;
  end
  tb_check(same, $sformatf("fault: frame admitted in cycle %0d changed outside %s", job.admit,
                           "its correctionField and checksum"));
  model_egress(r.data, r.departure, r.ts, r.link_delay, r.asym, r.mode, r.latency, r.rate_ratio,
               exp, flags);
  job.exact = (n == exp.size());
  for (int i = 0; i < n && i < exp.size(); i++) begin
    if (job.shadow.out[i] != exp[i]) job.exact = 1'b0;
  end

  // outcome
  ok = fi_judge(job, flags, unchanged, expected);
  if (!ok) fi_wrong_outcome[job.point]++;
  tb_check(ok, $sformatf("fault: %s, %s, %s, expected %s", fi_describe(job), fi_state(job.stomped),
                         job.exact ? "bytes as the model's" :
                         unchanged ? "bytes as taken" : "bytes as neither the model's nor taken",
                         expected));
  offset = int'(job.at - job.admit);
  if (offset >= FP_OFFSETS) offset = FP_OFFSETS - 1;
  fi_upsets[job.point]++;
  fi_at[job.point][offset]++;
  if (job.escape) fi_escapes_expected[job.point]++;
  if (job.moved_out) fi_moved_out[job.point]++;
  if (job.moved_in) fi_moved_in[job.point]++;
  if (job.after) fi_after[job.point]++;
  if ((flags & FLAG_RANGE) != 0) fi_frames_range++;
  if (job.stomped) fi_frames_stomped++;
  if (job.stomped) begin
    fi_stomped[job.point]++;
    fi_stomped_at[job.point][offset]++;
  end else if (job.exact) begin
    fi_harmless[job.point]++;
  end else begin
    fi_corrupt[job.point]++;
  end
  if (!job.stomped && job.exact && !job.stomp_known && !job.after && (flags & FLAG_EDITED) != 0) begin
    fi_note($sformatf("fault: %s, not stomped, frame as without the upset", fi_describe(job)));
  end

  // counters, unless the caller checks them frame by frame
  if (job.isolated) return;
  for (int i = 0; i < NUM_COUNTERS; i++) begin
    repeat (job.count[i]) sb.count(i);
  end
endfunction

task automatic fi_step(input fi_job job);
  int          offset;
  logic [67:0] held_mask;
  offset = int'(tb_cycle - job.admit);
  if (job.calibrate) begin
    fi_calibration_step(job, offset);
    job.finished = offset >= job.corr_beat + EGR_LAT + 2;
    return;
  end
  if (!job.injected && tb_cycle >= job.at) begin
    if (tb_cycle != job.at) begin
      tb_error($sformatf("fault: injection cycle %0d missed", job.at));
    end else begin
      // only the low half of the sum is written one cycle ahead of the rest
      held_mask = '1;
      if (job.point == FP_SUM && offset < fi_write[FP_SUM][job.layout]) held_mask = 68'hFFFF_FFFF;
      if (job.check_value) begin
        tb_check((fi_read(job.point) & held_mask) === (fi_expected(job.rec, job.frame, job.point) & held_mask),
                 $sformatf("fault: %s is %h at admission + %0d, the frame's value is %h",
                           FP_NAME[job.point], fi_read(job.point), offset,
                           fi_expected(job.rec, job.frame, job.point)));
      end
      fi_flip(job.point, job.bit_index);
    end
    job.injected = 1'b1;
  end
  if (!job.own_check) begin
    if (job.injected && $test$plusargs("FAULT_TRACE")) tb_note($sformatf("fault: %s", fi_describe(job)));
    job.finished = job.injected;
    return;
  end
  if (!job.stomp_taken && tb_cycle == job.admit + 64'(job.beats - 1) + 64'(EGR_LAT)) begin
    fi_take_stomp(job);
    job.stomp_taken = 1'b1;
  end
  // an upset after the window may come once the frame has left
  if (job.shadow.out_done && job.injected) begin
    tb_check(job.stomp_taken, "fault: frame left before its stomp was taken");
    fi_finish(job);
    job.finished = 1'b1;
  end
endtask

// Runs from fi_start until the falling edge after fi_end. It stays a module
// process, because Verilator rejects force on a DUT register from a class.
always @(negedge clk) begin
  fi_job keep[$];
  if (fi_carry_assert_off) begin
    $asserton(0, u_dut.u_residence.LowCarryAboveMinusTwo);
    fi_carry_assert_off = 1'b0;
  end
  if (fi_running) begin
    if (u_mac_tx.frames_admitted != fi_admitted) begin
      fi_admitted = u_mac_tx.frames_admitted;
      fi_admit(u_mac_tx.taking);
    end
    keep = {};
    foreach (fi_active[i]) begin
      fi_step(fi_active[i]);
      if (!fi_active[i].finished) keep.push_back(fi_active[i]);
    end
    fi_active = keep;
    if (fi_stop) fi_running = 1'b0;
  end
end

// ============================================================================
// Frames admitted back to back
// ============================================================================
// Upset of a pair, in the delta of the first frame or of the second
localparam int PAIR_RANDOM = 0;   // first frame, any cycle of its window
localparam int PAIR_FIRST  = 1;   // first frame, first cycle of its delta
localparam int PAIR_LAST   = 2;   // first frame, the cycle in which the second delta loads
localparam int PAIR_SECOND = 3;   // second frame, first cycle of its delta
localparam int PAIR_KINDS  = 4;

localparam string PAIR_NAME[PAIR_KINDS] = '{
  "first frame, random cycle", "first frame, first cycle", "first frame, last cycle",
  "second frame, first cycle"
};

int unsigned pair_upsets[PAIR_KINDS];
int unsigned pair_stomped[PAIR_KINDS];
int unsigned pair_corr[PAIR_KINDS];
int unsigned pair_at[FP_OFFSETS];
int unsigned pair_stomped_at[FP_OFFSETS];
int unsigned pair_corr_at[FP_OFFSETS];
int unsigned pair_after_sum;

// ============================================================================
// Tests
// ============================================================================
class tb_tests_fault extends tb_stim;

  task run(input string name, output bit found);
    found = 1'b1;
    case (name)
      "fault_results":      test_fault_results();
      "fault_rr0":          test_fault_rr0();
      "fault_range":        test_fault_range();
      "fault_missrate":     test_fault_missrate();
      "fault_back_to_back": test_fault_back_to_back();
      default:              found = 1'b0;
    endcase
  endtask

  // +FAULT_TRACE lists the upsets of frames that the scoreboard checks and lifts
  // the limit on error messages
  task fi_start();
    if ($test$plusargs("FAULT_TRACE")) max_messages = 100000;
    fi_rng      = new(rng.next64(), 11);
    fi_cfg_rng  = new(rng.next64(), 12);
    fi_stop     = 1'b0;
    fi_previous = null;
    fi_admitted = u_mac_tx.frames_admitted;
    fi_running  = 1'b1;
  endtask

  task fi_end();
    tb_check(fi_plans.size() == 0, $sformatf("fault: %0d planned frames never admitted", fi_plans.size()));
    tb_check(fi_active.size() == 0,
             $sformatf("fault: %0d frames still followed at the end", fi_active.size()));
    fi_stop = 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task fi_offer(input fi_job job, input longint unsigned back);
    fi_plans.push_back(job);
    u_fabric.push(fabric_frame(job.frame, back));
  endtask

  // Residence in range, well inside 2^36 with the largest latency used
  function longint unsigned fi_back_in_range();
    return (rng.next64() >> 24) % (9 * ONE_MS / 10);
  endfunction

  // Frame corrected in the mode
  function tb_frame fi_corrected_frame(input int mode);
    return build_ptp_random(rng, (mode == 2) ? 0 : event_msg(), random_corr() >> 4);
  endfunction

  // Frame of a stream, corrected or not in the mode
  function tb_frame fi_frame(input int mode, output bit corrected);
    int pick;
    pick      = rng.range(0, 99);
    corrected = pick < 75;
    if (corrected) return fi_corrected_frame(mode);
    if (pick < 82 && mode == 2) return build_ptp_random(rng, rng.range(1, 3), random_corr() >> 4);
    if (pick < 90) return build_ptp_random(rng, general_msg(), random_corr() >> 4);
    return build_data(rng, rng.chance(50) ? 60 : rng.range(14, 200));
  endfunction

  function logic [31:0] fi_rate_ratio();
    case (fi_cfg_rng.below(4))
      0:       return 32'(fi_cfg_rng.range(-1000, 1000));
      1:       return 32'(fi_cfg_rng.range(-4_000_000, 4_000_000));
      default: return fi_cfg_rng.next32();
    endcase
  endfunction

  function fi_job fi_upset_job(input tb_frame f, input int point);
    fi_job job;
    job             = new(f);
    job.point       = point;
    job.bit_index   = rng.below(FP_WIDTH[point]);
    job.check_value = 1'b1;
    job.own_check   = 1'b1;
    return job;
  endfunction

  task fi_read_counters(output logic [31:0] values[NUM_COUNTERS]);
    for (int i = 0; i < NUM_COUNTERS; i++) apb.read(REG_COUNTER_BASE + 12'(4 * i), values[i]);
  endtask

  // The monitor sets finished on the falling edge, so it is read on the rising
  // edge to keep both simulators in step
  task fi_wait_finished(input fi_job job);
    @(posedge clk);
    while (!job.finished) @(posedge clk);
  endtask

  // ==========================================================================
  // Frames sent alone, counters read after each
  // ==========================================================================
  function void fi_check_alone(input fi_job job, input logic [31:0] prev[NUM_COUNTERS],
                                  input logic [31:0] now[NUM_COUNTERS]);
    int unsigned diff[NUM_COUNTERS];
    int unsigned want;
    logic [3:0]  moved;
    int          index;
    int          offset;
    string       seen;
    string       problem;
    seen  = "";
    moved = 4'd0;
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      diff[i] = now[i] - prev[i];
      if (diff[i] != 0) seen = {seen, $sformatf(" %s +%0d", COUNTER_NAMES[i], diff[i])};
    end
    for (int c = 0; c < FP_CHECKS; c++) moved[c] = diff[FP_CHECK_CNT[c]] != 0;

    // the frame is admitted and sent, the rest from the counter rule
    problem = "";
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      want = job.count[i];
      if (i == CNT_EGR_FRAMES_IN || i == CNT_EGR_FRAMES_OUT) want = 1;
      if (diff[i] != want) problem = {problem, $sformatf(", %s +%0d", COUNTER_NAMES[i], want)};
    end
    tb_check(problem == "",
             $sformatf("fault: %s, %s, counters moved:%s, expected%s", fi_describe(job),
                       fi_state(job.stomped), fi_or_none(seen),
                       problem.substr(1, problem.len() - 1)));
    job.counted = moved;

    index  = {27'd0, job.stomped, moved};
    offset = int'(job.at - job.admit);
    if (fi_attr[job.point][index] == 0) begin
      fi_attr_first[job.point][index] = offset;
      fi_attr_last[job.point][index]  = offset;
    end
    if (offset < fi_attr_first[job.point][index]) fi_attr_first[job.point][index] = offset;
    if (offset > fi_attr_last[job.point][index]) fi_attr_last[job.point][index] = offset;
    fi_attr[job.point][index]++;
  endfunction

  task fi_send_alone(input fi_job job, inout logic [31:0] prev[NUM_COUNTERS]);
    job.isolated = 1'b1;
    fi_offer(job, fi_back_in_range());
    fi_finish_alone(job, prev);
  endtask

  task fi_finish_alone(input fi_job job, inout logic [31:0] prev[NUM_COUNTERS]);
    logic [31:0] now[NUM_COUNTERS];
    fi_wait_finished(job);
    wait_idle(20);
    fi_read_counters(now);
    fi_check_alone(job, prev, now);
    prev = now;
  endtask

  // A fifth of the upsets of the held delta come after its window, when the
  // frame may leave as without them, and a fifth in its last cycle
  task fi_alone(input int mode, input int point, input int upsets, input bit rr_zero);
    fi_job       job;
    logic [31:0] prev[NUM_COUNTERS];
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
    if (rr_zero) apb.write(REG_RATE_RATIO, 32'd0);
    apb.write(REG_COUNTER_CTRL, 32'd1);
    fi_read_counters(prev);
    for (int k = 0; k < upsets; k++) begin
      if (!rr_zero) apb.write(REG_RATE_RATIO, fi_rate_ratio());
      job = fi_upset_job(fi_corrected_frame(mode), point);
      if (FP_HELD[point] && rng.chance(20)) begin
        job.after       = 1'b1;
        job.check_value = 1'b0;
      end else if (FP_HELD[point] && rng.chance(25)) begin
        job.fixed_offset = job.beats + EGR_LAT - 2;
      end
      fi_send_alone(job, prev);
    end
    apb.write(REG_COUNTER_CTRL, 32'd1);
  endtask

  // Residence bits 36 to 39 of corrected frames in range flipped in every cycle
  // of the residence window, the first of them the cycle of the range decision
  task fi_alone_range_bits(input int mode, input bit rr_zero);
    fi_job       job;
    logic [31:0] prev[NUM_COUNTERS];
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
    if (rr_zero) apb.write(REG_RATE_RATIO, 32'd0);
    apb.write(REG_COUNTER_CTRL, 32'd1);
    fi_read_counters(prev);
    for (int k = FP_RANGE_LO; k <= FP_RANGE_HI; k++) begin
      for (int delay = 0; delay < KT_DELTA_CYCLE; delay++) begin
        job              = fi_upset_job(fi_corrected_frame(mode), FP_RESIDENCE);
        job.bit_index    = k;
        job.fixed_offset = fi_write[FP_RESIDENCE][job.layout] + delay;
        if (job.fixed_offset >= KT_DELTA_CYCLE) continue;
        if (!rr_zero) apb.write(REG_RATE_RATIO, fi_rate_ratio());
        fi_send_alone(job, prev);
      end
    end
    apb.write(REG_COUNTER_CTRL, 32'd1);
  endtask

  // Frame sent alone with a low carry of -1, 0 or +1. The time bus is loaded
  // next to a multiple of 2^40 so that the low 40 bits of the departure and
  // the ingress time lie on either side of it. A carry of +1 needs an ingress
  // time up to 2^31 after the departure, which the largest latency makes up.
  task fi_send_carry(input fi_job job, input int carry, inout logic [31:0] prev[NUM_COUNTERS]);
    longint unsigned boundary;
    longint unsigned ts;
    tb_frame         f;
    boundary = 64'(rng.range(1, 16_000_000)) << 40;
    ts       = 0;
    case (carry)
      -1: begin
        apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
        time_load_value <= boundary;
        ts = boundary - 64'd1 - fi_back_in_range();
      end
      1: begin
        apb.write(REG_LATENCY, 32'hFFFF_FFFF);
        time_load_value <= boundary - (64'd1 << 31);
        ts = boundary + 64'd1 + 64'(rng.below(1 << 20));
      end
      default: begin
        apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
        time_load_value <= boundary + (64'd1 << 39);
      end
    endcase
    time_load <= 1'b1;
    repeat (3) @(posedge clk);
    job.isolated = 1'b1;
    f = fabric_frame(job.frame, fi_back_in_range());
    if (carry != 0) begin
      f.ts_rel = 1'b0;
      f.ts     = ts;
    end
    fi_plans.push_back(job);
    u_fabric.push(f);
    fi_finish_alone(job, prev);
    tb_check(fi_low_carry(job.rec) == 2'(carry),
             $sformatf("fault: frame admitted in cycle %0d has a low carry of %0d, %0d intended",
                       job.admit, $signed(fi_low_carry(job.rec)), carry));
  endtask

  // Every bit of the upper difference and the low carry, for each value of
  // the carry, flipped in the cycle of the range decision and, as often, in
  // one of the four cycles after it
  task fi_alone_upper(input int mode);
    fi_job       job;
    logic [31:0] prev[NUM_COUNTERS];
    int          repeats;
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_COUNTER_CTRL, 32'd1);
    fi_read_counters(prev);
    for (int carry = -1; carry <= 1; carry++) begin
      for (int point = FP_HIGH_DIFF; point <= FP_LOW_CARRY; point++) begin
        repeats = (point == FP_LOW_CARRY) ? 10 : 2;
        for (int k = 0; k < FP_WIDTH[point]; k++) begin
          for (int rep = 0; rep < repeats; rep++) begin
            apb.write(REG_RATE_RATIO, fi_rate_ratio());
            job           = fi_upset_job(fi_corrected_frame(mode), point);
            job.bit_index = k;
            job.after     = rep[0];
            fi_send_carry(job, carry, prev);
            if (!job.after) begin
              fi_upper_upsets[point][k][carry+1]++;
              if (job.stomped && job.counted[0]) fi_upper_detected[point][k][carry+1]++;
            end
          end
        end
      end
    end
    apb.write(REG_COUNTER_CTRL, 32'd1);
  endtask

  // ==========================================================================
  // Frames streamed back to back, with upsets of one register on most corrected
  // frames and the rate ratio rewritten under traffic
  // ==========================================================================
  task fi_stream(input int mode, input int point, input int upsets, input bit rr_writes);
    fi_job       job;
    tb_frame     f;
    bit          corrected;
    bit          done;
    int          planned;
    int          start;
    int          frames;
    logic [31:0] res_before[NUM_COUNTERS];
    logic [31:0] res_after[NUM_COUNTERS];
    string       moved;
    apb.write(REG_COUNTER_CTRL, 32'd1);
    fi_read_counters(res_before);
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
    start   = u_mac_tx.frames_admitted;
    planned = 0;
    frames  = 0;
    while (planned < upsets) begin
      f = fi_frame(mode, corrected);
      if (corrected && rng.chance(70)) begin
        job = fi_upset_job(f, point);
        planned++;
      end else begin
        job = new(f);
      end
      f.idle_before = rng.chance(80) ? 0 : rng.range(1, 3);
      fi_offer(job, fi_back_in_range());
      frames++;
    end
    done = 1'b0;
    fork
      begin
        while (rr_writes && !done) begin
          apb.write(REG_RATE_RATIO, fi_rate_ratio());
          repeat (fi_cfg_rng.range(0, 30)) @(posedge clk);
        end
      end
      begin
        wait_admitted(start + frames);
        done = 1'b1;
      end
    join
    wait_idle();
    fi_read_counters(res_after);
    moved = "";
    foreach (FP_CHECK_CNT[c]) begin
      moved = {moved, $sformatf(" %s +%0d", COUNTER_NAMES[FP_CHECK_CNT[c]],
                                res_after[FP_CHECK_CNT[c]] - res_before[FP_CHECK_CNT[c]])};
    end
    $display("%s: mode %0d, %0d frames streamed, %0d upsets of %s:%s", test_name, mode, frames,
             planned, FP_NAME[point], moved);
    apb.check_counters();
  endtask

  // ==========================================================================
  // Calibration: the cycle after admission from which each register holds the
  // frame's value, for every encapsulation
  // ==========================================================================
  task fi_calibrate();
    fi_job     jobs[$];
    fi_job     job;
    ptp_spec_t s;
    tb_frame   f;
    int        first;
    int        held;
    string     line;
    apb.write(REG_CTRL, 32'd2);
    apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
    for (int layout = 0; layout < FP_LAYOUTS; layout++) begin
      for (int rep = 0; rep < 3; rep++) begin
        apb.write(REG_RATE_RATIO, rng.next32());
        s           = ptp_default(layout / 3, layout % 3, 0);
        s.qinq_mask = rng.range(0, 3);
        s.corr      = rng.next64() >> 2;
        if (rep == 1) s.corr = -s.corr;
        f              = build_ptp(rng, s);
        f.link_delay   = 40'((rng.next64() >> 24) % (100 * ONE_US));
        f.asym         = rng.next32();
        f.sideband_set = 1'b1;
        job            = new(f);
        job.calibrate  = 1'b1;
        jobs.push_back(job);
        fi_offer(job, fi_back_in_range());
        fi_wait_finished(job);
        wait_idle(12);
      end
    end

    // the latest first write over the frames, so that every part is written
    foreach (fi_write[p, layout]) fi_write[p][layout] = -1;
    foreach (jobs[i]) begin
      for (int p = 0; p < FP_COUNT; p++) begin
        first = jobs[i].first_seen[p];
        if (first < 0) begin
          tb_error($sformatf("fault: %s never held the value of the frame admitted in cycle %0d",
                             FP_NAME[p], jobs[i].admit));
        end else if (first > fi_write[p][jobs[i].layout]) begin
          fi_write[p][jobs[i].layout] = first;
        end
      end
    end
    // The upper difference and the low carry are the same for most frames, so
    // the register holds the next frame's value before it is written. Their
    // window opens in the decision cycle, and an upset before the write would
    // be lost and fail the test.
    for (int layout = 0; layout < FP_LAYOUTS; layout++) begin
      fi_write[FP_HIGH_DIFF][layout] = FP_DECISION;
      fi_write[FP_LOW_CARRY][layout] = FP_DECISION;
    end

    // the windows of the counter rule open where the registers are written
    foreach (jobs[i]) begin
      for (int p = 0; p <= FP_SUM; p++) begin
        tb_check(fi_write[p][jobs[i].layout] == fi_rule_write(jobs[i], p),
                 $sformatf("fault: %s first holds the frame's value at +%0d, the rule gives +%0d",
                           FP_NAME[p], fi_write[p][jobs[i].layout], fi_rule_write(jobs[i], p)));
      end
    end
    $display("%s: cycles after admission in which each register holds the frame's value, by layout:",
             test_name);
    for (int p = 0; p < FP_COUNT; p++) begin
      line = "";
      for (int layout = 0; layout < FP_LAYOUTS; layout++) begin
        held = 99;
        foreach (jobs[i]) begin
          if (jobs[i].layout == layout && jobs[i].held_until[p] < held) held = jobs[i].held_until[p];
        end
        line = {line, $sformatf(" %0d..%0d", fi_write[p][layout], held)};
      end
      $display("  %s%s", FP_NAME[p], line);
    end
    apb.write(REG_RATE_RATIO, 32'd0);
  endtask

  // ==========================================================================
  // Reports
  // ==========================================================================
  task fi_report(input int point);
    string line;
    string checks;
    if (fi_upsets[point] == 0) return;
    $display("%s: %s: %0d upsets, %0d stomped, %0d not stomped and left as without the upset, %s",
             test_name, FP_NAME[point], fi_upsets[point], fi_stomped[point], fi_harmless[point],
             $sformatf("%0d not stomped and changed", fi_corrupt[point]));
    line = "";
    for (int k = 0; k < FP_OFFSETS; k++) begin
      if (fi_at[point][k] == 0) continue;
      line = {line, $sformatf(" +%0d %0d/%0d", k, fi_stomped_at[point][k], fi_at[point][k])};
    end
    $display("%s: %s: stomped of upsets by cycle after admission:%s", test_name, FP_NAME[point], line);
    if (fi_moved_out[point] != 0 || fi_moved_in[point] != 0) begin
      $display("%s: %s: range decision moved out of range %0d times, into range %0d times", test_name,
               FP_NAME[point], fi_moved_out[point], fi_moved_in[point]);
    end
    if (fi_after[point] != 0) begin
      $display("%s: %s: %0d upsets in the 4 cycles after the window", test_name, FP_NAME[point],
               fi_after[point]);
    end
    for (int index = 0; index < 32; index++) begin
      if (fi_attr[point][index] == 0) continue;
      checks = "";
      for (int c = 0; c < FP_CHECKS; c++) begin
        if (index[c]) checks = {checks, " ", COUNTER_NAMES[FP_CHECK_CNT[c]]};
      end
      $display("%s: %s: sent alone, %s, counted by%s: %0d frames, upset at +%0d..+%0d", test_name,
               FP_NAME[point], fi_state(index[4]), fi_or_none(checks),
               fi_attr[point][index], fi_attr_first[point][index], fi_attr_last[point][index]);
    end
  endtask

  task fi_check_egress_latency();
    tb_check(u_mac_tx.latency_seen.size() == 1 && u_mac_tx.latency_seen.exists(EGR_LAT),
             $sformatf("egress latency not a single value of %0d cycles", EGR_LAT));
  endtask

  // ==========================================================================
  // fault_results: upsets of the residence, product, scaled term, delta and sum
  // ==========================================================================
  task test_fault_results();
    int e2e_points[5] = '{FP_RESIDENCE, FP_PRODUCT, FP_SCALED, FP_DELTA_E2E, FP_SUM};
    int p2p_points[5] = '{FP_RESIDENCE, FP_PRODUCT, FP_SCALED, FP_DELTA_SYNC, FP_SUM};
    set_watchdog(500000);
    fi_start();
    fi_calibrate();
    foreach (e2e_points[i]) fi_alone(1, e2e_points[i], (e2e_points[i] == FP_DELTA_E2E) ? 60 : 30, 1'b0);
    foreach (p2p_points[i]) fi_alone(2, p2p_points[i], (p2p_points[i] == FP_DELTA_SYNC) ? 60 : 30, 1'b0);
    fi_alone_range_bits(1, 1'b0);
    fi_alone_range_bits(2, 1'b0);
    fi_alone_upper(1);
    fi_alone_upper(2);
    for (int round = 0; round < 4; round++) begin
      foreach (e2e_points[i]) fi_stream(1, e2e_points[i], (e2e_points[i] == FP_DELTA_E2E) ? 80 : 40, 1'b1);
      foreach (p2p_points[i]) fi_stream(2, p2p_points[i], (p2p_points[i] == FP_DELTA_SYNC) ? 80 : 40, 1'b1);
    end
    fi_end();
    foreach (e2e_points[i]) fi_report(e2e_points[i]);
    fi_report(FP_DELTA_SYNC);
    fi_report(FP_HIGH_DIFF);
    fi_report(FP_LOW_CARRY);
    fi_check_upper();
    for (int p = 0; p <= FP_SUM; p++) begin
      if (p == FP_OP_RES || p == FP_OP_RR) continue;
      tb_check(fi_upsets[p] >= 300, $sformatf("fault: only %0d upsets of %s", fi_upsets[p], FP_NAME[p]));
      tb_check(fi_stomped[p] != 0, $sformatf("fault: no upset of %s was stomped", FP_NAME[p]));
    end
    tb_check(fi_moved_out[FP_RESIDENCE] >= 8,
             $sformatf("fault: only %0d range decisions moved out of range by an upset",
                       fi_moved_out[FP_RESIDENCE]));
    tb_check(fi_after[FP_DELTA_E2E] != 0 && fi_after[FP_DELTA_SYNC] != 0,
             "fault: no upset of the held delta after its window");
    fi_check_egress_latency();
  endtask

  // Each bit of the upper difference and the low carry, in every carry value
  // that the bit can be flipped from, stomped and counted at the residence check
  task fi_check_upper();
    int unsigned upsets;
    int unsigned detected;
    int unsigned missing;
    for (int p = FP_HIGH_DIFF; p <= FP_LOW_CARRY; p++) begin
      upsets   = 0;
      detected = 0;
      missing  = 0;
      for (int k = 0; k < FP_WIDTH[p]; k++) begin
        for (int c = 0; c < FP_CARRIES; c++) begin
          upsets   += fi_upper_upsets[p][k][c];
          detected += fi_upper_detected[p][k][c];
          if (fi_upper_upsets[p][k][c] == 0) missing++;
        end
      end
      $display("%s: %s: %0d upsets in the decision cycle, %0d stomped and counted in %s, %s",
               test_name, FP_NAME[p], upsets, detected, COUNTER_NAMES[CNT_RES_ERR_RESIDENCE],
               $sformatf("%0d of %0d bit and carry cases not reached", missing, FP_WIDTH[p] * FP_CARRIES));
      tb_check(missing == 0, $sformatf("fault: %0d bit and carry cases of %s not upset", missing, FP_NAME[p]));
      tb_check(detected == upsets,
               $sformatf("fault: %0d of %0d upsets of %s in the decision cycle not detected",
                         upsets - detected, upsets, FP_NAME[p]));
      tb_check(fi_after[p] != 0, $sformatf("fault: no upset of %s after the decision cycle", FP_NAME[p]));
    end
  endtask

  // ==========================================================================
  // fault_rr0: upsets of the residence with a rate ratio of zero
  // ==========================================================================
  task test_fault_rr0();
    set_watchdog(300000);
    fi_start();
    fi_calibrate();
    fi_alone(1, FP_RESIDENCE, 60, 1'b1);
    fi_alone(2, FP_RESIDENCE, 60, 1'b1);
    fi_alone_range_bits(1, 1'b1);
    fi_alone_range_bits(2, 1'b1);
    apb.write(REG_RATE_RATIO, 32'd0);
    for (int round = 0; round < 2; round++) begin
      fi_stream(1, FP_RESIDENCE, 60, 1'b0);
      fi_stream(2, FP_RESIDENCE, 60, 1'b0);
    end
    fi_end();
    fi_report(FP_RESIDENCE);
    tb_check(fi_upsets[FP_RESIDENCE] >= 300,
             $sformatf("fault: only %0d upsets of the residence", fi_upsets[FP_RESIDENCE]));
    tb_check(fi_stomped[FP_RESIDENCE] != 0, "fault: no upset of the residence was stomped");
    tb_check(fi_moved_out[FP_RESIDENCE] >= 8,
             $sformatf("fault: only %0d range decisions moved out of range by an upset",
                       fi_moved_out[FP_RESIDENCE]));
    fi_check_egress_latency();
  endtask

  // ==========================================================================
  // fault_range: residences out of range, without and with upsets
  // ==========================================================================
  // Residence 2 ms or more in the past, or a timestamp at least 1 us ahead
  function longint unsigned fi_back_out_of_range();
    if (rng.chance(50)) return 2 * ONE_MS + (rng.next64() >> 24) % ONE_MS;
    return 64'd0 - ONE_US - (rng.next64() >> 24) % ONE_MS;
  endfunction

  task fi_range_phase(input int mode, input int frames, input int upset_percent,
                         inout int corrected_out, inout int upsets[FP_COUNT]);
    int      points[6] = '{FP_RESIDENCE, FP_PRODUCT, FP_SCALED, FP_DELTA_E2E, FP_DELTA_SYNC, FP_SUM};
    fi_job   job;
    tb_frame f;
    bit      corrected;
    bit      done;
    int      start;
    apb.write(REG_COUNTER_CTRL, 32'd1);
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
    start = u_mac_tx.frames_admitted;
    for (int i = 0; i < frames; i++) begin
      f   = fi_frame(mode, corrected);
      job = new(f);
      if (rng.chance(20)) begin
        fi_offer(job, fi_back_in_range());
        continue;
      end
      if (corrected) corrected_out++;
      if (rng.chance(upset_percent)) begin
        job.point       = points[rng.below(6)];
        job.bit_index   = (job.point == FP_RESIDENCE && rng.chance(50)) ?
                          rng.range(FP_RANGE_LO, FP_RANGE_HI) : rng.below(FP_WIDTH[job.point]);
        job.check_value = job.point == FP_RESIDENCE;
        job.own_check   = 1'b1;
        upsets[job.point]++;
      end
      fi_offer(job, fi_back_out_of_range());
    end
    done = 1'b0;
    fork
      begin
        while (!done) begin
          apb.write(REG_RATE_RATIO, fi_rate_ratio() | 32'd1);
          repeat (fi_cfg_rng.range(0, 30)) @(posedge clk);
        end
      end
      begin
        wait_admitted(start + frames);
        done = 1'b1;
      end
    join
    wait_idle();
    apb.check_counters();
  endtask

  // Residences of 2^k to 2^k + 2^35 for k = 36 to 39, each with bit k of the
  // residence register flipped at every cycle of its window. Flipped in the
  // cycle of the range decision, the residence reads as one in range.
  task fi_range_low_bits(input int mode, inout int corrected_out, inout int upsets[FP_COUNT]);
    fi_job job;
    bit    done;
    int    start;
    int    frames;
    apb.write(REG_COUNTER_CTRL, 32'd1);
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, 32'd0);
    start  = u_mac_tx.frames_admitted;
    frames = 0;
    for (int k = 36; k < 40; k++) begin
      for (int offset = fi_write[FP_RESIDENCE][0]; offset < KT_DELTA_CYCLE; offset++) begin
        job              = new(build_ptp(rng, ptp_default(ENC_L2, 0, 0)));
        job.point        = FP_RESIDENCE;
        job.bit_index    = k;
        job.fixed_offset = offset;
        job.check_value  = 1'b1;
        job.own_check    = 1'b1;
        fi_offer(job, (64'd1 << k) + 64'd1024 * ONE_NS + (rng.next64() >> 29));
        upsets[FP_RESIDENCE]++;
        corrected_out++;
        frames++;
      end
    end
    done = 1'b0;
    fork
      begin
        while (!done) begin
          apb.write(REG_RATE_RATIO, fi_rate_ratio() | 32'd1);
          repeat (fi_cfg_rng.range(0, 30)) @(posedge clk);
        end
      end
      begin
        wait_admitted(start + frames);
        done = 1'b1;
      end
    join
    wait_idle();
    apb.check_counters();
  endtask

  task test_fault_range();
    int    upsets[FP_COUNT];
    int    corrected_out;
    int    range_before;
    int    stomped_before;
    int    range_seen;
    int    stomped_seen;
    string line;
    set_watchdog(200000);
    fi_start();
    fi_calibrate();
    foreach (upsets[p]) upsets[p] = 0;

    // without upsets
    range_before   = sb.frames_range;
    stomped_before = sb.frames_stomped;
    corrected_out  = 0;
    fi_range_phase(1, 200, 0, corrected_out, upsets);
    fi_range_phase(2, 200, 0, corrected_out, upsets);
    $display("%s: without upsets, %0d corrected frames out of range", test_name, corrected_out);
    tb_check(sb.frames_range - range_before == corrected_out,
             $sformatf("fault: %0d corrected frames out of range seen, %0d sent",
                       sb.frames_range - range_before, corrected_out));
    tb_check(sb.frames_stomped - stomped_before == corrected_out,
             $sformatf("fault: %0d frames stomped, %0d corrected frames out of range sent",
                       sb.frames_stomped - stomped_before, corrected_out));

    // with an upset on most frames out of range, those frames checked here
    range_before   = sb.frames_range + fi_frames_range;
    stomped_before = sb.frames_stomped + fi_frames_stomped;
    corrected_out  = 0;
    fi_range_phase(1, 300, 60, corrected_out, upsets);
    fi_range_phase(2, 300, 60, corrected_out, upsets);
    fi_range_low_bits(1, corrected_out, upsets);
    fi_range_low_bits(2, corrected_out, upsets);
    fi_end();
    line = "";
    foreach (upsets[p]) begin
      if (upsets[p] != 0) line = {line, $sformatf(" %s %0d", FP_NAME[p], upsets[p])};
    end
    $display("%s: with upsets, %0d corrected frames out of range, upsets:%s", test_name,
             corrected_out, line);
    for (int p = 0; p < FP_COUNT; p++) fi_report(p);
    range_seen   = sb.frames_range + fi_frames_range - range_before;
    stomped_seen = sb.frames_stomped + fi_frames_stomped - stomped_before;
    tb_check(range_seen == corrected_out,
             $sformatf("fault: %0d corrected frames out of range seen, %0d sent", range_seen,
                       corrected_out));
    tb_check(stomped_seen == corrected_out,
             $sformatf("fault: %0d frames stomped, %0d corrected frames out of range sent",
                       stomped_seen, corrected_out));
    tb_check(fi_moved_in[FP_RESIDENCE] >= 8,
             $sformatf("fault: only %0d range decisions moved into range by an upset",
                       fi_moved_in[FP_RESIDENCE]));
    fi_check_egress_latency();
  endtask

  // ==========================================================================
  // fault_missrate: operand upsets escape when the other operand is 0 mod 651
  // ==========================================================================
  task test_fault_missrate();
    localparam int PER_OPERAND = 16000;
    localparam int BLOCK       = 4000;
    fi_job       job;
    ptp_spec_t   s;
    logic [31:0] rate_ratio;
    int          start;
    int          point;
    int          escapes;
    real         rate;
    set_watchdog(64'(PER_OPERAND) * 2 * 16 + 100000);
    fi_start();
    fi_calibrate();
    configure(1, rng.next32() & 32'h000F_FFFF, 32'd0);
    start = u_mac_tx.frames_admitted;
    for (int i = 0; i < 2 * PER_OPERAND; i++) begin
      // the rate ratio of a frame is written once the frame ahead is admitted
      wait_admitted(start + i);
      if (i % BLOCK == 0 && i != 0) begin
        wait_idle();
        apb.check_counters();
      end
      point      = (i % 2 == 0) ? FP_OP_RES : FP_OP_RR;
      rate_ratio = rng.next32();
      apb.write(REG_RATE_RATIO, rate_ratio);
      s              = ptp_default(ENC_L2, 0, 0);
      s.corr         = random_corr() >> 8;
      job            = fi_upset_job(build_ptp(rng, s), point);
      job.rate_ratio = rate_ratio;
      fi_offer(job, rng.next64() & 64'h7_FFFF_FFFF);
    end
    wait_idle();
    apb.check_counters();
    fi_end();
    fi_report(FP_OP_RES);
    fi_report(FP_OP_RR);
    for (int p = FP_OP_RES; p <= FP_OP_RR; p++) begin
      escapes = fi_upsets[p] - fi_stomped[p];
      rate    = real'(escapes) / real'(fi_upsets[p]);
      $display("%s: %s: %0d escapes in %0d upsets, rate %0.6f (1/%0.1f), %s", test_name,
               FP_NAME[p], escapes, fi_upsets[p], rate, (escapes == 0) ? 0.0 : 1.0 / rate,
               $sformatf("other operand 0 mod %0d in %0d, bounds 1/%0d to 1/%0.1f", FP_MOD,
                         fi_escapes_expected[p], 2 * FP_MOD, FP_MOD / 2.0));
      tb_check(fi_upsets[p] >= 14000, $sformatf("fault: only %0d upsets of %s", fi_upsets[p], FP_NAME[p]));
      tb_check(rate >= 1.0 / (2.0 * FP_MOD) && rate <= 2.0 / FP_MOD,
               $sformatf("fault: escape rate of %s outside 1/%0d to 1/%0.1f", FP_NAME[p], 2 * FP_MOD,
                         FP_MOD / 2.0));
      tb_check(fi_wrong_outcome[p] == 0,
               $sformatf("fault: %0d upsets of %s disagree with the other operand mod %0d",
                         fi_wrong_outcome[p], FP_NAME[p], FP_MOD));
    end
  endtask

  // ==========================================================================
  // fault_back_to_back: held delta upsets with the next frame admitted at once
  // ==========================================================================
  // Corrected frame of the mode. A third of the longer ones end with their
  // correctionField, so that the correction beat is the last beat.
  function tb_frame pair_frame(input int mode);
    tb_frame   f;
    tb_parse_t ps;
    f  = fi_corrected_frame(mode);
    ps = tb_parse(f.data);
    if (ps.p + 16 >= 64 && rng.chance(33)) begin
      while (f.len() > ps.p + 16) void'(f.data.pop_back());
    end
    return f;
  endfunction

  function bit saturated_in_model(input fi_job job);
    byte unsigned exp[$];
    int           flags;
    model_egress(job.rec.data, job.rec.departure, job.rec.ts, job.rec.link_delay, job.rec.asym,
                 job.rec.mode, job.rec.latency, job.rec.rate_ratio, exp, flags);
    return (flags & FLAG_SATURATED) != 0;
  endfunction

  // Two corrected frames from an idle port. The second is admitted in the
  // cycle after the first one's last beat, because from a credit of 0 a frame
  // of 57 bytes or more leaves at most PACE_OVERHEAD, below 8 for 0 to 7.
  task send_pair(input int mode, input int point, input int kind, inout logic [31:0] prev[NUM_COUNTERS]);
    fi_job       first;
    fi_job       second;
    fi_job       upset;
    fi_job       clean;
    logic [31:0] now[NUM_COUNTERS];
    int unsigned diff[NUM_COUNTERS];
    int unsigned want[NUM_COUNTERS];
    int          window_lo;
    int          window_hi;
    int          offset;
    bit          after_sum;
    string       problem;

    first           = new(pair_frame(mode));
    second          = new(pair_frame(mode));
    first.isolated  = 1'b1;
    second.isolated = 1'b1;
    upset           = (kind == PAIR_SECOND) ? second : first;
    clean           = (kind == PAIR_SECOND) ? first : second;
    upset.point       = point;
    upset.bit_index   = rng.below(FP_WIDTH[point]);
    upset.check_value = 1'b1;
    upset.own_check   = 1'b1;

    // the first delta is held until the second one loads
    window_lo = fi_write[point][first.layout];
    window_hi = first.beats + fi_write[point][second.layout] - 1;
    case (kind)
      PAIR_RANDOM: first.fixed_offset = rng.range(window_lo, window_hi);
      PAIR_FIRST:  first.fixed_offset = window_lo;
      PAIR_LAST:   first.fixed_offset = window_hi;
      default:   second.fixed_offset = fi_write[point][second.layout];
    endcase

    fi_offer(first, fi_back_in_range());
    fi_offer(second, fi_back_in_range());
    fi_wait_finished(upset);
    wait_idle(20);
    fi_read_counters(now);

    tb_check(second.admit == first.admit + 64'(first.beats),
             $sformatf("fault: frame of %0d beats admitted in cycle %0d, the next one in cycle %0d (%s)",
                       first.beats, first.admit, second.admit, "expected straight after its last beat"));

    // counters of the pair, the upset frame's from the counter rule
    offset    = upset.fixed_offset;
    after_sum = offset >= fi_write[FP_SUM][upset.layout];
    foreach (want[i]) want[i] = upset.count[i];
    want[CNT_EGR_FRAMES_IN]  += 2;
    want[CNT_EGR_FRAMES_OUT] += 2;
    want[CNT_CORRECTED]      += 1;
    want[CNT_SATURATED]      += int'(saturated_in_model(clean));
    problem = "";
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      diff[i] = now[i] - prev[i];
      if (diff[i] != want[i]) begin
        problem = {problem, $sformatf(" %s +%0d (expected +%0d)", COUNTER_NAMES[i], diff[i], want[i])};
      end
    end
    tb_check(problem == "", $sformatf("fault: %s, %s, counters:%s", fi_describe(upset),
                                      PAIR_NAME[kind], problem));
    tb_check(upset.count[CNT_RES_ERR_DELTA] == 1,
             $sformatf("fault: %s, %s, outside the delta check by the counter rule",
                       fi_describe(upset), PAIR_NAME[kind]));
    prev = now;

    pair_upsets[kind]++;
    if (upset.stomped) pair_stomped[kind]++;
    if (diff[CNT_RES_ERR_CORRECTION] != 0) pair_corr[kind]++;
    if (kind != PAIR_SECOND && offset < FP_OFFSETS) begin
      pair_at[offset]++;
      if (upset.stomped) pair_stomped_at[offset]++;
      if (diff[CNT_RES_ERR_CORRECTION] != 0) pair_corr_at[offset]++;
      if (after_sum) pair_after_sum++;
    end
  endtask

  // Every frame corrected and followed without a gap, at an overhead of 0,
  // with an upset of the held delta in half of them inside the cycles before
  // the next delta loads
  task send_stream(input int mode, input int point, input int frames);
    fi_job       jobs[$];
    fi_job       job;
    int          start;
    int          upsets;
    int          gaps;
    logic [31:0] delta_before;
    logic [31:0] delta_after;
    apb.write(REG_PACE_OVERHEAD, 32'd0);
    apb.write(REG_CTRL, 32'(mode));
    apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
    apb.write(REG_RATE_RATIO, fi_rate_ratio());
    apb.read(REG_COUNTER_BASE + 12'(4 * CNT_RES_ERR_DELTA), delta_before);
    for (int i = 0; i < frames; i++) begin
      job = new(pair_frame(mode));
      jobs.push_back(job);
    end
    upsets = 0;
    for (int i = 0; i < frames; i++) begin
      job = jobs[i];
      if (rng.chance(50)) begin
        job.point        = point;
        job.bit_index    = rng.below(FP_WIDTH[point]);
        job.check_value  = 1'b1;
        job.own_check    = 1'b1;
        job.fixed_offset = rng.range(fi_write[point][job.layout],
                                     job.beats + fi_write[point][jobs[(i + 1) % frames].layout] - 1);
        upsets++;
      end
    end
    start = u_mac_tx.frames_admitted;
    foreach (jobs[i]) fi_offer(jobs[i], fi_back_in_range());
    wait_admitted(start + frames);
    wait_idle();
    apb.check_counters();
    apb.read(REG_COUNTER_BASE + 12'(4 * CNT_RES_ERR_DELTA), delta_after);
    gaps = 0;
    for (int i = 1; i < frames; i++) begin
      if (jobs[i].admit != jobs[i-1].admit + 64'(jobs[i-1].beats)) gaps++;
    end
    $display("%s: mode %0d, %0d frames streamed without a gap, %0d upsets of %s, %s +%0d", test_name,
             mode, frames, upsets, FP_NAME[point], COUNTER_NAMES[CNT_RES_ERR_DELTA], delta_after - delta_before);
    tb_check(gaps == 0, $sformatf("fault: %0d of %0d streamed frames not admitted straight after the one ahead",
                                  gaps, frames - 1));
    tb_check(delta_after - delta_before == upsets,
             $sformatf("fault: %s moved by %0d for %0d upsets of the held delta",
                       COUNTER_NAMES[CNT_RES_ERR_DELTA], delta_after - delta_before, upsets));
    apb.write(REG_PACE_OVERHEAD, 32'd24);
  endtask

  task test_fault_back_to_back();
    localparam int PAIRS = 120;
    logic [31:0] prev[NUM_COUNTERS];
    int          point;
    int          kind;
    string       line;
    set_watchdog(250000);
    fi_start();
    fi_calibrate();
    $display("%s: held delta from admission + %0d, sum from + %0d, untagged L2 frames", test_name,
             fi_write[FP_DELTA_E2E][0], fi_write[FP_SUM][0]);

    // pairs sent alone, counters read after each
    for (int mode = 1; mode <= 2; mode++) begin
      point = (mode == 2) ? FP_DELTA_SYNC : FP_DELTA_E2E;
      apb.write(REG_CTRL, 32'(mode));
      apb.write(REG_LATENCY, rng.next32() & 32'h000F_FFFF);
      apb.write(REG_COUNTER_CTRL, 32'd1);
      fi_read_counters(prev);
      for (int k = 0; k < PAIRS; k++) begin
        kind = (k < PAIRS / 2) ? PAIR_RANDOM : k % PAIR_KINDS;
        apb.write(REG_PACE_OVERHEAD, 32'(rng.range(0, 7)));
        apb.write(REG_RATE_RATIO, fi_rate_ratio());
        send_pair(mode, point, kind, prev);
      end
      apb.write(REG_COUNTER_CTRL, 32'd1);
    end

    // continuous streams, counters checked against the scoreboard
    for (int round = 0; round < 2; round++) begin
      send_stream(1, FP_DELTA_E2E, 150);
      send_stream(2, FP_DELTA_SYNC, 150);
    end
    fi_end();

    for (int k = 0; k < PAIR_KINDS; k++) begin
      $display("%s: pairs, %s: %0d upsets, %0d stomped, %0d counted in %s", test_name, PAIR_NAME[k],
               pair_upsets[k], pair_stomped[k], pair_corr[k], COUNTER_NAMES[CNT_RES_ERR_CORRECTION]);
      tb_check(pair_upsets[k] >= 20, $sformatf("fault: only %0d pairs of kind %s", pair_upsets[k], PAIR_NAME[k]));
    end
    line = "";
    for (int k = 0; k < FP_OFFSETS; k++) begin
      if (pair_at[k] == 0) continue;
      line = {line, $sformatf(" +%0d %0d/%0d/%0d", k, pair_stomped_at[k], pair_corr_at[k], pair_at[k])};
    end
    $display("%s: upsets of the first delta by cycle after admission, stomped/correction counted/all:%s",
             test_name, line);
    $display("%s: %0d upsets of the first delta after its sum was formed", test_name, pair_after_sum);
    tb_check(pair_after_sum >= 20,
             $sformatf("fault: only %0d upsets of the first delta after its sum was formed", pair_after_sum));
    fi_report(FP_DELTA_E2E);
    fi_report(FP_DELTA_SYNC);
    apb.write(REG_PACE_OVERHEAD, 32'd24);
    fi_check_egress_latency();
  endtask

endclass
