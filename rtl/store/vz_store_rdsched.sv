// =============================================================================
// vz_store_rdsched.sv : scratchpad row group reads for the four ports
// =============================================================================

module vz_store_rdsched
  import vz_pkg::*;
  import vz_store_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // group requests of the ports
  input  logic        [AxiPorts-1:0]             rd_valid_i,
  input  st_rdreq_t   [AxiPorts-1:0]             rd_req_i,
  output logic        [AxiPorts-1:0]             rd_take_o,

  // scratchpad read client
  output spad_rd_req_t                           spad_rd_req_o,
  input  logic                                   spad_rd_gnt_i,
  input  spad_rd_rsp_t                           spad_rd_rsp_i,

  // group data in beat order
  output logic                                   grp_valid_o,
  output st_rdtag_t                              grp_tag_o,
  output logic        [GroupBeats-1:0][AxiDataW-1:0] grp_data_o,
  output logic        [GroupBeats-1:0]           grp_poison_o
);

  localparam int unsigned PortW = $clog2(AxiPorts);
  localparam int unsigned ChunkW = $clog2(NumBanks / BeatWords);

  // banks of group g have bank bit 4 equal to g
  function automatic logic [NumBanks-1:0] group_mask(input logic group);
    logic [NumBanks-1:0] mask;
    for (int b = 0; b < NumBanks; b++) begin
      mask[b] = (b[4] == group);
    end
    return mask;
  endfunction

  // ===========================================================================
  // Request register
  // ===========================================================================

  // A request is committed to its port only when granted. It is held until
  // then, and the next choice skips its port, whose state has not moved yet.
  // Group 1 of a row follows its group 0 directly, so a row buffer refills
  // within the eight cycles that the port's other buffer takes to drain.
  logic                 req_valid_q;
  logic [PortW-1:0]     req_port_q;
  st_rdreq_t            req_q;
  st_rdreq_t            follow;
  logic [PortW-1:0]     rr_q;
  logic [AxiPorts-1:0]  eligible;
  logic [PortW-1:0]     pick;
  logic                 pick_any;
  logic                 gnt;
  logic                 load;

  assign gnt  = req_valid_q && spad_rd_gnt_i;
  assign load = !req_valid_q || gnt;

  always_comb begin
    follow       = req_q;
    follow.group = 1'b1;
  end

  always_comb begin
    eligible = rd_valid_i;
    if (req_valid_q) begin
      eligible[req_port_q] = 1'b0;
    end
    pick     = rr_q;
    pick_any = 1'b0;
    for (int i = AxiPorts - 1; i >= 0; i--) begin
      if (eligible[PortW'(32'(rr_q)+i)]) begin
        pick     = PortW'(32'(rr_q) + i);
        pick_any = 1'b1;
      end
    end
    if (req_valid_q && !req_q.group) begin
      pick     = req_port_q;
      pick_any = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_port_q  <= '0;
      req_q       <= '0;
      rr_q        <= '0;
    end else if (load) begin
      req_valid_q <= pick_any;
      if (pick_any) begin
        req_port_q <= pick;
        req_q      <= (req_valid_q && (pick == req_port_q)) ? follow : rd_req_i[pick];
        if (!req_valid_q || req_q.group) begin
          rr_q <= pick + 1'b1;
        end
      end
    end
  end

  always_comb begin
    rd_take_o = '0;
    if (gnt) begin
      rd_take_o[req_port_q] = 1'b1;
    end
  end

  always_comb begin
    spad_rd_req_o       = '0;
    spad_rd_req_o.valid = req_valid_q;
    spad_rd_req_o.en    = req_valid_q ? group_mask(req_q.group) : '0;
    for (int b = 0; b < NumBanks; b++) begin
      spad_rd_req_o.row[b] = req_q.row;
    end
  end

  // ===========================================================================
  // Read latency
  // ===========================================================================

  logic      [SpadRdLatency-1:0] tag_valid_q;
  st_rdtag_t                     tag_q [SpadRdLatency];
  st_rdtag_t                     tag_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[SpadRdLatency-2:0], gnt};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= '{port: req_port_q, req: req_q};
    for (int s = 1; s < SpadRdLatency; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  assign tag_out = tag_q[SpadRdLatency-1];

  // ===========================================================================
  // Unskew
  // ===========================================================================

  // Beat m of the group sits in the 16-bank chunk {m[1]^P_odd, m[0]^P_even, g}.
  logic      grp_valid_q;
  st_rdtag_t grp_tag_q;
  logic [GroupBeats-1:0][AxiDataW-1:0] grp_data_q;
  logic [GroupBeats-1:0]               grp_poison_q;
  logic [GroupBeats-1:0][ChunkW-1:0]   chunk;

  always_comb begin
    for (int m = 0; m < GroupBeats; m++) begin
      chunk[m] = {2'(m) ^ tag_out.req.skew, tag_out.req.group};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_valid_q <= 1'b0;
    end else begin
      grp_valid_q <= tag_valid_q[SpadRdLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_valid_q[SpadRdLatency-1]) begin
      grp_tag_q <= tag_out;
      for (int m = 0; m < GroupBeats; m++) begin
        grp_data_q[m]   <= spad_rd_rsp_i.data[32'(chunk[m]) * BeatWords +: BeatWords];
        grp_poison_q[m] <= |spad_rd_rsp_i.poison[32'(chunk[m]) * BeatWords +: BeatWords];
      end
    end
  end

  assign grp_valid_o  = grp_valid_q;
  assign grp_tag_o    = grp_tag_q;
  assign grp_data_o   = grp_data_q;
  assign grp_poison_o = grp_poison_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rd_valid_i, spad_rd_gnt_i, spad_rd_rsp_i.valid}));

  a_rsp_aligned: assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_rsp_i.valid == tag_valid_q[SpadRdLatency-1]);

  a_gnt_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    spad_rd_gnt_i |-> req_valid_q);

  a_req_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q && !spad_rd_gnt_i |=> req_valid_q && $stable(req_q) && $stable(req_port_q));

  a_req_current: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_q |-> rd_valid_i[req_port_q] && (rd_req_i[req_port_q] == req_q));

  /* verilator lint_on SYNCASYNCNET */
  // verilog_format: on
`endif

endmodule
