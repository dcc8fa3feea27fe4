// =============================================================================
// vz_aut_issue.sv : row walk, read issue and output credits
// =============================================================================

// Result rows are walked in bit-reversed order, u = 0, 1, ... with result row
// rev(u), so that K*(2u+1) mod 2N grows by 2K per row. Its low bits name the
// source row and its top seven bits the rotation of that row. Both counters
// are kept shifted up by 16 - log N, which puts every field at a fixed bit
// position for every N. A row is loaded into the request register only when
// the output buffer has a place reserved for it.
module vz_aut_issue
  import vz_pkg::*;
  import vz_aut_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limbs
  input  ctx_t      [NumCtx-1:0] ctx_i,
  input  logic      [NumCtx-1:0] ctx_ready_i,
  input  logic      [NumCtx-1:0] ctx_dead_i,
  output logic      [NumCtx-1:0] issue_done_o,
  output logic      [NumCtx-1:0] ctx_idle_o,
  output step_tag_t              start_o,

  // walk position for the residue control
  output logic            load_o,
  output logic            walk_end_o,
  output logic [CtxW-1:0] ptr_o,

  // rows leaving the output buffer
  input logic            wr_pop_i,
  input logic [CtxW-1:0] wr_pop_ctx_i,

  // scratchpad read client
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,

  // granted row
  output logic gnt_valid_o,
  output tag_t gnt_tag_o,
  output sel_t gnt_sel_o
);

  // ===========================================================================
  // Walk
  // ===========================================================================

  logic [    CtxW-1:0] ptr_q;
  logic                first_q;
  logic [    RowW-1:0] row_q;
  logic [    AccW-1:0] acc_q;
  logic [  NumCtx-1:0] pend_q;

  // the walk reads the row and permutation fields of its limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    RowW-1:0] row_cur;
  logic [    AccW-1:0] acc_cur;
  logic [      RowW:0] row_next;
  logic                end_limb;
  logic [    RowW-1:0] src_row;
  logic [    RowW-1:0] dst_row;
  logic [    ColW-1:0] rot;
  logic [SpadRowW-1:0] rd_row;
  logic [SpadRowW-1:0] wr_row;
  logic [   SkewW-1:0] skew_in;
  logic [   SkewW-1:0] skew_out;

  assign cur      = ctx_i[ptr_q];
  assign row_cur  = first_q ? '0 : row_q;
  assign acc_cur  = first_q ? cur.acc_init : acc_q;
  assign row_next = {1'b0, row_cur} + {1'b0, cur.row_step};
  assign end_limb = row_next[RowW];

  // source row, result row and rotation of the row
  assign src_row  = rev_row(acc_cur[RowW:1]) & cur.row_mask;
  assign dst_row  = rev_row(row_cur);
  assign rot      = acc_cur[AccW-1-:ColW];
  assign rd_row   = cur.base_in + SpadRowW'(src_row);
  assign wr_row   = cur.base_out + SpadRowW'(dst_row);
  assign skew_in  = cur.skew_in ^ row_skew(SpadRowW'(src_row));
  assign skew_out = cur.skew_out ^ row_skew(SpadRowW'(dst_row));

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic [ OutCntW-1:0] out_total_q;
  logic [ OutCntW-1:0] out_ctx_q   [NumCtx];

  // ===========================================================================
  // Request
  // ===========================================================================

  logic                req_valid_q;
  logic                can_load;
  logic                load;
  logic                abandon;
  logic [SpadRowW-1:0] req_row_q;
  tag_t                req_tag_q;
  sel_t                req_sel_q;

  assign can_load = !req_valid_q || spad_rd_gnt_i;
  assign abandon = pend_q[ptr_q] && ctx_dead_i[ptr_q];
  assign load = can_load && pend_q[ptr_q] && !ctx_dead_i[ptr_q] && (out_total_q < OutCntW'(OutCap));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (can_load) begin
      req_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_row_q <= rd_row;
      req_tag_q <= '{ctx: ptr_q, rd_row: rd_row, wr_row: wr_row};
      req_sel_q <= word_sel(skew_in, rot, cur.word_sign, cur.word_pow, skew_out);
    end
  end

  // every bank reads the same row
  assign spad_rd_req_o = '{valid: req_valid_q, en: '1, row: {NumBanks{req_row_q}}};

  assign gnt_valid_o = req_valid_q && spad_rd_gnt_i;
  assign gnt_tag_o = req_tag_q;
  assign gnt_sel_o = req_sel_q;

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

  assign issue_done_o = done_d;
  assign load_o       = load;
  assign walk_end_o   = (done_d != '0);
  assign ptr_o        = ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      first_q <= 1'b1;
      row_q   <= '0;
      acc_q   <= '0;
      pend_q  <= '0;
    end else begin
      pend_q <= (pend_q | ctx_ready_i) & ~done_d;
      if (done_d != '0) begin
        ptr_q   <= ~ptr_q;
        first_q <= 1'b1;
      end else if (load) begin
        first_q <= 1'b0;
        row_q   <= row_next[RowW-1:0];
        acc_q   <= acc_cur + cur.acc_step;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_total_q <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= '0;
      end
    end else begin
      out_total_q <= out_total_q + OutCntW'(load) - OutCntW'(wr_pop_i);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= out_ctx_q[c] + OutCntW'(load && (ptr_q == CtxW'(c))) -
                        OutCntW'(wr_pop_i && (wr_pop_ctx_i == CtxW'(c)));
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_idle
    assign ctx_idle_o[c] = (out_ctx_q[c] == '0);
  end

  // ===========================================================================
  // Step start
  // ===========================================================================

  // A step starts with the first row read of its first limb, so time spent
  // behind another job's limb does not count against its watchdog.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_o <= '0;
    end else begin
      start_o.valid <= load && first_q && (cur.limb == '0);
      if (load && first_q) begin
        start_o.job     <= cur.job;
        start_o.attempt <= cur.attempt;
        start_o.step    <= cur.step;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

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

  // the source row of a walk step is odd-indexed in 2N, so bit 0 is always set
  a_walk_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> acc_cur[LogNMax-32'(cur.log_n)]);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
