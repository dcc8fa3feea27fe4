// =============================================================================
// vz_tb_axi_mem.sv : HBM stand-in behind one AXI4 manager port
// =============================================================================

module vz_tb_axi_mem
  import vz_pkg::*;
  import vz_tb_pkg::*;
#(
  parameter int unsigned Port = 0
) (
  input  logic     clk_i,
  input  logic     rst_i,
  input  axi_req_t req_i,
  output axi_rsp_t rsp_o
);

  // ===========================================================================
  // Outstanding transactions
  // ===========================================================================

  typedef struct {
    logic [AxiIdW-1:0] id;
    addr_t             addr;
    int unsigned       len;
    int unsigned       beat;
    longint unsigned   due;
    bit                gated;
  } read_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    addr_t             addr;
    int unsigned       len;
    int unsigned       beat;
    int unsigned       defer;
  } write_t;

  typedef struct {
    beat_t               data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
    longint unsigned     shown;
  } wbeat_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    longint unsigned   due;
    addr_t             addr;
    bit                held;
    bit                deferred;
    int unsigned       len;
    int                cpl_queue;
    int unsigned       cpl_ring;
    int                hold_cpl;
    bit                gated;
  } bresp_t;

  // traffic seen, for the end-of-test summary
  int unsigned stat_reads = 0;
  int unsigned stat_writes = 0;
  int unsigned stat_reordered = 0;
  int unsigned stat_peak = 0;
  bit          stat_ids[logic [AxiIdW-1:0]];

  read_t    reads[$];
  write_t   writes[$];
  wbeat_t   wbeats[$];
  bresp_t   bresps[$];
  int       r_current;
  int       b_current;
  axi_rsp_t rsp_q;

  // requests still waiting from the previous cycle, to tell new ones apart
  logic            ar_wait_q;
  logic            aw_wait_q;
  logic            w_wait_q;
  longint unsigned w_shown_q;

  // the interconnect shares the reset, so nothing is presented inside it
  assign rsp_o = (rst_i || !powered) ? '0 : rsp_q;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic void check_ax(string channel, axi_ax_t ax);
    int unsigned bytes = (int'(ax.len) + 1) * 64;
    if (ax.len != 8'd0 && ax.len != 8'd15) begin
      fail($sformatf("port %0d %s length %0d at %h", Port, channel, ax.len + 1, ax.addr));
    end
    if (ax.size != 3'd6 || ax.burst != 2'b01) begin
      fail($sformatf("port %0d %s size %0d burst %0d at %h", Port, channel, ax.size, ax.burst,
                     ax.addr));
    end
    if (ax.addr[5:0] != 6'd0 || (ax.len == 8'd15 && ax.addr[9:0] != 10'd0)) begin
      fail($sformatf("port %0d %s misaligned at %h", Port, channel, ax.addr));
    end
    if (int'(ax.addr[11:0]) + bytes > 4096) begin
      fail($sformatf("port %0d %s crosses 4 KiB at %h", Port, channel, ax.addr));
    end
    bursts_checked++;
  endfunction

  // oldest due burst of each ID, one picked at random
  function automatic int pick_read();
    int candidates[$];
    bit seen[logic [AxiIdW-1:0]];
    foreach (reads[i]) begin
      if (seen.exists(reads[i].id)) continue;
      seen[reads[i].id] = 1'b1;
      if (reads[i].gated && !gate_is_open(reads[i].addr)) continue;
      if (reads[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // the completion record whose B the host times against a register write
  function automatic bit meet_held(int index);
    if (!meet_armed || bresps[index].cpl_queue < 0) return 1'b0;
    return ((bresps[index].cpl_queue << 16) | bresps[index].cpl_ring) == meet_key;
  endfunction

  // a B held for a completion record is due a fixed time after that record's OKAY
  function automatic bit bresp_due(int index);
    int          hold = bresps[index].hold_cpl;
    int unsigned key;
    if (bresps[index].gated && !gate_is_open(bresps[index].addr)) return 1'b0;
    if (meet_held(index)) return meet_open != 0 && meet_open <= cycle;
    if (hold < 0) return bresps[index].due <= cycle;
    key = (injects[hold].word << 16) | injects[hold].bitpos;
    if (!cpl_acked.exists(key)) return 1'b0;
    return cpl_acked[key] + longint'(injects[hold].cycles) <= cycle;
  endfunction

  function automatic int pick_bresp();
    int candidates[$];
    bit seen[logic [AxiIdW-1:0]];
    foreach (bresps[i]) begin
      if (seen.exists(bresps[i].id)) continue;
      seen[bresps[i].id] = 1'b1;
      if (bresp_due(i)) candidates.push_back(i);
    end
    foreach (candidates[i]) begin
      if (meet_held(candidates[i])) return candidates[i];
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================

  always @(posedge clk_i) begin
    axi_rsp_t next;
    if (rst_i || !powered) begin
      reads.delete();
      writes.delete();
      wbeats.delete();
      bresps.delete();
      r_current = -1;
      b_current = -1;
      port_reads[Port] = 0;
      if (Port == 0) begin
        defer_data.delete();
        defer_strb.delete();
      end
      ar_wait_q = 1'b0;
      aw_wait_q = 1'b0;
      w_wait_q  = 1'b0;
      rsp_q <= '0;
    end else begin
      next = rsp_q;

      // requests presented for the first time
      if (req_i.ar_valid && !ar_wait_q) watch_new_request("AR", Port, req_i.ar.addr);
      if (req_i.aw_valid && !aw_wait_q) begin
        watch_new_request("AW", Port, req_i.aw.addr);
        if (!aw_seen.exists(req_i.aw.addr)) aw_seen[req_i.aw.addr] = cycle;
      end
      if (req_i.w_valid && !w_wait_q) w_shown_q = cycle;
      ar_wait_q = req_i.ar_valid && !rsp_q.ar_ready;
      aw_wait_q = req_i.aw_valid && !rsp_q.aw_ready;
      w_wait_q  = req_i.w_valid && !rsp_q.w_ready;

      // read address
      if (req_i.ar_valid && rsp_q.ar_ready) begin
        check_ax("AR", req_i.ar);
        inject_ready_hold(req_i.ar.addr);
        watch_handshake("AR", req_i.ar.addr);
        if (!ar_taken.exists(req_i.ar.addr)) ar_taken[req_i.ar.addr] = cycle;
        for (int b = 0; b <= int'(req_i.ar.len); b++) begin
          if (!mem.exists(req_i.ar.addr[AxiAddrW-1:6] + beat_addr_t'(b))) begin
            fail($sformatf("port %0d reads unloaded memory at %h", Port,
                           req_i.ar.addr + addr_t'(64 * b)));
            break;
          end
        end
        begin
          automatic int unsigned latency = $urandom_range(rlat_max, rlat_min);
          automatic int unsigned held = inject_cycles(InjRHold, req_i.ar.addr);
          if (held > latency) latency = held;
          reads.push_back('{id: req_i.ar.id, addr: req_i.ar.addr, len: int'(req_i.ar.len),
                            beat: 0, due: cycle + longint'(latency),
                            gated: inject_gate(InjRGate, Port, req_i.ar.addr, int'(req_i.ar.len) + 1)});
        end
        port_reads[Port]++;
        stat_reads++;
        stat_ids[req_i.ar.id] = 1'b1;
        if (reads.size() > stat_peak) stat_peak = reads.size();
      end

      // read data
      if (rsp_q.r_valid && req_i.r_ready) begin
        automatic addr_t beat_addr = reads[r_current].addr + addr_t'(64 * int'(reads[r_current].beat));
        if (!r_seen.exists(beat_addr)) r_seen[beat_addr] = cycle;
        watch_read(beat_addr, rsp_q.r.resp);
        busy_beat(Port, beat_addr);
        if (reads[r_current].gated) begin
          gate_pass(reads[r_current].addr, reads[r_current].beat == 0, rsp_q.r.last);
        end
        reads[r_current].beat++;
        if (rsp_q.r.last) begin
          reads.delete(r_current);
          port_reads[Port]--;
          r_current = -1;
        end
        next.r_valid = 1'b0;
      end
      if (!next.r_valid) begin
        if (r_current < 0) begin
          r_current = pick_read();
          if (r_current > 0) stat_reordered++;
        end
        if (r_current >= 0 && !chance(bp_r)) begin
          automatic addr_t addr = reads[r_current].addr + addr_t'(64 * int'(reads[r_current].beat));
          automatic beat_t data = mem_read(addr);
          next.r.resp  = inject_read(addr, data);
          next.r.data  = data;
          next.r.id    = reads[r_current].id;
          next.r.last  = reads[r_current].beat == reads[r_current].len;
          next.r_valid = 1'b1;
        end
      end

      // write address and data
      if (req_i.aw_valid && rsp_q.aw_ready) begin
        automatic addr_t high = req_i.aw.addr + {16'b0, 32'((int'(req_i.aw.len) + 1) * 64)};
        check_ax("AW", req_i.aw);
        watch_handshake("AW", req_i.aw.addr);
        if (!write_allowed(req_i.aw.addr, high)) begin
          fail($sformatf("port %0d AW at %h outside every declared window", Port, req_i.aw.addr));
        end
        stat_writes++;
        if (!aw_count.exists(req_i.aw.addr)) aw_count[req_i.aw.addr] = 0;
        aw_count[req_i.aw.addr]++;
        writes.push_back('{id: req_i.aw.id, addr: req_i.aw.addr, len: int'(req_i.aw.len), beat: 0,
                           defer: inject_cycles(InjBDefer, req_i.aw.addr)});
      end
      if (req_i.w_valid && rsp_q.w_ready) begin
        wbeats.push_back('{data: req_i.w.data, strb: req_i.w.strb, last: req_i.w.last,
                           shown: w_shown_q});
      end
      while (writes.size() > 0 && wbeats.size() > 0) begin
        automatic wbeat_t beat = wbeats.pop_front();
        automatic addr_t  addr = writes[0].addr + addr_t'(64 * writes[0].beat);
        automatic bit     last = writes[0].beat == writes[0].len;
        if (beat.last != last) begin
          fail($sformatf("port %0d WLAST %0d on beat %0d of the burst at %h", Port, beat.last,
                         writes[0].beat, writes[0].addr));
        end
        if (writes[0].defer != 0) begin
          defer_data[addr[AxiAddrW-1:6]] = beat.data;
          defer_strb[addr[AxiAddrW-1:6]] = beat.strb;
        end else begin
          mem_write(addr, beat.data, beat.strb);
        end
        check_write_beat(addr, beat.data, beat.strb);
        watch_write(addr, beat.strb, beat.shown);
        writes[0].beat++;
        if (last) begin
          automatic logic [1:0]  resp = inject_write(writes[0].addr);
          automatic int unsigned hold = inject_cycles(InjBHold, writes[0].addr);
          automatic int          hold_cpl = inject_bhold_cpl(writes[0].addr);
          automatic int unsigned wait_cycles = $urandom_range(blat_max, blat_min);
          automatic int          queue = writes[0].len == 0 ? cpl_queue_of(addr) : -1;
          automatic int unsigned ring = int'(beat.data[WordW +: 16]);
          if (queue >= 0) begin
            automatic int unsigned key = (queue << 16) | ring;
            check_cpl_write(queue, addr, beat.data, resp);
            if (!cpl_written.exists(key)) cpl_written[key] = cycle;
          end
          if (writes[0].defer > hold) hold = writes[0].defer;
          if (hold > wait_cycles) wait_cycles = hold;
          if (hold != 0 || hold_cpl >= 0) begin
            if (!held_b.exists(writes[0].addr)) held_b[writes[0].addr] = 0;
            held_b[writes[0].addr]++;
          end
          bresps.push_back('{id: writes[0].id, resp: resp, due: cycle + longint'(wait_cycles),
                             addr: writes[0].addr, held: hold != 0 || hold_cpl >= 0,
                             deferred: writes[0].defer != 0, len: writes[0].len, cpl_queue: queue, cpl_ring: ring, hold_cpl: hold_cpl,
                             gated: inject_gate(InjBGate, Port, writes[0].addr, 1)});
          void'(writes.pop_front());
        end
      end

      // write response
      if (rsp_q.b_valid && req_i.b_ready) begin
        automatic addr_t b_addr = bresps[b_current].addr;
        if (bresps[b_current].held) held_b[b_addr]--;
        if (bresps[b_current].deferred) begin
          for (int b = 0; b <= int'(bresps[b_current].len); b++) begin
            automatic beat_addr_t key = b_addr[AxiAddrW-1:6] + beat_addr_t'(b);
            if (defer_data.exists(key)) begin
              mem_write(b_addr + addr_t'(64 * b), defer_data[key], defer_strb[key]);
              defer_data.delete(key);
              defer_strb.delete(key);
            end
          end
          $display("[%0d] port %0d: deferred burst at %h written with its B", cycle, Port, b_addr);
        end
        if (bresps[b_current].cpl_queue >= 0) begin
          automatic int unsigned key = (bresps[b_current].cpl_queue << 16) | bresps[b_current].cpl_ring;
          cpl_pending[bresps[b_current].cpl_queue] = 1'b0;
          if (bresps[b_current].resp == AxiRespOkay && !cpl_acked.exists(key)) cpl_acked[key] = cycle;
        end
        if (bresps[b_current].gated) gate_pass(b_addr, 1'b1, 1'b1);
        if (!b_done.exists(b_addr)) b_done[b_addr] = 0;
        b_done[b_addr]++;
        watch_bresp(b_addr, bresps[b_current].resp);
        bresps.delete(b_current);
        b_current = -1;
        next.b_valid = 1'b0;
      end
      if (!next.b_valid) begin
        b_current = pick_bresp();
        if (b_current >= 0 && (meet_held(b_current) || !chance(bp_b))) begin
          next.b.id    = bresps[b_current].id;
          next.b.resp  = bresps[b_current].resp;
          next.b_valid = 1'b1;
        end else begin
          b_current = -1;
        end
      end

      // backpressure
      next.ar_ready = !chance(bp_ar) && cycle >= ready_hold_until;
      next.aw_ready = !chance(bp_aw) && !(req_i.aw_valid && inject_awhold(req_i.aw.addr))
                      && cycle >= ready_hold_until;
      next.w_ready  = !chance(bp_w) && cycle >= w_hold_until;
      rsp_q <= next;
    end
  end

  final begin
    $display("port %0d: %0d reads (%0d IDs, peak %0d outstanding, %0d returned ahead of older ones), %0d writes",
             Port, stat_reads, stat_ids.size(), stat_peak, stat_reordered, stat_writes);
  end

endmodule
