// =============================================================================
// vz_aut_retire.sv : in-order limb completion with the sum check
// =============================================================================

// A limb retires once all its rows are issued and have left the output
// buffer. A clean limb then runs its sum check and is reported finished only
// if that passes; a limb with an error or of an aborted job waits for its
// error to be settled and leaves without a report. A context is freed only
// when no sum of it is still in the adder trees, because the next limb of
// that context clears its sums.
module vz_aut_retire
  import vz_pkg::*;
  import vz_aut_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limb state
  // retire reports the limb's job fields only
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_t [NumCtx-1:0] ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NumCtx-1:0] ctx_live_i,
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] issue_done_i,
  input logic [NumCtx-1:0] idle_i,
  input logic [NumCtx-1:0] has_err_i,
  input logic [NumCtx-1:0] settled_i,

  // sum check
  output logic              chk_valid_o,
  output logic [  CtxW-1:0] chk_ctx_o,
  input  logic [NumCtx-1:0] sum_busy_i,
  input  logic              sum_done_i,
  input  logic              sum_fail_i,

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
  logic            drained;
  logic            bad;

  assign drained     = ctx_live_i[rptr_q] && issued_q[rptr_q] && idle_i[rptr_q];
  assign bad         = ctx_dead_i[rptr_q] || has_err_i[rptr_q];

  assign chk_valid_o = (state_q == RetCheck) && !bad && !sum_busy_i[rptr_q];
  assign chk_ctx_o   = rptr_q;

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

        // the write check of the last row lands in the error capture here
        RetSettle: begin
          state_q <= bad ? RetErr : RetCheck;
        end

        RetCheck: begin
          if (bad) begin
            state_q <= RetErr;
          end else if (chk_valid_o) begin
            state_q <= RetSum;
          end
        end

        RetSum: begin
          if (sum_done_i) begin
            if (sum_fail_i || bad) begin
              state_q <= RetErr;
            end else begin
              limb_o.valid   <= 1'b1;
              limb_o.job     <= ctx_i[rptr_q].job;
              limb_o.attempt <= ctx_i[rptr_q].attempt;
              limb_o.step    <= ctx_i[rptr_q].step;
              free_o[rptr_q] <= 1'b1;
              rptr_q         <= ~rptr_q;
              state_q        <= RetWait;
            end
          end
        end

        default: begin
          if (settled_i[rptr_q] && !sum_busy_i[rptr_q] && !free_o[rptr_q]) begin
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_done_i |-> (state_q == RetSum));

  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_o & ~ctx_live_i) == '0);

  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_done_i & issued_q) == '0);

  a_limb_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) limb_o.valid |-> !$past(bad));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
