// =============================================================================
// vz_ntt_ctrl.sv : NTT step queue, limb set-up and table loads
// =============================================================================

// Limbs take one of two contexts in turn. Setting up a limb looks up its
// modulus, copies its 112 table words from the seed RAM into the context's
// table bank and waits for the producer's limb, all while the other context
// runs, and then hands the limb to the base generator and the read issue.
module vz_ntt_ctrl
  import vz_pkg::*;
  import vz_ntt_pkg::*;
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

  // seed table
  output logic                      seed_rd_valid_o,
  output logic      [SeedAddrW-1:0] seed_rd_addr_o,
  output logic      [ TabAddrW-1:0] seed_rd_tag_o,
  input  logic                      seed_rd_valid_i,
  input  logic      [    WordW-1:0] seed_rd_data_i,
  input  logic                      seed_rd_double_i,
  input  logic      [SeedAddrW-1:0] seed_rd_addr_i,
  input  logic      [ TabAddrW-1:0] seed_rd_tag_i,
  output seed_ded_t                 seed_ded_o,

  // table bank writes
  output logic                  tab_wr_valid_o,
  output logic   [    CtxW-1:0] tab_wr_bank_o,
  output logic   [TabAddrW-1:0] tab_wr_addr_o,
  output rword_t                tab_wr_data_o,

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
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region;
    logic                inv;
    logic [ModIdxW-1:0]  first_mod;
    logic [LimbW-1:0]    limbs;
    logic [StepW-1:0]    producer;
    logic                limb_sync;
    logic [SlotW-1:0]    slot_in;
    logic [SlotW-1:0]    slot_out;
    logic [SlotW-1:0]    slot_tmp;
    logic [SlotW-1:0]    slot_tmp2;
  } step_t;

  typedef enum logic [2:0] {
    PrepIdle,
    PrepLookup,
    PrepModulus,
    PrepLoad,
    PrepDrain,
    PrepWait
  } prep_e;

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

  // words 3 to 15 of the record are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  ntt_rec_t           rec;
  /* verilator lint_on UNUSEDSIGNAL */
  step_t              in_step;
  step_t              head_step;
  logic               head_valid;
  logic               head_dead;
  logic [NumJobs-1:0] queue_busy;
  logic               pop;

  assign rec = ntt_rec_t'(step_cmd_i.rec);
  assign in_step = '{
          job: step_cmd_i.job,
          attempt: step_cmd_i.attempt,
          step: step_cmd_i.step,
          queue_index: step_cmd_i.queue,
          log_n: step_cmd_i.log_n,
          region: step_cmd_i.region_base,
          inv: (rec.common.opcode == OpNttInv),
          first_mod: rec.common.first_mod,
          limbs: rec.common.limb_count,
          producer: rec.common.producer,
          limb_sync: rec.common.has_producer && !rec.common.sync_whole,
          slot_in: rec.slot_in,
          slot_out: rec.slot_out,
          slot_tmp: rec.slot_tmp,
          slot_tmp2: rec.slot_tmp2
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
  logic              take_step;
  logic              limb_done;

  // a new step waits for the set-up of the last limb of the previous one
  assign pop = head_valid && ((!cur_active_q && (prep_q == PrepIdle)) || head_dead);
  assign take_step = pop && !head_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_active_q <= 1'b0;
      cur_limb_q   <= '0;
    end else begin
      if (take_step) begin
        cur_active_q <= 1'b1;
        cur_limb_q   <= '0;
      end else if (cur_active_q && abort_q[cur_q.job]) begin
        cur_active_q <= 1'b0;
      end else if (limb_done) begin
        cur_limb_q <= cur_limb_q + 1'b1;
        if (cur_limb_q + 1'b1 == cur_q.limbs) begin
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

  // ===========================================================================
  // Contexts
  // ===========================================================================

  logic [  CtxW-1:0] aptr_q;
  ctx_t              ctx_q      [NumCtx];
  logic [NumCtx-1:0] live_q;
  logic [NumCtx-1:0] skip_q;
  logic [NumCtx-1:0] prepped_q;
  logic              alloc;
  logic              prep_abort;
  logic              prep_fail;

  assign alloc = (prep_q == PrepIdle) && cur_active_q && !abort_q[cur_q.job] && !live_q[aptr_q];
  assign prep_abort = abort_q[ctx_q[aptr_q].job];

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      ctx_q[aptr_q].job <= cur_q.job;
      ctx_q[aptr_q].attempt <= cur_q.attempt;
      ctx_q[aptr_q].step <= cur_q.step;
      ctx_q[aptr_q].queue_index <= cur_q.queue_index;
      ctx_q[aptr_q].limb <= cur_limb_q;
      ctx_q[aptr_q].mod_index <= cur_q.first_mod + ModIdxW'(cur_limb_q);
      ctx_q[aptr_q].inv <= cur_q.inv;
      ctx_q[aptr_q].log_n <= cur_q.log_n;
      ctx_q[aptr_q].region <= cur_q.region;
      ctx_q[aptr_q].slots <= '{
          slot_in: cur_q.slot_in + SlotW'(cur_limb_q),
          slot_out: cur_q.slot_out + SlotW'(cur_limb_q),
          slot_tmp: cur_q.slot_tmp + SlotW'(cur_limb_q),
          slot_tmp2: cur_q.slot_tmp2 + SlotW'(cur_limb_q)
      };
    end
    if ((prep_q == PrepModulus) && mod_rd_rsp_i.valid) begin
      ctx_q[aptr_q].modulus <= '{
          q: mod_rd_rsp_i.entry.q,
          mu: mod_rd_rsp_i.entry.mu,
          k: mod_rd_rsp_i.entry.k,
          res_q: vz_res127(mod_rd_rsp_i.entry.q)
      };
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

  logic [TabAddrW-1:0] word_q;
  logic [         1:0] seed_inflight_q;
  logic                load_last;
  logic                producer_ok;

  assign load_last   = (word_q == TabAddrW'(TabWords - 1));
  assign producer_ok = !cur_q.limb_sync || (prog_count_i > ctx_q[aptr_q].limb);
  assign prep_fail   = seed_rd_valid_i && seed_rd_double_i;

  always_comb begin
    limb_done = 1'b0;
    unique case (prep_q)
      PrepModulus: limb_done = mod_rd_rsp_i.valid && mod_rd_rsp_i.ded;
      PrepDrain:   limb_done = (seed_inflight_q == '0) && (prep_abort || skip_q[aptr_q]);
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
    // a double error in a table word drops the limb
    if (prep_fail) begin
      skip_d[aptr_q] = 1'b1;
    end
    if (alloc) begin
      live_d[aptr_q] = 1'b1;
      skip_d[aptr_q] = 1'b0;
    end
    if ((prep_q == PrepModulus) && mod_rd_rsp_i.valid && mod_rd_rsp_i.ded) begin
      skip_d[aptr_q] = 1'b1;
    end
    if (limb_done && prep_abort) begin
      skip_d[aptr_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q          <= PrepIdle;
      aptr_q          <= '0;
      word_q          <= '0;
      seed_inflight_q <= '0;
      live_q          <= '0;
      skip_q          <= '0;
      prepped_q       <= '0;
      ctx_ready_o     <= '0;
      ctx_clear_o     <= '0;
      mod_rd_req_o    <= '0;
    end else begin
      ctx_ready_o        <= '0;
      ctx_clear_o        <= '0;
      mod_rd_req_o.valid <= 1'b0;
      seed_inflight_q    <= {seed_inflight_q[0], seed_rd_valid_o};
      live_q             <= live_d;
      skip_q             <= skip_d;
      prepped_q          <= prepped_q & ~ctx_free_i;

      unique case (prep_q)
        PrepIdle: begin
          if (alloc) begin
            ctx_clear_o[aptr_q] <= 1'b1;
            mod_rd_req_o.valid  <= 1'b1;
            mod_rd_req_o.index  <= cur_q.first_mod + ModIdxW'(cur_limb_q);
            prep_q              <= PrepLookup;
          end
        end
        PrepLookup: begin
          prep_q <= PrepModulus;
        end
        PrepModulus: begin
          if (mod_rd_rsp_i.valid) begin
            word_q <= '0;
            if (!mod_rd_rsp_i.ded) begin
              prep_q <= PrepLoad;
            end
          end
        end
        PrepLoad: begin
          word_q <= word_q + 1'b1;
          if (load_last || prep_abort) begin
            prep_q <= PrepDrain;
          end
        end
        PrepDrain: begin
          if ((seed_inflight_q == '0) && !prep_abort && !skip_q[aptr_q]) begin
            prep_q <= PrepWait;
          end
        end
        default: begin
        end
      endcase

      if (limb_done) begin
        prep_q              <= PrepIdle;
        aptr_q              <= ~aptr_q;
        prepped_q[aptr_q]   <= 1'b1;
        ctx_ready_o[aptr_q] <= 1'b1;
      end
    end
  end

  assign seed_rd_valid_o = (prep_q == PrepLoad) && !prep_abort;
  assign seed_rd_addr_o  = SeedAddrW'({ctx_q[aptr_q].mod_index, 8'b0}) +
                           SeedAddrW'(ctx_q[aptr_q].inv ? SeedInvOff : 0) + SeedAddrW'(word_q);
  assign seed_rd_tag_o = word_q;

  assign prog_query_o = '{job: ctx_q[aptr_q].job, step: cur_q.producer};

  // ===========================================================================
  // Dropped limbs
  // ===========================================================================

  // The dead flags are registered from their next state, which also goes to
  // the result buffer, so that its write request valid is a register too.
  logic [NumCtx-1:0] dead_d;
  logic [NumCtx-1:0] dead_q;

  for (genvar c = 0; c < NumCtx; c++) begin : gen_dead
    logic [JobW-1:0] job_d;

    assign job_d     = (alloc && (aptr_q == CtxW'(c))) ? cur_q.job : ctx_q[c].job;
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
  // Table writes and set-up errors
  // ===========================================================================

  assign tab_wr_valid_o = seed_rd_valid_i;
  assign tab_wr_bank_o = aptr_q;
  assign tab_wr_addr_o = seed_rd_tag_i;
  assign tab_wr_data_o = '{value: seed_rd_data_i, res: vz_res127(seed_rd_data_i)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_ded_o <= '0;
      prep_err_o <= '0;
    end else begin
      seed_ded_o.valid <= prep_fail;
      seed_ded_o.index <= ctx_q[aptr_q].mod_index;
      prep_err_o.valid <= prep_fail ||
                          ((prep_q == PrepModulus) && mod_rd_rsp_i.valid && mod_rd_rsp_i.ded);
      prep_err_o.ctx <= aptr_q;
      if (prep_fail) begin
        prep_err_o.cause  <= CauseSeedDed;
        prep_err_o.detail <= {8'(SrcPrep), 42'b0, seed_rd_addr_i};
      end else begin
        prep_err_o.cause  <= CauseModDed;
        prep_err_o.detail <= {8'(SrcPrep), 50'b0, ctx_q[aptr_q].mod_index};
      end
    end
  end

  // ===========================================================================
  // Busy
  // ===========================================================================

  always_comb begin
    busy_o = queue_busy;
    if (cur_active_q) begin
      busy_o[cur_q.job] = 1'b1;
    end
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (live_q[c]) begin
        busy_o[ctx_q[c].job] = 1'b1;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {mod_rd_rsp_i.valid, seed_rd_valid_i}
  ));

  a_ntt_opcode :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (rec.common.opcode inside {OpNttFwd, OpNttInv}));

  a_log_n_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> (step_cmd_i.log_n >= LogNW'(LogNMin)) && (step_cmd_i.log_n <= LogNW'(LogNMax)));

  a_modulus_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mod_rd_req_o.valid |=> mod_rd_rsp_i.valid);

  a_free_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_free_i & ~(live_q & prepped_q)) == '0);

  a_seed_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seed_rd_valid_i |-> (prep_q inside {PrepLoad, PrepDrain}));

  a_limbs_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (rec.common.limb_count != '0));

  for (genvar c = 0; c < NumCtx; c++) begin : gen_dead_check
    a_dead_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dead_q[c] == (live_q[c] && (skip_q[c] || abort_q[ctx_q[c].job])));
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
