// =============================================================================
// vz_load_err.sv : first error per job attempt, one event per cycle
// =============================================================================

module vz_load_err
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // error sources
  input  load_err_t                             gen_err_i,
  input  load_err_t  [AxiPorts-1:0]             port_err_i,
  input  load_err_t                             mod_err_i,
  input  load_err_t                             verdict_i,
  input  load_err_t                             key_err_i,
  input  load_err_t                             const_err_i,

  // contexts, key and constant contexts last
  input  load_tag_t  [NumErrCtx-1:0]            tag_i,
  input  logic       [NumErrCtx-1:0]            take_i,
  output logic       [NumErrCtx-1:0]            halt_o,

  // job state
  input  logic       [NumJobs-1:0]              abort_i,
  input  logic       [NumJobs-1:0]              busy_i,

  output err_event_t                            err_event_o
);

  localparam int unsigned NumSrc = AxiPorts + 5;
  localparam int unsigned LatchW = $clog2(NumErrCtx);

  typedef enum logic [1:0] {
    LatchEmpty = 2'd0,
    LatchPend  = 2'd1,
    LatchDone  = 2'd2
  } latch_e;

  latch_e    [NumErrCtx-1:0] latch_q;
  load_err_t [NumErrCtx-1:0] event_q;
  load_err_t [NumSrc-1:0]    src;

  // fixed order: address checks, R responses, modulus table, verdicts
  assign src[0] = gen_err_i;
  for (genvar p = 0; p < AxiPorts; p++) begin : gen_src
    assign src[1+p] = port_err_i[p];
  end
  assign src[AxiPorts+1] = mod_err_i;
  assign src[AxiPorts+2] = verdict_i;
  assign src[AxiPorts+3] = key_err_i;
  assign src[AxiPorts+4] = const_err_i;

  // ===========================================================================
  // Latches
  // ===========================================================================

  logic      [NumErrCtx-1:0] hit;
  load_err_t [NumErrCtx-1:0] first;

  always_comb begin
    for (int unsigned c = 0; c < NumErrCtx; c++) begin
      hit[c]   = 1'b0;
      first[c] = '0;
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (!hit[c] && src[s].valid && (src[s].stream == StreamW'(c))) begin
          hit[c]   = 1'b1;
          first[c] = src[s];
        end
      end
    end
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  logic       [LatchW-1:0]                rr_q;
  logic                                   any_pend;
  logic       [LatchW-1:0]                pick;
  logic       [NumJobs-1:0]               sent_q;
  logic       [NumJobs-1:0][AttemptW-1:0] sent_attempt_q;
  // the event takes its attempt from the latch
  /* verilator lint_off UNUSEDSIGNAL */
  load_tag_t                              pick_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   duplicate;

  always_comb begin
    logic [LatchW:0] idx;
    any_pend = 1'b0;
    pick     = '0;
    for (int unsigned i = 0; i < NumErrCtx; i++) begin
      idx = {1'b0, rr_q} + (LatchW + 1)'(i);
      if (idx >= (LatchW + 1)'(NumErrCtx)) begin
        idx = idx - (LatchW + 1)'(NumErrCtx);
      end
      if (!any_pend && (latch_q[idx[LatchW-1:0]] == LatchPend) &&
          !abort_i[tag_i[idx[LatchW-1:0]].job]) begin
        any_pend = 1'b1;
        pick     = idx[LatchW-1:0];
      end
    end
  end

  assign pick_step = tag_i[pick];
  assign duplicate = sent_q[pick_step.job] &&
                     (sent_attempt_q[pick_step.job] == event_q[pick].attempt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q <= {NumErrCtx{LatchEmpty}};
      event_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumErrCtx; c++) begin
        if (take_i[c]) begin
          latch_q[c] <= LatchEmpty;
        end else if ((latch_q[c] == LatchEmpty) && hit[c]) begin
          latch_q[c] <= LatchPend;
          event_q[c] <= first[c];
        end else if ((latch_q[c] == LatchPend) &&
                     (abort_i[tag_i[c].job] || (any_pend && (pick == LatchW'(c))))) begin
          latch_q[c] <= LatchDone;
        end
      end
    end
  end

  // A job's sent flag is cleared once the engine holds no work of the job,
  // so the next attempt or the next owner of the entry reports again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q         <= '0;
      sent_attempt_q <= '0;
      rr_q           <= '0;
      err_event_o    <= '0;
    end else begin
      sent_q            <= sent_q & busy_i;
      err_event_o.valid <= 1'b0;
      if (any_pend) begin
        rr_q <= (pick == LatchW'(NumErrCtx - 1)) ? '0 : pick + 1'b1;
        if (!duplicate) begin
          sent_q[pick_step.job]         <= 1'b1;
          sent_attempt_q[pick_step.job] <= event_q[pick].attempt;
          err_event_o.valid             <= 1'b1;
          err_event_o.has_job           <= 1'b1;
          err_event_o.job               <= pick_step.job;
          err_event_o.attempt           <= event_q[pick].attempt;
          err_event_o.queue             <= pick_step.queue_index;
          err_event_o.cause             <= event_q[pick].cause;
          err_event_o.step              <= pick_step.step;
          err_event_o.limb              <= event_q[pick].limb;
          err_event_o.detail            <= event_q[pick].detail;
        end
      end
    end
  end

  for (genvar c = 0; c < NumErrCtx; c++) begin : gen_halt
    assign halt_o[c] = (latch_q[c] != LatchEmpty);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_src_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({gen_err_i.valid, port_err_i[0].valid, port_err_i[1].valid,
                 port_err_i[2].valid, port_err_i[3].valid, mod_err_i.valid,
                 verdict_i.valid, key_err_i.valid, const_err_i.valid, take_i}));

  // every event carries the attempt of the step that raised it
  for (genvar c = 0; c < NumErrCtx; c++) begin : gen_attempt_asserts
    a_event_attempt: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (latch_q[c] == LatchPend) |-> event_q[c].attempt == tag_i[c].attempt);
  end

  a_src_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    gen_err_i.valid |-> gen_err_i.stream < StreamW'(NumErrCtx));

  a_side_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!key_err_i.valid || (key_err_i.stream == StreamW'(KeyStream))) &&
    (!const_err_i.valid || (const_err_i.stream == StreamW'(ConstStream))));

  a_one_per_attempt: assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_event_o.valid |=> !err_event_o.valid || (err_event_o.job != $past(err_event_o.job)) ||
                          (err_event_o.attempt != $past(err_event_o.attempt)));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
