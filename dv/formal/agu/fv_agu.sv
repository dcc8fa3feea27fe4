// =============================================================================
// fv_agu.sv : address quad against a reference index model
// =============================================================================

module fv_agu
  import vz_pkg::*;
#(
  parameter int unsigned BaseW  = 48,
  parameter int unsigned IndexW = 32,
  parameter int unsigned Shift  = 10,
  parameter int unsigned Cycles = 20000,

  localparam int unsigned RcW = 5
) (
`ifdef FORMAL
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   load_i,
  input logic      [ BaseW-1:0] base_i,
  input logic      [IndexW-1:0] index_i,
  input logic      [IndexW-1:0] incr_i,
  input agu_mode_e              mode_i,
  input logic      [   RcW-1:0] rc_bits_i,
  input logic      [IndexW-1:0] mod_len_i,
  input logic                   advance_i
`endif
);

  typedef logic [IndexW-1:0] index_t;

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  logic                  clk_i;
  logic                  rst_ni;
  logic                  load_i;
  logic      [BaseW-1:0] base_i;
  index_t                index_i;
  index_t                incr_i;
  agu_mode_e             mode_i;
  logic      [  RcW-1:0] rc_bits_i;
  index_t                mod_len_i;
  logic                  advance_i;
  int                    cycle;
  int                    steps     [3];

  function automatic index_t rand_index();
    return index_t'({$urandom, $urandom});
  endfunction

  // random legal configurations, with short modulo lengths and windows
  // as well as full-width ones
  function automatic index_t rand_len();
    index_t len;
    len = ($urandom_range(1) == 0) ? index_t'($urandom_range(64, 1)) : rand_index();
    return (len == '0) ? index_t'(1) : len;
  endfunction
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic   [BaseW-1:0] addr;
  index_t             index;

  vz_agu #(
    .BaseW (BaseW),
    .IndexW(IndexW),
    .Shift (Shift)
  ) u_agu (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .load_i   (load_i),
    .base_i   (base_i),
    .index_i  (index_i),
    .incr_i   (incr_i),
    .mode_i   (mode_i),
    .rc_bits_i(rc_bits_i),
    .mod_len_i(mod_len_i),
    .advance_i(advance_i),
    .addr_o   (addr),
    .index_o  (index)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Reverse-carry addition written as a ripple from bit bits-1 down to bit 0,
  // independent of the bit-reversed adder in the unit.
  function automatic index_t rc_add(index_t a, index_t b, logic [RcW-1:0] bits);
    logic carry;
    rc_add = a;
    carry  = 1'b0;
    for (int i = IndexW - 1; i >= 0; i--) begin
      if (i < int'(bits)) begin
        rc_add[i] = a[i] ^ b[i] ^ carry;
        carry     = (a[i] & b[i]) | (carry & (a[i] ^ b[i]));
      end
    end
  endfunction

  logic      [BaseW-1:0] ref_base_q;
  index_t                ref_index_q;
  index_t                ref_incr_q;
  agu_mode_e             ref_mode_q;
  logic      [  RcW-1:0] ref_bits_q;
  index_t                ref_len_q;
  index_t                ref_next;
  logic      [ IndexW:0] ref_sum;

  assign ref_sum = {1'b0, ref_index_q} + {1'b0, ref_incr_q};

  always_comb begin
    unique case (ref_mode_q)
      ModeModulo:   ref_next = index_t'(ref_sum % {1'b0, ref_len_q});
      ModeRevCarry: ref_next = rc_add(ref_index_q, ref_incr_q, ref_bits_q);
      default:      ref_next = ref_index_q + ref_incr_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_base_q  <= '0;
      ref_index_q <= '0;
      ref_incr_q  <= '0;
      ref_mode_q  <= ModeLinear;
      ref_bits_q  <= '0;
      ref_len_q   <= '0;
    end else if (load_i) begin
      ref_base_q  <= base_i;
      ref_index_q <= index_i;
      ref_incr_q  <= incr_i;
      ref_mode_q  <= mode_i;
      ref_bits_q  <= rc_bits_i;
      ref_len_q   <= mod_len_i;
    end else if (advance_i) begin
      ref_index_q <= ref_next;
    end
  end

  logic [BaseW-1:0] ref_addr;

  assign ref_addr = ref_base_q + (BaseW'(ref_index_q) << Shift);

  // ===========================================================================
  // Simulation stimulus
  // ===========================================================================

`ifndef FORMAL
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  initial begin
    rst_ni    = 1'b0;
    load_i    = 1'b0;
    advance_i = 1'b0;
    base_i    = '0;
    index_i   = '0;
    incr_i    = '0;
    mode_i    = ModeLinear;
    rc_bits_i = '0;
    mod_len_i = '0;
    steps     = '{default: 0};
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni    = (cycle >= 2) && ($urandom_range(1999) != 0);
      load_i    = ($urandom_range(15) == 0);
      advance_i = !load_i && ($urandom_range(99) < 70);
      base_i    = BaseW'({$urandom, $urandom});
      mode_i    = agu_mode_e'($urandom_range(2));
      rc_bits_i = RcW'($urandom_range((IndexW > 31) ? 31 : IndexW));
      mod_len_i = rand_len();
      index_i   = rand_index();
      incr_i    = rand_index();
      if (mode_i == ModeModulo) begin
        index_i = index_t'({$urandom, $urandom} % 64'(mod_len_i));
        incr_i  = index_t'({$urandom, $urandom} % 64'(mod_len_i));
      end
    end
    if (steps[0] == 0 || steps[1] == 0 || steps[2] == 0) begin
      $fatal(1, "fv_agu: a mode never advanced");
    end
    $display("fv_agu IndexW=%0d: %0d cycles, %0d linear, %0d modulo, %0d reverse-carry steps",
             IndexW, Cycles, steps[0], steps[1], steps[2]);
    $finish;
  end

  always @(posedge clk_i) begin
    if (rst_ni && advance_i && !load_i) begin
      steps[ref_mode_q] <= steps[ref_mode_q] + 1;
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

  // the unit's contract: legal mode, operands below the modulo length,
  // window no wider than the index, never load and advance together
  f_one_op: assume property (@(posedge clk_i) !rst_ni || !(load_i && advance_i));
  f_mode_legal: assume property (@(posedge clk_i) !rst_ni || !load_i || (mode_i != agu_mode_e'(3)));
  f_mod_legal: assume property (@(posedge clk_i)
    !rst_ni || !load_i || (mode_i != ModeModulo) ||
    ((index_i < mod_len_i) && (incr_i < mod_len_i)));
  f_rc_legal: assume property (@(posedge clk_i)
    !rst_ni || !load_i || (mode_i != ModeRevCarry) || (32'(rc_bits_i) <= IndexW));

  f_mod_range: assert property (@(posedge clk_i)
    !rst_ni || (ref_mode_q != ModeModulo) || (index < ref_len_q));
  f_index: assert property (@(posedge clk_i) !rst_ni || (index == ref_index_q));
  f_addr: assert property (@(posedge clk_i) !rst_ni || (addr == ref_addr));

  // the loaded configuration matches the model's copy, stated for induction
  f_cfg: assert property (@(posedge clk_i)
    !rst_ni || ((u_agu.incr_q == ref_incr_q) && (u_agu.mode_q == ref_mode_q) &&
                (u_agu.rc_bits_q == ref_bits_q) && (u_agu.mod_len_q == ref_len_q) &&
                (u_agu.base_q == ref_base_q)));
  f_cfg_legal: assert property (@(posedge clk_i)
    !rst_ni || ((ref_mode_q != agu_mode_e'(3)) &&
                ((ref_mode_q != ModeRevCarry) || (32'(ref_bits_q) <= IndexW)) &&
                ((ref_mode_q != ModeModulo) || (ref_incr_q < ref_len_q))));

  c_wrap: cover property (@(posedge clk_i)
    rst_ni && advance_i && (ref_mode_q == ModeModulo) && (ref_next < ref_index_q));
  c_rc_carry: cover property (@(posedge clk_i)
    rst_ni && advance_i && (ref_mode_q == ModeRevCarry) && (ref_bits_q == 5'd3) &&
    (ref_index_q[2:0] == 3'b011) && (ref_incr_q[2:0] == 3'b001));
`else
  a_one_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(load_i && advance_i));

  a_mod_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && mode_i == ModeModulo |-> index_i < mod_len_i && incr_i < mod_len_i);

  a_mod_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ref_mode_q == ModeModulo |-> index < ref_len_q);

  a_index: assert property (@(posedge clk_i) disable iff (!rst_ni)
    index == ref_index_q);

  a_addr: assert property (@(posedge clk_i) disable iff (!rst_ni)
    addr == ref_addr);

  a_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance_i && !load_i |=> index == $past(ref_next));
`endif
  // verilog_format: on

endmodule
