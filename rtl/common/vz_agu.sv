// =============================================================================
// vz_agu.sv : address generator, linear, modulo and reverse carry
// =============================================================================

module vz_agu
  import vz_pkg::*;
#(
  parameter int unsigned BaseW  = 48,
  parameter int unsigned IndexW = 32,
  parameter int unsigned Shift  = 10,

  localparam int unsigned RcW = 5
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // configuration
  input  logic              load_i,
  input  logic [BaseW-1:0]  base_i,
  input  logic [IndexW-1:0] index_i,
  input  logic [IndexW-1:0] incr_i,
  input  agu_mode_e         mode_i,
  input  logic [RcW-1:0]    rc_bits_i,
  input  logic [IndexW-1:0] mod_len_i,

  // stepping
  input  logic              advance_i,
  output logic [BaseW-1:0]  addr_o,
  output logic [IndexW-1:0] index_o
);

  logic [BaseW-1:0]  base_q;
  logic [IndexW-1:0] index_q;
  logic [IndexW-1:0] incr_q;
  agu_mode_e         mode_q;
  logic [RcW-1:0]    rc_bits_q;
  logic [IndexW-1:0] mod_len_q;
  logic [IndexW-1:0] index_next;

  // ===========================================================================
  // Next index
  // ===========================================================================

  logic [IndexW-1:0] linear_next;
  logic [IndexW:0]   modulo_sum;
  logic [IndexW+1:0] modulo_wrap;
  logic [IndexW-1:0] modulo_next;
  logic [IndexW-1:0] rc_mask;
  logic [IndexW-1:0] rc_index_rev;
  logic [IndexW-1:0] rc_incr_rev;
  logic [IndexW-1:0] rc_sum_rev;
  logic [IndexW-1:0] rc_sum;
  logic [IndexW-1:0] rc_next;

  assign linear_next = index_q + incr_q;

  // modulo, both operands below mod_len
  assign modulo_sum  = {1'b0, index_q} + {1'b0, incr_q};
  assign modulo_wrap = {1'b0, modulo_sum} - {2'b0, mod_len_q};
  assign modulo_next = modulo_wrap[IndexW+1] ? modulo_sum[IndexW-1:0] : modulo_wrap[IndexW-1:0];

  // Reverse carry runs as a normal add on bit-reversed operands. The window
  // then sits at the top of the word, so the carry out of its last bit drops.
  assign rc_mask = ~({IndexW{1'b1}} << rc_bits_q);

  for (genvar i = 0; i < IndexW; i++) begin : gen_reverse
    assign rc_index_rev[i] = index_q[IndexW-1-i] & rc_mask[IndexW-1-i];
    assign rc_incr_rev[i]  = incr_q[IndexW-1-i] & rc_mask[IndexW-1-i];
    assign rc_sum[i]       = rc_sum_rev[IndexW-1-i];
  end

  assign rc_sum_rev = rc_index_rev + rc_incr_rev;
  assign rc_next    = (index_q & ~rc_mask) | (rc_sum & rc_mask);

  always_comb begin
    case (mode_q)
      ModeLinear:   index_next = linear_next;
      ModeModulo:   index_next = modulo_next;
      ModeRevCarry: index_next = rc_next;
      default:      index_next = linear_next;
    endcase
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q    <= '0;
      index_q   <= '0;
      incr_q    <= '0;
      mode_q    <= ModeLinear;
      rc_bits_q <= '0;
      mod_len_q <= '0;
    end else if (load_i) begin
      base_q    <= base_i;
      index_q   <= index_i;
      incr_q    <= incr_i;
      mode_q    <= mode_i;
      rc_bits_q <= rc_bits_i;
      mod_len_q <= mod_len_i;
    end else if (advance_i) begin
      index_q <= index_next;
    end
  end

  // address of the current index, valid the cycle after load_i or advance_i
  assign addr_o  = base_q + (BaseW'(index_q) << Shift);
  assign index_o = index_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_ctrl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({load_i, advance_i}));

  a_no_load_advance: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_i && advance_i));

  a_mode_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i |-> mode_i inside {ModeLinear, ModeModulo, ModeRevCarry});

  a_modulo_operands: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && (mode_i == ModeModulo) |-> (index_i < mod_len_i) && (incr_i < mod_len_i));

  a_rc_width: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && (mode_i == ModeRevCarry) |-> 32'(rc_bits_i) <= IndexW);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
