// =============================================================================
// vz_load.sv : load engine, AXI read managers and scratchpad writes
// =============================================================================

module vz_load
  import vz_pkg::*;
  import vz_load_pkg::*;
#(
  parameter vz_cfg_t Cfg = VzDefaultCfg
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // steps and progress
  // the write window fields belong to the store engine
  /* verilator lint_off UNUSEDSIGNAL */
  input  step_cmd_t                   step_cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                        step_valid_i,
  output logic                        step_ready_o,
  output unit_prog_t                  unit_prog_o,
  output prog_query_t                 prog_query_o,
  input  logic [LimbW-1:0]            prog_count_i,
  output mod_rd_req_t                 mod_rd_req_o,
  input  mod_rd_rsp_t                 mod_rd_rsp_i,

  // job state and errors
  input  logic [NumJobs-1:0]          abort_mask_i,
  output logic [NumJobs-1:0]          busy_o,
  output err_event_t                  err_event_o,

  // descriptor fetch
  input  desc_req_t                   desc_req_i,
  output logic                        desc_req_ready_o,
  output desc_beat_t                  desc_beat_o,

  // key stream and constant blocks
  input  key_req_t                    key_req_i,
  output logic                        key_req_ready_o,
  output key_stat_t                   key_stat_o,
  input  key_rel_t                    key_rel_i,
  input  const_req_t  [NumConstDst-1:0] const_req_i,
  output logic        [NumConstDst-1:0] const_req_ready_o,
  output const_beat_t [NumConstDst-1:0] const_beat_o,

  // scratchpad write client, one grant per group
  output spad_wr_req_t                spad_wr_req_o,
  input  logic [NumGroups-1:0]        spad_wr_gnt_i,
  output logic [NumJobs-1:0]          xfer_refused_o,

  // AXI read channels
  output axi_ax_t [AxiPorts-1:0]      ar_o,
  output logic    [AxiPorts-1:0]      ar_valid_o,
  input  logic    [AxiPorts-1:0]      ar_ready_i,
  input  axi_r_t  [AxiPorts-1:0]      r_i,
  input  logic    [AxiPorts-1:0]      r_valid_i,
  output logic    [AxiPorts-1:0]      r_ready_o
);

  localparam int unsigned CmdDepth = 2;

  if ((Cfg.AxiPorts != AxiPorts) || (Cfg.AxiMaxReads != NumTrk) || (Cfg.AxiIdWidth != AxiIdW) ||
      (Cfg.AxiDataWidth != AxiDataW) || (Cfg.AxiAddrWidth != AxiAddrW) ||
      (Cfg.NumJobs != NumJobs)) begin : gen_cfg_check
    $error("vz_load: configuration differs from the package sizes");
  end

  // ===========================================================================
  // Reset and job state
  // ===========================================================================

  // no port takes a transfer until the first cycle out of reset
  logic               run_q;
  logic [NumJobs-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      abort_q <= '0;
    end else begin
      run_q   <= 1'b1;
      abort_q <= abort_mask_i;
    end
  end

  // ===========================================================================
  // Step queue
  // ===========================================================================

  // opcode, barrier and reserved fields are the dispatcher's business
  /* verilator lint_off UNUSEDSIGNAL */
  xfer_rec_t          rec;
  /* verilator lint_on UNUSEDSIGNAL */
  load_step_t         cmd_step;
  logic               queue_ready;
  logic               head_valid;
  load_step_t         head_step;
  logic               take;
  logic [NumCtx-1:0]  ctx_take;
  logic [NumCtx-1:0]  ctx_idle;
  logic [NumJobs-1:0] queue_busy;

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
    .in_valid_i  (step_valid_i && run_q),
    .in_ready_o  (queue_ready),
    .in_step_i   (cmd_step),
    .out_valid_o (head_valid),
    .out_step_o  (head_step),
    .out_pop_i   (take),
    .abort_i     (abort_q),
    .busy_o      (queue_busy)
  );

  assign step_ready_o = run_q && queue_ready;

  // the head goes to the lowest idle context
  always_comb begin
    ctx_take = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if ((ctx_take == '0) && ctx_idle[c]) begin
        ctx_take[c] = head_valid;
      end
    end
  end

  assign take = |ctx_take;

  // ===========================================================================
  // LOAD contexts
  // ===========================================================================

  load_step_t [NumCtx-1:0]               ctx_step;
  logic       [NumCtx-1:0]               ctx_run;
  logic       [NumCtx-1:0]               ctx_halt;
  logic       [NumErrCtx-1:0]            err_halt;
  logic       [NumErrCtx-1:0]            err_idle;
  load_err_t                             key_err;
  load_err_t                             const_err;
  logic       [NumErrCtx-1:0]            err_take;
  load_tag_t  [NumErrCtx-1:0]            err_tag;
  logic       [NumCtx-1:0]               ctx_quiet;
  logic       [NumCtx-1:0]               ctx_drop;
  logic       [NumCtx-1:0]               prod_valid;
  logic       [NumCtx-1:0]               open_req;
  logic       [NumCtx-1:0][ModIdxW-1:0]  open_mod;
  logic       [NumCtx-1:0][LimbW-1:0]    open_limb;
  logic       [NumCtx-1:0]               open_gnt;
  logic       [NumCtx-1:0]               open_done;
  logic       [NumStreams-1:0]           breq_valid;
  load_breq_t [NumStreams-1:0]           breq;
  logic       [NumStreams-1:0][AxiPorts-1:0] breq_ports;
  logic       [NumStreams-1:0]           bsel;
  logic       [$clog2(AxiPorts)-1:0]     bsel_port;
  logic       [NumStreams-1:0]           bdrop;
  // the descriptor stream keeps no tracker count of its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumStreams-1:0]           bpending;
  logic       [NumStreams-1:0]           balloc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [NumErrCtx-1:0][3:0]       trk_dec;
  // only the key stream counts lost bursts per port
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumStreams-1:0]           blost;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [$clog2(AxiPorts)-1:0]     blost_port;
  logic       [AxiPorts-1:0][1:0]        key_free;
  logic       [NumCtx-1:0][LimbW-1:0]    rep_limb;
  logic       [NumCtx-1:0]               rep;
  logic       [NumCtx-1:0]               limb_quiet;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    vz_load_ctx u_ctx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .take_i       (ctx_take[c]),
      .step_i       (head_step),
      .idle_o       (ctx_idle[c]),
      .run_o        (ctx_run[c]),
      .step_o       (ctx_step[c]),
      .abort_i      (abort_q),
      .halt_i       (ctx_halt[c]),
      .quiet_i      (ctx_quiet[c]),
      .drop_o       (ctx_drop[c]),
      .prod_valid_i (prod_valid[c]),
      .prod_count_i (prog_count_i),
      .open_req_o   (open_req[c]),
      .open_mod_o   (open_mod[c]),
      .open_limb_o  (open_limb[c]),
      .open_gnt_i   (open_gnt[c]),
      .open_done_i  (open_done[c]),
      .breq_valid_o (breq_valid[c]),
      .breq_o       (breq[c]),
      .bsel_i       (bsel[c]),
      .trk_inc_i    (balloc[c]),
      .trk_dec_i    (trk_dec[c]),
      .rep_limb_o   (rep_limb[c]),
      .rep_i        (rep[c])
    );

    assign bdrop[c]      = ctx_drop[c];
    assign breq_ports[c] = '1;
    assign ctx_quiet[c] = limb_quiet[c] && !bpending[c];
    assign ctx_halt[c]  = err_halt[c];
    assign err_take[c]  = ctx_take[c];
    assign err_idle[c]  = ctx_idle[c];

    always_comb begin
      err_tag[c]             = '0;
      err_tag[c].job         = ctx_step[c].job;
      err_tag[c].attempt     = ctx_step[c].attempt;
      err_tag[c].step        = ctx_step[c].step;
      err_tag[c].queue_index = ctx_step[c].queue_index;
    end
  end

  // ===========================================================================
  // Descriptor fetch context
  // ===========================================================================

  logic                  desc_pend_q;
  logic [FetchSlotW-1:0] desc_slot_q;
  logic [AxiAddrW-1:0]   desc_addr_q;
  logic                  desc_accept;

  assign desc_req_ready_o = run_q && !desc_pend_q;
  assign desc_accept      = desc_req_i.valid && desc_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_pend_q <= 1'b0;
    end else if (desc_accept) begin
      desc_pend_q <= 1'b1;
    end else if (bsel[DescStream]) begin
      desc_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_accept) begin
      desc_slot_q <= desc_req_i.slot;
      desc_addr_q <= desc_req_i.addr;
    end
  end

  always_comb begin
    breq[DescStream]          = '0;
    breq[DescStream].kind     = KindDesc;
    breq[DescStream].mem_base = MemAguW'(desc_addr_q);
    breq[DescStream].slot     = desc_slot_q;
  end

  assign breq_valid[DescStream] = desc_pend_q;
  assign breq_ports[DescStream] = '1;
  assign bdrop[DescStream]      = 1'b0;

  // ===========================================================================
  // Address pipeline and read managers
  // ===========================================================================

  logic          [AxiPorts-1:0]              port_ready;
  logic          [AxiPorts-1:0][TrkFreeW-1:0] port_trk_free;
  logic          [AxiPorts-1:0][ArqCntW-1:0] port_arq_free;
  logic          [AxiPorts-1:0]              port_valid;
  load_trk_t                                 port_trk;
  logic          [BeatAddrW-1:0]             port_addr;
  logic                                      port_single;
  load_err_t                                 gen_err;
  logic          [AxiPorts-1:0]              skip_free;
  logic          [AxiPorts-1:0][StreamW-1:0] skip_stream;
  logic          [AxiPorts-1:0]              last_free;
  logic          [AxiPorts-1:0][StreamW-1:0] last_stream;
  load_sum_in_t  [AxiPorts-1:0]              sum_in;
  load_trl_t     [AxiPorts-1:0]              trl;
  load_err_t     [AxiPorts-1:0]              port_err;
  load_side_t    [AxiPorts-1:0]              side;
  logic          [AxiPorts-1:0][SkidDepth-1:0]                skid_valid;
  load_beat_t    [AxiPorts-1:0][SkidDepth-1:0]                skid_beat;
  logic          [AxiPorts-1:0][SkidDepth-1:0][SkidDepth-1:0] skid_older;
  logic          [AxiPorts-1:0][SkidDepth-1:0]                skid_take;
  load_range_t   [AxiPorts-1:0]              range_res;
  load_contrib_t [AxiPorts-1:0]              contrib;
  logic          [AxiPorts-1:0][EntryW-1:0]  q_entry;
  logic          [AxiPorts-1:0][WordW-1:0]   q_word;

  vz_load_burst u_burst (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (breq_valid),
    .req_i         (breq),
    .req_ports_i   (breq_ports),
    .sel_o         (bsel),
    .sel_port_o    (bsel_port),
    .drop_i        (bdrop),
    .pending_o     (bpending),
    .alloc_o       (balloc),
    .lost_o        (blost),
    .lost_port_o   (blost_port),
    .port_ready_i  (port_ready),
    .port_trk_free_i (port_trk_free),
    .port_arq_free_i (port_arq_free),
    .port_valid_o  (port_valid),
    .port_trk_o    (port_trk),
    .port_addr_o   (port_addr),
    .port_single_o (port_single),
    .err_o         (gen_err)
  );

  for (genvar p = 0; p < AxiPorts; p++) begin : gen_port
    vz_load_port u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_q),
      .burst_valid_i  (port_valid[p]),
      .burst_ready_o  (port_ready[p]),
      .burst_trk_i    (port_trk),
      .burst_addr_i   (port_addr),
      .burst_single_i (port_single),
      .trk_free_o     (port_trk_free[p]),
      .arq_free_o     (port_arq_free[p]),
      .abort_i        (abort_q),
      .ar_o           (ar_o[p]),
      .ar_valid_o     (ar_valid_o[p]),
      .ar_ready_i     (ar_ready_i[p]),
      .r_i            (r_i[p]),
      .r_valid_i      (r_valid_i[p]),
      .r_ready_o      (r_ready_o[p]),
      .skip_free_o    (skip_free[p]),
      .skip_stream_o  (skip_stream[p]),
      .last_free_o    (last_free[p]),
      .last_stream_o  (last_stream[p]),
      .sum_o          (sum_in[p]),
      .trl_o          (trl[p]),
      .err_o          (port_err[p]),
      .side_o         (side[p]),
      .skid_valid_o   (skid_valid[p]),
      .skid_beat_o    (skid_beat[p]),
      .skid_older_o   (skid_older[p]),
      .skid_take_i    (skid_take[p])
    );

    assign q_entry[p] = sum_in[p].entry;

    vz_load_sum u_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_i      (sum_in[p]),
      .q_i       (q_word[p]),
      .range_o   (range_res[p]),
      .contrib_o (contrib[p])
    );
  end

  // tracker releases per context
  always_comb begin
    trk_dec = '0;
    for (int unsigned c = 0; c < NumErrCtx; c++) begin
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        if (skip_free[p] && (skip_stream[p] == StreamW'(c))) begin
          trk_dec[c] = trk_dec[c] + 1'b1;
        end
        if (last_free[p] && (last_stream[p] == StreamW'(c))) begin
          trk_dec[c] = trk_dec[c] + 1'b1;
        end
      end
    end
  end

  // key bursts leaving each port: tracker freed, or never placed
  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      key_free[p] = 2'(skip_free[p] && (skip_stream[p] == StreamW'(KeyStream))) +
                    2'(last_free[p] && (last_stream[p] == StreamW'(KeyStream))) +
                    2'(blost[KeyStream] && (blost_port == $clog2(AxiPorts)'(p)));
    end
  end

  // ===========================================================================
  // Modulus lookups
  // ===========================================================================

  // One lookup per cycle, the answer arrives two cycles after the choice.
  // The key and constant contexts look up once per key limb or block, so
  // they go first and the LOAD contexts rotate behind them.
  typedef struct packed {
    logic               valid;
    logic [StreamW-1:0] ctx;
    logic [LimbW-1:0]   limb;
    logic [ModIdxW-1:0] mod_index;
  } lookup_t;

  logic [CtxW-1:0]    open_rr_q;
  logic               open_any;
  logic [CtxW-1:0]    open_pick;
  logic               key_open_req;
  logic [ModIdxW-1:0] key_open_mod;
  logic [LimbW-1:0]   key_open_limb;
  logic               key_open_gnt;
  logic               key_open_done;
  logic               const_open_req;
  logic [ModIdxW-1:0] const_open_mod;
  logic               const_open_gnt;
  logic               const_open_done;
  logic               side_open;
  lookup_t            lookup_q;
  lookup_t            answer_q;
  logic               answer_ctx;
  load_err_t          mod_err;

  always_comb begin
    logic [CtxW-1:0] idx;
    open_any  = 1'b0;
    open_pick = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      idx = open_rr_q + CtxW'(i);
      if (!open_any && open_req[idx]) begin
        open_any  = 1'b1;
        open_pick = idx;
      end
    end
  end

  assign side_open       = key_open_req || const_open_req;
  assign key_open_gnt    = key_open_req;
  assign const_open_gnt  = const_open_req && !key_open_req;
  assign answer_ctx      = answer_q.valid && (answer_q.ctx < StreamW'(NumCtx));
  assign key_open_done   = answer_q.valid && (answer_q.ctx == StreamW'(KeyStream));
  assign const_open_done = answer_q.valid && (answer_q.ctx == StreamW'(ConstStream));

  always_comb begin
    open_gnt  = '0;
    open_done = '0;
    if (open_any && !side_open) begin
      open_gnt[open_pick] = 1'b1;
    end
    if (answer_ctx) begin
      open_done[answer_q.ctx[CtxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_rr_q <= '0;
      lookup_q  <= '0;
      answer_q  <= '0;
    end else begin
      if (open_any && !side_open) begin
        open_rr_q <= open_pick + 1'b1;
      end
      lookup_q.valid <= open_any || side_open;
      if (key_open_req) begin
        lookup_q.ctx       <= StreamW'(KeyStream);
        lookup_q.limb      <= key_open_limb;
        lookup_q.mod_index <= key_open_mod;
      end else if (const_open_req) begin
        lookup_q.ctx       <= StreamW'(ConstStream);
        lookup_q.limb      <= '0;
        lookup_q.mod_index <= const_open_mod;
      end else begin
        lookup_q.ctx       <= StreamW'(open_pick);
        lookup_q.limb      <= open_limb[open_pick];
        lookup_q.mod_index <= open_mod[open_pick];
      end
      answer_q <= lookup_q;
    end
  end

  assign mod_rd_req_o.valid = lookup_q.valid;
  assign mod_rd_req_o.index = lookup_q.mod_index;

  always_comb begin
    mod_err         = '0;
    mod_err.valid   = answer_q.valid && mod_rd_rsp_i.ded;
    mod_err.stream  = StreamW'(answer_q.ctx);
    mod_err.attempt = err_tag[answer_q.ctx].attempt;
    mod_err.cause   = CauseModDed;
    mod_err.limb    = answer_q.limb;
    mod_err.detail  = 64'(answer_q.mod_index);
  end

  // ===========================================================================
  // Limb table, reduction and scratchpad writes
  // ===========================================================================

  logic [NumEntries-1:0]              entry_ready;
  logic [NumEntries-1:0]              entry_passed;
  logic                               red_go;
  logic [EntryW-1:0]                  red_entry;
  logic [AccW-1:0]                    red_acc;
  logic [WordW-1:0]                   red_q;
  logic [MuW-1:0]                     red_mu;
  logic [KW-1:0]                      red_k;
  logic                               red_ready;
  logic                               res_valid;
  logic [EntryW-1:0]                  res_entry;
  logic [WordW-1:0]                   res_value;
  load_err_t                          verdict;
  load_err_t                          verdict_tagged;
  logic                               free;
  logic [EntryW-1:0]                  free_entry;
  logic [NumGroups-1:0]               wr_valid;
  logic [NumGroups-1:0][WrTagW-1:0]   wr_tag;
  logic [NumGroups-1:0]               wr_limb;
  logic [NumGroups-1:0][EntryW-1:0]   wr_entry;

  // key beats carry their landing slot instead of a limb entry
  for (genvar g = 0; g < NumGroups; g++) begin : gen_wr_split
    assign wr_limb[g]  = wr_valid[g] && !wr_tag[g][WrTagW-1];
    assign wr_entry[g] = wr_tag[g][EntryW-1:0];
  end

  vz_load_limbs u_limbs (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (ctx_take),
    .open_valid_i (answer_ctx),
    .open_entry_i ({answer_q.ctx[CtxW-1:0], answer_q.limb[WinW-1:0]}),
    .open_limb_i  (answer_q.limb),
    .open_mod_i   (answer_q.mod_index),
    .open_log_n_i (ctx_step[answer_q.ctx[CtxW-1:0]].log_n),
    .open_rsp_i   (mod_rd_rsp_i.entry),
    .sum_i        (sum_in),
    .range_i      (range_res),
    .contrib_i    (contrib),
    .trl_i        (trl),
    .q_entry_i    (q_entry),
    .q_o          (q_word),
    .wr_valid_i   (wr_limb),
    .wr_entry_i   (wr_entry),
    .ready_o      (entry_ready),
    .red_go_i     (red_go),
    .red_entry_i  (red_entry),
    .red_acc_o    (red_acc),
    .red_q_o      (red_q),
    .red_mu_o     (red_mu),
    .red_k_o      (red_k),
    .res_valid_i  (res_valid),
    .res_entry_i  (res_entry),
    .res_value_i  (res_value),
    .passed_o     (entry_passed),
    .verdict_o    (verdict),
    .free_i       (free),
    .free_entry_i (free_entry),
    .quiet_o      (limb_quiet)
  );

  vz_csum_reduce #(
    .SumW (AccW),
    .TagW (EntryW)
  ) u_reduce (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (red_go),
    .in_ready_o  (red_ready),
    .in_tag_i    (red_entry),
    .in_sum_i    (red_acc),
    .in_q_i      (red_q),
    .in_mu_i     (red_mu),
    .in_k_i      (red_k),
    .out_valid_o (res_valid),
    .out_tag_o   (res_entry),
    .out_r_o     (res_value)
  );

  vz_load_spadwr u_spadwr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .skid_valid_i  (skid_valid),
    .skid_beat_i   (skid_beat),
    .skid_older_i  (skid_older),
    .skid_take_o   (skid_take),
    .spad_wr_req_o (spad_wr_req_o),
    .spad_wr_gnt_i (spad_wr_gnt_i),
    .wr_valid_o    (wr_valid),
    .wr_entry_o    (wr_tag),
    .desc_beat_o   (desc_beat_o)
  );

  // ===========================================================================
  // Beats waiting for the scratchpad, by job
  // ===========================================================================

  // A job waits on the scratchpad while a group head of it is presented and
  // refused or a beat of it sits in a skid buffer, queued behind other
  // tenants' beats. The key stream's job is held past the stream's end,
  // because the status fields read zero once it closes while its last beats
  // may still wait in a group.
  logic [NumJobs-1:0] refused_d;
  logic [NumJobs-1:0] refused_q;
  logic [JobW-1:0]    key_job_q;

  function automatic logic [JobW-1:0] tag_job(input logic [WrTagW-1:0] tag);
    return tag[WrTagW-1] ? key_job_q : ctx_step[tag[EntryW-1:WinW]].job;
  endfunction

  always_comb begin
    refused_d = '0;
    for (int g = 0; g < NumGroups; g++) begin
      if (spad_wr_req_o.en[g*BeatWords] && !spad_wr_gnt_i[g]) begin
        refused_d[tag_job(wr_tag[g])] = 1'b1;
      end
    end
    for (int p = 0; p < AxiPorts; p++) begin
      for (int e = 0; e < SkidDepth; e++) begin
        if (skid_valid[p][e] && !skid_beat[p][e].desc) begin
          refused_d[tag_job(skid_beat[p][e].entry)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
      key_job_q <= '0;
    end else begin
      refused_q <= refused_d;
      if (key_stat_o.valid) begin
        key_job_q <= key_stat_o.job;
      end
    end
  end

  assign xfer_refused_o = refused_q;

  always_comb begin
    verdict_tagged         = verdict;
    verdict_tagged.attempt = ctx_step[verdict.stream[CtxW-1:0]].attempt;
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
    assign red_cand[c] = ctx_run[c] && !ctx_halt[c] &&
                         entry_ready[{CtxW'(c), rep_limb[c][WinW-1:0]}];
    assign rep_cand[c] = ctx_run[c] && !ctx_halt[c] && !abort_q[ctx_step[c].job] &&
                         entry_passed[{CtxW'(c), rep_limb[c][WinW-1:0]}];
  end

  always_comb begin
    logic [CtxW-1:0] idx;
    red_go   = 1'b0;
    red_pick = '0;
    rep_any  = 1'b0;
    rep_pick = '0;
    for (int unsigned i = 0; i < NumCtx; i++) begin
      idx = red_rr_q + CtxW'(i);
      if (!red_go && red_ready && red_cand[idx]) begin
        red_go   = 1'b1;
        red_pick = idx;
      end
      idx = rep_rr_q + CtxW'(i);
      if (!rep_any && rep_cand[idx]) begin
        rep_any  = 1'b1;
        rep_pick = idx;
      end
    end
  end

  assign red_entry  = {red_pick, rep_limb[red_pick][WinW-1:0]};
  assign free       = rep_any;
  assign free_entry = {rep_pick, rep_limb[rep_pick][WinW-1:0]};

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
      if (red_go) begin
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
      unit_prog_o.limb.job      <= ctx_step[rep_pick].job;
      unit_prog_o.limb.attempt  <= ctx_step[rep_pick].attempt;
      unit_prog_o.limb.step     <= ctx_step[rep_pick].step;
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

  assign prog_query_o.job  = ctx_step[query_q].job;
  assign prog_query_o.step = ctx_step[query_q].producer;

  always_comb begin
    prod_valid          = '0;
    prod_valid[query_q] = ctx_run[query_q];
  end

  // ===========================================================================
  // Errors and busy
  // ===========================================================================

  vz_load_err u_err (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .gen_err_i   (gen_err),
    .port_err_i  (port_err),
    .mod_err_i   (mod_err),
    .verdict_i   (verdict_tagged),
    .key_err_i   (key_err),
    .const_err_i (const_err),
    .tag_i       (err_tag),
    .take_i      (err_take),
    .halt_o      (err_halt),
    .abort_i     (abort_q),
    .busy_i      (busy_o),
    .err_event_o (err_event_o)
  );

  always_comb begin
    busy_o = queue_busy;
    for (int unsigned c = 0; c < NumErrCtx; c++) begin
      if (!err_idle[c]) begin
        busy_o[err_tag[c].job] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Key and constant contexts
  // ===========================================================================

  vz_load_key u_key (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .run_i           (run_q),
    .key_req_i       (key_req_i),
    .key_req_ready_o (key_req_ready_o),
    .key_stat_o      (key_stat_o),
    .key_rel_i       (key_rel_i),
    .abort_i         (abort_q),
    .halt_i          (err_halt[KeyStream]),
    .pending_i       (bpending[KeyStream]),
    .take_o          (err_take[KeyStream]),
    .idle_o          (err_idle[KeyStream]),
    .tag_o           (err_tag[KeyStream]),
    .drop_o          (bdrop[KeyStream]),
    .open_req_o      (key_open_req),
    .open_mod_o      (key_open_mod),
    .open_limb_o     (key_open_limb),
    .open_gnt_i      (key_open_gnt),
    .open_done_i     (key_open_done),
    .open_rsp_i      (mod_rd_rsp_i.entry),
    .breq_valid_o    (breq_valid[KeyStream]),
    .breq_o          (breq[KeyStream]),
    .breq_ports_o    (breq_ports[KeyStream]),
    .bsel_i          (bsel[KeyStream]),
    .bsel_port_i     (bsel_port),
    .trk_inc_i       (balloc[KeyStream]),
    .trk_dec_i       (trk_dec[KeyStream]),
    .port_free_i     (key_free),
    .side_i          (side),
    .wr_valid_i      (wr_valid),
    .wr_tag_i        (wr_tag),
    .err_o           (key_err)
  );

  vz_load_const u_const (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_i             (run_q),
    .const_req_i       (const_req_i),
    .const_req_ready_o (const_req_ready_o),
    .const_beat_o      (const_beat_o),
    .abort_i           (abort_q),
    .halt_i            (err_halt[ConstStream]),
    .pending_i         (bpending[ConstStream]),
    .take_o            (err_take[ConstStream]),
    .idle_o            (err_idle[ConstStream]),
    .tag_o             (err_tag[ConstStream]),
    .drop_o            (bdrop[ConstStream]),
    .open_req_o        (const_open_req),
    .open_mod_o        (const_open_mod),
    .open_gnt_i        (const_open_gnt),
    .open_done_i       (const_open_done),
    .open_rsp_i        (mod_rd_rsp_i.entry),
    .breq_valid_o      (breq_valid[ConstStream]),
    .breq_o            (breq[ConstStream]),
    .breq_ports_o      (breq_ports[ConstStream]),
    .bsel_i            (bsel[ConstStream]),
    .bsel_port_i       (bsel_port),
    .trk_inc_i         (balloc[ConstStream]),
    .trk_dec_i         (trk_dec[ConstStream]),
    .side_i            (side),
    .err_o             (const_err)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_inputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({step_valid_i, desc_req_i.valid, spad_wr_gnt_i, abort_mask_i, ar_ready_i,
                 r_valid_i}));

  a_mod_answer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_q.valid |-> mod_rd_rsp_i.valid);

  a_take_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(ctx_take));

  // the descriptor stream has no job and is never dropped
  a_desc_not_dropped: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !bdrop[DescStream]);

  a_ready_low_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !step_ready_o && !desc_req_ready_o && (r_ready_o == '0) && (ar_valid_o == '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
