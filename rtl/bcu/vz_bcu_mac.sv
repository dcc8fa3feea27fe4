// =============================================================================
// vz_bcu_mac.sv : one conversion lane, multiply and full-width accumulate
// =============================================================================

// The operand (after the rescale add on its second term) either goes to the
// checked modular multiplier of the scaling pass, or is multiplied by the
// limb constant and added into the accumulator. The accumulator keeps the
// low and high product words apart, so each add stays near 40 bits, and the
// residue of every product is accumulated beside them.
module vz_bcu_mac
  import vz_pkg::*;
  import vz_bcu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // operand and limb constant
  input logic   op_en_i,
  input rword_t x_i,
  input rword_t c_i,
  input logic   radd_i,
  input rword_t last_q_i,
  input rword_t half_i,

  // scaling pass
  input  logic     scale_en_i,
  // the residue of q is not needed by the multiplier
  /* verilator lint_off UNUSEDSIGNAL */
  input  modulus_t modulus_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output rword_t   scale_o,
  output logic     scale_err_o,

  // accumulation
  input  logic              mul_en_i,
  input  logic              part_en_i,
  input  logic              acc_en_i,
  input  logic              first_i,
  input  rword_t            addend_i,
  output logic [AccLoW-1:0] acc_lo_o,
  output logic [AccHiW-1:0] acc_hi_o,
  output logic [  ResW-1:0] acc_res_o
);

  // ===========================================================================
  // Operand
  // ===========================================================================

  rword_t op_q;
  rword_t c_q;

  always_ff @(posedge clk_i) begin
    if (op_en_i) begin
      op_q <= radd_i ? mod_add(x_i, half_i, last_q_i) : x_i;
      c_q  <= c_i;
    end
  end

  // ===========================================================================
  // Scaling pass
  // ===========================================================================

  // the multiplier's own pipeline flags the result; only its value is taken
  /* verilator lint_off PINCONNECTEMPTY */
  vz_modmul #(
    .Stages(ModMulStages)
  ) u_modmul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (scale_en_i),
    .shoup_i    (1'b0),
    .a_i        (op_q.value),
    .a_res_i    (op_q.res),
    .b_i        (c_q.value),
    .b_res_i    (c_q.res),
    .b_pre_i    ('0),
    .q_i        (modulus_i.q),
    .mu_i       (modulus_i.mu),
    .k_i        (modulus_i.k),
    .tag_i      (1'b0),
    .out_valid_o(),
    .r_o        (scale_o.value),
    .r_res_o    (scale_o.res),
    .err_o      (scale_err_o),
    .tag_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Partial products
  // ===========================================================================

  logic [3:0][ProdW-1:0] pp;

  for (genvar p = 0; p < 4; p++) begin : gen_pp
    vz_modmul_mul16 u_mul (
      .a_i   (op_q.value[(p/2)*PartW+:PartW]),
      .b_i   (c_q.value[(p%2)*PartW+:PartW]),
      .prod_o(pp[p])
    );
  end

  logic [3:0][ProdW-1:0] pp_q;
  logic [ ResW-1:0]      pp_res_q;

  always_ff @(posedge clk_i) begin
    if (mul_en_i) begin
      pp_q     <= pp;
      pp_res_q <= vz_res_mul(op_q.res, c_q.res);
    end
  end

  // ===========================================================================
  // Product words
  // ===========================================================================

  // product = hi * 2^32 + lo, with lo below 3 * 2^32
  logic [  LoW-1:0] lo_q;
  logic [WordW-1:0] hi_q;
  logic [ ResW-1:0] prod_res_q;

  always_ff @(posedge clk_i) begin
    if (part_en_i) begin
      lo_q <= LoW'(pp_q[0]) + LoW'({pp_q[1][PartW-1:0], PartW'(0)}) +
              LoW'({pp_q[2][PartW-1:0], PartW'(0)});
      hi_q <= pp_q[3] + WordW'(pp_q[1][ProdW-1:PartW]) + WordW'(pp_q[2][ProdW-1:PartW]);
      prod_res_q <= pp_res_q;
    end
  end

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  logic [AccLoW-1:0] acc_lo_q;
  logic [AccHiW-1:0] acc_hi_q;
  logic [  ResW-1:0] acc_res_q;

  // the first term starts from the addend
  always_ff @(posedge clk_i) begin
    if (acc_en_i) begin
      acc_lo_q  <= (first_i ? AccLoW'(addend_i.value) : acc_lo_q) + AccLoW'(lo_q);
      acc_hi_q  <= (first_i ? '0 : acc_hi_q) + AccHiW'(hi_q);
      acc_res_q <= vz_res_add(first_i ? addend_i.res : acc_res_q, prod_res_q);
    end
  end

  assign acc_lo_o  = acc_lo_q;
  assign acc_hi_o  = acc_hi_q;
  assign acc_res_o = acc_res_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_en_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {op_en_i, scale_en_i, mul_en_i, part_en_i, acc_en_i}
  ));

  a_one_path :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(scale_en_i && mul_en_i));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
