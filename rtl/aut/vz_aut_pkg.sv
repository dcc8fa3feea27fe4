// =============================================================================
// vz_aut_pkg.sv : automorphism unit geometry, timing, types and networks
// =============================================================================

package vz_aut_pkg;
  import vz_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Lanes = NumBanks;
  localparam int unsigned ColW = BankW;
  localparam int unsigned RowW = LogNMax - ColW;
  localparam int unsigned AccW = LogNMax + 1;
  localparam int unsigned PowW = 5;
  localparam int unsigned SkewW = 2;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  localparam int unsigned NumCtx = 2;
  localparam int unsigned CtxW = 1;
  localparam int unsigned QueueDepth = 2;

  // ===========================================================================
  // Permutation networks
  // ===========================================================================

  // Words are indexed by t = rev7(column), in which X -> X^K acts on a row as
  // t -> K*t + m mod 128. Every level is a 2:1 mux per lane that, when
  // selected, takes lane f(t) of its input; the level kinds are:
  //   xor  f(t) = t ^ 2^i    (skew of bank bits 6 and 5)
  //   rot  f(t) = t + 2^i    (bit i of the rotation)
  //   neg  f(t) = -t         (sign of K)
  //   pow  f(t) = 5^(2^i) t  (bit i of the power of 5)
  typedef enum logic [1:0] {
    LvXor = 2'd0,
    LvRot = 2'd1,
    LvNeg = 2'd2,
    LvPow = 2'd3
  } level_e;

  localparam int unsigned LevelW = 5;
  localparam int unsigned NumLevels = 2 * SkewW + ColW + 1 + PowW;

  typedef logic [NumLevels-1:0][LevelW-1:0] levels_t;
  typedef logic [NumLevels-1:0] sel_t;

  // 5^(2^i) and its inverse modulo 128
  localparam logic [PowW-1:0][ColW-1:0] PowBase = {7'd65, 7'd97, 7'd113, 7'd25, 7'd5};
  localparam logic [PowW-1:0][ColW-1:0] PowInv = {7'd65, 7'd33, 7'd17, 7'd41, 7'd77};

  function automatic logic [LevelW-1:0] level(input level_e kind, input logic [2:0] index);
    return {kind, index};
  endfunction

  // source lane of lane t in a selected level
  function automatic int unsigned level_src(input logic [LevelW-1:0] code, input int unsigned t);
    int unsigned index;
    index = 32'(code[2:0]);
    unique case (level_e'(code[LevelW-1:3]))
      LvXor:   return t ^ (1 << index);
      LvRot:   return (t + (1 << index)) % Lanes;
      LvNeg:   return (Lanes - t) % Lanes;
      default: return (32'(PowBase[index]) * t) % Lanes;
    endcase
  endfunction

  // word network: unskew, rotate by m, sign, powers of 5, skew
  function automatic levels_t word_levels();
    levels_t lv;
    lv[0] = level(LvXor, 0);
    lv[1] = level(LvXor, 1);
    for (int unsigned i = 0; i < ColW; i++) begin
      lv[2+i] = level(LvRot, 3'(i));
    end
    lv[9] = level(LvNeg, 0);
    for (int unsigned i = 0; i < PowW; i++) begin
      lv[10+i] = level(LvPow, 3'(i));
    end
    lv[15] = level(LvXor, 0);
    lv[16] = level(LvXor, 1);
    return lv;
  endfunction

  // residue network: unskew, sign, powers of 5, rotate by K^-1*m, skew
  function automatic levels_t res_levels();
    levels_t lv;
    lv[0] = level(LvXor, 0);
    lv[1] = level(LvXor, 1);
    lv[2] = level(LvNeg, 0);
    for (int unsigned i = 0; i < PowW; i++) begin
      lv[3+i] = level(LvPow, 3'(i));
    end
    for (int unsigned i = 0; i < ColW; i++) begin
      lv[8+i] = level(LvRot, 3'(i));
    end
    lv[15] = level(LvXor, 0);
    lv[16] = level(LvXor, 1);
    return lv;
  endfunction

  localparam levels_t WordLevels = word_levels();
  localparam levels_t ResLevels = res_levels();

  // register after these levels: two or three levels per stage
  localparam sel_t WordRegAfter = 17'b1_0101_0101_0101_0100;
  localparam sel_t ResRegAfter = 17'b1_0010_1010_1010_0100;

  // selects in level order
  function automatic sel_t word_sel(input logic [SkewW-1:0] skew_in, input logic [ColW-1:0] rot,
                                    input logic sign, input logic [PowW-1:0] pow,
                                    input logic [SkewW-1:0] skew_out);
    return {skew_out[0], skew_out[1], pow, sign, rot, skew_in[0], skew_in[1]};
  endfunction

  function automatic sel_t res_sel(input logic [SkewW-1:0] skew_in, input logic sign,
                                   input logic [PowW-1:0] pow, input logic [ColW-1:0] rot,
                                   input logic [SkewW-1:0] skew_out);
    return {skew_out[0], skew_out[1], rot, pow, sign, skew_in[0], skew_in[1]};
  endfunction

  // ===========================================================================
  // Row addressing
  // ===========================================================================

  // bit reversal of a column or of a row field
  function automatic logic [ColW-1:0] rev_col(input logic [ColW-1:0] c);
    logic [ColW-1:0] r;
    for (int unsigned i = 0; i < ColW; i++) begin
      r[i] = c[ColW-1-i];
    end
    return r;
  endfunction

  function automatic logic [RowW-1:0] rev_row(input logic [RowW-1:0] x);
    logic [RowW-1:0] r;
    for (int unsigned i = 0; i < RowW; i++) begin
      r[i] = x[RowW-1-i];
    end
    return r;
  endfunction

  // skew bits {P_odd, P_even} contributed by row-address bits, bit i of the
  // field being bit 7+i of the region-relative address
  function automatic logic [SkewW-1:0] row_skew(input logic [SpadRowW-1:0] rows);
    logic odd_par;
    logic even_par;
    odd_par  = 1'b0;
    even_par = 1'b0;
    for (int unsigned i = 0; i < SpadRowW; i++) begin
      if (i % 2 == 0) odd_par ^= rows[i];
      else even_par ^= rows[i];
    end
    return {odd_par, even_par};
  endfunction

  // ===========================================================================
  // Pipeline timing, in cycles after the read grant
  // ===========================================================================

  localparam int unsigned RspAt = SpadRdLatency;
  localparam int unsigned ResAt = RspAt + 1;
  localparam int unsigned NetStages = 8;
  localparam int unsigned PushAt = RspAt + NetStages;
  localparam int unsigned SumStages = 4;

  // output buffer, sized above the read-to-write loop
  localparam int unsigned OutDepth = 20;
  localparam int unsigned OutCap = OutDepth + 2;
  localparam int unsigned OutCntW = $clog2(OutCap + 1);

  // ===========================================================================
  // Types
  // ===========================================================================

  // one limb in flight
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LimbW-1:0]    limb;
    logic [LogNW-1:0]    log_n;
    logic [RowW-1:0]     row_step;
    logic [RowW-1:0]     row_mask;
    logic [AccW-1:0]     acc_init;
    logic [AccW-1:0]     acc_step;
    logic [SpadRowW-1:0] base_in;
    logic [SkewW-1:0]    skew_in;
    logic [SpadRowW-1:0] base_out;
    logic [SkewW-1:0]    skew_out;
    logic                word_sign;
    logic [PowW-1:0]     word_pow;
    logic                res_sign;
    logic [PowW-1:0]     res_pow;
    logic [ColW-1:0]     res_inv;
  } ctx_t;

  // what travels with a granted row
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [SpadRowW-1:0] rd_row;
    logic [SpadRowW-1:0] wr_row;
  } tag_t;

  // error of one limb
  typedef struct packed {
    logic            valid;
    logic [CtxW-1:0] ctx;
    logic [7:0]      cause;
    logic [63:0]     detail;
  } ctx_err_t;

  typedef enum logic [2:0] {
    SrcRead  = 3'd1,
    SrcWrite = 3'd2,
    SrcSum   = 3'd3
  } err_src_e;

  localparam int unsigned NumSources = 3;

endpackage
