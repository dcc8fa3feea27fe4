// =============================================================================
// vz_aut_rctl.sv : residue network control, apart from the word walk
// =============================================================================

// The residue network applies the same permutation as the word network in
// the other order: multiply by K first, then rotate by K^-1 * m. Its walk,
// rotation and skew bits are computed here from the limb's constants with
// counters of its own, so a fault in the word network or its control leaves
// a word and its residue apart at the write check.
module vz_aut_rctl
  import vz_pkg::*;
  import vz_aut_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // the residue control reads the row and residue fields of its limb
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_t [NumCtx-1:0] ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [  CtxW-1:0] ptr_i,
  input logic              load_i,
  input logic              walk_end_i,

  // selects of the loaded row, beside the read request
  output sel_t sel_o
);

  logic [ RowW-1:0] row_q;
  logic [ AccW-1:0] acc_q;
  logic             first_q;

  // the residue control reads the row and residue fields of its limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t             cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ RowW-1:0] row_cur;
  logic [ AccW-1:0] acc_cur;
  logic [ ColW-1:0] rot;
  logic [ RowW-1:0] src_row;
  logic [ RowW-1:0] dst_row;
  logic [SkewW-1:0] skew_in;
  logic [SkewW-1:0] skew_out;

  assign cur      = ctx_i[ptr_i];
  assign row_cur  = first_q ? '0 : row_q;
  assign acc_cur  = first_q ? cur.acc_init : acc_q;
  assign rot      = ColW'(cur.res_inv * acc_cur[AccW-1-:ColW]);
  assign src_row  = rev_row(acc_cur[RowW:1]) & cur.row_mask;
  assign dst_row  = rev_row(row_cur);
  assign skew_in  = cur.skew_in ^ row_skew(SpadRowW'(src_row));
  assign skew_out = cur.skew_out ^ row_skew(SpadRowW'(dst_row));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      row_q   <= '0;
      acc_q   <= '0;
    end else if (walk_end_i) begin
      first_q <= 1'b1;
    end else if (load_i) begin
      first_q <= 1'b0;
      row_q   <= row_cur + cur.row_step;
      acc_q   <= acc_cur + cur.acc_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      sel_o <= res_sel(skew_in, cur.res_sign, cur.res_pow, rot, skew_out);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_load_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({load_i, walk_end_i}));

  a_sel_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |=> !$isunknown(sel_o));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
