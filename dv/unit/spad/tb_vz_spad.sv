// =============================================================================
// tb_vz_spad.sv : scratchpad unit testbench with reference memory
// =============================================================================

module tb_vz_spad;
  import vz_pkg::*;

  localparam vz_cfg_t Cfg = VzSimCfg;
  localparam int unsigned NumRd = 3;
  localparam int unsigned NumWr = 3;
  // seven lost cycles and one rest cycle after a yield, beside any requests
  localparam int XferBound = int'(SpadYieldAfter) + 1;
  localparam int Groups = int'(SpadGroups);
  localparam int Rows = int'(Cfg.SpadRows);
  localparam int Pages = Rows / int'(PageRows);
  localparam int RdBound = NumRd + 2;
  localparam int WrBound = NumWr + 2;
  localparam int Latency = int'(SpadRdLatency);
  localparam int WrToRd = int'(SpadWrToRd);
  localparam int HistDepth = 8;
  localparam int MaxCycles = 400000;
  localparam int HalfClk = 5;

  typedef int int_q_t[$];

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;
  vz_regs_t                 regs;
  spad_rd_req_t [NumRd-1:0] rd_req;
  logic         [NumRd-1:0] rd_gnt;
  spad_rd_rsp_t [NumRd-1:0] rd_rsp;
  spad_wr_req_t [NumWr-1:0] wr_req;
  logic         [NumWr-1:0] wr_gnt;
  spad_rd_req_t             xr_req;
  logic         [Groups-1:0] xr_gnt;
  spad_rd_rsp_t             xr_rsp;
  spad_wr_req_t             xw_req;
  logic         [Groups-1:0] xw_gnt;
  logic                     clear_done;
  logic         [      7:0] ecc_corr;
  err_event_t               err_event;

  initial begin
    clk = 1'b0;
    forever #HalfClk clk = ~clk;
  end

  vz_spad #(
    .Cfg          (Cfg),
    .NumRdCompute (NumRd),
    .NumWrCompute (NumWr),
    .XferWaitBound(XferBound)
  ) u_spad (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .regs_i       (regs),
    .rd_req_i     (rd_req),
    .rd_gnt_o     (rd_gnt),
    .rd_rsp_o     (rd_rsp),
    .wr_req_i     (wr_req),
    .wr_gnt_o     (wr_gnt),
    .xfer_rd_req_i(xr_req),
    .xfer_rd_gnt_o(xr_gnt),
    .xfer_rd_rsp_o(xr_rsp),
    .xfer_wr_req_i(xw_req),
    .xfer_wr_gnt_o(xw_gnt),
    .clear_done_o (clear_done),
    .ecc_corr_o  (ecc_corr),
    .err_event_o (err_event)
  );

  int cyc;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  initial begin
    #(MaxCycles * 2 * HalfClk);
    close_test(1);
    $display("watchdog: %0d cycles", MaxCycles);
    $fatal(1);
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  int n_pass;
  int n_fail;

  `define VZ_SELECT_FAILED n_fail
  `include "vz_unit_select.svh"

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 30) begin
        $display("FAIL [cycle %0d] %s", cyc, what);
      end
    end
  endfunction

  // ===========================================================================
  // RAM access for fault injection and checks
  // ===========================================================================

  typedef enum logic [1:0] {
    AccIdle,
    AccPeek,
    AccXor
  } acc_op_e;

  acc_op_e             acc_op  [NumBanks];
  int                  acc_row [NumBanks];
  logic    [CodeW-1:0] acc_mask[NumBanks];
  logic    [CodeW-1:0] acc_data[NumBanks];

  // each bank applies its operation between clock edges
  for (genvar b = 0; b < NumBanks; b++) begin : g_acc
    initial acc_op[b] = AccIdle;

    always @(negedge clk) begin
      #2;
      if (acc_op[b] == AccPeek) begin
        acc_data[b] = u_spad.g_bank[b].u_ram.mem[acc_row[b]];
      end else if (acc_op[b] == AccXor) begin
        u_spad.g_bank[b].u_ram.mem[acc_row[b]] ^= acc_mask[b];
      end
      acc_op[b] = AccIdle;
    end
  end

  // main sequence acts late in the cycle, after the engine and the accessors
  task automatic step(input int n = 1);
    repeat (n) begin
      @(negedge clk);
      #4;
    end
  endtask

  function automatic logic [CodeW-1:0] bit_mask(input int pos);
    return CodeW'(1) << pos;
  endfunction

  function automatic logic [CodeW-1:0] two_bit_mask();
    int p0;
    int p1;
    p0 = $urandom_range(0, CodeW - 1);
    do begin
      p1 = $urandom_range(0, CodeW - 1);
    end while (p1 == p0);
    return bit_mask(p0) | bit_mask(p1);
  endfunction

  // ===========================================================================
  // Reference memory
  // ===========================================================================

  // Every word keeps its last writes with their grant cycles, so a read can
  // accept any value the specification allows: the newest write granted
  // SpadWrToRd or more cycles before the read, or a later one up to the read.
  typedef enum logic [1:0] {
    FlipNone,
    FlipSingle,
    FlipDouble
  } flip_e;

  typedef struct packed {
    int               t;
    logic [WordW-1:0] v;
    flip_e            flip;
  } ent_t;

  ent_t hist[int][$];

  function automatic int word_of(input int bank, input int row);
    return row * NumBanks + bank;
  endfunction

  function automatic logic [WordW-1:0] model_value(input int w);
    if (hist.exists(w) && hist[w].size() > 0) begin
      return hist[w][0].v;
    end
    return '0;
  endfunction

  function automatic void model_write(input int w, input int t, input logic [WordW-1:0] v);
    ent_t e;
    e.t    = t;
    e.v    = v;
    e.flip = FlipNone;
    hist[w].push_front(e);
    if (hist[w].size() > HistDepth) begin
      void'(hist[w].pop_back());
    end
  endfunction

  function automatic void model_mark(input int w, input flip_e kind);
    ent_t e;
    if (!hist.exists(w) || hist[w].size() == 0) begin
      e.t    = -1000;
      e.v    = '0;
      e.flip = kind;
      hist[w].push_front(e);
    end else begin
      hist[w][0].flip = kind;
    end
  endfunction

  // corrected-word count window, as a range where a race leaves it open
  int ecc_sum;
  int ecc_min;
  int ecc_max;

  function automatic void check_read(input int c, input int t, input int bank, input int row,
                                     input logic [WordW-1:0] data, input logic poison);
    int w;
    bit base;
    bit hit_clean;
    bit hit_single;
    bit hit_double;
    ent_t cands[$];
    ent_t e;

    w    = word_of(bank, row);
    base = 1'b0;
    if (hist.exists(w)) begin
      foreach (hist[w][i]) begin
        if (hist[w][i].t <= t) begin
          cands.push_back(hist[w][i]);
          if (hist[w][i].t <= t - WrToRd) begin
            base = 1'b1;
            break;
          end
        end
      end
    end
    if (!base) begin
      e.t    = -1000;
      e.v    = '0;
      e.flip = FlipNone;
      cands.push_back(e);
    end

    hit_clean  = 1'b0;
    hit_single = 1'b0;
    hit_double = 1'b0;
    foreach (cands[i]) begin
      if (cands[i].flip == FlipDouble) begin
        hit_double |= poison;
      end else if (!poison && cands[i].v == data) begin
        if (cands[i].flip == FlipSingle) begin
          hit_single = 1'b1;
        end else begin
          hit_clean = 1'b1;
        end
      end
    end

    check(hit_clean || hit_single || hit_double, $sformatf(
          "read client %0d granted %0d bank %0d row %0d: data %h poison %0b, model %h",
          c,
          t,
          bank,
          row,
          data,
          poison,
          cands[0].v
          ));
    if (hit_single && !hit_clean) begin
      ecc_min++;
    end
    if (hit_single) begin
      ecc_max++;
    end
  endfunction

  // ===========================================================================
  // Request patterns
  // ===========================================================================

  typedef enum int {
    PatQuarter,
    PatHalf,
    PatRow64,
    PatRow128,
    PatStride,
    PatInterleave
  } pat_e;

  // region-relative word addresses of one request of an NTT-shaped pattern
  function automatic int_q_t pattern(input pat_e kind, input int log_n, input int slot, input int k,
                                     input int stride_log);
    int_q_t rels;
    int     n;
    int     base;
    n    = 1 << log_n;
    base = slot * n;
    case (kind)
      PatQuarter: begin
        for (int q = 0; q < 4; q++) begin
          for (int j = 0; j < 16; j++) begin
            rels.push_back(base + 16 * k + j + q * (n / 4));
          end
        end
      end
      PatHalf: begin
        for (int h = 0; h < 2; h++) begin
          for (int j = 0; j < 32; j++) begin
            rels.push_back(base + 32 * k + j + h * (n / 2));
          end
        end
      end
      PatRow64: begin
        for (int j = 0; j < 64; j++) begin
          rels.push_back(base + 64 * k + j);
        end
      end
      PatRow128: begin
        for (int j = 0; j < 128; j++) begin
          rels.push_back(base + 128 * k + j);
        end
      end
      PatInterleave: begin
        for (int g = 0; g < 4; g++) begin
          for (int j = 0; j < 16; j++) begin
            rels.push_back(base + 128 * (k / 2) + 32 * g + 16 * (k % 2) + j);
          end
        end
      end
      default: begin
        for (int h = 0; h < 2; h++) begin
          for (int j = 0; j < 32; j++) begin
            rels.push_back(base + 32 * k + j + h * (1 << stride_log));
          end
        end
      end
    endcase
    return rels;
  endfunction

  // requests of one pattern kind per transform
  function automatic int pattern_count(input pat_e kind, input int log_n, input int stride_log);
    case (kind)
      PatRow128: return (1 << log_n) / 128;
      PatStride: return (1 << log_n) / (2 << stride_log) * (1 << stride_log) / 32;
      default:   return (1 << log_n) / 64;
    endcase
  endfunction

  // k-th request of a stride pattern, skipping groups already in the upper half
  function automatic int stride_k(input int k, input int stride_log);
    int groups;
    groups = (1 << stride_log) / 32;
    return (k / groups) * 2 * groups + (k % groups);
  endfunction

  function automatic bit distinct_banks(input int_q_t rels);
    logic [NumBanks-1:0] seen;
    logic [BankW-1:0]    bank;
    seen = '0;
    foreach (rels[i]) begin
      bank = vz_skew_bank(RelAddrW'(rels[i]));
      if (seen[bank]) begin
        return 1'b0;
      end
      seen[bank] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic spad_rd_req_t rd_from_words(input int page, input int_q_t rels);
    spad_rd_req_t             r;
    logic         [BankW-1:0] bank;
    r       = '0;
    r.valid = 1'b1;
    foreach (rels[i]) begin
      bank        = vz_skew_bank(RelAddrW'(rels[i]));
      r.en[bank]  = 1'b1;
      r.row[bank] = vz_spad_row(PageW'(page), RelAddrW'(rels[i]));
    end
    return r;
  endfunction

  function automatic spad_wr_req_t wr_from_rd(input spad_rd_req_t r);
    spad_wr_req_t w;
    w       = '0;
    w.valid = r.valid;
    w.en    = r.en;
    w.row   = r.row;
    for (int b = 0; b < NumBanks; b++) begin
      w.data[b] = $urandom();
    end
    return w;
  endfunction

  // ===========================================================================
  // Client stimulus
  // ===========================================================================

  typedef enum int {
    TrafficRandom,
    TrafficFullRow,
    TrafficSweep,
    TrafficRate,
    TrafficShaped,
    TrafficPartial,
    TrafficHold,
    TrafficHalt
  } traffic_e;

  traffic_e traffic;
  bit       rd_on       [NumRd];
  bit       wr_on       [NumWr];
  // transfer clients: one held beat per group of xfer_mask, a new one with
  // xfer_pct
  bit       xr_on;
  bit       xw_on;
  int       xfer_pct;
  logic [SpadGroups-1:0] xfer_mask;
  // shaped compute traffic: the NTT's patterns on client 0, full sides on 1
  bit       ntt_on;
  bit       full_on;
  // partial compute traffic: clients 0 and 1 both keep using part_group
  int       part_group;
  int       ntt_rd_k;
  int       ntt_wr_k;
  // directed scrub race: client 2 reads until hold_until, a write at dir_cycle
  int       hold_until;
  int       dir_cycle;
  bit       dir_xfer;
  spad_wr_req_t dir_req;
  int       max_backoff;
  int       row_lo;
  int       row_span;
  int       struct_pct;
  bit       bias_scrub;

  // sweep and rate state
  int       sweep_row;
  pat_e     rate_pat;
  int       rate_k      [NumRd];
  int       rate_gnt    [NumRd];
  int       rate_cycles;

  function automatic spad_rd_req_t random_rd();
    spad_rd_req_t r;
    int           density;
    int           log_n;
    int           slot;
    int           page;
    int           shape;
    int_q_t       rels;
    pat_e         kind;

    r       = '0;
    r.valid = 1'b1;
    if ($urandom_range(0, 99) >= struct_pct) begin
      density = $urandom_range(1, 100);
      for (int b = 0; b < NumBanks; b++) begin
        if ($urandom_range(0, 99) < density) begin
          r.en[b]  = 1'b1;
          r.row[b] = SpadRowW'(row_lo + $urandom_range(0, row_span - 1));
        end
      end
      return r;
    end

    // structured request in a random region of the whole scratchpad
    case ($urandom_range(
        0, 2
    ))
      0:       log_n = 12;
      1:       log_n = 13;
      default: log_n = 16;
    endcase
    slot  = $urandom_range(0, 2);
    page  = $urandom_range(0, Pages - ((slot + 1) << log_n) / int'(PageWords));
    shape = $urandom_range(0, 3);
    kind  = pat_e'(shape);
    rels  = pattern(kind, log_n, slot, $urandom_range(0, pattern_count(kind, log_n, 0) - 1), 0);
    check(distinct_banks(rels), "structured request has a bank conflict");
    return rd_from_words(page, rels);
  endfunction

  function automatic spad_rd_req_t full_row_rd();
    spad_rd_req_t r;
    r       = '0;
    r.valid = 1'b1;
    r.en    = '1;
    for (int b = 0; b < NumBanks; b++) begin
      r.row[b] = SpadRowW'($urandom_range(0, Rows - 1));
    end
    return r;
  endfunction

  // writes aimed at the row the scrubber works on, to race its write-back
  function automatic spad_wr_req_t scrub_race_wr();
    spad_rd_req_t r;
    int           row;
    r       = '0;
    r.valid = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if ($urandom_range(0, 1) == 1) begin
        row      = (int'(u_spad.u_scrub.row_q) + $urandom_range(0, 2)) % Rows;
        r.en[b]  = 1'b1;
        r.row[b] = SpadRowW'(row);
      end
    end
    return wr_from_rd(r);
  endfunction

  function automatic spad_rd_req_t rate_rd(input int c);
    int_q_t rels;
    if (c == 0) begin
      rels = pattern(PatQuarter, 13, 1, rate_k[c] % pattern_count(PatQuarter, 13, 0), 0);
    end else begin
      rels = pattern(rate_pat, 13, 2, rate_k[c] % pattern_count(rate_pat, 13, 0), 0);
    end
    return rd_from_words(5, rels);
  endfunction

  // both groups' banks of part_group and of one other group
  function automatic spad_rd_req_t part_rd(input int c);
    spad_rd_req_t r;
    int           other;
    r       = '0;
    r.valid = 1'b1;
    other   = (part_group + 1 + 3 * c + $urandom_range(0, 2)) % Groups;
    for (int w = 0; w < BeatWords; w++) begin
      r.en[part_group*BeatWords+w]  = 1'b1;
      r.row[part_group*BeatWords+w] = SpadRowW'(xfer_row());
      r.en[other*BeatWords+w]       = 1'b1;
      r.row[other*BeatWords+w]      = SpadRowW'(xfer_row());
    end
    return r;
  endfunction

  // the NTT's read of four 16-word groups and its write of 64 words, 2^16
  function automatic spad_rd_req_t ntt_rd(input int k);
    return rd_from_words(8, pattern(PatQuarter, 16, 0, k % pattern_count(PatQuarter, 16, 0), 0));
  endfunction

  function automatic spad_wr_req_t ntt_wr(input int k);
    return wr_from_rd(rd_from_words(8, pattern(PatRow64, 16, 1,
                                               k % pattern_count(PatRow64, 16, 0), 0)));
  endfunction

  // ===========================================================================
  // Transfer beats
  // ===========================================================================

  typedef struct {
    int t;
    int group;
    int row;
  } xpend_t;

  bit               xr_active [Groups];
  int               xr_row    [Groups];
  bit               xw_active [Groups];
  int               xw_row    [Groups];
  logic [WordW-1:0] xw_data   [Groups][BeatWords];
  xpend_t           xr_pend   [$];
  int               xr_wait   [Groups];
  int               xw_wait   [Groups];
  int               max_xr_wait;
  int               yield_count;
  int               yield_share;
  int               max_xw_wait;
  int               xr_beats;
  int               xw_beats;
  int               xr_group_beats [Groups];
  int               xw_group_beats [Groups];
  // runs of cycles in which the full-side client 1 is held back, with the
  // beats granted in each
  int               rd_run;
  int               rd_run_beats;
  int               wr_run;
  int               wr_run_beats;
  int               run_len        [$];
  int               run_beats      [$];

  function automatic int xfer_row();
    return row_lo + $urandom_range(0, row_span - 1);
  endfunction

  function automatic void drive_xfer();
    xr_req = '0;
    xw_req = '0;
    for (int g = 0; g < Groups; g++) begin
      if (!xr_active[g] && xr_on && xfer_mask[g] && $urandom_range(0, 99) < xfer_pct) begin
        xr_active[g] = 1'b1;
        xr_row[g]    = xfer_row();
      end
      if (!xw_active[g] && xw_on && xfer_mask[g] && $urandom_range(0, 99) < xfer_pct) begin
        xw_active[g] = 1'b1;
        xw_row[g]    = xfer_row();
        for (int w = 0; w < BeatWords; w++) begin
          xw_data[g][w] = $urandom();
        end
      end
      for (int w = 0; w < BeatWords; w++) begin
        if (xr_active[g]) begin
          xr_req.valid                  = 1'b1;
          xr_req.en[g*BeatWords+w]      = 1'b1;
          xr_req.row[g*BeatWords+w]     = SpadRowW'(xr_row[g]);
        end
        if (xw_active[g]) begin
          xw_req.valid                  = 1'b1;
          xw_req.en[g*BeatWords+w]      = 1'b1;
          xw_req.row[g*BeatWords+w]     = SpadRowW'(xw_row[g]);
          xw_req.data[g*BeatWords+w]    = xw_data[g][w];
        end
      end
    end
  endfunction

  // grants of the cycle; waits skip cycles in which the side is blocked
  function automatic void take_xfer();
    xpend_t p;
    bit     rd_block;
    bit     wr_block;
    rd_block = !clear_done || !rst_n || u_spad.scrub_rd_force;
    wr_block = !clear_done || !rst_n;
    if (traffic == TrafficHold && dir_xfer && cyc == dir_cycle) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (xw_gnt[b/BeatWords] && dir_req.en[b]) begin
          model_write(word_of(b, int'(dir_req.row[b])), cyc, dir_req.data[b]);
        end
      end
      return;
    end
    // closed yields and their beats, as the sides count them
    if (u_spad.rd_yield_done) begin
      yield_count++;
      yield_share += int'(u_spad.rd_yield_beats);
    end
    if (u_spad.wr_yield_done) begin
      yield_count++;
      yield_share += int'(u_spad.wr_yield_beats);
    end
    for (int g = 0; g < Groups; g++) begin
      check(!xr_gnt[g] || xr_active[g], "transfer read grant without a beat");
      check(!xw_gnt[g] || xw_active[g], "transfer write grant without a beat");
      for (int c = 0; c < NumRd; c++) begin
        check(!(xr_gnt[g] && rd_gnt[c] && rd_req[c].en[g*BeatWords+:BeatWords] != '0),
              $sformatf("transfer read and read client %0d granted on group %0d", c, g));
      end
      for (int c = 0; c < NumWr; c++) begin
        check(!(xw_gnt[g] && wr_gnt[c] && wr_req[c].en[g*BeatWords+:BeatWords] != '0),
              $sformatf("transfer write and write client %0d granted on group %0d", c, g));
      end
      check(!(xw_gnt[g] && u_spad.wr_gnt[NumWr] &&
              u_spad.scrub_wr_en[g*BeatWords+:BeatWords] != '0),
            "transfer write and scrub write-back granted on one group");

      if (xr_active[g] && !xr_gnt[g] && !rd_block) begin
        xr_wait[g]++;
        if (xr_wait[g] > max_xr_wait) max_xr_wait = xr_wait[g];
      end else if (xr_gnt[g] || !xr_active[g]) begin
        xr_wait[g] = 0;
      end
      if (xw_active[g] && !xw_gnt[g] && !wr_block) begin
        xw_wait[g]++;
        if (xw_wait[g] > max_xw_wait) max_xw_wait = xw_wait[g];
      end else if (xw_gnt[g] || !xw_active[g]) begin
        xw_wait[g] = 0;
      end

      if (xr_gnt[g]) begin
        p.t     = cyc;
        p.group = g;
        p.row   = xr_row[g];
        xr_pend.push_back(p);
        xr_active[g] = 1'b0;
        xr_beats++;
        xr_group_beats[g]++;
      end
      if (xw_gnt[g]) begin
        for (int w = 0; w < BeatWords; w++) begin
          model_write(word_of(g * BeatWords + w, xw_row[g]), cyc, xw_data[g][w]);
        end
        xw_active[g] = 1'b0;
        xw_beats++;
        xw_group_beats[g]++;
      end
    end

    // held runs of client 1 while it is the only compute client
    if (traffic == TrafficShaped && full_on && !ntt_on) begin
      if (rd_req[1].valid && !rd_block) begin
        if (!rd_gnt[1]) begin
          rd_run++;
          rd_run_beats += $countones(xr_gnt);
        end else if (rd_run > 0) begin
          run_len.push_back(rd_run);
          run_beats.push_back(rd_run_beats);
          rd_run       = 0;
          rd_run_beats = 0;
        end
      end
      if (wr_req[1].valid && !wr_block) begin
        if (!wr_gnt[1]) begin
          wr_run++;
          wr_run_beats += $countones(xw_gnt);
        end else if (wr_run > 0) begin
          run_len.push_back(wr_run);
          run_beats.push_back(wr_run_beats);
          wr_run       = 0;
          wr_run_beats = 0;
        end
      end
    end
  endfunction

  function automatic void check_xfer_responses();
    xpend_t              p;
    logic [NumBanks-1:0] banks;
    bit                  due;
    due   = 1'b0;
    banks = '0;
    while (xr_pend.size() > 0 && xr_pend[0].t == cyc - Latency) begin
      p = xr_pend.pop_front();
      due = 1'b1;
      for (int w = 0; w < BeatWords; w++) begin
        banks[p.group*BeatWords+w] = 1'b1;
        check_read(NumRd, p.t, p.group * BeatWords + w, p.row,
                   xr_rsp.data[p.group*BeatWords+w], xr_rsp.poison[p.group*BeatWords+w]);
      end
    end
    check(xr_rsp.valid == due, $sformatf("transfer read response %0b, %0b expected", xr_rsp.valid,
                                         due));
    check((xr_rsp.poison & ~banks) == '0, "transfer read poison on a bank it did not read");
    check(xr_pend.size() == 0 || xr_pend[0].t > cyc - Latency, "transfer read response missing");
  endfunction

  // ===========================================================================
  // Engine: drives clients and checks every cycle
  // ===========================================================================

  typedef struct {
    int           t;
    spad_rd_req_t req;
  } pend_t;

  pend_t        pend            [NumRd] [$];
  bit           rd_active       [NumRd];
  spad_rd_req_t rd_cur          [NumRd];
  int           rd_backoff      [NumRd];
  int           rd_wait         [NumRd];
  bit           wr_active       [NumWr];
  spad_wr_req_t wr_cur          [NumWr];
  int           wr_backoff      [NumWr];
  int           wr_wait         [NumWr];
  int           max_rd_wait;
  int           max_wr_wait;
  int           first_gnt_cycle;
  int           zero_gnt_cycles;
  int           yields;
  int           full_wr_gnt;
  int           scrub_go_cycle;
  int           dir_gnt_cycle;

  // scrub error events expected by the directed scrub test
  int           ded_expect      [    $];
  int           ded_seen;

  function automatic bit rd_wants(input int c);
    case (traffic)
      TrafficRandom:  return rd_on[c];
      TrafficFullRow: return rd_on[c];
      TrafficSweep:   return (c == 0) && (sweep_row < Rows);
      TrafficRate:    return rd_on[c];
      TrafficShaped:  return (c == 0 && ntt_on) || (c == 1 && full_on);
      TrafficPartial: return c < 2;
      TrafficHold:    return (c == 2) && (cyc < hold_until);
      default:        return 1'b0;
    endcase
  endfunction

  function automatic spad_rd_req_t rd_next(input int c);
    case (traffic)
      TrafficFullRow: return full_row_rd();
      TrafficRate:    return rate_rd(c);
      TrafficShaped:  return (c == 0) ? ntt_rd(ntt_rd_k) : full_row_rd();
      TrafficPartial: return part_rd(c);
      TrafficHold: begin
        spad_rd_req_t r;
        r       = '0;
        r.valid = 1'b1;
        r.en    = '1;
        for (int b = 0; b < NumBanks; b++) begin
          r.row[b] = SpadRowW'((u_spad.u_scrub.row_q + 100) % Rows);
        end
        return r;
      end
      TrafficSweep: begin
        spad_rd_req_t r;
        r       = '0;
        r.valid = 1'b1;
        r.en    = '1;
        for (int b = 0; b < NumBanks; b++) begin
          r.row[b] = SpadRowW'(sweep_row);
        end
        return r;
      end
      default:        return random_rd();
    endcase
  endfunction

  function automatic spad_wr_req_t wr_next();
    if (traffic == TrafficFullRow) begin
      return wr_from_rd(full_row_rd());
    end
    if (bias_scrub && $urandom_range(0, 1) == 1) begin
      return scrub_race_wr();
    end
    return wr_from_rd(random_rd());
  endfunction

  function automatic void check_responses();
    pend_t p;
    for (int c = 0; c < NumRd; c++) begin
      if (rd_rsp[c].valid) begin
        check(pend[c].size() > 0 && pend[c][0].t == cyc - Latency, $sformatf(
              "read client %0d: response without a grant %0d cycles before", c, Latency));
        if (pend[c].size() > 0) begin
          p = pend[c].pop_front();
          for (int b = 0; b < NumBanks; b++) begin
            if (p.req.en[b]) begin
              check_read(c, p.t, b, int'(p.req.row[b]), rd_rsp[c].data[b], rd_rsp[c].poison[b]);
            end
          end
          check((rd_rsp[c].poison & ~p.req.en) == '0, $sformatf(
                "read client %0d: poison on a bank it did not read", c));
        end
      end else begin
        check(pend[c].size() == 0 || pend[c][0].t > cyc - Latency, $sformatf(
              "read client %0d: no response %0d cycles after the grant", c, Latency));
      end
    end
  endfunction

  function automatic void check_event();
    int detail;
    bit known;
    if (!err_event.valid) begin
      return;
    end
    detail = int'(err_event.detail);
    known  = 1'b0;
    foreach (ded_expect[i]) begin
      if (ded_expect[i] == detail) begin
        known = 1'b1;
      end
    end
    check(
        known && !err_event.has_job && err_event.cause == CauseScrubDed &&
          err_event.detail[63:SpadRowW+BankW] == '0 && err_event.job == '0 &&
          err_event.step == '0 && err_event.limb == '0,
        $sformatf("unexpected error event cause %0d detail %h", err_event.cause, err_event.detail));
    ded_seen++;
  endfunction

  // drive the held or a new request of every client
  function automatic void drive_requests();
    for (int c = 0; c < NumRd; c++) begin
      if (!rd_active[c]) begin
        if (rd_backoff[c] > 0) begin
          rd_backoff[c]--;
        end else if (rd_wants(c)) begin
          rd_cur[c]    = rd_next(c);
          rd_active[c] = 1'b1;
        end
      end else if (traffic == TrafficRandom && $urandom_range(0, 15) == 0) begin
        rd_cur[c] = rd_next(c);
      end
      rd_req[c] = rd_active[c] ? rd_cur[c] : '0;
    end

    for (int c = 0; c < NumWr; c++) begin
      if (!wr_active[c]) begin
        if (wr_backoff[c] > 0) begin
          wr_backoff[c]--;
        end else if ((traffic == TrafficRandom || traffic == TrafficFullRow) && wr_on[c]) begin
          wr_cur[c]    = wr_next();
          wr_active[c] = 1'b1;
        end else if (traffic == TrafficShaped && ((c == 0 && ntt_on) || (c == 1 && full_on))) begin
          wr_cur[c]    = (c == 0) ? ntt_wr(ntt_wr_k) : wr_from_rd(full_row_rd());
          wr_active[c] = 1'b1;
        end else if (traffic == TrafficPartial && c < 2) begin
          wr_cur[c]    = wr_from_rd(part_rd(c));
          wr_active[c] = 1'b1;
        end else if (traffic == TrafficHold && c == 0 && cyc == dir_cycle && !dir_xfer) begin
          wr_cur[c]    = dir_req;
          wr_active[c] = 1'b1;
        end
      end else if (traffic == TrafficRandom && $urandom_range(0, 15) == 0) begin
        wr_cur[c] = wr_next();
      end
      wr_req[c] = wr_active[c] ? wr_cur[c] : '0;
    end

    drive_xfer();
    if (traffic == TrafficHold && dir_xfer && cyc == dir_cycle) begin
      xw_req = dir_req;
    end
  endfunction

  // grants settle combinationally from the requests driven half a cycle ago
  function automatic void take_grants();
    pend_t p;
    bit    any_rd;

    check((rd_gnt == '0 && wr_gnt == '0) || (rst_n && clear_done),
          "grant before the clear sweep finished");
    if (first_gnt_cycle < 0 && (rd_gnt != '0 || wr_gnt != '0)) begin
      first_gnt_cycle = cyc;
    end

    for (int i = 0; i < NumRd; i++) begin
      check(!rd_gnt[i] || rd_req[i].valid, "read grant without a request");
      for (int j = i + 1; j < NumRd; j++) begin
        check(!(rd_gnt[i] && rd_gnt[j]) || (rd_req[i].en & rd_req[j].en) == '0, $sformatf(
              "read clients %0d and %0d granted on one bank", i, j));
      end
    end
    for (int i = 0; i < NumWr; i++) begin
      check(!wr_gnt[i] || wr_req[i].valid, "write grant without a request");
      for (int j = i + 1; j < NumWr; j++) begin
        check(!(wr_gnt[i] && wr_gnt[j]) || (wr_req[i].en & wr_req[j].en) == '0, $sformatf(
              "write clients %0d and %0d granted on one bank", i, j));
      end
    end

    any_rd = 1'b0;
    for (int c = 0; c < NumRd; c++) begin
      any_rd |= rd_req[c].valid;
      if (rd_req[c].valid && clear_done && rst_n) begin
        if (rd_gnt[c]) begin
          rd_wait[c] = 0;
        end else if (u_spad.u_rd_side.yield[c]) begin
          yields++;
        end else begin
          rd_wait[c]++;
          if (rd_wait[c] > max_rd_wait) begin
            max_rd_wait = rd_wait[c];
          end
          check(rd_wait[c] < RdBound, $sformatf("read client %0d waited %0d cycles", c, rd_wait[c]
                ));
        end
      end else begin
        rd_wait[c] = 0;
      end
      if (rd_gnt[c]) begin
        p.t   = cyc;
        p.req = rd_req[c];
        pend[c].push_back(p);
        rd_active[c]  = 1'b0;
        rd_backoff[c] = $urandom_range(0, max_backoff);
        rate_gnt[c]++;
        rate_k[c]++;
        if (traffic == TrafficSweep && c == 0) begin
          sweep_row++;
        end
        if (traffic == TrafficShaped && c == 0) begin
          ntt_rd_k++;
        end
      end
    end
    if (any_rd && rd_gnt == '0 && clear_done) begin
      zero_gnt_cycles++;
    end
    rate_cycles++;

    for (int c = 0; c < NumWr; c++) begin
      if (wr_req[c].valid && clear_done && rst_n) begin
        if (wr_gnt[c]) begin
          wr_wait[c] = 0;
        end else if (u_spad.u_wr_side.yield[c]) begin
          yields++;
        end else begin
          wr_wait[c]++;
          if (wr_wait[c] > max_wr_wait) begin
            max_wr_wait = wr_wait[c];
          end
          check(wr_wait[c] < WrBound, $sformatf("write client %0d waited %0d cycles", c, wr_wait[c]
                ));
        end
      end else begin
        wr_wait[c] = 0;
      end
      if (wr_gnt[c]) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (wr_req[c].en[b]) begin
            model_write(word_of(b, int'(wr_req[c].row[b])), cyc, wr_req[c].data[b]);
          end
        end
        wr_active[c]  = 1'b0;
        wr_backoff[c] = $urandom_range(0, max_backoff);
        if (traffic == TrafficShaped && c == 0) begin
          ntt_wr_k++;
        end
        if (c == 0 && traffic == TrafficHold) begin
          dir_gnt_cycle = cyc;
        end
        if (c == 1) begin
          full_wr_gnt++;
        end
      end
    end

    if (u_spad.scrub_rd_go) begin
      scrub_go_cycle = cyc;
    end
    if (xw_gnt != '0 && traffic == TrafficHold && dir_xfer) begin
      dir_gnt_cycle = cyc;
    end
    take_xfer();
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check_responses();
      check_xfer_responses();
      check_event();
      ecc_sum += int'(ecc_corr);
    end
    drive_requests();
    #1;
    // checked after a settling delay, the reset may fall on this very edge
    if (!rst_n) begin
      for (int c = 0; c < NumRd; c++) begin
        pend[c].delete();
        check(!rd_rsp[c].valid, "read response during reset");
      end
      xr_pend.delete();
      check(!xr_rsp.valid, "transfer read response during reset");
      check(!clear_done && err_event == '0 && ecc_corr == '0, "outputs not reset");
    end
    take_grants();
  end

  // ===========================================================================
  // Sequence helpers
  // ===========================================================================

  function automatic bit idle_pipeline();
    bit idle;
    idle = 1'b1;
    for (int c = 0; c < NumRd; c++) begin
      idle &= !rd_active[c] && pend[c].size() == 0;
    end
    for (int c = 0; c < NumWr; c++) begin
      idle &= !wr_active[c];
    end
    for (int g = 0; g < Groups; g++) begin
      idle &= !xr_active[g] && !xw_active[g];
    end
    return idle && xr_pend.size() == 0;
  endfunction

  // stop new requests, let held ones finish and drain the read pipeline
  task automatic quiesce();
    int n;
    traffic = TrafficHalt;
    xr_on   = 1'b0;
    xw_on   = 1'b0;
    n       = 0;
    while (!idle_pipeline() && n < 1000) begin
      step();
      n++;
    end
    check(idle_pipeline(), "clients did not drain");
    step(Latency + 3);
  endtask

  task automatic set_clients(input bit rd_all, input bit wr_all);
    for (int c = 0; c < NumRd; c++) begin
      rd_on[c] = rd_all;
    end
    for (int c = 0; c < NumWr; c++) begin
      wr_on[c] = wr_all;
    end
  endtask

  // every word against the model, data bits directly and zero words whole
  task automatic check_memory(input bit exact);
    int errors;
    int w;
    errors = 0;
    for (int r = 0; r < Rows; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        acc_row[b] = r;
        acc_op[b]  = AccPeek;
      end
      step();
      for (int b = 0; b < NumBanks; b++) begin
        w = word_of(b, r);
        if (acc_data[b][WordW-1:0] != model_value(
                w
            ) || (exact && model_value(
                w
            ) == '0 && acc_data[b] != '0)) begin
          errors++;
        end
      end
    end
    check(errors == 0, $sformatf("%0d words differ from the model", errors));
  endtask

  task automatic wait_clear(input string what);
    int n;
    n = 0;
    while (!clear_done && n < Rows + 100) begin
      step();
      n++;
    end
    check(clear_done, {what, ": clear sweep did not finish"});
    $display("%s: clear sweep took %0d cycles", what, n);
    check(n >= Rows - 2 && n <= Rows + 2, {what, ": clear sweep length"});
  endtask

  // ===========================================================================
  // Fault injection helpers
  // ===========================================================================

  typedef struct {
    int               bank;
    int               row;
    logic [CodeW-1:0] mask;
  } flip_t;

  flip_t flips[$];

  // inject while the pipeline is quiet, so the model knows the stored word
  task automatic inject_flips(input int count, input int double_pct);
    flip_t f;
    int    used[int];
    for (int i = 0; i < count; i++) begin
      do begin
        f.bank = $urandom_range(0, NumBanks - 1);
        f.row  = row_lo + $urandom_range(0, row_span - 1);
      end while (used.exists(
          word_of(f.bank, f.row)
      ));
      used[word_of(f.bank, f.row)] = 1;
      if ($urandom_range(0, 99) < double_pct) begin
        f.mask = two_bit_mask();
        model_mark(word_of(f.bank, f.row), FlipDouble);
      end else begin
        f.mask = bit_mask($urandom_range(0, CodeW - 1));
        model_mark(word_of(f.bank, f.row), FlipSingle);
      end
      flips.push_back(f);
      acc_row[f.bank]  = f.row;
      acc_mask[f.bank] = f.mask;
      acc_op[f.bank]   = AccXor;
      step();
    end
  endtask

  // undo flips on words no client has rewritten since
  task automatic repair_flips();
    int w;
    foreach (flips[i]) begin
      w = word_of(flips[i].bank, flips[i].row);
      if (hist[w][0].flip != FlipNone) begin
        hist[w][0].flip         = FlipNone;
        acc_row[flips[i].bank]  = flips[i].row;
        acc_mask[flips[i].bank] = flips[i].mask;
        acc_op[flips[i].bank]   = AccXor;
        step();
      end
    end
    flips.delete();
  endtask

  // stored words are judged by the decoder, independent of the write path
  logic [CodeW-1:0] tb_code;
  logic [WordW-1:0] tb_data;
  logic             tb_single;
  logic             tb_double;

  vz_secded_dec u_tb_dec (
    .code_i  (tb_code),
    .data_o  (tb_data),
    .single_o(tb_single),
    .double_o(tb_double)
  );

  task automatic peek_word(input int bank, input int row, output logic [CodeW-1:0] code);
    acc_row[bank] = row;
    acc_op[bank]  = AccPeek;
    step();
    code = acc_data[bank];
  endtask

  task automatic xor_word(input int bank, input int row, input logic [CodeW-1:0] mask);
    acc_row[bank]  = row;
    acc_mask[bank] = mask;
    acc_op[bank]   = AccXor;
    step();
  endtask

  // ===========================================================================
  // Test phases
  // ===========================================================================

  // random traffic with flips injected between bursts, counts checked exactly
  task automatic phase_random(input string name, input int bursts, input int burst_cycles,
                              input int backoff, input int lo, input int span, input int structured,
                              input int flips_per_burst, input bit xfer);
    $display("%s: %0d bursts of %0d cycles, rows %0d..%0d", name, bursts, burst_cycles, lo,
             lo + span - 1);
    max_backoff = backoff;
    row_lo      = lo;
    row_span    = span;
    struct_pct  = structured;
    for (int i = 0; i < bursts; i++) begin
      inject_flips(flips_per_burst, 30);
      ecc_sum = 0;
      ecc_min = 0;
      ecc_max = 0;
      set_clients(1'b1, 1'b1);
      xr_on    = xfer;
      xw_on    = xfer;
      xfer_pct = 40;
      traffic  = TrafficRandom;
      step(burst_cycles);
      quiesce();
      check(ecc_sum >= ecc_min && ecc_sum <= ecc_max, $sformatf(
            "%s: %0d corrected words counted, expected %0d..%0d", name, ecc_sum, ecc_min, ecc_max));
      repair_flips();
    end
    $display("%s: corrected words counted %0d in the last burst", name, ecc_sum);
  endtask

  task automatic phase_skew();
    int           log_n   [3];
    int           pages   [3];
    int           checked;
    int           bad;
    int_q_t       rels;
    spad_rd_req_t req_a;
    spad_rd_req_t req_b;
    log_n   = '{12, 13, 16};
    pages   = '{3, 5, 8};
    checked = 0;
    bad     = 0;
    for (int i = 0; i < 3; i++) begin
      for (int slot = 0; slot < 3; slot++) begin
        for (int kind = 0; kind <= int'(PatInterleave); kind++) begin
          for (int e = 5; e < ((kind == int'(PatStride)) ? log_n[i] : 6); e++) begin
            for (int k = 0; k < pattern_count(pat_e'(kind), log_n[i], e); k++) begin
              rels = pattern(pat_e'(kind), log_n[i], slot,
                             (kind == int'(PatStride)) ? stride_k(k, e) : k, e);
              // one enabled bank per word of the request in the region
              req_a = rd_from_words(pages[i], rels);
              if (!distinct_banks(rels) || $countones(req_a.en) != rels.size()) begin
                bad++;
              end
              checked++;
            end
          end
        end
      end
    end
    check(bad == 0, $sformatf("skew: %0d of %0d patterns have a bank conflict", bad, checked));
    $display("skew: %0d NTT request patterns at base pages 3, 5 and 8, %0d with a bank conflict",
             checked, bad);
    // the region base moves rows only, never banks
    for (int i = 0; i < 3; i++) begin
      rels  = pattern(PatQuarter, log_n[i], 1, 7, 0);
      req_a = rd_from_words(pages[i], rels);
      req_b = rd_from_words(0, rels);
      check(req_a.en == req_b.en, "skew depends on the region base");
    end
  endtask

  task automatic phase_rate();
    real rate0;
    real rate1;
    quiesce();
    set_clients(1'b0, 1'b0);

    // one client alone is never refused
    rd_on[0]    = 1'b1;
    max_backoff = 0;
    rate_gnt    = '{default: 0};
    rate_k      = '{default: 0};
    rate_cycles = 0;
    traffic     = TrafficRate;
    step(256);
    rate0 = real'(rate_gnt[0]) / real'(rate_cycles);
    check(rate0 > 0.99, $sformatf("rate: NTT reads alone granted %0.3f", rate0));
    quiesce();

    // a second client on half rows, then on alternating 16-word groups
    rd_on[1] = 1'b1;
    for (int i = 0; i < 2; i++) begin
      rate_pat    = (i == 0) ? PatRow64 : PatInterleave;
      rate_gnt    = '{default: 0};
      rate_k      = '{default: 0};
      rate_cycles = 0;
      traffic     = TrafficRate;
      step(4096);
      rate0 = real'(rate_gnt[0]) / real'(rate_cycles);
      rate1 = real'(rate_gnt[1]) / real'(rate_cycles);
      if (i == 0) begin
        $display("rate: four 16-word groups %0.3f beside alternating row halves %0.3f", rate0,
                 rate1);
      end else begin
        $display("rate: four 16-word groups %0.3f beside alternating 16-word groups %0.3f", rate0,
                 rate1);
      end
      check(rate0 > 0.45 && rate1 > 0.45, "rate: rotating priority shares the banks fairly");
      quiesce();
    end
    quiesce();
    set_clients(1'b0, 1'b0);
  endtask

  task automatic phase_starve();
    $display("starve: every client asks for all banks, forced scrub slots");
    max_rd_wait         = 0;
    max_wr_wait         = 0;
    regs.scrub_en       = 1'b1;
    regs.scrub_interval = 24'd1;
    max_backoff         = 0;
    set_clients(1'b1, 1'b1);
    traffic = TrafficFullRow;
    step(3000);
    quiesce();
    regs.scrub_en = 1'b0;
    step(20);
    $display("starve: longest wait %0d read, %0d write cycles (bounds %0d, %0d)", max_rd_wait,
             max_wr_wait, RdBound - 1, WrBound - 1);
    check(max_rd_wait > 0 && max_wr_wait > 0, "starve: clients did compete");
  endtask

  // scrub alone finds and repairs single errors, reports double errors
  task automatic phase_scrub_idle();
    int               row;
    int               banks[3];
    logic [CodeW-1:0] orig [3];
    logic [CodeW-1:0] dmask[2];
    logic [CodeW-1:0] code;
    int               n;
    bit               done;

    $display("scrub: idle slots only, single and double errors");
    quiesce();
    set_clients(1'b0, 1'b0);

    // three single errors, two of them in one row
    row   = $urandom_range(0, Rows - 1);
    banks = '{3, 77, 120};
    for (int i = 0; i < 3; i++) begin
      peek_word(banks[i], (i == 2) ? (row + 100) % Rows : row, orig[i]);
      xor_word(banks[i], (i == 2) ? (row + 100) % Rows : row, bit_mask($urandom_range(0, CodeW - 1)
               ));
    end
    ecc_sum             = 0;
    regs.scrub_interval = '0;
    regs.scrub_en       = 1'b1;
    n                   = 0;
    done                = 1'b0;
    while (!done && n < Rows * 8) begin
      step(64);
      n += 64;
      done = 1'b1;
      for (int i = 0; i < 3; i++) begin
        peek_word(banks[i], (i == 2) ? (row + 100) % Rows : row, code);
        done &= (code == orig[i]);
      end
    end
    check(done, "scrub: single errors not written back");
    step(8);
    check(ecc_sum == 3, $sformatf("scrub: %0d corrected words counted, expected 3", ecc_sum));
    $display("scrub: three single errors repaired within %0d cycles", n);

    // two double errors in one row, each reported once with its address
    row = $urandom_range(0, Rows - 1);
    for (int i = 0; i < 2; i++) begin
      ded_expect.push_back(int'({SpadRowW'(row), BankW'(banks[i])}));
      dmask[i] = two_bit_mask();
      xor_word(banks[i], row, dmask[i]);
    end
    ded_seen = 0;
    n        = 0;
    while (ded_seen < 2 && n < Rows * 8) begin
      step();
      n++;
    end
    check(ded_seen == 2, $sformatf("scrub: %0d double error events, expected 2", ded_seen));
    $display("scrub: double errors reported after %0d cycles", n);
    regs.scrub_en = 1'b0;
    step(20);
    check(ded_seen == 2, "scrub: double error reported more than once in one pass");
    ded_expect.delete();
    for (int i = 0; i < 2; i++) begin
      xor_word(banks[i], row, dmask[i]);
    end
    ecc_sum = 0;
    step(20);
  endtask

  // forced slots every interval while clients read every bank in every cycle
  task automatic phase_scrub_forced();
    localparam int Interval = 8;
    localparam int Cycles = 4096;
    int               restored;
    int               forced;
    logic [CodeW-1:0] code;
    logic [CodeW-1:0] orig     [Rows];

    $display("scrub: forced slots every %0d cycles under full read traffic", Interval);
    quiesce();
    set_clients(1'b0, 1'b0);
    // one single error in every row
    for (int r = 0; r < Rows; r++) begin
      peek_word(r % NumBanks, r, orig[r]);
      xor_word(r % NumBanks, r, bit_mask(r % CodeW));
    end
    regs.scrub_interval = 24'(Interval);
    regs.scrub_en       = 1'b1;
    zero_gnt_cycles     = 0;
    for (int c = 0; c < NumRd; c++) begin
      rd_on[c] = 1'b1;
    end
    max_backoff = 0;
    traffic     = TrafficFullRow;
    step(Cycles);
    forced = zero_gnt_cycles;
    quiesce();
    regs.scrub_en = 1'b0;
    step(20);
    restored = 0;
    for (int r = 0; r < Rows; r++) begin
      peek_word(r % NumBanks, r, code);
      if (code == orig[r]) begin
        restored++;
      end else begin
        xor_word(r % NumBanks, r, bit_mask(r % CodeW));
      end
    end
    $display("scrub: %0d forced slots and %0d rows repaired in %0d cycles", forced, restored,
             Cycles);
    check(forced >= Cycles / Interval - 2 && forced <= Cycles / Interval + 2,
          "scrub: forced slot count");
    check(restored >= forced - 2, "scrub: forced slots repaired their rows");
    set_clients(1'b0, 1'b0);
  endtask

  // scrub write-back racing client writes to the row it is working on
  task automatic phase_scrub_race();
    int races;
    $display("scrub: write-back racing client writes, single errors everywhere");
    quiesce();
    set_clients(1'b0, 1'b0);
    for (int r = 0; r < Rows; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        acc_row[b]  = r;
        acc_mask[b] = bit_mask((r + b) % CodeW);
        acc_op[b]   = AccXor;
      end
      step();
    end
    regs.scrub_interval = 24'd4;
    regs.scrub_en       = 1'b1;
    bias_scrub          = 1'b1;
    row_lo              = 0;
    row_span            = Rows;
    struct_pct          = 20;
    max_backoff         = 2;
    set_clients(1'b1, 1'b1);
    traffic = TrafficRandom;
    races   = 0;
    for (int i = 0; i < 12000; i++) begin
      step();
      if ((u_spad.u_scrub.pending_q & u_spad.u_scrub.wr_hit_i) != '0 ||
          (u_spad.u_scrub.rsp_valid_i &&
           (u_spad.u_scrub.rsp_single_i & u_spad.u_scrub.dirty_q) != '0)) begin
        races++;
      end
    end
    quiesce();
    bias_scrub    = 1'b0;
    regs.scrub_en = 1'b0;
    $display("scrub: %0d cycles with a corrected word dropped for a client write", races);
    check(races > 0, "scrub: write-back race was exercised");

    // read everything back through the decoders
    set_clients(1'b0, 1'b0);
    sweep_row   = 0;
    max_backoff = 0;
    traffic     = TrafficSweep;
    while (sweep_row < Rows) begin
      step();
    end
    quiesce();

    // one idle-slot pass repairs what is left, the data must not change
    regs.scrub_interval = '0;
    regs.scrub_en       = 1'b1;
    step(Rows * 6);
    regs.scrub_en = 1'b0;
    step(20);
    check_memory(1'b0);
  endtask

  // asynchronous reset in the middle of traffic, requests waiting through it
  task automatic phase_reset();
    $display("reset: in mid-traffic with the scrubber running");
    regs.scrub_interval = 24'd16;
    regs.scrub_en       = 1'b1;
    row_lo              = 0;
    row_span            = 64;
    struct_pct          = 30;
    max_backoff         = 1;
    set_clients(1'b1, 1'b1);
    traffic = TrafficRandom;
    step($urandom_range(200, 400));
    // anywhere from the rising edge to just before the engine samples
    #($urandom_range(1, HalfClk - 1));
    rst_n = 1'b0;
    hist.delete();
    step(3);
    first_gnt_cycle = -1;
    @(negedge clk);
    #3;
    rst_n = 1'b1;
    #1;
    wait_clear("reset");
    check(first_gnt_cycle == cyc - 1 || first_gnt_cycle == cyc, $sformatf(
          "reset: first grant in cycle %0d, clear done in %0d", first_gnt_cycle, cyc));
    step(300);
    quiesce();
    regs.scrub_en = 1'b0;
    step(20);
    check_memory(1'b1);
  endtask

  // Transfer beats beside the NTT's patterns, beside full-side requests and
  // beside both. Compute clients are granted first: the NTT never loses a
  // cycle to a transfer, and a full-side request yields one cycle in eight.
  task automatic phase_shaped(input string name, input bit ntt, input bit full,
                              input int cycles, input int rd_bound, input int wr_bound);
    int  start;
    int  ntt_rd;
    int  ntt_wr;
    int  full_rd;
    int  full_wr;
    real xr_rate;
    real xw_rate;
    quiesce();
    set_clients(1'b0, 1'b0);
    max_backoff = 0;
    row_lo      = 0;
    row_span    = Rows;
    ntt_on      = ntt;
    full_on     = full;
    ntt_rd_k    = 0;
    ntt_wr_k    = 0;
    rate_gnt    = '{default: 0};
    max_xr_wait = 0;
    max_xw_wait = 0;
    xr_beats    = 0;
    xw_beats    = 0;
    yields      = 0;
    yield_count = 0;
    yield_share = 0;
    xr_on       = 1'b1;
    xw_on       = 1'b1;
    xfer_pct    = 100;
    traffic     = TrafficShaped;
    step(20);
    start    = cyc;
    ntt_rd   = ntt_rd_k;
    ntt_wr   = ntt_wr_k;
    full_rd  = rate_gnt[1];
    full_wr  = full_wr_gnt;
    xr_beats = 0;
    xw_beats = 0;
    step(cycles);
    ntt_rd  = ntt_rd_k - ntt_rd;
    ntt_wr  = ntt_wr_k - ntt_wr;
    full_rd = rate_gnt[1] - full_rd;
    full_wr = full_wr_gnt - full_wr;
    xr_rate = real'(xr_beats) / real'(cyc - start);
    xw_rate = real'(xw_beats) / real'(cyc - start);
    $display("%s: %0d cycles, NTT granted %0d reads and %0d writes, full side %0d and %0d",
             name, cyc - start, ntt_rd, ntt_wr, full_rd, full_wr);
    $display("%s: transfer beats per cycle %0.2f read, %0.2f write; longest wait %0d read, %0d write",
             name, xr_rate, xw_rate, max_xr_wait, max_xw_wait);
    check(max_xr_wait <= rd_bound && max_xw_wait <= wr_bound, $sformatf(
          "%s: transfer waits %0d and %0d, bounds %0d and %0d", name, max_xr_wait, max_xw_wait,
          rd_bound, wr_bound));
    if (ntt && !full) begin
      check(ntt_rd == cyc - start && ntt_wr == cyc - start,
            {name, ": NTT granted in every cycle"});
      check(xr_rate > 3.95 && xw_rate > 3.95, {name, ": transfers take the other 64 banks"});
    end
    if (full && !ntt) begin
      check(max_xr_wait == int'(SpadYieldAfter) && max_xw_wait == int'(SpadYieldAfter),
            {name, ": full sides yield after seven cycles"});
      check(full_rd * 8 >= (cyc - start) * 7 - 8 && full_rd * 8 <= (cyc - start) * 7 + 8 &&
            full_wr * 8 >= (cyc - start) * 7 - 8 && full_wr * 8 <= (cyc - start) * 7 + 8,
            {name, ": full sides keep seven cycles in eight"});
      check(xr_rate > 0.99 && xw_rate > 0.99, {name, ": transfers take all groups when yielded"});
      check(yield_count == 0 || yield_share == 8 * yield_count, $sformatf(
            "%s: %0d yields gave %0d beats, eight each expected", name, yield_count, yield_share));
    end
    ntt_on  = 1'b0;
    full_on = 1'b0;
    quiesce();
  endtask

  // A full-side request on each side beside beats in the groups of mask,
  // refilled as soon as they are granted. Every yield holds the request back
  // for run_cycles cycles and gives the transfer client at least min_beats.
  task automatic phase_share(input string name, input logic [SpadGroups-1:0] mask,
                             input int run_cycles, input int min_beats);
    int runs;
    int bad;
    quiesce();
    set_clients(1'b0, 1'b0);
    max_backoff  = 0;
    row_lo       = 0;
    row_span     = Rows;
    ntt_on       = 1'b0;
    full_on      = 1'b1;
    xr_on        = 1'b1;
    xw_on        = 1'b1;
    xfer_pct     = 100;
    xfer_mask    = mask;
    rd_run       = 0;
    rd_run_beats = 0;
    wr_run       = 0;
    wr_run_beats = 0;
    traffic      = TrafficShaped;
    step(40);
    run_len.delete();
    run_beats.delete();
    step(2000);
    runs = run_len.size();
    bad  = 0;
    // the first run of each side may have started before the count
    for (int i = 2; i < runs; i++) begin
      if (run_len[i] != run_cycles || run_beats[i] < min_beats) begin
        if (bad == 0) begin
          $display("%s: held %0d cycles with %0d beats", name, run_len[i], run_beats[i]);
        end
        bad++;
      end
    end
    $display("%s: %0d yields, %0d not of %0d cycles with %0d beats or more", name, runs, bad,
             run_cycles, min_beats);
    check(runs > 200 && bad == 0, $sformatf("%s: %0d of %0d yields off their share", name, bad,
                                            runs));
    full_on   = 1'b0;
    xfer_mask = '1;
    quiesce();
  endtask

  // A full-side request on each side and a beat in every group wait through
  // the clear sweep after a reset. Blocked cycles are not lost, so no side
  // yields, and the first unblocked cycle grants both requests and no beat.
  task automatic phase_clear_first();
    quiesce();
    set_clients(1'b0, 1'b0);
    max_backoff = 0;
    row_lo      = 0;
    row_span    = Rows;
    ntt_on      = 1'b0;
    full_on     = 1'b1;
    xfer_mask   = '1;
    xfer_pct    = 100;
    rst_n       = 1'b0;
    hist.delete();
    step(3);
    first_gnt_cycle = -1;
    xr_on           = 1'b1;
    xw_on           = 1'b1;
    traffic         = TrafficShaped;
    @(negedge clk);
    #3;
    rst_n = 1'b1;
    #1;
    wait_clear("clear first");
    check(rd_req[1].valid && wr_req[1].valid && xr_req.valid && xw_req.valid,
          "clear first: requests and beats presented at the end of the sweep");
    check(rd_gnt[1] && wr_gnt[1], $sformatf(
          "clear first: full sides granted %b and %b in the first unblocked cycle", rd_gnt[1],
          wr_gnt[1]));
    check(xr_gnt == '0 && xw_gnt == '0, $sformatf(
          "clear first: beats granted %b and %b in the first unblocked cycle", xr_gnt, xw_gnt));
    step(20);
    full_on = 1'b0;
    quiesce();
    check_memory(1'b1);
  endtask

  // DR-23: clients 0 and 1 keep using part_group with requests that do not
  // fill the side, and the transfer clients present a new beat in every group
  // as soon as one is granted. Every beat is granted within the bound.
  task automatic phase_partial(input string name, input int group);
    int start;
    int compute;
    quiesce();
    set_clients(1'b0, 1'b0);
    max_backoff    = 0;
    row_lo         = 0;
    row_span       = Rows;
    part_group     = group;
    xr_on          = 1'b1;
    xw_on          = 1'b1;
    xfer_pct       = 100;
    xfer_mask      = '1;
    max_xr_wait    = 0;
    max_xw_wait    = 0;
    xr_group_beats = '{default: 0};
    xw_group_beats = '{default: 0};
    rate_gnt       = '{default: 0};
    full_wr_gnt    = 0;
    traffic        = TrafficPartial;
    start          = cyc;
    step(4096);
    compute = rate_gnt[0] + rate_gnt[1];
    $display("%s: group %0d took %0d read and %0d write beats in %0d cycles, longest wait %0d and %0d",
             name, group, xr_group_beats[group], xw_group_beats[group], cyc - start, max_xr_wait,
             max_xw_wait);
    check(max_xr_wait <= XferBound && max_xw_wait <= XferBound, $sformatf(
          "%s: transfer waits %0d and %0d, bound %0d", name, max_xr_wait, max_xw_wait, XferBound));
    check(xr_group_beats[group] * (XferBound + 2) >= cyc - start &&
          xw_group_beats[group] * (XferBound + 2) >= cyc - start,
          {name, ": beats keep landing in the group the compute requests use"});
    check(compute * 2 >= cyc - start, {name, ": compute requests keep most cycles"});
    traffic = TrafficHalt;
    quiesce();
  endtask

  // DR-17: a client write to the row the scrubber reads, granted from one
  // cycle before to three cycles after the scrub read's grant, in a bank
  // holding a single error. The write-back must leave the client's word.
  task automatic phase_scrub_hazard();
    int               r;
    int               t;
    int               bank;
    int               other;
    logic [WordW-1:0] value;
    logic [CodeW-1:0] orig;
    logic [CodeW-1:0] code;
    int               rounds;
    $display("scrub: client writes racing the scrub read of their row");
    quiesce();
    set_clients(1'b0, 1'b0);
    regs.scrub_en = 1'b0;
    rounds        = 0;
    for (int kind = 0; kind < 2; kind++) begin
      for (int d = -1; d <= 3; d++) begin
        max_backoff = 0;
        hold_until  = cyc + 100000;
        dir_cycle   = -1;
        traffic     = TrafficHold;
        step(4);
        regs.scrub_interval = '0;
        regs.scrub_en       = 1'b1;
        step(4);
        r     = (int'(u_spad.u_scrub.row_q) + 1) % Rows;
        bank  = $urandom_range(0, NumBanks - 1);
        other = (bank + 40) % NumBanks;
        peek_word(other, r, orig);
        xor_word(bank, r, bit_mask($urandom_range(0, CodeW - 1)));
        xor_word(other, r, bit_mask($urandom_range(0, CodeW - 1)));
        model_mark(word_of(bank, r), FlipSingle);
        model_mark(word_of(other, r), FlipSingle);
        value    = $urandom();
        dir_req  = '0;
        dir_xfer = (kind == 1);
        dir_req.valid = 1'b1;
        for (int b = 0; b < NumBanks; b++) begin
          if (b == bank || (dir_xfer && b / BeatWords == bank / BeatWords && b != other)) begin
            dir_req.en[b]   = 1'b1;
            dir_req.row[b]  = SpadRowW'(r);
            dir_req.data[b] = (b == bank) ? value : $urandom();
          end
        end
        t              = cyc + 3;
        hold_until     = t;
        dir_cycle      = t + d;
        scrub_go_cycle = -1;
        dir_gnt_cycle  = -1;
        step(24);
        regs.scrub_en = 1'b0;
        traffic       = TrafficHalt;
        step(8);
        check(scrub_go_cycle >= t && dir_gnt_cycle == t + d, $sformatf(
              "scrub race: read granted in %0d, write in %0d, planned %0d and %0d",
              scrub_go_cycle, dir_gnt_cycle, t, t + d));
        peek_word(bank, r, code);
        tb_code = code;
        #1;
        check(tb_data == value && !tb_single && !tb_double, $sformatf(
              "scrub race (%s write %0d cycles after the read): bank %0d row %0d holds %h (single %0b double %0b), client wrote %h",
              dir_xfer ? "transfer" : "compute", d, bank, r, tb_data, tb_single, tb_double, value));
        peek_word(other, r, code);
        check(code == orig, $sformatf("scrub race: untouched bank %0d row %0d not repaired", other, r));
        if (code != orig) begin
          xor_word(other, r, code ^ orig);
        end
        hist[word_of(other, r)][0].flip = FlipNone;
        rounds++;
      end
    end
    dir_xfer = 1'b0;
    dir_cycle = -1;
    $display("scrub: %0d races of a client write with the scrub read of its row", rounds);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    n_pass          = 0;
    n_fail          = 0;
    cyc             = 0;
    regs            = '0;
    rd_req          = '0;
    wr_req          = '0;
    traffic         = TrafficHalt;
    bias_scrub      = 1'b0;
    xr_on           = 1'b0;
    xw_on           = 1'b0;
    xfer_pct        = 0;
    xfer_mask       = '1;
    part_group      = 0;
    ntt_on          = 1'b0;
    full_on         = 1'b0;
    hold_until      = 0;
    dir_cycle       = -1;
    dir_xfer        = 1'b0;
    dir_req         = '0;
    full_wr_gnt     = 0;
    yields          = 0;
    yield_count     = 0;
    yield_share     = 0;
    max_backoff     = 0;
    row_lo          = 0;
    row_span        = Rows;
    struct_pct      = 30;
    first_gnt_cycle = -1;
    for (int c = 0; c < NumRd; c++) begin
      rd_active[c]  = 1'b0;
      rd_backoff[c] = 0;
      rd_wait[c]    = 0;
    end
    for (int c = 0; c < NumWr; c++) begin
      wr_active[c]  = 1'b0;
      wr_backoff[c] = 0;
      wr_wait[c]    = 0;
    end
    for (int g = 0; g < Groups; g++) begin
      xr_active[g] = 1'b0;
      xw_active[g] = 1'b0;
      xr_wait[g]   = 0;
      xw_wait[g]   = 0;
    end
    xr_req = '0;
    xw_req = '0;
    set_clients(1'b0, 1'b0);

    // reset from random state, again during the clear sweep
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(700);
    check(!clear_done, "clear done too early");
    rst_n = 1'b0;
    step(2);

    // requests wait from the first cycle after reset
    row_lo     = 0;
    row_span   = 16;
    struct_pct = 0;
    set_clients(1'b1, 1'b1);
    traffic = TrafficRandom;
    @(negedge clk);
    #3;
    rst_n = 1'b1;
    #1;
    wait_clear("power-on");
    check(first_gnt_cycle == cyc - 1 || first_gnt_cycle == cyc, $sformatf(
          "power-on: first grant in cycle %0d, clear done in %0d", first_gnt_cycle, cyc));
    quiesce();
    check_memory(1'b1);

    if (selected("skew")) phase_skew();
    if (selected("random")) phase_random("random", 6, 1500, 3, 0, Rows, 30, 40, 1'b1);
    if (selected("hazard")) phase_random("hazard", 6, 1000, 0, 100, 4, 0, 16, 1'b0);
    if (selected("transfer_hazard"))
      phase_random("transfer hazard", 6, 1000, 3, 100, 4, 0, 16, 1'b1);
    if (selected("rate")) phase_rate();
    if (selected("beside_ntt")) phase_shaped("beside NTT", 1'b1, 1'b0, 4096, 1, 2);
    if (selected("beside_full_sides")) phase_shaped("beside full sides", 1'b0, 1'b1, 4096, 7, 7);
    if (selected("beside_ntt_and_full_sides")) begin
      phase_shaped("beside NTT and full sides", 1'b1, 1'b1, 4096, XferBound, XferBound);
    end
    if (selected("share_three")) phase_share("share of three groups", 8'b0000_0111, 3, int'(SpadYieldBeats));
    if (selected("share_one")) begin
      phase_share("share of one group", 8'b0001_0000, int'(SpadYieldTurns), int'(SpadYieldTurns));
    end
    if (selected("partial")) phase_partial("partial requests on one group", 5);
    if (selected("starve")) phase_starve();
    if (selected("scrub_idle")) phase_scrub_idle();
    if (selected("scrub_forced")) phase_scrub_forced();
    if (selected("scrub_race")) phase_scrub_race();
    if (selected("scrub_hazard")) phase_scrub_hazard();
    if (selected("reset")) phase_reset();
    if (selected("clear_first")) phase_clear_first();
    if (selected("after_reset")) phase_random("after reset", 2, 1000, 1, 0, 32, 0, 16, 1'b0);
    end_tests();

    $display("cycles %0d, longest wait %0d read, %0d write", cyc, max_rd_wait, max_wr_wait);
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
