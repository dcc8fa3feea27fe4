// =============================================================================
// vz_aut_kdec.sv : K mod 128 as a sign and a power of 5, and its inverse
// =============================================================================

// An odd K is -1^s * 5^a modulo 128. After the sign is taken out, x = 5^b
// has bit i+2 set exactly when bit i of b is set, because 5^(2^i) is
// 1 + 2^(i+2) modulo 2^(i+3); dividing that power out leaves 5^(b - 2^i).
// One bit is found per cycle. The inverse takes two Newton steps from K,
// which is its own inverse modulo 8.
module vz_aut_kdec
  import vz_pkg::*;
  import vz_aut_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic            start_i,
  input logic [ColW-1:0] k_i,

  output logic            done_o,
  output logic            sign_o,
  output logic [PowW-1:0] pow_o,
  output logic [ColW-1:0] inv_o
);

  localparam int unsigned DigitW = $clog2(PowW);
  localparam int unsigned NewtonSteps = 2;

  logic              run_q;
  logic [DigitW-1:0] step_q;
  logic [  ColW-1:0] k_q;
  logic [  ColW-1:0] x_q;
  logic              sign_q;
  logic [  PowW-1:0] pow_q;
  logic [  ColW-1:0] inv_q;
  logic              bit_set;
  logic [  ColW-1:0] x_div;
  logic [  ColW-1:0] inv_err;

  assign bit_set = x_q[step_q+DigitW'(2)];
  assign x_div   = ColW'(x_q * PowInv[step_q]);
  assign inv_err = ColW'(7'd2 - ColW'(k_q * inv_q));

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      step_q <= '0;
      done_o <= 1'b0;
    end else begin
      done_o <= run_q && (step_q == DigitW'(PowW - 1));
      if (start_i) begin
        run_q  <= 1'b1;
        step_q <= '0;
      end else if (run_q) begin
        step_q <= step_q + 1'b1;
        if (step_q == DigitW'(PowW - 1)) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Digits and inverse
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      k_q    <= k_i;
      sign_q <= k_i[1];
      x_q    <= k_i[1] ? ColW'(-k_i) : k_i;
      pow_q  <= '0;
      inv_q  <= k_i;
    end else if (run_q) begin
      pow_q[step_q] <= bit_set;
      if (bit_set) begin
        x_q <= x_div;
      end
      if (32'(step_q) < NewtonSteps) begin
        inv_q <= ColW'(inv_q * inv_err);
      end
    end
  end

  assign sign_o = sign_q;
  assign pow_o  = pow_q;
  assign inv_o  = inv_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_k_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> k_i[0]);

  a_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !run_q);

  a_fully_divided :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> (x_q == ColW'(1)));

  a_inverse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> (ColW'(k_q * inv_q) == ColW'(1)));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
