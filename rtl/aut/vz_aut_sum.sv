// =============================================================================
// vz_aut_sum.sv : per-limb sum of the words read and of the words written
// =============================================================================

// Both sums are kept at full width (48 bits at N = 2^16) and compared for
// equality, which is stronger than equality modulo q and needs no reduction.
module vz_aut_sum
  import vz_pkg::*;
  import vz_aut_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic [NumCtx-1:0] clear_i,

  // words read
  input logic                        rd_valid_i,
  input logic [ CtxW-1:0]            rd_ctx_i,
  input logic [Lanes-1:0][WordW-1:0] rd_data_i,

  // words written
  input logic                        wr_valid_i,
  input logic [ CtxW-1:0]            wr_ctx_i,
  input logic [Lanes-1:0][WordW-1:0] wr_data_i,

  // end-of-limb check
  input  logic                  chk_valid_i,
  input  logic     [  CtxW-1:0] chk_ctx_i,
  output logic     [NumCtx-1:0] busy_o,
  output logic                  done_o,
  output ctx_err_t              err_o
);

  localparam int unsigned SumW = WordW + LogNMax;
  localparam int unsigned TreeW0 = WordW + 2;
  localparam int unsigned TreeW1 = WordW + 4;
  localparam int unsigned TreeW2 = WordW + 6;
  localparam int unsigned TreeW3 = WordW + 7;
  localparam int unsigned Sums0 = Lanes / 4;
  localparam int unsigned Sums1 = Sums0 / 4;
  localparam int unsigned Sums2 = Sums1 / 4;

  // ===========================================================================
  // Adder trees
  // ===========================================================================

  logic [TreeW3-1:0] tree_sum  [2];
  logic              tree_valid[2];
  logic [  CtxW-1:0] tree_ctx  [2];
  logic [NumCtx-1:0] tree_busy [2];

  for (genvar t = 0; t < 2; t++) begin : gen_tree
    logic                        in_valid;
    logic [ CtxW-1:0]            in_ctx;
    logic [Lanes-1:0][WordW-1:0] in_word;

    assign in_valid = (t == 0) ? rd_valid_i : wr_valid_i;
    assign in_ctx   = (t == 0) ? rd_ctx_i : wr_ctx_i;
    assign in_word  = (t == 0) ? rd_data_i : wr_data_i;

    logic [SumStages-1:0]             valid_q;
    logic [SumStages-1:0][  CtxW-1:0] ctx_q;
    logic [    Sums0-1:0][TreeW0-1:0] sum0_q;
    logic [    Sums1-1:0][TreeW1-1:0] sum1_q;
    logic [    Sums2-1:0][TreeW2-1:0] sum2_q;
    logic [   TreeW3-1:0]             sum3_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[SumStages-2:0], in_valid};
      end
    end

    always_ff @(posedge clk_i) begin
      ctx_q <= {ctx_q[SumStages-2:0], in_ctx};
      // The write tree loads every cycle, so the write grant does not reach
      // the enables of its first stage. Its valid bits mark the rows.
      if (in_valid || (t == 1)) begin
        for (int unsigned i = 0; i < Sums0; i++) begin
          sum0_q[i] <= TreeW0'(in_word[4*i]) + TreeW0'(in_word[4*i+1]) +
                       TreeW0'(in_word[4*i+2]) + TreeW0'(in_word[4*i+3]);
        end
      end
      if (valid_q[0]) begin
        for (int unsigned i = 0; i < Sums1; i++) begin
          sum1_q[i] <= TreeW1'(sum0_q[4*i]) + TreeW1'(sum0_q[4*i+1]) +
                       TreeW1'(sum0_q[4*i+2]) + TreeW1'(sum0_q[4*i+3]);
        end
      end
      if (valid_q[1]) begin
        for (int unsigned i = 0; i < Sums2; i++) begin
          sum2_q[i] <= TreeW2'(sum1_q[4*i]) + TreeW2'(sum1_q[4*i+1]) +
                       TreeW2'(sum1_q[4*i+2]) + TreeW2'(sum1_q[4*i+3]);
        end
      end
      if (valid_q[2]) begin
        sum3_q <= TreeW3'(sum2_q[0]) + TreeW3'(sum2_q[1]);
      end
    end

    assign tree_sum[t]   = sum3_q;
    assign tree_valid[t] = valid_q[SumStages-1];
    assign tree_ctx[t]   = ctx_q[SumStages-1];

    always_comb begin
      tree_busy[t] = '0;
      if (in_valid) begin
        tree_busy[t][in_ctx] = 1'b1;
      end
      for (int unsigned s = 0; s < SumStages; s++) begin
        if (valid_q[s]) begin
          tree_busy[t][ctx_q[s]] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Per-limb accumulators
  // ===========================================================================

  logic [SumW-1:0] rd_acc_q[NumCtx];
  logic [SumW-1:0] wr_acc_q[NumCtx];

  for (genvar c = 0; c < NumCtx; c++) begin : gen_acc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_acc_q[c] <= '0;
        wr_acc_q[c] <= '0;
      end else if (clear_i[c]) begin
        rd_acc_q[c] <= '0;
        wr_acc_q[c] <= '0;
      end else begin
        if (tree_valid[0] && (tree_ctx[0] == CtxW'(c))) begin
          rd_acc_q[c] <= rd_acc_q[c] + SumW'(tree_sum[0]);
        end
        if (tree_valid[1] && (tree_ctx[1] == CtxW'(c))) begin
          wr_acc_q[c] <= wr_acc_q[c] + SumW'(tree_sum[1]);
        end
      end
    end

    assign busy_o[c] = tree_busy[0][c] || tree_busy[1][c];
  end

  // ===========================================================================
  // Compare
  // ===========================================================================

  // the low words of both sums go into the event detail
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SumW-1:0] rd_sum;
  logic [SumW-1:0] wr_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_sum = rd_acc_q[chk_ctx_i];
  assign wr_sum = wr_acc_q[chk_ctx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
      err_o  <= '0;
    end else begin
      done_o       <= chk_valid_i;
      err_o.valid  <= chk_valid_i && (rd_sum != wr_sum);
      err_o.ctx    <= chk_ctx_i;
      err_o.cause  <= CauseAutSum;
      err_o.detail <= {wr_sum[WordW-1:0], rd_sum[WordW-1:0]};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
    {rd_valid_i, wr_valid_i, chk_valid_i}
  ));

  a_check_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_valid_i |-> !busy_o[chk_ctx_i]);

  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (clear_i & busy_o) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
