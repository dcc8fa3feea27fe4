// =============================================================================
// vz_err_capture.sv : first-error capture per limb and event reporting
// =============================================================================

// Each limb keeps the first error seen for it. One event leaves per cycle,
// and only the first of each job attempt is reported: a job already aborted,
// or already reported in the same attempt, is marked settled silently. The
// reported mark of a job clears when its abort ends, as the entry then
// restarts or retires.
module vz_err_capture
  import vz_pkg::*;
#(
  parameter int unsigned NumCtx     = 2,
  parameter int unsigned NumSources = 1,
  parameter type         ctx_t      = logic,
  parameter type         ctx_err_t  = logic,

  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input ctx_err_t [NumSources-1:0] src_i,
  input logic     [    NumCtx-1:0] clear_i,
  input ctx_t     [    NumCtx-1:0] ctx_i,
  input logic     [   NumJobs-1:0] abort_i,

  output err_event_t              err_event_o,
  output logic       [NumCtx-1:0] has_err_o,
  output logic       [NumCtx-1:0] settled_o
);

  // ===========================================================================
  // Capture
  // ===========================================================================

  logic [NumCtx-1:0] err_q;
  logic [NumCtx-1:0] sent_q;
  logic [       7:0] cause_q    [NumCtx];
  logic [      63:0] detail_q   [NumCtx];
  logic [NumCtx-1:0] take;
  logic [NumCtx-1:0] send;
  logic [       7:0] take_cause [NumCtx];
  logic [      63:0] take_detail[NumCtx];

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      take[c]        = 1'b0;
      take_cause[c]  = '0;
      take_detail[c] = '0;
      for (int s = NumSources - 1; s >= 0; s--) begin
        if (src_i[s].valid && (src_i[s].ctx == CtxW'(c))) begin
          take[c]        = !err_q[c];
          take_cause[c]  = src_i[s].cause;
          take_detail[c] = src_i[s].detail;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q  <= '0;
      sent_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (clear_i[c]) begin
          err_q[c]  <= 1'b0;
          sent_q[c] <= 1'b0;
        end else begin
          if (take[c]) begin
            err_q[c] <= 1'b1;
          end
          if (send[c]) begin
            sent_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (take[c]) begin
        cause_q[c]  <= take_cause[c];
        detail_q[c] <= take_detail[c];
      end
    end
  end

  assign has_err_o = err_q;
  assign settled_o = ~err_q | sent_q;

  // ===========================================================================
  // Report
  // ===========================================================================

  logic [ NumJobs-1:0] abort_q;
  logic [ NumJobs-1:0] rep_q;
  logic [AttemptW-1:0] rep_attempt_q[NumJobs];
  logic                pick_valid;
  logic [    CtxW-1:0] pick;
  // the event takes the limb's job fields
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                pick_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                silent;

  always_comb begin
    pick_valid = 1'b0;
    pick       = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (err_q[c] && !sent_q[c]) begin
        pick_valid = 1'b1;
        pick       = CtxW'(c);
      end
    end
  end

  assign pick_ctx = ctx_i[pick];
  assign silent   = abort_i[pick_ctx.job] ||
                    (rep_q[pick_ctx.job] && (rep_attempt_q[pick_ctx.job] == pick_ctx.attempt));

  always_comb begin
    send = '0;
    if (pick_valid) begin
      send[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q     <= '0;
      rep_q       <= '0;
      err_event_o <= '0;
    end else begin
      abort_q           <= abort_i;
      rep_q             <= rep_q & ~(abort_q & ~abort_i);
      err_event_o.valid <= pick_valid && !silent;
      if (pick_valid && !silent) begin
        rep_q[pick_ctx.job] <= 1'b1;
        err_event_o.has_job <= 1'b1;
        err_event_o.job     <= pick_ctx.job;
        err_event_o.attempt <= pick_ctx.attempt;
        err_event_o.queue   <= pick_ctx.queue_index;
        err_event_o.cause   <= cause_q[pick];
        err_event_o.step    <= pick_ctx.step;
        err_event_o.limb    <= pick_ctx.limb;
        err_event_o.detail  <= detail_q[pick];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_valid && !silent) begin
      rep_attempt_q[pick_ctx.job] <= pick_ctx.attempt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic [NumSources-1:0] src_valid;

  for (genvar s = 0; s < NumSources; s++) begin : gen_src_valid
    assign src_valid[s] = src_i[s].valid;
  end

  a_src_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(src_valid));

  a_one_event_per_attempt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_event_o.valid |=> !err_event_o.valid || (err_event_o.job != $past(
      err_event_o.job
  )) || (err_event_o.attempt != $past(
      err_event_o.attempt
  )));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
