// =============================================================================
// tb_vz_store.sv : store engine unit testbench
// =============================================================================

module tb_vz_store;

  import vz_pkg::*;

  localparam int unsigned Ports = AxiPorts;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned MaxBLat = 60;
  // smallest watchdog budget of the specification at 2^13 with L = MaxBLat
  localparam int unsigned WdogBudget = (8192 + 2048) / 16 + MaxBLat + 256;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  step_cmd_t                step_cmd;
  logic                     step_valid;
  logic                     step_ready;
  logic [NumJobs-1:0]       room;
  unit_prog_t               unit_prog;
  prog_query_t              prog_query;
  logic [LimbW-1:0]         prog_count;
  mod_rd_req_t              mod_req;
  mod_rd_rsp_t              mod_rsp;
  logic [NumJobs-1:0]       abort_mask;
  logic [NumJobs-1:0]       busy;
  err_event_t               err_event;
  cpl_req_t                 cpl_req;
  logic                     cpl_ready;
  cpl_rsp_t                 cpl_rsp;
  spad_rd_req_t             spad_req;
  logic    [SpadGroups-1:0] spad_gnt;
  logic                     spad_block = 1'b0;
  logic    [NumJobs-1:0]    refused;
  logic    [NumJobs-1:0]    turn_wait;
  spad_rd_rsp_t             spad_rsp;
  axi_ax_t [Ports-1:0]      aw;
  logic    [Ports-1:0]      aw_valid;
  logic    [Ports-1:0]      aw_ready;
  axi_w_t  [Ports-1:0]      w;
  logic    [Ports-1:0]      w_valid;
  logic    [Ports-1:0]      w_ready;
  axi_b_t  [Ports-1:0]      b;
  logic    [Ports-1:0]      b_valid;
  logic    [Ports-1:0]      b_ready;

  vz_store dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .step_cmd_i      (step_cmd),
    .step_valid_i    (step_valid),
    .step_ready_o    (step_ready),
    .step_room_o     (room),
    .unit_prog_o     (unit_prog),
    .prog_query_o    (prog_query),
    .prog_count_i    (prog_count),
    .mod_rd_req_o    (mod_req),
    .mod_rd_rsp_i    (mod_rsp),
    .abort_mask_i    (abort_mask),
    .busy_o          (busy),
    .err_event_o     (err_event),
    .cpl_req_i       (cpl_req),
    .cpl_req_ready_o (cpl_ready),
    .cpl_rsp_o       (cpl_rsp),
    .spad_rd_req_o   (spad_req),
    .spad_rd_gnt_i   (spad_gnt),
    .spad_rd_block_i (spad_block),
    .spad_rd_rsp_i   (spad_rsp),
    .xfer_refused_o  (refused),
    .turn_wait_o     (turn_wait),
    .aw_o            (aw),
    .aw_valid_o      (aw_valid),
    .aw_ready_i      (aw_ready),
    .w_o             (w),
    .w_valid_o       (w_valid),
    .w_ready_i       (w_ready),
    .b_i             (b),
    .b_valid_i       (b_valid),
    .b_ready_o       (b_ready)
  );

  longint unsigned cycle = 0;
  int              n_pass = 0;
  int              n_fail = 0;

  `define VZ_SELECT_FAILED n_fail
  `include "vz_unit_select.svh"

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      close_test(1);
      $display("watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", n_pass, n_fail + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // an injected fault that the engine never took has tested nothing
  task automatic check_injected(input longint unsigned injected, input string what);
    check(injected != 0, $sformatf("%s: %0d faults injected and taken by the engine", what, injected));
  endtask

  // ===========================================================================
  // Reference functions, written from the specification
  // ===========================================================================

  function automatic bit [BankW-1:0] ref_bank(input bit [RelAddrW-1:0] a);
    bit p_odd = 0;
    bit p_even = 0;
    for (int i = 7; i < RelAddrW; i++) begin
      if (i % 2 == 1) p_odd ^= a[i];
      else p_even ^= a[i];
    end
    return {a[6] ^ p_odd, a[5] ^ p_even, a[4:0]};
  endfunction

  function automatic bit [31:0] spad_word(input int unsigned row, input int unsigned bank);
    bit [31:0] x;
    x = (row * 32'h9E37_79B1) ^ (bank * 32'h85EB_CA77) ^ 32'h5bd1_e995;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A_2D39;
    x = x ^ (x >> 15);
    return x;
  endfunction

  function automatic bit [31:0] region_word(input int unsigned page, input bit [RelAddrW-1:0] a);
    int unsigned row;
    row = ((page * 32) + (a >> 7)) & 32'h7fff;
    return spad_word(row, ref_bank(a));
  endfunction

  function automatic bit [31:0] agu_next(input bit [31:0] idx, input bit [31:0] incr,
                                         input int mode, input int rc, input bit [31:0] mod_len);
    bit [32:0] s;
    bit [31:0] mask;
    bit [31:0] ri;
    bit [31:0] rn;
    bit [31:0] sum;
    case (mode)
      1: begin
        s = {1'b0, idx} + {1'b0, incr};
        if (s >= {1'b0, mod_len}) s = s - {1'b0, mod_len};
        return s[31:0];
      end
      2: begin
        mask = (rc >= 32) ? 32'hffff_ffff : ((32'd1 << rc) - 1);
        ri = 0;
        rn = 0;
        for (int i = 0; i < rc; i++) begin
          ri[rc-1-i] = idx[i];
          rn[rc-1-i] = incr[i];
        end
        sum = (ri + rn) & mask;
        ri  = 0;
        for (int i = 0; i < rc; i++) ri[i] = sum[rc-1-i];
        return (idx & ~mask) | ri;
      end
      default: return idx + incr;
    endcase
  endfunction

  // moduli: odd, between 2^17 and 2^32, of varied bit length
  function automatic bit [31:0] mod_q(input int m);
    return (32'd1 << (17 + (m % 15))) + 32'(2 * ((m * 7919) % 1000)) + 32'd1;
  endfunction

  function automatic bit [5:0] bit_len(input bit [31:0] q);
    for (int i = 31; i >= 0; i--) if (q[i]) return 6'(i + 1);
    return 0;
  endfunction

  function automatic bit [32:0] mod_mu(input int m);
    bit [127:0] num;
    num = 128'd1 << (2 * bit_len(mod_q(m)));
    return 33'(num / 128'(mod_q(m)));
  endfunction

  // ===========================================================================
  // Scratchpad read port model
  // ===========================================================================

  int unsigned grant_pct = 80;
  bit          grant_hold = 0;
  bit          ntt_beside = 0;
  logic [SpadGroups-1:0] grant_roll;
  bit              poison_on = 0;
  int unsigned     poison_row = 0;
  // read responses that carried the poison
  longint unsigned poison_rsps = 0;

  logic [2:0]                              sp_v;
  logic [NumBanks-1:0]                     sp_en  [3];
  logic [NumBanks-1:0][SpadRowW-1:0]       sp_row [3];
  logic [NumBanks-1:0]                     gnt_banks;

  // a job is reported waiting only in the cycle after a group was refused or
  // a port offer was not taken, and only while it has work
  logic               refused_group_q;
  logic [NumJobs-1:0] refused_busy_q;

  always @(posedge clk) begin
    logic group_refused;
    group_refused = 1'b0;
    for (int g = 0; g < SpadGroups; g++) begin
      group_refused |= spad_req.valid && spad_req.en[g*BeatWords] && !spad_gnt[g];
    end
    refused_group_q <= ((dut.rd_valid & ~dut.rd_take) != '0) || group_refused;
    refused_busy_q  <= busy;
    if (rst_n && (refused != '0)) begin
      check(refused_group_q, "waiting job without a refused group or an offer left");
      check((refused & ~refused_busy_q) == '0, "refused job without work");
    end
  end

  // A turn wait is reported two cycles after the wait, and only with a read
  // grant or a W beat in that cycle or the 16 before it.
  // While a test has jobs waiting for their turn beside a single mover, a
  // turn wait is reported exactly in the cycles with data moved in the window.
  logic [31:0] move_hist = '0;
  bit          turn_exact = 0;
  int          turn_moving = 0;
  int          turn_wrong = 0;

  always @(posedge clk) begin
    logic moved;
    moved     = ((spad_gnt != '0) && spad_req.valid) || ((w_valid & w_ready) != '0);
    move_hist = {move_hist[30:0], moved};
    if (rst_n && (turn_wait != '0)) begin
      check(move_hist[18:2] != '0, "turn wait without data moving in the 17 cycles before");
      check((turn_wait & ~refused_busy_q) == '0, "turn wait of a job without work");
    end
    if (turn_exact) begin
      if (move_hist[18:2] != '0) turn_moving++;
      if ((move_hist[18:2] != '0) != (turn_wait != '0)) turn_wrong++;
    end
  end

  // Every group of 16 banks is granted on its own. Beside an NTT, its reads
  // take the even groups and the odd groups in alternate cycles. A held group
  // is refused in 12 of every 16 cycles. A held grant or a blocked cycle
  // refuses every group.
  int held_group = -1;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      spad_gnt[g] = spad_req.valid && spad_req.en[g*BeatWords] && grant_roll[g] &&
                    !(ntt_beside && (g % 2 == int'(cycle % 2))) &&
                    !(g == held_group && cycle % 16 < 12) && !grant_hold && !spad_block;
    end
    for (int bk = 0; bk < NumBanks; bk++) begin
      gnt_banks[bk] = spad_gnt[bk/BeatWords];
    end
  end

  // Waits of the group beats, counted as the scratchpad counts them. While a
  // test sets wait_exact for its one job, the job must be reported in the
  // cycle after a group beat was refused, or an offer was left in a group,
  // whose wait up to that cycle is within the bound, and in no other. The
  // read client's late flag of every group must follow the same count.
  localparam int unsigned WaitBound = SpadYieldAfter + 1;

  bit          wait_exact = 0;
  int          wait_job = 0;
  int unsigned group_wait [SpadGroups];
  bit          wait_due_q = 0;
  int unsigned wait_wrong = 0;

  always @(posedge clk) begin
    bit due;
    due = 1'b0;
    if (!rst_n) begin
      foreach (group_wait[g]) group_wait[g] = 0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        bit          shown;
        bit          lost;
        int unsigned upto;
        shown = spad_req.valid && spad_req.en[g*BeatWords];
        lost  = shown && !spad_gnt[g];
        upto  = group_wait[g] + int'(lost && !spad_block);
        if (wait_exact && (dut.u_rdsched.late[g] != (upto > WaitBound))) begin
          wait_wrong++;
          $display("%0d: group %0d late flag %0b after a wait of %0d", cycle, g,
                   dut.u_rdsched.late[g], upto);
        end
        if (upto <= WaitBound) begin
          due |= lost;
          for (int p = 0; p < Ports; p++) due |= dut.rd_valid[p][g] && !dut.rd_take[p][g];
        end
        group_wait[g] = (shown && !spad_gnt[g]) ? upto : 0;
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

  // Ages of the port offers, kept from the offer valids and takes. A group
  // must take the offer that has waited longest in it.
  int unsigned offer_age [Ports][SpadGroups];
  int unsigned order_seen = 0;
  int unsigned order_bad = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (offer_age[p, g]) offer_age[p][g] = 0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        for (int p = 0; p < Ports; p++) begin
          if (dut.rd_take[p][g]) begin
            for (int o = 0; o < Ports; o++) begin
              if (o != p && dut.rd_valid[o][g]) begin
                order_seen++;
                if (offer_age[o][g] > offer_age[p][g]) begin
                  order_bad++;
                  $display("%0d: group %0d took port %0d after %0d cycles, port %0d waited %0d",
                           cycle, g, p, offer_age[p][g], o, offer_age[o][g]);
                end
              end
            end
          end
        end
      end
      for (int g = 0; g < SpadGroups; g++) begin
        for (int p = 0; p < Ports; p++) begin
          offer_age[p][g] = (dut.rd_valid[p][g] && !dut.rd_take[p][g]) ? offer_age[p][g] + 1 : 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int g = 0; g < SpadGroups; g++) begin
      grant_roll[g] <= ($urandom_range(99) < grant_pct);
    end
    sp_v       <= {sp_v[1:0], spad_gnt != '0};
    sp_en[0]   <= spad_req.en & gnt_banks;
    sp_row[0]  <= spad_req.row;
    sp_en[1]   <= sp_en[0];
    sp_row[1]  <= sp_row[0];
    sp_en[2]   <= sp_en[1];
    sp_row[2]  <= sp_row[1];
    if (spad_rsp.valid && spad_rsp.poison != '0) poison_rsps++;
  end

  always_comb begin
    spad_rsp       = '0;
    spad_rsp.valid = sp_v[2];
    for (int bk = 0; bk < NumBanks; bk++) begin
      if (sp_v[2] && sp_en[2][bk]) begin
        spad_rsp.data[bk]   = spad_word(sp_row[2][bk], bk);
        spad_rsp.poison[bk] = poison_on && (sp_row[2][bk] == SpadRowW'(poison_row)) && (bk == 37);
      end
    end
  end

  // ===========================================================================
  // Modulus table and producer progress
  // ===========================================================================

  bit              ded_on = 0;
  int unsigned     ded_index = 0;
  int unsigned     prod_count [NumJobs];
  // lookups answered with the injected double error
  longint unsigned ded_answers = 0;

  // the answer follows the query in the same cycle
  always_comb begin
    prog_count = LimbW'(prod_count[prog_query.job]);
  end

  always @(posedge clk) begin
    mod_rsp.valid           <= mod_req.valid;
    mod_rsp.ded             <= ded_on && (mod_req.index == ModIdxW'(ded_index));
    if (mod_req.valid && ded_on && (mod_req.index == ModIdxW'(ded_index))) ded_answers++;
    mod_rsp.entry.q         <= mod_q(mod_req.index);
    mod_rsp.entry.mu        <= mod_mu(mod_req.index);
    mod_rsp.entry.k         <= bit_len(mod_q(mod_req.index));
    mod_rsp.entry.max_log_n <= 5'd16;
    mod_rsp.entry.valid     <= 1'b1;
  end

  // ===========================================================================
  // AXI write memory
  // ===========================================================================

  typedef struct {
    longint unsigned addr;
    int              len;
    int              id;
  } aw_rec_t;

  typedef struct {
    bit [511:0]      data;
    bit [63:0]       strb;
    bit              last;
    longint unsigned at;
  } w_rec_t;

  // a write lands in memory when its response is sent, so a write whose
  // response is held back can still land after a later one
  typedef struct {
    int              id;
    bit [1:0]        resp;
    longint unsigned due;
    int              wid;
    bit              held;
  } b_rec_t;

  longint unsigned pend_addr [int];
  int              pend_len [int];
  bit [511:0]      pend_data [longint];
  bit [63:0]       pend_strb [longint];
  int              wid_next = 0;
  bit              b_hold = 0;
  longint unsigned b_hold_lo = 0;
  longint unsigned b_hold_hi = 0;

  // strobed W beats of a window accepted from a given cycle on
  longint unsigned late_lo = 0;
  longint unsigned late_hi = 0;
  longint unsigned late_from = 64'hffff_ffff_ffff_ffff;
  int              late_strb = 0;

  task automatic land(input int wid);
    for (int i = 0; i <= pend_len[wid]; i++) begin
      longint unsigned key = (pend_addr[wid] >> 6) + i;
      bit [511:0] old = mem.exists(key) ? mem[key] : '0;
      for (int k = 0; k < 64; k++) begin
        if (pend_strb[longint'(wid) * 16 + i][k]) old[8*k+:8] = pend_data[longint'(wid) * 16 + i][8*k+:8];
      end
      if (pend_strb[longint'(wid) * 16 + i] != 0) mem[key] = old;
      pend_data.delete(longint'(wid) * 16 + i);
      pend_strb.delete(longint'(wid) * 16 + i);
    end
    pend_addr.delete(wid);
    pend_len.delete(wid);
  endtask

  aw_rec_t aw_q0[$], aw_q1[$], aw_q2[$], aw_q3[$];
  w_rec_t w_q0[$], w_q1[$], w_q2[$], w_q3[$];
  b_rec_t b_q0[$], b_q1[$], b_q2[$], b_q3[$];
  bit [511:0] mem [longint unsigned];
  bit [1:0]   err_at [longint unsigned];
  // B responses handed over with an error
  longint unsigned err_b = 0;
  int unsigned aw_pct = 75;
  int unsigned w_pct = 80;
  bit          aw_hold = 0;
  int unsigned b_lat = MaxBLat;

  // presented AWs, for fence and window checks
  typedef struct {
    longint unsigned addr;
    longint unsigned at;
    int              port;
  } aw_log_t;

  aw_log_t aw_log[$];
  int      w_late_strb = 0;
  longint unsigned fence_from = 64'hffff_ffff_ffff_ffff;

  task automatic slave_port(input int p, ref aw_rec_t awq[$], ref w_rec_t wq[$], ref b_rec_t bq[$]);
    aw_rec_t a;
    w_rec_t  beat;
    b_rec_t  r;
    int      pick;
    int      n;
    bit [1:0] resp;
    if (aw_valid[p] && aw_ready[p]) begin
      awq.push_back('{addr: aw[p].addr, len: aw[p].len, id: aw[p].id});
      check(aw[p].size == 3'd6 && aw[p].burst == 2'b01, "AW size and burst");
      check(aw[p].len == 8'd0 || aw[p].addr[9:0] == 0, "data burst on a 1 KiB boundary");
    end
    if (w_valid[p] && w_ready[p]) begin
      wq.push_back('{data: w[p].data, strb: w[p].strb, last: w[p].last, at: cycle});
    end
    while (awq.size() != 0 && wq.size() >= awq[0].len + 1) begin
      a    = awq.pop_front();
      resp = err_at.exists(a.addr) ? err_at[a.addr] : AxiRespOkay;
      pend_addr[wid_next] = a.addr;
      pend_len[wid_next]  = a.len;
      for (int i = 0; i <= a.len; i++) begin
        beat = wq.pop_front();
        check(beat.last == (i == a.len), "WLAST on the last beat only");
        if (beat.strb != 0 && beat.at >= late_from && a.addr >= late_lo && a.addr < late_hi) begin
          late_strb++;
        end
        pend_data[longint'(wid_next) * 16 + i] = beat.data;
        pend_strb[longint'(wid_next) * 16 + i] = (resp == AxiRespOkay) ? beat.strb : '0;
      end
      bq.push_back('{id: a.id, resp: resp, due: cycle + 1 + $urandom_range(b_lat), wid: wid_next,
                     held: (a.addr >= b_hold_lo) && (a.addr < b_hold_hi)});
      wid_next++;
    end
    if (b_valid[p] && b_ready[p]) begin
      if (b[p].resp != AxiRespOkay) err_b++;
      b_valid[p] <= 1'b0;
    end
    if (!b_valid[p] || b_ready[p]) begin
      n = 0;
      pick = -1;
      for (int i = 0; i < bq.size(); i++) begin
        if (bq[i].due <= cycle && !(b_hold && bq[i].held)) begin
          n++;
          if ($urandom_range(n - 1) == 0) pick = i;
        end
      end
      if (pick >= 0) begin
        r = bq[pick];
        bq.delete(pick);
        land(r.wid);
        b_valid[p]  <= 1'b1;
        b[p].id     <= AxiIdW'(r.id);
        b[p].resp   <= r.resp;
      end
    end
    aw_ready[p] <= !aw_hold && ($urandom_range(99) < aw_pct);
    w_ready[p]  <= ($urandom_range(99) < w_pct);
  endtask

  logic [Ports-1:0] aw_wait_q;
  logic [Ports-1:0] w_wait_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      // the memory shares the reset, so nothing issued before it is answered
      b_valid  <= '0;
      aw_ready <= '0;
      w_ready  <= '0;
      aw_q0.delete();
      aw_q1.delete();
      aw_q2.delete();
      aw_q3.delete();
      w_q0.delete();
      w_q1.delete();
      w_q2.delete();
      w_q3.delete();
      b_q0.delete();
      b_q1.delete();
      b_q2.delete();
      b_q3.delete();
    end else begin
      slave_port(0, aw_q0, w_q0, b_q0);
      slave_port(1, aw_q1, w_q1, b_q1);
      slave_port(2, aw_q2, w_q2, b_q2);
      slave_port(3, aw_q3, w_q3, b_q3);
      for (int p = 0; p < Ports; p++) begin
        if (aw_valid[p] && !aw_wait_q[p]) begin
          aw_log.push_back('{addr: aw[p].addr, at: cycle, port: p});
        end
        if (w_valid[p] && !w_wait_q[p] && (cycle >= fence_from) && (w[p].strb != 0)) begin
          w_late_strb++;
        end
      end
    end
    aw_wait_q <= aw_valid & ~aw_ready;
    w_wait_q  <= w_valid & ~w_ready;
  end

  // ===========================================================================
  // Progress, error and completion monitors
  // ===========================================================================

  int              limbs_seen [NumJobs];
  int              starts_seen [NumJobs];
  longint unsigned last_limb_at [NumJobs];
  err_event_t      events[$];
  longint unsigned event_at [NumJobs];
  longint unsigned busy_fell_at [NumJobs];
  cpl_rsp_t        cpl_seen[$];
  logic [NumJobs-1:0] busy_q;

  // limb-synced steps sent and not yet idle, by job and producer
  int unsigned     waits_on [NumJobs][1 << StepW];
  prog_query_t     query_q;

  // the engine asks only for the progress of a producer that one of its
  // steps waits on
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (waits_on[j, p]) waits_on[j][p] = 0;
    end else if (prog_query != query_q) begin
      check(waits_on[prog_query.job][prog_query.step] != 0, $sformatf(
            "producer query of job %0d step %0d names a step that waits on it",
            prog_query.job, prog_query.step));
    end
    query_q <= prog_query;
  end

  always @(posedge clk) begin
    busy_q <= busy;
    if (rst_n) begin
      if (unit_prog.limb.valid) begin
        limbs_seen[unit_prog.limb.job]++;
        last_limb_at[unit_prog.limb.job] = cycle;
      end
      if (unit_prog.start.valid) begin
        starts_seen[unit_prog.start.job]++;
      end
      if (err_event.valid) begin
        events.push_back(err_event);
        event_at[err_event.job] = cycle;
      end
      for (int j = 0; j < NumJobs; j++) begin
        if (busy_q[j] && !busy[j]) busy_fell_at[j] = cycle;
      end
      if (cpl_rsp.valid) begin
        cpl_seen.push_back(cpl_rsp);
      end
    end
  end

  // ===========================================================================
  // Steps and the reference model
  // ===========================================================================

  typedef struct {
    int              job;
    int              attempt;
    int              step;
    int              queue;
    int              log_n;
    int              page;
    int              slots;
    longint unsigned wbase;
    int unsigned     wlen_kib;
    int              limbs;
    int              first_mod;
    bit              has_prod;
    int              producer;
    bit              sync_whole;
    bit              granule;
    int              mem_mode;
    int              reg_mode;
    int              mem_rc;
    int              reg_rc;
    longint unsigned mem_base;
    bit [31:0]       mem_index;
    bit [31:0]       mem_incr;
    bit [31:0]       mem_mod_len;
    bit [31:0]       reg_base;
    bit [31:0]       reg_index;
    bit [31:0]       reg_incr;
    bit [31:0]       reg_mod_len;
  } tb_step_t;

  typedef struct {
    longint unsigned addr;
    bit              trailer;
    int              limb;
    bit [31:0]       blk;
  } burst_t;

  function automatic tb_step_t default_step(input int job);
    tb_step_t s;
    s.job         = job;
    s.attempt     = 1;
    s.step        = 2;
    s.queue       = job % NumQueues;
    s.log_n       = 12;
    s.page        = 4 * job;
    s.slots       = 4;
    s.wbase       = 64'h0001_0000_0000 + (longint'(job) << 24);
    s.wlen_kib    = 4096;
    s.limbs       = 2;
    s.first_mod   = job;
    s.has_prod    = 0;
    s.producer    = 0;
    s.sync_whole  = 0;
    s.granule     = 0;
    s.mem_mode    = 0;
    s.reg_mode    = 0;
    s.mem_rc      = 0;
    s.reg_rc      = 0;
    s.mem_base    = s.wbase;
    s.mem_index   = 0;
    s.mem_incr    = 17;
    s.mem_mod_len = 32'hffff_ffff;
    s.reg_base    = 0;
    s.reg_index   = 0;
    s.reg_incr    = 16;
    s.reg_mod_len = 32'hffff_ffff;
    return s;
  endfunction

  function automatic step_cmd_t make_cmd(input tb_step_t s);
    step_cmd_t c;
    xfer_rec_t r;
    r                     = '0;
    r.common.opcode       = OpStore;
    r.common.producer     = StepW'(s.producer);
    r.common.has_producer = s.has_prod;
    r.common.sync_whole   = s.sync_whole;
    r.common.limb_count   = LimbW'(s.limbs);
    r.common.first_mod    = ModIdxW'(s.first_mod);
    r.granule_burst       = s.granule;
    r.mem_mode            = 2'(s.mem_mode);
    r.reg_mode            = 2'(s.reg_mode);
    r.mem_rc_bits         = 5'(s.mem_rc);
    r.reg_rc_bits         = 5'(s.reg_rc);
    r.mem_base_lo         = s.mem_base[31:0];
    r.mem_base_hi         = s.mem_base[47:32];
    r.mem_index           = s.mem_index;
    r.mem_incr            = s.mem_incr;
    r.mem_mod_len         = s.mem_mod_len;
    r.reg_base            = s.reg_base;
    r.reg_index           = s.reg_index;
    r.reg_incr            = s.reg_incr;
    r.reg_mod_len         = s.reg_mod_len;
    c                     = '0;
    c.job                 = JobW'(s.job);
    c.attempt             = AttemptW'(s.attempt);
    c.step                = StepW'(s.step);
    c.queue               = QueueW'(s.queue);
    c.log_n               = LogNW'(s.log_n);
    c.region_base         = PageW'(s.page);
    c.region_slots        = SlotW'(s.slots);
    c.window_base         = AxiAddrW'(s.wbase);
    c.window_len_kib      = s.wlen_kib;
    c.rec                 = rec_words_t'(r);
    return c;
  endfunction

  // bursts of a step in issue order, up to the first failing check
  task automatic model_step(input tb_step_t s, output burst_t bursts[$], output int fail_limb,
                            output int fail_cause);
    int unsigned     n = 1 << s.log_n;
    int unsigned     nb = n / 256;
    bit [31:0]       mi = s.mem_index;
    bit [31:0]       ri = s.reg_index;
    longint unsigned lim_blk = longint'(s.slots) * nb;
    longint unsigned wend = (s.wbase >> 10) + s.wlen_kib;
    longint unsigned a;
    longint unsigned blk;
    bursts.delete();
    fail_limb  = -1;
    fail_cause = 0;
    for (int i = 0; i < s.limbs; i++) begin
      for (int bi = 0; bi <= nb; bi++) begin
        bit trl = (bi == nb);
        if (s.granule) begin
          a   = s.mem_base + (longint'(mi) << 10);
          blk = longint'(s.reg_base) + ri;
        end else begin
          a   = s.mem_base + (longint'(mi) << 10) + (longint'(bi) << 10);
          blk = longint'(s.reg_base) + ri + bi;
        end
        if (ded_on && !trl && bi == 0 && (s.first_mod + i) == ded_index) begin
          fail_limb  = i;
          fail_cause = CauseModDed;
          return;
        end
        if (!trl && (s.granule || bi == 0)) begin
          longint unsigned g0 = s.granule ? blk : longint'(s.reg_base) + ri;
          if (g0 + (s.granule ? 1 : nb) > lim_blk) begin
            fail_limb  = i;
            fail_cause = CauseRegion;
            return;
          end
        end
        if ((a >> 10) < (s.wbase >> 10) || (a >> 10) >= wend || a >= (64'd1 << 48)) begin
          fail_limb  = i;
          fail_cause = CauseWindow;
          return;
        end
        bursts.push_back('{addr: a, trailer: trl, limb: i, blk: 32'(blk)});
        if (s.granule) begin
          mi = agu_next(mi, s.mem_incr, s.mem_mode, s.mem_rc, s.mem_mod_len);
          if (!trl) ri = agu_next(ri, s.reg_incr, s.reg_mode, s.reg_rc, s.reg_mod_len);
        end
      end
      if (!s.granule) begin
        mi = agu_next(mi, s.mem_incr, s.mem_mode, s.mem_rc, s.mem_mod_len);
        ri = agu_next(ri, s.reg_incr, s.reg_mode, s.reg_rc, s.reg_mod_len);
      end
    end
  endtask

  // expected memory beats of the model bursts
  task automatic expect_beats(input tb_step_t s, input burst_t bursts[$],
                              output bit [511:0] exp[longint unsigned]);
    int unsigned     n = 1 << s.log_n;
    longint unsigned csum;
    bit [63:0]       q;
    int              j;
    bit [511:0]      beat;
    exp.delete();
    csum = 0;
    j    = 0;
    foreach (bursts[k]) begin
      if (!bursts[k].trailer) begin
        for (int t = 0; t < BurstBeats; t++) begin
          for (int o = 0; o < BeatWords; o++) begin
            bit [RelAddrW-1:0] rel = RelAddrW'((longint'(bursts[k].blk) << 8) + 16 * t + o);
            bit [31:0] x = region_word(s.page, rel);
            beat[32*o +: 32] = x;
            q = 64'(mod_q(s.first_mod + bursts[k].limb));
            csum = (csum + (longint'(j + 1) * x) % q) % q;
            j++;
          end
          exp[(bursts[k].addr>>6)+t] = beat;
        end
      end else begin
        beat        = '0;
        beat[31:0]  = 32'(csum);
        beat[37:32] = 6'(s.first_mod + bursts[k].limb);
        beat[44:40] = 5'(s.log_n);
        exp[bursts[k].addr >> 6] = beat;
        check(j == n, "model limb length");
        csum = 0;
        j    = 0;
      end
    end
  endtask

  // the command is driven and its ready sampled away from the clock edge,
  // so that back-to-back steps never race the edge
  task automatic send_step(input tb_step_t s);
    if (s.has_prod && !s.sync_whole) waits_on[s.job][s.producer]++;
    @(negedge clk);
    step_cmd   = make_cmd(s);
    step_valid = 1'b1;
    #1;
    while (!step_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 step_valid = 1'b0;
  endtask

  task automatic wait_idle(input int job);
    repeat (4) @(posedge clk);
    while (busy[job]) @(posedge clk);
    foreach (waits_on[job][p]) waits_on[job][p] = 0;
    repeat (2) @(posedge clk);
  endtask

  task automatic compare_mem(input bit [511:0] exp[longint unsigned], input string what);
    int bad = 0;
    foreach (exp[k]) begin
      if (!mem.exists(k) || mem[k] !== exp[k]) begin
        if (bad < 3) $display("  mismatch at 0x%0h", k << 6);
        bad++;
      end
    end
    check(bad == 0, $sformatf("%s: %0d of %0d beats wrong", what, bad, exp.size()));
  endtask

  function automatic int count_events(input int job, input int cause);
    int c = 0;
    foreach (events[i]) if (events[i].job == job && events[i].cause == cause) c++;
    return c;
  endfunction

  // run one step that is expected to complete and compare its memory image
  task automatic run_good(input tb_step_t s, input string what);
    burst_t     bursts[$];
    int         fl;
    int         fc;
    bit [511:0] exp[longint unsigned];
    model_step(s, bursts, fl, fc);
    check(fl < 0, {what, ": model expects no check failure"});
    expect_beats(s, bursts, exp);
    limbs_seen[s.job]  = 0;
    starts_seen[s.job] = 0;
    send_step(s);
    wait_idle(s.job);
    check(starts_seen[s.job] == 1, {what, ": one start report"});
    check(limbs_seen[s.job] == s.limbs, $sformatf(
          "%s: %0d limb reports of %0d", what, limbs_seen[s.job], s.limbs));
    compare_mem(exp, what);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic t_modifiers();
    tb_step_t s;

    s = default_step(1);
    run_good(s, "granule 0 linear");

    s = default_step(2);
    s.mem_mode    = 1;
    s.mem_index   = 17;
    s.mem_incr    = 51;
    s.mem_mod_len = 68;
    s.reg_mode    = 1;
    s.reg_index   = 16;
    s.reg_incr    = 32;
    s.reg_mod_len = 64;
    s.limbs       = 3;
    run_good(s, "granule 0 modulo");

    s = default_step(3);
    s.mem_mode = 2;
    s.mem_rc   = 7;
    s.mem_incr = 64;
    s.reg_mode = 2;
    s.reg_rc   = 6;
    s.reg_incr = 32;
    s.limbs    = 3;
    s.slots    = 4;
    run_good(s, "granule 0 reverse carry");

    s = default_step(4);
    s.granule = 1;
    s.mem_incr = 1;
    s.reg_incr = 1;
    run_good(s, "granule 1 linear");

    s = default_step(5);
    s.granule     = 1;
    s.mem_mode    = 1;
    s.mem_index   = 3;
    s.mem_incr    = 5;
    s.mem_mod_len = 34;
    s.reg_mode    = 1;
    s.reg_index   = 7;
    s.reg_incr    = 3;
    s.reg_mod_len = 32;
    s.slots       = 2;
    run_good(s, "granule 1 modulo");

    s = default_step(6);
    s.granule  = 1;
    s.mem_mode = 2;
    s.mem_rc   = 6;
    s.mem_incr = 32;
    s.reg_mode = 2;
    s.reg_rc   = 5;
    s.reg_incr = 16;
    s.slots    = 2;
    run_good(s, "granule 1 reverse carry");

    s = default_step(7);
    s.log_n    = 13;
    s.limbs    = 2;
    s.mem_incr = 33;
    s.reg_incr = 32;
    s.page     = 40;
    run_good(s, "granule 0 at 2^13");
  endtask

  task automatic t_chain();
    tb_step_t        s;
    burst_t          bursts[$];
    int              fl;
    int              fc;
    bit [511:0]      exp[longint unsigned];
    longint unsigned raised [4];
    int              early = 0;
    s = default_step(8);
    s.has_prod = 1;
    s.producer = 1;
    s.limbs    = 3;
    model_step(s, bursts, fl, fc);
    expect_beats(s, bursts, exp);
    prod_count[8] = 0;
    aw_log.delete();
    limbs_seen[8] = 0;
    send_step(s);
    repeat (5) @(posedge clk);
    check(prog_query.job == 8 && prog_query.step == 1, "producer query");
    for (int i = 0; i < 3; i++) begin
      repeat (300) @(posedge clk);
      prod_count[8] = i + 1;
      raised[i] = cycle;
    end
    wait_idle(8);
    foreach (aw_log[k]) begin
      foreach (bursts[m]) begin
        if (bursts[m].addr == aw_log[k].addr && aw_log[k].at <= raised[bursts[m].limb]) early++;
      end
    end
    check(early == 0, $sformatf("chained limbs wait for the producer (%0d early)", early));
    check(limbs_seen[8] == 3, "chained step reports every limb");
    compare_mem(exp, "chained step");
    prod_count[8] = 64;
  endtask

  task automatic t_check_fail(input string what, input tb_step_t s, input int cause);
    burst_t          bursts[$];
    int              fl;
    int              fc;
    bit [511:0]      exp[longint unsigned];
    int              outside = 0;
    longint unsigned wend = s.wbase + (longint'(s.wlen_kib) << 10);
    model_step(s, bursts, fl, fc);
    check(fc == cause, {what, ": model fails with the expected cause"});
    expect_beats(s, bursts, exp);
    events.delete();
    aw_log.delete();
    limbs_seen[s.job] = 0;
    send_step(s);
    // the integrity unit answers the event with the abort mask
    while (count_events(s.job, cause) == 0) @(posedge clk);
    repeat (5) @(posedge clk);
    abort_mask[s.job] <= 1'b1;
    wait_idle(s.job);
    abort_mask[s.job] <= 1'b0;
    repeat (3) @(posedge clk);
    check(count_events(s.job, cause) == 1 && events.size() == 1, $sformatf(
          "%s: one event of cause %0d (%0d events)", what, cause, events.size()));
    check(events[0].limb == fl && events[0].step == s.step && events[0].attempt == s.attempt, {
          what, ": event limb, step and attempt"});
    check(limbs_seen[s.job] <= fl, {what, ": no report at or after the failing limb"});
    foreach (aw_log[k]) begin
      if (aw_log[k].addr < s.wbase || aw_log[k].addr >= wend) outside++;
    end
    check(outside == 0, {what, ": no AW outside the window"});
    // every data burst before the failing one goes out; a trailer still
    // waiting for its checksum may be dropped by the abort
    if (cause == CauseWindow || cause == CauseRegion) begin
      int n_data = 0;
      int n_exp = 0;
      int n_unexp = 0;
      foreach (bursts[m]) if (!bursts[m].trailer) n_exp++;
      foreach (aw_log[k]) begin
        bit found = 0;
        foreach (bursts[m]) begin
          if (bursts[m].addr == aw_log[k].addr) begin
            found = 1;
            if (!bursts[m].trailer) n_data++;
          end
        end
        if (!found) n_unexp++;
      end
      check(n_data == n_exp && n_unexp == 0, $sformatf(
            "%s: %0d data bursts issued, %0d expected", what, n_data, n_exp));
    end
  endtask

  task automatic t_errors();
    tb_step_t        s;
    longint unsigned start;

    s = default_step(10);
    s.limbs    = 3;
    s.wlen_kib = 17 + 9;
    t_check_fail("window", s, CauseWindow);

    s = default_step(11);
    s.limbs = 3;
    s.slots = 2;
    s.page  = 60;
    t_check_fail("region granule 0", s, CauseRegion);

    s = default_step(12);
    s.granule  = 1;
    s.mem_incr = 1;
    s.reg_incr = 1;
    s.reg_index = 20;
    s.slots    = 2;
    s.page     = 64;
    t_check_fail("region granule 1", s, CauseRegion);

    s = default_step(13);
    s.limbs   = 3;
    ded_on    = 1;
    ded_index = s.first_mod + 1;
    start     = ded_answers;
    t_check_fail("modulus double error", s, CauseModDed);
    ded_on = 0;
    check_injected(ded_answers - start, "modulus double error");
  endtask

  task automatic t_poison();
    tb_step_t        s;
    longint unsigned start;
    s = default_step(14);
    s.limbs    = 3;
    s.page     = 80;
    // row of limb 1 (region words 4096 to 8191)
    poison_row = 80 * 32 + 40;
    poison_on  = 1;
    start      = poison_rsps;
    events.delete();
    limbs_seen[14] = 0;
    send_step(s);
    while (count_events(14, CauseSpadDed) == 0) @(posedge clk);
    repeat (5) @(posedge clk);
    abort_mask[14] <= 1'b1;
    wait_idle(14);
    abort_mask[14] <= 1'b0;
    poison_on = 0;
    check_injected(poison_rsps - start, "poisoned read");
    check(events.size() == 1 && events[0].limb == 1, "poisoned read reported once, on limb 1");
    check(limbs_seen[14] <= 1, "no report from the poisoned limb on");
  endtask

  task automatic t_abort();
    tb_step_t        s;
    burst_t          bursts[$];
    int              fl;
    int              fc;
    bit [511:0]      exp[longint unsigned];
    longint unsigned t0;
    int              late_aw = 0;
    int              late_limb = 0;
    s = default_step(16);
    s.limbs = 4;
    s.page  = 100;
    model_step(s, bursts, fl, fc);
    expect_beats(s, bursts, exp);
    aw_log.delete();
    events.delete();
    limbs_seen[16] = 0;
    w_late_strb    = 0;
    send_step(s);
    while (aw_log.size() < 20) @(posedge clk);
    // AWREADY held low across the abort
    aw_hold = 1;
    repeat (10) @(posedge clk);
    t0 = cycle;
    abort_mask[16] <= 1'b1;
    fence_from = t0 + 64;
    repeat (150) @(posedge clk);
    aw_hold = 0;
    wait_idle(16);
    foreach (aw_log[k]) if (aw_log[k].at > t0 + 64) late_aw++;
    check(late_aw == 0, $sformatf("no AW presented 64 cycles after the abort (%0d)", late_aw));
    check(w_late_strb == 0, $sformatf(
          "no strobed W beat 64 cycles after the abort (%0d)", w_late_strb));
    check(last_limb_at[16] < t0 + 64 || limbs_seen[16] == 0, "no limb report after the abort");
    check(limbs_seen[16] < 4, "aborted step does not finish");
    check(events.size() == 0, "an abort from outside raises no store event");
    fence_from = 64'hffff_ffff_ffff_ffff;
    abort_mask[16] <= 1'b0;
    repeat (5) @(posedge clk);
    // retry of the same step
    s.attempt = 2;
    run_good(s, "retry after abort");
  endtask

  task automatic t_last_slverr();
    tb_step_t        s;
    burst_t          bursts[$];
    int              fl;
    int              fc;
    longint unsigned start;
    s = default_step(18);
    s.limbs = 2;
    s.page  = 120;
    model_step(s, bursts, fl, fc);
    err_at[bursts[bursts.size()-1].addr] = AxiRespSlvErr;
    events.delete();
    limbs_seen[18]   = 0;
    event_at[18]     = 0;
    busy_fell_at[18] = 0;
    start            = err_b;
    send_step(s);
    wait_idle(18);
    check_injected(err_b - start, "SLVERR on the last B");
    check(count_events(18, CauseWriteSlvErr) == 1 && events.size() == 1,
          "SLVERR on the last B reported once");
    check(event_at[18] != 0 && event_at[18] <= busy_fell_at[18], $sformatf(
          "busy falls after the event (event %0d, busy %0d)", event_at[18], busy_fell_at[18]));
    check(limbs_seen[18] == 1, "the limb with the error is not reported");
    check(events[0].detail[47:0] == bursts[bursts.size()-1].addr[47:0],
          "event detail is the address");
    // the integrity unit aborts and releases the job
    abort_mask[18] <= 1'b1;
    repeat (10) @(posedge clk);
    abort_mask[18] <= 1'b0;
    err_at.delete();
    s.attempt = 2;
    run_good(s, "retry after SLVERR");
  endtask

  // DECERR in limb 0 while later limbs complete: none of them is reported
  task automatic t_decerr();
    tb_step_t        s;
    burst_t          bursts[$];
    int              fl;
    int              fc;
    longint unsigned start;
    s = default_step(19);
    s.limbs      = 3;
    s.page       = 130;
    s.sync_whole = 1;
    s.has_prod   = 1;
    model_step(s, bursts, fl, fc);
    err_at[bursts[3].addr] = AxiRespDecErr;
    events.delete();
    limbs_seen[19] = 0;
    start          = err_b;
    send_step(s);
    while (aw_log.size() == 0 || count_events(19, CauseWriteDecErr) == 0) @(posedge clk);
    // a late abort, so that the limbs behind the failed one finish first
    repeat (400) @(posedge clk);
    abort_mask[19] <= 1'b1;
    wait_idle(19);
    abort_mask[19] <= 1'b0;
    err_at.delete();
    check_injected(err_b - start, "DECERR in limb 0");
    check(events.size() == 1 && events[0].cause == CauseWriteDecErr && events[0].limb == 0,
          "DECERR reported once on limb 0");
    check(limbs_seen[19] == 0, "no limb reported behind a failed limb");
  endtask

  task automatic t_completion();
    bit [511:0]      data;
    longint unsigned start;
    for (int k = 0; k < 3; k++) begin
      data = {16{32'hc0de_0000 + 32'(k)}};
      cpl_seen.delete();
      if (k == 2) err_at[64'h0000_0200_0000_0040*(k+1)] = AxiRespDecErr;
      start = err_b;
      cpl_req.valid <= 1'b1;
      cpl_req.queue <= QueueW'(k + 3);
      cpl_req.addr  <= AxiAddrW'(64'h0000_0200_0000_0040 * (k + 1));
      cpl_req.data  <= data;
      @(posedge clk);
      while (!cpl_ready) @(posedge clk);
      cpl_req.valid <= 1'b0;
      while (cpl_seen.size() == 0) @(posedge clk);
      check(cpl_seen[0].queue == QueueW'(k + 3) && cpl_seen[0].ok == (k != 2), $sformatf(
            "completion response %0d", k));
      if (k == 2) check_injected(err_b - start, "DECERR on a completion record");
      if (k != 2) begin
        check(mem.exists((64'h0000_0200_0000_0040 * (k + 1)) >> 6
              ) && mem[(64'h0000_0200_0000_0040*(k+1))>>6] == data, $sformatf(
              "completion record %0d written", k));
      end
    end
    err_at.delete();
  endtask

  task automatic t_concurrent();
    tb_step_t   s1;
    tb_step_t   s2;
    burst_t     b1[$];
    burst_t     b2[$];
    int         fl;
    int         fc;
    bit [511:0] e1[longint unsigned];
    bit [511:0] e2[longint unsigned];
    s1 = default_step(20);
    s1.limbs = 3;
    s1.page  = 140;
    s2 = default_step(21);
    s2.granule = 1;
    s2.mem_incr = 1;
    s2.reg_incr = 1;
    s2.page = 160;
    model_step(s1, b1, fl, fc);
    expect_beats(s1, b1, e1);
    model_step(s2, b2, fl, fc);
    expect_beats(s2, b2, e2);
    limbs_seen[20] = 0;
    limbs_seen[21] = 0;
    send_step(s1);
    send_step(s2);
    cpl_req.valid <= 1'b1;
    cpl_req.queue <= 4'd9;
    cpl_req.addr  <= AxiAddrW'(64'h0000_0300_0000_0000);
    cpl_req.data  <= {16{32'h5a5a_0009}};
    @(posedge clk);
    while (!cpl_ready) @(posedge clk);
    cpl_req.valid <= 1'b0;
    wait_idle(20);
    wait_idle(21);
    check(limbs_seen[20] == 3 && limbs_seen[21] == 2, "two queued steps report every limb");
    compare_mem(e1, "first of two queued steps");
    compare_mem(e2, "second of two queued steps");
  endtask

  // W beats per cycle over one long step with no backpressure
  int unsigned     w_beats = 0;
  int unsigned     w_total = 0;
  longint unsigned w_first = 0;
  longint unsigned w_last = 0;
  longint unsigned w_quarter = 0;
  longint unsigned w_three = 0;

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (w_valid[p] && w_ready[p]) begin
        if (w_beats == 0) w_first = cycle;
        w_beats++;
        w_last = cycle;
        if (w_beats == w_total / 4) w_quarter = cycle;
        if (w_beats == 3 * w_total / 4) w_three = cycle;
      end
    end
  end

  task automatic t_throughput();
    tb_step_t s;
    real      rate;
    real      steady;
    aw_pct    = 100;
    w_pct     = 100;
    grant_pct = 100;
    b_lat     = 20;
    s = default_step(24);
    s.log_n    = 13;
    s.limbs    = 4;
    s.mem_incr = 33;
    s.reg_incr = 32;
    s.slots    = 4;
    s.page     = 200;
    repeat (50) @(posedge clk);
    w_beats = 0;
    w_total = 4 * (32 * 16 + 1);
    run_good(s, "throughput step");
    rate   = real'(w_beats) / real'(w_last - w_first + 1);
    steady = real'(w_total / 2) / real'(w_three - w_quarter);
    $display("throughput: %0d W beats in %0d cycles, %.2f beats per cycle, %.2f in the middle half",
             w_beats, w_last - w_first + 1, rate, steady);
    check(rate > 3.5, "whole step above 3.5 W beats per cycle");
    check(steady > 3.8, "steady state above 3.8 W beats per cycle");
  endtask

  // the same step beside the read pattern of a running NTT, which leaves
  // exactly the 64 banks that four W beats per cycle need
  task automatic t_beside_ntt();
    tb_step_t s;
    real      rate;
    real      steady;
    aw_pct     = 100;
    w_pct      = 100;
    grant_pct  = 100;
    b_lat      = 20;
    ntt_beside = 1;
    s = default_step(25);
    s.log_n    = 13;
    s.limbs    = 4;
    s.mem_incr = 33;
    s.reg_incr = 32;
    s.slots    = 4;
    s.page     = 210;
    repeat (50) @(posedge clk);
    w_beats = 0;
    w_total = 4 * (32 * 16 + 1);
    run_good(s, "step beside NTT reads");
    rate   = real'(w_beats) / real'(w_last - w_first + 1);
    steady = real'(w_total / 2) / real'(w_three - w_quarter);
    $display("beside NTT reads: %0d W beats in %0d cycles, %.2f beats per cycle, %.2f in the middle half",
             w_beats, w_last - w_first + 1, rate, steady);
    check(rate > 3.5, "beside NTT reads, whole step above 3.5 W beats per cycle");
    check(steady > 3.8, "beside NTT reads, steady state above 3.8 W beats per cycle");
    ntt_beside = 0;
  endtask

  // runs at full port and scratchpad rates, as after the throughput tests
  task automatic t_reset();
    tb_step_t s;
    aw_pct    = 100;
    w_pct     = 100;
    grant_pct = 100;
    b_lat     = 20;
    s = default_step(26);
    s.limbs = 3;
    s.page  = 220;
    send_step(s);
    repeat (150) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(aw_valid == '0 && w_valid == '0 && b_ready == '0 && busy == '0,
          "reset clears the ports and every job");
    #1 rst_n = 1'b1;
    s = default_step(27);
    s.page = 230;
    run_good(s, "step in the first cycle after a reset in mid-traffic");
    aw_pct    = 75;
    w_pct     = 80;
    grant_pct = 80;
    b_lat     = MaxBLat;
  endtask


  // ===========================================================================
  // Several steps at once
  // ===========================================================================

  typedef bit [511:0] image_t[longint unsigned];

  function automatic bit in_window(input tb_step_t s, input longint unsigned addr);
    return (addr >= s.wbase) && (addr < s.wbase + (longint'(s.wlen_kib) << 10));
  endfunction

  function automatic int aws_in(input tb_step_t s);
    int n = 0;
    foreach (aw_log[k]) if (in_window(s, aw_log[k].addr)) n++;
    return n;
  endfunction

  task automatic expect_step(input tb_step_t s, output bit [511:0] exp[longint unsigned]);
    burst_t bursts[$];
    int     fl;
    int     fc;
    model_step(s, bursts, fl, fc);
    check(fl < 0, "model expects no check failure");
    expect_beats(s, bursts, exp);
  endtask

  // a limb-synced step whose producer has not started holds nothing that
  // another job's ready step needs
  task automatic t_wait_beside();
    tb_step_t        sw;
    tb_step_t        sr;
    bit [511:0]      ew[longint unsigned];
    bit [511:0]      er[longint unsigned];
    longint unsigned t0;
    sw = default_step(28);
    sw.has_prod = 1;
    sw.producer = 1;
    sw.limbs    = 3;
    sw.page     = 8;
    sr = default_step(29);
    sr.limbs = 3;
    sr.page  = 16;
    expect_step(sw, ew);
    expect_step(sr, er);
    prod_count[28] = 0;
    aw_log.delete();
    limbs_seen[28] = 0;
    limbs_seen[29] = 0;
    send_step(sw);
    repeat (20) @(posedge clk);
    t0 = cycle;
    send_step(sr);
    wait_idle(29);
    $display("ready step beside a waiting step: done %0d cycles after it was sent", cycle - t0);
    check(cycle - t0 < 1500, "ready step beside a waiting step finishes within 1500 cycles");
    check(limbs_seen[29] == 3, "ready step beside a waiting step reports every limb");
    compare_mem(er, "ready step beside a waiting step");
    check(busy[28] && limbs_seen[28] == 0 && aws_in(sw) == 0,
          "waiting step has issued nothing while its producer has not started");
    // The memory refuses AW, W and grants at random and answers B up to
    // MaxBLat cycles late, so a limb can take over 200 cycles. Each limb is
    // given the watchdog budget, and the step must then hold at it.
    for (int i = 0; i < 3; i++) begin
      prod_count[28] = i + 1;
      t0 = cycle;
      while (limbs_seen[28] != i + 1 && cycle - t0 < WdogBudget) @(posedge clk);
      check(limbs_seen[28] == i + 1, $sformatf(
            "waiting step follows its producer to limb %0d within %0d cycles", i, WdogBudget));
      repeat (200) @(posedge clk);
      check(limbs_seen[28] == i + 1, $sformatf("waiting step holds at limb %0d", i));
    end
    wait_idle(28);
    compare_mem(ew, "waiting step after its producer");
    prod_count[28] = 64;
  endtask

  // five jobs storing at once, four of them waiting on producers
  task automatic t_five_jobs();
    tb_step_t        s [5];
    bit [511:0]      e [5][longint unsigned];
    longint unsigned t0;
    int              waiting_aw = 0;
    aw_log.delete();
    for (int k = 0; k < 5; k++) begin
      s[k] = default_step(2 + k);
      s[k].limbs = 2;
      s[k].page  = 300 + 8 * k;
      if (k < 4) begin
        s[k].has_prod  = 1;
        s[k].producer  = 1;
        prod_count[2 + k] = 0;
      end
      expect_step(s[k], e[k]);
      limbs_seen[2 + k] = 0;
    end
    for (int k = 0; k < 4; k++) send_step(s[k]);
    t0 = cycle;
    send_step(s[4]);
    wait_idle(6);
    $display("ready step beside four waiting steps: done %0d cycles after the first was sent",
             cycle - t0);
    check(limbs_seen[6] == 2, "fifth job completes while four wait on producers");
    compare_mem(e[4], "fifth job beside four waiting steps");
    for (int k = 0; k < 4; k++) waiting_aw += aws_in(s[k]);
    check(waiting_aw == 0, "no waiting step issued a burst");
    for (int k = 0; k < 4; k++) prod_count[2 + k] = 64;
    for (int k = 0; k < 4; k++) begin
      wait_idle(2 + k);
      check(limbs_seen[2 + k] == 2, $sformatf("waiting job %0d completes", 2 + k));
      compare_mem(e[k], $sformatf("waiting job %0d", 2 + k));
    end
  endtask

  // Four jobs store at once while one group is held back for most cycles,
  // so every port offers a beat in it. Each group takes its oldest offer.
  task automatic t_oldest_first();
    tb_step_t    s [4];
    bit [511:0]  e [4][longint unsigned];
    int unsigned seen;
    int unsigned bad;
    for (int k = 0; k < 4; k++) begin
      s[k] = default_step(2 + k);
      s[k].limbs = 2;
      s[k].page  = 340 + 8 * k;
      expect_step(s[k], e[k]);
      limbs_seen[2 + k] = 0;
    end
    held_group = 5;
    seen       = order_seen;
    bad        = order_bad;
    for (int k = 0; k < 4; k++) send_step(s[k]);
    for (int k = 0; k < 4; k++) begin
      wait_idle(2 + k);
      check(limbs_seen[2 + k] == 2, $sformatf("oldest first: job %0d completes", 2 + k));
      compare_mem(e[k], $sformatf("oldest first: job %0d", 2 + k));
    end
    held_group = -1;
    $display("oldest first: %0d takes beside another port's offer", order_seen - seen);
    check(order_seen - seen > 100, "oldest first: ports offer in one group together");
    check(order_bad == bad, $sformatf("oldest first: %0d offers taken before an older one",
                                      order_bad - bad));
  endtask

  // two steps of one job run at once; a third waits for room
  task automatic t_two_steps();
    tb_step_t   s [3];
    bit [511:0] e [3][longint unsigned];
    bit         refused = 0;
    for (int k = 0; k < 3; k++) begin
      s[k] = default_step(9);
      s[k].step     = 2 + k;
      s[k].limbs    = 3;
      s[k].page     = 400 + 16 * k;
      s[k].mem_base = s[k].wbase + (longint'(k) << 20);
      expect_step(s[k], e[k]);
    end
    limbs_seen[9]  = 0;
    starts_seen[9] = 0;
    send_step(s[0]);
    send_step(s[1]);
    repeat (2) @(posedge clk);
    check(!room[9], "a job with two steps has no room");
    @(negedge clk);
    step_cmd   = make_cmd(s[2]);
    step_valid = 1'b1;
    #1;
    while (!step_ready) begin
      refused = 1;
      check(busy[9] && !room[9], "third step waits only while the job holds two steps");
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 step_valid = 1'b0;
    check(refused, "third step of a job waits for room");
    wait_idle(9);
    check(starts_seen[9] == 3, "three start reports");
    check(limbs_seen[9] == 9, $sformatf("three steps of one job report %0d of 9 limbs",
                                        limbs_seen[9]));
    for (int k = 0; k < 3; k++) compare_mem(e[k], $sformatf("step %0d of one job", k));
    check(room[9], "room again once the steps are done");
  endtask

  // The first attempt's writes are held back at the memory and land late.
  // Both steps of the retry write the same limbs, and none of their bursts
  // may be presented before the held responses return.
  task automatic t_retry_fence();
    tb_step_t        s1;
    tb_step_t        s2 [2];
    tb_step_t        so;
    bit [511:0]      eo[longint unsigned];
    bit [511:0]      e1[longint unsigned];
    bit [511:0]      e2[longint unsigned];
    int              n_aw;
    int              want;
    longint unsigned released;
    int              early = 0;
    s1 = default_step(15);
    s1.limbs = 2;
    s1.page  = 440;
    expect_step(s1, e1);
    for (int k = 0; k < 2; k++) begin
      s2[k] = s1;
      s2[k].attempt = 2;
      s2[k].step    = 2 + k;
      s2[k].page    = 460;
    end
    expect_step(s2[0], e2);
    aw_log.delete();
    events.delete();
    limbs_seen[15] = 0;
    b_hold_lo = s1.wbase;
    b_hold_hi = s1.wbase + (longint'(s1.wlen_kib) << 10);
    b_hold    = 1;
    w_beats   = 0;
    want      = s1.limbs * ((1 << s1.log_n) / 16 + 1);
    send_step(s1);
    while (w_beats < want) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_mask[15] <= 1'b1;
    repeat (30) @(posedge clk);
    abort_mask[15] <= 1'b0;
    repeat (5) @(posedge clk);
    check(busy[15], "held responses keep the job busy");
    n_aw = aw_log.size();
    send_step(s2[0]);
    send_step(s2[1]);
    // another job's step is not held up by the fenced retry
    so = default_step(27);
    so.page = 470;
    expect_step(so, eo);
    limbs_seen[27] = 0;
    send_step(so);
    wait_idle(27);
    check(b_hold && limbs_seen[27] == 2, "another job completes while the retry is fenced");
    compare_mem(eo, "another job beside a fenced retry");
    repeat (200) @(posedge clk);
    check(aws_in(s1) == n_aw, $sformatf(
          "retry presents no AW while the first attempt's writes are outstanding (%0d)",
          aws_in(s1) - n_aw));
    released = cycle;
    b_hold   = 0;
    wait_idle(15);
    for (int k = n_aw; k < aw_log.size(); k++) begin
      if (in_window(s1, aw_log[k].addr) && aw_log[k].at <= released) early++;
    end
    check(early == 0, "retry bursts follow the release of the held responses");
    check(limbs_seen[15] == 4, $sformatf("both retry steps report their limbs (%0d of 4)",
                                         limbs_seen[15]));
    check(events.size() == 0, "fenced retry raises no event");
    compare_mem(e2, "memory holds the retry's data");
    b_hold_lo = 0;
    b_hold_hi = 0;
  endtask

  // abort of a job with two steps active while other jobs complete
  task automatic t_abort_many();
    tb_step_t        sa [2];
    tb_step_t        so [2];
    bit [511:0]      eo [2][longint unsigned];
    longint unsigned t0;
    int              late_aw = 0;
    for (int k = 0; k < 2; k++) begin
      sa[k] = default_step(17);
      sa[k].step     = 2 + k;
      sa[k].limbs    = 4;
      sa[k].page     = 480 + 16 * k;
      sa[k].mem_base = sa[k].wbase + (longint'(k) << 20);
      so[k] = default_step(23 + 7 * k);
      so[k].limbs = 3;
      so[k].page  = 520 + 16 * k;
      expect_step(so[k], eo[k]);
      limbs_seen[23 + 7 * k] = 0;
    end
    aw_log.delete();
    events.delete();
    limbs_seen[17] = 0;
    late_strb      = 0;
    send_step(sa[0]);
    send_step(so[0]);
    send_step(sa[1]);
    send_step(so[1]);
    while (aws_in(sa[0]) + aws_in(sa[1]) < 24) @(posedge clk);
    t0 = cycle;
    abort_mask[17] <= 1'b1;
    late_lo   = sa[0].wbase;
    late_hi   = sa[0].wbase + (longint'(sa[0].wlen_kib) << 10);
    late_from = t0 + 64;
    wait_idle(17);
    foreach (aw_log[k]) if (in_window(sa[0], aw_log[k].addr) && aw_log[k].at > t0 + 64) late_aw++;
    check(late_aw == 0, $sformatf("aborted job: no AW 64 cycles after the abort (%0d)", late_aw));
    check(limbs_seen[17] < 8, "aborted job does not finish");
    check(events.size() == 0, "an abort from outside raises no store event");
    abort_mask[17] <= 1'b0;
    for (int k = 0; k < 2; k++) begin
      wait_idle(23 + 7 * k);
      check(limbs_seen[23 + 7 * k] == 3, $sformatf("job %0d completes beside the abort", 23 + 7 * k));
      compare_mem(eo[k], $sformatf("job %0d beside the abort", 23 + 7 * k));
    end
    check(late_strb == 0, $sformatf("aborted job: no strobed W beat 64 cycles after the abort (%0d)",
                                    late_strb));
    late_from = 64'hffff_ffff_ffff_ffff;
  endtask

  // reset with writes of several steps outstanding
  task automatic t_reset_many();
    tb_step_t s [4];
    for (int k = 0; k < 4; k++) begin
      s[k] = default_step(10 + (k / 2));
      s[k].step     = 2 + k;
      s[k].limbs    = 3;
      s[k].page     = 540 + 16 * k;
      s[k].mem_base = s[k].wbase + (longint'(k) << 20);
    end
    s[3].has_prod = 1;
    s[3].producer = 1;
    prod_count[11] = 1;
    b_lat = 150;
    for (int k = 0; k < 4; k++) send_step(s[k]);
    repeat (250) @(posedge clk);
    check(busy[10] && busy[11], "several steps in flight before the reset");
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check(aw_valid == '0 && w_valid == '0 && b_ready == '0 && busy == '0 && !step_ready,
          "reset with several steps clears the ports and every job");
    #1 rst_n = 1'b1;
    b_lat = MaxBLat;
    prod_count[11] = 64;
    repeat (2) @(posedge clk);
    check(room == '1, "every job has room after the reset");
    s[0].page = 600;
    run_good(s[0], "step after a reset with several steps outstanding");
    s[1].page = 620;
    s[1].job  = 11;
    run_good(s[1], "second step after a reset with several steps outstanding");
  endtask

  // eight jobs with two waiting steps each fill every record, so a step of
  // a ninth job waits for one to free
  task automatic t_all_records();
    tb_step_t   s [16];
    tb_step_t   so;
    bit [511:0] e [16][longint unsigned];
    bit [511:0] eo[longint unsigned];
    int         refused = 0;
    for (int k = 0; k < 16; k++) begin
      s[k] = default_step(18 + k / 2);
      s[k].step     = 2 + k % 2;
      s[k].limbs    = 2;
      s[k].page     = 640 + 8 * k;
      s[k].mem_base = s[k].wbase + (longint'(k % 2) << 20);
      s[k].has_prod = 1;
      s[k].producer = 1;
      expect_step(s[k], e[k]);
    end
    so = default_step(26);
    so.page = 780;
    expect_step(so, eo);
    for (int j = 18; j <= 26; j++) begin
      prod_count[j] = 0;
      limbs_seen[j] = 0;
    end
    for (int k = 0; k < 16; k++) send_step(s[k]);
    @(negedge clk);
    step_cmd   = make_cmd(so);
    step_valid = 1'b1;
    #1;
    repeat (40) begin
      if (!step_ready) refused++;
      @(negedge clk);
      #1;
    end
    check(refused == 40, $sformatf("a ninth job waits while sixteen steps are held (%0d of 40)",
                                   refused));
    for (int j = 18; j < 26; j++) prod_count[j] = 64;
    while (!step_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 step_valid = 1'b0;
    for (int j = 18; j <= 26; j++) wait_idle(j);
    for (int j = 18; j < 26; j++) begin
      check(limbs_seen[j] == 4, $sformatf("job %0d of sixteen held steps reports %0d of 4 limbs",
                                          j, limbs_seen[j]));
    end
    check(limbs_seen[26] == 2, "step taken once a record frees reports every limb");
    for (int k = 0; k < 16; k++) compare_mem(e[k], $sformatf("held step %0d", k));
    compare_mem(eo, "step taken once a record frees");
    prod_count[26] = 64;
  endtask

  // heavy backpressure and a slow scratchpad
  task automatic t_heavy_backpressure();
    tb_step_t s;
    aw_pct    = 30;
    w_pct     = 35;
    grant_pct = 40;
    b_lat     = 200;
    s = default_step(22);
    s.limbs = 2;
    s.page  = 180;
    run_good(s, "heavy backpressure");
  endtask

  // ===========================================================================
  // Watchdog counts of STORE steps
  // ===========================================================================

  // Count of the integrity unit's rule for the jobs of a test: a started
  // step with limbs left counts in every cycle that is neither refused nor a
  // turn wait, and restarts at every limb. The plain count also takes the
  // turn waits, as the engine reported before turn waits were built.
  bit              wd_on = 0;
  int              wd_limbs [NumJobs];
  int              wd_count [NumJobs];
  int              wd_plain [NumJobs];
  int              wd_max [NumJobs];
  int              wd_plain_max [NumJobs];

  always @(posedge clk) begin
    if (wd_on && rst_n) begin
      for (int j = 0; j < NumJobs; j++) begin
        if (wd_limbs[j] == 0) continue;
        if (unit_prog.limb.valid && (unit_prog.limb.job == JobW'(j))) begin
          wd_count[j] = 0;
          wd_plain[j] = 0;
        end else if ((starts_seen[j] != 0) && (limbs_seen[j] < wd_limbs[j]) && !refused[j]) begin
          wd_plain[j]++;
          if (!turn_wait[j]) wd_count[j]++;
        end
        if (wd_count[j] > wd_max[j]) wd_max[j] = wd_count[j];
        if (wd_plain[j] > wd_plain_max[j]) wd_plain_max[j] = wd_plain[j];
      end
    end
  end

  task automatic wd_clear();
    for (int j = 0; j < NumJobs; j++) begin
      wd_limbs[j]     = 0;
      wd_count[j]     = 0;
      wd_plain[j]     = 0;
      wd_max[j]       = 0;
      wd_plain_max[j] = 0;
    end
  endtask

  function automatic tb_step_t rotation_step(input int k);
    tb_step_t s;
    s = default_step(k);
    s.log_n    = 13;
    s.limbs    = 3;
    s.mem_incr = 33;
    s.reg_incr = 32;
    s.slots    = 4;
    s.page     = 800 + 16 * k;
    return s;
  endfunction

  // Holds every grant for a number of cycles, once a group beat is presented,
  // with the cycles from block_from to block_to blocked. Counts the cycles of
  // the hold in which the job is reported waiting, in all and in the last 16.
  task automatic hold_grants(input int cycles, input int block_from, input int block_to,
                             input int job, output int seen, output int seen_last);
    seen      = 0;
    seen_last = 0;
    @(negedge clk);
    while (!spad_req.valid) @(negedge clk);
    grant_hold = 1;
    for (int i = 0; i < cycles; i++) begin
      spad_block = (i >= block_from) && (i < block_to);
      @(posedge clk);
      #1;
      if (refused == (NumJobs'(1) << job)) begin
        seen++;
        if (i >= cycles - 16) seen_last++;
      end
      @(negedge clk);
    end
    grant_hold = 0;
    spad_block = 1'b0;
  endtask

  // A beat refused by the scratchpad is reported for its job in every cycle
  // it waits within the bound.
  task automatic t_refused_report();
    tb_step_t   s;
    bit [511:0] e[longint unsigned];
    int         seen;
    int         seen_last;
    int         total = 0;
    s = default_step(12);
    s.limbs = 2;
    s.page  = 240;
    expect_step(s, e);
    limbs_seen[12] = 0;
    send_step(s);
    grant_pct = 100;
    repeat (6) begin
      repeat (4) @(posedge clk);
      hold_grants(WaitBound, 0, 0, 12, seen, seen_last);
      total += seen;
    end
    check(total == 6 * WaitBound, $sformatf("refused beats reported in %0d of %0d cycles",
                                             total, 6 * WaitBound));
    grant_pct = 80;
    wait_idle(12);
    check(limbs_seen[12] == 2, "step with refused beats reports every limb");
    compare_mem(e, "step with refused beats");
  endtask

  // Grants held for the bound, with blocked cycles among them, keep a job
  // reported as waiting in every cycle. Held past the bound, the report
  // stops, so that a scratchpad that never grants lets the watchdog run.
  task automatic t_refused_bound();
    tb_step_t   s;
    bit [511:0] e[longint unsigned];
    int         seen;
    int         seen_last;
    s = default_step(13);
    s.limbs = 2;
    s.page  = 250;
    expect_step(s, e);
    limbs_seen[13] = 0;
    wait_job       = 13;
    wait_wrong     = 0;
    wait_exact     = 1;
    send_step(s);
    grant_pct = 100;
    repeat (4) @(posedge clk);
    hold_grants(WaitBound + 3, 2, 5, 13, seen, seen_last);
    check(seen == WaitBound + 3, $sformatf(
          "wait within the bound, three cycles blocked: reported in %0d of %0d cycles", seen,
          WaitBound + 3));
    repeat (4) @(posedge clk);
    hold_grants(WaitBound + 2, WaitBound, WaitBound + 2, 13, seen, seen_last);
    check(seen == WaitBound + 2, $sformatf(
          "wait at the bound, two cycles blocked: reported in %0d of %0d cycles", seen,
          WaitBound + 2));
    repeat (4) @(posedge clk);
    hold_grants(80, 0, 0, 13, seen, seen_last);
    check(seen >= WaitBound, $sformatf("grants held for 80 cycles: reported in %0d cycles", seen));
    check(seen_last == 0, $sformatf(
          "grants held past the bound: reported in %0d of the last 16 cycles", seen_last));
    grant_pct = 80;
    wait_idle(13);
    wait_exact = 0;
    check(wait_wrong == 0, $sformatf("%0d cycles reported unlike the waits of the groups",
                                     wait_wrong));
    check(limbs_seen[13] == 2, "step held past the bound reports every limb");
    compare_mem(e, "step held past the bound");
  endtask

  // Eight ready STOREs are served limb by limb in rotation. A job waiting
  // its turn does not count while the others move data, so every count
  // stays within the budget that one job needs alone.
  task automatic t_turn_rotation();
    tb_step_t s [8];
    bit [511:0] e [8][longint unsigned];
    int         worst = 0;
    int         worst_plain = 0;
    wd_clear();
    for (int k = 0; k < 8; k++) begin
      s[k] = rotation_step(k);
      expect_step(s[k], e[k]);
      limbs_seen[k]  = 0;
      starts_seen[k] = 0;
      wd_limbs[k]    = s[k].limbs;
    end
    wd_on = 1;
    for (int k = 0; k < 8; k++) send_step(s[k]);
    for (int k = 0; k < 8; k++) wait_idle(k);
    wd_on = 0;
    for (int k = 0; k < 8; k++) begin
      check(limbs_seen[k] == 3, $sformatf("rotation: job %0d reports %0d of 3 limbs", k,
                                          limbs_seen[k]));
      compare_mem(e[k], $sformatf("rotation: job %0d", k));
      if (wd_max[k] > worst) worst = wd_max[k];
      if (wd_plain_max[k] > worst_plain) worst_plain = wd_plain_max[k];
    end
    $display("rotation of eight ready STOREs: longest count %0d, %0d with turn waits counted",
             worst, worst_plain);
    check(worst < WdogBudget, $sformatf("rotation: longest count %0d within the budget of %0d",
                                        worst, WdogBudget));
    check(worst_plain >= WdogBudget, $sformatf(
          "rotation: turn waits counted would pass the budget (%0d of %0d)", worst_plain,
          WdogBudget));
  endtask

  // W is held not ready while eight jobs have ready STOREs. While scratchpad
  // reads still go on, slowly, a turn wait is reported exactly in the cycles
  // with a read grant in the 17 cycles before. Once the data stops moving,
  // no turn wait is reported and every job's count passes the budget, as the
  // integrity unit would fault each of them.
  task automatic t_turn_stalled();
    tb_step_t        s [8];
    bit [511:0]      e [8][longint unsigned];
    longint unsigned t0;
    int              waits = 0;
    int              over = 0;
    wd_clear();
    for (int k = 0; k < 8; k++) begin
      s[k] = rotation_step(k);
      s[k].page = 800 + 16 * ((k + 4) % 8);
      expect_step(s[k], e[k]);
      limbs_seen[k]  = 0;
      starts_seen[k] = 0;
      wd_limbs[k]    = s[k].limbs;
    end
    wd_on     = 1;
    w_pct     = 0;
    grant_pct = 2;
    for (int k = 0; k < 8; k++) send_step(s[k]);
    repeat (40) @(posedge clk);
    turn_moving = 0;
    turn_wrong  = 0;
    turn_exact  = 1;
    repeat (300) @(posedge clk);
    turn_exact = 0;
    $display("reads only: %0d of 300 cycles with a grant in the window, %0d cycles wrong",
             turn_moving, turn_wrong);
    check(turn_moving > 100 && turn_moving < 300, $sformatf(
          "reads only: grants in the window in %0d of 300 cycles", turn_moving));
    check(turn_wrong == 0, $sformatf("reads only: turn waits follow the grants, %0d cycles wrong",
                                     turn_wrong));
    grant_pct = 80;
    repeat (200) @(posedge clk);
    t0 = cycle;
    while (cycle - t0 < 2 * WdogBudget) begin
      @(posedge clk);
      if (turn_wait != '0) waits++;
    end
    check(waits == 0, $sformatf("stalled engine: turn waits reported in %0d cycles", waits));
    for (int k = 0; k < 8; k++) begin
      if (limbs_seen[k] < 3) begin
        check(wd_count[k] >= WdogBudget, $sformatf(
              "stalled engine: waiting job %0d counts to %0d of the budget of %0d", k,
              wd_count[k], WdogBudget));
        over++;
      end
    end
    check(over >= 6, $sformatf("stalled engine: %0d jobs left waiting", over));
    w_pct = 80;
    for (int k = 0; k < 8; k++) wait_idle(k);
    wd_on = 0;
    for (int k = 0; k < 8; k++) begin
      check(limbs_seen[k] == 3, $sformatf("after the stall: job %0d reports %0d of 3 limbs", k,
                                          limbs_seen[k]));
      compare_mem(e[k], $sformatf("after the stall: job %0d", k));
    end
  endtask

  // The trailer B of a job's last limb never comes while other jobs store.
  // The limb is not reported, the job stays busy and reports no turn wait,
  // so its count runs on. After the abort the job stays busy until the
  // response is let through.
  task automatic t_b_never();
    tb_step_t        sj;
    tb_step_t        so [2];
    bit [511:0]      eo [2][longint unsigned];
    burst_t          bursts[$];
    int              fl;
    int              fc;
    longint unsigned t0;
    int              waits = 0;
    wd_clear();
    sj = rotation_step(3);
    sj.limbs = 2;
    model_step(sj, bursts, fl, fc);
    for (int k = 0; k < 2; k++) begin
      so[k] = rotation_step(5 + k);
      expect_step(so[k], eo[k]);
      limbs_seen[5 + k] = 0;
    end
    limbs_seen[3]  = 0;
    starts_seen[3] = 0;
    wd_limbs[3]    = sj.limbs;
    events.delete();
    b_hold_lo = bursts[bursts.size() - 1].addr;
    b_hold_hi = b_hold_lo + 64;
    b_hold    = 1;
    wd_on     = 1;
    send_step(sj);
    send_step(so[0]);
    send_step(so[1]);
    wait_idle(5);
    wait_idle(6);
    t0 = cycle;
    while (cycle - t0 < 2 * WdogBudget) begin
      @(posedge clk);
      if (turn_wait[3]) waits++;
    end
    check(limbs_seen[5] == 3 && limbs_seen[6] == 3, "other jobs complete beside a withheld B");
    for (int k = 0; k < 2; k++) compare_mem(eo[k], $sformatf("job %0d beside a withheld B", 5 + k));
    check(limbs_seen[3] == 1 && busy[3], "limb with a withheld B is not reported, job stays busy");
    check(waits == 0, "no turn wait while the job waits for its B");
    check(wd_count[3] >= WdogBudget, $sformatf("withheld B: count %0d passes the budget",
                                               wd_count[3]));
    abort_mask[3] <= 1'b1;
    repeat (200) @(posedge clk);
    check(busy[3], "aborted job stays busy while its B is outstanding");
    check(events.size() == 0, "a withheld B raises no store event");
    b_hold = 0;
    wait_idle(3);
    abort_mask[3] <= 1'b0;
    wd_on     = 0;
    b_hold_lo = 0;
    b_hold_hi = 0;
    repeat (4) @(posedge clk);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    rst_n      = 1'b0;
    step_valid = 1'b0;
    step_cmd   = '0;
    abort_mask = '0;
    cpl_req    = '0;
    for (int j = 0; j < NumJobs; j++) begin
      prod_count[j]   = 64;
      limbs_seen[j]   = 0;
      starts_seen[j]  = 0;
      last_limb_at[j] = 0;
      event_at[j]     = 0;
      busy_fell_at[j] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if (selected("modifiers")) t_modifiers();
    if (selected("chain")) t_chain();
    if (selected("errors")) t_errors();
    if (selected("poison")) t_poison();
    if (selected("abort")) t_abort();
    if (selected("last_slverr")) t_last_slverr();
    if (selected("decerr")) t_decerr();
    if (selected("completion")) t_completion();
    if (selected("concurrent")) t_concurrent();
    if (selected("throughput")) t_throughput();
    if (selected("beside_ntt")) t_beside_ntt();
    if (selected("reset")) t_reset();
    if (selected("wait_beside")) t_wait_beside();
    if (selected("five_jobs")) t_five_jobs();
    if (selected("oldest_first")) t_oldest_first();
    if (selected("two_steps")) t_two_steps();
    if (selected("retry_fence")) t_retry_fence();
    if (selected("abort_many")) t_abort_many();
    if (selected("reset_many")) t_reset_many();
    if (selected("all_records")) t_all_records();
    if (selected("refused_report")) t_refused_report();
    if (selected("refused_bound")) t_refused_bound();
    if (selected("turn_rotation")) t_turn_rotation();
    if (selected("turn_stalled")) t_turn_stalled();
    if (selected("b_never")) t_b_never();
    if (selected("heavy_backpressure")) t_heavy_backpressure();
    end_tests();

    repeat (20) @(posedge clk);
    check(busy == '0, "idle at the end");
    check(order_bad == 0, $sformatf("%0d offers taken before an older offer of their group",
                                    order_bad));
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "store unit test failed");
    $finish;
  end

endmodule
