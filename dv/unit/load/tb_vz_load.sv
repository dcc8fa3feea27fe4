// =============================================================================
// tb_vz_load.sv : unit testbench of the load engine
// =============================================================================

`timescale 1ns / 1ps

module tb_vz_load;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam vz_cfg_t         Cfg            = VzSimCfg;
  localparam int unsigned     WatchdogCycles = 600000;
  localparam int unsigned     AbortBound     = 64;
  localparam int unsigned     NumPrimes      = 12;
  localparam longint unsigned DescWindow     = 64'h0F00_0000_0000;
  // key bursts per read port, alone and beside a burst of another stream
  localparam int unsigned     KeyAloneBursts = 24;
  localparam int unsigned     KeyShareBursts = 8;

  // moduli, index m uses Primes[m mod NumPrimes]
  localparam longint unsigned Primes [NumPrimes] = '{
    64'd4293918721, 64'd65537, 64'd998244353, 64'd469762049, 64'd167772161, 64'd754974721,
    64'd2013265921, 64'd3221225473, 64'd7340033, 64'd786433, 64'd5767169, 64'd104857601
  };

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic                         clk;
  logic                         rst_n;
  step_cmd_t                    step_cmd;
  logic                         step_valid;
  logic                         step_ready;
  unit_prog_t                   unit_prog;
  prog_query_t                  prog_query;
  logic         [LimbW-1:0]     prog_count;
  mod_rd_req_t                  mod_req;
  mod_rd_rsp_t                  mod_rsp;
  logic         [NumJobs-1:0]   abort_mask;
  logic         [NumJobs-1:0]   busy;
  logic         [NumJobs-1:0]   refused;
  err_event_t                   err_event;
  desc_req_t                    desc_req;
  logic                         desc_req_ready;
  desc_beat_t                   desc_beat;
  key_req_t                     key_req;
  logic                         key_req_ready;
  key_stat_t                    key_stat;
  key_rel_t                     key_rel;
  const_req_t   [NumConstDst-1:0] const_req;
  logic         [NumConstDst-1:0] const_req_ready;
  const_beat_t  [NumConstDst-1:0] const_beat;
  spad_wr_req_t                 spad_req;
  logic         [SpadGroups-1:0] spad_gnt;
  axi_ax_t      [AxiPorts-1:0]  ar;
  logic         [AxiPorts-1:0]  ar_valid;
  logic         [AxiPorts-1:0]  ar_ready;
  axi_r_t       [AxiPorts-1:0]  r;
  logic         [AxiPorts-1:0]  r_valid;
  logic         [AxiPorts-1:0]  r_ready;

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  vz_load #(
    .Cfg (Cfg)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .step_cmd_i       (step_cmd),
    .step_valid_i     (step_valid),
    .step_ready_o     (step_ready),
    .unit_prog_o      (unit_prog),
    .prog_query_o     (prog_query),
    .prog_count_i     (prog_count),
    .mod_rd_req_o     (mod_req),
    .mod_rd_rsp_i     (mod_rsp),
    .abort_mask_i     (abort_mask),
    .busy_o           (busy),
    .err_event_o      (err_event),
    .desc_req_i       (desc_req),
    .desc_req_ready_o (desc_req_ready),
    .desc_beat_o      (desc_beat),
    .key_req_i        (key_req),
    .key_req_ready_o  (key_req_ready),
    .key_stat_o       (key_stat),
    .key_rel_i        (key_rel),
    .const_req_i      (const_req),
    .const_req_ready_o (const_req_ready),
    .const_beat_o     (const_beat),
    .spad_wr_req_o    (spad_req),
    .spad_wr_gnt_i    (spad_gnt),
    .xfer_refused_o   (refused),
    .ar_o             (ar),
    .ar_valid_o       (ar_valid),
    .ar_ready_i       (ar_ready),
    .r_i              (r),
    .r_valid_i        (r_valid),
    .r_ready_o        (r_ready)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;

  `include "vz_unit_select.svh"

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // an injected fault that the engine never took has tested nothing
  task automatic check_injected(input longint unsigned injected, input string what);
    check(injected != 0, $sformatf("%s: %0d faults injected and taken by the engine", what, injected));
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WatchdogCycles) begin
      close_test(1);
      $display("watchdog expired after %0d cycles", WatchdogCycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Reference arithmetic
  // ===========================================================================

  function automatic longint unsigned mod_q(input int unsigned m);
    return Primes[m % NumPrimes];
  endfunction

  function automatic int unsigned bit_len(input longint unsigned x);
    int unsigned n;
    n = 0;
    while (x != 0) begin
      n++;
      x = x >> 1;
    end
    return n;
  endfunction

  // quad step, written from the modifier definitions
  function automatic longint unsigned quad_next(input longint unsigned index,
                                                input longint unsigned incr,
                                                input longint unsigned mod_len,
                                                input int unsigned mode,
                                                input int unsigned rc_bits);
    longint unsigned s;
    int unsigned     carry;
    int unsigned     sum;
    case (mode)
      1: begin
        s = index + incr;
        if (s >= mod_len) s = s - mod_len;
        return s;
      end
      2: begin
        s     = index;
        carry = 0;
        for (int b = int'(rc_bits) - 1; b >= 0; b--) begin
          sum   = int'(index[b]) + int'(incr[b]) + carry;
          s[b]  = sum[0];
          carry = sum >> 1;
        end
        return s;
      end
      default: return (index + incr) & 64'hFFFF_FFFF;
    endcase
  endfunction

  // scratchpad placement of a region-relative word address
  function automatic int unsigned spad_key(input int unsigned page, input int unsigned rel);
    bit          p_odd;
    bit          p_even;
    int unsigned bank;
    int unsigned row;
    p_odd  = 1'b0;
    p_even = 1'b0;
    for (int i = 7; i < 22; i++) begin
      if (i[0]) p_odd ^= rel[i];
      else      p_even ^= rel[i];
    end
    bank = ((rel[6] ^ p_odd) << 6) | ((rel[5] ^ p_even) << 5) | (rel & 31);
    row  = page * 32 + (rel >> 7);
    return row * 128 + bank;
  endfunction

  // ===========================================================================
  // Test cases
  // ===========================================================================

  class LoadCase;
    string           name;
    int unsigned     job;
    int unsigned     attempt;
    int unsigned     step;
    int unsigned     log_n;
    int unsigned     n;
    int unsigned     nb;
    int unsigned     limbs;
    int unsigned     page;
    int unsigned     slots;
    int unsigned     first_mod;
    bit              granule;
    int unsigned     mem_mode;
    int unsigned     mem_rc;
    longint unsigned mem_base;
    longint unsigned mem_index;
    longint unsigned mem_incr;
    longint unsigned mem_mod_len;
    int unsigned     reg_mode;
    int unsigned     reg_rc;
    longint unsigned reg_base;
    longint unsigned reg_index;
    longint unsigned reg_incr;
    longint unsigned reg_mod_len;
    longint unsigned ext_base;
    longint unsigned ext_len_kib;
    bit              has_producer;
    int unsigned     producer;
    bit              max_words;
    bit              grants_held;

    // plan
    longint unsigned burst_mem [$];
    int unsigned     burst_reg [$];
    longint unsigned trl_mem   [$];
    logic [31:0]     data      [$];

    // progress
    int unsigned     starts;
    int unsigned     reported;
    bit              active;

    function new(input string name, input int unsigned job, input int unsigned log_n,
                 input int unsigned limbs, input int unsigned page, input int unsigned slots);
      this.name         = name;
      this.job          = job;
      this.attempt      = 0;
      this.step         = 0;
      this.log_n        = log_n;
      this.n            = 1 << log_n;
      this.nb           = this.n / 256;
      this.limbs        = limbs;
      this.page         = page;
      this.slots        = slots;
      this.first_mod    = job % 48;
      this.granule      = 1'b0;
      this.mem_mode     = 0;
      this.mem_rc       = 0;
      this.mem_base     = 64'(job + 1) << 28;
      this.mem_index    = 0;
      this.mem_incr     = this.n / 256 + 2;
      this.mem_mod_len  = 1;
      this.reg_mode     = 0;
      this.reg_rc       = 0;
      this.reg_base     = 0;
      this.reg_index    = 0;
      this.reg_incr     = this.n / 256;
      this.reg_mod_len  = 1;
      this.ext_base     = this.mem_base;
      this.ext_len_kib  = 64'd1 << 18;
      this.has_producer = 1'b0;
      this.producer     = 0;
      this.max_words    = 1'b0;
      this.grants_held  = 1'b0;
    endfunction
  endclass

  LoadCase cases [$];

  logic [AxiDataW-1:0] mem      [longint unsigned];
  logic [1:0]          mem_resp [longint unsigned];

  task automatic mem_write(input longint unsigned addr, input logic [31:0] w);
    longint unsigned beat;
    beat = addr >> 6;
    if (!mem.exists(beat)) mem[beat] = '0;
    mem[beat][32*((addr>>2)&15)+:32] = w;
  endtask

  function automatic logic [31:0] mem_read(input longint unsigned addr);
    longint unsigned beat;
    beat = addr >> 6;
    if (!mem.exists(beat)) return '0;
    return mem[beat][32*((addr>>2)&15)+:32];
  endfunction

  // Address plan from the quads, limb data below q and the trailers.
  task automatic build_case(LoadCase c);
    longint unsigned mi;
    longint unsigned ri;
    longint unsigned q;
    longint unsigned sum;
    longint unsigned a;
    logic [31:0]     w;
    int unsigned     b;
    mi = c.mem_index;
    ri = c.reg_index;
    c.burst_mem.delete();
    c.burst_reg.delete();
    c.trl_mem.delete();
    c.data.delete();
    for (int unsigned l = 0; l < c.limbs; l++) begin
      if (!c.granule) begin
        a = c.mem_base + mi * 1024;
        for (b = 0; b < c.nb; b++) begin
          c.burst_mem.push_back(a + 1024 * b);
          c.burst_reg.push_back(int'((c.reg_base + ri) * 256 + 256 * b));
        end
        c.trl_mem.push_back(a + 4 * c.n);
        mi = quad_next(mi, c.mem_incr, c.mem_mod_len, c.mem_mode, c.mem_rc);
        ri = quad_next(ri, c.reg_incr, c.reg_mod_len, c.reg_mode, c.reg_rc);
      end else begin
        for (b = 0; b < c.nb; b++) begin
          c.burst_mem.push_back(c.mem_base + mi * 1024);
          c.burst_reg.push_back(int'((c.reg_base + ri) * 256));
          mi = quad_next(mi, c.mem_incr, c.mem_mod_len, c.mem_mode, c.mem_rc);
          ri = quad_next(ri, c.reg_incr, c.reg_mod_len, c.reg_mode, c.reg_rc);
        end
        c.trl_mem.push_back(c.mem_base + mi * 1024);
        mi = quad_next(mi, c.mem_incr, c.mem_mod_len, c.mem_mode, c.mem_rc);
      end
    end
    for (int unsigned l = 0; l < c.limbs; l++) begin
      q   = mod_q(c.first_mod + l);
      sum = 0;
      for (int unsigned j = 0; j < c.n; j++) begin
        w = c.max_words ? 32'(q - 1) : 32'(64'($urandom) % q);
        c.data.push_back(w);
        mem_write(c.burst_mem[l*c.nb + j/256] + 4 * (j % 256), w);
        sum = (sum + ((64'(j) + 1) * 64'(w)) % q) % q;
      end
      mem_write(c.trl_mem[l], 32'(sum));
      mem_write(c.trl_mem[l] + 4, {19'h0, 5'(c.log_n), 2'h0, 6'(c.first_mod + l)});
      for (int unsigned k = 2; k < 16; k++) begin
        mem_write(c.trl_mem[l] + 4 * k, '0);
      end
    end
  endtask

  function automatic step_cmd_t case_cmd(LoadCase c);
    step_cmd_t cmd;
    xfer_rec_t rec;
    rec                     = '0;
    rec.common.opcode       = OpLoad;
    rec.common.producer     = 4'(c.producer);
    rec.common.has_producer = c.has_producer;
    rec.common.limb_count   = 7'(c.limbs);
    rec.common.first_mod    = 6'(c.first_mod);
    rec.granule_burst       = c.granule;
    rec.mem_mode            = 2'(c.mem_mode);
    rec.reg_mode            = 2'(c.reg_mode);
    rec.mem_rc_bits         = 5'(c.mem_rc);
    rec.reg_rc_bits         = 5'(c.reg_rc);
    rec.mem_base_lo         = c.mem_base[31:0];
    rec.mem_base_hi         = c.mem_base[47:32];
    rec.mem_index           = 32'(c.mem_index);
    rec.mem_incr            = 32'(c.mem_incr);
    rec.mem_mod_len         = 32'(c.mem_mod_len);
    rec.reg_base            = 32'(c.reg_base);
    rec.reg_index           = 32'(c.reg_index);
    rec.reg_incr            = 32'(c.reg_incr);
    rec.reg_mod_len         = 32'(c.reg_mod_len);
    rec.extent_base_lo      = c.ext_base[31:0];
    rec.extent_base_hi      = c.ext_base[47:32];
    rec.extent_len_kib      = 32'(c.ext_len_kib);
    cmd                     = '0;
    cmd.job                 = 5'(c.job);
    cmd.attempt             = 4'(c.attempt);
    cmd.step                = 4'(c.step);
    cmd.queue               = 4'(c.job % 16);
    cmd.log_n               = 5'(c.log_n);
    cmd.region_base         = 10'(c.page);
    cmd.region_slots        = 8'(c.slots);
    cmd.rec                 = rec_words_t'(rec);
    return cmd;
  endfunction

  // Inputs change at the falling edge, and a ready sampled there is the one
  // the design sees at the next rising edge.
  task automatic send_case(LoadCase c);
    bit ready;
    c.starts   = 0;
    c.reported = 0;
    c.active   = 1'b1;
    cases.push_back(c);
    @(negedge clk);
    step_cmd   = case_cmd(c);
    step_valid = 1'b1;
    do begin
      ready = step_ready;
      @(negedge clk);
    end while (!ready);
    step_valid = 1'b0;
  endtask

  task automatic send_desc(input int unsigned slot, input longint unsigned addr);
    bit ready;
    @(negedge clk);
    desc_req.valid = 1'b1;
    desc_req.slot  = 2'(slot);
    desc_req.addr  = 48'(addr);
    do begin
      ready = desc_req_ready;
      @(negedge clk);
    end while (!ready);
    desc_req.valid = 1'b0;
  endtask

  function automatic int find_case(input int unsigned job, input int unsigned attempt,
                                   input int unsigned step);
    for (int i = 0; i < cases.size(); i++) begin
      if (cases[i].active && cases[i].job == job && cases[i].attempt == attempt &&
          cases[i].step == step) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int case_of_job(input int unsigned job);
    for (int i = 0; i < cases.size(); i++) begin
      if (cases[i].active && cases[i].job == job) return i;
    end
    return -1;
  endfunction

  // ===========================================================================
  // Key streams and constant blocks
  // ===========================================================================

  // Key limb i lies at addr + i*(8*N*D + 1024), N/128*D bursts long, with its
  // trailer at offset 8*N*D. Burst b of the stream lands at ring word
  // KEY_SLOT*N + 256*(b mod R).
  class KeyCase;
    string           name;
    int unsigned     job;
    int unsigned     attempt;
    int unsigned     step;
    int unsigned     log_n;
    int unsigned     n;
    int unsigned     limbs;
    int unsigned     digits;
    int unsigned     first_mod;
    int unsigned     page;
    int unsigned     slots;
    int unsigned     ring_slot;
    int unsigned     ring_slots;
    longint unsigned addr;
    int unsigned     bpl;
    int unsigned     total;
    int unsigned     ring;
    logic [31:0]     data [$];
    logic [31:0]     trl_sum [$];
    int unsigned     rel_min;
    int unsigned     rel_max;

    // seen by the consumer
    int unsigned     landed;
    int unsigned     checked;
    int unsigned     released;
    bit              closed;
    longint unsigned closed_at;
    bit              active;
    int unsigned     err_base;

    function new(input string name, input int unsigned job, input int unsigned log_n,
                 input int unsigned limbs, input int unsigned digits, input int unsigned page,
                 input int unsigned slots, input int unsigned ring_slot,
                 input int unsigned ring_slots);
      this.name       = name;
      this.job        = job;
      this.attempt    = 0;
      this.step       = 3;
      this.log_n      = log_n;
      this.n          = 1 << log_n;
      this.limbs      = limbs;
      this.digits     = digits;
      this.first_mod  = (job * 5) % 48;
      this.page       = page;
      this.slots      = slots;
      this.ring_slot  = ring_slot;
      this.ring_slots = ring_slots;
      this.addr       = ((64'(job) + 1) << 28) | 64'h0800_0000;
      this.bpl        = digits * this.n / 128;
      this.total      = limbs * this.bpl;
      this.ring       = ring_slots * this.n / 256;
      this.rel_min    = 0;
      this.rel_max    = 0;
      this.active     = 1'b0;
    endfunction

    function longint unsigned limb_addr(input int unsigned i);
      return addr + 64'(i) * (64'(8 * n * digits) + 1024);
    endfunction

    function longint unsigned trl_addr(input int unsigned i);
      return limb_addr(i) + 64'(8 * n * digits);
    endfunction

    function int unsigned limb_words();
      return 2 * n * digits;
    endfunction
  endclass

  // constant block of W words padded to whole bursts
  class ConstCase;
    string           name;
    int unsigned     job;
    int unsigned     attempt;
    int unsigned     step;
    int unsigned     dst;
    int unsigned     words;
    int unsigned     bursts;
    int unsigned     mod_index;
    int unsigned     log_n;
    longint unsigned addr;
    logic [31:0]     data [$];

    // seen on the beat port
    bit              got [256];
    int unsigned     beats;
    int unsigned     dups;
    int unsigned     bad_data;
    int unsigned     dones;
    int unsigned     early_done;
    longint unsigned first_at;
    longint unsigned done_at;
    bit              active;
    int unsigned     err_base;

    function new(input string name, input int unsigned job, input int unsigned dst,
                 input int unsigned words, input int unsigned mod_index);
      this.name      = name;
      this.job       = job;
      this.attempt   = 0;
      this.step      = 2;
      this.dst       = dst;
      this.words     = words;
      this.bursts    = (words + 255) / 256;
      this.mod_index = mod_index;
      this.log_n     = 12 + job % 5;
      this.addr      = ((64'(job) + 1) << 28) | 64'h0C00_0000;
      this.active    = 1'b0;
    endfunction
  endclass

  KeyCase      kcases [$];
  ConstCase    ccases [$];
  int unsigned side_len   [longint unsigned];
  int unsigned side_reads [longint unsigned];

  // ===========================================================================
  // Modulus table and producer counts
  // ===========================================================================

  bit              mod_ded [NumModuli];
  // lookups answered with the injected double error
  longint unsigned ded_answers;
  logic [6:0]      prog_tbl [NumJobs][16];

  always @(posedge clk) begin
    int unsigned     m;
    longint unsigned q;
    int unsigned     k;
    logic [127:0]    num;
    m = int'(mod_req.index);
    q = mod_q(m);
    k = bit_len(q);
    num = 128'(1) << (2 * k);
    mod_rsp             <= '0;
    mod_rsp.valid       <= mod_req.valid;
    mod_rsp.ded         <= mod_req.valid && mod_ded[m];
    if (mod_req.valid && mod_ded[m]) ded_answers++;
    mod_rsp.entry.q     <= 32'(q);
    mod_rsp.entry.mu    <= 33'(num / 128'(q));
    mod_rsp.entry.k     <= 6'(k);
    mod_rsp.entry.valid <= 1'b1;
  end

  assign prog_count = prog_tbl[prog_query.job][prog_query.step];

  // ===========================================================================
  // AXI memory
  // ===========================================================================

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned   addr;
    int unsigned       len;
    int unsigned       next;
    longint unsigned   ready_at;
    longint unsigned   ar_at;
    bit                key;
  } rd_burst_t;

  int unsigned     ar_ready_pct;
  int unsigned     r_valid_pct;
  int unsigned     gnt_pct;
  int unsigned     lat_min;
  int unsigned     lat_max;
  bit              r_in_order;
  rd_burst_t       outst [AxiPorts][$];
  int              cur [AxiPorts];
  bit              ar_seen [AxiPorts];
  longint unsigned abort_at [NumJobs];
  longint unsigned ar_count [NumJobs];
  longint unsigned ar_log_addr [$];
  int unsigned     ar_log_job [$];
  longint unsigned ar_log_cycle [$];
  // R beats handed over with an error response
  longint unsigned err_beats;
  // key burst addresses, key ARs beside another stream's burst, the most key
  // bursts on a port with no other burst, and other bursts' AR to last beat
  bit              key_addr [longint unsigned];
  longint unsigned key_shared_ars;
  int unsigned     key_alone_peak;
  longint unsigned other_bursts;
  longint unsigned other_lat_sum;
  longint unsigned other_lat_max;

  function automatic int job_of(input longint unsigned addr);
    if (addr >= DescWindow) return -1;
    return int'(addr >> 28) - 1;
  endfunction

  // every AR must be a planned burst of its job inside the extent
  task automatic check_ar(input int unsigned p);
    longint unsigned addr;
    int              j;
    int              ci;
    bit              planned;
    LoadCase         c;
    addr = ar[p].addr;
    j    = job_of(addr);
    check(ar[p].size == 3'd6 && ar[p].burst == 2'b01, "AR size and burst type");
    for (int i = 0; i < outst[p].size(); i++) begin
      if (outst[p][i].id == ar[p].id) begin
        check(1'b0, $sformatf("AR ID %0d reused on port %0d while outstanding", ar[p].id, p));
      end
    end
    if (j < 0) begin
      check(ar[p].len == 8'd15, "descriptor AR is one 16-beat burst");
      return;
    end
    ar_count[j]++;
    ar_log_addr.push_back(addr);
    ar_log_job.push_back(j);
    ar_log_cycle.push_back(cycle);
    if (side_len.exists(addr)) begin
      check(int'(ar[p].len) == side_len[addr],
            $sformatf("key or constant AR 0x%0h len %0d is planned", addr, ar[p].len));
      side_reads[addr]++;
      return;
    end
    ci = case_of_job(j);
    if (ci < 0) begin
      check(1'b0, $sformatf("AR 0x%0h of job %0d with no step", addr, j));
      return;
    end
    planned = 1'b0;
    c       = cases[ci];
    if (ar[p].len == 8'd15) begin
      for (int i = 0; i < c.burst_mem.size(); i++) if (c.burst_mem[i] == addr) planned = 1'b1;
    end else begin
      for (int i = 0; i < c.trl_mem.size(); i++) if (c.trl_mem[i] == addr) planned = 1'b1;
    end
    check(planned, $sformatf("%s: AR 0x%0h len %0d is a planned burst", cases[ci].name, addr,
                             ar[p].len));
    check(addr >= cases[ci].ext_base &&
          addr + 64 * (longint'(ar[p].len) + 1) <= cases[ci].ext_base + cases[ci].ext_len_kib * 1024,
          $sformatf("%s: AR 0x%0h inside the extent", cases[ci].name, addr));
  endtask

  always @(posedge clk) begin
    longint unsigned beat;
    int              pick;
    int              ready_idx [$];
    for (int p = 0; p < AxiPorts; p++) begin
      if (!rst_n) begin
        outst[p].delete();
        cur[p]      = -1;
        ar_seen[p]  = 1'b0;
        ar_ready[p] <= 1'b0;
        r_valid[p]  <= 1'b0;
        r[p]        <= '0;
      end else begin
        // a new AR presentation of an aborted job breaks the bound
        if (ar_valid[p] && !ar_seen[p]) begin
          int j;
          j = job_of(ar[p].addr);
          if (j >= 0 && abort_mask[j] && (cycle - abort_at[j] > AbortBound)) begin
            check(1'b0, $sformatf("AR of aborted job %0d presented %0d cycles after the abort", j,
                                  cycle - abort_at[j]));
          end
        end
        ar_seen[p] = ar_valid[p] && !ar_ready[p];

        if (r_valid[p] && r_ready[p]) begin
          if (r[p].resp != AxiRespOkay) err_beats++;
          outst[p][cur[p]].next++;
          if (outst[p][cur[p]].next > outst[p][cur[p]].len) begin
            if (!outst[p][cur[p]].key) begin
              longint unsigned lat;
              lat = cycle - outst[p][cur[p]].ar_at;
              other_bursts++;
              other_lat_sum += lat;
              if (lat > other_lat_max) other_lat_max = lat;
            end
            outst[p].delete(cur[p]);
          end
          cur[p] = -1;
        end

        if (ar_valid[p] && ar_ready[p]) begin
          rd_burst_t nb;
          check_ar(p);
          nb.id       = ar[p].id;
          nb.addr     = ar[p].addr;
          nb.len      = int'(ar[p].len);
          nb.next     = 0;
          nb.ready_at = cycle + $urandom_range(lat_max, lat_min);
          nb.ar_at    = cycle;
          nb.key      = key_addr.exists(nb.addr);
          outst[p].push_back(nb);

          // Key bursts counted from AR to last beat. The port took the other
          // stream's AR first, so it was shared when this key burst was chosen.
          if (nb.key) begin
            int unsigned keys;
            bit          other;
            keys  = 0;
            other = 1'b0;
            foreach (outst[p][i]) begin
              if (outst[p][i].key) keys++;
              else other = 1'b1;
            end
            check(keys <= KeyAloneBursts,
                  $sformatf("%0d key bursts on port %0d, at most %0d", keys, p, KeyAloneBursts));
            if (other) begin
              key_shared_ars++;
              check(keys <= KeyShareBursts,
                    $sformatf("%0d key bursts on port %0d beside another stream, at most %0d",
                              keys, p, KeyShareBursts));
            end else if (keys > key_alone_peak) begin
              key_alone_peak = keys;
            end
          end
        end
        ar_ready[p] <= ($urandom_range(99, 0) < ar_ready_pct);

        if (cur[p] < 0) begin
          ready_idx.delete();
          for (int i = 0; i < outst[p].size(); i++) begin
            if (outst[p][i].ready_at <= cycle) ready_idx.push_back(i);
          end
          if (ready_idx.size() != 0 && $urandom_range(99, 0) < r_valid_pct) begin
            pick   = r_in_order ? ready_idx[0] : ready_idx[$urandom_range(ready_idx.size() - 1, 0)];
            cur[p] = pick;
            beat   = (outst[p][pick].addr >> 6) + outst[p][pick].next;
            r_valid[p] <= 1'b1;
            r[p].id    <= outst[p][pick].id;
            r[p].data  <= mem.exists(beat) ? mem[beat] : '0;
            r[p].resp  <= mem_resp.exists(beat) ? mem_resp[beat] : AxiRespOkay;
            r[p].last  <= (outst[p][pick].next == outst[p][pick].len);
          end else begin
            r_valid[p] <= 1'b0;
            r[p]       <= '0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scratchpad write port
  // ===========================================================================

  localparam int unsigned DiscardBound = 40;

  logic [31:0] spad [int unsigned];
  logic [SpadGroups-1:0] gnt_roll;
  bit                    ntt_beside;
  logic                  ntt_half;

  // a job is reported waiting only in the cycle after a group was refused or
  // a skid buffer held a limb or key beat, and only while it has work
  logic               refused_group_q;
  logic [NumJobs-1:0] refused_busy_q;

  always @(posedge clk) begin
    logic skid_held;
    logic group_refused;
    skid_held     = 1'b0;
    group_refused = 1'b0;
    for (int g = 0; g < SpadGroups; g++) begin
      group_refused |= spad_req.valid && spad_req.en[g*BeatWords] && !spad_gnt[g];
    end
    for (int p = 0; p < AxiPorts; p++) begin
      for (int e = 0; e < vz_load_pkg::SkidDepth; e++) begin
        skid_held |= dut.skid_valid[p][e] && !dut.skid_beat[p][e].desc;
      end
    end
    refused_group_q <= skid_held || group_refused;
    refused_busy_q  <= busy;
    if (rst_n && (refused != '0)) begin
      check(refused_group_q, "waiting job without a refused group or a held beat");
      check((refused & ~refused_busy_q) == '0, $sformatf(
            "refused jobs %h without work (busy %h)", refused, refused_busy_q));
    end
  end

  // Every group of 16 banks is granted on its own. Beside an NTT, its writes
  // take one half of the banks (groups 0-3 or 4-7) in the order 0, 1, 1, 0.
  // A held group is refused in 12 of every 16 cycles. A held grant refuses
  // every group.
  int held_group;
  bit grant_hold = 1'b0;

  assign ntt_half = cycle[0] ^ cycle[1];

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      spad_gnt[g] = spad_req.valid && spad_req.en[g*BeatWords] && gnt_roll[g] &&
                    !(ntt_beside && (g / 4 == int'(ntt_half))) &&
                    !(g == held_group && cycle % 16 < 12) && !grant_hold;
    end
  end

  // Waits of the group heads, counted as the scratchpad counts them. While a
  // test sets wait_exact for its one job, the job must be reported in the
  // cycle after a head was refused, or a skid buffer held a limb beat for a
  // group, whose wait up to that cycle is within the bound, and in no other.
  // The write client's late flag of every group must follow the same count.
  localparam int unsigned WaitBound = SpadYieldAfter + 1;

  bit          wait_exact = 1'b0;
  int          wait_job = 0;
  int unsigned group_wait [SpadGroups];
  bit          wait_due_q = 1'b0;
  int unsigned wait_wrong = 0;

  always @(posedge clk) begin
    bit due;
    bit late [SpadGroups];
    due = 1'b0;
    if (!rst_n) begin
      foreach (group_wait[g]) group_wait[g] = 0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        bit          lost;
        int unsigned upto;
        lost          = spad_req.valid && spad_req.en[g*BeatWords] && !spad_gnt[g];
        upto          = group_wait[g] + int'(lost);
        late[g]       = upto > WaitBound;
        if (wait_exact && (dut.wr_late[g] != late[g])) begin
          wait_wrong++;
          $display("%0d: group %0d late flag %0b after a wait of %0d", cycle, g, dut.wr_late[g],
                   upto);
        end
        due          |= lost && !late[g];
        group_wait[g] = lost ? upto : 0;
      end
      for (int p = 0; p < AxiPorts; p++) begin
        for (int e = 0; e < vz_load_pkg::SkidDepth; e++) begin
          due |= dut.skid_valid[p][e] && !dut.skid_beat[p][e].desc &&
                 !late[dut.skid_beat[p][e].group];
        end
      end
      if (wait_exact && (refused != (wait_due_q ? NumJobs'(1) << wait_job : '0))) begin
        wait_wrong++;
        if (wait_wrong <= 3) begin
          $display("%0d: refused %h, expected job %0d %0s", cycle, refused, wait_job,
                   wait_due_q ? "waiting" : "not waiting");
        end
      end
    end
    wait_due_q <= due;
  end

  // Ages of the skid entries, kept from the skid valids and takes. A beat
  // taken into its group, or to the descriptor port, must not have waited
  // less than another buffered beat of the same class on any port. Ages
  // saturate where the write client's do.
  localparam int unsigned AgeCap = 63;

  int unsigned skid_age [AxiPorts][vz_load_pkg::SkidDepth];
  int unsigned order_seen;
  int unsigned order_bad;

  function automatic int unsigned skid_class(input int unsigned p, input int unsigned e);
    return dut.skid_beat[p][e].desc ? SpadGroups : int'(dut.skid_beat[p][e].group);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (skid_age[p, e]) skid_age[p][e] = 0;
    end else begin
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        for (int unsigned e = 0; e < vz_load_pkg::SkidDepth; e++) begin
          if (dut.skid_take[p][e]) begin
            bit contested;
            bit bad;
            contested = 1'b0;
            bad       = 1'b0;
            for (int unsigned o = 0; o < AxiPorts; o++) begin
              for (int unsigned f = 0; f < vz_load_pkg::SkidDepth; f++) begin
                if ((o != p || f != e) && dut.skid_valid[o][f] &&
                    skid_class(o, f) == skid_class(p, e)) begin
                  contested |= (o != p);
                  bad |= (skid_age[o][f] > AgeCap ? AgeCap : skid_age[o][f]) >
                         (skid_age[p][e] > AgeCap ? AgeCap : skid_age[p][e]);
                end
              end
            end
            order_seen += contested;
            if (bad) begin
              order_bad++;
              $display("%0d: port %0d skid entry %0d of class %0d taken after %0d cycles, an older beat waits",
                       cycle, p, e, skid_class(p, e), skid_age[p][e]);
            end
          end
        end
      end
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        for (int unsigned e = 0; e < vz_load_pkg::SkidDepth; e++) begin
          skid_age[p][e] = (dut.skid_valid[p][e] && !dut.skid_take[p][e]) ? skid_age[p][e] + 1 : 0;
        end
      end
    end
  end

  // Read data of an aborted job stops reaching its region once the beats
  // already buffered at the abort have drained. The bound assumes grants
  // keep coming, so a case that holds them back is left to the next check.
  function automatic int aborted_owner(input int unsigned page);
    for (int i = 0; i < cases.size(); i++) begin
      if (cases[i].active && !cases[i].grants_held && page >= cases[i].page &&
          page < cases[i].page + (cases[i].slots * cases[i].n + 4095) / 4096 &&
          abort_mask[cases[i].job] && cycle > abort_at[cases[i].job] + DiscardBound) begin
        return i;
      end
    end
    return -1;
  endfunction

  // an aborted job writes nothing once the engine has released its busy
  function automatic int released_owner(input int unsigned page);
    for (int i = 0; i < cases.size(); i++) begin
      if (cases[i].active && page >= cases[i].page &&
          page < cases[i].page + (cases[i].slots * cases[i].n + 4095) / 4096 &&
          abort_mask[cases[i].job] && !busy[cases[i].job]) begin
        return i;
      end
    end
    return -1;
  endfunction

  // ring writes of an aborted key stream stop once buffered beats drained
  function automatic int aborted_key(input int unsigned page);
    for (int i = 0; i < kcases.size(); i++) begin
      if (kcases[i].active && page >= kcases[i].page &&
          page < kcases[i].page + (kcases[i].slots * kcases[i].n + 4095) / 4096 &&
          abort_mask[kcases[i].job] && cycle > abort_at[kcases[i].job] + 40) begin
        return i;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int owner;
    for (int g = 0; g < SpadGroups; g++) begin
      gnt_roll[g] <= ($urandom_range(99, 0) < gnt_pct);
    end
    if (rst_n && spad_gnt != '0) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (spad_req.en[b] && spad_gnt[b/BeatWords]) begin
          spad[int'(spad_req.row[b]) * 128 + b] = spad_req.data[b];
          owner = aborted_owner(int'(spad_req.row[b]) / 32);
          if (owner >= 0) begin
            check(1'b0, $sformatf("%s: write into the region after the abort",
                                  cases[owner].name));
          end
          owner = released_owner(int'(spad_req.row[b]) / 32);
          if (owner >= 0) begin
            check(1'b0, $sformatf("%s: write into the region after busy was released",
                                  cases[owner].name));
          end
          owner = aborted_key(int'(spad_req.row[b]) / 32);
          if (owner >= 0) begin
            check(1'b0, $sformatf("%s: ring write after the abort", kcases[owner].name));
          end
        end
      end
    end
  end

  function automatic int unsigned limb_mismatches(LoadCase c, input int unsigned l);
    int unsigned bad;
    int unsigned rel;
    int unsigned key;
    bad = 0;
    for (int unsigned j = 0; j < c.n; j++) begin
      rel = c.burst_reg[l*c.nb + j/256] + (j % 256);
      key = spad_key(c.page, rel);
      if (!spad.exists(key) || spad[key] !== c.data[l*c.n + j]) bad++;
    end
    return bad;
  endfunction

  // ===========================================================================
  // Progress, errors and descriptor beats
  // ===========================================================================

  err_event_t  err_log [$];
  desc_beat_t  desc_log [$];
  bit          auto_abort;
  int unsigned stray_reports;

  always @(posedge clk) begin
    int ci;
    if (rst_n) begin
      if (unit_prog.start.valid) begin
        ci = find_case(unit_prog.start.job, unit_prog.start.attempt, unit_prog.start.step);
        if (ci < 0) stray_reports++;
        else cases[ci].starts++;
      end
      if (unit_prog.limb.valid) begin
        ci = find_case(unit_prog.limb.job, unit_prog.limb.attempt, unit_prog.limb.step);
        if (ci < 0 || (abort_mask[unit_prog.limb.job] &&
                       cycle > abort_at[unit_prog.limb.job] + 4)) begin
          stray_reports++;
        end else begin
          check(cases[ci].starts == 1, $sformatf("%s: start before limbs", cases[ci].name));
          check(limb_mismatches(cases[ci], cases[ci].reported) == 0,
                $sformatf("%s: limb %0d fully written when reported", cases[ci].name,
                          cases[ci].reported));
          cases[ci].reported++;
        end
      end
      if (err_event.valid) begin
        err_log.push_back(err_event);
        if (auto_abort && !abort_mask[err_event.job]) begin
          abort_mask[err_event.job] <= 1'b1;
          abort_at[err_event.job]   <= cycle + 1;
        end
      end
      if (desc_beat.valid) begin
        desc_log.push_back(desc_beat);
      end
    end
  end

  // ===========================================================================
  // Key stream consumer
  // ===========================================================================

  // key material with words below q_i, and the planned bursts of the stream
  task automatic build_key(KeyCase k);
    longint unsigned q;
    longint unsigned sum;
    logic [31:0]     w;
    int unsigned     lw;
    k.data.delete();
    k.trl_sum.delete();
    lw = k.limb_words();
    for (int unsigned i = 0; i < k.limbs; i++) begin
      q   = mod_q(k.first_mod + i);
      sum = 0;
      for (int unsigned j = 0; j < lw; j++) begin
        w = 32'(64'($urandom) % q);
        k.data.push_back(w);
        mem_write(k.limb_addr(i) + 4 * j, w);
        sum = (sum + ((64'(j) + 1) * 64'(w)) % q) % q;
      end
      k.trl_sum.push_back(32'(sum));
      mem_write(k.trl_addr(i), 32'(sum));
      mem_write(k.trl_addr(i) + 4, {19'h0, 5'(k.log_n), 2'h0, 6'(k.first_mod + i)});
      for (int unsigned m = 2; m < 16; m++) mem_write(k.trl_addr(i) + 4 * m, '0);
      for (int unsigned b = 0; b < k.bpl; b++) begin
        side_len[k.limb_addr(i) + 1024 * b]   = 15;
        side_reads[k.limb_addr(i) + 1024 * b] = 0;
        key_addr[k.limb_addr(i) + 1024 * b]   = 1'b1;
      end
      side_len[k.trl_addr(i)]   = 0;
      side_reads[k.trl_addr(i)] = 0;
      key_addr[k.trl_addr(i)]   = 1'b1;
    end
  endtask

  function automatic logic [31:0] key_sum(KeyCase k, input int unsigned i);
    longint unsigned q;
    longint unsigned sum;
    int unsigned     lw;
    q   = mod_q(k.first_mod + i);
    sum = 0;
    lw  = k.limb_words();
    for (int unsigned j = 0; j < lw; j++) begin
      sum = (sum + ((64'(j) + 1) * 64'(k.data[i*lw + j])) % q) % q;
    end
    return 32'(sum);
  endfunction

  function automatic key_req_t key_req_of(KeyCase k);
    key_req_t req;
    req              = '0;
    req.valid        = 1'b1;
    req.job          = 5'(k.job);
    req.attempt      = 4'(k.attempt);
    req.step         = 4'(k.step);
    req.queue        = 4'(k.job % 16);
    req.log_n        = 5'(k.log_n);
    req.region_base  = 10'(k.page);
    req.region_slots = 8'(k.slots);
    req.addr         = 48'(k.addr);
    req.limbs        = 7'(k.limbs);
    req.digits       = 4'(k.digits);
    req.first_mod    = 6'(k.first_mod);
    req.ring_slot    = 8'(k.ring_slot);
    req.ring_slots   = 8'(k.ring_slots);
    return req;
  endfunction

  // words of stream burst b that are not where the ring should hold them
  function automatic int unsigned key_burst_bad(KeyCase k, input int unsigned b);
    int unsigned bad;
    int unsigned i;
    int unsigned bl;
    int unsigned rel;
    int unsigned key;
    bad = 0;
    i   = b / k.bpl;
    bl  = b % k.bpl;
    for (int unsigned w = 0; w < 256; w++) begin
      rel = k.ring_slot * k.n + 256 * (b % k.ring) + w;
      key = spad_key(k.page, rel);
      if (!spad.exists(key) || spad[key] !== k.data[i*k.limb_words() + 256*bl + w]) bad++;
    end
    return bad;
  endfunction

  // The vector unit stand-in: it checks every burst in the ring when it
  // lands and again when it is released, and releases in order after a
  // random delay. It returns when the stream closes, on a time-out or reset.
  task automatic key_run(KeyCase k, input int unsigned timeout);
    int unsigned     t;
    int unsigned     bad_land;
    int unsigned     bad_rel;
    bit              seen;
    bit              ready;
    longint unsigned due [$];
    k.landed   = 0;
    k.checked  = 0;
    k.released = 0;
    k.closed   = 1'b0;
    k.active   = 1'b1;
    k.err_base = err_log.size();
    bad_land   = 0;
    bad_rel    = 0;
    seen       = 1'b0;
    kcases.push_back(k);
    @(negedge clk);
    key_rel.released = '0;
    key_req          = key_req_of(k);
    do begin
      ready = key_req_ready;
      @(negedge clk);
    end while (!ready && rst_n);
    key_req.valid = 1'b0;
    t = 0;
    while (!k.closed && t < timeout && rst_n) begin
      @(posedge clk);
      t++;
      if (!rst_n) break;
      if (key_stat.valid && key_stat.job == 5'(k.job) && key_stat.attempt == 4'(k.attempt)) begin
        seen = 1'b1;
        if (int'(key_stat.landed) < int'(k.landed) ||
            int'(key_stat.checked) < int'(k.checked)) begin
          check(1'b0, $sformatf("%s: landed or checked count went back", k.name));
        end
        while (k.landed < int'(key_stat.landed) && k.landed < k.total) begin
          if (key_burst_bad(k, k.landed) != 0) bad_land++;
          due.push_back(cycle + $urandom_range(k.rel_max, k.rel_min));
          k.landed++;
        end
        if (int'(key_stat.landed) > k.total || int'(key_stat.checked) > k.limbs) begin
          check(1'b0, $sformatf("%s: counts past the stream", k.name));
        end
        k.checked = key_stat.checked;
        if (due.size() != 0 && due[0] <= cycle) begin
          if (key_burst_bad(k, k.released) != 0) bad_rel++;
          void'(due.pop_front());
          k.released++;
          key_rel.released <= 20'(k.released);
        end
      end else if (seen) begin
        k.closed    = 1'b1;
        k.closed_at = cycle;
      end
    end
    check(bad_land == 0, $sformatf("%s: %0d bursts not in the ring when landed", k.name,
                                   bad_land));
    check(bad_rel == 0, $sformatf("%s: %0d bursts overwritten before release", k.name,
                                  bad_rel));
  endtask

  function automatic int unsigned side_misreads(KeyCase k);
    int unsigned bad;
    bad = 0;
    for (int unsigned i = 0; i < k.limbs; i++) begin
      for (int unsigned b = 0; b < k.bpl; b++) begin
        if (side_reads[k.limb_addr(i) + 1024 * b] != 1) bad++;
      end
      if (side_reads[k.trl_addr(i)] != 1) bad++;
    end
    return bad;
  endfunction

  task automatic key_finish(KeyCase k);
    int unsigned t;
    check(k.closed, $sformatf("%s: stream closed", k.name));
    check(k.landed == k.total && k.released == k.total,
          $sformatf("%s: %0d landed and %0d released of %0d bursts", k.name, k.landed,
                    k.released, k.total));
    check(k.checked == k.limbs, $sformatf("%s: %0d of %0d key limbs checked", k.name, k.checked,
                                          k.limbs));
    t = 0;
    while ((busy[k.job] || !key_req_ready) && t < 200) begin
      @(posedge clk);
      t++;
    end
    check(!busy[k.job] && key_req_ready, $sformatf("%s: context free again", k.name));
    check(side_misreads(k) == 0, $sformatf("%s: every key burst and trailer read once", k.name));
    for (int i = int'(k.err_base); i < err_log.size(); i++) begin
      check(!(err_log[i].job == 5'(k.job) && err_log[i].attempt == 4'(k.attempt)),
            $sformatf("%s: unexpected error cause %0d", k.name, err_log[i].cause));
    end
    k.active = 1'b0;
  endtask

  // ===========================================================================
  // Constant block consumers
  // ===========================================================================

  // padded block and trailer, with constant words of any 32-bit value
  task automatic build_const(ConstCase c, input bit all_ones);
    longint unsigned q;
    longint unsigned sum;
    logic [31:0]     w;
    q   = mod_q(c.mod_index);
    sum = 0;
    c.data.delete();
    for (int unsigned j = 0; j < 256 * c.bursts; j++) begin
      w = (j < c.words) ? $urandom : '0;
      if (all_ones && j == c.words / 2) w = '1;
      c.data.push_back(w);
      mem_write(c.addr + 4 * j, w);
      sum = (sum + ((64'(j) + 1) * 64'(w)) % q) % q;
    end
    mem_write(c.addr + 1024 * c.bursts, 32'(sum));
    mem_write(c.addr + 1024 * c.bursts + 4, {19'h0, 5'(c.log_n), 2'h0, 6'(c.mod_index)});
    for (int unsigned m = 2; m < 16; m++) mem_write(c.addr + 1024 * c.bursts + 4 * m, '0);
    for (int unsigned b = 0; b < c.bursts; b++) begin
      side_len[c.addr + 1024 * b]   = 15;
      side_reads[c.addr + 1024 * b] = 0;
    end
    side_len[c.addr + 1024 * c.bursts]   = 0;
    side_reads[c.addr + 1024 * c.bursts] = 0;
  endtask

  function automatic logic [31:0] const_sum(ConstCase c);
    longint unsigned q;
    longint unsigned sum;
    q   = mod_q(c.mod_index);
    sum = 0;
    for (int unsigned j = 0; j < 256 * c.bursts; j++) begin
      sum = (sum + ((64'(j) + 1) * 64'(c.data[j])) % q) % q;
    end
    return 32'(sum);
  endfunction

  function automatic const_req_t const_req_of(ConstCase c);
    const_req_t req;
    req           = '0;
    req.valid     = 1'b1;
    req.job       = 5'(c.job);
    req.attempt   = 4'(c.attempt);
    req.step      = 4'(c.step);
    req.queue     = 4'(c.job % 16);
    req.log_n     = 5'(c.log_n);
    req.addr      = 48'(c.addr);
    req.bursts    = 5'(c.bursts);
    req.mod_index = 6'(c.mod_index);
    return req;
  endfunction

  task automatic send_const(ConstCase c);
    bit ready;
    for (int i = 0; i < 256; i++) c.got[i] = 1'b0;
    c.beats      = 0;
    c.dups       = 0;
    c.bad_data   = 0;
    c.dones      = 0;
    c.early_done = 0;
    c.active     = 1'b1;
    c.err_base   = err_log.size();
    ccases.push_back(c);
    @(negedge clk);
    const_req[c.dst] = const_req_of(c);
    // the choice between consumers depends on both valids, so ready is read
    // once the other consumer's request of the same edge has settled
    do begin
      #0.1 ready = const_req_ready[c.dst];
      @(negedge clk);
    end while (!ready);
    const_req[c.dst].valid = 1'b0;
  endtask

  int unsigned stray_const;

  always @(posedge clk) begin
    int           ci;
    int unsigned  b;
    logic [511:0] want;
    if (rst_n) begin
      for (int d = 0; d < NumConstDst; d++) begin
        if (const_beat[d].valid || const_beat[d].done) begin
          ci = -1;
          for (int i = 0; i < ccases.size(); i++) begin
            if (ccases[i].active && ccases[i].dst == d && 5'(ccases[i].job) == const_beat[d].job &&
                4'(ccases[i].attempt) == const_beat[d].attempt) begin
              ci = i;
            end
          end
          if (ci < 0) begin
            stray_const++;
          end else if (const_beat[d].valid) begin
            b = int'(const_beat[d].beat);
            if (b >= 16 * ccases[ci].bursts) begin
              ccases[ci].bad_data++;
            end else begin
              for (int w = 0; w < 16; w++) want[32*w+:32] = ccases[ci].data[16*b + w];
              if (ccases[ci].got[b]) ccases[ci].dups++;
              ccases[ci].got[b] = 1'b1;
              if (const_beat[d].data !== want) ccases[ci].bad_data++;
            end
            if (ccases[ci].beats == 0) ccases[ci].first_at = cycle;
            ccases[ci].beats++;
            if (ccases[ci].dones != 0) ccases[ci].early_done++;
          end else begin
            ccases[ci].dones++;
            ccases[ci].done_at = cycle;
            if (ccases[ci].beats != 16 * ccases[ci].bursts) ccases[ci].early_done++;
          end
        end
      end
    end
  end

  task automatic const_finish(ConstCase c, input int unsigned timeout);
    int unsigned t;
    int unsigned missing;
    t = 0;
    while (c.dones == 0 && t < timeout) begin
      @(posedge clk);
      t++;
    end
    missing = 0;
    for (int unsigned b = 0; b < 16 * c.bursts; b++) if (!c.got[b]) missing++;
    check(c.dones == 1, $sformatf("%s: one done pulse", c.name));
    check(c.beats == 16 * c.bursts && missing == 0 && c.dups == 0,
          $sformatf("%s: %0d beats, %0d missing, %0d repeated", c.name, c.beats, missing, c.dups));
    check(c.bad_data == 0, $sformatf("%s: %0d beats with wrong data or index", c.name,
                                     c.bad_data));
    check(c.early_done == 0, $sformatf("%s: done after the last beat", c.name));
    wait_cycles(5);
    check(c.dones == 1, $sformatf("%s: no second done", c.name));
    for (int i = int'(c.err_base); i < err_log.size(); i++) begin
      check(!(err_log[i].job == 5'(c.job) && err_log[i].attempt == 4'(c.attempt)),
            $sformatf("%s: unexpected error cause %0d", c.name, err_log[i].cause));
    end
    t = 0;
    while (busy[c.job] && t < 200) begin
      @(posedge clk);
      t++;
    end
    check(!busy[c.job], $sformatf("%s: busy released", c.name));
    c.active = 1'b0;
  endtask

  // ===========================================================================
  // Key and constant errors
  // ===========================================================================

  // the first event of the attempt, then the integrity stand-in's drain
  task automatic side_error(input string name, input int unsigned job, input int unsigned attempt,
                            input int unsigned step, input cause_e cause, input int limb,
                            input int unsigned from, output int idx,
                            input int unsigned timeout);
    int unsigned t;
    int          hits;
    t   = 0;
    idx = -1;
    while (idx < 0 && t < timeout) begin
      for (int i = int'(from); i < err_log.size(); i++) begin
        if (idx < 0 && err_log[i].job == 5'(job) && err_log[i].attempt == 4'(attempt)) idx = i;
      end
      @(posedge clk);
      t++;
    end
    check(idx >= 0, $sformatf("%s: error event seen", name));
    if (idx >= 0) begin
      check(err_log[idx].cause == cause,
            $sformatf("%s: cause %0d, expected %0d", name, err_log[idx].cause, cause));
      check(err_log[idx].has_job && err_log[idx].step == 4'(step) &&
            err_log[idx].queue == 4'(job % 16), $sformatf("%s: event tags", name));
      if (limb >= 0) begin
        check(err_log[idx].limb == 7'(limb),
              $sformatf("%s: limb %0d, expected %0d", name, err_log[idx].limb, limb));
      end
    end
    t = 0;
    while ((busy[job] || !abort_mask[job]) && t < 20000) begin
      @(posedge clk);
      t++;
    end
    check(abort_mask[job] && !busy[job], $sformatf("%s: busy released after abort", name));
    hits = 0;
    for (int i = int'(from); i < err_log.size(); i++) begin
      if (err_log[i].job == 5'(job) && err_log[i].attempt == 4'(attempt)) hits++;
    end
    check(hits == 1, $sformatf("%s: %0d events for the attempt", name, hits));
    wait_cycles(20);
    @(negedge clk);
    abort_mask[job] = 1'b0;
  endtask

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done(LoadCase c, input int unsigned timeout);
    int unsigned t;
    t = 0;
    while (c.reported < c.limbs && t < timeout) begin
      @(posedge clk);
      t++;
    end
    check(c.reported == c.limbs, $sformatf("%s: %0d of %0d limbs reported", c.name, c.reported,
                                           c.limbs));
    check(c.starts == 1, $sformatf("%s: one start report", c.name));
    t = 0;
    while (busy[c.job] && t < 200) begin
      @(posedge clk);
      t++;
    end
    check(!busy[c.job], $sformatf("%s: busy released", c.name));
    for (int unsigned l = 0; l < c.limbs; l++) begin
      check(limb_mismatches(c, l) == 0, $sformatf("%s: limb %0d in the scratchpad", c.name, l));
    end
    foreach (err_log[i]) begin
      check(!(err_log[i].job == 5'(c.job) && err_log[i].attempt == 4'(c.attempt)),
            $sformatf("%s: unexpected error cause %0d", c.name, err_log[i].cause));
    end
    c.active = 1'b0;
  endtask

  task automatic abort_job(input int unsigned job);
    @(negedge clk);
    abort_mask[job] = 1'b1;
    abort_at[job]   = cycle;
  endtask

  // integrity stand-in: wait until the engine dropped the job, then release it
  task automatic drain_job(LoadCase c, input int unsigned timeout);
    int unsigned t;
    t = 0;
    while ((busy[c.job] || !abort_mask[c.job]) && t < timeout) begin
      @(posedge clk);
      t++;
    end
    check(abort_mask[c.job] && !busy[c.job], $sformatf("%s: busy released after abort", c.name));
    wait_cycles(20);
    @(negedge clk);
    abort_mask[c.job] = 1'b0;
    c.active = 1'b0;
  endtask

  task automatic expect_error(LoadCase c, input cause_e cause, input int limb,
                              input int unsigned timeout);
    int unsigned t;
    int          hits;
    int          idx;
    t   = 0;
    idx = -1;
    while (idx < 0 && t < timeout) begin
      @(posedge clk);
      t++;
      foreach (err_log[i]) begin
        if (idx < 0 && err_log[i].job == 5'(c.job) && err_log[i].attempt == 4'(c.attempt)) begin
          idx = i;
        end
      end
    end
    check(idx >= 0, $sformatf("%s: error event seen", c.name));
    if (idx >= 0) begin
      check(err_log[idx].cause == cause,
            $sformatf("%s: cause %0d, expected %0d", c.name, err_log[idx].cause, cause));
      check(err_log[idx].has_job && err_log[idx].step == 4'(c.step) &&
            err_log[idx].queue == 4'(c.job % 16), $sformatf("%s: event tags", c.name));
      if (limb >= 0) begin
        check(err_log[idx].limb == 7'(limb),
              $sformatf("%s: limb %0d, expected %0d", c.name, err_log[idx].limb, limb));
      end
    end
    drain_job(c, 20000);
    hits = 0;
    foreach (err_log[i]) begin
      if (err_log[i].job == 5'(c.job) && err_log[i].attempt == 4'(c.attempt)) hits++;
    end
    check(hits == 1, $sformatf("%s: %0d events for the attempt", c.name, hits));
    if (limb >= 0) begin
      check(c.reported <= limb, $sformatf("%s: no report from the failing limb on", c.name));
    end
  endtask

  task automatic traffic(input int unsigned ar_pct, input int unsigned r_pct,
                         input int unsigned g_pct, input int unsigned lmin,
                         input int unsigned lmax);
    ar_ready_pct = ar_pct;
    r_valid_pct  = r_pct;
    gnt_pct      = g_pct;
    lat_min      = lmin;
    lat_max      = lmax;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic t_linear;
    LoadCase c;
    c = new("linear g0", 1, 12, 3, 0, 4);
    c.first_mod = 1;
    build_case(c);
    send_case(c);
    wait_done(c, 20000);
  endtask

  task automatic t_packed;
    LoadCase c;
    c = new("packed g1", 2, 13, 2, 4, 2);
    c.granule  = 1'b1;
    c.mem_incr = 1;
    c.reg_incr = 1;
    build_case(c);
    send_case(c);
    wait_done(c, 20000);
  endtask

  task automatic t_gather_modulo;
    LoadCase c;
    c = new("modulo gather g0", 3, 12, 3, 8, 4);
    c.mem_mode    = 1;
    c.mem_index   = 36;
    c.mem_incr    = 18;
    c.mem_mod_len = 54;
    c.reg_index   = 16;
    c.reg_incr    = 16;
    build_case(c);
    send_case(c);
    wait_done(c, 20000);
  endtask

  task automatic t_reverse_region;
    LoadCase c;
    c = new("reverse carry region g1", 4, 12, 2, 12, 2);
    c.granule  = 1'b1;
    c.mem_incr = 1;
    c.reg_mode = 2;
    c.reg_rc   = 5;
    c.reg_incr = 16;
    build_case(c);
    send_case(c);
    wait_done(c, 20000);
  endtask

  task automatic t_reverse_memory;
    LoadCase c;
    c = new("reverse carry memory g1", 5, 12, 1, 14, 1);
    c.granule     = 1'b1;
    c.mem_mode    = 2;
    c.mem_rc      = 5;
    c.mem_index   = 3;
    c.mem_incr    = 16;
    c.reg_mode    = 1;
    c.reg_index   = 3;
    c.reg_incr    = 1;
    c.reg_mod_len = 16;
    build_case(c);
    send_case(c);
    wait_done(c, 20000);
  endtask

  task automatic t_big_limb;
    LoadCase c;
    c = new("2^16 limb of q-1 words", 21, 16, 1, 32, 1);
    c.first_mod = 0;
    c.max_words = 1'b1;
    build_case(c);
    send_case(c);
    wait_done(c, 40000);
  endtask

  task automatic t_concurrent;
    LoadCase     c [4];
    int unsigned seen;
    logic [511:0] want;
    c[0] = new("concurrent a", 6, 12, 5, 16, 5);
    c[1] = new("concurrent b", 7, 13, 3, 21, 3);
    c[2] = new("concurrent c", 8, 12, 4, 27, 4);
    c[3] = new("concurrent d", 9, 12, 6, 31, 6);
    c[1].granule  = 1'b1;
    c[1].mem_incr = 1;
    c[1].reg_incr = 1;
    c[3].reg_mode = 2;
    c[3].reg_rc   = 7;
    c[3].reg_incr = 64;
    c[3].slots    = 8;
    for (int i = 0; i < 4; i++) build_case(c[i]);
    for (int unsigned s = 0; s < 3; s++) begin
      for (int unsigned k = 0; k < 16; k++) begin
        mem[(DescWindow + 1024 * s) / 64 + k] = {16{$urandom}};
      end
    end
    desc_log.delete();
    for (int i = 0; i < 4; i++) send_case(c[i]);
    for (int unsigned s = 0; s < 3; s++) begin
      send_desc(s, DescWindow + 1024 * s);
      wait_cycles(7);
    end
    for (int i = 0; i < 4; i++) wait_done(c[i], 40000);
    seen = 0;
    for (int unsigned s = 0; s < 3; s++) begin
      int unsigned k;
      k = 0;
      foreach (desc_log[i]) begin
        if (desc_log[i].slot == 2'(s)) begin
          want = mem[(DescWindow + 1024 * s) / 64 + k];
          check(desc_log[i].beat == 4'(k) && desc_log[i].data == want && !desc_log[i].err,
                $sformatf("descriptor slot %0d beat %0d in order", s, k));
          k++;
        end
      end
      check(k == 16, $sformatf("descriptor slot %0d has 16 beats", s));
      seen += k;
    end
    check(seen == desc_log.size(), "no stray descriptor beats");
  endtask

  // more steps than contexts and queue places, sent back to back
  int unsigned step_refused;

  always @(posedge clk) begin
    if (rst_n && step_valid && !step_ready) step_refused++;
  end

  task automatic t_queue_full;
    LoadCase     c       [7];
    int unsigned refused;
    for (int i = 0; i < 7; i++) begin
      c[i] = new($sformatf("queued step %0d", i), 25 + i, 12, 2, 2 * i, 2);
      build_case(c[i]);
    end
    refused = step_refused;
    for (int i = 0; i < 7; i++) send_case(c[i]);
    check(step_refused > refused, "a step held while the queue is full");
    for (int i = 0; i < 7; i++) wait_done(c[i], 40000);
  endtask

  task automatic t_descriptor_error;
    int unsigned     k;
    longint unsigned start;
    for (int unsigned b = 0; b < 16; b++) mem[(DescWindow + 8192) / 64 + b] = {16{$urandom}};
    mem_resp[(DescWindow + 8192) / 64 + 9] = AxiRespDecErr;
    desc_log.delete();
    start = err_beats;
    send_desc(3, DescWindow + 8192);
    wait_cycles(400);
    check_injected(err_beats - start, "descriptor DECERR");
    k = 0;
    foreach (desc_log[i]) begin
      check(desc_log[i].slot == 2'd3 && desc_log[i].beat == 4'(k) &&
            desc_log[i].err == (k == 9), $sformatf("descriptor beat %0d error flag", k));
      k++;
    end
    check(k == 16, "descriptor with error response has 16 beats");
  endtask

  task automatic t_checksum;
    LoadCase c;
    c = new("checksum error", 10, 12, 3, 48, 3);
    build_case(c);
    mem_write(c.burst_mem[1*c.nb + 2] + 4 * 100,
              32'((64'(mem_read(c.burst_mem[1*c.nb + 2] + 4 * 100)) + 1) % mod_q(c.first_mod + 1)));
    send_case(c);
    expect_error(c, CauseLoadChecksum, 1, 20000);
  endtask

  task automatic t_range;
    LoadCase c;
    c = new("range error", 11, 12, 2, 48, 2);
    c.first_mod = 9;
    build_case(c);
    mem_write(c.burst_mem[5] + 4 * 7, 32'(mod_q(9) + 3));
    send_case(c);
    expect_error(c, CauseLoadRange, 0, 20000);
  endtask

  task automatic t_trailer;
    LoadCase c;
    c = new("trailer mismatch", 12, 12, 3, 48, 3);
    build_case(c);
    mem_write(c.trl_mem[2] + 4, {19'h0, 5'(c.log_n), 2'h0, 6'(c.first_mod + 3)});
    send_case(c);
    expect_error(c, CauseTrailer, 2, 20000);
  endtask

  task automatic t_extent;
    LoadCase c;
    c = new("extent violation", 13, 12, 3, 48, 3);
    build_case(c);
    c.ext_len_kib = c.mem_incr + 7;
    send_case(c);
    expect_error(c, CauseLoadExtent, 1, 20000);
  endtask

  task automatic t_region;
    LoadCase c;
    int      hits;
    c = new("region violation", 14, 12, 3, 48, 2);
    build_case(c);
    send_case(c);
    expect_error(c, CauseRegion, 2, 20000);
    hits = 0;
    foreach (ar_log_addr[i]) begin
      if (ar_log_job[i] == 14 && ar_log_addr[i] >= c.burst_mem[2*c.nb]) hits++;
    end
    check(hits == 0, "no AR for the limb outside the region");
  endtask

  task automatic t_slverr;
    LoadCase         c;
    longint unsigned start;
    c = new("slverr", 15, 12, 2, 48, 2);
    build_case(c);
    mem_resp[(c.burst_mem[1*c.nb + 3] >> 6) + 5] = AxiRespSlvErr;
    start = err_beats;
    send_case(c);
    expect_error(c, CauseReadSlvErr, 1, 20000);
    check_injected(err_beats - start, c.name);
    check(err_log[err_log.size()-1].detail == 64'(c.burst_mem[1*c.nb + 3] + 5 * 64),
          "slverr detail is the beat address");
  endtask

  // every read of one job fails while another job keeps loading
  task automatic t_decerr_storm;
    LoadCase         a;
    LoadCase         b;
    longint unsigned start;
    a = new("decerr storm", 16, 12, 3, 48, 3);
    b = new("beside the storm", 17, 12, 4, 52, 4);
    build_case(a);
    build_case(b);
    for (int i = 0; i < a.burst_mem.size(); i++) begin
      for (int k = 0; k < 16; k++) mem_resp[(a.burst_mem[i] >> 6) + k] = AxiRespDecErr;
    end
    for (int i = 0; i < a.trl_mem.size(); i++) mem_resp[a.trl_mem[i] >> 6] = AxiRespDecErr;
    start = err_beats;
    send_case(b);
    send_case(a);
    expect_error(a, CauseReadDecErr, -1, 20000);
    check_injected(err_beats - start, a.name);
    wait_done(b, 20000);
  endtask

  task automatic t_producer;
    LoadCase c;
    int      early;
    c = new("producer limb sync", 18, 12, 3, 56, 3);
    c.step         = 1;
    c.has_producer = 1'b1;
    c.producer     = 0;
    prog_tbl[18][0] = 0;
    build_case(c);
    ar_count[18] = 0;
    send_case(c);
    wait_cycles(300);
    check(ar_count[18] == 0, "no AR before the producer finished limb 0");
    prog_tbl[18][0] = 1;
    while (c.reported < 1) @(posedge clk);
    wait_cycles(300);
    early = 0;
    foreach (ar_log_addr[i]) begin
      if (ar_log_job[i] == 18 && ar_log_addr[i] >= c.burst_mem[c.nb]) early++;
    end
    check(early == 0 && c.reported == 1, "limb 1 waits for the producer's limb 1");
    prog_tbl[18][0] = 3;
    wait_done(c, 20000);
  endtask

  // abort in mid-traffic with ARREADY held low, then the retry completes
  task automatic t_abort;
    LoadCase     a;
    LoadCase     b;
    LoadCase     retry;
    int unsigned at_abort;
    a = new("aborted", 19, 13, 6, 32, 6);
    b = new("beside the abort", 20, 12, 4, 56, 4);
    build_case(a);
    build_case(b);
    traffic(50, 80, 70, 100, 200);
    send_case(a);
    send_case(b);
    while (a.reported < 2) @(posedge clk);
    traffic(0, 80, 70, 100, 200);
    wait_cycles(30);
    at_abort = a.reported;
    abort_job(19);
    wait_cycles(100);
    traffic(60, 80, 70, 100, 200);
    drain_job(a, 20000);
    check(a.reported <= at_abort + 1, "no limb reported long after the abort");
    wait_done(b, 40000);
    traffic(70, 85, 75, 10, 120);
    retry = new("retry", 19, 13, 6, 32, 6);
    retry.attempt = 1;
    build_case(retry);
    send_case(retry);
    wait_done(retry, 40000);
  endtask

  // Grants are held back at the abort, so beats stay in the skid buffers and
  // group queues after the last read beat of the job has arrived. Busy must
  // cover them, and a retry taken at once must not see them.
  task automatic hold_abort(LoadCase c);
    int unsigned t;
    c.grants_held = 1'b1;
    build_case(c);
    traffic(80, 90, 75, 10, 60);
    send_case(c);
    t = 0;
    while (c.reported < 1 && t < 20000) begin
      @(posedge clk);
      t++;
    end
    traffic(80, 90, 0, 10, 60);
    wait_cycles(80);
    abort_job(c.job);
    wait_cycles(100);
    traffic(80, 90, 1, 10, 60);
    t = 0;
    while ((busy[c.job] || !abort_mask[c.job]) && t < 40000) begin
      @(posedge clk);
      t++;
    end
    check(abort_mask[c.job] && !busy[c.job], $sformatf("%s: busy released after abort", c.name));
  endtask

  task automatic t_abort_skid;
    LoadCase a;
    LoadCase b;
    LoadCase retry;

    // nothing written after the release
    a = new("aborted with beats in the skid", 29, 13, 6, 32, 6);
    hold_abort(a);
    traffic(80, 90, 75, 10, 60);
    wait_cycles(300);
    @(negedge clk);
    abort_mask[a.job] = 1'b0;
    a.active = 1'b0;

    // retry at the release, with new data at the same addresses
    b = new("aborted with beats in the skid, retried at once", 30, 13, 6, 32, 6);
    hold_abort(b);
    @(negedge clk);
    abort_mask[b.job] = 1'b0;
    b.active = 1'b0;
    traffic(80, 90, 75, 10, 60);
    retry = new("retried at the release", 30, 13, 6, 32, 6);
    retry.attempt = 1;
    build_case(retry);
    send_case(retry);
    wait_done(retry, 40000);
  endtask

  task automatic t_mod_ded;
    LoadCase         c;
    longint unsigned start;
    c = new("modulus double error", 22, 12, 3, 48, 3);
    c.first_mod = 40;
    build_case(c);
    mod_ded[41] = 1'b1;
    start = ded_answers;
    send_case(c);
    expect_error(c, CauseModDed, 1, 20000);
    mod_ded[41] = 1'b0;
    check_injected(ded_answers - start, c.name);
  endtask

  // reset with reads outstanding, then a load from the first cycle after it
  task automatic t_reset;
    LoadCase a;
    LoadCase b;
    a = new("cut by reset", 23, 12, 4, 48, 4);
    build_case(a);
    send_case(a);
    wait_cycles(150);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    check(ar_valid == '0 && r_ready == '0 && !step_ready && !desc_req_ready,
          "ports closed in reset");
    a.active = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    b = new("after reset", 24, 12, 2, 52, 2);
    build_case(b);
    send_case(b);
    wait_done(b, 20000);
  endtask

  // Two 2^13 loads at a fixed 200-cycle latency, bursts returned in issue
  // order, no backpressure. The read ports should stay at least 90% busy
  // between the first and the last R beat, or the trackers, limb windows or
  // skid drain are too small.
  longint unsigned beats_seen;
  longint unsigned first_beat;
  longint unsigned last_beat;

  always @(posedge clk) begin
    for (int p = 0; p < AxiPorts; p++) begin
      if (rst_n && r_valid[p] && r_ready[p]) begin
        if (beats_seen == 0) first_beat = cycle;
        beats_seen++;
        last_beat = cycle;
      end
    end
  end

  task automatic t_throughput;
    LoadCase a;
    LoadCase b;
    real     busy_pct;
    a = new("throughput a", 25, 13, 8, 0, 8);
    b = new("throughput b", 26, 13, 8, 16, 8);
    a.granule  = 1'b1;
    a.mem_incr = 1;
    a.reg_incr = 1;
    build_case(a);
    build_case(b);
    traffic(100, 100, 100, 200, 200);
    r_in_order = 1'b1;
    wait_cycles(300);
    beats_seen = 0;
    send_case(a);
    send_case(b);
    wait_done(a, 40000);
    wait_done(b, 40000);
    busy_pct = 100.0 * real'(beats_seen) / (real'(AxiPorts) * real'(last_beat - first_beat + 1));
    $display("measured: read ports busy %0.1f%% over %0d beats", busy_pct, beats_seen);
    check(busy_pct >= 90.0, "read ports at least 90% busy at 200-cycle latency");
    traffic(70, 85, 75, 10, 120);
    r_in_order = 1'b0;
  endtask

  // The same two loads beside the write pattern of a running NTT, which
  // leaves exactly the 64 banks the four ports need. Only a choice among
  // every buffered beat keeps the ports busy (DR-14).
  task automatic t_beside_ntt;
    LoadCase a;
    LoadCase b;
    real     busy_pct;
    a = new("beside ntt a", 27, 13, 8, 0, 8);
    b = new("beside ntt b", 28, 13, 8, 16, 8);
    a.granule  = 1'b1;
    a.mem_incr = 1;
    a.reg_incr = 1;
    build_case(a);
    build_case(b);
    traffic(100, 100, 100, 200, 200);
    r_in_order = 1'b1;
    ntt_beside = 1'b1;
    wait_cycles(300);
    beats_seen = 0;
    send_case(a);
    send_case(b);
    wait_done(a, 40000);
    wait_done(b, 40000);
    busy_pct = 100.0 * real'(beats_seen) / (real'(AxiPorts) * real'(last_beat - first_beat + 1));
    $display("measured: beside NTT writes, read ports busy %0.1f%% over %0d beats", busy_pct,
             beats_seen);
    check(busy_pct >= 90.0, "read ports at least 90% busy beside NTT writes");
    ntt_beside = 1'b0;
    traffic(70, 85, 75, 10, 120);
    r_in_order = 1'b0;
  endtask

  // Four loads at once with one group held back for most cycles, so beats
  // for it pile up on every port. Each is taken into the group only after
  // every beat that has waited longer.
  task automatic t_oldest_first;
    LoadCase     c [4];
    int unsigned contested;
    int unsigned bad;
    c[0] = new("oldest first a", 6, 12, 4, 16, 4);
    c[1] = new("oldest first b", 7, 13, 2, 21, 2);
    c[2] = new("oldest first c", 8, 12, 4, 27, 4);
    c[3] = new("oldest first d", 9, 12, 4, 31, 4);
    c[1].granule  = 1'b1;
    c[1].mem_incr = 1;
    c[1].reg_incr = 1;
    for (int i = 0; i < 4; i++) build_case(c[i]);
    traffic(100, 100, 100, 20, 60);
    held_group = 2;
    contested  = order_seen;
    bad        = order_bad;
    for (int i = 0; i < 4; i++) send_case(c[i]);
    for (int i = 0; i < 4; i++) wait_done(c[i], 40000);
    contested = order_seen - contested;
    $display("measured: oldest first, %0d takes with a beat of the same group on another port",
             contested);
    check(contested > 100, "oldest first: beats of one group wait on several ports");
    check(order_bad == bad, $sformatf("oldest first: %0d beats taken before an older one",
                                      order_bad - bad));
    held_group = -1;
    traffic(70, 85, 75, 10, 120);
  endtask

  // Holds every grant for a number of cycles, once a group head is presented,
  // and counts the cycles of the hold in which the job is reported waiting,
  // in all and in the last 16.
  task automatic hold_grants(input int cycles, input int job, output int seen,
                             output int seen_last);
    seen      = 0;
    seen_last = 0;
    @(negedge clk);
    while (!spad_req.valid) @(negedge clk);
    grant_hold = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      @(posedge clk);
      #0.1;
      if (refused == (NumJobs'(1) << job)) begin
        seen++;
        if (i >= cycles - 16) seen_last++;
      end
      @(negedge clk);
    end
    grant_hold = 1'b0;
  endtask

  // Grants held for the bound keep a job reported as waiting in every cycle.
  // Held past the bound, the report stops once the heads and the beats
  // behind them are late, so that a scratchpad that never grants lets the
  // watchdog run.
  task automatic t_refused_bound;
    LoadCase c;
    int      seen;
    int      seen_last;
    c = new("refused bound", 31, 12, 3, 60, 4);
    build_case(c);
    traffic(100, 100, 100, 10, 60);
    wait_job   = 31;
    wait_wrong = 0;
    wait_exact = 1'b1;
    send_case(c);
    for (int k = 0; k < 4; k++) begin
      wait_cycles(4);
      hold_grants(WaitBound, 31, seen, seen_last);
      check(seen == WaitBound, $sformatf("refused bound: reported in %0d of %0d held cycles", seen,
                                         WaitBound));
    end
    wait_cycles(4);
    hold_grants(80, 31, seen, seen_last);
    check(seen >= WaitBound, $sformatf("refused bound: reported in %0d of 80 held cycles", seen));
    check(seen_last == 0, $sformatf("refused bound: reported in %0d of the last 16 held cycles",
                                    seen_last));
    traffic(70, 85, 75, 10, 120);
    wait_done(c, 40000);
    wait_exact = 1'b0;
    check(wait_wrong == 0, $sformatf("refused bound: %0d cycles reported unlike the group waits",
                                     wait_wrong));
  endtask

  // ===========================================================================
  // Key stream and constant block tests
  // ===========================================================================

  // A 16-burst ring wraps twelve times under a slow consumer, beside a LOAD
  // and a constant block of the conversion unit.
  task automatic t_key_ring;
    KeyCase   k;
    LoadCase  l;
    ConstCase c;
    k = new("key ring wrap", 1, 12, 3, 2, 0, 4, 1, 1);
    k.rel_max = 40;
    l = new("load beside a key stream", 2, 12, 3, 8, 3);
    c = new("constants beside a key stream", 3, ConstBcu, 1000, 7);
    build_key(k);
    build_case(l);
    build_const(c, 1'b1);
    fork
      key_run(k, 100000);
      begin
        send_case(l);
        wait_done(l, 40000);
      end
      begin
        wait_cycles(50);
        send_const(c);
        const_finish(c, 20000);
      end
    join
    key_finish(k);
  endtask

  // more key limbs than checksum windows, so every window is reused
  task automatic t_key_limbs;
    KeyCase k;
    k = new("key limbs past the window", 2, 12, 9, 1, 24, 4, 3, 1);
    k.rel_max = 6;
    build_key(k);
    key_run(k, 60000);
    key_finish(k);
  endtask

  task automatic t_key_range;
    KeyCase k;
    int     idx;
    k = new("key range error", 4, 12, 2, 1, 12, 2, 1, 1);
    build_key(k);
    k.data[300] = 32'(mod_q(k.first_mod) + 5);
    mem_write(k.limb_addr(0) + 4 * 300, k.data[300]);
    key_run(k, 20000);
    side_error(k.name, k.job, k.attempt, k.step, CauseLoadRange, 0, k.err_base, idx, 100);
    if (idx >= 0) begin
      check(err_log[idx].detail == 64'(mod_q(k.first_mod)), "key range detail is q");
    end
    check(k.checked == 0, "no key limb checked after a range error");
    k.active = 1'b0;
  endtask

  task automatic t_key_checksum;
    KeyCase      k;
    int          idx;
    int unsigned j;
    k = new("key checksum error", 5, 12, 3, 1, 12, 3, 2, 1);
    build_key(k);
    j = k.limb_words() + 777;
    k.data[j] = 32'((64'(k.data[j]) + 1) % mod_q(k.first_mod + 1));
    mem_write(k.limb_addr(1) + 4 * 777, k.data[j]);
    key_run(k, 20000);
    side_error(k.name, k.job, k.attempt, k.step, CauseLoadChecksum, 1, k.err_base, idx, 100);
    if (idx >= 0) begin
      check(err_log[idx].detail == {key_sum(k, 1), k.trl_sum[1]},
            "key checksum detail holds the computed and the trailer value");
    end
    check(k.checked == 1, $sformatf("%s: %0d key limbs checked, expected 1", k.name, k.checked));
    k.active = 1'b0;
  endtask

  task automatic t_key_trailer;
    KeyCase k;
    int     idx;
    k = new("key trailer mismatch", 6, 12, 2, 2, 12, 3, 1, 2);
    build_key(k);
    mem_write(k.trl_addr(1) + 4, {19'h0, 5'(k.log_n), 2'h0, 6'(k.first_mod + 2)});
    key_run(k, 20000);
    side_error(k.name, k.job, k.attempt, k.step, CauseTrailer, 1, k.err_base, idx, 100);
    if (idx >= 0) begin
      check(err_log[idx].detail == {16'h0, 3'h0, 5'(k.log_n), 2'h0, 6'(k.first_mod + 1),
                                    16'h0, 3'h0, 5'(k.log_n), 2'h0, 6'(k.first_mod + 2)},
            "key trailer detail");
    end
    check(k.checked == 1, "key limbs before the mismatch checked");
    k.active = 1'b0;
  endtask

  // SLVERR on the very last beat of a stream (the last trailer), then on the
  // last data beat of the last key limb
  task automatic t_key_slverr;
    KeyCase          k;
    int              idx;
    longint unsigned a;
    longint unsigned start;
    k = new("key slverr on the last trailer", 7, 12, 2, 1, 12, 2, 1, 1);
    build_key(k);
    a = k.trl_addr(k.limbs - 1);
    mem_resp[a >> 6] = AxiRespSlvErr;
    start = err_beats;
    key_run(k, 20000);
    check_injected(err_beats - start, k.name);
    side_error(k.name, k.job, k.attempt, k.step, CauseReadSlvErr, k.limbs - 1, k.err_base, idx,
               100);
    if (idx >= 0) check(err_log[idx].detail == 64'(a), "key slverr detail is the trailer address");
    check(k.checked == k.limbs - 1, $sformatf("%s: last key limb not checked", k.name));
    k.active = 1'b0;

    k = new("key slverr on the last data beat", 8, 12, 2, 2, 12, 2, 1, 1);
    build_key(k);
    a = k.limb_addr(k.limbs - 1) + 1024 * (k.bpl - 1) + 64 * 15;
    mem_resp[a >> 6] = AxiRespSlvErr;
    start = err_beats;
    key_run(k, 20000);
    check_injected(err_beats - start, k.name);
    side_error(k.name, k.job, k.attempt, k.step, CauseReadSlvErr, k.limbs - 1, k.err_base, idx,
               100);
    if (idx >= 0) check(err_log[idx].detail == 64'(a), "key slverr detail is the beat address");
    check(k.checked == k.limbs - 1, $sformatf("%s: last key limb not checked", k.name));
    k.active = 1'b0;
  endtask

  // abort in mid-stream with ARREADY held low, then the retry streams clean
  task automatic t_key_abort;
    KeyCase k;
    KeyCase retry;
    int     t;
    k = new("key stream aborted", 9, 13, 3, 2, 20, 6, 2, 2);
    k.rel_max = 20;
    build_key(k);
    traffic(50, 80, 70, 100, 200);
    fork
      key_run(k, 60000);
      begin
        while (k.landed < 40) @(posedge clk);
        traffic(0, 80, 70, 100, 200);
        wait_cycles(30);
        abort_job(k.job);
        wait_cycles(100);
        traffic(60, 80, 70, 100, 200);
      end
    join
    check(k.closed && k.closed_at <= abort_at[k.job] + 4, "key stream closes at the abort");
    check(k.landed < k.total, "key stream cut before its end");
    t = 0;
    while ((busy[k.job] || !key_req_ready) && t < 20000) begin
      @(posedge clk);
      t++;
    end
    check(!busy[k.job] && key_req_ready, "key context free once its reads drained");
    wait_cycles(20);
    @(negedge clk);
    abort_mask[k.job] = 1'b0;
    k.active = 1'b0;
    traffic(70, 85, 75, 10, 120);
    retry = new("key stream retried", 9, 13, 3, 2, 20, 6, 2, 2);
    retry.attempt = 1;
    retry.rel_max = 10;
    build_key(retry);
    key_run(retry, 60000);
    key_finish(retry);
  endtask

  // reset with key reads outstanding, then a stream from the first cycles on
  task automatic t_key_reset;
    KeyCase      k;
    KeyCase      after;
    int unsigned open_reads;
    k = new("key stream cut by reset", 10, 12, 3, 2, 40, 4, 1, 1);
    k.rel_max = 10;
    build_key(k);
    open_reads = 0;
    fork
      key_run(k, 40000);
      begin
        while (k.landed < 10) @(posedge clk);
        wait_cycles(20);
        @(negedge clk);
        foreach (outst[p]) open_reads += outst[p].size();
        rst_n = 1'b0;
      end
    join
    check(open_reads != 0, "key reads outstanding at the reset");
    wait_cycles(3);
    check(key_stat == '0 && !key_req_ready && const_req_ready == '0 && const_beat == '0 &&
          ar_valid == '0 && r_ready == '0 && busy == '0,
          "key and constant contexts closed in reset");
    k.active = 1'b0;
    @(negedge clk);
    key_rel.released = '0;
    rst_n = 1'b1;
    after = new("key stream after reset", 11, 12, 2, 2, 40, 4, 2, 1);
    build_key(after);
    key_run(after, 40000);
    key_finish(after);
  endtask

  // a fast consumer at a fixed 200-cycle latency keeps the read ports busy
  task automatic t_key_throughput;
    KeyCase k;
    real    busy_pct;
    k = new("key throughput", 12, 13, 4, 2, 16, 6, 2, 4);
    build_key(k);
    traffic(100, 100, 100, 200, 200);
    r_in_order = 1'b1;
    wait_cycles(300);
    beats_seen = 0;
    key_run(k, 60000);
    key_finish(k);
    busy_pct = 100.0 * real'(beats_seen) / (real'(AxiPorts) * real'(last_beat - first_beat + 1));
    $display("measured: read ports busy %0.1f%% over %0d beats of a key stream", busy_pct,
             beats_seen);
    check(busy_pct >= 85.0, "read ports at least 85% busy in a key stream at 200-cycle latency");
    traffic(70, 85, 75, 10, 120);
    r_in_order = 1'b0;
  endtask

  // A port that another stream offers a burst for, or is given a burst on,
  // is shared with the key stream from the next cycle.
  logic [AxiPorts-1:0] other_use_q;
  int unsigned         share_misses;

  always @(posedge clk) begin
    logic [AxiPorts-1:0] use_now;
    if (!rst_n) begin
      other_use_q = '0;
    end else begin
      for (int p = 0; p < AxiPorts; p++) begin
        if (other_use_q[p] && !dut.key_share[p]) share_misses++;
      end
      use_now = '0;
      for (int s = 0; s < vz_load_pkg::NumStreams; s++) begin
        if (s != vz_load_pkg::KeyStream) begin
          if (dut.breq_valid[s]) use_now |= dut.breq_ports[s];
          if (dut.bsel[s]) use_now[dut.bsel_port] = 1'b1;
        end
      end
      other_use_q = use_now;
    end
  end

  // Another job's LOAD joins a key stream at a fixed 200-cycle latency, with
  // the due bursts of a port returned in random order. The key stream keeps
  // at most KeyShareBursts on a port beside the LOAD and its whole window
  // once the LOAD is done.
  task automatic t_key_beside_load;
    KeyCase  k;
    LoadCase l;
    k = new("key beside a load", 12, 13, 6, 2, 16, 6, 2, 4);
    l = new("load beside a key stream", 17, 12, 4, 0, 4);
    build_key(k);
    build_case(l);
    traffic(100, 100, 100, 200, 200);
    wait_cycles(300);
    key_shared_ars = 0;
    other_bursts   = 0;
    other_lat_sum  = 0;
    other_lat_max  = 0;
    fork
      key_run(k, 60000);
      begin
        while (k.landed < 64) @(posedge clk);
        send_case(l);
        wait_done(l, 20000);
        key_alone_peak = 0;
      end
    join
    key_finish(k);
    check(other_bursts != 0, "LOAD bursts read beside the key stream");
    if (other_bursts != 0) begin
      $display("measured: LOAD bursts beside a key stream, AR to last beat mean %0d, worst %0d cycles",
               other_lat_sum / other_bursts, other_lat_max);
    end
    check(key_shared_ars != 0, "key bursts issued beside the LOAD");
    check(key_alone_peak > KeyShareBursts,
          $sformatf("key window back to its full size after the LOAD, %0d bursts on a port",
                    key_alone_peak));
    check(other_lat_max <= 1024, "LOAD bursts beside a key stream within 1,024 cycles");
    traffic(70, 85, 75, 10, 120);
  endtask

  // both consumers ask at once and are served one block at a time
  task automatic t_const_both;
    ConstCase v;
    ConstCase b;
    v = new("vector unit constants", 13, ConstVmu, 48, 13);
    b = new("conversion unit constants", 14, ConstBcu, 4096, 30);
    build_const(v, 1'b0);
    build_const(b, 1'b1);
    fork
      send_const(v);
      send_const(b);
    join
    const_finish(v, 20000);
    const_finish(b, 20000);
    check(v.done_at < b.first_at || b.done_at < v.first_at,
          $sformatf("one constant block at a time: %0d-%0d and %0d-%0d", v.first_at, v.done_at,
                    b.first_at, b.done_at));
    foreach (side_reads[a]) begin
      if (a >= b.addr && a <= b.addr + 1024 * b.bursts) begin
        check(side_reads[a] == 1, $sformatf("constant burst 0x%0h read once", a));
      end
    end

    // after a vector unit block, the conversion unit goes first
    v = new("vector unit constants alone", 13, ConstVmu, 200, 21);
    v.attempt = 1;
    build_const(v, 1'b0);
    send_const(v);
    const_finish(v, 20000);
    v = new("vector unit constants in turn", 13, ConstVmu, 100, 22);
    b = new("conversion unit constants in turn", 14, ConstBcu, 600, 23);
    v.attempt = 2;
    b.attempt = 1;
    build_const(v, 1'b0);
    build_const(b, 1'b0);
    fork
      send_const(v);
      send_const(b);
    join
    const_finish(v, 20000);
    const_finish(b, 20000);
    check(b.done_at < v.first_at, "consumers served in rotating order");
  endtask

  task automatic t_const_errors;
    ConstCase c;
    ConstCase good;
    int       idx;
    logic [31:0] trailer;
    c = new("constant checksum error", 15, ConstBcu, 700, 3);
    build_const(c, 1'b0);
    trailer    = const_sum(c);
    c.data[333] = c.data[333] ^ 32'h0000_0100;
    mem_write(c.addr + 4 * 333, c.data[333]);
    send_const(c);
    side_error(c.name, c.job, c.attempt, c.step, CauseLoadChecksum, 0, c.err_base, idx, 20000);
    if (idx >= 0) begin
      check(err_log[idx].detail == {const_sum(c), trailer},
            "constant checksum detail holds the computed and the trailer value");
    end
    check(c.dones == 0, "no done after a constant checksum error");
    c.active = 1'b0;

    c = new("constant trailer mismatch", 16, ConstVmu, 40, 9);
    build_const(c, 1'b0);
    mem_write(c.addr + 1024 * c.bursts + 4, {19'h0, 5'(c.log_n + 1), 2'h0, 6'(c.mod_index)});
    send_const(c);
    side_error(c.name, c.job, c.attempt, c.step, CauseTrailer, 0, c.err_base, idx, 20000);
    check(c.dones == 0, "no done after a constant trailer mismatch");
    c.active = 1'b0;

    good = new("constants after an error", 16, ConstVmu, 300, 9);
    good.attempt = 1;
    build_const(good, 1'b0);
    send_const(good);
    const_finish(good, 20000);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h10ad_5eed;
    void'($urandom(seed));
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    stray_reports = 0;
    err_beats     = 0;
    ded_answers   = 0;
    step_refused  = 0;
    beats_seen    = 0;
    auto_abort    = 1'b1;
    r_in_order    = 1'b0;
    ntt_beside    = 1'b0;
    held_group    = -1;
    order_bad     = 0;
    order_seen    = 0;
    // a falling edge before the first clock edge resets every flop
    rst_n         = 1'b1;
    #0.5 rst_n    = 1'b0;
    step_valid    = 1'b0;
    step_cmd      = '0;
    desc_req      = '0;
    key_req       = '0;
    key_rel       = '0;
    const_req     = '0;
    stray_const   = 0;
    share_misses  = 0;
    abort_mask    = '0;
    for (int m = 0; m < NumModuli; m++) mod_ded[m] = 1'b0;
    for (int j = 0; j < NumJobs; j++) begin
      abort_at[j] = 0;
      ar_count[j] = 0;
      for (int s = 0; s < 16; s++) prog_tbl[j][s] = '0;
    end
    traffic(70, 85, 75, 10, 120);
    wait_cycles(5);
    rst_n = 1'b1;

    if (selected("linear")) t_linear();
    if (selected("packed")) t_packed();
    if (selected("gather_modulo")) t_gather_modulo();
    if (selected("reverse_region")) t_reverse_region();
    if (selected("reverse_memory")) t_reverse_memory();
    if (selected("big_limb")) t_big_limb();
    if (selected("concurrent")) t_concurrent();
    if (selected("queue_full")) t_queue_full();
    if (selected("descriptor_error")) t_descriptor_error();
    if (selected("checksum")) t_checksum();
    if (selected("range")) t_range();
    if (selected("trailer")) t_trailer();
    if (selected("extent")) t_extent();
    if (selected("region")) t_region();
    if (selected("slverr")) t_slverr();
    if (selected("decerr_storm")) t_decerr_storm();
    if (selected("producer")) t_producer();
    if (selected("mod_ded")) t_mod_ded();
    if (selected("abort")) t_abort();
    if (selected("abort_skid")) t_abort_skid();
    if (selected("reset")) t_reset();
    if (selected("throughput")) t_throughput();
    if (selected("beside_ntt")) t_beside_ntt();
    if (selected("oldest_first")) t_oldest_first();
    if (selected("refused_bound")) t_refused_bound();
    if (selected("key_ring")) t_key_ring();
    if (selected("key_limbs")) t_key_limbs();
    if (selected("key_range")) t_key_range();
    if (selected("key_checksum")) t_key_checksum();
    if (selected("key_trailer")) t_key_trailer();
    if (selected("key_slverr")) t_key_slverr();
    if (selected("key_abort")) t_key_abort();
    if (selected("key_reset")) t_key_reset();
    if (selected("key_throughput")) t_key_throughput();
    if (selected("key_beside_load")) t_key_beside_load();
    if (selected("const_both")) t_const_both();
    if (selected("const_errors")) t_const_errors();
    end_tests();

    check(stray_reports == 0, $sformatf("%0d reports of unknown or aborted steps", stray_reports));
    check(stray_const == 0, $sformatf("%0d constant beats of unknown or aborted blocks",
                                      stray_const));
    check(order_bad == 0, $sformatf("%0d beats taken before an older beat of their group",
                                    order_bad));
    check(share_misses == 0, $sformatf("%0d cycles with a port used by another stream and not shared",
                                       share_misses));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
