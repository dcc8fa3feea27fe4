// =============================================================================
// vz_store_port.sv : one AXI write manager with trackers and row buffers
// =============================================================================

module vz_store_port
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // bursts from the issue stage
  output logic                                 ready_o,
  input  logic                                 push_i,
  input  st_push_t                             push_data_i,

  // AXI write channels
  output axi_ax_t                              aw_o,
  output logic                                 aw_valid_o,
  input  logic                                 aw_ready_i,
  output axi_w_t                               w_o,
  output logic                                 w_valid_o,
  input  logic                                 w_ready_i,
  input  axi_b_t                               b_i,
  input  logic                                 b_valid_i,
  output logic                                 b_ready_o,

  // write responses after the tracker lookup
  output st_bdone_t                            bdone_o,

  // beat reads, one offer per group of 16 banks
  output logic      [SpadGroups-1:0]                rd_valid_o,
  output st_rdreq_t [SpadGroups-1:0]                rd_req_o,
  input  logic      [SpadGroups-1:0]                rd_take_i,

  // beats read, by group
  input  logic      [SpadGroups-1:0]                land_valid_i,
  input  st_slot_t  [SpadGroups-1:0]                land_slot_i,
  input  logic      [SpadGroups-1:0][AxiDataW-1:0]  land_data_i,
  input  logic      [SpadGroups-1:0]                land_poison_i,

  // data beats sent, for the checksum and the poison report
  output st_sum_t                              sum_o,
  output st_poison_t                           poison_o,

  // job data beat taken on W
  output logic                                 w_moved_o,
  output logic [JobW-1:0]                      w_moved_job_o,

  // trailers and completion records
  input  st_trl_t [NumAcc-1:0]                 trl_i,
  output logic                                 trl_take_o,
  output logic [AccW-1:0]                      trl_acc_o,
  input  logic [AxiDataW-1:0]                  cpl_data_i,
  output logic                                 cpl_take_o,

  // fence
  input  logic [NumJobs-1:0]                   abort_i
);

  localparam int unsigned CmdCntW = CmdPtrW + 1;
  localparam int unsigned LaneDepth = 2 * 2;
  localparam int unsigned LaneAddrW = $clog2(LaneDepth);
  localparam int unsigned LaneDataW = AxiDataW + 1;
  localparam int unsigned TrkDataW = 2 + EntW + TrkAddrW;
  localparam int unsigned OutSlots = 2;

  typedef enum logic [1:0] {
    SrcLane    = 2'd0,
    SrcTrailer = 2'd1,
    SrcCpl     = 2'd2
  } src_e;

  typedef struct packed {
    wr_kind_e            kind;
    logic [EntW-1:0]     ent;
    logic [TrkAddrW-1:0] addr;
  } trk_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic                poison;
    logic [JobW-1:0]     job;
    wr_kind_e            kind;
    logic                last;
  } beat_t;

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Trackers
  // ===========================================================================

  logic [NumTrk-1:0] live_q;
  logic [TrkW-1:0]   free_idx;
  logic              free_any;
  logic              b_fire;
  logic              b_valid_q;
  logic [1:0]        b_resp_q;
  trk_t              trk_wr;
  logic [TrkDataW-1:0] trk_rd;
  trk_t              trk_out;

  always_comb begin
    free_idx = '0;
    free_any = 1'b0;
    for (int i = NumTrk - 1; i >= 0; i--) begin
      if (!live_q[i]) begin
        free_idx = TrkW'(i);
        free_any = 1'b1;
      end
    end
  end

  assign b_ready_o = run_q;
  assign b_fire    = b_valid_i && b_ready_o;
  assign trk_wr    = '{kind: push_data_i.kind, ent: push_data_i.ent,
                       addr: push_data_i.addr[AxiAddrW-1:6]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
    end else begin
      if (push_i) begin
        live_q[free_idx] <= 1'b1;
      end
      if (b_fire) begin
        live_q[b_i.id] <= 1'b0;
      end
      b_valid_q <= b_fire;
      b_resp_q  <= b_i.resp;
    end
  end

  vz_ram_1r1w #(
    .Depth (NumTrk),
    .Width (TrkDataW)
  ) u_trk_ram (
    .clk_i     (clk_i),
    .wr_en_i   (push_i),
    .wr_addr_i (free_idx),
    .wr_data_i (trk_wr),
    .rd_en_i   (b_fire),
    .rd_addr_i (b_i.id),
    .rd_data_o (trk_rd)
  );

  assign trk_out = trk_t'(trk_rd);
  assign bdone_o = '{valid: b_valid_q, kind: trk_out.kind, ent: trk_out.ent, resp: b_resp_q,
                     addr: {trk_out.addr, 6'b0}};

  // ===========================================================================
  // Address channel
  // ===========================================================================

  logic            aw_valid_q;
  axi_ax_t         aw_q;
  logic [JobW-1:0] aw_job_q;
  wr_kind_e        aw_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_job_q   <= '0;
      aw_kind_q  <= KindData;
    end else if (push_i) begin
      aw_valid_q <= 1'b1;
      aw_q       <= '{id: free_idx, addr: push_data_i.addr,
                      len: (push_data_i.kind == KindData) ? 8'(BurstBeats - 1) : 8'd0,
                      size: 3'($clog2(AxiStrbW)), burst: 2'b01};
      aw_job_q   <= push_data_i.job;
      aw_kind_q  <= push_data_i.kind;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign aw_o       = aw_q;
  assign aw_valid_o = aw_valid_q;

  // ===========================================================================
  // Burst queue
  // ===========================================================================

  // One queue in AW order with a read cursor ahead of the W cursor.
  st_push_t           cmd_q [CmdDepth];
  logic [CmdCntW-1:0] wr_ptr_q;
  logic [CmdCntW-1:0] rd_ptr_q;
  logic [CmdCntW-1:0] w_ptr_q;
  logic [CmdCntW-1:0] cmd_count;
  // each cursor reads its own fields of the queued burst
  /* verilator lint_off UNUSEDSIGNAL */
  st_push_t           rd_cmd;
  st_push_t           w_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               rd_has;
  logic               w_has;
  logic               rd_skip;
  logic               w_pop;

  assign cmd_count = wr_ptr_q - w_ptr_q;
  assign rd_has    = (rd_ptr_q != wr_ptr_q);
  assign w_has     = (w_ptr_q != wr_ptr_q);
  assign rd_cmd    = cmd_q[rd_ptr_q[CmdPtrW-1:0]];
  assign w_cmd     = cmd_q[w_ptr_q[CmdPtrW-1:0]];
  assign rd_skip   = rd_has && (rd_cmd.kind != KindData);
  assign ready_o   = run_q && !aw_valid_q && free_any && (cmd_count != CmdCntW'(CmdDepth));

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      cmd_q[wr_ptr_q[CmdPtrW-1:0]] <= push_data_i;
    end
  end

  // ===========================================================================
  // Burst buffers, read side
  // ===========================================================================

  // Two buffers of one data burst each. The read cursor opens the next data
  // burst in a free buffer, and every beat of an open burst may be read in
  // any order. Beat t of a burst sits in group {t[2:1] ^ skew, t[0]} of row
  // t[3], so each group holds exactly two beats of each burst.
  logic [1:0]                     rb_busy_q;
  logic [1:0][BurstBeats-1:0]     rb_need_q;
  logic [1:0][BurstBeats-1:0]     rb_have_q;
  logic [1:0][SpadRowW-1:0]       rb_row_q;
  logic [1:0][JobW-1:0]           rb_job_q;
  logic [1:0][1:0][SkewW-1:0]     rb_skew_q;
  logic                           rb_wr_q;
  logic                           rb_rd_q;
  logic [BeatW-1:0]               beat_q;
  logic                           rb_open;
  logic                           rb_release;

  function automatic logic [BeatW-1:0] beat_of(input logic [SpadGroupW-1:0] group,
                                               input logic upper,
                                               input logic [SkewW-1:0] skew);
    return {upper, group[SpadGroupW-1:1] ^ skew, group[0]};
  endfunction

  function automatic logic [SpadGroupW-1:0] group_of(input logic [SpadGroupW-1:0] chunk,
                                                     input logic [SkewW-1:0] skew);
    return {chunk[SpadGroupW-1:1] ^ skew, chunk[0]};
  endfunction

  assign rb_open = rd_has && (rd_cmd.kind == KindData) && !rb_busy_q[rb_wr_q];

  // offers: the burst W sends first, its first row first
  logic [SpadGroups-1:0][BeatW-1:0] offer_beat;

  always_comb begin
    logic half;
    logic upper;
    logic [BeatW-1:0] beat;
    for (int g = 0; g < SpadGroups; g++) begin
      rd_valid_o[g] = 1'b0;
      rd_req_o[g]   = '0;
      offer_beat[g] = '0;
      for (int k = 3; k >= 0; k--) begin
        half  = rb_rd_q ^ k[1];
        upper = k[0];
        beat  = beat_of(SpadGroupW'(g), upper, rb_skew_q[half][upper]);
        if (rb_busy_q[half] && rb_need_q[half][beat]) begin
          rd_valid_o[g]    = 1'b1;
          rd_req_o[g].job  = rb_job_q[half];
          rd_req_o[g].row  = rb_row_q[half] + SpadRowW'(upper);
          rd_req_o[g].slot = '{half: half, upper: upper};
          offer_beat[g]    = beat;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      rb_busy_q <= '0;
      rb_need_q <= '0;
      rb_have_q <= '0;
      rb_wr_q   <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      if (rd_skip || rb_open) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (rb_open) begin
        rb_busy_q[rb_wr_q] <= 1'b1;
        rb_need_q[rb_wr_q] <= '1;
        rb_have_q[rb_wr_q] <= '0;
        rb_wr_q            <= !rb_wr_q;
      end

      for (int g = 0; g < SpadGroups; g++) begin
        if (rd_take_i[g]) begin
          rb_need_q[rd_req_o[g].slot.half][offer_beat[g]] <= 1'b0;
        end
        if (land_valid_i[g]) begin
          rb_have_q[land_slot_i[g].half][beat_of(SpadGroupW'(g), land_slot_i[g].upper,
                                                 rb_skew_q[land_slot_i[g].half][land_slot_i[g].upper])]
              <= 1'b1;
        end
      end

      if (rb_release) begin
        rb_busy_q[rb_rd_q] <= 1'b0;
        rb_have_q[rb_rd_q] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rb_open) begin
      rb_row_q[rb_wr_q]     <= rd_cmd.row;
      rb_job_q[rb_wr_q]     <= rd_cmd.job;
      rb_skew_q[rb_wr_q][0] <= rd_cmd.skew0;
      rb_skew_q[rb_wr_q][1] <= rd_cmd.skew1;
    end
  end

  // ===========================================================================
  // Burst buffer lanes
  // ===========================================================================

  // one lane per group, written straight from that group's banks
  logic [SpadGroups-1:0]                lane_rd_en;
  logic [LaneAddrW-1:0]                 lane_rd_addr;
  logic [SpadGroups-1:0][LaneDataW-1:0] lane_rd_data;
  logic [SpadGroupW-1:0]                lane_sel;

  assign lane_sel     = group_of(beat_q[SpadGroupW-1:0], rb_skew_q[rb_rd_q][beat_q[BeatW-1]]);
  assign lane_rd_addr = {rb_rd_q, beat_q[BeatW-1]};

  for (genvar g = 0; g < SpadGroups; g++) begin : g_lane
    vz_ram_1r1w #(
      .Depth (LaneDepth),
      .Width (LaneDataW)
    ) u_lane (
      .clk_i     (clk_i),
      .wr_en_i   (land_valid_i[g]),
      .wr_addr_i ({land_slot_i[g].half, land_slot_i[g].upper}),
      .wr_data_i ({land_poison_i[g], land_data_i[g]}),
      .rd_en_i   (lane_rd_en[g]),
      .rd_addr_i (lane_rd_addr),
      .rd_data_o (lane_rd_data[g])
    );
  end

  // ===========================================================================
  // W beat fetch
  // ===========================================================================

  logic                  w_valid_q;
  logic                  skid_valid_q;
  logic                  s1_valid_q;
  logic                  w_fire;
  logic                  credit_ok;
  logic                  src_ok;
  logic                  w_go;
  src_e                  s1_src_q;
  logic [SpadGroupW-1:0] s1_lane_q;
  logic [JobW-1:0]       s1_job_q;
  wr_kind_e              s1_kind_q;
  logic                  s1_last_q;
  trailer_t              s1_trl_q;
  logic [AccW-1:0]       s1_acc_q;
  logic [BeatIdxW-1:0]   s1_index_q;
  logic [EntW-1:0]       s1_ent_q;
  logic [AxiAddrW-1:0]   s1_addr_q;

  assign w_fire    = w_valid_q && w_ready_i;
  assign credit_ok = (2'(w_valid_q) + 2'(skid_valid_q) + 2'(s1_valid_q) - 2'(w_fire)) <
                     2'(OutSlots);

  always_comb begin
    unique case (w_cmd.kind)
      KindData:    src_ok = rb_have_q[rb_rd_q][beat_q];
      KindTrailer: src_ok = trl_i[w_cmd.acc].valid;
      default:     src_ok = 1'b1;
    endcase
  end

  assign w_go       = w_has && src_ok && credit_ok;
  assign rb_release = w_go && (w_cmd.kind == KindData) && (beat_q == BeatW'(BurstBeats - 1));
  assign w_pop      = w_go && ((w_cmd.kind != KindData) || (beat_q == BeatW'(BurstBeats - 1)));
  assign trl_take_o = w_go && (w_cmd.kind == KindTrailer);
  assign trl_acc_o  = w_cmd.acc;

  always_comb begin
    lane_rd_en = '0;
    if (w_go && (w_cmd.kind == KindData)) begin
      lane_rd_en[lane_sel] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_ptr_q    <= '0;
      rb_rd_q    <= 1'b0;
      beat_q     <= '0;
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= w_go;
      if (w_go && (w_cmd.kind == KindData)) begin
        beat_q <= beat_q + 1'b1;
      end
      if (rb_release) begin
        rb_rd_q <= !rb_rd_q;
      end
      if (w_pop) begin
        w_ptr_q <= w_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_go) begin
      s1_src_q   <= (w_cmd.kind == KindData) ? SrcLane :
                    (w_cmd.kind == KindTrailer) ? SrcTrailer : SrcCpl;
      s1_lane_q  <= lane_sel;
      s1_job_q   <= w_cmd.job;
      s1_kind_q  <= w_cmd.kind;
      s1_last_q  <= (w_cmd.kind != KindData) || (beat_q == BeatW'(BurstBeats - 1));
      s1_trl_q   <= '{checksum: trl_i[w_cmd.acc].checksum, mod_index: trl_i[w_cmd.acc].mod_index,
                      log_n: trl_i[w_cmd.acc].log_n, default: '0};
      s1_acc_q   <= w_cmd.acc;
      s1_index_q <= {w_cmd.bidx, beat_q};
      s1_ent_q   <= w_cmd.ent;
      s1_addr_q  <= w_cmd.addr + AxiAddrW'({beat_q, 6'b0});
    end
  end

  // the completion record buffer is released once its beat is copied
  assign cpl_take_o = s1_valid_q && (s1_src_q == SrcCpl);

  // ===========================================================================
  // W output
  // ===========================================================================

  beat_t           s1_beat;
  beat_t           skid_q;
  beat_t           load_beat;
  logic [JobW-1:0] w_job_q;
  wr_kind_e        w_kind_q;
  logic  w_free;
  logic  w_load;

  always_comb begin
    s1_beat      = '0;
    s1_beat.job  = s1_job_q;
    s1_beat.kind = s1_kind_q;
    s1_beat.last = s1_last_q;
    unique case (s1_src_q)
      SrcLane: begin
        s1_beat.data   = lane_rd_data[s1_lane_q][AxiDataW-1:0];
        s1_beat.poison = lane_rd_data[s1_lane_q][AxiDataW];
      end
      SrcTrailer: s1_beat.data = s1_trl_q;
      default:    s1_beat.data = cpl_data_i;
    endcase
  end

  // every data beat of the port passes here once, in burst order
  always_comb begin
    sum_o          = '0;
    sum_o.valid    = s1_valid_q && (s1_src_q == SrcLane);
    sum_o.acc      = s1_acc_q;
    sum_o.index    = s1_index_q;
    sum_o.data     = s1_beat.data;
    poison_o       = '0;
    poison_o.valid = sum_o.valid && s1_beat.poison;
    poison_o.ent   = s1_ent_q;
    poison_o.detail = 64'(s1_addr_q);
  end

  assign w_free    = !w_valid_q || w_ready_i;
  assign w_load    = w_free && (skid_valid_q || s1_valid_q);
  assign load_beat = skid_valid_q ? skid_q : s1_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q    <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
      end else if (w_fire) begin
        w_valid_q <= 1'b0;
      end
      if (s1_valid_q && (skid_valid_q || !w_free)) begin
        skid_valid_q <= 1'b1;
      end else if (w_load && skid_valid_q) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q && (skid_valid_q || !w_free)) begin
      skid_q <= s1_beat;
    end
  end

  // a beat of an aborted job, or one read poisoned, is sent with no strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_job_q  <= '0;
      w_kind_q <= KindData;
      w_o      <= '0;
    end else if (w_load) begin
      w_job_q  <= load_beat.job;
      w_kind_q <= load_beat.kind;
      w_o.data <= load_beat.data;
      w_o.last <= load_beat.last;
      w_o.strb <= ((load_beat.kind != KindCpl) && (abort_i[load_beat.job] || load_beat.poison)) ?
                  '0 : '1;
    end
  end

  assign w_valid_o     = w_valid_q;
  assign w_moved_o     = w_fire && (w_kind_q != KindCpl);
  assign w_moved_job_o = w_job_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  int unsigned             exp_len_q[$];
  int unsigned             w_count_q;
  logic [NumJobs-1:0][7:0] abort_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_len_q.delete();
      w_count_q   <= 0;
      abort_age_q <= '0;
    end else begin
      for (int j = 0; j < NumJobs; j++) begin
        if (!abort_i[j]) begin
          abort_age_q[j] <= '0;
        end else if (abort_age_q[j] != 8'hff) begin
          abort_age_q[j] <= abort_age_q[j] + 1'b1;
        end
      end
      if (push_i) begin
        exp_len_q.push_back((push_data_i.kind == KindData) ? BurstBeats : 1);
      end
      if (w_fire) begin
        a_w_has_aw: assert (exp_len_q.size() != 0);
        if (w_o.last) begin
          a_w_count: assert (w_count_q + 1 == exp_len_q[0])
            else $error("W burst of %0d beats, %0d expected", w_count_q + 1, exp_len_q[0]);
          void'(exp_len_q.pop_front());
          w_count_q <= 0;
        end else begin
          a_w_last: assert (w_count_q + 1 < exp_len_q[0])
            else $error("WLAST missing after %0d beats", w_count_q + 1);
          w_count_q <= w_count_q + 1;
        end
      end
    end
  end

  a_aw_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(aw_o));

  a_w_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o));

  a_b_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i |-> live_q[b_i.id]);

  a_push_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i |-> ready_o);

  a_take_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_take_i & ~rd_valid_o) == '0);

  a_s1_drains: assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q |-> !(skid_valid_q && !w_free));

  for (genvar g = 0; g < SpadGroups; g++) begin : g_land_check
    a_land_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
      land_valid_i[g] |-> rb_busy_q[land_slot_i[g].half]);

    a_land_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      land_valid_i[g] |-> !rb_have_q[land_slot_i[g].half][beat_of(SpadGroupW'(g),
          land_slot_i[g].upper, rb_skew_q[land_slot_i[g].half][land_slot_i[g].upper])]);
  end

  a_have_taken: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rb_have_q[0] & rb_need_q[0]) == '0 && (rb_have_q[1] & rb_need_q[1]) == '0);

  a_aw_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_i && (push_data_i.kind != KindCpl) |-> push_data_i.addr[9:0] == '0);

  // the integrity bound is 64 cycles from the error, the mask arrives registered
  a_aw_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q && !$past(aw_valid_q && !aw_ready_i) && (aw_kind_q != KindCpl)
    |-> abort_age_q[aw_job_q] < 8'd62);

  a_w_fenced: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_q && !$past(w_valid_q && !w_ready_i) && (w_kind_q != KindCpl) &&
    (abort_age_q[w_job_q] >= 8'd2) |-> w_o.strb == '0);

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
