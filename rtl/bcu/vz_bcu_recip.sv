// =============================================================================
// vz_bcu_recip.sv : reduction constants of a result modulus
// =============================================================================

// Restoring division of 2^a by p, two quotient bits per cycle for a from 18
// to 66. The remainder of 2^a is kept below p, the quotient floor(2^a / p)
// as its low bits and its residue. Every p is above 2^16, so the walk starts
// at a = 16 with remainder 2^16 and quotient zero. For an odd 33+k the
// reciprocal is taken one bit later and halved.
module vz_bcu_recip
  import vz_pkg::*;
  import vz_bcu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic             start_i,
  input logic             cancel_i,
  input logic [WordW-1:0] p_i,
  input logic [      5:0] k_i,

  output logic  busy_o,
  output logic  done_o,
  output fold_t fold_o
);

  localparam int unsigned PowW = 7;
  localparam int unsigned QuotW = RecipW + 1;
  localparam int unsigned Rem4W = WordW + 3;
  localparam logic [PowW-1:0] FirstPow = PowW'(PartW);
  localparam logic [PowW-1:0] LastPow = PowW'(2 * WordW + 2);

  // ===========================================================================
  // Walk
  // ===========================================================================

  logic                    run_q;
  logic [ PowW-1:0]        pow_q;
  logic [      3:1][Rem4W-1:0] multiple_q;
  logic [ PowW-1:0]        recip_pow_q;
  logic                    recip_odd_q;
  logic [WordW-1:0]        rem_q;
  // the top quotient bit only matters in the cycle it is captured
  /* verilator lint_off UNUSEDSIGNAL */
  logic [QuotW-1:0]        quot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ ResW-1:0]        res_quot_q;

  logic [Rem4W-1:0]        shifted;
  logic [      3:1][Rem4W-1:0] reduced;
  logic [      1:0]        digit;
  logic [WordW-1:0]        rem_next;
  logic [QuotW-1:0]        quot_next;
  logic [ ResW-1:0]        res_next;
  logic [ PowW-1:0]        pow_next;

  // the three trial subtractions run side by side
  assign shifted = Rem4W'({rem_q, 2'b0});

  for (genvar m = 1; m <= 3; m++) begin : gen_trial
    assign reduced[m] = shifted - multiple_q[m];
  end

  always_comb begin
    digit    = 2'd0;
    rem_next = shifted[WordW-1:0];
    for (int unsigned m = 1; m <= 3; m++) begin
      if (!reduced[m][Rem4W-1]) begin
        digit    = 2'(m);
        rem_next = reduced[m][WordW-1:0];
      end
    end
  end

  assign quot_next = {quot_q[QuotW-3:0], digit};
  assign res_next  = vz_res_add(res_shl(res_quot_q, 2), ResW'(digit));
  assign pow_next  = pow_q + PowW'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= run_q && (pow_next == LastPow) && !cancel_i;
      if (start_i) begin
        run_q <= 1'b1;
      end else if (cancel_i || (pow_next == LastPow)) begin
        run_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      pow_q         <= FirstPow;
      multiple_q[1] <= Rem4W'(p_i);
      multiple_q[2] <= Rem4W'({p_i, 1'b0});
      multiple_q[3] <= Rem4W'(p_i) + Rem4W'({p_i, 1'b0});
      recip_pow_q   <= PowW'(WordW + 1) + PowW'(k_i) + PowW'(!k_i[0]);
      recip_odd_q   <= !k_i[0];
      rem_q         <= WordW'(1) << PartW;
      quot_q        <= '0;
      res_quot_q    <= '0;
    end else if (run_q) begin
      pow_q      <= pow_next;
      rem_q      <= rem_next;
      quot_q     <= quot_next;
      res_quot_q <= res_next;
    end
  end

  // ===========================================================================
  // Capture
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (run_q) begin
      if (pow_next == PowW'(WordW)) begin
        fold_o.f1     <= rem_next;
        fold_o.res_g1 <= res_next;
      end
      if (pow_next == PowW'(2 * WordW)) begin
        fold_o.f2     <= rem_next;
        fold_o.res_g2 <= res_next;
      end
      if (pow_next == recip_pow_q) begin
        fold_o.recip <= recip_odd_q ? quot_next[QuotW-1:1] : quot_next[RecipW-1:0];
      end
    end
  end

  assign busy_o = run_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q);

  a_modulus_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> (p_i > (WordW'(1) << PartW)) && p_i[0] && ((p_i >> (k_i - 1'b1)) == WordW'(1)));

  a_remainder_below :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |-> (Rem4W'(rem_q) < multiple_q[1]));

  a_recip_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_q && (pow_next == recip_pow_q) |-> (recip_odd_q ? quot_next[QuotW-1] :
      (quot_next[QuotW-1:RecipW-1] == 2'b01)));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
