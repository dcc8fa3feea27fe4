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

  // row group reads
  output logic                                 rd_valid_o,
  output st_rdreq_t                            rd_req_o,
  input  logic                                 rd_take_i,

  // row group data
  input  logic                                 grp_valid_i,
  input  logic                                 grp_buffer_i,
  input  logic                                 grp_group_i,
  input  logic [GroupBeats-1:0][AxiDataW-1:0]  grp_data_i,
  input  logic [GroupBeats-1:0]                grp_poison_i,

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
  localparam int unsigned LaneW = $clog2(GroupBeats);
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
  // Row buffers, read side
  // ===========================================================================

  // Two row buffers of eight beats. A row is read as group 0 (beats 0, 2, 4,
  // 6) and group 1 (beats 1, 3, 5, 7); group 0 claims the buffer.
  logic [1:0]      rb_busy_q;
  logic [1:0][1:0] rb_have_q;
  logic            rb_wr_q;
  logic            rb_rd_q;
  logic            half_q;
  logic            group_q;
  logic [BeatW-1:0] beat_q;
  logic            rb_release;

  assign rd_valid_o = rd_has && (rd_cmd.kind == KindData) && (group_q || !rb_busy_q[rb_wr_q]);
  assign rd_req_o   = '{row: rd_cmd.row + SpadRowW'(half_q),
                        skew: half_q ? rd_cmd.skew1 : rd_cmd.skew0,
                        group: group_q, half: half_q, buffer: rb_wr_q,
                        acc: rd_cmd.acc, bidx: rd_cmd.bidx, ent: rd_cmd.ent};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      rd_ptr_q  <= '0;
      rb_busy_q <= '0;
      rb_have_q <= '0;
      rb_wr_q   <= 1'b0;
      half_q    <= 1'b0;
      group_q   <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end

      if (rd_skip) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end else if (rd_take_i) begin
        if (!group_q) begin
          rb_busy_q[rb_wr_q] <= 1'b1;
          group_q            <= 1'b1;
        end else begin
          group_q <= 1'b0;
          rb_wr_q <= !rb_wr_q;
          half_q  <= !half_q;
          if (half_q) begin
            rd_ptr_q <= rd_ptr_q + 1'b1;
          end
        end
      end

      if (grp_valid_i) begin
        rb_have_q[grp_buffer_i][grp_group_i] <= 1'b1;
      end

      if (rb_release) begin
        rb_busy_q[rb_rd_q] <= 1'b0;
        rb_have_q[rb_rd_q] <= '0;
      end
    end
  end

  // ===========================================================================
  // Row buffer lanes
  // ===========================================================================

  logic [GroupBeats-1:0]                 lane_rd_en;
  logic [LaneAddrW-1:0]                  lane_rd_addr;
  logic [GroupBeats-1:0][LaneDataW-1:0]  lane_rd_data;
  logic [LaneAddrW-1:0]                  lane_wr_addr;

  assign lane_wr_addr = {grp_buffer_i, grp_group_i};
  assign lane_rd_addr = {rb_rd_q, beat_q[0]};

  for (genvar m = 0; m < GroupBeats; m++) begin : g_lane
    vz_ram_1r1w #(
      .Depth (LaneDepth),
      .Width (LaneDataW)
    ) u_lane (
      .clk_i     (clk_i),
      .wr_en_i   (grp_valid_i),
      .wr_addr_i (lane_wr_addr),
      .wr_data_i ({grp_poison_i[m], grp_data_i[m]}),
      .rd_en_i   (lane_rd_en[m]),
      .rd_addr_i (lane_rd_addr),
      .rd_data_o (lane_rd_data[m])
    );
  end

  // ===========================================================================
  // W beat fetch
  // ===========================================================================

  logic            w_valid_q;
  logic            skid_valid_q;
  logic            s1_valid_q;
  logic            w_fire;
  logic            credit_ok;
  logic            src_ok;
  logic            w_go;
  src_e            s1_src_q;
  logic [LaneW-1:0] s1_lane_q;
  logic [JobW-1:0] s1_job_q;
  wr_kind_e        s1_kind_q;
  logic            s1_last_q;
  trailer_t        s1_trl_q;

  assign w_fire    = w_valid_q && w_ready_i;
  assign credit_ok = (2'(w_valid_q) + 2'(skid_valid_q) + 2'(s1_valid_q) - 2'(w_fire)) <
                     2'(OutSlots);

  always_comb begin
    unique case (w_cmd.kind)
      KindData:    src_ok = rb_have_q[rb_rd_q][beat_q[0]];
      KindTrailer: src_ok = trl_i[w_cmd.acc].valid;
      default:     src_ok = 1'b1;
    endcase
  end

  assign w_go       = w_has && src_ok && credit_ok;
  assign rb_release = w_go && (w_cmd.kind == KindData) && (beat_q[2:0] == 3'd7);
  assign w_pop      = w_go && ((w_cmd.kind != KindData) || (beat_q == BeatW'(BurstBeats - 1)));
  assign trl_take_o = w_go && (w_cmd.kind == KindTrailer);
  assign trl_acc_o  = w_cmd.acc;

  always_comb begin
    lane_rd_en = '0;
    if (w_go && (w_cmd.kind == KindData)) begin
      lane_rd_en[beat_q[2:1]] = 1'b1;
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
      s1_src_q  <= (w_cmd.kind == KindData) ? SrcLane :
                   (w_cmd.kind == KindTrailer) ? SrcTrailer : SrcCpl;
      s1_lane_q <= beat_q[2:1];
      s1_job_q  <= w_cmd.job;
      s1_kind_q <= w_cmd.kind;
      s1_last_q <= (w_cmd.kind != KindData) || (beat_q == BeatW'(BurstBeats - 1));
      s1_trl_q  <= '{checksum: trl_i[w_cmd.acc].checksum, mod_index: trl_i[w_cmd.acc].mod_index,
                     log_n: trl_i[w_cmd.acc].log_n, default: '0};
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

  assign w_valid_o = w_valid_q;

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
    rd_take_i |-> rd_valid_o);

  a_s1_drains: assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid_q |-> !(skid_valid_q && !w_free));

  a_group_claimed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    grp_valid_i |-> rb_busy_q[grp_buffer_i] && !rb_have_q[grp_buffer_i][grp_group_i]);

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
