// =============================================================================
// vz_cmd_retire.sv : in-order retirement and completion records
// =============================================================================

module vz_cmd_retire
  import vz_pkg::*;
  import vz_cmd_pkg::*;
(
  input  logic                                    clk_i,
  input  logic                                    rst_ni,

  // queue registers
  input  queue_regs_t [NumQueues-1:0]             queue_i,
  input  logic        [RetryW-1:0]                retry_limit_i,
  input  logic        [NumQueues-1:0]             clear_stop_i,

  // job table
  input  logic        [NumQueues-1:0]             head_done_i,
  input  logic        [NumQueues-1:0][JobW-1:0]   head_job_i,
  input  cpl_info_t   [NumJobs-1:0]               cpl_info_i,
  output retire_t                                 retire_o,

  // store engine
  output cpl_req_t                                cpl_req_o,
  input  logic                                    cpl_req_ready_i,
  input  cpl_rsp_t                                cpl_rsp_i,

  // queue errors
  output queue_stop_t                             stop_o,
  output err_event_t                              err_o
);

  // ===========================================================================
  // Per-queue state
  // ===========================================================================

  typedef enum logic [1:0] {
    RtIdle = 2'd0,
    RtWait = 2'd1,
    RtHold = 2'd2
  } rt_state_e;

  rt_state_e [NumQueues-1:0]             state_q;
  logic      [NumQueues-1:0][RetryW-1:0] tries_q;
  cpl_req_t                              req_q;
  logic      [QueueW-1:0]                rr_q;

  // completion ring full: CR_TAIL - CR_HEAD = 2^CR_SIZE_LOG
  logic [NumQueues-1:0] ring_full;
  logic [NumQueues-1:0] ready;

  for (genvar q = 0; q < NumQueues; q++) begin : g_ready
    logic [RingPtrW:0] used;
    assign used         = {1'b0, queue_i[q].cr_tail - queue_i[q].cr_head};
    assign ring_full[q] = (used == ((RingPtrW + 1)'(1) << queue_i[q].cr_size_log));
    assign ready[q]     = head_done_i[q] && (state_q[q] == RtIdle) && !ring_full[q];
  end

  // ===========================================================================
  // Record selection, one queue at a time on the request port
  // ===========================================================================

  logic              pick_any;
  logic [QueueW-1:0] pick_queue;

  always_comb begin
    pick_any   = 1'b0;
    pick_queue = '0;
    for (int i = 0; i < NumQueues; i++) begin
      logic [QueueW-1:0] q;
      q = rr_q + QueueW'(i);
      if (!pick_any && ready[q]) begin
        pick_any   = 1'b1;
        pick_queue = q;
      end
    end
  end

  logic              load;
  cpl_info_t         info;
  cpl_rec_t          rec;
  logic [SizeLogW-1:0] cr_size_log;
  logic [RingPtrW-1:0] cr_tail;
  logic [AxiAddrW-1:6] cr_base;
  logic [RingPtrW-1:0] cr_index;
  logic [AxiAddrW-1:0] rec_addr;

  assign load     = pick_any && !req_q.valid;
  assign info     = cpl_info_i[head_job_i[pick_queue]];
  assign cr_size_log = queue_i[pick_queue].cr_size_log;
  assign cr_tail     = queue_i[pick_queue].cr_tail;
  assign cr_base     = queue_i[pick_queue].cr_base;
  assign cr_index    = cr_tail & ((RingPtrW'(1) << cr_size_log) - 1'b1);
  assign rec_addr    = {cr_base + (AxiAddrW - 6)'(cr_index), 6'b0};

  always_comb begin
    rec            = '0;
    rec.job_tag    = info.job_tag;
    rec.ring_index = info.ring_index;
    rec.queue      = info.queue;
    rec.status     = info.status;
    rec.attempts   = info.attempts;
    rec.cause      = info.cause;
    rec.rule       = info.rule;
    rec.unit       = info.unit;
    rec.step       = info.step;
    rec.limb       = info.limb;
    rec.detail     = info.detail;
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic              rsp_ok;
  logic              rsp_bad;
  logic [QueueW-1:0] rsp_queue;
  logic              rsp_retry;
  logic [3:0]          rsp_status;
  logic [RingPtrW-1:0] rsp_ring;

  assign rsp_queue = cpl_rsp_i.queue;
  assign rsp_ok    = cpl_rsp_i.valid && cpl_rsp_i.ok;
  assign rsp_bad   = cpl_rsp_i.valid && !cpl_rsp_i.ok;
  assign rsp_retry = (tries_q[rsp_queue] < retry_limit_i);
  assign rsp_status = cpl_info_i[head_job_i[rsp_queue]].status;
  assign rsp_ring   = cpl_info_i[head_job_i[rsp_queue]].ring_index;

  // retirement is taken in the cycle of the OKAY response
  always_comb begin
    retire_o        = '0;
    retire_o.valid  = rsp_ok;
    retire_o.queue  = rsp_queue;
    retire_o.job    = head_job_i[rsp_queue];
    retire_o.failed = (rsp_status != StatusOk);
  end

  queue_stop_t stop_q;
  err_event_t  err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {NumQueues{RtIdle}};
      tries_q <= '0;
      req_q   <= '0;
      rr_q    <= '0;
      stop_q  <= '0;
      err_q   <= '0;
    end else begin
      stop_q.valid <= 1'b0;
      err_q.valid  <= 1'b0;

      if (req_q.valid && cpl_req_ready_i) begin
        req_q.valid <= 1'b0;
      end
      if (load) begin
        req_q.valid         <= 1'b1;
        req_q.queue         <= pick_queue;
        req_q.addr          <= rec_addr;
        req_q.data          <= AxiDataW'(rec);
        state_q[pick_queue] <= RtWait;
        rr_q                <= pick_queue + 1'b1;
      end

      if (rsp_ok) begin
        state_q[rsp_queue] <= RtIdle;
        tries_q[rsp_queue] <= '0;
      end

      // rewrite, or stop the queue once the rewrites are used up
      if (rsp_bad) begin
        if (rsp_retry) begin
          state_q[rsp_queue] <= RtIdle;
          tries_q[rsp_queue] <= tries_q[rsp_queue] + 1'b1;
        end else begin
          state_q[rsp_queue] <= RtHold;
          stop_q.valid       <= 1'b1;
          stop_q.queue       <= rsp_queue;
          stop_q.cause       <= CauseCplWrite;
          err_q              <= '0;
          err_q.valid        <= 1'b1;
          err_q.queue        <= rsp_queue;
          err_q.cause        <= CauseCplWrite;
          err_q.detail       <= 64'(rsp_ring);
        end
      end

      // CLEAR_STOP writes the record again with a fresh budget
      for (int q = 0; q < NumQueues; q++) begin
        if (clear_stop_i[q] && (state_q[q] == RtHold)) begin
          state_q[q] <= RtIdle;
          tries_q[q] <= '0;
        end
      end
    end
  end

  assign cpl_req_o = req_q;
  assign stop_o    = stop_q;
  assign err_o     = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_req_o.valid && !cpl_req_ready_i |=> cpl_req_o.valid && $stable(cpl_req_o));

  a_rsp_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_rsp_i.valid |-> (state_q[cpl_rsp_i.queue] == RtWait));

  a_one_outstanding: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> (state_q[pick_queue] == RtIdle));

  a_rsp_after_req: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_rsp_i.valid |-> !(req_q.valid && (req_q.queue == cpl_rsp_i.queue)));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
