// =============================================================================
// vz_cmd_valid.sv : descriptor validation rules, one beat per cycle
// =============================================================================

module vz_cmd_valid
  import vz_pkg::*;
  import vz_cmd_pkg::*;
#(
  parameter vz_cfg_t            Cfg         = VzDefaultCfg,
  parameter logic [NumExec-1:0] UnitPresent = '1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // fetched beats, in order per slot
  input  logic                                   beat_valid_i,
  input  logic        [FetchSlotW-1:0]           beat_slot_i,
  input  logic        [BeatW-1:0]                beat_idx_i,
  input  logic        [AxiDataW-1:0]             beat_data_i,

  // usable moduli per log N
  input  logic        [NumModuli-1:0][NumLogN-1:0] logn_ok_i,

  // results, two cycles after the beat
  output logic                                   out_valid_o,
  output logic        [FetchSlotW-1:0]           out_slot_o,
  output logic        [BeatW-1:0]                out_beat_o,
  output logic        [NumRules:1]               out_fail_o,
  output logic                                   out_active_o,
  output step_info_t                             out_info_o,
  output job_hdr_t                               out_hdr_o
);

  // verilog_format: off
  localparam int unsigned NumPages  = Cfg.SpadRows / PageRows;
  localparam int unsigned WinW      = AxiAddrW + 2;
  localparam int unsigned RangeW    = SlotW + 1;
  localparam int unsigned ModEndW   = LimbW + 1;
  // verilog_format: on

  // ===========================================================================
  // Header fields held per fetch slot
  // ===========================================================================

  typedef struct packed {
    logic [LogNW-1:0]    log_n;
    logic [StepW-1:0]    step_count;
    logic [SlotW-1:0]    region_slots;
    logic [WinW-1:0]     win_base;
    logic [WinW-1:0]     win_end;
  } slot_hdr_t;

  slot_hdr_t [NumFetchSlots-1:0] slot_hdr_q;
  slot_hdr_t                     sh;
  // the checksum word is checked in the fetch pipeline
  /* verilator lint_off UNUSEDSIGNAL */
  desc_hdr_t                     hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          is_hdr;
  logic [WinW-1:0]               hdr_win_base;
  logic [WinW-1:0]               hdr_win_end;

  assign hdr          = desc_hdr_t'(beat_data_i);
  assign is_hdr       = (beat_idx_i == '0);
  assign sh           = slot_hdr_q[beat_slot_i];
  assign hdr_win_base = WinW'({hdr.window_base_hi, hdr.window_base_lo});
  assign hdr_win_end  = hdr_win_base + WinW'({hdr.window_len_kib, 10'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hdr_q <= '0;
    end else if (beat_valid_i && is_hdr) begin
      slot_hdr_q[beat_slot_i].log_n        <= hdr.log_n;
      slot_hdr_q[beat_slot_i].step_count   <= hdr.step_count;
      slot_hdr_q[beat_slot_i].region_slots <= hdr.region_slots;
      slot_hdr_q[beat_slot_i].win_base     <= hdr_win_base;
      slot_hdr_q[beat_slot_i].win_end      <= hdr_win_end;
    end
  end

  // ===========================================================================
  // Stage 1: header rules
  // ===========================================================================

  logic [11:0] hdr_pages;
  logic        hdr_logn_bad;
  logic [5:1]  hdr_fail;

  assign hdr_logn_bad = (hdr.log_n < LogNW'(LogNMin)) || (hdr.log_n > LogNW'(LogNMax));
  assign hdr_pages    = 12'(hdr.region_slots) << (hdr.log_n[2:0] - 3'(LogNMin % 8));

  always_comb begin
    hdr_fail    = '0;
    hdr_fail[1] = hdr_logn_bad;
    hdr_fail[2] = (hdr.step_count == '0);
    hdr_fail[3] = (hdr.region_slots == '0) || (32'(hdr_pages) > NumPages);
    hdr_fail[4] = (hdr.reserved != '0) || (hdr.reserved5 != '0) || (hdr.reserved2 != '0) ||
                  (hdr.reserved1b != '0) || (hdr.reserved1a != '0) || (hdr.reserved1 != '0);
    hdr_fail[5] = (hdr.window_base_lo[9:0] != '0) ||
                  (hdr_win_end > WinW'(64'h1 << AxiAddrW));
  end

  // ===========================================================================
  // Stage 1: step rules
  // ===========================================================================

  step_common_t       cmn;
  // record views of one beat, fields without a rule are not read
  /* verilator lint_off UNUSEDSIGNAL */
  ntt_rec_t           ntt;
  xfer_rec_t          xfer;
  vmu_rec_t           vmu;
  aut_rec_t           aut;
  bcu_rec_t           bcu;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [StepW-1:0]   step;
  logic               active;
  logic [ExecW:0]     op_unit;
  logic               op_known;
  logic               is_ntt;
  logic               is_xfer;
  logic               is_load;

  assign cmn      = step_common_t'(beat_data_i[2*WordW-1:0]);
  assign ntt      = ntt_rec_t'(beat_data_i);
  assign xfer     = xfer_rec_t'(beat_data_i);
  assign vmu      = vmu_rec_t'(beat_data_i);
  assign aut      = aut_rec_t'(beat_data_i);
  assign bcu      = bcu_rec_t'(beat_data_i);
  assign step     = beat_idx_i - 1'b1;
  assign active   = !is_hdr && (step < sh.step_count);
  assign op_unit  = vz_op_unit(cmn.opcode);
  assign op_known = op_unit[ExecW];
  assign is_ntt   = (cmn.opcode == OpNttFwd) || (cmn.opcode == OpNttInv);
  assign is_xfer  = (cmn.opcode == OpLoad) || (cmn.opcode == OpStore);
  assign is_load  = (cmn.opcode == OpLoad);

  // NTT slot ranges
  logic [RangeW-1:0] cnt;
  logic [RangeW-1:0] in_lo;
  logic [RangeW-1:0] out_lo;
  logic [RangeW-1:0] tmp_lo;
  logic [RangeW-1:0] tmp2_lo;
  logic              odd_passes;
  logic              need_tmp2;

  // passes P = ceil(L/2) is odd for L = 4k+1 and 4k+2
  assign odd_passes = (sh.log_n[1:0] == 2'd1) || (sh.log_n[1:0] == 2'd2);
  assign cnt        = RangeW'(cmn.limb_count);
  assign in_lo      = RangeW'(ntt.slot_in);
  assign out_lo     = RangeW'(ntt.slot_out);
  assign tmp_lo     = RangeW'(ntt.slot_tmp);
  assign tmp2_lo    = RangeW'(ntt.slot_tmp2);
  assign need_tmp2  = odd_passes && (ntt.slot_out == ntt.slot_in);

  function automatic logic overlap(input logic [RangeW-1:0] a, input logic [RangeW-1:0] b,
                                   input logic [RangeW-1:0] n);
    return ((a < b + n) && (b < a + n));
  endfunction

  function automatic logic past_end(input logic [RangeW-1:0] a, input logic [RangeW-1:0] n,
                                    input logic [SlotW-1:0] slots);
    return ((RangeW + 1)'(a) + (RangeW + 1)'(n) > (RangeW + 1)'(slots));
  endfunction

  // address quads
  function automatic logic quad_bad(input logic [1:0] mode, input logic [4:0] rc_bits,
                                    input logic [WordW-1:0] index, input logic [WordW-1:0] incr,
                                    input logic [WordW-1:0] mod_len);
    logic bad;
    bad = (mode == 2'd3);
    if (mode == ModeModulo) begin
      bad = (mod_len == '0) || (index >= mod_len) || (incr >= mod_len);
    end
    if (mode == ModeRevCarry) begin
      bad = (rc_bits == '0);
    end
    return bad;
  endfunction

  logic [WinW-1:0] ext_base;
  logic [WinW-1:0] ext_end;

  assign ext_base = WinW'({xfer.extent_base_hi, xfer.extent_base_lo});
  assign ext_end  = ext_base + WinW'({xfer.extent_len_kib, 10'b0});

  logic cmn_reserved;
  logic ntt_reserved;
  logic xfer_reserved;

  assign cmn_reserved  = (cmn.reserved0 != '0) || (cmn.reserved1a != '0) ||
                         (cmn.reserved1b != '0);
  assign ntt_reserved  = (ntt.reserved != '0);
  assign xfer_reserved = (xfer.reserved2a != '0) || (xfer.reserved2b != '0) ||
                         (xfer.reserved2c != '0) || (xfer.reserved4 != '0) ||
                         (xfer.reserved13 != '0) || (xfer.reserved15 != '0);

  // ===========================================================================
  // Stage 1: vector, automorphism and conversion rules
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned SpanW    = 11;
  localparam int unsigned ConstW   = 14;
  localparam int unsigned SrcKibW  = 22;
  // verilog_format: on

  logic is_vmu;
  logic is_aut;
  logic is_bcu;
  logic vmu_two;
  logic vmu_terms;
  logic vmu_key;
  logic vmu_mulc;
  logic bcu_ext;
  logic bcu_rescale;
  logic bcu_lincomb;

  assign is_vmu      = (op_unit == {1'b1, ExecW'(ExecVmu)});
  assign is_aut      = (cmn.opcode == OpAut);
  assign is_bcu      = (op_unit == {1'b1, ExecW'(ExecBcu)});
  assign vmu_two     = (cmn.opcode == OpVmuAdd) || (cmn.opcode == OpVmuSub) ||
                       (cmn.opcode == OpVmuMul) || (cmn.opcode == OpVmuMac);
  assign vmu_terms   = (cmn.opcode == OpVmuMac) || (cmn.opcode == OpVmuMacKey);
  assign vmu_key     = (cmn.opcode == OpVmuMacKey);
  assign vmu_mulc    = (cmn.opcode == OpVmuMulC);
  assign bcu_ext     = (cmn.opcode == OpBcuExt);
  assign bcu_rescale = (cmn.opcode == OpBcuRescale);
  assign bcu_lincomb = (cmn.opcode == OpBcuLinComb);

  function automatic logic span_past(input logic [SlotW-1:0] lo, input logic [SpanW-1:0] n,
                                     input logic [SlotW-1:0] slots);
    return ((SpanW + 1)'(lo) + (SpanW + 1)'(n) > (SpanW + 1)'(slots));
  endfunction

  function automatic logic span_overlap(input logic [SlotW-1:0] a, input logic [SpanW-1:0] na,
                                        input logic [SlotW-1:0] b, input logic [SpanW-1:0] nb);
    return ((SpanW + 1)'(a) < (SpanW + 1)'(b) + (SpanW + 1)'(nb)) &&
           ((SpanW + 1)'(b) < (SpanW + 1)'(a) + (SpanW + 1)'(na));
  endfunction

  // vector operand spans
  logic [SpanW-1:0] limbs;
  logic [SpanW-1:0] vmu_opnd;
  logic [SpanW-1:0] key_span;

  assign limbs    = SpanW'(cmn.limb_count);
  assign vmu_opnd = vmu_terms ? SpanW'(cmn.limb_count) * SpanW'(vmu.terms) : limbs;
  assign key_span = SpanW'(vmu.key_slots);

  logic vmu_past;
  logic vmu_shape;

  assign vmu_past = span_past(vmu.slot_a, vmu_opnd, sh.region_slots) ||
                    (vmu_two && span_past(vmu.slot_b, vmu_opnd, sh.region_slots)) ||
                    span_past(vmu.slot_out, limbs, sh.region_slots) ||
                    (vmu_key && span_past(vmu.slot_out2, limbs, sh.region_slots)) ||
                    (vmu_key && span_past(vmu.key_slot, key_span, sh.region_slots));

  assign vmu_shape = (vmu_terms && (vmu.terms == '0)) || (!vmu_terms && (vmu.terms != '0)) ||
                     (vmu_key && ((vmu.key_slots == '0) ||
                                  span_overlap(vmu.key_slot, key_span, vmu.slot_a, vmu_opnd) ||
                                  span_overlap(vmu.key_slot, key_span, vmu.slot_out, limbs) ||
                                  span_overlap(vmu.key_slot, key_span, vmu.slot_out2, limbs) ||
                                  span_overlap(vmu.slot_out2, limbs, vmu.slot_out, limbs)));

  // automorphism
  logic aut_past;
  logic aut_bad;

  assign aut_past = span_past(aut.slot_in, limbs, sh.region_slots) ||
                    span_past(aut.slot_out, limbs, sh.region_slots);
  assign aut_bad  = !aut.k[0] || (32'(aut.k) >= (32'd2 << sh.log_n)) ||
                    span_overlap(aut.slot_out, limbs, aut.slot_in, limbs);

  // basis conversion spans
  logic [SpanW-1:0] bcu_in;
  logic [SpanW-1:0] bcu_out;
  logic [SpanW-1:0] bcu_src;

  assign bcu_src = SpanW'(bcu.src_count);
  assign bcu_in  = bcu_rescale ? limbs : bcu_src;
  assign bcu_out = bcu_rescale ? limbs - SpanW'(1) : limbs;

  logic bcu_past;
  logic bcu_bad;

  assign bcu_past = span_past(bcu.slot_in, bcu_in, sh.region_slots) ||
                    span_past(bcu.slot_out, bcu_out, sh.region_slots) ||
                    (bcu_ext && span_past(bcu.slot_tmp, bcu_src, sh.region_slots));

  // constant block words and key material length
  logic [ConstW-1:0]  const_words;
  logic [ConstW-1:0]  const_bursts;
  logic [SrcKibW-1:0] key_kib;
  logic [SrcKibW-1:0] src_kib;

  always_comb begin
    const_words = '0;
    case (cmn.opcode)
      OpVmuMulC:    const_words = ConstW'({cmn.limb_count, 1'b0});
      OpBcuExt:     const_words = ConstW'(bcu.src_count) * (ConstW'(cmn.limb_count) + ConstW'(1));
      OpBcuLinComb: const_words = ConstW'(cmn.limb_count) * (ConstW'(bcu.src_count) + ConstW'(1));
      OpBcuRescale: const_words = ConstW'(3) * (ConstW'(cmn.limb_count) - ConstW'(1));
      default:      const_words = '0;
    endcase
  end

  // every burst of a block or key limb has its trailer in the next KiB
  assign const_bursts = (const_words + ConstW'(255)) >> 8;
  assign key_kib      = ((SrcKibW'(cmn.limb_count) * SrcKibW'(vmu.terms)) << (sh.log_n - LogNW'(7))) +
                        SrcKibW'(cmn.limb_count);
  assign src_kib      = vmu_key ? key_kib : SrcKibW'(const_bursts) + 1'b1;

  logic [WinW-1:0] src_base;
  logic            has_src;

  assign has_src  = vmu_mulc || vmu_key || is_bcu;
  assign src_base = is_bcu ? WinW'({bcu.const_addr_hi, bcu.const_addr_lo}) :
                             WinW'({vmu.src_addr_hi, vmu.src_addr_lo});

  assign bcu_bad  = ((bcu_ext || bcu_lincomb) &&
                     ((bcu.src_count == '0) || (bcu.src_count > SrcCountW'(MaxLimbs)))) ||
                    (bcu_rescale && (bcu.src_count != '0)) ||
                    (32'(const_words) > ConstWords) ||
                    span_overlap(bcu.slot_out, bcu_out, bcu.slot_in, bcu_in) ||
                    (bcu_ext && (span_overlap(bcu.slot_tmp, bcu_src, bcu.slot_in, bcu_in) ||
                                 span_overlap(bcu.slot_tmp, bcu_src, bcu.slot_out, bcu_out)));

  logic vmu_reserved;
  logic aut_reserved;
  logic bcu_reserved;

  assign vmu_reserved = (vmu.reserved != '0) || (vmu.reserved6 != '0) ||
                        (vmu.reserved5 != '0) || (vmu.reserved3 != '0) ||
                        (!vmu_two && (vmu.slot_b != '0)) ||
                        (!vmu_key && ((vmu.slot_out2 != '0) || (vmu.key_slot != '0) ||
                                      (vmu.key_slots != '0))) ||
                        (!vmu_key && !vmu_mulc && ({vmu.src_addr_hi, vmu.src_addr_lo} != '0));
  assign aut_reserved = (aut.reserved != '0) || (aut.reserved3 != '0) || (aut.reserved2 != '0);
  assign bcu_reserved = (bcu.reserved != '0) || (bcu.reserved5 != '0) ||
                        (bcu.reserved3b != '0) || (bcu.reserved3a != '0) ||
                        (bcu.reserved2 != '0) ||
                        (!bcu_ext && ((bcu.slot_tmp != '0) || (bcu.src_mod != '0)));

  logic [NumRules:6] step_fail;
  logic [ModEndW-1:0] mod_end;

  assign mod_end = ModEndW'(cmn.first_mod) + ModEndW'(cmn.limb_count);

  always_comb begin
    step_fail     = '0;
    step_fail[6]  = !op_known || !UnitPresent[op_unit[ExecW-1:0]];
    step_fail[7]  = (cmn.limb_count == '0) || (cmn.limb_count > LimbW'(MaxLimbs));
    step_fail[9]  = cmn.has_producer && (cmn.producer >= step);
    if (is_ntt) begin
      step_fail[10] = past_end(in_lo, cnt, sh.region_slots) ||
                      past_end(out_lo, cnt, sh.region_slots) ||
                      past_end(tmp_lo, cnt, sh.region_slots) ||
                      (need_tmp2 && past_end(tmp2_lo, cnt, sh.region_slots));
      step_fail[11] = overlap(tmp_lo, in_lo, cnt) || overlap(tmp_lo, out_lo, cnt) ||
                      ((out_lo != in_lo) && overlap(out_lo, in_lo, cnt)) ||
                      (need_tmp2 && (overlap(tmp2_lo, in_lo, cnt) ||
                                     overlap(tmp2_lo, tmp_lo, cnt)));
    end
    if (is_xfer) begin
      step_fail[12] = quad_bad(xfer.mem_mode, xfer.mem_rc_bits, xfer.mem_index, xfer.mem_incr,
                               xfer.mem_mod_len) ||
        quad_bad(xfer.reg_mode, xfer.reg_rc_bits, xfer.reg_index, xfer.reg_incr, xfer.reg_mod_len);
    end
    step_fail[13] = cmn_reserved || (is_ntt && ntt_reserved) ||
                    (is_xfer && (xfer_reserved || (xfer.mem_base_lo[9:0] != '0))) ||
                    (is_vmu && vmu_reserved) || (is_aut && aut_reserved) ||
                    (is_bcu && bcu_reserved);
    step_fail[15] = (is_vmu && vmu_past) || (is_aut && aut_past) || (is_bcu && bcu_past);
    step_fail[16] = is_vmu && vmu_shape;
    step_fail[18] = is_aut && aut_bad;
    step_fail[19] = is_bcu && bcu_bad;
    step_fail[20] = bcu_rescale && (cmn.limb_count == LimbW'(1));
    step_fail[21] = (vmu_terms || is_bcu) && cmn.has_producer && !cmn.sync_whole;
  end

  // moduli usable at the descriptor's log N
  logic [NumModuli-1:0] mod_ok;
  logic [2:0]           logn_sel;

  assign logn_sel = sh.log_n[2:0] - 3'(LogNMin % 8);

  for (genvar m = 0; m < NumModuli; m++) begin : g_mod_ok
    assign mod_ok[m] = (logn_sel < 3'(NumLogN)) && logn_ok_i[m][logn_sel];
  end

  // ===========================================================================
  // Stage 1 registers
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic [FetchSlotW-1:0] slot;
    logic [BeatW-1:0]     beat;
    logic                 active;
    logic [NumRules:1]    fail;
    logic                 is_load;
    logic [ModIdxW-1:0]   first_mod;
    logic [ModEndW-1:0]   mod_end;
    logic [NumModuli-1:0] mod_ok;
    logic [WinW-1:0]      ext_base;
    logic [WinW-1:0]      ext_end;
    logic                 has_src;
    logic                 src_unaligned;
    logic [WinW-1:0]      src_base;
    logic [SrcKibW-1:0]   src_kib;
    logic                 src_mods;
    logic [ModIdxW-1:0]   src_mod;
    logic [ModEndW-1:0]   src_mod_end;
    logic [WinW-1:0]      win_base;
    logic [WinW-1:0]      win_end;
    step_info_t           info;
    job_hdr_t             hdr;
  } s1_t;

  s1_t s1_d;
  s1_t s1_q;

  always_comb begin
    s1_d                 = '0;
    s1_d.valid           = beat_valid_i;
    s1_d.slot            = beat_slot_i;
    s1_d.beat            = beat_idx_i;
    s1_d.active          = active;
    s1_d.is_load         = is_load;
    s1_d.first_mod       = cmn.first_mod;
    s1_d.mod_end         = mod_end;
    s1_d.mod_ok          = mod_ok;
    s1_d.ext_base        = ext_base;
    s1_d.ext_end         = ext_end;
    s1_d.has_src         = has_src;
    s1_d.src_unaligned   = (src_base[9:0] != '0);
    s1_d.src_base        = src_base;
    s1_d.src_kib         = src_kib;
    s1_d.src_mods        = bcu_ext;
    s1_d.src_mod         = bcu.src_mod;
    s1_d.src_mod_end     = ModEndW'(bcu.src_mod) + ModEndW'(bcu.src_count);
    s1_d.win_base        = sh.win_base;
    s1_d.win_end         = sh.win_end;
    s1_d.info.unit       = op_unit[ExecW-1:0];
    s1_d.info.has_producer = cmn.has_producer;
    s1_d.info.producer   = cmn.producer;
    s1_d.info.sync_whole = cmn.sync_whole;
    s1_d.info.barrier    = cmn.barrier;
    s1_d.info.limb_count = cmn.limb_count;
    if (is_hdr) begin
      s1_d.fail[5:1] = hdr_fail;
    end else if (active) begin
      s1_d.fail[NumRules:6] = step_fail;
    end
    s1_d.hdr.job_tag        = hdr.job_tag;
    s1_d.hdr.log_n          = hdr.log_n;
    s1_d.hdr.step_count     = hdr.step_count;
    s1_d.hdr.wait_prev      = hdr.wait_prev;
    s1_d.hdr.region_slots   = hdr.region_slots;
    s1_d.hdr.pages          = PageCntW'(hdr_pages);
    s1_d.hdr.wdog_budget    = hdr.wdog_budget;
    s1_d.hdr.window_base    = {hdr.window_base_hi, hdr.window_base_lo};
    s1_d.hdr.window_len_kib = hdr.window_len_kib;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else begin
      s1_q <= s1_d;
    end
  end

  // ===========================================================================
  // Stage 2: modulus range and extent overlap
  // ===========================================================================

  logic [NumModuli-1:0] mod_range;
  logic [NumModuli-1:0] src_range;
  logic                 mod_fail;
  logic                 src_mod_fail;
  logic                 ext_fail;
  logic [WinW-1:0]      src_end;
  logic                 src_fail;

  for (genvar m = 0; m < NumModuli; m++) begin : g_mod_range
    assign mod_range[m] = (ModEndW'(m) >= ModEndW'(s1_q.first_mod)) && (ModEndW'(m) < s1_q.mod_end);
  end

  for (genvar m = 0; m < NumModuli; m++) begin : g_src_range
    assign src_range[m] = (ModEndW'(m) >= ModEndW'(s1_q.src_mod)) &&
                          (ModEndW'(m) < s1_q.src_mod_end);
  end

  assign mod_fail = (s1_q.mod_end > ModEndW'(NumModuli)) || ((mod_range & ~s1_q.mod_ok) != '0);
  assign src_mod_fail = s1_q.src_mods && ((s1_q.src_mod_end > ModEndW'(NumModuli)) ||
                                          ((src_range & ~s1_q.mod_ok) != '0));

  // key material and constant blocks stay below 2^48 and clear of the window
  assign src_end  = s1_q.src_base + WinW'({s1_q.src_kib, 10'b0});
  assign src_fail = s1_q.has_src &&
                    (s1_q.src_unaligned || (src_end > WinW'(64'h1 << AxiAddrW)) ||
                     ((s1_q.win_end != s1_q.win_base) && (s1_q.src_base < s1_q.win_end) &&
                      (s1_q.win_base < src_end)));
  assign ext_fail = s1_q.is_load && (s1_q.ext_end != s1_q.ext_base) &&
                    (s1_q.win_end != s1_q.win_base) &&
                    (s1_q.ext_base < s1_q.win_end) && (s1_q.win_base < s1_q.ext_end);

  typedef struct packed {
    logic                  valid;
    logic [FetchSlotW-1:0] slot;
    logic [BeatW-1:0]      beat;
    logic                  active;
    logic [NumRules:1]     fail;
    step_info_t            info;
    job_hdr_t              hdr;
  } s2_t;

  s2_t s2_d;
  s2_t s2_q;

  always_comb begin
    s2_d        = '0;
    s2_d.valid  = s1_q.valid;
    s2_d.slot   = s1_q.slot;
    s2_d.beat   = s1_q.beat;
    s2_d.active = s1_q.active;
    s2_d.fail   = s1_q.fail;
    s2_d.info   = s1_q.info;
    s2_d.hdr    = s1_q.hdr;
    if (s1_q.active) begin
      s2_d.fail[8]  = mod_fail;
      s2_d.fail[14] = ext_fail;
      s2_d.fail[17] = src_fail;
      s2_d.fail[19] = s1_q.fail[19] || src_mod_fail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q <= s2_d;
    end
  end

  assign out_valid_o  = s2_q.valid;
  assign out_slot_o   = s2_q.slot;
  assign out_beat_o   = s2_q.beat;
  assign out_fail_o   = s2_q.fail;
  assign out_active_o = s2_q.active;
  assign out_info_o   = s2_q.info;
  assign out_hdr_o    = s2_q.hdr;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_beat_no_x: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(beat_valid_i));

  a_hdr_only_rules: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (out_beat_o == '0) |-> (out_fail_o[NumRules:6] == '0));

  a_step_only_rules: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && (out_beat_o != '0) |-> (out_fail_o[5:1] == '0));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
