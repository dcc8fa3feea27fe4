// =============================================================================
// vz_spad_side.sv : one side's arbiter, compute first, transfer beats after
// =============================================================================

module vz_spad_side
  import vz_pkg::*;
#(
  parameter int unsigned NumClients = 2,

  localparam int unsigned LostW = $clog2(SpadYieldAfter + 1)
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
  output logic [SpadGroups-1:0]               xfer_gnt_o
);

  // ===========================================================================
  // Request shapes
  // ===========================================================================

  logic [NumClients-1:0][SpadGroups-1:0] used;
  logic [SpadGroups-1:0]                 xfer_group;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      for (int g = 0; g < SpadGroups; g++) begin
        used[c][g] = |en_i[c][g*BeatWords+:BeatWords];
      end
    end
    for (int g = 0; g < SpadGroups; g++) begin
      xfer_group[g] = xfer_valid_i && xfer_en_i[g*BeatWords];
    end
  end

  // ===========================================================================
  // Yield to aged beats
  // ===========================================================================

  // lost_q counts the unblocked cycles a presented beat has lost, whichever
  // compute clients held its group. At SpadYieldAfter every request that uses
  // the group is held back for a cycle, so the beat is granted in its next
  // unblocked cycle under any mix of clients. The NTT alone holds a group at
  // most four cycles, so beside transfers only it never yields.
  logic [SpadGroups-1:0][LostW-1:0] lost_q;
  logic [SpadGroups-1:0]            aged_q;
  logic [NumClients-1:0]            yield;
  logic [NumClients-1:0]            arb_valid;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      yield[c]     = |(used[c] & aged_q & xfer_group);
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
      end else if (!block_i) begin
        lost_d[g] = lost_q[g] + 1'b1;
      end else begin
        lost_d[g] = lost_q[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
      aged_q <= '0;
    end else begin
      lost_q <= lost_d;
      for (int g = 0; g < SpadGroups; g++) begin
        aged_q[g] <= (lost_d[g] == LostW'(SpadYieldAfter));
      end
    end
  end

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
    a_aged_granted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      aged_q[g] && xfer_group[g] && !block_i |-> xfer_gnt_o[g]);
  end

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

  // an ungranted request lost to a compute grant or yielded to an aged beat
  for (genvar c = 0; c < NumClients; c++) begin : g_assert_client
    a_lost_or_yield :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !block_i && !gnt_o[c] |-> overlapped[c] || yield[c]);
    a_cmp_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_wait_q[c] < NumClients + 2);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
