// =============================================================================
// vz_ntt_issue.sv : NTT read issue with output credits and pass interlock
// =============================================================================

// A read beat is loaded into the request register only when the output
// buffer has a place reserved for its result, the base generator has its
// twiddle base and, after the first pass, the previous pass has written
// every word the beat reads. Refused requests stay presented.
module vz_ntt_issue
  import vz_pkg::*;
  import vz_ntt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limbs
  input  ctx_t [NumCtx-1:0] ctx_i,
  input  logic [NumCtx-1:0] ctx_ready_i,
  input  logic [NumCtx-1:0] ctx_dead_i,
  output logic [NumCtx-1:0] issue_done_o,
  output logic [NumCtx-1:0] ctx_idle_o,

  // twiddle bases
  input  logic               base_valid_i,
  input  base_t              base_i,
  output logic               base_pop_o,
  output logic               restart_o,
  output logic  [  CtxW-1:0] restart_ptr_o,
  output logic  [NumCtx-1:0] restart_pend_o,

  // results leaving the output buffer
  input logic            wr_pop_i,
  input logic [CtxW-1:0] wr_pop_ctx_i,

  // scratchpad read client
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,

  // granted beat
  output logic                               gnt_valid_o,
  output beat_t                              gnt_beat_o,
  output base_t                              gnt_base_o,
  output logic  [Quarters-1:0][QuarterW-1:0] gnt_quarter_o
);

  // A write popped in cycle t raises the count at the end of t, a beat loaded
  // on it in t+1 is presented in t+2: the turnaround is two cycles.
  if (SpadWrToRd > 2) begin : gen_turnaround_check
    $error("vz_ntt_issue: the pass interlock gives a write-to-read distance of 2");
  end

  // ===========================================================================
  // Position
  // ===========================================================================

  logic     [  CtxW-1:0] ptr_q;
  logic     [ PassW-1:0] pass_q;
  logic     [ BeatW-1:0] beat_q;
  logic     [NumCtx-1:0] pend_q;

  // the walk needs the transform size, direction, region and slots
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                  cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [   PassW:0] passes;
  logic     [ BeatW-1:0] last_beat;
  logic                  end_pass;
  logic                  end_limb;
  logic                  single;
  pattern_e              pattern;

  assign cur       = ctx_i[ptr_q];
  assign passes    = num_passes(cur.log_n);
  assign last_beat = BeatW'((1 << (cur.log_n - LogNW'(6))) - 1);
  assign end_pass  = (beat_q == last_beat);
  assign end_limb  = end_pass && ({1'b0, pass_q} == passes - 1'b1);
  assign single    = is_single(cur.log_n, pass_q, cur.inv);
  assign pattern   = rd_pattern(single, cur.inv);

  // ===========================================================================
  // Credits and write progress
  // ===========================================================================

  logic [ OutCntW-1:0] out_total_q;
  logic [ OutCntW-1:0] out_ctx_q    [NumCtx];
  logic [BeatCntW-1:0] wr_cnt_q     [NumCtx];
  logic [BeatCntW-1:0] need;
  logic                interlock_ok;

  assign need = (BeatCntW'(pass_q - 1'b1) << (cur.log_n - LogNW'(6))) + BeatCntW'(pass_need(
      cur.log_n, beat_q, cur.inv
  ));
  assign interlock_ok = (pass_q == '0) || (wr_cnt_q[ptr_q] >= need);

  // ===========================================================================
  // Request
  // ===========================================================================

  logic                              req_valid_q;
  logic                              can_load;
  logic                              load;
  logic                              abandon;
  logic [Quarters-1:0]               group_valid;
  logic [Quarters-1:0][QuarterW-1:0] group_quarter;
  logic [NumBanks-1:0]               bank_en;
  logic [NumBanks-1:0][SpadRowW-1:0] bank_row;

  assign can_load = !req_valid_q || spad_rd_gnt_i;
  assign abandon = pend_q[ptr_q] && ctx_dead_i[ptr_q];
  assign load     = can_load && pend_q[ptr_q] && !ctx_dead_i[ptr_q] && base_valid_i &&
                    (out_total_q < OutCntW'(OutCap)) && interlock_ok;

  vz_ntt_agen u_agen (
    .region_i       (cur.region),
    .slot_base_i    (RelAddrW'(src_slot(cur.slots, cur.log_n, pass_q)) << cur.log_n),
    .log_n_i        (cur.log_n),
    .pattern_i      (pattern),
    .beat_i         (beat_q),
    .group_valid_o  (group_valid),
    .group_quarter_o(group_quarter),
    /* verilator lint_off PINCONNECTEMPTY */
    .quarter_group_o(),
    /* verilator lint_on PINCONNECTEMPTY */
    .bank_en_o      (bank_en),
    .bank_row_o     (bank_row)
  );

  logic  [NumBanks-1:0]               req_en_q;
  logic  [NumBanks-1:0][SpadRowW-1:0] req_row_q;
  beat_t                              req_beat_q;
  base_t                              req_base_q;
  logic  [Quarters-1:0][QuarterW-1:0] req_quarter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (can_load) begin
      req_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_en_q <= bank_en;
      req_row_q <= bank_row;
      req_beat_q <= '{
          ctx: ptr_q,
          pass: pass_q,
          beat: beat_q,
          inv: cur.inv,
          single: single,
          first: (pass_q == '0),
          last: ({1'b0, pass_q} == passes - 1'b1),
          stage_x: stage_x(cur.log_n, pass_q, cur.inv),
          stage_y: stage_y(cur.log_n, pass_q, cur.inv)
      };
      req_base_q <= base_i;
      req_quarter_q <= group_quarter;
    end
  end

  assign spad_rd_req_o = '{valid: req_valid_q, en: req_en_q, row: req_row_q};

  assign gnt_valid_o   = req_valid_q && spad_rd_gnt_i;
  assign gnt_beat_o    = req_beat_q;
  assign gnt_base_o    = req_base_q;
  assign gnt_quarter_o = req_quarter_q;
  assign base_pop_o    = load;

  // ===========================================================================
  // Walk, credits and limb hand-over
  // ===========================================================================

  logic [NumCtx-1:0] done_d;

  always_comb begin
    done_d = '0;
    if ((load && end_limb) || abandon) begin
      done_d[ptr_q] = 1'b1;
    end
  end

  // The base generator may have run into the limb after an abandoned one,
  // so it restarts there with every limb still waiting to issue.
  assign restart_o      = abandon;
  assign restart_ptr_o  = ~ptr_q;
  assign restart_pend_o = pend_q & ~done_d;
  assign issue_done_o   = done_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q  <= '0;
      pass_q <= '0;
      beat_q <= '0;
      pend_q <= '0;
    end else begin
      pend_q <= (pend_q | ctx_ready_i) & ~done_d;
      if (done_d != '0) begin
        ptr_q  <= ~ptr_q;
        pass_q <= '0;
        beat_q <= '0;
      end else if (load) begin
        beat_q <= end_pass ? '0 : beat_q + 1'b1;
        pass_q <= end_pass ? pass_q + 1'b1 : pass_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_total_q <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= '0;
        wr_cnt_q[c]  <= '0;
      end
    end else begin
      out_total_q <= out_total_q + OutCntW'(load) - OutCntW'(wr_pop_i);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= out_ctx_q[c] + OutCntW'(load && (ptr_q == CtxW'(c))) -
                        OutCntW'(wr_pop_i && (wr_pop_ctx_i == CtxW'(c)));
        if (ctx_ready_i[c]) begin
          wr_cnt_q[c] <= '0;
        end else if (wr_pop_i && (wr_pop_ctx_i == CtxW'(c))) begin
          wr_cnt_q[c] <= wr_cnt_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_idle
    assign ctx_idle_o[c] = (out_ctx_q[c] == '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_base_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |-> (base_i.ctx == ptr_q) && (base_i.pass == pass_q) && (base_i.beat == beat_q));

  a_no_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rd_req_o.valid |-> ($countones(
      spad_rd_req_o.en
  ) == Lanes));

  a_groups_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> ($countones(
      bank_en
  ) == Lanes) && (group_valid != '0));

  a_hold_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_req_o.valid && !spad_rd_gnt_i |=> spad_rd_req_o.valid && $stable(
      spad_rd_req_o
  ));

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_total_q <= OutCntW'(OutCap));

  a_pop_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_pop_i |-> (out_ctx_q[wr_pop_ctx_i] != '0));

  a_ready_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctx_ready_i & pend_q) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
