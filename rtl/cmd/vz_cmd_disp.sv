// =============================================================================
// vz_cmd_disp.sv : step dispatcher and limb progress counters
// =============================================================================

module vz_cmd_disp
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter logic [NumExec-1:0] UnitPresent = '1
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // step records from the fetch pipeline
  input  step_info_wr_t                            info_wr_i,

  // job table
  input  logic        [NumJobs-1:0]                run_i,
  input  job_hdr_t    [NumJobs-1:0]                hdr_i,
  input  logic        [NumJobs-1:0][AttemptW-1:0]  attempt_i,
  input  logic        [NumJobs-1:0][QueueW-1:0]    queue_i,
  input  logic        [NumJobs-1:0][PageW-1:0]     region_base_i,
  input  job_ev_t                                  start_clr_i,
  input  logic        [NumJobs-1:0]                abort_mask_i,
  output logic        [NumJobs-1:0]                steps_done_o,

  // step buffer reads
  output logic                                     sb_rd_en_o,
  output logic        [SbAddrW-1:0]                sb_rd_addr_o,
  input  logic        [AxiDataW-1:0]               sb_rd_data_i,

  // execution units
  output step_cmd_t                                step_cmd_o,
  output logic        [NumExec-1:0]                step_valid_o,
  input  logic        [NumExec-1:0]                step_ready_i,
  input  logic        [NumJobs-1:0]                store_room_i,
  input  unit_prog_t  [NumExec-1:0]                unit_prog_i,
  input  prog_query_t [NumExec-1:0]                prog_query_i,
  output logic        [NumExec-1:0][LimbW-1:0]     prog_count_o,
  input  logic        [NumJobs-1:0]                store_busy_i,
  output logic        [NumJobs-1:0]                job_active_o,
  output logic        [NumJobs-1:0]                job_progress_o
);

  // verilog_format: off
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned FifoCntW  = $clog2(FifoDepth + 1);
  // verilog_format: on

  // ===========================================================================
  // Step table
  // ===========================================================================

  // step records are written by every fetch before the job can run
  step_info_t [NumJobs-1:0][MaxSteps-1:0]            info_q;
  logic       [NumJobs-1:0][MaxSteps-1:0][LimbW-1:0] count_q;
  logic       [NumJobs-1:0][MaxSteps-1:0]            started_q;
  logic       [NumJobs-1:0][MaxSteps-1:0]            finished_q;
  logic       [NumJobs-1:0][StepW-1:0]               next_q;

  always_ff @(posedge clk_i) begin
    if (info_wr_i.valid) begin
      info_q[info_wr_i.job][info_wr_i.step] <= info_wr_i.info;
    end
  end

  // ===========================================================================
  // Progress reports of the current attempt
  // ===========================================================================

  logic [NumExec-1:0] start_ok;
  logic [NumExec-1:0] limb_ok;

  for (genvar u = 0; u < NumExec; u++) begin : g_report
    assign start_ok[u] = unit_prog_i[u].start.valid &&
                         (unit_prog_i[u].start.attempt == attempt_i[unit_prog_i[u].start.job]);
    assign limb_ok[u]  = unit_prog_i[u].limb.valid &&
                         (unit_prog_i[u].limb.attempt == attempt_i[unit_prog_i[u].limb.job]);
  end

  logic [NumJobs-1:0][MaxSteps-1:0] start_hit;
  logic [NumJobs-1:0][MaxSteps-1:0] limb_hit;
  logic [NumJobs-1:0]               limb_job;

  always_comb begin
    start_hit = '0;
    limb_hit  = '0;
    limb_job  = '0;
    for (int u = 0; u < NumExec; u++) begin
      if (start_ok[u]) begin
        start_hit[unit_prog_i[u].start.job][unit_prog_i[u].start.step] = 1'b1;
      end
      if (limb_ok[u]) begin
        limb_hit[unit_prog_i[u].limb.job][unit_prog_i[u].limb.step] = 1'b1;
        limb_job[unit_prog_i[u].limb.job] = 1'b1;
      end
    end
  end

  for (genvar u = 0; u < NumExec; u++) begin : g_query
    assign prog_count_o[u] = count_q[prog_query_i[u].job][prog_query_i[u].step];
  end

  // ===========================================================================
  // Dispatch selection
  // ===========================================================================

  // A step is picked in one cycle and its command assembled in the next,
  // from registered one-hot job select, because the pick alone fills the
  // cycle at 360 MHz.
  typedef struct packed {
    logic [ExecW-1:0] unit;
    step_cmd_t        cmd;
  } disp_cmd_t;

  logic [NumJobs-1:0]  elig;
  logic [NumExec-1:0]  unit_free;
  logic [NumExec-1:0]  pend_q;
  logic                space;
  logic [NumJobs-1:0]  rr_mask_q;
  logic                pick_any;
  logic [NumJobs-1:0]  pick;

  logic                p1_valid_q;
  logic [NumJobs-1:0]  p1_pick_q;
  logic [JobW-1:0]     p1_job_q;
  logic [StepW-1:0]    p1_step_q;
  logic [ExecW-1:0]    p1_unit_q;
  logic [AttemptW-1:0] p1_attempt_q;

  logic                d1_valid_q;
  disp_cmd_t           d1_q;
  disp_cmd_t           fifo_out;
  logic                fifo_out_valid;
  logic                fifo_pop;
  logic [FifoCntW-1:0] fifo_count;
  logic                head_drop;
  logic                fifo_in_ready;

  // both stages before the queue hold a place in it
  assign space = ((FifoCntW + 1)'(fifo_count) + (FifoCntW + 1)'(d1_valid_q) +
                  (FifoCntW + 1)'(p1_valid_q) - (FifoCntW + 1)'(fifo_pop)) <
                 (FifoCntW + 1)'(FifoDepth);

  // one command per unit between selection and acceptance
  for (genvar u = 0; u < NumExec; u++) begin : g_unit_free
    assign unit_free[u] = UnitPresent[u] && step_ready_i[u] && !pend_q[u];
  end

  // index spaces padded to full width, entries past the step count are never used
  logic [(1 << ExecW)-1:0] unit_free_pad;
  assign unit_free_pad = {{((1 << ExecW) - NumExec) {1'b0}}, unit_free};

  logic [NumJobs-1:0][ExecW-1:0] next_unit;

  for (genvar j = 0; j < NumJobs; j++) begin : g_elig
    logic [ExecW-1:0]        unit;
    logic                    has_producer;
    logic [StepW-1:0]        producer;
    logic                    sync_whole;
    logic                    barrier;
    logic [StepW-1:0]        s;
    logic                    prod_ok;
    logic                    barrier_ok;
    logic [MaxSteps-1:0]     earlier;
    logic [(1 << StepW)-1:0] started;
    logic [(1 << StepW)-1:0] finished;

    assign s          = next_q[j];
    assign unit         = info_q[j][s].unit;
    assign has_producer = info_q[j][s].has_producer;
    assign producer     = info_q[j][s].producer;
    assign sync_whole   = info_q[j][s].sync_whole;
    assign barrier      = info_q[j][s].barrier;
    assign started    = {1'b0, started_q[j]};
    assign finished   = {1'b0, finished_q[j]};
    assign earlier    = (MaxSteps'(1) << s) - 1'b1;
    assign prod_ok    = !has_producer ||
                        (started[producer] && (!sync_whole || finished[producer]));
    assign barrier_ok = !barrier || ((finished_q[j] & earlier) == earlier);
    assign elig[j]    = run_i[j] && !abort_mask_i[j] &&
                        !(start_clr_i.valid && (start_clr_i.job == JobW'(j))) &&
                        (s < hdr_i[j].step_count) && prod_ok && barrier_ok &&
                        unit_free_pad[unit] && space &&
                        ((unit != ExecW'(ExecStore)) || store_room_i[j]);
    assign next_unit[j] = unit;
  end

  // round robin over jobs: the lowest eligible job at or above the mask,
  // else the lowest eligible job
  logic [NumJobs-1:0] elig_hi;
  logic               hi_any;
  logic [NumJobs-1:0] pick_from;

  assign elig_hi   = elig & rr_mask_q;
  assign hi_any    = (elig_hi != '0);
  assign pick_from = hi_any ? elig_hi : elig;
  assign pick_any  = (elig != '0);

  always_comb begin
    for (int j = 0; j < NumJobs; j++) begin
      pick[j] = pick_from[j] && ((pick_from & ((NumJobs'(1) << j) - 1'b1)) == '0);
    end
  end

  // picked fields through one-hot selects
  logic [JobW-1:0]     pick_job;
  logic [StepW-1:0]    pick_step;
  logic [ExecW-1:0]    pick_unit;
  logic [AttemptW-1:0] pick_attempt;

  always_comb begin
    pick_job     = '0;
    pick_step    = '0;
    pick_unit    = '0;
    pick_attempt = '0;
    for (int j = 0; j < NumJobs; j++) begin
      pick_job     |= pick[j] ? JobW'(j) : '0;
      pick_step    |= pick[j] ? next_q[j] : '0;
      pick_unit    |= pick[j] ? next_unit[j] : '0;
      pick_attempt |= pick[j] ? attempt_i[j] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      rr_mask_q  <= '1;
    end else begin
      p1_valid_q <= pick_any;
      if (pick_any) begin
        for (int j = 0; j < NumJobs; j++) begin
          rr_mask_q[j] <= ((pick & ((NumJobs'(1) << j) - 1'b1)) != '0);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_any) begin
      p1_pick_q    <= pick;
      p1_job_q     <= pick_job;
      p1_step_q    <= pick_step;
      p1_unit_q    <= pick_unit;
      p1_attempt_q <= pick_attempt;
    end
  end

  assign sb_rd_en_o   = p1_valid_q;
  assign sb_rd_addr_o = {p1_job_q, p1_step_q + 1'b1};

  // ===========================================================================
  // Command assembly and output queue
  // ===========================================================================

  disp_cmd_t d1_d;

  always_comb begin
    d1_d             = '0;
    d1_d.unit        = p1_unit_q;
    d1_d.cmd.job     = p1_job_q;
    d1_d.cmd.attempt = p1_attempt_q;
    d1_d.cmd.step    = p1_step_q;
    for (int j = 0; j < NumJobs; j++) begin
      if (p1_pick_q[j]) begin
        d1_d.cmd.queue          |= queue_i[j];
        d1_d.cmd.log_n          |= hdr_i[j].log_n;
        d1_d.cmd.region_base    |= region_base_i[j];
        d1_d.cmd.region_slots   |= hdr_i[j].region_slots;
        d1_d.cmd.window_base    |= hdr_i[j].window_base;
        d1_d.cmd.window_len_kib |= hdr_i[j].window_len_kib;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      d1_q <= d1_d;
    end
  end

  disp_cmd_t push_cmd;

  always_comb begin
    push_cmd         = d1_q;
    push_cmd.cmd.rec = rec_words_t'(sb_rd_data_i);
  end

  vz_fifo #(
    .Depth       (FifoDepth),
    .data_t      (disp_cmd_t),
    .FallThrough (1'b0)
  ) u_out_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (d1_valid_q),
    .in_ready_o  (fifo_in_ready),
    .in_data_i   (push_cmd),
    .out_valid_o (fifo_out_valid),
    .out_ready_i (fifo_pop),
    .out_data_o  (fifo_out),
    .count_o     (fifo_count)
  );

  // a command of an aborted, restarted or retired attempt is dropped, not delivered
  assign head_drop = abort_mask_i[fifo_out.cmd.job] || !run_i[fifo_out.cmd.job] ||
                     (attempt_i[fifo_out.cmd.job] != fifo_out.cmd.attempt);
  assign fifo_pop  = fifo_out_valid && (head_drop || step_ready_i[fifo_out.unit]);

  always_comb begin
    step_valid_o = '0;
    if (fifo_out_valid && !head_drop) begin
      step_valid_o[fifo_out.unit] = 1'b1;
    end
  end

  assign step_cmd_o = fifo_out.cmd;

  // ===========================================================================
  // Job and step state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      started_q  <= '0;
      finished_q <= '0;
      next_q     <= '0;
      pend_q     <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        for (int s = 0; s < MaxSteps; s++) begin
          if (start_hit[j][s] || limb_hit[j][s]) begin
            started_q[j][s] <= 1'b1;
          end
          if (limb_hit[j][s]) begin
            count_q[j][s] <= count_q[j][s] + 1'b1;
            if ((count_q[j][s] + 1'b1) == info_q[j][s].limb_count) begin
              finished_q[j][s] <= 1'b1;
            end
          end
        end
      end

      for (int j = 0; j < NumJobs; j++) begin
        if (pick[j]) begin
          next_q[j] <= next_q[j] + 1'b1;
        end
      end

      // every attempt starts from step 0 with clear counters
      if (start_clr_i.valid) begin
        count_q[start_clr_i.job]    <= '0;
        started_q[start_clr_i.job]  <= '0;
        finished_q[start_clr_i.job] <= '0;
        next_q[start_clr_i.job]     <= '0;
      end

      for (int u = 0; u < NumExec; u++) begin
        if (fifo_pop && (fifo_out.unit == ExecW'(u))) begin
          pend_q[u] <= 1'b0;
        end
        if (pick_any && (pick_unit == ExecW'(u))) begin
          pend_q[u] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs to the job table and the integrity unit
  // ===========================================================================

  logic [NumJobs-1:0] active_q;
  logic [NumJobs-1:0] progress_q;

  for (genvar j = 0; j < NumJobs; j++) begin : g_done
    logic [MaxSteps-1:0] used;
    assign used            = (MaxSteps'(1) << hdr_i[j].step_count) - 1'b1;
    assign steps_done_o[j] = ((finished_q[j] & used) == used);
  end

  // A started step that waits for its producer's next limb is not running,
  // so a job queued behind another tenant's step does not count for the
  // watchdog. A job whose steps are done stays active while the store
  // engine holds its close, so a write response that never comes still
  // expires the watchdog.
  logic [NumJobs-1:0][MaxSteps-1:0] running_step;

  for (genvar j = 0; j < NumJobs; j++) begin : g_running
    for (genvar s = 0; s < MaxSteps; s++) begin : g_step
      logic [StepW-1:0] prod;
      logic             fed;
      assign prod = info_q[j][s].producer;
      assign fed  = !info_q[j][s].has_producer || finished_q[j][prod] ||
                    (count_q[j][prod] > count_q[j][s]);
      assign running_step[j][s] = started_q[j][s] && !finished_q[j][s] && fed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= '0;
      progress_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        active_q[j] <= run_i[j] && ((running_step[j] != '0) ||
                                    (steps_done_o[j] && store_busy_i[j]));
      end
      progress_q <= limb_job;
    end
  end

  assign job_active_o   = active_q;
  assign job_progress_o = progress_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // a presented command stays until taken, unless its attempt was abandoned
  a_cmd_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_valid_o != '0) && !(|(step_valid_o & step_ready_i)) |=>
      (step_valid_o == $past(step_valid_o)) && $stable(step_cmd_o) || head_drop);

  a_one_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(step_valid_o));

  a_present_only: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (step_valid_o & ~UnitPresent) == '0);

  a_fifo_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    d1_valid_q |-> fifo_in_ready);

  a_limb_in_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    limb_ok[ExecLoad] |->
      !finished_q[unit_prog_i[ExecLoad].limb.job][unit_prog_i[ExecLoad].limb.step]);

  a_no_x: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_o, job_active_o, job_progress_o}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
