// =============================================================================
// vz_ntt_sum.sv : per-limb evaluation sum check of the NTT
// =============================================================================

// The evaluation-domain words of a limb are summed at full width (48 bits at
// N = 2^16). At the end of the limb the sum S = s2*2^32 + s1*2^16 + s0 is
// reduced as s0 + s1*2^16 + s2*(2^32 mod q) and compared with N*a0 mod q.
// Every chunk and constant is below 2^16 < q, so all products are ordinary
// operands of the modular multiplier.
module vz_ntt_sum
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NumCtx-1:0] clear_i,

  // inverse input words
  input logic               rd_valid_i,
  input logic   [ CtxW-1:0] rd_ctx_i,
  input rword_t [Lanes-1:0] rd_data_i,

  // forward output words
  input logic               wr_valid_i,
  input logic   [ CtxW-1:0] wr_ctx_i,
  input rword_t [Lanes-1:0] wr_data_i,

  // coefficient 0
  input logic             a0_valid_i,
  input logic [ CtxW-1:0] a0_ctx_i,
  input logic [WordW-1:0] a0_i,

  // end-of-limb check
  input  logic                  chk_valid_i,
  input  logic     [  CtxW-1:0] chk_ctx_i,
  input  modulus_t              chk_mod_i,
  input  logic     [ LogNW-1:0] chk_log_n_i,
  output logic                  chk_ready_o,
  output logic     [NumCtx-1:0] busy_o,

  output logic                done_o,
  output logic     [CtxW-1:0] done_ctx_o,
  output ctx_err_t            err_o
);

  localparam int unsigned SumW = WordW + 16;
  localparam int unsigned ChunkW = 16;
  localparam int unsigned TreeW0 = WordW + 2;
  localparam int unsigned TreeW1 = WordW + 4;
  localparam int unsigned TreeW2 = WordW + 6;
  localparam int unsigned SeqW = 5;
  localparam int unsigned OpW = 2;

  // ===========================================================================
  // Adder trees
  // ===========================================================================

  logic [TreeW2-1:0] tree_sum  [2];
  logic              tree_valid[2];
  logic [  CtxW-1:0] tree_ctx  [2];
  logic [NumCtx-1:0] tree_busy [2];

  for (genvar t = 0; t < 2; t++) begin : gen_tree
    logic                        in_valid;
    logic [ CtxW-1:0]            in_ctx;
    logic [Lanes-1:0][WordW-1:0] in_word;

    assign in_valid = (t == 0) ? rd_valid_i : wr_valid_i;
    assign in_ctx   = (t == 0) ? rd_ctx_i : wr_ctx_i;

    for (genvar n = 0; n < Lanes; n++) begin : gen_word
      assign in_word[n] = (t == 0) ? rd_data_i[n].value : wr_data_i[n].value;
    end

    logic [       2:0]             valid_q;
    logic [       2:0][  CtxW-1:0] ctx_q;
    logic [      15:0][TreeW0-1:0] sum0_q;
    logic [       3:0][TreeW1-1:0] sum1_q;
    logic [TreeW2-1:0]             sum2_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[1:0], in_valid};
      end
    end

    always_ff @(posedge clk_i) begin
      ctx_q <= {ctx_q[1:0], in_ctx};
      if (in_valid) begin
        for (int unsigned i = 0; i < 16; i++) begin
          sum0_q[i] <= TreeW0'(in_word[4*i]) + TreeW0'(in_word[4*i+1]) +
                       TreeW0'(in_word[4*i+2]) + TreeW0'(in_word[4*i+3]);
        end
      end
      if (valid_q[0]) begin
        for (int unsigned i = 0; i < 4; i++) begin
          sum1_q[i] <= TreeW1'(sum0_q[4*i]) + TreeW1'(sum0_q[4*i+1]) +
                       TreeW1'(sum0_q[4*i+2]) + TreeW1'(sum0_q[4*i+3]);
        end
      end
      if (valid_q[1]) begin
        sum2_q <= TreeW2'(sum1_q[0]) + TreeW2'(sum1_q[1]) + TreeW2'(sum1_q[2]) + TreeW2'(sum1_q[3]);
      end
    end

    assign tree_sum[t]   = sum2_q;
    assign tree_valid[t] = valid_q[2];
    assign tree_ctx[t]   = ctx_q[2];

    for (genvar c = 0; c < NumCtx; c++) begin : gen_busy
      assign tree_busy[t][c] = (in_valid && (in_ctx == CtxW'(c))) ||
                               (valid_q[0] && (ctx_q[0] == CtxW'(c))) ||
                               (valid_q[1] && (ctx_q[1] == CtxW'(c))) ||
                               (valid_q[2] && (ctx_q[2] == CtxW'(c)));
    end
  end

  // ===========================================================================
  // Per-limb accumulators
  // ===========================================================================

  logic [ SumW-1:0] acc_q[NumCtx];
  logic [WordW-1:0] a0_q [NumCtx];

  for (genvar c = 0; c < NumCtx; c++) begin : gen_acc
    logic [SumW-1:0] add_rd;
    logic [SumW-1:0] add_wr;

    assign add_rd = (tree_valid[0] && (tree_ctx[0] == CtxW'(c))) ? SumW'(tree_sum[0]) : '0;
    assign add_wr = (tree_valid[1] && (tree_ctx[1] == CtxW'(c))) ? SumW'(tree_sum[1]) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        acc_q[c] <= '0;
      end else if (clear_i[c]) begin
        acc_q[c] <= '0;
      end else begin
        acc_q[c] <= acc_q[c] + add_rd + add_wr;
      end
    end

    always_ff @(posedge clk_i) begin
      if (a0_valid_i && (a0_ctx_i == CtxW'(c))) begin
        a0_q[c] <= a0_i;
      end
    end

    assign busy_o[c] = tree_busy[0][c] || tree_busy[1][c];
  end

  // ===========================================================================
  // Reduction and compare
  // ===========================================================================

  typedef enum logic [OpW-1:0] {
    OpPow32 = 2'd0,
    OpMid   = 2'd1,
    OpRef   = 2'd2,
    OpHigh  = 2'd3
  } op_e;

  // an operand register ahead of the multiplier, then its stages
  localparam int unsigned MulLat = MulStages + 1;

  localparam int unsigned StepPow32 = 0;
  localparam int unsigned StepMid = 1;
  localparam int unsigned StepRef = 2;
  localparam int unsigned StepHigh = StepPow32 + MulLat + 1;
  localparam int unsigned StepAdd1 = StepHigh + MulLat + 1;
  localparam int unsigned StepAdd2 = StepAdd1 + 1;
  localparam int unsigned StepDone = StepAdd2 + 1;

  localparam logic [WordW-1:0] Pow16 = WordW'(1) << ChunkW;

  logic                 run_q;
  logic     [ SeqW-1:0] step_q;
  logic     [ CtxW-1:0] ctx_q;
  // the residue of q is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  modulus_t             mod_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [LogNW-1:0] log_n_q;
  logic     [ SumW-1:0] total_q;
  logic     [WordW-1:0] a0_sel_q;
  logic     [WordW-1:0] pow32_q;
  logic     [WordW-1:0] mid_q;
  logic     [WordW-1:0] ref_q;
  logic     [WordW-1:0] high_q;
  logic     [WordW-1:0] red_q;
  logic                 mul_err_q;

  logic                 mul_valid;
  op_e                  mul_op;
  logic     [WordW-1:0] mul_a;
  logic     [WordW-1:0] mul_b;
  logic                 res_valid;
  logic     [WordW-1:0] res;
  logic                 res_err;
  op_e                  res_op;

  always_comb begin
    mul_valid = run_q;
    mul_op    = OpPow32;
    mul_a     = Pow16;
    mul_b     = Pow16;
    unique case (32'(step_q))
      StepPow32: mul_op = OpPow32;
      StepMid: begin
        mul_op = OpMid;
        mul_a  = WordW'(total_q[ChunkW+:ChunkW]);
      end
      StepRef: begin
        mul_op = OpRef;
        mul_a  = a0_sel_q;
        mul_b  = WordW'(1) << log_n_q;
      end
      StepHigh: begin
        mul_op = OpHigh;
        mul_a  = WordW'(total_q[2*ChunkW+:ChunkW]);
        mul_b  = pow32_q;
      end
      default:   mul_valid = 1'b0;
    endcase
  end

  // The operands and their residues are registered, so that the multiplier
  // sees flops only, as its own timing assumes.
  logic             mul_valid_q;
  op_e              mul_op_q;
  logic [WordW-1:0] mul_a_q;
  logic [WordW-1:0] mul_b_q;
  logic [ ResW-1:0] mul_a_res_q;
  logic [ ResW-1:0] mul_b_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
    end else begin
      mul_valid_q <= mul_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      mul_op_q    <= mul_op;
      mul_a_q     <= mul_a;
      mul_b_q     <= mul_b;
      mul_a_res_q <= vz_res127(mul_a);
      mul_b_res_q <= vz_res127(mul_b);
    end
  end

  vz_modmul #(
    .Stages(MulStages),
    .tag_t (op_e)
  ) u_mul (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (mul_valid_q),
    .shoup_i    (1'b0),
    .a_i        (mul_a_q),
    .a_res_i    (mul_a_res_q),
    .b_i        (mul_b_q),
    .b_res_i    (mul_b_res_q),
    .b_pre_i    ('0),
    .q_i        (mod_q.q),
    .mu_i       (mod_q.mu),
    .k_i        (mod_q.k),
    .tag_i      (mul_op_q),
    .out_valid_o(res_valid),
    .r_o        (res),
    /* verilator lint_off PINCONNECTEMPTY */
    .r_res_o    (),
    /* verilator lint_on PINCONNECTEMPTY */
    .err_o      (res_err),
    .tag_o      (res_op)
  );

  // plain modular add of two reduced words
  function automatic logic [WordW-1:0] add_mod(input logic [WordW-1:0] x, input logic [WordW-1:0] y,
                                               input logic [WordW-1:0] q);
    logic [WordW+1:0] red;
    red = {2'b0, x} + {2'b0, y} - {2'b0, q};
    return red[WordW+1] ? x + y : red[WordW-1:0];
  endfunction

  assign chk_ready_o = !run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q     <= 1'b0;
      step_q    <= '0;
      mul_err_q <= 1'b0;
    end else if (!run_q) begin
      run_q     <= chk_valid_i;
      step_q    <= '0;
      mul_err_q <= 1'b0;
    end else begin
      step_q    <= step_q + 1'b1;
      mul_err_q <= mul_err_q || (res_valid && res_err);
      if (32'(step_q) == StepDone) begin
        run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!run_q && chk_valid_i) begin
      ctx_q    <= chk_ctx_i;
      mod_q    <= chk_mod_i;
      log_n_q  <= chk_log_n_i;
      total_q  <= acc_q[chk_ctx_i];
      a0_sel_q <= a0_q[chk_ctx_i];
    end
    if (res_valid) begin
      unique case (res_op)
        OpPow32: pow32_q <= res;
        OpMid:   mid_q <= res;
        OpRef:   ref_q <= res;
        default: high_q <= res;
      endcase
    end
    if (32'(step_q) == StepAdd1) begin
      red_q <= add_mod(WordW'(total_q[ChunkW-1:0]), mid_q, mod_q.q);
    end
    if (32'(step_q) == StepAdd2) begin
      red_q <= add_mod(red_q, high_q, mod_q.q);
    end
  end

  logic finish;

  assign finish     = run_q && (32'(step_q) == StepDone);
  assign done_o     = finish;
  assign done_ctx_o = ctx_q;

  always_comb begin
    err_o        = '0;
    err_o.valid  = finish && (mul_err_q || (red_q != ref_q));
    err_o.ctx    = ctx_q;
    err_o.cause  = mul_err_q ? CauseResidue : CauseNttSum;
    err_o.detail = mul_err_q ? {8'(SrcSum), 56'b0} : {red_q, ref_q};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rd_valid_i, wr_valid_i, a0_valid_i, chk_valid_i}
  ));

  a_check_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    chk_valid_i |-> chk_ready_o && !busy_o[chk_ctx_i]);

  a_one_limb_per_tree_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i && wr_valid_i |-> rd_ctx_i != wr_ctx_i);

  a_results_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> !res_valid);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
