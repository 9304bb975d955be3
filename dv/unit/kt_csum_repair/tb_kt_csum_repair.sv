// ============================================================================
// tb_kt_csum_repair.sv : incremental UDP checksum unit test
// ============================================================================
module tb_kt_csum_repair;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int unsigned RANDOM_DATAGRAMS = 4000;
  localparam int unsigned DIRECTED_REPEATS = 50;
  localparam int unsigned MAX_GAP = 4;
  localparam int unsigned MIN_PAYLOAD = 34;
  localparam int unsigned MAX_PAYLOAD = 120;
  localparam int unsigned UDP_HEADER = 8;
  localparam int unsigned CORR_OFFSET = UDP_HEADER + 8;  // in the UDP datagram
  localparam int unsigned CSUM_OFFSET = 6;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam string TB_NAME = "tb_kt_csum_repair";

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bit     ipv4;
    bytes_t pseudo;    // pseudo-header
    bytes_t datagram;  // UDP header and payload, checksum zero
  } datagram_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                 clk_i;
  logic                 rst_ni;
  logic                 capture_i;
  logic [          1:0] word_i;
  logic [KT_DATA_W-1:0] data_i;
  logic                 start_i;
  logic                 ipv4_i;
  logic [KT_CORR_W-1:0] old_i;
  logic [KT_CORR_W-1:0] new_i;
  logic [KT_CSUM_W-1:0] csum_o;
  logic                 valid_o;

  kt_csum_repair u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .capture_i(capture_i),
    .word_i   (word_i),
    .data_i   (data_i),
    .start_i  (start_i),
    .ipv4_i   (ipv4_i),
    .old_i    (old_i),
    .new_i    (new_i),
    .csum_o   (csum_o),
    .valid_o  (valid_o)
  );

  `include "tb_unit.svh"

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  `include "tb_random.svh"

  // ==========================================================================
  // Datagrams and the checksum from scratch
  // ==========================================================================
  function automatic datagram_t random_datagram(input bit ipv4);
    datagram_t   item;
    int unsigned payload;
    int unsigned length;
    item.ipv4 = ipv4;
    payload   = MIN_PAYLOAD + random_below(MAX_PAYLOAD - MIN_PAYLOAD + 1);
    length    = UDP_HEADER + payload;

    // Addresses, then zero, protocol and length
    item.pseudo = {};
    repeat (ipv4 ? 8 : 32) item.pseudo.push_back(8'(next_random()));
    if (ipv4) begin
      item.pseudo.push_back(8'd0);
      item.pseudo.push_back(KT_IP_UDP);
      item.pseudo.push_back(8'(length >> 8));
      item.pseudo.push_back(8'(length));
    end else begin
      item.pseudo.push_back(8'(length >> 24));
      item.pseudo.push_back(8'(length >> 16));
      item.pseudo.push_back(8'(length >> 8));
      item.pseudo.push_back(8'(length));
      repeat (3) item.pseudo.push_back(8'd0);
      item.pseudo.push_back(KT_IP_UDP);
    end

    // Ports, length, zero checksum, payload
    item.datagram = {};
    item.datagram.push_back(8'(next_random()));
    item.datagram.push_back(8'(next_random()));
    item.datagram.push_back(8'(KT_UDP_EVENT >> 8));
    item.datagram.push_back(8'(KT_UDP_EVENT));
    item.datagram.push_back(8'(length >> 8));
    item.datagram.push_back(8'(length));
    item.datagram.push_back(8'd0);
    item.datagram.push_back(8'd0);
    repeat (payload) item.datagram.push_back(8'(next_random()));
    return item;
  endfunction

  function automatic void put_correction(ref datagram_t item, input logic [KT_CORR_W-1:0] value);
    for (int i = 0; i < KT_CORR_W / 8; i++) begin
      item.datagram[CORR_OFFSET+i] = value[KT_CORR_W-8-8*i+:8];
    end
  endfunction

  // Plain 32-bit sum of big-endian words, an odd byte padded with zero
  function automatic longint unsigned word_sum(input bytes_t data);
    longint unsigned sum;
    sum = 0;
    for (int i = 0; i < data.size(); i += 2) begin
      sum += (longint'(data[i]) << 8) + ((i + 1 < data.size()) ? longint'(data[i+1]) : 0);
    end
    return sum;
  endfunction

  function automatic bytes_t value_bytes(input logic [KT_CORR_W-1:0] value);
    bytes_t data;
    data = {};
    for (int i = 0; i < KT_CORR_W / 8; i++) begin
      data.push_back(value[KT_CORR_W-8-8*i+:8]);
    end
    return data;
  endfunction

  function automatic logic [15:0] fold(input longint unsigned sum);
    while (sum > 64'hFFFF) begin
      sum = (sum & 64'hFFFF) + (sum >> 16);
    end
    return 16'(sum);
  endfunction

  // UDP checksum as a sender computes it, zero sent as all ones
  function automatic logic [15:0] scratch_checksum(input datagram_t item);
    logic [15:0] value;
    value = ~fold(word_sum(item.pseudo) + word_sum(item.datagram));
    return (value == 16'h0000) ? 16'hFFFF : value;
  endfunction

  // HC' = ~(~HC + ~m + m') over the four words, zero sent as all ones
  function automatic logic [15:0] formula_checksum(input logic [15:0] hc,
                                                   input logic [KT_CORR_W-1:0] old_value,
                                                   input logic [KT_CORR_W-1:0] new_value);
    logic [15:0] hc_inverse;
    logic [15:0] value;
    hc_inverse = ~hc;
    value = ~fold(longint'(hc_inverse) + word_sum(value_bytes(~old_value)) +
                  word_sum(value_bytes(new_value)));
    return (value == 16'h0000) ? 16'hFFFF : value;
  endfunction

  // One's-complement difference a - b, with 0 and 0xFFFF equal
  function automatic int unsigned ones_difference(input logic [15:0] a, input logic [15:0] b);
    return int'((longint'(a) + 64'hFFFF - longint'(b)) % 64'hFFFF);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned zero_results;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic drive_idle();
    capture_i = 1'b0;
    start_i   = 1'b0;
    word_i    = 2'(next_random());
    data_i    = next_random();
    ipv4_i    = 1'(next_random());
    old_i     = next_random();
    new_i     = next_random();
  endtask

  // Capture HC from a beat, repair with the old and new correction and
  // compare with what is expected
  task automatic repair(input logic [15:0] hc, input logic [KT_CORR_W-1:0] old_value,
                        input logic [KT_CORR_W-1:0] new_value, input bit ipv4,
                        input logic [15:0] expected, input string what);
    logic [1:0] word;
    word = 2'(next_random());
    @(negedge clk_i);
    drive_idle();
    capture_i           = 1'b1;
    word_i              = word;
    data_i[16*word+:16] = {hc[7:0], hc[15:8]};
    repeat (1 + random_below(
        MAX_GAP
    )) begin
      @(negedge clk_i);
      drive_idle();
    end
    start_i = 1'b1;
    ipv4_i  = ipv4;
    old_i   = old_value;
    new_i   = new_value;
    @(negedge clk_i);
    drive_idle();
    #1;
    check(!valid_o, {what, ": checksum valid one cycle after start"});
    @(negedge clk_i);
    drive_idle();
    #1;
    check(valid_o, {what, ": checksum not valid two cycles after start"});
    check(
        csum_o == expected, $sformatf(
        "%s: HC %h old %h new %h: %h, expected %h", what, hc, old_value, new_value, csum_o, expected
        ));
    if (expected == 16'hFFFF) begin
      zero_results++;
    end
  endtask

  // A datagram whose correction changes, checked against the checksum of
  // the new datagram from scratch
  task automatic random_update(input bit ipv4);
    datagram_t                 item;
    logic      [KT_CORR_W-1:0] old_value;
    logic      [KT_CORR_W-1:0] new_value;
    logic      [         15:0] hc;
    item      = random_datagram(ipv4);
    old_value = next_random();
    new_value = (random_below(4) == 0) ? KT_CORR_MAX : next_random();
    put_correction(item, old_value);
    hc = scratch_checksum(item);
    put_correction(item, new_value);
    repair(hc, old_value, new_value, ipv4, scratch_checksum(item), "update");
  endtask

  // The new datagram sums to 0xFFFF, so its checksum computes as zero
  task automatic zero_result(input bit ipv4);
    datagram_t                 item;
    logic      [KT_CORR_W-1:0] old_value;
    logic      [KT_CORR_W-1:0] new_value;
    logic      [         15:0] hc;
    logic      [         15:0] partial;
    item      = random_datagram(ipv4);
    old_value = next_random();
    new_value = next_random();
    put_correction(item, new_value);
    item.datagram[CORR_OFFSET+8] = 8'd0;
    item.datagram[CORR_OFFSET+9] = 8'd0;
    partial = fold(word_sum(item.pseudo) + word_sum(item.datagram));
    item.datagram[CORR_OFFSET+8] = 8'(~partial >> 8);
    item.datagram[CORR_OFFSET+9] = 8'(~partial);
    check(fold(word_sum(item.pseudo) + word_sum(item.datagram)) == 16'hFFFF,
          "zero-result datagram not built");
    put_correction(item, old_value);
    hc = scratch_checksum(item);
    put_correction(item, new_value);
    check(scratch_checksum(item) == 16'hFFFF, "zero result not sent as all ones by the model");
    repair(hc, old_value, new_value, ipv4, 16'hFFFF, "zero result");
  endtask

  // The old datagram sums to 0xFFFF, so it arrived with all ones
  task automatic ones_on_arrival(input bit ipv4);
    datagram_t                 item;
    logic      [KT_CORR_W-1:0] old_value;
    logic      [KT_CORR_W-1:0] new_value;
    logic      [         15:0] partial;
    item      = random_datagram(ipv4);
    old_value = next_random();
    new_value = next_random();
    put_correction(item, old_value);
    item.datagram[CORR_OFFSET+8] = 8'd0;
    item.datagram[CORR_OFFSET+9] = 8'd0;
    partial = fold(word_sum(item.pseudo) + word_sum(item.datagram));
    item.datagram[CORR_OFFSET+8] = 8'(~partial >> 8);
    item.datagram[CORR_OFFSET+9] = 8'(~partial);
    check(scratch_checksum(item) == 16'hFFFF, "all-ones arrival not built");
    put_correction(item, new_value);
    repair(16'hFFFF, old_value, new_value, ipv4, scratch_checksum(item), "all ones on arrival");
  endtask

  // A wrong checksum stays wrong by the same one's-complement amount
  task automatic bad_on_arrival(input bit ipv4);
    datagram_t                 item;
    logic      [KT_CORR_W-1:0] old_value;
    logic      [KT_CORR_W-1:0] new_value;
    logic      [         15:0] good_old;
    logic      [         15:0] bad_old;
    logic      [         15:0] good_new;
    item      = random_datagram(ipv4);
    old_value = next_random();
    new_value = next_random();
    put_correction(item, old_value);
    good_old = scratch_checksum(item);
    do begin
      bad_old = 16'(next_random());
    end while ((bad_old == good_old) || (bad_old == 16'h0000));
    put_correction(item, new_value);
    good_new = scratch_checksum(item);

    @(negedge clk_i);
    drive_idle();
    capture_i     = 1'b1;
    word_i        = 2'd1;
    data_i[31:16] = {bad_old[7:0], bad_old[15:8]};
    @(negedge clk_i);
    drive_idle();
    start_i = 1'b1;
    ipv4_i  = ipv4;
    old_i   = old_value;
    new_i   = new_value;
    repeat (2) begin
      @(negedge clk_i);
      drive_idle();
    end
    #1;
    check(valid_o, "checksum not valid after a bad arrival");
    check(ones_difference(~csum_o, ~good_new) == ones_difference(~bad_old, ~good_old), $sformatf(
          "bad HC %h (good %h): out %h, good out %h, error not kept",
          bad_old,
          good_old,
          csum_o,
          good_new
          ));
  endtask

  initial begin
    longint unsigned seed;
    seed = plusarg_seed();
    $display("tb_kt_csum_repair: seed %0d", seed);
    rand_state   = 64'hBF58_476D_1CE4_E5B9 ^ 64'(seed);
    zero_results = 0;
    drive_idle();
    reset_for(3);
    #1;
    check(!valid_o, "checksum valid after reset");

    // IPv4 without a checksum keeps zero, IPv6 zero is a value like any other
    repeat (DIRECTED_REPEATS) begin
      repair(16'h0000, next_random(), next_random(), 1'b1, 16'h0000, "IPv4 zero kept");
    end
    repeat (DIRECTED_REPEATS) begin
      logic [KT_CORR_W-1:0] old_value;
      logic [KT_CORR_W-1:0] new_value;
      old_value = next_random();
      new_value = next_random();
      repair(16'h0000, old_value, new_value, 1'b0, formula_checksum(16'h0000, old_value, new_value),
             "IPv6 zero updated");
    end

    // Low half of the sum at 0xFFFF, so the end-around carry comes twice
    repeat (DIRECTED_REPEATS) begin
      logic            [KT_CORR_W-1:0] old_value;
      logic            [KT_CORR_W-1:0] new_value;
      logic            [         15:0] hc;
      longint unsigned                 words;
      old_value = next_random();
      new_value = next_random();
      words     = word_sum(value_bytes(~old_value)) + word_sum(value_bytes(new_value));
      hc        = ~(16'hFFFF - 16'(words));
      if (hc == 16'h0000) begin
        hc = 16'hFFFF;
      end
      repair(hc, old_value, new_value, 1'(next_random()), formula_checksum(hc, old_value, new_value
             ), "double end-around carry");
    end

    // Results of zero, all ones on arrival, wrong on arrival
    for (int ipv4 = 0; ipv4 < 2; ipv4++) begin
      repeat (DIRECTED_REPEATS) zero_result(1'(ipv4));
      repeat (DIRECTED_REPEATS) ones_on_arrival(1'(ipv4));
      repeat (DIRECTED_REPEATS) bad_on_arrival(1'(ipv4));
    end

    // Unchanged correction leaves the checksum alone
    repeat (DIRECTED_REPEATS) begin
      datagram_t                 item;
      logic      [KT_CORR_W-1:0] value;
      item  = random_datagram(1'(next_random()));
      value = next_random();
      put_correction(item, value);
      repair(scratch_checksum(item), value, value, item.ipv4, scratch_checksum(item),
             "unchanged correction");
    end

    repeat (RANDOM_DATAGRAMS) begin
      random_update(1'(next_random()));
    end

    check(zero_results >= 2 * DIRECTED_REPEATS, "too few zero results were exercised");
    finish_test();
  end

endmodule
