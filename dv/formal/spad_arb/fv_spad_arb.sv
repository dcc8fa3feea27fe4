// =============================================================================
// fv_spad_arb.sv : scratchpad side arbiter, compute first, transfer beats after
// =============================================================================

module fv_spad_arb
  import vz_pkg::*;
#(
  parameter int unsigned NumClients = 2,
  // a held compute request is granted within this many unblocked cycles in
  // which it is not held back for a transfer beat
  parameter int unsigned Bound      = NumClients + 2,
  // a presented transfer beat is granted within this many unblocked cycles
  parameter int unsigned XferBound  = SpadYieldAfter + 1,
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

  localparam int unsigned WaitW  = $clog2(Bound + 1);
  localparam int unsigned RunW   = $clog2(SpadYieldTurns + 2);
  localparam int unsigned LongW  = $clog2(XferBound + 2);
  localparam int unsigned ShareW = SpadShareW;
  localparam int unsigned BeatsW = $clog2(SpadYieldBeats + SpadGroups * SpadYieldTurns + 1);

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
  int                                  withheld;
  int                                  beats;
  logic [NumClients-1:0]               gnt_seen;
  logic [SpadGroups-1:0]               xfer_seen;
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [NumClients-1:0] gnt;
  logic [SpadGroups-1:0] xfer_gnt;
  logic                  yield_done;
  logic [    ShareW-1:0] yield_beats;

  vz_spad_side #(
    .NumClients(NumClients)
  ) u_side (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .block_i      (block_i),
    .valid_i      (valid_i),
    .en_i         (en_i),
    .gnt_o        (gnt),
    .xfer_valid_i (xfer_valid_i),
    .xfer_en_i    (xfer_en_i),
    .xfer_gnt_o   (xfer_gnt),
    .yield_done_o (yield_done),
    .yield_beats_o(yield_beats)
  );

  // ===========================================================================
  // Request shapes and shared banks
  // ===========================================================================

  // A request is held back when it is valid, unblocked and refused although
  // no granted request shares a bank with it. The side's own yield flag marks
  // the cycles that do not count against a request that fills the side or
  // uses a group whose beat has lost seven cycles.
  logic [SpadGroups-1:0] presented;
  logic [SpadGroups-1:0] whole;
  logic [SpadGroups-1:0] aged;
  logic [NumClients-1:0] full;
  logic [NumClients-1:0] on_aged;
  logic [NumClients-1:0] overlapped;
  logic [NumClients-1:0] held_back;
  logic [  NumBanks-1:0] granted_banks;
  logic                  shared_bank;
  logic                  yielded;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      presented[g] = xfer_valid_i && xfer_en_i[g*BeatWords];
      whole[g]     = (xfer_en_i[g*BeatWords+:BeatWords] == '0) ||
                     (xfer_en_i[g*BeatWords+:BeatWords] == '1);
    end
    shared_bank   = 1'b0;
    granted_banks = '0;
    for (int i = 0; i < NumClients; i++) begin
      full[i]       = (en_i[i] == '1);
      on_aged[i]    = 1'b0;
      overlapped[i] = 1'b0;
      for (int g = 0; g < SpadGroups; g++) begin
        if (aged[g] && (en_i[i][g*BeatWords+:BeatWords] != '0)) begin
          on_aged[i] = 1'b1;
        end
      end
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
      held_back[i] = rst_ni && valid_i[i] && !block_i && !gnt[i] && !overlapped[i];
    end
    yielded = u_side.yielded;
    for (int g = 0; g < SpadGroups; g++) begin
      if (xfer_gnt[g] && (granted_banks[g*BeatWords+:BeatWords] != '0)) begin
        shared_bank = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Wait counters
  // ===========================================================================

  // A compute request counts the unblocked cycles it waits, other than yielded
  // cycles in which it fills the side or uses an aged group. The yielded
  // cycles in a row and the beats granted in them are counted apart, blocked
  // cycles left out. A transfer beat counts every unblocked cycle it loses
  // until its grant. All counts saturate one above their bound so a miss
  // stays seen.
  logic [NumClients-1:0]            waiting_q;
  logic [NumClients-1:0][WaitW-1:0] wait_q;
  logic [     RunW-1:0]             run_q;
  logic [   BeatsW-1:0]             run_beats_q;
  logic [SpadGroups-1:0]            held_q;
  logic [SpadGroups-1:0][LongW-1:0] long_q;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      aged[g] = presented[g] && (long_q[g] >= LongW'(SpadYieldAfter));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q   <= '0;
      wait_q      <= '0;
      run_q       <= '0;
      run_beats_q <= '0;
      held_q      <= '0;
      long_q      <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        waiting_q[c] <= valid_i[c] && !gnt[c];
        if (!valid_i[c] || gnt[c]) begin
          wait_q[c] <= '0;
        end else if (!block_i && !(yielded && (full[c] || on_aged[c])) &&
                     (wait_q[c] != WaitW'(Bound))) begin
          wait_q[c] <= wait_q[c] + 1'b1;
        end
      end
      if (!block_i) begin
        if (!yielded) begin
          run_q       <= '0;
          run_beats_q <= '0;
        end else begin
          if (run_q != RunW'(SpadYieldTurns + 1)) begin
            run_q <= run_q + 1'b1;
          end
          if (run_beats_q < BeatsW'(SpadYieldBeats)) begin
            run_beats_q <= run_beats_q + BeatsW'($countones(xfer_gnt));
          end
        end
      end
      for (int g = 0; g < SpadGroups; g++) begin
        held_q[g] <= presented[g] && !xfer_gnt[g];
        if (!presented[g] || xfer_gnt[g]) begin
          long_q[g] <= '0;
        end else if (!block_i && (long_q[g] != LongW'(XferBound + 1))) begin
          long_q[g] <= long_q[g] + 1'b1;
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
  // in two groups so that they collide often. An ungranted request stays
  // valid and may change its banks. Transfer beats are held until granted.
  initial begin
    rst_ni       = 1'b0;
    block_i      = 1'b0;
    valid_i      = '0;
    en_i         = '0;
    xfer_valid_i = 1'b0;
    xfer_en_i    = '0;
    grants       = 0;
    conflicts    = 0;
    withheld     = 0;
    beats        = 0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni  = (cycle >= 2) && ($urandom_range(999) != 0);
      block_i = ($urandom_range(15) == 0);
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
      end
      for (int g = 0; g < SpadGroups; g++) begin
        if (!rst_ni || xfer_seen[g] || !xfer_en_i[g*BeatWords]) begin
          xfer_en_i[g*BeatWords+:BeatWords] = (rst_ni && $urandom_range(99) < 40) ? '1 : '0;
        end
      end
      xfer_valid_i = (xfer_en_i != '0);
    end
    if (grants == 0 || conflicts == 0 || withheld == 0 || beats == 0) begin
      $fatal(1, "fv_spad_arb: no grant, conflict, held-back request or transfer beat seen");
    end
    $display("fv_spad_arb NumClients=%0d: %0d cycles, %0d grants, %0d conflicts, %0d held back, %0d beats",
             NumClients, Cycles, grants, conflicts, withheld, beats);
    $finish;
  end

  // the grants of the cycle just ended, before the priority update
  always @(posedge clk_i) begin
    gnt_seen  <= gnt;
    xfer_seen <= xfer_gnt;
    if (rst_ni) begin
      grants   <= grants + $countones(gnt);
      beats    <= beats + $countones(xfer_gnt);
      withheld <= withheld + $countones(held_back);
      if ((valid_i & ~gnt) != '0 && gnt != '0) begin
        conflicts <= conflicts + 1;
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

  f_exclusive: assert property (@(posedge clk_i) !rst_ni || !shared_bank);
  f_gnt_valid: assert property (@(posedge clk_i) !rst_ni || ((gnt & ~valid_i) == '0));
  f_beat_valid: assert property (@(posedge clk_i) !rst_ni || ((xfer_gnt & ~presented) == '0));
  f_gnt_block: assert property (@(posedge clk_i)
    !rst_ni || !block_i || ((gnt == '0) && (xfer_gnt == '0)));
  f_held_run: assert property (@(posedge clk_i) !rst_ni || (run_q <= RunW'(SpadYieldTurns)));

  // a yield that ended early had its share or nothing left to give
  f_yield_share: assert property (@(posedge clk_i)
    !rst_ni || block_i || yielded || (run_q == '0) || (run_q >= RunW'(SpadYieldTurns)) ||
    (run_beats_q >= BeatsW'(SpadYieldBeats)) || (presented == '0));

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    f_wait_bound: assert property (@(posedge clk_i) !rst_ni || (wait_q[c] < WaitW'(Bound)));
    f_partial_held: assert property (@(posedge clk_i)
      !rst_ni || !held_back[c] || full[c] || on_aged[c]);
    f_held_for_beat: assert property (@(posedge clk_i) !rst_ni || !held_back[c] || (presented != '0));
    c_wait_long: cover property (@(posedge clk_i)
      rst_ni && gnt[c] && (wait_q[c] == WaitW'(NumClients - 1)));
    c_partial_held: cover property (@(posedge clk_i) rst_ni && held_back[c] && !full[c]);
  end

  for (genvar g = 0; g < SpadGroups; g++) begin : g_group
    f_xfer_wait: assert property (@(posedge clk_i)
      !rst_ni || (long_q[g] <= LongW'(XferBound)));
    c_wait_bound: cover property (@(posedge clk_i)
      rst_ni && xfer_gnt[g] && (long_q[g] == LongW'(XferBound)));
  end

  c_yield: cover property (@(posedge clk_i)
    rst_ni && valid_i[0] && full[0] && !gnt[0] && !block_i && (xfer_gnt == '1));
  c_held_run: cover property (@(posedge clk_i) rst_ni && (run_q == RunW'(SpadYieldTurns)));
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

  a_held_run: assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_q <= RunW'(SpadYieldTurns));

  a_yield_share: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !block_i && !yielded && (run_q != '0) && (run_q < RunW'(SpadYieldTurns)) |->
      (run_beats_q >= BeatsW'(SpadYieldBeats)) || (presented == '0));

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    a_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !gnt[c] |=> valid_i[c]);

    a_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_q[c] < WaitW'(Bound));

    a_partial_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_back[c] |-> full[c] || on_aged[c]);

    a_held_for_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_back[c] |-> presented != '0);
  end

  for (genvar g = 0; g < SpadGroups; g++) begin : g_group
    a_xfer_wait: assert property (@(posedge clk_i) disable iff (!rst_ni)
      long_q[g] <= LongW'(XferBound));
  end
`endif
  // verilog_format: on

endmodule
