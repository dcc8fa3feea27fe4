// =============================================================================
// vz_spad_side.sv : one side's arbiter, compute first, transfer beats after
// =============================================================================

module vz_spad_side
  import vz_pkg::*;
#(
  parameter int unsigned NumClients = 2,

  localparam int unsigned LostW  = $clog2(SpadYieldAfter + 1),
  localparam int unsigned TurnW  = $clog2(SpadYieldTurns + 1),
  localparam int unsigned ShareW = SpadShareW
) (
  input logic clk_i,
  input logic rst_ni,

  input logic block_i,

  // compute clients, whole requests
  input  logic [NumClients-1:0]               valid_i,
  input  logic [NumClients-1:0][NumBanks-1:0] en_i,
  output logic [NumClients-1:0]               gnt_o,

  // transfer client, one 16-bank beat per group
  input  logic                                xfer_valid_i,
  input  logic [  NumBanks-1:0]               xfer_en_i,
  output logic [SpadGroups-1:0]               xfer_gnt_o,

  // a yield closed, with the beats it gave the transfer client
  output logic                                yield_done_o,
  output logic [    ShareW-1:0]               yield_beats_o
);

  // ===========================================================================
  // Request shapes
  // ===========================================================================

  logic [NumClients-1:0][SpadGroups-1:0] used;
  logic [NumClients-1:0]                 full;
  logic [SpadGroups-1:0]                 xfer_group;
  logic                                  presentable;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      full[c] = (en_i[c] == '1);
      for (int g = 0; g < SpadGroups; g++) begin
        used[c][g] = |en_i[c][g*BeatWords+:BeatWords];
      end
    end
    for (int g = 0; g < SpadGroups; g++) begin
      xfer_group[g] = xfer_valid_i && xfer_en_i[g*BeatWords];
    end
    presentable = (xfer_group != '0);
  end

  // ===========================================================================
  // Yield to transfer beats
  // ===========================================================================

  // A yield opens when a beat has lost SpadYieldAfter unblocked cycles in a
  // row. It holds back every request that fills the side and every other
  // request that uses an aged group, so each aged beat is granted in the
  // first yielded cycle. It closes once the transfer client has taken
  // SpadYieldBeats beats, has no beat left, or has had SpadYieldTurns cycles.
  // One unyielded cycle follows every yield that closed while beats remained,
  // so no request is held back for more than SpadYieldTurns cycles in a row.
  logic [SpadGroups-1:0][LostW-1:0] lost_q;
  logic [SpadGroups-1:0]            aged;
  logic                             open_q;
  logic                             rest_q;
  logic [     TurnW-1:0]            turns_q;
  logic [    ShareW-1:0]            share_q;
  logic                             yielded;
  logic [NumClients-1:0]            yield;
  logic [NumClients-1:0]            arb_valid;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      aged[g] = xfer_group[g] && (lost_q[g] == LostW'(SpadYieldAfter));
    end
    yielded = !block_i && !rest_q && presentable && (open_q || (aged != '0));
    for (int c = 0; c < NumClients; c++) begin
      yield[c]     = yielded && valid_i[c] && (full[c] || ((used[c] & aged) != '0));
      arb_valid[c] = valid_i[c] && !yield[c];
    end
  end

  vz_spad_arb #(
    .NumClients(NumClients)
  ) u_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .block_i(block_i),
    .valid_i(arb_valid),
    .en_i   (en_i),
    .gnt_o  (gnt_o)
  );

  // ===========================================================================
  // Transfer beats in the groups left free
  // ===========================================================================

  logic [SpadGroups-1:0] taken;

  always_comb begin
    taken = '0;
    for (int c = 0; c < NumClients; c++) begin
      if (gnt_o[c]) begin
        taken |= used[c];
      end
    end
  end

  assign xfer_gnt_o = block_i ? '0 : (xfer_group & ~taken);

  // ===========================================================================
  // Lost cycles per group
  // ===========================================================================

  logic [SpadGroups-1:0][LostW-1:0] lost_d;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      if (!xfer_group[g] || xfer_gnt_o[g]) begin
        lost_d[g] = '0;
      end else if (!block_i && (lost_q[g] != LostW'(SpadYieldAfter))) begin
        lost_d[g] = lost_q[g] + 1'b1;
      end else begin
        lost_d[g] = lost_q[g];
      end
    end
  end

  // ===========================================================================
  // Yield window
  // ===========================================================================

  logic [ShareW-1:0] share_d;
  logic [ TurnW-1:0] turns_d;
  logic              open_d;
  logic              rest_d;

  always_comb begin
    share_d   = open_q ? share_q : '0;
    turns_d   = open_q ? turns_q : '0;
    open_d    = open_q;
    rest_d    = rest_q && block_i;
    if (yielded) begin
      share_d = share_d + ShareW'($countones(xfer_gnt_o));
      turns_d = turns_d + 1'b1;
      open_d  = (share_d < ShareW'(SpadYieldBeats)) && (turns_d < TurnW'(SpadYieldTurns));
      rest_d  = !open_d;
    end else if (!block_i) begin
      open_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q  <= '0;
      open_q  <= 1'b0;
      rest_q  <= 1'b0;
      turns_q <= '0;
      share_q <= '0;
    end else begin
      lost_q  <= lost_d;
      open_q  <= open_d;
      rest_q  <= rest_d;
      turns_q <= turns_d;
      share_q <= share_d;
    end
  end

  assign yield_done_o  = (open_q || yielded) && !open_d && !block_i;
  assign yield_beats_o = share_d;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  logic [NumClients-1:0] overlapped;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      overlapped[c] = 1'b0;
      for (int o = 0; o < NumClients; o++) begin
        if (o != c && gnt_o[o] && |(en_i[o] & en_i[c])) begin
          overlapped[c] = 1'b1;
        end
      end
    end
  end

  for (genvar g = 0; g < SpadGroups; g++) begin : g_assert_group
    a_beat_whole :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      xfer_valid_i |-> (xfer_en_i[g*BeatWords+:BeatWords] == '0) ||
                       (xfer_en_i[g*BeatWords+:BeatWords] == '1));
    a_beat_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) xfer_gnt_o[g] |-> !taken[g]);
  end

  // a yielded cycle grants no request that fills the side, and every aged beat
  a_yield_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) yielded |-> (gnt_o & full) == '0);
  a_yield_aged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) yielded |-> (aged & ~xfer_gnt_o) == '0);
  a_yield_turns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> turns_q < TurnW'(SpadYieldTurns));
  a_yield_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rest_q |-> !yielded);

  // yielded cycles in a row, blocked cycles left out
  int unsigned yield_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_run_q <= 0;
    end else if (yielded) begin
      yield_run_q <= yield_run_q + 1;
    end else if (!block_i) begin
      yield_run_q <= 0;
    end
  end

  a_yield_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) yield_run_q <= SpadYieldTurns);

  // compute waits count neither blocked cycles nor yields
  int unsigned cmp_wait_q[NumClients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_wait_q <= '{default: 0};
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (!valid_i[c] || gnt_o[c]) begin
          cmp_wait_q[c] <= 0;
        end else if (!block_i && !yield[c]) begin
          cmp_wait_q[c] <= cmp_wait_q[c] + 1;
        end
      end
    end
  end

  // an ungranted request lost to a compute grant or was held back for a beat
  for (genvar c = 0; c < NumClients; c++) begin : g_assert_client
    a_lost_or_yield :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !block_i && !gnt_o[c] |-> overlapped[c] || yield[c]);
    a_partial_aged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      yield[c] && !full[c] |-> (used[c] & aged) != '0);
    a_cmp_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_wait_q[c] < NumClients + 2);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
