// =============================================================================
// vz_modmul.sv : residue-checked Barrett and Shoup modular multiplier
// =============================================================================

module vz_modmul
  import vz_pkg::*;
#(
  parameter int unsigned Stages = 7,
  parameter type         tag_t  = logic,

  localparam int unsigned BitLenW = 6
) (
  input  logic               clk_i,
  input  logic               rst_ni,

  // operation
  input  logic               in_valid_i,
  input  logic               shoup_i,
  input  logic [WordW-1:0]   a_i,
  input  logic [ResW-1:0]    a_res_i,
  input  logic [WordW-1:0]   b_i,
  input  logic [ResW-1:0]    b_res_i,
  input  logic [WordW-1:0]   b_pre_i,
  input  logic [WordW-1:0]   q_i,
  input  logic [WordW:0]     mu_i,
  input  logic [BitLenW-1:0] k_i,
  input  tag_t               tag_i,

  // result
  output logic               out_valid_o,
  output logic [WordW-1:0]   r_o,
  output logic [ResW-1:0]    r_res_o,
  output logic               err_o,
  output tag_t               tag_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned PartW    = 16;
  localparam int unsigned ProdW    = 2 * PartW;
  localparam int unsigned NumParts = 4;
  localparam int unsigned ShiftW   = 4;
  localparam int unsigned OpW      = WordW + 1;
  localparam int unsigned XLoW     = WordW - 1;
  localparam int unsigned XCarryW  = 2;
  localparam int unsigned TLoW     = OpW + 3;
  localparam int unsigned TCarryW  = 3;
  localparam int unsigned RemW     = WordW + 3;
  localparam int unsigned TqMidW   = RemW - PartW;
  localparam int unsigned TqTopW   = RemW - ProdW;
  localparam int unsigned NumSub   = 3;

  // 2^WordW modulo the Mersenne residue modulus is 2^(WordW mod ResW)
  localparam int unsigned ResWrap  = WordW % ResW;
  // verilog_format: on

  // ===========================================================================
  // Valid and tag pipeline
  // ===========================================================================

  logic [Stages-1:0] valid_q;
  tag_t              tag_q [Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int s = 1; s < Stages; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // ===========================================================================
  // Stage 1: normalize, partial products of a*b
  // ===========================================================================

  // Barrett shifts a and mu left by 32 - k, so x >> (k-1) becomes bit 31
  // upwards of the product and t becomes bit 33 upwards of the next one.
  logic [ShiftW-1:0]              norm_shift;
  logic [WordW-1:0]               a_norm;
  logic [OpW-1:0]                 m_norm;
  logic [NumParts-1:0][ProdW-1:0] ab_pp;

  assign norm_shift = shoup_i ? '0 : ShiftW'(BitLenW'(WordW) - k_i);
  assign a_norm     = a_i << norm_shift;
  assign m_norm     = shoup_i ? {b_pre_i, 1'b0} : (mu_i << norm_shift);

  for (genvar p = 0; p < NumParts; p++) begin : gen_ab_pp
    vz_modmul_mul16 u_mul (
      .a_i   (a_norm[(p/2)*PartW+:PartW]),
      .b_i   (b_i[(p%2)*PartW+:PartW]),
      .prod_o(ab_pp[p])
    );
  end

  logic                           s1_shoup;
  logic [ShiftW-1:0]              s1_shift;
  logic [NumParts-1:0][ProdW-1:0] s1_ab_pp;
  logic [WordW-1:0]               s1_a;
  logic [OpW-1:0]                 s1_m;
  logic [WordW-1:0]               s1_q;
  logic [ResW-1:0]                s1_res_ab;

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_shoup  <= shoup_i;
      s1_shift  <= norm_shift;
      s1_ab_pp  <= ab_pp;
      s1_a      <= a_i;
      s1_m      <= m_norm;
      s1_q      <= q_i;
      s1_res_ab <= vz_res_mul(a_res_i, b_res_i);
    end
  end

  // ===========================================================================
  // Stage 2: sum a*b around bit 31
  // ===========================================================================

  // The carry out of the low 31 bits is not added into y here. It goes into
  // the next product as (y_part + carry) * m, which keeps an add off the path.
  logic [XLoW+XCarryW-1:0] x_lo;
  logic [OpW-1:0]          y_part;

  assign x_lo = (XLoW + XCarryW)'(s1_ab_pp[0][XLoW-1:0])
              + (XLoW + XCarryW)'({s1_ab_pp[1][XLoW-PartW-1:0], PartW'(0)})
              + (XLoW + XCarryW)'({s1_ab_pp[2][XLoW-PartW-1:0], PartW'(0)});

  assign y_part = {s1_ab_pp[3], 1'b0}
                + OpW'(s1_ab_pp[1][ProdW-1:XLoW-PartW])
                + OpW'(s1_ab_pp[2][ProdW-1:XLoW-PartW])
                + OpW'(s1_ab_pp[0][XLoW]);

  logic                s2_shoup;
  logic [ShiftW-1:0]   s2_shift;
  logic [OpW-1:0]      s2_y_part;
  logic [XLoW-1:0]     s2_x_lo;
  logic [XCarryW-1:0]  s2_x_carry;
  logic [WordW-1:0]    s2_a;
  logic [OpW-1:0]      s2_m;
  logic [WordW-1:0]    s2_q;
  logic [ResW-1:0]     s2_res_ab;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_shoup   <= s1_shoup;
      s2_shift   <= s1_shift;
      s2_y_part  <= y_part;
      s2_x_lo    <= x_lo[XLoW-1:0];
      s2_x_carry <= x_lo[XLoW+:XCarryW];
      s2_a       <= s1_a;
      s2_m       <= s1_m;
      s2_q       <= s1_q;
      s2_res_ab  <= s1_res_ab;
    end
  end

  // ===========================================================================
  // Stage 3: partial products of y*m, low bits of a*b
  // ===========================================================================

  logic [OpW-1:0]                 op_y;
  logic [XCarryW-1:0]             op_carry;
  logic [NumParts-1:0][ProdW-1:0] ym_pp;
  logic [OpW-1:0]                 y_full;
  logic [2*WordW-1:0]             x_norm;
  logic [RemW-1:0]                x_low;

  // Shoup multiplies a by 2 * b_pre in the same slot
  assign op_y     = s2_shoup ? OpW'(s2_a) : s2_y_part;
  assign op_carry = s2_shoup ? '0 : s2_x_carry;

  for (genvar p = 0; p < NumParts; p++) begin : gen_ym_pp
    vz_modmul_mul16 u_mul (
      .a_i   (op_y[(p/2)*PartW+:PartW]),
      .b_i   (s2_m[(p%2)*PartW+:PartW]),
      .prod_o(ym_pp[p])
    );
  end

  // a*b itself, shifted back from the normalized product
  assign y_full = s2_y_part + OpW'(s2_x_carry);
  assign x_norm = {y_full, s2_x_lo};
  assign x_low  = RemW'(x_norm >> s2_shift);

  logic [NumParts-1:0][ProdW-1:0] s3_ym_pp;
  logic [OpW-1:0]                 s3_y;
  logic [OpW-1:0]                 s3_m;
  logic [XCarryW-1:0]             s3_carry;
  logic [RemW-1:0]                s3_x;
  logic [WordW-1:0]               s3_q;
  logic [ResW-1:0]                s3_res_ab;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_ym_pp  <= ym_pp;
      s3_y      <= op_y;
      s3_m      <= s2_m;
      s3_carry  <= op_carry;
      s3_x      <= x_low;
      s3_q      <= s2_q;
      s3_res_ab <= s2_res_ab;
    end
  end

  // ===========================================================================
  // Stage 4: quotient t from bit 33 of (y + carry) * m
  // ===========================================================================

  // Each term is split at bit 33. The high parts give t_part, and the carry
  // out of the low parts (t_carry, at most 5) is applied as t_carry * q later.
  logic             y_top;
  logic             m_top;
  logic [WordW-1:0] y_low;
  logic [WordW-1:0] m_low;
  // only the carry out of the low sum is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TLoW-1:0]  t_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WordW-1:0] t_part;

  assign y_top = s3_y[WordW];
  assign m_top = s3_m[WordW];
  assign y_low = s3_y[WordW-1:0];
  assign m_low = s3_m[WordW-1:0];

  assign t_lo = TLoW'(s3_ym_pp[0])
              + TLoW'({s3_ym_pp[1][PartW:0], PartW'(0)})
              + TLoW'({s3_ym_pp[2][PartW:0], PartW'(0)})
              + TLoW'({s3_ym_pp[3][0], WordW'(0)})
              + TLoW'({y_top & m_low[0], WordW'(0)})
              + TLoW'({m_top & y_low[0], WordW'(0)})
              + TLoW'(s3_carry[0] ? s3_m : '0)
              + TLoW'({s3_carry[1] ? m_low : '0, 1'b0});

  assign t_part = WordW'(s3_ym_pp[1][ProdW-1:PartW+1])
                + WordW'(s3_ym_pp[2][ProdW-1:PartW+1])
                + WordW'(s3_ym_pp[3][ProdW-1:1])
                + WordW'(y_top ? m_low[WordW-1:1] : '0)
                + WordW'(m_top ? y_low[WordW-1:1] : '0)
                + {y_top & m_top, (WordW - 1)'(0)}
                + WordW'(s3_carry[1] & m_top);

  logic [WordW-1:0]   s4_t;
  logic [TCarryW-1:0] s4_t_carry;
  logic [RemW-1:0]    s4_x;
  logic [WordW-1:0]   s4_q;
  logic [ResW-1:0]    s4_res_ab;

  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      s4_t       <= t_part;
      s4_t_carry <= t_lo[TLoW-1-:TCarryW];
      s4_x       <= s3_x;
      s4_q       <= s3_q;
      s4_res_ab  <= s3_res_ab;
    end
  end

  // ===========================================================================
  // Stage 5: partial products of t*q, x - t_carry*q, residue of t
  // ===========================================================================

  // only the low RemW bits of t*q are needed
  logic [ProdW-1:0]  tq_lo_lo;
  logic [TqMidW-1:0] tq_lo_hi;
  logic [TqMidW-1:0] tq_hi_lo;
  logic [TqTopW-1:0] tq_hi_hi;
  logic [RemW-1:0]   x_adj;
  logic [ResW-1:0]   res_t;

  vz_modmul_mul16 u_tq_lo_lo (
    .a_i   (s4_t[PartW-1:0]),
    .b_i   (s4_q[PartW-1:0]),
    .prod_o(tq_lo_lo)
  );

  vz_modmul_mul16 #(
    .ProdW(TqMidW)
  ) u_tq_lo_hi (
    .a_i   (s4_t[PartW-1:0]),
    .b_i   (s4_q[WordW-1:PartW]),
    .prod_o(tq_lo_hi)
  );

  vz_modmul_mul16 #(
    .ProdW(TqMidW)
  ) u_tq_hi_lo (
    .a_i   (s4_t[WordW-1:PartW]),
    .b_i   (s4_q[PartW-1:0]),
    .prod_o(tq_hi_lo)
  );

  vz_modmul_mul16 #(
    .ProdW(TqTopW)
  ) u_tq_hi_hi (
    .a_i   (s4_t[WordW-1:PartW]),
    .b_i   (s4_q[WordW-1:PartW]),
    .prod_o(tq_hi_hi)
  );

  assign x_adj = s4_x
               - (s4_t_carry[0] ? RemW'(s4_q) : '0)
               - (s4_t_carry[1] ? RemW'({s4_q, 1'b0}) : '0)
               - (s4_t_carry[2] ? RemW'({s4_q, 2'b0}) : '0);

  // residue of the quotient actually multiplied, plus its carry
  assign res_t = vz_res_add(vz_res127(s4_t), ResW'(s4_t_carry));

  logic [ProdW-1:0]  s5_tq_lo_lo;
  logic [TqMidW-1:0] s5_tq_lo_hi;
  logic [TqMidW-1:0] s5_tq_hi_lo;
  logic [TqTopW-1:0] s5_tq_hi_hi;
  logic [RemW-1:0]   s5_x;
  logic [WordW-1:0]  s5_q;
  logic [ResW-1:0]   s5_res_t;
  logic [ResW-1:0]   s5_res_q;
  logic [ResW-1:0]   s5_res_ab;

  always_ff @(posedge clk_i) begin
    if (valid_q[3]) begin
      s5_tq_lo_lo <= tq_lo_lo;
      s5_tq_lo_hi <= tq_lo_hi;
      s5_tq_hi_lo <= tq_hi_lo;
      s5_tq_hi_hi <= tq_hi_hi;
      s5_x        <= x_adj;
      s5_q        <= s4_q;
      s5_res_t    <= res_t;
      s5_res_q    <= vz_res127(s4_q);
      s5_res_ab   <= s4_res_ab;
    end
  end

  // ===========================================================================
  // Stage 6: r = x - t*q and both corrections in parallel
  // ===========================================================================

  logic [NumSub-1:0][RemW-1:0] q_multiple;
  logic [NumSub-1:0][RemW-1:0] diff;
  logic [NumSub-1:0][ResW-1:0] res_expect;
  logic [NumSub-1:1]           sub_take;
  logic [RemW-1:0]             r_sel;
  logic [ResW-1:0]             res_sel;

  assign q_multiple[0] = '0;
  assign q_multiple[1] = RemW'(s5_q);
  assign q_multiple[2] = RemW'({s5_q, 1'b0});

  // Each candidate is one adder tree, so r - q and r - 2q do not wait for r.
  // The expected residue of r is a_res * b_res - (t + n) * q_res.
  for (genvar n = 0; n < NumSub; n++) begin : gen_sub
    assign diff[n] = s5_x
                   - RemW'(s5_tq_lo_lo)
                   - RemW'({s5_tq_lo_hi, PartW'(0)})
                   - RemW'({s5_tq_hi_lo, PartW'(0)})
                   - RemW'({s5_tq_hi_hi, ProdW'(0)})
                   - q_multiple[n];

    assign res_expect[n] = vz_res_sub(s5_res_ab,
                                      vz_res_mul(vz_res_add(s5_res_t, ResW'(n)), s5_res_q));
  end

  // take the last candidate that is not negative
  for (genvar n = 1; n < NumSub; n++) begin : gen_take
    assign sub_take[n] = !diff[n][RemW-1];
  end

  assign r_sel   = sub_take[2] ? diff[2] : (sub_take[1] ? diff[1] : diff[0]);
  assign res_sel = sub_take[2] ? res_expect[2] : (sub_take[1] ? res_expect[1] : res_expect[0]);

  logic [RemW-1:0]  s6_r;
  logic [WordW-1:0] s6_q;
  logic [ResW-1:0]  s6_res_expect;

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      s6_r          <= r_sel;
      s6_q          <= s5_q;
      s6_res_expect <= res_sel;
    end
  end

  // ===========================================================================
  // Stage 7: range and residue check
  // ===========================================================================

  logic            in_range;
  logic [ResW-1:0] res_r;
  logic            check_ok;

  assign in_range = (s6_r < RemW'(s6_q));
  assign res_r    = vz_res_add(vz_res127(s6_r[WordW-1:0]),
                               ResW'({s6_r[RemW-1:WordW], ResWrap'(0)}));
  assign check_ok = in_range && (res_r == s6_res_expect);

  logic [WordW-1:0] s7_r;
  logic [ResW-1:0]  s7_res_r;
  logic             s7_err;

  always_ff @(posedge clk_i) begin
    if (valid_q[5]) begin
      s7_r     <= s6_r[WordW-1:0];
      s7_res_r <= res_r;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_err <= 1'b0;
    end else begin
      s7_err <= valid_q[5] && !check_ok;
    end
  end

  assign out_valid_o = valid_q[Stages-1];
  assign r_o         = s7_r;
  assign r_res_o     = s7_res_r;
  assign err_o       = s7_err;
  assign tag_o       = tag_q[Stages-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  if (Stages != 7) begin : gen_stages_check
    $error("vz_modmul: only Stages = 7 is implemented");
  end

  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(in_valid_i));

  a_latency: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> ##Stages out_valid_o);

  a_no_spurious: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> $past(in_valid_i, Stages));

  a_err_with_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_o |-> out_valid_o);

  a_modulus: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> q_i[0] && (q_i > WordW'(1 << PartW)));

  a_bit_length: assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !shoup_i |-> (q_i >> (k_i - 1'b1)) == WordW'(1));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
