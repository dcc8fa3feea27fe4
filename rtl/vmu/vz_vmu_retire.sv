// =============================================================================
// vz_vmu_retire.sv : in-order limb completion of the vector unit
// =============================================================================

// A limb retires once all its reads have left the lanes and all its result
// rows have left the buffer. After the last checks have settled, a clean
// limb is reported finished, for VMU_MAC_KEY only once its key limb passed
// its checks. A limb with an error or of an aborted job waits for its error
// to be settled and leaves without a report.
module vz_vmu_retire
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limb state; retire takes the job fields and operation of a limb
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_t [NumCtx-1:0] ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NumCtx-1:0] ctx_live_i,
  input logic [NumCtx-1:0] ctx_prepped_i,
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] issue_done_i,
  input logic [NumCtx-1:0] idle_i,
  input logic [NumCtx-1:0] has_err_i,
  input logic [NumCtx-1:0] settled_i,
  input logic [NumCtx-1:0] key_checked_i,

  // completion
  output step_tag_t              limb_o,
  output logic      [NumCtx-1:0] free_o
);

  typedef enum logic [1:0] {
    RetWait,
    RetSettle,
    RetKey,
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

  ret_e               state_q;
  logic [   CtxW-1:0] rptr_q;
  logic [SettleW-1:0] settle_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t               cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               drained;
  logic               failed;
  logic               key_wait;

  assign cur = ctx_i[rptr_q];
  assign drained = ctx_live_i[rptr_q] && ctx_prepped_i[rptr_q] && issued_q[rptr_q] &&
                   idle_i[rptr_q];
  assign failed = ctx_dead_i[rptr_q] || has_err_i[rptr_q];
  assign key_wait = (cur.op == VMacKey) && !key_checked_i[rptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= RetWait;
      rptr_q   <= '0;
      settle_q <= '0;
      free_o   <= '0;
      limb_o   <= '0;
    end else begin
      free_o       <= '0;
      limb_o.valid <= 1'b0;
      unique case (state_q)
        RetWait: begin
          if (drained) begin
            settle_q <= SettleW'(SettleCycles);
            state_q  <= RetSettle;
          end
        end

        // the write check of the last row lands in the error capture here
        RetSettle: begin
          settle_q <= settle_q - 1'b1;
          if (settle_q == '0) begin
            state_q <= failed ? RetErr : RetKey;
          end
        end

        RetKey: begin
          if (failed) begin
            state_q <= RetErr;
          end else if (!key_wait) begin
            limb_o.valid   <= 1'b1;
            limb_o.job     <= cur.owner.job;
            limb_o.attempt <= cur.owner.attempt;
            limb_o.step    <= cur.owner.step;
            free_o[rptr_q] <= 1'b1;
            rptr_q         <= rptr_q + 1'b1;
            state_q        <= RetWait;
          end
        end

        default: begin
          if (settled_i[rptr_q] && !free_o[rptr_q]) begin
            free_o[rptr_q] <= 1'b1;
            rptr_q         <= rptr_q + 1'b1;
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

  a_report_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == RetKey) && !failed && !key_wait |-> drained);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
