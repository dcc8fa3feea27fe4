// =============================================================================
// vz_ntt_retire.sv : in-order limb completion with the sum check
// =============================================================================

// A limb retires once all its reads are issued and all its results have left
// the output buffer. A clean limb then runs its sum check and is reported
// finished only if that passes; a limb with an error or of an aborted job
// waits for its error to be settled and leaves without a report.
module vz_ntt_retire
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limb state
  input ctx_t [NumCtx-1:0] ctx_i,
  input logic [NumCtx-1:0] ctx_live_i,
  input logic [NumCtx-1:0] ctx_prepped_i,
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] issue_done_i,
  input logic [NumCtx-1:0] idle_i,
  input logic [NumCtx-1:0] has_err_i,
  input logic [NumCtx-1:0] settled_i,

  // sum check
  output logic                  chk_valid_o,
  output logic     [  CtxW-1:0] chk_ctx_o,
  output modulus_t              chk_mod_o,
  output logic     [ LogNW-1:0] chk_log_n_o,
  input  logic                  chk_ready_i,
  input  logic     [NumCtx-1:0] sum_busy_i,
  input  logic                  sum_done_i,
  input  logic     [  CtxW-1:0] sum_done_ctx_i,
  input  logic                  sum_fail_i,

  // completion
  output step_tag_t              limb_o,
  output logic      [NumCtx-1:0] free_o
);

  typedef enum logic [2:0] {
    RetWait,
    RetSettle,
    RetCheck,
    RetSum,
    RetErr
  } ret_e;

  // ===========================================================================
  // Issue completion
  // ===========================================================================

  logic [NumCtx-1:0] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= (issued_q | issue_done_i) & ~free_o;
    end
  end

  // ===========================================================================
  // Retire in limb order
  // ===========================================================================

  ret_e            state_q;
  logic [CtxW-1:0] rptr_q;
  // retire needs the limb's job fields, size and modulus
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t            cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            drained;

  assign cur = ctx_i[rptr_q];
  assign drained = ctx_live_i[rptr_q] && ctx_prepped_i[rptr_q] && issued_q[rptr_q] &&
                   idle_i[rptr_q];

  assign chk_valid_o = (state_q == RetCheck) && chk_ready_i && !sum_busy_i[rptr_q];
  assign chk_ctx_o = rptr_q;
  assign chk_mod_o = cur.modulus;
  assign chk_log_n_o = cur.log_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RetWait;
      rptr_q  <= '0;
      free_o  <= '0;
      limb_o  <= '0;
    end else begin
      free_o       <= '0;
      limb_o.valid <= 1'b0;
      unique case (state_q)
        RetWait: begin
          if (drained) begin
            state_q <= RetSettle;
          end
        end

        // the write check of the last beat lands in the error capture here
        RetSettle: begin
          state_q <= (ctx_dead_i[rptr_q] || has_err_i[rptr_q]) ? RetErr : RetCheck;
        end

        RetCheck: begin
          if (ctx_dead_i[rptr_q] || has_err_i[rptr_q]) begin
            state_q <= RetErr;
          end else if (chk_valid_o) begin
            state_q <= RetSum;
          end
        end

        RetSum: begin
          if (sum_done_i) begin
            if (sum_fail_i || ctx_dead_i[rptr_q] || has_err_i[rptr_q]) begin
              state_q <= RetErr;
            end else begin
              limb_o.valid   <= 1'b1;
              limb_o.job     <= cur.job;
              limb_o.attempt <= cur.attempt;
              limb_o.step    <= cur.step;
              free_o[rptr_q] <= 1'b1;
              rptr_q         <= ~rptr_q;
              state_q        <= RetWait;
            end
          end
        end

        default: begin
          if (settled_i[rptr_q] && !free_o[rptr_q]) begin
            free_o[rptr_q] <= 1'b1;
            rptr_q         <= ~rptr_q;
            state_q        <= RetWait;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_sum_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_done_i |-> (state_q == RetSum) && (sum_done_ctx_i == rptr_q));

  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_o & ~ctx_live_i) == '0);

  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_done_i & issued_q) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
