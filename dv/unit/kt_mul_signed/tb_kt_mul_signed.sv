// ============================================================================
// tb_kt_mul_signed.sv : multiplier and residue comparator unit test
// ============================================================================
module tb_kt_mul_signed;
  import kt_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned LATENCY         = 4;
  localparam int unsigned RANDOM_OPS      = 20000;
  localparam int unsigned BURST_OPS       = 4000;
  localparam int unsigned ZERO_RES_OPS    = 500;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam longint      ZERO_RESIDUE    = 3 * 7 * 31;
  localparam string       TB_NAME         = "tb_kt_mul_signed";

  localparam logic [KT_RESMUL_W-1:0] RES_MAX = '1;
  localparam logic [    KT_RR_W-1:0] RR_MIN  = {1'b1, {(KT_RR_W - 1) {1'b0}}};
  localparam logic [    KT_RR_W-1:0] RR_MAX  = {1'b0, {(KT_RR_W - 1) {1'b1}}};
  // verilog_format: on

  typedef struct {
    logic [KT_RESMUL_W-1:0] res;
    logic [KT_RR_W-1:0]     rr;
    longint unsigned        issued;
  } operation_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                   clk_i;
  logic                   rst_ni;
  logic                   valid_i;
  logic [KT_RESMUL_W-1:0] res_i;
  logic [    KT_RR_W-1:0] rr_i;
  logic [  KT_PROD_W-1:0] product_o;
  logic                   valid_o;

  kt_mul_signed u_dut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (valid_i),
    .res_i    (res_i),
    .rr_i     (rr_i),
    .product_o(product_o),
    .valid_o  (valid_o)
  );

  `include "tb_unit.svh"

  // ==========================================================================
  // Residue comparators
  // ==========================================================================
  // The product is compared with the prediction from the operand residues,
  // with a residue of the wrong value, with one bit flipped and with zero
  // residues written as all ones. The residence operand is compared as an
  // unsigned value against residues taken with the modulo operator.
  operation_t                   head;
  kt_res_t                      pred_product;
  kt_res_t                      pred_wrong;
  kt_res_t                      pred_alias;
  logic       [  KT_PROD_W-1:0] flip_mask;
  logic                         check_enable;
  logic                         mismatch_product;
  logic                         mismatch_wrong;
  logic                         mismatch_flip;
  logic                         mismatch_alias;
  logic                         mismatch_off;
  kt_res_t                      res_operand_res;
  logic       [KT_RESMUL_W-1:0] res_flip_mask;
  logic                         mismatch_res;
  logic                         mismatch_res_flip;

  kt_residue_check #(
    .WIDTH (KT_PROD_W),
    .SIGNED(1'b1)
  ) u_check_product (
    .value_i   (product_o),
    .expected_i(pred_product),
    .enable_i  (check_enable),
    .mismatch_o(mismatch_product)
  );

  kt_residue_check #(
    .WIDTH (KT_PROD_W),
    .SIGNED(1'b1)
  ) u_check_wrong (
    .value_i   (product_o),
    .expected_i(pred_wrong),
    .enable_i  (check_enable),
    .mismatch_o(mismatch_wrong)
  );

  kt_residue_check #(
    .WIDTH (KT_PROD_W),
    .SIGNED(1'b1)
  ) u_check_flip (
    .value_i   (product_o ^ flip_mask),
    .expected_i(pred_product),
    .enable_i  (check_enable),
    .mismatch_o(mismatch_flip)
  );

  kt_residue_check #(
    .WIDTH (KT_PROD_W),
    .SIGNED(1'b1)
  ) u_check_alias (
    .value_i   (product_o),
    .expected_i(pred_alias),
    .enable_i  (check_enable),
    .mismatch_o(mismatch_alias)
  );

  kt_residue_check #(
    .WIDTH (KT_PROD_W),
    .SIGNED(1'b1)
  ) u_check_off (
    .value_i   (product_o ^ flip_mask),
    .expected_i(pred_product),
    .enable_i  (1'b0),
    .mismatch_o(mismatch_off)
  );

  kt_residue_check #(
    .WIDTH (KT_RESMUL_W),
    .SIGNED(1'b0)
  ) u_check_res (
    .value_i   (head.res),
    .expected_i(res_operand_res),
    .enable_i  (check_enable),
    .mismatch_o(mismatch_res)
  );

  kt_residue_check #(
    .WIDTH (KT_RESMUL_W),
    .SIGNED(1'b0)
  ) u_check_res_flip (
    .value_i   (head.res ^ res_flip_mask),
    .expected_i(res_operand_res),
    .enable_i  (check_enable),
    .mismatch_o(mismatch_res_flip)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // Private xorshift generators give the same stimulus in every simulator.
  // The checks draw their flip positions from a generator of their own.
  logic [63:0] stim_state;
  logic [63:0] check_state;

  `include "tb_xorshift.svh"

  function automatic logic [63:0] next_random();
    return xorshift(stim_state);
  endfunction

  function automatic int unsigned random_below(input int unsigned limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================
  `include "tb_residue.svh"

  function automatic wide_t model_product(input logic [KT_RESMUL_W-1:0] res,
                                          input logic [KT_RR_W-1:0] rr);
    wide_t res_wide;
    wide_t rr_wide;
    res_wide = wide_t'({{(WIDE_W - KT_RESMUL_W) {1'b0}}, res});
    rr_wide  = wide_t'({{(WIDE_W - KT_RR_W) {rr[KT_RR_W-1]}}, rr});
    return res_wide * rr_wide;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  operation_t      pending          [$];
  longint unsigned cycle;
  int unsigned     products_checked;
  bit              done;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Predictions for the oldest pending operation are set up at the falling
  // edge and the comparators are read once they have settled.
  always @(negedge clk_i) begin
    check_enable = 1'b0;
    if (rst_ni && !done && valid_o) begin
      if (pending.size() == 0) begin
        check(1'b0, "product valid with no operation pending");
      end else begin
        head = pending.pop_front();
        check_enable = 1'b1;
        flip_mask = KT_PROD_W'(1) << (xorshift(check_state) % 64'(KT_PROD_W));
        res_flip_mask = KT_RESMUL_W'(1) << (xorshift(check_state) % 64'(KT_RESMUL_W));
        res_operand_res = model_res(wide_t'({{(WIDE_W - KT_RESMUL_W) {1'b0}}, head.res}));
        pred_product =
            kt_res_mul(kt_res_u(KT_RESV_W'(head.res)), kt_res_s(KT_RESV_W'(head.rr), KT_RR_W));
        pred_wrong = pred_product;
        case (cycle % 3)
          0:       pred_wrong.r3 = (pred_wrong.r3 == 2'd2) ? 2'd0 : pred_wrong.r3 + 2'd1;
          1:       pred_wrong.r7 = (pred_wrong.r7 == 3'd6) ? 3'd0 : pred_wrong.r7 + 3'd1;
          default: pred_wrong.r31 = (pred_wrong.r31 == 5'd30) ? 5'd0 : pred_wrong.r31 + 5'd1;
        endcase
        pred_alias = pred_product;
        if (pred_alias.r3 == '0) pred_alias.r3 = '1;
        if (pred_alias.r7 == '0) pred_alias.r7 = '1;
        if (pred_alias.r31 == '0) pred_alias.r31 = '1;
      end
    end

    #1;
    if (check_enable) begin
      wide_t   expected;
      kt_res_t expected_res;
      expected     = model_product(head.res, head.rr);
      expected_res = model_res(expected);

      check(cycle - head.issued == 64'(LATENCY), $sformatf(
            "latency %0d, expected %0d", cycle - head.issued, LATENCY));
      check(expected == wide_t'($signed(product_o)), $sformatf(
            "res %h rr %h: product %h, expected %h",
            head.res,
            head.rr,
            product_o,
            expected[KT_PROD_W-1:0]
            ));
      check(pred_product == expected_res, $sformatf(
            "res %h rr %h: predicted residues %p, model %p",
            head.res,
            head.rr,
            pred_product,
            expected_res
            ));
      check(!mismatch_product, $sformatf(
            "res %h rr %h: residue mismatch on a good product", head.res, head.rr));
      check(mismatch_wrong, $sformatf(
            "res %h rr %h: wrong prediction %p not flagged", head.res, head.rr, pred_wrong));
      check(mismatch_flip, $sformatf(
            "res %h rr %h: flip %h not flagged", head.res, head.rr, flip_mask));
      check(!mismatch_alias, $sformatf(
            "res %h rr %h: all-ones residue %p not equal to zero", head.res, head.rr, pred_alias));
      check(!mismatch_res, $sformatf("res %h: unsigned residue mismatch", head.res));
      check(mismatch_res_flip, $sformatf("res %h: flip %h not flagged", head.res, res_flip_mask));
      products_checked++;
    end else if (rst_ni && !done) begin
      check(
          !(mismatch_product || mismatch_wrong || mismatch_flip || mismatch_alias ||
              mismatch_res || mismatch_res_flip),
          "mismatch while no product is checked");
    end
    check(!mismatch_off || !rst_ni, "mismatch with the check disabled");
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  task automatic issue(input logic [KT_RESMUL_W-1:0] res, input logic [KT_RR_W-1:0] rr);
    @(negedge clk_i);
    valid_i = 1'b1;
    res_i   = res;
    rr_i    = rr;
    pending.push_back('{res: res, rr: rr, issued: cycle});
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      valid_i = 1'b0;
      res_i   = KT_RESMUL_W'(next_random());
      rr_i    = KT_RR_W'(next_random());
    end
  endtask

  task automatic drain();
    idle(LATENCY + 2);
    check(pending.size() == 0, $sformatf("%0d operations never completed", pending.size()));
  endtask

  // Random operands, biased toward narrow values and the extremes
  function automatic logic [KT_RESMUL_W-1:0] random_res();
    int unsigned                   kind;
    int unsigned                   shift;
    logic        [KT_RESMUL_W-1:0] value;
    kind  = random_below(8);
    shift = random_below(KT_RESMUL_W);
    value = KT_RESMUL_W'(next_random());
    case (kind)
      0:       return value >> shift;
      1:       return RES_MAX - KT_RESMUL_W'(shift % 4);
      default: return value;
    endcase
  endfunction

  function automatic logic [KT_RR_W-1:0] random_rr();
    int unsigned               kind;
    int unsigned               shift;
    logic        [KT_RR_W-1:0] value;
    kind  = random_below(8);
    shift = random_below(KT_RR_W);
    value = KT_RR_W'(next_random());
    case (kind)
      0:       return KT_RR_W'($signed(value) >>> shift);
      1:       return RR_MIN + KT_RR_W'(shift % 4);
      2:       return RR_MAX - KT_RR_W'(shift % 4);
      default: return value;
    endcase
  endfunction

  task automatic issue_random();
    logic [KT_RESMUL_W-1:0] res;
    logic [    KT_RR_W-1:0] rr;
    res = random_res();
    rr  = random_rr();
    issue(res, rr);
  endtask

  // Corner operands, every pair back to back
  logic [KT_RESMUL_W-1:0] res_corners[] = '{
      '0,
      36'd1,
      36'd2,
      RES_MAX,
      RES_MAX - 1,
      36'h8_0000_0000,
      36'h0_0003_FFFF,
      36'h0_0004_0000,
      36'hF_FFFC_0000,
      36'h7_FFFF_FFFF,
      36'd651,
      36'd1000 << 16
  };
  logic [KT_RR_W-1:0] rr_corners[] = '{
      '0,
      32'd1,
      32'hFFFF_FFFF,
      RR_MIN,
      RR_MAX,
      RR_MIN + 1,
      32'h0000_FFFF,
      32'h0001_0000,
      32'hFFFF_0000,
      32'h0000_8000,
      32'hFFFF_8000,
      32'd651,
      -32'sd651
  };

  initial begin
    longint unsigned seed;
    seed             = plusarg_seed();
    stim_state       = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    check_state      = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    check_enable     = 1'b0;
    head             = '{res: '0, rr: '0, issued: 0};
    pred_product     = '0;
    pred_wrong       = '0;
    pred_alias       = '0;
    res_operand_res  = '0;
    cycle            = 0;
    products_checked = 0;
    done             = 1'b0;
    valid_i          = 1'b0;
    res_i            = '0;
    rr_i             = '0;
    flip_mask        = '0;
    res_flip_mask    = '0;

    // A falling edge on the reset applies it whatever the start state
    rst_ni           = 1'b1;
    #1 reset_for(3);

    // Corners
    foreach (res_corners[i]) begin
      foreach (rr_corners[j]) begin
        issue(res_corners[i], rr_corners[j]);
      end
    end
    drain();

    // Random operands with random gaps
    repeat (RANDOM_OPS) begin
      issue_random();
      if (random_below(4) == 0) begin
        idle(random_below(LATENCY + 2));
      end
    end
    drain();

    // Operands that are 0 modulo 3, 7 and 31
    repeat (ZERO_RES_OPS) begin
      logic   [KT_RESMUL_W-1:0] res;
      logic   [    KT_RR_W-1:0] rr;
      longint                   multiple;
      res = random_res();
      rr  = random_rr();
      if (random_below(2) == 0) begin
        multiple = longint'(random_below(32'h0640_0000));
        res      = KT_RESMUL_W'(ZERO_RESIDUE * multiple);
      end else begin
        multiple = longint'(random_below(32'h0064_0000)) - 64'sh0032_0000;
        rr       = KT_RR_W'(ZERO_RESIDUE * multiple);
      end
      issue(res, rr);
    end
    drain();

    // Reset in the middle of a burst
    repeat (5) issue_random();
    @(negedge clk_i);
    valid_i = 1'b0;
    rst_ni  = 1'b0;
    pending.delete();
    @(negedge clk_i);
    check(!valid_o, "product valid during reset");
    rst_ni = 1'b1;
    idle(LATENCY + 1);
    check(!valid_o, "product valid after reset with nothing issued");

    // Back to back after reset
    repeat (BURST_OPS) issue_random();
    drain();

    check(products_checked >= res_corners.size() * rr_corners.size() + RANDOM_OPS + BURST_OPS,
          $sformatf("only %0d products checked", products_checked));
    done = 1'b1;
    finish_test();
  end

endmodule
