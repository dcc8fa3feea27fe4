// =============================================================================
// tb_vz_modmul.sv : unit testbench of the checked modular multiplier
// =============================================================================

module tb_vz_modmul;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned     Stages         = 7;
  localparam int unsigned     TagW           = 16;
  localparam longint unsigned Seed           = 64'h5eed_0f_7a11_2024;
  localparam int unsigned     RandomOps      = 40000;
  localparam int unsigned     FaultEpisodes  = 1400;
  localparam int unsigned     WatchdogCycles = 400000;
  localparam realtime         ResetDelay     = 0.1ns;

  // largest 32-bit prime congruent to 1 mod 2^17
  localparam longint unsigned NttPrime       = 64'd4293918721;

  typedef logic [TagW-1:0] tag_t;

  typedef struct {
    bit              shoup;
    longint unsigned a;
    longint unsigned b;
    longint unsigned q;
  } op_t;

  typedef struct {
    tag_t            tag;
    longint unsigned r;
    longint unsigned issue_cycle;
  } expect_t;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             shoup;
  logic [WordW-1:0] a;
  logic [ResW-1:0]  a_res;
  logic [WordW-1:0] b;
  logic [ResW-1:0]  b_res;
  logic [WordW-1:0] b_pre;
  logic [WordW-1:0] q;
  logic [WordW:0]   mu;
  logic [5:0]       k;
  tag_t             tag;
  logic             out_valid;
  logic [WordW-1:0] r;
  logic [ResW-1:0]  r_res;
  logic             err;
  tag_t             out_tag;

  initial clk = 1'b0;
  always #1.389 clk = ~clk;

  vz_modmul #(
    .Stages(Stages),
    .tag_t (tag_t)
  ) dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .in_valid_i (in_valid),
    .shoup_i    (shoup),
    .a_i        (a),
    .a_res_i    (a_res),
    .b_i        (b),
    .b_res_i    (b_res),
    .b_pre_i    (b_pre),
    .q_i        (q),
    .mu_i       (mu),
    .k_i        (k),
    .tag_i      (tag),
    .out_valid_o(out_valid),
    .r_o        (r),
    .r_res_o    (r_res),
    .err_o      (err),
    .tag_o      (out_tag)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned rng;
  int unsigned     passed;
  int unsigned     failed;
  tag_t            next_tag;
  expect_t         pending [$];
  longint unsigned quotient [tag_t];

  // fault episode counters
  bit              in_episode;
  bit              episode_changed;
  bit              episode_flagged;
  int unsigned     faults_changed;
  int unsigned     faults_flagged;
  int unsigned     ops_changed;
  int unsigned     ops_changed_flagged;
  int unsigned     ops_benign_flagged;
  int unsigned     site_changed [14];
  int unsigned     site_flagged [14];

  `include "vz_unit_select.svh"

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    close_test(1);
    $display("watchdog expired after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL at cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // xorshift64
  function automatic longint unsigned rand64();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng;
  endfunction

  function automatic longint unsigned rand_below(longint unsigned limit);
    return rand64() % limit;
  endfunction

  // ===========================================================================
  // Reference arithmetic, 64-bit
  // ===========================================================================

  function automatic int unsigned bit_length(longint unsigned v);
    int unsigned n = 0;
    while (v != 0) begin
      v >>= 1;
      n++;
    end
    return n;
  endfunction

  // floor(2^(2k) / q), where 2^64 / q equals (2^64 - 1) / q for odd q > 1
  function automatic longint unsigned barrett_mu(longint unsigned modulus);
    int unsigned bits = bit_length(modulus);
    if (bits == 32) begin
      return 64'hffff_ffff_ffff_ffff / modulus;
    end
    return (64'd1 << (2 * bits)) / modulus;
  endfunction

  function automatic longint unsigned shoup_pre(longint unsigned bv, longint unsigned modulus);
    return (bv << 32) / modulus;
  endfunction

  // Barrett takes ((x >> (k-1)) * mu) >> (k+1), Shoup (a * b_pre) >> 32
  function automatic longint unsigned ref_quotient(op_t op);
    logic [127:0]    wide;
    int unsigned     bits = bit_length(op.q);
    longint unsigned x    = op.a * op.b;
    if (op.shoup) begin
      wide = 128'(op.a) * 128'(shoup_pre(op.b, op.q));
      return 64'(wide >> 32);
    end
    wide = 128'(x >> (bits - 1)) * 128'(barrett_mu(op.q));
    return 64'(wide >> (bits + 1));
  endfunction

  function automatic longint unsigned random_modulus();
    int unsigned     bits = 17 + int'(rand_below(16));
    longint unsigned top  = 64'd1 << (bits - 1);
    return top | (rand_below(top) | 64'd1);
  endfunction

  function automatic op_t random_op(longint unsigned modulus);
    op_t op;
    op.q     = modulus;
    op.a     = rand_below(modulus);
    op.b     = rand_below(modulus);
    op.shoup = rand64()[40];
    return op;
  endfunction

  // ===========================================================================
  // Drive and check
  // ===========================================================================

  task automatic drive_idle();
    in_valid = 1'b0;
    shoup    = 1'b0;
    a        = '0;
    a_res    = '0;
    b        = '0;
    b_res    = '0;
    b_pre    = '0;
    q        = '0;
    mu       = '0;
    k        = '0;
    tag      = '0;
  endtask

  // drive one operation for the next rising edge, called after a falling edge
  task automatic drive_op(op_t op);
    expect_t e;
    in_valid = 1'b1;
    shoup    = op.shoup;
    a        = WordW'(op.a);
    a_res    = ResW'(op.a % 127);
    b        = WordW'(op.b);
    b_res    = ResW'(op.b % 127);
    b_pre    = WordW'(shoup_pre(op.b, op.q));
    q        = WordW'(op.q);
    mu       = (WordW + 1)'(barrett_mu(op.q));
    k        = 6'(bit_length(op.q));
    tag      = next_tag;
    e.tag         = next_tag;
    e.r           = (op.a * op.b) % op.q;
    e.issue_cycle = cycle;
    pending.push_back(e);
    quotient[next_tag] = ref_quotient(op);
    next_tag++;
  endtask

  // output checks, sampled at the falling edge
  always @(negedge clk) begin
    expect_t e;
    bit      changed;
    if (cycle == 0) begin
      // before the first edge
    end else if (!rst_n) begin
      check(!out_valid && !err, "valid or error during reset");
    end else if (out_valid) begin
      if (pending.size() == 0) begin
        check(1'b0, "output without an operation");
      end else begin
        e       = pending.pop_front();
        changed = (longint'(r) != e.r) || (out_tag != e.tag);
        check(cycle - e.issue_cycle == 64'(Stages), "latency");
        if (in_episode) begin
          if (changed) begin
            episode_changed = 1'b1;
            ops_changed++;
            if (err) ops_changed_flagged++;
            check(err, $sformatf("tag %0h: wrong result unflagged", e.tag));
          end else if (err) begin
            ops_benign_flagged++;
          end
          if (err) episode_flagged = 1'b1;
        end else begin
          check(out_tag == e.tag, $sformatf("tag %0h, expected %0h", out_tag, e.tag));
          check(longint'(r) == e.r, $sformatf("tag %0h: r %0d, expected %0d", e.tag, r, e.r));
          check(longint'(r_res) == e.r % 127, $sformatf(
                "tag %0h: r_res %0d, expected %0d", e.tag, r_res, e.r % 127));
          check(!err, $sformatf("tag %0h: error raised on a correct result", e.tag));
        end
      end
    end else begin
      check(!err, "error without valid");
    end
  end

  // The quotient is checked inside the multiplier as well, because corrections
  // hide an estimate that is one too small in most cases.
  always @(negedge clk) begin
    tag_t            stage_tag;
    longint unsigned stage_quotient;
    if (cycle != 0 && rst_n && dut.valid_q[3]) begin
      stage_tag      = dut.tag_q[3];
      stage_quotient = 64'(dut.s4_t) + 64'(dut.s4_t_carry);
      if (!in_episode && quotient.exists(stage_tag)) begin
        check(stage_quotient == quotient[stage_tag], $sformatf(
              "tag %0h: quotient %0d, expected %0d", stage_tag, stage_quotient, quotient[stage_tag]
              ));
      end
      quotient.delete(stage_tag);
    end
  end

  task automatic issue(op_t op);
    @(negedge clk);
    drive_op(op);
  endtask

  task automatic bubble();
    @(negedge clk);
    drive_idle();
  endtask

  task automatic drain();
    repeat (Stages + 2) bubble();
    check(pending.size() == 0, "operations lost in the pipeline");
  endtask

  task automatic issue_both(longint unsigned modulus, longint unsigned av, longint unsigned bv);
    op_t op;
    op.q = modulus;
    op.a = av;
    op.b = bv;
    op.shoup = 1'b0;
    issue(op);
    op.shoup = 1'b1;
    issue(op);
  endtask

  // ===========================================================================
  // Directed vectors
  // ===========================================================================

  task automatic directed();
    longint unsigned moduli[$];
    moduli.push_back(NttPrime);
    moduli.push_back(64'd65537);
    moduli.push_back(64'd65539);
    moduli.push_back(64'd4294967291);
    moduli.push_back(64'd4294967295);
    moduli.push_back(64'd2147483649);
    for (int unsigned bits = 17; bits <= 32; bits++) begin
      moduli.push_back((64'd1 << bits) - 1);
      moduli.push_back((64'd1 << (bits - 1)) + 1);
    end
    foreach (moduli[i]) begin
      longint unsigned m = moduli[i];
      issue_both(m, m - 1, m - 1);
      issue_both(m, m - 1, 1);
      issue_both(m, 1, m - 1);
      issue_both(m, m - 2, m - 1);
      issue_both(m, 0, m - 1);
      issue_both(m, m - 1, 0);
      issue_both(m, 1, 1);
      issue_both(m, m / 2, m / 2 + 1);
      issue_both(m, rand_below(m), m - 1);
      issue_both(m, rand_below(m), rand_below(m));
    end
    drain();
  endtask

  // ===========================================================================
  // Random traffic, back to back with occasional bubbles
  // ===========================================================================

  task automatic random_traffic(int unsigned count);
    longint unsigned modulus = NttPrime;
    for (int unsigned i = 0; i < count; i++) begin
      if (rand_below(16) == 0) begin
        modulus = (rand_below(4) == 0) ? NttPrime : random_modulus();
      end
      if (rand_below(8) == 0) begin
        bubble();
      end
      issue(random_op(modulus));
    end
    drain();
  endtask

  // ===========================================================================
  // Reset in mid-traffic, then an operation in the first cycle after it
  // ===========================================================================

  task automatic reset_mid_traffic();
    for (int unsigned i = 0; i < 4; i++) begin
      issue(random_op(NttPrime));
    end
    @(negedge clk);
    drive_idle();
    #ResetDelay rst_n = 1'b0;
    pending.delete();
    repeat (3) @(negedge clk);
    #ResetDelay rst_n = 1'b1;
    drive_op(random_op(random_modulus()));
    issue(random_op(NttPrime));
    drain();
    random_traffic(200);
  endtask

  // ===========================================================================
  // Fault injection
  // ===========================================================================

  localparam int unsigned NumSites = 14;

  logic [4*32-1:0] force_pp;
  logic [35:0]     force_word;

  function automatic string site_name(int unsigned site);
    case (site)
      0:       return "a*b partial products";
      1:       return "a*b low sum adder";
      2:       return "y sum adder";
      3:       return "y*m partial products";
      4:       return "quotient adder";
      5:       return "quotient carry adder";
      6:       return "a*b low word shifter";
      7:       return "t*q low partial product";
      8:       return "t*q middle partial product";
      9:       return "t*q top partial product";
      10:      return "t_carry*q subtractor";
      11:      return "remainder adders";
      12:      return "correction select";
      default: return "corrected remainder";
    endcase
  endfunction

  function automatic int unsigned site_width(int unsigned site);
    case (site)
      0, 3:    return 128;
      1, 2:    return 33;
      4:       return 32;
      5:       return 36;
      6, 10:   return 35;
      7:       return 32;
      8:       return 19;
      9:       return 3;
      11:      return 105;
      12:      return 2;
      default: return 35;
    endcase
  endfunction

  task automatic release_site(int unsigned site);
    case (site)
      0:       release dut.ab_pp;
      1:       release dut.x_lo;
      2:       release dut.y_part;
      3:       release dut.ym_pp;
      4:       release dut.t_part;
      5:       release dut.t_lo;
      6:       release dut.x_low;
      7:       release dut.tq_lo_lo;
      8:       release dut.tq_lo_hi;
      9:       release dut.tq_hi_hi;
      10:      release dut.x_adj;
      11:      release dut.diff;
      12:      release dut.sub_take;
      default: release dut.r_sel;
    endcase
  endtask

  // Flip one bit of the live value until the next falling edge. The site is
  // released and read again every cycle, so each operation sees its own value
  // with the same bit flipped. Every site is a continuously assigned signal of
  // the multiplier itself, which a release restores at once.
  task automatic flip_site(int unsigned site, int unsigned pos);
    release_site(site);
    #0.1;
    case (site)
      0: begin
        force_pp = dut.ab_pp ^ ((4 * 32)'(1) << pos);
        force dut.ab_pp = force_pp;
      end
      1: begin
        force_word = 36'(dut.x_lo) ^ (36'd1 << pos);
        force dut.x_lo = force_word[32:0];
      end
      2: begin
        force_word = 36'(dut.y_part) ^ (36'd1 << pos);
        force dut.y_part = force_word[32:0];
      end
      3: begin
        force_pp = dut.ym_pp ^ ((4 * 32)'(1) << pos);
        force dut.ym_pp = force_pp;
      end
      4: begin
        force_word = 36'(dut.t_part) ^ (36'd1 << pos);
        force dut.t_part = force_word[31:0];
      end
      5: begin
        force_word = 36'(dut.t_lo) ^ (36'd1 << pos);
        force dut.t_lo = force_word;
      end
      6: begin
        force_word = 36'(dut.x_low) ^ (36'd1 << pos);
        force dut.x_low = force_word[34:0];
      end
      7: begin
        force_word = 36'(dut.tq_lo_lo) ^ (36'd1 << pos);
        force dut.tq_lo_lo = force_word[31:0];
      end
      8: begin
        force_word = 36'(dut.tq_lo_hi) ^ (36'd1 << pos);
        force dut.tq_lo_hi = force_word[18:0];
      end
      9: begin
        force_word = 36'(dut.tq_hi_hi) ^ (36'd1 << pos);
        force dut.tq_hi_hi = force_word[2:0];
      end
      10: begin
        force_word = 36'(dut.x_adj) ^ (36'd1 << pos);
        force dut.x_adj = force_word[34:0];
      end
      11: begin
        force_pp = 128'(dut.diff) ^ (128'd1 << pos);
        force dut.diff = force_pp[104:0];
      end
      12: begin
        force_word = 36'(dut.sub_take) ^ (36'd1 << pos);
        force dut.sub_take = force_word[1:0];
      end
      default: begin
        force_word = 36'(dut.r_sel) ^ (36'd1 << pos);
        force dut.r_sel = force_word[34:0];
      end
    endcase
  endtask

  // One episode is a burst of back-to-back operations with one fault held for
  // one to three cycles. It counts as changed if any result in the burst was
  // wrong, and as flagged if err_o rose on any of them. Every wrong result is
  // also checked on its own.
  task automatic fault_episode(int unsigned site);
    int unsigned     hold = 1 + int'(rand_below(3));
    int unsigned     pos  = int'(rand_below(64'(site_width(site))));
    longint unsigned modulus = (rand_below(2) == 0) ? NttPrime : random_modulus();
    in_episode      = 1'b1;
    episode_changed = 1'b0;
    episode_flagged = 1'b0;
    for (int unsigned i = 0; i < 6; i++) begin
      issue(random_op(modulus));
    end
    for (int unsigned i = 0; i < hold; i++) begin
      issue(random_op(modulus));
      flip_site(site, pos);
    end
    issue(random_op(modulus));
    release_site(site);
    for (int unsigned i = 0; i < 2; i++) begin
      issue(random_op(modulus));
    end
    drain();
    in_episode = 1'b0;
    if (episode_changed) begin
      faults_changed++;
      site_changed[site]++;
      if (episode_flagged) begin
        faults_flagged++;
        site_flagged[site]++;
      end
    end
    check(!episode_changed || episode_flagged, $sformatf(
          "fault at %s changed the output unflagged", site_name(site)));
  endtask

  task automatic fault_injection();
    for (int unsigned i = 0; i < FaultEpisodes; i++) begin
      fault_episode(i % NumSites);
    end

    // clean traffic after the faults
    random_traffic(500);

    for (int unsigned s = 0; s < NumSites; s++) begin
      $display("  %-32s %4d of %4d flagged", site_name(s), site_flagged[s], site_changed[s]);
    end
    // a site whose flips never reached a result has not been tested
    for (int unsigned s = 0; s < NumSites; s++) begin
      check(site_changed[s] != 0, $sformatf("faults at %s changed a result", site_name(s)));
    end
    $display("fault injection: %0d of %0d faults that changed the output were flagged",
             faults_flagged, faults_changed);
    $display("fault injection: %0d of %0d wrong results flagged, %0d correct results flagged",
             ops_changed_flagged, ops_changed, ops_benign_flagged);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle    = 0;
    rng      = Seed;
    passed   = 0;
    failed   = 0;
    next_tag = '0;
    rst_n    = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (selected("directed")) directed();
    if (selected("random_traffic")) random_traffic(RandomOps);
    if (selected("reset_mid_traffic")) reset_mid_traffic();
    if (selected("fault_injection")) fault_injection();
    end_tests();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
