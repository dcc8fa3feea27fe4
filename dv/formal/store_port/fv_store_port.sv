// =============================================================================
// fv_store_port.sv : write manager fence after an abort
// =============================================================================

module fv_store_port
  import vz_pkg::*;
  import vz_store_pkg::*;
#(
  parameter int unsigned Cycles = 40000
) (
`ifdef FORMAL
  input logic                                    clk_i,
  input logic                                    rst_ni,
  input logic     [   NumJobs-1:0]               mask_i,
  input logic     [      JobW-1:0]               job_sel_i,
  input logic                                    push_i,
  input st_push_t                                push_data_i,
  input logic                                    aw_ready_i,
  input logic                                    w_ready_i,
  input axi_b_t                                  b_i,
  input logic                                    b_valid_i,
  input logic     [SpadGroups-1:0]               rd_take_i,
  input logic     [SpadGroups-1:0]               land_valid_i,
  input st_slot_t [SpadGroups-1:0]               land_slot_i,
  input logic     [SpadGroups-1:0][AxiDataW-1:0] land_data_i,
  input logic     [SpadGroups-1:0]               land_poison_i,
  input st_trl_t  [    NumAcc-1:0]               trl_i,
  input logic     [  AxiDataW-1:0]               cpl_data_i
`endif
);

  // bursts between their push and their last W beat
  localparam int unsigned TrackDepth = 8;
  localparam int unsigned TrackPtrW = $clog2(TrackDepth);
  localparam int unsigned BeatCntW = $clog2(BurstBeats);

  // ===========================================================================
  // Simulation inputs
  // ===========================================================================

`ifndef FORMAL
  logic                                    clk_i;
  logic                                    rst_ni;
  logic     [   NumJobs-1:0]               mask_i;
  logic     [      JobW-1:0]               job_sel_i;
  logic                                    push_i;
  st_push_t                                push_data_i;
  logic                                    aw_ready_i;
  logic                                    w_ready_i;
  axi_b_t                                  b_i;
  logic                                    b_valid_i;
  logic     [SpadGroups-1:0]               rd_take_i;
  logic     [SpadGroups-1:0]               land_valid_i;
  st_slot_t [SpadGroups-1:0]               land_slot_i;
  logic     [SpadGroups-1:0][AxiDataW-1:0] land_data_i;
  logic     [SpadGroups-1:0]               land_poison_i;
  st_trl_t  [    NumAcc-1:0]               trl_i;
  logic     [  AxiDataW-1:0]               cpl_data_i;
  int                                      cycle;
  int                                      fenced_beats;
  int                                      late_aw;
  logic     [      JobW-1:0]               job;
  int                                      pick;
`endif

  // ===========================================================================
  // Mask register, as in the store engine
  // ===========================================================================

  logic [NumJobs-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= mask_i;
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic                 ready;
  axi_ax_t              aw;
  logic                 aw_valid;
  axi_w_t               w;
  logic                 w_valid;
  logic                 b_ready;
  st_bdone_t            bdone;
  logic      [SpadGroups-1:0] rd_valid;
  st_rdreq_t [SpadGroups-1:0] rd_req;
  st_sum_t              sum;
  st_poison_t           poison;
  logic                 trl_take;
  logic      [AccW-1:0] trl_acc;
  logic                 cpl_take;

  vz_store_port u_port (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ready_o     (ready),
    .push_i      (push_i),
    .push_data_i (push_data_i),
    .aw_o        (aw),
    .aw_valid_o  (aw_valid),
    .aw_ready_i  (aw_ready_i),
    .w_o         (w),
    .w_valid_o   (w_valid),
    .w_ready_i   (w_ready_i),
    .b_i         (b_i),
    .b_valid_i   (b_valid_i),
    .b_ready_o   (b_ready),
    .bdone_o     (bdone),
    .rd_valid_o   (rd_valid),
    .rd_req_o     (rd_req),
    .rd_take_i    (rd_take_i),
    .land_valid_i (land_valid_i),
    .land_slot_i  (land_slot_i),
    .land_data_i  (land_data_i),
    .land_poison_i(land_poison_i),
    .sum_o        (sum),
    .poison_o     (poison),
    .trl_i       (trl_i),
    .trl_take_o  (trl_take),
    .trl_acc_o   (trl_acc),
    .cpl_data_i  (cpl_data_i),
    .cpl_take_o  (cpl_take),
    .abort_i     (abort_q)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  // beats asked for and not yet returned, by group, buffer half and row
  logic [SpadGroups-1:0][3:0] pending_q;
  // AXI IDs with an accepted AW and no B yet
  logic [NumTrk-1:0] id_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      id_out_q  <= '0;
    end else begin
      for (int g = 0; g < SpadGroups; g++) begin
        if (land_valid_i[g]) begin
          pending_q[g][land_slot_i[g]] <= 1'b0;
        end
        if (rd_take_i[g]) begin
          pending_q[g][rd_req[g].slot] <= 1'b1;
        end
      end
      if (b_valid_i && b_ready) begin
        id_out_q[b_i.id] <= 1'b0;
      end
      if (aw_valid && aw_ready_i) begin
        id_out_q[aw.id] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Tracked job
  // ===========================================================================

  logic [JobW-1:0] job_q;
  logic            push_job;
  logic            mask_on;
  logic [     1:0] mask_age_q;

  always_ff @(posedge clk_i) begin
    job_q <= job_sel_i;
  end

  assign push_job = push_i && (push_data_i.job == job_sel_i) && (push_data_i.kind != KindCpl);
  assign mask_on  = mask_i[job_sel_i];

  // cycles the mask has already been high before this one, saturating at 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_age_q <= '0;
    end else if (!mask_on) begin
      mask_age_q <= '0;
    end else if (mask_age_q != 2'd3) begin
      mask_age_q <= mask_age_q + 1'b1;
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  // The one AW register of the port takes the pushed burst's job. An AW is
  // new in its first cycle, not while it waits for AWREADY.
  logic aw_job_q;
  logic aw_wait_q;
  logic aw_new;
  logic aw_new_job;
  logic [1:0] aw_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_job_q   <= 1'b0;
      aw_wait_q  <= 1'b0;
      aw_count_q <= '0;
    end else begin
      aw_wait_q <= aw_valid && !aw_ready_i;
      if (push_i) begin
        aw_job_q <= push_job;
      end
      if (!mask_on) begin
        aw_count_q <= '0;
      end else if (aw_new_job && (aw_count_q != 2'd3)) begin
        aw_count_q <= aw_count_q + 1'b1;
      end
    end
  end

  assign aw_new     = aw_valid && !aw_wait_q;
  assign aw_new_job = aw_new && aw_job_q;

  // ===========================================================================
  // Write data channel
  // ===========================================================================

  // Bursts in push order, which is the W order of the port. Each entry keeps
  // whether it belongs to the tracked job and its beat count.
  logic [TrackDepth-1:0] trk_job_q;
  logic [TrackDepth-1:0] trk_long_q;
  logic [ TrackPtrW-1:0] trk_wr_q;
  logic [ TrackPtrW-1:0] trk_rd_q;
  logic [   TrackPtrW:0] trk_count_q;
  logic [  BeatCntW-1:0] beat_q;
  logic                  w_wait_q;
  logic                  w_new;
  logic                  w_fire;
  logic                  head_job;
  logic                  head_last;
  logic [           1:0] w_count_q;
  logic                  w_live;
  logic                  w_late;
  logic                  label_job;
  logic                  head_job_q;
  logic                  w_live_q;

  assign w_fire    = w_valid && w_ready_i;
  assign w_new     = w_valid && !w_wait_q;
  assign head_job  = trk_job_q[trk_rd_q];
  assign head_last = trk_long_q[trk_rd_q] ? (beat_q == BeatCntW'(BurstBeats - 1)) : 1'b1;
  assign w_live    = (w.strb != '0);

  // The port labels each W beat with its burst's job and kind. The fence
  // acts on the label, and the harness checks the label against its own
  // record of the burst.
  assign label_job = (u_port.w_job_q == job_sel_i) && (u_port.w_kind_q != KindCpl);

  // A beat first presented in the cycle the mask rises was loaded before it
  // and counts as already presented. Later ones are counted.
  assign w_late    = w_new && label_job && w_live && mask_on && (mask_age_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_job_q   <= '0;
      trk_long_q  <= '0;
      trk_wr_q    <= '0;
      trk_rd_q    <= '0;
      trk_count_q <= '0;
      beat_q      <= '0;
      w_wait_q    <= 1'b0;
      w_count_q   <= '0;
      head_job_q  <= 1'b0;
      w_live_q    <= 1'b0;
    end else begin
      w_wait_q <= w_valid && !w_ready_i;
      if (push_i) begin
        trk_job_q[trk_wr_q]  <= push_job;
        trk_long_q[trk_wr_q] <= (push_data_i.kind == KindData);
        trk_wr_q             <= trk_wr_q + 1'b1;
      end
      if (w_fire) begin
        if (head_last) begin
          trk_rd_q <= trk_rd_q + 1'b1;
          beat_q   <= '0;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
      trk_count_q <= trk_count_q + (TrackPtrW + 1)'(push_i) - (TrackPtrW + 1)'(w_fire && head_last);
      head_job_q <= head_job;
      w_live_q <= w_live;
      if (!mask_on) begin
        w_count_q <= '0;
      end else if (w_late && (w_count_q != 2'd3)) begin
        w_count_q <= w_count_q + 1'b1;
      end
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

  // Bursts of the tracked job and one other, masks held for long stretches,
  // group data and write responses returned in random order and delay.
  initial begin
    rst_ni       = 1'b0;
    mask_i       = '0;
    job_sel_i    = JobW'(5);
    push_i       = 1'b0;
    push_data_i  = '0;
    aw_ready_i   = 1'b0;
    w_ready_i    = 1'b0;
    b_i          = '0;
    b_valid_i    = 1'b0;
    rd_take_i    = '0;
    land_valid_i = '0;
    land_slot_i  = '0;
    land_data_i  = '0;
    land_poison_i = '0;
    trl_i        = '0;
    cpl_data_i   = '0;
    fenced_beats = 0;
    late_aw      = 0;
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      rst_ni = (cycle >= 2) && ($urandom_range(4999) != 0);

      if ($urandom_range(39) == 0) begin
        mask_i[job_sel_i] = !mask_i[job_sel_i];
      end
      if ($urandom_range(39) == 0) begin
        mask_i[6] = !mask_i[6];
      end

      // the issue stage never pushes a burst of a job it sees aborted
      job              = ($urandom_range(1) == 0) ? job_sel_i : JobW'(6);
      push_i           = rst_ni && ready && ($urandom_range(99) < 40);
      push_data_i      = '0;
      push_data_i.kind = wr_kind_e'($urandom_range(2));
      push_data_i.job  = job;
      push_data_i.ent  = EntW'($urandom);
      push_data_i.acc  = AccW'($urandom);
      push_data_i.addr = {AxiAddrW'($urandom) << 10};
      push_data_i.row  = SpadRowW'($urandom);
      if (push_data_i.kind != KindCpl && abort_q[job]) begin
        push_i = 1'b0;
      end

      aw_ready_i  = ($urandom_range(99) < 50);
      w_ready_i   = ($urandom_range(99) < 70);
      for (int g = 0; g < SpadGroups; g++) begin
        rd_take_i[g]    = rd_valid[g] && ($urandom_range(99) < 60);
        land_valid_i[g] = 1'b0;
        if (pending_q[g] != '0 && $urandom_range(99) < 50) begin
          do begin
            pick = $urandom_range(3);
          end while (!pending_q[g][pick]);
          land_valid_i[g]  = 1'b1;
          land_slot_i[g]   = st_slot_t'(pick);
          land_data_i[g]   = AxiDataW'({$urandom, $urandom});
          land_poison_i[g] = ($urandom_range(19) == 0);
        end
      end

      for (int a = 0; a < NumAcc; a++) begin
        trl_i[a].valid = ($urandom_range(99) < 60);
      end
      cpl_data_i = AxiDataW'({$urandom, $urandom});

      b_valid_i  = 1'b0;
      if (id_out_q != '0 && $urandom_range(99) < 40) begin
        do begin
          pick = $urandom_range(NumTrk - 1);
        end while (!id_out_q[pick]);
        b_valid_i = 1'b1;
        b_i.id    = AxiIdW'(pick);
        b_i.resp  = ($urandom_range(19) == 0) ? AxiRespSlvErr : AxiRespOkay;
      end
    end
    if (fenced_beats == 0 || late_aw == 0) begin
      $fatal(1, "fv_store_port: no fenced beat or no AW after an abort seen");
    end
    $display("fv_store_port: %0d cycles, %0d fenced W beats, %0d AW after a mask rise", Cycles,
             fenced_beats, late_aw);
    $finish;
  end

  always @(posedge clk_i) begin
    if (rst_ni && w_new && label_job && (mask_age_q >= 2'd2)) begin
      fenced_beats <= fenced_beats + 1;
    end
    if (rst_ni && aw_new_job && mask_on) begin
      late_aw <= late_aw + 1;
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

  // issue stage: pushes only into a ready port, a legal kind, and none for
  // a job that it sees aborted
  f_job_fixed: assume property (@(posedge clk_i) start_q || (job_sel_i == job_q));
  f_push_ready: assume property (@(posedge clk_i) !rst_ni || !push_i || ready);
  f_push_kind: assume property (@(posedge clk_i)
    !rst_ni || !push_i || (push_data_i.kind != wr_kind_e'(3)));
  f_push_fenced: assume property (@(posedge clk_i) !rst_ni || !push_job || !abort_q[job_sel_i]);

  // read scheduler: takes only offered beats, returns only beats asked for
  logic [SpadGroups-1:0] land_asked;

  always_comb begin
    for (int g = 0; g < SpadGroups; g++) begin
      land_asked[g] = !land_valid_i[g] || pending_q[g][land_slot_i[g]];
    end
  end

  f_take_valid: assume property (@(posedge clk_i) !rst_ni || ((rd_take_i & ~rd_valid) == '0));
  f_group_asked: assume property (@(posedge clk_i) !rst_ni || (land_asked == '1));

  // Write responses are left free. They only release trackers, so any
  // order, and even a response to an ID not in use, is covered.

`ifdef FV_FENCE
  f_aw_once: assert property (@(posedge clk_i)
    !rst_ni || !mask_on || !aw_new_job || (aw_count_q == '0));
  f_aw_fenced: assert property (@(posedge clk_i) !rst_ni || !aw_new_job || (mask_age_q < 2'd2));
  f_w_once: assert property (@(posedge clk_i) !rst_ni || !w_late || (w_count_q == '0));
  f_w_fenced: assert property (@(posedge clk_i)
    !rst_ni || !(w_new && label_job) || (mask_age_q < 2'd2) || !w_live);
`endif
`ifdef FV_TRACK
  f_w_label: assert property (@(posedge clk_i)
    !rst_ni || !w_valid || ((trk_count_q != '0) && (label_job == head_job)));
  f_w_last: assert property (@(posedge clk_i) !rst_ni || !w_valid || (w.last == head_last));
  f_w_stable: assert property (@(posedge clk_i)
    !rst_ni || !w_wait_q || (w_valid && (head_job == head_job_q) && (w_live == w_live_q)));
`endif

  // reachable cases
  c_late_beat: cover property (@(posedge clk_i) rst_ni && w_late && (w_count_q == '0));
  c_fenced_beat: cover property (@(posedge clk_i)
    rst_ni && w_new && label_job && !w_live && (mask_age_q == 2'd3) && !head_last);
  c_late_aw: cover property (@(posedge clk_i) rst_ni && aw_new_job && (mask_age_q == 2'd1));
`else
  a_push_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> ready);

  a_push_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_job |-> !abort_q[job_sel_i]);

  a_aw_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_on && aw_new_job |-> aw_count_q == '0);

  a_aw_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_on [*3] |-> !aw_new_job);

  a_w_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_late |-> w_count_q == '0);

  a_w_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mask_on [*3] ##0 (w_new && label_job) |-> !w_live);

  a_w_label: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid |-> trk_count_q != '0 && label_job == head_job);

  a_w_last: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid |-> w.last == head_last);

  a_w_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid && !w_ready_i |=> w_valid && $stable(w));
`endif
  // verilog_format: on

endmodule
