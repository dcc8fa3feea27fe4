// =============================================================================
// vz_bcu.sv : basis conversion unit
// =============================================================================

// Each granted read beat carries 64 consecutive words of one source limb to
// the 64 lanes, which multiply them by the same limb constant. A scaling
// beat leaves through the checked modular multipliers, an accumulation beat
// adds into the lane accumulators and the last term of a chunk sends the sum
// through the reduction. Beat sideband, constants and error sources are
// aligned here by their cycle after the grant (see vz_bcu_pkg).
module vz_bcu
  import vz_pkg::*;
  import vz_bcu_pkg::*;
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
  // conversion steps always wait for their whole producer in the dispatcher
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic        [LimbW-1:0] prog_count_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output mod_rd_req_t             mod_rd_req_o,
  input  mod_rd_rsp_t             mod_rd_rsp_i,

  // job state and errors
  input  logic       [NumJobs-1:0] abort_mask_i,
  output logic       [NumJobs-1:0] busy_o,
  output err_event_t               err_event_o,

  // constant block and constant RAM
  output const_req_t        const_req_o,
  input  logic              const_req_ready_i,
  input  const_beat_t       const_beat_i,
  output logic        [7:0] ecc_corr_o,

  // scratchpad clients
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,
  input  spad_rd_rsp_t spad_rd_rsp_i,
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i
);

  if (Cfg.BcuLanes != Lanes) begin : gen_lane_check
    $error("vz_bcu: the unit is built with 64 lanes");
  end

  if (Cfg.MulStages != ModMulStages) begin : gen_stage_check
    $error("vz_bcu: the scaling pass timing assumes the configured multiplier depth");
  end

  if (ScalePushAt >= AccPushAt) begin : gen_order_check
    $error("vz_bcu: scaling results must leave ahead of accumulation results");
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
  // the abort mask reaches the datapath through the dead contexts
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [  NumJobs-1:0] abort;
  /* verilator lint_on UNUSEDSIGNAL */
  ctx_err_t                 prep_err;
  logic                     cbuf_wr_valid;
  logic     [CbufAddrW-1:0] cbuf_wr_addr;
  rword_t                   cbuf_wr_data;

  vz_bcu_ctrl u_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .step_cmd_i       (step_cmd_i),
    .step_valid_i     (step_valid_i),
    .step_ready_o     (step_ready_o),
    .mod_rd_req_o     (mod_rd_req_o),
    .mod_rd_rsp_i     (mod_rd_rsp_i),
    .abort_mask_i     (abort_mask_i),
    .abort_o          (abort),
    .busy_o           (busy_o),
    .const_req_o      (const_req_o),
    .const_req_ready_i(const_req_ready_i),
    .const_beat_i     (const_beat_i),
    .ecc_corr_o       (ecc_corr_o),
    .cbuf_wr_valid_o  (cbuf_wr_valid),
    .cbuf_wr_addr_o   (cbuf_wr_addr),
    .cbuf_wr_data_o   (cbuf_wr_data),
    .ctx_o            (ctx),
    .ctx_live_o       (ctx_live),
    .ctx_ready_o      (ctx_ready),
    .ctx_prepped_o    (ctx_prepped),
    .ctx_dead_o       (ctx_dead),
    .ctx_dead_next_o  (ctx_dead_next),
    .ctx_clear_o      (ctx_clear),
    .ctx_free_i       (ctx_free),
    .prep_err_o       (prep_err)
  );

  assign prog_query_o = '0;

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic [NumCtx-1:0] issue_done;
  logic [NumCtx-1:0] ctx_idle;
  logic              wr_pop;
  logic [  CtxW-1:0] wr_pop_ctx;
  logic              wr_scaled;
  logic              gnt_valid;
  beat_t             gnt_beat;

  vz_bcu_issue u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_i        (ctx),
    .ctx_ready_i  (ctx_ready),
    .ctx_dead_i   (ctx_dead),
    .issue_done_o (issue_done),
    .ctx_idle_o   (ctx_idle),
    .wr_pop_i     (wr_pop),
    .wr_pop_ctx_i (wr_pop_ctx),
    .wr_scaled_i  (wr_scaled),
    .spad_rd_req_o(spad_rd_req_o),
    .spad_rd_gnt_i(spad_rd_gnt_i),
    .gnt_valid_o  (gnt_valid),
    .gnt_beat_o   (gnt_beat)
  );

  // ===========================================================================
  // Step start
  // ===========================================================================

  // A step starts with the first read of its first limb, not when it is taken,
  // so neither another step's last limb nor the constant fetch runs down its
  // watchdog.
  step_tag_t start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q.valid <= gnt_valid && ctx[gnt_beat.ctx].lead && (gnt_beat.chunk == '0) &&
                       (gnt_beat.term == '0);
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
  logic  valid_d[1:LastAt];
  beat_t beat_d [1:LastAt];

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
    beat_d[1] <= gnt_beat;
    for (int unsigned d = 2; d <= LastAt; d++) begin
      beat_d[d] <= beat_d[d-1];
    end
  end

  // beats in the accumulation path, and those that end a chunk there
  logic [LastAt:1] acc_d;
  logic [LastAt:1] sum_d;

  for (genvar d = 1; d <= LastAt; d++) begin : gen_kind
    assign acc_d[d] = valid_d[d] && !beat_d[d].scale;
    assign sum_d[d] = acc_d[d] && beat_d[d].last;
  end

  // ===========================================================================
  // Read data and limb constants
  // ===========================================================================

  logic               rd_poison;
  rword_t [Lanes-1:0] rd_data;

  vz_bcu_rdpath u_rdpath (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .rsp_i   (spad_rd_rsp_i),
    .beat_i  (beat_d[SpadRdLatency]),
    .poison_o(rd_poison),
    .data_o  (rd_data)
  );

  rword_t cbuf_data;

  vz_ram_1r1w #(
    .Depth(CbufDepth),
    .Width($bits(rword_t))
  ) u_cbuf (
    .clk_i    (clk_i),
    .wr_en_i  (cbuf_wr_valid),
    .wr_addr_i(cbuf_wr_addr),
    .wr_data_i(cbuf_wr_data),
    .rd_en_i  (valid_d[LaneAt]),
    .rd_addr_i({beat_d[LaneAt].ctx, beat_d[LaneAt].term}),
    .rd_data_o(cbuf_data)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  // each stage reads the fields it needs of its own limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                      op_ctx;
  ctx_t                      mul_ctx;
  ctx_t                      acc_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  red_mod_t [ RedStages-1:0] red_mod;
  logic     [ RedStages-1:0] red_en;

  assign op_ctx  = ctx[beat_d[OperandAt].ctx];
  assign mul_ctx = ctx[beat_d[MulAt].ctx];
  assign acc_ctx = ctx[beat_d[AccAt].ctx];

  for (genvar m = 0; m < RedStages; m++) begin : gen_red_stage
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t red_ctx;
    /* verilator lint_on UNUSEDSIGNAL */

    assign red_ctx = ctx[beat_d[SumAt+m].ctx];
    assign red_en[m] = sum_d[SumAt+m];
    assign red_mod[m] = '{
            p: red_ctx.modulus.q,
            res_p: red_ctx.modulus.res_q,
            k: red_ctx.modulus.k,
            fold: red_ctx.fold
        };
  end

  rword_t [Lanes-1:0] scale_out;
  rword_t [Lanes-1:0] acc_out;
  logic   [Lanes-1:0] scale_err;
  logic   [Lanes-1:0] acc_err;
  logic   [Lanes-1:0] red_err;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    logic [AccLoW-1:0] acc_lo;
    logic [AccHiW-1:0] acc_hi;
    logic [  ResW-1:0] acc_res;

    vz_bcu_mac u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .op_en_i    (valid_d[OperandAt]),
      .x_i        (rd_data[l]),
      .c_i        (cbuf_data),
      .radd_i     (beat_d[OperandAt].radd),
      .last_q_i   (op_ctx.last_q),
      .half_i     (op_ctx.half),
      .scale_en_i (valid_d[MulAt] && beat_d[MulAt].scale),
      .modulus_i  (mul_ctx.modulus),
      .scale_o    (scale_out[l]),
      .scale_err_o(scale_err[l]),
      .mul_en_i   (acc_d[MulAt]),
      .part_en_i  (acc_d[MulAt+1]),
      .acc_en_i   (acc_d[AccAt]),
      .first_i    (beat_d[AccAt].first),
      .addend_i   (acc_ctx.addend),
      .acc_lo_o   (acc_lo),
      .acc_hi_o   (acc_hi),
      .acc_res_o  (acc_res)
    );

    vz_bcu_reduce u_reduce (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (red_en),
      .mod_i    (red_mod),
      .acc_lo_i (acc_lo),
      .acc_hi_i (acc_hi),
      .acc_res_i(acc_res),
      .acc_err_o(acc_err[l]),
      .r_o      (acc_out[l]),
      .red_err_o(red_err[l])
    );
  end

  // ===========================================================================
  // Output buffer and writes
  // ===========================================================================

  logic               push_scale;
  logic               push_acc;
  beat_t              push_beat;
  rword_t [Lanes-1:0] push_data;
  ctx_err_t           wr_err;

  assign push_scale = valid_d[ScalePushAt] && beat_d[ScalePushAt].scale;
  assign push_acc   = sum_d[AccPushAt];
  assign push_beat  = push_scale ? beat_d[ScalePushAt] : beat_d[AccPushAt];
  assign push_data  = push_scale ? scale_out : acc_out;

  vz_bcu_obuf u_obuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_valid_i   (push_scale || push_acc),
    .push_beat_i    (push_beat),
    .push_data_i    (push_data),
    .ctx_i          (ctx),
    .ctx_dead_i     (ctx_dead),
    .ctx_dead_next_i(ctx_dead_next),
    .spad_wr_req_o  (spad_wr_req_o),
    .spad_wr_gnt_i  (spad_wr_gnt_i),
    .pop_o          (wr_pop),
    .pop_ctx_o      (wr_pop_ctx),
    .scaled_o       (wr_scaled),
    .err_o          (wr_err)
  );

  // ===========================================================================
  // Errors
  // ===========================================================================

  ctx_err_t [NumSources-1:0] err_src;
  logic     [    NumCtx-1:0] has_err;
  logic     [    NumCtx-1:0] settled;

  // the detail names the term and chunk only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [63:0] beat_detail(input err_src_e src, input beat_t beat);
    return {8'(src), 34'b0, beat.err_term, 6'b0, beat.chunk};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    err_src = '0;

    err_src[SrcPrep] = prep_err;

    err_src[SrcRead].valid  = rd_poison;
    err_src[SrcRead].ctx    = beat_d[LaneAt].ctx;
    err_src[SrcRead].cause  = CauseSpadDed;
    err_src[SrcRead].detail = beat_detail(SrcRead, beat_d[LaneAt]);

    err_src[SrcScale].valid  = push_scale && (|scale_err);
    err_src[SrcScale].ctx    = beat_d[ScalePushAt].ctx;
    err_src[SrcScale].cause  = CauseResidue;
    err_src[SrcScale].detail = beat_detail(SrcScale, beat_d[ScalePushAt]);

    err_src[SrcAcc].valid  = sum_d[AccChkAt] && (|acc_err);
    err_src[SrcAcc].ctx    = beat_d[AccChkAt].ctx;
    err_src[SrcAcc].cause  = CauseResidue;
    err_src[SrcAcc].detail = beat_detail(SrcAcc, beat_d[AccChkAt]);

    err_src[SrcReduce].valid  = push_acc && (|red_err);
    err_src[SrcReduce].ctx    = beat_d[AccPushAt].ctx;
    err_src[SrcReduce].cause  = CauseResidue;
    err_src[SrcReduce].detail = beat_detail(SrcReduce, beat_d[AccPushAt]);

    err_src[SrcWrite] = wr_err;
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

  vz_bcu_retire u_retire (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_i        (ctx),
    .ctx_live_i   (ctx_live),
    .ctx_prepped_i(ctx_prepped),
    .ctx_dead_i   (ctx_dead),
    .issue_done_i (issue_done),
    .idle_i       (ctx_idle),
    .has_err_i    (has_err),
    .settled_i    (settled),
    .limb_o       (unit_prog_o.limb),
    .free_o       (ctx_free)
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

  // no request of a job is presented once its abort is 64 cycles old
  localparam int unsigned AbortBound = 64;

  int unsigned abort_age[NumJobs];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        abort_age[j] <= 0;
      end
    end else begin
      for (int unsigned j = 0; j < NumJobs; j++) begin
        if (!abort_mask_i[j]) begin
          abort_age[j] <= 0;
        end else if (abort_age[j] < AbortBound) begin
          abort_age[j] <= abort_age[j] + 1;
        end
      end
    end
  end

  a_abort_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_req_o.valid |-> (abort_age[ctx[gnt_beat.ctx].job] < AbortBound));

  a_abort_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_wr_req_o.valid |-> (abort_age[ctx[wr_pop_ctx].job] < AbortBound));

  a_abort_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    unit_prog_o.start.valid |-> (abort_age[unit_prog_o.start.job] < AbortBound));

  a_results_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_scale && push_acc));

  a_busy_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, step_ready_o, unit_prog_o.start.valid, unit_prog_o.limb.valid}
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
