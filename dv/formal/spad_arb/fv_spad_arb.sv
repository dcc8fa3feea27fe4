// =============================================================================
// fv_spad_arb.sv : bank arbiter exclusion, grant and wait bound
// =============================================================================

module fv_spad_arb
  import vz_pkg::*;
#(
  parameter int unsigned NumClients = 2,
  // a held request is granted within this many cycles that are not blocked
  parameter int unsigned Bound      = NumClients + 2,
  parameter int unsigned Cycles     = 20000
) (
`ifdef FORMAL
  input logic                                clk_i,
  input logic                                rst_ni,
  input logic                                block_i,
  input logic [NumClients-1:0]               valid_i,
  input logic [NumClients-1:0][NumBanks-1:0] en_i
`endif
);

  localparam int unsigned WaitW = $clog2(Bound + 1);

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  logic                                clk_i;
  logic                                rst_ni;
  logic                                block_i;
  logic [NumClients-1:0]               valid_i;
  logic [NumClients-1:0][NumBanks-1:0] en_i;
  int                                  cycle;
  int                                  grants;
  int                                  conflicts;
  logic [NumClients-1:0]               gnt_seen;
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic [NumClients-1:0] gnt;

  vz_spad_arb #(
    .NumClients(NumClients)
  ) u_arb (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .block_i(block_i),
    .valid_i(valid_i),
    .en_i   (en_i),
    .gnt_o  (gnt)
  );

  // ===========================================================================
  // Shared banks among granted clients
  // ===========================================================================

  logic shared_bank;

  always_comb begin
    shared_bank = 1'b0;
    for (int i = 0; i < NumClients; i++) begin
      for (int j = i + 1; j < NumClients; j++) begin
        shared_bank |= gnt[i] && gnt[j] && |(en_i[i] & en_i[j]);
      end
    end
  end

  // ===========================================================================
  // Wait counters
  // ===========================================================================

  // Cycles that a request has waited, not counting blocked cycles, in which
  // nothing is granted. It saturates one above the bound so a miss stays seen.
  logic [NumClients-1:0]            waiting_q;
  logic [NumClients-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      wait_q    <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        waiting_q[c] <= valid_i[c] && !gnt[c];
        if (!valid_i[c] || gnt[c]) begin
          wait_q[c] <= '0;
        end else if (!block_i && (wait_q[c] != WaitW'(Bound))) begin
          wait_q[c] <= wait_q[c] + 1'b1;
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

  // Requests touch a few banks out of eight so that they collide often. An
  // ungranted request stays valid and may change its banks.
  initial begin
    rst_ni    = 1'b0;
    block_i   = 1'b0;
    valid_i   = '0;
    en_i      = '0;
    grants    = 0;
    conflicts = 0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni  = (cycle >= 2) && ($urandom_range(999) != 0);
      block_i = ($urandom_range(15) == 0);
      for (int c = 0; c < NumClients; c++) begin
        if (!valid_i[c] || gnt_seen[c] || !rst_ni) begin
          valid_i[c] = rst_ni && ($urandom_range(99) < 70);
        end
        if ($urandom_range(3) == 0 || !valid_i[c]) begin
          en_i[c] = '0;
          for (int b = 0; b < 3; b++) begin
            en_i[c][$urandom_range(7)] = 1'b1;
          end
        end
      end
    end
    if (grants == 0 || conflicts == 0) begin
      $fatal(1, "fv_spad_arb: no grant or no bank conflict seen");
    end
    $display("fv_spad_arb NumClients=%0d: %0d cycles, %0d grants, %0d cycles with a conflict",
             NumClients, Cycles, grants, conflicts);
    $finish;
  end

  // the grant of the cycle just ended, before the priority update
  always @(posedge clk_i) begin
    gnt_seen <= gnt;
    if (rst_ni) begin
      grants <= grants + $countones(gnt);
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

  // an ungranted request stays valid, its banks may change
  f_hold: assume property (@(posedge clk_i) !rst_ni || ((waiting_q & ~valid_i) == '0));

  f_exclusive: assert property (@(posedge clk_i) !rst_ni || !shared_bank);
  f_gnt_valid: assert property (@(posedge clk_i) !rst_ni || ((gnt & ~valid_i) == '0));
  f_gnt_block: assert property (@(posedge clk_i) !rst_ni || !block_i || (gnt == '0));

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    f_wait_bound: assert property (@(posedge clk_i) !rst_ni || (wait_q[c] < WaitW'(Bound)));
    c_wait_long: cover property (@(posedge clk_i)
      rst_ni && gnt[c] && (wait_q[c] == WaitW'(NumClients - 1)));
  end

  c_all: cover property (@(posedge clk_i) rst_ni && (gnt == '1));
`else
  a_exclusive: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !shared_bank);

  a_gnt_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt & ~valid_i) == '0);

  a_gnt_block: assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_i |-> gnt == '0);

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    a_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i[c] && !gnt[c] |=> valid_i[c]);

    // no window of Bound unblocked cycles with the request held and lost
    a_wait_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
      not ((valid_i[c] && !gnt[c]) throughout (!block_i [-> Bound])));
  end
`endif
  // verilog_format: on

endmodule
