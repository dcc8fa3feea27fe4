// =============================================================================
// vz_vmu.sv : modular vector unit with the key inner product
// =============================================================================

// Every granted row read runs through the realignment, the 128 lanes and,
// if it completes a result row, the result buffer at fixed latency. The
// read tag, moduli and error sources are aligned here by their cycle after
// the grant (see the timing in vz_vmu_pkg).
module vz_vmu
  import vz_pkg::*;
  import vz_vmu_pkg::*;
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

  // key stream and constant block
  output key_req_t    key_req_o,
  input  logic        key_req_ready_i,
  input  key_stat_t   key_stat_i,
  output key_rel_t    key_rel_o,
  output const_req_t  const_req_o,
  input  logic        const_req_ready_i,
  input  const_beat_t const_beat_i,

  // scratchpad clients
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,
  input  spad_rd_rsp_t spad_rd_rsp_i,
  output spad_wr_req_t spad_wr_req_o,
  input  logic         spad_wr_gnt_i
);

  if (Cfg.VmuLanes != Lanes) begin : gen_lane_check
    $error("vz_vmu: the unit is built with 128 lanes");
  end

  if (Cfg.MulStages != MulStages) begin : gen_stage_check
    $error("vz_vmu: the lane timing assumes the configured multiplier depth");
  end

  if (Lanes != NumBanks) begin : gen_row_check
    $error("vz_vmu: a lane row is one scratchpad row");
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  ctx_t       [       NumCtx-1:0] ctx;
  logic       [       NumCtx-1:0] ctx_live;
  logic       [       NumCtx-1:0] ctx_ready;
  logic       [       NumCtx-1:0] ctx_prepped;
  logic       [       NumCtx-1:0] ctx_dead;
  logic       [       NumCtx-1:0] ctx_dead_next;
  logic       [       NumCtx-1:0] ctx_clear;
  logic       [       NumCtx-1:0] ctx_free;
  logic       [      NumJobs-1:0] abort;
  ctx_err_t                       prep_err;
  logic                           step_start;
  step_info_t                     step_info;
  logic                           key_pending;

  logic                           const_ready;
  logic                           const_rd;
  logic       [    ConstRowW-1:0] const_rd_row;
  logic       [ConstBeatBits-1:0] const_rd_data;

  vz_vmu_ctrl u_ctrl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .step_cmd_i     (step_cmd_i),
    .step_valid_i   (step_valid_i),
    .step_ready_o   (step_ready_o),
    .prog_query_o   (prog_query_o),
    .prog_count_i   (prog_count_i),
    .mod_rd_req_o   (mod_rd_req_o),
    .mod_rd_rsp_i   (mod_rd_rsp_i),
    .abort_mask_i   (abort_mask_i),
    .abort_o        (abort),
    .busy_o         (busy_o),
    .key_pending_i  (key_pending),
    .step_start_o   (step_start),
    .step_info_o    (step_info),
    .const_ready_i  (const_ready),
    .const_rd_o     (const_rd),
    .const_rd_row_o (const_rd_row),
    .const_rd_data_i(const_rd_data),
    .ctx_o          (ctx),
    .ctx_live_o     (ctx_live),
    .ctx_ready_o    (ctx_ready),
    .ctx_prepped_o  (ctx_prepped),
    .ctx_dead_o     (ctx_dead),
    .ctx_dead_next_o(ctx_dead_next),
    .ctx_clear_o    (ctx_clear),
    .ctx_free_i     (ctx_free),
    .prep_err_o     (prep_err)
  );

  vz_vmu_const u_const (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .start_i          (step_start),
    .info_i           (step_info),
    .abort_i          (abort),
    .const_req_o      (const_req_o),
    .const_req_ready_i(const_req_ready_i),
    .const_beat_i     (const_beat_i),
    .ready_o          (const_ready),
    .rd_i             (const_rd),
    .rd_row_i         (const_rd_row),
    .rd_data_o        (const_rd_data)
  );

  // ===========================================================================
  // Key stream
  // ===========================================================================

  logic                  gnt_valid;
  rd_tag_t               gnt_tag;
  logic                  key_open;
  owner_t                key_owner;
  logic    [KeyPtrW-1:0] key_landed;
  logic    [ NumCtx-1:0] key_checked;

  assign key_pending = key_req_o.valid;

  vz_vmu_key u_key (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (step_start),
    .info_i         (step_info),
    .abort_i        (abort),
    .key_req_o      (key_req_o),
    .key_req_ready_i(key_req_ready_i),
    .key_stat_i     (key_stat_i),
    .key_rel_o      (key_rel_o),
    .release_i      (gnt_valid && gnt_tag.free_burst),
    .release_ctx_i  (gnt_tag.ctx),
    .ctx_i          (ctx),
    .ctx_dead_i     (ctx_dead),
    .ctx_clear_i    (ctx_clear),
    .open_o         (key_open),
    .owner_o        (key_owner),
    .landed_o       (key_landed),
    .checked_o      (key_checked)
  );

  // ===========================================================================
  // Read issue
  // ===========================================================================

  logic    [NumCtx-1:0] issue_done;
  logic    [NumCtx-1:0] ctx_idle;
  logic                 wr_pop;
  logic    [  CtxW-1:0] wr_pop_ctx;

  // read sideband by cycle after the grant: valid_d[d] is the read granted
  // d cycles ago
  logic                 valid_d    [1:LastAt];
  rd_tag_t              tag_d      [1:LastAt];

  vz_vmu_issue u_issue (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctx_i        (ctx),
    .ctx_ready_i  (ctx_ready),
    .ctx_dead_i   (ctx_dead),
    .issue_done_o (issue_done),
    .ctx_idle_o   (ctx_idle),
    .key_open_i   (key_open),
    .key_owner_i  (key_owner),
    .key_landed_i (key_landed),
    .exit_valid_i (valid_d[LastAt]),
    .exit_ctx_i   (tag_d[LastAt].ctx),
    .wr_pop_i     (wr_pop),
    .wr_pop_ctx_i (wr_pop_ctx),
    .spad_rd_req_o(spad_rd_req_o),
    .spad_rd_gnt_i(spad_rd_gnt_i),
    .gnt_valid_o  (gnt_valid),
    .gnt_tag_o    (gnt_tag)
  );

  // ===========================================================================
  // Step start
  // ===========================================================================

  // A step starts with the first read of its first limb, not when it is taken
  // for set-up, so a step queued behind another job's limbs does not run down
  // its watchdog. Its key or constant request goes out at set-up already.
  step_tag_t start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else begin
      start_q.valid <= gnt_valid && gnt_tag.lead;
      if (gnt_valid) begin
        start_q.job     <= ctx[gnt_tag.ctx].owner.job;
        start_q.attempt <= ctx[gnt_tag.ctx].owner.attempt;
        start_q.step    <= ctx[gnt_tag.ctx].owner.step;
      end
    end
  end

  assign unit_prog_o.start = start_q;

  // ===========================================================================
  // Read sideband
  // ===========================================================================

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
    tag_d[1] <= gnt_tag;
    for (int unsigned d = 2; d <= LastAt; d++) begin
      tag_d[d] <= tag_d[d-1];
    end
  end

  // ===========================================================================
  // Read data: realign the quarters, then the residues
  // ===========================================================================

  logic                          align_valid_q;
  logic                          poison_q;
  logic   [Lanes-1:0][WordW-1:0] align_q;
  logic                          in_valid_q;
  rword_t [Lanes-1:0]            in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
      poison_q      <= 1'b0;
      in_valid_q    <= 1'b0;
    end else begin
      align_valid_q <= spad_rd_rsp_i.valid;
      poison_q      <= spad_rd_rsp_i.valid && (|spad_rd_rsp_i.poison);
      in_valid_q    <= align_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spad_rd_rsp_i.valid) begin
      for (int unsigned x = 0; x < Lanes; x++) begin
        align_q[x] <= spad_rd_rsp_i.data[swapped(BankW'(x), tag_d[SpadRdLatency].swap)];
      end
    end
    if (align_valid_q) begin
      for (int unsigned x = 0; x < Lanes; x++) begin
        in_q[x] <= '{value: align_q[x], res: vz_res127(align_q[x])};
      end
    end
  end

  // ===========================================================================
  // Moduli and constants by stage
  // ===========================================================================

  modulus_t             mod_in_q;
  rword_t               const_q;
  logic     [WordW-1:0] const_pre_q;
  modulus_t             mod_mul_q;
  modulus_t             mod_acc_q;

  always_ff @(posedge clk_i) begin
    mod_in_q    <= ctx[tag_d[InAt-1].ctx].modulus;
    const_q     <= ctx[tag_d[InAt-1].ctx].c;
    const_pre_q <= ctx[tag_d[InAt-1].ctx].c_pre;
    mod_mul_q   <= mod_in_q;
    mod_acc_q   <= ctx[tag_d[MulAt-1].ctx].modulus;
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic   [Lanes-1:0] sum_valid;
  rword_t [Lanes-1:0] sum;
  logic   [Lanes-1:0] pre_err;
  logic   [Lanes-1:0] mul_err;
  logic   [Lanes-1:0] acc_err;

  for (genvar x = 0; x < Lanes; x++) begin : gen_lane
    vz_vmu_lane u_lane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_q),
      .in_fire_i  (tag_d[InAt].fire),
      .in_op_i    (tag_d[InAt].lane_op),
      .in_i       (in_q[x]),
      .mod_in_i   (mod_in_q),
      .const_i    (const_q),
      .const_pre_i(const_pre_q),
      .mod_mul_i  (mod_mul_q),
      .acc_first_i(tag_d[MulAt].first),
      .acc_half_i (tag_d[MulAt].half),
      .mod_acc_i  (mod_acc_q),
      .sum_valid_o(sum_valid[x]),
      .sum_o      (sum[x]),
      .pre_err_o  (pre_err[x]),
      .mul_err_o  (mul_err[x]),
      .acc_err_o  (acc_err[x])
    );
  end

  // ===========================================================================
  // Result buffer and writes
  // ===========================================================================

  ctx_err_t wr_err;

  vz_vmu_obuf u_obuf (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_valid_i   (valid_d[SumAt] && tag_d[SumAt].push),
    .push_tag_i     (tag_d[SumAt]),
    .push_data_i    (sum),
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
  // Errors
  // ===========================================================================

  logic                      pre_any_q;
  logic                      mul_any_q;
  logic                      acc_any_q;
  ctx_err_t [NumSources-1:0] err_src;
  logic     [    NumCtx-1:0] has_err;
  logic     [    NumCtx-1:0] settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_any_q <= 1'b0;
      mul_any_q <= 1'b0;
      acc_any_q <= 1'b0;
    end else begin
      pre_any_q <= |pre_err;
      mul_any_q <= |mul_err;
      acc_any_q <= |acc_err;
    end
  end

  function automatic logic [63:0] row_detail(input err_src_e src, input logic [RowW-1:0] row);
    return {8'(src), 47'b0, row};
  endfunction

  always_comb begin
    err_src = '0;

    err_src[SrcPrep] = prep_err;

    err_src[SrcRead].valid  = poison_q;
    err_src[SrcRead].ctx    = tag_d[PoisonAt].ctx;
    err_src[SrcRead].cause  = CauseSpadDed;
    err_src[SrcRead].detail = row_detail(SrcRead, tag_d[PoisonAt].row);

    err_src[SrcPre].valid  = pre_any_q;
    err_src[SrcPre].ctx    = tag_d[PreErrAt].ctx;
    err_src[SrcPre].cause  = CauseResidue;
    err_src[SrcPre].detail = row_detail(SrcPre, tag_d[PreErrAt].row);

    err_src[SrcMul].valid  = mul_any_q;
    err_src[SrcMul].ctx    = tag_d[MulErrAt].ctx;
    err_src[SrcMul].cause  = CauseResidue;
    err_src[SrcMul].detail = row_detail(SrcMul, tag_d[MulErrAt].row);

    err_src[SrcAcc].valid  = acc_any_q;
    err_src[SrcAcc].ctx    = tag_d[AccErrAt].ctx;
    err_src[SrcAcc].cause  = CauseResidue;
    err_src[SrcAcc].detail = row_detail(SrcAcc, tag_d[AccErrAt].row);

    err_src[SrcWrite] = wr_err;
  end

  // job fields of each limb, flat for the capture module
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LimbW-1:0]    limb;
  } err_ctx_t;

  err_ctx_t [NumCtx-1:0] err_ctx;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_err_ctx
    assign err_ctx[c].job         = ctx[c].owner.job;
    assign err_ctx[c].attempt     = ctx[c].owner.attempt;
    assign err_ctx[c].step        = ctx[c].owner.step;
    assign err_ctx[c].queue_index = ctx[c].owner.queue_index;
    assign err_ctx[c].limb        = ctx[c].limb;
  end

  vz_err_capture #(
    .NumCtx    (NumCtx),
    .NumSources(NumSources),
    .ctx_t     (err_ctx_t),
    .ctx_err_t (ctx_err_t)
  ) u_err (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .src_i      (err_src),
    .clear_i    (ctx_clear),
    .ctx_i      (err_ctx),
    .abort_i    (abort),
    .err_event_o(err_event_o),
    .has_err_o  (has_err),
    .settled_o  (settled)
  );

  // ===========================================================================
  // Limb completion
  // ===========================================================================

  vz_vmu_retire u_retire (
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
    .key_checked_i(key_checked),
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

  a_lanes_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_q == valid_d[InAt]);

  a_sum_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sum_valid[0] == (valid_d[SumAt] && tag_d[SumAt].fire));

  a_lanes_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sum_valid == '0) || (sum_valid == '1));

  a_busy_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {busy_o, step_ready_o, unit_prog_o.start.valid, unit_prog_o.limb.valid, err_event_o.valid}
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
