// =============================================================================
// vz_bcu_rdpath.sv : read data from banks to conversion lanes
// =============================================================================

// Word l of a beat sits in bank {half, l[5] ^ flip, l[4:0]}.
module vz_bcu_rdpath
  import vz_pkg::*;
  import vz_bcu_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // response with the beat it belongs to
  input spad_rd_rsp_t rsp_i,
  // only the bank placement of the beat is used
  /* verilator lint_off UNUSEDSIGNAL */
  input beat_t        beat_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // one cycle after the response
  output logic poison_o,

  // two cycles after the response
  output rword_t [Lanes-1:0] data_o
);

  // ===========================================================================
  // Lane select
  // ===========================================================================

  logic [Lanes-1:0][WordW-1:0] lane_word;
  logic [Lanes-1:0]            lane_poison;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    logic [BankW-1:0] bank;

    assign bank           = {beat_i.half, 1'(l / 32) ^ beat_i.flip, 5'(l % 32)};
    assign lane_word[l]   = rsp_i.data[bank];
    assign lane_poison[l] = rsp_i.poison[bank];
  end

  logic                        lane_valid_q;
  logic                        poison_q;
  logic [Lanes-1:0][WordW-1:0] lane_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
      poison_q     <= 1'b0;
    end else begin
      lane_valid_q <= rsp_i.valid;
      poison_q     <= rsp_i.valid && (|lane_poison);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_i.valid) begin
      lane_word_q <= lane_word;
    end
  end

  assign poison_o = poison_q;

  // ===========================================================================
  // Residues
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (lane_valid_q) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        data_o[l] <= '{value: lane_word_q[l], res: vz_res127(lane_word_q[l])};
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the assertions sample the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rsp_i.valid));

  a_poison_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_i.valid |-> !$isunknown(
      lane_poison
  ));

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
