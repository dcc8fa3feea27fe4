// =============================================================================
// vz_spad_arb.sv : bank-set arbiter with least-recently-granted priority
// =============================================================================

module vz_spad_arb
  import vz_pkg::*;
#(
  parameter int unsigned NumClients = 2,

  localparam int unsigned RankW = (NumClients > 1) ? $clog2(NumClients) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                                block_i,
  input  logic [NumClients-1:0]               valid_i,
  input  logic [NumClients-1:0][NumBanks-1:0] en_i,
  output logic [NumClients-1:0]               gnt_o
);

  // ===========================================================================
  // Priority order
  // ===========================================================================

  // above_q[i][j] is set while client i ranks above client j. Granted clients
  // move below every client that was not granted, keeping their own order, so
  // a waiting client climbs at least one place in every cycle it loses.
  logic [NumClients-1:0][NumClients-1:0] above_q;
  logic [NumClients-1:0][NumClients-1:0] above_d;
  logic [NumClients-1:0][     RankW-1:0] rank;
  logic [NumClients-1:0][NumClients-1:0] at_pos;

  always_comb begin
    for (int i = 0; i < NumClients; i++) begin
      rank[i] = '0;
      for (int j = 0; j < NumClients; j++) begin
        if (j != i) begin
          rank[i] = rank[i] + RankW'(above_q[j][i]);
        end
      end
    end
  end

  // at_pos[p][i]: client i holds rank p
  always_comb begin
    for (int p = 0; p < NumClients; p++) begin
      for (int i = 0; i < NumClients; i++) begin
        at_pos[p][i] = (32'(rank[i]) == p);
      end
    end
  end

  // ===========================================================================
  // Pairwise bank overlap
  // ===========================================================================

  // All pairs reduce their 128-bit masks in parallel, so the grant chain below
  // only handles NumClients-wide vectors.
  logic [NumClients-1:0][NumClients-1:0] overlap;

  always_comb begin
    for (int i = 0; i < NumClients; i++) begin
      for (int j = 0; j < NumClients; j++) begin
        overlap[i][j] = (i != j) && |(en_i[i] & en_i[j]);
      end
    end
  end

  // ===========================================================================
  // Grant in rank order
  // ===========================================================================

  logic [NumClients-1:0]                 pos_valid;
  logic [NumClients-1:0][NumClients-1:0] pos_overlap;
  logic [NumClients-1:0]                 pos_gnt;

  // reorder into rank positions
  always_comb begin
    for (int p = 0; p < NumClients; p++) begin
      pos_valid[p] = |(at_pos[p] & valid_i) && !block_i;
      for (int q = 0; q < NumClients; q++) begin
        pos_overlap[p][q] = 1'b0;
        for (int i = 0; i < NumClients; i++) begin
          for (int j = 0; j < NumClients; j++) begin
            pos_overlap[p][q] |= at_pos[p][i] && at_pos[q][j] && overlap[i][j];
          end
        end
      end
    end
  end

  // a position wins unless a granted higher position shares a bank
  always_comb begin
    for (int p = 0; p < NumClients; p++) begin
      pos_gnt[p] = pos_valid[p];
      for (int q = 0; q < p; q++) begin
        if (pos_gnt[q] && pos_overlap[p][q]) begin
          pos_gnt[p] = 1'b0;
        end
      end
    end
  end

  // back to client order
  always_comb begin
    for (int i = 0; i < NumClients; i++) begin
      gnt_o[i] = 1'b0;
      for (int p = 0; p < NumClients; p++) begin
        gnt_o[i] |= at_pos[p][i] && pos_gnt[p];
      end
    end
  end

  // ===========================================================================
  // Priority update
  // ===========================================================================

  always_comb begin
    for (int i = 0; i < NumClients; i++) begin
      for (int j = 0; j < NumClients; j++) begin
        if (gnt_o[i] == gnt_o[j]) begin
          above_d[i][j] = above_q[i][j];
        end else begin
          above_d[i][j] = gnt_o[j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumClients; i++) begin
        for (int j = 0; j < NumClients; j++) begin
          above_q[i][j] <= (i < j);
        end
      end
    end else begin
      above_q <= above_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  for (genvar p = 0; p < NumClients; p++) begin : g_assert_pos
    a_rank_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(at_pos[p]));
  end

  for (genvar i = 0; i < NumClients; i++) begin : g_assert_client
    a_gnt_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o[i] |-> valid_i[i] && !block_i);

    for (genvar j = i + 1; j < NumClients; j++) begin : g_pair
      a_no_overlap :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(gnt_o[i] && gnt_o[j] && |(en_i[i] & en_i[j])));
    end
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
