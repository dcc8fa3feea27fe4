// =============================================================================
// fv_key_window.sv : key stream ring, port window and landing bounds
// =============================================================================

module fv_key_window
  import vz_pkg::*;
  import vz_load_pkg::*;
(
  input logic                                   clk_i,
  input logic                                   rst_ni,
  input logic                                   run_i,
  input key_req_t                               key_req_i,
  input key_rel_t                               key_rel_i,
  input logic       [NumJobs-1:0]               abort_i,
  input logic                                   halt_i,
  input logic                                   pending_i,
  input logic                                   open_gnt_i,
  input logic                                   open_done_i,
  input mod_entry_t                             open_rsp_i,
  input logic                                   bsel_i,
  input logic       [$clog2(AxiPorts)-1:0]      bsel_port_i,
  input logic       [AxiPorts-1:0]              port_share_i,
  input logic                                   trk_inc_i,
  input logic       [3:0]                       trk_dec_i,
  input logic       [AxiPorts-1:0][1:0]         port_free_i,
  input load_side_t [AxiPorts-1:0]              side_i,
  input logic       [NumGroups-1:0]             wr_valid_i,
  input logic       [NumGroups-1:0][WrTagW-1:0] wr_tag_i
);

  // verilog_format: off
  localparam int unsigned PortW     = $clog2(AxiPorts);
  localparam int unsigned FlightW   = KeyPortCntW + 2;
  localparam int unsigned BeatCntW  = BeatIdxW + 1;
  localparam int unsigned RingBitsW = SlotW + LogNMax - 8;
  // longest legal stream: every limb, every digit, 2^16 words
  localparam int unsigned MaxStream = ((1 << LimbW) - 1) * ((1 << TermW) - 1) *
                                      (1 << (LogNMax - 7));
  // verilog_format: on

  // ===========================================================================
  // Unit
  // ===========================================================================

  logic            key_req_ready;
  key_stat_t       key_stat;
  logic            take;
  logic            idle;
  load_tag_t       tag;
  logic            drop;
  logic            open_req;
  logic [ModIdxW-1:0] open_mod;
  logic [LimbW-1:0]   open_limb;
  logic            breq_valid;
  load_breq_t      breq;
  logic [AxiPorts-1:0] breq_ports;
  load_err_t       err;

  vz_load_key u_key (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .run_i           (run_i),
    .key_req_i       (key_req_i),
    .key_req_ready_o (key_req_ready),
    .key_stat_o      (key_stat),
    .key_rel_i       (key_rel_i),
    .abort_i         (abort_i),
    .halt_i          (halt_i),
    .pending_i       (pending_i),
    .take_o          (take),
    .idle_o          (idle),
    .tag_o           (tag),
    .drop_o          (drop),
    .open_req_o      (open_req),
    .open_mod_o      (open_mod),
    .open_limb_o     (open_limb),
    .open_gnt_i      (open_gnt_i),
    .open_done_i     (open_done_i),
    .open_rsp_i      (open_rsp_i),
    .breq_valid_o    (breq_valid),
    .breq_o          (breq),
    .breq_ports_o    (breq_ports),
    .bsel_i          (bsel_i),
    .bsel_port_i     (bsel_port_i),
    .port_share_i    (port_share_i),
    .trk_inc_i       (trk_inc_i),
    .trk_dec_i       (trk_dec_i),
    .port_free_i     (port_free_i),
    .side_i          (side_i),
    .wr_valid_i      (wr_valid_i),
    .wr_tag_i        (wr_tag_i),
    .err_o           (err)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  logic                                issue;
  logic                                lookup_q;
  logic [KeyPtrW-1:0]                  issued_q;
  logic [KeyPtrW-1:0]                  released_q;
  logic [KeyPtrW:0]                    ring_q;
  logic [AxiPorts-1:0][FlightW-1:0]    flight_q;
  logic [KeySlots-1:0][BeatCntW-1:0]   beats_q;
  logic [KeySlots-1:0][BeatCntW-1:0]   beats_in;
  logic [KeySlots-1:0]                 in_flight;

  assign issue = bsel_i && (breq.kind == KindData);

  // slots between the landed count and the issued count, while a stream runs
  always_comb begin
    for (int unsigned s = 0; s < KeySlots; s++) begin
      in_flight[s] = key_stat.valid &&
                     (KeyPtrW'(KeySlotW'(s) - key_stat.landed[KeySlotW-1:0]) <
                      (issued_q - key_stat.landed));
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < KeySlots; s++) begin
      beats_in[s] = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (wr_valid_i[g] && wr_tag_i[g][WrTagW-1] && (wr_tag_i[g][KeySlotW-1:0] == KeySlotW'(s))) begin
          beats_in[s] = beats_in[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q   <= 1'b0;
      issued_q   <= '0;
      released_q <= '0;
      ring_q     <= '0;
      flight_q   <= '0;
      beats_q    <= '0;
    end else begin
      if (open_gnt_i) begin
        lookup_q <= 1'b1;
      end else if (open_done_i) begin
        lookup_q <= 1'b0;
      end
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        flight_q[p] <= flight_q[p] + FlightW'(bsel_i && (bsel_port_i == PortW'(p))) -
                       FlightW'(port_free_i[p]);
      end
      if (take) begin
        lookup_q   <= 1'b0;
        issued_q   <= '0;
        released_q <= '0;
        ring_q     <= (KeyPtrW + 1)'(key_req_i.ring_slots) << (key_req_i.log_n - LogNW'(8));
        flight_q   <= '0;
        beats_q    <= '0;
      end else begin
        released_q <= key_rel_i.released;
        if (issue) begin
          issued_q <= issued_q + 1'b1;
        end
        for (int unsigned s = 0; s < KeySlots; s++) begin
          if (u_key.land && (u_key.land_slot == KeySlotW'(s))) begin
            beats_q[s] <= '0;
          end else begin
            beats_q[s] <= beats_q[s] + beats_in[s];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Environment assumptions
  // ===========================================================================

  // every trace starts in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // verilog_format: off
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      // descriptors as validated, streams no longer than the longest legal one
      if (key_req_i.valid) begin
        assume (key_req_i.limbs != '0);
        assume (key_req_i.digits != '0);
        assume (key_req_i.ring_slots != '0);
        assume ((key_req_i.log_n >= LogNW'(LogNMin)) && (key_req_i.log_n <= LogNW'(LogNMax)));
      end
      assume (issued_q <= KeyPtrW'(MaxStream));

      // the burst pipeline takes only an offered burst on an offered port
      if (bsel_i) begin
        assume (breq_valid && breq_ports[bsel_port_i]);
      end

      // one modulus lookup at a time
      if (open_gnt_i) begin
        assume (open_req && !lookup_q);
      end
      if (open_done_i) begin
        assume (lookup_q);
      end

      // a port frees only key bursts it holds
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        assume (FlightW'(port_free_i[p]) <= flight_q[p]);
      end

      // the vector unit releases landed bursts only, in order
      if (key_stat.valid) begin
        assume (key_rel_i.released <= key_stat.landed);
        assume (key_rel_i.released >= released_q);
      end

      // key beats go to landing slots in flight, sixteen per burst
      for (int unsigned s = 0; s < KeySlots; s++) begin
        if (beats_in[s] != '0) begin
          assume (in_flight[s]);
          assume (beats_q[s] + beats_in[s] <= BeatCntW'(BurstBeats));
        end
      end
    end
  end
  // verilog_format: on

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [KeySlots-1:0][BeatCntW-1:0] hits_q;

  always_comb begin
    for (int unsigned s = 0; s < KeySlots; s++) begin
      hits_q[s] = '0;
      for (int unsigned g = 0; g < NumGroups; g++) begin
        if (u_key.wr_hit_q[g] && (u_key.wr_slot_q[g] == KeySlotW'(s))) begin
          hits_q[s] = hits_q[s] + 1'b1;
        end
      end
    end
  end

  // verilog_format: off
  always_comb begin
    if (rst_ni) begin
      // no burst beyond the releases plus the ring
      if (issue) begin
        assert ((KeyPtrW + 1)'(issued_q) < (KeyPtrW + 1)'(key_rel_i.released) + ring_q);
      end

      // no port beyond its window
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        assert (flight_q[p] <= FlightW'(KeyPortWin));
      end

      // landed never passes issued, and the slots are never overrun
      if (key_stat.valid) begin
        assert (key_stat.landed <= issued_q);
        assert ((issued_q - key_stat.landed) <= KeyPtrW'(KeySlots));
      end

      // inductive support: the unit's counts equal the environment's
      assert (u_key.issued_q == issued_q);
      assert (u_key.released_q == released_q);
      for (int unsigned p = 0; p < AxiPorts; p++) begin
        assert (FlightW'(u_key.port_cnt_q[p]) == flight_q[p]);
      end
      if (u_key.state_q == 2'd1) begin
        assert ((KeyPtrW + 1)'(u_key.ring_q) == ring_q);
        assert ((KeyPtrW + 1)'(u_key.limit_q) <= (KeyPtrW + 1)'(released_q) + ring_q);
        assert (released_q <= u_key.landed_q);
        for (int unsigned s = 0; s < KeySlots; s++) begin
          assert (beats_q[s] == BeatCntW'(u_key.land_cnt_q[s]) + hits_q[s]);
          assert (beats_q[s] <= BeatCntW'(BurstBeats));
          if (!in_flight[s]) begin
            assert (beats_q[s] == '0);
          end
        end
      end
    end
  end
  // verilog_format: on

  // ===========================================================================
  // Cover
  // ===========================================================================

  logic landed_any;
  logic ring_held;

  assign landed_any = key_stat.valid && (key_stat.landed != '0);
  assign ring_held  = u_key.active && !u_key.at_trailer && (u_key.cur_limb_q < u_key.open_ptr_q) &&
                      ((KeyPtrW + 1)'(issued_q) == (KeyPtrW + 1)'(key_rel_i.released) + ring_q);

`ifdef FV_COVER
  // the beats' data plays no part in the bounds, so the cover task leaves it out
  always_comb begin
    for (int unsigned p = 0; p < AxiPorts; p++) begin
      assume (!side_i[p].valid);
    end
  end
`endif

  always_comb begin
    if (rst_ni) begin
      cover (flight_q[0] == FlightW'(KeyPortWin));
      cover (landed_any);
      cover (ring_held);
    end
  end

endmodule
