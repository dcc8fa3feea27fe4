// =============================================================================
// vz_tb_axi_check.sv : AXI4 manager port protocol checker
// =============================================================================

module vz_tb_axi_check
  import vz_pkg::*;
  import vz_tb_pkg::*;
#(
  parameter int unsigned Port = 0
) (
  input logic     clk_i,
  input logic     in_reset_i,
  input axi_req_t req_i,
  input axi_rsp_t rsp_i
);

  localparam int unsigned WRunLimit = 256;

  // ===========================================================================
  // Port state
  // ===========================================================================

  int unsigned     rd_len[logic [AxiIdW-1:0]];
  int unsigned     rd_beat[logic [AxiIdW-1:0]];
  bit              wr_open[logic [AxiIdW-1:0]];
  int unsigned     aw_len[$];
  int unsigned     w_burst[$];
  int unsigned     w_beats;
  int unsigned     aw_taken;
  int unsigned     wlast_taken;
  longint unsigned aw_beats;
  longint unsigned w_taken;
  int unsigned     r_taken;
  int unsigned     r_low_run;
  bit              was_in_reset;

  // ===========================================================================
  // One cycle
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!powered) begin
      was_in_reset = 1'b1;
    end else if (in_reset_i) begin
      if (req_i.ar_valid || req_i.aw_valid || req_i.w_valid || req_i.r_ready || req_i.b_ready) begin
        fail($sformatf("port %0d drives a valid or ready inside reset", Port));
      end
      rd_len.delete();
      rd_beat.delete();
      wr_open.delete();
      aw_len.delete();
      w_burst.delete();
      w_beats      = 0;
      aw_taken     = 0;
      wlast_taken  = 0;
      aw_beats     = 0;
      w_taken      = 0;
      r_taken      = 0;
      r_low_run    = 0;
      was_in_reset = 1'b1;
    end else begin

      // ready outputs
      if (was_in_reset) begin
        axi_exits[Port]++;
        if (!req_i.b_ready) axi_late_bready[Port]++;
        if (!req_i.r_ready) axi_late_rready[Port]++;
      end else begin
        if (!req_i.b_ready) fail($sformatf("port %0d BREADY low outside reset", Port));
        if (!req_i.r_ready && r_taken == 0) begin
          fail($sformatf("port %0d RREADY low with no R beat taken since reset", Port));
        end
      end
      was_in_reset = 1'b0;
      if (!req_i.r_ready) begin
        r_low_run++;
        if (r_low_run > axi_rready_low_peak[Port]) axi_rready_low_peak[Port] = r_low_run;
      end else begin
        r_low_run = 0;
      end

      // stalled requests, so a case can tell the stability checks ran
      if (req_i.ar_valid && !rsp_i.ar_ready) axi_stalls[Port][0]++;
      if (req_i.aw_valid && !rsp_i.aw_ready) axi_stalls[Port][1]++;
      if (req_i.w_valid && !rsp_i.w_ready) axi_stalls[Port][2]++;

      // read IDs
      if (req_i.ar_valid && rsp_i.ar_ready) begin
        if (rd_len.exists(req_i.ar.id)) begin
          fail($sformatf("port %0d AR at %h reuses ID %0d while its read is outstanding", Port,
                         req_i.ar.addr, req_i.ar.id));
        end
        rd_len[req_i.ar.id]  = int'(req_i.ar.len);
        rd_beat[req_i.ar.id] = 0;
        if (rd_len.size() > axi_rd_peak[Port]) axi_rd_peak[Port] = rd_len.size();
      end
      if (rsp_i.r_valid && req_i.r_ready) begin
        r_taken++;
        if (!rd_len.exists(rsp_i.r.id)) begin
          fail($sformatf("port %0d R beat of ID %0d, which has no read outstanding", Port,
                         rsp_i.r.id));
        end else if (rsp_i.r.last) begin
          if (rd_beat[rsp_i.r.id] != rd_len[rsp_i.r.id]) begin
            fail($sformatf("port %0d RLAST of ID %0d on beat %0d of a burst of ARLEN %0d", Port,
                           rsp_i.r.id, rd_beat[rsp_i.r.id], rd_len[rsp_i.r.id]));
          end
          rd_len.delete(rsp_i.r.id);
          rd_beat.delete(rsp_i.r.id);
        end else begin
          rd_beat[rsp_i.r.id]++;
        end
      end

      // write IDs
      if (req_i.aw_valid && rsp_i.aw_ready) begin
        if (wr_open.exists(req_i.aw.id)) begin
          fail($sformatf("port %0d AW at %h reuses ID %0d while its write is outstanding", Port,
                         req_i.aw.addr, req_i.aw.id));
        end
        wr_open[req_i.aw.id] = 1'b1;
        if (wr_open.size() > axi_wr_peak[Port]) axi_wr_peak[Port] = wr_open.size();
        aw_len.push_back(int'(req_i.aw.len));
        aw_taken++;
        aw_beats += longint'(req_i.aw.len) + 1;
      end
      if (rsp_i.b_valid && req_i.b_ready) begin
        if (!wr_open.exists(rsp_i.b.id)) begin
          fail($sformatf("port %0d B of ID %0d, which has no write outstanding", Port,
                         rsp_i.b.id));
        end else begin
          wr_open.delete(rsp_i.b.id);
        end
      end

      // W beats against the AW lengths, in AW order
      if (req_i.w_valid && w_taken >= aw_beats) axi_w_ahead[Port]++;
      if (req_i.w_valid && rsp_i.w_ready) begin
        w_taken++;
        if (req_i.w.strb != '0 && req_i.w.strb != '1) begin
          fail($sformatf("port %0d W beat with partial WSTRB %h", Port, req_i.w.strb));
        end
        w_beats++;
        if (req_i.w.last) begin
          w_burst.push_back(w_beats);
          w_beats = 0;
          wlast_taken++;
        end else if (w_beats > WRunLimit) begin
          fail($sformatf("port %0d: %0d W beats without WLAST", Port, w_beats));
          w_beats = 0;
        end
      end
      while (aw_len.size() > 0 && w_burst.size() > 0) begin
        automatic int unsigned len   = aw_len.pop_front();
        automatic int unsigned beats = w_burst.pop_front();
        if (beats != len + 1) begin
          fail($sformatf("port %0d WLAST on beat %0d of a burst of AWLEN %0d", Port, beats, len));
        end
      end
      if (aw_taken > wlast_taken && aw_taken - wlast_taken > axi_aw_ahead_peak[Port]) begin
        axi_aw_ahead_peak[Port] = aw_taken - wlast_taken;
      end
    end
  end

  final begin
    $display("port %0d check: peak %0d reads and %0d writes outstanding, %0d bursts between AW and WLAST, %0d cycles with W ahead of AW, RREADY low for up to %0d cycles, stalls AR %0d AW %0d W %0d",
             Port, axi_rd_peak[Port], axi_wr_peak[Port], axi_aw_ahead_peak[Port], axi_w_ahead[Port],
             axi_rready_low_peak[Port], axi_stalls[Port][0], axi_stalls[Port][1],
             axi_stalls[Port][2]);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  ar_stable : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.ar_valid && !rsp_i.ar_ready |=> req_i.ar_valid && $stable(req_i.ar))
  else fail($sformatf("port %0d AR changed while waiting", Port));

  aw_stable : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.aw_valid && !rsp_i.aw_ready |=> req_i.aw_valid && $stable(req_i.aw))
  else fail($sformatf("port %0d AW changed while waiting", Port));

  w_stable : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.w_valid && !rsp_i.w_ready |=> req_i.w_valid && $stable(req_i.w))
  else fail($sformatf("port %0d W changed while waiting", Port));

  ar_form : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.ar_valid |-> req_i.ar.size == 3'd6 && req_i.ar.burst == 2'b01
                       && (req_i.ar.len == 8'd0 || req_i.ar.len == 8'd15)
                       && req_i.ar.addr[5:0] == '0
                       && (req_i.ar.len == 8'd0 || req_i.ar.addr[9:0] == '0))
  else fail($sformatf("port %0d AR at %h with AxLEN %0d, size %0d, burst %0d", Port,
                      req_i.ar.addr, req_i.ar.len, req_i.ar.size, req_i.ar.burst));

  aw_form : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.aw_valid |-> req_i.aw.size == 3'd6 && req_i.aw.burst == 2'b01
                       && (req_i.aw.len == 8'd0 || req_i.aw.len == 8'd15)
                       && req_i.aw.addr[5:0] == '0
                       && (req_i.aw.len == 8'd0 || req_i.aw.addr[9:0] == '0))
  else fail($sformatf("port %0d AW at %h with AxLEN %0d, size %0d, burst %0d", Port,
                      req_i.aw.addr, req_i.aw.len, req_i.aw.size, req_i.aw.burst));

  ar_4k : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.ar_valid |-> 17'(req_i.ar.addr[11:0]) + 17'((17'(req_i.ar.len) + 17'd1) * 17'd64) <= 17'd4096)
  else fail($sformatf("port %0d AR at %h crosses 4 KiB", Port, req_i.ar.addr));

  aw_4k : assert property (@(posedge clk_i) disable iff (in_reset_i || !powered)
    req_i.aw_valid |-> 17'(req_i.aw.addr[11:0]) + 17'((17'(req_i.aw.len) + 17'd1) * 17'd64) <= 17'd4096)
  else fail($sformatf("port %0d AW at %h crosses 4 KiB", Port, req_i.aw.addr));

endmodule
