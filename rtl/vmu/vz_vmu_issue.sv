// =============================================================================
// vz_vmu_issue.sv : vector unit row reads with result credits and key gate
// =============================================================================

// The walk runs over rows, terms and operand phases of one limb after the
// other, one aligned 128-word row per read. A read that completes a result
// row is loaded only with a place reserved for that row in the result
// buffer, and a key-ring read only once its burst has landed. Refused
// requests stay presented.
module vz_vmu_issue
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // limbs
  input  ctx_t [NumCtx-1:0] ctx_i,
  input  logic [NumCtx-1:0] ctx_ready_i,
  input  logic [NumCtx-1:0] ctx_dead_i,
  output logic [NumCtx-1:0] issue_done_o,
  output logic [NumCtx-1:0] ctx_idle_o,

  // key stream
  input logic                 key_open_i,
  input owner_t               key_owner_i,
  input logic   [KeyPtrW-1:0] key_landed_i,

  // reads leaving the lane pipeline and rows leaving the result buffer
  input logic            exit_valid_i,
  input logic [CtxW-1:0] exit_ctx_i,
  input logic            wr_pop_i,
  input logic [CtxW-1:0] wr_pop_ctx_i,

  // scratchpad read client
  output spad_rd_req_t spad_rd_req_o,
  input  logic         spad_rd_gnt_i,

  // granted read
  output logic    gnt_valid_o,
  output rd_tag_t gnt_tag_o
);

  // ===========================================================================
  // Walk position
  // ===========================================================================

  logic [   CtxW-1:0] ptr_q;
  logic               primed_q;
  logic [ PhaseW-1:0] phase_q;
  logic [  TermW-1:0] term_q;
  logic [   RowW-1:0] row_q;
  logic [RelRowW-1:0] row_a_q;
  logic [RelRowW-1:0] row_b_q;
  logic [RelRowW-1:0] term_a_q;
  logic [RelRowW-1:0] term_b_q;
  logic [KeyPtrW-1:0] key_burst_q;
  logic [  RingW-1:0] key_pos_q;
  logic [RelRowW-1:0] key_row_q;
  logic [ NumCtx-1:0] pend_q;

  // the walk uses the limb's layout and operation, not its modulus
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t               cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ PhaseW-1:0] last_phase;
  logic               end_term;
  logic               end_row;
  logic               end_limb;
  logic               key_read;
  logic               fire;
  logic               push;

  assign cur = ctx_i[ptr_q];

  always_comb begin
    unique case (cur.op)
      VMulC:   last_phase = PhaseW'(0);
      VMacKey: last_phase = PhaseW'(2);
      default: last_phase = PhaseW'(1);
    endcase
  end

  assign end_term = (phase_q == last_phase);
  assign end_row  = end_term && (term_q == cur.last_term);
  assign end_limb = end_row && (row_q == cur.last_row);
  assign key_read = (cur.op == VMacKey) && (phase_q != '0);
  assign fire     = (cur.op == VMulC) || (phase_q != '0);
  assign push     = fire && (term_q == cur.last_term);

  // ===========================================================================
  // Credits and gates
  // ===========================================================================

  logic [  OutCntW-1:0] out_total_q;
  logic [  OutCntW-1:0] out_ctx_q   [NumCtx];
  logic [InflightW-1:0] inflight_q  [NumCtx];
  logic                 credit_ok;
  logic                 key_ok;

  assign credit_ok = !push || (out_total_q < OutCntW'(OutCap));
  assign key_ok = !key_read || (key_open_i && same_owner(
      key_owner_i, cur.owner
  ) && (key_landed_i > key_burst_q));

  // ===========================================================================
  // Request
  // ===========================================================================

  logic                   req_valid_q;
  logic                   can_load;
  logic                   load;
  logic                   abandon;
  logic     [RelRowW-1:0] src_row;
  logic     [RelRowW-1:0] dest_row;
  lane_op_e               lane_op;

  assign can_load = !req_valid_q || spad_rd_gnt_i;
  assign abandon = pend_q[ptr_q] && ctx_dead_i[ptr_q];
  assign load = can_load && primed_q && pend_q[ptr_q] && !ctx_dead_i[ptr_q] && credit_ok && key_ok;

  always_comb begin
    if (phase_q == '0) begin
      src_row = term_a_q;
    end else if (key_read) begin
      src_row = key_row_q | RelRowW'(phase_q[1]);
    end else begin
      src_row = term_b_q;
    end
  end

  assign dest_row = (phase_q[1] ? cur.row_out2 : cur.row_out) + RelRowW'(row_q);

  always_comb begin
    unique case (cur.op)
      VAdd:    lane_op = LaneAdd;
      VSub:    lane_op = LaneSub;
      VMulC:   lane_op = LaneMulC;
      default: lane_op = LaneMul;
    endcase
  end

  logic    [SpadRowW-1:0] req_row_q;
  rd_tag_t                req_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (can_load) begin
      req_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_row_q <= phys_row(cur.region, src_row);
      req_tag_q <= '{
          ctx: ptr_q,
          fire: fire,
          lane_op: lane_op,
          first: (term_q == '0),
          half: phase_q[1],
          push: push,
          full: (cur.op == VMulC),
          free_burst: key_read && phase_q[1],
          swap: row_swap(src_row),
          dest_row: phys_row(cur.region, dest_row),
          dest_swap: row_swap(dest_row),
          row: row_q
      };
    end
  end

  always_comb begin
    spad_rd_req_o.valid = req_valid_q;
    spad_rd_req_o.en    = '1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      spad_rd_req_o.row[b] = req_row_q;
    end
  end

  assign gnt_valid_o = req_valid_q && spad_rd_gnt_i;
  assign gnt_tag_o   = req_tag_q;

  // ===========================================================================
  // Walk
  // ===========================================================================

  logic [  CtxW-1:0] next_ptr;
  logic              switch_ctx;
  logic [  CtxW-1:0] prime_ptr;
  logic              prime;
  logic [NumCtx-1:0] done_d;
  // priming takes the layout and key fields of the next limb
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t              prime_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  assign next_ptr   = ptr_q + 1'b1;
  assign switch_ctx = (load && end_limb) || abandon;
  assign prime_ptr  = switch_ctx ? next_ptr : ptr_q;
  assign prime      = switch_ctx ? pend_q[next_ptr] : (!primed_q && pend_q[ptr_q]);
  assign prime_ctx  = ctx_i[prime_ptr];

  always_comb begin
    done_d = '0;
    if (switch_ctx) begin
      done_d[ptr_q] = 1'b1;
    end
  end

  assign issue_done_o = done_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q    <= '0;
      primed_q <= 1'b0;
      phase_q  <= '0;
      term_q   <= '0;
      row_q    <= '0;
      pend_q   <= '0;
    end else begin
      pend_q <= (pend_q | ctx_ready_i) & ~done_d;
      if (switch_ctx) begin
        ptr_q    <= next_ptr;
        primed_q <= prime;
        phase_q  <= '0;
        term_q   <= '0;
        row_q    <= '0;
      end else begin
        if (prime) begin
          primed_q <= 1'b1;
        end
        if (load) begin
          phase_q <= end_term ? '0 : phase_q + 1'b1;
          if (end_row) begin
            term_q <= '0;
            row_q  <= row_q + 1'b1;
          end else if (end_term) begin
            term_q <= term_q + 1'b1;
          end
        end
      end
    end
  end

  // operand rows advance by the term stride and by one per result row
  always_ff @(posedge clk_i) begin
    if (prime) begin
      row_a_q  <= prime_ctx.row_a;
      row_b_q  <= prime_ctx.row_b;
      term_a_q <= prime_ctx.row_a;
      term_b_q <= prime_ctx.row_b;
    end else if (load && end_row) begin
      row_a_q  <= row_a_q + 1'b1;
      row_b_q  <= row_b_q + 1'b1;
      term_a_q <= row_a_q + 1'b1;
      term_b_q <= row_b_q + 1'b1;
    end else if (load && end_term) begin
      term_a_q <= term_a_q + cur.stride;
      term_b_q <= term_b_q + cur.stride;
    end
  end

  // the key ring position runs across the limbs of a step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_burst_q <= '0;
      key_pos_q   <= '0;
      key_row_q   <= '0;
    end else if (prime && prime_ctx.first_limb) begin
      key_burst_q <= '0;
      key_pos_q   <= '0;
      key_row_q   <= prime_ctx.key_base;
    end else if (load && key_read && phase_q[1]) begin
      key_burst_q <= key_burst_q + 1'b1;
      if (key_pos_q == cur.ring_last) begin
        key_pos_q <= '0;
        key_row_q <= cur.key_base;
      end else begin
        key_pos_q <= key_pos_q + 1'b1;
        key_row_q <= key_row_q + RelRowW'(2);
      end
    end
  end

  // ===========================================================================
  // Result credits and reads in flight
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_total_q <= '0;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c]  <= '0;
        inflight_q[c] <= '0;
      end
    end else begin
      out_total_q <= out_total_q + OutCntW'(load && push) - OutCntW'(wr_pop_i);
      for (int unsigned c = 0; c < NumCtx; c++) begin
        out_ctx_q[c] <= out_ctx_q[c] + OutCntW'(load && push && (ptr_q == CtxW'(c))) -
                        OutCntW'(wr_pop_i && (wr_pop_ctx_i == CtxW'(c)));
        inflight_q[c] <= inflight_q[c] + InflightW'(load && (ptr_q == CtxW'(c))) -
                         InflightW'(exit_valid_i && (exit_ctx_i == CtxW'(c)));
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : gen_idle
    assign ctx_idle_o[c] = (out_ctx_q[c] == '0) && (inflight_q[c] == '0);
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
      req_row_q
  ) && $stable(
      req_tag_q
  ));

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_total_q <= OutCntW'(OutCap));

  a_pop_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_pop_i |-> (out_ctx_q[wr_pop_ctx_i] != '0));

  a_exit_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    exit_valid_i |-> (inflight_q[exit_ctx_i] != '0));

  a_ready_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ctx_ready_i & pend_q) == '0);

  a_key_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load && key_read |-> key_open_i && (key_landed_i > key_burst_q));

  a_row_in_limb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> (row_q <= cur.last_row));

  a_prime_before_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> primed_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
