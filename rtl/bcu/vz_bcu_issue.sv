// =============================================================================
// vz_bcu_issue.sv : basis conversion read issue with credits and interlocks
// =============================================================================

// A limb is walked chunk by chunk, and within a chunk term by term, one read
// of 64 consecutive words per beat. A beat that produces a result is loaded
// into the request register only with a place reserved in the output
// buffer, and a scaling beat waits until it cannot overtake the results of
// earlier accumulation beats. Refused requests stay presented.
//
// The credits also keep the result limbs of BCU_EXT behind the scaled
// writes. Writes leave in order, and a result read of scaled chunk c of the
// last source comes after c results of its own limb, so with fewer credits
// than chunks in a limb the chunk has left the buffer by then.
module vz_bcu_issue
  import vz_pkg::*;
  import vz_bcu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limbs
  input  ctx_t [NumCtx-1:0] ctx_i,
  input  logic [NumCtx-1:0] ctx_ready_i,
  input  logic [NumCtx-1:0] ctx_dead_i,
  output logic [NumCtx-1:0] issue_done_o,
  output logic [NumCtx-1:0] ctx_idle_o,

  // results leaving the output buffer, and the scaled ones among them
  input logic            wr_pop_i,
  input logic [CtxW-1:0] wr_pop_ctx_i,
  // only the assertions follow the scaled writes
  /* verilator lint_off UNUSEDSIGNAL */
  input logic            wr_scaled_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // scratchpad read client
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,

  // granted beat
  output logic  gnt_valid_o,
  output beat_t gnt_beat_o
);

  // A credit returned in cycle t is counted at the end of t, and a beat
  // loaded on it in t+1 is presented in t+2: the turnaround is two cycles.
  if (SpadWrToRd > 2) begin : gen_turnaround_check
    $error("vz_bcu_issue: credits give a write-to-read distance of 2");
  end

  if (OutCap >= (1 << (LogNMin - LaneW))) begin : gen_scaled_check
    $error("vz_bcu_issue: credits no longer keep result reads behind the scaled writes");
  end

  localparam int unsigned GapW = $clog2(ScaleGap + 1);

  // ===========================================================================
  // Position
  // ===========================================================================

  logic [  CtxW-1:0] ptr_q;
  logic [ChunkW-1:0] chunk_q;
  logic [ TermIdxW-1:0] term_q;
  logic [NumCtx-1:0] pend_q;

  // the walk needs the size, slots, terms and kind of the limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  ChunkW-1:0] last_chunk;
  logic                end_chunk;
  logic                end_limb;
  logic                radd;
  logic                produces;
  logic [   SlotW-1:0] slot;
  logic [RelAddrW-1:0] rel;
  logic [   BankW-1:0] bank;

  assign cur        = ctx_i[ptr_q];
  assign last_chunk = ChunkW'((1 << (cur.log_n - LogNW'(LaneW))) - 1);
  assign end_chunk  = ({1'b0, term_q} == cur.terms - 1'b1);
  assign end_limb   = end_chunk && (chunk_q == last_chunk);
  assign radd       = cur.rescale && (term_q == TermIdxW'(1));
  assign produces   = cur.scale || end_chunk;
  assign slot       = radd ? cur.alt_slot : cur.src_slot + SlotW'(term_q);
  assign rel        = (RelAddrW'(slot) << cur.log_n) | (RelAddrW'(chunk_q) << LaneW);
  assign bank       = vz_skew_bank(rel);

  // ===========================================================================
  // Credits and the scaling gap
  // ===========================================================================

  logic [OutCntW-1:0] out_total_q;
  logic [OutCntW-1:0] out_ctx_q  [NumCtx];
  logic [   GapW-1:0] gap_q;
  logic               credit_ok;
  logic               gap_ok;

  assign credit_ok = !produces || (out_total_q < OutCntW'(OutCap));

  // ===========================================================================
  // Request
  // ===========================================================================

  logic                req_valid_q;
  logic                req_half_q;
  logic [SpadRowW-1:0] req_row_q;
  beat_t               req_beat_q;
  logic                can_load;
  logic                load;
  logic                abandon;
  logic                acc_gnt;

  assign can_load = !req_valid_q || spad_rd_gnt_i;
  assign acc_gnt  = req_valid_q && spad_rd_gnt_i && !req_beat_q.scale;
  assign gap_ok   = !cur.scale || ((gap_q == '0) && !acc_gnt);
  assign abandon  = pend_q[ptr_q] && ctx_dead_i[ptr_q];
  assign load     = can_load && pend_q[ptr_q] && !ctx_dead_i[ptr_q] && credit_ok && gap_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (can_load) begin
      req_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_half_q <= bank[BankW-1];
      req_row_q <= vz_spad_row(cur.region, rel);
      req_beat_q <= '{
          ctx: ptr_q,
          scale: cur.scale,
          radd: radd,
          first: (term_q == '0),
          last: end_chunk,
          term: term_q,
          err_term: cur.scale ? TermIdxW'(cur.limb) : term_q,
          chunk: chunk_q,
          half: bank[BankW-1],
          flip: bank[BankW-2]
      };
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    assign spad_rd_req_o.en[b]  = (b / Lanes == 1) == req_half_q;
    assign spad_rd_req_o.row[b] = req_row_q;
  end

  assign spad_rd_req_o.valid = req_valid_q;
  assign gnt_valid_o         = req_valid_q && spad_rd_gnt_i;
  assign gnt_beat_o          = req_beat_q;

  // ===========================================================================
  // Walk and limb hand-over
  // ===========================================================================

  logic [NumCtx-1:0] done_d;

  always_comb begin
    done_d = '0;
    if ((load && end_limb) || abandon) begin
      done_d[ptr_q] = 1'b1;
    end
  end

  assign issue_done_o = done_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      chunk_q <= '0;
      term_q  <= '0;
      pend_q  <= '0;
    end else begin
      pend_q <= (pend_q | ctx_ready_i) & ~done_d;
      if (done_d != '0) begin
        ptr_q   <= ~ptr_q;
        chunk_q <= '0;
        term_q  <= '0;
      end else if (load) begin
        term_q  <= end_chunk ? '0 : term_q + 1'b1;
        chunk_q <= end_chunk ? chunk_q + 1'b1 : chunk_q;
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic out_load;

  assign out_load = load && produces;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_total_q <= '0;
      gap_q       <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= '0;
      end
    end else begin
      out_total_q <= out_total_q + OutCntW'(out_load) - OutCntW'(wr_pop_i);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= out_ctx_q[c] + OutCntW'(out_load && (ptr_q == CtxW'(c))) -
                        OutCntW'(wr_pop_i && (wr_pop_ctx_i == CtxW'(c)));
      end
      if (acc_gnt) begin
        gap_q <= GapW'(ScaleGap);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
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

  a_half_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rd_req_o.valid |-> ($countones(
      spad_rd_req_o.en
  ) == Lanes));

  a_hold_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_req_o.valid && !spad_rd_gnt_i |=> spad_rd_req_o.valid && $stable(
      spad_rd_req_o
  ));

  a_gnt_on_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spad_rd_gnt_i |-> spad_rd_req_o.valid);

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_total_q <= OutCntW'(OutCap));

  a_pop_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_pop_i |-> (out_ctx_q[wr_pop_ctx_i] != '0));

  a_ready_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctx_ready_i & pend_q) == '0);

  a_terms_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pend_q[ptr_q] |-> (cur.terms != '0) && (cur.terms <= TermCntW'(MaxTerms)));

  // scaled chunks written in the current scaling pass
  logic [ScaleCntW-1:0] scaled_q;
  logic [ScaleCntW-1:0] scaled_index;
  logic                 scaled_reset;

  // chunk c of scaled source j is write j*N/64 + c of the pass
  assign scaled_index = (ScaleCntW'(term_q) << (cur.log_n - LogNW'(LaneW))) | ScaleCntW'(chunk_q);
  assign scaled_reset = load && cur.scale && (cur.limb == '0) && (chunk_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= '0;
    end else if (scaled_reset) begin
      scaled_q <= '0;
    end else if (wr_scaled_i) begin
      scaled_q <= scaled_q + 1'b1;
    end
  end

  a_scaled_reset_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scaled_reset |-> !wr_scaled_i);

  a_scaled_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load && cur.after_scale |-> (scaled_q > scaled_index));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
