// =============================================================================
// vz_bcu_reduce.sv : one conversion lane, reduction of the full-width sum
// =============================================================================

// The sum x < 2^71 is folded with f1 = 2^32 mod p and f2 = 2^64 mod p into
// y = x0 + x1*f1 + x2*f2 < 2^33 * p, whose quotient t is estimated from the
// reciprocal floor(2^(33+k) / p) to within two below the true one. The
// remainder is then chosen from y - t*p, y - (t+1)*p and y - (t+2)*p.
//
// The product residues are checked against the residue of x, and the whole
// reduction is checked as x = T*p + r with r < p, where the quotient of x is
// T = t + n + x1*g1 + x2*g2 for the fold quotients g1 and g2.
module vz_bcu_reduce
  import vz_pkg::*;
  import vz_bcu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // stage m loads its register with en_i[m-1] and sees mod_i[m-1]
  input logic     [RedStages-1:0] en_i,
  // each stage reads only the constants it needs
  /* verilator lint_off UNUSEDSIGNAL */
  input red_mod_t [RedStages-1:0] mod_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // full-width sum
  input logic [AccLoW-1:0] acc_lo_i,
  input logic [AccHiW-1:0] acc_hi_i,
  input logic [  ResW-1:0] acc_res_i,

  // two stages in: product residues against the sum
  output logic acc_err_o,

  // last stage: result and reduction check
  output rword_t r_o,
  output logic   red_err_o
);

  localparam int unsigned ShiftW = 4;
  localparam int unsigned TopMulW = TopW + PartW;
  localparam int unsigned CrossW = WordW + 3;
  localparam int unsigned TpMidW = RemW - PartW;

  // ===========================================================================
  // Stage 1: sum bits 71:32, residues of both accumulator words
  // ===========================================================================

  logic [WordW-1:0] s1_x0;
  logic [  XuW-1:0] s1_xu;
  logic [ ResW-1:0] s1_res_lo;
  logic [ ResW-1:0] s1_res_hi;
  logic [ ResW-1:0] s1_acc_res;

  always_ff @(posedge clk_i) begin
    if (en_i[0]) begin
      s1_x0      <= acc_lo_i[WordW-1:0];
      s1_xu      <= XuW'(acc_hi_i) + XuW'(acc_lo_i[AccLoW-1:WordW]);
      s1_res_lo  <= res_wide(SpanW'(acc_lo_i));
      s1_res_hi  <= res_wide(SpanW'(acc_hi_i));
      s1_acc_res <= acc_res_i;
    end
  end

  // ===========================================================================
  // Stage 2: fold partial products, product residue check
  // ===========================================================================

  logic [ WordW-1:0]       x1;
  logic [  TopW-1:0]       x2;
  logic [       3:0][ProdW-1:0] fold_pp;
  logic [ TopMulW-1:0]     top_lo;
  logic [ TopMulW-1:0]     top_hi;
  logic [  ResW-1:0]       res_x;

  assign x1    = s1_xu[WordW-1:0];
  assign x2    = s1_xu[XuW-1:WordW];
  assign res_x = vz_res_add(s1_res_lo, res_shl(s1_res_hi, WordW));

  for (genvar p = 0; p < 4; p++) begin : gen_fold_pp
    vz_modmul_mul16 u_mul (
      .a_i   (x1[(p/2)*PartW+:PartW]),
      .b_i   (mod_i[1].fold.f1[(p%2)*PartW+:PartW]),
      .prod_o(fold_pp[p])
    );
  end

  assign top_lo = TopMulW'(x2) * TopMulW'(mod_i[1].fold.f2[PartW-1:0]);
  assign top_hi = TopMulW'(x2) * TopMulW'(mod_i[1].fold.f2[WordW-1:PartW]);

  logic [WordW-1:0]             s2_x0;
  logic [      3:0][ProdW-1:0]  s2_pp;
  logic [TopMulW-1:0]           s2_top_lo;
  logic [TopMulW-1:0]           s2_top_hi;
  logic [ ResW-1:0]             s2_res_x;
  logic [ ResW-1:0]             s2_res_x1;
  logic [ ResW-1:0]             s2_res_x2;
  logic                         s2_acc_err;

  always_ff @(posedge clk_i) begin
    if (en_i[1]) begin
      s2_x0      <= s1_x0;
      s2_pp      <= fold_pp;
      s2_top_lo  <= top_lo;
      s2_top_hi  <= top_hi;
      s2_res_x   <= res_x;
      s2_res_x1  <= vz_res127(x1);
      s2_res_x2  <= res_wide(SpanW'(x2));
      s2_acc_err <= (res_x != s1_acc_res);
    end
  end

  assign acc_err_o = s2_acc_err;

  // ===========================================================================
  // Stage 3: folded sum y = y_hi * 2^32 + y_lo, residue of the fold quotient
  // ===========================================================================

  logic [ YLoW-1:0] y_lo;
  logic [ YHiW-1:0] y_hi;
  logic [ ResW-1:0] fold_res;

  assign y_lo = YLoW'(s2_x0) + YLoW'(s2_pp[0])
              + YLoW'({s2_pp[1][PartW-1:0], PartW'(0)})
              + YLoW'({s2_pp[2][PartW-1:0], PartW'(0)})
              + YLoW'(s2_top_lo)
              + YLoW'({s2_top_hi[PartW-1:0], PartW'(0)});

  assign y_hi = YHiW'(s2_pp[3]) + YHiW'(s2_pp[1][ProdW-1:PartW]) +
                YHiW'(s2_pp[2][ProdW-1:PartW]) + YHiW'(s2_top_hi[TopMulW-1:PartW]);

  assign fold_res = vz_res_add(vz_res_mul(s2_res_x1, mod_i[2].fold.res_g1),
                               vz_res_mul(s2_res_x2, mod_i[2].fold.res_g2));

  logic [YLoW-1:0] s3_y_lo;
  logic [YHiW-1:0] s3_y_hi;
  logic [ResW-1:0] s3_res_x;
  logic [ResW-1:0] s3_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[2]) begin
      s3_y_lo     <= y_lo;
      s3_y_hi     <= y_hi;
      s3_res_x    <= s2_res_x;
      s3_fold_res <= fold_res;
    end
  end

  // ===========================================================================
  // Stage 4: y in one word
  // ===========================================================================

  logic [YTopW+WordW-1:0] s4_y;
  logic [ ResW-1:0]       s4_res_x;
  logic [ ResW-1:0]       s4_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[3]) begin
      s4_y        <= {YTopW'(s3_y_hi) + YTopW'(s3_y_lo[YLoW-1:WordW]), s3_y_lo[WordW-1:0]};
      s4_res_x    <= s3_res_x;
      s4_fold_res <= s3_fold_res;
    end
  end

  // ===========================================================================
  // Stage 5: a = y >> (k - 1)
  // ===========================================================================

  logic [ ShiftW-1:0]        shift;
  logic [YTopW+WordW-PartW-1:0] y_high;

  assign shift  = ShiftW'(mod_i[4].k - 6'(PartW + 1));
  assign y_high = s4_y[YTopW+WordW-1:PartW];

  logic [RecipW-1:0] s5_a;
  logic [  RemW-1:0] s5_y;
  logic [  ResW-1:0] s5_res_x;
  logic [  ResW-1:0] s5_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[4]) begin
      s5_a        <= RecipW'(y_high >> shift);
      s5_y        <= s4_y[RemW-1:0];
      s5_res_x    <= s4_res_x;
      s5_fold_res <= s4_fold_res;
    end
  end

  // ===========================================================================
  // Stage 6: partial products of a * recip
  // ===========================================================================

  logic [ WordW-1:0]            a_lo;
  logic [       1:0]            a_hi;
  logic [ WordW-1:0]            m_lo;
  logic [       1:0]            m_hi;
  logic [       3:0][ProdW-1:0] quot_pp;
  logic [CrossW-1:0]            cross_sum;

  assign a_lo = s5_a[WordW-1:0];
  assign a_hi = s5_a[RecipW-1:WordW];
  assign m_lo = mod_i[5].fold.recip[WordW-1:0];
  assign m_hi = mod_i[5].fold.recip[RecipW-1:WordW];

  for (genvar p = 0; p < 4; p++) begin : gen_quot_pp
    vz_modmul_mul16 u_mul (
      .a_i   (a_lo[(p/2)*PartW+:PartW]),
      .b_i   (m_lo[(p%2)*PartW+:PartW]),
      .prod_o(quot_pp[p])
    );
  end

  // the two-bit tops of a and recip times the other's low word
  assign cross_sum = (a_hi[0] ? CrossW'(m_lo) : '0) + (a_hi[1] ? CrossW'({m_lo, 1'b0}) : '0) +
                 (m_hi[0] ? CrossW'(a_lo) : '0) + (m_hi[1] ? CrossW'({a_lo, 1'b0}) : '0);

  logic [       3:0][ProdW-1:0] s6_pp;
  logic [CrossW-1:0]            s6_cross;
  logic [       3:0]            s6_top;
  logic [  RemW-1:0]            s6_y;
  logic [  ResW-1:0]            s6_res_x;
  logic [  ResW-1:0]            s6_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[5]) begin
      s6_pp       <= quot_pp;
      s6_cross    <= cross_sum;
      s6_top      <= 4'(a_hi) * 4'(m_hi);
      s6_y        <= s5_y;
      s6_res_x    <= s5_res_x;
      s6_fold_res <= s5_fold_res;
    end
  end

  // ===========================================================================
  // Stage 7: a * recip around bit 32
  // ===========================================================================

  // only the carry out of the low word is kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LoW-1:0] prod_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ UW-1:0] prod_hi;

  assign prod_lo = LoW'(s6_pp[0]) + LoW'({s6_pp[1][PartW-1:0], PartW'(0)}) +
                   LoW'({s6_pp[2][PartW-1:0], PartW'(0)});
  assign prod_hi = UW'(s6_pp[3]) + UW'(s6_pp[1][ProdW-1:PartW]) + UW'(s6_pp[2][ProdW-1:PartW]) +
                   UW'(s6_cross) + UW'({s6_top, WordW'(0)});

  logic [        1:0] s7_carry;
  logic [     UW-1:0] s7_hi;
  logic [   RemW-1:0] s7_y;
  logic [   ResW-1:0] s7_res_x;
  logic [   ResW-1:0] s7_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[6]) begin
      s7_carry    <= prod_lo[LoW-1:WordW];
      s7_hi       <= prod_hi;
      s7_y        <= s6_y;
      s7_res_x    <= s6_res_x;
      s7_fold_res <= s6_fold_res;
    end
  end

  // ===========================================================================
  // Stage 8: quotient estimate t = floor(a * recip / 2^34)
  // ===========================================================================

  logic [UW-1:0] quot_sum;

  assign quot_sum = s7_hi + UW'(s7_carry);

  logic [RecipW-1:0] s8_t;
  logic [  RemW-1:0] s8_y;
  logic [  ResW-1:0] s8_res_x;
  logic [  ResW-1:0] s8_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[7]) begin
      s8_t        <= RecipW'(quot_sum >> 2);
      s8_y        <= s7_y;
      s8_res_x    <= s7_res_x;
      s8_fold_res <= s7_fold_res;
    end
  end

  // ===========================================================================
  // Stage 9: low bits of t * p, residue of t
  // ===========================================================================

  logic [ WordW-1:0] p9;
  logic [ ProdW-1:0] tp_lo_lo;
  logic [TpMidW-1:0] tp_lo_hi;
  logic [TpMidW-1:0] tp_hi_lo;
  logic [       2:0] tp_top;

  assign p9 = mod_i[8].p;

  vz_modmul_mul16 u_tp_lo_lo (
    .a_i   (s8_t[PartW-1:0]),
    .b_i   (p9[PartW-1:0]),
    .prod_o(tp_lo_lo)
  );

  vz_modmul_mul16 #(
    .ProdW(TpMidW)
  ) u_tp_lo_hi (
    .a_i   (s8_t[PartW-1:0]),
    .b_i   (p9[WordW-1:PartW]),
    .prod_o(tp_lo_hi)
  );

  vz_modmul_mul16 #(
    .ProdW(TpMidW)
  ) u_tp_hi_lo (
    .a_i   (s8_t[WordW-1:PartW]),
    .b_i   (p9[PartW-1:0]),
    .prod_o(tp_hi_lo)
  );

  // bits 34:32 of t[31:16]*p[31:16]*2^32 and t[33:32]*p*2^32
  assign tp_top = 3'(s8_t[PartW+2:PartW] * p9[PartW+2:PartW]) +
                  3'(s8_t[RecipW-1:WordW] * p9[2:0]);

  logic [ ProdW-1:0] s9_tp_lo_lo;
  logic [TpMidW-1:0] s9_tp_lo_hi;
  logic [TpMidW-1:0] s9_tp_hi_lo;
  logic [       2:0] s9_tp_top;
  logic [  RemW-1:0] s9_y;
  logic [  ResW-1:0] s9_res_t;
  logic [  ResW-1:0] s9_res_x;
  logic [  ResW-1:0] s9_fold_res;

  always_ff @(posedge clk_i) begin
    if (en_i[8]) begin
      s9_tp_lo_lo <= tp_lo_lo;
      s9_tp_lo_hi <= tp_lo_hi;
      s9_tp_hi_lo <= tp_hi_lo;
      s9_tp_top   <= tp_top;
      s9_y        <= s8_y;
      s9_res_t    <= res_wide(SpanW'(s8_t));
      s9_res_x    <= s8_res_x;
      s9_fold_res <= s8_fold_res;
    end
  end

  // ===========================================================================
  // Stage 10: r = y - t*p and both corrections in parallel
  // ===========================================================================

  logic [ WordW-1:0]             p10;
  logic [NumSub-1:0][RemW-1:0]  p_multiple;
  logic [NumSub-1:0][RemW-1:0]  diff;
  logic [NumSub-1:0][ResW-1:0]  res_quot;
  logic [NumSub-1:1]            sub_take;
  logic [  RemW-1:0]            r_sel;
  logic [  ResW-1:0]            res_quot_sel;

  assign p10 = mod_i[9].p;
  assign p_multiple[0] = '0;
  assign p_multiple[1] = RemW'(p10);
  assign p_multiple[2] = RemW'({p10, 1'b0});

  // each candidate is one adder tree, so y - (t+1)*p does not wait for y - t*p
  for (genvar n = 0; n < NumSub; n++) begin : gen_sub
    assign diff[n] = s9_y
                   - RemW'(s9_tp_lo_lo)
                   - RemW'({s9_tp_lo_hi, PartW'(0)})
                   - RemW'({s9_tp_hi_lo, PartW'(0)})
                   - RemW'({s9_tp_top, WordW'(0)})
                   - p_multiple[n];

    assign res_quot[n] = vz_res_add(vz_res_add(s9_res_t, ResW'(n)), s9_fold_res);
  end

  // take the last candidate that is not negative
  for (genvar n = 1; n < NumSub; n++) begin : gen_take
    assign sub_take[n] = !diff[n][RemW-1];
  end

  assign r_sel = sub_take[2] ? diff[2] : (sub_take[1] ? diff[1] : diff[0]);
  assign res_quot_sel = sub_take[2] ? res_quot[2] : (sub_take[1] ? res_quot[1] : res_quot[0]);

  logic [RemW-1:0] s10_r;
  logic [ResW-1:0] s10_res_quot;
  logic [ResW-1:0] s10_res_x;

  always_ff @(posedge clk_i) begin
    if (en_i[9]) begin
      s10_r        <= r_sel;
      s10_res_quot <= res_quot_sel;
      s10_res_x    <= s9_res_x;
    end
  end

  // ===========================================================================
  // Stage 11: range and reduction check
  // ===========================================================================

  logic            in_range;
  logic [ResW-1:0] res_r;
  logic            check_ok;

  assign in_range = (s10_r < RemW'(mod_i[10].p));
  assign res_r    = res_wide(SpanW'(s10_r));
  assign check_ok = in_range &&
                    (s10_res_x == vz_res_add(res_r, vz_res_mul(s10_res_quot, mod_i[10].res_p)));

  always_ff @(posedge clk_i) begin
    if (en_i[10]) begin
      r_o.value <= s10_r[WordW-1:0];
      r_o.res   <= res_r;
      red_err_o <= !check_ok;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_en_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(en_i));

  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i[4] |-> (mod_i[4].k > 6'(PartW)) && (mod_i[4].k <= 6'(WordW)));

  a_quotient_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    en_i[4] |-> ((y_high >> shift) >> RecipW) == '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
