// =============================================================================
// vz_load_steps.sv : LOAD step queue, contexts and limb reports
// =============================================================================

module vz_load_steps
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  logic                               run_i,

  // steps and progress
  // the write window fields belong to the store engine
  /* verilator lint_off UNUSEDSIGNAL */
  input  step_cmd_t                          step_cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                               step_valid_i,
  output logic                               step_ready_o,
  output unit_prog_t                         unit_prog_o,
  output prog_query_t                        prog_query_o,
  input  logic       [LimbW-1:0]             prog_count_i,

  // job state
  input  logic       [NumJobs-1:0]           abort_i,
  output logic       [NumJobs-1:0]           busy_o,

  // contexts
  output logic       [NumCtx-1:0]            take_o,
  output logic       [NumCtx-1:0]            idle_o,
  output load_step_t [NumCtx-1:0]            step_o,
  input  logic       [NumCtx-1:0]            halt_i,
  input  logic       [NumCtx-1:0]            quiet_i,
  input  logic       [NumCtx-1:0]            pending_i,
  output logic       [NumCtx-1:0]            drop_o,

  // modulus lookups
  output logic       [NumCtx-1:0]            open_req_o,
  output logic       [NumCtx-1:0][ModIdxW-1:0] open_mod_o,
  output logic       [NumCtx-1:0][LimbW-1:0] open_limb_o,
  input  logic       [NumCtx-1:0]            open_gnt_i,
  input  logic       [NumCtx-1:0]            open_done_i,

  // bursts and trackers
  output logic       [NumCtx-1:0]            breq_valid_o,
  output load_breq_t [NumCtx-1:0]            breq_o,
  input  logic       [NumCtx-1:0]            bsel_i,
  input  logic       [NumCtx-1:0]            trk_inc_i,
  input  logic       [NumCtx-1:0][3:0]       trk_dec_i,

  // limb table
  input  logic       [NumEntries-1:0]        entry_ready_i,
  input  logic       [NumEntries-1:0]        entry_passed_i,
  input  logic                               red_ready_i,
  output logic                               red_go_o,
  output logic       [EntryW-1:0]            red_entry_o,
  output logic                               free_o,
  output logic       [EntryW-1:0]            free_entry_o
);

  localparam int unsigned CmdDepth = 2;

  // ===========================================================================
  // Step queue
  // ===========================================================================

  // opcode, barrier and reserved fields are the dispatcher's business
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_rec_t  rec;
  /* verilator lint_on UNUSEDSIGNAL */
  load_step_t cmd_step;
  logic       queue_ready;
  logic       head_valid;
  load_step_t head_step;
  logic       take;

  assign rec = xfer_rec_t'(step_cmd_i.rec);

  always_comb begin
    cmd_step                = '0;
    cmd_step.job            = step_cmd_i.job;
    cmd_step.attempt        = step_cmd_i.attempt;
    cmd_step.step           = step_cmd_i.step;
    cmd_step.queue_index    = step_cmd_i.queue;
    cmd_step.log_n          = step_cmd_i.log_n;
    cmd_step.page           = step_cmd_i.region_base;
    cmd_step.region_slots   = step_cmd_i.region_slots;
    cmd_step.limb_count     = rec.common.limb_count;
    cmd_step.first_mod      = rec.common.first_mod;
    cmd_step.has_producer   = rec.common.has_producer;
    cmd_step.sync_whole     = rec.common.sync_whole;
    cmd_step.producer       = rec.common.producer;
    cmd_step.granule        = rec.granule_burst;
    cmd_step.mem_mode       = agu_mode_e'(rec.mem_mode);
    cmd_step.mem_rc_bits    = rec.mem_rc_bits;
    cmd_step.mem_base       = {rec.mem_base_hi, rec.mem_base_lo};
    cmd_step.mem_index      = rec.mem_index;
    cmd_step.mem_incr       = rec.mem_incr;
    cmd_step.mem_mod_len    = rec.mem_mod_len;
    cmd_step.reg_mode       = agu_mode_e'(rec.reg_mode);
    cmd_step.reg_rc_bits    = rec.reg_rc_bits;
    cmd_step.reg_base       = rec.reg_base;
    cmd_step.reg_index      = rec.reg_index;
    cmd_step.reg_incr       = rec.reg_incr;
    cmd_step.reg_mod_len    = rec.reg_mod_len;
    cmd_step.extent_base    = {rec.extent_base_hi, rec.extent_base_lo};
    cmd_step.extent_len_kib = rec.extent_len_kib;
  end

  vz_load_queue #(
    .Depth(CmdDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (step_valid_i && run_i),
    .in_ready_o  (queue_ready),
    .in_step_i   (cmd_step),
    .out_valid_o (head_valid),
    .out_step_o  (head_step),
    .out_pop_i   (take),
    .abort_i     (abort_i),
    .busy_o      (busy_o)
  );

  assign step_ready_o = run_i && queue_ready;

  // the head goes to the lowest idle context
  always_comb begin
    take_o = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if ((take_o == '0) && idle_o[c]) begin
        take_o[c] = head_valid;
      end
    end
  end

  assign take = |take_o;

  // ===========================================================================
  // LOAD contexts
  // ===========================================================================

  logic [NumCtx-1:0]            ctx_run;
  logic [NumCtx-1:0]            ctx_quiet;
  logic [NumCtx-1:0]            prod_valid;
  logic [NumCtx-1:0][LimbW-1:0] rep_limb;
  logic [NumCtx-1:0]            rep;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    vz_load_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_i       (take_o[c]),
      .step_i       (head_step),
      .idle_o       (idle_o[c]),
      .run_o        (ctx_run[c]),
      .step_o       (step_o[c]),
      .abort_i      (abort_i),
      .halt_i       (halt_i[c]),
      .quiet_i      (ctx_quiet[c]),
      .drop_o       (drop_o[c]),
      .prod_valid_i (prod_valid[c]),
      .prod_count_i (prog_count_i),
      .open_req_o   (open_req_o[c]),
      .open_mod_o   (open_mod_o[c]),
      .open_limb_o  (open_limb_o[c]),
      .open_gnt_i   (open_gnt_i[c]),
      .open_done_i  (open_done_i[c]),
      .breq_valid_o (breq_valid_o[c]),
      .breq_o       (breq_o[c]),
      .bsel_i       (bsel_i[c]),
      .trk_inc_i    (trk_inc_i[c]),
      .trk_dec_i    (trk_dec_i[c]),
      .rep_limb_o   (rep_limb[c]),
      .rep_i        (rep[c])
    );

    assign ctx_quiet[c] = quiet_i[c] && !pending_i[c];
  end

  // ===========================================================================
  // Limb verification and reports
  // ===========================================================================

  // Only the oldest unreported limb of a context is reduced and reported,
  // so limbs finish in increasing order.
  logic [NumCtx-1:0] red_cand;
  logic [NumCtx-1:0] rep_cand;
  logic [CtxW-1:0]   red_rr_q;
  logic [CtxW-1:0]   rep_rr_q;
  logic              rep_any;
  logic [CtxW-1:0]   rep_pick;
  logic [CtxW-1:0]   red_pick;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_cand
    assign red_cand[c] = ctx_run[c] && !halt_i[c] &&
                         entry_ready_i[{CtxW'(c), rep_limb[c][WinW-1:0]}];
    assign rep_cand[c] = ctx_run[c] && !halt_i[c] && !abort_i[step_o[c].job] &&
                         entry_passed_i[{CtxW'(c), rep_limb[c][WinW-1:0]}];
  end

  always_comb begin
    logic [CtxW-1:0] idx;
    red_go_o = 1'b0;
    red_pick = '0;
    rep_any  = 1'b0;
    rep_pick = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      idx = red_rr_q + CtxW'(i);
      if (!red_go_o && red_ready_i && red_cand[idx]) begin
        red_go_o = 1'b1;
        red_pick = idx;
      end
      idx = rep_rr_q + CtxW'(i);
      if (!rep_any && rep_cand[idx]) begin
        rep_any  = 1'b1;
        rep_pick = idx;
      end
    end
  end

  assign red_entry_o  = {red_pick, rep_limb[red_pick][WinW-1:0]};
  assign free_o       = rep_any;
  assign free_entry_o = {rep_pick, rep_limb[rep_pick][WinW-1:0]};

  always_comb begin
    rep = '0;
    if (rep_any) begin
      rep[rep_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_rr_q    <= '0;
      rep_rr_q    <= '0;
      unit_prog_o <= '0;
    end else begin
      if (red_go_o) begin
        red_rr_q <= red_pick + 1'b1;
      end
      if (rep_any) begin
        rep_rr_q <= rep_pick + 1'b1;
      end
      unit_prog_o.start.valid   <= take;
      unit_prog_o.start.job     <= head_step.job;
      unit_prog_o.start.attempt <= head_step.attempt;
      unit_prog_o.start.step    <= head_step.step;
      unit_prog_o.limb.valid    <= rep_any;
      unit_prog_o.limb.job      <= step_o[rep_pick].job;
      unit_prog_o.limb.attempt  <= step_o[rep_pick].attempt;
      unit_prog_o.limb.step     <= step_o[rep_pick].step;
    end
  end

  // ===========================================================================
  // Producer progress
  // ===========================================================================

  logic [CtxW-1:0] query_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q <= '0;
    end else begin
      query_q <= query_q + 1'b1;
    end
  end

  assign prog_query_o.job  = step_o[query_q].job;
  assign prog_query_o.step = step_o[query_q].producer;

  always_comb begin
    prod_valid          = '0;
    prod_valid[query_q] = ctx_run[query_q];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_take_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(take_o));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
