// =============================================================================
// vz_store_steps.sv : STORE step records, producer polling and limb rotation
// =============================================================================

module vz_store_steps
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  // dispatch
  input  step_cmd_t          step_cmd_i,
  input  logic               step_valid_i,
  output logic               step_ready_o,
  output logic [NumJobs-1:0] room_o,
  output step_tag_t          start_o,

  // producer progress
  output prog_query_t        prog_query_o,
  input  logic [LimbW-1:0]   prog_count_i,

  // limb service by address generation
  input  logic               srv_ready_i,
  output logic               srv_valid_o,
  output logic [RecW-1:0]    srv_idx_o,
  output st_step_t           srv_step_o,
  output st_rec_state_t      srv_state_o,
  input  st_wb_t             wb_i,

  // job state
  input  logic [NumJobs-1:0]               abort_i,
  output logic [NumJobs-1:0][AttemptW-1:0] attempt_o,
  input  logic [NumJobs-1:0]               stale_i,
  output logic [NumJobs-1:0]               busy_o,
  output logic [NumJobs-1:0]               turn_wait_o
);

  localparam int unsigned StepBits = $bits(st_step_t);

  // ===========================================================================
  // Record decode
  // ===========================================================================

  // reserved words and the LOAD extent are not used by a STORE
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic st_step_t decode(input step_cmd_t cmd);
    xfer_rec_t rec;
    st_step_t  step;
    rec                  = xfer_rec_t'(cmd.rec);
    step.job             = cmd.job;
    step.attempt         = cmd.attempt;
    step.step            = cmd.step;
    step.log_n           = cmd.log_n;
    step.region_base     = cmd.region_base;
    step.region_slots    = cmd.region_slots;
    step.window_base_kib = cmd.window_base[AxiAddrW-1:10];
    step.window_len_kib  = cmd.window_len_kib;
    step.limb_count      = rec.common.limb_count;
    step.first_mod       = rec.common.first_mod;
    step.producer        = rec.common.producer;
    step.has_producer    = rec.common.has_producer;
    step.sync_whole      = rec.common.sync_whole;
    step.granule_burst   = rec.granule_burst;
    step.mem_mode        = agu_mode_e'(rec.mem_mode);
    step.reg_mode        = agu_mode_e'(rec.reg_mode);
    step.mem_rc_bits     = rec.mem_rc_bits;
    step.reg_rc_bits     = rec.reg_rc_bits;
    step.mem_base        = {rec.mem_base_hi, rec.mem_base_lo};
    step.mem_index       = rec.mem_index;
    step.mem_incr        = rec.mem_incr;
    step.mem_mod_len     = rec.mem_mod_len;
    step.reg_base        = rec.reg_base;
    step.reg_index       = rec.reg_index;
    step.reg_incr        = rec.reg_incr;
    step.reg_mod_len     = rec.reg_mod_len;
    return step;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // lowest set bit at or after a rotating pointer
  function automatic logic [RecW:0] rotate_pick(input logic [NumRec-1:0] req,
                                                input logic [RecW-1:0] ptr);
    logic [NumRec-1:0] upper;
    logic [RecW:0]     pick;
    upper = req & ~((NumRec'(1) << ptr) - 1'b1);
    pick  = '0;
    for (int r = NumRec - 1; r >= 0; r--) begin
      if (req[r]) begin
        pick = {1'b1, RecW'(r)};
      end
    end
    for (int r = NumRec - 1; r >= 0; r--) begin
      if (upper[r]) begin
        pick = {1'b1, RecW'(r)};
      end
    end
    return pick;
  endfunction

  // ===========================================================================
  // Record state
  // ===========================================================================

  logic                          run_q;
  logic [NumRec-1:0]             valid_q;
  logic [NumRec-1:0]             serving_q;
  logic [NumRec-1:0]             ready_q;
  logic [NumRec-1:0]             wait_q;
  logic [NumRec-1:0][JobW-1:0]   job_q;
  logic [NumRec-1:0][StepW-1:0]  producer_q;
  st_rec_state_t [NumRec-1:0]    state_q;
  logic [NumJobs-1:0]            room_q;

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic            free_any;
  logic [RecW-1:0] free_idx;
  logic            accept;
  st_step_t        new_step;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int r = NumRec - 1; r >= 0; r--) begin
      if (!valid_q[r]) begin
        free_any = 1'b1;
        free_idx = RecW'(r);
      end
    end
  end

  // the dispatcher sends a job's STORE only with room, the check here keeps
  // the share exact if it does not
  assign room_o       = room_q;
  assign step_ready_o = run_q && free_any && (!step_valid_i || room_q[step_cmd_i.job]);
  assign accept       = step_valid_i && step_ready_o;
  assign new_step     = decode(step_cmd_i);

  // ===========================================================================
  // Producer polling
  // ===========================================================================

  // One waiting record is polled per cycle, in rotation. Its next limb is
  // ready once the producer has finished that limb, and the count of a
  // producer never falls within an attempt.
  logic [NumRec-1:0] pollable;
  logic [RecW:0]     poll_pick;
  logic [RecW-1:0]   poll_ptr_q;
  logic              q_valid_q;
  logic [RecW-1:0]   q_idx_q;
  logic [JobW-1:0]   q_job_q;
  logic [StepW-1:0]  q_producer_q;
  logic [LimbW-1:0]  q_limb_q;
  logic              poll_hit;

  assign pollable  = valid_q & ~serving_q & ~ready_q & wait_q;
  assign poll_pick = rotate_pick(pollable, poll_ptr_q);

  assign prog_query_o = '{job: q_job_q, step: q_producer_q};
  assign poll_hit     = q_valid_q && valid_q[q_idx_q] && !serving_q[q_idx_q] &&
                        (state_q[q_idx_q].limb == q_limb_q) && (prog_count_i > q_limb_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_ptr_q   <= '0;
      q_valid_q    <= 1'b0;
      q_idx_q      <= '0;
      q_job_q      <= '0;
      q_producer_q <= '0;
      q_limb_q     <= '0;
    end else begin
      q_valid_q <= poll_pick[RecW];
      if (poll_pick[RecW]) begin
        poll_ptr_q   <= poll_pick[RecW-1:0] + 1'b1;
        q_idx_q      <= poll_pick[RecW-1:0];
        q_job_q      <= job_q[poll_pick[RecW-1:0]];
        q_producer_q <= producer_q[poll_pick[RecW-1:0]];
        q_limb_q     <= state_q[poll_pick[RecW-1:0]].limb;
      end
    end
  end

  // ===========================================================================
  // Limb service in rotation
  // ===========================================================================

  logic [NumRec-1:0] servable;
  logic [RecW:0]     srv_pick;
  logic              srv_go;
  logic [RecW-1:0]   srv_ptr_q;
  logic              srv_valid_q;
  logic [RecW-1:0]   srv_idx_q;
  logic [StepBits-1:0] rec_rd;

  // A record whose job still has writes of an aborted attempt outstanding
  // is not picked, so that its fenced bursts never block the pipeline.
  always_comb begin
    for (int r = 0; r < NumRec; r++) begin
      servable[r] = valid_q[r] && ready_q[r] && !serving_q[r] && !abort_i[job_q[r]] &&
                    !stale_i[job_q[r]];
    end
  end

  assign srv_pick = rotate_pick(servable, srv_ptr_q);
  assign srv_go   = srv_ready_i && !srv_valid_q && srv_pick[RecW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srv_ptr_q   <= '0;
      srv_valid_q <= 1'b0;
      srv_idx_q   <= '0;
    end else begin
      srv_valid_q <= srv_go;
      if (srv_go) begin
        srv_ptr_q <= srv_pick[RecW-1:0] + 1'b1;
        srv_idx_q <= srv_pick[RecW-1:0];
      end
    end
  end

  vz_ram_1r1w #(
    .Depth (NumRec),
    .Width (StepBits)
  ) u_rec_ram (
    .clk_i     (clk_i),
    .wr_en_i   (accept),
    .wr_addr_i (free_idx),
    .wr_data_i (new_step),
    .rd_en_i   (srv_go),
    .rd_addr_i (srv_pick[RecW-1:0]),
    .rd_data_o (rec_rd)
  );

  assign srv_valid_o = srv_valid_q;
  assign srv_idx_o   = srv_idx_q;
  assign srv_step_o  = st_step_t'(rec_rd);
  assign srv_state_o = state_q[srv_idx_q];

  // ===========================================================================
  // Record updates
  // ===========================================================================

  logic [NumRec-1:0] drop;
  logic [NumRec-1:0] valid_d;

  always_comb begin
    for (int r = 0; r < NumRec; r++) begin
      drop[r] = valid_q[r] && !serving_q[r] && abort_i[job_q[r]];
    end
    valid_d = valid_q & ~drop;
    if (wb_i.valid && wb_i.done) begin
      valid_d[wb_i.idx] = 1'b0;
    end
    if (accept) begin
      valid_d[free_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      valid_q    <= '0;
      serving_q  <= '0;
      ready_q    <= '0;
      wait_q     <= '0;
      job_q      <= '0;
      producer_q <= '0;
      state_q    <= '0;
      start_o    <= '0;
    end else begin
      run_q   <= 1'b1;
      valid_q <= valid_d;
      start_o <= '0;

      if (poll_hit) begin
        ready_q[q_idx_q] <= 1'b1;
      end

      if (srv_go) begin
        serving_q[srv_pick[RecW-1:0]] <= 1'b1;
      end

      // a limb-synced record polls again for its next limb
      if (wb_i.valid) begin
        serving_q[wb_i.idx] <= 1'b0;
        ready_q[wb_i.idx]   <= !wait_q[wb_i.idx];
        state_q[wb_i.idx]   <= wb_i.state;
      end

      if (accept) begin
        serving_q[free_idx]  <= 1'b0;
        wait_q[free_idx]     <= new_step.has_producer && !new_step.sync_whole;
        ready_q[free_idx]    <= !(new_step.has_producer && !new_step.sync_whole);
        job_q[free_idx]      <= step_cmd_i.job;
        producer_q[free_idx] <= new_step.producer;
        state_q[free_idx]    <= '{limb: '0, mem_index: new_step.mem_index,
                                  reg_index: new_step.reg_index, prev_ent: '0};
        start_o              <= '{valid: 1'b1, job: step_cmd_i.job, attempt: step_cmd_i.attempt,
                                  step: step_cmd_i.step};
      end
    end
  end

  // ===========================================================================
  // Attempt, room and busy per job
  // ===========================================================================

  // the attempt of the latest step of each job, as it will be next cycle
  logic [NumJobs-1:0][AttemptW-1:0] attempt_q;

  always_comb begin
    attempt_o = attempt_q;
    if (accept) begin
      attempt_o[step_cmd_i.job] = step_cmd_i.attempt;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      attempt_q <= '0;
    end else begin
      attempt_q <= attempt_o;
    end
  end

  // room follows the next record state, so a job filled by this cycle's
  // step has none in the next
  logic [NumJobs-1:0] one_d;
  logic [NumJobs-1:0] two_d;
  logic [JobW-1:0]    job_d [NumRec];

  always_comb begin
    for (int r = 0; r < NumRec; r++) begin
      job_d[r] = (accept && (free_idx == RecW'(r))) ? step_cmd_i.job : job_q[r];
    end
    one_d = '0;
    two_d = '0;
    for (int r = 0; r < NumRec; r++) begin
      if (valid_d[r]) begin
        two_d[job_d[r]] = two_d[job_d[r]] || one_d[job_d[r]];
        one_d[job_d[r]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '1;
    end else begin
      room_q <= ~two_d;
    end
  end

  always_comb begin
    busy_o = '0;
    for (int r = 0; r < NumRec; r++) begin
      if (valid_q[r]) begin
        busy_o[job_q[r]] = 1'b1;
      end
    end
  end

  // jobs with a record ready for its next limb and waiting for its turn
  logic [NumJobs-1:0] turn_wait_d;
  logic [NumJobs-1:0] turn_wait_q;

  always_comb begin
    turn_wait_d = '0;
    for (int r = 0; r < NumRec; r++) begin
      if (servable[r]) begin
        turn_wait_d[job_q[r]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_wait_q <= '0;
    end else begin
      turn_wait_q <= turn_wait_d;
    end
  end

  assign turn_wait_o = turn_wait_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_i, srv_ready_i, wb_i.valid}));

  a_opcode: assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> step_cmd_i.rec[0][7:0] == OpStore);

  a_accept_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept |-> room_q[step_cmd_i.job]);

  a_job_share: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(~room_q) <= NumRec / RecPerJob);

  for (genvar j = 0; j < NumJobs; j++) begin : g_job_check
    logic [NumRec-1:0] held;

    always_comb begin
      for (int r = 0; r < NumRec; r++) begin
        held[r] = valid_q[r] && (job_q[r] == JobW'(j));
      end
    end

    a_two_per_job: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $countones(held) <= RecPerJob);

    a_room_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
      room_q[j] == ($countones(held) < RecPerJob));
  end

  a_serve_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    srv_go |-> valid_q[srv_pick[RecW-1:0]] && ready_q[srv_pick[RecW-1:0]]);

  a_poll_fed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    poll_hit |-> wait_q[q_idx_q] && (prog_count_i > state_q[q_idx_q].limb));

  a_serve_one: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(serving_q));

  a_wb_serving: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_i.valid |-> valid_q[wb_i.idx] && serving_q[wb_i.idx]);

  a_serving_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (serving_q & ~valid_q) == '0);

  a_srv_taken: assert property (@(posedge clk_i) disable iff (!rst_ni)
    srv_valid_q |-> serving_q[srv_idx_q]);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
