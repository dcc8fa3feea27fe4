// =============================================================================
// vz_spad_scrub.sv : scratchpad scrubber with guarded write-back
// =============================================================================

module vz_spad_scrub
  import vz_pkg::*;
#(
  parameter int unsigned AddrW = 15
) (
  input logic clk_i,
  input logic rst_ni,

  input logic        enable_i,
  input logic [23:0] interval_i,
  input logic        clear_done_i,

  // read slot
  input  logic             client_rd_i,
  output logic             rd_go_o,
  output logic             rd_force_o,
  output logic [AddrW-1:0] row_o,

  // decoded row, SpadRdLatency cycles after rd_go_o
  input logic                           rsp_valid_i,
  input logic [NumBanks-1:0]            rsp_single_i,
  input logic [NumBanks-1:0]            rsp_double_i,
  input logic [NumBanks-1:0][WordW-1:0] rsp_data_i,

  // write-back
  input  logic [NumBanks-1:0]            wr_hit_i,
  output logic                           wr_req_o,
  output logic [NumBanks-1:0]            wr_en_o,
  output logic [NumBanks-1:0][WordW-1:0] wr_data_o,
  input  logic                           wr_gnt_i,

  output err_event_t err_event_o
);

  localparam int unsigned IntervalW = 24;
  localparam int unsigned GroupW = 8;
  localparam int unsigned GroupBitW = $clog2(GroupW);
  localparam int unsigned NumGroups = NumBanks / GroupW;
  localparam int unsigned GroupIdxW = $clog2(NumGroups);

  // ===========================================================================
  // Slot timing
  // ===========================================================================

  logic [IntervalW-1:0] since_q;
  logic                 inflight_q;
  logic [ NumBanks-1:0] pending_q;
  logic [ NumBanks-1:0] ded_q;
  logic                 ready;
  logic                 force_slot;

  // one row at a time, so the dirty tracking below covers a single row
  assign ready = enable_i && clear_done_i && !inflight_q && (pending_q == '0) && (ded_q == '0);

  assign force_slot = (interval_i != '0) && (since_q >= interval_i);
  assign rd_force_o = ready && force_slot;
  assign rd_go_o    = ready && (force_slot || !client_rd_i);

  // cycles since the last scrub read, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
    end else if (rd_go_o) begin
      since_q <= IntervalW'(1);
    end else if (since_q != '1) begin
      since_q <= since_q + IntervalW'(1);
    end
  end

  // ===========================================================================
  // Row pointer and read in flight
  // ===========================================================================

  // The pointer advances with the read grant and then holds the row being
  // scrubbed until the next read, which the bank slices rely on. It resets to
  // the last row, so the first read after reset takes row 0.
  logic [AddrW-1:0] row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q      <= '1;
      inflight_q <= 1'b0;
    end else if (rd_go_o) begin
      row_q      <= row_q + AddrW'(1);
      inflight_q <= 1'b1;
    end else if (rsp_valid_i) begin
      inflight_q <= 1'b0;
    end
  end

  assign row_o = row_q;

  // ===========================================================================
  // Write-back
  // ===========================================================================

  // A bank is dirty once a client write to the scrub row reaches the RAM in or
  // after the cycle of the scrub read, and its corrected word is then dropped.
  logic [NumBanks-1:0]            dirty_q;
  logic [NumBanks-1:0][WordW-1:0] corr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_q   <= '0;
      pending_q <= '0;
    end else begin
      if (rd_go_o) begin
        dirty_q <= '0;
      end else begin
        dirty_q <= dirty_q | wr_hit_i;
      end

      if (rsp_valid_i) begin
        pending_q <= rsp_single_i & ~dirty_q & ~wr_hit_i;
      end else if (wr_gnt_i) begin
        pending_q <= '0;
      end else begin
        pending_q <= pending_q & ~wr_hit_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < NumBanks; b++) begin
      if (rsp_valid_i && rsp_single_i[b]) begin
        corr_data_q[b] <= rsp_data_i[b];
      end
    end
  end

  assign wr_en_o   = pending_q & ~wr_hit_i;
  assign wr_req_o  = (wr_en_o != '0);
  assign wr_data_o = corr_data_q;

  // ===========================================================================
  // Double error report
  // ===========================================================================

  logic [NumGroups-1:0]                group_any;
  logic [NumGroups-1:0][GroupBitW-1:0] group_low;
  logic [GroupIdxW-1:0]                first_group;
  logic [    BankW-1:0]                first_bank;

  // lowest flagged bank, in two short priority levels
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      group_any[g] = (ded_q[g*GroupW+:GroupW] != '0);
      group_low[g] = '0;
      for (int k = GroupW - 1; k >= 0; k--) begin
        if (ded_q[g*GroupW+k]) begin
          group_low[g] = GroupBitW'(k);
        end
      end
    end
    first_group = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        first_group = GroupIdxW'(g);
      end
    end
    first_bank = {first_group, group_low[first_group]};
  end

  err_event_t err_event_d;
  err_event_t err_event_q;

  // no job owns a scrub error, so only cause and word address are set
  always_comb begin
    err_event_d        = '0;
    err_event_d.valid  = (ded_q != '0);
    err_event_d.cause  = CauseScrubDed;
    err_event_d.detail = 64'({SpadRowW'(row_q), first_bank});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ded_q       <= '0;
      err_event_q <= '0;
    end else begin
      if (rsp_valid_i) begin
        ded_q <= rsp_double_i;
      end else if (ded_q != '0) begin
        ded_q[first_bank] <= 1'b0;
      end
      err_event_q <= err_event_d;
    end
  end

  assign err_event_o = err_event_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> inflight_q);
  a_go_one_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_go_o |-> !inflight_q && (pending_q == '0) && (ded_q == '0));
  a_wr_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_gnt_i |-> wr_req_o);
  a_force_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_force_o |-> rd_go_o);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
