// =============================================================================
// vz_bcu_pkg.sv : basis conversion unit geometry, timing and types
// =============================================================================

package vz_bcu_pkg;
  import vz_pkg::*;

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned Lanes      = 64;
  localparam int unsigned LaneW      = 6;
  localparam int unsigned NumCtx     = 2;
  localparam int unsigned CtxW       = 1;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned ChunkW     = LogNMax - LaneW;
  localparam int unsigned TermIdxW      = 6;
  localparam int unsigned TermCntW   = TermIdxW + 1;
  localparam int unsigned MaxTerms   = 64;

  // constant RAM: one bank per beat word, one row per beat
  localparam int unsigned ConstAddrW = 12;
  localparam int unsigned ConstBanks = BeatWords;
  localparam int unsigned ConstBankW = 4;
  localparam int unsigned ConstRows  = ConstWords / ConstBanks;

  // limb constants: terms of each context, addend kept beside
  localparam int unsigned CbufDepth  = NumCtx * MaxTerms;
  localparam int unsigned CbufAddrW  = CtxW + TermIdxW;

  // ===========================================================================
  // Arithmetic widths
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned PartW      = 16;
  localparam int unsigned ProdW      = 2 * PartW;
  localparam int unsigned LoW        = WordW + 2;   // one product, low word with carries
  localparam int unsigned AccLoW     = WordW + 8;   // 65 low words
  localparam int unsigned AccHiW     = WordW + 7;   // 64 high words
  localparam int unsigned XuW        = WordW + 8;   // sum bits 71:32
  localparam int unsigned TopW       = XuW - WordW; // sum bits 71:64
  localparam int unsigned YLoW       = WordW + 3;
  localparam int unsigned YHiW       = WordW + 1;
  localparam int unsigned YTopW      = WordW + 2;
  localparam int unsigned RecipW     = WordW + 2;   // floor(2^(33+k) / p)
  localparam int unsigned UW         = WordW + 5;
  localparam int unsigned RemW       = WordW + 3;
  localparam int unsigned NumSub     = 3;
  localparam int unsigned SpanW      = 2 * WordW;   // span of the residue helper
  // verilog_format: on

  // ===========================================================================
  // Pipeline timing, in cycles after the read grant
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LaneAt      = SpadRdLatency + 1;  // lane words, poison
  localparam int unsigned OperandAt   = LaneAt + 1;         // residues, limb constant
  localparam int unsigned MulAt       = OperandAt + 1;      // operand after the rescale add
  localparam int unsigned AccAt       = MulAt + 2;          // product into the accumulator
  localparam int unsigned SumAt       = AccAt + 1;          // full sum in the accumulator
  localparam int unsigned RedStages   = 11;
  localparam int unsigned AccChkAt    = SumAt + 2;          // product residues checked
  localparam int unsigned AccPushAt   = SumAt + RedStages;  // reduced result
  localparam int unsigned ModMulStages = 7;
  localparam int unsigned ScalePushAt = MulAt + ModMulStages;
  localparam int unsigned LastAt      = AccPushAt;
  // a scaling beat is granted this many cycles after the last accumulation
  // beat at the earliest, so that results still leave in order
  localparam int unsigned ScaleGap    = AccPushAt - ScalePushAt;
  // verilog_format: on

  // output buffer, sized above the read-to-write credit loop
  localparam int unsigned OutDepth = 32;
  localparam int unsigned OutCap   = OutDepth + 2;
  localparam int unsigned OutCntW  = $clog2(OutCap + 1);

  // scaled chunks written in one step
  localparam int unsigned ScaleCntW = TermCntW + ChunkW;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [1:0] {
    KindExt     = 2'd0,
    KindLinComb = 2'd1,
    KindRescale = 2'd2
  } kind_e;

  // decoded step
  typedef struct packed {
    logic [JobW-1:0]      job;
    logic [AttemptW-1:0]  attempt;
    logic [StepW-1:0]     step;
    logic [QueueW-1:0]    queue_index;
    logic [LogNW-1:0]     log_n;
    logic [PageW-1:0]     region;
    kind_e                kind;
    logic [ModIdxW-1:0]   first_mod;
    logic [ModIdxW-1:0]   src_mod;
    logic [LimbW-1:0]     limbs;
    logic [SrcCountW-1:0] sources;
    logic [SlotW-1:0]     slot_in;
    logic [SlotW-1:0]     slot_out;
    logic [SlotW-1:0]     slot_tmp;
    logic [AxiAddrW-1:0]  const_addr;
  } step_t;

  typedef enum logic [2:0] {
    SrcPrep   = 3'd0,
    SrcRead   = 3'd1,
    SrcScale  = 3'd2,
    SrcAcc    = 3'd3,
    SrcReduce = 3'd4,
    SrcWrite  = 3'd5
  } err_src_e;

  localparam int unsigned NumSources = 6;

  // word with its residue modulo 127
  typedef struct packed {
    logic [WordW-1:0] value;
    logic [ResW-1:0]  res;
  } rword_t;

  // modulus table entry as the unit keeps it
  typedef struct packed {
    logic [WordW-1:0] q;
    logic [WordW:0]   mu;
    logic [5:0]       k;
    logic [ResW-1:0]  res_q;
  } modulus_t;

  // reduction constants of the result modulus p:
  // 2^32 = g1*p + f1, 2^64 = g2*p + f2, recip = floor(2^(33+k) / p)
  typedef struct packed {
    logic [WordW-1:0]  f1;
    logic [WordW-1:0]  f2;
    logic [RecipW-1:0] recip;
    logic [ResW-1:0]   res_g1;
    logic [ResW-1:0]   res_g2;
  } fold_t;

  // constants seen by one reduction stage
  typedef struct packed {
    logic [WordW-1:0]  p;
    logic [ResW-1:0]   res_p;
    logic [5:0]        k;
    fold_t             fold;
  } red_mod_t;

  // one limb in flight: a scaled source limb or a result limb
  typedef struct packed {
    logic [JobW-1:0]     job;
    logic [AttemptW-1:0] attempt;
    logic [StepW-1:0]    step;
    logic [QueueW-1:0]   queue_index;
    logic [LimbW-1:0]    limb;
    logic                lead;
    logic                scale;
    logic                rescale;
    logic                after_scale;
    logic [LogNW-1:0]    log_n;
    logic [PageW-1:0]    region;
    logic [TermCntW-1:0] terms;
    logic [SlotW-1:0]    src_slot;
    logic [SlotW-1:0]    alt_slot;
    logic [SlotW-1:0]    dst_slot;
    modulus_t            modulus;
    fold_t               fold;
    rword_t              last_q;
    rword_t              half;
    rword_t              addend;
  } ctx_t;

  typedef struct packed {
    logic            valid;
    logic [CtxW-1:0] ctx;
    logic [7:0]      cause;
    logic [63:0]     detail;
  } ctx_err_t;

  // one read beat of 64 consecutive words of one source limb
  // A scaling beat is the only term of its limb, so the term that its error
  // detail names is kept apart and holds the source limb.
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic                scale;
    logic                radd;
    logic                first;
    logic                last;
    logic [TermIdxW-1:0] term;
    logic [TermIdxW-1:0] err_term;
    logic [ChunkW-1:0]   chunk;
    logic                half;
    logic                flip;
  } beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // residue modulo 127 of a value up to 64 bits wide
  function automatic logic [ResW-1:0] res_wide(input logic [SpanW-1:0] x);
    logic [10:0] sum;
    logic [7:0]  fold;
    sum = '0;
    for (int unsigned c = 0; c < SpanW; c += ResW) begin
      sum += 11'(ResW'(x >> c));
    end
    fold = 8'(sum[6:0]) + 8'(sum[10:7]);
    fold = 8'(fold[6:0]) + 8'(fold[7]);
    return (fold[6:0] == 7'h7f) ? 7'd0 : fold[6:0];
  endfunction

  // x * 2^n modulo 127 is a rotation of the seven residue bits
  function automatic logic [ResW-1:0] res_shl(input logic [ResW-1:0] x, input int unsigned n);
    return ResW'({x, x} >> (ResW - (n % ResW)));
  endfunction

  // (x + y) mod q with the residue of the result predicted
  function automatic rword_t mod_add(input rword_t x, input rword_t y, input rword_t q);
    logic   [WordW+1:0] red;
    rword_t             r;
    red   = {2'b0, x.value} + {2'b0, y.value} - {2'b0, q.value};
    r.res = vz_res_add(x.res, y.res);
    if (!red[WordW+1]) begin
      r.value = red[WordW-1:0];
      r.res   = vz_res_sub(r.res, q.res);
    end else begin
      r.value = x.value + y.value;
    end
    return r;
  endfunction

endpackage
