// =============================================================================
// fv_store_limbs.sv : store busy held while writes are outstanding
// =============================================================================

module fv_store_limbs
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  parameter int unsigned Cycles = 40000
) (
`ifdef FORMAL
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic      [    EntW-1:0] ent_sel_i,
  input st_alloc_t                alloc_i,
  input logic                     inc_valid_i,
  input logic      [    EntW-1:0] inc_ent_i,
  input st_close_t                close_i,
  input logic      [    JobW-1:0] query_job_i,
  input logic      [AttemptW-1:0] query_attempt_i,
  input st_bdone_t  [AxiPorts-1:0] bdone_i,
  input st_poison_t [AxiPorts-1:0] poison_i,
  input logic       [ NumJobs-1:0] abort_i
`endif
);

  localparam int unsigned OutW = LimbCntW;
  localparam int unsigned DoneW = $clog2(AxiPorts + 1);

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  logic                     clk_i;
  logic                     rst_ni;
  logic      [    EntW-1:0] ent_sel_i;
  st_alloc_t                alloc_i;
  logic                     inc_valid_i;
  logic      [    EntW-1:0] inc_ent_i;
  st_close_t                close_i;
  logic      [    JobW-1:0] query_job_i;
  logic      [AttemptW-1:0] query_attempt_i;
  st_bdone_t [AxiPorts-1:0] bdone_i;
  st_poison_t [AxiPorts-1:0] poison_i;
  logic      [ NumJobs-1:0] abort_i;
  int                       cycle;
  int                       busy_writes;
  int                       retired;

  // outstanding writes of every limb entry, and which entries take bursts
  int                       sim_out         [NumEnt];
  logic      [  NumEnt-1:0] sim_open;
  int                       pick;
  logic                     released;
  logic                     e_valid_q;

  // the tracked entry leaves the table
  always @(posedge clk_i) begin
    e_valid_q <= u_limbs.valid_q[ent_sel_i];
  end

  assign released = e_valid_q && !u_limbs.valid_q[ent_sel_i];
`endif

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                    free;
  logic      [   EntW-1:0] free_idx;
  logic                    older;
  logic      [NumJobs-1:0] busy;
  step_tag_t               limb;
  st_err_t   [2*AxiPorts-1:0] err;

  vz_store_limbs u_limbs (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_o         (free),
    .free_idx_o     (free_idx),
    .alloc_i        (alloc_i),
    .inc_valid_i    (inc_valid_i),
    .inc_ent_i      (inc_ent_i),
    .close_i        (close_i),
    .query_job_i    (query_job_i),
    .query_attempt_i(query_attempt_i),
    .older_o        (older),
    .bdone_i        (bdone_i),
    .poison_i       (poison_i),
    .abort_i        (abort_i),
    .attempt_i      ('0),
    .stale_o        (),
    .busy_o         (busy),
    .limb_o         (limb),
    .err_o          (err)
  );

  // ===========================================================================
  // Tracked limb entry
  // ===========================================================================

  // Writes of the tracked entry from their burst issue to their response.
  // The entry is open from its allocation to its close.
  logic [    EntW-1:0] ent_q;
  logic                e_alloc;
  logic                e_inc;
  logic                e_close;
  logic [   DoneW-1:0] e_done;
  logic                e_open_q;
  logic                e_alloc_q;
  logic [    JobW-1:0] e_job_q;
  logic [AttemptW-1:0] e_attempt_q;
  logic [    OutW-1:0] out_q;

  fv_store_entry u_entry (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ent_i       (ent_sel_i),
    .alloc_i     (alloc_i),
    .inc_valid_i (inc_valid_i),
    .inc_ent_i   (inc_ent_i),
    .close_i     (close_i),
    .bdone_i     (bdone_i),
    .alloc_o     (e_alloc),
    .inc_o       (e_inc),
    .close_o     (e_close),
    .done_o      (e_done),
    .open_o      (e_open_q),
    .job_o       (e_job_q),
    .attempt_o   (e_attempt_q),
    .out_o       (out_q)
  );

  always_ff @(posedge clk_i) begin
    ent_q <= ent_sel_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_alloc_q <= 1'b0;
    end else if (e_alloc) begin
      e_alloc_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Simulation stimulus
  // ===========================================================================

`ifndef FORMAL
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  // The issue stage opens limbs on free entries, issues bursts to open ones
  // and closes them. Responses return in any order on any port.
  initial begin
    rst_ni          = 1'b0;
    ent_sel_i       = EntW'(1);
    alloc_i         = '0;
    inc_valid_i     = 1'b0;
    inc_ent_i       = '0;
    close_i         = '0;
    query_job_i     = '0;
    query_attempt_i = '0;
    bdone_i         = '0;
    poison_i        = '0;
    abort_i         = '0;
    busy_writes     = 0;
    retired         = 0;
    sim_open        = '0;
    sim_out         = '{default: 0};
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni = (cycle >= 2) && ($urandom_range(9999) != 0);
      if (!rst_ni) begin
        sim_open = '0;
        sim_out  = '{default: 0};
      end

      alloc_i = '0;
      if (rst_ni && free && ($urandom_range(99) < 30)) begin
        alloc_i.valid      = 1'b1;
        alloc_i.ent        = free_idx;
        alloc_i.job        = JobW'($urandom_range(3));
        alloc_i.attempt    = AttemptW'($urandom);
        alloc_i.step       = StepW'($urandom);
        alloc_i.limb       = LimbW'($urandom);
        alloc_i.link       = ($urandom_range(1) == 0);
        alloc_i.prev       = EntW'($urandom);
        sim_open[free_idx] = 1'b1;
      end

      inc_valid_i = 1'b0;
      if (sim_open != '0 && ($urandom_range(99) < 50)) begin
        do begin
          pick = $urandom_range(NumEnt - 1);
        end while (!sim_open[pick]);
        inc_valid_i = 1'b1;
        inc_ent_i   = EntW'(pick);
      end

      // a limb is never closed in the cycle it is opened
      close_i = '0;
      pick = $urandom_range(NumEnt - 1);
      if (sim_open[pick] && !(alloc_i.valid && alloc_i.ent == EntW'(pick)) && ($urandom_range(
          99
        ) < 25)) begin
        close_i.valid = 1'b1;
        close_i.ent   = EntW'(pick);
        close_i.err   = ($urandom_range(19) == 0);
      end

      for (int p = 0; p < AxiPorts; p++) begin
        bdone_i[p] = '0;
        pick = $urandom_range(NumEnt - 1);
        if (sim_out[pick] > 0 && ($urandom_range(99) < 50)) begin
          bdone_i[p].valid = 1'b1;
          bdone_i[p].kind  = ($urandom_range(1) == 0) ? KindData : KindTrailer;
          bdone_i[p].ent   = EntW'(pick);
          bdone_i[p].resp  = ($urandom_range(19) == 0) ? AxiRespSlvErr : AxiRespOkay;
          sim_out[pick]    = sim_out[pick] - 1;
        end
      end

      // completion record responses name a queue, not a limb entry
      if (!bdone_i[0].valid && ($urandom_range(9) == 0)) begin
        bdone_i[0].valid = 1'b1;
        bdone_i[0].kind  = KindCpl;
        bdone_i[0].ent   = EntW'($urandom);
      end

      for (int p = 0; p < AxiPorts; p++) begin
        poison_i[p] = '0;
        pick = $urandom_range(NumEnt - 1);
        if (u_limbs.valid_q[pick] && ($urandom_range(99) < 3)) begin
          poison_i[p].valid = 1'b1;
          poison_i[p].ent   = EntW'(pick);
        end
      end

      if ($urandom_range(49) == 0) begin
        abort_i[$urandom_range(3)] ^= 1'b1;
      end

      if (inc_valid_i) begin
        sim_out[inc_ent_i] = sim_out[inc_ent_i] + 1;
      end
      if (close_i.valid) begin
        sim_open[close_i.ent] = 1'b0;
      end
    end
    if (busy_writes == 0 || retired == 0) begin
      $fatal(1, "fv_store_limbs: no outstanding write or no release of the tracked entry");
    end
    $display("fv_store_limbs: %0d cycles, %0d cycles with writes outstanding, %0d releases",
             Cycles, busy_writes, retired);
    $finish;
  end

  always @(posedge clk_i) begin
    if (rst_ni && (out_q != '0)) begin
      busy_writes <= busy_writes + 1;
    end
    if (rst_ni && released) begin
      retired <= retired + 1;
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // verilog_format: off
`ifdef FORMAL
  // every trace starts in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      f_start_reset: assume (!rst_ni);
    end
  end

  // Issue stage and ports, for the tracked entry: allocation only of the
  // free entry offered, bursts only while the limb is open, one close, and
  // responses only for issued bursts. A limb has at most 257 bursts, so the
  // count stays far from its 9-bit limit.
  f_ent_fixed: assume property (@(posedge clk_i) start_q || (ent_sel_i == ent_q));
  f_alloc_free: assume property (@(posedge clk_i)
    !rst_ni || !alloc_i.valid || (free && (alloc_i.ent == free_idx)));
  f_inc_open: assume property (@(posedge clk_i) !rst_ni || !e_inc || e_open_q || e_alloc);
  f_inc_limit: assume property (@(posedge clk_i) !rst_ni || !e_inc || (out_q < OutW'(300)));
  f_close_open: assume property (@(posedge clk_i) !rst_ni || !e_close || (e_open_q && !e_alloc));
  f_alloc_closed: assume property (@(posedge clk_i) !rst_ni || !e_alloc || !e_open_q);
  f_done_issued: assume property (@(posedge clk_i) !rst_ni || (OutW'(e_done) <= out_q));

  f_busy: assert property (@(posedge clk_i) !rst_ni || (out_q == '0) || busy[e_job_q]);

  // the unit's own count and entry, stated for induction
  f_count: assert property (@(posedge clk_i) !rst_ni || (u_limbs.count_q[ent_sel_i] == out_q));
  f_entry: assert property (@(posedge clk_i)
    !rst_ni || (out_q == '0 && !e_open_q) ||
    (u_limbs.valid_q[ent_sel_i] && (u_limbs.job_q[ent_sel_i] == e_job_q)));
  f_open: assert property (@(posedge clk_i) !rst_ni || !e_open_q || !u_limbs.closed_q[ent_sel_i]);

  c_release: cover property (@(posedge clk_i)
    rst_ni && e_alloc_q && !e_open_q && (out_q == '0) && !busy[e_job_q] && !start_q);
  c_many: cover property (@(posedge clk_i) rst_ni && (out_q == OutW'(3)) && !e_open_q);
`else
  a_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_q != '0 |-> busy[e_job_q]);

  a_count: assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_limbs.count_q[ent_sel_i] == out_q);
`endif
  // verilog_format: on

endmodule
