// =============================================================================
// vz_store_err.sv : first-error filter, error events and completion responses
// =============================================================================

module vz_store_err
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  parameter int unsigned NumCand = 6
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // error candidates, lower index first
  input  st_err_t [NumCand-1:0]         cand_i,

  // queue of every job, from accepted steps
  input  logic                          step_push_i,
  input  logic [JobW-1:0]               step_job_i,
  input  logic [QueueW-1:0]             step_queue_i,

  // job state
  input  logic [NumJobs-1:0]            abort_i,
  output logic [NumJobs-1:0]            pend_o,
  output err_event_t                    err_event_o,

  // completion record responses from the ports
  input  logic [AxiPorts-1:0]           cpl_valid_i,
  input  logic [AxiPorts-1:0][QueueW-1:0] cpl_queue_i,
  input  logic [AxiPorts-1:0]           cpl_ok_i,
  output cpl_rsp_t                      cpl_rsp_o
);

  typedef struct packed {
    logic [AttemptW-1:0] attempt;
    logic [7:0]          cause;
    logic [StepW-1:0]    step;
    logic [LimbW-1:0]    limb;
    logic [63:0]         detail;
  } payload_t;

  // ===========================================================================
  // First error per job attempt
  // ===========================================================================

  // A job reports again only after its abort mask has fallen, which happens
  // at the restart or retirement of the attempt. The pending event keeps the
  // job busy, so the mask cannot fall while it is held.
  logic [NumJobs-1:0]              reported_q;
  logic [NumJobs-1:0]              pend_q;
  logic [NumJobs-1:0]              abort_q;
  payload_t                        payload_q [NumJobs];
  logic [QueueW-1:0]               queue_q   [NumJobs];
  logic [NumJobs-1:0]              take;
  logic [NumJobs-1:0][$clog2(NumCand)-1:0] take_src;

  always_comb begin
    take     = '0;
    take_src = '0;
    for (int j = 0; j < NumJobs; j++) begin
      for (int s = NumCand - 1; s >= 0; s--) begin
        if (cand_i[s].valid && (cand_i[s].job == JobW'(j)) && !reported_q[j]) begin
          take[j]     = 1'b1;
          take_src[j] = ($clog2(NumCand))'(s);
        end
      end
    end
  end

  // ===========================================================================
  // Event output, round robin over the jobs
  // ===========================================================================

  logic [JobW-1:0] rr_q;
  logic [JobW-1:0] pick;
  logic            pick_any;

  always_comb begin
    pick     = rr_q;
    pick_any = 1'b0;
    for (int i = NumJobs - 1; i >= 0; i--) begin
      if (pend_q[JobW'(32'(rr_q)+i)]) begin
        pick     = JobW'(32'(rr_q) + i);
        pick_any = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q  <= '0;
      pend_q      <= '0;
      abort_q     <= '0;
      rr_q        <= '0;
      err_event_o <= '0;
    end else begin
      abort_q     <= abort_i;
      err_event_o <= '0;

      for (int j = 0; j < NumJobs; j++) begin
        if (take[j]) begin
          reported_q[j] <= 1'b1;
          pend_q[j]     <= 1'b1;
        end else if (abort_q[j] && !abort_i[j]) begin
          reported_q[j] <= 1'b0;
        end
      end

      if (pick_any) begin
        pend_q[pick] <= 1'b0;
        rr_q         <= pick + 1'b1;
        err_event_o  <= '{valid: 1'b1, has_job: 1'b1, job: pick,
                          attempt: payload_q[pick].attempt, queue: queue_q[pick],
                          cause: payload_q[pick].cause, step: payload_q[pick].step,
                          limb: payload_q[pick].limb, detail: payload_q[pick].detail};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NumJobs; j++) begin
      if (take[j]) begin
        payload_q[j] <= '{
            attempt: cand_i[take_src[j]].attempt,
            cause: cand_i[take_src[j]].cause,
            step: cand_i[take_src[j]].step,
            limb: cand_i[take_src[j]].limb,
            detail: cand_i[take_src[j]].detail
        };
      end
    end
    if (step_push_i) begin
      queue_q[step_job_i] <= step_queue_i;
    end
  end

  assign pend_o = pend_q;

  // ===========================================================================
  // Completion record responses
  // ===========================================================================

  logic [NumQueues-1:0] cpl_pend_q;
  logic [NumQueues-1:0] cpl_ok_q;
  logic [QueueW-1:0]    cpl_pick;
  logic                 cpl_any;

  always_comb begin
    cpl_pick = '0;
    cpl_any  = 1'b0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      if (cpl_pend_q[q]) begin
        cpl_pick = QueueW'(q);
        cpl_any  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_pend_q <= '0;
      cpl_ok_q   <= '0;
      cpl_rsp_o  <= '0;
    end else begin
      cpl_rsp_o <= '0;
      if (cpl_any) begin
        cpl_pend_q[cpl_pick] <= 1'b0;
        cpl_rsp_o            <= '{valid: 1'b1, queue: cpl_pick, ok: cpl_ok_q[cpl_pick]};
      end
      for (int p = 0; p < AxiPorts; p++) begin
        if (cpl_valid_i[p]) begin
          cpl_pend_q[cpl_queue_i[p]] <= 1'b1;
          cpl_ok_q[cpl_queue_i[p]]   <= cpl_ok_i[p];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_pend_reported: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pend_q & ~reported_q) == '0);

  logic [NumQueues-1:0] cpl_new;

  always_comb begin
    cpl_new = '0;
    for (int p = 0; p < AxiPorts; p++) begin
      if (cpl_valid_i[p]) begin
        cpl_new[cpl_queue_i[p]] = 1'b1;
      end
    end
  end

  // the command processor keeps at most one record per queue outstanding
  a_cpl_one_per_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($countones(cpl_new) == $countones(cpl_valid_i)) && ((cpl_new & cpl_pend_q) == '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
