// =============================================================================
// vz_vmu_key.sv : key stream request, ring counts and release
// =============================================================================

// A VMU_MAC_KEY step asks for its stream when it starts. The request waits
// for the key context while the previous step's stream finishes, so the
// stream in use and the pending request are kept apart. The landed and
// checked counts of the stream in use gate the key-ring reads and the limb
// reports. A burst is released when the read of its second key half is
// granted, except that the step's last burst is held until every key limb
// passed its checks, which keeps the stream and its counts open until then.
// Counts are ignored for two cycles after a request is taken, so that a
// registered count of the previous stream of the same job attempt is never
// taken for the new one.
module vz_vmu_key
  import vz_pkg::*;
  import vz_vmu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // step start
  input logic                     start_i,
  input step_info_t               info_i,
  input logic       [NumJobs-1:0] abort_i,

  // load engine key context
  output key_req_t  key_req_o,
  input  logic      key_req_ready_i,
  input  key_stat_t key_stat_i,
  output key_rel_t  key_rel_o,

  // granted reads of the second key half
  input logic            release_i,
  input logic [CtxW-1:0] release_ctx_i,

  // limbs; only the job fields and limb index are compared
  /* verilator lint_off UNUSEDSIGNAL */
  input ctx_t [NumCtx-1:0] ctx_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NumCtx-1:0] ctx_dead_i,
  input logic [NumCtx-1:0] ctx_clear_i,

  // stream in use
  output logic                 open_o,
  output owner_t               owner_o,
  output logic   [KeyPtrW-1:0] landed_o,
  output logic   [ NumCtx-1:0] checked_o
);

  // ===========================================================================
  // Pending request
  // ===========================================================================

  logic                   req_valid_q;
  key_req_t               req_q;
  owner_t                 req_owner_q;
  logic     [KeyPtrW-1:0] req_total_q;
  logic                   take;
  logic     [KeyPtrW-1:0] total;

  assign take = req_valid_q && key_req_ready_i;
  assign total = (KeyPtrW'(info_i.limbs) * KeyPtrW'(info_i.terms)) <<
                 (info_i.log_n - LogNW'(RowShift));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (start_i && (info_i.op == VMacKey)) begin
      req_valid_q <= 1'b1;
    end else if (take || (req_valid_q && abort_i[req_owner_q.job])) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && (info_i.op == VMacKey)) begin
      req_q <= '{
          valid: 1'b1,
          job: info_i.owner.job,
          attempt: info_i.owner.attempt,
          step: info_i.owner.step,
          queue: info_i.owner.queue_index,
          log_n: info_i.log_n,
          region_base: info_i.region,
          region_slots: info_i.region_slots,
          addr: info_i.src_addr,
          limbs: info_i.limbs,
          digits: info_i.terms,
          first_mod: info_i.first_mod,
          ring_slot: info_i.key_slot,
          ring_slots: info_i.key_slots
      };
      req_owner_q <= info_i.owner;
      req_total_q <= total;
    end
  end

  always_comb begin
    key_req_o       = req_q;
    key_req_o.valid = req_valid_q;
  end

  // ===========================================================================
  // Stream in use
  // ===========================================================================

  logic                 open_q;
  owner_t               owner_q;
  logic   [  LimbW-1:0] limbs_q;
  logic   [KeyPtrW-1:0] total_q;
  logic   [KeyPtrW-1:0] landed_q;
  logic   [  LimbW-1:0] checked_q;
  logic   [KeyPtrW-1:0] released_q;
  logic                 last_held_q;
  logic   [        1:0] fresh_q;
  logic                 stat_ours;
  logic                 count;
  logic                 all_checked;

  assign stat_ours = open_q && (fresh_q == '0) && key_stat_i.valid &&
                     (key_stat_i.job == owner_q.job) && (key_stat_i.attempt == owner_q.attempt);
  assign count = release_i && !ctx_dead_i[release_ctx_i] && same_owner(
      ctx_i[release_ctx_i].owner, owner_q
  );
  assign all_checked = (checked_q >= limbs_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      fresh_q     <= '0;
      landed_q    <= '0;
      checked_q   <= '0;
      released_q  <= '0;
      last_held_q <= 1'b0;
    end else if (take) begin
      open_q      <= 1'b1;
      fresh_q     <= 2'd2;
      landed_q    <= '0;
      checked_q   <= '0;
      released_q  <= '0;
      last_held_q <= 1'b0;
    end else begin
      if (fresh_q != '0) begin
        fresh_q <= fresh_q - 1'b1;
      end
      if (stat_ours) begin
        landed_q  <= key_stat_i.landed;
        checked_q <= key_stat_i.checked;
      end
      if (count) begin
        if ((released_q + 1'b1 == total_q) && !all_checked) begin
          last_held_q <= 1'b1;
        end else begin
          released_q <= released_q + 1'b1;
        end
      end else if (last_held_q && all_checked) begin
        last_held_q <= 1'b0;
        released_q  <= released_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      owner_q <= req_owner_q;
      limbs_q <= req_q.limbs;
      total_q <= req_total_q;
    end
  end

  assign key_rel_o.released = released_q;
  assign open_o             = open_q;
  assign owner_o            = owner_q;
  assign landed_o           = landed_q;

  // ===========================================================================
  // Key limbs checked, per context
  // ===========================================================================

  logic [NumCtx-1:0] checked_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_ctx_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_clear_i[c]) begin
          checked_ctx_q[c] <= 1'b0;
        end else if (open_q && same_owner(
                ctx_i[c].owner, owner_q
            ) && (checked_q > ctx_i[c].limb)) begin
          checked_ctx_q[c] <= 1'b1;
        end
      end
    end
  end

  assign checked_o = checked_ctx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {key_req_ready_i, key_stat_i.valid, release_i}
  ));

  a_hold_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    key_req_o.valid && !key_req_ready_i && !abort_i[req_owner_q.job] |=> key_req_o.valid &&
      $stable(
      req_q
  ));

  a_release_landed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released_q <= landed_q || !open_q);

  a_release_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released_q <= total_q || !open_q);

  a_one_stream_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && (info_i.op == VMacKey) |-> !req_valid_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
