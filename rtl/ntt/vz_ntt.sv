// =============================================================================
// vz_ntt.sv : constant-geometry negacyclic NTT unit
// =============================================================================

// Each granted read beat of 64 words runs through two columns of 32
// butterflies at fixed latency and lands in the output buffer, from which it
// is written. Beat sideband, twiddle bases and error sources are aligned here
// by their cycle after the read grant (see the timing in vz_ntt_pkg).
module vz_ntt
  import vz_pkg::*;
  import vz_ntt_pkg::*;
#(
  parameter vz_cfg_t Cfg = VzDefaultCfg
) (
  input logic clk_i,
  input logic rst_ni,

  // steps and progress
  input  step_cmd_t               step_cmd_i,
  input  logic                    step_valid_i,
  output logic                    step_ready_o,
  output unit_prog_t              unit_prog_o,
  output prog_query_t             prog_query_o,
  input  logic        [LimbW-1:0] prog_count_i,
  output mod_rd_req_t             mod_rd_req_o,
  input  mod_rd_rsp_t             mod_rd_rsp_i,

  // job state and errors
  input  logic       [NumJobs-1:0] abort_mask_i,
  output logic       [NumJobs-1:0] busy_o,
  output err_event_t               err_event_o,

  // seed table
  input  seed_wr_t        seed_wr_i,
  output seed_ded_t       seed_ded_o,
  output logic      [7:0] ecc_corr_o,

  // scratchpad clients
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,
  input  spad_rd_rsp_t spad_rd_rsp_i,
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i
);

  if (Cfg.NttButterflies != 2 * Bflys) begin : gen_bfly_check
    $error("vz_ntt: the unit is built with 64 butterflies");
  end

  if (Cfg.MulStages != MulStages) begin : gen_stage_check
    $error("vz_ntt: the butterfly timing assumes the configured multiplier depth");
  end

  // the first column's twiddles start in the grant cycle
  if (Tw1At != 0) begin : gen_tw1_check
    $error("vz_ntt: read path and twiddle lead do not meet at the grant");
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  ctx_t     [   NumCtx-1:0] ctx;
  logic     [   NumCtx-1:0] ctx_live;
  logic     [   NumCtx-1:0] ctx_ready;
  logic     [   NumCtx-1:0] ctx_prepped;
  logic     [   NumCtx-1:0] ctx_dead;
  logic     [   NumCtx-1:0] ctx_dead_next;
  logic     [   NumCtx-1:0] ctx_clear;
  logic     [   NumCtx-1:0] ctx_free;
  logic     [  NumJobs-1:0] abort;
  ctx_err_t                 prep_err;

  logic                     seed_rd_valid;
  logic     [SeedAddrW-1:0] seed_rd_addr;
  logic     [ TabAddrW-1:0] seed_rd_tag;
  logic                     seed_out_valid;
  logic     [    WordW-1:0] seed_out_data;
  logic                     seed_out_double;
  logic     [SeedAddrW-1:0] seed_out_addr;
  logic     [ TabAddrW-1:0] seed_out_tag;

  logic                     tab_wr_valid;
  logic     [     CtxW-1:0] tab_wr_bank;
  logic     [ TabAddrW-1:0] tab_wr_addr;
  rword_t                   tab_wr_data;

  vz_ntt_ctrl u_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .step_cmd_i      (step_cmd_i),
    .step_valid_i    (step_valid_i),
    .step_ready_o    (step_ready_o),
    .prog_query_o    (prog_query_o),
    .prog_count_i    (prog_count_i),
    .mod_rd_req_o    (mod_rd_req_o),
    .mod_rd_rsp_i    (mod_rd_rsp_i),
    .abort_mask_i    (abort_mask_i),
    .abort_o         (abort),
    .busy_o          (busy_o),
    .seed_rd_valid_o (seed_rd_valid),
    .seed_rd_addr_o  (seed_rd_addr),
    .seed_rd_tag_o   (seed_rd_tag),
    .seed_rd_valid_i (seed_out_valid),
    .seed_rd_data_i  (seed_out_data),
    .seed_rd_double_i(seed_out_double),
    .seed_rd_addr_i  (seed_out_addr),
    .seed_rd_tag_i   (seed_out_tag),
    .seed_ded_o      (seed_ded_o),
    .tab_wr_valid_o  (tab_wr_valid),
    .tab_wr_bank_o   (tab_wr_bank),
    .tab_wr_addr_o   (tab_wr_addr),
    .tab_wr_data_o   (tab_wr_data),
    .ctx_o           (ctx),
    .ctx_live_o      (ctx_live),
    .ctx_ready_o     (ctx_ready),
    .ctx_prepped_o   (ctx_prepped),
    .ctx_dead_o      (ctx_dead),
    .ctx_dead_next_o (ctx_dead_next),
    .ctx_clear_o     (ctx_clear),
    .ctx_free_i      (ctx_free),
    .prep_err_o      (prep_err)
  );

  vz_ntt_seed u_seed (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .seed_wr_i  (seed_wr_i),
    .rd_valid_i (seed_rd_valid),
    .rd_addr_i  (seed_rd_addr),
    .rd_tag_i   (seed_rd_tag),
    .rd_valid_o (seed_out_valid),
    .rd_data_o  (seed_out_data),
    .rd_double_o(seed_out_double),
    .rd_addr_o  (seed_out_addr),
    .rd_tag_o   (seed_out_tag),
    .ecc_corr_o (ecc_corr_o)
  );

  // ===========================================================================
  // Read issue and twiddle bases
  // ===========================================================================

  logic                               base_valid;
  base_t                              base_head;
  logic                               base_pop;
  logic                               restart;
  logic  [    CtxW-1:0]               restart_ptr;
  logic  [  NumCtx-1:0]               restart_pend;
  logic  [  NumCtx-1:0]               issue_done;
  logic  [  NumCtx-1:0]               ctx_idle;
  logic                               wr_pop;
  logic  [    CtxW-1:0]               wr_pop_ctx;
  logic                               gnt_valid;
  beat_t                              gnt_beat;
  // the position fields of the base are checked in the read issue
  /* verilator lint_off UNUSEDSIGNAL */
  base_t                              gnt_base;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [Quarters-1:0][QuarterW-1:0] gnt_quarter;

  vz_ntt_issue u_issue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx),
    .ctx_ready_i   (ctx_ready),
    .ctx_dead_i    (ctx_dead),
    .issue_done_o  (issue_done),
    .ctx_idle_o    (ctx_idle),
    .base_valid_i  (base_valid),
    .base_i        (base_head),
    .base_pop_o    (base_pop),
    .restart_o     (restart),
    .restart_ptr_o (restart_ptr),
    .restart_pend_o(restart_pend),
    .wr_pop_i      (wr_pop),
    .wr_pop_ctx_i  (wr_pop_ctx),
    .spad_rd_req_o (spad_rd_req_o),
    .spad_rd_gnt_i (spad_rd_gnt_i),
    .gnt_valid_o   (gnt_valid),
    .gnt_beat_o    (gnt_beat),
    .gnt_base_o    (gnt_base),
    .gnt_quarter_o (gnt_quarter)
  );

  // ===========================================================================
  // Step start
  // ===========================================================================

  // A step starts with the first read of its first limb, not when it is taken
  // for set-up, so a limb queued behind another job's last limb does not run
  // down its watchdog.
  step_tag_t start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q.valid <= gnt_valid && gnt_beat.first && (gnt_beat.beat == '0) &&
                       (ctx[gnt_beat.ctx].limb == '0);
      if (gnt_valid) begin
        start_q.job     <= ctx[gnt_beat.ctx].job;
        start_q.attempt <= ctx[gnt_beat.ctx].attempt;
        start_q.step    <= ctx[gnt_beat.ctx].step;
      end
    end
  end

  assign unit_prog_o.start = start_q;

  // ===========================================================================
  // Beat sideband, by cycle after the grant
  // ===========================================================================

  // beat_d[d] holds the beat granted d cycles ago
  logic                                valid_d  [       1:LastAt];
  beat_t                               beat_d   [       1:LastAt];
  logic   [Quarters-1:0][QuarterW-1:0] quarter_d[1:SpadRdLatency];
  rword_t                              base2_d  [        1:Tw2At];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned d = 1; d <= LastAt; d++) begin
        valid_d[d] <= 1'b0;
      end
    end else begin
      valid_d[1] <= gnt_valid;
      for (int unsigned d = 2; d <= LastAt; d++) begin
        valid_d[d] <= valid_d[d-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    beat_d[1]    <= gnt_beat;
    quarter_d[1] <= gnt_quarter;
    base2_d[1]   <= gnt_beat.inv ? gnt_base.base_x : gnt_base.base_y;
    for (int unsigned d = 2; d <= LastAt; d++) begin
      beat_d[d] <= beat_d[d-1];
    end
    for (int unsigned d = 2; d <= SpadRdLatency; d++) begin
      quarter_d[d] <= quarter_d[d-1];
    end
    for (int unsigned d = 2; d <= Tw2At; d++) begin
      base2_d[d] <= base2_d[d-1];
    end
  end

  // ===========================================================================
  // Table banks and base generator
  // ===========================================================================

  // each stage reads only some fields of its beat
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t              tw1_beat;
  beat_t              tw2_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  rword_t [Bflys-1:0] lf1;
  rword_t [Bflys-1:0] lf2;

  assign tw1_beat = gnt_beat;
  assign tw2_beat = beat_d[Tw2At];

  vz_ntt_twiddle u_twiddle (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx),
    .ctx_ready_i   (ctx_ready),
    .ctx_dead_i    (ctx_dead),
    .tab_wr_valid_i(tab_wr_valid),
    .tab_wr_bank_i (tab_wr_bank),
    .tab_wr_addr_i (tab_wr_addr),
    .tab_wr_data_i (tab_wr_data),
    .restart_i     (restart),
    .restart_ptr_i (restart_ptr),
    .restart_pend_i(restart_pend),
    .head_valid_o  (base_valid),
    .head_o        (base_head),
    .pop_i         (base_pop),
    .lf1_bank_i    (tw1_beat.ctx),
    .lf1_stage_i   (tw1_beat.inv ? tw1_beat.stage_y : tw1_beat.stage_x),
    .lf1_type_y_i  (tw1_beat.inv),
    .lf1_o         (lf1),
    .lf2_bank_i    (tw2_beat.ctx),
    .lf2_stage_i   (tw2_beat.inv ? tw2_beat.stage_x : tw2_beat.stage_y),
    .lf2_type_y_i  (!tw2_beat.inv),
    .lf2_o         (lf2)
  );

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic               rd_poison;
  logic               rd_valid;
  rword_t [Lanes-1:0] rd_data;

  vz_ntt_rdpath u_rdpath (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rsp_i    (spad_rd_rsp_i),
    .beat_i   (beat_d[SpadRdLatency]),
    .quarter_i(quarter_d[SpadRdLatency]),
    .poison_o (rd_poison),
    .valid_o  (rd_valid),
    .data_o   (rd_data)
  );

  // ===========================================================================
  // Butterfly columns
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  beat_t              col1_beat;
  beat_t              col2_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  bf_op_e             col1_op;
  bf_op_e             col2_op;
  logic               mid_valid;
  rword_t [Lanes-1:0] mid_data;
  logic               col1_err;
  logic               out_valid;
  rword_t [Lanes-1:0] out_data;
  logic               col2_err;

  assign col1_beat = beat_d[Col1At];
  assign col2_beat = beat_d[Col2At];

  // a single-stage pass bypasses the first column forward, the second inverse
  always_comb begin
    col1_op = BfFwd;
    col2_op = BfFwd;
    if (col1_beat.inv) begin
      col1_op = BfInv;
    end else if (col1_beat.single) begin
      col1_op = BfPass;
    end
    if (col2_beat.inv) begin
      col2_op = col2_beat.single ? BfPass : BfInv;
    end
  end

  vz_ntt_column u_col1 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .tw_valid_i(gnt_valid),
    .tw_base_i (tw1_beat.inv ? gnt_base.base_y : gnt_base.base_x),
    .tw_lane_i (lf1),
    .tw_mod_i  (ctx[tw1_beat.ctx].modulus),
    .valid_i   (rd_valid),
    .op_i      (col1_op),
    .modulus_i (ctx[col1_beat.ctx].modulus),
    .data_i    (rd_data),
    .valid_o   (mid_valid),
    .data_o    (mid_data),
    .err_o     (col1_err)
  );

  vz_ntt_column u_col2 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .tw_valid_i(valid_d[Tw2At]),
    .tw_base_i (base2_d[Tw2At]),
    .tw_lane_i (lf2),
    .tw_mod_i  (ctx[tw2_beat.ctx].modulus),
    .valid_i   (mid_valid),
    .op_i      (col2_op),
    .modulus_i (ctx[col2_beat.ctx].modulus),
    .data_i    (mid_data),
    .valid_o   (out_valid),
    .data_o    (out_data),
    .err_o     (col2_err)
  );

  // ===========================================================================
  // Output buffer and writes
  // ===========================================================================

  beat_t    push_beat;
  ctx_err_t wr_err;

  assign push_beat = beat_d[PushAt];

  vz_ntt_obuf u_obuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_valid_i   (out_valid),
    .push_beat_i    (push_beat),
    .push_data_i    (out_data),
    .ctx_i          (ctx),
    .ctx_dead_i     (ctx_dead),
    .ctx_dead_next_i(ctx_dead_next),
    .spad_wr_req_o  (spad_wr_req_o),
    .spad_wr_gnt_i  (spad_wr_gnt_i),
    .pop_o          (wr_pop),
    .pop_ctx_o      (wr_pop_ctx),
    .err_o          (wr_err)
  );

  // ===========================================================================
  // Sum check
  // ===========================================================================

  logic                  chk_valid;
  logic     [  CtxW-1:0] chk_ctx;
  modulus_t              chk_mod;
  logic     [ LogNW-1:0] chk_log_n;
  logic                  chk_ready;
  logic     [NumCtx-1:0] sum_busy;
  logic                  sum_done;
  logic     [  CtxW-1:0] sum_done_ctx;
  ctx_err_t              sum_err;
  logic                  a0_fwd;
  logic                  a0_inv;

  assign a0_fwd = rd_valid && col1_beat.first && !col1_beat.inv && (col1_beat.beat == '0);
  assign a0_inv = out_valid && push_beat.last && push_beat.inv && (push_beat.beat == '0);

  vz_ntt_sum u_sum (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (ctx_clear),
    .rd_valid_i (rd_valid && col1_beat.first && col1_beat.inv),
    .rd_ctx_i   (col1_beat.ctx),
    .rd_data_i  (rd_data),
    .wr_valid_i (out_valid && push_beat.last && !push_beat.inv),
    .wr_ctx_i   (push_beat.ctx),
    .wr_data_i  (out_data),
    .a0_valid_i (a0_fwd || a0_inv),
    .a0_ctx_i   (a0_fwd ? col1_beat.ctx : push_beat.ctx),
    .a0_i       (a0_fwd ? rd_data[0].value : out_data[0].value),
    .chk_valid_i(chk_valid),
    .chk_ctx_i  (chk_ctx),
    .chk_mod_i  (chk_mod),
    .chk_log_n_i(chk_log_n),
    .chk_ready_o(chk_ready),
    .busy_o     (sum_busy),
    .done_o     (sum_done),
    .done_ctx_o (sum_done_ctx),
    .err_o      (sum_err)
  );

  // ===========================================================================
  // Errors
  // ===========================================================================

  ctx_err_t [NumSources-1:0] err_src;
  logic     [    NumCtx-1:0] has_err;
  logic     [    NumCtx-1:0] settled;

  // the detail names the pass and beat only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [63:0] beat_detail(input err_src_e src, input beat_t beat);
    return {8'(src), 40'b0, 3'(beat.pass), 3'b0, BeatW'(beat.beat)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    err_src = '0;

    err_src[SrcPrep] = prep_err;

    err_src[SrcBase].valid  = gnt_valid && gnt_base.err;
    err_src[SrcBase].ctx    = gnt_beat.ctx;
    err_src[SrcBase].cause  = CauseResidue;
    err_src[SrcBase].detail = beat_detail(SrcBase, gnt_beat);

    err_src[SrcRead].valid  = rd_poison;
    err_src[SrcRead].ctx    = beat_d[PoisonAt].ctx;
    err_src[SrcRead].cause  = CauseSpadDed;
    err_src[SrcRead].detail = beat_detail(SrcRead, beat_d[PoisonAt]);

    err_src[SrcCol1].valid  = col1_err;
    err_src[SrcCol1].ctx    = beat_d[Col2At+1].ctx;
    err_src[SrcCol1].cause  = CauseResidue;
    err_src[SrcCol1].detail = beat_detail(SrcCol1, beat_d[Col2At+1]);

    err_src[SrcCol2].valid  = col2_err;
    err_src[SrcCol2].ctx    = beat_d[LastAt].ctx;
    err_src[SrcCol2].cause  = CauseResidue;
    err_src[SrcCol2].detail = beat_detail(SrcCol2, beat_d[LastAt]);

    err_src[SrcWrite] = wr_err;
    err_src[SrcSum]   = sum_err;
  end

  vz_err_capture #(
    .NumCtx     (NumCtx),
    .NumSources (NumSources),
    .ctx_t      (ctx_t),
    .ctx_err_t  (ctx_err_t)
  ) u_err (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .src_i      (err_src),
    .clear_i    (ctx_clear),
    .ctx_i      (ctx),
    .abort_i    (abort),
    .err_event_o(err_event_o),
    .has_err_o  (has_err),
    .settled_o  (settled)
  );

  // ===========================================================================
  // Limb completion
  // ===========================================================================

  vz_ntt_retire u_retire (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_i         (ctx),
    .ctx_live_i    (ctx_live),
    .ctx_prepped_i (ctx_prepped),
    .ctx_dead_i    (ctx_dead),
    .issue_done_i  (issue_done),
    .idle_i        (ctx_idle),
    .has_err_i     (has_err),
    .settled_i     (settled),
    .chk_valid_o   (chk_valid),
    .chk_ctx_o     (chk_ctx),
    .chk_mod_o     (chk_mod),
    .chk_log_n_o   (chk_log_n),
    .chk_ready_i   (chk_ready),
    .sum_busy_i    (sum_busy),
    .sum_done_i    (sum_done),
    .sum_done_ctx_i(sum_done_ctx),
    .sum_fail_i    (sum_err.valid),
    .limb_o        (unit_prog_o.limb),
    .free_o        (ctx_free)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_rsp_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_rsp_i.valid == valid_d[SpadRdLatency]);

  a_col1_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid == valid_d[Col1At]);

  a_col2_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mid_valid == valid_d[Col2At]);

  a_push_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == valid_d[PushAt]);

  a_busy_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, step_ready_o, unit_prog_o.start.valid, unit_prog_o.limb.valid}
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
