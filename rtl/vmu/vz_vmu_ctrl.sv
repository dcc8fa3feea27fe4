// =============================================================================
// vz_vmu_ctrl.sv : vector step queue, limb set-up and contexts
// =============================================================================

// Limbs take four contexts in turn. Setting up a limb looks up its modulus,
// reads its constant pair for VMU_MULC and waits for the producer's limb,
// while earlier limbs run.
module vz_vmu_ctrl
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // steps and progress
  // the window fields of the command belong to the transfer units
  /* verilator lint_off UNUSEDSIGNAL */
  input  step_cmd_t               step_cmd_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                    step_valid_i,
  output logic                    step_ready_o,
  output prog_query_t             prog_query_o,
  input  logic        [LimbW-1:0] prog_count_i,
  output mod_rd_req_t             mod_rd_req_o,
  input  mod_rd_rsp_t             mod_rd_rsp_i,

  // job state
  input  logic [NumJobs-1:0] abort_mask_i,
  output logic [NumJobs-1:0] abort_o,
  output logic [NumJobs-1:0] busy_o,

  // step start towards the constant and key requests
  input  logic       key_pending_i,
  output logic       step_start_o,
  output step_info_t step_info_o,

  // constant store
  input  logic                     const_ready_i,
  output logic                     const_rd_o,
  output logic [    ConstRowW-1:0] const_rd_row_o,
  input  logic [ConstBeatBits-1:0] const_rd_data_i,

  // limb contexts
  output ctx_t     [NumCtx-1:0] ctx_o,
  output logic     [NumCtx-1:0] ctx_live_o,
  output logic     [NumCtx-1:0] ctx_ready_o,
  output logic     [NumCtx-1:0] ctx_prepped_o,
  output logic     [NumCtx-1:0] ctx_dead_o,
  output logic     [NumCtx-1:0] ctx_dead_next_o,
  output logic     [NumCtx-1:0] ctx_clear_o,
  input  logic     [NumCtx-1:0] ctx_free_i,
  output ctx_err_t              prep_err_o
);

  typedef struct packed {
    step_info_t       info;
    logic [StepW-1:0] producer;
    logic             limb_sync;
    logic [SlotW-1:0] slot_a;
    logic [SlotW-1:0] slot_b;
    logic [SlotW-1:0] slot_out;
    logic [SlotW-1:0] slot_out2;
  } step_t;

  typedef enum logic [2:0] {
    PrepIdle,
    PrepLookup,
    PrepModulus,
    PrepConst,
    PrepConstData,
    PrepWait
  } prep_e;

  localparam int unsigned ConstWordW = $clog2(BeatWords);

  // ===========================================================================
  // Abort mask
  // ===========================================================================

  logic [NumJobs-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_mask_i;
    end
  end

  assign abort_o = abort_q;

  // ===========================================================================
  // Step queue
  // ===========================================================================

  // the reserved words of the record are not used
  /* verilator lint_off UNUSEDSIGNAL */
  vmu_rec_t           rec;
  /* verilator lint_on UNUSEDSIGNAL */
  vop_e               in_op;
  step_t              in_step;
  step_t              head_step;
  logic               head_valid;
  logic               head_dead;
  logic [NumJobs-1:0] queue_busy;
  logic               pop;

  assign rec = vmu_rec_t'(step_cmd_i.rec);

  always_comb begin
    unique case (rec.common.opcode)
      OpVmuSub:    in_op = VSub;
      OpVmuMul:    in_op = VMul;
      OpVmuMulC:   in_op = VMulC;
      OpVmuMac:    in_op = VMac;
      OpVmuMacKey: in_op = VMacKey;
      default:     in_op = VAdd;
    endcase
  end

  assign in_step = '{
          info: '{
              owner: '{
                  job: step_cmd_i.job,
                  attempt: step_cmd_i.attempt,
                  step: step_cmd_i.step,
                  queue_index: step_cmd_i.queue
              },
              op: in_op,
              log_n: step_cmd_i.log_n,
              region: step_cmd_i.region_base,
              region_slots: step_cmd_i.region_slots,
              src_addr: {rec.src_addr_hi, rec.src_addr_lo},
              limbs: rec.common.limb_count,
              terms: (in_op inside {VMac, VMacKey}) ? rec.terms : TermW'(1),
              first_mod: rec.common.first_mod,
              key_slot: rec.key_slot,
              key_slots: rec.key_slots
          },
          producer: rec.common.producer,
          limb_sync: rec.common.has_producer && !rec.common.sync_whole,
          slot_a: rec.slot_a,
          slot_b: rec.slot_b,
          slot_out: rec.slot_out,
          slot_out2: rec.slot_out2
      };

  vz_step_queue #(
    .step_t (step_t),
    .Depth  (QueueDepth),
    .NumJobs(NumJobs),
    .JobW   (JobW)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .step_i      (in_step),
    .step_valid_i(step_valid_i),
    .step_ready_o(step_ready_o),
    .abort_i     (abort_q),
    .busy_o      (queue_busy),
    .head_valid_o(head_valid),
    .head_dead_o (head_dead),
    .head_o      (head_step),
    .pop_i       (pop)
  );

  // ===========================================================================
  // Current step
  // ===========================================================================

  prep_e             prep_q;
  step_t             cur_q;
  logic              cur_active_q;
  logic  [LimbW-1:0] cur_limb_q;
  logic              head_wait;
  logic              take_step;
  logic              limb_done;

  // A new step waits for the set-up of the last limb of the previous one. A
  // key step also waits until the previous key request was taken, because
  // limb set-up does not wait for the stream.
  assign head_wait = (head_step.info.op == VMacKey) && key_pending_i;
  assign pop = head_valid &&
               ((!cur_active_q && (prep_q == PrepIdle) && !head_wait) || head_dead);
  assign take_step = pop && !head_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_limb_q   <= '0;
      step_start_o <= 1'b0;
    end else begin
      step_start_o <= take_step;
      if (take_step) begin
        cur_active_q <= 1'b1;
        cur_limb_q   <= '0;
      end else if (cur_active_q && abort_q[cur_q.info.owner.job]) begin
        cur_active_q <= 1'b0;
      end else if (limb_done) begin
        cur_limb_q <= cur_limb_q + 1'b1;
        if (cur_limb_q + 1'b1 == cur_q.info.limbs) begin
          cur_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_step) begin
      cur_q <= head_step;
    end
  end

  assign step_info_o = cur_q.info;

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic [  CtxW-1:0] aptr_q;
  ctx_t              ctx_q          [NumCtx];
  logic [NumCtx-1:0] live_q;
  logic [NumCtx-1:0] skip_q;
  logic [NumCtx-1:0] prepped_q;
  logic              alloc;
  logic              prep_abort;
  logic [ LogNW-1:0] row_shift;
  logic [   SlotW:0] limb_slot_a;
  logic [   SlotW:0] limb_slot_b;
  logic [   SlotW:0] limb_slot_out;
  logic [   SlotW:0] limb_slot_out2;

  assign alloc = (prep_q == PrepIdle) && cur_active_q && !abort_q[cur_q.info.owner.job] &&
                 !live_q[aptr_q];
  assign prep_abort = abort_q[ctx_q[aptr_q].owner.job];

  assign row_shift = cur_q.info.log_n - LogNW'(RowShift);
  assign limb_slot_a = (SlotW + 1)'(cur_q.slot_a) + (SlotW + 1)'(cur_limb_q);
  assign limb_slot_b = (SlotW + 1)'(cur_q.slot_b) + (SlotW + 1)'(cur_limb_q);
  assign limb_slot_out = (SlotW + 1)'(cur_q.slot_out) + (SlotW + 1)'(cur_limb_q);
  assign limb_slot_out2 = (SlotW + 1)'(cur_q.slot_out2) + (SlotW + 1)'(cur_limb_q);

  // constant pair of the limb inside its beat of 16 words
  logic [ConstWordW-1:0] const_word;
  logic [ConstWordW-1:0] const_word_pre;
  logic [     WordW-1:0] const_c;
  logic [     WordW-1:0] const_pre;

  assign const_word     = ConstWordW'({ctx_q[aptr_q].limb, 1'b0});
  assign const_word_pre = const_word | ConstWordW'(1);
  assign const_c        = const_rd_data_i[const_word*WordW+:WordW];
  assign const_pre      = const_rd_data_i[const_word_pre*WordW+:WordW];

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      ctx_q[aptr_q].owner      <= cur_q.info.owner;
      ctx_q[aptr_q].limb       <= cur_limb_q;
      ctx_q[aptr_q].mod_index  <= cur_q.info.first_mod + ModIdxW'(cur_limb_q);
      ctx_q[aptr_q].op         <= cur_q.info.op;
      ctx_q[aptr_q].last_term  <= cur_q.info.terms - 1'b1;
      ctx_q[aptr_q].last_row   <= RowW'((1 << row_shift) - 1);
      ctx_q[aptr_q].region     <= cur_q.info.region;
      ctx_q[aptr_q].row_a      <= RelRowW'(limb_slot_a) << row_shift;
      ctx_q[aptr_q].row_b      <= RelRowW'(limb_slot_b) << row_shift;
      ctx_q[aptr_q].row_out    <= RelRowW'(limb_slot_out) << row_shift;
      ctx_q[aptr_q].row_out2   <= RelRowW'(limb_slot_out2) << row_shift;
      ctx_q[aptr_q].stride     <= RelRowW'(cur_q.info.limbs) << row_shift;
      ctx_q[aptr_q].key_base   <= RelRowW'(cur_q.info.key_slot) << row_shift;
      ctx_q[aptr_q].ring_last  <= (RingW'(cur_q.info.key_slots) << (row_shift - 1'b1)) - 1'b1;
      ctx_q[aptr_q].first_limb <= (cur_limb_q == '0);
    end
    if ((prep_q == PrepModulus) && mod_rd_rsp_i.valid) begin
      ctx_q[aptr_q].modulus <= '{
          q: mod_rd_rsp_i.entry.q,
          mu: mod_rd_rsp_i.entry.mu,
          k: mod_rd_rsp_i.entry.k,
          res_q: vz_res127(mod_rd_rsp_i.entry.q)
      };
    end
    if (prep_q == PrepConstData) begin
      ctx_q[aptr_q].c     <= '{value: const_c, res: vz_res127(const_c)};
      ctx_q[aptr_q].c_pre <= const_pre;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_ctx
    assign ctx_o[c] = ctx_q[c];
  end

  assign ctx_live_o    = live_q;
  assign ctx_prepped_o = prepped_q;

  // ===========================================================================
  // Limb set-up
  // ===========================================================================

  logic producer_ok;
  logic mod_fail;

  assign producer_ok = !cur_q.limb_sync || (prog_count_i > ctx_q[aptr_q].limb);
  assign mod_fail    = (prep_q == PrepModulus) && mod_rd_rsp_i.valid && mod_rd_rsp_i.ded;

  always_comb begin
    limb_done = 1'b0;
    unique case (prep_q)
      PrepModulus: limb_done = mod_fail;
      PrepConst:   limb_done = prep_abort;
      PrepWait:    limb_done = producer_ok || prep_abort;
      default:     limb_done = 1'b0;
    endcase
  end

  // context flags, next state
  logic [NumCtx-1:0] live_d;
  logic [NumCtx-1:0] skip_d;

  always_comb begin
    live_d = live_q & ~ctx_free_i;
    skip_d = skip_q;
    if (alloc) begin
      live_d[aptr_q] = 1'b1;
      skip_d[aptr_q] = 1'b0;
    end
    if (mod_fail || (limb_done && prep_abort)) begin
      skip_d[aptr_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q       <= PrepIdle;
      aptr_q       <= '0;
      live_q       <= '0;
      skip_q       <= '0;
      prepped_q    <= '0;
      ctx_ready_o  <= '0;
      ctx_clear_o  <= '0;
      mod_rd_req_o <= '0;
    end else begin
      ctx_ready_o        <= '0;
      ctx_clear_o        <= '0;
      mod_rd_req_o.valid <= 1'b0;
      live_q             <= live_d;
      skip_q             <= skip_d;
      prepped_q          <= prepped_q & ~ctx_free_i;

      unique case (prep_q)
        PrepIdle: begin
          if (alloc) begin
            ctx_clear_o[aptr_q] <= 1'b1;
            mod_rd_req_o.valid  <= 1'b1;
            mod_rd_req_o.index  <= cur_q.info.first_mod + ModIdxW'(cur_limb_q);
            prep_q              <= PrepLookup;
          end
        end
        PrepLookup: begin
          prep_q <= PrepModulus;
        end
        PrepModulus: begin
          if (mod_rd_rsp_i.valid && !mod_rd_rsp_i.ded) begin
            prep_q <= (ctx_q[aptr_q].op == VMulC) ? PrepConst : PrepWait;
          end
        end
        PrepConst: begin
          if (const_ready_i && !prep_abort) begin
            prep_q <= PrepConstData;
          end
        end
        PrepConstData: begin
          prep_q <= PrepWait;
        end
        default: begin
        end
      endcase

      if (limb_done) begin
        prep_q              <= PrepIdle;
        aptr_q              <= aptr_q + 1'b1;
        prepped_q[aptr_q]   <= 1'b1;
        ctx_ready_o[aptr_q] <= 1'b1;
      end
    end
  end

  assign const_rd_o     = (prep_q == PrepConst) && const_ready_i && !prep_abort;
  assign const_rd_row_o = ConstRowW'(ctx_q[aptr_q].limb >> (ConstWordW - 1));

  assign prog_query_o   = '{job: ctx_q[aptr_q].owner.job, step: cur_q.producer};

  // ===========================================================================
  // Dropped limbs
  // ===========================================================================

  // The dead flags are registered from their next state, which also goes to
  // the result buffer, so that its write request valid is a register too.
  logic [NumCtx-1:0] dead_d;
  logic [NumCtx-1:0] dead_q;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_dead
    logic [JobW-1:0] job_d;

    assign job_d = (alloc && (aptr_q == CtxW'(c))) ? cur_q.info.owner.job : ctx_q[c].owner.job;
    assign dead_d[c] = live_d[c] && (skip_d[c] || abort_mask_i[job_d]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      dead_q <= dead_d;
    end
  end

  assign ctx_dead_o = dead_q;
  assign ctx_dead_next_o = dead_d;

  // ===========================================================================
  // Set-up errors
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_err_o <= '0;
    end else begin
      prep_err_o.valid  <= mod_fail;
      prep_err_o.ctx    <= aptr_q;
      prep_err_o.cause  <= CauseModDed;
      prep_err_o.detail <= {8'(SrcPrep), 50'b0, ctx_q[aptr_q].mod_index};
    end
  end

  // ===========================================================================
  // Busy
  // ===========================================================================

  always_comb begin
    busy_o = queue_busy;
    if (cur_active_q) begin
      busy_o[cur_q.info.owner.job] = 1'b1;
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (live_q[c]) begin
        busy_o[ctx_q[c].owner.job] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic push;

  assign push = step_valid_i && step_ready_o;

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(mod_rd_rsp_i.valid));

  a_vmu_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (rec.common.opcode inside {OpVmuAdd, OpVmuSub, OpVmuMul, OpVmuMulC, OpVmuMac,
                                        OpVmuMacKey}));

  a_log_n_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (step_cmd_i.log_n >= LogNW'(LogNMin)) && (step_cmd_i.log_n <= LogNW'(LogNMax)));

  a_limbs_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (rec.common.limb_count != '0));

  a_terms_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && (in_op inside {VMac, VMacKey}) |-> (rec.terms != '0));

  a_modulus_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_rd_req_o.valid |=> mod_rd_rsp_i.valid);

  a_free_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_free_i & ~(live_q & prepped_q)) == '0);

  a_const_for_mulc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (prep_q == PrepConst) |-> (ctx_q[aptr_q].op == VMulC));

  for (genvar c = 0; c < NumCtx; c++) begin : gen_dead_check
    a_dead_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dead_q[c] == (live_q[c] && (skip_q[c] || abort_q[ctx_q[c].owner.job])));
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
