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
                    (is_xfer && (xfer_reserved || (xfer.mem_base_lo[9:0] != '0)));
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
  logic                 mod_fail;
  logic                 ext_fail;

  for (genvar m = 0; m < NumModuli; m++) begin : g_mod_range
    assign mod_range[m] = (ModEndW'(m) >= ModEndW'(s1_q.first_mod)) && (ModEndW'(m) < s1_q.mod_end);
  end

  assign mod_fail = (s1_q.mod_end > ModEndW'(NumModuli)) || ((mod_range & ~s1_q.mod_ok) != '0);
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
