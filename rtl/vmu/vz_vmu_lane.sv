// =============================================================================
// vz_vmu_lane.sv : residue-checked vector lane with two accumulators
// =============================================================================

// A lane holds the first operand of a row pair, forms the sum or difference
// or passes the operands on, multiplies (by one after an add or subtract)
// and accumulates into one of two registers. Every add, subtract and
// product result is checked against its predicted residue.
module vz_vmu_lane
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // row word in, InAt
  input logic     in_valid_i,
  input logic     in_fire_i,
  input lane_op_e in_op_i,
  input rword_t   in_i,

  // modulus and constant of the word in, InAt; the multiplier takes only
  // the Barrett fields and the adder only q and its residue
  /* verilator lint_off UNUSEDSIGNAL */
  input modulus_t             mod_in_i,
  input rword_t               const_i,
  input logic     [WordW-1:0] const_pre_i,

  // modulus of the multiply, PreAt
  input modulus_t mod_mul_i,

  // accumulate, MulAt
  input logic     acc_first_i,
  input logic     acc_half_i,
  input modulus_t mod_acc_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // result, SumAt
  output logic   sum_valid_o,
  output rword_t sum_o,

  // checks: add or subtract at PreAt+1, product at MulAt, sum at SumAt+1
  output logic pre_err_o,
  output logic mul_err_o,
  output logic acc_err_o
);

  localparam rword_t One = '{value: WordW'(1), res: ResW'(1)};

  // ===========================================================================
  // First operand
  // ===========================================================================

  rword_t hold_q;

  always_ff @(posedge clk_i) begin
    if (in_valid_i && !in_fire_i) begin
      hold_q <= in_i;
    end
  end

  // ===========================================================================
  // Add, subtract or pass
  // ===========================================================================

  logic               pre_valid_q;
  logic               pre_shoup_q;
  rword_t             pre_a_q;
  rword_t             pre_b_q;
  logic   [WordW-1:0] pre_b_pre_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_valid_q <= 1'b0;
    end else begin
      pre_valid_q <= in_valid_i && in_fire_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_fire_i) begin
      pre_shoup_q <= (in_op_i == LaneMulC);
      pre_b_pre_q <= const_pre_i;
      unique case (in_op_i)
        LaneAdd: begin
          pre_a_q <= mod_add(hold_q, in_i, mod_in_i.q, mod_in_i.res_q);
          pre_b_q <= One;
        end
        LaneSub: begin
          pre_a_q <= mod_sub(hold_q, in_i, mod_in_i.q, mod_in_i.res_q);
          pre_b_q <= One;
        end
        LaneMulC: begin
          pre_a_q <= in_i;
          pre_b_q <= const_i;
        end
        default: begin
          pre_a_q <= hold_q;
          pre_b_q <= in_i;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_err_o <= 1'b0;
    end else begin
      pre_err_o <= pre_valid_q && (vz_res127(pre_a_q.value) != pre_a_q.res);
    end
  end

  // ===========================================================================
  // Multiply
  // ===========================================================================

  logic   mul_valid;
  rword_t product;
  logic   mul_err;

  vz_modmul #(
    .Stages(MulStages)
  ) u_mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pre_valid_q),
    .shoup_i    (pre_shoup_q),
    .a_i        (pre_a_q.value),
    .a_res_i    (pre_a_q.res),
    .b_i        (pre_b_q.value),
    .b_res_i    (pre_b_q.res),
    .b_pre_i    (pre_b_pre_q),
    .q_i        (mod_mul_i.q),
    .mu_i       (mod_mul_i.mu),
    .k_i        (mod_mul_i.k),
    .tag_i      (1'b0),
    .out_valid_o(mul_valid),
    .r_o        (product.value),
    .r_res_o    (product.res),
    .err_o      (mul_err),
    /* verilator lint_off PINCONNECTEMPTY */
    .tag_o      ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign mul_err_o = mul_err;

  // ===========================================================================
  // Accumulate
  // ===========================================================================

  rword_t acc_q   [2];
  rword_t acc_sum;
  logic   sum_valid_q;
  rword_t sum_q;

  assign acc_sum = acc_first_i ? product : mod_add(
      acc_q[acc_half_i], product, mod_acc_i.q, mod_acc_i.res_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      acc_q[acc_half_i] <= acc_sum;
      sum_q             <= acc_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_err_o <= 1'b0;
    end else begin
      acc_err_o <= sum_valid_q && (vz_res127(sum_q.value) != sum_q.res);
    end
  end

  assign sum_valid_o = sum_valid_q;
  assign sum_o       = sum_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, mul_valid}));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_fire_i |-> ##(1 + MulStages) mul_valid);

  a_err_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_err |-> mul_valid);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
