// =============================================================================
// vz_store_rdsched.sv : scratchpad beat reads for the four ports
// =============================================================================

module vz_store_rdsched
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  // longest wait of a presented beat that the scratchpad allows
  parameter int unsigned XferWaitBound = SpadYieldAfter + 1
) (
  input  logic                                             clk_i,
  input  logic                                             rst_ni,

  // beat offers of the ports, one per group
  input  logic      [AxiPorts-1:0][SpadGroups-1:0]         rd_valid_i,
  input  st_rdreq_t [AxiPorts-1:0][SpadGroups-1:0]         rd_req_i,
  output logic      [AxiPorts-1:0][SpadGroups-1:0]         rd_take_o,

  // scratchpad read client, one grant per group
  output spad_rd_req_t                                     spad_rd_req_o,
  input  logic      [SpadGroups-1:0]                       spad_rd_gnt_i,
  input  logic                                             spad_rd_block_i,
  input  spad_rd_rsp_t                                     spad_rd_rsp_i,

  // beats read, by group
  output logic      [SpadGroups-1:0]                       land_valid_o,
  output st_rdtag_t [SpadGroups-1:0]                       land_tag_o,
  output logic      [SpadGroups-1:0][AxiDataW-1:0]         land_data_o,
  output logic      [SpadGroups-1:0]                       land_poison_o,

  // jobs with a beat waiting within the bound or granted in the cycle before
  output logic      [NumJobs-1:0]                          refused_o,
  output logic      [NumJobs-1:0]                          granted_o
);

  localparam int unsigned PortW = $clog2(AxiPorts);

  // ===========================================================================
  // Offer age
  // ===========================================================================

  // older_q[g][p][q] is set while the offer of port p in group g came before
  // that of port q. An offer that stays untaken keeps its age, so a port
  // waiting in a group is served before ports that offered there later.
  logic [SpadGroups-1:0][AxiPorts-1:0][AxiPorts-1:0] older_q;
  logic [SpadGroups-1:0][AxiPorts-1:0]               stay;
  logic [  AxiPorts-1:0][SpadGroups-1:0]             eldest;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      for (int p = 0; p < AxiPorts; p++) begin
        eldest[p][g] = rd_valid_i[p][g];
        for (int q = 0; q < AxiPorts; q++) begin
          if (rd_valid_i[q][g] && older_q[g][q][p]) begin
            eldest[p][g] = 1'b0;
          end
        end
      end
    end
  end

  // offers not taken this cycle
  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      for (int p = 0; p < AxiPorts; p++) begin
        stay[g][p] = rd_valid_i[p][g] && !rd_take_o[p][g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        for (int p = 0; p < AxiPorts; p++) begin
          for (int q = 0; q < AxiPorts; q++) begin
            older_q[g][p][q] <= (p != q) && stay[g][p] && (!stay[g][q] || older_q[g][p][q]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Beat per group
  // ===========================================================================

  // Every group presents one beat from a register. A group whose beat is
  // granted, or that has none, takes the oldest offer at once, so the grant
  // only gates the refill. Offers that came in the same cycle are taken in
  // rotating port order.
  logic      [SpadGroups-1:0]                slot_valid_q;
  st_rdtag_t [SpadGroups-1:0]                slot_tag_q;
  logic      [SpadGroups-1:0][SpadRowW-1:0]  slot_row_q;
  logic      [SpadGroups-1:0][JobW-1:0]      slot_job_q;
  logic      [SpadGroups-1:0][PortW-1:0]     rr_q;
  logic      [SpadGroups-1:0]                free;
  logic      [SpadGroups-1:0]                pick_any;
  logic      [SpadGroups-1:0][PortW-1:0]     pick;

  always_comb begin
    logic [PortW-1:0] p;
    for (int g = 0; g < SpadGroups; g++) begin
      free[g]     = !slot_valid_q[g] || spad_rd_gnt_i[g];
      pick_any[g] = 1'b0;
      pick[g]     = rr_q[g];
      for (int i = AxiPorts - 1; i >= 0; i--) begin
        p = rr_q[g] + PortW'(i);
        if (eldest[p][g]) begin
          pick_any[g] = 1'b1;
          pick[g]     = p;
        end
      end
    end
  end

  always_comb begin
    rd_take_o = '0;
    for (int g = 0; g < SpadGroups; g++) begin
      if (free[g] && pick_any[g]) begin
        rd_take_o[pick[g]][g] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      rr_q         <= '0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        if (free[g]) begin
          slot_valid_q[g] <= pick_any[g];
          if (pick_any[g]) begin
            rr_q[g] <= pick[g] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < SpadGroups; g++) begin
      if (free[g] && pick_any[g]) begin
        slot_tag_q[g] <= '{port: pick[g], slot: rd_req_i[pick[g]][g].slot};
        slot_row_q[g] <= rd_req_i[pick[g]][g].row;
        slot_job_q[g] <= rd_req_i[pick[g]][g].job;
      end
    end
  end

  always_comb begin
    spad_rd_req_o       = '0;
    spad_rd_req_o.valid = |slot_valid_q;
    for (int b = 0; b < NumBanks; b++) begin
      spad_rd_req_o.en[b]  = slot_valid_q[b/BeatWords];
      spad_rd_req_o.row[b] = slot_row_q[b/BeatWords];
    end
  end

  // ===========================================================================
  // Waits of the group beats
  // ===========================================================================

  // Each group counts the cycles in which its beat was refused and the side
  // was not blocked, as the scratchpad does, and clears on the grant. The
  // group is late once that count, this cycle included, passes the bound,
  // which only a scratchpad that breaks its bound allows.
  localparam int unsigned WaitW = $clog2(XferWaitBound + 2);

  logic [SpadGroups-1:0][WaitW-1:0] wait_q;
  logic [SpadGroups-1:0]            lost;
  logic [SpadGroups-1:0]            late;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      lost[g] = slot_valid_q[g] && !spad_rd_gnt_i[g] && !spad_rd_block_i;
      late[g] = (wait_q[g] > WaitW'(XferWaitBound)) ||
                ((wait_q[g] == WaitW'(XferWaitBound)) && lost[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        if (!slot_valid_q[g] || spad_rd_gnt_i[g]) begin
          wait_q[g] <= '0;
        end else if (lost[g] && (wait_q[g] != '1)) begin
          wait_q[g] <= wait_q[g] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Refused beats by job
  // ===========================================================================

  // A job waits on the scratchpad while a group presents a beat of it and is
  // refused, or a port offers a beat of it that the group does not take,
  // queued behind another port's beat. Neither counts once the group is
  // late, so a scratchpad that never grants lets the watchdog run out.
  // Registered to keep the grant off the watchdog path.
  logic [NumJobs-1:0] refused_d;
  logic [NumJobs-1:0] refused_q;

  always_comb begin
    refused_d = '0;
    for (int g = 0; g < SpadGroups; g++) begin
      if (!late[g]) begin
        if (slot_valid_q[g] && !spad_rd_gnt_i[g]) begin
          refused_d[slot_job_q[g]] = 1'b1;
        end
        for (int p = 0; p < AxiPorts; p++) begin
          if (rd_valid_i[p][g] && !rd_take_o[p][g]) begin
            refused_d[rd_req_i[p][g].job] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else begin
      refused_q <= refused_d;
    end
  end

  assign refused_o = refused_q;

  // ===========================================================================
  // Read latency
  // ===========================================================================

  logic      [SpadRdLatency-1:0][SpadGroups-1:0] tag_valid_q;
  st_rdtag_t [SpadGroups-1:0]                    tag_q [SpadRdLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q[0] <= spad_rd_gnt_i & slot_valid_q;
      for (int s = 1; s < SpadRdLatency; s++) begin
        tag_valid_q[s] <= tag_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= slot_tag_q;
    for (int s = 1; s < SpadRdLatency; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // ===========================================================================
  // Beats to the ports
  // ===========================================================================

  logic      [SpadGroups-1:0]               land_valid_q;
  st_rdtag_t [SpadGroups-1:0]               land_tag_q;
  logic      [SpadGroups-1:0][AxiDataW-1:0] land_data_q;
  logic      [SpadGroups-1:0]               land_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= '0;
    end else begin
      land_valid_q <= tag_valid_q[SpadRdLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < SpadGroups; g++) begin
      if (tag_valid_q[SpadRdLatency-1][g]) begin
        land_tag_q[g]    <= tag_q[SpadRdLatency-1][g];
        land_data_q[g]   <= spad_rd_rsp_i.data[g*BeatWords+:BeatWords];
        land_poison_q[g] <= |spad_rd_rsp_i.poison[g*BeatWords+:BeatWords];
      end
    end
  end

  assign land_valid_o  = land_valid_q;
  assign land_tag_o    = land_tag_q;
  assign land_data_o   = land_data_q;
  assign land_poison_o = land_poison_q;

  // ===========================================================================
  // Granted beats by job
  // ===========================================================================

  logic [NumJobs-1:0] granted_d;
  logic [NumJobs-1:0] granted_q;

  always_comb begin
    granted_d = '0;
    for (int g = 0; g < SpadGroups; g++) begin
      if (slot_valid_q[g] && spad_rd_gnt_i[g]) begin
        granted_d[slot_job_q[g]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      granted_q <= granted_d;
    end
  end

  assign granted_o = granted_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  // cycles each offer has waited, kept apart from the age matrix
  int unsigned offer_age_q[SpadGroups][AxiPorts];
  int unsigned age_max    [SpadGroups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_age_q <= '{default: '{default: 0}};
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        for (int p = 0; p < AxiPorts; p++) begin
          offer_age_q[g][p] <= stay[g][p] ? offer_age_q[g][p] + 1 : 0;
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      age_max[g] = 0;
      for (int p = 0; p < AxiPorts; p++) begin
        if (rd_valid_i[p][g] && offer_age_q[g][p] > age_max[g]) begin
          age_max[g] = offer_age_q[g][p];
        end
      end
    end
  end

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rd_valid_i, spad_rd_gnt_i, spad_rd_rsp_i.valid}));

  a_rsp_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_rsp_i.valid == (tag_valid_q[SpadRdLatency-1] != '0));

  a_gnt_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (spad_rd_gnt_i & ~slot_valid_q) == '0);

  a_take_offered: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_take_o & ~rd_valid_i) == '0);

  for (genvar g = 0; g < SpadGroups; g++) begin : g_group_check
    a_wait_presented: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wait_q[g] != '0) |-> slot_valid_q[g]);

    a_slot_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[g] && !spad_rd_gnt_i[g] |=>
        slot_valid_q[g] && $stable(slot_tag_q[g]) && $stable(slot_row_q[g]));

    for (genvar p = 0; p < AxiPorts; p++) begin : g_port_check
      a_take_oldest: assert property (@(posedge clk_i) disable iff (!rst_ni)
        rd_take_o[p][g] |-> offer_age_q[g][p] == age_max[g]);

      for (genvar q = p + 1; q < AxiPorts; q++) begin : g_pair_check
        a_age_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(older_q[g][p][q] && older_q[g][q][p]));
      end
    end
  end

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
