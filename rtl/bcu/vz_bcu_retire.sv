// =============================================================================
// vz_bcu_retire.sv : in-order conversion limb completion
// =============================================================================

// A limb retires once all its reads are issued and all its results have left
// the output buffer. A clean result limb is reported finished; a scaled
// source limb leaves silently, and a limb with an error or of an aborted job
// waits for its error to be settled and leaves without a report.
module vz_bcu_retire
  import vz_pkg::*;
  import vz_bcu_pkg::*;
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

  // completion
  output step_tag_t              limb_o,
  output logic      [NumCtx-1:0] free_o
);

  typedef enum logic [1:0] {
    RetWait,
    RetSettle,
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
  // retire needs the limb's job fields and kind
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t            cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            drained;

  assign cur = ctx_i[rptr_q];
  assign drained = ctx_live_i[rptr_q] && ctx_prepped_i[rptr_q] && issued_q[rptr_q] &&
                   idle_i[rptr_q];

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

        // the write check of the last result lands in the error capture here
        RetSettle: begin
          if (ctx_dead_i[rptr_q] || has_err_i[rptr_q]) begin
            state_q <= RetErr;
          end else begin
            limb_o.valid   <= !cur.scale;
            limb_o.job     <= cur.job;
            limb_o.attempt <= cur.attempt;
            limb_o.step    <= cur.step;
            free_o[rptr_q] <= 1'b1;
            rptr_q         <= ~rptr_q;
            state_q        <= RetWait;
          end
        end

        default: begin
          if (settled_i[rptr_q]) begin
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

  a_free_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_o & ~ctx_live_i) == '0);

  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_done_i & issued_q) == '0);

  a_report_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) limb_o.valid |-> !$past(
      cur.scale
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
