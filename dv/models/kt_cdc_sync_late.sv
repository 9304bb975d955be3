// ============================================================================
// kt_cdc_sync_late.sv : synchronizer model that resolves late at random
// ============================================================================
// Each change of a bit that the first stage sees is taken at that edge or,
// with an even chance, at the next one, as a first stage that went
// metastable and fell back would take it. Reset is as in the wrapper.
module kt_cdc_sync #(
  parameter int unsigned             WIDTH       = 1,
  parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  logic [WIDTH-1:0] first_q;
  logic [WIDTH-1:0] second_q;
  logic [WIDTH-1:0] held_q;

  longint unsigned  changes;
  longint unsigned  held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= RESET_VALUE;
      second_q <= RESET_VALUE;
      held_q   <= '0;
    end else begin
      for (int i = 0; i < WIDTH; i++) begin
        if (d_i[i] !== first_q[i] && !held_q[i]) begin
          changes++;
          if ($urandom_range(1, 0) != 0) begin
            held_q[i] <= 1'b1;
            held++;
          end else begin
            first_q[i] <= d_i[i];
          end
        end else begin
          first_q[i] <= d_i[i];
          held_q[i]  <= 1'b0;
        end
      end
      second_q <= first_q;
    end
  end

  assign q_o = second_q;

  // Late changes per instance, for the log
  final begin
    $display("late synchronizer %m: %0d input changes, %0d taken one edge late", changes, held);
  end

endmodule
