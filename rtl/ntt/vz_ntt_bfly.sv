// =============================================================================
// vz_ntt_bfly.sv : residue-checked radix-2 NTT butterfly
// =============================================================================

// Forward:  (x, y) -> (x + w*y, x - w*y)
// Inverse:  (x, y) -> ((x + y)/2, (x - y)/2 * w)
// Pass:     (x, y) -> (x, y*1)
// Every result carries a predicted residue, checked on the registered outputs.
module vz_ntt_bfly
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic   valid_i,
  input rword_t x_i,
  input rword_t y_i,

  // operation and modulus of the beat in each stage, shared by the column;
  // each stage uses only the modulus fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  input bf_op_e   op_pre1_i,
  input modulus_t mod_pre1_i,
  input bf_op_e   op_pre2_i,
  input modulus_t mod_pre2_i,
  input bf_op_e   op_mul_i,
  input modulus_t mod_mul_i,
  input bf_op_e   op_post_i,
  input modulus_t mod_post_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // twiddle, PreStages cycles after valid_i
  input rword_t tw_i,

  output logic   valid_o,
  output rword_t x_o,
  output rword_t y_o,

  // one cycle after valid_o
  output logic err_o
);

  localparam rword_t One = '{value: WordW'(1), res: ResW'(1)};

  // ===========================================================================
  // Inverse add and subtract
  // ===========================================================================

  logic   pre1_valid_q;
  rword_t pre1_x_q;
  rword_t pre1_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre1_valid_q <= 1'b0;
    end else begin
      pre1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      if (op_pre1_i == BfInv) begin
        pre1_x_q <= mod_add(x_i, y_i, mod_pre1_i.q, mod_pre1_i.res_q);
        pre1_y_q <= mod_sub(x_i, y_i, mod_pre1_i.q, mod_pre1_i.res_q);
      end else begin
        pre1_x_q <= x_i;
        pre1_y_q <= y_i;
      end
    end
  end

  // ===========================================================================
  // Inverse halving
  // ===========================================================================

  logic   pre2_valid_q;
  rword_t pre2_x_q;
  rword_t pre2_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre2_valid_q <= 1'b0;
    end else begin
      pre2_valid_q <= pre1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre1_valid_q) begin
      if (op_pre2_i == BfInv) begin
        pre2_x_q <= mod_half(pre1_x_q, mod_pre2_i.q, mod_pre2_i.res_q);
        pre2_y_q <= mod_half(pre1_y_q, mod_pre2_i.q, mod_pre2_i.res_q);
      end else begin
        pre2_x_q <= pre1_x_q;
        pre2_y_q <= pre1_y_q;
      end
    end
  end

  // ===========================================================================
  // Twiddle multiply
  // ===========================================================================

  rword_t held_x;
  rword_t mul_b;
  logic   mul_valid;
  rword_t product;
  logic   mul_err;

  assign mul_b = (op_mul_i == BfPass) ? One : tw_i;

  vz_modmul #(
    .Stages(MulStages),
    .tag_t (rword_t)
  ) u_mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (pre2_valid_q),
    .shoup_i    (1'b0),
    .a_i        (pre2_y_q.value),
    .a_res_i    (pre2_y_q.res),
    .b_i        (mul_b.value),
    .b_res_i    (mul_b.res),
    .b_pre_i    ('0),
    .q_i        (mod_mul_i.q),
    .mu_i       (mod_mul_i.mu),
    .k_i        (mod_mul_i.k),
    .tag_i      (pre2_x_q),
    .out_valid_o(mul_valid),
    .r_o        (product.value),
    .r_res_o    (product.res),
    .err_o      (mul_err),
    .tag_o      (held_x)
  );

  // ===========================================================================
  // Forward add and subtract
  // ===========================================================================

  logic   post_valid_q;
  logic   post_mul_err_q;
  rword_t post_x_q;
  rword_t post_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_valid_q   <= 1'b0;
      post_mul_err_q <= 1'b0;
    end else begin
      post_valid_q   <= mul_valid;
      post_mul_err_q <= mul_valid && mul_err;
    end
  end

  rword_t fwd_sum;
  rword_t fwd_diff;

  assign fwd_sum  = mod_add(held_x, product, mod_post_i.q, mod_post_i.res_q);
  assign fwd_diff = mod_sub(held_x, product, mod_post_i.q, mod_post_i.res_q);

  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      if (op_post_i == BfFwd) begin
        post_x_q <= fwd_sum;
        post_y_q <= fwd_diff;
      end else begin
        post_x_q <= held_x;
        post_y_q <= product;
      end
    end
  end

  assign valid_o = post_valid_q;
  assign x_o     = post_x_q;
  assign y_o     = post_y_q;

  // ===========================================================================
  // Output residue check
  // ===========================================================================

  logic err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else begin
      err_q <= post_valid_q && (post_mul_err_q || (vz_res127(post_x_q.value) != post_x_q.res) ||
                                (vz_res127(post_y_q.value) != post_y_q.res));
    end
  end

  assign err_o = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_i));

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##ColLat valid_o);

  a_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> (op_pre1_i inside {BfFwd, BfInv, BfPass}));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
