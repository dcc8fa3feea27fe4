// =============================================================================
// fv_spad_arb.sv : scratchpad side arbiter, compute first, transfer beats after
// =============================================================================

module fv_spad_arb
  import vz_pkg::*;
#(
  parameter int unsigned NumClients = 2,
  // a held compute request is granted within this many cycles that are
  // neither blocked nor yielded to a transfer beat
  parameter int unsigned Bound      = NumClients + 2,
  // cycles in a row that requests not filling the side may hold one group
  parameter int unsigned Hold       = 4,
  parameter int unsigned Cycles     = 20000
) (
`ifdef FORMAL
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                block_i,
  input logic [NumClients-1:0]               valid_i,
  input logic [NumClients-1:0][NumBanks-1:0] en_i,
  input logic                                xfer_valid_i,
  input logic [  NumBanks-1:0]               xfer_en_i
`endif
);

  localparam int unsigned XferBound = SpadYieldAfter + Hold;
  localparam int unsigned WaitW = $clog2(Bound + 1);
  localparam int unsigned LostW = $clog2(XferBound + 2);
  localparam int unsigned HoldW = $clog2(Hold + 2);
  localparam int unsigned TurnW = $clog2(SpadYieldTurns + 1);

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  logic                                clk_i;
  logic                                rst_ni;
  logic                                block_i;
  logic [NumClients-1:0]               valid_i;
  logic [NumClients-1:0][NumBanks-1:0] en_i;
  logic                                xfer_valid_i;
  logic [  NumBanks-1:0]               xfer_en_i;
  int                                  cycle;
  int                                  grants;
  int                                  conflicts;
  int                                  yields;
  int                                  beats;
  logic [NumClients-1:0]               gnt_seen;
  logic [SpadGroups-1:0]               xfer_seen;
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [NumClients-1:0] gnt;
  logic [SpadGroups-1:0] xfer_gnt;

  vz_spad_side #(
    .NumClients(NumClients)
  ) u_side (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .block_i     (block_i),
    .valid_i     (valid_i),
    .en_i        (en_i),
    .gnt_o       (gnt),
    .xfer_valid_i(xfer_valid_i),
    .xfer_en_i   (xfer_en_i),
    .xfer_gnt_o  (xfer_gnt)
  );

  // ===========================================================================
  // Request shapes and shared banks
  // ===========================================================================

  logic [SpadGroups-1:0]                 presented;
  logic [SpadGroups-1:0]                 whole;
  logic [NumClients-1:0]                 overlapped;
  logic [  NumBanks-1:0]                 granted_banks;
  logic                                  shared_bank;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      presented[g] = xfer_valid_i && xfer_en_i[g*BeatWords];
      whole[g]     = (xfer_en_i[g*BeatWords+:BeatWords] == '0) ||
                     (xfer_en_i[g*BeatWords+:BeatWords] == '1);
    end
    shared_bank   = 1'b0;
    granted_banks = '0;
    for (int i = 0; i < NumClients; i++) begin
      overlapped[i] = 1'b0;
      for (int j = 0; j < NumClients; j++) begin
        if (i != j && gnt[j] && |(en_i[i] & en_i[j])) begin
          overlapped[i] = 1'b1;
          if (gnt[i]) begin
            shared_bank = 1'b1;
          end
        end
      end
      if (gnt[i]) begin
        granted_banks |= en_i[i];
      end
    end
    for (int g = 0; g < SpadGroups; g++) begin
      if (xfer_gnt[g] && (granted_banks[g*BeatWords+:BeatWords] != '0)) begin
        shared_bank = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Wait counters
  // ===========================================================================

  // A transfer beat counts the unblocked cycles in a row it lost. After
  // SpadYieldAfter, requests that fill the side may be held back while it
  // waits and for SpadYieldTurns - 1 unblocked cycles after, and those cycles
  // do not count against a compute request. The environment keeps every group
  // out of the requests that do not fill the side at least one unblocked cycle
  // in Hold + 1. Both counts saturate one above their bound so a miss stays
  // seen.
  logic [NumClients-1:0]            full;
  logic [NumClients-1:0]            partial_uses;
  logic [SpadGroups-1:0]            partial_group;
  logic [NumClients-1:0]            waiting_q;
  logic [NumClients-1:0][WaitW-1:0] wait_q;
  logic [SpadGroups-1:0]            held_q;
  logic [SpadGroups-1:0][LostW-1:0] lost_q;
  logic [SpadGroups-1:0][HoldW-1:0] partial_run_q;
  logic [SpadGroups-1:0]            aged;
  logic [     TurnW-1:0]            recent_q;
  logic                             yield_allowed;
  logic [NumClients-1:0]            held_back;

  always_comb begin
    partial_group = '0;
    for (int c = 0; c < NumClients; c++) begin
      full[c] = (en_i[c] == '1);
      for (int g = 0; g < SpadGroups; g++) begin
        if (valid_i[c] && !full[c] && (en_i[c][g*BeatWords+:BeatWords] != '0)) begin
          partial_group[g] = 1'b1;
        end
      end
    end
    for (int g = 0; g < SpadGroups; g++) begin
      aged[g] = presented[g] && (lost_q[g] >= LostW'(SpadYieldAfter));
    end
    yield_allowed = !block_i && (presented != '0) && ((aged != '0) || (recent_q != '0));
    for (int c = 0; c < NumClients; c++) begin
      held_back[c] = yield_allowed && full[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q     <= '0;
      wait_q        <= '0;
      held_q        <= '0;
      lost_q        <= '0;
      partial_run_q <= '0;
      recent_q      <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        waiting_q[c] <= valid_i[c] && !gnt[c];
        if (!valid_i[c] || gnt[c]) begin
          wait_q[c] <= '0;
        end else if (!block_i && !held_back[c] && (wait_q[c] != WaitW'(Bound))) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
      for (int g = 0; g < SpadGroups; g++) begin
        held_q[g] <= presented[g] && !xfer_gnt[g];
        if (!presented[g] || xfer_gnt[g]) begin
          lost_q[g] <= '0;
        end else if (!block_i && (lost_q[g] != LostW'(XferBound + 1))) begin
          lost_q[g] <= lost_q[g] + 1'b1;
        end
        if (!block_i) begin
          if (!partial_group[g]) begin
            partial_run_q[g] <= '0;
          end else if (partial_run_q[g] != HoldW'(Hold + 1)) begin
            partial_run_q[g] <= partial_run_q[g] + 1'b1;
          end
        end
      end
      if (!block_i) begin
        if (aged != '0) begin
          recent_q <= TurnW'(SpadYieldTurns - 1);
        end else if (recent_q != '0) begin
          recent_q <= recent_q - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Simulation stimulus
  // ===========================================================================

`ifndef FORMAL
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // Compute requests fill the side one time in six, else take a few banks
  // in two groups so that they collide often, keeping off a group that
  // requests not filling the side have held Hold cycles in a row. An
  // ungranted request stays valid and may change its banks. Transfer beats
  // are held until granted.
  initial begin
    logic [SpadGroups-1:0] closed;
    rst_ni       = 1'b0;
    block_i      = 1'b0;
    valid_i      = '0;
    en_i         = '0;
    xfer_valid_i = 1'b0;
    xfer_en_i    = '0;
    grants       = 0;
    conflicts    = 0;
    yields       = 0;
    beats        = 0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni  = (cycle >= 2) && ($urandom_range(999) != 0);
      block_i = ($urandom_range(15) == 0);
      for (int g = 0; g < SpadGroups; g++) begin
        closed[g] = !block_i && (partial_run_q[g] >= HoldW'(Hold));
      end
      for (int c = 0; c < NumClients; c++) begin
        if (!valid_i[c] || gnt_seen[c] || !rst_ni) begin
          valid_i[c] = rst_ni && ($urandom_range(99) < 70);
        end
        if ($urandom_range(3) == 0 || !valid_i[c]) begin
          if ($urandom_range(5) == 0) begin
            en_i[c] = '1;
          end else begin
            en_i[c] = '0;
            for (int b = 0; b < 3; b++) begin
              en_i[c][BeatWords*$urandom_range(1)+$urandom_range(BeatWords-1)] = 1'b1;
            end
          end
        end
        if (en_i[c] != '1) begin
          for (int g = 0; g < SpadGroups; g++) begin
            if (closed[g]) begin
              en_i[c][g*BeatWords+:BeatWords] = '0;
            end
          end
          for (int g = SpadGroups - 1; g >= 0; g--) begin
            if (en_i[c] == '0 && !closed[g]) begin
              en_i[c][g*BeatWords] = 1'b1;
            end
          end
        end
      end
      for (int g = 0; g < SpadGroups; g++) begin
        if (!rst_ni || xfer_seen[g] || !xfer_en_i[g*BeatWords]) begin
          xfer_en_i[g*BeatWords+:BeatWords] = (rst_ni && $urandom_range(99) < 40) ? '1 : '0;
        end
      end
      xfer_valid_i = (xfer_en_i != '0);
    end
    if (grants == 0 || conflicts == 0 || yields == 0 || beats == 0) begin
      $fatal(1, "fv_spad_arb: no grant, conflict, yield or transfer beat seen");
    end
    $display("fv_spad_arb NumClients=%0d: %0d cycles, %0d grants, %0d conflicts, %0d yields, %0d beats",
             NumClients, Cycles, grants, conflicts, yields, beats);
    $finish;
  end

  // the grants of the cycle just ended, before the priority update
  always @(posedge clk_i) begin
    gnt_seen  <= gnt;
    xfer_seen <= xfer_gnt;
    if (rst_ni) begin
      grants <= grants + $countones(gnt);
      beats  <= beats + $countones(xfer_gnt);
      if ((valid_i & ~gnt) != '0 && gnt != '0) begin
        conflicts <= conflicts + 1;
      end
      for (int c = 0; c < NumClients; c++) begin
        if (u_side.yield[c] && !block_i) begin
          yields <= yields + 1;
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // verilog_format: off
`ifdef FORMAL
  // every trace starts in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      f_start_reset: assume (!rst_ni);
    end
  end

  // an ungranted request stays valid, its banks may change; a transfer beat
  // covers whole groups and stays until granted
  f_hold: assume property (@(posedge clk_i) !rst_ni || ((waiting_q & ~valid_i) == '0));
  f_whole: assume property (@(posedge clk_i) !rst_ni || !xfer_valid_i || (whole == '1));
  f_beat_held: assume property (@(posedge clk_i) !rst_ni || ((held_q & ~presented) == '0));
  for (genvar g = 0; g < SpadGroups; g++) begin : g_env
    f_partial_run: assume property (@(posedge clk_i)
      !rst_ni || block_i || !partial_group[g] || (partial_run_q[g] < HoldW'(Hold)));
  end

  f_exclusive: assert property (@(posedge clk_i) !rst_ni || !shared_bank);
  f_gnt_valid: assert property (@(posedge clk_i) !rst_ni || ((gnt & ~valid_i) == '0));
  f_beat_valid: assert property (@(posedge clk_i) !rst_ni || ((xfer_gnt & ~presented) == '0));
  f_gnt_block: assert property (@(posedge clk_i)
    !rst_ni || !block_i || ((gnt == '0) && (xfer_gnt == '0)));

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    f_wait_bound: assert property (@(posedge clk_i) !rst_ni || (wait_q[c] < WaitW'(Bound)));
    f_lost_or_yield: assert property (@(posedge clk_i)
      !rst_ni || !valid_i[c] || block_i || gnt[c] || overlapped[c] || held_back[c]);
    f_partial_kept: assert property (@(posedge clk_i)
      !rst_ni || !valid_i[c] || full[c] || block_i || gnt[c] || overlapped[c]);
    c_wait_long: cover property (@(posedge clk_i)
      rst_ni && gnt[c] && (wait_q[c] == WaitW'(NumClients - 1)));
  end

  for (genvar g = 0; g < SpadGroups; g++) begin : g_group
    f_xfer_wait: assert property (@(posedge clk_i)
      !rst_ni || (lost_q[g] <= LostW'(XferBound)));
    c_wait_past_turns: cover property (@(posedge clk_i)
      rst_ni && xfer_gnt[g] && (lost_q[g] > LostW'(SpadYieldAfter)));
  end

  c_yield: cover property (@(posedge clk_i)
    rst_ni && valid_i[0] && full[0] && !gnt[0] && !block_i && (xfer_gnt == '1));
  c_all: cover property (@(posedge clk_i) rst_ni && (gnt == '1));
`else
  a_exclusive: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !shared_bank);

  a_gnt_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt & ~valid_i) == '0);

  a_beat_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (xfer_gnt & ~presented) == '0);

  a_gnt_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_i |-> gnt == '0 && xfer_gnt == '0);

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    a_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !gnt[c] |=> valid_i[c]);

    a_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q[c] < WaitW'(Bound));

    a_lost_or_yield: assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !block_i && !gnt[c] |-> overlapped[c] || held_back[c]);

    a_partial_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !full[c] && !block_i && !gnt[c] |-> overlapped[c]);
  end

  for (genvar g = 0; g < SpadGroups; g++) begin : g_group
    a_xfer_wait: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lost_q[g] <= LostW'(XferBound));

    a_partial_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
      partial_run_q[g] <= HoldW'(Hold));
  end
`endif
  // verilog_format: on

endmodule
