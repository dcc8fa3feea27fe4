// =============================================================================
// tb_vz_ntt.sv : unit testbench of the NTT unit
// =============================================================================

module tb_vz_ntt;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam string UnitName = "ntt";
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned CaseTimeout = 200_000;
  localparam int unsigned PoisonBank = 0;
  localparam real MinBflyRate = 0.9 * 64.0;
  localparam int unsigned MaxN = 1 << LogNMax;
  localparam int unsigned MaxCaseWords = 3 * MaxN;

`include "vz_unit_bench.svh"

  // ===========================================================================
  // Device under test
  // ===========================================================================

  seed_wr_t          seed_wr;
  seed_ded_t         seed_ded;
  logic      [7:0]   ecc_corr;

  vz_ntt #(
    .Cfg(VzSimCfg)
  ) dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .step_cmd_i   (step_cmd),
    .step_valid_i (step_valid),
    .step_ready_o (step_ready),
    .unit_prog_o  (unit_prog),
    .prog_query_o (prog_query),
    .prog_count_i (prog_count),
    .mod_rd_req_o (mod_req),
    .mod_rd_rsp_i (mod_rsp),
    .abort_mask_i (abort_mask),
    .busy_o       (busy),
    .err_event_o  (err_event),
    .seed_wr_i    (seed_wr),
    .seed_ded_o   (seed_ded),
    .ecc_corr_o   (ecc_corr),
    .spad_rd_req_o(rd_req),
    .spad_rd_gnt_i(rd_gnt),
    .spad_rd_rsp_i(rd_rsp),
    .spad_wr_req_o(wr_req),
    .spad_wr_gnt_i(wr_gnt)
  );

  // ===========================================================================
  // Reference data
  // ===========================================================================

  logic [31:0] seed_tab[NumModuli * SeedWords];
  logic [31:0] case_in [         MaxCaseWords];
  logic [31:0] case_exp[         MaxCaseWords];

  task automatic load_case(input string name);
    for (int unsigned i = 0; i < MaxCaseWords; i++) begin
      case_in[i]  = 'x;
      case_exp[i] = 'x;
    end
    $readmemh({vec_dir, "/", name, "_in.hex"}, case_in);
    $readmemh({vec_dir, "/", name, "_exp.hex"}, case_exp);
  endtask

  // ===========================================================================
  // Request shapes, seed table and ECC counters
  // ===========================================================================

  int unsigned               conflict_errors;
  int unsigned               seed_ded_count;
  logic        [ModIdxW-1:0] seed_ded_index;
  int unsigned               ecc_corr_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seed_ded.valid) begin
        seed_ded_count <= seed_ded_count + 1;
        seed_ded_index <= seed_ded.index;
      end
      ecc_corr_count <= ecc_corr_count + int'(ecc_corr);

      // every request of the unit covers 64 distinct banks
      if (rd_req.valid && ($countones(rd_req.en) != 64)) begin
        conflict_errors <= conflict_errors + 1;
        $display("[%0d] read request with %0d banks", cycle, $countones(rd_req.en));
      end
      if (wr_req.valid && ($countones(wr_req.en) != 64)) begin
        conflict_errors <= conflict_errors + 1;
        $display("[%0d] write request with %0d banks", cycle, $countones(wr_req.en));
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic write_seed(input int unsigned m);
    for (int unsigned w = 0; w < SeedWords; w++) begin
      @(negedge clk);
      seed_wr.valid = 1'b1;
      seed_wr.addr  = SeedAddrW'(m * SeedWords + w);
      seed_wr.data  = seed_tab[m*SeedWords+w];
    end
    @(negedge clk);
    seed_wr.valid = 1'b0;
  endtask

  task automatic send_step(
      input int unsigned job, input int unsigned step, input bit inv, input int unsigned log_n,
      input int unsigned page, input int unsigned first_mod, input int unsigned limbs,
      input int unsigned slot_in, input int unsigned slot_out, input int unsigned slot_tmp,
      input int unsigned slot_tmp2, input bit has_producer, input int unsigned producer,
      input bit sync_whole);
    ntt_rec_t  rec;
    step_cmd_t cmd;
    rec                     = '0;
    rec.common.opcode       = inv ? OpNttInv : OpNttFwd;
    rec.common.producer     = StepW'(producer);
    rec.common.has_producer = has_producer;
    rec.common.sync_whole   = sync_whole;
    rec.common.limb_count   = LimbW'(limbs);
    rec.common.first_mod    = ModIdxW'(first_mod);
    rec.slot_in             = SlotW'(slot_in);
    rec.slot_out            = SlotW'(slot_out);
    rec.slot_tmp            = SlotW'(slot_tmp);
    rec.slot_tmp2           = SlotW'(slot_tmp2);
    cmd                     = '0;
    cmd.job                 = JobW'(job);
    cmd.attempt             = AttemptW'(1);
    cmd.step                = StepW'(step);
    cmd.queue               = QueueW'(job % NumQueues);
    cmd.log_n               = LogNW'(log_n);
    cmd.region_base         = PageW'(page);
    cmd.region_slots        = SlotW'(16);
    cmd.rec                 = rec_words_t'(rec);
    issue_step(cmd);
  endtask

  // write limbs into slots from the case input (or expected) image
  task automatic put_limbs(input bit from_exp, input int unsigned page, input int unsigned slot,
                           input int unsigned log_n, input int unsigned limbs);
    for (int unsigned l = 0; l < limbs; l++) begin
      for (int unsigned w = 0; w < (1 << log_n); w++) begin
        spad[phys_index(page, slot_addr(slot+l, log_n, w))] = from_exp ? case_exp[(l<<log_n)+w] :
            case_in[(l<<log_n)+w];
      end
    end
  endtask

  function automatic int unsigned diff_limbs(input bit from_exp, input int unsigned page,
                                             input int unsigned slot, input int unsigned log_n,
                                             input int unsigned limbs);
    int unsigned bad;
    logic [31:0] want;
    bad = 0;
    for (int unsigned l = 0; l < limbs; l++) begin
      for (int unsigned w = 0; w < (1 << log_n); w++) begin
        want = from_exp ? case_exp[(l<<log_n)+w] : case_in[(l<<log_n)+w];
        if (spad[phys_index(page, slot_addr(slot+l, log_n, w))] !== want) begin
          if (bad < 4) begin
            $display("  limb %0d word %0d: got %h want %h", l, w, spad[phys_index(
                     page, slot_addr(slot+l, log_n, w))], want);
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // forward at 2^12, then the inverse chained limb by limb returns the input
  task automatic case_fwd_inv();
    bit ok;
    bit idle;
    load_case("fwd12");
    clear_job(1);
    put_limbs(0, 0, 0, 12, 1);
    send_step(1, 0, 0, 12, 0, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    send_step(1, 1, 1, 12, 0, 0, 1, 1, 4, 2, 3, 1, 0, 0);
    wait_limbs(1, 1, 1, ok);
    wait_idle(1, idle);
    check(ok && idle && (starts[1][0] == 1) && (starts[1][1] == 1), "2^12 steps complete");
    check(diff_limbs(1, 0, 1, 12, 1) == 0, "2^12 forward matches the reference");
    check(diff_limbs(0, 0, 4, 12, 1) == 0, "2^12 inverse returns the input");
  endtask

  // largest prime, all inputs q-1, with a corrected seed word
  task automatic case_max_q();
    bit ok;
    int unsigned corr_before;
    load_case("maxq12");
    clear_job(2);
    put_limbs(0, 8, 0, 12, 1);
    corr_before = ecc_corr_count;
    dut.u_seed.u_ram.mem[1*SeedWords+17] ^= 39'h1_0000;
    send_step(2, 0, 0, 12, 8, 1, 1, 0, 1, 2, 3, 0, 0, 0);
    wait_limbs(2, 0, 1, ok);
    // the dispatcher holds a whole-sync step until its producer finished
    send_step(2, 1, 1, 12, 8, 1, 1, 1, 4, 2, 3, 1, 0, 1);
    wait_limbs(2, 1, 1, ok);
    check(ok, "q = 2^32 - 2^20 + 1 steps complete");
    check(diff_limbs(1, 8, 1, 12, 1) == 0, "q-1 inputs forward matches the reference");
    check(diff_limbs(0, 8, 4, 12, 1) == 0, "q-1 inputs inverse returns the input");
    check(ecc_corr_count > corr_before, "seed single error corrected and counted");
    write_seed(1);
  endtask

  // in place, forward and inverse, second temporary slot for an odd pass count
  task automatic case_in_place(input string name, input int unsigned log_n,
                               input int unsigned first_mod, input int unsigned job);
    bit ok1;
    bit ok2;
    load_case(name);
    clear_job(job);
    put_limbs(0, 0, 0, log_n, 1);
    send_step(job, 0, 0, log_n, 0, first_mod, 1, 0, 0, 1, 2, 0, 0, 0);
    wait_limbs(job, 0, 1, ok1);
    check(ok1 && (diff_limbs(1, 0, 0, log_n, 1) == 0), $sformatf(
          "2^%0d forward in place matches the reference", log_n));
    send_step(job, 1, 1, log_n, 0, first_mod, 1, 0, 0, 1, 2, 1, 0, 0);
    wait_limbs(job, 1, 1, ok2);
    check(ok2 && (diff_limbs(0, 0, 0, log_n, 1) == 0), $sformatf(
          "2^%0d inverse in place returns the input", log_n));
  endtask

  // region base not aligned to N; every request is checked for conflicts
  task automatic case_unaligned();
    bit ok;
    int unsigned conflicts_before;
    load_case("ua13");
    clear_job(6);
    conflicts_before = conflict_errors;
    put_limbs(0, 5, 0, 13, 2);
    send_step(6, 0, 0, 13, 5, 5, 2, 0, 2, 4, 6, 0, 0, 0);
    send_step(6, 1, 1, 13, 5, 5, 2, 2, 8, 4, 6, 1, 0, 0);
    wait_limbs(6, 1, 2, ok);
    check(ok && (diff_limbs(1, 5, 2, 13, 2) == 0), "2^13 at page 5 forward matches");
    check(diff_limbs(0, 5, 8, 13, 2) == 0, "2^13 at page 5 inverse returns the input");
    check(conflict_errors == conflicts_before, "no request with a bank conflict");
  endtask

  // three limbs at 2^16, butterflies per cycle with every check on
  task automatic case_throughput();
    bit  ok;
    real rate;
    load_case("tp16");
    clear_job(7);
    put_limbs(0, 8, 0, 16, 3);
    rd_refuse_pct     = 2;
    wr_refuse_pct     = 2;
    first_start_cycle = 0;
    send_step(7, 0, 0, 16, 8, 7, 3, 0, 3, 6, 9, 0, 0, 0);
    wait_limbs(7, 0, 3, ok);
    rate = real'(3 * 16 * (MaxN / 2)) / real'(last_limb_cycle - first_start_cycle);
    $display("2^16 x 3 limbs: %0d cycles, %0.2f butterflies per cycle (%0.1f%% of 64)",
             last_limb_cycle - first_start_cycle, rate, 100.0 * rate / 64.0);
    check(ok && (diff_limbs(1, 8, 3, 16, 3) == 0), "2^16 three limbs at page 8 match");
    check(rate >= MinBflyRate, "2^16 butterfly rate at least 90% of 64 per cycle");
    rd_refuse_pct = 20;
    wr_refuse_pct = 20;
  endtask

  // stuck bit on a second-column adder output in the last stage
  task automatic case_fault();
    bit ok;
    bit seen_last;
    int unsigned errs_before;
    int unsigned t;
    longint unsigned injected;
    load_case("flt12");
    clear_job(8);
    injected_errors += 1;
    errs_before = err_count;
    put_limbs(0, 0, 0, 12, 1);
    send_step(8, 0, 0, 12, 0, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    seen_last = 0;
    t         = 0;
    while (!seen_last && (t < CaseTimeout)) begin
      @(posedge clk);
      seen_last = dut.u_col2.valid_i && dut.col2_beat.last;
      t++;
    end
    force dut.u_col2.gen_bfly[5].u_bfly.fwd_sum.value[3] = 1'b1;
    force dut.u_col2.gen_bfly[5].u_bfly.fwd_sum.value[4] = 1'b0;
    // forward results taken with the forced bits changed, the release cycle left out
    injected = 0;
    for (int unsigned c = 0; c < 40; c++) begin
      @(negedge clk);
      if ((c + 1 < 40) && dut.u_col2.gen_bfly[5].u_bfly.mul_valid &&
          (dut.u_col2.gen_bfly[5].u_bfly.op_post_i == vz_ntt_pkg::BfFwd) &&
          stuck_changes(dut.u_col2.gen_bfly[5].u_bfly.fwd_sum.value,
                        dut.u_col2.gen_bfly[5].u_bfly.fwd_sum.res, 3)) begin
        injected++;
      end
      @(posedge clk);
    end
    release dut.u_col2.gen_bfly[5].u_bfly.fwd_sum.value[3];
    release dut.u_col2.gen_bfly[5].u_bfly.fwd_sum.value[4];
    check_injected(injected, "last-stage adder fault");
    settle_abort(8, ok);
    check(
        seen_last && (err_count == errs_before + 1) && (last_err.job == JobW'(8)) &&
          (last_err.cause == CauseResidue),
        "last-stage adder fault reported as RESIDUE");
    check(ok && (limbs_done[8][0] == 0), "faulty limb not reported finished");
  endtask

  // double error in a seed word of the limb's modulus
  task automatic case_seed_ded();
    bit ok;
    int unsigned errs_before;
    int unsigned ded_before;
    load_case("ded12");
    clear_job(9);
    injected_errors += 1;
    errs_before = err_count;
    ded_before  = seed_ded_count;
    dut.u_seed.u_ram.mem[10*SeedWords+20] ^= 39'h0_0000_0101;
    put_limbs(0, 0, 0, 12, 1);
    send_step(9, 0, 0, 12, 0, 10, 1, 0, 1, 2, 3, 0, 0, 0);
    settle_abort(9, ok);
    check(
        ok && (err_count == errs_before + 1) && (last_err.cause == CauseSeedDed) &&
          (last_err.job == JobW'(9)),
        "seed double error reported as SEED_DED");
    check(
        (seed_ded_count > ded_before) && (seed_ded_index == ModIdxW'(10)) &&
          (limbs_done[9][0] == 0),
        "seed double error clears the modulus, no limb done");
    write_seed(10);
    clear_job(9);
    send_step(9, 0, 0, 12, 0, 10, 1, 0, 1, 2, 3, 0, 0, 0);
    wait_limbs(9, 0, 1, ok);
    check(ok && (diff_limbs(1, 0, 1, 12, 1) == 0), "rewritten seed table works again");
  endtask

  // abort in mid-limb: writes stop, busy falls, nothing is reported
  task automatic case_abort();
    bit ok;
    longint unsigned abort_cycle;
    int unsigned limbs_at_abort;
    load_case("abt14");
    clear_job(10);
    put_limbs(0, 0, 0, 14, 2);
    send_step(10, 0, 0, 14, 0, 11, 2, 0, 2, 4, 6, 0, 0, 0);
    repeat (600) @(posedge clk);
    @(negedge clk);
    abort_mask[10] = 1'b1;
    abort_cycle    = cycle;
    limbs_at_abort = limbs_done[10][0];
    wait_idle(10, ok);
    check(
        ok && (last_read_cycle <= abort_cycle + longint'(AbortBound)) &&
          (last_write_cycle <= abort_cycle + longint'(AbortBound)) && (cycle <= abort_cycle + 200),
        $sformatf(
        "abort: last read %0d, last write %0d, idle %0d cycles after the abort",
        longint'(last_read_cycle) - longint'(abort_cycle),
        longint'(last_write_cycle) - longint'(abort_cycle),
        longint'(cycle) - longint'(abort_cycle)
        ));
    check(limbs_done[10][0] == limbs_at_abort, "abort: no limb reported after the abort");
    repeat (4) @(posedge clk);
    abort_mask[10] = 1'b0;
    clear_job(10);
    send_step(10, 0, 0, 14, 0, 11, 2, 0, 2, 4, 6, 0, 0, 0);
    wait_limbs(10, 0, 2, ok);
    check(ok && (diff_limbs(1, 0, 2, 14, 2) == 0), "abort: the job runs again afterwards");
  endtask

  // a word on coefficient 0's path changed between passes: only the sum sees it
  task automatic case_sum();
    bit ok;
    bit seen;
    int unsigned errs_before;
    int unsigned t;
    load_case("fwd12");
    clear_job(11);
    injected_errors += 1;
    errs_before = err_count;
    put_limbs(0, 16, 0, 12, 1);
    send_step(11, 0, 0, 12, 16, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    seen = 0;
    t    = 0;
    while (!seen && (t < CaseTimeout)) begin
      @(posedge clk);
      seen = (dut.u_issue.pass_q == 3'd1);
      t++;
    end
    // pass 0 wrote SLOT_TMP and pass 1 has not read its word 0 yet
    spad[phys_index(16, slot_addr(2, 12, 0))] ^= 32'h1;
    settle_abort(11, ok);
    check(
        seen && ok && (err_count == errs_before + 1) && (last_err.cause == CauseNttSum) &&
          (last_err.job == JobW'(11)) && (limbs_done[11][0] == 0),
        "changed word on the coefficient-0 path reported as NTT_SUM");
  endtask

  // one job aborted after the base generator ran into the next job's limb
  task automatic case_abort_next();
    bit ok;
    bit ahead;
    int unsigned t;
    load_case("ua13");
    clear_job(13);
    put_limbs(0, 40, 0, 13, 2);
    load_case("fwd12");
    clear_job(14);
    put_limbs(0, 60, 0, 12, 1);
    send_step(13, 0, 0, 13, 40, 5, 2, 0, 2, 4, 6, 0, 0, 0);
    send_step(14, 0, 0, 12, 60, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    ahead = 0;
    t     = 0;
    while (!ahead && (t < CaseTimeout)) begin
      @(posedge clk);
      ahead = (limbs_done[13][0] == 1) && (dut.u_twiddle.ptr_q != dut.u_issue.ptr_q);
      t++;
    end
    @(negedge clk);
    abort_mask[13] = 1'b1;
    wait_idle(13, ok);
    repeat (4) @(posedge clk);
    abort_mask[13] = 1'b0;
    wait_limbs(14, 0, 1, ok);
    check(ahead && ok && (limbs_done[13][0] == 1) && (diff_limbs(1, 60, 1, 12, 1) == 0),
          "abort with the next job's bases queued: the next job completes");
  endtask

  // scratchpad double error and modulus table double error
  task automatic case_ded();
    bit ok;
    int unsigned errs_before;
    longint unsigned ded_before;
    load_case("fwd12");
    clear_job(15);
    injected_errors += 2;
    errs_before = err_count;
    put_limbs(0, 0, 0, 12, 1);
    repeat (2) @(posedge clk);
    send_step(15, 0, 0, 12, 0, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    repeat (300) @(posedge clk);
    poison_next = 1'b1;
    settle_abort(15, ok);
    check_injected(longint'(!poison_next), "poisoned read");
    poison_next = 1'b0;
    check(
        ok && (err_count == errs_before + 1) && (last_err.cause == CauseSpadDed) &&
          (limbs_done[15][0] == 0),
        "poisoned read reported as SPAD_DED");
    clear_job(16);
    ded_before = mod_ded_lookups;
    mod_ded_inject[0] = 1'b1;
    send_step(16, 0, 0, 12, 0, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    settle_abort(16, ok);
    mod_ded_inject[0] = 1'b0;
    check_injected(mod_ded_lookups - ded_before, "modulus double error");
    check(
        ok && (err_count == errs_before + 2) && (last_err.cause == CauseModDed) &&
          (limbs_done[16][0] == 0),
        "modulus double error reported as MOD_DED");
  endtask

  // independent steps of mixed size, direction and modulus, queued back to back
  task automatic case_mix();
    localparam int unsigned Steps = 8;
    string       names  [    4] = '{"fwd12", "maxq12", "ip13", "ua13"};
    int unsigned log_ns [    4] = '{12, 12, 13, 13};
    int unsigned firsts [    4] = '{0, 1, 2, 5};
    int unsigned limbs  [    4] = '{1, 1, 1, 2};
    int unsigned pick   [Steps];
    bit          inv    [Steps];
    int unsigned page;
    int unsigned bad;
    bit          ok;
    bit          all_ok;
    for (int unsigned i = 0; i < Steps; i++) begin
      pick[i] = $urandom_range(3);
      inv[i]  = 1'($urandom_range(1));
      page    = 96 + 16 * i;
      load_case(names[pick[i]]);
      clear_job(17 + i);
      put_limbs(inv[i], page, 0, log_ns[pick[i]], limbs[pick[i]]);
    end
    for (int unsigned i = 0; i < Steps; i++) begin
      send_step(17 + i, 0, inv[i], log_ns[pick[i]], 96 + 16 * i, firsts[pick[i]], limbs[pick[i]], 0,
                limbs[pick[i]], 2 * limbs[pick[i]], 3 * limbs[pick[i]], 0, 0, 0);
    end
    all_ok = 1'b1;
    bad    = 0;
    for (int unsigned i = 0; i < Steps; i++) begin
      wait_limbs(17 + i, 0, limbs[pick[i]], ok);
      load_case(names[pick[i]]);
      bad += diff_limbs(!inv[i], 96 + 16 * i, limbs[pick[i]], log_ns[pick[i]], limbs[pick[i]]);
      all_ok &= ok;
    end
    check(all_ok && (bad == 0), "eight mixed steps queued back to back all match");
  endtask

  // reset in mid-run, then a step in the first cycle after reset
  task automatic case_reset();
    bit ok;
    load_case("fwd12");
    clear_job(12);
    put_limbs(0, 0, 0, 12, 1);
    send_step(12, 0, 0, 12, 0, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    repeat (250) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(
        (busy == '0) && !step_ready && !rd_req.valid && !wr_req.valid && !err_event.valid &&
          !unit_prog.start.valid && !unit_prog.limb.valid,
        "outputs idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    clear_job(12);
    put_limbs(0, 0, 0, 12, 1);
    send_step(12, 0, 0, 12, 0, 0, 1, 0, 1, 2, 3, 0, 0, 0);
    wait_limbs(12, 0, 1, ok);
    check(ok && (starts[12][0] == 1) && (diff_limbs(1, 0, 1, 12, 1) == 0),
          "step taken in the first cycle after reset completes");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    load_vectors(1'b1);
    $readmemh({vec_dir, "/seed.hex"}, seed_tab);

    conflict_errors = 0;
    seed_ded_count  = 0;
    ecc_corr_count  = 0;
    seed_wr         = '0;
    start_bench();

    for (int unsigned m = 0; m <= 12; m++) begin
      write_seed(m);
    end

    if (selected("fwd_inv")) case_fwd_inv();
    if (selected("max_q")) case_max_q();
    if (selected("ip13")) case_in_place("ip13", 13, 2, 3);
    if (selected("ip14")) case_in_place("ip14", 14, 3, 4);
    if (selected("ip15")) case_in_place("ip15", 15, 4, 5);
    if (selected("unaligned")) case_unaligned();
    if (selected("mix")) case_mix();
    if (selected("throughput")) case_throughput();
    if (selected("fault")) case_fault();
    if (selected("seed_ded")) case_seed_ded();
    if (selected("abort")) case_abort();
    if (selected("sum")) case_sum();
    if (selected("abort_next")) case_abort_next();
    if (selected("ded")) case_ded();
    if (selected("reset")) case_reset();
    end_tests();

    check(err_count == injected_errors, "only the injected faults raised errors");
    finish_bench();
  end

endmodule
