// =============================================================================
// vz_cmd_alloc.sv : first-fit scratchpad region allocator and admission
// =============================================================================

module vz_cmd_alloc
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter vz_cfg_t Cfg = VzDefaultCfg
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  logic          [WordW-1:0]               starve_limit_i,

  // admission candidates, one per queue
  input  logic          [NumQueues-1:0]           cand_valid_i,
  input  logic          [NumQueues-1:0][JobW-1:0] cand_job_i,
  input  logic          [NumQueues-1:0][PageCntW-1:0] cand_pages_i,
  output admit_t                                  admit_o,

  // regions freed at completion
  input  logic          [NumJobs-1:0]             free_i,
  output logic          [NumJobs-1:0]             owned_o
);

  // verilog_format: off
  localparam int unsigned NumPages   = Cfg.SpadRows / PageRows;
  localparam int unsigned NumRegions = NumJobs;
  localparam int unsigned GapW       = $clog2(NumRegions + 1);
  localparam logic [PageCntW-1:0] PagesEnd = PageCntW'(NumPages);
  // verilog_format: on

  // ===========================================================================
  // Region table, sorted by base, unused entries at the end
  // ===========================================================================

  // an unused entry is an empty region at the end of the scratchpad
  typedef struct packed {
    logic                valid;
    logic [JobW-1:0]     owner;
    logic [PageCntW-1:0] base;
    logic [PageCntW-1:0] last;
  } region_t;

  localparam region_t RegionNone = '{valid: 1'b0, owner: '0, base: PagesEnd, last: PagesEnd};

  region_t [NumRegions-1:0] table_q;
  logic    [NumJobs-1:0]    owned_q;
  logic    [NumJobs-1:0]    free_pend_q;

  // ===========================================================================
  // Control
  // ===========================================================================

  typedef enum logic [1:0] {
    AlIdle   = 2'd0,
    AlGap    = 2'd1,
    AlPick   = 2'd2,
    AlInsert = 2'd3
  } al_state_e;

  al_state_e           state_q;
  logic [QueueW-1:0]   cur_queue_q;
  logic [JobW-1:0]     cur_job_q;
  logic [PageCntW-1:0] cur_need_q;
  logic [NumRegions:0] fits_q;
  logic                found_q;
  logic [GapW-1:0]     pos_q;
  logic [PageCntW-1:0] pos_base_q;
  admit_t              admit_q;

  // ===========================================================================
  // Gaps in parallel
  // ===========================================================================

  logic [NumRegions:0][PageCntW-1:0] gap_lo;
  logic [NumRegions:0][PageCntW-1:0] gap_hi;
  logic [NumRegions:0]               fits;

  assign gap_lo[0]          = '0;
  assign gap_hi[NumRegions] = PagesEnd;

  for (genvar k = 0; k < NumRegions; k++) begin : g_gap
    assign gap_lo[k+1] = table_q[k].last;
    assign gap_hi[k]   = table_q[k].base;
  end

  for (genvar k = 0; k <= NumRegions; k++) begin : g_fits
    assign fits[k] = ((gap_hi[k] - gap_lo[k]) >= cur_need_q);
  end

  // first fit
  logic            pick_found;
  logic [GapW-1:0] pick_pos;

  always_comb begin
    pick_found = 1'b0;
    pick_pos   = '0;
    for (int k = NumRegions; k >= 0; k--) begin
      if (fits_q[k]) begin
        pick_found = 1'b1;
        pick_pos   = GapW'(k);
      end
    end
  end

  // ===========================================================================
  // Queue choice, with the starvation freeze
  // ===========================================================================

  logic [NumQueues-1:0][WordW-1:0] wait_q;
  logic [NumQueues-1:0]            waited_q;
  logic                            frozen_q;
  logic [QueueW-1:0]               owner_q;
  logic [QueueW-1:0]               rr_q;
  logic [NumQueues-1:0]            over;
  logic                            over_any;
  logic [QueueW-1:0]               over_queue;
  logic [NumQueues-1:0]            req;
  logic                            req_any;
  logic [QueueW-1:0]               req_queue;
  logic                            free_any;
  logic [JobW-1:0]                 free_job;

  always_comb begin
    over_any   = 1'b0;
    over_queue = '0;
    for (int q = NumQueues - 1; q >= 0; q--) begin
      over[q] = cand_valid_i[q] && waited_q[q] && (wait_q[q] >= starve_limit_i);
      if (over[q]) begin
        over_any   = 1'b1;
        over_queue = QueueW'(q);
      end
    end
  end

  // once frozen only the starving queue is tried
  always_comb begin
    req = cand_valid_i;
    if (frozen_q) begin
      req = cand_valid_i & (NumQueues'(1) << owner_q);
    end
    req_any   = 1'b0;
    req_queue = '0;
    for (int i = 0; i < NumQueues; i++) begin
      logic [QueueW-1:0] q;
      q = rr_q + QueueW'(i);
      if (!req_any && req[q]) begin
        req_any   = 1'b1;
        req_queue = q;
      end
    end
  end

  always_comb begin
    free_any = 1'b0;
    free_job = '0;
    for (int j = NumJobs - 1; j >= 0; j--) begin
      if (free_pend_q[j]) begin
        free_any = 1'b1;
        free_job = JobW'(j);
      end
    end
  end

  // a start right after an admission would see the admitted job again
  logic start;
  logic do_free;

  assign do_free = (state_q == AlIdle) && free_any;
  assign start   = (state_q == AlIdle) && !free_any && req_any && !admit_q.valid;

  // ===========================================================================
  // Removal position of a freed region
  // ===========================================================================

  logic [NumRegions-1:0] del_hit;
  logic [NumRegions-1:0] del_at_or_above;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int k = 0; k < NumRegions; k++) begin
      del_hit[k]         = table_q[k].valid && (table_q[k].owner == free_job);
      seen               = seen || del_hit[k];
      del_at_or_above[k] = seen;
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  logic insert_ok;

  assign insert_ok = (state_q == AlInsert) && found_q && cand_valid_i[cur_queue_q] &&
                     (cand_job_i[cur_queue_q] == cur_job_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= AlIdle;
      cur_queue_q <= '0;
      cur_job_q   <= '0;
      cur_need_q  <= '0;
      fits_q      <= '0;
      found_q     <= 1'b0;
      pos_q       <= '0;
      pos_base_q  <= '0;
      admit_q     <= '0;
      rr_q        <= '0;
    end else begin
      admit_q.valid <= 1'b0;
      unique case (state_q)
        AlIdle: begin
          if (start) begin
            state_q     <= AlGap;
            cur_queue_q <= req_queue;
            cur_job_q   <= cand_job_i[req_queue];
            cur_need_q  <= cand_pages_i[req_queue];
            rr_q        <= req_queue + 1'b1;
          end
        end
        AlGap: begin
          fits_q  <= fits;
          state_q <= AlPick;
        end
        AlPick: begin
          found_q    <= pick_found;
          pos_q      <= pick_pos;
          pos_base_q <= gap_lo[pick_pos];
          state_q    <= AlInsert;
        end
        AlInsert: begin
          if (insert_ok) begin
            admit_q.valid <= 1'b1;
            admit_q.job   <= cur_job_q;
            admit_q.base  <= PageW'(pos_base_q);
          end
          state_q <= AlIdle;
        end
      endcase
    end
  end

  assign admit_o = admit_q;

  // ===========================================================================
  // Table updates
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q     <= {NumRegions{RegionNone}};
      owned_q     <= '0;
      free_pend_q <= '0;
    end else begin
      // insert at the first fitting gap, shifting the rest up
      if (insert_ok) begin
        for (int k = 1; k < NumRegions; k++) begin
          if (GapW'(k) > pos_q) begin
            table_q[k] <= table_q[k-1];
          end
        end
        for (int k = 0; k < NumRegions; k++) begin
          if (GapW'(k) == pos_q) begin
            table_q[k].valid <= 1'b1;
            table_q[k].owner <= cur_job_q;
            table_q[k].base  <= pos_base_q;
            table_q[k].last  <= pos_base_q + cur_need_q;
          end
        end
        owned_q[cur_job_q] <= 1'b1;
      end

      // remove the freed region, shifting the rest down
      if (do_free) begin
        for (int k = 0; k < NumRegions - 1; k++) begin
          if (del_at_or_above[k]) begin
            table_q[k] <= table_q[k+1];
          end
        end
        if (del_at_or_above[NumRegions-1]) begin
          table_q[NumRegions-1] <= RegionNone;
        end
        owned_q[free_job] <= 1'b0;
      end

      for (int j = 0; j < NumJobs; j++) begin
        free_pend_q[j] <= (free_pend_q[j] && !(do_free && (free_job == JobW'(j)))) || free_i[j];
      end
    end
  end

  assign owned_o = owned_q | free_pend_q;

  // ===========================================================================
  // Starvation
  // ===========================================================================

  logic attempt_failed;
  assign attempt_failed = (state_q == AlInsert) && !insert_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      waited_q <= '0;
      frozen_q <= 1'b0;
      owner_q  <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (!cand_valid_i[q] || (admit_q.valid && (cand_job_i[q] == admit_q.job))) begin
          wait_q[q]   <= '0;
          waited_q[q] <= 1'b0;
        end else if (waited_q[q] && (wait_q[q] != '1)) begin
          wait_q[q] <= wait_q[q] + 1'b1;
        end
      end
      if (attempt_failed && cand_valid_i[cur_queue_q]) begin
        waited_q[cur_queue_q] <= 1'b1;
      end

      if (frozen_q) begin
        if (!cand_valid_i[owner_q] || (admit_q.valid && (cand_job_i[owner_q] == admit_q.job))) begin
          frozen_q <= 1'b0;
        end
      end else if (over_any) begin
        frozen_q <= 1'b1;
        owner_q  <= over_queue;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar k = 1; k < NumRegions; k++) begin : g_sorted
    a_sorted: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (table_q[k].base >= table_q[k-1].last) && (!table_q[k].valid || table_q[k-1].valid));
  end

  a_in_space: assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_q[NumRegions-1].last <= PagesEnd);

  a_single_owner: assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_ok |-> !owned_q[cur_job_q]);

  a_free_owned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    do_free |-> $onehot(del_hit));

  a_last_slot_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_ok |-> !table_q[NumRegions-1].valid && (pos_q < GapW'(NumRegions)));

  a_need_nonzero: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == AlGap) |-> (cur_need_q != '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
