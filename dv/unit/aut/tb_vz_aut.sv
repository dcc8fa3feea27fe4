// =============================================================================
// tb_vz_aut.sv : unit testbench of the automorphism unit
// =============================================================================

module tb_vz_aut;
  import vz_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam string UnitName = "aut";
  localparam longint unsigned WatchdogCycles = 1_000_000;
  localparam int unsigned CaseTimeout = 100_000;
  localparam int unsigned PoisonBank = 77;
  localparam real MinRowRate = 0.95;
  localparam int unsigned MaxN = 1 << LogNMax;
  localparam int unsigned MaxCaseWords = 3 * MaxN;

`include "vz_unit_bench.svh"

  // ===========================================================================
  // Device under test
  // ===========================================================================

  vz_aut #(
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
    .spad_rd_req_o(rd_req),
    .spad_rd_gnt_i(rd_gnt),
    .spad_rd_rsp_i(rd_rsp),
    .spad_wr_req_o(wr_req),
    .spad_wr_gnt_i(wr_gnt)
  );

  // ===========================================================================
  // Reference data
  // ===========================================================================

  logic        [31:0] case_in    [MaxCaseWords];
  logic        [31:0] case_exp   [MaxCaseWords];
  logic        [31:0] case_cfg   [           4];
  int unsigned        case_log_n;
  int unsigned        case_k;
  int unsigned        case_limbs;

  task automatic load_case(input string name);
    for (int unsigned i = 0; i < MaxCaseWords; i++) begin
      case_in[i]  = 'x;
      case_exp[i] = 'x;
    end
    case_cfg[0] = 'x;
    $readmemh({vec_dir, "/", name, "_in.hex"}, case_in);
    $readmemh({vec_dir, "/", name, "_exp.hex"}, case_exp);
    $readmemh({vec_dir, "/", name, "_cfg.hex"}, case_cfg);
    if ($isunknown(case_cfg[0]) || $isunknown(case_in[0])) begin
      $fatal(1, "reference vectors of %s missing in %s", name, vec_dir);
    end
    case_log_n = case_cfg[0];
    case_k     = case_cfg[1];
    case_limbs = case_cfg[2];
  endtask

  // ===========================================================================
  // Request shapes and first write
  // ===========================================================================

  int unsigned     shape_errors;
  int unsigned     mod_requests;
  longint unsigned first_write_cycle;

  always @(posedge clk) begin
    if (wr_gnt && (first_write_cycle == 0)) first_write_cycle <= cycle;
    if (rst_n) begin
      if (mod_req.valid) mod_requests <= mod_requests + 1;

      // every request of the unit is one whole row
      if (rd_req.valid && (rd_req.en != '1 || rd_req.row != {NumBanks{rd_req.row[0]}})) begin
        shape_errors <= shape_errors + 1;
        $display("[%0d] read request is not one whole row", cycle);
      end
      if (wr_req.valid && (wr_req.en != '1 || wr_req.row != {NumBanks{wr_req.row[0]}})) begin
        shape_errors <= shape_errors + 1;
        $display("[%0d] write request is not one whole row", cycle);
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  task automatic send_step(
    input int unsigned job, input int unsigned attempt, input int unsigned step,
    input int unsigned log_n, input int unsigned page, input int unsigned k,
    input int unsigned limbs, input int unsigned slot_in, input int unsigned slot_out,
    input bit has_producer, input int unsigned producer, input bit sync_whole);
    aut_rec_t  rec;
    step_cmd_t cmd;
    rec                     = '0;
    rec.common.opcode       = OpAut;
    rec.common.producer     = StepW'(producer);
    rec.common.has_producer = has_producer;
    rec.common.sync_whole   = sync_whole;
    rec.common.limb_count   = LimbW'(limbs);
    rec.slot_in             = SlotW'(slot_in);
    rec.slot_out            = SlotW'(slot_out);
    rec.k                   = AutKW'(k);
    cmd                     = '0;
    cmd.job                 = JobW'(job);
    cmd.attempt             = AttemptW'(attempt);
    cmd.step                = StepW'(step);
    cmd.queue               = QueueW'(job % NumQueues);
    cmd.log_n               = LogNW'(log_n);
    cmd.region_base         = PageW'(page);
    cmd.region_slots        = SlotW'(16);
    cmd.rec                 = rec_words_t'(rec);
    issue_step(cmd);
  endtask

  // write the case input into slots, and a marker into the result slots
  task automatic put_limbs(input int unsigned page, input int unsigned slot_in,
                           input int unsigned slot_out);
    for (int unsigned l = 0; l < case_limbs; l++) begin
      for (int unsigned w = 0; w < (1 << case_log_n); w++) begin
        spad[phys_index(page, slot_addr(slot_in+l, case_log_n, w))]  = case_in[(l<<case_log_n)+w];
        spad[phys_index(page, slot_addr(slot_out+l, case_log_n, w))] = 32'hdead_beef;
      end
    end
  endtask

  function automatic int unsigned diff_limbs(input bit from_exp, input int unsigned page,
                                             input int unsigned slot);
    int unsigned bad;
    logic [31:0] want;
    logic [31:0] got;
    bad = 0;
    for (int unsigned l = 0; l < case_limbs; l++) begin
      for (int unsigned w = 0; w < (1 << case_log_n); w++) begin
        want = from_exp ? case_exp[(l<<case_log_n)+w] : case_in[(l<<case_log_n)+w];
        got  = spad[phys_index(page, slot_addr(slot+l, case_log_n, w))];
        if (got !== want) begin
          if (bad < 4) begin
            $display("  limb %0d word %0d: got %h want %h", l, w, got, want);
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // one step of a case on fresh slots; returns whether all limbs finished
  task automatic run_case(input string name, input int unsigned job, input int unsigned page,
                          output bit ok);
    int unsigned slot_out;
    load_case(name);
    clear_job(job);
    slot_out = case_limbs;
    put_limbs(page, 0, slot_out);
    send_step(job, 1, 0, case_log_n, page, case_k, case_limbs, 0, slot_out, 0, 0, 0);
    wait_limbs(job, 0, case_limbs, ok);
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // a case's result matches the reference and its input is untouched
  task automatic case_match(input string name, input int unsigned job, input int unsigned page);
    bit ok;
    bit idle;
    int unsigned errs_before;
    errs_before = err_count;
    run_case(name, job, page, ok);
    wait_idle(job, idle);
    check(
      ok && idle && (starts[job][0] == 1) && (err_count == errs_before) && (diff_limbs(
      1, page, case_limbs) == 0) && (diff_limbs(0, page, 0) == 0), $sformatf(
      "%s: 2^%0d K = %0d over %0d limbs matches the reference", name, case_log_n, case_k, case_limbs
      ));
  endtask

  // three limbs at 2^16 with no refused grant: rows per cycle
  task automatic case_throughput();
    bit ok;
    int unsigned rows;
    longint unsigned reads_before;
    real rate;
    real read_rate;
    rd_refuse_pct     = 0;
    wr_refuse_pct     = 0;
    first_start_cycle = 0;
    first_read_cycle  = 0;
    first_write_cycle = 0;
    reads_before      = rd_grants;
    run_case("tp16", 7, 64, ok);
    rows = case_limbs << (case_log_n - 7);
    rate = real'(rows) / real'(last_write_cycle - first_read_cycle + 1);
    read_rate = real'(rd_grants - reads_before) / real'(last_read_cycle - first_read_cycle + 1);
    $display("2^16 x 3 limbs: %0d rows, first read to last write %0d cycles, %0.3f rows per cycle",
             rows, last_write_cycle - first_read_cycle + 1, rate);
    $display("  reads %0.3f rows per cycle, start to last limb %0d cycles", read_rate,
             last_limb_cycle - first_start_cycle);
    $display("  first row written %0d cycles after its read grant",
             first_write_cycle - first_read_cycle);
    check(ok && (diff_limbs(1, 64, case_limbs) == 0), "tp16: three limbs at 2^16 match");
    check(rate >= MinRowRate, "rows written per cycle at least 0.95 with no backpressure");
    check(first_write_cycle - first_read_cycle == 14, "a row is written 14 cycles after its read");
    rd_refuse_pct = 20;
    wr_refuse_pct = 20;
  endtask

  // steps of different jobs and sizes queued back to back
  task automatic case_mix();
    string       names  [4] = '{"rand12", "neg13", "one12", "pow12"};
    int unsigned log_ns [4];
    int unsigned ks     [4];
    int unsigned limbs  [4];
    bit          ok;
    bit          all_ok;
    int unsigned bad;
    for (int unsigned i = 0; i < 4; i++) begin
      load_case(names[i]);
      clear_job(20 + i);
      put_limbs(128 + 16 * i, 0, case_limbs);
      log_ns[i] = case_log_n;
      ks[i]     = case_k;
      limbs[i]  = case_limbs;
    end
    for (int unsigned i = 0; i < 4; i++) begin
      send_step(20 + i, 1, 0, log_ns[i], 128 + 16 * i, ks[i], limbs[i], 0, limbs[i], 0, 0, 0);
    end
    all_ok = 1'b1;
    bad    = 0;
    for (int unsigned i = 0; i < 4; i++) begin
      wait_limbs(20 + i, 0, limbs[i], ok);
      load_case(names[i]);
      bad += diff_limbs(1, 128 + 16 * i, limbs[i]);
      all_ok &= ok;
    end
    check(all_ok && (bad == 0), "four steps of mixed size queued back to back all match");
  endtask

  // limb sync: limb i starts only once the producer has finished limb i
  task automatic case_limb_sync();
    bit ok;
    load_case("rand12");
    clear_job(12);
    put_limbs(0, 0, case_limbs);
    send_step(12, 1, 1, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 1, 0, 0);
    repeat (300) @(posedge clk);
    check((starts[12][1] == 0) && (limbs_done[12][1] == 0),
          "limb sync: nothing starts before the producer's first limb");
    limbs_done[12][0] = 1;
    wait_limbs(12, 1, 1, ok);
    repeat (300) @(posedge clk);
    check(ok && (starts[12][1] == 1) && (limbs_done[12][1] == 1),
          "limb sync: the second limb waits for the producer's second");
    limbs_done[12][0] = 2;
    wait_limbs(12, 1, 2, ok);
    check(ok && (diff_limbs(1, 0, case_limbs) == 0), "limb sync: both limbs match");
  endtask

  // a forced fault, its event and cause, no limb finished, then a clean retry
  task automatic fault_retry(input string what, input int unsigned job, input byte cause,
                             input int unsigned errs_before);
    bit ok;
    bit retry_ok;
    settle_abort(job, ok);
    check(
      ok && (err_count == errs_before + 1) && (last_err.job == JobW'(job)) &&
            (last_err.attempt == AttemptW'(1)) && (last_err.cause == 8'(cause)) &&
            (limbs_done[job][0] == 0),
      $sformatf("%s reported with cause %0d, no limb finished", what, cause));
    clear_job(job);
    send_step(job, 2, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    wait_limbs(job, 0, case_limbs, retry_ok);
    check(retry_ok && (diff_limbs(1, 0, case_limbs) == 0), $sformatf("%s: retry matches", what));
  endtask

  // start a case and wait until rows of its first limb flow through the networks
  task automatic start_faulty(input string name, input int unsigned job);
    int unsigned t;
    load_case(name);
    clear_job(job);
    put_limbs(0, 0, case_limbs);
    send_step(job, 1, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    t = 0;
    while (!dut.u_word_net.valid_o && (t < CaseTimeout)) begin
      @(posedge clk);
      t++;
    end
  endtask

  task automatic wait_event(input int unsigned errs_before);
    int unsigned t;
    t = 0;
    while ((err_count == errs_before) && (t < 5000)) begin
      @(posedge clk);
      t++;
    end
  endtask

  // Forced network registers carry no residue of their own, so the bits a
  // register would hold are followed beside the force from the values it
  // loads. A valid row counts as injected when the forced bits differ, and
  // the last cycle, whose release comes before the taking edge, is left out.
  typedef enum int {
    SiteWordBit,
    SiteWordSel,
    SiteResSel
  } net_site_e;

  task automatic hold_net_force(input net_site_e site, input int unsigned cycles,
                                output longint unsigned injected);
    logic [1:0] real_bits;
    bit         known;
    bit         valid;
    bit         differs;
    injected = 0;
    known    = 1'b0;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      unique case (site)
        SiteWordBit: begin
          valid   = dut.u_word_net.gen_level[6].gen_reg.valid_q;
          differs = !real_bits[0];
        end
        SiteWordSel: begin
          valid   = dut.u_word_net.gen_level[6].gen_reg.valid_q;
          differs = !real_bits[0];
        end
        default: begin
          valid   = dut.u_res_net.gen_level[2].gen_reg.valid_q;
          differs = real_bits[0] || !real_bits[1];
        end
      endcase
      if (known && valid && differs && (c + 1 < cycles)) injected++;
      unique case (site)
        SiteWordBit: begin
          if (dut.u_word_net.lv_valid[6]) begin
            real_bits = {1'b0, dut.u_word_net.gen_level[6].mux[37][9]};
            known     = 1'b1;
          end
        end
        SiteWordSel: begin
          if (dut.u_word_net.lv_valid[6]) begin
            real_bits = {1'b0, dut.u_word_net.lv_sel[6][8]};
            known     = 1'b1;
          end
        end
        default: begin
          if (dut.u_res_net.lv_valid[2]) begin
            real_bits = {dut.u_res_net.lv_sel[2][3], dut.u_res_net.lv_sel[2][5]};
            known     = 1'b1;
          end
        end
      endcase
      @(posedge clk);
    end
  endtask

  // a stuck bit on a word inside the word network
  task automatic case_word_bit();
    int unsigned     errs_before;
    longint unsigned injected;
    injected_errors += 1;
    errs_before = err_count;
    start_faulty("rand13", 8);
    force dut.u_word_net.gen_level[6].gen_reg.data_q[37][9] = 1'b1;
    hold_net_force(SiteWordBit, 30, injected);
    release dut.u_word_net.gen_level[6].gen_reg.data_q[37][9];
    check_injected(injected, "stuck bit in the word network");
    wait_event(errs_before);
    fault_retry("stuck bit in the word network", 8, CauseResidue, errs_before);
  endtask

  // The top rotation bit forced on in the word network: every word of a row
  // goes to the lane 64 away, a permutation that keeps the row's sum, which
  // only the residue network's separate control shows.
  task automatic case_word_swap();
    int unsigned     errs_before;
    longint unsigned injected;
    injected_errors += 1;
    errs_before = err_count;
    start_faulty("pow12", 9);
    force dut.u_word_net.gen_level[6].gen_reg.sel_q[8] = 1'b1;
    hold_net_force(SiteWordSel, 40, injected);
    release dut.u_word_net.gen_level[6].gen_reg.sel_q[8];
    check_injected(injected, "wrong rotation select");
    wait_event(errs_before);
    fault_retry("words swapped by a wrong rotation select", 9, CauseResidue, errs_before);
  endtask

  // the same in the residue network: a power-of-5 select forced off
  task automatic case_res_swap();
    int unsigned     errs_before;
    longint unsigned injected;
    injected_errors += 1;
    errs_before = err_count;
    start_faulty("neg12", 10);
    force dut.u_res_net.gen_level[2].gen_reg.sel_q[5] = 1'b0;
    force dut.u_res_net.gen_level[2].gen_reg.sel_q[3] = 1'b1;
    hold_net_force(SiteResSel, 40, injected);
    release dut.u_res_net.gen_level[2].gen_reg.sel_q[5];
    release dut.u_res_net.gen_level[2].gen_reg.sel_q[3];
    check_injected(injected, "wrong power select");
    wait_event(errs_before);
    fault_retry("residues permuted by a wrong power select", 10, CauseResidue, errs_before);
  endtask

  // a row dropped at the write head: no residue check fails, the sum does
  task automatic case_lost_row();
    int unsigned errs_before;
    int unsigned t;
    injected_errors += 1;
    errs_before = err_count;
    start_faulty("rand12", 11);
    t = 0;
    while (!(dut.u_obuf.head_valid && !dut.u_obuf.head_drop) && (t < 1000)) begin
      @(negedge clk);
      t++;
    end
    check_injected(longint'(dut.u_obuf.head_valid && !dut.u_obuf.head_drop), "lost result row");
    // the request valid is registered a cycle ahead, so it is forced beside the drop
    force dut.u_obuf.head_drop = 1'b1;
    force dut.u_obuf.spad_wr_req_o.valid = 1'b0;
    @(negedge clk);
    release dut.u_obuf.head_drop;
    release dut.u_obuf.spad_wr_req_o.valid;
    wait_event(errs_before);
    fault_retry("a lost result row", 11, CauseAutSum, errs_before);
  endtask

  // a double error on a read
  task automatic case_poison();
    int unsigned errs_before;
    injected_errors += 1;
    errs_before = err_count;
    start_faulty("rand13", 13);
    poison_next = 1'b1;
    wait_event(errs_before);
    check_injected(longint'(!poison_next), "poisoned read");
    poison_next = 1'b0;
    fault_retry("poisoned read", 13, CauseSpadDed, errs_before);
  endtask

  // abort in mid-limb: reads and writes stop, busy falls, nothing is reported
  task automatic case_abort();
    bit ok;
    longint unsigned abort_cycle;
    int unsigned limbs_at_abort;
    load_case("rand14");
    clear_job(14);
    put_limbs(0, 0, case_limbs);
    send_step(14, 1, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    wait_limbs(14, 0, 1, ok);
    repeat (40) @(posedge clk);
    @(negedge clk);
    abort_mask[14] = 1'b1;
    abort_cycle    = cycle;
    limbs_at_abort = limbs_done[14][0];
    wait_idle(14, ok);
    check(
      ok && (last_read_cycle <= abort_cycle + longint'(AbortBound)) &&
            (last_write_cycle <= abort_cycle + longint'(AbortBound)) &&
            (cycle <= abort_cycle + longint'(AbortBound)),
      $sformatf(
      "abort: last read %0d, last write %0d, idle %0d cycles after the abort",
      longint'(last_read_cycle) - longint'(abort_cycle),
      longint'(last_write_cycle) - longint'(abort_cycle),
      longint'(cycle) - longint'(abort_cycle)
      ));
    check((limbs_at_abort == 1) && (limbs_done[14][0] == limbs_at_abort),
          "abort: the second limb is not reported after the abort");
    // the mask stays past the abort bound, as it does until the entry restarts
    repeat (80) @(posedge clk);
    abort_mask[14] = 1'b0;
    clear_job(14);
    send_step(14, 2, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    wait_limbs(14, 0, case_limbs, ok);
    check(ok && (diff_limbs(1, 0, case_limbs) == 0), "abort: the job runs again afterwards");
  endtask

  // queued steps of an aborted job are dropped without a start
  task automatic case_abort_queued();
    bit ok;
    load_case("rand13");
    clear_job(15);
    clear_job(16);
    put_limbs(0, 0, case_limbs);
    send_step(16, 1, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    send_step(15, 1, 0, case_log_n, 64, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    send_step(15, 1, 1, case_log_n, 64, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    @(negedge clk);
    abort_mask[15] = 1'b1;
    wait_idle(15, ok);
    repeat (4) @(posedge clk);
    abort_mask[15] = 1'b0;
    check(ok && (starts[15][0] == 0) && (starts[15][1] == 0),
          "queued steps of an aborted job are dropped without a start");
    wait_limbs(16, 0, case_limbs, ok);
    check(ok && (diff_limbs(1, 0, case_limbs) == 0), "the step ahead of them completes");
  endtask

  // reset in mid-run, then a step in the first cycle after reset
  task automatic case_reset();
    bit ok;
    load_case("rand12");
    clear_job(17);
    put_limbs(0, 0, case_limbs);
    send_step(17, 1, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    repeat (30) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(
      (busy == '0) && !step_ready && !rd_req.valid && !wr_req.valid && !err_event.valid &&
            !unit_prog.start.valid && !unit_prog.limb.valid,
      "outputs idle in reset");
    @(negedge clk);
    rst_n = 1'b1;
    clear_job(17);
    put_limbs(0, 0, case_limbs);
    send_step(17, 1, 0, case_log_n, 0, case_k, case_limbs, 0, case_limbs, 0, 0, 0);
    wait_limbs(17, 0, case_limbs, ok);
    check(ok && (starts[17][0] == 1) && (diff_limbs(1, 0, case_limbs) == 0),
          "step taken in the first cycle after reset completes");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    load_vectors(1'b0);

    shape_errors      = 0;
    mod_requests      = 0;
    first_write_cycle = 0;
    start_bench();

    if (selected("rand12")) case_match("rand12", 1, 0);
    if (selected("neg12")) case_match("neg12", 2, 16);
    if (selected("pow12")) case_match("pow12", 3, 32);
    if (selected("one12")) case_match("one12", 4, 48);
    if (selected("single12")) case_match("single12", 5, 0);
    if (selected("rand13")) case_match("rand13", 6, 16);
    if (selected("neg13")) case_match("neg13", 1, 32);
    if (selected("pow13")) case_match("pow13", 2, 48);
    if (selected("rand14")) case_match("rand14", 3, 0);
    if (selected("rand15")) case_match("rand15", 4, 32);
    if (selected("rand16")) case_match("rand16", 5, 64);
    if (selected("neg16")) case_match("neg16", 6, 0);
    if (selected("pow16")) case_match("pow16", 1, 32);
    if (selected("top16")) case_match("top16", 2, 64);
    if (selected("throughput")) case_throughput();
    if (selected("mix")) case_mix();
    if (selected("limb_sync")) case_limb_sync();
    if (selected("word_bit")) case_word_bit();
    if (selected("word_swap")) case_word_swap();
    if (selected("res_swap")) case_res_swap();
    if (selected("lost_row")) case_lost_row();
    if (selected("poison")) case_poison();
    if (selected("abort")) case_abort();
    if (selected("abort_queued")) case_abort_queued();
    if (selected("reset")) case_reset();
    end_tests();

    check((err_count == injected_errors) && (shape_errors == 0) && (mod_requests == 0),
          "only the injected faults raised errors, every request was one whole row");
    finish_bench();
  end

endmodule
