// =============================================================================
// vz_integrity_ctr.sv : saturating event counter with clear
// =============================================================================

module vz_integrity_ctr #(
  parameter int unsigned IncW   = 4,
  parameter int unsigned CountW = 32
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              clear_i,
  input  logic [  IncW-1:0] inc_i,
  output logic [CountW-1:0] count_o
);

  logic [  IncW-1:0] inc_q;
  logic [CountW-1:0] count_q;
  logic [  CountW:0] sum;

  assign sum = {1'b0, count_q} + (CountW + 1)'(inc_q);

  // The increment is registered ahead of the add to keep the adder alone in
  // its cycle. A clear also drops the registered increment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q   <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      inc_q   <= '0;
      count_q <= '0;
    end else begin
      inc_q   <= inc_i;
      count_q <= sum[CountW] ? '1 : sum[CountW-1:0];
    end
  end

  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_no_wrap: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_i |=> (count_q >= $past(count_q)));

  a_inputs_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({clear_i, inc_i}));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
